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
    push_request(new_request(n, SIDE_BID, 64'(1000 - n), 64'(10 * n)));
    push_request(new_request(n, SIDE_ASK, 64'(1010 + n), 64'(20 * n)));
  end
  settle();
  if (model.counters[COUNT_PASSED_NEW] != 8) begin
    fail($sformatf("%0d news passed, expected 8", model.counters[COUNT_PASSED_NEW]));
  end
  note("eight news forwarded and acked");

  // Replaces of the live orders, then a new on a live side
  for (int n = 1; n <= 4; n++) begin
    push_request(replace_request(n, SIDE_BID, 64'(1001 - n), 64'(15 * n)));
    push_request(replace_request(n, SIDE_ASK, 64'(1009 + n), 64'(25 * n)));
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

  // Walk one side through new, replace and cancel with hand-written answers
  u_order_entry.auto_answer = 1'b0;
  set_limit(30, open_limit());
  hand_step(new_request(30, SIDE_BID, 100, 10), '0, 1'b0, '0, 0, FLIGHT_NEW, 0, 0, 10, 100, 0);
  hand_step('0, make_ack(30, SIDE_BID, ACK_ACCEPTED), 1'b1, '0, 1, FLIGHT_NONE, 10, 100, 10, 100,
            0);
  hand_step(replace_request(30, SIDE_BID, 101, 5), '0, 1'b0, '0, 1, FLIGHT_REPLACE, 10, 100, 15,
            101, 0);
  hand_step('0, make_ack(30, SIDE_BID, ACK_ACCEPTED), 1'b1, '0, 1, FLIGHT_NONE, 5, 101, 5, 101, 0);
  hand_step(cancel_request(30, SIDE_BID), '0, 1'b0, '0, 1, FLIGHT_CANCEL, 5, 101, 5, 101, 0);
  hand_step('0, make_ack(30, SIDE_BID, ACK_ACCEPTED), 1'b1, '0, 0, FLIGHT_NONE, 0, 101, 0, 101, 0);

  // A fill ahead of the ack of a new
  hand_step(new_request(30, SIDE_BID, 100, 10), '0, 1'b0, '0, 0, FLIGHT_NEW, 0, 101, 10, 100, 0);
  hand_step('0, '0, 1'b0, make_fill(30, SIDE_BID, 4), 0, FLIGHT_NEW, 0, 101, 6, 100, 4);
  hand_step('0, make_ack(30, SIDE_BID, ACK_ACCEPTED), 1'b1, '0, 1, FLIGHT_NONE, 6, 100, 6, 100, 4);
  u_order_entry.forwarded.delete();
  note("hand-worked walk of instrument 30 done");
endtask

// One step of a hand-worked walk on instrument 30's bid: a request, an ack or a fill, then the
// side and the instrument's share of the open notional as worked out by hand
task automatic hand_step(
    input req_t request, input ack_t ack, input bit send_ack, input fill_t fill, input bit live,
    input flight_e flight, input longint live_quantity, input longint live_price,
    input longint open_quantity, input longint flight_price, input longint position);
  longint      handshake;
  row_model_t  row;
  side_model_t side;
  wide_t       notional;
  if (request.kind != REQ_NONE) send_request(request, handshake);
  else if (send_ack) push_ack(ack);
  else push_fill(fill);
  settle();
  row = model.row(30);
  side = row.sides[SIDE_BID];
  notional = wide_t'(live_price) * wide_t'(live_quantity) +
      wide_t'(flight_price) * (wide_t'(open_quantity) - wide_t'(live_quantity));
  if (side.live != live || side.flight != flight || 64'(side.live_quantity) != live_quantity ||
      64'(side.live_price) != live_price || 64'(side.open_quantity) != open_quantity ||
      64'(side.flight_price) != flight_price || 64'(row.position) != position ||
      side_notional(
          side
      ) != notional) begin
    fail($sformatf(
         "hand walk: model side live %0b flight %0d L %0d Lp %0d O %0d Fp %0d P %0d, expected %0b %0d %0d %0d %0d %0d %0d",
         side.live,
         side.flight,
         side.live_quantity,
         side.live_price,
         side.open_quantity,
         side.flight_price,
         row.position,
         live,
         flight,
         live_quantity,
         live_price,
         open_quantity,
         flight_price,
         position
         ));
  end
  query(30, "hand walk");
endtask

`RISK_TEST("risk_smoke", test_risk_smoke)
