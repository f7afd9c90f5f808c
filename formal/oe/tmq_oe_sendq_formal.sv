// Send queue proof harness

module tmq_oe_sendq_formal
  import tmq_oe_pkg::*;
#(
    parameter int unsigned SESSIONS = 2,
    parameter int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned FREE_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                           clk,
    input logic           [SESSIONS-1:0]  claim_in,
    input logic           [SESSIONS-1:0]  drop_in,
    input logic                           push_in,
    input logic           [SESSION_W-1:0] push_session_in,
    input msg_t                           push_msg_in,
    input verdict_event_t                 verdict_in,
    input logic                           removal_ready_in,
    input logic                           sw_send_valid_in,
    input logic           [SESSION_W-1:0] sw_send_session_in,
    input logic           [MSG_LEN_W-1:0] sw_send_length_in,
    input logic                           heartbeat_valid_in,
    input logic           [SESSION_W-1:0] heartbeat_session_in,
    input logic           [SESSIONS-1:0]  orders_off_in,
    input logic           [SESSIONS-1:0]  loss_in,
    input sendq_query_t                   query_in,
    input logic                           word_ready_in,
    input logic                           commit_in,
    input logic                           abort_in
);

  // Reset in the first cycle only
  logic started;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  logic           [SESSIONS-1:0][FREE_W-1:0] free;
  logic                                      removal_valid;
  logic                                      sw_send_ready;
  logic                                      sw_send_done;
  logic                                      heartbeat_ready;
  logic           [SESSIONS-1:0]             flush_done;
  sendq_status_t  [SESSIONS-1:0]             tx_status;
  sendq_answer_t                             answer;
  logic           [               1:0]        frame_verdict;
  logic                                      word_valid;
  logic                                      word_last;
  logic           [SESSIONS-1:0][FREE_W-1:0] used;
  logic           [SESSIONS-1:0]             sw_held;
  logic           [SESSIONS-1:0]             heartbeat_held;
  logic           [SESSIONS-1:0]             entry_write;
  logic                                      commit;
  logic                                      abort;

  tmq_oe_sendq_formal_dut u_dut (
      .clk                (clk),
      .rst_ni             (started),
      .push_valid_i       (push_in),
      .push_session_i     (push_session_in),
      .push_msg_i         (push_msg_in),
      .free_o             (free),
      .verdict_i          (verdict_in),
      .removal_valid_o    (removal_valid),
      .removal_ready_i    (removal_ready_in),
      .sw_send_valid_i    (sw_send_valid_in),
      .sw_send_ready_o    (sw_send_ready),
      .sw_send_session_i  (sw_send_session_in),
      .sw_send_length_i   (sw_send_length_in),
      .sw_send_done_o     (sw_send_done),
      .heartbeat_valid_i  (heartbeat_valid_in),
      .heartbeat_ready_o  (heartbeat_ready),
      .heartbeat_session_i(heartbeat_session_in),
      .orders_off_i       (orders_off_in),
      .loss_i             (loss_in),
      .flush_done_o       (flush_done),
      .tx_status_o        (tx_status),
      .tx_query_i         (query_in),
      .tx_answer_o        (answer),
      .tx_frame_verdict_o (frame_verdict),
      .tx_word_valid_o    (word_valid),
      .tx_word_ready_i    (word_ready_in),
      .tx_word_last_o     (word_last),
      .tx_commit_i        (commit),
      .tx_abort_i         (abort),
      .used_o             (used),
      .sw_held_o          (sw_held),
      .heartbeat_held_o   (heartbeat_held),
      .entry_write_o      (entry_write)
  );

  // Orders side: a request claims an entry that the queue offers beyond the claims already
  // made, and later pushes its message or is rejected. After a flush pulse the session is
  // closed to orders until its flush is done.
  logic [SESSIONS-1:0][FREE_W-1:0] claims_q;
  logic [SESSIONS-1:0]             closed_q;
  logic [SESSIONS-1:0]             lost_q;

  always @(posedge clk) begin
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      if (!started) begin
        claims_q[s] <= '0;
        closed_q[s] <= 1'b0;
        lost_q[s]   <= 1'b0;
      end else begin
        claims_q[s] <= claims_q[s] + FREE_W'(claim_in[s]) -
            FREE_W'(push_in && push_session_in == SESSION_W'(s)) - FREE_W'(drop_in[s]);
        if (orders_off_in[s] || loss_in[s]) closed_q[s] <= 1'b1;
        else if (flush_done[s]) closed_q[s] <= 1'b0;
        if (loss_in[s]) lost_q[s] <= 1'b1;
        else if (flush_done[s]) lost_q[s] <= 1'b0;
      end
    end
  end

  // Transmit side: one query at a time with no frame open, words taken at will, and the frame
  // ended once its last word is taken, a speculative one committed only on a pass
  logic query_q;
  logic open_q;
  logic spec_q;
  logic last_q;

  assign commit = commit_in && open_q && last_q && (!spec_q || frame_verdict == 2'(VERDICT_PASS));
  assign abort  = abort_in && open_q && last_q && !commit_in;

  always @(posedge clk) begin
    if (!started) begin
      query_q <= 1'b0;
      open_q  <= 1'b0;
      spec_q  <= 1'b0;
      last_q  <= 1'b0;
    end else begin
      query_q <= query_in.valid;
      if (query_q && answer.valid && answer.bytes != '0) begin
        open_q <= 1'b1;
        last_q <= 1'b0;
      end
      if (word_valid && word_ready_in && word_last) last_q <= 1'b1;
      if (commit || abort) open_q <= 1'b0;
      if (query_in.valid) spec_q <= query_in.speculative;
    end
  end

  // Software sends one message at a time, as configuration does, and like heartbeats only on a
  // session that is not lost
  logic sw_busy_q;
  logic past_sw_valid;
  logic past_sw_ready;
  logic past_heartbeat_valid;
  logic past_heartbeat_ready;
  logic [SESSION_W-1:0] past_sw_session;
  logic [MSG_LEN_W-1:0] past_sw_length;
  logic [SESSION_W-1:0] past_heartbeat_session;

  always @(posedge clk) begin
    if (!started) sw_busy_q <= 1'b0;
    else if (sw_send_valid_in && sw_send_ready) sw_busy_q <= 1'b1;
    else if (sw_send_done) sw_busy_q <= 1'b0;
    past_sw_valid          <= sw_send_valid_in;
    past_sw_ready          <= sw_send_ready;
    past_sw_session        <= sw_send_session_in;
    past_sw_length         <= sw_send_length_in;
    past_heartbeat_valid   <= heartbeat_valid_in;
    past_heartbeat_ready   <= heartbeat_ready;
    past_heartbeat_session <= heartbeat_session_in;
  end

  always_comb begin
    if (!started) begin
      assume (claim_in == '0 && drop_in == '0 && !push_in && !verdict_in.valid);
      assume (!sw_send_valid_in && !heartbeat_valid_in && !query_in.valid);
      assume (orders_off_in == '0 && loss_in == '0);
    end
    assume ((claim_in & (claim_in - 1'b1)) == '0);
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      if (claim_in[s]) assume (free[s] > claims_q[s] && !closed_q[s] && !orders_off_in[s] && !loss_in[s]);
      if (drop_in[s]) assume (claims_q[s] != '0 && !(push_in && push_session_in == SESSION_W'(s)));
      if (orders_off_in[s] || loss_in[s]) assume (!closed_q[s]);
    end
    if (push_in) begin
      assume (32'(push_session_in) < SESSIONS && claims_q[push_session_in] != '0);
      assume (!closed_q[push_session_in]);
      assume (push_msg_in.kind == KIND_NEW || push_msg_in.kind == KIND_REPLACE ||
              push_msg_in.kind == KIND_CANCEL);
      assume (push_msg_in.verdict == VERDICT_WAIT || push_msg_in.verdict == VERDICT_PASS);
      assume (push_msg_in.price == '0 && push_msg_in.quantity == '0 && push_msg_in.security == '0);
      assume (push_msg_in.slot == push_msg_in.token.slot);
    end
    if (started && past_sw_valid && !past_sw_ready) begin
      assume (sw_send_valid_in && sw_send_session_in == past_sw_session &&
              sw_send_length_in == past_sw_length);
    end
    if (sw_send_valid_in) begin
      assume (32'(sw_send_session_in) < SESSIONS && sw_send_length_in[2:0] == '0);
      assume (sw_send_length_in != '0 && sw_send_length_in <= MSG_LEN_W'(MSG_MAX_BYTES));
      if (!(started && past_sw_valid && !past_sw_ready)) begin
        assume (!sw_busy_q && !lost_q[sw_send_session_in] && !loss_in[sw_send_session_in]);
      end
    end
    if (started && past_heartbeat_valid && !past_heartbeat_ready) begin
      assume (heartbeat_valid_in && heartbeat_session_in == past_heartbeat_session);
    end
    if (heartbeat_valid_in) assume (32'(heartbeat_session_in) < SESSIONS);
    if (heartbeat_valid_in && !(started && past_heartbeat_valid && !past_heartbeat_ready)) begin
      assume (!lost_q[heartbeat_session_in] && !loss_in[heartbeat_session_in]);
    end
    if (query_in.valid) begin
      assume (!query_q && !open_q && 32'(query_in.session) < SESSIONS);
      if (query_in.speculative) assume (tx_status[query_in.session].speculative);
    end
  end

  // 4. No queue is written full, its reservations always fit, and no order message is pushed
  // without a free entry
  always_comb begin
    if (started) begin
      for (int unsigned s = 0; s < SESSIONS; s++) begin
        assert (32'(used[s]) + 32'(!sw_held[s]) + 32'(!heartbeat_held[s]) <= QUEUE_DEPTH);
        if (entry_write[s]) assert (32'(used[s]) < QUEUE_DEPTH);
        if (push_in && push_session_in == SESSION_W'(s)) assert (free[s] != '0);
      end
    end
  end

  always_comb begin
    if (started) begin
      cover (push_in && free[0] == FREE_W'(1));
      cover (commit && used[0] == FREE_W'(QUEUE_DEPTH));
    end
  end

endmodule
