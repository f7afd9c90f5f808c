// Order-entry message decoder

module tmq_oe_decode
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned SESSIONS = CFG.sessions,
    localparam int unsigned RING_W = $clog2(CFG.rx_ring_bytes / 8)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic          [SESSIONS-1:0]            start_i,
    input  logic          [SESSIONS-1:0][SEQ_W-1:0] committed_i,
    output logic          [SESSIONS-1:0][SEQ_W-1:0] consumed_o,
    output logic          [SESSIONS-1:0]            heartbeat_o,
    output logic          [SESSIONS-1:0]            protocol_error_o,
    output decode_error_t                           error_o,
    output logic          [SESSIONS-1:0]            idle_o,
    output logic                                    sw_written_o,

    output logic                                 ring_read_o,
    output logic [    SESSION_W-1:0]             ring_session_o,
    output logic [       RING_W-1:0]             ring_address_o,
    input  logic [RX_READ_WORDS-1:0][WORD_W-1:0] ring_data_i,

    output logic    answer_valid_o,
    input  logic    answer_ready_i,
    output answer_t answer_o,

    output logic                 sw_valid_o,
    output logic [SESSION_W-1:0] sw_session_o,
    output logic [MSG_LEN_W-1:0] sw_length_o,
    output logic [         31:0] sw_data_o,
    input  logic                 sw_pop_i
);

  localparam int unsigned RING_WORDS = CFG.rx_ring_bytes / 8;
  // One bit above the ring, so a full ring and an empty one differ
  localparam int unsigned INDEX_W = RING_W + 1;
  localparam int unsigned WORDS_W = SEQ_W - 3;
  localparam int unsigned LENGTH_W = $clog2(MSG_MAX_WORDS + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(CFG.software_depth + 1);
  // Picks in a row for one session. A header's length reaches the pick stage three cycles after
  // the header is picked, so four picks keep a long message's body from waiting.
  localparam int unsigned BURST = 4;
  localparam int unsigned BURST_W = $clog2(BURST);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [LENGTH_W-1:0] length_t;
  typedef logic [SESSION_W-1:0] session_t;

  // Per-session state
  index_t                           read_q           [SESSIONS];
  index_t                           process_q        [SESSIONS];
  logic          [     WORDS_W-1:0] consumed_q       [SESSIONS];
  length_t                          need_q           [SESSIONS];
  logic          [    SESSIONS-1:0] wait_answer_q;
  logic          [    SESSIONS-1:0] wait_fifo_q;
  logic          [    SESSIONS-1:0] stopped_q;

  // Pick stage
  index_t                           available        [SESSIONS];
  logic          [    SESSIONS-1:0] wants;
  logic          [MAX_SESSIONS-1:0] wanted;
  index_t                           lock_remaining;
  logic                             lock_continue;
  logic                             pick_valid;
  logic                             pick_new;
  session_t                         pick;
  session_t                         rr_q;
  session_t                         burst_session_q;
  logic          [     BURST_W-1:0] burst_left_q;

  // Read and decode stages
  length_t                          span             [SESSIONS];
  logic          [    SESSIONS-1:0] finished_pick;
  logic                             read_valid_q;
  session_t                         read_session_q;
  index_t                           read_index_q;
  length_t                          read_span_q;
  logic                             decode_valid_q;
  session_t                         decode_session_q;
  index_t                           decode_index_q;
  length_t                          decode_span_q;

  // Message in progress
  logic                             lock_valid_q;
  session_t                         lock_session_q;
  index_t                           lock_end_q;
  length_t                          lock_left_q;
  length_t                          lock_words_q;

  // Header decode
  logic          [      WORD_W-1:0] word;
  session_t                         session;
  logic                             live;
  logic                             in_lock;
  logic                             foreign;
  logic          [             7:0] msg_type;
  logic          [            12:0] length_words;
  length_t                          words;
  length_t                          expected_words;
  logic                             bad_length;
  logic                             is_answer;
  logic                             is_heartbeat;
  index_t                           committed_span;
  logic                             whole;
  logic                             read_whole;
  logic                             answer_free;
  logic          [FIFO_COUNT_W-1:0] fifo_free;

  // Decisions
  logic                             accept;
  logic                             reject;
  logic                             error;
  logic                             finish;
  length_t                          finish_words;
  length_t                          accept_words;
  logic                             lock_start;
  logic                             set_need;
  logic                             set_wait_answer;
  logic                             set_wait_fifo;
  logic                             fifo_write;
  logic                             fifo_last;
  logic                             fifo_drop;
  logic                             answer_load;
  logic                             heartbeat;

  // Answer fields and outputs
  logic          [      WORD_W-1:0] second_word;
  // The zero bytes of an execution's last word are not checked
  // verilator lint_off UNUSEDSIGNAL
  logic          [      WORD_W-1:0] third_word;
  // verilator lint_on UNUSEDSIGNAL
  answer_t                          answer_next;
  logic                             answer_valid_q;
  answer_t                          answer_q;
  logic          [    SESSIONS-1:0] heartbeat_q;
  logic          [    SESSIONS-1:0] protocol_error_q;
  decode_error_t                    error_q;

  // Check the sizes the ring addressing relies on
  if (SESSIONS < 1 || SESSIONS > MAX_SESSIONS) begin : g_sessions_check
    $error("tmq_oe_decode: sessions must be within 1 to 4");
  end
  if (RING_WORDS < 2 * MSG_MAX_WORDS || (1 << RING_W) != RING_WORDS ||
      RING_WORDS * 8 != CFG.rx_ring_bytes)
  begin : g_ring_check
    $error("tmq_oe_decode: rx_ring_bytes must be a power of two of at least 128");
  end
  if (RX_READ_WORDS * 8 < LEN_EXECUTED || RX_READ_WORDS * 8 < LEN_REPLACED) begin : g_read_check
    $error("tmq_oe_decode: a ring read must hold the longest answer");
  end

  // Find sessions with a word to read
  for (genvar s = 0; s < SESSIONS; s++) begin : g_wants
    assign available[s] = committed_i[s][3+:INDEX_W] - read_q[s];
    assign span[s] = available[s] >= INDEX_W'(RX_READ_WORDS) ? length_t'(RX_READ_WORDS) :
        length_t'(available[s]);
    assign wants[s] = !stopped_q[s] && !start_i[s] && available[s] != '0 &&
        available[s] >= INDEX_W'(need_q[s]) && !(wait_answer_q[s] && answer_valid_q) &&
        !(wait_fifo_q[s] && fifo_free < FIFO_COUNT_W'(need_q[s]));
  end

  // Report a session idle once no whole message of it is left to decode. A software message
  // waiting for room in the FIFO does not count, so that a session's end never waits on
  // software reads.
  for (genvar s = 0; s < SESSIONS; s++) begin : g_idle
    assign idle_o[s] = (stopped_q[s] || wait_fifo_q[s] || available[s] == '0 ||
        available[s] < INDEX_W'(need_q[s])) &&
        !(read_valid_q && read_session_q == session_t'(s)) &&
        !(decode_valid_q && decode_session_q == session_t'(s)) &&
        !(answer_valid_q && answer_q.session == session_t'(s));
  end

  // Widen to every session number, so a pick never reads past the vector
  assign wanted = MAX_SESSIONS'(wants);

  // Stay on a message whose body is committed until its last word is read
  assign lock_remaining = lock_end_q - read_q[lock_session_q];
  assign lock_continue = lock_valid_q && lock_remaining != '0 &&
      lock_remaining <= INDEX_W'(MSG_MAX_WORDS);

  // Pick the locked session, then the burst, then round robin
  always_comb begin
    int candidate;
    candidate  = 0;
    pick_valid = 1'b0;
    pick_new   = 1'b0;
    pick       = '0;
    if (lock_continue) begin
      pick_valid = wanted[lock_session_q];
      pick       = lock_session_q;
    end else if (burst_left_q != '0 && wanted[burst_session_q]) begin
      pick_valid = 1'b1;
      pick       = burst_session_q;
    end else begin
      for (int offset = SESSIONS - 1; offset >= 0; offset--) begin
        candidate = int'(rr_q) + offset;
        if (candidate >= int'(SESSIONS)) begin
          candidate -= SESSIONS;
        end
        if (wanted[session_t'(candidate)]) begin
          pick_valid = 1'b1;
          pick_new   = 1'b1;
          pick       = session_t'(candidate);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q            <= '0;
      burst_session_q <= '0;
      burst_left_q    <= '0;
    end else begin
      if (lock_start) begin
        burst_left_q <= '0;
      end else if (pick_new) begin
        burst_session_q <= pick;
        burst_left_q    <= BURST_W'(BURST - 1);
      end else if (pick_valid && !lock_continue) begin
        burst_left_q <= burst_left_q - 1'b1;
      end
      if (pick_new) begin
        rr_q <= 32'(pick) == SESSIONS - 1 ? '0 : pick + 1'b1;
      end
    end
  end

  // Read the picked word and the words after it. How many of them are committed is taken in the
  // pick cycle, because a word written in the read cycle would still read old.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_session_q <= '0;
      read_index_q <= '0;
      read_span_q <= '0;
      decode_valid_q <= 1'b0;
      decode_session_q <= '0;
      decode_index_q <= '0;
      decode_span_q <= '0;
    end else begin
      read_valid_q     <= pick_valid && finished_pick == '0;
      read_session_q   <= pick;
      read_index_q     <= read_q[pick];
      read_span_q      <= span[pick];
      decode_valid_q   <= read_valid_q && !start_i[read_session_q];
      decode_session_q <= read_session_q;
      decode_index_q   <= read_index_q;
      decode_span_q    <= read_span_q;
    end
  end

  assign ring_read_o = read_valid_q;
  assign ring_session_o = read_session_q;
  assign ring_address_o = read_index_q[RING_W-1:0];

  // Take only the word the session expects next
  assign word = ring_data_i[0];
  assign session = decode_session_q;
  assign live     = decode_valid_q && !stopped_q[session] && !start_i[session] &&
      decode_index_q == process_q[session];
  assign in_lock = lock_valid_q && lock_session_q == session;
  assign foreign = lock_valid_q && lock_session_q != session;

  // Decode the header fields
  assign msg_type = word[23:16];
  assign length_words = word[15:3];
  assign words = length_t'(length_words);
  assign bad_length = word[2:0] != '0 || length_words == '0 || length_words > 13'(MSG_MAX_WORDS);
  assign is_answer = msg_type >= MSG_ACCEPTED && msg_type <= MSG_EXECUTED;
  assign is_heartbeat = msg_type == MSG_HEARTBEAT;

  always_comb begin
    unique case (msg_type)
      MSG_HEARTBEAT: expected_words = length_t'(LEN_HEARTBEAT / 8);
      MSG_ACCEPTED:  expected_words = length_t'(LEN_ACCEPTED / 8);
      MSG_REPLACED:  expected_words = length_t'(LEN_REPLACED / 8);
      MSG_CANCELED:  expected_words = length_t'(LEN_CANCELED / 8);
      MSG_REJECTED:  expected_words = length_t'(LEN_REJECTED / 8);
      MSG_EXECUTED:  expected_words = length_t'(LEN_EXECUTED / 8);
      default:       expected_words = '0;
    endcase
  end

  // Check the room for the whole message. An answer is taken in one cycle, so all its words
  // must be in the read.
  assign committed_span = committed_i[session][3+:INDEX_W] - process_q[session];
  assign whole          = committed_span >= INDEX_W'(words);
  assign read_whole     = decode_span_q >= words;
  assign answer_free    = !answer_valid_q || answer_ready_i;

  // Decide the word: accept it, replay it later, or stop the session. While another session's
  // message is in progress, only messages that leave whole in this cycle are taken.
  always_comb begin
    accept          = 1'b0;
    reject          = 1'b0;
    error           = 1'b0;
    finish          = 1'b0;
    finish_words    = lock_words_q;
    accept_words    = length_t'(1);
    lock_start      = 1'b0;
    set_need        = 1'b0;
    set_wait_answer = 1'b0;
    set_wait_fifo   = 1'b0;
    fifo_write      = 1'b0;
    fifo_last       = 1'b0;
    answer_load     = 1'b0;
    heartbeat       = 1'b0;
    if (live) begin
      if (in_lock) begin
        accept     = 1'b1;
        fifo_write = 1'b1;
        fifo_last  = lock_left_q == length_t'(1);
        finish     = fifo_last;
      end else if (bad_length || (expected_words != '0 && words != expected_words)) begin
        error = 1'b1;
      end else if (is_answer) begin
        if (!read_whole) begin
          reject   = 1'b1;
          set_need = 1'b1;
        end else if (answer_free) begin
          accept       = 1'b1;
          accept_words = words;
          answer_load  = 1'b1;
          finish       = 1'b1;
          finish_words = words;
        end else begin
          reject          = 1'b1;
          set_wait_answer = 1'b1;
        end
      end else if (foreign && (words != length_t'(1) || !is_heartbeat)) begin
        reject = 1'b1;
      end else if (words == length_t'(1)) begin
        finish_words = length_t'(1);
        if (is_heartbeat) begin
          accept    = 1'b1;
          heartbeat = 1'b1;
          finish    = 1'b1;
        end else if (fifo_free != '0) begin
          accept     = 1'b1;
          fifo_write = 1'b1;
          fifo_last  = 1'b1;
          finish     = 1'b1;
        end else begin
          reject        = 1'b1;
          set_need      = 1'b1;
          set_wait_fifo = 1'b1;
        end
      end else if (!whole) begin
        reject   = 1'b1;
        set_need = 1'b1;
      end else if (fifo_free >= FIFO_COUNT_W'(words)) begin
        accept     = 1'b1;
        lock_start = 1'b1;
        fifo_write = 1'b1;
      end else begin
        reject        = 1'b1;
        set_need      = 1'b1;
        set_wait_fifo = 1'b1;
      end
    end
  end

  // Drop a software message cut short by a new connection
  assign fifo_drop = lock_valid_q && start_i[lock_session_q];

  // Update each session
  for (genvar s = 0; s < SESSIONS; s++) begin : g_session

    logic   here;
    logic   picked;
    index_t read_ahead;
    logic   skip;

    assign here = session == session_t'(s);
    assign picked = pick_valid && pick == session_t'(s);

    // Move the read pointer past an answer taken whole before the pick stage got there, and
    // drop a pick of one of its words, so that no word is read once it is consumed
    assign read_ahead = read_q[s] + index_t'(picked) - process_q[s];
    assign skip = here && answer_load && read_ahead < INDEX_W'(words);
    assign finished_pick[s] = here && answer_load && picked &&
        index_t'(read_q[s] - process_q[s]) < INDEX_W'(words);

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q[s]        <= '0;
        process_q[s]     <= '0;
        consumed_q[s]    <= '0;
        need_q[s]        <= '0;
        wait_answer_q[s] <= 1'b0;
        wait_fifo_q[s]   <= 1'b0;
        stopped_q[s]     <= 1'b0;
      end else if (start_i[s]) begin
        read_q[s]        <= '0;
        process_q[s]     <= '0;
        consumed_q[s]    <= '0;
        need_q[s]        <= '0;
        wait_answer_q[s] <= 1'b0;
        wait_fifo_q[s]   <= 1'b0;
        stopped_q[s]     <= 1'b0;
      end else begin
        if (here && (reject || error)) begin
          read_q[s] <= process_q[s];
        end else if (skip) begin
          read_q[s] <= process_q[s] + INDEX_W'(words);
        end else if (picked) begin
          read_q[s] <= read_q[s] + 1'b1;
        end
        if (here && accept) begin
          process_q[s]     <= process_q[s] + INDEX_W'(accept_words);
          need_q[s]        <= '0;
          wait_answer_q[s] <= 1'b0;
          wait_fifo_q[s]   <= 1'b0;
        end
        if (here && finish) begin
          consumed_q[s] <= consumed_q[s] + WORDS_W'(finish_words);
        end
        if (here && reject) begin
          need_q[s]        <= set_need ? words : '0;
          wait_answer_q[s] <= set_wait_answer;
          wait_fifo_q[s]   <= set_wait_fifo;
        end
        if (here && error) begin
          stopped_q[s] <= 1'b1;
        end
      end
    end

    assign consumed_o[s] = {consumed_q[s], 3'b000};

  end

  // Follow the message in progress
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_valid_q   <= 1'b0;
      lock_session_q <= '0;
      lock_end_q     <= '0;
      lock_left_q    <= '0;
      lock_words_q   <= '0;
    end else if (lock_valid_q && start_i[lock_session_q]) begin
      lock_valid_q <= 1'b0;
    end else if (lock_start) begin
      lock_valid_q   <= 1'b1;
      lock_session_q <= session;
      lock_end_q     <= process_q[session] + INDEX_W'(words);
      lock_left_q    <= words - 1'b1;
      lock_words_q   <= words;
    end else if (in_lock && accept) begin
      lock_left_q <= lock_left_q - 1'b1;
      if (finish) begin
        lock_valid_q <= 1'b0;
      end
    end
  end

  // Assemble the answer from the words of its read
  assign second_word = ring_data_i[1];
  assign third_word  = ring_data_i[2];

  always_comb begin
    answer_next          = '0;
    answer_next.session  = session;
    answer_next.msg_type = msg_type;
    answer_next.token    = word[63:32];
    if (msg_type == MSG_REJECTED) begin
      answer_next.reason = word[31:24];
    end
    if (msg_type == MSG_REPLACED) begin
      answer_next.new_token = second_word[31:0];
    end
    if (msg_type == MSG_EXECUTED) begin
      answer_next.quantity = second_word[31:0];
      answer_next.price    = second_word[63:32];
      answer_next.leaves   = third_word[31:0];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= answer_load || (answer_valid_q && !answer_ready_i);
    end
  end

  always_ff @(posedge clk) begin
    if (answer_load) begin
      answer_q <= answer_next;
    end
  end

  assign answer_valid_o = answer_valid_q;
  assign answer_o       = answer_q;

  // Report heartbeats and protocol errors
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      heartbeat_q      <= '0;
      protocol_error_q <= '0;
      error_q          <= '0;
    end else begin
      heartbeat_q      <= heartbeat ? SESSIONS'(1) << session : '0;
      protocol_error_q <= error ? SESSIONS'(1) << session : '0;
      if (error) begin
        error_q <= '{session: session, msg_type: msg_type, length: word[15:0]};
      end
    end
  end

  assign sw_written_o     = fifo_write && fifo_last;
  assign heartbeat_o      = heartbeat_q;
  assign protocol_error_o = protocol_error_q;
  assign error_o          = error_q;

  tmq_oe_decode_fifo #(
      .CFG(CFG)
  ) u_fifo (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .write_i        (fifo_write),
      .write_data_i   (word),
      .write_session_i(session),
      .write_last_i   (fifo_last),
      .drop_i         (fifo_drop),
      .free_o         (fifo_free),
      .head_valid_o   (sw_valid_o),
      .head_session_o (sw_session_o),
      .head_length_o  (sw_length_o),
      .head_data_o    (sw_data_o),
      .pop_i          (sw_pop_i)
  );

  // Answer port holds its beat until taken
  assert property (@(posedge clk) disable iff (!rst_ni)
    answer_valid_o && !answer_ready_i |=> answer_valid_o && $stable(
      answer_o
  ))
  else $error("tmq_oe_decode: answer withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni) answer_load |-> answer_free)
  else $error("tmq_oe_decode: answer loaded over one not taken");

  assert property (@(posedge clk) disable iff (!rst_ni) answer_load |-> whole && read_whole)
  else $error("tmq_oe_decode: answer taken before all its words were committed");

  // One outcome a word, and a lock only on a session with its body committed
  assert property (@(posedge clk) disable iff (!rst_ni) 32'(accept) + 32'(reject) + 32'(error) <= 1)
  else $error("tmq_oe_decode: word decided two ways");

  assert property (@(posedge clk) disable iff (!rst_ni) (accept || reject || error) |-> live)
  else $error("tmq_oe_decode: decision on a word not expected");

  assert property (@(posedge clk) disable iff (!rst_ni)
    lock_valid_q && !start_i[lock_session_q] |->
      committed_i[lock_session_q][3+:INDEX_W] - process_q[lock_session_q] >= INDEX_W'(lock_left_q))
  else $error("tmq_oe_decode: message body not committed while locked");

  for (genvar s = 0; s < SESSIONS; s++) begin : g_pointer_checks

    // Reads never pass the committed count, and the ring never holds more than its size
    assert property (@(posedge clk) disable iff (!rst_ni) !start_i[s] && !$past(
        start_i[s]
    ) |-> available[s] <= INDEX_W'(RING_WORDS))
    else $error("tmq_oe_decode: read pointer past the committed count");

    assert property (@(posedge clk) disable iff (!rst_ni) !start_i[s] && !$past(
        start_i[s]
    ) |-> committed_i[s][SEQ_W-1:3] - consumed_q[s] <= WORDS_W'(RING_WORDS))
    else $error("tmq_oe_decode: committed count more than a ring ahead of the consumed count");

    assert property (@(posedge clk) disable iff (!rst_ni)
      index_t'(read_q[s] - process_q[s]) <= INDEX_W'(2))
    else $error("tmq_oe_decode: read pointer too far past the decoded word");

    assert property (@(posedge clk) disable iff (!rst_ni)
      index_t'(process_q[s] - index_t'(consumed_q[s])) < INDEX_W'(MSG_MAX_WORDS))
    else $error("tmq_oe_decode: decoded word past the end of its message");

  end

endmodule
