// Measured targets

  // Request handshake to the first beat of its frame, 8 cycles or less
  task automatic test_target_request_latency();
    longint handshake;
    longint worst = 0;
    longint first;
    int unsigned waited;
    bring_up(1, 16);
    for (int mode = 0; mode < 2; mode++) begin
      if (mode == 1) set_control(1'b1, 1'b1);
      for (int n = 0; n < 8; n++) begin
        step(50);
        send_request(KIND_NEW, n + 8 * mode, 0, 1000, 10, handshake);
        waited = 0;
        while (!tx_valid && waited < 100) begin
          step();
          waited++;
        end
        // Take the cycle in which the frame's first beat is offered; the sink records a frame
        // only once its first beat is taken
        first = cycle;
        if (!tx_valid) fail($sformatf("no frame within 100 cycles of request %0d", n + 8 * mode));
        if (mode == 1) u_verdicts.push(make_verdict(2 * (n + 8 * mode), 1'b1), cycle + 3);
        if (first - handshake > worst) worst = first - handshake;
        note($sformatf("%s: request in cycle %0d, first beat in cycle %0d, %0d cycles",
                       mode == 0 ? "verdicts off" : "speculative", handshake, first,
                       first - handshake));
        wait_slot(2 * (n + 8 * mode));
      end
    end
    note($sformatf("request to first beat: worst %0d cycles, target 8", worst));
    if (worst > 8) fail($sformatf("request to first beat took %0d cycles, target 8", worst));
  endtask
  `OE_TEST("oe_target_request_latency", test_target_request_latency)

  // Last beat of a received segment to the first beat of its answer's ack, 12 cycles or less
  task automatic test_target_answer_latency();
    longint worst = 0;
    longint latency;
    bring_up(1, 16);
    for (int n = 0; n < 8; n++) begin
      last_ack_cycle = -1;
      request_settled(KIND_NEW, n, 1);
      latency = last_ack_cycle - u_rx.payload_end_cycle;
      note($sformatf("segment ends in cycle %0d, ack valid in cycle %0d, %0d cycles",
                     u_rx.payload_end_cycle, last_ack_cycle, latency));
      if (latency > worst) worst = latency;
      step(50);
    end
    note($sformatf("segment to ack: worst %0d cycles, target 12", worst));
    if (worst > 12) fail($sformatf("segment to ack took %0d cycles, target 12", worst));
  endtask
  `OE_TEST("oe_target_answer_latency", test_target_answer_latency)

  // One request a cycle while the queues have room
  task automatic test_target_request_rate();
    longint first;
    longint last;
    bring_up(4, 64);
    u_source.keep_history = 1'b1;
    u_source.handshake_cycles.delete();
    for (int n = 0; n < 64; n++) push_request(KIND_NEW, n, n % 2);
    u_source.drain();
    first = u_source.handshake_cycles[0];
    last = u_source.handshake_cycles[$];
    note($sformatf("64 requests over 4 sessions taken in %0d cycles, target 64", last - first + 1));
    for (int k = 1; k < u_source.handshake_cycles.size(); k++) begin
      if (u_source.handshake_cycles[k] != u_source.handshake_cycles[k-1] + 1) begin
        note($sformatf("request %0d taken in cycle %0d, %0d cycles after request %0d", k,
                       u_source.handshake_cycles[k],
                       u_source.handshake_cycles[k] - u_source.handshake_cycles[k-1], k - 1));
      end
    end
    if (last - first + 1 > 64) fail("requests not taken one a cycle");
    u_source.keep_history = 1'b0;
  endtask
  `OE_TEST("oe_target_request_rate", test_target_request_rate)
