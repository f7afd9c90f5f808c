// Exchange model self-test

module tmq_oe_exchange_selftest;
  import tmq_oe_exchange_pkg::*;

  // Session indices are ints of which only the low bit is read
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned PERIOD = 10;
  localparam int SESSIONS = 2;
  localparam int unsigned CLIENT_WINDOW = 4096;
  localparam int unsigned CLIENT_MSS = 256;
  localparam longint PHASE_LIMIT = 400000;

  typedef enum int {
    C_CLOSED,
    C_SYN_SENT,
    C_ESTABLISHED,
    C_FIN_WAIT_1,
    C_FIN_WAIT_2,
    C_CLOSING,
    C_TIME_WAIT,
    C_CLOSE_WAIT,
    C_LAST_ACK
  } client_state_e;

  // Behavioural TCP client with the block's frame format, go-back-N and whole messages
  class tmq_oe_client;
    tmq_oe_exchange exchange;
    longint         now = 0;
    int unsigned    abort_percent = 0;
    longint         rto_initial = 3000;
    longint         rto_max = 24000;
    longint         persist = 1500;
    longint         time_wait = 300;
    bit             auto_close = 1'b1;

    client_state_e  state[SESSIONS];
    bit [31:0]      iss[SESSIONS];
    bit [31:0]      snd_una[SESSIONS];
    bit [31:0]      snd_nxt[SESSIONS];
    bit [31:0]      snd_max[SESSIONS];
    bit [31:0]      rcv_nxt[SESSIONS];
    bit [31:0]      wnd[SESSIONS];
    bit [31:0]      wl1[SESSIONS];
    bit [31:0]      wl2[SESSIONS];
    int unsigned    mss[SESSIONS];
    bit [31:0]      ring_base[SESSIONS];
    byte_q          ring[SESSIONS];
    byte_q          queue[SESSIONS][$];
    byte_q          sent[SESSIONS][$];
    byte_q          received[SESSIONS];
    bit             close_wanted[SESSIONS];
    bit             fin_sent[SESSIONS];
    bit [31:0]      fin_seq[SESSIONS];
    bit             syn_due[SESSIONS];
    bit             ack_owed[SESSIONS];
    bit             rst_owed[SESSIONS];
    bit [31:0]      rst_seq[SESSIONS];
    bit             lost[SESSIONS];
    bit [15:0]      id[SESSIONS];
    longint         rto_due[SESSIONS];
    longint         rto[SESSIONS];
    longint         persist_due[SESSIONS];
    longint         time_wait_due[SESSIONS];
    int unsigned    dupacks[SESSIONS];
    int unsigned    fast_retransmits[SESSIONS];
    int unsigned    timeouts[SESSIONS];
    int unsigned    probes[SESSIONS];
    int unsigned    aborts[SESSIONS];

    protected int   next_session = 0;
    protected byte_q rx_bytes;

    function new(tmq_oe_exchange exchange_model);
      exchange = exchange_model;
      for (int s = 0; s < SESSIONS; s++) state[s] = C_CLOSED;
    endfunction

    function bit [31:0] floor_word(int s, bit [31:0] seq);
      return iss[s] + 1 + ((seq - iss[s] - 1) & ~32'd7);
    endfunction

    function void connect(int s, bit [31:0] initial_sequence);
      state[s] = C_SYN_SENT;
      iss[s] = initial_sequence;
      snd_una[s] = initial_sequence;
      snd_nxt[s] = initial_sequence;
      snd_max[s] = initial_sequence;
      ring_base[s] = initial_sequence + 1;
      ring[s].delete();
      received[s].delete();
      sent[s].delete();
      close_wanted[s] = 1'b0;
      fin_sent[s] = 1'b0;
      lost[s] = 1'b0;
      syn_due[s] = 1'b1;
      id[s] = 0;
      rto[s] = rto_initial;
      rto_due[s] = 0;
      dupacks[s] = 0;
    endfunction

    function void abort(int s);
      rst_owed[s] = 1'b1;
      rst_seq[s] = snd_max[s];
      enter_closed(s, 1'b1);
    endfunction

    protected function void enter_closed(int s, bit was_lost);
      state[s] = C_CLOSED;
      lost[s] = was_lost;
      queue[s].delete();
      rto_due[s] = 0;
      time_wait_due[s] = 0;
    endfunction

    function void send(int s, byte_q message);
      queue[s].push_back(message);
    endfunction

    // Frame of session s with the block's header values
    function byte_q frame(int s, bit [31:0] seq, bit [31:0] ack, bit [7:0] flags, byte_q payload,
                          int unsigned mss_option = 0);
      byte_q built;
      if (payload.size() != 0) flags |= FLAG_PSH;
      built = build_frame(exchange.exchange_mac[s], exchange.client_mac[s], exchange.client_ip[s],
                          exchange.exchange_ip[s], exchange.client_port[s], exchange.exchange_port[s], id[s],
                          exchange.ttl, seq, ack, flags, 16'(CLIENT_WINDOW), mss_option, payload);
      id[s]++;
      return built;
    endfunction

    // Next frame to send, if any, round robin over the sessions
    function bit next_frame(output byte_q built, output bit aborted);
      for (int i = 0; i < SESSIONS; i++) begin
        int s = (next_session + i) % SESSIONS;
        if (session_frame(s, built, aborted)) begin
          next_session = (s + 1) % SESSIONS;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    protected function bit session_frame(int s, output byte_q built, output bit aborted);
      byte_q none;
      byte_q payload;
      aborted = 1'b0;
      if (rst_owed[s]) begin
        rst_owed[s] = 1'b0;
        built = frame(s, rst_seq[s], rcv_nxt[s], FLAG_RST | FLAG_ACK, none);
        return 1'b1;
      end
      if (state[s] == C_SYN_SENT) begin
        if (!syn_due[s]) return 1'b0;
        syn_due[s] = 1'b0;
        snd_nxt[s] = iss[s] + 1;
        snd_max[s] = iss[s] + 1;
        rto_due[s] = now + rto[s];
        built = frame(s, iss[s], 0, FLAG_SYN, none, CLIENT_MSS);
        return 1'b1;
      end
      if (state[s] == C_CLOSED) return 1'b0;
      if (ack_owed[s]) begin
        ack_owed[s] = 1'b0;
        built = frame(s, snd_nxt[s], rcv_nxt[s], FLAG_ACK, none);
        return 1'b1;
      end

      // Resend from the ring after a timeout or three duplicate ACKs
      if (seq_lt(snd_nxt[s], snd_max[s])) begin
        bit [31:0] data_max = fin_sent[s] ? fin_seq[s] : snd_max[s];
        if (seq_lt(snd_nxt[s], data_max)) begin
          int unsigned length = data_max - snd_nxt[s];
          int unsigned first = snd_nxt[s] - ring_base[s];
          if (length > mss[s]) length = mss[s];
          for (int unsigned i = 0; i < length; i++) payload.push_back(ring[s][first+i]);
          built = frame(s, snd_nxt[s], rcv_nxt[s], FLAG_ACK, payload);
          snd_nxt[s] += length;
          return 1'b1;
        end
        built = frame(s, fin_seq[s], rcv_nxt[s], FLAG_FIN | FLAG_ACK, none);
        snd_nxt[s] = fin_seq[s] + 1;
        return 1'b1;
      end

      // New data: whole messages within the MSS, the window and the ring
      if (state[s] inside {C_ESTABLISHED, C_CLOSE_WAIT} && !fin_sent[s] && queue[s].size() != 0) begin
        int unsigned count = 0;
        for (int i = 0; i < queue[s].size(); i++) begin
          int unsigned length = queue[s][i].size();
          if (payload.size() + length > mss[s] || ring[s].size() + payload.size() + length > 4096 ||
              seq_lt(snd_una[s] + wnd[s], snd_max[s] + payload.size() + length)) begin
            break;
          end
          for (int j = 0; j < int'(length); j++) payload.push_back(queue[s][i][j]);
          count++;
        end
        if (count != 0) begin
          built = frame(s, snd_max[s], rcv_nxt[s], FLAG_ACK, payload);
          if (abort_percent != 0 && $urandom_range(99) < abort_percent) begin
            aborts[s]++;
            aborted = 1'b1;
            return 1'b1;
          end
          repeat (count) sent[s].push_back(queue[s].pop_front());
          foreach (payload[i]) ring[s].push_back(payload[i]);
          snd_max[s] += payload.size();
          snd_nxt[s] = snd_max[s];
          if (rto_due[s] == 0) rto_due[s] = now + rto[s];
          return 1'b1;
        end
      end

      // FIN after every queued message
      if (close_wanted[s] && state[s] inside {C_ESTABLISHED, C_CLOSE_WAIT} && queue[s].size() == 0 &&
          !fin_sent[s]) begin
        fin_sent[s] = 1'b1;
        fin_seq[s] = snd_max[s];
        snd_max[s] += 1;
        snd_nxt[s] = snd_max[s];
        state[s] = state[s] == C_ESTABLISHED ? C_FIN_WAIT_1 : C_LAST_ACK;
        if (rto_due[s] == 0) rto_due[s] = now + rto[s];
        built = frame(s, fin_seq[s], rcv_nxt[s], FLAG_FIN | FLAG_ACK, none);
        return 1'b1;
      end

      // Zero-length probe below snd_una while the window is closed
      if (wnd[s] == 0 && queue[s].size() != 0 && state[s] == C_ESTABLISHED) begin
        if (persist_due[s] == 0) persist_due[s] = now + persist;
        if (now >= persist_due[s]) begin
          persist_due[s] = now + persist;
          probes[s]++;
          built = frame(s, snd_una[s] - 1, rcv_nxt[s], FLAG_ACK, none);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Timers of every session
    function void tick();
      now++;
      for (int s = 0; s < SESSIONS; s++) begin
        if (state[s] == C_TIME_WAIT && now >= time_wait_due[s]) enter_closed(s, 1'b0);
        if (rto_due[s] != 0 && now >= rto_due[s]) begin
          timeouts[s]++;
          rto[s] = rto[s] * 2 > rto_max ? rto_max : rto[s] * 2;
          rto_due[s] = now + rto[s];
          if (state[s] == C_SYN_SENT) syn_due[s] = 1'b1;
          else snd_nxt[s] = floor_word(s, snd_una[s]);
        end
      end
    endfunction

    // Receive one beat from the exchange
    function void take_beat(logic [63:0] data, logic [7:0] keep, bit last, bit error);
      for (int k = 0; k < 8; k++) if (keep[k]) rx_bytes.push_back(8'(data[8*k+:8]));
      if (!last) return;
      if (!error) receive(rx_bytes);
      rx_bytes.delete();
    endfunction

    protected function void receive(byte_q bytes);
      frame_t seg = parse_frame(bytes);
      int s = -1;
      if (!seg.complete || !seg.ip_checksum_ok || !seg.tcp_checksum_ok) return;
      for (int i = 0; i < SESSIONS; i++) begin
        if (seg.dst_port == exchange.client_port[i] && seg.src_port == exchange.exchange_port[i]) s = i;
      end
      if (s < 0) return;
      segment_arrives(s, seg);
    endfunction

    protected function void segment_arrives(int s, frame_t seg);
      bit [7:0] flags = seg.flags;
      int unsigned length = seg.payload.size();
      int unsigned space = segment_space(seg);
      bit fin_acked;

      if (state[s] == C_CLOSED) begin
        if ((flags & FLAG_RST) == 0) begin
          rst_owed[s] = 1'b1;
          rst_seq[s] = (flags & FLAG_ACK) != 0 ? seg.ack : 0;
        end
        return;
      end
      if (state[s] == C_SYN_SENT) begin
        if ((flags & FLAG_ACK) != 0 && seg.ack != iss[s] + 1) begin
          if ((flags & FLAG_RST) == 0) begin
            rst_owed[s] = 1'b1;
            rst_seq[s] = seg.ack;
          end
          return;
        end
        if ((flags & FLAG_RST) != 0) begin
          if ((flags & FLAG_ACK) != 0) enter_closed(s, 1'b1);
          return;
        end
        if ((flags & (FLAG_SYN | FLAG_ACK)) != (FLAG_SYN | FLAG_ACK)) return;
        rcv_nxt[s] = seg.seq + 1;
        snd_una[s] = iss[s] + 1;
        snd_nxt[s] = iss[s] + 1;
        snd_max[s] = iss[s] + 1;
        wnd[s] = 32'(seg.window);
        wl1[s] = seg.seq;
        wl2[s] = seg.ack;
        mss[s] = seg.mss != 0 ? seg.mss : DEFAULT_MSS;
        if (mss[s] > CLIENT_MSS) mss[s] = CLIENT_MSS;
        mss[s] &= ~32'd7;
        rto[s] = rto_initial;
        rto_due[s] = 0;
        state[s] = C_ESTABLISHED;
        ack_owed[s] = 1'b1;
        return;
      end

      // Sequence test against the client's fixed window
      if (!(length == 0 && space == 0 ? seq_le(rcv_nxt[s], seg.seq) && seq_lt(seg.seq, rcv_nxt[s] + CLIENT_WINDOW)
            : (seq_le(rcv_nxt[s], seg.seq) && seq_lt(seg.seq, rcv_nxt[s] + CLIENT_WINDOW)) ||
              (seq_le(rcv_nxt[s], seg.seq + space - 1) && seq_lt(seg.seq + space - 1, rcv_nxt[s] + CLIENT_WINDOW))))
      begin
        if ((flags & FLAG_RST) == 0) ack_owed[s] = 1'b1;
        return;
      end
      if ((flags & FLAG_RST) != 0) begin
        if (seg.seq == rcv_nxt[s]) enter_closed(s, state[s] != C_TIME_WAIT);
        else ack_owed[s] = 1'b1;
        return;
      end
      if ((flags & FLAG_SYN) != 0) begin
        ack_owed[s] = 1'b1;
        return;
      end
      if ((flags & FLAG_ACK) == 0) return;
      if (seq_lt(snd_max[s], seg.ack)) begin
        ack_owed[s] = 1'b1;
        return;
      end

      // Duplicate ACKs and new ACKs
      if (seg.ack == snd_una[s] && length == 0 && (flags & FLAG_FIN) == 0 && 32'(seg.window) == wnd[s] &&
          snd_una[s] != snd_max[s]) begin
        dupacks[s]++;
        if (dupacks[s] == 3) begin
          fast_retransmits[s]++;
          snd_nxt[s] = floor_word(s, snd_una[s]);
        end
      end
      if (seq_lt(snd_una[s], seg.ack)) begin
        snd_una[s] = seg.ack;
        dupacks[s] = 0;
        rto[s] = rto_initial;
        rto_due[s] = snd_una[s] == snd_max[s] ? 0 : now + rto[s];
        if (seq_lt(snd_nxt[s], snd_una[s])) snd_nxt[s] = snd_una[s];
        while (seq_lt(ring_base[s], floor_word(s, fin_sent[s] && seq_lt(fin_seq[s], snd_una[s]) ? fin_seq[s] : snd_una[s])) &&
               ring[s].size() != 0) begin
          void'(ring[s].pop_front());
          ring_base[s]++;
        end
      end
      if (seq_lt(wl1[s], seg.seq) || (wl1[s] == seg.seq && seq_le(wl2[s], seg.ack))) begin
        wnd[s] = 32'(seg.window);
        wl1[s] = seg.seq;
        wl2[s] = seg.ack;
        if (wnd[s] != 0) persist_due[s] = 0;
      end
      fin_acked = fin_sent[s] && seq_lt(fin_seq[s], snd_una[s]);
      case (state[s])
        C_FIN_WAIT_1: if (fin_acked) state[s] = C_FIN_WAIT_2;
        C_CLOSING: if (fin_acked) begin
          state[s] = C_TIME_WAIT;
          time_wait_due[s] = now + time_wait;
        end
        C_LAST_ACK: if (fin_acked) begin
          enter_closed(s, 1'b0);
          return;
        end
        C_TIME_WAIT: begin
          if ((flags & FLAG_FIN) != 0) ack_owed[s] = 1'b1;
          return;
        end
        default: ;
      endcase

      // Payload in order only
      if (length != 0 && state[s] inside {C_ESTABLISHED, C_FIN_WAIT_1, C_FIN_WAIT_2}) begin
        if (seq_lt(rcv_nxt[s], seg.seq)) begin
          ack_owed[s] = 1'b1;
          return;
        end
        for (int unsigned i = rcv_nxt[s] - seg.seq; i < length; i++) received[s].push_back(seg.payload[i]);
        rcv_nxt[s] = seg.seq + length;
        ack_owed[s] = 1'b1;
      end
      if ((flags & FLAG_FIN) != 0 && seg.seq + length == rcv_nxt[s] &&
          state[s] inside {C_ESTABLISHED, C_FIN_WAIT_1, C_FIN_WAIT_2}) begin
        rcv_nxt[s] += 1;
        ack_owed[s] = 1'b1;
        case (state[s])
          C_ESTABLISHED: begin
            state[s] = C_CLOSE_WAIT;
            if (auto_close) close_wanted[s] = 1'b1;
          end
          C_FIN_WAIT_1: begin
            if (fin_acked) begin
              state[s] = C_TIME_WAIT;
              time_wait_due[s] = now + time_wait;
            end else begin
              state[s] = C_CLOSING;
            end
          end
          default: begin
            state[s] = C_TIME_WAIT;
            time_wait_due[s] = now + time_wait;
          end
        endcase
      end
    endfunction
  endclass

  logic clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  tmq_oe_exchange exchange;
  tmq_oe_client client;
  longint cycle = 0;
  int passed = 0;
  int committed_base[SESSIONS];
  int answered_base[SESSIONS];
  int failed = 0;

  // Transmit port: frames waiting and the one on the port
  byte_q tx_frames[$];
  bit tx_aborts[$];
  byte_q tx_current;
  bit tx_abort;
  int unsigned tx_index;
  bit tx_active = 1'b0;
  int unsigned tx_idle_percent = 0;

  // Drive one transmit beat, take one receive beat, then let both sides move on
  task automatic step();
    logic [63:0] data;
    logic [7:0] keep;
    bit last;
    bit error;
    byte_q built;
    bit aborted;

    @(posedge clk);
    cycle++;
    if (!tx_active) begin
      if (tx_frames.size() == 0 && client.next_frame(built, aborted)) begin
        tx_frames.push_back(built);
        tx_aborts.push_back(aborted);
      end
      if (tx_frames.size() != 0) begin
        tx_current = tx_frames.pop_front();
        tx_abort = tx_aborts.pop_front();
        tx_index = 0;
        tx_active = 1'b1;
      end
    end
    if (tx_active && !(tx_idle_percent != 0 && $urandom_range(99) < tx_idle_percent)) begin
      data = '0;
      keep = '0;
      for (int k = 0; k < 8; k++) begin
        if (tx_index + k < tx_current.size()) begin
          data[8*k+:8] = tx_current[tx_index+k];
          keep[k] = 1'b1;
        end
      end
      tx_index += 8;
      last = tx_index >= tx_current.size();
      exchange.put_tx_beat(data, keep, last, last && tx_abort);
      if (last) tx_active = 1'b0;
    end
    if (exchange.get_rx_beat(data, keep, last, error)) client.take_beat(data, keep, last, error);
    client.tick();
    exchange.tick();
  endtask

  // Send a frame that the client did not choose, for the violation phase
  task automatic inject(byte_q built);
    tx_frames.push_back(built);
    tx_aborts.push_back(1'b0);
  endtask

  task automatic run_until_quiet(int s, longint limit);
    longint start = cycle;
    while (cycle - start < limit) begin
      step();
      if (client.queue[s].size() == 0 && client.snd_una[s] == client.snd_max[s] && exchange.quiet(s) &&
          exchange.network_idle() && !client.ack_owed[s] && tx_frames.size() == 0 && !tx_active) begin
        break;
      end
    end
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
      $display("selftest: pass: %s", message);
    end else begin
      failed++;
      $display("selftest: FAIL: %s", message);
    end
  endtask

  // Streams on both ends of session s agree
  function automatic bit streams_agree(int s, output string problem);
    byte_q expected;
    int committed = exchange.committed[s].size() - committed_base[s];
    problem = "";
    if (client.sent[s].size() != committed) begin
      problem = $sformatf("%0d messages sent, %0d committed", client.sent[s].size(), committed);
      return 1'b0;
    end
    for (int i = 0; i < committed; i++) begin
      if (client.sent[s][i] != exchange.committed[s][committed_base[s]+i]) begin
        problem = $sformatf("committed message %0d differs: %s", i,
                            describe_message(exchange.committed[s][committed_base[s]+i]));
        return 1'b0;
      end
    end
    for (int i = answered_base[s]; i < exchange.answered[s].size(); i++) begin
      for (int j = 0; j < exchange.answered[s][i].size(); j++) expected.push_back(exchange.answered[s][i][j]);
    end
    if (expected != client.received[s]) begin
      problem = $sformatf("%0d answer bytes queued, %0d received", expected.size(), client.received[s].size());
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Orders: news on both sides, then cancels of every other one and a few unknown tokens
  function automatic void queue_orders(int s, int unsigned news, int unsigned base);
    for (int unsigned n = 0; n < news; n++) begin
      bit side = n[0];
      bit [10:0] slot = 11'(2 * (base + n / 2) + side);
      bit [31:0] token = {slot, 21'(n / 2)};
      client.send(s, new_message(token, 32'(1000 + n), side, 32'(500 + n), 32'($urandom_range(100, 1))));
      if (n % 2 == 1) client.send(s, token_message(TYPE_CANCEL, {slot, 21'(n / 2)}));
      if (n % 7 == 3) client.send(s, token_message(TYPE_CANCEL, {slot, 21'h1FFFFF}));
    end
  endfunction

  task automatic connect_all(bit [31:0] iss_base);
    for (int s = 0; s < SESSIONS; s++) begin
      client.connect(s, iss_base + 32'(s) * 32'h1000_0000);
      committed_base[s] = exchange.committed[s].size();
      answered_base[s] = exchange.answered[s].size();
    end
    for (int guard = 0; guard < 50000; guard++) begin
      bit all = 1'b1;
      for (int s = 0; s < SESSIONS; s++) all &= client.state[s] == C_ESTABLISHED && exchange.established(s);
      if (all) break;
      step();
    end
  endtask

  task automatic close_all();
    for (int s = 0; s < SESSIONS; s++) client.close_wanted[s] = 1'b1;
    for (int guard = 0; guard < 200000; guard++) begin
      bit all = 1'b1;
      for (int s = 0; s < SESSIONS; s++) all &= client.state[s] == C_CLOSED && exchange.state[s] == PEER_LISTEN;
      if (all) break;
      step();
    end
  endtask

  // Orders both ways on every session, connect to close
  task automatic phase_traffic(string name, bit [31:0] iss_base, int unsigned news);
    int unsigned errors_before = exchange.errors;
    string problem;
    bit agree;
    $display("selftest: phase %s", name);
    connect_all(iss_base);
    for (int s = 0; s < SESSIONS; s++) begin
      check(client.state[s] == C_ESTABLISHED && exchange.established(s), $sformatf("%s: session %0d connects", name, s));
    end
    for (int s = 0; s < SESSIONS; s++) queue_orders(s, news, 100 * (s + 1));
    for (int s = 0; s < SESSIONS; s++) run_until_quiet(s, PHASE_LIMIT);
    wait_cycles(200);
    for (int s = 0; s < SESSIONS; s++) run_until_quiet(s, PHASE_LIMIT);
    for (int s = 0; s < SESSIONS; s++) begin
      agree = streams_agree(s, problem);
      check(agree, $sformatf("%s: session %0d streams agree %s", name, s, problem));
      $display("selftest: %s session %0d: %0d sent, %0d answers, %0d aborted frames, %0d timeouts, %0d fast retransmits",
               name, s, client.sent[s].size(), exchange.answered[s].size(), exchange.aborted_frames[s],
               client.timeouts[s], client.fast_retransmits[s]);
    end
    close_all();
    for (int s = 0; s < SESSIONS; s++) begin
      check(client.state[s] == C_CLOSED && !client.lost[s] && exchange.state[s] == PEER_LISTEN,
            $sformatf("%s: session %0d closes (client %s%s, exchange %s)", name, s, client.state[s].name(),
                      client.lost[s] ? " lost" : "", exchange.state[s].name()));
      check(exchange.open_orders(s) == 0, $sformatf("%s: session %0d has no open order after the close", name, s));
    end
    check(exchange.errors == errors_before, $sformatf("%s: no violation (%0d)", name, exchange.errors - errors_before));
  endtask

  initial begin
    exchange = new(SESSIONS);
    client = new(exchange);
    exchange.ttl = 8'd32;
    for (int s = 0; s < SESSIONS; s++) begin
      exchange.set_session(s, 48'h02_00_00_00_00_10 + 48'(s), 32'h0A00_0001, 16'(40000 + s),
                           48'h02_00_00_00_00_E0, 32'h0A00_00FE, 16'(9000 + s), 32'h5000_0000 + 32'(s),
                           1460, 2048);
      exchange.client_mss[s] = CLIENT_MSS;
    end

    // Clean link, answers at once
    exchange.execute_percent = 30;
    exchange.reject_percent = 10;
    phase_traffic("clean", 32'h1000_0000, 120);

    // Faults both ways, answer delays, aborted frames and a busy port
    exchange.set_faults(5, 5, 5, 3, 3);
    exchange.set_delay(2, 40);
    exchange.answer_delay = 20;
    exchange.ack_delay = 50;
    exchange.odd_segment_percent = 30;
    exchange.overlap_percent = 10;
    exchange.own_cancel_percent = 5;
    exchange.unknown_percent = 5;
    exchange.gap_max = 3;
    exchange.pause_percent = 10;
    exchange.rto_cycles = 1500;
    client.abort_percent = 10;
    tx_idle_percent = 10;
    phase_traffic("faults", 32'hFFFF_F000, 200);
    exchange.set_faults(0, 0, 0, 0, 0);
    exchange.set_delay(0, 0);
    exchange.ack_delay = 0;
    exchange.answer_delay = 0;
    exchange.odd_segment_percent = 0;
    exchange.overlap_percent = 0;
    client.abort_percent = 0;
    tx_idle_percent = 0;
    exchange.gap_max = 0;
    exchange.pause_percent = 0;

    phase_window();
    phase_directed();
    phase_resets();
    phase_simultaneous_close();
    phase_violations();

    $display("selftest: %0d frames from the client, %0d to it, %0d violations counted in all", exchange.uplink.frames_in,
             exchange.frames_to_block, exchange.errors);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Closed window: the client probes, the exchange answers with its window and updates on opening
  task automatic phase_window();
    string problem;
    bit agree;
    int unsigned errors_before = exchange.errors;
    $display("selftest: phase window");
    connect_all(32'h2000_0000);
    exchange.window_closed[0] = 1'b1;
    wait_cycles(5);
    exchange.send_heartbeat(0);
    wait_cycles(200);
    queue_orders(0, 20, 300);
    wait_cycles(6000);
    check(exchange.probes_in[0] != 0 && client.probes[0] != 0,
          $sformatf("window: %0d probes answered while closed", exchange.probes_in[0]));
    check(client.wnd[0] == 0, "window: the client sees a window of 0");
    exchange.window_closed[0] = 1'b0;
    wait_cycles(20);
    check(exchange.window_updates[0] != 0 && client.wnd[0] != 0, "window: an update reopens the window");
    run_until_quiet(0, PHASE_LIMIT);
    agree = streams_agree(0, problem);
    check(agree, $sformatf("window: streams agree %s", problem));

    // A full receive buffer closes the window by itself
    exchange.reading_paused[0] = 1'b1;
    queue_orders(0, 200, 400);
    wait_cycles(8000);
    check(client.wnd[0] < 64, $sformatf("window: a full buffer closes the window to %0d", client.wnd[0]));
    exchange.reading_paused[0] = 1'b0;
    run_until_quiet(0, PHASE_LIMIT);
    agree = streams_agree(0, problem);
    check(agree, $sformatf("window: streams agree after the buffer drains %s", problem));
    close_all();
    check(exchange.errors == errors_before, "window: no violation");
  endtask

  // Directed segments from the exchange, each answered by the client as standard TCP does
  task automatic phase_directed();
    string problem;
    bit agree;
    int unsigned frames;
    int unsigned errors_before = exchange.errors;
    int unsigned received;
    int unsigned resends;
    $display("selftest: phase directed");
    connect_all(32'h6000_0000);
    queue_orders(0, 6, 700);
    run_until_quiet(0, PHASE_LIMIT);

    // Each unacceptable segment draws exactly one ACK
    frames = exchange.uplink.frames_in;
    exchange.probe_below[0] = 1'b1;
    wait_cycles(40);
    check(exchange.uplink.frames_in == frames + 1, "directed: probe below rcv_nxt answered");
    frames = exchange.uplink.frames_in;
    received = client.received[0].size();
    exchange.beyond_window[0] = 1'b1;
    wait_cycles(40);
    check(exchange.uplink.frames_in == frames + 1 && client.received[0].size() == received,
          "directed: segment beyond the window answered and not kept");
    frames = exchange.uplink.frames_in;
    exchange.ack_beyond[0] = 1'b1;
    wait_cycles(40);
    check(exchange.uplink.frames_in == frames + 1, "directed: ACK beyond snd_max answered");
    frames = exchange.uplink.frames_in;
    exchange.syn_on_established[0] = 1;
    wait_cycles(40);
    check(exchange.uplink.frames_in == frames + 1 && client.state[0] == C_ESTABLISHED,
          "directed: SYN on the connection answered");

    // Duplicate ACKs while a segment is on a slow link; the first may update the window instead
    exchange.uplink.delay_min = 300;
    exchange.uplink.delay_max = 300;
    queue_orders(0, 2, 710);
    wait_cycles(60);
    resends = client.fast_retransmits[0];
    exchange.duplicate_acks[0] = 4;
    wait_cycles(80);
    check(client.fast_retransmits[0] == resends + 1, "directed: three duplicate ACKs resend once");
    exchange.uplink.delay_min = 0;
    exchange.uplink.delay_max = 0;
    run_until_quiet(0, PHASE_LIMIT);

    // A withheld ACK makes the client resend on its timer, while the answers wait
    exchange.withhold_acks[0] = 1;
    exchange.answer_delay = 5000;
    queue_orders(0, 2, 720);
    run_until_quiet(0, PHASE_LIMIT);
    exchange.answer_delay = 0;
    check(exchange.acks_withheld[0] == 1 && client.timeouts[0] != 0, "directed: a lost ACK is recovered by a resend");

    // Heartbeats, a software message and answers in odd, overlapping, reordered and repeated segments
    exchange.heartbeat_interval = 500;
    wait_cycles(1200);
    check(exchange.heartbeats_out[0] >= 2, "directed: heartbeats on an idle connection");
    exchange.heartbeat_interval = 0;
    exchange.send_software(0, zero_message(32, 8'h40));
    exchange.execute_percent = 80;
    exchange.odd_segment_percent = 80;
    exchange.overlap_next[0] = 1'b1;
    exchange.out_of_order_next[0] = 1'b1;
    queue_orders(0, 20, 730);
    wait_cycles(30);
    exchange.resend_last[0] = 1'b1;
    run_until_quiet(0, PHASE_LIMIT);
    exchange.odd_segment_percent = 0;
    exchange.execute_percent = 0;
    agree = streams_agree(0, problem);
    check(agree, $sformatf("directed: streams agree %s", problem));
    close_all();
    check(exchange.errors == errors_before, "directed: no violation");
  endtask

  // RST both ways and a refused SYN
  task automatic phase_resets();
    int unsigned errors_before = exchange.errors;
    $display("selftest: phase resets");
    connect_all(32'h3000_0000);
    queue_orders(0, 10, 500);
    run_until_quiet(0, PHASE_LIMIT);
    check(exchange.open_orders(0) != 0, "resets: orders open before the reset");

    // RST from the exchange inside the window but not at rcv_nxt: challenge ACK only
    exchange.rst_now[0] = RST_IN_WINDOW;
    wait_cycles(100);
    check(client.state[0] == C_ESTABLISHED, "resets: an RST inside the window leaves the client connected");
    exchange.rst_now[0] = RST_AT_RCV_NXT;
    wait_cycles(100);
    check(client.state[0] == C_CLOSED && client.lost[0] && exchange.state[0] == PEER_LISTEN,
          "resets: an RST at rcv_nxt ends both sides");
    check(exchange.open_orders(0) == 0, "resets: open orders cancelled at the reset");

    // RST from the client
    client.abort(1);
    wait_cycles(100);
    check(exchange.state[1] == PEER_LISTEN && exchange.resets_in[1] != 0, "resets: the client's RST ends the exchange's side");

    // Refused SYN: the client is reset
    exchange.refuse_syn[0] = 1'b1;
    client.connect(0, 32'h3100_0000);
    wait_cycles(200);
    check(client.state[0] == C_CLOSED && client.lost[0] && exchange.syns_refused[0] == 1, "resets: a refused SYN resets the client");
    exchange.refuse_syn[0] = 1'b0;

    // Ignored SYN: the client retries
    exchange.ignore_syns[0] = 1;
    client.connect(0, 32'h3200_0000);
    wait_cycles(8000);
    check(client.state[0] == C_ESTABLISHED && client.timeouts[0] != 0, "resets: an ignored SYN is retried");
    client.abort(0);
    wait_cycles(100);
    check(exchange.errors == errors_before, "resets: no violation");
  endtask

  // Both sides send FIN in the same cycle
  task automatic phase_simultaneous_close();
    int unsigned errors_before = exchange.errors;
    $display("selftest: phase simultaneous close");
    exchange.set_delay(20, 20);
    connect_all(32'h4000_0000);
    exchange.close_on_fin = 1'b0;
    client.close_wanted[0] = 1'b1;
    exchange.fin_now[0] = 1'b1;
    wait_cycles(200);
    check(exchange.state[0] == PEER_TIME_WAIT && client.state[0] == C_TIME_WAIT, "simultaneous close: both sides in TIME_WAIT");
    wait_cycles(1000);
    check(exchange.state[0] == PEER_LISTEN && client.state[0] == C_CLOSED, "simultaneous close: both sides closed");
    exchange.close_on_fin = 1'b1;
    client.abort(1);
    wait_cycles(200);
    exchange.set_delay(0, 0);
    check(exchange.errors == errors_before, "simultaneous close: no violation");
  endtask

  // Each broken rule counted exactly once
  task automatic phase_violations();
    byte_q none;
    byte_q payload;
    byte_q built;
    int unsigned errors_before;
    $display("selftest: phase violations");
    connect_all(32'h5000_0000);
    queue_orders(0, 4, 600);
    run_until_quiet(0, PHASE_LIMIT);
    exchange.expect_violations = 1'b1;

    errors_before = exchange.errors;
    built = client.frame(0, client.snd_nxt[0], client.rcv_nxt[0], FLAG_ACK, none);
    built[24] ^= 8'h01;
    inject(built);
    wait_cycles(40);
    check(exchange.errors == errors_before + 1, "violations: bad IP checksum");

    errors_before = exchange.errors;
    built = client.frame(0, client.snd_nxt[0], client.rcv_nxt[0], FLAG_ACK, none);
    built[22] = 8'd1;
    refresh_checksums(built);
    inject(built);
    wait_cycles(40);
    check(exchange.errors == errors_before + 1, "violations: wrong TTL");

    errors_before = exchange.errors;
    built = client.frame(0, client.snd_nxt[0], client.rcv_nxt[0] + 32'd100, FLAG_ACK, none);
    inject(built);
    wait_cycles(40);
    check(exchange.errors == errors_before + 1, "violations: ACK beyond what the exchange sent");

    errors_before = exchange.errors;
    payload = client.sent[0][0];
    payload[10] ^= 8'hFF;
    built = client.frame(0, client.iss[0] + 1, client.rcv_nxt[0], FLAG_ACK, payload);
    inject(built);
    wait_cycles(40);
    check(exchange.errors == errors_before + 1, "violations: resent bytes that differ");

    errors_before = exchange.errors;
    payload = token_message(TYPE_CANCEL, 32'h1);
    built = client.frame(0, client.snd_max[0] + 32'd24, client.rcv_nxt[0], FLAG_ACK, payload);
    inject(built);
    wait_cycles(40);
    check(exchange.errors == errors_before + 1, "violations: new data after a gap, as if an aborted frame had counted");

    errors_before = exchange.errors;
    payload = zero_message(16, TYPE_NEW);
    client.send(0, payload);
    run_until_quiet(0, 2000);
    check(exchange.errors == errors_before + 1, "violations: NEW of 16 bytes");

    errors_before = exchange.errors;
    built = client.frame(0, client.snd_nxt[0], client.rcv_nxt[0], FLAG_ACK, none);
    built = built[0:55];
    inject(built);
    wait_cycles(40);
    check(exchange.errors == errors_before + 1, "violations: frame below 60 bytes");

    errors_before = exchange.errors;
    client.abort(0);
    wait_cycles(20);
    built = client.frame(0, client.snd_max[0], client.rcv_nxt[0], FLAG_ACK, none);
    inject(built);
    wait_cycles(40);
    check(exchange.errors == errors_before + 1, "violations: segment after the RST");

    exchange.expect_violations = 1'b0;
    client.abort(1);
    wait_cycles(200);
  endtask

  // Stop a run that hangs
  initial begin
    #(longint'(PERIOD) * 20_000_000);
    $display("selftest: watchdog expired at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end
endmodule
