// Small-configuration tests

// These tests expect the small sizes (4 instruments, 4 sets of 2 ways, a stash of 2 and 4
// ranked levels), where a handful of orders fills the table and a handful of prices fills a
// side. They share the planner of the random tests to know which references are live.

typedef struct {
  int unsigned hot_permille;
  int unsigned add_weight;
  int unsigned reduce_weight;
  int unsigned delete_weight;
  int unsigned replace_weight;
  int unsigned clear_weight;
  int unsigned band;
  bit          exact;
  int unsigned duplicate_permille;
  int unsigned range_permille;
  int unsigned same_set_permille;
  int unsigned readd_permille;
} small_mix_t;

localparam int unsigned SMALL_POOL = 6;

int unsigned small_hot = 0;
int unsigned small_last = 0;

// Fail at once when the testbench was built at another size
function automatic bit small_config();
  if (CFG.instruments != 4 || CFG.sets != 4 || CFG.ways != 2 || CFG.stash != 2 ||
      CFG.levels != 4) begin
    fail("book_small tests need the testbench built with TMQ_BOOK_SMALL");
    return 1'b0;
  end
  return 1'b1;
endfunction

// The index-th reference of a set, spread over all 64 bits so that every piece of the fold counts
function automatic logic [63:0] small_reference(int unsigned set, int unsigned index);
  logic [63:0] high;
  logic [63:0] mask;
  mask = (64'd1 << SET_BITS) - 1;
  high = (64'(index + 1) * 64'h9E37_79B9_7F4A_7C15) & ~mask;
  return high | 64'(fold_reference(high, SET_BITS) ^ set);
endfunction

// Queue a message through the planner, remembering its instrument
function automatic msg_t small_push(msg_t msg, int unsigned idle = 0);
  small_last = int'(msg.instrument);
  return traffic_push(msg, idle);
endfunction

function automatic small_mix_t small_default();
  small_mix_t mix;
  mix.hot_permille = 0;
  mix.add_weight = 40;
  mix.reduce_weight = 15;
  mix.delete_weight = 20;
  mix.replace_weight = 15;
  mix.clear_weight = 4;
  mix.band = 6;
  mix.exact = 1'b0;
  mix.duplicate_permille = 30;
  mix.range_permille = 10;
  mix.same_set_permille = 500;
  mix.readd_permille = 500;
  return mix;
endfunction

function automatic int unsigned small_instrument(small_mix_t mix);
  if ($urandom_range(999) < mix.hot_permille) return small_hot;
  return $urandom_range(CFG.instruments - 1);
endfunction

function automatic price_t small_price(int unsigned instrument, side_e side, int unsigned band);
  price_t mid;
  mid = price_t'(1000 + 100 * instrument);
  if (side == SIDE_BID) return mid - price_t'(1 + $urandom_range(band - 1));
  return mid + price_t'(1 + $urandom_range(band - 1));
endfunction

int unsigned small_large_permille = 0;

// Mostly tiny quantities, so that reduces often take an order or a level to exactly zero, and
// now and then one near 2^32 so that levels saturate
function automatic quantity_t small_quantity();
  if ($urandom_range(999) < small_large_permille) return 32'hF000_0000 | quantity_t'($urandom_range(32'h0FFF_FFFF));
  if ($urandom_range(9) == 0) return quantity_t'(1 + $urandom_range(5000));
  return quantity_t'(1 + $urandom_range(6));
endfunction

// Whether the planner has room for a new order in a set
function automatic bit small_room(int unsigned set);
  for (int w = 0; w < int'(CFG.ways); w++) begin
    if (!planner.way_live[set*CFG.ways+w]) return 1'b1;
  end
  foreach (planner.stash_live[e]) if (!planner.stash_live[e]) return 1'b1;
  return 1'b0;
endfunction

// A reference of a set that is not live, or 0 when every one of the pool is
function automatic logic [63:0] small_free_reference(int unsigned set);
  logic [63:0] reference;
  int unsigned start;
  start = $urandom_range(SMALL_POOL - 1);
  for (int unsigned k = 0; k < SMALL_POOL; k++) begin
    reference = small_reference(set, (start + k) % SMALL_POOL);
    if (!planner.is_live(reference)) return reference;
  end
  return '0;
endfunction

// A live reference at random, or 0 when the table is empty
function automatic logic [63:0] small_live_reference();
  logic [63:0] live[$];
  foreach (planner.orders[r]) live.push_back(r);
  if (live.size() == 0) return '0;
  return live[$urandom_range(live.size() - 1)];
endfunction

// Any reference of the pool, live or not
function automatic logic [63:0] small_any_reference();
  return small_reference($urandom_range(CFG.sets - 1), $urandom_range(SMALL_POOL - 1));
endfunction

// Queue a message of an instrument out of range, of any kind
function automatic void small_out_of_range();
  msg_t msg;
  msg = make_msg(KIND_ADD, CFG.instruments + $urandom_range(1023 - CFG.instruments),
                 side_e'($urandom_range(1)), small_live_reference(), small_any_reference(),
                 price_t'(1000), quantity_t'($urandom_range(3)));
  msg.kind = msg_kind_e'($urandom_range(7));
  void'(small_push(msg));
endfunction

function automatic void small_add(small_mix_t mix, int unsigned instrument);
  logic [63:0] reference;
  side_e       side;
  int unsigned set;
  side = side_e'($urandom_range(1));

  // Duplicate of a live reference now and then
  if (!mix.exact && $urandom_range(999) < mix.duplicate_permille) begin
    reference = small_live_reference();
    if (reference != 0) begin
      void'(small_push(add_msg(instrument, side, reference, small_price(instrument, side, mix.band),
                                 small_quantity())));
      return;
    end
  end

  // Pick a set, one with room when the mix keeps the table exact
  set = $urandom_range(CFG.sets - 1);
  if (mix.exact) begin
    for (int unsigned k = 0; k < CFG.sets && !small_room(set); k++) set = (set + 1) % CFG.sets;
    if (!small_room(set)) return;
  end
  reference = small_free_reference(set);
  if (reference == 0) return;
  void'(small_push(add_msg(instrument, side, reference, small_price(instrument, side, mix.band),
                             small_quantity())));
endfunction

// Execute or cancel: to exactly zero, part, or more than remains, and re-add the reference now
// and then in the very next slot
function automatic void small_reduce(small_mix_t mix);
  logic [63:0] reference;
  order_t      order;
  quantity_t   quantity;
  int unsigned roll;
  reference = small_live_reference();
  if (reference == 0) return;
  order = planner.orders[reference];
  roll = $urandom_range(9);
  if (roll < 4 || order.remaining == 1) quantity = order.remaining;
  else if (roll < 9 || mix.exact) quantity = quantity_t'(1 + $urandom_range(order.remaining - 2));
  else quantity = order.remaining + quantity_t'(1 + $urandom_range(3));
  void'(small_push(($urandom_range(1) == 1) ? cancel_msg(order.instrument, reference, quantity) :
                                                  execute_msg(order.instrument, reference, quantity)));
  if (quantity >= order.remaining && $urandom_range(999) < mix.readd_permille) begin
    void'(small_push(add_msg(order.instrument, order.side, reference, order.price,
                               small_quantity())));
  end
