// Order-entry retransmission staging

module tmq_oe_tx_stage
  import tmq_oe_pkg::*;
#(
    parameter int unsigned SESSIONS = 4,
    parameter int unsigned RING_WORDS = 512,
    parameter int unsigned STAGE_BYTES = 2048,
    localparam int unsigned RING_W = $clog2(RING_WORDS),
    localparam int unsigned STAGE_WORDS = STAGE_BYTES / 8,
    localparam int unsigned STAGE_W = $clog2(STAGE_WORDS),
    localparam int unsigned WORDS_W = $clog2(STAGE_WORDS + 1)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Only the resend fields of each session are read
    // verilator lint_off UNUSEDSIGNAL
    input session_want_t [SESSIONS-1:0]            want_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic          [SESSIONS-1:0][SEQ_W-1:0] iss_i,

    // Staged segment, offered to the segment choice of its session
    output logic [SESSIONS-1:0] ready_o,
    output logic [        15:0] bytes_o,
    output logic [   SUM_W-1:0] sum_o,
    output logic [   SEQ_W-1:0] fin_seq_o,
    input  logic                take_i,
    input  logic                release_i,

    // Payload words of the staged segment, from the frame's first beat on
    input  logic              start_i,
    output logic              word_valid_o,
    output logic [WORD_W-1:0] word_o,
    input  logic              word_pop_i,

    output logic                 ring_read_o,
    output logic [SESSION_W-1:0] ring_read_session_o,
    output logic [   RING_W-1:0] ring_read_address_o,
    input  logic [   WORD_W-1:0] ring_read_data_i
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_WORDS_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned HALVES = WORD_W / 16;
  localparam int unsigned WORD_SUM_W = SUM_W + $clog2(HALVES);
  localparam int unsigned ACC_W = WORD_SUM_W + STAGE_W;
  localparam logic [15:0] STAGE_LIMIT = 16'(STAGE_BYTES);

  typedef enum logic [2:0] {
    STAGE_IDLE    = 3'd0,
    STAGE_CAPTURE = 3'd1,
    STAGE_SIZE    = 3'd2,
    STAGE_FILL    = 3'd3,
    STAGE_SETTLE  = 3'd4,
    STAGE_VALID   = 3'd5,
    STAGE_USED    = 3'd6
  } stage_e;

  // Sum of the 16-bit big-endian words of one little-endian word
  function automatic logic [WORD_SUM_W-1:0] word_sum(logic [WORD_W-1:0] word);
    logic [WORD_SUM_W-1:0] sum;
    sum = '0;
    for (int half = 0; half < HALVES; half++) begin
      sum = sum + WORD_SUM_W'({word[16*half+:8], word[16*half+8+:8]});
    end
    return sum;
  endfunction

  stage_e                                        state_q;
  logic                 [       SESSION_W-1:0]   session_q;
  logic                 [       SESSION_W-1:0]   rotate_q;
  logic                 [           SEQ_W-1:0]   seq_q;
  logic                 [           SEQ_W-1:0]   iss_q;
  logic                 [                15:0]   limit_q;
  logic                 [                15:0]   mss_q;
  logic                 [                15:0]   bytes_q;
  logic                 [           SEQ_W-1:0]   fin_seq_q;
  logic                 [          RING_W-1:0]   address_q;
  logic                 [         WORDS_W-1:0]   words_q;
  logic                 [         WORDS_W-1:0]   issued_q;

  // Pick of the next session to stage
  logic                                          pick_any;
  logic                 [       SESSION_W-1:0]   pick;
  logic                 [                15:0]   length;
  logic                 [SESSIONS-1:0]           match;

  // Fill pipeline: ring read, word sum, accumulate
  logic                                          fill_read;
  logic                                          read_issue_q;
  logic                 [          RING_W-1:0]   read_address_q;
  logic                 [         STAGE_W-1:0]   issue_index_q;
  logic                                          read_valid_q;
  logic                 [         STAGE_W-1:0]   read_index_q;
  logic                                          sum_valid_q;
  logic                 [      WORD_SUM_W-1:0]   sum_word_q;
  logic                 [           ACC_W-1:0]   accumulator_q;
  logic                 [             SUM_W:0]   fold;
  logic                 [                 1:0]   settle_q;
  logic                                          carry_q;
  logic                 [           SUM_W-1:0]   sum_q;

  // Reader
  logic                                          reader_active_q;
  logic                 [         WORDS_W-1:0]   reader_issued_q;
  logic                                          reader_read;
  logic                                          reader_valid_q;
  logic                 [          WORD_W-1:0]   stage_data;
  logic                 [          WORD_W-1:0]   fifo_q       [FIFO_DEPTH];
  logic                 [      FIFO_PTR_W-1:0]   fifo_head_q;
  logic                 [      FIFO_PTR_W-1:0]   fifo_tail_q;
  logic                 [    FIFO_WORDS_W-1:0]   fifo_count_q;

  // Pick the next session that wants a resend, round robin
  always_comb begin
    pick_any = 1'b0;
    pick = '0;
    for (int step = SESSIONS - 1; step >= 0; step--) begin
      logic [SESSION_W:0] index;
      index = (SESSION_W + 1)'(rotate_q) + (SESSION_W + 1)'(step);
      if (index >= (SESSION_W + 1)'(SESSIONS)) begin
        index = index - (SESSION_W + 1)'(SESSIONS);
      end
      if (want_i[index[SESSION_W-1:0]].retransmit) begin
        pick_any = 1'b1;
        pick = index[SESSION_W-1:0];
      end
    end
  end

  // Segment length: the MSS, the session's resend limit and the buffer, in whole words
  always_comb begin
    length = mss_q < limit_q ? mss_q : limit_q;
    if (length > STAGE_LIMIT) begin
      length = STAGE_LIMIT;
    end
    length[2:0] = 3'b0;
  end

  // A staged segment stays good while its session still resends from the same point
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      logic [15:0] allowed;
      allowed = want_i[s].mss < want_i[s].retransmit_limit ? want_i[s].mss :
          want_i[s].retransmit_limit;
      match[s] = session_q == SESSION_W'(s) && want_i[s].retransmit &&
          want_i[s].snd_nxt == seq_q && bytes_q <= allowed;
      ready_o[s] = state_q == STAGE_VALID && match[s];
    end
  end

  assign bytes_o = bytes_q;
  assign sum_o = sum_q;
  assign fin_seq_o = fin_seq_q;

  // Stage control
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= STAGE_IDLE;
      session_q <= '0;
      rotate_q <= '0;
      issued_q <= '0;
      settle_q <= '0;
    end else begin
      unique case (state_q)
        STAGE_IDLE: begin
          if (pick_any) begin
            state_q   <= STAGE_CAPTURE;
            session_q <= pick;
            rotate_q  <= 32'(pick) == SESSIONS - 1 ? '0 : pick + SESSION_W'(1);
          end
        end
        STAGE_CAPTURE: state_q <= STAGE_SIZE;
        STAGE_SIZE: begin
          issued_q <= '0;
          state_q  <= length == '0 ? STAGE_IDLE : STAGE_FILL;
        end
        STAGE_FILL: begin
          issued_q <= issued_q + WORDS_W'(1);
          if (issued_q + WORDS_W'(1) == words_q) begin
            state_q  <= STAGE_SETTLE;
            settle_q <= '0;
          end
        end
        STAGE_SETTLE: begin
          if (!read_issue_q && !read_valid_q && !sum_valid_q) begin
            settle_q <= settle_q + 2'd1;
            if (settle_q == 2'd1) begin
              state_q <= STAGE_VALID;
            end
          end
        end
        STAGE_VALID: begin
          if (take_i) begin
            state_q <= STAGE_USED;
          end else if (!match[session_q]) begin
            state_q <= STAGE_IDLE;
          end
        end
        STAGE_USED: begin
          if (release_i) begin
            state_q <= STAGE_IDLE;
          end
        end
        default: state_q <= STAGE_IDLE;
      endcase
    end
  end

  // Capture the session's resend point, then size the segment in the next cycle
  always_ff @(posedge clk) begin
    if (state_q == STAGE_CAPTURE) begin
      seq_q   <= want_i[session_q].snd_nxt;
      iss_q   <= iss_i[session_q];
      limit_q <= want_i[session_q].retransmit_limit;
      mss_q   <= want_i[session_q].mss;
    end
    if (state_q == STAGE_SIZE) begin
      bytes_q   <= length;
      words_q   <= WORDS_W'(length[15:3]);
      address_q <= RING_W'((seq_q - iss_q - SEQ_W'(1)) >> 3);
      fin_seq_q <= seq_q + SEQ_W'(length) + SEQ_W'(1);
    end
  end

  // Read the segment's words from the ring, one a cycle. The read leaves from flops, because
  // the address adder would otherwise drive every ring macro's address pins.
  assign fill_read = state_q == STAGE_FILL;
  assign ring_read_o = read_issue_q;
  assign ring_read_session_o = session_q;
  assign ring_read_address_o = read_address_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_issue_q <= 1'b0;
      read_valid_q <= 1'b0;
      sum_valid_q  <= 1'b0;
    end else begin
      read_issue_q <= fill_read;
      read_valid_q <= read_issue_q;
      sum_valid_q  <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_read) begin
      read_address_q <= address_q + RING_W'(issued_q);
      issue_index_q  <= STAGE_W'(issued_q);
    end
    if (read_issue_q) begin
      read_index_q <= issue_index_q;
    end
    if (read_valid_q) begin
      sum_word_q <= word_sum(ring_read_data_i);
    end
    if (state_q == STAGE_SIZE) begin
      accumulator_q <= '0;
    end else if (sum_valid_q) begin
      accumulator_q <= accumulator_q + ACC_W'(sum_word_q);
    end
  end

  // Fold the plain sum into 16 bits over two settle cycles
  assign fold = (SUM_W + 1)'(accumulator_q[SUM_W-1:0]) +
      (SUM_W + 1)'(accumulator_q[ACC_W-1:SUM_W]);

  always_ff @(posedge clk) begin
    if (state_q == STAGE_SETTLE && !read_issue_q && !read_valid_q && !sum_valid_q) begin
      if (settle_q == 2'd0) begin
        sum_q   <= fold[SUM_W-1:0];
        carry_q <= fold[SUM_W];
      end else begin
        sum_q <= sum_q + SUM_W'(carry_q);
      end
    end
  end

  // Staging buffer
  tmq_ram_1r1w #(
      .DEPTH(STAGE_WORDS),
      .WIDTH(WORD_W)
  ) u_buffer (
      .clk    (clk),
      .we_i   (read_valid_q),
      .waddr_i(read_index_q),
      .wdata_i(ring_read_data_i),
      .re_i   (reader_read),
      .raddr_i(STAGE_W'(reader_issued_q)),
      .rdata_o(stage_data)
  );

  // Reader: keep a few words ahead of the beats
  assign reader_read = reader_active_q && reader_issued_q != words_q &&
      32'(fifo_count_q) + 32'(reader_valid_q) < FIFO_DEPTH;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reader_active_q <= 1'b0;
      reader_issued_q <= '0;
      reader_valid_q  <= 1'b0;
      fifo_head_q     <= '0;
      fifo_tail_q     <= '0;
      fifo_count_q    <= '0;
    end else begin
      reader_valid_q <= reader_read;
      if (start_i) begin
        reader_active_q <= 1'b1;
        reader_issued_q <= '0;
      end else if (release_i) begin
        reader_active_q <= 1'b0;
      end else if (reader_read) begin
        reader_issued_q <= reader_issued_q + WORDS_W'(1);
      end
      if (release_i) begin
        fifo_head_q  <= '0;
        fifo_tail_q  <= '0;
        fifo_count_q <= '0;
      end else begin
        fifo_tail_q  <= fifo_tail_q + FIFO_PTR_W'(reader_valid_q);
        fifo_head_q  <= fifo_head_q + FIFO_PTR_W'(word_pop_i);
        fifo_count_q <= fifo_count_q + FIFO_WORDS_W'(reader_valid_q) - FIFO_WORDS_W'(word_pop_i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reader_valid_q) begin
      fifo_q[fifo_tail_q] <= stage_data;
    end
  end

  assign word_valid_o = fifo_count_q != '0;
  assign word_o = fifo_q[fifo_head_q];

  // A staged segment is taken only when offered, and released only once taken
  assert property (@(posedge clk) disable iff (!rst_ni) take_i |-> state_q == STAGE_VALID &&
      match[session_q])
  else $error("tmq_oe_tx_stage: resend taken without a staged segment");

  assert property (@(posedge clk) disable iff (!rst_ni) release_i |-> state_q == STAGE_USED)
  else $error("tmq_oe_tx_stage: staged segment released without being taken");

  assert property (@(posedge clk) disable iff (!rst_ni) word_pop_i |-> word_valid_o)
  else $error("tmq_oe_tx_stage: word popped from an empty reader");

  assert property (@(posedge clk) disable iff (!rst_ni)
    reader_valid_q |-> 32'(fifo_count_q) - 32'(word_pop_i) < FIFO_DEPTH)
  else $error("tmq_oe_tx_stage: reader FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> state_q == STAGE_USED)
  else $error("tmq_oe_tx_stage: reader started without a taken segment");

  assert property (@(posedge clk) disable iff (!rst_ni) state_q == STAGE_VALID |->
      bytes_q != '0 && bytes_q[2:0] == '0 && bytes_q <= STAGE_LIMIT)
  else $error("tmq_oe_tx_stage: staged length not in whole words within the buffer");

endmodule
