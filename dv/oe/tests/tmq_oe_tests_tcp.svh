// TCP tests against the exchange model

  localparam int TCP_CLOSING = 5;
  localparam int TCP_TIME_WAIT = 6;
  localparam int TCP_CLOSE_WAIT = 7;

  localparam int LAST_ERROR_RESET = 1;
  localparam int LAST_ERROR_RETRIES = 2;
  localparam int LAST_ERROR_SYN_RETRIES = 3;
  localparam int LAST_ERROR_PROTOCOL = 4;

  localparam int COUNTER_RETRANSMITTED = 4;
  localparam int COUNTER_DUPLICATE_ACKS = 5;
  localparam int COUNTER_HEARTBEATS_IN = 18;
  localparam int COUNTER_HEARTBEATS_OUT = 19;
  localparam int COUNTER_SW_IN = 20;
  localparam int COUNTER_SW_OUT = 21;
  localparam int COUNTER_PROTOCOL_ERRORS = 22;
  localparam int COUNTER_RST_SENT = 23;
  localparam int COUNTER_DROPS = 24;

  localparam int unsigned TCP_RTO = 200;
  localparam int unsigned TCP_RETRIES = 3;

  // MSS registers of 1460 on both ends give segments of 1460 rounded down to a word
  localparam int unsigned TCP_SESSION_MSS = 1456;

  // Timers tick every cycle with short timeouts, after the standard set-up
  task automatic tcp_timers(input int unsigned rto = TCP_RTO, input int unsigned retries = TCP_RETRIES);
    write_ok(ADDR_TICK_DIVIDER, 32'd1);
    write_ok(ADDR_RTO_INITIAL, 32'(rto));
    write_ok(ADDR_RTO_MAX, 32'(4 * rto));
    write_ok(ADDR_RETRY_LIMIT, 32'(retries));
    write_ok(ADDR_PERSIST, 32'd300);
    write_ok(ADDR_TIME_WAIT, 32'd100);
    for (int s = 0; s < int'(SIZES.sessions); s++) exchange.client_mss[s] = 1460;
  endtask

  task automatic tcp_bring_up(input int sessions = 1, input int instruments = 8);
    setup_block();
    tcp_timers();
    for (int s = 0; s < sessions; s++) connect(s);
    set_instruments(0, instruments, sessions);
  endtask

  task automatic tcp_state(input int session, output int state, output int last_error);
    logic [31:0] value;
    read_reg(session_address(session, SESSION_STATE), value);
    state = int'(value[3:0]);
    last_error = int'(value[11:8]);
  endtask

  // Wait for a session state, reading STATE every 10 cycles
  task automatic tcp_wait_state(input int session, input int expected, input int unsigned limit,
                                input string what);
    int state;
    int last_error;
    int unsigned waited = 0;
    do begin
      step(10);
      tcp_state(session, state, last_error);
      waited += 10;
    end while (state != expected && waited < limit);
    if (state != expected) fail($sformatf("%s: session %0d in state %0d, expected %0d", what, session, state, expected));
  endtask

  task automatic tcp_expect_error(input int session, input int expected, input string what);
    int state;
    int last_error;
    tcp_state(session, state, last_error);
    if (last_error != expected) fail($sformatf("%s: last error %0d, expected %0d", what, last_error, expected));
  endtask

  // Wait for the end of a session's sweep, then tell the model of a loss it did not see
  task automatic tcp_session_end(input int session, input string what);
    logic [31:0] value;
    int unsigned waited = 0;
    do begin
      read_reg(ADDR_IRQ_STATUS, value);
      waited++;
    end while (!value[session] && waited < 2000);
    if (!value[session]) fail($sformatf("%s: session %0d event never set by the sweep", what, session));
    wait_sweep(session);
    write_ok(ADDR_IRQ_STATUS, 32'(1) << session);

    // Bytes that the exchange never received are gone with the connection
    if (model.connected[session]) model.session_end(session, cycle, 1'b0);
    while (model.committed[session].size() > exchange.committed[session].size()) begin
      void'(model.committed[session].pop_back());
    end
  endtask

  task automatic tcp_counter(input int index, output int unsigned value);
    logic [31:0] data;
    read_reg(ADDR_COUNTERS + 12'(4 * index), data);
    value = data;
  endtask

  task automatic tcp_expect_counter(input int index, input int unsigned minimum, input string what);
    int unsigned value;
    tcp_counter(index, value);
    if (value < minimum) fail($sformatf("%s: counter %0d is %0d, expected %0d or more", what, index, value, minimum));
    else note($sformatf("%s: counter %0d is %0d", what, index, value));
  endtask

  // Frames the block has sent on a session, and the newest of them
  function automatic int unsigned tcp_frames(int session);
    return exchange.tx_frames[session];
  endfunction

  function automatic bit tcp_last_is_pure_ack(int session);
    tmq_oe_exchange_pkg::segment_t last;
    if (exchange.sent_log[session].size() == 0) return 1'b0;
    last = exchange.sent_log[session][$];
    return last.flags == tmq_oe_exchange_pkg::FLAG_ACK && last.length == 0;
  endfunction

  // A few orders on the session's instruments, answered
  task automatic tcp_orders(input int first, input int count);
    for (int n = first; n < first + count; n++) push_request(KIND_NEW, n, n % 2);
    settle();
  endtask

  // Connect

  // Two SYNs lost at the exchange: the block retries on its timer and connects with the third
  task automatic test_tcp_syn_retry();
    setup_block();
    tcp_timers();
    exchange.ignore_syns[0] = 2;
    connect(0);
    if (exchange.syns_ignored[0] != 2 || exchange.tx_syn[0] != 3) begin
      fail($sformatf("%0d SYNs sent, %0d ignored, expected 3 and 2", exchange.tx_syn[0], exchange.syns_ignored[0]));
    end
    set_instruments(0, 4, 1);
    tcp_orders(0, 4);
  endtask
  `OE_TEST("oe_tcp_syn_retry", test_tcp_syn_retry)

  // SYN answered with RST: the session is lost in SYN_SENT, then connects again
  task automatic test_tcp_syn_reset();
    setup_block();
    tcp_timers();
    exchange.refuse_syn[0] = 1'b1;
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_CONNECT, RESP_OKAY, "CONNECT");
    tcp_wait_state(0, TCP_CLOSED, 2000, "refused SYN");
    tcp_expect_error(0, LAST_ERROR_RESET, "refused SYN");
    tcp_session_end(0, "refused SYN");
    if (exchange.syns_refused[0] != 1) fail("the exchange refused no SYN");
    exchange.refuse_syn[0] = 1'b0;
    connect(0);
  endtask
  `OE_TEST("oe_tcp_syn_reset", test_tcp_syn_reset)

  // Every SYN lost: the block gives up past the retry limit
  task automatic test_tcp_syn_retry_limit();
    setup_block();
    tcp_timers();
    exchange.ignore_syns[0] = 100;
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_CONNECT, RESP_OKAY, "CONNECT");
    tcp_wait_state(0, TCP_CLOSED, 20 * TCP_RTO * (TCP_RETRIES + 2), "SYN retries");
    tcp_expect_error(0, LAST_ERROR_SYN_RETRIES, "SYN retries");
    tcp_session_end(0, "SYN retries");
    if (exchange.tx_syn[0] != TCP_RETRIES + 1) fail($sformatf("%0d SYNs, expected %0d", exchange.tx_syn[0], TCP_RETRIES + 1));
    exchange.ignore_syns[0] = 0;
  endtask
  `OE_TEST("oe_tcp_syn_retry_limit", test_tcp_syn_retry_limit)

  // Data both ways

  // Orders out, answers and partial executions back on two sessions, with delayed ACKs both ways
  task automatic test_tcp_data();
    tcp_bring_up(2, 16);
    write_ok(ADDR_DELAYED_ACK, 32'd20);
    exchange.ack_delay = 30;
    exchange.execute_percent = 60;
    exchange.partial_percent = 70;
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 16; n++) push_request(round == 0 ? KIND_NEW : KIND_REPLACE, n, n % 2, 1000 + round);
      settle();
    end
    if (exchange.bytes_in[0] == 0 || exchange.bytes_in[1] == 0) fail("a session carried no data");
  endtask
  `OE_TEST("oe_tcp_data", test_tcp_data)

  // Receive checks: one frame for each drop reason, each counted under its own reason
  task automatic test_tcp_drop_reasons();
    tmq_oe_exchange_pkg::byte_q frame;
    tmq_oe_exchange_pkg::byte_q payload;
    int unsigned counts_before[9];
    int unsigned count_now;
    tcp_bring_up(1, 4);
    for (int reason = 0; reason < 9; reason++) tcp_counter(COUNTER_DROPS + reason, counts_before[reason]);
    payload = tmq_oe_exchange_pkg::zero_message(8, tmq_oe_exchange_pkg::TYPE_HEARTBEAT);
    for (int reason = 0; reason < 9; reason++) begin
      frame = exchange.make_frame(0, exchange.snd_nxt[0], exchange.rcv_nxt[0], tmq_oe_exchange_pkg::FLAG_ACK, payload);
      case (reason)
        0: frame[12] = 8'h86;
        1: frame[14] = 8'h46;
        2: frame[23] = 8'd17;
        3: frame[0] ^= 8'h01;
        4: frame[24] ^= 8'h01;
        5: frame[50] ^= 8'h01;
        6: frame[36] ^= 8'h01;
        8: frame = frame[0:45];
        default: ;
      endcase
      if (reason inside {0, 1, 2, 3, 6}) tmq_oe_exchange_pkg::refresh_checksums(frame);
      exchange.send_frame(frame, reason == 7);
      step(40);
    end
    for (int reason = 0; reason < 9; reason++) begin
      tcp_counter(COUNTER_DROPS + reason, count_now);
      if (count_now != counts_before[reason] + 1) fail($sformatf("drop reason %0d counted %0d times", reason, count_now - counts_before[reason]));
    end
    note("every drop reason counted once");
    tcp_orders(0, 4);
  endtask
  `OE_TEST("oe_tcp_drop_reasons", test_tcp_drop_reasons)

  // Losses

  // One data segment lost: the block resends it on its timer
  task automatic test_tcp_lost_segment();
    tcp_bring_up(1, 8);
    exchange.uplink.drop_next_payload = 1;
    tcp_orders(0, 1);
    tcp_expect_counter(COUNTER_RETRANSMITTED, 1, "lost segment");
    tcp_orders(1, 6);
  endtask
  `OE_TEST("oe_tcp_lost_segment", test_tcp_lost_segment)

  // Every segment lost: the timeout doubles up to its maximum and the session is lost past the limit
  task automatic test_tcp_retry_limit();
    longint times[$];
    tcp_bring_up(1, 8);
    exchange.uplink.drop_percent = 100;
    push_request(KIND_NEW, 0, 0);
    tcp_wait_state(0, TCP_CLOSED, 40 * TCP_RTO * (TCP_RETRIES + 2), "retry limit");
    tcp_expect_error(0, LAST_ERROR_RETRIES, "retry limit");
    tcp_session_end(0, "retry limit");
    for (int i = 0; i < exchange.sent_log[0].size(); i++) begin
      if (exchange.sent_log[0][i].length != 0) times.push_back(exchange.sent_log[0][i].cycle);
    end
    if (times.size() != TCP_RETRIES + 1) fail($sformatf("%0d copies of the segment, expected %0d", times.size(), TCP_RETRIES + 1));

    // The first copy's timer starts at its commit and the resend is read from the ring first
    if (times.size() > 1 && (times[1] - times[0] < longint'(TCP_RTO) ||
                             times[1] - times[0] > longint'(TCP_RTO) + 40)) begin
      fail($sformatf("resend 1 after %0d cycles, expected %0d to %0d", times[1] - times[0], TCP_RTO,
                     TCP_RTO + 40));
    end

    // Later resends follow the doubled timeout exactly, up to RTO_MAX
    for (int i = 2; i < times.size(); i++) begin
      longint expected = longint'(TCP_RTO) << (i - 1);
      if (expected > 4 * TCP_RTO) expected = 4 * TCP_RTO;
      note($sformatf("resend %0d after %0d cycles", i, times[i] - times[i-1]));
      if (times[i] - times[i-1] < expected - 2 || times[i] - times[i-1] > expected + 4) begin
        fail($sformatf("resend %0d after %0d cycles, expected %0d", i, times[i] - times[i-1], expected));
      end
    end
    if (exchange.tx_rst[0] == 0) fail("no RST at the retry limit");
    exchange.uplink.drop_percent = 0;
  endtask
  `OE_TEST("oe_tcp_retry_limit", test_tcp_retry_limit)

  // Three duplicate ACKs while data waits: the block goes back to snd_una without a timeout
  task automatic test_tcp_duplicate_acks();
    tcp_bring_up(1, 8);
    write_ok(ADDR_RTO_INITIAL, 32'd4000);
    write_ok(ADDR_RTO_MAX, 32'd8000);
    exchange.uplink.drop_next_payload = 1;
    for (int n = 0; n < 8; n++) push_request(KIND_NEW, n, n % 2, 1000, 10, 6);
    step(300);
    exchange.duplicate_acks[0] = 3;
    settle();
    tcp_expect_counter(COUNTER_DUPLICATE_ACKS, 3, "duplicate ACKs");
    tcp_expect_counter(COUNTER_RETRANSMITTED, 1, "duplicate ACKs");
  endtask
  `OE_TEST("oe_tcp_duplicate_acks", test_tcp_duplicate_acks)

  // ACKs lost: the block resends what the exchange already holds, and the exchange acknowledges again
  task automatic test_tcp_lost_ack();
    tcp_bring_up(1, 8);
    exchange.withhold_acks[0] = 2;
    exchange.answer_delay = 2 * TCP_RTO;
    tcp_orders(0, 1);
    tcp_expect_counter(COUNTER_RETRANSMITTED, 1, "lost ACK");
    if (exchange.unacceptable_in[0] == 0 && exchange.overlaps_in[0] == 0) fail("the resent bytes never reached the exchange");
    exchange.answer_delay = 0;
    tcp_orders(1, 4);
  endtask
  `OE_TEST("oe_tcp_lost_ack", test_tcp_lost_ack)

  // Answers in duplicate, reordered, overlapping and cut anywhere
  task automatic test_tcp_odd_segments();
    tcp_bring_up(1, 16);
    exchange.execute_percent = 50;
    exchange.answer_delay = 4;
    exchange.odd_segment_percent = 60;
    exchange.overlap_percent = 30;
    exchange.downlink.duplicate_percent = 20;
    exchange.downlink.reorder_percent = 20;
    exchange.downlink.delay_max = 10;
    for (int round = 0; round < 3; round++) begin
      for (int n = 0; n < 16; n++) push_request(round == 0 ? KIND_NEW : KIND_REPLACE, n, n % 2, 1000 + round);
      settle(32, 200000);
    end
    exchange.resend_last[0] = 1'b1;
    exchange.overlap_next[0] = 1'b1;
    exchange.out_of_order_next[0] = 1'b1;
    for (int n = 0; n < 16; n++) push_request(KIND_CANCEL, n, n % 2);
    settle(32, 200000);
    exchange.odd_segment_percent = 0;
    exchange.overlap_percent = 0;
    exchange.downlink.duplicate_percent = 0;
    exchange.downlink.reorder_percent = 0;
    exchange.downlink.delay_max = 0;
  endtask
  `OE_TEST("oe_tcp_odd_segments", test_tcp_odd_segments)

  // Windows

  // The exchange closes its window: the block probes at snd_una - 1, and resumes on the update
  task automatic test_tcp_zero_window();
    int unsigned probes;
    tcp_bring_up(1, 8);
    exchange.window_closed[0] = 1'b1;
    exchange.send_heartbeat(0);
    step(200);
    for (int n = 0; n < 4; n++) push_request(KIND_NEW, n, n % 2);
    step(1500);
    probes = exchange.tx_probes[0];
    if (probes == 0) fail("no window probe while the window was closed");
    else note($sformatf("%0d probes", probes));
    exchange.window_closed[0] = 1'b0;
    settle();
    if (exchange.window_updates[0] == 0) fail("no window update");
  endtask
  `OE_TEST("oe_tcp_zero_window", test_tcp_zero_window)

  // The block's window closes while its report ports are held, and it sends an update on opening
  task automatic test_tcp_window_update();
    tcp_bring_up(1, 16);
    exchange.execute_percent = 100;
    exchange.partial_percent = 100;
    u_ack_sink.hold();
    u_fill_sink.hold();
    for (int n = 0; n < 16; n++) push_request(KIND_NEW, n, n % 2, 1000, 1000);
    step(4000);
    // Hold enough executions behind the full report FIFO to close the window below one MSS
    for (int round = 0; round < 8; round++) begin
      for (int n = 0; n < 16; n++) void'(exchange.execute_order(0, {11'(2 * n + n % 2), 21'd0}, 1));
    end
    step(4000);
    if (exchange.snd_wnd[0] >= TCP_SESSION_MSS) fail($sformatf("the block's window stayed at %0d", exchange.snd_wnd[0]));
    u_ack_sink.set_ready();
    u_fill_sink.set_ready();
    settle();
    if (exchange.snd_wnd[0] < TCP_SESSION_MSS) fail($sformatf("the block's window is %0d after the ports opened", exchange.snd_wnd[0]));
  endtask
  `OE_TEST("oe_tcp_window_update", test_tcp_window_update)

  // Unacceptable segments from the exchange are dropped and answered with an ACK at once
  task automatic test_tcp_unacceptable();
    int unsigned frames;
    tcp_bring_up(1, 4);
    tcp_orders(0, 2);
    frames = tcp_frames(0);
    exchange.probe_below[0] = 1'b1;
    step(60);
    if (tcp_frames(0) != frames + 1 || !tcp_last_is_pure_ack(0)) fail("probe below rcv_nxt not answered by one ACK");
    frames = tcp_frames(0);
    exchange.beyond_window[0] = 1'b1;
    step(60);
    if (tcp_frames(0) != frames + 1 || !tcp_last_is_pure_ack(0)) fail("segment beyond the window not answered by one ACK");
    frames = tcp_frames(0);
    exchange.ack_beyond[0] = 1'b1;
    step(60);
    if (tcp_frames(0) != frames + 1 || !tcp_last_is_pure_ack(0)) fail("ACK beyond snd_max not answered by one ACK");
    frames = tcp_frames(0);
    exchange.syn_on_established[0] = 1;
    step(60);
    if (tcp_frames(0) != frames + 1 || !tcp_last_is_pure_ack(0)) fail("SYN on the session not answered by one ACK");
    tcp_wait_state(0, TCP_ESTABLISHED, 20, "after unacceptable segments");
    tcp_orders(2, 2);
  endtask
  `OE_TEST("oe_tcp_unacceptable", test_tcp_unacceptable)

  // Resets

  // RST from the exchange outside the window, inside it, then at rcv_nxt
  task automatic test_tcp_rst_in();
    int unsigned frames;
    tcp_bring_up(1, 4);
    frames = tcp_frames(0);
    exchange.rst_now[0] = tmq_oe_exchange_pkg::RST_OUTSIDE;
    step(60);
    if (tcp_frames(0) != frames) fail("RST outside the window answered");
    exchange.rst_now[0] = tmq_oe_exchange_pkg::RST_IN_WINDOW;
    step(60);
    if (tcp_frames(0) != frames + 1 || !tcp_last_is_pure_ack(0)) fail("RST inside the window not answered by a challenge ACK");
    tcp_wait_state(0, TCP_ESTABLISHED, 20, "RST inside the window");
    exchange.rst_now[0] = tmq_oe_exchange_pkg::RST_AT_RCV_NXT;
    tcp_wait_state(0, TCP_CLOSED, 200, "RST at rcv_nxt");
    tcp_expect_error(0, LAST_ERROR_RESET, "RST at rcv_nxt");
    tcp_session_end(0, "RST at rcv_nxt");
    connect(0);
  endtask
  `OE_TEST("oe_tcp_rst_in", test_tcp_rst_in)

  // ABORT: one RST at snd_max, and the exchange ends its side
  task automatic test_tcp_rst_out();
    tcp_bring_up(1, 4);
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_ABORT, RESP_OKAY, "ABORT");
    step(100);
    if (exchange.resets_in[0] != 1 || exchange.state[0] != tmq_oe_exchange_pkg::PEER_LISTEN) begin
      fail("the exchange did not take the block's RST");
    end
    tcp_expect_counter(COUNTER_RST_SENT, 1, "ABORT");
    tcp_session_end(0, "ABORT");
    connect(0);
  endtask
  `OE_TEST("oe_tcp_rst_out", test_tcp_rst_out)

  // A segment for a session in CLOSED is answered with an RST
  task automatic test_tcp_closed_session();
    tmq_oe_exchange_pkg::byte_q none;
    int unsigned resets;
    tcp_bring_up(1, 4);
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_ABORT, RESP_OKAY, "ABORT");
    step(100);
    resets = exchange.tx_rst[0];
    exchange.send_frame(exchange.make_frame(0, exchange.snd_nxt[0], exchange.rcv_nxt[0],
                                            tmq_oe_exchange_pkg::FLAG_ACK, none));
    step(100);
    if (exchange.tx_rst[0] != resets + 1) fail("no RST for a segment of a closed session");
  endtask
  `OE_TEST("oe_tcp_closed_session", test_tcp_closed_session)

  // Closes

  // CLOSE: FIN after the queued messages, the exchange's FIN, TIME_WAIT, then CLOSED
  task automatic test_tcp_close_out();
    tcp_bring_up(1, 4);
    tcp_orders(0, 2);
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_CLOSE, RESP_OKAY, "CLOSE");
    tcp_wait_state(0, TCP_TIME_WAIT, 2000, "CLOSE");
    tcp_wait_state(0, TCP_CLOSED, 2000, "TIME_WAIT");
    if (exchange.fins_in[0] != 1 || exchange.state[0] != tmq_oe_exchange_pkg::PEER_LISTEN) fail("the exchange did not close");
  endtask
  `OE_TEST("oe_tcp_close_out", test_tcp_close_out)

  // FIN from the exchange: CLOSE_WAIT, then CLOSE from software and LAST_ACK
  task automatic test_tcp_close_in();
    tcp_bring_up(1, 4);
    exchange.close_on_fin = 1'b0;
    exchange.fin_now[0] = 1'b1;
    tcp_wait_state(0, TCP_CLOSE_WAIT, 2000, "FIN in");
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_CLOSE, RESP_OKAY, "CLOSE");
    tcp_wait_state(0, TCP_CLOSED, 2000, "LAST_ACK");
    if (exchange.state[0] != tmq_oe_exchange_pkg::PEER_TIME_WAIT && exchange.state[0] != tmq_oe_exchange_pkg::PEER_LISTEN) begin
      fail("the exchange did not reach TIME_WAIT");
    end
    exchange.close_on_fin = 1'b1;
  endtask
  `OE_TEST("oe_tcp_close_in", test_tcp_close_in)

  // Both FINs cross on a slow link: CLOSING, then TIME_WAIT
  task automatic test_tcp_simultaneous_close();
    int state = TCP_ESTABLISHED;
    int last_error;
    bit closing_seen = 1'b0;
    tcp_bring_up(1, 4);
    exchange.set_delay(60, 60);
    exchange.close_on_fin = 1'b0;
    exchange.fin_now[0] = 1'b1;
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_CLOSE, RESP_OKAY, "CLOSE");
    for (int n = 0; n < 40 && state != TCP_TIME_WAIT; n++) begin
      step(5);
      tcp_state(0, state, last_error);
      closing_seen |= state == TCP_CLOSING;
    end
    if (!closing_seen) fail("CLOSING never seen");
    tcp_wait_state(0, TCP_CLOSED, 2000, "simultaneous close");
    exchange.set_delay(0, 0);
    exchange.close_on_fin = 1'b1;
  endtask
  `OE_TEST("oe_tcp_simultaneous_close", test_tcp_simultaneous_close)

  // Heartbeats and software messages

  // Heartbeats both ways on idle sessions
  task automatic test_tcp_heartbeats();
    tcp_bring_up(1, 4);
    write_ok(ADDR_HEARTBEAT_IDLE, 32'd500);
    exchange.heartbeat_interval = 700;
    step(3000);
    if (exchange.heartbeats_in[0] == 0) fail("no HEARTBEAT from the block");
    tcp_expect_counter(COUNTER_HEARTBEATS_OUT, 1, "heartbeats out");
    tcp_expect_counter(COUNTER_HEARTBEATS_IN, 1, "heartbeats in");
    exchange.heartbeat_interval = 0;
    write_ok(ADDR_HEARTBEAT_IDLE, 32'd0);
  endtask
  `OE_TEST("oe_tcp_heartbeats", test_tcp_heartbeats)

  // A software message each way, read back word by word
  task automatic test_tcp_software();
    tmq_oe_exchange_pkg::byte_q message;
    logic [31:0] status;
    logic [31:0] word;
    tcp_bring_up(1, 4);
    write_ok(ADDR_SW_TX_BUFFER, 32'h0030_0010);
    write_ok(ADDR_SW_TX_BUFFER + 12'h4, 32'h1122_3344);
    write_ok(ADDR_SW_TX_BUFFER + 12'h8, 32'h5566_7788);
    write_ok(ADDR_SW_TX_BUFFER + 12'hC, 32'h99AA_BBCC);
    write_ok(ADDR_SW_SEND, 32'h0000_1000);
    step(200);
    if (exchange.software_in[0].size() != 1 || exchange.software_in[0][0].size() != 16) begin
      fail("the software message did not reach the exchange");
    end
    tcp_expect_counter(COUNTER_SW_OUT, 1, "software out");
    message = tmq_oe_exchange_pkg::zero_message(24, 8'h40);
    for (int i = 3; i < 24; i++) message[i] = 8'(i);
    exchange.send_software(0, message);
    step(200);
    read_reg(ADDR_SW_RX_STATUS, status);
    if (status[0] != 1'b1 || status[22:16] != 7'd24) fail($sformatf("SW_RX_STATUS 0x%08h", status));
    for (int i = 0; i < 6; i++) begin
      read_reg(ADDR_SW_RX_DATA, word);
      if (word != {message[4*i+3], message[4*i+2], message[4*i+1], message[4*i]}) begin
        fail($sformatf("software word %0d is 0x%08h", i, word));
      end
    end
    tcp_expect_counter(COUNTER_SW_IN, 1, "software in");
  endtask
  `OE_TEST("oe_tcp_software", test_tcp_software)

  // A message length of 12 from the exchange aborts the session with an RST
  task automatic test_tcp_protocol_error();
    tmq_oe_exchange_pkg::byte_q bytes;
    tcp_bring_up(1, 4);
    bytes = tmq_oe_exchange_pkg::zero_message(16, 8'h40);
    bytes[0] = 8'd12;
    void'(exchange.send_raw(0, bytes));
    tcp_wait_state(0, TCP_CLOSED, 1000, "protocol error");
    tcp_expect_error(0, LAST_ERROR_PROTOCOL, "protocol error");
    tcp_session_end(0, "protocol error");
    tcp_expect_counter(COUNTER_PROTOCOL_ERRORS, 1, "protocol error");
    if (exchange.resets_in[0] != 1) fail("no RST at the exchange after the protocol error");
  endtask
  `OE_TEST("oe_tcp_protocol_error", test_tcp_protocol_error)

  // Late segments of an earlier connection

  localparam int LATE_SYN_ACK = 0;
  localparam int LATE_RST = 1;
  localparam int LATE_SPAN = 22;
  localparam int LATE_TRIES = 3;
  localparam longint LATE_WATCH = 400;

  // SYN-ACK or RST of the earlier connection, built whole so that the exchange's own state is untouched
  function automatic tmq_oe_exchange_pkg::byte_q late_frame(int kind, logic [31:0] peer_iss,
                                                            logic [31:0] acknowledged);
    tmq_oe_exchange_pkg::byte_q none;
    bit [31:0] seq = kind == LATE_SYN_ACK ? peer_iss : 32'd0;
    bit [7:0] flags = kind == LATE_SYN_ACK ? tmq_oe_exchange_pkg::FLAG_SYN | tmq_oe_exchange_pkg::FLAG_ACK :
        tmq_oe_exchange_pkg::FLAG_RST | tmq_oe_exchange_pkg::FLAG_ACK;
    return tmq_oe_exchange_pkg::build_frame(exchange.client_mac[0], exchange.exchange_mac[0],
                                            exchange.exchange_ip[0], exchange.client_ip[0],
                                            exchange.exchange_port[0], exchange.client_port[0], 16'd0,
                                            8'd64, seq, acknowledged, flags,
                                            kind == LATE_SYN_ACK ? 16'd4096 : 16'd0,
                                            kind == LATE_SYN_ACK ? 1460 : 0, none);
  endfunction

  // Wait until just after the rising edge that starts the given cycle. Frames and writes queued
  // here are picked up at the next falling edge with no race against the testbench's own.
  task automatic late_wait_cycle(input longint target);
    while (cycle < target) begin
      @(posedge clk);
      #0.1;
    end
  endtask

  // Offer CONNECT on session 0 and give its handshake cycle and the cycles from offer to handshake
  task automatic late_connect_result(input int ticket, output longint handshake, output longint latency);
    logic [1:0] resp;
    u_axi.write_wait(ticket, resp);
    if (resp != RESP_OKAY) fail($sformatf("CONNECT answered %0d", resp));
    handshake = u_axi.write_cycle_of[ticket];
    latency = handshake - u_axi.write_offer_cycle_of[ticket];
  endtask

  // Check the frames of one attempt: one SYN at the new ISS, and for a SYN-ACK one RST at its ACK
  function automatic string late_frames(int kind, string what, logic [31:0] previous_iss,
                                        logic [31:0] iss, longint handshake);
    segment_t segment;
    string    text = "";
    int       syns = 0;
    int       resets = 0;
    int       others = 0;
    foreach (frames_seen[k]) begin
      segment = parse_segment(frames_seen[k].bytes);
      text = {text, $sformatf(" %s%s@%08h (id %0d, from cycle %0d)",
                              tmq_oe_exchange_pkg::describe_flags(segment.flags),
                              frames_seen[k].abort ? " aborted" : "", segment.seq,
                              be16(frames_seen[k].bytes, 18), frames_seen[k].first_cycle - handshake)};
      if (frames_seen[k].abort || segment.local_port != LOCAL_PORT_BASE) begin
        others++;
      end else if (segment.flags == TCP_SYN) begin
        syns++;
        if (segment.seq != iss) fail($sformatf("%s: SYN with sequence number %08h, expected %08h", what, segment.seq, iss));
        if (frames_seen[k].bytes[46] != 8'h60 || frames_seen[k].bytes[54] != 8'd2 ||
            frames_seen[k].bytes[55] != 8'd4 || be16(frames_seen[k].bytes, 56) != 16'd1460) begin
          fail($sformatf("%s: SYN without the MSS option of 1460", what));
        end
      end else if ((segment.flags & TCP_RST) != 0) begin
        resets++;
        if (segment.seq != previous_iss + 32'd1 || (segment.flags & tmq_oe_exchange_pkg::FLAG_ACK) != 0 ||
            segment.window != 0) begin
          fail($sformatf("%s: RST %s seq %08h window %0d, expected R seq %08h window 0", what,
                         tmq_oe_exchange_pkg::describe_flags(segment.flags), segment.seq, segment.window,
                         previous_iss + 32'd1));
        end
      end else begin
        others++;
      end
    end
    if (syns != 1) fail($sformatf("%s: %0d SYNs sent, expected 1", what, syns));
    if (kind == LATE_SYN_ACK && resets != 1) fail($sformatf("%s: %0d RSTs sent, expected 1", what, resets));
    if (kind == LATE_RST && resets != 0) fail($sformatf("%s: %0d RSTs sent, expected none", what, resets));
    if (others != 0) fail($sformatf("%s: %0d other frames sent", what, others));
    return text == "" ? " none" : text;
  endfunction

  // One CONNECT with a late frame whose last beat ends offset cycles from the CONNECT handshake
  task automatic late_attempt(input int kind, input int offset, input logic [31:0] previous_iss,
                              input logic [31:0] iss, input logic [31:0] peer_iss,
                              inout longint latency, output int reached);
    tmq_oe_exchange_pkg::byte_q frame;
    logic [31:0] state;
    logic [31:0] next;
    longint      write_at;
    longint      frame_at;
    longint      handshake;
    longint      last_beat;
    int          lead;
    int          beats;
    int          ticket = -1;
    string       what;
    string       sent;

    write_ok(session_address(0, SESSION_ISS), iss);
    frames_seen.delete();
    step(8);

    // Schedule the frame's start and the write's offer from the latency of the last CONNECT
    frame = late_frame(kind, peer_iss, previous_iss + 32'd1);
    beats = (frame.size() + 7) / 8;
    lead = int'(latency) + offset - (beats - 1);
    write_at = cycle + 4 + (lead < 0 ? -longint'(lead) : longint'(0));
    frame_at = write_at + longint'(lead);

    late_wait_cycle(frame_at < write_at ? frame_at : write_at);
    if (frame_at <= write_at) exchange.send_frame(frame);
    if (write_at <= frame_at) ticket = u_axi.write_start(session_address(0, SESSION_COMMAND), COMMAND_CONNECT);
    late_wait_cycle(frame_at > write_at ? frame_at : write_at);
    if (frame_at > write_at) exchange.send_frame(frame);
    if (write_at > frame_at) ticket = u_axi.write_start(session_address(0, SESSION_COMMAND), COMMAND_CONNECT);

    // Measure both ends on the ports
    late_connect_result(ticket, handshake, latency);
    late_wait_cycle(frame_at + longint'(beats) + 2);
    last_beat = u_rx.frame_end_cycle;
    if (last_beat < frame_at) fail("late frame never reached the receive port");
    reached = int'(last_beat - handshake);
    what = $sformatf("late %s ending %0d cycles from the CONNECT handshake",
                     kind == LATE_SYN_ACK ? "SYN-ACK" : "RST", reached);

    // Read the session and judge the frames after the watch
    late_wait_cycle(handshake + LATE_WATCH);
    read_reg(session_address(0, SESSION_STATE), state);
    read_reg(session_address(0, SESSION_SND_NXT), next);
    sent = late_frames(kind, what, previous_iss, iss, handshake);
    note($sformatf("%s (aimed at %0d): STATE 0x%03h, SND_NXT %08h, ISS %08h after %08h, frames%s", what,
                   offset, state[11:0], next, iss, previous_iss, sent));
    if (state[3:0] != 4'(TCP_SYN_SENT)) begin
      fail($sformatf("%s: state %0d, last error %0d, expected SYN_SENT", what, state[3:0], state[11:8]));
    end
    if (next != iss) fail($sformatf("%s: SND_NXT %08h, expected %08h", what, next, iss));
  endtask

  // End the attempt's connection and let the sweep and every frame finish
  task automatic late_cleanup();
    logic [1:0]  resp;
    int unsigned waited = 0;
    write_reg(session_address(0, SESSION_COMMAND), COMMAND_ABORT, resp);
    step(20);
    wait_sweep(0);
    write_ok(ADDR_IRQ_STATUS, 32'h1);
    while ((tx_valid || u_tx.frames.size() != 0 || !exchange.network_idle()) && waited < 2000) begin
      step();
      waited++;
    end
    step(4);
    frames_seen.delete();
  endtask

  // Reconnect with a new ISS while a SYN-ACK or RST of the earlier connection arrives, its last
  // beat from 22 cycles before to 22 after the CONNECT handshake
  task automatic test_late_segment_at_connect();
    logic [31:0] previous_iss = BLOCK_ISS_BASE;
    logic [31:0] iss;
    logic [31:0] state;
    longint      handshake;
    longint      latency;
    int          reached;
    int          attempts = 0;
    watchdog(2000000);

    // A SYN retry needs RTO_INITIAL ticks (20,000 cycles), far past the watch of 400 cycles
    setup_block();
    write_ok(ADDR_TICK_DIVIDER, 32'd100);
    write_ok(ADDR_RTO_INITIAL, 32'd200);
    write_ok(ADDR_RTO_MAX, 32'd80);
    write_ok(ADDR_RETRY_LIMIT, 32'd6);
    write_ok(ADDR_PERSIST, 32'd10);
    exchange.client_mss[0] = 1460;

    // Connect, carry a few orders and abort
    late_connect_result(u_axi.write_start(session_address(0, SESSION_COMMAND), COMMAND_CONNECT), handshake,
                        latency);
    tcp_wait_state(0, TCP_ESTABLISHED, 2000, "first connection");
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_ORDERS_ON, RESP_OKAY, "ORDERS_ON");
    step(int'(QUEUE_WINDOW));
    set_instruments(0, 4, 1);
    tcp_orders(0, 4);
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_ABORT, RESP_OKAY, "ABORT");
    tcp_session_end(0, "ABORT");
    read_reg(session_address(0, SESSION_STATE), state);
    note($sformatf("first connection ended, STATE 0x%03h, CONNECT handshake %0d cycles after its offer",
                   state[11:0], latency));

    // The exchange ignores every later SYN
    exchange.ignore_syns[0] = 1000;
    keep_frames = 1'b1;
    for (int kind = LATE_SYN_ACK; kind <= LATE_RST; kind++) begin
      for (int offset = -LATE_SPAN; offset <= LATE_SPAN; offset++) begin
        int tries = 0;
        do begin
          iss = previous_iss + 32'h0100_1000;
          late_attempt(kind, offset, previous_iss, iss, exchange.iss[0] + 32'(attempts) * 32'h0001_0000,
                       latency, reached);
          late_cleanup();
          previous_iss = iss;
          attempts++;
          tries++;
        end while (reached != offset && tries < LATE_TRIES);
        if (reached != offset) fail($sformatf("offset %0d never reached in %0d tries", offset, tries));
      end
    end
    note($sformatf("%0d attempts", attempts));
    keep_frames = 1'b0;
    exchange.ignore_syns[0] = 0;
  endtask
  `OE_TEST("oe_late_segment_at_connect", test_late_segment_at_connect)
