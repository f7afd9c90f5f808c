// Order-entry orders unit

module tmq_oe_orders
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type req_t = tmq_oe_pkg::req_t,
    parameter type ack_t = tmq_oe_pkg::ack_t,
    parameter type fill_t = tmq_oe_pkg::fill_t,
    parameter type verdict_t = tmq_oe_pkg::verdict_t,
    localparam int unsigned SESSIONS = CFG.sessions,
    localparam int unsigned FREE_W = $clog2(CFG.queue_depth + 1)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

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
    output logic              instrument_done_o,
    output logic              instrument_refused_o,

    output unmatched_t     unmatched_o,
    output orders_counts_t counts_o
);

  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned REPORT_DEPTH = CFG.report_depth;
  localparam int unsigned VERDICT_DEPTH = CFG.verdict_depth;
  localparam int unsigned CREDIT_W = $clog2(REPORT_DEPTH + 1);
  localparam int unsigned CLAIM_W = 3;
  localparam int unsigned FREED = 8;
  localparam int unsigned VINDEX_W = VERDICT_DEPTH > 1 ? $clog2(VERDICT_DEPTH) : 1;
  localparam int unsigned INDEX_W = INSTRUMENTS > 1 ? $clog2(INSTRUMENTS) : 1;
  localparam int unsigned REPORT_W = $bits(ack_t) > $bits(fill_t) ? $bits(ack_t) : $bits(fill_t);
  localparam logic [INDEX_W-1:0] INDEX_LAST = INDEX_W'(INSTRUMENTS - 1);

  typedef logic [SESSION_W-1:0] session_t;
  typedef logic [VSEQ_W-1:0] vseq_t;

  // Instrument flops
  logic              [  INSTRUMENTS-1:0]              enabled_q;
  session_t          [  INSTRUMENTS-1:0]              session_q;
  logic                                               instrument_update;
  instrument_write_t                                  instrument_update_record;

  // Handshakes and issue
  logic                                               init_done;
  logic                                               credit_ok;
  logic                                               req_take;
  logic                                               verdict_take;
  logic                                               answer_take;
  logic                                               removal_take;
  logic                                               instrument_take;
  logic                                               answer_unsent;
  logic                                               sweep_issue;
  logic                                               issue_other;
  logic              [                1:0]            reserve;
  orders_event_t                                      event_d;

  // A request taken in the cycle another event had the pipeline
  orders_event_t                                      hold_q;
  logic                                               hold_valid_q;
  logic                                               hold_push;
  logic                                               req_bypass;
  logic                                               request_issue;
  orders_event_t                                      port_event;

  // Request port checks
  logic                                               port_in_range;
  session_t                                           port_session;
  logic                                               port_enabled;
  logic              [ MAX_SESSIONS-1:0]              queue_room;
  logic              [ MAX_SESSIONS-1:0][CLAIM_W-1:0] claims;
  logic                                               write_busy;
  logic                                               verdict_room;

  // Verdicts
  vseq_t                                              vseq_next_q;
  vseq_t                                              vseq_head_q;
  vseq_t                                              waiting;
  logic              [       SLOT_W-1:0]              waiting_slot_q           [VERDICT_DEPTH];
  logic              [VERDICT_DEPTH-1:0]              outcome_q;
  logic                                               verdict_match;
  verdict_event_t                                     verdict_take_event;
  verdict_event_t                                     verdict_event_q;
  logic                                               mismatch_q;

  // Messages queued before their verdict, by vseq, and the sides their reject freed
  logic              [VERDICT_DEPTH-1:0]              queued_q;
  flight_e                                            queued_flight_q          [VERDICT_DEPTH];
  logic              [      COUNT_W-1:0]              queued_count_q           [VERDICT_DEPTH];
  logic                                               push_wait;
  logic                                               freed_insert;
  flight_e                                            freed_flight;
  logic              [      COUNT_W-1:0]              freed_count;
  logic              [        FREED-1:0]              freed_valid_q;
  logic              [        FREED-1:0]              freed_new_q;
  logic              [        FREED-1:0][ SLOT_W-1:0] freed_slot_q;
  flight_e           [        FREED-1:0]              freed_flight_q;
  logic              [        FREED-1:0][COUNT_W-1:0] freed_count_q;
  logic              [        FREED-1:0][ VSEQ_W-1:0] freed_vseq_q;
  logic              [        FREED-1:0]              freed_clear;
  logic              [        FREED-1:0]              freed_pick;
  logic                                               freed_full;
  logic                                               freed_same;

  // Verdict of the offered removal, with one taken while it waits
  verdict_state_e                                     removal_verdict;
  verdict_state_e                                     removal_seen_q;
  logic                                               removal_waiting;

  // Report credits
  logic              [     CREDIT_W-1:0]              credit_q;
  logic                                               release_reservation;
  logic                                               report_free;
  logic                                               report_write;
  logic                                               report_fill;
  logic                                               report_held;
  vseq_t                                              report_vseq;
  logic              [     REPORT_W-1:0]              report_data;
  logic              [     REPORT_W-1:0]              head_data;
  logic              [     CREDIT_W-1:0]              report_count;

  // Session-loss sweep
  logic              [     SESSIONS-1:0]              sweep_pending_q;
  logic                                               sweep_active_q;
  logic                                               sweep_draining_q;
  session_t                                           sweep_session_q;
  logic              [      INDEX_W-1:0]              sweep_index_q;
  side_e                                              sweep_side_q;
  logic                                               sweep_match;
  logic                                               sweep_want;
  logic                                               sweep_step;
  logic                                               sweep_in_pipe;
  session_t                                           sweep_pick;
  logic              [ MAX_SESSIONS-1:0]              open_padded;

  // Order pipeline events
  orders_counts_t                                     pipe_counts;

  // Instrument range and slot checks
  function automatic logic instrument_bad(logic [INSTR_W-1:0] instrument);
    return 32'(instrument) >= INSTRUMENTS;
  endfunction

  // Decode a request. The generation and sequence number stay with the source.
  // verilator lint_off UNUSEDSIGNAL
  function automatic orders_event_t request_event(req_t request, session_t session, logic enabled,
                                                  logic verdict_on, vseq_t vseq);
    orders_event_t decode;
    decode = '0;
    decode.valid = 1'b1;
    decode.kind = ORDERS_REQUEST;
    decode.row = !instrument_bad(request.instrument);
    decode.instrument = request.instrument;
    decode.side = side_e'(request.side);
    decode.slot = request.slot;
    decode.session = session;
    decode.record = '{enabled: enabled, session: session, security: '0};
    decode.request = req_kind_e'(request.kind);
    decode.malformed     = req_kind_e'(request.kind) == REQ_NONE ||
        request.slot != {request.instrument, request.side} || instrument_bad(request.instrument);
    decode.price = request.price;
    decode.quantity = request.quantity;
    decode.verdict_known = !verdict_on;
    decode.verdict_pass = !verdict_on;
    decode.vseq = vseq;
    return decode;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Decode an exchange answer; a replace is matched by its new token. The execution price
  // is not reported, since the fill record has no field for it.
  // verilator lint_off UNUSEDSIGNAL
  function automatic orders_event_t answer_event(answer_t answer);
    orders_event_t decode;
    token_t        match;
    match                = answer.msg_type == MSG_REPLACED ? answer.new_token : answer.token;
    decode               = '0;
    decode.valid         = 1'b1;
    decode.kind          = ORDERS_ANSWER;
    decode.instrument    = match.slot[SLOT_W-1:1];
    decode.side          = side_e'(match.slot[0]);
    decode.slot          = match.slot;
    decode.row           = !instrument_bad(match.slot[SLOT_W-1:1]);
    decode.session       = answer.session;
    decode.msg_type      = answer.msg_type;
    decode.reason        = answer.reason;
    decode.count         = match.count;
    decode.quantity      = answer.quantity;
    decode.leaves_zero   = answer.leaves == '0;
    decode.token         = answer.token;
    decode.verdict_known = 1'b1;
    decode.verdict_pass  = 1'b1;
    return decode;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Decode a removal with its verdict as this unit knows it
  function automatic orders_event_t removal_event(removal_t removal, verdict_state_e verdict);
    orders_event_t decode;
    decode = '0;
    decode.valid = 1'b1;
    decode.kind = ORDERS_REMOVAL;
    decode.instrument = removal.message.slot[SLOT_W-1:1];
    decode.side = side_e'(removal.message.slot[0]);
    decode.slot = removal.message.slot;
    decode.row = !instrument_bad(removal.message.slot[SLOT_W-1:1]);
    decode.session = removal.session;
    decode.reason = removal.answer;
    decode.count = removal.message.token.count;
    decode.message = removal.message.kind;
    decode.vseq = removal.message.vseq;
    decode.verdict_known = verdict != VERDICT_WAIT;
    decode.verdict_pass = verdict == VERDICT_PASS;
    return decode;
  endfunction

  // Decode a sweep step
  function automatic orders_event_t sweep_event(logic [INDEX_W-1:0] index, side_e side,
                                                session_t session);
    orders_event_t decode;
    decode               = '0;
    decode.valid         = 1'b1;
    decode.kind          = ORDERS_SWEEP;
    decode.row           = 1'b1;
    decode.instrument    = INSTR_W'(index);
    decode.side          = side;
    decode.slot          = {INSTR_W'(index), side};
    decode.session       = session;
    decode.verdict_known = 1'b1;
    decode.verdict_pass  = 1'b1;
    return decode;
  endfunction

  // Decode an instrument write
  function automatic orders_event_t write_event(instrument_write_t write);
    orders_event_t decode;
    decode               = '0;
    decode.valid         = 1'b1;
    decode.kind          = ORDERS_WRITE;
    decode.row           = !instrument_bad(write.instrument);
    decode.instrument    = write.instrument;
    decode.slot          = {write.instrument, SIDE_BID};
    decode.record        = write.record;
    decode.verdict_known = 1'b1;
    decode.verdict_pass  = 1'b1;
    return decode;
  endfunction

  // Look up the instrument's session for the request port
  assign port_in_range = !instrument_bad(req_i.instrument);
  assign port_session  = port_in_range ? session_q[INDEX_W'(req_i.instrument)] : '0;
  assign port_enabled  = port_in_range && enabled_q[INDEX_W'(req_i.instrument)];

  // Count free queue entries past the requests already in the pipeline. Sessions past the
  // configured count are never open, so a request naming one is rejected rather than held.
  always_comb begin
    queue_room  = '1;
    open_padded = '0;
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      queue_room[s] = 32'(queue_free_i[s]) >
          32'(claims[s]) + 32'(hold_valid_q && hold_q.row && hold_q.session == session_t'(s));
      open_padded[s] = orders_open_i[s];
    end
  end

  assign waiting = vseq_next_q - vseq_head_q;
  assign verdict_room = !verdict_enable_i || 32'(waiting) < VERDICT_DEPTH;

  // Offer each port in issue order: a held request, answers, sweep steps, removals, instrument
  // writes, requests. A request taken in the cycle of another event is held one cycle, and it
  // enters ahead of everything taken after it, so the order of entry stays the order of taking.
  assign credit_ok = credit_q != '0;
  assign answer_ready_o = init_done && credit_ok && !hold_valid_q;
  assign sweep_issue = init_done && credit_ok && sweep_want && !answer_valid_i && !hold_valid_q;
  assign removal_ready_o = init_done && credit_ok && !answer_valid_i && !sweep_want &&
      !hold_valid_q;
  assign instrument_ready_o = init_done && !write_busy && !hold_valid_q &&
      !(credit_ok && (answer_valid_i || sweep_want || removal_valid_i));

  assign answer_take = answer_valid_i && answer_ready_o;
  assign removal_take = removal_valid_i && removal_ready_o;
  assign instrument_take = instrument_valid_i && instrument_ready_o;
  assign issue_other = answer_take || sweep_issue || removal_take || instrument_take;

  // The request port holds only for credits, queue room, verdict room and instrument writes
  assign req_ready_o = init_done && CREDIT_W'(answer_take || sweep_issue || removal_take) <
      credit_q && !write_busy && !sweep_want && !instrument_valid_i && verdict_room &&
      (!port_in_range || queue_room[port_session]);
  assign req_take = req_valid_i && req_ready_o;

  // Enter a request at once when the pipeline is free, else hold it
  assign req_bypass = req_take && !hold_valid_q && !issue_other;
  assign hold_push = req_take && !req_bypass;
  assign request_issue = hold_valid_q || req_bypass;
  assign reserve = 2'(answer_take || sweep_issue || removal_take) + 2'(req_take);

  assign port_event = request_event(req_i, port_session, port_enabled, verdict_enable_i,
                                    vseq_next_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= hold_push;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_push) begin
      hold_q <= port_event;
    end
  end

  // Build the issued event
  always_comb begin
    event_d = '0;
    if (answer_take) begin
      event_d = answer_event(answer_i);
    end else if (sweep_issue) begin
      event_d = sweep_event(sweep_index_q, sweep_side_q, sweep_session_q);
    end else if (removal_take) begin
      event_d = orders_observe(removal_event(removal_i, removal_verdict), verdict_take_event);
    end else if (instrument_take) begin
      event_d = write_event(instrument_i);
    end else if (hold_valid_q) begin
      event_d = hold_q;
    end else if (req_bypass) begin
      event_d = port_event;
    end
  end

  // Take verdicts in request order and check each against its request's slot
  assign verdict_ready_o = init_done && waiting != '0;
  assign verdict_take = verdict_valid_i && verdict_ready_o;
  assign verdict_match = verdict_i.slot == waiting_slot_q[VINDEX_W'(vseq_head_q)];

  assign verdict_take_event = '{
          valid: verdict_take,
          pass: verdict_i.pass && verdict_match,
          vseq: vseq_head_q
      };

  always_ff @(posedge clk) begin
    if (req_take && verdict_enable_i) begin
      waiting_slot_q[VINDEX_W'(vseq_next_q)] <= req_i.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vseq_next_q     <= '0;
      vseq_head_q     <= '0;
      outcome_q       <= '0;
      verdict_event_q <= '0;
      mismatch_q      <= 1'b0;
    end else begin
      if (req_take && verdict_enable_i) begin
        vseq_next_q <= vseq_next_q + 1'b1;
      end
      if (verdict_take) begin
        vseq_head_q <= vseq_head_q + 1'b1;
        outcome_q[VINDEX_W'(vseq_head_q)] <= verdict_take_event.pass;
      end
      verdict_event_q <= verdict_take_event;
      mismatch_q      <= verdict_take && !verdict_match;
    end
  end

  assign verdict_event_o = verdict_event_q;

  // Look the answer's token up among the unsent CANCELs: the send queues hold those pushed
  // before this cycle, and the push of this cycle is compared here
  assign cancel_session_o = answer_i.session;
  assign cancel_token_o = answer_i.token;
  assign answer_unsent = cancel_queued_i ||
      (push_valid_o && push_msg_o.kind == KIND_CANCEL && push_session_o == answer_i.session &&
       push_msg_o.token == answer_i.token);

  // Resolve the offered removal's verdict. The event shows the verdict as the send queue knew it
  // when it was offered, so a later one comes from this unit's records, which a long wait could
  // overwrite, and is therefore kept until the event is taken.
  always_comb begin
    vseq_t offset;
    offset = removal_i.message.vseq - vseq_head_q;
    removal_verdict = removal_i.message.verdict;
    if (removal_verdict == VERDICT_WAIT) begin
      if (removal_seen_q != VERDICT_WAIT) begin
        removal_verdict = removal_seen_q;
      end else if (offset >= waiting) begin
        removal_verdict = outcome_q[VINDEX_W'(removal_i.message.vseq)] ? VERDICT_PASS :
            VERDICT_REJECT;
      end
    end
  end

  assign removal_waiting = removal_verdict == VERDICT_WAIT;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      removal_seen_q <= VERDICT_WAIT;
    end else if (removal_valid_i && !removal_ready_o) begin
      removal_seen_q <= removal_verdict;
      if (removal_waiting && verdict_take && vseq_head_q == removal_i.message.vseq) begin
        removal_seen_q <= verdict_take_event.pass ? VERDICT_PASS : VERDICT_REJECT;
      end
    end else begin
      removal_seen_q <= VERDICT_WAIT;
    end
  end

  // Note each message queued before its verdict, with the flight it set
  assign push_wait = push_valid_o && push_msg_o.verdict == VERDICT_WAIT;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (req_take && verdict_enable_i) begin
        queued_q[VINDEX_W'(vseq_next_q)] <= 1'b0;
      end
      if (removal_take && removal_waiting) begin
        queued_q[VINDEX_W'(removal_i.message.vseq)] <= 1'b0;
      end
      if (push_wait) begin
        queued_q[VINDEX_W'(push_msg_o.vseq)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_wait) begin
      queued_flight_q[VINDEX_W'(push_msg_o.vseq)] <=
          push_msg_o.kind == KIND_NEW ? FLIGHT_NEW :
          push_msg_o.kind == KIND_REPLACE ? FLIGHT_REPLACE : FLIGHT_CANCEL;
      queued_count_q[VINDEX_W'(push_msg_o.vseq)] <= push_msg_o.token.count;
    end
  end

  // A reject of a queued message frees its side at once: keep the side's flight in the freed set
  // until the message's removal passes the pipeline. A side's newer entry replaces its older one.
  always_comb begin
    freed_insert = 1'b0;
    freed_flight = queued_flight_q[VINDEX_W'(vseq_head_q)];
    freed_count  = queued_count_q[VINDEX_W'(vseq_head_q)];
    if (push_wait && push_msg_o.vseq == vseq_head_q) begin
      freed_flight = push_msg_o.kind == KIND_NEW ? FLIGHT_NEW :
          push_msg_o.kind == KIND_REPLACE ? FLIGHT_REPLACE : FLIGHT_CANCEL;
      freed_count = push_msg_o.token.count;
    end
    // A message removed before its reject needs no entry, since no removal will clear it
    if (verdict_take && !verdict_take_event.pass &&
        !(removal_take && removal_waiting && removal_i.message.vseq == vseq_head_q)) begin
      freed_insert = queued_q[VINDEX_W'(vseq_head_q)] ||
          (push_wait && push_msg_o.vseq == vseq_head_q);
    end
  end

  always_comb begin
    freed_full  = &freed_valid_q;
    freed_same  = 1'b0;
    freed_pick  = '0;
    freed_clear = '0;
    for (int k = FREED - 1; k >= 0; k--) begin
      if (!freed_valid_q[k]) begin
        freed_pick = '0;
        freed_pick[k] = 1'b1;
      end
    end
    for (int k = 0; k < FREED; k++) begin
      if (freed_valid_q[k] && freed_slot_q[k] == waiting_slot_q[VINDEX_W'(vseq_head_q)]) begin
        freed_pick = '0;
        freed_pick[k] = 1'b1;
        freed_same = 1'b1;
      end
      freed_clear[k] = removal_take && freed_valid_q[k] &&
          freed_slot_q[k] == removal_i.message.slot &&
          freed_vseq_q[k] == removal_i.message.vseq &&
          freed_count_q[k] == removal_i.message.token.count;
    end
  end

  // A full set takes no entry, and the side then waits for its removal as before. Holding the
  // verdict port instead could deadlock against a held answer at the report FIFO's head.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_valid_q <= '0;
      freed_new_q   <= '0;
    end else begin
      freed_new_q <= freed_insert ? freed_pick : '0;
      for (int k = 0; k < FREED; k++) begin
        if (freed_insert && freed_pick[k] && !(freed_full && !freed_same)) begin
          freed_valid_q[k] <= 1'b1;
        end else if (freed_clear[k]) begin
          freed_valid_q[k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < FREED; k++) begin
      if (freed_insert && freed_pick[k]) begin
        freed_slot_q[k]   <= waiting_slot_q[VINDEX_W'(vseq_head_q)];
        freed_flight_q[k] <= freed_flight;
        freed_count_q[k]  <= freed_count;
        freed_vseq_q[k]   <= vseq_head_q;
      end
    end
  end
  assign verdict_wait_o  = waiting != '0 || (req_take && verdict_enable_i);

  // Walk the instruments of a lost session, skipping those on other sessions
  always_comb begin
    sweep_pick = '0;
    for (int s = int'(SESSIONS) - 1; s >= 0; s--) begin
      if (sweep_pending_q[s]) begin
        sweep_pick = session_t'(s);
      end
    end
  end

  assign sweep_match = session_q[sweep_index_q] == sweep_session_q;
  assign sweep_want  = sweep_active_q && !sweep_draining_q && sweep_match;
  assign sweep_step  = sweep_active_q && !sweep_draining_q && (!sweep_match || sweep_issue);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_pending_q  <= '0;
      sweep_active_q   <= 1'b0;
      sweep_draining_q <= 1'b0;
      sweep_session_q  <= '0;
      sweep_index_q    <= '0;
      sweep_side_q     <= SIDE_BID;
    end else begin
      sweep_pending_q <= sweep_pending_q | sweep_request_i;
      if (!sweep_active_q) begin
        if (|sweep_pending_q) begin
          sweep_active_q  <= 1'b1;
          sweep_session_q <= sweep_pick;
          sweep_index_q   <= '0;
          sweep_side_q    <= SIDE_BID;
          sweep_pending_q[sweep_pick] <= sweep_request_i[sweep_pick];
        end
      end else if (sweep_draining_q) begin
        if (!sweep_in_pipe) begin
          sweep_active_q   <= 1'b0;
          sweep_draining_q <= 1'b0;
        end
      end else if (sweep_step) begin
        if (sweep_match && sweep_side_q == SIDE_BID) begin
          sweep_side_q <= SIDE_ASK;
        end else begin
          sweep_side_q <= SIDE_BID;
          if (sweep_index_q == INDEX_LAST) begin
            sweep_draining_q <= 1'b1;
          end else begin
            sweep_index_q <= sweep_index_q + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      sweep_busy_o[s] = sweep_pending_q[s] || (sweep_active_q && sweep_session_q == session_t'(s));
    end
  end

  // Keep each instrument's enable and session beside the port
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= '0;
      session_q <= '0;
    end else if (instrument_update) begin
      enabled_q[INDEX_W'(instrument_update_record.instrument)] <=
          instrument_update_record.record.enabled;
      session_q[INDEX_W'(instrument_update_record.instrument)] <=
          instrument_update_record.record.session;
    end
  end

  // Count report credits: one held from issue until the event's report leaves the FIFO, or
  // until its write-back when it writes none
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CREDIT_W'(REPORT_DEPTH);
    end else begin
      credit_q <= credit_q - CREDIT_W'(reserve) + CREDIT_W'(release_reservation) +
          CREDIT_W'(report_free);
    end
  end

  // Order pipeline
  tmq_oe_orders_pipe #(
      .CFG   (CFG),
      .ack_t (ack_t),
      .fill_t(fill_t)
  ) u_pipe (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .event_i             (event_d),
      .event_held_i        (hold_valid_q),
      .event_unsent_i      (answer_take && answer_unsent),
      .verdict_i           (verdict_take_event),
      .freed_valid_i       (freed_valid_q),
      .freed_new_i         (freed_new_q),
      .freed_slot_i        (freed_slot_q),
      .freed_flight_i      (freed_flight_q),
      .freed_count_i       (freed_count_q),
      .orders_open_i       (open_padded),
      .init_done_o         (init_done),
      .write_busy_o        (write_busy),
      .sweep_busy_o        (sweep_in_pipe),
      .claims_o            (claims),
      .push_valid_o        (push_valid_o),
      .push_session_o      (push_session_o),
      .push_msg_o          (push_msg_o),
      .report_write_o      (report_write),
      .report_fill_o       (report_fill),
      .report_held_o       (report_held),
      .report_vseq_o       (report_vseq),
      .report_data_o       (report_data),
      .release_o           (release_reservation),
      .instrument_update_o (instrument_update),
      .instrument_record_o (instrument_update_record),
      .instrument_done_o   (instrument_done_o),
      .instrument_refused_o(instrument_refused_o),
      .unmatched_o         (unmatched_o),
      .counts_o            (pipe_counts)
  );

  // Report FIFO
  tmq_oe_orders_reports #(
      .DEPTH(REPORT_DEPTH),
      .WIDTH(REPORT_W)
  ) u_reports (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .write_i     (report_write),
      .write_fill_i(report_fill),
      .write_held_i(report_held),
      .write_vseq_i(report_vseq),
      .write_data_i(report_data),
      .verdict_i   (verdict_event_q),
      .ack_valid_o (ack_valid_o),
      .ack_ready_i (ack_ready_i),
      .fill_valid_o(fill_valid_o),
      .fill_ready_i(fill_ready_i),
      .head_o      (head_data),
      .free_o      (report_free),
      .count_o     (report_count)
  );

  assign ack_o = ack_t'(head_data[$bits(ack_t)-1:0]);
  assign fill_o = fill_t'(head_data[$bits(fill_t)-1:0]);

  assign init_done_o = init_done;

  always_comb begin
    counts_o = pipe_counts;
    counts_o.verdict_mismatch = mismatch_q;
  end

  // Input beats held until taken
  assert property (@(posedge clk) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("tmq_oe_orders: request changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    verdict_valid_i && !verdict_ready_o |=> verdict_valid_i && $stable(
      verdict_i
  ))
  else $error("tmq_oe_orders: verdict changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    answer_valid_i && !answer_ready_o |=> answer_valid_i && $stable(
      answer_i
  ))
  else $error("tmq_oe_orders: answer changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    removal_valid_i && !removal_ready_o |=> removal_valid_i && $stable(
      removal_i
  ))
  else $error("tmq_oe_orders: removal changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    instrument_valid_i && !instrument_ready_o |=> instrument_valid_i && $stable(
      instrument_i
  ))
  else $error("tmq_oe_orders: instrument write changed before its handshake");

  // Ports closed during the reset sweep
  assert property (@(posedge clk) disable iff (!rst_ni)
    !init_done |-> !req_ready_o && !verdict_ready_o && !answer_ready_o && !removal_ready_o &&
      !instrument_ready_o && !ack_valid_o && !fill_valid_o)
  else $error("tmq_oe_orders: port open before the reset sweep ended");

  // One event issued a cycle
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(
      {answer_take, sweep_issue, removal_take, instrument_take, request_issue}
  ))
  else $error("tmq_oe_orders: two events issued in one cycle");

  // No request while an instrument write is in the pipeline
  assert property (@(posedge clk) disable iff (!rst_ni) write_busy |-> !req_take && !hold_valid_q)
  else $error("tmq_oe_orders: request taken behind an instrument write");

  // Verdicts only for requests taken in earlier cycles, never more waiting than the depth
  assert property (@(posedge clk) disable iff (!rst_ni) verdict_take |-> waiting != '0)
  else $error("tmq_oe_orders: verdict taken with no request waiting");

  assert property (@(posedge clk) disable iff (!rst_ni) 32'(waiting) <= VERDICT_DEPTH)
  else $error("tmq_oe_orders: more requests waiting than the verdict depth");

  // Credits never below zero or above the depth, and each issue holds one
  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(credit_q) + 32'(report_count) <= REPORT_DEPTH)
  else $error("tmq_oe_orders: report credits above the FIFO depth");

  assert property (@(posedge clk) disable iff (!rst_ni) CREDIT_W'(reserve) <= credit_q)
  else $error("tmq_oe_orders: event issued without a report credit");

  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(credit_q) + 32'(release_reservation) + 32'(report_free) <= REPORT_DEPTH)
  else $error("tmq_oe_orders: report credit returned that was never held");

  // Sweeps one at a time
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(sweep_busy_o & ~sweep_pending_q))
  else $error("tmq_oe_orders: two sweeps running");

  // Elaboration checks
  if ((VERDICT_DEPTH & (VERDICT_DEPTH - 1)) != 0 || VERDICT_DEPTH >= 2 ** (VSEQ_W - 1))
  begin : g_verdict_depth_check
    $error("tmq_oe_orders: verdict depth must be a power of two below half the sequence range");
  end

  if (SESSIONS > MAX_SESSIONS) begin : g_session_check
    $error("tmq_oe_orders: unsupported session count");
  end

endmodule
