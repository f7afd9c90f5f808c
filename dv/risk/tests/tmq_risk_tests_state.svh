// Risk gate state tests

// New, ack, replace, ack, cancel, ack on one bid, read back after every step
task automatic test_risk_state_table();
  directed_setup(30, 2);

  // New and its ack
  expect_request(new_request(30, SIDE_BID, 100, 10), REASON_NONE, "new 10 at 100");
  expect_side(30, SIDE_BID, 0, FLIGHT_NEW, 0, 0, 10, 100, "new in flight");
  query(30, "new in flight");
  expect_open_notional(1_000, "new in flight");
  report_ack(30, SIDE_BID, ACK_ACCEPTED);
  expect_side(30, SIDE_BID, 1, FLIGHT_NONE, 10, 100, 10, 0, "new live");
  query(30, "new live");
  expect_open_notional(1_000, "new live");

  // Replace and its ack
  expect_request(replace_request(30, SIDE_BID, 101, 5), REASON_NONE, "replace 5 at 101");
  expect_side(30, SIDE_BID, 1, FLIGHT_REPLACE, 10, 100, 15, 101, "replace in flight");
  query(30, "replace in flight");
  expect_open_notional(1_505, "replace in flight");
  report_ack(30, SIDE_BID, ACK_ACCEPTED);
  expect_side(30, SIDE_BID, 1, FLIGHT_NONE, 5, 101, 5, 0, "replace live");
  query(30, "replace live");
  expect_open_notional(505, "replace live");

  // Cancel and its ack
  expect_request(cancel_request(30, SIDE_BID), REASON_NONE, "cancel");
  expect_side(30, SIDE_BID, 1, FLIGHT_CANCEL, 5, 101, 5, 0, "cancel in flight");
  query(30, "cancel in flight");
  expect_open_notional(505, "cancel in flight");
  report_ack(30, SIDE_BID, ACK_ACCEPTED);
  expect_side(30, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "cancelled");
  query(30, "cancelled");
  expect_open_notional(0, "cancelled");
  expect_counter(COUNT_PASSED_NEW, 1, "news");
  expect_counter(COUNT_PASSED_REPLACE, 1, "replaces");
  expect_counter(COUNT_PASSED_CANCEL, 1, "cancels");
  expect_counter(COUNT_ACKS, 3, "acks");
  note("new, replace and cancel round trips read back");

  // Replace of a side not live passes like a new, and its ack decides
  expect_request(replace_request(31, SIDE_ASK, 100, 7), REASON_NONE, "replace of an empty ask");
  expect_side(31, SIDE_ASK, 0, FLIGHT_REPLACE, 0, 0, 7, 100, "replace in flight, nothing live");
  expect_open_notional(700, "replace in flight");
  report_ack(31, SIDE_ASK, ACK_REJECT_UNKNOWN);
  expect_side(31, SIDE_ASK, 0, FLIGHT_NONE, 0, 0, 0, 0, "replace refused as unknown");
  expect_request(replace_request(31, SIDE_ASK, 100, 7), REASON_NONE,
                 "replace of an empty ask again");
  report_ack(31, SIDE_ASK, ACK_ACCEPTED);
  expect_side(31, SIDE_ASK, 1, FLIGHT_NONE, 7, 100, 7, 0, "replace accepted as a new order");
  expect_open_notional(700, "replace live");
  query(31, "replace of an empty side");
endtask

