// Send queue with the removal event shown only while valid

module tmq_oe_sendq_removal_view
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned SESSIONS = CFG.sessions,
    localparam int unsigned FREE_W = $clog2(CFG.queue_depth + 1)
) (
    input logic clk,
    input logic rst_ni,

    input  logic                             push_valid_i,
    input  logic [SESSION_W-1:0]             push_session_i,
    input  msg_t                             push_msg_i,
    output logic [ SESSIONS-1:0][FREE_W-1:0] free_o,
    output logic [ SESSIONS-1:0]             empty_o,

    input verdict_event_t verdict_i,

    output logic     removal_valid_o,
    input  logic     removal_ready_i,
    output removal_t removal_o,

    input  logic [SESSION_W-1:0] cancel_session_i,
    input  token_t               cancel_token_i,
    output logic                 cancel_queued_o,

    input  logic                                 sw_send_valid_i,
    output logic                                 sw_send_ready_o,
    input  logic [    SESSION_W-1:0]             sw_send_session_i,
    input  logic [    MSG_LEN_W-1:0]             sw_send_length_i,
    input  logic [MSG_MAX_WORDS-1:0][WORD_W-1:0] sw_message_i,
    output logic                                 sw_send_done_o,
    output logic                                 sw_send_dropped_o,

    input  logic                 heartbeat_valid_i,
    output logic                 heartbeat_ready_o,
    input  logic [SESSION_W-1:0] heartbeat_session_i,

    input  logic [SESSIONS-1:0] orders_off_i,
    input  logic [SESSIONS-1:0] loss_i,
    output logic [SESSIONS-1:0] flush_done_o,

    output sendq_status_t  [SESSIONS-1:0] tx_status_o,
    input  sendq_query_t                  tx_query_i,
    output sendq_answer_t                 tx_answer_o,
    output sendq_sum_t                    tx_sum_o,
    output verdict_state_e                tx_frame_verdict_o,
    output logic                          tx_frame_unknown_o,
    output logic                          tx_word_valid_o,
    input  logic                          tx_word_ready_i,
    output logic           [  WORD_W-1:0] tx_word_o,
    output logic                          tx_word_last_o,
    input  logic                          tx_commit_i,
    input  logic                          tx_abort_i
);

  removal_t removal;

  tmq_oe_sendq #(
      .CFG(CFG)
  ) u_sendq (
      .removal_o(removal),
      .*
  );

  // Show the removal event only while it is valid, as the orders unit reads it
  assign removal_o = removal_valid_o ? removal : '0;

endmodule
