// Risk gate limit records and stateless checks

module tmq_risk_limits
  import tmq_risk_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Only the request fields, the instrument and the limit and credit commands are read here
    // verilator lint_off UNUSEDSIGNAL
    input event_t event_i,
    // verilator lint_on UNUSEDSIGNAL

    output check_t check_o,
    output logic   init_done_o
);

  localparam int unsigned AW = $clog2(CFG.instruments);
  localparam int unsigned LIMIT_BITS = $bits(limit_t);
  localparam int unsigned HALF_W = 16;
  localparam int unsigned PARTIAL_W = 2 * HALF_W;
  localparam int unsigned COLLAR_SUM_W = PRICE_W + 1;
  localparam int unsigned COLLAR_DIFF_W = PRICE_W + 2;
  localparam int unsigned THRESHOLD_W = LIMIT_W + 2;
  localparam int unsigned CREDIT_THRESHOLD_W = OPEN_NOTIONAL_W + 2;

  // Initialization sweep
  logic                              sweep_q;
  logic        [             AW-1:0] sweep_index_q;
  logic                              init_done_q;

  // Limit RAM ports
  logic                              ram_we;
  logic        [             AW-1:0] ram_waddr;
  limit_t                            ram_wdata;
  logic                              ram_re;
  limit_t                            ram_rdata;

  // Read stage
  logic                              instrument_ok;
  logic                              limit_command;
  logic                              credit_command;
  logic        [         HALF_W-1:0] price_low;
  logic        [         HALF_W-1:0] price_high;
  logic        [         HALF_W-1:0] quantity_low;
  logic        [         HALF_W-1:0] quantity_high;

  // Check stage
  logic                              check_credit_q;
  logic        [OPEN_NOTIONAL_W-1:0] check_credit_value_q;
  side_e                             check_side_q;
  logic        [        PRICE_W-1:0] check_price_q;
  logic        [          QTY_W-1:0] check_quantity_q;
  logic        [      PARTIAL_W-1:0] partial_low_low_q;
  logic        [      PARTIAL_W-1:0] partial_low_high_q;
  logic        [      PARTIAL_W-1:0] partial_high_low_q;
  logic        [      PARTIAL_W-1:0] partial_high_high_q;
  logic        [      PRODUCT_W-1:0] product_a;
  logic        [      PRODUCT_W-1:0] product_b;
  logic        [      PRODUCT_W-1:0] product_c;
  logic        [      PRODUCT_W-1:0] carry_save_sum;
  logic        [      PRODUCT_W-1:0] carry_save_carry;

  // Compare stage
  logic                              compare_credit_q;
  logic        [OPEN_NOTIONAL_W-1:0] compare_credit_value_q;
  side_e                             compare_side_q;
  logic        [        PRICE_W-1:0] compare_price_q;
  logic        [          QTY_W-1:0] compare_quantity_q;
  logic        [      PRODUCT_W-1:0] compare_product_q;
  logic                              compare_enabled_q;
  logic                              compare_self_cross_q;
  logic        [          QTY_W-1:0] compare_max_quantity_q;
  logic        [     NOTIONAL_W-1:0] compare_max_notional_q;
  logic        [   COLLAR_SUM_W-1:0] compare_upper_q;
  logic signed [  COLLAR_DIFF_W-1:0] compare_lower_q;
  logic        [        LIMIT_W-1:0] compare_long_q;
  logic        [        LIMIT_W-1:0] compare_short_q;
  logic        [OPEN_NOTIONAL_W-1:0] credit_limit_q;
  logic                              bid_over;
  logic                              ask_under;
  check_t                            check;

  // Sweep every row to zero after reset
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= 1'b1;
      sweep_index_q <= '0;
      init_done_q   <= 1'b0;
    end else if (sweep_q) begin
      sweep_index_q <= sweep_index_q + AW'(1);
      if (32'(sweep_index_q) == CFG.instruments - 1) begin
        sweep_q     <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Decode the commands that this unit serves
  assign instrument_ok = 32'(event_i.instrument) < CFG.instruments;
  assign limit_command = event_i.valid && event_i.kind == EVENT_COMMAND &&
      event_i.cmd.op == CMD_LIMIT;
  assign credit_command = event_i.valid && event_i.kind == EVENT_COMMAND &&
      event_i.cmd.op == CMD_CREDIT;

  // Write a limit row in the command's read cycle
  // Two events of one instrument are issued at least two cycles apart, so the next event of the
  // instrument reads its row after this write has landed and needs no forwarding.
  assign ram_we = sweep_q || limit_command;
  assign ram_waddr = sweep_q ? sweep_index_q : AW'(event_i.instrument);
  assign ram_wdata = sweep_q ? '0 : event_i.cmd.limit;

  // Read the row of every other event in range
  assign ram_re = event_i.valid && event_i.kind != EVENT_COMMAND && instrument_ok;

  tmq_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(LIMIT_BITS)
  ) u_limit_ram (
      .clk    (clk),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(AW'(event_i.instrument)),
      .rdata_o(ram_rdata)
  );

  // Split price and quantity into halves
  assign price_low     = event_i.price[HALF_W-1:0];
  assign price_high    = event_i.price[PRICE_W-1:HALF_W];
  assign quantity_low  = event_i.quantity[HALF_W-1:0];
  assign quantity_high = event_i.quantity[QTY_W-1:HALF_W];

  // Form the four partial products
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      check_credit_q       <= 1'b0;
      check_credit_value_q <= '0;
      check_side_q         <= SIDE_BID;
      check_price_q        <= '0;
      check_quantity_q     <= '0;
      partial_low_low_q    <= '0;
      partial_low_high_q   <= '0;
      partial_high_low_q   <= '0;
      partial_high_high_q  <= '0;
    end else begin
      check_credit_q       <= credit_command;
      check_credit_value_q <= event_i.cmd.value[OPEN_NOTIONAL_W-1:0];
      check_side_q         <= event_i.side;
      check_price_q        <= event_i.price;
      check_quantity_q     <= event_i.quantity;
      partial_low_low_q    <= price_low * quantity_low;
      partial_low_high_q   <= price_low * quantity_high;
      partial_high_low_q   <= price_high * quantity_low;
      partial_high_high_q  <= price_high * quantity_high;
    end
  end

  // Reduce the partial products to two rows
  // The outer products do not overlap, so they share one row.
  assign product_a = {partial_high_high_q, partial_low_low_q};
  assign product_b = PRODUCT_W'({partial_low_high_q, HALF_W'(0)});
  assign product_c = PRODUCT_W'({partial_high_low_q, HALF_W'(0)});
  assign carry_save_sum = product_a ^ product_b ^ product_c;
  assign carry_save_carry = {
    (product_a[PRODUCT_W-2:0] & product_b[PRODUCT_W-2:0]) |
        (product_a[PRODUCT_W-2:0] & product_c[PRODUCT_W-2:0]) |
        (product_b[PRODUCT_W-2:0] & product_c[PRODUCT_W-2:0]),
    1'b0
  };

  // Finish the product and the collar bounds
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_credit_q       <= 1'b0;
      compare_credit_value_q <= '0;
      compare_side_q         <= SIDE_BID;
      compare_price_q        <= '0;
      compare_quantity_q     <= '0;
      compare_product_q      <= '0;
      compare_enabled_q      <= 1'b0;
      compare_self_cross_q   <= 1'b0;
      compare_max_quantity_q <= '0;
      compare_max_notional_q <= '0;
      compare_upper_q        <= '0;
      compare_lower_q        <= '0;
      compare_long_q         <= '0;
      compare_short_q        <= '0;
    end else begin
      compare_credit_q <= check_credit_q;
      compare_credit_value_q <= check_credit_value_q;
      compare_side_q <= check_side_q;
      compare_price_q <= check_price_q;
      compare_quantity_q <= check_quantity_q;
      compare_product_q <= carry_save_sum + carry_save_carry;
      compare_enabled_q <= ram_rdata.enabled;
      compare_self_cross_q <= ram_rdata.self_cross;
      compare_max_quantity_q <= ram_rdata.max_quantity;
      compare_max_notional_q <= ram_rdata.max_notional;
      compare_upper_q <= COLLAR_SUM_W'(ram_rdata.reference) + COLLAR_SUM_W'(ram_rdata.collar);
      compare_lower_q <= $signed(
          COLLAR_DIFF_W'(ram_rdata.reference)
      ) - $signed(
          COLLAR_DIFF_W'(ram_rdata.collar)
      );
      compare_long_q <= ram_rdata.long_limit;
      compare_short_q <= ram_rdata.short_limit;
    end
  end

  // Load the credit limit in the compare stage
  // The command takes effect where the thresholds are formed, so requests issued before it keep
  // the old limit and those issued after it see the new one.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_limit_q <= '0;
    end else if (compare_credit_q) begin
      credit_limit_q <= compare_credit_value_q;
    end
  end

  // Compare against the limits
  assign bid_over  = COLLAR_SUM_W'(compare_price_q) > compare_upper_q;
  assign ask_under = $signed(COLLAR_DIFF_W'(compare_price_q)) < compare_lower_q;

  always_comb begin
    check.disabled = !compare_enabled_q;
    check.quantity_fail = compare_quantity_q == '0 || compare_quantity_q > compare_max_quantity_q;
    check.price_fail = compare_price_q == '0 || (compare_side_q == SIDE_BID ? bid_over : ask_under);
    check.notional_fail = compare_product_q[PRODUCT_W-1:NOTIONAL_W] != '0 ||
        compare_product_q[NOTIONAL_W-1:0] > compare_max_notional_q;
    check.self_cross = compare_self_cross_q;
    check.notional = compare_product_q[NOTIONAL_W-1:0];
    check.long_threshold = $signed(THRESHOLD_W'(compare_long_q)) -
        $signed(THRESHOLD_W'(compare_quantity_q));
    check.short_threshold = $signed(THRESHOLD_W'(compare_short_q)) -
        $signed(THRESHOLD_W'(compare_quantity_q));
    // A product of 2^48 or more fails NOTIONAL first, so the threshold takes its low 48 bits
    check.credit_threshold = $signed(CREDIT_THRESHOLD_W'(credit_limit_q)) -
        $signed(CREDIT_THRESHOLD_W'(compare_product_q[NOTIONAL_W-1:0]));
  end

  // Register the result for the commit
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      check_o <= '0;
    end else begin
      check_o <= check;
    end
  end

  // Events wait for the sweep
  assert property (@(posedge clk) disable iff (!rst_ni) event_i.valid |-> init_done_q)
  else $error("tmq_risk_limits: event issued during the initialization sweep");

  // Rows of one instrument are never read back to back
  assert property (@(posedge clk) disable iff (!rst_ni) event_i.valid && $past(
      event_i.valid
  ) |-> event_i.instrument != $past(
      event_i.instrument
  ))
  else $error("tmq_risk_limits: two events of one instrument in consecutive cycles");

  assert property (@(posedge clk) disable iff (!rst_ni) limit_command |-> instrument_ok)
  else $error("tmq_risk_limits: limit command out of range");

endmodule