// Every ack status against every kind in flight, one instrument for each pair. Status 1 on a
// replace or cancel ends the order; on a new, and status 2 or 3 on anything, only the request
// in flight is dropped.
task automatic test_risk_state_ack_matrix();
  int unsigned     instrument;
  longint unsigned total;
  bit              live;
  longint unsigned live_quantity;
  longint unsigned live_price;
  flight_e         kinds         [4];
  directed_setup(60, 16);
  kinds = '{FLIGHT_NEW, FLIGHT_REPLACE, FLIGHT_CANCEL, FLIGHT_NONE};

  // Bring each side to its request in flight, then answer it
  for (int status = 0; status < 4; status++) begin
    for (int kind = 0; kind < 4; kind++) begin
      instrument = 60 + 4 * status + kind;
      expect_request(new_request(instrument, SIDE_BID, 100, 10), REASON_NONE, "new 10 at 100");
      if (kinds[kind] != FLIGHT_NEW) report_ack(instrument, SIDE_BID, ACK_ACCEPTED);
      if (kinds[kind] == FLIGHT_REPLACE) begin
        expect_request(replace_request(instrument, SIDE_BID, 102, 6), REASON_NONE,
                       "replace 6 at 102");
      end
      if (kinds[kind] == FLIGHT_CANCEL) begin
        expect_request(cancel_request(instrument, SIDE_BID), REASON_NONE, "cancel");
      end
      report_ack(instrument, SIDE_BID, ack_status_e'(status));
    end
  end
  note("sixteen answers given");

  // Check each side against the rules by hand
  total = 0;
  for (int status = 0; status < 4; status++) begin
    for (int kind = 0; kind < 4; kind++) begin
      instrument = 60 + 4 * status + kind;
      live_price = 100;
      case (kinds[kind])
        FLIGHT_NEW: live = status == 0;
        FLIGHT_REPLACE: begin
          live = status != 1;
          if (status == 0) live_price = 102;
        end
        FLIGHT_CANCEL: live = status >= 2;
        default: live = 1'b1;
      endcase
      live_quantity = !live ? 0 : (kinds[kind] == FLIGHT_REPLACE && status == 0) ? 6 : 10;
      expect_side(instrument, SIDE_BID, live, FLIGHT_NONE, live_quantity, live_price, live_quantity,
                  0, $sformatf("%s answered with status %0d", kinds[kind].name(), status));
      total += live_quantity * live_price;
      query(instrument, $sformatf("instrument %0d", instrument));
    end
  end
  if (total != 9_612) fail($sformatf("hand-worked total %0d, worked out as 9,612", total));
  expect_open_notional(9_612, "sixteen sides");
  expect_counter(COUNT_PASSED_NEW, 16, "news");
  expect_counter(COUNT_PASSED_REPLACE, 4, "replaces");
  expect_counter(COUNT_PASSED_CANCEL, 4, "cancels");
  expect_counter(COUNT_ACKS, 28, "acks");
  expect_counter(COUNT_ACK_IDLE, 4, "acks with nothing in flight");
endtask

// Fills before and after acks, into a replace or cancel in flight, beyond the open quantity,
// and at the position's bounds
task automatic test_risk_state_fills();
  directed_setup(70, 10);

  // Fill before and after the ack of a new
  expect_request(new_request(70, SIDE_BID, 100, 10), REASON_NONE, "70: new 10 at 100");
  report_fill(70, SIDE_BID, 4);
  expect_side(70, SIDE_BID, 0, FLIGHT_NEW, 0, 0, 6, 100, "70: 4 filled before the ack");
  report_ack(70, SIDE_BID, ACK_ACCEPTED);
  expect_side(70, SIDE_BID, 1, FLIGHT_NONE, 6, 100, 6, 0, "70: 6 live");
  expect_request(new_request(71, SIDE_BID, 100, 10), REASON_NONE, "71: new 10 at 100");
  report_ack(71, SIDE_BID, ACK_ACCEPTED);
  report_fill(71, SIDE_BID, 4);
  expect_side(71, SIDE_BID, 1, FLIGHT_NONE, 6, 100, 6, 0, "71: 6 live");
  expect_position(71, 4, "71: bought 4");
  expect_open_notional(1_200, "6 at 100 twice");

  // Fill into a replace in flight, within and beyond the live order
  expect_request(new_request(72, SIDE_BID, 100, 10), REASON_NONE, "72: new 10 at 100");
  report_ack(72, SIDE_BID, ACK_ACCEPTED);
  expect_request(replace_request(72, SIDE_BID, 101, 10), REASON_NONE, "72: replace 10 at 101");
  report_fill(72, SIDE_BID, 4);
  expect_side(72, SIDE_BID, 1, FLIGHT_REPLACE, 6, 100, 16, 101, "72: old order down to 6");
  report_ack(72, SIDE_BID, ACK_ACCEPTED);
  expect_side(72, SIDE_BID, 1, FLIGHT_NONE, 10, 101, 10, 0, "72: new order live");
  expect_request(new_request(78, SIDE_BID, 100, 10), REASON_NONE, "78: new 10 at 100");
  report_ack(78, SIDE_BID, ACK_ACCEPTED);
  expect_request(replace_request(78, SIDE_BID, 101, 5), REASON_NONE, "78: replace 5 at 101");
  report_fill(78, SIDE_BID, 12);
  expect_side(78, SIDE_BID, 1, FLIGHT_REPLACE, 0, 100, 3, 101, "78: fill past the live order");
  report_ack(78, SIDE_BID, ACK_ACCEPTED);
  expect_side(78, SIDE_BID, 1, FLIGHT_NONE, 3, 101, 3, 0, "78: 3 of the new order live");
  expect_open_notional(1_200 + 1_010 + 303, "after the replaces");

  // Fill with a cancel in flight, which order entry then rejects
  expect_request(new_request(79, SIDE_BID, 100, 10), REASON_NONE, "79: new 10 at 100");
  report_ack(79, SIDE_BID, ACK_ACCEPTED);
  expect_request(cancel_request(79, SIDE_BID), REASON_NONE, "79: cancel");
  report_fill(79, SIDE_BID, 4);
  report_ack(79, SIDE_BID, ACK_REJECT_OTHER);
  expect_side(79, SIDE_BID, 1, FLIGHT_NONE, 6, 100, 6, 0, "79: 6 live after the cancel failed");
  note("fills into requests in flight done");

  // Fill beyond the open quantity: the position moves, the rest is unmatched, the side stays live
  expect_request(new_request(73, SIDE_BID, 100, 10), REASON_NONE, "73: new 10 at 100");
  report_ack(73, SIDE_BID, ACK_ACCEPTED);
  report_fill(73, SIDE_BID, 15);
  expect_side(73, SIDE_BID, 1, FLIGHT_NONE, 0, 100, 0, 0, "73: live with nothing left");
  expect_position(73, 15, "73: bought 15");
  expect_counter(COUNT_UNMATCHED, 5, "5 beyond the order");
  expect_request(cancel_request(73, SIDE_BID), REASON_NONE, "73: cancel");
  report_ack(73, SIDE_BID, ACK_ACCEPTED);

  // Sell fill of an ask
  expect_request(new_request(74, SIDE_ASK, 120, 10), REASON_NONE, "74: ask 10 at 120");
  report_ack(74, SIDE_ASK, ACK_ACCEPTED);
  report_fill(74, SIDE_ASK, -4);
  expect_side(74, SIDE_ASK, 1, FLIGHT_NONE, 6, 120, 6, 0, "74: 6 live");
  expect_position(74, -4, "74: sold 4");

  // Position held at its bounds, fills with no order counted as unmatched
  set_position(75, 64'sd140737488355327);
  report_fill(75, SIDE_BID, 1);
  expect_position(75, 64'sd140737488355327, "75: held at 2^47-1");
  set_position(76, -64'sd140737488355328);
  report_fill(76, SIDE_ASK, -5);
  expect_position(76, -64'sd140737488355328, "76: held at -2^47");
  report_fill(77, SIDE_ASK, -64'sd2147483648);
  expect_position(77, -64'sd2147483648, "77: sold 2^31");
  report_fill(77, SIDE_BID, 0);
  expect_counter(COUNT_UNMATCHED, 5 + 1 + 5 + 64'd2147483648, "unmatched after stray fills");

  // Wrap UNMATCHED past 2^32 with a second stray fill of 2^31
  report_fill(77, SIDE_ASK, -64'sd2147483648);
  expect_position(77, -64'sd4294967296, "77: sold 2^32");
  expect_counter(COUNT_UNMATCHED, 11, "unmatched wrapped");

  // Take the fill's amount from its side whatever the sign
  report_fill(71, SIDE_BID, -2);
  expect_side(71, SIDE_BID, 1, FLIGHT_NONE, 4, 100, 4, 0, "71: sell fill of the bid");
  expect_position(71, 2, "71: 4 - 2");
  expect_counter(COUNT_FILLS, 13, "fills");
  expect_open_notional(1_000 + 1_010 + 303 + 600 + 720, "after every fill");
  for (int unsigned n = 70; n < 80; n++) query(n, $sformatf("instrument %0d", n));
endtask

// Events of one instrument in consecutive or equal handshake cycles, each seeing the last
task automatic test_risk_state_back_to_back();
  limit_t limit;
  int     first;
  directed_setup(200, 2);
  limit = directed_limit();
  limit.long_limit = 32'd30;
  limit.self_cross = 1'b1;
  set_limit(200, limit);

  // Two news on one side back to back
  first = request_count();
  push_request(new_request(200, SIDE_BID, 100, 10));
  push_request(new_request(200, SIDE_BID, 100, 10));
  settle();
  expect_request_reason(first, REASON_NONE, "first new");
  expect_request_reason(first + 1, REASON_IN_FLIGHT, "second new right behind it");

  // The ack and a new in one cycle: the ack goes first
  first = request_count();
  push_ack(make_ack(200, SIDE_BID, ACK_ACCEPTED));
  push_request(new_request(200, SIDE_BID, 100, 5));
  push_request(new_request(200, SIDE_ASK, 100, 10));
  push_request(new_request(200, SIDE_ASK, 101, 10));
  settle();
  expect_request_reason(first, REASON_LIVE, "new taken with the ack that made the bid live");
  expect_request_reason(first + 1, REASON_SELF_CROSS, "ask 100 on the bid just live at 100");
  expect_request_reason(first + 2, REASON_NONE, "ask 101");

  // A fill and a replace in one cycle: the fill goes first
  first = request_count();
  push_fill(make_fill(200, SIDE_BID, 4));
  push_request(replace_request(200, SIDE_BID, 100, 21));
  push_request(replace_request(200, SIDE_BID, 100, 20));
  settle();
  expect_request_reason(first, REASON_LONG, "4 + 6 + 21 above 30");
  expect_request_reason(first + 1, REASON_NONE, "4 + 6 + 20 at 30");
  expect_side(200, SIDE_BID, 1, FLIGHT_REPLACE, 6, 100, 26, 100, "bid replace in flight");

  // Fill then ack, and ack then fill, each a cycle apart
  push_fill(make_fill(200, SIDE_BID, 3));
  push_ack(make_ack(200, SIDE_BID, ACK_ACCEPTED), 1);
  settle();
  push_ack(make_ack(200, SIDE_ASK, ACK_ACCEPTED));
  push_fill(make_fill(200, SIDE_ASK, -10), 1);
  settle();
  expect_side(200, SIDE_BID, 1, FLIGHT_NONE, 20, 100, 20, 0, "bid after fill and ack");
  expect_side(200, SIDE_ASK, 1, FLIGHT_NONE, 0, 101, 0, 0, "ask after ack and fill");
  expect_position(200, -3, "4 + 3 - 10");
  expect_open_notional(2_000, "20 at 100");
  expect_request(replace_request(200, SIDE_BID, 100, 13), REASON_NONE, "-3 + 20 + 13 at 30");
  expect_counter(COUNT_UNMATCHED, 0, "nothing unmatched");
  query(200, "after the back-to-back events");

  // Self-cross against the other side's new of the event just before
  set_limit(201, limit);
  first = request_count();
  push_request(new_request(201, SIDE_ASK, 120, 10));
  push_request(new_request(201, SIDE_BID, 120, 10));
  push_request(new_request(201, SIDE_BID, 119, 10));
  push_request(new_request(201, SIDE_ASK, 119, 10));
  settle();
  expect_request_reason(first, REASON_NONE, "ask 120");
  expect_request_reason(first + 1, REASON_SELF_CROSS, "bid 120 right behind the ask 120");
  expect_request_reason(first + 2, REASON_NONE, "bid 119 right behind it");
  expect_request_reason(first + 3, REASON_IN_FLIGHT, "second ask");
  query(201, "after the back-to-back self-cross");
endtask

// Events of one instrument with 0 to 5 events of other instruments between them, so that each
// reaches the first through a different forwarding distance
task automatic test_risk_state_forwarding();
  limit_t      limit;
  int unsigned instrument;
  int          first;
  directed_setup(210, 6);
  limit = directed_limit();
  limit.long_limit = 32'd30;
  set_limits(210, 6, limit);

  for (int unsigned gap = 0; gap < 6; gap++) begin
    instrument = 210 + gap;

    // New, others, new on the side in flight
    first = request_count();
    push_request(new_request(instrument, SIDE_BID, 100, 10));
    for (int unsigned n = 0; n < gap; n++) push_request(new_request(300 + n, SIDE_BID, 100, 1));
    push_request(new_request(instrument, SIDE_BID, 100, 10));
    settle();
    expect_request_reason(first + int'(gap) + 1, REASON_IN_FLIGHT, $sformatf(
                          "new %0d events behind a new", gap));

    // Ack, others, new on the side just live
    first = request_count();
    push_ack(make_ack(instrument, SIDE_BID, ACK_ACCEPTED));
    for (int unsigned n = 0; n < gap; n++) push_request(new_request(300 + n, SIDE_BID, 100, 1));
    push_request(new_request(instrument, SIDE_BID, 100, 10));
    settle();
    expect_request_reason(first + int'(gap), REASON_LIVE, $sformatf(
                          "new %0d events behind the ack", gap));

    // Fill, others, replaces against the long limit
    first = request_count();
    push_fill(make_fill(instrument, SIDE_BID, 4));
    for (int unsigned n = 0; n < gap; n++) push_request(new_request(300 + n, SIDE_BID, 100, 1));
    push_request(replace_request(instrument, SIDE_BID, 100, 21));
    push_request(replace_request(instrument, SIDE_BID, 100, 20));
    settle();
    expect_request_reason(first + int'(gap), REASON_LONG, $sformatf(
                          "4 + 6 + 21 above 30, %0d events behind the fill", gap));
    expect_request_reason(first + int'(gap) + 1, REASON_NONE, "4 + 6 + 20 at 30");
    expect_side(instrument, SIDE_BID, 1, FLIGHT_REPLACE, 6, 100, 26, 100, $sformatf(
                "instrument %0d", instrument));
    query(instrument, $sformatf("instrument %0d", instrument));
  end
  expect_open_notional(6 * (600 + 2_000), "six bids of 6 with replaces of 20");
endtask

// One output stalled at a time: its stream waits, its inputs close once their credit is used,
// and the other streams go on
task automatic test_risk_state_output_stalls();
  longint fills_before;
  longint acks_before;
  longint requests_before;
  directed_setup(240, 16);

  // Ack port held: rejects wait until the ack credit is gone, fills go on
  u_ack_sink.hold();
  for (int n = 0; n < 40; n++) push_request(new_request(400 + n % 8, SIDE_BID, 100, 1));
  fills_before = beats_checked[STREAM_FILL];
  for (int n = 0; n < 10; n++) push_fill(make_fill(240 + n % 8, SIDE_BID, 1));
  step(150);
  if (req_in_ready) fail("request input open with the ack credit used up by rejects");

  // Use up what the gate may keep for acks
  for (int unsigned n = 0; n < 3; n++) push_ack(make_ack(248 + n, SIDE_BID, ACK_ACCEPTED));
  step(30);
  if (ack_in_ready || u_order_entry.pending() < 2) begin
    fail($sformatf(
         "ack input open with the ack credit used up, %0d acks wait", u_order_entry.pending()));
  end
  if (u_source.pending() < 8) begin
    fail($sformatf(
         "%0d requests wait with the ack port held, expected 8 or more", u_source.pending()));
  end
  if (beats_checked[STREAM_FILL] - fills_before != 10) fail("fills stopped with the ack port held");
  u_ack_sink.set_ready();
  settle();
  expect_counter(reject_counter(REASON_DISABLED), 40, "rejects after the ack port opened");
  note("ack port stall done");

  // Fill port held: fills wait, requests and acks go on
  u_fill_sink.hold();
  for (int n = 0; n < 24; n++) push_fill(make_fill(240 + n % 8, SIDE_ASK, -1));
  step(80);
  if (fill_in_ready) fail("fill input open with the fill FIFO full");
  acks_before = beats_checked[STREAM_ACK];
  requests_before = beats_checked[STREAM_REQUEST];
  for (int unsigned n = 0; n < 8; n++) push_request(new_request(240 + n, SIDE_BID, 100, 1));
  for (int unsigned n = 0; n < 8; n++) push_ack(make_ack(248 + n, SIDE_BID, ACK_ACCEPTED));
  step(60);
  if (beats_checked[STREAM_REQUEST] - requests_before != 8 ||
      beats_checked[STREAM_ACK] - acks_before != 8) begin
    fail("requests or acks stopped with the fill port held");
  end
  u_fill_sink.set_ready();
  settle();
  expect_counter(COUNT_FILLS, 34, "fills after the fill port opened");
  note("fill port stall done");

  // Request port held: requests wait, acks, fills and rejects go on
  u_order_entry.hold();
  for (int unsigned n = 0; n < 16; n++) push_request(new_request(240 + n, SIDE_ASK, 100, 1));
  push_request(new_request(400, SIDE_BID, 100, 1));
  step(60);
  if (req_in_ready || u_source.pending() != 1) begin
    fail($sformatf("request input open with 16 requests held, %0d wait", u_source.pending()));
  end
  acks_before  = beats_checked[STREAM_ACK];
  fills_before = beats_checked[STREAM_FILL];
  for (int unsigned n = 0; n < 8; n++) push_ack(make_ack(240 + n, SIDE_BID, ACK_REJECT_OTHER));
  for (int unsigned n = 0; n < 8; n++) push_fill(make_fill(240 + n, SIDE_ASK, -1));
  step(60);
  if (beats_checked[STREAM_ACK] - acks_before != 8 || beats_checked[STREAM_FILL] - fills_before != 8)
  begin
    fail("acks or fills stopped with the request port held");
  end
  u_order_entry.set_ready();
  settle();
  expect_counter(COUNT_PASSED_NEW, 24, "news");
  note("request port stall done");
endtask

`RISK_TEST("risk_state_table", test_risk_state_table)
`RISK_TEST("risk_state_output_stalls", test_risk_state_output_stalls)
`RISK_TEST("risk_state_forwarding", test_risk_state_forwarding)
`RISK_TEST("risk_state_back_to_back", test_risk_state_back_to_back)
`RISK_TEST("risk_state_ack_matrix", test_risk_state_ack_matrix)
`RISK_TEST("risk_state_fills", test_risk_state_fills)
