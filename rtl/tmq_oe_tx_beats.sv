// Order-entry transmit beats and checksums

module tmq_oe_tx_beats
  import tmq_oe_pkg::*;
#(
    parameter int unsigned SESSIONS = 4
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Only the addresses and the TTL are read
    // verilator lint_off UNUSEDSIGNAL
    input global_cfg_t                                   global_cfg_i,
    input session_cfg_t [SESSIONS-1:0]                   session_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [SESSIONS-1:0][            15:0] ip_id_i,
    output logic        [SESSIONS-1:0]                   sums_ready_o,

    // Frame start in the segment choice cycle, which loads the first beat
    input logic                 start_i,
    input logic [SESSION_W-1:0] start_session_i,
    input logic                 start_syn_i,
    input logic [    SEQ_W-1:0] start_seq_i,
    input logic [    SEQ_W-1:0] start_ack_i,
    input logic [ WINDOW_W-1:0] start_window_i,

    // Payload length and flags, then the payload's checksum sum
    input logic             length_valid_i,
    input logic [     15:0] length_i,
    input logic [      5:0] flags_i,
    input logic             sum_valid_i,
    input logic [SUM_W-1:0] sum_i,

    input  logic              word_valid_i,
    input  logic [WORD_W-1:0] word_i,
    output logic              word_take_o,

    output logic              mac_valid_o,
    input  logic              mac_ready_i,
    output logic [WORD_W-1:0] mac_data_o,
    output logic [KEEP_W-1:0] mac_keep_o,
    output logic              mac_last_o,
    output logic              last_first_o,
    output logic              frame_end_o,
    output logic [      15:0] frame_bytes_o
);

  localparam int unsigned BEAT_W = 14;
  localparam int unsigned PRE_W = SUM_W + 3;
  localparam int unsigned HEADER_W = SUM_W + 4;
  localparam int unsigned TOTAL_W = SUM_W + 5;
  localparam int unsigned PAYLOAD_BEAT = 6;
  localparam logic [15:0] IP_FIXED = 16'h4500 + 16'h4000 + 16'(IP_HEADER_BYTES + TCP_HEADER_BYTES);
  localparam logic [15:0] TCP_FIXED = 16'(IP_PROTOCOL_TCP) + 16'(TCP_HEADER_BYTES);
  localparam logic [15:0] MSS_OPTION = 16'h0204;
  localparam logic [15:0] MSS_FLOOR = 16'd64;

  typedef logic [KEEP_W-1:0][7:0] beat_t;

  function automatic logic [SUM_W-1:0] fold_pre(logic [PRE_W-1:0] sum);
    logic [SUM_W:0] partial;
    partial = (SUM_W + 1)'(sum[SUM_W-1:0]) + (SUM_W + 1)'(sum[PRE_W-1:SUM_W]);
    return partial[SUM_W-1:0] + SUM_W'(partial[SUM_W]);
  endfunction

  // Constant sums of each session, kept with the identification and TTL they hold
  logic [SESSIONS-1:0][PRE_W-1:0] ip_pre_q;
  logic [SESSIONS-1:0][PRE_W-1:0] tcp_pre_q;
  logic [SESSIONS-1:0][     15:0] id_pre_q;
  logic [SESSIONS-1:0][SUM_W-1:0] ip_const_q;
  logic [SESSIONS-1:0][SUM_W-1:0] tcp_const_q;
  logic [SESSIONS-1:0][     15:0] id_const_q;
  logic [          7:0]           ttl_pre_q;
  logic [          7:0]           ttl_const_q;
  logic [          1:0]           warm_q;

  // Frame fields
  logic                           active_q;
  logic                           started_q;
  logic                           done_q;
  logic                           syn_q;
  logic [            SEQ_W-1:0]   seq_q;
  logic [            SEQ_W-1:0]   ack_q;
  logic [         WINDOW_W-1:0]   window_q;
  logic [                 15:0]   id_q;
  logic [                  7:0]   ttl_q;
  logic [                 31:0]   mac_low_q;
  logic [        IP_ADDR_W-1:0]   ip_q;
  logic [        IP_ADDR_W-1:0]   peer_ip_q;
  logic [           PORT_W-1:0]   local_port_q;
  logic [           PORT_W-1:0]   peer_port_q;
  logic [                 15:0]   mss_q;
  logic [            SUM_W-1:0]   ip_base_q;
  logic [            SUM_W-1:0]   tcp_base_q;

  // Length, flags and the shape of the frame's end
  logic                           length_known_q;
  logic                           payload_q;
  logic [                  5:0]   flags_q;
  logic [                 15:0]   total_length_q;
  logic [                 15:0]   total_length;
  logic [           BEAT_W-1:0]   last_beat_q;
  logic [           KEEP_W-1:0]   last_keep_q;
  logic [                 15:0]   frame_bytes_q;

  // Checksum stages
  logic [           PRE_W-1:0]    tcp_fields_q;
  logic [             SUM_W:0]    ip_sum;
  logic [           SUM_W-1:0]    ip_check_q;
  logic                           ip_ready_q;
  logic [        HEADER_W-1:0]    header_q;
  logic [         TOTAL_W-1:0]    total_q;
  logic                           total_valid_q;
  logic [             SUM_W:0]    tcp_fold;
  logic [           SUM_W-1:0]    tcp_check_q;
  logic                           tcp_ready_q;

  // Beats
  logic [           BEAT_W-1:0]   beat_q;
  logic [           WORD_W-1:16]  held_q;
  logic                           out_free;
  logic                           beat_ready;
  logic                           beat_load;
  logic                           beat_last;
  beat_t                          beat;
  beat_t                          first_beat;
  logic                           valid_q;
  beat_t                          data_q;
  logic [           KEEP_W-1:0]   keep_q;
  logic                           last_q;
  logic                           last_offered_q;

  // Constant sums: addresses, ports and fixed fields, then the carries folded in
  always_ff @(posedge clk) begin
    for (int s = 0; s < SESSIONS; s++) begin
      ip_pre_q[s] <= PRE_W'(IP_FIXED) + PRE_W'({global_cfg_i.ttl, IP_PROTOCOL_TCP}) +
          PRE_W'(global_cfg_i.ip[31:16]) + PRE_W'(global_cfg_i.ip[15:0]) +
          PRE_W'(session_cfg_i[s].peer_ip[31:16]) + PRE_W'(session_cfg_i[s].peer_ip[15:0]) +
          PRE_W'(ip_id_i[s]);
      tcp_pre_q[s] <= PRE_W'(TCP_FIXED) + PRE_W'(global_cfg_i.ip[31:16]) +
          PRE_W'(global_cfg_i.ip[15:0]) + PRE_W'(session_cfg_i[s].peer_ip[31:16]) +
          PRE_W'(session_cfg_i[s].peer_ip[15:0]) + PRE_W'(session_cfg_i[s].local_port) +
          PRE_W'(session_cfg_i[s].peer_port);
      id_pre_q[s] <= ip_id_i[s];
      ip_const_q[s] <= fold_pre(ip_pre_q[s]);
      tcp_const_q[s] <= fold_pre(tcp_pre_q[s]);
      id_const_q[s] <= id_pre_q[s];
    end
    ttl_pre_q   <= global_cfg_i.ttl;
    ttl_const_q <= ttl_pre_q;
  end

  // A session may start a frame only once its sums hold its identification and the TTL
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q <= '0;
    end else begin
      warm_q <= {warm_q[0], 1'b1};
    end
  end

  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      sums_ready_o[s] = warm_q[1] && id_const_q[s] == ip_id_i[s] &&
          ttl_const_q == global_cfg_i.ttl;
    end
  end

  // Capture the header fields in the choice cycle
  always_ff @(posedge clk) begin
    if (start_i) begin
      syn_q <= start_syn_i;
      seq_q <= start_seq_i;
      ack_q <= start_ack_i;
      window_q <= start_window_i;
      id_q <= id_const_q[start_session_i];
      ttl_q <= ttl_const_q;
      mac_low_q <= global_cfg_i.mac[31:0];
      ip_q <= global_cfg_i.ip;
      peer_ip_q <= session_cfg_i[start_session_i].peer_ip;
      local_port_q <= session_cfg_i[start_session_i].local_port;
      peer_port_q <= session_cfg_i[start_session_i].peer_port;
      mss_q <= session_cfg_i[start_session_i].mss < MSS_FLOOR ? MSS_FLOOR :
          session_cfg_i[start_session_i].mss;
      ip_base_q <= ip_const_q[start_session_i];
      tcp_base_q <= tcp_const_q[start_session_i];
    end
  end

  // TCP header fields that do not depend on the length, in the first beat's cycle
  always_ff @(posedge clk) begin
    if (started_q) begin
      tcp_fields_q <= PRE_W'(seq_q[31:16]) + PRE_W'(seq_q[15:0]) + PRE_W'(ack_q[31:16]) +
          PRE_W'(ack_q[15:0]) + PRE_W'(window_q) + PRE_W'(tcp_base_q) +
          (syn_q ? PRE_W'(MSS_OPTION) + PRE_W'(mss_q) + PRE_W'(4) : '0);
    end
  end

  // Length known: IP checksum, TCP header sum and the frame's shape
  assign ip_sum = (SUM_W + 1)'(ip_base_q) + (SUM_W + 1)'(syn_q ? 16'd4 : length_i);
  assign total_length = syn_q ? 16'(IP_HEADER_BYTES + TCP_SYN_HEADER_BYTES) :
      16'(IP_HEADER_BYTES + TCP_HEADER_BYTES) + length_i;

  always_ff @(posedge clk) begin
    if (length_valid_i) begin
      ip_check_q <= ~(ip_sum[SUM_W-1:0] + SUM_W'(ip_sum[SUM_W]));
      header_q <= HEADER_W'(tcp_fields_q) + HEADER_W'(length_i) +
          HEADER_W'({syn_q ? 4'd6 : 4'd5, 6'b0, flags_i});
      flags_q <= flags_i;
      payload_q <= length_i != '0;
      total_length_q <= total_length;
      last_beat_q <= length_i == '0 ? BEAT_W'(PAYLOAD_BEAT + 1) :
          BEAT_W'(PAYLOAD_BEAT) + BEAT_W'(length_i[15:3]);
      last_keep_q <= length_i == '0 ? KEEP_W'(8'h0F) : KEEP_W'(8'h3F);
      frame_bytes_q <= length_i == '0 ? 16'(MIN_FRAME_BYTES) : 16'(HEADER_BYTES) + length_i;
    end
    if (sum_valid_i) begin
      total_q <= TOTAL_W'(header_q) + TOTAL_W'(sum_i);
    end
    if (total_valid_q) begin
      tcp_check_q <= ~(tcp_fold[SUM_W-1:0] + SUM_W'(tcp_fold[SUM_W]));
    end
  end

  assign tcp_fold = (SUM_W + 1)'(total_q[SUM_W-1:0]) + (SUM_W + 1)'(total_q[TOTAL_W-1:SUM_W]);
  assign frame_bytes_o = frame_bytes_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      started_q <= 1'b0;
      length_known_q <= 1'b0;
      ip_ready_q <= 1'b0;
      total_valid_q <= 1'b0;
      tcp_ready_q <= 1'b0;
    end else begin
      started_q <= start_i;
      total_valid_q <= sum_valid_i;
      if (start_i) begin
        active_q <= 1'b1;
        length_known_q <= 1'b0;
        ip_ready_q <= 1'b0;
        tcp_ready_q <= 1'b0;
      end else begin
        if (frame_end_o) begin
          active_q <= 1'b0;
        end
        if (length_valid_i) begin
          length_known_q <= 1'b1;
          ip_ready_q <= 1'b1;
        end
        if (total_valid_q) begin
          tcp_ready_q <= 1'b1;
        end
      end
    end
  end

  // First beat: the peer's MAC address and the start of the block's own
  always_comb begin
    logic [MAC_ADDR_W-1:0] peer_mac;
    peer_mac = session_cfg_i[start_session_i].peer_mac;
    for (int k = 0; k < 6; k++) begin
      first_beat[k] = peer_mac[8*(5-k)+:8];
    end
    first_beat[6] = global_cfg_i.mac[47:40];
    first_beat[7] = global_cfg_i.mac[39:32];
  end

  // Later beats in order
  assign beat_last = beat_q > BEAT_W'(PAYLOAD_BEAT) && beat_q == last_beat_q;

  always_comb begin
    beat = '0;
    unique case (beat_q)
      BEAT_W'(1): beat = {8'h00, 8'h45, ETHERTYPE_IPV4[7:0], ETHERTYPE_IPV4[15:8], mac_low_q[7:0],
                          mac_low_q[15:8], mac_low_q[23:16], mac_low_q[31:24]};
      BEAT_W'(2): begin
        logic [15:0] length_field;
        length_field = length_known_q ? total_length_q : total_length;
        beat = {IP_PROTOCOL_TCP, ttl_q, 8'h00, 8'h40, id_q[7:0], id_q[15:8], length_field[7:0],
                length_field[15:8]};
      end
      BEAT_W'(3): beat = {peer_ip_q[23:16], peer_ip_q[31:24], ip_q[7:0], ip_q[15:8], ip_q[23:16],
                          ip_q[31:24], ip_check_q[7:0], ip_check_q[15:8]};
      BEAT_W'(4): beat = {seq_q[23:16], seq_q[31:24], peer_port_q[7:0], peer_port_q[15:8],
                          local_port_q[7:0], local_port_q[15:8], peer_ip_q[7:0], peer_ip_q[15:8]};
      BEAT_W'(5): beat = {2'b0, flags_q, syn_q ? 8'h60 : 8'h50, ack_q[7:0], ack_q[15:8],
                          ack_q[23:16], ack_q[31:24], seq_q[7:0], seq_q[15:8]};
      BEAT_W'(PAYLOAD_BEAT): begin
        beat = {16'h0, 16'h0, tcp_check_q[7:0], tcp_check_q[15:8], window_q[7:0], window_q[15:8]};
        if (syn_q) begin
          beat[6] = MSS_OPTION[15:8];
          beat[7] = MSS_OPTION[7:0];
        end else if (payload_q) begin
          beat[6] = word_i[7:0];
          beat[7] = word_i[15:8];
        end
      end
      default: begin
        if (syn_q) begin
          beat = {48'h0, mss_q[7:0], mss_q[15:8]};
        end else if (payload_q) begin
          beat = {beat_last ? 16'h0 : word_i[15:0], held_q[63:16]};
        end
      end
    endcase
  end

  // Each beat waits for what it carries, which the pipeline has always delivered by then
  always_comb begin
    unique case (beat_q)
      BEAT_W'(0), BEAT_W'(1): beat_ready = 1'b1;
      BEAT_W'(2): beat_ready = length_known_q || length_valid_i;
      BEAT_W'(3), BEAT_W'(4): beat_ready = ip_ready_q;
      BEAT_W'(5): beat_ready = length_known_q;
      BEAT_W'(PAYLOAD_BEAT): beat_ready = tcp_ready_q && (!payload_q || word_valid_i);
      default: beat_ready = length_known_q && (!payload_q || beat_last || word_valid_i);
    endcase
  end

  assign out_free = !valid_q || mac_ready_i;
  assign beat_load = active_q && !done_q && out_free && beat_ready && !start_i;
  assign word_take_o = beat_load && payload_q && !syn_q && beat_q >= BEAT_W'(PAYLOAD_BEAT) &&
      !beat_last;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      done_q <= 1'b0;
      valid_q <= 1'b0;
      last_q <= 1'b0;
      last_offered_q <= 1'b0;
    end else begin
      if (start_i) begin
        beat_q <= BEAT_W'(1);
        done_q <= 1'b0;
      end else if (beat_load) begin
        beat_q <= beat_q + BEAT_W'(1);
        done_q <= beat_last;
      end
      if (start_i || beat_load) begin
        valid_q <= 1'b1;
        last_q  <= !start_i && beat_last;
      end else if (mac_ready_i) begin
        valid_q <= 1'b0;
        last_q  <= 1'b0;
      end
      last_offered_q <= valid_q && last_q && !mac_ready_i;
    end
  end

  always_ff @(posedge clk) begin
    if (start_i) begin
      data_q <= first_beat;
      keep_q <= '1;
    end else if (beat_load) begin
      data_q <= beat;
      keep_q <= beat_last ? last_keep_q : '1;
    end
    if (word_take_o) begin
      held_q <= word_i[WORD_W-1:16];
    end
  end

  assign mac_valid_o = valid_q;
  assign mac_data_o = data_q;
  assign mac_keep_o = keep_q;
  assign mac_last_o = last_q;
  assign last_first_o = valid_q && last_q && !last_offered_q;
  assign frame_end_o = valid_q && last_q && mac_ready_i;

  // Handshake on the MAC port
  assert property (@(posedge clk) disable iff (!rst_ni)
    mac_valid_o && !mac_ready_i |=> mac_valid_o && $stable(
      mac_data_o
  ) && $stable(
      mac_keep_o
  ) && $stable(
      mac_last_o
  ))
  else $error("tmq_oe_tx_beats: beat changed or dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    mac_valid_o && !(mac_ready_i && mac_last_o) |=> mac_valid_o)
  else $error("tmq_oe_tx_beats: valid dropped inside a frame");

  assert property (@(posedge clk) disable iff (!rst_ni)
    mac_valid_o && !mac_last_o |-> mac_keep_o == '1)
  else $error("tmq_oe_tx_beats: keep not full before the last beat");

  assert property (@(posedge clk) disable iff (!rst_ni)
    mac_valid_o && mac_last_o |-> mac_keep_o[0] && ((mac_keep_o + KEEP_W'(1)) & mac_keep_o) == '0)
  else $error("tmq_oe_tx_beats: keep not contiguous on the last beat");

  // One frame at a time, never an empty output inside it
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> !active_q && out_free)
  else $error("tmq_oe_tx_beats: frame started while another is open");

  assert property (@(posedge clk) disable iff (!rst_ni)
    active_q && !done_q && !start_i && out_free |-> beat_ready)
  else $error("tmq_oe_tx_beats: beat not ready when due");

  assert property (@(posedge clk) disable iff (!rst_ni) sum_valid_i |-> length_known_q)
  else $error("tmq_oe_tx_beats: payload sum before the length");

  assert property (@(posedge clk) disable iff (!rst_ni) length_valid_i |-> active_q && !length_known_q)
  else $error("tmq_oe_tx_beats: length outside a frame or given twice");

endmodule
