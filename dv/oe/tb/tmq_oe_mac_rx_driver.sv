// MAC receive driver

// The reset input keeps the port list of the other models
/* verilator lint_off UNUSEDSIGNAL */

module tmq_oe_mac_rx_driver (
    input  logic          clk,
    input  logic          rst_ni,
    input  longint        cycle_i,
    output logic          valid_o,
    output logic   [63:0] data_o,
    output logic   [ 7:0] keep_o,
    output logic          last_o,
    output logic          error_o
);

  // Last beat's cycle and TCP sequence, acknowledgment and flags of the newest frame
  longint      frame_end_cycle = -1;
  logic [31:0] last_seq;
  logic [31:0] last_ack;
  logic [ 7:0] last_flags;

  // Cycle of the last beat of the newest frame that carried TCP payload
  longint payload_end_cycle = -1;
  longint payload_frames = 0;
  longint frames_driven = 0;
  int     beat_index = 0;
  int     total_length = 0;
  int     data_offset = 0;

  initial begin
    valid_o = 1'b0;
    data_o  = '0;
    keep_o  = '0;
    last_o  = 1'b0;
    error_o = 1'b0;
  end

  // Follow the header fields that give the payload length
  always @(posedge clk) begin
    if (valid_o) begin
      if (beat_index == 2) total_length = int'({data_o[7:0], data_o[15:8]});
      if (beat_index == 4) last_seq[31:16] = {data_o[55:48], data_o[63:56]};
      if (beat_index == 5) begin
        data_offset = 4 * int'(data_o[55:52]);
        last_seq[15:0] = {data_o[7:0], data_o[15:8]};
        last_ack = {data_o[23:16], data_o[31:24], data_o[39:32], data_o[47:40]};
        last_flags = data_o[63:56];
      end
      beat_index++;
      if (last_o) begin
        if (total_length > 20 + data_offset) begin
          payload_end_cycle = cycle_i;
          payload_frames++;
        end
        frame_end_cycle = cycle_i;
        frames_driven++;
        beat_index = 0;
      end
    end
  end

  // Drive one beat, or idle, for the next cycle
  function automatic void drive(bit valid, logic [63:0] data, logic [7:0] keep, bit last,
                                bit error);
    valid_o = valid;
    data_o  = valid ? data : '0;
    keep_o  = valid ? keep : '0;
    last_o  = valid && last;
    error_o = valid && error;
  endfunction

endmodule
