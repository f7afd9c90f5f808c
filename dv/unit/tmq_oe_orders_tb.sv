// Orders unit testbench

module tmq_oe_orders_tb;
  import tmq_oe_pkg::*;

  localparam int unsigned PERIOD = 10;
  localparam int unsigned BENCHES = 2;
  localparam int unsigned SLOTS = 2 ** SLOT_W;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam longint TIMEOUT = 200000;

  // A small build for most tests, and the default sizes
  localparam cfg_t SMALL = '{
      instruments: 8,
      sessions: 4,
      tx_ring_bytes: 4096,
      rx_ring_bytes: 4096,
      queue_depth: 4,
      report_depth: 8,
      verdict_depth: 4,
      software_depth: 64
  };
  localparam cfg_t CONFIGS[BENCHES] = '{SMALL, CFG_DEFAULT};
  localparam string NAMES[BENCHES] = '{"small", "default"};

  logic clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  int passed[BENCHES];
  int failed[BENCHES];
  bit done  [BENCHES];

  for (genvar b = 0; b < BENCHES; b++) begin : g_bench
    localparam cfg_t CFG = CONFIGS[b];
    localparam int unsigned INSTRUMENTS = CFG.instruments;
    localparam int unsigned SESSIONS = CFG.sessions;
    localparam int unsigned FREE_W = $clog2(CFG.queue_depth + 1);

    typedef struct {
      bit          live;
      int unsigned live_count;
      int unsigned next_count;
      flight_e     flight;
      int unsigned flight_count;
      bit          freed;
      flight_e     freed_flight;
      int unsigned freed_count;
    } model_side_t;

    typedef enum {
      EXPECT_ACK,
      EXPECT_FILL,
      EXPECT_PUSH
    } expect_e;

    // An expected report, or a request that must reach its queue or be answered SESSION_DOWN
    typedef struct {
      expect_e     kind;
      int unsigned instrument;
      side_e       side;
      ack_status_e status;
      int unsigned reason;
      int          quantity;
      int          rid;
      msg_t        message;
      int unsigned session;
      longint      taken;
      bit          rejected;
    } expect_t;

    typedef struct {
      msg_t        message;
      int unsigned session;
      int          rid;
      bit          pass;
    } queued_t;

    typedef struct {
      removal_t removal;
      int       rid;
    } removal_entry_t;

    typedef struct {
      int          rid;
      int unsigned slot;
      longint      due;
      bit          pass;
      bit          mismatch;
    } verdict_plan_t;

    // Ports
    logic                                          rst_n;
    logic                                          req_valid;
    logic                                          req_ready;
    req_t                                          req;
    logic                                          verdict_valid;
    logic                                          verdict_ready;
    verdict_t                                      verdict;
    logic                                          ack_valid;
    logic                                          ack_ready;
    ack_t                                          ack;
    logic                                          fill_valid;
    logic                                          fill_ready;
    fill_t                                         fill;
    logic                                          verdict_enable;
    logic                                          verdict_wait;
    logic                                          init_done;
    logic                                          push_valid;
    logic              [SESSION_W-1:0]             push_session;
    msg_t                                          push_msg;
    logic              [ SESSIONS-1:0][FREE_W-1:0] queue_free;
    verdict_event_t                                verdict_event;
    logic                                          removal_valid;
    logic                                          removal_ready;
    removal_t                                      removal;
    logic              [SESSION_W-1:0]             cancel_session;
    token_t                                        cancel_token;
    logic                                          cancel_queued;
    logic                                          answer_valid;
    logic                                          answer_ready;
    answer_t                                       answer;
    logic              [ SESSIONS-1:0]             orders_open;
    logic              [ SESSIONS-1:0]             sweep_request;
    logic              [ SESSIONS-1:0]             sweep_busy;
    logic                                          instrument_valid;
    logic                                          instrument_ready;
    instrument_write_t                             instrument_write;
    logic                                          instrument_done;
    logic                                          instrument_refused;
    unmatched_t                                    unmatched;
    orders_counts_t                                counts;

    // Reference model, written from the table of events
    model_side_t                                   sides                 [      SLOTS];
    bit                                            enabled               [INSTRUMENTS];
    int unsigned                                   session_of            [INSTRUMENTS];
    int unsigned                                   security_of           [INSTRUMENTS];
    expect_t                                       expected              [      SLOTS] [$];
    int                                            verdict_of            [int];
    verdict_plan_t                                 verdict_plans         [          $];
    int                                            next_rid;
    longint                                        closed_at             [   SESSIONS];
    int                                            write_outcome         [          $];

    // Send queue, decoder and exchange models
    queued_t                                       queues                [   SESSIONS] [$];
    removal_entry_t                                removals              [          $];
    answer_t                                       answers               [          $];
    req_t                                          requests              [          $];
    instrument_write_t                             writes                [          $];
    msg_t                                          pushed                [          $];
    int unsigned                                   pushed_session        [          $];
    bit                                            exchange_live         [      SLOTS];
    int unsigned                                   exchange_count        [      SLOTS];
    int unsigned                                   exchange_leaves       [      SLOTS];
    bit                                            sending;
    bit                                            verdict_hold;
    bit                                            answer_offered;
    bit                                            exchange_answers;
    int unsigned                                   execute_percent;
    int unsigned                                   ready_percent;
    int unsigned                                   answer_percent;
    int unsigned                                   verdict_pass_percent;
    int unsigned                                   verdict_delay_max;

    // Results
    longint                                        cycle;
    int                                            errors;
    int                                            reported;
    int unsigned                                   unmatched_seen;
    int unsigned                                   exchange_cancels_seen;
    int unsigned                                   mismatches_seen;
    int unsigned                                   rejects_seen          [    REASONS];
    int unsigned                                   request_takes;
    int unsigned                                   acks_seen;
    int unsigned                                   fills_seen;
    int unsigned                                   answers_taken;
    longint                                        first_take;
    longint                                        last_take;
    int unsigned                                   random_state;

    tmq_oe_orders #(
        .CFG(CFG)
    ) u_dut (
        .clk                 (clk),
        .rst_ni              (rst_n),
        .req_valid_i         (req_valid),
        .req_ready_o         (req_ready),
        .req_i               (req),
        .verdict_valid_i     (verdict_valid),
        .verdict_ready_o     (verdict_ready),
        .verdict_i           (verdict),
        .ack_valid_o         (ack_valid),
        .ack_ready_i         (ack_ready),
        .ack_o               (ack),
        .fill_valid_o        (fill_valid),
        .fill_ready_i        (fill_ready),
        .fill_o              (fill),
        .verdict_enable_i    (verdict_enable),
        .verdict_wait_o      (verdict_wait),
        .init_done_o         (init_done),
        .push_valid_o        (push_valid),
        .push_session_o      (push_session),
        .push_msg_o          (push_msg),
        .queue_free_i        (queue_free),
        .verdict_event_o     (verdict_event),
        .removal_valid_i     (removal_valid),
        .removal_ready_o     (removal_ready),
        .removal_i           (removal),
        .cancel_session_o    (cancel_session),
        .cancel_token_o      (cancel_token),
        .cancel_queued_i     (cancel_queued),
        .answer_valid_i      (answer_valid),
        .answer_ready_o      (answer_ready),
        .answer_i            (answer),
        .orders_open_i       (orders_open),
        .sweep_request_i     (sweep_request),
        .sweep_busy_o        (sweep_busy),
        .instrument_valid_i  (instrument_valid),
        .instrument_ready_o  (instrument_ready),
        .instrument_i        (instrument_write),
        .instrument_done_o   (instrument_done),
        .instrument_refused_o(instrument_refused),
        .unmatched_o         (unmatched),
        .counts_o            (counts)
    );

    // Force a side's next count through the order RAM's write port where the table sits in
    // flops, since reaching the wrap through 2^21 orders would take far too long
    bit          force_count;
    int unsigned force_instrument;
    side_e       force_side;
    int unsigned force_value;

    if (CFG.instruments * $bits(order_row_t) <= 4096) begin : g_force
      always @(negedge clk) begin
        if (force_count) begin
          order_row_t row;
          row = order_row_t'(u_dut.u_pipe.u_order_ram.g_flops.mem[force_instrument]);
          row[force_side].next_count = COUNT_W'(force_value);
          force u_dut.u_pipe.u_order_ram.we_i = 1'b1;
          force u_dut.u_pipe.u_order_ram.waddr_i = $clog2(INSTRUMENTS)'(force_instrument);
          force u_dut.u_pipe.u_order_ram.wdata_i = row;
          @(negedge clk);
          release u_dut.u_pipe.u_order_ram.we_i;
          release u_dut.u_pipe.u_order_ram.waddr_i;
          release u_dut.u_pipe.u_order_ram.wdata_i;
          force_count = 1'b0;
        end
      end
    end

    // Bench-wide helpers
    function automatic int unsigned draw();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      return random_state;
    endfunction

    function automatic bit chance(int unsigned percent);
      return draw() % 100 < percent;
    endfunction

    function automatic void fault(string message);
      errors++;
      if (reported < REPORT_LIMIT) begin
        $display("%s: cycle %0d: %s", NAMES[b], cycle, message);
      end
      reported++;
    endfunction

    function automatic int unsigned slot_of(int unsigned instrument, side_e side);
      return instrument * 2 + int'(side);
    endfunction

    function automatic bit pending(int unsigned slot);
      for (int i = 0; i < expected[slot].size(); i++) begin
        if (expected[slot][i].kind == EXPECT_PUSH) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic bit quiet(int unsigned slot);
      if (sides[slot].flight != FLIGHT_NONE || pending(slot)) return 1'b0;
      for (int i = 0; i < expected[slot].size(); i++) begin
        if (expected[slot][i].rid >= 0) return 1'b0;
      end
      return 1'b1;
    endfunction

    function automatic void expect_ack(int unsigned slot, int unsigned instrument, side_e side,
                                       ack_status_e status, int unsigned reason, int rid);
      expect_t entry;
      entry = '{
          kind: EXPECT_ACK,
          side: SIDE_BID,
          status: ACK_ACCEPTED,
          message: '0,
          default: 0
      };
      entry.kind = EXPECT_ACK;
      entry.instrument = instrument;
      entry.side = side;
      entry.status = status;
      entry.reason = reason;
      entry.rid = rid;
      if (rid >= 0 && verdict_of.exists(rid) && verdict_of[rid] == 2) return;
      expected[slot].push_back(entry);
    endfunction

    function automatic void expect_fill(int unsigned slot, int quantity);
      expect_t entry;
      entry = '{
          kind: EXPECT_ACK,
          side: SIDE_BID,
          status: ACK_ACCEPTED,
          message: '0,
          default: 0
      };
      entry.kind = EXPECT_FILL;
      entry.instrument = slot / 2;
      entry.side = side_e'(slot % 2);
      entry.quantity = quantity;
      entry.rid = -1;
      expected[slot].push_back(entry);
    endfunction

    // Request rules, in the order of the table
    function automatic void model_request(req_t request, int rid);
      int unsigned slot;
      int unsigned instrument;
      model_side_t side_row;
      expect_t     entry;
      slot = request.slot;
      instrument = request.instrument;
      if (request.kind == REQ_NONE || request.slot != {request.instrument, request.side} ||
          instrument >= INSTRUMENTS) begin
        expect_ack(slot, instrument, request.side, ACK_REJECT_OTHER, REASON_MALFORMED, rid);
        return;
      end
      side_row = sides[slot];

      // A cancel after a rejected cancel still waits for the first one's removal
      if (side_row.flight != FLIGHT_NONE && !(side_row.freed &&
          side_row.flight == side_row.freed_flight &&
          side_row.flight_count == side_row.freed_count &&
          !(side_row.freed_flight == FLIGHT_CANCEL && request.kind == REQ_CANCEL))) begin
        expect_ack(slot, instrument, request.side, ACK_REJECT_OTHER, REASON_IN_FLIGHT, rid);
      end else if (request.kind == REQ_NEW && side_row.live) begin
        expect_ack(slot, instrument, request.side, ACK_REJECT_OTHER, REASON_LIVE, rid);
      end else if (request.kind != REQ_CANCEL && !enabled[instrument]) begin
        expect_ack(slot, instrument, request.side, ACK_REJECT_OTHER, REASON_DISABLED, rid);
      end else if (request.kind != REQ_NEW && !side_row.live) begin
        expect_ack(slot, instrument, request.side, ACK_REJECT_UNKNOWN, REASON_NONE, rid);
      end else begin
        entry = '{
            kind: EXPECT_ACK,
            side: SIDE_BID,
            status: ACK_ACCEPTED,
            message: '0,
            default: 0
        };
        entry.kind = EXPECT_PUSH;
        entry.instrument = instrument;
        entry.side = request.side;
        entry.rid = rid;
        entry.session = session_of[instrument];
        entry.taken = cycle;
        entry.message = '0;
        entry.message.side = request.side;
        entry.message.slot = request.slot;
        entry.message.security = security_of[instrument];
        entry.message.price = request.price;
        entry.message.quantity = request.quantity;
        entry.message.vseq = VSEQ_W'(rid < 0 ? 0 : rid);
        if (request.kind == REQ_CANCEL) begin
          entry.message.kind = KIND_CANCEL;
          entry.message.token = {request.slot, COUNT_W'(side_row.live_count)};
          sides[slot].flight = FLIGHT_CANCEL;
          sides[slot].flight_count = side_row.live_count;
        end else begin
          entry.message.kind  = request.kind == REQ_NEW ? KIND_NEW : KIND_REPLACE;
          entry.message.token = {request.slot, COUNT_W'(side_row.next_count)};
          if (request.kind == REQ_REPLACE) begin
            entry.message.old_token = {request.slot, COUNT_W'(side_row.live_count)};
          end
          sides[slot].flight = request.kind == REQ_NEW ? FLIGHT_NEW : FLIGHT_REPLACE;
          sides[slot].flight_count = side_row.next_count;
          sides[slot].next_count = (side_row.next_count + 1) % (2 ** COUNT_W);
        end
        expected[slot].push_back(entry);
      end
    endfunction

    // Answer rules
    function automatic void model_answer(answer_t message);
      token_t      token;
      int unsigned slot;
      int unsigned instrument;
      model_side_t side_row;
      bit          matched;
      token = message.msg_type == MSG_REPLACED ? message.new_token : message.token;
      slot = token.slot;
      instrument = slot / 2;
      matched = 1'b0;
      if (instrument < INSTRUMENTS && session_of[instrument] == message.session) begin
        side_row = sides[slot];
        matched  = 1'b1;
        case (message.msg_type)
          MSG_ACCEPTED: begin
            if (side_row.flight == FLIGHT_NEW && side_row.flight_count == token.count) begin
              sides[slot].live = 1'b1;
              sides[slot].live_count = side_row.flight_count;
              sides[slot].flight = FLIGHT_NONE;
              expect_ack(slot, instrument, side_e'(slot % 2), ACK_ACCEPTED, 0, -1);
            end else matched = 1'b0;
          end
          MSG_REPLACED: begin
            if (side_row.flight == FLIGHT_REPLACE && side_row.flight_count == token.count) begin
              sides[slot].live_count = side_row.flight_count;
              sides[slot].flight = FLIGHT_NONE;
              expect_ack(slot, instrument, side_e'(slot % 2), ACK_ACCEPTED, 0, -1);
            end else matched = 1'b0;
          end
          MSG_CANCELED: begin
            if (side_row.live && side_row.live_count == token.count) begin
              sides[slot].live = 1'b0;
              if (side_row.flight == FLIGHT_CANCEL && !cancel_unsent(message.session, token)) begin
                sides[slot].flight = FLIGHT_NONE;
                expect_ack(slot, instrument, side_e'(slot % 2), ACK_ACCEPTED, 0, -1);
              end else begin
                exchange_cancels_seen++;
              end
            end else matched = 1'b0;
          end
          MSG_REJECTED: begin
            if (side_row.flight != FLIGHT_NONE && side_row.flight_count == token.count) begin
              sides[slot].flight = FLIGHT_NONE;
              if (message.reason == EXCHANGE_UNKNOWN_ORDER) begin
                if (side_row.flight != FLIGHT_NEW) sides[slot].live = 1'b0;
                expect_ack(slot, instrument, side_e'(slot % 2), ACK_REJECT_UNKNOWN, 0, -1);
              end else begin
                expect_ack(slot, instrument, side_e'(slot % 2), ACK_REJECT_OTHER,
                           'h80 | (message.reason & 'h7f), -1);
              end
            end else matched = 1'b0;
          end
          MSG_EXECUTED: begin
            expect_fill(slot, slot % 2 == 0 ? int'(message.quantity) : -int'(message.quantity));
            if (side_row.live && side_row.live_count == token.count && message.leaves == 0) begin
              sides[slot].live = 1'b0;
            end
          end
          default: matched = 1'b0;
        endcase
      end
      if (!matched) begin
        unmatched_seen++;
      end
    endfunction

    // A CANCEL that the exchange has not been sent: in a queue, removed with its event not yet
    // taken, or taken and not yet pushed
    function automatic bit cancel_queued_in(int unsigned session, token_t token);
      if (session >= SESSIONS) return 1'b0;
      for (int i = 0; i < queues[session].size(); i++) begin
        if (queues[session][i].message.kind == KIND_CANCEL &&
            queues[session][i].message.token == token) begin
          return 1'b1;
        end
      end
      for (int i = 0; i < removals.size(); i++) begin
        if (removals[i].removal.session == SESSION_W'(session) &&
            removals[i].removal.message.kind == KIND_CANCEL &&
            removals[i].removal.message.token == token) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function automatic bit cancel_unsent(int unsigned session, token_t token);
      if (cancel_queued_in(session, token)) return 1'b1;
      if (token.slot >= SLOTS) return 1'b0;
      for (int i = 0; i < expected[token.slot].size(); i++) begin
        if (expected[token.slot][i].kind == EXPECT_PUSH &&
            expected[token.slot][i].message.kind == KIND_CANCEL &&
            expected[token.slot][i].message.token == token) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function automatic flight_e flight_of(msg_kind_e kind);
      case (kind)
        KIND_NEW: return FLIGHT_NEW;
        KIND_REPLACE: return FLIGHT_REPLACE;
        KIND_CANCEL: return FLIGHT_CANCEL;
        default: return FLIGHT_NONE;
      endcase
    endfunction

    // Removal rules
    function automatic void model_removal(removal_t entry, int rid);
      int unsigned slot;
      slot = entry.message.slot;
      if (sides[slot].flight == flight_of(
              entry.message.kind
          ) && sides[slot].flight_count == entry.message.token.count) begin
        sides[slot].flight = FLIGHT_NONE;
      end
      if (sides[slot].freed && sides[slot].freed_flight == flight_of(entry.message.kind) &&
          sides[slot].freed_count == entry.message.token.count) begin
        sides[slot].freed = 1'b0;
      end
      if (entry.answer != REASON_NONE) begin
        expect_ack(slot, slot / 2, side_e'(slot % 2), ACK_REJECT_OTHER, entry.answer, rid);
      end
    endfunction

    // Instrument write rules
    function automatic void model_write(instrument_write_t write);
      int unsigned instrument;
      bit          busy;
      bit          refused;
      instrument = write.instrument;
      busy = 1'b0;
      for (int side = 0; side < 2; side++) begin
        busy |= sides[instrument*2+side].live || sides[instrument*2+side].flight != FLIGHT_NONE;
      end
      refused = busy && (write.record.session != session_of[instrument] ||
                         write.record.security != security_of[instrument]);
      if (!refused) begin
        enabled[instrument] = write.record.enabled;
        session_of[instrument] = write.record.session;
        security_of[instrument] = write.record.security;
      end
      write_outcome.push_back(refused);
    endfunction

    // Sweep rules, run whole at the request since the tests keep the session quiet meanwhile
    function automatic void model_sweep(int unsigned session);
      for (int unsigned instrument = 0; instrument < INSTRUMENTS; instrument++) begin
        if (session_of[instrument] != session) continue;
        for (int side = 0; side < 2; side++) begin
          int unsigned slot;
          slot = instrument * 2 + side;
          if (sides[slot].flight != FLIGHT_NONE) begin
            sides[slot].flight = FLIGHT_NONE;
            expect_ack(slot, instrument, side_e'(side), ACK_REJECT_OTHER, REASON_SESSION_LOST, -1);
          end
          sides[slot].live = 1'b0;
        end
      end
    endfunction

    // A verdict settles its request's held answers and its unpushed message
    function automatic void model_verdict(int rid, bit pass);
      verdict_of[rid] = pass ? 1 : 2;
      if (pass) return;

      // A reject of a queued message frees its side for every request taken from now on
      for (int s = 0; s < int'(SESSIONS); s++) begin
        for (int i = 0; i < queues[s].size(); i++) begin
          if (queues[s][i].rid == rid) begin
            int unsigned slot;
            slot = queues[s][i].message.slot;
            sides[slot].freed = 1'b1;
            sides[slot].freed_flight = flight_of(queues[s][i].message.kind);
            sides[slot].freed_count = queues[s][i].message.token.count;
          end
        end
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        for (int i = expected[slot].size() - 1; i >= 0; i--) begin
          if (expected[slot][i].rid == rid) begin
            if (expected[slot][i].kind == EXPECT_PUSH) begin
              expected[slot][i].rejected = 1'b1;
            end else begin
              expected[slot].delete(i);
            end
          end
        end
      end
    endfunction

    // Take a request whose message was never queued back out of flight; its count stays taken
    function automatic void revert(int unsigned slot);
      sides[slot].flight = FLIGHT_NONE;
    endfunction

    // Compare a report with the oldest one expected for its side
    function automatic void check_report(bit is_fill, int unsigned slot, int unsigned instrument,
                                         side_e side, ack_status_e status, int unsigned reason,
                                         int quantity);
      expect_t entry;
      if (expected[slot].size() == 0) begin
        fault($sformatf(
              "unexpected %s for slot %0d (status %0d reason %0d)",
              is_fill ? "fill" : "ack",
              slot,
              status,
              reason
              ));
        return;
      end
      entry = expected[slot][0];
      if (entry.kind == EXPECT_PUSH) begin
        if (!is_fill && status == ACK_REJECT_OTHER && reason == REASON_SESSION_DOWN &&
            (orders_open[entry.session] == 1'b0 || closed_at[entry.session] >= entry.taken)) begin
          if (entry.rid >= 0 && (!verdict_of.exists(entry.rid) || verdict_of[entry.rid] != 1)) begin
            fault($sformatf("SESSION_DOWN for slot %0d left before its verdict", slot));
          end
          revert(slot);
          void'(expected[slot].pop_front());
        end else begin
          fault($sformatf(
                "%s for slot %0d (status %0d reason %0d) while its request waits",
                is_fill ? "fill" : "ack",
                slot,
                status,
                reason
                ));
        end
        return;
      end
      void'(expected[slot].pop_front());
      if (is_fill != (entry.kind == EXPECT_FILL) || instrument != entry.instrument ||
          side != entry.side || (!is_fill && (status != entry.status ||
          reason != entry.reason)) || (is_fill && quantity != entry.quantity)) begin
        fault($sformatf(
              {
                "slot %0d: got %s status %0d reason %0d quantity %0d, expected %s ",
                "status %0d reason %0d quantity %0d"
              },
              slot,
              is_fill ? "fill" : "ack",
              status,
              reason,
              quantity,
              entry.kind == EXPECT_FILL ? "fill" : "ack",
              entry.status,
              entry.reason,
              entry.quantity
              ));
      end
      if (entry.rid >= 0 && (!verdict_of.exists(entry.rid) || verdict_of[entry.rid] != 1)) begin
        fault($sformatf("held answer for slot %0d left before its pass verdict", slot));
      end
    endfunction

    // Compare a queue write with the request that it belongs to
    function automatic void check_push(msg_t message, int unsigned session);
      int unsigned slot;
      int          index;
      expect_t     entry;
      slot  = message.slot;
      index = -1;
      for (int i = 0; i < expected[slot].size(); i++) begin
        if (index < 0 && expected[slot][i].kind == EXPECT_PUSH) index = i;
      end
      if (index < 0) begin
        fault($sformatf("push for slot %0d with no request waiting", slot));
        return;
      end
      entry = expected[slot][index];
      expected[slot].delete(index);
      if (entry.rid < 0) entry.message.vseq = message.vseq;
      entry.message.verdict = (entry.rid < 0 || (verdict_of.exists(entry.rid) && verdict_of[
                                                 entry.rid] == 1)) ? VERDICT_PASS : VERDICT_WAIT;
      if (message !== entry.message || session != entry.session) begin
        fault($sformatf(
              "push for slot %0d session %0d: %p, expected session %0d %p",
              slot,
              session,
              message,
              entry.session,
              entry.message
              ));
      end
      if (!orders_open[session]) begin
        fault($sformatf("push for slot %0d on a closed session", slot));
      end
      if (entry.rid >= 0 && verdict_of.exists(entry.rid) && verdict_of[entry.rid] == 2) begin
        fault($sformatf("push for slot %0d after its reject verdict", slot));
      end
      queues[session].push_back('{message: message, session: session, rid: entry.rid,
                                pass: message.verdict == VERDICT_PASS});
      pushed.push_back(message);
      pushed_session.push_back(session);
    endfunction

    // Give up on a rejected request once its queue write is overdue
    function automatic void expire();
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        for (int i = expected[slot].size() - 1; i >= 0; i--) begin
          if (expected[slot][i].kind == EXPECT_PUSH && expected[slot][i].rejected &&
              cycle > expected[slot][i].taken + LATENCY_LIMIT) begin
            revert(slot);
            expected[slot].delete(i);
          end
        end
      end
    endfunction

    // Send queue: verdict broadcast
    function automatic void queue_verdict(verdict_event_t event_in);
      for (int s = 0; s < int'(SESSIONS); s++) begin
        for (int i = queues[s].size() - 1; i >= 0; i--) begin
          if (queues[s][i].rid >= 0 && !queues[s][i].pass &&
              VSEQ_W'(queues[s][i].rid) == event_in.vseq) begin
            if (event_in.pass) begin
              queues[s][i].pass = 1'b1;
            end else begin
              removals.push_back(make_removal(queues[s][i], REASON_NONE));
              queues[s].delete(i);
            end
          end
        end
      end
    endfunction

    function automatic removal_entry_t make_removal(queued_t entry, reason_e reason);
      removal_entry_t result;
      result.removal = '0;
      result.removal.session = SESSION_W'(entry.session);
      result.removal.answer = reason;
      result.removal.message.slot = entry.message.slot;
      result.removal.message.kind = entry.message.kind;
      result.removal.message.token = entry.message.token;
      result.removal.message.verdict = entry.pass ? VERDICT_PASS : VERDICT_WAIT;
      result.removal.message.vseq = entry.message.vseq;
      result.rid = entry.rid;
      return result;
    endfunction

    // Send queue: orders-off or loss removes every queued order message
    function automatic void queue_flush(int unsigned session, reason_e reason);
      for (int i = 0; i < queues[session].size(); i++) begin
        removals.push_back(make_removal(queues[session][i], reason));
      end
      queues[session].delete();
    endfunction

    function automatic answer_t make_answer(int unsigned session, logic [7:0] msg_type,
                                            token_t token, token_t new_token, int reason,
                                            int unsigned quantity, int unsigned leaves);
      answer_t result;
      result = '0;
      result.session = SESSION_W'(session);
      result.msg_type = msg_type;
      result.token = token;
      result.new_token = new_token;
      result.reason = 8'(reason);
      result.quantity = quantity;
      result.price = 32'd100;
      result.leaves = leaves;
      return result;
    endfunction

    // Exchange: answer a committed message
    function automatic void exchange(msg_t message, int unsigned session);
      int unsigned slot;
      slot = message.slot;
      case (message.kind)
        KIND_NEW: begin
          if (chance(90)) begin
            exchange_live[slot]   = 1'b1;
            exchange_count[slot]  = message.token.count;
            exchange_leaves[slot] = message.quantity;
            answers.push_back(make_answer(session, MSG_ACCEPTED, message.token, '0, 0, 0, 0));
          end else begin
            answers.push_back(make_answer(session, MSG_REJECTED, message.token, '0, 5, 0, 0));
          end
        end
        KIND_REPLACE: begin
          if (exchange_live[slot] && exchange_count[slot] == message.old_token.count) begin
            exchange_count[slot]  = message.token.count;
            exchange_leaves[slot] = message.quantity;
            answers.push_back(make_answer(
                              session, MSG_REPLACED, message.old_token, message.token, 0, 0, 0));
          end else begin
            answers.push_back(make_answer(session, MSG_REJECTED, message.token, '0, 1, 0, 0));
          end
        end
        KIND_CANCEL: begin
          if (exchange_live[slot] && exchange_count[slot] == message.token.count) begin
            exchange_live[slot] = 1'b0;
            answers.push_back(make_answer(session, MSG_CANCELED, message.token, '0, 0, 0, 0));
          end else begin
            answers.push_back(make_answer(session, MSG_REJECTED, message.token, '0, 1, 0, 0));
          end
        end
        default: begin
        end
      endcase
    endfunction

    // Exchange: trade or cancel a resting order of its own accord
    function automatic void exchange_event();
      int unsigned slot;
      int unsigned quantity;
      slot = draw() % (INSTRUMENTS * 2);
      if (!exchange_live[slot]) return;
      if (chance(10)) begin
        exchange_live[slot] = 1'b0;
        answers.push_back(make_answer(
                          session_of[slot/2],
                          MSG_CANCELED,
                          {
                            SLOT_W'(slot), COUNT_W'(exchange_count[slot])
                          },
                          '0,
                          0,
                          0,
                          0
                          ));
        return;
      end
      quantity = 1 + draw() % exchange_leaves[slot];
      exchange_leaves[slot] -= quantity;
      if (exchange_leaves[slot] == 0) exchange_live[slot] = 1'b0;
      answers.push_back(make_answer(
                        session_of[slot/2],
                        MSG_EXECUTED,
                        {
                          SLOT_W'(slot), COUNT_W'(exchange_count[slot])
                        },
                        '0,
                        0,
                        quantity,
                        exchange_leaves[slot]
                        ));
    endfunction

    // Watch every port at the edge, in the order the unit works
    function automatic void watch();
      cycle++;

      if (push_valid) check_push(push_msg, push_session);

      if (verdict_valid && verdict_ready) begin
        verdict_plan_t plan;
        plan = verdict_plans.pop_front();
        mismatches_seen += plan.mismatch;
        model_verdict(plan.rid, plan.pass && !plan.mismatch);
      end

      if (answer_valid && answer_ready) begin
        model_answer(answer);
        answers_taken++;
        void'(answers.pop_front());
        answer_offered = 1'b0;
      end
      if (removal_valid && removal_ready) begin
        model_removal(removals[0].removal, removals[0].rid);
        void'(removals.pop_front());
      end
      if (instrument_valid && instrument_ready) begin
        model_write(writes.pop_front());
      end
      if (req_valid && req_ready) begin
        int rid;
        rid = -1;
        if (verdict_enable) begin
          verdict_plan_t plan;
          rid = next_rid++;
          plan.rid = rid;
          plan.slot = req.slot;
          plan.pass = chance(verdict_pass_percent);
          plan.mismatch = 1'b0;
          plan.due = cycle + draw() % (verdict_delay_max + 1);
          verdict_plans.push_back(plan);
        end
        model_request(req, rid);
        void'(requests.pop_front());
        request_takes++;
        if (request_takes == 1) first_take = cycle;
        last_take = cycle;
      end

      if (ack_valid && ack_ready) begin
        acks_seen++;
        check_report(1'b0, ack.slot, ack.instrument, ack.side, ack.status, ack.reason, 0);
      end
      if (fill_valid && fill_ready) begin
        fills_seen++;
        check_report(1'b1, slot_of(fill.instrument, fill.side), fill.instrument, fill.side,
                     ACK_ACCEPTED, 0, fill.quantity);
      end

      if (verdict_event.valid) queue_verdict(verdict_event);

      if (instrument_done) begin
        if (write_outcome.size() == 0) begin
          fault("instrument write answered that was never taken");
        end else if (instrument_refused !== 1'(write_outcome.pop_front())) begin
          fault(
              $sformatf(
              "instrument write %s, expected otherwise", instrument_refused ? "refused" : "accepted"
              ));
        end
      end

      if (counts.unmatched) unmatched_seen--;
      if (counts.exchange_cancel) exchange_cancels_seen--;
      if (counts.verdict_mismatch) mismatches_seen--;
      for (int r = 0; r < REASONS; r++) rejects_seen[r] += counts.rejects[r];
      if (unmatched.valid !== (counts.unmatched || counts.exchange_cancel)) begin
        fault("unmatched information out of step with its counts");
      end

      expire();
    endfunction

    always @(posedge clk) begin
      if (rst_n) watch();
    end

    // Drive the ports between edges
    always @(negedge clk) begin
      if (!rst_n) begin
        req_valid <= 1'b0;
        verdict_valid <= 1'b0;
        answer_valid <= 1'b0;
        removal_valid <= 1'b0;
        instrument_valid <= 1'b0;
        cancel_queued <= 1'b0;
      end else begin
        req_valid <= requests.size() != 0;
        if (requests.size() != 0) req <= requests[0];
        instrument_valid <= writes.size() != 0;
        if (writes.size() != 0) instrument_write <= writes[0];
        removal_valid <= removals.size() != 0;
        if (removals.size() != 0) removal <= removals[0].removal;
        if (!answer_offered && answers.size() != 0 && chance(answer_percent)) begin
          answer_offered = 1'b1;
        end
        answer_valid <= answer_offered;
        if (answers.size() != 0) answer <= answers[0];
        if (!verdict_hold && verdict_plans.size() != 0 && verdict_plans[0].due <= cycle) begin
          verdict_valid <= 1'b1;
          verdict.reserved <= '0;
          verdict.pass <= verdict_plans[0].pass;
          verdict.slot <= SLOT_W'(verdict_plans[0].mismatch ? verdict_plans[0].slot ^ 1 :
                                  verdict_plans[0].slot);
        end else begin
          verdict_valid <= 1'b0;
        end
        ack_ready  <= chance(ready_percent);
        fill_ready <= chance(ready_percent);
        for (int s = 0; s < int'(SESSIONS); s++) begin
          queue_free[s] <= FREE_W'(CFG.queue_depth - queues[s].size());
        end

        // Commit firm messages at the head of each queue
        if (sending) begin
          for (int s = 0; s < int'(SESSIONS); s++) begin
            if (queues[s].size() != 0 && queues[s][0].pass && chance(60)) begin
              queued_t head;
              head = queues[s].pop_front();
              if (exchange_answers) exchange(head.message, s);
            end
          end
        end
        if (exchange_answers && chance(execute_percent)) exchange_event();

        // Look the offered answer's token up as the send queues would
        cancel_queued <= answers.size() != 0 &&
            cancel_queued_in(answers[0].session, answers[0].token);
      end
    end

    // Wait for the edge after the given number of cycles
    task automatic cycles(int unsigned count);
      repeat (count) @(posedge clk);
    endtask

    // Wait until every driver queue is empty and every expected report has left
    task automatic settle(int unsigned limit = 4000);
      int unsigned waited;
      waited = 0;
      forever begin
        bit busy;
        busy = requests.size() != 0 || writes.size() != 0 || answers.size() != 0 ||
            removals.size() != 0 || verdict_plans.size() != 0 || write_outcome.size() != 0;
        for (int unsigned slot = 0; slot < SLOTS && !busy; slot++) begin
          busy = expected[slot].size() != 0;
        end
        if (sending) begin
          for (int s = 0; s < int'(SESSIONS); s++) begin
            for (int i = 0; i < queues[s].size(); i++) busy |= queues[s][i].pass;
          end
        end
        if (!busy) break;
        if (waited++ > limit) begin
          for (int unsigned slot = 0; slot < SLOTS; slot++) begin
            if (expected[slot].size() != 0) begin
              fault($sformatf(
                    "slot %0d still expects %0d reports, the first of kind %0d",
                    slot,
                    expected[slot].size(),
                    expected[slot][0].kind
                    ));
            end
          end
          fault($sformatf(
                {
                  "not settled: %0d requests %0d writes %0d answers %0d removals ",
                  "%0d verdicts %0d write outcomes"
                },
                requests.size(),
                writes.size(),
                answers.size(),
                removals.size(),
                verdict_plans.size(),
                write_outcome.size()
                ));
          break;
        end
        cycles(1);
      end
      cycles(12);
    endtask

    // Directed stimulus
    task automatic request(req_kind_e kind, int unsigned instrument, side_e side,
                           int unsigned price = 100, int unsigned quantity = 10);
      req_t entry;
      entry = '0;
      entry.kind = kind;
      entry.side = side;
      entry.instrument = INSTR_W'(instrument);
      entry.slot = {INSTR_W'(instrument), side};
      entry.price = price;
      entry.quantity = quantity;
      requests.push_back(entry);
    endtask

    task automatic write_instrument(int unsigned index, bit enable, int unsigned session,
                                    int unsigned security);
      writes.push_back(
          '{instrument: INSTR_W'(index),
          record: '{enabled: enable, session: SESSION_W'(session), security: security}});
    endtask

    task automatic reply(logic [7:0] msg_type, int unsigned instrument, side_e side, int count,
                         int reason = 0, int unsigned quantity = 0, int unsigned leaves = 0,
                         int new_count = 0, int session = -1);
      token_t token;
      token_t new_token;
      token = {SLOT_W'(slot_of(instrument, side)), COUNT_W'(count)};
      new_token = {SLOT_W'(slot_of(instrument, side)), COUNT_W'(new_count)};
      answers.push_back(make_answer(
                        session < 0 ? session_of[instrument] : session,
                        msg_type,
                        token,
                        new_token,
                        reason,
                        quantity,
                        leaves
                        ));
    endtask

    // Send every firm message of a session to the exchange model without answers
    task automatic commit_queue(int unsigned session);
      for (int i = queues[session].size() - 1; i >= 0; i--) begin
        if (queues[session][i].pass) queues[session].delete(i);
      end
    endtask

    function automatic int last_push_kind(int unsigned slot);
      for (int i = pushed.size() - 1; i >= 0; i--) begin
        if (pushed[i].slot == slot) return pushed[i].kind;
      end
      return -1;
    endfunction

    function automatic int unsigned pushes_for(int unsigned slot);
      int unsigned count;
      count = 0;
      foreach (pushed[i]) count += pushed[i].slot == slot;
      return count;
    endfunction

    task automatic check(bit condition, string message);
      if (!condition) fault(message);
    endtask

    task automatic run(string name, int unsigned seed = 1);
      int errors_before;
      errors_before = errors;
      $display("%s: %s", NAMES[b], name);
      random_state = seed * 32'h9e37_79b1 + 1;
      case (name)
        "reset sweep": test_reset_sweep();
        "setup": begin
          test_setup();
          settle(INSTRUMENTS * 8);
        end
        "new, replace, cancel": test_lifecycle();
        "O1 back-to-back sides": test_back_to_back();
        "immediate rejects": test_rejects();
        "answer kinds": test_answers();
        "executions": test_executions();
        "unmatched answers": test_unmatched();
        "O4 instrument write in flight": test_write_in_flight();
        "O9 token wrap": test_token_wrap();
        "O11 verdict wait status": test_verdict_wait();
        "held answers": test_held();
        "verdict timing": test_verdict_timing();
        "orders-off flush": test_orders_off();
        "own cancel of a queued cancel": test_own_cancel_queued();
        "rejects of dropped answers": test_reject_counts();
        "session-loss sweep": test_loss();
        "O6 request rate": test_rate();
        "random": test_random(seed);
        default: fault($sformatf("no test named %s", name));
      endcase
      settle();
      if (errors == errors_before) begin
        passed[b]++;
        $display("%s: %s passed", NAMES[b], name);
      end else begin
        failed[b]++;
        $display("%s: %s FAILED with %0d errors", NAMES[b], name, errors - errors_before);
      end
    endtask

    // O10: nothing is taken while the reset sweep writes the tables
    task automatic test_reset_sweep();
      int unsigned open_cycles;
      @(negedge clk);
      rst_n = 1'b0;
      cycles(2);
      @(negedge clk);
      rst_n = 1'b1;
      write_instrument(0, 1, 0, 'h100);
      request(REQ_NEW, 0, SIDE_BID);
      answers.push_back(make_answer(0, MSG_ACCEPTED, '0, '0, 0, 0, 0));
      open_cycles = 0;
      forever begin
        @(negedge clk);
        if (init_done) break;
        open_cycles++;
        check(!instrument_ready && !req_ready && !answer_ready && !removal_ready && !verdict_ready,
              "port ready during the reset sweep");
      end
      check(open_cycles >= INSTRUMENTS - 1, $sformatf(
            "reset sweep ended after %0d cycles", open_cycles));
      $display("%s: reset sweep took %0d cycles, write taken after it", NAMES[b], open_cycles);
    endtask

    // Instruments on sessions in turn, all enabled
    task automatic test_setup();
      for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
        write_instrument(i, 1, i % SESSIONS, 'h1000 + i);
      end
    endtask

    task automatic test_lifecycle();
      request(REQ_NEW, 1, SIDE_BID, 100, 5);
      settle();
      commit_queue(session_of[1]);
      reply(MSG_ACCEPTED, 1, SIDE_BID, sides[2].flight_count);
      request(REQ_REPLACE, 1, SIDE_BID, 101, 6);
      settle();
      check(last_push_kind(2) == KIND_REPLACE, "replace not queued");
      reply(MSG_REPLACED, 1, SIDE_BID, sides[2].live_count, 0, 0, 0, sides[2].flight_count);
      request(REQ_CANCEL, 1, SIDE_BID);
      settle();
      check(last_push_kind(2) == KIND_CANCEL, "cancel not queued");
      commit_queue(session_of[1]);
      reply(MSG_CANCELED, 1, SIDE_BID, sides[2].live_count);
      settle();
      check(!sides[2].live && quiet(2), "side still live or in flight after its cancel");
    endtask

    // O1: both sides of one instrument back to back, then the bid's cancel goes
    task automatic test_back_to_back();
      int unsigned bid;
      int unsigned ask;
      bid = slot_of(3, SIDE_BID);
      ask = slot_of(3, SIDE_ASK);
      request(REQ_NEW, 3, SIDE_BID);
      request(REQ_NEW, 3, SIDE_ASK);
      settle();
      check(pushes_for(bid) == 1 && pushes_for(ask) == 1, "both news not queued");
      commit_queue(session_of[3]);
      reply(MSG_ACCEPTED, 3, SIDE_BID, sides[bid].flight_count);
      reply(MSG_ACCEPTED, 3, SIDE_ASK, sides[ask].flight_count);
      settle();
      request(REQ_CANCEL, 3, SIDE_BID);
      request(REQ_CANCEL, 3, SIDE_ASK);
      settle();
      check(last_push_kind(bid) == KIND_CANCEL && last_push_kind(ask) == KIND_CANCEL,
            "cancels not queued after back-to-back news");
      commit_queue(session_of[3]);
      reply(MSG_CANCELED, 3, SIDE_BID, sides[bid].live_count);
      reply(MSG_CANCELED, 3, SIDE_ASK, sides[ask].live_count);
    endtask

    // MALFORMED, IN_FLIGHT, LIVE (O8), DISABLED and unknown order
    task automatic test_rejects();
      req_t bad;
      int unsigned rejects_before[REASONS];
      rejects_before = rejects_seen;
      bad = '0;
      bad.kind = REQ_NONE;
      bad.instrument = 2;
      bad.slot = {INSTR_W'(2), SIDE_BID};
      requests.push_back(bad);
      bad.kind = REQ_NEW;
      bad.slot = {INSTR_W'(5), SIDE_ASK};
      requests.push_back(bad);
      bad.instrument = INSTR_W'(INSTRUMENTS);
      bad.slot = {INSTR_W'(INSTRUMENTS), SIDE_BID};
      requests.push_back(bad);
      request(REQ_REPLACE, 2, SIDE_ASK);
      request(REQ_CANCEL, 2, SIDE_ASK);
      request(REQ_NEW, 2, SIDE_ASK);
      request(REQ_NEW, 2, SIDE_ASK);
      settle();
      commit_queue(session_of[2]);
      reply(MSG_ACCEPTED, 2, SIDE_ASK, sides[5].flight_count);
      request(REQ_NEW, 2, SIDE_ASK);
      write_instrument(2, 0, session_of[2], security_of[2]);
      request(REQ_NEW, 2, SIDE_BID);
      request(REQ_REPLACE, 2, SIDE_ASK);
      request(REQ_CANCEL, 2, SIDE_ASK);
      settle();
      check(last_push_kind(5) == KIND_CANCEL, "cancel of a disabled instrument not queued");
      commit_queue(session_of[2]);
      reply(MSG_CANCELED, 2, SIDE_ASK, sides[5].live_count);
      write_instrument(2, 1, session_of[2], security_of[2]);
      settle();
      check(rejects_seen[0] - rejects_before[0] == 3, "MALFORMED count");
      check(rejects_seen[1] - rejects_before[1] == 1, "IN_FLIGHT count");
      check(rejects_seen[2] - rejects_before[2] == 1, "LIVE count");
      check(rejects_seen[3] - rejects_before[3] == 2, "DISABLED count");
    endtask

    // Every exchange answer kind with its ack status
    task automatic test_answers();
      int unsigned slot;
      slot = slot_of(4, SIDE_ASK);
      request(REQ_NEW, 4, SIDE_ASK);
      settle();
      commit_queue(session_of[4]);
      reply(MSG_REJECTED, 4, SIDE_ASK, sides[slot].flight_count, 1);
      request(REQ_NEW, 4, SIDE_ASK);
      settle();
      commit_queue(session_of[4]);
      reply(MSG_REJECTED, 4, SIDE_ASK, sides[slot].flight_count, 'h95);
      request(REQ_NEW, 4, SIDE_ASK);
      settle();
      commit_queue(session_of[4]);
      reply(MSG_ACCEPTED, 4, SIDE_ASK, sides[slot].flight_count);
      request(REQ_REPLACE, 4, SIDE_ASK);
      settle();
      commit_queue(session_of[4]);
      reply(MSG_REJECTED, 4, SIDE_ASK, sides[slot].flight_count, 7);
      request(REQ_REPLACE, 4, SIDE_ASK);
      settle();
      commit_queue(session_of[4]);
      reply(MSG_REJECTED, 4, SIDE_ASK, sides[slot].flight_count, 1);
      settle();
      check(!sides[slot].live, "side live after a replace rejected as unknown");
      request(REQ_NEW, 4, SIDE_ASK);
      settle();
      commit_queue(session_of[4]);
      reply(MSG_ACCEPTED, 4, SIDE_ASK, sides[slot].flight_count);
      request(REQ_CANCEL, 4, SIDE_ASK);
      settle();
      commit_queue(session_of[4]);
      reply(MSG_REJECTED, 4, SIDE_ASK, sides[slot].flight_count, 1);
      settle();
      check(!sides[slot].live, "side live after a cancel rejected as unknown");
    endtask

    // Fills, EXECUTED to zero then a cancel, the old token after a replace, the exchange's cancel
    task automatic test_executions();
      int unsigned bid;
      int unsigned ask;
      int unsigned old_count;
      int unsigned cancels_before;
      bid = slot_of(6, SIDE_BID);
      ask = slot_of(6, SIDE_ASK);
      request(REQ_NEW, 6, SIDE_BID, 100, 10);
      request(REQ_NEW, 6, SIDE_ASK, 101, 10);
      settle();
      commit_queue(session_of[6]);
      reply(MSG_ACCEPTED, 6, SIDE_BID, sides[bid].flight_count);
      reply(MSG_ACCEPTED, 6, SIDE_ASK, sides[ask].flight_count);
      reply(MSG_EXECUTED, 6, SIDE_BID, sides[bid].flight_count, 0, 4, 6);
      reply(MSG_EXECUTED, 6, SIDE_ASK, sides[ask].flight_count, 0, 3, 7);
      reply(MSG_EXECUTED, 6, SIDE_BID, sides[bid].flight_count, 0, 6, 0);
      settle();
      check(!sides[bid].live && sides[ask].live, "live flags after executions");
      request(REQ_CANCEL, 6, SIDE_BID);
      request(REQ_REPLACE, 6, SIDE_ASK, 102, 8);
      settle();
      check(pushes_for(bid) == 1, "cancel of an executed order was queued");
      old_count = sides[ask].live_count;
      commit_queue(session_of[6]);
      reply(MSG_REPLACED, 6, SIDE_ASK, old_count, 0, 0, 0, sides[ask].flight_count);
      reply(MSG_EXECUTED, 6, SIDE_ASK, old_count, 0, 2, 0);
      settle();
      check(sides[ask].live, "execution of the old token ended the replaced order");
      cancels_before = exchange_cancels_seen;
      reply(MSG_CANCELED, 6, SIDE_ASK, sides[ask].live_count);
      settle();
      check(!sides[ask].live, "exchange's own cancel left the side live");
      check(exchange_cancels_seen == cancels_before, "exchange cancel not counted");
      request(REQ_NEW, 6, SIDE_ASK);
      settle();
      commit_queue(session_of[6]);
      reply(MSG_ACCEPTED, 6, SIDE_ASK, sides[ask].flight_count);
      reply(MSG_EXECUTED, 6, SIDE_ASK, sides[ask].flight_count, 0, 10, 0);
    endtask

    task automatic test_unmatched();
      int unsigned bid;
      bid = slot_of(7, SIDE_BID);
      request(REQ_NEW, 7, SIDE_BID);
      settle();
      commit_queue(session_of[7]);
      reply(MSG_ACCEPTED, 7, SIDE_BID, sides[bid].flight_count + 1);
      reply(MSG_ACCEPTED, 7, SIDE_BID, sides[bid].flight_count, 0, 0, 0, 0,
            (session_of[7] + 1) % SESSIONS);
      reply(MSG_EXECUTED, 7, SIDE_BID, 0, 0, 1, 0, 0, (session_of[7] + 1) % SESSIONS);
      reply(MSG_HEARTBEAT, 7, SIDE_BID, 0);
      answers.push_back(make_answer(
                        0, MSG_ACCEPTED, {SLOT_W'(2 * INSTRUMENTS), COUNT_W'(0)}, '0, 0, 0, 0));
      reply(MSG_CANCELED, 7, SIDE_ASK, 0);
      reply(MSG_REPLACED, 7, SIDE_BID, 0, 0, 0, 0, sides[bid].flight_count);
      reply(MSG_ACCEPTED, 7, SIDE_BID, sides[bid].flight_count);
      settle();
      check(unmatched_seen == 0, $sformatf("unmatched information off by %0d", unmatched_seen));
      request(REQ_CANCEL, 7, SIDE_BID);
      settle();
      commit_queue(session_of[7]);
      reply(MSG_CANCELED, 7, SIDE_BID, sides[bid].live_count);
    endtask

    // O4: a write moving an instrument, issued the cycle after a new for it, is refused
    task automatic test_write_in_flight();
      int unsigned slot;
      int unsigned moved;
      slot  = slot_of(5, SIDE_BID);
      moved = (session_of[5] + 1) % SESSIONS;
      request(REQ_NEW, 5, SIDE_BID);
      wait (requests.size() == 0);
      write_instrument(5, 1, moved, security_of[5]);
      settle();
      check(session_of[5] != moved, "write moving an instrument in flight was accepted");
      write_instrument(5, 0, session_of[5], security_of[5]);
      write_instrument(5, 1, session_of[5], security_of[5]);
      write_instrument(5, 1, session_of[5], security_of[5] + 1);
      settle();
      check(security_of[5] == 'h1000 + 5, "security change of a busy instrument accepted");
      commit_queue(session_of[5]);
      reply(MSG_ACCEPTED, 5, SIDE_BID, sides[slot].flight_count);
      request(REQ_CANCEL, 5, SIDE_BID);
      settle();
      commit_queue(session_of[5]);
      reply(MSG_CANCELED, 5, SIDE_BID, sides[slot].live_count);
      write_instrument(5, 1, moved, security_of[5]);
      settle();
      check(session_of[5] == moved, "write of an idle instrument refused");
      request(REQ_NEW, 5, SIDE_BID);
      settle();
      check(pushed_session[pushed_session.size()-1] == moved, "new not queued on the new session");
      commit_queue(moved);
      reply(MSG_ACCEPTED, 5, SIDE_BID, sides[slot].flight_count);
      request(REQ_CANCEL, 5, SIDE_BID);
      settle();
      commit_queue(moved);
      reply(MSG_CANCELED, 5, SIDE_BID, sides[slot].live_count);
    endtask

    // O9: the count wraps after 2^21 orders of one side, forced near the end through the RAM
    task automatic test_token_wrap();
      int unsigned slot;
      slot = slot_of(1, SIDE_ASK);
      settle();
      if (CFG.instruments * $bits(order_row_t) > 4096) begin
        $display("%s: order table in RAM macros, the count is not forced", NAMES[b]);
        return;
      end
      force_instrument = 1;
      force_side = SIDE_ASK;
      force_value = 2 ** COUNT_W - 1;
      force_count = 1'b1;
      wait (!force_count);
      sides[slot].next_count = 2 ** COUNT_W - 1;
      request(REQ_NEW, 1, SIDE_ASK);
      settle();
      check(pushed[pushed.size()-1].token.count == COUNT_W'(2 ** COUNT_W - 1),
            "token before the wrap");
      commit_queue(session_of[1]);
      reply(MSG_ACCEPTED, 1, SIDE_ASK, sides[slot].flight_count);
      request(REQ_REPLACE, 1, SIDE_ASK);
      settle();
      check(pushed[pushed.size()-1].token.count == 0, "token after the wrap is not zero");
      commit_queue(session_of[1]);
      reply(MSG_REPLACED, 1, SIDE_ASK, sides[slot].live_count, 0, 0, 0, 0);
      request(REQ_CANCEL, 1, SIDE_ASK);
      settle();
      commit_queue(session_of[1]);
      reply(MSG_CANCELED, 1, SIDE_ASK, 0);
    endtask

    // O11: the status shows a request waiting for its verdict
    task automatic test_verdict_wait();
      verdict_enable = 1'b1;
      verdict_delay_max = 0;
      verdict_pass_percent = 100;
      cycles(2);
      check(!verdict_wait, "verdict wait with nothing taken");
      verdict_hold = 1'b1;
      request(REQ_NEW, 2, SIDE_BID);
      wait (requests.size() == 0);
      cycles(5);
      check(verdict_wait === 1'b1, "no verdict wait shown while a request waits");
      verdict_hold = 1'b0;
      settle();
      check(!verdict_wait, "verdict wait after the verdict");
      commit_queue(session_of[2]);
      reply(MSG_ACCEPTED, 2, SIDE_BID, sides[4].flight_count);
      request(REQ_CANCEL, 2, SIDE_BID);
      settle();
      commit_queue(session_of[2]);
      reply(MSG_CANCELED, 2, SIDE_BID, sides[4].live_count);
      settle();
      verdict_enable = 1'b0;
    endtask

    // Self-made answers wait for a pass and vanish on a reject; a mismatched slot rejects
    task automatic test_held();
      verdict_enable = 1'b1;
      verdict_delay_max = 0;
      verdict_hold = 1'b1;
      request(REQ_CANCEL, 3, SIDE_BID);
      request(REQ_REPLACE, 3, SIDE_ASK);
      request(REQ_NEW, 3, SIDE_BID);
      request(REQ_NEW, 4, SIDE_BID);
      wait (requests.size() == 0);
      cycles(20);
      check(!ack_valid, "held answer offered before its verdict");
      verdict_plans[0].pass = 1'b1;
      verdict_plans[1].pass = 1'b0;
      verdict_plans[2].pass = 1'b1;
      verdict_plans[2].mismatch = 1'b1;
      verdict_plans[3].pass = 1'b1;
      verdict_hold = 1'b0;
      settle();
      check(mismatches_seen == 0, "verdict mismatch not counted");
      check(sides[slot_of(3, SIDE_BID)].flight == FLIGHT_NONE && queues[session_of[3]].size() == 0,
            "mismatched verdict let a message through");
      commit_queue(session_of[4]);
      reply(MSG_ACCEPTED, 4, SIDE_BID, sides[slot_of(4, SIDE_BID)].flight_count);
      request(REQ_CANCEL, 4, SIDE_BID);
      settle();
      commit_queue(session_of[4]);
      reply(MSG_CANCELED, 4, SIDE_BID, sides[slot_of(4, SIDE_BID)].live_count);
      verdict_enable = 1'b0;
    endtask

    // Verdicts before, at and after the queue write, passing and rejecting
    task automatic test_verdict_timing();
      verdict_enable = 1'b1;
      for (int unsigned delay = 0; delay < 12; delay++) begin
        for (int unsigned pass = 0; pass < 2; pass++) begin
          int unsigned slot;
          slot = slot_of(delay % INSTRUMENTS, side_e'(pass));
          verdict_pass_percent = pass * 100;
          verdict_hold = 1'b1;
          request(REQ_NEW, delay % INSTRUMENTS, side_e'(pass));
          wait (requests.size() == 0);
          verdict_plans[$].due = last_take + delay;
          verdict_hold = 1'b0;
          settle();
          commit_queue(session_of[delay%INSTRUMENTS]);
          if (sides[slot].flight == FLIGHT_NEW) begin
            reply(MSG_ACCEPTED, delay % INSTRUMENTS, side_e'(pass), sides[slot].flight_count);
            verdict_pass_percent = 100;
            request(REQ_CANCEL, delay % INSTRUMENTS, side_e'(pass));
            settle();
            commit_queue(session_of[delay%INSTRUMENTS]);
            reply(MSG_CANCELED, delay % INSTRUMENTS, side_e'(pass), sides[slot].live_count);
          end
          settle();
          check(quiet(slot) && !sides[slot].live, $sformatf(
                "slot %0d busy after delay %0d", slot, delay));
        end
      end
      verdict_enable = 1'b0;
    endtask

    // Orders-off: queued, awaiting-verdict and pipeline requests answered SESSION_DOWN
    task automatic test_orders_off();
      int unsigned session;
      session = session_of[1];
      request(REQ_NEW, 1, SIDE_BID);
      settle();
      commit_queue(session);
      reply(MSG_ACCEPTED, 1, SIDE_BID, sides[2].flight_count);
      request(REQ_REPLACE, 1, SIDE_BID);
      settle();
      verdict_enable = 1'b1;
      verdict_hold   = 1'b1;
      request(REQ_NEW, 1, SIDE_ASK);
      request(REQ_NEW, 5, SIDE_ASK);
      wait (requests.size() == 0);
      cycles(6);
      request(REQ_NEW, 5, SIDE_BID);
      wait (requests.size() == 0);
      @(negedge clk);
      orders_open[session] = 1'b0;
      closed_at[session]   = cycle;
      queue_flush(session, REASON_SESSION_DOWN);
      cycles(20);
      verdict_plans[0].pass = 1'b1;
      verdict_plans[1].pass = 1'b0;
      verdict_plans[2].pass = 1'b1;
      verdict_hold = 1'b0;
      settle();
      verdict_enable = 1'b0;
      check(sides[2].live, "orders-off ended a live order");
      request(REQ_CANCEL, 1, SIDE_BID);
      settle();
      @(negedge clk);
      orders_open[session] = 1'b1;
      request(REQ_CANCEL, 1, SIDE_BID);
      settle();
      commit_queue(session);
      reply(MSG_CANCELED, 1, SIDE_BID, sides[2].live_count);
    endtask

    // A CANCELED taken while the side's CANCEL is still queued is the exchange's own cancel. The
    // CANCEL keeps its flight and gets one answer later: SESSION_DOWN at orders-off, or the
    // exchange's reject once it is sent.
    task automatic test_own_cancel_queued();
      int unsigned slot;
      int unsigned session;
      int unsigned acks_before;
      session = session_of[1];
      slot = slot_of(1, SIDE_ASK);
      for (int unsigned round = 0; round < 2; round++) begin
        request(REQ_NEW, 1, SIDE_ASK);
        settle();
        commit_queue(session);
        reply(MSG_ACCEPTED, 1, SIDE_ASK, sides[slot].flight_count);
        request(REQ_CANCEL, 1, SIDE_ASK);
        settle();
        check(last_push_kind(slot) == KIND_CANCEL, "cancel not queued");
        acks_before = acks_seen;
        reply(MSG_CANCELED, 1, SIDE_ASK, sides[slot].live_count);
        settle();
        check(acks_seen == acks_before, "exchange's own cancel answered the queued cancel");
        check(sides[slot].flight == FLIGHT_CANCEL && !sides[slot].live,
              "side after the exchange's own cancel");

        // The side is still in flight for the next request
        request(REQ_NEW, 1, SIDE_ASK);
        settle();
        check(acks_seen == acks_before + 1, "request behind the queued cancel not rejected");
        if (round == 0) begin
          @(negedge clk);
          orders_open[session] = 1'b0;
          closed_at[session]   = cycle;
          queue_flush(session, REASON_SESSION_DOWN);
          settle();
          @(negedge clk);
          orders_open[session] = 1'b1;
        end else begin
          commit_queue(session);
          reply(MSG_REJECTED, 1, SIDE_ASK, sides[slot].flight_count, EXCHANGE_UNKNOWN_ORDER);
          settle();
        end
        check(acks_seen == acks_before + 2, $sformatf(
              "queued cancel answered %0d times after the exchange's own cancel",
              acks_seen - acks_before - 1));
        check(quiet(slot) && !sides[slot].live, "side busy after its cancel's answer");
      end
    endtask

    // Every immediate reject counts once, whatever the delay of its reject verdict
    task automatic test_reject_counts();
      int unsigned rejects_before[REASONS];
      req_t bad;
      verdict_enable = 1'b1;
      write_instrument(7, 0, session_of[7], security_of[7]);
      settle();
      for (int unsigned delay = 1; delay <= 8; delay++) begin
        for (int unsigned pass = 0; pass < 2; pass++) begin
          for (int unsigned kind = 0; kind < 2; kind++) begin
            int unsigned index;
            rejects_before = rejects_seen;
            verdict_pass_percent = pass * 100;
            verdict_hold = 1'b1;
            if (kind == 0) begin
              bad = '0;
              bad.kind = REQ_NONE;
              bad.instrument = 3;
              bad.slot = {INSTR_W'(3), SIDE_BID};
              requests.push_back(bad);
              index = REASON_MALFORMED - REASON_FIRST;
            end else begin
              request(REQ_NEW, 7, SIDE_BID);
              index = REASON_DISABLED - REASON_FIRST;
            end
            wait (requests.size() == 0);
            verdict_plans[$].due = last_take + delay;
            verdict_hold = 1'b0;
            settle();
            for (int unsigned r = 0; r < REASONS; r++) begin
              check(rejects_seen[r] - rejects_before[r] == (r == index), $sformatf(
                    "REJECTS[%0d] moved by %0d for a %s verdict %0d cycles after its request",
                    r, rejects_seen[r] - rejects_before[r], pass ? "pass" : "reject", delay));
            end
          end
        end
      end
      write_instrument(7, 1, session_of[7], security_of[7]);
      verdict_pass_percent = 100;
      verdict_enable = 1'b0;
    endtask

    // Loss: committed, live and awaiting-verdict sides of the session, then the sweep
    task automatic test_loss();
      int unsigned session;
      session = session_of[2];
      request(REQ_NEW, 2, SIDE_BID);
      request(REQ_NEW, 2, SIDE_ASK);
      settle();
      commit_queue(session);
      reply(MSG_ACCEPTED, 2, SIDE_BID, sides[4].flight_count);
      settle();
      request(REQ_CANCEL, 2, SIDE_BID);
      settle();
      commit_queue(session);
      request(REQ_NEW, 6, SIDE_BID);
      settle();
      commit_queue(session);
      reply(MSG_ACCEPTED, 6, SIDE_BID, sides[12].flight_count);
      settle();
      verdict_enable = 1'b1;
      verdict_pass_percent = 100;
      verdict_hold = 1'b1;
      request(REQ_NEW, 6, SIDE_ASK);
      wait (requests.size() == 0);
      cycles(6);
      @(negedge clk);
      orders_open[session] = 1'b0;
      closed_at[session]   = cycle;
      queue_flush(session, REASON_SESSION_LOST);
      wait (removals.size() == 0);
      cycles(2);
      @(negedge clk);
      sweep_request[session] = 1'b1;
      model_sweep(session);
      @(negedge clk);
      sweep_request[session] = 1'b0;
      check(sweep_busy[session] === 1'b1, "sweep not busy");
      wait (sweep_busy[session] === 1'b0);
      verdict_hold = 1'b0;
      settle();
      check(!sides[12].live && sides[4].flight == FLIGHT_NONE, "sides left after the sweep");
      verdict_enable = 1'b0;
      @(negedge clk);
      orders_open[session] = 1'b1;
      request(REQ_NEW, 6, SIDE_BID);
      request(REQ_CANCEL, 2, SIDE_ASK);
      settle();
      commit_queue(session);
      reply(MSG_ACCEPTED, 6, SIDE_BID, sides[12].flight_count);
      request(REQ_CANCEL, 6, SIDE_BID);
      settle();
      commit_queue(session);
      reply(MSG_CANCELED, 6, SIDE_BID, sides[12].live_count);
    endtask

    // O6: one request a cycle with verdicts on
    task automatic test_rate();
      int unsigned count;
      int unsigned sides_used;
      sides_used = INSTRUMENTS < 128 ? INSTRUMENTS * 2 : 256;
      count = sides_used;
      verdict_enable = 1'b1;
      verdict_pass_percent = 100;
      verdict_delay_max = 3;
      sending = 1'b1;
      exchange_answers = 1'b0;
      ready_percent = 100;
      request_takes = 0;
      for (int unsigned i = 0; i < count; i++) begin
        request(REQ_NEW, (i / 2) % INSTRUMENTS, side_e'(i % 2));
      end
      wait (requests.size() == 0);
      @(posedge clk);
      $display("%s: %0d requests taken in %0d cycles with verdicts on", NAMES[b], request_takes,
               last_take - first_take + 1);
      if (CFG.queue_depth >= 8) begin
        check(last_take - first_take + 1 == longint'(request_takes),
              "requests not taken one a cycle");
      end
      settle();
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned slot;
        slot = i;
        if (sides[slot].flight == FLIGHT_NEW) begin
          reply(MSG_ACCEPTED, slot / 2, side_e'(slot % 2), sides[slot].flight_count);
        end
      end
      settle();
      for (int unsigned i = 0; i < count; i++) begin
        request(REQ_CANCEL, i / 2, side_e'(i % 2));
      end
      settle();
      for (int unsigned i = 0; i < count; i++) begin
        if (sides[i].flight == FLIGHT_CANCEL) begin
          reply(MSG_CANCELED, i / 2, side_e'(i % 2), sides[i].live_count);
        end
      end
      settle();
      sending = 1'b0;
      verdict_enable = 1'b0;
    endtask

    // Random traffic with back-pressure, verdicts and an answering exchange
    task automatic test_random(int unsigned seed);
      int unsigned steps;
      steps = INSTRUMENTS < 64 ? 6000 : 20000;
      verdict_enable = seed % 2 == 1;
      verdict_pass_percent = 85;
      verdict_delay_max = 12;
      ready_percent = 70;
      answer_percent = 80;
      execute_percent = 3;
      sending = 1'b1;
      exchange_answers = 1'b1;
      request_takes = 0;
      acks_seen = 0;
      fills_seen = 0;
      answers_taken = 0;
      for (int unsigned step = 0; step < steps; step++) begin
        if (requests.size() == 0 && chance(70)) begin
          int unsigned slot;
          req_t entry;
          slot = draw() % (INSTRUMENTS * 2);
          if (!pending(slot) && (quiet(slot) || chance(10))) begin
            entry = '0;
            entry.side = side_e'(slot % 2);
            entry.instrument = INSTR_W'(slot / 2);
            entry.slot = SLOT_W'(slot);
            entry.price = 100 + draw() % 10;
            entry.quantity = 1 + draw() % 20;
            entry.kind = sides[slot].live ? (chance(60) ? REQ_REPLACE : REQ_CANCEL) : REQ_NEW;
            if (chance(5)) entry.kind = req_kind_e'(draw() % 4);
            if (chance(2)) entry.slot = SLOT_W'(draw());
            if (!pending(entry.slot)) requests.push_back(entry);
          end
        end
        cycles(1);
      end

      // Keep the request on offer, which must stay valid until it is taken
      while (requests.size() > 1) void'(requests.pop_back());
      settle(20000);
      execute_percent = 0;
      settle();
      $display("%s: seed %0d, verdicts %s: %0d requests, %0d answers, %0d acks, %0d fills",
               NAMES[b], seed, verdict_enable ? "on" : "off", request_takes, answers_taken,
               acks_seen, fills_seen);
      sending = 1'b0;
      exchange_answers = 1'b0;
      ready_percent = 100;
      answer_percent = 100;
      verdict_enable = 1'b0;
    endtask

    initial begin
      rst_n = 1'b0;
      req = '0;
      verdict = '0;
      answer = '0;
      removal = '0;
      instrument_write = '0;
      ack_ready = 1'b0;
      fill_ready = 1'b0;
      verdict_enable = 1'b0;
      orders_open = '1;
      sweep_request = '0;
      queue_free = '0;
      next_rid = 0;
      cycle = 0;
      errors = 0;
      reported = 0;
      sending = 1'b0;
      verdict_hold = 1'b0;
      answer_offered = 1'b0;
      exchange_answers = 1'b0;
      execute_percent = 0;
      ready_percent = 100;
      answer_percent = 100;
      verdict_pass_percent = 100;
      verdict_delay_max = 0;
      unmatched_seen = 0;
      exchange_cancels_seen = 0;
      mismatches_seen = 0;
      request_takes = 0;
      acks_seen = 0;
      fills_seen = 0;
      answers_taken = 0;
      force_count = 1'b0;
      foreach (closed_at[s]) closed_at[s] = -1;
      foreach (rejects_seen[r]) rejects_seen[r] = 0;
      foreach (sides[slot]) begin
        sides[slot] = '{default: 0, flight: FLIGHT_NONE, freed_flight: FLIGHT_NONE};
      end
      foreach (enabled[i]) begin
        enabled[i] = 1'b0;
        session_of[i] = 0;
        security_of[i] = 0;
      end
      $display(
          "%s: build with %0d instruments, %0d sessions, queue %0d, reports %0d, verdicts %0d",
          NAMES[b], INSTRUMENTS, SESSIONS, CFG.queue_depth, CFG.report_depth, CFG.verdict_depth);
      cycles(3);

      run("reset sweep");
      run("setup");
      run("new, replace, cancel");
      run("O1 back-to-back sides");
      if (b == 0) begin
        run("immediate rejects");
        run("answer kinds");
        run("executions");
        run("unmatched answers");
        run("O4 instrument write in flight");
        run("O9 token wrap");
        run("O11 verdict wait status");
        run("held answers");
        run("verdict timing");
        run("orders-off flush");
        run("own cancel of a queued cancel");
        run("rejects of dropped answers");
        run("session-loss sweep");
        run("O6 request rate");
        run("random", 1);
        run("random", 2);
        run("random", 3);
      end else begin
        run("O6 request rate");
        run("random", 5);
      end

      if (mismatches_seen != 0 || exchange_cancels_seen != 0) begin
        failed[b]++;
        $display("%s: counters off: %0d mismatches, %0d exchange cancels", NAMES[b],
                 mismatches_seen, exchange_cancels_seen);
      end
      $display("%s: %0d passed, %0d failed", NAMES[b], passed[b], failed[b]);
      done[b] = 1'b1;
    end
  end

  // Watchdog
  initial begin
    repeat (TIMEOUT) @(posedge clk);
    $display("timeout after %0d cycles", TIMEOUT);
    for (int index = 0; index < BENCHES; index++) begin
      if (!done[index]) failed[index]++;
    end
    $display("%0d passed, %0d failed", passed[0] + passed[1], failed[0] + failed[1]);
    $fatal(1, "orders unit testbench timed out");
  end

  initial begin
    for (int index = 0; index < BENCHES; index++) begin
      passed[index] = 0;
      failed[index] = 0;
      done[index]   = 1'b0;
    end
    wait (done[0] && done[1]);
    $display("%0d passed, %0d failed", passed[0] + passed[1], failed[0] + failed[1]);
    if (failed[0] + failed[1] != 0) begin
      $error("orders unit testbench failed");
    end
    $finish;
  end

endmodule
