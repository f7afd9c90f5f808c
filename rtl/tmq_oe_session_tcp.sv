// Order-entry TCP session

module tmq_oe_session_tcp
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic         tick_i,
    // The addresses and ports are the transmit and receive units' fields
    // verilator lint_off UNUSEDSIGNAL
    input global_cfg_t  global_cfg_i,
    input session_cfg_t session_cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic     command_valid_i,
    input command_e command_i,

    // Valid and session arrive decoded, and speculation does not matter here
    // verilator lint_off UNUSEDSIGNAL
    input logic             summary_valid_i,
    input segment_summary_t summary_i,

    input logic           start_valid_i,
    input segment_start_t start_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic           end_valid_i,
    input logic           end_commit_i,

    output session_want_t    want_o,
    output session_receive_t receive_o,
    output session_status_t  status_o,

    output logic             decode_start_o,
    output logic [SEQ_W-1:0] committed_o,
    input  logic [SEQ_W-1:0] consumed_i,
    input  logic             decode_idle_i,
    input  logic             protocol_error_i,

    input  logic          queue_empty_i,
    // Only the first message's length matters here
    // verilator lint_off UNUSEDSIGNAL
    input  sendq_status_t tx_status_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic          heartbeat_request_o,
    input  logic          heartbeat_taken_i,
    output logic          orders_off_o,
    output logic          loss_o,
    input  logic          flush_done_i,

    output logic orders_open_o,
    output logic sweep_request_o,
    input  logic sweep_busy_i,

    output logic        duplicate_o,
    output logic [15:0] received_o
);

  localparam int unsigned RX_RING = CFG.rx_ring_bytes;
  localparam int unsigned FREE_W = $clog2(RX_RING) + 1;
  localparam int unsigned WINDOW_MAX = 65535;
  localparam int unsigned MSS_MIN = 64;
  localparam int unsigned SETTLE = 5;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);
  localparam int unsigned WORD_BYTES = 8;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [FREE_W-1:0] free_t;

  typedef enum logic [1:0] {
    END_IDLE  = 2'd0,
    END_FLUSH = 2'd1,
    END_SWEEP = 2'd2,
    END_WAIT  = 2'd3
  } end_e;

  // Sequence order by serial arithmetic
  function automatic logic seq_lt(seq_t a, seq_t b);
    seq_t difference;
    difference = a - b;
    return difference[SEQ_W-1];
  endfunction

  function automatic logic synchronized(tcp_state_e state);
    return state != TCP_CLOSED && state != TCP_SYN_SENT;
  endfunction

  function automatic logic receiving(tcp_state_e state);
    return state == TCP_ESTABLISHED || state == TCP_FIN_WAIT_1 || state == TCP_FIN_WAIT_2;
  endfunction

  function automatic logic sending(tcp_state_e state);
    return state == TCP_ESTABLISHED || state == TCP_CLOSE_WAIT || state == TCP_FIN_WAIT_1 ||
        state == TCP_CLOSING || state == TCP_LAST_ACK;
  endfunction

  function automatic logic new_data_state(tcp_state_e state);
    return state == TCP_ESTABLISHED || state == TCP_CLOSE_WAIT;
  endfunction

  // The MSS register at least 64, against the peer's option, on words and at least 64
  function automatic logic [15:0] effective_mss(logic [15:0] register, logic [15:0] peer);
    logic [15:0] limit;
    limit = register < 16'(MSS_MIN) ? 16'(MSS_MIN) : register;
    limit = peer < limit ? peer : limit;
    limit = {limit[15:3], 3'b000};
    return limit < 16'(MSS_MIN) ? 16'(MSS_MIN) : limit;
  endfunction

  function automatic logic [15:0] doubled(logic [TICK_W-1:0] value, logic [TICK_W-1:0] maximum);
    logic [TICK_W:0] twice;
    twice = {value, 1'b0};
    return twice > {1'b0, maximum} ? maximum : twice[TICK_W-1:0];
  endfunction

  // Connection
  tcp_state_e                     state_q;
  tcp_state_e                     state_d;
  logic                           orders_on_q;
  logic                           orders_on_d;
  logic                           close_q;
  logic                           close_d;
  logic                           fin_sent_q;
  logic                           fin_sent_d;
  session_error_e                 last_error_q;
  session_error_e                 last_error_d;

  // Send sequence
  seq_t                           first_q;
  seq_t                           first_d;
  seq_t                           snd_una_q;
  seq_t                           snd_una_d;
  seq_t                           una_word_q;
  seq_t                           una_word_d;
  seq_t                           snd_nxt_q;
  seq_t                           snd_nxt_d;
  seq_t                           data_end_q;
  seq_t                           data_end_d;
  seq_t                           snd_max_q;
  seq_t                           snd_max_d;
  logic           [ WINDOW_W-1:0] peer_window_q;
  logic           [ WINDOW_W-1:0] peer_window_d;
  seq_t                           wl1_q;
  seq_t                           wl1_d;
  seq_t                           wl2_q;
  seq_t                           wl2_d;
  logic           [         15:0] mss_q;
  logic           [         15:0] mss_d;
  logic           [          1:0] duplicates_q;
  logic           [          1:0] duplicates_d;
  logic                           rewind_q;
  logic                           rewind_d;
  logic           [          7:0] retries_q;
  logic           [          7:0] retries_d;
  logic           [   TICK_W-1:0] rto_q;
  logic           [   TICK_W-1:0] rto_d;
  logic                           answered_q;
  logic                           answered_d;

  // Receive sequence and ring
  seq_t                           rcv_nxt_q;
  seq_t                           rcv_nxt_d;
  seq_t                           committed_q;
  seq_t                           committed_d;
  free_t                          free_base_q;
  free_t                          free_base_d;
  logic           [ WINDOW_W-1:0] window_q;
  logic           [ WINDOW_W-1:0] window_d;
  free_t                          free_held;
  free_t                          free_kept;
  logic           [ WINDOW_W-1:0] threshold_q;
  logic                           below_q;
  logic                           below;

  // Wants
  logic                           ack_owed_q;
  logic                           ack_owed_d;
  logic                           probe_owed_q;
  logic                           probe_owed_d;
  logic                           syn_owed_q;
  logic                           syn_owed_d;
  logic                           rst_q;
  logic                           rst_d;
  seq_t                           rst_seq_q;
  seq_t                           rst_seq_d;
  seq_t                           rst_ack_q;
  seq_t                           rst_ack_d;
  logic                           rst_with_ack_q;
  logic                           rst_with_ack_d;
  logic                           heartbeat_q;
  logic                           heartbeat_d;
  logic           [         15:0] ip_id_q;
  logic           [         15:0] ip_id_d;
  logic           [COUNTER_W-1:0] retransmissions_q;
  logic           [COUNTER_W-1:0] retransmissions_d;
  logic           [ SETTLE_W-1:0] settle_q;
  logic                           data_waits_q;

  // Segment on the wire
  logic                           open_q;
  logic                           open_d;
  segment_kind_e                  open_kind_q;
  seq_t                           open_end_q;
  logic                           open_follow_q;
  logic                           open_fin_q;
  logic                           open_payload_q;
  logic           [         15:0] pending_q;
  logic           [         15:0] pending_d;

  // Session end
  end_e                           end_q;
  end_e                           end_d;
  logic                           flushed_q;
  logic                           flushed_d;
  logic                           skip_drain_q;
  logic                           skip_drain_d;
  logic                           drained_q;
  logic                           loss_q;
  logic                           alert_q;
  logic                           alert_d;
  logic                           decode_start_q;
  logic                           orders_off_q;
  logic                           orders_off_d;
  logic                           duplicate_q;
  logic                           duplicate_d;

  // Received segment
  logic                           rx_apply;
  logic                           rx_ack_owed;
  logic                           rx_rst;
  seq_t                           rx_rst_seq;
  seq_t                           rx_rst_ack;
  logic                           rx_rst_with_ack;
  logic                           rx_reset;
  logic                           rx_establish;
  logic           [         15:0] rx_mss;
  seq_t                           rx_seq;
  seq_t                           rx_ack;
  logic           [ WINDOW_W-1:0] rx_window;
  logic                           rx_advance;
  seq_t                           rx_ack_word;
  logic                           rx_pull;
  logic                           rx_all_acked;
  // Events since the waiting segment's compare
  logic                           max_moved_q;
  logic                           max_moved_d;
  logic                           reconnected_q;
  logic                           reconnected_d;
  logic                           rx_duplicate;
  logic                           rx_window_take;
  logic                           rx_receive;
  seq_t                           rx_rcv_nxt;
  logic                           rx_keep;
  seq_t                           rx_committed;
  free_t                          rx_free_base;
  logic                           rx_fin;
  logic                           rx_state_valid;
  tcp_state_e                     rx_state;
  logic                           rx_finished;
  logic                           rx_time_wait;

  // Closing
  logic                           close_now;
  logic                           abort_now;
  session_error_e                 close_error;

  // Timers
  logic                           resend_load;
  logic           [   TICK_W-1:0] resend_value;
  logic                           resend_stop;
  logic                           resend_running;
  logic                           resend_expire;
  logic                           delayed_load;
  logic                           delayed_stop;
  logic                           delayed_running;
  logic                           delayed_expire;
  logic           [MSG_LEN_W-1:0] first_bytes;
  logic                           window_short_q;
  logic                           peer_closed;
  logic                           probe_answered;
  logic                           persist_enable;
  logic                           persist_running;
  logic                           persist_expire;
  logic                           heartbeat_enable;
  logic                           heartbeat_restart;
  logic                           heartbeat_running;
  logic                           heartbeat_expire;

  // Limits and wants
  logic           [         15:0] new_limit;
  logic           [         15:0] retransmit_limit;
  logic                           nxt_at_end;
  logic                           first_syn_owed;
  logic                           rewind_apply;
  logic                           segment_kind_data;
  logic                           open_kind_data;
  logic                           open_kind_sequenced;

  assign nxt_at_end = snd_nxt_q == data_end_q;

  // The first SYN of a connection carries identification 0, so it goes ahead of any RST, and a
  // frame started before it was chosen before the CONNECT and keeps the old connection's count
  assign first_syn_owed = state_q == TCP_SYN_SENT && syn_owed_q && retries_q == '0;

  assign first_bytes = first_message_bytes(tx_status_i, global_cfg_i.speculation_enable);

  // The window is closed while it holds no whole word, or while nothing is outstanding and it
  // cannot take the first waiting message. In the second case no ACK is due to open it.
  assign peer_closed = peer_window_q < WINDOW_W'(WORD_BYTES) || window_short_q;
  assign probe_answered = sending(state_q) && peer_closed && answered_q;
  assign segment_kind_data = start_i.kind == SEGMENT_DATA || start_i.kind == SEGMENT_HEARTBEAT;
  assign open_kind_data = open_kind_q == SEGMENT_DATA || open_kind_q == SEGMENT_HEARTBEAT;
  assign open_kind_sequenced = open_kind_data || open_kind_q == SEGMENT_RETRANSMIT ||
      open_kind_q == SEGMENT_FIN;

  // Received segment, applied unless a segment end or a command takes the cycle
  tmq_oe_session_receive #(
      .FREE_W(FREE_W)
  ) u_receive (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .summary_valid_i(summary_valid_i),
      .summary_i      (summary_i),
      .mss_register_i (session_cfg_i.mss),
      .hold_i         (end_valid_i || command_valid_i || protocol_error_i),
      .state_i        (state_q),
      .fin_sent_i     (fin_sent_q),
      .first_i        (first_q),
      .snd_una_i      (snd_una_q),
      .snd_nxt_i      (snd_nxt_q),
      .snd_max_i      (snd_max_q),
      .max_moved_i    (max_moved_q),
      .reconnected_i  (reconnected_q),
      .wl1_i          (wl1_q),
      .wl2_i          (wl2_q),
      .peer_window_i  (peer_window_q),
      .rcv_nxt_i      (rcv_nxt_q),
      .window_i       (window_q),
      .committed_i    (committed_q),
      .free_base_i    (free_base_q),
      .apply_o        (rx_apply),
      .ack_owed_o     (rx_ack_owed),
      .rst_o          (rx_rst),
      .rst_seq_o      (rx_rst_seq),
      .rst_ack_o      (rx_rst_ack),
      .rst_with_ack_o (rx_rst_with_ack),
      .reset_o        (rx_reset),
      .establish_o    (rx_establish),
      .mss_o          (rx_mss),
      .seq_o          (rx_seq),
      .ack_o          (rx_ack),
      .window_o       (rx_window),
      .advance_o      (rx_advance),
      .ack_word_o     (rx_ack_word),
      .pull_o         (rx_pull),
      .all_acked_o    (rx_all_acked),
      .duplicate_o    (rx_duplicate),
      .window_take_o  (rx_window_take),
      .receive_o      (rx_receive),
      .rcv_nxt_o      (rx_rcv_nxt),
      .keep_o         (rx_keep),
      .committed_o    (rx_committed),
      .free_base_o    (rx_free_base),
      .fin_o          (rx_fin),
      .received_o     (received_o),
      .state_valid_o  (rx_state_valid),
      .state_o        (rx_state),
      .finished_o     (rx_finished),
      .time_wait_o    (rx_time_wait)
  );

  assign rewind_apply = rewind_q && !open_q && !start_valid_i && !rx_apply;

  // Next state, in rising priority: timers, segment start and end, the received segment,
  // commands, the session's end and CONNECT
  always_comb begin
    state_d           = state_q;
    orders_on_d       = orders_on_q;
    close_d           = close_q;
    fin_sent_d        = fin_sent_q;
    last_error_d      = last_error_q;
    first_d           = first_q;
    snd_una_d         = snd_una_q;
    una_word_d        = una_word_q;
    snd_nxt_d         = snd_nxt_q;
    data_end_d        = data_end_q;
    snd_max_d         = snd_max_q;
    peer_window_d     = peer_window_q;
    wl1_d             = wl1_q;
    wl2_d             = wl2_q;
    mss_d             = mss_q;
    duplicates_d      = duplicates_q;
    rewind_d          = rewind_q;
    retries_d         = retries_q;
    rto_d             = rto_q;
    answered_d        = answered_q;
    rcv_nxt_d         = rcv_nxt_q;
    committed_d       = committed_q;
    free_base_d       = free_base_q;
    ack_owed_d        = ack_owed_q;
    probe_owed_d      = probe_owed_q;
    syn_owed_d        = syn_owed_q;
    rst_d             = rst_q;
    rst_seq_d         = rst_seq_q;
    rst_ack_d         = rst_ack_q;
    rst_with_ack_d    = rst_with_ack_q;
    heartbeat_d       = heartbeat_q && !heartbeat_taken_i;
    ip_id_d           = ip_id_q;
    retransmissions_d = retransmissions_q;
    open_d            = open_q;
    max_moved_d       = max_moved_q && !summary_valid_i;
    reconnected_d     = reconnected_q && !summary_valid_i;
    pending_d         = pending_q;
    end_d             = end_q;
    flushed_d         = flushed_q || flush_done_i;
    skip_drain_d      = skip_drain_q;
    alert_d           = 1'b0;
    orders_off_d      = 1'b0;
    duplicate_d       = 1'b0;
    close_now         = 1'b0;
    abort_now         = 1'b0;
    close_error       = ERROR_NONE;
    resend_load       = 1'b0;
    resend_value      = rto_q;
    resend_stop       = 1'b0;
    delayed_load      = 1'b0;
    delayed_stop      = 1'b0;
    heartbeat_restart = 1'b0;

    // Timer expiries. While the peer's window is closed, an expiry also owes a probe,
    // and an expiry after an answer from the peer is not a retry, so a peer that keeps
    // answering the probes keeps the session open.
    if (resend_expire) begin
      answered_d = 1'b0;
      if (state_q == TCP_TIME_WAIT) begin
        close_now = 1'b1;
      end else if (state_q == TCP_FIN_WAIT_2) begin
        abort_now   = 1'b1;
        close_error = ERROR_FIN_TIMEOUT;
      end else if (retries_q >= global_cfg_i.retry_limit && !probe_answered) begin
        if (state_q == TCP_SYN_SENT) begin
          close_now   = 1'b1;
          close_error = ERROR_SYN_RETRIES;
        end else begin
          abort_now   = 1'b1;
          close_error = ERROR_RETRIES;
        end
      end else begin
        retries_d = probe_answered ? 8'd0 : retries_q + 8'd1;
        rto_d     = doubled(rto_q, global_cfg_i.rto_max);
        if (state_q == TCP_SYN_SENT) begin
          syn_owed_d = 1'b1;
        end else begin
          rewind_d     = 1'b1;
          duplicates_d = '0;
          resend_load  = 1'b1;
          resend_value = doubled(rto_q, global_cfg_i.rto_max);
          if (peer_closed) begin
            probe_owed_d = 1'b1;
          end
        end
      end
    end
    if (delayed_expire) begin
      ack_owed_d = 1'b1;
    end
    if (persist_expire) begin
      probe_owed_d = 1'b1;
    end
    if (heartbeat_expire) begin
      heartbeat_d = 1'b1;
    end
    if (!peer_closed) begin
      probe_owed_d = 1'b0;
    end

    // Segment start: every segment but a SYN or an RST carries rcv_nxt
    if (start_valid_i) begin
      open_d    = 1'b1;
      pending_d = segment_kind_data ? start_i.length : '0;
      if (!first_syn_owed || start_i.kind == SEGMENT_SYN) begin
        ip_id_d = ip_id_q + 16'd1;
      end
      unique case (start_i.kind)
        // A SYN chosen just before a close still goes out, but starts no timer in CLOSED
        SEGMENT_SYN: begin
          syn_owed_d   = 1'b0;
          resend_load  = state_q == TCP_SYN_SENT;
          resend_value = rto_q;
        end
        // Keep an RST owed since this one was chosen
        SEGMENT_RST: begin
          if (start_i.seq == rst_seq_q && start_i.flags[TCP_ACK] == rst_with_ack_q) begin
            rst_d = 1'b0;
          end
        end
        SEGMENT_PROBE: probe_owed_d = 1'b0;
        SEGMENT_RETRANSMIT: retransmissions_d = retransmissions_q + COUNTER_W'(1);
        default: ;
      endcase
      if (start_i.kind != SEGMENT_SYN && start_i.kind != SEGMENT_RST) begin
        ack_owed_d   = 1'b0;
        delayed_stop = 1'b1;
      end
    end

    // Segment end: a commit sets snd_nxt to the larger of itself and the segment's end,
    // unless a move back is pending or already happened since the segment was chosen
    if (end_valid_i) begin
      open_d    = 1'b0;
      pending_d = '0;
      if (end_commit_i && synchronized(state_q) && open_kind_sequenced) begin
        if (open_follow_q && !rewind_q && seq_lt(snd_nxt_q, open_end_q)) begin
          snd_nxt_d = open_end_q;
        end
        if (open_kind_data) begin
          data_end_d  = open_end_q;
          snd_max_d   = open_end_q;
          max_moved_d = 1'b1;
        end
        if (open_fin_q && !fin_sent_q) begin
          fin_sent_d  = 1'b1;
          snd_max_d   = open_end_q;
          max_moved_d = 1'b1;
          if (state_q == TCP_ESTABLISHED) begin
            state_d     = TCP_FIN_WAIT_1;
            orders_on_d = 1'b0;
          end else if (state_q == TCP_CLOSE_WAIT) begin
            state_d = TCP_LAST_ACK;
          end
        end
        if (!resend_running && (open_kind_data || open_fin_q)) begin
          resend_load  = 1'b1;
          resend_value = rto_q;
        end
        heartbeat_restart = open_payload_q;
      end
    end

    // Move snd_nxt back at a frame boundary
    if (rewind_apply) begin
      snd_nxt_d = una_word_q;
      rewind_d  = 1'b0;
    end

    // Received segment
    if (rx_rst) begin
      rst_d          = 1'b1;
      rst_seq_d      = rx_rst_seq;
      rst_ack_d      = rx_rst_ack;
      rst_with_ack_d = rx_rst_with_ack;
    end
    if (rx_reset) begin
      close_now   = 1'b1;
      close_error = ERROR_RESET;
    end
    if (rx_finished) begin
      close_now = 1'b1;
    end
    if (rx_ack_owed) begin
      ack_owed_d = 1'b1;
    end
    if (rx_establish) begin
      snd_una_d     = first_q;
      una_word_d    = first_q;
      snd_nxt_d     = first_q;
      data_end_d    = first_q;
      snd_max_d     = first_q;
      peer_window_d = rx_window;
      wl1_d         = rx_seq;
      wl2_d         = rx_ack;
      mss_d         = rx_mss;
      syn_owed_d    = 1'b0;
      retries_d     = '0;
      rto_d         = global_cfg_i.rto_initial;
      resend_stop   = 1'b1;
      resend_load   = 1'b0;
    end

    // Acknowledgment and duplicates
    if (rx_advance) begin
      snd_una_d    = rx_ack;
      una_word_d   = rx_ack_word;
      duplicates_d = '0;
      retries_d    = '0;
      rto_d        = global_cfg_i.rto_initial;
      if (rx_pull) begin
        snd_nxt_d = rx_ack_word;
      end
      resend_stop  = rx_all_acked;
      resend_load  = !rx_all_acked;
      resend_value = global_cfg_i.rto_initial;
    end
    if (rx_duplicate) begin
      duplicate_d = 1'b1;
      if (duplicates_q == 2'd2) begin
        duplicates_d = '0;
        rewind_d     = 1'b1;
      end else begin
        duplicates_d = duplicates_q + 2'd1;
      end
    end

    // Peer window, and any ACK as an answer of the peer
    if (rx_window_take) begin
      peer_window_d = rx_window;
      wl1_d         = rx_seq;
      wl2_d         = rx_ack;
    end
    if (rx_window_take || rx_advance) begin
      answered_d = 1'b1;
    end

    // Payload, FIN and the states they lead to
    if (rx_receive) begin
      rcv_nxt_d = rx_rcv_nxt;
    end
    if (rx_keep) begin
      committed_d = rx_committed;
      free_base_d = rx_free_base;
      if (global_cfg_i.delayed_ack == '0) begin
        ack_owed_d = 1'b1;
      end else if (!delayed_running) begin
        delayed_load = 1'b1;
      end
    end
    if (rx_fin) begin
      delayed_load = 1'b0;
      delayed_stop = 1'b1;
    end
    if (rx_state_valid) begin
      state_d = rx_state;
      if (rx_state != TCP_ESTABLISHED) begin
        orders_on_d = 1'b0;
      end
    end
    if (rx_time_wait) begin
      resend_stop  = 1'b0;
      resend_load  = 1'b1;
      resend_value = global_cfg_i.time_wait;
    end

    // Commands
    if (command_valid_i) begin
      unique case (command_i)
        COMMAND_CLOSE: begin
          orders_on_d = 1'b0;
          close_d     = 1'b1;
        end
        COMMAND_ABORT: begin
          abort_now   = 1'b1;
          close_error = ERROR_ABORTED;
        end
        // Orders stay closed once CLOSE was taken, since the FIN must follow the last message
        COMMAND_ORDERS_ON: orders_on_d = !close_q;
        COMMAND_ORDERS_OFF: begin
          orders_on_d  = 1'b0;
          orders_off_d = 1'b1;
        end
        default: ;
      endcase
    end
    if (protocol_error_i && state_q != TCP_CLOSED) begin
      abort_now    = 1'b1;
      close_error  = ERROR_PROTOCOL;
      skip_drain_d = 1'b1;
    end

    // Session end: flush, decoder drained, sweep, alert
    unique case (end_q)
      END_FLUSH: begin
        if (flushed_q && (skip_drain_q || drained_q)) begin
          end_d = END_SWEEP;
        end
      end
      END_SWEEP: end_d = END_WAIT;
      END_WAIT: begin
        if (!sweep_busy_i) begin
          end_d   = END_IDLE;
          alert_d = 1'b1;
        end
      end
      default:   ;
    endcase

    // Close the session, with an RST at snd_nxt for an abort
    if ((close_now || abort_now) && state_q != TCP_CLOSED) begin
      state_d      = TCP_CLOSED;
      orders_on_d  = 1'b0;
      close_d      = 1'b0;
      last_error_d = close_error;
      syn_owed_d   = 1'b0;
      ack_owed_d   = 1'b0;
      probe_owed_d = 1'b0;
      heartbeat_d  = 1'b0;
      rewind_d     = 1'b0;
      end_d        = END_FLUSH;
      flushed_d    = 1'b0;
      resend_stop  = 1'b1;
      delayed_stop = 1'b1;
      if (abort_now) begin
        rst_d          = 1'b1;
        rst_seq_d      = snd_nxt_q;
        rst_ack_d      = rcv_nxt_q;
        rst_with_ack_d = 1'b1;
      end
    end

    // CONNECT, allowed only in CLOSED once the sweep has ended
    if (command_valid_i && command_i == COMMAND_CONNECT) begin
      state_d           = TCP_SYN_SENT;
      orders_on_d       = 1'b0;
      close_d           = 1'b0;
      fin_sent_d        = 1'b0;
      last_error_d      = ERROR_NONE;
      first_d           = session_cfg_i.iss + SEQ_W'(1);
      snd_una_d         = session_cfg_i.iss;
      una_word_d        = session_cfg_i.iss;
      snd_nxt_d         = session_cfg_i.iss;
      data_end_d        = session_cfg_i.iss;
      snd_max_d         = session_cfg_i.iss;
      reconnected_d     = 1'b1;
      peer_window_d     = '0;
      wl1_d             = '0;
      wl2_d             = '0;
      mss_d             = effective_mss(session_cfg_i.mss, 16'(MSS_DEFAULT));
      duplicates_d      = '0;
      rewind_d          = 1'b0;
      retries_d         = '0;
      rto_d             = global_cfg_i.rto_initial;
      answered_d        = 1'b0;
      rcv_nxt_d         = '0;
      committed_d       = '0;
      free_base_d       = free_t'(RX_RING);
      ack_owed_d        = 1'b0;
      probe_owed_d      = 1'b0;
      syn_owed_d        = 1'b1;
      heartbeat_d       = 1'b0;
      ip_id_d           = '0;
      retransmissions_d = '0;
      skip_drain_d      = 1'b0;
      resend_stop       = 1'b1;
      delayed_stop      = 1'b1;
    end
  end

  // Timers: the retransmission timer also times TIME_WAIT and FIN_WAIT_2, when nothing is
  // outstanding
  assign persist_enable = sending(state_d) && peer_closed && data_waits_q;
  assign heartbeat_enable = state_d == TCP_ESTABLISHED && global_cfg_i.heartbeat_idle != '0 &&
      !close_d;

  tmq_oe_session_timer u_resend_timer (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .tick_i   (tick_i),
      .load_i   (resend_load),
      .value_i  (resend_value),
      .stop_i   (resend_stop),
      .running_o(resend_running),
      .expire_o (resend_expire)
  );

  tmq_oe_session_timer u_delayed_timer (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .tick_i   (tick_i),
      .load_i   (delayed_load),
      .value_i  (global_cfg_i.delayed_ack),
      .stop_i   (delayed_stop || !receiving(state_d)),
      .running_o(delayed_running),
      .expire_o (delayed_expire)
  );

  tmq_oe_session_timer u_persist_timer (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .tick_i   (tick_i),
      .load_i   (!persist_running),
      .value_i  (global_cfg_i.persist),
      .stop_i   (!persist_enable),
      .running_o(persist_running),
      .expire_o (persist_expire)
  );

  tmq_oe_session_timer u_heartbeat_timer (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .tick_i   (tick_i),
      .load_i   (!heartbeat_running || heartbeat_restart),
      .value_i  (global_cfg_i.heartbeat_idle),
      .stop_i   (!heartbeat_enable),
      .running_o(heartbeat_running),
      .expire_o (heartbeat_expire)
  );

  // Window: the free receive ring, with the decoder's count of this cycle. Both sums are
  // formed ahead of the kept-bytes decision, which arrives late from the apply stage.
  assign free_held = free_base_q + free_t'(consumed_i);
  assign free_kept = rx_free_base + free_t'(consumed_i);

  always_comb begin
    free_t free;
    free = rx_keep ? free_kept : free_held;
    if (!synchronized(state_d)) begin
      free = free_t'(RX_RING);
    end
    window_d = 32'(free) > WINDOW_MAX ? WINDOW_W'(WINDOW_MAX) : WINDOW_W'(free);
  end

  // Owe a window update when the window grows to the smaller of the MSS and the ring
  assign below = window_q < threshold_q;

  // Registers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= TCP_CLOSED;
      orders_on_q       <= 1'b0;
      close_q           <= 1'b0;
      fin_sent_q        <= 1'b0;
      last_error_q      <= ERROR_NONE;
      first_q           <= SEQ_W'(1);
      snd_una_q         <= '0;
      una_word_q        <= '0;
      snd_nxt_q         <= '0;
      data_end_q        <= '0;
      snd_max_q         <= '0;
      peer_window_q     <= '0;
      wl1_q             <= '0;
      wl2_q             <= '0;
      mss_q             <= 16'(MSS_MIN);
      duplicates_q      <= '0;
      rewind_q          <= 1'b0;
      retries_q         <= '0;
      rto_q             <= '0;
      answered_q        <= 1'b0;
      rcv_nxt_q         <= '0;
      committed_q       <= '0;
      free_base_q       <= free_t'(RX_RING);
      window_q          <= '0;
      threshold_q       <= '0;
      below_q           <= 1'b0;
      ack_owed_q        <= 1'b0;
      probe_owed_q      <= 1'b0;
      syn_owed_q        <= 1'b0;
      rst_q             <= 1'b0;
      rst_seq_q         <= '0;
      rst_ack_q         <= '0;
      rst_with_ack_q    <= 1'b0;
      heartbeat_q       <= 1'b0;
      ip_id_q           <= '0;
      retransmissions_q <= '0;
      settle_q          <= '0;
      data_waits_q      <= 1'b0;
      window_short_q    <= 1'b0;
      open_q            <= 1'b0;
      max_moved_q       <= 1'b0;
      reconnected_q     <= 1'b0;
      open_kind_q       <= SEGMENT_RST;
      open_end_q        <= '0;
      open_follow_q     <= 1'b0;
      open_fin_q        <= 1'b0;
      open_payload_q    <= 1'b0;
      pending_q         <= '0;
      end_q             <= END_IDLE;
      flushed_q         <= 1'b0;
      skip_drain_q      <= 1'b0;
      drained_q         <= 1'b0;
      loss_q            <= 1'b0;
      alert_q           <= 1'b0;
      decode_start_q    <= 1'b0;
      orders_off_q      <= 1'b0;
      duplicate_q       <= 1'b0;
    end else begin
      state_q <= state_d;
      orders_on_q <= orders_on_d;
      close_q <= close_d;
      fin_sent_q <= fin_sent_d;
      last_error_q <= last_error_d;
      first_q <= first_d;
      snd_una_q <= snd_una_d;
      una_word_q <= una_word_d;
      snd_nxt_q <= snd_nxt_d;
      data_end_q <= data_end_d;
      snd_max_q <= snd_max_d;
      peer_window_q <= peer_window_d;
      wl1_q <= wl1_d;
      wl2_q <= wl2_d;
      mss_q <= mss_d;
      duplicates_q <= duplicates_d;
      rewind_q <= rewind_d;
      retries_q <= retries_d;
      rto_q <= rto_d;
      answered_q <= answered_d;
      rcv_nxt_q <= rcv_nxt_d;
      committed_q <= committed_d;
      free_base_q <= free_base_d;
      window_q <= window_d;
      threshold_q <= 32'(mss_q) < RX_RING ? mss_q : WINDOW_W'(RX_RING);
      below_q <= below;
      ack_owed_q <= ack_owed_d || (below_q && !below && receiving(
          state_q
      ) && !(close_now || abort_now));
      probe_owed_q <= probe_owed_d;
      syn_owed_q <= syn_owed_d;
      rst_q <= rst_d;
      rst_seq_q <= rst_seq_d;
      rst_ack_q <= rst_ack_d;
      rst_with_ack_q <= rst_with_ack_d;
      heartbeat_q <= heartbeat_d;
      ip_id_q <= ip_id_d;
      retransmissions_q <= retransmissions_d;
      settle_q          <= (rx_apply || start_valid_i || end_valid_i || rewind_apply || command_valid_i) ?
          SETTLE_W'(SETTLE) : settle_q - SETTLE_W'(settle_q != '0);
      data_waits_q <= (!queue_empty_i && new_data_state(
          state_q
      ) && !fin_sent_q) || (!nxt_at_end && snd_nxt_q != snd_max_q);
      window_short_q <= new_data_state(state_q) && !fin_sent_q && snd_una_q == snd_max_q &&
          first_bytes != '0 && new_limit < 16'(first_bytes);
      open_q <= open_d;
      max_moved_q <= max_moved_d;
      reconnected_q <= reconnected_d;
      pending_q <= pending_d;
      end_q <= end_d;
      flushed_q <= flushed_d;
      skip_drain_q <= skip_drain_d;
      drained_q <= consumed_i == committed_q || decode_idle_i;
      loss_q <= end_d == END_FLUSH && end_q != END_FLUSH;
      alert_q <= alert_d;
      decode_start_q <= command_valid_i && command_i == COMMAND_CONNECT;
      orders_off_q <= orders_off_d;
      duplicate_q <= duplicate_d;
      if (start_valid_i) begin
        open_kind_q    <= start_i.kind;
        open_end_q     <= start_i.seq + SEQ_W'(start_i.length) + SEQ_W'(start_i.flags[TCP_FIN]);
        open_follow_q  <= snd_nxt_q == start_i.seq;
        open_fin_q     <= start_i.flags[TCP_FIN];
        open_payload_q <= start_i.length != '0;
      end
    end
  end

  // Send limits
  tmq_oe_session_limits #(
      .TX_RING_BYTES(CFG.tx_ring_bytes)
  ) u_limits (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .new_data_i        (new_data_state(state_q) && !fin_sent_q),
      .resend_i          (sending(state_q)),
      .snd_una_i         (snd_una_q),
      .snd_nxt_i         (snd_nxt_q),
      .data_end_i        (data_end_q),
      .pending_i         (pending_q),
      .peer_window_i     (peer_window_q),
      .phase_i           (first_q[2:0]),
      .new_limit_o       (new_limit),
      .retransmit_limit_o(retransmit_limit)
  );

  // What the session wants to send. Every want waits while a segment of the session is open.
  always_comb begin
    want_o = '0;
    want_o.rst = rst_q && !open_q && !first_syn_owed;
    want_o.rst_seq = rst_seq_q;
    want_o.rst_ack = rst_ack_q;
    want_o.rst_with_ack = rst_with_ack_q;
    want_o.syn = syn_owed_q && state_q == TCP_SYN_SENT && !open_q;
    want_o.ack = ack_owed_q && synchronized(state_q) && !open_q;
    want_o.retransmit = sending(state_q) && !open_q && !rewind_q && settle_q == '0 &&
        retransmit_limit != '0;
    // A FIN to send again is wanted alone only once snd_nxt is at its sequence number, and
    // below it only beside a wanted resend, so that it rides on the resent segment that ends at
    // it. The transmit unit sends a FIN alone whenever no resend is wanted.
    want_o.fin = !open_q && !rewind_q &&
        ((fin_sent_q && sending(state_q) && !new_data_state(state_q) && snd_nxt_q != snd_max_q &&
          (nxt_at_end || want_o.retransmit)) ||
         (!fin_sent_q && close_q && queue_empty_i && new_data_state(state_q) && nxt_at_end));
    want_o.data = new_data_state(state_q) && !fin_sent_q && !open_q && !rewind_q && nxt_at_end &&
        new_limit >= 16'd8;
    want_o.probe = probe_owed_q && peer_closed && sending(state_q) && !open_q;
    want_o.snd_nxt = snd_nxt_q;
    want_o.snd_max = snd_max_q;
    want_o.snd_una = snd_una_q;
    want_o.new_limit = new_limit;
    want_o.retransmit_limit = retransmit_limit;
    want_o.mss = mss_q;
    want_o.rcv_nxt = rcv_nxt_q;
    want_o.window = window_q;
    want_o.ip_id = ip_id_q;
  end

  // Receive unit, decoder and status
  assign receive_o.state = state_q;
  assign receive_o.rcv_nxt = rcv_nxt_q;
  assign receive_o.window = window_q;
  assign receive_o.committed = committed_q;

  assign committed_o = committed_q;
  assign decode_start_o = decode_start_q;
  assign heartbeat_request_o = heartbeat_q;
  assign orders_off_o = orders_off_q;
  assign loss_o = loss_q;
  assign orders_open_o = state_q == TCP_ESTABLISHED && orders_on_q;
  assign sweep_request_o = end_q == END_SWEEP;
  assign duplicate_o = duplicate_q;

  always_comb begin
    status_o                 = '0;
    status_o.state           = state_q;
    status_o.orders_on       = orders_on_q;
    status_o.sweep_running   = end_q != END_IDLE;
    status_o.last_error      = last_error_q;
    status_o.snd_una         = snd_una_q;
    status_o.snd_nxt         = snd_nxt_q;
    status_o.snd_max         = snd_max_q;
    status_o.rcv_nxt         = rcv_nxt_q;
    status_o.peer_window     = peer_window_q;
    status_o.retransmissions = retransmissions_q;
    status_o.alert           = alert_q;
  end

  // Send sequence order: snd_una's word, snd_nxt, snd_max
  assert property (@(posedge clk) disable iff (!rst_ni) synchronized(
      state_q
  ) |-> !seq_lt(
      snd_nxt_q, una_word_q
  ) && !seq_lt(
      snd_max_q, snd_nxt_q
  ) && !seq_lt(
      snd_max_q, snd_una_q
  ) && !seq_lt(
      snd_una_q, una_word_q
  ))
  else $error("tmq_oe_session_tcp: send sequence out of order");

  assert property (@(posedge clk) disable iff (!rst_ni) synchronized(
      state_q
  ) |-> snd_max_q == data_end_q + SEQ_W'(fin_sent_q))
  else $error("tmq_oe_session_tcp: snd_max apart from the end of data and the FIN");

  // State encoding
  assert property (@(posedge clk) disable iff (!rst_ni) state_q <= TCP_LAST_ACK)
  else $error("tmq_oe_session_tcp: illegal TCP state");

  // Commits only for a started segment, one segment at a time
  assert property (@(posedge clk) disable iff (!rst_ni) end_valid_i |-> open_q)
  else $error("tmq_oe_session_tcp: segment end without a start");

  assert property (@(posedge clk) disable iff (!rst_ni) start_valid_i |-> !open_q)
  else $error("tmq_oe_session_tcp: segment start while one is open");

  assert property (@(posedge clk) disable iff (!rst_ni)
    end_valid_i && end_commit_i && open_kind_data && synchronized(
      state_q
  ) |-> !seq_lt(
      open_end_q, snd_max_q
  ))
  else $error("tmq_oe_session_tcp: new data committed below snd_max");

  // Timers only in the states that use them
  assert property (@(posedge clk) disable iff (!rst_ni)
    resend_running |-> state_q != TCP_CLOSED && state_q != TCP_CLOSE_WAIT || snd_una_q != snd_max_q)
  else $error("tmq_oe_session_tcp: retransmission timer running with nothing outstanding");

  assert property (@(posedge clk) disable iff (!rst_ni) resend_running |-> state_q != TCP_CLOSED)
  else $error("tmq_oe_session_tcp: retransmission timer running in CLOSED");

  assert property (@(posedge clk) disable iff (!rst_ni) delayed_running |-> receiving(state_q))
  else $error("tmq_oe_session_tcp: delayed-ACK timer outside the receiving states");

  assert property (@(posedge clk) disable iff (!rst_ni) persist_running |-> sending(state_q))
  else $error("tmq_oe_session_tcp: persist timer outside the sending states");

  assert property (@(posedge clk) disable iff (!rst_ni)
    heartbeat_running |-> state_q == TCP_ESTABLISHED)
  else $error("tmq_oe_session_tcp: heartbeat timer outside ESTABLISHED");

  // Inputs
  assert property (@(posedge clk) disable iff (!rst_ni)
    command_valid_i && command_i == COMMAND_CONNECT |-> state_q == TCP_CLOSED && end_q == END_IDLE)
  else $error("tmq_oe_session_tcp: CONNECT outside CLOSED or during the sweep");

  assert property (@(posedge clk) disable iff (!rst_ni) sweep_request_o |=> sweep_busy_i)
  else $error("tmq_oe_session_tcp: sweep request not taken");

endmodule
