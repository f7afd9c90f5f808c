// Orders-off, session loss and reset

  // Wait until a session's sweep has ended
  task automatic wait_sweep(input int session);
    logic [31:0] value;
    int unsigned waited = 0;
    do begin
      read_reg(session_address(session, SESSION_STATE), value);
      waited++;
    end while ((value[5] || value[3:0] != 4'(TCP_CLOSED)) && waited < 2000);
    if (value[5] || value[3:0] != 4'(TCP_CLOSED)) begin
      fail($sformatf("session %0d: sweep still running or not CLOSED (STATE 0x%08h)", session,
                     value));
    end
  endtask

  // ORDERS_OFF with messages queued for their verdicts and one in flight at the exchange
  task automatic test_orders_off();
    longint handshake;
    bring_up(1, 8);
    set_control(1'b1, 1'b0);
    exchange.answer_delay = 300;
    note("one NEW committed and waiting for its answer");
    send_request(KIND_NEW, 0, 0, 1000, 10, handshake);
    u_verdicts.push(make_verdict(0, 1'b1), handshake + 2);
    step(60);
    note("four NEWs queued for their verdicts");
    for (int n = 1; n <= 4; n++) push_request(KIND_NEW, n, 0);
    u_source.drain();
    step(int'(QUEUE_WINDOW));
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_ORDERS_OFF, RESP_OKAY, "ORDERS_OFF");
    step(20);
    note("verdicts: pass, reject, pass, reject");
    for (int n = 1; n <= 4; n++) u_verdicts.push(make_verdict(2 * n, n % 2 == 1), cycle + 2);
    note("a request after ORDERS_OFF is rejected at once");
    send_request(KIND_NEW, 5, 1, 1000, 10, handshake);
    u_verdicts.push(make_verdict(11, 1'b1), handshake + 2);
    exchange.answer_delay = 0;
    settle();
    if (model.messages_checked != 1) fail("a message went after ORDERS_OFF");
    note("ORDERS_ON again: the side answered by the exchange is live");
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_ORDERS_ON, RESP_OKAY, "ORDERS_ON");
    step(int'(QUEUE_WINDOW));
    send_request(KIND_NEW, 1, 0, 1000, 10, handshake);
    u_verdicts.push(make_verdict(2, 1'b1), handshake + 2);
    wait_slot(2);
  endtask
  `OE_TEST("oe_orders_off", test_orders_off)

  // ABORT with sides live, in flight at the exchange and waiting for verdicts
  task automatic test_session_loss();
    longint handshake;
    bring_up(1, 8);
    set_control(1'b1, 1'b0);
    note("instrument 0 bid live");
    send_request(KIND_NEW, 0, 0, 1000, 10, handshake);
    u_verdicts.push(make_verdict(0, 1'b1), handshake + 2);
    wait_slot(0);
    note("instrument 1 bid in flight at the exchange");
    exchange.answer_delay = 2000;
    send_request(KIND_NEW, 1, 0, 1000, 10, handshake);
    u_verdicts.push(make_verdict(2, 1'b1), handshake + 2);
    step(100);
    note("instruments 2 and 3 waiting for their verdicts");
    push_request(KIND_NEW, 2, 0);
    push_request(KIND_NEW, 3, 0);
    u_source.drain();
    step(int'(QUEUE_WINDOW));
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_ABORT, RESP_OKAY, "ABORT");
    step(20);
    u_verdicts.push(make_verdict(4, 1'b1), cycle + 2);
    u_verdicts.push(make_verdict(6, 1'b0), cycle + 2);
    wait_sweep(0);
    exchange.answer_delay = 0;
    settle();
    if (model.live(0)) fail("a live side survived the sweep");
    note("reconnect: the swept sides take new orders");
    connect(0);
    send_request(KIND_NEW, 0, 0, 1000, 10, handshake);
    u_verdicts.push(make_verdict(0, 1'b1), handshake + 2);
    wait_slot(0);
    send_request(KIND_NEW, 1, 0, 1000, 10, handshake);
    u_verdicts.push(make_verdict(2, 1'b1), handshake + 2);
    wait_slot(2);
  endtask
  `OE_TEST("oe_session_loss", test_session_loss)

  // Reset in mid-traffic, an access in the first cycle after it, then traffic again
  task automatic test_reset_mid_traffic();
    bring_up(2, 64);
    u_ack_sink.set_random(700);
    u_fill_sink.set_random(700);
    exchange.execute_percent = 30;
    fork
      random_traffic(200, 64);
    join_none
    step(3000);
    disable fork;
    note("reset in mid-traffic");
    @(negedge clk);
    rst_ni = 1'b0;
    u_axi.abandon();
    fork
      u_source.flush();
      u_verdicts.flush();
    join
    step(5);
    for (int n = 0; n < int'(SLOTS); n++) slot_queued[n] = 1'b0;
    exchange_plain();
    model.forget_streams();
    for (int s = 0; s < int'(SIZES.sessions); s++) begin
      exchange.committed[s].delete();
    end
    void'(u_axi.write_start(ADDR_INSTR_WRITE, 32'd0));
    rst_ni = 1'b1;
    step(2);
    wait_ready();
    u_ack_sink.set_ready();
    u_fill_sink.set_ready();
    note("after the reset: a NEW is refused on the closed session, and the session reconnects");
    set_instruments(0, 4, 1);
    request_settled(KIND_NEW, 0, 0);
    expect_reason(REASON_SESSION_DOWN, "NEW after reset");
  endtask
  `OE_TEST("oe_reset_mid_traffic", test_reset_mid_traffic)
