// Order-entry received segment processing

module tmq_oe_session_receive
  import tmq_oe_pkg::*;
#(
    parameter int unsigned FREE_W = 13
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Valid and session arrive decoded
    // verilator lint_off UNUSEDSIGNAL
    input logic                    summary_valid_i,
    input segment_summary_t        summary_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic             [15:0] mss_register_i,
    input logic                    hold_i,

    input tcp_state_e                state_i,
    input logic                      fin_sent_i,
    input logic       [   SEQ_W-1:0] first_i,
    input logic       [   SEQ_W-1:0] snd_una_i,
    input logic       [   SEQ_W-1:0] snd_nxt_i,
    input logic       [   SEQ_W-1:0] snd_max_i,
    input logic                      max_moved_i,
    input logic                      reconnected_i,
    input logic       [   SEQ_W-1:0] wl1_i,
    input logic       [   SEQ_W-1:0] wl2_i,
    input logic       [WINDOW_W-1:0] peer_window_i,
    input logic       [   SEQ_W-1:0] rcv_nxt_i,
    input logic       [WINDOW_W-1:0] window_i,
    input logic       [   SEQ_W-1:0] committed_i,
    input logic       [  FREE_W-1:0] free_base_i,

    output logic apply_o,
    output logic ack_owed_o,

    output logic             rst_o,
    output logic [SEQ_W-1:0] rst_seq_o,
    output logic [SEQ_W-1:0] rst_ack_o,
    output logic             rst_with_ack_o,
    output logic             reset_o,

    output logic                establish_o,
    output logic [        15:0] mss_o,
    output logic [   SEQ_W-1:0] seq_o,
    output logic [   SEQ_W-1:0] ack_o,
    output logic [WINDOW_W-1:0] window_o,

    output logic             advance_o,
    output logic [SEQ_W-1:0] ack_word_o,
    output logic             pull_o,
    output logic             all_acked_o,
    output logic             duplicate_o,
    output logic             window_take_o,

    output logic              receive_o,
    output logic [ SEQ_W-1:0] rcv_nxt_o,
    output logic              keep_o,
    output logic [ SEQ_W-1:0] committed_o,
    output logic [FREE_W-1:0] free_base_o,
    output logic              fin_o,
    output logic [      15:0] received_o,

    output logic       state_valid_o,
    output tcp_state_e state_o,
    output logic       finished_o,
    output logic       time_wait_o
);

  localparam int unsigned MSS_MIN = 64;

  typedef logic [SEQ_W-1:0] seq_t;

  function automatic logic precedes(seq_t a, seq_t b);
    seq_t difference;
    difference = a - b;
    return difference[SEQ_W-1];
  endfunction

  // Round down to a word of the stream, whose words start at phase
  function automatic seq_t word_floor(seq_t value, logic [2:0] phase);
    logic [2:0] offset;
    offset = value[2:0] - phase;
    return value - SEQ_W'(offset);
  endfunction

  function automatic logic takes_data(tcp_state_e state);
    return state == TCP_ESTABLISHED || state == TCP_FIN_WAIT_1 || state == TCP_FIN_WAIT_2;
  endfunction

  function automatic logic sends_data(tcp_state_e state);
    return state == TCP_ESTABLISHED || state == TCP_CLOSE_WAIT || state == TCP_FIN_WAIT_1 ||
        state == TCP_CLOSING || state == TCP_LAST_ACK;
  endfunction

  // The MSS register at least 64, against the peer's option, on words and at least 64
  function automatic logic [15:0] negotiated_mss(logic [15:0] register, logic [15:0] peer);
    logic [15:0] limit;
    limit = register < 16'(MSS_MIN) ? 16'(MSS_MIN) : register;
    limit = peer < limit ? peer : limit;
    limit = {limit[15:3], 3'b000};
    return limit < 16'(MSS_MIN) ? 16'(MSS_MIN) : limit;
  endfunction

  // Compared segment
  logic                valid_q;
  logic [         5:0] flags_q;
  seq_t                seq_q;
  seq_t                ack_q;
  logic [WINDOW_W-1:0] window_q;
  logic                empty_q;
  logic                kept_q;
  logic [        15:0] kept_bytes_q;
  logic                acceptable_q;
  logic                closed_q;
  logic                ack_above_una_q;
  logic                ack_beyond_q;
  logic                ack_eq_una_q;
  logic                ack_eq_max_q;
  logic                ack_eq_first_q;
  logic                una_below_max_q;
  logic                window_newer_q;
  logic                seq_eq_rcv_q;
  logic                window_same_q;
  seq_t                end_q;
  seq_t                rcv_kept_q;
  seq_t                rcv_fin_q;
  seq_t                reply_ack_q;
  seq_t                ack_word_q;
  seq_t                seq_next_q;
  seq_t                ahead_q;
  seq_t                committed_q;
  logic [  FREE_W-1:0] free_base_q;
  logic [        15:0] mss_q;
  logic                received_q;
  logic [        15:0] received_bytes_q;

  // Decisions
  logic                flag_fin;
  logic                flag_syn;
  logic                flag_rst;
  logic                flag_ack;
  logic                early_payload;
  logic                take_fields;
  logic                fin_in_order;
  logic                ack_max;
  logic                fin_acked;
  logic                synchronized;

  // Compare the segment with the session, one adder or comparator deep
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (summary_valid_i) begin
      valid_q <= 1'b1;
    end else if (apply_o) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (summary_valid_i) begin
      flags_q <= summary_i.flags;
      seq_q <= summary_i.seq;
      ack_q <= summary_i.ack;
      window_q <= summary_i.window;
      empty_q <= summary_i.length == '0;
      kept_q <= summary_i.kept != '0;
      kept_bytes_q <= summary_i.kept;
      acceptable_q <= summary_i.acceptable;
      closed_q <= summary_i.closed;
      ack_above_una_q <= precedes(snd_una_i, summary_i.ack);
      ack_beyond_q <= precedes(snd_max_i, summary_i.ack);
      ack_eq_una_q <= summary_i.ack == snd_una_i;
      ack_eq_max_q <= summary_i.ack == snd_max_i;
      ack_eq_first_q <= summary_i.ack == first_i;
      una_below_max_q <= snd_una_i != snd_max_i;
      window_newer_q <= precedes(
          wl1_i, summary_i.seq
      ) || (summary_i.seq == wl1_i && !precedes(
          summary_i.ack, wl2_i
      ));
      seq_eq_rcv_q <= summary_i.seq == rcv_nxt_i;
      window_same_q <= summary_i.window == peer_window_i;
      end_q <= summary_i.seq + SEQ_W'(summary_i.length);
      rcv_kept_q <= rcv_nxt_i + SEQ_W'(summary_i.kept);
      rcv_fin_q <= rcv_nxt_i + SEQ_W'(summary_i.kept) + SEQ_W'(1);
      reply_ack_q     <= summary_i.seq + SEQ_W'(summary_i.length) +
          SEQ_W'(summary_i.flags[TCP_SYN]) + SEQ_W'(summary_i.flags[TCP_FIN]);
      ack_word_q <= word_floor(summary_i.ack, first_i[2:0]);
      seq_next_q <= summary_i.seq + SEQ_W'(1);
      ahead_q <= summary_i.seq - rcv_nxt_i;
      committed_q <= committed_i + SEQ_W'(summary_i.kept);
      free_base_q <= free_base_i - FREE_W'(summary_i.kept);
      mss_q <= negotiated_mss(
          mss_register_i, summary_i.mss_valid ? summary_i.mss : 16'(MSS_DEFAULT)
      );
    end
  end

  // Apply it in the next cycle that the owner does not hold
  assign apply_o = valid_q && !hold_i;

  assign flag_fin = flags_q[TCP_FIN];
  assign flag_syn = flags_q[TCP_SYN];
  assign flag_rst = flags_q[TCP_RST];
  assign flag_ack = flags_q[TCP_ACK];
  assign synchronized = state_i != TCP_CLOSED && state_i != TCP_SYN_SENT;

  // A payload segment beyond rcv_nxt in the window is not kept, but its ACK and window count
  assign early_payload = !acceptable_q && !empty_q && ahead_q[SEQ_W-1:WINDOW_W] == '0 &&
      ahead_q[WINDOW_W-1:0] != '0 && ahead_q[WINDOW_W-1:0] < window_i;
  assign take_fields = acceptable_q || early_payload;
  assign fin_in_order = acceptable_q && end_q == rcv_kept_q;

  // A commit after the compare moves snd_max, so this segment acknowledges neither its bytes
  // nor its FIN
  assign ack_max = ack_eq_max_q && !max_moved_i;
  assign fin_acked = fin_sent_i && ack_max;

  assign seq_o = seq_q;
  assign ack_o = ack_q;
  assign window_o = window_q;
  assign mss_o = mss_q;
  assign ack_word_o = ack_word_q;
  assign committed_o = committed_q;
  assign free_base_o = free_base_q;
  assign all_acked_o = ack_max;
  assign pull_o = precedes(snd_nxt_i, ack_word_q);

  // Segment processing, the specification's table in its order
  always_comb begin
    ack_owed_o     = 1'b0;
    rst_o          = 1'b0;
    rst_seq_o      = ack_q;
    rst_ack_o      = '0;
    rst_with_ack_o = 1'b0;
    reset_o        = 1'b0;
    establish_o    = 1'b0;
    advance_o      = 1'b0;
    duplicate_o    = 1'b0;
    window_take_o  = 1'b0;
    receive_o      = 1'b0;
    rcv_nxt_o      = rcv_kept_q;
    keep_o         = 1'b0;
    fin_o          = 1'b0;
    state_valid_o  = 1'b0;
    state_o        = state_i;
    finished_o     = 1'b0;
    time_wait_o    = 1'b0;

    if (apply_o) begin
      if (state_i == TCP_CLOSED || closed_q || reconnected_i) begin
        // Answer anything but an RST with an RST. Apply a segment that the receive unit found
        // for the closed session, or compared before a CONNECT, by these rules too, because a
        // CONNECT since then replaced the numbers it was compared with.
        if (!flag_rst) begin
          rst_o = 1'b1;
          if (!flag_ack) begin
            rst_seq_o      = '0;
            rst_ack_o      = reply_ack_q;
            rst_with_ack_o = 1'b1;
          end
        end
      end else if (state_i == TCP_SYN_SENT) begin
        if (flag_ack && !ack_eq_first_q) begin
          rst_o = !flag_rst;
        end else if (flag_rst) begin
          reset_o = flag_ack;
        end else if (flag_syn && flag_ack) begin
          establish_o   = 1'b1;
          ack_owed_o    = 1'b1;
          receive_o     = 1'b1;
          rcv_nxt_o     = seq_next_q;
          state_valid_o = 1'b1;
          state_o       = TCP_ESTABLISHED;
        end
      end else if (!take_fields) begin
        // Not acceptable: an ACK at once, and a FIN again restarts TIME_WAIT
        ack_owed_o  = !flag_rst;
        time_wait_o = !flag_rst && flag_fin && state_i == TCP_TIME_WAIT;
      end else if (flag_rst) begin
        reset_o    = acceptable_q && seq_eq_rcv_q;
        ack_owed_o = acceptable_q && !seq_eq_rcv_q;
      end else if (flag_syn || (flag_ack && ack_beyond_q)) begin
        ack_owed_o = 1'b1;
      end else if (flag_ack) begin
        // Acknowledgment
        if (ack_above_una_q) begin
          advance_o = 1'b1;
          if (fin_acked) begin
            unique case (state_i)
              TCP_FIN_WAIT_1: begin
                state_valid_o = 1'b1;
                state_o       = TCP_FIN_WAIT_2;
                time_wait_o   = 1'b1;
              end
              TCP_CLOSING: begin
                state_valid_o = 1'b1;
                state_o       = TCP_TIME_WAIT;
                time_wait_o   = 1'b1;
              end
              TCP_LAST_ACK: finished_o = 1'b1;
              default: ;
            endcase
          end
        end else begin
          duplicate_o = ack_eq_una_q && empty_q && !flag_syn && !flag_fin && window_same_q &&
              una_below_max_q && sends_data(state_i);
        end

        // Peer window by the segment and ACK numbers that last set it
        window_take_o = window_newer_q;

        // Payload and FIN
        if (early_payload) begin
          ack_owed_o = 1'b1;
        end else if (takes_data(state_i)) begin
          if (kept_q) begin
            receive_o = 1'b1;
            keep_o    = 1'b1;
          end else if (!empty_q) begin
            ack_owed_o = 1'b1;
          end
          if (flag_fin && fin_in_order) begin
            receive_o     = 1'b1;
            rcv_nxt_o     = rcv_fin_q;
            fin_o         = 1'b1;
            ack_owed_o    = 1'b1;
            state_valid_o = 1'b1;
            unique case (state_i)
              TCP_ESTABLISHED: state_o = TCP_CLOSE_WAIT;
              TCP_FIN_WAIT_1:  state_o = fin_acked ? TCP_TIME_WAIT : TCP_CLOSING;
              default:         state_o = TCP_TIME_WAIT;
            endcase
            time_wait_o = state_i == TCP_FIN_WAIT_2 || (state_i == TCP_FIN_WAIT_1 && fin_acked);
          end else if (flag_fin) begin
            ack_owed_o = 1'b1;
          end
        end else if (flag_fin || !empty_q) begin
          ack_owed_o  = 1'b1;
          time_wait_o = flag_fin && state_i == TCP_TIME_WAIT;
        end
      end
    end
  end

  // Count the payload bytes committed to the ring, a cycle after the commit. The byte count is
  // registered apart from the commit flag to keep keep_o's load to one flop.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      received_q <= 1'b0;
      received_bytes_q <= '0;
    end else begin
      received_q <= keep_o;
      received_bytes_q <= kept_bytes_q;
    end
  end

  assign received_o = received_q ? received_bytes_q : '0;

  assert property (@(posedge clk) disable iff (!rst_ni) summary_valid_i |-> !valid_q)
  else $error("tmq_oe_session_receive: summary while the previous one waits");

  assert property (@(posedge clk) disable iff (!rst_ni)
    advance_o || window_take_o || duplicate_o |-> synchronized && flag_ack && !ack_beyond_q)
  else $error("tmq_oe_session_receive: ACK fields taken from a segment without a valid ACK");

  assert property (@(posedge clk) disable iff (!rst_ni) keep_o |-> takes_data(
      state_i
  ) && acceptable_q)
  else $error("tmq_oe_session_receive: payload kept outside the receiving states");

  assert property (@(posedge clk) disable iff (!rst_ni) advance_o |-> !duplicate_o)
  else $error("tmq_oe_session_receive: advancing ACK counted as a duplicate");

endmodule
