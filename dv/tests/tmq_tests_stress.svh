// Stress tests against the model

localparam int unsigned STRESS_INSTRUMENTS = 64;
localparam int unsigned STRESS_HOT = 5;

// Cycles without an entry, a request or an ack that count as idle, so every replay has run
localparam longint STRESS_IDLE = 400;

// Traffic and control loops of the stress mix
bit stress_stop = 1'b0;
bit stress_hot = 1'b0;
int unsigned stress_kills = 0;
int unsigned stress_commits = 0;
int unsigned stress_loads = 0;
int unsigned stress_big_fills = 0;
int unsigned stress_flips = 0;

// Record with random legal fields, now and then mode off, and token limits that bind
function automatic record_t stress_record(bit limited);
  record_t rec;
  rec = random_record();
  if ($urandom_range(0, 9) == 0) rec.mode = MODE_OFF;
  rec.threshold   = $urandom_range(0, 4);
  rec.token_depth = '0;
  rec.token_shift = '0;
  if (limited) begin
    rec.token_depth = 8'($urandom_range(1, 4));
    rec.token_shift = 5'($urandom_range(3, 7));
  end
  return rec;
endfunction

// Stage and commit records for the whole stress set, eight instruments to a record. The hot
// instrument's record always has a bucket.
task automatic stress_configure(input int unsigned count);
  record_t rec;
  bit      limited;
  for (int unsigned i = 0; i < count; i++) begin
    if (i % 8 == 0 || i == STRESS_HOT || i == STRESS_HOT + 1) begin
      limited = (stress_hot && i == STRESS_HOT) || ($urandom_range(0, stress_hot ? 3 : 4) == 0);
      rec = stress_record(limited);
      u_axi.write_window(rec);
    end
    u_axi.write_ok(REG_STAGE, 32'(i));
    u_axi.wait_not_busy();
  end
  commit_now();
endtask

// Book updates by the current mix, keeping the queue short
task automatic stress_books(input int unsigned count);
  for (int unsigned n = 0; n < count && !stress_stop; n++) begin
    while (u_book.queue.size() > 8 && !stress_stop) step();
    u_book.push(u_book.next_book(u_book.draw_instrument(), draw_shape(u_book.odd_shape_permille)));
  end
endtask

// Fills of resting orders, and large fills that cross the limits and flip the sign
task automatic stress_fills(input int unsigned permille);
  int unsigned        instrument;
  side_e              side;
  int                 quantity;
  logic signed [31:0] previous;
  logic signed [31:0] next;
  while (!stress_stop) begin
    step();
    if ($urandom_range(0, 999) >= permille) continue;
    instrument = u_book.draw_instrument();
    side = side_e'($urandom_range(0, 1));
    if ($urandom_range(0, 3) == 0) begin
      // Pull a large position back through zero, so the sign flips as often as limits are crossed
      quantity = $urandom_range(50, 2500);
      if (tb_position[instrument] > 1000) begin
        side = SIDE_ASK;
        quantity = $urandom_range(tb_position[instrument] / 2, tb_position[instrument] * 3 / 2);
      end else if (tb_position[instrument] < -1000) begin
        side = SIDE_BID;
        quantity = $urandom_range(-tb_position[instrument] / 2, -tb_position[instrument] * 3 / 2);
      end
      stress_big_fills++;
    end else begin
      quantity = u_oe.fill_order(instrument, side, $urandom_range(1, 150));
      if (quantity == 0) quantity = $urandom_range(1, 5);
    end
    if (side == SIDE_ASK) quantity = -quantity;
    previous = tb_position[instrument];
    next = add_position(previous, quantity);
    if ((previous > 0 && next < 0) || (previous < 0 && next > 0)) stress_flips++;
    u_fill.push(u_fill.make_fill(instrument, side, quantity));
  end
endtask

// Clear the kill and wait for the drain. Every side in flight needs its ack and then perhaps
// the cancel's ack, so the bound follows the order-entry delay.
task automatic stress_clear_kill();
  longint        clear_cycle;
  longint        limit;
  logic   [31:0] status;
  u_axi.kill(1'b0, clear_cycle);
  limit = clock_count + 3 * longint'(u_oe.delay_max) + 6000;
  do begin
    u_axi.read_ok(REG_STATUS, status);
  end while (status[STATUS_KILL_DRAINING] && clock_count < limit);
  if (status[STATUS_KILL_DRAINING]) fail("kill still draining long after it was cleared");
endtask

// One random control action: a commit, a kill, a position load, or new settings of the request
// port and order entry
task automatic stress_action(input int unsigned count, input bit quiet_book = 1'b0);
  longint             kill_cycle;
  longint             commit_cycle;
  int unsigned        instrument;
  int unsigned        changed;
  logic signed [31:0] value;
  int unsigned        choice;
  bit                 limited;
  choice = $urandom_range(0, 9);

  // Leave out kills and port stalls while the book is quiet
  if (quiet_book && (choice == 3 || choice == 4 || choice == 7)) choice = 0;
  case (choice)
    0, 1, 2: begin
      changed = $urandom_range(1, 4);
      for (int unsigned n = 0; n < changed; n++) begin
        instrument = (stress_hot && n == 0) ? STRESS_HOT : $urandom_range(0, count - 1);
        limited = (stress_hot && instrument == STRESS_HOT) ||
            ($urandom_range(0, stress_hot ? 1 : 2) == 0);
        u_axi.stage(instrument, stress_record(limited));
      end
      u_axi.commit(commit_cycle);
      stress_commits++;
    end
    3, 4: begin
      u_sink.ready_permille = $urandom_range(300, 1000);
      u_axi.kill(1'b1, kill_cycle);
      u_sink.hold_low($urandom_range(0, 60));
      step($urandom_range(30, 300));
      stress_clear_kill();
      stress_kills++;
    end
    5: begin
      instrument = $urandom_range(0, count - 1);
      value = $urandom_range(0, 3000);
      if ($urandom_range(0, 1) == 0) value = -value;
      u_axi.pos_load(instrument, value);
      stress_loads++;
    end
    6: begin
      if ($urandom_range(0, 1) == 0) u_oe.fast_acks($urandom_range(1, 4), $urandom_range(5, 40));
      else u_oe.slow_acks($urandom_range(100, 300), $urandom_range(400, 1500));
      u_oe.reject_rates($urandom_range(0, 60), $urandom_range(0, 60));
    end
    7: begin
      u_sink.ready_permille = $urandom_range(200, 1000);
      u_sink.hold_low($urandom_range(10, 150));
    end
    default: begin
      if (stress_hot) begin
        u_axi.write_ok(REG_GLOBAL_RATE, 32'($urandom_range(32, 160)));
        u_axi.write_ok(REG_GLOBAL_DEPTH, 32'($urandom_range(2, 12)));
      end else begin
        u_sink.ready_permille = 1000;
      end
    end
  endcase
endtask

// Control actions at random times until the traffic stops
task automatic stress_control(input int unsigned count);
  while (!stress_stop) begin
    step($urandom_range(60, 400));
    if (!stress_stop) stress_action(count);
  end
endtask

// Settings of the mix
task automatic stress_settings(input mix_e mix, input int unsigned count);
  u_book.mix = mix;
  u_book.instrument_base = 0;
  u_book.instrument_count = count;
  u_book.hot_instrument = STRESS_HOT;
  u_book.odd_shape_permille = 50;
  u_book.stale_permille = 30;
  u_book.duplicate_permille = 30;
  u_book.gap_permille = 30;
  u_book.idle_permille = $urandom_range(100, 400);
  u_sink.ready_permille = 900;
  u_oe.fast_acks(2, 30);
  u_oe.reject_rates(20, 20);
  u_oe.mismatch_permille = 10;
  u_oe.ack_idle_permille = 50;
endtask

// Wait until no entry, request or ack has been seen for a while, settling the ports between
task automatic stress_settle(input longint idle = STRESS_IDLE);
  int unsigned rounds;
  u_oe.reject_rates(0, 0);
  u_oe.mismatch_permille = 0;
  u_oe.ack_idle_permille = 0;
  u_sink.ready_permille = 1000;
  rounds = 0;
  do begin
    settle(int'(idle));
    rounds++;
  end while (cycle - last_entry_cycle < idle && rounds < 200);
  if (cycle - last_entry_cycle < idle)
    fail($sformatf("entries still arrive after %0d settles", rounds));
  note($sformatf("idle since cycle %0d after %0d settles", last_entry_cycle, rounds));
endtask

// With the book stream quiet, fills, commits, loads and rejects go on for a while, so the final
// quotes of most instruments come from replays alone
task automatic stress_tail(input int unsigned count, input longint cycles);
  longint stop_at;
  stop_at = clock_count + cycles;
  stress_stop = 1'b0;
  note("quiet book, fills and commits go on");
  fork
    begin
      while (clock_count < stop_at) step();
      stress_stop = 1'b1;
    end
    stress_fills(40);
    while (!stress_stop) begin
      step($urandom_range(60, 300));
      if (!stress_stop) stress_action(count, 1'b1);
    end
  join
endtask

// Print every counter on one line
task automatic stress_print_counters();
  logic  [31:0] counters[COUNTERS];
  string        line;
  u_axi.read_counters(counters);
  line = "counters:";
  for (int c = 0; c < int'(COUNTERS); c++)
    line = {line, $sformatf(" %s %0d", COUNTER_NAMES[c], counters[c])};
  note(line);
endtask

// Clear the kill if a test left it set, run the quiet tail, then settle and check everything
// against the model
task automatic stress_finish(input int unsigned count = STRESS_INSTRUMENTS);
  if (sb.kill_in_effect()) stress_clear_kill();
  stress_tail(count, 3000);
  stress_settle();
  check_outcome_sum();
  sb.final_check_strict(cycle);
  note($sformatf("%0d sides live at the end", sb.live_count()));
  stress_print_counters();
  note($sformatf(
       "%0d replays, %0d commits, %0d kills, %0d loads, %0d large fills, %0d sign flips",
       replay_count,
       stress_commits,
       stress_kills,
       stress_loads,
       stress_big_fills,
       stress_flips
       ));
endtask

// Traffic of the mix with fills and control actions
task automatic stress_run(input mix_e mix, input int unsigned updates);
  stress_hot = (mix == MIX_HOT);
  stress_configure(STRESS_INSTRUMENTS);
  stress_settings(mix, STRESS_INSTRUMENTS);
  note($sformatf(
       "%0d instruments, %0d updates, %s",
       STRESS_INSTRUMENTS,
       updates,
       stress_hot ? "hot instrument with binding buckets" : "uniform"
       ));
  stress_stop = 1'b0;
  fork
    begin
      stress_books(updates);
      u_book.drain();
      stress_stop = 1'b1;
    end
    stress_fills(25);
    stress_control(STRESS_INSTRUMENTS);
  join
  note("traffic done");
  stress_finish();
endtask

// Uniform mix over 64 instruments
task automatic test_stress_mix();
  stress_run(MIX_UNIFORM, 11000);
endtask

// Half the traffic on one instrument whose bucket binds
task automatic test_stress_hot();
  stress_run(MIX_HOT, 8000);
endtask

// Acks in every cycle offset around an update or a replay of the same side. Both sides of one
// instrument have a request in flight with its ack held. The entry of the second computation is
// placed in cycle T, a book handshake or the one empty cycle in a stream of filler beats, and
// the bid's ack is released for cycle T + offset.
localparam int unsigned SWEEP_INSTRUMENT = 7;
localparam int unsigned SWEEP_FILLER = 900;

// Check that the bid's ack handshakes in the arranged cycle
task automatic sweep_watch_ack(input longint due, input int offset);
  while (clock_count < due) @(negedge clk);
  @(posedge clk);
  if (!(ack_valid && ack_ready && ack_data.instrument == INSTR_W'(SWEEP_INSTRUMENT) &&
        ack_data.side == SIDE_BID)) begin
    fail($sformatf("sweep offset %0d: the bid's ack was not taken in cycle %0d", offset, due));
  end
endtask

task automatic sweep_case(input int offset, input bit replay, input ack_status_e status,
                          ref int unsigned placed, input int book_offset = 0);
  longint target;
  longint target_cycle;
  longint fill_cycle;
  longint book_cycle;
  book_t  book;

  // Put a request in flight on both sides and hold their acks
  if (book_offset != 0) u_axi.pos_load(SWEEP_INSTRUMENT, 0);
  u_oe.auto_ack = 1'b0;
  u_book.mid_price[SWEEP_INSTRUMENT] += (offset % 2 == 0) ? 32'd9 : -32'd9;
  u_book.push(u_book.next_book(SWEEP_INSTRUMENT, SHAPE_NORMAL));
  step(40);
  void'(u_oe.release_ack(SWEEP_INSTRUMENT, SIDE_ASK, -1, 0));

  // Place the entry and the ack
  target = clock_count + (replay ? 120 : 60);
  if (!u_oe.release_ack(SWEEP_INSTRUMENT, SIDE_BID, int'(status), target + longint'(offset)))
    fail($sformatf("sweep offset %0d: no bid request held", offset));
  fork
    sweep_watch_ack(target + longint'(offset), offset);
  join_none
  if (replay) begin
    u_book.filler_start(SWEEP_FILLER, 64);
    step(4);
    u_fill.send(u_fill.make_fill(SWEEP_INSTRUMENT, SIDE_ASK, -3), fill_cycle);
    u_book.leave_empty(target);

    // A book update of the same instrument a few cycles before or after the replay
    if (book_offset != 0) begin
      while (clock_count < target + longint'(book_offset) - 1) step();
      u_book.push(u_book.next_book(SWEEP_INSTRUMENT, SHAPE_NORMAL));
    end
    while (clock_count < target + 30) step();
    u_book.filler_stop();
    target_cycle = target - (clock_count - cycle);
    for (int r = 0; r < sb.replays[SWEEP_INSTRUMENT].size(); r++) begin
      if (sb.replays[SWEEP_INSTRUMENT][r].cycle == target_cycle) placed++;
    end
  end else begin
    book = u_book.next_book(SWEEP_INSTRUMENT, SHAPE_NORMAL);
    while (clock_count < target - 1) step();
    u_book.send(book, book_cycle);
    if (book_cycle != target)
      fail($sformatf("sweep book taken in %0d, not %0d", book_cycle, target));
  end

  // Release anything still held, then settle and check
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  stress_settle(150);
  sb.final_check_strict(cycle);
endtask

// Send a fill that handshakes in a given cycle of an idle fill stream
task automatic fill_at(input fill_t fill, input longint target);
  longint handshake;
  while (clock_count < target - 1) step();
  u_fill.send(fill, handshake);
  if (handshake != target) fail($sformatf("fill taken in %0d, not %0d", handshake, target));
endtask

// The bid is in flight when a fill takes the position past the soft limit, and its ack lands
// around the limit pull. The bid must end cancelled whatever the order.
task automatic sweep_pull_case(input int offset, input ack_status_e status);
  longint target;
  u_axi.pos_load(SWEEP_INSTRUMENT, 0);
  u_oe.auto_ack = 1'b0;
  u_book.mid_price[SWEEP_INSTRUMENT] += (offset % 2 == 0) ? 32'd9 : -32'd9;
  u_book.push(u_book.next_book(SWEEP_INSTRUMENT, SHAPE_NORMAL));
  step(40);
  void'(u_oe.release_ack(SWEEP_INSTRUMENT, SIDE_ASK, -1, 0));
  target = clock_count + 30;
  if (!u_oe.release_ack(SWEEP_INSTRUMENT, SIDE_BID, int'(status), target + longint'(offset)))
    fail($sformatf("pull sweep offset %0d: no bid request held", offset));
  fork
    sweep_watch_ack(target + longint'(offset), offset);
  join_none
  fill_at(u_fill.make_fill(SWEEP_INSTRUMENT, SIDE_BID, 450), target);
  step(40);
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  stress_settle(150);
  sb.final_check_strict(cycle);
  if (sb.side_live(SWEEP_INSTRUMENT, SIDE_BID))
    fail($sformatf("pull sweep offset %0d: bid live past the soft limit", offset));
endtask

task automatic test_stress_ack_sweep();
  record_t     rec;
  int unsigned placed;
  int unsigned cases;
  ack_status_e status;
  rec = default_record();
  rec.base_size = 200;
  configure_one(SWEEP_INSTRUMENT, rec);
  u_oe.fast_acks(1, 1);
  u_book.idle_permille = 0;
  quote_book(SWEEP_INSTRUMENT, 32'd8000, REQ_NEW, REQ_NEW, "sweep start", scratch_book);
  settle();
  placed = 0;
  cases  = 0;
  for (int replay = 0; replay < 2; replay++) begin
    for (int offset = -4; offset <= 26; offset++) begin
      status = ack_status_e'($urandom_range(0, 3));
      sweep_case(offset, replay != 0, status, placed);
      cases++;
      if (offset % 10 == 0) begin
        note($sformatf(
             "%s sweep at offset %0d, %0d cases, %0d replays placed",
             (replay != 0) ? "replay" : "update",
             offset,
             cases,
             placed
             ));
      end
    end
  end
  for (int offset = -5; offset <= 8; offset++) begin
    sweep_pull_case(offset, ack_status_e'($urandom_range(0, 3)));
    cases++;
  end

  // A replay with a book update of its instrument from 8 cycles before to 3 after it
  for (int book_offset = -8; book_offset <= 3; book_offset++) begin
    if (book_offset == 0) continue;
    sweep_case($urandom_range(0, 26), 1'b1, ack_status_e'($urandom_range(0, 3)), placed,
               book_offset);
    cases++;
  end
  note($sformatf("%0d cases, %0d replays entered in their arranged cycle", cases, placed));
  if (placed < 20) fail("too few replays entered in their arranged empty cycle");
  check_outcome_sum();
endtask

// A register write that aims to handshake in a given cycle. How far ahead the master must
// start depends on the order in which processes wake, so the lead is learned from each write
// and the caller checks the returned handshake cycle.
longint write_lead = 2;

task automatic write_at(input logic [11:0] address, input logic [31:0] data, input longint target,
                        output longint handshake);
  while (clock_count < target - write_lead) step();
  u_axi.write_ok(address, data);
  handshake = u_axi.last_write_cycle;
  if (handshake != target && handshake - target <= 3 && target - handshake <= 3)
    write_lead += handshake - target;
endtask

// Commits and kills that meet a replay or an update of one instrument in every nearby cycle
task automatic test_stress_meet_sweep();
  record_t     rec;
  longint      target;
  longint      target_cycle;
  longint      handshake;
  longint      fill_cycle;
  book_t       book;
  int unsigned placed;
  int unsigned cases;

  rec = default_record();
  rec.base_size = 200;
  configure_one(SWEEP_INSTRUMENT, rec);
  u_oe.fast_acks(1, 3);
  u_book.idle_permille = 0;
  quote_book(SWEEP_INSTRUMENT, 32'd8000, REQ_NEW, REQ_NEW, "sweep start", scratch_book);
  settle();
  placed = 0;
  cases  = 0;

  // Learn the lead with a write that changes nothing
  write_at(REG_GLOBAL_RATE, 32'd0, clock_count + 10, handshake);
  write_at(REG_GLOBAL_RATE, 32'd0, clock_count + 10, handshake);

  // Commit in cycles T-3 to T+3 of a replay entering in T, with a record that moves the quote
  for (int offset = -3; offset <= 3; offset++) begin
    rec.half_spread = ((offset % 2 == 0) ? 32'd2 : 32'd5) << 16;
    u_axi.stage(SWEEP_INSTRUMENT, rec);
    u_book.filler_start(SWEEP_FILLER, 64);
    step(4);
    u_fill.send(u_fill.make_fill(SWEEP_INSTRUMENT, SIDE_ASK, -3), fill_cycle);
    target = clock_count + 120;
    u_book.leave_empty(target);
    write_at(REG_COMMIT, 32'd1, target + longint'(offset), handshake);
    while (clock_count < target + 30) step();
    u_book.filler_stop();
    target_cycle = target - (clock_count - cycle);
    for (int r = 0; r < sb.replays[SWEEP_INSTRUMENT].size(); r++) begin
      if (sb.replays[SWEEP_INSTRUMENT][r].cycle == target_cycle &&
          handshake == target + longint'(offset))
        placed++;
    end
    if (sb.verbose > 0)
      note($sformatf(
           "commit offset %0d: empty cycle %0d, commit in %0d, aimed at %0d",
           offset,
           target_cycle,
           handshake - (clock_count - cycle),
           target_cycle + longint'(offset)
           ));
    stress_settle(150);
    sb.final_check_strict(cycle);
    cases++;
  end
  note($sformatf("commit sweep: %0d of %0d cases placed exactly", placed, cases));
  if (placed < 4) fail("too few commits met their replay in the arranged cycle");

  // Kill in cycles T+15 to T+26 of an update entering in T, around its resolution in T+21
  placed = 0;
  for (int offset = 15; offset <= 26; offset++) begin
    u_book.mid_price[SWEEP_INSTRUMENT] += (offset % 2 == 0) ? 32'd9 : -32'd9;
    book   = u_book.next_book(SWEEP_INSTRUMENT, SHAPE_NORMAL);
    target = clock_count + 10;
    fork
      begin
        longint book_cycle;
        while (clock_count < target - 1) step();
        u_book.send(book, book_cycle);
      end
      write_at(REG_KILL, 32'd1, target + longint'(offset), handshake);
    join
    if (handshake == target + longint'(offset)) placed++;
    step(60);
    stress_clear_kill();
    stress_settle(150);
    sb.final_check_strict(cycle);

    // Quote again for the next case
    book = u_book.next_book(SWEEP_INSTRUMENT, SHAPE_NORMAL);
    u_book.push(book);
    stress_settle(150);
    sb.final_check_strict(cycle);
    cases++;
  end
  note($sformatf("kill sweep: %0d of 12 kills placed exactly", placed));
  if (placed < 6) fail("too few kills met their update in the arranged cycle");
  check_outcome_sum();
endtask

// A beat in every cycle on other instruments holds replays off. Fills and commits during it
// must leave their instruments without live quotes within the starvation bound, and the
// replays that follow once the stream pauses must quote again.
task automatic test_stress_starve();
  longint      triggered    [int unsigned];
  longint      filler_end;
  longint      commit_cycle;
  int unsigned instrument;
  int unsigned checked;
  record_t     rec;

  stress_hot = 1'b0;
  for (int unsigned i = 0; i < 32; i++) u_axi.stage(i, random_record_unlimited());
  commit_now();
  stress_settings(MIX_UNIFORM, 32);
  u_book.stale_permille = 0;
  u_book.duplicate_permille = 0;
  u_book.idle_permille = 0;
  u_book.odd_shape_permille = 0;
  u_oe.reject_rates(0, 0);
  u_oe.mismatch_permille = 0;
  u_oe.ack_idle_permille = 0;
  u_oe.fast_acks(2, 20);
  u_sink.ready_permille = 1000;
  for (int unsigned i = 0; i < 32; i++) u_book.push(u_book.next_book(i, SHAPE_NORMAL));
  settle();
  note($sformatf("%0d sides live before the filler", sb.live_count()));

  // Fill and commit under a full stream
  u_book.filler_start(SWEEP_FILLER, 64);
  for (int n = 0; n < 24; n++) begin
    step($urandom_range(20, 80));
    instrument = $urandom_range(0, 31);
    if (n % 6 == 5) begin
      rec = random_record_unlimited();
      u_axi.stage(instrument, rec);
      u_axi.commit(commit_cycle);
    end else begin
      u_fill.push(u_fill.make_fill(instrument, side_e'($urandom_range(0, 1)), $urandom_range(1, 40)
                  ));
    end
    if (!triggered.exists(instrument)) triggered[instrument] = clock_count;
  end
  filler_end = clock_count + 1100;
  while (clock_count < filler_end) step();

  // Every triggered instrument has lost its quotes
  checked = 0;
  foreach (triggered[i]) begin
    for (int s = 0; s < 2; s++) begin
      if (sb.side_live(i, side_e'(s)) && !sb.sides[i][s].in_flight) begin
        fail($sformatf(
             "instrument %0d %s still live %0d cycles after its replay was asked for",
             i,
             side_name(
                 side_e'(s)
             ),
             clock_count - triggered[i]
             ));
      end
    end
    checked++;
  end
  note($sformatf("%0d starved instruments checked, %0d sides live", checked, sb.live_count()));
  u_book.filler_stop();
  stress_finish(32);
endtask

// Reset in the middle of the mix, with a transfer held on every port through the reset, each
// taken in the first cycle its ready is high
task automatic test_stress_reset();
  ack_t          ack;
  logic   [31:0] value;
  logic   [ 1:0] read_resp;
  logic   [ 1:0] write_resp;
  longint        first_ready    [6];
  longint        first_handshake[6];
  longint        ready_cycle    [6];

  ready_cycle = '{2049, 2050, 2050, 2051, 2051, 2050};
  stress_hot  = 1'b0;
  stress_configure(STRESS_INSTRUMENTS);
  stress_settings(MIX_UNIFORM, STRESS_INSTRUMENTS);
  stress_stop = 1'b0;
  fork
    stress_books(100000);
    stress_fills(25);
  join_none
  for (int n = $urandom_range(3, 8); n > 0; n--) begin
    step($urandom_range(150, 500));
    stress_action(STRESS_INSTRUMENTS);
  end
  step($urandom_range(0, 40));

  // Reset with the traffic running
  note("reset asserted in mid-traffic");
  @(negedge clk);
  rst_ni = 1'b0;
  step(2);
  u_oe.reset_with_engine = 1'b0;
  u_fill.push(u_fill.make_fill(3, SIDE_BID, 7));
  ack = '0;
  ack.slot = 9;
  ack.instrument = 4;
  ack.side = SIDE_ASK;
  ack.status = ACK_ACCEPTED;
  u_oe.queue_ack(ack, 0, 1'b1);
  fork
    u_axi.read(REG_GENERATION, value, read_resp);
    u_axi.write(REG_GLOBAL_RATE, 32'd0, write_resp);
  join_none
  step($urandom_range(3, 9));
  rst_ni = 1'b1;

  for (int p = 0; p < 6; p++) begin
    first_ready[p] = -1;
    first_handshake[p] = -1;
  end
  for (int n = 0; n < 4000; n++) begin
    @(posedge clk);
    first_ready[0] = first_seen(first_ready[0], book_ready);
    first_ready[1] = first_seen(first_ready[1], fill_ready);
    first_ready[2] = first_seen(first_ready[2], ack_ready);
    first_ready[3] = first_seen(first_ready[3], awready);
    first_ready[4] = first_seen(first_ready[4], wready);
    first_ready[5] = first_seen(first_ready[5], arready);
    first_handshake[0] = first_seen(first_handshake[0], book_ready && book_valid);
    first_handshake[1] = first_seen(first_handshake[1], fill_ready && fill_valid);
    first_handshake[2] = first_seen(first_handshake[2], ack_ready && ack_valid);
    first_handshake[3] = first_seen(first_handshake[3], awready && awvalid);
    first_handshake[4] = first_seen(first_handshake[4], wready && wvalid);
    first_handshake[5] = first_seen(first_handshake[5], arready && arvalid);
    if (first_handshake[0] >= 0 && first_handshake[1] >= 0 && first_handshake[2] >= 0 &&
        first_handshake[3] >= 0 && first_handshake[5] >= 0)
      break;
  end
  wait_ready();
  u_oe.reset_with_engine = 1'b1;
  for (int p = 0; p < 6; p++) begin
    note($sformatf(
         "port %0d: first ready in cycle %0d, first handshake in cycle %0d",
         p,
         first_ready[p],
         first_handshake[p]
         ));
    if (first_handshake[p] != first_ready[p] || first_ready[p] != ready_cycle[p]) begin
      fail($sformatf(
           "port %0d: first handshake %0d, first ready %0d, specified %0d",
           p,
           first_handshake[p],
           first_ready[p],
           ready_cycle[p]
           ));
    end
  end
  step(4);
  if (read_resp != 2'b00 || value != 32'd0)
    fail($sformatf("GENERATION read through reset gave %0d, response %0d", value, read_resp));
  if (write_resp != 2'b00) fail($sformatf("write through reset answered %0d", write_resp));

  // Restore records of half the set and carry on with the mix, the rest in mode off
  stress_configure(STRESS_INSTRUMENTS / 2);
  note("records restored after the reset");
  for (int n = $urandom_range(3, 6); n > 0; n--) begin
    step($urandom_range(150, 500));
    stress_action(STRESS_INSTRUMENTS);
  end
  stress_stop = 1'b1;
  wait fork;
  u_book.drain();
  note("traffic done");
  stress_finish();
endtask

`TMQ_TEST("stress_mix", test_stress_mix)
`TMQ_TEST("stress_hot", test_stress_hot)
`TMQ_TEST("stress_ack_sweep", test_stress_ack_sweep)
`TMQ_TEST("stress_reset", test_stress_reset)
`TMQ_TEST("stress_meet_sweep", test_stress_meet_sweep)
`TMQ_TEST("stress_starve", test_stress_starve)
