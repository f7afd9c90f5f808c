// Design-review cases at the ports

// Ack landing around the resolution of an update that wants to change both sides
task automatic test_ack_meets_pending_store();
  record_t         rec;
  book_t           book_2;
  logic     [31:0] mid;
  longint          update_cycle;
  int              mark;
  int              found;
  req_log_t        entry;
  bit              enable;
  logic     [31:0] price;
  logic     [31:0] quantity;

  rec = default_record();
  configure_one(20, rec);
  mid = 32'd11000;
  quote_book(20, mid, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);

  for (int delay = 12; delay <= 26; delay++) begin
    u_oe.auto_ack = 1'b0;

    // Replace in flight, held at order entry
    mid += 40;
    quote_book(20, mid, REQ_REPLACE, REQ_REPLACE, "first move", scratch_book);

    // Second move, with the acks timed around its resolution
    mid += 40;
    book_2 = make_book(20, u_book.take_sequence(20), SHAPE_NORMAL, mid);
    mark   = u_sink.log.size();
    u_book.send(book_2, update_cycle);
    if (!u_oe.release_ack(20, SIDE_BID, -1, update_cycle + longint'(delay)))
      fail("no held bid ack");
    if (!u_oe.release_ack(20, SIDE_ASK, -1, update_cycle + longint'(delay) + 1))
      fail("no held ask ack");
    u_oe.auto_ack = 1'b1;
    settle(60);

    // Exactly one request per side from the second move, at its price
    for (int s = 0; s < 2; s++) begin
      found = 0;
      model_side(book_2, rec, 0, side_e'(s), enable, price, quantity);
      for (int n = mark; n < u_sink.log.size(); n++) begin
        entry = u_sink.log[n];
        if (entry.req.side != side_e'(s) || entry.req.instrument != 20) continue;
        found++;
        expect_request(entry, REQ_REPLACE, side_e'(s), 20, price, quantity, $sformatf(
                       "ack %0d cycles after the update", delay));
        if (entry.req.seq_num != book_2.seq_num[REQ_SEQ_W-1:0]) begin
          fail($sformatf(
               "ack at +%0d: request carries sequence %0d, not the second move's",
               delay,
               entry.req.seq_num
               ));
        end
      end
      if (found != 1) begin
        fail($sformatf(
             "ack at +%0d: %0d %s requests from the second move, expected 1",
             delay,
             found,
             side_name(
                 side_e'(s)
             )
             ));
      end
    end
    check_resting(20, book_2, rec, 0, $sformatf("ack at +%0d", delay));
    note($sformatf("ack %0d cycles after the update: checked", delay));
  end
  sb.final_check(cycle);
endtask

// A fill after the snapshot suppresses the update's direct requests, and the replay requotes
task automatic test_fill_after_snapshot();
  record_t        rec;
  book_t          book;
  logic    [31:0] mid;
  longint         update_cycle;
  longint         fill_cycle;
  int             offsets       [5] = '{0, 1, 10, 19, 20};
  int             mark;
  int             sent;
  int             fill_quantity;
  logic    [31:0] count_before;
  logic    [31:0] count_after;

  rec = default_record();
  rec.hard_limit = 32'd100;
  rec.soft_limit = 32'd100;
  rec.base_size = 32'd50;
  rec.lot = 32'd1;
  rec.skew = '0;
  rec.widen = '0;
  u_axi.pos_load(21, 32'sd60);
  tb_position[21] = 60;
  configure_one(21, rec);
  mid = 32'd9000;
  quote_book(21, mid, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);

  foreach (offsets[o]) begin
    read_counter(CNT_POSITION, count_before);
    mid += 30;
    book = make_book(21, u_book.take_sequence(21), SHAPE_NORMAL, mid);
    fill_quantity = (o % 2 == 0) ? 30 : -30;
    mark = u_sink.log.size();

    // Book and fill handshakes offsets[o] cycles apart
    fork
      u_book.send(book, update_cycle);
      begin
        if (offsets[o] > 0) step(offsets[o]);
        u_fill.send(u_fill.make_fill(21, (fill_quantity > 0) ? SIDE_BID : SIDE_ASK, fill_quantity),
                    fill_cycle);
      end
    join
    step(40);
    sent = 0;
    for (int n = mark; n < u_sink.log.size(); n++) begin
      if (u_sink.log[n].req.seq_num == book.seq_num[REQ_SEQ_W-1:0] &&
          u_sink.log[n].valid_cycle <= update_cycle + longint'(LATENCY_LIMIT)) begin
        sent++;
      end
    end
    read_counter(CNT_POSITION, count_after);
    note($sformatf("fill %0d cycles after the update: %0d direct requests",
                   fill_cycle - update_cycle, sent));
    if (fill_cycle - update_cycle >= 1 && fill_cycle - update_cycle <= 19) begin
      if (sent != 0) fail("an update followed by a fill within 19 cycles sent requests");
      if (count_after != count_before + 1) fail("outcome position not counted");
    end else begin
      if (sent == 0) fail("an update outside the fill window sent nothing");
      if (count_after != count_before) fail("outcome position counted outside the fill window");
    end

    // The fill's replay brings the quote to the new position on the quiet book
    settle(40);
    check_resting(21, book, rec, tb_position[21], "after the fill's replay");

    // Next update carries the new position
    quote_book(21, mid + 5, REQ_REPLACE, REQ_REPLACE, "update after the fill", scratch_book);
    settle(40);
  end
  sb.final_check(cycle);
endtask

// Kill with a replace valid on a stalled port and the other side's replace queued behind it,
// the beat answered in each way
task automatic test_kill_replace_on_port();
  record_t            rec;
  logic        [31:0] mid;
  logic        [31:0] dropped_before;
  logic        [31:0] dropped_after;
  longint             kill_cycle;
  int                 statuses      [3] = '{int'(ACK_ACCEPTED), int'(ACK_REJECT_OTHER),
                                            int'(ACK_REJECT_UNKNOWN)};
  int unsigned        instrument;
  int                 mark;
  int                 bid_cancels;

  rec = default_record();
  for (int v = 0; v < 3; v++) begin
    instrument = 40 + v;
    configure_one(instrument, rec);
    mid = 32'd7000 + 32'(v * 1000);
    quote_book(instrument, mid, REQ_NEW, REQ_NEW, "first update", scratch_book);
    settle(40);
    read_counter(CNT_DROPPED, dropped_before);

    // Replace waiting on a stalled port
    u_oe.auto_ack = 1'b0;
    u_sink.ready_permille = 0;
    u_book.push(make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL, mid + 50));
    step(40);
    if (!req_valid || req_data.kind != REQ_REPLACE) fail("no replace waiting on the port");
    mark = u_sink.log.size();
    u_axi.kill(1'b1, kill_cycle);
    step(10);
    u_sink.ready_permille = 1000;
    step(10);

    // Answer the replace, then let the cancels go
    void'(u_oe.release_ack(instrument, SIDE_BID, statuses[v]));
    step(30);
    u_oe.release_all();
    u_oe.auto_ack = 1'b1;
    settle();
    read_counter(CNT_DROPPED, dropped_after);

    // The beat on the port went out, the queued ask was withdrawn, and both sides end cancelled
    for (int n = mark; n < u_sink.log.size(); n++) begin
      if (u_sink.log[n].req.kind != REQ_CANCEL && u_sink.log[n].valid_cycle >= kill_cycle + 4) begin
        fail($sformatf("status %0d: %s valid %0d cycles after the kill", statuses[v],
                       req_text(u_sink.log[n].req), u_sink.log[n].valid_cycle - kill_cycle));
      end
    end
    if (count_requests(mark, instrument, SIDE_ASK, REQ_REPLACE) != 0) begin
      fail("the queued ask replace was sent under the kill");
    end
    if (count_requests(mark, instrument, SIDE_ASK, REQ_CANCEL) != 1) begin
      fail($sformatf("status %0d: %0d ask cancels, expected 1", statuses[v],
                     count_requests(mark, instrument, SIDE_ASK, REQ_CANCEL)));
    end
    bid_cancels = (statuses[v] == int'(ACK_REJECT_UNKNOWN)) ? 0 : 1;
    if (count_requests(mark, instrument, SIDE_BID, REQ_CANCEL) != bid_cancels) begin
      fail($sformatf("status %0d: %0d bid cancels, expected %0d", statuses[v],
                     count_requests(mark, instrument, SIDE_BID, REQ_CANCEL), bid_cancels));
    end
    if (dropped_after - dropped_before != 1) begin
      fail($sformatf("status %0d: dropped moved by %0d, expected 1 for the withdrawal", statuses[v],
                     dropped_after - dropped_before));
    end
    for (int s = 0; s < 2; s++) begin
      if (u_oe.book_orders[instrument][s].live) begin
        fail($sformatf("status %0d: instr %0d %s still live after the kill", statuses[v],
                       instrument, side_name(side_e'(s))));
      end
    end
    clear_kill();
    note($sformatf("replace answered with status %0d: no quote left", statuses[v]));
  end
  sb.final_check(cycle);
endtask

// Pull two instruments in consecutive cycles from a quiet port: the first sends both cancels,
// and the second has Q = 2 in its resolution, so its ask cancel is owed
task automatic pull_back_to_back(input int unsigned first, input int unsigned second,
                                 output book_t second_book, output longint second_cycle);
  book_t  first_book;
  longint first_cycle;
  first_book = make_book(first, u_book.take_sequence(first), SHAPE_EMPTY, 32'd1000);
  second_book = make_book(second, u_book.take_sequence(second), SHAPE_EMPTY, 32'd1000);
  u_book.push(first_book);
  u_book.push(second_book);
  u_book.drain();
  second_cycle = book_cycle_of[update_key(second_book.instrument,
                                          second_book.seq_num[REQ_SEQ_W-1:0])];
  first_cycle = book_cycle_of[update_key(first_book.instrument, first_book.seq_num[REQ_SEQ_W-1:0])];
  if (second_cycle != first_cycle + 1) fail("the two pulls were not back to back");
endtask

// Direct requests of an update since a mark, valid by u+24
function automatic int direct_requests(int mark, book_t book, longint update_cycle);
  int count;
  count = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument == book.instrument &&
        u_sink.log[n].req.seq_num == book.seq_num[REQ_SEQ_W-1:0] &&
        u_sink.log[n].valid_cycle <= update_cycle + longint'(LATENCY_LIMIT)) begin
      count++;
    end
  end
  return count;
endfunction

// A cancel that the port cannot take is owed and sent later, with far more than 64 requests
// unacknowledged
task automatic test_cancel_owed_slots_full();
  int unsigned        instruments [$];
  int unsigned        quoted      [$] = '{30, 31, 32};
  record_t            rec;
  book_t              pull_book;
  longint             update_cycle;
  logic        [31:0] owed_before;
  logic        [31:0] owed_after;
  int                 mark;
  int                 n;

  rec = default_record();
  for (int i = 0; i < 100; i++) instruments.push_back(100 + i);
  foreach (quoted[q]) instruments.push_back(quoted[q]);
  configure(instruments, rec);
  foreach (quoted[q]) begin
    quote_book(quoted[q], 32'd20000 + 32'(quoted[q] * 100), REQ_NEW, REQ_NEW, "first update",
               scratch_book);
  end
  settle(40);

  // 200 news unacknowledged
  u_oe.auto_ack = 1'b0;
  for (int i = 0; i < 100; i++) begin
    u_book.push(u_book.next_book(100 + i, SHAPE_NORMAL));
    step(2);
  end
  settle(40);
  note($sformatf("%0d requests unacknowledged", u_oe.unacked));
  if (u_oe.unacked != 200) fail($sformatf("%0d news unacknowledged, expected 200", u_oe.unacked));

  // A pull still sends both cancels directly
  mark = u_sink.log.size();
  pull_book = make_book(30, u_book.take_sequence(30), SHAPE_BID_ONLY, 32'd23000);
  u_book.send(pull_book, update_cycle);
  step(40);
  if (direct_requests(mark, pull_book, update_cycle) != 2) begin
    fail($sformatf("%0d direct cancels of 30 with 200 unacked, expected 2",
                   direct_requests(mark, pull_book, update_cycle)));
  end

  // Back-to-back pulls: the budget owes exactly one cancel, sent by the scanner
  read_counter(CNT_OWED, owed_before);
  mark = u_sink.log.size();
  pull_back_to_back(31, 32, pull_book, update_cycle);
  step(200);
  read_counter(CNT_OWED, owed_after);
  if (owed_after - owed_before != 1) begin
    fail($sformatf("owed counter moved by %0d, expected 1", owed_after - owed_before));
  end
  if (direct_requests(mark, pull_book, update_cycle) != 1) begin
    fail("the second pull did not send its bid cancel directly");
  end
  n = first_request(mark, 32, SIDE_ASK, REQ_CANCEL);
  if (n < 0) begin
    fail("the owed ask cancel of 32 was never sent");
  end else begin
    if (u_sink.log[n].req.seq_num != 0) fail("owed cancel carries a sequence number");
    note($sformatf("owed cancel sent %0d cycles after its update",
                   u_sink.log[n].valid_cycle - update_cycle));
  end

  // Every pulled side ends not live
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle();
  foreach (quoted[q]) begin
    for (int s = 0; s < 2; s++) begin
      if (count_requests(0, quoted[q], side_e'(s), REQ_CANCEL) != 1) begin
        fail($sformatf("instrument %0d %s: %0d cancels, expected 1", quoted[q],
                       side_name(side_e'(s)), count_requests(0, quoted[q], side_e'(s), REQ_CANCEL)));
      end
      if (u_oe.book_orders[quoted[q]][s].live) begin
        fail($sformatf("instrument %0d %s still live after its cancel", quoted[q],
                       side_name(side_e'(s))));
      end
    end
  end
  sb.final_check(cycle);
endtask

// An update that wants exactly the request in flight leaves nothing to do after the ack
task automatic test_pending_equal_to_in_flight();
  record_t            rec;
  book_t              book_1;
  book_t              book_2;
  logic        [31:0] mid;
  int                 indices [$];
  logic        [31:0] base    [int];
  logic        [31:0] after   [int];
  int                 mark;

  rec = default_record();
  configure_one(22, rec);
  mid = 32'd13000;
  quote_book(22, mid, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);
  indices = '{CNT_UNCHANGED, CNT_IN_FLIGHT, CNT_REPLAYS, CNT_RELEASED};

  // Replace in flight, then the same book again: nothing to do
  u_oe.auto_ack = 1'b0;
  quote_book(22, mid + 40, REQ_REPLACE, REQ_REPLACE, "move", book_1);
  read_counter_set(indices, base);
  mark = u_sink.log.size();
  book_2 = book_1;
  book_2.seq_num = u_book.take_sequence(22);
  u_book.push(book_2);
  step(40);

  // A different book sets requote after ack, and the first one again clears it
  u_book.push(make_book(22, u_book.take_sequence(22), SHAPE_NORMAL, mid + 80));
  step(40);
  book_2 = book_1;
  book_2.seq_num = u_book.take_sequence(22);
  u_book.push(book_2);
  step(40);
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle(60);
  step(40);
  read_counter_set(indices, after);
  if (requests_since(mark) != 0) begin
    fail($sformatf("%0d requests after the in-flight replace was acked, expected none",
                   requests_since(mark)));
  end
  if (after[CNT_UNCHANGED] - base[CNT_UNCHANGED] != 2) begin
    fail($sformatf("unchanged moved by %0d, expected 2", after[CNT_UNCHANGED] - base[CNT_UNCHANGED]));
  end
  if (after[CNT_IN_FLIGHT] - base[CNT_IN_FLIGHT] != 1) begin
    fail($sformatf("in flight moved by %0d, expected 1", after[CNT_IN_FLIGHT] - base[CNT_IN_FLIGHT]));
  end
  if (after[CNT_REPLAYS] != base[CNT_REPLAYS]) fail("the ack asked for a replay");
  if (after[CNT_RELEASED] != base[CNT_RELEASED]) fail("the ack released a request");
  check_resting(22, book_1, rec, 0, "after the ack");
  sb.final_check(cycle);
endtask

// Reduce-only: a fill that flattens the position leaves nothing to send after the reject
task automatic test_reduce_only_fill_drops_pending();
  record_t            rec;
  logic        [31:0] mid;
  longint             update_cycle;
  longint             fill_cycle;
  int                 mark;
  int                 indices [$];
  logic        [31:0] base    [int];
  logic        [31:0] after   [int];

  rec = default_record();
  rec.mode = MODE_REDUCE_ONLY;
  rec.lot = 32'd1;
  rec.skew = '0;
  rec.widen = '0;
  u_axi.pos_load(23, 32'sd10);
  tb_position[23] = 10;
  configure_one(23, rec);
  mid = 32'd8000;
  quote_book(23, mid, REQ_NONE, REQ_NEW, "reduce-only first update", scratch_book);
  settle(40);
  indices = '{CNT_DROPPED, CNT_REJECTED};

  // Replace in flight, then a newer quote that sets requote after ack
  u_oe.auto_ack = 1'b0;
  quote_book(23, mid + 40, REQ_NONE, REQ_REPLACE, "move", scratch_book);
  u_book.send(make_book(23, u_book.take_sequence(23), SHAPE_NORMAL, mid + 80), update_cycle);
  step(30);
  read_counter_set(indices, base);

  // Fill the whole ask; the fill's replay finds the side flat and in flight
  mark = u_sink.log.size();
  void'(u_oe.fill_order(23, SIDE_ASK, 10));
  u_fill.send(u_fill.make_fill(23, SIDE_ASK, -10), fill_cycle);
  step(80);

  // The replace is unknown: the cancel after ack finds the side not live
  void'(u_oe.release_ack(23, SIDE_ASK, int'(ACK_REJECT_UNKNOWN)));
  u_oe.auto_ack = 1'b1;
  settle(60);
  read_counter_set(indices, after);
  for (int n = mark; n < u_sink.log.size(); n++) begin
    fail($sformatf("flat reduce-only instrument sent %s", req_text(u_sink.log[n].req)));
  end
  if (after[CNT_DROPPED] - base[CNT_DROPPED] != 1) begin
    fail($sformatf("dropped moved by %0d, expected 1", after[CNT_DROPPED] - base[CNT_DROPPED]));
  end
  if (after[CNT_REJECTED] - base[CNT_REJECTED] != 1) begin
    fail($sformatf("rejected moved by %0d, expected 1", after[CNT_REJECTED] - base[CNT_REJECTED]));
  end

  // A later update quotes nothing while flat
  quote_book(23, mid + 100, REQ_NONE, REQ_NONE, "update while flat", scratch_book);
  settle(40);
  for (int s = 0; s < 2; s++) begin
    if (u_oe.book_orders[23][s].live) begin
      fail($sformatf("flat reduce-only instrument has a resting %s", side_name(side_e'(s))));
      dump_requests(0);
    end
  end
  sb.final_check(cycle);
endtask

// Acks for requests sent before a reset are dropped
task automatic test_ack_after_reset();
  record_t        rec;
  logic    [31:0] mid;
  logic    [31:0] bad_before;
  logic    [31:0] bad_after;
  int             mark;
  int             stale_acks;

  rec = default_record();
  configure_one(24, rec);
  u_oe.auto_ack = 1'b0;
  quote_book(24, 32'd6000, REQ_NEW, REQ_NEW, "before the reset", scratch_book);
  stale_acks = u_oe.held.size();
  note($sformatf("%0d acks held across the reset", stale_acks));

  // Reset the engine alone; order entry keeps its held acks
  u_oe.reset_with_engine = 1'b0;
  reset_engine();
  u_oe.reset_with_engine = 1'b1;

  // Quote another instrument on the same slot numbers
  configure_one(25, rec);
  mid = 32'd6500;
  quote_book(25, mid, REQ_NEW, REQ_NEW, "after the reset", scratch_book);
  read_counter(CNT_BAD_ACK, bad_before);

  // Old acks first: both must be dropped
  for (int n = 0; n < stale_acks; n++) begin
    if (u_oe.held[n].ack.instrument != 24) fail("held acks out of order");
  end
  void'(u_oe.release_ack(24, SIDE_BID));
  void'(u_oe.release_ack(24, SIDE_ASK));
  step(20);
  read_counter(CNT_BAD_ACK, bad_after);
  if (bad_after != bad_before + 2)
    fail($sformatf("bad acks moved by %0d, expected 2", bad_after - bad_before));

  // Instrument 25 is still in flight: a move sets requote after ack, served by replays
  mark = u_sink.log.size();
  u_book.push(make_book(25, u_book.take_sequence(25), SHAPE_NORMAL, mid + 40));
  step(40);
  if (requests_since(mark) != 0) fail("a request went out while the side was in flight");
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle(60);
  if (requests_since(mark) != 2) begin
    fail($sformatf("%0d requests after the acks, expected 2", requests_since(mark)));
  end
  sb.final_check(cycle);
endtask

// Empty bucket and the ask in flight: a pull and then a quote behind it must not bypass the
// bucket when the ack comes back
task automatic test_token_supersede_pending_cancel();
  record_t            rec;
  record_t            unlimited;
  logic        [31:0] mid;
  book_t              quote;
  int                 mark;
  int                 indices   [$];
  logic        [31:0] base      [int];
  logic        [31:0] after     [int];

  rec = default_record();
  rec.mode = MODE_ASK_ONLY;
  rec.token_depth = 8'd2;
  rec.token_shift = 5'd24;
  configure_one(26, rec);
  mid = 32'd10000;
  indices = '{CNT_THROTTLED, CNT_REPLAYS};

  // New takes one token, the replace the last
  quote_book(26, mid, REQ_NONE, REQ_NEW, "first update", scratch_book);
  settle(40);
  u_oe.auto_ack = 1'b0;
  quote_book(26, mid + 40, REQ_NONE, REQ_REPLACE, "move", scratch_book);

  // A pull sets cancel after ack, then a quote sets requote after ack in its place
  mark = u_sink.log.size();
  u_book.push(make_book(26, u_book.take_sequence(26), SHAPE_BID_ONLY, mid));
  step(30);
  quote = make_book(26, u_book.take_sequence(26), SHAPE_NORMAL, mid + 90);
  last_book[26] = quote;
  u_book.push(quote);
  step(40);
  read_counter_set(indices, base);

  // The ack's replay finds no token: nothing goes out, and it is retried
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  step(400);
  read_counter_set(indices, after);
  if (requests_since(mark) != 0) begin
    fail($sformatf("%0d requests with an empty bucket, expected none", requests_since(mark)));
    dump_requests(mark);
  end
  if (after[CNT_THROTTLED] == base[CNT_THROTTLED]) fail("the replay after the ack was not throttled");
  if (after[CNT_REPLAYS] == base[CNT_REPLAYS]) fail("the ack asked for no replay");
  note($sformatf("%0d replays throttled while the bucket is empty",
                 after[CNT_THROTTLED] - base[CNT_THROTTLED]));

  // Lifting the limit requotes through the commit's replay
  unlimited = rec;
  unlimited.token_depth = '0;
  configure_one(26, unlimited);
  settle(60);
  if (requests_since(mark) != 1 || u_sink.log[mark].req.kind != REQ_REPLACE) begin
    fail($sformatf("%0d requests once the bucket was lifted, expected one replace",
                   requests_since(mark)));
  end
  check_resting(26, quote, unlimited, 0, "after the bucket was lifted");
  sb.final_check(cycle);
endtask

// Moves held at order entry with a newer book behind them, across commits
task automatic commit_case(input int unsigned instrument, input record_t expected,
                           input bit stage_own, input record_t own, input int commits,
                           inout logic [31:0] mid, input string what);
  book_t              book;
  int                 mark;
  int                 carried;
  logic        [31:0] generation;
  longint             commit_cycle;

  u_oe.auto_ack = 1'b0;
  mid += 40;
  quote_book(instrument, mid, REQ_REPLACE, REQ_REPLACE, {what, ": move"}, scratch_book);
  mid += 40;
  book = make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL, mid);
  last_book[instrument] = book;
  u_book.push(book);
  step(30);
  if (stage_own) u_axi.stage(instrument, own);
  for (int c = 0; c < commits; c++) begin
    u_axi.commit(commit_cycle);
    step(30);
  end
  mark = u_sink.log.size();
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle(60);
  u_axi.read_ok(REG_GENERATION, generation);

  // Both sides requoted from the newer book under the record and generation now in effect
  carried = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument != INSTR_W'(instrument)) continue;
    if (u_sink.log[n].req.seq_num == book.seq_num[REQ_SEQ_W-1:0]) carried++;
    if (u_sink.log[n].req.generation != generation[GEN_W-1:0]) begin
      fail($sformatf("%s: %s, generation now %0d", what, req_text(u_sink.log[n].req),
                     generation));
    end
  end
  if (carried != 2 || requests_since(mark) != 2) begin
    fail($sformatf("%s: %0d requests, %0d from the newer book, expected 2", what,
                   requests_since(mark), carried));
  end
  check_resting(instrument, book, expected, 0, what);
  note($sformatf("%s: requoted by replay", what));
endtask

// Requote after ack across a commit of another instrument, two commits and a commit of its own
task automatic test_commit_keeps_other_pending();
  record_t            rec;
  record_t            other;
  logic        [31:0] mid;
  int unsigned        instruments    [$] = '{27};

  rec = default_record();
  other = rec;
  other.half_spread = 32'd7 << 16;
  configure_one(27, rec);
  configure_one(28, rec);
  mid = 32'd14000;
  quote_book(27, mid, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);

  u_axi.stage(28, other);
  commit_case(27, rec, 1'b0, rec, 1, mid, "commit of another instrument");
  commit_case(27, rec, 1'b0, rec, 2, mid, "two commits");
  commit_case(27, other, 1'b1, other, 1, mid, "commit of its own record");
  refresh_and_check(instruments);
  sb.final_check(cycle);
endtask

// Two requests wanted per update at one update per cycle: from a quiet port the budget passes
// both requests of the first update and one of each later update, and replays send the rest
task automatic test_output_budget_two_per_update();
  int unsigned instruments[$];
  record_t     rec;
  int          mark;
  int          direct;
  longint      key;
  longint      latency;
  longint      worst;
  longint      last_update;

  rec = default_record();
  for (int i = 0; i < 48; i++) instruments.push_back(200 + i);
  configure(instruments, rec);
  mark = u_sink.log.size();
  for (int i = 0; i < 48; i++) u_book.push(u_book.next_book(200 + i, SHAPE_NORMAL));
  u_book.drain();
  last_update = u_book.last_cycle;
  settle();

  // Direct requests by u+24, the rest only after the burst
  direct = 0;
  worst = -1;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    key = update_key(u_sink.log[n].req.instrument, u_sink.log[n].req.seq_num);
    if (!book_cycle_of.exists(key)) continue;
    latency = u_sink.log[n].valid_cycle - book_cycle_of[key];
    if (latency <= longint'(LATENCY_LIMIT)) begin
      direct++;
      if (latency > worst) worst = latency;
    end else if (u_sink.log[n].valid_cycle < last_update + longint'(LATENCY_LIMIT)) begin
      fail($sformatf("%s valid %0d cycles after its update, during the burst",
                     req_text(u_sink.log[n].req), latency));
    end
  end
  note($sformatf("%0d of 96 wanted requests sent directly, worst latency %0d, %0d in all", direct,
                 worst, requests_since(mark)));
  if (direct != 49) fail($sformatf("%0d direct requests, the budget passes 49", direct));
  if (requests_since(mark) != 96) begin
    fail($sformatf("%0d requests in all, expected 96", requests_since(mark)));
  end
  refresh_and_check(instruments);
  sb.final_check(cycle);
endtask

// Fills in consecutive cycles add up
task automatic test_fill_back_to_back();
  record_t            rec;
  logic signed [31:0] value;
  int                 quantities[6] = '{5, 3, -2, 7, 11, -4};

  rec = default_record();
  u_axi.pos_load(29, 32'sd100);
  tb_position[29] = 100;
  for (int n = 0; n < 6; n++) begin
    u_fill.push(u_fill.make_fill(29, (quantities[n] > 0) ? SIDE_BID : SIDE_ASK, quantities[n]));
    if (n % 2 == 1) u_fill.push(u_fill.make_fill(30, SIDE_BID, 1));
  end
  u_fill.drain();
  step(10);
  u_axi.pos_read(29, value);
  if (value != 120) fail($sformatf("position of 29 reads %0d, expected 120", value));
  u_axi.pos_read(30, value);
  if (value != 3) fail($sformatf("position of 30 reads %0d, expected 3", value));

  // Saturation at the positive end
  u_axi.pos_load(31, 32'sh7FFF_FFF0);
  u_fill.push(u_fill.make_fill(31, SIDE_BID, 100));
  u_fill.push(u_fill.make_fill(31, SIDE_BID, 100));
  u_fill.drain();
  step(10);
  u_axi.pos_read(31, value);
  if (value != 32'sh7FFF_FFFF) fail($sformatf("position of 31 reads %0d, expected 2^31-1", value));

  // The quote uses the summed position
  configure_one(29, rec);
  quote_book(29, 32'd9000, REQ_NEW, REQ_NEW, "quote at position 120", scratch_book);
  settle(40);
  sb.final_check(cycle);
endtask

// Kill while a new is unacked and the book is quiet
task automatic test_kill_new_unacked_quiet_book();
  record_t rec;
  longint  kill_cycle;
  int      mark;
  int      cancels;

  rec = default_record();
  configure_one(32, rec);
  u_oe.auto_ack = 1'b0;
  quote_book(32, 32'd12000, REQ_NEW, REQ_NEW, "new before the kill", scratch_book);
  u_axi.kill(1'b1, kill_cycle);
  step(10);
  mark = u_sink.log.size();
  u_oe.release_all();
  step(60);
  cancels = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.kind == REQ_CANCEL && u_sink.log[n].req.instrument == 32) cancels++;
  end
  if (cancels != 2) fail($sformatf("%0d cancels after the acks, expected 2", cancels));
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle();
  for (int s = 0; s < 2; s++) begin
    if (u_oe.book_orders[32][s].live) fail("quote still live after the kill");
  end
  clear_kill();
  sb.final_check(cycle);
endtask

// An update met by a fill on a quiet book: the fill's replay requotes at the new position
task automatic test_update_meets_fill_quiet_book();
  record_t rec;
  book_t   book;
  longint  update_cycle;
  longint  fill_cycle;
  int      mark;

  rec = default_record();
  configure_one(33, rec);
  quote_book(33, 32'd16000, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);

  mark = u_sink.log.size();
  book = make_book(33, u_book.take_sequence(33), SHAPE_NORMAL, 32'd16060);
  last_book[33] = book;
  fork
    u_book.send(book, update_cycle);
    begin
      step(5);
      void'(u_oe.fill_order(33, SIDE_BID, 10));
      u_fill.send(u_fill.make_fill(33, SIDE_BID, 10), fill_cycle);
    end
  join
  step(200);

  // Nothing direct, then one replace per side from the stored book
  if (direct_requests(mark, book, update_cycle) != 0) begin
    fail("the update met by a fill sent requests directly");
  end
  if (requests_since(mark) != 2) begin
    fail($sformatf("%0d requests on the quiet book, expected a replace per side",
                   requests_since(mark)));
  end
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.kind != REQ_REPLACE ||
        u_sink.log[n].req.seq_num != book.seq_num[REQ_SEQ_W-1:0]) begin
      fail($sformatf("requote by replay sent %s", req_text(u_sink.log[n].req)));
    end
  end
  check_resting(33, book, rec, tb_position[33], "after the replay");
  note($sformatf("quote follows position %0d while the book stays quiet", tb_position[33]));
  settle(40);
  sb.final_check(cycle);
endtask

// Fully filled replace in flight, fill before the ack, two updates wanting the same quote
task automatic test_refresh_survives_second_update();
  record_t        rec;
  book_t          book_1;
  book_t          book_again;
  logic    [31:0] mid;
  longint         fill_cycle;
  int             mark;
  int             replace_at;
  int             new_at;

  rec = default_record();
  rec.skew = '0;
  rec.widen = '0;
  configure_one(34, rec);
  mid = 32'd17000;
  quote_book(34, mid, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);

  // Replace in flight, fully filled before its ack
  u_oe.auto_ack = 1'b0;
  quote_book(34, mid + 40, REQ_REPLACE, REQ_REPLACE, "move", book_1);
  u_fill.send(u_fill.make_fill(34, SIDE_BID, u_oe.fill_order(34, SIDE_BID, 32'hFFFF)), fill_cycle);
  step(25);

  // Two updates wanting the replaced quote
  mark = u_sink.log.size();
  for (int n = 0; n < 2; n++) begin
    book_again = book_1;
    book_again.seq_num = u_book.take_sequence(34);
    last_book[34] = book_again;
    u_book.push(book_again);
  end
  step(40);

  // The ack's replay sends the refresh replace, order entry knows no order, and the reject's
  // replay sends a new, all without another update
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle(60);
  replace_at = first_request(mark, 34, SIDE_BID, REQ_REPLACE);
  new_at = first_request(mark, 34, SIDE_BID, REQ_NEW);
  if (count_requests(mark, 34, SIDE_BID, REQ_REPLACE) != 1) begin
    fail($sformatf("%0d bid replaces after the fill, expected 1",
                   count_requests(mark, 34, SIDE_BID, REQ_REPLACE)));
  end
  if (count_requests(mark, 34, SIDE_BID, REQ_NEW) != 1) begin
    fail($sformatf("%0d bid news after the unknown reject, expected 1",
                   count_requests(mark, 34, SIDE_BID, REQ_NEW)));
  end
  if (replace_at >= 0 && new_at >= 0 && new_at < replace_at) fail("new sent before the replace");
  check_resting(34, book_again, rec, tb_position[34], "after requote");
  sb.final_check(cycle);
endtask

// An owed cancel must not remove a quote that a later decision finds correct
task automatic test_owed_cancel_keeps_newer_quote();
  int unsigned        instruments [$] = '{35, 36};
  record_t            rec;
  book_t              first;
  book_t              pull;
  book_t              again;
  longint             pull_cycle;
  logic        [31:0] owed_before;
  logic        [31:0] owed_after;
  int                 mark;

  rec = default_record();
  configure(instruments, rec);
  quote_book(35, 32'd18000, REQ_NEW, REQ_NEW, "first update", scratch_book);
  quote_book(36, 32'd19000, REQ_NEW, REQ_NEW, "first update", first);
  settle(40);

  // Pulls of 35 and 36 back to back owe the ask cancel of 36, and the next cycle wants the old
  // quote of 36 again
  read_counter(CNT_OWED, owed_before);
  mark = u_sink.log.size();
  again = first;
  again.seq_num = 32'd0;
  u_book.push(make_book(35, u_book.take_sequence(35), SHAPE_EMPTY, 32'd1000));
  pull = make_book(36, u_book.take_sequence(36), SHAPE_EMPTY, 32'd1000);
  u_book.push(pull);
  again.seq_num = u_book.take_sequence(36);
  last_book[36] = again;
  u_book.push(again);
  u_book.drain();
  settle();
  read_counter(CNT_OWED, owed_after);
  pull_cycle = book_cycle_of[update_key(36, pull.seq_num[REQ_SEQ_W-1:0])];
  if (book_cycle_of[update_key(36, again.seq_num[REQ_SEQ_W-1:0])] != pull_cycle + 1) begin
    fail("the updates of 36 were not back to back");
  end
  if (owed_after - owed_before != 1) begin
    fail($sformatf("owed moved by %0d, expected 1", owed_after - owed_before));
  end
  if (count_requests(mark, 36, SIDE_ASK, REQ_CANCEL) != 0) fail("the owed ask cancel went out");
  if (count_requests(mark, 36, SIDE_BID, REQ_CANCEL) != 1 ||
      count_requests(mark, 36, SIDE_BID, REQ_NEW) != 1) begin
    fail("the bid of 36 was not cancelled and quoted again");
  end
  check_resting(36, again, rec, 0, "after the owed cancel was cleared");
  for (int s = 0; s < 2; s++) begin
    if (u_oe.book_orders[35][s].live) fail("instrument 35 still live after its pull");
  end
  sb.final_check(cycle);
endtask

// An owed cancel leaves within a bound while direct requests fill the port
task automatic test_owed_cancels_bounded();
  int unsigned instruments [$];
  int unsigned fillers     [$];
  book_t       pull;
  longint      pull_cycle;
  longint      delay;
  int          mark;
  int          n;

  for (int i = 0; i < 30; i++) fillers.push_back(160 + i);
  instruments = fillers;
  instruments.push_back(38);
  instruments.push_back(39);
  configure(instruments, default_record());
  quote_all_sides(instruments);

  // Owe the ask cancel of 39, then keep the port busy with the fillers
  mark = u_sink.log.size();
  u_book.instrument_base = 160;
  u_book.instrument_count = 30;
  pull_back_to_back(38, 39, pull, pull_cycle);
  u_book.stream_traffic(600);
  settle();
  n = first_request(mark, 39, SIDE_ASK, REQ_CANCEL);
  if (n < 0) begin
    fail("the owed cancel of 39 was never sent");
  end else begin
    delay = u_sink.log[n].valid_cycle - (pull_cycle + longint'(STAGE_RESOLVE));
    note($sformatf("owed cancel sent %0d cycles after it was owed", delay));
    if (delay > 200) fail("owed cancel waited more than 200 cycles");
  end
  if (count_requests(mark, 39, SIDE_ASK, REQ_CANCEL) != 1) fail("the owed cancel went out twice");
  refresh_and_check(fillers);
  u_book.instrument_base = 0;
  u_book.instrument_count = 1024;
  sb.final_check(cycle);
endtask

// Global bucket: a depth of three tokens and no refill, then a refill of one token per cycle
task automatic test_global_bucket();
  record_t            rec;
  book_t              held;
  logic        [31:0] throttled_before;
  logic        [31:0] throttled_after;
  int unsigned        instruments      [$] = '{50, 51};

  rec = default_record();
  configure(instruments, rec);
  u_axi.write_ok(REG_GLOBAL_RATE, 32'd0);
  u_axi.write_ok(REG_GLOBAL_DEPTH, 32'd3);

  // Two tokens for 50, the last one for the bid of 51
  quote_book(50, 32'd6000, REQ_NEW, REQ_NEW, "two tokens of three", scratch_book);
  settle(40);
  quote_book(51, 32'd7000, REQ_NEW, REQ_NONE, "last token", scratch_book);
  settle(40);
  read_counter(CNT_THROTTLED, throttled_before);
  quote_book(51, 32'd7040, REQ_NONE, REQ_NONE, "empty global bucket", held);
  read_counter(CNT_THROTTLED, throttled_after);
  if (throttled_after == throttled_before) fail("update with no token not counted throttled");

  // Cancels take no token
  expect_quotes(make_book(50, u_book.take_sequence(50), SHAPE_EMPTY, 32'd1000), rec, REQ_CANCEL,
                REQ_CANCEL, "cancels with an empty bucket");
  settle(40);

  // Refill one token per cycle: the throttled quote of 51 goes out by replay
  u_axi.write_ok(REG_GLOBAL_RATE, 32'd256);
  settle(60);
  check_resting(51, held, rec, 0, "replay after the refill");
  quote_book(51, 32'd7080, REQ_REPLACE, REQ_REPLACE, "refilled bucket", scratch_book);
  settle(40);
  u_axi.write_ok(REG_GLOBAL_DEPTH, 32'd0);
  refresh_and_check(instruments);
  sb.final_check(cycle);
endtask

// Instrument bucket of one token refilled every 32 cycles, with a move every 8 cycles
task automatic test_instrument_bucket_refill();
  record_t            rec;
  logic        [31:0] quoted_before;
  logic        [31:0] quoted_after;
  logic        [31:0] throttled_before;
  logic        [31:0] throttled_after;
  int                 mark;
  int                 sent;
  int unsigned        instruments      [       $] = '{52};
  logic        [31:0] counters_before  [COUNTERS];
  logic        [31:0] counters_after   [COUNTERS];
  logic        [31:0] outcomes;
  logic        [31:0] replays;

  rec = default_record();
  rec.mode = MODE_BID_ONLY;
  rec.token_depth = 8'd1;
  rec.token_shift = 5'd5;
  configure(instruments, rec);
  quote_book(52, 32'd8000, REQ_NEW, REQ_NONE, "first update", scratch_book);
  settle(40);
  read_counter(CNT_QUOTED, quoted_before);
  read_counter(CNT_THROTTLED, throttled_before);
  u_axi.read_counters(counters_before);

  // Fast acks, so no replace is still in flight at the next move. Throttled moves come back
  // as replays in the idle cycles.
  u_oe.fast_acks(0, 1);
  mark = u_sink.log.size();
  for (int n = 1; n <= 50; n++) begin
    u_book.push(make_book(52, u_book.take_sequence(52), SHAPE_THIN, 32'd8000 + 32'(n * 5)));
    step(8);
  end
  settle(40);
  step(60);
  sent = requests_since(mark);
  read_counter(CNT_QUOTED, quoted_after);
  read_counter(CNT_THROTTLED, throttled_after);
  note($sformatf("%0d replaces for 50 moves in 400 cycles", sent));
  if (sent < 11 || sent > 15) fail($sformatf("%0d replaces, expected 11 to 15", sent));
  if (quoted_after - quoted_before != 32'(sent)) fail("quoted outcomes differ from the replaces");
  u_axi.read_counters(counters_after);
  outcomes = 0;
  for (int c = CNT_OUTCOME_FIRST; c <= CNT_OUTCOME_LAST; c++) begin
    outcomes += counters_after[c] - counters_before[c];
  end
  replays = counters_after[CNT_REPLAYS] - counters_before[CNT_REPLAYS];
  note($sformatf("%0d quoted, %0d throttled, %0d replays", quoted_after - quoted_before,
                 throttled_after - throttled_before, replays));
  if (throttled_after == throttled_before) fail("the bucket never throttled a move");
  if (outcomes != 50 + replays) begin
    fail($sformatf("%0d outcomes for 50 moves and %0d replays", outcomes, replays));
    foreach (counters_after[c]) begin
      if (counters_after[c] != counters_before[c]) begin
        note($sformatf("  %s moved by %0d", COUNTER_NAMES[c], counters_after[c] - counters_before[c]
             ));
      end
    end
  end
  rec.token_depth = '0;
  configure(instruments, rec);
  refresh_and_check(instruments);
  sb.final_check(cycle);
endtask
