// Send queue unit testbench

module tmq_oe_sendq_tb;
  import tmq_oe_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned SESSIONS = CFG.sessions;
  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned FREE_W = $clog2(DEPTH + 1);
  localparam int unsigned PERIOD = 10;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned SETTLE = 3 * DEPTH + 16;
  localparam int unsigned VERDICTS_WAITING = 64;

  // A message as the rules describe it, with the bytes it must carry
  typedef logic [SESSION_W-1:0] session_t;

  typedef struct {
    msg_kind_e         kind;
    logic [SLOT_W-1:0] slot;
    token_t            token;
    verdict_state_e    verdict;
    logic [7:0]        vseq;
    bit                doomed;
    reason_e           answer;
    bit                no_spec;
    byte unsigned      bytes[$];
  } message_t;

  typedef struct {
    int unsigned       session;
    reason_e           answer;
    msg_kind_e         kind;
    logic [SLOT_W-1:0] slot;
    token_t            token;
    verdict_state_e    verdict;
    logic [7:0]        vseq;
    bit                offered;
  } removal_expect_t;

  typedef enum {
    TX_IDLE,
    TX_ASKED,
    TX_ANSWER,
    TX_STREAM,
    TX_LAST
  } tx_state_e;

  logic clk;
  // verilator lint_off SYNCASYNCNET
  // The design's reset is asynchronous and sampled by its assertions.
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  logic push_valid;
  logic [SESSION_W-1:0] push_session;
  msg_t push_msg;
  logic [SESSIONS-1:0][FREE_W-1:0] free;
  logic [SESSIONS-1:0] queue_empty;
  verdict_event_t verdict;
  logic removal_valid;
  logic removal_ready;
  removal_t removal;
  logic [SESSION_W-1:0] cancel_session;
  token_t cancel_token;
  logic cancel_queued;
  logic sw_send_valid;
  logic sw_send_ready;
  logic [SESSION_W-1:0] sw_send_session;
  logic [MSG_LEN_W-1:0] sw_send_length;
  logic [MSG_MAX_WORDS-1:0][WORD_W-1:0] sw_message;
  logic sw_send_done;
  logic sw_send_dropped;
  logic heartbeat_valid;
  logic heartbeat_ready;
  logic [SESSION_W-1:0] heartbeat_session;
  logic [SESSIONS-1:0] orders_off;
  logic [SESSIONS-1:0] loss;
  logic [SESSIONS-1:0] flush_done;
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

  tmq_oe_sendq #(
      .CFG(CFG)
  ) u_dut (
      .clk                (clk),
      .rst_ni             (rst_n),
      .push_valid_i       (push_valid),
      .push_session_i     (push_session),
      .push_msg_i         (push_msg),
      .free_o             (free),
      .empty_o            (queue_empty),
      .verdict_i          (verdict),
      .removal_valid_o    (removal_valid),
      .removal_ready_i    (removal_ready),
      .removal_o          (removal),
      .cancel_session_i   (cancel_session),
      .cancel_token_i     (cancel_token),
      .cancel_queued_o    (cancel_queued),
      .sw_send_valid_i    (sw_send_valid),
      .sw_send_ready_o    (sw_send_ready),
      .sw_send_session_i  (sw_send_session),
      .sw_send_length_i   (sw_send_length),
      .sw_message_i       (sw_message),
      .sw_send_done_o     (sw_send_done),
      .sw_send_dropped_o  (sw_send_dropped),
      .heartbeat_valid_i  (heartbeat_valid),
      .heartbeat_ready_o  (heartbeat_ready),
      .heartbeat_session_i(heartbeat_session),
      .orders_off_i       (orders_off),
      .loss_i             (loss),
      .flush_done_o       (flush_done),
      .tx_status_o        (tx_status),
      .tx_query_i         (tx_query),
      .tx_answer_o        (tx_answer),
      .tx_sum_o           (tx_sum),
      .tx_frame_verdict_o (tx_frame_verdict),
      .tx_frame_unknown_o (tx_frame_unknown),
      .tx_word_valid_o    (tx_word_valid),
      .tx_word_ready_i    (tx_word_ready),
      .tx_word_o          (tx_word),
      .tx_word_last_o     (tx_word_last),
      .tx_commit_i        (tx_commit),
      .tx_abort_i         (tx_abort)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // Stop a run that never ends
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "sendq: watchdog, no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // Model
  message_t queue[SESSIONS][$];
  removal_expect_t removals[$];
  logic [7:0] verdicts_due[$];
  longint cycle;
  longint last_change[SESSIONS];
  longint doom_rejected[SESSIONS];
  longint rejected_cycle[SESSIONS];
  int unsigned rejected_bytes[SESSIONS][$];
  int unsigned next_count;
  logic [7:0] next_vseq;

  // Stimulus settings of the running phase
  int unsigned push_percent;
  int unsigned verdict_percent;
  int unsigned reject_percent;
  int unsigned flush_permille;
  int unsigned tx_percent;
  int unsigned abort_percent;
  int unsigned ready_percent;
  bit verdicts_on;
  bit speculation_on;
  bit software_on;
  bit heartbeats_on;
  bit stimulus_on;
  bit carry_cancels;

  // Session control as the session unit would drive it
  bit orders_open[SESSIONS];
  bit session_up[SESSIONS];
  int unsigned flushes_pending[SESSIONS];
  bit loss_pending[SESSIONS];
  longint reopen_at[SESSIONS];

  // Software message as configuration holds it
  bit sw_busy;
  bit sw_taken;
  bit heartbeat_taken;
  int unsigned sw_session;
  bit sw_expect_done;
  bit sw_expect_dropped;

  // Behavioural transmit
  tx_state_e tx_state;
  int unsigned tx_session;
  bit tx_spec;
  bit tx_unknown;
  int unsigned tx_wait;
  int unsigned tx_messages;
  int unsigned tx_bytes;
  int unsigned tx_limit;
  int unsigned tx_words_seen;
  logic [WORD_W-1:0] tx_expect_words[$];
  int sum_due;
  int unsigned sum_expect;
  int unsigned rotate;

  // Results
  int unsigned errors;
  int unsigned reported;
  int passed;
  int failed;
  int unsigned count_pushes;
  int unsigned count_commits;
  int unsigned count_aborts;
  int unsigned count_spec_commits;
  int unsigned count_late;
  int unsigned count_spec_rejects;
  int unsigned count_known_at_query;
  int unsigned count_removals;
  int unsigned count_flushes;
  int unsigned count_software;
  int unsigned count_heartbeats;
  int unsigned count_words;
  int unsigned count_maximal;
  int unsigned count_full;
  int unsigned count_head_removed;
  int unsigned count_head_short;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // A field value, often all ones, so that checksum sums carry out of 16 bits
  function automatic logic [31:0] wide_field();
    return chance(40) ? 32'hFFFF_FFFF : $urandom;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (reported < REPORT_LIMIT) begin
      $display("sendq: cycle %0d: %s", cycle, message);
    end
    reported++;
  endfunction

  // Message bytes as the protocol lays them out, integers little-endian
  function automatic message_t order_message(msg_t descriptor);
    message_t message;
    byte unsigned bytes[$];
    int unsigned length;
    length = descriptor.kind == KIND_CANCEL ? 8 : 24;
    message.kind = descriptor.kind;
    message.slot = descriptor.slot;
    message.token = descriptor.token;
    message.verdict = descriptor.verdict;
    message.vseq = descriptor.vseq;
    message.doomed = 0;
    message.answer = REASON_NONE;
    message.no_spec = 0;
    repeat (length) bytes.push_back(8'h00);
    bytes[0] = 8'(length);
    case (descriptor.kind)
      KIND_NEW: begin
        bytes[2] = 8'h01;
        bytes[3] = 8'(descriptor.side);
        for (int i = 0; i < 4; i++) bytes[4+i] = descriptor.token[8*i+:8];
        for (int i = 0; i < 4; i++) bytes[8+i] = descriptor.security[8*i+:8];
        for (int i = 0; i < 4; i++) bytes[12+i] = descriptor.price[8*i+:8];
        for (int i = 0; i < 4; i++) bytes[16+i] = descriptor.quantity[8*i+:8];
      end
      KIND_REPLACE: begin
        bytes[2] = 8'h02;
        for (int i = 0; i < 4; i++) bytes[4+i] = descriptor.old_token[8*i+:8];
        for (int i = 0; i < 4; i++) bytes[8+i] = descriptor.token[8*i+:8];
        for (int i = 0; i < 4; i++) bytes[12+i] = descriptor.price[8*i+:8];
        for (int i = 0; i < 4; i++) bytes[16+i] = descriptor.quantity[8*i+:8];
      end
      default: begin
        bytes[2] = 8'h03;
        for (int i = 0; i < 4; i++) bytes[4+i] = descriptor.token[8*i+:8];
      end
    endcase
    message.bytes = bytes;
    return message;
  endfunction

  function automatic message_t plain_message(msg_kind_e kind, int unsigned length);
    message_t message;
    message.kind = kind;
    message.slot = '0;
    message.token = '0;
    message.verdict = VERDICT_PASS;
    message.vseq = '0;
    message.doomed = 0;
    message.answer = REASON_NONE;
    message.no_spec = 0;
    if (kind == KIND_HEARTBEAT) begin
      message.bytes = '{8'h08, 8'h00, 8'h04, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
    end else begin
      for (int i = 0; i < length; i++) begin
        message.bytes.push_back(sw_message[i/8][8*(i%8)+:8]);
      end
    end
    return message;
  endfunction

  // Ones'-complement sum of 16-bit big-endian words, zero as 0
  function automatic int unsigned checksum_sum(byte unsigned bytes[$]);
    longint unsigned sum;
    sum = 0;
    for (int i = 0; i + 1 < bytes.size(); i += 2) begin
      sum += 64'({bytes[i], bytes[i+1]});
    end
    return int'(sum % 65535);
  endfunction

  // The longest run of firm messages at the front of a queue within a byte limit
  function automatic int unsigned firm_prefix(session_t session, int unsigned limit,
                                              output int unsigned bytes);
    int unsigned count;
    count = 0;
    bytes = 0;
    for (int i = 0; i < queue[session].size(); i++) begin
      if (queue[session][i].verdict != VERDICT_PASS || queue[session][i].doomed) break;
      if (bytes + queue[session][i].bytes.size() > limit) break;
      bytes += queue[session][i].bytes.size();
      count++;
    end
    return count;
  endfunction

  // Number of front messages whose lengths add up to exactly the given bytes, or -1
  function automatic int front_messages(session_t session, int unsigned bytes);
    int unsigned total;
    if (bytes == 0) return 0;
    total = 0;
    for (int i = 0; i < queue[session].size(); i++) begin
      if (queue[session][i].verdict != VERDICT_PASS) return -1;
      total += queue[session][i].bytes.size();
      if (total == bytes) return i + 1;
      if (total > bytes) return -1;
    end
    return -1;
  endfunction

  function automatic int unsigned order_messages(session_t session);
    int unsigned count;
    count = 0;
    for (int i = 0; i < queue[session].size(); i++) begin
      if (queue[session][i].kind inside {KIND_NEW, KIND_REPLACE, KIND_CANCEL}) count++;
    end
    return count;
  endfunction

  function automatic bit has_kind(session_t session, msg_kind_e kind);
    for (int i = 0; i < queue[session].size(); i++) begin
      if (queue[session][i].kind == kind) return 1;
    end
    return 0;
  endfunction

  function automatic bit has_doomed(session_t session);
    for (int i = 0; i < queue[session].size(); i++) begin
      if (queue[session][i].doomed) return 1;
    end
    return 0;
  endfunction

  function automatic bit removals_for(int unsigned session);
    foreach (removals[i]) begin
      if (removals[i].session == session) return 1;
    end
    return 0;
  endfunction

  function automatic bit settled(int unsigned session);
    return cycle - last_change[session] > longint'(SETTLE) && !removals_for(session);
  endfunction

  function automatic bit frame_of(int unsigned session);
    return tx_state != TX_IDLE && tx_session == session;
  endfunction

  // Take a message out unsent, with the event the orders unit must get for an order message
  function automatic void remove_message(int unsigned session, int unsigned index);
    message_t message;
    message = queue[session][index];
    if (message.kind inside {KIND_NEW, KIND_REPLACE, KIND_CANCEL}) begin
      removals.push_back('{session: session,
                         answer: message.doomed ? message.answer : REASON_NONE,
                         kind: message.kind, slot: message.slot, token: message.token,
                         verdict: message.verdict, vseq: message.vseq, offered: 0});
    end
    if (message.kind == KIND_SOFTWARE) begin
      if (!sw_busy || sw_session != session) begin
        fail("software message removed with none queued");
      end
      sw_expect_dropped = 1;
    end
    if (message.verdict == VERDICT_REJECT) begin
      if (rejected_cycle[session] != cycle) begin
        rejected_bytes[session].delete();
        rejected_cycle[session] = cycle;
      end
      rejected_bytes[session].push_back(message.bytes.size());
    end
    queue[session].delete(index);
    last_change[session] = cycle;
  endfunction

  // Apply a verdict to the queued message and to an event not yet offered, since an offered
  // event holds still until it is taken
  function automatic void apply_verdict(logic [7:0] vseq, bit pass);
    foreach (removals[i]) begin
      if (!removals[i].offered && removals[i].verdict == VERDICT_WAIT && removals[i].vseq == vseq)
      begin
        removals[i].verdict = pass ? VERDICT_PASS : VERDICT_REJECT;
      end
    end
    for (int s = 0; s < SESSIONS; s++) begin
      for (int i = 0; i < queue[s].size(); i++) begin
        if (queue[s][i].kind inside {KIND_NEW, KIND_REPLACE, KIND_CANCEL} &&
            queue[s][i].verdict == VERDICT_WAIT && queue[s][i].vseq == vseq) begin
          queue[s][i].verdict = pass ? VERDICT_PASS : VERDICT_REJECT;
          last_change[s] = cycle;
          if (!pass && !(frame_of(s) && i < tx_messages)) begin
            if (queue[s][i].doomed) begin
              doom_rejected[s] = cycle;
            end
            remove_message(s, i);
          end
          return;
        end
      end
    end
  endfunction

  // Ask for the token of a queued or removed message, or for any token
  task automatic drive_cancel_lookup();
    session_t session;
    session = session_t'($urandom_range(SESSIONS - 1));
    cancel_session = SESSION_W'(session);
    cancel_token = token_t'($urandom);
    if (chance(40) && queue[session].size() != 0) begin
      cancel_token = queue[session][$urandom_range(queue[session].size() - 1)].token;
    end else if (chance(40) && removals.size() != 0) begin
      int unsigned pick;
      pick = $urandom_range(removals.size() - 1);
      cancel_session = SESSION_W'(removals[pick].session);
      cancel_token = removals[pick].token;
    end
  endtask

  // An unsent CANCEL: queued, or removed with its event not yet taken
  function automatic bit cancel_expected(int unsigned session, token_t token);
    foreach (queue[session][i]) begin
      if (queue[session][i].kind == KIND_CANCEL && queue[session][i].token == token) return 1;
    end
    foreach (removals[i]) begin
      if (removals[i].session == session && removals[i].kind == KIND_CANCEL &&
          removals[i].token == token) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Drive the inputs just after the edge
  task automatic drive_inputs();
    push_valid = 1'b0;
    push_msg = '0;
    push_session = '0;
    verdict = '0;
    orders_off = '0;
    loss = '0;
    tx_query = '0;
    tx_commit = 1'b0;
    tx_abort = 1'b0;
    removal_ready = chance(ready_percent);
    drive_cancel_lookup();
    tx_word_ready = chance(70);

    // Drop the valids taken at the last edge
    if (sw_taken) begin
      sw_send_valid = 1'b0;
      sw_taken = 0;
    end
    if (heartbeat_taken) begin
      heartbeat_valid = 1'b0;
      heartbeat_taken = 0;
    end

    if (stimulus_on) begin
      // Orders, only into entries that free_o shows
      if (chance(push_percent) && verdicts_due.size() < VERDICTS_WAITING) begin
        int unsigned session;
        session = $urandom_range(SESSIONS - 1);
        if (orders_open[session] && free[session] != '0) begin
          push_valid = 1'b1;
          push_session = SESSION_W'(session);
          push_msg.kind = msg_kind_e'($urandom_range(3, 1));
          push_msg.side = side_e'($urandom_range(1));
          push_msg.slot = SLOT_W'($urandom);
          push_msg.token = {push_msg.slot, COUNT_W'(next_count)};
          push_msg.old_token = {push_msg.slot, COUNT_W'($urandom)};
          push_msg.security = wide_field();
          push_msg.price = wide_field();
          push_msg.quantity = wide_field();
          next_count++;

          // A cancel whose sum is 0x1FFFF, so the fold must add its carry back
          if (carry_cancels && chance(10)) begin
            push_msg.kind  = KIND_CANCEL;
            push_msg.slot  = 11'h7FF;
            push_msg.token = 32'hFFFF_00F5;
          end
          if (verdicts_on) begin
            push_msg.verdict = VERDICT_WAIT;
            push_msg.vseq = next_vseq;
            verdicts_due.push_back(next_vseq);
            next_vseq++;
          end else begin
            push_msg.verdict = VERDICT_PASS;
            push_msg.vseq = 8'($urandom);
          end
        end
      end

      // Verdicts in request order, possibly in the cycle of their own push
      if (verdicts_due.size() != 0 && chance(verdict_percent)) begin
        verdict.valid = 1'b1;
        verdict.vseq  = verdicts_due.pop_front();
        verdict.pass  = !chance(reject_percent);
      end

      // Software message, held until taken
      if (!sw_busy && software_on && chance(2)) begin
        int unsigned session;
        session = $urandom_range(SESSIONS - 1);
        if (session_up[session]) begin
          sw_busy = 1;
          sw_session = session;
          sw_expect_done = 0;
          sw_expect_dropped = 0;
          sw_send_valid = 1'b1;
          sw_send_session = SESSION_W'(session);
          sw_send_length = MSG_LEN_W'(8 * $urandom_range(MSG_MAX_WORDS, 1));
          for (int word = 0; word < MSG_MAX_WORDS; word++) begin
            sw_message[word] = {$urandom, $urandom};
          end
        end
      end

      if (!heartbeat_valid && heartbeats_on && chance(3)) begin
        session_t session;
        session = session_t'($urandom_range(SESSIONS - 1));
        if (session_up[session]) begin
          heartbeat_valid   = 1'b1;
          heartbeat_session = session;
        end
      end

      // Orders-off and loss, rarely, and reopen a while after the flush
      for (int s = 0; s < SESSIONS; s++) begin
        if ($urandom_range(999) < flush_permille && session_up[s]) begin
          if (chance(50)) begin
            loss[s] = 1'b1;
            session_up[s] = 0;
          end else if (orders_open[s]) begin
            orders_off[s] = 1'b1;
          end
          orders_open[s] = 0;
          reopen_at[s]   = -1;
        end
        if (flushes_pending[s] == 0 && reopen_at[s] >= 0 && cycle >= reopen_at[s]) begin
          orders_open[s] = 1;
          session_up[s]  = 1;
        end
      end
      if (heartbeat_valid && !session_up[heartbeat_session]) begin
        heartbeat_valid = 1'b0;
      end
    end

    drive_transmit();
  endtask

  // The transmit side: choose, ask, start, take the words, then commit or abort
  task automatic drive_transmit();
    case (tx_state)
      TX_IDLE: begin
        if (tx_wait != 0) begin
          tx_wait--;
        end else if (chance(tx_percent)) begin
          for (int step = 0; step < SESSIONS; step++) begin
            int unsigned session;
            session = (rotate + step) % SESSIONS;
            if (tx_status[session].firm_bytes != '0 ||
                (speculation_on && tx_status[session].speculative)) begin
              tx_session = session;
              tx_spec = tx_status[session].firm_bytes == '0;
              tx_query.valid = 1'b1;
              tx_query.session = SESSION_W'(session);
              tx_query.speculative = tx_spec;
              tx_limit = chance(20) ? $urandom_range(40) : $urandom_range(1460, 64);
              tx_query.limit = SENDQ_BYTES_W'(tx_limit);
              tx_messages = tx_spec ? 1 : 0;
              tx_state = TX_ASKED;
              rotate = session + 1;
              break;
            end
          end
        end
      end
      TX_LAST: begin
        if (tx_wait != 0) begin
          tx_wait--;
        end
      end
      default: ;
    endcase
  endtask

  // Check the outputs and apply this edge to the model, just ahead of the edge
  task automatic check_and_update();
    bit spec_commit;

    check_status();
    check_transmit();

    // Unsent cancels, before this edge changes the queues
    if (cancel_queued !== cancel_expected(32'(cancel_session), cancel_token)) begin
      fail($sformatf("cancel lookup of session %0d token %h gave %b", cancel_session,
                     cancel_token, cancel_queued));
    end

    // An offered event keeps the verdict it was offered with
    if (removal_valid) begin
      foreach (removals[i]) begin
        if (removals[i].token == removal.message.token) begin
          removals[i].offered = 1;
          break;
        end
      end
    end

    // The verdict of this cycle, which the frame verdict already shows
    if (verdict.valid) begin
      apply_verdict(verdict.vseq, verdict.pass);
    end

    // Removal events
    if (removal_valid && removal_ready) begin
      int found;
      found = -1;
      foreach (removals[i]) begin
        if (removals[i].token == removal.message.token) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf("unexpected removal event for token %h", removal.message.token));
      end else begin
        removal_expect_t expect_event;
        expect_event = removals[found];
        if (32'(removal.session) != expect_event.session || removal.answer != expect_event.answer ||
            removal.message.kind != expect_event.kind ||
            removal.message.slot != expect_event.slot ||
            removal.message.verdict != expect_event.verdict ||
            removal.message.vseq != expect_event.vseq) begin
          fail($sformatf("removal event %p, expected %p", removal, expect_event));
        end
        removals.delete(found);
        last_change[expect_event.session] = cycle;
        count_removals++;
      end
    end

    // Flush what earlier pulses marked, once no frame of the session is asked for or open
    for (int s = 0; s < SESSIONS; s++) begin
      if (!frame_of(s) && has_doomed(session_t'(s))) begin
        for (int i = queue[s].size() - 1; i >= 0; i--) begin
          if (queue[s][i].doomed) begin
            remove_message(s, i);
          end
        end
      end
    end

    // Pushes
    if (push_valid) begin
      message_t message;
      msg_t descriptor;
      descriptor = push_msg;
      if (verdict.valid && descriptor.vseq == verdict.vseq && descriptor.verdict == VERDICT_WAIT) begin
        descriptor.verdict = verdict.pass ? VERDICT_PASS : VERDICT_REJECT;
      end
      message = order_message(descriptor);
      if (orders_off[push_session] || loss[push_session]) begin
        message.doomed = 1;
        message.answer = loss[push_session] ? REASON_SESSION_LOST : REASON_SESSION_DOWN;
      end
      queue[push_session].push_back(message);
      last_change[push_session] = cycle;
      count_pushes++;
      if (message.verdict == VERDICT_REJECT) begin
        remove_message(32'(push_session), queue[push_session].size() - 1);
      end
    end
    if (sw_send_valid && sw_send_ready) begin
      message_t message;
      message = plain_message(KIND_SOFTWARE, int'(sw_send_length));
      if (loss[sw_send_session]) begin
        message.doomed = 1;
      end
      queue[sw_send_session].push_back(message);
      last_change[sw_send_session] = cycle;
      sw_taken = 1;
      count_software++;
    end
    if (heartbeat_valid && heartbeat_ready) begin
      if (!has_kind(heartbeat_session, KIND_HEARTBEAT)) begin
        message_t message;
        message = plain_message(KIND_HEARTBEAT, 8);
        if (loss[heartbeat_session]) begin
          message.doomed = 1;
        end
        queue[heartbeat_session].push_back(message);
        last_change[heartbeat_session] = cycle;
        count_heartbeats++;
      end
      heartbeat_taken = 1;
    end

    // Flush pulses mark what is queued
    for (int s = 0; s < SESSIONS; s++) begin
      if (orders_off[s] || loss[s]) begin
        flushes_pending[s]++;
        count_flushes++;
        loss_pending[s] |= loss[s];
        for (int i = 0; i < queue[s].size(); i++) begin
          if (!queue[s][i].doomed && queue[s][i].verdict != VERDICT_REJECT && (loss[s] ||
              queue[s][i].kind inside {KIND_NEW, KIND_REPLACE, KIND_CANCEL})) begin
            queue[s][i].doomed = 1;
            queue[s][i].answer = loss[s] ? REASON_SESSION_LOST : REASON_SESSION_DOWN;
          end
        end
        last_change[s] = cycle;
      end
    end

    // Frame end: the transmit decides at the last beat
    spec_commit = 0;
    if (tx_state == TX_LAST && tx_wait == 0) begin
      if (tx_status[tx_session].abort_request) begin
        tx_abort = 1'b1;
      end else if (tx_spec) begin
        if (tx_frame_verdict != queue[tx_session][0].verdict) begin
          fail($sformatf(
               "frame verdict %s, expected %s",
               tx_frame_verdict.name(),
               queue[tx_session][0].verdict.name()
               ));
        end
        if (tx_frame_verdict == VERDICT_PASS) begin
          tx_commit   = 1'b1;
          spec_commit = 1;
        end else begin
          tx_abort = 1'b1;
        end
      end else begin
        tx_commit = !chance(abort_percent);
        tx_abort  = !tx_commit;
      end
      end_frame(spec_commit);
    end

    check_flush_done();

    if (sw_send_done) begin
      if (!sw_busy || !(sw_expect_done || sw_expect_dropped)) begin
        fail("software done with no software message ended");
      end else if (sw_send_dropped != sw_expect_dropped) begin
        fail($sformatf(
             "software done with dropped %b, expected %b", sw_send_dropped, sw_expect_dropped));
      end
      sw_busy = 0;
    end
  endtask

  task automatic end_frame(bit spec_commit);
    if (tx_commit) begin
      for (int i = 0; i < tx_messages; i++) begin
        if (queue[tx_session][0].kind == KIND_SOFTWARE) begin
          sw_expect_done = 1;
        end
        void'(queue[tx_session].pop_front());
      end
      count_commits++;
      count_spec_commits += spec_commit;
    end else begin
      count_aborts++;
      if (tx_spec && queue[tx_session].size() != 0) begin
        if (queue[tx_session][0].verdict == VERDICT_WAIT) begin
          queue[tx_session][0].no_spec = 1;
          count_late++;
        end else if (queue[tx_session][0].verdict == VERDICT_REJECT) begin
          count_spec_rejects++;
          tx_state = TX_IDLE;
          remove_message(tx_session, 0);
        end
      end
    end
    last_change[tx_session] = cycle;
    tx_state = TX_IDLE;
    tx_wait = $urandom_range(2);
  endtask

  // Check the head message length
  task automatic check_head(int unsigned s);
    int unsigned head;
    int unsigned first;
    head  = int'(tx_status[s].head_bytes);
    first = queue[s].size() != 0 ? queue[s][0].bytes.size() : 0;

    // Accept a message rejected in the last cycle, which stays queued until the next edge
    if (rejected_cycle[s] + 1 == cycle) begin
      foreach (rejected_bytes[s][i]) begin
        if (head == int'(rejected_bytes[s][i])) first = head;
      end
    end
    if (head != 0 && head != first) begin
      fail($sformatf("session %0d head length %0d, first message %0d", s, head, first));
    end
    if (settled(s) && !frame_of(s) && !has_doomed(session_t'(s)) && head != first) begin
      fail($sformatf("session %0d settled with head length %0d, expected %0d", s, head, first));
    end

    // Check the head against the firm run
    if (tx_status[s].firm_bytes != '0 && head != 0) begin
      if (queue[s].size() == 0 || queue[s][0].verdict != VERDICT_PASS || queue[s][0].doomed ||
          head > int'(tx_status[s].firm_bytes)) begin
        fail($sformatf(
             "session %0d head length %0d with %0d firm bytes is no firm message",
             s,
             head,
             tx_status[s].firm_bytes
             ));
      end
      if (int'(tx_status[s].firm_bytes) > head) begin
        count_head_short++;
      end
    end
    if (head == 0 && queue[s].size() != 0) begin
      count_head_removed++;
    end
  endtask

  // Session summaries against the model
  task automatic check_status();
    for (int s = 0; s < SESSIONS; s++) begin
      int unsigned firm_bytes;
      void'(firm_prefix(session_t'(s), 1 << 20, firm_bytes));
      if (tx_status[s].abort_request != has_doomed(
              session_t'(s)
          ) && !(tx_status[s].abort_request && doom_rejected[s] + 1 == cycle)) begin
        fail($sformatf("session %0d abort request %b", s, tx_status[s].abort_request));
      end
      if (!frame_of(s) && !has_doomed(session_t'(s))) begin
        if (front_messages(session_t'(s), int'(tx_status[s].firm_bytes)) < 0) begin
          fail($sformatf(
               "session %0d shows %0d firm bytes, not a run of firm messages",
               s,
               tx_status[s].firm_bytes
               ));
        end
        if (settled(s) && int'(tx_status[s].firm_bytes) != firm_bytes) begin
          fail($sformatf(
               "session %0d settled with %0d firm bytes, expected %0d",
               s,
               tx_status[s].firm_bytes,
               firm_bytes
               ));
        end
      end
      check_head(s);
      if (tx_status[s].speculative) begin
        if (queue[s].size() == 0 || queue[s][0].verdict != VERDICT_WAIT || queue[s][0].no_spec ||
            queue[s][0].doomed) begin
          fail($sformatf("session %0d offers speculation for no eligible message", s));
        end else if (int'(tx_status[s].speculative_bytes) != queue[s][0].bytes.size()) begin
          fail($sformatf("session %0d speculative length %0d", s, tx_status[s].speculative_bytes));
        end
      end
      if (32'(free[s]) + order_messages(session_t'(s)) + 2 > DEPTH) begin
        fail($sformatf(
             "session %0d shows %0d free with %0d orders queued",
             s,
             free[s],
             order_messages(
                 session_t'(s)
             )
             ));
      end
      if (free[s] == '0) begin
        count_full++;
      end
    end
  endtask

  // Answers, sums and words against the model
  task automatic check_transmit();
    if (sum_due > 0) begin
      sum_due--;
      if (sum_due == 0) begin
        if (!tx_sum.valid) begin
          fail("no checksum sum three cycles after the query");
        end else if (int'(tx_sum.sum) % 65535 != int'(sum_expect)) begin
          fail($sformatf("checksum sum %h, expected %h", tx_sum.sum, sum_expect));
        end
      end
    end

    case (tx_state)
      TX_ASKED: begin
        tx_unknown = tx_spec && queue[tx_session].size() != 0 &&
            queue[tx_session][0].verdict == VERDICT_WAIT &&
            !(verdict.valid && verdict.vseq == queue[tx_session][0].vseq);
        tx_state = TX_ANSWER;
      end
      TX_ANSWER: begin
        int unsigned best;
        int messages;
        byte unsigned payload[$];
        if (!tx_answer.valid) begin
          fail("no answer one cycle after the query");
        end
        tx_bytes = int'(tx_answer.bytes);
        if (tx_spec) begin
          messages = tx_bytes == 0 ? 0 : 1;
          if (tx_bytes != 0 && (queue[tx_session].size() == 0 ||
              tx_bytes != queue[tx_session][0].bytes.size())) begin
            fail($sformatf("speculative answer of %0d bytes", tx_bytes));
            messages = -1;
          end
          if (tx_bytes != 0 && !tx_unknown) count_known_at_query++;
          if (tx_bytes != 0 && tx_frame_unknown != tx_unknown) begin
            fail($sformatf("speculative frame's verdict %s after the query, expected %s",
                           tx_frame_unknown ? "unknown" : "known", tx_unknown ? "unknown" : "known"));
          end
        end else begin
          messages = front_messages(session_t'(tx_session), tx_bytes);
          void'(firm_prefix(session_t'(tx_session), tx_limit, best));
          if (messages < 0 || tx_bytes > tx_limit) begin
            fail($sformatf(
                 "answer of %0d bytes within %0d is no run of firm messages",
                 tx_bytes,
                 tx_query.limit
                 ));
          end else if (settled(tx_session) && tx_bytes != best) begin
            fail($sformatf(
                 "settled answer of %0d bytes within %0d, expected %0d", tx_bytes, tx_limit, best));
          end else if (settled(tx_session)) begin
            count_maximal++;
          end
        end
        if (tx_bytes != 0 && int'(tx_answer.entries) < messages) begin
          fail($sformatf("answer of %0d entries for %0d messages", tx_answer.entries, messages));
        end
        if (tx_bytes == 0 || messages <= 0) begin
          if (tx_bytes != 0) begin
            fail("answer with bytes that match no messages, frame aborted");
            tx_abort = 1'b1;
          end
          tx_state = TX_IDLE;
          tx_wait  = $urandom_range(2);
        end else begin
          tx_messages = messages;
          tx_expect_words.delete();
          for (int i = 0; i < messages; i++) begin
            for (int b = 0; b < queue[tx_session][i].bytes.size(); b++) begin
              payload.push_back(queue[tx_session][i].bytes[b]);
            end
          end
          for (int w = 0; w < payload.size() / 8; w++) begin
            logic [WORD_W-1:0] word;
            for (int b = 0; b < 8; b++) word[8*b+:8] = payload[8*w+b];
            tx_expect_words.push_back(word);
          end
          sum_expect = checksum_sum(payload);
          sum_due = 2;
          tx_words_seen = 0;
          tx_state = TX_STREAM;
        end
      end
      TX_STREAM: begin
        if (tx_word_valid && tx_word_ready) begin
          if (tx_words_seen >= tx_expect_words.size()) begin
            fail("word past the end of the batch");
          end else if (tx_word !== tx_expect_words[tx_words_seen]) begin
            fail($sformatf(
                 "word %0d %h, expected %h", tx_words_seen, tx_word, tx_expect_words[tx_words_seen]
                 ));
          end
          if (tx_word_last != (tx_words_seen + 1 == tx_expect_words.size())) begin
            fail($sformatf(
                 "last flag %b on word %0d of %0d",
                 tx_word_last,
                 tx_words_seen,
                 tx_expect_words.size()
                 ));
          end
          tx_words_seen++;
          count_words++;
          if (tx_word_last) begin
            tx_state = TX_LAST;
            tx_wait  = $urandom_range(8);
          end
        end
      end
      default: ;
    endcase
  endtask

  task automatic check_flush_done();
    for (int s = 0; s < SESSIONS; s++) begin
      if (flush_done[s]) begin
        if (flushes_pending[s] == 0) begin
          fail($sformatf("session %0d flush done with no flush", s));
        end else if (has_doomed(session_t'(s)) || removals_for(s)) begin
          fail($sformatf("session %0d flush done with messages or events left", s));
        end else if (loss_pending[s] && queue[s].size() != 0) begin
          fail($sformatf("session %0d loss flush done with %0d messages queued", s, queue[s].size()
               ));
        end
        flushes_pending[s] = 0;
        loss_pending[s] = 0;
        reopen_at[s] = cycle + longint'($urandom_range(40, 5));
      end
    end
  endtask

  task automatic step();
    #1;
    drive_inputs();
    #(PERIOD - 3);
    check_and_update();
    @(posedge clk);
    cycle++;
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    push_valid = 1'b0;
    push_msg = '0;
    push_session = '0;
    verdict = '0;
    removal_ready = 1'b0;
    sw_send_valid = 1'b0;
    sw_send_session = '0;
    sw_send_length = MSG_LEN_W'(8);
    sw_message = '0;
    heartbeat_valid = 1'b0;
    heartbeat_session = '0;
    orders_off = '0;
    loss = '0;
    tx_query = '0;
    tx_word_ready = 1'b0;
    tx_commit = 1'b0;
    tx_abort = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      queue[s].delete();
      orders_open[s] = 1;
      session_up[s] = 1;
      flushes_pending[s] = 0;
      loss_pending[s] = 0;
      reopen_at[s] = -1;
      last_change[s] = 0;
      doom_rejected[s] = -1;
      rejected_cycle[s] = -1;
      rejected_bytes[s].delete();
    end
    removals.delete();
    verdicts_due.delete();
    sw_busy = 0;
    sw_taken = 0;
    heartbeat_taken = 0;
    tx_state = TX_IDLE;
    tx_wait = 0;
    sum_due = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  endtask

  // Stop new work, give every verdict, and let the transmit empty the queues
  task automatic drain();
    bit empty;
    push_percent = 0;
    flush_permille = 0;
    software_on = 0;
    heartbeats_on = 0;
    verdict_percent = 100;
    tx_percent = 100;
    ready_percent = 100;
    abort_percent = 0;
    for (int s = 0; s < SESSIONS; s++) begin
      if (flushes_pending[s] == 0) begin
        orders_open[s] = 1;
        session_up[s]  = 1;
      end
    end
    for (int guard = 0; guard < 40 * DEPTH * SESSIONS; guard++) begin
      step();
      empty = !sw_busy && !sw_send_valid && !heartbeat_valid && removals.size() == 0 &&
          tx_state == TX_IDLE && verdicts_due.size() == 0;
      for (int s = 0; s < SESSIONS; s++) begin
        empty &= queue[s].size() == 0 && flushes_pending[s] == 0 && free[s] == FREE_W'(DEPTH - 2) &&
            queue_empty[s];
      end
      if (empty) break;
    end
    if (!empty) begin
      fail("queues did not drain");
      for (int s = 0; s < SESSIONS; s++) begin
        $display("sendq: session %0d: %0d queued, %0d free, %0d flushes pending", s,
                 queue[s].size(), free[s], flushes_pending[s]);
      end
      $display("sendq: %0d events owed, software busy %b, transmit state %s", removals.size(),
               sw_busy, tx_state.name());
    end
  endtask

  int unsigned errors_before;

  task automatic run_phase(string name, int unsigned cycles);
    $display("sendq: phase %s", name);
    errors_before = errors;
    count_pushes = 0;
    count_commits = 0;
    count_aborts = 0;
    count_spec_commits = 0;
    count_late = 0;
    count_spec_rejects = 0;
    count_known_at_query = 0;
    count_removals = 0;
    count_flushes = 0;
    count_software = 0;
    count_heartbeats = 0;
    count_words = 0;
    count_maximal = 0;
    count_full = 0;
    count_head_removed = 0;
    count_head_short = 0;
    stimulus_on = 1;
    for (int i = 0; i < cycles; i++) begin
      step();
    end
    drain();
    $display(
        "sendq: %s: %0d pushes, %0d commits (%0d speculative), %0d aborts (%0d late, %0d rejected), %0d verdicts with the speculative query",
        name, count_pushes, count_commits, count_spec_commits, count_aborts, count_late,
        count_spec_rejects, count_known_at_query);
    $display("sendq: %s: %0d removal events, %0d flushes, %0d software, %0d heartbeats, %0d words",
             name, count_removals, count_flushes, count_software, count_heartbeats, count_words);
    $display(
        "sendq: %s: %0d cycles with more firm bytes than the head message, %0d with a removed head",
        name, count_head_short, count_head_removed);
    $display("sendq: %s: %0d maximal answers, %0d cycles with a queue full, %0d errors", name,
             count_maximal, count_full, errors - errors_before);
  endtask

  // Count the phase, which must reach its case with no error
  task automatic end_phase(string name, bit covered_check);
    if (errors == errors_before && covered_check) begin
      passed++;
    end else begin
      if (!covered_check) begin
        $display("sendq: %s: phase did not reach its case", name);
      end
      failed++;
    end
  endtask

  initial begin
    cycle = 0;
    next_count = 0;
    next_vseq = '0;
    errors = 0;
    reported = 0;
    passed = 0;
    failed = 0;
    rotate = 0;
    carry_cancels = 0;
    reset_all();
    @(posedge clk);

    // Firm messages only: batches, limits, commits and aborts
    push_percent = 60;
    verdict_percent = 0;
    reject_percent = 0;
    flush_permille = 0;
    tx_percent = 60;
    abort_percent = 15;
    ready_percent = 80;
    verdicts_on = 0;
    speculation_on = 0;
    software_on = 1;
    heartbeats_on = 1;
    carry_cancels = 1;
    run_phase("firm", 4000);
    end_phase("firm", count_commits > 20 && count_software > 2 && count_heartbeats > 2);

    carry_cancels = 0;

    // Verdicts in order with rejects, no speculation
    push_percent = 60;
    verdicts_on = 1;
    verdict_percent = 50;
    reject_percent = 25;
    software_on = 1;
    heartbeats_on = 1;
    run_phase("verdicts", 4000);
    end_phase("verdicts",
              count_removals > 50 && count_commits > 50 && count_head_short > 100 &&
              count_head_removed > 10);

    // Speculation with slow verdicts, so many arrive late
    push_percent = 15;
    verdict_percent = 8;
    reject_percent = 30;
    speculation_on = 1;
    tx_percent = 90;
    software_on = 1;
    heartbeats_on = 1;
    run_phase("speculation", 6000);
    end_phase("speculation", count_spec_commits > 5 && count_late > 5 && count_spec_rejects > 5 &&
              count_known_at_query > 0);

    // Full queues: the transmit seldom takes anything
    push_percent = 90;
    verdict_percent = 90;
    reject_percent = 5;
    speculation_on = 0;
    tx_percent = 2;
    software_on = 1;
    heartbeats_on = 1;
    run_phase("full", 4000);
    end_phase("full", count_full > 100);

    // Orders-off and loss under traffic, with speculation
    push_percent = 50;
    verdict_percent = 30;
    reject_percent = 20;
    speculation_on = 1;
    tx_percent = 60;
    flush_permille = 4;
    ready_percent = 60;
    software_on = 1;
    heartbeats_on = 1;
    run_phase("flush", 8000);
    end_phase("flush", count_flushes > 10 && count_removals > 20 && count_software > 2);

    // Everything at once with backpressure on the removal events
    push_percent = 70;
    verdict_percent = 40;
    reject_percent = 15;
    tx_percent = 70;
    flush_permille = 2;
    ready_percent = 40;
    abort_percent = 10;
    software_on = 1;
    heartbeats_on = 1;
    run_phase("mixed", 8000);
    end_phase("mixed", count_commits > 100);

    // Reset in mid-traffic, with a push in the first cycle after each release
    errors_before = errors;
    $display("sendq: phase reset");
    for (int round = 0; round < 4; round++) begin
      push_percent = 70;
      verdict_percent = 40;
      tx_percent = 70;
      flush_permille = 2;
      ready_percent = 70;
      software_on = 1;
      heartbeats_on = 1;
      stimulus_on = 1;
      repeat ($urandom_range(800, 200)) step();
      reset_all();
      @(posedge clk);
      push_percent = 100;
      step();
      $display("sendq: reset round %0d: pushed %b in the first cycle after reset", round,
               push_valid);
    end
    run_phase("after reset", 2000);
    end_phase("reset", count_pushes > 100);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
