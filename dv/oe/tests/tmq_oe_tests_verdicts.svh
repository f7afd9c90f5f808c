// Verdicts, held answers and speculative transmit

  // Offer a verdict for a slot as soon as the transmit port shows a frame
  task automatic verdict_at_first_beat(input int slot, input bit pass);
    int unsigned waited = 0;
    while (!tx_valid && waited < 200) begin
      step();
      waited++;
    end
    if (!tx_valid) fail("no frame started for the speculative message");
    u_verdicts.offer_now(make_verdict(slot, pass));
  endtask

  // Offer a verdict once the frame on the wire has ended
  task automatic verdict_after_frame(input int slot, input bit pass);
    longint      frames;
    int unsigned waited = 0;
    frames = u_tx.frames_taken;
    while (u_tx.frames_taken == frames && waited < 400) begin
      step();
      waited++;
    end
    if (u_tx.frames_taken == frames) fail("no frame ended for the speculative message");
    step(4);
    u_verdicts.offer_now(make_verdict(slot, pass));
  endtask

  // Self-made answers wait for their verdicts: a pass releases them and a reject drops them
  task automatic test_held_answers();
    longint handshake;
    bring_up(1, 4);
    set_instrument(3, 1'b0, 0, 32'd1003);
    set_control(1'b1, 1'b0);
    note("DISABLED reject held until its pass");
    send_request(KIND_NEW, 3, 0, 1000, 10, handshake);
    step(60);
    if (model.reports_due() != 1) fail("the held reject is not due in the model");
    u_verdicts.push(make_verdict(6, 1'b1), cycle + 2);
    wait_slot(6);
    note("unknown-order ack dropped by a reject");
    send_request(KIND_CANCEL, 1, 1, 1000, 10, handshake);
    step(60);
    u_verdicts.push(make_verdict(3, 1'b0), cycle + 2);
    wait_slot(3);
    note("NEW passed, and a NEW removed unsent by a reject");
    send_request(KIND_NEW, 0, 0, 1000, 10, handshake);
    u_verdicts.push(make_verdict(0, 1'b1), handshake + 30);
    wait_slot(0);
    send_request(KIND_NEW, 0, 1, 1000, 10, handshake);
    u_verdicts.push(make_verdict(1, 1'b0), handshake + 30);
    wait_slot(1);
    note("the side is free again after the reject");
    send_request(KIND_NEW, 0, 1, 1000, 10, handshake);
    u_verdicts.push(make_verdict(1, 1'b1), handshake + 3);
    wait_slot(1);
  endtask
  `OE_TEST("oe_held_answers", test_held_answers)

  // Speculative frames: commit on a pass in time, abort on a reject, late aborts resent or removed
  task automatic test_speculation();
    longint handshake;
    bring_up(1, 4);
    set_control(1'b1, 1'b1);
    write_ok(ADDR_CONTROL, 32'h7);

    note("pass during the frame: committed");
    send_request(KIND_NEW, 0, 0, 1000, 10, handshake);
    verdict_at_first_beat(0, 1'b1);
    wait_slot(0);

    note("reject during the frame: aborted and removed");
    send_request(KIND_NEW, 0, 1, 1000, 10, handshake);
    verdict_at_first_beat(1, 1'b0);
    wait_slot(1);

    note("late pass: aborted, then sent again");
    send_request(KIND_NEW, 1, 0, 1000, 10, handshake);
    verdict_after_frame(2, 1'b1);
    wait_slot(2);

    note("late reject: aborted, then removed");
    send_request(KIND_NEW, 1, 1, 1000, 10, handshake);
    verdict_after_frame(3, 1'b0);
    wait_slot(3);

    settle();
    note($sformatf("model counts %0d committed, %0d rejected and %0d late speculative frames",
                   model.counters[COUNT_SPEC_COMMITTED], model.counters[COUNT_SPEC_REJECTED],
                   model.counters[COUNT_SPEC_LATE]));
    if (model.counters[COUNT_SPEC_COMMITTED] != 1 || model.counters[COUNT_SPEC_REJECTED] != 1 ||
        model.counters[COUNT_SPEC_LATE] != 2) begin
      fail("the verdicts did not meet their frames as the test intends");
    end
    check_reg(ADDR_COUNTERS + 12'(4 * COUNT_SPEC_COMMITTED), "SPEC_COMMITTED");
    check_reg(ADDR_COUNTERS + 12'(4 * COUNT_SPEC_REJECTED), "SPEC_REJECTED");
    check_reg(ADDR_COUNTERS + 12'(4 * COUNT_SPEC_LATE), "SPEC_LATE");
  endtask
  `OE_TEST("oe_speculation", test_speculation)

  // A verdict for another slot is counted, raises its interrupt cause and counts as a reject
  task automatic test_verdict_mismatch();
    longint      handshake;
    logic [31:0] value;
    bring_up(1, 4);
    set_control(1'b1, 1'b0);
    send_request(KIND_NEW, 2, 0, 1000, 10, handshake);
    u_verdicts.push(make_verdict(7, 1'b1), handshake + 5);
    wait_slot(4);
    if (model.messages_checked != 0) fail("a message went after a verdict for the wrong slot");
    read_reg(ADDR_IRQ_STATUS, value);
    if (!value[IRQ_VERDICT_MISMATCH]) fail("IRQ_STATUS bit 6 not set by the verdict mismatch");
    note("the side takes a new request");
    send_request(KIND_NEW, 2, 0, 1000, 10, handshake);
    u_verdicts.push(make_verdict(4, 1'b1), handshake + 5);
    wait_slot(4);
  endtask
  `OE_TEST("oe_verdict_mismatch", test_verdict_mismatch)

  // A reject taken a few cycles after its request keeps the count that the request took
  task automatic test_verdict_fast_reject_count();
    longint handshake;
    bring_up(1, 8);
    set_control(1'b1, 1'b0);
    for (int delay = 1; delay <= 6; delay++) begin
      note($sformatf("NEW rejected %0d cycles after its handshake, then a NEW passed", delay));
      send_request(KIND_NEW, delay, 0, 1000, 10, handshake);
      u_verdicts.push(make_verdict(2 * delay, 1'b0), handshake + longint'(delay));
      wait_slot(2 * delay);
      send_request(KIND_NEW, delay, 0, 1000, 10, handshake);
      u_verdicts.push(make_verdict(2 * delay, 1'b1), handshake + 2);
      wait_slot(2 * delay);
      if (!model.live(2 * delay) || model.sides[2*delay].live_count != 1) begin
        fail($sformatf("instrument %0d bid: not live with count 1 after the second NEW", delay));
      end
    end
  endtask
  `OE_TEST("oe_verdict_fast_reject_count", test_verdict_fast_reject_count)

  // A request sent right after a reject verdict finds its side out of flight
  task automatic test_verdict_reject_then_next();
    longint handshake;
    int     first;
    int     second;
    bring_up(1, 8);
    set_control(1'b1, 1'b0);
    one_per_side = 1'b0;
    for (int gap = 1; gap <= 4; gap++) begin
      send_request(KIND_NEW, gap, 1, 1000, 10, handshake);
      first = int'(model.requests.size()) - 1;
      u_verdicts.push(make_verdict(2 * gap + 1, 1'b0), handshake + 2);
      push_request(KIND_NEW, gap, 1, 1000, 10, gap);
      u_verdicts.push(make_verdict(2 * gap + 1, 1'b1), handshake + 12);
      u_source.drain();
      second = int'(model.requests.size()) - 1;
      note($sformatf("NEW rejected in cycle %0d, the side's next NEW taken in cycle %0d",
                     model.requests[first].verdict_cycle, model.requests[second].cycle));
      if (model.requests[second].cycle <= model.requests[first].verdict_cycle) begin
        fail($sformatf("the second NEW was taken in cycle %0d, not after the reject in cycle %0d",
                       model.requests[second].cycle, model.requests[first].verdict_cycle));
      end
      wait_slot(2 * gap + 1);
      if (!model.live(2 * gap + 1)) fail($sformatf("instrument %0d ask: the second NEW is not live", gap));
    end
    one_per_side = 1'b1;
  endtask
  `OE_TEST("oe_verdict_reject_then_next", test_verdict_reject_then_next)

  // A verdict offered with its request is taken a cycle later at the earliest
  task automatic test_verdict_early();
    longint handshake;
    bring_up(1, 4);
    set_control(1'b1, 1'b1);
    for (int n = 0; n < 8; n++) begin
      u_verdicts.push(make_verdict(n, n != 5), 0);
      push_request(KIND_NEW, n / 2, n % 2);
      u_source.drain();
      step(40);
    end
    settle();
  endtask
  `OE_TEST("oe_verdict_early", test_verdict_early)
