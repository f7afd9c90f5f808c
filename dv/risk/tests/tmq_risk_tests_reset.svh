// Risk gate reset tests

// First ready and first input handshake of each stream after the last reset
longint first_ready[STREAMS] = '{default: -1};
longint first_handshake[STREAMS] = '{default: -1};

always @(posedge clk or negedge rst_ni) begin
  if (!rst_ni) begin
    first_ready <= '{default: -1};
    first_handshake <= '{default: -1};
  end else begin
    if (req_in_ready && first_ready[STREAM_REQUEST] < 0) first_ready[STREAM_REQUEST] <= cycle;
    if (ack_in_ready && first_ready[STREAM_ACK] < 0) first_ready[STREAM_ACK] <= cycle;
    if (fill_in_ready && first_ready[STREAM_FILL] < 0) first_ready[STREAM_FILL] <= cycle;
    if (req_in_valid && req_in_ready && first_handshake[STREAM_REQUEST] < 0) begin
      first_handshake[STREAM_REQUEST] <= cycle;
    end
    if (ack_in_valid && ack_in_ready && first_handshake[STREAM_ACK] < 0) begin
      first_handshake[STREAM_ACK] <= cycle;
    end
    if (fill_in_valid && fill_in_ready && first_handshake[STREAM_FILL] < 0) begin
      first_handshake[STREAM_FILL] <= cycle;
    end
  end
end

