// Send queue word stream

module tmq_oe_sendq_stream
  import tmq_oe_pkg::*;
#(
    parameter int unsigned SESSIONS = 4,
    parameter int unsigned DEPTH = 32,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned RAM_ADDR_W = $clog2(SESSIONS * DEPTH),
    localparam int unsigned WORD_INDEX_W = $clog2(MSG_MAX_WORDS)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Bit i of the mask marks entry head + i as one to send
    input logic                 start_i,
    input logic [SESSION_W-1:0] start_session_i,
    input logic [  INDEX_W-1:0] start_head_i,
    input logic [    DEPTH-1:0] start_mask_i,
    input logic                 end_i,

    output logic      [   SESSION_W-1:0] entry_session_o,
    output logic      [     INDEX_W-1:0] entry_index_o,
    input  msg_kind_e                    entry_kind_i,
    input  side_e                        entry_side_i,
    input  token_t                       entry_token_i,
    input  logic      [WORD_INDEX_W-1:0] entry_last_word_i,

    output logic                            ram_read_o,
    output logic           [RAM_ADDR_W-1:0] ram_address_o,
    input  sendq_payload_t                  ram_data_i,

    input logic [MSG_MAX_WORDS-1:0][WORD_W-1:0] sw_message_i,

    output logic              word_valid_o,
    input  logic              word_ready_i,
    output logic [WORD_W-1:0] word_o,
    output logic              word_last_o
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned OFFSET_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic              last;
    logic [WORD_W-1:0] word;
  } beat_t;

  logic                         active_q;
  logic      [   SESSION_W-1:0] session_q;
  logic      [     INDEX_W-1:0] head_q;
  logic      [       DEPTH-1:0] mask_q;
  logic      [WORD_INDEX_W-1:0] word_q;

  logic      [     INDEX_W-1:0] offset;
  logic      [       DEPTH-1:0] rest;
  logic                         message_end;
  logic                         issue;

  logic                         read_valid_q;
  msg_kind_e                    read_kind_q;
  side_e                        read_side_q;
  token_t                       read_token_q;
  logic      [WORD_INDEX_W-1:0] read_word_q;
  logic                         read_last_q;
  beat_t                        formatted;

  beat_t                        fifo_q       [FIFO_DEPTH];
  logic      [  FIFO_PTR_W-1:0] fifo_head_q;
  logic      [  FIFO_PTR_W-1:0] fifo_tail_q;
  logic      [FIFO_COUNT_W-1:0] fifo_count_q;
  logic                         pop;

  // First entry left to send, counted from the head
  always_comb begin
    offset = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (mask_q[i]) begin
        offset = INDEX_W'(i);
      end
    end
    rest = mask_q & ~(DEPTH'(1) << offset);
  end

  always_comb begin
    logic [OFFSET_W:0] index;
    index = (OFFSET_W + 1)'(head_q) + (OFFSET_W + 1)'(offset);
    if (index >= (OFFSET_W + 1)'(DEPTH)) begin
      index = index - (OFFSET_W + 1)'(DEPTH);
    end
    entry_index_o = INDEX_W'(index);
  end

  assign entry_session_o = session_q;
  assign message_end = word_q == entry_last_word_i;

  // Read one word a cycle while the FIFO has room for it and the read ahead of it
  assign issue = active_q && mask_q != '0 && 32'(fifo_count_q) + 32'(read_valid_q) < FIFO_DEPTH;
  assign ram_read_o = issue && entry_kind_i != KIND_SOFTWARE && entry_kind_i != KIND_HEARTBEAT;
  assign ram_address_o = RAM_ADDR_W'(RAM_ADDR_W'(session_q) * RAM_ADDR_W'(DEPTH)) +
      RAM_ADDR_W'(entry_index_o);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      session_q <= '0;
      head_q <= '0;
      mask_q <= '0;
      word_q <= '0;
    end else if (end_i) begin
      active_q <= 1'b0;
      mask_q   <= '0;
      word_q   <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      session_q <= start_session_i;
      head_q <= start_head_i;
      mask_q <= start_mask_i;
      word_q <= '0;
    end else if (issue) begin
      if (message_end) begin
        mask_q <= rest;
        word_q <= '0;
      end else begin
        word_q <= word_q + WORD_INDEX_W'(1);
      end
    end
  end

  // Format the word once the RAM data is in
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue && !end_i;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_kind_q  <= entry_kind_i;
      read_side_q  <= entry_side_i;
      read_token_q <= entry_token_i;
      read_word_q  <= word_q;
      read_last_q  <= message_end && rest == '0;
    end
  end

  always_comb begin
    formatted.last = read_last_q;
    formatted.word = read_kind_q == KIND_SOFTWARE ? sw_message_i[read_word_q] :
        sendq_word(read_kind_q, read_side_q, read_token_q, ram_data_i, 32'(read_word_q));
  end

  // Output FIFO
  assign pop = word_valid_o && word_ready_i;

  always_ff @(posedge clk) begin
    if (read_valid_q && !end_i) begin
      fifo_q[fifo_tail_q] <= formatted;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
    end else if (end_i) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
    end else begin
      fifo_tail_q  <= fifo_tail_q + FIFO_PTR_W'(read_valid_q);
      fifo_head_q  <= fifo_head_q + FIFO_PTR_W'(pop);
      fifo_count_q <= fifo_count_q + FIFO_COUNT_W'(read_valid_q) - FIFO_COUNT_W'(pop);
    end
  end

  assign word_valid_o = fifo_count_q != '0;
  assign word_o = fifo_q[fifo_head_q].word;
  assign word_last_o = fifo_q[fifo_head_q].last;

  // Frames never overlap, and the FIFO never overflows
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> !active_q && !end_i)
  else $error("tmq_oe_sendq_stream: frame started while another streams");

  assert property (@(posedge clk) disable iff (!rst_ni)
    read_valid_q && !end_i |-> 32'(fifo_count_q) - 32'(pop) < FIFO_DEPTH)
  else $error("tmq_oe_sendq_stream: word FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_ni)
    word_valid_o && !word_ready_i && !end_i |=> word_valid_o && $stable(
      word_o
  ))
  else $error("tmq_oe_sendq_stream: word changed while held");

endmodule
