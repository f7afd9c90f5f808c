// Rate bucket

module tmq_risk_state_bucket
  import tmq_risk_pkg::*;
  import tmq_risk_state_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic               take_i,
    input logic               load_tokens_i,
    input logic               load_refill_i,
    input logic               load_burst_i,
    input logic [TOKEN_W-1:0] value_i,

    output logic [TOKEN_W-1:0] tokens_o
);

  // Signed width of the clamp limits, which may be negative or carry past 32 bits
  localparam int unsigned LIMIT_SUM_W = TOKEN_W + 2;

  logic        [    TOKEN_W-1:0] tokens_q;
  logic        [   REFILL_W-1:0] refill_q;
  logic        [    BURST_W-1:0] burst_q;
  logic signed [LIMIT_SUM_W-1:0] refill_less_q;
  logic signed [LIMIT_SUM_W-1:0] keep_limit_q;
  logic signed [LIMIT_SUM_W-1:0] take_limit_q;

  logic        [    TOKEN_W-1:0] ceiling;
  logic        [   REFILL_W-1:0] refill_new;
  logic        [    TOKEN_W-1:0] ceiling_new;
  logic signed [LIMIT_SUM_W-1:0] tokens_wide;
  logic        [    TOKEN_W-1:0] keep_sum;
  logic        [    TOKEN_W-1:0] take_sum;
  logic                          keep_full;
  logic                          take_full;
  logic        [    TOKEN_W-1:0] tokens_keep;
  logic        [    TOKEN_W-1:0] tokens_take;

  assign ceiling = {burst_q, {TOKEN_FRAC_W{1'b0}}};
  assign tokens_wide = $signed(LIMIT_SUM_W'(tokens_q));

  // Refill with and without a token taken. Comparing the count with limits prepared from the
  // burst and refill keeps the clamp beside the add instead of behind it.
  assign keep_sum = tokens_q + TOKEN_W'(refill_q);
  assign take_sum = tokens_q + TOKEN_W'(refill_less_q);
  assign keep_full = tokens_wide > keep_limit_q;
  assign take_full = tokens_wide > take_limit_q;
  assign tokens_keep = keep_full ? ceiling : keep_sum;
  assign tokens_take = take_full ? ceiling : take_sum;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q <= '0;
    end else if (load_tokens_i) begin
      tokens_q <= value_i;
    end else if (take_i) begin
      tokens_q <= tokens_take;
    end else begin
      tokens_q <= tokens_keep;
    end
  end

  // Load refill and burst and prepare the clamp limits
  assign refill_new  = load_refill_i ? value_i[REFILL_W-1:0] : refill_q;
  assign ceiling_new = load_burst_i ? {value_i[BURST_W-1:0], {TOKEN_FRAC_W{1'b0}}} : ceiling;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_q      <= '0;
      burst_q       <= '0;
      refill_less_q <= -$signed(LIMIT_SUM_W'(TOKEN));
      keep_limit_q  <= '0;
      take_limit_q  <= $signed(LIMIT_SUM_W'(TOKEN));
    end else if (load_refill_i || load_burst_i) begin
      refill_q <= refill_new;
      burst_q <= ceiling_new[TOKEN_W-1:TOKEN_FRAC_W];
      refill_less_q <= $signed(LIMIT_SUM_W'(refill_new)) - $signed(LIMIT_SUM_W'(TOKEN));
      keep_limit_q <= $signed(LIMIT_SUM_W'(ceiling_new)) - $signed(LIMIT_SUM_W'(refill_new));
      take_limit_q <= $signed(
          LIMIT_SUM_W'(ceiling_new)
      ) - $signed(
          LIMIT_SUM_W'(refill_new)
      ) + $signed(
          LIMIT_SUM_W'(TOKEN)
      );
    end
  end

  assign tokens_o = tokens_q;

  // A token is taken only when one is there
  assert property (@(posedge clk) disable iff (!rst_ni) take_i |-> tokens_q >= TOKEN)
  else $error("tmq_risk_state_bucket: token taken from an empty bucket");

  // One command or one take a cycle
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(
      {take_i, load_tokens_i, load_refill_i, load_burst_i}
  ))
  else $error("tmq_risk_state_bucket: bucket commands collide");

  // Prepared limits agree with refill and burst
  assert property (@(posedge clk) disable iff (!rst_ni) keep_limit_q == $signed(
      LIMIT_SUM_W'(ceiling)
  ) - $signed(
      LIMIT_SUM_W'(refill_q)
  ) && take_limit_q == keep_limit_q + $signed(
      LIMIT_SUM_W'(TOKEN)
  ) && refill_less_q == $signed(
      LIMIT_SUM_W'(refill_q)
  ) - $signed(
      LIMIT_SUM_W'(TOKEN)
  ))
  else $error("tmq_risk_state_bucket: clamp limits out of step");

  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(
      {take_i, load_tokens_i, load_refill_i, load_burst_i, tokens_q}
  ))
  else $error("tmq_risk_state_bucket: control or token count unknown");

endmodule
