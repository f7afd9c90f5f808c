// Risk gate checks tests

// Helpers of the directed tests

// Limit record of the directed tests, with room around the values that they probe
function automatic limit_t directed_limit();
  limit_t limit;
  limit = '0;
  limit.enabled = 1'b1;
  limit.max_quantity = 32'd1000;
  limit.max_notional = 48'd1_000_000_000;
  limit.reference = 32'd100;
  limit.collar = 32'd100;
  limit.long_limit = 32'd1000;
  limit.short_limit = 32'd1000;
  return limit;
endfunction

// Limit record with every bound at its widest
function automatic limit_t widest_limit();
  limit_t limit;
  limit = directed_limit();
  limit.max_quantity = '1;
  limit.max_notional = '1;
  limit.reference = 32'h8000_0000;
  limit.collar = 32'h8000_0000;
  limit.long_limit = '1;
  limit.short_limit = '1;
  return limit;
endfunction

// Open instruments with the directed limits. Order entry answers only what a test pushes.
task automatic directed_setup(input int unsigned first, input int unsigned count);
  model.keep_decisions = 1'b1;
  u_order_entry.auto_answer = 1'b0;
  set_limits(first, count, directed_limit());
  set_credit(64'h0FFF_FFFF_FFFF_FFFF);
  set_bucket(32'h10000, 32'd64, 64'd64 << 16);
  settle();
endtask

// Request decisions that the model has made since reset
function automatic int request_count();
  int total;
  total = 0;
  foreach (model.decisions[n]) begin
    if (model.decisions[n].source == SOURCE_REQUEST) total++;
  end
  return total;
endfunction

// Reason of the request decision with the given index, or -1 if there is none yet
function automatic int request_reason(int index);
  int seen;
  seen = 0;
  foreach (model.decisions[n]) begin
    if (model.decisions[n].source != SOURCE_REQUEST) continue;
    if (seen == index) return int'(model.decisions[n].reason);
    seen++;
  end
  return -1;
endfunction

// Compare the model's reason for one request with the hand-worked reason
function automatic void expect_request_reason(int index, reason_e reason, string what);
  int      seen;
  reason_e given;
  seen = request_reason(index);
  if (seen < 0) begin
    fail($sformatf("%s: the model made no decision", what));
    return;
  end
  given = reason_e'(seen);
  if (given != reason) begin
    fail($sformatf("%s: model gives %s, expected %s", what, given.name(), reason.name()));
  end
endfunction

// Send one request, let the gate settle and check the reason
task automatic expect_request(input req_t request, input reason_e reason, input string what);
  int     index;
  longint handshake;
  index = request_count();
  send_request(request, handshake);
  settle();
  expect_request_reason(index, reason, what);
endtask

// Report one ack or fill from order entry and let the gate settle
task automatic report_ack(input int unsigned instrument, input side_e side,
                          input ack_status_e status);
  push_ack(make_ack(instrument, side, status));
  settle();

  // Drop the answered request from order entry's list of forwarded ones
  foreach (u_order_entry.forwarded[n]) begin
    if (u_order_entry.forwarded[n].slot == {INSTR_W'(instrument), side}) begin
      u_order_entry.forwarded.delete(n);
      u_order_entry.forwarded_cycles.delete(n);
      break;
    end
  end
endtask

task automatic report_fill(input int unsigned instrument, input side_e side,
                           input longint quantity);
  push_fill(make_fill(instrument, side, quantity));
  settle();
endtask

// Check a request, and free its side again with a reject from order entry if it passed
task automatic probe(input req_t request, input reason_e reason, input string what);
  expect_request(request, reason, what);
  if (reason == REASON_NONE && request.kind != REQ_CANCEL) begin
    report_ack(int'(request.instrument), request.side, ACK_REJECT_OTHER);
  end
endtask

// Compare one side of the model's row with hand-worked values. The live price counts only on
// a live side, the flight price only with a new or replace in flight.
function automatic void expect_side(int unsigned instrument, side_e side, bit live, flight_e flight,
                                    longint unsigned live_quantity, longint unsigned live_price,
                                    longint unsigned open_quantity, longint unsigned flight_price,
                                    string what);
  row_model_t  row;
  side_model_t state;
  row   = model.row(instrument);
  state = row.sides[side];
  if (state.live != live || state.flight != flight ||
      longint'(state.live_quantity) != live_quantity ||
      longint'(state.open_quantity) != open_quantity ||
      (live && longint'(state.live_price) != live_price) ||
      (flight inside {FLIGHT_NEW, FLIGHT_REPLACE} &&
       longint'(state.flight_price) != flight_price)) begin
    fail($sformatf(
         "%s: model live %0b flight %s L %0d Lp %0d O %0d Fp %0d, %s%s L %0d Lp %0d O %0d Fp %0d",
         what,
         state.live,
         state.flight.name(),
         state.live_quantity,
         state.live_price,
         state.open_quantity,
         state.flight_price,
         live ? "expected live, flight " : "expected not live, flight ",
         flight.name(),
         live_quantity,
         live_price,
         open_quantity,
         flight_price
         ));
  end
endfunction

function automatic void expect_position(int unsigned instrument, longint position, string what);
  row_model_t row;
  longint     seen;
  row  = model.row(instrument);
  seen = longint'(row.position);
  if (seen != position)
    fail($sformatf("%s: model position %0d, expected %0d", what, seen, position));
endfunction

// Compare the open notional of the model and of the gate with a hand-worked value
task automatic expect_open_notional(input longint unsigned value, input string what);
  logic [31:0] low;
  logic [31:0] high;
  longint unsigned seen;
  if (model.open_notional != wide_t'(value)) begin
    fail($sformatf("%s: model open notional %0d, expected %0d", what, model.open_notional, value));
  end
  read_reg(ADDR_OPEN_NOTIONAL_LO, low);
  read_reg(ADDR_OPEN_NOTIONAL_HI, high);
  seen = {4'd0, high[27:0], low};
  if (seen != value) begin
    fail($sformatf("%s: OPEN_NOTIONAL reads %0d, expected %0d", what, seen, value));
  end
endtask

// Compare one counter of the model and of the gate with a hand-worked value
task automatic expect_counter(input counter_e index, input longint unsigned value,
                              input string what);
  logic [31:0] seen;
  if (longint'(model.counters[index]) != value) begin
    fail($sformatf(
         "%s: model counter %s is %0d, expected %0d",
         what,
         index.name(),
         model.counters[index],
         value
         ));
  end
  read_reg(ADDR_COUNTERS + 12'(4 * int'(index)), seen);
  if (longint'(seen) != value) begin
    fail($sformatf("%s: counter %s reads %0d, expected %0d", what, index.name(), seen, value));
  end
endtask

// Counter of rejects for one reason
function automatic counter_e reject_counter(reason_e reason);
  return counter_e'(int'(COUNT_REJECTS) + int'(reason) - 1);
endfunction

// Quantity: zero and one above the maximum fail, the maximum passes
task automatic test_risk_check_quantity();
  limit_t limit;
  directed_setup(1, 2);
  limit = directed_limit();
  limit.max_quantity = 32'd100;
  set_limit(1, limit);

  // Probe both sides at the maximum and past it
  probe(new_request(1, SIDE_BID, 100, 100), REASON_NONE, "bid of 100 at maximum 100");
  probe(new_request(1, SIDE_BID, 100, 101), REASON_QUANTITY, "bid of 101 at maximum 100");
  probe(new_request(1, SIDE_ASK, 100, 100), REASON_NONE, "ask of 100 at maximum 100");
  probe(new_request(1, SIDE_ASK, 100, 101), REASON_QUANTITY, "ask of 101 at maximum 100");
  probe(replace_request(1, SIDE_BID, 100, 101), REASON_QUANTITY, "replace of 101 at maximum 100");
  note("quantity maximum checked on both sides");

  // Reject zero quantity even with the widest limit
  probe(new_request(1, SIDE_BID, 100, 0), REASON_QUANTITY, "bid of 0");
  probe(new_request(1, SIDE_ASK, 100, 0), REASON_QUANTITY, "ask of 0");
  set_limit(2, widest_limit());
  probe(new_request(2, SIDE_ASK, 1, 0), REASON_QUANTITY, "ask of 0 under the widest limit");
  probe(new_request(2, SIDE_ASK, 1, 64'hFFFF_FFFF), REASON_NONE, "ask of 2^32-1 at maximum 2^32-1");
  expect_counter(reject_counter(REASON_QUANTITY), 6, "quantity rejects");
  query(1, "instrument 1");
endtask

// Price: the collar on each side, zero, a collar wider than the reference and a sum past 32 bits
task automatic test_risk_check_price();
  limit_t limit;
  directed_setup(1, 4);
  limit = directed_limit();
  limit.reference = 32'd1000;
  limit.collar = 32'd50;
  set_limit(1, limit);

  // Bid above reference + collar and ask below reference - collar fail
  probe(new_request(1, SIDE_BID, 1050, 1), REASON_NONE, "bid at reference + collar");
  probe(new_request(1, SIDE_BID, 1051, 1), REASON_PRICE, "bid one above reference + collar");
  probe(new_request(1, SIDE_ASK, 950, 1), REASON_NONE, "ask at reference - collar");
  probe(new_request(1, SIDE_ASK, 949, 1), REASON_PRICE, "ask one below reference - collar");
  probe(new_request(1, SIDE_BID, 1, 1), REASON_NONE, "bid far below the reference");
  probe(new_request(1, SIDE_ASK, 90_000, 1), REASON_NONE, "ask far above the reference");
  probe(new_request(1, SIDE_BID, 0, 1), REASON_PRICE, "bid at price 0");
  probe(new_request(1, SIDE_ASK, 0, 1), REASON_PRICE, "ask at price 0");
  probe(replace_request(1, SIDE_BID, 1051, 1), REASON_PRICE, "replace one above the collar");
  note("collar of 50 around 1000 checked");

  // Let a collar wider than the reference leave asks without a lower bound
  limit.reference = 32'd30;
  limit.collar = 32'd50;
  set_limit(2, limit);
  probe(new_request(2, SIDE_ASK, 1, 1), REASON_NONE, "ask at 1, collar above the reference");
  probe(new_request(2, SIDE_ASK, 0, 1), REASON_PRICE, "ask at 0, collar above the reference");
  probe(new_request(2, SIDE_BID, 80, 1), REASON_NONE, "bid at 80, reference 30 collar 50");
  probe(new_request(2, SIDE_BID, 81, 1), REASON_PRICE, "bid at 81, reference 30 collar 50");

  // Keep the carry of reference + collar
  limit = widest_limit();
  limit.reference = 32'hFFFF_FFF0;
  limit.collar = 32'h100;
  set_limit(3, limit);
  probe(new_request(3, SIDE_BID, 64'hFFFF_FFFF, 1), REASON_NONE,
        "bid at 2^32-1 below a 33-bit bound");
  probe(new_request(3, SIDE_ASK, 64'hFFFF_FEF0, 1), REASON_NONE, "ask at reference - collar");
  probe(new_request(3, SIDE_ASK, 64'hFFFF_FEEF, 1), REASON_PRICE, "ask one below, high reference");

  // Leave no legal bid price with reference and collar 0
  limit = directed_limit();
  limit.reference = 32'd0;
  limit.collar = 32'd0;
  set_limit(4, limit);
  probe(new_request(4, SIDE_BID, 1, 1), REASON_PRICE, "bid at 1 with reference and collar 0");
  probe(new_request(4, SIDE_ASK, 1, 1), REASON_NONE, "ask at 1 with reference and collar 0");
  expect_counter(reject_counter(REASON_PRICE), 9, "price rejects");
endtask

// Notional: the instrument's limit, the 2^48 rule, the high word of the limit
task automatic test_risk_check_notional();
  limit_t limit;
  directed_setup(1, 4);
  limit = directed_limit();
  limit.max_notional = 48'd10_000;
  set_limit(1, limit);

  // Meet the limit exactly, then pass it by one lot or one increment
  probe(new_request(1, SIDE_BID, 100, 100), REASON_NONE, "10,000 at limit 10,000");
  probe(new_request(1, SIDE_BID, 100, 101), REASON_NOTIONAL, "100 x 101 at limit 10,000");
  probe(new_request(1, SIDE_BID, 101, 100), REASON_NOTIONAL, "101 x 100 at limit 10,000");
  probe(new_request(1, SIDE_ASK, 10_000, 1), REASON_NONE, "ask of 10,000 x 1");
  probe(new_request(1, SIDE_ASK, 10_001, 1), REASON_NOTIONAL, "ask of 10,001 x 1");
  note("instrument notional limit checked");

  // Apply the 2^48 rule with the limit at all ones
  set_limit(2, widest_limit());
  probe(new_request(2, SIDE_BID, 16_777_217, 16_777_215), REASON_NONE,
        "2^48-1 at the widest limit");
  probe(new_request(2, SIDE_BID, 16_777_216, 16_777_216), REASON_NOTIONAL, "2^48 exactly");
  probe(new_request(2, SIDE_ASK, 2, 64'h8000_0000), REASON_NONE, "2^32 at the widest limit");
  probe(new_request(2, SIDE_ASK, 64'hFFFF_FFFF, 64'hFFFF_FFFF), REASON_NOTIONAL,
        "product near 2^64");
  probe(new_request(2, SIDE_ASK, 64'hFFFF_FFFF, 65_537), REASON_NOTIONAL, "just above 2^48");
  probe(new_request(2, SIDE_ASK, 64'hFFFF_FFFF, 65_536), REASON_NONE, "just below 2^48");
  note("2^48 rule checked");

  // Reject every order at limit 0
  limit = directed_limit();
  limit.max_notional = '0;
  set_limit(3, limit);
  probe(new_request(3, SIDE_BID, 1, 1), REASON_NOTIONAL, "1 x 1 at limit 0");

  // Use the limit's high word
  limit = widest_limit();
  limit.max_notional = 48'h1_0000_0000;
  set_limit(4, limit);
  probe(new_request(4, SIDE_BID, 65_536, 65_536), REASON_NONE, "2^32 at limit 2^32");
  probe(new_request(4, SIDE_BID, 65_536, 65_537), REASON_NOTIONAL, "2^32 + 2^16 at limit 2^32");
  expect_counter(reject_counter(REASON_NOTIONAL), 8, "notional rejects");
endtask

// Self-cross against the own other side, live and in flight, and with the check disabled
task automatic test_risk_check_self_cross();
  limit_t limit;
  directed_setup(3, 4);
  limit = directed_limit();
  limit.self_cross = 1'b1;
  set_limit(3, limit);
  set_limit(4, limit);
  set_limit(6, limit);

  // Check a bid against an ask new in flight
  expect_request(new_request(3, SIDE_ASK, 120, 10), REASON_NONE, "ask 120");
  expect_request(new_request(3, SIDE_BID, 120, 10), REASON_SELF_CROSS, "bid 120 on ask new 120");
  expect_request(new_request(3, SIDE_BID, 110, 10), REASON_NONE, "bid 110 on ask new 120");
  report_ack(3, SIDE_ASK, ACK_ACCEPTED);
  report_ack(3, SIDE_BID, ACK_ACCEPTED);
  expect_side(3, SIDE_BID, 1, FLIGHT_NONE, 10, 110, 10, 0, "bid live 110");
  expect_side(3, SIDE_ASK, 1, FLIGHT_NONE, 10, 120, 10, 0, "ask live 120");

  // Check against the live prices
  expect_request(replace_request(3, SIDE_BID, 120, 10), REASON_SELF_CROSS, "bid 120 on ask 120");
  expect_request(replace_request(3, SIDE_ASK, 110, 10), REASON_SELF_CROSS, "ask 110 on bid 110");

  // Check against a replace in flight on each side
  expect_request(replace_request(3, SIDE_BID, 115, 10), REASON_NONE, "bid replace to 115");
  expect_request(replace_request(3, SIDE_ASK, 115, 10), REASON_SELF_CROSS,
                 "ask 115 on bid 110 with replace 115 in flight");
  expect_request(replace_request(3, SIDE_ASK, 116, 10), REASON_NONE, "ask replace to 116");
  report_ack(3, SIDE_BID, ACK_ACCEPTED);
  expect_side(3, SIDE_BID, 1, FLIGHT_NONE, 10, 115, 10, 0, "bid live 115");
  expect_request(replace_request(3, SIDE_BID, 116, 10), REASON_SELF_CROSS,
                 "bid 116 on ask 120 with replace 116 in flight");
  expect_request(replace_request(3, SIDE_BID, 114, 10), REASON_NONE, "bid replace to 114");
  note("self-cross against live and replace prices checked");

  // Check an ask against a bid new in flight
  expect_request(new_request(4, SIDE_BID, 100, 10), REASON_NONE, "bid 100");
  expect_request(new_request(4, SIDE_ASK, 100, 10), REASON_SELF_CROSS, "ask 100 on bid new 100");
  expect_request(new_request(4, SIDE_ASK, 101, 10), REASON_NONE, "ask 101 on bid new 100");

  // Count a live side with a cancel in flight, and not a side that the cancel ended
  expect_request(new_request(6, SIDE_ASK, 120, 10), REASON_NONE, "ask 120");
  report_ack(6, SIDE_ASK, ACK_ACCEPTED);
  expect_request(cancel_request(6, SIDE_ASK), REASON_NONE, "cancel of ask 120");
  expect_request(new_request(6, SIDE_BID, 120, 10), REASON_SELF_CROSS,
                 "bid 120 on ask 120 with its cancel in flight");
  report_ack(6, SIDE_ASK, ACK_ACCEPTED);
  expect_request(new_request(6, SIDE_BID, 150, 10), REASON_NONE, "bid 150 after the ask ended");

  // Let crossing orders through with the check off
  expect_request(new_request(5, SIDE_ASK, 100, 10), REASON_NONE, "ask 100, check off");
  expect_request(new_request(5, SIDE_BID, 150, 10), REASON_NONE, "bid 150 on ask 100, check off");
  expect_counter(reject_counter(REASON_SELF_CROSS), 7, "self-cross rejects");
  for (int unsigned n = 3; n <= 6; n++) query(n, $sformatf("instrument %0d", n));
endtask

// Long limit: bids only, with positive, negative and extreme positions
task automatic test_risk_check_long();
  limit_t limit;
  directed_setup(1, 8);
  limit = directed_limit();
  limit.long_limit = 32'd20;
  set_limit(1, limit);
  set_limit(2, limit);

  // Position 5: open buys up to 15 pass
  set_position(1, 5);
  expect_request(new_request(1, SIDE_BID, 100, 16), REASON_LONG, "5 + 16 above 20");
  expect_request(new_request(1, SIDE_BID, 100, 15), REASON_NONE, "5 + 15 at 20");
  report_ack(1, SIDE_BID, ACK_ACCEPTED);
  expect_request(replace_request(1, SIDE_BID, 100, 1), REASON_LONG, "5 + 15 + 1 above 20");
  expect_request(new_request(1, SIDE_ASK, 100, 100), REASON_NONE, "ask of 100, no long check");

  // Position -10: open buys up to 30 pass
  set_position(2, -10);
  expect_request(new_request(2, SIDE_BID, 100, 31), REASON_LONG, "-10 + 31 above 20");
  expect_request(new_request(2, SIDE_BID, 100, 30), REASON_NONE, "-10 + 30 at 20");
  note("long limit 20 checked at positions 5 and -10");

  // Long limit 0 stops every bid unless the position is short
  limit.long_limit = 32'd0;
  set_limit(3, limit);
  set_limit(4, limit);
  expect_request(new_request(3, SIDE_BID, 100, 1), REASON_LONG, "bid of 1 at long limit 0");
  set_position(4, -1);
  expect_request(new_request(4, SIDE_BID, 100, 1), REASON_NONE, "bid of 1 at position -1");

  // Carry the sum past 32 bits
  set_limit(5, widest_limit());
  set_limit(6, widest_limit());
  set_limit(7, widest_limit());
  expect_request(new_request(5, SIDE_BID, 1, 64'hFFFF_FFFF), REASON_NONE, "2^32-1 at limit 2^32-1");
  report_ack(5, SIDE_BID, ACK_ACCEPTED);
  expect_request(replace_request(5, SIDE_BID, 1, 1), REASON_LONG, "2^32-1 + 1 above 2^32-1");
  set_position(6, 64'sd140737488355327);
  expect_request(new_request(6, SIDE_BID, 1, 1), REASON_LONG, "bid of 1 at position 2^47-1");
  set_position(7, -64'sd140737488355328);
  expect_request(new_request(7, SIDE_BID, 1, 64'hFFFF_FFFF), REASON_NONE,
                 "bid of 2^32-1 at position -2^47");
  expect_counter(reject_counter(REASON_LONG), 6, "long rejects");
  query(1, "instrument 1");
  query(7, "instrument 7");
endtask

// Short limit: asks only, with positive, negative and extreme positions
task automatic test_risk_check_short();
  limit_t limit;
  directed_setup(1, 8);
  limit = directed_limit();
  limit.short_limit = 32'd20;
  set_limit(1, limit);
  set_limit(2, limit);

  // Position 5: open sells up to 25 pass
  set_position(1, 5);
  expect_request(new_request(1, SIDE_ASK, 100, 26), REASON_SHORT, "26 - 5 above 20");
  expect_request(new_request(1, SIDE_ASK, 100, 25), REASON_NONE, "25 - 5 at 20");
  report_ack(1, SIDE_ASK, ACK_ACCEPTED);
  expect_request(replace_request(1, SIDE_ASK, 100, 1), REASON_SHORT, "25 + 1 - 5 above 20");
  expect_request(new_request(1, SIDE_BID, 100, 100), REASON_NONE, "bid of 100, no short check");

  // Position -5: open sells up to 15 pass
  set_position(2, -5);
  expect_request(new_request(2, SIDE_ASK, 100, 16), REASON_SHORT, "16 + 5 above 20");
  expect_request(new_request(2, SIDE_ASK, 100, 15), REASON_NONE, "15 + 5 at 20");
  note("short limit 20 checked at positions 5 and -5");

  // Short limit 0 stops every ask unless the position is long
  limit.short_limit = 32'd0;
  set_limit(3, limit);
  set_limit(4, limit);
  expect_request(new_request(3, SIDE_ASK, 100, 1), REASON_SHORT, "ask of 1 at short limit 0");
  set_position(4, 1);
  expect_request(new_request(4, SIDE_ASK, 100, 1), REASON_NONE, "ask of 1 at position 1");

  // Carry the difference past 32 bits
  set_limit(5, widest_limit());
  limit = widest_limit();
  limit.short_limit = 32'd0;
  set_limit(6, limit);
  set_position(5, -64'sd140737488355328);
  expect_request(new_request(5, SIDE_ASK, 1, 1), REASON_SHORT, "ask of 1 at position -2^47");
  set_position(6, 64'sd140737488355327);
  expect_request(new_request(6, SIDE_ASK, 1, 64'hFFFF_FFFF), REASON_NONE,
                 "ask of 2^32-1 at position 2^47-1 and short limit 0");
  expect_counter(reject_counter(REASON_SHORT), 5, "short rejects");
  query(1, "instrument 1");
endtask

// Credit: the global open notional plus the order against the limit, and the release delay
task automatic test_risk_check_credit();
  limit_t limit;
  int     first;
  directed_setup(10, 6);
  set_credit(64'd10_000);

  // Fill the credit exactly, then pass it by one
  expect_request(new_request(10, SIDE_BID, 50, 100), REASON_NONE, "5,000 of 10,000");
  expect_request(new_request(11, SIDE_ASK, 50, 100), REASON_NONE, "10,000 of 10,000");
  expect_request(new_request(12, SIDE_BID, 1, 1), REASON_CREDIT, "10,001 of 10,000");
  expect_open_notional(10_000, "two orders of 5,000");

  // Release 5,000 by a reject from order entry
  report_ack(10, SIDE_BID, ACK_REJECT_OTHER);
  expect_open_notional(5_000, "after the reject");
  expect_request(new_request(12, SIDE_BID, 1, 1), REASON_NONE, "5,001 of 10,000");
  report_ack(12, SIDE_BID, ACK_REJECT_OTHER);
  note("credit limit 10,000 checked");

  // Take an ack and a request in one cycle: the request is issued a cycle after the ack, before
  // the release reaches the credit check, and is rejected. A later one passes.
  expect_request(new_request(10, SIDE_BID, 50, 100), REASON_NONE, "back to 10,000");
  first = request_count();
  push_ack(make_ack(10, SIDE_BID, ACK_REJECT_OTHER));
  push_request(new_request(13, SIDE_BID, 1, 1));
  push_request(new_request(14, SIDE_BID, 1, 1), 12);
  settle();
  expect_request_reason(first, REASON_CREDIT, "request in the cycle of the releasing ack");
  expect_request_reason(first + 1, REASON_NONE, "request 12 cycles after the releasing ack");
  expect_open_notional(5_001, "after the release");

  // Use the high word of the credit limit
  limit = widest_limit();
  limit.reference = 32'd2_000_000;
  limit.collar = 32'd2_000_000;
  set_limit(15, limit);
  set_credit(64'h100_0000_0000 + 64'd5_001);
  expect_request(new_request(15, SIDE_BID, 64'h10_0000, 64'h10_0000), REASON_NONE,
                 "2^40 within 2^40 + 5,001");
  expect_request(new_request(15, SIDE_ASK, 1, 1), REASON_CREDIT, "one more above the limit");
  expect_open_notional(64'h100_0000_0000 + 64'd5_001, "2^40 + 5,001");
  expect_counter(reject_counter(REASON_CREDIT), 3, "credit rejects");
endtask

// Release delay: with the credit used up, a request issued 6 or more cycles after a releasing
// ack passes and one issued sooner fails CREDIT
task automatic test_risk_check_credit_release();
  int     ack_at;
  int     request_at;
  longint distance;
  int     passed;
  directed_setup(10, 3);
  set_credit(64'd10_000);
  expect_request(new_request(11, SIDE_ASK, 50, 100), REASON_NONE, "5,000 of 10,000");
  passed = 0;

  for (int unsigned gap = 0; gap < 9; gap++) begin
    expect_request(new_request(10, SIDE_BID, 50, 100), REASON_NONE, "10,000 of 10,000");

    // Ack that releases 5,000, requests of disabled instruments, then a request of 1
    push_ack(make_ack(10, SIDE_BID, ACK_REJECT_OTHER));
    for (int unsigned n = 0; n < gap; n++) push_request(new_request(300 + n, SIDE_BID, 100, 1));
    push_request(new_request(12, SIDE_BID, 1, 1));
    settle();

    // Find both in issue order and apply the rule to their distance
    ack_at = -1;
    request_at = -1;
    foreach (model.decisions[n]) begin
      if (model.decisions[n].source == SOURCE_ACK) ack_at = n;
      if (model.decisions[n].source == SOURCE_REQUEST) request_at = n;
    end
    distance = model.decisions[request_at].issue - model.decisions[ack_at].issue;
    expect_request_reason(request_count() - 1,
                          distance >= longint'(RELEASE_DELAY) ? REASON_NONE : REASON_CREDIT,
                          $sformatf("request %0d cycles after the release", distance));
    note($sformatf(
         "request issued %0d cycles after the release: %s",
         distance,
         model.decisions[request_at].passed ? "passed" : "CREDIT"
         ));
    if (model.decisions[request_at].passed) begin
      passed++;
      report_ack(12, SIDE_BID, ACK_REJECT_OTHER);
    end
  end
  if (passed == 0 || passed == 9) fail("the gaps did not straddle the release delay");
  expect_open_notional(5_000, "one order of 5,000 left");
endtask

// Rate: tokens, the take of a passed request only, refill and burst
task automatic test_risk_check_rate();
  int first;
  int passed;
  directed_setup(20, 3);
  set_limits(24, 16, directed_limit());

  // Two tokens and no refill
  set_bucket(32'd0, 32'd4, 64'h2_0000);
  expect_request(new_request(20, SIDE_BID, 100, 1), REASON_NONE, "first of two tokens");
  expect_request(new_request(21, SIDE_BID, 100, 1), REASON_NONE, "second of two tokens");
  expect_request(new_request(22, SIDE_BID, 100, 1), REASON_RATE, "no token left");
  set_bucket(32'd0, 32'd4, 64'hFFFF);
  expect_request(new_request(22, SIDE_BID, 100, 1), REASON_RATE, "just below one token");
  set_bucket(32'd0, 32'd4, 64'h1_0000);
  expect_request(new_request(22, SIDE_BID, 100, 1), REASON_NONE, "one token exactly");
  note("token boundary checked");

  // Take no token for a reject or a cancel
  set_bucket(32'd0, 32'd4, 64'h1_0000);
  expect_request(new_request(23, SIDE_BID, 100, 1), REASON_DISABLED, "reject takes no token");
  expect_request(cancel_request(20, SIDE_ASK), REASON_NONE, "cancel takes no token");
  expect_request(new_request(24, SIDE_BID, 100, 1), REASON_NONE, "token still there");
  expect_request(new_request(25, SIDE_BID, 100, 1), REASON_RATE, "token used");
  expect_request(cancel_request(21, SIDE_ASK), REASON_NONE, "cancel without tokens");

  // Refill an eighth of a token a cycle: none at once, one some cycles later
  set_bucket(32'h2000, 32'd1, 64'd0);
  expect_request(new_request(26, SIDE_BID, 100, 1), REASON_RATE, "right after emptying");
  step(20);
  expect_request(new_request(26, SIDE_BID, 100, 1), REASON_NONE, "after 20 cycles of refill");

  // Send eight requests one a cycle with half a token a cycle and a burst of 2
  set_bucket(32'h8000, 32'd2, 64'd0);
  step(20);
  u_source.keep_history = 1'b1;
  u_source.handshake_cycles.delete();
  first = request_count();
  for (int n = 0; n < 8; n++) push_request(new_request(30 + n, SIDE_BID, 100, 1));
  settle();
  u_source.keep_history = 1'b0;
  if (u_source.handshake_cycles.size() != 8) begin
    fail($sformatf("%0d handshakes recorded for a burst of 8", u_source.handshake_cycles.size()));
  end
  for (int n = 1; n < u_source.handshake_cycles.size(); n++) begin
    if (u_source.handshake_cycles[n] != u_source.handshake_cycles[n-1] + 1) begin
      fail($sformatf(
           "request %0d of the burst taken %0d cycles after the one before",
           n,
           u_source.handshake_cycles[n] - u_source.handshake_cycles[n-1]
           ));
    end
  end
  passed = 0;
  for (int n = 0; n < 8; n++) begin
    expect_request_reason(first + n, (n < 3 || n % 2 == 0) ? REASON_NONE : REASON_RATE, $sformatf(
                          "request %0d of the burst", n));
    if (request_reason(first + n) == int'(REASON_NONE)) passed++;
  end
  note($sformatf("burst of 8 at half a token a cycle: %0d passed", passed));
  check_tokens("after the burst");
  expect_counter(reject_counter(REASON_RATE), 7, "rate rejects");

  // Burst 0 stops every request whatever the refill
  set_bucket(32'h1_0000, 32'd0, 64'h1_0000);
  step(10);
  expect_request(new_request(26, SIDE_ASK, 100, 1), REASON_RATE, "burst 0");

  // TOKENS above a burst of 0 holds for the one cycle after the command
  bucket_command_in_stream(ADDR_TOKENS, 32'h3_0000, 1'b0, "TOKENS of 3 with burst 0");

  // A lowered burst takes effect a cycle after the command
  set_bucket(32'h1_0000, 32'd4, 64'h4_0000);
  bucket_command_in_stream(ADDR_BURST, 32'd0, 1'b1, "BURST lowered from 4 to 0");
endtask

// Send a request every cycle with a bucket command among them. The requests issued before the
// command all pass or all fail, and of those after it exactly the first one passes.
task automatic bucket_command_in_stream(input logic [11:0] address, input logic [31:0] data,
                                        input bit pass_before, input string what);
  int               ticket;
  int               start;
  int               command_at;
  logic       [1:0] resp;
  row_model_t       row;
  start = model.decisions.size();
  for (int n = 0; n < 16; n++) push_request(new_request(24 + n, SIDE_ASK, 100, 1));
  step(8);
  ticket = u_axi.write_start(address, data);
  u_axi.write_wait(ticket, resp);
  settle();

  // Find the command among the decisions and check the requests around it
  command_at = -1;
  for (int n = start; n < model.decisions.size(); n++) begin
    if (model.decisions[n].source == SOURCE_COMMAND) command_at = n;
  end
  if (command_at <= start || command_at + 1 >= model.decisions.size()) begin
    fail($sformatf("%s: the command did not land among the requests", what));
    return;
  end
  for (int n = start; n < model.decisions.size(); n++) begin
    if (model.decisions[n].source != SOURCE_REQUEST) continue;
    if (model.decisions[n].passed != (n < command_at ? pass_before : n == command_at + 1)) begin
      fail($sformatf(
           "%s: request %0d decisions after the command %s",
           what,
           n - command_at,
           model.decisions[n].passed ? "passed" : "failed"
           ));
    end
  end
  if (model.decisions[command_at+1].issue != model.decisions[command_at].issue + 1) begin
    fail($sformatf("%s: no request issued in the cycle after the command", what));
  end
  note($sformatf("%s: command issued after %0d requests", what, command_at - start));

  // Free the asks that passed
  for (int n = 0; n < 16; n++) begin
    row = model.row(24 + n);
    if (row.sides[SIDE_ASK].flight != FLIGHT_NONE) report_ack(24 + n, SIDE_ASK, ACK_REJECT_OTHER);
  end
endtask

// Reason order: one bid replace that fails every check, fixed one check at a time
task automatic test_risk_check_reason_priority();
  limit_t limit;
  req_t   request;
  directed_setup(20, 1);
  limit = directed_limit();
  limit.self_cross = 1'b1;
  limit.max_quantity = 32'd100;
  limit.max_notional = 48'd10_000;
  limit.reference = 32'd100;
  limit.collar = 32'd50;
  limit.long_limit = 32'd50;
  set_limit(20, limit);
  set_bucket(32'd0, 32'd16, 64'h3_0000);

  // Ask live at 120 and bid live at 110, then a bid replace in flight
  expect_request(new_request(20, SIDE_ASK, 120, 10), REASON_NONE, "ask 10 at 120");
  report_ack(20, SIDE_ASK, ACK_ACCEPTED);
  expect_request(new_request(20, SIDE_BID, 110, 10), REASON_NONE, "bid 10 at 110");
  report_ack(20, SIDE_BID, ACK_ACCEPTED);
  expect_request(replace_request(20, SIDE_BID, 111, 10), REASON_NONE, "bid replace 10 at 111");
  expect_open_notional(3_410, "two live orders and a replace");

  // Malformed, then in flight, then live
  request = replace_request(20, SIDE_BID, 111, 10);
  request.slot = request.slot + 2;
  expect_request(request, REASON_MALFORMED, "replace with the slot of instrument 21");
  expect_request(new_request(20, SIDE_BID, 100, 10), REASON_IN_FLIGHT,
                 "new with a replace in flight");
  report_ack(20, SIDE_BID, ACK_REJECT_OTHER);
  expect_open_notional(2_300, "replace rejected");
  set_kill(1'b1);
  expect_request(new_request(20, SIDE_BID, 100, 10), REASON_LIVE, "new on a live bid under kill");

  // Kill, then disabled, then quantity
  limit.enabled = 1'b0;
  set_limit(20, limit);
  request = replace_request(20, SIDE_BID, 200, 200);
  expect_request(request, REASON_KILL, "replace failing every check from KILL on");
  set_kill(1'b0);
  expect_request(request, REASON_DISABLED, "replace failing every check from DISABLED on");
  limit.enabled = 1'b1;
  set_limit(20, limit);
  expect_request(request, REASON_QUANTITY, "200 lots at maximum 100");

  // Price, notional, self-cross, long
  request.quantity = 100;
  expect_request(request, REASON_PRICE, "200 above 100 + 50");
  request.price = 150;
  expect_request(request, REASON_NOTIONAL, "15,000 above 10,000");
  limit.max_notional = 48'd15_000;
  set_limit(20, limit);
  expect_request(request, REASON_SELF_CROSS, "bid 150 on ask 120");
  request.price = 119;
  expect_request(request, REASON_LONG, "0 + 10 + 100 above 50");

  // Credit, rate, then a pass
  limit.long_limit = 32'd110;
  set_limit(20, limit);
  set_credit(64'd14_199);
  expect_request(request, REASON_CREDIT, "2,300 + 11,900 above 14,199");
  set_credit(64'd14_200);
  expect_request(request, REASON_RATE, "no token");
  write_ok(ADDR_TOKENS, 32'h1_0000);
  expect_request(request, REASON_NONE, "every check met");
  expect_open_notional(14_200, "credit used up exactly");

  // Ask side: self-cross, short, credit, rate
  limit.short_limit = 32'd30;
  set_limit(20, limit);
  request = replace_request(20, SIDE_ASK, 119, 50);
  expect_request(request, REASON_SELF_CROSS, "ask 119 on the bid replace at 119");
  request.price = 120;
  expect_request(request, REASON_SHORT, "10 + 50 - 0 above 30");
  request.quantity = 20;
  expect_request(request, REASON_CREDIT, "14,200 + 2,400 above 14,200");
  set_credit(64'd16_600);
  expect_request(request, REASON_RATE, "no token for the ask");
  write_ok(ADDR_TOKENS, 32'h1_0000);
  expect_request(request, REASON_NONE, "ask meets every check");
  expect_open_notional(16_600, "credit used up again");
  query(20, "instrument 20");
  note("every reason reported in priority order");
endtask

// Cancels pass every check but MALFORMED and IN_FLIGHT, and take no token
task automatic test_risk_check_cancels();
  req_t request;
  directed_setup(42, 3);

  // Order live on instrument 44 before everything is shut
  expect_request(new_request(44, SIDE_BID, 100, 10), REASON_NONE, "bid 10 at 100");
  report_ack(44, SIDE_BID, ACK_ACCEPTED);

  // Shut everything: kill, no credit, no tokens, instrument 40 never enabled
  set_kill(1'b1);
  set_credit(64'd0);
  set_bucket(32'd0, 32'd0, 64'd0);
  expect_request(cancel_request(40, SIDE_BID), REASON_NONE, "cancel on a disabled instrument");
  expect_request(cancel_request(40, SIDE_BID), REASON_IN_FLIGHT, "second cancel in flight");
  report_ack(40, SIDE_BID, ACK_REJECT_UNKNOWN);
  expect_side(40, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "cancel refused as unknown");
  request = cancel_request(41, SIDE_ASK);
  request.price = 32'hFFFF_FFFF;
  request.quantity = 32'hFFFF_FFFF;
  expect_request(request, REASON_NONE, "cancel with price and quantity at all ones");
  expect_request(cancel_request(44, SIDE_BID), REASON_NONE, "cancel of a live bid under kill");
  expect_request(cancel_request(44, SIDE_ASK), REASON_NONE, "cancel of a side never used");
  request = cancel_request(42, SIDE_ASK);
  request.slot = request.slot ^ 11'd1;
  expect_request(request, REASON_MALFORMED, "cancel with the side flipped in the slot");
  report_ack(44, SIDE_BID, ACK_ACCEPTED);
  expect_side(44, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "bid cancelled");
  expect_open_notional(0, "after the cancel");
  note("cancels forwarded under kill, no credit and no tokens");

  // Keep the one token through a cancel
  set_kill(1'b0);
  set_credit(64'h0FFF_FFFF_FFFF_FFFF);
  set_bucket(32'd0, 32'd4, 64'h1_0000);
  expect_request(cancel_request(42, SIDE_BID), REASON_NONE, "cancel with one token");
  expect_request(new_request(42, SIDE_ASK, 100, 1), REASON_NONE, "new takes the token");
  expect_request(new_request(43, SIDE_BID, 100, 1), REASON_RATE, "token gone");
  expect_counter(COUNT_PASSED_CANCEL, 5, "cancels passed");
  query(44, "instrument 44");
endtask

// Malformed requests, acks and fills
task automatic test_risk_check_malformed();
  req_t        request;
  ack_t        ack;
  fill_t       fill;
  int unsigned base;
  int unsigned other;
  int unsigned past;
  base  = 50 % CFG.instruments;
  other = base + 1;
  directed_setup(base, 4);

  // Kind 0 and slot mismatches on a free side
  expect_request(make_request(REQ_NONE, base, SIDE_BID, 100, 10), REASON_MALFORMED, "kind 0");
  request = new_request(base, SIDE_BID, 100, 10);
  request.slot = request.slot + 2;
  expect_request(request, REASON_MALFORMED, "slot of the next instrument");
  request = new_request(base, SIDE_BID, 100, 10);
  request.slot = request.slot ^ 11'd1;
  expect_request(request, REASON_MALFORMED, "slot of the other side");
  request = cancel_request(base, SIDE_ASK);
  request.side = SIDE_BID;
  expect_request(request, REASON_MALFORMED, "cancel with the side bit flipped");

  // MALFORMED ahead of IN_FLIGHT
  expect_request(new_request(base, SIDE_BID, 100, 10), REASON_NONE, "bid 10 at 100");
  expect_request(make_request(REQ_NONE, base, SIDE_BID, 100, 10), REASON_MALFORMED,
                 "kind 0 on a side in flight");
  request = replace_request(base, SIDE_BID, 100, 10);
  request.slot = request.slot + 2;
  expect_request(request, REASON_MALFORMED, "replace with a stray slot, side in flight");
  expect_side(other, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "next instrument untouched");
  note("malformed requests rejected");

  // Malformed acks pass unchanged and change nothing
  ack = make_ack(base, SIDE_BID, ACK_ACCEPTED);
  ack.slot = ack.slot + 2;
  push_ack(ack);
  ack = make_ack(base, SIDE_BID, ACK_ACCEPTED);
  ack.side = SIDE_ASK;
  push_ack(ack);
  settle();
  expect_side(base, SIDE_BID, 0, FLIGHT_NEW, 0, 0, 10, 100, "bid still in flight");
  expect_side(other, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "next instrument still untouched");
  expect_side(base, SIDE_ASK, 0, FLIGHT_NONE, 0, 0, 0, 0, "ask untouched");
  expect_counter(COUNT_ACK_MALFORMED, 2, "malformed acks");
  expect_counter(COUNT_ACK_IDLE, 0, "idle acks");

  // Reserved bits pass as they are
  ack = make_ack(base, SIDE_BID, ACK_ACCEPTED);
  ack.reserved = 32'hDEAD_BEEF;
  push_ack(ack);
  fill = make_fill(base, SIDE_BID, 3);
  fill.reserved = 21'h1A_BCDE;
  push_fill(fill);
  settle();
  expect_side(base, SIDE_BID, 1, FLIGHT_NONE, 7, 100, 7, 0, "bid live, 3 filled");
  expect_position(base, 3, "after the fill");
  expect_counter(COUNT_ACKS, 3, "acks");
  expect_counter(COUNT_FILLS, 1, "fills");

  // An instrument past the configured count exists only below 1,024 instruments
  if (CFG.instruments < 1024) begin
    malformed_range(base);
    past = 3;
  end else begin
    note("no instrument number lies past 1,024 instruments: range cases need a smaller build");
`ifdef TMQ_RISK_SMALL
    fail("built for the small configuration but at 1,024 instruments: range cases not run");
`endif
    past = 0;
  end
  expect_counter(reject_counter(REASON_MALFORMED), 64'(6 + past), "malformed rejects");
  query(base, "base instrument");
endtask

// Requests, acks and fills naming the first instrument past the count, the last 10-bit number
// and the base instrument plus 64, which differs from it only in a high bit. Each request is
// rejected MALFORMED, and each ack and fill passes unchanged and leaves the base instrument's
// live bid of 7 at 100 and its position of 3 as they were.
task automatic malformed_range(input int unsigned base);
  int unsigned beyond[3];
  beyond = '{CFG.instruments, 1023, base + 64};

  // Reject a new, a replace and a cancel
  expect_request(new_request(beyond[0], SIDE_BID, 100, 10), REASON_MALFORMED, $sformatf(
                 "new on instrument %0d", beyond[0]));
  expect_request(replace_request(beyond[1], SIDE_ASK, 100, 10), REASON_MALFORMED, $sformatf(
                 "replace on instrument %0d", beyond[1]));
  expect_request(cancel_request(beyond[2], SIDE_BID), REASON_MALFORMED, $sformatf(
                 "cancel on instrument %0d", beyond[2]));

  // Pass an ack and a fill of each, with their slots consistent
  foreach (beyond[b]) begin
    push_ack(make_ack(beyond[b], SIDE_BID, ACK_ACCEPTED));
    push_fill(make_fill(beyond[b], SIDE_BID, 5));
  end
  settle();
  note($sformatf("instruments %0d, %0d and %0d rejected and passed", beyond[0], beyond[1], beyond[2]
       ));

  // Count them as malformed and change no state
  expect_counter(COUNT_ACKS, 6, "acks with the range cases");
  expect_counter(COUNT_ACK_MALFORMED, 5, "malformed acks with the range cases");
  expect_counter(COUNT_ACK_IDLE, 0, "idle acks with the range cases");
  expect_counter(COUNT_FILLS, 4, "fills with the range cases");
  expect_counter(COUNT_FILL_MALFORMED, 3, "malformed fills");
  expect_counter(COUNT_UNMATCHED, 0, "unmatched fill quantity");
  expect_side(base, SIDE_BID, 1, FLIGHT_NONE, 7, 100, 7, 0, "bid after the range cases");
  expect_position(base, 3, "position after the range cases");
endtask

`RISK_TEST("risk_check_quantity", test_risk_check_quantity)
`RISK_TEST("risk_check_price", test_risk_check_price)
`RISK_TEST("risk_check_notional", test_risk_check_notional)
`RISK_TEST("risk_check_self_cross", test_risk_check_self_cross)
`RISK_TEST("risk_check_long", test_risk_check_long)
`RISK_TEST("risk_check_short", test_risk_check_short)
`RISK_TEST("risk_check_credit", test_risk_check_credit)
`RISK_TEST("risk_check_credit_release", test_risk_check_credit_release)
`RISK_TEST("risk_check_rate", test_risk_check_rate)
`RISK_TEST("risk_check_reason_priority", test_risk_check_reason_priority)
`RISK_TEST("risk_check_cancels", test_risk_check_cancels)
`RISK_TEST("risk_check_malformed", test_risk_check_malformed)
