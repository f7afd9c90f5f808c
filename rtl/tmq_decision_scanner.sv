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
    localparam int unsigned BIT_W = (CHUNK_W > 1) ? $clog2(CHUNK_W) : 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    output logic [CHUNK_INDEX_W-1:0] chunk_index_o,
    input  logic [      CHUNK_W-1:0] chunk_owed_i,

    input  logic                    run_i,
    output logic                    pick_o,
    output logic [SIDE_INDEX_W-1:0] pick_index_o,

    output logic                    candidate_o,
    output logic [SIDE_INDEX_W-1:0] candidate_index_o,

    input  logic sweep_restart_i,
    output logic sweep_done_o
);

  logic                     visiting_q;
  logic [      CHUNK_W-1:0] mask_q;
  logic [CHUNK_INDEX_W-1:0] mask_chunk_q;
  logic [CHUNK_INDEX_W-1:0] next_chunk_q;
  logic                     pick_q;
  logic [ SIDE_INDEX_W-1:0] pick_index_q;
  logic                     candidate_q;
  logic [ SIDE_INDEX_W-1:0] candidate_index_q;
  logic                     sweep_started_q;
  logic                     sweep_done_q;

  logic [      CHUNK_W-1:0] mask;
  logic [      CHUNK_W-1:0] remaining;
  logic [CHUNK_INDEX_W-1:0] chunk;
  logic [        BIT_W-1:0] pick;
  logic                     start;
  logic                     wrap;

  // Start a visit by taking the chunk's owed sides, and pick one side in every cycle of it
  assign start         = run_i && !visiting_q;
  assign mask          = visiting_q ? mask_q : (run_i ? chunk_owed_i : '0);
  assign chunk         = visiting_q ? mask_chunk_q : next_chunk_q;
  assign remaining     = mask & (mask - 1'b1);
  assign chunk_index_o = next_chunk_q;
  assign wrap          = start && next_chunk_q == '0;

  // Pick the lowest waiting side of the chunk
  always_comb begin
    pick = '0;
    for (int bit_index = CHUNK_W - 1; bit_index >= 0; bit_index--) begin
      if (mask[bit_index]) begin
        pick = BIT_W'(bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      visiting_q        <= 1'b0;
      mask_q            <= '0;
      mask_chunk_q      <= '0;
      next_chunk_q      <= '0;
      pick_q            <= 1'b0;
      pick_index_q      <= '0;
      candidate_q       <= 1'b0;
      candidate_index_q <= '0;
    end else begin
      pick_q            <= mask != '0;
      pick_index_q      <= SIDE_INDEX_W'(32'(chunk) * CHUNK_W + 32'(pick));
      candidate_q       <= pick_q;
      candidate_index_q <= pick_index_q;
      visiting_q        <= remaining != '0;
      mask_q            <= remaining;
      if (start) begin
        mask_chunk_q <= next_chunk_q;
        if (32'(next_chunk_q) == CHUNKS - 1) begin
          next_chunk_q <= '0;
        end else begin
          next_chunk_q <= next_chunk_q + 1'b1;
        end
      end
    end
  end

  assign pick_o            = pick_q;
  assign pick_index_o      = pick_index_q;
  assign candidate_o       = candidate_q;
  assign candidate_index_o = candidate_index_q;

  // Count one full sweep from the first start of the walk after the restart
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_started_q <= 1'b0;
      sweep_done_q    <= 1'b0;
    end else if (sweep_restart_i) begin
      sweep_started_q <= 1'b0;
      sweep_done_q    <= 1'b0;
    end else if (wrap) begin
      sweep_started_q <= 1'b1;
      sweep_done_q    <= sweep_done_q || sweep_started_q;
    end
  end

  assign sweep_done_o = sweep_done_q;

  // Check the chunk walk
  assert property (@(posedge clk) disable iff (!rst_ni) pick_q |-> 32'(pick_index_q) < SIDES)
  else $error("tmq_decision_scanner: side picked outside the flags");

  assert property (@(posedge clk) disable iff (!rst_ni) visiting_q |=> (mask_q & ~$past(
      mask_q
  )) == '0)
  else $error("tmq_decision_scanner: side added to a chunk under way");

  assert property (@(posedge clk) disable iff (!rst_ni) sweep_done_q |-> sweep_started_q)
  else $error("tmq_decision_scanner: sweep finished before it started");

endmodule
