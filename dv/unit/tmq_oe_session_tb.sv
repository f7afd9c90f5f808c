// Order-entry session unit testbench

module tmq_oe_session_tb;
  import tmq_oe_pkg::*;

  localparam int unsigned PERIOD = 10;
  localparam int unsigned SESSIONS = 2;
  localparam int unsigned TX_RING = 256;
  localparam int unsigned RX_RING = 1024;
  localparam int unsigned SWEEP_CYCLES = 12;
  localparam int unsigned FLUSH_DELAY = 4;
  localparam int unsigned SUMMARY_GAP = 9;

  // Timer settings of every case, in ticks of DIVIDER cycles
  localparam int unsigned DIVIDER = 4;
  localparam int unsigned RTO_INITIAL = 8;
  localparam int unsigned RTO_MAX = 32;
  localparam int unsigned RETRY_LIMIT = 2;
  localparam int unsigned DELAYED_ACK = 3;
  localparam int unsigned PERSIST = 6;
  localparam int unsigned TIME_WAIT = 10;

  // Cycles between a timer's start and its expiry being visible, beyond whole ticks
  localparam int unsigned TIMER_SLACK = 6;

  localparam cfg_t CFG = '{
      instruments: 64,
      sessions: SESSIONS,
      tx_ring_bytes: TX_RING,
      rx_ring_bytes: RX_RING,
      queue_depth: 8,
      report_depth: 8,
      verdict_depth: 8,
      software_depth: 8
  };

  // Session 0 wraps its sequence space soon after the SYN, session 1 does not
  localparam logic [SEQ_W-1:0] ISS[SESSIONS] = '{32'hFFFF_FFF0, 32'h0000_1233};
  localparam logic [SEQ_W-1:0] IRS[SESSIONS] = '{32'h7000_0000, 32'hFFFF_FFFA};
  localparam logic [15:0] MSS_REGISTER[SESSIONS] = '{16'd1460, 16'd40};
  localparam logic [15:0] PEER_WINDOW = 16'd2000;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [SESSION_W-1:0] session_t;

  typedef enum int unsigned {
    WANT_RST,
    WANT_SYN,
    WANT_ACK,
    WANT_RETRANSMIT,
    WANT_FIN,
    WANT_DATA,
    WANT_PROBE
  } want_e;

  localparam logic [5:0] FLAG_FIN = 6'(1 << TCP_FIN);
  localparam logic [5:0] FLAG_SYN = 6'(1 << TCP_SYN);
  localparam logic [5:0] FLAG_RST = 6'(1 << TCP_RST);
  localparam logic [5:0] FLAG_ACK = 6'(1 << TCP_ACK);

  logic clk;
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  global_cfg_t global_cfg;
  session_cfg_t [MAX_SESSIONS-1:0] session_cfg;
  logic command_valid;
  session_t command_session;
  command_e command;
  segment_summary_t summary;
  segment_start_t segment_start;
  segment_end_t segment_end;
  session_want_t [SESSIONS-1:0] want;
  session_receive_t [SESSIONS-1:0] receive;
  session_status_t [MAX_SESSIONS-1:0] status;
  logic [SESSIONS-1:0] decode_start;
  logic [SESSIONS-1:0][SEQ_W-1:0] committed;
  logic [SESSIONS-1:0][SEQ_W-1:0] consumed;
  logic [SESSIONS-1:0] decode_idle;
  logic [SESSIONS-1:0] protocol_error;
  logic [SESSIONS-1:0] queue_empty;
  sendq_status_t [SESSIONS-1:0] tx_status;
  logic heartbeat_valid;
  logic heartbeat_ready;
  session_t heartbeat_session;
  logic [SESSIONS-1:0] orders_off;
  logic [SESSIONS-1:0] loss;
  logic [SESSIONS-1:0] flush_done;
  logic [SESSIONS-1:0] orders_open;
  logic [SESSIONS-1:0] sweep_request;
  logic [SESSIONS-1:0] sweep_busy;
  logic [COUNTERS-1:0][COUNT_STEP_W-1:0] count_step;

  // Bench state
  int passed;
  int failed;
  int case_errors;
  string case_name;
  longint cycle;
  int unsigned starts_seen[SESSIONS];
  int unsigned losses_seen[SESSIONS];
  int unsigned orders_off_seen[SESSIONS];
  int unsigned sweeps_seen[SESSIONS];
  int unsigned alerts_seen[SESSIONS];
  int unsigned heartbeats_seen[SESSIONS];
  int unsigned duplicates_seen;
  int unsigned foreign_steps;
  int unsigned rx_bytes_seen;
  longint sweep_cycle[SESSIONS];
  longint flush_cycle[SESSIONS];
  bit drain[SESSIONS];
  int unsigned sweep_left[SESSIONS];
  int unsigned flush_left[SESSIONS];

  tmq_oe_session #(
      .CFG(CFG)
  ) dut (
      .clk                (clk),
      .rst_ni             (rst_n),
      .global_cfg_i       (global_cfg),
      .session_cfg_i      (session_cfg),
      .command_valid_i    (command_valid),
      .command_session_i  (command_session),
      .command_i          (command),
      .summary_i          (summary),
      .segment_start_i    (segment_start),
      .segment_end_i      (segment_end),
      .want_o             (want),
      .receive_o          (receive),
      .status_o           (status),
      .decode_start_o     (decode_start),
      .committed_o        (committed),
      .consumed_i         (consumed),
      .decode_idle_i      (decode_idle),
      .protocol_error_i   (protocol_error),
      .queue_empty_i      (queue_empty),
      .tx_status_i        (tx_status),
      .heartbeat_valid_o  (heartbeat_valid),
      .heartbeat_ready_i  (heartbeat_ready),
      .heartbeat_session_o(heartbeat_session),
      .orders_off_o       (orders_off),
      .loss_o             (loss),
      .flush_done_i       (flush_done),
      .orders_open_o      (orders_open),
      .sweep_request_o    (sweep_request),
      .sweep_busy_i       (sweep_busy),
      .count_step_o       (count_step)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  // Stand in for the send queue, the orders unit and the decoder
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done = '0;
      sweep_busy = '0;
      consumed   = '0;
      for (int s = 0; s < SESSIONS; s++) begin
        sweep_left[s] = 0;
        flush_left[s] = 0;
      end
    end else begin
      cycle++;
      flush_done = '0;
      for (int s = 0; s < SESSIONS; s++) begin
        if (decode_start[s]) begin
          starts_seen[s]++;
          consumed[s] = '0;
        end else if (drain[s]) begin
          consumed[s] = committed[s];
        end
        if (loss[s]) begin
          losses_seen[s]++;
          flush_left[s] = FLUSH_DELAY;
        end else if (flush_left[s] != 0) begin
          flush_left[s]--;
          if (flush_left[s] == 0) begin
            flush_done[s]  = 1'b1;
            flush_cycle[s] = cycle;
          end
        end
        if (orders_off[s]) begin
          orders_off_seen[s]++;
        end
        if (status[s].alert) begin
          alerts_seen[s]++;
        end
        if (sweep_left[s] != 0) begin
          sweep_left[s]--;
          sweep_busy[s] = sweep_left[s] != 0;
        end
        if (sweep_request[s]) begin
          sweeps_seen[s]++;
          sweep_cycle[s] = cycle;
          sweep_left[s]  = SWEEP_CYCLES;
          sweep_busy[s]  = 1'b1;
        end
      end
      if (heartbeat_valid && heartbeat_ready) begin
        if (int'(heartbeat_session) < SESSIONS) begin
          heartbeats_seen[int'(heartbeat_session)]++;
        end else begin
          foreign_steps++;
        end
      end
      for (int i = 0; i < COUNTERS; i++) begin
        if (i == COUNT_DUPLICATE_ACKS) begin
          duplicates_seen += int'(count_step[i]);
        end else if (i == COUNT_RX_BYTES) begin
          rx_bytes_seen += int'(count_step[i]);
        end else if (count_step[i] != '0) begin
          foreign_steps++;
        end
      end
    end
  end

  // Case bookkeeping
  task automatic expect_that(input bit condition, input string what);
    if (!condition) begin
      case_errors++;
      $display("  FAIL %s, cycle %0d: %s", case_name, cycle, what);
    end
  endtask

  task automatic begin_case(input string name);
    case_name   = name;
    case_errors = 0;
    $display("test: %s", name);
    reset_unit();
  endtask

  task automatic end_case();
    expect_that(foreign_steps == 0, "a counter other than DUPLICATE_ACKS and RX_BYTES stepped");
    if (case_errors == 0) begin
      passed++;
      $display("test: %s passed", case_name);
    end else begin
      failed++;
      $display("test: %s FAILED with %0d errors", case_name, case_errors);
    end
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Reset with the case settings and every session closed
  task automatic reset_unit();
    rst_n = 1'b0;
    command_valid = 1'b0;
    command_session = '0;
    command = COMMAND_NONE;
    summary = '0;
    segment_start = '0;
    segment_end = '0;
    protocol_error = '0;
    decode_idle = '0;
    queue_empty = '1;
    tx_status = '0;
    heartbeat_ready = 1'b1;
    global_cfg = '0;
    global_cfg.tick_divider = TICK_W'(DIVIDER);
    global_cfg.rto_initial = TICK_W'(RTO_INITIAL);
    global_cfg.rto_max = TICK_W'(RTO_MAX);
    global_cfg.retry_limit = 8'(RETRY_LIMIT);
    global_cfg.delayed_ack = TICK_W'(DELAYED_ACK);
    global_cfg.persist = TICK_W'(PERSIST);
    global_cfg.heartbeat_idle = '0;
    global_cfg.time_wait = TICK_W'(TIME_WAIT);
    session_cfg = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      session_cfg[s].iss = ISS[s];
      session_cfg[s].mss = MSS_REGISTER[s];
      starts_seen[s] = 0;
      losses_seen[s] = 0;
      orders_off_seen[s] = 0;
      sweeps_seen[s] = 0;
      alerts_seen[s] = 0;
      heartbeats_seen[s] = 0;
      sweep_cycle[s] = 0;
      flush_cycle[s] = 0;
      drain[s] = 1'b1;
    end
    duplicates_seen = 0;
    foreign_steps   = 0;
    rx_bytes_seen   = 0;
    idle(3);
    rst_n = 1'b1;
    idle(2);
  endtask

  // Drive the unit's inputs for one cycle each
  task automatic issue(input int s, input command_e code);
    command_valid = 1'b1;
    command_session = session_t'(s);
    command = code;
    @(negedge clk);
    command_valid = 1'b0;
    command = COMMAND_NONE;
  endtask

  // A received segment, followed by the gap of a minimum frame
  task automatic receive_segment(input int s, input logic [5:0] flags, input seq_t seq,
                                 input seq_t ack, input logic [15:0] window,
                                 input int unsigned length, input int unsigned kept,
                                 input bit acceptable, input int unsigned gap = SUMMARY_GAP);
    summary = '0;
    summary.valid = 1'b1;
    summary.session = session_t'(s);
    summary.flags = flags;
    summary.seq = seq;
    summary.ack = ack;
    summary.window = window;
    summary.length = 16'(length);
    summary.kept = 16'(kept);
    summary.acceptable = acceptable;
    @(negedge clk);
    summary = '0;
    idle(gap);
  endtask

  task automatic receive_syn_ack(input int s, input logic [15:0] window, input bit mss_valid,
                                 input logic [15:0] mss);
    summary = '0;
    summary.valid = 1'b1;
    summary.session = session_t'(s);
    summary.flags = FLAG_SYN | FLAG_ACK;
    summary.seq = IRS[s];
    summary.ack = ISS[s] + 1;
    summary.window = window;
    summary.acceptable = 1'b1;
    summary.mss_valid = mss_valid;
    summary.mss = mss;
    @(negedge clk);
    summary = '0;
    idle(SUMMARY_GAP);
  endtask

  // A pure ACK of the peer at its next sequence number
  task automatic peer_ack(input int s, input seq_t ack, input logic [15:0] window);
    receive_segment(s, FLAG_ACK, status[s].rcv_nxt, ack, window, 0, 0, 1'b1);
  endtask

  task automatic start_segment(input int s, input segment_kind_e kind, input seq_t seq,
                               input int unsigned length, input logic [5:0] flags);
    segment_start = '0;
    segment_start.valid = 1'b1;
    segment_start.session = session_t'(s);
    segment_start.kind = kind;
    segment_start.seq = seq;
    segment_start.length = 16'(length);
    segment_start.flags = flags;
    @(negedge clk);
    segment_start = '0;
  endtask

  task automatic end_segment(input int s, input bit commit);
    segment_end = '0;
    segment_end.valid = 1'b1;
    segment_end.session = session_t'(s);
    segment_end.commit = commit;
    @(negedge clk);
    segment_end = '0;
  endtask

  // A whole frame of the given beats, the way the transmit unit sends it
  task automatic send_segment(input int s, input segment_kind_e kind, input seq_t seq,
                              input int unsigned length, input logic [5:0] flags, input bit commit);
    start_segment(s, kind, seq, length, flags);
    idle(7 + length / 8);
    end_segment(s, commit);
  endtask

  // Wants and waits
  function automatic bit wanted(input int s, input want_e what);
    case (what)
      WANT_RST: return want[s].rst;
      WANT_SYN: return want[s].syn;
      WANT_ACK: return want[s].ack;
      WANT_RETRANSMIT: return want[s].retransmit;
      WANT_FIN: return want[s].fin;
      WANT_DATA: return want[s].data;
      default: return want[s].probe;
    endcase
  endfunction

  // Cycles until the want is raised, or -1 past the limit
  task automatic wait_want(input int s, input want_e what, input int unsigned limit,
                           output int waited);
    waited = -1;
    for (int unsigned i = 0; i <= limit; i++) begin
      if (wanted(s, what)) begin
        waited = int'(i);
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic expect_want_within(input int s, input want_e what, input int unsigned limit,
                                    input string label);
    int waited;
    wait_want(s, what, limit, waited);
    expect_that(waited >= 0, $sformatf(
                "%s: %s not wanted within %0d cycles", label, what.name(), limit));
  endtask

  // A timer expiry seen after at least low and at most high cycles
  task automatic expect_want_between(input int s, input want_e what, input int unsigned low,
                                     input int unsigned high, input string label);
    int waited;
    wait_want(s, what, high, waited);
    expect_that(
        waited >= int'(low) && waited <= int'(high), $sformatf(
        "%s: %s after %0d cycles, expected %0d to %0d", label, what.name(), waited, low, high));
  endtask

  task automatic expect_state_within(input int s, input tcp_state_e state, input int unsigned limit,
                                     input string label);
    for (int unsigned i = 0; i <= limit; i++) begin
      if (status[s].state == state) begin
        return;
      end
      @(negedge clk);
    end
    expect_that(1'b0, $sformatf(
                "%s: state %s, expected %s", label, status[s].state.name(), state.name()));
  endtask

  // Cycles of a timer of the given ticks, counted from its start
  function automatic int unsigned ticks(input int unsigned count);
    return count * DIVIDER;
  endfunction

  // Expected MSS: the register (at least 64) against the peer's option or 536, on words
  function automatic logic [15:0] expected_mss(input int s, input bit mss_valid,
                                               input logic [15:0] mss);
    int unsigned limit;
    int unsigned peer;
    limit = MSS_REGISTER[s] < 64 ? 64 : int'(MSS_REGISTER[s]);
    peer  = mss_valid ? int'(mss) : MSS_DEFAULT;
    if (peer < limit) begin
      limit = peer;
    end
    limit = limit & ~32'd7;
    return 16'(limit < 64 ? 64 : limit);
  endfunction

  function automatic int unsigned expected_new_limit(input int s);
    int unsigned window_room;
    int unsigned ring_room;
    int signed   outstanding;
    outstanding = int'(status[s].snd_max - status[s].snd_una);
    window_room = int'(status[s].peer_window) > outstanding ? int'(status[s].peer_window) - outstanding : 0;
    ring_room = int'(TX_RING) - outstanding;
    return window_room < ring_room ? window_room : ring_room;
  endfunction

  // Open a session: CONNECT, the SYN, the SYN-ACK and the ACK that answers it
  task automatic open_session(input int s, input logic [15:0] window, input bit mss_valid,
                              input logic [15:0] mss);
    issue(s, COMMAND_CONNECT);
    expect_want_within(s, WANT_SYN, 4, "open");
    expect_that(want[s].snd_nxt == ISS[s], "SYN at the ISS");
    send_segment(s, SEGMENT_SYN, ISS[s], 0, FLAG_SYN, 1'b1);
    receive_syn_ack(s, window, mss_valid, mss);
    expect_state_within(s, TCP_ESTABLISHED, 4, "SYN-ACK");
    expect_want_within(s, WANT_ACK, 4, "ACK of the SYN-ACK");
    send_segment(s, SEGMENT_ACK, want[s].snd_nxt, 0, FLAG_ACK, 1'b1);
    idle(2);
  endtask

  // Send new data of the given length at snd_max and commit it
  task automatic send_data(input int s, input int unsigned length);
    seq_t start;
    expect_want_within(s, WANT_DATA, 8, "new data");
    expect_that(int'(want[s].new_limit) >= int'(length), $sformatf(
                "new limit %0d below %0d", want[s].new_limit, length));
    start = want[s].snd_max;
    send_segment(s, SEGMENT_DATA, start, length, FLAG_ACK, 1'b1);
    idle(3);
    expect_that(status[s].snd_max == start + length, $sformatf(
                "snd_max %08h after a commit of %0d at %08h", status[s].snd_max, length, start));
  endtask

  // Retransmission from snd_nxt of the given length, committed
  task automatic resend(input int s, input int unsigned length);
    send_segment(s, SEGMENT_RETRANSMIT, want[s].snd_nxt, length, FLAG_ACK, 1'b1);
    idle(3);
  endtask

  // Watch the session-end sequence to its alert
  task automatic expect_session_end(input int s, input session_error_e error, input string label);
    expect_state_within(s, TCP_CLOSED, 6, label);
    expect_that(status[s].last_error == error, $sformatf(
                "%s: last error %s, expected %s", label, status[s].last_error.name(), error.name()
                ));
    expect_that(!orders_open[s], $sformatf("%s: orders still open", label));
    idle(2);
    expect_that(losses_seen[s] == 1, $sformatf("%s: %0d loss pulses", label, losses_seen[s]));
    expect_that(status[s].sweep_running, $sformatf("%s: sweep not shown running", label));
    idle(FLUSH_DELAY + SWEEP_CYCLES + 12);
    expect_that(sweeps_seen[s] == 1, $sformatf("%s: %0d sweep requests", label, sweeps_seen[s]));
    expect_that(sweep_cycle[s] > flush_cycle[s], $sformatf(
                "%s: sweep requested before the flush ended", label));
    expect_that(!status[s].sweep_running, $sformatf("%s: sweep still shown running", label));
    expect_that(alerts_seen[s] == 1, $sformatf("%s: %0d alerts", label, alerts_seen[s]));
  endtask

  // Cases

  task automatic case_handshake();
    begin_case("handshake");
    issue(0, COMMAND_CONNECT);
    expect_want_within(0, WANT_SYN, 4, "CONNECT");
    expect_that(status[0].state == TCP_SYN_SENT, "SYN_SENT after CONNECT");
    expect_that(
        status[0].snd_una == ISS[0] && status[0].snd_nxt == ISS[0] && status[0].snd_max == ISS[0],
        "send sequence at the ISS");
    expect_that(want[0].snd_nxt == ISS[0], "SYN sequence number");
    expect_that(want[0].ip_id == 16'd0, "first SYN identification 0");
    idle(1);
    expect_that(starts_seen[0] == 1, "decoder started at CONNECT");
    expect_that(receive[0].window == 16'(RX_RING), "window of an empty ring");
    send_segment(0, SEGMENT_SYN, ISS[0], 0, FLAG_SYN, 1'b1);
    expect_that(!want[0].syn, "SYN served");
    expect_that(want[0].ip_id == 16'd1, "identification after the SYN");
    receive_syn_ack(0, PEER_WINDOW, 1'b1, 16'd1460);
    expect_that(status[0].state == TCP_ESTABLISHED, "ESTABLISHED after the SYN-ACK");
    expect_that(status[0].rcv_nxt == IRS[0] + 1 && receive[0].rcv_nxt == IRS[0] + 1,
                "rcv_nxt = irs + 1");
    expect_that(
        status[0].snd_una == ISS[0] + 1 && status[0].snd_nxt == ISS[0] + 1 &&
                status[0].snd_max == ISS[0] + 1,
        "send sequence at ISS + 1");
    expect_that(status[0].peer_window == PEER_WINDOW, "peer window taken");
    expect_that(want[0].ack, "ACK owed for the SYN-ACK");
    expect_that(want[0].mss == expected_mss(0, 1'b1, 16'd1460), $sformatf("MSS %0d", want[0].mss));
    expect_that(receive[0].committed == '0, "nothing committed");
    expect_that(!orders_open[0], "orders closed before ORDERS_ON");
    send_segment(0, SEGMENT_ACK, want[0].snd_nxt, 0, FLAG_ACK, 1'b1);
    expect_that(!want[0].ack, "ACK served");
    issue(0, COMMAND_ORDERS_ON);
    idle(1);
    expect_that(orders_open[0] && status[0].orders_on, "orders open after ORDERS_ON");
    expect_want_within(0, WANT_DATA, 4, "data after the handshake");
    expect_that(int'(want[0].new_limit) == expected_new_limit(0), $sformatf(
                "new limit %0d", want[0].new_limit));
    expect_that(want[0].snd_max == ISS[0] + 1, "new data at ISS + 1");

    // Session 1: no MSS option, MSS register below 64
    open_session(1, 16'd600, 1'b0, 16'd0);
    expect_that(want[1].mss == expected_mss(1, 1'b0, 16'd0), $sformatf(
                "MSS %0d without an option", want[1].mss));
    expect_that(status[1].state == TCP_ESTABLISHED && status[0].state == TCP_ESTABLISHED,
                "both established");
    end_case();
  endtask

  task automatic case_syn_retry_limit();
    begin_case("syn_retry_limit");
    issue(1, COMMAND_CONNECT);
    expect_want_within(1, WANT_SYN, 4, "CONNECT");
    send_segment(1, SEGMENT_SYN, ISS[1], 0, FLAG_SYN, 1'b1);
    expect_want_between(1, WANT_SYN, ticks(RTO_INITIAL - 1) - 8, ticks(RTO_INITIAL) + TIMER_SLACK,
                        "first SYN retry");
    expect_that(want[1].ip_id == 16'd1, "identification counts the SYN");
    send_segment(1, SEGMENT_SYN, ISS[1], 0, FLAG_SYN, 1'b1);
    expect_want_between(1, WANT_SYN, ticks(2 * RTO_INITIAL - 1) - 8, ticks(2 * RTO_INITIAL
                        ) + TIMER_SLACK, "second SYN retry, doubled");
    send_segment(1, SEGMENT_SYN, ISS[1], 0, FLAG_SYN, 1'b1);
    for (int i = 0; i < int'(ticks(RTO_MAX)) + int'(TIMER_SLACK); i++) begin
      if (status[1].state == TCP_CLOSED) begin
        break;
      end
      @(negedge clk);
    end
    expect_that(status[1].state == TCP_CLOSED, "closed past the retry limit");
    expect_that(!want[1].rst && !want[1].syn, "no RST and no SYN past the SYN retry limit");
    expect_session_end(1, ERROR_SYN_RETRIES, "SYN retries");
    end_case();
  endtask

  // Back off four times, so that a doubling off by one tick adds up past the slack
  task automatic case_syn_backoff();
    int unsigned rto;
    begin_case("syn_backoff");
    global_cfg.retry_limit = 8'd4;
    global_cfg.rto_max = TICK_W'(200);
    issue(1, COMMAND_CONNECT);
    expect_want_within(1, WANT_SYN, 4, "CONNECT");
    rto = RTO_INITIAL;
    for (int retry = 1; retry <= 4; retry++) begin
      send_segment(1, SEGMENT_SYN, ISS[1], 0, FLAG_SYN, 1'b1);
      expect_want_between(1, WANT_SYN, ticks(rto - 1) - 8, ticks(rto) + TIMER_SLACK, $sformatf(
                          "SYN retry %0d after %0d ticks", retry, rto));
      rto = 2 * rto;
    end
    end_case();
  endtask

  task automatic case_syn_sent_rst();
    begin_case("syn_sent_rst");
    issue(0, COMMAND_CONNECT);
    expect_want_within(0, WANT_SYN, 4, "CONNECT");
    send_segment(0, SEGMENT_SYN, ISS[0], 0, FLAG_SYN, 1'b1);
    receive_segment(0, FLAG_RST, 32'h1234, 32'h0, 16'd0, 0, 0, 1'b0);
    expect_that(status[0].state == TCP_SYN_SENT, "RST without ACK dropped");
    receive_segment(0, FLAG_RST | FLAG_ACK, 32'h1234, ISS[0] + 5, 16'd0, 0, 0, 1'b0);
    expect_that(status[0].state == TCP_SYN_SENT, "RST with a wrong ACK dropped");
    expect_that(!want[0].rst, "no RST for an RST");
    receive_segment(0, FLAG_RST | FLAG_ACK, 32'h1234, ISS[0] + 1, 16'd0, 0, 0, 1'b0);
    expect_session_end(0, ERROR_RESET, "RST in SYN_SENT");
    end_case();
  endtask

  task automatic case_syn_ack_bad_ack();
    begin_case("syn_ack_bad_ack");
    issue(0, COMMAND_CONNECT);
    expect_want_within(0, WANT_SYN, 4, "CONNECT");
    send_segment(0, SEGMENT_SYN, ISS[0], 0, FLAG_SYN, 1'b1);
    receive_segment(0, FLAG_SYN | FLAG_ACK, IRS[0], ISS[0] + 9, PEER_WINDOW, 0, 0, 1'b1);
    expect_that(status[0].state == TCP_SYN_SENT, "state kept");
    expect_that(want[0].rst && want[0].rst_seq == ISS[0] + 9 && !want[0].rst_with_ack,
                "RST at the segment's ACK, without ACK");
    send_segment(0, SEGMENT_RST, ISS[0] + 9, 0, FLAG_RST, 1'b1);
    expect_that(!want[0].rst, "RST served");
    expect_want_between(0, WANT_SYN, 0, ticks(RTO_INITIAL) + TIMER_SLACK, "SYN timer kept running");
    end_case();
  endtask

  task automatic case_data_acked();
    begin_case("data_acked");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    issue(0, COMMAND_ORDERS_ON);
    expect_want_within(0, WANT_DATA, 4, "data");
    start_segment(0, SEGMENT_DATA, want[0].snd_max, 24, FLAG_ACK);
    idle(1);
    expect_that(!want[0].data, "no new data offered while a frame is open");
    idle(8);
    end_segment(0, 1'b1);
    idle(2);
    expect_that(status[0].snd_max == ISS[0] + 25 && status[0].snd_nxt == ISS[0] + 25,
                "24 bytes committed");
    expect_that(status[0].snd_una == ISS[0] + 1, "nothing acknowledged yet");
    peer_ack(0, ISS[0] + 17, PEER_WINDOW);
    expect_that(status[0].snd_una == ISS[0] + 17, "snd_una on a mid-word ACK");
    expect_that(int'(want[0].new_limit) == expected_new_limit(0), $sformatf(
                "new limit %0d", want[0].new_limit));
    peer_ack(0, ISS[0] + 25, PEER_WINDOW);
    expect_that(status[0].snd_una == ISS[0] + 25, "everything acknowledged");
    idle(ticks(RTO_INITIAL) + TIMER_SLACK);
    expect_that(!want[0].retransmit && status[0].snd_nxt == ISS[0] + 25,
                "no timeout once all is acknowledged");
    expect_that(int'(want[0].new_limit) == expected_new_limit(0),
                "new limit with nothing outstanding");

    // An aborted segment takes no sequence space
    start_segment(0, SEGMENT_DATA, want[0].snd_max, 16, FLAG_ACK);
    idle(8);
    end_segment(0, 1'b0);
    idle(3);
    expect_that(status[0].snd_max == ISS[0] + 25 && status[0].snd_nxt == ISS[0] + 25,
                "abort commits nothing");
    expect_want_within(0, WANT_DATA, 4, "data again after an abort");
    end_case();
  endtask

  task automatic case_duplicate_acks();
    seq_t ack;
    begin_case("duplicate_acks");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    send_data(0, 16);
    ack = status[0].snd_una;

    // Not duplicates: a changed window, and a segment with data
    peer_ack(0, ack, PEER_WINDOW - 16'd8);
    receive_segment(0, FLAG_ACK, status[0].rcv_nxt, ack, PEER_WINDOW - 16'd8, 8, 8, 1'b1);
    expect_that(duplicates_seen == 0, "no duplicates counted for a window change or data");

    // Counterexample: the third duplicate ACK meets a frame on the wire
    expect_want_within(0, WANT_DATA, 4, "second segment");
    start_segment(0, SEGMENT_DATA, want[0].snd_max, 8, FLAG_ACK);
    for (int i = 0; i < 3; i++) begin
      summary = '0;
      summary.valid = 1'b1;
      summary.session = 0;
      summary.flags = FLAG_ACK;
      summary.seq = status[0].rcv_nxt;
      summary.ack = ack;
      summary.window = PEER_WINDOW - 16'd8;
      summary.acceptable = 1'b1;
      @(negedge clk);
      summary = '0;
      idle(SUMMARY_GAP);
    end
    expect_that(duplicates_seen == 3, $sformatf("%0d duplicates counted", duplicates_seen));
    end_segment(0, 1'b1);
    for (int i = 0; i < 6; i++) begin
      expect_that(status[0].snd_nxt != ISS[0] + 25,
                  "commit advanced snd_nxt past a pending move back");
      @(negedge clk);
    end
    expect_that(status[0].snd_max == ISS[0] + 25, "the frame on the wire committed");
    expect_that(status[0].snd_nxt == ISS[0] + 1, "snd_nxt back to snd_una's word at the boundary");
    expect_want_within(0, WANT_RETRANSMIT, 6, "go-back-N resend");
    expect_that(!want[0].data, "no new data during a resend");
    expect_that(want[0].retransmit_limit == 16'd24, $sformatf(
                "retransmit limit %0d", want[0].retransmit_limit));
    resend(0, 24);
    expect_that(status[0].snd_nxt == ISS[0] + 25, "snd_nxt after the resend");
    expect_that(status[0].retransmissions == 1, "one retransmission counted");
    expect_want_within(0, WANT_DATA, 6, "new data after the resend");
    end_case();
  endtask

  task automatic case_timeout_doubling();
    int waited;
    begin_case("timeout_doubling");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    send_data(0, 8);
    expect_want_between(0, WANT_RETRANSMIT, ticks(RTO_INITIAL - 1) - 8, ticks(RTO_INITIAL
                        ) + TIMER_SLACK, "first timeout");
    expect_that(status[0].snd_nxt == ISS[0] + 1, "snd_nxt back at the first timeout");
    resend(0, 8);
    expect_that(status[0].snd_nxt == ISS[0] + 9, "resent");
    wait_want(0, WANT_RETRANSMIT, ticks(2 * RTO_INITIAL) + TIMER_SLACK, waited);
    expect_that(waited >= int'(ticks(2 * RTO_INITIAL - 1)) - 24, $sformatf(
                "second timeout after %0d cycles", waited));
    expect_that(waited >= 0, "second timeout, doubled");
    resend(0, 8);
    for (int i = 0; i < int'(ticks(4 * RTO_INITIAL)) + int'(TIMER_SLACK); i++) begin
      if (status[0].state == TCP_CLOSED) begin
        break;
      end
      expect_that(!want[0].retransmit, "no third resend past the retry limit");
      @(negedge clk);
    end
    expect_that(
        want[0].rst && want[0].rst_seq == ISS[0] + 9 && want[0].rst_with_ack &&
                want[0].rst_ack == IRS[0] + 1,
        "RST at snd_nxt with ACK past the retry limit");
    expect_session_end(0, ERROR_RETRIES, "retry limit");
    end_case();
  endtask

  task automatic case_window_update();
    seq_t next;
    begin_case("window_update");

    // Session 1: MSS 64, so the threshold is 64 bytes
    open_session(1, 16'd600, 1'b0, 16'd0);
    drain[1] = 1'b0;
    next = status[1].rcv_nxt;
    receive_segment(1, FLAG_ACK, next, status[1].snd_una, 16'd600, 1000, 1000, 1'b1, 4);
    expect_that(status[1].rcv_nxt == next + 1000 && receive[1].rcv_nxt == next + 1000,
                "rcv_nxt over the payload");
    expect_that(committed[1] == 32'd1000 && receive[1].committed == 32'd1000,
                "1000 bytes committed");
    expect_that(receive[1].window == 16'd24, $sformatf(
                "window %0d after 1000 bytes", receive[1].window));
    expect_that(!want[1].ack, "delayed ACK, not at once");
    expect_want_between(1, WANT_ACK, 0, ticks(DELAYED_ACK) + TIMER_SLACK, "delayed ACK expiry");
    send_segment(1, SEGMENT_ACK, want[1].snd_nxt, 0, FLAG_ACK, 1'b1);
    consumed[1] = 32'd32;
    idle(4);
    expect_that(receive[1].window == 16'd56 && !want[1].ack, "window 56 owes nothing");
    consumed[1] = 32'd40;
    expect_want_within(1, WANT_ACK, 4, "window update at 64");
    expect_that(receive[1].window == 16'd64, "window 64");

    // Counterexample: a receive ring smaller than the MSS
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    drain[0] = 1'b0;
    next = status[0].rcv_nxt;
    receive_segment(0, FLAG_ACK, next, status[0].snd_una, PEER_WINDOW, 1024, 1024, 1'b1);
    expect_that(receive[0].window == 16'd0, "ring full");
    expect_want_within(0, WANT_ACK, ticks(DELAYED_ACK) + TIMER_SLACK, "delayed ACK");
    send_segment(0, SEGMENT_ACK, want[0].snd_nxt, 0, FLAG_ACK, 1'b1);
    consumed[0] = 32'd1016;
    idle(4);
    expect_that(!want[0].ack, "window 1016 owes nothing");
    consumed[0] = 32'd1024;
    expect_want_within(0, WANT_ACK, 4, "window update at the ring size");
    end_case();
  endtask

  task automatic case_delayed_ack();
    seq_t next;
    begin_case("delayed_ack");

    // Session 1 has a threshold of 64 bytes, so a drained ring owes no window update here
    open_session(1, 16'd600, 1'b0, 16'd0);
    next = status[1].rcv_nxt;
    receive_segment(1, FLAG_ACK, next, status[1].snd_una, 16'd600, 16, 16, 1'b1, 4);
    expect_that(!want[1].ack, "no ACK at once");
    expect_that(status[1].rcv_nxt == next + 16, "payload kept");
    send_data(1, 8);
    idle(ticks(DELAYED_ACK) + TIMER_SLACK);
    expect_that(!want[1].ack, "a data segment carried the ACK");

    // With DELAYED_ACK 0 the ACK is owed at once
    global_cfg.delayed_ack = '0;
    receive_segment(1, FLAG_ACK, next + 16, status[1].snd_una, 16'd600, 8, 8, 1'b1, 3);
    expect_that(want[1].ack, "ACK at once with DELAYED_ACK 0");
    end_case();
  endtask

  task automatic case_probe();
    seq_t ack;
    int   waited;
    begin_case("probe");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    send_data(0, 8);
    ack = status[0].snd_max;
    receive_segment(0, FLAG_ACK, status[0].rcv_nxt, ack, 16'd0, 0, 0, 1'b1);
    expect_that(status[0].peer_window == 16'd0 && status[0].snd_una == ack, "window closed");
    idle(ticks(PERSIST) + TIMER_SLACK);
    expect_that(!want[0].probe, "no probe while no data waits");
    queue_empty[0] = 1'b0;
    expect_want_between(0, WANT_PROBE, ticks(PERSIST - 1) - 8, ticks(PERSIST) + TIMER_SLACK,
                        "first probe");
    expect_that(want[0].snd_una == ack, "probe at snd_una - 1");
    expect_that(!want[0].data || want[0].new_limit == 0, "no new data into a closed window");
    send_segment(0, SEGMENT_PROBE, ack - 1, 0, FLAG_ACK, 1'b1);
    expect_that(!want[0].probe, "probe served");
    expect_want_between(0, WANT_PROBE, ticks(PERSIST - 1) - 8, ticks(PERSIST) + TIMER_SLACK,
                        "second probe");
    receive_segment(0, FLAG_ACK, status[0].rcv_nxt, ack, 16'd512, 0, 0, 1'b1);
    expect_that(!want[0].probe, "an open window clears the probe");
    wait_want(0, WANT_PROBE, ticks(PERSIST) + TIMER_SLACK, waited);
    expect_that(waited < 0, "no probes into an open window");
    end_case();
  endtask

  task automatic case_fin_active_close();
    seq_t fin;
    begin_case("fin_active_close");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    issue(0, COMMAND_ORDERS_ON);
    send_data(0, 8);
    queue_empty[0] = 1'b0;
    issue(0, COMMAND_CLOSE);
    idle(2);
    expect_that(!status[0].orders_on && !orders_open[0], "CLOSE clears ORDERS_ON");
    expect_that(orders_off_seen[0] == 0, "CLOSE flushes nothing");
    issue(0, COMMAND_ORDERS_ON);
    idle(1);
    expect_that(!orders_open[0], "ORDERS_ON after CLOSE leaves orders closed");
    idle(10);
    expect_that(!want[0].fin && status[0].state == TCP_ESTABLISHED,
                "no FIN while messages are queued");
    queue_empty[0] = 1'b1;
    expect_want_within(0, WANT_FIN, 4, "FIN once the queue is empty");
    fin = want[0].snd_nxt;
    expect_that(fin == ISS[0] + 9, "FIN right after the data");
    send_segment(0, SEGMENT_FIN, fin, 0, FLAG_FIN | FLAG_ACK, 1'b1);
    expect_state_within(0, TCP_FIN_WAIT_1, 3, "FIN sent");
    expect_that(status[0].snd_max == fin + 1 && status[0].snd_nxt == fin + 1,
                "FIN takes one sequence number");
    peer_ack(0, fin + 1, PEER_WINDOW);
    expect_state_within(0, TCP_FIN_WAIT_2, 3, "FIN acknowledged");
    receive_segment(0, FLAG_FIN | FLAG_ACK, status[0].rcv_nxt, fin + 1, PEER_WINDOW, 0, 0, 1'b1);
    expect_state_within(0, TCP_TIME_WAIT, 3, "peer's FIN");
    expect_that(status[0].rcv_nxt == IRS[0] + 2, "FIN takes one sequence number of the peer");
    expect_that(want[0].ack, "FIN acknowledged at once");
    send_segment(0, SEGMENT_ACK, want[0].snd_nxt, 0, FLAG_ACK, 1'b1);
    for (int i = 0; i < int'(ticks(TIME_WAIT)) + int'(TIMER_SLACK); i++) begin
      if (status[0].state == TCP_CLOSED) begin
        break;
      end
      @(negedge clk);
    end
    expect_session_end(0, ERROR_NONE, "TIME_WAIT expiry");
    expect_that(!want[0].rst, "no RST after TIME_WAIT");
    end_case();
  endtask

  task automatic case_fin_passive_close();
    seq_t fin;
    begin_case("fin_passive_close");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    issue(0, COMMAND_ORDERS_ON);
    receive_segment(0, FLAG_FIN | FLAG_ACK, status[0].rcv_nxt, status[0].snd_una, PEER_WINDOW, 8, 8,
                    1'b1);
    expect_state_within(0, TCP_CLOSE_WAIT, 3, "peer's FIN with data");
    expect_that(status[0].rcv_nxt == IRS[0] + 10, "rcv_nxt over the data and the FIN");
    expect_that(committed[0] == 32'd8, "the data committed, not the FIN");
    expect_that(want[0].ack && !orders_open[0], "ACK owed and orders closed in CLOSE_WAIT");
    send_segment(0, SEGMENT_ACK, want[0].snd_nxt, 0, FLAG_ACK, 1'b1);
    send_data(0, 8);
    issue(0, COMMAND_CLOSE);
    expect_want_within(0, WANT_FIN, 4, "FIN");
    fin = want[0].snd_nxt;
    send_segment(0, SEGMENT_FIN, fin, 0, FLAG_FIN | FLAG_ACK, 1'b1);
    expect_state_within(0, TCP_LAST_ACK, 3, "FIN sent");
    peer_ack(0, fin, PEER_WINDOW);
    expect_that(status[0].state == TCP_LAST_ACK, "LAST_ACK waits for the FIN's ACK");
    peer_ack(0, fin + 1, PEER_WINDOW);
    expect_session_end(0, ERROR_NONE, "LAST_ACK");
    end_case();
  endtask

  task automatic case_simultaneous_close();
    seq_t fin;
    begin_case("simultaneous_close");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    issue(0, COMMAND_CLOSE);
    expect_want_within(0, WANT_FIN, 4, "FIN");
    fin = want[0].snd_nxt;
    send_segment(0, SEGMENT_FIN, fin, 0, FLAG_FIN | FLAG_ACK, 1'b1);
    receive_segment(0, FLAG_FIN | FLAG_ACK, status[0].rcv_nxt, fin, PEER_WINDOW, 0, 0, 1'b1);
    expect_state_within(0, TCP_CLOSING, 3, "FINs cross");
    expect_that(want[0].ack, "ACK of the peer's FIN");
    peer_ack(0, fin + 1, PEER_WINDOW);
    expect_state_within(0, TCP_TIME_WAIT, 3, "CLOSING acknowledged");

    // A FIN that acknowledges the FIN goes from FIN_WAIT_1 to TIME_WAIT at once
    open_session(1, 16'd600, 1'b0, 16'd0);
    issue(1, COMMAND_CLOSE);
    expect_want_within(1, WANT_FIN, 4, "FIN");
    fin = want[1].snd_nxt;
    send_segment(1, SEGMENT_FIN, fin, 0, FLAG_FIN | FLAG_ACK, 1'b1);
    receive_segment(1, FLAG_FIN | FLAG_ACK, status[1].rcv_nxt, fin + 1, 16'd600, 0, 0, 1'b1);
    expect_state_within(1, TCP_TIME_WAIT, 3, "FIN with the ACK of ours");
    end_case();
  endtask

  task automatic case_time_wait_fin_again();
    seq_t fin;
    int unsigned closed_after;
    begin_case("time_wait_fin_again");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    issue(0, COMMAND_CLOSE);
    expect_want_within(0, WANT_FIN, 4, "FIN");
    fin = want[0].snd_nxt;
    send_segment(0, SEGMENT_FIN, fin, 0, FLAG_FIN | FLAG_ACK, 1'b1);
    receive_segment(0, FLAG_FIN | FLAG_ACK, status[0].rcv_nxt, fin + 1, PEER_WINDOW, 0, 0, 1'b1);
    expect_state_within(0, TCP_TIME_WAIT, 3, "TIME_WAIT");
    send_segment(0, SEGMENT_ACK, want[0].snd_nxt, 0, FLAG_ACK, 1'b1);
    idle(ticks(2));

    // The FIN again is old, so not acceptable
    receive_segment(0, FLAG_FIN | FLAG_ACK, IRS[0] + 1, fin + 1, PEER_WINDOW, 0, 0, 1'b0, 4);
    expect_that(want[0].ack, "FIN again acknowledged");
    closed_after = 4;
    while (status[0].state != TCP_CLOSED && closed_after < ticks(
        2 * TIME_WAIT
    )) begin
      @(negedge clk);
      closed_after++;
    end
    expect_that(closed_after >= ticks(TIME_WAIT - 1), $sformatf(
                "TIME_WAIT restarted: closed %0d cycles after the FIN", closed_after));
    expect_that(status[0].state == TCP_CLOSED, "closed at the end of the restarted TIME_WAIT");
    end_case();
  endtask

  task automatic case_fin_resend();
    seq_t fin;
    begin_case("fin_resend");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    send_data(0, 16);
    issue(0, COMMAND_CLOSE);
    expect_want_within(0, WANT_FIN, 4, "FIN after the data");
    fin = want[0].snd_nxt;
    expect_that(fin == ISS[0] + 17, "FIN after 16 bytes");
    send_segment(0, SEGMENT_FIN, fin, 0, FLAG_FIN | FLAG_ACK, 1'b1);
    expect_state_within(0, TCP_FIN_WAIT_1, 3, "FIN sent");
    expect_want_within(0, WANT_RETRANSMIT, ticks(RTO_INITIAL) + TIMER_SLACK, "timeout");
    expect_that(want[0].fin && want[0].snd_nxt == ISS[0] + 1,
                "FIN wanted again through the resend");
    expect_that(want[0].retransmit_limit == 16'd16, $sformatf(
                "retransmit limit %0d", want[0].retransmit_limit));

    // The FIN rides on the last resent segment
    send_segment(0, SEGMENT_RETRANSMIT, ISS[0] + 1, 16, FLAG_FIN | FLAG_ACK, 1'b1);
    idle(3);
    expect_that(status[0].snd_nxt == fin + 1 && status[0].snd_max == fin + 1,
                "resend and FIN committed");
    expect_that(!want[0].fin && !want[0].retransmit, "nothing left to resend");
    peer_ack(0, fin + 1, PEER_WINDOW);
    expect_state_within(0, TCP_FIN_WAIT_2, 3, "FIN acknowledged after the resend");
    end_case();
  endtask

  // Watch the wants for a FIN that the transmit unit would send alone (fin without
  // retransmit) below the FIN's sequence number, until a resend is wanted or the cycles end
  task automatic watch_fin_alone(input int s, input seq_t fin, input int unsigned cycles,
                                 input bit until_resend, input string label);
    for (int unsigned i = 0; i < cycles; i++) begin
      if (until_resend && want[s].retransmit) begin
        return;
      end
      if (want[s].fin && !want[s].retransmit && want[s].snd_nxt != fin) begin
        expect_that(1'b0, $sformatf("%s: FIN alone wanted at %08h, below the FIN at %08h", label,
                                    want[s].snd_nxt, fin));
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic case_fin_go_back();
    seq_t fin;
    seq_t una;
    begin_case("fin_go_back");

    // A longer timeout, so that no second expiry falls into the resend
    global_cfg.rto_initial = TICK_W'(2 * RTO_INITIAL);
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    send_data(0, 16);
    send_data(0, 24);
    issue(0, COMMAND_CLOSE);
    expect_want_within(0, WANT_FIN, 4, "FIN after the data");
    fin = want[0].snd_nxt;
    expect_that(fin == ISS[0] + 41, "FIN after 40 bytes");
    send_segment(0, SEGMENT_FIN, fin, 0, FLAG_FIN | FLAG_ACK, 1'b1);
    expect_state_within(0, TCP_FIN_WAIT_1, 3, "FIN sent");

    // The peer holds 16 bytes, the timeout goes back to them and the rest is resent
    peer_ack(0, ISS[0] + 17, PEER_WINDOW);
    watch_fin_alone(0, fin, ticks(2 * RTO_INITIAL) + TIMER_SLACK, 1'b1, "timeout");
    expect_that(want[0].retransmit && want[0].snd_nxt == ISS[0] + 17,
                "resend from the word at snd_una");
    expect_that(want[0].retransmit_limit == 16'd24, $sformatf(
                "retransmit limit %0d", want[0].retransmit_limit));
    resend(0, 8);
    expect_that(status[0].snd_nxt == ISS[0] + 25, "first resent word");
    watch_fin_alone(0, fin, 12, 1'b1, "between resent segments");
    expect_that(want[0].retransmit && want[0].fin && want[0].retransmit_limit == 16'd16,
                "FIN wanted beside the last resend");
    send_segment(0, SEGMENT_RETRANSMIT, ISS[0] + 25, 16, FLAG_FIN | FLAG_ACK, 1'b1);
    idle(3);
    expect_that(status[0].snd_nxt == fin + 1 && status[0].snd_max == fin + 1,
                "last resend carries the FIN");
    expect_that(!want[0].fin && !want[0].retransmit, "nothing left to send");

    // A window of 0 after the go-back: no resend and no FIN until it opens
    una = ISS[0] + 17;
    peer_ack(0, una, 16'd0);
    watch_fin_alone(0, fin, ticks(RTO_MAX + 2 * RTO_INITIAL) + TIMER_SLACK, 1'b0,
                    "closed window");
    expect_that(status[0].snd_nxt == una && !want[0].retransmit,
                "gone back, nothing resent into a closed window");
    peer_ack(0, una, PEER_WINDOW);
    watch_fin_alone(0, fin, 12, 1'b1, "window opened");
    expect_that(want[0].retransmit && want[0].fin && want[0].retransmit_limit == 16'd24,
                "resend and FIN once the window opens");
    send_segment(0, SEGMENT_RETRANSMIT, una, 24, FLAG_FIN | FLAG_ACK, 1'b1);
    idle(3);
    peer_ack(0, fin + 1, PEER_WINDOW);
    expect_state_within(0, TCP_FIN_WAIT_2, 3, "FIN acknowledged after the resend");
    end_case();
  endtask

  // Serve probes and owed ACKs until the cycle count ends, the peer answering each probe with
  // the given window when told to. The session must stay ESTABLISHED and resend nothing.
  task automatic serve_probes(input int s, input logic [15:0] window, input int unsigned cycles,
                              input bit answer, input string label, output int unsigned probes);
    longint stop;
    bit     resent;
    probes = 0;
    resent = 1'b0;
    stop   = cycle + longint'(cycles);
    while (cycle < stop && status[s].state == TCP_ESTABLISHED) begin
      if (want[s].retransmit && !resent) begin
        resent = 1'b1;
        expect_that(1'b0, $sformatf("%s: resend into a window of %0d", label, window));
      end
      if (want[s].probe) begin
        send_segment(s, SEGMENT_PROBE, want[s].snd_una - 1, 0, FLAG_ACK, 1'b1);
        probes++;
        if (answer) begin
          peer_ack(s, status[s].snd_una, window);
        end
      end else if (want[s].ack) begin
        send_segment(s, SEGMENT_ACK, want[s].snd_nxt, 0, FLAG_ACK, 1'b1);
      end else begin
        @(negedge clk);
      end
    end
  endtask

  task automatic case_probes_answered();
    int unsigned probes;
    seq_t        una;
    begin_case("probes_answered");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);

    // A closed window with data outstanding, every probe answered
    send_data(0, 24);
    una = ISS[0] + 9;
    peer_ack(0, una, 16'd0);
    serve_probes(0, 16'd0, ticks(8 * RTO_MAX), 1'b1, "window 0", probes);
    expect_that(status[0].state == TCP_ESTABLISHED && !want[0].rst, $sformatf(
                "window 0: open while the probes are answered, state %s", status[0].state.name()));
    expect_that(probes >= 4 * RTO_MAX / PERSIST, $sformatf("window 0: %0d probes", probes));
    expect_that(status[0].snd_nxt == una, "window 0: gone back to snd_una");
    peer_ack(0, una, PEER_WINDOW);
    expect_want_within(0, WANT_RETRANSMIT, 12, "window 0 opened");
    expect_that(want[0].retransmit_limit == 16'd16, $sformatf(
                "lost data resent, limit %0d", want[0].retransmit_limit));
    resend(0, 16);
    peer_ack(0, ISS[0] + 25, PEER_WINDOW);
    expect_that(status[0].snd_una == status[0].snd_max, "all acknowledged");

    // A window of 4 bytes holds no whole word and is probed like a window of 0
    send_data(0, 16);
    una = status[0].snd_una;
    peer_ack(0, una, 16'd4);
    serve_probes(0, 16'd4, ticks(8 * RTO_MAX), 1'b1, "window 4", probes);
    expect_that(status[0].state == TCP_ESTABLISHED && !want[0].rst, $sformatf(
                "window 4: open while the probes are answered, state %s", status[0].state.name()));
    expect_that(probes >= 4 * RTO_MAX / PERSIST, $sformatf("window 4: %0d probes", probes));
    peer_ack(0, una, PEER_WINDOW);
    expect_want_within(0, WANT_RETRANSMIT, 12, "window 4 opened");
    resend(0, 16);
    peer_ack(0, una + 16, PEER_WINDOW);

    // Probes no longer answered: the retry limit ends the session
    send_data(0, 8);
    una = status[0].snd_una;
    peer_ack(0, una, 16'd0);
    serve_probes(0, 16'd0, ticks(2 * RTO_INITIAL + (RETRY_LIMIT + 1) * RTO_MAX) + TIMER_SLACK,
                 1'b0, "unanswered", probes);
    expect_that(want[0].rst, "RST past the retry limit of unanswered probes");
    expect_session_end(0, ERROR_RETRIES, "unanswered probes");

    // RETRY_LIMIT 0 still keeps a session whose probes are answered
    global_cfg.retry_limit = '0;
    open_session(1, 16'd600, 1'b0, 16'd0);
    send_data(1, 8);
    peer_ack(1, status[1].snd_una, 16'd0);
    serve_probes(1, 16'd0, ticks(4 * RTO_MAX), 1'b1, "retry limit 0", probes);
    expect_that(status[1].state == TCP_ESTABLISHED && !want[1].rst, $sformatf(
                "retry limit 0: open while the probes are answered, state %s",
                status[1].state.name()));
    end_case();
  endtask

  task automatic case_syn_on_established();
    seq_t una;
    begin_case("syn_on_established");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    una = status[0].snd_una;
    receive_segment(0, FLAG_SYN | FLAG_ACK, IRS[0], una, PEER_WINDOW, 0, 0, 1'b0);
    expect_that(want[0].ack && status[0].state == TCP_ESTABLISHED, "old SYN-ACK gets an ACK");
    send_segment(0, SEGMENT_ACK, want[0].snd_nxt, 0, FLAG_ACK, 1'b1);
    receive_segment(0, FLAG_SYN | FLAG_ACK, status[0].rcv_nxt, una, PEER_WINDOW, 0, 0, 1'b1);
    expect_that(want[0].ack && status[0].state == TCP_ESTABLISHED, "SYN in the window gets an ACK");
    expect_that(status[0].rcv_nxt == IRS[0] + 1 && status[0].snd_una == una,
                "nothing else changes");
    end_case();
  endtask

  task automatic case_ack_beyond_snd_max();
    seq_t una;
    begin_case("ack_beyond_snd_max");
    global_cfg.rto_initial = TICK_W'(200);
    global_cfg.rto_max = TICK_W'(400);
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    send_data(0, 8);
    una = status[0].snd_una;

    // Counterexample: the ACK covers the data of an aborted frame
    start_segment(0, SEGMENT_DATA, status[0].snd_max, 64, FLAG_ACK);
    idle(10);
    end_segment(0, 1'b0);
    idle(2);
    receive_segment(0, FLAG_ACK, status[0].rcv_nxt, status[0].snd_max + 64, 16'd0, 0, 0, 1'b1);
    expect_that(want[0].ack, "ACK owed");
    expect_that(status[0].snd_una == una && status[0].peer_window == PEER_WINDOW,
                "snd_una and window kept");
    send_segment(0, SEGMENT_ACK, want[0].snd_nxt, 0, FLAG_ACK, 1'b1);
    for (int i = 0; i < 2; i++) begin
      peer_ack(0, una, PEER_WINDOW);
    end
    receive_segment(0, FLAG_ACK, status[0].rcv_nxt, status[0].snd_max + 8, PEER_WINDOW, 0, 0, 1'b1);
    expect_that(duplicates_seen == 2 && !want[0].retransmit, $sformatf(
                "the beyond ACK is not a duplicate: %0d duplicates", duplicates_seen));
    expect_want_within(0, WANT_DATA, 4, "no move back");
    send_segment(0, SEGMENT_ACK, want[0].snd_nxt, 0, FLAG_ACK, 1'b1);
    peer_ack(0, una, PEER_WINDOW);
    expect_that(duplicates_seen == 3, "the beyond ACK left the duplicate count");
    expect_want_within(0, WANT_RETRANSMIT, 6, "the third duplicate moves snd_nxt back");
    end_case();
  endtask

  // RX_BYTES counts the payload committed to the ring, not that of a segment the session drops
  task automatic case_rx_bytes_committed();
    seq_t next;
    begin_case("rx_bytes_committed");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    next = status[0].rcv_nxt;
    for (int n = 1; n <= 4; n++) begin
      receive_segment(0, FLAG_ACK, next, status[0].snd_max + 1000, PEER_WINDOW, 8 * n, 8 * n, 1'b1);
      expect_that(want[0].ack, $sformatf("ACK owed for the ACK beyond snd_max, %0d bytes", 8 * n));
      expect_that(status[0].rcv_nxt == next, "rcv_nxt kept");
      send_segment(0, SEGMENT_ACK, want[0].snd_nxt, 0, FLAG_ACK, 1'b1);
    end
    idle(2);
    expect_that(rx_bytes_seen == 0, $sformatf(
                "RX_BYTES stepped by %0d for dropped segments", rx_bytes_seen));

    // A segment with a good ACK is committed and counted
    receive_segment(0, FLAG_ACK, next, status[0].snd_una, PEER_WINDOW, 12, 12, 1'b1);
    idle(2);
    expect_that(status[0].rcv_nxt == next + 12, "payload kept");
    expect_that(rx_bytes_seen == 12, $sformatf("RX_BYTES stepped by %0d, expected 12", rx_bytes_seen
                ));
    end_case();
  endtask

  task automatic case_closed_frame();
    begin_case("closed_frame");
    receive_segment(1, FLAG_ACK, 32'h100, 32'h5555_0000, 16'd100, 8, 0, 1'b0);
    expect_that(want[1].rst && want[1].rst_seq == 32'h5555_0000 && !want[1].rst_with_ack,
                "RST at the segment's ACK");
    send_segment(1, SEGMENT_RST, 32'h5555_0000, 0, FLAG_RST, 1'b1);
    expect_that(!want[1].rst, "RST served");
    receive_segment(1, FLAG_SYN, 32'hFFFF_FFF8, 32'h0, 16'd100, 8, 0, 1'b0);
    expect_that(
        want[1].rst && want[1].rst_seq == '0 && want[1].rst_with_ack &&
                want[1].rst_ack == 32'h0000_0001,
        "RST with ACK of seq + length + SYN");
    send_segment(1, SEGMENT_RST, 32'h0, 0, FLAG_RST | FLAG_ACK, 1'b1);
    receive_segment(1, FLAG_RST, 32'h200, 32'h0, 16'd0, 0, 0, 1'b0);
    expect_that(!want[1].rst, "no RST for an RST");
    expect_that(status[1].state == TCP_CLOSED && losses_seen[1] == 0, "still closed, nothing lost");
    end_case();
  endtask

  task automatic case_rst_in_window();
    begin_case("rst_in_window");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    receive_segment(0, FLAG_RST, status[0].rcv_nxt + 5, 32'h0, 16'd0, 0, 0, 1'b1);
    expect_that(want[0].ack && status[0].state == TCP_ESTABLISHED, "challenge ACK");
    send_segment(0, SEGMENT_ACK, want[0].snd_nxt, 0, FLAG_ACK, 1'b1);
    receive_segment(0, FLAG_RST, status[0].rcv_nxt + 5000, 32'h0, 16'd0, 0, 0, 1'b0);
    expect_that(!want[0].ack && status[0].state == TCP_ESTABLISHED,
                "RST outside the window dropped");
    receive_segment(0, FLAG_RST, status[0].rcv_nxt, 32'h0, 16'd0, 0, 0, 1'b1);
    expect_that(!want[0].rst, "no RST for an RST");
    expect_session_end(0, ERROR_RESET, "RST at rcv_nxt");
    end_case();
  endtask

  task automatic case_fin_wait_2_timeout();
    seq_t fin;
    begin_case("fin_wait_2_timeout");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    issue(0, COMMAND_CLOSE);
    expect_want_within(0, WANT_FIN, 4, "FIN");
    fin = want[0].snd_nxt;
    send_segment(0, SEGMENT_FIN, fin, 0, FLAG_FIN | FLAG_ACK, 1'b1);
    peer_ack(0, fin + 1, PEER_WINDOW);
    expect_state_within(0, TCP_FIN_WAIT_2, 3, "FIN acknowledged");
    for (int i = 0; i < int'(ticks(TIME_WAIT)) + int'(TIMER_SLACK); i++) begin
      if (status[0].state == TCP_CLOSED) begin
        break;
      end
      @(negedge clk);
    end
    expect_that(want[0].rst && want[0].rst_seq == fin + 1, "RST at the FIN_WAIT_2 timeout");
    expect_session_end(0, ERROR_FIN_TIMEOUT, "FIN_WAIT_2 timeout");
    end_case();
  endtask

  task automatic case_ack_past_snd_nxt();
    begin_case("ack_past_snd_nxt");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    send_data(0, 16);
    expect_want_within(0, WANT_RETRANSMIT, ticks(RTO_INITIAL) + TIMER_SLACK, "timeout");
    expect_that(status[0].snd_nxt == ISS[0] + 1, "back to the first word");

    // Counterexample: the whole resend is acknowledged while its first part is on the wire
    start_segment(0, SEGMENT_RETRANSMIT, ISS[0] + 1, 8, FLAG_ACK);
    peer_ack(0, ISS[0] + 17, PEER_WINDOW);
    expect_that(status[0].snd_nxt == ISS[0] + 17, "snd_nxt pulled up to snd_una");
    end_segment(0, 1'b1);
    idle(3);
    expect_that(status[0].snd_nxt == ISS[0] + 17 && status[0].snd_max == ISS[0] + 17,
                "commit keeps the larger snd_nxt");
    expect_want_within(0, WANT_DATA, 6, "new data after the resend");
    end_case();
  endtask

  task automatic case_mid_word_ack();
    begin_case("mid_word_ack");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    send_data(0, 8);
    peer_ack(0, ISS[0] + 5, 16'd4);
    expect_that(status[0].snd_una == ISS[0] + 5, "snd_una mid-word");
    expect_want_within(0, WANT_RETRANSMIT, ticks(RTO_INITIAL) + TIMER_SLACK, "timeout");
    expect_that(status[0].snd_nxt == ISS[0] + 1, "snd_nxt at the word below snd_una");
    expect_that(want[0].retransmit_limit == 16'd8, $sformatf(
                "retransmit limit %0d", want[0].retransmit_limit));
    end_case();
  endtask

  task automatic case_retransmit_window();
    begin_case("retransmit_window");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    send_data(0, 16);

    // Counterexample: the window covers one and a half words of the resend
    peer_ack(0, ISS[0] + 1, 16'd12);
    expect_that(status[0].peer_window == 16'd12, "window taken");
    expect_want_within(0, WANT_RETRANSMIT, ticks(RTO_INITIAL) + TIMER_SLACK, "timeout");
    expect_that(want[0].retransmit_limit == 16'd8, $sformatf(
                "retransmit limit %0d", want[0].retransmit_limit));
    resend(0, 8);
    idle(4);
    expect_that(!want[0].retransmit, "no word of the resend fits the window");
    peer_ack(0, ISS[0] + 9, 16'd100);
    expect_want_within(0, WANT_RETRANSMIT, 6, "rest of the resend");
    expect_that(want[0].retransmit_limit == 16'd8, $sformatf(
                "retransmit limit %0d", want[0].retransmit_limit));
    end_case();
  endtask

  task automatic case_zero_length_accept();
    seq_t next;
    begin_case("zero_length_accept");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    send_data(0, 16);
    next = status[0].rcv_nxt;

    // Counterexample: an ACK past a lost data segment of the peer
    receive_segment(0, FLAG_ACK, next + 40, ISS[0] + 9, PEER_WINDOW, 0, 0, 1'b1);
    expect_that(status[0].snd_una == ISS[0] + 9, "ACK taken from a segment beyond rcv_nxt");
    expect_that(!want[0].ack && status[0].rcv_nxt == next,
                "nothing owed for an empty segment in the window");
    receive_segment(0, FLAG_ACK, next + 48, ISS[0] + 17, PEER_WINDOW, 8, 0, 1'b0);
    expect_that(status[0].snd_una == ISS[0] + 17, "ACK taken from data beyond rcv_nxt");
    expect_that(want[0].ack && status[0].rcv_nxt == next,
                "data beyond rcv_nxt dropped and answered");
    send_segment(0, SEGMENT_ACK, want[0].snd_nxt, 0, FLAG_ACK, 1'b1);

    // Old bytes only: not acceptable, answered at once and nothing taken
    receive_segment(0, FLAG_ACK, next - 8, ISS[0] + 17, 16'd0, 8, 0, 1'b0);
    expect_that(want[0].ack && status[0].peer_window == PEER_WINDOW,
                "old segment answered, window kept");
    end_case();
  endtask

  task automatic case_orders_off_on_wire();
    seq_t start;
    begin_case("orders_off_on_wire");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    issue(0, COMMAND_ORDERS_ON);
    idle(1);
    expect_want_within(0, WANT_DATA, 4, "data");
    start = want[0].snd_max;
    start_segment(0, SEGMENT_DATA, start, 24, FLAG_ACK);
    idle(4);
    issue(0, COMMAND_ORDERS_OFF);
    idle(1);
    expect_that(orders_off_seen[0] == 1 && !orders_open[0], "ORDERS_OFF pulsed and orders closed");

    // Counterexample: the frame's last beat was offered without abort, so it commits
    idle(4);
    end_segment(0, 1'b1);
    idle(3);
    expect_that(status[0].snd_max == start + 24 && status[0].state == TCP_ESTABLISHED,
                "the frame commits after ORDERS_OFF");
    end_case();
  endtask

  task automatic case_heartbeat();
    int unsigned earlier;
    begin_case("heartbeat");
    global_cfg.heartbeat_idle = TICK_W'(12);
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    earlier = heartbeats_seen[0];
    idle(ticks(12) + TIMER_SLACK);
    expect_that(heartbeats_seen[0] == earlier + 1, $sformatf(
                "%0d heartbeats after the idle time", heartbeats_seen[0] - earlier));
    idle(ticks(6));
    send_data(0, 8);
    earlier = heartbeats_seen[0];
    idle(ticks(10));
    expect_that(heartbeats_seen[0] == earlier, "data restarted the idle time");
    idle(ticks(2) + TIMER_SLACK);
    expect_that(heartbeats_seen[0] == earlier + 1, "heartbeat after the idle time since the data");
    end_case();
  endtask

  task automatic case_abort_sequencing();
    seq_t next;
    begin_case("abort_sequencing");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    issue(0, COMMAND_ORDERS_ON);
    drain[0] = 1'b0;
    next = status[0].rcv_nxt;
    receive_segment(0, FLAG_ACK, next, status[0].snd_una, PEER_WINDOW, 16, 16, 1'b1);
    issue(0, COMMAND_ABORT);
    idle(1);
    expect_that(status[0].state == TCP_CLOSED && status[0].last_error == ERROR_ABORTED,
                "closed by ABORT");
    expect_that(
        want[0].rst && want[0].rst_seq == status[0].snd_nxt && want[0].rst_with_ack &&
                want[0].rst_ack == next + 16,
        "RST at snd_nxt with ACK");
    send_segment(0, SEGMENT_RST, want[0].rst_seq, 0, FLAG_RST | FLAG_ACK, 1'b1);
    idle(FLUSH_DELAY + 10);
    expect_that(sweeps_seen[0] == 0 && status[0].sweep_running, "sweep waits for the decoder");
    drain[0] = 1'b1;
    idle(SWEEP_CYCLES + 8);
    expect_that(sweeps_seen[0] == 1 && !status[0].sweep_running && alerts_seen[0] == 1,
                "sweep after the decoder drained, then the alert");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    expect_that(want[0].ip_id == 16'd2 && starts_seen[0] == 2, "a new connection after the sweep");
    end_case();
  endtask

  task automatic case_end_partial_message();
    begin_case("end_partial_message");
    open_session(1, 16'd600, 1'b0, 16'd0);
    drain[1] = 1'b0;
    receive_segment(1, FLAG_ACK, status[1].rcv_nxt, status[1].snd_una, 16'd600, 20, 20, 1'b1);
    consumed[1] = 32'd16;
    issue(1, COMMAND_ABORT);
    idle(FLUSH_DELAY + 10);
    expect_that(sweeps_seen[1] == 0, "sweep waits while the decoder has work");
    decode_idle[1] = 1'b1;
    idle(SWEEP_CYCLES + 8);
    expect_that(sweeps_seen[1] == 1 && alerts_seen[1] == 1,
                "sweep once the decoder waits for bytes");
    end_case();
  endtask

  task automatic case_protocol_error();
    begin_case("protocol_error");
    open_session(1, 16'd600, 1'b0, 16'd0);
    drain[1] = 1'b0;
    receive_segment(1, FLAG_ACK, status[1].rcv_nxt, status[1].snd_una, 16'd600, 24, 24, 1'b1);
    protocol_error[1] = 1'b1;
    @(negedge clk);
    protocol_error[1] = 1'b0;
    idle(1);
    expect_that(want[1].rst, "RST at a protocol error");
    expect_session_end(1, ERROR_PROTOCOL, "protocol error");
    end_case();
  endtask

  task automatic case_tick_stopped();
    int waited;
    begin_case("tick_stopped");
    global_cfg.tick_divider = '0;
    issue(0, COMMAND_CONNECT);
    expect_want_within(0, WANT_SYN, 4, "CONNECT");
    send_segment(0, SEGMENT_SYN, ISS[0], 0, FLAG_SYN, 1'b1);
    wait_want(0, WANT_SYN, 4 * ticks(RTO_INITIAL), waited);
    expect_that(waited < 0, "no SYN retry without ticks");
    global_cfg.tick_divider = TICK_W'(DIVIDER);
    expect_want_within(0, WANT_SYN, ticks(RTO_INITIAL) + TIMER_SLACK, "timer runs again");
    end_case();
  endtask

  task automatic case_reset_mid_traffic();
    begin_case("reset_mid_traffic");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    issue(0, COMMAND_ORDERS_ON);
    start_segment(0, SEGMENT_DATA, want[0].snd_max, 16, FLAG_ACK);
    idle(3);
    rst_n = 1'b0;
    segment_end = '0;
    @(negedge clk);
    rst_n = 1'b1;
    expect_that(status[0].state == TCP_CLOSED && !orders_open[0] && !want[0].rst && !want[0].data,
                "closed without an RST after reset");
    issue(0, COMMAND_CONNECT);
    expect_want_within(0, WANT_SYN, 4, "CONNECT in the first cycles after reset");
    expect_that(want[0].ip_id == 16'd0, "identification from 0");
    end_case();
  endtask

  // Build a send queue summary
  function automatic sendq_status_t queue_status(input int unsigned firm, input int unsigned head,
                                                 input bit speculative,
                                                 input int unsigned speculative_bytes);
    sendq_status_t queued;
    queued = '0;
    queued.firm_bytes = SENDQ_BYTES_W'(firm);
    queued.head_bytes = MSG_LEN_W'(head);
    queued.speculative = speculative;
    queued.speculative_bytes = MSG_LEN_W'(speculative_bytes);
    return queued;
  endfunction

  // Closed window by the rules
  function automatic bit expected_closed(input int s);
    int unsigned first;
    first = 0;
    if (tx_status[s].firm_bytes != '0) begin
      first = int'(tx_status[s].head_bytes);
    end else if (global_cfg.speculation_enable && tx_status[s].speculative) begin
      first = int'(tx_status[s].speculative_bytes);
    end
    return status[s].peer_window < 16'd8 ||
        (status[s].snd_una == status[s].snd_max && first != 0 && expected_new_limit(s) < first);
  endfunction

  // Wait as wait_want does and fail on any probe wanted meanwhile
  task automatic wait_want_no_probe(input int s, input want_e what, input int unsigned limit,
                                    input string label, output int waited);
    bit probed;
    probed = 1'b0;
    waited = -1;
    for (int unsigned i = 0; i <= limit; i++) begin
      if (want[s].probe && !probed) begin
        probed = 1'b1;
        expect_that(1'b0, $sformatf("%s: probe wanted", label));
      end
      if (what != WANT_PROBE && wanted(s, what)) begin
        waited = int'(i);
        break;
      end
      @(negedge clk);
    end
  endtask

  // Serve the owed probe
  task automatic serve_probe(input int s, input string label);
    start_segment(s, SEGMENT_PROBE, want[s].snd_una - 1, 0, FLAG_ACK);
    expect_that(!want[s].probe, $sformatf("%s: probe still wanted after its start", label));
    idle(7);
    end_segment(s, 1'b1);
    expect_that(!want[s].probe, $sformatf("%s: probe wanted again after its end", label));
  endtask

  // Probe a window of a word or more that is short of the first firm message
  task automatic check_short_window(input int s, input logic [15:0] window, input string label);
    seq_t   una;
    int     waited;
    int     gap;
    longint last_probe;
    una = status[s].snd_una;
    peer_ack(s, una, window);
    tx_status[s] = queue_status(48, 24, 1'b0, 0);
    queue_empty[s] = 1'b0;
    expect_that(status[s].peer_window == window && expected_closed(s), $sformatf(
                "%s: the model does not see the window closed", label));
    expect_want_between(s, WANT_PROBE, ticks(PERSIST - 1) - 8, ticks(PERSIST) + TIMER_SLACK,
                        $sformatf("%s: first probe", label));
    last_probe = cycle;
    for (int probe = 1; probe <= 3; probe++) begin
      expect_that(want[s].snd_una == una, $sformatf("%s: probe %0d not at snd_una - 1", label,
                                                    probe));
      expect_that(want[s].data && int'(want[s].new_limit) == expected_new_limit(s), $sformatf(
                  "%s: data %b with limit %0d, expected wanted with %0d", label, want[s].data,
                  want[s].new_limit, expected_new_limit(s)));
      serve_probe(s, $sformatf("%s: probe %0d", label, probe));
      expect_want_within(s, WANT_PROBE, ticks(PERSIST) + TIMER_SLACK, $sformatf(
                         "%s: probe %0d", label, probe + 1));
      gap = int'(cycle - last_probe);
      expect_that(gap >= int'(ticks(PERSIST)) - int'(DIVIDER) &&
                  gap <= int'(ticks(PERSIST)) + int'(DIVIDER), $sformatf(
                  "%s: probe %0d after %0d cycles, expected %0d", label, probe + 1, gap,
                  ticks(PERSIST)));
      last_probe = cycle;
    end

    // Let the first message fit for a while
    tx_status[s] = queue_status(48, 8, 1'b0, 0);
    idle(4);
    expect_that(!expected_closed(s) && !want[s].probe, $sformatf(
                "%s: probe wanted while the first message fits", label));
    tx_status[s] = queue_status(48, 24, 1'b0, 0);
    expect_want_between(s, WANT_PROBE, ticks(PERSIST - 1) - 8, ticks(PERSIST) + TIMER_SLACK,
                        $sformatf("%s: probe after the first message grew", label));

    // Open the window with a probe owed
    peer_ack(s, una, 16'd4096);
    expect_that(!expected_closed(s) && !want[s].probe, $sformatf(
                "%s: probe wanted after the window update", label));
    expect_that(want[s].data && int'(want[s].new_limit) == expected_new_limit(s), $sformatf(
                "%s: data %b with limit %0d after the update, expected wanted with %0d", label,
                want[s].data, want[s].new_limit, expected_new_limit(s)));
    wait_want(s, WANT_PROBE, 2 * ticks(PERSIST) + TIMER_SLACK, waited);
    expect_that(waited < 0, $sformatf("%s: probe into the open window", label));

    // Close the window again
    receive_segment(s, FLAG_ACK, status[s].rcv_nxt, una, window, 0, 0, 1'b1, 0);
    expect_want_between(s, WANT_PROBE, ticks(PERSIST - 1) - 8, ticks(PERSIST) + TIMER_SLACK,
                        $sformatf("%s: probe after closing again", label));
  endtask

  task automatic case_short_window_16();
    begin_case("short_window_16");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    check_short_window(0, 16'd16, "window 16");
    end_case();
  endtask

  task automatic case_short_window_8();
    begin_case("short_window_8");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    check_short_window(0, 16'd8, "window 8");
    end_case();
  endtask

  // Probe for a speculative first message only with speculation on
  task automatic case_short_window_speculative();
    seq_t una;
    int   waited;
    begin_case("short_window_speculative");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    una = status[0].snd_una;
    peer_ack(0, una, 16'd16);

    // Queue one message waiting for its verdict, speculation off
    tx_status[0] = queue_status(0, 24, 1'b1, 24);
    queue_empty[0] = 1'b0;
    expect_that(!expected_closed(0), "model: window open with speculation off");
    wait_want(0, WANT_PROBE, 2 * ticks(PERSIST) + TIMER_SLACK, waited);
    expect_that(waited < 0, "speculation off: probe for a message that cannot go");
    expect_that(want[0].data && want[0].new_limit == 16'd16, "speculation off: data wanted");

    // Turn speculation on
    global_cfg.speculation_enable = 1'b1;
    expect_that(expected_closed(0), "model: window closed with speculation on");
    expect_want_between(0, WANT_PROBE, ticks(PERSIST - 1) - 8, ticks(PERSIST) + TIMER_SLACK,
                        "speculation on: first probe");
    expect_that(want[0].data && want[0].new_limit == 16'd16, "speculation on: data wanted");
    serve_probe(0, "speculation on");
    expect_want_within(0, WANT_PROBE, ticks(PERSIST) + TIMER_SLACK, "speculation on: second probe");

    // Turn speculation off with a probe owed
    global_cfg.speculation_enable = 1'b0;
    idle(4);
    expect_that(!want[0].probe, "speculation off: owed probe kept");
    wait_want(0, WANT_PROBE, 2 * ticks(PERSIST) + TIMER_SLACK, waited);
    expect_that(waited < 0, "speculation off again: probe");

    // Turn speculation on again
    global_cfg.speculation_enable = 1'b1;
    expect_want_between(0, WANT_PROBE, ticks(PERSIST - 1) - 8, ticks(PERSIST) + TIMER_SLACK,
                        "speculation on again: first probe");
    serve_probe(0, "speculation on again");

    // Shorten the speculative message to the window
    tx_status[0] = queue_status(0, 16, 1'b1, 16);
    wait_want(0, WANT_PROBE, 2 * ticks(PERSIST) + TIMER_SLACK, waited);
    expect_that(waited < 0, "speculative message of 16 fits a window of 16");
    end_case();
  endtask

  // Time out data outstanding with a usable window below the first message
  task automatic case_short_window_outstanding();
    int     waited;
    int     gap;
    seq_t   una;
    longint first_timeout;
    bit     extra;
    begin_case("short_window_outstanding");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    una = status[0].snd_una;
    peer_ack(0, una, 16'd24);
    send_data(0, 16);
    tx_status[0] = queue_status(48, 24, 1'b0, 0);
    queue_empty[0] = 1'b0;
    expect_that(expected_new_limit(0) == 8 && !expected_closed(0),
                "model: usable window 8 with data outstanding counts as open");
    wait_want_no_probe(0, WANT_RETRANSMIT, ticks(RTO_INITIAL) + TIMER_SLACK, "first timeout",
                       waited);
    expect_that(waited >= int'(ticks(RTO_INITIAL - 1)) - 8, $sformatf(
                "first timeout after %0d cycles", waited));
    first_timeout = cycle;
    expect_that(status[0].snd_nxt == una && want[0].retransmit_limit == 16'd16, $sformatf(
                "first timeout: snd_nxt %08h, retransmit limit %0d", status[0].snd_nxt,
                want[0].retransmit_limit));
    resend(0, 16);

    // Answer each resend with a new window, which would reset the retries if the window
    // counted as closed
    peer_ack(0, una, 16'd32);
    wait_want_no_probe(0, WANT_RETRANSMIT, ticks(2 * RTO_INITIAL) + TIMER_SLACK, "second timeout",
                       waited);
    gap = int'(cycle - first_timeout);
    expect_that(waited >= 0 && gap >= int'(ticks(2 * RTO_INITIAL)) - int'(DIVIDER) &&
                gap <= int'(ticks(2 * RTO_INITIAL)) + int'(DIVIDER), $sformatf(
                "second timeout %0d cycles after the first, expected %0d", gap,
                ticks(2 * RTO_INITIAL)));
    resend(0, 16);
    peer_ack(0, una, 16'd24);
    extra = 1'b0;
    for (int i = 0; i < int'(ticks(4 * RTO_INITIAL)) + int'(TIMER_SLACK); i++) begin
      if (status[0].state == TCP_CLOSED) begin
        break;
      end
      if ((want[0].retransmit || want[0].probe) && !extra) begin
        extra = 1'b1;
        expect_that(1'b0, "resend or probe past the retry limit");
      end
      @(negedge clk);
    end
    expect_that(want[0].rst && want[0].rst_seq == una + 16, "RST at snd_nxt past the retry limit");
    expect_session_end(0, ERROR_RETRIES, "retry limit with a short window");
    end_case();
  endtask

  // Open a window exactly as long as the first message
  task automatic case_window_fits_head();
    int waited;
    begin_case("window_fits_head");
    open_session(0, PEER_WINDOW, 1'b1, 16'd1460);
    peer_ack(0, status[0].snd_una, 16'd24);
    tx_status[0] = queue_status(48, 24, 1'b0, 0);
    queue_empty[0] = 1'b0;
    expect_that(!expected_closed(0), "model: window of 24 closed for a message of 24");
    wait_want(0, WANT_PROBE, 2 * ticks(PERSIST) + TIMER_SLACK, waited);
    expect_that(waited < 0, "probe into a window that takes the first message");
    expect_that(want[0].data && want[0].new_limit == 16'd24, $sformatf(
                "data %b with limit %0d, expected wanted with 24", want[0].data,
                want[0].new_limit));
    end_case();
  endtask

  // End the open segment with a commit, and give the summary of a pure ACK lead cycles ahead of
  // that end (a lead of -1 is the cycle after it)
  task automatic end_with_ack(input int s, input int unsigned span, input int lead, input seq_t ack,
                              input logic [15:0] window, output longint commit_cycle);
    for (int i = 0; i <= int'(span) + 1; i++) begin
      summary = '0;
      segment_end = '0;
      if (i == int'(span) - lead) begin
        summary.valid = 1'b1;
        summary.session = session_t'(s);
        summary.flags = FLAG_ACK;
        summary.seq = status[s].rcv_nxt;
        summary.ack = ack;
        summary.window = window;
        summary.acceptable = 1'b1;
      end
      if (i == int'(span)) begin
        segment_end.valid = 1'b1;
        segment_end.session = session_t'(s);
        segment_end.commit = 1'b1;
      end
      @(negedge clk);
      if (i == int'(span)) begin
        commit_cycle = cycle;
      end
    end
    summary = '0;
    segment_end = '0;
  endtask

  // Three expiries in a row would end the session past the retry limit, so a timer left
  // running with nothing outstanding shows as an RST
  task automatic expect_timer_stopped(input int s, input tcp_state_e state, input string label);
    seq_t next;
    next = status[s].snd_nxt;
    for (int i = 0; i < int'(ticks(RTO_INITIAL + 2 * RTO_INITIAL + 4 * RTO_INITIAL)) +
         int'(TIMER_SLACK); i++) begin
      if (status[s].state != state || want[s].rst || want[s].retransmit || want[s].fin ||
          status[s].snd_nxt != next) begin
        expect_that(1'b0, $sformatf(
                    "%s: timer ran with nothing outstanding (state %s, snd_nxt %08h, rst %b)",
                    label, status[s].state.name(), status[s].snd_nxt, want[s].rst));
        return;
      end
      @(negedge clk);
    end
  endtask

  // Wait for the timeout's move back, counted from the commit that the timer must cover
  task automatic expect_move_back(input int s, input seq_t target, input longint commit_cycle,
                                  input string label);
    longint elapsed;
    longint limit;
    limit = longint'(ticks(RTO_INITIAL)) + longint'(TIMER_SLACK);
    while (status[s].snd_nxt != target && cycle - commit_cycle <= limit) begin
      @(negedge clk);
    end
    elapsed = cycle - commit_cycle;
    expect_that(status[s].snd_nxt == target, $sformatf(
                "%s: no timeout within %0d cycles of the commit, snd_nxt %08h, expected %08h",
                label, limit, status[s].snd_nxt, target));
    expect_that(status[s].snd_nxt != target || elapsed >= longint'(ticks(RTO_INITIAL - 1)),
                $sformatf("%s: timeout %0d cycles after the commit, expected at least %0d",
                          label, elapsed, ticks(RTO_INITIAL - 1)));
  endtask

  // Segment A outstanding, then B (new data, or the FIN after CLOSE) committed with the ACK of
  // all of A lead cycles ahead of B's end, or applied before B starts
  task automatic check_ack_meets_commit(input int s, input bit fin, input int lead,
                                        input bit early);
    logic [15:0] window;
    seq_t        a_end;
    seq_t        b_end;
    longint      commit_cycle;
    string       label;
    tcp_state_e  sent_state;

    if (early) begin
      label = "ACK before the start";
    end else if (lead == 0) begin
      label = "ACK in the cycle of the commit";
    end else if (lead < 0) begin
      label = "ACK a cycle after the commit";
    end else begin
      label = $sformatf("ACK %0d cycle%s ahead of the commit", lead, lead > 1 ? "s" : "");
    end
    label = $sformatf("%s, %s", fin ? "FIN" : "data", label);
    $display("  %s", label);
    reset_unit();

    // Open the session and commit A
    window = s == 0 ? PEER_WINDOW : 16'd600;
    open_session(s, window, s == 0, s == 0 ? 16'd1460 : 16'd0);
    send_data(s, 16);
    a_end = status[s].snd_max;

    // Acknowledge A with nothing else committed
    if (early) begin
      peer_ack(s, a_end, window);
      expect_that(status[s].snd_una == a_end, $sformatf("%s: A not acknowledged", label));
      expect_timer_stopped(s, TCP_ESTABLISHED, $sformatf("%s, A acknowledged", label));
    end

    // Start B
    if (fin) begin
      issue(s, COMMAND_CLOSE);
      expect_want_within(s, WANT_FIN, 4, label);
      expect_that(want[s].snd_nxt == a_end, $sformatf("%s: FIN at %08h, expected %08h", label,
                                                      want[s].snd_nxt, a_end));
      start_segment(s, SEGMENT_FIN, a_end, 0, FLAG_FIN | FLAG_ACK);
      b_end = a_end + 1;
      sent_state = TCP_FIN_WAIT_1;
    end else begin
      expect_want_within(s, WANT_DATA, 8, label);
      start_segment(s, SEGMENT_DATA, a_end, 8, FLAG_ACK);
      b_end = a_end + 8;
      sent_state = TCP_ESTABLISHED;
    end

    // End B with the ACK around its commit
    if (early) begin
      idle(fin ? 7 : 8);
      end_segment(s, 1'b1);
      commit_cycle = cycle;
    end else begin
      end_with_ack(s, fin ? 7 : 8, lead, a_end, window, commit_cycle);
    end
    idle(2);
    expect_that(status[s].snd_una == a_end && status[s].snd_max == b_end &&
                status[s].snd_nxt == b_end, $sformatf(
                "%s: snd_una %08h, snd_nxt %08h, snd_max %08h, expected %08h, %08h, %08h",
                label, status[s].snd_una, status[s].snd_nxt, status[s].snd_max, a_end, b_end,
                b_end));
    expect_that(status[s].state == sent_state, $sformatf("%s: state %s, expected %s", label,
                                                         status[s].state.name(),
                                                         sent_state.name()));

    // Time out B and send it again
    expect_move_back(s, a_end, commit_cycle, label);
    if (fin) begin
      expect_want_within(s, WANT_FIN, 4, $sformatf("%s: FIN again", label));
      expect_that(want[s].snd_nxt == a_end && !want[s].retransmit, $sformatf(
                  "%s: FIN again at %08h with retransmit %b, expected alone at %08h", label,
                  want[s].snd_nxt, want[s].retransmit, a_end));
      expect_that(status[s].state == TCP_FIN_WAIT_1, $sformatf(
                  "%s: state %s at the timeout", label, status[s].state.name()));
      send_segment(s, SEGMENT_FIN, a_end, 0, FLAG_FIN | FLAG_ACK, 1'b1);
    end else begin
      expect_want_within(s, WANT_RETRANSMIT, 12, $sformatf("%s: resend", label));
      expect_that(want[s].retransmit_limit == 16'd8, $sformatf(
                  "%s: retransmit limit %0d, expected 8", label, want[s].retransmit_limit));
      send_segment(s, SEGMENT_RETRANSMIT, a_end, 8, FLAG_ACK, 1'b1);
    end
    idle(3);
    expect_that(status[s].snd_nxt == b_end && status[s].state == sent_state, $sformatf(
                "%s: after the resend snd_nxt %08h in %s", label, status[s].snd_nxt,
                status[s].state.name()));

    // Acknowledge B
    peer_ack(s, b_end, window);
    if (fin) begin
      expect_state_within(s, TCP_FIN_WAIT_2, 3, $sformatf("%s: FIN acknowledged", label));
    end else begin
      expect_that(status[s].snd_una == b_end, $sformatf("%s: B not acknowledged", label));
      expect_timer_stopped(s, TCP_ESTABLISHED, $sformatf("%s, B acknowledged", label));
    end
    expect_that(foreign_steps == 0, $sformatf(
                "%s: a counter other than DUPLICATE_ACKS and RX_BYTES stepped", label));
  endtask

  // An ACK of every earlier byte meets the commit of the next data segment or of the FIN
  task automatic case_ack_meets_commit();
    begin_case("ack_meets_commit");

    // Send data on session 0, across its sequence wrap, and the FIN on session 1
    for (int s = 0; s < 2; s++) begin
      check_ack_meets_commit(s, s == 1, 0, 1'b1);
      for (int lead = 2; lead >= -1; lead--) begin
        check_ack_meets_commit(s, s == 1, lead, 1'b0);
      end
    end
    end_case();
  endtask

  // Segments that the transmit stand-in below chose for one session, in order
  typedef struct packed {
    segment_kind_e    kind;
    logic [SEQ_W-1:0] seq;
    logic             with_ack;
    logic [SEQ_W-1:0] ack;
    logic [15:0]      ip_id;
  } tx_frame_t;

  // Session of the stand-in cases, and an ACK of an earlier connection
  localparam int CHOICE_SESSION = 0;
  localparam logic [SEQ_W-1:0] OLD_ACK = 32'h5555_0000;

  // Cycles past a close in which a timer left running would have used up its retries
  localparam int QUIET_CYCLES = 2 * DIVIDER * (RTO_INITIAL + 2 * RTO_INITIAL + RTO_MAX);

  // Cycles that the stand-in holds a SYN retry, as behind another session's frame
  localparam int RETRY_HOLD = 2;

  segment_start_t tx_chosen;
  int             tx_session;
  int             tx_start_at;
  int             tx_end_at;
  int             tx_busy_until;
  bit             tx_timer_seen;
  tx_frame_t      tx_frames[$];

  // Name a cycle relative to the named one. Each text is built apart, because a ternary of
  // string literals is formatted with padding by Verilator.
  function automatic string relative_cycle(input string base, input int offset);
    if (offset < 0) begin
      return $sformatf("%s%0d", base, offset);
    end
    if (offset > 0) begin
      return $sformatf("%s+%0d", base, offset);
    end
    return base;
  endfunction

  function automatic string frame_text(input tx_frame_t frame);
    segment_kind_e kind;
    string         text;
    kind = frame.kind;
    text = $sformatf("%s at %08h", kind.name(), frame.seq);
    if (frame.with_ack) begin
      text = {text, $sformatf(" with ACK %08h", frame.ack)};
    end
    return {text, $sformatf(", identification %0d", frame.ip_id)};
  endfunction

  function automatic string frames_text();
    string text;
    text = "";
    foreach (tx_frames[i]) begin
      if (i != 0) begin
        text = {text, "; "};
      end
      text = {text, frame_text(tx_frames[i])};
    end
    if (tx_frames.size() == 0) begin
      text = "nothing";
    end
    return text;
  endfunction

  // Retransmission timer of each session, which no port shows
  logic [SESSIONS-1:0] resend_running;

  for (genvar g = 0; g < SESSIONS; g++) begin : g_resend_peek
    assign resend_running[g] = dut.g_session[g].u_tcp.resend_running;
  end

  // Start the stand-in for a session with no frame open and the wire taken by other sessions
  // until busy_until
  task automatic tx_reset(input int first, input int busy_until,
                          input int session = CHOICE_SESSION);
    tx_chosen = '0;
    tx_session = session;
    tx_start_at = first - 1;
    tx_end_at = first - 1;
    tx_busy_until = busy_until;
    tx_timer_seen = 1'b0;
    tx_frames.delete();
  endtask

  // Drive a command and a summary of the stand-in's session for cycle t, and play the transmit
  // unit: choice from the wants (RST, SYN, pure ACK) at a free frame boundary, start three cycles
  // later, commit at c + 8
  task automatic tx_cycle(input int t, input command_e code, input segment_summary_t segment,
                          input string label);
    int        s;
    tx_frame_t frame;
    s = tx_session;
    command_valid = code != COMMAND_NONE;
    command_session = session_t'(s);
    command = code;
    summary = segment;
    segment_start = t == tx_start_at ? tx_chosen : '0;
    segment_end = '0;
    if (t == tx_end_at) begin
      segment_end.valid = 1'b1;
      segment_end.session = session_t'(s);
      segment_end.commit = 1'b1;
    end

    // Choose once the last frame has ended and the wire is free
    if (t > tx_end_at && t >= tx_busy_until && (want[s].rst || want[s].syn || want[s].ack)) begin
      tx_chosen = '0;
      tx_chosen.valid = 1'b1;
      tx_chosen.session = session_t'(s);
      if (want[s].rst) begin
        tx_chosen.kind = SEGMENT_RST;
        tx_chosen.seq = want[s].rst_seq;
        tx_chosen.flags = want[s].rst_with_ack ? FLAG_RST | FLAG_ACK : FLAG_RST;
      end else if (want[s].syn) begin
        tx_chosen.kind = SEGMENT_SYN;
        tx_chosen.seq = want[s].snd_una;
        tx_chosen.flags = FLAG_SYN;
      end else begin
        tx_chosen.kind = SEGMENT_ACK;
        tx_chosen.seq = want[s].snd_nxt;
        tx_chosen.flags = FLAG_ACK;
      end
      frame.kind = tx_chosen.kind;
      frame.seq = tx_chosen.seq;
      frame.with_ack = tx_chosen.flags[TCP_ACK];
      frame.ack = tx_chosen.kind == SEGMENT_RST ? want[s].rst_ack : want[s].rcv_nxt;
      frame.ip_id = want[s].ip_id;
      tx_frames.push_back(frame);
      tx_start_at = t + 3;
      tx_end_at = t + 8;
    end
    @(negedge clk);

    // Peek at the retransmission timer
    if (!tx_timer_seen && resend_running[s] &&
        (status[s].state == TCP_CLOSED ||
         status[s].state == TCP_ESTABLISHED && status[s].snd_una == status[s].snd_max)) begin
      tx_timer_seen = 1'b1;
      expect_that(1'b0, $sformatf(
                  "%s: retransmission timer running in %s, snd_una %08h, snd_max %08h, cycle %0d",
                  label, status[s].state.name(), status[s].snd_una, status[s].snd_max, t));
    end
  endtask

  task automatic tx_release();
    command_valid = 1'b0;
    command = COMMAND_NONE;
    summary = '0;
    segment_start = '0;
    segment_end = '0;
  endtask

  // Check the count of frames chosen, and one of them. An ip_id below 0 is not checked.
  task automatic expect_frame_count(input int count, input string label);
    expect_that(tx_frames.size() == count, $sformatf(
                "%s: %0d frames (%s), expected %0d", label, tx_frames.size(), frames_text(),
                count));
  endtask

  task automatic expect_frame(input int index, input segment_kind_e kind, input seq_t seq,
                              input bit with_ack, input int ip_id, input string label);
    tx_frame_t frame;
    string     expected;
    expected = $sformatf("%s at %08h", kind.name(), seq);
    if (with_ack) begin
      expected = {expected, " with ACK"};
    end
    if (ip_id >= 0) begin
      expected = {expected, $sformatf(", identification %0d", ip_id)};
    end
    if (index >= tx_frames.size()) begin
      expect_that(1'b0, $sformatf("%s: no frame %0d (%s), expected %s", label, index,
                                  frames_text(), expected));
      return;
    end
    frame = tx_frames[index];
    expect_that(
        frame.kind == kind && frame.seq == seq && frame.with_ack == with_ack &&
            (ip_id < 0 || frame.ip_id == 16'(ip_id)), $sformatf(
        "%s: frame %0d is %s, expected %s", label, index, frame_text(frame), expected));
  endtask

  // Segments that meet a reconnection: three of the previous connection, acknowledging its
  // ISS + 1, and the new connection's SYN-ACK
  typedef enum int unsigned {
    LATE_SYN_ACK,
    LATE_RST_ACK,
    LATE_ACK,
    NEW_SYN_ACK
  } late_kind_e;

  localparam int LATE_SESSION = 1;
  localparam logic [SEQ_W-1:0] NEXT_ISS = 32'h6000_0017;
  localparam logic [SEQ_W-1:0] NEXT_IRS = 32'h2400_0100;

  // Cycles around the CONNECT that the transmit stand-in plays
  localparam int LATE_LEAD = 6;
  localparam int LATE_TAIL = 24;

  function automatic string late_name(input late_kind_e kind);
    case (kind)
      LATE_SYN_ACK: return "old SYN-ACK";
      LATE_RST_ACK: return "old RST-ACK";
      LATE_ACK: return "old ACK";
      default: return "new SYN-ACK";
    endcase
  endfunction

  function automatic string connect_cycle(input int offset);
    return relative_cycle("CONNECT", offset);
  endfunction

  // Run one connection with ISS A, abort it, let its sweep end, then CONNECT with ISS B and give
  // the summary offset cycles from the CONNECT, choosing and reporting segments from the wants
  // as the transmit unit does (choice c, start c + 3, last beat c + 8)
  task automatic check_late_segment(input late_kind_e kind, input int offset);
    int               s;
    string            label;
    segment_summary_t late;
    seq_t             expected_rst;
    bit               meets_closed;
    bit               establishes;
    bit               draws_rst;
    int               rsts;
    int               syns;
    seq_t             rst_seq;
    bit               rst_with_ack;
    seq_t             syn_seq;

    label = $sformatf("%s, summary at %s", late_name(kind), connect_cycle(offset));
    s = LATE_SESSION;
    reset_unit();

    // Open with ISS A and abort
    open_session(s, 16'd600, 1'b0, 16'd0);
    issue(s, COMMAND_ABORT);
    expect_want_within(s, WANT_RST, 4, label);
    send_segment(s, SEGMENT_RST, want[s].rst_seq, 0, FLAG_RST | FLAG_ACK, 1'b1);

    // Wait for the end sweep, then move the ISS register to B
    for (int i = 0; i < int'(FLUSH_DELAY + SWEEP_CYCLES) + 20 && alerts_seen[s] == 0; i++) begin
      @(negedge clk);
    end
    expect_that(alerts_seen[s] == 1 && status[s].state == TCP_CLOSED && !want[s].rst, $sformatf(
                "%s: first connection not ended", label));
    session_cfg[s].iss = NEXT_ISS;
    idle(2);

    // Build the summary
    late = '0;
    late.valid = 1'b1;
    late.session = session_t'(s);
    late.window = 16'd600;
    case (kind)
      LATE_SYN_ACK: begin
        late.flags = FLAG_SYN | FLAG_ACK;
        late.seq = IRS[s];
        late.ack = ISS[s] + 1;
        late.acceptable = 1'b1;
      end
      LATE_RST_ACK: begin
        late.flags = FLAG_RST | FLAG_ACK;
        late.seq = IRS[s] + 1;
        late.ack = ISS[s] + 1;
        late.window = '0;
      end
      LATE_ACK: begin
        late.flags = FLAG_ACK;
        late.seq = IRS[s] + 1;
        late.ack = ISS[s] + 1;
      end
      default: begin
        late.flags = FLAG_SYN | FLAG_ACK;
        late.seq = NEXT_IRS;
        late.ack = NEXT_ISS + 1;
        late.acceptable = 1'b1;
      end
    endcase

    // Work out the outcome. A summary compared in or before the CONNECT's cycle met CLOSED.
    meets_closed = offset <= 0;
    establishes = kind == NEW_SYN_ACK && !meets_closed;
    draws_rst = kind != LATE_RST_ACK && !establishes;
    expected_rst = late.ack;

    // Play the CONNECT, the summary and the transmit unit cycle by cycle
    tx_reset(-LATE_LEAD, -LATE_LEAD, s);
    for (int t = -LATE_LEAD; t <= LATE_TAIL; t++) begin
      tx_cycle(t, t == 0 ? COMMAND_CONNECT : COMMAND_NONE, t == offset ? late : '0, label);
    end
    tx_release();
    expect_that(tx_end_at < LATE_TAIL, $sformatf("%s: frame still open at the end", label));

    // Count the SYNs and RSTs chosen, keeping the last of each
    rsts = 0;
    syns = 0;
    rst_seq = '0;
    rst_with_ack = 1'b0;
    syn_seq = '0;
    foreach (tx_frames[i]) begin
      if (tx_frames[i].kind == SEGMENT_RST) begin
        rsts++;
        rst_seq = tx_frames[i].seq;
        rst_with_ack = tx_frames[i].with_ack;
      end else if (tx_frames[i].kind == SEGMENT_SYN) begin
        syns++;
        syn_seq = tx_frames[i].seq;
      end
    end

    // Check the state and the numbers
    if (establishes) begin
      expect_that(status[s].state == TCP_ESTABLISHED && status[s].snd_una == NEXT_ISS + 1 &&
                  status[s].rcv_nxt == NEXT_IRS + 1, $sformatf(
                  "%s: state %s, snd_una %08h, rcv_nxt %08h, expected ESTABLISHED, %08h, %08h",
                  label, status[s].state.name(), status[s].snd_una, status[s].rcv_nxt,
                  NEXT_ISS + 1, NEXT_IRS + 1));
    end else begin
      expect_that(status[s].state == TCP_SYN_SENT && status[s].snd_una == NEXT_ISS &&
                  status[s].snd_max == NEXT_ISS, $sformatf(
                  "%s: state %s, snd_una %08h, snd_max %08h, expected SYN_SENT at %08h", label,
                  status[s].state.name(), status[s].snd_una, status[s].snd_max, NEXT_ISS));
    end
    expect_that(status[s].last_error == ERROR_NONE && losses_seen[s] == 1, $sformatf(
                "%s: last error %s after %0d loss pulses, expected NONE after 1", label,
                status[s].last_error.name(), losses_seen[s]));

    // Check the SYN and the RST that were sent
    expect_that(syns == 1 && syn_seq == NEXT_ISS, $sformatf(
                "%s: %0d SYNs, the last at %08h, expected 1 at %08h", label, syns, syn_seq,
                NEXT_ISS));
    if (draws_rst) begin
      expect_that(rsts == 1 && rst_seq == expected_rst && !rst_with_ack, $sformatf(
                  "%s: %0d RSTs, the last at %08h with ACK %b, expected 1 at %08h without ACK",
                  label, rsts, rst_seq, rst_with_ack, expected_rst));
    end else begin
      expect_that(rsts == 0, $sformatf("%s: %0d RSTs, expected none", label, rsts));
    end
    expect_that(!want[s].rst && !want[s].syn, $sformatf("%s: RST %b or SYN %b still wanted",
                                                         label, want[s].rst, want[s].syn));
  endtask

  // A segment of the previous connection, or the SYN-ACK of the new one, compared from three
  // cycles before to three cycles after a CONNECT
  task automatic case_late_segment_at_connect();
    late_kind_e kind;
    begin_case("late_segment_at_connect");
    for (int offset = -3; offset <= 3; offset++) begin
      $display("  summary at %s", connect_cycle(offset));
      kind = kind.first();
      do begin
        check_late_segment(kind, offset);
        kind = kind.next();
      end while (kind != kind.first());
    end
    end_case();
  endtask

  function automatic segment_summary_t closed_segment(input logic [5:0] flags, input seq_t seq,
                                                      input seq_t ack, input int unsigned length);
    segment_summary_t segment;
    segment = '0;
    segment.valid = 1'b1;
    segment.session = session_t'(CHOICE_SESSION);
    segment.flags = flags;
    segment.seq = seq;
    segment.ack = ack;
    segment.window = 16'd600;
    segment.length = 16'(length);
    return segment;
  endfunction

  // ABORT from one to five cycles after CONNECT, around the start of the SYN chosen at CONNECT + 1
  task automatic check_abort_after_connect(input int delay);
    int    s;
    string label;
    s = CHOICE_SESSION;
    label = $sformatf("ABORT at %s", connect_cycle(delay));
    reset_unit();
    tx_reset(-2, -2);
    for (int t = -2; t <= QUIET_CYCLES; t++) begin
      if (t == 0) begin
        tx_cycle(t, COMMAND_CONNECT, '0, label);
      end else if (t == delay) begin
        tx_cycle(t, COMMAND_ABORT, '0, label);
      end else begin
        tx_cycle(t, COMMAND_NONE, '0, label);
      end
    end
    tx_release();

    // The SYN still goes, then the RST at snd_nxt, which is the ISS until a SYN-ACK
    expect_frame_count(2, label);
    expect_frame(0, SEGMENT_SYN, ISS[s], 1'b0, 0, label);
    expect_frame(1, SEGMENT_RST, ISS[s], 1'b1, 1, label);
    expect_that(status[s].state == TCP_CLOSED && status[s].last_error == ERROR_ABORTED &&
                losses_seen[s] == 1 && alerts_seen[s] == 1, $sformatf(
                "%s: state %s, last error %s, %0d losses, %0d alerts, expected CLOSED, ABORTED",
                label, status[s].state.name(), status[s].last_error.name(), losses_seen[s],
                alerts_seen[s]));
    expect_that(!want[s].rst && !want[s].syn, $sformatf("%s: RST %b or SYN %b still wanted", label,
                                                         want[s].rst, want[s].syn));
  endtask

  // A SYN retry, held two cycles, and an RST-ACK or a SYN-ACK of ISS + 1 compared from one cycle
  // before to two cycles after the retry's choice
  task automatic check_syn_retry_meets(input bit establishes, input int offset);
    int               s;
    string            label;
    segment_summary_t answer;
    segment_summary_t segment;
    int               choice;
    int               last;
    s = CHOICE_SESSION;
    if (establishes) begin
      label = "SYN-ACK";
    end else begin
      label = "RST-ACK";
    end
    label = $sformatf("%s at %s", label, relative_cycle("the retry's choice", offset));
    reset_unit();

    answer = '0;
    answer.valid = 1'b1;
    answer.session = session_t'(s);
    answer.seq = IRS[s];
    answer.ack = ISS[s] + 1;
    if (establishes) begin
      answer.flags = FLAG_SYN | FLAG_ACK;
      answer.window = PEER_WINDOW;
      answer.acceptable = 1'b1;
    end else begin
      answer.flags = FLAG_RST | FLAG_ACK;
    end

    // Run until the retry, then long enough for a leftover timer to use up its retries
    tx_reset(-2, -2);
    choice = -1;
    last = int'(ticks(RTO_INITIAL) + TIMER_SLACK) + 20;
    for (int t = -2; t <= last; t++) begin
      if (choice < 0 && tx_frames.size() == 1 && t > tx_end_at && want[s].syn) begin
        choice = t + RETRY_HOLD;
        tx_busy_until = choice;
        last = choice + QUIET_CYCLES;
      end
      segment = '0;
      if (choice >= 0 && t == choice + offset) begin
        segment = answer;
      end
      if (t == 0) begin
        tx_cycle(t, COMMAND_CONNECT, segment, label);
      end else begin
        tx_cycle(t, COMMAND_NONE, segment, label);
      end
    end
    tx_release();
    expect_that(choice >= 0, $sformatf("%s: no SYN retry", label));

    // Both SYNs go. The RST-ACK closes the session, the SYN-ACK establishes it.
    expect_frame(0, SEGMENT_SYN, ISS[s], 1'b0, 0, label);
    expect_frame(1, SEGMENT_SYN, ISS[s], 1'b0, 1, label);
    if (establishes) begin
      expect_frame_count(3, label);
      expect_frame(2, SEGMENT_ACK, ISS[s] + 1, 1'b1, 2, label);
      expect_that(status[s].state == TCP_ESTABLISHED && status[s].snd_una == ISS[s] + 1 &&
                  status[s].snd_nxt == ISS[s] + 1 && status[s].snd_max == ISS[s] + 1 &&
                  status[s].rcv_nxt == IRS[s] + 1, $sformatf(
                  "%s: state %s, snd_una %08h, snd_nxt %08h, snd_max %08h, rcv_nxt %08h", label,
                  status[s].state.name(), status[s].snd_una, status[s].snd_nxt,
                  status[s].snd_max, status[s].rcv_nxt));
      expect_that(status[s].last_error == ERROR_NONE && losses_seen[s] == 0 &&
                  !want[s].retransmit, $sformatf(
                  "%s: last error %s, %0d losses, retransmission %b, expected NONE, 0, 0", label,
                  status[s].last_error.name(), losses_seen[s], want[s].retransmit));
    end else begin
      expect_frame_count(2, label);
      expect_that(status[s].state == TCP_CLOSED && status[s].last_error == ERROR_RESET &&
                  losses_seen[s] == 1 && alerts_seen[s] == 1, $sformatf(
                  "%s: state %s, last error %s, %0d losses, %0d alerts, expected CLOSED, RESET",
                  label, status[s].state.name(), status[s].last_error.name(), losses_seen[s],
                  alerts_seen[s]));
    end
  endtask

  // A close between the choice of a SYN and its start leaves no retransmission timer
  task automatic case_syn_start_after_close();
    begin_case("syn_start_after_close");
    for (int delay = 1; delay <= 5; delay++) begin
      $display("  ABORT at %s", connect_cycle(delay));
      check_abort_after_connect(delay);
    end
    for (int offset = -1; offset <= 2; offset++) begin
      $display("  RST-ACK and SYN-ACK at %s", relative_cycle("the SYN retry's choice", offset));
      check_syn_retry_meets(1'b0, offset);
      check_syn_retry_meets(1'b1, offset);
    end
    end_case();
  endtask

  // An RST for a closed session is chosen, and a second segment for it is applied before the
  // first RST starts. The second acknowledges another number, or has no ACK while the first
  // acknowledged 0, so that both RSTs go at 0 and differ in the ACK flag.
  task automatic check_rst_owed_since_chosen(input bit second_with_ack, input int offset);
    int               s;
    string            label;
    segment_summary_t first;
    segment_summary_t second;
    seq_t             first_seq;
    seq_t             second_seq;
    seq_t             second_ack;
    s = CHOICE_SESSION;
    if (second_with_ack) begin
      first_seq = OLD_ACK;
      second_seq = OLD_ACK + 32'h40;
      first = closed_segment(FLAG_ACK, 32'h0000_0100, first_seq, 0);
      second = closed_segment(FLAG_ACK, 32'h0000_0100, second_seq, 0);
      label = $sformatf("second ACK at %s", relative_cycle("the choice", offset));
    end else begin
      first_seq = '0;
      second_seq = '0;
      second_ack = 32'h0000_0208;
      first = closed_segment(FLAG_ACK, 32'h0000_0100, first_seq, 0);
      second = closed_segment('0, 32'h0000_0200, '0, 8);
      label = $sformatf("second without ACK at %s", relative_cycle("the choice", offset));
    end
    reset_unit();

    // The first summary at -8, the wire free from 0, where the first RST is chosen
    tx_reset(-10, 0);
    for (int t = -10; t <= 30; t++) begin
      if (t == -8) begin
        tx_cycle(t, COMMAND_NONE, first, label);
      end else if (t == offset) begin
        tx_cycle(t, COMMAND_NONE, second, label);
      end else begin
        tx_cycle(t, COMMAND_NONE, '0, label);
      end
    end
    tx_release();

    expect_frame_count(2, label);
    expect_frame(0, SEGMENT_RST, first_seq, 1'b0, -1, label);
    expect_frame(1, SEGMENT_RST, second_seq, !second_with_ack, -1, label);
    if (tx_frames.size() == 2) begin
      expect_that(tx_frames[1].ip_id == tx_frames[0].ip_id + 16'd1, $sformatf(
                  "%s: identifications %0d and %0d, expected consecutive", label,
                  tx_frames[0].ip_id, tx_frames[1].ip_id));
      if (!second_with_ack) begin
        expect_that(tx_frames[1].ack == second_ack, $sformatf(
                    "%s: second RST acknowledges %08h, expected %08h", label, tx_frames[1].ack,
                    second_ack));
      end
    end
    expect_that(status[s].state == TCP_CLOSED && losses_seen[s] == 0 && !want[s].rst, $sformatf(
                "%s: state %s, %0d losses, RST %b still wanted", label, status[s].state.name(),
                losses_seen[s], want[s].rst));
  endtask

  task automatic case_rst_owed_since_chosen();
    begin_case("rst_owed_since_chosen");
    for (int offset = -1; offset <= 2; offset++) begin
      $display("  second segment at %s", relative_cycle("the first RST's choice", offset));
      check_rst_owed_since_chosen(1'b1, offset);
      check_rst_owed_since_chosen(1'b0, offset);
    end
    end_case();
  endtask

  // An RST for the closed session applied one or two cycles before a CONNECT, with the wire
  // taken by other sessions until the cycle after it
  task automatic check_rst_before_connect(input int lead);
    int    s;
    string label;
    s = CHOICE_SESSION;
    label = $sformatf("RST owed at %s", connect_cycle(-lead));
    reset_unit();
    tx_reset(-10, 1);
    for (int t = -10; t <= 24; t++) begin
      if (t == -lead - 1) begin
        tx_cycle(t, COMMAND_NONE, closed_segment(FLAG_ACK, 32'h0000_0100, OLD_ACK, 0), label);
      end else if (t == 0) begin
        tx_cycle(t, COMMAND_CONNECT, '0, label);
      end else begin
        tx_cycle(t, COMMAND_NONE, '0, label);
      end
    end
    tx_release();

    expect_frame_count(2, label);
    expect_frame(0, SEGMENT_SYN, ISS[s], 1'b0, 0, label);
    expect_frame(1, SEGMENT_RST, OLD_ACK, 1'b0, 1, label);
    expect_that(status[s].state == TCP_SYN_SENT && status[s].snd_max == ISS[s] &&
                status[s].last_error == ERROR_NONE && losses_seen[s] == 0, $sformatf(
                "%s: state %s, snd_max %08h, last error %s, %0d losses, expected SYN_SENT at %08h",
                label, status[s].state.name(), status[s].snd_max, status[s].last_error.name(),
                losses_seen[s], ISS[s]));
  endtask

  // An RST chosen in CLOSED at 0 that starts one to three cycles after a CONNECT. A SYN-ACK after
  // the SYN draws the next frame, a pure ACK.
  task automatic check_rst_chosen_before_connect(input int connect_at);
    int               s;
    string            label;
    segment_summary_t answer;
    s = CHOICE_SESSION;
    label = $sformatf("RST start at %s", connect_cycle(3 - connect_at));
    reset_unit();
    answer = '0;
    answer.valid = 1'b1;
    answer.session = session_t'(s);
    answer.flags = FLAG_SYN | FLAG_ACK;
    answer.seq = IRS[s];
    answer.ack = ISS[s] + 1;
    answer.window = PEER_WINDOW;
    answer.acceptable = 1'b1;
    tx_reset(-10, 0);
    for (int t = -10; t <= 40; t++) begin
      if (t == -8) begin
        tx_cycle(t, COMMAND_NONE, closed_segment(FLAG_ACK, 32'h0000_0100, OLD_ACK, 0), label);
      end else if (t == connect_at) begin
        tx_cycle(t, COMMAND_CONNECT, '0, label);
      end else if (t == 20) begin
        tx_cycle(t, COMMAND_NONE, answer, label);
      end else begin
        tx_cycle(t, COMMAND_NONE, '0, label);
      end
    end
    tx_release();

    expect_frame_count(3, label);
    expect_frame(0, SEGMENT_RST, OLD_ACK, 1'b0, -1, label);
    expect_frame(1, SEGMENT_SYN, ISS[s], 1'b0, 0, label);
    expect_frame(2, SEGMENT_ACK, ISS[s] + 1, 1'b1, 1, label);
    expect_that(status[s].state == TCP_ESTABLISHED && status[s].last_error == ERROR_NONE &&
                losses_seen[s] == 0, $sformatf(
                "%s: state %s, last error %s, %0d losses, expected ESTABLISHED", label,
                status[s].state.name(), status[s].last_error.name(), losses_seen[s]));
  endtask

  // An ACK of a wrong number compared in SYN_SENT while the wire is taken until CONNECT + 6
  task automatic check_wrong_ack_before_syn(input int offset);
    int    s;
    string label;
    seq_t  wrong;
    s = CHOICE_SESSION;
    wrong = ISS[s] + 9;
    label = $sformatf("wrong ACK at %s", connect_cycle(offset));
    reset_unit();
    tx_reset(-2, 6);
    for (int t = -2; t <= 28; t++) begin
      if (t == 0) begin
        tx_cycle(t, COMMAND_CONNECT, '0, label);
      end else if (t == offset) begin
        tx_cycle(t, COMMAND_NONE, closed_segment(FLAG_ACK, 32'h0000_0100, wrong, 0), label);
      end else begin
        tx_cycle(t, COMMAND_NONE, '0, label);
      end
    end
    tx_release();

    expect_frame_count(2, label);
    expect_frame(0, SEGMENT_SYN, ISS[s], 1'b0, 0, label);
    expect_frame(1, SEGMENT_RST, wrong, 1'b0, 1, label);
    expect_that(status[s].state == TCP_SYN_SENT && status[s].last_error == ERROR_NONE, $sformatf(
                "%s: state %s, last error %s, expected SYN_SENT, NONE", label,
                status[s].state.name(), status[s].last_error.name()));
  endtask

  // RSTs owed around a CONNECT go after the first SYN, which carries identification 0
  task automatic case_rst_across_connect();
    begin_case("rst_across_connect");
    for (int lead = 1; lead <= 2; lead++) begin
      $display("  RST owed at %s, wire busy", connect_cycle(-lead));
      check_rst_before_connect(lead);
    end
    for (int connect_at = 0; connect_at <= 2; connect_at++) begin
      $display("  RST chosen in CLOSED, started at %s", connect_cycle(3 - connect_at));
      check_rst_chosen_before_connect(connect_at);
    end
    for (int offset = 1; offset <= 3; offset++) begin
      $display("  wrong ACK at %s, wire busy", connect_cycle(offset));
      check_wrong_ack_before_syn(offset);
    end
    end_case();
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle  = 0;
    case_handshake();
    case_syn_retry_limit();
    case_syn_backoff();
    case_syn_sent_rst();
    case_syn_ack_bad_ack();
    case_data_acked();
    case_duplicate_acks();
    case_timeout_doubling();
    case_window_update();
    case_delayed_ack();
    case_probe();
    case_fin_active_close();
    case_fin_passive_close();
    case_simultaneous_close();
    case_time_wait_fin_again();
    case_fin_resend();
    case_fin_go_back();
    case_probes_answered();
    case_syn_on_established();
    case_ack_beyond_snd_max();
    case_rx_bytes_committed();
    case_closed_frame();
    case_rst_in_window();
    case_fin_wait_2_timeout();
    case_ack_past_snd_nxt();
    case_mid_word_ack();
    case_retransmit_window();
    case_zero_length_accept();
    case_orders_off_on_wire();
    case_heartbeat();
    case_abort_sequencing();
    case_end_partial_message();
    case_protocol_error();
    case_tick_stopped();
    case_reset_mid_traffic();
    case_short_window_16();
    case_short_window_8();
    case_short_window_speculative();
    case_short_window_outstanding();
    case_window_fits_head();
    case_ack_meets_commit();
    case_late_segment_at_connect();
    case_syn_start_after_close();
    case_rst_owed_since_chosen();
    case_rst_across_connect();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("session unit test failed");
    end
    $finish;
  end

endmodule
