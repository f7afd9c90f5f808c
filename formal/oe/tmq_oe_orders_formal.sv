// Orders unit proof harness

module tmq_oe_orders_formal
  import tmq_oe_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned SESSIONS = 2,
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned REPORT_DEPTH = 4,
    parameter int unsigned VERDICT_DEPTH = 2,
    // Property set: 0 answers, 1 flight, 2 report FIFO
    parameter int unsigned CHECK = 0,
    // Cycles that a drain may take before every request must have its answer
    parameter int unsigned DRAIN = 20,
    localparam int unsigned FREE_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned INDEX_W = INSTRUMENTS > 1 ? $clog2(INSTRUMENTS) : 1,
    localparam int unsigned SLOTS = 2 * INSTRUMENTS,
    // Slots the source may name, malformed ones included
    localparam int unsigned NAMED = SLOTS > 2 ? SLOTS : 4
) (
    input logic clk,

    // Source, verdicts and report ports
    input logic                                  req_valid_in,
    input req_t                                  req_in,
    input logic                                  verdict_valid_in,
    input verdict_t                              verdict_in,
    input logic                                  ack_ready_in,
    input logic                                  fill_ready_in,
    input logic                                  verdict_enable_in,
    input logic     [SESSIONS-1:0][  FREE_W-1:0] queue_free_in,
    input logic                                  instrument_valid_in,
    input instrument_write_t                     instrument_in,

    // Send queue and exchange choices
    input logic                           removal_valid_in,
    input logic      [$clog2(SLOTS)-1:0]  removal_pick_in,
    input logic      [         SLOTS-1:0] commit_in,
    input logic                           answer_valid_in,
    input logic      [$clog2(SLOTS)-1:0]  answer_pick_in,
    input logic                           answer_accept_in,
    input logic      [              7:0]  answer_reason_in,
    input logic                           noise_in,
    input answer_t                        noise_answer_in,
    input logic      [      SESSIONS-1:0] open_in,
    input logic      [      SESSIONS-1:0] off_in,
    input logic      [      SESSIONS-1:0] loss_in,
    input logic      [      SESSIONS-1:0] sweep_in,
    input logic                           drain_in
);

  localparam int unsigned PICK_W = $clog2(SLOTS);
  localparam int unsigned NAMED_W = $clog2(NAMED);

  typedef enum logic [1:0] {
    MARK_NONE = 2'd0,
    MARK_DOWN = 2'd1,
    MARK_LOST = 2'd2
  } mark_e;

  // Reset in the first cycle only
  logic started;
  logic rst_n;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Unit under proof
  logic                                 req_ready;
  logic                                 verdict_ready;
  logic                                 ack_valid;
  ack_t                                 ack;
  logic                                 fill_valid;
  fill_t                                fill;
  logic                                 verdict_wait;
  logic                                 init_done;
  logic                                 push_valid;
  logic           [      SESSION_W-1:0] push_session;
  msg_t                                 push_msg;
  verdict_event_t                       verdict_event;
  logic                                 removal_valid;
  logic                                 removal_ready;
  removal_t                             removal;
  logic                                 answer_valid;
  logic                                 answer_ready;
  answer_t                              answer;
  logic           [      SESSION_W-1:0] cancel_session;
  token_t                               cancel_token;
  logic                                 cancel_queued;
  logic           [       SESSIONS-1:0] sweep_request;
  logic           [       SESSIONS-1:0] sweep_busy;
  logic                                 instrument_ready;
  orders_event_t  [                3:0] stage;
  logic                                 order_write;
  logic           [        INDEX_W-1:0] write_index;
  order_row_t                           order_wdata;
  logic                                 report_write;
  logic           [                7:0] report_count;
  logic           [                7:0] credit;

  tmq_oe_orders_formal_dut u_dut (
      .clk               (clk),
      .rst_ni            (rst_n),
      .req_valid_i       (req_valid_in),
      .req_ready_o       (req_ready),
      .req_i             (req_in),
      .verdict_valid_i   (verdict_valid_in),
      .verdict_ready_o   (verdict_ready),
      .verdict_i         (verdict_in),
      .ack_valid_o       (ack_valid),
      .ack_ready_i       (ack_ready_in),
      .ack_o             (ack),
      .fill_valid_o      (fill_valid),
      .fill_ready_i      (fill_ready_in),
      .fill_o            (fill),
      .verdict_enable_i  (verdict_enable_in),
      .verdict_wait_o    (verdict_wait),
      .init_done_o       (init_done),
      .push_valid_o      (push_valid),
      .push_session_o    (push_session),
      .push_msg_o        (push_msg),
      .queue_free_i      (queue_free_in),
      .verdict_event_o   (verdict_event),
      .removal_valid_i   (removal_valid),
      .removal_ready_o   (removal_ready),
      .removal_i         (removal),
      .cancel_session_o  (cancel_session),
      .cancel_token_o    (cancel_token),
      .cancel_queued_i   (cancel_queued),
      .answer_valid_i    (answer_valid),
      .answer_ready_o    (answer_ready),
      .answer_i          (answer),
      .orders_open_i     (open_in),
      .sweep_request_i   (sweep_request),
      .sweep_busy_o      (sweep_busy),
      .instrument_valid_i(instrument_valid_in),
      .instrument_ready_o(instrument_ready),
      .instrument_i      (instrument_in),
      .stage_o           (stage),
      .order_write_o     (order_write),
      .write_index_o     (write_index),
      .order_wdata_o     (order_wdata),
      .report_write_o    (report_write),
      .report_count_o    (report_count),
      .credit_o          (credit)
  );

  // Handshakes
  logic req_take;
  logic verdict_take;
  logic ack_leave;
  logic removal_take;
  logic answer_take;

  assign req_take     = req_valid_in && req_ready;
  assign verdict_take = verdict_valid_in && verdict_ready;
  assign ack_leave    = ack_valid && ack_ready_in;
  assign removal_take = removal_valid && removal_ready;
  assign answer_take  = answer_valid && answer_ready;

  // Register the offered beats and the verdict wait
  logic              past_req_valid;
  logic              past_req_ready;
  req_t              past_req;
  logic              past_verdict_valid;
  logic              past_verdict_ready;
  verdict_t          past_verdict;
  logic              past_instrument_valid;
  logic              past_instrument_ready;
  instrument_write_t past_instrument;
  logic              past_removal_valid;
  logic              past_removal_ready;
  removal_t          past_removal;
  logic              past_answer_valid;
  logic              past_answer_ready;
  answer_t           past_answer;
  logic              past_verdict_enable;

  always @(posedge clk) begin
    past_req_valid        <= req_valid_in;
    past_req_ready        <= req_ready;
    past_req              <= req_in;
    past_verdict_valid    <= verdict_valid_in;
    past_verdict_ready    <= verdict_ready;
    past_verdict          <= verdict_in;
    past_instrument_valid <= instrument_valid_in;
    past_instrument_ready <= instrument_ready;
    past_instrument       <= instrument_in;
    past_removal_valid    <= removal_valid;
    past_removal_ready    <= removal_ready;
    past_removal          <= removal;
    past_answer_valid     <= answer_valid;
    past_answer_ready     <= answer_ready;
    past_answer           <= answer;
    past_verdict_enable   <= verdict_enable_in;
  end

  // Messages in the send queues and at the exchange, one a side at most
  logic                 pending_q   [SLOTS];
  logic [SESSION_W-1:0] session_q   [SLOTS];
  msg_kind_e            kind_q      [SLOTS];
  logic [  COUNT_W-1:0] count_q     [SLOTS];
  logic [   VSEQ_W-1:0] vseq_q      [SLOTS];
  verdict_state_e       verdict_q   [SLOTS];
  logic                 committed_q [SLOTS];
  mark_e                mark_q      [SLOTS];
  logic                 live_q      [SLOTS];
  logic [  COUNT_W-1:0] live_count_q[SLOTS];
  logic [SESSION_W-1:0] live_session_q[SLOTS];

  // Sessions lost and swept
  logic [SESSIONS-1:0] lost_q;
  logic [SESSIONS-1:0] swept_q;
  logic [SESSIONS-1:0] queued;
  logic                drain_q;

  always_comb begin
    queued = '0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (pending_q[i] && !committed_q[i]) queued[session_q[i]] = 1'b1;
    end
  end

  assign sweep_request = sweep_in;

  // Build the removal and answer that the choices name
  logic removal_new;
  logic answer_new;
  logic noise_q;
  logic noise;
  logic removable;
  logic answerable;
  logic any_removable;
  logic any_answerable;

  // Removal of the named side's message, with its flush or reject answer
  function automatic removal_t removal_of(logic [PICK_W-1:0] pick, logic [SESSION_W-1:0] session,
                                          msg_kind_e kind, logic [COUNT_W-1:0] count,
                                          verdict_state_e verdict, logic [VSEQ_W-1:0] vseq,
                                          mark_e mark);
    removal_t result;
    result = '0;
    result.session = session;
    result.answer = mark == MARK_DOWN ? REASON_SESSION_DOWN :
        mark == MARK_LOST ? REASON_SESSION_LOST : REASON_NONE;
    result.message.slot = SLOT_W'(pick);
    result.message.kind = kind;
    result.message.token = '{slot: SLOT_W'(pick), count: count};
    result.message.verdict = verdict;
    result.message.vseq = vseq;
    return result;
  endfunction

  // Exchange answer to the named side's message, an accept or a reject
  function automatic answer_t answer_of(logic [PICK_W-1:0] pick, logic [SESSION_W-1:0] session,
                                        msg_kind_e kind, logic [COUNT_W-1:0] count,
                                        logic accept, logic [7:0] reason);
    answer_t result;
    result = '0;
    result.session = session;
    result.reason = reason;
    result.token = '{slot: SLOT_W'(pick), count: count};
    result.new_token = '{slot: SLOT_W'(pick), count: count};
    result.msg_type = MSG_REJECTED;
    if (accept) begin
      unique case (kind)
        KIND_NEW: result.msg_type = MSG_ACCEPTED;
        KIND_REPLACE: result.msg_type = MSG_REPLACED;
        default: result.msg_type = MSG_CANCELED;
      endcase
    end
    return result;
  endfunction

  logic removal_held;
  logic answer_held;

  assign removal_held = started && past_removal_valid && !past_removal_ready;
  assign answer_held = started && past_answer_valid && !past_answer_ready;

  assign removal = removal_held ? past_removal : removal_of(
      removal_pick_in, session_q[removal_pick_in], kind_q[removal_pick_in],
      count_q[removal_pick_in], verdict_q[removal_pick_in], vseq_q[removal_pick_in],
      mark_q[removal_pick_in]);
  assign removal_valid = removal_valid_in;
  assign removable = pending_q[removal_pick_in] && !committed_q[removal_pick_in] &&
      (mark_q[removal_pick_in] != MARK_NONE || verdict_q[removal_pick_in] == VERDICT_REJECT);

  assign answer = answer_held ? past_answer : noise_in ? noise_answer_in : answer_of(
      answer_pick_in, session_q[answer_pick_in], kind_q[answer_pick_in], count_q[answer_pick_in],
      answer_accept_in, answer_reason_in);
  assign answer_valid = answer_valid_in;
  assign answerable = pending_q[answer_pick_in] && committed_q[answer_pick_in] &&
      !lost_q[session_q[answer_pick_in]];

  always_comb begin
    any_removable  = 1'b0;
    any_answerable = 1'b0;
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (pending_q[i] && !committed_q[i] &&
          (mark_q[i] != MARK_NONE || verdict_q[i] == VERDICT_REJECT)) begin
        any_removable = 1'b1;
      end
      if (pending_q[i] && committed_q[i]) any_answerable = 1'b1;
    end
  end

  // Keep the environment's messages
  assign removal_new = removal_valid && !removal_held;
  assign answer_new  = answer_valid && !answer_held;

  // The send queue's lookup of an unsent CANCEL: queued and not committed, its removal not taken
  logic cancel_pick_ok;

  assign cancel_pick_ok = cancel_token.slot < SLOT_W'(SLOTS);
  assign cancel_queued = cancel_pick_ok && pending_q[PICK_W'(cancel_token.slot)] &&
      !committed_q[PICK_W'(cancel_token.slot)] &&
      kind_q[PICK_W'(cancel_token.slot)] == KIND_CANCEL &&
      count_q[PICK_W'(cancel_token.slot)] == cancel_token.count &&
      session_q[PICK_W'(cancel_token.slot)] == cancel_session;

  // A CANCELED of the live order after the side's CANCEL was committed is that CANCEL's answer,
  // since the exchange answers a cancel of a live order with it whichever of the two came first
  logic answer_retires;

  assign answer_retires = !noise ||
      (answer.msg_type == MSG_CANCELED && pending_q[PICK_W'(answer.token.slot)] &&
       committed_q[PICK_W'(answer.token.slot)] &&
       kind_q[PICK_W'(answer.token.slot)] == KIND_CANCEL &&
       count_q[PICK_W'(answer.token.slot)] == answer.token.count &&
       session_q[PICK_W'(answer.token.slot)] == answer.session);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < SLOTS; i++) begin
        pending_q[i] <= 1'b0;
        committed_q[i] <= 1'b0;
        mark_q[i] <= MARK_NONE;
        live_q[i] <= 1'b0;
      end
      lost_q  <= '0;
      swept_q <= '0;
      drain_q <= 1'b0;
    end else begin
      drain_q <= drain_q || drain_in;
      for (int unsigned i = 0; i < SLOTS; i++) begin

        // Take verdicts as the send queue does
        if (pending_q[i] && verdict_q[i] == VERDICT_WAIT && verdict_event.valid &&
            verdict_event.vseq == vseq_q[i]) begin
          verdict_q[i] <= verdict_event.pass ? VERDICT_PASS : VERDICT_REJECT;
        end

        // Mark queued messages at orders-off and loss
        if (pending_q[i] && !committed_q[i]) begin
          if (loss_in[session_q[i]]) begin
            mark_q[i] <= MARK_LOST;
          end else if (off_in[session_q[i]] && mark_q[i] == MARK_NONE) begin
            mark_q[i] <= MARK_DOWN;
          end
        end

        // Commit, and lose committed messages with their session
        if (commit_in[i]) begin
          committed_q[i] <= 1'b1;
          mark_q[i] <= MARK_NONE;
        end
        if (pending_q[i] && committed_q[i] && loss_in[session_q[i]]) begin
          pending_q[i] <= 1'b0;
        end

        // The exchange forgets the orders of a lost session
        if (live_q[i] && loss_in[live_session_q[i]]) begin
          live_q[i] <= 1'b0;
        end
      end

      // Queue a pushed message
      if (push_valid) begin
        pending_q[PICK_W'(push_msg.slot)]   <= 1'b1;
        session_q[PICK_W'(push_msg.slot)]   <= push_session;
        kind_q[PICK_W'(push_msg.slot)]      <= push_msg.kind;
        count_q[PICK_W'(push_msg.slot)]     <= push_msg.token.count;
        vseq_q[PICK_W'(push_msg.slot)]      <= push_msg.vseq;
        verdict_q[PICK_W'(push_msg.slot)]   <= push_msg.verdict;
        committed_q[PICK_W'(push_msg.slot)] <= 1'b0;
        mark_q[PICK_W'(push_msg.slot)]      <= MARK_NONE;
      end

      // Retire removed and answered messages
      if (removal_take) begin
        pending_q[PICK_W'(removal.message.slot)] <= 1'b0;
      end
      if (answer_take && answer_retires) begin
        pending_q[PICK_W'(answer.token.slot)] <= 1'b0;
      end

      // Follow the exchange's live orders
      if (answer_take) begin
        if (answer.msg_type == MSG_ACCEPTED || answer.msg_type == MSG_REPLACED) begin
          live_q[PICK_W'(answer.token.slot)]         <= 1'b1;
          live_count_q[PICK_W'(answer.token.slot)]   <= answer.token.count;
          live_session_q[PICK_W'(answer.token.slot)] <= answer.session;
        end
        if (answer.msg_type == MSG_CANCELED ||
            (answer.msg_type == MSG_REJECTED && answer.reason == EXCHANGE_UNKNOWN_ORDER &&
             !noise && kind_q[PICK_W'(answer.token.slot)] != KIND_NEW)) begin
          live_q[PICK_W'(answer.token.slot)] <= 1'b0;
        end
        if (answer.msg_type == MSG_EXECUTED && answer.leaves == '0 &&
            answer.token.count == live_count_q[PICK_W'(answer.token.slot)]) begin
          live_q[PICK_W'(answer.token.slot)] <= 1'b0;
        end
      end

      // Lose a session, then sweep it and let it open again
      for (int unsigned s = 0; s < SESSIONS; s++) begin
        if (loss_in[s]) begin
          lost_q[s] <= 1'b1;
        end
        if (sweep_in[s]) begin
          swept_q[s] <= 1'b1;
        end
        if (swept_q[s] && !sweep_busy[s]) begin
          lost_q[s]  <= 1'b0;
          swept_q[s] <= 1'b0;
        end
      end
    end
  end

  // Whether the answer on the port is noise rather than a message's answer
  always @(posedge clk) begin
    noise_q <= noise;
  end

  assign noise = answer_held ? noise_q : noise_in;

  // Count each side's requests not yet answered or rejected by their verdict
  logic [           3:0] owed_q          [NAMED];
  logic [   NAMED_W-1:0] verdict_slot_q  [VERDICT_DEPTH];
  logic [$clog2(VERDICT_DEPTH+1)-1:0] verdict_count_q;
  logic [$clog2(VERDICT_DEPTH)-1:0] verdict_head_q;
  logic [   NAMED_W-1:0] verdict_slot;
  logic                  verdict_reject;
  logic [          5:0]  drain_count_q;

  assign verdict_slot   = verdict_slot_q[verdict_head_q];
  assign verdict_reject = verdict_take &&
      !(verdict_in.pass && NAMED_W'(verdict_in.slot) == verdict_slot &&
        verdict_in.slot < SLOT_W'(NAMED));

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NAMED; i++) owed_q[i] <= '0;
      verdict_count_q <= '0;
      verdict_head_q  <= '0;
      drain_count_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < NAMED; i++) begin
        owed_q[i] <= owed_q[i] + 4'(req_take && NAMED_W'(req_in.slot) == i) -
            4'(ack_leave && NAMED_W'(ack.slot) == i) -
            4'(verdict_reject && verdict_slot == i);
      end
      if (req_take && verdict_enable_in) begin
        verdict_slot_q[$clog2(VERDICT_DEPTH)'(verdict_head_q + verdict_count_q)] <=
            NAMED_W'(req_in.slot);
      end
      verdict_count_q <= verdict_count_q + (req_take && verdict_enable_in) - verdict_take;
      if (verdict_take) verdict_head_q <= verdict_head_q + 1'b1;
      if (drain_q && drain_count_q != '1) drain_count_q <= drain_count_q + 1'b1;
    end
  end

  // Environment rules
  always_comb begin
    if (!started) begin
      assume (!req_valid_in && !verdict_valid_in && !instrument_valid_in);
      assume (!removal_valid_in && !answer_valid_in && commit_in == '0);
      assume (open_in == '0 && off_in == '0 && loss_in == '0 && sweep_in == '0 && !drain_in);
    end

    // Hold every offered beat until it is taken
    if (started && past_req_valid && !past_req_ready) begin
      assume (req_valid_in && req_in == past_req);
    end
    if (started && past_verdict_valid && !past_verdict_ready) begin
      assume (verdict_valid_in && verdict_in == past_verdict);
    end
    if (started && past_instrument_valid && !past_instrument_ready) begin
      assume (instrument_valid_in && instrument_in == past_instrument);
    end
    if (started && past_removal_valid && !past_removal_ready) begin
      assume (removal_valid_in);
    end
    if (started && past_answer_valid && !past_answer_ready) begin
      assume (answer_valid_in);
    end

    // Keep the fields that no property reads at zero, and the names small
    assume (req_in.instrument < INSTR_W'(SLOTS) && req_in.slot < SLOT_W'(NAMED));
    assume (req_in.generation == '0 && req_in.seq_num == '0);
    assume (req_in.price == '0 && req_in.quantity == '0);
    assume (verdict_in.slot < SLOT_W'(NAMED) && verdict_in.reserved == '0);
    assume (instrument_in.instrument < INSTR_W'(SLOTS));
    assume (32'(instrument_in.record.session) < SESSIONS && instrument_in.record.security < 2);
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      assume (32'(queue_free_in[s]) <= QUEUE_DEPTH);
    end

    // Keep the verdict port enable for the run, and the queues' room at its most, since no
    // property here depends on either changing
    if (started) assume (verdict_enable_in == past_verdict_enable);
    for (int unsigned s = 0; s < SESSIONS; s++) assume (32'(queue_free_in[s]) == QUEUE_DEPTH - 2);

    // Offer removals of queued messages that were flushed or rejected, and answers of
    // committed ones, never both for one side. Noise is an execution, an unknown type, or the
    // exchange's own cancel of a live order.
    if (removal_new) begin
      assume (removable);
      assume (!(answer_valid && !noise && answer_pick_in == removal_pick_in));
    end
    if (answer_new && !noise_in) begin
      assume (answerable);

      // The exchange cancels only an order that it holds, and rejects any other cancel
      if (answer_accept_in && kind_q[answer_pick_in] == KIND_CANCEL) begin
        assume (live_q[answer_pick_in] && live_count_q[answer_pick_in] == count_q[answer_pick_in] &&
                live_session_q[answer_pick_in] == session_q[answer_pick_in]);
      end
    end
    if (answer_new && noise_in) begin
      assume (noise_answer_in.token.slot < SLOT_W'(SLOTS) &&
              32'(noise_answer_in.session) < SESSIONS);
      assume (noise_answer_in.quantity == '0 && noise_answer_in.price == '0);
      assume (noise_answer_in.new_token == noise_answer_in.token);
      assume (noise_answer_in.msg_type == MSG_EXECUTED || noise_answer_in.msg_type == 8'h7F ||
              noise_answer_in.msg_type == MSG_CANCELED);
      if (noise_answer_in.msg_type == MSG_CANCELED) begin
        assume (live_q[noise_answer_in.token.slot[PICK_W-1:0]] &&
                live_count_q[noise_answer_in.token.slot[PICK_W-1:0]] ==
                    noise_answer_in.token.count &&
                live_session_q[noise_answer_in.token.slot[PICK_W-1:0]] ==
                    noise_answer_in.session &&
                !lost_q[noise_answer_in.session]);
      end
    end
    for (int unsigned i = 0; i < SLOTS; i++) begin
      if (commit_in[i]) begin
        assume (pending_q[i] && !committed_q[i] && verdict_q[i] == VERDICT_PASS &&
                !lost_q[session_q[i]] && !loss_in[session_q[i]]);
        assume (!(removal_valid && removal.message.slot == SLOT_W'(i)));
      end
    end

    // Open a session for orders only while it is up and swept, flush it only while closed,
    // and sweep a lost one once its queue is empty
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      if (lost_q[s] || sweep_busy[s] || loss_in[s]) begin
        assume (!open_in[s]);
      end
      if (off_in[s]) begin
        assume (!open_in[s]);
      end
      if (loss_in[s]) begin
        assume (!lost_q[s] && !sweep_busy[s]);
      end
      if (sweep_in[s]) begin
        assume (lost_q[s] && !swept_q[s] && !queued[s] && !loss_in[s]);
      end
    end

    // Drain: no new requests, writes, noise or losses, every port ready, and every queued
    // message moved on at once
    if (drain_q) begin
      if (!(past_req_valid && !past_req_ready)) assume (!req_valid_in);
      if (!(past_instrument_valid && !past_instrument_ready)) assume (!instrument_valid_in);
      if (answer_new) assume (!noise_in);
      assume (loss_in == '0 && off_in == '0);
      assume (ack_ready_in && fill_ready_in);
      if (verdict_count_q != '0) assume (verdict_valid_in);
      if (any_removable) assume (removal_valid_in);
      if (any_answerable) assume (answer_valid_in);
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (pending_q[i] && !committed_q[i] && verdict_q[i] == VERDICT_PASS &&
            mark_q[i] == MARK_NONE && !lost_q[session_q[i]] &&
            !(removal_valid && removal.message.slot == SLOT_W'(i))) begin
          assume (commit_in[i]);
        end
      end
      for (int unsigned s = 0; s < SESSIONS; s++) begin
        if (lost_q[s] && !swept_q[s] && !queued[s]) assume (sweep_in[s]);
      end
    end
  end

  // Properties
  if (CHECK == 0) begin : g_answer

    // 1. No ack leaves for a side without a request owed one, no reject verdict for one
    // already answered, and after a drain every request has had its answer or reject
    always_comb begin
      if (started) begin
        for (int unsigned i = 0; i < NAMED; i++) begin
          assert (32'(owed_q[i]) >= 32'(ack_leave && NAMED_W'(ack.slot) == i) +
                  32'(verdict_reject && verdict_slot == i));
        end
        if (ack_leave) assert (ack.slot < SLOT_W'(NAMED));
        if (drain_count_q == 6'(DRAIN)) begin
          for (int unsigned i = 0; i < NAMED; i++) assert (owed_q[i] == '0);
        end
      end
    end

    always_comb begin
      if (started) begin
        cover (drain_count_q == 6'(DRAIN) && verdict_enable_in);
        cover (ack_leave && ack.reason == REASON_SESSION_LOST);
        cover (ack_leave && ack.reason == REASON_SESSION_DOWN && verdict_enable_in);
      end
    end

  end

  if (CHECK == 1) begin : g_flight

    // Shadow of the order table as written back, zero after the reset sweep
    order_row_t shadow_q[INSTRUMENTS];
    order_row_t shadow_row;

    always @(posedge clk) begin
      if (!rst_n) begin
        for (int unsigned i = 0; i < INSTRUMENTS; i++) shadow_q[i] <= '0;
      end else if (order_write) begin
        shadow_q[write_index] <= order_wdata;
      end
    end

    assign shadow_row = shadow_q[write_index];

    // A side whose message has a reject verdict is out of flight, though the row still shows
    // the flight until the message's removal
    logic rejected_side;

    assign rejected_side = !pending_q[PICK_W'(push_msg.slot)] ||
        verdict_q[PICK_W'(push_msg.slot)] == VERDICT_REJECT;

    // 2. No message is pushed for a side with one in flight at the send queue or the exchange,
    // and a written row sets a side in flight only with its push and clears it only for an
    // answer, a removal or a sweep step. A push may replace the flight of a rejected message.
    always_comb begin
      if (started) begin
        if (push_valid) begin
          assert (!pending_q[PICK_W'(push_msg.slot)] ||
                  verdict_q[PICK_W'(push_msg.slot)] == VERDICT_REJECT);
        end
        if (order_write) begin
          for (int unsigned side = 0; side < 2; side++) begin
            if (shadow_row[side].flight != FLIGHT_NONE &&
                order_wdata[side].flight != shadow_row[side].flight) begin
              assert (32'(stage[3].side) == side);
              assert ((order_wdata[side].flight == FLIGHT_NONE &&
                       (stage[3].kind == ORDERS_ANSWER || stage[3].kind == ORDERS_REMOVAL ||
                        stage[3].kind == ORDERS_SWEEP)) ||
                      (stage[3].kind == ORDERS_REQUEST && push_valid && rejected_side));
            end
            if (shadow_row[side].flight == FLIGHT_NONE &&
                order_wdata[side].flight != FLIGHT_NONE) begin
              assert (stage[3].kind == ORDERS_REQUEST && push_valid &&
                      32'(push_msg.side) == side);
            end
          end
        end
      end
    end

    always_comb begin
      if (started) begin
        cover (order_write && shadow_row[0].flight != FLIGHT_NONE &&
               order_wdata[0].flight == FLIGHT_NONE && stage[3].kind == ORDERS_SWEEP);
        cover (order_write && shadow_row[1].flight != FLIGHT_NONE &&
               order_wdata[1].flight == FLIGHT_NONE && stage[3].kind == ORDERS_REMOVAL);
        cover (req_take && verdict_enable_in && push_valid);
      end
    end

  end

  if (CHECK == 2) begin : g_reports

    // 4. The report FIFO is never written full and never holds more than its depth
    always_comb begin
      if (started) begin
        assert (32'(report_count) <= REPORT_DEPTH);
        if (report_write) assert (32'(report_count) < REPORT_DEPTH);
      end
    end

    always_comb begin
      if (started) begin
        cover (report_write && 32'(report_count) == REPORT_DEPTH - 1);
      end
    end

  end

endmodule
