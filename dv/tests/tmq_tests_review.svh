// Design-review cases at the ports

// Ack freeing a slot around the resolution of an update that wants to store a pending quote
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

// A fill count_after the snapshot suppresses the update's requests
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
      if (u_sink.log[n].req.seq_num == book.seq_num[REQ_SEQ_W-1:0]) sent++;
    end
    read_counter(CNT_POSITION, count_after);
    note($sformatf("fill %0d cycles after the update: %0d requests", fill_cycle - update_cycle, sent
         ));
    if (fill_cycle - update_cycle >= 1 && fill_cycle - update_cycle <= 19) begin
      if (sent != 0) fail("an update followed by a fill within 19 cycles sent requests");
      if (count_after != count_before + 1) fail("outcome position not counted");
    end else begin
      if (sent == 0) fail("an update outside the fill window sent nothing");
      if (count_after != count_before) fail("outcome position counted outside the fill window");
    end

    // Next update carries the new position and the refresh
    settle(40);
    quote_book(21, mid + 5, REQ_REPLACE, REQ_REPLACE, "update after the fill", scratch_book);
    settle(40);
  end
  sb.final_check(cycle);
endtask

// Kill with a replace valid on a stalled port, answered in each way
task automatic test_kill_replace_on_port();
  record_t rec;
  logic [31:0] mid;
  longint kill_cycle;
  int statuses[3] = '{int'(ACK_ACCEPTED), int'(ACK_REJECT_OTHER), int'(ACK_REJECT_UNKNOWN)};
  int unsigned instrument;

  rec = default_record();
  for (int v = 0; v < 3; v++) begin
    instrument = 40 + v;
    configure_one(instrument, rec);
    mid = 32'd7000 + 32'(v * 1000);
    quote_book(instrument, mid, REQ_NEW, REQ_NEW, "first update", scratch_book);
    settle(40);

    // Replace waiting on a stalled port
    u_oe.auto_ack = 1'b0;
    u_sink.ready_permille = 0;
    u_book.push(make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL, mid + 50));
    step(40);
    if (!req_valid || req_data.kind != REQ_REPLACE) fail("no replace waiting on the port");
    u_axi.kill(1'b1, kill_cycle);
    step(10);
    u_sink.ready_permille = 1000;
    step(10);

    // Answer the replace, then let the cancels go
    void'(u_oe.release_ack(instrument, SIDE_BID, statuses[v]));
    void'(u_oe.release_ack(instrument, SIDE_ASK, statuses[v]));
    step(30);
    u_oe.release_all();
    u_oe.auto_ack = 1'b1;
    settle();
    for (int s = 0; s < 2; s++) begin
      if (u_oe.book_orders[instrument][s].live) begin
        fail($sformatf(
             "status %0d: instr %0d %s still live after the kill",
             statuses[v],
             instrument,
             side_name(
                 side_e'(s)
             )
             ));
      end
    end
    clear_kill();
    note($sformatf("replace answered with status %0d: no quote left", statuses[v]));
  end
  sb.final_check(cycle);
endtask

// Occupy all 64 slots: 60 news on the fillers, then 4 cancels on two pulled instruments
task automatic fill_every_slot(input int unsigned first_filler, input int unsigned pulled_1,
                               input int unsigned pulled_2);
  int mark;
  bit timed_out;

  u_oe.auto_ack = 1'b0;
  mark = u_sink.log.size();
  for (int i = 0; i < 30; i++) begin
    u_book.push(u_book.next_book(first_filler + i, SHAPE_NORMAL));
    u_book.push(make_book(1023, u_book.take_sequence(1023), SHAPE_EMPTY, 32'd1000));
  end
  u_book.drain();
  u_sink.wait_count(mark + 60, 200, timed_out);
  if (timed_out) fail($sformatf("fillers sent %0d of 60 news", requests_since(mark)));
  mark = u_sink.log.size();
  u_book.push(make_book(pulled_1, u_book.take_sequence(pulled_1), SHAPE_EMPTY, 32'd1000));
  step(4);
  u_book.push(make_book(pulled_2, u_book.take_sequence(pulled_2), SHAPE_EMPTY, 32'd1000));
  u_sink.wait_count(mark + 4, 100, timed_out);
  if (timed_out) fail($sformatf("pulled instruments sent %0d of 4 cancels", requests_since(mark)));
  step(10);
  note("every slot holds an unacked request");
endtask

// Configure the fillers and the instruments of a slot test
task automatic slot_test_setup(input int unsigned first_filler, input int unsigned quoted[$]);
  int unsigned instruments[$];
  record_t     rec;
  rec = default_record();
  for (int i = 0; i < 30; i++) instruments.push_back(first_filler + i);
  foreach (quoted[n]) instruments.push_back(quoted[n]);
  configure(instruments, rec);
  foreach (quoted[n]) begin
    quote_book(quoted[n], 32'd20000 + 32'(quoted[n] * 100), REQ_NEW, REQ_NEW, "first update",
               scratch_book);
  end
  settle(40);
endtask

// A cancel without a free slot is owed and sent once slots free
task automatic test_cancel_owed_slots_full();
  int unsigned        quoted      [$] = '{30, 31, 32};
  logic        [31:0] owed_before;
  logic        [31:0] owed_after;
  int                 mark;
  int                 cancels;

  slot_test_setup(100, quoted);
  fill_every_slot(100, 31, 32);
  read_counter(CNT_OWED, owed_before);

  // Pull instrument 30 with no slot free
  mark = u_sink.log.size();
  u_book.push(make_book(30, u_book.take_sequence(30), SHAPE_BID_ONLY, 32'd23000));
  step(60);
  if (requests_since(mark) != 0) fail("a request went out with every slot busy");
  read_counter(CNT_OWED, owed_after);
  if (owed_after != owed_before + 2) begin
    fail($sformatf("owed counter moved by %0d, expected 2", owed_after - owed_before));
  end

  // Free the slots; the owed cancels must follow
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle();
  cancels = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument == 30 && u_sink.log[n].req.kind == REQ_CANCEL) begin
      cancels++;
      if (u_sink.log[n].req.seq_num != 0) fail("owed cancel carries a sequence number");
    end
  end
  if (cancels != 2) fail($sformatf("%0d owed cancels for instrument 30, expected 2", cancels));
  for (int s = 0; s < 2; s++) begin
    if (u_oe.book_orders[30][s].live) fail("instrument 30 still live after its owed cancel");
  end
  sb.final_check(cycle);
endtask

// A pending quote equal to the request in flight is not stored
task automatic test_pending_equal_to_in_flight();
  record_t        rec;
  book_t          book_1;
  book_t          book_2;
  logic    [31:0] mid;
  logic    [31:0] unchanged_before;
  logic    [31:0] unchanged_after;
  logic    [31:0] released_before;
  logic    [31:0] released_after;
  logic    [31:0] superseded_before;
  logic    [31:0] superseded_after;
  logic    [31:0] dropped_before;
  logic    [31:0] dropped_after;
  int             mark;

  rec = default_record();
  configure_one(22, rec);
  mid = 32'd13000;
  quote_book(22, mid, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);
  read_counter(CNT_UNCHANGED, unchanged_before);
  read_counter(CNT_RELEASED, released_before);
  read_counter(CNT_SUPERSEDED, superseded_before);

  // Replace in flight, then the same book again
  u_oe.auto_ack = 1'b0;
  quote_book(22, mid + 40, REQ_REPLACE, REQ_REPLACE, "move", book_1);
  mark = u_sink.log.size();
  book_2 = book_1;
  book_2.seq_num = u_book.take_sequence(22);
  u_book.push(book_2);
  step(40);

  // A different book, then the first one again, while in flight
  u_book.push(make_book(22, u_book.take_sequence(22), SHAPE_NORMAL, mid + 80));
  step(40);
  read_counter(CNT_SUPERSEDED, superseded_after);
  if (superseded_after != superseded_before) begin
    fail(
        $sformatf(
        "storing a first pending entry counted %0d supersedes", superseded_after - superseded_before
        ));
  end

  // Clearing counts as superseded, and nothing is dropped
  read_counter(CNT_DROPPED, dropped_before);
  book_2 = book_1;
  book_2.seq_num = u_book.take_sequence(22);
  u_book.push(book_2);
  step(40);
  read_counter(CNT_SUPERSEDED, superseded_after);
  read_counter(CNT_DROPPED, dropped_after);
  if (superseded_after - superseded_before != 2) begin
    fail($sformatf(
         "clearing two pending entries counted %0d supersedes", superseded_after - superseded_before
         ));
  end
  if (dropped_after != dropped_before) begin
    fail($sformatf("clearing two pending entries counted %0d drops", dropped_after - dropped_before
         ));
  end
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle(60);
  if (requests_since(mark) != 0) begin
    fail($sformatf(
         "%0d requests after the in-flight replace was acked, expected none", requests_since(mark)
         ));
  end
  step(40);
  read_counter(CNT_UNCHANGED, unchanged_after);
  read_counter(CNT_RELEASED, released_after);
  if (unchanged_after != unchanged_before + 2) begin
    fail($sformatf("unchanged moved by %0d, expected 2", unchanged_after - unchanged_before));
  end
  if (released_after != released_before) fail("a pending quote was released");
  check_resting(22, book_1, rec, 0, "after the ack");
  sb.final_check(cycle);
endtask

// Reduce-only: a fill that flattens the position drops the pending quote
task automatic test_reduce_only_fill_drops_pending();
  record_t        rec;
  logic    [31:0] mid;
  longint         update_cycle;
  longint         fill_cycle;
  int             mark;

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

  // Replace in flight, then a newer quote pending
  u_oe.auto_ack = 1'b0;
  quote_book(23, mid + 40, REQ_NONE, REQ_REPLACE, "move", scratch_book);
  u_book.send(make_book(23, u_book.take_sequence(23), SHAPE_NORMAL, mid + 80), update_cycle);
  step(30);

  // Fill the whole ask, so the replace is unknown
  mark = u_sink.log.size();
  void'(u_oe.fill_order(23, SIDE_ASK, 10));
  u_fill.send(u_fill.make_fill(23, SIDE_ASK, -10), fill_cycle);
  step(10);
  void'(u_oe.release_ack(23, SIDE_ASK, int'(ACK_REJECT_UNKNOWN)));
  u_oe.auto_ack = 1'b1;
  settle(60);
  for (int n = mark; n < u_sink.log.size(); n++) begin
    fail($sformatf("flat reduce-only instrument sent %s", req_text(u_sink.log[n].req)));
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

// Acks for requests sent count_before a reset are dropped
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

  // Instrument 25 is still in flight: a move is held as pending
  mark = u_sink.log.size();
  u_book.push(make_book(25, u_book.take_sequence(25), SHAPE_NORMAL, mid + 40));
  step(40);
  if (requests_since(mark) != 0) fail("a request went out while the side was in flight");
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle(60);
  if (requests_since(mark) != 2) begin
    fail($sformatf("%0d released requests, expected 2", requests_since(mark)));
  end
  sb.final_check(cycle);
endtask

// Token bucket empty: a quote superseding a pending cancel must take tokens
task automatic test_token_supersede_pending_cancel();
  record_t        rec;
  logic    [31:0] mid;
  book_t          pull_book;
  int             mark;
  logic    [31:0] throttled_before;
  logic    [31:0] throttled_after;

  rec = default_record();
  rec.mode = MODE_ASK_ONLY;
  rec.token_depth = 8'd2;
  rec.token_shift = 5'd24;
  configure_one(26, rec);
  mid = 32'd10000;

  // New takes one token, the replace the last
  quote_book(26, mid, REQ_NONE, REQ_NEW, "first update", scratch_book);
  settle(40);
  u_oe.auto_ack = 1'b0;
  quote_book(26, mid + 40, REQ_NONE, REQ_REPLACE, "move", scratch_book);

  // Pending cancel, then a quote that cannot get a token
  mark = u_sink.log.size();
  pull_book = make_book(26, u_book.take_sequence(26), SHAPE_BID_ONLY, mid);
  u_book.push(pull_book);
  step(30);
  read_counter(CNT_THROTTLED, throttled_before);
  u_book.push(make_book(26, u_book.take_sequence(26), SHAPE_NORMAL, mid + 90));
  step(40);
  read_counter(CNT_THROTTLED, throttled_after);
  if (throttled_after != throttled_before + 1) fail("the superseding quote was not throttled");

  // The ack releases the cancel, not a quote
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle(60);
  if (requests_since(mark) != 1) begin
    fail($sformatf("%0d requests after the ack, expected one cancel", requests_since(mark)));
  end else begin
    if (u_sink.log[mark].req.kind != REQ_CANCEL)
      fail($sformatf("released %s, expected a cancel", req_text(u_sink.log[mark].req)));
    if (u_sink.log[mark].req.seq_num != pull_book.seq_num[REQ_SEQ_W-1:0]) begin
      fail("released cancel does not carry the sequence of the pulling update");
    end
  end
endtask

// A commit of another instrument keeps a pending quote; two commits drop it
task automatic test_commit_keeps_other_pending();
  record_t            rec;
  record_t            other;
  book_t              book;
  logic        [31:0] mid;
  logic        [31:0] dropped_before;
  logic        [31:0] dropped_after;
  longint             commit_cycle;
  int                 mark;
  int                 released;
  int unsigned        instruments    [$] = '{27};

  rec = default_record();
  other = rec;
  other.half_spread = 32'd7 << 16;
  configure_one(27, rec);
  configure_one(28, rec);
  mid = 32'd14000;
  quote_book(27, mid, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);

  // Pending quotes on 27 across a commit of 28
  u_oe.auto_ack = 1'b0;
  quote_book(27, mid + 40, REQ_REPLACE, REQ_REPLACE, "move", scratch_book);
  book = make_book(27, u_book.take_sequence(27), SHAPE_NORMAL, mid + 80);
  u_book.push(book);
  step(30);
  u_axi.stage(28, other);
  u_axi.commit(commit_cycle);
  mark = u_sink.log.size();
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle(60);
  released = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.seq_num == book.seq_num[REQ_SEQ_W-1:0]) released++;
  end
  if (released != 2) begin
    fail($sformatf("%0d pending quotes released across another commit, expected 2", released));
  end
  check_resting(27, book, rec, 0, "after one commit");

  // Two commits count_before the ack drop the pending quotes
  u_oe.auto_ack = 1'b0;
  quote_book(27, mid + 120, REQ_REPLACE, REQ_REPLACE, "move", scratch_book);
  book = make_book(27, u_book.take_sequence(27), SHAPE_NORMAL, mid + 160);
  u_book.push(book);
  step(30);
  read_counter(CNT_DROPPED, dropped_before);
  commit_now();
  commit_now();
  mark = u_sink.log.size();
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle(60);
  if (requests_since(mark) != 0) fail("pending quotes released after two commits");
  read_counter(CNT_DROPPED, dropped_after);
  if (dropped_after != dropped_before + 2) begin
    fail($sformatf("dropped moved by %0d, expected 2", dropped_after - dropped_before));
  end
  refresh_and_check(instruments);
  sb.final_check(cycle);
endtask

// Two requests wanted per update at one update per cycle
task automatic test_output_budget_two_per_update();
  int unsigned instruments[$];
  record_t     rec;
  int          mark;
  int          counted;
  longint      worst;

  rec = default_record();
  for (int i = 0; i < 48; i++) instruments.push_back(200 + i);
  configure(instruments, rec);
  mark = u_sink.log.size();
  for (int i = 0; i < 48; i++) u_book.push(u_book.next_book(200 + i, SHAPE_NORMAL));
  settle();
  worst = worst_latency(mark, counted);
  note($sformatf("%0d of 96 wanted requests sent directly, worst latency %0d", counted, worst));
  if (worst > longint'(LATENCY_LIMIT)) fail($sformatf("a direct request took %0d cycles", worst));
  if (counted >= 96) fail("every request went out, so none was held to the output budget");
  if (counted < 48) fail("fewer requests than updates went out");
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

// An update meeting a fill on a quiet book leaves the old quote (specified limitation)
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
  fork
    u_book.send(book, update_cycle);
    begin
      step(5);
      void'(u_oe.fill_order(33, SIDE_BID, 10));
      u_fill.send(u_fill.make_fill(33, SIDE_BID, 10), fill_cycle);
    end
  join
  step(200);
  if (requests_since(mark) != 0) fail("the update met by a fill sent requests");
  note("old quote stays while the book is quiet, as specified");
  if (!u_oe.book_orders[33][SIDE_ASK].live || u_oe.book_orders[33][SIDE_ASK].price == 0)
    fail("ask no longer resting");

  // The next update requotes
  quote_book(33, 32'd16060, REQ_REPLACE, REQ_REPLACE, "next update", scratch_book);
  settle(40);
  sb.final_check(cycle);
endtask

// Fully filled replace in flight, fill count_before ack, two updates wanting the same quote
task automatic test_refresh_survives_second_update();
  record_t        rec;
  book_t          book_1;
  book_t          book_again;
  logic    [31:0] mid;
  longint         fill_cycle;
  int             mark;
  int             replaces;

  rec = default_record();
  rec.skew = '0;
  rec.widen = '0;
  configure_one(34, rec);
  mid = 32'd17000;
  quote_book(34, mid, REQ_NEW, REQ_NEW, "first update", scratch_book);
  settle(40);

  // Replace in flight, fully filled count_before its ack
  u_oe.auto_ack = 1'b0;
  quote_book(34, mid + 40, REQ_REPLACE, REQ_REPLACE, "move", book_1);
  u_fill.send(u_fill.make_fill(34, SIDE_BID, u_oe.fill_order(34, SIDE_BID, 32'hFFFF)), fill_cycle);
  step(25);

  // Two updates wanting the replaced quote
  mark = u_sink.log.size();
  for (int n = 0; n < 2; n++) begin
    book_again = book_1;
    book_again.seq_num = u_book.take_sequence(34);
    u_book.push(book_again);
  end
  step(40);
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle(60);
  replaces = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.side == SIDE_BID && u_sink.log[n].req.kind == REQ_REPLACE) replaces++;
  end
  if (replaces != 1) fail($sformatf("%0d bid replaces after the fill, expected 1", replaces));

  // The replace was unknown; the next update sends a new
  book_again = book_1;
  book_again.seq_num = u_book.take_sequence(34);
  mark = u_sink.log.size();
  u_book.push(book_again);
  settle(60);
  if (requests_since(mark) != 1 || u_sink.log[mark].req.kind != REQ_NEW) begin
    fail("the side was not requoted with a new");
  end
  check_resting(34, book_again, rec, tb_position[34], "after requote");
  sb.final_check(cycle);
endtask

// An old owed cancel must not remove a quote wanted again
task automatic test_owed_cancel_keeps_newer_quote();
  int unsigned quoted[$] = '{35, 36, 37};
  book_t       first;
  book_t       again;
  int          mark;

  slot_test_setup(130, quoted);
  first = last_book[35];
  fill_every_slot(130, 36, 37);

  // Pull 35 with no slot, then want the same quote again
  mark = u_sink.log.size();
  u_book.push(make_book(35, u_book.take_sequence(35), SHAPE_ASK_ONLY, 32'd1000));
  step(30);
  again = first;
  again.seq_num = u_book.take_sequence(35);
  u_book.push(again);
  step(40);
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle();
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument == 35)
      fail($sformatf("instrument 35 sent %s", req_text(u_sink.log[n].req)));
  end
  check_resting(35, again, active_record[35], 0, "after the owed cancel");
  sb.final_check(cycle);
endtask

// Owed cancels leave within a bound while direct requests fill the port
task automatic test_owed_cancels_bounded();
  int unsigned quoted        [$] = '{38, 39, 40};
  int unsigned fillers       [$];
  int          mark;
  longint      release_cycle;
  longint      worst;
  int          cancels;

  slot_test_setup(160, quoted);
  fill_every_slot(160, 39, 40);
  mark = u_sink.log.size();
  u_book.push(make_book(38, u_book.take_sequence(38), SHAPE_EMPTY, 32'd1000));
  step(30);

  // Release the slots under sustained moves of the fillers
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  release_cycle = clock_count;
  u_book.instrument_base = 160;
  u_book.instrument_count = 30;
  u_book.stream_traffic(600);
  settle();
  worst   = -1;
  cancels = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument == 38 && u_sink.log[n].req.kind == REQ_CANCEL) begin
      cancels++;
      if (u_sink.log[n].handshake_cycle - release_cycle > worst) begin
        worst = u_sink.log[n].handshake_cycle - release_cycle;
      end
    end
  end
  note($sformatf("owed cancels sent %0d cycles after the slots were released", worst));
  if (cancels != 2) fail($sformatf("%0d owed cancels, expected 2", cancels));
  if (worst > 200) fail("owed cancels waited more than 200 cycles");
  fillers.delete();
  for (int i = 0; i < 30; i++) fillers.push_back(160 + i);
  refresh_and_check(fillers);
  u_book.instrument_base = 0;
  sb.final_check(cycle);
endtask

// Global bucket: a depth of three tokens and no refill, then a refill of one token per cycle
task automatic test_global_bucket();
  record_t            rec;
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
  quote_book(51, 32'd7040, REQ_NONE, REQ_NONE, "empty global bucket", scratch_book);
  read_counter(CNT_THROTTLED, throttled_after);
  if (throttled_after != throttled_before + 1) fail("update with no token not counted throttled");

  // Cancels take no token
  expect_quotes(make_book(50, u_book.take_sequence(50), SHAPE_EMPTY, 32'd1000), rec, REQ_CANCEL,
                REQ_CANCEL, "cancels with an empty bucket");
  settle(40);

  // Refill one token per cycle up to the depth
  u_axi.write_ok(REG_GLOBAL_RATE, 32'd256);
  step(10);
  quote_book(51, 32'd7080, REQ_REPLACE, REQ_NEW, "refilled bucket", scratch_book);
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

  // Fast acks, so no replace is still in flight at the next move
  u_oe.delay_min = 0;
  u_oe.delay_max = 1;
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
  if (quoted_after - quoted_before + throttled_after - throttled_before != 50) begin
    fail($sformatf(
         "%0d quoted and %0d throttled, expected 50 together",
         quoted_after - quoted_before,
         throttled_after - throttled_before
         ));
    u_axi.read_counters(counters_after);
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
