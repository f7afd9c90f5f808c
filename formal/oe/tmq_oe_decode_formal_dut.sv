// Decoder wrapper for the proof harnesses

// Yosys reads this wrapper with the unit and its own assertions ignored, because read_slang
// refuses their implications. The harness then instantiates it as an elaborated module.

module tmq_oe_decode_formal_dut
  import tmq_oe_pkg::*;
#(
    parameter int unsigned SESSIONS = 2,
    parameter int unsigned RING_BYTES = 64,
    parameter int unsigned SOFTWARE_DEPTH = 8,
    localparam int unsigned RING_W = $clog2(RING_BYTES / 8),
    localparam int unsigned FREE_W = $clog2(SOFTWARE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_ni,

    input  logic [SESSIONS-1:0]            start_i,
    input  logic [SESSIONS-1:0][SEQ_W-1:0] committed_i,
    output logic [SESSIONS-1:0][SEQ_W-1:0] consumed_o,

    output logic                                 ring_read_o,
    output logic [    SESSION_W-1:0]             ring_session_o,
    output logic [       RING_W-1:0]             ring_address_o,
    input  logic [RX_READ_WORDS-1:0][WORD_W-1:0] ring_data_i,

    output logic    answer_valid_o,
    input  logic    answer_ready_i,
    output answer_t answer_o,

    output logic sw_valid_o,
    input  logic sw_pop_i,

    // Software FIFO fill for the harness
    output logic              fifo_write_o,
    output logic              fifo_drop_o,
    output logic [FREE_W-1:0] fifo_used_o,
    output logic [FREE_W-1:0] fifo_ready_o
);

  localparam cfg_t FORMAL_CFG = '{
      instruments: 2,
      sessions: SESSIONS,
      tx_ring_bytes: RING_BYTES,
      rx_ring_bytes: RING_BYTES,
      queue_depth: 4,
      report_depth: 4,
      verdict_depth: 8,
      software_depth: SOFTWARE_DEPTH
  };

  // Unused outputs
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [SESSIONS-1:0] heartbeat;
  logic          [SESSIONS-1:0] protocol_error;
  decode_error_t                error;
  logic          [SESSION_W-1:0] sw_session;
  logic          [MSG_LEN_W-1:0] sw_length;
  logic          [         31:0] sw_data;
  logic                          sw_written;
  logic          [SESSIONS-1:0]  idle;
  /* verilator lint_on UNUSEDSIGNAL */

  tmq_oe_decode #(
      .CFG(FORMAL_CFG)
  ) u_decode (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .committed_i     (committed_i),
      .consumed_o      (consumed_o),
      .heartbeat_o     (heartbeat),
      .protocol_error_o(protocol_error),
      .error_o         (error),
      .idle_o          (idle),
      .sw_written_o    (sw_written),
      .ring_read_o     (ring_read_o),
      .ring_session_o  (ring_session_o),
      .ring_address_o  (ring_address_o),
      .ring_data_i     (ring_data_i),
      .answer_valid_o  (answer_valid_o),
      .answer_ready_i  (answer_ready_i),
      .answer_o        (answer_o),
      .sw_valid_o      (sw_valid_o),
      .sw_session_o    (sw_session),
      .sw_length_o     (sw_length),
      .sw_data_o       (sw_data),
      .sw_pop_i        (sw_pop_i)
  );

  // Bring out the software FIFO's write side
  assign fifo_write_o = u_decode.u_fifo.write_i;
  assign fifo_drop_o  = u_decode.u_fifo.drop_i;
  assign fifo_used_o  = u_decode.u_fifo.used_q;
  assign fifo_ready_o = u_decode.u_fifo.ready_q;

endmodule
