// Session unit wrapper for the proof harnesses

// Yosys reads this wrapper with the unit and its own assertions ignored, because read_slang
// refuses their implications. The harness then instantiates it as an elaborated module.

module tmq_oe_session_formal_dut
  import tmq_oe_pkg::*;
#(
    parameter int unsigned RING_BYTES = 128
) (
    input logic clk,
    input logic rst_ni,

    input global_cfg_t  global_cfg_i,
    input session_cfg_t session_cfg_i,

    input logic     command_valid_i,
    input command_e command_i,

    input segment_summary_t summary_i,
    input segment_start_t   segment_start_i,
    input segment_end_t     segment_end_i,

    output session_want_t   want_o,
    output session_status_t status_o,

    input logic [SEQ_W-1:0] consumed_i,
    input logic             decode_idle_i,
    input logic             protocol_error_i,
    input logic             queue_empty_i,
    input sendq_status_t    tx_status_i,
    input logic             heartbeat_ready_i,
    input logic             flush_done_i,
    input logic             sweep_busy_i,

    // Connection events and the end of committed data for the harness
    output logic             establish_o,
    output logic             fin_sent_o,
    output logic [SEQ_W-1:0] data_end_o
);

  localparam cfg_t FORMAL_CFG = '{
      instruments: 2,
      sessions: 1,
      tx_ring_bytes: RING_BYTES,
      rx_ring_bytes: RING_BYTES,
      queue_depth: 4,
      report_depth: 4,
      verdict_depth: 8,
      software_depth: 8
  };

  // Unused outputs
  /* verilator lint_off UNUSEDSIGNAL */
  session_want_t    [         0:0] want;
  session_receive_t [         0:0] receive;
  session_status_t  [MAX_SESSIONS-1:0] status;
  logic             [         0:0] decode_start;
  logic             [         0:0][SEQ_W-1:0] committed;
  logic                          heartbeat_valid;
  logic             [SESSION_W-1:0] heartbeat_session;
  logic             [         0:0] orders_off;
  logic             [         0:0] loss;
  logic             [         0:0] orders_open;
  logic             [         0:0] sweep_request;
  logic             [COUNTERS-1:0][COUNT_STEP_W-1:0] count_step;
  /* verilator lint_on UNUSEDSIGNAL */

  tmq_oe_session #(
      .CFG(FORMAL_CFG)
  ) u_session (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .global_cfg_i       (global_cfg_i),
      .session_cfg_i      ({MAX_SESSIONS{session_cfg_i}}),
      .command_valid_i    (command_valid_i),
      .command_session_i  ('0),
      .command_i          (command_i),
      .summary_i          (summary_i),
      .segment_start_i    (segment_start_i),
      .segment_end_i      (segment_end_i),
      .want_o             (want),
      .receive_o          (receive),
      .status_o           (status),
      .decode_start_o     (decode_start),
      .committed_o        (committed),
      .consumed_i         (consumed_i),
      .decode_idle_i      (decode_idle_i),
      .protocol_error_i   (protocol_error_i),
      .queue_empty_i      (queue_empty_i),
      .tx_status_i        (tx_status_i),
      .heartbeat_valid_o  (heartbeat_valid),
      .heartbeat_ready_i  (heartbeat_ready_i),
      .heartbeat_session_o(heartbeat_session),
      .orders_off_o       (orders_off),
      .loss_o             (loss),
      .flush_done_i       (flush_done_i),
      .orders_open_o      (orders_open),
      .sweep_request_o    (sweep_request),
      .sweep_busy_i       (sweep_busy_i),
      .count_step_o       (count_step)
  );

  assign want_o   = want[0];
  assign status_o = status[0];

  // Bring out the establishment, the FIN and the end of data
  assign establish_o = u_session.g_session[0].u_tcp.rx_establish;
  assign fin_sent_o  = u_session.g_session[0].u_tcp.fin_sent_q;
  assign data_end_o  = u_session.g_session[0].u_tcp.data_end_q;

endmodule
