// Stream tests: resends, closed windows, SYN-ACK options and receive counters

  localparam int STREAM_COUNTER_RX_BYTES = 3;

  // Stream offset of a sequence number of the block's data on a session
  function automatic longint stream_offset(int session, logic [31:0] sequence_number);
    return longint'(32'(sequence_number - exchange.irs[session] - 32'd1));
  endfunction

  task automatic stream_read_session(input int session, input logic [11:0] offset,
                                     output logic [31:0] value);
    read_reg(session_address(session, offset), value);
  endtask

  // Go-back with the FIN outstanding

  // Every data segment and the FIN lost after CLOSE; the timeout must resend the data from the
  // ring with the FIN at its own place after the last byte
  task automatic test_fin_after_go_back();
    tmq_oe_exchange_pkg::segment_t segment;
    logic [31:0] una;
    logic [31:0] fin_seq;
    logic [31:0] covered;
    logic [31:0] value;
    int          first;
    int          bad_fins = 0;
    int          early_fins = 0;
    int          state;
    int          last_error;
    int unsigned waited = 0;
    int unsigned errors_before;

    tcp_bring_up(1, 24);
    write_ok(ADDR_RTO_INITIAL, 32'd1000);
    write_ok(ADDR_RTO_MAX, 32'd4000);
    write_ok(ADDR_TIME_WAIT, 32'd5000);
    exchange.close_on_fin = 1'b0;
    tcp_orders(0, 4);
    note($sformatf("traded: the exchange holds %0d bytes", stream_offset(0, exchange.rcv_nxt[0])));

    // Lose every data segment, then close behind the lost orders
    exchange.uplink.drop_next_payload = 1000;
    for (int n = 4; n < 22; n++) push_request(KIND_NEW, n, n % 2);
    u_source.drain(2000);
    while (model.messages_due(0) != 0 && waited < 2000) begin
      step();
      waited++;
    end
    if (model.messages_due(0) != 0) fail("the 18 NEWs were not committed before CLOSE");
    write_expect(session_address(0, SESSION_COMMAND), COMMAND_CLOSE, RESP_OKAY, "CLOSE");
    waited = 0;
    while (exchange.tx_fin[0] == 0 && waited < 2000) begin
      step();
      waited++;
    end
    if (exchange.tx_fin[0] == 0) begin
      fail("no FIN after CLOSE with every message committed");
      return;
    end
    fin_seq = '0;
    for (int k = 0; k < exchange.sent_log[0].size(); k++) begin
      if ((exchange.sent_log[0][k].flags & tmq_oe_exchange_pkg::FLAG_FIN) != 0) begin
        fin_seq = exchange.sent_log[0][k].seq + exchange.sent_log[0][k].length;
      end
    end

    // Stop the losses and acknowledge only what the exchange holds
    exchange.uplink.drop_next_payload = 0;
    una = exchange.rcv_nxt[0];
    first = exchange.sent_log[0].size();
    exchange.duplicate_acks[0] = 1;
    note($sformatf("FIN lost at stream offset %0d, the exchange holds up to offset %0d, %0d bytes lost",
                   stream_offset(0, fin_seq), stream_offset(0, una), fin_seq - una));

    // Wait for the timeout's resend to deliver the FIN, or for the attempt to run out
    errors_before = tmq_oe_log::errors;
    waited = 0;
    while (exchange.rcv_nxt[0] != fin_seq + 32'd1 && waited < 12000) begin
      step(10);
      waited += 10;
    end
    stream_read_session(0, SESSION_SND_UNA, value);
    note($sformatf("%0d cycles after the losses stopped: SND_UNA at offset %0d, the exchange holds up to offset %0d",
                   waited, stream_offset(0, value), stream_offset(0, exchange.rcv_nxt[0])));

    // Every segment since: resent bytes from snd_una onwards, and a FIN only at its own place
    covered = una;
    for (int k = first; k < exchange.sent_log[0].size(); k++) begin
      segment = exchange.sent_log[0][k];
      if (segment.length != 0 && tmq_oe_exchange_pkg::seq_le(segment.seq, covered)) begin
        covered = tmq_oe_exchange_pkg::seq_max(covered, segment.seq + segment.length);
      end
      if ((segment.flags & tmq_oe_exchange_pkg::FLAG_FIN) == 0) continue;
      if (segment.seq + segment.length != fin_seq) begin
        bad_fins++;
        if (bad_fins <= 4) begin
          fail($sformatf("FIN at stream offset %0d with %0d payload bytes in cycle %0d, but the FIN belongs at offset %0d after the last data byte",
                         stream_offset(0, segment.seq + segment.length), segment.length, segment.cycle,
                         stream_offset(0, fin_seq)));
        end
      end else if (tmq_oe_exchange_pkg::seq_lt(covered, fin_seq)) begin
        early_fins++;
        if (early_fins <= 2) begin
          fail($sformatf("FIN at offset %0d sent in cycle %0d while the bytes from offset %0d were not yet resent",
                         stream_offset(0, fin_seq), segment.cycle, stream_offset(0, covered)));
        end
      end
    end
    if (bad_fins != 0) fail($sformatf("%0d FINs below the FIN's sequence number", bad_fins));
    if (tmq_oe_exchange_pkg::seq_lt(covered, fin_seq)) begin
      fail($sformatf("the bytes from stream offset %0d to %0d were never resent from the ring (resent up to %0d)",
                     stream_offset(0, una), stream_offset(0, fin_seq) - 1, stream_offset(0, covered)));
    end else begin
      note($sformatf("bytes from offset %0d to %0d resent, FIN at offset %0d",
                     stream_offset(0, una), stream_offset(0, fin_seq) - 1, stream_offset(0, fin_seq)));
    end
    if (exchange.rcv_nxt[0] != fin_seq + 32'd1) begin
      fail($sformatf("the exchange holds up to offset %0d, not the data and the FIN up to offset %0d",
                     stream_offset(0, exchange.rcv_nxt[0]), stream_offset(0, fin_seq) + 1));
    end

    // End a session that is still sending FINs, so that the model hears of the loss
    if (tmq_oe_log::errors != errors_before) begin
      tcp_state(0, state, last_error);
      note($sformatf("session in state %0d with last error %0d after the failed resend", state, last_error));
      if (state != TCP_CLOSED) begin
        write_expect(session_address(0, SESSION_COMMAND), COMMAND_ABORT, RESP_OKAY, "ABORT");
      end
      tcp_session_end(0, "failed resend");
      exchange.close_on_fin = 1'b1;
      return;
    end

    // The exchange answers the orders and closes its side: TIME_WAIT, then CLOSED
    settle();
    exchange.fin_now[0] = 1'b1;
    tcp_wait_state(0, TCP_TIME_WAIT, 4000, "close after the resend");
    tcp_wait_state(0, TCP_CLOSED, 12000, "TIME_WAIT after the resend");
    tcp_state(0, state, last_error);
    if (last_error != 0) fail($sformatf("the close ended with last error %0d, expected none", last_error));
    else note("close completed through TIME_WAIT");
    exchange.close_on_fin = 1'b1;
  endtask
  `OE_TEST("oe_fin_after_go_back", test_fin_after_go_back)

  // Closed and sub-word windows

  // Lost orders, then a peer window that holds no whole word: the session probes, stays
  // ESTABLISHED while the probes are answered, and resends the lost data once the window opens
  task automatic stream_window_probes(input int window);
    localparam int unsigned TICK_CYCLES = 100;
    localparam int unsigned PERSIST_TICKS = 10;
    localparam int unsigned SPAN = 80000;
    localparam int unsigned STEP = 1000;
    tmq_oe_exchange_pkg::segment_t segment;
    logic [31:0] una;
    logic [31:0] value;
    int          first;
    int          state;
    int          last_error;
    int unsigned dropped_before;
    int unsigned probes_in_before;
    int unsigned probes = 0;
    int unsigned answered;
    int unsigned payload_segments = 0;
    int unsigned elapsed = 0;
    int unsigned waited = 0;

    tcp_bring_up(1, 8);
    write_ok(ADDR_TICK_DIVIDER, 32'(TICK_CYCLES));
    write_ok(ADDR_RTO_INITIAL, 32'd20);
    write_ok(ADDR_RTO_MAX, 32'd80);
    write_ok(ADDR_RETRY_LIMIT, 32'd6);
    write_ok(ADDR_PERSIST, 32'(PERSIST_TICKS));
    tcp_orders(0, 2);

    // Lose three order segments
    dropped_before = exchange.uplink.dropped;
    exchange.uplink.drop_next_payload = 3;
    for (int n = 2; n < 5; n++) push_request(KIND_NEW, n, n % 2, 1000, 10, 100);
    while (exchange.uplink.dropped < dropped_before + 3 && waited < 4000) begin
      step();
      waited++;
    end
    if (exchange.uplink.dropped < dropped_before + 3) begin
      fail($sformatf("only %0d order segments lost", exchange.uplink.dropped - dropped_before));
    end

    // Acknowledge what the exchange holds with the small window, then again every 2,000 cycles
    if (window == 0) exchange.window_closed[0] = 1'b1;
    else exchange.window_limit[0] = window;
    exchange.ack_interval[0] = 2000;
    una = exchange.rcv_nxt[0];
    first = exchange.sent_log[0].size();
    probes_in_before = exchange.probes_in[0];
    stream_read_session(0, SESSION_SND_MAX, value);
    note($sformatf("window %0d bytes with %0d bytes outstanding from stream offset %0d", window,
                   value - una, stream_offset(0, una)));

    // Hold the window past the point where the retry limit would end the session
    state = TCP_ESTABLISHED;
    while (elapsed < SPAN && state == TCP_ESTABLISHED) begin
      step(STEP);
      elapsed += STEP;
      tcp_state(0, state, last_error);
      probes = 0;
      for (int k = first; k < exchange.sent_log[0].size(); k++) begin
        segment = exchange.sent_log[0][k];
        if (segment.length == 0 && segment.flags == tmq_oe_exchange_pkg::FLAG_ACK &&
            segment.seq == una - 32'd1) begin
          probes++;
        end
      end
      answered = exchange.probes_in[0] - probes_in_before;
      if (state != TCP_ESTABLISHED) begin
        fail($sformatf("window %0d: the session left ESTABLISHED for state %0d with last error %0d about %0d cycles after the window closed, with %0d probes sent and %0d answered",
                       window, state, last_error, elapsed, probes, answered));
      end else if (elapsed % 10000 == 0) begin
        note($sformatf("window %0d: ESTABLISHED %0d cycles after the window closed, %0d probes sent, %0d answered",
                       window, elapsed, probes, answered));
      end
    end

    // Probes at snd_una - 1 every PERSIST ticks, each answered, and no payload into the window
    for (int k = first; k < exchange.sent_log[0].size(); k++) begin
      segment = exchange.sent_log[0][k];
      if (segment.length != 0) begin
        payload_segments++;
        if (payload_segments <= 2) begin
          fail($sformatf("window %0d: payload of %0d bytes at stream offset %0d in cycle %0d, though the window holds no whole word",
                         window, segment.length, stream_offset(0, segment.seq), segment.cycle));
        end
      end
    end
    if (probes < elapsed / (2 * TICK_CYCLES * PERSIST_TICKS)) begin
      fail($sformatf("window %0d: %0d probes at snd_una - 1 in %0d cycles, expected one every %0d cycles",
                     window, probes, elapsed, TICK_CYCLES * PERSIST_TICKS));
    end
    if (answered + 1 < probes) begin
      fail($sformatf("window %0d: %0d probes sent but only %0d reached the exchange", window, probes,
                     answered));
    end
    if (state != TCP_ESTABLISHED) begin
      tcp_session_end(0, "closed window");
      return;
    end

    // Open the window: the lost data goes
    exchange.window_closed[0] = 1'b0;
    exchange.window_limit[0] = -1;
    exchange.ack_interval[0] = 0;
    waited = 0;
    while (exchange.rcv_nxt[0] != exchange.block_sent_end(0) && waited < 40000) begin
      step(100);
      waited += 100;
    end
    if (exchange.rcv_nxt[0] != exchange.block_sent_end(0)) begin
      fail($sformatf("window %0d: %0d cycles after the window opened the exchange holds up to offset %0d of %0d",
                     window, waited, stream_offset(0, exchange.rcv_nxt[0]),
                     stream_offset(0, exchange.block_sent_end(0))));
    end else begin
      note($sformatf("window %0d: the lost data reached the exchange %0d cycles after the window opened",
                     window, waited));
    end
  endtask

  task automatic test_closed_window_probes_answered();
    stream_window_probes(0);
  endtask
  `OE_TEST("oe_closed_window_probes_answered", test_closed_window_probes_answered)

  task automatic test_small_window_probed();
    stream_window_probes(4);
  endtask
  `OE_TEST("oe_small_window_probed", test_small_window_probed)

  // MSS option placement

  // A SYN-ACK whose MSS option of 200 follows other options: with the MSS register at 1460 the
  // session MSS is 200, so segments of 24-byte NEWs carry at most 8 of them (192 bytes)
  task automatic stream_mss_options(input tmq_oe_exchange_pkg::byte_q options, input string layout);
    localparam int unsigned PEER_MSS = 200;
    localparam int unsigned FULL_SEGMENT = 192;
    int          first;
    int unsigned largest = 0;
    int unsigned segments = 0;
    int unsigned oversized = 0;

    setup_block();
    tcp_timers();
    exchange.exchange_mss[0] = PEER_MSS;
    exchange.syn_options[0] = options;
    connect(0);
    set_instruments(0, 24, 1);
    note($sformatf("SYN-ACK options %s", layout));

    // Pile the orders up behind a stalled MAC, then let them go
    u_tx.set_random(0);
    step(4);
    first = exchange.sent_log[0].size();
    for (int n = 0; n < 24; n++) push_request(KIND_NEW, n, n % 2);
    u_source.drain(2000);
    step(200);
    u_tx.set_random(1000);
    settle();

    for (int k = first; k < exchange.sent_log[0].size(); k++) begin
      if (exchange.sent_log[0][k].length == 0) continue;
      segments++;
      if (exchange.sent_log[0][k].length > largest) largest = exchange.sent_log[0][k].length;
      if (exchange.sent_log[0][k].length > PEER_MSS) begin
        oversized++;
        if (oversized <= 2) begin
          fail($sformatf("payload of %0d bytes after a SYN-ACK with MSS %0d %s (MSS register 1460): the session MSS is %0d, so at most %0d bytes of NEWs fit",
                         exchange.sent_log[0][k].length, PEER_MSS, layout, PEER_MSS, FULL_SEGMENT));
        end
      end
    end
    note($sformatf("%0d segments with payload, the largest %0d bytes", segments, largest));
    if (oversized == 0 && largest != FULL_SEGMENT) begin
      fail($sformatf("largest segment %0d bytes with 24 NEWs waiting, expected full segments of %0d",
                     largest, FULL_SEGMENT));
    end
  endtask

  task automatic test_mss_option_after_nops();
    stream_mss_options('{8'd1, 8'd1, 8'd2, 8'd4, 8'd0, 8'd200, 8'd0, 8'd0},
                       "after NOP NOP, padded with end of list");
  endtask
  `OE_TEST("oe_mss_option_after_nops", test_mss_option_after_nops)

  task automatic test_mss_option_padded();
    stream_mss_options('{8'd1, 8'd2, 8'd4, 8'd0, 8'd200, 8'd1, 8'd0, 8'd0},
                       "after one NOP, padded with NOP and end of list");
  endtask
  `OE_TEST("oe_mss_option_padded", test_mss_option_padded)

  // Receive counters

  // Payload at rcv_nxt whose ACK lies beyond snd_max is answered with an ACK and dropped, so it
  // moves neither RCV_NXT nor RX_BYTES
  task automatic test_rx_bytes_dropped_segment();
    tmq_oe_exchange_pkg::byte_q payload;
    tmq_oe_exchange_pkg::byte_q heartbeat;
    tmq_oe_exchange_pkg::segment_t reply;
    logic [31:0] rx_bytes_before;
    logic [31:0] rcv_nxt_before;
    logic [31:0] value;
    int unsigned frames;

    tcp_bring_up(1, 4);
    tcp_orders(0, 2);
    step(200);
    read_reg(ADDR_COUNTERS + 12'(4 * STREAM_COUNTER_RX_BYTES), rx_bytes_before);
    stream_read_session(0, SESSION_RCV_NXT, rcv_nxt_before);
    note($sformatf("at rest: RX_BYTES %0d, RCV_NXT %08h", rx_bytes_before, rcv_nxt_before));
    heartbeat = tmq_oe_exchange_pkg::zero_message(8, tmq_oe_exchange_pkg::TYPE_HEARTBEAT);

    for (int words = 1; words <= 4; words++) begin
      payload.delete();
      repeat (words) foreach (heartbeat[i]) payload.push_back(heartbeat[i]);
      frames = tcp_frames(0);
      exchange.send_frame(exchange.make_frame(0, exchange.snd_nxt[0], exchange.block_sent_end(0) + 32'd1000,
                                              tmq_oe_exchange_pkg::FLAG_ACK, payload));
      step(100);

      // One pure ACK of the unchanged rcv_nxt
      if (tcp_frames(0) != frames + 1 || !tcp_last_is_pure_ack(0)) begin
        fail($sformatf("%0d bytes with an ACK 1,000 beyond snd_max drew %0d frames, expected one pure ACK",
                       8 * words, tcp_frames(0) - frames));
      end else begin
        reply = exchange.sent_log[0][$];
        if (reply.ack != rcv_nxt_before) begin
          fail($sformatf("the ACK for %0d dropped bytes acknowledges %08h, expected rcv_nxt %08h",
                         8 * words, reply.ack, rcv_nxt_before));
        end
      end

      // Neither RCV_NXT nor RX_BYTES moves
      stream_read_session(0, SESSION_RCV_NXT, value);
      if (value != rcv_nxt_before) begin
        fail($sformatf("RCV_NXT %08h after %0d dropped bytes, expected %08h", value, 8 * words,
                       rcv_nxt_before));
      end
      read_reg(ADDR_COUNTERS + 12'(4 * STREAM_COUNTER_RX_BYTES), value);
      if (value != rx_bytes_before) begin
        fail($sformatf("RX_BYTES %0d after a dropped segment of %0d bytes, expected %0d (no bytes committed)",
                       value, 8 * words, rx_bytes_before));
      end else begin
        note($sformatf("%0d bytes dropped with an ACK, RCV_NXT and RX_BYTES unchanged", 8 * words));
      end
    end
    tcp_orders(2, 2);
  endtask
  `OE_TEST("oe_rx_bytes_dropped_segment", test_rx_bytes_dropped_segment)
