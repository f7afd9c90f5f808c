// Fair value

module tmq_fairvalue
  import tmq_pkg::*;
#(
    // Sizes do not reach fair value, which keeps the common parameter list
    /* verilator lint_off UNUSEDPARAM */
    parameter cfg_t CFG = CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                    clk,
    // The assertions sample the reset on the clock to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  upd_t                    upd_i,
    // Only the stale bit is carried, the gap is counted by ingress
    /* verilator lint_off UNUSEDSIGNAL */
    input  verdict_t                verdict_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    slice_read_o,
    output logic      [  INSTR_W:0] slice_addr_o,
    input  fv_slice_t               slice_i,
    output logic                    recip_valid_o,
    output logic      [ FRAC_W-1:0] recip_operand_o,
    input  logic      [RECIP_W-1:0] recip_result_i,
    output fv_t                     fv_o
);

  localparam int unsigned DEN_W = QTY_W + 4;
  localparam int unsigned LEVEL1_W = QTY_W + 1;
  localparam int unsigned DEPTH_W = QTY_W + 3;
  localparam int unsigned SPREAD_W = PRICE_W;
  localparam int unsigned LZ_W = $clog2(DEN_W + 1);
  localparam int unsigned WEIGHT_W = FRAC_W + 1;
  localparam int unsigned NUM_LOW_W = WEIGHT_W / 2;
  localparam int unsigned NUM_HIGH_W = WEIGHT_W - NUM_LOW_W;
  localparam int unsigned SPAN_LOW_W = SPREAD_W + NUM_LOW_W;
  localparam int unsigned SPAN_HIGH_W = SPREAD_W + NUM_HIGH_W;
  localparam int unsigned SPAN_W = SPREAD_W + WEIGHT_W;
  localparam int unsigned R_LOW_W = RECIP_W / 2;
  localparam int unsigned R_HIGH_W = RECIP_W - R_LOW_W;
  localparam int unsigned PRODUCT_LOW_W = SPAN_W + R_LOW_W;
  localparam int unsigned PRODUCT_HIGH_W = SPAN_W + R_HIGH_W;
  localparam int unsigned PRODUCT_W = SPAN_W + RECIP_W;
  localparam int unsigned CLAMP_W = WEIGHT_W + RECIP_W;

  localparam logic [RECIP_W-1:0] RECIP_ONE = RECIP_W'(1) << FRAC_W;

  // Control pipeline, reset
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic valid_s7;
  logic valid_s8;
  logic valid_s9;
  logic fair_s3;
  logic fair_s4;
  logic fair_s5;
  logic fair_s6;
  logic fair_s7;
  logic fair_s8;
  logic fair_s9;

  // Stage 2
  logic bid_present;
  logic ask_present;
  logic [SPREAD_W:0] spread_full;
  logic [DEN_W-1:0] depth_sum;
  logic [QTY_W-1:0] bid_qty1;
  logic [QTY_W-1:0] bid_qty2;
  logic [QTY_W-1:0] bid_qty3;
  logic [QTY_W-1:0] ask_qty1;
  logic [QTY_W-1:0] ask_qty2;
  logic [QTY_W-1:0] ask_qty3;

  ctx_t ctx_s2;
  logic present_s2;
  logic crossed_s2;
  logic [SPREAD_W-1:0] spread_s2;
  logic [QTY_W-1:0] bid_qty1_s2;
  logic [LEVEL1_W-1:0] level1_sum_s2;
  logic [DEPTH_W-1:0] depth_bid_s2;
  logic [DEN_W-1:0] depth_sum_s2;

  // Stage 3
  logic mid;
  logic [DEN_W-1:0] numerator;
  logic [DEN_W-1:0] denominator;
  logic [LZ_W-1:0] leading_zeros;
  logic denominator_zero;
  logic [DEN_W-1:0] numerator_norm;
  logic [DEN_W-1:0] denominator_norm;

  ctx_t ctx_s3;
  logic mid_s3;
  logic [SPREAD_W-1:0] spread_s3;
  logic [WEIGHT_W-1:0] weight_s3;

  // Stage 4 and 5
  ctx_t ctx_s4;
  ctx_t ctx_s5;
  logic mid_s4;
  logic mid_s5;
  logic [SPREAD_W-1:0] spread_s4;
  logic [SPREAD_W-1:0] spread_s5;
  logic [WEIGHT_W-1:0] weight_s4;
  logic [WEIGHT_W-1:0] weight_s5;
  logic [SPAN_LOW_W-1:0] span_low;
  logic [SPAN_HIGH_W-1:0] span_high;
  logic [SPAN_LOW_W-1:0] span_low_s4;
  logic [SPAN_HIGH_W-1:0] span_high_s4;
  logic [SPAN_W-1:0] span_s5;

  // Stage 6 and 7
  ctx_t ctx_s6;
  ctx_t ctx_s7;
  logic mid_s6;
  logic mid_s7;
  logic [SPREAD_W-1:0] spread_s6;
  logic [SPREAD_W-1:0] spread_s7;
  logic [WEIGHT_W-1:0] weight_s6;
  logic [WEIGHT_W-1:0] weight_s7;
  logic [SPAN_W-1:0] span_s6;
  logic [SPAN_W-1:0] span_s7;

  // Stage 8
  logic [RECIP_W-1:0] recip;
  logic [CLAMP_W-1:0] unity;
  ctx_t ctx_s8;
  logic [SPREAD_W-1:0] spread_s8;
  logic clamp_s8;
  logic [PRODUCT_LOW_W-1:0] product_low;
  logic [PRODUCT_HIGH_W-1:0] product_high;
  logic [PRODUCT_LOW_W-1:0] product_low_s8;
  logic [PRODUCT_HIGH_W-1:0] product_high_s8;

  // Stage 9
  logic [PRODUCT_W-1:0] product;
  logic [FV_W-1:0] offset;
  ctx_t ctx_s9;
  logic [FV_W-1:0] offset_s9;

  // Control pipeline
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
      valid_s9 <= 1'b0;
      fair_s3  <= 1'b0;
      fair_s4  <= 1'b0;
      fair_s5  <= 1'b0;
      fair_s6  <= 1'b0;
      fair_s7  <= 1'b0;
      fair_s8  <= 1'b0;
      fair_s9  <= 1'b0;
    end else begin
      valid_s2 <= upd_i.ctx.valid;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
      valid_s8 <= valid_s7;
      valid_s9 <= valid_s8;
      fair_s3  <= valid_s2 && present_s2 && !crossed_s2 && !denominator_zero;
      fair_s4  <= fair_s3;
      fair_s5  <= fair_s4;
      fair_s6  <= fair_s5;
      fair_s7  <= fair_s6;
      fair_s8  <= fair_s7;
      fair_s9  <= fair_s8;
    end
  end

  // Stage 2: read the slice
  assign slice_read_o = upd_i.ctx.valid;
  assign slice_addr_o = {upd_i.ctx.bank, upd_i.ctx.instrument};

  // Stage 2: presence, spread and level sums
  assign bid_qty1 = upd_i.bid[0].quantity;
  assign bid_qty2 = upd_i.bid[1].quantity;
  assign bid_qty3 = upd_i.bid[2].quantity;
  assign ask_qty1 = upd_i.ask[0].quantity;
  assign ask_qty2 = upd_i.ask[1].quantity;
  assign ask_qty3 = upd_i.ask[2].quantity;

  assign bid_present = (bid_qty1 != '0);
  assign ask_present = (ask_qty1 != '0);
  assign spread_full = {1'b0, upd_i.ask[0].price} - {1'b0, upd_i.bid[0].price};

  // Sum all six terms in one adder tree rather than adding the two side depths
  assign depth_sum = DEN_W'({bid_qty1, 2'b00}) + DEN_W'({ask_qty1, 2'b00})
      + DEN_W'({bid_qty2, 1'b0}) + DEN_W'({ask_qty2, 1'b0})
      + DEN_W'(bid_qty3) + DEN_W'(ask_qty3);

  always_ff @(posedge clk) begin
    ctx_s2 <= upd_i.ctx;
    ctx_s2.best_bid <= upd_i.bid[0].price;
    ctx_s2.best_ask <= upd_i.ask[0].price;
    present_s2 <= bid_present && ask_present;
    crossed_s2 <= spread_full[SPREAD_W];
    spread_s2 <= spread_full[SPREAD_W-1:0];
    bid_qty1_s2 <= bid_qty1;
    level1_sum_s2 <= LEVEL1_W'(bid_qty1) + LEVEL1_W'(ask_qty1);
    depth_bid_s2 <= {bid_qty1, 2'b00} + DEPTH_W'({bid_qty2, 1'b0}) + DEPTH_W'(bid_qty3);
    depth_sum_s2 <= depth_sum;
  end

  // Stage 3: select the source
  always_comb begin
    unique case (slice_i.source)
      SOURCE_MICRO1: begin
        mid         = 1'b0;
        numerator   = DEN_W'(bid_qty1_s2);
        denominator = DEN_W'(level1_sum_s2);
      end
      SOURCE_MICRO3: begin
        mid         = 1'b0;
        numerator   = DEN_W'(depth_bid_s2);
        denominator = depth_sum_s2;
      end
      default: begin
        mid         = 1'b1;
        numerator   = DEN_W'(1);
        denominator = DEN_W'(2);
      end
    endcase
  end

  // Stage 3: normalize numerator and denominator together
  tmq_lzc #(
      .WIDTH(DEN_W)
  ) u_lzc (
      .value_i(denominator),
      .count_o(leading_zeros),
      .zero_o (denominator_zero)
  );

  assign denominator_norm = denominator << leading_zeros;
  assign numerator_norm   = numerator << leading_zeros;

  always_ff @(posedge clk) begin
    ctx_s3          <= ctx_s2;
    mid_s3          <= mid;
    spread_s3       <= spread_s2;
    weight_s3       <= WEIGHT_W'(numerator_norm >> (DEN_W - WEIGHT_W));
    recip_operand_o <= denominator_norm[DEN_W-2-:FRAC_W];
  end

  assign recip_valid_o = valid_s3;

  // Stage 4: spread times weight, two partial products
  assign span_low = SPAN_LOW_W'(spread_s3) * SPAN_LOW_W'(weight_s3[NUM_LOW_W-1:0]);
  assign span_high = SPAN_HIGH_W'(spread_s3) * SPAN_HIGH_W'(weight_s3[WEIGHT_W-1:NUM_LOW_W]);

  always_ff @(posedge clk) begin
    ctx_s4 <= ctx_s3;
    ctx_s4.stale <= verdict_i.stale;
    mid_s4 <= mid_s3;
    spread_s4 <= spread_s3;
    weight_s4 <= weight_s3;
    span_low_s4 <= span_low;
    span_high_s4 <= span_high;
  end

  // Stage 5: sum the partial products
  always_ff @(posedge clk) begin
    ctx_s5    <= ctx_s4;
    mid_s5    <= mid_s4;
    spread_s5 <= spread_s4;
    weight_s5 <= weight_s4;
    span_s5   <= SPAN_W'(span_low_s4) + {span_high_s4, NUM_LOW_W'(0)};
  end

  // Stages 6 and 7: wait for the reciprocal
  always_ff @(posedge clk) begin
    ctx_s6    <= ctx_s5;
    mid_s6    <= mid_s5;
    spread_s6 <= spread_s5;
    weight_s6 <= weight_s5;
    span_s6   <= span_s5;
    ctx_s7    <= ctx_s6;
    mid_s7    <= mid_s6;
    spread_s7 <= spread_s6;
    weight_s7 <= weight_s6;
    span_s7   <= span_s6;
  end

  // Stage 8: times the reciprocal, two partial products
  assign recip = mid_s7 ? RECIP_ONE : recip_result_i;

  // The weight reaches one exactly when weight times reciprocal reaches 2^32, so the clamp
  // decision is taken here from the short product instead of comparing the long one.
  assign unity = CLAMP_W'(weight_s7) * CLAMP_W'(recip);

  assign product_low = PRODUCT_LOW_W'(span_s7) * PRODUCT_LOW_W'(recip[R_LOW_W-1:0]);
  assign product_high = PRODUCT_HIGH_W'(span_s7) * PRODUCT_HIGH_W'(recip[RECIP_W-1:R_LOW_W]);

  always_ff @(posedge clk) begin
    ctx_s8 <= ctx_s7;
    spread_s8 <= spread_s7;
    clamp_s8 <= (unity >= (CLAMP_W'(1) << (2 * FRAC_W)));
    product_low_s8 <= product_low;
    product_high_s8 <= product_high;
  end

  // Stage 9: sum, scale and clamp to the spread
  assign product = PRODUCT_W'(product_low_s8) + {product_high_s8, R_LOW_W'(0)};

  always_comb begin
    offset = FV_W'(product >> FRAC_W);
    if (clamp_s8) begin
      offset = {spread_s8, FRAC_W'(0)};
    end
    if (!fair_s8) begin
      offset = '0;
    end
  end

  always_ff @(posedge clk) begin
    ctx_s9    <= ctx_s8;
    offset_s9 <= offset;
  end

  always_comb begin
    fv_o           = '{ctx: ctx_s9, fair: fair_s9, offset: offset_s9};
    fv_o.ctx.valid = valid_s9;
  end

  // Assertions

  a_verdict_aligned :
  assert property (@(posedge clk) disable iff (!rst_ni) verdict_i.valid == valid_s3);

  a_numerator_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_s2 |-> numerator <= denominator);

  a_normalized :
  assert property (@(posedge clk) disable iff (!rst_ni)
    valid_s2 && !denominator_zero |-> denominator_norm[DEN_W-1]);

  a_offset_bound :
  assert property (@(posedge clk) disable iff (!rst_ni)
    valid_s8 |-> offset <= {spread_s8, FRAC_W'(0)});

  a_unfair_zero :
  assert property (@(posedge clk) disable iff (!rst_ni) !fv_o.fair |-> fv_o.offset == '0);

  a_fair_valid :
  assert property (@(posedge clk) disable iff (!rst_ni) fv_o.fair |-> fv_o.ctx.valid);

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_ni) fv_o.ctx.valid |-> !$isunknown(
      {fv_o.fair, fv_o.offset}
  ));

endmodule
