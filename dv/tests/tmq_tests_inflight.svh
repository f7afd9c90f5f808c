// Directed tests of the per-side in-flight tracking

// Pull's cancel after the fill with no other side owed and the port idle: owed from f+4, the
// chunk visited within 32 cycles, tried two cycles later and valid two cycles after that
localparam longint PULL_QUIET_FIRST = 4 + 2 + 2;
localparam longint PULL_QUIET_LAST = 4 + 31 + 2 + 2;

// The same with the port busy and up to 64 sides owed elsewhere: one sweep of 32 visits plus
// 64 picks, a second chunk of 64 picks, the try and the 16-cycle release guard
localparam longint PULL_CANCEL_LIMIT = 3 + 32 + 64 + 64 + 2 + 16 + 3;

// Starvation bound after the replay bit is set in f+2
localparam longint STARVED_CANCEL_LIMIT = 2 + 1024 + 16 + 3;

// A cancel of the ack path leaves within the release guard once the ack is applied
localparam longint RELEASE_LIMIT = 2 + 16 + 3;

// Every instrument in one list
function automatic void all_instruments(ref int unsigned instruments[$]);
  instruments.delete();
  for (int i = 0; i < 1024; i++) instruments.push_back(i);
endfunction

// Quote every listed instrument from nothing, one update every other cycle, and check that
// both sides rest at order entry
task automatic quote_all_sides(input int unsigned instruments[$]);
  int    missing;
  book_t book;
  foreach (instruments[n]) begin
    book = u_book.next_book(instruments[n], SHAPE_NORMAL);
    last_book[instruments[n]] = book;
    u_book.push(book);
    step(2);
  end
  settle();
  settle();
  missing = 0;
  foreach (instruments[n]) begin
    for (int s = 0; s < 2; s++) begin
      if (!u_oe.book_orders[instruments[n]][s].live) missing++;
    end
  end
  note($sformatf("%0d sides live, %0d missing", 2 * instruments.size() - missing, missing));
  if (missing != 0) fail($sformatf("%0d sides not live after quoting every instrument", missing));
endtask

// Count a side's requests of one kind from a mark
function automatic int count_requests(int mark, int unsigned instrument, side_e side,
                                      req_kind_e kind);
  int count;
  count = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument == INSTR_W'(instrument) && u_sink.log[n].req.side == side &&
        u_sink.log[n].req.kind == kind) begin
      count++;
    end
  end
  return count;
endfunction

// Read several counters into a map by index
task automatic read_counter_set(input int indices[$], ref logic [31:0] values[int]);
  logic [31:0] value;
  foreach (indices[n]) begin
    read_counter(indices[n], value);
    values[indices[n]] = value;
  end
endtask

// Output budget rebuilt from the port, with the port ready in every cycle. A direct request
// is issued at u+21 of its update and sits in the direct queue until the cycle before its beat
// is valid. Release-queue cancels carry sequence 0, and the starvation guard can only be on
// near one of their beats. Counts, for resolutions in [first, last], the updates whose first
// request the budget blocked and the sides it blocked, and the issues it should not have
// allowed.
task automatic budget_account(input int mark, input longint first, input longint last,
                              output int first_blocked, output int sides_blocked,
                              output int violations, output int unmatched,
                              output longint worst_latency_seen);
  int     queued      [];
  int     queued_last [];
  int     issued      [];
  bit     guard       [];
  int     span;
  longint issue;
  longint valid;
  longint key;
  int     q;
  int     s_term;
  int     g_term;

  span = int'(last - first + 1);
  queued = new[span];
  queued_last = new[span];
  issued = new[span];
  guard = new[span];
  foreach (queued[t]) begin
    queued[t] = 0;
    queued_last[t] = 0;
    issued[t] = 0;
    guard[t] = 1'b0;
  end
  unmatched = 0;
  worst_latency_seen = -1;

  for (int n = mark; n < u_sink.log.size(); n++) begin
    valid = u_sink.log[n].valid_cycle;
    if (u_sink.log[n].req.kind == REQ_CANCEL && u_sink.log[n].req.seq_num == 0) begin
      for (longint t = valid - 4; t <= valid + 2; t++) begin
        if (t >= first && t <= last) guard[t-first] = 1'b1;
      end
      continue;
    end
    key = update_key(u_sink.log[n].req.instrument, u_sink.log[n].req.seq_num);
    if (!book_cycle_of.exists(key)) begin
      unmatched++;
      continue;
    end
    issue = book_cycle_of[key] + longint'(STAGE_RESOLVE);
    if (issue >= first && issue <= last) begin
      issued[issue-first]++;
      if (valid - book_cycle_of[key] > worst_latency_seen) begin
        worst_latency_seen = valid - book_cycle_of[key];
      end
    end
    for (longint t = issue + 1; t <= valid - 1; t++) begin
      if (t >= first && t <= last) begin
        queued[t-first]++;
        if (issue == t - 1) queued_last[t-first]++;
      end
    end
  end

  first_blocked = 0;
  sides_blocked = 0;
  violations = 0;
  for (int t = 0; t < span; t++) begin
    q = queued[t];
    s_term = (q == 0 || (q == 1 && queued_last[t] == 1)) ? 1 : 0;
    g_term = guard[t] ? 1 : 0;
    if (issued[t] > 0 && q + issued[t] - 1 + s_term > 2) violations++;
    if (issued[t] == 0 && q + s_term + g_term >= 3) first_blocked++;
    if (issued[t] < 2 && q + issued[t] + s_term + g_term >= 3) sides_blocked += 2 - issued[t];
  end
endtask

