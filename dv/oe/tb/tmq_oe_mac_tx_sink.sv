// MAC transmit sink

module tmq_oe_mac_tx_sink
  import tmq_oe_model_pkg::*;
(
    input  logic          clk,
    input  logic          rst_ni,
    input  longint        cycle_i,
    input  logic          valid_i,
    output logic          ready_o,
    input  logic   [63:0] data_i,
    input  logic   [ 7:0] keep_i,
    input  logic          last_i,
    input  logic          abort_i
);

  int unsigned ready_permille = 1000;
  frame_t      frames[$];
  frame_t      current;
  bit          in_frame = 1'b0;
  bit          last_offered = 1'b0;
  longint      frames_taken = 0;
  longint      frames_aborted = 0;

  // Beat of a frame, from 0, that is offered with ready low until the hold is released
  int          hold_beat = -1;
  int          beats_taken = 0;

  initial ready_o = 1'b1;

  always @(posedge clk) begin
    if (!rst_ni) begin
      in_frame = 1'b0;
      last_offered = 1'b0;
      beats_taken = 0;
    end else begin
      // Cycles of the first beat and of the last beat's first offer
      if (valid_i && !in_frame) begin
        current.bytes.delete();
        current.first_cycle = cycle_i;
        in_frame = 1'b1;
      end
      if (valid_i && last_i && !last_offered) begin
        current.last_offer_cycle = cycle_i;
        last_offered = 1'b1;
      end

      // Collect the beats taken
      if (valid_i && ready_o) begin
        for (int k = 0; k < 8; k++) if (keep_i[k]) current.bytes.push_back(data_i[8*k+:8]);
        beats_taken++;
        if (last_i) beats_taken = 0;
        if (last_i) begin
          current.abort = abort_i;
          current.end_cycle = cycle_i;
          frames.push_back(current);
          frames_taken++;
          if (abort_i) frames_aborted++;
          in_frame = 1'b0;
          last_offered = 1'b0;
        end
      end
    end

    // Hold the chosen beat; the count above already includes a beat taken at this edge
    if (hold_beat >= 0 && in_frame && beats_taken == hold_beat) begin
      ready_o <= 1'b0;
    end else begin
      ready_o <= ready_permille >= 1000 || $urandom_range(0, 999) < ready_permille;
    end
  end

  // Hold the given beat of the next frames offered, or release it with -1
  function automatic void hold_at(int beat);
    hold_beat = beat;
  endfunction

  function automatic void set_random(int unsigned permille);
    ready_permille = permille;
  endfunction

endmodule
