// Risk gate kill tests

// Beats that leave the request port while a test watches
req_t port_beats[$];
bit port_watch = 1'b0;

always @(posedge clk) begin
  if (port_watch && rst_ni && req_out_valid && req_out_ready) port_beats.push_back(req_out);
end

// Raise or drop the kill by the register or by kill_i
task automatic drive_kill(input bit by_register, input bit on);
  if (by_register) begin
    set_kill(on);
  end else begin
    @(negedge clk);
    kill = on;
  end
  step(4);
endtask

// News and replaces fail KILL while cancels pass, and the kill's release lets them through
task automatic kill_requests(input bit by_register);
  logic [31:0] status;
  directed_setup(100, 4);
  expect_request(new_request(100, SIDE_BID, 100, 10), REASON_NONE, "bid 10 at 100");
  report_ack(100, SIDE_BID, ACK_ACCEPTED);
  expect_request(new_request(101, SIDE_ASK, 110, 5), REASON_NONE, "ask 5 at 110");
  report_ack(101, SIDE_ASK, ACK_ACCEPTED);
  expect_open_notional(1_550, "two live orders");

  // Kill: news and replaces rejected, cancels forwarded
  drive_kill(by_register, 1'b1);
  read_reg(ADDR_STATUS, status);
  if (!status[STATUS_KILL]) fail("STATUS.KILL low with the kill raised");
  expect_request(new_request(102, SIDE_BID, 100, 10), REASON_KILL, "new under kill");
  expect_request(replace_request(100, SIDE_BID, 99, 10), REASON_KILL, "replace under kill");
  expect_open_notional(1_550, "rejects add nothing");
  expect_request(cancel_request(100, SIDE_BID), REASON_NONE, "cancel of the bid under kill");
  expect_request(cancel_request(101, SIDE_ASK), REASON_NONE, "cancel of the ask under kill");
  report_ack(100, SIDE_BID, ACK_ACCEPTED);
  report_ack(101, SIDE_ASK, ACK_ACCEPTED);
  expect_open_notional(0, "both cancelled");
  note("kill rejects news and replaces, cancels pass");

  // Release: news pass again
  drive_kill(by_register, 1'b0);
  read_reg(ADDR_STATUS, status);
  if (status[STATUS_KILL]) fail("STATUS.KILL high after the kill was released");
  expect_request(new_request(102, SIDE_BID, 100, 10), REASON_NONE, "new after the release");
  expect_counter(reject_counter(REASON_KILL), 2, "KILL rejects");
  expect_counter(COUNT_PASSED_CANCEL, 2, "cancels");
endtask

task automatic test_risk_kill_register();
  kill_requests(1'b1);
endtask

task automatic test_risk_kill_input();
  kill_requests(1'b0);
endtask

// Request port stalled with the gate full of news and cancels when the kill rises: the beat
// already offered still leaves, the cancels follow, every other new becomes a KILL reject and
// releases its notional
task automatic kill_full_fifo(input bit by_register);
  int unsigned first;
  int unsigned depth;
  int unsigned cancels;
  int unsigned news;
  longint      held;
  first = CFG.instruments >= 130 ? 110 : 10;
  depth = CFG.request_depth;
  directed_setup(first, 20);
  expect_request(new_request(first + 1, SIDE_BID, 90, 5), REASON_NONE, "bid 5 at 90");
  report_ack(first + 1, SIDE_BID, ACK_ACCEPTED);
  u_order_entry.hold();

  // One request per credit fills the gate (every fourth a cancel, the second a replace), four
  // news wait at the input
  held = 450;
  cancels = 0;
  for (int unsigned n = 0; n < depth; n++) begin
    if (n % 4 == 2) begin
      push_request(cancel_request(first + n / 4, SIDE_ASK));
      cancels++;
    end else begin
      if (n == 1) push_request(replace_request(first + n, SIDE_BID, 64'(100 + n), 10));
      else push_request(new_request(first + n, SIDE_BID, 64'(100 + n), 10));
      held += 10 * (100 + longint'(n));
    end
  end
  for (int unsigned n = depth; n < depth + 4; n++)
    push_request(new_request(first + n, SIDE_BID, 64'(100 + n), 10));
  step(60);
  if (req_in_ready) fail("request input open with the gate full");
  if (u_source.pending() != 4) fail($sformatf("%0d requests wait, expected 4", u_source.pending()));
  expect_open_notional(held, "news and a replace held");

  // Kill with the port still stalled, then open it
  port_beats.delete();
  port_watch = 1'b1;
  drive_kill(by_register, 1'b1);
  step(30);
  u_order_entry.set_ready();
  settle();
  port_watch = 1'b0;

  // The offered new left first, then only the cancels
  news = 0;
  foreach (port_beats[n]) begin
    if (port_beats[n].kind != REQ_CANCEL) news++;
  end
  if (port_beats.size() == 0 || port_beats[0].kind != REQ_NEW ||
      int'(port_beats[0].instrument) != first) begin
    fail("the new offered before the kill did not leave first");
  end
  if (news != 1 || port_beats.size() != 1 + cancels) begin
    fail($sformatf(
         "%0d news and %0d cancels left after the kill, expected 1 and %0d",
         news,
         port_beats.size() - news,
         cancels
         ));
  end
  expect_open_notional(1_000 + 450, "only the offered new and the old bid open");
  expect_side(first + 1, SIDE_BID, 1, FLIGHT_NONE, 5, 90, 5, 0, "converted replace released");
  expect_side(first + 3, SIDE_BID, 0, FLIGHT_NONE, 0, 0, 0, 0, "converted new released");
  expect_side(first, SIDE_BID, 0, FLIGHT_NEW, 0, 0, 10, 100, "offered new in flight");
  expect_counter(COUNT_PASSED_NEW, 64'(depth - cancels), "news passed before the kill");
  expect_counter(COUNT_PASSED_REPLACE, 1, "replace passed before the kill");
  expect_counter(COUNT_PASSED_CANCEL, 64'(cancels), "cancels");
  expect_counter(reject_counter(REASON_KILL), 64'(depth - cancels) + 3,
                 "conversions and four rejects");
  note($sformatf(
       "kill by %s: %0d news and %0d cancels left, the rest rejected",
       by_register ? "register" : "kill_i",
       news,
       port_beats.size() - news
       ));

  // Answer what left, release the kill
  report_ack(first, SIDE_BID, ACK_ACCEPTED);
  for (int unsigned n = 0; n < cancels; n++) report_ack(first + n, SIDE_ASK, ACK_REJECT_UNKNOWN);
  drive_kill(by_register, 1'b0);
  expect_request(new_request(first + 3, SIDE_BID, 103, 10), REASON_NONE, "new after the release");
  expect_request(replace_request(first + 1, SIDE_BID, 101, 10), REASON_NONE,
                 "replace after the release");
  query(first, "offered new");
  query(first + 1, "converted new");
endtask

task automatic test_risk_kill_full_fifo_register();
  kill_full_fifo(1'b1);
endtask

task automatic test_risk_kill_full_fifo_input();
  kill_full_fifo(1'b0);
endtask

// A kill pulse of one cycle over a stalled port: conversions stop with the kill, and the news
// left in the gate are sent once the port opens
task automatic test_risk_kill_release();
  int unsigned news;
  directed_setup(140, 16);
  u_order_entry.hold();
  for (int unsigned n = 0; n < 16; n++) push_request(new_request(140 + n, SIDE_BID, 100, 1));
  step(60);
  port_beats.delete();
  port_watch = 1'b1;
  pulse_kill(1);
  step(20);
  u_order_entry.set_ready();
  settle();
  port_watch = 1'b0;
  news = port_beats.size();
  note($sformatf(
       "one-cycle kill: %0d news sent, %0d converted",
       news,
       model.counters[reject_counter(
           REASON_KILL
       )]
       ));
  if (news + model.counters[reject_counter(REASON_KILL)] != 16) begin
    fail("news sent and converted do not add up to 16");
  end
  if (news < 2) fail($sformatf("%0d news sent after a one-cycle kill", news));
  expect_counter(COUNT_PASSED_NEW, 16, "news passed");
  expect_open_notional(100 * news, "news sent are open");
endtask

// A stream of news one a cycle with the kill raised in its middle: every new issued before the
// kill is seen at its commit passes, every later one fails KILL
task automatic kill_timing(input bit by_register);
  int            start;
  int            ticket;
  int            passed;
  int            killed;
  logic    [1:0] resp;
  longint        threshold;
  reason_e       wanted;
  directed_setup(230, 40);
  start = model.decisions.size();
  for (int unsigned n = 0; n < 40; n++) push_request(new_request(230 + n, SIDE_BID, 100, 1));
  step(20);

  // kill_i high in cycle k is seen from k+1; a kill write handshaked in w is seen from w+2
  if (by_register) begin
    ticket = u_axi.write_start(ADDR_CONTROL, 32'h1);
    u_axi.write_wait(ticket, resp);
    threshold = u_axi.write_cycle_of[ticket] + 2 - longint'(STAGE_COMMIT_B);
  end else begin
    @(negedge clk);
    kill = 1'b1;
    threshold = cycle + 1 - longint'(STAGE_COMMIT_B);
  end
  settle();

  // Check each new by its issue cycle
  passed = 0;
  killed = 0;
  for (int n = start; n < model.decisions.size(); n++) begin
    if (model.decisions[n].source != SOURCE_REQUEST) continue;
    wanted = model.decisions[n].issue >= threshold ? REASON_KILL : REASON_NONE;
    if (model.decisions[n].reason != wanted) begin
      fail($sformatf(
           "new issued in cycle %0d with the kill seen at commit from issue cycle %0d: %s",
           model.decisions[n].issue,
           threshold,
           model.decisions[n].reason.name()
           ));
    end
    if (wanted == REASON_NONE) passed++;
    else killed++;
  end
  if (passed == 0 || killed == 0)
    fail($sformatf("kill not inside the stream: %0d passed, %0d killed", passed, killed));
  note($sformatf(
       "kill by %s: %0d news passed, %0d failed KILL, %0d converted",
       by_register ? "register" : "kill_i",
       passed,
       killed,
       model.conversions
       ));
  drive_kill(by_register, 1'b0);
endtask

task automatic test_risk_kill_timing_register();
  kill_timing(1'b1);
endtask

task automatic test_risk_kill_timing_input();
  kill_timing(1'b0);
endtask

`RISK_TEST("risk_kill_register", test_risk_kill_register)
`RISK_TEST("risk_kill_timing_register", test_risk_kill_timing_register)
`RISK_TEST("risk_kill_timing_input", test_risk_kill_timing_input)
`RISK_TEST("risk_kill_input", test_risk_kill_input)
`RISK_TEST("risk_kill_full_fifo_register", test_risk_kill_full_fifo_register)
`RISK_TEST("risk_kill_full_fifo_input", test_risk_kill_full_fifo_input)
`RISK_TEST("risk_kill_release", test_risk_kill_release)
