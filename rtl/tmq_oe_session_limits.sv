// Order-entry session send limits

module tmq_oe_session_limits
  import tmq_oe_pkg::*;
#(
    parameter int unsigned TX_RING_BYTES = 4096
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                new_data_i,
    input logic                resend_i,
    // Every span is less than a ring and a window wide, so only the low bits take part
    // verilator lint_off UNUSEDSIGNAL
    input logic [   SEQ_W-1:0] snd_una_i,
    input logic [   SEQ_W-1:0] snd_nxt_i,
    input logic [   SEQ_W-1:0] data_end_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [        15:0] pending_i,
    input logic [WINDOW_W-1:0] peer_window_i,
    input logic [         2:0] phase_i,

    output logic [15:0] new_limit_o,
    output logic [15:0] retransmit_limit_o
);

  // Signed spans of the transmit ring and the window, with room for a negative difference
  localparam int unsigned RING_W = $clog2(TX_RING_BYTES + 1);
  localparam int unsigned SPAN_W = (RING_W > WINDOW_W + 1 ? RING_W : WINDOW_W + 1) + 2;
  localparam int unsigned LIMIT_MAX = 65528;

  typedef logic signed [SPAN_W-1:0] span_t;

  localparam span_t RING_SPAN = span_t'(TX_RING_BYTES);

  // Span between two sequence numbers, exact while they are less than a ring and a window apart
  function automatic span_t span(logic [SPAN_W-1:0] to, logic [SPAN_W-1:0] from);
    return span_t'(to - from);
  endfunction

  function automatic logic [15:0] clamp(span_t value);
    if (value < 0) begin
      return '0;
    end else if (value > span_t'(LIMIT_MAX)) begin
      return 16'(LIMIT_MAX);
    end
    return 16'(value);
  endfunction

  // New data
  span_t              outstanding_q;
  span_t              cap_q;
  logic               new_data_q;
  span_t              room;

  // Resend
  logic  [SPAN_W-1:0] edge_q;
  span_t              left_q;
  logic  [SPAN_W-1:0] edge_word_q;
  span_t              left_word_q;
  span_t              room_q;
  span_t              left_room_q;
  logic  [       2:0] resend_q;
  logic  [       2:0] offset;

  // Add the bytes of a new-data frame on the wire to the outstanding ones, so the limit already
  // counts them when the frame commits
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      cap_q         <= '0;
      new_data_q    <= 1'b0;
      new_limit_o   <= '0;
    end else begin
      outstanding_q <= span(data_end_i[SPAN_W-1:0], snd_una_i[SPAN_W-1:0]) + span_t'(pending_i);
      cap_q         <= span_t'(peer_window_i) < RING_SPAN ? span_t'(peer_window_i) : RING_SPAN;
      new_data_q    <= new_data_i;
      new_limit_o   <= new_data_q ? clamp(room) : '0;
    end
  end

  assign room   = cap_q - outstanding_q;

  // Resend up to the last word at or below snd_una plus the window, and up to snd_max
  assign offset = edge_q[2:0] - phase_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_q             <= '0;
      left_q             <= '0;
      edge_word_q        <= '0;
      left_word_q        <= '0;
      room_q             <= '0;
      left_room_q        <= '0;
      resend_q           <= '0;
      retransmit_limit_o <= '0;
    end else begin
      edge_q <= snd_una_i[SPAN_W-1:0] + SPAN_W'(peer_window_i);
      left_q <= span(data_end_i[SPAN_W-1:0], snd_nxt_i[SPAN_W-1:0]);
      edge_word_q <= edge_q - SPAN_W'(offset);
      left_word_q <= left_q;
      room_q <= span(edge_word_q, snd_nxt_i[SPAN_W-1:0]);
      left_room_q <= left_word_q;
      resend_q <= {resend_q[1:0], resend_i};
      retransmit_limit_o <= !resend_q[2] ? '0 : (room_q < left_room_q ? clamp(
          room_q
      ) : clamp(
          left_room_q
      )) & ~16'd7;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) 32'(new_limit_o) <= TX_RING_BYTES)
  else $error("tmq_oe_session_limits: new limit beyond the transmit ring");

  assert property (@(posedge clk) disable iff (!rst_ni) !$past(
      resend_q[2]
  ) |-> retransmit_limit_o == '0)
  else $error("tmq_oe_session_limits: retransmit limit while no resend is allowed");

endmodule
