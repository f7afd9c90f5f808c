// Open notional and its releases

module tmq_risk_state_release
  import tmq_risk_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                  add_i,
    input logic [NOTIONAL_W-1:0] notional_i,

    input logic               release_i,
    input logic [PRICE_W-1:0] live_price_i,
    input logic [  QTY_W-1:0] live_release_i,
    input logic [PRICE_W-1:0] flight_price_i,
    input logic [ OPEN_W-1:0] flight_release_i,

    output logic [OPEN_NOTIONAL_W-1:0] open_notional_o
);

  localparam int unsigned HALF_W = 16;
  localparam int unsigned PARTIAL_W = 2 * HALF_W;
  localparam int unsigned PARTIALS = 4;

  // Operand, partial product, product and sum registers come after commit B, and the release
  // is due in G's update of cycle STAGE_COMMIT_B + RELEASE_DELAY - 1 after the event's issue.
  localparam int unsigned RELEASE_STAGES = 4;
  localparam int unsigned RELEASE_DUE = STAGE_COMMIT_B + RELEASE_DELAY - 1;
  localparam int unsigned PAD = RELEASE_DUE - STAGE_COMMIT_B - RELEASE_STAGES;

  // Operands
  logic                                      operand_valid_q;
  logic [        PRICE_W-1:0]                live_price_q;
  logic [          QTY_W-1:0]                live_quantity_q;
  logic [        PRICE_W-1:0]                flight_price_q;
  logic [         OPEN_W-1:0]                flight_quantity_q;

  // Partial products
  logic                                      partial_valid_q;
  logic [       PARTIALS-1:0][PARTIAL_W-1:0] live_partial_q;
  logic [       PARTIALS-1:0][PARTIAL_W-1:0] flight_partial_q;
  logic [        PRICE_W-1:0]                flight_top_q;

  // Products
  logic [      PRODUCT_W-1:0]                live_product;
  logic [        PRODUCT_W:0]                flight_product;
  logic                                      product_valid_q;
  logic [     NOTIONAL_W-1:0]                live_product_q;
  logic [     NOTIONAL_W-1:0]                flight_product_q;

  // Release sum and its delay
  logic                                      sum_valid_q;
  logic [      RELEASE_W-1:0]                release_q;
  logic                                      due_valid;
  logic [      RELEASE_W-1:0]                due_value;
  logic [OPEN_NOTIONAL_W-1:0]                release_due;

  // Open notional
  logic [OPEN_NOTIONAL_W-1:0]                open_notional_q;
  logic [OPEN_NOTIONAL_W-1:0]                open_notional_keep;
  logic [OPEN_NOTIONAL_W-1:0]                open_notional_add;

  // Split an operand pair into four 16 x 16 products, low halves first
  function automatic logic [PARTIALS-1:0][PARTIAL_W-1:0] partials(logic [PRICE_W-1:0] price,
                                                                  logic [QTY_W-1:0] quantity);
    logic [PARTIALS-1:0][PARTIAL_W-1:0] result;
    result[0] = PARTIAL_W'(price[HALF_W-1:0]) * PARTIAL_W'(quantity[HALF_W-1:0]);
    result[1] = PARTIAL_W'(price[HALF_W-1:0]) * PARTIAL_W'(quantity[QTY_W-1:HALF_W]);
    result[2] = PARTIAL_W'(price[PRICE_W-1:HALF_W]) * PARTIAL_W'(quantity[HALF_W-1:0]);
    result[3] = PARTIAL_W'(price[PRICE_W-1:HALF_W]) * PARTIAL_W'(quantity[QTY_W-1:HALF_W]);
    return result;
  endfunction

  // Add four partial products at their weights
  function automatic logic [PRODUCT_W-1:0] combine(logic [PARTIALS-1:0][PARTIAL_W-1:0] partial);
    return {partial[3], partial[0]} + (PRODUCT_W'(partial[1]) << HALF_W) +
        (PRODUCT_W'(partial[2]) << HALF_W);
  endfunction

  // Register the operands after commit B
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
      partial_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      sum_valid_q     <= 1'b0;
    end else begin
      operand_valid_q <= release_i;
      partial_valid_q <= operand_valid_q;
      product_valid_q <= partial_valid_q;
      sum_valid_q     <= product_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (release_i) begin
      live_price_q      <= live_price_i;
      live_quantity_q   <= live_release_i;
      flight_price_q    <= flight_price_i;
      flight_quantity_q <= flight_release_i;
    end
  end

  // Form the partial products. The 33rd bit of the flight quantity adds the price at 2^32.
  always_ff @(posedge clk) begin
    if (operand_valid_q) begin
      live_partial_q   <= partials(live_price_q, live_quantity_q);
      flight_partial_q <= partials(flight_price_q, flight_quantity_q[QTY_W-1:0]);
      flight_top_q     <= flight_quantity_q[QTY_W] ? flight_price_q : '0;
    end
  end

  // Add up each product
  assign live_product = combine(live_partial_q);
  assign flight_product = (PRODUCT_W + 1)'(combine(
      flight_partial_q
  )) + ((PRODUCT_W + 1)'(flight_top_q) << QTY_W);

  always_ff @(posedge clk) begin
    if (partial_valid_q) begin
      live_product_q   <= live_product[NOTIONAL_W-1:0];
      flight_product_q <= flight_product[NOTIONAL_W-1:0];
    end
  end

  // Add the two products
  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      release_q <= RELEASE_W'(live_product_q) + RELEASE_W'(flight_product_q);
    end
  end

  // Delay the release until it is due
  if (PAD > 0) begin : g_pad
    logic [PAD-1:0]                pad_valid_q;
    logic [PAD-1:0][RELEASE_W-1:0] pad_value_q;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        pad_valid_q <= '0;
      end else begin
        pad_valid_q <= PAD'({pad_valid_q, sum_valid_q});
      end
    end

    always_ff @(posedge clk) begin
      pad_value_q <= (PAD * RELEASE_W)'({pad_value_q, release_q});
    end

    assign due_valid = pad_valid_q[PAD-1];
    assign due_value = pad_value_q[PAD-1];
  end else begin : g_no_pad
    assign due_valid = sum_valid_q;
    assign due_value = release_q;
  end

  assign release_due = due_valid ? OPEN_NOTIONAL_W'(due_value) : '0;

  // Compute G with and without the add and select by the commit's pass
  assign open_notional_keep = open_notional_q - release_due;
  assign open_notional_add = open_notional_q + OPEN_NOTIONAL_W'(notional_i) - release_due;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_notional_q <= '0;
    end else begin
      open_notional_q <= add_i ? open_notional_add : open_notional_keep;
    end
  end

  assign open_notional_o = open_notional_q;

  // Release delay fits the multiplier
  if (RELEASE_DELAY < RELEASE_STAGES + 1) begin : g_delay_check
    $error("tmq_risk_state_release: release delay shorter than the multiplier");
  end

  // A side's notional is below 2^48, so each product is
  assert property (@(posedge clk) disable iff (!rst_ni)
    partial_valid_q |-> live_product[PRODUCT_W-1:NOTIONAL_W] == '0 &&
      flight_product[PRODUCT_W:NOTIONAL_W] == '0)
  else $error("tmq_risk_state_release: release product at or above 2^48");

  // G never borrows and never carries out
  assert property (@(posedge clk) disable iff (!rst_ni) open_notional_q >= release_due)
  else $error("tmq_risk_state_release: release below zero");

  assert property (@(posedge clk) disable iff (!rst_ni)
    add_i |-> (OPEN_NOTIONAL_W + 1)'(open_notional_q) + (OPEN_NOTIONAL_W + 1)'(notional_i) <
      (OPEN_NOTIONAL_W + 1)'(1) << OPEN_NOTIONAL_W)
  else $error("tmq_risk_state_release: open notional above 60 bits");

  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(
      {add_i, release_i, open_notional_q}
  ))
  else $error("tmq_risk_state_release: control or open notional unknown");

endmodule
