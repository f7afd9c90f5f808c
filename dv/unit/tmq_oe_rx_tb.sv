// Order-entry receive unit testbench

module tmq_oe_rx_tb;
  import tmq_oe_pkg::*;

  // A small receive ring, so the rings wrap within a run
  localparam cfg_t CFG = '{
      instruments: 1024,
      sessions: 4,
      tx_ring_bytes: 4096,
      rx_ring_bytes: 512,
      queue_depth: 32,
      report_depth: 32,
      verdict_depth: 32,
      software_depth: 64
  };
  localparam int unsigned SESSIONS = CFG.sessions;
  localparam int unsigned RING_BYTES = CFG.rx_ring_bytes;
  localparam int unsigned RING_WORDS = RING_BYTES / 8;
  localparam int unsigned RING_W = $clog2(RING_WORDS);
  localparam int unsigned PERIOD = 10;
  localparam int unsigned LATENCY = 2;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam logic [47:0] BLOCK_MAC = 48'h02_00_5e_10_20_30;
  localparam logic [31:0] BLOCK_IP = 32'h0a_00_00_02;
  localparam int unsigned NONE = 32'hffff_ffff;

  typedef logic [7:0] byte_q[$];

  typedef struct packed {
    logic              valid;
    logic [WORD_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              error;
  } beat_t;

  // One frame on its way through the unit, with the verdict the bench expects
  typedef struct {
    byte_q       bytes;
    bit          error;
    bit          ignored;
    bit          dropped;
    drop_e       reason;
    int unsigned session;
    bit          closed;
    longint      end_cycle;
  } frame_t;

  // A session update as the session unit would make it, due in a later cycle
  typedef struct {
    longint      due;
    int unsigned session;
    int unsigned kept;
    bit          fin;
  } update_t;

  logic clk;
  // verilator lint_off SYNCASYNCNET
  // The reset is asynchronous in the design and sampled by its assertions.
  logic rst_n;
  // verilator lint_on SYNCASYNCNET
  logic init_done;

  // Unit ports
  global_cfg_t global_cfg;
  session_cfg_t [MAX_SESSIONS-1:0] session_cfg;
  session_receive_t [MAX_SESSIONS-1:0] session_receive;
  logic mac_valid;
  logic [WORD_W-1:0] mac_data;
  logic [KEEP_W-1:0] mac_keep;
  logic mac_last;
  logic mac_error;
  segment_summary_t summary;
  logic ring_write;
  logic [SESSION_W-1:0] ring_session;
  logic [RING_W-1:0] ring_address;
  logic [WORD_W-1:0] ring_data;
  logic [COUNTERS-1:0][COUNT_STEP_W-1:0] count_step;

  // Session model, as the session unit and the decoder would keep it
  tcp_state_e state[SESSIONS];
  logic [31:0] rcv_nxt[SESSIONS];
  logic [31:0] committed[SESSIONS];
  logic [31:0] consumed[SESSIONS];
  logic [31:0] stream_seq[SESSIONS];
  logic [31:0] send_next[SESSIONS];
  byte_q stream[SESSIONS];
  bit refuse_next[SESSIONS];
  update_t updates[$];

  // Receive ring model, written by the unit's ring port
  logic [7:0] ring_model[SESSIONS][RING_BYTES];

  // Driver and checker queues
  beat_t beats[$];
  frame_t driving[$];
  frame_t pending[$];
  bit in_frame;
  int unsigned trailer_percent;

  // Results
  longint cycle;
  longint counts_seen[COUNTERS];
  longint counts_expected[COUNTERS];
  int unsigned frames_checked;
  int unsigned summaries_checked;
  int unsigned ring_writes;
  int unsigned quiet_violations;
  int unsigned mss_lanes[8];
  int unsigned reported;
  int passed;
  int failed;

  tmq_oe_rx #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_ni           (rst_n),
      .init_done_i      (init_done),
      .global_cfg_i     (global_cfg),
      .session_cfg_i    (session_cfg),
      .session_receive_i(session_receive),
      .mac_rx_valid_i   (mac_valid),
      .mac_rx_data_i    (mac_data),
      .mac_rx_keep_i    (mac_keep),
      .mac_rx_last_i    (mac_last),
      .mac_rx_error_i   (mac_error),
      .summary_o        (summary),
      .ring_write_o     (ring_write),
      .ring_session_o   (ring_session),
      .ring_address_o   (ring_address),
      .ring_data_o      (ring_data),
      .count_step_o     (count_step)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic void report(string message);
    if (reported < REPORT_LIMIT) begin
      $display("rx: cycle %0d: %s", cycle, message);
    end
    reported++;
  endfunction

  function automatic void check(bit ok, string message);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      report(message);
    end
  endfunction

  // Frame building

  function automatic void put_be(ref byte_q data, input int unsigned offset,
                                 input int unsigned count, input logic [31:0] value);
    for (int unsigned i = 0; i < count; i++) data[offset+i] = value[8*(count-1-i)+:8];
  endfunction

  function automatic logic [31:0] get_be(byte_q data, int unsigned offset, int unsigned count);
    logic [31:0] value = '0;
    for (int unsigned i = 0; i < count; i++) value = (value << 8) | 32'(data[offset+i]);
    return value;
  endfunction

  // Ones' complement sum of bytes as big-endian 16-bit words, folded to 16 bits
  function automatic logic [15:0] ones_sum(byte_q data, int unsigned first, int unsigned count,
                                           logic [31:0] start);
    logic [31:0] sum = start;
    for (int unsigned i = 0; i < count; i += 2) begin
      sum += 32'({data[first+i], (i + 1 < count) ? data[first+i+1] : 8'h00});
      sum = (sum & 32'hffff) + (sum >> 16);
    end
    while (sum > 32'hffff) sum = (sum & 32'hffff) + (sum >> 16);
    return 16'(sum);
  endfunction

  function automatic void fill_checksums(ref byte_q frame);
    int unsigned total = get_be(frame, 16, 2);
    logic [31:0] pseudo;
    put_be(frame, 24, 2, 0);
    put_be(frame, 24, 2, 32'(~ones_sum(frame, 14, 20, 0)));
    pseudo = get_be(frame, 26, 2) + get_be(frame, 28, 2) + get_be(frame, 30, 2) +
        get_be(frame, 32, 2) + 32'd6 + 32'(total - 20);
    put_be(frame, 50, 2, 0);
    put_be(frame, 50, 2, 32'(~ones_sum(frame, 34, total - 20, pseudo)));
  endfunction

  // Segment from the peer of session s to the block, padded to 60 bytes
  function automatic byte_q segment(int unsigned s, logic [31:0] seq, logic [31:0] ack,
                                    logic [7:0] flags, logic [15:0] window, byte_q payload,
                                    byte_q options);
    byte_q frame;
    int unsigned header = 20 + options.size();
    int unsigned total = 20 + header + payload.size();
    repeat (14 + total) frame.push_back(8'h00);
    for (int unsigned i = 0; i < 6; i++) frame[i] = BLOCK_MAC[8*(5-i)+:8];
    for (int unsigned i = 0; i < 6; i++) frame[6+i] = session_cfg[s].peer_mac[8*(5-i)+:8];
    put_be(frame, 12, 2, 32'h0800);
    frame[14] = 8'h45;
    put_be(frame, 16, 2, total);
    put_be(frame, 18, 2, $urandom);
    put_be(frame, 20, 2, 32'h4000);
    frame[22] = 8'd64;
    frame[23] = 8'd6;
    put_be(frame, 26, 4, session_cfg[s].peer_ip);
    put_be(frame, 30, 4, BLOCK_IP);
    put_be(frame, 34, 2, 32'(session_cfg[s].peer_port));
    put_be(frame, 36, 2, 32'(session_cfg[s].local_port));
    put_be(frame, 38, 4, seq);
    put_be(frame, 42, 4, ack);
    frame[46] = 8'(header / 4) << 4;
    frame[47] = flags;
    put_be(frame, 48, 2, 32'(window));
    put_be(frame, 52, 2, 0);
    foreach (options[i]) frame[54+i] = options[i];
    foreach (payload[i]) frame[34+header+i] = payload[i];
    fill_checksums(frame);

    // Pad with bytes the unit must ignore, sometimes past the minimum frame
    while (frame.size() < MIN_FRAME_BYTES) frame.push_back(8'($urandom));
    if (chance(trailer_percent)) repeat ($urandom_range(1, 12)) frame.push_back(8'($urandom));
    return frame;
  endfunction

  // Stream bytes of session s from offset, made up as they are first needed
  function automatic byte_q stream_bytes(int unsigned s, logic [31:0] offset, int unsigned count);
    byte_q bytes;
    if (s >= SESSIONS) $fatal(1, "rx: no session %0d", s);
    while (stream[s].size() < int'(offset + count)) stream[s].push_back(8'($urandom));
    for (int unsigned i = 0; i < count; i++) bytes.push_back(stream[s][offset+i]);
    return bytes;
  endfunction

  // Data segment carrying stream bytes of session s from offset, with ACK set
  function automatic byte_q data_segment(int unsigned s, logic [31:0] offset, int unsigned count,
                                         logic [7:0] flags = 8'h10);
    byte_q none;
    return segment(
        s,
        stream_seq[s] + offset,
        32'h1000_0000 + 32'(s),
        flags,
        16'd8192,
        stream_bytes(
            s, offset, count
        ),
        none
    );
  endfunction

  // Expected verdict

  function automatic bit data_state(tcp_state_e value);
    return value inside {TCP_ESTABLISHED, TCP_FIN_WAIT_1, TCP_FIN_WAIT_2};
  endfunction

  function automatic logic [15:0] window_of(int unsigned s);
    logic [31:0] free;
    if (s >= SESSIONS) $fatal(1, "rx: no session %0d", s);
    free = 32'(RING_BYTES) - (committed[s] - consumed[s]);
    return free > 32'hffff ? 16'hffff : free[15:0];
  endfunction

  // Ring bytes free once every byte sent so far is committed
  function automatic int room(int unsigned s);
    if (s >= SESSIONS) $fatal(1, "rx: no session %0d", s);
    return int'(RING_BYTES) - int'(send_next[s] - consumed[s]);
  endfunction

  // Judge a frame by its bytes alone, in the order of the drop reasons
  function automatic void judge(ref frame_t f);
    byte_q b = f.bytes;
    int unsigned total;
    int unsigned offset;
    logic [31:0] pseudo;
    int unsigned open_match;
    int unsigned closed_match;
    f.dropped = 1'b1;
    f.reason  = DROP_LENGTH;
    f.session = NONE;
    f.closed  = 1'b0;
    if (b.size() < 54) return;
    total  = get_be(b, 16, 2);
    offset = 4 * int'(b[46][7:4]);
    if (offset < 20 || total < 20 + offset || b.size() < 14 + total) begin
      f.reason = DROP_LENGTH;
    end else if (get_be(b, 12, 2) != 32'h0800) begin
      f.reason = DROP_NOT_IPV4;
    end else if (b[14] != 8'h45 || (get_be(b, 20, 2) & 32'h3fff) != 0) begin
      f.reason = DROP_IP_HEADER;
    end else if (b[23] != 8'd6) begin
      f.reason = DROP_NOT_TCP;
    end else if ({b[0], b[1], b[2], b[3], b[4], b[5]} != BLOCK_MAC || get_be(
            b, 30, 4
        ) != BLOCK_IP) begin
      f.reason = DROP_ADDRESS;
    end else if (ones_sum(b, 14, 20, 0) != 16'hffff) begin
      f.reason = DROP_IP_CHECKSUM;
    end else begin
      pseudo = get_be(b, 26, 2) + get_be(b, 28, 2) + get_be(b, 30, 2) + get_be(b, 32, 2) + 32'd6 +
          32'(total - 20);
      if (ones_sum(b, 34, total - 20, pseudo) != 16'hffff) begin
        f.reason = DROP_TCP_CHECKSUM;
      end else begin
        f.dropped = 1'b0;
      end
    end
    if (f.dropped) return;

    // Match open sessions first, then closed ones
    open_match   = NONE;
    closed_match = NONE;
    for (int s = SESSIONS - 1; s >= 0; s--) begin
      if (session_cfg[s].peer_ip == get_be(
              b, 26, 4
          ) && session_cfg[s].peer_port == 16'(get_be(
              b, 34, 2
          )) && session_cfg[s].local_port == 16'(get_be(
              b, 36, 2
          ))) begin
        if (state[s] == TCP_CLOSED) closed_match = s;
        else open_match = s;
      end
    end
    if (open_match != NONE) begin
      f.session = open_match;
    end else begin
      f.dropped = 1'b1;
      f.reason  = DROP_NO_SESSION;
      f.session = closed_match;
      f.closed  = closed_match != NONE;
    end
    if (!f.dropped && f.error) begin
      f.dropped = 1'b1;
      f.reason  = DROP_MAC_ERROR;
    end
  endfunction

  // Walk the option list by kinds and lengths up to the data offset. A length below 2 or past
  // the data offset ends the walk, and of several MSS options the last counts.
  function automatic void parse_options(byte_q b, output logic mss_valid, output logic [15:0] mss);
    int unsigned options_end = 34 + 4 * int'(b[46][7:4]);
    int unsigned at = 54;
    mss_valid = 1'b0;
    mss = '0;
    while (at < options_end) begin
      int unsigned length;
      if (b[at] == 8'd0) break;
      if (b[at] == 8'd1) begin
        at++;
        continue;
      end
      if (at + 1 >= options_end) break;
      length = int'(b[at+1]);
      if (length < 2 || at + length > options_end) break;
      if (b[at] == 8'd2 && length == 4) begin
        mss_valid = 1'b1;
        mss       = 16'(get_be(b, at + 2, 2));
        mss_lanes[at%8]++;
      end
      at += length;
    end
  endfunction

  // Compare the summary in the cycle it is due and apply it as the session unit would
  function automatic void check_frame(frame_t f);
    bit summary_due;
    logic [COUNTERS-1:0][COUNT_STEP_W-1:0] step_expected;
    byte_q b = f.bytes;
    int unsigned s;
    int unsigned total;
    int unsigned offset;
    int unsigned length;
    int unsigned span;
    int unsigned kept;
    logic [31:0] seq;
    logic [31:0] behind;
    logic [31:0] ahead;
    logic [15:0] window;
    logic [7:0] flags;
    bit acceptable;
    bit fin_next;
    segment_summary_t expected;

    step_expected = '0;
    frames_checked++;
    if (f.ignored) begin
      check(!summary.valid && count_step == '0, "frame during reset or initialization not ignored");
      return;
    end
    summary_due = !f.dropped || (f.reason == DROP_NO_SESSION && f.closed && !f.error);
    if (f.dropped) step_expected[COUNT_DROPS+32'(f.reason)] = 1;
    if (!summary_due) begin
      check(!summary.valid, $sformatf("summary for a frame dropped with reason %0d", f.reason));
      check(count_step == step_expected, $sformatf("drop reason %0d not counted alone", f.reason));
      counts_expected[COUNT_DROPS+32'(f.reason)]++;
      return;
    end

    // Work out the summary from the session model
    s      = f.session;
    total  = get_be(b, 16, 2);
    offset = 4 * int'(b[46][7:4]);
    length = total - 20 - offset;
    seq    = get_be(b, 38, 4);
    flags  = b[47];
    span   = length + 32'(flags[TCP_FIN]);
    window = window_of(s);
    behind = rcv_nxt[s] - seq;
    ahead  = seq - rcv_nxt[s];
    if (span == 0) acceptable = window == 0 ? ahead == 0 : ahead < 32'(window);
    else acceptable = window != 0 && behind < span;
    kept = 0;
    if (!f.closed && data_state(
            state[s]
        ) && flags[TCP_ACK] && !flags[TCP_SYN] && !flags[TCP_RST] && behind < length &&
            window != 0) begin
      kept = length - behind;
      if (kept > 32'(window)) kept = 32'(window);
    end
    expected            = '0;
    expected.valid      = 1'b1;
    expected.session    = SESSION_W'(s);
    expected.flags      = flags[5:0];
    expected.seq        = seq;
    expected.ack        = get_be(b, 42, 4);
    expected.window     = 16'(get_be(b, 48, 2));
    expected.length     = 16'(length);
    expected.kept       = 16'(kept);
    expected.acceptable = acceptable;
    expected.closed     = f.closed;
    parse_options(b, expected.mss_valid, expected.mss);
    summaries_checked++;
    check(summary == expected, $sformatf("summary %p, expected %p", summary, expected));

    // Count the frame and apply it unless the session is set to refuse it
    if (f.closed) begin
      step_expected[COUNT_DROPS+32'(DROP_NO_SESSION)] = 1;
      counts_expected[COUNT_DROPS+32'(DROP_NO_SESSION)]++;
    end else begin
      // RX_BYTES is stepped by the session unit, which commits the bytes
      step_expected[COUNT_RX_FRAMES] = 1;
      counts_expected[COUNT_RX_FRAMES]++;
    end
    check(count_step == step_expected, "counter steps of a kept frame");
    fin_next = flags[TCP_FIN] && acceptable && data_state(state[s]) && kept == length - behind &&
        behind <= length && !flags[TCP_SYN] && !flags[TCP_RST];
    if (!f.closed && refuse_next[s]) begin
      refuse_next[s] = 1'b0;
    end else if (!f.closed && (kept != 0 || fin_next)) begin
      updates.push_back('{due: cycle + 1, session: s, kept: kept, fin: fin_next});
    end
  endfunction

  // Ring words below the committed count hold the stream
  function automatic void check_ring(int unsigned s);
    bit ok = 1'b1;
    for (logic [31:0] w = consumed[s] >> 3; w < committed[s] >> 3; w++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        if (ring_model[s][(8*w+k)%RING_BYTES] != stream[s][8*w+k]) ok = 1'b0;
      end
    end
    check(ok, $sformatf("session %0d ring differs from the stream below %0d", s, committed[s]));
  endfunction

  // A ring write covers no undecoded byte, and its bytes below the committed count are the stream's
  function automatic void check_write();
    int unsigned s = 32'(ring_session);
    logic [31:0] base_word;
    logic [31:0] word;
    bit ok;
    ring_writes++;
    if (s >= SESSIONS || !data_state(state[s])) begin
      check(1'b0, $sformatf("ring write for session %0d, which takes no data", s));
      return;
    end
    base_word = committed[s] >> 3;
    word = base_word + ((32'(ring_address) - base_word) % RING_WORDS);
    ok = 8 * word + 8 <= consumed[s] + RING_BYTES;
    for (int unsigned k = 0; k < 8; k++) begin
      if (8 * word + k < committed[s] && ring_data[8*k+:8] != stream[s][8*word+k]) ok = 1'b0;
      ring_model[s][8*ring_address+k] = ring_data[8*k+:8];
    end
    if (!ok)
      check(1'b0, $sformatf(
            "session %0d ring write to word %0d with committed %0d", s, word, committed[s]));
  endfunction

  // Apply the session updates that fall due
  function automatic void apply_updates();
    while (updates.size() != 0 && updates[0].due <= cycle) begin
      update_t update = updates.pop_front();
      int unsigned s = update.session;
      committed[s] += update.kept;
      rcv_nxt[s] += update.kept;
      if (update.fin) begin
        rcv_nxt[s] += 1;
        if (state[s] == TCP_ESTABLISHED) state[s] = TCP_CLOSE_WAIT;
      end
      check_ring(s);
    end
  endfunction

  // Clocked bench: observe the unit, then drive the next cycle's inputs
  always @(negedge clk) begin
    beat_t  beat;
    frame_t f;
    if (!rst_n || !init_done) begin
      if (ring_write || summary.valid || count_step != '0) quiet_violations++;
    end
    if (rst_n) begin
      for (int i = 0; i < COUNTERS; i++) counts_seen[i] += longint'(count_step[i]);
      if (ring_write) check_write();
      if (pending.size() != 0 && pending[0].end_cycle + longint'(LATENCY) == cycle) begin
        check_frame(pending.pop_front());
      end else if (summary.valid || count_step != '0) begin
        check(1'b0, "summary or count with no frame due");
      end
      if (pending.size() != 0 && pending[0].end_cycle + longint'(LATENCY) < cycle) begin
        check(1'b0, "frame check missed");
        void'(pending.pop_front());
      end
      apply_updates();
    end

    // Session inputs from the model
    session_receive = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      session_receive[s].state     = state[s];
      session_receive[s].rcv_nxt   = rcv_nxt[s];
      session_receive[s].window    = window_of(s);
      session_receive[s].committed = committed[s];
    end

    // Next beat
    mac_valid = 1'b0;
    mac_data  = '0;
    mac_keep  = '0;
    mac_last  = 1'b0;
    mac_error = 1'b0;
    if (beats.size() != 0) begin
      beat = beats.pop_front();
      mac_valid = beat.valid;
      mac_data = beat.data;
      mac_keep = beat.keep;
      mac_last = beat.last;
      mac_error = beat.error;
      if (beat.valid && !in_frame) begin
        driving[0].ignored = !rst_n || !init_done;
        in_frame = 1'b1;
      end
      if (beat.valid && beat.last) begin
        f = driving.pop_front();
        f.end_cycle = cycle;
        pending.push_back(f);
        in_frame = 1'b0;
      end
    end
  end

  // Queue a frame's beats, with idle cycles between beats at gap_percent
  task automatic send(byte_q bytes, int unsigned gap_percent = 0, bit error = 1'b0);
    frame_t f;
    int unsigned beat_count = (bytes.size() + 7) / 8;
    f.bytes = bytes;
    f.error = error;
    judge(f);
    driving.push_back(f);
    for (int unsigned b = 0; b < beat_count; b++) begin
      beat_t beat = '0;
      while (b != 0 && chance(gap_percent)) beats.push_back('0);
      beat.valid = 1'b1;
      for (int unsigned k = 0; k < 8; k++) begin
        if (8 * b + k < bytes.size()) begin
          beat.data[8*k+:8] = bytes[8*b+k];
          beat.keep[k] = 1'b1;
        end
      end
      beat.last  = b + 1 == beat_count;
      beat.error = beat.last && error;
      beats.push_back(beat);
    end
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) beats.push_back('0);
  endtask

  // Wait until every queued beat has gone and every frame has been checked
  task automatic drain();
    while (beats.size() != 0 || driving.size() != 0 || pending.size() != 0 ||
           updates.size() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // Let the decoder model take every whole committed word, which opens the window
  function automatic void consume_all();
    for (int s = 0; s < SESSIONS; s++) consumed[s] = committed[s] & ~32'h7;
  endfunction

  function automatic void connect(int unsigned s, tcp_state_e value = TCP_ESTABLISHED);
    logic [31:0] irs;
    if (s >= SESSIONS) $fatal(1, "rx: no session %0d", s);
    irs            = $urandom;
    state[s]       = value;
    rcv_nxt[s]     = irs + 1;
    stream_seq[s]  = irs + 1;
    committed[s]   = '0;
    consumed[s]    = '0;
    send_next[s]   = '0;
    refuse_next[s] = 1'b0;
    stream[s].delete();
  endfunction

  task automatic phase_start(string name);
    $display("rx: %s", name);
  endtask

  task automatic phase_end(string name);
    drain();
    for (int s = 0; s < SESSIONS; s++) if (data_state(state[s])) check_ring(s);
    for (int i = 0; i < COUNTERS; i++) begin
      check(counts_seen[i] == counts_expected[i], $sformatf(
            "%s: counter %0d stepped %0d times, expected %0d",
            name,
            i,
            counts_seen[i],
            counts_expected[i]
            ));
    end
    check(quiet_violations == 0, $sformatf(
          "%s: %0d outputs during reset or initialization", name, quiet_violations));
    quiet_violations = 0;
    $display("rx: %s done, %0d frames, %0d summaries, %0d ring writes so far", name,
             frames_checked, summaries_checked, ring_writes);
  endtask

  // Next in-order data segment of session s, up to count bytes
  task automatic send_next_data(int unsigned s, int unsigned count, int unsigned gap_percent = 0);
    send(data_segment(s, send_next[s], count), gap_percent);
    send_next[s] += count;
  endtask

  task automatic reset_unit();
    @(posedge clk);
    rst_n <= 1'b0;
    init_done <= 1'b0;
    @(posedge clk);
    for (int i = 0; i < driving.size(); i++) driving[i].ignored = 1'b1;
    pending.delete();
    updates.delete();
    for (int s = 0; s < SESSIONS; s++) state[s] = TCP_CLOSED;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Phases

  task automatic phase_init();
    byte_q bytes;
    phase_start("reset and initialization");
    for (int s = 0; s < SESSIONS; s++) connect(s);
    for (int n = 0; n < 4; n++) send_next_data(n % SESSIONS, 8 + n, 10);
    drain();
    for (int s = 0; s < SESSIONS; s++) send_next[s] = '0;
    check(counts_seen[COUNT_RX_FRAMES] == 0 && ring_writes == 0,
          "frames during initialization left a trace");

    // A frame whose first beat came before the sweep ended is dropped whole
    send_next_data(0, 20, 0);
    repeat (3) @(posedge clk);
    init_done <= 1'b1;
    drain();
    send_next[0] = '0;
    send_next_data(0, 20, 0);
    send_next_data(1, 3, 0);
    phase_end("reset and initialization");
  endtask

  task automatic phase_minimum(int unsigned frames);
    phase_start("back-to-back minimum frames");
    for (int n = 0; n < frames; n++) begin
      send_next_data($urandom_range(SESSIONS - 1), $urandom_range(6), 0);
    end
    phase_end("back-to-back minimum frames");
    consume_all();
  endtask

  task automatic phase_pauses(int unsigned frames);
    phase_start("frames with pauses");
    for (int n = 0; n < frames; n++) begin
      int unsigned s = $urandom_range(SESSIONS - 1);
      if (room(s) < 220) begin
        drain();
        consume_all();
      end
      send_next_data(s, $urandom_range(200), 30);
      if (chance(30)) idle($urandom_range(5));
    end
    phase_end("frames with pauses");
    consume_all();
  endtask

  // Every drop reason once, each on a segment that would otherwise be kept
  task automatic phase_drops();
    byte_q good;
    byte_q bad;
    phase_start("drop reasons");
    for (int reason = 0; reason < 14; reason++) begin
      good = data_segment(0, send_next[0], 24);
      bad  = good;
      case (reason)
        0: bad[12] = 8'h86;
        1: bad[14] = 8'h46;
        2: bad[20] = 8'h60;
        3: bad[23] = 8'd17;
        4: bad[0] ^= 8'h01;
        5: bad[33] ^= 8'h01;
        6: bad[24] ^= 8'h01;
        7: bad[60] ^= 8'h01;
        8: bad[36] ^= 8'h01;
        9: bad = bad[0:45];
        10: put_be(bad, 16, 2, get_be(bad, 16, 2) + 8);
        11: begin
          bad[23] = 8'd17;
          bad[61] ^= 8'h80;
        end
        13: bad[46] = 8'h40;
        default: ;
      endcase
      if (reason inside {0, 1, 2, 3, 4, 5, 8, 13}) fill_checksums(bad);
      send(bad, 20, reason == 12);
      send(good, 0);
      send_next[0] += 24;
    end
    phase_end("drop reasons");
    consume_all();
  endtask

  // Segments against rcv_nxt and the window's right edge
  task automatic phase_trim();
    logic [31:0] next;
    byte_q none;
    phase_start("trimming and acceptability");
    connect(1);
    for (int n = 0; n < 4; n++) begin
      send_next_data(1, 150);
      drain();
      consume_all();
    end
    next = committed[1];

    // Start before rcv_nxt and end past a window of 20 bytes
    consumed[1] = committed[1] - 32'(RING_BYTES) + 20;
    send(data_segment(1, next - 9, 59));
    drain();
    next = committed[1];
    consume_all();

    // Old bytes only, a start inside the window, a start at its edge, empty segments below and
    // above rcv_nxt, and an overlap
    send(data_segment(1, next - 16, 16));
    send(data_segment(1, next + 3, 10));
    send(data_segment(1, next + 32'(window_of(1)), 8));
    send(segment(1, stream_seq[1] + next - 1, 32'h1000_0001, 8'h10, 16'd100, none, none));
    send(segment(1, stream_seq[1] + next + 7, 32'h1000_0001, 8'h10, 16'd100, none, none));
    send(data_segment(1, next - 2, 13));
    drain();
    next = committed[1];

    // Closed window: a pure ACK at rcv_nxt is acceptable, a one-byte probe is not
    consumed[1] = committed[1] - 32'(RING_BYTES);
    send(segment(1, stream_seq[1] + next, 32'h1000_0001, 8'h10, 16'd100, none, none));
    send(data_segment(1, next, 1));
    drain();
    consume_all();
    send(data_segment(1, next, 5));
    send_next[1] = next + 5;
    phase_end("trimming and acceptability");
  endtask

  // Short segments that start anywhere in a word, some overlapping the last one
  task automatic phase_odd(int unsigned frames);
    phase_start("payload at odd offsets");
    for (int n = 0; n < frames; n++) begin
      int unsigned s = $urandom_range(SESSIONS - 1);
      int unsigned back = $urandom_range(send_next[s] < 5 ? send_next[s] : 5);
      if (!data_state(state[s])) continue;
      if (room(s) < 40) begin
        drain();
        consume_all();
      end
      send(data_segment(s, send_next[s] - back, back + $urandom_range(1, 13)), 10);
      send_next[s] = stream[s].size();
    end
    phase_end("payload at odd offsets");
    consume_all();
    for (int s = 0; s < SESSIONS; s++) send_next[s] = committed[s];
  endtask

  // Good frames, then failing ones at rcv_nxt, then a refused one, then the stream again
  task automatic phase_failures();
    byte_q bad;
    phase_start("failing frames after good ones");
    connect(2);
    send_next_data(2, 11);
    send_next_data(2, 6);
    bad = data_segment(2, send_next[2], 9);
    bad[58] ^= 8'h40;
    send(bad);
    send(data_segment(2, send_next[2], 13), 0, 1'b1);
    drain();
    refuse_next[2] = 1'b1;
    send_next_data(2, 12);
    drain();
    send_next[2] = committed[2];
    send_next_data(2, 3);
    send_next_data(2, 21);
    drain();
    refuse_next[2] = 1'b1;
    send_next_data(2, 4);
    drain();
    send_next[2] = committed[2];
    send_next_data(2, 9);
    send_next_data(2, 8);
    phase_end("failing frames after good ones");
  endtask

  // Closed and unknown sessions, the handshake with options, SYN, RST and FIN
  task automatic phase_sessions();
    byte_q options;
    byte_q none;
    byte_q bytes;
    phase_start("sessions, options and flags");

    // A closed session gets its summary and counts as no session
    state[3] = TCP_CLOSED;
    send(segment(3, 32'h1234_5678, 32'h9abc_def0, 8'h10, 16'd500, none, none));
    send(segment(3, 32'h1234_5678, 32'h9abc_def0, 8'h14, 16'd500, none, none));
    send(segment(3, 32'h1234_5678, 32'h9abc_def0, 8'h10, 16'd500, none, none), 0, 1'b1);
    bytes = segment(0, 32'h1, 32'h2, 8'h10, 16'd500, none, none);
    put_be(bytes, 34, 2, 32'h7777);
    fill_checksums(bytes);
    send(bytes);
    drain();

    // SYN-ACK with the MSS option first, then one with only other options
    connect(3, TCP_SYN_SENT);
    options = '{8'd2, 8'd4, 8'h05, 8'hb4};
    send(segment(3, rcv_nxt[3] - 1, 32'h5555_0001, 8'h12, 16'd4000, none, options));
    options = '{8'd1, 8'd1, 8'd8, 8'd10, 8'h11, 8'h22, 8'h33, 8'h44, 8'h55, 8'h66, 8'h77, 8'h88};
    send(segment(3, rcv_nxt[3] - 1, 32'h5555_0001, 8'h12, 16'd4000, none, options));
    drain();

    // Data behind options, a SYN with data, a segment without ACK, an RST with data
    state[3] = TCP_ESTABLISHED;
    send(segment(3, stream_seq[3], 32'h5555_0001, 8'h18, 16'd4000, stream_bytes(3, 0, 19), options
         ));
    drain();
    send(data_segment(3, committed[3], 7, 8'h12));
    send(data_segment(3, committed[3], 7, 8'h08));
    send(data_segment(3, committed[3], 7, 8'h14));
    send(data_segment(3, committed[3], 7, 8'h10));
    drain();

    // Data with FIN moves the session on, and later data is not kept
    send(data_segment(3, committed[3], 6, 8'h11));
    drain();
    send(segment(
         3, rcv_nxt[3], 32'h5555_0001, 8'h10, 16'd4000, stream_bytes(3, committed[3], 8), none));
    drain();

    // Payload that looks like an MSS option is not one
    send(segment(3, rcv_nxt[3], 32'h5555_0001, 8'h10, 16'd4000, '{8'd2, 8'd4, 8'h05, 8'hb4}, none));

    // A closed session with the same addresses and ports loses to the open one
    state[0] = TCP_CLOSED;
    session_cfg[0] = session_cfg[3];
    send(segment(3, rcv_nxt[3], 32'h5555_0001, 8'h10, 16'd4000, none, none));
    drain();
    session_cfg[0].peer_ip = 32'h0a_00_01_00;
    session_cfg[0].local_port = 16'd40000;
    send_next[3] = committed[3];
    phase_end("sessions, options and flags");
  endtask

  // Option list of count bytes: NOPs, MSS options, other kinds by their lengths, sometimes
  // an end of list, a malformed length or an MSS option of the wrong length
  function automatic byte_q random_options(int unsigned count);
    byte_q options;
    while (options.size() < count) begin
      int unsigned left = count - options.size();
      int unsigned pick = $urandom_range(99);
      if (pick < 30) begin
        options.push_back(8'd1);
      end else if (pick < 55 && left >= 4) begin
        options.push_back(8'd2);
        options.push_back(8'd4);
        options.push_back(8'($urandom));
        options.push_back(8'($urandom));
      end else if (pick < 80 && left >= 2) begin
        int unsigned length = $urandom_range(2, left < 10 ? left : 10);
        options.push_back(chance(20) ? 8'd2 : 8'($urandom_range(3, 254)));
        options.push_back(8'(length));
        repeat (length - 2) options.push_back(8'($urandom));
      end else if (pick < 85) begin
        options.push_back(8'd0);
      end else if (pick < 92) begin
        options.push_back(8'($urandom_range(2, 30)));
        options.push_back(8'($urandom_range(1) == 0 ? $urandom_range(1) : $urandom_range(11, 255)));
      end else begin
        options.push_back(8'($urandom));
      end
    end
    while (options.size() > count) void'(options.pop_back());
    return options;
  endfunction

  // Segments whose MSS option sits anywhere in the list, in order with the stream
  task automatic phase_options(int unsigned frames);
    byte_q options;
    byte_q payload;
    byte_q bytes;
    byte_q none;
    phase_start("option lists");
    connect(2);

    // MSS 200 after two NOPs, after one NOP with NOP and end of list behind it, and first
    options = '{8'd1, 8'd1, 8'd2, 8'd4, 8'h00, 8'hc8, 8'd0, 8'd0};
    send(segment(2, stream_seq[2] - 1, 32'h5555_0001, 8'h12, 16'd4000, none, options));
    options = '{8'd1, 8'd2, 8'd4, 8'h00, 8'hc8, 8'd1, 8'd0, 8'd0};
    send(segment(2, stream_seq[2] - 1, 32'h5555_0001, 8'h12, 16'd4000, none, options));
    options = '{8'd2, 8'd4, 8'h00, 8'hc8};
    send(segment(2, stream_seq[2] - 1, 32'h5555_0001, 8'h12, 16'd4000, none, options));

    // An MSS option after the end of list, and one cut by the data offset
    options = '{8'd1, 8'd0, 8'd2, 8'd4, 8'h00, 8'hc8, 8'd0, 8'd0};
    send(segment(2, stream_seq[2] - 1, 32'h5555_0001, 8'h12, 16'd4000, none, options));
    options = '{8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd2, 8'd4};
    send(segment(2, stream_seq[2] - 1, 32'h5555_0001, 8'h12, 16'd4000, '{8'h00, 8'hc8}, options));
    drain();

    // Random lists of every length, with payload behind some
    for (int n = 0; n < frames; n++) begin
      int unsigned count = $urandom_range(chance(30) ? 0 : 6);
      options = random_options(4 * $urandom_range(1, 10));
      if (room(2) < 20) begin
        drain();
        consume_all();
      end
      payload = stream_bytes(2, send_next[2], count);
      bytes = segment(2, stream_seq[2] + send_next[2], 32'h5555_0001, 8'h10, 16'd4000, payload,
                      options);
      send(bytes, chance(50) ? 0 : 20);
      send_next[2] += count;
    end
    phase_end("option lists");
    begin
      string lanes = "";
      foreach (mss_lanes[k]) lanes = {lanes, $sformatf(" %0d", mss_lanes[k])};
      $display("rx: MSS options read so far by start lane 0 to 7:%s", lanes);
    end
    consume_all();
  endtask

  // Reset while frames are on the port, then the sweep, then traffic again
  task automatic phase_reset();
    phase_start("reset in mid-traffic");
    for (int s = 0; s < 3; s++) connect(s);
    for (int n = 0; n < 6; n++) send_next_data(n % 3, 40, 10);
    repeat (14) @(posedge clk);
    reset_unit();
    drain();
    repeat (20) @(posedge clk);
    init_done <= 1'b1;
    @(posedge clk);
    for (int s = 0; s < SESSIONS; s++) connect(s);
    send_next_data(0, 1);
    send_next_data(1, 30);
    phase_end("reset in mid-traffic");
  endtask

  // Random traffic with faults
  task automatic phase_random(int unsigned frames);
    phase_start("random traffic");
    for (int s = 0; s < SESSIONS; s++) if (!data_state(state[s])) connect(s);
    for (int n = 0; n < frames; n++) begin
      int unsigned s = $urandom_range(SESSIONS - 1);
      int unsigned back;
      int unsigned count = $urandom_range(chance(50) ? 12 : 300);
      byte_q bytes;
      if (room(s) < 320) begin
        drain();
        consume_all();
        send_next[s] = committed[s];
      end
      back  = $urandom_range(send_next[s] < 12 ? send_next[s] : 12);
      bytes = data_segment(s, send_next[s] - back, back + count);
      if (chance(8)) bytes[$urandom_range(bytes.size()-1)] ^= 8'(1 << $urandom_range(7));
      if (chance(3)) bytes = bytes[0:$urandom_range(bytes.size()-1)];
      if (chance(5)) refuse_next[s] = 1'b1;
      send(bytes, chance(50) ? 0 : 25, chance(4));
      if (chance(20)) idle($urandom_range(3));
      send_next[s] = stream[s].size();
      if (chance(10)) begin
        drain();
        send_next[s] = committed[s];
      end
    end
    phase_end("random traffic");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("rx: %0d sessions, receive rings of %0d bytes, seed %0d", SESSIONS, RING_BYTES, seed);
    passed = 0;
    failed = 0;
    cycle = 0;
    reported = 0;
    in_frame = 1'b0;
    trailer_percent = 20;
    frames_checked = 0;
    summaries_checked = 0;
    ring_writes = 0;
    quiet_violations = 0;
    foreach (mss_lanes[k]) mss_lanes[k] = 0;
    for (int i = 0; i < COUNTERS; i++) begin
      counts_seen[i] = 0;
      counts_expected[i] = 0;
    end

    // Block and session settings
    global_cfg = '0;
    global_cfg.mac = BLOCK_MAC;
    global_cfg.ip = BLOCK_IP;
    session_cfg = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      session_cfg[s].peer_mac   = 48'h02_00_00_00_00_10 + 48'(s);
      session_cfg[s].peer_ip    = 32'h0a_00_01_00 + 32'(s);
      session_cfg[s].local_port = 16'd40000 + 16'(s);
      session_cfg[s].peer_port  = 16'd9000;
      state[s] = TCP_CLOSED;
      rcv_nxt[s] = '0;
      committed[s] = '0;
      consumed[s] = '0;
      refuse_next[s] = 1'b0;
    end
    session_receive = '0;
    mac_valid = 1'b0;
    mac_data = '0;
    mac_keep = '0;
    mac_last = 1'b0;
    mac_error = 1'b0;
    init_done = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    phase_init();
    phase_minimum(300);
    phase_pauses(120);
    phase_drops();
    phase_trim();
    phase_odd(300);
    phase_failures();
    phase_sessions();
    phase_options(400);
    phase_reset();
    phase_random(600);

    $display(
        "rx: %0d frames, %0d summaries, %0d ring writes, summaries %0d cycles after the last beat",
        frames_checked, summaries_checked, ring_writes, LATENCY);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("receive unit test failed");
    end
    $finish;
  end

endmodule
