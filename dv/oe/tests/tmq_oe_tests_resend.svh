// Retransmission after an ACK that meets a commit

  // Wait for the next committed frame of session 0 at the exchange's port
  task automatic resend_wait_frame(input int unsigned frames, input string what);
    int unsigned waited = 0;
    while (exchange.tx_frames[0] == frames && waited < 400) begin
      step();
      waited++;
    end
    if (exchange.tx_frames[0] == frames) fail($sformatf("%s: no frame in 400 cycles", what));
  endtask

  // Wait until the block has committed every queued message of session 0 and the exchange holds them
  task automatic resend_wait_delivered(input int unsigned limit, output int unsigned waited);
    waited = 0;
    while ((model.messages_due(0) != 0 || exchange.committed[0].size() < model.committed[0].size()) &&
           waited < limit) begin
      step(10);
      waited += 10;
    end
  endtask

  // The exchange's ACK of every earlier byte is applied in the cycle that the next segment
  // commits, or in the cycle after, and that segment is lost. Its retransmission timer must
  // still run, so the segment is resent within a few timeouts. Each trial moves the second
  // request by one more cycle to sweep the ACK across the commit.
  task automatic test_resend_after_ack_at_commit();
    localparam int unsigned TRIALS = 48;
    localparam int unsigned RESEND_LIMIT = 20 * TCP_RTO;
    int unsigned frames;
    int unsigned dropped;
    int unsigned waited;
    int unsigned stalls = 0;
    int          first_stall = -1;
    logic [31:0] una;
    logic [31:0] max;

    tcp_bring_up(1, 2 * TRIALS);
    for (int trial = 0; trial < int'(TRIALS); trial++) begin

      // Send a NEW bid, and lose the NEW ask that follows it by trial cycles
      frames = exchange.tx_frames[0];
      dropped = exchange.uplink.dropped;
      push_request(KIND_NEW, trial, 0);
      step(trial);
      push_request(KIND_NEW, trial, 1);
      resend_wait_frame(frames, "first NEW");
      exchange.uplink.drop_next_payload = 1;
      waited = 0;
      while (exchange.uplink.dropped == dropped && waited < 400) begin
        step();
        waited++;
      end
      if (exchange.uplink.dropped == dropped) begin
        note($sformatf("offset %0d: both NEWs went in one frame", trial));
        exchange.uplink.drop_next_payload = 0;
      end

      // Expect the timeout to resend it
      resend_wait_delivered(RESEND_LIMIT, waited);
      if (model.messages_due(0) != 0 || exchange.committed[0].size() < model.committed[0].size()) begin
        stream_read_session(0, SESSION_SND_UNA, una);
        stream_read_session(0, SESSION_SND_MAX, max);
        stalls++;
        if (first_stall < 0) first_stall = trial;
        fail($sformatf("offset %0d: the lost NEW was not resent in %0d cycles (%0d timeouts), SND_UNA %08h SND_MAX %08h",
                       trial, RESEND_LIMIT, RESEND_LIMIT / TCP_RTO, una, max));

        // A later commit starts the timer again and brings the lost NEW along
        push_request(KIND_NEW, TRIALS + trial, 0);
        resend_wait_delivered(RESEND_LIMIT, waited);
        note($sformatf("offset %0d: a later NEW brought the lost one %0d cycles after it", trial,
                       waited));
      end else begin
        note($sformatf("offset %0d: the lost NEW was resent and held %0d cycles later", trial,
                       waited));
      end
      settle();
    end
    if (stalls != 0) begin
      fail($sformatf("%0d of %0d offsets left a lost segment unsent, the first at offset %0d",
                     stalls, TRIALS, first_stall));
    end
  endtask
  `OE_TEST("oe_resend_after_ack_at_commit", test_resend_after_ack_at_commit)

  // The same with the FIN that follows the last NEW after CLOSE: the ACK of the NEW is applied
  // as the FIN commits, and the FIN is lost. The timer must resend the FIN, or the session stays
  // in FIN_WAIT_1. Each trial holds the FIN's last beat one cycle longer.
  task automatic test_fin_resent_after_ack_at_commit();
    localparam int unsigned TRIALS = 8;
    localparam int unsigned FIN_LAST_BEAT = 7;
    localparam int unsigned RESEND_LIMIT = 20 * TCP_RTO;
    int unsigned frames;
    int unsigned fins;
    int unsigned waited;
    int unsigned stalls = 0;
    int          state;
    int          last_error;
    int          ticket;
    logic [ 1:0] resp;

    tcp_bring_up(1, TRIALS);
    for (int hold = 0; hold < int'(TRIALS); hold++) begin
      if (hold != 0) connect(0);

      // Send a NEW and CLOSE behind it while its frame is on the wire
      frames = exchange.tx_frames[0];
      fins = exchange.fins_in[0];
      push_request(KIND_NEW, hold, 0);
      waited = 0;
      while (!tx_valid && waited < 200) begin
        step();
        waited++;
      end
      ticket = u_axi.write_start(session_address(0, SESSION_COMMAND), COMMAND_CLOSE);
      resend_wait_frame(frames, "NEW before the FIN");
      u_axi.write_wait(ticket, resp);
      if (resp != RESP_OKAY) fail($sformatf("hold %0d: CLOSE answered %0d", hold, resp));

      // Lose the FIN, and hold its last beat for hold cycles
      exchange.uplink.drop_next_payload = 1;
      if (hold != 0) u_tx.hold_at(FIN_LAST_BEAT);
      waited = 0;
      while (!(tx_valid && tx_last) && waited < 200) begin
        step();
        waited++;
      end
      step(hold);
      u_tx.hold_at(-1);

      // Expect the timeout to resend the FIN and the close to complete
      waited = 0;
      while (exchange.fins_in[0] == fins && waited < RESEND_LIMIT) begin
        step(10);
        waited += 10;
      end
      tcp_state(0, state, last_error);
      if (exchange.fins_in[0] == fins) begin
        stalls++;
        fail($sformatf("hold %0d: the lost FIN was not resent in %0d cycles, session in state %0d",
                       hold, RESEND_LIMIT, state));
        write_expect(session_address(0, SESSION_COMMAND), COMMAND_ABORT, RESP_OKAY, "ABORT");
      end else begin
        note($sformatf("hold %0d: the lost FIN was resent and held %0d cycles later", hold,
                       waited));
        tcp_wait_state(0, TCP_CLOSED, 4000, "close after the resent FIN");
      end
      tcp_session_end(0, "close");
    end
    if (stalls != 0) fail($sformatf("%0d of %0d holds left a lost FIN unsent", stalls, TRIALS));
  endtask
  `OE_TEST("oe_fin_resent_after_ack_at_commit", test_fin_resent_after_ack_at_commit)
