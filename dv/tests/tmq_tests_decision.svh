// Directed tests of the decision unit

// Ack of a held move around the resolution of the next move of its side, with a newer move
// already waiting as requote after ack
task automatic test_release_meets_next_update();
  record_t            rec;
  book_t              book;
  logic        [31:0] mid;
  longint             update_cycle;
  longint             ack_cycle;
  longint             acks_before;
  int                 indices     [$];
  logic        [31:0] base        [int];
  logic        [31:0] after       [int];
  int                 mark;
  int                 found;
  int                 waited;
  int                 late_seen;
  int                 early_seen;
  bit                 late;
  bit                 enable;
  logic        [31:0] price;
  logic        [31:0] quantity;
  string              what;

  rec = default_record();
  rec.mode = MODE_BID_ONLY;
  configure_one(27, rec);
  mid = 32'd12000;
  quote_book(27, mid, REQ_NEW, REQ_NONE, "first update", scratch_book);
  settle(40);
  late_seen  = 0;
  early_seen = 0;
  indices = '{CNT_IN_FLIGHT, CNT_REPLAYS};

  for (int delay = 12; delay <= 24; delay++) begin
    // Hold a replace at order entry and set requote after ack behind it
    u_oe.auto_ack = 1'b0;
    mid += 40;
    quote_book(27, mid, REQ_REPLACE, REQ_NONE, "held move", scratch_book);
    mid += 40;
    u_book.push(make_book(27, u_book.take_sequence(27), SHAPE_NORMAL, mid));
    step(30);
    read_counter_set(indices, base);

    // Send the third move and time the ack around its resolution
    mid += 40;
    book = make_book(27, u_book.take_sequence(27), SHAPE_NORMAL, mid);
    last_book[27] = book;
    mark = u_sink.log.size();
    acks_before = u_oe.acks_sent;
    u_book.send(book, update_cycle);
    if (!u_oe.release_ack(27, SIDE_BID, -1, update_cycle + longint'(delay)))
      fail("no held bid ack");
    waited = 0;
    while (u_oe.acks_sent == acks_before && waited < 100) begin
      step();
      waited++;
    end
    ack_cycle = u_oe.last_ack_cycle;
    u_oe.auto_ack = 1'b1;
    u_oe.release_all();
    settle(60);
    read_counter_set(indices, after);

    // One request with the third move's quote: direct when the ack came first, else by replay
    late = ack_cycle + 2 > update_cycle + longint'(STAGE_RESOLVE);
    if (late) late_seen++;
    else early_seen++;
    what = $sformatf("ack at u+%0d", ack_cycle - update_cycle);
    model_side(book, rec, 0, SIDE_BID, enable, price, quantity);
    found = 0;
    for (int n = mark; n < u_sink.log.size(); n++) begin
      if (u_sink.log[n].req.instrument != 27) continue;
      found++;
      expect_request(u_sink.log[n], REQ_REPLACE, SIDE_BID, 27, price, quantity, what);
      if (u_sink.log[n].req.seq_num != book.seq_num[REQ_SEQ_W-1:0]) begin
        fail($sformatf("%s: request carries sequence %0d", what, u_sink.log[n].req.seq_num));
      end
      if (late == (u_sink.log[n].valid_cycle <= update_cycle + longint'(LATENCY_LIMIT))) begin
        fail($sformatf("%s: request valid at u+%0d", what,
                       u_sink.log[n].valid_cycle - update_cycle));
      end
    end
    if (found != 1) fail($sformatf("%s: %0d requests, expected 1", what, found));
    if (after[CNT_IN_FLIGHT] - base[CNT_IN_FLIGHT] != (late ? 1 : 0)) begin
      fail($sformatf("%s: in flight moved by %0d", what,
                     after[CNT_IN_FLIGHT] - base[CNT_IN_FLIGHT]));
    end
    if (after[CNT_REPLAYS] - base[CNT_REPLAYS] != 1) begin
      fail($sformatf("%s: replays moved by %0d, expected 1", what,
                     after[CNT_REPLAYS] - base[CNT_REPLAYS]));
    end
    check_resting(27, book, rec, 0, what);
    note($sformatf("%s: %s", what, late ? "requoted by replay" : "sent directly"));
  end
  if (late_seen == 0 || early_seen == 0) fail("the ack timing did not straddle the resolution");
  sb.final_check(cycle);
endtask

// Direct requests keep their deadline while the ack path's cancels wait for a beat
task automatic test_direct_deadline_with_releases();
  int unsigned        held       [$];
  int unsigned        fresh      [$];
  int unsigned        instruments[$];
  record_t            rec;
  int                 mark;
  int                 counted;
  int                 released;
  longint             worst;
  longint             latency;
  longint             key;
  longint             last_update;
  logic        [31:0] mid;
  logic        [31:0] released_before;
  logic        [31:0] released_after;

  rec = default_record();
  for (int i = 0; i < 8; i++) held.push_back(400 + i);
  for (int i = 0; i < 40; i++) fresh.push_back(420 + i);
  instruments = {held, fresh};
  configure(instruments, rec);

  // Quote the held instruments with acks withheld, then pull them: cancel after ack
  u_oe.auto_ack = 1'b0;
  foreach (held[n]) begin
    mid = 32'd15000 + 32'(n * 200);
    quote_book(held[n], mid, REQ_NEW, REQ_NEW, "held quote", scratch_book);
  end
  foreach (held[n]) begin
    u_book.push(make_book(held[n], u_book.take_sequence(held[n]), SHAPE_EMPTY, 32'd1000));
    step(4);
  end
  u_book.drain();
  step(30);
  note("every held side has cancel after ack");
  read_counter(CNT_RELEASED, released_before);

  // Stream two-sided news, then let the acks send 16 cancels into the busy port
  u_oe.auto_ack = 1'b1;
  mark = u_sink.log.size();
  foreach (fresh[n]) u_book.push(u_book.next_book(fresh[n], SHAPE_NORMAL));
  step(16);
  u_oe.release_all();
  u_book.drain();
  last_update = u_book.last_cycle;
  settle();
  read_counter(CNT_RELEASED, released_after);

  // Measure the direct requests of the stream and count the ack path's cancels
  worst    = -1;
  counted  = 0;
  released = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument >= 400 && u_sink.log[n].req.instrument < 408) begin
      if (u_sink.log[n].req.kind == REQ_CANCEL && u_sink.log[n].req.seq_num == 0) released++;
      continue;
    end
    key = update_key(u_sink.log[n].req.instrument, u_sink.log[n].req.seq_num);
    if (!book_cycle_of.exists(key)) continue;
    latency = u_sink.log[n].valid_cycle - book_cycle_of[key];
    if (latency > longint'(LATENCY_LIMIT) &&
        u_sink.log[n].valid_cycle >= last_update + longint'(LATENCY_LIMIT)) begin
      continue;
    end
    counted++;
    if (latency > worst) worst = latency;
  end
  note($sformatf("%0d direct requests, worst latency %0d cycles, %0d cancels released", counted,
                 worst, released));
  if (released != 16) fail($sformatf("%0d cancels from the ack path, expected 16", released));
  if (released_after - released_before != 16) begin
    fail($sformatf("released moved by %0d, expected 16", released_after - released_before));
  end
  if (counted < 20) fail($sformatf("only %0d direct requests from 40 updates", counted));
  if (worst > longint'(LATENCY_LIMIT)) begin
    fail($sformatf("a direct request took %0d cycles beside the releases", worst));
  end
  foreach (held[n]) begin
    for (int s = 0; s < 2; s++) begin
      if (u_oe.book_orders[held[n]][s].live) fail($sformatf("instr %0d still live", held[n]));
    end
  end
  refresh_and_check(instruments);
  sb.final_check(cycle);
endtask

`TMQ_TEST("release_meets_next_update", test_release_meets_next_update)
`TMQ_TEST("direct_deadline_with_releases", test_direct_deadline_with_releases)
