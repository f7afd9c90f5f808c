// Send queue stream mask miter

module tmq_oe_stream_mask_miter
  import tmq_oe_pkg::*;
#(
    localparam int unsigned SESSIONS = 4,
    localparam int unsigned DEPTH = 32,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned RAM_ADDR_W = $clog2(SESSIONS * DEPTH),
    localparam int unsigned WORD_INDEX_W = $clog2(MSG_MAX_WORDS)
) (
    input logic                                  clk,
    input logic                                  rst_ni,
    input logic                                  start_i,
    input logic              [SESSION_W-1:0]     start_session_i,
    input logic              [      INDEX_W-1:0] start_head_i,
    input logic              [        DEPTH-1:0] start_mask_i,
    input logic                                  end_i,
    input msg_kind_e                             entry_kind_i,
    input side_e                                 entry_side_i,
    input token_t                                entry_token_i,
    input logic              [WORD_INDEX_W-1:0]  entry_last_word_i,
    input sendq_payload_t                        ram_data_i,
    input logic [MSG_MAX_WORDS-1:0][WORD_W-1:0]  sw_message_i,
    input logic                                  word_ready_i
);

  logic [SESSION_W-1:0]  entry_session[2];
  logic [INDEX_W-1:0]    entry_index[2];
  logic                  ram_read[2];
  logic [RAM_ADDR_W-1:0] ram_address[2];
  logic                  word_valid[2];
  logic [WORD_W-1:0]     word[2];
  logic                  word_last[2];

  tmq_oe_sendq_stream #(
      .SESSIONS(SESSIONS),
      .DEPTH   (DEPTH)
  ) u_original (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .start_session_i  (start_session_i),
      .start_head_i     (start_head_i),
      .start_mask_i     (start_mask_i),
      .end_i            (end_i),
      .entry_session_o  (entry_session[0]),
      .entry_index_o    (entry_index[0]),
      .entry_kind_i     (entry_kind_i),
      .entry_side_i     (entry_side_i),
      .entry_token_i    (entry_token_i),
      .entry_last_word_i(entry_last_word_i),
      .ram_read_o       (ram_read[0]),
      .ram_address_o    (ram_address[0]),
      .ram_data_i       (ram_data_i),
      .sw_message_i     (sw_message_i),
      .word_valid_o     (word_valid[0]),
      .word_ready_i     (word_ready_i),
      .word_o           (word[0]),
      .word_last_o      (word_last[0])
  );

  tmq_oe_sendq_stream_mutant #(
      .SESSIONS(SESSIONS),
      .DEPTH   (DEPTH)
  ) u_mutant (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .start_session_i  (start_session_i),
      .start_head_i     (start_head_i),
      .start_mask_i     (start_mask_i),
      .end_i            (end_i),
      .entry_session_o  (entry_session[1]),
      .entry_index_o    (entry_index[1]),
      .entry_kind_i     (entry_kind_i),
      .entry_side_i     (entry_side_i),
      .entry_token_i    (entry_token_i),
      .entry_last_word_i(entry_last_word_i),
      .ram_read_o       (ram_read[1]),
      .ram_address_o    (ram_address[1]),
      .ram_data_i       (ram_data_i),
      .sw_message_i     (sw_message_i),
      .word_valid_o     (word_valid[1]),
      .word_ready_i     (word_ready_i),
      .word_o           (word[1]),
      .word_last_o      (word_last[1])
  );

  // Start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Match the outputs, the entry index and RAM address only where they are read
  always_comb begin
    if (started_q) begin
      assert (entry_session[0] == entry_session[1]);
      assert (!u_original.active_q || entry_index[0] == entry_index[1]);
      assert (ram_read[0] == ram_read[1]);
      assert (!ram_read[0] || ram_address[0] == ram_address[1]);
      assert (word_valid[0] == word_valid[1]);
      assert (!word_valid[0] || word[0] == word[1]);
      assert (!word_valid[0] || word_last[0] == word_last[1]);
    end
  end

  // Relate the state: the masks match while a frame streams, all else is equal
  always_comb begin
    if (started_q) begin
      assert (u_mutant.active_q == u_original.active_q);
      assert (!u_original.active_q || u_mutant.mask_q == u_original.mask_q);
      assert (u_mutant.session_q == u_original.session_q);
      assert (u_mutant.head_q == u_original.head_q);
      assert (u_mutant.word_q == u_original.word_q);
      assert (u_mutant.read_valid_q == u_original.read_valid_q);
      assert (u_mutant.fifo_head_q == u_original.fifo_head_q);
      assert (u_mutant.fifo_tail_q == u_original.fifo_tail_q);
      assert (u_mutant.fifo_count_q == u_original.fifo_count_q);
    end
  end

  // Bound the original's word FIFO, which the read-ahead check keeps from overflowing
  always_comb begin
    if (started_q) begin
      assert (32'(u_original.fifo_count_q) + 32'(u_original.read_valid_q) <= 4);
      assert (u_original.fifo_tail_q == u_original.fifo_head_q + 2'(u_original.fifo_count_q));
    end
  end

  // Relate the unreset registers where they hold a word
  always_comb begin
    if (started_q && u_original.read_valid_q) begin
      assert (u_mutant.read_kind_q == u_original.read_kind_q);
      assert (u_mutant.read_side_q == u_original.read_side_q);
      assert (u_mutant.read_token_q == u_original.read_token_q);
      assert (u_mutant.read_word_q == u_original.read_word_q);
      assert (u_mutant.read_last_q == u_original.read_last_q);
    end
    for (int entry = 0; entry < 4; entry++) begin
      if (started_q && 2'(entry - int'(u_original.fifo_head_q)) < u_original.fifo_count_q) begin
        assert (u_mutant.fifo_q[entry] == u_original.fifo_q[entry]);
      end
    end
  end

endmodule
