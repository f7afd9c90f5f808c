// Basic tests: first quotes, sequence numbers, back-to-back updates, reset

// One update gives a new on each side, then a moved book gives replaces
task automatic test_smoke();
  record_t rec;
  book_t   book;

  rec = default_record();
  configure_one(5, rec);
  note("record staged and committed for instrument 5");

  // Send the first update
  book = make_book(5, 32'd100, SHAPE_NORMAL, 32'd10000);
  expect_quotes(book, rec, REQ_NEW, REQ_NEW, "first update");
  u_oe.drain();
  step(10);
  note("both sides acked");

  // Move the book
  book = make_book(5, 32'd101, SHAPE_NORMAL, 32'd10040);
  expect_quotes(book, rec, REQ_REPLACE, REQ_REPLACE, "moved book");
  settle();
  check_resting(5, book, rec, 0, "smoke");
  sb.final_check(cycle);
endtask

// Sequence 0 as the first update, then a duplicate and the next number
task automatic test_seq_first_zero();
  record_t rec;
  book_t   book;

  rec = default_record();
  configure_one(3, rec);
  take_counter_base();

  book = make_book(3, 32'd0, SHAPE_NORMAL, 32'd8000);
  expect_quotes(book, rec, REQ_NEW, REQ_NEW, "first update with sequence 0");
  settle(40);

  book = make_book(3, 32'd0, SHAPE_NORMAL, 32'd8100);
  expect_silence(book, "duplicate sequence 0");

  book = make_book(3, 32'd1, SHAPE_NORMAL, 32'd8100);
  expect_quotes(book, rec, REQ_REPLACE, REQ_REPLACE, "sequence 1");
  settle(40);

  check_counter_delta(CNT_ACCEPTED, 3);
  check_stale_delta(1);
  check_counter_delta(CNT_GAP, 0);
  check_counter_delta(CNT_QUOTED, 2);
  sb.final_check(cycle);
endtask

