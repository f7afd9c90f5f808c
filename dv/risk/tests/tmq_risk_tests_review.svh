// Risk gate review tests

// Long limit 20, bid 10 at 100 live and a replace of 10 at 101 in flight
task automatic review_replace_setup(input int unsigned instrument, input longint unsigned base);
  limit_t limit;
  directed_setup(instrument, 1);
  limit = directed_limit();
  limit.long_limit = 32'd20;
  set_limit(instrument, limit);
  expect_request(new_request(instrument, SIDE_BID, 100, 10), REASON_NONE, "bid 10 at 100");
  report_ack(instrument, SIDE_BID, ACK_ACCEPTED);
  expect_request(replace_request(instrument, SIDE_BID, 101, 10), REASON_NONE,
                 "replace 10 at 101, 0 + 10 + 10 at 20");
  expect_side(instrument, SIDE_BID, 1, FLIGHT_REPLACE, 10, 100, 20, 101, "old and new counted");
  expect_open_notional(base + 2_010, "old and new order");
endtask

// Four of the old order trade, reported before the replace's ack: the fill comes off the old
// order and the ack makes live what the new order holds, so the exposure is 4 + 10
task automatic test_risk_review_g1_fill_before_ack();
  review_replace_setup(172, 0);

  // Fill of 4 first, then the ack
  report_fill(172, SIDE_BID, 4);
  expect_side(172, SIDE_BID, 1, FLIGHT_REPLACE, 6, 100, 16, 101, "old order down to 6");
  expect_open_notional(1_610, "6 at 100 and 10 at 101");
  report_ack(172, SIDE_BID, ACK_ACCEPTED);
  expect_side(172, SIDE_BID, 1, FLIGHT_NONE, 10, 101, 10, 0, "new order of 10 live");
  expect_position(172, 4, "after the fill");
  expect_open_notional(1_010, "10 at 101");
  query(172, "after fill and ack");
  note("exposure 4 + 10 after the fill of the old order");

  // The next replace of 10 would reach 24
  expect_request(replace_request(172, SIDE_BID, 102, 10), REASON_LONG, "4 + 10 + 10 above 20");
  expect_open_notional(1_010, "after the reject");

  // Repeat with the ack taken in the cycle after the fill
  review_replace_setup(179, 1_010);
  push_fill(make_fill(179, SIDE_BID, 4));
  push_ack(make_ack(179, SIDE_BID, ACK_ACCEPTED), 1);
  settle();
  expect_side(179, SIDE_BID, 1, FLIGHT_NONE, 10, 101, 10, 0, "back to back: new order of 10 live");
  expect_position(179, 4, "back to back: after the fill");
  expect_request(replace_request(179, SIDE_BID, 102, 10), REASON_LONG,
                 "back to back: 4 + 10 + 10 above 20");
  expect_open_notional(2_020, "10 at 101 on two instruments");
endtask

// Four trade after the replace's ack: they come off the new order, exposure 4 + 6
task automatic test_risk_review_g1_fill_after_ack();
  review_replace_setup(172, 0);

  // Ack first, then the fill of 4
  report_ack(172, SIDE_BID, ACK_ACCEPTED);
  expect_side(172, SIDE_BID, 1, FLIGHT_NONE, 10, 101, 10, 0, "new order of 10 live");
  expect_open_notional(1_010, "10 at 101");
  report_fill(172, SIDE_BID, 4);
  expect_side(172, SIDE_BID, 1, FLIGHT_NONE, 6, 101, 6, 0, "new order down to 6");
  expect_position(172, 4, "after the fill");
  expect_open_notional(606, "6 at 101");
  query(172, "after ack and fill");
  note("exposure 4 + 6 after the fill of the new order");

  // The next replace of 10 reaches exactly 20
  expect_request(replace_request(172, SIDE_BID, 102, 10), REASON_NONE, "4 + 6 + 10 at 20");
  expect_open_notional(1_626, "6 at 101 and 10 at 102");

  // Repeat with the fill taken in the cycle after the ack
  review_replace_setup(179, 1_626);
  push_ack(make_ack(179, SIDE_BID, ACK_ACCEPTED));
  push_fill(make_fill(179, SIDE_BID, 4), 1);
  settle();
  expect_side(179, SIDE_BID, 1, FLIGHT_NONE, 6, 101, 6, 0, "back to back: new order down to 6");
  expect_position(179, 4, "back to back: after the fill");
  expect_request(replace_request(179, SIDE_BID, 102, 10), REASON_NONE,
                 "back to back: 4 + 6 + 10 at 20");
  expect_open_notional(2 * 1_626, "6 at 101 and 10 at 102 on two instruments");
