// Random traffic tests

// Message mix of one traffic phase, with relative weights
typedef struct {
  int unsigned instruments;
  int unsigned hot_permille;
  int unsigned add_weight;
  int unsigned execute_weight;
  int unsigned cancel_weight;
  int unsigned delete_weight;
  int unsigned replace_weight;
  int unsigned clear_weight;
  int unsigned band;
  int unsigned reuse_permille;
  int unsigned best_permille;
  int unsigned large_permille;
  int unsigned live_cap;
} traffic_t;

localparam int unsigned POOL_OTHER = 0;
localparam int unsigned POOL_HOT = 1;
localparam int unsigned FIFO_RECORDS = 8;

// The planner is a second model that sees every message as it is queued, so that the
// generator knows which references are live. Records are still checked against the
// scoreboard's own model only.
tmq_book_model planner;
logic [63:0]   next_reference = 64'h0000_0001_0000_0000;
logic [63:0]   free_references[$];
logic [63:0]   live_pool[2][$];
int unsigned   hot_instrument = 0;
bit            hot_enabled = 1'b0;
int unsigned   collide_sets = 0;
int unsigned   collide_base = 0;
int unsigned   collide_index[int unsigned];

// Default mix of every kind, uniform over all instruments, with sequential references
function automatic traffic_t traffic_default();
  traffic_t mix;
  mix.instruments = CFG.instruments;
  mix.hot_permille = 0;
  mix.add_weight = 40;
  mix.execute_weight = 10;
  mix.cancel_weight = 10;
  mix.delete_weight = 20;
  mix.replace_weight = 15;
  mix.clear_weight = 1;
  mix.band = 40;
  mix.reuse_permille = 300;
  mix.best_permille = 0;
  mix.large_permille = 0;
  mix.live_cap = 0;
  return mix;
endfunction

// Start the generator on an empty builder
function automatic void traffic_start();
  if (planner == null) planner = new(CFG);
  planner.reset();
  planner.initialized = 1'b1;
  free_references.delete();
  live_pool[POOL_OTHER].delete();
  live_pool[POOL_HOT].delete();
  collide_index.delete();
endfunction

// Queue a message and let the planner take it
function automatic msg_t traffic_push(msg_t msg, int unsigned idle = 0);
  msg = push(msg, idle);
  planner.message(msg);
  planner.published.delete();
  return msg;
endfunction

function automatic int unsigned pool_of(int unsigned instrument);
  return (hot_enabled && instrument == hot_instrument) ? POOL_HOT : POOL_OTHER;
endfunction

// Pick an instrument, the hot one at its share of the traffic
function automatic int unsigned traffic_instrument(traffic_t mix);
  int unsigned instrument;
  if (hot_enabled && $urandom_range(999) < mix.hot_permille) return hot_instrument;
  do begin
    instrument = $urandom_range(mix.instruments - 1);
  end while (hot_enabled && instrument == hot_instrument && mix.instruments > 1);
  return instrument;
endfunction

// Middle of an instrument's price range, far from 0 and from the top
function automatic price_t traffic_mid(int unsigned instrument);
  return price_t'(100_000 + 1_000 * instrument);
endfunction

function automatic price_t traffic_price(int unsigned instrument, side_e side, int unsigned band);
  if (side == SIDE_BID) return traffic_mid(instrument) - price_t'(1 + $urandom_range(band - 1));
  return traffic_mid(instrument) + price_t'(1 + $urandom_range(band - 1));
endfunction

