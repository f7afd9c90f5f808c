// Order-entry receive word assembly

module tmq_oe_rx_assemble
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned FRAME_W = 17,
    localparam int unsigned BEAT_W = FRAME_W - 3,
    // Low bits of a committed count, enough to tell the two saved words of a session apart,
    // since a frame keeps at most 65,535 bytes
    localparam int unsigned TAG_W = 17,
    localparam int unsigned RING_W = $clog2(CFG.rx_ring_bytes / 8)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                 select_i,
    input logic [SESSION_W-1:0] select_session_i,
    input logic [    TAG_W-1:0] select_committed_i,

    input logic               load_i,
    input logic               keep_i,
    input logic [FRAME_W-1:0] keep_first_i,
    input logic [FRAME_W-1:0] keep_end_i,
    input logic [       15:0] kept_i,

    input logic              beat_valid_i,
    input logic [WORD_W-1:0] beat_data_i,
    input logic [BEAT_W-1:0] beat_index_i,
    input logic              beat_last_i,
    input logic              beat_commit_i,

    output logic                 ring_write_o,
    output logic [SESSION_W-1:0] ring_session_o,
    output logic [   RING_W-1:0] ring_address_o,
    output logic [   WORD_W-1:0] ring_data_o
);

  localparam int unsigned SESSIONS = CFG.sessions;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [TAG_W-1:0] tag_t;

  // Saved words per session: the one the last commit started from, and the one it left
  word_t                 current_word_q   [SESSIONS];
  tag_t                  current_tag_q    [SESSIONS];
  word_t                 pending_word_q   [SESSIONS];
  tag_t                  pending_tag_q    [SESSIONS];

  // Frame in progress
  logic  [SESSION_W-1:0] session_q;
  tag_t                  committed_q;
  tag_t                  committed_next_q;
  word_t                 base_q;
  logic                  base_matched_q;
  word_t                 work_q;
  logic  [   RING_W-1:0] address_q;
  logic  [          2:0] shift;
  logic  [   KEEP_W-1:0] upper;

  // Lane stage
  logic                  lane_valid_q;
  word_t                 lane_data_q;
  logic  [   BEAT_W-1:0] lane_index_q;
  logic                  lane_last_q;
  logic                  lane_commit_q;
  logic  [   KEEP_W-1:0] lane_kept;
  word_t                 rotated_data;
  logic  [   KEEP_W-1:0] rotated_kept;

  // Merge stage
  logic                  merge_valid_q;
  word_t                 merge_data_q;
  logic  [   KEEP_W-1:0] merge_kept_q;
  logic  [   KEEP_W-1:0] merge_upper_q;
  logic                  merge_last_q;
  logic                  merge_commit_q;
  logic  [   KEEP_W-1:0] upper_kept;
  logic  [   KEEP_W-1:0] lower_kept;
  logic  [   KEEP_W-1:0] take;
  word_t                 merged;
  logic                  complete;
  word_t                 work_next;
  logic  [   RING_W-1:0] address_next;
  logic                  commit;

  // Pick the saved word that matches the session's committed count
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      session_q      <= '0;
      committed_q    <= '0;
      base_q         <= '0;
      base_matched_q <= 1'b0;
    end else if (select_i) begin
      session_q   <= select_session_i;
      committed_q <= select_committed_i;
      if (pending_tag_q[select_session_i] == select_committed_i) begin
        base_q <= pending_word_q[select_session_i];
      end else begin
        base_q <= current_word_q[select_session_i];
      end
      base_matched_q <= pending_tag_q[select_session_i] == select_committed_i ||
          current_tag_q[select_session_i] == select_committed_i;
    end
  end

  // Rotate lanes so that each kept byte sits at its lane in the ring word
  assign shift = committed_q[2:0] - keep_first_i[2:0];
  assign upper = KEEP_W'(8'hff << shift);

  // Register each beat once more, since the keep bounds settle a cycle after its header stage
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= 1'b0;
    end else begin
      lane_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_i) begin
      lane_data_q   <= beat_data_i;
      lane_index_q  <= beat_index_i;
      lane_last_q   <= beat_last_i;
      lane_commit_q <= beat_commit_i;
    end
  end

  // Mark the lanes inside the kept range
  always_comb begin
    for (int lane = 0; lane < KEEP_W; lane++) begin
      logic after_first;
      logic before_end;
      after_first = lane_index_q > keep_first_i[FRAME_W-1:3] ||
          (lane_index_q == keep_first_i[FRAME_W-1:3] && 3'(lane) >= keep_first_i[2:0]);
      before_end = lane_index_q < keep_end_i[FRAME_W-1:3] ||
          (lane_index_q == keep_end_i[FRAME_W-1:3] && 3'(lane) < keep_end_i[2:0]);
      lane_kept[lane] = keep_i && after_first && before_end;
    end
  end

  always_comb begin
    for (int lane = 0; lane < KEEP_W; lane++) begin
      logic [2:0] source;
      source                  = 3'(lane) - shift;
      rotated_data[8*lane+:8] = lane_data_q[8*source+:8];
      rotated_kept[lane]      = lane_kept[source];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
    end else begin
      merge_valid_q <= lane_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_valid_q) begin
      merge_data_q   <= rotated_data;
      merge_kept_q   <= rotated_kept;
      merge_upper_q  <= upper;
      merge_last_q   <= lane_last_q;
      merge_commit_q <= lane_commit_q;
    end
  end

  // Merge into the open word. Kept bytes are contiguous, so lanes below the shift belong to the
  // next word, unless the beat holds the first kept bytes and nothing above the shift. The lane
  // mask travels with the beat to keep the shift's subtract off the merge path.
  assign upper_kept = merge_kept_q & merge_upper_q;
  assign lower_kept = merge_kept_q & ~merge_upper_q;
  assign take = upper_kept != '0 ? upper_kept : lower_kept;
  assign complete = merge_valid_q && merge_kept_q[KEEP_W-1];

  always_comb begin
    for (int lane = 0; lane < KEEP_W; lane++) begin
      merged[8*lane+:8] = take[lane] ? merge_data_q[8*lane+:8] : work_q[8*lane+:8];
    end
  end

  assign work_next = complete ? merge_data_q : merged;
  assign address_next = address_q + RING_W'(complete);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q           <= '0;
      address_q        <= '0;
      committed_next_q <= '0;
    end else if (load_i) begin
      work_q           <= base_q;
      address_q        <= committed_q[3+:RING_W];
      committed_next_q <= committed_q + TAG_W'(kept_i);
    end else if (merge_valid_q) begin
      work_q    <= work_next;
      address_q <= address_next;
    end
  end

  // Write each word as it completes
  assign ring_write_o   = complete;
  assign ring_session_o = session_q;
  assign ring_address_o = address_q;
  assign ring_data_o    = merged;

  // Save the words at the end of a frame that passed every check
  assign commit = merge_valid_q && merge_last_q && merge_commit_q && keep_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < SESSIONS; s++) begin
        current_word_q[s] <= '0;
        current_tag_q[s]  <= '0;
        pending_word_q[s] <= '0;
        pending_tag_q[s]  <= '0;
      end
    end else if (commit) begin
      current_word_q[session_q] <= base_q;
      current_tag_q[session_q]  <= committed_q;
      pending_word_q[session_q] <= work_next;
      pending_tag_q[session_q]  <= committed_next_q;
    end
  end

  // Ring writes only for a frame with kept bytes, which names a known session
  assert property (@(posedge clk) disable iff (!rst_ni) ring_write_o |-> keep_i)
  else $error("tmq_oe_rx_assemble: ring write outside a kept range");

  assert property (@(posedge clk) disable iff (!rst_ni) 32'(session_q) < SESSIONS)
  else $error("tmq_oe_rx_assemble: session out of range");

  // Kept bytes are contiguous, so a beat that leaves its word open starts no other
  assert property (@(posedge clk) disable iff (!rst_ni)
    merge_valid_q && upper_kept != '0 && !complete |-> lower_kept == '0)
  else $error("tmq_oe_rx_assemble: kept bytes not contiguous");

  // A commit leaves the open word where the new committed count points
  assert property (@(posedge clk) disable iff (!rst_ni)
    commit |-> address_next == committed_next_q[3+:RING_W])
  else $error("tmq_oe_rx_assemble: words written differ from the kept bytes");

  // A partial word is taken only from a saved word with the session's committed count
  assert property (@(posedge clk) disable iff (!rst_ni)
    commit |-> base_matched_q || committed_q[2:0] == '0)
  else $error("tmq_oe_rx_assemble: committed count matches neither saved word");

  assert property (@(posedge clk) disable iff (!rst_ni) load_i |-> !merge_valid_q || merge_kept_q == '0)
  else $error("tmq_oe_rx_assemble: frame loaded over kept bytes of the last one");

endmodule
