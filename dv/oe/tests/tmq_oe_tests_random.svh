// Random traffic on fixed seeds

  // Four sessions, every instrument, random verdicts and back-pressure on every output
  task automatic random_run(input int unsigned total, input bit with_verdicts, input bit speculation,
                            input int unsigned ready_permille, input bit faults = 1'b0);
    if (!faults) begin
      bring_up(4, int'(SIZES.instruments));
    end else begin
      // Set the timers before CONNECT, since a session may keep the timeout it last took
      setup_block();
      write_ok(ADDR_TICK_DIVIDER, 32'd1);
      write_ok(ADDR_RTO_INITIAL, 32'd400);
      write_ok(ADDR_RTO_MAX, 32'd3200);
      write_ok(ADDR_RETRY_LIMIT, 32'd12);
      write_ok(ADDR_PERSIST, 32'd300);
      write_ok(ADDR_DELAYED_ACK, 32'd10);
      for (int s = 0; s < 4; s++) connect(s);
      set_instruments(0, int'(SIZES.instruments), 4);
      exchange.set_faults(2, 2, 2, 1, 1);
      exchange.set_delay(0, 20);
      note("network faults on both links");
    end
    exchange.execute_percent = 20;
    exchange.partial_percent = 100;
    exchange.reject_percent = 5;
    exchange.unknown_percent = 3;
    if (with_verdicts) begin
      set_control(1'b1, speculation);
      verdicts_auto = 1'b1;
      verdict_pass_permille = 850;
      verdict_delay_min = 1;
      verdict_delay_max = 40;
      verdict_late_permille = 50;
      verdict_mismatch_permille = 10;
    end
    u_ack_sink.set_random(ready_permille);
    u_fill_sink.set_random(ready_permille);
    u_tx.set_random(ready_permille);
    note($sformatf("%0d random requests, verdicts %0b, speculation %0b, ready %0d per mille", total,
                   with_verdicts, speculation, ready_permille));
    random_traffic(total, int'(SIZES.instruments), 4);
    if (faults) begin
      note($sformatf("network: %0d frames dropped, %0d duplicated, %0d reordered, %0d corrupted, %0d with FCS errors",
                     exchange.uplink.dropped + exchange.downlink.dropped,
                     exchange.uplink.duplicated + exchange.downlink.duplicated,
                     exchange.uplink.reordered + exchange.downlink.reordered,
                     exchange.uplink.corrupted + exchange.downlink.corrupted,
                     exchange.uplink.fcs_errors + exchange.downlink.fcs_errors));
    end
    exchange.set_faults(0, 0, 0, 0, 0);
    exchange.set_delay(0, 0);
    exchange.execute_percent = 0;
    exchange.reject_percent = 0;
    exchange.unknown_percent = 0;
  endtask

  task automatic test_random_plain();
    random_run(2000, 1'b0, 1'b0, 1000);
  endtask
  `OE_TEST("oe_random_plain", test_random_plain)

  task automatic test_random_verdicts();
    random_run(2000, 1'b1, 1'b1, 800);
  endtask
  `OE_TEST("oe_random_verdicts", test_random_verdicts)

  task automatic test_random_firm();
    random_run(2000, 1'b1, 1'b0, 800);
  endtask
  `OE_TEST("oe_random_firm", test_random_firm)

  task automatic test_random_faults();
    random_run(1000, 1'b1, 1'b1, 800, 1'b1);
  endtask
  `OE_TEST("oe_random_faults", test_random_faults)

  // Requests that break the one-a-side rule on a few instruments, to meet IN_FLIGHT and LIVE
  task automatic test_random_rule_breaking();
    bring_up(2, 8);
    one_per_side = 1'b0;
    set_control(1'b1, 1'b1);
    verdicts_auto = 1'b1;
    verdict_delay_min = 1;
    verdict_delay_max = 30;
    note("bursts on one side at a time while the exchange answers late");
    exchange.answer_delay = 200;
    for (int burst = 0; burst < 20; burst++) begin
      int instrument;
      int side;
      instrument = $urandom_range(0, 7);
      side = $urandom_range(0, 1);
      wait_slot(2 * instrument + side);
      for (int n = 0; n < 3; n++) begin
        push_request(model.live(2 * instrument + side) ? KIND_REPLACE : KIND_NEW, instrument, side);
      end
      u_source.drain();
    end
    exchange.answer_delay = 0;
    settle();
    one_per_side = 1'b1;
  endtask
  `OE_TEST("oe_random_rule_breaking", test_random_rule_breaking)

  // Small and changing peer windows

  // Block timers in ticks of one cycle, and the exchange's own timers in cycles
  localparam int unsigned SMALL_PERSIST = 300;
  localparam int unsigned SMALL_RTO_INITIAL = 200;
  localparam int unsigned SMALL_RTO_MAX = 800;
  localparam int unsigned SMALL_RETRY_LIMIT = 20;
  localparam int unsigned SMALL_DELAYED_ACK = 10;
  localparam int unsigned SMALL_HEARTBEAT_IDLE = 1000;
  localparam int unsigned SMALL_PEER_RTO = 300;
  localparam int unsigned SMALL_PEER_RTO_MAX = 1200;
  localparam int unsigned SMALL_PEER_PERSIST = 300;
  localparam int unsigned SMALL_PEER_HEARTBEAT = 5000;

  // Traffic, the exchange application and the window schedule
  localparam int SMALL_SESSIONS = 3;
  localparam int SMALL_INSTRUMENTS = 48;
`ifdef VERILATOR
  // The coverage build runs this test about twenty times slower, so it runs a fifth of the span
  localparam longint SMALL_RUN = 300000;
`else
  localparam longint SMALL_RUN = 1500000;
`endif
  localparam int unsigned SMALL_READ_MAX = 50;
  localparam int unsigned SMALL_ANSWER_DELAY_MAX = 200;
  localparam int unsigned SMALL_VERDICT_DELAY_MAX = 40;
  localparam int unsigned SMALL_TIGHT_MAX = 8000;
  localparam int unsigned SMALL_OPEN_WINDOW_MIN = 256;
  localparam int unsigned SMALL_OPEN_MIN = 2000;
  localparam int unsigned SMALL_PURE_DROP_UP = 15;
  localparam int unsigned SMALL_PURE_DROP_DOWN = 25;
  localparam int unsigned SMALL_MSS[SMALL_SESSIONS] = '{1460, 200, 64};
  localparam logic [11:0] SMALL_RETRANSMISSIONS = 12'h34;

  // Background processes: three schedules, software out and in, and the monitor last
  localparam int unsigned SMALL_PROCESSES = 6;

  // Silence bound. While the head of a session's queue is firm, or the exchange lacks data that
  // the block has sent, the block must send data or a probe at least once a persist period or a
  // retransmission timeout at its maximum, whichever is longer. The slack covers the wait for the
  // transmit port behind the other sessions' frames.
  localparam int unsigned SMALL_FRAME_SLACK = 1000;
  localparam int unsigned SMALL_ROUND = SMALL_PERSIST > SMALL_RTO_MAX ? SMALL_PERSIST : SMALL_RTO_MAX;
  localparam int unsigned SMALL_SILENCE = SMALL_ROUND + SMALL_FRAME_SLACK;

  // A late verdict comes 200 cycles after its drawn delay
  localparam int unsigned SMALL_VERDICT_MAX = SMALL_VERDICT_DELAY_MAX + 200;

  // Recovery in an open phase, where the window takes every message and the application reads.
  // A full queue needs SMALL_SEGMENTS windows of at least SMALL_OPEN_WINDOW_MIN bytes. Each
  // segment, and each of SMALL_LOSS_ROUNDS losses in a row, costs at most one block round and one
  // exchange timeout at its maximum. Reading the queue, the answer delay, a late verdict and the
  // transmit port come on top.
  localparam int unsigned SMALL_LOSS_ROUNDS = 8;
  localparam int unsigned SMALL_QUEUE_BYTES = (SIZES.queue_depth - 2) * 24 + 64 + 8;
  localparam int unsigned SMALL_SEGMENTS =
      (SMALL_QUEUE_BYTES + SMALL_OPEN_WINDOW_MIN - 1) / SMALL_OPEN_WINDOW_MIN;
  localparam int unsigned SMALL_RECOVERY =
      (SMALL_SEGMENTS + SMALL_LOSS_ROUNDS) * (SMALL_ROUND + SMALL_PEER_RTO_MAX) +
      SIZES.queue_depth * SMALL_READ_MAX + SMALL_ANSWER_DELAY_MAX + SMALL_VERDICT_MAX +
      SMALL_FRAME_SLACK;

  // Answer bound. A request taken late in an open phase may wait out the rest of it, at most
  // SMALL_TIGHT_MAX cycles of tight phases, and the recovery of the next open phase.
  localparam int unsigned SMALL_ANSWER_BOUND = 2 * SMALL_RECOVERY + SMALL_TIGHT_MAX;

  bit          small_running = 1'b0;
  bit          small_monitoring = 1'b0;
  bit          small_requests_held = 1'b0;
  int unsigned small_stopped = 0;
  int unsigned small_requests = 0;
  int unsigned small_phases = 0;
  int unsigned small_software_out = 0;
  int unsigned small_software_in = 0;
  int unsigned small_request_index = 0;
  longint      small_request_start[SLOTS];
  bit          small_request_flagged[SLOTS];
  longint      small_wait_start[MAX_SESSIONS];
  longint      small_last_activity[MAX_SESSIONS];
  int unsigned small_frames_seen[MAX_SESSIONS];
  int unsigned small_aborts_seen[MAX_SESSIONS];
  bit          small_silence_flagged[MAX_SESSIONS];
  bit          small_session_flagged[MAX_SESSIONS];
  tmq_oe_exchange_pkg::byte_q small_software_expected[MAX_SESSIONS][$];

  function automatic string small_window_text(int session);
    return $sformatf("the exchange offers %0d bytes (buffer %0d, cap %0d, reading %s)",
                     exchange.current_window(session), exchange.rx_buffer_bytes[session],
                     exchange.window_limit[session],
                     exchange.reading_paused[session] ? "paused" : "on");
  endfunction

  // Window of a tight phase: small buffers and caps, and an application that may hold its buffer
  function automatic void small_tight_window(int session);
    int unsigned pick;
    exchange.rx_buffer_bytes[session] = $urandom_range(99, 0) < 50 ? $urandom_range(100, 0) : 4096;
    pick = $urandom_range(99, 0);
    if (pick < 60) exchange.window_limit[session] = $urandom_range(100, 0);
    else if (pick < 70) exchange.window_limit[session] = $urandom_range(400, 100);
    else exchange.window_limit[session] = -1;
    exchange.reading_paused[session] = $urandom_range(99, 0) < 35;
    exchange.read_interval = $urandom_range(SMALL_READ_MAX, 1);
    exchange.answer_delay = $urandom_range(1, 0) != 0 ? $urandom_range(SMALL_ANSWER_DELAY_MAX, 0) : 0;
  endfunction

  // Window of an open phase. A cap below the block's MSS opens the window without any update, so
  // the block learns of it only from a probe or a resend.
  function automatic void small_open_window(int session, bit unlimited);
    exchange.rx_buffer_bytes[session] = 4096;
    exchange.window_limit[session] = unlimited ? -1 : int'($urandom_range(400, SMALL_OPEN_WINDOW_MIN));
    exchange.reading_paused[session] = 1'b0;
  endfunction

  // Nothing of the session is queued, unanswered or unread
  function automatic bit small_session_drained(int session);
    if (model.messages_due(session) != 0 || !exchange_settled(session)) return 1'b0;
    for (int n = session; n < SMALL_INSTRUMENTS; n += SMALL_SESSIONS) begin
      if (model.open_requests[2*n] != 0 || model.open_requests[2*n+1] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Alternate tight phases with an open phase that lasts until the session drains
  task automatic small_windows_schedule(input int session);
    int unsigned tight;
    int unsigned span;
    int unsigned open;
    while (small_running) begin
      tight = $urandom_range(SMALL_TIGHT_MAX, 1000);
      while (tight > 0 && small_running) begin
        span = $urandom_range(3000, 200);
        if (span > tight) span = tight;
        small_tight_window(session);
        small_phases++;
        step(span);
        tight -= span;
      end
      small_open_window(session, $urandom_range(1, 0) != 0);
      open = 0;
      while (small_running && open < SMALL_RECOVERY &&
             (open < SMALL_OPEN_MIN || !small_session_drained(session))) begin
        step(100);
        open += 100;
      end
    end
    small_open_window(session, 1'b1);
    small_stopped++;
  endtask

  // Room for a request in its session's queue and among the waiting verdicts
  function automatic bit small_port_free(int session);
    return model.pending[session].size() + 4 < SIZES.queue_depth &&
        model.verdict_queue.size() + 4 < SIZES.verdict_depth;
  endfunction

  // Requests in bursts, one a side in flight, on the sessions' instruments. A request is offered
  // only where the port takes it at once, because one held at the port can meet an answer that the
  // model applies later, such as the last execution of its order.
  task automatic small_windows_traffic(input longint end_cycle);
    int          instrument;
    int          side;
    int          slot;
    int          kind;
    int unsigned burst;
    while (cycle < end_cycle) begin
      burst = $urandom_range(200, 20);
      while (burst > 0 && cycle < end_cycle) begin
        instrument = $urandom_range(SMALL_INSTRUMENTS - 1, 0);
        side = $urandom_range(1, 0);
        slot = 2 * instrument + side;
        if (small_requests_held || !slot_quiet(slot) || u_source.pending() != 0 ||
            !small_port_free(instrument % SMALL_SESSIONS)) begin
          step();
          continue;
        end
        if (model.live(slot)) kind = $urandom_range(9, 0) < 7 ? KIND_REPLACE : KIND_CANCEL;
        else kind = $urandom_range(9, 0) < 9 ? KIND_NEW : KIND_CANCEL;
        push_request(kind, instrument, side, 1000 + $urandom_range(500, 0), 50 + $urandom_range(99, 0));
        small_requests++;
        burst--;
        step($urandom_range(20, 1));
      end
      step($urandom_range(3000, 0));
    end
  endtask

  // Software messages of 8 to 64 bytes from the block, one at a time
  task automatic small_windows_software_out();
    logic [7:0]  bytes[$];
    logic [31:0] status;
    int          session;
    int          length;
    int unsigned waited;
    while (small_running) begin
      step($urandom_range(4000, 500));
      if (!small_running) break;
      session = $urandom_range(SMALL_SESSIONS - 1, 0);
      length = 8 * $urandom_range(8, 1);
      bytes.delete();
      for (int k = 0; k < length; k++) bytes.push_back(8'($urandom));
      bytes[0] = 8'(length);
      bytes[1] = 8'd0;
      bytes[2] = 8'h40 + 8'($urandom_range(15, 0));
      for (int w = 0; w < length / 4; w++) begin
        write_ok(ADDR_SW_TX_BUFFER + 12'(4 * w), {bytes[4*w+3], bytes[4*w+2], bytes[4*w+1], bytes[4*w]});
      end

      // Keep requests away from the SEND. The specification places the software message in the
      // queue's order without saying which requests near the write it follows.
      small_requests_held = 1'b1;
      waited = 0;
      while ((u_source.pending() != 0 || cycle - u_source.last_cycle < QUEUE_WINDOW) &&
             waited < SMALL_ANSWER_BOUND) begin
        step();
        waited++;
      end
      if (u_source.pending() == 0) begin
        write_ok(ADDR_SW_SEND, {17'd0, 7'(length), 6'd0, 2'(session)});
        small_software_out++;
        step(int'(QUEUE_WINDOW));
      end
      small_requests_held = 1'b0;

      // Wait for its commit
      waited = 0;
      do begin
        step(50);
        waited += 50;
        read_reg(ADDR_STATUS, status);
      end while (status[2] && waited < SMALL_ANSWER_BOUND);
      if (status[2]) begin
        fail($sformatf("session %0d: a software message of %0d bytes not committed %0d cycles after SEND, %s",
                       session, length, waited, small_window_text(session)));
      end
    end
    small_stopped++;
  endtask

  // Software messages from the exchange, read back and compared in each session's order
  task automatic small_windows_software_in();
    tmq_oe_exchange_pkg::byte_q message;
    tmq_oe_exchange_pkg::byte_q wanted;
    logic [31:0] status;
    logic [31:0] word;
    longint      next_send;
    longint      stop_cycle = -1;
    int          session;
    int          length;
    int unsigned left;
    next_send = cycle + longint'($urandom_range(6000, 1000));
    forever begin
      step(100);
      left = 0;
      for (int s = 0; s < SMALL_SESSIONS; s++) left += small_software_expected[s].size();
      if (!small_running) begin
        if (stop_cycle < 0) stop_cycle = cycle;
        if (left == 0) break;
        if (cycle - stop_cycle > longint'(SMALL_ANSWER_BOUND)) begin
          fail($sformatf("%0d software messages from the exchange never reached software", left));
          break;
        end
      end

      // Send one now and then
      if (small_running && cycle >= next_send) begin
        session = $urandom_range(SMALL_SESSIONS - 1, 0);
        length = 8 * $urandom_range(8, 1);
        message = tmq_oe_exchange_pkg::zero_message(length, 8'h50 + 8'($urandom_range(15, 0)));
        for (int k = 3; k < length; k++) message[k] = 8'($urandom);
        if (exchange.established(session)) begin
          exchange.send_software(session, message);
          small_software_expected[session].push_back(message);
          small_software_in++;
        end
        next_send = cycle + longint'($urandom_range(6000, 1000));
      end

      // Read every message at the head of the receive FIFO
      read_reg(ADDR_SW_RX_STATUS, status);
      while (status[0]) begin
        session = int'(status[9:8]);
        length = int'(status[22:16]);
        message.delete();
        for (int w = 0; w < length / 4; w++) begin
          read_reg(ADDR_SW_RX_DATA, word);
          for (int k = 0; k < 4; k++) message.push_back(word[8*k+:8]);
        end
        if (small_software_expected[session].size() == 0) begin
          fail($sformatf("session %0d: software read a message of %0d bytes that the exchange never sent",
                         session, length));
        end else begin
          wanted = small_software_expected[session].pop_front();
          if (message != wanted) begin
            fail($sformatf("session %0d: software read %s, the exchange sent %s", session,
                           message_text(message), message_text(wanted)));
          end
        end
        read_reg(ADDR_SW_RX_STATUS, status);
      end
    end
    small_stopped++;
  endtask

  // Send-side segments of a session since the last look: data, FIN, or an empty segment below
  // what the exchange holds, which the exchange answers with its window
  function automatic void small_note_activity(int session);
    tmq_oe_exchange_pkg::segment_t segment;
    int unsigned fresh;
    int unsigned size;
    size = exchange.sent_log[session].size();
    fresh = exchange.tx_frames[session] - small_frames_seen[session];
    if (fresh > size) fresh = size;
    for (int unsigned k = size - fresh; k < size; k++) begin
      segment = exchange.sent_log[session][k];
      if (segment.length != 0 || (segment.flags & tmq_oe_exchange_pkg::FLAG_FIN) != 0 ||
          ((segment.flags & (tmq_oe_exchange_pkg::FLAG_SYN | tmq_oe_exchange_pkg::FLAG_RST)) == 0 &&
           tmq_oe_exchange_pkg::seq_lt(segment.seq, exchange.rcv_nxt[session]))) begin
        small_last_activity[session] = segment.cycle;
      end
    end
    small_frames_seen[session] = exchange.tx_frames[session];
    if (exchange.aborted_frames[session] != small_aborts_seen[session]) begin
      small_aborts_seen[session] = exchange.aborted_frames[session];
      small_last_activity[session] = exchange.now;
    end
  endfunction

  // A firm message at the head of the session's queue, or data the exchange lacks
  function automatic bit small_send_waits(int session, output string what);
    int id;
    what = "";
    for (int k = 0; k < int'(model.pending[session].size()); k++) begin
      id = model.pending[session][k].request;
      if (id >= 0 && model.requests[id].verdict == VERDICT_REJECT) continue;
      if (id >= 0 && model.requests[id].verdict == VERDICT_WAIT) break;
      what = $sformatf("%s waits at the head of the queue", message_text(model.pending[session][k].bytes));
      return 1'b1;
    end
    if (tmq_oe_exchange_pkg::seq_lt(exchange.rcv_nxt[session], exchange.block_sent_end(session))) begin
      what = $sformatf("%0d bytes sent are not held by the exchange",
                       exchange.block_sent_end(session) - exchange.rcv_nxt[session]);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Requests against the answer bound, sessions against the silence bound and for loss
  function automatic void small_windows_check();
    string  what;
    longint since;
    int     slot;

    // Take the handshake cycle of every new request
    while (small_request_index < model.requests.size()) begin
      slot = model.requests[small_request_index].slot;
      small_request_start[slot] = model.requests[small_request_index].cycle;
      small_request_flagged[slot] = 1'b0;
      small_request_index++;
    end
    for (int n = 0; n < 2 * SMALL_INSTRUMENTS; n++) begin
      if (model.open_requests[n] == 0 || small_request_flagged[n]) continue;
      if (cycle - small_request_start[n] > longint'(SMALL_ANSWER_BOUND)) begin
        small_request_flagged[n] = 1'b1;
        fail($sformatf("slot %0d: request taken in cycle %0d not answered within %0d cycles; session %0d: %s",
                       n, small_request_start[n], SMALL_ANSWER_BOUND, (n / 2) % SMALL_SESSIONS,
                       small_window_text((n / 2) % SMALL_SESSIONS)));
      end
    end

    for (int s = 0; s < SMALL_SESSIONS; s++) begin
      // Never aborted, never reset
      if (!small_session_flagged[s] && (exchange.state[s] != tmq_oe_exchange_pkg::PEER_ESTABLISHED ||
                                        exchange.tx_rst[s] != 0 || !model.connected[s])) begin
        small_session_flagged[s] = 1'b1;
        fail($sformatf("session %0d: connection lost (exchange state %0d, %0d RSTs from the block)", s,
                       exchange.state[s], exchange.tx_rst[s]));
      end

      // Silence while data waits
      small_note_activity(s);
      if (!small_send_waits(s, what)) begin
        small_wait_start[s] = -1;
        small_silence_flagged[s] = 1'b0;
        continue;
      end
      if (small_wait_start[s] < 0) small_wait_start[s] = exchange.now;
      since = small_wait_start[s] > small_last_activity[s] ? small_wait_start[s] : small_last_activity[s];
      if (exchange.now - since <= longint'(SMALL_SILENCE)) begin
        small_silence_flagged[s] = 1'b0;
      end else if (!small_silence_flagged[s]) begin
        small_silence_flagged[s] = 1'b1;
        fail($sformatf("session %0d: no data or probe for more than %0d cycles since cycle %0d while %s; %s",
                       s, SMALL_SILENCE, cycle - (exchange.now - since), what, small_window_text(s)));
      end
    end
  endfunction

  task automatic small_windows_monitor();
    longint next_note;
    for (int n = 0; n < int'(SLOTS); n++) begin
      small_request_start[n] = -1;
      small_request_flagged[n] = 1'b0;
    end
    small_request_index = model.requests.size();
    for (int s = 0; s < MAX_SESSIONS; s++) begin
      small_wait_start[s] = -1;
      small_last_activity[s] = exchange.now;
      small_frames_seen[s] = exchange.tx_frames[s];
      small_aborts_seen[s] = exchange.aborted_frames[s];
      small_silence_flagged[s] = 1'b0;
      small_session_flagged[s] = 1'b0;
    end
    next_note = cycle + 100000;
    while (small_monitoring) begin
      step(16);
      small_windows_check();
      if (cycle >= next_note) begin
        note($sformatf("%0d requests, %0d acks, %0d window phases, %0d probes answered, %0d window updates, %0d pure ACKs lost",
                       small_requests, acks, small_phases,
                       exchange.probes_in[0] + exchange.probes_in[1] + exchange.probes_in[2],
                       exchange.window_updates[0] + exchange.window_updates[1] + exchange.window_updates[2],
                       exchange.uplink.pure_dropped + exchange.downlink.pure_dropped));
        next_note += 100000;
      end
    end
    small_stopped++;
  endtask

  // Three sessions of small, changing peer windows under loss, with every message kind
  task automatic test_small_windows_random();
    logic [31:0] value;
    int          mode;
    int unsigned waited = 0;
    bit          drained;

    watchdog(SMALL_RUN + 3 * longint'(SMALL_ANSWER_BOUND) + 200000);
    setup_block();
    write_ok(ADDR_TICK_DIVIDER, 32'd1);
    write_ok(ADDR_RTO_INITIAL, 32'(SMALL_RTO_INITIAL));
    write_ok(ADDR_RTO_MAX, 32'(SMALL_RTO_MAX));
    write_ok(ADDR_RETRY_LIMIT, 32'(SMALL_RETRY_LIMIT));
    write_ok(ADDR_PERSIST, 32'(SMALL_PERSIST));
    write_ok(ADDR_DELAYED_ACK, 32'(SMALL_DELAYED_ACK));
    write_ok(ADDR_HEARTBEAT_IDLE, 32'(SMALL_HEARTBEAT_IDLE));
    exchange.rto_cycles = SMALL_PEER_RTO;
    exchange.rto_max_cycles = SMALL_PEER_RTO_MAX;
    exchange.persist_cycles = SMALL_PEER_PERSIST;
    for (int s = 0; s < SMALL_SESSIONS; s++) begin
      write_ok(session_address(s, SESSION_MSS), 32'(SMALL_MSS[s]));
      exchange.client_mss[s] = SMALL_MSS[s];
      connect(s);
    end
    set_instruments(0, SMALL_INSTRUMENTS, SMALL_SESSIONS);

    // Choose the verdict mode from the seed: speculation, none, or firm only
    mode = int'(seed % 3);
    if (mode != 1) begin
      set_control(1'b1, mode == 0);
      verdicts_auto = 1'b1;
      verdict_pass_permille = 900;
      verdict_delay_min = 1;
      verdict_delay_max = SMALL_VERDICT_DELAY_MAX;
      verdict_late_permille = 50;
    end
    note($sformatf("verdicts %s; MSS registers %0d, %0d and %0d; answers within %0d cycles, no session silent past %0d",
                   mode == 1 ? "off" : mode == 0 ? "with speculation" : "without speculation",
                   SMALL_MSS[0], SMALL_MSS[1], SMALL_MSS[2], SMALL_ANSWER_BOUND, SMALL_SILENCE));

    // Exchange answers, losses and back-pressure
    exchange.execute_percent = 20;
    exchange.partial_percent = 100;
    exchange.reject_percent = 5;
    exchange.unknown_percent = 3;

    // Leave out the exchange's own cancels. The model applies an answer only once the exchange
    // holds the block's ACK of it, so it cannot tell whether the CANCELED reached the block before
    // or after the side's CANCEL was sent.
    exchange.own_cancel_percent = 0;
    exchange.heartbeat_interval = SMALL_PEER_HEARTBEAT;
    exchange.set_faults(3, 2, 2, 1, 1);
    exchange.set_delay(0, 20);
    exchange.uplink.drop_pure_percent = SMALL_PURE_DROP_UP;
    exchange.downlink.drop_pure_percent = SMALL_PURE_DROP_DOWN;
    u_ack_sink.set_random(800);
    u_fill_sink.set_random(800);
    u_tx.set_random(800);

    // Run the traffic with the windows, software messages and checks beside it
    small_running = 1'b1;
    small_monitoring = 1'b1;
    small_stopped = 0;
    fork
      small_windows_schedule(0);
      small_windows_schedule(1);
      small_windows_schedule(2);
      small_windows_software_out();
      small_windows_software_in();
      small_windows_monitor();
    join_none
    small_windows_traffic(cycle + SMALL_RUN);
    note($sformatf("traffic ends after %0d requests, %0d software messages out and %0d in",
                   small_requests, small_software_out, small_software_in));

    // Open every window and wait for the sessions to drain, losses still on
    small_running = 1'b0;
    while (small_stopped < SMALL_PROCESSES - 1) step(100);
    do begin
      step(100);
      waited += 100;
      drained = u_source.pending() == 0 && u_verdicts.pending() == 0 && model.reports_due() == 0;
      for (int s = 0; s < SMALL_SESSIONS; s++) drained &= small_session_drained(s);
    end while (!drained && waited < SMALL_ANSWER_BOUND);
    if (!drained) begin
      for (int s = 0; s < SMALL_SESSIONS; s++) begin
        if (!small_session_drained(s)) begin
          fail($sformatf("session %0d: not drained %0d cycles after the windows opened: %0d messages queued, %s",
                         s, waited, model.messages_due(s), small_window_text(s)));
        end
      end
    end else begin
      note($sformatf("every session drained %0d cycles after the windows opened", waited));
    end
    small_monitoring = 1'b0;
    while (small_stopped < SMALL_PROCESSES) step();
    note($sformatf("%0d window phases; %0d probes answered; %0d window updates; pure ACKs lost: %0d from the block, %0d from the exchange",
                   small_phases, exchange.probes_in[0] + exchange.probes_in[1] + exchange.probes_in[2],
                   exchange.window_updates[0] + exchange.window_updates[1] + exchange.window_updates[2],
                   exchange.uplink.pure_dropped, exchange.downlink.pure_dropped));

    // Every session still the first connection, with no error
    for (int s = 0; s < SMALL_SESSIONS; s++) begin
      read_reg(session_address(s, SESSION_STATE), value);
      if (int'(value[3:0]) != TCP_ESTABLISHED || value[11:8] != 4'd0) begin
        fail($sformatf("session %0d ends in state %0d with last error %0d", s, value[3:0], value[11:8]));
      end
      if (exchange.connections[s] != 1) fail($sformatf("session %0d connected %0d times", s, exchange.connections[s]));
      read_reg(session_address(s, SMALL_RETRANSMISSIONS), value);
      note($sformatf("session %0d: %0d segments retransmitted, %0d probes seen by the exchange", s, value,
                     exchange.probes_in[s]));
    end

    // Quiet exchange for the closing checks
    exchange.set_faults(0, 0, 0, 0, 0);
    exchange.set_delay(0, 0);
    exchange.uplink.drop_pure_percent = 0;
    exchange.downlink.drop_pure_percent = 0;
    exchange.heartbeat_interval = 0;
    exchange.execute_percent = 0;
    exchange.reject_percent = 0;
    exchange.unknown_percent = 0;
    exchange.own_cancel_percent = 0;
    exchange.answer_delay = 0;
    exchange.read_interval = 1;
  endtask
  `OE_TEST("oe_small_windows_random", test_small_windows_random)
