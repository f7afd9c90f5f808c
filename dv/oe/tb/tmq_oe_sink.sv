// Ack and fill sink with back-pressure

module tmq_oe_sink
  import tmq_oe_tb_pkg::*;
(
    input  logic clk,
    input  logic rst_ni,
    input  logic valid_i,
    output logic ready_o
);

  sink_mode_e  mode = SINK_READY;
  int unsigned ready_permille = 1000;
  longint      taken = 0;

  initial ready_o = 1'b1;

  always @(posedge clk) begin
    if (rst_ni && valid_i && ready_o) taken++;

    // Ready for the next cycle
    case (mode)
      SINK_HOLD: ready_o <= 1'b0;
      SINK_RANDOM: ready_o <= $urandom_range(0, 999) < ready_permille;
      default: ready_o <= 1'b1;
    endcase
  end

  function automatic void set_ready();
    mode = SINK_READY;
  endfunction

  // Ready in each cycle with a probability in per mille
  function automatic void set_random(int unsigned permille);
    mode = SINK_RANDOM;
    ready_permille = permille;
  endfunction

  // Hold ready low from the next cycle until set_ready or set_random
  task automatic hold();
    mode = SINK_HOLD;
    @(negedge clk);
    ready_o = 1'b0;
  endtask

endmodule