// Random requests over a range of instruments, mostly sensible for the side
function automatic void push_traffic(int unsigned first, int unsigned count, int unsigned total);
  int unsigned instrument;
  side_e       side;
  for (int unsigned n = 0; n < total; n++) begin
    instrument = first + $urandom_range(0, count - 1);
    side = side_e'($urandom_range(0, 1));
    case ($urandom_range(
        0, 3
    ))
      0: push_request(cancel_request(instrument, side));
      1:
      push_request(
          replace_request(
          instrument, side, side == SIDE_BID ? 99_000 : 101_000, 64'($urandom_range(1, 100))));
      default:
      push_request(
          new_request(
          instrument, side, side == SIDE_BID ? 99_000 : 101_000, 64'($urandom_range(1, 100))));
    endcase
  end
endfunction

// Put every reset-time value that a test can see against the reset state
task automatic expect_reset_state(input string what);
  logic [31:0] value;
  read_reg(ADDR_STATUS, value);
  if (value != 32'h1) fail($sformatf("%s: STATUS reads 0x%08h, expected 0x1", what, value));
  for (int i = 0; i < int'(COUNTERS); i++) expect_counter(counter_e'(i), 0, what);
  expect_open_notional(0, what);
  read_reg(ADDR_CREDIT_LO, value);
  if (value != 0) fail($sformatf("%s: CREDIT_LO reads 0x%08h", what, value));
  read_reg(ADDR_TOKENS, value);
  if (value != 0) fail($sformatf("%s: TOKENS reads 0x%08h", what, value));
  read_reg(ADDR_LIMIT_FLAGS, value);
  if (value != 0) fail($sformatf("%s: LIMIT_FLAGS reads 0x%08h", what, value));
endtask

// Reset in the middle of traffic with acks, fills and a stalled output, then traffic again
task automatic test_risk_reset_mid_traffic();
  watchdog(600000);
  model.keep_decisions = 1'b1;
  set_limits(0, 32, open_limit());
  set_credit(64'h0FFF_FFFF_FFFF_FFFF);
  set_bucket(32'h10000, 32'd64, 64'd64 << 16);
  u_order_entry.fill_before_permille = 300;
  u_order_entry.fill_after_permille  = 500;
  u_order_entry.set_random(700);
  u_ack_sink.set_random(800);
  push_traffic(0, 32, 400);
  step(300 + $urandom_range(0, 40));
  note($sformatf("reset after %0d requests, %0d acks and %0d fills", requests, acks, fills));

  // Reset the gate with its peers and check what it kept
  reset_gate();
  model.keep_decisions = 1'b1;
  step(4);
  expect_reset_state("after the reset in traffic");
  for (int unsigned n = 0; n < 4; n++) query(n, $sformatf("instrument %0d after the reset", n));
  expect_side(0, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "instrument 0 after the reset");
  expect_request(new_request(1, SIDE_BID, 99_000, 10), REASON_DISABLED, "new before limits");

  // Traffic again on reloaded limits
  set_limits(0, 32, open_limit());
  set_credit(64'h0FFF_FFFF_FFFF_FFFF);
  set_bucket(32'h10000, 32'd64, 64'd64 << 16);
  push_traffic(0, 32, 300);
  settle();
  u_order_entry.set_ready();
  u_ack_sink.set_ready();
  note(reason_summary());
endtask

// Transfers held valid through reset on every input are taken in the first cycle allowed
task automatic test_risk_reset_first_cycle();
  int          write_ticket;
  int          read_ticket;
  logic [ 1:0] resp;
  logic [31:0] value;
  model.keep_decisions = 1'b1;
  set_limits(0, 32, open_limit());
  set_credit(64'h0FFF_FFFF_FFFF_FFFF);
  set_bucket(32'h10000, 32'd64, 64'd64 << 16);
  u_order_entry.fill_after_permille = 500;
  push_traffic(0, 32, 200);
  step(100);

  // Reset in traffic, and offer a request, an ack, a fill, a write and a read while it is low
  @(negedge clk);
  rst_ni = 1'b0;
  u_axi.abandon();
  fork
    u_source.flush();
    u_order_entry.forget();
  join
  u_source.forget();
  push_request(new_request(3, SIDE_BID, 100, 10));
  push_ack(make_ack(3, SIDE_ASK, ACK_ACCEPTED));
  push_fill(make_fill(3, SIDE_BID, 2));
  write_ticket = u_axi.write_start(ADDR_LIMIT_FLAGS, 32'h1);
  read_ticket  = u_axi.read_start(ADDR_SIZE);
  step(5);
  rst_ni = 1'b1;
  wait_ready();
  model.keep_decisions = 1'b1;
  u_order_entry.auto_answer = 1'b0;
  settle();

  // Each input taken in the first cycle of its ready
  for (int s = 0; s < STREAMS; s++) begin
    if (first_handshake[s] != first_ready[s] || first_ready[s] < 0) begin
      fail($sformatf(
           "%s input taken in cycle %0d, its ready rose in %0d",
           stream_name(
               s
           ),
           first_handshake[s],
           first_ready[s]
           ));
    end
  end
  u_axi.write_wait(write_ticket, resp);
  if (resp != RESP_OKAY || u_axi.write_cycle_of[write_ticket] != 3) begin
    fail($sformatf(
         "write held through reset taken in cycle %0d with response %0d, expected 3",
         u_axi.write_cycle_of[write_ticket],
         resp
         ));
  end
  u_axi.read_wait(read_ticket, value, resp);
  if (resp != RESP_OKAY || u_axi.read_cycle_of[read_ticket] != 2 || value != CFG.instruments) begin
    fail($sformatf(
         "read held through reset taken in cycle %0d, data %0d, expected cycle 2",
         u_axi.read_cycle_of[read_ticket],
         value
         ));
  end
  note($sformatf(
       "inputs taken in cycles %0d, %0d and %0d, write in %0d, read in %0d",
       first_handshake[STREAM_REQUEST],
       first_handshake[STREAM_ACK],
       first_handshake[STREAM_FILL],
       u_axi.write_cycle_of[write_ticket],
       u_axi.read_cycle_of[read_ticket]
       ));

  // What each did
  expect_request_reason(0, REASON_DISABLED, "request held through reset");
  expect_counter(COUNT_ACK_IDLE, 1, "ack held through reset");
  expect_counter(COUNT_UNMATCHED, 2, "fill held through reset");
  expect_position(3, 2, "fill held through reset");
  check_reg(ADDR_LIMIT_FLAGS, "write held through reset");
endtask

// Ports closed and outputs quiet through the sweep, STATUS read during it
task automatic test_risk_reset_sweep();
  logic        [31:0] status;
  int                 ticket;
  logic        [ 1:0] resp;
  longint             valid_cycles;
  int unsigned        waited;
  valid_cycles = 0;
  waited = 0;

  // Reset, and watch every cycle until the inputs open
  @(negedge clk);
  rst_ni = 1'b0;
  u_axi.abandon();
  step(5);
  rst_ni = 1'b1;
  ticket = u_axi.read_start(ADDR_STATUS);
  while (!(req_in_ready && ack_in_ready && fill_in_ready) && waited < 4000) begin
    if (req_out_valid || ack_out_valid || fill_out_valid) valid_cycles++;
    step();
    waited++;
  end
  step();
  if (valid_cycles > 0)
    fail($sformatf("an output valid was high in %0d cycles of the sweep", valid_cycles));
  u_axi.read_wait(ticket, status, resp);
  if (status[STATUS_INIT_DONE]) fail("STATUS.INIT_DONE high during the sweep");
  for (int s = 0; s < STREAMS; s++) begin
    if (first_ready[s] < longint'(CFG.instruments) ||
        first_ready[s] > longint'(CFG.instruments) + 16) begin
      fail($sformatf(
           "%s ready rose in cycle %0d, expected from %0d to %0d",
           stream_name(
               s
           ),
           first_ready[s],
           CFG.instruments,
           CFG.instruments + 16
           ));
    end
  end
  note($sformatf(
       "inputs opened in cycles %0d, %0d and %0d after reset",
       first_ready[STREAM_REQUEST],
       first_ready[STREAM_ACK],
       first_ready[STREAM_FILL]
       ));
  read_reg(ADDR_STATUS, status);
  if (!status[STATUS_INIT_DONE]) fail("STATUS.INIT_DONE low with the inputs open");
endtask

// A reset of the gate alone forgets orders that still rest at the exchange
task automatic test_risk_reset_gate_alone();
  directed_setup(130, 2);
  u_order_entry.check_single_flight = 1'b0;
  expect_request(new_request(130, SIDE_BID, 100, 10), REASON_NONE, "bid 10 at 100");
  report_ack(130, SIDE_BID, ACK_ACCEPTED);
  expect_request(new_request(130, SIDE_ASK, 110, 5), REASON_NONE, "ask 5 at 110");
  set_position(130, 25);
  expect_open_notional(1_550, "before the reset");

  // Reset the gate; order entry still holds the bid and the ask's answer
  reset_gate();
  model.keep_decisions = 1'b1;
  u_order_entry.auto_answer = 1'b0;
  expect_reset_state("after the gate's reset");
  expect_side(130, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "bid forgotten");
  expect_position(130, 0, "position forgotten");

  // The ask's ack passes as idle, the cancel passes, news fail DISABLED until reloaded
  report_ack(130, SIDE_ASK, ACK_ACCEPTED);
  expect_counter(COUNT_ACK_IDLE, 1, "ack of a request from before the reset");
  expect_request(cancel_request(130, SIDE_BID), REASON_NONE, "cancel of the forgotten bid");
  expect_request(new_request(131, SIDE_ASK, 110, 5), REASON_DISABLED, "new before the reload");
  set_limits(130, 2, directed_limit());
  set_credit(64'h0FFF_FFFF_FFFF_FFFF);
  set_bucket(32'h10000, 32'd64, 64'd64 << 16);
  set_position(130, 25);
  expect_request(new_request(131, SIDE_ASK, 110, 5), REASON_NONE, "new after the reload");
  report_ack(130, SIDE_BID, ACK_ACCEPTED);
  expect_request(new_request(130, SIDE_BID, 100, 10), REASON_NONE, "bid again");
  expect_position(130, 25, "reloaded");
  query(130, "after the reload");
endtask

// A reset of the source alone leaves the gate's sides live or in flight
task automatic test_risk_reset_source_alone();
  directed_setup(132, 1);
  u_order_entry.check_single_flight = 1'b0;
  expect_request(new_request(132, SIDE_BID, 100, 10), REASON_NONE, "bid 10 at 100");
  report_ack(132, SIDE_BID, ACK_ACCEPTED);
  expect_request(new_request(132, SIDE_ASK, 110, 5), REASON_NONE, "ask 5 at 110");

  // The source forgets its orders and starts over
  u_source.forget();
  expect_request(new_request(132, SIDE_BID, 100, 10), REASON_LIVE, "new on the live bid");
  expect_request(new_request(132, SIDE_ASK, 110, 5), REASON_IN_FLIGHT, "new on the ask in flight");

  // Reset the bid by command; the ask's ack makes it live until it is reset too
  reset_side(132, SIDE_BID);
  expect_request(new_request(132, SIDE_BID, 100, 10), REASON_NONE, "new bid after its reset");
  report_ack(132, SIDE_ASK, ACK_ACCEPTED);
  expect_request(new_request(132, SIDE_ASK, 110, 5), REASON_LIVE, "new on the live ask");
  reset_side(132, SIDE_ASK);
  expect_request(new_request(132, SIDE_ASK, 110, 5), REASON_NONE, "new ask after its reset");
  expect_open_notional(1_000 + 550, "new bid and new ask in flight");
  query(132, "after the side resets");
endtask

`RISK_TEST("risk_reset_mid_traffic", test_risk_reset_mid_traffic)
`RISK_TEST("risk_reset_first_cycle", test_risk_reset_first_cycle)
`RISK_TEST("risk_reset_sweep", test_risk_reset_sweep)
`RISK_TEST("risk_reset_gate_alone", test_risk_reset_gate_alone)
`RISK_TEST("risk_reset_source_alone", test_risk_reset_source_alone)
