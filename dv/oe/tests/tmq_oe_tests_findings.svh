// Cases found by the protocol models

  localparam int TCP_FIN_WAIT_2 = 4;
  localparam int LAST_ERROR_FIN_TIMEOUT = 6;

  // A NEW frame of 78 bytes has its last beat at index 9
  localparam int NEW_FRAME_LAST_BEAT = 9;

  // ORDERS_OFF meets a last beat already offered without abort and held by the MAC
  task automatic test_model_orders_off_offered_last_beat();
    int unsigned waited = 0;
    longint      handshake;
    longint      offered;
    logic [31:0] value;
    logic [ 1:0] resp;
    int          ticket;
    bring_up(1, 4);
    set_control(1'b1, 1'b1);

    // Send the NEW speculatively and pass it while its frame is on the wire
    u_tx.hold_at(NEW_FRAME_LAST_BEAT);
    send_request(KIND_NEW, 0, 0, 1000, 10, handshake);
    verdict_at_first_beat(0, 1'b1);

    // Start ORDERS_OFF as the beat before the last is taken, so it lands with the last beat's offer
    while (!(tx_valid && tx_ready && !tx_last && u_tx.beats_taken == NEW_FRAME_LAST_BEAT - 1) &&
           waited < 200) begin
      step();
      waited++;
    end
    ticket = u_axi.write_start(session_address(0, SESSION_COMMAND), COMMAND_ORDERS_OFF);
    step();
    if (!(tx_valid && tx_last)) begin
      fail("the NEW's last beat is not offered");
      u_tx.hold_at(-1);
      return;
    end
    if (tx_abort) fail("the last beat was offered with abort though the pass came before it");
    u_axi.write_wait(ticket, resp);
    if (resp != RESP_OKAY) fail($sformatf("ORDERS_OFF answered %0d", resp));
    offered = u_tx.current.last_offer_cycle;
    note($sformatf("last beat first offered in cycle %0d, ORDERS_OFF taken in cycle %0d", offered,
                   u_axi.write_cycle_of[ticket]));
    if (u_axi.write_cycle_of[ticket] < offered) fail("ORDERS_OFF was taken before the last beat");
    step(8);
    if (!(tx_valid && tx_last) || tx_abort) fail("the held last beat changed before it was taken");
    u_tx.hold_at(-1);

    // The frame commits, so the exchange answers the NEW and no SESSION_DOWN follows
    wait_slot(0);
    if (!model.live(0)) fail("the NEW of the committed frame is not live");
    read_reg(ADDR_COUNTERS + 12'(4 * (COUNT_REJECTS + REASON_SESSION_DOWN - REASON_MALFORMED)), value);
    if (value != 0) fail($sformatf("%0d SESSION_DOWN rejects, expected none", value));
    if (model.counters[COUNT_SPEC_COMMITTED] != 1) fail("the NEW's frame was not speculative");
    check_reg(ADDR_COUNTERS + 12'(4 * COUNT_SPEC_COMMITTED), "SPEC_COMMITTED");

    // Later requests find the session off
    u_verdicts.push(make_verdict(2, 1'b1), cycle + 4);
    request_settled(KIND_NEW, 1, 0);
    expect_reason(REASON_SESSION_DOWN, "NEW after ORDERS_OFF");
  endtask
  `OE_TEST("oe_model_orders_off_offered_last_beat", test_model_orders_off_offered_last_beat)

  // The exchange acknowledges the FIN and falls silent: the FIN_WAIT_2 timer ends the session
  task automatic test_model_fin_wait_2_timeout();
    int unsigned resets;
    tcp_bring_up(1, 4);
    write_ok(ADDR_TIME_WAIT, 32'd400);
    request_settled(KIND_NEW, 0, 0);
    resets = exchange.resets_in[0];

    // Close, with an exchange that never sends its own FIN
    exchange.close_on_fin = 1'b0;
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_CLOSE, RESP_OKAY, "CLOSE");
    tcp_wait_state(0, TCP_FIN_WAIT_2, 2000, "FIN acknowledged");
    tcp_wait_state(0, TCP_CLOSED, 2000, "FIN_WAIT_2 timer");
    tcp_expect_error(0, LAST_ERROR_FIN_TIMEOUT, "FIN_WAIT_2 timer");
    step(50);
    if (exchange.resets_in[0] != resets + 1) fail("no RST reached the exchange at the timeout");
    tcp_expect_counter(COUNTER_RST_SENT, 1, "FIN_WAIT_2 timer");

    // The sweep ends the live side, and CONNECT is taken again
    tcp_session_end(0, "FIN_WAIT_2 timer");
    if (model.live(0)) fail("the live side survived the sweep");
    exchange.close_on_fin = 1'b1;
    connect(0);
    request_settled(KIND_NEW, 0, 0);
    expect_reason(-1, "NEW on the swept side after CONNECT");
  endtask
  `OE_TEST("oe_model_fin_wait_2_timeout", test_model_fin_wait_2_timeout)
