// Order-entry exchange model

package tmq_oe_exchange_pkg;

  // Every function takes the session index as an int and most read only its low bits
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned MAX_SESSIONS = 4;
  localparam int unsigned ETH_BYTES = 14;
  localparam int unsigned IP_BYTES = 20;
  localparam int unsigned TCP_BYTES = 20;
  localparam int unsigned HEADER_BYTES = ETH_BYTES + IP_BYTES + TCP_BYTES;
  localparam int unsigned MIN_FRAME_BYTES = 60;
  localparam int unsigned DEFAULT_MSS = 536;
  localparam int unsigned MAX_WINDOW = 65535;
  localparam int unsigned MAX_MESSAGE_BYTES = 64;

  typedef bit [7:0] byte_q[$];

  // TCP flags
  localparam bit [7:0] FLAG_FIN = 8'h01;
  localparam bit [7:0] FLAG_SYN = 8'h02;
  localparam bit [7:0] FLAG_RST = 8'h04;
  localparam bit [7:0] FLAG_PSH = 8'h08;
  localparam bit [7:0] FLAG_ACK = 8'h10;

  // Message types
  localparam bit [7:0] TYPE_NEW = 8'h01;
  localparam bit [7:0] TYPE_REPLACE = 8'h02;
  localparam bit [7:0] TYPE_CANCEL = 8'h03;
  localparam bit [7:0] TYPE_HEARTBEAT = 8'h04;
  localparam bit [7:0] TYPE_ACCEPTED = 8'h11;
  localparam bit [7:0] TYPE_REPLACED = 8'h12;
  localparam bit [7:0] TYPE_CANCELED = 8'h13;
  localparam bit [7:0] TYPE_REJECTED = 8'h14;
  localparam bit [7:0] TYPE_EXECUTED = 8'h15;

  localparam bit [7:0] REASON_UNKNOWN = 8'd1;

  // Exchange side of a session
  typedef enum int {
    PEER_CLOSED,
    PEER_LISTEN,
    PEER_SYN_RCVD,
    PEER_ESTABLISHED,
    PEER_CLOSE_WAIT,
    PEER_LAST_ACK,
    PEER_FIN_WAIT_1,
    PEER_FIN_WAIT_2,
    PEER_CLOSING,
    PEER_TIME_WAIT
  } peer_state_e;

  // Directed RST from the exchange, placed against the block's rcv_nxt
  typedef enum int {
    RST_NONE,
    RST_AT_RCV_NXT,
    RST_IN_WINDOW,
    RST_OUTSIDE,
    RST_AT_SND_NXT
  } rst_kind_e;

  // Persist probe of the exchange while the block's window is closed
  typedef enum int {
    PROBE_BYTE,
    PROBE_BELOW,
    PROBE_OFF
  } probe_kind_e;

  // One frame, every field as found
  typedef struct {
    bit          complete;
    bit [47:0]   dst_mac;
    bit [47:0]   src_mac;
    bit [15:0]   ether_type;
    bit [7:0]    version_ihl;
    bit [7:0]    tos;
    bit [15:0]   total_length;
    bit [15:0]   id;
    bit [15:0]   fragment;
    bit [7:0]    ttl;
    bit [7:0]    protocol;
    bit [31:0]   src_ip;
    bit [31:0]   dst_ip;
    bit [15:0]   src_port;
    bit [15:0]   dst_port;
    bit [31:0]   seq;
    bit [31:0]   ack;
    bit [7:0]    data_offset;
    bit [7:0]    flags;
    bit [15:0]   window;
    bit [15:0]   urgent;
    int unsigned mss;
    bit          ip_checksum_ok;
    bit          tcp_checksum_ok;
    int unsigned frame_bytes;
    byte_q       payload;
  } frame_t;

  // One segment of a session as logged
  typedef struct {
    longint      cycle;
    bit [31:0]   seq;
    bit [31:0]   ack;
    bit [7:0]    flags;
    bit [15:0]   window;
    bit [15:0]   id;
    int unsigned length;
    int unsigned mss;
  } segment_t;

  // Sequence space order
  function automatic bit seq_lt(bit [31:0] a, bit [31:0] b);
    return $signed(a - b) < 0;
  endfunction

  function automatic bit seq_le(bit [31:0] a, bit [31:0] b);
    return $signed(a - b) <= 0;
  endfunction

  function automatic bit [31:0] seq_max(bit [31:0] a, bit [31:0] b);
    return seq_lt(a, b) ? b : a;
  endfunction

  // Little-endian message fields
  function automatic bit [31:0] get_le(byte_q data, int unsigned offset, int unsigned count);
    bit [31:0] value = '0;
    for (int unsigned i = 0; i < count; i++) value |= 32'(data[offset+i]) << (8 * i);
    return value;
  endfunction

  function automatic void put_le(ref byte_q data, input int unsigned offset, input int unsigned count,
                                 input bit [31:0] value);
    for (int unsigned i = 0; i < count; i++) data[offset+i] = value[8*i+:8];
  endfunction

  // Big-endian header fields
  function automatic bit [31:0] get_be(byte_q data, int unsigned offset, int unsigned count);
    bit [31:0] value = '0;
    for (int unsigned i = 0; i < count; i++) value = (value << 8) | 32'(data[offset+i]);
    return value;
  endfunction

  function automatic void put_be(ref byte_q data, input int unsigned offset, input int unsigned count,
                                 input bit [31:0] value);
    for (int unsigned i = 0; i < count; i++) data[offset+i] = value[8*(count-1-i)+:8];
  endfunction

  function automatic bit [47:0] get_mac(byte_q data, int unsigned offset);
    bit [47:0] value = '0;
    for (int unsigned i = 0; i < 6; i++) value = (value << 8) | 48'(data[offset+i]);
    return value;
  endfunction

  function automatic void put_mac(ref byte_q data, input int unsigned offset, input bit [47:0] value);
    for (int unsigned i = 0; i < 6; i++) data[offset+i] = value[8*(5-i)+:8];
  endfunction

  // Messages
  function automatic byte_q zero_message(int unsigned length, bit [7:0] message_type);
    byte_q message;
    for (int unsigned i = 0; i < length; i++) message.push_back(8'h00);
    put_le(message, 0, 2, 32'(length));
    message[2] = message_type;
    return message;
  endfunction

  function automatic byte_q new_message(bit [31:0] token, bit [31:0] security, bit side,
                                        bit [31:0] price, bit [31:0] quantity);
    byte_q message = zero_message(24, TYPE_NEW);
    message[3] = 8'(side);
    put_le(message, 4, 4, token);
    put_le(message, 8, 4, security);
    put_le(message, 12, 4, price);
    put_le(message, 16, 4, quantity);
    return message;
  endfunction

  function automatic byte_q replace_message(bit [31:0] token, bit [31:0] new_token, bit [31:0] price,
                                            bit [31:0] quantity);
    byte_q message = zero_message(24, TYPE_REPLACE);
    put_le(message, 4, 4, token);
    put_le(message, 8, 4, new_token);
    put_le(message, 12, 4, price);
    put_le(message, 16, 4, quantity);
    return message;
  endfunction

  function automatic byte_q token_message(bit [7:0] message_type, bit [31:0] token);
    byte_q message = zero_message(8, message_type);
    put_le(message, 4, 4, token);
    return message;
  endfunction

  function automatic byte_q replaced_message(bit [31:0] token, bit [31:0] new_token);
    byte_q message = zero_message(16, TYPE_REPLACED);
    put_le(message, 4, 4, token);
    put_le(message, 8, 4, new_token);
    return message;
  endfunction

  function automatic byte_q rejected_message(bit [31:0] token, bit [7:0] reason);
    byte_q message = token_message(TYPE_REJECTED, token);
    message[3] = reason;
    return message;
  endfunction

  function automatic byte_q executed_message(bit [31:0] token, bit [31:0] quantity, bit [31:0] price,
                                             bit [31:0] leaves);
    byte_q message = zero_message(24, TYPE_EXECUTED);
    put_le(message, 4, 4, token);
    put_le(message, 8, 4, quantity);
    put_le(message, 12, 4, price);
    put_le(message, 16, 4, leaves);
    return message;
  endfunction

  function automatic bit [15:0] message_length(byte_q message);
    return 16'(get_le(message, 0, 2));
  endfunction

  function automatic bit [7:0] message_type(byte_q message);
    return message[2];
  endfunction

  function automatic bit [31:0] message_token(byte_q message);
    return get_le(message, 4, 4);
  endfunction

  function automatic string describe_message(byte_q message);
    if (message.size() < 8) return $sformatf("short message of %0d bytes", message.size());
    return $sformatf("type %02h length %0d token %08h", message[2], message_length(message),
                     message_token(message));
  endfunction

  // Internet checksum over count bytes from first, with a starting sum
  function automatic bit [15:0] checksum(byte_q data, int unsigned first, int unsigned count,
                                         bit [31:0] start);
    bit [31:0] sum = start;
    for (int unsigned i = 0; i < count; i += 2) begin
      sum += {16'h0, data[first+i], (i + 1 < count) ? data[first+i+1] : 8'h00};
    end
    while (sum[31:16] != 0) sum = {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
    return ~sum[15:0];
  endfunction

  function automatic bit [31:0] pseudo_sum(bit [31:0] src_ip, bit [31:0] dst_ip, int unsigned tcp_bytes);
    return 32'(src_ip[31:16]) + 32'(src_ip[15:0]) + 32'(dst_ip[31:16]) + 32'(dst_ip[15:0]) + 32'd6 +
        32'(tcp_bytes);
  endfunction

  // Build one Ethernet, IPv4 and TCP frame, padded to 60 bytes
  function automatic byte_q build_frame(bit [47:0] dst_mac, bit [47:0] src_mac, bit [31:0] src_ip,
                                        bit [31:0] dst_ip, bit [15:0] src_port, bit [15:0] dst_port,
                                        bit [15:0] id, bit [7:0] ttl, bit [31:0] seq, bit [31:0] ack,
                                        bit [7:0] flags, bit [15:0] window, int unsigned mss_option,
                                        byte_q payload);
    byte_q frame;
    int unsigned tcp_header = (mss_option != 0) ? TCP_BYTES + 4 : TCP_BYTES;
    int unsigned ip_length = IP_BYTES + tcp_header + payload.size();
    int unsigned tcp_length = tcp_header + payload.size();

    // Lay out the headers with zero checksums
    repeat (ETH_BYTES + ip_length) frame.push_back(8'h00);
    put_mac(frame, 0, dst_mac);
    put_mac(frame, 6, src_mac);
    put_be(frame, 12, 2, 32'h0800);
    frame[14] = 8'h45;
    put_be(frame, 16, 2, 32'(ip_length));
    put_be(frame, 18, 2, 32'(id));
    put_be(frame, 20, 2, 32'h4000);
    frame[22] = ttl;
    frame[23] = 8'd6;
    put_be(frame, 26, 4, src_ip);
    put_be(frame, 30, 4, dst_ip);
    put_be(frame, 34, 2, 32'(src_port));
    put_be(frame, 36, 2, 32'(dst_port));
    put_be(frame, 38, 4, seq);
    put_be(frame, 42, 4, ack);
    frame[46] = 8'(tcp_header / 4) << 4;
    frame[47] = flags;
    put_be(frame, 48, 2, 32'(window));
    if (mss_option != 0) begin
      frame[54] = 8'd2;
      frame[55] = 8'd4;
      put_be(frame, 56, 2, mss_option);
    end
    foreach (payload[i]) frame[ETH_BYTES+IP_BYTES+tcp_header+i] = payload[i];

    // Fill in both checksums, then pad
    put_be(frame, 24, 2, 32'(checksum(frame, ETH_BYTES, IP_BYTES, 0)));
    put_be(frame, 50, 2, 32'(checksum(frame, ETH_BYTES + IP_BYTES, tcp_length,
                                      pseudo_sum(src_ip, dst_ip, tcp_length))));
    while (frame.size() < MIN_FRAME_BYTES) frame.push_back(8'h00);
    return frame;
  endfunction

  // Replace the TCP options of a frame built without any by the given list, a multiple of 4 bytes
  function automatic byte_q with_options(byte_q frame, byte_q options);
    byte_q result;
    int unsigned ip_length = get_be(frame, 16, 2);
    int unsigned tcp_header = TCP_BYTES + options.size();
    if (options.size() % 4 != 0) begin
      $fatal(1, "exchange: an option list of %0d bytes is no whole number of words", options.size());
    end
    for (int unsigned i = 0; i < HEADER_BYTES; i++) result.push_back(frame[i]);
    foreach (options[i]) result.push_back(options[i]);
    for (int unsigned i = HEADER_BYTES; i < ETH_BYTES + ip_length; i++) result.push_back(frame[i]);
    put_be(result, 16, 2, 32'(ip_length + options.size()));
    result[46] = 8'(tcp_header / 4) << 4;
    refresh_checksums(result);
    while (result.size() < MIN_FRAME_BYTES) result.push_back(8'h00);
    return result;
  endfunction

  // Recompute both checksums of a frame after a field was changed
  function automatic void refresh_checksums(ref byte_q frame);
    int unsigned ip_length;
    int unsigned tcp_length;
    if (frame.size() < HEADER_BYTES) return;
    ip_length = get_be(frame, 16, 2);
    if (ETH_BYTES + ip_length > frame.size() || ip_length < IP_BYTES + TCP_BYTES) return;
    tcp_length = ip_length - IP_BYTES;
    put_be(frame, 24, 2, 0);
    put_be(frame, 24, 2, 32'(checksum(frame, ETH_BYTES, IP_BYTES, 0)));
    put_be(frame, 50, 2, 0);
    put_be(frame, 50, 2, 32'(checksum(frame, ETH_BYTES + IP_BYTES, tcp_length,
                                      pseudo_sum(get_be(frame, 26, 4), get_be(frame, 30, 4), tcp_length))));
  endfunction

  // Parse a frame without judging it; complete is 0 when it is too short for its headers
  function automatic frame_t parse_frame(byte_q frame);
    frame_t parsed;
    int unsigned tcp_header;
    int unsigned tcp_length;
    int unsigned option;

    parsed.frame_bytes = frame.size();
    parsed.complete = 1'b0;
    if (frame.size() < HEADER_BYTES) return parsed;
    parsed.dst_mac = get_mac(frame, 0);
    parsed.src_mac = get_mac(frame, 6);
    parsed.ether_type = 16'(get_be(frame, 12, 2));
    parsed.version_ihl = frame[14];
    parsed.tos = frame[15];
    parsed.total_length = 16'(get_be(frame, 16, 2));
    parsed.id = 16'(get_be(frame, 18, 2));
    parsed.fragment = 16'(get_be(frame, 20, 2));
    parsed.ttl = frame[22];
    parsed.protocol = frame[23];
    parsed.src_ip = get_be(frame, 26, 4);
    parsed.dst_ip = get_be(frame, 30, 4);
    parsed.src_port = 16'(get_be(frame, 34, 2));
    parsed.dst_port = 16'(get_be(frame, 36, 2));
    parsed.seq = get_be(frame, 38, 4);
    parsed.ack = get_be(frame, 42, 4);
    parsed.data_offset = frame[46];
    parsed.flags = frame[47];
    parsed.window = 16'(get_be(frame, 48, 2));
    parsed.urgent = 16'(get_be(frame, 52, 2));
    parsed.ip_checksum_ok = checksum(frame, ETH_BYTES, IP_BYTES, 0) == 16'h0;
    tcp_header = 4 * int'(parsed.data_offset[7:4]);
    if (int'(parsed.total_length) < IP_BYTES + TCP_BYTES || tcp_header < TCP_BYTES ||
        IP_BYTES + tcp_header > int'(parsed.total_length) ||
        ETH_BYTES + int'(parsed.total_length) > frame.size()) begin
      return parsed;
    end
    tcp_length = int'(parsed.total_length) - IP_BYTES;
    parsed.tcp_checksum_ok = checksum(frame, ETH_BYTES + IP_BYTES, tcp_length,
                                      pseudo_sum(parsed.src_ip, parsed.dst_ip, tcp_length)) == 16'h0;

    // Find the MSS option among the others
    parsed.mss = 0;
    option = HEADER_BYTES;
    while (option < ETH_BYTES + IP_BYTES + tcp_header) begin
      if (frame[option] == 8'd0) break;
      if (frame[option] == 8'd1) begin
        option++;
        continue;
      end
      if (option + 1 >= ETH_BYTES + IP_BYTES + tcp_header || frame[option+1] < 2) break;
      if (frame[option] == 8'd2 && frame[option+1] == 8'd4) parsed.mss = get_be(frame, option + 2, 2);
      option += int'(frame[option+1]);
    end

    for (int unsigned i = ETH_BYTES + IP_BYTES + tcp_header; i < ETH_BYTES + 32'(parsed.total_length); i++) begin
      parsed.payload.push_back(frame[i]);
    end
    parsed.complete = 1'b1;
    return parsed;
  endfunction

  // Sequence space that a segment takes, SYN and FIN included
  function automatic int unsigned segment_space(frame_t parsed);
    return parsed.payload.size() + ((parsed.flags & FLAG_SYN) != 0) + ((parsed.flags & FLAG_FIN) != 0);
  endfunction

  function automatic string describe_flags(bit [7:0] flags);
    string text = "";
    if ((flags & FLAG_SYN) != 0) text = {text, "S"};
    if ((flags & FLAG_FIN) != 0) text = {text, "F"};
    if ((flags & FLAG_RST) != 0) text = {text, "R"};
    if ((flags & FLAG_PSH) != 0) text = {text, "P"};
    if ((flags & FLAG_ACK) != 0) text = {text, "."};
    return text;
  endfunction

  // One direction of the network between the block and the exchange
  class tmq_oe_network;
    string name;

    // Random faults, in percent of frames
    int unsigned drop_percent = 0;
    int unsigned duplicate_percent = 0;
    int unsigned reorder_percent = 0;
    int unsigned corrupt_percent = 0;
    int unsigned fcs_error_percent = 0;

    // Delay of every frame in cycles, and the extra delay of a reordered frame
    int unsigned delay_min = 0;
    int unsigned delay_max = 0;
    int unsigned reorder_delay = 40;

    // Directed faults: frames to drop, and frames to hold back past later ones
    int unsigned drop_next = 0;
    int unsigned drop_next_payload = 0;
    int unsigned hold_next_payload = 0;
    int unsigned hold_frames = 1;

    // Pure ACKs lost on top of the random drops, in percent
    int unsigned drop_pure_percent = 0;

    // Counts
    int unsigned frames_in = 0;
    int unsigned frames_out = 0;
    int unsigned dropped = 0;
    int unsigned duplicated = 0;
    int unsigned reordered = 0;
    int unsigned corrupted = 0;
    int unsigned fcs_errors = 0;
    int unsigned pure_dropped = 0;

    typedef struct {
      longint due;
      bit     error;
      int     hold;
      byte_q  frame;
    } flight_t;

    protected flight_t flights[$];

    function new(string link_name);
      name = link_name;
    endfunction

    function bit chance(int unsigned percent);
      return percent != 0 && $urandom_range(99) < percent;
    endfunction

    function void set_faults(int unsigned drop, int unsigned duplicate, int unsigned reorder,
                             int unsigned corrupt, int unsigned fcs_error);
      drop_percent = drop;
      duplicate_percent = duplicate;
      reorder_percent = reorder;
      corrupt_percent = corrupt;
      fcs_error_percent = fcs_error;
    endfunction

    // Payload, SYN or FIN, which the directed faults aim at
    static function bit carries_data(byte_q frame);
      frame_t parsed = parse_frame(frame);
      return parsed.complete && (parsed.payload.size() != 0 || (parsed.flags & (FLAG_SYN | FLAG_FIN)) != 0);
    endfunction

    // No payload, SYN, FIN or RST: a window update, a probe or its answer, or a bare ACK
    static function bit pure_ack(byte_q frame);
      frame_t parsed = parse_frame(frame);
      return parsed.complete && parsed.payload.size() == 0 &&
          (parsed.flags & (FLAG_SYN | FLAG_FIN | FLAG_RST)) == 0;
    endfunction

    // Flip one byte of the IP or TCP part, so that one of the checksums fails
    protected function void corrupt(ref byte_q frame);
      int unsigned index;
      int unsigned last;
      last = frame.size() - 1;
      if (frame.size() >= HEADER_BYTES) begin
        last = ETH_BYTES + get_be(frame, 16, 2) - 1;
        if (last >= frame.size()) last = frame.size() - 1;
      end
      index = $urandom_range(1) != 0 ? $urandom_range(29, 24) : $urandom_range(last, 38);
      frame[index] ^= 8'($urandom_range(255, 1));
    endfunction

    protected function void insert(byte_q frame, longint due, bit error, int hold);
      flight_t flight;
      int position;
      flight.due = due;
      flight.error = error;
      flight.hold = hold;
      flight.frame = frame;
      position = flights.size();
      while (position > 0 && flights[position-1].due > due) position--;
      flights.insert(position, flight);
    endfunction

    // Take a frame onto the link at cycle now
    function void push(byte_q frame, longint now);
      int unsigned copies;
      frames_in++;

      // Drop it, by direction first and then at random
      if (drop_next != 0) begin
        drop_next--;
        dropped++;
        return;
      end
      if (drop_next_payload != 0 && carries_data(frame)) begin
        drop_next_payload--;
        dropped++;
        return;
      end
      if (drop_pure_percent != 0 && pure_ack(frame) && chance(drop_pure_percent)) begin
        dropped++;
        pure_dropped++;
        return;
      end
      if (chance(drop_percent)) begin
        dropped++;
        return;
      end

      copies = 1;
      if (chance(duplicate_percent)) begin
        copies = 2;
        duplicated++;
      end
      for (int unsigned copy = 0; copy < copies; copy++) begin
        byte_q sent = frame;
        longint due;
        bit error;
        int hold;

        // Damage the copy and give it its delay
        if (chance(corrupt_percent)) begin
          corrupt(sent);
          corrupted++;
        end
        error = chance(fcs_error_percent);
        if (error) fcs_errors++;
        due = now + longint'($urandom_range(delay_max, delay_min));
        if (chance(reorder_percent)) begin
          due += longint'($urandom_range(reorder_delay, 1));
          reordered++;
        end
        hold = 0;
        if (copy == 0 && hold_next_payload != 0 && carries_data(frame)) begin
          hold_next_payload--;
          hold = int'(hold_frames);
          reordered++;
        end
        insert(sent, due, error, hold);
      end
    endfunction

    // Release the next frame that is due at cycle now; a held frame waits for later ones to pass
    function bit pop(longint now, output byte_q frame, output bit error);
      for (int i = 0; i < flights.size(); i++) begin
        if (flights[i].due > now) break;
        if (flights[i].hold > 0) continue;
        frame = flights[i].frame;
        error = flights[i].error;
        flights.delete(i);
        for (int j = 0; j < i; j++) begin
          if (flights[j].hold > 0) flights[j].hold--;
        end
        frames_out++;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Let held frames go when nothing else will pass them
    function void release_held(longint now);
      foreach (flights[i]) begin
        if (flights[i].hold > 0 && flights[i].due + 400 < now) flights[i].hold = 0;
      end
    endfunction

    function int unsigned in_flight();
      return flights.size();
    endfunction

    function void flush();
      flights.delete();
    endfunction
  endclass

  // Set-up, results and the checks on every frame that the block sends
  class tmq_oe_exchange_checks;

    // Four-tuples and limits per session
    int unsigned sessions;
    bit [47:0]   client_mac[MAX_SESSIONS];
    bit [31:0]   client_ip[MAX_SESSIONS];
    bit [15:0]   client_port[MAX_SESSIONS];
    bit [47:0]   exchange_mac[MAX_SESSIONS];
    bit [31:0]   exchange_ip[MAX_SESSIONS];
    bit [15:0]   exchange_port[MAX_SESSIONS];
    bit [31:0]   exchange_iss[MAX_SESSIONS];
    int unsigned exchange_mss[MAX_SESSIONS];
    int unsigned rx_buffer_bytes[MAX_SESSIONS];

    // The block's settings that its frames must carry; an MSS register of 0 is not checked
    bit [7:0]    ttl = 8'd64;
    int unsigned client_mss[MAX_SESSIONS];

    // Report violations with $display instead of $error, for benches that provoke them
    bit          expect_violations = 1'b0;
    int unsigned errors = 0;
    int unsigned log_limit = 4096;
    longint      now = 0;

    tmq_oe_network uplink;
    tmq_oe_network downlink;

    // Frames seen on the transmit port
    int unsigned tx_frames[MAX_SESSIONS];
    int unsigned aborted_frames[MAX_SESSIONS];
    int unsigned aborted_total = 0;
    int unsigned tx_rst[MAX_SESSIONS];
    int unsigned tx_syn[MAX_SESSIONS];
    int unsigned tx_fin[MAX_SESSIONS];
    int unsigned tx_payload_bytes[MAX_SESSIONS];
    int unsigned tx_resent_bytes[MAX_SESSIONS];
    int unsigned tx_probes[MAX_SESSIONS];
    segment_t    sent_log[MAX_SESSIONS][$];
    segment_t    aborted_log[MAX_SESSIONS][$];

    // The block's side of each connection as its frames show it
    protected bit        block_open[MAX_SESSIONS];
    protected bit        block_synced[MAX_SESSIONS];
    protected bit        block_rst_armed[MAX_SESSIONS];
    protected bit [31:0] block_iss[MAX_SESSIONS];
    protected bit [31:0] block_data_end[MAX_SESSIONS];
    protected bit        block_fin_sent[MAX_SESSIONS];
    protected bit [31:0] block_fin_seq[MAX_SESSIONS];
    protected bit        block_id_valid[MAX_SESSIONS];
    protected bit [15:0] block_last_id[MAX_SESSIONS];
    protected bit        block_edge_valid[MAX_SESSIONS];
    protected bit [31:0] block_edge[MAX_SESSIONS];
    protected bit [7:0]  block_bytes[MAX_SESSIONS][int unsigned];
    protected int unsigned block_floor[MAX_SESSIONS];

    // What the exchange has sent on the connection, which bounds the block's ACKs and data
    protected bit        exchange_synced[MAX_SESSIONS];
    protected bit [31:0] exchange_conn_iss[MAX_SESSIONS];
    protected bit [31:0] exchange_sent_end[MAX_SESSIONS];
    protected bit [31:0] exchange_edge[MAX_SESSIONS];

    // Sequence numbers and windows of the newest ACK segments
    typedef struct {
      bit [31:0] seq;
      bit [15:0] window;
    } window_note_t;
    protected window_note_t window_notes[MAX_SESSIONS][$];

    // Frame being assembled from the transmit port
    protected byte_q     beats;
    protected bit        beat_problem;

    function new(int unsigned session_count);
      sessions = session_count > MAX_SESSIONS ? MAX_SESSIONS : session_count;
      uplink = new("uplink");
      downlink = new("downlink");
      for (int s = 0; s < MAX_SESSIONS; s++) begin
        exchange_mss[s] = DEFAULT_MSS;
        rx_buffer_bytes[s] = 4096;
        client_mss[s] = 0;
      end
    endfunction

    // Count and report one broken rule
    function void violation(int session, string message);
      errors++;
      if (expect_violations) begin
        $display("exchange: cycle %0d session %0d: violation: %s", now, session, message);
      end else begin
        $error("exchange: cycle %0d session %0d: %s", now, session, message);
      end
    endfunction

    function void set_session(int unsigned s, bit [47:0] block_mac, bit [31:0] block_ip,
                              bit [15:0] block_port, bit [47:0] peer_mac, bit [31:0] peer_ip,
                              bit [15:0] peer_port, int unsigned peer_iss, int unsigned peer_mss,
                              int unsigned peer_window);
      client_mac[s] = block_mac;
      client_ip[s] = block_ip;
      client_port[s] = block_port;
      exchange_mac[s] = peer_mac;
      exchange_ip[s] = peer_ip;
      exchange_port[s] = peer_port;
      exchange_iss[s] = peer_iss;
      exchange_mss[s] = peer_mss;
      rx_buffer_bytes[s] = peer_window;
    endfunction

    // Session of a frame from the block by its addresses and ports, -1 for none
    function int session_from_block(frame_t parsed);
      for (int s = 0; s < int'(sessions); s++) begin
        if (parsed.src_ip == client_ip[s] && parsed.dst_ip == exchange_ip[s] &&
            parsed.src_port == client_port[s] && parsed.dst_port == exchange_port[s]) begin
          return s;
        end
      end
      return -1;
    endfunction

    protected function void log_segment(ref segment_t log[$], input frame_t parsed);
      segment_t entry;
      entry.cycle = now;
      entry.seq = parsed.seq;
      entry.ack = parsed.ack;
      entry.flags = parsed.flags;
      entry.window = parsed.window;
      entry.id = parsed.id;
      entry.length = parsed.payload.size();
      entry.mss = parsed.mss;
      log.push_back(entry);
      if (log.size() > log_limit) void'(log.pop_front());
    endfunction

    // Take one beat of the MAC transmit port
    function void put_tx_beat(logic [63:0] data, logic [7:0] keep, bit last, bit aborted);
      // Check the keep pattern and the bytes it marks
      if (!last && keep !== 8'hFF) begin
        violation(-1, $sformatf("keep %b on a beat that is not the last", keep));
        beat_problem = 1'b1;
      end
      if (last && (keep === 8'h00 || $isunknown(keep) || ((keep + 8'h01) & keep) != 8'h00)) begin
        violation(-1, $sformatf("keep %b on the last beat is not contiguous from byte 0", keep));
        beat_problem = 1'b1;
      end
      for (int k = 0; k < 8; k++) begin
        if (keep[k] === 1'b1) begin
          if ($isunknown(data[8*k+:8]) && !aborted) begin
            violation(-1, $sformatf("unknown bits in byte %0d of the frame", beats.size()));
            beat_problem = 1'b1;
          end
          beats.push_back(8'(data[8*k+:8]));
        end
      end
      if (!last) return;

      // Discard an aborted frame whole, keeping only its identification in step
      if (aborted) begin
        frame_t parsed = parse_frame(beats);
        int s = parsed.complete ? session_from_block(parsed) : -1;
        aborted_total++;
        if (s >= 0) begin
          aborted_frames[s]++;
          check_id(s, parsed, 1'b1);
          log_segment(aborted_log[s], parsed);
        end
      end else if (!beat_problem) begin
        check_frame(beats);
      end
      beats.delete();
      beat_problem = 1'b0;
    endfunction

    // A SYN opens a new connection unless it repeats the SYN of one that the block has not yet
    // synchronized
    protected function bit opens_connection(int s, frame_t parsed);
      return (parsed.flags & FLAG_SYN) != 0 && (parsed.flags & FLAG_RST) == 0 &&
          (!block_open[s] || parsed.seq != block_iss[s] || block_synced[s] || block_rst_armed[s]);
    endfunction

    // The identification counts every frame of the connection, aborted ones included. A SYN
    // with 0 is taken as a new CONNECT even with the old ISS, since a reset of the block alone
    // in SYN_SENT leaves nothing else to tell it by.
    protected function void check_id(int s, frame_t parsed, bit aborted);
      bit new_connection;
      new_connection = !aborted && opens_connection(s, parsed);
      if ((parsed.flags & FLAG_RST) != 0) begin
        block_last_id[s] = parsed.id;
        block_id_valid[s] = 1'b1;
        return;
      end
      if (new_connection) begin
        if (parsed.id != 16'h0) violation(s, $sformatf("first SYN has identification %0d, expected 0", parsed.id));
      end else if (block_id_valid[s] && parsed.id != block_last_id[s] + 16'h1 &&
                   !((parsed.flags & FLAG_SYN) != 0 && parsed.id == 16'h0)) begin
        violation(s, $sformatf("identification %0d follows %0d", parsed.id, block_last_id[s]));
      end
      block_last_id[s] = parsed.id;
      block_id_valid[s] = 1'b1;
    endfunction

    // Every header field of a committed frame
    protected virtual function void check_frame(byte_q frame);
      frame_t parsed = parse_frame(frame);
      int s;
      int unsigned expected_bytes;

      if (frame.size() < MIN_FRAME_BYTES) begin
        violation(-1, $sformatf("frame of %0d bytes, below 60", frame.size()));
      end
      if (!parsed.complete) begin
        violation(-1, $sformatf("frame of %0d bytes with IP total length %0d is incomplete", frame.size(),
                                parsed.total_length));
        return;
      end
      s = session_from_block(parsed);
      if (s < 0) begin
        violation(-1, $sformatf("frame from %08h:%0d to %08h:%0d matches no session", parsed.src_ip,
                                parsed.src_port, parsed.dst_ip, parsed.dst_port));
        return;
      end
      tx_frames[s]++;
      log_segment(sent_log[s], parsed);

      // Ethernet and IP
      if (parsed.dst_mac != exchange_mac[s]) violation(s, $sformatf("destination MAC %012h", parsed.dst_mac));
      if (parsed.src_mac != client_mac[s]) violation(s, $sformatf("source MAC %012h", parsed.src_mac));
      if (parsed.ether_type != 16'h0800) violation(s, $sformatf("EtherType %04h", parsed.ether_type));
      if (parsed.version_ihl != 8'h45) violation(s, $sformatf("version and header length %02h", parsed.version_ihl));
      if (parsed.tos != 8'h00) violation(s, $sformatf("DSCP and ECN %02h", parsed.tos));
      if (parsed.fragment != 16'h4000) violation(s, $sformatf("flags and fragment offset %04h", parsed.fragment));
      if (parsed.ttl != ttl) violation(s, $sformatf("TTL %0d, expected %0d", parsed.ttl, ttl));
      if (parsed.protocol != 8'd6) violation(s, $sformatf("protocol %0d", parsed.protocol));
      if (!parsed.ip_checksum_ok) violation(s, "IP header checksum fails");
      if (!parsed.tcp_checksum_ok) violation(s, "TCP checksum fails");
      if (parsed.urgent != 16'h0) violation(s, $sformatf("urgent pointer %04h", parsed.urgent));
      check_id(s, parsed, 1'b0);

      // Length and padding
      expected_bytes = ETH_BYTES + 32'(parsed.total_length);
      if (expected_bytes < MIN_FRAME_BYTES) expected_bytes = MIN_FRAME_BYTES;
      if (frame.size() != expected_bytes && frame.size() >= MIN_FRAME_BYTES) begin
        violation(s, $sformatf("frame of %0d bytes for IP total length %0d", frame.size(), parsed.total_length));
      end
      for (int unsigned i = ETH_BYTES + 32'(parsed.total_length); i < frame.size(); i++) begin
        if (frame[i] != 8'h00) begin
          violation(s, $sformatf("padding byte %0d is %02h", i, frame[i]));
          break;
        end
      end

      // Header length, options and flags
      if ((parsed.flags & FLAG_SYN) != 0) begin
        if (parsed.data_offset != 8'h60) violation(s, $sformatf("SYN with data offset %02h", parsed.data_offset));
        if (parsed.total_length != 16'd44) violation(s, $sformatf("SYN with IP total length %0d", parsed.total_length));
        if (parsed.mss == 0) violation(s, "SYN without the MSS option");
        else if (client_mss[s] != 0 && parsed.mss != client_mss[s]) begin
          violation(s, $sformatf("SYN carries MSS %0d, the register holds %0d", parsed.mss, client_mss[s]));
        end
      end else if (parsed.data_offset != 8'h50) begin
        violation(s, $sformatf("data offset %02h", parsed.data_offset));
      end
      if ((parsed.flags & 8'hE0) != 0) violation(s, $sformatf("flags %02h", parsed.flags));
      if (((parsed.flags & FLAG_PSH) != 0) != (parsed.payload.size() != 0)) begin
        violation(s, $sformatf("PSH %0d with %0d payload bytes", (parsed.flags & FLAG_PSH) != 0,
                               parsed.payload.size()));
      end

      check_segment(s, parsed);
    endfunction

    // Sequence, acknowledgment and window rules of one segment
    protected function void check_segment(int s, frame_t parsed);
      bit [7:0] flags = parsed.flags;
      int unsigned length = parsed.payload.size();
      int unsigned limit;
      bit [31:0] right_edge;

      // RST ends the connection for anything but a SYN
      if ((flags & FLAG_RST) != 0) begin
        tx_rst[s]++;
        if (block_open[s] && block_synced[s]) block_rst_armed[s] = 1'b1;
        if (length != 0) violation(s, "RST with payload");
        return;
      end

      // SYN opens a connection, or repeats the open one
      if ((flags & FLAG_SYN) != 0) begin
        tx_syn[s]++;
        if ((flags & (FLAG_ACK | FLAG_FIN)) != 0) violation(s, $sformatf("SYN with flags %s", describe_flags(flags)));
        if (parsed.ack != 0) violation(s, $sformatf("first SYN acknowledges %08h", parsed.ack));
        if (opens_connection(s, parsed)) begin
          block_open[s] = 1'b1;
          block_synced[s] = 1'b0;
          block_rst_armed[s] = 1'b0;
          block_iss[s] = parsed.seq;
          block_data_end[s] = parsed.seq + 1;
          block_fin_sent[s] = 1'b0;
          block_edge_valid[s] = 1'b0;
          block_bytes[s].delete();
          block_floor[s] = 0;
        end
        return;
      end
      if (block_rst_armed[s]) begin
        violation(s, $sformatf("segment %s seq %08h after the block's RST", describe_flags(flags), parsed.seq));
        return;
      end
      if (!block_open[s]) begin
        violation(s, $sformatf("segment %s before any SYN", describe_flags(flags)));
        return;
      end
      if ((flags & FLAG_ACK) == 0) violation(s, "segment without ACK");

      // Acknowledgment within what the exchange sent
      if ((flags & FLAG_ACK) != 0 && exchange_synced[s]) begin
        if (seq_lt(exchange_sent_end[s], parsed.ack)) begin
          violation(s, $sformatf("ACK %08h beyond the exchange's %08h", parsed.ack, exchange_sent_end[s]));
        end else if (seq_lt(parsed.ack, exchange_conn_iss[s] + 1)) begin
          violation(s, $sformatf("ACK %08h below the exchange's SYN %08h", parsed.ack, exchange_conn_iss[s]));
        end else begin
          block_synced[s] = 1'b1;

          // The right edge of the block's window never moves left
          right_edge = parsed.ack + 32'(parsed.window);
          if (block_edge_valid[s] && seq_lt(right_edge, block_edge[s])) begin
            violation(s, $sformatf("window edge moved left from %08h to %08h", block_edge[s], right_edge));
          end
          block_edge[s] = seq_max(right_edge, block_edge_valid[s] ? block_edge[s] : right_edge);
          block_edge_valid[s] = 1'b1;
        end
      end

      // Payload: on words, within the MSS and the window, new bytes exactly at the end
      if (length != 0) begin
        int unsigned offset = parsed.seq - block_iss[s] - 1;
        limit = exchange_mss[s];
        if (client_mss[s] != 0 && client_mss[s] < limit) limit = client_mss[s] < 64 ? 64 : client_mss[s];
        limit = limit & ~32'd7;
        tx_payload_bytes[s] += length;
        if (seq_lt(parsed.seq, block_iss[s] + 1)) begin
          violation(s, $sformatf("payload at %08h before the first data byte %08h", parsed.seq, block_iss[s] + 1));
          return;
        end
        if (offset % 8 != 0 || length % 8 != 0) begin
          violation(s, $sformatf("payload of %0d bytes at stream offset %0d is not on words", length, offset));
        end
        if (length > limit) violation(s, $sformatf("payload of %0d bytes above the MSS %0d", length, limit));
        if (seq_lt(block_data_end[s], parsed.seq)) begin
          violation(s, $sformatf("payload at %08h leaves a gap after the end of data %08h", parsed.seq,
                                 block_data_end[s]));
        end
        if (exchange_synced[s] && seq_lt(exchange_edge[s], parsed.seq + length)) begin
          violation(s, $sformatf("payload up to %08h beyond the advertised edge %08h", parsed.seq + length,
                                 exchange_edge[s]));
        end
        if (block_fin_sent[s] && seq_lt(block_fin_seq[s], parsed.seq + length)) begin
          violation(s, $sformatf("payload up to %08h beyond the FIN at %08h", parsed.seq + length,
                                 block_fin_seq[s]));
        end
        for (int unsigned i = 0; i < length; i++) begin
          int unsigned position = offset + i;
          if (block_bytes[s].exists(position)) begin
            tx_resent_bytes[s]++;
            if (block_bytes[s][position] != parsed.payload[i]) begin
              violation(s, $sformatf("resent byte at stream offset %0d is %02h, first sent as %02h", position,
                                     parsed.payload[i], block_bytes[s][position]));
              break;
            end
          end else if (position >= block_floor[s]) begin
            block_bytes[s][position] = parsed.payload[i];
          end
        end
        if (seq_lt(block_data_end[s], parsed.seq + length)) block_data_end[s] = parsed.seq + length;

        // Forget bytes that no ring can hold any longer
        while (int'(block_data_end[s] - block_iss[s] - 1) - int'(block_floor[s]) > 131072) begin
          block_bytes[s].delete(block_floor[s]);
          block_floor[s]++;
        end
      end else if ((flags & FLAG_FIN) == 0) begin
        if (seq_lt(parsed.seq, block_iss[s]) ||
            seq_lt(block_fin_sent[s] ? block_fin_seq[s] + 1 : block_data_end[s], parsed.seq)) begin
          violation(s, $sformatf("empty segment at %08h outside the data sent", parsed.seq));
        end
        if (parsed.seq == block_data_end[s] - 1 && (flags & FLAG_RST) == 0) tx_probes[s]++;
      end

      // FIN right after the last data byte, and always at the same place
      if ((flags & FLAG_FIN) != 0) begin
        tx_fin[s]++;
        if (!block_fin_sent[s]) begin
          if (parsed.seq + length != block_data_end[s]) begin
            violation(s, $sformatf("FIN at %08h, the data end at %08h", parsed.seq + length, block_data_end[s]));
          end
          block_fin_sent[s] = 1'b1;
          block_fin_seq[s] = parsed.seq + length;
        end else if (parsed.seq + length != block_fin_seq[s]) begin
          violation(s, $sformatf("FIN moved from %08h to %08h", block_fin_seq[s], parsed.seq + length));
        end
      end
    endfunction

    // Record what the exchange sends, which bounds the block's later segments
    protected function void note_exchange_segment(int s, bit [31:0] seq, bit [31:0] ack, bit [7:0] flags,
                                                  int unsigned length, bit [15:0] window);
      bit [31:0] end_seq = seq + length + ((flags & FLAG_SYN) != 0) + ((flags & FLAG_FIN) != 0);
      if ((flags & FLAG_RST) != 0) return;
      if ((flags & FLAG_SYN) != 0 && !exchange_synced[s]) begin
        exchange_synced[s] = 1'b1;
        exchange_conn_iss[s] = seq;
        exchange_sent_end[s] = end_seq;
        exchange_edge[s] = ack + 32'(window);
        window_notes[s].delete();
        return;
      end
      if (!exchange_synced[s]) return;
      exchange_sent_end[s] = seq_max(exchange_sent_end[s], end_seq);
      if ((flags & FLAG_ACK) == 0) return;
      exchange_edge[s] = seq_max(exchange_edge[s], ack + 32'(window));

      // A resent segment below a newer sequence number sets no window, but its ACK still moves
      // snd_una, so the standard rule lets the block add the newer segment's window to it
      for (int k = 0; k < int'(window_notes[s].size()); k++) begin
        if (seq_lt(seq, window_notes[s][k].seq)) begin
          exchange_edge[s] = seq_max(exchange_edge[s], ack + 32'(window_notes[s][k].window));
        end
      end
      window_notes[s].push_back('{seq: seq, window: window});
      if (window_notes[s].size() > 256) void'(window_notes[s].pop_front());
    endfunction

    // Forget the exchange's connection once it has ended
    protected function void forget_exchange(int s);
      exchange_synced[s] = 1'b0;
    endfunction

    // End of data that the block has sent on the connection
    function bit [31:0] block_sent_end(int s);
      return block_fin_sent[s] ? block_fin_seq[s] + 1 : block_data_end[s];
    endfunction
  endclass

  // Orders per session, the answers to the block's messages and the checks on those messages
  class tmq_oe_exchange_matching extends tmq_oe_exchange_checks;

    typedef struct {
      bit [31:0] security;
      bit        side;
      bit [31:0] price;
      bit [31:0] leaves;
    } order_t;

    typedef struct {
      longint due;
      byte_q  message;
    } pending_t;

    // Answers, in percent of the messages that allow them
    int unsigned reject_percent = 0;
    int unsigned unknown_percent = 0;
    int unsigned execute_percent = 0;
    int unsigned partial_percent = 50;
    int unsigned own_cancel_percent = 0;

    // Reason of a reject other than unknown order; 0 draws one from 2 to 255
    bit [7:0]    reject_reason = 8'd0;

    // Cycles from a message's processing to its answers
    int unsigned answer_delay = 0;

    // Streams per session: messages delivered in order, and messages queued towards the block
    byte_q       committed[MAX_SESSIONS][$];
    byte_q       answered[MAX_SESSIONS][$];
    byte_q       software_in[MAX_SESSIONS][$];

    order_t      orders[MAX_SESSIONS][bit [31:0]];
    int unsigned news_in[MAX_SESSIONS];
    int unsigned replaces_in[MAX_SESSIONS];
    int unsigned cancels_in[MAX_SESSIONS];
    int unsigned heartbeats_in[MAX_SESSIONS];
    int unsigned heartbeats_out[MAX_SESSIONS];
    int unsigned software_out[MAX_SESSIONS];
    int unsigned executions[MAX_SESSIONS];
    int unsigned own_cancels[MAX_SESSIONS];
    int unsigned rejects[MAX_SESSIONS];
    int unsigned cancelled_at_end[MAX_SESSIONS];
    int unsigned answers_dropped[MAX_SESSIONS];
    int unsigned protocol_errors = 0;

    protected pending_t pending[MAX_SESSIONS][$];

    function new(int unsigned session_count);
      super.new(session_count);
    endfunction

    function bit chance(int unsigned percent);
      return percent != 0 && $urandom_range(99) < percent;
    endfunction

    // Place a message on the session's stream; the peer refuses it once the stream has closed
    virtual function bit send_message(int s, byte_q message);
      return 1'b0;
    endfunction

    // Queue an answer in processing order
    function void answer(int s, byte_q message);
      pending_t entry;
      entry.due = now + longint'(answer_delay);
      entry.message = message;
      pending[s].push_back(entry);
    endfunction

    // Pass due answers to the stream, in order
    protected function void release_answers(int s);
      while (pending[s].size() != 0 && pending[s][0].due <= now) begin
        pending_t entry = pending[s].pop_front();
        if (send_message(s, entry.message)) begin
          answered[s].push_back(entry.message);
        end else begin
          answers_dropped[s]++;
        end
      end
    endfunction

    function int unsigned answers_pending(int s);
      return pending[s].size();
    endfunction

    // Software message from the exchange, 8 to 64 bytes, in its place among the answers
    function void send_software(int s, byte_q message);
      software_out[s]++;
      answer(s, message);
    endfunction

    function void send_heartbeat(int s);
      heartbeats_out[s]++;
      answer(s, zero_message(8, TYPE_HEARTBEAT));
    endfunction

    // The exchange's own cancel of an open order
    function bit cancel_order(int s, bit [31:0] token);
      if (!orders[s].exists(token)) return 1'b0;
      orders[s].delete(token);
      own_cancels[s]++;
      answer(s, token_message(TYPE_CANCELED, token));
      return 1'b1;
    endfunction

    // An execution of an open order, whole when quantity is 0
    function bit execute_order(int s, bit [31:0] token, bit [31:0] quantity);
      order_t order;
      if (!orders[s].exists(token)) return 1'b0;
      order = orders[s][token];
      if (quantity == 0 || quantity > order.leaves) quantity = order.leaves;
      order.leaves -= quantity;
      executions[s]++;
      answer(s, executed_message(token, quantity, order.price, order.leaves));
      if (order.leaves == 0) orders[s].delete(token);
      else orders[s][token] = order;
      return 1'b1;
    endfunction

    function int unsigned open_orders(int s);
      return orders[s].num();
    endfunction

    // Pick one open order at random
    protected function bit any_order(int s, output bit [31:0] token);
      int unsigned pick;
      token = '0;
      if (orders[s].num() == 0) return 1'b0;
      pick = $urandom_range(orders[s].num() - 1);
      void'(orders[s].first(token));
      repeat (pick) void'(orders[s].next(token));
      return 1'b1;
    endfunction

    protected function bit [7:0] draw_reason();
      if (reject_reason != 0) return reject_reason;
      return 8'($urandom_range(255, 2));
    endfunction

    // Draw executions and own cancels after an answer
    protected function void market_events(int s);
      bit [31:0] token;
      if (chance(execute_percent) && any_order(s, token)) begin
        bit [31:0] leaves = orders[s][token].leaves;
        bit [31:0] quantity = leaves;
        if (leaves > 1 && chance(partial_percent)) quantity = 32'($urandom_range(leaves - 1, 1));
        void'(execute_order(s, token, quantity));
      end
      if (chance(own_cancel_percent) && any_order(s, token)) void'(cancel_order(s, token));
    endfunction

    // Check that bytes the table does not name are zero
    protected function void check_zero(int s, byte_q message, int unsigned first, int unsigned last);
      for (int unsigned i = first; i <= last && i < message.size(); i++) begin
        if (message[i] != 8'h00) begin
          violation(s, $sformatf("%s: byte %0d is %02h, expected 0", describe_message(message), i, message[i]));
          return;
        end
      end
    endfunction

    // Token of an order on the side it names: bit 21 is the slot's side
    protected function void check_token_side(int s, byte_q message, bit [31:0] token, bit side);
      if (token[21] != side) begin
        violation(s, $sformatf("%s: token %08h on side %0d", describe_message(message), token, side));
      end
    endfunction

    // Process one message of the block's stream, in order
    function void process_message(int s, byte_q message);
      bit [7:0] kind = message_type(message);
      int unsigned length = message.size();
      bit [31:0] token = message_token(message);

      case (kind)
        TYPE_NEW: begin
          order_t order;
          news_in[s]++;
          if (length != 24) begin
            violation(s, $sformatf("NEW of %0d bytes", length));
            return;
          end
          check_zero(s, message, 20, 23);
          if (message[3] > 1) violation(s, $sformatf("NEW with side %0d", message[3]));
          check_token_side(s, message, token, message[3][0]);
          if (orders[s].exists(token)) begin
            violation(s, $sformatf("NEW reuses the open token %08h", token));
            rejects[s]++;
            answer(s, rejected_message(token, 8'd2));
            return;
          end
          if (chance(reject_percent)) begin
            rejects[s]++;
            answer(s, rejected_message(token, draw_reason()));
            return;
          end
          order.security = get_le(message, 8, 4);
          order.side = message[3][0];
          order.price = get_le(message, 12, 4);
          order.leaves = get_le(message, 16, 4);
          orders[s][token] = order;
          answer(s, token_message(TYPE_ACCEPTED, token));
          market_events(s);
        end

        TYPE_REPLACE: begin
          bit [31:0] new_token;
          order_t order;
          replaces_in[s]++;
          if (length != 24) begin
            violation(s, $sformatf("REPLACE of %0d bytes", length));
            return;
          end
          check_zero(s, message, 3, 3);
          check_zero(s, message, 20, 23);
          new_token = get_le(message, 8, 4);
          if (new_token[31:21] != token[31:21]) begin
            violation(s, $sformatf("REPLACE from token %08h to %08h changes the slot", token, new_token));
          end
          if (orders[s].exists(new_token)) violation(s, $sformatf("REPLACE reuses the open token %08h", new_token));

          // The order may have ended at the exchange just before the replace
          if (orders[s].exists(token) && chance(unknown_percent)) void'(cancel_order(s, token));
          if (!orders[s].exists(token)) begin
            rejects[s]++;
            answer(s, rejected_message(new_token, REASON_UNKNOWN));
            return;
          end
          if (chance(reject_percent)) begin
            rejects[s]++;
            answer(s, rejected_message(new_token, draw_reason()));
            return;
          end
          order = orders[s][token];
          orders[s].delete(token);
          order.price = get_le(message, 12, 4);
          order.leaves = get_le(message, 16, 4);
          orders[s][new_token] = order;
          answer(s, replaced_message(token, new_token));
          market_events(s);
        end

        TYPE_CANCEL: begin
          cancels_in[s]++;
          if (length != 8) begin
            violation(s, $sformatf("CANCEL of %0d bytes", length));
            return;
          end
          check_zero(s, message, 3, 3);
          if (orders[s].exists(token) && chance(unknown_percent)) void'(execute_order(s, token, 0));
          if (!orders[s].exists(token)) begin
            rejects[s]++;
            answer(s, rejected_message(token, REASON_UNKNOWN));
            return;
          end
          orders[s].delete(token);
          answer(s, token_message(TYPE_CANCELED, token));
          market_events(s);
        end

        TYPE_HEARTBEAT: begin
          heartbeats_in[s]++;
          if (length != 8) violation(s, $sformatf("HEARTBEAT of %0d bytes", length));
          check_zero(s, message, 3, 7);
        end

        default: begin
          software_in[s].push_back(message);
        end
      endcase
    endfunction

    // The connection has ended: every open order is cancelled without a message
    protected function void end_orders(int s);
      cancelled_at_end[s] += orders[s].num();
      orders[s].delete();
      answers_dropped[s] += pending[s].size();
      pending[s].delete();
    endfunction
  endclass

  // The exchange's TCP: it listens on every session, the block connects
  class tmq_oe_exchange extends tmq_oe_exchange_matching;

    // TCP behaviour, times in cycles
    int unsigned ack_delay = 0;
    int unsigned rto_cycles = 2000;
    int unsigned rto_max_cycles = 16000;
    int unsigned retry_limit = 0;
    int unsigned time_wait_cycles = 200;
    int unsigned persist_cycles = 1000;
    int unsigned read_interval = 1;
    int unsigned heartbeat_interval = 0;
    int unsigned odd_segment_percent = 0;
    int unsigned overlap_percent = 0;
    bit          close_on_fin = 1'b1;
    bit          new_iss_per_connection = 1'b1;

    // Beats towards the block: idle cycles between frames and pauses inside one
    int unsigned gap_min = 0;
    int unsigned gap_max = 0;
    int unsigned pause_percent = 0;

    // Per-session controls; the one-shot ones clear themselves once done
    bit          listening[MAX_SESSIONS];
    bit          window_closed[MAX_SESSIONS];
    bit          reading_paused[MAX_SESSIONS];
    bit          refuse_syn[MAX_SESSIONS];
    int unsigned ignore_syns[MAX_SESSIONS];
    rst_kind_e   rst_now[MAX_SESSIONS];
    bit          fin_now[MAX_SESSIONS];
    int unsigned syn_on_established[MAX_SESSIONS];
    bit          ack_beyond[MAX_SESSIONS];
    bit          beyond_window[MAX_SESSIONS];
    bit          probe_below[MAX_SESSIONS];
    int unsigned duplicate_acks[MAX_SESSIONS];
    int unsigned withhold_acks[MAX_SESSIONS];
    bit          resend_last[MAX_SESSIONS];
    bit          overlap_next[MAX_SESSIONS];
    bit          out_of_order_next[MAX_SESSIONS];

    // Persist probe: one byte at snd_nxt, no payload at snd_una - 1 (below the block's rcv_nxt),
    // or none; and the cycles in which probes were sent
    probe_kind_e persist_probe[MAX_SESSIONS];
    longint      probe_log[MAX_SESSIONS][$];

    // Option list of the SYN-ACK in place of the lone MSS option, a window cap (-1 for none),
    // and a pure ACK repeated every so many cycles (0 for none)
    byte_q       syn_options[MAX_SESSIONS];
    int          window_limit[MAX_SESSIONS];
    int unsigned ack_interval[MAX_SESSIONS];

    // TCP state per session
    peer_state_e state[MAX_SESSIONS];
    bit [31:0]   iss[MAX_SESSIONS];
    bit [31:0]   snd_una[MAX_SESSIONS];
    bit [31:0]   snd_nxt[MAX_SESSIONS];
    bit [31:0]   snd_max[MAX_SESSIONS];
    bit [31:0]   irs[MAX_SESSIONS];
    bit [31:0]   rcv_nxt[MAX_SESSIONS];
    bit [31:0]   snd_wnd[MAX_SESSIONS];
    int unsigned block_mss[MAX_SESSIONS];

    // Counts per session
    int unsigned connections[MAX_SESSIONS];
    int unsigned resets_in[MAX_SESSIONS];
    int unsigned resets_out[MAX_SESSIONS];
    int unsigned fins_in[MAX_SESSIONS];
    int unsigned syns_ignored[MAX_SESSIONS];
    int unsigned syns_refused[MAX_SESSIONS];
    int unsigned challenge_acks[MAX_SESSIONS];
    int unsigned unacceptable_in[MAX_SESSIONS];
    int unsigned out_of_order_in[MAX_SESSIONS];
    int unsigned overlaps_in[MAX_SESSIONS];
    int unsigned probes_in[MAX_SESSIONS];
    int unsigned window_updates[MAX_SESSIONS];
    int unsigned retransmissions[MAX_SESSIONS];
    int unsigned probes_out[MAX_SESSIONS];
    int unsigned acks_withheld[MAX_SESSIONS];
    int unsigned bytes_in[MAX_SESSIONS];
    int unsigned messages_discarded[MAX_SESSIONS];
    segment_t    received_log[MAX_SESSIONS][$];

    // Counts of frames that the exchange's own receive side dropped
    int unsigned fcs_dropped = 0;
    int unsigned corrupt_dropped = 0;
    int unsigned stray_dropped = 0;
    int unsigned frames_to_block = 0;

    // Outbound stream from the oldest byte still kept, a few bytes below snd_una
    protected byte_q       out_data[MAX_SESSIONS];
    protected bit [31:0]   out_base[MAX_SESSIONS];
    protected bit          fin_queued[MAX_SESSIONS];
    protected bit [31:0]   fin_seq[MAX_SESSIONS];
    protected bit [31:0]   snd_wl1[MAX_SESSIONS];
    protected bit [31:0]   snd_wl2[MAX_SESSIONS];
    protected bit [15:0]   ip_id[MAX_SESSIONS];
    protected int unsigned last_window[MAX_SESSIONS];
    protected bit [31:0]   last_data_seq[MAX_SESSIONS];

    // Inbound stream: a partial message and whole messages waiting for the engine
    protected byte_q       partial[MAX_SESSIONS];
    protected byte_q       inbox[MAX_SESSIONS][$];
    protected int unsigned inbox_bytes[MAX_SESSIONS];
    protected bit          framing_lost[MAX_SESSIONS];

    // Timers, 0 when stopped
    protected longint      rto_due[MAX_SESSIONS];
    protected longint      rto_now[MAX_SESSIONS];
    protected int unsigned retries[MAX_SESSIONS];
    protected longint      ack_due[MAX_SESSIONS];
    protected longint      persist_due[MAX_SESSIONS];
    protected longint      time_wait_due[MAX_SESSIONS];
    protected longint      next_read[MAX_SESSIONS];
    protected longint      last_sent[MAX_SESSIONS];
    protected longint      repeat_ack_due[MAX_SESSIONS];

    // Frames towards the block and the one on the port
    protected byte_q       rx_frames[$];
    protected bit          rx_errors[$];
    protected byte_q       current;
    protected bit          current_error;
    protected int unsigned beat_index;
    protected bit          beat_active;
    protected int unsigned gap_left;

    function new(int unsigned session_count);
      super.new(session_count);
      for (int s = 0; s < MAX_SESSIONS; s++) begin
        listening[s] = 1'b1;
        window_closed[s] = 1'b0;
        reading_paused[s] = 1'b0;
        refuse_syn[s] = 1'b0;
        state[s] = PEER_LISTEN;
        rst_now[s] = RST_NONE;
        persist_probe[s] = PROBE_BYTE;
        window_limit[s] = -1;
        ack_interval[s] = 0;
        repeat_ack_due[s] = 0;
      end
    endfunction

    // Same faults both ways
    function void set_faults(int unsigned drop, int unsigned duplicate, int unsigned reorder,
                             int unsigned corrupt, int unsigned fcs_error);
      uplink.set_faults(drop, duplicate, reorder, corrupt, fcs_error);
      downlink.set_faults(drop, duplicate, reorder, corrupt, fcs_error);
    endfunction

    function void set_delay(int unsigned delay_min, int unsigned delay_max);
      uplink.delay_min = delay_min;
      uplink.delay_max = delay_max;
      downlink.delay_min = delay_min;
      downlink.delay_max = delay_max;
    endfunction

    function bit established(int s);
      return state[s] == PEER_ESTABLISHED;
    endfunction

    // Nothing of the session waits to be sent, acknowledged, answered or read
    function bit quiet(int s);
      bit all_sent = !seq_lt(snd_nxt[s], data_end(s)) && (!fin_queued[s] || seq_lt(fin_seq[s], snd_nxt[s]));
      return all_sent && snd_una[s] == snd_max[s] && pending[s].size() == 0 && inbox[s].size() == 0 &&
          partial[s].size() == 0 && ack_due[s] == 0;
    endfunction

    // Both links hold nothing
    function bit network_idle();
      return uplink.in_flight() == 0 && downlink.in_flight() == 0 && rx_frames.size() == 0 && !beat_active;
    endfunction

    // No frame is being driven towards the block, and how many wait to be
    function bit rx_idle();
      return !beat_active;
    endfunction

    function int unsigned rx_waiting();
      return rx_frames.size();
    endfunction

    // The block's receive window as it last gave it, and its next expected byte as acknowledged
    function int unsigned block_window(int s);
      return snd_wnd[s];
    endfunction

    function int unsigned current_window(int s);
      int unsigned used = inbox_bytes[s] + partial[s].size();
      int unsigned free;
      if (window_closed[s]) return 0;
      free = rx_buffer_bytes[s] > used ? rx_buffer_bytes[s] - used : 0;
      if (window_limit[s] >= 0 && free > 32'(window_limit[s])) free = 32'(window_limit[s]);
      return free > MAX_WINDOW ? MAX_WINDOW : free;
    endfunction

    // Build and send one segment of session s towards the block
    function void send_segment(int s, bit [31:0] seq, bit [31:0] ack, bit [7:0] flags, byte_q payload,
                               int unsigned mss_option = 0);
      byte_q frame;
      int unsigned window = current_window(s);
      if ((flags & FLAG_RST) != 0 && (flags & FLAG_ACK) == 0) window = 0;
      if (payload.size() != 0) flags |= FLAG_PSH;
      frame = build_frame(client_mac[s], exchange_mac[s], exchange_ip[s], client_ip[s], exchange_port[s],
                          client_port[s], ip_id[s], 8'd64, seq, ack, flags, 16'(window),
                          syn_options[s].size() != 0 ? 0 : mss_option, payload);
      if (mss_option != 0 && syn_options[s].size() != 0) frame = with_options(frame, syn_options[s]);
      ip_id[s]++;
      note_exchange_segment(s, seq, ack, flags, payload.size(), 16'(window));
      if ((flags & FLAG_ACK) != 0) begin
        last_window[s] = window;
        ack_due[s] = 0;
      end
      if ((flags & FLAG_RST) != 0) resets_out[s]++;
      if (payload.size() != 0) last_sent[s] = now;
      downlink.push(frame, now);
    endfunction

    // Send a frame as it is, past the network's faults
    function void send_frame(byte_q frame, bit error = 1'b0);
      rx_frames.push_back(frame);
      rx_errors.push_back(error);
    endfunction

    // Frame of session s as the exchange would send it, for tests that alter fields
    function byte_q make_frame(int s, bit [31:0] seq, bit [31:0] ack, bit [7:0] flags, byte_q payload);
      bit [15:0] id = ip_id[s];
      ip_id[s]++;
      if (payload.size() != 0) flags |= FLAG_PSH;
      return build_frame(client_mac[s], exchange_mac[s], exchange_ip[s], client_ip[s], exchange_port[s],
                         client_port[s], id, 8'd64, seq, ack, flags, 16'(current_window(s)), 0, payload);
    endfunction

    protected function void send_control(int s, bit [31:0] seq, bit [31:0] ack, bit [7:0] flags);
      byte_q none;
      send_segment(s, seq, ack, flags, none);
    endfunction

    // Pure ACK; a withheld one is lost on purpose
    function void send_ack(int s);
      byte_q none;
      if (withhold_acks[s] != 0) begin
        withhold_acks[s]--;
        acks_withheld[s]++;
        ack_due[s] = 0;
        return;
      end
      send_segment(s, snd_nxt[s], rcv_nxt[s], FLAG_ACK, none);
    endfunction

    // Owe an ACK, at once or after the delay
    protected function void owe_ack(int s, bit at_once);
      if (at_once || ack_delay == 0) begin
        send_ack(s);
      end else if (ack_due[s] == 0) begin
        ack_due[s] = now + longint'(ack_delay);
      end
    endfunction

    // Bytes of the outbound stream from seq, at most count
    protected function byte_q stream_bytes(int s, bit [31:0] seq, int unsigned count);
      byte_q bytes;
      int unsigned first = seq - out_base[s];
      for (int unsigned i = 0; i < count && first + i < out_data[s].size(); i++) begin
        bytes.push_back(out_data[s][first+i]);
      end
      return bytes;
    endfunction

    protected function bit [31:0] data_end(int s);
      return out_base[s] + out_data[s].size();
    endfunction

    // Place a message on the stream while the connection may still send
    virtual function bit send_message(int s, byte_q message);
      if (fin_queued[s]) return 1'b0;
      if (!(state[s] inside {PEER_SYN_RCVD, PEER_ESTABLISHED, PEER_CLOSE_WAIT})) return 1'b0;
      foreach (message[i]) out_data[s].push_back(message[i]);
      return 1'b1;
    endfunction

    // Queue raw bytes on the stream outside the answers, for protocol error tests
    function bit send_raw(int s, byte_q bytes);
      if (!send_message(s, bytes)) return 1'b0;
      answered[s].push_back(bytes);
      return 1'b1;
    endfunction

    // A SYN from the block in LISTEN opens a connection
    protected function void open_connection(int s, frame_t seg);
      connections[s]++;
      if (new_iss_per_connection) iss[s] = exchange_iss[s] + 32'(connections[s] - 1) * 32'h0100_0000;
      else iss[s] = exchange_iss[s];
      irs[s] = seg.seq;
      rcv_nxt[s] = seg.seq + 1;
      snd_una[s] = iss[s];
      snd_nxt[s] = iss[s];
      snd_max[s] = iss[s];
      snd_wnd[s] = 32'(seg.window);
      snd_wl1[s] = seg.seq;
      snd_wl2[s] = 0;
      block_mss[s] = seg.mss != 0 ? seg.mss : DEFAULT_MSS;
      out_data[s].delete();
      out_base[s] = iss[s] + 1;
      fin_queued[s] = 1'b0;
      partial[s].delete();
      inbox[s].delete();
      inbox_bytes[s] = 0;
      framing_lost[s] = 1'b0;
      rto_now[s] = longint'(rto_cycles);
      rto_due[s] = 0;
      retries[s] = 0;
      ack_due[s] = 0;
      persist_due[s] = 0;
      last_sent[s] = now;
      state[s] = PEER_SYN_RCVD;
      send_syn_ack(s);
    endfunction

    protected function void send_syn_ack(int s);
      byte_q none;
      send_segment(s, iss[s], rcv_nxt[s], FLAG_SYN | FLAG_ACK, none, exchange_mss[s]);
      snd_nxt[s] = iss[s] + 1;
      snd_max[s] = seq_max(snd_max[s], snd_nxt[s]);
      if (rto_due[s] == 0) rto_due[s] = now + rto_now[s];
    endfunction

    // The connection has ended; a new one may start from LISTEN
    protected function void end_connection(int s, string reason);
      $display("exchange: cycle %0d session %0d: connection ends (%s)", now, s, reason);
      end_orders(s);
      messages_discarded[s] += inbox[s].size();
      inbox[s].delete();
      inbox_bytes[s] = 0;
      partial[s].delete();
      out_data[s].delete();
      fin_queued[s] = 1'b0;
      rto_due[s] = 0;
      ack_due[s] = 0;
      persist_due[s] = 0;
      time_wait_due[s] = 0;
      forget_exchange(s);
      state[s] = listening[s] ? PEER_LISTEN : PEER_CLOSED;
    endfunction

    protected function void enter_time_wait(int s);
      state[s] = PEER_TIME_WAIT;
      time_wait_due[s] = now + longint'(time_wait_cycles);
      end_orders(s);
    endfunction

    // Frame from the network at the exchange's port
    protected function void receive_frame(byte_q frame, bit error);
      frame_t seg;
      int s;
      if (error) begin
        fcs_dropped++;
        return;
      end
      seg = parse_frame(frame);
      if (!seg.complete || !seg.ip_checksum_ok || !seg.tcp_checksum_ok) begin
        corrupt_dropped++;
        return;
      end
      s = session_from_block(seg);
      if (s < 0 || seg.dst_mac != exchange_mac[s]) begin
        stray_dropped++;
        return;
      end
      log_segment(received_log[s], seg);
      segment_arrives(s, seg);
    endfunction

    // Standard acceptability test against the window the exchange offers now
    protected function bit acceptable(int s, bit [31:0] seq, int unsigned length);
      int unsigned window = current_window(s);
      bit [31:0] last = seq + length - 1;
      if (length == 0) begin
        if (window == 0) return seq == rcv_nxt[s];
        return seq_le(rcv_nxt[s], seq) && seq_lt(seq, rcv_nxt[s] + window);
      end
      if (window == 0) return seq == rcv_nxt[s];
      return (seq_le(rcv_nxt[s], seq) && seq_lt(seq, rcv_nxt[s] + window)) ||
          (seq_le(rcv_nxt[s], last) && seq_lt(last, rcv_nxt[s] + window));
    endfunction

    // Segment processing of the exchange's side
    protected function void segment_arrives(int s, frame_t seg);
      bit [7:0] flags = seg.flags;
      int unsigned length = seg.payload.size();
      int unsigned space = segment_space(seg);
      bit fin_acked;
      bit take_fin;

      // Closed and listening states
      if (state[s] == PEER_CLOSED) begin
        if ((flags & FLAG_RST) != 0) return;
        if ((flags & FLAG_ACK) != 0) send_control(s, seg.ack, 0, FLAG_RST);
        else send_control(s, 0, seg.seq + space, FLAG_RST | FLAG_ACK);
        return;
      end
      if (state[s] == PEER_LISTEN) begin
        if ((flags & FLAG_RST) != 0) return;
        if ((flags & FLAG_ACK) != 0) begin
          send_control(s, seg.ack, 0, FLAG_RST);
          return;
        end
        if ((flags & FLAG_SYN) == 0) return;
        if (ignore_syns[s] != 0) begin
          ignore_syns[s]--;
          syns_ignored[s]++;
          return;
        end
        if (refuse_syn[s]) begin
          syns_refused[s]++;
          send_control(s, 0, seg.seq + 1, FLAG_RST | FLAG_ACK);
          return;
        end
        open_connection(s, seg);
        return;
      end

      // A repeated SYN before the handshake ends gets the SYN-ACK again
      if (state[s] == PEER_SYN_RCVD && (flags & FLAG_SYN) != 0 && (flags & FLAG_ACK) == 0) begin
        if (seg.seq == irs[s]) send_syn_ack(s);
        else send_control(s, 0, seg.seq + 1, FLAG_RST | FLAG_ACK);
        return;
      end

      // Sequence test
      if (!acceptable(s, seg.seq, space)) begin
        unacceptable_in[s]++;
        if (length == 0 && (flags & (FLAG_SYN | FLAG_FIN | FLAG_RST)) == 0 && seq_lt(seg.seq, rcv_nxt[s])) begin
          probes_in[s]++;
        end
        if ((flags & FLAG_RST) == 0) send_ack(s);
        return;
      end

      // RST: exactly at rcv_nxt ends the connection, elsewhere in the window gets a challenge ACK
      if ((flags & FLAG_RST) != 0) begin
        if (state[s] == PEER_SYN_RCVD || seg.seq == rcv_nxt[s]) begin
          resets_in[s]++;
          end_connection(s, "reset by the block");
        end else begin
          challenge_acks[s]++;
          send_ack(s);
        end
        return;
      end
      if ((flags & FLAG_SYN) != 0) begin
        challenge_acks[s]++;
        send_ack(s);
        return;
      end
      if ((flags & FLAG_ACK) == 0) return;

      // ACK completes the handshake
      if (state[s] == PEER_SYN_RCVD) begin
        if (seq_lt(snd_una[s], seg.ack) && seq_le(seg.ack, snd_max[s])) begin
          state[s] = PEER_ESTABLISHED;
          snd_wnd[s] = 32'(seg.window);
          snd_wl1[s] = seg.seq;
          snd_wl2[s] = seg.ack;
          $display("exchange: cycle %0d session %0d: established", now, s);
        end else begin
          send_control(s, seg.ack, 0, FLAG_RST);
          return;
        end
      end

      // ACK of data beyond what the exchange sent
      if (seq_lt(snd_max[s], seg.ack)) begin
        send_ack(s);
        return;
      end
      if (seq_lt(snd_una[s], seg.ack)) begin
        snd_una[s] = seg.ack;
        if (seq_lt(snd_nxt[s], snd_una[s])) snd_nxt[s] = snd_una[s];
        retries[s] = 0;
        rto_now[s] = longint'(rto_cycles);
        rto_due[s] = snd_una[s] == snd_max[s] ? 0 : now + rto_now[s];
        while (out_data[s].size() != 0 && seq_lt(out_base[s] + 64, snd_una[s])) begin
          void'(out_data[s].pop_front());
          out_base[s]++;
        end
      end
      if (seq_lt(snd_wl1[s], seg.seq) || (snd_wl1[s] == seg.seq && seq_le(snd_wl2[s], seg.ack))) begin
        snd_wnd[s] = 32'(seg.window);
        snd_wl1[s] = seg.seq;
        snd_wl2[s] = seg.ack;
        if (snd_wnd[s] != 0) persist_due[s] = 0;
      end
      fin_acked = fin_queued[s] && seq_lt(fin_seq[s], snd_una[s]);

      // Our FIN acknowledged
      case (state[s])
        PEER_FIN_WAIT_1: if (fin_acked) state[s] = PEER_FIN_WAIT_2;
        PEER_CLOSING: if (fin_acked) enter_time_wait(s);
        PEER_LAST_ACK: begin
          if (fin_acked) end_connection(s, "closed");
          return;
        end
        PEER_TIME_WAIT: begin
          if ((flags & FLAG_FIN) != 0) begin
            send_ack(s);
            time_wait_due[s] = now + longint'(time_wait_cycles);
          end
          return;
        end
        default: ;
      endcase

      // Payload in order, trimmed to rcv_nxt and the window
      take_fin = (flags & FLAG_FIN) != 0;
      if (length != 0 && state[s] inside {PEER_ESTABLISHED, PEER_FIN_WAIT_1, PEER_FIN_WAIT_2}) begin
        int unsigned skip;
        int unsigned take;
        int unsigned window = current_window(s);
        if (seq_lt(rcv_nxt[s], seg.seq)) begin
          out_of_order_in[s]++;
          send_ack(s);
          return;
        end
        skip = rcv_nxt[s] - seg.seq;
        if (skip != 0) overlaps_in[s]++;
        take = length - skip;
        if (take > window) begin
          take = window;
          take_fin = 1'b0;
        end
        for (int unsigned i = skip; i < skip + take; i++) receive_byte(s, seg.payload[i]);
        rcv_nxt[s] += take;
        bytes_in[s] += take;
        if (take != length - skip) send_ack(s);
        else if (take != 0) owe_ack(s, 1'b0);
      end else if (take_fin && seg.seq + length != rcv_nxt[s]) begin
        take_fin = 1'b0;
      end

      // FIN in order
      if (take_fin && !(state[s] inside {PEER_CLOSE_WAIT, PEER_CLOSING, PEER_LAST_ACK})) begin
        fins_in[s]++;
        rcv_nxt[s] += 1;
        send_ack(s);
        case (state[s])
          PEER_ESTABLISHED: begin
            state[s] = PEER_CLOSE_WAIT;
            if (close_on_fin) fin_now[s] = 1'b1;
          end
          PEER_FIN_WAIT_1: begin
            if (fin_acked) enter_time_wait(s);
            else state[s] = PEER_CLOSING;
          end
          PEER_FIN_WAIT_2: enter_time_wait(s);
          default: ;
        endcase
      end
    endfunction

    // Frame the block's stream into messages as bytes arrive in order
    protected function void receive_byte(int s, bit [7:0] value);
      int unsigned length;
      if (framing_lost[s]) return;
      partial[s].push_back(value);
      if (partial[s].size() < 2) return;
      length = get_le(partial[s], 0, 2);
      if (partial[s].size() == 2 && (length < 8 || length % 8 != 0 || length > MAX_MESSAGE_BYTES)) begin
        violation(s, $sformatf("message length %0d at stream offset %0d", length, rcv_nxt[s] - irs[s] - 2));
        protocol_errors++;
        framing_lost[s] = 1'b1;
        return;
      end
      if (partial[s].size() == length) begin
        committed[s].push_back(partial[s]);
        inbox[s].push_back(partial[s]);
        inbox_bytes[s] += length;
        partial[s].delete();
      end
    endfunction

    // Directed segments and closes asked for by the tests
    protected function void directed(int s);
      byte_q none;
      byte_q bytes;
      bit synced = state[s] inside {PEER_ESTABLISHED, PEER_CLOSE_WAIT, PEER_FIN_WAIT_1,
                                          PEER_FIN_WAIT_2, PEER_CLOSING, PEER_LAST_ACK, PEER_TIME_WAIT};

      if (rst_now[s] != RST_NONE && (synced || state[s] == PEER_SYN_RCVD)) begin
        case (rst_now[s])
          RST_AT_RCV_NXT: begin
            send_control(s, state[s] == PEER_SYN_RCVD ? iss[s] + 1 : snd_una[s], rcv_nxt[s],
                         FLAG_RST | FLAG_ACK);
            end_connection(s, "reset by the exchange");
          end
          // The block's rcv_nxt once every segment sent has arrived, while its ACKs are held
          RST_AT_SND_NXT: begin
            send_control(s, snd_nxt[s], rcv_nxt[s], FLAG_RST | FLAG_ACK);
            end_connection(s, "reset by the exchange");
          end
          RST_IN_WINDOW: begin
            int unsigned offset = snd_wnd[s] > 16 ? 8 : (snd_wnd[s] > 1 ? snd_wnd[s] - 1 : 1);
            send_control(s, snd_una[s] + offset, rcv_nxt[s], FLAG_RST | FLAG_ACK);
          end
          default: send_control(s, snd_una[s] + snd_wnd[s] + 32'h1000, rcv_nxt[s], FLAG_RST | FLAG_ACK);
        endcase
        rst_now[s] = RST_NONE;
      end
      if (fin_now[s]) begin
        if (state[s] inside {PEER_ESTABLISHED, PEER_CLOSE_WAIT} && !fin_queued[s] && pending[s].size() == 0) begin
          fin_queued[s] = 1'b1;
          fin_seq[s] = data_end(s);
          state[s] = state[s] == PEER_ESTABLISHED ? PEER_FIN_WAIT_1 : PEER_LAST_ACK;
          fin_now[s] = 1'b0;
        end else if (!(state[s] inside {PEER_ESTABLISHED, PEER_CLOSE_WAIT})) begin
          fin_now[s] = 1'b0;
        end
      end
      if (!synced) return;
      if (ack_interval[s] != 0 && now >= repeat_ack_due[s]) begin
        send_ack(s);
        repeat_ack_due[s] = now + longint'(ack_interval[s]);
      end
      if (syn_on_established[s] != 0) begin
        if (syn_on_established[s] == 1) send_segment(s, snd_nxt[s], rcv_nxt[s], FLAG_SYN | FLAG_ACK, none, exchange_mss[s]);
        else send_segment(s, iss[s], rcv_nxt[s], FLAG_SYN | FLAG_ACK, none, exchange_mss[s]);
        syn_on_established[s] = 0;
      end
      if (ack_beyond[s]) begin
        send_segment(s, snd_nxt[s], block_sent_end(s) + 32'd64, FLAG_ACK, none);
        ack_beyond[s] = 1'b0;
      end
      if (beyond_window[s]) begin
        repeat (8) bytes.push_back(8'hA5);
        send_segment(s, snd_wl2[s] + snd_wnd[s] + 32'd8, rcv_nxt[s], FLAG_ACK, bytes);
        beyond_window[s] = 1'b0;
      end
      if (probe_below[s]) begin
        send_segment(s, snd_una[s] - 1, rcv_nxt[s], FLAG_ACK, none);
        probe_below[s] = 1'b0;
      end
      while (duplicate_acks[s] != 0) begin
        send_segment(s, snd_nxt[s], rcv_nxt[s], FLAG_ACK, none);
        duplicate_acks[s]--;
      end
      if (resend_last[s]) begin
        bit [31:0] start = seq_lt(last_data_seq[s], out_base[s]) ? out_base[s] : last_data_seq[s];
        if (seq_lt(start, snd_nxt[s])) begin
          send_segment(s, start, rcv_nxt[s], FLAG_ACK, stream_bytes(s, start, snd_nxt[s] - start));
        end
        resend_last[s] = 1'b0;
      end
      if (out_of_order_next[s]) begin
        downlink.hold_next_payload = 1;
        out_of_order_next[s] = 1'b0;
      end
    endfunction

    // Retransmission, persist, delayed-ACK and TIME_WAIT timers
    protected function void timers(int s);
      if (time_wait_due[s] != 0 && now >= time_wait_due[s]) begin
        end_connection(s, "TIME_WAIT over");
        return;
      end
      if (ack_due[s] != 0 && now >= ack_due[s]) send_ack(s);
      if (!(state[s] inside {PEER_SYN_RCVD, PEER_ESTABLISHED, PEER_CLOSE_WAIT, PEER_FIN_WAIT_1,
                             PEER_CLOSING, PEER_LAST_ACK})) begin
        return;
      end
      // The persist timer stands in for it while the block's window is closed
      if (snd_una[s] == snd_max[s] || (snd_wnd[s] == 0 && state[s] != PEER_SYN_RCVD)) begin
        rto_due[s] = 0;
      end else if (rto_due[s] == 0) begin
        rto_due[s] = now + rto_now[s];
      end else if (now >= rto_due[s]) begin
        retries[s]++;
        if (retry_limit != 0 && retries[s] > retry_limit) begin
          send_control(s, snd_max[s], rcv_nxt[s], FLAG_RST | FLAG_ACK);
          end_connection(s, "retry limit");
          return;
        end
        retransmissions[s]++;
        snd_nxt[s] = snd_una[s];
        rto_now[s] = rto_now[s] * 2 > longint'(rto_max_cycles) ? longint'(rto_max_cycles) : rto_now[s] * 2;
        rto_due[s] = now + rto_now[s];
      end
    endfunction

    // Send at most one segment of session s
    protected function void transmit(int s);
      int unsigned usable;
      int unsigned available;
      int unsigned length;
      int unsigned limit;
      bit [31:0] start;
      byte_q none;

      if (state[s] == PEER_SYN_RCVD) begin
        if (snd_nxt[s] == iss[s]) send_syn_ack(s);
        return;
      end
      if (!(state[s] inside {PEER_ESTABLISHED, PEER_CLOSE_WAIT, PEER_FIN_WAIT_1, PEER_CLOSING,
                             PEER_LAST_ACK})) begin
        return;
      end

      // New data or go-back-N, within the block's window and MSS
      usable = seq_lt(snd_nxt[s], snd_una[s] + snd_wnd[s]) ? snd_una[s] + snd_wnd[s] - snd_nxt[s] : 0;
      available = seq_lt(snd_nxt[s], data_end(s)) ? data_end(s) - snd_nxt[s] : 0;
      limit = block_mss[s] < exchange_mss[s] ? block_mss[s] : exchange_mss[s];
      if (available != 0 && usable != 0) begin
        length = available;
        if (length > usable) length = usable;
        if (length > limit) length = limit;
        if (length > 1 && chance(odd_segment_percent)) length = $urandom_range(length - 1, 1);
        start = snd_nxt[s];
        if ((overlap_next[s] || chance(overlap_percent)) && seq_lt(out_base[s], start)) begin
          int unsigned back = start - out_base[s];
          back = $urandom_range(back > 16 ? 16 : back, 1);
          start -= back;
          length += back;
          overlap_next[s] = 1'b0;
        end
        last_data_seq[s] = start;
        send_segment(s, start, rcv_nxt[s], FLAG_ACK, stream_bytes(s, start, length));
        snd_nxt[s] = start + length;
        snd_max[s] = seq_max(snd_max[s], snd_nxt[s]);
        if (rto_due[s] == 0) rto_due[s] = now + rto_now[s];
        return;
      end

      // FIN once every byte before it has gone
      if (fin_queued[s] && snd_nxt[s] == fin_seq[s]) begin
        send_control(s, fin_seq[s], rcv_nxt[s], FLAG_FIN | FLAG_ACK);
        snd_nxt[s] = fin_seq[s] + 1;
        snd_max[s] = seq_max(snd_max[s], snd_nxt[s]);
        if (rto_due[s] == 0) rto_due[s] = now + rto_now[s];
        return;
      end

      // Window probe while the block's window is closed
      if (available != 0 && snd_wnd[s] == 0 && persist_probe[s] != PROBE_OFF) begin
        if (persist_due[s] == 0) begin
          persist_due[s] = now + longint'(persist_cycles);
        end else if (now >= persist_due[s]) begin
          probes_out[s]++;
          probe_log[s].push_back(now);
          if (probe_log[s].size() > log_limit) void'(probe_log[s].pop_front());
          if (persist_probe[s] == PROBE_BELOW) begin
            send_segment(s, snd_una[s] - 32'd1, rcv_nxt[s], FLAG_ACK, none);
          end else begin
            send_segment(s, snd_nxt[s], rcv_nxt[s], FLAG_ACK, stream_bytes(s, snd_nxt[s], 1));
            snd_max[s] = seq_max(snd_max[s], snd_nxt[s] + 1);
          end
          persist_due[s] = now + longint'(persist_cycles);
        end
      end
    endfunction

    // The engine reads one message at a time, freeing the receive buffer
    protected function void engine(int s);
      byte_q message;
      if (reading_paused[s] || window_closed[s] || inbox[s].size() == 0 || now < next_read[s]) return;
      message = inbox[s].pop_front();
      inbox_bytes[s] -= message.size();
      next_read[s] = now + longint'(read_interval);
      process_message(s, message);
    endfunction

    // Owe a window update when the window opens again to the block's MSS
    protected function void window_update(int s);
      int unsigned window = current_window(s);
      int unsigned threshold = block_mss[s];
      if (!(state[s] inside {PEER_ESTABLISHED, PEER_FIN_WAIT_1, PEER_FIN_WAIT_2})) return;
      if (threshold > rx_buffer_bytes[s] / 2) threshold = rx_buffer_bytes[s] / 2;
      if (threshold == 0) threshold = 1;
      if (last_window[s] < threshold && window >= threshold) begin
        window_updates[s]++;
        send_ack(s);
      end
    endfunction

    protected function void heartbeat(int s);
      if (heartbeat_interval == 0 || state[s] != PEER_ESTABLISHED || fin_queued[s]) return;
      if (now - last_sent[s] >= longint'(heartbeat_interval) && pending[s].size() == 0 &&
          snd_nxt[s] == data_end(s)) begin
        send_heartbeat(s);
        last_sent[s] = now;
      end
    endfunction

    // One cycle of the exchange, after the port calls of the cycle
    function void tick();
      byte_q frame;
      bit error;
      now++;

      // Frames from the block that the network delivers now
      while (uplink.pop(now, frame, error)) receive_frame(frame, error);
      uplink.release_held(now);

      for (int s = 0; s < int'(sessions); s++) begin
        directed(s);
        engine(s);
        release_answers(s);
        heartbeat(s);
        timers(s);
        window_update(s);
        transmit(s);
      end

      // Frames towards the block that the network delivers now
      while (downlink.pop(now, frame, error)) begin
        rx_frames.push_back(frame);
        rx_errors.push_back(error);
      end
      downlink.release_held(now);
    endfunction

    // A committed frame from the block goes onto the network
    protected virtual function void check_frame(byte_q frame);
      super.check_frame(frame);
      uplink.push(frame, now);
    endfunction

    // Beat to drive on the MAC receive port this cycle, 0 for an idle cycle
    function bit get_rx_beat(output logic [63:0] data, output logic [7:0] keep, output bit last,
                             output bit error);
      data = '0;
      keep = '0;
      last = 1'b0;
      error = 1'b0;
      if (!beat_active) begin
        if (gap_left != 0) begin
          gap_left--;
          return 1'b0;
        end
        if (rx_frames.size() == 0) return 1'b0;
        current = rx_frames.pop_front();
        current_error = rx_errors.pop_front();
        beat_index = 0;
        beat_active = 1'b1;
      end else if (chance(pause_percent)) begin
        return 1'b0;
      end
      for (int k = 0; k < 8; k++) begin
        int unsigned index = beat_index * 8 + k;
        if (index < current.size()) begin
          data[8*k+:8] = current[index];
          keep[k] = 1'b1;
        end
      end
      beat_index++;
      if (beat_index * 8 >= current.size()) begin
        last = 1'b1;
        error = current_error;
        beat_active = 1'b0;
        gap_left = $urandom_range(gap_max, gap_min);
        frames_to_block++;
      end
      return 1'b1;
    endfunction
  endclass

endpackage
