// Piecewise-quadratic reciprocal

module tmq_recip
  import tmq_pkg::*;
#(
    // Sizes do not reach the reciprocal, which keeps the common parameter list
    /* verilator lint_off UNUSEDPARAM */
    parameter cfg_t CFG = CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic               clk,
    // The assertions sample the reset on the clock to disable themselves
    /* verilator lint_off SYNCASYNCNET */
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic               valid_i,
    input  logic [ FRAC_W-1:0] operand_i,
    output logic [RECIP_W-1:0] result_o
);

  import tmq_recip_coeff_pkg::SEG_W;
  import tmq_recip_coeff_pkg::DELTA_W;
  import tmq_recip_coeff_pkg::C0_W;
  import tmq_recip_coeff_pkg::C1_W;
  import tmq_recip_coeff_pkg::C2_W;
  import tmq_recip_coeff_pkg::SHIFT_A;
  import tmq_recip_coeff_pkg::SHIFT_B;
  import tmq_recip_coeff_pkg::COEFF;
  import tmq_recip_coeff_pkg::coeff_t;

  localparam int unsigned SLOPE_PART_W = C2_W + DELTA_W;
  localparam int unsigned SLOPE_W = C1_W + SHIFT_A;
  localparam int unsigned PRODUCT_W = SLOPE_W + DELTA_W;
  localparam int unsigned CORRECTION_W = PRODUCT_W - SHIFT_B;

  // c0 has one bit below the LSB of the result
  localparam int unsigned RESULT_SHIFT = C0_W - FRAC_W;

  logic [SEG_W-1:0] segment;
  logic [DELTA_W-1:0] delta;
  coeff_t entry;

  logic [3:0] valid_q;

  logic [C0_W-1:0] c0_s4;
  logic [C1_W-1:0] c1_s4;
  logic [SLOPE_PART_W-1:0] curve_s4;
  logic [DELTA_W-1:0] delta_s4;

  logic [C0_W-1:0] c0_s5;
  logic [SLOPE_W-1:0] slope_s5;
  logic [DELTA_W-1:0] delta_s5;

  // The bits below SHIFT_B are dropped by the evaluation rule
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [C0_W-1:0] c0_s6;
  logic [CORRECTION_W-1:0] correction_s6;

  logic [C0_W-1:0] difference;

  // Stage 4: table read and c2 times delta
  assign segment = operand_i[FRAC_W-1-:SEG_W];
  assign delta   = operand_i[DELTA_W-1:0];
  assign entry   = COEFF[segment];

  always_ff @(posedge clk) begin
    c0_s4    <= entry.c0;
    c1_s4    <= entry.c1;
    curve_s4 <= SLOPE_PART_W'(entry.c2) * SLOPE_PART_W'(delta);
    delta_s4 <= delta;
  end

  // Stage 5: slope at delta
  always_ff @(posedge clk) begin
    c0_s5    <= c0_s4;
    slope_s5 <= {c1_s4, SHIFT_A'(0)} - SLOPE_W'(curve_s4);
    delta_s5 <= delta_s4;
  end

  // Stage 6: slope times delta
  assign product = PRODUCT_W'(slope_s5) * PRODUCT_W'(delta_s5);

  always_ff @(posedge clk) begin
    c0_s6         <= c0_s5;
    correction_s6 <= product[PRODUCT_W-1:SHIFT_B];
  end

  // Stage 7: subtract from c0 and drop the half LSB
  assign difference = c0_s6 - C0_W'(correction_s6);

  always_ff @(posedge clk) begin
    result_o <= RECIP_W'(difference >> RESULT_SHIFT);
  end

  // Track valid for the checks
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], valid_i};
    end
  end

  // Assertions

  // The slope stays positive and the correction never exceeds c0.
  a_slope_positive :
  assert property (@(posedge clk) disable iff (!rst_ni)
    valid_q[0] |-> {c1_s4, SHIFT_A'(0)} > SLOPE_W'(curve_s4));

  a_correction_fits :
  assert property (@(posedge clk) disable iff (!rst_ni)
    valid_q[2] |-> C0_W'(correction_s6) <= c0_s6);

  a_result_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    valid_q[3] |-> result_o >= RECIP_W'(32767) && result_o <= RECIP_W'(65536));

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_ni) valid_q[3] |-> !$isunknown(result_o));

endmodule