// Mostly small quantities, now and then one near 2^32 so that levels saturate
function automatic quantity_t traffic_quantity(traffic_t mix);
  if (mix.large_permille != 0 && $urandom_range(999) < mix.large_permille) begin
    return 32'hF000_0000 | quantity_t'($urandom_range(32'h0FFF_FFFF));
  end
  if ($urandom_range(9) == 0) return quantity_t'(1 + $urandom_range(9));
  return quantity_t'(1 + $urandom_range(999));
endfunction

// A reference that is not live: a freed one now and then, else the next in sequence or
// the next of a few colliding sets
function automatic logic [63:0] traffic_reference(traffic_t mix, int unsigned set = '1);
  logic [63:0] reference;
  int unsigned index;
  int unsigned chosen;

  // Reuse a freed reference
  if (free_references.size() > 0 && $urandom_range(999) < mix.reuse_permille) begin
    index = $urandom_range(free_references.size() - 1);
    reference = free_references[index];
    free_references[index] = free_references[$];
    void'(free_references.pop_back());
    if (!planner.is_live(reference) &&
        (set == '1 || fold_reference(reference, SET_BITS) == set)) begin
      return reference;
    end
  end

  // Take a fresh reference in one of the colliding sets
  if (collide_sets != 0 || set != '1) begin
    chosen = (set != '1) ? set : (collide_base + $urandom_range(collide_sets - 1)) % CFG.sets;
    if (!collide_index.exists(chosen)) collide_index[chosen] = 0;
    do begin
      reference = reference_in_set(chosen, collide_index[chosen], SET_BITS);
      collide_index[chosen] = (collide_index[chosen] + 1) % (CFG.sets - 1);
    end while (planner.is_live(reference));
    return reference;
  end

  // Take the next reference in sequence, skipping a few now and then
  do begin
    next_reference += ($urandom_range(9) == 0) ? 64'(2 + $urandom_range(6)) : 64'd1;
  end while (planner.is_live(next_reference));
  return next_reference;
endfunction

// Pick a live order of a pool, dropping entries that are no longer live there
function automatic bit traffic_pick(int unsigned pool, output logic [63:0] reference);
  int unsigned index;
  reference = '0;
  while (live_pool[pool].size() > 0) begin
    index = $urandom_range(live_pool[pool].size() - 1);
    reference = live_pool[pool][index];
    if (planner.is_live(reference) && pool_of(planner.orders[reference].instrument) == pool) begin
      return 1'b1;
    end
    live_pool[pool][index] = live_pool[pool][$];
    void'(live_pool[pool].pop_back());
  end
  return 1'b0;
endfunction

// Live orders of a pool, counting only entries that are still live there
function automatic int unsigned traffic_live(int unsigned pool);
  int unsigned live = 0;
  for (int i = 0; i < live_pool[pool].size(); i++) begin
    if (planner.is_live(live_pool[pool][i])) live++;
  end
  return live;
endfunction

// Best live order of one side of the hot instrument
function automatic bit traffic_best(side_e side, output logic [63:0] reference);
  bit     found = 1'b0;
  order_t order;
  price_t best = '0;
  reference = '0;
  for (int i = 0; i < live_pool[POOL_HOT].size(); i++) begin
    if (!planner.is_live(live_pool[POOL_HOT][i])) continue;
    order = planner.orders[live_pool[POOL_HOT][i]];
    if (order.instrument != hot_instrument || order.side != side) continue;
    if (!found || price_better(side == SIDE_ASK, order.price, best)) begin
      found = 1'b1;
      best = order.price;
      reference = live_pool[POOL_HOT][i];
    end
  end
  return found;
endfunction

// Remember a reference that a message takes out of the table
function automatic void traffic_freed(logic [63:0] reference);
  if (free_references.size() < 4096) free_references.push_back(reference);
endfunction

// One add on an instrument; a large quantity goes next to the middle so that two of them
// meet on a published level
function automatic void traffic_add(traffic_t mix, int unsigned instrument);
  side_e       side;
  logic [63:0] reference;
  quantity_t   quantity;
  price_t      price;
  side = side_e'($urandom_range(1));
  reference = traffic_reference(mix);
  quantity = traffic_quantity(mix);
  price = traffic_price(instrument, side, mix.band);
  if (quantity > 32'h8000_0000) price = traffic_price(instrument, side, 2);
  void'(traffic_push(add_msg(instrument, side, reference, price, quantity)));
  live_pool[pool_of(instrument)].push_back(reference);
endfunction

// One execute or cancel, mostly partial, now and then the whole remainder
function automatic void traffic_reduce(traffic_t mix, int unsigned pool, bit cancel);
  logic [63:0] reference;
  order_t      order;
  quantity_t   quantity;
  if (!traffic_pick(pool, reference)) begin
    traffic_add(mix, (pool == POOL_HOT) ? hot_instrument : traffic_instrument(mix));
    return;
  end
  order = planner.orders[reference];
  if (order.remaining <= 1 || $urandom_range(3) == 0) quantity = order.remaining;
  else quantity = quantity_t'(1 + $urandom_range(order.remaining - 2));
  void'(traffic_push(cancel ? cancel_msg(order.instrument, reference, quantity) :
                              execute_msg(order.instrument, reference, quantity)));
  if (quantity == order.remaining) traffic_freed(reference);
endfunction

function automatic void traffic_delete(traffic_t mix, int unsigned pool);
  logic [63:0] reference;
  order_t      order;
  if (!traffic_pick(pool, reference)) begin
    traffic_add(mix, (pool == POOL_HOT) ? hot_instrument : traffic_instrument(mix));
    return;
  end
  order = planner.orders[reference];
  void'(traffic_push(delete_msg(order.instrument, reference)));
  traffic_freed(reference);
endfunction

// Replace to a nearby price, or move the best order of the hot instrument, or keep the
// reference; in colliding traffic the new reference falls into the old one's set
function automatic void traffic_replace(traffic_t mix, int unsigned pool);
  logic [63:0] reference;
  logic [63:0] new_reference;
  order_t      order;
  price_t      price;
  int          move;
  bit          best;
  best = 1'b0;
  if (pool == POOL_HOT && $urandom_range(999) < mix.best_permille) begin
    best = traffic_best(side_e'($urandom_range(1)), reference);
  end
  if (!best && !traffic_pick(pool, reference)) begin
    traffic_add(mix, (pool == POOL_HOT) ? hot_instrument : traffic_instrument(mix));
    return;
  end
  order = planner.orders[reference];

  // Move the price, a better one past the best level, a worse one behind the next
  move = best ? ($urandom_range(1) == 1 ? 1 + int'($urandom_range(2)) : -1 - int'($urandom_range(4)))
              : int'($urandom_range(6)) - 3;
  if (order.side == SIDE_ASK) move = -move;
  price = price_t'(int'(order.price) + move);
  if (price == 0) price = order.price;

  // Pick the new reference
  if ($urandom_range(19) == 0) new_reference = reference;
  else if (collide_sets != 0) new_reference = traffic_reference(mix, fold_reference(reference, SET_BITS));
  else new_reference = traffic_reference(mix);

  void'(traffic_push(replace_msg(order.instrument, reference, new_reference, price,
                                 traffic_quantity(mix))));
  if (new_reference != reference) traffic_freed(reference);
  live_pool[pool].push_back(new_reference);
endfunction

// Clear an instrument, free its references, and now and then add one of them again in the
// very next slot
function automatic void traffic_clear(traffic_t mix, int unsigned instrument);
  logic [63:0] retired[$];
  logic [63:0] reference;
  int unsigned pool;
  pool = pool_of(instrument);
  for (int i = 0; i < live_pool[pool].size(); i++) begin
    reference = live_pool[pool][i];
    if (planner.is_live(reference) && planner.orders[reference].instrument == instrument) begin
      retired.push_back(reference);
    end
  end
  void'(traffic_push(clear_msg(instrument)));
  if (retired.size() > 0 && $urandom_range(1) == 1) begin
    reference = retired[$urandom_range(retired.size() - 1)];
    void'(traffic_push(add_msg(instrument, SIDE_BID, reference,
                               traffic_price(instrument, SIDE_BID, mix.band), traffic_quantity(mix))));
    live_pool[pool].push_back(reference);
  end
  foreach (retired[i]) traffic_freed(retired[i]);
