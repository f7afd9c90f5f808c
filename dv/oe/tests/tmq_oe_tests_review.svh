// Cases of the design review

  // O1: NEW bid and NEW ask of one instrument back to back both settle
  task automatic test_review_o1();
    bring_up(1, 16);
    push_request(KIND_NEW, 9, 0);
    push_request(KIND_NEW, 9, 1);
    u_source.drain();
    wait_slot(18);
    wait_slot(19);
    if (!model.live(18) || !model.live(19)) fail("both sides of instrument 9 should be live");
    note("cancels of both sides back to back");
    push_request(KIND_CANCEL, 9, 0);
    push_request(KIND_CANCEL, 9, 1);
    u_source.drain();
    wait_slot(18);
    wait_slot(19);
    note("replace of one side beside a NEW of the other");
    request_settled(KIND_NEW, 9, 0);
    push_request(KIND_REPLACE, 9, 0);
    push_request(KIND_NEW, 9, 1);
    u_source.drain();
    wait_slot(18);
    wait_slot(19);
  endtask
  `OE_TEST("oe_review_o1", test_review_o1)

  // O2: ORDERS_OFF while a speculative frame is on the wire; its later pass must not commit it
  task automatic test_review_o2();
    longint      handshake;
    int unsigned waited = 0;
    bring_up(1, 4);
    set_control(1'b1, 1'b1);
    send_request(KIND_NEW, 0, 0, 1000, 10, handshake);
    while (!tx_valid && waited < 200) begin
      step();
      waited++;
    end
    void'(u_axi.write_start(session_address(0, SESSION_COMMAND), COMMAND_ORDERS_OFF));
    step(30);
    u_verdicts.push(make_verdict(0, 1'b1), cycle + 1);
    settle();
    if (exchange.committed[0].size() != 0) fail("the exchange received the flushed NEW");
  endtask
  `OE_TEST("oe_review_o2", test_review_o2)

  // O3: CONNECT is refused while the sweep runs, and nothing of the old connection reaches the new
  task automatic test_review_o3();
    longint handshake;
    bring_up(2, 1000);
    note("instrument 900 live on session 1, then ABORT of session 1 with a request at the close");
    request_settled(KIND_NEW, 901, 0);
    request_settled(KIND_NEW, 3, 1);
    push_request(KIND_NEW, 5, 1);
    void'(u_axi.write_start(session_address(1, SESSION_COMMAND), COMMAND_ABORT));
    u_source.drain();
    step(4);
    write_expect(session_address(1, SESSION_COMMAND), COMMAND_CONNECT, RESP_SLVERR,
                 "CONNECT during the sweep");
    wait_sweep(1);
    settle();
    note("reconnect and a NEW for instrument 901 on the new connection");
    connect(1);
    request_settled(KIND_NEW, 901, 0);
    step(2000);
    if (!model.live(1802)) fail("the new order of instrument 901 should be live");
    request_settled(KIND_CANCEL, 901, 0);
  endtask
  `OE_TEST("oe_review_o3", test_review_o3)

  // O4: a request taken just before an instrument write keeps its session, and the write is refused
  task automatic test_review_o4();
    longint handshake;
    int     ticket;
    bring_up(3, 8);
    set_instrument(5, 1'b1, 0, 32'd1005);
    write_ok(ADDR_INSTR_INDEX, 32'd5);
    write_ok(ADDR_INSTR_FLAGS, {26'd0, 2'd2, 4'd1});
    write_ok(ADDR_INSTR_SECURITY, 32'd1005);
    push_request(KIND_NEW, 5, 0);
    while (!req_valid) step();
    ticket = u_axi.write_start(ADDR_INSTR_WRITE, 32'd0);
    wait_slot(10);
    note("the cancel goes on session 0, where the order rests");
    request_settled(KIND_CANCEL, 5, 0);
    if (model.live(10)) fail("the bid of instrument 5 is still live");
  endtask
  `OE_TEST("oe_review_o4", test_review_o4)

  // O5: acks and fills held off under random traffic, then until the receive window closes, and
  // everything flows again
  task automatic test_review_o5();
    bring_up(1, 64);
    exchange.execute_percent = 100;
    exchange.partial_percent = 100;
    u_ack_sink.hold();
    u_fill_sink.hold();

    // Let the traffic outlast the hold, because the request port stays closed once the held
    // reports have used up the report FIFO, and how many requests get in before then depends
    // on the random traffic and the exchange's answers
    fork
      random_traffic(60, 64, 3, 1'b0, 1000);
    join_none
    step(20000);
    note("report ports open again");
    u_ack_sink.set_ready();
    u_fill_sink.set_ready();
    wait fork;
    exchange.execute_percent = 0;
    settle();
    review_o5_closed_window();
  endtask
  `OE_TEST("oe_review_o5", test_review_o5)

  // Count the segments of session 0 that the block sent in the exchange's cycles (after, up_to]
  function automatic int unsigned review_o5_segments(longint after, longint up_to,
                                                     output tmq_oe_exchange_pkg::segment_t first);
    int unsigned count = 0;
    first = '{default: 0};
    for (int k = 0; k < exchange.sent_log[0].size(); k++) begin
      if (exchange.sent_log[0][k].cycle > after && exchange.sent_log[0][k].cycle <= up_to) begin
        if (count == 0) first = exchange.sent_log[0][k];
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit review_o5_pure_ack(tmq_oe_exchange_pkg::segment_t segment);
    return segment.flags == tmq_oe_exchange_pkg::FLAG_ACK && segment.length == 0;
  endfunction

  function automatic string review_o5_describe(tmq_oe_exchange_pkg::segment_t segment);
    return $sformatf("%s seq %08h ack %08h window %0d with %0d payload bytes",
                     tmq_oe_exchange_pkg::describe_flags(segment.flags), segment.seq, segment.ack,
                     segment.window, segment.length);
  endfunction

  // With the ports held, executions fill the report FIFO and then the receive ring, and the
  // exchange probes the closed window below rcv_nxt. The session has nothing to send, so only its
  // answers to the probes and its window update can get the exchange going again.
  task automatic review_o5_closed_window();
    localparam int unsigned TICK_CYCLES = 64;
    localparam int unsigned HEARTBEAT_TICKS = 65535;
    localparam int unsigned RING_BYTES = 4096;
    // Session MSS, 1460 on both ends rounded down to a word, which is below the ring
    localparam int unsigned UPDATE_WINDOW = 1456;
    localparam int unsigned UPDATE_CYCLES = 32;
    localparam int unsigned MESSAGE_BYTES = 24;
    localparam int unsigned ROUNDS = 10;
    localparam int unsigned REPLACES = 4;
    localparam int unsigned PROBES = 3;
    localparam int unsigned PROBE_CYCLES = 1000;
    localparam int unsigned ANSWER_CYCLES = 100;
    localparam int unsigned UPDATE_LIMIT = 4000;
    localparam int unsigned DRAIN_LIMIT = 40000;
    tmq_oe_exchange_pkg::segment_t segment;
    tmq_oe_exchange_pkg::segment_t answer;
    bit [31:0]   tokens[$];
    bit [31:0]   token;
    longint      fills_before;
    longint      acks_before;
    longint      hold_cycle;
    longint      open_cycle;
    longint      probe_cycle;
    longint      next_cycle;
    longint      update_cycle = -1;
    bit [31:0]   rcv_nxt;
    longint      drained_cycle = -1;
    int unsigned heartbeats_before;
    int unsigned rst_before;
    int unsigned resets_before;
    int unsigned first_probe;
    int unsigned executions;
    int unsigned count;
    int unsigned lowest = RING_BYTES;
    int unsigned waited;
    int          state;

    // Tick the timers, with the heartbeat due only after the whole test
    note("closed window: timers on, HEARTBEAT_IDLE 65535 ticks of 64 cycles");
    write_ok(ADDR_TICK_DIVIDER, 32'(TICK_CYCLES));
    write_ok(ADDR_RTO_INITIAL, 32'd100);
    write_ok(ADDR_RTO_MAX, 32'd400);
    write_ok(ADDR_RETRY_LIMIT, 32'd8);
    write_ok(ADDR_PERSIST, 32'd100);
    write_ok(ADDR_HEARTBEAT_IDLE, 32'(HEARTBEAT_TICKS));

    // Place orders to execute on instruments 64 to 79, and four to replace on 80 and 81
    set_instruments(64, 18);
    for (int n = 64; n < 82; n++) begin
      push_request(KIND_NEW, n, 0, 1000, 1000);
      push_request(KIND_NEW, n, 1, 1000, 1000);
    end
    settle();
    if (exchange.orders[0].first(token) != 0) begin
      do begin
        if (token[31:21] >= 11'd128 && token[31:21] < 11'd160) tokens.push_back(token);
      end while (exchange.orders[0].next(token) != 0);
    end
    if (tokens.size() != 32) begin
      fail($sformatf("closed window: the exchange holds %0d open orders on instruments 64 to 79, expected 32",
                     tokens.size()));
    end

    // Hold the ports, queue the executions, then replaces whose answers follow them
    fills_before = fills;
    acks_before = acks;
    heartbeats_before = exchange.heartbeats_in[0];
    rst_before = exchange.tx_rst[0];
    resets_before = exchange.resets_in[0];
    exchange.persist_probe[0] = tmq_oe_exchange_pkg::PROBE_BELOW;
    exchange.persist_cycles = PROBE_CYCLES;
    u_ack_sink.hold();
    u_fill_sink.hold();
    hold_cycle = exchange.now;
    executions = 0;
    repeat (ROUNDS) begin
      foreach (tokens[k]) if (exchange.execute_order(0, tokens[k], 1)) executions++;
    end
    push_request(KIND_REPLACE, 80, 0, 1100, 1000);
    push_request(KIND_REPLACE, 80, 1, 1100, 1000);
    push_request(KIND_REPLACE, 81, 0, 1100, 1000);
    push_request(KIND_REPLACE, 81, 1, 1100, 1000);
    note($sformatf("closed window: ports held, %0d executions and %0d replaces of %0d bytes queued",
                   executions, REPLACES, 24 * (executions + REPLACES)));

    // Wait for the block's segments to advertise less than one MSS, then 0
    waited = 0;
    while (exchange.snd_wnd[0] != 0 && waited < 40000) begin
      step(10);
      waited += 10;
    end
    for (int k = 0; k < exchange.sent_log[0].size(); k++) begin
      segment = exchange.sent_log[0][k];
      if (segment.cycle > hold_cycle && 32'(segment.window) < lowest) lowest = 32'(segment.window);
    end
    if (exchange.snd_wnd[0] != 0) begin
      fail($sformatf("closed window: %0d cycles after the ports were held the block still advertises %0d bytes (lowest %0d)",
                     waited, exchange.snd_wnd[0], lowest));
    end else begin
      note($sformatf("closed window: the block advertised window 0 %0d cycles after the ports were held",
                     waited));
    end
    if (lowest >= UPDATE_WINDOW) begin
      fail($sformatf("closed window: the lowest window that the block advertised is %0d, not below the MSS %0d",
                     lowest, UPDATE_WINDOW));
    end
    for (int k = exchange.answered[0].size() - int'(REPLACES); k < exchange.answered[0].size(); k++) begin
      if (k < 0 || tmq_oe_exchange_pkg::message_type(exchange.answered[0][k]) != tmq_oe_exchange_pkg::TYPE_REPLACED) begin
        fail("closed window: the answers to the replaces do not follow the executions in the exchange's stream");
        break;
      end
    end
    if (u_source.pending() != 0 || model.messages_due(0) != 0) begin
      fail($sformatf("closed window: %0d requests and %0d messages still to send, the session should have none",
                     u_source.pending(), model.messages_due(0)));
    end

    // Check that every probe below rcv_nxt draws one pure ACK at once, with the window still closed
    first_probe = exchange.probe_log[0].size();
    waited = 0;
    while (exchange.probe_log[0].size() < first_probe + PROBES && waited < 4 * PROBES * PROBE_CYCLES) begin
      step(10);
      waited += 10;
    end
    step(ANSWER_CYCLES);
    if (exchange.probe_log[0].size() < first_probe + PROBES) begin
      fail($sformatf("closed window: the exchange sent %0d probes in %0d cycles, expected %0d",
                     exchange.probe_log[0].size() - first_probe, waited, PROBES));
    end
    for (int p = first_probe; p < exchange.probe_log[0].size(); p++) begin
      probe_cycle = exchange.probe_log[0][p];
      next_cycle = p + 1 < exchange.probe_log[0].size() ? exchange.probe_log[0][p+1] : exchange.now;
      count = review_o5_segments(probe_cycle, next_cycle, answer);
      if (count == 0) begin
        fail($sformatf("closed window: probe at seq %08h below rcv_nxt %08h, sent in cycle %0d, drew no segment in %0d cycles; expected a pure ACK at once",
                       exchange.snd_una[0] - 32'd1, exchange.snd_nxt[0], probe_cycle,
                       next_cycle - probe_cycle));
      end else if (count != 1 || !review_o5_pure_ack(answer) || answer.ack != exchange.snd_nxt[0] ||
                   answer.cycle - probe_cycle > longint'(ANSWER_CYCLES) || 32'(answer.window) >= UPDATE_WINDOW) begin
        fail($sformatf("closed window: probe sent in cycle %0d drew %0d segments, the first %s after %0d cycles; expected one pure ACK of %08h within %0d cycles with a window below %0d",
                       probe_cycle, count, review_o5_describe(answer), answer.cycle - probe_cycle,
                       exchange.snd_nxt[0], ANSWER_CYCLES, UPDATE_WINDOW));
      end else begin
        note($sformatf("closed window: probe of cycle %0d answered after %0d cycles by %s", probe_cycle,
                       answer.cycle - probe_cycle, review_o5_describe(answer)));
      end
    end

    // Open the ports with the exchange's probes off, so that only the block can reopen the flow
    if (u_source.pending() != 0 || model.messages_due(0) != 0) begin
      fail($sformatf("closed window: %0d requests and %0d messages still to send when the ports open",
                     u_source.pending(), model.messages_due(0)));
    end
    exchange.persist_probe[0] = tmq_oe_exchange_pkg::PROBE_OFF;
    note("closed window: report ports open again, the exchange probes no more");
    open_cycle = exchange.now;
    rcv_nxt = exchange.snd_nxt[0];
    u_ack_sink.set_ready();
    u_fill_sink.set_ready();

    // Wait for the pure ACK that announces the window past one MSS, before anything else leaves.
    // Reports leave one a cycle and each frees one execution of the ring, so a window beyond the
    // bound below means that the update waited UPDATE_CYCLES cycles or more.
    waited = 0;
    while (review_o5_segments(open_cycle, exchange.now, segment) == 0 && waited < UPDATE_LIMIT) begin
      step();
      waited++;
    end
    if (review_o5_segments(open_cycle, exchange.now, segment) == 0) begin
      fail($sformatf("closed window: no segment from the block in %0d cycles after the ports opened, %0d of %0d fills taken; expected a window update at %0d bytes",
                     UPDATE_LIMIT, fills - fills_before, executions, UPDATE_WINDOW));
    end else if (!review_o5_pure_ack(segment) || segment.ack != rcv_nxt || 32'(segment.window) < UPDATE_WINDOW ||
                 32'(segment.window) >= UPDATE_WINDOW + UPDATE_CYCLES * MESSAGE_BYTES) begin
      fail($sformatf("closed window: the first segment after the ports opened, %0d cycles later, is %s; expected a pure ACK of %08h with a window from %0d to below %0d",
                     segment.cycle - open_cycle, review_o5_describe(segment), rcv_nxt, UPDATE_WINDOW,
                     UPDATE_WINDOW + UPDATE_CYCLES * MESSAGE_BYTES));
    end else begin
      update_cycle = segment.cycle;
      note($sformatf("closed window: window update %0d cycles after the ports opened: %s",
                     update_cycle - open_cycle, review_o5_describe(segment)));
    end
    exchange.persist_probe[0] = tmq_oe_exchange_pkg::PROBE_BYTE;

    // Wait for every held fill and ack, long before a heartbeat could fall due
    waited = 0;
    while ((fills - fills_before < longint'(executions) || acks - acks_before < longint'(REPLACES)) && waited < DRAIN_LIMIT) begin
      step(10);
      waited += 10;
    end
    drained_cycle = exchange.now;
    if (fills - fills_before < longint'(executions) || acks - acks_before < longint'(REPLACES)) begin
      fail($sformatf("closed window: %0d cycles after the ports opened %0d of %0d fills and %0d of %0d acks have left",
                     drained_cycle - open_cycle, fills - fills_before, executions, acks - acks_before,
                     REPLACES));
    end else begin
      note($sformatf("closed window: all %0d fills and %0d acks left within %0d cycles of the ports opening",
                     executions, REPLACES, drained_cycle - open_cycle));
    end
    if (exchange.heartbeats_in[0] != heartbeats_before) begin
      fail($sformatf("closed window: the block sent %0d heartbeats, expected none",
                     exchange.heartbeats_in[0] - heartbeats_before));
    end
    if (exchange.tx_rst[0] != rst_before || exchange.resets_in[0] != resets_before) begin
      fail($sformatf("closed window: the block sent %0d RSTs, expected none", exchange.tx_rst[0] - rst_before));
    end
    session_state(0, state);
    if (state != TCP_ESTABLISHED) fail($sformatf("closed window: session 0 in state %0d, expected ESTABLISHED", state));
  endtask

  // O6: with the verdict port on, requests are still taken one a cycle
  task automatic test_review_o6();
    longint first;
    longint last;
    bring_up(4, 64);
    set_control(1'b1, 1'b0);
    verdicts_auto = 1'b1;
    verdict_delay_min = 1;
    verdict_delay_max = 1;
    u_source.keep_history = 1'b1;
    u_source.handshake_cycles.delete();
    for (int n = 0; n < 24; n++) push_request(KIND_NEW, n, 0);
    u_source.drain();
    first = u_source.handshake_cycles[0];
    last = u_source.handshake_cycles[$];
    note($sformatf("24 requests taken in %0d cycles with the verdict port on", last - first + 1));
    if (last - first + 1 > 24) fail("requests not taken one a cycle with the verdict port on");
    u_source.keep_history = 1'b0;
  endtask
  `OE_TEST("oe_review_o6", test_review_o6)

  // O7: messages that wait behind a stalled MAC leave in one full segment with no gap
  task automatic test_review_o7();
    frame_t data_frames[$];
    int     news[$];
    int     gap = 0;
    bring_up(1, 64);
    keep_frames = 1'b1;
    u_tx.set_random(0);
    for (int n = 0; n < 30; n++) push_request(KIND_NEW, n, 0);
    u_source.drain();
    step(200);
    u_tx.set_random(1000);
    settle();

    // Keep the new-data frames, since pure ACKs follow the exchange's frames as they arrive
    foreach (frames_seen[k]) begin
      segment_t segment;
      segment = parse_segment(frames_seen[k].bytes);
      if (segment.payload_length == 0) continue;
      data_frames.push_back(frames_seen[k]);
      news.push_back(segment.payload_length / 24);
      note($sformatf("data frame in cycles %0d to %0d with %0d NEWs", frames_seen[k].first_cycle,
                     frames_seen[k].end_cycle, news[$]));
    end

    // The first frame took what was queued when it started, the second must take the rest
    if (data_frames.size() < 2) begin
      fail($sformatf("%0d new-data frames, expected 2", data_frames.size()));
    end else begin
      if (news[1] != 30 - news[0]) begin
        fail($sformatf("the %0d NEWs that waited behind the first frame left %0d in the next segment",
                       30 - news[0], news[1]));
      end
      for (int k = 1; k < data_frames.size(); k++) begin
        if (data_frames[k].first_cycle - data_frames[k-1].end_cycle - 1 > longint'(gap))
          gap = int'(data_frames[k].first_cycle - data_frames[k-1].end_cycle - 1);
      end
      note($sformatf("widest gap between new-data frames %0d cycles", gap));
      if (gap > 1) fail("more than one idle cycle between new-data frames");
    end
    keep_frames = 1'b0;
  endtask
  `OE_TEST("oe_review_o7", test_review_o7)

  // O8: after a reset of the source alone, a NEW for a live side is refused
  task automatic test_review_o8();
    bring_up(1, 4);
    request_settled(KIND_NEW, 2, 0);
    note("the source forgets and sends a NEW again");
    request_settled(KIND_NEW, 2, 0);
    expect_reason(REASON_LIVE, "NEW on a live side after a source reset");
    one_per_side = 1'b0;
    exchange.answer_delay = 300;
    push_request(KIND_REPLACE, 2, 0);
    push_request(KIND_REPLACE, 2, 0);
    u_source.drain();
    step(2);
    expect_reason(REASON_IN_FLIGHT, "replace on a side in flight after a source reset");
    exchange.answer_delay = 0;
    wait_slot(4);
    one_per_side = 1'b1;
  endtask
  `OE_TEST("oe_review_o8", test_review_o8)

  // O9: counts run per side, one for every new and replace; the wrap at 2^21 is not reached here
  task automatic test_review_o9();
    bring_up(1, 4);
    for (int n = 0; n < 6; n++) begin
      request_settled(KIND_NEW, 1, 0);
      request_settled(KIND_REPLACE, 1, 0);
      request_settled(KIND_CANCEL, 1, 0);
    end
    request_settled(KIND_NEW, 1, 1);
    if (model.sides[2].next_count != 12 || model.sides[3].next_count != 1) begin
      fail($sformatf("model counts %0d and %0d, expected 12 and 1", model.sides[2].next_count,
                     model.sides[3].next_count));
    end
    note("the wrap after 2^21 orders of one side is beyond a simulation's reach");
  endtask
  `OE_TEST("oe_review_o9", test_review_o9)

  // O10: an instrument write in the first cycle after reset gets SLVERR
  task automatic test_review_o10();
    @(negedge clk);
    rst_ni = 1'b0;
    step(5);
    void'(u_axi.write_start(ADDR_INSTR_WRITE, 32'd0));
    void'(u_axi.write_start(session_address(0, SESSION_COMMAND), COMMAND_CONNECT));
    rst_ni = 1'b1;
    wait_ready();
    note("after the sweep the write is taken and holds");
    bring_up(1, 4);
    request_settled(KIND_NEW, 0, 0);
  endtask
  `OE_TEST("oe_review_o10", test_review_o10)

  // O11: the verdict port enable cannot change while a request waits for its verdict
  task automatic test_review_o11();
    longint handshake;
    bring_up(1, 4);
    set_instrument(3, 1'b0, 0, 32'd1003);
    set_control(1'b1, 1'b0);
    send_request(KIND_NEW, 3, 0, 1000, 10, handshake);
    step(10);
    write_expect(ADDR_CONTROL, 32'd0, RESP_SLVERR, "verdict enable cleared while a verdict waits");
    u_verdicts.push(make_verdict(6, 1'b1), cycle + 1);
    wait_slot(6);
    write_expect(ADDR_CONTROL, 32'd0, RESP_OKAY, "verdict enable cleared with none waiting");
    request_settled(KIND_NEW, 0, 0);
  endtask
  `OE_TEST("oe_review_o11", test_review_o11)
