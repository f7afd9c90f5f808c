// Orders unit wrapper for the proof harnesses

// Yosys reads this wrapper with the unit and its own assertions ignored, because read_slang
// refuses their implications. The harness then instantiates it as an elaborated module.

module tmq_oe_orders_formal_dut
  import tmq_oe_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned SESSIONS = 2,
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned REPORT_DEPTH = 4,
    parameter int unsigned VERDICT_DEPTH = 2,
    localparam int unsigned FREE_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned INDEX_W = INSTRUMENTS > 1 ? $clog2(INSTRUMENTS) : 1
) (
    input logic clk,
    input logic rst_ni,

    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  req_t     req_i,
    input  logic     verdict_valid_i,
    output logic     verdict_ready_o,
    input  verdict_t verdict_i,
    output logic     ack_valid_o,
    input  logic     ack_ready_i,
    output ack_t     ack_o,
    output logic     fill_valid_o,
    input  logic     fill_ready_i,
    output fill_t    fill_o,

    input  logic verdict_enable_i,
    output logic verdict_wait_o,
    output logic init_done_o,

    output logic                                       push_valid_o,
    output logic           [SESSION_W-1:0]             push_session_o,
    output msg_t                                       push_msg_o,
    input  logic           [ SESSIONS-1:0][FREE_W-1:0] queue_free_i,
    output verdict_event_t                             verdict_event_o,

    input  logic     removal_valid_i,
    output logic     removal_ready_o,
    input  removal_t removal_i,

    output logic [SESSION_W-1:0] cancel_session_o,
    output token_t               cancel_token_o,
    input  logic                 cancel_queued_i,

    input  logic    answer_valid_i,
    output logic    answer_ready_o,
    input  answer_t answer_i,

    input  logic [SESSIONS-1:0] orders_open_i,
    input  logic [SESSIONS-1:0] sweep_request_i,
    output logic [SESSIONS-1:0] sweep_busy_o,

    input  logic              instrument_valid_i,
    output logic              instrument_ready_o,
    input  instrument_write_t instrument_i,

    // Pipeline stages, table writes and report credits for the harness
    output orders_event_t [3:0] stage_o,
    output logic                order_write_o,
    output logic [ INDEX_W-1:0] write_index_o,
    output order_row_t          order_wdata_o,
    output logic                report_write_o,
    output logic [         7:0] report_count_o,
    output logic [         7:0] credit_o
);

  localparam cfg_t FORMAL_CFG = '{
      instruments: INSTRUMENTS,
      sessions: SESSIONS,
      tx_ring_bytes: 64,
      rx_ring_bytes: 64,
      queue_depth: QUEUE_DEPTH,
      report_depth: REPORT_DEPTH,
      verdict_depth: VERDICT_DEPTH,
      software_depth: 8
  };

  // Unused outcome outputs
  /* verilator lint_off UNUSEDSIGNAL */
  logic           instrument_done;
  logic           instrument_refused;
  unmatched_t     unmatched;
  orders_counts_t counts;
  /* verilator lint_on UNUSEDSIGNAL */

  tmq_oe_orders #(
      .CFG(FORMAL_CFG)
  ) u_orders (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .req_valid_i         (req_valid_i),
      .req_ready_o         (req_ready_o),
      .req_i               (req_i),
      .verdict_valid_i     (verdict_valid_i),
      .verdict_ready_o     (verdict_ready_o),
      .verdict_i           (verdict_i),
      .ack_valid_o         (ack_valid_o),
      .ack_ready_i         (ack_ready_i),
      .ack_o               (ack_o),
      .fill_valid_o        (fill_valid_o),
      .fill_ready_i        (fill_ready_i),
      .fill_o              (fill_o),
      .verdict_enable_i    (verdict_enable_i),
      .verdict_wait_o      (verdict_wait_o),
      .init_done_o         (init_done_o),
      .push_valid_o        (push_valid_o),
      .push_session_o      (push_session_o),
      .push_msg_o          (push_msg_o),
      .queue_free_i        (queue_free_i),
      .verdict_event_o     (verdict_event_o),
      .removal_valid_i     (removal_valid_i),
      .removal_ready_o     (removal_ready_o),
      .removal_i           (removal_i),
      .cancel_session_o    (cancel_session_o),
      .cancel_token_o      (cancel_token_o),
      .cancel_queued_i     (cancel_queued_i),
      .answer_valid_i      (answer_valid_i),
      .answer_ready_o      (answer_ready_o),
      .answer_i            (answer_i),
      .orders_open_i       (orders_open_i),
      .sweep_request_i     (sweep_request_i),
      .sweep_busy_o        (sweep_busy_o),
      .instrument_valid_i  (instrument_valid_i),
      .instrument_ready_o  (instrument_ready_o),
      .instrument_i        (instrument_i),
      .instrument_done_o   (instrument_done),
      .instrument_refused_o(instrument_refused),
      .unmatched_o         (unmatched),
      .counts_o            (counts)
  );

  // Bring out the stages, the table write and the credits
  assign stage_o        = u_orders.u_pipe.stage;
  assign order_write_o  = u_orders.u_pipe.order_write && !u_orders.u_pipe.init_active_q;
  assign write_index_o  = u_orders.u_pipe.write_index;
  assign order_wdata_o  = u_orders.u_pipe.order_wdata;
  assign report_write_o = u_orders.report_write;
  assign report_count_o = 8'(u_orders.report_count);
  assign credit_o       = 8'(u_orders.credit_q);

endmodule