endfunction

function automatic void small_delete(small_mix_t mix);
  logic [63:0] reference;
  order_t      order;
  int unsigned instrument;
  reference = small_live_reference();
  if (reference == 0) return;
  order = planner.orders[reference];

  // Name another instrument now and then, which counts a mismatch and acts on the stored one
  instrument = order.instrument;
  if (!mix.exact && $urandom_range(19) == 0) instrument = (instrument + 1) % CFG.instruments;
  void'(small_push(delete_msg(instrument, reference)));
  if ($urandom_range(999) < mix.readd_permille / 2) begin
    void'(small_push(add_msg(order.instrument, order.side, reference, order.price,
                               small_quantity())));
  end
endfunction

// Replace into the same reference, the same set, a live reference or any set
function automatic void small_replace(small_mix_t mix);
  logic [63:0] reference;
  logic [63:0] new_reference;
  order_t      order;
  price_t      price;
  int unsigned roll;
  reference = small_live_reference();
  if (reference == 0) return;
  order = planner.orders[reference];
  roll = $urandom_range(999);
  if (roll < 150) begin
    new_reference = reference;
  end else if (roll < 150 + mix.same_set_permille || mix.exact) begin
    new_reference = small_free_reference(order.set);
    if (new_reference == 0) new_reference = reference;
  end else if (roll < 900 || mix.duplicate_permille == 0) begin
    new_reference = small_any_reference();
  end else begin
    new_reference = small_live_reference();
  end

  // Move the price by a few ticks either way, or keep it
  price = price_t'(int'(order.price) + int'($urandom_range(4)) - 2);
  void'(small_push(replace_msg(order.instrument, reference, new_reference, price,
                                 small_quantity())));
endfunction

// Clear by message, then now and then add a retired reference in the very next slot, on the
// same or another instrument
function automatic void small_clear(small_mix_t mix, int unsigned instrument);
  logic [63:0] retired[$];
  logic [63:0] reference;
  int unsigned target;
  foreach (planner.orders[r]) if (planner.orders[r].instrument == instrument) retired.push_back(r);
  void'(small_push(clear_msg(instrument)));
  if (retired.size() > 0 && $urandom_range(999) < mix.readd_permille) begin
    reference = retired[$urandom_range(retired.size() - 1)];
    target = ($urandom_range(1) == 1) ? instrument : $urandom_range(CFG.instruments - 1);
    void'(small_push(add_msg(target, SIDE_ASK, reference, small_price(target, SIDE_ASK, mix.band),
                               small_quantity())));
  end
endfunction

function automatic void small_message(small_mix_t mix);
  int unsigned total;
  int unsigned roll;
  int unsigned instrument;
  if ($urandom_range(999) < mix.range_permille) begin
    small_out_of_range();
    return;
  end
  total = mix.add_weight + mix.reduce_weight + mix.delete_weight + mix.replace_weight +
          mix.clear_weight;
  roll = $urandom_range(total - 1);
  instrument = small_instrument(mix);
  if (roll < mix.add_weight) begin
    small_add(mix, instrument);
    return;
  end
  roll -= mix.add_weight;
  if (roll < mix.reduce_weight) begin
    small_reduce(mix);
    return;
  end
  roll -= mix.reduce_weight;
  if (roll < mix.delete_weight) begin
    small_delete(mix);
    return;
  end
  roll -= mix.delete_weight;
  if (roll < mix.replace_weight) begin
    small_replace(mix);
    return;
  end
  small_clear(mix, instrument);
endfunction

// Queue messages while keeping the feed a short way ahead
task automatic small_run(input small_mix_t mix, input int unsigned count, input string what);
  for (int unsigned n = 0; n < count; n++) begin
    small_message(mix);
    while (u_feed.pending() > 48) step(4);
  end
  note($sformatf("%s: %0d messages queued, %0d records checked, %0d live", what, count,
                 records_checked, planner.counters[COUNT_LIVE]));
endtask

// Settle, then compare the counters, ERROR and every instrument's status with the model
task automatic small_check(input string what);
  settle();
  check_registers(what);
  for (int unsigned i = 0; i < CFG.instruments; i++) query(i, $sformatf("%s, instrument %0d", what, i));
  note($sformatf("%s: registers and queries agree, %0d live orders, %0d records checked", what,
                 model.counters[COUNT_LIVE], records_checked));
endtask

// Write a command with an instrument out of range and expect SLVERR
task automatic small_refused_command();
  logic [ 1:0] resp;
  logic [11:0] address;
  logic [31:0] instrument;
  address = ($urandom_range(1) == 1) ? ADDR_CLEAR : ADDR_QUERY;
  instrument = 32'(CFG.instruments + $urandom_range(1023 - CFG.instruments));
  u_axi.write(address, instrument, resp);
  note($sformatf("%s of instrument %0d answered %0d", address == ADDR_CLEAR ? "CLEAR" : "QUERY",
                 instrument, resp));
  if (resp != RESP_SLVERR) begin
    fail($sformatf("%s of instrument %0d answered %0d", address == ADDR_CLEAR ? "CLEAR" : "QUERY",
                   instrument, resp));
  end
endtask

// One action on the registers while the feed runs
task automatic small_register_action(input small_mix_t mix, input string what);
  int unsigned instrument;
  instrument = $urandom_range(CFG.instruments - 1);
  case ($urandom_range(5))
    0: query(instrument, what);
    1: small_refused_command();
    2: begin
      // Bits above 9:0 are ignored, so this clears an instrument in range
      void'(u_axi.write_start(ADDR_CLEAR, 32'(instrument) | (32'($urandom_range(63)) << 10)));
      planner.clear(instrument);
      planner.published.delete();
    end
    3: begin
      u_sink.stall(20 + $urandom_range(200));
      void'(u_axi.write_start(ADDR_CONTROL, 32'h1));
      planner.clear_all();
      planner.published.delete();
    end
    default: u_sink.set_random(100 + $urandom_range(900));
  endcase
endtask

