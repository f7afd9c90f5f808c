// Order-entry receive TCP options

module tmq_oe_rx_options
  import tmq_oe_pkg::*;
#(
    parameter int unsigned BEAT_W = 14
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic              beat_valid_i,
    input logic [WORD_W-1:0] beat_data_i,
    input logic [BEAT_W-1:0] beat_index_i,
    input logic [       3:0] offset_words_i,

    output logic        mss_valid_o,
    output logic [15:0] mss_o
);

  localparam int unsigned LANES = KEEP_W;
  localparam int unsigned LEVELS = $clog2(LANES);
  localparam int unsigned NEXT_W = 8;
  localparam int unsigned REMAINING_W = 7;
  // The options start at frame byte 54, lane 6 of beat 6, and end by byte 93 in beat 11
  localparam int unsigned FIRST_BEAT = 6;
  localparam int unsigned FIRST_LANE = 6;
  localparam int unsigned LAST_BEAT = 11;
  localparam logic [7:0] KIND_END = 8'd0;
  localparam logic [7:0] KIND_NOP = 8'd1;
  localparam logic [7:0] KIND_MSS = 8'd2;
  localparam logic [7:0] MSS_LENGTH = 8'd4;

  typedef logic [LANES-1:0] lanes_t;

  // Where the list goes on past a beat
  typedef struct packed {
    logic              stop;
    // The option at lane 7 takes its length from lane 0 of the next beat
    logic              length;
    logic              length_mss;
    // Otherwise the next option starts here, counted from lane 0 of the next beat
    logic [NEXT_W-1:0] next;
  } exit_t;

  typedef enum logic [1:0] {
    VALUE_NONE,
    VALUE_LOW,
    VALUE_BOTH
  } value_e;

  // Beat bytes and bounds
  logic   [            7:0] beat_byte    [   LANES];
  logic                     options_beat;
  logic                     first;
  logic   [            6:0] options_end;
  logic   [            6:0] beat_start;
  logic   [REMAINING_W-1:0] remaining;
  lanes_t                   listed;
  lanes_t                   fits;

  // Each lane as an option start
  lanes_t                   step         [   LANES];
  exit_t                    leave        [   LANES];
  lanes_t                   candidate;

  // Chains from each lane, doubled level by level
  lanes_t                   visit        [LEVELS+1] [LANES];
  lanes_t                   hop          [LEVELS+1] [LANES];
  exit_t                    out          [LEVELS+1] [LANES];

  // Walk of this beat
  lanes_t                   entry;
  exit_t                    carry;
  exit_t                    exit_next;
  lanes_t                   visited;
  lanes_t                   found;
  logic                     value_valid;
  logic   [           15:0] value;

  // State carried between beats
  exit_t                    exit_q;
  value_e                   pending_q;
  logic   [            7:0] high_q;
  logic                     mss_valid_q;
  logic   [           15:0] mss_q;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      beat_byte[k] = beat_data_i[8*k+:8];
    end
  end

  // Bytes of the option list left from this beat's lane 0
  assign options_beat = beat_valid_i && beat_index_i >= BEAT_W'(FIRST_BEAT);
  assign first = beat_index_i == BEAT_W'(FIRST_BEAT);
  assign options_end = 7'(ETH_HEADER_BYTES + IP_HEADER_BYTES) + {offset_words_i, 2'b00};
  assign beat_start = {beat_index_i[3:0], 3'b000};

  always_comb begin
    if (beat_index_i > BEAT_W'(LAST_BEAT) || options_end <= beat_start) begin
      remaining = '0;
    end else begin
      remaining = options_end - beat_start;
    end
    for (int k = 0; k < LANES; k++) begin
      listed[k] = remaining > REMAINING_W'(k);
      fits[k]   = remaining >= REMAINING_W'(k + 4);
    end
  end

  // Take each lane as an option start, with the start it leads to in this beat or past it
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic [7:0] length;
      logic [8:0] target;
      length   = k + 1 < LANES ? beat_byte[(k+1)%LANES] : '0;
      target   = 9'(k) + 9'(length);
      step[k]  = '0;
      leave[k] = '0;
      if (beat_byte[k] == KIND_END) begin
        leave[k].stop = 1'b1;
      end else if (beat_byte[k] == KIND_NOP) begin
        if (k + 1 < LANES) begin
          step[k] = lanes_t'(1) << (k + 1);
        end
      end else if (k + 1 == LANES) begin
        leave[k].length     = 1'b1;
        leave[k].length_mss = beat_byte[k] == KIND_MSS && fits[k];
      end else if (length < 8'd2) begin
        leave[k].stop = 1'b1;
      end else if (target < 9'(LANES)) begin
        step[k] = lanes_t'(1) << target[2:0];
      end else begin
        leave[k].next = NEXT_W'(target - 9'(LANES));
      end
      candidate[k] = k + 1 < LANES && beat_byte[k] == KIND_MSS && length == MSS_LENGTH && fits[k];
    end
  end

  // Follow the chains by doubling, so each level adds as many hops as all before it. The
  // steps are one-hot, so each level is one AND-OR deep.
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      visit[0][k] = lanes_t'(1) << k;
      hop[0][k]   = step[k];
      out[0][k]   = leave[k];
    end
    for (int m = 0; m < LEVELS; m++) begin
      for (int k = 0; k < LANES; k++) begin
        visit[m+1][k] = visit[m][k];
        hop[m+1][k]   = '0;
        out[m+1][k]   = hop[m][k] == '0 ? out[m][k] : '0;
        for (int j = 0; j < LANES; j++) begin
          if (hop[m][k][j]) begin
            visit[m+1][k] = visit[m+1][k] | visit[m][j];
          end
          hop[m+1][k] = hop[m+1][k] | (hop[m][k][j] ? hop[m][j] : '0);
          out[m+1][k] = out[m+1][k] | (hop[m][k][j] ? out[m][j] : '0);
        end
      end
    end
  end

  // Enter the beat where the last one left off
  always_comb begin
    entry = '0;
    carry = '0;
    if (first) begin
      entry[FIRST_LANE] = 1'b1;
    end else if (exit_q.stop) begin
      carry.stop = 1'b1;
    end else if (exit_q.length) begin
      if (beat_byte[0] < 8'd2) begin
        carry.stop = 1'b1;
      end else if (beat_byte[0] <= 8'(LANES)) begin
        entry = lanes_t'(1) << (beat_byte[0] - 8'd1);
      end else begin
        carry.next = beat_byte[0] - 8'(LANES + 1);
      end
    end else if (exit_q.next < NEXT_W'(LANES)) begin
      entry = lanes_t'(1) << exit_q.next[2:0];
    end else begin
      carry.next = exit_q.next - NEXT_W'(LANES);
    end
  end

  always_comb begin
    visited   = '0;
    exit_next = entry == '0 ? carry : '0;
    for (int k = 0; k < LANES; k++) begin
      visited   = visited | (entry[k] ? visit[LEVELS][k] : '0);
      exit_next = exit_next | (entry[k] ? out[LEVELS][k] : '0);
    end
    found = visited & listed & candidate;
  end

  // Take the last MSS option that ends in this beat
  always_comb begin
    value_valid = 1'b0;
    value       = '0;
    if (!first) begin
      unique case (pending_q)
        VALUE_LOW: begin
          value_valid = 1'b1;
          value       = {high_q, beat_byte[0]};
        end
        VALUE_BOTH: begin
          value_valid = 1'b1;
          value       = {beat_byte[0], beat_byte[1]};
        end
        default: begin
          if (exit_q.length && exit_q.length_mss && !exit_q.stop && beat_byte[0] == MSS_LENGTH)
          begin
            value_valid = 1'b1;
            value       = {beat_byte[1], beat_byte[2]};
          end
        end
      endcase
    end
    for (int k = 0; k + 3 < LANES; k++) begin
      if (found[k]) begin
        value_valid = 1'b1;
        value       = {beat_byte[k+2], beat_byte[k+3]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      exit_q      <= '0;
      pending_q   <= VALUE_NONE;
      high_q      <= '0;
      mss_valid_q <= 1'b0;
      mss_q       <= '0;
    end else if (beat_valid_i && beat_index_i == '0) begin
      mss_valid_q <= 1'b0;
      mss_q       <= '0;
    end else if (options_beat) begin
      exit_q    <= exit_next;
      pending_q <= found[LANES-2] ? VALUE_BOTH : found[LANES-3] ? VALUE_LOW : VALUE_NONE;
      high_q    <= beat_byte[LANES-1];
      if (value_valid) begin
        mss_valid_q <= 1'b1;
        mss_q       <= value;
      end
    end
  end

  assign mss_valid_o = mss_valid_q;
  assign mss_o       = mss_q;

  // Every chain leaves the beat within its eight lanes
  for (genvar k = 0; k < LANES; k++) begin : g_chain_check
    assert property (@(posedge clk) disable iff (!rst_ni) options_beat |-> hop[LEVELS][k] == '0)
    else $error("tmq_oe_rx_options: option chain longer than a beat");
  end

  // An option that spans two beats leaves a value or a length for the next, never both
  assert property (@(posedge clk) disable iff (!rst_ni)
    options_beat && !first && pending_q != VALUE_NONE |-> !exit_q.length)
  else $error("tmq_oe_rx_options: MSS value and option length both pending");

endmodule
