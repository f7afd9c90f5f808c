// Directed tests of the pricing and configuration units

// Bid pulled below the best ask when the raw quote reaches it
task automatic test_post_only_clamp_at_touch();
  record_t rec;
  book_t   book;

  // Quote locked books with no half-spread, which puts the raw bid on the best ask
  rec = default_record();
  rec.lot = 32'd1;
  rec.half_spread = '0;
  configure_one(40, rec);
  for (int n = 0; n < 6; n++) begin
    book = make_book(40, u_book.take_sequence(40), SHAPE_LOCKED, 32'd12000 + 32'(n * 9));
    expect_model(book, $sformatf("locked book at %0d", 12000 + n * 9));
  end
  note("locked books quoted one tick inside the touch");

  // Lift the raw bid above the best ask with a short position and a strong skew
  rec.half_spread = 32'd1 << 16;
  rec.skew = 32'd100 << 16;
  configure_one(41, rec);
  u_axi.pos_load(41, -32'sd200);
  for (int n = 0; n < 6; n++) begin
    book = make_book(41, u_book.take_sequence(41), SHAPE_NORMAL, 32'd15000 + 32'(n * 11));
    expect_model(book, $sformatf("skewed bid at %0d", 15000 + n * 11));
  end
  note("skewed bids clamped below the best ask");
  sb.final_check(cycle);
endtask

// Rounding to a tick of 65535 at prices above 2^30
task automatic test_coarse_tick_high_price();
  record_t     rec;
  book_t       book;
  logic [31:0] mids[5] = '{32'd1_100_000_123, 32'd1_900_000_456, 32'd2_700_000_789,
                           32'd3_500_001_011, 32'd4_290_000_000};

  rec = default_record();
  rec.lot = 32'd1;
  rec.tick[0] = 32'd65535;
  configure_one(42, rec);

  // Quote wide books whose quotients reach 2^14 and beyond
  foreach (mids[n]) begin
    book = make_book(42, u_book.take_sequence(42), SHAPE_WIDE, mids[n]);
    expect_model(book, $sformatf("tick 65535 around %0d", mids[n]));
  end
  note("coarse tick rounding checked up to 2^32");
  sb.final_check(cycle);
endtask

// Sizes above 2^31 rounded down to a lot of 65537
task automatic test_large_size_lot_rounding();
  record_t            rec;
  book_t              book;
  logic signed [31:0] positions[3] = '{-32'sd1073741824, -32'sd2147418112, -32'sd12345};

  // Open a bid capacity above 2^31 with maximum limits and a short position
  rec = default_record();
  rec.lot = 32'd65537;
  rec.base_size = 32'hFFFF_FFFF;
  rec.soft_limit = 32'h7FFF_FFFF;
  rec.hard_limit = 32'h7FFF_FFFF;
  rec.skew = '0;
  rec.widen = '0;
  configure_one(43, rec);

  // Load each position and quote
  foreach (positions[n]) begin
    u_axi.pos_load(43, positions[n]);
    book = make_book(43, u_book.take_sequence(43), SHAPE_NORMAL, 32'd20000 + 32'(n * 40));
    expect_model(book, $sformatf("position %0d", positions[n]));
  end
  note("bid sizes above 2^31 rounded to the lot");
  sb.final_check(cycle);
endtask

`TMQ_TEST("post_only_clamp_at_touch", test_post_only_clamp_at_touch)
`TMQ_TEST("coarse_tick_high_price", test_coarse_tick_high_price)
`TMQ_TEST("large_size_lot_rounding", test_large_size_lot_rounding)
