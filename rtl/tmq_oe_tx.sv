// Order-entry transmit

module tmq_oe_tx
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    // Longest resent segment, a multiple of 8
    parameter int unsigned STAGE_BYTES = 2048,
    localparam int unsigned SESSIONS = CFG.sessions,
    localparam int unsigned RING_WORDS = CFG.tx_ring_bytes / 8,
    localparam int unsigned RING_W = $clog2(RING_WORDS)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Speculation, addresses and the TTL are read; the sessions' ISS and addresses
    // verilator lint_off UNUSEDSIGNAL
    input global_cfg_t                  global_cfg_i,
    input session_cfg_t  [SESSIONS-1:0] session_cfg_i,
    input session_want_t [SESSIONS-1:0] want_i,
    // verilator lint_on UNUSEDSIGNAL

    output segment_start_t segment_start_o,
    output segment_end_t   segment_end_o,

    input  sendq_status_t  [SESSIONS-1:0] tx_status_i,
    output sendq_query_t                  tx_query_o,
    // The entry count of an answer is for information only
    // verilator lint_off UNUSEDSIGNAL
    input  sendq_answer_t                 tx_answer_i,
    // verilator lint_on UNUSEDSIGNAL
    input  sendq_sum_t                    tx_sum_i,
    input  verdict_state_e                tx_frame_verdict_i,
    input  logic                          tx_frame_unknown_i,
    input  logic                          tx_word_valid_i,
    output logic                          tx_word_ready_o,
    input  logic           [  WORD_W-1:0] tx_word_i,
    input  logic                          tx_word_last_i,
    output logic                          tx_commit_o,
    output logic                          tx_abort_o,

    output logic                 ring_write_o,
    output logic [SESSION_W-1:0] ring_write_session_o,
    output logic [   RING_W-1:0] ring_write_address_o,
    output logic [   WORD_W-1:0] ring_write_data_o,
    output logic                 ring_read_o,
    output logic [SESSION_W-1:0] ring_read_session_o,
    output logic [   RING_W-1:0] ring_read_address_o,
    input  logic [   WORD_W-1:0] ring_read_data_i,

    output logic              mac_tx_valid_o,
    input  logic              mac_tx_ready_i,
    output logic [WORD_W-1:0] mac_tx_data_o,
    output logic [KEEP_W-1:0] mac_tx_keep_o,
    output logic              mac_tx_last_o,
    output logic              mac_tx_abort_o,

    output logic [COUNTERS-1:0][COUNT_STEP_W-1:0] count_step_o
);

  localparam int unsigned KINDS = 8;
  localparam logic [15:0] BATCH_FLOOR = 16'(MSG_MAX_BYTES);
  localparam int unsigned PHASES = 4;
  localparam int unsigned MSG_WORDS_W = 13;

  typedef logic [SESSIONS-1:0] sessions_t;

  // Segment choice
  sessions_t                                     sums_ready;
  sessions_t                                     stage_ready;
  logic           [ SESSIONS-1:0][     15:0]     limit;
  sessions_t                                     firm_ok;
  sessions_t                                     spec_ok;
  sessions_t      [    KINDS-1:0]                offer;
  logic           [ SESSIONS-1:0][SEQ_W-1:0]     probe_seq;
  logic           [SESSIONS-1:0][     15:0]      ip_id;
  logic           [SESSIONS-1:0][SEQ_W-1:0]      iss;
  logic                                          choose;
  segment_kind_e                                 pick_kind;
  logic           [SESSION_W-1:0]                pick_session;
  logic                                          pick_spec;
  logic                                          pick_fin;
  logic           [    SEQ_W-1:0]                start_seq;
  logic           [    SEQ_W-1:0]                start_ack;
  logic           [ WINDOW_W-1:0]                start_window;
  logic           [          5:0]                start_flags;
  logic           [SESSION_W-1:0]                rotate_q;

  // Frame on the wire
  logic                                          frame_active_q;
  logic           [   PHASES-1:0]                phase_q;
  logic           [SESSION_W-1:0]                session_q;
  segment_kind_e                                 kind_q;
  logic                                          data_q;
  logic                                          stage_q;
  logic                                          spec_q;
  logic           [          5:0]                flags_q;
  logic           [    SEQ_W-1:0]                seq_q;
  logic           [    SEQ_W-1:0]                iss_q;
  logic           [         15:0]                length_q;
  sendq_query_t                                  query_q;
  logic                                          batch_q;
  logic                                          spec_count_q;
  logic           [   RING_W-1:0]                ring_base_q;
  logic           [   RING_W-1:0]                word_index_q;
  logic                                          ring_write_q;
  logic           [SESSION_W-1:0]                ring_write_session_q;
  logic           [   RING_W-1:0]                ring_write_address_q;
  logic           [   WORD_W-1:0]                ring_write_data_q;

  // Length, flags and the segment start report once the batch is known
  logic                                          length_valid;
  logic           [         15:0]                length;
  logic           [          5:0]                flags;
  segment_kind_e                                 kind;
  segment_start_t                                start_q;

  // Payload words
  logic                                          word_valid;
  logic           [   WORD_W-1:0]                word;
  logic                                          word_take;
  logic                                          sum_valid;
  logic           [    SUM_W-1:0]                sum;

  // Stage and beats
  logic           [         15:0]                stage_bytes;
  logic           [    SUM_W-1:0]                stage_sum;
  logic           [    SEQ_W-1:0]                stage_fin_seq;
  logic                                          stage_word_valid;
  logic           [   WORD_W-1:0]                stage_word;
  logic                                          last_first;
  logic                                          frame_end;
  logic           [         15:0]                frame_bytes;

  // Commit or abort at the last beat
  verdict_state_e                                verdict_last_q;
  logic                                          request_last_q;
  logic                                          abort_q;
  logic                                          abort_seen_q;
  logic                                          abort_request;
  logic                                          abort_now;
  verdict_state_e                                verdict_last;
  logic                                          request_last;
  logic                                          abort;

  // Messages in the batch, for the heartbeat and software counts
  logic                                          count_word_valid_q;
  logic           [           23:3]              count_word_q;
  logic                                          count_commit_q;
  logic           [MSG_WORDS_W-1:0]              message_left_q;
  logic           [COUNT_STEP_W-1:0]             heartbeats_q;
  logic           [COUNT_STEP_W-1:0]             software_q;

  // Offers of each session, as the session unit and the send queue state them
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      sendq_status_t status;
      status = tx_status_i[s];
      limit[s] = want_i[s].mss < want_i[s].new_limit ? want_i[s].mss : want_i[s].new_limit;

      // Offer firm data only when the first firm message surely fits, since a batch without it
      // would waste a frame. A removed entry at the head hides that message's length.
      firm_ok[s] = status.firm_bytes != '0 && (status.firm_bytes <= limit[s] ||
          limit[s] >= BATCH_FLOOR || (status.head_bytes != '0 && 16'(status.head_bytes) <= limit[s]));
      spec_ok[s] = global_cfg_i.speculation_enable && status.speculative &&
          status.firm_bytes == '0 && 16'(status.speculative_bytes) <= limit[s];

      offer[SEGMENT_RST][s] = want_i[s].rst;
      offer[SEGMENT_SYN][s] = want_i[s].syn;
      offer[SEGMENT_ACK][s] = want_i[s].ack;
      offer[SEGMENT_RETRANSMIT][s] = want_i[s].retransmit && stage_ready[s];
      offer[SEGMENT_FIN][s] = want_i[s].fin && !want_i[s].retransmit;
      offer[SEGMENT_DATA][s] = want_i[s].data && !status.abort_request &&
          (firm_ok[s] || spec_ok[s]);
      offer[SEGMENT_HEARTBEAT][s] = 1'b0;
      offer[SEGMENT_PROBE][s] = want_i[s].probe;
      for (int k = 0; k < KINDS; k++) begin
        offer[k][s] = offer[k][s] && sums_ready[s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      probe_seq[s] = want_i[s].snd_una - SEQ_W'(1);
      ip_id[s] = want_i[s].ip_id;
      iss[s] = session_cfg_i[s].iss;
    end
  end

  // Pick the first kind offered, then its session round robin
  always_comb begin
    sessions_t candidates;
    pick_kind = SEGMENT_PROBE;
    candidates = offer[SEGMENT_PROBE];
    for (int k = KINDS - 1; k >= 0; k--) begin
      if (offer[k] != '0) begin
        pick_kind  = segment_kind_e'(k);
        candidates = offer[k];
      end
    end
    pick_session = '0;
    for (int step = SESSIONS - 1; step >= 0; step--) begin
      logic [SESSION_W:0] index;
      index = (SESSION_W + 1)'(rotate_q) + (SESSION_W + 1)'(step);
      if (index >= (SESSION_W + 1)'(SESSIONS)) begin
        index = index - (SESSION_W + 1)'(SESSIONS);
      end
      if (candidates[index[SESSION_W-1:0]]) begin
        pick_session = index[SESSION_W-1:0];
      end
    end
    choose = !frame_active_q && offer != '0;
  end

  // Header fields of the picked segment
  always_comb begin
    pick_spec = !firm_ok[pick_session];
    pick_fin = want_i[pick_session].fin && stage_fin_seq == want_i[pick_session].snd_max;
    start_seq = want_i[pick_session].snd_nxt;
    start_ack = want_i[pick_session].rcv_nxt;
    start_window = want_i[pick_session].window;
    start_flags = 6'(1 << TCP_ACK);
    unique case (pick_kind)
      SEGMENT_RST: begin
        start_seq = want_i[pick_session].rst_seq;
        start_ack = want_i[pick_session].rst_with_ack ? want_i[pick_session].rst_ack : '0;
        start_window = '0;
        start_flags = want_i[pick_session].rst_with_ack ? 6'((1 << TCP_RST) | (1 << TCP_ACK)) :
            6'(1 << TCP_RST);
      end
      SEGMENT_SYN: begin
        start_seq = want_i[pick_session].snd_una;
        start_ack = '0;
        start_flags = 6'(1 << TCP_SYN);
      end
      SEGMENT_RETRANSMIT: begin
        start_flags = 6'((1 << TCP_ACK) | (1 << TCP_PSH) | (pick_fin ? (1 << TCP_FIN) : 0));
      end
      SEGMENT_FIN: start_flags = 6'((1 << TCP_ACK) | (1 << TCP_FIN));
      SEGMENT_DATA: begin
        start_seq = want_i[pick_session].snd_max;
        start_flags = 6'((1 << TCP_ACK) | (1 << TCP_PSH));
      end
      SEGMENT_PROBE: start_seq = probe_seq[pick_session];
      default: ;
    endcase
  end

  // Frame control
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_active_q <= 1'b0;
      phase_q <= '0;
      rotate_q <= '0;
      query_q <= '0;
      session_q <= '0;
      kind_q <= SEGMENT_RST;
      data_q <= 1'b0;
      stage_q <= 1'b0;
      spec_q <= 1'b0;
      batch_q <= 1'b0;
      spec_count_q <= 1'b0;
      start_q <= '0;
    end else begin
      phase_q <= {phase_q[PHASES-2:0], choose};
      query_q <= '0;
      start_q <= '0;
      if (choose) begin
        frame_active_q <= 1'b1;
        rotate_q <= 32'(pick_session) == SESSIONS - 1 ? '0 : pick_session + SESSION_W'(1);
        session_q <= pick_session;
        kind_q <= pick_kind;
        data_q <= pick_kind == SEGMENT_DATA;
        stage_q <= pick_kind == SEGMENT_RETRANSMIT;
        spec_q <= pick_kind == SEGMENT_DATA && pick_spec;
        batch_q <= 1'b0;
        spec_count_q <= 1'b0;
        query_q <= '{
            valid: pick_kind == SEGMENT_DATA,
            session: pick_session,
            speculative: pick_spec,
            limit: SENDQ_BYTES_W'(limit[pick_session])
        };
      end else if (frame_end) begin
        frame_active_q <= 1'b0;
      end
      if (phase_q[1]) begin
        batch_q <= data_q && length != '0;
        spec_count_q <= spec_q && length != '0 && tx_frame_unknown_i;
        start_q <= '{
            valid: 1'b1,
            session: session_q,
            kind: kind,
            speculative: spec_q && length != '0,
            seq: seq_q,
            length: length,
            flags: flags
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (choose) begin
      flags_q  <= start_flags;
      seq_q    <= start_seq;
      iss_q    <= iss[pick_session];
      length_q <= pick_kind == SEGMENT_RETRANSMIT ? stage_bytes : '0;
    end
    if (phase_q[0]) begin
      ring_base_q <= RING_W'((seq_q - iss_q - SEQ_W'(1)) >> 3);
    end
  end

  assign tx_query_o = query_q;
  assign segment_start_o = start_q;

  // A data query that finds nothing still sends its frame, as a pure ACK
  always_comb begin
    length = data_q ? tx_answer_i.bytes : length_q;
    flags = flags_q;
    kind = kind_q;
    if (data_q && length == '0) begin
      flags = 6'(1 << TCP_ACK);
      kind  = SEGMENT_ACK;
    end
  end

  assign length_valid = phase_q[1];
  assign sum_valid = data_q ? tx_sum_i.valid : phase_q[2];
  assign sum = data_q ? tx_sum_i.sum : (stage_q ? stage_sum : '0);

  // Payload words from the send queue or the staging buffer
  assign word_valid = data_q ? tx_word_valid_i : stage_word_valid;
  assign word = data_q ? tx_word_i : stage_word;
  assign tx_word_ready_o = word_take && data_q;

  // Write new-data words into the ring one cycle after their beats take them. The write leaves
  // from flops, because the address adder would otherwise drive every ring macro's address pins.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_write_q <= 1'b0;
    end else begin
      ring_write_q <= word_take && data_q;
    end
  end

  always_ff @(posedge clk) begin
    if (word_take && data_q) begin
      ring_write_session_q <= session_q;
      ring_write_address_q <= ring_base_q + word_index_q;
      ring_write_data_q <= tx_word_i;
    end
  end

  assign ring_write_o = ring_write_q;
  assign ring_write_session_o = ring_write_session_q;
  assign ring_write_address_o = ring_write_address_q;
  assign ring_write_data_o = ring_write_data_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      word_index_q <= '0;
    end else if (choose) begin
      word_index_q <= '0;
    end else if (word_take && data_q) begin
      word_index_q <= word_index_q + RING_W'(1);
    end
  end

  // Count heartbeats and software messages by the header of each message. The words are
  // registered first to keep the send queue's word multiplexer off this logic, so the two
  // counts step one cycle after the frame's last beat.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_word_valid_q <= 1'b0;
      count_commit_q <= 1'b0;
    end else begin
      count_word_valid_q <= word_take && data_q;
      count_commit_q <= frame_end && batch_q && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (word_take && data_q) begin
      count_word_q <= tx_word_i[23:3];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      message_left_q <= '0;
      heartbeats_q <= '0;
      software_q <= '0;
    end else if (choose) begin
      message_left_q <= '0;
      heartbeats_q <= '0;
      software_q <= '0;
    end else if (count_word_valid_q) begin
      if (message_left_q == '0) begin
        logic [7:0] message_type;
        logic [MSG_WORDS_W-1:0] message_words;
        message_type = count_word_q[23:16];
        message_words = count_word_q[15:3];
        message_left_q <= message_words == '0 ? '0 : message_words - MSG_WORDS_W'(1);
        if (message_type == MSG_HEARTBEAT) begin
          heartbeats_q <= heartbeats_q + COUNT_STEP_W'(1);
        end
        if (!(message_type inside {MSG_NEW, MSG_REPLACE, MSG_CANCEL, MSG_HEARTBEAT})) begin
          software_q <= software_q + COUNT_STEP_W'(1);
        end
      end else begin
        message_left_q <= message_left_q - MSG_WORDS_W'(1);
      end
    end
  end

  // Retransmission staging
  tmq_oe_tx_stage #(
      .SESSIONS   (SESSIONS),
      .RING_WORDS (RING_WORDS),
      .STAGE_BYTES(STAGE_BYTES)
  ) u_stage (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .want_i             (want_i),
      .iss_i              (iss),
      .ready_o            (stage_ready),
      .bytes_o            (stage_bytes),
      .sum_o              (stage_sum),
      .fin_seq_o          (stage_fin_seq),
      .take_i             (choose && pick_kind == SEGMENT_RETRANSMIT),
      .release_i          (frame_end && stage_q),
      .start_i            (phase_q[0] && stage_q),
      .word_valid_o       (stage_word_valid),
      .word_o             (stage_word),
      .word_pop_i         (word_take && stage_q),
      .ring_read_o        (ring_read_o),
      .ring_read_session_o(ring_read_session_o),
      .ring_read_address_o(ring_read_address_o),
      .ring_read_data_i   (ring_read_data_i)
  );

  // Headers, checksums and beats
  tmq_oe_tx_beats #(
      .SESSIONS(SESSIONS)
  ) u_beats (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .global_cfg_i   (global_cfg_i),
      .session_cfg_i  (session_cfg_i),
      .ip_id_i        (ip_id),
      .sums_ready_o   (sums_ready),
      .start_i        (choose),
      .start_session_i(pick_session),
      .start_syn_i    (pick_kind == SEGMENT_SYN),
      .start_seq_i    (start_seq),
      .start_ack_i    (start_ack),
      .start_window_i (start_window),
      .length_valid_i (length_valid),
      .length_i       (length),
      .flags_i        (flags),
      .sum_valid_i    (sum_valid),
      .sum_i          (sum),
      .word_valid_i   (word_valid),
      .word_i         (word),
      .word_take_o    (word_take),
      .mac_valid_o    (mac_tx_valid_o),
      .mac_ready_i    (mac_tx_ready_i),
      .mac_data_o     (mac_tx_data_o),
      .mac_keep_o     (mac_tx_keep_o),
      .mac_last_o     (mac_tx_last_o),
      .last_first_o   (last_first),
      .frame_end_o    (frame_end),
      .frame_bytes_o  (frame_bytes)
  );

  // The abort flag is decided when the last beat is first offered, from the verdict and the
  // flush request of that cycle, and held while the MAC waits. A verdict broadcast in that
  // cycle still counts, so the decision is not registered ahead of the beat.
  assign abort_request = tx_status_i[session_q].abort_request;
  assign abort_now = batch_q && (abort_request || abort_seen_q ||
      (spec_q && tx_frame_verdict_i != VERDICT_PASS));
  assign abort = last_first ? abort_now : abort_q;
  assign verdict_last = last_first ? tx_frame_verdict_i : verdict_last_q;
  assign request_last = last_first ? abort_request || abort_seen_q : request_last_q;
  assign mac_tx_abort_o = mac_tx_valid_o && mac_tx_last_o && abort;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
      abort_seen_q <= 1'b0;
      verdict_last_q <= VERDICT_WAIT;
      request_last_q <= 1'b0;
    end else begin
      if (choose) begin
        abort_seen_q <= 1'b0;
      end else if (batch_q && abort_request && !(mac_tx_valid_o && mac_tx_last_o)) begin
        abort_seen_q <= 1'b1;
      end
      if (last_first) begin
        abort_q <= abort_now;
        verdict_last_q <= tx_frame_verdict_i;
        request_last_q <= abort_request || abort_seen_q;
      end
    end
  end

  // Frame end: the send queue, the session unit and the counters
  assign tx_commit_o = frame_end && batch_q && !abort;
  assign tx_abort_o = frame_end && batch_q && abort;
  assign segment_end_o = '{valid: frame_end, session: session_q, commit: !abort};

  always_comb begin
    count_step_o = '0;
    if (frame_end) begin
      count_step_o[COUNT_TX_FRAMES] = COUNT_STEP_W'(!abort);
      count_step_o[COUNT_TX_BYTES] = abort ? '0 : frame_bytes;
      count_step_o[COUNT_RETRANSMITTED] = COUNT_STEP_W'(stage_q);
      count_step_o[COUNT_RST_SENT] = COUNT_STEP_W'(kind_q == SEGMENT_RST);
      if (spec_count_q) begin
        count_step_o[COUNT_SPEC_COMMITTED] = COUNT_STEP_W'(!abort);
        count_step_o[COUNT_SPEC_REJECTED] = COUNT_STEP_W'(abort && verdict_last == VERDICT_REJECT);
        count_step_o[COUNT_SPEC_LATE] = COUNT_STEP_W'(abort && verdict_last == VERDICT_WAIT &&
                                                      !request_last);
      end
    end
    if (count_commit_q) begin
      count_step_o[COUNT_HEARTBEATS_OUT] = heartbeats_q;
      count_step_o[COUNT_SW_OUT] = software_q;
    end
  end

  // Port rules
  assert property (@(posedge clk) disable iff (!rst_ni) mac_tx_abort_o |-> mac_tx_last_o)
  else $error("tmq_oe_tx: abort on a beat that is not the last");

  assert property (@(posedge clk) disable iff (!rst_ni)
    mac_tx_valid_o && !mac_tx_ready_i |=> $stable(mac_tx_abort_o))
  else $error("tmq_oe_tx: abort changed while the last beat was held");

  assert property (@(posedge clk) disable iff (!rst_ni) choose |-> !frame_active_q)
  else $error("tmq_oe_tx: segment chosen while a frame is open");

  assert property (@(posedge clk) disable iff (!rst_ni)
    tx_commit_o || tx_abort_o || segment_end_o.valid |->
        mac_tx_valid_o && mac_tx_ready_i && mac_tx_last_o)
  else $error("tmq_oe_tx: frame ended away from its last beat");

  assert property (@(posedge clk) disable iff (!rst_ni) mac_tx_valid_o |-> frame_active_q)
  else $error("tmq_oe_tx: beat outside a frame");

  // Send queue rules
  assert property (@(posedge clk) disable iff (!rst_ni) phase_q[1] && data_q |-> tx_answer_i.valid)
  else $error("tmq_oe_tx: no answer in the cycle after the query");

  assert property (@(posedge clk) disable iff (!rst_ni) tx_sum_i.valid |-> phase_q[3] && data_q)
  else $error("tmq_oe_tx: batch sum outside its cycle");

  assert property (@(posedge clk) disable iff (!rst_ni) tx_word_ready_o |-> tx_word_valid_i)
  else $error("tmq_oe_tx: payload word taken before it was offered");

  assert property (@(posedge clk) disable iff (!rst_ni)
    tx_word_ready_o && tx_word_last_i |-> mac_tx_valid_o || frame_active_q)
  else $error("tmq_oe_tx: last payload word taken outside a frame");

  assert property (@(posedge clk) disable iff (!rst_ni)
    tx_commit_o && spec_q |-> tx_frame_verdict_i == VERDICT_PASS)
  else $error("tmq_oe_tx: speculative frame committed without a pass");

  // Ring rules
  assert property (@(posedge clk) disable iff (!rst_ni)
    ring_write_o && ring_read_o |-> ring_write_session_o != ring_read_session_o ||
        ring_write_address_o != ring_read_address_o)
  else $error("tmq_oe_tx: ring word read in the cycle it is written");

endmodule
