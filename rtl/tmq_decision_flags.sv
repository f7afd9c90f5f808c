// Per-side live, refresh and owed flags

module tmq_decision_flags
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned SIDES = 2 * CFG.instruments,
    localparam int unsigned CHUNK_W = (SIDES < 64) ? SIDES : 64,
    localparam int unsigned CHUNKS = SIDES / CHUNK_W,
    localparam int unsigned CHUNK_INDEX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                    live_write_i,
    input logic [SIDE_INDEX_W-1:0] live_index_i,
    input logic                    live_value_i,

    input logic                    refresh_ack_set_i,
    input logic [SIDE_INDEX_W-1:0] refresh_ack_index_i,
    input logic                    refresh_fill_set_i,
    input logic [SIDE_INDEX_W-1:0] refresh_fill_index_i,
    input logic [             1:0] refresh_clear_i,
    input logic [     INSTR_W-1:0] refresh_clear_instrument_i,
    input logic                    refresh_port_clear_i,
    input logic [SIDE_INDEX_W-1:0] refresh_port_index_i,

    input logic [             1:0] owed_set_i,
    input logic [             1:0] owed_clear_i,
    input logic [     INSTR_W-1:0] owed_instrument_i,
    input logic                    owed_scan_clear_i,
    input logic [SIDE_INDEX_W-1:0] owed_scan_index_i,
    input logic                    kill_i,

    input  logic [INSTR_W-1:0] read_instrument_i,
    output logic [        1:0] live_o,
    output logic [        1:0] refresh_o,

    input  logic [CHUNK_INDEX_W-1:0] chunk_index_i,
    output logic [      CHUNK_W-1:0] chunk_owed_o,
    input  logic [ SIDE_INDEX_W-1:0] check_index_i,
    output logic                     check_owed_o,

    output logic any_owed_o
);

  localparam int unsigned FLAG_W = $clog2(SIDES);

  logic [FLAG_W-1:0] read_bid;
  logic [FLAG_W-1:0] read_ask;
  logic [ SIDES-1:0] live_q;
  logic [ SIDES-1:0] refresh_q;
  logic [ SIDES-1:0] owed_q;
  logic [ SIDES-1:0] live_d;
  logic [ SIDES-1:0] refresh_d;
  logic [ SIDES-1:0] owed_d;

  // Decode every writer to a one-bit hit per side
  function automatic logic hit(input logic enable, input logic [SIDE_INDEX_W-1:0] index,
                               input int unsigned position);
    return enable && (32'(index) == position);
  endfunction

  always_comb begin
    for (int unsigned position = 0; position < SIDES; position++) begin
      logic [SIDE_INDEX_W-1:0] bid_index;
      logic [SIDE_INDEX_W-1:0] ask_index;
      logic refresh_clear;
      logic owed_set;
      logic owed_clear;

      bid_index = {owed_instrument_i, SIDE_BID};
      ask_index = {owed_instrument_i, SIDE_ASK};

      // Write live from the ack path only
      live_d[position] = hit(live_write_i, live_index_i, position) ? live_value_i :
          live_q[position];

      // Set refresh on a reject, clear it, and let a fill set win over both
      refresh_clear =
          hit(refresh_clear_i[SIDE_BID], {refresh_clear_instrument_i, SIDE_BID}, position) ||
          hit(refresh_clear_i[SIDE_ASK], {refresh_clear_instrument_i, SIDE_ASK}, position) ||
          hit(refresh_port_clear_i, refresh_port_index_i, position);
      refresh_d[position] =
          ((refresh_q[position] || hit(refresh_ack_set_i, refresh_ack_index_i, position)) &&
           !refresh_clear) || hit(refresh_fill_set_i, refresh_fill_index_i, position);

      // Keep owed on live sides only, and on every live side under the kill
      owed_set = hit(owed_set_i[SIDE_BID], bid_index, position) ||
          hit(owed_set_i[SIDE_ASK], ask_index, position);
      owed_clear = hit(owed_clear_i[SIDE_BID], bid_index, position) ||
          hit(owed_clear_i[SIDE_ASK], ask_index, position) ||
          hit(owed_scan_clear_i, owed_scan_index_i, position);
      if (kill_i) begin
        owed_d[position] = live_d[position];
      end else begin
        owed_d[position] = (owed_q[position] || owed_set) && !owed_clear && live_d[position];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= '0;
      refresh_q <= '0;
      owed_q    <= '0;
    end else begin
      live_q    <= live_d;
      refresh_q <= refresh_d;
      owed_q    <= owed_d;
    end
  end

  // Read the flags
  assign read_bid = FLAG_W'({read_instrument_i, SIDE_BID});
  assign read_ask = FLAG_W'({read_instrument_i, SIDE_ASK});
  assign live_o = {live_q[read_ask], live_q[read_bid]};
  assign refresh_o = {refresh_q[read_ask], refresh_q[read_bid]};

  assign chunk_owed_o = owed_q[32'(chunk_index_i)*CHUNK_W+:CHUNK_W];
  assign check_owed_o = owed_q[FLAG_W'(check_index_i)];
  assign any_owed_o = |owed_q;

  // Check the invariants
  assert property (@(posedge clk) disable iff (!rst_ni) (owed_q & ~live_q) == '0)
  else $error("tmq_decision_flags: owed flag on a side that is not live");

endmodule
