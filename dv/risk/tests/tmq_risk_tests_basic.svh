// Basic risk gate tests

// A few requests of each kind on open instruments, answered with acks and fills, then a few
// rejects and read-back of the rows
task automatic test_risk_smoke();
  longint handshake;

  // Open instruments 1 to 8 and let order entry accept everything
  set_limits(1, 8, open_limit());
  set_credit(64'h0FFF_FFFF_FFFF_FFFF);
  set_bucket(32'h10000, 32'd64, 64'd64 << 16);
  u_order_entry.accept_permille = 1000;
  u_order_entry.fill_before_permille = 300;
  u_order_entry.fill_after_permille = 500;
  note("limits written on instruments 1 to 8");

  // News on both sides
  for (int n = 1; n <= 4; n++) begin
    push_request(new_request(n, SIDE_BID, 1000 - n, 10 * n));
    push_request(new_request(n, SIDE_ASK, 1010 + n, 20 * n));
  end
  settle();
  if (model.counters[COUNT_PASSED_NEW] != 8) begin
    fail($sformatf("%0d news passed, expected 8", model.counters[COUNT_PASSED_NEW]));
  end
  note("eight news forwarded and acked");

  // Replaces of the live orders, then a new on a live side
  for (int n = 1; n <= 4; n++) begin
    push_request(replace_request(n, SIDE_BID, 1001 - n, 15 * n));
    push_request(replace_request(n, SIDE_ASK, 1009 + n, 25 * n));
  end
  settle();
  send_request(new_request(1, SIDE_BID, 990, 5), handshake);
  settle();
  expect_reason(REASON_LIVE, "new on a live side");
  note("replaces forwarded, new on a live side rejected");

  // Fills from order entry outside any answer
  push_fill(make_fill(2, SIDE_BID, 3));
  push_fill(make_fill(3, SIDE_ASK, -4));
  settle();

  // Rejects: disabled instrument, zero quantity, malformed kind and slot
  send_request(new_request(100, SIDE_BID, 1000, 10), handshake);
  settle();
  expect_reason(REASON_DISABLED, "instrument without limits");
  send_request(new_request(5, SIDE_BID, 1000, 0), handshake);
  settle();
  expect_reason(REASON_QUANTITY, "zero quantity");
  send_request(make_request(REQ_NONE, 5, SIDE_BID, 1000, 10), handshake);
  settle();
  expect_reason(REASON_MALFORMED, "kind 0");
  note("rejects answered with their reasons");

  // Cancels of every side
  for (int n = 1; n <= 4; n++) begin
    push_request(cancel_request(n, SIDE_BID));
    push_request(cancel_request(n, SIDE_ASK));
  end
  settle();
  note("cancels forwarded and acked");

  for (int n = 1; n <= 5; n++) query(n, $sformatf("instrument %0d", n));
  note("rows read back");
endtask

`RISK_TEST("risk_smoke", test_risk_smoke)
