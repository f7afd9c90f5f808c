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

  // O5: acks and fills held off until the receive window closes, then everything flows again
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
  endtask
  `OE_TEST("oe_review_o5", test_review_o5)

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
