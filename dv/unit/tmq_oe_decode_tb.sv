// Order-entry decoder and ring unit testbench

module tmq_oe_decode_tb;
  import tmq_oe_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned SESSIONS = CFG.sessions;
  localparam int unsigned RING_WORDS = CFG.rx_ring_bytes / 8;
  localparam int unsigned RING_W = $clog2(RING_WORDS);
  localparam int unsigned TX_WORDS = CFG.tx_ring_bytes / 8;
  localparam int unsigned TX_W = $clog2(TX_WORDS);
  localparam int unsigned PERIOD = 10;
  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned DRAIN_LIMIT = 200000;
  // Decoder cycles from the commit to the answer, the same for every answer kind. The rest of
  // the path from a segment's last beat to its ack or fill takes 9 cycles, which leaves 3 of the
  // 12 the specification allows.
  localparam int unsigned ANSWER_LATENCY = 3;

  typedef logic [WORD_W-1:0] word_t;

  typedef enum int unsigned {
    MODE_IDLE,
    MODE_STREAM,
    MODE_TX
  } mode_e;

  // Bad headers, each a length and a type
  localparam int unsigned BAD_CASES = 13;
  localparam logic [15:0] BAD_LENGTH[BAD_CASES] = '{
      16'd0,
      16'd4,
      16'd12,
      16'd63,
      16'd72,
      16'h8008,
      16'd16,
      16'd16,
      16'd8,
      16'd24,
      16'd16,
      16'd24,
      16'd32
  };
  localparam logic [7:0] BAD_TYPE[BAD_CASES] = '{
      8'h30,
      8'h30,
      8'h11,
      8'h15,
      8'h30,
      8'h30,
      MSG_HEARTBEAT,
      MSG_ACCEPTED,
      MSG_REPLACED,
      MSG_CANCELED,
      MSG_REJECTED,
      MSG_REJECTED,
      MSG_EXECUTED
  };

  logic clk;
  // verilator lint_off SYNCASYNCNET
  // The reset is asynchronous in the design and sampled by its assertions.
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  // Decoder ports
  logic [SESSIONS-1:0] start;
  logic [SESSIONS-1:0][SEQ_W-1:0] committed;
  logic [SESSIONS-1:0][SEQ_W-1:0] consumed;
  logic [SESSIONS-1:0] heartbeat;
  logic [SESSIONS-1:0] protocol_error;
  logic [SESSIONS-1:0] idle;
  logic                sw_written;
  int unsigned         sw_written_count;
  decode_error_t error;
  logic ring_read;
  logic [SESSION_W-1:0] ring_session;
  logic [RING_W-1:0] ring_address;
  logic [RX_READ_WORDS-1:0][WORD_W-1:0] ring_data;
  logic answer_valid;
  logic answer_ready;
  answer_t answer;
  logic sw_valid;
  logic [SESSION_W-1:0] sw_session;
  logic [MSG_LEN_W-1:0] sw_length;
  logic [31:0] sw_data;
  logic sw_pop;
  logic pop_enable;

  // Ring ports
  logic rx_write;
  logic [SESSION_W-1:0] rx_write_session;
  logic [RING_W-1:0] rx_write_address;
  word_t rx_write_data;
  logic tx_write;
  logic [SESSION_W-1:0] tx_write_session;
  logic [TX_W-1:0] tx_write_address;
  word_t tx_write_data;
  logic tx_read;
  logic [SESSION_W-1:0] tx_read_session;
  logic [TX_W-1:0] tx_read_address;
  word_t tx_read_data;

  // Stream model per session
  mode_e mode;
  word_t pending[SESSIONS][$];
  int unsigned written[SESSIONS];
  int unsigned commit_bytes[SESSIONS];
  answer_t expected_answers[SESSIONS][$];
  answer_t old_answers[SESSIONS][$];
  word_t expected_software[SESSIONS][$];
  int unsigned expected_lengths[SESSIONS][$];
  word_t old_software[SESSIONS][$];
  int unsigned old_lengths[SESSIONS][$];
  int unsigned expected_consumed[SESSIONS];
  int unsigned heartbeats_min[SESSIONS];
  int unsigned heartbeats_max[SESSIONS];
  int unsigned heartbeats_seen[SESSIONS];
  bit error_due[SESSIONS];
  decode_error_t error_expected[SESSIONS];
  bit stopped[SESSIONS];
  int unsigned start_guard[SESSIONS];
  int unsigned messages_left[SESSIONS];

  // Stimulus settings of the running phase
  int unsigned ready_percent;
  int unsigned pop_percent;
  int unsigned commit_percent;
  int unsigned write_percent;
  int unsigned restart_percent;
  bit commit_now;
  bit start_all_request;
  bit latency_armed;
  longint commit_edge;
  longint valid_edge;
  word_t next_word;
  logic [SESSIONS-1:0] start_next;
  int first;
  bit wrote;

  // Software message being popped
  word_t popped[$];
  logic [31:0] popped_low;
  bit popped_half;
  int unsigned pop_words_left;
  int unsigned pop_length;
  int unsigned pop_session;

  // Transmit ring model
  word_t tx_model[SESSIONS][TX_WORDS];
  bit tx_known[SESSIONS][TX_WORDS];
  bit tx_check_due;
  bit tx_check_now;
  bit tx_check_known_now;
  word_t tx_check_value_now;
  bit tx_check_known;
  word_t tx_check_value;

  // Results
  longint cycle;
  int unsigned errors;
  int unsigned reported;
  int unsigned answers_seen;
  int unsigned software_seen;
  int unsigned errors_seen;
  int unsigned restarts;
  int unsigned replays;
  int unsigned replays_need;
  int unsigned replays_answer;
  int unsigned replays_fifo;
  int unsigned tx_checks;
  int unsigned drops;
  int unsigned tx_same_cycle;
  int passed;
  int failed;

  tmq_oe_buffers #(
      .CFG(CFG)
  ) u_buffers (
      .clk               (clk),
      .rst_ni            (rst_n),
      .tx_write_i        (tx_write),
      .tx_write_session_i(tx_write_session),
      .tx_write_address_i(tx_write_address),
      .tx_write_data_i   (tx_write_data),
      .tx_read_i         (tx_read),
      .tx_read_session_i (tx_read_session),
      .tx_read_address_i (tx_read_address),
      .tx_read_data_o    (tx_read_data),
      .rx_write_i        (rx_write),
      .rx_write_session_i(rx_write_session),
      .rx_write_address_i(rx_write_address),
      .rx_write_data_i   (rx_write_data),
      .rx_read_i         (ring_read),
      .rx_read_session_i (ring_session),
      .rx_read_address_i (ring_address),
      .rx_read_data_o    (ring_data)
  );

  tmq_oe_decode #(
      .CFG(CFG)
  ) u_decode (
      .clk             (clk),
      .rst_ni          (rst_n),
      .start_i         (start),
      .committed_i     (committed),
      .consumed_o      (consumed),
      .heartbeat_o     (heartbeat),
      .protocol_error_o(protocol_error),
      .error_o         (error),
      .idle_o          (idle),
      .sw_written_o    (sw_written),
      .ring_read_o     (ring_read),
      .ring_session_o  (ring_session),
      .ring_address_o  (ring_address),
      .ring_data_i     (ring_data),
      .answer_valid_o  (answer_valid),
      .answer_ready_i  (answer_ready),
      .answer_o        (answer),
      .sw_valid_o      (sw_valid),
      .sw_session_o    (sw_session),
      .sw_length_o     (sw_length),
      .sw_data_o       (sw_data),
      .sw_pop_i        (sw_pop)
  );

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // Stop a run that never ends
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "decode: watchdog, no end after %0d cycles", WATCHDOG_CYCLES);
  end

  // Software pops only a word that is there
  assign sw_pop = sw_valid && pop_enable;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [31:0] token();
    return $urandom;
  endfunction

  task automatic mismatch(string message);
    errors++;
    if (reported < REPORT_LIMIT) begin
      $display("decode: cycle %0d: %s", cycle, message);
    end
    reported++;
  endtask

  // Queue one message of a kind; kind 7 draws one at random
  task automatic add_message(int unsigned s, int unsigned kind);
    answer_t expect_answer;
    word_t message[$];
    int unsigned length;
    logic [7:0] msg_type;
    logic [31:0] first_token;
    logic [31:0] second_token;
    if (s >= SESSIONS) begin
      mismatch($sformatf("message for session %0d", s));
      return;
    end
    if (kind == 7) begin
      kind = $urandom_range(99) < 50 ? $urandom_range(4) : ($urandom_range(99) < 20 ? 5 : 6);
    end
    expect_answer = '0;
    expect_answer.session = SESSION_W'(s);
    first_token = token();
    second_token = token();
    case (kind)
      0: begin
        msg_type = MSG_ACCEPTED;
        message.push_back({first_token, 8'h00, msg_type, 16'(LEN_ACCEPTED)});
        expect_answer.token = first_token;
      end
      1: begin
        msg_type = MSG_REPLACED;
        message.push_back({first_token, 8'h00, msg_type, 16'(LEN_REPLACED)});
        message.push_back({32'h0, second_token});
        expect_answer.token = first_token;
        expect_answer.new_token = second_token;
      end
      2: begin
        msg_type = MSG_CANCELED;
        message.push_back({first_token, 8'h00, msg_type, 16'(LEN_CANCELED)});
        expect_answer.token = first_token;
      end
      3: begin
        msg_type = MSG_REJECTED;
        expect_answer.reason = 8'($urandom_range(3) == 0 ? 1 : $urandom);
        message.push_back({first_token, expect_answer.reason, msg_type, 16'(LEN_REJECTED)});
        expect_answer.token = first_token;
      end
      4: begin
        msg_type = MSG_EXECUTED;
        expect_answer.quantity = $urandom;
        expect_answer.price = $urandom;
        expect_answer.leaves = $urandom_range(1) == 0 ? 32'h0 : $urandom;
        message.push_back({first_token, 8'h00, msg_type, 16'(LEN_EXECUTED)});
        message.push_back({expect_answer.price, expect_answer.quantity});
        message.push_back({32'h0, expect_answer.leaves});
        expect_answer.token = first_token;
      end
      5: begin
        msg_type = MSG_HEARTBEAT;
        message.push_back({40'h0, msg_type, 16'(LEN_HEARTBEAT)});
      end
      default: begin
        // Any type outside the inbound set, outbound types included
        do begin
          msg_type = 8'($urandom);
        end while (msg_type == MSG_HEARTBEAT ||
                   (msg_type >= MSG_ACCEPTED && msg_type <= MSG_EXECUTED));
        length = 8 * $urandom_range(MSG_MAX_WORDS, 1);
        message.push_back({32'($urandom), 8'($urandom), msg_type, 16'(length)});
        for (int unsigned index = 1; index < length / 8; index++) begin
          message.push_back({$urandom, $urandom});
        end
      end
    endcase
    expect_answer.msg_type = msg_type;

    // Record what the decoder must make of it
    if (kind <= 4) begin
      expected_answers[s].push_back(expect_answer);
    end else if (kind == 5) begin
      heartbeats_min[s]++;
      heartbeats_max[s]++;
    end else begin
      expected_lengths[s].push_back(message.size());
      foreach (message[index]) begin
        expected_software[s].push_back(message[index]);
      end
    end
    expected_consumed[s] += 8 * message.size();
    foreach (message[index]) begin
      pending[s].push_back(message[index]);
    end
  endtask

  // Queue a bad header and some words behind it, which must never be decoded
  task automatic add_bad(int unsigned s, int unsigned bad);
    if (s >= SESSIONS || bad >= BAD_CASES) begin
      mismatch($sformatf("bad case %0d for session %0d", bad, s));
      return;
    end
    error_due[s] = 1'b1;
    error_expected[s] = '{
        session: SESSION_W'(s),
        msg_type: BAD_TYPE[bad],
        length: BAD_LENGTH[bad]
    };
    pending[s].push_back({token(), 8'h00, BAD_TYPE[bad], BAD_LENGTH[bad]});
    repeat ($urandom_range(
        6, 1
    )) begin
      pending[s].push_back({$urandom, 8'h00, MSG_ACCEPTED, 16'(LEN_ACCEPTED)});
    end
  endtask

  // Forget a session's stream at a new connection; what was already decoded may still arrive
  task automatic forget_session(int unsigned s);
    if (s >= SESSIONS) begin
      mismatch($sformatf("restart of session %0d", s));
      return;
    end
    pending[s].delete();
    written[s] = 0;
    commit_bytes[s] = 0;
    expected_consumed[s] = 0;
    for (int index = 0; index < expected_answers[s].size(); index++) begin
      old_answers[s].push_back(expected_answers[s][index]);
    end
    for (int index = 0; index < expected_software[s].size(); index++) begin
      old_software[s].push_back(expected_software[s][index]);
    end
    for (int index = 0; index < expected_lengths[s].size(); index++) begin
      old_lengths[s].push_back(expected_lengths[s][index]);
    end
    expected_answers[s].delete();
    expected_software[s].delete();
    expected_lengths[s].delete();
    heartbeats_min[s] = heartbeats_seen[s];
    error_due[s] = 1'b0;
    stopped[s] = 1'b0;
    start_guard[s] = 3;
  endtask

  task automatic clear_model();
    for (int s = 0; s < SESSIONS; s++) begin
      pending[s].delete();
      written[s] = 0;
      commit_bytes[s] = 0;
      expected_answers[s].delete();
      old_answers[s].delete();
      expected_software[s].delete();
      expected_lengths[s].delete();
      old_software[s].delete();
      old_lengths[s].delete();
      expected_consumed[s] = 0;
      heartbeats_min[s] = 0;
      heartbeats_max[s] = 0;
      heartbeats_seen[s] = 0;
      error_due[s] = 1'b0;
      stopped[s] = 1'b0;
      start_guard[s] = 3;
      messages_left[s] = 0;
    end
    popped.delete();
    popped_half = 1'b0;
    pop_words_left = 0;
  endtask

  // Check an answer against the session's next one
  task automatic check_answer(answer_t seen);
    int unsigned s;
    s = int'(seen.session);
    answers_seen++;
    if (s >= SESSIONS) begin
      mismatch($sformatf("answer for session %0d", s));
      return;
    end
    // An earlier connection's answers arrive as a prefix of each connection's list
    for (int index = 0; index < old_answers[s].size(); index++) begin
      if (seen == old_answers[s][index]) begin
        repeat (index + 1) void'(old_answers[s].pop_front());
        return;
      end
    end
    old_answers[s].delete();
    if (stopped[s] && expected_answers[s].size() == 0) begin
      mismatch($sformatf("answer %p from stopped session %0d", seen, s));
    end else if (expected_answers[s].size() == 0) begin
      mismatch($sformatf("answer %p not expected", seen));
    end else if (seen !== expected_answers[s][0]) begin
      mismatch($sformatf("answer %p, expected %p", seen, expected_answers[s][0]));
      void'(expected_answers[s].pop_front());
    end else begin
      void'(expected_answers[s].pop_front());
    end
  endtask

  // Check a whole software message against the session's next one
  task automatic check_software(int unsigned s, int unsigned length);
    bit old_match;
    software_seen++;
    if (popped.size() * 8 != length) begin
      mismatch($sformatf("software message of %0d words with length %0d", popped.size(), length));
      return;
    end
    if (s >= SESSIONS) begin
      mismatch($sformatf("software message for session %0d", s));
      return;
    end
    // The same for an earlier connection's software messages
    while (old_lengths[s].size() != 0) begin
      old_match = old_lengths[s][0] == popped.size();
      foreach (popped[index]) begin
        if (old_match && popped[index] !== old_software[s][index]) begin
          old_match = 1'b0;
        end
      end
      repeat (old_lengths[s][0]) void'(old_software[s].pop_front());
      void'(old_lengths[s].pop_front());
      if (old_match) begin
        return;
      end
    end
    if (expected_lengths[s].size() == 0) begin
      mismatch($sformatf("software message of %0d bytes from session %0d not expected", length, s));
      return;
    end
    if (expected_lengths[s][0] != popped.size()) begin
      mismatch($sformatf(
               "software message of %0d words, expected %0d", popped.size(), expected_lengths[s][0]
               ));
    end
    foreach (popped[index]) begin
      if (index < expected_software[s].size() && popped[index] !== expected_software[s][index]) begin
        mismatch($sformatf(
                 "software word %0d of session %0d: %h, expected %h",
                 index,
                 s,
                 popped[index],
                 expected_software[s][index]
                 ));
      end
    end
    repeat (expected_lengths[s][0]) void'(expected_software[s].pop_front());
    void'(expected_lengths[s].pop_front());
  endtask

  // Check the outputs at every edge, then drive the inputs for the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start <= '0;
      committed <= '0;
      rx_write <= 1'b0;
      rx_write_session <= '0;
      rx_write_address <= '0;
      rx_write_data <= '0;
      tx_write <= 1'b0;
      tx_write_session <= '0;
      tx_write_address <= '0;
      tx_write_data <= '0;
      tx_read <= 1'b0;
      tx_read_session <= '0;
      tx_read_address <= '0;
      tx_check_due <= 1'b0;
      tx_check_now <= 1'b0;
      answer_ready <= 1'b0;
      pop_enable <= 1'b0;
    end else begin
      cycle++;

      // Latency probe
      if (latency_armed && answer_valid && valid_edge == 0) begin
        valid_edge = cycle;
      end

      // Answers
      if (answer_valid && answer_ready) begin
        check_answer(answer);
      end

      // Heartbeats and protocol errors
      for (int s = 0; s < SESSIONS; s++) begin
        if (heartbeat[s]) begin
          heartbeats_seen[s]++;
          if (heartbeats_seen[s] > heartbeats_max[s]) begin
            mismatch($sformatf("heartbeat %0d of session %0d not expected", heartbeats_seen[s], s));
          end
        end
        if (protocol_error[s]) begin
          errors_seen++;
          if (!error_due[s] || stopped[s]) begin
            mismatch($sformatf("protocol error of session %0d not expected", s));
          end else if (error !== error_expected[s]) begin
            mismatch($sformatf("protocol error %p, expected %p", error, error_expected[s]));
          end
          stopped[s] = 1'b1;
        end
      end

      // Software words, low half first
      if (sw_pop) begin
        if (pop_words_left == 0) begin
          pop_length = int'(sw_length);
          pop_session = int'(sw_session);
          pop_words_left = pop_length / 4;
          popped.delete();
          if (pop_length < 8 || pop_length > MSG_MAX_BYTES || pop_length % 8 != 0) begin
            mismatch($sformatf("software head length %0d", pop_length));
            pop_words_left = 2;
          end
        end else if (int'(sw_session) != pop_session || int'(sw_length) != pop_length) begin
          mismatch("software head session or length changed inside a message");
        end
        if (popped_half) begin
          popped.push_back({sw_data, popped_low});
        end else begin
          popped_low = sw_data;
        end
        popped_half = !popped_half;
        pop_words_left--;
        if (pop_words_left == 0) begin
          check_software(pop_session, pop_length);
          popped.delete();
        end
      end

      // Reads only of committed words the decoder has not finished
      if (ring_read) begin
        int s;
        int unsigned done_words;
        int unsigned offset;
        s = int'(ring_session);
        if (s >= SESSIONS) begin
          mismatch($sformatf("ring read of session %0d", s));
        end else if (start_guard[s] == 0) begin
          done_words = consumed[s] / 8;
          offset = (int'(ring_address) + RING_WORDS - done_words % RING_WORDS) % RING_WORDS;
          if (offset >= committed[s] / 8 - done_words) begin
            mismatch($sformatf(
                     "ring read of session %0d at %0d, consumed %0d, committed %0d",
                     s,
                     ring_address,
                     consumed[s],
                     committed[s]
                     ));
          end
        end
      end

      // Consumed counts move forward within the committed bytes
      for (int s = 0; s < SESSIONS; s++) begin
        if (start_guard[s] == 0 && (consumed[s] > committed[s] || consumed[s] % 8 != 0)) begin
          mismatch($sformatf(
                   "session %0d consumed %0d of %0d committed", s, consumed[s], committed[s]));
        end
      end

      // Replays seen inside the decoder, for the phase summaries
      if (u_decode.fifo_drop) begin
        drops++;
      end
      if (u_decode.reject) begin
        replays++;
        if (u_decode.set_need && !u_decode.set_wait_fifo) replays_need++;
        if (u_decode.set_wait_answer) replays_answer++;
        if (u_decode.set_wait_fifo) replays_fifo++;
      end

      // Transmit ring data in the cycle after the RAM takes the read
      if (tx_check_now) begin
        tx_checks++;
        if (tx_check_known_now && tx_read_data !== tx_check_value_now) begin
          mismatch($sformatf("transmit ring read %h, expected %h", tx_read_data, tx_check_value_now
                   ));
        end
      end
      tx_check_now <= tx_check_due;
      tx_check_known_now <= tx_check_known;
      tx_check_value_now <= tx_check_value;

      start_next = start_all_request ? '1 : '0;
      start_all_request = 1'b0;
      answer_ready <= chance(ready_percent);
      pop_enable <= chance(pop_percent);
      rx_write <= 1'b0;
      tx_write <= 1'b0;
      tx_read <= 1'b0;
      tx_check_due <= 1'b0;
      for (int s = 0; s < SESSIONS; s++) begin
        if (start_guard[s] != 0) begin
          start_guard[s]--;
        end
      end

      if (mode == MODE_STREAM) begin

        // Restart a connection now and then
        for (int s = 0; s < SESSIONS; s++) begin
          if (restart_percent != 0 && chance(restart_percent) && written[s] != 0) begin
            start_next[s] = 1'b1;
            restarts++;
            forget_session(s);
            messages_left[s] = $urandom_range(30, 5);
          end
        end

        // Top up each stream
        for (int s = 0; s < SESSIONS; s++) begin
          while (messages_left[s] != 0 && pending[s].size() < 2 * MSG_MAX_WORDS) begin
            add_message(s, 7);
            messages_left[s]--;
          end
        end

        // Write one word of a session with room in its ring
        wrote = 1'b0;
        first = $urandom_range(SESSIONS - 1);
        if (chance(write_percent)) begin
          for (int step = 0; step < SESSIONS; step++) begin
            int s;
            s = (first + step) % SESSIONS;
            if (!wrote && !start_next[s] && pending[s].size() != 0 &&
                written[s] - consumed[s] / 8 < RING_WORDS && start_guard[s] == 0) begin
              rx_write <= 1'b1;
              rx_write_session <= SESSION_W'(s);
              rx_write_address <= RING_W'(written[s] % RING_WORDS);
              next_word = pending[s].pop_front();
              rx_write_data <= next_word;
              written[s]++;
              wrote = 1'b1;
            end
          end
        end

        // Commit in random steps, often inside a word or a message
        for (int s = 0; s < SESSIONS; s++) begin
          if (!start_next[s] && commit_bytes[s] < 8 * written[s] && (commit_now || chance(
                  commit_percent
              ))) begin
            if (commit_now || chance(40)) begin
              commit_bytes[s] = 8 * written[s];
            end else begin
              commit_bytes[s] = $urandom_range(8 * written[s], commit_bytes[s] + 1);
            end
            commit_edge = cycle;
          end
        end
      end

      // Random transmit ring traffic, with reads that meet writes
      if (mode == MODE_TX) begin
        bit read_now;
        int unsigned write_session;
        int unsigned write_address;
        int unsigned read_session;
        int unsigned read_address;
        write_session = $urandom_range(SESSIONS - 1);
        write_address = $urandom_range(TX_WORDS - 1);
        read_session = chance(30) ? write_session : $urandom_range(SESSIONS - 1);
        read_address = read_session == write_session && chance(50) ? write_address :
            $urandom_range(TX_WORDS - 1);
        read_now = chance(70);
        if (read_now) begin
          tx_read <= 1'b1;
          tx_read_session <= SESSION_W'(read_session);
          tx_read_address <= TX_W'(read_address);
          tx_check_due <= 1'b1;
          tx_check_known <= tx_known[read_session][read_address];
          tx_check_value <= tx_model[read_session][read_address];
        end
        if (chance(70)) begin
          word_t value;
          value = {$urandom, $urandom};
          tx_write <= 1'b1;
          tx_write_session <= SESSION_W'(write_session);
          tx_write_address <= TX_W'(write_address);
          tx_write_data <= value;
          tx_model[write_session][write_address] = value;
          tx_known[write_session][write_address] = 1'b1;
          if (read_now && read_session == write_session && read_address == write_address) begin
            tx_same_cycle++;
          end
        end
      end

      start <= start_next;
      for (int s = 0; s < SESSIONS; s++) begin
        committed[s] <= SEQ_W'(commit_bytes[s]);
      end
    end
  end

  // Wait until every stream is written, committed and decoded
  function automatic bit drained();
    if (popped.size() != 0 || pop_words_left != 0 || answer_valid || sw_valid) begin
      return 1'b0;
    end
    for (int s = 0; s < SESSIONS; s++) begin
      if (messages_left[s] != 0 || pending[s].size() != 0 || commit_bytes[s] != 8 * written[s] ||
          expected_software[s].size() != 0 || expected_answers[s].size() != 0 ||
          consumed[s] != expected_consumed[s] || error_due[s] != stopped[s]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain(string phase);
    int unsigned guard;
    guard = 0;
    while (!drained() && guard < DRAIN_LIMIT) begin
      @(posedge clk);
      guard++;
    end
    repeat (20) @(posedge clk);
    if (!drained()) begin
      mismatch($sformatf("%s did not drain", phase));
      for (int s = 0; s < SESSIONS; s++) begin
        $display(
            "decode: session %0d: %0d pending, %0d written, committed %0d, consumed %0d of %0d, %0d answers and %0d software messages left",
            s, pending[s].size(), written[s], commit_bytes[s], consumed[s], expected_consumed[s],
            expected_answers[s].size(), expected_lengths[s].size());
      end
    end
  endtask

  // Count software messages as the FIFO takes them
  always @(posedge clk) begin
    if (rst_n && sw_written) begin
      sw_written_count++;
    end
  end

  // Check what a drained phase left behind
  task automatic check_drained();
    for (int s = 0; s < SESSIONS; s++) begin
      if (!idle[s]) begin
        mismatch($sformatf("session %0d not idle after draining", s));
      end
      if (consumed[s] != expected_consumed[s]) begin
        mismatch($sformatf(
                 "session %0d consumed %0d, expected %0d", s, consumed[s], expected_consumed[s]));
      end
      if (heartbeats_seen[s] < heartbeats_min[s] || heartbeats_seen[s] > heartbeats_max[s]) begin
        mismatch($sformatf(
                 "session %0d heartbeats %0d, expected %0d to %0d",
                 s,
                 heartbeats_seen[s],
                 heartbeats_min[s],
                 heartbeats_max[s]
                 ));
      end
      if (error_due[s] != stopped[s]) begin
        mismatch($sformatf(
                 "session %0d protocol error %0d, expected %0d", s, stopped[s], error_due[s]));
      end
    end
  endtask

  task automatic settings(int unsigned ready, int unsigned pop, int unsigned commit,
                          int unsigned write, int unsigned restart);
    ready_percent = ready;
    pop_percent = pop;
    commit_percent = commit;
    write_percent = write;
    restart_percent = restart;
  endtask

  task automatic start_phase(string phase);
    $display("decode: %s", phase);
    errors = 0;
    answers_seen = 0;
    software_seen = 0;
    sw_written_count = 0;
    errors_seen = 0;
    restarts = 0;
    replays = 0;
    replays_need = 0;
    replays_answer = 0;
    replays_fifo = 0;
    tx_checks = 0;
    tx_same_cycle = 0;
    drops = 0;
  endtask

  task automatic end_phase(string phase, bit covered);
    $display(
        "decode: %s: %0d answers, %0d software messages, %0d errors, %0d restarts, %0d replays (%0d commit, %0d answer, %0d FIFO), %0d mismatches",
        phase, answers_seen, software_seen, errors_seen, restarts, replays, replays_need,
        replays_answer, replays_fifo, errors);
    if (!covered) begin
      $display("decode: %s: phase did not reach its case", phase);
    end
    // Every message read by software was counted into the FIFO, dropped ones aside
    if (sw_written_count + drops < software_seen) begin
      mismatch($sformatf("%0d software messages counted into the FIFO, %0d read",
                         sw_written_count, software_seen));
    end
    if (errors == 0 && covered) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  // Restart every session with an empty stream, as at a new connection
  task automatic restart_all();
    @(posedge clk);
    #1;
    for (int s = 0; s < SESSIONS; s++) begin
      forget_session(s);
      old_answers[s].delete();
      old_software[s].delete();
      old_lengths[s].delete();
    end
    start_all_request = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // Latency from the commit to the answer, with the decoder idle and the port ready
  task automatic measure_latency(int unsigned kind, int unsigned limit, string name);
    settings(100, 100, 0, 100, 0);
    add_message(0, kind);
    while (pending[0].size() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    #1;
    valid_edge = 0;
    latency_armed = 1'b1;
    commit_now = 1'b1;
    @(posedge clk);
    #1;
    commit_now = 1'b0;
    while (valid_edge == 0) @(posedge clk);
    latency_armed = 1'b0;
    $display("decode: %s answer valid %0d cycles after its commit", name,
             valid_edge - commit_edge - 1);
    if (valid_edge - commit_edge - 1 != longint'(limit)) begin
      mismatch($sformatf("%s latency %0d, expected %0d", name, valid_edge - commit_edge - 1, limit
               ));
    end
    drain(name);
  endtask

  task automatic phase_directed();
    start_phase("directed: every kind on every session, then latency");
    mode = MODE_STREAM;
    settings(100, 100, 100, 100, 0);
    for (int s = 0; s < SESSIONS; s++) begin
      for (int unsigned kind = 0; kind <= 6; kind++) begin
        add_message(s, kind);
      end
    end
    drain("directed");
    check_drained();
    measure_latency(0, ANSWER_LATENCY, "ACCEPTED");
    measure_latency(1, ANSWER_LATENCY, "REPLACED");
    measure_latency(2, ANSWER_LATENCY, "CANCELED");
    measure_latency(3, ANSWER_LATENCY, "REJECTED");
    measure_latency(4, ANSWER_LATENCY, "EXECUTED");
    check_drained();
    end_phase("directed", answers_seen == 5 * SESSIONS + 5 && software_seen == SESSIONS);
  endtask

  task automatic phase_random(int unsigned blocks);
    start_phase("random: all kinds, split commits, back-pressure");
    mode = MODE_STREAM;
    for (int unsigned block = 0; block < blocks; block++) begin
      case (block % 4)
        0: settings(100, 100, 30, 90, 0);
        1: settings(30, 20, 20, 100, 0);
        2: settings(90, 60, 5, 70, 0);
        default:
        settings($urandom_range(100, 5), $urandom_range(100, 5), $urandom_range(60, 2),
                 $urandom_range(100, 30), 0);
      endcase
      for (int s = 0; s < SESSIONS; s++) begin
        messages_left[s] = $urandom_range(120, 20);
      end
      drain("random");
      check_drained();
    end
    end_phase("random", replays_need != 0 && replays_answer != 0 && answers_seen > 100);
  endtask

  // Answers and heartbeats of all sessions written ahead and committed at once, port ready
  task automatic phase_throughput();
    longint first_edge;
    int unsigned words;
    real rate;
    start_phase("throughput: committed answers on every session");
    mode = MODE_STREAM;
    settings(100, 100, 0, 100, 0);
    for (int s = 0; s < SESSIONS; s++) begin
      repeat (60) add_message(s, $urandom_range(5));
    end
    words = 0;
    for (int s = 0; s < SESSIONS; s++) begin
      words += pending[s].size();
    end
    while (pending[0].size() + pending[1].size() + pending[2].size() + pending[3].size() != 0) begin
      @(posedge clk);
    end
    #1;
    commit_now = 1'b1;
    @(posedge clk);
    #1;
    commit_now = 1'b0;
    first_edge = cycle;
    while (!drained()) @(posedge clk);
    rate = real'(words) / real'(cycle - first_edge);
    $display("decode: throughput: %0d words in %0d cycles, %0.2f words a cycle", words,
             cycle - first_edge, rate);
    drain("throughput");
    check_drained();
    end_phase("throughput", rate > 0.9);
  endtask

  task automatic phase_software_full();
    start_phase("software FIFO: pops held until the decoder waits");
    mode = MODE_STREAM;
    settings(100, 0, 50, 100, 0);
    for (int s = 0; s < SESSIONS; s++) begin
      repeat (12) add_message(s, 6);
      repeat (4) add_message(s, 7);
    end
    repeat (600) @(posedge clk);
    settings(100, 50, 50, 100, 0);
    drain("software FIFO");
    check_drained();
    end_phase("software FIFO", replays_fifo != 0 && software_seen >= 12 * SESSIONS);
  endtask

  task automatic phase_errors();
    start_phase("protocol errors: every bad length");
    mode = MODE_STREAM;
    for (int unsigned bad = 0; bad < BAD_CASES; bad++) begin
      int unsigned s;
      s = bad % SESSIONS;
      settings(80, 80, 40, 100, 0);
      for (int other = 0; other < SESSIONS; other++) begin
        repeat ($urandom_range(6, 1)) add_message(other, 7);
      end
      add_bad(s, bad);
      drain("protocol errors");
      check_drained();

      // Restart the stopped session and show it decodes again
      restart_all();
      repeat ($urandom_range(5, 2)) add_message(s, 7);
      add_message(s, 0);
      drain("protocol errors, after the restart");
      check_drained();
    end
    end_phase("protocol errors", errors_seen == BAD_CASES);
  endtask

  task automatic phase_restart(int unsigned blocks);
    start_phase("restarts: new connections in mid-stream");
    mode = MODE_STREAM;
    for (int unsigned block = 0; block < blocks; block++) begin
      settings($urandom_range(100, 30), $urandom_range(100, 30), 30, 100, 1);
      for (int s = 0; s < SESSIONS; s++) begin
        messages_left[s] = $urandom_range(60, 10);
      end
      repeat (2000) @(posedge clk);
      restart_percent = 0;
      drain("restarts");
      check_drained();
    end
    $display("decode: restarts: %0d software messages cut short", drops);
    end_phase("restarts", restarts >= 10 && drops != 0);
  endtask

  task automatic phase_reset(int unsigned rounds);
    int unsigned resets;
    start_phase("reset: in mid-traffic, then a commit in the first cycle after it");
    mode   = MODE_STREAM;
    resets = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      settings(60, 60, 30, 100, 0);
      for (int s = 0; s < SESSIONS; s++) begin
        messages_left[s] = 40;
      end
      repeat ($urandom_range(400, 50)) @(posedge clk);
      #2;
      rst_n = 1'b0;
      clear_model();
      repeat (3) @(posedge clk);
      #1;
      rst_n = 1'b1;
      resets++;

      // A message committed at the first edge after the reset
      settings(100, 100, 100, 100, 0);
      add_message(round % SESSIONS, 0);
      add_message(round % SESSIONS, 6);
      drain("reset");
      check_drained();
    end
    end_phase("reset", resets == rounds);
  endtask

  task automatic phase_tx(int unsigned cycles);
    start_phase("transmit ring: writes and reads, some in one cycle at one word");
    mode = MODE_TX;
    repeat (cycles) @(posedge clk);
    mode = MODE_IDLE;
    @(posedge clk);
    $display("decode: transmit ring: %0d reads checked, %0d met a write to the same word",
             tx_checks, tx_same_cycle);
    end_phase("transmit ring", tx_checks > cycles / 2 && tx_same_cycle != 0);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("decode: %0d sessions, rings of %0d words, software FIFO of %0d words, seed %0d",
             SESSIONS, RING_WORDS, CFG.software_depth, seed);
    passed = 0;
    failed = 0;
    cycle = 0;
    reported = 0;
    mode = MODE_IDLE;
    commit_now = 1'b0;
    start_all_request = 1'b0;
    latency_armed = 1'b0;
    valid_edge = 0;
    tx_check_known = 1'b0;
    tx_check_value = '0;
    popped_low = '0;
    pop_length = 0;
    pop_session = 0;
    settings(100, 100, 0, 0, 0);
    clear_model();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    restart_all();

    phase_directed();
    phase_random(8);
    phase_throughput();
    phase_software_full();
    phase_errors();
    phase_restart(4);
    phase_reset(4);
    phase_tx(3000);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("decoder unit test failed");
    end
    $finish;
  end

endmodule
