// Order-book builder reference model

package tmq_book_model_pkg;

  import tmq_book_pkg::*;

  // Functions take whole messages and plain integers and read only the fields each step needs
  /* verilator lint_off UNUSEDSIGNAL */

  // Largest ranked depth that the model holds, the most that a five-bit count can show
  localparam int unsigned MAX_LEVELS = 31;

  typedef logic [AGG_W-1:0] aggregate_t;
  typedef logic [PRICE_W-1:0] price_t;
  typedef logic [QTY_W-1:0] quantity_t;

  // One side of the level book under the ranked-level rule
  typedef struct {
    bit          ask;
    int unsigned depth;
    int unsigned count;
    price_t      price[MAX_LEVELS];
    aggregate_t  quantity[MAX_LEVELS];
    aggregate_t  unranked;
    price_t      bound;
  } side_t;

  // One stored order and where the table holds it (way -1 for the stash)
  typedef struct {
    int unsigned instrument;
    side_e       side;
    price_t      price;
    quantity_t   remaining;
    int unsigned set;
    int          way;
    int          stash_entry;
  } order_t;

  // Status that a query command latches
  typedef struct packed {
    logic [31:0] book;
    logic [31:0] orders;
    logic [31:0] seq_num;
  } query_result_t;

  // Outcomes of one operation, for progress lines and tests
  typedef enum int {
    OUTCOME_STORED,
    OUTCOME_REDUCED,
    OUTCOME_REMOVED,
    OUTCOME_REPLACED,
    OUTCOME_CLEARED,
    OUTCOME_QUERIED,
    OUTCOME_STALE,
    OUTCOME_DROP_KIND,
    OUTCOME_DROP_RANGE,
    OUTCOME_DROP_ZERO,
    OUTCOME_TABLE_FULL,
    OUTCOME_DUPLICATE,
    OUTCOME_OVER_REDUCE,
    OUTCOME_UNKNOWN,
    OUTCOME_REFUSED
  } outcome_e;

  // Level-book rule of one side

  function automatic side_t side_empty(bit ask, int unsigned depth);
    side_t side;
    side.ask = ask;
    side.depth = depth;
    side.count = 0;
    side.unranked = '0;
    side.bound = '0;
    for (int i = 0; i < int'(MAX_LEVELS); i++) begin
      side.price[i] = '0;
      side.quantity[i] = '0;
    end
    return side;
  endfunction

  // Price a is better than b: higher on the bid side, lower on the ask side
  function automatic bit price_better(bit ask, price_t a, price_t b);
    return ask ? (a < b) : (a > b);
  endfunction

  function automatic bit side_degraded(side_t side);
    return side.unranked != 0 && side.count < 3;
  endfunction

  // Insert a new level in price order into a side with room
  function automatic side_t side_insert(side_t side, price_t price, aggregate_t quantity);
    int unsigned position;
    position = side.count;
    for (int i = int'(side.count) - 1; i >= 0; i--) begin
      if (price_better(side.ask, price, side.price[i])) position = i;
    end
    for (int i = int'(side.count); i > int'(position); i--) begin
      side.price[i] = side.price[i-1];
      side.quantity[i] = side.quantity[i-1];
    end
    side.price[position] = price;
    side.quantity[position] = quantity;
    side.count++;
    return side;
  endfunction

  // Remove level index and move the worse levels up
  function automatic side_t side_remove(side_t side, int unsigned index);
    for (int i = int'(index); i + 1 < int'(side.count); i++) begin
      side.price[i] = side.price[i+1];
      side.quantity[i] = side.quantity[i+1];
    end
    side.count--;
    side.price[side.count] = '0;
    side.quantity[side.count] = '0;
    return side;
  endfunction

  // Apply an increase of quantity at price, flagging an unranked push (cases 2b, 2c and 3)
  function automatic side_t side_increase(side_t side, price_t price, quantity_t quantity,
                                          output bit push);
    aggregate_t worst_quantity;
    price_t     worst_price;
    push = 1'b0;

    // Add to a ranked level at the price
    for (int i = 0; i < int'(side.count); i++) begin
      if (side.price[i] == price) begin
        side.quantity[i] += AGG_W'(quantity);
        return side;
      end
    end

    // Add to the unranked quantity when the price does not qualify
    if (side.unranked != 0 && !price_better(side.ask, price, side.bound)) begin
      push = 1'b1;
      side.unranked += AGG_W'(quantity);
      return side;
    end

    // Insert while the side has room
    if (side.count < side.depth) return side_insert(side, price, AGG_W'(quantity));

    // Full side, worse than the worst ranked level
    push = 1'b1;
    if (!price_better(side.ask, price, side.price[side.count-1])) begin
      if (side.unranked == 0 || price_better(side.ask, price, side.bound)) side.bound = price;
      side.unranked += AGG_W'(quantity);
      return side;
    end

    // Full side, better than the worst: the worst leaves the array
    worst_price = side.price[side.count-1];
    worst_quantity = side.quantity[side.count-1];
    side = side_remove(side, side.count - 1);
    side = side_insert(side, price, AGG_W'(quantity));
    side.unranked += worst_quantity;
    side.bound = worst_price;
    return side;
  endfunction

  // Apply a decrease of quantity at price, flagging a level-short decrease
  function automatic side_t side_decrease(side_t side, price_t price, quantity_t quantity,
                                          output bit level_short);
    level_short = 1'b0;

    // Take from a ranked level at the price
    for (int i = 0; i < int'(side.count); i++) begin
      if (side.price[i] == price) begin
        if (AGG_W'(quantity) < side.quantity[i]) begin
          side.quantity[i] -= AGG_W'(quantity);
        end else begin
          level_short = AGG_W'(quantity) > side.quantity[i];
          side = side_remove(side, i);
        end
        return side;
      end
    end

    // Take from the unranked quantity
    if (AGG_W'(quantity) > side.unranked) begin
      level_short   = 1'b1;
      side.unranked = '0;
    end else begin
      side.unranked -= AGG_W'(quantity);
    end
    if (side.unranked == 0) side.bound = '0;
    return side;
  endfunction

  // One call for either direction, as a unit testbench of the level book wants it
  function automatic side_t side_apply(side_t side, bit decrease, price_t price,
                                       quantity_t quantity, output bit push,
                                       output bit level_short);
    push = 1'b0;
    level_short = 1'b0;
    if (decrease) return side_decrease(side, price, quantity, level_short);
    return side_increase(side, price, quantity, push);
  endfunction

  // Level index of a side as the record shows it: empty past the count, quantity saturated
  function automatic level_t side_level(side_t side, int unsigned index);
    level_t level;
    level = '0;
    if (index < side.count) begin
      level.price = side.price[index];
      level.quantity = (side.quantity[index] > AGG_W'(32'hFFFF_FFFF)) ?
          32'hFFFF_FFFF : side.quantity[index][QTY_W-1:0];
    end
    return level;
  endfunction

  // Set of a reference: XOR of its set_bits-wide pieces from bit 0 upwards
  function automatic int unsigned fold_reference(logic [REF_W-1:0] reference,
                                                 int unsigned set_bits);
    logic [REF_W-1:0] rest;
    logic [REF_W-1:0] mask;
    logic [REF_W-1:0] folded;
    if (set_bits == 0) return 0;
    mask   = (REF_W'(1) << set_bits) - 1;
    rest   = reference;
    folded = '0;
    while (rest != 0) begin
      folded ^= rest & mask;
      rest = rest >> set_bits;
    end
    return int'(folded);
  endfunction

  // Printable forms

  function automatic string side_text(side_t side);
    string text;
    text = $sformatf("%s %0d ranked", side.ask ? "ask" : "bid", side.count);
    for (int i = 0; i < int'(side.count); i++) begin
      text = {text, $sformatf(" %0d:%0d", side.price[i], side.quantity[i])};
    end
    if (side.unranked != 0) begin
      text = {text, $sformatf(" unranked %0d behind %0d", side.unranked, side.bound)};
    end
    return text;
  endfunction

  function automatic string record_text(book_t record);
    return $sformatf(
        "instr %0d seq %0d bid %0d:%0d %0d:%0d %0d:%0d ask %0d:%0d %0d:%0d %0d:%0d%s",
        record.instrument,
        record.seq_num,
        record.bid[0].price,
        record.bid[0].quantity,
        record.bid[1].price,
        record.bid[1].quantity,
        record.bid[2].price,
        record.bid[2].quantity,
        record.ask[0].price,
        record.ask[0].quantity,
        record.ask[1].price,
        record.ask[1].quantity,
        record.ask[2].price,
        record.ask[2].quantity,
        (record.reserved != 0) ? " reserved bits set" : ""
    );
  endfunction

  // The model's classes live in this package rather than in files of their own
  /* verilator lint_off DECLFILENAME */

  // Full-depth book of one side, every price with its quantity
  class tmq_book_true_side;
    bit         ask;
    aggregate_t quantity_at[price_t];

    function new(bit ask_side);
      ask = ask_side;
    endfunction

    function void increase(price_t price, quantity_t quantity);
      if (quantity_at.exists(price)) quantity_at[price] += AGG_W'(quantity);
      else quantity_at[price] = AGG_W'(quantity);
    endfunction

    function void decrease(price_t price, quantity_t quantity);
      if (!quantity_at.exists(price)) return;
      if (quantity_at[price] <= AGG_W'(quantity)) quantity_at.delete(price);
      else quantity_at[price] -= AGG_W'(quantity);
    endfunction

    function void clear();
      quantity_at.delete();
    endfunction

    // The best few levels, best first, padded with empty levels
    function void top(int unsigned count, output price_t prices[3],
                      output aggregate_t quantities[3]);
      price_t price;
      int     found;
      for (int i = 0; i < 3; i++) begin
        prices[i] = '0;
        quantities[i] = '0;
      end
      found = 0;
      if (ask) begin
        if (quantity_at.first(price) != 0) begin
          do begin
            prices[found] = price;
            quantities[found] = quantity_at[price];
            found++;
          end while (found < int'(count) && quantity_at.next(
              price
          ) != 0);
        end
      end else if (quantity_at.last(price) != 0) begin
        do begin
          prices[found] = price;
          quantities[found] = quantity_at[price];
          found++;
        end while (found < int'(count) && quantity_at.prev(
            price
        ) != 0);
      end
    endfunction
  endclass

  // Whole builder at the transaction level
  class tmq_book_model;
    cfg_t                               cfg;
    int unsigned                        set_bits;

    // Feed sequence
    bit                                 seq_seen;
    logic              [          31:0] last_seq;

    // Orders and table occupancy
    order_t                             orders[logic                 [REF_W-1:0]];
    bit                                 way_live         [];
    bit                                 stash_live       [];
    int unsigned                        orders_of        [];

    // Level book, side index 2 * instrument + side
    side_t                              sides            [];
    tmq_book_true_side                  true_sides       [];
    bit                                 inexact          [];
    logic              [          31:0] seq_num          [];

    // Registers
    logic              [          31:0] counters         [COUNTERS];
    logic              [ERROR_BITS-1:0] error;
    bit                                 initialized;
    logic              [          31:0] query_instrument;
    query_result_t                      query_result;

    // Records in publication order, taken by the caller
    book_t                              published        [$       ];

    // Last operation, and checks of the model against itself
    outcome_e                           outcome;
    int unsigned                        self_errors;

    function new(cfg_t config_value = CFG_DEFAULT);
      cfg = config_value;
      set_bits = $clog2(cfg.sets);
      way_live = new[cfg.sets * cfg.ways];
      stash_live = new[cfg.stash];
      orders_of = new[cfg.instruments];
      sides = new[2 * cfg.instruments];
      true_sides = new[2 * cfg.instruments];
      inexact = new[cfg.instruments];
      seq_num = new[cfg.instruments];
      for (int i = 0; i < int'(2 * cfg.instruments); i++) begin
        true_sides[i] = new(i % 2 == 1);
      end
      self_errors = 0;
      reset();
    endfunction

    // State after a reset
    function void reset();
      seq_seen = 1'b0;
      last_seq = '0;
      orders.delete();
      foreach (way_live[i]) way_live[i] = 1'b0;
      foreach (stash_live[i]) stash_live[i] = 1'b0;
      for (int i = 0; i < int'(cfg.instruments); i++) begin
        orders_of[i] = 0;
        inexact[i]   = 1'b0;
        seq_num[i]   = '0;
        sides[2*i]   = side_empty(1'b0, cfg.levels);
        sides[2*i+1] = side_empty(1'b1, cfg.levels);
        true_sides[2*i].clear();
        true_sides[2*i+1].clear();
      end
      foreach (counters[i]) counters[i] = '0;
      error = '0;
      initialized = 1'b0;
      query_instrument = '0;
      query_result = '0;
      published.delete();
    endfunction

    // Counters and error bits

    function void count(counter_e counter);
      counters[counter] = counters[counter] + 1;
    endfunction

    function void flag(error_e bit_index);
      error[bit_index] = 1'b1;
    endfunction

    function void live_changed(int delta);
      counters[COUNT_LIVE] = 32'(int'(counters[COUNT_LIVE]) + delta);
      if (counters[COUNT_LIVE] > counters[COUNT_LIVE_PEAK]) begin
        counters[COUNT_LIVE_PEAK] = counters[COUNT_LIVE];
      end
    endfunction

    // Published view of an instrument, with its sequence number field left 0
    function book_t view(int unsigned instrument);
      book_t record;
      record = '0;
      record.instrument = INSTR_W'(instrument);
      if (inexact[instrument] || side_degraded(
              sides[2*instrument]
          ) || side_degraded(
              sides[2*instrument+1]
          )) begin
        return record;
      end
      for (int i = 0; i < 3; i++) begin
        record.bid[i] = side_level(sides[2*instrument], i);
        record.ask[i] = side_level(sides[2*instrument+1], i);
      end
      return record;
    endfunction

    // Publish when the view moved
    function void publish(int unsigned instrument, book_t view_before);
      book_t view_after;
      view_after = view(instrument);
      check_true_book(instrument);
      if (view_after == view_before) return;
      seq_num[instrument] = seq_num[instrument] + 1;
      view_after.seq_num  = seq_num[instrument];
      published.push_back(view_after);
      count(COUNT_RECORDS);
    endfunction

    // Compare the ranked top three with the full-depth book while the instrument is exact
    function void check_true_book(int unsigned instrument);
      price_t     prices    [3];
      aggregate_t quantities[3];
      side_t      side;
      if (inexact[instrument]) return;
      for (int s = 0; s < 2; s++) begin
        if (side_degraded(sides[2*instrument+s])) return;
      end
      for (int s = 0; s < 2; s++) begin
        side = sides[2*instrument+s];
        true_sides[2*instrument+s].top(3, prices, quantities);
        for (int i = 0; i < 3; i++) begin
          if ((i < int'(side.count) ? side.price[i] : '0) != prices[i] ||
              (i < int'(side.count) ? side.quantity[i] : '0) != quantities[i]) begin
            self_errors++;
            $display("MODEL ERROR instrument %0d %s level %0d is %0d:%0d, full book has %0d:%0d",
                     instrument, (s == 1) ? "ask" : "bid", i, side.price[i], side.quantity[i],
                     prices[i], quantities[i]);
          end
        end
      end
    endfunction

    // Quantity changes on one side, with the full-depth book alongside
    function void increase(int unsigned instrument, side_e side, price_t price,
                           quantity_t quantity);
      bit push;
      int unsigned index;
      index = 2 * instrument + int'(side);
      sides[index] = side_increase(sides[index], price, quantity, push);
      true_sides[index].increase(price, quantity);
      if (push) count(COUNT_UNRANKED_PUSH);
    endfunction

    function void decrease(int unsigned instrument, side_e side, price_t price,
                           quantity_t quantity);
      bit level_short;
      int unsigned index;
      index = 2 * instrument + int'(side);
      sides[index] = side_decrease(sides[index], price, quantity, level_short);
      true_sides[index].decrease(price, quantity);
      if (level_short) begin
        inexact[instrument] = 1'b1;
        count(COUNT_LEVEL_SHORT);
        flag(ERROR_LEVEL_SHORT);
      end
    endfunction

    // Order table

    function bit is_live(logic [REF_W-1:0] order_reference);
      return orders.exists(order_reference);
    endfunction

    // Store an order in the lowest free way, or else the lowest free stash entry
    function bit store(logic [REF_W-1:0] order_reference, int unsigned instrument, side_e side,
                       price_t price, quantity_t quantity);
      order_t order;
      order.instrument = instrument;
      order.side = side;
      order.price = price;
      order.remaining = quantity;
      order.set = fold_reference(order_reference, set_bits);
      order.way = -1;
      order.stash_entry = -1;
      for (int w = 0; w < int'(cfg.ways); w++) begin
        if (!way_live[order.set*cfg.ways+w]) begin
          order.way = w;
          break;
        end
      end
      if (order.way < 0) begin
        for (int e = 0; e < int'(cfg.stash); e++) begin
          if (!stash_live[e]) begin
            order.stash_entry = e;
            break;
          end
        end
        if (order.stash_entry < 0) return 1'b0;
        stash_live[order.stash_entry] = 1'b1;
      end else begin
        way_live[order.set*cfg.ways+order.way] = 1'b1;
      end
      orders[order_reference] = order;
      orders_of[instrument]++;
      live_changed(1);
      return 1'b1;
    endfunction

    function void remove(logic [REF_W-1:0] order_reference);
      order_t order;
      order = orders[order_reference];
      if (order.way >= 0) way_live[order.set*cfg.ways+order.way] = 1'b0;
      else stash_live[order.stash_entry] = 1'b0;
      orders_of[order.instrument]--;
      orders.delete(order_reference);
      live_changed(-1);
    endfunction

    // Empty both sides and retire every order of the instrument
    function void clear(int unsigned instrument);
      logic [REF_W-1:0] retired[$];
      book_t view_before;
      view_before = view(instrument);
      foreach (orders[r]) begin
        if (orders[r].instrument == instrument) retired.push_back(r);
      end
      foreach (retired[i]) remove(retired[i]);
      sides[2*instrument]   = side_empty(1'b0, cfg.levels);
      sides[2*instrument+1] = side_empty(1'b1, cfg.levels);
      true_sides[2*instrument].clear();
      true_sides[2*instrument+1].clear();
      inexact[instrument] = 1'b0;
      outcome = OUTCOME_CLEARED;
      publish(instrument, view_before);
    endfunction

    // Messages

    // Take one message that handshaked, leaving its record in published
    function void message(msg_t msg);
      int          diff;
      int unsigned kind;
      kind = int'(msg.kind);

      // Sequence check, where a gap is counted whatever comes after
      if (seq_seen) begin
        diff = int'(msg.feed_seq - last_seq);
        if (diff <= 0) begin
          count(COUNT_STALE);
          flag(ERROR_STALE);
          outcome = OUTCOME_STALE;
          return;
        end
        if (diff >= 2) begin
          count(COUNT_GAP);
          flag(ERROR_GAP);
        end
      end
      seq_seen = 1'b1;
      last_seq = msg.feed_seq;

      // Kind, instrument and quantity checks
      if (kind > int'(KIND_CLEAR)) begin
        count(COUNT_DROP_KIND);
        flag(ERROR_DROP);
        outcome = OUTCOME_DROP_KIND;
        return;
      end
      if (int'(msg.instrument) >= int'(cfg.instruments)) begin
        count(COUNT_DROP_RANGE);
        flag(ERROR_DROP);
        outcome = OUTCOME_DROP_RANGE;
        return;
      end
      if (msg.quantity == 0 && msg.kind inside {KIND_ADD, KIND_EXECUTE, KIND_CANCEL,
                                                KIND_REPLACE}) begin
        count(COUNT_DROP_ZERO);
        flag(ERROR_DROP);
        outcome = OUTCOME_DROP_ZERO;
        return;
      end

      case (msg.kind)
        KIND_ADD: begin
          count(COUNT_ADD);
          add(msg);
        end
        KIND_EXECUTE: begin
          count(COUNT_EXECUTE);
          reduce(msg);
        end
        KIND_CANCEL: begin
          count(COUNT_CANCEL);
          reduce(msg);
        end
        KIND_DELETE: begin
          count(COUNT_DELETE);
          delete_order(msg);
        end
        KIND_REPLACE: begin
          count(COUNT_REPLACE);
          replace(msg);
        end
        default: begin
          count(COUNT_CLEAR);
          clear(int'(msg.instrument));
        end
      endcase
    endfunction

    function void add(msg_t msg);
      book_t       view_before;
      int unsigned instrument;
      instrument  = int'(msg.instrument);
      view_before = view(instrument);
      if (is_live(msg.reference)) begin
        count(COUNT_DUPLICATE);
        flag(ERROR_DUPLICATE);
        inexact[instrument] = 1'b1;
        outcome = OUTCOME_DUPLICATE;
      end else begin
        outcome = OUTCOME_STORED;
        if (!store(msg.reference, instrument, msg.side, msg.price, msg.quantity)) begin
          count(COUNT_TABLE_FULL);
          flag(ERROR_TABLE_FULL);
          inexact[instrument] = 1'b1;
          outcome = OUTCOME_TABLE_FULL;
        end
        increase(instrument, msg.side, msg.price, msg.quantity);
      end
      publish(instrument, view_before);
    endfunction

    // Mark the message instrument inexact for a reference that is not live
    function void unknown(msg_t msg);
      book_t       view_before;
      int unsigned instrument;
      instrument  = int'(msg.instrument);
      view_before = view(instrument);
      count(COUNT_UNKNOWN);
      flag(ERROR_UNKNOWN);
      inexact[instrument] = 1'b1;
      outcome = OUTCOME_UNKNOWN;
      publish(instrument, view_before);
    endfunction

    // Stored order of a live reference, counting a mismatched instrument
    function order_t stored(msg_t msg);
      order_t order;
      order = orders[msg.reference];
      if (order.instrument != int'(msg.instrument)) begin
        count(COUNT_MISMATCH);
        flag(ERROR_MISMATCH);
      end
      return order;
    endfunction

    function void reduce(msg_t msg);
      order_t    order;
      book_t     view_before;
      quantity_t taken;
      if (!is_live(msg.reference)) begin
        unknown(msg);
        return;
      end
      order = stored(msg);
      view_before = view(order.instrument);
      taken = msg.quantity;
      if (msg.quantity < order.remaining) begin
        orders[msg.reference].remaining = order.remaining - msg.quantity;
        outcome = OUTCOME_REDUCED;
      end else begin
        if (msg.quantity > order.remaining) begin
          taken = order.remaining;
          count(COUNT_OVER_REDUCE);
          flag(ERROR_OVER_REDUCE);
          inexact[order.instrument] = 1'b1;
          outcome = OUTCOME_OVER_REDUCE;
        end else begin
          outcome = OUTCOME_REMOVED;
        end
        remove(msg.reference);
      end
      decrease(order.instrument, order.side, order.price, taken);
      publish(order.instrument, view_before);
    endfunction

    function void delete_order(msg_t msg);
      order_t order;
      book_t  view_before;
      if (!is_live(msg.reference)) begin
        unknown(msg);
        return;
      end
      order = stored(msg);
      view_before = view(order.instrument);
      remove(msg.reference);
      decrease(order.instrument, order.side, order.price, order.remaining);
      outcome = OUTCOME_REMOVED;
      publish(order.instrument, view_before);
    endfunction

    // Both halves at once, publishing against the view before the delete half
    function void replace(msg_t msg);
      order_t order;
      book_t  view_before;
      if (!is_live(msg.reference)) begin
        unknown(msg);
        return;
      end
      order = stored(msg);
      view_before = view(order.instrument);
      remove(msg.reference);
      decrease(order.instrument, order.side, order.price, order.remaining);
      if (is_live(msg.new_reference)) begin
        count(COUNT_DUPLICATE);
        flag(ERROR_DUPLICATE);
        inexact[order.instrument] = 1'b1;
        outcome = OUTCOME_DUPLICATE;
      end else begin
        outcome = OUTCOME_REPLACED;
        if (!store(msg.new_reference, order.instrument, order.side, msg.price, msg.quantity)) begin
          count(COUNT_TABLE_FULL);
          flag(ERROR_TABLE_FULL);
          inexact[order.instrument] = 1'b1;
          outcome = OUTCOME_TABLE_FULL;
        end
        increase(order.instrument, order.side, msg.price, msg.quantity);
      end
      publish(order.instrument, view_before);
    endfunction

    // Register commands

    // Refusal that the model can tell, besides a command written during the sweep
    function bit command_refused(logic [11:0] address, logic [31:0] data);
      if (address == ADDR_CLEAR || address == ADDR_QUERY) begin
        return int'(data[INSTR_W-1:0]) >= int'(cfg.instruments);
      end
      return 1'b0;
    endfunction

    function void clear_command(int unsigned instrument);
      clear(instrument);
    endfunction

    function void clear_all();
      for (int unsigned i = 0; i < cfg.instruments; i++) clear(i);
    endfunction

    function void query(int unsigned instrument);
      side_t bid;
      side_t ask;
      bid = sides[2*instrument];
      ask = sides[2*instrument+1];
      query_instrument = 32'(instrument);
      query_result.book = '0;
      query_result.book[4:0] = 5'(bid.count);
      query_result.book[12:8] = 5'(ask.count);
      query_result.book[16] = bid.unranked != 0;
      query_result.book[17] = ask.unranked != 0;
      query_result.book[18] = side_degraded(bid);
      query_result.book[19] = side_degraded(ask);
      query_result.book[20] = inexact[instrument];
      query_result.orders = 32'(orders_of[instrument][ORDERS_W-1:0]);
      query_result.seq_num = seq_num[instrument];
      outcome = OUTCOME_QUERIED;
    endfunction

    // A command write that was answered OKAY
    function void command(logic [11:0] address, logic [31:0] data);
      case (address)
        ADDR_CONTROL: if (data[0]) clear_all();
        ADDR_CLEAR: clear_command(int'(data[INSTR_W-1:0]));
        ADDR_QUERY: query(int'(data[INSTR_W-1:0]));
        default: ;
      endcase
    endfunction

    // A write is a command when it starts pipeline operations
    static function bit is_command(logic [11:0] address, logic [31:0] data);
      return (address == ADDR_CONTROL && data[0]) || address == ADDR_CLEAR || address == ADDR_QUERY;
    endfunction

    // Register side effects of a write at its handshake
    function void write(logic [11:0] address, logic [31:0] data);
      if (address == ADDR_ERROR) error &= ~data[ERROR_BITS-1:0];
      if (address == ADDR_CONTROL && data[1]) begin
        for (int i = 0; i <= int'(COUNT_RECORDS); i++) counters[i] = '0;
        counters[COUNT_LIVE_PEAK] = counters[COUNT_LIVE];
      end
    endfunction

    // Value a read returns with the builder idle
    function logic [31:0] register(logic [11:0] address);
      int unsigned index;
      case (address)
        ADDR_STATUS: return {29'd0, error != 0, 1'b0, initialized};
        ADDR_ERROR: return 32'(error);
        ADDR_QUERY: return query_instrument;
        ADDR_QUERY_BOOK: return query_result.book;
        ADDR_QUERY_ORDERS: return query_result.orders;
        ADDR_QUERY_SEQ: return query_result.seq_num;
        ADDR_SIZE: return {8'd0, 8'(cfg.levels), 16'(cfg.instruments)};
        default: ;
      endcase
      if (address >= ADDR_COUNTERS && address < ADDR_COUNTERS + 12'(4 * COUNTERS) &&
          address[1:0] == 2'b00) begin
        index = int'(12'(address - ADDR_COUNTERS)) >> 2;
        return counters[index];
      end
      return '0;
    endfunction

    // Status of one instrument for progress lines
    function string instrument_text(int unsigned instrument);
      return $sformatf(
          "instr %0d%s orders %0d seq %0d | %s | %s",
          instrument,
          inexact[instrument] ? " inexact" : "",
          orders_of[instrument],
          seq_num[instrument],
          side_text(
              sides[2*instrument]
          ),
          side_text(
              sides[2*instrument+1]
          )
      );
    endfunction
  endclass

endpackage
