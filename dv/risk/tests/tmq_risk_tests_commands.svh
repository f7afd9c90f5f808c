// Risk gate command and register tests

// Requests of one instrument before, during and after its limit write: each must see either
// the old record or the new one, those taken after the write response the new one
task automatic limit_write_in_traffic(input int unsigned instrument, input bit enable);
  limit_t        limit;
  int            first;
  int            ticket;
  int            switches;
  logic    [1:0] resp;
  longint        write_cycle;
  longint        response_cycle;
  reason_e       old_reason;
  reason_e       new_reason;
  int            reason;
  int            start;
  bit            command_seen;
  old_reason = enable ? REASON_DISABLED : REASON_PRICE;
  new_reason = enable ? REASON_PRICE : REASON_DISABLED;
  limit = directed_limit();
  limit.enabled = !enable;
  set_limit(instrument, limit);
  limit.enabled = enable;
  stage_limit(limit);

  // Price 0 fails PRICE when enabled and DISABLED otherwise, and never changes the side
  u_source.keep_history = 1'b1;
  u_source.handshake_cycles.delete();
  first = request_count();
  start = model.decisions.size();
  for (int n = 0; n < 60; n++) push_request(new_request(instrument, side_e'(n % 2), 0, 1));
  step(30);
  ticket = u_axi.write_start(ADDR_LIMIT_WRITE, 32'(instrument));
  u_axi.write_wait(ticket, resp);
  write_cycle = u_axi.write_cycle_of[ticket];
  response_cycle = u_axi.response_cycle_of[ticket];
  settle();
  u_source.keep_history = 1'b0;

  // Check each request by its handshake against the write and its response
  switches = 0;
  for (int n = 0; n < u_source.handshake_cycles.size(); n++) begin
    reason = request_reason(first + n);
    if (u_source.handshake_cycles[n] <= write_cycle) begin
      expect_request_reason(first + n, old_reason, $sformatf("request %0d before the write", n));
    end else if (u_source.handshake_cycles[n] > response_cycle) begin
      expect_request_reason(first + n, new_reason, $sformatf("request %0d after the response", n));
    end
    if (n > 0 && reason != request_reason(first + n - 1)) switches++;
  end
  if (switches != 1) fail($sformatf("the outcome changed %0d times, expected once", switches));

  // In issue order, the command splits the old record from the new one exactly
  command_seen = 1'b0;
  for (int n = start; n < model.decisions.size(); n++) begin
    if (model.decisions[n].source == SOURCE_COMMAND) command_seen = 1'b1;
    if (model.decisions[n].source == SOURCE_REQUEST &&
        model.decisions[n].reason != (command_seen ? new_reason : old_reason)) begin
      fail($sformatf(
           "request issued in cycle %0d %s the limit write: %s",
           model.decisions[n].issue,
           command_seen ? "after" : "before",
           model.decisions[n].reason.name()
           ));
    end
  end
  if (!command_seen) fail("limit write not seen among the requests");
  note($sformatf(
       "limit write handshaked in cycle %0d, answered in %0d, %0d requests around it",
       write_cycle,
       response_cycle,
       u_source.handshake_cycles.size()
       ));
endtask

task automatic test_risk_cmd_limit_meets_request();
  directed_setup(90, 2);
  limit_write_in_traffic(90, 1'b1);
  limit_write_in_traffic(91, 1'b0);
  query(90, "instrument 90");
endtask

// Position loads with orders live: the next bid sees the loaded position
task automatic test_risk_cmd_position_with_orders();
  limit_t limit;
  directed_setup(92, 1);
  limit = directed_limit();
  limit.long_limit = 32'd30;
  set_limit(92, limit);
  expect_request(new_request(92, SIDE_BID, 100, 10), REASON_NONE, "bid 10 at 100");
  report_ack(92, SIDE_BID, ACK_ACCEPTED);

  // Load 15: a replace of 5 meets the limit
  set_position(92, 15);
  query(92, "position 15");
  expect_position(92, 15, "loaded");
  expect_request(replace_request(92, SIDE_BID, 100, 5), REASON_NONE, "15 + 10 + 5 at 30");
  report_ack(92, SIDE_BID, ACK_REJECT_OTHER);

  // Fill 2, then load 18 over the 17 that the fill made
  report_fill(92, SIDE_BID, 2);
  expect_position(92, 17, "loaded 15 and bought 2");
  set_position(92, 18);
  expect_request(replace_request(92, SIDE_BID, 100, 5), REASON_LONG, "18 + 8 + 5 above 30");
  expect_side(92, SIDE_BID, 1, FLIGHT_NONE, 8, 100, 8, 0, "bid of 8 live");

  // Negative load read back through both words
  set_position(92, -16);
  query(92, "position -16");
  expect_position(92, -16, "loaded negative");
  set_position(92, -64'sd140737488355328);
  query(92, "position -2^47");
endtask

// Instrument reset with a live order and a new in flight, one write per side
task automatic test_risk_cmd_instrument_reset();
  directed_setup(93, 1);
  u_order_entry.check_single_flight = 1'b0;
  expect_request(new_request(93, SIDE_BID, 100, 10), REASON_NONE, "bid 10 at 100");
  report_ack(93, SIDE_BID, ACK_ACCEPTED);
  expect_request(new_request(93, SIDE_ASK, 110, 5), REASON_NONE, "ask 5 at 110");
  set_position(93, 7);
  expect_open_notional(1_550, "bid live and ask in flight");

  // Reset the bid, then the ask
  reset_side(93, SIDE_BID);
  settle();
  expect_side(93, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "bid reset");
  expect_side(93, SIDE_ASK, 0, FLIGHT_NEW, 0, 0, 5, 110, "ask untouched");
  expect_open_notional(550, "bid released");
  reset_side(93, SIDE_ASK);
  settle();
  expect_side(93, SIDE_ASK, 0, FLIGHT_NONE, 0, 0, 0, 0, "ask reset");
  expect_position(93, 7, "position kept");
  expect_open_notional(0, "both released");
  query(93, "after the reset");

  // The ack of the forgotten ask finds nothing in flight; both sides take news again
  report_ack(93, SIDE_ASK, ACK_ACCEPTED);
  expect_counter(COUNT_ACK_IDLE, 1, "ack of the reset ask");
  expect_side(93, SIDE_ASK, 0, FLIGHT_NONE, 0, 0, 0, 0, "ask still reset");
  expect_request(new_request(93, SIDE_BID, 100, 10), REASON_NONE, "new bid after the reset");
  expect_request(new_request(93, SIDE_ASK, 110, 5), REASON_NONE, "new ask after the reset");
  query(93, "news after the reset");
endtask

// Query read-back: the register, STATUS bit, and the open quantity past 32 bits
task automatic test_risk_cmd_query();
  logic [31:0] value;
  directed_setup(1020, 4);
  set_limit(1023, widest_limit());
  set_position(1023, -64'sd4294967296);

  // Open quantity of 2^33 - 2 on the bid at position -2^32
  expect_request(new_request(1023, SIDE_BID, 1, 64'hFFFF_FFFF), REASON_NONE, "bid of 2^32-1");
  report_ack(1023, SIDE_BID, ACK_ACCEPTED);
  expect_request(replace_request(1023, SIDE_BID, 2, 64'hFFFF_FFFF), REASON_NONE,
                 "-2^32 + 2 (2^32-1) within 2^32-1");
  expect_side(1023, SIDE_BID, 1, FLIGHT_REPLACE, 64'hFFFF_FFFF, 1, 64'h1_FFFF_FFFE, 2,
              "open quantity past 32 bits");
  query(1023, "instrument 1023");
  read_reg(ADDR_QUERY_SIDE + 12'(4 * QUERY_OPEN_QTY_HI), value);
  if (value != 32'd1) fail($sformatf("bid OPEN_QTY_HI reads %0d, expected 1", value));
  read_reg(ADDR_QUERY_SIDE + 12'(4 * QUERY_FLAGS), value);
  if (value != 32'h21) fail($sformatf("bid FLAGS reads 0x%0h, expected 0x21", value));
  read_reg(ADDR_QUERY, value);
  if (value[9:0] != 10'd1023) fail($sformatf("QUERY reads %0d, expected 1023", value));
  expect_open_notional(64'hFFFF_FFFF + 2 * 64'hFFFF_FFFF, "2^32-1 at 1 and at 2");

  // Query of an untouched instrument reads zero, and STATUS shows the query done
  query(1020, "instrument 1020");
  read_reg(ADDR_QUERY_SIDE + 12'(4 * QUERY_LIVE_QTY), value);
  if (value != 0) fail($sformatf("LIVE_QTY of an unused instrument reads %0d", value));
  read_reg(ADDR_STATUS, value);
  if (!value[STATUS_QUERY_DONE]) fail("STATUS.QUERY_DONE low after a query");
  report_ack(1023, SIDE_BID, ACK_ACCEPTED);
  query(1023, "after the replace");

  // Query an instrument while its own events stream through the gate
  for (int n = 0; n < 40; n++) push_fill(make_fill(1021, side_e'(n % 2), n % 2 == 0 ? 1 : -2));
  step(20);
  query(1021, "instrument 1021 in traffic");
  settle();
  query(1021, "instrument 1021 after traffic");
  expect_position(1021, -20, "twenty buys of 1 and sales of 2");
endtask

// Counters through traffic, then cleared
task automatic test_risk_cmd_counters();
  directed_setup(94, 4);

  // Passes of each kind, a reject of several reasons, acks and fills
  expect_request(new_request(94, SIDE_BID, 100, 10), REASON_NONE, "new");
  report_ack(94, SIDE_BID, ACK_ACCEPTED);
  expect_request(replace_request(94, SIDE_BID, 101, 10), REASON_NONE, "replace");
  report_ack(94, SIDE_BID, ACK_ACCEPTED);
  report_fill(94, SIDE_BID, 3);
  expect_request(cancel_request(94, SIDE_BID), REASON_NONE, "cancel");
  report_ack(94, SIDE_BID, ACK_ACCEPTED);
  expect_request(new_request(95, SIDE_BID, 100, 0), REASON_QUANTITY, "quantity 0");
  expect_request(new_request(96, SIDE_BID, 0, 1), REASON_PRICE, "price 0");
  expect_request(new_request(99, SIDE_BID, 100, 1), REASON_DISABLED, "disabled");
  report_ack(97, SIDE_ASK, ACK_ACCEPTED);
  report_fill(97, SIDE_ASK, -9);
  expect_counter(COUNT_PASSED_NEW, 1, "news");
  expect_counter(COUNT_PASSED_REPLACE, 1, "replaces");
  expect_counter(COUNT_PASSED_CANCEL, 1, "cancels");
  expect_counter(COUNT_ACKS, 4, "acks");
  expect_counter(COUNT_FILLS, 2, "fills");
  expect_counter(reject_counter(REASON_QUANTITY), 1, "quantity rejects");
  expect_counter(reject_counter(REASON_PRICE), 1, "price rejects");
  expect_counter(reject_counter(REASON_DISABLED), 1, "disabled rejects");
  expect_counter(COUNT_ACK_IDLE, 1, "idle acks");
  expect_counter(COUNT_UNMATCHED, 9, "unmatched");
  check_registers("before the clear");

  // Clear, then count again from zero
  clear_counters();
  for (int i = 0; i < int'(COUNTERS); i++) expect_counter(counter_e'(i), 0, "after the clear");
  expect_request(new_request(95, SIDE_BID, 100, 0), REASON_QUANTITY, "quantity 0 again");
  expect_counter(reject_counter(REASON_QUANTITY), 1, "quantity rejects after the clear");
  expect_counter(COUNT_PASSED_NEW, 0, "news after the clear");

  // Clear in the middle of a stream of rejects: fewer counted than sent, as the model says
  for (int n = 0; n < 60; n++) push_request(new_request(95 + n % 2, SIDE_BID, 100, 0));
  step(40);
  clear_counters();
  settle();
  check_registers("after a clear in traffic");
  if (model.counters[reject_counter(REASON_QUANTITY)] >= 60) begin
    fail("the clear in traffic cleared nothing");
  end
  note($sformatf(
       "%0d of 60 rejects counted after the clear in traffic",
       model.counters[reject_counter(
           REASON_QUANTITY
       )]
       ));
endtask

// Commands refused: any command during the initialization sweep, an instrument out of range
task automatic test_risk_cmd_slverr();
  logic [11:0] addresses      [8];
  int          tickets        [8];
  int          stage_ticket;
  int          control_ticket;
  logic [ 1:0] resp;
  logic [31:0] value;
  addresses = '{
      ADDR_LIMIT_WRITE,
      ADDR_POSITION_LOAD,
      ADDR_RESET,
      ADDR_QUERY,
      ADDR_CREDIT_LO,
      ADDR_REFILL,
      ADDR_BURST,
      ADDR_TOKENS
  };

  // Queue every command while the gate is in reset, so that each lands in the sweep
  fork
    reset_gate();
    begin
      @(negedge rst_ni);
      step(2);
      foreach (addresses[n]) tickets[n] = u_axi.write_start(addresses[n], 32'd5);
      stage_ticket   = u_axi.write_start(ADDR_LIMIT_MAX_QUANTITY, 32'd1234);
      control_ticket = u_axi.write_start(ADDR_CONTROL, 32'd1);
    end
  join
  model.keep_decisions = 1'b1;
  u_order_entry.auto_answer = 1'b0;
  foreach (addresses[n]) begin
    u_axi.write_wait(tickets[n], resp);
    if (resp != RESP_SLVERR) begin
      fail($sformatf(
           "command to 0x%03h in cycle %0d of the sweep answered %0d",
           addresses[n],
           u_axi.write_cycle_of[tickets[n]],
           resp
           ));
    end
    if (u_axi.write_cycle_of[tickets[n]] >= ready_cycle) fail("command not taken in the sweep");
  end
  u_axi.write_wait(stage_ticket, resp);
  if (resp != RESP_OKAY) fail($sformatf("staging write in the sweep answered %0d", resp));
  read_reg(ADDR_LIMIT_MAX_QUANTITY, value);
  if (value != 32'd1234) fail($sformatf("LIMIT_MAX_QUANTITY reads %0d, expected 1234", value));
  u_axi.write_wait(control_ticket, resp);
  if (resp != RESP_OKAY) fail($sformatf("kill write in the sweep answered %0d", resp));
  read_reg(ADDR_STATUS, value);
  if (!value[STATUS_KILL]) fail("kill written in the sweep not seen");
  set_kill(1'b0);
  expect_side(5, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "nothing reset");

  // Refused commands leave every read as it was
  foreach (addresses[n]) begin
    read_reg(addresses[n], value);
    if (value != 0)
      fail($sformatf("0x%03h reads 0x%08h after a refused command", addresses[n], value));
  end
  read_reg(ADDR_STATUS, value);
  if (value[STATUS_QUERY_DONE]) fail("STATUS.QUERY_DONE set by a refused query");
  note("eight commands in the sweep refused");

  // The same commands after the sweep are taken. The write-only ones read 0, and TOKENS has
  // grown by the refill of 5 a cycle since it was set.
  foreach (addresses[n]) begin
    write_reg(addresses[n], 32'd5, resp);
    if (resp != RESP_OKAY) fail($sformatf("command to 0x%03h answered %0d", addresses[n], resp));
  end
  step(8);
  foreach (addresses[n]) begin
    read_reg(addresses[n], value);
    if (addresses[n] inside {ADDR_LIMIT_WRITE, ADDR_POSITION_LOAD, ADDR_RESET} ? value != 0 :
        addresses[n] == ADDR_TOKENS ? value < 5 : value != 5) begin
      fail($sformatf("0x%03h reads 0x%08h after a write of 5", addresses[n], value));
    end
  end
  if (CFG.instruments < 1024) begin
    slverr_range();
  end else begin
    note("no instrument number lies past 1,024 instruments: range cases need a smaller build");
`ifdef TMQ_RISK_SMALL
    fail("built for the small configuration but at 1,024 instruments: range cases not run");
`endif
  end
  settle();
endtask

// Commands naming an instrument past the count, at the small build. Instrument 64 + 5 differs
// from instrument 5 only in a high bit, so a command taken on a truncated number would show on
// instrument 5, which holds a disabled limit record, position 0 and the last accepted query.
task automatic slverr_range();
  logic        [11:0] named [4];
  int unsigned        beyond[3];
  logic        [ 1:0] resp;
  logic        [31:0] value;
  named  = '{ADDR_LIMIT_WRITE, ADDR_POSITION_LOAD, ADDR_RESET, ADDR_QUERY};
  beyond = '{CFG.instruments, 1023, 64 + 5};

  // Stage values that a mistaken command would carry
  write_ok(ADDR_LIMIT_FLAGS, 32'd1);
  write_ok(ADDR_POSITION_LO, 32'd777);

  // Refuse every command naming an instrument past the count, on both sides for RESET
  foreach (beyond[b]) begin
    foreach (named[n]) begin
      write_reg(named[n], 32'(beyond[b]), resp);
      if (resp != RESP_SLVERR) begin
        fail($sformatf(
             "command to 0x%03h naming instrument %0d answered %0d", named[n], beyond[b], resp));
      end
    end
    write_reg(ADDR_RESET, 32'(beyond[b]) | (32'(SIDE_ASK) << 16), resp);
    if (resp != RESP_SLVERR) begin
      fail($sformatf("ask reset naming instrument %0d answered %0d", beyond[b], resp));
    end
  end
  settle();
  note($sformatf(
       "commands naming instruments %0d, %0d and %0d refused", beyond[0], beyond[1], beyond[2]));

  // The refused queries left QUERY and STATUS.QUERY_DONE as the accepted query of 5 set them
  read_reg(ADDR_QUERY, value);
  if (value != 32'd5) fail($sformatf("QUERY reads %0d after refused queries, expected 5", value));
  read_reg(ADDR_STATUS, value);
  if (!value[STATUS_QUERY_DONE]) fail("STATUS.QUERY_DONE cleared by a refused query");

  // Instrument 5 is still disabled at position 0
  expect_position(5, 0, "instrument 5 after the refused position loads");
  expect_request(new_request(5, SIDE_BID, 100, 10), REASON_DISABLED,
                 "instrument 5 after the refused limit writes");
  query(5, "instrument 5 after the refused commands");
endtask

// Register read-back: widths, read-only and unmapped addresses
task automatic test_risk_cmd_registers();
  logic [11:0] address;
  logic [31:0] value;
  logic [31:0] written[12];
  logic [11:0] staged[12];
  logic [31:0] masks[12];
  logic [1:0] resp;
  model.keep_decisions = 1'b1;
  staged = '{
      ADDR_LIMIT_FLAGS,
      ADDR_LIMIT_MAX_QUANTITY,
      ADDR_LIMIT_MAX_NOTIONAL_LO,
      ADDR_LIMIT_MAX_NOTIONAL_HI,
      ADDR_LIMIT_REFERENCE,
      ADDR_LIMIT_COLLAR,
      ADDR_LIMIT_LONG,
      ADDR_LIMIT_SHORT,
      ADDR_POSITION_LO,
      ADDR_POSITION_HI,
      ADDR_CREDIT_HI,
      ADDR_BURST
  };
  masks = '{
      32'h3,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF,
      32'h0FFF_FFFF,
      32'hFFFF
  };

  // Write all ones, then a pattern, and read back within each field's width
  foreach (staged[n]) begin
    write_ok(staged[n], 32'hFFFF_FFFF);
    read_reg(staged[n], value);
    if (value != masks[n]) begin
      fail($sformatf(
           "0x%03h reads 0x%08h after all ones, expected 0x%08h", staged[n], value, masks[n]));
    end
    written[n] = 32'hA5C3_5A3C ^ 32'(n);
    write_ok(staged[n], written[n]);
    check_reg(staged[n], $sformatf("0x%03h", staged[n]));
    read_reg(staged[n], value);
    if (value != (written[n] & masks[n])) begin
      fail($sformatf("0x%03h reads 0x%08h, expected 0x%08h", staged[n], value, written[n] & masks[n]
           ));
    end
  end
  write_ok(ADDR_REFILL, 32'hFFFF_FFFF);
  read_reg(ADDR_REFILL, value);
  if (value != 32'h1_FFFF) fail($sformatf("REFILL reads 0x%08h, expected 0x0001ffff", value));
  write_ok(ADDR_CREDIT_LO, 32'h1234_5678);
  read_reg(ADDR_CREDIT_LO, value);
  if (value != 32'h1234_5678) fail($sformatf("CREDIT_LO reads 0x%08h", value));
  note("staging registers read back within their widths");

  // Read-only registers ignore writes
  read_reg(ADDR_SIZE, value);
  if (value[15:0] != 16'(CFG.instruments)) fail($sformatf("SIZE reads %0d", value));
  write_reg(ADDR_SIZE, 32'h7, resp);
  if (resp != RESP_OKAY) fail($sformatf("write of SIZE answered %0d", resp));
  check_reg(ADDR_SIZE, "SIZE after a write");
  write_ok(ADDR_STATUS, 32'h0);
  read_reg(ADDR_STATUS, value);
  if (!value[STATUS_INIT_DONE]) fail("STATUS.INIT_DONE cleared by a write");
  write_ok(ADDR_OPEN_NOTIONAL_LO, 32'h55);
  check_reg(ADDR_OPEN_NOTIONAL_LO, "OPEN_NOTIONAL_LO after a write");
  write_ok(ADDR_COUNTERS + 12'(4 * COUNT_ACKS), 32'h55);
  check_reg(ADDR_COUNTERS + 12'(4 * COUNT_ACKS), "ACKS after a write");

  // Unmapped addresses read 0 and ignore writes
  for (int n = 0; n < 8; n++) begin
    case (n)
      0: address = 12'h00C;
      1: address = 12'h034;
      2: address = 12'h054;
      3: address = 12'h098;
      4: address = 12'h0BC;
      5: address = 12'h0FC;
      6: address = ADDR_COUNTERS + 12'(4 * COUNTERS);
      default: address = 12'hFFC;
    endcase
    write_reg(address, 32'hFFFF_FFFF, resp);
    if (resp != RESP_OKAY) fail($sformatf("write of unmapped 0x%03h answered %0d", address, resp));
    read_reg(address, value);
    if (value != 0) fail($sformatf("unmapped 0x%03h reads 0x%08h", address, value));
  end
  note("read-only and unmapped addresses checked");

  // Kill bit and counter clear bit of CONTROL
  write_ok(ADDR_CONTROL, 32'h3);
  read_reg(ADDR_CONTROL, value);
  if (value != 32'h1) fail($sformatf("CONTROL reads 0x%08h after writing 3, expected 1", value));
  read_reg(ADDR_STATUS, value);
  if (!value[STATUS_KILL]) fail("STATUS.KILL low with the kill set");
  write_ok(ADDR_CONTROL, 32'h0);
  read_reg(ADDR_STATUS, value);
  if (value[STATUS_KILL]) fail("STATUS.KILL high after the kill was cleared");
  settle();
endtask

// Open notional read in two words: the low word's read latches the high word
task automatic test_risk_cmd_open_notional_latch();
  limit_t        limit;
  logic   [31:0] low;
  logic   [31:0] high;
  directed_setup(95, 1);
  limit = widest_limit();
  set_limit(95, limit);

  // One order of 2^40 + 5 2^20
  expect_request(new_request(95, SIDE_BID, 64'h10_0000, 64'h10_0005), REASON_NONE,
                 "2^20 x (2^20 + 5)");
  read_reg(ADDR_OPEN_NOTIONAL_LO, low);
  if (low != 32'h0050_0000) fail($sformatf("OPEN_NOTIONAL_LO reads 0x%08h", low));

  // Release it between the two reads: the high word keeps the latched value
  report_ack(95, SIDE_BID, ACK_REJECT_OTHER);
  read_reg(ADDR_OPEN_NOTIONAL_HI, high);
  if (high != 32'h100) fail($sformatf("OPEN_NOTIONAL_HI reads 0x%08h, latched 0x100", high));
  read_reg(ADDR_OPEN_NOTIONAL_LO, low);
  read_reg(ADDR_OPEN_NOTIONAL_HI, high);
  if (low != 0 || high != 0)
    fail($sformatf("OPEN_NOTIONAL reads 0x%08h_%08h after release", high, low));
  expect_open_notional(0, "released");
endtask

// Tokens: load, clamp to the burst, take by a passed request, refill
task automatic test_risk_cmd_tokens();
  logic [31:0] value;
  logic [31:0] later;
  directed_setup(96, 2);

  // Load 2.5 tokens with a burst of 4 and no refill
  set_bucket(32'd0, 32'd4, 64'h2_8000);
  step(8);
  read_reg(ADDR_TOKENS, value);
  if (value != 32'h2_8000) fail($sformatf("TOKENS reads 0x%08h, expected 0x00028000", value));
  check_tokens("2.5 tokens");

  // A passed request takes one, a reject none
  expect_request(new_request(96, SIDE_BID, 100, 1), REASON_NONE, "request with 2.5 tokens");
  expect_request(new_request(97, SIDE_BID, 0, 1), REASON_PRICE, "reject with 1.5 tokens");
  read_reg(ADDR_TOKENS, value);
  if (value != 32'h1_8000) fail($sformatf("TOKENS reads 0x%08h, expected 0x00018000", value));

  // Load past the burst: clamped at once
  write_ok(ADDR_TOKENS, 32'h5_0000);
  step(8);
  read_reg(ADDR_TOKENS, value);
  if (value != 32'h4_0000)
    fail($sformatf("TOKENS reads 0x%08h, expected the burst 0x00040000", value));
  check_tokens("clamped to the burst");

  // Refill from zero at 1/256 token a cycle, up to a burst of 1
  set_bucket(32'h100, 32'd1, 64'd0);
  step(4);
  read_reg(ADDR_TOKENS, value);
  step(100);
  read_reg(ADDR_TOKENS, later);
  if (later <= value || later > 32'h1_0000) begin
    fail($sformatf("TOKENS went from 0x%08h to 0x%08h in about 100 cycles of refill", value, later
         ));
  end
  check_tokens("refilling");
  step(300);
  read_reg(ADDR_TOKENS, value);
  if (value != 32'h1_0000) fail($sformatf("TOKENS reads 0x%08h, expected the burst of 1", value));
  settle();
endtask

// Command write that also returns the cycles from its handshake to its response
task automatic timed_write(input logic [11:0] address, input logic [31:0] data,
                           output longint delay);
  int         ticket;
  logic [1:0] resp;
  ticket = u_axi.write_start(address, data);
  u_axi.write_wait(ticket, resp);
  if (resp != RESP_OKAY) fail($sformatf("write of 0x%03h answered %0d", address, resp));
  delay = u_axi.response_cycle_of[ticket] - u_axi.write_cycle_of[ticket];
endtask

// Commands written back to back while reports on their own instrument queue in intake, so that
// a command finds the command entry still holding the one before it
task automatic test_risk_cmd_entry_busy();
  longint      idle_delay;
  longint      delay;
  longint      longest;
  longint      position;
  int unsigned waited;
  int unsigned written;
  watchdog(600000);
  open_gate(0, 40);
  set_position(0, 0);
  settle();

  // Measure a command on the idle gate
  write_ok(ADDR_POSITION_LO, 32'd5);
  write_ok(ADDR_POSITION_HI, 32'd0);
  timed_write(ADDR_POSITION_LOAD, 32'd0, idle_delay);
  settle();
  note($sformatf("command answered %0d cycles after its handshake on the idle gate", idle_delay));

  // Flood intake: idle acks and fills on instrument 0 meet the interlock, news on 2 to 39 meet
  // the bucket
  for (int unsigned n = 0; n < 1500; n++) begin
    push_ack(make_ack(0, SIDE_ASK, ACK_ACCEPTED));
    push_fill(make_fill(0, SIDE_ASK, executed(SIDE_ASK, 1 + 64'(n) % 7)));
  end
  for (int unsigned n = 0; n < 600; n++) begin
    push_request(new_request(2 + n % 38, side_e'((n / 38) % 2), 100_000, 1 + 64'(n) % 5));
  end
  step(40);

  // Position load then query, and refill, burst and tokens, each written on the response before
  waited  = 0;
  written = 0;
  longest = 0;
  for (int round = 0; round < 8; round++) begin
    position = 1000 * longint'(round) - 3000;
    write_ok(ADDR_POSITION_LO, position[31:0]);
    write_ok(ADDR_POSITION_HI, {16'd0, position[47:32]});
    timed_write(ADDR_POSITION_LOAD, 32'd0, delay);
    if (delay > idle_delay) waited++;
    if (delay > longest) longest = delay;
    timed_write(ADDR_QUERY, 32'd0, delay);
    if (delay > idle_delay) waited++;
    if (delay > longest) longest = delay;
    written += 2;
    check_query(0, $sformatf("round %0d", round));

    timed_write(ADDR_REFILL, round % 2 == 0 ? 32'h4000 : 32'h10000, delay);
    if (delay > idle_delay) waited++;
    if (delay > longest) longest = delay;
    timed_write(ADDR_BURST, round % 2 == 0 ? 32'd4 : 32'd64, delay);
    if (delay > idle_delay) waited++;
    if (delay > longest) longest = delay;
    timed_write(ADDR_TOKENS, 32'(round) << 16, delay);
    if (delay > idle_delay) waited++;
    if (delay > longest) longest = delay;
    written += 3;
  end
  note($sformatf(
       "%0d of %0d commands waited for the command entry, longest answer %0d cycles",
       waited,
       written,
       longest
       ));
  if (waited == 0) fail("no command waited for the command entry");

  // Let the flood drain, then look at the instrument once more
  settle();
  query(0, "after the flood");
  check_tokens("after the flood");
endtask

`RISK_TEST("risk_cmd_limit_meets_request", test_risk_cmd_limit_meets_request)
`RISK_TEST("risk_cmd_position_with_orders", test_risk_cmd_position_with_orders)
`RISK_TEST("risk_cmd_instrument_reset", test_risk_cmd_instrument_reset)
`RISK_TEST("risk_cmd_query", test_risk_cmd_query)
`RISK_TEST("risk_cmd_counters", test_risk_cmd_counters)
`RISK_TEST("risk_cmd_slverr", test_risk_cmd_slverr)
`RISK_TEST("risk_cmd_registers", test_risk_cmd_registers)
`RISK_TEST("risk_cmd_open_notional_latch", test_risk_cmd_open_notional_latch)
`RISK_TEST("risk_cmd_tokens", test_risk_cmd_tokens)
`RISK_TEST("risk_cmd_entry_busy", test_risk_cmd_entry_busy)
