// Configuration tests: commit timing, staging under traffic, registers, counters

// Commit at offsets around an update of the same instrument
task automatic test_commit_update_offsets();
  record_t         rec_a;
  record_t         rec_b;
  record_t         old_record;
  record_t         new_record;
  record_t         governing;
  book_t           book;
  logic     [31:0] mid;
  logic     [31:0] generation_value;
  logic     [15:0] generation;
  longint          commit_cycle;
  longint          update_cycle;
  longint          offset;
  int              mark;
  bit              timed_out;
  req_log_t        entry;
  bit              enable;
  logic     [31:0] price;
  logic     [31:0] quantity;
  bit              seen             [int];

  rec_a = default_record();
  rec_b = rec_a;
  rec_b.half_spread = 32'd9 << 16;
  rec_b.base_size = 32'd50;
  configure_one(7, rec_a);
  u_axi.read_ok(REG_GENERATION, generation_value);
  generation = generation_value[15:0];
  old_record = rec_a;
  mid = 32'd15000;

  book = make_book(7, 32'd1, SHAPE_NORMAL, mid);
  expect_quotes(book, old_record, REQ_NEW, REQ_NEW, "first update");
  settle(40);

  for (int k = -3; k <= 12; k++) begin
    new_record = (k % 2 == 0) ? rec_b : rec_a;
    u_axi.stage(7, new_record);
    mid += 60;
    book = make_book(7, 32'(k + 10), SHAPE_NORMAL, mid);
    mark = u_sink.log.size();

    // Launch the commit and the update k cycles apart
    fork
      begin
        if (k < 0) step(-k);
        u_axi.commit(commit_cycle);
      end
      begin
        if (k > 0) step(k);
        u_book.send(book, update_cycle);
      end
    join
    offset = update_cycle - commit_cycle;
    seen[int'(offset)] = 1'b1;
    governing = (offset >= 1) ? new_record : old_record;
    note($sformatf("update %0d cycles after the commit", offset));

    // Take the update's own requests. A replay of its book can send them instead when the
    // commit's replay of the previous book was in flight first, with the same record.
    wait_update_requests(mark, 7, book.seq_num, 200, timed_out);
    if (timed_out) fail($sformatf("offset %0d: update sent fewer than two requests", offset));
    for (int s = 0; s < 2; s++) begin
      if (!find_update_request(mark, 7, side_e'(s), book.seq_num, entry)) continue;
      model_side(book, governing, 0, side_e'(s), enable, price, quantity);
      expect_request(entry, REQ_REPLACE, side_e'(s), 7, price, quantity, $sformatf(
                     "offset %0d", offset));
      if (entry.req.generation != ((offset >= 1) ? generation + 16'd1 : generation)) begin
        fail($sformatf(
             "offset %0d: generation %0d, expected %0d",
             offset,
             entry.req.generation,
             (offset >= 1) ? generation + 16'd1 : generation
             ));
      end
      if (offset >= 8 && entry.req.generation != generation + 16'd1) begin
        fail($sformatf(
             "offset %0d: update 8 or more cycles after a commit used the old record", offset));
      end
    end

    generation += 16'd1;
    u_axi.read_ok(REG_GENERATION, generation_value);
    if (generation_value[15:0] != generation) begin
      fail($sformatf("GENERATION reads %0d, expected %0d", generation_value, generation));
    end
    old_record = new_record;
    settle(40);
  end
  note($sformatf("offsets covered: %0d", seen.num()));
  if (!seen.exists(0) || !seen.exists(1) || !seen.exists(8)) begin
    fail("offsets 0, 1 and 8 were not all covered");
  end
  sb.final_check(cycle);
endtask

// First request from a mark for one side that carries an update's sequence number
function automatic bit find_update_request(int mark, int unsigned instrument, side_e side,
                                           logic [31:0] seq_value, output req_log_t entry);
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.instrument == INSTR_W'(instrument) && u_sink.log[n].req.side == side &&
        u_sink.log[n].req.seq_num == seq_value[REQ_SEQ_W-1:0]) begin
      entry = u_sink.log[n];
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Wait for both sides' requests carrying an update's sequence number
task automatic wait_update_requests(input int mark, input int unsigned instrument,
                                    input logic [31:0] seq_value, input int unsigned limit,
                                    output bit timed_out);
  req_log_t entry;
  int unsigned waited;
  waited = 0;
  while (!(find_update_request(mark, instrument, SIDE_BID, seq_value, entry) &&
           find_update_request(mark, instrument, SIDE_ASK, seq_value, entry)) && waited < limit) begin
    step();
    waited++;
  end
  timed_out = (waited >= limit);
endtask

// Stage and commit records while the book stream runs at one update per cycle
task automatic test_stage_during_traffic();
  int unsigned instruments  [$];
  record_t     rec;
  longint      commit_cycle;
  longint      start_count;
  longint      start_cycle;

  rec = default_record();
  for (int i = 0; i < 16; i++) instruments.push_back(i);
  configure(instruments, rec);
  u_book.instrument_count = 16;
  u_book.odd_shape_permille = 20;

  start_count = u_book.accepted;
  start_cycle = clock_count;
  watch_book_ready = 1'b1;
  fork
    u_book.stream_traffic(8000);
    begin
      for (int n = 0; n < 24; n++) begin
        u_axi.stage(instruments[$urandom_range(0, 15)], random_record_unlimited());
        if (n % 4 == 3) begin
          u_axi.commit(commit_cycle);
          note($sformatf("commit %0d during traffic", n / 4));
        end
      end
      u_axi.commit(commit_cycle);
    end
  join
  u_book.drain();
  watch_book_ready = 1'b0;
  note($sformatf(
       "%0d updates in %0d cycles", u_book.accepted - start_count, clock_count - start_cycle));
  if (u_book.accepted - start_count < 8000) fail("not every update was accepted");
  settle();
  refresh_and_check(instruments);
  check_outcome_sum();
  sb.final_check(cycle);
endtask

// Register access rules, refusals and validation codes
task automatic test_registers();
  logic    [31:0] value;
  logic    [ 1:0] resp;
  logic    [ 1:0] read_resp;
  logic    [31:0] read_value;
  record_t        rec;
  record_t        bad;
  logic    [11:0] unmapped   [4] = '{12'h02C, 12'h094, 12'h158, 12'hFFC};

  u_axi.read_ok(REG_ID, value);
  if (value != ID_VALUE) fail($sformatf("ID reads 0x%08h", value));
  u_axi.write_ok(REG_ID, 32'h0);
  u_axi.read_ok(REG_ID, value);
  if (value != ID_VALUE) fail("a write changed ID");
  u_axi.read_ok(REG_STATUS, value);
  if (!value[STATUS_READY]) fail("STATUS ready is clear after initialization");
  u_axi.read_ok(REG_STAGE, value);
  if (value != 0) fail("write-only STAGE does not read 0");

  // Unmapped addresses
  foreach (unmapped[n]) begin
    u_axi.write(unmapped[n], 32'hFFFF_FFFF, resp);
    if (resp != 2'b10) fail($sformatf("write to 0x%03h answered %0d", unmapped[n], resp));
    u_axi.read(unmapped[n], value, resp);
    if (resp != 2'b10 || value != 0) begin
      fail($sformatf("read of 0x%03h gave 0x%08h resp %0d", unmapped[n], value, resp));
    end
  end
  expect_error_bits(32'h1 << ERROR_ADDRESS, "unmapped access");

  // Widths
  u_axi.write_ok(REG_GLOBAL_DEPTH, 32'h0001_2345);
  u_axi.read_ok(REG_GLOBAL_DEPTH, value);
  if (value != 32'h2345) fail($sformatf("GLOBAL_DEPTH reads 0x%08h", value));
  u_axi.write_ok(REG_GLOBAL_DEPTH, 32'h0);
  u_axi.write_ok(REG_GLOBAL_RATE, 32'hFFFF);
  u_axi.read_ok(REG_GLOBAL_RATE, value);
  if (value != 32'h1FF) fail($sformatf("GLOBAL_RATE reads 0x%08h", value));
  u_axi.write_ok(REG_W_MODE, 32'hFF);
  u_axi.read_ok(REG_W_MODE, value);
  if (value != 32'h7) fail($sformatf("window mode reads 0x%08h", value));
  u_axi.write_ok(REG_W_TOKEN_SHIFT, 32'hFF);
  u_axi.read_ok(REG_W_TOKEN_SHIFT, value);
  if (value != 32'h1F) fail($sformatf("window token_shift reads 0x%08h", value));

  // Read and write of one register together
  fork
    u_axi.write(REG_GLOBAL_RATE, 32'd9, resp);
    u_axi.read(REG_GLOBAL_RATE, read_value, read_resp);
  join
  if (u_axi.last_write_cycle == u_axi.last_read_cycle) begin
    if (read_value != 32'h1FF) fail($sformatf("read with a same-cycle write gave %0d", read_value));
    note("read and write handshaked in one cycle");
  end else begin
    note("read and write handshaked in different cycles");
  end
  u_axi.write_ok(REG_GLOBAL_RATE, 32'd0);

  // Busy refusals
  rec = default_record();
  u_axi.stage_nowait(11, rec, resp);
  u_axi.write(REG_STAGE, 32'd12, resp);
  if (resp != 2'b10) fail($sformatf("STAGE while busy answered %0d", resp));
  u_axi.write(REG_COMMIT, 32'd1, resp);
  if (resp != 2'b10) fail($sformatf("COMMIT while busy answered %0d", resp));
  u_axi.wait_not_busy();
  expect_error_bits(32'h1 << ERROR_BUSY, "command while busy");

  // Validation rules in order
  for (int rule = 1; rule <= 9; rule++) begin
    bad = invalid_record(rule);
    u_axi.stage(13, bad);
    staged_record.delete(13);
    expect_error_bits((32'h1 << ERROR_INVALID) | (32'(rule) << ERROR_RULE_LSB), $sformatf(
                      "validation rule %0d", rule));
  end

  // Counter clear
  u_axi.write_ok(REG_CONTROL, 32'h1);
  step(4);
  u_axi.read_ok(REG_COUNTER_BASE, value);
  if (value != 0) fail($sformatf("accepted reads %0d after a clear", value));
  u_axi.read_ok(REG_CONTROL, value);
  if (value != 0) fail("CONTROL does not read 0");
  sb.final_check(cycle);
endtask

// Read ERROR, compare, then clear what was set
task automatic expect_error_bits(input logic [31:0] expected, input string what);
  logic [31:0] value;
  u_axi.read_ok(REG_ERROR, value);
  if (value != expected)
    fail($sformatf("%s: ERROR reads 0x%08h, expected 0x%08h", what, value, expected));
  u_axi.write_ok(REG_ERROR, value);
  u_axi.read_ok(REG_ERROR, value);
  if (value != 0) fail($sformatf("%s: ERROR reads 0x%08h after the clear", what, value));
endtask

// Record failing exactly one validation rule
function automatic record_t invalid_record(int rule);
  record_t rec;
  rec = default_record();
  rec.band_count = 3'd2;
  rec.tick[0] = 32'd2;
  rec.tick[1] = 32'd4;
  rec.band_edge[0] = 32'd8000;
  case (rule)
    1: rec.band_count = 3'd5;
    2: rec.tick[1] = 32'd0;
    3: rec.lot = 32'd0;
    4: begin
      rec.band_count = 3'd3;
      rec.tick[2] = 32'd4;
      rec.band_edge[1] = 32'd8000;
    end
    5: rec.band_edge[0] = 32'd8002;
    6: rec.soft_limit = rec.hard_limit + 1;
    7: begin
      rec.hard_limit = 32'h8000_0000;
      rec.soft_limit = 32'd10;
    end
    8: rec.mode = mode_e'(3'd5);
    default: rec.source = source_e'(2'd3);
  endcase
  return rec;
endfunction

// Every accepted update lands in exactly one outcome
task automatic test_conservation();
  int unsigned instruments[$];
  record_t     rec;

  for (int i = 0; i < 24; i++) begin
    instruments.push_back(i);
  end
  foreach (instruments[n]) begin
    rec = random_record_unlimited();
    u_axi.stage(instruments[n], rec);
  end
  commit_now();
  u_book.instrument_count = 32;
  u_book.stale_permille = 30;
  u_book.duplicate_permille = 20;
  u_book.gap_permille = 30;
  u_book.odd_shape_permille = 100;
  u_book.idle_permille = 200;
  u_sink.ready_permille = 600;
  u_oe.reject_other_permille = 20;
  u_oe.mismatch_permille = 20;
  fork
    u_book.stream_traffic(5000);
    random_fills(6000, 30);
  join
  settle();
  refresh_and_check(instruments);
  check_outcome_sum();
  sb.final_check(cycle);
endtask
