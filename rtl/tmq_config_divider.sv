// Configuration divider

module tmq_config_divider
  import tmq_pkg::*;
#(
    // Taken for uniformity with the other unit modules, no size here depends on it
    // verilator lint_off UNUSEDPARAM
    parameter cfg_t CFG = CFG_DEFAULT,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned DIVIDEND_W = 48,
    parameter int unsigned DIVISOR_W = 32,
    localparam int unsigned STEP_W = $clog2(DIVIDEND_W + 1)
) (
    input  logic                  clk,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [DIVIDEND_W-1:0] dividend_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    input  logic [    STEP_W-1:0] steps_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic [DIVIDEND_W-1:0] quotient_o,
    output logic [ DIVISOR_W-1:0] remainder_o
);

  logic [DIVIDEND_W-1:0] dividend_q;
  logic [ DIVISOR_W-1:0] divisor_q;
  logic [DIVIDEND_W-1:0] quotient_q;
  logic [ DIVISOR_W-1:0] remainder_q;
  logic [    STEP_W-1:0] steps_q;
  logic                  done_q;

  logic [   DIVISOR_W:0] partial;
  logic [   DIVISOR_W:0] difference;
  logic                  quotient_bit;

  // Restoring step, one quotient bit
  assign partial = {remainder_q, dividend_q[DIVIDEND_W-1]};
  assign difference = partial - {1'b0, divisor_q};
  assign quotient_bit = !difference[DIVISOR_W];

  // Dividend arrives left-aligned, so steps_i bits are taken from its top
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dividend_q  <= '0;
      divisor_q   <= '0;
      quotient_q  <= '0;
      remainder_q <= '0;
      steps_q     <= '0;
      done_q      <= 1'b0;
    end else if (start_i) begin
      dividend_q  <= dividend_i;
      divisor_q   <= divisor_i;
      quotient_q  <= '0;
      remainder_q <= '0;
      steps_q     <= steps_i;
      done_q      <= 1'b0;
    end else if (steps_q != '0) begin
      dividend_q  <= dividend_q << 1;
      quotient_q  <= {quotient_q[DIVIDEND_W-2:0], quotient_bit};
      remainder_q <= quotient_bit ? difference[DIVISOR_W-1:0] : partial[DIVISOR_W-1:0];
      steps_q     <= steps_q - 1'b1;
      done_q      <= steps_q == STEP_W'(1);
    end else begin
      done_q <= 1'b0;
    end
  end

  assign busy_o = steps_q != '0;
  assign done_o = done_q;
  assign quotient_o = quotient_q;
  assign remainder_o = remainder_q;

  // Operand checks
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("tmq_config_divider: start while busy");

  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> divisor_i != '0)
  else $error("tmq_config_divider: zero divisor");

  assert property (@(posedge clk) disable iff (!rst_ni)
    start_i |-> steps_i != '0 && 32'(steps_i) <= DIVIDEND_W)
  else $error("tmq_config_divider: step count out of range");

  assert property (@(posedge clk) disable iff (!rst_ni) done_o |=> !done_o)
  else $error("tmq_config_divider: done longer than one cycle");

endmodule
