// Order-entry session timer

module tmq_oe_session_timer
  import tmq_oe_pkg::*;
(
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic              tick_i,
    input  logic              load_i,
    input  logic [TICK_W-1:0] value_i,
    input  logic              stop_i,
    output logic              running_o,
    output logic              expire_o
);

  logic              running_q;
  logic [TICK_W-1:0] count_q;
  logic              last_tick;

  // A load of 0 expires at the first tick, as a load of 1 does. The expiry does not look at
  // this cycle's load or stop, which the owner derives from it.
  assign last_tick = count_q <= TICK_W'(1);
  assign expire_o  = running_q && tick_i && last_tick;
  assign running_o = running_q;

  // Count ticks down, stop before load
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      count_q   <= '0;
    end else if (stop_i) begin
      running_q <= 1'b0;
    end else if (load_i) begin
      running_q <= 1'b1;
      count_q   <= value_i;
    end else if (running_q && tick_i) begin
      if (last_tick) begin
        running_q <= 1'b0;
      end else begin
        count_q <= count_q - TICK_W'(1);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) expire_o |-> running_q)
  else $error("tmq_oe_session_timer: expiry of a stopped timer");

  assert property (@(posedge clk) disable iff (!rst_ni) expire_o && !load_i |=> !running_q)
  else $error("tmq_oe_session_timer: timer still running after its expiry");

endmodule
