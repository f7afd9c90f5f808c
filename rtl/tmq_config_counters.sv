// Event counters

module tmq_config_counters
  import tmq_pkg::*;
#(
    // Taken for uniformity with the other unit modules, no size here depends on it
    // verilator lint_off UNUSEDPARAM
    parameter cfg_t CFG = CFG_DEFAULT,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned COUNT_W = 32,
    localparam int unsigned INDEX_W = $clog2(COUNTERS)
) (
    input  logic                  clk,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  events_t               events_i,
    input  logic    [INDEX_W-1:0] index_i,
    output logic    [COUNT_W-1:0] count_o
);

  localparam int unsigned EVENT_W = $bits(events_t) / COUNTERS;

  logic    [        COUNTERS-1:0][COUNT_W-1:0] count_q;
  logic    [COUNTERS*EVENT_W-1:0]              event_bits;
  events_t                                     events_q;

  // Register the events first, they arrive as an OR of three units
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_i;
    end
  end

  assign event_bits = events_q;

  // Sum every event field each cycle, first field at index 0
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else begin
      for (int index = 0; index < COUNTERS; index++) begin
        count_q[index] <= count_q[index] +
            COUNT_W'(event_bits[(COUNTERS-1-index)*EVENT_W+:EVENT_W]);
      end
    end
  end

  assign count_o = 32'(index_i) < COUNTERS ? count_q[index_i] : '0;

  // Field order
  assert property (@(posedge clk) disable iff (!rst_ni)
    events_q.accepted != '0 && !clear_i |=> count_q[0] != $past(
      count_q[0]
  ))
  else $error("tmq_config_counters: accepted events not counted at index 0");

  assert property (@(posedge clk) disable iff (!rst_ni)
    events_q.starved != '0 && !clear_i |=> count_q[COUNTERS-1] != $past(
      count_q[COUNTERS-1]
  ))
  else $error("tmq_config_counters: starved events not counted at the last index");

endmodule
