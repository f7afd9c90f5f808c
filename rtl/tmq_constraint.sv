// Tick and constraint

module tmq_constraint
  import tmq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input  logic                    clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input  logic                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  inv_t                    inv_i,
    output logic                    slice_read_o,
    output logic        [INSTR_W:0] slice_addr_o,
    input  cons_slice_t             slice_i,
    output cons_t                   cons_o
);

  // Price width of the datapath, reduced only in formal proofs
  localparam int unsigned PB = CFG.price_bits;
  localparam int unsigned LOW = PB / 2;
  localparam int unsigned COLLAR_W = PB + 4;
  localparam logic [PRICE_W:0] RAW_LIMIT = (PRICE_W + 1)'(1) << PB;

  typedef logic [PB-1:0] price_t;
  typedef logic [3:0][PB:0] quotient_products_t;
  typedef logic [2:0][PB-1:0] back_products_t;

  // Fields that travel unchanged from inv_t to cons_t
  typedef struct packed {
    ctx_t             ctx;
    logic             fair;
    logic             mode_off;
    logic             bid_enable;
    logic             ask_enable;
    logic [QTY_W-1:0] bid_size;
    logic [QTY_W-1:0] ask_size;
  } carry_t;

  typedef struct packed {
    logic                       on;
    logic signed [COLLAR_W-1:0] high;
    logic signed [COLLAR_W-1:0] low;
  } collar_t;

  // Stage 12, spread and post-only clamps
  typedef struct packed {
    carry_t      carry;
    price_t      bid_value;
    price_t      ask_value;
    logic [PB:0] ask_price;
    logic [PB:0] touch_sum;
  } s12_t;

  // Stage 13, band, tick and collar bounds
  typedef struct packed {
    carry_t      carry;
    collar_t     collar;
    price_t      bid_value;
    price_t      ask_value;
    price_t      bid_tick;
    price_t      ask_tick;
    logic [PB:0] bid_m;
    logic [PB:0] ask_m;
  } s13_t;

  // Stage 14, value times tick_m products
  typedef struct packed {
    carry_t             carry;
    collar_t            collar;
    price_t             bid_value;
    price_t             ask_value;
    price_t             bid_tick;
    price_t             ask_tick;
    quotient_products_t bid_products;
    quotient_products_t ask_products;
  } s14_t;

  // Stage 15, quotients
  typedef struct packed {
    carry_t  carry;
    collar_t collar;
    price_t  bid_value;
    price_t  ask_value;
    price_t  bid_tick;
    price_t  ask_tick;
    price_t  bid_quotient;
    price_t  ask_quotient;
  } s15_t;

  // Stage 16, quotient times tick products
  typedef struct packed {
    carry_t         carry;
    collar_t        collar;
    price_t         bid_value;
    price_t         ask_value;
    price_t         bid_tick;
    price_t         ask_tick;
    back_products_t bid_products;
    back_products_t ask_products;
  } s16_t;

  // Stage 17, prices on the grid
  typedef struct packed {
    carry_t      carry;
    collar_t     collar;
    price_t      bid_tick;
    price_t      ask_tick;
    logic [PB:0] bid_price;
    logic [PB:0] ask_price;
  } s17_t;

  // Band of a price, the highest enabled band whose lower edge it reaches
  function automatic logic [1:0] band_of(input logic [PB:0] price, input logic [1:0] band_last,
                                         input logic [BANDS-2:0][PRICE_W-1:0] band_edge);
    logic [1:0] band;
    band = '0;
    for (int unsigned b = 1; b < BANDS; b++) begin
      if ((b <= int'(band_last)) && (price >= {1'b0, band_edge[b-1][PB-1:0]})) begin
        band = 2'(b);
      end
    end
    return band;
  endfunction

  function automatic quotient_products_t quotient_products(input price_t value,
                                                           input logic [PB:0] m);
    quotient_products_t products;
    products[3] = (PB + 1)'(value[PB-1:LOW] * m[PB:LOW]);
    products[2] = (PB + 1)'(value[PB-1:LOW] * m[LOW-1:0]);
    products[1] = (PB + 1)'(value[LOW-1:0] * m[PB:LOW]);
    products[0] = (PB + 1)'(value[LOW-1:0] * m[LOW-1:0]);
    return products;
  endfunction

  function automatic price_t quotient_sum(input quotient_products_t products);
    // The low word only carries into the quotient
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PB*2:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    total = ((PB * 2 + 1)'(products[3]) << (LOW * 2))
        + (((PB * 2 + 1)'(products[2]) + (PB * 2 + 1)'(products[1])) << LOW)
        + (PB * 2 + 1)'(products[0]);
    return total[PB*2-1:PB];
  endfunction

  // The high-by-high product is left out because quotient times tick never exceeds the value
  function automatic back_products_t back_products(input price_t quotient, input price_t tick);
    back_products_t products;
    products[2] = PB'(quotient[PB-1:LOW] * tick[LOW-1:0]);
    products[1] = PB'(quotient[LOW-1:0] * tick[PB-1:LOW]);
    products[0] = PB'(quotient[LOW-1:0] * tick[LOW-1:0]);
    return products;
  endfunction

  // Round down, or up when the value is the price less one, with one correction step
  function automatic logic [PB:0] grid_price(input price_t value, input price_t tick,
                                             input back_products_t products, input logic up);
    logic [PB+1:0] multiple;
    logic signed [PB+2:0] excess;
    logic [PB+1:0] low;
    logic [PB+1:0] high;
    multiple = (PB + 2)'(products[0]) + (((PB + 2)'(products[2]) + (PB + 2)'(products[1])) << LOW);
    excess = $signed({1'b0, (PB + 2)'(value)}) - $signed({1'b0, multiple}) -
        $signed({1'b0, (PB + 2)'(tick)});
    low = up ? multiple + (PB + 2)'(tick) : multiple;
    high = up ? multiple + ((PB + 2)'(tick) << 1) : multiple + (PB + 2)'(tick);
    return (PB + 1)'((excess >= 0) ? high : low);
  endfunction

  function automatic logic pulled(input logic [PB:0] price, input collar_t collar);
    logic signed [COLLAR_W-1:0] doubled;
    doubled = $signed({2'b00, price, 1'b0});
    return (price == '0) || price[PB]
        || (collar.on && ((doubled > collar.high) || (doubled < collar.low)));
  endfunction

  carry_t carry_in;
  s12_t   s12_d;
  s12_t   s12_q;
  s13_t   s13_d;
  s13_t   s13_q;
  s14_t   s14_d;
  s14_t   s14_q;
  s15_t   s15_d;
  s15_t   s15_q;
  s16_t   s16_d;
  s16_t   s16_q;
  s17_t   s17_d;
  s17_t   s17_q;
  cons_t  s18_d;
  cons_t  s18_q;

  // Check the reduced width at elaboration
  if ((PB % 2 != 0) || (PB > PRICE_W) || (PB < 4)) begin : g_price_bits_check
    $error("price_bits must be even and between 4 and 32");
  end

  // Read the slice with the update address
  assign slice_read_o = inv_i.ctx.valid;
  assign slice_addr_o = {inv_i.ctx.bank, inv_i.ctx.instrument};

  assign carry_in = '{
          ctx: inv_i.ctx,
          fair: inv_i.fair,
          mode_off: inv_i.mode_off,
          bid_enable: inv_i.bid_enable,
          ask_enable: inv_i.ask_enable,
          bid_size: inv_i.bid_size,
          ask_size: inv_i.ask_size
      };

  // Clamp spread and touch in stage 12. The ask is carried both as its price, for the band
  // compare, and as its price less one, which rounds up as a floor plus one tick.
  always_comb begin
    logic [PB:0] bid_raw;
    logic [PB:0] ask_raw;
    price_t best_bid;
    price_t best_ask;

    bid_raw = inv_i.bid_raw[PB:0];
    ask_raw = inv_i.ask_raw[PB:0];
    best_bid = inv_i.ctx.best_bid[PB-1:0];
    best_ask = inv_i.ctx.best_ask[PB-1:0];

    s12_d = '0;
    s12_d.carry = carry_in;
    s12_d.touch_sum = {1'b0, best_bid} + {1'b0, best_ask};

    // Raise the ask above bid and touch
    if ((ask_raw > bid_raw) && (ask_raw > {1'b0, best_bid})) begin
      s12_d.ask_price = ask_raw;
      s12_d.ask_value = PB'(ask_raw - 1'b1);
    end else if (bid_raw >= {1'b0, best_bid}) begin
      s12_d.ask_price = bid_raw[PB] ? bid_raw : bid_raw + 1'b1;
      s12_d.ask_value = bid_raw[PB] ? '1 : bid_raw[PB-1:0];
    end else begin
      s12_d.ask_price = {1'b0, best_bid} + 1'b1;
      s12_d.ask_value = best_bid;
    end

    // Lower the bid below the touch
    if (bid_raw < {1'b0, best_ask}) begin
      s12_d.bid_value = bid_raw[PB-1:0];
    end else if (best_ask != '0) begin
      s12_d.bid_value = best_ask - 1'b1;
    end else begin
      s12_d.bid_value = '0;
    end
  end

  // Select bands in stage 13
  always_comb begin
    logic [ 1:0] bid_band;
    logic [ 1:0] ask_band;
    logic [PB:0] collar_span;

    bid_band          = band_of({1'b0, s12_q.bid_value}, slice_i.band_last, slice_i.band_edge);
    ask_band          = band_of(s12_q.ask_price, slice_i.band_last, slice_i.band_edge);
    collar_span       = {slice_i.collar[PB-1:0], 1'b0};

    s13_d             = '0;
    s13_d.carry       = s12_q.carry;
    s13_d.bid_value   = s12_q.bid_value;
    s13_d.ask_value   = s12_q.ask_value;
    s13_d.bid_tick    = slice_i.tick[bid_band][PB-1:0];
    s13_d.ask_tick    = slice_i.tick[ask_band][PB-1:0];
    s13_d.bid_m       = slice_i.tick_m[bid_band][PB:0];
    s13_d.ask_m       = slice_i.tick_m[ask_band][PB:0];
    s13_d.collar.on   = slice_i.collar[PB-1:0] != '0;
    s13_d.collar.high = $signed(COLLAR_W'(s12_q.touch_sum)) + $signed(COLLAR_W'(collar_span));
    s13_d.collar.low  = $signed(COLLAR_W'(s12_q.touch_sum)) - $signed(COLLAR_W'(collar_span));
  end

  // Multiply by tick_m in stage 14
  always_comb begin
    s14_d              = '0;
    s14_d.carry        = s13_q.carry;
    s14_d.collar       = s13_q.collar;
    s14_d.bid_value    = s13_q.bid_value;
    s14_d.ask_value    = s13_q.ask_value;
    s14_d.bid_tick     = s13_q.bid_tick;
    s14_d.ask_tick     = s13_q.ask_tick;
    s14_d.bid_products = quotient_products(s13_q.bid_value, s13_q.bid_m);
    s14_d.ask_products = quotient_products(s13_q.ask_value, s13_q.ask_m);
  end

  // Sum quotients in stage 15
  always_comb begin
    s15_d              = '0;
    s15_d.carry        = s14_q.carry;
    s15_d.collar       = s14_q.collar;
    s15_d.bid_value    = s14_q.bid_value;
    s15_d.ask_value    = s14_q.ask_value;
    s15_d.bid_tick     = s14_q.bid_tick;
    s15_d.ask_tick     = s14_q.ask_tick;
    s15_d.bid_quotient = quotient_sum(s14_q.bid_products);
    s15_d.ask_quotient = quotient_sum(s14_q.ask_products);
  end

  // Multiply back by the tick in stage 16
  always_comb begin
    s16_d              = '0;
    s16_d.carry        = s15_q.carry;
    s16_d.collar       = s15_q.collar;
    s16_d.bid_value    = s15_q.bid_value;
    s16_d.ask_value    = s15_q.ask_value;
    s16_d.bid_tick     = s15_q.bid_tick;
    s16_d.ask_tick     = s15_q.ask_tick;
    s16_d.bid_products = back_products(s15_q.bid_quotient, s15_q.bid_tick);
    s16_d.ask_products = back_products(s15_q.ask_quotient, s15_q.ask_tick);
  end

  // Correct and round in stage 17
  always_comb begin
    s17_d           = '0;
    s17_d.carry     = s16_q.carry;
    s17_d.collar    = s16_q.collar;
    s17_d.bid_tick  = s16_q.bid_tick;
    s17_d.ask_tick  = s16_q.ask_tick;
    s17_d.bid_price = grid_price(s16_q.bid_value, s16_q.bid_tick, s16_q.bid_products, 1'b0);
    s17_d.ask_price = grid_price(s16_q.ask_value, s16_q.ask_tick, s16_q.ask_products, 1'b1);
  end

  // Check range and collar in stage 18
  always_comb begin
    s18_d            = '0;
    s18_d.ctx        = s17_q.carry.ctx;
    s18_d.fair       = s17_q.carry.fair;
    s18_d.mode_off   = s17_q.carry.mode_off;
    s18_d.bid_enable = s17_q.carry.bid_enable && !pulled(s17_q.bid_price, s17_q.collar);
    s18_d.ask_enable = s17_q.carry.ask_enable && !pulled(s17_q.ask_price, s17_q.collar);
    if (s18_d.bid_enable) begin
      s18_d.bid_price = PRICE_W'(s17_q.bid_price[PB-1:0]);
      s18_d.bid_size  = s17_q.carry.bid_size;
    end
    if (s18_d.ask_enable) begin
      s18_d.ask_price = PRICE_W'(s17_q.ask_price[PB-1:0]);
      s18_d.ask_size  = s17_q.carry.ask_size;
    end
  end

  // Register every stage
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s12_q <= '0;
      s13_q <= '0;
      s14_q <= '0;
      s15_q <= '0;
      s16_q <= '0;
      s17_q <= '0;
      s18_q <= '0;
    end else begin
      s12_q <= s12_d;
      s13_q <= s13_d;
      s14_q <= s14_d;
      s15_q <= s15_d;
      s16_q <= s16_d;
      s17_q <= s17_d;
      s18_q <= s18_d;
    end
  end

  assign cons_o = s18_q;

  // Assertions
`ifndef SYNTHESIS
  price_t         check_bid_tick;
  price_t         check_ask_tick;
  collar_t        check_collar;
  logic    [PB:0] check_bid_double;
  logic    [PB:0] check_ask_double;

  // Keep the band ticks and collar bounds beside the output register
  always_ff @(posedge clk) begin
    check_bid_tick <= s17_q.bid_tick;
    check_ask_tick <= s17_q.ask_tick;
    check_collar   <= s17_q.collar;
  end

  assign check_bid_double = {cons_o.bid_price[PB-1:0], 1'b0};
  assign check_ask_double = {cons_o.ask_price[PB-1:0], 1'b0};

  a_raw_in_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    inv_i.ctx.valid |-> inv_i.bid_raw <= RAW_W'(RAW_LIMIT) && inv_i.ask_raw <= RAW_W'(RAW_LIMIT));

  a_bid_on_grid :
  assert property (@(posedge clk) disable iff (!rst_ni)
    cons_o.bid_enable |-> (cons_o.bid_price % PRICE_W'(check_bid_tick)) == '0);

  a_ask_on_grid :
  assert property (@(posedge clk) disable iff (!rst_ni)
    cons_o.ask_enable |-> (cons_o.ask_price % PRICE_W'(check_ask_tick)) == '0);

  a_bid_post_only :
  assert property (@(posedge clk) disable iff (!rst_ni)
    cons_o.bid_enable |-> cons_o.bid_price < cons_o.ctx.best_ask);

  a_ask_post_only :
  assert property (@(posedge clk) disable iff (!rst_ni)
    cons_o.ask_enable |-> cons_o.ask_price > cons_o.ctx.best_bid);

  a_ordering :
  assert property (@(posedge clk) disable iff (!rst_ni)
    cons_o.bid_enable && cons_o.ask_enable
    |-> {1'b0, cons_o.ask_price} >= {1'b0, cons_o.bid_price} + (PRICE_W + 1)'(check_bid_tick));

  a_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (cons_o.bid_enable |-> cons_o.bid_price != '0) and (cons_o.ask_enable |-> cons_o.ask_price != '0));

  a_bid_collar :
  assert property (@(posedge clk) disable iff (!rst_ni)
    cons_o.bid_enable && check_collar.on
    |-> $signed(
      COLLAR_W'(check_bid_double)
  ) <= check_collar.high && $signed(
      COLLAR_W'(check_bid_double)
  ) >= check_collar.low);

  a_ask_collar :
  assert property (@(posedge clk) disable iff (!rst_ni)
    cons_o.ask_enable && check_collar.on
    |-> $signed(
      COLLAR_W'(check_ask_double)
  ) <= check_collar.high && $signed(
      COLLAR_W'(check_ask_double)
  ) >= check_collar.low);

  a_enable_has_size :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (cons_o.bid_enable |-> cons_o.bid_size != '0) and (cons_o.ask_enable |-> cons_o.ask_size != '0));
`endif

endmodule
