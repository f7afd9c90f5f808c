// Risk gate target measurements

// Handshake to first beat of a forwarded request, a reject, an ack and a fill, one at a time
// with every port ready and no other traffic
task automatic test_risk_latency();
  longint handshake;
  string names[LATENCY_KINDS] = '{"forwarded request", "reject", "ack", "fill"};
  set_limit(7, open_limit());
  set_credit(64'h0FFF_FFFF_FFFF_FFFF);
  set_bucket(32'h10000, 32'd16, 64'd16 << 16);
  u_order_entry.auto_answer = 1'b0;
  settle();

  // Forwarded request, answered by hand afterwards
  send_request(new_request(7, SIDE_BID, 100_000, 10), handshake);
  settle();
  push_ack(make_ack(7, SIDE_BID, ACK_ACCEPTED), 20);
  u_order_entry.forwarded.delete();
  settle();

  // Reject from a disabled instrument
  send_request(new_request(8, SIDE_BID, 100_000, 10), handshake);
  settle();

  // Ack alone, with nothing in flight, and a fill alone
  last_latency[LATENCY_ACK] = -1;
  push_ack(make_ack(9, SIDE_ASK, ACK_ACCEPTED));
  settle();
  push_fill(make_fill(9, SIDE_ASK, -5));
  settle();

  for (int kind = 0; kind < LATENCY_KINDS; kind++) begin
    note($sformatf(
         "latency, %s: %0d cycles (limit %0d)", names[kind], last_latency[kind], LATENCY_LIMIT));
    if (last_latency[kind] < 0) fail($sformatf("no %s measured", names[kind]));
    else if (last_latency[kind] > int'(LATENCY_LIMIT)) begin
      fail($sformatf("%s took %0d cycles, above %0d", names[kind], last_latency[kind], LATENCY_LIMIT
           ));
    end
  end
endtask

// Input events taken over a window of cycles, after the stream has run for a while
task automatic measure_rate(input int unsigned warmup, input int unsigned window, output real rate,
                            output longint events);
  longint start;
  step(warmup);
  start = requests + acks + fills;
  step(window);
  events = requests + acks + fills - start;
  rate   = real'(events) / real'(window);
endtask

// Requests that keep the source offering every cycle whatever their outcome
function automatic void flood(int unsigned first, int unsigned count, int unsigned total);
  req_t request;
  int unsigned instrument;
  side_e side;
  for (int unsigned n = 0; n < total; n++) begin
    instrument = first + $urandom_range(0, count - 1);
    side = side_e'($urandom_range(0, 1));
    case ($urandom_range(
        0, 3
    ))
      0: request = cancel_request(instrument, side);
      1:
      request = replace_request(instrument, side, side == SIDE_BID ? 99_000 : 101_000,
                                64'($urandom_range(1, 100)));
      default:
      request = new_request(instrument, side, side == SIDE_BID ? 99_000 : 101_000,
                            64'($urandom_range(1, 100)));
    endcase
    push_request(request);
  end
endfunction

// One event a cycle over requests, acks and fills with uniform traffic, counted as input
// handshakes over a window. The interlock costs a cycle when two events in a row name one
// instrument, so the pass mark allows one cycle in a hundred for it.
task automatic test_risk_rate_uniform();
  real    rate;
  longint events;
  localparam int unsigned WINDOW = 4000;
  watchdog(400000);
  open_gate();
  u_order_entry.delay_min = 1;
  u_order_entry.delay_max = 8;
  u_order_entry.fill_after_permille = 600;

  // Keep each fill well apart from its own ack, so that the two do not meet the interlock as a
  // pair that uniform traffic would seldom make
  u_order_entry.fill_delay_max = 400;
  flood(0, CFG.instruments, WINDOW + 2000);
  measure_rate(500, WINDOW, rate, events);
  note($sformatf("%0d events in %0d cycles: %0.4f events a cycle", events, WINDOW, rate));
  if (rate < 0.99) fail($sformatf("rate %0.4f events a cycle, below one a cycle", rate));
  u_source.drain();
endtask

// All traffic on one instrument: the interlock allows one event every two cycles
task automatic test_risk_rate_one_instrument();
  real    rate;
  longint events;
  localparam int unsigned WINDOW = 4000;
  watchdog(400000);
  set_limit(5, open_limit());
  set_credit(64'h0FFF_FFFF_FFFF_FFFF);
  set_bucket(32'h10000, 32'hFFFF, 64'hFFFF_0000);
  u_order_entry.delay_min = 1;
  u_order_entry.delay_max = 4;
  u_order_entry.fill_after_permille = 600;
  u_order_entry.check_single_flight = 1'b1;
  flood(5, 1, WINDOW);
  measure_rate(500, WINDOW, rate, events);
  note($sformatf("%0d events in %0d cycles: %0.4f events a cycle", events, WINDOW, rate));
  if (2 * events + 2 < longint'(WINDOW)) begin
    fail($sformatf("rate %0.4f events a cycle, below one every two cycles", rate));
  end
  u_source.drain();
endtask

// New and replace beats offered on the request port, and those that left, by cycle
longint offer_cycles          [$];
longint leave_cycles          [$];
bit     watch_offers = 1'b0;
bit     offered_before = 1'b0;

always @(posedge clk) begin
  if (watch_offers && rst_ni) begin
    if (req_out_valid && !offered_before && req_out.kind != REQ_CANCEL)
      offer_cycles.push_back(cycle);
    if (req_out_valid && req_out_ready && req_out.kind != REQ_CANCEL) leave_cycles.push_back(cycle);
  end
  offered_before = rst_ni && req_out_valid && !req_out_ready;
end

// Fill the request FIFO behind a stalled port, kill, then open the port and count what leaves
task automatic kill_with_full_fifo(input bit by_register, input int unsigned first);
  longint       kill_cycle;
  int           ticket;
  logic   [1:0] resp;
  int           late_offers;
  int           late_leaves;
  longint       last_offer;
  u_order_entry.hold();
  for (int unsigned n = 0; n < CFG.request_depth + 4; n++) begin
    push_request(new_request(first + n, side_e'(n % 2), n % 2 == 0 ? 99_000 : 101_000, 10));
  end
  step(60);
  if (req_in_ready) fail("request input still open with the request port stalled");
  offer_cycles.delete();
  leave_cycles.delete();
  watch_offers = 1'b1;

  // Kill by kill_i, high from kill_cycle, or by the register, counted from its write handshake
  if (by_register) begin
    ticket = u_axi.write_start(ADDR_CONTROL, 32'h1);
    u_axi.write_wait(ticket, resp);
    kill_cycle = u_axi.write_cycle_of[ticket];
  end else begin
    @(negedge clk);
    kill = 1'b1;
    kill_cycle = cycle;
  end
  step(3);
  u_order_entry.set_ready();
  step(80);

  // Offers that started, and beats that left, from four cycles after the kill
  late_offers = 0;
  late_leaves = 0;
  last_offer  = -1;
  foreach (offer_cycles[n]) begin
    if (offer_cycles[n] >= kill_cycle + 4) late_offers++;
    if (offer_cycles[n] > last_offer) last_offer = offer_cycles[n];
  end
  foreach (leave_cycles[n]) if (leave_cycles[n] >= kill_cycle + 4) late_leaves++;
  note($sformatf(
       "kill by %s in cycle %0d: last new or replace offered %s, %0d offered and %0d left from 4 cycles after",
       by_register ? "register" : "kill_i",
       kill_cycle,
       last_offer < 0 ? "before the kill" : $sformatf(
           "%0d cycles after", last_offer - kill_cycle
       ),
       late_offers,
       late_leaves
       ));
  if (late_offers > 0)
    fail($sformatf("%0d new or replace beats offered from 4 cycles after the kill", late_offers));
  if (late_leaves > 1) fail($sformatf("%0d new or replace beats left after the kill", late_leaves));
  watch_offers = 1'b0;

  // Release the kill and let the rejects out
  if (by_register) set_kill(1'b0);
  else kill = 1'b0;
  settle();
endtask

task automatic test_risk_kill_target();
  set_limits(0, 64, open_limit());
  set_credit(64'h0FFF_FFFF_FFFF_FFFF);
  set_bucket(32'h10000, 32'hFFFF, 64'hFFFF_0000);
  kill_with_full_fifo(1'b0, 0);
  kill_with_full_fifo(1'b1, 32);
  if (model.counters[COUNT_REJECTS+int'(REASON_KILL)-1] == 0) fail("no kill conversion happened");
endtask

`RISK_TEST("risk_latency", test_risk_latency)
`RISK_TEST("risk_rate_uniform", test_risk_rate_uniform)
`RISK_TEST("risk_rate_one_instrument", test_risk_rate_one_instrument)
`RISK_TEST("risk_kill_target", test_risk_kill_target)
