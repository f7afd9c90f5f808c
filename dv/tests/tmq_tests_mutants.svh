// Directed tests that catch planted one-line faults

// Book handshakes and replay entries by cycle, read from the ingress entry report
bit     drop_watch = 1'b0;
longint drop_watch_cycle = 0;
bit     drop_watch_handshake = 1'b0;
int     drop_watch_book             [longint];
int     drop_watch_entry            [longint];

`ifndef TMQ_GATE_LEVEL
always @(posedge clk) begin
  if (drop_watch) begin
    if (u_dut.u_ingress.entry_o.valid && !drop_watch_handshake) begin
      drop_watch_entry[drop_watch_cycle-1] = int'(u_dut.u_ingress.entry_o.instrument);
    end
    if (book_valid && book_ready) begin
      drop_watch_book[drop_watch_cycle] = int'(book_data.instrument);
    end
    drop_watch_handshake = book_valid && book_ready;
    drop_watch_cycle++;
  end
end
`endif

// Replays dropped exactly when an update of their instrument entered in the three cycles before
task automatic test_replay_drop_rule();
  int unsigned        instruments    [$];
  record_t            rec;
  logic        [31:0] replays_before;
  logic        [31:0] replays_after;
  logic        [31:0] dropped_before;
  logic        [31:0] dropped_after;
  logic        [31:0] stale_before;
  logic        [31:0] stale_after;
  int                 expected;
  int                 near;
  int                 instrument;

  for (int i = 0; i < 6; i++) instruments.push_back(200 + i);
  rec = default_record();
  configure(instruments, rec);

  // Send sparse in-order traffic with fills, so replays meet updates at every distance
  u_book.instrument_base = 200;
  u_book.instrument_count = 6;
  u_book.stale_permille = 0;
  u_book.duplicate_permille = 0;
  u_book.gap_permille = 50;
  u_book.idle_permille = 600;
  foreach (instruments[n]) u_book.push(u_book.next_book(instruments[n], SHAPE_NORMAL));
  settle();
  read_counter(CNT_REPLAYS, replays_before);
  read_counter(CNT_REPLAY_DROPPED, dropped_before);
  read_counter(CNT_STALE, stale_before);
  drop_watch = 1'b1;
  fork
    u_book.stream_traffic(3000);
    begin
      for (int n = 0; n < 3000; n++) begin
        step();
        if ($urandom_range(0, 999) >= 120) continue;
        instrument = 200 + $urandom_range(0, 5);
        u_fill.push(u_fill.make_fill(instrument, side_e'(n % 2), (n % 4 < 2) ? 1 : -1));
      end
    end
  join
  settle();
  read_counter(CNT_REPLAYS, replays_after);
  read_counter(CNT_REPLAY_DROPPED, dropped_after);
  read_counter(CNT_STALE, stale_after);
  drop_watch = 1'b0;

  // Predict each replay's verdict from the updates that entered just before it
  expected   = 0;
  foreach (drop_watch_entry[entry]) begin
    near = 0;
    for (longint back = 1; back <= 3; back++) begin
      if (drop_watch_book.exists(
              entry - back
          ) && drop_watch_book[entry-back] == drop_watch_entry[entry]) begin
        near = 1;
      end
    end
    expected += near;
  end
  note($sformatf(
       "%0d replays entered, %0d behind an update of their instrument",
       drop_watch_entry.size(),
       expected
       ));
  if (drop_watch_entry.size() < 200) fail("too few replays to check the drop rule");
  if (expected < 10) fail("too few replays met an update in the three cycles before them");
  if (replays_after - replays_before != 32'(drop_watch_entry.size())) begin
    fail($sformatf(
         "replays counted %0d, entries seen %0d",
         replays_after - replays_before,
         drop_watch_entry.size()
         ));
  end
  if (dropped_after - dropped_before != 32'(expected)) begin
    fail($sformatf(
         "replay_dropped moved by %0d, expected %0d", dropped_after - dropped_before, expected));
  end
  if (stale_after - stale_before != 32'(expected)) begin
    fail($sformatf("out_stale moved by %0d, expected %0d", stale_after - stale_before, expected));
  end
  refresh_and_check(instruments);
  sb.final_check(cycle);
endtask

// Release queue served ahead of a direct request queued in the same cycle, and behind one
// queued a cycle earlier
task automatic test_release_beat_order();
  int unsigned instruments   [$];
  record_t     rec;
  book_t       book;
  req_log_t    cancel_entry;
  req_log_t    new_entry;
  longint      update_cycle;
  longint      ack_cycle;
  longint      acks_before;
  longint      release_cycle;
  longint      direct_cycle;
  int unsigned held;
  int unsigned fresh;
  int          mark;
  int          waited;
  int          same_seen;
  bit          timed_out;
  bit          release_first;

  rec = default_record();
  rec.mode = MODE_BID_ONLY;
  for (int i = 0; i < 20; i++) instruments.push_back(320 + i);
  configure(instruments, rec);
  same_seen = 0;

  for (int delay = 14; delay <= 23; delay++) begin
    held = 320 + 2 * (delay - 14);
    fresh = held + 1;

    // Hold a new bid at order entry, then pull it with a one-sided book so it owes a cancel
    u_oe.auto_ack = 1'b0;
    quote_book(held, 32'd14000, REQ_NEW, REQ_NONE, "held new", scratch_book);
    book = make_book(held, u_book.take_sequence(held), SHAPE_ASK_ONLY, 32'd14000);
    u_book.send(book, update_cycle);
    last_book[int'(held)] = book;
    step(30);

    // Queue a new bid of another instrument and time the held ack around its resolution
    mark = u_sink.log.size();
    book = make_book(fresh, u_book.take_sequence(fresh), SHAPE_NORMAL, 32'd16000);
    acks_before = u_oe.acks_sent;
    u_book.send(book, update_cycle);
    last_book[int'(fresh)] = book;
    if (!u_oe.release_ack(held, SIDE_BID, -1, update_cycle + longint'(delay))) begin
      fail("no held bid ack");
    end
    waited = 0;
    while (u_oe.acks_sent == acks_before && waited < 100) begin
      step();
      waited++;
    end
    ack_cycle = u_oe.last_ack_cycle;
    u_sink.wait_count(mark + 2, 100, timed_out);
    u_oe.auto_ack = 1'b1;
    u_oe.release_all();
    settle(60);

    // The cancel joins the release queue at the end of ack + 2, the new the direct queue at
    // the end of update + 21
    if (!find_request(
            mark, held, SIDE_BID, cancel_entry
        ) || cancel_entry.req.kind != REQ_CANCEL) begin
      fail($sformatf("ack at +%0d: no cancel of the held bid", ack_cycle - update_cycle));
      continue;
    end
    if (!find_request(mark, fresh, SIDE_BID, new_entry) || new_entry.req.kind != REQ_NEW) begin
      fail($sformatf("ack at +%0d: no new bid", ack_cycle - update_cycle));
      continue;
    end
    release_cycle = ack_cycle + 2;
    direct_cycle  = update_cycle + 21;
    if (release_cycle == direct_cycle) same_seen++;
    release_first = cancel_entry.valid_cycle < new_entry.valid_cycle;
    if (release_first != (release_cycle <= direct_cycle)) begin
      fail($sformatf(
           "ack at +%0d: cancel valid in %0d, new valid in %0d, expected the %s first",
           ack_cycle - update_cycle,
           cancel_entry.valid_cycle - update_cycle,
           new_entry.valid_cycle - update_cycle,
           (release_cycle <= direct_cycle) ? "cancel" : "new"
           ));
    end
    note($sformatf(
         "ack at +%0d: cancel valid at +%0d, new valid at +%0d",
         ack_cycle - update_cycle,
         cancel_entry.valid_cycle - update_cycle,
         new_entry.valid_cycle - update_cycle
         ));
  end
  if (same_seen == 0) fail("no cancel joined the release queue in the resolution cycle of the new");
  sb.final_check(cycle);
endtask

// Limit pull of a live bid in the resolution cycle of an update that cancels it. The cancel
// leaves with no cancel after ack, so its ack drops nothing.
task automatic test_pull_meets_decision();
  int unsigned        instruments    [$];
  record_t            rec;
  book_t              book;
  longint             update_cycle;
  longint             fill_cycle;
  logic        [31:0] dropped_before;
  logic        [31:0] dropped_after;
  int unsigned        instrument;
  int                 same_seen;

  rec = default_record();
  rec.soft_limit = 32'd20;
  for (int i = 0; i < 12; i++) instruments.push_back(350 + i);
  configure(instruments, rec);
  same_seen = 0;

  for (int lead = 12; lead <= 23; lead++) begin
    instrument = 350 + lead - 12;

    // Quote both sides and let them go live
    quote_book(instrument, 32'd18000, REQ_NEW, REQ_NEW, "first quote", scratch_book);
    settle(40);
    read_counter(CNT_DROPPED, dropped_before);

    // Repeat the book, then buy past the soft limit around the update's resolution
    book = make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL, 32'd18000);
    u_book.send(book, update_cycle);
    last_book[int'(instrument)] = book;
    while (clock_count < update_cycle + longint'(lead)) step();
    u_fill.send(u_fill.make_fill(instrument, SIDE_BID, 30), fill_cycle);
    settle(60);

    // The pull of a fill in f lands in the resolution of f + 3
    if (fill_cycle + 3 == update_cycle + 21) same_seen++;
    read_counter(CNT_DROPPED, dropped_after);
    note($sformatf(
         "fill at +%0d: dropped moved by %0d",
         fill_cycle - update_cycle,
         dropped_after - dropped_before
         ));
    if (dropped_after != dropped_before) begin
      fail($sformatf(
           "fill at +%0d: dropped moved by %0d with no cancel after ack",
           fill_cycle - update_cycle,
           dropped_after - dropped_before
           ));
    end
  end
  if (same_seen == 0) fail("no pull landed in the resolution cycle of its update");
  refresh_and_check(instruments);
  sb.final_check(cycle);
endtask

`TMQ_TEST("replay_drop_rule", test_replay_drop_rule)
`TMQ_TEST("release_beat_order", test_release_beat_order)
`TMQ_TEST("pull_meets_decision", test_pull_meets_decision)
