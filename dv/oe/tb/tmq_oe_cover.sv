// Order-entry cover points

module tmq_oe_cover
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    input logic rst_sync_ni,

    input logic     req_valid_i,
    input logic     req_ready_o,
    input logic     verdict_valid_i,
    input logic     verdict_ready_o,
    input verdict_t verdict_i,
    input logic     ack_valid_o,
    input logic     ack_ready_i,
    input ack_t     ack_o,
    input logic     fill_valid_o,
    input logic     fill_ready_i,
    input fill_t    fill_o,
    input logic     mac_tx_valid_o,
    input logic     mac_tx_ready_i,
    input logic     mac_tx_last_o,
    input logic     mac_rx_valid_i,
    input logic     mac_rx_last_i,

    input logic                                                  verdict_wait_i,
    input segment_start_t                                        segment_start_i,
    input segment_end_t                                          segment_end_i,
    input segment_summary_t                                      summary_i,
    input session_status_t  [MAX_SESSIONS-1:0]                   session_status_i,
    input session_receive_t [MAX_SESSIONS-1:0]                   receive_i,
    input session_cfg_t     [MAX_SESSIONS-1:0]                   session_cfg_i,
    input logic             [CFG.sessions-1:0]                   queue_empty_i,
    input logic             [CFG.sessions-1:0]                   orders_off_i,
    input logic             [CFG.sessions-1:0]                   loss_i,
    input logic             [    COUNTERS-1:0][COUNT_STEP_W-1:0] count_steps_i
);

  localparam int unsigned SESSIONS = CFG.sessions;

  // Verdict timing classes
  localparam int unsigned TIMING_EARLY = 0;
  localparam int unsigned TIMING_BEFORE_LAST = 1;
  localparam int unsigned TIMING_LATE = 2;

  // Frame on the wire
  logic                                        frame_open_q = 1'b0;
  logic                                        frame_speculative_q = 1'b0;
  logic                                        frame_last_offered_q = 1'b0;
  logic          [SESSION_W-1:0]               frame_session_q = '0;
  segment_kind_e                               frame_kind_q = SEGMENT_RST;

  // History for the edge and sequence cases
  logic                                        late_pending_q = 1'b0;
  logic                                        rx_last_q = 1'b0;
  logic          [ SESSIONS-1:0]               orders_off_q = '0;
  logic          [ SESSIONS-1:0]               loss_q = '0;
  logic          [ SESSIONS-1:0]               syn_sent_q = '0;
  logic          [ SESSIONS-1:0]               window_opened_q = '0;
  logic          [ SESSIONS-1:0][WINDOW_W-1:0] window_q = '0;
  logic          [ SESSIONS-1:0][WINDOW_W-1:0] peer_window_q = '0;
  tcp_state_e    [ SESSIONS-1:0]               state_q = '{default: TCP_CLOSED};
  int unsigned                                 duplicates_q = 0;
  logic                                        rx_ack_in_frame;

  covergroup cg_tmq_oe_verdict_timing with function sample (int timing_pass);
    cp_timing: coverpoint timing_pass {
      bins early_reject = {2 * TIMING_EARLY};
      bins early_pass = {2 * TIMING_EARLY + 1};
      bins before_last_beat_reject = {2 * TIMING_BEFORE_LAST};
      bins before_last_beat_pass = {2 * TIMING_BEFORE_LAST + 1};
      bins late_reject = {2 * TIMING_LATE};
      bins late_pass = {2 * TIMING_LATE + 1};
    }
  endgroup

  covergroup cg_tmq_oe_verdict_meet with function sample (int meet);
    cp_meet: coverpoint meet {bins with_request = {1}; bins slot_mismatch = {2};}
  endgroup

  covergroup cg_tmq_oe_speculation with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins committed = {1}; bins reject_abort = {2}; bins late_abort = {3};
    }
  endgroup

  covergroup cg_tmq_oe_orders_off with function sample (int state);
    cp_orders_off: coverpoint state {
      bins data_frame_on_wire = {1}; bins messages_queued = {2}; bins verdicts_waiting = {3};
    }
  endgroup

  covergroup cg_tmq_oe_loss with function sample (int state);
    cp_loss: coverpoint state {
      bins messages_queued = {2}; bins verdicts_waiting = {3}; bins lost_reject = {4};
    }
  endgroup

  covergroup cg_tmq_oe_ack with function sample (int answer);
    cp_ack: coverpoint answer {
      bins accepted = {1};
      bins unknown_order = {2};
      bins exchange_reject = {3};
      bins malformed = {4};
      bins in_flight = {5};
      bins live = {6};
      bins disabled = {7};
      bins session_down = {8};
      bins session_lost = {9};
    }
  endgroup

  covergroup cg_tmq_oe_fill with function sample (int sign);
    cp_sign: coverpoint sign {bins positive = {1}; bins negative = {2};}
  endgroup

  covergroup cg_tmq_oe_drop with function sample (int reason);
    cp_reason: coverpoint reason {
      bins not_ipv4 = {DROP_NOT_IPV4};
      bins ip_header = {DROP_IP_HEADER};
      bins not_tcp = {DROP_NOT_TCP};
      bins address = {DROP_ADDRESS};
      bins ip_checksum = {DROP_IP_CHECKSUM};
      bins tcp_checksum = {DROP_TCP_CHECKSUM};
      bins no_session = {DROP_NO_SESSION};
      bins mac_error = {DROP_MAC_ERROR};
      bins length = {DROP_LENGTH};
    }
  endgroup

  covergroup cg_tmq_oe_tcp_event with function sample (int tcp_event);
    cp_event: coverpoint tcp_event {
      bins duplicate_ack = {1};
      bins timeout_retransmit = {2};
      bins fast_retransmit = {3};
      bins syn_retry = {4};
      bins probe = {5};
      bins window_update = {6};
      bins peer_window_opened = {7};
      bins rst_sent = {8};
      bins ack_during_frame = {9};
    }
  endgroup

  covergroup cg_tmq_oe_tcp_state with function sample (tcp_state_e state);
    cp_state: coverpoint state {
      bins closed = {TCP_CLOSED};
      bins syn_sent = {TCP_SYN_SENT};
      bins established = {TCP_ESTABLISHED};
      bins fin_wait_1 = {TCP_FIN_WAIT_1};
      bins fin_wait_2 = {TCP_FIN_WAIT_2};
      bins closing = {TCP_CLOSING};
      bins time_wait = {TCP_TIME_WAIT};
      bins close_wait = {TCP_CLOSE_WAIT};
      bins last_ack = {TCP_LAST_ACK};
    }
  endgroup

  covergroup cg_tmq_oe_backpressure with function sample (int port);
    cp_port: coverpoint port {
      bins ack_stalled = {1};
      bins fill_stalled = {2};
      bins mac_tx_stalled = {3};
      bins mac_tx_last_stalled = {4};
    }
  endgroup

  covergroup cg_tmq_oe_receive with function sample (int frames);
    cp_frames: coverpoint frames {bins back_to_back = {1};}
  endgroup

  cg_tmq_oe_verdict_timing cover_verdict_timing = new();
  cg_tmq_oe_verdict_meet   cover_verdict_meet = new();
  cg_tmq_oe_speculation    cover_speculation = new();
  cg_tmq_oe_orders_off     cover_orders_off = new();
  cg_tmq_oe_loss           cover_loss = new();
  cg_tmq_oe_ack            cover_ack = new();
  cg_tmq_oe_fill           cover_fill = new();
  cg_tmq_oe_drop           cover_drop = new();
  cg_tmq_oe_tcp_event      cover_tcp_event = new();
  cg_tmq_oe_tcp_state      cover_tcp_state = new();
  cg_tmq_oe_backpressure   cover_backpressure = new();
  cg_tmq_oe_receive        cover_receive = new();

  function automatic logic data_frame_of(int unsigned session);
    return frame_open_q && frame_session_q == SESSION_W'(session) && frame_kind_q == SEGMENT_DATA;
  endfunction

  assign rx_ack_in_frame = summary_i.valid && summary_i.flags[TCP_ACK] && frame_open_q;

  // Follow the frame on the wire from its segment start to its end
  always @(posedge clk) begin
    if (!rst_sync_ni) begin
      frame_open_q <= 1'b0;
      frame_last_offered_q <= 1'b0;
    end else if (segment_start_i.valid) begin
      frame_open_q <= 1'b1;
      frame_speculative_q <= segment_start_i.speculative;
      frame_last_offered_q <= 1'b0;
      frame_session_q <= segment_start_i.session;
      frame_kind_q <= segment_start_i.kind;
    end else if (segment_end_i.valid) begin
      frame_open_q <= 1'b0;
    end else if (mac_tx_valid_o && mac_tx_last_o) begin
      frame_last_offered_q <= 1'b1;
    end
  end

  // Sample each case in the cycle it happens
  always @(posedge clk) begin
    if (rst_sync_ni) begin
      // Verdict by the state of its frame when it is taken
      if (verdict_valid_i && verdict_ready_o) begin
        if (late_pending_q) begin
          cover_verdict_timing.sample(2 * TIMING_LATE + int'(verdict_i.pass));
        end else if (frame_open_q && frame_speculative_q && !frame_last_offered_q) begin
          cover_verdict_timing.sample(2 * TIMING_BEFORE_LAST + int'(verdict_i.pass));
        end else if (!(frame_open_q && frame_speculative_q)) begin
          cover_verdict_timing.sample(2 * TIMING_EARLY + int'(verdict_i.pass));
        end
      end

      // Verdicts that meet a request
      if (req_valid_i && req_ready_o && verdict_valid_i) begin
        cover_verdict_meet.sample(1);
      end
      if (count_steps_i[COUNT_VERDICT_MISMATCH] != '0) begin
        cover_verdict_meet.sample(2);
      end

      // Speculative frame outcomes
      if (count_steps_i[COUNT_SPEC_COMMITTED] != '0) cover_speculation.sample(1);
      if (count_steps_i[COUNT_SPEC_REJECTED] != '0) cover_speculation.sample(2);
      if (count_steps_i[COUNT_SPEC_LATE] != '0) cover_speculation.sample(3);

      // Orders-off and loss as each starts, with what the session holds
      for (int unsigned session = 0; session < SESSIONS; session++) begin
        if (orders_off_i[session] && !orders_off_q[session]) begin
          if (data_frame_of(session)) cover_orders_off.sample(1);
          if (!queue_empty_i[session]) cover_orders_off.sample(2);
          if (verdict_wait_i) cover_orders_off.sample(3);
        end
        if (loss_i[session] && !loss_q[session]) begin
          if (!queue_empty_i[session]) cover_loss.sample(2);
          if (verdict_wait_i) cover_loss.sample(3);
        end
      end

      // Ack by status and reason
      if (ack_valid_o && ack_ready_i) begin
        unique case (ack_o.status)
          ACK_ACCEPTED: cover_ack.sample(1);
          ACK_REJECT_UNKNOWN: cover_ack.sample(2);
          ACK_REJECT_OTHER: begin
            if (ack_o.reason >= REASON_EXCHANGE) begin
              cover_ack.sample(3);
            end else if (ack_o.reason >= REASON_FIRST && ack_o.reason <= REASON_SESSION_LOST) begin
              cover_ack.sample(4 + int'(ack_o.reason) - int'(REASON_FIRST));
            end
            if (ack_o.reason == REASON_SESSION_LOST) begin
              cover_loss.sample(4);
            end
          end
          default: ;
        endcase
      end

      // Fill by sign
      if (fill_valid_o && fill_ready_i) begin
        if (fill_o.quantity > 0) cover_fill.sample(1);
        if (fill_o.quantity < 0) cover_fill.sample(2);
      end

      // Receive drops by reason
      for (int unsigned reason = 0; reason < DROPS; reason++) begin
        if (count_steps_i[COUNT_DROPS+reason] != '0) cover_drop.sample(int'(reason));
      end

      // Retransmissions by their cause, probes and window updates
      if (count_steps_i[COUNT_DUPLICATE_ACKS] != '0) cover_tcp_event.sample(1);
      if (segment_start_i.valid) begin
        unique case (segment_start_i.kind)
          SEGMENT_RETRANSMIT: cover_tcp_event.sample(duplicates_q >= 3 ? 3 : 2);
          SEGMENT_SYN: if (syn_sent_q[segment_start_i.session]) cover_tcp_event.sample(4);
          SEGMENT_PROBE: cover_tcp_event.sample(5);
          SEGMENT_ACK: if (window_opened_q[segment_start_i.session]) cover_tcp_event.sample(6);
          default: ;
        endcase
      end
      for (int unsigned session = 0; session < SESSIONS; session++) begin
        if (peer_window_q[session] == '0 && session_status_i[session].peer_window != '0 &&
            session_status_i[session].state == TCP_ESTABLISHED &&
            state_q[session] == TCP_ESTABLISHED) begin
          cover_tcp_event.sample(7);
        end
      end
      if (count_steps_i[COUNT_RST_SENT] != '0) cover_tcp_event.sample(8);
      if (rx_ack_in_frame) cover_tcp_event.sample(9);

      // TCP states as each session enters them
      for (int unsigned session = 0; session < SESSIONS; session++) begin
        if (session_status_i[session].state != state_q[session]) begin
          cover_tcp_state.sample(session_status_i[session].state);
        end
      end

      // Output ports held while valid
      if (ack_valid_o && !ack_ready_i) cover_backpressure.sample(1);
      if (fill_valid_o && !fill_ready_i) cover_backpressure.sample(2);
      if (mac_tx_valid_o && !mac_tx_ready_i && !mac_tx_last_o) cover_backpressure.sample(3);
      if (mac_tx_valid_o && !mac_tx_ready_i && mac_tx_last_o) cover_backpressure.sample(4);

      // Received frame starting in the cycle after the last beat of the one before
      if (rx_last_q && mac_rx_valid_i) cover_receive.sample(1);
    end
  end

  // Keep the history that the cases compare against
  always @(posedge clk) begin
    if (!rst_sync_ni) begin
      late_pending_q <= 1'b0;
      orders_off_q <= '0;
      loss_q <= '0;
      syn_sent_q <= '0;
      window_opened_q <= '0;
      duplicates_q <= 0;
      rx_last_q <= 1'b0;
    end else begin
      // A late abort leaves its verdict to come after the frame
      if (count_steps_i[COUNT_SPEC_LATE] != '0) begin
        late_pending_q <= 1'b1;
      end else if (verdict_valid_i && verdict_ready_o) begin
        late_pending_q <= 1'b0;
      end

      // Count duplicate ACKs since the last retransmission
      if (segment_start_i.valid && segment_start_i.kind == SEGMENT_RETRANSMIT) begin
        duplicates_q <= 0;
      end else if (count_steps_i[COUNT_DUPLICATE_ACKS] != '0) begin
        duplicates_q <= duplicates_q + 1;
      end

      // Mark a SYN sent until the session is closed again, and a window that reopened past
      // one MSS until the session's next segment
      for (int unsigned session = 0; session < SESSIONS; session++) begin
        if (session_status_i[session].state == TCP_CLOSED) begin
          syn_sent_q[session] <= 1'b0;
        end else if (segment_start_i.valid && segment_start_i.session == SESSION_W'(session) &&
                     segment_start_i.kind == SEGMENT_SYN) begin
          syn_sent_q[session] <= 1'b1;
        end
        if (window_q[session] < session_cfg_i[session].mss &&
            receive_i[session].window >= session_cfg_i[session].mss &&
            session_status_i[session].state == TCP_ESTABLISHED) begin
          window_opened_q[session] <= 1'b1;
        end else if (segment_start_i.valid && segment_start_i.session == SESSION_W'(session)) begin
          window_opened_q[session] <= 1'b0;
        end
      end

      orders_off_q <= orders_off_i;
      loss_q <= loss_i;
      rx_last_q <= mac_rx_valid_i && mac_rx_last_i;
    end
    for (int unsigned session = 0; session < SESSIONS; session++) begin
      state_q[session] <= session_status_i[session].state;
      window_q[session] <= receive_i[session].window;
      peer_window_q[session] <= session_status_i[session].peer_window;
    end
  end

endmodule

// Attach the cover points to every order-entry top
bind tmq_oe_top tmq_oe_cover #(
    .CFG(CFG)
) u_cover (
    .clk             (clk),
    .rst_sync_ni     (rst_sync_n),
    .req_valid_i     (req_valid_i),
    .req_ready_o     (req_ready_o),
    .verdict_valid_i (verdict_valid_i),
    .verdict_ready_o (verdict_ready_o),
    .verdict_i       (verdict_i),
    .ack_valid_o     (ack_valid_o),
    .ack_ready_i     (ack_ready_i),
    .ack_o           (ack_o),
    .fill_valid_o    (fill_valid_o),
    .fill_ready_i    (fill_ready_i),
    .fill_o          (fill_o),
    .mac_tx_valid_o  (mac_tx_valid_o),
    .mac_tx_ready_i  (mac_tx_ready_i),
    .mac_tx_last_o   (mac_tx_last_o),
    .mac_rx_valid_i  (mac_rx_valid_i),
    .mac_rx_last_i   (mac_rx_last_i),
    .verdict_wait_i  (verdict_wait),
    .segment_start_i (segment_start),
    .segment_end_i   (segment_end),
    .summary_i       (summary),
    .session_status_i(session_status),
    .receive_i       (receive_all),
    .session_cfg_i   (session_cfg),
    .queue_empty_i   (queue_empty),
    .orders_off_i    (orders_off),
    .loss_i          (loss),
    .count_steps_i   (count_steps)
);