// Table full and stash churn: duplicates, clears of instruments with orders in the stash and in
// shared sets, clear-all with the sink stalled, queries and refused commands in the traffic
task automatic test_book_small_churn();
  small_mix_t mix;
  if (!small_config()) return;
  watchdog(20_000_000);
  traffic_start();
  u_axi.timeout = 100_000;
  for (int round = 0; round < 480; round++) begin
    mix = small_default();
    mix.clear_weight = 2 + $urandom_range(8);
    mix.add_weight = 30 + $urandom_range(40);
    if (round % 4 == 1) mix.hot_permille = 600;
    small_hot = $urandom_range(CFG.instruments - 1);
    if ($urandom_range(2) == 0) u_sink.set_random(100 + $urandom_range(900));
    else u_sink.set_ready();
    u_feed.idle_permille = ($urandom_range(2) == 0) ? $urandom_range(700) : 0;
    for (int part = 0; part < 4; part++) begin
      small_run(mix, 80 + $urandom_range(120), $sformatf("churn round %0d part %0d", round, part));
      small_register_action(mix, $sformatf("churn round %0d", round));
    end
    if (round % 32 == 31) small_check($sformatf("churn round %0d", round));
  end
  note($sformatf("%0d table-full drops, %0d duplicates, %0d unknown references, peak of %0d live",
                 model.counters[COUNT_TABLE_FULL], model.counters[COUNT_DUPLICATE],
                 model.counters[COUNT_UNKNOWN], model.counters[COUNT_LIVE_PEAK]));
  small_check("churn end");
endtask

// Epochs: one instrument cleared again and again while the others add and remove orders in
// the same sets, so that stale ways are freed by their writes or taken by adds
task automatic test_book_small_epochs();
  small_mix_t  mix;
  int unsigned victim;
  if (!small_config()) return;
  watchdog(20_000_000);
  traffic_start();
  mix = small_default();
  mix.duplicate_permille = 0;
  mix.range_permille = 0;
  mix.clear_weight = 0;
  for (int round = 0; round < 720; round++) begin
    victim = $urandom_range(CFG.instruments - 1);
    if (round % 3 == 0) u_sink.set_random(200 + $urandom_range(800));
    else u_sink.set_ready();
    for (int n = 0; n < 120; n++) begin
      if ($urandom_range(3) == 0) begin
        // Refill the victim before clearing it again
        small_add(mix, victim);
        if ($urandom_range(2) == 0) small_clear(mix, victim);
      end else begin
        case ($urandom_range(3))
          0, 1: small_add(mix, (victim + 1 + $urandom_range(CFG.instruments - 2)) % CFG.instruments);
          2: small_delete(mix);
          default: small_reduce(mix);
        endcase
      end
      while (u_feed.pending() > 48) step(4);
    end

    // A clear command now and then instead of a message
    if ($urandom_range(3) == 0) begin
      void'(u_axi.write_start(ADDR_CLEAR, 32'(victim)));
      planner.clear(victim);
      planner.published.delete();
    end
    if (round % 40 == 39) small_check($sformatf("epochs round %0d", round));
  end
  small_check("epochs end");
endtask

// Replaces of every kind: same reference, same set, into a live reference, out of the stash
task automatic test_book_small_replace();
  small_mix_t mix;
  if (!small_config()) return;
  watchdog(20_000_000);
  traffic_start();
  for (int round = 0; round < 360; round++) begin
    mix = small_default();
    mix.replace_weight = 60;
    mix.add_weight = 30;
    mix.clear_weight = 2;
    mix.exact = (round % 2 == 0);
    mix.duplicate_permille = mix.exact ? 0 : 50;
    mix.same_set_permille = 300 + $urandom_range(600);
    if (round % 3 == 2) u_sink.set_random(100 + $urandom_range(900));
    else u_sink.set_ready();

    // Clear everything between rounds so that exact rounds start exact
    if (mix.exact) begin
      drain();
      clear_all();
      planner.clear_all();
      planner.published.delete();
    end
    small_run(mix, 300, $sformatf("replace round %0d%s", round, mix.exact ? ", exact" : ""));
    if (round % 30 == 29) small_check($sformatf("replace round %0d", round));
  end
  note($sformatf("%0d replaces, %0d duplicates, %0d table-full drops", model.counters[COUNT_REPLACE],
                 model.counters[COUNT_DUPLICATE], model.counters[COUNT_TABLE_FULL]));
  small_check("replace end");
endtask

// Ranked levels: a hot instrument whose sides hold four ranked levels and an unranked rest,
// pushing, draining, degrading and recovering on both sides, with the table kept exact
task automatic test_book_small_levels();
  small_mix_t  mix;
  int unsigned degraded_records = 0;
  int unsigned full_records = 0;
  if (!small_config()) return;
  watchdog(20_000_000);
  traffic_start();
  for (int round = 0; round < 360; round++) begin
    mix = small_default();
    mix.exact = 1'b1;
    mix.duplicate_permille = 0;
    mix.range_permille = 0;
    mix.hot_permille = 900;
    mix.clear_weight = 0;
    mix.band = 3 + $urandom_range(6);
    mix.readd_permille = 300;
    small_hot = round % CFG.instruments;
    if (round % 2 == 1) u_sink.set_random(100 + $urandom_range(900));
    else u_sink.set_ready();
    drain();
    clear_all();
    planner.clear_all();
    planner.published.delete();
    u_feed.idle_permille = ($urandom_range(3) == 0) ? $urandom_range(500) : 0;
    small_large_permille = ($urandom_range(3) == 0) ? 100 : 0;
    small_run(mix, 400, $sformatf("levels round %0d, band %0d", round, mix.band));
    if (round % 32 == 31) small_check($sformatf("levels round %0d", round));
  end

  // The mix must have reached full sides and degraded views
  foreach (predicted_log[n]) begin
    if (predicted_log[n].bid[2].quantity != 0 && predicted_log[n].ask[2].quantity != 0) full_records++;
    if (predicted_log[n].bid[0].quantity == 0 && predicted_log[n].ask[0].quantity == 0) degraded_records++;
  end
  small_large_permille = 0;
  note($sformatf("%0d unranked pushes, %0d level shorts, %0d records with three levels a side, %0d empty",
                 model.counters[COUNT_UNRANKED_PUSH], model.counters[COUNT_LEVEL_SHORT], full_records,
                 degraded_records));
  if (model.counters[COUNT_UNRANKED_PUSH] == 0) fail("no increase went to the unranked quantity");
  small_check("levels end");
endtask

// Resets at random points of small traffic, some with a command running
task automatic test_book_small_reset();
  small_mix_t mix;
  if (!small_config()) return;
  watchdog(20_000_000);
  traffic_start();
  for (int round = 0; round < 192; round++) begin
    mix = small_default();
    if ($urandom_range(1) == 1) u_sink.set_random(100 + $urandom_range(900));
    small_run(mix, 50 + $urandom_range(400), $sformatf("reset round %0d", round));
    if ($urandom_range(1) == 1) small_register_action(mix, $sformatf("reset round %0d", round));
    step($urandom_range(2 * u_feed.pending() + 20));

    // Cut the traffic with a reset
    note($sformatf("reset round %0d: reset with %0d messages queued, %0d records due", round,
                   u_feed.pending(), expected.size()));
    u_feed.queue.delete();
    @(negedge clk);
    rst_ni = 1'b0;
    step(1 + $urandom_range(8));

    // Give up the responses that the reset took away, after a step so that an access taken in
    // the cycle of the reset is waiting by then. A write still offered is taken after the release.
    u_axi.abandon();
    while (u_axi.write_waiting || u_axi.read_waiting) step();
    u_feed.flush();
    traffic_start();
    rst_ni = 1'b1;
    wait_ready();
    while (!u_axi.idle()) step();
    u_sink.set_ready();
    if (round % 16 == 15) small_check($sformatf("reset round %0d", round));
  end
  small_run(small_default(), 300, "after the last reset");
  small_check("reset end");
