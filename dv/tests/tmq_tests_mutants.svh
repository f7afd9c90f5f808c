// Directed tests that catch planted one-line faults

// Book handshakes and replay entries by cycle, read from the ingress entry report
bit     drop_watch = 1'b0;
longint drop_watch_cycle = 0;
bit     drop_watch_handshake = 1'b0;
int     drop_watch_book[longint];
int     drop_watch_entry[longint];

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

// Replays dropped exactly when an update of their instrument entered in the three cycles before
task automatic test_replay_drop_rule();
  int unsigned        instruments[$];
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
  expected = 0;
  foreach (drop_watch_entry[entry]) begin
    near = 0;
    for (longint back = 1; back <= 3; back++) begin
      if (drop_watch_book.exists(entry - back) &&
          drop_watch_book[entry-back] == drop_watch_entry[entry]) begin
        near = 1;
      end
    end
    expected += near;
  end
  note($sformatf("%0d replays entered, %0d behind an update of their instrument",
                 drop_watch_entry.size(), expected));
  if (drop_watch_entry.size() < 200) fail("too few replays to check the drop rule");
  if (expected < 10) fail("too few replays met an update in the three cycles before them");
  if (replays_after - replays_before != 32'(drop_watch_entry.size())) begin
    fail($sformatf("replays counted %0d, entries seen %0d", replays_after - replays_before,
                   drop_watch_entry.size()));
  end
  if (dropped_after - dropped_before != 32'(expected)) begin
    fail($sformatf("replay_dropped moved by %0d, expected %0d", dropped_after - dropped_before,
                   expected));
  end
  if (stale_after - stale_before != 32'(expected)) begin
    fail($sformatf("out_stale moved by %0d, expected %0d", stale_after - stale_before, expected));
  end
  refresh_and_check(instruments);
  sb.final_check(cycle);
endtask

`TMQ_TEST("replay_drop_rule", test_replay_drop_rule)
