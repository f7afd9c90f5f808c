// Windows smaller than the waiting messages

  localparam logic [11:0] SESSION_PEER_WINDOW = 12'h30;
  localparam int unsigned WINDOW_TICK = 100;
  localparam int unsigned WINDOW_PERSIST = 10;

  // A probe is due PERSIST ticks after the messages queue. The bound allows one tick for the
  // phase of the tick counter and two more for the queue and the frame.
  localparam longint WINDOW_PROBE_EARLIEST = (longint'(WINDOW_PERSIST) - 1) * longint'(WINDOW_TICK);
  localparam longint WINDOW_PROBE_LATEST = (longint'(WINDOW_PERSIST) + 3) * longint'(WINDOW_TICK);

  // Probe or held ACK to the data that its answer lets go
  localparam longint WINDOW_ANSWER_LATENCY = 200;

  // Last beat of a window update to the first beat of the data it lets go. The specification
  // states no figure, so the bound is the request target with a few cycles for the receive side,
  // far below a tick, to tell a send on the update from one on a timer.
  localparam longint WINDOW_UPDATE_LATENCY = 16;

  // Time that a stuck session is watched before the test gives up on it
  localparam longint WINDOW_STUCK_SPAN = 60000;

  localparam int unsigned WINDOW_MESSAGE_BYTES = 24;

  // Frames of the session seen since the last clear, sorted by what they carry
  typedef struct {
    int     scanned;
    int     probes;
    int     data;
    int     other;
    longint first_probe;
    longint first_data;
    int     first_data_length;
    longint second_data;
    longint first_data_end;
  } window_frames_t;

  function automatic void window_clear(ref window_frames_t frames);
    frames = '{scanned: 0, probes: 0, data: 0, other: 0, first_probe: -1, first_data: -1,
               first_data_length: 0, second_data: -1, first_data_end: -1};
    frames_seen.delete();
    keep_frames = 1'b1;
  endfunction

  // Sort the new frames: probes at snd_una - 1, payload frames, and anything else
  function automatic void window_scan(ref window_frames_t frames, input logic [31:0] una);
    segment_t segment;
    while (frames.scanned < frames_seen.size()) begin
      segment = parse_segment(frames_seen[frames.scanned].bytes);
      if (segment.payload_length != 0) begin
        if (frames.data == 0) begin
          frames.first_data = frames_seen[frames.scanned].first_cycle;
          frames.first_data_end = frames_seen[frames.scanned].end_cycle;
          frames.first_data_length = segment.payload_length;
        end else if (frames.data == 1) begin
          frames.second_data = frames_seen[frames.scanned].first_cycle;
        end
        frames.data++;
        note($sformatf("frame in cycle %0d: %0d payload bytes at %08h%s",
                       frames_seen[frames.scanned].first_cycle, segment.payload_length, segment.seq,
                       frames_seen[frames.scanned].abort ? ", aborted" : ""));
      end else if (!frames_seen[frames.scanned].abort &&
                   segment.flags == tmq_oe_exchange_pkg::FLAG_ACK && segment.seq == una - 32'd1) begin
        if (frames.probes == 0) frames.first_probe = frames_seen[frames.scanned].first_cycle;
        frames.probes++;
        note($sformatf("frame in cycle %0d: probe at snd_una - 1 (%08h), window %0d",
                       frames_seen[frames.scanned].first_cycle, segment.seq, segment.window));
      end else begin
        frames.other++;
        note($sformatf("frame in cycle %0d: flags %02h at %08h without payload",
                       frames_seen[frames.scanned].first_cycle, segment.flags, segment.seq));
      end
      frames.scanned++;
    end
  endfunction

  // Set up timers in ticks of 100 cycles, connect, and make both sides of instrument 0 live
  task automatic window_bring_up();
    setup_block();
    write_ok(ADDR_TICK_DIVIDER, 32'(WINDOW_TICK));
    write_ok(ADDR_RTO_INITIAL, 32'd20);
    write_ok(ADDR_RTO_MAX, 32'd80);
    write_ok(ADDR_RETRY_LIMIT, 32'd6);
    write_ok(ADDR_DELAYED_ACK, 32'd2);
    write_ok(ADDR_PERSIST, 32'(WINDOW_PERSIST));
    write_ok(ADDR_HEARTBEAT_IDLE, 32'd400);
    exchange.client_mss[0] = 1460;
    connect(0);
    set_instruments(0, 4, 1);
    push_request(KIND_NEW, 0, 0);
    push_request(KIND_NEW, 0, 1);
    settle();
  endtask

  // Check that every byte is acknowledged both ways and nothing waits, and return snd_una
  task automatic window_at_rest(output logic [31:0] una);
    logic [31:0] snd_max;
    read_reg(session_address(0, SESSION_SND_UNA), una);
    read_reg(session_address(0, SESSION_SND_MAX), snd_max);
    if (una != snd_max) fail($sformatf("not at rest: SND_UNA %08h, SND_MAX %08h", una, snd_max));
    if (una != exchange.rcv_nxt[0]) begin
      fail($sformatf("not at rest: SND_UNA %08h, the exchange expects %08h", una, exchange.rcv_nxt[0]));
    end
    if (model.messages_due(0) != 0) fail($sformatf("not at rest: %0d messages queued", model.messages_due(0)));
    if (!exchange.quiet(0)) fail("not at rest: the exchange has bytes unacknowledged or unread");
    note($sformatf("at rest with SND_UNA = SND_MAX = %08h", una));
  endtask

  task automatic window_expect_peer(input int unsigned expected, input string what);
    logic [31:0] value;
    read_reg(session_address(0, SESSION_PEER_WINDOW), value);
    if (value[15:0] != 16'(expected)) begin
      fail($sformatf("%s: PEER_WINDOW reads %0d, expected %0d", what, value[15:0], expected));
    end else begin
      note($sformatf("%s: PEER_WINDOW %0d", what, value[15:0]));
    end
  endtask

  // Offer a window in a pure ACK of snd_max, as the peer would on a full buffer
  task automatic window_offer(input int window);
    exchange.window_limit[0] = window;
    exchange.send_ack(0);
    note($sformatf("the exchange acknowledges snd_max with a window of %0d bytes", window));
  endtask

  // Give the peer its whole buffer again and repeat the update, so a stuck session can finish
  task automatic window_recover();
    exchange.window_limit[0] = -1;
    exchange.send_ack(0);
    note("the exchange repeats its window update so that the test can finish");
  endtask

  // The peer's window takes no waiting message and its update is lost. With speculation on, one
  // REPLACE waits for its verdict, otherwise one REPLACE waits on each side.
  task automatic window_update_lost(input int window, input bit speculative);
    window_frames_t frames;
    logic [31:0]    una;
    logic [31:0]    value;
    longint         requested;
    longint         probe_delay;
    int unsigned    resent_before;
    int unsigned    resent_after;
    int unsigned    dropped_before;
    int unsigned    updates_before;
    int             messages_before;
    int             messages_wanted;

    window_bring_up();
    if (speculative) set_control(1'b1, 1'b1);
    window_at_rest(una);
    tcp_counter(COUNTER_RETRANSMITTED, resent_before);
    messages_before = exchange.committed[0].size();
    messages_wanted = speculative ? 1 : 2;
    window_clear(frames);

    // Offer the small window, then queue the requests 50 cycles later
    window_offer(window);
    step(50);
    u_source.keep_history = 1'b1;
    u_source.handshake_cycles.delete();
    push_request(KIND_REPLACE, 0, 0, 1001);
    if (!speculative) push_request(KIND_REPLACE, 0, 1, 1001);
    u_source.drain(200);
    if (u_source.handshake_cycles.size() == 0) begin
      fail("no request taken");
      return;
    end
    requested = u_source.handshake_cycles[0];
    note($sformatf("%0d REPLACE%s of %0d bytes taken from cycle %0d behind a window of %0d%s",
                   messages_wanted, speculative ? "" : "s", WINDOW_MESSAGE_BYTES, requested, window,
                   speculative ? ", its verdict unknown" : ""));

    // Nothing goes for 300 cycles
    while (cycle < requested + 300) step();
    window_scan(frames, una);
    if (frames.data != 0) fail($sformatf("%0d payload frames while the window was %0d", frames.data, window));
    window_expect_peer(window, "behind the small window");

    // Free the exchange's buffer and lose the update that it sends
    dropped_before = exchange.downlink.dropped;
    updates_before = exchange.window_updates[0];
    exchange.downlink.drop_next = 1;
    exchange.window_limit[0] = -1;
    step(4);
    if (exchange.window_updates[0] != updates_before + 1 || exchange.downlink.dropped != dropped_before + 1) begin
      fail("the exchange did not send a window update that the network lost");
    end else begin
      note($sformatf("window update of %0d bytes lost in cycle %0d", exchange.current_window(0), cycle));
    end
    window_expect_peer(window, "after the lost update");

    // Wait for the probe, or for any frame while the session is stuck
    while (frames.probes == 0 && frames.data == 0 && frames.other == 0 &&
           cycle < requested + WINDOW_STUCK_SPAN) begin
      step();
      window_scan(frames, una);
    end
    if (frames.probes == 0) begin
      fail($sformatf("no probe of the %0d-byte window in %0d cycles after the requests (%0d payload frames, %0d other frames), bound %0d cycles",
                     window, cycle - requested, frames.data, frames.other, WINDOW_PROBE_LATEST));
      window_recover();
      if (speculative) verdict_at_first_beat(0, 1'b1);
      settle();
      return;
    end
    probe_delay = frames.first_probe - requested;
    note($sformatf("probe %0d cycles after the requests, expected %0d to %0d", probe_delay,
                   WINDOW_PROBE_EARLIEST, WINDOW_PROBE_LATEST));
    if (probe_delay < WINDOW_PROBE_EARLIEST || probe_delay > WINDOW_PROBE_LATEST) begin
      fail($sformatf("probe %0d cycles after the requests, outside %0d to %0d (PERSIST %0d ticks of %0d cycles)",
                     probe_delay, WINDOW_PROBE_EARLIEST, WINDOW_PROBE_LATEST, WINDOW_PERSIST,
                     WINDOW_TICK));
    end
    if (frames.data != 0 || frames.other != 0) fail("frames other than the probe before it");

    // Pass the verdict once the speculative frame starts
    if (speculative) verdict_at_first_beat(0, 1'b1);

    // The answer opens the window and the messages go in one segment
    while (exchange.committed[0].size() < messages_before + messages_wanted &&
           cycle < frames.first_probe + WINDOW_ANSWER_LATENCY) begin
      step();
      window_scan(frames, una);
    end
    window_scan(frames, una);
    if (exchange.committed[0].size() < messages_before + messages_wanted) begin
      fail($sformatf("%0d of %0d messages reached the exchange within %0d cycles of the probe",
                     exchange.committed[0].size() - messages_before, messages_wanted,
                     WINDOW_ANSWER_LATENCY));
      window_recover();
      settle();
      return;
    end
    note($sformatf("data frame %0d cycles after the probe, %0d bytes", frames.first_data - frames.first_probe,
                   frames.first_data_length));
    if (frames.first_data_length != messages_wanted * WINDOW_MESSAGE_BYTES) begin
      fail($sformatf("first data segment carries %0d bytes, expected the %0d waiting messages in %0d",
                     frames.first_data_length, messages_wanted, messages_wanted * WINDOW_MESSAGE_BYTES));
    end

    // Answers arrive and the session comes to rest with one probe and nothing resent
    settle();
    window_expect_peer(exchange.current_window(0), "at rest after the answers");
    window_scan(frames, una);
    if (frames.probes != 1) fail($sformatf("%0d probes, expected one", frames.probes));
    tcp_counter(COUNTER_RETRANSMITTED, resent_after);
    if (resent_after != resent_before) fail($sformatf("RETRANSMITTED moved from %0d to %0d", resent_before, resent_after));
    read_reg(session_address(0, SESSION_SND_UNA), value);
    if (value != una + 32'(messages_wanted * WINDOW_MESSAGE_BYTES)) begin
      fail($sformatf("SND_UNA %08h, expected %08h", value, una + 32'(messages_wanted * WINDOW_MESSAGE_BYTES)));
    end
    if (speculative) begin
      if (model.counters[COUNT_SPEC_COMMITTED] != 1) fail("the REPLACE did not go in a speculative frame");
      check_reg(ADDR_COUNTERS + 12'(4 * COUNT_SPEC_COMMITTED), "SPEC_COMMITTED");
    end
    if (!model.live(0) || !model.live(1)) fail("instrument 0 is not live on both sides");
    keep_frames = 1'b0;
  endtask

  task automatic test_window_below_message_update_lost();
    window_update_lost(16, 1'b0);
  endtask
  `OE_TEST("oe_window_below_message_update_lost", test_window_below_message_update_lost)

  task automatic test_window_word_update_lost();
    window_update_lost(8, 1'b0);
  endtask
  `OE_TEST("oe_window_word_update_lost", test_window_word_update_lost)

  task automatic test_speculative_window_update_lost();
    window_update_lost(16, 1'b1);
  endtask
  `OE_TEST("oe_speculative_window_update_lost", test_speculative_window_update_lost)

  // Two REPLACEs queued behind a window of 16 bytes, which then opens to 40: the first message
  // goes at once and the second on the ACK. When the ACK is held, the retransmission timer
  // covers the outstanding message and no probe goes.
  task automatic window_fits_first(input longint ack_hold, output bit sent);
    window_frames_t frames;
    logic [31:0]    una;
    longint         requested;
    longint         opened;
    int unsigned    resent_before;
    int unsigned    resent_after;
    longint         rx_before;
    int             price;

    sent = 1'b0;
    price = ack_hold == 0 ? 1002 : 1003;
    window_at_rest(una);
    tcp_counter(COUNTER_RETRANSMITTED, resent_before);
    window_clear(frames);
    window_offer(16);
    step(50);

    // Queue a REPLACE on each side in back-to-back cycles
    u_source.keep_history = 1'b1;
    u_source.handshake_cycles.delete();
    push_request(KIND_REPLACE, 0, 0, price);
    push_request(KIND_REPLACE, 0, 1, price);
    u_source.drain(200);
    if (u_source.handshake_cycles.size() != 2) begin
      fail($sformatf("%0d of 2 requests taken", u_source.handshake_cycles.size()));
      return;
    end
    requested = u_source.handshake_cycles[0];
    note($sformatf("two REPLACEs taken in cycles %0d and %0d behind a window of 16", requested,
                   u_source.handshake_cycles[1]));
    while (cycle < requested + 300) step();
    window_scan(frames, una);
    if (frames.data != 0) fail($sformatf("%0d payload frames while the window was 16", frames.data));

    // Open the window to 40, which takes the first message but not both
    rx_before = u_rx.frames_driven;
    window_offer(40);

    // Hold the exchange's ACK and answer of the first message
    if (ack_hold != 0) begin
      exchange.withhold_acks[0] = 1;
      exchange.answer_delay = int'(ack_hold);
      note($sformatf("the exchange holds its ACK and answer for %0d cycles", ack_hold));
    end

    while (u_rx.frames_driven == rx_before && cycle < requested + 400) step();
    opened = cycle;
    if (u_rx.frames_driven == rx_before) fail("the window update of 40 bytes never reached the block");
    else note($sformatf("window update of 40 bytes received by cycle %0d", opened));

    // Wait for both data frames
    while (frames.data < 2 && cycle < opened + ack_hold + WINDOW_STUCK_SPAN) begin
      step();
      window_scan(frames, una);
      if (frames.data == 1 && cycle > frames.first_data_end + ack_hold + 3000) break;
    end
    if (frames.data == 0) begin
      fail($sformatf("no data frame in %0d cycles after a window update of 40 bytes that takes the first of two 24-byte messages",
                     cycle - opened));
      exchange.answer_delay = 0;
      window_recover();
      settle();
      return;
    end
    sent = 1'b1;

    // The first message goes alone at once
    note($sformatf("first data frame %0d cycles after the update, %0d bytes",
                   frames.first_data - opened, frames.first_data_length));
    if (frames.first_data - opened > WINDOW_UPDATE_LATENCY) begin
      fail($sformatf("first data frame %0d cycles after the window update, bound %0d",
                     frames.first_data - opened, WINDOW_UPDATE_LATENCY));
    end
    if (frames.first_data_length != WINDOW_MESSAGE_BYTES) begin
      fail($sformatf("first data segment carries %0d bytes, expected one message of %0d in a window of 40",
                     frames.first_data_length, WINDOW_MESSAGE_BYTES));
    end

    // The second follows the ACK, with no probe in between
    if (frames.data < 2) begin
      fail($sformatf("the second message did not go within %0d cycles", ack_hold + 3000));
    end else begin
      note($sformatf("second data frame %0d cycles after the first ended",
                     frames.second_data - frames.first_data_end));
      if (frames.second_data - frames.first_data_end < ack_hold) begin
        fail($sformatf("second data frame %0d cycles after the first, before the ACK held for %0d",
                       frames.second_data - frames.first_data_end, ack_hold));
      end
      if (frames.second_data - frames.first_data_end > ack_hold + WINDOW_ANSWER_LATENCY) begin
        fail($sformatf("second data frame %0d cycles after the first, expected within %0d of the ACK",
                       frames.second_data - frames.first_data_end, WINDOW_ANSWER_LATENCY));
      end
    end
    if (frames.probes != 0) begin
      fail($sformatf("%0d probes before the second message", frames.probes));
    end
    exchange.answer_delay = 0;
    settle();
    window_scan(frames, una);
    if (frames.probes != 0 || frames.data != 2) begin
      fail($sformatf("%0d probes and %0d data frames in all, expected none and two", frames.probes, frames.data));
    end
    tcp_counter(COUNTER_RETRANSMITTED, resent_after);
    if (resent_after != resent_before) fail($sformatf("RETRANSMITTED moved from %0d to %0d", resent_before, resent_after));
    exchange.window_limit[0] = -1;
    keep_frames = 1'b0;
  endtask

  task automatic test_window_fits_first_message();
    bit sent;
    window_bring_up();
    note("ACK at once");
    window_fits_first(0, sent);
    if (!sent) return;
    note("ACK held past the persist time, short of the retransmission timeout");
    window_fits_first(1500, sent);
  endtask
  `OE_TEST("oe_window_fits_first_message", test_window_fits_first_message)
