// Order-entry receive unit

module tmq_oe_rx
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned RING_W = $clog2(CFG.rx_ring_bytes / 8)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic init_done_i,

    // Only the addresses and ports are read, and sessions past the count are never matched
    // verilator lint_off UNUSEDSIGNAL
    input global_cfg_t                         global_cfg_i,
    input session_cfg_t     [MAX_SESSIONS-1:0] session_cfg_i,
    input session_receive_t [MAX_SESSIONS-1:0] session_receive_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic              mac_rx_valid_i,
    input logic [WORD_W-1:0] mac_rx_data_i,
    input logic [KEEP_W-1:0] mac_rx_keep_i,
    input logic              mac_rx_last_i,
    input logic              mac_rx_error_i,

    output segment_summary_t summary_o,

    output logic                 ring_write_o,
    output logic [SESSION_W-1:0] ring_session_o,
    output logic [   RING_W-1:0] ring_address_o,
    output logic [   WORD_W-1:0] ring_data_o,

    output logic [COUNTERS-1:0][COUNT_STEP_W-1:0] count_step_o
);

  localparam int unsigned SESSIONS = CFG.sessions;
  // Frame byte offsets reach 14 + 65,535, and beat numbers stop at their largest value
  localparam int unsigned FRAME_W = 17;
  localparam int unsigned BEAT_W = FRAME_W - 3;

  typedef logic [FRAME_W-1:0] offset_t;
  typedef logic [BEAT_W-1:0] beat_t;

  // Ones' complement sums kept as a carry-save pair, so no carry ripples in a beat
  typedef struct packed {
    logic [15:0] sum;
    logic [15:0] carry;
  } pair_t;

  // Input stage
  beat_t                                  beat_q;
  logic                                   ignore_q;
  logic                                   ignore;

  // Header stage
  logic                                   head_valid_q;
  logic             [   WORD_W-1:0]       head_data_q;
  logic             [   KEEP_W-1:0]       head_keep_q;
  logic                                   head_last_q;
  logic                                   head_error_q;
  logic                                   head_ignore_q;
  beat_t                                  head_beat_q;
  logic             [          7:0]       head_byte         [KEEP_W];
  logic                                   at_beat           [     8];

  // Header fields and checks
  logic                                   mac_ok_q;
  logic                                   ethertype_ok_q;
  logic                                   version_ok_q;
  logic                                   fragment_ok_q;
  logic                                   protocol_ok_q;
  logic                                   address_ok_q;
  logic                                   ip_checksum_ok_q;
  logic                                   header_fits_q;
  logic                                   covered_q;
  logic             [         15:0]       total_q;
  offset_t                                ip_end_q;
  offset_t                                ip_last_q;
  logic             [         15:0]       pseudo_q;
  logic             [IP_ADDR_W-1:0]       peer_ip_q;
  logic             [         15:0]       local_ip_high_q;
  logic             [         15:0]       seq_high_q;
  logic             [    SEQ_W-1:0]       seq_q;
  logic             [    SEQ_W-1:0]       ack_q;
  logic             [          3:0]       offset_words_q;
  logic             [          7:0]       flags_q;
  logic             [ WINDOW_W-1:0]       peer_window_q;
  logic                                   mss_valid;
  logic             [         15:0]       mss;

  // Checksums
  pair_t                                  ip_sum_q;
  pair_t                                  tcp_sum_q;
  pair_t                                  ip_sum_next;
  pair_t                                  tcp_sum_next;
  logic             [   KEEP_W-1:0]       ip_lanes;
  logic             [   KEEP_W-1:0]       in_datagram;
  logic             [   KEEP_W-1:0]       tcp_lanes;
  logic             [          3:0][15:0] ip_words;
  logic             [          3:0][15:0] tcp_words;

  // Session match
  logic             [ SESSIONS-1:0]       hit;
  logic             [ SESSIONS-1:0]       active;
  logic                                   found_q;
  logic                                   closed_q;
  logic             [SESSION_W-1:0]       session_q;
  session_receive_t                       receive;
  logic             [         16:0]       receive_committed;

  // Placement, first step
  logic                                   place_q;
  logic                                   place_ignore_q;
  logic             [          5:0]       header_bytes;
  logic             [          6:0]       header_end;
  logic             [    SEQ_W-1:0]       behind_q;
  logic             [    SEQ_W-1:0]       ahead_q;
  logic             [         15:0]       length_q;
  logic             [         16:0]       span_q;
  offset_t                                payload_q;
  offset_t                                window_end_q;
  tcp_state_e                             state_q;
  logic             [ WINDOW_W-1:0]       window_q;

  // Placement, second step
  logic                                   window_open;
  logic                                   holds;
  logic                                   early_ok;
  logic                                   takes_data;
  logic                                   keep;
  logic             [         15:0]       remaining;
  logic             [    FRAME_W:0]       reach;
  logic                                   load_q;
  logic                                   keep_q;
  logic                                   acceptable_q;
  logic             [         15:0]       kept_q;
  offset_t                                keep_first_q;
  offset_t                                keep_end_q;

  // Frame end
  logic                                   frame_end;
  logic                                   covers;
  logic                                   complete;
  logic                                   tcp_ok;
  logic                                   drop;
  drop_e                                  reason;
  logic                                   passed;
  logic                                   summary_valid_q;
  logic                                   drop_valid_q;
  drop_e                                  drop_reason_q;
  logic                                   frame_end_q;

  function automatic pair_t add3(logic [15:0] a, logic [15:0] b, logic [15:0] c);
    logic [15:0] majority;
    majority = (a & b) | (a & c) | (b & c);
    return '{sum: a ^ b ^ c, carry: {majority[14:0], majority[15]}};
  endfunction

  // Add four words to a pair modulo 65,535, where a carry out of bit 15 wraps to bit 0
  function automatic pair_t add_words(pair_t pair, logic [3:0][15:0] words);
    pair_t first;
    pair_t second;
    pair_t third;
    first  = add3(pair.sum, pair.carry, words[0]);
    second = add3(words[1], words[2], words[3]);
    third  = add3(first.sum, first.carry, second.sum);
    return add3(third.sum, third.carry, second.carry);
  endfunction

  // The pair is 0 modulo 65,535, which is a good checksum since the sum is never 0 outright
  function automatic logic sums_to_zero(pair_t pair);
    return (pair.sum ^ pair.carry) == '1 || (pair.sum & pair.carry) == '1 ||
        (pair.sum | pair.carry) == '0;
  endfunction

  // Header words of the kept lanes, big-endian
  function automatic logic [3:0][15:0] words_of(logic [WORD_W-1:0] data, logic [KEEP_W-1:0] lanes);
    logic [3:0][15:0] words;
    for (int k = 0; k < 4; k++) begin
      words[k] = {lanes[2*k] ? data[16*k+:8] : 8'h00, lanes[2*k+1] ? data[16*k+8+:8] : 8'h00};
    end
    return words;
  endfunction

  if (SESSIONS < 1 || SESSIONS > MAX_SESSIONS) begin : g_sessions_check
    $error("tmq_oe_rx: sessions must be within 1 to 4");
  end
  if (CFG.rx_ring_bytes < 16 || CFG.rx_ring_bytes > 65536 ||
      (1 << RING_W) * 8 != CFG.rx_ring_bytes)
  begin : g_ring_check
    $error("tmq_oe_rx: rx_ring_bytes must be a power of two from 16 to 65,536");
  end

  // Count beats and mark frames that start before the sweep has ended
  assign ignore = beat_q == '0 ? !init_done_i : ignore_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q   <= '0;
      ignore_q <= 1'b1;
    end else if (mac_rx_valid_i) begin
      ignore_q <= ignore;
      if (mac_rx_last_i) begin
        beat_q <= '0;
      end else if (beat_q != '1) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Register every beat
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= mac_rx_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_rx_valid_i) begin
      head_data_q   <= mac_rx_data_i;
      head_keep_q   <= mac_rx_keep_i;
      head_last_q   <= mac_rx_last_i;
      head_error_q  <= mac_rx_error_i;
      head_ignore_q <= ignore;
      head_beat_q   <= beat_q;
    end
  end

  always_comb begin
    for (int k = 0; k < KEEP_W; k++) begin
      head_byte[k] = head_data_q[8*k+:8];
    end
    for (int b = 0; b < 8; b++) begin
      at_beat[b] = head_valid_q && head_beat_q == beat_t'(b);
    end
  end

  // Ethernet and IP header fields, beats 0 to 4
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_ok_q         <= 1'b0;
      ethertype_ok_q   <= 1'b0;
      version_ok_q     <= 1'b0;
      fragment_ok_q    <= 1'b0;
      protocol_ok_q    <= 1'b0;
      address_ok_q     <= 1'b0;
      ip_checksum_ok_q <= 1'b0;
      total_q          <= '0;
      ip_end_q         <= '0;
      ip_last_q        <= '0;
      pseudo_q         <= '0;
      peer_ip_q        <= '0;
      local_ip_high_q  <= '0;
      seq_high_q       <= '0;
    end else begin
      if (at_beat[0]) begin
        mac_ok_q <= {head_byte[0], head_byte[1], head_byte[2], head_byte[3], head_byte[4],
                     head_byte[5]} == global_cfg_i.mac;
      end
      if (at_beat[1]) begin
        ethertype_ok_q <= {head_byte[4], head_byte[5]} == ETHERTYPE_IPV4;
        version_ok_q   <= head_byte[6] == 8'h45;
      end
      if (at_beat[2]) begin
        total_q       <= {head_byte[0], head_byte[1]};
        ip_end_q      <= offset_t'({head_byte[0], head_byte[1]}) + offset_t'(ETH_HEADER_BYTES);
        ip_last_q     <= offset_t'({head_byte[0], head_byte[1]}) + offset_t'(ETH_HEADER_BYTES - 1);
        // TCP length and protocol of the pseudo-header: total - 20 + 6
        pseudo_q      <= {head_byte[0], head_byte[1]} - 16'd14;
        fragment_ok_q <= head_byte[4][5:0] == '0 && head_byte[5] == '0;
        protocol_ok_q <= head_byte[7] == IP_PROTOCOL_TCP;
      end
      if (at_beat[3]) begin
        peer_ip_q       <= {head_byte[2], head_byte[3], head_byte[4], head_byte[5]};
        local_ip_high_q <= {head_byte[6], head_byte[7]};
      end
      if (at_beat[4]) begin
        address_ok_q     <= mac_ok_q && {local_ip_high_q, head_byte[0], head_byte[1]} ==
            global_cfg_i.ip;
        ip_checksum_ok_q <= sums_to_zero(ip_sum_next);
        seq_high_q <= {head_byte[6], head_byte[7]};
      end
    end
  end

  // Sum the IP header, bytes 14 to 33
  always_comb begin
    case (head_beat_q)
      beat_t'(1): ip_lanes = 8'hc0;
      beat_t'(2), beat_t'(3): ip_lanes = 8'hff;
      beat_t'(4): ip_lanes = 8'h03;
      default: ip_lanes = 8'h00;
    endcase
  end

  assign ip_words    = words_of(head_data_q, ip_lanes);
  assign ip_sum_next = add_words(head_beat_q == '0 ? '0 : ip_sum_q, ip_words);

  // Sum the TCP segment from byte 26, so the addresses count for the pseudo-header, up to the
  // IP total length. Bytes 24 and 25 give their word to the rest of the pseudo-header.
  always_comb begin
    if (head_beat_q < ip_last_q[FRAME_W-1:3]) begin
      in_datagram = '1;
    end else if (head_beat_q == ip_last_q[FRAME_W-1:3]) begin
      in_datagram = KEEP_W'(8'hff >> (3'd7 - ip_last_q[2:0]));
    end else begin
      in_datagram = '0;
    end
    if (head_beat_q >= beat_t'(4)) begin
      tcp_lanes = in_datagram;
    end else if (head_beat_q == beat_t'(3)) begin
      tcp_lanes = in_datagram & 8'hfc;
    end else begin
      tcp_lanes = '0;
    end
    tcp_words = words_of(head_data_q, tcp_lanes);
    if (head_beat_q == beat_t'(3)) begin
      tcp_words[0] = pseudo_q;
    end
  end

  assign tcp_sum_next = add_words(head_beat_q == '0 ? '0 : tcp_sum_q, tcp_words);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ip_sum_q  <= '0;
      tcp_sum_q <= '0;
    end else if (head_valid_q) begin
      ip_sum_q  <= ip_sum_next;
      tcp_sum_q <= tcp_sum_next;
    end
  end

  // Match the peer address and both ports at beat 4, an open session ahead of a closed one
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      hit[s] = session_cfg_i[s].peer_ip == peer_ip_q &&
          session_cfg_i[s].peer_port == {head_byte[2], head_byte[3]} &&
          session_cfg_i[s].local_port == {head_byte[4], head_byte[5]};
      active[s] = hit[s] && session_receive_i[s].state != TCP_CLOSED;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q   <= 1'b0;
      closed_q  <= 1'b0;
      session_q <= '0;
    end else if (at_beat[4]) begin
      found_q  <= hit != '0;
      closed_q <= active == '0;
      for (int s = SESSIONS - 1; s >= 0; s--) begin
        if (hit[s] && (active[s] || active == '0)) begin
          session_q <= SESSION_W'(s);
        end
      end
    end
  end

  // Take the session's receive state with the TCP fields of beat 5
  assign receive           = session_receive_i[session_q];
  assign receive_committed = receive.committed[16:0];
  assign header_bytes      = {head_byte[6][7:4], 2'b00};
  assign header_end        = 7'(IP_HEADER_BYTES) + 7'(header_bytes);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      place_q        <= 1'b0;
      place_ignore_q <= 1'b1;
      header_fits_q  <= 1'b0;
      seq_q          <= '0;
      ack_q          <= '0;
      offset_words_q <= '0;
      flags_q        <= '0;
      behind_q       <= '0;
      ahead_q        <= '0;
      length_q       <= '0;
      span_q         <= '0;
      payload_q      <= '0;
      window_end_q   <= '0;
      state_q        <= TCP_CLOSED;
      window_q       <= '0;
    end else begin
      place_q <= at_beat[5];
      if (at_beat[0]) begin
        header_fits_q <= 1'b0;
      end
      if (at_beat[5]) begin
        place_ignore_q <= head_ignore_q;
        header_fits_q <= head_byte[6][7:4] >= 4'd5 && total_q >= 16'(header_end);
        seq_q <= {seq_high_q, head_byte[0], head_byte[1]};
        ack_q <= {head_byte[2], head_byte[3], head_byte[4], head_byte[5]};
        offset_words_q <= head_byte[6][7:4];
        flags_q <= head_byte[7];
        behind_q <= receive.rcv_nxt - {seq_high_q, head_byte[0], head_byte[1]};
        ahead_q <= {seq_high_q, head_byte[0], head_byte[1]} - receive.rcv_nxt;
        length_q <= total_q - 16'(header_end);
        span_q <= 17'(total_q) - 17'(header_end - 7'(head_byte[7][TCP_FIN]));
        payload_q <= offset_t'(ETH_HEADER_BYTES) + offset_t'(header_end);
        window_end_q   <= offset_t'(ETH_HEADER_BYTES) + offset_t'(header_end) +
            offset_t'(receive.window);
        state_q <= receive.state;
        window_q <= receive.window;
      end
    end
  end

  // Window and the end of the header
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_window_q <= '0;
      covered_q     <= 1'b0;
    end else begin
      if (at_beat[0]) begin
        covered_q <= 1'b0;
      end
      if (at_beat[6]) begin
        peer_window_q <= {head_byte[0], head_byte[1]};
      end
      if (head_valid_q && head_beat_q >= beat_t'(3) && covers) begin
        covered_q <= 1'b1;
      end
    end
  end

  // MSS option, wherever it sits in the option list
  tmq_oe_rx_options #(
      .BEAT_W(BEAT_W)
  ) u_options (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .beat_valid_i  (head_valid_q),
      .beat_data_i   (head_data_q),
      .beat_index_i  (head_beat_q),
      .offset_words_i(offset_words_q),
      .mss_valid_o   (mss_valid),
      .mss_o         (mss)
  );

  // Trim the payload to the bytes from rcv_nxt up to the window's right edge
  assign window_open = window_q != '0;
  assign holds = behind_q[SEQ_W-1:16] == '0 && behind_q[15:0] < length_q;
  assign early_ok = ethertype_ok_q && version_ok_q && fragment_ok_q && protocol_ok_q &&
      address_ok_q && ip_checksum_ok_q && header_fits_q;
  assign takes_data = state_q inside {TCP_ESTABLISHED, TCP_FIN_WAIT_1, TCP_FIN_WAIT_2} &&
      flags_q[TCP_ACK] && !flags_q[TCP_SYN] && !flags_q[TCP_RST];
  assign keep = !place_ignore_q && found_q && !closed_q && early_ok && takes_data && holds &&
      window_open;
  assign remaining = length_q - behind_q[15:0];
  assign reach = (FRAME_W + 1)'(window_end_q) + (FRAME_W + 1)'(behind_q[15:0]);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q       <= 1'b0;
      keep_q       <= 1'b0;
      acceptable_q <= 1'b0;
      kept_q       <= '0;
      keep_first_q <= '0;
      keep_end_q   <= '0;
    end else begin
      load_q <= place_q;
      if (place_q) begin
        keep_q       <= keep;
        kept_q       <= !keep ? '0 : remaining < window_q ? remaining : window_q;
        keep_first_q <= payload_q + offset_t'(behind_q[15:0]);
        keep_end_q   <= reach < (FRAME_W + 1)'(ip_end_q) ? offset_t'(reach) : ip_end_q;
        if (span_q == '0) begin
          acceptable_q <= window_open ? ahead_q < SEQ_W'(window_q) : ahead_q == '0;
        end else begin
          acceptable_q <= window_open && behind_q < SEQ_W'(span_q);
        end
      end
    end
  end

  // Judge the frame at its last beat, in the order of the drop reasons
  assign frame_end = head_valid_q && head_last_q;
  assign covers = head_beat_q > ip_last_q[FRAME_W-1:3] ||
      (head_beat_q == ip_last_q[FRAME_W-1:3] && head_keep_q[ip_last_q[2:0]]);
  // The header takes at least seven beats, and fields from earlier beats are settled by then
  assign complete = head_beat_q >= beat_t'(6) && header_fits_q && (covered_q || covers);
  assign tcp_ok = sums_to_zero(tcp_sum_next);

  always_comb begin
    drop   = 1'b1;
    reason = DROP_LENGTH;
    if (!complete) begin
      reason = DROP_LENGTH;
    end else if (!ethertype_ok_q) begin
      reason = DROP_NOT_IPV4;
    end else if (!version_ok_q || !fragment_ok_q) begin
      reason = DROP_IP_HEADER;
    end else if (!protocol_ok_q) begin
      reason = DROP_NOT_TCP;
    end else if (!address_ok_q) begin
      reason = DROP_ADDRESS;
    end else if (!ip_checksum_ok_q) begin
      reason = DROP_IP_CHECKSUM;
    end else if (!tcp_ok) begin
      reason = DROP_TCP_CHECKSUM;
    end else if (!found_q || closed_q) begin
      reason = DROP_NO_SESSION;
    end else if (head_error_q) begin
      reason = DROP_MAC_ERROR;
    end else begin
      drop = 1'b0;
    end
  end

  // A segment for a closed session still goes to the session unit, which answers it
  assign passed = complete && ethertype_ok_q && version_ok_q && fragment_ok_q && protocol_ok_q &&
      address_ok_q && ip_checksum_ok_q && tcp_ok && found_q && !head_error_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_valid_q <= 1'b0;
      drop_valid_q    <= 1'b0;
      drop_reason_q   <= DROP_LENGTH;
      frame_end_q     <= 1'b0;
    end else begin
      summary_valid_q <= frame_end && !head_ignore_q && passed;
      drop_valid_q    <= frame_end && !head_ignore_q && drop;
      frame_end_q     <= frame_end && !head_ignore_q;
      if (frame_end) begin
        drop_reason_q <= reason;
      end
    end
  end

  assign summary_o = '{
          valid: summary_valid_q,
          session: session_q,
          flags: flags_q[5:0],
          seq: seq_q,
          ack: ack_q,
          window: peer_window_q,
          length: length_q,
          kept: kept_q,
          acceptable: acceptable_q,
          mss_valid: mss_valid,
          mss: mss,
          closed: closed_q
      };

  // Count kept frames and drops by reason. The session unit counts the bytes it commits.
  always_comb begin
    count_step_o = '0;
    if (summary_valid_q && !closed_q) begin
      count_step_o[COUNT_RX_FRAMES] = COUNT_STEP_W'(1);
    end
    if (drop_valid_q) begin
      count_step_o[COUNT_DROPS+32'(drop_reason_q)] = COUNT_STEP_W'(1);
    end
  end

  tmq_oe_rx_assemble #(
      .CFG    (CFG),
      .FRAME_W(FRAME_W)
  ) u_assemble (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .select_i          (at_beat[5]),
      .select_session_i  (session_q),
      .select_committed_i(receive_committed),
      .load_i            (load_q),
      .keep_i            (keep_q),
      .keep_first_i      (keep_first_q),
      .keep_end_i        (keep_end_q),
      .kept_i            (kept_q),
      .beat_valid_i      (head_valid_q),
      .beat_data_i       (head_data_q),
      .beat_index_i      (head_beat_q),
      .beat_last_i       (head_last_q),
      .beat_commit_i     (passed && !closed_q),
      .ring_write_o      (ring_write_o),
      .ring_session_o    (ring_session_o),
      .ring_address_o    (ring_address_o),
      .ring_data_o       (ring_data_o)
  );

  // Every frame outside the sweep ends in a summary, a drop, or both for a closed session
  assert property (@(posedge clk) disable iff (!rst_ni)
    frame_end_q |-> summary_valid_q || drop_valid_q)
  else $error("tmq_oe_rx: frame ended with neither a summary nor a drop");

  assert property (@(posedge clk) disable iff (!rst_ni)
    !frame_end_q |-> !summary_valid_q && !drop_valid_q)
  else $error("tmq_oe_rx: summary or drop without a frame end");

  assert property (@(posedge clk) disable iff (!rst_ni)
    summary_valid_q |-> drop_valid_q == closed_q &&
      (!closed_q || drop_reason_q == DROP_NO_SESSION))
  else $error("tmq_oe_rx: summary counted as a drop, or a closed session's not counted");

  // Nothing leaves during the sweep
  assert property (@(posedge clk) disable iff (!rst_ni)
    !init_done_i |-> !summary_o.valid && !ring_write_o && count_step_o == '0)
  else $error("tmq_oe_rx: output during the initialization sweep");

  // Kept bytes lie inside the payload and the window
  assert property (@(posedge clk) disable iff (!rst_ni)
    summary_valid_q |-> kept_q <= length_q && kept_q <= window_q && (kept_q == '0 || keep_q))
  else $error("tmq_oe_rx: kept bytes outside the payload or the window");

  // Ring writes only for the frame's own open session
  assert property (@(posedge clk) disable iff (!rst_ni)
    ring_write_o |-> found_q && !closed_q && ring_session_o == session_q)
  else $error("tmq_oe_rx: ring write for a session not matched");

endmodule
