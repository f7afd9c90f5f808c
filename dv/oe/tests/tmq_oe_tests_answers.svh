// Answers, reject counts and answer latency

  localparam int END_ORDERS_OFF = 0;
  localparam int END_ABORT = 1;
  localparam int END_PEER_RESET = 2;
  localparam int END_RELEASE = 3;

  // Acks taken at the port, counted by slot, and those of one watched slot in port order
  int unsigned acks_by_slot[SLOTS] = '{default: 0};
  int          watched_slot = -1;
  logic [63:0] watched_acks[$];

  always @(posedge clk) begin
    if (rst_ni && ack_valid && ack_ready) begin
      acks_by_slot[ack_slot(ack_data)]++;
      if (ack_slot(ack_data) == watched_slot) watched_acks.push_back(ack_data);
    end
  end

  function automatic logic [11:0] reject_counter(int reason);
    return ADDR_COUNTERS + 12'(4 * (COUNT_REJECTS + reason - REASON_MALFORMED));
  endfunction

  // Hand the model the exchange's next answer on a session once the block holds its segment.
  // Use it only on a lossless link while the MAC holds the block's ACK, which would otherwise
  // tell the testbench.
  function automatic void answer_received(int session);
    message_t message;
    if (answers_consumed[session] >= exchange.answered[session].size()) begin
      fail($sformatf("session %0d: no answer of the exchange waits for the model", session));
      return;
    end
    message = exchange.answered[session][answers_consumed[session]];
    model.answer(session, message, cycle);
    answer_bytes[session] += longint'(message.size());
    answers_consumed[session]++;
  endfunction

  // The exchange cancels a live order on its own while the side's CANCEL waits unsent behind a
  // stalled MAC. The CANCEL stays in flight, the side's next NEW is rejected IN_FLIGHT, and the
  // cut of the session or the exchange's REJECTED of the CANCEL, once sent, answers it.
  task automatic exchange_cancel_queued_cancel(input int ending);
    string       name;
    logic [31:0] token;
    logic [31:0] value;
    logic [31:0] start[3];
    longint      handshake;
    longint      frames;
    int          reasons[3] = '{REASON_IN_FLIGHT, REASON_SESSION_DOWN, REASON_SESSION_LOST};
    int unsigned wanted[3];
    int          status;
    int          reason;
    int unsigned waited;
    name = ending == END_ORDERS_OFF ? "ORDERS_OFF" : ending == END_ABORT ? "ABORT" :
        ending == END_PEER_RESET ? "peer RST" : "MAC released";
    bring_up(1, 4);

    // Answer the CANCEL expects, and the REJECTS it moves
    status = ending == END_RELEASE ? STATUS_UNKNOWN : STATUS_REJECTED;
    reason = ending == END_RELEASE ? 0 : ending == END_ORDERS_OFF ? REASON_SESSION_DOWN :
        REASON_SESSION_LOST;
    wanted = '{1, ending == END_ORDERS_OFF ? 1 : 0,
               ending == END_ABORT || ending == END_PEER_RESET ? 1 : 0};

    // Make instrument 1 bid live
    request_settled(KIND_NEW, 1, 0);
    if (!model.live(2)) fail("instrument 1 bid not live after its NEW");
    token = make_token(2, model.sides[2].live_count);
    foreach (reasons[r]) read_reg(reject_counter(reasons[r]), start[r]);

    // Stall the MAC, then send the side's CANCEL
    note("MAC ready held low, CANCEL of instrument 1 bid");
    u_tx.set_random(0);
    step(4);
    watched_slot = 2;
    watched_acks.delete();
    send_request(KIND_CANCEL, 1, 0, 1000, 10, handshake);
    step(40);
    if (exchange.cancels_in[0] != 0 || model.requests[$].message != MESSAGE_QUEUED) begin
      fail("the CANCEL is not waiting unsent in the send queue");
      u_tx.set_random(1000);
      return;
    end

    // The exchange cancels the order on its own, which leaves the CANCEL in flight unanswered
    note($sformatf("the exchange cancels token 0x%08h on its own", token));
    frames = u_rx.payload_frames;
    if (!exchange.cancel_order(0, token)) fail("the exchange holds no open order for instrument 1 bid");
    waited = 0;
    while (u_rx.payload_frames == frames && waited < 500) begin
      step();
      waited++;
    end
    if (u_rx.payload_frames == frames) fail("the exchange's CANCELED never reached the block");
    answer_received(0);
    step(200);
    if (model.live(2) || model.sides[2].flight != KIND_CANCEL) begin
      fail("test error: the model does not hold instrument 1 bid not live with its CANCEL in flight");
    end
    if (watched_acks.size() != 0) begin
      fail($sformatf("%0d acks for instrument 1 bid after the exchange's own CANCELED, expected none",
                     watched_acks.size()));
    end
    read_reg(ADDR_COUNTERS + 12'(4 * COUNT_EXCHANGE_CANCELS), value);
    if (value != 32'd1) fail($sformatf("EXCHANGE_CANCELS reads %0d, expected 1", value));
    note("no ack for the CANCEL at the exchange's own CANCELED");

    // The side's next request meets the CANCEL still in flight, so the source breaks its rule
    note("NEW of instrument 1 bid while its CANCEL is unsent");
    one_per_side = 1'b0;
    send_request(KIND_NEW, 1, 0, 1010, 10, handshake);
    waited = 0;
    while (watched_acks.size() == 0 && waited < 500) begin
      step();
      waited++;
    end
    step(20);
    if (watched_acks.size() != 1 || watched_acks[0][9:8] != 2'(STATUS_REJECTED) ||
        watched_acks[0][7:0] != 8'(REASON_IN_FLIGHT)) begin
      fail($sformatf("%0d acks for the NEW behind the unsent CANCEL, expected one reject IN_FLIGHT",
                     watched_acks.size()));
    end else begin
      note($sformatf("NEW answered: %s", report_text(1'b0, watched_acks[0])));
    end

    // Cut the session while the CANCEL waits, or let it go
    note($sformatf("%s with the CANCEL still unsent", name));
    case (ending)
      END_ORDERS_OFF:
      write_expect(session_address(0, SESSION_COMMAND), COMMAND_ORDERS_OFF, RESP_OKAY, "ORDERS_OFF");
      END_ABORT: write_expect(session_address(0, SESSION_COMMAND), COMMAND_ABORT, RESP_OKAY, "ABORT");
      END_PEER_RESET: begin
        exchange.rst_now[0] = tmq_oe_exchange_pkg::RST_AT_SND_NXT;
        tcp_wait_state(0, TCP_CLOSED, 500, "RST at rcv_nxt");

        // The model hears of the loss only at the sweep's end, so mark the cut before the stalled
        // frame ends
        model.cut_cycle[0] = cycle;
      end
      default: ;
    endcase
    step(60);
    u_tx.set_random(1000);
    if (ending == END_ABORT) wait_sweep(0);
    if (ending == END_PEER_RESET) tcp_session_end(0, "RST at rcv_nxt");
    if (ending == END_RELEASE) begin
      settle();
      if (exchange.cancels_in[0] != 1) begin
        fail($sformatf("the exchange received %0d CANCELs, expected 1", exchange.cancels_in[0]));
      end
    end

    // Let every answer due leave, and any extra one for the CANCEL with them
    waited = 0;
    while (model.reports_due() != 0 && waited < 2000) begin
      step();
      waited++;
    end
    step(200);

    // Exactly one answer for the CANCEL, after the NEW's
    foreach (watched_acks[k]) begin
      note($sformatf("ack %0d of instrument 1 bid: %s", k, report_text(1'b0, watched_acks[k])));
    end
    if (watched_acks.size() != 2 || watched_acks[1][9:8] != 2'(status) ||
        watched_acks[1][7:0] != 8'(reason)) begin
      fail($sformatf("%s: %0d acks for instrument 1 bid, expected 2 (IN_FLIGHT for the NEW, then status %0d reason %0d for the CANCEL)",
                     name, watched_acks.size(), status, reason));

      // Drop extra acks from the model, so that later checks report only later faults
      model.observed[2].delete();
    end
    settle();
    foreach (reasons[r]) begin
      read_reg(reject_counter(reasons[r]), value);
      if (value - start[r] != wanted[r]) begin
        fail($sformatf("%s: REJECTS[%0d] moved by %0d, expected %0d", name, reasons[r], value - start[r],
                       wanted[r]));
      end
    end
    check_order_counters(name);
    watched_slot = -1;
    one_per_side = 1'b1;

    // The side takes orders again on an open session
    if (ending == END_ABORT || ending == END_PEER_RESET) begin
      connect(0);
    end else if (ending == END_ORDERS_OFF) begin
      write_expect(session_address(0, SESSION_COMMAND), COMMAND_ORDERS_ON, RESP_OKAY, "ORDERS_ON");
      step(int'(QUEUE_WINDOW));
    end
    note("NEW of instrument 1 bid on the open session");
    request_settled(KIND_NEW, 1, 0);
    if (!model.live(2)) fail("instrument 1 bid not live after the last NEW");
  endtask

  task automatic test_exchange_cancel_queued_cancel_orders_off();
    exchange_cancel_queued_cancel(END_ORDERS_OFF);
  endtask
  `OE_TEST("oe_exchange_cancel_queued_cancel_orders_off", test_exchange_cancel_queued_cancel_orders_off)

  task automatic test_exchange_cancel_queued_cancel_abort();
    exchange_cancel_queued_cancel(END_ABORT);
  endtask
  `OE_TEST("oe_exchange_cancel_queued_cancel_abort", test_exchange_cancel_queued_cancel_abort)

  task automatic test_exchange_cancel_queued_cancel_session_end();
    exchange_cancel_queued_cancel(END_PEER_RESET);
  endtask
  `OE_TEST("oe_exchange_cancel_queued_cancel_session_end", test_exchange_cancel_queued_cancel_session_end)

  task automatic test_exchange_cancel_queued_cancel_sent();
    exchange_cancel_queued_cancel(END_RELEASE);
  endtask
  `OE_TEST("oe_exchange_cancel_queued_cancel_sent", test_exchange_cancel_queued_cancel_sent)

  // Send one request and offer its verdict the given number of cycles after its handshake. The
  // handshake cycle is read on the falling edge before it, so that a delay of 1 is exact.
  task automatic request_with_verdict(input logic [127:0] request, input bit pass,
                                      input int delay, output longint handshake);
    int unsigned waited = 0;
    u_source.push(request);
    step();
    while (!(req_valid && req_ready && req_data == request) && waited < 1000) begin
      step();
      waited++;
    end
    handshake = cycle;
    u_verdicts.push(make_verdict(request_slot(request), pass), handshake + longint'(delay));
    step();
  endtask

  // Check the move of a reason's counter against the test's own count and the model's
  task automatic expect_rejects(input int reason, input logic [31:0] counter_start,
                                input logic [31:0] model_start, input int unsigned wanted,
                                input string what);
    logic [31:0] value;
    logic [31:0] model_moved;
    read_reg(reject_counter(reason), value);
    model_moved = model.counters[COUNT_REJECTS+reason-REASON_MALFORMED] - model_start;
    if (value - counter_start != wanted) begin
      fail($sformatf("%s: REJECTS[%0d] moved by %0d, expected %0d", what, reason, value - counter_start,
                     wanted));
    end
    if (model_moved != wanted) begin
      fail($sformatf("%s: the model's REJECTS[%0d] moved by %0d, the test expects %0d", what, reason,
                     model_moved, wanted));
    end
  endtask

  function automatic string reason_name(int reason);
    return reason == REASON_MALFORMED ? "MALFORMED" : "DISABLED";
  endfunction

  // Held rejects dropped by a reject verdict 1 to 8 cycles after the request, then under load
  task automatic test_rejects_fast_reject_verdict();
    logic [127:0] request;
    logic [127:0] plan_request[$];
    bit           plan_pass[$];
    int           plan_delay[$];
    int           plan_reason[$];
    logic [31:0]  counter_start[2];
    logic [31:0]  model_start[2];
    longint       handshake;
    longint       taken;
    longint       moved;
    int           id;
    int           reasons[2] = '{REASON_MALFORMED, REASON_DISABLED};
    int unsigned  sent[2];
    int unsigned  short_rejects;
    bit           pass;
    int           delay;
    bring_up(1, 16);
    for (int n = 16; n < 32; n++) set_instrument(n, 1'b0, 0, 32'(1000 + n));
    set_control(1'b1, 1'b0);

    // One request at a time on an idle block
    for (int r = 0; r < 2; r++) begin
      for (int trial = 0; trial < 10; trial++) begin
        delay = trial < 8 ? trial + 1 : trial == 8 ? 1 : 8;
        pass = trial >= 8;
        if (reasons[r] == REASON_MALFORMED) begin
          request = make_request(KIND_NEW, 4 + trial % 4, 1, 32'd1000, 32'd10);
          request[127:126] = 2'd0;
        end else begin
          request = make_request(KIND_NEW, 16 + trial % 8, 0, 32'd1000, 32'd10);
        end
        read_reg(reject_counter(reasons[r]), counter_start[r]);
        model_start[r] = model.counters[COUNT_REJECTS+reasons[r]-REASON_MALFORMED];
        request_with_verdict(request, pass, delay, handshake);
        id = int'(model.requests.size()) - 1;
        wait_slot(request_slot(request));
        moved = model.requests[id].verdict_cycle - model.requests[id].cycle;
        if (moved != longint'(delay)) begin
          fail($sformatf("test error: verdict taken %0d cycles after its request, intended %0d", moved,
                         delay));
        end
        note($sformatf("%s request in cycle %0d, %s verdict in cycle %0d (d = %0d)",
                       reason_name(reasons[r]), model.requests[id].cycle, pass ? "pass" : "reject",
                       model.requests[id].verdict_cycle, delay));
        expect_rejects(reasons[r], counter_start[r], model_start[r], 1,
                       $sformatf("%s with a %s verdict at d = %0d", reason_name(reasons[r]),
                                 pass ? "pass" : "reject", delay));
      end
    end

    // Under load: 48 requests back to back over distinct sides, a third of them well-formed NEWs
    // that pass, in groups of six that share a verdict delay from 1 to 8
    note("under load: 48 requests back to back, MALFORMED and DISABLED among passed NEWs");
    for (int n = 0; n < 48; n++) begin
      delay = 1 + n / 6;
      if (n % 3 == 0) begin
        request = make_request(KIND_NEW, n / 3, n % 2, 32'(1000 + n), 32'd10);
        pass = 1'b1;
        plan_reason.push_back(-1);
      end else if (n % 3 == 1) begin
        request = make_request(KIND_NEW, 32 + n / 3, 0, 32'd1000, 32'd10);
        request[127:126] = 2'd0;
        pass = n % 7 == 0;
        plan_reason.push_back(REASON_MALFORMED);
      end else begin
        request = make_request(KIND_NEW, 16 + n / 3, 1, 32'd1000, 32'd10);
        pass = n % 7 == 0;
        plan_reason.push_back(REASON_DISABLED);
      end
      plan_request.push_back(request);
      plan_pass.push_back(pass);
      plan_delay.push_back(delay);
    end
    for (int r = 0; r < 2; r++) begin
      read_reg(reject_counter(reasons[r]), counter_start[r]);
      model_start[r] = model.counters[COUNT_REJECTS+reasons[r]-REASON_MALFORMED];
      sent[r] = 0;
    end
    taken = longint'(model.requests.size());
    foreach (plan_request[k]) u_source.push(plan_request[k]);

    // Offer each verdict its delay after the handshake seen on the falling edge before it
    for (int k = 0; k < plan_request.size(); k++) begin
      int unsigned waited = 0;
      while (!(req_valid && req_ready) && waited < 2000) begin
        step();
        waited++;
      end
      u_verdicts.push(make_verdict(request_slot(plan_request[k]), plan_pass[k]),
                      cycle + longint'(plan_delay[k]));
      step();
    end
    settle();

    // Delays as taken, for each held reject
    short_rejects = 0;
    for (int k = 0; k < plan_request.size(); k++) begin
      id = int'(taken) + k;
      if (plan_reason[k] < 0) continue;
      sent[plan_reason[k] == REASON_MALFORMED ? 0 : 1]++;
      moved = model.requests[id].verdict_cycle - model.requests[id].cycle;
      note($sformatf("under load: %s request in cycle %0d, %s verdict %0d cycles later",
                     reason_name(plan_reason[k]), model.requests[id].cycle,
                     plan_pass[k] ? "pass" : "reject", moved));
      if (!plan_pass[k] && moved <= 4) short_rejects++;
    end
    note($sformatf("under load: %0d held rejects dropped by a verdict 4 cycles or less after the request",
                   short_rejects));
    if (short_rejects == 0) fail("test error: no reject verdict under load came within 4 cycles");
    for (int r = 0; r < 2; r++) begin
      expect_rejects(reasons[r], counter_start[r], model_start[r], sent[r],
                     $sformatf("under load, %0d %s requests", sent[r], reason_name(reasons[r])));
    end
  endtask
  `OE_TEST("oe_rejects_fast_reject_verdict", test_rejects_fast_reject_verdict)

  // Measure one answer sent alone in its own segment, from its last beat to its report
  task automatic measure_answer(input string kind, input bit fill, inout longint worst);
    longint latency;
    longint report;
    report = fill ? last_fill_cycle : last_ack_cycle;
    latency = report - u_rx.payload_end_cycle;
    note($sformatf("%s: segment's last beat in cycle %0d, %s valid in cycle %0d, %0d cycles", kind,
                   u_rx.payload_end_cycle, fill ? "fill" : "ack", report, latency));
    if (latency > worst) worst = latency;
    if (latency > 12) fail($sformatf("%s: segment to %s took %0d cycles, target 12", kind,
                                     fill ? "fill" : "ack", latency));
  endtask

  // Check that exactly one segment with one answer reached the block since the counts given
  function automatic void expect_alone(string kind, longint frames, int answers);
    if (u_rx.payload_frames != frames + 1 || exchange.answered[0].size() != answers + 1) begin
      fail($sformatf("test error: %s came in %0d segments with %0d answers, expected one alone", kind,
                     u_rx.payload_frames - frames, exchange.answered[0].size() - answers));
    end
  endfunction

  // Each kind of answer alone in its own segment, with the ports ready and the block idle
  task automatic test_answer_latency_each_kind();
    string       kinds[5] = '{"ACCEPTED", "REPLACED", "EXECUTED", "CANCELED", "REJECTED"};
    longint      worst[5] = '{default: 0};
    longint      frames;
    int          answers;
    int          slot;
    int unsigned waited;
    longint      fills_before;
    bring_up(1, 16);
    exchange.reject_reason = 8'd7;
    for (int n = 0; n < 4; n++) begin
      slot = 2 * n + n % 2;
      for (int k = 0; k < 5; k++) begin
        step(50);
        frames = u_rx.payload_frames;
        answers = exchange.answered[0].size();
        last_ack_cycle = -1;
        last_fill_cycle = -1;
        case (k)
          0: request_settled(KIND_NEW, n, n % 2, 1000, 40);
          1: request_settled(KIND_REPLACE, n, n % 2, 1001, 40);
          2: begin
            fills_before = fills;
            if (!exchange.execute_order(0, make_token(slot, model.sides[slot].live_count), 5)) begin
              fail($sformatf("the exchange holds no open order for slot %0d", slot));
            end
            waited = 0;
            while (fills == fills_before && waited < 1000) begin
              step();
              waited++;
            end
            if (fills == fills_before) fail($sformatf("no fill for the execution of slot %0d", slot));
            wait_slot(slot);
          end
          3: request_settled(KIND_CANCEL, n, n % 2);
          default: begin
            exchange.reject_percent = 100;
            request_settled(KIND_NEW, n, n % 2);
            exchange.reject_percent = 0;
          end
        endcase
        expect_alone(kinds[k], frames, answers);
        measure_answer(kinds[k], k == 2, worst[k]);
      end
    end
    foreach (kinds[k]) note($sformatf("%s: worst %0d cycles, target 12", kinds[k], worst[k]));
    exchange.reject_reason = 8'd0;
  endtask
  `OE_TEST("oe_answer_latency_each_kind", test_answer_latency_each_kind)

  // Messages of the session waiting for their verdicts
  function automatic int unsigned waiting_messages(int session);
    int unsigned total = 0;
    for (int k = 0; k < int'(model.pending[session].size()); k++) begin
      if (model.pending[session][k].request >= 0 &&
          model.requests[model.pending[session][k].request].verdict == VERDICT_WAIT)
        total++;
    end
    return total;
  endfunction

  // Back-to-back requests for the quiet sides of one session's instruments
  task automatic session_burst(input int session, input int unsigned total, output int unsigned sent);
    int unsigned tries = 0;
    int          instrument;
    int          side;
    int          slot;
    sent = 0;
    while (sent < total && tries < 400) begin
      tries++;
      instrument = 4 * $urandom_range(0, 63) + session;
      side = $urandom_range(0, 1);
      slot = 2 * instrument + side;
      if (!slot_quiet(slot)) continue;
      push_request(model.live(slot) ? ($urandom_range(0, 3) == 0 ? KIND_CANCEL : KIND_REPLACE) :
                   KIND_NEW, instrument, side, 1000 + $urandom_range(0, 500), 50);
      sent++;
    end
  endtask

  // Random traffic on the instruments of every session but one, one request a side in flight
  task automatic traffic_beside(input int unsigned total, input int excluded, input int unsigned gap_max);
    int unsigned sent = 0;
    int unsigned tries = 0;
    int          instrument;
    int          side;
    int          slot;
    while (sent < total && tries < total * 200) begin
      tries++;
      instrument = $urandom_range(0, 255);
      side = $urandom_range(0, 1);
      slot = 2 * instrument + side;
      if (instrument % 4 == excluded || !slot_quiet(slot) || u_source.pending() > 2) begin
        step();
        continue;
      end
      push_request(model.live(slot) ? ($urandom_range(0, 9) < 7 ? KIND_REPLACE : KIND_CANCEL) :
                   KIND_NEW, instrument, side, 1000 + $urandom_range(0, 500), 50 + $urandom_range(0, 99),
                   $urandom_range(0, gap_max));
      sent++;
      step();
    end
    if (sent < total) fail($sformatf("traffic sent only %0d of %0d requests", sent, total));
  endtask

  // ORDERS_OFF or ABORT of one session of four while its queued messages wait for their verdicts
  task automatic test_orders_off_waiting_verdicts();
    int          session;
    int          command;
    int unsigned waiting;
    int unsigned cuts_waiting = 0;
    int unsigned rejected = 0;
    int unsigned answered = 0;
    int unsigned owed;
    int          first_id;
    int          last_id;
    int unsigned burst_size;
    longint      target;

    // Timers before CONNECT, so that the block recovers its own lost segments
    setup_block();
    write_ok(ADDR_TICK_DIVIDER, 32'd1);
    write_ok(ADDR_RTO_INITIAL, 32'd400);
    write_ok(ADDR_RTO_MAX, 32'd3200);
    write_ok(ADDR_RETRY_LIMIT, 32'd12);
    write_ok(ADDR_PERSIST, 32'd300);
    for (int s = 0; s < 4; s++) connect(s);
    set_instruments(0, 256, 4);
    set_control(1'b1, 1'b1);

    // Lost and odd segments from the peer, slow MAC and report ports
    exchange.downlink.set_faults(3, 0, 0, 0, 0);
    exchange.odd_segment_percent = 30;
    exchange.rto_cycles = 300;
    exchange.execute_percent = 40;
    exchange.partial_percent = 100;
    u_tx.set_random(600);
    u_ack_sink.set_random(600);
    u_fill_sink.set_random(600);
    verdicts_auto = 1'b1;
    verdict_pass_permille = 800;
    verdict_late_permille = 0;
    verdict_mismatch_permille = 0;

    for (int round = 0; round < 64; round++) begin
      session = round % 4;
      command = (round / 4) % 2 == 0 ? COMMAND_ORDERS_OFF : COMMAND_ABORT;

      // Traffic on the other sessions
      verdict_delay_min = 1;
      verdict_delay_max = 20;
      fork
        traffic_beside(60, session, 2);
      join_none
      step($urandom_range(100, 300));

      // A burst on the session to cut, whose verdicts come 100 cycles after their requests. None
      // is known before the cut, so nothing of the session commits and no answer of it races the
      // cut. A reject verdict then drops the held answer of the removal, which REJECTS still counts.
      verdict_delay_min = 100;
      verdict_delay_max = 100;
      verdict_pass_permille = 600;
      first_id = int'(model.requests.size() + u_source.pending());
      session_burst(session, 24, burst_size);
      last_id = int'(model.requests.size() + u_source.pending()) - 1;
      note($sformatf("round %0d: %0d requests for session %0d", round, burst_size, session));
      while (int'(model.requests.size()) <= last_id) step();
      verdict_delay_min = 1;
      verdict_delay_max = 20;
      verdict_pass_permille = 800;

      // Cut as the first verdicts of the burst fall due, out of the queue window of its last request
      target = model.requests[first_id].cycle + 100 - longint'($urandom_range(6, 30));
      if (target < model.requests[last_id].cycle + QUEUE_WINDOW + 2)
        target = model.requests[last_id].cycle + QUEUE_WINDOW + 2;
      while (cycle < target) step();

      waiting = waiting_messages(session);
      note($sformatf("round %0d: %s of session %0d with %0d of its messages waiting for verdicts",
                     round, command == COMMAND_ABORT ? "ABORT" : "ORDERS_OFF", session, waiting));
      if (waiting > 0) cuts_waiting++;
      write_expect(session_address(session, SESSION_COMMAND), command, RESP_OKAY,
                   command == COMMAND_ABORT ? "ABORT" : "ORDERS_OFF");
      wait fork;
      note($sformatf("round %0d: traffic sent, settling", round));
      settle();

      // Open the session again
      note($sformatf("round %0d: settled, opening session %0d again", round, session));
      if (command == COMMAND_ABORT) begin
        wait_sweep(session);
        connect(session);
      end else begin
        write_expect(session_address(session, SESSION_COMMAND), COMMAND_ORDERS_ON, RESP_OKAY,
                     "ORDERS_ON");
        step(int'(QUEUE_WINDOW));
      end
    end
    exchange.downlink.set_faults(0, 0, 0, 0, 0);
    exchange.odd_segment_percent = 0;
    exchange.execute_percent = 0;
    verdicts_auto = 1'b0;
    settle();

    // Every request answered exactly once, or rejected by its verdict
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      int unsigned taken = 0;
      int unsigned refused = 0;
      foreach (model.requests[id]) begin
        if (model.requests[id].slot != slot) continue;
        taken++;
        if (model.requests[id].verdict == VERDICT_REJECT) refused++;
      end
      rejected += refused;
      answered += acks_by_slot[slot];
      owed = taken - refused;
      if (acks_by_slot[slot] != owed) begin
        fail($sformatf("slot %0d: %0d requests, %0d rejected by their verdicts, %0d acks", slot, taken,
                       refused, acks_by_slot[slot]));
      end
    end
    note($sformatf("%0d cuts met messages waiting for verdicts; %0d requests, %0d acks, %0d reject verdicts",
                   cuts_waiting, model.requests.size(), answered, rejected));
    if (cuts_waiting == 0) fail("test error: no cut met a message waiting for its verdict");
  endtask
  `OE_TEST("oe_orders_off_waiting_verdicts", test_orders_off_waiting_verdicts)

  // ORDERS_OFF or ABORT written at each beat of a firm NEW's frame, so that one lands in the cycle
  // before its last beat's first offer, where the frame may commit or abort
  task automatic test_cut_at_frame_end();
    longint      handshake;
    longint      first_beat;
    longint      written;
    longint      offered;
    int          command;
    int          ticket;
    int          slot;
    int          id;
    int          early;
    int unsigned waited;
    int unsigned next_cycle = 0;
    int unsigned committed = 0;
    logic [ 1:0] resp;
    bring_up(1, 16);
    keep_frames = 1'b1;
    for (int trial = 0; trial < 24; trial++) begin
      command = trial % 2 == 0 ? COMMAND_ORDERS_OFF : COMMAND_ABORT;
      early = 1 + (trial / 2) % 6;
      slot = 2 * (trial % 16);

      // Write the cut once the beat that many beats before the last is taken
      push_request(KIND_NEW, trial % 16, 0, 1000 + trial, 10);
      waited = 0;
      while (!(tx_valid && tx_ready && u_tx.beats_taken == NEW_FRAME_LAST_BEAT - early) &&
             waited < 500) begin
        step();
        waited++;
      end
      first_beat = u_tx.current.first_cycle;
      ticket = u_axi.write_start(session_address(0, SESSION_COMMAND), command);
      u_axi.write_wait(ticket, resp);
      if (resp != RESP_OKAY) fail($sformatf("trial %0d: cut answered %0d", trial, resp));
      written = u_axi.write_cycle_of[ticket];
      step(4);
      offered = -1;
      foreach (frames_seen[k]) if (frames_seen[k].first_cycle == first_beat) offered = frames_seen[k].last_offer_cycle;
      if (offered < 0) fail($sformatf("trial %0d: the NEW's frame never ended", trial));
      if (offered == written + 1) next_cycle++;

      // The scoreboard takes the frame's commit or abort before the flush
      id = int'(model.requests.size()) - 1;
      if (command == COMMAND_ABORT) wait_sweep(0);
      settle();
      if (model.requests[id].message == MESSAGE_COMMITTED) committed++;
      note($sformatf("trial %0d: %s taken in cycle %0d, last beat first offered in %0d, NEW %s", trial,
                     command == COMMAND_ABORT ? "ABORT" : "ORDERS_OFF", written, offered,
                     model.requests[id].message == MESSAGE_COMMITTED ? "committed" : "flushed"));

      // Open the session again and clear the side
      if (command == COMMAND_ABORT) begin
        connect(0);
      end else begin
        write_expect(session_address(0, SESSION_COMMAND), COMMAND_ORDERS_ON, RESP_OKAY, "ORDERS_ON");
        step(int'(QUEUE_WINDOW));
        if (model.live(slot)) request_settled(KIND_CANCEL, trial % 16, 0);
      end
      frames_seen.delete();
    end
    keep_frames = 1'b0;
    note($sformatf("%0d cuts in the cycle before the last beat's offer, %0d frames committed", next_cycle,
                   committed));
    if (next_cycle == 0) fail("test error: no cut was taken in the cycle before the last beat's offer");
  endtask
  `OE_TEST("oe_cut_at_frame_end", test_cut_at_frame_end)
