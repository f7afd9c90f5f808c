// Random traffic on fixed seeds

  // Four sessions, every instrument, random verdicts and back-pressure on every output
  task automatic random_run(input int unsigned total, input bit with_verdicts, input bit speculation,
                            input int unsigned ready_permille, input bit faults = 1'b0);
    if (!faults) begin
      bring_up(4, int'(SIZES.instruments));
    end else begin
      // Set the timers before CONNECT, since a session may keep the timeout it last took
      setup_block();
      write_ok(ADDR_TICK_DIVIDER, 32'd1);
      write_ok(ADDR_RTO_INITIAL, 32'd400);
      write_ok(ADDR_RTO_MAX, 32'd3200);
      write_ok(ADDR_RETRY_LIMIT, 32'd12);
      write_ok(ADDR_PERSIST, 32'd300);
      write_ok(ADDR_DELAYED_ACK, 32'd10);
      for (int s = 0; s < 4; s++) connect(s);
      set_instruments(0, int'(SIZES.instruments), 4);
      exchange.set_faults(2, 2, 2, 1, 1);
      exchange.set_delay(0, 20);
      note("network faults on both links");
    end
    exchange.execute_percent = 20;
    exchange.partial_percent = 100;
    exchange.reject_percent = 5;
    exchange.unknown_percent = 3;
    if (with_verdicts) begin
      set_control(1'b1, speculation);
      verdicts_auto = 1'b1;
      verdict_pass_permille = 850;
      verdict_delay_min = 1;
      verdict_delay_max = 40;
      verdict_late_permille = 50;
      verdict_mismatch_permille = 10;
    end
    u_ack_sink.set_random(ready_permille);
    u_fill_sink.set_random(ready_permille);
    u_tx.set_random(ready_permille);
    note($sformatf("%0d random requests, verdicts %0b, speculation %0b, ready %0d per mille", total,
                   with_verdicts, speculation, ready_permille));
    random_traffic(total, int'(SIZES.instruments), 4);
    if (faults) begin
      note($sformatf("network: %0d frames dropped, %0d duplicated, %0d reordered, %0d corrupted, %0d with FCS errors",
                     exchange.uplink.dropped + exchange.downlink.dropped,
                     exchange.uplink.duplicated + exchange.downlink.duplicated,
                     exchange.uplink.reordered + exchange.downlink.reordered,
                     exchange.uplink.corrupted + exchange.downlink.corrupted,
                     exchange.uplink.fcs_errors + exchange.downlink.fcs_errors));
    end
    exchange.set_faults(0, 0, 0, 0, 0);
    exchange.set_delay(0, 0);
    exchange.execute_percent = 0;
    exchange.reject_percent = 0;
    exchange.unknown_percent = 0;
  endtask

  task automatic test_random_plain();
    random_run(2000, 1'b0, 1'b0, 1000);
  endtask
  `OE_TEST("oe_random_plain", test_random_plain)

  task automatic test_random_verdicts();
    random_run(2000, 1'b1, 1'b1, 800);
  endtask
  `OE_TEST("oe_random_verdicts", test_random_verdicts)

  task automatic test_random_firm();
    random_run(2000, 1'b1, 1'b0, 800);
  endtask
  `OE_TEST("oe_random_firm", test_random_firm)

  task automatic test_random_faults();
    random_run(1000, 1'b1, 1'b1, 800, 1'b1);
  endtask
  `OE_TEST("oe_random_faults", test_random_faults)

  // Requests that break the one-a-side rule on a few instruments, to meet IN_FLIGHT and LIVE
  task automatic test_random_rule_breaking();
    bring_up(2, 8);
    one_per_side = 1'b0;
    set_control(1'b1, 1'b1);
    verdicts_auto = 1'b1;
    verdict_delay_min = 1;
    verdict_delay_max = 30;
    note("bursts on one side at a time while the exchange answers late");
    exchange.answer_delay = 200;
    for (int burst = 0; burst < 20; burst++) begin
      int instrument;
      int side;
      instrument = $urandom_range(0, 7);
      side = $urandom_range(0, 1);
      wait_slot(2 * instrument + side);
      for (int n = 0; n < 3; n++) begin
        push_request(model.live(2 * instrument + side) ? KIND_REPLACE : KIND_NEW, instrument, side);
      end
      u_source.drain();
    end
    exchange.answer_delay = 0;
    settle();
    one_per_side = 1'b1;
  endtask
  `OE_TEST("oe_random_rule_breaking", test_random_rule_breaking)
