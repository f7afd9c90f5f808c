// Tamarack-MMQG order-entry engine

module tmq_oe_top
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type req_t = tmq_oe_pkg::req_t,
    parameter type ack_t = tmq_oe_pkg::ack_t,
    parameter type fill_t = tmq_oe_pkg::fill_t,
    parameter type verdict_t = tmq_oe_pkg::verdict_t
) (
    input logic clk,
    input logic rst_ni,

    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,

    input  logic     verdict_valid_i,
    output logic     verdict_ready_o,
    input  verdict_t verdict_i,

    output logic ack_valid_o,
    input  logic ack_ready_i,
    output ack_t ack_o,

    output logic  fill_valid_o,
    input  logic  fill_ready_i,
    output fill_t fill_o,

    output logic              mac_tx_valid_o,
    input  logic              mac_tx_ready_i,
    output logic [WORD_W-1:0] mac_tx_data_o,
    output logic [KEEP_W-1:0] mac_tx_keep_o,
    output logic              mac_tx_last_o,
    output logic              mac_tx_abort_o,

    input logic              mac_rx_valid_i,
    input logic [WORD_W-1:0] mac_rx_data_i,
    input logic [KEEP_W-1:0] mac_rx_keep_i,
    input logic              mac_rx_last_i,
    input logic              mac_rx_error_i,

    output logic irq_o,

    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [11:0] s_axi_awaddr,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    input  logic [ 3:0] s_axi_wstrb,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    input  logic [11:0] s_axi_araddr,
    input  logic [ 2:0] s_axi_arprot,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp
);

  localparam int unsigned SESSIONS = CFG.sessions;
  localparam int unsigned FREE_W = $clog2(CFG.queue_depth + 1);
  localparam int unsigned TX_RING_W = $clog2(CFG.tx_ring_bytes / 8);
  localparam int unsigned RX_RING_W = $clog2(CFG.rx_ring_bytes / 8);

  typedef logic [COUNTERS-1:0][COUNT_STEP_W-1:0] steps_t;

  logic                                           rst_sync_n;
  logic                                           init_done;

  // Port handshakes before the reset gate
  logic                                           req_ready;
  logic                                           verdict_ready;
  logic                                           ack_valid;
  logic                                           fill_valid;
  logic                                           mac_tx_valid;

  // Configuration
  global_cfg_t                                    global_cfg;
  session_cfg_t     [MAX_SESSIONS-1:0]            session_cfg;
  logic                                           command_valid;
  logic             [   SESSION_W-1:0]            command_session;
  command_e                                       command;
  session_status_t  [MAX_SESSIONS-1:0]            session_status;
  logic                                           instrument_valid;
  logic                                           instrument_ready;
  instrument_write_t                              instrument;
  logic                                           instrument_done;
  logic                                           instrument_refused;
  unmatched_t                                     unmatched;
  logic                                           verdict_wait;
  logic                                           sw_send_valid;
  logic                                           sw_send_ready;
  logic             [   SESSION_W-1:0]            sw_send_session;
  logic             [   MSG_LEN_W-1:0]            sw_send_length;
  logic             [MSG_MAX_WORDS-1:0][WORD_W-1:0] sw_message;
  logic                                           sw_send_done;
  logic                                           sw_send_dropped;
  logic                                           sw_rx_valid;
  logic             [   SESSION_W-1:0]            sw_rx_session;
  logic             [   MSG_LEN_W-1:0]            sw_rx_length;
  logic             [              31:0]          sw_rx_data;
  logic                                           sw_rx_pop;

  // Orders and send queue
  logic                                           push_valid;
  logic             [   SESSION_W-1:0]            push_session;
  msg_t                                           push_msg;
  logic             [    SESSIONS-1:0][FREE_W-1:0] queue_free;
  logic             [    SESSIONS-1:0]            queue_empty;
  verdict_event_t                                 verdict_event;
  logic                                           removal_valid;
  logic                                           removal_ready;
  removal_t                                       removal;
  logic             [   SESSION_W-1:0]            cancel_session;
  token_t                                         cancel_token;
  logic                                           cancel_queued;
  orders_counts_t                                 orders_counts;

  // Decoder
  logic                                           answer_valid;
  logic                                           answer_ready;
  answer_t                                        answer;
  logic             [    SESSIONS-1:0]            decode_start;
  logic             [    SESSIONS-1:0][SEQ_W-1:0] committed;
  logic             [    SESSIONS-1:0][SEQ_W-1:0] consumed;
  logic             [    SESSIONS-1:0]            decode_idle;
  logic             [    SESSIONS-1:0]            heartbeat_in;
  logic             [    SESSIONS-1:0]            protocol_error;
  decode_error_t                                  decode_error;
  logic                                           sw_written;
  logic                                           rx_read;
  logic             [   SESSION_W-1:0]            rx_read_session;
  logic             [   RX_RING_W-1:0]            rx_read_address;
  logic             [RX_READ_WORDS-1:0][WORD_W-1:0] rx_read_data;

  // Session unit
  session_want_t    [    SESSIONS-1:0]            want;
  session_receive_t [    SESSIONS-1:0]            receive;
  session_receive_t [MAX_SESSIONS-1:0]            receive_all;
  segment_summary_t                               summary;
  segment_start_t                                 segment_start;
  segment_end_t                                   segment_end;
  logic                                           heartbeat_valid;
  logic                                           heartbeat_ready;
  logic             [   SESSION_W-1:0]            heartbeat_session;
  logic             [    SESSIONS-1:0]            orders_off;
  logic             [    SESSIONS-1:0]            loss;
  logic             [    SESSIONS-1:0]            flush_done;
  logic             [    SESSIONS-1:0]            orders_open;
  logic             [    SESSIONS-1:0]            sweep_request;
  logic             [    SESSIONS-1:0]            sweep_busy;

  // Transmit and receive
  sendq_status_t    [    SESSIONS-1:0]            tx_status;
  sendq_query_t                                   tx_query;
  sendq_answer_t                                  tx_answer;
  sendq_sum_t                                     tx_sum;
  verdict_state_e                                 tx_frame_verdict;
  logic                                           tx_frame_unknown;
  logic                                           tx_word_valid;
  logic                                           tx_word_ready;
  logic             [      WORD_W-1:0]            tx_word;
  logic                                           tx_word_last;
  logic                                           tx_commit;
  logic                                           tx_abort;
  logic                                           tx_ring_write;
  logic             [   SESSION_W-1:0]            tx_ring_write_session;
  logic             [   TX_RING_W-1:0]            tx_ring_write_address;
  logic             [      WORD_W-1:0]            tx_ring_write_data;
  logic                                           tx_ring_read;
  logic             [   SESSION_W-1:0]            tx_ring_read_session;
  logic             [   TX_RING_W-1:0]            tx_ring_read_address;
  logic             [      WORD_W-1:0]            tx_ring_read_data;
  logic                                           rx_ring_write;
  logic             [   SESSION_W-1:0]            rx_ring_write_session;
  logic             [   RX_RING_W-1:0]            rx_ring_write_address;
  logic             [      WORD_W-1:0]            rx_ring_write_data;

  // Counter steps of each unit
  steps_t                                         tx_steps;
  steps_t                                         rx_steps;
  steps_t                                         session_steps;
  steps_t                                         other_steps;
  steps_t                                         count_steps;

  tmq_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Close the ports while the synchronized reset is low. The units' flops clear on its falling
  // edge, and a simulation that starts with it already low sees no edge until the first clock.
  assign req_ready_o = req_ready && rst_sync_n;
  assign verdict_ready_o = verdict_ready && rst_sync_n;
  assign ack_valid_o = ack_valid && rst_sync_n;
  assign fill_valid_o = fill_valid && rst_sync_n;
  assign mac_tx_valid_o = mac_tx_valid && rst_sync_n;

  tmq_oe_orders #(
      .CFG      (CFG),
      .req_t    (req_t),
      .ack_t    (ack_t),
      .fill_t   (fill_t),
      .verdict_t(verdict_t)
  ) u_orders (
      .clk                 (clk),
      .rst_ni              (rst_sync_n),
      .req_valid_i         (req_valid_i),
      .req_ready_o         (req_ready),
      .req_i               (req_i),
      .verdict_valid_i     (verdict_valid_i),
      .verdict_ready_o     (verdict_ready),
      .verdict_i           (verdict_i),
      .ack_valid_o         (ack_valid),
      .ack_ready_i         (ack_ready_i),
      .ack_o               (ack_o),
      .fill_valid_o        (fill_valid),
      .fill_ready_i        (fill_ready_i),
      .fill_o              (fill_o),
      .verdict_enable_i    (global_cfg.verdict_enable),
      .verdict_wait_o      (verdict_wait),
      .init_done_o         (init_done),
      .push_valid_o        (push_valid),
      .push_session_o      (push_session),
      .push_msg_o          (push_msg),
      .queue_free_i        (queue_free),
      .verdict_event_o     (verdict_event),
      .removal_valid_i     (removal_valid),
      .removal_ready_o     (removal_ready),
      .removal_i           (removal),
      .cancel_session_o    (cancel_session),
      .cancel_token_o      (cancel_token),
      .cancel_queued_i     (cancel_queued),
      .answer_valid_i      (answer_valid),
      .answer_ready_o      (answer_ready),
      .answer_i            (answer),
      .orders_open_i       (orders_open),
      .sweep_request_i     (sweep_request),
      .sweep_busy_o        (sweep_busy),
      .instrument_valid_i  (instrument_valid),
      .instrument_ready_o  (instrument_ready),
      .instrument_i        (instrument),
      .instrument_done_o   (instrument_done),
      .instrument_refused_o(instrument_refused),
      .unmatched_o         (unmatched),
      .counts_o            (orders_counts)
  );

  tmq_oe_sendq #(
      .CFG(CFG)
  ) u_sendq (
      .clk                (clk),
      .rst_ni             (rst_sync_n),
      .push_valid_i       (push_valid),
      .push_session_i     (push_session),
      .push_msg_i         (push_msg),
      .free_o             (queue_free),
      .empty_o            (queue_empty),
      .verdict_i          (verdict_event),
      .removal_valid_o    (removal_valid),
      .removal_ready_i    (removal_ready),
      .removal_o          (removal),
      .cancel_session_i   (cancel_session),
      .cancel_token_i     (cancel_token),
      .cancel_queued_o    (cancel_queued),
      .sw_send_valid_i    (sw_send_valid),
      .sw_send_ready_o    (sw_send_ready),
      .sw_send_session_i  (sw_send_session),
      .sw_send_length_i   (sw_send_length),
      .sw_message_i       (sw_message),
      .sw_send_done_o     (sw_send_done),
      .sw_send_dropped_o  (sw_send_dropped),
      .heartbeat_valid_i  (heartbeat_valid),
      .heartbeat_ready_o  (heartbeat_ready),
      .heartbeat_session_i(heartbeat_session),
      .orders_off_i       (orders_off),
      .loss_i             (loss),
      .flush_done_o       (flush_done),
      .tx_status_o        (tx_status),
      .tx_query_i         (tx_query),
      .tx_answer_o        (tx_answer),
      .tx_sum_o           (tx_sum),
      .tx_frame_verdict_o (tx_frame_verdict),
      .tx_frame_unknown_o (tx_frame_unknown),
      .tx_word_valid_o    (tx_word_valid),
      .tx_word_ready_i    (tx_word_ready),
      .tx_word_o          (tx_word),
      .tx_word_last_o     (tx_word_last),
      .tx_commit_i        (tx_commit),
      .tx_abort_i         (tx_abort)
  );

  tmq_oe_tx #(
      .CFG(CFG)
  ) u_tx (
      .clk                 (clk),
      .rst_ni              (rst_sync_n),
      .global_cfg_i        (global_cfg),
      .session_cfg_i       (session_cfg[SESSIONS-1:0]),
      .want_i              (want),
      .segment_start_o     (segment_start),
      .segment_end_o       (segment_end),
      .tx_status_i         (tx_status),
      .tx_query_o          (tx_query),
      .tx_answer_i         (tx_answer),
      .tx_sum_i            (tx_sum),
      .tx_frame_verdict_i  (tx_frame_verdict),
      .tx_frame_unknown_i  (tx_frame_unknown),
      .tx_word_valid_i     (tx_word_valid),
      .tx_word_ready_o     (tx_word_ready),
      .tx_word_i           (tx_word),
      .tx_word_last_i      (tx_word_last),
      .tx_commit_o         (tx_commit),
      .tx_abort_o          (tx_abort),
      .ring_write_o        (tx_ring_write),
      .ring_write_session_o(tx_ring_write_session),
      .ring_write_address_o(tx_ring_write_address),
      .ring_write_data_o   (tx_ring_write_data),
      .ring_read_o         (tx_ring_read),
      .ring_read_session_o (tx_ring_read_session),
      .ring_read_address_o (tx_ring_read_address),
      .ring_read_data_i    (tx_ring_read_data),
      .mac_tx_valid_o      (mac_tx_valid),
      .mac_tx_ready_i      (mac_tx_ready_i),
      .mac_tx_data_o       (mac_tx_data_o),
      .mac_tx_keep_o       (mac_tx_keep_o),
      .mac_tx_last_o       (mac_tx_last_o),
      .mac_tx_abort_o      (mac_tx_abort_o),
      .count_step_o        (tx_steps)
  );

  tmq_oe_buffers #(
      .CFG(CFG)
  ) u_buffers (
      .clk               (clk),
      .rst_ni            (rst_sync_n),
      .tx_write_i        (tx_ring_write),
      .tx_write_session_i(tx_ring_write_session),
      .tx_write_address_i(tx_ring_write_address),
      .tx_write_data_i   (tx_ring_write_data),
      .tx_read_i         (tx_ring_read),
      .tx_read_session_i (tx_ring_read_session),
      .tx_read_address_i (tx_ring_read_address),
      .tx_read_data_o    (tx_ring_read_data),
      .rx_write_i        (rx_ring_write),
      .rx_write_session_i(rx_ring_write_session),
      .rx_write_address_i(rx_ring_write_address),
      .rx_write_data_i   (rx_ring_write_data),
      .rx_read_i         (rx_read),
      .rx_read_session_i (rx_read_session),
      .rx_read_address_i (rx_read_address),
      .rx_read_data_o    (rx_read_data)
  );

  // Unused sessions see a closed session
  always_comb begin
    receive_all = '0;
    receive_all[SESSIONS-1:0] = receive;
  end

  tmq_oe_rx #(
      .CFG(CFG)
  ) u_rx (
      .clk              (clk),
      .rst_ni           (rst_sync_n),
      .init_done_i      (init_done),
      .global_cfg_i     (global_cfg),
      .session_cfg_i    (session_cfg),
      .session_receive_i(receive_all),
      .mac_rx_valid_i   (mac_rx_valid_i),
      .mac_rx_data_i    (mac_rx_data_i),
      .mac_rx_keep_i    (mac_rx_keep_i),
      .mac_rx_last_i    (mac_rx_last_i),
      .mac_rx_error_i   (mac_rx_error_i),
      .summary_o        (summary),
      .ring_write_o     (rx_ring_write),
      .ring_session_o   (rx_ring_write_session),
      .ring_address_o   (rx_ring_write_address),
      .ring_data_o      (rx_ring_write_data),
      .count_step_o     (rx_steps)
  );

  tmq_oe_decode #(
      .CFG(CFG)
  ) u_decode (
      .clk             (clk),
      .rst_ni          (rst_sync_n),
      .start_i         (decode_start),
      .committed_i     (committed),
      .consumed_o      (consumed),
      .heartbeat_o     (heartbeat_in),
      .protocol_error_o(protocol_error),
      .error_o         (decode_error),
      .idle_o          (decode_idle),
      .sw_written_o    (sw_written),
      .ring_read_o     (rx_read),
      .ring_session_o  (rx_read_session),
      .ring_address_o  (rx_read_address),
      .ring_data_i     (rx_read_data),
      .answer_valid_o  (answer_valid),
      .answer_ready_i  (answer_ready),
      .answer_o        (answer),
      .sw_valid_o      (sw_rx_valid),
      .sw_session_o    (sw_rx_session),
      .sw_length_o     (sw_rx_length),
      .sw_data_o       (sw_rx_data),
      .sw_pop_i        (sw_rx_pop)
  );

  tmq_oe_session #(
      .CFG(CFG)
  ) u_session (
      .clk                (clk),
      .rst_ni             (rst_sync_n),
      .global_cfg_i       (global_cfg),
      .session_cfg_i      (session_cfg),
      .command_valid_i    (command_valid),
      .command_session_i  (command_session),
      .command_i          (command),
      .summary_i          (summary),
      .segment_start_i    (segment_start),
      .segment_end_i      (segment_end),
      .want_o             (want),
      .receive_o          (receive),
      .status_o           (session_status),
      .decode_start_o     (decode_start),
      .committed_o        (committed),
      .consumed_i         (consumed),
      .decode_idle_i      (decode_idle),
      .protocol_error_i   (protocol_error),
      .queue_empty_i      (queue_empty),
      .tx_status_i        (tx_status),
      .heartbeat_valid_o  (heartbeat_valid),
      .heartbeat_ready_i  (heartbeat_ready),
      .heartbeat_session_o(heartbeat_session),
      .orders_off_o       (orders_off),
      .loss_o             (loss),
      .flush_done_i       (flush_done),
      .orders_open_o      (orders_open),
      .sweep_request_o    (sweep_request),
      .sweep_busy_i       (sweep_busy),
      .count_step_o       (session_steps)
  );

  // Add the counter steps of the orders unit, the decoder and the send queue
  always_comb begin
    other_steps = '0;
    other_steps[COUNT_VERDICT_MISMATCH] = COUNT_STEP_W'(orders_counts.verdict_mismatch);
    other_steps[COUNT_UNMATCHED] = COUNT_STEP_W'(orders_counts.unmatched);
    other_steps[COUNT_EXCHANGE_CANCELS] = COUNT_STEP_W'(orders_counts.exchange_cancel);
    for (int r = 0; r < REASONS; r++) begin
      other_steps[COUNT_REJECTS+r] = COUNT_STEP_W'(orders_counts.rejects[r]);
    end
    other_steps[COUNT_HEARTBEATS_IN] = COUNT_STEP_W'($countones(heartbeat_in));
    other_steps[COUNT_PROTOCOL_ERRORS] = COUNT_STEP_W'($countones(protocol_error));
    other_steps[COUNT_SW_IN] = COUNT_STEP_W'(sw_written);
  end

  // Sum the steps, since each counter has one unit that moves it
  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      count_steps[c] = tx_steps[c] + rx_steps[c] + session_steps[c] + other_steps[c];
    end
  end

  tmq_oe_config #(
      .CFG(CFG)
  ) u_config (
      .clk                 (clk),
      .rst_ni              (rst_sync_n),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (s_axi_awready),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awprot        (s_axi_awprot),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (s_axi_arready),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arprot        (s_axi_arprot),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .irq_o               (irq_o),
      .global_cfg_o        (global_cfg),
      .session_cfg_o       (session_cfg),
      .init_done_i         (init_done),
      .verdict_wait_i      (verdict_wait),
      .command_valid_o     (command_valid),
      .command_session_o   (command_session),
      .command_o           (command),
      .session_status_i    (session_status),
      .instrument_valid_o  (instrument_valid),
      .instrument_ready_i  (instrument_ready),
      .instrument_o        (instrument),
      .instrument_done_i   (instrument_done),
      .instrument_refused_i(instrument_refused),
      .unmatched_i         (unmatched),
      .sw_send_valid_o     (sw_send_valid),
      .sw_send_ready_i     (sw_send_ready),
      .sw_send_session_o   (sw_send_session),
      .sw_send_length_o    (sw_send_length),
      .sw_message_o        (sw_message),
      .sw_send_done_i      (sw_send_done || sw_send_dropped),
      .sw_rx_valid_i       (sw_rx_valid),
      .sw_rx_session_i     (sw_rx_session),
      .sw_rx_length_i      (sw_rx_length),
      .sw_rx_data_i        (sw_rx_data),
      .sw_rx_pop_o         (sw_rx_pop),
      .count_step_i        (count_steps)
  );

  // Port handshakes
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    mac_tx_valid_o && !mac_tx_ready_i |=> mac_tx_valid_o && $stable(
      {mac_tx_data_o, mac_tx_keep_o, mac_tx_last_o, mac_tx_abort_o}
  ))
  else $error("tmq_oe_top: transmit beat withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_sync_n)
    ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(ack_o))
  else $error("tmq_oe_top: ack withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_sync_n)
    fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(fill_o))
  else $error("tmq_oe_top: fill withdrawn or changed before its handshake");

  // Nothing taken or offered before the initialization sweep ends
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    !init_done |-> !req_ready_o && !verdict_ready_o && !ack_valid_o && !fill_valid_o && !mac_tx_valid_o)
  else $error("tmq_oe_top: a port opened before the initialization sweep ended");

endmodule
