// Per-side control state

module tmq_decision_sides
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned WRITERS = 5,
    parameter int unsigned PEEKS = 5,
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

    input side_write_t [WRITERS-1:0] write_i,
    input side_mark_t                pull_i,
    input side_mark_t                refresh_i,
    input side_mark_t                sent_i,

    input  logic        [PEEKS-1:0][SIDE_INDEX_W-1:0] peek_index_i,
    output side_state_t [PEEKS-1:0]                   peek_o,
    output logic        [PEEKS-1:0]                   peek_sent_before_o,

    input  logic                       kill_i,
    input  logic [CFG.instruments-1:0] starved_i,
    input  logic [  CHUNK_INDEX_W-1:0] chunk_index_i,
    output logic [        CHUNK_W-1:0] chunk_owed_o,

    output logic any_busy_o,
    output logic any_live_o,
    output logic live_now_o
);

  localparam int unsigned FLAG_W = $clog2(SIDES);

  side_state_t [ SIDES-1:0] state_q;
  side_state_t [ SIDES-1:0] state_d;
  side_state_t [ PEEKS-1:0] peek_q;
  logic        [ PEEKS-1:0] peek_sent_before_q;
  logic        [ SIDES-1:0] live;
  logic        [ SIDES-1:0] in_flight;
  logic        [ SIDES-1:0] owed;
  logic        [ SIDES-1:0] busy;
  logic        [CHUNKS-1:0] live_chunk_q;
  logic        [CHUNKS-1:0] busy_chunk_q;
  logic                     any_live_q;
  logic                     any_busy_q;

  // Apply every step of this cycle to one side. The writers come in step order, so a later
  // one replaces an earlier one. Each writer already includes the pull of its own side.
  function automatic side_state_t next_state(
      input side_state_t state, input logic [SIDE_INDEX_W-1:0] index,
      input side_write_t [WRITERS-1:0] write, input side_mark_t pull_mark,
      input side_mark_t refresh_mark, input side_mark_t sent_mark, input logic with_sent);
    side_state_t result;
    logic        written;
    result  = state;
    written = 1'b0;
    for (int unsigned writer = 0; writer < WRITERS; writer++) begin
      if (write[writer].valid && write[writer].index == index) begin
        result  = write[writer].state;
        written = 1'b1;
      end
    end
    if (pull_mark.valid && pull_mark.index == index && !written) begin
      result = pull_side(result);
    end
    if (refresh_mark.valid && refresh_mark.index == index) begin
      result.refresh = 1'b1;
    end
    if (with_sent && sent_mark.valid && sent_mark.index == index) begin
      result.sent = 1'b1;
    end
    return result;
  endfunction

  // Next state of every side
  always_comb begin
    for (int unsigned position = 0; position < SIDES; position++) begin
      state_d[position] = next_state(state_q[position], SIDE_INDEX_W'(position), write_i, pull_i,
                                     refresh_i, sent_i, 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned position = 0; position < SIDES; position++) begin
        state_q[position] <= '0;
      end
    end else begin
      state_q <= state_d;
    end
  end

  // Read the next state of the sides the next cycle needs. The base read is a mux on the
  // flops, and only this cycle's writes pass the final merge, to keep the late write values
  // off the wide mux.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      peek_q             <= '0;
      peek_sent_before_q <= '0;
    end else begin
      for (int unsigned port = 0; port < PEEKS; port++) begin
        side_state_t base;
        side_state_t earlier;
        base = state_q[FLAG_W'(peek_index_i[port])];
        earlier = next_state(base, peek_index_i[port], write_i, pull_i, refresh_i, sent_i, 1'b0);
        peek_sent_before_q[port] <= earlier.sent;
        if (sent_i.valid && sent_i.index == peek_index_i[port]) begin
          earlier.sent = 1'b1;
        end
        peek_q[port] <= earlier;
      end
    end
  end

  assign peek_o             = peek_q;
  assign peek_sent_before_o = peek_sent_before_q;

  // Give the scanner the sides of one chunk that owe a cancel. Under the kill, and on starved
  // instruments, every live side that is not in flight owes one.
  always_comb begin
    logic [  CHUNK_W-1:0] chunk_live;
    logic [  CHUNK_W-1:0] chunk_in_flight;
    logic [  CHUNK_W-1:0] chunk_owed;
    logic [CHUNK_W/2-1:0] chunk_starved;
    chunk_live = live[32'(chunk_index_i)*CHUNK_W+:CHUNK_W];
    chunk_in_flight = in_flight[32'(chunk_index_i)*CHUNK_W+:CHUNK_W];
    chunk_owed = owed[32'(chunk_index_i)*CHUNK_W+:CHUNK_W];
    chunk_starved = starved_i[32'(chunk_index_i)*(CHUNK_W/2)+:(CHUNK_W/2)];
    for (int unsigned bit_index = 0; bit_index < CHUNK_W; bit_index++) begin
      chunk_owed_o[bit_index] = chunk_live[bit_index] && !chunk_in_flight[bit_index]
          && (chunk_owed[bit_index] || kill_i || chunk_starved[bit_index>>1]);
    end
  end

  // Reduce the live, in-flight and owed bits in two registered levels
  always_comb begin
    for (int unsigned position = 0; position < SIDES; position++) begin
      in_flight[position] = state_q[position].in_flight;
      owed[position] = state_q[position].owed;
      live[position] = state_q[position].live;
      busy[position] = state_q[position].live || state_q[position].in_flight
                    || state_q[position].owed || state_q[position].cancel_after;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      live_chunk_q <= '0;
      busy_chunk_q <= '0;
      any_live_q   <= 1'b0;
      any_busy_q   <= 1'b0;
    end else begin
      for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
        live_chunk_q[chunk] <= |live[chunk*CHUNK_W+:CHUNK_W];
        busy_chunk_q[chunk] <= |busy[chunk*CHUNK_W+:CHUNK_W];
      end
      any_live_q <= |live_chunk_q;
      any_busy_q <= |busy_chunk_q;
    end
  end

  assign any_live_o = any_live_q;
  assign live_now_o = |live;
  assign any_busy_o = any_busy_q;

  // Gather the flag vectors for the checks
  logic [SIDES-1:0] check_live;
  logic [SIDES-1:0] check_in_flight;
  logic [SIDES-1:0] check_owed;
  logic [SIDES-1:0] check_sent;
  logic [SIDES-1:0] check_after;
  logic [SIDES-1:0] check_ended;
  logic [SIDES-1:0] check_enders;

  always_comb begin
    for (int unsigned position = 0; position < SIDES; position++) begin
      check_live[position] = state_q[position].live;
      check_in_flight[position] = state_q[position].in_flight;
      check_owed[position] = state_q[position].owed;
      check_sent[position] = state_q[position].sent;
      check_after[position] = state_q[position].cancel_after || state_q[position].requote_after;
      check_ended[position] = state_q[position].in_flight && !state_d[position].in_flight;
    end
  end

  // Check the per-side invariants
  assert property (@(posedge clk) disable iff (!rst_ni)
    (check_owed & ~(check_live & ~check_in_flight)) == '0)
  else $error("tmq_decision_sides: owed cancel on a side that is not live or is in flight");

  assert property (@(posedge clk) disable iff (!rst_ni) (check_sent & ~check_in_flight) == '0)
  else $error("tmq_decision_sides: sent request on a side not in flight");

  assert property (@(posedge clk) disable iff (!rst_ni) (check_after & ~check_in_flight) == '0)
  else $error("tmq_decision_sides: after-ack flag on a side not in flight");

  // Check that only an ack, or a kill withdrawal, ends a flight, and only on its own side. The
  // ack is the first writer and the withdrawal the last.
  assign check_enders = (write_i[0].valid ? (SIDES'(1) << write_i[0].index) : '0)
                      | (write_i[WRITERS-1].valid ? (SIDES'(1) << write_i[WRITERS-1].index) : '0);

  assert property (@(posedge clk) disable iff (!rst_ni) (check_ended & ~check_enders) == '0)
  else $error("tmq_decision_sides: flight ended without the ack of its side");

  // Check that an owed cancel of a side that stays live, and a cancel after ack, are cleared
  // only with a request issued, by the end of the flight, or by a decision when not forced.
  // Writers 1 and 2 are the bid and ask decisions.
  logic [SIDES-1:0] check_decided;
  logic [SIDES-1:0] check_owed_lost;
  logic [SIDES-1:0] check_after_lost;

  always_comb begin
    for (int unsigned position = 0; position < SIDES; position++) begin
      check_decided[position] = (write_i[1].valid && write_i[1].index == SIDE_INDEX_W'(position))
                             || (write_i[2].valid && write_i[2].index == SIDE_INDEX_W'(position));
      check_owed_lost[position] = state_q[position].owed && state_q[position].live
                               && !state_d[position].owed && state_d[position].live
                               && !state_d[position].in_flight
                               && !(check_decided[position] && !state_q[position].forced);
      check_after_lost[position] = state_q[position].cancel_after
                                && !state_d[position].cancel_after && !check_enders[position]
                                && !(check_decided[position] && !state_q[position].forced);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) check_owed_lost == '0)
  else $error("tmq_decision_sides: owed cancel cleared without its request");

  assert property (@(posedge clk) disable iff (!rst_ni) check_after_lost == '0)
  else $error("tmq_decision_sides: cancel after ack cleared before its ack");

endmodule