endtask

// Directed cases where operations meet on one set, way or stash entry

// Queue a message and check the planner's outcome, which tells that the case is what it claims
function automatic void small_step(msg_t msg, outcome_e outcome, string what);
  void'(small_push(msg));
  if (planner.outcome != outcome) begin
    fail($sformatf("%s: planned outcome %s, wanted %s", what, planner.outcome.name(), outcome.name()));
  end
endfunction

// Check where the planner holds an order, way w or stash entry e (the other -1)
function automatic void small_where(logic [63:0] reference, int way, int entry, string what);
  if (!planner.is_live(reference)) begin
    fail($sformatf("%s: reference %0h not live", what, reference));
  end else if (planner.orders[reference].way != way || planner.orders[reference].stash_entry != entry) begin
    fail($sformatf("%s: held in way %0d, stash entry %0d, wanted %0d and %0d", what,
                   planner.orders[reference].way, planner.orders[reference].stash_entry, way, entry));
  end
endfunction

// Fill the table with bids of one instrument until an add is refused, which shows every free
// way and stash entry through TABLE_FULL, and clear the instrument again
task automatic small_probe(input int unsigned instrument, input string what);
  int unsigned index = 0;
  drain();
  for (int unsigned set = 0; set < CFG.sets; set++) begin
    for (int unsigned k = 0; k < CFG.ways + 1; k++) begin
      logic [63:0] reference;
      reference = small_reference(set, SMALL_POOL + index);
      index++;
      void'(small_push(add_msg(instrument, SIDE_BID, reference, price_t'(500 + index), 32'd1)));
    end
  end
  void'(small_push(clear_msg(instrument)));
  small_check(what);
endtask

