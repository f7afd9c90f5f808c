// Transmit unit testbench

module tmq_oe_tx_tb;
  import tmq_oe_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned SESSIONS = CFG.sessions;
  localparam int unsigned RING_BYTES = CFG.tx_ring_bytes;
  localparam int unsigned RING_WORDS = RING_BYTES / 8;
  localparam int unsigned RING_W = $clog2(RING_WORDS);
  localparam int unsigned STAGE_BYTES = 2048;
  localparam int unsigned PERIOD = 10;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned QUEUE_LIMIT = 30;
  localparam int unsigned HISTORY = 8;
  localparam logic [7:0] SOFTWARE_TYPE = 8'h31;
  // Cycles from the segment choice to the segment start report
  localparam int unsigned START_DELAY = 3;

  typedef byte unsigned bytes_t[$];
  typedef logic [SESSION_W-1:0] session_t;

  // A queued message with the bytes it must carry
  typedef struct {
    msg_kind_e      kind;
    byte unsigned   bytes[$];
    verdict_state_e verdict;
    int unsigned    id;
    bit             marked;
    bit             no_spec;
  } message_t;

  // What the session model offers in one cycle, kept for the priority checks
  typedef struct packed {
    logic rst;
    logic syn;
    logic ack;
  } offer_t;

  // A segment as the unit reported its start
  typedef struct {
    session_t      session;
    segment_kind_e kind;
    bit            speculative;
    logic [31:0]   seq;
    int unsigned   length;
    logic [5:0]    flags;
    logic [15:0]   ip_id;
    longint        cycle;
  } start_t;

  logic clk;
  // verilator lint_off SYNCASYNCNET
  // The design's reset is asynchronous and sampled by its assertions.
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  global_cfg_t global_cfg;
  session_cfg_t [SESSIONS-1:0] session_cfg;
  session_want_t [SESSIONS-1:0] want;
  segment_start_t segment_start;
  segment_end_t segment_end;
  sendq_status_t [SESSIONS-1:0] tx_status;
  sendq_query_t tx_query;
  sendq_answer_t tx_answer;
  sendq_sum_t tx_sum;
  verdict_state_e tx_frame_verdict;
  logic tx_frame_unknown;
  logic tx_word_valid;
  logic tx_word_ready;
  logic [WORD_W-1:0] tx_word;
  logic tx_word_last;
  logic tx_commit;
  logic tx_abort;
  logic ring_write;
  logic [SESSION_W-1:0] ring_write_session;
  logic [RING_W-1:0] ring_write_address;
  logic [WORD_W-1:0] ring_write_data;
  logic ring_read;
  logic [SESSION_W-1:0] ring_read_session;
  logic [RING_W-1:0] ring_read_address;
  logic [WORD_W-1:0] ring_read_data;
  logic mac_valid;
  logic mac_ready;
  logic [WORD_W-1:0] mac_data;
  logic [KEEP_W-1:0] mac_keep;
  logic mac_last;
  logic mac_abort;
  logic [COUNTERS-1:0][COUNT_STEP_W-1:0] count_step;

  tmq_oe_tx #(
      .CFG        (CFG),
      .STAGE_BYTES(STAGE_BYTES)
  ) u_dut (
      .clk                 (clk),
      .rst_ni              (rst_n),
      .global_cfg_i        (global_cfg),
      .session_cfg_i       (session_cfg),
      .want_i              (want),
      .segment_start_o     (segment_start),
      .segment_end_o       (segment_end),
      .tx_status_i         (tx_status),
      .tx_query_o          (tx_query),
      .tx_answer_i         (tx_answer),
      .tx_sum_i            (tx_sum),
      .tx_frame_verdict_i  (tx_frame_verdict),
      .tx_frame_unknown_i  (tx_frame_unknown),
      .tx_word_valid_i     (tx_word_valid),
      .tx_word_ready_o     (tx_word_ready),
      .tx_word_i           (tx_word),
      .tx_word_last_i      (tx_word_last),
      .tx_commit_o         (tx_commit),
      .tx_abort_o          (tx_abort),
      .ring_write_o        (ring_write),
      .ring_write_session_o(ring_write_session),
      .ring_write_address_o(ring_write_address),
      .ring_write_data_o   (ring_write_data),
      .ring_read_o         (ring_read),
      .ring_read_session_o (ring_read_session),
      .ring_read_address_o (ring_read_address),
      .ring_read_data_i    (ring_read_data),
      .mac_tx_valid_o      (mac_valid),
      .mac_tx_ready_i      (mac_ready),
      .mac_tx_data_o       (mac_data),
      .mac_tx_keep_o       (mac_keep),
      .mac_tx_last_o       (mac_last),
      .mac_tx_abort_o      (mac_abort),
      .count_step_o        (count_step)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // Stop a run that never ends
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tx: watchdog, no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // Session model
  logic [31:0] snd_una[SESSIONS];
  logic [31:0] snd_nxt[SESSIONS];
  logic [31:0] snd_max[SESSIONS];
  logic [31:0] rcv_nxt[SESSIONS];
  logic [15:0] window[SESSIONS];
  logic [15:0] ip_id[SESSIONS];
  int unsigned peer_window[SESSIONS];
  int unsigned mss[SESSIONS];
  bit want_rst[SESSIONS];
  bit rst_with_ack[SESSIONS];
  logic [31:0] rst_seq[SESSIONS];
  logic [31:0] rst_ack[SESSIONS];
  bit want_syn[SESSIONS];
  bit want_ack[SESSIONS];
  bit want_fin[SESSIONS];
  bit want_probe[SESSIONS];
  bit data_on[SESSIONS];
  bit fin_sent[SESSIONS];
  byte unsigned stream[SESSIONS][$];
  offer_t offers[HISTORY][SESSIONS];
  int unsigned limit_history[HISTORY][SESSIONS];

  // Send queue model
  message_t queue[SESSIONS][$];
  int unsigned verdict_order[$];
  int unsigned next_id;
  bit frame_open;
  session_t frame_session;
  int unsigned frame_count;
  bit frame_spec;
  bit frame_unknown;
  int unsigned frame_id;
  bit answer_valid;
  logic [SENDQ_ENTRIES_W-1:0] answer_entries;
  logic [SENDQ_BYTES_W-1:0] answer_bytes;
  longint sum_due;
  logic [SUM_W-1:0] sum_value;
  logic [WORD_W-1:0] word_plan[$];
  longint word_plan_start;
  int unsigned word_plan_next;
  logic [WORD_W-1:0] word_fifo[$];
  int unsigned words_taken;
  bit broadcast_valid;
  bit broadcast_pass;
  int unsigned broadcast_id;
  bit head_removed[SESSIONS];
  int unsigned query_count;
  int unsigned query_limit;

  // Transmit ring model
  logic [WORD_W-1:0] ring[SESSIONS][RING_WORDS];
  logic [WORD_W-1:0] ring_read_q;

  // Frame on the MAC port
  byte unsigned beats[$];
  bit in_frame;
  bit last_offered;
  bit held_valid;
  logic [WORD_W-1:0] held_data;
  logic [KEEP_W-1:0] held_keep;
  logic held_last;
  logic held_abort;
  bit expect_abort;
  bit expect_known;
  verdict_state_e verdict_at_last;
  bit request_at_last;
  longint last_frame_end;
  start_t starts[$];

  // Frame the send queue opened, as the transmit side should carry it
  bit query_frame;
  session_t query_session;
  bytes_t query_bytes;
  bit query_spec;
  bit spec_counted;
  int unsigned query_heartbeats;
  int unsigned query_software;
  logic [RING_W-1:0] write_expect[$];
  logic [WORD_W-1:0] write_data_expect[$];

  // Stimulus settings of the running phase
  int unsigned ready_percent;
  int unsigned push_percent;
  int unsigned verdict_percent;
  int unsigned reject_percent;
  int unsigned ack_percent;
  int unsigned rewind_permille;
  int unsigned flush_permille;
  int unsigned flag_permille;
  bit verdicts_on;
  bit stimulus_on;
  bit check_gaps;
  bit fill_ones;

  // Counts the bench expects of the unit's counter steps
  longint expect_count[COUNTERS];
  longint seen_count[COUNTERS];

  // Results
  longint cycle;
  int unsigned errors;
  int unsigned reported;
  int passed;
  int failed;
  int unsigned count_frames;
  int unsigned count_data;
  int unsigned count_retransmits;
  int unsigned count_spec_commits;
  int unsigned count_spec_rejects;
  int unsigned count_spec_late;
  int unsigned count_flush_aborts;
  int unsigned count_gaps;
  int unsigned count_kind[8];
  int unsigned count_fin_rides;

  function automatic void fail(string text);
    errors++;
    if (reported < REPORT_LIMIT) begin
      $display("tx: ERROR at cycle %0d: %s", cycle, text);
    end
    reported++;
  endfunction

  // Byte helpers
  function automatic void put_be(ref bytes_t data, input logic [31:0] value, input int count);
    for (int i = count - 1; i >= 0; i--) data.push_back(value[8*i+:8]);
  endfunction

  function automatic logic [31:0] get_be(const ref bytes_t data, input int offset, input int count);
    logic [31:0] value = '0;
    for (int i = 0; i < count; i++) value = (value << 8) | 32'(data[offset+i]);
    return value;
  endfunction

  function automatic logic [47:0] get_mac(const ref bytes_t data, input int offset);
    logic [47:0] value = '0;
    for (int i = 0; i < 6; i++) value = (value << 8) | 48'(data[offset+i]);
    return value;
  endfunction

  // Ones' complement sum of 16-bit big-endian words, as the Internet checksum adds them
  function automatic logic [31:0] add_words(const ref bytes_t data, input int first, input int count,
                                           input logic [31:0] start);
    logic [31:0] sum = start;
    for (int i = 0; i < count; i += 2) begin
      sum += 32'({data[first+i], (i + 1 < count) ? data[first+i+1] : 8'h00});
    end
    return sum;
  endfunction

  function automatic logic [15:0] fold(logic [31:0] sum);
    while (sum[31:16] != 0) sum = 32'(sum[15:0]) + 32'(sum[31:16]);
    return sum[15:0];
  endfunction

  function automatic logic [WORD_W-1:0] word_of(const ref bytes_t data, input int index);
    logic [WORD_W-1:0] value = '0;
    for (int i = 0; i < 8; i++) value[8*i+:8] = data[8*index+i];
    return value;
  endfunction

  // Messages as the exchange protocol lays them out
  function automatic bytes_t make_message(msg_kind_e kind);
    bytes_t data;
    int unsigned length;
    logic [7:0] message_type;
    case (kind)
      KIND_NEW: begin
        length = LEN_NEW;
        message_type = MSG_NEW;
      end
      KIND_REPLACE: begin
        length = LEN_REPLACE;
        message_type = MSG_REPLACE;
      end
      KIND_CANCEL: begin
        length = LEN_CANCEL;
        message_type = MSG_CANCEL;
      end
      KIND_HEARTBEAT: begin
        length = LEN_HEARTBEAT;
        message_type = MSG_HEARTBEAT;
      end
      default: begin
        length = 8 * $urandom_range(8, 1);
        message_type = SOFTWARE_TYPE;
      end
    endcase
    data.push_back(length[7:0]);
    data.push_back(length[15:8]);
    data.push_back(message_type);
    for (int i = 3; i < length; i++) begin
      data.push_back(kind == KIND_HEARTBEAT ? 8'h00 : fill_ones ? 8'hFF : 8'($urandom));
    end
    return data;
  endfunction

  function automatic bit is_order(msg_kind_e kind);
    return kind == KIND_NEW || kind == KIND_REPLACE || kind == KIND_CANCEL;
  endfunction

  function automatic bit seq_lt(logic [31:0] a, logic [31:0] b);
    return $signed(a - b) < 0;
  endfunction

  function automatic logic [31:0] word_floor(session_t s, logic [31:0] seq);
    return seq - ((seq - session_cfg[s].iss - 1) & 32'h7);
  endfunction

  function automatic int unsigned min_int(int unsigned a, int unsigned b);
    return a < b ? a : b;
  endfunction

  // Session model: bytes new data and retransmission may use
  function automatic int unsigned new_room(session_t s);
    longint window_room;
    longint ring_room;
    window_room = longint'($signed(snd_una[s] + peer_window[s] - snd_max[s]));
    ring_room = longint'(RING_BYTES) - longint'(32'(snd_max[s] - snd_una[s]));
    if (window_room < 0) window_room = 0;
    if (ring_room < window_room) window_room = ring_room;
    return window_room > 65535 ? 65535 : int'(window_room);
  endfunction

  function automatic int unsigned resend_room(session_t s);
    logic [31:0] edge_word;
    logic [31:0] limit;
    edge_word = word_floor(s, snd_una[s] + peer_window[s]);
    limit = seq_lt(edge_word, data_end(s)) ? edge_word : data_end(s);
    return seq_lt(snd_nxt[s], limit) ? int'(limit - snd_nxt[s]) : 0;
  endfunction

  function automatic logic [31:0] data_end(session_t s);
    return fin_sent[s] ? snd_max[s] - 1 : snd_max[s];
  endfunction

  // Send queue model: firm bytes from the first unsent message, and the speculation offer
  function automatic int unsigned firm_bytes(session_t s);
    int unsigned bytes = 0;
    for (int i = 0; i < queue[s].size(); i++) begin
      if (queue[s][i].verdict != VERDICT_PASS || queue[s][i].marked) break;
      bytes += queue[s][i].bytes.size();
    end
    return bytes;
  endfunction

  function automatic bit marked_any(session_t s);
    for (int i = 0; i < queue[s].size(); i++) if (queue[s][i].marked) return 1;
    return 0;
  endfunction

  function automatic bit spec_offered(session_t s);
    return queue[s].size() != 0 && queue[s][0].verdict == VERDICT_WAIT && !queue[s][0].no_spec &&
        !marked_any(s);
  endfunction

  function automatic int find_message(int unsigned id, output session_t session);
    session = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      for (int i = 0; i < queue[s].size(); i++) begin
        if (queue[s][i].id == id) begin
          session = session_t'(s);
          return i;
        end
      end
    end
    return -1;
  endfunction

  function automatic bit locked(session_t s);
    return frame_open && frame_session == s;
  endfunction

  // Inputs of one cycle
  task automatic drive_inputs();
    mac_ready = ($urandom_range(99) < ready_percent);

    // Session wants
    for (int s = 0; s < SESSIONS; s++) begin
      int unsigned room;
      session_want_t w;
      w = '0;
      room = resend_room(session_t'(s));
      w.rst = want_rst[s];
      w.rst_seq = rst_seq[s];
      w.rst_ack = rst_ack[s];
      w.rst_with_ack = rst_with_ack[s];
      w.syn = want_syn[s];
      w.ack = want_ack[s];
      w.retransmit = seq_lt(snd_nxt[s], data_end(session_t'(s))) && room != 0;
      // A FIN to send again is wanted alone only at its sequence number, else beside a resend
      w.fin = want_fin[s] && (!fin_sent[s] || !seq_lt(snd_nxt[s], data_end(session_t'(s))) ||
                              w.retransmit);
      w.data = data_on[s] && snd_nxt[s] == snd_max[s] && !fin_sent[s];
      w.probe = want_probe[s];
      w.snd_nxt = snd_nxt[s];
      w.snd_max = snd_max[s];
      w.snd_una = snd_una[s];
      w.new_limit = 16'(new_room(session_t'(s)));
      w.retransmit_limit = 16'(room);
      w.mss = 16'(mss[s]);
      w.rcv_nxt = rcv_nxt[s];
      w.window = window[s];
      w.ip_id = ip_id[s];
      want[s] = w;
    end

    // Verdict broadcast of this cycle, oldest waiting first
    broadcast_valid = 0;
    if (verdicts_on && verdict_order.size() != 0 && $urandom_range(99) < verdict_percent) begin
      broadcast_valid = 1;
      broadcast_id = verdict_order[0];
      broadcast_pass = $urandom_range(99) >= reject_percent;
    end

    // Send queue outputs
    for (int s = 0; s < SESSIONS; s++) begin
      sendq_status_t status;
      status = '0;
      status.abort_request = marked_any(session_t'(s));
      if (!locked(session_t'(s)) && !status.abort_request) begin
        status.firm_bytes = SENDQ_BYTES_W'(firm_bytes(session_t'(s)));
        status.speculative = spec_offered(session_t'(s)) && firm_bytes(session_t'(s)) == 0;
        if (queue[s].size() != 0) begin
          status.speculative_bytes = MSG_LEN_W'(queue[s][0].bytes.size());
        end
      end
      if (queue[s].size() != 0 && !head_removed[s]) begin
        status.head_bytes = MSG_LEN_W'(queue[s][0].bytes.size());
      end
      tx_status[s] = status;
    end
    tx_answer = '{valid: answer_valid, entries: answer_entries, bytes: answer_bytes};
    tx_sum = '{valid: sum_due == cycle, sum: sum_value};
    while (word_plan_next < word_plan.size() &&
           word_plan_start + longint'(word_plan_next) <= cycle) begin
      word_fifo.push_back(word_plan[word_plan_next]);
      word_plan_next++;
    end
    tx_word_valid = word_fifo.size() != 0;
    tx_word = tx_word_valid ? word_fifo[0] : WORD_W'($urandom);
    tx_word_last = tx_word_valid && words_taken + 1 == word_plan.size();
    tx_frame_verdict = verdict_state_e'($urandom_range(2));
    if (frame_open) begin
      session_t session;
      int index;
      index = find_message(frame_id, session);
      if (index >= 0) begin
        tx_frame_verdict = queue[session][index].verdict;
        if (broadcast_valid && broadcast_id == frame_id && tx_frame_verdict == VERDICT_WAIT) begin
          tx_frame_verdict = broadcast_pass ? VERDICT_PASS : VERDICT_REJECT;
        end
      end
    end
    tx_frame_unknown = frame_open ? frame_unknown : tx_frame_verdict == VERDICT_WAIT;
    ring_read_data = ring_read_q;
  endtask

  // Every header field of a frame, its checksums, payload and padding
  task automatic check_frame(bytes_t frame, bit aborted);
    start_t start;
    session_t s;
    int unsigned payload_offset;
    int unsigned payload;
    int unsigned total;
    int unsigned expect_bytes;
    logic [15:0] ip_sum;
    logic [15:0] tcp_sum;
    logic [31:0] partial;
    logic [7:0] flags;
    logic [15:0] expect_window;
    bytes_t expected;

    if (starts.size() != 1) begin
      fail($sformatf("frame ended with %0d segment starts reported", starts.size()));
      if (starts.size() == 0) return;
    end
    start = starts.pop_front();
    s = start.session;
    count_frames++;
    count_kind[start.kind]++;

    if (frame.size() < MIN_FRAME_BYTES) begin
      fail($sformatf("frame of %0d bytes", frame.size()));
      return;
    end

    // Ethernet and IP
    if (get_mac(frame, 0) != session_cfg[s].peer_mac) begin
      fail($sformatf("destination MAC %012h of session %0d, expected %012h", get_mac(frame, 0), s,
                     session_cfg[s].peer_mac));
    end
    if (get_mac(frame, 6) != global_cfg.mac) fail("source MAC");
    if (get_be(frame, 12, 2) != 32'h0800) fail("EtherType");
    if (frame[14] != 8'h45 || frame[15] != 8'h00) fail("version, header length or DSCP");
    total = get_be(frame, 16, 2);
    if (get_be(frame, 18, 2) != 32'(start.ip_id)) begin
      fail($sformatf("identification %0d, expected %0d", get_be(frame, 18, 2), start.ip_id));
    end
    if (get_be(frame, 20, 2) != 32'h4000) fail("fragment field");
    if (frame[22] != global_cfg.ttl) fail("TTL");
    if (frame[23] != 8'd6) fail("protocol");
    if (get_be(frame, 26, 4) != global_cfg.ip) fail("source IP");
    if (get_be(frame, 30, 4) != session_cfg[s].peer_ip) fail("destination IP");
    ip_sum = fold(add_words(frame, 14, 20, 0));
    if (ip_sum != 16'hFFFF) fail($sformatf("IP header checksum sums to %04h", ip_sum));

    // TCP header
    if (get_be(frame, 34, 2) != 32'(session_cfg[s].local_port)) fail("source port");
    if (get_be(frame, 36, 2) != 32'(session_cfg[s].peer_port)) fail("destination port");
    if (get_be(frame, 38, 4) != start.seq) begin
      fail($sformatf("sequence %08h, segment start said %08h", get_be(frame, 38, 4), start.seq));
    end
    flags = frame[47];
    if (flags != 8'(start.flags)) begin
      fail($sformatf("flags %02h, segment start said %02h", flags, start.flags));
    end
    if (get_be(frame, 52, 2) != 0) fail("urgent pointer");
    payload_offset = flags[TCP_SYN] ? 58 : 54;
    if (flags[TCP_SYN]) begin
      if (frame[46] != 8'h60 || total != 44) fail("SYN data offset or length");
      if (frame[54] != 8'd2 || frame[55] != 8'd4) fail("SYN without the MSS option");
      if (get_be(frame, 56, 2) != 32'(session_cfg[s].mss < 64 ? 64 : session_cfg[s].mss)) begin
        fail($sformatf("MSS option %0d", get_be(frame, 56, 2)));
      end
    end else if (frame[46] != 8'h50) begin
      fail("data offset");
    end
    if (total < payload_offset - 14 || 14 + total > frame.size()) begin
      fail($sformatf("IP total length %0d in a frame of %0d bytes", total, frame.size()));
      return;
    end
    payload = 14 + total - payload_offset;
    expect_bytes = (14 + total < MIN_FRAME_BYTES) ? MIN_FRAME_BYTES : 14 + total;
    if (frame.size() != expect_bytes) begin
      fail($sformatf("frame of %0d bytes for IP length %0d", frame.size(), total));
    end
    for (int unsigned i = 14 + total; i < frame.size(); i++) begin
      if (frame[i] != 8'h00) begin
        fail($sformatf("padding byte %0d is %02h", i, frame[i]));
        break;
      end
    end
    if (payload != start.length) begin
      fail($sformatf("payload of %0d bytes, segment start said %0d", payload, start.length));
    end
    if (flags[TCP_PSH] != (payload != 0)) fail("PSH and payload disagree");
    partial = 32'(global_cfg.ip[31:16]) + 32'(global_cfg.ip[15:0]) +
        32'(session_cfg[s].peer_ip[31:16]) + 32'(session_cfg[s].peer_ip[15:0]) + 32'd6 +
        32'(total - 20);
    tcp_sum = fold(add_words(frame, 34, total - 20, partial));
    if (tcp_sum != 16'hFFFF) fail($sformatf("TCP checksum sums to %04h", tcp_sum));

    // Kind-specific fields
    expect_window = window[s];
    case (start.kind)
      SEGMENT_RST: begin
        expect_window = '0;
        if (flags != (8'(1 << TCP_RST) | (rst_with_ack[s] ? 8'(1 << TCP_ACK) : 8'h00))) begin
          fail($sformatf("RST flags %02h", flags));
        end
        if (start.seq != rst_seq[s]) fail("RST sequence");
        if (get_be(frame, 42, 4) != (rst_with_ack[s] ? rst_ack[s] : 32'h0)) fail("RST ack");
        expect_count[COUNT_RST_SENT]++;
      end
      SEGMENT_SYN: begin
        if (flags != 8'(1 << TCP_SYN)) fail($sformatf("SYN flags %02h", flags));
        if (get_be(frame, 42, 4) != 0) fail("SYN acknowledges");
        if (start.seq != session_cfg[s].iss) fail("SYN sequence");
      end
      SEGMENT_ACK, SEGMENT_PROBE: begin
        if (flags != 8'(1 << TCP_ACK)) fail($sformatf("pure ACK flags %02h", flags));
        if (start.kind == SEGMENT_PROBE && start.seq != snd_una[s] - 1) fail("probe sequence");
      end
      SEGMENT_FIN: begin
        if (flags != 8'((1 << TCP_ACK) | (1 << TCP_FIN))) fail($sformatf("FIN flags %02h", flags));
      end
      SEGMENT_RETRANSMIT: begin
        logic [31:0] offset;
        offset = start.seq - session_cfg[s].iss - 1;
        if (flags[TCP_ACK] != 1 || flags[TCP_SYN] || flags[TCP_RST]) fail("resend flags");
        if (offset[2:0] != 0 || payload % 8 != 0 || payload == 0) fail("resend not on words");
        if (payload > mss[s] || payload > STAGE_BYTES) fail($sformatf("resend of %0d bytes", payload));
        if (offset + payload > stream[s].size()) begin
          fail($sformatf("resend of %0d bytes at offset %0d past the %0d committed", payload,
                         offset, stream[s].size()));
        end else begin
          for (int unsigned i = 0; i < payload; i++) expected.push_back(stream[s][offset+i]);
        end
        if (flags[TCP_FIN] && start.seq + payload != data_end(s)) fail("FIN on a resend short of the end");
        if (flags[TCP_FIN]) count_fin_rides++;
        if (!aborted) expect_count[COUNT_RETRANSMITTED]++;
        count_retransmits++;
      end
      SEGMENT_DATA: begin
        if (flags != 8'((1 << TCP_ACK) | (1 << TCP_PSH))) fail($sformatf("data flags %02h", flags));
        if (start.seq != snd_max[s]) fail($sformatf("data at %08h, snd_max %08h", start.seq, snd_max[s]));
        if (!query_frame || query_session != s) fail("data frame without its batch");
        expected = query_bytes;
        count_data++;
      end
      default: fail($sformatf("segment kind %s", start.kind.name()));
    endcase
    if (get_be(frame, 48, 2) != 32'(expect_window)) fail("window");
    if (start.kind != SEGMENT_RST && start.kind != SEGMENT_SYN &&
        get_be(frame, 42, 4) != rcv_nxt[s]) begin
      fail("acknowledgment number");
    end
    if (start.kind == SEGMENT_DATA || start.kind == SEGMENT_RETRANSMIT) begin
      if (expected.size() != payload) begin
        fail($sformatf("payload of %0d bytes, expected %0d", payload, expected.size()));
      end else begin
        for (int unsigned i = 0; i < payload; i++) begin
          if (frame[payload_offset+i] != expected[i]) begin
            fail($sformatf("payload byte %0d is %02h, expected %02h", i, frame[payload_offset+i],
                           expected[i]));
            break;
          end
        end
      end
    end
    if (!aborted) begin
      expect_count[COUNT_TX_FRAMES]++;
      expect_count[COUNT_TX_BYTES] += longint'(frame.size());
    end
  endtask

  // MAC port: handshake rules, beats into bytes, the abort flag at the last beat
  task automatic watch_mac(output bit frame_done, output bit frame_aborted);
    frame_done = 0;
    frame_aborted = 0;
    if (held_valid) begin
      if (!mac_valid) fail("valid dropped before ready");
      else if (mac_data !== held_data || mac_keep !== held_keep || mac_last !== held_last ||
               mac_abort !== held_abort) begin
        fail("beat changed while held");
      end
    end
    if (in_frame && !mac_valid) fail("valid dropped inside a frame");
    if (!mac_valid) begin
      held_valid = 0;
      return;
    end
    if (!in_frame) begin
      in_frame = 1;
      if (check_gaps && last_frame_end >= 0 && cycle - last_frame_end > 2) begin
        fail($sformatf("%0d idle cycles between frames", cycle - last_frame_end - 1));
      end
      if (last_frame_end >= 0 && cycle - last_frame_end == 2) count_gaps++;
    end
    if (mac_abort && !mac_last) fail("abort on a beat that is not the last");
    if (!mac_last && mac_keep != '1) fail("keep not full before the last beat");
    if (mac_last && !(mac_keep inside {8'h01, 8'h03, 8'h07, 8'h0F, 8'h1F, 8'h3F, 8'h7F, 8'hFF})) begin
      fail($sformatf("last keep %02h not contiguous", mac_keep));
    end

    // The abort flag is fixed when the last beat is first offered
    if (mac_last && !last_offered) begin
      last_offered = 1;
      verdict_at_last = tx_frame_verdict;
      request_at_last = query_frame && tx_status[query_session].abort_request;
      expect_known = query_frame;
      expect_abort = query_frame &&
          (request_at_last || (query_spec && tx_frame_verdict != VERDICT_PASS));
      if (expect_known && mac_abort != expect_abort) begin
        fail($sformatf("last beat abort %b, expected %b (verdict %s, abort request %b)", mac_abort,
                       expect_abort, tx_frame_verdict.name(), request_at_last));
      end
      if (!query_frame && mac_abort) fail("abort on a frame with no batch");
    end
    held_valid = !mac_ready;
    held_data = mac_data;
    held_keep = mac_keep;
    held_last = mac_last;
    held_abort = mac_abort;
    if (mac_ready) begin
      for (int k = 0; k < KEEP_W; k++) if (mac_keep[k]) beats.push_back(mac_data[8*k+:8]);
      if (mac_last) begin
        frame_done = 1;
        frame_aborted = mac_abort;
      end
    end
  endtask

  // Outcome of a frame that ended in this cycle
  task automatic end_frame(bit aborted);
    start_t start;
    if (starts.size() != 0) start = starts[0];
    check_frame(beats, aborted);
    beats.delete();
    in_frame = 0;
    last_offered = 0;
    last_frame_end = cycle;

    if (!segment_end.valid || segment_end.commit != !aborted ||
        segment_end.session != start.session) begin
      fail("segment end missing or wrong at the last beat");
    end
    if (query_frame) begin
      if (tx_commit != !aborted || tx_abort != aborted) fail("commit or abort does not match the frame");
      if (query_spec && spec_counted) begin
        if (!aborted) begin
          expect_count[COUNT_SPEC_COMMITTED]++;
          count_spec_commits++;
        end else if (verdict_at_last == VERDICT_REJECT) begin
          expect_count[COUNT_SPEC_REJECTED]++;
          count_spec_rejects++;
        end else if (!request_at_last) begin
          expect_count[COUNT_SPEC_LATE]++;
          count_spec_late++;
        end
      end
      if (aborted && request_at_last) count_flush_aborts++;
      if (!aborted) begin
        expect_count[COUNT_HEARTBEATS_OUT] += longint'(query_heartbeats);
        expect_count[COUNT_SW_OUT] += longint'(query_software);
      end
      if (write_expect.size() != 0) fail($sformatf("%0d ring words not written", write_expect.size()));
    end else if (tx_commit || tx_abort) begin
      fail("commit or abort for a frame with no batch");
    end
  endtask

  // Send queue side of the frame end
  task automatic settle_queue_frame(bit commit);
    session_t s = frame_session;
    if (commit) begin
      for (int i = 0; i < frame_count; i++) begin
        void'(queue[s].pop_front());
      end
    end else if (frame_spec) begin
      if (queue[s][0].verdict == VERDICT_REJECT) void'(queue[s].pop_front());
      else if (queue[s][0].verdict == VERDICT_WAIT) queue[s][0].no_spec = 1;
    end
    frame_open = 0;
    word_fifo.delete();
    word_plan.delete();
    word_plan_next = 0;
  endtask

  // Answer a query as the send queue would
  task automatic take_query();
    session_t s = tx_query.session;
    int unsigned bytes = 0;
    int unsigned count = 0;
    bytes_t batch;
    logic [31:0] sum = 0;

    if (frame_open) fail("query while a frame is open");
    if (in_frame && !last_offered && query_frame) fail("query inside a data frame");
    if (tx_query.speculative) begin
      if (tx_status[s].speculative && queue[s].size() != 0 &&
          queue[s][0].bytes.size() <= tx_query.limit) begin
        count = 1;
        bytes = queue[s][0].bytes.size();
      end
    end else begin
      for (int i = 0; i < queue[s].size(); i++) begin
        if (queue[s][i].verdict != VERDICT_PASS || queue[s][i].marked) break;
        if (bytes + queue[s][i].bytes.size() > tx_query.limit) break;
        bytes += queue[s][i].bytes.size();
        count++;
      end
    end

    // The limit asked for is the smaller of the MSS and the room for new data
    if (tx_query.limit != SENDQ_BYTES_W'(limit_history[0][s])) begin
      fail($sformatf("query limit %0d, expected %0d", tx_query.limit, limit_history[0][s]));
    end

    query_count++;
    query_limit = int'(tx_query.limit);
    answer_valid = 1;
    answer_entries = SENDQ_ENTRIES_W'(count);
    answer_bytes = SENDQ_BYTES_W'(bytes);
    query_frame = bytes != 0;
    query_session = s;
    query_spec = tx_query.speculative;
    query_bytes.delete();
    query_heartbeats = 0;
    query_software = 0;
    write_expect.delete();
    write_data_expect.delete();
    sum_value = '0;
    sum_due = cycle + 3;
    if (bytes == 0) return;

    frame_open = 1;
    frame_session = s;
    frame_count = count;
    frame_spec = tx_query.speculative;
    frame_id = queue[s][0].id;
    frame_unknown = tx_query.speculative && !(broadcast_valid && broadcast_id == frame_id);
    for (int i = 0; i < count; i++) begin
      for (int b = 0; b < queue[s][i].bytes.size(); b++) batch.push_back(queue[s][i].bytes[b]);
      if (queue[s][i].kind == KIND_HEARTBEAT) query_heartbeats++;
      if (queue[s][i].kind == KIND_SOFTWARE) query_software++;
    end
    query_bytes = batch;
    sum = add_words(batch, 0, batch.size(), 0);
    sum_value = fold(sum);
    sum_due = cycle + 3;
    word_plan.delete();
    for (int w = 0; w < batch.size() / 8; w++) begin
      logic [RING_W-1:0] address;
      word_plan.push_back(word_of(batch, w));
      address = RING_W'((snd_max[s] - session_cfg[s].iss - 1) / 8 + 32'(w));
      write_expect.push_back(address);
      write_data_expect.push_back(word_of(batch, w));
    end
    word_plan_start = cycle + 4;
    word_plan_next = 0;
    words_taken = 0;
  endtask

  // Segment start: the session takes the segment it offered
  task automatic take_start();
    start_t start;
    session_t s = segment_start.session;
    start.session = s;
    start.kind = segment_start.kind;
    start.speculative = segment_start.speculative;
    start.seq = segment_start.seq;
    start.length = 32'(segment_start.length);
    start.flags = segment_start.flags;
    start.ip_id = ip_id[s];
    start.cycle = cycle;
    starts.push_back(start);
    ip_id[s]++;

    // The chosen kind must be the first offered one, three cycles back at the choice
    for (int other = 0; other < SESSIONS; other++) begin
      offer_t offer;
      offer = offers[START_DELAY-1][other];
      if ((offer.rst && start.kind > SEGMENT_RST) || (offer.syn && start.kind > SEGMENT_SYN) ||
          (offer.ack && start.kind > SEGMENT_ACK)) begin
        fail($sformatf("%s chosen over an offer of session %0d", start.kind.name(), other));
      end
    end
    case (start.kind)
      SEGMENT_RST: want_rst[s] = 0;
      SEGMENT_SYN: begin
        want_syn[s] = 0;
        snd_nxt[s] = session_cfg[s].iss + 1;
        snd_max[s] = session_cfg[s].iss + 1;
      end
      SEGMENT_ACK: want_ack[s] = 0;
      SEGMENT_PROBE: want_probe[s] = 0;
      SEGMENT_FIN: begin
        if (seq_lt(snd_nxt[s], data_end(s))) fail("FIN sent ahead of data still to resend");
        want_fin[s] = 0;
        if (!fin_sent[s]) begin
          fin_sent[s] = 1;
          snd_max[s] = snd_max[s] + 1;
        end
      end
      default: ;
    endcase
    if (start.flags[TCP_FIN] && start.kind == SEGMENT_RETRANSMIT) want_fin[s] = 0;
  endtask

  // Segment end: a commit moves the session's sequence numbers
  task automatic take_end(start_t start);
    session_t s = start.session;
    logic [31:0] frame_end;
    if (!segment_end.commit) return;
    frame_end = start.seq + start.length;
    case (start.kind)
      SEGMENT_DATA: begin
        foreach (query_bytes[i]) stream[s].push_back(query_bytes[i]);
        snd_max[s] = snd_max[s] + start.length;
        if (seq_lt(snd_nxt[s], frame_end)) snd_nxt[s] = frame_end;
      end
      SEGMENT_RETRANSMIT: begin
        if (start.flags[TCP_FIN]) frame_end = snd_max[s];
        if (seq_lt(snd_nxt[s], frame_end)) snd_nxt[s] = frame_end;
      end
      SEGMENT_FIN: snd_nxt[s] = snd_max[s];
      default: ;
    endcase
  endtask

  // Stimulus: messages, verdicts, ACKs, moves back of snd_nxt, flushes and segment wants
  task automatic stimulate();
    for (int s = 0; s < SESSIONS; s++) begin
      if (snd_una[s] != snd_max[s] && $urandom_range(99) < ack_percent) begin
        logic [31:0] step;
        logic [31:0] floor;
        step = $urandom_range(snd_max[s] - snd_una[s], 1);
        snd_una[s] = snd_una[s] + step;
        floor = word_floor(session_t'(s), snd_una[s]);
        if (seq_lt(snd_nxt[s], floor)) snd_nxt[s] = floor;
      end
      if (!stimulus_on) continue;
      if (queue[s].size() < QUEUE_LIMIT && $urandom_range(99) < push_percent) begin
        message_t message;
        int unsigned pick = $urandom_range(99);
        message.kind = pick < 40 ? KIND_NEW : pick < 60 ? KIND_REPLACE : pick < 85 ? KIND_CANCEL :
            pick < 93 ? KIND_HEARTBEAT : KIND_SOFTWARE;
        message.bytes = make_message(message.kind);
        message.marked = 0;
        message.no_spec = 0;
        message.id = next_id++;
        if (verdicts_on && is_order(message.kind)) begin
          message.verdict = VERDICT_WAIT;
          verdict_order.push_back(message.id);
        end else begin
          message.verdict = VERDICT_PASS;
        end
        queue[s].push_back(message);
      end
      if (snd_una[s] != snd_max[s] && $urandom_range(999) < rewind_permille) begin
        snd_nxt[s] = word_floor(session_t'(s), snd_una[s]);
        if (fin_sent[s]) want_fin[s] = 1;
      end
      if ($urandom_range(999) < flush_permille) begin
        for (int i = 0; i < queue[s].size(); i++) begin
          if (is_order(queue[s][i].kind) && queue[s][i].verdict != VERDICT_REJECT) begin
            queue[s][i].marked = 1;
          end
        end
      end
      if ($urandom_range(999) < flag_permille) want_ack[s] = 1;
      if ($urandom_range(999) < flag_permille / 4 && peer_window[s] != 0) want_probe[s] = 1;
    end
  endtask

  // Apply a verdict broadcast, remove rejected and flushed messages
  task automatic settle_queues();
    if (broadcast_valid) begin
      session_t session;
      int index;
      void'(verdict_order.pop_front());
      index = find_message(broadcast_id, session);
      if (index >= 0 && queue[session][index].verdict == VERDICT_WAIT) begin
        queue[session][index].verdict = broadcast_pass ? VERDICT_PASS : VERDICT_REJECT;
        queue[session][index].no_spec = 0;
      end
    end
    for (int s = 0; s < SESSIONS; s++) begin
      bit busy = locked(session_t'(s)) || (tx_query.valid && tx_query.session == session_t'(s));
      for (int i = queue[s].size() - 1; i >= 0; i--) begin
        bit in_open_frame = locked(session_t'(s)) && i < int'(frame_count);
        if (in_open_frame) continue;
        if (queue[s][i].verdict == VERDICT_REJECT || (queue[s][i].marked && !busy)) begin
          queue[s].delete(i);
        end
      end
    end
  endtask

  task automatic check_and_update();
    bit frame_done;
    bit frame_aborted;
    start_t start;

    // Counter steps of this cycle
    for (int c = 0; c < COUNTERS; c++) seen_count[c] += longint'(count_step[c]);

    // Speculative for the counters: verdict still unknown after the query cycle's broadcast
    if (answer_valid && frame_open) begin
      spec_counted = frame_spec && frame_unknown;
    end

    // Ring ports
    if (ring_write) begin
      logic [31:0] address = 32'(ring_write_address);
      if (!query_frame || write_expect.size() == 0 || ring_write_session != query_session) begin
        fail("ring write outside a data frame");
      end else begin
        if (ring_write_address != write_expect[0] || ring_write_data != write_data_expect[0]) begin
          fail($sformatf("ring write %0d of %016h, expected %0d of %016h", address,
                         ring_write_data, write_expect[0], write_data_expect[0]));
        end
        void'(write_expect.pop_front());
        void'(write_data_expect.pop_front());
      end
      ring[ring_write_session][ring_write_address] = ring_write_data;
    end
    if (ring_read) begin
      if (ring_write && ring_write_session == ring_read_session &&
          ring_write_address == ring_read_address) begin
        fail("ring word read in the cycle it is written");
      end
      ring_read_q = ring[ring_read_session][ring_read_address];
    end

    // Payload words taken
    if (tx_word_ready && tx_word_valid) begin
      void'(word_fifo.pop_front());
      words_taken++;
    end
    if (tx_word_ready && !tx_word_valid) fail("word ready without a valid word");

    // Segment start before the frame end of the same cycle
    if (segment_start.valid) take_start();

    watch_mac(frame_done, frame_aborted);
    if (frame_done) begin
      start = starts.size() != 0 ? starts[0] : start;
      if (query_frame && words_taken != word_plan.size()) begin
        fail($sformatf("frame ended after %0d of %0d words", words_taken, word_plan.size()));
      end
      end_frame(frame_aborted);
      take_end(start);
      if (frame_open && (tx_commit || tx_abort)) settle_queue_frame(tx_commit);
      query_frame = 0;
    end else if (tx_commit || tx_abort || segment_end.valid) begin
      fail("frame end outside a last beat");
    end

    // Query of this cycle, answered in the next
    answer_valid = 0;
    if (tx_query.valid) take_query();

    settle_queues();

    // Offers and limits for the checks three cycles on
    for (int h = HISTORY - 1; h > 0; h--) begin
      offers[h] = offers[h-1];
      limit_history[h] = limit_history[h-1];
    end
    for (int s = 0; s < SESSIONS; s++) begin
      offers[0][s] = '{rst: want[s].rst, syn: want[s].syn, ack: want[s].ack};
      limit_history[0][s] = min_int(mss[s], new_room(session_t'(s)));
    end
    stimulate();
  endtask

  task automatic step();
    #1;
    drive_inputs();
    #(PERIOD - 3);
    check_and_update();
    @(posedge clk);
    cycle++;
  endtask

  task automatic setup_sessions(int unsigned window_bytes, int unsigned mss_words = 64);
    for (int s = 0; s < SESSIONS; s++) begin
      session_cfg[s].peer_mac = {16'h02AA, 32'($urandom)};
      session_cfg[s].peer_ip = $urandom;
      session_cfg[s].local_port = 16'(40000 + s);
      session_cfg[s].peer_port = 16'($urandom);
      session_cfg[s].iss = $urandom;
      if (s == 0) session_cfg[s].iss = 32'hFFFF_F000 + 32'($urandom_range(4000));
      session_cfg[s].mss = 16'(8 * $urandom_range(mss_words, 8));
      snd_una[s] = session_cfg[s].iss + 1;
      snd_nxt[s] = snd_una[s];
      snd_max[s] = snd_una[s];
      rcv_nxt[s] = $urandom;
      window[s] = 16'($urandom_range(4096, 0));
      peer_window[s] = window_bytes;
      mss[s] = 32'(session_cfg[s].mss);
      ip_id[s] = 16'($urandom);
      want_rst[s] = 0;
      want_syn[s] = 0;
      want_ack[s] = 0;
      want_fin[s] = 0;
      want_probe[s] = 0;
      data_on[s] = 1;
      fin_sent[s] = 0;
      stream[s].delete();
      queue[s].delete();
      head_removed[s] = 0;
    end
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    answer_valid = 0;
    sum_due = -1;
    frame_open = 0;
    word_plan.delete();
    word_fifo.delete();
    word_plan_next = 0;
    verdict_order.delete();
    beats.delete();
    in_frame = 0;
    held_valid = 0;
    last_offered = 0;
    last_frame_end = -1;
    query_frame = 0;
    starts.delete();
    write_expect.delete();
    write_data_expect.delete();
    drive_inputs();
    for (int s = 0; s < SESSIONS; s++) want[s] = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Stop new work and let the unit send what waits
  task automatic drain(string name);
    bit empty;
    stimulus_on = 0;
    verdict_percent = 100;
    ready_percent = 100;
    ack_percent = 100;
    for (int guard = 0; guard < 20000; guard++) begin
      step();
      empty = !in_frame && !frame_open && starts.size() == 0 && verdict_order.size() == 0;
      for (int s = 0; s < SESSIONS; s++) begin
        empty &= queue[s].size() == 0 && !seq_lt(snd_nxt[s], data_end(session_t'(s))) && !want_ack[s] &&
            !want_probe[s] && !want_fin[s] && !want_rst[s] && !want_syn[s];
      end
      if (empty) break;
    end
    repeat (4) step();
    if (!empty) begin
      fail($sformatf("%s: work left after the drain", name));
      for (int s = 0; s < SESSIONS; s++) begin
        $display("tx: session %0d: %0d queued, firm %0d, snd_nxt %08h snd_max %08h", s,
                 queue[s].size(), firm_bytes(session_t'(s)), snd_nxt[s], snd_max[s]);
      end
    end
  endtask

  task automatic check_counters(string name);
    int unsigned checked[] = '{
        COUNT_TX_FRAMES,
        COUNT_TX_BYTES,
        COUNT_RETRANSMITTED,
        COUNT_SPEC_COMMITTED,
        COUNT_SPEC_REJECTED,
        COUNT_SPEC_LATE,
        COUNT_HEARTBEATS_OUT,
        COUNT_SW_OUT,
        COUNT_RST_SENT
    };
    for (int c = 0; c < COUNTERS; c++) begin
      bit mine = 0;
      foreach (checked[i]) mine |= c == int'(checked[i]);
      if (!mine && seen_count[c] != 0) fail($sformatf("%s: steps on counter %0d", name, c));
    end
    foreach (checked[i]) begin
      counter_e counter;
      counter = counter_e'(checked[i]);
      if (seen_count[checked[i]] != expect_count[checked[i]]) begin
        fail($sformatf("%s: counter %s stepped %0d, expected %0d", name, counter.name(),
                       seen_count[checked[i]], expect_count[checked[i]]));
      end
    end
  endtask

  // One phase: run, drain, and check what it had to cover
  int unsigned errors_before;

  task automatic run_phase(string name, int unsigned cycles);
    errors_before = errors;
    $display("tx: phase %s", name);
    last_frame_end = -1;
    stimulus_on = 1;
    repeat (cycles) step();
  endtask

  task automatic end_phase(string name, bit covered);
    drain(name);
    check_counters(name);
    $display("tx: %s: %0d frames, %0d data, %0d resent, %0d gaps of one cycle, speculative %0d committed, %0d rejected, %0d late, %0d flush aborts",
             name, count_frames, count_data, count_retransmits, count_gaps, count_spec_commits,
             count_spec_rejects, count_spec_late, count_flush_aborts);
    if (!covered) fail($sformatf("%s: phase did not reach what it covers", name));
    if (errors == errors_before) begin
      passed++;
      $display("tx: phase %s passed, %0d frames so far", name, count_frames);
    end else begin
      failed++;
      $display("tx: phase %s FAILED with %0d errors", name, errors - errors_before);
    end
  endtask

  // Cycles from a want or a message to the first beat of its frame
  task automatic measure(string name, int unsigned limit);
    int unsigned waited = 0;
    do begin
      step();
      waited++;
    end while (!in_frame && waited < 40);
    if (waited - 1 > limit) fail($sformatf("%s: first beat %0d cycles after the offer", name, waited - 1));
    else $display("tx: %s, first beat %0d cycles after the offer", name, waited - 1);
  endtask

  // Build a software message of the given length
  function automatic bytes_t software_message(int unsigned length);
    bytes_t data;
    data.push_back(8'(length));
    data.push_back(8'(length >> 8));
    data.push_back(SOFTWARE_TYPE);
    for (int i = 3; i < length; i++) data.push_back(8'($urandom));
    return data;
  endfunction

  // Queue a firm message, a NEW at its own length and a software message at any other
  task automatic queue_firm(session_t s, int unsigned length);
    message_t message;
    message.kind = length == LEN_NEW ? KIND_NEW : KIND_SOFTWARE;
    message.bytes = length == LEN_NEW ? make_message(KIND_NEW) : software_message(length);
    message.verdict = VERDICT_PASS;
    message.id = next_id++;
    message.marked = 0;
    message.no_spec = 0;
    queue[s].push_back(message);
  endtask

  // Step until a data frame has ended, or the cycles run out
  task automatic wait_data_frame(int unsigned cycles, output bit sent);
    int unsigned frames;
    frames = count_data;
    sent   = 0;
    for (int i = 0; i < cycles && !sent; i++) begin
      step();
      sent = count_data != frames;
    end
  endtask

  // Step the given cycles with no batch query and no data frame
  task automatic expect_no_data(string label, int unsigned cycles, inout int unsigned checks);
    int unsigned queries;
    int unsigned frames;
    queries = query_count;
    frames  = count_data;
    repeat (cycles) step();
    if (query_count != queries || count_data != frames || in_frame || starts.size() != 0) begin
      fail($sformatf(
           "%s: %0d queries and %0d data frames offered",
           label,
           query_count - queries,
           count_data - frames
           ));
    end else begin
      checks++;
      $display("tx: %s, no data offered in %0d cycles", label, cycles);
    end
  endtask

  // Expect a data frame of the given bytes, asked for with the given limit
  task automatic expect_data(string label, session_t s, int unsigned bytes, int unsigned limit,
                             inout int unsigned checks);
    bit sent;
    logic [31:0] first;
    first = snd_max[s];
    wait_data_frame(40, sent);
    if (!sent || query_session != s || query_spec || query_limit != limit ||
        snd_max[s] - first != bytes) begin
      fail($sformatf(
           "%s: sent %b on session %0d, limit %0d, %0d bytes, expected %0d, %0d, %0d bytes",
           label,
           sent,
           query_session,
           query_limit,
           snd_max[s] - first,
           s,
           limit,
           bytes
           ));
    end else begin
      checks++;
      $display("tx: %s, %0d bytes asked with limit %0d", label, bytes, limit);
    end
  endtask

  int unsigned gaps_before;
  int unsigned spec_commits_before;
  int unsigned spec_rejects_before;
  int unsigned spec_late_before;
  int unsigned data_before;
  int unsigned retransmits_before;
  int unsigned kind_before[8];
  int unsigned head_checks;

  initial begin
    errors = 0;
    reported = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    next_id = 0;
    query_count = 0;
    query_limit = 0;
    ring_read_q = '0;
    foreach (expect_count[c]) expect_count[c] = 0;
    foreach (seen_count[c]) seen_count[c] = 0;
    global_cfg = '0;
    global_cfg.mac = 48'h02_11_22_33_44_55;
    global_cfg.ip = 32'h0A00_0001;
    global_cfg.ttl = 8'd64;
    stimulus_on = 0;
    verdicts_on = 0;
    check_gaps = 0;
    fill_ones = 0;
    count_fin_rides = 0;
    ready_percent = 100;
    push_percent = 0;
    verdict_percent = 0;
    reject_percent = 0;
    ack_percent = 0;
    rewind_permille = 0;
    flush_permille = 0;
    flag_permille = 0;
    setup_sessions(65535);
    reset_all();

    // Directed segments of one session, offered together, leave in priority order
    errors_before = errors;
    $display("tx: phase priority");
    want_probe[0] = 1;
    want_fin[0] = 1;
    want_ack[0] = 1;
    want_rst[0] = 1;
    rst_seq[0] = snd_nxt[0];
    rst_ack[0] = rcv_nxt[0];
    rst_with_ack[0] = 1;
    want_syn[1] = 1;
    session_cfg[1].mss = 16'd40;
    snd_una[1] = session_cfg[1].iss;
    snd_nxt[1] = session_cfg[1].iss;
    snd_max[1] = session_cfg[1].iss;
    for (int i = 0; i < 200 && (starts.size() != 0 || in_frame || want_probe[0] || want_fin[0]); i++) begin
      step();
    end
    repeat (20) step();
    if (count_kind[SEGMENT_RST] != 1 || count_kind[SEGMENT_SYN] != 1 || count_kind[SEGMENT_ACK] != 1 ||
        count_kind[SEGMENT_FIN] != 1 || count_kind[SEGMENT_PROBE] != 1) begin
      fail("priority: not one of each directed segment");
    end
    snd_una[1] = session_cfg[1].iss + 1;
    session_cfg[1].mss = 16'(mss[1]);
    want_rst[2] = 1;
    rst_with_ack[2] = 0;
    rst_seq[2] = $urandom;
    rst_ack[2] = 0;
    repeat (30) step();
    if (count_kind[SEGMENT_RST] != 2) fail("priority: RST without ACK not sent");
    fin_sent[0] = 0;
    snd_max[0] = snd_una[0];
    snd_nxt[0] = snd_una[0];
    end_phase("priority", 1);

    // First beat within two cycles of an offer on an idle link
    errors_before = errors;
    $display("tx: phase latency");
    setup_sessions(65535);
    verdict_percent = 0;
    repeat (4) step();
    want_ack[2] = 1;
    measure("pure ACK", 2);
    repeat (20) step();
    begin
      message_t message;
      message.kind = KIND_NEW;
      message.bytes = make_message(KIND_NEW);
      message.verdict = VERDICT_PASS;
      message.id = next_id++;
      message.marked = 0;
      message.no_spec = 0;
      queue[1].push_back(message);
      measure("firm NEW", 2);
      repeat (20) step();
      global_cfg.speculation_enable = 1;
      verdicts_on = 1;
      message.bytes = make_message(KIND_CANCEL);
      message.kind = KIND_CANCEL;
      message.verdict = VERDICT_WAIT;
      message.id = next_id++;
      verdict_order.push_back(message.id);
      queue[3].push_back(message);
      measure("speculative CANCEL", 2);
      step();
      verdict_percent = 100;
      reject_percent = 0;
      repeat (20) step();
    end
    end_phase("latency", count_spec_commits == 1);

    // Send firm data into a window that takes the first message but not every firm byte
    errors_before = errors;
    $display("tx: phase head fits");
    setup_sessions(40, 64);
    session_cfg[1].mss = 16'd512;
    mss[1] = 512;
    verdicts_on = 0;
    global_cfg.speculation_enable = 0;
    ready_percent = 100;
    ack_percent = 0;
    head_checks = 0;
    repeat (4) step();
    queue_firm(1, LEN_NEW);
    queue_firm(1, LEN_NEW);
    expect_data("window 40, firm 48, head 24", 1, 24, 40, head_checks);
    expect_no_data("window 40 with 24 outstanding", 60, head_checks);
    snd_una[1] = snd_max[1];
    expect_data("second message once acknowledged", 1, 24, 40, head_checks);
    snd_una[1] = snd_max[1];

    // Hide the first message behind a removed entry
    head_removed[1] = 1;
    queue_firm(1, LEN_NEW);
    queue_firm(1, LEN_NEW);
    expect_no_data("window 40, firm 48, removed entry at the head", 60, head_checks);
    head_removed[1] = 0;
    expect_data("head 24 after the removed entry left", 1, 24, 40, head_checks);
    snd_una[1] = snd_max[1];
    expect_data("last message", 1, 24, 40, head_checks);
    snd_una[1] = snd_max[1];

    // Queue a first message longer than the window
    queue_firm(1, 48);
    queue_firm(1, LEN_NEW);
    expect_no_data("window 40, firm 72, head 48", 60, head_checks);
    peer_window[1] = 65535;
    expect_data("window opened", 1, 72, min_int(mss[1], RING_BYTES), head_checks);
    end_phase("head fits", head_checks == 8);

    // Firm batches from every session under random back-pressure
    setup_sessions(65535);
    verdicts_on = 0;
    global_cfg.speculation_enable = 0;
    ready_percent = 70;
    push_percent = 30;
    ack_percent = 20;
    data_before = count_data;
    run_phase("firm", 6000);
    end_phase("firm", count_data - data_before > 100);

    // Saturated link: back-to-back frames and full segments
    setup_sessions(65535, 48);
    ready_percent = 100;
    push_percent = 100;
    ack_percent = 100;
    gaps_before = count_gaps;
    check_gaps = 1;
    run_phase("saturated", 6000);
    check_gaps = 0;
    end_phase("saturated", count_gaps - gaps_before > 100);

    // Speculation with verdicts in any cycle, passes, rejects and late ones
    setup_sessions(65535, 16);
    verdicts_on = 1;
    global_cfg.speculation_enable = 1;
    ready_percent = 60;
    push_percent = 3;
    verdict_percent = 8;
    reject_percent = 30;
    ack_percent = 20;
    spec_commits_before = count_spec_commits;
    spec_rejects_before = count_spec_rejects;
    spec_late_before = count_spec_late;
    run_phase("speculation", 16000);
    end_phase("speculation", count_spec_commits - spec_commits_before > 15 &&
              count_spec_rejects - spec_rejects_before > 5 && count_spec_late - spec_late_before > 5);

    // Resends from the ring after moves back of snd_nxt, with small windows
    setup_sessions(1024);
    verdicts_on = 0;
    global_cfg.speculation_enable = 0;
    ready_percent = 80;
    push_percent = 25;
    ack_percent = 3;
    rewind_permille = 6;
    retransmits_before = count_retransmits;
    run_phase("resend", 12000);
    rewind_permille = 0;
    end_phase("resend", count_retransmits - retransmits_before > 50);

    // A FIN resent on the last resent segment, with all-ones payloads for the carries
    errors_before = errors;
    $display("tx: phase FIN resend");
    setup_sessions(65535, 32);
    verdicts_on = 0;
    global_cfg.speculation_enable = 0;
    ready_percent = 70;
    ack_percent = 0;
    fill_ones = 1;
    for (int round = 0; round < SESSIONS; round++) begin
      for (int m = 0; m < 12; m++) begin
        message_t message;
        message.kind = m % 3 == 0 ? KIND_SOFTWARE : KIND_NEW;
        message.bytes = make_message(message.kind);
        message.verdict = VERDICT_PASS;
        message.id = next_id++;
        message.marked = 0;
        message.no_spec = 0;
        queue[round % SESSIONS].push_back(message);
      end
      for (int i = 0; i < 2000 && queue[round % SESSIONS].size() != 0; i++) step();
      want_fin[round % SESSIONS] = 1;
      for (int i = 0; i < 200 && want_fin[round % SESSIONS]; i++) step();
      while (in_frame || starts.size() != 0) step();
      snd_nxt[round % SESSIONS] = word_floor(session_t'(round % SESSIONS), snd_una[round % SESSIONS]);
      want_fin[round % SESSIONS] = 1;
      for (int i = 0; i < 4000 && want_fin[round % SESSIONS]; i++) step();
      while (in_frame || starts.size() != 0) step();
      snd_una[round % SESSIONS] = snd_max[round % SESSIONS];
    end
    fill_ones = 0;

    // One resent word whose halves sum to 0x1FFFF, so the staged sum needs its second carry
    setup_sessions(65535, 32);
    begin
      message_t message;
      message.kind = KIND_SOFTWARE;
      message.bytes = '{8'h08, 8'h00, SOFTWARE_TYPE, 8'hFF, 8'hFF, 8'hFF, 8'hC6, 8'h01};
      message.verdict = VERDICT_PASS;
      message.id = next_id++;
      message.marked = 0;
      message.no_spec = 0;
      queue[2].push_back(message);
      for (int i = 0; i < 200 && queue[2].size() != 0; i++) step();
      while (in_frame || starts.size() != 0) step();
      retransmits_before = count_retransmits;
      snd_nxt[2] = snd_una[2];
      for (int i = 0; i < 200 && count_retransmits == retransmits_before; i++) step();
      snd_una[2] = snd_max[2];
    end
    end_phase("FIN resend", count_fin_rides == SESSIONS && count_retransmits > retransmits_before);

    // Orders-off flushes under speculation
    setup_sessions(65535);
    verdicts_on = 1;
    global_cfg.speculation_enable = 1;
    ready_percent = 50;
    push_percent = 15;
    verdict_percent = 20;
    reject_percent = 10;
    ack_percent = 20;
    flush_permille = 8;
    run_phase("orders-off", 8000);
    flush_permille = 0;
    end_phase("orders-off", count_flush_aborts > 3);

    // Everything at once
    setup_sessions(2048);
    verdicts_on = 1;
    global_cfg.speculation_enable = 1;
    ready_percent = 60;
    push_percent = 20;
    verdict_percent = 25;
    reject_percent = 15;
    ack_percent = 10;
    rewind_permille = 2;
    flush_permille = 2;
    flag_permille = 5;
    for (int k = 0; k < 8; k++) kind_before[k] = count_kind[k];
    run_phase("mixed", 12000);
    rewind_permille = 0;
    flush_permille = 0;
    flag_permille = 0;
    end_phase("mixed", count_kind[SEGMENT_ACK] > kind_before[SEGMENT_ACK] &&
              count_kind[SEGMENT_RETRANSMIT] > kind_before[SEGMENT_RETRANSMIT]);

    // Reset in mid-traffic, with a want in the first cycle after the release
    errors_before = errors;
    $display("tx: phase reset");
    for (int round = 0; round < 3; round++) begin
      setup_sessions(65535);
      verdicts_on = 0;
      global_cfg.speculation_enable = 0;
      ready_percent = 70;
      push_percent = 30;
      ack_percent = 20;
      stimulus_on = 1;
      repeat ($urandom_range(400, 100)) step();
      reset_all();
      foreach (expect_count[c]) expect_count[c] = 0;
      foreach (seen_count[c]) seen_count[c] = 0;
      setup_sessions(65535);
      want_ack[round] = 1;
      measure($sformatf("pure ACK in the first cycle after reset %0d", round), 3);
      while (in_frame || starts.size() != 0) step();
    end
    stimulus_on = 1;
    repeat (2000) step();
    end_phase("reset", 1);

    $display("tx: %0d frames, %0d data, %0d resent, speculative %0d committed, %0d rejected, %0d late",
             count_frames, count_data, count_retransmits, count_spec_commits, count_spec_rejects,
             count_spec_late);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
