// Order-entry send queues

module tmq_oe_sendq
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned SESSIONS = CFG.sessions,
    localparam int unsigned FREE_W = $clog2(CFG.queue_depth + 1)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic                             push_valid_i,
    input  logic [SESSION_W-1:0]             push_session_i,
    // The slot is read from the token, which carries it too
    // verilator lint_off UNUSEDSIGNAL
    input  msg_t                             push_msg_i,
    // verilator lint_on UNUSEDSIGNAL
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

  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned WORD_INDEX_W = $clog2(MSG_MAX_WORDS);
  localparam int unsigned HALVES = WORD_W / 16;
  localparam int unsigned HALF_MAX = 65535;
  localparam int unsigned PREFIX_W = $clog2(DEPTH * MSG_MAX_BYTES + 1);
  localparam int unsigned RAW_W = $clog2(MSG_MAX_WORDS * HALVES * HALF_MAX + 1);
  localparam int unsigned PSUM_W = $clog2(DEPTH * MSG_MAX_WORDS * HALVES * HALF_MAX + 1);
  localparam int unsigned WORD_SUM_W = $clog2(HALVES * HALF_MAX + 1);
  localparam int unsigned ORDER_WORDS = 3;
  localparam int unsigned RAM_DEPTH = SESSIONS * DEPTH;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned PAYLOAD_W = $bits(sendq_payload_t);
  localparam logic [FREE_W-1:0] FULL = FREE_W'(DEPTH);

  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'd0,
    SLOT_QUEUED  = 2'd1,
    SLOT_REMOVED = 2'd2
  } slot_e;

  typedef enum logic [1:0] {
    ANSWER_NONE = 2'd0,
    ANSWER_DOWN = 2'd1,
    ANSWER_LOST = 2'd2
  } answer_e;

  typedef logic [INDEX_W-1:0] index_t;

  // Ring arithmetic, correct for any depth
  function automatic index_t ring_add(index_t index, logic [FREE_W-1:0] step);
    logic [FREE_W:0] sum;
    sum = (FREE_W + 1)'(index) + (FREE_W + 1)'(step);
    if (sum >= (FREE_W + 1)'(DEPTH)) begin
      sum = sum - (FREE_W + 1)'(DEPTH);
    end
    return INDEX_W'(sum);
  endfunction

  function automatic logic [FREE_W-1:0] ring_distance(index_t index, index_t base);
    logic [FREE_W:0] distance;
    distance = (FREE_W + 1)'(index) - (FREE_W + 1)'(base);
    if (index < base) begin
      distance = distance + (FREE_W + 1)'(DEPTH);
    end
    return FREE_W'(distance);
  endfunction

  function automatic logic is_order(msg_kind_e kind);
    return kind == KIND_NEW || kind == KIND_REPLACE || kind == KIND_CANCEL;
  endfunction

  function automatic logic [PREFIX_W-1:0] message_bytes(logic [WORD_INDEX_W-1:0] last_word);
    return PREFIX_W'({last_word, 3'b0}) + PREFIX_W'(8);
  endfunction

  // Sum of the 16-bit big-endian words of one little-endian word
  function automatic logic [WORD_SUM_W-1:0] word_sum(logic [WORD_W-1:0] word);
    logic [WORD_SUM_W-1:0] sum;
    sum = '0;
    for (int half = 0; half < HALVES; half++) begin
      sum = sum + WORD_SUM_W'({word[16*half+:8], word[16*half+8+:8]});
    end
    return sum;
  endfunction

  function automatic logic [RAM_ADDR_W-1:0] ram_address(logic [SESSION_W-1:0] session,
                                                        index_t index);
    return RAM_ADDR_W'(RAM_ADDR_W'(session) * RAM_ADDR_W'(DEPTH)) + RAM_ADDR_W'(index);
  endfunction

  // Entry control state
  slot_e slot_q[SESSIONS][DEPTH];
  verdict_state_e verdict_q[SESSIONS][DEPTH];
  logic walked_q[SESSIONS][DEPTH];
  logic no_spec_q[SESSIONS][DEPTH];
  logic doomed_q[SESSIONS][DEPTH];
  logic owed_q[SESSIONS][DEPTH];

  // Entry fields
  msg_kind_e kind_q[SESSIONS][DEPTH];
  side_e side_q[SESSIONS][DEPTH];
  logic [VSEQ_W-1:0] vseq_q[SESSIONS][DEPTH];
  token_t token_q[SESSIONS][DEPTH];
  logic [WORD_INDEX_W-1:0] last_word_q[SESSIONS][DEPTH];
  answer_e answer_q[SESSIONS][DEPTH];
  logic [RAW_W-1:0] raw_sum_q[SESSIONS][DEPTH];
  logic [PREFIX_W-1:0] end_bytes_q[SESSIONS][DEPTH];
  logic [PSUM_W-1:0] end_sum_q[SESSIONS][DEPTH];

  // Queue state of each session
  index_t head_q[SESSIONS];
  index_t tail_q[SESSIONS];
  index_t firm_q[SESSIONS];
  logic [FREE_W-1:0] used_q[SESSIONS];
  logic [FREE_W-1:0] walked_count_q[SESSIONS];
  logic [PREFIX_W-1:0] base_bytes_q[SESSIONS];
  logic [PREFIX_W-1:0] run_bytes_q[SESSIONS];
  logic [PSUM_W-1:0] base_sum_q[SESSIONS];
  logic [PSUM_W-1:0] run_sum_q[SESSIONS];
  logic [SESSIONS-1:0] sum_step_q;
  logic [SESSIONS-1:0] sum_add_q;
  index_t sum_index_q[SESSIONS];
  logic [SESSIONS-1:0] flush_active_q;
  logic [SESSIONS-1:0] flush_loss_q;

  // Frame on the wire
  logic frame_active_q;
  logic [SESSION_W-1:0] frame_session_q;
  logic [FREE_W-1:0] frame_entries_q;
  logic frame_spec_q;
  logic frame_unknown_q;
  logic [SESSIONS-1:0][VSEQ_W-1:0] walk_vseq;
  index_t frame_last_q;
  logic frame_opened_q;
  logic lock;
  logic [FREE_W-1:0] lock_entries;
  index_t lock_last;
  logic [SESSIONS-1:0] queried;

  // Checksum sums of new entries
  logic order_sum_valid_q;
  logic [SESSION_W-1:0] order_sum_session_q;
  index_t order_sum_index_q;
  msg_kind_e order_sum_kind_q;
  side_e order_sum_side_q;
  token_t order_sum_token_q;
  sendq_payload_t order_sum_payload_q;
  logic [RAW_W-1:0] order_raw;
  logic sw_sum_valid_q;
  logic [SESSION_W-1:0] sw_sum_session_q;
  index_t sw_sum_index_q;
  logic [MSG_MAX_WORDS-1:0][WORD_SUM_W-1:0] sw_word_sum_q;
  logic [RAW_W-1:0] sw_raw;
  logic [RAW_W-1:0] heartbeat_raw;

  // Pushes
  logic [SESSIONS-1:0] order_write;
  logic [SESSIONS-1:0] sw_write;
  logic [SESSIONS-1:0] heartbeat_take;
  logic [SESSIONS-1:0] heartbeat_write;
  logic [SESSIONS-1:0] entry_write;
  logic [SESSIONS-1:0] sw_held;
  logic [SESSIONS-1:0] heartbeat_held;
  msg_kind_e new_kind[SESSIONS];
  side_e new_side[SESSIONS];
  verdict_state_e new_verdict[SESSIONS];
  logic [VSEQ_W-1:0] new_vseq[SESSIONS];
  token_t new_token[SESSIONS];
  logic [WORD_INDEX_W-1:0] new_last_word[SESSIONS];
  logic [SESSIONS-1:0] new_doomed;
  answer_e new_answer[SESSIONS];
  logic [WORD_INDEX_W-1:0] sw_last_word;
  verdict_state_e push_verdict;
  sendq_payload_t push_payload;

  // Per-session decisions
  logic [SESSIONS-1:0] locked;
  logic [SESSIONS-1:0] doom_pending;
  logic [SESSIONS-1:0] flush_go;
  logic [SESSIONS-1:0] walk_step;
  logic [SESSIONS-1:0] walk_firm;
  logic [PREFIX_W-1:0] walk_bytes[SESSIONS];
  logic [SESSIONS-1:0] head_skip;
  logic [SESSIONS-1:0] commit_here;
  logic [SESSIONS-1:0] abort_here;
  logic [SESSIONS-1:0] spec_ok;
  logic [PSUM_W-1:0] sum_next[SESSIONS];
  logic [PREFIX_W-1:0] firm_bytes[SESSIONS];
  logic [FREE_W-1:0] commit_entries[SESSIONS];
  logic last_walked;
  logic [PREFIX_W-1:0] last_bytes;
  logic [PREFIX_W-1:0] spec_base_bytes;
  logic [PSUM_W-1:0] spec_base_sum;

  // Per-entry decisions
  logic [SESSIONS-1:0][DEPTH-1:0] in_frame;
  logic [SESSIONS-1:0][DEPTH-1:0] verdict_match;
  logic [SESSIONS-1:0][DEPTH-1:0] remove;
  logic [SESSIONS-1:0][DEPTH-1:0] mark;
  logic [SESSIONS-1:0][DEPTH-1:0] entry_free;
  logic [SESSIONS-1:0][DEPTH-1:0] owed;
  logic [SESSIONS-1:0][DEPTH-1:0] pick;

  // Removal events
  logic removal_valid_q;
  removal_t removal_q;
  logic removal_free;
  logic pick_any;
  logic [SESSION_W-1:0] pick_session;
  index_t pick_index;
  removal_t picked;
  logic [SESSIONS-1:0] removal_held;

  // Software message outcome
  logic sw_committed;
  logic sw_dropped;
  logic sw_done_q;
  logic sw_dropped_q;

  // Transmit side
  logic end_frame;
  logic stream_start;
  index_t start_head;
  logic [DEPTH-1:0] start_mask;
  logic [SESSION_W-1:0] stream_session;
  index_t stream_index;
  logic ram_read;
  logic [RAM_ADDR_W-1:0] ram_read_address;
  logic [PAYLOAD_W-1:0] ram_read_data;

  // Flattened copies for the batch query
  logic [SESSIONS-1:0][INDEX_W-1:0] head_flat;
  logic [SESSIONS-1:0][INDEX_W-1:0] firm_flat;
  logic [SESSIONS-1:0][FREE_W-1:0] walked_count_flat;
  logic [SESSIONS-1:0][MSG_LEN_W-1:0] spec_bytes_flat;
  logic [SESSIONS-1:0][PREFIX_W-1:0] base_bytes_flat;
  logic [SESSIONS-1:0][PSUM_W-1:0] base_sum_flat;
  logic [SESSIONS-1:0][DEPTH-1:0] walked_flat;
  logic [SESSIONS-1:0][DEPTH-1:0][PREFIX_W-1:0] end_bytes_flat;
  logic [SESSIONS-1:0][DEPTH-1:0][PSUM_W-1:0] end_sum_flat;
  logic [SESSIONS-1:0][DEPTH-1:0][RAW_W-1:0] raw_sum_flat;

  // Pick the source of each session's new entry: orders, then software, then heartbeats
  assign sw_send_ready_o = !(push_valid_i && push_session_i == sw_send_session_i);
  assign heartbeat_ready_o = !(push_valid_i && push_session_i == heartbeat_session_i) &&
      !(sw_send_valid_i && sw_send_ready_o && sw_send_session_i == heartbeat_session_i);

  assign sw_last_word = WORD_INDEX_W'((sw_send_length_i >> 3) - MSG_LEN_W'(1));

  // Take a verdict that arrives with its own push
  always_comb begin
    push_verdict = push_msg_i.verdict;
    if (verdict_i.valid && push_msg_i.verdict == VERDICT_WAIT && verdict_i.vseq == push_msg_i.vseq)
    begin
      push_verdict = verdict_i.pass ? VERDICT_PASS : VERDICT_REJECT;
    end
  end

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      order_write[s] = push_valid_i && push_session_i == SESSION_W'(s);
      sw_write[s] = sw_send_valid_i && sw_send_ready_o && sw_send_session_i == SESSION_W'(s);
      heartbeat_take[s] = heartbeat_valid_i && heartbeat_ready_o &&
          heartbeat_session_i == SESSION_W'(s);
      heartbeat_write[s] = heartbeat_take[s] && !heartbeat_held[s];
      entry_write[s] = order_write[s] || sw_write[s] || heartbeat_write[s];

      new_kind[s] = KIND_HEARTBEAT;
      new_side[s] = SIDE_BID;
      new_verdict[s] = VERDICT_PASS;
      new_vseq[s] = '0;
      new_token[s] = '0;
      new_last_word[s] = '0;
      if (order_write[s]) begin
        new_kind[s] = push_msg_i.kind;
        new_side[s] = push_msg_i.side;
        new_verdict[s] = push_verdict;
        new_vseq[s] = push_msg_i.vseq;
        new_token[s] = push_msg_i.token;
        new_last_word[s] = push_msg_i.kind == KIND_CANCEL ? '0 : WORD_INDEX_W'(ORDER_WORDS - 1);
      end else if (sw_write[s]) begin
        new_kind[s] = KIND_SOFTWARE;
        new_last_word[s] = sw_last_word;
      end

      // A push in the cycle of a flush pulse belongs to the flush
      new_doomed[s] = loss_i[s] || (orders_off_i[s] && order_write[s] && is_order(new_kind[s]));
      new_answer[s] = loss_i[s] ? ANSWER_LOST : new_doomed[s] ? ANSWER_DOWN : ANSWER_NONE;
    end
  end

  // Find the software message and heartbeat held by each queue, removed ones included
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      sw_held[s] = 1'b0;
      heartbeat_held[s] = 1'b0;
      for (int e = 0; e < DEPTH; e++) begin
        if (slot_q[s][e] != SLOT_EMPTY && kind_q[s][e] == KIND_SOFTWARE) begin
          sw_held[s] = 1'b1;
        end
        if (slot_q[s][e] != SLOT_EMPTY && kind_q[s][e] == KIND_HEARTBEAT) begin
          heartbeat_held[s] = 1'b1;
        end
      end
    end
  end

  // Empty queues, for the FIN after the last message
  for (genvar s = 0; s < SESSIONS; s++) begin : g_empty
    assign empty_o[s] = used_q[s] == '0;
  end

  // Free entries for orders, keeping one for a software message and one for a heartbeat
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      logic [FREE_W:0] taken;
      taken = (FREE_W + 1)'(used_q[s]) + (FREE_W + 1)'(!sw_held[s]) +
          (FREE_W + 1)'(!heartbeat_held[s]);
      free_o[s] = taken >= (FREE_W + 1)'(DEPTH) ? '0 : FREE_W'((FREE_W + 1)'(DEPTH) - taken);
    end
  end

  // Descriptor RAM, written by order pushes and read by the word stream
  assign push_payload = '{
          field: push_msg_i.kind == KIND_REPLACE ? push_msg_i.old_token : push_msg_i.security,
          price: push_msg_i.price,
          quantity: push_msg_i.quantity
      };

  tmq_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(PAYLOAD_W)
  ) u_descriptors (
      .clk    (clk),
      .we_i   (push_valid_i),
      .waddr_i(ram_address(push_session_i, tail_q[push_session_i])),
      .wdata_i(push_payload),
      .re_i   (ram_read),
      .raddr_i(ram_read_address),
      .rdata_o(ram_read_data)
  );

  // Stage the checksum sums of new entries one cycle behind the entry
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      order_sum_valid_q <= 1'b0;
      sw_sum_valid_q <= 1'b0;
    end else begin
      order_sum_valid_q <= push_valid_i;
      sw_sum_valid_q <= sw_send_valid_i && sw_send_ready_o;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid_i) begin
      order_sum_session_q <= push_session_i;
      order_sum_index_q <= tail_q[push_session_i];
      order_sum_kind_q <= push_msg_i.kind;
      order_sum_side_q <= push_msg_i.side;
      order_sum_token_q <= push_msg_i.token;
      order_sum_payload_q <= push_payload;
    end
    if (sw_send_valid_i && sw_send_ready_o) begin
      sw_sum_session_q <= sw_send_session_i;
      sw_sum_index_q   <= tail_q[sw_send_session_i];
      for (int word = 0; word < MSG_MAX_WORDS; word++) begin
        sw_word_sum_q[word] <= word <= int'(sw_last_word) ? word_sum(sw_message_i[word]) : '0;
      end
    end
  end

  always_comb begin
    order_raw = '0;
    for (int word = 0; word < ORDER_WORDS; word++) begin
      order_raw = order_raw +
          RAW_W'(word_sum(sendq_word(order_sum_kind_q, order_sum_side_q, order_sum_token_q,
                                     order_sum_payload_q, word)));
    end
    sw_raw = '0;
    for (int word = 0; word < MSG_MAX_WORDS; word++) begin
      sw_raw = sw_raw + RAW_W'(sw_word_sum_q[word]);
    end
    heartbeat_raw = RAW_W'(word_sum(sendq_word(KIND_HEARTBEAT, SIDE_BID, '0, '0, 0)));
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SESSIONS; s++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (heartbeat_write[s] && tail_q[s] == index_t'(e)) begin
          raw_sum_q[s][e] <= heartbeat_raw;
        end
        if (order_sum_valid_q && order_sum_session_q == SESSION_W'(s) &&
            order_sum_index_q == index_t'(e)) begin
          raw_sum_q[s][e] <= order_raw;
        end
        if (sw_sum_valid_q && sw_sum_session_q == SESSION_W'(s) && sw_sum_index_q == index_t'(e))
        begin
          raw_sum_q[s][e] <= sw_raw;
        end
      end
    end
  end

  // Session decisions: flush, walk, head skip, commit and abort
  assign end_frame = frame_active_q && (tx_commit_i || tx_abort_i);

  // Keep the flush flags apart from the frame's end, which the transmit unit decides from them
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      doom_pending[s] = 1'b0;
      for (int e = 0; e < DEPTH; e++) begin
        doom_pending[s] |= doomed_q[s][e];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      locked[s] = frame_active_q && frame_session_q == SESSION_W'(s);
      queried[s]  = tx_query_i.valid && tx_query_i.session == SESSION_W'(s);
      flush_go[s] = doom_pending[s] && !locked[s] && !queried[s];
    end
  end

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      commit_here[s] = tx_commit_i && locked[s];
      abort_here[s] = tx_abort_i && locked[s];
      commit_entries[s] = commit_here[s] ? frame_entries_q : '0;
    end
  end

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      index_t walk_index;
      logic   walk_has;
      logic   walk_hole;

      // The walk makes one entry a cycle firm or passes one removed entry
      walk_index = firm_q[s];
      walk_has = walked_count_q[s] < used_q[s];
      walk_hole = walk_has && slot_q[s][walk_index] == SLOT_REMOVED && !owed_q[s][walk_index];
      walk_firm[s] = walk_has && slot_q[s][walk_index] == SLOT_QUEUED &&
          verdict_q[s][walk_index] == VERDICT_PASS && !doomed_q[s][walk_index];
      walk_step[s] = (walk_hole || walk_firm[s]) && !in_frame[s][walk_index] && !flush_go[s];
      walk_bytes[s] = walk_firm[s] ? message_bytes(last_word_q[s][walk_index]) : '0;
      sum_next[s] = run_sum_q[s] + (sum_add_q[s] ? PSUM_W'(raw_sum_q[s][sum_index_q[s]]) : '0);

      // Free a removed entry at the head once the walk has passed it
      head_skip[s] = !locked[s] && !queried[s] && !flush_go[s] && walked_count_q[s] != '0 &&
          slot_q[s][head_q[s]] == SLOT_REMOVED && !owed_q[s][head_q[s]];

      // Speculation is offered for the message at the walk when nothing firm precedes it
      spec_ok[s] = !locked[s] && !doom_pending[s] && walk_has &&
          run_bytes_q[s] == base_bytes_q[s] && slot_q[s][walk_index] == SLOT_QUEUED &&
          verdict_q[s][walk_index] == VERDICT_WAIT && !no_spec_q[s][walk_index];

      firm_bytes[s] = run_bytes_q[s] - base_bytes_q[s];
      tx_status_o[s] = '{
          firm_bytes: (locked[s] || doom_pending[s]) ? '0 : SENDQ_BYTES_W'(firm_bytes[s]),
          head_bytes: slot_q[s][head_q[s]] == SLOT_QUEUED ?
              MSG_LEN_W'(message_bytes(last_word_q[s][head_q[s]])) : '0,
          speculative: spec_ok[s],
          speculative_bytes: MSG_LEN_W'(message_bytes(last_word_q[s][walk_index])),
          abort_request: doom_pending[s]
      };
    end
  end

  // A speculative message that commits before the walk reaches it moves the base by itself
  assign last_walked = walked_q[frame_session_q][frame_last_q];
  assign last_bytes = message_bytes(last_word_q[frame_session_q][frame_last_q]);
  assign spec_base_bytes = base_bytes_q[frame_session_q] + last_bytes;
  assign spec_base_sum = base_sum_q[frame_session_q] +
      PSUM_W'(raw_sum_q[frame_session_q][frame_last_q]);

  // Entry decisions
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      for (int e = 0; e < DEPTH; e++) begin
        logic is_queued;
        is_queued = slot_q[s][e] == SLOT_QUEUED;
        in_frame[s][e] = locked[s] && ring_distance(index_t'(e), head_q[s]) < frame_entries_q;
        verdict_match[s][e] = verdict_i.valid && slot_q[s][e] != SLOT_EMPTY &&
            verdict_q[s][e] == VERDICT_WAIT && vseq_q[s][e] == verdict_i.vseq;
        remove[s][e] = is_queued && ((flush_go[s] && doomed_q[s][e]) ||
            (verdict_q[s][e] == VERDICT_REJECT && !in_frame[s][e]));
        // A message with a reject verdict is left to its own removal, which has no answer
        mark[s][e] = is_queued && !doomed_q[s][e] && verdict_q[s][e] != VERDICT_REJECT &&
            !(verdict_match[s][e] && !verdict_i.pass) &&
            (loss_i[s] || (orders_off_i[s] && is_order(kind_q[s][e])));
        owed[s][e] = owed_q[s][e];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      for (int e = 0; e < DEPTH; e++) begin
        entry_free[s][e] = (commit_here[s] && in_frame[s][e]) ||
            (head_skip[s] && head_q[s] == index_t'(e));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SESSIONS; s++) begin
        for (int e = 0; e < DEPTH; e++) begin
          slot_q[s][e] <= SLOT_EMPTY;
          verdict_q[s][e] <= VERDICT_WAIT;
          walked_q[s][e] <= 1'b0;
          no_spec_q[s][e] <= 1'b0;
          doomed_q[s][e] <= 1'b0;
          owed_q[s][e] <= 1'b0;
        end
      end
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        for (int e = 0; e < DEPTH; e++) begin
          if (entry_free[s][e]) begin
            slot_q[s][e] <= SLOT_EMPTY;
            walked_q[s][e] <= 1'b0;
            no_spec_q[s][e] <= 1'b0;
            doomed_q[s][e] <= 1'b0;
            owed_q[s][e] <= 1'b0;
          end else if (entry_write[s] && tail_q[s] == index_t'(e)) begin
            slot_q[s][e] <= SLOT_QUEUED;
            verdict_q[s][e] <= new_verdict[s];
            walked_q[s][e] <= 1'b0;
            no_spec_q[s][e] <= 1'b0;
            doomed_q[s][e] <= new_doomed[s];
            owed_q[s][e] <= 1'b0;
          end else begin
            if (verdict_match[s][e]) begin
              verdict_q[s][e] <= verdict_i.pass ? VERDICT_PASS : VERDICT_REJECT;
            end
            if (remove[s][e]) begin
              slot_q[s][e]   <= SLOT_REMOVED;
              owed_q[s][e]   <= is_order(kind_q[s][e]);
              doomed_q[s][e] <= 1'b0;
            end else if (mark[s][e]) begin
              doomed_q[s][e] <= 1'b1;
            end
            if (pick[s][e]) begin
              owed_q[s][e] <= 1'b0;
            end
            if (flush_go[s]) begin
              walked_q[s][e] <= 1'b0;
            end else if (walk_step[s] && firm_q[s] == index_t'(e)) begin
              walked_q[s][e] <= 1'b1;
            end
            if (abort_here[s] && frame_spec_q && frame_last_q == index_t'(e)) begin
              no_spec_q[s][e] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SESSIONS; s++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (entry_write[s] && tail_q[s] == index_t'(e)) begin
          kind_q[s][e] <= new_kind[s];
          side_q[s][e] <= new_side[s];
          vseq_q[s][e] <= new_vseq[s];
          token_q[s][e] <= new_token[s];
          last_word_q[s][e] <= new_last_word[s];
          answer_q[s][e] <= new_answer[s];
        end else if (remove[s][e] && !doomed_q[s][e]) begin
          answer_q[s][e] <= ANSWER_NONE;
        end else if (mark[s][e]) begin
          answer_q[s][e] <= loss_i[s] ? ANSWER_LOST : ANSWER_DOWN;
        end
      end
      if (walk_step[s]) begin
        end_bytes_q[s][firm_q[s]] <= run_bytes_q[s] + walk_bytes[s];
      end
      if (sum_step_q[s]) begin
        end_sum_q[s][sum_index_q[s]] <= sum_next[s];
      end
    end
  end

  // Session pointers and prefixes
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SESSIONS; s++) begin
        head_q[s] <= '0;
        tail_q[s] <= '0;
        firm_q[s] <= '0;
        used_q[s] <= '0;
        walked_count_q[s] <= '0;
        base_bytes_q[s] <= '0;
        run_bytes_q[s] <= '0;
        base_sum_q[s] <= '0;
        run_sum_q[s] <= '0;
        sum_index_q[s] <= '0;
      end
      sum_step_q <= '0;
      sum_add_q  <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (entry_write[s]) begin
          tail_q[s] <= ring_add(tail_q[s], FREE_W'(1));
        end
        if (commit_here[s]) begin
          head_q[s] <= ring_add(head_q[s], frame_entries_q);
        end else if (head_skip[s]) begin
          head_q[s] <= ring_add(head_q[s], FREE_W'(1));
        end
        used_q[s] <= used_q[s] + FREE_W'(entry_write[s]) - commit_entries[s] -
            FREE_W'(head_skip[s]);

        if (flush_go[s]) begin
          // Walk again from the head, since removed entries leave gaps in the prefixes
          firm_q[s] <= head_q[s];
          walked_count_q[s] <= '0;
          run_bytes_q[s] <= base_bytes_q[s];
          run_sum_q[s] <= base_sum_q[s];
          sum_step_q[s] <= 1'b0;
          sum_add_q[s] <= 1'b0;
        end else if (commit_here[s] && !last_walked) begin
          firm_q[s] <= ring_add(head_q[s], frame_entries_q);
          walked_count_q[s] <= '0;
          base_bytes_q[s] <= spec_base_bytes;
          run_bytes_q[s] <= spec_base_bytes;
          base_sum_q[s] <= spec_base_sum;
          run_sum_q[s] <= spec_base_sum;
          sum_step_q[s] <= 1'b0;
          sum_add_q[s] <= 1'b0;
        end else begin
          if (walk_step[s]) begin
            firm_q[s] <= ring_add(firm_q[s], FREE_W'(1));
            run_bytes_q[s] <= run_bytes_q[s] + walk_bytes[s];
          end
          walked_count_q[s] <= walked_count_q[s] + FREE_W'(walk_step[s]) - commit_entries[s] -
              FREE_W'(head_skip[s]);
          sum_step_q[s] <= walk_step[s];
          sum_add_q[s] <= walk_step[s] && walk_firm[s];
          sum_index_q[s] <= firm_q[s];
          if (sum_step_q[s]) begin
            run_sum_q[s] <= sum_next[s];
          end
          if (commit_here[s]) begin
            base_bytes_q[s] <= end_bytes_q[s][frame_last_q];
            base_sum_q[s]   <= end_sum_q[s][frame_last_q];
          end
        end
      end
    end
  end

  // Frame on the wire, opened by an answer with bytes, one at a time
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_active_q <= 1'b0;
      frame_opened_q <= 1'b0;
      frame_session_q <= '0;
      frame_entries_q <= '0;
      frame_spec_q <= 1'b0;
      frame_last_q <= '0;
    end else begin
      frame_opened_q <= lock;
      if (lock) begin
        frame_active_q <= 1'b1;
        frame_session_q <= tx_query_i.session;
        frame_entries_q <= lock_entries;
        frame_spec_q <= tx_query_i.speculative;
        frame_last_q <= lock_last;
      end else if (end_frame) begin
        frame_active_q <= 1'b0;
      end
    end
  end

  // Verdict of the frame's last message, with a verdict that arrives in this cycle
  always_comb begin
    tx_frame_verdict_o = verdict_q[frame_session_q][frame_last_q];
    if (verdict_i.valid && tx_frame_verdict_o == VERDICT_WAIT &&
        vseq_q[frame_session_q][frame_last_q] == verdict_i.vseq) begin
      tx_frame_verdict_o = verdict_i.pass ? VERDICT_PASS : VERDICT_REJECT;
    end
  end

  // A speculative message stays unknown past the query unless its verdict arrives with it. Every
  // query writes the flag, which matters only once its answer opens a frame.
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      walk_vseq[s] = vseq_q[s][firm_q[s]];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_unknown_q <= 1'b0;
    end else if (tx_query_i.valid) begin
      frame_unknown_q <= tx_query_i.speculative &&
          !(verdict_i.valid && walk_vseq[tx_query_i.session] == verdict_i.vseq);
    end
  end

  assign tx_frame_unknown_o = frame_unknown_q;

  // Removal events: the first owed entry, lowest session first
  assign removal_free = !removal_valid_q || removal_ready_i;

  always_comb begin
    pick_any = 1'b0;
    pick_session = '0;
    pick_index = '0;
    for (int s = SESSIONS - 1; s >= 0; s--) begin
      if (owed[s] != '0) begin
        pick_any = 1'b1;
        pick_session = SESSION_W'(s);
      end
    end
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (owed[pick_session][e]) begin
        pick_index = index_t'(e);
      end
    end
    pick = '0;
    pick[pick_session][pick_index] = pick_any && removal_free;
  end

  always_comb begin
    verdict_state_e verdict;
    verdict = verdict_q[pick_session][pick_index];
    if (verdict_i.valid && verdict == VERDICT_WAIT &&
        vseq_q[pick_session][pick_index] == verdict_i.vseq) begin
      verdict = verdict_i.pass ? VERDICT_PASS : VERDICT_REJECT;
    end
    picked = '{
        session: pick_session,
        answer:
        answer_q[pick_session][pick_index]
        ==
        ANSWER_LOST
        ?
        REASON_SESSION_LOST
        :
        answer_q[pick_session][pick_index]
        ==
        ANSWER_DOWN
        ?
        REASON_SESSION_DOWN
        :
        REASON_NONE,
        message: '{
            slot: token_q[pick_session][pick_index].slot,
            kind: kind_q[pick_session][pick_index],
            token: token_q[pick_session][pick_index],
            verdict: verdict,
            vseq: vseq_q[pick_session][pick_index]
        }
    };
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      removal_valid_q <= 1'b0;
    end else if (removal_free) begin
      removal_valid_q <= pick_any;
    end
  end

  // Hold the event still until taken. A verdict that arrives meanwhile is the orders unit's own.
  always_ff @(posedge clk) begin
    if (removal_free) begin
      removal_q <= picked;
    end
  end

  assign removal_o = removal_q;
  assign removal_valid_o = removal_valid_q;

  // Find an unsent CANCEL: queued, or removed with its event not yet taken
  always_comb begin
    cancel_queued_o = removal_valid_q && removal_q.session == cancel_session_i &&
        removal_q.message.kind == KIND_CANCEL && removal_q.message.token == cancel_token_i;
    for (int s = 0; s < SESSIONS; s++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (cancel_session_i == SESSION_W'(s) && kind_q[s][e] == KIND_CANCEL &&
            token_q[s][e] == cancel_token_i &&
            (slot_q[s][e] == SLOT_QUEUED || (slot_q[s][e] == SLOT_REMOVED && owed_q[s][e]))) begin
          cancel_queued_o = 1'b1;
        end
      end
    end
  end

  // Flush done once every marked message has gone and its event has been taken
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      removal_held[s] = removal_valid_q && removal_q.session == SESSION_W'(s);
      flush_done_o[s] = flush_active_q[s] && !orders_off_i[s] && !loss_i[s] &&
          !doom_pending[s] && owed[s] == '0 && !removal_held[s] &&
          (!flush_loss_q[s] || used_q[s] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_active_q <= '0;
      flush_loss_q   <= '0;
    end else begin
      flush_active_q <= (flush_active_q & ~flush_done_o) | orders_off_i | loss_i;
      flush_loss_q   <= (flush_loss_q & ~flush_done_o) | loss_i;
    end
  end

  // Software message committed or dropped
  always_comb begin
    sw_committed = 1'b0;
    sw_dropped   = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (slot_q[s][e] == SLOT_QUEUED && kind_q[s][e] == KIND_SOFTWARE) begin
          sw_committed |= commit_here[s] && in_frame[s][e];
          sw_dropped |= remove[s][e];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_done_q <= 1'b0;
      sw_dropped_q <= 1'b0;
    end else begin
      sw_done_q <= sw_committed || sw_dropped;
      sw_dropped_q <= sw_dropped;
    end
  end

  assign sw_send_done_o = sw_done_q;
  assign sw_send_dropped_o = sw_dropped_q;

  // Batch query
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      head_flat[s] = head_q[s];
      firm_flat[s] = firm_q[s];
      walked_count_flat[s] = walked_count_q[s];
      spec_bytes_flat[s] = tx_status_o[s].speculative_bytes;
      base_bytes_flat[s] = base_bytes_q[s];
      base_sum_flat[s] = base_sum_q[s];
      for (int e = 0; e < DEPTH; e++) begin
        walked_flat[s][e] = walked_q[s][e];
        end_bytes_flat[s][e] = end_bytes_q[s][e];
        end_sum_flat[s][e] = end_sum_q[s][e];
        raw_sum_flat[s][e] = raw_sum_q[s][e];
      end
    end
  end

  tmq_oe_sendq_query #(
      .SESSIONS(SESSIONS),
      .DEPTH   (DEPTH),
      .PREFIX_W(PREFIX_W),
      .RAW_W   (RAW_W),
      .PSUM_W  (PSUM_W)
  ) u_query (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .query_i       (tx_query_i),
      .head_i        (head_flat),
      .firm_i        (firm_flat),
      .walked_count_i(walked_count_flat),
      .spec_ok_i     (spec_ok),
      .spec_bytes_i  (spec_bytes_flat),
      .base_bytes_i  (base_bytes_flat),
      .base_sum_i    (base_sum_flat),
      .walked_i      (walked_flat),
      .end_bytes_i   (end_bytes_flat),
      .end_sum_i     (end_sum_flat),
      .raw_sum_i     (raw_sum_flat),
      .lock_o        (lock),
      .lock_entries_o(lock_entries),
      .lock_last_o   (lock_last),
      .answer_o      (tx_answer_o),
      .sum_o         (tx_sum_o)
  );

  // Word stream: the queued messages of the open frame, in queue order, from the cycle after
  // the frame opened
  assign start_head   = head_q[frame_session_q];
  assign stream_start = frame_opened_q && !end_frame;

  always_comb begin
    for (int offset = 0; offset < DEPTH; offset++) begin
      index_t index;
      index = ring_add(start_head, FREE_W'(offset));
      start_mask[offset] = FREE_W'(offset) < frame_entries_q &&
          slot_q[frame_session_q][index] == SLOT_QUEUED;
    end
  end

  tmq_oe_sendq_stream #(
      .SESSIONS(SESSIONS),
      .DEPTH   (DEPTH)
  ) u_stream (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .start_i          (stream_start),
      .start_session_i  (frame_session_q),
      .start_head_i     (start_head),
      .start_mask_i     (start_mask),
      .end_i            (end_frame),
      .entry_session_o  (stream_session),
      .entry_index_o    (stream_index),
      .entry_kind_i     (kind_q[stream_session][stream_index]),
      .entry_side_i     (side_q[stream_session][stream_index]),
      .entry_token_i    (token_q[stream_session][stream_index]),
      .entry_last_word_i(last_word_q[stream_session][stream_index]),
      .ram_read_o       (ram_read),
      .ram_address_o    (ram_read_address),
      .ram_data_i       (ram_read_data),
      .sw_message_i     (sw_message_i),
      .word_valid_o     (tx_word_valid_o),
      .word_ready_i     (tx_word_ready_i),
      .word_o           (tx_word_o),
      .word_last_o      (tx_word_last_o)
  );

  // Sums of the walked messages, to check the prefixes against
  logic [SESSIONS-1:0][PREFIX_W-1:0] walked_bytes;
  logic [SESSIONS-1:0][  PSUM_W-1:0] walked_sum;
  logic [SESSIONS-1:0][  PSUM_W-1:0] settled_sum;

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      walked_bytes[s] = '0;
      walked_sum[s]   = '0;
      for (int e = 0; e < DEPTH; e++) begin
        if (walked_q[s][e] && slot_q[s][e] == SLOT_QUEUED) begin
          walked_bytes[s] += message_bytes(last_word_q[s][e]);
          if (!(sum_step_q[s] && sum_index_q[s] == index_t'(e))) begin
            walked_sum[s] += PSUM_W'(raw_sum_q[s][e]);
          end
        end
      end
      settled_sum[s] = run_sum_q[s] - base_sum_q[s];
    end
  end

  for (genvar s = 0; s < SESSIONS; s++) begin : g_checks

    // Queue bounds
    assert property (@(posedge clk) disable iff (!rst_ni)
      used_q[s] <= FULL && walked_count_q[s] <= used_q[s])
    else $error("tmq_oe_sendq: session %0d queue count out of bounds", s);

    assert property (@(posedge clk) disable iff (!rst_ni) used_q[s] == ring_distance(
        tail_q[s], head_q[s]
    ) || (used_q[s] == FULL && tail_q[s] == head_q[s]))
    else $error("tmq_oe_sendq: session %0d count out of step with its pointers", s);

    assert property (@(posedge clk) disable iff (!rst_ni) walked_count_q[s] == ring_distance(
        firm_q[s], head_q[s]
    ) || (walked_count_q[s] == FULL && firm_q[s] == head_q[s]))
    else $error("tmq_oe_sendq: session %0d walk out of step with its pointers", s);

    // Pushes only into free entries, and orders only into entries they may reserve
    assert property (@(posedge clk) disable iff (!rst_ni)
      entry_write[s] |-> used_q[s] < FULL && slot_q[s][tail_q[s]] == SLOT_EMPTY)
    else $error("tmq_oe_sendq: session %0d push into an entry in use", s);

    assert property (@(posedge clk) disable iff (!rst_ni) order_write[s] |-> free_o[s] != '0)
    else $error("tmq_oe_sendq: session %0d order pushed with no free entry", s);

    assert property (@(posedge clk) disable iff (!rst_ni) order_write[s] |-> is_order(
        push_msg_i.kind
    ) && push_msg_i.verdict != VERDICT_REJECT)
    else
      $error("tmq_oe_sendq: session %0d push of a kind or verdict the orders unit never sends", s);

    // Prefix consistency: the firm lengths and sums add up to the prefix differences
    assert property (@(posedge clk) disable iff (!rst_ni)
      run_bytes_q[s] - base_bytes_q[s] == walked_bytes[s])
    else $error("tmq_oe_sendq: session %0d byte prefix differs from its firm messages", s);

    assert property (@(posedge clk) disable iff (!rst_ni) settled_sum[s] == walked_sum[s])
    else $error("tmq_oe_sendq: session %0d sum prefix differs from its firm messages", s);

    // A commit moves exactly the entries the walk has passed, or one speculative message
    assert property (@(posedge clk) disable iff (!rst_ni)
      commit_here[s] && last_walked |-> frame_entries_q <= walked_count_q[s] &&
          !(sum_step_q[s] && sum_index_q[s] == frame_last_q))
    else $error("tmq_oe_sendq: session %0d commit past the walk", s);

    assert property (@(posedge clk) disable iff (!rst_ni)
      commit_here[s] && !last_walked |-> frame_spec_q && frame_entries_q == walked_count_q[s] + 1'b1)
    else $error("tmq_oe_sendq: session %0d commit of an unwalked firm frame", s);

    for (genvar e = 0; e < DEPTH; e++) begin : g_entry

      // No entry is removed twice or freed with its event owed
      assert property (@(posedge clk) disable iff (!rst_ni)
        pick[s][e] |-> slot_q[s][e] == SLOT_REMOVED && owed_q[s][e])
      else $error("tmq_oe_sendq: session %0d entry %0d removal event without a removal", s, e);

      assert property (@(posedge clk) disable iff (!rst_ni)
        remove[s][e] |=> !(remove[s][e] && $past(
          remove[s][e]
      )))
      else $error("tmq_oe_sendq: session %0d entry %0d removed twice", s, e);

      assert property (@(posedge clk) disable iff (!rst_ni) entry_free[s][e] |-> !owed_q[s][e])
      else $error("tmq_oe_sendq: session %0d entry %0d freed with its event owed", s, e);

      assert property (@(posedge clk) disable iff (!rst_ni)
        entry_free[s][e] |-> slot_q[s][e] != SLOT_EMPTY)
      else $error("tmq_oe_sendq: session %0d entry %0d freed twice", s, e);

    end

  end

  // One frame at a time, opened only on what the queue holds
  assert property (@(posedge clk) disable iff (!rst_ni)
    tx_query_i.valid |-> !frame_active_q && 32'(tx_query_i.session) < SESSIONS)
  else $error("tmq_oe_sendq: query while a frame is open");

  assert property (@(posedge clk) disable iff (!rst_ni)
    lock |-> lock_entries != '0 && lock_entries <= used_q[tx_query_i.session])
  else $error("tmq_oe_sendq: frame opened past the queue");

  assert property (@(posedge clk) disable iff (!rst_ni)
    (tx_commit_i || tx_abort_i) |-> frame_active_q && !(tx_commit_i && tx_abort_i))
  else $error("tmq_oe_sendq: commit or abort with no frame open");

  assert property (@(posedge clk) disable iff (!rst_ni)
    tx_commit_i && frame_spec_q |-> tx_frame_verdict_o == VERDICT_PASS)
  else $error("tmq_oe_sendq: speculative frame committed without a pass");

  // Pushes and removal events
  assert property (@(posedge clk) disable iff (!rst_ni)
    push_valid_i |-> 32'(push_session_i) < SESSIONS)
  else $error("tmq_oe_sendq: push for a session out of range");

  assert property (@(posedge clk) disable iff (!rst_ni)
    sw_send_valid_i |-> sw_send_length_i >= MSG_LEN_W'(8) && sw_send_length_i[2:0] == '0 &&
        32'(sw_send_length_i) <= MSG_MAX_BYTES && 32'(sw_send_session_i) < SESSIONS)
  else $error("tmq_oe_sendq: software message of a length or session out of range");

  assert property (@(posedge clk) disable iff (!rst_ni)
    removal_valid_o && !removal_ready_i |=> removal_valid_o && $stable(
      removal_o
  ))
  else $error("tmq_oe_sendq: removal event changed while held");

  assert property (@(posedge clk) disable iff (!rst_ni) removal_valid_o |-> is_order(
      removal_o.message.kind
  ))
  else $error("tmq_oe_sendq: removal event for a message that is not an order");

endmodule