task automatic test_book_small_directed();
  logic [63:0] r[4][SMALL_POOL];
  if (!small_config()) return;
  watchdog(1_000_000);
  traffic_start();
  for (int unsigned set = 0; set < CFG.sets; set++) begin
    for (int unsigned k = 0; k < SMALL_POOL; k++) r[set][k] = small_reference(set, k);
  end

  // Take a stale way in the slot after the clear, before any write to the set frees it
  small_step(add_msg(0, SIDE_BID, r[0][0], 100, 10), OUTCOME_STORED, "stale: first");
  small_step(add_msg(1, SIDE_BID, r[0][1], 200, 10), OUTCOME_STORED, "stale: second");
  small_step(clear_msg(0), OUTCOME_CLEARED, "stale: clear");
  small_step(add_msg(2, SIDE_ASK, r[0][2], 310, 4), OUTCOME_STORED, "stale: add after clear");
  small_where(r[0][2], 0, -1, "stale: add after clear");
  small_step(add_msg(2, SIDE_ASK, r[0][3], 311, 4), OUTCOME_STORED, "stale: stash 0");
  small_where(r[0][3], -1, 0, "stale: stash 0");
  small_step(add_msg(2, SIDE_ASK, r[0][4], 312, 4), OUTCOME_STORED, "stale: stash 1");
  small_step(add_msg(3, SIDE_BID, r[1][0], 400, 4), OUTCOME_STORED, "stale: other set");
  small_step(add_msg(3, SIDE_BID, r[0][5], 401, 4), OUTCOME_TABLE_FULL, "stale: full");
  small_check("stale way taken after a clear");

  // Re-add references of a cleared instrument in the next slots, one of them from the stash
  clear_all();
  planner.clear_all();
  planner.published.delete();
  small_step(add_msg(1, SIDE_ASK, r[2][0], 200, 5), OUTCOME_STORED, "re-add: way 0");
  small_step(add_msg(1, SIDE_ASK, r[2][1], 201, 6), OUTCOME_STORED, "re-add: way 1");
  small_step(add_msg(1, SIDE_ASK, r[2][2], 202, 7), OUTCOME_STORED, "re-add: stash");
  small_step(add_msg(0, SIDE_BID, r[2][3], 90, 7), OUTCOME_STORED, "re-add: other instrument in stash");
  small_step(clear_msg(1), OUTCOME_CLEARED, "re-add: clear");
  small_step(add_msg(1, SIDE_ASK, r[2][2], 205, 3), OUTCOME_STORED, "re-add: stash reference");
  small_where(r[2][2], 0, -1, "re-add: stash reference");
  small_step(add_msg(2, SIDE_BID, r[2][0], 250, 3), OUTCOME_STORED, "re-add: on another instrument");
  small_where(r[2][0], 1, -1, "re-add: on another instrument");
  small_step(add_msg(1, SIDE_ASK, r[2][1], 206, 2), OUTCOME_STORED, "re-add: into the freed stash entry");
  small_where(r[2][1], -1, 0, "re-add: into the freed stash entry");
  small_step(add_msg(1, SIDE_ASK, r[2][4], 207, 2), OUTCOME_TABLE_FULL, "re-add: full");
  small_check("references re-added after a clear");
  small_probe(3, "probe after the re-adds");

  // Lookups find a stash entry while the set has a free way
  clear_all();
  planner.clear_all();
  planner.published.delete();
  small_step(add_msg(0, SIDE_BID, r[3][0], 100, 5), OUTCOME_STORED, "stash: way 0");
  small_step(add_msg(0, SIDE_BID, r[3][1], 99, 5), OUTCOME_STORED, "stash: way 1");
  small_step(add_msg(0, SIDE_BID, r[3][2], 98, 5), OUTCOME_STORED, "stash: entry 0");
  small_step(add_msg(1, SIDE_ASK, r[3][3], 150, 9), OUTCOME_STORED, "stash: entry 1");
  small_step(delete_msg(0, r[3][0]), OUTCOME_REMOVED, "stash: way 0 freed");
  small_step(execute_msg(1, r[3][3], 4), OUTCOME_REDUCED, "stash: reduce in the stash");
  small_step(add_msg(1, SIDE_ASK, r[3][3], 151, 1), OUTCOME_DUPLICATE, "stash: duplicate of a stash entry");
  small_step(cancel_msg(1, r[3][3], 5), OUTCOME_REMOVED, "stash: reduce to zero in the stash");
  small_step(add_msg(1, SIDE_ASK, r[3][3], 152, 2), OUTCOME_STORED, "stash: re-add after zero");
  small_where(r[3][3], 0, -1, "stash: re-add after zero");
  small_step(delete_msg(0, r[3][2]), OUTCOME_REMOVED, "stash: delete from the stash");
  small_step(add_msg(2, SIDE_BID, r[3][2], 300, 2), OUTCOME_STORED, "stash: re-add after delete");
  small_where(r[3][2], -1, 0, "stash: re-add after delete");
  small_step(add_msg(2, SIDE_BID, r[3][4], 301, 2), OUTCOME_STORED, "stash: entry 1 again");
  small_step(add_msg(2, SIDE_BID, r[3][5], 302, 2), OUTCOME_TABLE_FULL, "stash: full");
  small_check("stash lookups with a free way");
  small_probe(3, "probe after the stash cases");

  // Reduce to exactly zero, over-reduce, delete and replace, each re-added in the next slot
  clear_all();
  planner.clear_all();
  planner.published.delete();
  small_step(add_msg(2, SIDE_BID, r[1][1], 150, 7), OUTCOME_STORED, "zero: add");
  small_step(execute_msg(2, r[1][1], 7), OUTCOME_REMOVED, "zero: execute to zero");
  small_step(add_msg(2, SIDE_BID, r[1][1], 151, 3), OUTCOME_STORED, "zero: re-add");
  small_step(cancel_msg(2, r[1][1], 3), OUTCOME_REMOVED, "zero: cancel to zero");
  small_step(add_msg(2, SIDE_ASK, r[1][1], 160, 4), OUTCOME_STORED, "zero: re-add on the ask");
  small_step(delete_msg(2, r[1][1]), OUTCOME_REMOVED, "zero: delete");
  small_step(add_msg(3, SIDE_ASK, r[1][1], 460, 4), OUTCOME_STORED, "zero: re-add on another instrument");
  small_step(replace_msg(3, r[1][1], r[1][2], 461, 5), OUTCOME_REPLACED, "zero: replace away");
  small_step(add_msg(3, SIDE_ASK, r[1][1], 462, 6), OUTCOME_STORED, "zero: re-add after replace");
  small_step(execute_msg(3, r[1][1], 9), OUTCOME_OVER_REDUCE, "zero: over-reduce");
  small_step(add_msg(3, SIDE_ASK, r[1][1], 463, 6), OUTCOME_STORED, "zero: re-add after over-reduce");
  small_check("re-adds after removal");

  // Consecutive slots on one set from different instruments with clears between
  clear_all();
  planner.clear_all();
  planner.published.delete();
  small_step(add_msg(0, SIDE_BID, r[2][0], 100, 1), OUTCOME_STORED, "meet: instrument 0");
  small_step(clear_msg(3), OUTCOME_CLEARED, "meet: clear of another instrument");
  small_step(add_msg(3, SIDE_ASK, r[2][1], 420, 2), OUTCOME_STORED, "meet: instrument 3");
  small_step(clear_msg(0), OUTCOME_CLEARED, "meet: clear of instrument 0");
  small_step(add_msg(1, SIDE_BID, r[2][2], 180, 3), OUTCOME_STORED, "meet: stale way 0");
  small_where(r[2][2], 0, -1, "meet: stale way 0");
  small_step(clear_msg(1), OUTCOME_CLEARED, "meet: clear at once");
  small_step(clear_msg(1), OUTCOME_CLEARED, "meet: clear twice");
  small_step(delete_msg(1, r[2][2]), OUTCOME_UNKNOWN, "meet: delete after the clear");
  small_step(replace_msg(1, r[2][2], r[2][3], 181, 1), OUTCOME_UNKNOWN, "meet: replace after the clear");
  small_step(add_msg(1, SIDE_BID, r[2][3], 182, 3), OUTCOME_STORED, "meet: add after the clear");
  small_step(add_msg(2, SIDE_BID, r[2][4], 280, 3), OUTCOME_STORED, "meet: stash after the clear");
  small_step(delete_msg(3, r[2][1]), OUTCOME_REMOVED, "meet: free way 1");
  small_step(add_msg(0, SIDE_ASK, r[2][5], 120, 3), OUTCOME_STORED, "meet: way 1 again");
  small_where(r[2][5], 1, -1, "meet: way 1 again");
  small_check("one set from several instruments");
  small_probe(3, "probe after the meetings");

  // Replaces within one set: same reference, into the freed way, from the stash, onto a live one
  clear_all();
  planner.clear_all();
  planner.published.delete();
  small_step(add_msg(0, SIDE_ASK, r[0][0], 300, 4), OUTCOME_STORED, "replace: way 0");
  small_step(add_msg(0, SIDE_ASK, r[0][1], 301, 4), OUTCOME_STORED, "replace: way 1");
  small_step(add_msg(0, SIDE_ASK, r[0][2], 302, 4), OUTCOME_STORED, "replace: entry 0");
  small_step(add_msg(0, SIDE_ASK, r[0][3], 303, 4), OUTCOME_STORED, "replace: entry 1");
  small_step(replace_msg(0, r[0][0], r[0][4], 299, 6), OUTCOME_REPLACED, "replace: into the freed way");
  small_where(r[0][4], 0, -1, "replace: into the freed way");
  small_step(replace_msg(0, r[0][2], r[0][2], 298, 2), OUTCOME_REPLACED, "replace: same reference in the stash");
  small_where(r[0][2], -1, 0, "replace: same reference in the stash");
  small_step(replace_msg(0, r[0][1], r[0][1], 301, 9), OUTCOME_REPLACED, "replace: same reference and price");
  small_step(replace_msg(0, r[0][3], r[0][5], 304, 1), OUTCOME_REPLACED, "replace: out of the stash");
  small_where(r[0][5], -1, 1, "replace: out of the stash");
  small_step(replace_msg(2, r[0][1], r[0][4], 305, 1), OUTCOME_DUPLICATE, "replace: onto a live reference");
  small_step(add_msg(1, SIDE_BID, r[0][1], 100, 1), OUTCOME_STORED, "replace: old reference re-added");
  small_step(replace_msg(1, r[0][1], r[1][0], 101, 2), OUTCOME_REPLACED, "replace: to another set");
  small_step(replace_msg(3, r[0][2], r[0][0], 297, 2), OUTCOME_REPLACED, "replace: mismatched instrument");
  small_check("replaces within one set");
  small_probe(3, "probe after the replaces");

  // A replace that finds no room removes the old order all the same
  clear_all();
  planner.clear_all();
  planner.published.delete();
  small_step(add_msg(1, SIDE_BID, r[1][0], 100, 1), OUTCOME_STORED, "no room: way 0");
  small_step(add_msg(1, SIDE_BID, r[1][1], 101, 1), OUTCOME_STORED, "no room: way 1");
  small_step(add_msg(1, SIDE_BID, r[1][2], 102, 1), OUTCOME_STORED, "no room: entry 0");
  small_step(add_msg(1, SIDE_BID, r[1][3], 103, 1), OUTCOME_STORED, "no room: entry 1");
  small_step(add_msg(2, SIDE_BID, r[3][0], 200, 1), OUTCOME_STORED, "no room: old order");
  small_step(replace_msg(2, r[3][0], r[1][4], 201, 5), OUTCOME_TABLE_FULL, "no room: replace");
  small_step(add_msg(2, SIDE_BID, r[3][0], 202, 1), OUTCOME_STORED, "no room: old reference free");
  small_check("replace without room");

  // Ranked levels at a depth of four on both sides, pushed, degraded and recovered
  clear_all();
  planner.clear_all();
  planner.published.delete();
  for (int i = 0; i < 4; i++) begin
    small_step(add_msg(0, SIDE_BID, r[i][0], price_t'(100 - i), 10), OUTCOME_STORED, "levels: bids");
    small_step(add_msg(0, SIDE_ASK, r[i][1], price_t'(110 + i), 10), OUTCOME_STORED, "levels: asks");
  end
  small_step(add_msg(0, SIDE_BID, r[0][2], 96, 3), OUTCOME_STORED, "levels: bid behind the worst");
  small_step(add_msg(0, SIDE_ASK, r[1][2], 109, 3), OUTCOME_STORED, "levels: ask better than the best");
  small_step(delete_msg(0, r[0][0]), OUTCOME_REMOVED, "levels: best bid gone");
  small_step(delete_msg(0, r[1][0]), OUTCOME_REMOVED, "levels: second bid gone, degraded");
  small_step(add_msg(0, SIDE_BID, r[1][0], 105, 2), OUTCOME_STORED, "levels: new best bid, recovered");
  small_step(delete_msg(0, r[0][2]), OUTCOME_REMOVED, "levels: unranked bid drained");
  small_step(delete_msg(0, r[1][2]), OUTCOME_REMOVED, "levels: best ask gone");
  small_step(delete_msg(0, r[0][1]), OUTCOME_REMOVED, "levels: ask gone");
  small_step(delete_msg(0, r[1][1]), OUTCOME_REMOVED, "levels: ask gone, degraded");
  small_step(delete_msg(0, r[2][1]), OUTCOME_REMOVED, "levels: last ranked ask gone");
  small_step(delete_msg(0, r[3][1]), OUTCOME_REMOVED, "levels: unranked ask drained");
  small_check("levels at depth four");

  // Stash entries taken and freed in consecutive slots from different sets
  clear_all();
  planner.clear_all();
  planner.published.delete();
  small_step(add_msg(0, SIDE_BID, r[0][0], 100, 1), OUTCOME_STORED, "stash slots: set 0 way 0");
  small_step(add_msg(1, SIDE_BID, r[0][1], 200, 1), OUTCOME_STORED, "stash slots: set 0 way 1");
  small_step(add_msg(2, SIDE_BID, r[1][0], 300, 1), OUTCOME_STORED, "stash slots: set 1 way 0");
  small_step(add_msg(1, SIDE_BID, r[1][1], 201, 1), OUTCOME_STORED, "stash slots: set 1 way 1");
  small_step(add_msg(0, SIDE_ASK, r[0][2], 110, 1), OUTCOME_STORED, "stash slots: set 0 to entry 0");
  small_step(add_msg(3, SIDE_ASK, r[1][2], 410, 1), OUTCOME_STORED, "stash slots: set 1 to entry 1");
  small_where(r[1][2], -1, 1, "stash slots: set 1 to entry 1");
  small_step(delete_msg(0, r[0][2]), OUTCOME_REMOVED, "stash slots: entry 0 freed");
  small_step(add_msg(2, SIDE_ASK, r[1][3], 310, 1), OUTCOME_STORED, "stash slots: set 1 to entry 0");
  small_where(r[1][3], -1, 0, "stash slots: set 1 to entry 0");
  small_step(clear_msg(3), OUTCOME_CLEARED, "stash slots: entry 1 retired");
  small_step(add_msg(2, SIDE_ASK, r[0][3], 311, 1), OUTCOME_STORED, "stash slots: set 0 to entry 1");
  small_where(r[0][3], -1, 1, "stash slots: set 0 to entry 1");
  small_step(add_msg(2, SIDE_ASK, r[0][4], 312, 1), OUTCOME_TABLE_FULL, "stash slots: full");
  small_step(delete_msg(2, r[1][0]), OUTCOME_REMOVED, "stash slots: set 1 way 0 freed");
  small_step(replace_msg(2, r[1][3], r[1][3], 313, 2), OUTCOME_REPLACED, "stash slots: replace into the free way");
  small_where(r[1][3], 0, -1, "stash slots: replace into the free way");
  small_step(add_msg(1, SIDE_ASK, r[2][0], 210, 1), OUTCOME_STORED, "stash slots: set 2");
  small_step(add_msg(1, SIDE_ASK, r[3][0], 211, 1), OUTCOME_STORED, "stash slots: set 3");
  small_step(add_msg(1, SIDE_ASK, r[0][4], 212, 1), OUTCOME_STORED, "stash slots: entry 0 again");
  small_where(r[0][4], -1, 0, "stash slots: entry 0 again");
  small_check("stash entries in consecutive slots");
  small_probe(3, "probe after the stash slots");

  // A lookup judges a way by the epoch of the order's own instrument, not the message's
  clear_all();
  planner.clear_all();
  planner.published.delete();
  small_step(add_msg(0, SIDE_BID, r[2][0], 100, 4), OUTCOME_STORED, "epoch: order of instrument 0");
  small_step(clear_msg(0), OUTCOME_CLEARED, "epoch: clear of instrument 0");
  small_step(delete_msg(1, r[2][0]), OUTCOME_UNKNOWN, "epoch: delete naming instrument 1");
  small_step(add_msg(1, SIDE_ASK, r[2][1], 220, 4), OUTCOME_STORED, "epoch: order of instrument 1");
  small_step(clear_msg(2), OUTCOME_CLEARED, "epoch: clear of instrument 2");
  small_step(execute_msg(2, r[2][1], 1), OUTCOME_REDUCED, "epoch: execute naming instrument 2");
  small_step(replace_msg(3, r[2][1], r[2][2], 221, 2), OUTCOME_REPLACED, "epoch: replace naming instrument 3");
  small_step(clear_msg(3), OUTCOME_CLEARED, "epoch: clear of instrument 3");
  small_step(add_msg(3, SIDE_BID, r[2][2], 320, 1), OUTCOME_DUPLICATE, "epoch: add of instrument 1's order");
  small_step(add_msg(1, SIDE_ASK, r[2][3], 222, 4), OUTCOME_STORED, "epoch: way 1");
  small_step(clear_msg(0), OUTCOME_CLEARED, "epoch: clear of instrument 0 again");
  small_step(add_msg(1, SIDE_ASK, r[2][3], 223, 1), OUTCOME_DUPLICATE, "epoch: duplicate after another clear");
  small_check("epochs of the stored instrument");

  // Replaces and duplicates from the stash while a way is stale
  clear_all();
  planner.clear_all();
  planner.published.delete();
  small_step(add_msg(0, SIDE_BID, r[3][0], 100, 4), OUTCOME_STORED, "stale stash: way 0");
  small_step(add_msg(1, SIDE_BID, r[3][1], 200, 4), OUTCOME_STORED, "stale stash: way 1");
  small_step(add_msg(1, SIDE_BID, r[3][2], 201, 4), OUTCOME_STORED, "stale stash: entry 0");
  small_step(clear_msg(0), OUTCOME_CLEARED, "stale stash: way 0 stale");
  small_step(add_msg(1, SIDE_BID, r[3][2], 202, 1), OUTCOME_DUPLICATE, "stale stash: duplicate");
  small_step(clear_msg(1), OUTCOME_CLEARED, "stale stash: clear of the duplicate");
  small_step(add_msg(2, SIDE_BID, r[3][0], 300, 4), OUTCOME_STORED, "stale stash: way 0 again");
  small_step(add_msg(2, SIDE_BID, r[3][1], 299, 4), OUTCOME_STORED, "stale stash: way 1 again");
  small_step(add_msg(2, SIDE_BID, r[3][2], 298, 4), OUTCOME_STORED, "stale stash: entry 0 again");
  small_step(delete_msg(2, r[3][0]), OUTCOME_REMOVED, "stale stash: way 0 freed");
  small_step(replace_msg(2, r[3][2], r[3][3], 297, 4), OUTCOME_REPLACED, "stale stash: replace into way 0");
  small_where(r[3][3], 0, -1, "stale stash: replace into way 0");
  small_step(add_msg(2, SIDE_BID, r[3][4], 296, 4), OUTCOME_STORED, "stale stash: entry 0 freed");
  small_where(r[3][4], -1, 0, "stale stash: entry 0 freed");
  small_check("stash and stale ways");
  small_probe(3, "probe after the stale stash");

  // The add half of a replace takes the stash entry that its delete half freed, in another set
  clear_all();
  planner.clear_all();
  planner.published.delete();
  small_step(add_msg(0, SIDE_BID, r[0][0], 100, 2), OUTCOME_STORED, "handover: set 0 way 0");
  small_step(add_msg(0, SIDE_BID, r[0][1], 99, 2), OUTCOME_STORED, "handover: set 0 way 1");
  small_step(add_msg(1, SIDE_ASK, r[1][0], 200, 2), OUTCOME_STORED, "handover: set 1 way 0");
  small_step(add_msg(1, SIDE_ASK, r[1][1], 201, 2), OUTCOME_STORED, "handover: set 1 way 1");
  small_step(add_msg(0, SIDE_BID, r[0][2], 98, 2), OUTCOME_STORED, "handover: entry 0");
  small_step(add_msg(0, SIDE_BID, r[0][3], 97, 2), OUTCOME_STORED, "handover: entry 1");
  small_step(replace_msg(0, r[0][3], r[1][2], 96, 3), OUTCOME_REPLACED, "handover: entry 1 to set 1");
  small_where(r[1][2], -1, 1, "handover: entry 1 to set 1");
  small_step(replace_msg(0, r[0][2], r[1][3], 95, 3), OUTCOME_REPLACED, "handover: entry 0 to set 1");
  small_where(r[1][3], -1, 0, "handover: entry 0 to set 1");
  small_step(replace_msg(0, r[0][0], r[1][4], 94, 3), OUTCOME_TABLE_FULL, "handover: way of set 0 to full set 1");
  small_step(replace_msg(1, r[1][3], r[0][0], 202, 3), OUTCOME_REPLACED, "handover: entry 0 back to set 0");
  small_where(r[0][0], 0, -1, "handover: entry 0 back to set 0");
  small_step(add_msg(2, SIDE_BID, r[2][0], 300, 1), OUTCOME_STORED, "handover: set 2");
  small_step(add_msg(2, SIDE_BID, r[1][5], 301, 1), OUTCOME_STORED, "handover: entry 0 free");
  small_where(r[1][5], -1, 0, "handover: entry 0 free");
  small_check("stash handed from a replace's delete half to its add half");
  small_probe(3, "probe after the handover");

  // References 0 and all ones, which an empty way or stash entry must never match
  clear_all();
  planner.clear_all();
  planner.published.delete();
  small_step(delete_msg(0, 64'd0), OUTCOME_UNKNOWN, "reference 0: unknown at first");
  small_step(add_msg(0, SIDE_BID, 64'd0, 100, 1), OUTCOME_STORED, "reference 0: add");
  small_step(add_msg(0, SIDE_BID, '1, 101, 1), OUTCOME_STORED, "all ones: add");
  small_step(add_msg(1, SIDE_BID, r[0][0], 200, 1), OUTCOME_STORED, "reference 0: set 0 to the stash");
  small_step(add_msg(1, SIDE_BID, 64'd0, 201, 1), OUTCOME_DUPLICATE, "reference 0: duplicate");
  small_step(delete_msg(0, 64'd0), OUTCOME_REMOVED, "reference 0: delete");
  small_step(delete_msg(0, 64'd0), OUTCOME_UNKNOWN, "reference 0: unknown again");
  small_step(replace_msg(0, '1, 64'd0, 102, 2), OUTCOME_REPLACED, "reference 0: replaced into");
  small_step(clear_msg(0), OUTCOME_CLEARED, "reference 0: clear");
  small_step(execute_msg(0, 64'd0, 1), OUTCOME_UNKNOWN, "reference 0: unknown after the clear");
  small_step(add_msg(2, SIDE_ASK, 64'd0, 300, 1), OUTCOME_STORED, "reference 0: add after the clear");
  small_check("references 0 and all ones");

  // Extreme prices: a bid bound of 0 and asks at the top of the range
  clear_all();
  planner.clear_all();
  planner.published.delete();
  for (int i = 0; i < 5; i++) begin
    small_step(add_msg(1, SIDE_BID, r[i % 4][i / 4], price_t'(4 - i), 3), OUTCOME_STORED, "extreme: bids");
  end
  small_step(add_msg(1, SIDE_BID, r[1][1], 0, 2), OUTCOME_STORED, "extreme: bid at the bound 0");
  small_step(add_msg(1, SIDE_BID, r[2][1], 5, 2), OUTCOME_STORED, "extreme: bid past the bound");
  small_step(delete_msg(1, r[0][1]), OUTCOME_REMOVED, "extreme: unranked bid reduced");
  small_step(delete_msg(1, r[1][1]), OUTCOME_REMOVED, "extreme: unranked bid reduced again");
  small_step(add_msg(1, SIDE_ASK, r[3][1], 32'hFFFF_FFFF, 32'hFFFF_FFFF), OUTCOME_STORED, "extreme: top ask");
  small_step(add_msg(1, SIDE_ASK, r[0][2], 32'hFFFF_FFFE, 32'hFFFF_FFFF), OUTCOME_STORED, "extreme: next ask");
  small_step(add_msg(1, SIDE_ASK, r[1][2], 32'hFFFF_FFFF, 1), OUTCOME_STORED, "extreme: saturated level");
  small_check("extreme prices");

  // Commands and messages of instruments out of range
  small_step(add_msg(4, SIDE_BID, r[0][0], 100, 1), OUTCOME_DROP_RANGE, "range: add");
  small_step(clear_msg(1023), OUTCOME_DROP_RANGE, "range: clear");
  small_step(delete_msg(7, r[1][0]), OUTCOME_DROP_RANGE, "range: delete of a live order");
  drain();
  for (int i = 0; i < 4; i++) small_refused_command();
  u_axi.write_ok(ADDR_CLEAR, 32'h0000_0402);
  planner.clear(2);
  u_axi.write_ok(ADDR_QUERY, 32'h0000_FC01);
  check_reg(ADDR_QUERY, "query with high bits, QUERY");
  check_reg(ADDR_QUERY_BOOK, "query with high bits, QUERY_BOOK");
  check_reg(ADDR_SIZE, "SIZE");
  small_check("out of range");

  // A replace or clear dropped by the checks takes one slot, so the next message follows in two cycles
  drain();
  u_feed.forget();
  void'(small_push(replace_msg(5, r[1][0], r[1][5], 100, 1)));
  void'(small_push(add_msg(3, SIDE_BID, r[3][5], 77, 1)));
  void'(small_push(replace_msg(1000, r[2][0], r[2][5], 100, 1)));
  void'(small_push(add_msg(3, SIDE_BID, r[0][5], 78, 1)));
  drain();
  for (int i = 1; i < 4; i++) begin
    if (u_feed.handshake_cycles[i] - u_feed.handshake_cycles[i-1] != 2) begin
      fail($sformatf("message %0d behind a dropped replace taken %0d cycles after the one before", i,
                     u_feed.handshake_cycles[i] - u_feed.handshake_cycles[i-1]));
    end
  end
  small_check("dropped replaces");
endtask

// Commands written at every cycle around the end of the short initialization sweep
task automatic test_book_small_sweep();
  logic [ 1:0] resp;
  int          ticket;
  int unsigned instrument;
  logic [11:0] address;
  if (!small_config()) return;
  watchdog(1_000_000);
  traffic_start();
  for (int delay = 0; delay < 12; delay++) begin
    for (int kind = 0; kind < 3; kind++) begin
      // Build a book on one instrument so that a clear publishes
      instrument = $urandom_range(CFG.instruments - 1);
      void'(small_push(add_msg(instrument, SIDE_BID, small_reference(instrument, 0), 100, 3)));
      settle();
      address = (kind == 0) ? ADDR_CLEAR : (kind == 1) ? ADDR_QUERY : ADDR_CONTROL;

      // Reset, and offer the command a number of cycles after the release
      @(negedge clk);
      rst_ni = 1'b0;
      step(3);
      traffic_start();
      rst_ni = 1'b1;
      step(delay);
      ticket = u_axi.write_start(address, (kind == 2) ? 32'h1 : 32'(instrument));
      u_axi.write_wait(ticket, resp);
      wait_ready();
      note($sformatf("sweep: %s written in cycle %0d, message ready rose in %0d, answered %0d",
                     kind == 0 ? "CLEAR" : kind == 1 ? "QUERY" : "clear-all",
                     u_axi.write_cycle_of[ticket], ready_cycle, resp));
      if (u_axi.write_cycle_of[ticket] < ready_cycle && resp != RESP_SLVERR) begin
        fail("command written during the sweep not refused");
      end
      if (u_axi.write_cycle_of[ticket] >= ready_cycle && resp != RESP_OKAY) begin
        fail("command written after the sweep refused");
      end
      check_reg(ADDR_STATUS, "sweep, STATUS");
      check_reg(ADDR_QUERY, "sweep, QUERY");
      check_reg(ADDR_QUERY_BOOK, "sweep, QUERY_BOOK");
      settle();
    end
  end
  small_check("commands around the sweep");
endtask

// A set written once after a clear forgets its stale way and stash entry for good, even after
// the instrument's epoch has wrapped back to the value that the order was stored with
task automatic test_book_small_epoch_wrap();
  logic [63:0] way_order;
  logic [63:0] stash_order;
  logic [63:0] other;
  if (!small_config()) return;
  watchdog(1_000_000);
  traffic_start();
  other = small_reference(0, 0);
  way_order = small_reference(0, 1);
  stash_order = small_reference(0, 2);
  small_step(add_msg(1, SIDE_ASK, other, 150, 9), OUTCOME_STORED, "wrap: other instrument in way 0");
  small_step(add_msg(0, SIDE_BID, way_order, 100, 5), OUTCOME_STORED, "wrap: way 1");
  small_step(add_msg(0, SIDE_BID, stash_order, 99, 5), OUTCOME_STORED, "wrap: stash");
  small_step(clear_msg(0), OUTCOME_CLEARED, "wrap: first clear");
  small_step(execute_msg(1, other, 1), OUTCOME_REDUCED, "wrap: write of the set");
  for (int n = 1; n < 65536; n++) begin
    void'(small_push(clear_msg(0)));
    if (n % 16384 == 0) note($sformatf("wrap: %0d clears queued", n + 1));
    while (u_feed.pending() > 64) step(16);
  end
  small_step(delete_msg(0, way_order), OUTCOME_UNKNOWN, "wrap: order of the way");
  small_step(delete_msg(0, stash_order), OUTCOME_UNKNOWN, "wrap: order of the stash");
  small_step(add_msg(2, SIDE_BID, small_reference(0, 3), 300, 1), OUTCOME_STORED, "wrap: way 1 free");
  small_where(small_reference(0, 3), 1, -1, "wrap: way 1 free");
  small_step(add_msg(2, SIDE_BID, small_reference(0, 4), 301, 1), OUTCOME_STORED, "wrap: stash free");
  small_check("epoch wrapped");
endtask

// Queries right behind an operation on their instrument, at every phase against the slots
task automatic test_book_small_query_behind();
  small_mix_t mix;
  if (!small_config()) return;
  watchdog(1_000_000);
  traffic_start();
  mix = small_default();
  mix.exact = 1'b1;
  mix.duplicate_permille = 0;
  mix.range_permille = 0;
  mix.clear_weight = 8;
  for (int n = 0; n < 400; n++) begin
    small_message(mix);
    step(n % 7);
    query(small_last % CFG.instruments, $sformatf("query behind %0d", n));
  end
  small_check("queries behind operations");
endtask

`BOOK_TEST("book_small_directed", test_book_small_directed)
`BOOK_TEST("book_small_epoch_wrap", test_book_small_epoch_wrap)
`BOOK_TEST("book_small_sweep", test_book_small_sweep)
`BOOK_TEST("book_small_query_behind", test_book_small_query_behind)
`BOOK_TEST("book_small_churn", test_book_small_churn)
`BOOK_TEST("book_small_epochs", test_book_small_epochs)
`BOOK_TEST("book_small_replace", test_book_small_replace)
`BOOK_TEST("book_small_levels", test_book_small_levels)
`BOOK_TEST("book_small_reset", test_book_small_reset)
