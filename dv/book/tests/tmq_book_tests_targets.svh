// Target measurements of rate, latency and table fill

// Figures of the specification, typed here so that a change of the package cannot move them
localparam int unsigned TARGET_CYCLES_PER_SLOT = 2;
localparam int unsigned TARGET_LATENCY = 16;
localparam int unsigned TARGET_REPLACE_LATENCY = 18;
localparam int unsigned TABLE_SLOTS = CFG.sets * CFG.ways + CFG.stash;

// Messages of the warm-up that the rate window leaves out
localparam int unsigned RATE_WARMUP = 500;

// Queue the whole run at once so that the source is never idle, then measure the window
// after the warm-up in handshakes per cycle against two cycles a slot
task automatic rate_measure(input string name, input traffic_t mix, input int unsigned count);
  longint first_cycle;
  longint last_cycle;
  longint slots;
  longint cycles;
  int     replaces;
  int     taken;
  real    rate;
  real    required;

  u_sink.set_ready();
  settle();
  u_feed.forget();
  for (int unsigned n = 0; n < RATE_WARMUP + count; n++) traffic_message(mix);
  note($sformatf("%0d messages queued", RATE_WARMUP + count));
  drain();
  settle();

  // Count the slots of the window, two for a replace, leaving out the last message
  taken = u_feed.handshake_cycles.size();
  if (taken != int'(RATE_WARMUP + count)) begin
    fail($sformatf("%0d handshakes, %0d messages queued", taken, RATE_WARMUP + count));
    return;
  end
  first_cycle = u_feed.handshake_cycles[RATE_WARMUP];
  last_cycle = u_feed.handshake_cycles[taken-1];
  slots = 0;
  replaces = 0;
  for (int i = RATE_WARMUP; i < taken - 1; i++) begin
    if (u_feed.accepted_msgs[i].kind == KIND_REPLACE) begin
      slots += 2;
      replaces++;
    end else begin
      slots += 1;
    end
  end
  cycles = last_cycle - first_cycle;
  rate = real'(taken - 1 - int'(RATE_WARMUP)) / real'(cycles);
  required = real'(taken - 1 - int'(RATE_WARMUP)) / real'(TARGET_CYCLES_PER_SLOT * slots);
  $display("MEASURED %s: %0d messages (%0d replaces) in %0d cycles, %.4f messages per cycle, %.3f cycles per slot, target %.4f messages per cycle",
           name, count, replaces, cycles, rate, real'(cycles) / real'(slots), required);
  if (cycles > TARGET_CYCLES_PER_SLOT * slots) begin
    fail($sformatf("%s: %0d cycles for %0d slots, target %0d", name, cycles, slots,
                   TARGET_CYCLES_PER_SLOT * slots));
  end
endtask

// Uniform references over all instruments
task automatic test_book_rate_uniform();
  traffic_t mix;
  watchdog(300_000);
  traffic_start();
  mix = traffic_default();
  mix.clear_weight = 0;
  rate_measure("book_rate_uniform", mix, 6000);
endtask

// Half the traffic on one instrument
task automatic test_book_rate_hot();
  traffic_t mix;
  watchdog(300_000);
  traffic_start();
  hot_enabled = 1'b1;
  hot_instrument = $urandom_range(CFG.instruments - 1);
  mix = traffic_default();
  mix.hot_permille = 500;
  mix.band = 24;
  mix.best_permille = 300;
  mix.clear_weight = 0;
  rate_measure("book_rate_hot", mix, 6000);
  hot_enabled = 1'b0;
endtask

// Every operation on one set, back to back, with the ways and stash kept from overflowing
task automatic test_book_rate_same_set();
  traffic_t mix;
  watchdog(300_000);
  traffic_start();
  collide_sets = 1;
  collide_base = $urandom_range(CFG.sets - 1);
  mix = traffic_default();
  mix.instruments = 16;
  mix.band = 12;
  mix.clear_weight = 0;
  mix.live_cap = CFG.ways + 2;
  rate_measure("book_rate_same_set", mix, 6000);
  note($sformatf("set %0d: %0d table-full drops, live peak %0d", collide_base,
                 model.counters[COUNT_TABLE_FULL], model.counters[COUNT_LIVE_PEAK]));
  collide_sets = 0;
endtask

