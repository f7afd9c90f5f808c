// Quote engine reference model

package tmq_model_pkg;

  import tmq_pkg::*;

  // Functions take whole records and books and read only the fields each step needs
  /* verilator lint_off UNUSEDSIGNAL */

  typedef logic signed [127:0] wide_t;

  localparam wide_t ONE = 128'sd1;
  localparam wide_t PRICE_MAX = (ONE <<< PRICE_W) - 1;
  localparam wide_t Q16 = ONE <<< FRAC_W;

  typedef struct packed {
    logic                      valid;
    rule_e                     rule;
    logic [BANDS-1:0][M_W-1:0] tick_m;
    logic [M_W-1:0]            lot_m;
    logic [PRICE_W-1:0]        skew_factor;
    logic [PRICE_W-1:0]        widen_factor;
    logic [1:0]                band_last;
  } derived_t;

  typedef struct packed {
    logic               fair;
    logic [35:0]        denominator;
    logic [FRAC_W-1:0]  operand;
    logic [RECIP_W-1:0] numerator;
    logic [RECIP_W-1:0] recip;
    logic [FV_W-1:0]    offset;
  } fair_t;

  typedef struct packed {
    logic               enable;
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   size;
  } side_quote_t;

  typedef struct packed {
    logic             fair;
    logic             mode_off;
    logic [RAW_W-1:0] bid_raw;
    logic [RAW_W-1:0] ask_raw;
    side_quote_t      bid;
    side_quote_t      ask;
  } quote_t;

  typedef struct packed {
    logic stale;
    logic gap;
  } seq_verdict_t;

  // Integer helpers

  function automatic wide_t floor_div(wide_t numerator, wide_t denominator);
    wide_t quotient;
    quotient = numerator / denominator;
    if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0))) begin
      quotient = quotient - 1;
    end
    return quotient;
  endfunction

  function automatic wide_t ceil_div(wide_t numerator, wide_t denominator);
    return -floor_div(-numerator, denominator);
  endfunction

  function automatic wide_t wide_min(wide_t a, wide_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic wide_t wide_max(wide_t a, wide_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic wide_t wide_abs(wide_t a);
    return (a < 0) ? -a : a;
  endfunction

  function automatic wide_t unsigned_value(logic [63:0] value);
    return wide_t'({64'd0, value});
  endfunction

  function automatic wide_t signed_value(logic signed [31:0] value);
    return wide_t'(value);
  endfunction

  // Record validation, first failing rule

  function automatic rule_e model_validate(record_t record);
    int count;
    count = int'(record.band_count);
    if (count < 1 || count > BANDS) return RULE_BAND_COUNT;
    for (int b = 0; b < count; b++) begin
      if (record.tick[b] == '0) return RULE_TICK;
    end
    if (record.lot == '0) return RULE_LOT;
    for (int e = 1; e < count - 1; e++) begin
      if (record.band_edge[e] <= record.band_edge[e-1]) return RULE_EDGE_ORDER;
    end
    for (int e = 0; e < count - 1; e++) begin
      if (record.band_edge[e] % record.tick[e] != 0) return RULE_EDGE_GRID;
      if (record.band_edge[e] % record.tick[e+1] != 0) return RULE_EDGE_GRID;
    end
    if (record.soft_limit > record.hard_limit) return RULE_LIMITS;
    if (record.hard_limit == '0 || record.hard_limit > 32'h7FFF_FFFF) return RULE_HARD_LIMIT;
    if (record.mode > MODE_REDUCE_ONLY) return RULE_MODE;
    if (record.source > SOURCE_MICRO3) return RULE_SOURCE;
    return RULE_NONE;
  endfunction

  // Derived values of a record

  function automatic derived_t model_derive(record_t record);
    derived_t derived;
    wide_t factor;
    derived = '0;
    derived.rule = model_validate(record);
    derived.valid = (derived.rule == RULE_NONE);
    if (!derived.valid) return derived;

    for (int b = 0; b < BANDS; b++) begin
      if (b < int'(record.band_count)) begin
        derived.tick_m[b] = M_W'((ONE <<< 32) / unsigned_value(64'(record.tick[b])));
      end
    end
    derived.lot_m = M_W'((ONE <<< 32) / unsigned_value(64'(record.lot)));

    factor = (unsigned_value(64'(record.skew)) <<< FRAC_W) / unsigned_value(64'(record.hard_limit));
    derived.skew_factor = PRICE_W'(wide_min(factor, PRICE_MAX));
    factor = (unsigned_value(64'(record.widen)) <<< FRAC_W) /
        unsigned_value(64'(record.hard_limit));
    derived.widen_factor = PRICE_W'(wide_min(factor, PRICE_MAX));
    derived.band_last = 2'(record.band_count - 3'd1);
    return derived;
  endfunction

  // Reciprocal of 1 + f / 2^16 from the coefficient table

  function automatic logic [RECIP_W-1:0] model_recip(logic [FRAC_W-1:0] operand);
    tmq_recip_coeff_pkg::coeff_t coeff;
    wide_t delta;
    wide_t product;
    wide_t result;
    coeff = tmq_recip_coeff_pkg::COEFF[operand[15:12]];
    delta = unsigned_value(64'(operand[11:0]));
    product = (unsigned_value(64'(coeff.c1)) <<< tmq_recip_coeff_pkg::SHIFT_A) -
        unsigned_value(64'(coeff.c2)) * delta;
    product = (product * delta) >>> tmq_recip_coeff_pkg::SHIFT_B;
    result = (unsigned_value(64'(coeff.c0)) - product) >>> 1;
    return result[RECIP_W-1:0];
  endfunction

  // Fair value offset above the best bid

  function automatic fair_t model_fair(book_t book, record_t record);
    fair_t fair;
    wide_t numerator;
    wide_t denominator;
    wide_t spread;
    wide_t product;
    wide_t bid_volume;
    wide_t ask_volume;
    int zeros;
    fair = '0;

    bid_volume = 4 * unsigned_value(64'(book.bid[0].quantity)) +
        2 * unsigned_value(64'(book.bid[1].quantity)) + unsigned_value(64'(book.bid[2].quantity));
    ask_volume = 4 * unsigned_value(64'(book.ask[0].quantity)) +
        2 * unsigned_value(64'(book.ask[1].quantity)) + unsigned_value(64'(book.ask[2].quantity));

    // Select numerator and denominator
    case (record.source)
      SOURCE_MICRO1: begin
        numerator   = unsigned_value(64'(book.bid[0].quantity));
        denominator = numerator + unsigned_value(64'(book.ask[0].quantity));
      end
      SOURCE_MICRO3: begin
        numerator   = bid_volume;
        denominator = bid_volume + ask_volume;
      end
      default: begin
        numerator   = 1;
        denominator = 2;
      end
    endcase
    fair.denominator = 36'(denominator);

    fair.fair = (book.bid[0].quantity != 0) && (book.ask[0].quantity != 0)
        && (book.bid[0].price <= book.ask[0].price) && (denominator != 0);
    if (!fair.fair) return fair;

    // Normalize to 1.f by leading-zero count
    zeros = 0;
    while (((denominator <<< zeros) & (ONE <<< 35)) == 0) zeros++;
    fair.operand = FRAC_W'(((denominator <<< zeros) >>> 19) & 'hFFFF);
    fair.numerator = RECIP_W'(((numerator <<< zeros) >>> 19) & 'h1FFFF);
    fair.recip = (record.source == SOURCE_MICRO1 || record.source == SOURCE_MICRO3) ?
        model_recip(fair.operand) : RECIP_W'(65536);

    // Scale the spread and clamp the weight to one
    spread = unsigned_value(64'(book.ask[0].price)) - unsigned_value(64'(book.bid[0].price));
    product = (spread * unsigned_value(64'(fair.numerator)) * unsigned_value(64'(fair.recip))) >>>
        FRAC_W;
    fair.offset = FV_W'(wide_min(spread <<< FRAC_W, product));
    return fair;
  endfunction

  // Band of a price

  function automatic int model_band(record_t record, wide_t price);
    int band;
    band = 0;
    for (int b = 1; b < int'(record.band_count) && b < BANDS; b++) begin
      if (price >= unsigned_value(64'(record.band_edge[b-1]))) band = b;
    end
    return band;
  endfunction

  function automatic logic model_on_grid(record_t record, logic [PRICE_W-1:0] price);
    wide_t tick;
    tick = unsigned_value(64'(record.tick[model_band(record, unsigned_value(64'(price)))]));
    return (tick != 0) && (unsigned_value(64'(price)) % tick == 0);
  endfunction

  // Desired bid and ask for a book, a record and a position snapshot

  function automatic quote_t model_quote(book_t book, record_t record,
                                         logic signed [QTY_W-1:0] position);
    quote_t quote;
    derived_t derived;
    fair_t fair;
    wide_t pos;
    wide_t magnitude;
    wide_t shift;
    wide_t half;
    wide_t reservation;
    wide_t bid_raw;
    wide_t ask_raw;
    wide_t bid_size;
    wide_t ask_size;
    wide_t lot;
    wide_t best_bid;
    wide_t best_ask;
    wide_t ask_floor;
    wide_t bid_clamped;
    wide_t ask_clamped;
    wide_t bid_tick;
    wide_t ask_tick;
    wide_t bid_price;
    wide_t ask_price;
    wide_t collar;
    wide_t touch;
    logic bid_allowed;
    logic ask_allowed;
    logic reduce;
    mode_e mode;
    quote = '0;
    derived = model_derive(record);
    fair = model_fair(book, record);
    quote.fair = fair.fair;
    quote.mode_off = (record.mode == MODE_OFF);
    if (!derived.valid) return quote;

    best_bid = unsigned_value(64'(book.bid[0].price));
    best_ask = unsigned_value(64'(book.ask[0].price));

    // Shift the reservation price and widen the half-spread
    pos = signed_value(position);
    magnitude = wide_abs(pos);
    shift = floor_div(pos * unsigned_value(64'(derived.skew_factor)), Q16);
    half = unsigned_value(64'(record.half_spread)) +
        floor_div(magnitude * unsigned_value(64'(derived.widen_factor)), Q16);
    reservation = (best_bid <<< FRAC_W) + unsigned_value(64'(fair.offset)) - shift;
    bid_raw = wide_min(wide_max(floor_div(reservation - half, Q16), 0), ONE <<< 32);
    ask_raw = wide_min(wide_max(ceil_div(reservation + half, Q16), 0), ONE <<< 32);
    quote.bid_raw = RAW_W'(bid_raw);
    quote.ask_raw = RAW_W'(ask_raw);

    // Pick the effective mode and the allowed sides
    mode = record.mode;
    if (mode != MODE_OFF && magnitude > unsigned_value(64'(record.soft_limit))) begin
      mode = MODE_REDUCE_ONLY;
    end
    reduce = (mode == MODE_REDUCE_ONLY);
    case (mode)
      MODE_TWO_SIDED: {bid_allowed, ask_allowed} = 2'b11;
      MODE_BID_ONLY: {bid_allowed, ask_allowed} = 2'b10;
      MODE_ASK_ONLY: {bid_allowed, ask_allowed} = 2'b01;
      MODE_REDUCE_ONLY: {bid_allowed, ask_allowed} = {pos < 0, pos > 0};
      default: {bid_allowed, ask_allowed} = 2'b00;
    endcase

    // Cap the sizes and round them to the lot
    bid_size = wide_min(unsigned_value(64'(record.base_size)),
                        unsigned_value(64'(record.hard_limit)) - pos);
    ask_size = wide_min(unsigned_value(64'(record.base_size)),
                        unsigned_value(64'(record.hard_limit)) + pos);
    if (reduce) begin
      bid_size = wide_min(bid_size, magnitude);
      ask_size = wide_min(ask_size, magnitude);
    end
    lot = unsigned_value(64'(record.lot));
    bid_size = (bid_size > 0) ? (bid_size / lot) * lot : 0;
    ask_size = (ask_size > 0) ? (ask_size / lot) * lot : 0;

    // Apply the minimum spread and the post-only clamp
    ask_floor = wide_max(ask_raw, bid_raw + 1);
    bid_clamped = wide_min(bid_raw, best_ask - 1);
    ask_clamped = wide_max(ask_floor, best_bid + 1);

    // Round to the tick of each price's band. True division gives the quotient that the engine
    // reaches with tick_m and one correction, because (p * tick_m) >> 32 is floor(p / tick) or
    // one less for every p below 2^32. The same holds for the lot and lot_m above.
    bid_tick = unsigned_value(64'(record.tick[model_band(record, bid_clamped)]));
    ask_tick = unsigned_value(64'(record.tick[model_band(record, ask_clamped)]));
    bid_price = floor_div(bid_clamped, bid_tick) * bid_tick;
    ask_price = ceil_div(ask_clamped, ask_tick) * ask_tick;

    // Pull sides out of range or outside the collar
    collar = unsigned_value(64'(record.collar));
    touch = best_bid + best_ask;
    if (bid_price < 1 || bid_price > PRICE_MAX) bid_allowed = 1'b0;
    if (ask_price < 1 || ask_price > PRICE_MAX) ask_allowed = 1'b0;
    if (collar != 0 && wide_abs(2 * bid_price - touch) > 2 * collar) bid_allowed = 1'b0;
    if (collar != 0 && wide_abs(2 * ask_price - touch) > 2 * collar) ask_allowed = 1'b0;

    quote.bid.enable = fair.fair && bid_allowed && (bid_size > 0);
    quote.ask.enable = fair.fair && ask_allowed && (ask_size > 0);
    if (quote.bid.enable) begin
      quote.bid.price = PRICE_W'(bid_price);
      quote.bid.size  = QTY_W'(bid_size);
    end
    if (quote.ask.enable) begin
      quote.ask.price = PRICE_W'(ask_price);
      quote.ask.size  = QTY_W'(ask_size);
    end
    return quote;
  endfunction

  // Position after a fill, saturating

  function automatic logic signed [QTY_W-1:0] model_add_position(logic signed [QTY_W-1:0] position,
                                                                 logic signed [QTY_W-1:0] quantity);
    wide_t sum;
    sum = signed_value(position) + signed_value(quantity);
    if (sum > signed_value(32'sh7FFF_FFFF)) return 32'sh7FFF_FFFF;
    if (sum < signed_value(32'sh8000_0000)) return 32'sh8000_0000;
    return QTY_W'(sum);
  endfunction

  // Sequence verdict against the last accepted sequence number

  function automatic seq_verdict_t model_sequence(logic seen, logic [SEQ_W-1:0] last,
                                                  logic [SEQ_W-1:0] sequence_number);
    seq_verdict_t verdict;
    logic signed [SEQ_W-1:0] difference;
    verdict = '0;
    if (!seen) return verdict;
    difference = sequence_number - last;
    verdict.stale = (difference <= 0);
    verdict.gap = (difference > 1);
    return verdict;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
