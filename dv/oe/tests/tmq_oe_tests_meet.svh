// Commands meeting received segments

  localparam logic [11:0] MEET_SND_NXT = 12'h24;
  localparam logic [11:0] MEET_PEER_WINDOW = 12'h30;
  localparam int MEET_FIN_WAIT_1 = 3;
  localparam int MEET_LAST_ACK = 8;
  localparam int MEET_ERROR_ABORTED = 5;
  localparam int MEET_COUNT_RX_FRAMES = 2;
  localparam int MEET_DROP_NO_SESSION = 6;

  // Every segment of these tests is 60 bytes on the wire, so 8 beats
  localparam int MEET_BEATS = 8;
  localparam int MEET_OFFSET = 6;
  localparam int MEET_LEAD = 24;
  localparam int unsigned MEET_RTO = 3000;
  localparam int unsigned MEET_PEER_WINDOW_CAP = 2048;
  localparam int unsigned MEET_WINDOW_STEP = 512;

  typedef enum int {
    MEET_ACK,
    MEET_DUPLICATE,
    MEET_WINDOW,
    MEET_DATA,
    MEET_FIN,
    MEET_RST,
    MEET_SYN
  } meet_kind_e;

  typedef enum int {
    MEET_OLD_ACK,
    MEET_OLD_DATA,
    MEET_OLD_FIN,
    MEET_OLD_SYN
  } meet_old_e;

  typedef struct {
    int          state;
    bit          orders;
    bit          sweep;
    int          last_error;
    logic [31:0] snd_una;
    logic [31:0] snd_nxt;
    logic [31:0] snd_max;
    logic [31:0] rcv_nxt;
    logic [31:0] window;
    int unsigned rst_sent;
    int unsigned duplicates;
    int unsigned heartbeats_in;
    int unsigned rx_frames;
    int unsigned no_session;
  } meet_view_t;

  // Frames the block sent on session 0 since a mark, as the exchange logged them
  typedef struct {
    tmq_oe_exchange_pkg::segment_t rsts[$];
    int unsigned syns;
    int unsigned fins;
    int unsigned pure_acks;
    longint      first_rst;
    longint      syn_after_rst;
    logic [31:0] syn_seq;
  } meet_sent_t;

  longint      meet_axi_latency = 0;
  int unsigned meet_attempts = 0;
  int unsigned meet_failed = 0;
  int unsigned meet_segment_first = 0;
  int unsigned meet_command_first = 0;
  int unsigned meet_refused = 0;
  int unsigned meet_offsets_seen[int];
  string       meet_failures[$];
  string       meet_case;
  int unsigned meet_case_errors;
  longint      meet_case_start;

  function automatic string meet_kind_name(meet_kind_e kind);
    case (kind)
      MEET_ACK: return "ACK";
      MEET_DUPLICATE: return "DUP_ACK";
      MEET_WINDOW: return "WINDOW";
      MEET_DATA: return "DATA";
      MEET_FIN: return "FIN";
      MEET_RST: return "RST";
      default: return "SYN";
    endcase
  endfunction

  function automatic string meet_old_name(meet_old_e kind);
    case (kind)
      MEET_OLD_ACK: return "old ACK";
      MEET_OLD_DATA: return "old DATA";
      MEET_OLD_FIN: return "old FIN+ACK";
      default: return "old SYN";
    endcase
  endfunction

  function automatic string meet_command_name(logic [31:0] command);
    case (command)
      COMMAND_CONNECT: return "CONNECT";
      COMMAND_CLOSE: return "CLOSE";
      COMMAND_ABORT: return "ABORT";
      COMMAND_ORDERS_ON: return "ORDERS_ON";
      default: return "ORDERS_OFF";
    endcase
  endfunction

  // Record a broken expectation against the attempt under way
  function automatic void meet_fail(string message);
    meet_case_errors++;
    fail($sformatf("%s: %s", meet_case, message));
  endfunction

  task automatic meet_read_view(output meet_view_t view);
    logic [31:0] value;
    read_reg(session_address(0, SESSION_STATE), value);
    view.state = int'(value[3:0]);
    view.orders = value[4];
    view.sweep = value[5];
    view.last_error = int'(value[11:8]);
    read_reg(session_address(0, SESSION_SND_UNA), view.snd_una);
    read_reg(session_address(0, MEET_SND_NXT), view.snd_nxt);
    read_reg(session_address(0, SESSION_SND_MAX), view.snd_max);
    read_reg(session_address(0, SESSION_RCV_NXT), view.rcv_nxt);
    read_reg(session_address(0, MEET_PEER_WINDOW), view.window);
    tcp_counter(COUNTER_RST_SENT, view.rst_sent);
    tcp_counter(COUNTER_DUPLICATE_ACKS, view.duplicates);
    tcp_counter(COUNTER_HEARTBEATS_IN, view.heartbeats_in);
    tcp_counter(MEET_COUNT_RX_FRAMES, view.rx_frames);
    tcp_counter(COUNTER_DROPS + MEET_DROP_NO_SESSION, view.no_session);
  endtask

  function automatic meet_sent_t meet_sent_since(longint mark);
    meet_sent_t sent;
    tmq_oe_exchange_pkg::segment_t entry;
    sent.first_rst = -1;
    sent.syn_after_rst = 0;
    for (int k = 0; k < exchange.sent_log[0].size(); k++) begin
      entry = exchange.sent_log[0][k];
      if (entry.cycle < mark) continue;
      if ((entry.flags & tmq_oe_exchange_pkg::FLAG_RST) != 0) begin
        sent.rsts.push_back(entry);
        if (sent.first_rst < 0) sent.first_rst = entry.cycle;
      end else if ((entry.flags & tmq_oe_exchange_pkg::FLAG_SYN) != 0) begin
        if (sent.syns == 0) sent.syn_seq = entry.seq;
        sent.syns++;
        if (sent.first_rst >= 0) sent.syn_after_rst++;
      end else begin
        if ((entry.flags & tmq_oe_exchange_pkg::FLAG_FIN) != 0) sent.fins++;
        if (entry.flags == tmq_oe_exchange_pkg::FLAG_ACK && entry.length == 0) sent.pure_acks++;
      end
    end
    return sent;
  endfunction

  function automatic string meet_rst_text(meet_sent_t sent);
    string text = "";
    foreach (sent.rsts[k]) text = {text, $sformatf(" %08h", sent.rsts[k].seq)};
    return text;
  endfunction

  // Wait until nothing moves on the session's link for a few cycles
  task automatic meet_wait_idle(input int unsigned limit = 3000);
    int unsigned still = 0;
    int unsigned waited = 0;
    while (still < 8 && waited < limit) begin
      step();
      waited++;
      if (!tx_valid && exchange.network_idle() && !u_rx.valid_o && u_axi.idle()) still++;
      else still = 0;
    end
    if (still < 8) meet_fail("the link never fell quiet");
  endtask

  // Offer a write in a chosen cycle at least two ahead; the handshake follows after the port's
  // latency. The write is queued a cycle after the hold moves, so that the master never sees the
  // start signal of the hold before.
  task automatic meet_write_at(input logic [11:0] address, input logic [31:0] data,
                                input longint offer, output int ticket);
    axi_hold_until = offer;
    step();
    u_axi.write_on_start = 1'b1;
    ticket = u_axi.write_start(address, data);
  endtask

  // Measure the cycles from offer to handshake with a write that changes nothing
  task automatic meet_calibrate();
    int         ticket;
    logic [1:0] resp;
    step(4);
    meet_write_at(ADDR_TTL, 32'd64, cycle + 5, ticket);
    u_axi.write_wait(ticket, resp);
    meet_axi_latency = u_axi.write_cycle_of[ticket] - u_axi.write_offer_cycle_of[ticket];
    note($sformatf("meet: cycle %0d ends at time %0t", cycle, $time));
    note($sformatf("meet: AXI write offered in cycle %0d, taken in cycle %0d (latency %0d)",
                   u_axi.write_offer_cycle_of[ticket], u_axi.write_cycle_of[ticket],
                   meet_axi_latency));
  endtask

  // Segment of session 0 with every field given
  function automatic tmq_oe_exchange_pkg::byte_q meet_frame(logic [31:0] seq, logic [31:0] ack,
                                                             logic [7:0] flags, logic [15:0] window,
                                                             tmq_oe_exchange_pkg::byte_q payload,
                                                             int unsigned mss = 0);
    if (payload.size() != 0) flags |= tmq_oe_exchange_pkg::FLAG_PSH;
    return tmq_oe_exchange_pkg::build_frame(
        exchange.client_mac[0], exchange.exchange_mac[0], exchange.exchange_ip[0],
        exchange.client_ip[0], exchange.exchange_port[0], exchange.client_port[0], 16'h7E00, 8'd64,
        seq, ack, flags, window, mss, payload);
  endfunction

  // Bring session 0 up for an attempt, with one NEW committed and unacknowledged when asked
  task automatic meet_open(input bit outstanding, input bit orders);
    int unsigned waited = 0;
    int unsigned committed;
    connect(0);
    if (outstanding) begin
      committed = model.committed[0].size();
      push_request(KIND_NEW, 0, 0, 1000 + int'(meet_attempts % 100), 10);
      while ((model.committed[0].size() == committed ||
              exchange.committed[0].size() < model.committed[0].size()) && waited < 2000) begin
        step();
        waited++;
      end
      if (waited >= 2000) meet_fail("the NEW never reached the exchange");
    end
    if (!orders) begin
      write_expect(session_address(0, SESSION_COMMAND), COMMAND_ORDERS_OFF, RESP_OKAY, "ORDERS_OFF");
    end
    meet_wait_idle();
  endtask

  // End the session whatever its state, wait for its sweep and for the exchange to listen again
  task automatic meet_close_down();
    int          state;
    int          last_error;
    logic [1:0]  resp;
    int unsigned waited = 0;
    tcp_state(0, state, last_error);
    if (state != TCP_CLOSED) begin
      write_reg(session_address(0, SESSION_COMMAND), COMMAND_ABORT, resp);
      tcp_state(0, state, last_error);
      if (resp != RESP_OKAY && state != TCP_CLOSED) meet_fail($sformatf("clean-up ABORT answered %0d", resp));
    end
    tcp_session_end(0, meet_case);
    while (exchange.state[0] != tmq_oe_exchange_pkg::PEER_LISTEN && waited < 8000) begin
      step(10);
      waited += 10;
    end
    if (exchange.state[0] != tmq_oe_exchange_pkg::PEER_LISTEN) meet_fail("the exchange never listened again");
    meet_wait_idle();
  endtask

  // Sample the session state for a while; every state must be reachable from the one before
  function automatic bit meet_reachable(int from, int to);
    if (from == to || to == TCP_CLOSED) return 1'b1;
    case (from)
      TCP_CLOSED: return to == TCP_SYN_SENT;
      TCP_SYN_SENT: return to != TCP_CLOSED;
      TCP_ESTABLISHED: return to != TCP_SYN_SENT;
      MEET_FIN_WAIT_1: return to inside {TCP_FIN_WAIT_2, TCP_CLOSING, TCP_TIME_WAIT};
      TCP_FIN_WAIT_2: return to == TCP_TIME_WAIT;
      TCP_CLOSING: return to == TCP_TIME_WAIT;
      TCP_CLOSE_WAIT: return to == MEET_LAST_ACK;
      default: return 1'b0;
    endcase
  endfunction

  task automatic meet_watch(input int unsigned cycles, inout string path);
    int     state;
    int     last_error;
    int     previous = -1;
    longint finish = cycle + longint'(cycles);
    while (cycle < finish) begin
      tcp_state(0, state, last_error);
      if (state != previous) begin
        if (previous >= 0 && !meet_reachable(previous, state)) begin
          meet_fail($sformatf("state %0d follows state %0d", state, previous));
        end
        path = {path, path.len() == 0 ? "" : ">", $sformatf("%0d", state)};
        previous = state;
      end
    end
  endtask

  // Tally one attempt and print its line
  function automatic void meet_done(int offset, string outcome, int order);
    meet_attempts++;
    if (!meet_offsets_seen.exists(offset)) meet_offsets_seen[offset] = 0;
    meet_offsets_seen[offset]++;
    if (order > 0) meet_segment_first++;
    if (order < 0) meet_command_first++;
    if (meet_case_errors != 0) begin
      meet_failed++;
      meet_failures.push_back(meet_case);
    end
    note($sformatf("attempt %0d %s (cycles %0d to %0d): %s%s", meet_attempts, meet_case, meet_case_start, cycle, outcome,
                   meet_case_errors != 0 ? " FAILED" : ""));
  endfunction

  // Drive the attempt's segment so that its last beat falls offset cycles after the handshake,
  // and offer the command
  task automatic meet_place(input logic [31:0] command, input int offset, output longint handshake,
                             output int ticket);
    handshake = cycle + longint'(MEET_LEAD);
    rx_hold_until = handshake + longint'(offset) - longint'(MEET_BEATS) + 1;
    meet_write_at(session_address(0, SESSION_COMMAND), command, handshake - meet_axi_latency,
                   ticket);
  endtask

  // Wait for the command's response and the segment's last beat; give the offset reached
  task automatic meet_settle_placement(input int ticket, input longint frames_before,
                                        output logic [1:0] resp, output int taken);
    int unsigned waited = 0;
    u_axi.write_wait(ticket, resp);
    while (u_rx.frames_driven <= frames_before && waited < 400) begin
      step();
      waited++;
    end
    if (u_rx.frames_driven <= frames_before) meet_fail("the segment was never driven");
    taken = int'(u_rx.frame_end_cycle - u_axi.write_cycle_of[ticket]);
    rx_hold_until = -1;
  endtask

  // Part a: a command in ESTABLISHED against one segment from the exchange
  task automatic meet_command_attempt(input logic [31:0] command, input meet_kind_e kind,
                                       input bit outstanding, input int offset);
    tmq_oe_exchange_pkg::byte_q none;
    meet_view_t earlier;
    meet_view_t later;
    meet_sent_t sent;
    longint      handshake;
    longint      mark;
    longint      frames_before;
    int          ticket;
    int          taken;
    int          order = 0;
    int unsigned exchange_errors;
    int unsigned duplicates;
    int unsigned heartbeats;
    int unsigned no_session;
    int unsigned rx_kept;
    logic [ 1:0] resp;
    logic [31:0] segment_ack;
    bit          refused;
    string       path = "";

    meet_case = $sformatf("%s meets %s, %s, offset %0d", meet_command_name(command),
                           meet_kind_name(kind), outstanding ? "data outstanding" : "all acknowledged",
                           offset);
    meet_case_errors = 0;
    meet_case_start = cycle;
    exchange_errors = exchange.errors;
    meet_open(outstanding, command != COMMAND_ORDERS_ON);
    meet_read_view(earlier);
    if (earlier.state != TCP_ESTABLISHED) meet_fail($sformatf("state %0d before the command", earlier.state));
    if (outstanding != (earlier.snd_una != earlier.snd_max)) begin
      meet_fail($sformatf("snd_una %08h and snd_max %08h before the command", earlier.snd_una, earlier.snd_max));
    end

    // Make the segment, held until its first beat is due
    mark = exchange.now;
    frames_before = u_rx.frames_driven;
    meet_place(command, offset, handshake, ticket);
    case (kind)
      MEET_ACK: exchange.send_ack(0);
      MEET_DUPLICATE: begin
        exchange.send_frame(meet_frame(exchange.snd_nxt[0], earlier.snd_una, tmq_oe_exchange_pkg::FLAG_ACK,
                                        16'(earlier.window), none));
      end
      MEET_WINDOW: begin
        exchange.send_frame(meet_frame(exchange.snd_nxt[0], earlier.snd_una, tmq_oe_exchange_pkg::FLAG_ACK,
                                        16'(earlier.window + MEET_WINDOW_STEP), none));
      end
      MEET_DATA: exchange.send_heartbeat(0);
      MEET_FIN: exchange.fin_now[0] = 1'b1;
      MEET_RST: exchange.rst_now[0] = tmq_oe_exchange_pkg::RST_AT_RCV_NXT;
      default: exchange.syn_on_established[0] = 1;
    endcase
    step(4);
    if (exchange.rx_waiting() != 1) meet_fail($sformatf("%0d frames wait for the block, expected 1", exchange.rx_waiting()));
    meet_settle_placement(ticket, frames_before, resp, taken);
    segment_ack = u_rx.last_ack;

    // Let the session answer, then read it again
    meet_watch(command == COMMAND_CLOSE ? 700 : 300, path);
    meet_read_view(later);
    sent = meet_sent_since(mark);
    duplicates = later.duplicates - earlier.duplicates;
    heartbeats = later.heartbeats_in - earlier.heartbeats_in;
    no_session = later.no_session - earlier.no_session;
    rx_kept = later.rx_frames - earlier.rx_frames;

    // Checks for every command
    refused = resp == RESP_SLVERR;
    if (resp != RESP_OKAY && !refused) meet_fail($sformatf("command answered %0d", resp));
    if (refused) begin
      meet_refused++;
      order = 1;
      if (!(kind == MEET_RST ||
            (kind == MEET_FIN && command inside {COMMAND_ORDERS_ON, COMMAND_ORDERS_OFF}))) begin
        meet_fail("command refused though the segment cannot leave ESTABLISHED");
      end
    end
    if (later.rst_sent - earlier.rst_sent != sent.rsts.size()) begin
      meet_fail($sformatf("RST_SENT grew by %0d, %0d RSTs reached the exchange", later.rst_sent - earlier.rst_sent,
                           sent.rsts.size()));
    end
    if (sent.syns != 0) meet_fail($sformatf("%0d SYNs sent", sent.syns));
    if (later.state != TCP_ESTABLISHED && later.orders) meet_fail($sformatf("orders on in state %0d", later.state));

    case (command)
      COMMAND_ABORT: begin
        if (later.state != TCP_CLOSED) meet_fail($sformatf("state %0d after ABORT", later.state));
        if (refused) begin
          if (later.last_error != LAST_ERROR_RESET) meet_fail($sformatf("last error %0d", later.last_error));
          if (sent.rsts.size() != 0) meet_fail($sformatf("refused ABORT sent RSTs:%s", meet_rst_text(sent)));
        end else begin
          if (later.last_error != MEET_ERROR_ABORTED) meet_fail($sformatf("last error %0d after ABORT", later.last_error));
          if (sent.rsts.size() == 0) meet_fail("ABORT sent no RST");
          else if (sent.rsts[0].seq != earlier.snd_nxt) begin
            meet_fail($sformatf("ABORT's RST has sequence %08h, snd_nxt was %08h", sent.rsts[0].seq, earlier.snd_nxt));
          end
          if (kind == MEET_RST) begin
            order = -1;
            if (sent.rsts.size() != 1) meet_fail($sformatf("RSTs:%s, expected ABORT's alone", meet_rst_text(sent)));
          end else if (sent.rsts.size() == 1) begin
            order = 1;
            if (no_session != 0) meet_fail("segment counted as NO_SESSION but not answered with an RST");
            if (kind == MEET_DUPLICATE && duplicates != 32'(outstanding)) begin
              meet_fail($sformatf("%0d duplicate ACKs counted", duplicates));
            end
            if (kind == MEET_DATA && heartbeats != 1) meet_fail($sformatf("%0d heartbeats counted", heartbeats));
          end else begin
            order = -1;
            if (sent.rsts.size() != 2 || sent.rsts[1].seq != segment_ack) begin
              meet_fail($sformatf("RSTs:%s, expected %08h then %08h", meet_rst_text(sent), earlier.snd_nxt,
                                   segment_ack));
            end
            if (no_session + rx_kept != 1) begin
              meet_fail($sformatf("%0d NO_SESSION drops and %0d kept frames for the segment met in CLOSED", no_session,
                                   rx_kept));
            end
            if (duplicates != 0 || heartbeats != 0) begin
              meet_fail($sformatf("%0d duplicate ACKs and %0d heartbeats counted in CLOSED", duplicates, heartbeats));
            end
          end
        end
      end

      COMMAND_CLOSE: begin
        if (later.state != TCP_CLOSED) meet_fail($sformatf("state %0d after CLOSE", later.state));
        if (sent.rsts.size() != 0) meet_fail($sformatf("RSTs:%s after CLOSE", meet_rst_text(sent)));
        if (kind == MEET_RST) begin
          order = refused ? 1 : -1;
          if (later.last_error != LAST_ERROR_RESET) meet_fail($sformatf("last error %0d", later.last_error));
          if (refused && sent.fins != 0) meet_fail("refused CLOSE sent a FIN");
        end else begin
          if (later.last_error != earlier.last_error) begin
            meet_fail($sformatf("last error %0d after a close without loss, %0d before", later.last_error,
                                 earlier.last_error));
          end
          if (sent.fins != 1) meet_fail($sformatf("%0d FINs sent", sent.fins));
          if (kind == MEET_DUPLICATE && outstanding && duplicates != 1) begin
            meet_fail($sformatf("%0d duplicate ACKs counted", duplicates));
          end
          if (kind == MEET_DATA && heartbeats != 1) meet_fail($sformatf("%0d heartbeats counted", heartbeats));
          if (kind == MEET_FIN) begin
            bit passive = 1'b0;
            for (int k = 0; k < path.len(); k++) if (path[k] == "7") passive = 1'b1;
            order = passive ? 1 : -1;
          end
        end
      end

      default: begin
        if (kind == MEET_RST) begin
          order = refused ? 1 : -1;
          if (later.state != TCP_CLOSED || later.last_error != LAST_ERROR_RESET) begin
            meet_fail($sformatf("state %0d, last error %0d after the RST", later.state, later.last_error));
          end
        end else if (kind == MEET_FIN) begin
          order = refused ? 1 : -1;
          if (later.state != TCP_CLOSE_WAIT) meet_fail($sformatf("state %0d after the FIN", later.state));
        end else begin
          if (later.state != TCP_ESTABLISHED) meet_fail($sformatf("state %0d", later.state));
          if (later.orders != (command == COMMAND_ORDERS_ON)) meet_fail($sformatf("orders bit %0d", later.orders));
          case (kind)
            MEET_ACK: begin
              if (later.snd_una != segment_ack) meet_fail($sformatf("snd_una %08h, ACK was %08h", later.snd_una, segment_ack));
            end
            MEET_DUPLICATE: begin
              if (duplicates != 32'(outstanding)) meet_fail($sformatf("%0d duplicate ACKs counted", duplicates));
            end
            MEET_WINDOW: begin
              if (later.window != earlier.window + MEET_WINDOW_STEP) begin
                meet_fail($sformatf("peer window %0d, the segment gave %0d", later.window,
                                     earlier.window + MEET_WINDOW_STEP));
              end
            end
            MEET_DATA: begin
              if (heartbeats != 1 || later.rcv_nxt != earlier.rcv_nxt + 8) begin
                meet_fail($sformatf("%0d heartbeats, rcv_nxt %08h from %08h", heartbeats, later.rcv_nxt, earlier.rcv_nxt));
              end
            end
            default: begin
              if (later.rcv_nxt != earlier.rcv_nxt || sent.pure_acks == 0) begin
                meet_fail($sformatf("SYN left rcv_nxt %08h from %08h, %0d pure ACKs", later.rcv_nxt,
                                     earlier.rcv_nxt, sent.pure_acks));
              end
            end
          endcase
        end
      end
    endcase
    if (exchange.errors != exchange_errors) meet_fail($sformatf("%0d exchange violations", exchange.errors - exchange_errors));

    meet_close_down();
    meet_done(taken, $sformatf("taken at offset %0d, %s, states %s, RSTs:%s, %0d FINs, %0d pure ACKs, %0d duplicates, %0d heartbeats, %0d kept, %0d NO_SESSION, %s",
                                taken, refused ? "SLVERR" : "OKAY", path, meet_rst_text(sent), sent.fins,
                                sent.pure_acks, duplicates, heartbeats, rx_kept, no_session,
                                order > 0 ? "segment first" : (order < 0 ? "command first" : "order unseen")),
               order);
  endtask

  // Part b: CONNECT, then ABORT or CLOSE a few cycles later
  task automatic meet_connect_then(input logic [31:0] command, input bit answering, input int gap);
    meet_view_t earlier;
    meet_view_t later;
    meet_sent_t sent;
    logic [31:0] iss;
    logic [ 1:0] connect_resp;
    logic [ 1:0] resp;
    longint      mark;
    longint      offer;
    int          connect_ticket;
    int          ticket;
    int          taken;
    int unsigned exchange_errors;
    string       path = "";

    exchange_errors = exchange.errors;
    meet_case = $sformatf("CONNECT then %s %0d cycles later, peer %s", meet_command_name(command), gap,
                           answering ? "answering" : "silent");
    meet_case_errors = 0;
    meet_case_start = cycle;
    iss = BLOCK_ISS_BASE + 32'(meet_attempts) * 32'h0001_0000 + 32'h0000_0100;
    write_ok(session_address(0, SESSION_ISS), iss);
    exchange.ignore_syns[0] = answering ? 0 : 1000;
    meet_read_view(earlier);

    // Offer the second write once the first has gone, so that it waits for its own cycle
    mark = exchange.now;
    offer = cycle + 8;
    meet_write_at(session_address(0, SESSION_COMMAND), COMMAND_CONNECT, offer, connect_ticket);
    while (!u_axi.write_offer_cycle_of.exists(connect_ticket)) step();
    meet_write_at(session_address(0, SESSION_COMMAND), command, offer + longint'(gap), ticket);
    u_axi.write_wait(connect_ticket, connect_resp);
    model.iss[0] = iss;
    u_axi.write_wait(ticket, resp);
    taken = int'(u_axi.write_cycle_of[ticket] - u_axi.write_cycle_of[connect_ticket]);
    if (connect_resp != RESP_OKAY) meet_fail($sformatf("CONNECT answered %0d", connect_resp));
    meet_watch(3 * TCP_RTO, path);
    meet_read_view(later);
    sent = meet_sent_since(mark);
    if (later.rst_sent - earlier.rst_sent != sent.rsts.size()) begin
      meet_fail($sformatf("RST_SENT grew by %0d, %0d RSTs reached the exchange", later.rst_sent - earlier.rst_sent,
                           sent.rsts.size()));
    end
    if (sent.syns > 1 && command == COMMAND_ABORT) meet_fail($sformatf("%0d SYNs sent", sent.syns));
    if (sent.syns != 0 && sent.syn_seq != iss) meet_fail($sformatf("SYN at %08h, ISS %08h", sent.syn_seq, iss));

    if (command == COMMAND_ABORT) begin
      if (resp != RESP_OKAY) meet_fail($sformatf("ABORT answered %0d", resp));
      if (later.state != TCP_CLOSED || later.last_error != MEET_ERROR_ABORTED) begin
        meet_fail($sformatf("state %0d, last error %0d after ABORT", later.state, later.last_error));
      end
      if (sent.syn_after_rst != 0) meet_fail("SYN sent after ABORT's RST");
      if (sent.rsts.size() == 0) meet_fail("ABORT sent no RST");
      else if (sent.rsts[0].seq != iss && sent.rsts[0].seq != iss + 1) begin
        meet_fail($sformatf("ABORT's RST at %08h, ISS %08h", sent.rsts[0].seq, iss));
      end
      for (int k = 1; k < sent.rsts.size(); k++) begin
        if (sent.rsts[k].seq != iss + 1) meet_fail($sformatf("RSTs:%s", meet_rst_text(sent)));
      end
      if (!answering && sent.rsts.size() != 1) meet_fail($sformatf("RSTs:%s, peer silent", meet_rst_text(sent)));
      if (sent.rsts.size() > 2) meet_fail($sformatf("RSTs:%s", meet_rst_text(sent)));
    end else begin
      if (resp != RESP_SLVERR) meet_fail($sformatf("CLOSE in SYN_SENT answered %0d", resp));
      if (sent.rsts.size() != 0 || sent.fins != 0) meet_fail("refused CLOSE sent an RST or a FIN");
      if (later.state != (answering ? TCP_ESTABLISHED : TCP_SYN_SENT)) meet_fail($sformatf("state %0d", later.state));
      if (answering && later.snd_una != iss + 1) meet_fail($sformatf("snd_una %08h, ISS %08h", later.snd_una, iss));
    end

    if (exchange.errors != exchange_errors) meet_fail($sformatf("%0d exchange violations", exchange.errors - exchange_errors));

    meet_close_down();
    meet_done(taken, $sformatf("handshakes %0d apart, %s, states %s, %0d SYNs%s, RSTs:%s", taken,
                                resp == RESP_OKAY ? "OKAY" : "SLVERR", path, sent.syns,
                                sent.syns != 0 ? $sformatf(" at %08h", sent.syn_seq) : "",
                                meet_rst_text(sent)), 0);
  endtask

  // Part b: ABORT or CLOSE in SYN_SENT against the held SYN-ACK
  task automatic meet_connect_meets_answer(input logic [31:0] command, input int offset);
    meet_view_t earlier;
    meet_view_t syn_sent;
    meet_view_t later;
    meet_sent_t sent;
    logic [31:0] iss;
    logic [ 1:0] resp;
    longint      handshake;
    longint      mark;
    longint      frames_before;
    int          ticket;
    int          taken;
    int          order = 0;
    int unsigned waited = 0;
    int unsigned exchange_errors;
    string       path = "";

    exchange_errors = exchange.errors;
    meet_case = $sformatf("%s in SYN_SENT meets the SYN-ACK, offset %0d", meet_command_name(command), offset);
    meet_case_errors = 0;
    meet_case_start = cycle;
    iss = BLOCK_ISS_BASE + 32'(meet_attempts) * 32'h0001_0000 + 32'h0000_0200;
    write_ok(session_address(0, SESSION_ISS), iss);
    exchange.ignore_syns[0] = 0;
    meet_read_view(earlier);
    mark = exchange.now;
    rx_hold_until = cycle + 100000;
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_CONNECT, RESP_OKAY, "CONNECT");
    model.iss[0] = iss;
    while (exchange.rx_waiting() == 0 && waited < 500) begin
      step();
      waited++;
    end
    if (exchange.rx_waiting() != 1) meet_fail($sformatf("%0d frames wait for the block", exchange.rx_waiting()));
    meet_read_view(syn_sent);
    frames_before = u_rx.frames_driven;
    meet_place(command, offset, handshake, ticket);
    meet_settle_placement(ticket, frames_before, resp, taken);
    meet_watch(400, path);
    meet_read_view(later);
    sent = meet_sent_since(mark);
    if (later.rst_sent - earlier.rst_sent != sent.rsts.size()) begin
      meet_fail($sformatf("RST_SENT grew by %0d, %0d RSTs reached the exchange", later.rst_sent - earlier.rst_sent,
                           sent.rsts.size()));
    end
    if (sent.syns != 1 || sent.syn_seq != iss) meet_fail($sformatf("%0d SYNs, first at %08h, ISS %08h", sent.syns, sent.syn_seq, iss));

    if (command == COMMAND_ABORT) begin
      if (resp != RESP_OKAY) meet_fail($sformatf("ABORT answered %0d", resp));
      if (later.state != TCP_CLOSED || later.last_error != MEET_ERROR_ABORTED) begin
        meet_fail($sformatf("state %0d, last error %0d after ABORT", later.state, later.last_error));
      end
      if (sent.rsts.size() == 1) begin
        order = 1;
        if (sent.rsts[0].seq != iss + 1) meet_fail($sformatf("RST at %08h after ESTABLISHED", sent.rsts[0].seq));
        if (later.no_session != earlier.no_session) meet_fail("SYN-ACK counted NO_SESSION but not answered");
      end else if (sent.rsts.size() == 2) begin
        order = -1;
        if (sent.rsts[0].seq != syn_sent.snd_nxt || sent.rsts[1].seq != iss + 1) begin
          meet_fail($sformatf("RSTs:%s, snd_nxt %08h in SYN_SENT", meet_rst_text(sent), syn_sent.snd_nxt));
        end
        if (later.no_session - earlier.no_session + later.rx_frames - earlier.rx_frames != 1) begin
          meet_fail("SYN-ACK answered in CLOSED but counted neither kept nor NO_SESSION");
        end
      end else begin
        meet_fail($sformatf("RSTs:%s", meet_rst_text(sent)));
      end
    end else if (resp == RESP_OKAY) begin
      order = 1;
      if (later.state != TCP_CLOSED || sent.fins != 1) begin
        meet_fail($sformatf("state %0d and %0d FINs after CLOSE in ESTABLISHED", later.state, sent.fins));
      end
    end else begin
      order = -1;
      if (later.state != TCP_ESTABLISHED || sent.fins != 0) begin
        meet_fail($sformatf("state %0d and %0d FINs after CLOSE refused in SYN_SENT", later.state, sent.fins));
      end
    end
    if (sent.rsts.size() != 0 && command == COMMAND_CLOSE) meet_fail($sformatf("RSTs:%s", meet_rst_text(sent)));

    if (exchange.errors != exchange_errors) meet_fail($sformatf("%0d exchange violations", exchange.errors - exchange_errors));

    meet_close_down();
    meet_done(taken, $sformatf("taken at offset %0d, %s, snd_nxt %08h in SYN_SENT, states %s, RSTs:%s, %0d pure ACKs, %0d kept, %0d NO_SESSION, %s",
                                taken, resp == RESP_OKAY ? "OKAY" : "SLVERR", syn_sent.snd_nxt, path,
                                meet_rst_text(sent), sent.pure_acks, later.rx_frames - earlier.rx_frames,
                                later.no_session - earlier.no_session, order > 0 ? "segment first" : "command first"), order);
  endtask

  // Part c: CONNECT against a late segment of the connection before
  task automatic meet_old_segment(input meet_old_e kind, input int offset);
    tmq_oe_exchange_pkg::byte_q payload;
    meet_view_t earlier;
    meet_view_t later;
    meet_sent_t sent;
    logic [31:0] old_iss;
    logic [31:0] iss;
    logic [31:0] old_seq;
    logic [31:0] segment_ack;
    logic [ 7:0] flags;
    logic [ 1:0] resp;
    longint      handshake;
    longint      mark;
    longint      frames_before;
    int          ticket;
    int          taken;
    int          order;
    int unsigned rx_kept;
    int unsigned no_session;
    int unsigned exchange_errors;
    string       path = "";

    exchange_errors = exchange.errors;
    meet_case = $sformatf("CONNECT meets %s, offset %0d", meet_old_name(kind), offset);
    meet_case_errors = 0;
    meet_case_start = cycle;

    // Old connection, ended by ABORT
    old_iss = BLOCK_ISS_BASE + 32'(meet_attempts) * 32'h0001_0000 + 32'h0000_0300;
    iss = old_iss + 32'h0080_0000;
    write_ok(session_address(0, SESSION_ISS), old_iss);
    connect(0, 1'b0);
    model.iss[0] = old_iss;
    old_seq = exchange.snd_nxt[0];
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_ABORT, RESP_OKAY, "ABORT");
    meet_close_down();
    write_ok(session_address(0, SESSION_ISS), iss);
    meet_read_view(earlier);

    // Hold the exchange's answers past the attempt, so that the new connection synchronizes late
    exchange.downlink.delay_min = 80;
    exchange.downlink.delay_max = 80;
    mark = exchange.now;
    frames_before = u_rx.frames_driven;
    meet_place(COMMAND_CONNECT, offset, handshake, ticket);
    case (kind)
      MEET_OLD_ACK: exchange.send_frame(meet_frame(old_seq, old_iss + 1, tmq_oe_exchange_pkg::FLAG_ACK, 16'd2048, payload));
      MEET_OLD_DATA: begin
        payload = tmq_oe_exchange_pkg::zero_message(8, tmq_oe_exchange_pkg::TYPE_HEARTBEAT);
        exchange.send_frame(meet_frame(old_seq, old_iss + 1, tmq_oe_exchange_pkg::FLAG_ACK, 16'd2048, payload));
      end
      MEET_OLD_FIN: begin
        flags = tmq_oe_exchange_pkg::FLAG_FIN | tmq_oe_exchange_pkg::FLAG_ACK;
        exchange.send_frame(meet_frame(old_seq, old_iss + 1, flags, 16'd2048, payload));
      end
      default: exchange.send_frame(meet_frame(old_seq - 1, 32'd0, tmq_oe_exchange_pkg::FLAG_SYN, 16'd2048, payload, 1460));
    endcase
    meet_settle_placement(ticket, frames_before, resp, taken);
    model.iss[0] = iss;
    segment_ack = u_rx.last_ack;
    if (resp != RESP_OKAY) meet_fail($sformatf("CONNECT answered %0d", resp));
    meet_watch(300, path);
    exchange.downlink.delay_min = 0;
    exchange.downlink.delay_max = 0;
    tcp_wait_state(0, TCP_ESTABLISHED, 1000, meet_case);
    meet_read_view(later);
    sent = meet_sent_since(mark);
    rx_kept = later.rx_frames - earlier.rx_frames;
    no_session = later.no_session - earlier.no_session;
    order = no_session != 0 ? 1 : -1;

    // One SYN at the new ISS, and the old segment answered by its own rules
    if (sent.syns != 1 || sent.syn_seq != iss) meet_fail($sformatf("%0d SYNs, first at %08h, ISS %08h", sent.syns, sent.syn_seq, iss));
    if (later.rst_sent - earlier.rst_sent != sent.rsts.size()) begin
      meet_fail($sformatf("RST_SENT grew by %0d, %0d RSTs reached the exchange", later.rst_sent - earlier.rst_sent,
                           sent.rsts.size()));
    end
    if (no_session > 1) meet_fail($sformatf("%0d NO_SESSION drops", no_session));
    if (kind == MEET_OLD_SYN) begin
      if (no_session == 1 && (sent.rsts.size() != 1 || sent.rsts[0].seq != 0 || sent.rsts[0].ack != old_seq)) begin
        meet_fail($sformatf("SYN met in CLOSED drew RSTs:%s%s", meet_rst_text(sent),
                             sent.rsts.size() != 0 ? $sformatf(" acknowledging %08h", sent.rsts[0].ack) : ""));
      end
      if (no_session == 0 && sent.rsts.size() != 0) meet_fail($sformatf("SYN met in SYN_SENT drew RSTs:%s", meet_rst_text(sent)));
    end else begin
      if (sent.rsts.size() != 1 || sent.rsts[0].seq != segment_ack) begin
        meet_fail($sformatf("RSTs:%s, expected one at %08h", meet_rst_text(sent), segment_ack));
      end
    end
    if (later.snd_una != iss + 1 || later.rcv_nxt != exchange.snd_nxt[0]) begin
      meet_fail($sformatf("snd_una %08h, rcv_nxt %08h in the new connection", later.snd_una, later.rcv_nxt));
    end
    if (later.heartbeats_in != earlier.heartbeats_in) meet_fail("the old data was decoded");
    if (exchange.errors != exchange_errors) meet_fail($sformatf("%0d exchange violations", exchange.errors - exchange_errors));

    meet_close_down();
    meet_done(taken, $sformatf("taken at offset %0d, states %s, %0d kept, %0d NO_SESSION, RSTs:%s, %s", taken,
                                path, rx_kept, no_session, meet_rst_text(sent),
                                order > 0 ? "met in CLOSED" : "met in SYN_SENT"), order);
  endtask

  // Sweep one part and list what failed: a command against every segment kind, CONNECT followed
  // by a command, or CONNECT against old segments
  task automatic meet_sweep(input string part, input logic [31:0] command = COMMAND_ABORT);
    watchdog(40_000_000);
    setup_block();
    tcp_timers(MEET_RTO);
    set_instruments(0, 8, 1);
    exchange.window_limit[0] = int'(MEET_PEER_WINDOW_CAP);
    exchange.reading_paused[0] = 1'b1;
    exchange.ack_delay = 1_000_000;
    meet_calibrate();

    if (part == "command") begin
      write_ok(session_address(0, SESSION_ISS), BLOCK_ISS_BASE);
      for (int kind = MEET_ACK; kind <= MEET_SYN; kind++) begin
        for (int outstanding = 1; outstanding >= 0; outstanding--) begin
          for (int offset = -MEET_OFFSET; offset <= MEET_OFFSET; offset++) begin
            meet_command_attempt(command, meet_kind_e'(kind), outstanding[0], offset);
          end
        end
      end
    end
    if (part == "connect_then") begin
      write_ok(ADDR_RTO_INITIAL, 32'(TCP_RTO));
      write_ok(ADDR_RTO_MAX, 32'(4 * TCP_RTO));
      for (int answering = 0; answering < 2; answering++) begin
        for (int gap = 1; gap <= 10; gap++) begin
          meet_connect_then(COMMAND_ABORT, answering[0], gap);
          meet_connect_then(COMMAND_CLOSE, answering[0], gap);
        end
      end
      exchange.ignore_syns[0] = 0;
      for (int offset = -MEET_OFFSET; offset <= MEET_OFFSET; offset++) begin
        meet_connect_meets_answer(COMMAND_ABORT, offset);
        meet_connect_meets_answer(COMMAND_CLOSE, offset);
      end
    end
    if (part == "old") begin
      for (int kind = MEET_OLD_ACK; kind <= MEET_OLD_SYN; kind++) begin
        for (int offset = -MEET_OFFSET; offset <= MEET_OFFSET; offset++) begin
          meet_old_segment(meet_old_e'(kind), offset);
        end
      end
    end

    // Leave the exchange as the final checks expect it
    exchange.reading_paused[0] = 1'b0;
    exchange.ack_delay = 0;
    exchange.window_limit[0] = -1;
    foreach (meet_offsets_seen[offset]) note($sformatf("meet: %0d attempts taken at offset %0d", meet_offsets_seen[offset], offset));
    note($sformatf("meet: %0d attempts, %0d failed, %0d refused, %0d segment first, %0d command first",
                   meet_attempts, meet_failed, meet_refused, meet_segment_first, meet_command_first));
    foreach (meet_failures[k]) note($sformatf("meet: failed: %s", meet_failures[k]));
  endtask

  // One test a part, so that the parts run side by side
  task automatic test_abort_meets_segments();
    meet_sweep("command", COMMAND_ABORT);
  endtask
  `OE_TEST("oe_abort_meets_segments", test_abort_meets_segments)

  task automatic test_close_meets_segments();
    meet_sweep("command", COMMAND_CLOSE);
  endtask
  `OE_TEST("oe_close_meets_segments", test_close_meets_segments)

  task automatic test_orders_on_meets_segments();
    meet_sweep("command", COMMAND_ORDERS_ON);
  endtask
  `OE_TEST("oe_orders_on_meets_segments", test_orders_on_meets_segments)

  task automatic test_orders_off_meets_segments();
    meet_sweep("command", COMMAND_ORDERS_OFF);
  endtask
  `OE_TEST("oe_orders_off_meets_segments", test_orders_off_meets_segments)

  task automatic test_connect_then_command();
    meet_sweep("connect_then");
  endtask
  `OE_TEST("oe_connect_then_command", test_connect_then_command)

  task automatic test_connect_meets_old_segments();
    meet_sweep("old");
  endtask
  `OE_TEST("oe_connect_meets_old_segments", test_connect_meets_old_segments)