endtask

// Fills take the gate's count of a live order to 0; the cancel must still be forwarded, kill
// or not
task automatic test_risk_review_g2_cancel_after_fills();
  directed_setup(173, 1);
  expect_request(new_request(173, SIDE_BID, 100, 10), REASON_NONE, "bid 10 at 100");
  report_ack(173, SIDE_BID, ACK_ACCEPTED);

  // Fill 12 in two, 2 more than the gate counts
  report_fill(173, SIDE_BID, 6);
  report_fill(173, SIDE_BID, 6);
  expect_side(173, SIDE_BID, 1, FLIGHT_NONE, 0, 100, 0, 0, "live with nothing counted");
  expect_counter(COUNT_UNMATCHED, 2, "unmatched fill quantity");
  expect_open_notional(0, "nothing open");

  // Cancel under kill
  set_kill(1'b1);
  expect_request(cancel_request(173, SIDE_BID), REASON_NONE, "cancel of a side counted at 0");
  expect_counter(COUNT_PASSED_CANCEL, 1, "cancel forwarded");
  report_ack(173, SIDE_BID, ACK_ACCEPTED);
  expect_side(173, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "order ended by its ack");
  set_kill(1'b0);
  query(173, "after the cancel");
endtask

// A reset of the gate forgets a live order; the cancel must still be forwarded
task automatic test_risk_review_g2_cancel_after_gate_reset();
  directed_setup(174, 1);
  expect_request(new_request(174, SIDE_BID, 100, 10), REASON_NONE, "bid 10 at 100");
  report_ack(174, SIDE_BID, ACK_ACCEPTED);
  expect_open_notional(1_000, "bid live");

  // Reset the gate alone; limits are gone, so nothing but the cancel can pass
  reset_gate();
  model.keep_decisions = 1'b1;
  u_order_entry.auto_answer = 1'b0;
  expect_side(174, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "forgotten by the reset");
  expect_request(cancel_request(174, SIDE_BID), REASON_NONE, "cancel after the gate's reset");
  expect_request(new_request(174, SIDE_ASK, 100, 10), REASON_DISABLED, "new after the reset");
  expect_counter(COUNT_PASSED_CANCEL, 1, "cancel forwarded");
  report_ack(174, SIDE_BID, ACK_ACCEPTED);
  expect_side(174, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "cancel acked");
  expect_open_notional(0, "nothing open");
  query(174, "after the cancel");
endtask

// An instrument reset by command forgets a live order; the cancel must still be forwarded
task automatic test_risk_review_g2_cancel_after_instrument_reset();
  directed_setup(175, 1);
  expect_request(new_request(175, SIDE_BID, 100, 10), REASON_NONE, "bid 10 at 100");
  report_ack(175, SIDE_BID, ACK_ACCEPTED);
  set_position(175, 10);

  // Reset the bid by command, keeping the position
  reset_side(175, SIDE_BID);
  settle();
  expect_side(175, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "bid reset");
  expect_position(175, 10, "position kept");
  expect_open_notional(0, "released by the reset");

  // Cancel under kill
  set_kill(1'b1);
  expect_request(cancel_request(175, SIDE_BID), REASON_NONE, "cancel after the instrument reset");
  expect_counter(COUNT_PASSED_CANCEL, 1, "cancel forwarded");
  report_ack(175, SIDE_BID, ACK_ACCEPTED);
  set_kill(1'b0);
  query(175, "after the cancel");
endtask

// Long limit lowered below the position: the reducing ask must pass, more bids must not
task automatic test_risk_review_g3_reduce_only_ask();
  limit_t limit;
  directed_setup(176, 1);
  limit = directed_limit();
  limit.long_limit = 32'd100;
  limit.short_limit = 32'd0;
  set_limit(176, limit);
  set_position(176, 80);

  // Bid of 10 open at 80 + 10
  expect_request(new_request(176, SIDE_BID, 100, 10), REASON_NONE, "80 + 10 within 100");
  report_ack(176, SIDE_BID, ACK_ACCEPTED);

  // Lower the long limit to 50
  limit.long_limit = 32'd50;
  set_limit(176, limit);
  expect_request(new_request(176, SIDE_ASK, 100, 20), REASON_NONE,
                 "ask of 20 at position 80, 0 + 20 - 80 within short limit 0");
  expect_request(replace_request(176, SIDE_BID, 100, 1), REASON_LONG, "80 + 10 + 1 above 50");
  report_ack(176, SIDE_ASK, ACK_ACCEPTED);
  report_fill(176, SIDE_ASK, -20);
  expect_position(176, 60, "after the ask traded");
  expect_side(176, SIDE_ASK, 1, FLIGHT_NONE, 0, 100, 0, 0, "ask filled");
  query(176, "after the reduction");
endtask

// A new on a live side is rejected as LIVE and the open notional stays exact through later
// replace and cancel
task automatic test_risk_review_g4_new_on_live();
  directed_setup(177, 1);
  expect_request(new_request(177, SIDE_BID, 100, 10), REASON_NONE, "bid 10 at 100");
  report_ack(177, SIDE_BID, ACK_ACCEPTED);
  expect_open_notional(1_000, "bid live");

  // Second new on the live bid
  expect_request(new_request(177, SIDE_BID, 105, 10), REASON_LIVE, "new 10 at 105 on a live bid");
  expect_open_notional(1_000, "after the LIVE reject");
  expect_side(177, SIDE_BID, 1, FLIGHT_NONE, 10, 100, 10, 0, "bid unchanged");

  // Replace and cancel settle to the exact values
  expect_request(replace_request(177, SIDE_BID, 105, 10), REASON_NONE, "replace 10 at 105");
  expect_open_notional(2_050, "old and new order");
  report_ack(177, SIDE_BID, ACK_ACCEPTED);
  expect_open_notional(1_050, "10 at 105");
  expect_request(cancel_request(177, SIDE_BID), REASON_NONE, "cancel");
  report_ack(177, SIDE_BID, ACK_ACCEPTED);
  expect_open_notional(0, "cancelled");
  expect_counter(reject_counter(REASON_LIVE), 1, "LIVE rejects");
  query(177, "after the cancel");
endtask

// Orders of 2^48 or more fail NOTIONAL with the limit at all ones
task automatic test_risk_review_g5_notional_overflow();
  directed_setup(178, 1);
  set_limit(178, widest_limit());

  // The review's order, 2^48 and a product near 2^64
  expect_request(new_request(178, SIDE_BID, 8_400_000, 100_000_000), REASON_NOTIONAL,
                 "8.4e6 x 1e8");
  expect_request(new_request(178, SIDE_BID, 16_777_216, 16_777_216), REASON_NOTIONAL, "2^48");
  expect_request(new_request(178, SIDE_ASK, 64'hFFFF_FFFF, 64'hFFFF_FFFF), REASON_NOTIONAL,
                 "(2^32-1)^2");
  expect_open_notional(0, "nothing passed");

  // The largest orders that pass
  expect_request(new_request(178, SIDE_BID, 16_777_217, 16_777_215), REASON_NONE, "2^48-1");
  expect_request(new_request(178, SIDE_ASK, 64'hFFFF_FFFF, 65_536), REASON_NONE, "2^48-2^16");
  expect_open_notional(64'hFFFF_FFFF_FFFF + 64'hFFFF_FFFF_0000, "two orders below 2^48");
  expect_counter(reject_counter(REASON_NOTIONAL), 3, "NOTIONAL rejects");
  query(178, "two large orders");
endtask

// Open notional of large orders held exactly through fills, acks, replace and cancel
task automatic test_risk_review_g5_exact_open_notional();
  localparam longint unsigned PRICE = 16_777_217;
  localparam longint unsigned SIZE = 16_777_215;
  localparam longint unsigned ORDER = PRICE * SIZE;
  longint unsigned expected;
  watchdog(600000);
  directed_setup(180, 8);
  set_limits(180, 8, widest_limit());

  // Eight bids of 2^48-1
  for (int unsigned n = 0; n < 8; n++) push_request(new_request(180 + n, SIDE_BID, PRICE, SIZE));
  settle();
  expect_open_notional(8 * ORDER, "eight orders of 2^48-1");

  // Fill of 180 before its ack, then every ack but 185's
  report_fill(180, SIDE_BID, 8_388_607);
  for (int unsigned n = 0; n < 8; n++) begin
    push_ack(make_ack(180 + n, SIDE_BID, n == 5 ? ACK_REJECT_OTHER : ACK_ACCEPTED));
  end
  settle();
  expected = PRICE * 8_388_608 + 6 * ORDER;
  expect_open_notional(expected, "one order part filled, one rejected");

  // Fills after the acks: part, whole, beyond
  report_fill(181, SIDE_BID, 5_000_000);
  report_fill(182, SIDE_BID, SIZE);
  report_fill(183, SIDE_BID, 20_000_000);
  expected = PRICE * 8_388_608 + PRICE * (SIZE - 5_000_000) + 3 * ORDER;
  expect_open_notional(expected, "after fills of the live orders");
  expect_counter(COUNT_UNMATCHED, 20_000_000 - SIZE, "beyond the order");

  // Replace of 184 to 2^24 with a fill of the old order before the ack
  expect_request(replace_request(184, SIDE_BID, 16_777_216, SIZE), REASON_NONE, "replace of 184");
  expected += 16_777_216 * SIZE;
  expect_open_notional(expected, "old and new order of 184");
  report_fill(184, SIDE_BID, 1_000_000);
  expected -= PRICE * 1_000_000;
  expect_open_notional(expected, "old order of 184 part filled");
  report_ack(184, SIDE_BID, ACK_ACCEPTED);
  expected = PRICE * 8_388_608 + PRICE * (SIZE - 5_000_000) + 16_777_216 * SIZE + 2 * ORDER;
  expect_open_notional(expected, "new order of 184 live");
  expect_side(184, SIDE_BID, 1, FLIGHT_NONE, SIZE, 16_777_216, SIZE, 0, "184 after the replace");

  // Cancel 186
  expect_request(cancel_request(186, SIDE_BID), REASON_NONE, "cancel of 186");
  report_ack(186, SIDE_BID, ACK_ACCEPTED);
  expected -= ORDER;
  expect_open_notional(expected, "186 cancelled");

  // The credit limit compares the exact sum: one below fails, exactly at passes
  set_credit(expected + ORDER - 1);
  expect_request(new_request(185, SIDE_BID, PRICE, SIZE), REASON_CREDIT, "one above the credit");
  set_credit(expected + ORDER);
  expect_request(new_request(185, SIDE_BID, PRICE, SIZE), REASON_NONE, "exactly at the credit");
  expect_open_notional(expected + ORDER, "credit used up");
  for (int unsigned n = 180; n < 188; n++) query(n, $sformatf("instrument %0d", n));
endtask

`RISK_TEST("risk_review_g1_fill_before_ack", test_risk_review_g1_fill_before_ack)
`RISK_TEST("risk_review_g1_fill_after_ack", test_risk_review_g1_fill_after_ack)
`RISK_TEST("risk_review_g2_cancel_after_fills", test_risk_review_g2_cancel_after_fills)
`RISK_TEST("risk_review_g2_cancel_after_gate_reset", test_risk_review_g2_cancel_after_gate_reset)
`RISK_TEST("risk_review_g2_cancel_after_instrument_reset",
           test_risk_review_g2_cancel_after_instrument_reset)
`RISK_TEST("risk_review_g3_reduce_only_ask", test_risk_review_g3_reduce_only_ask)
`RISK_TEST("risk_review_g4_new_on_live", test_risk_review_g4_new_on_live)
`RISK_TEST("risk_review_g5_notional_overflow", test_risk_review_g5_notional_overflow)
`RISK_TEST("risk_review_g5_exact_open_notional", test_risk_review_g5_exact_open_notional)
