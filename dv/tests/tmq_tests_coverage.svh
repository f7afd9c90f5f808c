// Directed tests for coverage holes

// Every staging window register and KILL read back what was written, truncated to the field
task automatic test_window_readback();
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] expected;
  int unsigned widths[21] = '{3, 2, 3, 32, 32, 32, 32, 32, 32, 32, 32, 32, 32, 32, 32, 32, 32, 32,
                              32, 8, 5};
  logic [31:0] patterns[2] = '{32'hFFFF_FFFF, 32'hA5C3_5A3C};

  // Write and read back each window field with two patterns
  foreach (patterns[p]) begin
    for (int f = 0; f < 21; f++) begin
      u_axi.write_ok(REG_W_MODE + 12'(f * 4), patterns[p] ^ 32'(f));
    end
    for (int f = 0; f < 21; f++) begin
      expected = (patterns[p] ^ 32'(f)) & ((widths[f] == 32) ? '1 : (32'h1 << widths[f]) - 1);
      u_axi.read_ok(REG_W_MODE + 12'(f * 4), value);
      if (value != expected) begin
        fail($sformatf("window register 0x%03h reads 0x%08h, expected 0x%08h",
                       REG_W_MODE + 12'(f * 4), value, expected));
      end
    end
    note($sformatf("window read back with pattern 0x%08h", patterns[p]));
  end

  // Read KILL and STATUS while the kill is set, then after it drains
  u_axi.read_ok(REG_KILL, value);
  if (value != 0) fail($sformatf("KILL reads 0x%08h after reset", value));
  u_axi.write_ok(REG_KILL, 32'hFFFF_FFFF);
  u_axi.read_ok(REG_KILL, value);
  if (value != 32'h1) fail($sformatf("KILL reads 0x%08h after a write of all ones", value));
  u_axi.read_ok(REG_STATUS, status);
  if (!status[STATUS_KILL] || !status[STATUS_KILL_DRAINING]) begin
    fail($sformatf("STATUS reads 0x%08h with KILL set", status));
  end
  clear_kill();
  u_axi.read_ok(REG_KILL, value);
  if (value != 0) fail($sformatf("KILL reads 0x%08h after a write of 0", value));
  u_axi.read_ok(REG_STATUS, status);
  if (status[STATUS_KILL] || status[STATUS_KILL_DRAINING]) begin
    fail($sformatf("STATUS reads 0x%08h after the kill drained", status));
  end
  note("KILL read back");
  sb.final_check(cycle);
endtask

// A new quote rejected as an unknown order leaves the side not live, and the replay that the
// reject sets quotes it again
task automatic test_reject_unknown_new();
  record_t     rec;
  book_t       book;
  int          mark;
  int          news;
  logic [31:0] rejected;

  rec = default_record();
  configure_one(70, rec);
  take_counter_base();

  // Quote both sides, with the bid's new rejected
  u_oe.force_next_status(70, SIDE_BID, ACK_REJECT_UNKNOWN);
  mark = u_sink.log.size();
  book = make_book(70, u_book.take_sequence(70), SHAPE_NORMAL, 32'd12000);
  last_book[70] = book;
  u_book.push(book);
  settle(80);
  note($sformatf("%0d requests after the rejected new", requests_since(mark)));

  // Expect one reject and a second new bid from the replay, with both sides resting after it
  check_counter_delta(CNT_REJECTED, 1);
  news = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument == INSTR_W'(70) && u_sink.log[n].req.side == SIDE_BID &&
        u_sink.log[n].req.kind == REQ_NEW)
      news++;
  end
  if (news != 2) fail($sformatf("%0d new bids, expected the first and the replay's", news));
  check_resting(70, book, rec, tb_position[70], "after the replay");
  read_counter(CNT_REJECTED, rejected);
  note($sformatf("rejected counter at %0d", rejected));
  sb.final_check(cycle);
endtask

// A fill-path limit pull that lands on the side the owed-cancel scanner offers in that cycle.
// The kill with a stalled request port keeps every live side owed and the release queue full,
// so the scanner offers each live side once a sweep. Fills every cycle for more than a sweep
// pull the bid in each phase of the scanner.
localparam int unsigned PULL_INSTRUMENT = 30;
localparam int unsigned PULL_LIVE = 40;
localparam int unsigned PULL_FILLS = 160;

task automatic test_pull_meets_owed_scan();
  int unsigned instruments[$];
  record_t     rec;
  book_t       book;
  longint      kill_cycle;

  rec = default_record();
  rec.soft_limit = 32'd400;
  rec.hard_limit = 32'd100000;
  for (int i = 0; i < PULL_LIVE; i++) instruments.push_back(i);
  u_axi.pos_load(PULL_INSTRUMENT, 32'sd400);
  configure(instruments, rec);

  // Make every side live
  for (int i = 0; i < PULL_LIVE; i++) begin
    book = make_book(i, u_book.take_sequence(i), SHAPE_NORMAL, 32'd20000 + 32'(i * 100));
    last_book[i] = book;
    u_book.push(book);
  end
  settle();
  for (int i = 0; i < PULL_LIVE; i++) begin
    for (int s = 0; s < 2; s++) begin
      if (!u_oe.book_orders[i][s].live) begin
        fail($sformatf("instr %0d %s not live before the kill", i, side_name(side_e'(s))));
      end
    end
  end
  note($sformatf("%0d instruments live", PULL_LIVE));

  // Stall the port and kill, then fill the bid once a cycle past the soft limit
  u_sink.ready_permille = 0;
  u_axi.kill(1'b1, kill_cycle);
  step(200);
  for (int n = 0; n < PULL_FILLS; n++) begin
    u_fill.push(u_fill.make_fill(PULL_INSTRUMENT, SIDE_BID, 1));
  end
  u_fill.drain();
  note($sformatf("%0d fills from cycle %0d", PULL_FILLS, u_fill.last_cycle - reset_base));
  step(200);

  // Open the port, let the kill drain and compare the resting orders with the model
  u_sink.ready_permille = 1000;
  settle();
  clear_kill();
  settle();
  for (int i = 0; i < PULL_LIVE; i++) begin
    for (int s = 0; s < 2; s++) begin
      if (u_oe.book_orders[i][s].live != sb.side_live(i, side_e'(s))) begin
        fail($sformatf("instr %0d %s resting %0d, model live %0d", i, side_name(side_e'(s)),
                       u_oe.book_orders[i][s].live, sb.side_live(i, side_e'(s))));
      end
    end
  end
  note($sformatf("kill written in cycle %0d, drained", kill_cycle - reset_base));
  sb.final_check(cycle);
endtask

`TMQ_TEST("window_readback", test_window_readback)
`TMQ_TEST("reject_unknown_new", test_reject_unknown_new)
`TMQ_TEST("pull_meets_owed_scan", test_pull_meets_owed_scan)
