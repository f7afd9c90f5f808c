// Inventory and skew

module tmq_inventory
  import tmq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type fill_t = tmq_pkg::fill_t
) (
    input  logic                              clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input  logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                              init_active_i,
    input  logic        [         INIT_W-1:0] init_index_i,
    input  logic                              fill_valid_i,
    output logic                              fill_ready_o,
    input  fill_t                             fill_i,
    input  logic                              pos_cmd_valid_i,
    input  pos_cmd_t                          pos_cmd_i,
    output logic                              pos_read_valid_o,
    output logic signed [          QTY_W-1:0] pos_read_value_o,
    input  logic        [CFG.instruments-1:0] bank_select_i,
    output logic                              fill_slice_read_o,
    output logic        [          INSTR_W:0] fill_slice_addr_o,
    input  fill_slice_t                       fill_slice_i,
    output pull_evt_t                         pull_evt_o,
    // The book levels reach this unit only through the fair value
    /* verilator lint_off UNUSEDSIGNAL */
    input  upd_t                              upd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  fv_t                               fv_i,
    output logic                              slice_read_o,
    output logic        [          INSTR_W:0] slice_addr_o,
    input  inv_slice_t                        slice_i,
    output fill_evt_t                         fill_evt_o,
    output inv_t                              inv_o,
    output events_t                           events_o
);

  localparam int unsigned HALF = QTY_W / 2;
  localparam int unsigned CAP_W = QTY_W + 2;
  localparam int unsigned SHIFT_W = QTY_W + FRAC_W;
  localparam int unsigned SPREAD_W = QTY_W + FRAC_W + 1;
  localparam int unsigned SUM_W = RESV_W + 2;
  localparam int unsigned LOT_W = QTY_W + 3;
  localparam logic [SPREAD_W-1:0] CEIL_BIAS = SPREAD_W'((1 << FRAC_W) - 1);
  localparam logic [RAW_W-1:0] RAW_MAX = {1'b1, {(RAW_W - 1) {1'b0}}};

  // Stage 3, snapshot and slice
  typedef struct packed {
    logic                    valid;
    logic [PRICE_W-1:0]      best_bid;
    logic signed [QTY_W-1:0] position;
    logic [QTY_W-1:0]        magnitude;
    logic signed [CAP_W-1:0] bid_cap;
    logic signed [CAP_W-1:0] ask_cap;
    inv_slice_t              slice;
  } s3_t;

  // Stage 4, partial products, caps and mode
  typedef struct packed {
    logic                    valid;
    logic [PRICE_W-1:0]      best_bid;
    logic [QTY_W-1:0]        magnitude;
    logic signed [HALF*2:0]  skew_hh;
    logic signed [HALF*2:0]  skew_hl;
    logic [HALF*2-1:0]       skew_lh;
    logic [HALF*2-1:0]       skew_ll;
    logic [HALF*2-1:0]       widen_hh;
    logic [HALF*2-1:0]       widen_hl;
    logic [HALF*2-1:0]       widen_lh;
    logic [HALF*2-1:0]       widen_ll;
    logic signed [CAP_W-1:0] bid_size;
    logic signed [CAP_W-1:0] ask_size;
    logic                    reduce_cap;
    logic                    bid_allow;
    logic                    ask_allow;
    logic                    mode_off;
    logic [PRICE_W-1:0]      half_spread;
    logic [QTY_W-1:0]        lot;
    logic [M_W-1:0]          lot_m;
  } s4_t;

  // Stage 5, skew shift and widening
  typedef struct packed {
    logic                      valid;
    logic [PRICE_W-1:0]        best_bid;
    logic signed [SHIFT_W-1:0] shift;
    logic [SHIFT_W-1:0]        widen;
    logic [QTY_W-1:0]          bid_size;
    logic [QTY_W-1:0]          ask_size;
    logic                      bid_allow;
    logic                      ask_allow;
    logic                      mode_off;
    logic [PRICE_W-1:0]        half_spread;
    logic [QTY_W-1:0]          lot;
    logic [M_W-1:0]            lot_m;
  } s5_t;

  // Lot products, size times lot_m then quotient times lot
  typedef logic [3:0][HALF*2:0] quotient_products_t;
  typedef logic [2:0][HALF*2-1:0] back_products_t;

  // Stage 6, base price, half-spread and lot quotient products
  typedef struct packed {
    logic                     valid;
    logic signed [RESV_W-1:0] base;
    logic [SPREAD_W-1:0]      spread;
    logic [QTY_W-1:0]         bid_size;
    logic [QTY_W-1:0]         ask_size;
    quotient_products_t       bid_products;
    quotient_products_t       ask_products;
    logic                     bid_allow;
    logic                     ask_allow;
    logic                     mode_off;
    logic [QTY_W-1:0]         lot;
  } s6_t;

  // Stage 7, lot quotients
  typedef struct packed {
    logic                     valid;
    logic signed [RESV_W-1:0] base;
    logic [SPREAD_W-1:0]      spread;
    logic [SPREAD_W-1:0]      spread_ceil;
    logic [QTY_W-1:0]         bid_size;
    logic [QTY_W-1:0]         ask_size;
    logic [QTY_W-1:0]         bid_quotient;
    logic [QTY_W-1:0]         ask_quotient;
    logic                     bid_allow;
    logic                     ask_allow;
    logic                     mode_off;
    logic [QTY_W-1:0]         lot;
  } s7_t;

  // Stage 8, quotient times lot products
  typedef struct packed {
    logic                     valid;
    logic signed [RESV_W-1:0] base;
    logic [SPREAD_W-1:0]      spread;
    logic [SPREAD_W-1:0]      spread_ceil;
    logic [QTY_W-1:0]         bid_size;
    logic [QTY_W-1:0]         ask_size;
    back_products_t           bid_products;
    back_products_t           ask_products;
    logic                     bid_allow;
    logic                     ask_allow;
    logic                     mode_off;
    logic [QTY_W-1:0]         lot;
  } s8_t;

  // Stage 9, sizes rounded to the lot
  typedef struct packed {
    logic                     valid;
    logic signed [RESV_W-1:0] base;
    logic [SPREAD_W-1:0]      spread;
    logic [SPREAD_W-1:0]      spread_ceil;
    logic [QTY_W-1:0]         bid_size;
    logic [QTY_W-1:0]         ask_size;
    logic                     bid_allow;
    logic                     ask_allow;
    logic                     mode_off;
  } s9_t;

  // Stage 10, reservation price and enables
  typedef struct packed {
    ctx_t                     ctx;
    logic                     fair;
    logic                     mode_off;
    logic                     bid_enable;
    logic                     ask_enable;
    logic signed [RESV_W-1:0] reservation;
    logic [SPREAD_W-1:0]      spread;
    logic [SPREAD_W-1:0]      spread_ceil;
    logic [QTY_W-1:0]         bid_size;
    logic [QTY_W-1:0]         ask_size;
  } s10_t;

  function automatic quotient_products_t quotient_products(input logic [QTY_W-1:0] size,
                                                           input logic [M_W-1:0] lot_m);
    quotient_products_t products;
    products[3] = size[QTY_W-1:HALF] * lot_m[M_W-1:HALF];
    products[2] = (HALF * 2 + 1)'(size[QTY_W-1:HALF] * lot_m[HALF-1:0]);
    products[1] = size[HALF-1:0] * lot_m[M_W-1:HALF];
    products[0] = (HALF * 2 + 1)'(size[HALF-1:0] * lot_m[HALF-1:0]);
    return products;
  endfunction

  function automatic logic [QTY_W-1:0] quotient_sum(input quotient_products_t products);
    // The low word only carries into the quotient
    /* verilator lint_off UNUSEDSIGNAL */
    logic [QTY_W+M_W-1:0] total;
    /* verilator lint_on UNUSEDSIGNAL */
    total = ((QTY_W + M_W)'(products[3]) << (HALF * 2))
        + (((QTY_W + M_W)'(products[2]) + (QTY_W + M_W)'(products[1])) << HALF)
        + (QTY_W + M_W)'(products[0]);
    return total[QTY_W*2-1:QTY_W];
  endfunction

  // The high-by-high product is left out because quotient times lot never exceeds the size
  function automatic back_products_t back_products(input logic [QTY_W-1:0] quotient,
                                                   input logic [QTY_W-1:0] lot);
    back_products_t products;
    products[2] = quotient[QTY_W-1:HALF] * lot[HALF-1:0];
    products[1] = quotient[HALF-1:0] * lot[QTY_W-1:HALF];
    products[0] = quotient[HALF-1:0] * lot[HALF-1:0];
    return products;
  endfunction

  function automatic logic [QTY_W-1:0] lot_round(
      input logic [QTY_W-1:0] size, input logic [QTY_W-1:0] lot, input back_products_t products);
    logic [LOT_W-1:0] multiple;
    logic signed [LOT_W:0] excess;
    multiple = LOT_W'(products[0]) + ((LOT_W'(products[2]) + LOT_W'(products[1])) << HALF);
    excess = $signed({1'b0, LOT_W'(size)}) - $signed({1'b0, multiple}) -
        $signed({1'b0, LOT_W'(lot)});
    return (excess >= 0) ? QTY_W'(multiple + LOT_W'(lot)) : QTY_W'(multiple);
  endfunction

  // The fraction bits fall away in the floor
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RAW_W-1:0] raw_clamp(input logic signed [SUM_W-1:0] value);
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [SUM_W-FRAC_W-1:0] whole;
    logic        [       RAW_W-1:0] raw;
    whole = value[SUM_W-1:FRAC_W];
    if (whole < 0) begin
      raw = '0;
    end else if (whole > $signed((SUM_W - FRAC_W)'(RAW_MAX))) begin
      raw = RAW_MAX;
    end else begin
      raw = RAW_W'(whole);
    end
    return raw;
  endfunction

  logic                      valid_s2;
  logic        [PRICE_W-1:0] best_bid_s2;
  logic signed [  QTY_W-1:0] snapshot;

  s3_t                       s3_d;
  s3_t                       s3_q;
  s4_t                       s4_d;
  s4_t                       s4_q;
  s5_t                       s5_d;
  s5_t                       s5_q;
  s6_t                       s6_d;
  s6_t                       s6_q;
  s7_t                       s7_d;
  s7_t                       s7_q;
  s8_t                       s8_d;
  s8_t                       s8_q;
  s9_t                       s9_d;
  s9_t                       s9_q;
  s10_t                      s10_d;
  s10_t                      s10_q;
  inv_t                      s11_d;
  inv_t                      s11_q;

  // Fill path and position RAMs
  tmq_inventory_fill #(
      .CFG   (CFG),
      .fill_t(fill_t)
  ) u_fill (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .init_active_i    (init_active_i),
      .init_index_i     (init_index_i),
      .fill_valid_i     (fill_valid_i),
      .fill_ready_o     (fill_ready_o),
      .fill_i           (fill_i),
      .pos_cmd_valid_i  (pos_cmd_valid_i),
      .pos_cmd_i        (pos_cmd_i),
      .pos_read_valid_o (pos_read_valid_o),
      .pos_read_value_o (pos_read_value_o),
      .fill_evt_o       (fill_evt_o),
      .bank_select_i    (bank_select_i),
      .slice_read_o     (fill_slice_read_o),
      .slice_addr_o     (fill_slice_addr_o),
      .slice_i          (fill_slice_i),
      .pull_evt_o       (pull_evt_o),
      .snap_read_i      (upd_i.ctx.valid),
      .snap_instrument_i(upd_i.ctx.instrument),
      .snap_position_o  (snapshot)
  );

  assign events_o = '{fills: {1'b0, fill_evt_o.valid}, default: '0};

  // Read snapshot and slice in stage 2
  assign slice_read_o = upd_i.ctx.valid;
  assign slice_addr_o = {upd_i.ctx.bank, upd_i.ctx.instrument};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2    <= 1'b0;
      best_bid_s2 <= '0;
    end else begin
      valid_s2    <= upd_i.ctx.valid;
      best_bid_s2 <= upd_i.ctx.best_bid;
    end
  end

  // Take magnitude and caps in stage 3. Bubbles take a zero slice, so RAM contents that were never
  // written stay out of the datapath.
  always_comb begin
    logic signed [QTY_W-1:0] position;

    position       = valid_s2 ? snapshot : '0;
    s3_d           = '0;
    s3_d.valid     = valid_s2;
    s3_d.best_bid  = best_bid_s2;
    s3_d.position  = position;
    s3_d.slice     = valid_s2 ? slice_i : '0;
    s3_d.magnitude = position[QTY_W-1] ? QTY_W'(-position) : QTY_W'(position);
    s3_d.bid_cap   = $signed({2'b00, slice_i.hard_limit}) - CAP_W'(position);
    s3_d.ask_cap   = $signed({2'b00, slice_i.hard_limit}) + CAP_W'(position);
  end

  // Multiply and cap in stage 4
  always_comb begin
    logic signed [HALF:0] position_high;
    logic signed [HALF:0] skew_high;
    logic signed [HALF:0] skew_low;
    logic signed [CAP_W-1:0] base_size;
    mode_e mode;

    s4_d             = '0;
    s4_d.valid       = s3_q.valid;
    s4_d.best_bid    = s3_q.best_bid;
    s4_d.magnitude   = s3_q.magnitude;
    s4_d.half_spread = s3_q.slice.half_spread;
    s4_d.lot         = s3_q.slice.lot;
    s4_d.lot_m       = s3_q.slice.lot_m;

    // Split the signed position and the unsigned factors into halves
    position_high    = (HALF + 1)'($signed(s3_q.position[QTY_W-1:HALF]));
    skew_high        = $signed({1'b0, s3_q.slice.skew_factor[QTY_W-1:HALF]});
    skew_low         = $signed({1'b0, s3_q.slice.skew_factor[HALF-1:0]});
    s4_d.skew_hh     = (HALF * 2 + 1)'(position_high * skew_high);
    s4_d.skew_hl     = (HALF * 2 + 1)'(position_high * skew_low);
    s4_d.skew_lh     = s3_q.position[HALF-1:0] * s3_q.slice.skew_factor[QTY_W-1:HALF];
    s4_d.skew_ll     = s3_q.position[HALF-1:0] * s3_q.slice.skew_factor[HALF-1:0];
    s4_d.widen_hh    = s3_q.magnitude[QTY_W-1:HALF] * s3_q.slice.widen_factor[QTY_W-1:HALF];
    s4_d.widen_hl    = s3_q.magnitude[QTY_W-1:HALF] * s3_q.slice.widen_factor[HALF-1:0];
    s4_d.widen_lh    = s3_q.magnitude[HALF-1:0] * s3_q.slice.widen_factor[QTY_W-1:HALF];
    s4_d.widen_ll    = s3_q.magnitude[HALF-1:0] * s3_q.slice.widen_factor[HALF-1:0];

    // Cap the base size by the room left to the hard limit
    base_size        = $signed({2'b00, s3_q.slice.base_size});
    s4_d.bid_size    = ($signed(s3_q.bid_cap) < base_size) ? s3_q.bid_cap : base_size;
    s4_d.ask_size    = ($signed(s3_q.ask_cap) < base_size) ? s3_q.ask_cap : base_size;

    // Resolve the effective mode
    mode             = s3_q.slice.mode;
    s4_d.mode_off    = (mode == MODE_OFF);
    if ((mode != MODE_OFF) && (s3_q.magnitude > s3_q.slice.soft_limit)) begin
      mode = MODE_REDUCE_ONLY;
    end
    case (mode)
      MODE_TWO_SIDED: begin
        s4_d.bid_allow = 1'b1;
        s4_d.ask_allow = 1'b1;
      end
      MODE_BID_ONLY: begin
        s4_d.bid_allow = 1'b1;
      end
      MODE_ASK_ONLY: begin
        s4_d.ask_allow = 1'b1;
      end
      MODE_REDUCE_ONLY: begin
        s4_d.reduce_cap = 1'b1;
        s4_d.bid_allow  = $signed(s3_q.position) < 0;
        s4_d.ask_allow  = $signed(s3_q.position) > 0;
      end
      default: begin
        s4_d.bid_allow = 1'b0;
        s4_d.ask_allow = 1'b0;
      end
    endcase
  end

  // Sum the products in stage 5
  always_comb begin
    logic signed [CAP_W-1:0] magnitude;

    s5_d = '0;
    s5_d.valid = s4_q.valid;
    s5_d.best_bid = s4_q.best_bid;
    s5_d.bid_allow = s4_q.bid_allow;
    s5_d.ask_allow = s4_q.ask_allow;
    s5_d.mode_off = s4_q.mode_off;
    s5_d.half_spread = s4_q.half_spread;
    s5_d.lot = s4_q.lot;
    s5_d.lot_m = s4_q.lot_m;

    // Only the top half of the low product survives the shift by 16
    s5_d.shift = (SHIFT_W'($signed(s4_q.skew_hh)) <<< HALF) + SHIFT_W'($signed(s4_q.skew_hl)) +
        SHIFT_W'($signed({1'b0, s4_q.skew_lh})) +
        SHIFT_W'($signed({1'b0, s4_q.skew_ll[HALF*2-1:FRAC_W]}));
    s5_d.widen = (SHIFT_W'(s4_q.widen_hh) << HALF) + SHIFT_W'(s4_q.widen_hl)
        + SHIFT_W'(s4_q.widen_lh) + SHIFT_W'(s4_q.widen_ll[HALF*2-1:FRAC_W]);

    // Keep a reducing side from flipping the position
    magnitude = $signed({2'b00, s4_q.magnitude});
    if ($signed(s4_q.bid_size) <= 0) begin
      s5_d.bid_size = '0;
    end else if (s4_q.reduce_cap && (magnitude < $signed(s4_q.bid_size))) begin
      s5_d.bid_size = s4_q.magnitude;
    end else begin
      s5_d.bid_size = QTY_W'(s4_q.bid_size);
    end
    if ($signed(s4_q.ask_size) <= 0) begin
      s5_d.ask_size = '0;
    end else if (s4_q.reduce_cap && (magnitude < $signed(s4_q.ask_size))) begin
      s5_d.ask_size = s4_q.magnitude;
    end else begin
      s5_d.ask_size = QTY_W'(s4_q.ask_size);
    end
  end

  // Form base and spread in stage 6
  always_comb begin
    s6_d = '0;
    s6_d.valid = s5_q.valid;
    s6_d.bid_size = s5_q.bid_size;
    s6_d.ask_size = s5_q.ask_size;
    s6_d.bid_allow = s5_q.bid_allow;
    s6_d.ask_allow = s5_q.ask_allow;
    s6_d.mode_off = s5_q.mode_off;
    s6_d.lot = s5_q.lot;
    s6_d.base = $signed({3'b000, s5_q.best_bid, {FRAC_W{1'b0}}}) - RESV_W'($signed(s5_q.shift));
    s6_d.spread = SPREAD_W'(s5_q.widen) + SPREAD_W'(s5_q.half_spread);
    s6_d.bid_products = quotient_products(s5_q.bid_size, s5_q.lot_m);
    s6_d.ask_products = quotient_products(s5_q.ask_size, s5_q.lot_m);
  end

  // Sum lot quotients in stage 7
  always_comb begin
    s7_d              = '0;
    s7_d.valid        = s6_q.valid;
    s7_d.base         = s6_q.base;
    s7_d.spread       = s6_q.spread;
    s7_d.spread_ceil  = s6_q.spread + CEIL_BIAS;
    s7_d.bid_size     = s6_q.bid_size;
    s7_d.ask_size     = s6_q.ask_size;
    s7_d.bid_quotient = quotient_sum(s6_q.bid_products);
    s7_d.ask_quotient = quotient_sum(s6_q.ask_products);
    s7_d.bid_allow    = s6_q.bid_allow;
    s7_d.ask_allow    = s6_q.ask_allow;
    s7_d.mode_off     = s6_q.mode_off;
    s7_d.lot          = s6_q.lot;
  end

  // Multiply back by the lot in stage 8
  always_comb begin
    s8_d              = '0;
    s8_d.valid        = s7_q.valid;
    s8_d.base         = s7_q.base;
    s8_d.spread       = s7_q.spread;
    s8_d.spread_ceil  = s7_q.spread_ceil;
    s8_d.bid_size     = s7_q.bid_size;
    s8_d.ask_size     = s7_q.ask_size;
    s8_d.bid_products = back_products(s7_q.bid_quotient, s7_q.lot);
    s8_d.ask_products = back_products(s7_q.ask_quotient, s7_q.lot);
    s8_d.bid_allow    = s7_q.bid_allow;
    s8_d.ask_allow    = s7_q.ask_allow;
    s8_d.mode_off     = s7_q.mode_off;
    s8_d.lot          = s7_q.lot;
  end

  // Correct the lot rounding in stage 9
  always_comb begin
    s9_d             = '0;
    s9_d.valid       = s8_q.valid;
    s9_d.base        = s8_q.base;
    s9_d.spread      = s8_q.spread;
    s9_d.spread_ceil = s8_q.spread_ceil;
    s9_d.bid_size    = lot_round(s8_q.bid_size, s8_q.lot, s8_q.bid_products);
    s9_d.ask_size    = lot_round(s8_q.ask_size, s8_q.lot, s8_q.ask_products);
    s9_d.bid_allow   = s8_q.bid_allow;
    s9_d.ask_allow   = s8_q.ask_allow;
    s9_d.mode_off    = s8_q.mode_off;
  end

  // Add the fair value in stage 10
  always_comb begin
    logic live;

    live              = fv_i.ctx.valid && fv_i.fair;
    s10_d             = '0;
    s10_d.ctx         = fv_i.ctx;
    s10_d.fair        = fv_i.fair;
    s10_d.mode_off    = s9_q.mode_off;
    s10_d.reservation = s9_q.base + RESV_W'(fv_i.offset);
    s10_d.spread      = s9_q.spread;
    s10_d.spread_ceil = s9_q.spread_ceil;
    s10_d.bid_enable  = live && s9_q.bid_allow && (s9_q.bid_size != '0);
    s10_d.ask_enable  = live && s9_q.ask_allow && (s9_q.ask_size != '0);
    s10_d.bid_size    = s10_d.bid_enable ? s9_q.bid_size : '0;
    s10_d.ask_size    = s10_d.ask_enable ? s9_q.ask_size : '0;
  end

  // Round raw prices in stage 11
  always_comb begin
    s11_d            = '0;
    s11_d.ctx        = s10_q.ctx;
    s11_d.fair       = s10_q.fair;
    s11_d.mode_off   = s10_q.mode_off;
    s11_d.bid_enable = s10_q.bid_enable;
    s11_d.ask_enable = s10_q.ask_enable;
    s11_d.bid_size   = s10_q.bid_size;
    s11_d.ask_size   = s10_q.ask_size;
    s11_d.bid_raw    = raw_clamp(SUM_W'($signed(s10_q.reservation)) - SUM_W'(s10_q.spread));
    s11_d.ask_raw    = raw_clamp(SUM_W'($signed(s10_q.reservation)) + SUM_W'(s10_q.spread_ceil));
  end

  // Register every stage
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q  <= '0;
      s4_q  <= '0;
      s5_q  <= '0;
      s6_q  <= '0;
      s7_q  <= '0;
      s8_q  <= '0;
      s9_q  <= '0;
      s10_q <= '0;
      s11_q <= '0;
    end else begin
      s3_q  <= s3_d;
      s4_q  <= s4_d;
      s5_q  <= s5_d;
      s6_q  <= s6_d;
      s7_q  <= s7_d;
      s8_q  <= s8_d;
      s9_q  <= s9_d;
      s10_q <= s10_d;
      s11_q <= s11_d;
    end
  end

  assign inv_o = s11_q;

  // Assertions
`ifndef SYNTHESIS
  a_enable_has_size :
  assert property (@(posedge clk) disable iff (!rst_ni)
    (inv_o.bid_enable |-> inv_o.bid_size != '0) and (inv_o.ask_enable |-> inv_o.ask_size != '0));

  a_enable_needs_fair :
  assert property (@(posedge clk) disable iff (!rst_ni)
    inv_o.bid_enable || inv_o.ask_enable |-> inv_o.fair && inv_o.ctx.valid && !inv_o.mode_off);

  a_fair_value_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni) s9_q.valid == fv_i.ctx.valid)
  else $error("fair value and inventory pipelines out of step");

  a_raw_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    inv_o.ctx.valid |-> inv_o.bid_raw <= RAW_MAX && inv_o.ask_raw <= RAW_MAX);

  a_raw_order :
  assert property (@(posedge clk) disable iff (!rst_ni)
    inv_o.ctx.valid |-> inv_o.bid_raw <= inv_o.ask_raw);

`endif

endmodule
