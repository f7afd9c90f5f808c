// Software receive FIFO proof harness

module tmq_oe_decode_formal
  import tmq_oe_pkg::*;
#(
    parameter int unsigned SESSIONS = 2,
    parameter int unsigned RING_BYTES = 64,
    parameter int unsigned SOFTWARE_DEPTH = 8,
    localparam int unsigned RING_WORDS = RING_BYTES / 8,
    localparam int unsigned RING_W = $clog2(RING_WORDS),
    localparam int unsigned FREE_W = $clog2(SOFTWARE_DEPTH + 1)
) (
    input logic                clk,
    input logic [SESSIONS-1:0] start_in,
    input logic [SESSIONS-1:0] commit_in,
    input logic                answer_ready_in,
    input logic                sw_pop_in
);

  // Reset in the first cycle only
  logic started;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  logic [SESSIONS-1:0][SEQ_W-1:0] committed_q;
  logic [SESSIONS-1:0][SEQ_W-1:0] consumed;
  logic                           ring_read;
  logic [       SESSION_W-1:0]    ring_session;
  logic [          RING_W-1:0]    ring_address;
  logic [   RX_READ_WORDS-1:0][WORD_W-1:0] ring_data;
  logic                           answer_valid;
  answer_t                        answer;
  logic                           sw_valid;
  logic                           fifo_write;
  logic                           fifo_drop;
  logic [          FREE_W-1:0]    fifo_used;
  logic [          FREE_W-1:0]    fifo_ready;

  tmq_oe_decode_formal_dut u_dut (
      .clk           (clk),
      .rst_ni        (started),
      .start_i       (start_in),
      .committed_i   (committed_q),
      .consumed_o    (consumed),
      .ring_read_o   (ring_read),
      .ring_session_o(ring_session),
      .ring_address_o(ring_address),
      .ring_data_i   (ring_data),
      .answer_valid_o(answer_valid),
      .answer_ready_i(answer_ready_in),
      .answer_o      (answer),
      .sw_valid_o    (sw_valid),
      .sw_pop_i      (sw_pop_in),
      .fifo_write_o  (fifo_write),
      .fifo_drop_o   (fifo_drop),
      .fifo_used_o   (fifo_used),
      .fifo_ready_o  (fifo_ready)
  );

  // Ring contents of any value, fixed for the run, read one cycle after the address along
  // with the words after it
  logic [WORD_W-1:0] ring_q[SESSIONS][RING_WORDS];

  always @(posedge clk) begin
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      for (int unsigned w = 0; w < RING_WORDS; w++) ring_q[s][w] <= ring_q[s][w];
    end
    if (ring_read) begin
      for (int unsigned k = 0; k < RX_READ_WORDS; k++) begin
        ring_data[k] <= ring_q[ring_session][RING_W'(ring_address + RING_W'(k))];
      end
    end
  end

  // Commit one word at a time while the ring has room, and start again at zero after a start
  always @(posedge clk) begin
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      if (!started || start_in[s]) begin
        committed_q[s] <= '0;
      end else if (commit_in[s]) begin
        committed_q[s] <= committed_q[s] + SEQ_W'(8);
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      if (commit_in[s]) assume (committed_q[s] - consumed[s] < SEQ_W'(RING_BYTES));
    end
    if (sw_pop_in) assume (sw_valid);
    if (!started) assume (start_in == '0 && commit_in == '0);
  end

  // 4. The software receive FIFO is never written past its depth
  always_comb begin
    if (started) begin
      assert (32'(fifo_used) <= SOFTWARE_DEPTH);
      if (fifo_write) assert (32'(fifo_used) < SOFTWARE_DEPTH);
      assert (32'(fifo_ready) <= 32'(fifo_used));
    end
  end

  always_comb begin
    if (started) begin
      cover (fifo_write && 32'(fifo_used) == SOFTWARE_DEPTH - 1);
      cover (fifo_drop);
    end
  end

endmodule
