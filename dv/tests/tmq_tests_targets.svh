// Target tests: latency, throughput, kill

// Worst cycle count from an update's handshake to its first request beat being valid
function automatic longint worst_latency(int mark, ref int counted);
  longint worst;
  longint latency;
  longint key;
  worst   = -1;
  counted = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.seq_num == 0 && u_sink.log[n].req.kind == REQ_CANCEL) continue;
    key = update_key(u_sink.log[n].req.instrument, u_sink.log[n].req.seq_num);
    if (!book_cycle_of.exists(key)) continue;
    latency = u_sink.log[n].valid_cycle - book_cycle_of[key];
    counted++;
    if (latency > worst) worst = latency;
  end
  return worst;
endfunction

// Every direct request valid within 24 cycles of its update
task automatic test_latency_unthrottled();
  int unsigned instruments[$];
  record_t     rec;
  int          mark;
  int          counted;
  longint      worst;
  longint      overall;

  rec = default_record();
  for (int i = 0; i < 200; i++) instruments.push_back(i);
  configure(instruments, rec);

  // Fresh instruments, one update every other cycle, two news each
  mark = u_sink.log.size();
  for (int i = 0; i < 100; i++) begin
    u_book.push(u_book.next_book(i, SHAPE_NORMAL));
    u_book.push(make_book(1023, 32'(i + 1), SHAPE_EMPTY, 32'd1000));
  end
  settle();
  worst   = worst_latency(mark, counted);
  overall = worst;
  note($sformatf("new requests: %0d measured, worst latency %0d cycles", counted, worst));
  if (counted != 200) fail($sformatf("expected 200 new requests, measured %0d", counted));
  if (worst > longint'(LATENCY_LIMIT))
    fail($sformatf("worst latency %0d exceeds %0d", worst, LATENCY_LIMIT));

  // Replaces on the same instruments
  mark = u_sink.log.size();
  for (int i = 0; i < 100; i++) begin
    u_book.mid_price[i] += 50;
    u_book.push(u_book.next_book(i, SHAPE_NORMAL));
    u_book.push(make_book(1023, 32'(i + 200), SHAPE_EMPTY, 32'd1000));
  end
  settle();
  worst = worst_latency(mark, counted);
  if (worst > overall) overall = worst;
  note($sformatf("replace requests: %0d measured, worst latency %0d cycles", counted, worst));
  if (counted != 200) fail($sformatf("expected 200 replace requests, measured %0d", counted));
  if (worst > longint'(LATENCY_LIMIT))
    fail($sformatf("worst latency %0d exceeds %0d", worst, LATENCY_LIMIT));

  // One side per update at one update per cycle
  rec.mode = MODE_BID_ONLY;
  for (int i = 100; i < 200; i++) u_axi.stage(i, rec);
  commit_now();
  mark = u_sink.log.size();
  for (int i = 100; i < 200; i++) u_book.push(u_book.next_book(i, SHAPE_NORMAL));
  settle();
  worst = worst_latency(mark, counted);
  if (worst > overall) overall = worst;
  note($sformatf(
       "bid-only at one update per cycle: %0d measured, worst latency %0d cycles", counted, worst));
  if (counted != 100) fail($sformatf("expected 100 requests, measured %0d", counted));
  if (worst > longint'(LATENCY_LIMIT))
    fail($sformatf("worst latency %0d exceeds %0d", worst, LATENCY_LIMIT));
  $display("LATENCY worst %0d cycles (limit %0d)", overall, LATENCY_LIMIT);
  sb.final_check(cycle);
endtask

// One update per cycle sustained with the given mix
task automatic throughput_run(input mix_e mix);
  int unsigned instruments [$];
  record_t     rec;
  longint      start_count;
  longint      start_cycle;
  longint      updates;
  longint      cycles;

  rec = default_record();
  for (int i = 0; i < 32; i++) instruments.push_back(i * 32);
  configure(instruments, rec);
  u_book.mix = mix;
  u_book.instrument_count = 1024;
  u_book.hot_instrument = 64;
  u_book.odd_shape_permille = 20;

  // Fill the queue before counting
  u_book.random_traffic(16);
  step(4);
  watch_book_ready = 1'b1;
  start_count = u_book.accepted;
  start_cycle = clock_count;
  fork
    u_book.stream_traffic(20000);
    random_fills(20000, 5);
  join
  u_book.drain();
  updates = u_book.accepted - start_count;
  cycles = clock_count - start_cycle;
  watch_book_ready = 1'b0;
  note($sformatf("%0d updates in %0d cycles", updates, cycles));
  $display("THROUGHPUT %0d updates in %0d cycles", updates, cycles);
  if (updates + 4 < cycles) fail("the book stream fell below one update per cycle");
  settle();
  refresh_and_check(instruments);
  check_outcome_sum();
  sb.final_check(cycle);
endtask

// Uniform traffic over 1,024 instruments
task automatic test_throughput_uniform();
  throughput_run(MIX_UNIFORM);
endtask

// Half the traffic on one instrument
task automatic test_throughput_hot();
  throughput_run(MIX_HOT);
endtask

// No new or replace valid 4 or more cycles after the kill, with a replace held on the port
task automatic test_kill_under_backpressure();
  int unsigned        instruments [$];
  record_t            rec;
  longint             kill_cycle;
  longint             clear_cycle;
  int                 mark;
  int                 late;
  logic        [31:0] status;
  int unsigned        polls;

  rec = default_record();
  for (int i = 0; i < 12; i++) instruments.push_back(i);
  configure(instruments, rec);
  u_book.instrument_count = 12;

  // Make every side live
  for (int i = 0; i < 12; i++) u_book.push(u_book.next_book(i, SHAPE_NORMAL));
  settle();

  // Hold the port with requests waiting, then kill
  u_sink.ready_permille = 0;
  for (int i = 0; i < 12; i++) begin
    u_book.mid_price[i] += 30;
    u_book.push(u_book.next_book(i, SHAPE_NORMAL));
  end
  u_book.drain();
  step(30);
  if (!req_valid || req_data.kind != REQ_REPLACE) fail("no replace waiting on the port");
  mark = u_sink.log.size();
  u_sink.ready_permille = 300;
  fork
    u_book.stream_traffic(400);
    u_axi.kill(1'b1, kill_cycle);
  join
  note($sformatf("kill written in cycle %0d", kill_cycle - reset_base));

  settle();
  late = 0;
  for (int n = mark; n < u_sink.log.size(); n++) begin
    if (u_sink.log[n].req.kind != REQ_CANCEL && u_sink.log[n].valid_cycle >= kill_cycle + 4) begin
      late++;
      fail($sformatf(
           "%s valid %0d cycles after the kill",
           req_text(
               u_sink.log[n].req
           ),
           u_sink.log[n].valid_cycle - kill_cycle
           ));
    end
  end
  for (int i = 0; i < 12; i++) begin
    for (int s = 0; s < 2; s++) begin
      if (u_oe.book_orders[i][s].live) begin
        fail($sformatf("instr %0d %s still live after the kill drained", i, side_name(side_e'(s))));
      end
    end
  end
  note($sformatf("%0d requests after the kill, %0d late", u_sink.log.size() - mark, late));

  // Clear the kill and quote again
  u_sink.ready_permille = 1000;
  u_axi.kill(1'b0, clear_cycle);
  polls = 0;
  do begin
    u_axi.read_ok(REG_STATUS, status);
    polls++;
  end while (status[STATUS_KILL_DRAINING] && polls < 500);
  if (status[STATUS_KILL_DRAINING]) fail("kill still draining after the cancels went out");
  refresh_and_check(instruments);
  check_outcome_sum();
  sb.final_check(cycle);
endtask
