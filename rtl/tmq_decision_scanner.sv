// Owed-cancel scanner

module tmq_decision_scanner
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned SIDES = 2 * CFG.instruments,
    localparam int unsigned CHUNK_W = (SIDES < 64) ? SIDES : 64,
    localparam int unsigned CHUNKS = SIDES / CHUNK_W,
    localparam int unsigned CHUNK_INDEX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1,
    localparam int unsigned BIT_W = $clog2(CHUNK_W),
    localparam int unsigned AW = $clog2(CFG.instruments)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    output logic [CHUNK_INDEX_W-1:0] chunk_index_o,
    input  logic [      CHUNK_W-1:0] chunk_owed_i,

    input logic   [   1:0] live_we_i,
    input logic   [AW-1:0] live_waddr_i,
    input quote_t          live_wdata_i,

    input logic                      last_write_i,
    input logic   [SIDE_INDEX_W-1:0] last_write_index_i,
    input quote_t                    last_write_quote_i,

    output logic                      candidate_o,
    output logic   [SIDE_INDEX_W-1:0] candidate_index_o,
    output quote_t                    candidate_quote_o
);

  logic   [      CHUNK_W-1:0] mask_q;
  logic   [CHUNK_INDEX_W-1:0] mask_chunk_q;
  logic   [CHUNK_INDEX_W-1:0] next_chunk_q;
  logic                       pick_q;
  logic   [ SIDE_INDEX_W-1:0] pick_index_q;
  logic                       candidate_q;
  logic   [ SIDE_INDEX_W-1:0] candidate_index_q;

  logic   [        BIT_W-1:0] pick;
  logic   [ SIDE_INDEX_W-1:0] pick_index;
  logic                       mask_empty;
  quote_t [              1:0] ram_quote;

  // Pick the lowest waiting side of the chunk
  always_comb begin
    pick = '0;
    for (int bit_index = CHUNK_W - 1; bit_index >= 0; bit_index--) begin
      if (mask_q[bit_index]) begin
        pick = BIT_W'(bit_index);
      end
    end
  end

  assign mask_empty    = mask_q == '0;
  assign pick_index    = SIDE_INDEX_W'(32'(mask_chunk_q) * CHUNK_W + 32'(pick));
  assign chunk_index_o = next_chunk_q;

  // Walk the chunks, and stay on one until every owed side in it was tried
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q            <= '0;
      mask_chunk_q      <= '0;
      next_chunk_q      <= '0;
      pick_q            <= 1'b0;
      pick_index_q      <= '0;
      candidate_q       <= 1'b0;
      candidate_index_q <= '0;
    end else begin
      pick_q            <= !mask_empty;
      pick_index_q      <= pick_index;
      candidate_q       <= pick_q;
      candidate_index_q <= pick_index_q;
      if (mask_empty) begin
        mask_q       <= chunk_owed_i;
        mask_chunk_q <= next_chunk_q;
        if (32'(next_chunk_q) == CHUNKS - 1) begin
          next_chunk_q <= '0;
        end else begin
          next_chunk_q <= next_chunk_q + 1'b1;
        end
      end else begin
        mask_q <= mask_q & (mask_q - 1'b1);
      end
    end
  end

  // Keep a copy of the live-quote RAMs for the scanner read
  for (genvar side = 0; side < 2; side++) begin : g_live
    tmq_ram_1r1w #(
        .DEPTH(CFG.instruments),
        .WIDTH($bits(quote_t))
    ) u_live_ram (
        .clk    (clk),
        .we_i   (live_we_i[side]),
        .waddr_i(live_waddr_i),
        .wdata_i(live_wdata_i),
        .re_i   (pick_q),
        .raddr_i(AW'(pick_index_q[SIDE_INDEX_W-1:1])),
        .rdata_o(ram_quote[side])
    );
  end

  // Forward the write that landed in the read cycle
  assign candidate_o = candidate_q;
  assign candidate_index_o = candidate_index_q;
  assign candidate_quote_o = (last_write_i && last_write_index_i == candidate_index_q)
                           ? last_write_quote_i : ram_quote[candidate_index_q[0]];

  // Check the chunk walk
  assert property (@(posedge clk) disable iff (!rst_ni) pick_q |-> 32'(pick_index_q) < SIDES)
  else $error("tmq_decision_scanner: side picked outside the flags");

  assert property (@(posedge clk) disable iff (!rst_ni) !mask_empty |=> (mask_q & ~$past(
      mask_q
  )) == '0)
  else $error("tmq_decision_scanner: side added to a chunk under way");

endmodule
