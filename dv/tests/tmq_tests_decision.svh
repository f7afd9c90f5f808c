// Directed tests of the decision unit

// Ack releasing a pending quote around the resolution of the next move of its side
task automatic test_release_meets_next_update();
  record_t         rec;
  book_t           book;
  logic     [31:0] mid;
  logic     [31:0] superseded_before;
  logic     [31:0] superseded_after;
  longint          update_cycle;
  longint          ack_cycle;
  longint          acks_before;
  int              expected;
  int              waited;
  int              late_seen;
  int              early_seen;

  rec = default_record();
  rec.mode = MODE_BID_ONLY;
  configure_one(27, rec);
  mid = 32'd12000;
  quote_book(27, mid, REQ_NEW, REQ_NONE, "first update", scratch_book);
  settle(40);
  late_seen  = 0;
  early_seen = 0;

  for (int delay = 12; delay <= 24; delay++) begin
    // Hold a replace at order entry and store a pending quote behind it
    u_oe.auto_ack = 1'b0;
    mid += 40;
    quote_book(27, mid, REQ_REPLACE, REQ_NONE, "held move", scratch_book);
    mid += 40;
    u_book.push(make_book(27, u_book.take_sequence(27), SHAPE_NORMAL, mid));
    step(30);

    // Send the third move and time the ack around its resolution
    mid += 40;
    read_counter(CNT_SUPERSEDED, superseded_before);
    book = make_book(27, u_book.take_sequence(27), SHAPE_NORMAL, mid);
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

    // The third move supersedes the pending quote only if the ack applies after its resolution
    read_counter(CNT_SUPERSEDED, superseded_after);
    expected = (ack_cycle - update_cycle + 2 > 21) ? 1 : 0;
    if (expected == 1) late_seen++;
    else early_seen++;
    if (superseded_after - superseded_before != 32'(expected)) begin
      fail($sformatf("ack %0d cycles after the update: superseded moved by %0d, expected %0d",
                     ack_cycle - update_cycle, superseded_after - superseded_before, expected));
    end
    check_resting(27, book, rec, 0, $sformatf("ack at +%0d", ack_cycle - update_cycle));
    note($sformatf("ack %0d cycles after the update: superseded %0d", ack_cycle - update_cycle,
                   superseded_after - superseded_before));
  end
  if (late_seen == 0 || early_seen == 0) fail("the ack timing did not straddle the resolution");
  sb.final_check(cycle);
endtask

// Direct requests keep their deadline while released requests wait for a beat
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
  bit                 timed_out;
  logic        [31:0] mid;

  rec = default_record();
  for (int i = 0; i < 8; i++) held.push_back(400 + i);
  for (int i = 0; i < 40; i++) fresh.push_back(420 + i);
  instruments = {held, fresh};
  configure(instruments, rec);

  // Quote the held instruments with acks withheld
  u_oe.auto_ack = 1'b0;
  foreach (held[n]) begin
    mid = 32'd15000 + 32'(n * 200);
    quote_book(held[n], mid, REQ_NEW, REQ_NEW, "held quote", scratch_book);
  end

  // Store a pending move on both sides of each
  foreach (held[n]) begin
    mid = 32'd15060 + 32'(n * 200);
    u_book.push(make_book(held[n], u_book.take_sequence(held[n]), SHAPE_NORMAL, mid));
    step(4);
  end
  u_book.drain();
  step(30);
  note("every held side has a pending quote");

  // Stream two-sided news, then release the pending quotes into the busy port
  u_oe.auto_ack = 1'b1;
  mark = u_sink.log.size();
  foreach (fresh[n]) u_book.push(u_book.next_book(fresh[n], SHAPE_NORMAL));
  step(16);
  u_oe.release_all();
  settle();

  // Measure the direct requests of the stream and count the releases
  worst    = -1;
  counted  = 0;
  released = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument >= 400 && u_sink.log[n].req.instrument < 408) begin
      released++;
      continue;
    end
    key = update_key(u_sink.log[n].req.instrument, u_sink.log[n].req.seq_num);
    if (!book_cycle_of.exists(key)) continue;
    latency = u_sink.log[n].valid_cycle - book_cycle_of[key];
    counted++;
    if (latency > worst) worst = latency;
  end
  note($sformatf("%0d direct requests, worst latency %0d cycles, %0d released", counted, worst,
                 released));
  if (released != 16) fail($sformatf("%0d released requests, expected 16", released));
  if (counted < 20) fail($sformatf("only %0d direct requests from 40 updates", counted));
  if (worst > longint'(LATENCY_LIMIT)) begin
    fail($sformatf("a direct request took %0d cycles beside the releases", worst));
  end
  refresh_and_check(instruments);
  sb.final_check(cycle);
endtask

`TMQ_TEST("release_meets_next_update", test_release_meets_next_update)
`TMQ_TEST("direct_deadline_with_releases", test_direct_deadline_with_releases)
