// Order-entry event counters

module tmq_oe_config_counters
  import tmq_oe_pkg::*;
(
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic                                          clear_i,
    input  logic [        COUNTERS-1:0][COUNT_STEP_W-1:0] step_i,
    input  logic [$clog2(COUNTERS)-1:0]                   index_i,
    output logic [       COUNTER_W-1:0]                   value_o
);

  localparam int unsigned INDEX_W = $clog2(COUNTERS);

  logic [COUNTERS-1:0][COUNT_STEP_W-1:0] step_q;
  logic [COUNTERS-1:0][   COUNTER_W-1:0] count_q;

  // Register the steps
  // The steps come straight from the units' event logic, so they are registered to keep that
  // logic and the 32-bit adders in separate cycles. A clear drops the steps already registered.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= step_i;
    end
  end

  // Count
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else begin
      for (int index = 0; index < COUNTERS; index++) begin
        count_q[index] <= count_q[index] + COUNTER_W'(step_q[index]);
      end
    end
  end

  // Select a counter
  always_comb begin
    value_o = '0;
    for (int index = 0; index < COUNTERS; index++) begin
      if (index_i == INDEX_W'(index)) begin
        value_o = count_q[index];
      end
    end
  end

  // Clear
  assert property (@(posedge clk) disable iff (!rst_ni) clear_i |=> count_q == '0)
  else $error("tmq_oe_config_counters: counters not cleared");

endmodule