// Worst handshake-to-valid latency of every kind at the full rate with the sink ready,
// so that the FIFO is empty whenever a record arrives
task automatic test_book_latency_all();
  traffic_t  mix;
  msg_kind_e kind_value;
  string     text;
  watchdog(300_000);
  traffic_start();
  mix = traffic_default();
  mix.instruments = 64;
  mix.band = 6;
  mix.clear_weight = 3;
  u_sink.set_ready();
  worst_latency = -1;
  worst_replace_latency = -1;
  latency_samples = 0;
  foreach (worst_kind_latency[i]) worst_kind_latency[i] = -1;
  traffic_run(mix, 6000, "latency");
  settle();

  // Report each kind, then judge against the two figures
  text = "";
  for (int kind = 0; kind <= int'(KIND_CLEAR); kind++) begin
    kind_value = msg_kind_e'(kind);
    text = {text, $sformatf(" %s %0d", kind_value.name(), worst_kind_latency[kind])};
    if (worst_kind_latency[kind] < 0) fail($sformatf("no record of kind %s", kind_value.name()));
  end
  $display("MEASURED book_latency_all: worst %0d cycles (target %0d), replace %0d cycles (target %0d), over %0d records; by kind%s",
           worst_latency, TARGET_LATENCY, worst_replace_latency, TARGET_REPLACE_LATENCY,
           latency_samples, text);
  if (worst_latency > int'(TARGET_LATENCY)) begin
    fail($sformatf("latency %0d cycles, target %0d", worst_latency, TARGET_LATENCY));
  end
  if (worst_replace_latency > int'(TARGET_REPLACE_LATENCY)) begin
    fail($sformatf("replace latency %0d cycles, target %0d", worst_replace_latency,
                   TARGET_REPLACE_LATENCY));
  end
endtask

// Read one counter of the builder
task automatic read_counter(input counter_e counter, output logic [31:0] value);
  read_reg(ADDR_COUNTERS + 12'(4 * int'(counter)), value);
endtask

// Queue adds until the planner sees the first table-full drop, check the builder just
// before it and just after it, and return the builder's live count at the drop
task automatic fill_until_drop(input string what, input bit random_references,
                               input bit one_instrument, output int unsigned live_at_drop);
  msg_t        msg;
  logic [63:0] reference;
  logic [31:0] live;
  logic [31:0] full;
  int unsigned instrument;
  side_e       side;
  int unsigned n;
  int unsigned drops;

  drops = planner.counters[COUNT_TABLE_FULL];
  reference = ((next_reference + 64'(CFG.sets)) & ~64'(CFG.sets - 1)) - 64'd1;
  n = 0;
  forever begin

    // Build the next add with a few price levels a side
    if (random_references) begin
      do reference = {$urandom(), $urandom()}; while (planner.is_live(reference));
    end else begin
      reference++;
    end
    instrument = one_instrument ? hot_instrument : n % CFG.instruments;
    side = side_e'((n / CFG.instruments) % 2);
    msg = add_msg(instrument, side, reference,
                  (side == SIDE_BID) ? traffic_mid(instrument) - price_t'(1 + n % 12) :
                                       traffic_mid(instrument) + price_t'(1 + n % 12),
                  quantity_t'(1 + n % 97));
    n++;

    // Try it on the planner first and hold it back if it is the first drop
    msg.feed_seq = u_feed.next_seq;
    planner.message(msg);
    planner.published.delete();
    if (planner.counters[COUNT_TABLE_FULL] != drops) break;
    void'(push(msg));
    if (n % 256 == 0) begin
      while (u_feed.pending() > 256) step(8);
    end
    if (n % 4096 == 0) note($sformatf("%s: %0d adds queued", what, n));
  end
  next_reference = reference + 64'(CFG.sets);

  // Check the builder just before the drop
  settle();
  read_counter(COUNT_LIVE, live);
  read_counter(COUNT_TABLE_FULL, full);
  note($sformatf("%s: %0d adds stored, builder LIVE %0d, TABLE_FULL %0d", what, n - 1, live,
                 full));
  if (full != drops) fail($sformatf("%s: table-full drop before the model's first", what));
  check_registers({what, ", before the drop"});

  // Send the add that is dropped
  void'(push(msg));
  settle();
  read_counter(COUNT_LIVE, live);
  read_counter(COUNT_TABLE_FULL, full);
  if (full != drops + 1) fail($sformatf("%s: TABLE_FULL %0d after the drop", what, full));
  check_registers({what, ", after the drop"});
  live_at_drop = live;
endtask

// Sequential references fill every way and stash entry before the first drop, spread over
// all instruments and then, after a clear-all, on one instrument
task automatic test_book_fill_sequential();
  int unsigned live;
  watchdog(400_000);
  traffic_start();
  u_sink.set_ready();
  hot_instrument = $urandom_range(CFG.instruments - 1);

  fill_until_drop("spread", 1'b0, 1'b0, live);
  $display("MEASURED book_fill_sequential spread: %0d live at the first drop, %0d slots (%.1f%%)",
           live, TABLE_SLOTS, 100.0 * real'(live) / real'(TABLE_SLOTS));
  if (live != TABLE_SLOTS) fail($sformatf("spread: first drop at %0d live, %0d slots", live,
                                          TABLE_SLOTS));

  // Retire everything and fill again on one instrument over the retired ways
  clear_all();
  planner.clear_all();
  planner.published.delete();
  settle();
  fill_until_drop($sformatf("instrument %0d", hot_instrument), 1'b0, 1'b1, live);
  $display("MEASURED book_fill_sequential one instrument: %0d live at the first drop, %0d slots (%.1f%%)",
           live, TABLE_SLOTS, 100.0 * real'(live) / real'(TABLE_SLOTS));
  if (live != TABLE_SLOTS) fail($sformatf("one instrument: first drop at %0d live, %0d slots",
                                          live, TABLE_SLOTS));
endtask

// Random references, with the fill at the first drop reported and not judged
task automatic test_book_fill_random();
  int unsigned live;
  watchdog(200_000);
  traffic_start();
  u_sink.set_ready();
  fill_until_drop("random", 1'b1, 1'b0, live);
  $display("MEASURED book_fill_random: %0d live at the first drop, %0d slots (%.1f%%)", live,
           TABLE_SLOTS, 100.0 * real'(live) / real'(TABLE_SLOTS));
  if (live != planner.counters[COUNT_LIVE]) begin
    fail($sformatf("live %0d at the first drop, model %0d", live, planner.counters[COUNT_LIVE]));
  end
endtask

`BOOK_TEST("book_rate_uniform", test_book_rate_uniform)
`BOOK_TEST("book_rate_hot", test_book_rate_hot)
`BOOK_TEST("book_rate_same_set", test_book_rate_same_set)
`BOOK_TEST("book_latency_all", test_book_latency_all)
`BOOK_TEST("book_fill_sequential", test_book_fill_sequential)
`BOOK_TEST("book_fill_random", test_book_fill_random)
