// Send queue wrapper for the proof harnesses

// Yosys reads this wrapper with the unit and its own assertions ignored, because read_slang
// refuses their implications. The harness then instantiates it as an elaborated module.

module tmq_oe_sendq_formal_dut
  import tmq_oe_pkg::*;
#(
    parameter int unsigned SESSIONS = 2,
    parameter int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned FREE_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_ni,

    input  logic                             push_valid_i,
    input  logic [SESSION_W-1:0]             push_session_i,
    input  msg_t                             push_msg_i,
    output logic [ SESSIONS-1:0][FREE_W-1:0] free_o,
    input  verdict_event_t                   verdict_i,

    output logic     removal_valid_o,
    input  logic     removal_ready_i,

    input  logic                 sw_send_valid_i,
    output logic                 sw_send_ready_o,
    input  logic [SESSION_W-1:0] sw_send_session_i,
    input  logic [MSG_LEN_W-1:0] sw_send_length_i,
    output logic                 sw_send_done_o,

    input  logic                 heartbeat_valid_i,
    output logic                 heartbeat_ready_o,
    input  logic [SESSION_W-1:0] heartbeat_session_i,

    input  logic [SESSIONS-1:0] orders_off_i,
    input  logic [SESSIONS-1:0] loss_i,
    output logic [SESSIONS-1:0] flush_done_o,

    output sendq_status_t  [SESSIONS-1:0] tx_status_o,
    input  sendq_query_t                  tx_query_i,
    output sendq_answer_t                 tx_answer_o,
    output verdict_state_e                tx_frame_verdict_o,
    output logic                          tx_word_valid_o,
    input  logic                          tx_word_ready_i,
    output logic                          tx_word_last_o,
    input  logic                          tx_commit_i,
    input  logic                          tx_abort_i,

    // Entries in use, reservations and writes of each queue for the harness
    output logic [SESSIONS-1:0][FREE_W-1:0] used_o,
    output logic [SESSIONS-1:0]             sw_held_o,
    output logic [SESSIONS-1:0]             heartbeat_held_o,
    output logic [SESSIONS-1:0]             entry_write_o
);

  localparam cfg_t FORMAL_CFG = '{
      instruments: 2,
      sessions: SESSIONS,
      tx_ring_bytes: 128,
      rx_ring_bytes: 128,
      queue_depth: QUEUE_DEPTH,
      report_depth: 4,
      verdict_depth: 8,
      software_depth: 8
  };

  // Unused outputs
  /* verilator lint_off UNUSEDSIGNAL */
  removal_t    removal;
  logic        cancel_queued;
  logic        sw_send_dropped;
  sendq_sum_t  tx_sum;
  logic [63:0] tx_word;
  /* verilator lint_on UNUSEDSIGNAL */

  tmq_oe_sendq #(
      .CFG(FORMAL_CFG)
  ) u_sendq (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .push_valid_i       (push_valid_i),
      .push_session_i     (push_session_i),
      .push_msg_i         (push_msg_i),
      .free_o             (free_o),
      .verdict_i          (verdict_i),
      .removal_valid_o    (removal_valid_o),
      .removal_ready_i    (removal_ready_i),
      .removal_o          (removal),
      .cancel_session_i   ('0),
      .cancel_token_i     ('0),
      .cancel_queued_o    (cancel_queued),
      .sw_send_valid_i    (sw_send_valid_i),
      .sw_send_ready_o    (sw_send_ready_o),
      .sw_send_session_i  (sw_send_session_i),
      .sw_send_length_i   (sw_send_length_i),
      .sw_message_i       ('0),
      .sw_send_done_o     (sw_send_done_o),
      .sw_send_dropped_o  (sw_send_dropped),
      .heartbeat_valid_i  (heartbeat_valid_i),
      .heartbeat_ready_o  (heartbeat_ready_o),
      .heartbeat_session_i(heartbeat_session_i),
      .orders_off_i       (orders_off_i),
      .loss_i             (loss_i),
      .flush_done_o       (flush_done_o),
      .tx_status_o        (tx_status_o),
      .tx_query_i         (tx_query_i),
      .tx_answer_o        (tx_answer_o),
      .tx_sum_o           (tx_sum),
      .tx_frame_verdict_o (tx_frame_verdict_o),
      .tx_word_valid_o    (tx_word_valid_o),
      .tx_word_ready_i    (tx_word_ready_i),
      .tx_word_o          (tx_word),
      .tx_word_last_o     (tx_word_last_o),
      .tx_commit_i        (tx_commit_i),
      .tx_abort_i         (tx_abort_i)
  );

  // Bring out each queue's count, reservations and writes
  for (genvar s = 0; s < SESSIONS; s++) begin : g_queue
    assign used_o[s]           = u_sendq.used_q[s];
    assign sw_held_o[s]        = u_sendq.sw_held[s];
    assign heartbeat_held_o[s] = u_sendq.heartbeat_held[s];
    assign entry_write_o[s]    = u_sendq.entry_write[s];
  end

endmodule
