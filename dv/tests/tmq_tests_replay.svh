// Directed tests of the replay path

// A replay bit set for one epoch or less is never marked starved. The bound is on the issue of
// the cancels, and a cancel joining the release queue is valid on the port two cycles later.
localparam longint REPLAY_EPOCH = longint'(CFG_DEFAULT.replay_epoch);
localparam longint STARVE_BOUND = 1024;
localparam longint RELEASE_TO_BEAT = 2;

// Cycles a test gives the replay scanner to pick a set bit and ingress to read its book, well
// inside one epoch
localparam int unsigned PICK_WAIT = 80;

// Book stream as the replay tests see it
bit                      replay_watch = 1'b0;
bit                      gap_at                 [longint];
book_t                   latest_book            [int unsigned];
longint                  latest_cycle           [int unsigned];

// Filler traffic that keeps the book stream busy on other instruments
bit                      busy_on = 1'b0;
int unsigned             busy_first = 960;
int unsigned             busy_count = 64;
int unsigned             busy_turn = 0;

// First cycle of the window in which a test expects one empty book cycle
longint                  replay_window = 0;

// Generation of the last commit, read back from the engine
logic        [GEN_W-1:0] replay_generation = '0;

// Record empty book cycles, the latest accepted book of every instrument and its last beat
always @(posedge clk) begin
  if (replay_watch && rst_ni) begin
    if (book_valid && book_ready) begin
      if (!latest_book.exists(
              int'(book_data.instrument)
          ) || !model_sequence(
              1'b1, latest_book[int'(book_data.instrument)].seq_num, book_data.seq_num
          ).stale) begin
        latest_book[int'(book_data.instrument)] = book_data;
      end
      latest_cycle[int'(book_data.instrument)] = clock_count;
    end else begin
      gap_at[clock_count] = 1'b1;
    end
  end
end

// Keep at least two filler beats queued while busy_on is set, so a beat is valid every cycle
initial begin
  forever begin
    wait (busy_on);
    @(negedge clk);
    while (busy_on && u_book.queue.size() < 4) begin
      u_book.push(u_book.next_book(busy_first + busy_turn, SHAPE_NORMAL));
      busy_turn = (busy_turn + 1) % busy_count;
    end
  end
end

// Start watching the stream
task automatic replay_start();
  replay_watch = 1'b1;
  u_oe.fast_acks();
  step(2);
endtask

// Stop the filler traffic and wait until the queue is empty
task automatic busy_stop(output longint stop_cycle);
  busy_on = 1'b0;
  u_book.drain();
  stop_cycle = clock_count;
endtask

// Read back the generation
task automatic read_generation();
  logic [31:0] value;
  u_axi.read_ok(REG_GENERATION, value);
  replay_generation = value[GEN_W-1:0];
endtask

// Commit staged records and read back the generation
task automatic commit_read(output longint commit_cycle);
  u_axi.commit(commit_cycle);
  read_generation();
endtask

// Requests of one instrument logged since a mark
function automatic void instrument_log(int mark, int unsigned instrument, ref req_log_t found[$]);
  found.delete();
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument == INSTR_W'(instrument)) found.push_back(u_sink.log[n]);
  end
endfunction

// Wait for a number of requests of one instrument since a mark
task automatic wait_instrument(input int mark, input int unsigned instrument, input int count,
                               input int unsigned limit, output bit timed_out);
  req_log_t found[$];
  timed_out = 1'b0;
  for (int unsigned waited = 0;; waited++) begin
    instrument_log(mark, instrument, found);
    if (found.size() >= count) return;
    if (waited >= limit) begin
      timed_out = 1'b1;
      return;
    end
    step();
  end
endtask

// Requests a replay owes one instrument, from the model and the orders resting at order entry.
// A fill sets refresh on its side, which turns an unchanged live quote into a replace.
function automatic void replay_plan(int unsigned instrument, record_t rec, int refreshed,
                                    output req_kind_e plan[2]);
  bit          enable;
  logic [31:0] price;
  logic [31:0] quantity;
  for (int s = 0; s < 2; s++) begin
    plan[s] = wanted_kind(latest_book[instrument], rec, side_e'(s));
    model_side(latest_book[instrument], rec, tb_position[instrument], side_e'(s), enable, price,
               quantity);
    if (plan[s] == REQ_NONE && enable && s == refreshed &&
        u_oe.book_orders[instrument][s].live) begin
      plan[s] = REQ_REPLACE;
    end
  end
endfunction

// Check the requests of one instrument since a mark against a plan
task automatic check_plan(input int mark, input int unsigned instrument, input record_t rec,
                          input req_kind_e plan[2], input string what, output longint first_valid);
  req_log_t        found     [$];
  int              wanted;
  int              seen;
  bit              timed_out;
  bit              enable;
  logic     [31:0] price;
  logic     [31:0] quantity;

  wanted = int'(plan[0] != REQ_NONE) + int'(plan[1] != REQ_NONE);
  wait_instrument(mark, instrument, wanted, 600, timed_out);
  step(40);
  instrument_log(mark, instrument, found);
  first_valid = -1;
  if (found.size() != wanted) begin
    fail($sformatf(
         "%s: %0d requests of instrument %0d, expected %0d", what, found.size(), instrument, wanted
         ));
    dump_requests(mark);
  end

  // Compare each side with the plan
  for (int s = 0; s < 2; s++) begin
    seen = 0;
    foreach (found[n]) begin
      if (found[n].req.side != side_e'(s)) continue;
      seen++;
      if (seen > 1) continue;
      if (first_valid < 0 || found[n].valid_cycle < first_valid) first_valid = found[n].valid_cycle;
      if (plan[s] == REQ_NONE) continue;
      if (plan[s] == REQ_CANCEL) begin
        if (found[n].req.kind != REQ_CANCEL) begin
          fail($sformatf("%s: got %s, expected a cancel", what, req_text(found[n].req)));
        end
      end else begin
        model_side(latest_book[instrument], rec, tb_position[instrument], side_e'(s), enable, price,
                   quantity);
        expect_request(found[n], plan[s], side_e'(s), instrument, price, quantity, what);
      end
      if (found[n].req.seq_num != latest_book[instrument].seq_num[REQ_SEQ_W-1:0]) begin
        fail($sformatf(
             "%s: %s carries sequence %0d, the stored book has %0d",
             what,
             req_text(
                 found[n].req
             ),
             found[n].req.seq_num,
             latest_book[instrument].seq_num
             ));
      end
      if (found[n].req.generation != replay_generation) begin
        fail($sformatf(
             "%s: %s carries generation %0d, expected %0d",
             what,
             req_text(
                 found[n].req
             ),
             found[n].req.generation,
             replay_generation
             ));
      end
    end
    if (plan[s] == REQ_NONE && seen > 0) begin
      fail($sformatf("%s: unexpected %s request", what, side_name(side_e'(s))));
    end
  end
endtask

// Check the orders resting at order entry for one instrument against its latest book
task automatic check_latest(input int unsigned instrument, input string what);
  check_resting(instrument, latest_book[instrument], active_record[instrument],
                tb_position[instrument], what);
endtask

// Configure instruments with one record and quote each from a first book
task automatic replay_quote_all(input int unsigned instruments[$], input record_t rec);
  configure(instruments, rec);
  foreach (instruments[n]) begin
    quote_book(instruments[n], 32'd9000 + 32'(instruments[n] * 20), REQ_NEW, REQ_NEW, $sformatf(
               "first update of %0d", instruments[n]), scratch_book);
  end
  settle(40);
endtask

// Fill part of a resting order and send the fill; returns its handshake cycle
task automatic fill_resting(input int unsigned instrument, input side_e side,
                            input int unsigned quantity, output longint fill_cycle);
  int filled;
  filled = u_oe.fill_order(instrument, side, quantity);
  if (filled == 0)
    fail($sformatf("no resting %s order on instrument %0d", side_name(side), instrument));
  u_fill.send(u_fill.make_fill(instrument, side, (side == SIDE_BID) ? filled : -filled),
              fill_cycle);
endtask

// Empty book cycles from a cycle on
function automatic int gaps_since(longint first);
  int count;
  count = 0;
  for (longint c = first; c <= clock_count; c++) if (gap_at.exists(c)) count++;
  return count;
endfunction

// Check the number of replays that entered around an empty cycle, the only one since the window
// began
task automatic expect_replays(input logic [31:0] replays_before, input int unsigned low,
                              input int unsigned high, input string what);
  logic [31:0] replays_after;
  read_counter(CNT_REPLAYS, replays_after);
  if (gaps_since(replay_window) != 1) begin
    fail($sformatf(
         "%s: %0d empty book cycles where one was arranged", what, gaps_since(replay_window)));
  end
  if (replays_after - replays_before < 32'(low) || replays_after - replays_before > 32'(high)) begin
    fail($sformatf(
         "%s: %0d replays entered around the empty cycle, expected %0d to %0d",
         what,
         replays_after - replays_before,
         low,
         high
         ));
  end
endtask

// Queue an update on a busy stream and leave the stream empty in one cycle at an offset from
// its beat: 1 for the cycle after it, -1 for the cycle before it. The replay waiting in ingress
// takes the empty cycle. Returns the replay count from before the update.
task automatic gap_beside(input book_t book, input int offset, output longint gap_cycle,
                          output longint beat_cycle, output logic [31:0] replays_before);
  int unsigned waited;
  int unsigned instrument;
  instrument = int'(book.instrument);
  replay_window = clock_count;
  read_counter(CNT_REPLAYS, replays_before);
  u_book.push(book);
  waited = 0;
  forever begin
    if (offset > 0 && u_book.valid_o && u_book.data_o.instrument == INSTR_W'(instrument)) break;
    if (offset < 0 && u_book.valid_o && u_book.queue.size() >= 2 &&
        u_book.queue[1].instrument == INSTR_W'(instrument)) begin
      break;
    end
    if (waited++ > 200) begin
      fail($sformatf("no beat of instrument %0d reached the head of the stream", instrument));
      return;
    end
    step();
  end

  // Skip one beat slot, then let the stream run on
  if (offset > 1) step(offset - 1);
  u_book.idle_permille = 1000;
  step();
  gap_cycle = clock_count;
  u_book.idle_permille = 0;
  step();
  if (offset < 0) step();
  beat_cycle = latest_cycle[instrument];
  if (!gap_at.exists(gap_cycle)) fail($sformatf("cycle %0d was meant to be empty", gap_cycle));
  if (gap_cycle - beat_cycle != longint'(offset)) begin
    fail($sformatf(
         "empty cycle %0d is not %0d cycles from the update in %0d", gap_cycle, offset, beat_cycle
         ));
  end
  step(4);
endtask

// Leave one cycle of a busy stream empty for the replay held in ingress; returns that cycle and
// the replay count before it
task automatic gap_now(output longint gap_cycle, output logic [31:0] replays_before);
  replay_window = clock_count;
  read_counter(CNT_REPLAYS, replays_before);
  u_book.idle_permille = 1000;
  step();
  gap_cycle = clock_count;
  u_book.idle_permille = 0;
  step();
  if (!gap_at.exists(gap_cycle)) fail($sformatf("cycle %0d was meant to be empty", gap_cycle));
endtask

// Attribute the requests logged from first to before last to their entry cycles and check the
// record each ran on. A
// request more than 24 cycles after its book came from a replay, which must have entered in an
// empty book cycle 23 or 24 cycles before the beat, and no newer update of the instrument may
// have been accepted before that.
function automatic void check_entries(int first, int last, string what, ref int replayed,
                                      ref longint worst_direct, ref longint worst_replay);
  longint next_cycle_of[longint];
  longint previous_key [int unsigned];
  longint key;
  longint book_cycle;
  longint valid_cycle;
  longint entry_cycle;
  int     failures;

  // Link every book to the next one of its instrument
  foreach (book_log[n]) begin
    int unsigned instrument;
    instrument = int'(book_log[n].book.instrument);
    if (previous_key.exists(instrument))
      next_cycle_of[previous_key[instrument]] = book_log[n].cycle;
    previous_key[instrument] =
        update_key(book_log[n].book.instrument, book_log[n].book.seq_num[REQ_SEQ_W-1:0]);
  end

  failures = 0;
  for (int n = first; n < last; n++) begin
    req_t request;
    request = u_sink.log[n].req;

    // Cancels of the ack path and the scanner carry sequence 0
    if (request.kind == REQ_CANCEL && request.seq_num == 0) continue;
    key = update_key(request.instrument, request.seq_num);
    valid_cycle = u_sink.log[n].valid_cycle;
    if (!book_cycle_of.exists(key)) begin
      if (failures++ < 10) fail($sformatf("%s: %s names no book", what, req_text(request)));
      continue;
    end
    book_cycle = book_cycle_of[key];
    if (valid_cycle - book_cycle <= longint'(LATENCY_LIMIT)) begin
      if (valid_cycle - book_cycle > worst_direct) worst_direct = valid_cycle - book_cycle;
      continue;
    end

    // Find the empty cycle the replay entered in, the earlier one where both qualify
    entry_cycle = -1;
    for (longint back = longint'(LATENCY_LIMIT) - 1; back <= longint'(LATENCY_LIMIT); back++) begin
      if (gap_at.exists(valid_cycle - back)) entry_cycle = valid_cycle - back;
    end
    if (entry_cycle < 0) begin
      if (failures++ < 10) begin
        fail($sformatf(
             "%s: %s valid %0d cycles after its book, with no empty cycle to enter in",
             what,
             req_text(
                 request
             ),
             valid_cycle - book_cycle
             ));
      end
      continue;
    end
    replayed++;
    if (valid_cycle - entry_cycle > worst_replay) worst_replay = valid_cycle - entry_cycle;

    // A newer book accepted before the entry makes the replay stale
    if (next_cycle_of.exists(
            key
        ) && next_cycle_of[key] < valid_cycle - longint'(LATENCY_LIMIT)) begin
      if (failures++ < 10) begin
        fail($sformatf(
             "%s: %s ran on a stale record, a newer book was accepted %0d cycles before its beat",
             what,
             req_text(
                 request
             ),
             valid_cycle - next_cycle_of[key]
             ));
      end
    end
  end
  if (failures > 10) fail($sformatf("%s: %0d requests failed in all", what, failures));
endfunction

// Fill on a quiet book: a replay requotes from the new position
task automatic test_replay_fill_quiet_book();
  int unsigned instruments [$] = '{40, 100, 700, 1000};
  record_t     rec;
  req_kind_e   plan        [2];
  longint      fill_cycle;
  longint      first_valid;
  longint      best;
  longint      worst;
  int          mark;
  side_e       side;

  replay_start();
  rec = default_record();
  rec.skew = 32'd40 << 16;
  rec.lot = 32'd1;
  replay_quote_all(instruments, rec);
  read_generation();

  best  = 64'sh7FFF_FFFF;
  worst = -1;
  foreach (instruments[n]) begin
    for (int round = 0; round < 2; round++) begin
      side = side_e'(round);
      mark = u_sink.log.size();
      fill_resting(instruments[n], side, 30, fill_cycle);
      replay_plan(instruments[n], rec, int'(side), plan);
      check_plan(mark, instruments[n], rec, plan, $sformatf(
                 "%s fill on instrument %0d", side_name(side), instruments[n]), first_valid);
      if (first_valid >= 0) begin
        note($sformatf(
             "instrument %0d %s fill: first request beat %0d cycles after the fill",
             instruments[n],
             side_name(
                 side
             ),
             first_valid - fill_cycle
             ));
        if (first_valid - fill_cycle < best) best = first_valid - fill_cycle;
        if (first_valid - fill_cycle > worst) worst = first_valid - fill_cycle;
      end
      settle(40);
      check_latest(instruments[n], "after the replay");
    end
  end
  $display("FILL_TO_REQUEST best %0d worst %0d cycles (idle book stream)", best, worst);

  // A book with a sequence gap is stored, and a stale one is not
  for (int kind = 0; kind < 2; kind++) begin
    book_t book;
    logic [31:0] sequence_number;
    sequence_number = u_book.take_sequence(instruments[0]);
    if (kind == 0) begin
      sequence_number += 3;
      u_book.next_sequence[instruments[0]] = sequence_number + 1;
    end else begin
      sequence_number -= 2;
    end
    book = make_book(instruments[0], sequence_number, SHAPE_NORMAL, 32'd9000 + 32'(kind * 40));
    u_book.push(book);
    settle(40);
    mark = u_sink.log.size();
    fill_resting(instruments[0], SIDE_BID, 10, fill_cycle);
    replay_plan(instruments[0], rec, int'(SIDE_BID), plan);
    check_plan(mark, instruments[0], rec, plan,
               (kind == 0) ? "replay after a gap" : "replay after a stale book", first_valid);
    note($sformatf(
         "replay after a %s book carries sequence %0d",
         (kind == 0) ? "gap" : "stale",
         latest_book[instruments[0]].seq_num
         ));
    settle(40);
    check_latest(instruments[0], (kind == 0) ? "after a gap" : "after a stale book");
  end
  sb.final_check(cycle);
endtask

// Commits on a quiet book: mode off, then bid-only, then new bands
task automatic test_replay_commit_quiet_book();
  record_t            rec;
  req_kind_e          plan            [2];
  longint             commit_cycle;
  longint             first_valid;
  int                 mark;
  bit                 enable;
  logic        [31:0] price;
  logic        [31:0] quantity;
  int unsigned        instrument = 41;

  replay_start();
  rec = default_record();
  configure_one(instrument, rec);
  quote_book(instrument, 32'd13001, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);

  for (int change = 0; change < 3; change++) begin
    case (change)
      0: rec.mode = MODE_OFF;
      1: rec.mode = MODE_BID_ONLY;
      default: begin
        // Pick a tick for the upper band that moves the live bid
        rec.band_count   = 3'd2;
        rec.band_edge[0] = 32'd12000;
        for (int shift = 2; shift < 6; shift++) begin
          rec.tick[1] = 32'd1 << shift;
          model_side(latest_book[instrument], rec, tb_position[instrument], SIDE_BID, enable, price,
                     quantity);
          if (price != u_oe.book_orders[instrument][SIDE_BID].price) break;
        end
      end
    endcase
    u_axi.stage(instrument, rec);
    replay_plan(instrument, rec, -1, plan);
    mark = u_sink.log.size();
    commit_read(commit_cycle);
    check_plan(mark, instrument, rec, plan, $sformatf("commit %0d", change), first_valid);
    if (plan[0] == REQ_NONE && plan[1] == REQ_NONE)
      fail($sformatf("commit %0d changes nothing", change));
    if (first_valid >= 0) begin
      note($sformatf(
           "commit %0d (%0d bid, %0d ask): first request beat %0d cycles after the commit",
           change,
           plan[0],
           plan[1],
           first_valid - commit_cycle
           ));
    end
    settle(40);
    check_latest(instrument, $sformatf("after commit %0d", change));
  end
  sb.final_check(cycle);
endtask

// Commit of every instrument with the book stream at half load
task automatic test_replay_commit_all_half_load();
  int unsigned        instruments      [$];
  record_t            rec;
  longint             commit_cycle;
  longint             last_new;
  int                 mark;
  int                 replayed;
  int                 wrong;
  int                 quoted_by_replay;
  longint             worst_direct;
  longint             worst_replay;
  logic        [31:0] replays_before;
  logic        [31:0] replays_after;
  bit                 enable;
  logic        [31:0] price;
  logic        [31:0] quantity;
  longint             key;
  longint             first_new        [int];
  longint             delays           [$];

  replay_start();
  watch_book_ready = 1'b1;
  watchdog(600000);
  for (int i = 0; i < 1024; i++) instruments.push_back(i);

  // Store a book of every instrument while all are off
  for (int i = 0; i < 1024; i++) u_book.push(u_book.next_book(i, SHAPE_NORMAL));
  u_book.drain();
  note("a book of every instrument stored");

  // Stage a two-sided record for every instrument
  rec = default_record();
  u_axi.write_window(rec);
  foreach (instruments[n]) begin
    u_axi.write_ok(REG_STAGE, 32'(instruments[n]));
    u_axi.wait_not_busy();
    if (n % 256 == 255) note($sformatf("%0d records staged", n + 1));
  end

  // Commit with the stream at half load over all instruments
  u_book.instrument_base = 0;
  u_book.instrument_count = 1024;
  u_book.idle_permille = 500;
  read_counter(CNT_REPLAYS, replays_before);
  mark = u_sink.log.size();
  fork
    u_book.stream_traffic(3000);
    begin
      step(400);
      commit_read(commit_cycle);
      note($sformatf("commit of 1024 instruments in cycle %0d", commit_cycle));
    end
  join
  u_book.drain();
  u_book.idle_permille = 0;
  note("half-load traffic done");
  settle();
  read_counter(CNT_REPLAYS, replays_after);

  // Every instrument quotes its latest book
  wrong = 0;
  quoted_by_replay = 0;
  last_new = commit_cycle;
  for (int i = 0; i < 1024; i++) begin
    for (int s = 0; s < 2; s++) begin
      model_side(latest_book[i], rec, tb_position[i], side_e'(s), enable, price, quantity);
      if (enable != u_oe.book_orders[i][s].live ||
          (enable && price != u_oe.book_orders[i][s].price)) begin
        if (wrong++ < 10) check_latest(i, "after the commit");
      end
    end
  end
  if (wrong > 0) fail($sformatf("%0d sides differ from the model after the commit", wrong));
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.kind != REQ_NEW) continue;
    if (u_sink.log[n].valid_cycle > last_new) last_new = u_sink.log[n].valid_cycle;
    if (!first_new.exists(int'(u_sink.log[n].req.instrument))) begin
      first_new[int'(u_sink.log[n].req.instrument)] = u_sink.log[n].valid_cycle - commit_cycle;
    end
    key = update_key(u_sink.log[n].req.instrument, u_sink.log[n].req.seq_num);
    if (book_cycle_of.exists(
            key
        ) && u_sink.log[n].valid_cycle - book_cycle_of[key] > longint'(LATENCY_LIMIT)) begin
      quoted_by_replay++;
    end
  end

  // Replays ran on the latest record and within the latency
  replayed = 0;
  worst_direct = -1;
  worst_replay = -1;
  check_entries(mark, u_sink.log.size(), "half load", replayed, worst_direct, worst_replay);
  note($sformatf(
       "%0d requests since the commit, %0d of them from replays (%0d news)",
       requests_since(
           mark
       ),
       replayed,
       quoted_by_replay
       ));
  note($sformatf(
       "replays counted %0d, last new %0d cycles after the commit",
       replays_after - replays_before,
       last_new - commit_cycle
       ));

  // Report how soon the instruments quoted after the commit
  foreach (first_new[i]) delays.push_back(first_new[i]);
  delays.sort();
  if (delays.size() == 1024) begin
    $display("COMMIT_ALL first new of half the instruments by %0d cycles, 90%% by %0d, all by %0d",
             delays[511], delays[921], delays[1023]);
  end else begin
    fail($sformatf("%0d instruments sent a new after the commit, expected 1024", delays.size()));
  end
  note($sformatf(
       "worst latency %0d cycles from a book, %0d from a replay entry", worst_direct, worst_replay
       ));
  if (replays_after - replays_before < 32'(quoted_by_replay / 2)) begin
    fail("fewer replays counted than instruments quoted by a replay");
  end
  check_outcome_sum();
  sb.final_check(cycle);
endtask

// R1: a prefetch held on a busy stream, a newer update, then a commit to mode off
task automatic test_r1_prefetch_then_update_then_commit();
  record_t            rec;
  record_t            rec_off;
  book_t              book_next;
  req_log_t           found           [$];
  longint             fill_cycle;
  longint             update_cycle;
  longint             commit_cycle;
  longint             stop_cycle;
  int                 mark;
  int                 cancels;
  bit                 timed_out;
  logic        [31:0] starved_before;
  logic        [31:0] starved_after;
  logic        [31:0] dropped_before;
  logic        [31:0] dropped_after;
  int unsigned        instrument = 50;

  replay_start();
  rec = default_record();
  rec.skew = 32'd40 << 16;
  configure_one(instrument, rec);
  quote_book(instrument, 32'd14000, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);
  rec_off = rec;
  rec_off.mode = MODE_OFF;
  u_axi.stage(instrument, rec_off);
  read_counter(CNT_STARVED, starved_before);
  read_counter(CNT_REPLAY_DROPPED, dropped_before);

  // Fill on a busy stream: the replay is prefetched and held
  busy_on = 1'b1;
  step(10);
  fill_resting(instrument, SIDE_BID, 20, fill_cycle);
  step(30);

  // Newer update of the instrument, then the commit to mode off
  book_next = make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL, 32'd14004);
  u_book.push(book_next);
  while (latest_book[instrument].seq_num != book_next.seq_num) step();
  update_cycle = latest_cycle[instrument];
  step(30);
  mark = u_sink.log.size();
  commit_read(commit_cycle);
  step(30);
  busy_stop(stop_cycle);
  note($sformatf(
       "fill %0d, update %0d, commit %0d, stream quiet from %0d",
       fill_cycle,
       update_cycle,
       commit_cycle,
       stop_cycle
       ));

  // Both live sides are cancelled by the replay of the newer book
  wait_instrument(mark, instrument, 2, 200, timed_out);
  step(40);
  instrument_log(mark, instrument, found);
  cancels = 0;
  foreach (found[n]) begin
    if (found[n].req.kind != REQ_CANCEL) begin
      fail($sformatf("after the commit to mode off: %s", req_text(found[n].req)));
      continue;
    end
    cancels++;
    note($sformatf(
         "%s cancel %0d cycles after the commit, %0d after the stream went quiet",
         side_name(
             found[n].req.side
         ),
         found[n].valid_cycle - commit_cycle,
         found[n].valid_cycle - stop_cycle
         ));
    if (found[n].req.seq_num != book_next.seq_num[REQ_SEQ_W-1:0]) begin
      fail($sformatf(
           "cancel carries sequence %0d, not the newer book's %0d",
           found[n].req.seq_num,
           book_next.seq_num
           ));
    end
    if (found[n].valid_cycle - commit_cycle >= REPLAY_EPOCH) begin
      fail("cancel too late to come from the replay");
    end
  end
  if (cancels != 2)
    fail($sformatf("%0d cancels after the commit to mode off, expected 2", cancels));
  read_counter(CNT_STARVED, starved_after);
  read_counter(CNT_REPLAY_DROPPED, dropped_after);
  if (starved_after != starved_before) fail("the instrument was marked starved");
  if (dropped_after != dropped_before) begin
    fail($sformatf(
         "%0d replays dropped, the held prefetch should have been discarded",
         dropped_after - dropped_before
         ));
  end
  settle(40);
  check_latest(instrument, "after the commit to mode off");
  sb.final_check(cycle);
endtask

// Wait for the cancels of an instrument starved on a busy stream and time them from the
// setting of its replay bit
task automatic expect_starved_cancels(input int mark, input int unsigned instrument,
                                      input longint set_cycle, input string what,
                                      output longint worst);
  req_log_t found     [$];
  bit       timed_out;
  wait_instrument(mark, instrument, 2, int'(STARVE_BOUND) + 200, timed_out);
  step(20);
  instrument_log(mark, instrument, found);
  worst = -1;
  if (found.size() != 2) begin
    fail($sformatf("%s: %0d requests while starved, expected 2 cancels", what, found.size()));
    dump_requests(mark);
  end
  foreach (found[n]) begin
    longint waited;
    waited = found[n].valid_cycle - set_cycle;
    if (waited > worst) worst = waited;
    note($sformatf(
         "%s: %s %0d cycles after the replay bit was set", what, req_text(found[n].req), waited));
    if (found[n].req.kind != REQ_CANCEL) fail($sformatf("%s: expected a cancel", what));
    if (found[n].req.seq_num != 0 || found[n].req.generation != replay_generation) begin
      fail($sformatf(
           "%s: a scanner cancel carries sequence 0 and generation %0d", what, replay_generation));
    end
    if (waited > STARVE_BOUND + RELEASE_TO_BEAT) begin
      fail($sformatf(
           "%s: cancel %0d cycles after the replay bit, bound %0d", what, waited, STARVE_BOUND));
    end
    if (waited < REPLAY_EPOCH) begin
      fail($sformatf(
           "%s: cancel %0d cycles after the replay bit, before one epoch of %0d",
           what,
           waited,
           REPLAY_EPOCH
           ));
    end
  end
endtask

// R2: a beat every cycle on other instruments starves a replay, which cancels the quotes
task automatic test_r2_starved_replay_cancels();
  record_t            rec;
  record_t            rec_off;
  book_t              book_next;
  req_kind_e          plan            [2];
  req_log_t           found           [$];
  longint             commit_cycle;
  longint             fill_cycle;
  longint             stop_cycle;
  longint             release_cycle;
  longint             first_valid;
  longint             worst_commit;
  longint             worst_fill;
  longint             worst_ack;
  int                 mark;
  bit                 timed_out;
  logic        [31:0] starved_before;
  logic        [31:0] starved_after;
  logic        [31:0] released_before;
  logic        [31:0] released_after;
  int unsigned        instrument = 60;

  // Start at a seed-dependent point of the epoch, since the marks fall on fixed ticks
  replay_start();
  step($urandom_range(0, int'(REPLAY_EPOCH) - 1));
  rec = default_record();
  rec.skew = 32'd40 << 16;
  configure_one(instrument, rec);
  quote_book(instrument, 32'd15000, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);
  read_generation();
  read_counter(CNT_STARVED, starved_before);
  rec_off = rec;
  rec_off.mode = MODE_OFF;

  // Mode off held off for less than one epoch: the replay itself cancels
  u_axi.stage(instrument, rec_off);
  busy_on = 1'b1;
  step(20);
  replay_plan(instrument, rec_off, -1, plan);
  mark = u_sink.log.size();
  commit_read(commit_cycle);
  while (clock_count < commit_cycle + REPLAY_EPOCH - 40) step();
  busy_stop(stop_cycle);
  note($sformatf("mode off held off for %0d cycles", stop_cycle - commit_cycle));
  check_plan(mark, instrument, rec_off, plan, "replay held off for less than one epoch",
             first_valid);
  settle(40);
  read_counter(CNT_STARVED, starved_after);
  if (starved_after != starved_before) fail("a replay bit set for less than one epoch was marked");

  // Two-sided again on a quiet stream
  u_axi.stage(instrument, rec);
  replay_plan(instrument, rec, -1, plan);
  mark = u_sink.log.size();
  commit_read(commit_cycle);
  check_plan(mark, instrument, rec, plan, "replay after the mode comes back", first_valid);
  settle(40);

  // Commit to mode off while the stream is busy: the scanner cancels
  u_axi.stage(instrument, rec_off);
  busy_on = 1'b1;
  step(20);
  mark = u_sink.log.size();
  commit_read(commit_cycle);
  expect_starved_cancels(mark, instrument, commit_cycle + 1, "mode off on a busy stream",
                         worst_commit);
  step(40);

  // Two-sided again, then the next update quotes afresh
  u_axi.stage(instrument, rec);
  commit_read(commit_cycle);
  step(40);
  book_next = make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL, 32'd15010);
  mark = u_sink.log.size();
  u_book.push(book_next);
  while (latest_book[instrument].seq_num != book_next.seq_num) step();
  replay_plan(instrument, rec, -1, plan);
  check_plan(mark, instrument, rec, plan, "next update after the starved commit", first_valid);
  step(40);

  // Sides in flight while starved: the ack path cancels them at their acks
  read_counter(CNT_RELEASED, released_before);
  u_oe.auto_ack = 1'b0;
  book_next = make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL, 32'd15030);
  mark = u_sink.log.size();
  u_book.push(book_next);
  wait_instrument(mark, instrument, 2, 200, timed_out);
  if (timed_out) fail("no replaces for the update held at order entry");
  fill_resting(instrument, SIDE_BID, 30, fill_cycle);
  while (clock_count < fill_cycle + 2 + 2 * REPLAY_EPOCH + 40) step();
  mark = u_sink.log.size();
  u_oe.auto_ack = 1'b1;
  u_oe.release_all();
  release_cycle = clock_count;
  wait_instrument(mark, instrument, 2, 200, timed_out);
  step(20);
  instrument_log(mark, instrument, found);
  worst_ack = -1;
  if (found.size() != 2) begin
    fail($sformatf(
         "%0d requests after the acks of a starved instrument, expected 2 cancels", found.size()));
    dump_requests(mark);
  end
  foreach (found[n]) begin
    note($sformatf(
         "ack path: %s %0d cycles after the acks were released",
         req_text(
             found[n].req
         ),
         found[n].valid_cycle - release_cycle
         ));
    if (found[n].valid_cycle - release_cycle > worst_ack)
      worst_ack = found[n].valid_cycle - release_cycle;
    if (found[n].req.kind != REQ_CANCEL || found[n].req.seq_num != 0) begin
      fail("expected a cancel with sequence 0 from the ack path");
    end
  end
  read_counter(CNT_RELEASED, released_after);
  if (released_after - released_before != 32'd2) begin
    fail($sformatf("released counted %0d cancels, expected 2", released_after - released_before));
  end
  step(40);

  // Quiet stream: the replay that was starved quotes again
  replay_plan(instrument, rec, -1, plan);
  mark = u_sink.log.size();
  busy_stop(stop_cycle);
  check_plan(mark, instrument, rec, plan, "replay after the ack-path cancels", first_valid);
  settle(40);

  // Fill while the stream is busy, at another point of the epoch: the scanner cancels
  step($urandom_range(0, int'(REPLAY_EPOCH) - 1));
  busy_on = 1'b1;
  step(20);
  mark = u_sink.log.size();
  fill_resting(instrument, SIDE_ASK, 30, fill_cycle);
  expect_starved_cancels(mark, instrument, fill_cycle + 2, "fill on a busy stream", worst_fill);
  step(40);

  // Quiet stream: the replay that was starved enters and quotes again
  replay_plan(instrument, rec, -1, plan);
  if (plan[0] != REQ_NEW || plan[1] != REQ_NEW)
    fail("quotes still resting after the starved cancels");
  mark = u_sink.log.size();
  busy_stop(stop_cycle);
  check_plan(mark, instrument, rec, plan, "replay once the stream is quiet", first_valid);
  if (first_valid >= 0) begin
    note($sformatf("replay quotes %0d cycles after the stream went quiet", first_valid - stop_cycle
         ));
  end

  $display("STARVED_CANCEL worst %0d cycles after a commit, %0d after a fill (bound %0d)",
           worst_commit, worst_fill, STARVE_BOUND);
  settle(40);
  read_counter(CNT_STARVED, starved_after);
  if (starved_after - starved_before != 32'd6) begin
    fail($sformatf("starved counted %0d cancels, expected 6", starved_after - starved_before));
  end
  check_latest(instrument, "after the starved replays");
  sb.final_check(cycle);
endtask

// First starvation tick, in clock counts, at which a replay bit set in a cycle is marked
function automatic longint first_mark_tick(longint set_clock);
  longint offset;
  longint set_cycle;
  longint tick;
  offset = clock_count - cycle;
  set_cycle = set_clock - offset;
  tick = 64'd2049;
  while (tick < set_cycle + REPLAY_EPOCH + 1) tick += REPLAY_EPOCH;
  return tick + offset;
endfunction

// Put a book at the head of a busy stream so that it handshakes in a given cycle
task automatic send_in_cycle(input book_t book, input longint target);
  while (clock_count < target - 1) step();
  if (clock_count != target - 1 || u_book.queue.size() == 0) begin
    fail($sformatf("cannot place a book in cycle %0d", target));
    return;
  end
  u_book.queue.insert(1, book);
  step(2);
  if (latest_cycle[int'(book.instrument)] != target) begin
    fail($sformatf(
         "book taken in cycle %0d, meant for %0d", latest_cycle[int'(book.instrument)], target));
  end
endtask

// R2: an update entering at the tick that would mark its instrument, or just after, clears the
// mark before the scanner can cancel
task automatic test_r2_entry_clears_starved_mark();
  record_t            rec;
  book_t              book;
  longint             fill_cycle;
  longint             tick;
  longint             stop_cycle;
  int                 mark;
  int                 cancels;
  logic        [31:0] starved_before;
  logic        [31:0] starved_after;
  int unsigned        instrument = 62;

  replay_start();
  rec = default_record();
  rec.skew = 32'd40 << 16;
  configure_one(instrument, rec);
  quote_book(instrument, 32'd15500, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);
  read_counter(CNT_STARVED, starved_before);

  for (int d = 0; d <= 2; d++) begin
    // Fill on a busy stream, then the update d cycles after the marking tick
    busy_on = 1'b1;
    step(10 + 37 * d);
    mark = u_sink.log.size();
    fill_resting(instrument, SIDE_BID, 20, fill_cycle);
    tick = first_mark_tick(fill_cycle + 2);
    book = make_book(
        instrument,
        u_book.take_sequence(
            instrument
        ),
        SHAPE_NORMAL,
        latest_book[instrument].bid[0].price + 32'd5
    );
    send_in_cycle(book, tick + longint'(d));
    note($sformatf(
         "fill in cycle %0d, tick in %0d, update in %0d", fill_cycle, tick, latest_cycle[instrument]
         ));
    step(100);
    busy_stop(stop_cycle);
    settle(40);

    // No cancel from the starvation rule, and the update's quote stands
    cancels = 0;
    for (int n = mark; n < u_sink.log.size(); n++) begin
      if (u_sink.log[n].req.instrument == INSTR_W'(instrument) &&
          u_sink.log[n].req.kind == REQ_CANCEL) begin
        cancels++;
        fail($sformatf("update at tick+%0d: %s", d, req_text(u_sink.log[n].req)));
      end
    end
    note($sformatf("update at tick+%0d: %0d cancels", d, cancels));
    check_latest(instrument, $sformatf("update at tick+%0d", d));
  end
  read_counter(CNT_STARVED, starved_after);
  if (starved_after != starved_before) begin
    fail($sformatf("starved counted %0d cancels", starved_after - starved_before));
  end
  sb.final_check(cycle);
endtask

// Replay and update of one instrument in adjacent cycles, and a replay meeting a fill
task automatic test_replay_update_adjacent();
  record_t            rec;
  record_t            rec_wide;
  book_t              book_old;
  book_t              book_next;
  req_log_t           found           [$];
  longint             fill_cycle;
  longint             gap_cycle;
  longint             beat_cycle;
  longint             commit_cycle;
  longint             stop_cycle;
  int                 mark;
  int                 replay_beats;
  logic        [31:0] dropped_before;
  logic        [31:0] dropped_after;
  logic        [31:0] position_before;
  logic        [31:0] position_after;
  logic        [31:0] replays_before;
  int unsigned        instruments     [$] = '{70, 71, 72, 73, 74, 75, 76, 77};
  logic        [31:0] replays_after;
  logic        [31:0] stale_before;
  logic        [31:0] stale_after;
  int                 offsets         [5] = '{-1, 1, 2, 3, 4};

  replay_start();
  rec = default_record();
  rec.skew = 32'd40 << 16;
  replay_quote_all(instruments, rec);
  read_generation();

  // Replay in the cycle before the update, and 1 to 4 cycles after it
  foreach (offsets[o]) begin
    int unsigned instrument;
    instrument = instruments[o];
    read_counter(CNT_REPLAY_DROPPED, dropped_before);
    book_old = latest_book[instrument];
    busy_on  = 1'b1;
    step(10);
    fill_resting(instrument, SIDE_BID, 30, fill_cycle);
    step(PICK_WAIT);
    mark = u_sink.log.size();
    book_next = make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL,
                          book_old.bid[0].price + 32'd9);
    gap_beside(book_next, offsets[o], gap_cycle, beat_cycle, replays_before);
    note($sformatf(
         "instrument %0d: update in cycle %0d, empty cycle %0d", instrument, beat_cycle, gap_cycle
         ));

    // A held record is discarded when the update writes the book store, three cycles on
    if (offsets[o] <= 3) expect_replays(replays_before, 1, 1, $sformatf("offset %0d", offsets[o]));
    else expect_replays(replays_before, 0, 1, $sformatf("offset %0d", offsets[o]));
    step(60);
    busy_stop(stop_cycle);
    settle(60);
    read_counter(CNT_REPLAY_DROPPED, dropped_after);

    // A replay behind the update never runs on the record it replaced
    instrument_log(mark, instrument, found);
    replay_beats = 0;
    foreach (found[n]) begin
      if (found[n].req.seq_num != book_old.seq_num[REQ_SEQ_W-1:0]) continue;
      replay_beats++;
      if (offsets[o] > 0)
        fail($sformatf("replay on the replaced book: %s", req_text(found[n].req)));
      else if (found[n].valid_cycle - gap_cycle > longint'(LATENCY_LIMIT)) begin
        fail($sformatf("replay request %0d cycles after its entry", found[n].valid_cycle - gap_cycle
             ));
      end
    end
    note($sformatf(
         "replay %0d cycles from the update: %0d dropped, %0d requests from it",
         offsets[o],
         dropped_after - dropped_before,
         replay_beats
         ));
    if (offsets[o] < 0 && replay_beats == 0) fail("no request from the replay in the empty cycle");
    if (dropped_after - dropped_before != ((offsets[o] >= 1 && offsets[o] <= 3) ? 32'd1 : 32'd0))
    begin
      fail($sformatf(
           "replay %0d cycles from the update: %0d replays dropped",
           offsets[o],
           dropped_after - dropped_before
           ));
    end
    check_latest(instrument, $sformatf("replay %0d cycles from the update", offsets[o]));
  end

  // Replay in the cycle after a duplicate book update, which is stale and leaves it passed
  read_counter(CNT_REPLAY_DROPPED, dropped_before);
  read_counter(CNT_STALE, stale_before);
  book_old = latest_book[instruments[6]];
  busy_on  = 1'b1;
  step(10);
  fill_resting(instruments[6], SIDE_BID, 30, fill_cycle);
  step(PICK_WAIT);
  mark = u_sink.log.size();
  gap_beside(book_old, 1, gap_cycle, beat_cycle, replays_before);
  expect_replays(replays_before, 1, 1, "replay behind a duplicate update");
  step(60);
  busy_stop(stop_cycle);
  settle(60);
  read_counter(CNT_REPLAY_DROPPED, dropped_after);
  read_counter(CNT_STALE, stale_after);
  instrument_log(mark, instruments[6], found);
  replay_beats = 0;
  foreach (found[n]) begin
    if (found[n].valid_cycle - gap_cycle <= longint'(LATENCY_LIMIT)) replay_beats++;
  end
  note($sformatf(
       "replay behind a duplicate update: %0d dropped, %0d requests from it",
       dropped_after - dropped_before,
       replay_beats
       ));
  if (dropped_after != dropped_before) fail("the replay behind a duplicate update was dropped");
  if (replay_beats == 0) fail("no request from the replay behind a duplicate update");
  if (stale_after - stale_before != 32'd1) begin
    fail($sformatf(
         "out_stale moved by %0d, expected 1 for the duplicate update", stale_after - stale_before
         ));
  end
  check_latest(instruments[6], "replay behind a duplicate update");

  // Replay entering in the cycle in which a fill sets the bit, which survives the entry
  rec_wide = rec;
  rec_wide.half_spread = 32'd4 << 16;
  u_axi.stage(instruments[7], rec_wide);
  busy_on = 1'b1;
  step(10);
  commit_read(commit_cycle);
  step(PICK_WAIT);
  mark = u_sink.log.size();
  replay_window = clock_count;
  read_counter(CNT_REPLAYS, replays_before);
  fill_resting(instruments[7], SIDE_BID, 30, fill_cycle);
  u_book.idle_permille = 1000;
  step();
  gap_cycle = clock_count;
  u_book.idle_permille = 0;
  step(5);
  note($sformatf(
       "instrument %0d: fill in cycle %0d, replay in cycle %0d",
       instruments[7],
       fill_cycle,
       gap_cycle
       ));
  if (gap_cycle - fill_cycle != 2) fail("the replay did not enter two cycles after the fill");
  expect_replays(replays_before, 1, 1, "replay as the fill sets the bit");
  step(40);
  busy_stop(stop_cycle);
  settle(60);
  read_counter(CNT_REPLAYS, replays_after);
  note($sformatf(
       "replay as the fill sets the bit: %0d replays in all", replays_after - replays_before));
  if (replays_after - replays_before < 32'd2)
    fail("the fill's replay bit did not survive the entry");
  check_latest(instruments[7], "replay as the fill sets the bit");

  // Replay entering 1 to 19 cycles before a fill of its instrument
  rec_wide = rec;
  rec_wide.half_spread = 32'd5 << 16;
  u_axi.stage(instruments[5], rec_wide);
  read_counter(CNT_POSITION, position_before);
  busy_on = 1'b1;
  step(10);
  commit_read(commit_cycle);
  step(PICK_WAIT);
  mark = u_sink.log.size();
  gap_now(gap_cycle, replays_before);
  step(3);
  fill_resting(instruments[5], SIDE_BID, 30, fill_cycle);
  step(4);
  expect_replays(replays_before, 1, 1, "replay before the fill");
  note($sformatf(
       "instrument %0d: replay in cycle %0d, fill in cycle %0d",
       instruments[5],
       gap_cycle,
       fill_cycle
       ));
  if (fill_cycle - gap_cycle < 1 || fill_cycle - gap_cycle > 19) begin
    fail("the fill is outside the replay's recent-fill window");
  end
  step(40);
  busy_stop(stop_cycle);
  settle(60);
  read_counter(CNT_POSITION, position_after);

  // The replay sends no quote, and the one behind the fill requotes
  instrument_log(mark, instruments[5], found);
  foreach (found[n]) begin
    if (found[n].req.kind != REQ_CANCEL &&
        found[n].valid_cycle - gap_cycle <= longint'(LATENCY_LIMIT)) begin
      fail($sformatf("replay that met a fill sent %s", req_text(found[n].req)));
    end
  end
  if (position_after == position_before) fail("outcome position not counted for the replay");
  check_latest(instruments[5], "replay meeting a fill");
  sb.final_check(cycle);
endtask

// One update per cycle with fills, first with gaps in the stream and then without
task automatic test_replay_throughput_with_fills();
  int unsigned        instruments   [$];
  record_t            rec;
  longint             phase_cycle   [3];
  longint             phase_accepted[3];
  logic        [31:0] phase_replays [3];
  int                 phase_mark    [4];
  string              phase_name    [3] = '{"with gaps", "without gaps", "after the stream"};
  int                 replayed;
  longint             worst_direct;
  longint             worst_replay;
  longint             updates;
  longint             cycles;
  logic        [31:0] starved;

  replay_start();
  rec = default_record();
  for (int i = 0; i < 64; i++) instruments.push_back(i);
  configure(instruments, rec);
  u_book.instrument_base = 0;
  u_book.instrument_count = 64;
  u_book.mix = MIX_UNIFORM;
  u_book.odd_shape_permille = 10;
  watch_book_ready = 1'b1;

  // Gaps in the first half, none in the second
  u_book.idle_permille = 150;
  u_book.random_traffic(8);
  read_counter(CNT_REPLAYS, phase_replays[0]);
  phase_cycle[0] = clock_count;
  phase_accepted[0] = u_book.accepted;
  phase_mark[0] = u_sink.log.size();
  fork
    u_book.stream_traffic(11000);
    random_fills(11600, 30);
    begin
      while (u_book.accepted < phase_accepted[0] + 5000) step();
      u_book.idle_permille = 0;
      step(8);
      phase_cycle[1] = clock_count;
      phase_accepted[1] = u_book.accepted;
      phase_mark[1] = u_sink.log.size();
      read_counter(CNT_REPLAYS, phase_replays[1]);
      note("stream without gaps from here");
      while (u_book.accepted < phase_accepted[1] + 5500) step();
      phase_cycle[2] = clock_count;
      phase_accepted[2] = u_book.accepted;
      phase_mark[2] = u_sink.log.size();
      read_counter(CNT_REPLAYS, phase_replays[2]);
    end
  join
  u_book.drain();
  watch_book_ready = 1'b0;
  note("traffic done");
  settle();
  phase_mark[3] = u_sink.log.size();
  read_counter(CNT_STARVED, starved);

  // Latency of each half and of the tail, and the rate of each half
  for (int phase = 0; phase < 3; phase++) begin
    replayed = 0;
    worst_direct = -1;
    worst_replay = -1;
    check_entries(phase_mark[phase], phase_mark[phase+1], phase_name[phase], replayed, worst_direct,
                  worst_replay);
    $display(
        "REPLAY_TRAFFIC %s: %0d requests, worst latency %0d from a book, %0d from a replay (%0d)",
        phase_name[phase], phase_mark[phase+1] - phase_mark[phase], worst_direct, worst_replay,
        replayed);
    if (worst_direct > longint'(LATENCY_LIMIT) || worst_replay > longint'(LATENCY_LIMIT)) begin
      fail($sformatf("latency above %0d cycles", LATENCY_LIMIT));
    end
    if (phase == 2) continue;
    updates = phase_accepted[phase+1] - phase_accepted[phase];
    cycles  = phase_cycle[phase+1] - phase_cycle[phase];
    $display("REPLAY_TRAFFIC %s: %0d updates in %0d cycles, %0d replays counted",
             phase_name[phase], updates, cycles, phase_replays[phase+1] - phase_replays[phase]);
    if (phase == 1 && updates + 4 < cycles) fail("the book stream fell below one update per cycle");
    if (phase == 1 && phase_replays[2] != phase_replays[1]) begin
      fail("a replay entered while a beat came every cycle");
    end
  end
  note($sformatf("%0d starved cancels", starved));
  refresh_and_check(instruments);
  check_outcome_sum();
  sb.final_check(cycle);
endtask

// Replays, dropped replays and the outcome sum
task automatic test_replay_counters();
  record_t            rec;
  book_t              book_next;
  logic        [31:0] counts_before  [COUNTERS];
  logic        [31:0] counts_after   [COUNTERS];
  longint             fill_cycle;
  longint             commit_cycle;
  longint             gap_cycle;
  longint             beat_cycle;
  longint             stop_cycle;
  logic        [31:0] outcomes;
  logic        [31:0] replays_before;
  int unsigned        instruments    [       $] = '{80, 81};
  int                 expected       [COUNTERS];

  replay_start();
  rec = default_record();
  rec.skew = 32'd40 << 16;
  replay_quote_all(instruments, rec);
  step(50);
  u_axi.read_counters(counts_before);

  // One replay for a fill on a quiet book
  fill_resting(80, SIDE_BID, 30, fill_cycle);
  settle(60);

  // One replay for each of two commits. One instrument per commit keeps the two replays apart,
  // so the output budget throttles neither.
  rec.half_spread = 32'd4 << 16;
  foreach (instruments[n]) begin
    u_axi.stage(instruments[n], rec);
    commit_read(commit_cycle);
    settle(60);
  end

  // A replay dropped behind a newer update, and the replay that follows it
  busy_on = 1'b1;
  step(10);
  fill_resting(81, SIDE_ASK, 30, fill_cycle);
  step(PICK_WAIT);
  book_next =
      make_book(81, u_book.take_sequence(81), SHAPE_NORMAL, latest_book[81].bid[0].price + 32'd7);
  gap_beside(book_next, 1, gap_cycle, beat_cycle, replays_before);
  expect_replays(replays_before, 1, 1, "replay behind the update");
  step(40);
  busy_stop(stop_cycle);
  settle(60);
  step(50);
  u_axi.read_counters(counts_after);

  // Compare the deltas
  foreach (expected[c]) expected[c] = -1;
  expected[CNT_REPLAYS] = 5;
  expected[CNT_REPLAY_DROPPED] = 1;
  expected[CNT_STALE] = 1;
  expected[CNT_STARVED] = 0;
  expected[CNT_FILLS] = 2;
  for (int c = 0; c < int'(COUNTERS); c++) begin
    note($sformatf("%s moved by %0d", COUNTER_NAMES[c], counts_after[c] - counts_before[c]));
    if (expected[c] >= 0 && counts_after[c] - counts_before[c] != 32'(expected[c])) begin
      fail($sformatf(
           "%s moved by %0d, expected %0d",
           COUNTER_NAMES[c],
           counts_after[c] - counts_before[c],
           expected[c]
           ));
    end
  end

  // Outcomes cover updates and replays
  outcomes = '0;
  for (int c = CNT_OUTCOME_FIRST; c <= CNT_OUTCOME_LAST; c++) outcomes += counts_after[c];
  note($sformatf(
       "outcomes %0d, accepted %0d, replays %0d",
       outcomes,
       counts_after[CNT_ACCEPTED],
       counts_after[CNT_REPLAYS]
       ));
  if (outcomes != counts_after[CNT_ACCEPTED] + counts_after[CNT_REPLAYS]) begin
    fail("the outcome sum differs from accepted plus replays");
  end
  check_outcome_sum();
  foreach (instruments[n]) check_latest(instruments[n], "after the counted replays");
  sb.final_check(cycle);
endtask

// A quote throttled by its bucket is retried by replays until a token is there
task automatic test_replay_throttled_retry();
  record_t            rec;
  book_t              book;
  req_log_t           found            [$];
  longint             update_cycle;
  longint             earliest;
  longint             ask_valid;
  int                 mark;
  bit                 timed_out;
  logic        [31:0] replays_before;
  logic        [31:0] replays_after;
  logic        [31:0] replays_idle;
  logic        [31:0] throttled_before;
  logic        [31:0] throttled_after;
  int unsigned        instrument = 90;

  replay_start();
  rec = default_record();
  rec.token_depth = 8'd1;
  rec.token_shift = 5'd8;
  configure_one(instrument, rec);
  read_generation();
  read_counter(CNT_REPLAYS, replays_before);
  read_counter(CNT_THROTTLED, throttled_before);

  // One token: the bid goes and the ask waits for the refill
  book = make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL, 32'd16000);
  mark = u_sink.log.size();
  u_book.send(book, update_cycle);
  wait_instrument(mark, instrument, 2, 1000, timed_out);
  step(40);
  instrument_log(mark, instrument, found);
  if (found.size() != 2) begin
    fail($sformatf("%0d requests, expected the bid and later the ask", found.size()));
    dump_requests(mark);
  end
  ask_valid = -1;
  foreach (found[n]) begin
    if (found[n].req.side == SIDE_ASK) ask_valid = found[n].valid_cycle;
    if (found[n].req.side == SIDE_BID &&
        found[n].valid_cycle - update_cycle > longint'(LATENCY_LIMIT))
    begin
      fail("the bid did not go with its update");
    end
  end

  // The bucket is full again 2^token_shift cycles after the bid's resolution
  earliest = update_cycle + longint'(STAGE_RESOLVE) + (64'd1 << rec.token_shift) + 2;
  if (ask_valid >= 0) begin
    note($sformatf(
         "ask new %0d cycles after its update, %0d after the token was due",
         ask_valid - update_cycle,
         ask_valid - earliest
         ));
    if (ask_valid < earliest) fail("the ask went before its token was available");
  end
  read_counter(CNT_REPLAYS, replays_after);
  read_counter(CNT_THROTTLED, throttled_after);
  note($sformatf(
       "%0d replays and %0d throttled outcomes while the ask waited",
       replays_after - replays_before,
       throttled_after - throttled_before
       ));
  if (replays_after - replays_before < 32'd2) fail("the throttled ask was not retried by replays");

  // Replays stop once the quote is out
  step(200);
  read_counter(CNT_REPLAYS, replays_idle);
  if (replays_idle != replays_after) begin
    fail($sformatf("%0d replays on an idle engine", replays_idle - replays_after));
  end
  settle(40);
  check_latest(instrument, "after the retried ask");
  sb.final_check(cycle);
endtask

// An instrument with no book since reset is never replayed, whatever sets its bit
task automatic test_replay_unseen_instrument();
  record_t            rec;
  longint             fill_cycle;
  logic        [31:0] replays_before;
  logic        [31:0] replays_after;
  int unsigned        instrument = 95;

  replay_start();
  read_counter(CNT_REPLAYS, replays_before);

  // Commit and fill before the first book
  rec = default_record();
  rec.skew = 32'd40 << 16;
  configure_one(instrument, rec);
  u_fill.send(u_fill.make_fill(instrument, SIDE_BID, 40), fill_cycle);
  step(2 * int'(REPLAY_EPOCH) + 100);
  if (requests_since(0) != 0) fail("requests for an instrument with no book");
  read_counter(CNT_REPLAYS, replays_after);
  if (replays_after != replays_before) begin
    fail($sformatf("%0d replays of an instrument with no book", replays_after - replays_before));
  end
  note("commit and fill without a book: no replay, no request");

  // The first book quotes with the position and record it finds
  quote_book(instrument, 32'd17000, REQ_NEW, REQ_NEW, "first book", scratch_book);
  settle(40);
  read_counter(CNT_REPLAYS, replays_after);
  if (replays_after != replays_before) begin
    fail($sformatf("%0d replays after the first book", replays_after - replays_before));
  end
  check_latest(instrument, "after the first book");
  sb.final_check(cycle);
endtask

// Commit meeting an update of a quiet instrument a few cycles either side
task automatic test_replay_commit_meets_update();
  record_t            rec;
  book_t              book;
  longint             commit_cycle;
  longint             update_cycle;
  longint             offset;
  logic        [31:0] replays_before;
  logic        [31:0] replays_after;
  bit                 covered         [longint];
  int unsigned        instrument = 85;

  replay_start();
  rec = default_record();
  rec.skew = 32'd40 << 16;
  configure_one(instrument, rec);
  quote_book(instrument, 32'd18000, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);

  for (int k = 0; k < 10; k++) begin
    // Stage a new spread, then send the update and the commit a few cycles apart
    rec.half_spread = (k % 2 == 0) ? 32'd3 << 16 : 32'd2 << 16;
    u_axi.stage(instrument, rec);
    read_counter(CNT_REPLAYS, replays_before);
    book = make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL,
                     32'd18000 + 32'(k * 3));
    fork
      begin
        step(k);
        u_book.send(book, update_cycle);
      end
      begin
        step(5);
        commit_read(commit_cycle);
      end
    join
    settle(60);
    read_counter(CNT_REPLAYS, replays_after);
    offset = update_cycle - commit_cycle;
    covered[offset] = 1'b1;
    note($sformatf(
         "update in c%s%0d: %0d replays",
         (offset < 0) ? "" : "+",
         offset,
         replays_after - replays_before
         ));

    // The bits set at the end of c+1 survive an entry up to c+1
    if (offset <= 1 && replays_after == replays_before) begin
      fail($sformatf(
           "no replay after a commit met by an update in c%s%0d", (offset < 0) ? "" : "+", offset));
    end
    check_latest(instrument, $sformatf("update in c%s%0d", (offset < 0) ? "" : "+", offset));
  end
  for (longint d = -1; d <= 2; d++) begin
    if (!covered.exists(d)) fail($sformatf("no update arranged in c%s%0d", (d < 0) ? "" : "+", d));
  end
  sb.final_check(cycle);
endtask

`TMQ_TEST("replay_fill_quiet_book", test_replay_fill_quiet_book)
`TMQ_TEST("replay_throttled_retry", test_replay_throttled_retry)
`TMQ_TEST("replay_commit_meets_update", test_replay_commit_meets_update)
`TMQ_TEST("replay_unseen_instrument", test_replay_unseen_instrument)
`TMQ_TEST("replay_commit_quiet_book", test_replay_commit_quiet_book)
`TMQ_TEST("replay_commit_all_half_load", test_replay_commit_all_half_load)
`TMQ_TEST("r1_prefetch_then_update_then_commit", test_r1_prefetch_then_update_then_commit)
`TMQ_TEST("r2_starved_replay_cancels", test_r2_starved_replay_cancels)
`TMQ_TEST("r2_entry_clears_starved_mark", test_r2_entry_clears_starved_mark)
`TMQ_TEST("replay_update_adjacent", test_replay_update_adjacent)
`TMQ_TEST("replay_throughput_with_fills", test_replay_throughput_with_fills)
`TMQ_TEST("replay_counters", test_replay_counters)