endfunction

// One message drawn from the mix
function automatic void traffic_message(traffic_t mix);
  int unsigned total;
  int unsigned roll;
  int unsigned instrument;
  int unsigned pool;
  total = mix.add_weight + mix.execute_weight + mix.cancel_weight + mix.delete_weight +
          mix.replace_weight + mix.clear_weight;
  roll = $urandom_range(total - 1);
  instrument = traffic_instrument(mix);
  pool = pool_of(instrument);

  // Hold the live count of the pool near its cap by removing instead of adding
  if (mix.live_cap != 0 && roll < mix.add_weight && live_pool[pool].size() >= mix.live_cap &&
      traffic_live(pool) >= mix.live_cap) begin
    roll = mix.add_weight + mix.execute_weight + mix.cancel_weight;
  end

  if (roll < mix.add_weight) begin
    traffic_add(mix, instrument);
    return;
  end
  roll -= mix.add_weight;
  if (roll < mix.execute_weight) begin
    traffic_reduce(mix, pool, 1'b0);
    return;
  end
  roll -= mix.execute_weight;
  if (roll < mix.cancel_weight) begin
    traffic_reduce(mix, pool, 1'b1);
    return;
  end
  roll -= mix.cancel_weight;
  if (roll < mix.delete_weight) begin
    traffic_delete(mix, pool);
    return;
  end
  roll -= mix.delete_weight;
  if (roll < mix.replace_weight) begin
    traffic_replace(mix, pool);
    return;
  end
  traffic_clear(mix, instrument);
endfunction

// Queue messages in chunks, keeping the feed a chunk ahead, and report progress
task automatic traffic_run(input traffic_t mix, input int unsigned count, input string what);
  int unsigned chunk = 256;
  for (int unsigned n = 0; n < count; n++) begin
    traffic_message(mix);
    if ((n + 1) % chunk == 0) begin
      while (u_feed.pending() > chunk) step(8);
    end
    if ((n + 1) % 2000 == 0) begin
      note($sformatf("%s: %0d of %0d messages queued, %0d records checked", what, n + 1, count,
                     records_checked));
    end
  end
endtask

// Stash entries that the model holds now
function automatic int unsigned stash_used();
  int unsigned used = 0;
  foreach (model.stash_live[i]) used += model.stash_live[i];
  return used;
endfunction

// Predicted records with a level quantity saturated to 2^32 - 1
function automatic int unsigned saturated_records();
  int unsigned found = 0;
  foreach (predicted_log[n]) begin
    for (int i = 0; i < 3; i++) begin
      if (predicted_log[n].bid[i].quantity == 32'hFFFF_FFFF ||
          predicted_log[n].ask[i].quantity == 32'hFFFF_FFFF) begin
        found++;
        break;
      end
    end
  end
  return found;
endfunction

// Records that the model has published and the sink has not taken, sampled after each edge
int unsigned records_owed_peak = 0;
always @(negedge clk) begin
  if (rst_ni && expected.size() > records_owed_peak) records_owed_peak = expected.size();
end

// Check the counters and a few instruments against the model with the builder idle
task automatic traffic_check(input string what, input int unsigned queries = 2);
  settle();
  check_registers(what);
  for (int unsigned i = 0; i < queries; i++) begin
    query(hot_enabled && i == 0 ? hot_instrument : $urandom_range(CFG.instruments - 1), what);
  end
  note($sformatf("%s: registers agree, %0d live orders, %0d records checked", what,
                 model.counters[COUNT_LIVE], records_checked));
endtask

// Every kind over all instruments, sequential references reused after removal
task automatic test_book_random_uniform();
  traffic_t mix;
  watchdog(400_000);
  traffic_start();
  mix = traffic_default();
  for (int phase = 0; phase < 4; phase++) begin
    traffic_run(mix, 15000, $sformatf("uniform phase %0d", phase));
    traffic_check($sformatf("uniform phase %0d", phase));
  end
endtask

// Few sets, so that ways and stash fill and empty and the table runs full
task automatic test_book_random_collide_set();
  traffic_t    mix;
  int unsigned stash_peak;
  int unsigned stash_low;
  watchdog(400_000);
  traffic_start();
  collide_sets = 2 + $urandom_range(2);
  collide_base = $urandom_range(CFG.sets - 1);
  note($sformatf("references in %0d sets from set %0d", collide_sets, collide_base));
  mix = traffic_default();
  mix.instruments = 8;
  mix.band = 12;
  mix.reuse_permille = 200;
  stash_peak = 0;
  stash_low = CFG.stash;
  for (int phase = 0; phase < 20; phase++) begin

    // Fill past the room of the sets and the stash, then drain
    if (phase % 2 == 0) begin
      mix.add_weight = 70;
      mix.delete_weight = 10;
      mix.clear_weight = 1;
    end else begin
      mix.add_weight = 15;
      mix.delete_weight = 45;
      mix.clear_weight = 3;
    end
    traffic_run(mix, 1000, $sformatf("collide phase %0d", phase));
    settle();
    if (stash_used() > stash_peak) stash_peak = stash_used();
    if (stash_used() < stash_low) stash_low = stash_used();
    note($sformatf("collide phase %0d: %0d live, %0d in the stash, %0d table-full drops so far",
                   phase, model.counters[COUNT_LIVE], stash_used(),
                   model.counters[COUNT_TABLE_FULL]));
    if (phase % 4 == 3) traffic_check($sformatf("collide phase %0d", phase));
  end
  if (model.counters[COUNT_TABLE_FULL] == 0) fail("the table never ran full");
  if (stash_peak < CFG.stash) fail($sformatf("the stash held %0d entries at most", stash_peak));
  if (stash_low > 0) fail($sformatf("the stash never emptied, %0d entries at least", stash_low));
  collide_sets = 0;
endtask

// Half the traffic on one instrument with deep books in a narrow band
task automatic test_book_random_hot_instrument();
  traffic_t mix;
  watchdog(500_000);
  traffic_start();
  hot_enabled = 1'b1;
  hot_instrument = $urandom_range(CFG.instruments - 1);
  note($sformatf("hot instrument %0d", hot_instrument));
  mix = traffic_default();
  mix.hot_permille = 500;
  mix.band = 24;
  mix.best_permille = 500;
  mix.large_permille = 10;
  mix.clear_weight = 0;
  for (int phase = 0; phase < 12; phase++) begin

    // Grow the book past the ranked depth, then take it down so that it is exact again
    if (phase % 2 == 0) begin
      mix.add_weight = 55;
      mix.delete_weight = 10;
    end else begin
      mix.add_weight = 15;
      mix.delete_weight = 45;
    end
    traffic_run(mix, 4000, $sformatf("hot phase %0d", phase));
    settle();
    note($sformatf("hot phase %0d: %s", phase, model.instrument_text(hot_instrument)));
    traffic_check($sformatf("hot phase %0d", phase), (phase % 4 == 3) ? 3 : 1);

    // Clear the hot instrument now and then, which also ends an inexact state
    if (phase % 3 == 2) void'(traffic_push(clear_msg(hot_instrument)));
  end
  note($sformatf("%0d unranked pushes, %0d records with a saturated level",
                 model.counters[COUNT_UNRANKED_PUSH], saturated_records()));
  if (model.counters[COUNT_UNRANKED_PUSH] == 0) fail("no increase went to the unranked quantity");
  if (saturated_records() == 0) fail("no published level saturated");
  hot_enabled = 1'b0;
endtask

// The sink stalls at random and for long stretches, with commands between the messages
task automatic test_book_random_backpressure();
  traffic_t    mix;
  int          tickets[$];
  logic [ 1:0] resp;
  int unsigned instrument;
  watchdog(1_500_000);
  traffic_start();
  u_axi.timeout = 200_000;
  mix = traffic_default();
  mix.instruments = 64;
  mix.band = 10;
  records_owed_peak = 0;
  for (int round = 0; round < 32; round++) begin
    u_sink.set_random(50 + $urandom_range(850));
    traffic_run(mix, 600, $sformatf("backpressure round %0d", round));

    // Stall, change the sink, clear or query while the feed is still queued
    for (int action = 0; action < 4; action++) begin
      step($urandom_range(200));
      instrument = $urandom_range(mix.instruments - 1);
      case ($urandom_range(5))
        0: u_sink.stall(200 + $urandom_range(2800));
        1: u_sink.set_random(10 + $urandom_range(990));
        2: begin
          tickets.push_back(u_axi.write_start(ADDR_CLEAR, 32'(instrument)));
          planner.clear(instrument);
          planner.published.delete();
        end
        3: query(instrument, $sformatf("backpressure round %0d", round));
        4: u_sink.stall(3000 + $urandom_range(3000));
        default: u_sink.set_ready();
      endcase
    end
    u_sink.set_random(100 + $urandom_range(800));

    // Clear everything in the middle of the queued messages now and then, or behind an
    // empty feed so that the planner stays exact
    if (round % 5 == 2) begin
      tickets.push_back(u_axi.write_start(ADDR_CONTROL, 32'h1));
      note($sformatf("backpressure round %0d: clear-all among %0d queued messages", round,
                     u_feed.pending()));
    end
    if (round % 5 == 4) begin
      drain();
      clear_all();
      planner.clear_all();
      planner.published.delete();
      note($sformatf("backpressure round %0d: clear-all done", round));
    end
    drain();
    while (tickets.size() > 0) begin
      u_axi.write_wait(tickets.pop_front(), resp);
      if (resp != RESP_OKAY) fail($sformatf("command under backpressure answered %0d", resp));
    end
    if (round % 4 == 3) begin
      traffic_check($sformatf("backpressure round %0d", round));

      // Clear the counters and the error bits while idle, so that no event meets the write
      u_axi.write_ok(ADDR_CONTROL, 32'h2);
      u_axi.write_ok(ADDR_ERROR, '1);
      check_registers($sformatf("backpressure round %0d, counters cleared", round));
    end
  end

  // Records held or owed never pass the FIFO, and a stall fills it
  note($sformatf("at most %0d records held or owed", records_owed_peak));
  if (records_owed_peak > FIFO_RECORDS) begin
    fail($sformatf("%0d records held or owed, FIFO of %0d", records_owed_peak, FIFO_RECORDS));
  end
  if (records_owed_peak < FIFO_RECORDS) fail("the record FIFO never filled");
endtask

// Stale and gapped sequence numbers, bad kinds and quantities, unknown and duplicate
// references, over-reduces and mismatched instruments among good traffic
task automatic test_book_random_errors();
  traffic_t    mix;
  msg_t        msg;
  logic [63:0] reference;
  logic [63:0] other;
  order_t      order;
  counter_e    counter;
  string       text;
  int unsigned roll;
  int unsigned instrument;
  watchdog(600_000);
  traffic_start();
  mix = traffic_default();
  mix.instruments = 48;
  mix.band = 8;
  mix.clear_weight = 4;
  u_feed.next_seq = 32'hFFFF_FFFF - 32'($urandom_range(20_000));
  note($sformatf("feed sequence starts at %0d and wraps", u_feed.next_seq));
  for (int n = 0; n < 30000; n++) begin
    roll = $urandom_range(999);
    instrument = $urandom_range(mix.instruments - 1);
    if (roll < 50) begin

      // Stale: equal to or older than the last number that passed
      u_feed.next_seq = planner.last_seq - 32'($urandom_range(3));
      traffic_message(mix);
      u_feed.next_seq = planner.last_seq + 32'd1;
    end else if (roll < 100) begin

      // Gap, sometimes on a message that is dropped later
      u_feed.next_seq = planner.last_seq + 32'd2 + 32'($urandom_range(40));
      if ($urandom_range(3) == 0) begin
        void'(traffic_push(kind_msg(6 + $urandom_range(1), instrument, '0, 32'd1)));
      end else begin
        traffic_message(mix);
      end
    end else if (roll < 140) begin

      // Unknown kind with random fields
      msg = make_msg(KIND_ADD, instrument, side_e'($urandom_range(1)), {$urandom(), $urandom()},
                     {$urandom(), $urandom()}, $urandom(), $urandom());
      msg.kind = msg_kind_e'(6 + $urandom_range(1));
      void'(traffic_push(msg));
    end else if (roll < 180) begin

      // Zero quantity on a kind that needs one
      void'(traffic_pick(POOL_OTHER, reference));
      case ($urandom_range(3))
        0: msg = add_msg(instrument, SIDE_ASK, traffic_reference(mix), 32'd5, 32'd0);
        1: msg = execute_msg(instrument, reference, 32'd0);
        2: msg = cancel_msg(instrument, reference, 32'd0);
        default: msg = replace_msg(instrument, reference, traffic_reference(mix), 32'd5, 32'd0);
      endcase
      void'(traffic_push(msg));
    end else if (roll < 220) begin

      // Unknown reference of every kind that takes one
      msg = make_msg(msg_kind_e'(1 + $urandom_range(3)), instrument, SIDE_BID,
                     64'hDEAD_0000_0000_0000 | 64'($urandom()), traffic_reference(mix),
                     traffic_price(instrument, SIDE_BID, mix.band), traffic_quantity(mix));
      void'(traffic_push(msg));
    end else if (roll < 260 && traffic_pick(POOL_OTHER, reference)) begin

      // Duplicate: an add of a live reference, or a replace onto one
      order = planner.orders[reference];
      if ($urandom_range(1) == 1) begin
        void'(traffic_push(add_msg(order.instrument, side_e'($urandom_range(1)), reference,
                                   traffic_price(order.instrument, SIDE_ASK, mix.band), 32'd3)));
      end else if (traffic_pick(POOL_OTHER, other)) begin
        void'(traffic_push(replace_msg(planner.orders[other].instrument, other, reference,
                                       order.price, 32'd4)));
        traffic_freed(other);
      end
    end else if (roll < 300 && traffic_pick(POOL_OTHER, reference)) begin

      // Over-reduce
      order = planner.orders[reference];
      msg = ($urandom_range(1) == 1) ? execute_msg(order.instrument, reference, order.remaining + 1) :
          cancel_msg(order.instrument, reference, order.remaining + 32'($urandom_range(1000)) + 1);
      void'(traffic_push(msg));
      traffic_freed(reference);
    end else if (roll < 340 && traffic_pick(POOL_OTHER, reference)) begin

      // Mismatched instrument on a live order, with ignored fields at random
      order = planner.orders[reference];
      msg = make_msg(msg_kind_e'(1 + $urandom_range(3)), (order.instrument + 1 +
                     $urandom_range(CFG.instruments - 2)) % CFG.instruments,
                     side_e'($urandom_range(1)), reference, traffic_reference(mix),
                     order.price + 32'($urandom_range(2)), quantity_t'(1 + $urandom_range(order.remaining)));
      void'(traffic_push(msg));
      if (msg.kind != KIND_EXECUTE && msg.kind != KIND_CANCEL) traffic_freed(reference);
      if (msg.kind == KIND_REPLACE) live_pool[POOL_OTHER].push_back(msg.new_reference);
    end else if (roll < 360) begin

      // Good message with reserved bits set
      traffic_message(mix);
      msg = u_feed.queue[$].msg;
      msg.reserved = 18'($urandom());
      u_feed.queue[$].msg = msg;
    end else begin
      traffic_message(mix);
    end

    if ((n + 1) % 256 == 0) begin
      while (u_feed.pending() > 256) step(8);
    end
    if ((n + 1) % 5000 == 0) traffic_check($sformatf("errors, %0d messages", n + 1));
  end
  text = "";
  foreach (model.counters[i]) begin
    counter = counter_e'(i);
    text = {text, $sformatf(" %s %0d", counter.name(), model.counters[i])};
  end
  note($sformatf("counters:%s", text));
  foreach (model.counters[i]) begin
    counter = counter_e'(i);
    if ((i <= int'(COUNT_MISMATCH) || i == int'(COUNT_OVER_REDUCE)) && i != int'(COUNT_DROP_RANGE) &&
        model.counters[i] == 0) begin
      fail($sformatf("counter %s never moved", counter.name()));
    end
  end
endtask

// Resets at random points of the traffic, each followed by a message and register accesses
// held for the first cycle after the sweep
task automatic test_book_random_reset();
  traffic_t    mix;
  msg_t        msg;
  logic [31:0] value;
  logic [ 1:0] resp;
  logic [11:0] address;
  int          ticket;
  int unsigned instrument;
  int          mark;
  string       command;
  bit          held;
  int          read_ticket;
  logic [31:0] read_value;
  watchdog(1_000_000);
  traffic_start();
  mix = traffic_default();
  mix.instruments = 32;
  mix.band = 10;
  for (int round = 0; round < 16; round++) begin

    // Traffic, sometimes with the sink stalled, cut by a reset at a random cycle
    if ($urandom_range(2) == 0) u_sink.set_random(100 + $urandom_range(800));
    traffic_run(mix, 100 + $urandom_range(700), $sformatf("reset round %0d", round));

    // Now and then a command that the reset cuts off while it runs or waits for credit
    command = "no command";
    if ($urandom_range(1) == 1) begin
      if ($urandom_range(2) == 0) u_sink.stall(100 + $urandom_range(1000));
      case ($urandom_range(2))
        0: begin
          command = "clear-all";
          void'(u_axi.write_start(ADDR_CONTROL, 32'h1));
        end
        1: begin
          command = "CLEAR";
          void'(u_axi.write_start(ADDR_CLEAR, 32'($urandom_range(mix.instruments - 1))));
        end
        default: begin
          command = "QUERY";
          void'(u_axi.write_start(ADDR_QUERY, 32'($urandom_range(mix.instruments - 1))));
        end
      endcase
      step($urandom_range(2500));
    end else begin
      step($urandom_range(2 * u_feed.pending() + 40));
    end
    note($sformatf("reset round %0d: reset with %0d messages queued, %0d records due, %s%s",
                   round, u_feed.pending(), expected.size(), command,
                   u_axi.idle() ? "" : " running"));
    u_feed.queue.delete();
    @(negedge clk);
    rst_ni = 1'b0;
    u_axi.abandon();
    step(1 + $urandom_range(8));
    while (!u_axi.idle()) step();
    u_feed.flush();
    traffic_start();

    // Hold a register write and a read through the reset now and then
    held = $urandom_range(1) == 1;
    if (held) begin
      ticket = u_axi.write_start(ADDR_ERROR, '1);
      read_ticket = u_axi.reads_issued;
      fork
        u_axi.read_ok(ADDR_SIZE, read_value);
      join_none
      step();
    end
    rst_ni = 1'b1;
    if (held) begin
      while (!u_axi.idle()) step();
      note($sformatf("reset round %0d: write held through reset taken in cycle %0d, read in %0d",
                     round, u_axi.write_cycle_of[ticket], u_axi.last_read_cycle));
      if (u_axi.write_cycle_of[ticket] != 3) fail("write held through reset not taken in cycle 3");
      if (u_axi.last_read_cycle != 2) fail("read held through reset not taken in cycle 2");
      value = u_axi.read_data_of[read_ticket];
      if (value != model.register(ADDR_SIZE)) fail($sformatf("SIZE reads 0x%08h", value));
    end

    // Reset again during the sweep or just after it now and then
    if ($urandom_range(3) == 0) begin
      step($urandom_range(4200));
      note($sformatf("reset round %0d: reset again %0s the sweep", round,
                     ready_seen ? "after" : "during"));
      @(negedge clk);
      rst_ni = 1'b0;
      step(1 + $urandom_range(4));
      rst_ni = 1'b1;
    end
    if ($urandom_range(1) == 1) u_sink.set_ready();
    else u_sink.set_random(200 + $urandom_range(800));

    // Hold a message, a command and a read for the first ready cycle
    mark = predicted();
    instrument = $urandom_range(mix.instruments - 1);
    msg = traffic_push(add_msg(instrument, SIDE_BID, traffic_reference(mix),
                               traffic_price(instrument, SIDE_BID, mix.band), 32'd9));
    live_pool[POOL_OTHER].push_back(msg.reference);
    address = $urandom_range(1) == 1 ? ADDR_CLEAR : ADDR_QUERY;
    u_axi.write_on_start = 1'b1;
    u_axi.read_on_start = 1'b1;
    ticket = u_axi.write_start(address, 32'(instrument));
    read_ticket = u_axi.reads_issued;
    fork
      u_axi.read_ok(ADDR_STATUS, read_value);
    join_none
    wait_ready();
    u_axi.write_wait(ticket, resp);
    if (resp != RESP_OKAY) fail($sformatf("command in the first ready cycle answered %0d", resp));
    if (u_feed.handshake_cycles[$] != ready_cycle) begin
      fail($sformatf("held message taken in cycle %0d, ready rose in %0d",
                     u_feed.handshake_cycles[$], ready_cycle));
    end
    if (u_axi.write_offer_cycle_of[ticket] != ready_cycle ||
        u_axi.write_cycle_of[ticket] != ready_cycle + 1) begin
      fail($sformatf("write offered in cycle %0d and taken in %0d, ready rose in %0d",
                     u_axi.write_offer_cycle_of[ticket], u_axi.write_cycle_of[ticket],
                     ready_cycle));
    end
    while (!u_axi.idle()) step();
    note($sformatf("reset round %0d: message taken in cycle %0d, %s written in %0d, STATUS read in %0d",
                   round, u_feed.handshake_cycles[$], address == ADDR_CLEAR ? "CLEAR" : "QUERY",
                   u_axi.write_cycle_of[ticket], u_axi.last_read_cycle));
    value = u_axi.read_data_of[read_ticket];
    if (!value[0]) fail($sformatf("STATUS 0x%08h in the first ready cycle", value));
    if (address == ADDR_CLEAR) begin
      planner.clear(instrument);
      planner.published.delete();
    end
    settle();
    expect_published(mark, (address == ADDR_CLEAR) ? 2 : 1, "first message after the sweep");
    if (predicted_log[mark].seq_num != 1) begin
      fail($sformatf("first record after reset numbered %0d", predicted_log[mark].seq_num));
    end
    if (address == ADDR_QUERY) check_reg(ADDR_QUERY_SEQ, "query in the first ready cycle");
    check_registers($sformatf("reset round %0d", round));
  end
endtask

`BOOK_TEST("book_random_uniform", test_book_random_uniform)
`BOOK_TEST("book_random_collide_set", test_book_random_collide_set)
`BOOK_TEST("book_random_hot_instrument", test_book_random_hot_instrument)
`BOOK_TEST("book_random_backpressure", test_book_random_backpressure)
`BOOK_TEST("book_random_errors", test_book_random_errors)
`BOOK_TEST("book_random_reset", test_book_random_reset)