// Sequence numbers across the wrap from 2^32-1 to 0
task automatic test_seq_wrap();
  record_t        rec;
  book_t          book;
  logic    [31:0] mid;

  rec = default_record();
  configure_one(4, rec);
  take_counter_base();
  mid  = 32'd9000;

  book = make_book(4, 32'hFFFF_FFFE, SHAPE_NORMAL, mid);
  expect_quotes(book, rec, REQ_NEW, REQ_NEW, "first update at 2^32-2");
  settle(40);

  // Accepted across the wrap
  for (int n = 0; n < 4; n++) begin
    mid += 40;
    book = make_book(4, 32'hFFFF_FFFF + 32'(n), SHAPE_NORMAL, mid);
    expect_quotes(book, rec, REQ_REPLACE, REQ_REPLACE, $sformatf("sequence %0d", book.seq_num));
    settle(40);
  end

  // Older than the last after the wrap
  mid += 40;
  book = make_book(4, 32'hFFFF_FFFF, SHAPE_NORMAL, mid);
  expect_silence(book, "2^32-1 after the wrap");

  // Gap of two, then half the number space ahead (stale by serial arithmetic)
  book = make_book(4, 32'd4, SHAPE_NORMAL, mid);
  expect_quotes(book, rec, REQ_REPLACE, REQ_REPLACE, "gap to 4");
  settle(40);
  mid += 40;
  book = make_book(4, 32'h8000_0004, SHAPE_NORMAL, mid);
  expect_silence(book, "2^31 ahead");
  book = make_book(4, 32'd5, SHAPE_NORMAL, mid);
  expect_quotes(book, rec, REQ_REPLACE, REQ_REPLACE, "sequence 5");
  settle(40);

  check_counter_delta(CNT_ACCEPTED, 9);
  check_stale_delta(2);
  check_counter_delta(CNT_GAP, 1);
  sb.final_check(cycle);
endtask

// Stale, duplicate and gap verdicts one at a time
task automatic test_seq_stale_gap();
  record_t        rec;
  book_t          book;
  logic    [31:0] mid;

  rec = default_record();
  configure_one(6, rec);
  take_counter_base();
  mid  = 32'd7000;

  book = make_book(6, 32'd10, SHAPE_NORMAL, mid);
  expect_quotes(book, rec, REQ_NEW, REQ_NEW, "first update at 10");
  settle(40);
  mid += 30;
  book = make_book(6, 32'd12, SHAPE_NORMAL, mid);
  expect_quotes(book, rec, REQ_REPLACE, REQ_REPLACE, "gap to 12");
  settle(40);
  mid += 30;
  book = make_book(6, 32'd11, SHAPE_NORMAL, mid);
  expect_silence(book, "older 11");
  book = make_book(6, 32'd12, SHAPE_NORMAL, mid);
  expect_silence(book, "duplicate 12");
  book = make_book(6, 32'd13, SHAPE_NORMAL, mid);
  expect_quotes(book, rec, REQ_REPLACE, REQ_REPLACE, "next 13");
  settle(40);
  mid += 30;
  book = make_book(6, 32'd1000, SHAPE_NORMAL, mid);
  expect_quotes(book, rec, REQ_REPLACE, REQ_REPLACE, "gap to 1000");
  settle(40);

  check_counter_delta(CNT_ACCEPTED, 6);
  check_stale_delta(2);
  check_counter_delta(CNT_GAP, 2);
  sb.final_check(cycle);
endtask

// Updates of one instrument in consecutive cycles, with stale ones mixed in
task automatic test_back_to_back_one_instrument();
  record_t        rec;
  book_t          book;
  book_t          final_book;
  logic    [31:0] mid;
  logic    [31:0] seq_value;
  int             stale_count;

  rec = default_record();
  configure_one(9, rec);
  take_counter_base();
  mid = 32'd12000;
  seq_value = 32'd1;

  book = make_book(9, seq_value, SHAPE_NORMAL, mid);
  expect_quotes(book, rec, REQ_NEW, REQ_NEW, "first update");
  settle(40);

  // Queue a burst at one update per cycle
  stale_count = 0;
  for (int n = 0; n < 64; n++) begin
    mid = mid + 32'($urandom_range(0, 40)) - 32'd20;
    if (n % 7 == 3) begin
      book = make_book(9, seq_value - 32'($urandom_range(0, 2)), SHAPE_NORMAL, mid);
      stale_count++;
    end else begin
      seq_value += 1;
      book = make_book(9, seq_value, SHAPE_NORMAL, mid);
      final_book = book;
    end
    u_book.push(book);
  end
  note("burst of 64 updates queued");
  u_book.drain();
  settle();
  check_resting(9, final_book, rec, 0, "after the burst");
  check_counter_delta(CNT_ACCEPTED, 65);
  check_stale_delta(stale_count);
  check_outcome_sum();
  sb.final_check(cycle);
endtask

// Reset in mid-traffic, then reconfigure and trade again
task automatic test_reset_mid_traffic();
  int unsigned instruments[$];
  record_t     rec;

  rec = default_record();
  for (int i = 0; i < 8; i++) instruments.push_back(i);
  configure(instruments, rec);
  u_book.instrument_count = 8;
  u_book.odd_shape_permille = 50;
  u_sink.ready_permille = 700;

  fork
    u_book.stream_traffic(4000);
    random_fills(3000, 20);
  join_none
  step(1500);

  // Assert reset with transfers valid on the inputs
  note("reset asserted in mid-traffic");
  @(negedge clk);
  rst_ni = 1'b0;
  step(7);
  rst_ni = 1'b1;
  wait_ready();
  note("initialization done after the second reset");

  configure(instruments, rec);
  note("records restored");
  wait fork;
  settle();
  refresh_and_check(instruments);
  check_outcome_sum();
  sb.final_check(cycle);
endtask

// A transfer held on every port through reset is taken in the first ready cycle
task automatic test_reset_first_cycle_access();
  ack_t               ack;
  logic        [31:0] id_value;
  logic        [31:0] rate_value;
  logic        [ 1:0] read_resp;
  logic        [ 1:0] write_resp;
  logic signed [31:0] position_value;
  longint             first_ready    [6];
  longint             first_handshake[6];
  longint             ready_cycle    [6];

  // First ready cycle of book, fill, ack, AW, W and AR as specified
  ready_cycle = '{2049, 2050, 2050, 2051, 2051, 2050};

  // Hold a transfer on every port while reset is low
  u_oe.reset_with_engine = 1'b0;
  @(negedge clk);
  rst_ni = 1'b0;
  u_book.push(make_book(1, 32'd77, SHAPE_NORMAL, 32'd6000));
  u_fill.push(u_fill.make_fill(2, SIDE_BID, 7));
  ack = '0;
  ack.slot = 3;
  ack.instrument = 4;
  ack.side = SIDE_BID;
  ack.status = ACK_ACCEPTED;
  u_oe.queue_ack(ack, 0, 1'b1);
  fork
    u_axi.read(REG_ID, id_value, read_resp);
    u_axi.write(REG_GLOBAL_RATE, 32'd5, write_resp);
  join_none
  step(6);
  note("transfers held on every port through reset");
  rst_ni = 1'b1;

  // Find the first ready and first handshake of each port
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
  wait fork;
  u_oe.reset_with_engine = 1'b1;

  for (int p = 0; p < 6; p++) begin
    note($sformatf(
         "port %0d: first ready in cycle %0d, first handshake in cycle %0d",
         p,
         first_ready[p],
         first_handshake[p]
         ));
    if (first_handshake[p] < 0) fail($sformatf("port %0d never took its transfer", p));
    else if (first_handshake[p] != first_ready[p]) begin
      fail($sformatf(
           "port %0d took its transfer in cycle %0d, not in its first ready cycle %0d",
           p,
           first_handshake[p],
           first_ready[p]
           ));
    end
    if (first_ready[p] >= 0 && first_ready[p] < 2048) begin
      fail($sformatf(
           "port %0d ready in cycle %0d, before the initialization sweep ended", p, first_ready[p]
           ));
    end
    if (first_ready[p] != ready_cycle[p]) begin
      fail($sformatf("port %0d ready in cycle %0d, expected %0d", p, first_ready[p], ready_cycle[p]
           ));
    end
  end

  // Check what each transfer did
  if (read_resp != 2'b00 || id_value != ID_VALUE) begin
    fail($sformatf("ID read in the first cycle gave 0x%08h resp %0d", id_value, read_resp));
  end
  if (write_resp != 2'b00) fail($sformatf("GLOBAL_RATE write answered %0d", write_resp));
  u_axi.read_ok(REG_GLOBAL_RATE, rate_value);
  if (rate_value != 32'd5) fail($sformatf("GLOBAL_RATE reads %0d after the write", rate_value));
  step(50);
  take_counter_base_zero();
  check_counter_delta(CNT_ACCEPTED, 1);
  check_counter_delta(CNT_MODE_OFF, 1);
  check_counter_delta(CNT_FILLS, 1);
  check_counter_delta(CNT_ACKS, 1);
  check_counter_delta(CNT_BAD_ACK, 1);
  u_axi.pos_read(2, position_value);
  if (position_value != 7) fail($sformatf("position of 2 reads %0d, expected 7", position_value));
  sb.final_check(cycle);
endtask

// Cycle of the first time a condition holds
function automatic longint first_seen(longint first, logic condition);
  if (first < 0 && condition === 1'b1) return cycle;
  return first;
endfunction

// Traffic started from a random flop state
task automatic test_random_init_traffic();
  int unsigned instruments[$];
  record_t     rec;

  rec = default_record();
  for (int i = 0; i < 16; i++) instruments.push_back(i * 3);
  configure(instruments, rec);
  u_book.instrument_count   = 48;
  u_book.odd_shape_permille = 30;
  fork
    u_book.stream_traffic(3000);
    random_fills(3000, 10);
  join
  settle();
  refresh_and_check(instruments);
  check_outcome_sum();
  sb.final_check(cycle);
endtask

// Every book shape with every fair-value source, one update at a time
task automatic test_book_shapes();
  record_t rec;
  book_t book;
  string shape_names[SHAPES] = '{
      "normal",
      "bid only",
      "ask only",
      "locked",
      "crossed",
      "empty",
      "wide",
      "thin",
      "huge quantity",
      "low price",
      "high price"
  };

  rec = default_record();
  rec.lot = 32'd1;
  for (int source = 0; source < 3; source++) begin
    rec.source = source_e'(source);
    configure_one(12, rec);
    for (int round = 0; round < 3; round++) begin
      for (int shape = 0; shape < int'(SHAPES); shape++) begin
        book = make_book(12, u_book.take_sequence(12), shape_e'(shape), 32'd9000 + 32'(round * 7));
        expect_model(book, $sformatf("source %0d, %s book", source, shape_names[shape]));

        // Return to a normal book so the next shape starts from live quotes
        book = make_book(12, u_book.take_sequence(12), SHAPE_NORMAL, 32'd9000 + 32'(shape));
        expect_model(book, $sformatf("source %0d, normal book after %s", source, shape_names[shape]
                     ));
      end
    end
    note($sformatf("source %0d: every shape checked", source));
  end
  sb.final_check(cycle);
endtask

// Quotes around band edges, where the bid and ask round in different bands
task automatic test_band_edge_crossing();
  record_t rec;
  book_t   book;

  rec = default_record();
  rec.lot = 32'd1;
  rec.band_count = 3'd3;
  rec.tick[0] = 32'd1;
  rec.tick[1] = 32'd5;
  rec.tick[2] = 32'd20;
  rec.band_edge[0] = 32'd10000;
  rec.band_edge[1] = 32'd10100;
  rec.half_spread = 32'd3 << 16;
  configure_one(13, rec);
  for (int mid = 9985; mid <= 10120; mid += 3) begin
    book = make_book(13, u_book.take_sequence(13), SHAPE_THIN, 32'(mid));
    expect_model(book, $sformatf("thin book at %0d", mid));
    book = make_book(13, u_book.take_sequence(13), SHAPE_WIDE, 32'(mid));
    expect_model(book, $sformatf("wide book at %0d", mid));
  end
  note("band edges at 10000 and 10100 crossed both ways");
  sb.final_check(cycle);
endtask

// A fill flips the sign of the position while a replace is in flight
task automatic test_fill_flips_position_in_flight();
  record_t            rec;
  logic        [31:0] mid;
  longint             fill_cycle;
  int unsigned        instruments[$] = '{14};

  rec = default_record();
  rec.lot = 32'd1;
  rec.soft_limit = 32'd30;
  rec.hard_limit = 32'd200;
  u_axi.pos_load(14, 32'sd20);
  configure_one(14, rec);
  mid = 32'd11000;
  quote_book(14, mid, REQ_NEW, REQ_NEW, "first update at position 20", scratch_book);
  settle(40);

  // Replace in flight, then a sell fill of 50 takes the position to -30
  u_oe.auto_ack = 1'b0;
  quote_book(14, mid + 30, REQ_REPLACE, REQ_REPLACE, "move", scratch_book);
  u_fill.send(u_fill.make_fill(14, SIDE_ASK, -50), fill_cycle);
  step(30);
  u_oe.release_all();
  u_oe.auto_ack = 1'b1;
  settle(60);
  note($sformatf("position now %0d", tb_position[14]));
  refresh_and_check(instruments);
  sb.final_check(cycle);
endtask

// Fair-value source switched by a commit between two updates of one instrument
task automatic test_source_change_by_commit();
  record_t rec;
  book_t   book;
  source_e order[4] = '{SOURCE_MID, SOURCE_MICRO1, SOURCE_MICRO3, SOURCE_MID};

  rec = default_record();
  rec.lot = 32'd1;
  for (int step_index = 0; step_index < 4; step_index++) begin
    rec.source = order[step_index];
    configure_one(21, rec);

    // Lopsided depth, so each source gives its own fair value
    book = make_book(21, u_book.take_sequence(21), SHAPE_NORMAL, 32'd20000 + 32'(step_index * 3));
    book.bid[0].quantity = 32'd900;
    book.ask[0].quantity = 32'd100;
    book.bid[1].quantity = 32'd10;
    book.ask[1].quantity = 32'd4000;
    book.bid[2].quantity = 32'd7;
    book.ask[2].quantity = 32'd3000;
    expect_model(book, $sformatf("source %0d after its commit", int'(order[step_index])));
  end
  sb.final_check(cycle);
endtask
