// Send queue batch query

module tmq_oe_sendq_query
  import tmq_oe_pkg::*;
#(
    parameter int unsigned SESSIONS = 4,
    parameter int unsigned DEPTH = 32,
    parameter int unsigned PREFIX_W = 12,
    parameter int unsigned RAW_W = 21,
    parameter int unsigned PSUM_W = 26,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned FREE_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input sendq_query_t query_i,

    input logic [SESSIONS-1:0][  INDEX_W-1:0] head_i,
    input logic [SESSIONS-1:0][  INDEX_W-1:0] firm_i,
    input logic [SESSIONS-1:0][   FREE_W-1:0] walked_count_i,
    input logic [SESSIONS-1:0]                spec_ok_i,
    input logic [SESSIONS-1:0][MSG_LEN_W-1:0] spec_bytes_i,
    input logic [SESSIONS-1:0][ PREFIX_W-1:0] base_bytes_i,
    input logic [SESSIONS-1:0][   PSUM_W-1:0] base_sum_i,

    input logic [SESSIONS-1:0][DEPTH-1:0]               walked_i,
    input logic [SESSIONS-1:0][DEPTH-1:0][PREFIX_W-1:0] end_bytes_i,
    input logic [SESSIONS-1:0][DEPTH-1:0][  PSUM_W-1:0] end_sum_i,
    input logic [SESSIONS-1:0][DEPTH-1:0][   RAW_W-1:0] raw_sum_i,

    output logic                        lock_o,
    output logic          [ FREE_W-1:0] lock_entries_o,
    output logic          [INDEX_W-1:0] lock_last_o,
    output sendq_answer_t               answer_o,
    output sendq_sum_t                  sum_o
);

  typedef logic [INDEX_W-1:0] index_t;

  logic          [      SESSION_W-1:0]               session;
  logic          [          DEPTH-1:0][PREFIX_W-1:0] relative_bytes;
  logic          [          DEPTH-1:0]               fits;
  logic          [          DEPTH-1:0]               ends;
  logic                                              found;
  index_t                                            last;
  logic          [       PREFIX_W-1:0]               batch_bytes;
  logic          [         FREE_W-1:0]               batch_entries;
  sendq_answer_t                                     answer;

  logic                                              answer_valid_q;
  logic          [SENDQ_ENTRIES_W-1:0]               entries_q;
  logic          [  SENDQ_BYTES_W-1:0]               bytes_q;
  logic          [      SESSION_W-1:0]               session_q;
  index_t                                            last_q;
  logic                                              spec_q;
  logic          [         PSUM_W-1:0]               base_sum_q;
  logic          [         PSUM_W-1:0]               difference;
  logic                                              difference_valid_q;
  logic          [         PSUM_W-1:0]               difference_q;
  logic          [            SUM_W:0]               fold;
  logic                                              sum_valid_q;
  logic          [          SUM_W-1:0]               sum_q;

  assign session = query_i.session;

  // Bytes from the first unsent message to the end of every walked entry
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      relative_bytes[e] = end_bytes_i[session][e] - base_bytes_i[session];
      fits[e] = walked_i[session][e] && SENDQ_BYTES_W'(relative_bytes[e]) <= query_i.limit;
    end
  end

  // The walked entries run from the head, so the fitting ones form a prefix of the queue
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      index_t next;
      next = e == DEPTH - 1 ? '0 : index_t'(e + 1);
      ends[e] = fits[e] && (!fits[next] || head_i[session] == next);
    end
    found = ends != '0;
    last = '0;
    batch_bytes = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (ends[e]) begin
        last = index_t'(e);
        batch_bytes = relative_bytes[e];
      end
    end
    batch_entries = FREE_W'(last) - FREE_W'(head_i[session]) + FREE_W'(1);
    if (last < head_i[session]) begin
      batch_entries = batch_entries + FREE_W'(DEPTH);
    end
  end

  always_comb begin
    answer = '{valid: query_i.valid, entries: '0, bytes: '0};
    if (query_i.speculative) begin
      if (spec_ok_i[session]) begin
        answer.entries = SENDQ_ENTRIES_W'(walked_count_i[session]) + SENDQ_ENTRIES_W'(1);
        answer.bytes   = SENDQ_BYTES_W'(spec_bytes_i[session]);
      end
    end else if (found) begin
      answer.entries = SENDQ_ENTRIES_W'(batch_entries);
      answer.bytes   = SENDQ_BYTES_W'(batch_bytes);
    end
  end

  // An answer with bytes opens the frame, with its entries up to the last one locked
  assign lock_o = answer.valid && answer.bytes != '0;
  assign lock_entries_o = FREE_W'(answer.entries);
  assign lock_last_o = query_i.speculative ? firm_i[session] : last;

  // Stage 1: the answer, and the entry whose prefix closes the batch
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= answer.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (query_i.valid) begin
      entries_q <= answer.entries;
      bytes_q <= answer.bytes;
      session_q <= session;
      last_q <= lock_last_o;
      spec_q <= query_i.speculative;
      base_sum_q <= base_sum_i[session];
    end
  end

  assign answer_o = '{valid: answer_valid_q, entries: entries_q, bytes: bytes_q};

  // Stage 2: the batch's sum as the difference of two prefixes, or one message's own sum
  always_comb begin
    difference = end_sum_i[session_q][last_q] - base_sum_q;
    if (spec_q) begin
      difference = PSUM_W'(raw_sum_i[session_q][last_q]);
    end
    if (bytes_q == '0) begin
      difference = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      difference_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
    end else begin
      difference_valid_q <= answer_valid_q;
      sum_valid_q <= difference_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_valid_q) begin
      difference_q <= difference;
    end
  end

  // Stage 3: fold the carries back into 16 bits
  assign fold = (SUM_W + 1)'(difference_q[SUM_W-1:0]) + (SUM_W + 1)'(difference_q[PSUM_W-1:SUM_W]);

  always_ff @(posedge clk) begin
    if (difference_valid_q) begin
      sum_q <= fold[SUM_W-1:0] + SUM_W'(fold[SUM_W]);
    end
  end

  assign sum_o = '{valid: sum_valid_q, sum: sum_q};

  // A batch never holds more bytes than asked for
  assert property (@(posedge clk) disable iff (!rst_ni)
    query_i.valid |-> SENDQ_BYTES_W'(answer.bytes) <= query_i.limit || query_i.speculative)
  else $error("tmq_oe_sendq_query: batch longer than the limit");

  assert property (@(posedge clk) disable iff (!rst_ni) query_i.valid |-> 32'(session) < SESSIONS)
  else $error("tmq_oe_sendq_query: query for a session out of range");

  // The fitting entries close exactly once
  assert property (@(posedge clk) disable iff (!rst_ni) query_i.valid |-> $onehot0(ends))
  else $error("tmq_oe_sendq_query: fitting entries are not a prefix of the queue");

endmodule
