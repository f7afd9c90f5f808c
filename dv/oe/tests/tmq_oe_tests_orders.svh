// Orders and answers on one connected session

  // One NEW through to the exchange and its ACCEPTED back as ack status 0
  task automatic test_smoke();
    bring_up(1, 4);
    note("sending one NEW for instrument 0 bid");
    request_settled(KIND_NEW, 0, 0, 1500, 20);
    if (!model.live(0)) fail("instrument 0 bid not live after its ACCEPTED");
    if (model.messages_checked != 1) fail($sformatf("%0d messages committed, expected 1",
                                                    model.messages_checked));
    note("replace and cancel of the live order");
    request_settled(KIND_REPLACE, 0, 0, 1501, 25);
    request_settled(KIND_CANCEL, 0, 0, 1501, 25);
    if (model.live(0)) fail("instrument 0 bid still live after its CANCELED");
  endtask
  `OE_TEST("oe_smoke", test_smoke)

  // Kind 0 and a slot that disagrees with its instrument and side
  task automatic test_check_malformed();
    logic [127:0] request;
    longint       handshake;
    bring_up(1, 4);
    request = make_request(KIND_NEW, 1, 0, 32'd1000, 32'd10);
    request[127:126] = 2'd0;
    u_source.send(request, handshake);
    expect_reason(REASON_MALFORMED, "kind 0");
    request = make_request(KIND_NEW, 1, 0, 32'd1000, 32'd10);
    request[124:114] = 11'd5;
    u_source.send(request, handshake);
    expect_reason(REASON_MALFORMED, "slot of another instrument");
    request = make_request(KIND_NEW, 1, 1, 32'd1000, 32'd10);
    request[125] = 1'b0;
    u_source.send(request, handshake);
    expect_reason(REASON_MALFORMED, "side that disagrees with the slot");
    settle();
    note("a well-formed NEW for the same instrument still goes");
    request_settled(KIND_NEW, 1, 0);
  endtask
  `OE_TEST("oe_check_malformed", test_check_malformed)

  // A second request for a side in flight, sent before the first is answered
  task automatic test_check_in_flight();
    longint handshake;
    bring_up(1, 4);
    one_per_side = 1'b0;
    exchange.answer_delay = 400;
    push_request(KIND_NEW, 2, 1);
    push_request(KIND_NEW, 2, 1);
    push_request(KIND_CANCEL, 2, 1);
    u_source.drain();
    step(2);
    expect_reason(REASON_IN_FLIGHT, "cancel behind a NEW in flight");
    settle();
    one_per_side = 1'b1;
    exchange.answer_delay = 0;
  endtask
  `OE_TEST("oe_check_in_flight", test_check_in_flight)

  // A NEW for a live side
  task automatic test_check_live();
    bring_up(1, 4);
    request_settled(KIND_NEW, 3, 0);
    request_settled(KIND_NEW, 3, 0);
    expect_reason(REASON_LIVE, "NEW on a live side");
    request_settled(KIND_CANCEL, 3, 0);
    request_settled(KIND_NEW, 3, 0);
    expect_reason(-1, "NEW after the cancel");
  endtask
  `OE_TEST("oe_check_live", test_check_live)

  // New and replace refused on a disabled instrument, while a cancel still goes
  task automatic test_check_disabled();
    bring_up(1, 4);
    set_instrument(3, 1'b0, 0, 32'd1003);
    request_settled(KIND_NEW, 3, 0);
    expect_reason(REASON_DISABLED, "NEW on a disabled instrument");
    request_settled(KIND_NEW, 2, 1);
    note("disable instrument 2 with its ask live: the enable bit alone may change");
    set_instrument(2, 1'b0, 0, 32'd1002);
    request_settled(KIND_REPLACE, 2, 1);
    expect_reason(REASON_DISABLED, "replace on a disabled instrument");
    request_settled(KIND_CANCEL, 2, 1);
    if (model.live(5)) fail("instrument 2 ask still live after the cancel");
  endtask
  `OE_TEST("oe_check_disabled", test_check_disabled)

  // A replace or cancel of a side that is not live is answered unknown and not sent
  task automatic test_check_unknown();
    bring_up(1, 4);
    request_settled(KIND_REPLACE, 1, 0);
    expect_reason(0, "replace of a side not live");
    request_settled(KIND_CANCEL, 1, 1);
    expect_reason(0, "cancel of a side not live");
    if (model.messages_checked != 0) fail("a message went for an unknown order");
  endtask
  `OE_TEST("oe_check_unknown", test_check_unknown)

  // Requests for an instrument whose session is not open for orders
  task automatic test_check_session_down();
    bring_up(1, 4);
    set_instrument(8, 1'b1, 1, 32'd1008);
    request_settled(KIND_NEW, 8, 0);
    expect_reason(REASON_SESSION_DOWN, "NEW on a closed session");
    connect(1, 1'b0);
    request_settled(KIND_NEW, 8, 0);
    expect_reason(REASON_SESSION_DOWN, "NEW on a session without ORDERS_ON");
    write_expect(session_address(1, SESSION_COMMAND), COMMAND_ORDERS_ON, RESP_OKAY, "ORDERS_ON");
    step(int'(QUEUE_WINDOW));
    request_settled(KIND_NEW, 8, 0);
    expect_reason(-1, "NEW once ORDERS_ON");
  endtask
  `OE_TEST("oe_check_session_down", test_check_session_down)

  // Checks that fail together decide in priority order
  task automatic test_check_priority();
    logic [127:0] request;
    longint       handshake;
    bring_up(1, 4);
    one_per_side = 1'b0;
    request_settled(KIND_NEW, 0, 0);
    set_instrument(0, 1'b0, 0, 32'd1000);
    set_instrument(1, 1'b0, 0, 32'd1001);
    exchange.answer_delay = 400;
    note("malformed ahead of in flight, live and disabled");
    set_instrument(0, 1'b1, 0, 32'd1000);
    push_request(KIND_REPLACE, 0, 0);
    request = make_request(KIND_NEW, 0, 0, 32'd1, 32'd1);
    request[127:126] = 2'd0;
    u_source.push(request);
    u_source.drain();
    step(2);
    expect_reason(REASON_MALFORMED, "malformed on a side in flight");
    note("in flight ahead of live");
    push_request(KIND_NEW, 0, 0);
    u_source.drain();
    step(2);
    expect_reason(REASON_IN_FLIGHT, "NEW on a live side in flight");

    // Wait for the delayed REPLACED, which settle alone does not see coming
    settle();
    wait_slot(0);
    exchange.answer_delay = 0;
    note("live ahead of disabled");
    set_instrument(0, 1'b0, 0, 32'd1000);
    request_settled(KIND_NEW, 0, 0);
    expect_reason(REASON_LIVE, "NEW on a live side of a disabled instrument");
    note("disabled ahead of unknown");
    request_settled(KIND_REPLACE, 1, 0);
    expect_reason(REASON_DISABLED, "replace of a side not live on a disabled instrument");
    note("unknown ahead of session down");
    set_instrument(1, 1'b1, 0, 32'd1001);
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_ORDERS_OFF, RESP_OKAY, "ORDERS_OFF");
    step(int'(QUEUE_WINDOW));
    request_settled(KIND_CANCEL, 1, 1);
    expect_reason(0, "cancel of a side not live on a session off");
    request_settled(KIND_NEW, 1, 1);
    expect_reason(REASON_SESSION_DOWN, "NEW on a session off");
    one_per_side = 1'b1;
  endtask
  `OE_TEST("oe_check_priority", test_check_priority)

  // Every exchange answer and its ack status
  task automatic test_answers();
    bring_up(1, 8);
    note("ACCEPTED, REPLACED, CANCELED");
    request_settled(KIND_NEW, 0, 0);
    request_settled(KIND_REPLACE, 0, 0);
    request_settled(KIND_CANCEL, 0, 0);
    note("REJECTED with another reason");
    exchange.reject_percent = 100;
    request_settled(KIND_NEW, 1, 0);
    exchange.reject_percent = 0;
    if (model.live(2)) fail("a rejected NEW left its side live");
    note("REJECTED unknown order for a replace and a cancel");
    request_settled(KIND_NEW, 2, 1);
    exchange.unknown_percent = 100;
    request_settled(KIND_REPLACE, 2, 1);
    if (model.live(5)) fail("a replace rejected as unknown left its side live");
    request_settled(KIND_NEW, 2, 1);
    request_settled(KIND_CANCEL, 2, 1);
    exchange.unknown_percent = 0;
    if (model.live(5)) fail("a cancel rejected as unknown left its side live");
  endtask
  `OE_TEST("oe_answers", test_answers)

  // A full execution ends the order, so a cancel after it is unknown and not sent
  task automatic test_executed_cancel();
    longint messages;
    bring_up(1, 4);
    exchange.execute_percent = 100;
    exchange.partial_percent = 0;
    request_settled(KIND_NEW, 1, 1, 1200, 40);
    exchange.execute_percent = 0;
    if (model.live(3)) fail("a fully executed order left its side live");
    messages = model.messages_checked;
    request_settled(KIND_CANCEL, 1, 1);
    expect_reason(0, "cancel after the full execution");
    if (model.messages_checked != messages) fail("a cancel of an executed order was sent");
    note("partial executions keep the order live");
    exchange.execute_percent = 100;
    exchange.partial_percent = 100;
    request_settled(KIND_NEW, 2, 0, 1200, 40);
    exchange.execute_percent = 0;
    exchange.partial_percent = 0;
    step(200);
    wait_slot(4);
  endtask
  `OE_TEST("oe_executed_cancel", test_executed_cancel)

  // The exchange cancels a live order on its own: no ack, counted, and the side is not live
  task automatic test_exchange_cancel();
    logic [31:0] irq_value;
    bring_up(1, 4);
    request_settled(KIND_NEW, 1, 0);
    if (!exchange.cancel_order(0, make_token(2, model.sides[2].live_count))) begin
      fail("the exchange holds no open order for instrument 1 bid");
    end
    step(400);
    wait_slot(2);
    if (model.live(2)) fail("the exchange's own cancel left the side live");
    if (model.counters[COUNT_EXCHANGE_CANCELS] == 0) fail("the exchange made no cancel of its own");
    request_settled(KIND_CANCEL, 1, 0);
    expect_reason(0, "cancel after the exchange's own cancel");
    check_reg(ADDR_UNMATCHED_TOKEN, "token latched by the exchange's cancel");
    check_reg(ADDR_UNMATCHED_INFO, "type and session latched by the exchange's cancel");
    read_reg(ADDR_IRQ_STATUS, irq_value);
    if (!irq_value[IRQ_UNMATCHED]) fail("IRQ_STATUS bit 5 not set by the exchange's own cancel");
  endtask
  `OE_TEST("oe_exchange_cancel", test_exchange_cancel)

  // A trade of the old order reported after its replace is a fill, and the new order stays live
  task automatic test_replace_old_execution();
    logic [31:0] old_token;
    bring_up(1, 4);
    request_settled(KIND_NEW, 1, 0, 1000, 50);
    old_token = make_token(2, model.sides[2].live_count);
    request_settled(KIND_REPLACE, 1, 0, 1010, 50);
    note("the exchange reports a full trade of the old order after the REPLACED");
    if (!exchange.send_raw(0, tmq_oe_exchange_pkg::executed_message(old_token, 20, 1000, 0))) begin
      fail("the exchange could not queue the execution of the old order");
    end
    wait_slot(2);
    if (!model.live(2)) fail("the execution of the old token ended the replaced order");
    request_settled(KIND_CANCEL, 1, 0);
    if (model.live(2)) fail("the cancel of the replaced order did not end it");
  endtask
  `OE_TEST("oe_replace_old_execution", test_replace_old_execution)

  // An instrument write is refused while a side is live, then accepted once it is not
  task automatic test_instrument_write_live();
    bring_up(2, 4);
    request_settled(KIND_NEW, 2, 0);
    note("moving instrument 2 to session 1 while its bid is live");
    set_instrument(2, 1'b1, 1, 32'd1002);
    set_instrument(2, 1'b1, 0, 32'd777);
    request_settled(KIND_CANCEL, 2, 0);
    set_instrument(2, 1'b1, 1, 32'd777);
    request_settled(KIND_NEW, 2, 0);
    request_settled(KIND_NEW, 2, 1);
  endtask
  `OE_TEST("oe_instrument_write_live", test_instrument_write_live)

  // A cancel of a disabled instrument's live order goes to the exchange
  task automatic test_cancel_disabled();
    longint messages;
    bring_up(1, 4);
    request_settled(KIND_NEW, 0, 1);
    set_instrument(0, 1'b0, 0, 32'd1000);
    messages = model.messages_checked;
    request_settled(KIND_CANCEL, 0, 1);
    if (model.messages_checked != messages + 1) fail("the cancel of a disabled instrument was not sent");
    if (model.live(1)) fail("side still live after its cancel");
  endtask
  `OE_TEST("oe_cancel_disabled", test_cancel_disabled)
