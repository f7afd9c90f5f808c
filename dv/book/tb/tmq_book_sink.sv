// Book record sink

module tmq_book_sink
  import tmq_book_pkg::*;
  import tmq_book_tb_pkg::*;
(
    input  logic   clk,
    input  logic   rst_ni,
    input  longint cycle_i,
    input  logic   valid_i,
    output logic   ready_o,
    input  book_t  data_i
);

  sink_mode_e  mode = SINK_READY;
  int unsigned ready_permille = 1000;
  int unsigned stall_left = 0;

  sink_entry_t received              [$];
  longint      valid_cycle = -1;
  book_t       held;
  bit          waiting = 1'b0;
  int unsigned errors = 0;

  initial ready_o = 1'b1;

  // Take records and check that an offered record stays put
  always @(posedge clk) begin
    if (!rst_ni) begin
      waiting = 1'b0;
    end else if (valid_i) begin
      if (!waiting) begin
        waiting = 1'b1;
        valid_cycle = cycle_i;
        held = data_i;
      end else if (data_i != held) begin
        errors++;
        $display("[%0d] ERROR book_o changed while valid and not taken", cycle_i);
        held = data_i;
      end
      if (ready_o) begin
        received.push_back('{record: data_i, valid_cycle: valid_cycle, handshake_cycle: cycle_i
                           });
        waiting = 1'b0;
      end
    end else if (waiting) begin
      errors++;
      $display("[%0d] ERROR book_valid_o fell before the handshake", cycle_i);
      waiting = 1'b0;
    end

    // Ready for the next cycle
    if (stall_left > 0) begin
      stall_left--;
      ready_o <= 1'b0;
    end else begin
      case (mode)
        SINK_HOLD: ready_o <= 1'b0;
        SINK_RANDOM: ready_o <= $urandom_range(0, 999) < ready_permille;
        default: ready_o <= 1'b1;
      endcase
    end
  end

  // Always ready
  function automatic void set_ready();
    mode = SINK_READY;
    stall_left = 0;
  endfunction

  // Ready in each cycle with a probability in per mille
  function automatic void set_random(int unsigned permille);
    mode = SINK_RANDOM;
    ready_permille = permille;
  endfunction

  // Ready low for the next cycles, then back to the mode
  function automatic void stall(int unsigned cycles);
    stall_left = cycles;
  endfunction

  // Hold ready low until set_ready or set_random
  task automatic hold();
    mode = SINK_HOLD;
    @(negedge clk);
    ready_o = 1'b0;
  endtask

endmodule
