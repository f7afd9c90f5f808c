// Session unit proof harness

module tmq_oe_session_formal
  import tmq_oe_pkg::*;
#(
    parameter int unsigned RING_BYTES = 128,
    // Property set: 0 snd_max moves, 1 transmit ring bound
    parameter int unsigned CHECK = 0
) (
    input logic             clk,
    input global_cfg_t      global_cfg_in,
    input session_cfg_t     session_cfg_in,
    input logic             command_valid_in,
    input command_e         command_in,
    input segment_summary_t summary_in,
    input logic             choose_in,
    input segment_kind_e    kind_in,
    input logic [     15:0] length_in,
    input logic             fin_in,
    input logic             speculative_in,
    input logic             end_in,
    input logic             commit_in,
    input logic [SEQ_W-1:0] consumed_in,
    input logic             decode_idle_in,
    input logic             protocol_error_in,
    input logic             queue_empty_in,
    input sendq_status_t    tx_status_in,
    input logic             heartbeat_ready_in,
    input logic             flush_done_in,
    input logic             sweep_busy_in
);

  // Reset in the first cycle only
  logic started;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  // Settings fixed for the run
  global_cfg_t  global_cfg_q;
  session_cfg_t session_cfg_q;

  always @(posedge clk) begin
    if (!started) begin
      global_cfg_q  <= global_cfg_in;
      session_cfg_q <= session_cfg_in;
    end
  end

  // Transmit side: choose a wanted segment, start it two cycles later, and end it after at least
  // the beats of a minimum frame
  typedef enum logic [1:0] {
    FRAME_IDLE   = 2'd0,
    FRAME_CHOSEN = 2'd1,
    FRAME_OPEN   = 2'd2
  } frame_e;

  frame_e           frame_q;
  logic             wait_q;
  logic [2:0]       age_q;
  segment_start_t   chosen_q;
  segment_start_t   segment_start;
  segment_end_t     segment_end;
  session_want_t    want;
  session_status_t  status;
  logic             establish;
  logic             fin_sent;
  logic [SEQ_W-1:0] data_end;
  logic             choose;
  logic             wanted;
  logic [SEQ_W-1:0] chosen_seq;

  assign choose = started && frame_q == FRAME_IDLE && choose_in;

  always_comb begin
    unique case (kind_in)
      SEGMENT_RST: wanted = want.rst;
      SEGMENT_SYN: wanted = want.syn;
      SEGMENT_ACK: wanted = want.ack;
      SEGMENT_RETRANSMIT: wanted = want.retransmit;
      SEGMENT_FIN: wanted = want.fin;
      SEGMENT_DATA, SEGMENT_HEARTBEAT: wanted = want.data;
      default: wanted = want.probe;
    endcase
    unique case (kind_in)
      SEGMENT_RST: chosen_seq = want.rst_seq;
      SEGMENT_SYN: chosen_seq = want.snd_una;
      SEGMENT_DATA, SEGMENT_HEARTBEAT: chosen_seq = want.snd_max;
      SEGMENT_PROBE: chosen_seq = want.snd_una - SEQ_W'(1);
      default: chosen_seq = want.snd_nxt;
    endcase
  end

  always @(posedge clk) begin
    if (!started) begin
      frame_q <= FRAME_IDLE;
      wait_q  <= 1'b0;
    end else begin
      unique case (frame_q)
        FRAME_IDLE: begin
          if (choose) begin
            frame_q  <= FRAME_CHOSEN;
            wait_q   <= 1'b1;
            chosen_q <= '{
                valid: 1'b1,
                session: '0,
                kind: kind_in,
                speculative: speculative_in && kind_in == SEGMENT_DATA,
                seq: chosen_seq,
                length: length_in,
                flags: 6'((fin_in ? (1 << TCP_FIN) : 0) | (kind_in == SEGMENT_SYN ? (1 << TCP_SYN) :
                           kind_in == SEGMENT_RST ? (1 << TCP_RST) : (1 << TCP_ACK)))
            };
          end
        end
        FRAME_CHOSEN: begin
          wait_q <= 1'b0;
          age_q  <= '0;
          if (!wait_q) frame_q <= FRAME_OPEN;
        end
        default: begin
          if (age_q != '1) age_q <= age_q + 1'b1;
          if (segment_end.valid) frame_q <= FRAME_IDLE;
        end
      endcase
    end
  end

  assign segment_start = (frame_q == FRAME_CHOSEN && !wait_q) ? chosen_q : '0;
  // A frame is at least 60 bytes, so its last beat comes at least seven cycles after its first
  assign segment_end = '{
          valid: frame_q == FRAME_OPEN && age_q >= 3'd6 && end_in,
          session: '0,
          commit: commit_in
      };

  tmq_oe_session_formal_dut u_dut (
      .clk              (clk),
      .rst_ni           (started),
      .global_cfg_i     (started ? global_cfg_q : global_cfg_in),
      .session_cfg_i    (started ? session_cfg_q : session_cfg_in),
      .command_valid_i  (started && command_valid_in),
      .command_i        (command_in),
      .summary_i        (summary_in),
      .segment_start_i  (segment_start),
      .segment_end_i    (segment_end),
      .want_o           (want),
      .status_o         (status),
      .consumed_i       (consumed_in),
      .decode_idle_i    (decode_idle_in),
      .protocol_error_i (protocol_error_in),
      .queue_empty_i    (queue_empty_in),
      .tx_status_i      (tx_status_in),
      .heartbeat_ready_i(heartbeat_ready_in),
      .flush_done_i     (flush_done_in),
      .sweep_busy_i     (sweep_busy_in),
      .establish_o      (establish),
      .fin_sent_o       (fin_sent),
      .data_end_o       (data_end)
  );

  // Segment lengths as the transmit unit makes them, commands as configuration allows them,
  // summaries at most one in four cycles and none in SYN_SENT before the SYN has started, and
  // short timers
  logic [2:0] summary_gap_q;
  logic       syn_sent_q;

  always @(posedge clk) begin
    if (!started || (command_valid_in && command_in == COMMAND_CONNECT)) begin
      syn_sent_q <= 1'b0;
    end else if (segment_start.valid && segment_start.kind == SEGMENT_SYN) begin
      syn_sent_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!started) summary_gap_q <= '0;
    else summary_gap_q <= summary_in.valid ? 3'd3 : (summary_gap_q != '0 ? summary_gap_q - 1'b1 : '0);
  end

  always_comb begin
    if (choose) begin
      assume (wanted);
      unique case (kind_in)
        SEGMENT_DATA: begin
          assume (length_in[2:0] == '0 && length_in != '0 && length_in <= want.new_limit);
          assume (!fin_in);
        end
        SEGMENT_HEARTBEAT: assume (length_in == 16'd8 && length_in <= want.new_limit && !fin_in);
        SEGMENT_RETRANSMIT: begin
          assume (length_in[2:0] == '0 && length_in != '0 && length_in <= want.retransmit_limit);
          if (fin_in) assume (want.fin && want.snd_nxt + SEQ_W'(length_in) + 1 == want.snd_max);
        end
        SEGMENT_FIN: assume (length_in == '0 && fin_in);
        default: assume (length_in == '0 && !fin_in);
      endcase
    end
    if (command_valid_in) begin
      unique case (command_in)
        COMMAND_CONNECT: assume (status.state == TCP_CLOSED && !status.sweep_running);
        COMMAND_CLOSE: assume (status.state == TCP_ESTABLISHED || status.state == TCP_CLOSE_WAIT);
        COMMAND_ABORT: assume (status.state != TCP_CLOSED);
        COMMAND_ORDERS_ON, COMMAND_ORDERS_OFF: assume (status.state == TCP_ESTABLISHED);
        default: assume (1'b0);
      endcase
    end
    if (summary_in.valid) begin
      assume (summary_gap_q == '0 && summary_in.session == '0);
      assume (summary_in.kept <= summary_in.length && summary_in.length[2:0] == '0);
      if (status.state == TCP_CLOSED || status.state == TCP_SYN_SENT) assume (syn_sent_q);
    end
    assume (global_cfg_in.tick_divider == 16'd1);
    assume (global_cfg_in.rto_initial != '0 && global_cfg_in.rto_initial < 16'd4);
    assume (global_cfg_in.rto_max >= global_cfg_in.rto_initial && global_cfg_in.rto_max < 16'd8);
    assume (global_cfg_in.retry_limit < 8'd3 && global_cfg_in.delayed_ack < 16'd4);
    assume (global_cfg_in.persist < 16'd4 && global_cfg_in.heartbeat_idle < 16'd4);
    assume (global_cfg_in.time_wait < 16'd4);
    assume (session_cfg_in.mss >= 16'd8 && session_cfg_in.mss <= 16'(RING_BYTES));
  end

  // Register the send variables and the events of each cycle
  logic             past_valid;
  logic [SEQ_W-1:0] past_snd_max;
  logic [SEQ_W-1:0] past_open_end;
  logic             past_commit;
  logic             past_data;
  logic             past_synchronized;
  logic             past_connect;
  logic             past_establish;

  always @(posedge clk) begin
    past_valid        <= started;
    past_snd_max      <= status.snd_max;
    past_open_end     <= status.snd_max + SEQ_W'(chosen_q.length) + SEQ_W'(chosen_q.flags[TCP_FIN]);
    past_commit       <= segment_end.valid && segment_end.commit;
    past_data         <= chosen_q.kind == SEGMENT_DATA || chosen_q.kind == SEGMENT_HEARTBEAT;
    past_synchronized <= status.state != TCP_CLOSED && status.state != TCP_SYN_SENT;
    past_connect      <= command_valid_in && command_in == COMMAND_CONNECT;
    past_establish    <= establish;
  end

  if (CHECK == 0) begin : g_snd_max

    // 3. snd_max moves only at a commit, by exactly the committed segment's length and FIN, or
    // to the initial sequence at CONNECT and past the SYN at establishment. A committed new-data
    // segment of a synchronized session always moves it.
    always_comb begin
      if (started && past_valid) begin
        if (status.snd_max != past_snd_max) begin
          assert ((past_commit && status.snd_max == past_open_end) || past_connect ||
                  past_establish);
        end
        if (past_commit && past_data && past_synchronized && !past_connect) begin
          assert (status.snd_max == past_open_end);
        end
      end
    end

    always_comb begin
      if (started && past_valid) begin
        cover (past_commit && past_data && status.snd_max != past_snd_max);
        cover (past_commit && chosen_q.kind == SEGMENT_FIN && status.snd_max != past_snd_max);
      end
    end

  end

  if (CHECK == 1) begin : g_ring

    // 4. The transmit ring never holds more than its size of unacknowledged data
    always_comb begin
      if (started) begin
        assert (status.snd_max - status.snd_una <= SEQ_W'(RING_BYTES) + SEQ_W'(fin_sent));
      end
    end

    always_comb begin
      if (started) begin
        cover (past_commit && past_data && status.snd_max != status.snd_una);
      end
    end

  end

endmodule