// All 1,024 instruments quoting at one update per cycle with acks 2,000 to 6,000 cycles late
task automatic inflight_sustained(input mix_e mix);
  int unsigned        instruments  [$];
  record_t            rec;
  int                 indices      [$];
  logic        [31:0] base         [int];
  logic        [31:0] after        [int];
  longint             start_count;
  longint             start_cycle;
  longint             base_cycle;
  longint             end_cycle;
  longint             updates;
  longint             cycles;
  longint             worst;
  int                 mark;
  int                 peak;
  int                 first_blocked;
  int                 sides_blocked;
  int                 violations;
  int                 unmatched;
  logic        [31:0] throttled;
  logic        [31:0] owed;

  // Stage every instrument with unlimited buckets
  rec = default_record();
  all_instruments(instruments);
  note("staging 1,024 records");
  configure(instruments, rec);
  u_axi.write_ok(REG_GLOBAL_DEPTH, 32'd0);
  note("records committed, buckets unlimited");

  // Slow acks from the first request on
  u_oe.slow_acks(2000, 6000);
  u_sink.ready_permille = 1000;
  u_book.mix = mix;
  u_book.instrument_base = 0;
  u_book.instrument_count = 1024;
  u_book.hot_instrument = 64;
  u_book.odd_shape_permille = 0;
  u_book.random_traffic(16);
  step(4);
  watch_book_ready = 1'b1;
  indices = '{
      CNT_QUOTED,
      CNT_IN_FLIGHT,
      CNT_UNCHANGED,
      CNT_THROTTLED,
      CNT_OWED,
      CNT_REPLAYS,
      CNT_STARVED,
      CNT_RELEASED
  };

  // Warm up until acks return, then measure a steady window
  start_count = u_book.accepted;
  start_cycle = clock_count;
  u_book.stream_traffic(8000);
  note("warm-up done, measuring");
  u_oe.restart_peak();
  mark = u_sink.log.size();
  fork
    u_book.stream_traffic(40000);
    begin
      step(20);
      base_cycle = clock_count;
      read_counter_set(indices, base);
      step(38000);
      end_cycle = clock_count;
      read_counter_set(indices, after);
    end
  join
  u_book.drain();
  updates = u_book.accepted - start_count;
  cycles = clock_count - start_cycle;
  watch_book_ready = 1'b0;
  peak = int'(u_oe.peak_unacked());
  note($sformatf("%0d updates in %0d cycles", updates, cycles));
  if (updates + 4 < cycles) fail("the book stream fell below one update per cycle");
  $display("INFLIGHT peak unacked %0d", peak);
  if (peak <= 256) fail($sformatf("peak of %0d unacknowledged requests, expected far above 60",
                                  peak));

  // Account for every throttled and owed decision by the output budget
  budget_account(mark, base_cycle - 40, end_cycle + 40, first_blocked, sides_blocked, violations,
                 unmatched, worst);
  throttled = after[CNT_THROTTLED] - base[CNT_THROTTLED];
  owed = after[CNT_OWED] - base[CNT_OWED];
  foreach (indices[n]) begin
    note($sformatf("  %s moved by %0d", COUNTER_NAMES[indices[n]],
                   after[indices[n]] - base[indices[n]]));
  end
  note($sformatf("budget: %0d updates blocked at their first request, %0d sides blocked",
                 first_blocked, sides_blocked));
  note($sformatf("direct requests: worst latency %0d, %0d without a book update", worst,
                 unmatched));
  if (violations != 0) fail($sformatf("%0d resolutions issued beyond the output budget",
                                      violations));
  if (throttled > 32'(first_blocked)) begin
    fail($sformatf("%0d throttled updates, the budget blocks only %0d", throttled, first_blocked));
  end
  if (owed > 32'(sides_blocked)) begin
    fail($sformatf("%0d owed cancels, the budget blocks only %0d sides", owed, sides_blocked));
  end
  if (worst > longint'(LATENCY_LIMIT)) fail($sformatf("a direct request took %0d cycles", worst));

  // Let the acks return, then every quote must follow the model
  u_oe.fast_acks();
  settle();
  settle();
  u_book.mix = MIX_UNIFORM;
  refresh_and_check(instruments);
  check_outcome_sum();
  sb.final_check(cycle);
endtask

// Uniform traffic over 1,024 instruments
task automatic test_inflight_sustained_uniform();
  inflight_sustained(MIX_UNIFORM);
endtask

// Half the traffic on one instrument
task automatic test_inflight_sustained_hot();
  inflight_sustained(MIX_HOT);
endtask

// Direct requests of fresh updates at one update per cycle, measured and counted
task automatic latency_phase(input int unsigned first, input int unsigned count,
                             input bit move, input string what, inout longint overall);
  int     mark;
  int     counted;
  longint worst;
  mark = u_sink.log.size();
  for (int unsigned i = first; i < first + count; i++) begin
    if (move) u_book.mid_price[i] += 50;
    u_book.push(u_book.next_book(i, SHAPE_NORMAL));
    u_book.push(make_book(1023, u_book.take_sequence(1023), SHAPE_EMPTY, 32'd1000));
  end
  u_book.drain();
  step(40);
  worst = worst_latency(mark, counted);
  if (worst > overall) overall = worst;
  note($sformatf("%s: %0d requests, worst latency %0d cycles, %0d unacked", what, counted, worst,
                 u_oe.unacked));
  if (counted != 2 * int'(count)) begin
    fail($sformatf("%s: %0d requests, expected %0d", what, counted, 2 * count));
  end
  if (worst > longint'(LATENCY_LIMIT)) begin
    fail($sformatf("%s: worst latency %0d exceeds %0d", what, worst, LATENCY_LIMIT));
  end
endtask

// The 24-cycle latency with hundreds of requests unacknowledged
task automatic test_inflight_latency_slow_acks();
  int unsigned instruments[$];
  record_t     rec;
  longint      overall;
  int          waited;
  bit          busy;

  rec = default_record();
  for (int i = 0; i < 400; i++) instruments.push_back(i);
  configure(instruments, rec);
  u_oe.slow_acks(2000, 6000);
  u_oe.restart_peak();
  overall = -1;

  // News on 200 instruments, then 200 more while the first are unacked
  latency_phase(0, 200, 1'b0, "news on 0 to 199", overall);
  latency_phase(200, 200, 1'b0, "news on 200 to 399 behind 400 unacked", overall);
  if (u_oe.peak_unacked() < 800) begin
    fail($sformatf("peak of %0d unacknowledged requests, expected 800", u_oe.peak_unacked()));
  end

  // Replaces once the first acks are back, with the later news still unacked
  waited = 0;
  do begin
    step(100);
    waited += 100;
    busy = 1'b0;
    for (int i = 0; i < 200; i++) busy |= u_oe.in_flight[i][0] | u_oe.in_flight[i][1];
  end while (busy && waited < 10000);
  if (busy) fail("acks of the first news did not return");
  latency_phase(0, 200, 1'b1, "replaces on 0 to 199", overall);
  $display("LATENCY worst %0d cycles with %0d unacked at the peak", overall, u_oe.peak_unacked());

  u_oe.fast_acks();
  settle();
  refresh_and_check(instruments);
  check_outcome_sum();
  sb.final_check(cycle);
endtask

// Kill of 2,048 live quotes with hundreds of replaces unacked and the request port stalling
task automatic test_kill_many_live();
  int unsigned        instruments [$];
  record_t            rec;
  longint             kill_cycle;
  longint             clear_cycle;
  longint             drained_cycle;
  logic        [31:0] status;
  int                 mark;
  int                 late;
  int                 uncancelled;
  int                 live_left;
  int                 in_flight_left;
  int                 polls;
  int                 cancels     [1024] [2];
  logic        [31:0] killed_before;
  logic        [31:0] killed_after;

  rec = default_record();
  all_instruments(instruments);
  note("staging 1,024 records");
  configure(instruments, rec);
  u_oe.fast_acks();
  quote_all_sides(instruments);

  // Hundreds of replaces unacked
  u_oe.slow_acks(2000, 6000);
  for (int i = 0; i < 300; i++) begin
    u_book.mid_price[i * 3] += 50;
    u_book.push(u_book.next_book(i * 3, SHAPE_NORMAL));
    step(2);
  end
  u_book.drain();
  step(40);
  note($sformatf("%0d requests unacked at the kill", u_oe.unacked));
  if (u_oe.unacked < 200) fail("fewer than 200 requests unacked at the kill");

  // Kill with the port stalling and the book busy
  read_counter(CNT_KILLED, killed_before);
  mark = u_sink.log.size();
  u_sink.ready_permille = 300;
  u_sink.hold_low(40);
  u_book.instrument_base = 0;
  u_book.instrument_count = 1024;
  fork
    u_book.stream_traffic(3000);
    u_axi.kill(1'b1, kill_cycle);
  join
  note($sformatf("kill written in cycle %0d", kill_cycle - reset_base));
  step(500);

  // Clear it early and wait for the drain
  u_axi.kill(1'b0, clear_cycle);
  polls = 0;
  do begin
    u_axi.read_ok(REG_STATUS, status);
    polls++;
  end while (status[STATUS_KILL_DRAINING] && polls < 20000);
  drained_cycle = clock_count;
  if (status[STATUS_KILL_DRAINING]) fail("kill still draining after 20,000 polls");
  note($sformatf("kill drained %0d cycles after the write", drained_cycle - kill_cycle));
  $display("KILL drained %0d cycles after the write", drained_cycle - kill_cycle);
  read_counter(CNT_KILLED, killed_after);
  if (killed_after - killed_before < 2900) begin
    fail($sformatf("%0d decisions killed during a stream of 3,000 updates",
                   killed_after - killed_before));
  end

  // Nothing live or in flight at order entry once drained
  live_left = 0;
  in_flight_left = 0;
  for (int i = 0; i < 1024; i++) begin
    for (int s = 0; s < 2; s++) begin
      if (u_oe.book_orders[i][s].live) live_left++;
      if (u_oe.in_flight[i][s]) in_flight_left++;
      cancels[i][s] = 0;
    end
  end
  if (live_left != 0) fail($sformatf("%0d sides live at order entry once drained", live_left));
  if (in_flight_left != 0) begin
    fail($sformatf("%0d sides in flight at order entry once drained", in_flight_left));
  end

  // Every side cancelled, and no quote 4 or more cycles after the kill
  late = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.kind == REQ_CANCEL) begin
      cancels[u_sink.log[n].req.instrument][u_sink.log[n].req.side]++;
    end else if (u_sink.log[n].valid_cycle >= kill_cycle + 4 &&
                 u_sink.log[n].valid_cycle < drained_cycle - 8) begin
      late++;
      if (late <= 5) begin
        fail($sformatf("%s valid %0d cycles after the kill", req_text(u_sink.log[n].req),
                       u_sink.log[n].valid_cycle - kill_cycle));
      end
    end
  end
  uncancelled = 0;
  for (int i = 0; i < 1024; i++) begin
    for (int s = 0; s < 2; s++) if (cancels[i][s] == 0) uncancelled++;
  end
  note($sformatf("%0d requests under the kill, %0d quotes late, %0d sides never cancelled",
                 u_sink.log.size() - mark, late, uncancelled));
  if (late > 5) fail($sformatf("%0d quotes valid 4 or more cycles after the kill", late));
  if (uncancelled != 0) fail($sformatf("%0d sides got no cancel", uncancelled));

  // Quoting resumes
  u_sink.ready_permille = 1000;
  u_oe.fast_acks();
  settle();
  refresh_and_check(instruments);
  check_outcome_sum();
  sb.final_check(cycle);
endtask

// One bid move held at order entry, answered with a status at an offset from the next update
task automatic ack_window_case(input int unsigned instrument, input record_t rec,
                               input ack_status_e status, input int offset, inout logic [31:0] mid,
                               inout int early_seen, inout int late_seen);
  book_t              book;
  longint             update_cycle;
  longint             ack_cycle;
  longint             acks_before;
  int                 mark;
  int                 found;
  bit                 early;
  int                 indices    [$];
  logic        [31:0] base       [int];
  logic        [31:0] after      [int];
  req_kind_e          kind;
  bit                 enable;
  logic        [31:0] price;
  logic        [31:0] quantity;
  string              what;
  int                 waited;

  indices = '{CNT_QUOTED, CNT_IN_FLIGHT, CNT_UNCHANGED, CNT_REPLAYS, CNT_REJECTED};

  // Replace held at order entry
  u_oe.auto_ack = 1'b0;
  mid += 40;
  quote_book(instrument, mid, REQ_REPLACE, REQ_NONE, "held move", scratch_book);
  read_counter_set(indices, base);

  // Next move, with the ack handshaked at the offset
  mid += 40;
  book = make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL, mid);
  last_book[instrument] = book;
  mark = u_sink.log.size();
  acks_before = u_oe.acks_sent;
  u_book.send(book, update_cycle);
  if (!u_oe.release_ack(instrument, SIDE_BID, int'(status), update_cycle + longint'(offset))) begin
    fail("no held bid ack");
  end
  waited = 0;
  while (u_oe.acks_sent == acks_before && waited < 100) begin
    step();
    waited++;
  end
  ack_cycle = u_oe.last_ack_cycle;
  u_oe.auto_ack = 1'b1;
  settle(60);
  read_counter_set(indices, after);

  // Exactly one bid request with the update's quote, direct only when the ack came first
  early = ack_cycle + 2 <= update_cycle + longint'(STAGE_RESOLVE);
  if (early) early_seen++;
  else late_seen++;
  what = $sformatf("status %0d, ack at u+%0d", status, ack_cycle - update_cycle);
  kind = (status == ACK_REJECT_UNKNOWN) ? REQ_NEW : REQ_REPLACE;
  model_side(book, rec, tb_position[instrument], SIDE_BID, enable, price, quantity);
  found = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument != INSTR_W'(instrument)) continue;
    found++;
    expect_request(u_sink.log[n], kind, SIDE_BID, instrument, price, quantity, what);
    if (u_sink.log[n].req.seq_num != book.seq_num[REQ_SEQ_W-1:0]) begin
      fail($sformatf("%s: request carries sequence %0d", what, u_sink.log[n].req.seq_num));
    end
    if (early != (u_sink.log[n].valid_cycle <= update_cycle + longint'(LATENCY_LIMIT))) begin
      fail($sformatf("%s: request valid at u+%0d, expected %s", what,
                     u_sink.log[n].valid_cycle - update_cycle,
                     early ? "directly" : "from a replay"));
    end
  end
  if (found != 1) fail($sformatf("%s: %0d requests, expected 1", what, found));

  // Outcomes of the update and of the replay
  if (after[CNT_QUOTED] - base[CNT_QUOTED] != 1) begin
    fail($sformatf("%s: quoted moved by %0d, expected 1", what,
                   after[CNT_QUOTED] - base[CNT_QUOTED]));
  end
  if (after[CNT_IN_FLIGHT] - base[CNT_IN_FLIGHT] != (early ? 0 : 1)) begin
    fail($sformatf("%s: in flight moved by %0d", what,
                   after[CNT_IN_FLIGHT] - base[CNT_IN_FLIGHT]));
  end
  if (after[CNT_REPLAYS] - base[CNT_REPLAYS] != ((early && status == ACK_ACCEPTED) ? 0 : 1)) begin
    fail($sformatf("%s: replays moved by %0d", what, after[CNT_REPLAYS] - base[CNT_REPLAYS]));
  end
  if (after[CNT_REJECTED] - base[CNT_REJECTED] != ((status == ACK_ACCEPTED) ? 0 : 1)) begin
    fail($sformatf("%s: rejected moved by %0d", what, after[CNT_REJECTED] - base[CNT_REJECTED]));
  end
  check_resting(instrument, book, rec, tb_position[instrument], what);
  note($sformatf("%s: checked", what));
endtask

// One move met by a fill of one side at an offset from its handshake
task automatic fill_window_case(input int unsigned instrument, input record_t rec,
                                input int delay, input side_e side, inout logic [31:0] mid,
                                output int offset);
  book_t          book;
  longint         update_cycle;
  longint         fill_cycle;
  int             mark;
  int             direct;
  int             after_fill;
  bit             in_window;
  logic    [31:0] position_before;
  logic    [31:0] position_after;
  string          what;

  mid += 40;
  book = make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL, mid);
  last_book[instrument] = book;
  read_counter(CNT_POSITION, position_before);
  mark = u_sink.log.size();
  fork
    u_book.send(book, update_cycle);
    begin
      step(delay);
      void'(u_oe.fill_order(instrument, side, 10));
      u_fill.send(u_fill.make_fill(instrument, side, (side == SIDE_BID) ? 10 : -10), fill_cycle);
    end
  join
  offset = int'(fill_cycle - update_cycle);
  settle(60);
  read_counter(CNT_POSITION, position_after);

  // Direct requests only outside the fill window, and the filled side requoted after the fill
  in_window = offset >= 1 && offset <= 19;
  what = $sformatf("%s fill at u+%0d", side_name(side), offset);
  direct = 0;
  after_fill = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument != INSTR_W'(instrument)) continue;
    if (u_sink.log[n].valid_cycle <= update_cycle + longint'(LATENCY_LIMIT)) direct++;
    if (u_sink.log[n].req.side == side && u_sink.log[n].valid_cycle > fill_cycle + 2) after_fill++;
  end
  if (in_window && direct != 0) fail($sformatf("%s: %0d direct requests", what, direct));
  if (!in_window && direct != 2) begin
    fail($sformatf("%s: %0d direct requests, expected 2", what, direct));
  end
  if (after_fill == 0) fail($sformatf("%s: the filled side was not requoted", what));
  if (position_after - position_before != (in_window ? 1 : 0)) begin
    fail($sformatf("%s: position outcome moved by %0d", what, position_after - position_before));
  end
  check_resting(instrument, book, rec, tb_position[instrument], what);
  note($sformatf("%s: %0d direct requests, checked", what, direct));
endtask

// One bid move held at order entry, its ack and a fill of the bid both landing at offsets from
// the next update
task automatic ack_fill_case(input int unsigned instrument, input record_t rec,
                             input int ack_offset, input int fill_delay, inout logic [31:0] mid,
                             output int fill_offset);
  book_t          book;
  longint         update_cycle;
  longint         fill_cycle;
  longint         ack_cycle;
  longint         acks_before;
  int             mark;
  int             direct;
  int             found;
  int             waited;
  bit             early;
  bit             in_window;
  string          what;

  u_oe.auto_ack = 1'b0;
  mid += 40;
  quote_book(instrument, mid, REQ_REPLACE, REQ_NONE, "held move", scratch_book);
  mid += 40;
  book = make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL, mid);
  last_book[instrument] = book;
  mark = u_sink.log.size();
  acks_before = u_oe.acks_sent;
  fork
    begin
      u_book.send(book, update_cycle);
      if (!u_oe.release_ack(instrument, SIDE_BID, -1, update_cycle + longint'(ack_offset))) begin
        fail("no held bid ack");
      end
    end
    begin
      step(fill_delay);
      void'(u_oe.fill_order(instrument, SIDE_BID, 10));
      u_fill.send(u_fill.make_fill(instrument, SIDE_BID, 10), fill_cycle);
    end
  join
  waited = 0;
  while (u_oe.acks_sent == acks_before && waited < 100) begin
    step();
    waited++;
  end
  ack_cycle = u_oe.last_ack_cycle;
  u_oe.auto_ack = 1'b1;
  settle(60);

  // A direct request only when the ack came first and the fill missed the window
  fill_offset = int'(fill_cycle - update_cycle);
  early = ack_cycle + 2 <= update_cycle + longint'(STAGE_RESOLVE);
  in_window = fill_offset >= 1 && fill_offset <= 19;
  what = $sformatf("ack at u+%0d, fill at u+%0d", ack_cycle - update_cycle, fill_offset);
  direct = direct_requests(mark, book, update_cycle);
  found = count_requests(mark, instrument, SIDE_BID, REQ_REPLACE);
  if (direct != ((early && !in_window) ? 1 : 0)) begin
    fail($sformatf("%s: %0d direct requests", what, direct));
  end
  if (found == 0) fail($sformatf("%s: the bid was not requoted", what));
  check_resting(instrument, book, rec, tb_position[instrument], what);
  note($sformatf("%s: %0d direct, %0d replaces, checked", what, direct, found));
endtask

// Acks and fills of one side landing around an update's stages 19 to 21
task automatic test_ack_window_same_side();
  record_t            rec;
  record_t            two_sided;
  logic        [31:0] mid;
  int                 early_seen;
  int                 late_seen;
  int                 offset;
  int                 correction;
  ack_status_e        statuses   [3] = '{ACK_ACCEPTED, ACK_REJECT_UNKNOWN, ACK_REJECT_OTHER};

  rec = default_record();
  rec.mode = MODE_BID_ONLY;
  configure_one(60, rec);
  mid = 32'd12000;
  quote_book(60, mid, REQ_NEW, REQ_NONE, "first update", scratch_book);
  settle(40);

  // Ack handshakes from u+14 to u+24, so the ack is applied from three cycles before stage 19
  // to three after stage 21
  early_seen = 0;
  late_seen  = 0;
  foreach (statuses[k]) begin
    for (int offset_wanted = 14; offset_wanted <= 24; offset_wanted++) begin
      ack_window_case(60, rec, statuses[k], offset_wanted, mid, early_seen, late_seen);
    end
  end
  note($sformatf("%0d acks before the decision, %0d after", early_seen, late_seen));
  if (early_seen == 0 || late_seen == 0) fail("the ack timing did not straddle the resolution");

  // Fills handshaked from u+14 to u+24, across the end of the fill window
  two_sided = default_record();
  configure_one(61, two_sided);
  mid = 32'd13000;
  quote_book(61, mid, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);
  fill_window_case(61, two_sided, 12, SIDE_BID, mid, offset);
  correction = offset - 12;
  for (int offset_wanted = 14; offset_wanted <= 24; offset_wanted++) begin
    fill_window_case(61, two_sided, offset_wanted - correction,
                     (offset_wanted % 2 == 0) ? SIDE_ASK : SIDE_BID, mid, offset);
    if (offset != offset_wanted) begin
      fail($sformatf("fill landed at u+%0d, wanted u+%0d", offset, offset_wanted));
    end
  end

  // Ack and fill of the held bid together, in one cycle and one cycle apart
  for (int offset_wanted = 14; offset_wanted <= 24; offset_wanted++) begin
    for (int apart = 0; apart <= 1; apart++) begin
      ack_fill_case(60, rec, offset_wanted, offset_wanted + apart - correction, mid, offset);
      if (offset != offset_wanted + apart) begin
        fail($sformatf("fill landed at u+%0d, wanted u+%0d", offset, offset_wanted + apart));
      end
    end
  end
  sb.final_check(cycle);
endtask

// Sign flip by a fill while the ask's replace is in flight and an update wants that replace
task automatic test_fill_flips_sign_replace_in_flight();
  record_t            rec;
  book_t              book;
  book_t              again;
  logic        [31:0] mid;
  logic        [31:0] position_before;
  logic        [31:0] position_after;
  longint             update_cycle;
  longint             fill_cycle;
  int                 mark;
  int                 ack_mark;
  int                 delays        [4] = '{1, 7, 14, 18};
  string              what;

  rec = default_record();
  rec.soft_limit = 32'd40;
  rec.hard_limit = 32'd200;
  rec.lot = 32'd1;
  rec.skew = '0;
  rec.widen = '0;
  mid = 32'd9000;
  foreach (delays[d]) begin
    // Both sides quoted at position +20
    u_axi.pos_load(62, 32'sd20);
    if (d == 0) configure_one(62, rec);
    mid += 40;
    book = make_book(62, u_book.take_sequence(62), SHAPE_NORMAL, mid);
    last_book[62] = book;
    expect_model(book, "quote at +20");

    // Replace R in flight on both sides, the bid answered at once
    u_oe.auto_ack = 1'b0;
    mid += 40;
    book = make_book(62, u_book.take_sequence(62), SHAPE_NORMAL, mid);
    last_book[62] = book;
    expect_quotes(book, rec, REQ_REPLACE, REQ_REPLACE, "replace R");
    void'(u_oe.release_ack(62, SIDE_BID));
    step(20);

    // U wants exactly R, and a fill of the ask takes the position to -50 inside its window
    again = book;
    again.seq_num = u_book.take_sequence(62);
    last_book[62] = again;
    read_counter(CNT_POSITION, position_before);
    mark = u_sink.log.size();
    fork
      u_book.send(again, update_cycle);
      begin
        step(delays[d]);
        void'(u_oe.fill_order(62, SIDE_ASK, 70));
        u_fill.send(u_fill.make_fill(62, SIDE_ASK, -70), fill_cycle);
      end
    join
    what = $sformatf("fill at u+%0d", fill_cycle - update_cycle);
    if (fill_cycle - update_cycle < 1 || fill_cycle - update_cycle > 19) begin
      fail($sformatf("%s: outside the fill window", what));
    end
    step(60);

    // Then R's ack, and that of the bid's replay: the ask must be cancelled and never quoted
    // again
    ack_mark = u_sink.log.size();
    void'(u_oe.release_ack(62, SIDE_ASK));
    u_oe.release_all();
    u_oe.auto_ack = 1'b1;
    settle(60);
    read_counter(CNT_POSITION, position_after);
    if (position_after == position_before) fail($sformatf("%s: no outcome position", what));
    if (count_requests(ack_mark, 62, SIDE_ASK, REQ_CANCEL) != 1) begin
      fail($sformatf("%s: %0d ask cancels after R's ack, expected 1", what,
                     count_requests(ack_mark, 62, SIDE_ASK, REQ_CANCEL)));
    end
    if (count_requests(mark, 62, SIDE_ASK, REQ_NEW) + count_requests(mark, 62, SIDE_ASK, REQ_REPLACE)
        != 0) begin
      fail($sformatf("%s: the ask was quoted after the sign flip", what));
    end
    if (u_oe.book_orders[62][SIDE_ASK].live) fail($sformatf("%s: the ask is still live", what));
    check_resting(62, again, rec, tb_position[62], what);
    note($sformatf("%s: ask cancelled after R's ack, position %0d", what, tb_position[62]));
  end
  sb.final_check(cycle);
endtask

// First request of one side since a mark, or -1
function automatic int first_request(int mark, int unsigned instrument, side_e side,
                                     req_kind_e kind);
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument == INSTR_W'(instrument) && u_sink.log[n].req.side == side &&
        u_sink.log[n].req.kind == kind) begin
      return n;
    end
  end
  return -1;
endfunction

// Fill of a live bid past the soft limit while a book beat arrives every cycle on 32 other
// instruments: the bid is cancelled by the scanner and the ask, starved of its replay, within the
// starvation bound
task automatic pull_under_stream(input int unsigned instrument, input int unsigned first_other,
                                 input string what, input longint first, input longint last);
  longint fill_cycle;
  longint delay;
  int     mark;
  int     n;

  u_book.instrument_base = first_other;
  u_book.instrument_count = 32;
  u_book.mix = MIX_UNIFORM;
  fork
    u_book.stream_traffic(2000);
    begin
      // Land the fill at any phase of the scanner's 32-cycle sweep
      step(300 + $urandom_range(0, 31));
      mark = u_sink.log.size();
      void'(u_oe.fill_order(instrument, SIDE_BID, 50));
      u_fill.send(u_fill.make_fill(instrument, SIDE_BID, 50), fill_cycle);
    end
  join
  u_book.drain();

  // Pulled bid
  n = first_request(mark, instrument, SIDE_BID, REQ_CANCEL);
  if (n < 0) begin
    fail($sformatf("%s: no cancel of the bid of %0d after the fill", what, instrument));
  end else begin
    delay = u_sink.log[n].valid_cycle - fill_cycle;
    note($sformatf("%s: pulled bid cancelled %0d cycles after the fill (%0d to %0d)", what, delay,
                   first, last));
    $display("PULL %s: cancel %0d cycles after the fill", what, delay);
    if (delay < first || delay > last) begin
      fail($sformatf("%s: pull cancel valid %0d cycles after the fill", what, delay));
    end
    if (u_sink.log[n].req.seq_num != 0) fail("pull cancel carries a sequence number");
  end
  if (count_requests(mark, instrument, SIDE_BID, REQ_NEW) +
      count_requests(mark, instrument, SIDE_BID, REQ_REPLACE) != 0) begin
    fail($sformatf("%s: the bid of %0d was quoted past the soft limit", what, instrument));
  end

  // Starved ask
  n = first_request(mark, instrument, SIDE_ASK, REQ_CANCEL);
  if (n < 0) begin
    fail($sformatf("%s: the starved ask of %0d was not cancelled", what, instrument));
  end else begin
    delay = u_sink.log[n].valid_cycle - fill_cycle;
    note($sformatf("%s: starved ask cancelled %0d cycles after the fill", what, delay));
    if (delay <= 2 + 256) fail("the ask was cancelled before its replay bit could be marked");
    if (delay > STARVED_CANCEL_LIMIT) fail($sformatf("starved ask cancel took %0d cycles", delay));
  end
endtask

// Pull past the soft limit while a book beat arrives every cycle on other instruments
task automatic test_fill_past_soft_limit_busy_book();
  int unsigned        others      [$];
  int unsigned        instruments [$];
  record_t            rec;
  record_t            limited;
  longint             fill_cycle;
  longint             request_cycle;
  longint             delay;
  int                 mark;
  int                 n;
  int                 waited;

  rec = default_record();
  limited = rec;
  limited.soft_limit = 32'd40;
  limited.hard_limit = 32'd200;
  limited.lot = 32'd1;
  limited.skew = '0;
  limited.widen = '0;
  for (int i = 0; i < 32; i++) others.push_back(i);
  configure(others, rec);
  configure_one(100, limited);
  configure_one(101, limited);
  configure_one(102, limited);
  instruments = others;
  instruments.push_back(100);
  instruments.push_back(101);
  instruments.push_back(102);
  u_oe.fast_acks();
  quote_all_sides(instruments);

  // Bid of 100 live and not in flight, the stream on instruments in mode off: owed by the pull
  // and sent by the scanner at its next visit
  watch_book_ready = 1'b1;
  pull_under_stream(100, 200, "stream in mode off", PULL_QUIET_FIRST, PULL_QUIET_LAST);

  // Bid of 102 the same, the stream on quoting instruments keeping the port busy
  pull_under_stream(102, 0, "stream of quotes", PULL_QUIET_FIRST, PULL_CANCEL_LIMIT);

  // Bid of 101 in flight at the fill: cancel after ack
  u_oe.slow_acks(600, 700);
  u_book.mid_price[101] += 50;
  last_book[101] = u_book.next_book(101, SHAPE_NORMAL);
  mark = u_sink.log.size();
  u_book.push(last_book[101]);
  waited = 0;
  while (first_request(mark, 101, SIDE_BID, REQ_REPLACE) < 0 && waited < 100) begin
    step();
    waited++;
  end
  step(2);
  u_oe.fast_acks();
  n = first_request(mark, 101, SIDE_BID, REQ_REPLACE);
  if (n < 0) begin
    fail("no replace of the bid of 101");
    request_cycle = clock_count;
  end else begin
    request_cycle = u_sink.log[n].handshake_cycle;
  end
  fork
    u_book.stream_traffic(1500);
    begin
      step(50);
      mark = u_sink.log.size();
      void'(u_oe.fill_order(101, SIDE_BID, 50));
      u_fill.send(u_fill.make_fill(101, SIDE_BID, 50), fill_cycle);
    end
  join
  u_book.drain();
  watch_book_ready = 1'b0;
  n = first_request(mark, 101, SIDE_BID, REQ_CANCEL);
  if (n < 0) begin
    fail("no cancel of the bid of 101 after its ack");
  end else begin
    delay = u_sink.log[n].valid_cycle - request_cycle;
    note($sformatf("bid of 101 cancelled %0d cycles after its replace (ack due after 601 to 701)",
                   delay));
    if (delay < 603 || delay > 701 + 8 + RELEASE_LIMIT) begin
      fail($sformatf("cancel after ack valid %0d cycles after the replace", delay));
    end
  end
  if (count_requests(mark, 101, SIDE_BID, REQ_NEW) + count_requests(mark, 101, SIDE_BID, REQ_REPLACE)
      != 0) begin
    fail("the bid of 101 was quoted past the soft limit");
  end

  // Quiet book: the replays requote the reducing side
  settle();
  check_resting(100, last_book[100], limited, tb_position[100], "100 after the stream");
  check_resting(101, last_book[101], limited, tb_position[101], "101 after the stream");
  check_resting(102, last_book[102], limited, tb_position[102], "102 after the stream");
  refresh_and_check(others);
  sb.final_check(cycle);
endtask

// A pulled bid whose cancel is rejected as other, and a refresh replace rejected as unknown
task automatic test_cancel_rejected_other_after_pull();
  record_t            rec;
  record_t            limited;
  logic        [31:0] rejected_before;
  logic        [31:0] rejected_after;
  longint             fill_cycle;
  int                 mark;
  int                 waited;
  int                 replace_at;
  int                 new_at;

  limited = default_record();
  limited.soft_limit = 32'd40;
  limited.hard_limit = 32'd200;
  limited.lot = 32'd1;
  limited.skew = '0;
  limited.widen = '0;
  configure_one(110, limited);
  quote_book(110, 32'd7000, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);
  read_counter(CNT_REJECTED, rejected_before);

  // Fill past the soft limit, the scanner's cancel held, the replay passing meanwhile
  u_oe.auto_ack = 1'b0;
  mark = u_sink.log.size();
  void'(u_oe.fill_order(110, SIDE_BID, 50));
  u_fill.send(u_fill.make_fill(110, SIDE_BID, 50), fill_cycle);
  waited = 0;
  while (first_request(mark, 110, SIDE_BID, REQ_CANCEL) < 0 && waited < 400) begin
    step();
    waited++;
  end
  if (first_request(mark, 110, SIDE_BID, REQ_CANCEL) < 0) fail("no cancel after the pull");
  step(80);

  // Reject it as other: the bid is live and owed again
  void'(u_oe.release_ack(110, SIDE_BID, int'(ACK_REJECT_OTHER)));
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle(60);
  read_counter(CNT_REJECTED, rejected_after);
  if (count_requests(mark, 110, SIDE_BID, REQ_CANCEL) != 2) begin
    fail($sformatf("%0d bid cancels, expected 2", count_requests(mark, 110, SIDE_BID, REQ_CANCEL)));
  end
  if (count_requests(mark, 110, SIDE_BID, REQ_NEW) + count_requests(mark, 110, SIDE_BID, REQ_REPLACE)
      != 0) begin
    fail("the bid was quoted past the soft limit");
  end
  if (u_oe.book_orders[110][SIDE_BID].live) fail("the bid is still live after the second cancel");
  if (rejected_after - rejected_before != 1) begin
    fail($sformatf("rejected moved by %0d, expected 1", rejected_after - rejected_before));
  end
  check_resting(110, last_book[110], limited, tb_position[110], "after the second cancel");
  note("cancel rejected as other was sent again");

  // A refresh replace rejected as unknown is requoted with a new
  rec = default_record();
  configure_one(111, rec);
  quote_book(111, 32'd7500, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);
  read_counter(CNT_REJECTED, rejected_before);
  mark = u_sink.log.size();
  u_oe.force_next_status(111, SIDE_BID, ACK_REJECT_UNKNOWN);
  void'(u_oe.fill_order(111, SIDE_BID, 10));
  u_fill.send(u_fill.make_fill(111, SIDE_BID, 10), fill_cycle);
  settle(60);
  read_counter(CNT_REJECTED, rejected_after);
  replace_at = first_request(mark, 111, SIDE_BID, REQ_REPLACE);
  new_at = first_request(mark, 111, SIDE_BID, REQ_NEW);
  if (replace_at < 0) fail("the fill's refresh sent no replace");
  if (new_at < 0) fail("no new after the replace was rejected as unknown");
  if (replace_at >= 0 && new_at >= 0 && new_at < replace_at) fail("new sent before the replace");
  if (count_requests(mark, 111, SIDE_BID, REQ_NEW) != 1) begin
    fail($sformatf("%0d bid news, expected 1", count_requests(mark, 111, SIDE_BID, REQ_NEW)));
  end
  if (rejected_after - rejected_before != 1) begin
    fail($sformatf("rejected moved by %0d, expected 1", rejected_after - rejected_before));
  end
  check_resting(111, last_book[111], rec, tb_position[111], "after the unknown reject");
  note("refresh replace rejected as unknown was requoted with a new");
  sb.final_check(cycle);
endtask

// Takes of one instrument's back-to-back updates from the port: resolution cycle and count
task automatic collect_takes(input int mark, input int unsigned instrument,
                             ref int takes[longint], output longint first, output longint last,
                             output int total);
  longint key;
  longint update_cycle;
  takes.delete();
  first = -1;
  last = -1;
  total = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument != INSTR_W'(instrument)) continue;
    if (u_sink.log[n].req.kind == REQ_CANCEL) continue;
    key = update_key(u_sink.log[n].req.instrument, u_sink.log[n].req.seq_num);
    if (!book_cycle_of.exists(key)) continue;
    update_cycle = book_cycle_of[key];
    if (u_sink.log[n].valid_cycle > update_cycle + longint'(LATENCY_LIMIT)) continue;
    if (!takes.exists(update_cycle + longint'(STAGE_RESOLVE))) begin
      takes[update_cycle+longint'(STAGE_RESOLVE)] = 0;
    end
    takes[update_cycle+longint'(STAGE_RESOLVE)]++;
    total++;
    if (first < 0) first = update_cycle + longint'(STAGE_RESOLVE);
    last = update_cycle + longint'(STAGE_RESOLVE);
  end
endtask

// Back-to-back moves of one instrument, one tick each way, queued at once
task automatic hot_burst(input int unsigned instrument, input logic [31:0] mid,
                         input int unsigned count, output longint last_resolve);
  for (int unsigned n = 1; n <= count; n++) begin
    u_book.push(make_book(instrument, u_book.take_sequence(instrument), SHAPE_THIN,
                          mid + 32'(n)));
  end
  u_book.drain();
  last_resolve = u_book.last_cycle + longint'(STAGE_RESOLVE);
  step(40);
endtask

// Buckets that bind on back-to-back updates of one hot instrument
task automatic test_tokens_hot_back_to_back();
  record_t            rec;
  int                 takes         [longint];
  longint             first;
  longint             last;
  longint             last_resolve;
  longint             full_again;
  longint             level;
  int                 total;
  int                 supply;
  int                 violations;
  int                 mark;
  logic        [31:0] throttled_before;
  logic        [31:0] throttled_after;
  longint             depth;
  longint             spacing;

  // Instrument bucket of 4 tokens, one more every 16 cycles
  depth = 4;
  spacing = 16;
  rec = default_record();
  rec.token_depth = 8'(depth);
  rec.token_shift = 5'd4;
  configure_one(120, rec);
  u_oe.fast_acks(0, 2);
  quote_book(120, 32'd20000, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);
  step(200);
  read_counter(CNT_THROTTLED, throttled_before);
  mark = u_sink.log.size();
  hot_burst(120, 32'd20000, 1500, last_resolve);
  read_counter(CNT_THROTTLED, throttled_after);
  collect_takes(mark, 120, takes, first, last, total);

  // Replay the bucket arithmetic over every take
  violations = 0;
  full_again = first - 64'd100000;
  foreach (takes[t]) begin
    for (int j = 1; j <= takes[t]; j++) begin
      if (full_again - t > (depth - longint'(j)) * spacing) violations++;
    end
    full_again = ((full_again > t) ? full_again : t) + longint'(takes[t]) * spacing;
  end
  supply = int'(depth + (last_resolve - first) / spacing);
  note($sformatf("instrument bucket: %0d quotes from resolution %0d to %0d, arithmetic allows %0d",
                 total, first - reset_base, last_resolve - reset_base, supply));
  note($sformatf("  %0d throttled updates", throttled_after - throttled_before));
  $display("TOKENS instrument %0d quotes, %0d allowed", total, supply);
  if (violations != 0) fail($sformatf("%0d tokens taken before they were available", violations));
  if (total > supply) fail($sformatf("%0d quotes, the bucket allows %0d", total, supply));
  if (total < supply - 2) fail($sformatf("%0d quotes, the bucket allows %0d", total, supply));
  if (throttled_after == throttled_before) fail("the instrument bucket never bound");
  settle();

  // Global bucket of 4 tokens refilled by 1/16 token a cycle
  rec = default_record();
  configure_one(121, rec);
  quote_book(121, 32'd21000, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);
  u_axi.write_ok(REG_GLOBAL_RATE, 32'd16);
  u_axi.write_ok(REG_GLOBAL_DEPTH, 32'd4);
  step(200);
  mark = u_sink.log.size();
  hot_burst(121, 32'd21000, 1500, last_resolve);
  collect_takes(mark, 121, takes, first, last, total);
  violations = 0;
  level = 4 * 256;
  for (longint t = first; t <= last; t++) begin
    if (takes.exists(t)) begin
      for (int j = 1; j <= takes[t]; j++) if (level < 256 * j) violations++;
    end
    level = ((level + 16 < 4 * 256) ? level + 16 : 4 * 256) -
        256 * (takes.exists(t) ? longint'(takes[t]) : 64'sd0);
  end
  supply = 4 + int'((last_resolve - first) * 16 / 256);
  note($sformatf("global bucket: %0d quotes, arithmetic allows %0d", total, supply));
  $display("TOKENS global %0d quotes, %0d allowed", total, supply);
  if (violations != 0) fail($sformatf("%0d global tokens taken before they were available",
                                      violations));
  if (total > supply) fail($sformatf("%0d quotes, the global bucket allows %0d", total, supply));
  if (total < supply - 2) fail($sformatf("%0d quotes, the global bucket allows %0d", total, supply));
  u_axi.write_ok(REG_GLOBAL_DEPTH, 32'd0);
  settle();
  sb.final_check(cycle);
endtask

`TMQ_TEST("inflight_sustained_uniform", test_inflight_sustained_uniform)
`TMQ_TEST("inflight_sustained_hot", test_inflight_sustained_hot)
`TMQ_TEST("inflight_latency_slow_acks", test_inflight_latency_slow_acks)
`TMQ_TEST("kill_many_live", test_kill_many_live)
`TMQ_TEST("ack_window_same_side", test_ack_window_same_side)
`TMQ_TEST("fill_flips_sign_replace_in_flight", test_fill_flips_sign_replace_in_flight)
`TMQ_TEST("fill_past_soft_limit_busy_book", test_fill_past_soft_limit_busy_book)
`TMQ_TEST("cancel_rejected_other_after_pull", test_cancel_rejected_other_after_pull)
`TMQ_TEST("tokens_hot_back_to_back", test_tokens_hot_back_to_back)
