// Order-entry testbench

module tmq_oe_tb;
  timeunit 1ns; timeprecision 1ps;

  // Tests ignore outputs of tasks where they check nothing about them
  /* verilator lint_off UNUSEDSIGNAL */
  import tmq_oe_model_pkg::*;
  import tmq_oe_tb_pkg::*;
  import tmq_oe_exchange_pkg::tmq_oe_exchange;

  // Default sizes of the block
  localparam sizes_t SIZES = '{
      instruments: 1024,
      sessions: 4,
      queue_depth: 32,
      report_depth: 32,
      verdict_depth: 32
  };

  // Ports open by cycle instruments + 16 after the release
  localparam longint READY_LIMIT = longint'(SIZES.instruments) + 16;

  // Clock at 575 MHz, period 1.739 ns
  logic clk = 1'b0;
  always begin
    #0.870 clk = 1'b1;
    #0.869 clk = 1'b0;
  end

  // Reset falls just after time 0 so that flops with an asynchronous reset see an edge
  logic rst_ni = 1'b1;
  initial #0.1 rst_ni = 1'b0;

  // Cycle counters: cycle restarts at every reset, clock_count never does
  longint cycle = -1;
  longint clock_count = 0;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) cycle <= -1;
    else cycle <= cycle + 1;
  end

  always @(posedge clk) clock_count <= clock_count + 1;

  always @(cycle) tmq_oe_log::cycle = cycle;

  // Ports
  logic         req_valid;
  logic         req_ready;
  logic [127:0] req_data;
  logic         verdict_valid;
  logic         verdict_ready;
  logic [ 15:0] verdict_data;
  logic         ack_valid;
  logic         ack_ready;
  logic [ 63:0] ack_data;
  logic         fill_valid;
  logic         fill_ready;
  logic [ 63:0] fill_data;
  logic         tx_valid;
  logic         tx_ready;
  logic [ 63:0] tx_data;
  logic [  7:0] tx_keep;
  logic         tx_last;
  logic         tx_abort;
  logic         rx_valid;
  logic [ 63:0] rx_data;
  logic [  7:0] rx_keep;
  logic         rx_last;
  logic         rx_error;
  logic         irq;
  logic         awvalid;
  logic         awready;
  logic [ 11:0] awaddr;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic [ 31:0] wdata;
  logic [  3:0] wstrb;
  logic         bvalid;
  logic         bready;
  logic [  1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic [ 11:0] araddr;
  logic [  2:0] arprot;
  logic         rvalid;
  logic         rready;
  logic [ 31:0] rdata;
  logic [  1:0] rresp;

  // Design under test at its default sizes
  tmq_oe_top u_dut (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req_data),
      .verdict_valid_i(verdict_valid),
      .verdict_ready_o(verdict_ready),
      .verdict_i      (verdict_data),
      .ack_valid_o    (ack_valid),
      .ack_ready_i    (ack_ready),
      .ack_o          (ack_data),
      .fill_valid_o   (fill_valid),
      .fill_ready_i   (fill_ready),
      .fill_o         (fill_data),
      .mac_tx_valid_o (tx_valid),
      .mac_tx_ready_i (tx_ready),
      .mac_tx_data_o  (tx_data),
      .mac_tx_keep_o  (tx_keep),
      .mac_tx_last_o  (tx_last),
      .mac_tx_abort_o (tx_abort),
      .mac_rx_valid_i (rx_valid),
      .mac_rx_data_i  (rx_data),
      .mac_rx_keep_i  (rx_keep),
      .mac_rx_last_i  (rx_last),
      .mac_rx_error_i (rx_error),
      .irq_o          (irq),
      .s_axi_awvalid  (awvalid),
      .s_axi_awready  (awready),
      .s_axi_awaddr   (awaddr),
      .s_axi_awprot   (awprot),
      .s_axi_wvalid   (wvalid),
      .s_axi_wready   (wready),
      .s_axi_wdata    (wdata),
      .s_axi_wstrb    (wstrb),
      .s_axi_bvalid   (bvalid),
      .s_axi_bready   (bready),
      .s_axi_bresp    (bresp),
      .s_axi_arvalid  (arvalid),
      .s_axi_arready  (arready),
      .s_axi_araddr   (araddr),
      .s_axi_arprot   (arprot),
      .s_axi_rvalid   (rvalid),
      .s_axi_rready   (rready),
      .s_axi_rdata    (rdata),
      .s_axi_rresp    (rresp)
  );

  // Writes queued with u_axi.write_on_start wait for this cycle, so a test can place a handshake
  longint       axi_hold_until = -1;
  logic         axi_start;
  assign axi_start = cycle >= axi_hold_until;
  logic [  1:0] resp_unused;

  // Port properties
  logic verdicts_on_shadow = 1'b0;
  logic one_per_side = 1'b1;

  tmq_oe_props #(
      .INSTRUMENTS(SIZES.instruments)
  ) u_props (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req_data),
      .verdict_valid_i(verdict_valid),
      .verdict_ready_o(verdict_ready),
      .verdict_i      (verdict_data),
      .ack_valid_o    (ack_valid),
      .ack_ready_i    (ack_ready),
      .ack_o          (ack_data),
      .fill_valid_o   (fill_valid),
      .fill_ready_i   (fill_ready),
      .fill_o         (fill_data),
      .mac_tx_valid_o (tx_valid),
      .mac_tx_ready_i (tx_ready),
      .mac_tx_data_o  (tx_data),
      .mac_tx_keep_o  (tx_keep),
      .mac_tx_last_o  (tx_last),
      .mac_tx_abort_o (tx_abort),
      .mac_rx_valid_i (rx_valid),
      .mac_rx_keep_i  (rx_keep),
      .mac_rx_last_i  (rx_last),
      .verdicts_on_i  (verdicts_on_shadow),
      .one_per_side_i (one_per_side)
  );

  // Bus-functional models
  tmq_oe_request_source u_source (
      .clk    (clk),
      .rst_ni (rst_ni),
      .cycle_i(cycle),
      .valid_o(req_valid),
      .ready_i(req_ready),
      .data_o (req_data)
  );

  tmq_oe_verdict_source u_verdicts (
      .clk    (clk),
      .rst_ni (rst_ni),
      .cycle_i(cycle),
      .valid_o(verdict_valid),
      .ready_i(verdict_ready),
      .data_o (verdict_data)
  );

  tmq_oe_sink u_ack_sink (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(ack_valid),
      .ready_o(ack_ready)
  );

  tmq_oe_sink u_fill_sink (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(fill_valid),
      .ready_o(fill_ready)
  );

  tmq_oe_mac_tx_sink u_tx (
      .clk    (clk),
      .rst_ni (rst_ni),
      .cycle_i(cycle),
      .valid_i(tx_valid),
      .ready_o(tx_ready),
      .data_i (tx_data),
      .keep_i (tx_keep),
      .last_i (tx_last),
      .abort_i(tx_abort)
  );

  tmq_oe_mac_rx_driver u_rx (
      .clk    (clk),
      .rst_ni (rst_ni),
      .cycle_i(cycle),
      .valid_o(rx_valid),
      .data_o (rx_data),
      .keep_o (rx_keep),
      .last_o (rx_last),
      .error_o(rx_error)
  );

  tmq_axi_lite_master u_axi (
      .clk    (clk),
      .cycle_i(cycle),
      .start_i(axi_start),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .awprot (awprot),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp)
  );

  // Test state
  tmq_oe_model    model;
  tmq_oe_exchange exchange;
  string          test_name = "oe_smoke";
  int unsigned    seed = 1;
  longint         deadline = 400000;
  bit             finished = 1'b0;

  // Writes between handshake and response, with the model's answer where it gives one
  typedef struct {
    logic [11:0] address;
    logic [31:0] data;
    bit          judged;
    bit          refused;
    longint      cycle;
  } write_t;

  write_t      writes_open                 [             $];
  logic [31:0] staged_index = '0;
  logic [31:0] staged_flags = '0;
  logic [31:0] staged_security = '0;
  logic [31:0] software_buffer             [          16];
  int unsigned answers_consumed            [MAX_SESSIONS];
  longint      answer_bytes                [MAX_SESSIONS];
  bit          ready_seen = 1'b0;
  longint      ready_cycle = -1;

  // Valid cycles of the ack and fill heads, and the last request handshake
  longint      ack_since = -1;
  longint      fill_since = -1;
  longint      last_request_cycle = -1;
  longint      last_ack_cycle = -1;
  longint      last_fill_cycle = -1;
  frame_t      frames_seen                 [             $];
  bit          keep_frames = 1'b0;

  // Totals
  longint      requests = 0;
  longint      acks = 0;
  longint      fills = 0;
  longint      verdicts = 0;

  // Automatic verdicts: pass ratio, delays and wrong slots, each in per mille
  bit          verdicts_auto = 1'b0;
  int unsigned verdict_pass_permille = 1000;
  int unsigned verdict_delay_min = 1;
  int unsigned verdict_delay_max = 4;
  int unsigned verdict_late_permille = 0;
  int unsigned verdict_mismatch_permille = 0;

  function automatic void fail(string message);
    tmq_oe_log::fail(message);
  endfunction

  function automatic void note(string message);
    tmq_oe_log::note(message);
  endfunction

  // Cuts waiting for the frame on the wire at their write, each frame named by its first beat's
  // cycle, and the first beat's cycle of the last frame taken
  int     cut_command[MAX_SESSIONS] = '{default: 0};
  longint cut_write_cycle[MAX_SESSIONS];
  longint cut_frame_start[MAX_SESSIONS];
  longint last_frame_start = -1;

  // Forget everything that a reset of the block discards
  function automatic void reset_scoreboard();
    if (model != null) model.reset();
    writes_open.delete();
    ready_seen = 1'b0;
    ready_cycle = -1;
    ack_since = -1;
    fill_since = -1;
    verdicts_on_shadow = 1'b0;
    foreach (cut_command[s]) cut_command[s] = 0;
    last_frame_start = -1;
  endfunction

  always @(negedge rst_ni) reset_scoreboard();

  // Frames towards the block wait between frames until this cycle, so a test can place a last beat
  longint      rx_hold_until = -1;

  // Exchange: each beat taken, then the next receive beat, then its timers, once a cycle
  logic        tx_taken = 1'b0;
  logic [63:0] tx_taken_data;
  logic [ 7:0] tx_taken_keep;
  logic        tx_taken_last;
  logic        tx_taken_abort;

  always @(posedge clk) begin
    tx_taken = rst_ni && tx_valid && tx_ready;
    tx_taken_data = tx_data;
    tx_taken_keep = tx_keep;
    tx_taken_last = tx_last;
    tx_taken_abort = tx_abort;
  end

  always @(negedge clk) begin
    logic [63:0] data;
    logic [ 7:0] keep;
    bit          last;
    bit          error;
    bit          valid;
    if (exchange != null) begin
      if (tx_taken) exchange.put_tx_beat(tx_taken_data, tx_taken_keep, tx_taken_last, tx_taken_abort);
      tx_taken = 1'b0;
      if (cycle < rx_hold_until && exchange.rx_idle()) valid = 1'b0;
      else valid = exchange.get_rx_beat(data, keep, last, error);
      u_rx.drive(valid, data, keep, last, error);
      exchange.tick();
    end
  end

  // Hand the model every answer that the block has acknowledged, in stream order
  function automatic void feed_answers();
    longint acked;
    int     length;
    for (int s = 0; s < int'(SIZES.sessions); s++) begin
      if (!model.connected[s]) continue;
      if (exchange.answered[s].size() < answers_consumed[s]) answers_consumed[s] = 0;
      acked = longint'(32'(exchange.snd_una[s] - exchange.iss[s] - 32'd1));
      if (acked < 0 || acked > 64'h0000_0000_7FFF_FFFF) continue;
      while (answers_consumed[s] < exchange.answered[s].size()) begin
        length = exchange.answered[s][answers_consumed[s]].size();
        if (answer_bytes[s] + longint'(length) > acked) break;
        model.answer(s, exchange.answered[s][answers_consumed[s]], cycle);
        answer_bytes[s] += longint'(length);
        answers_consumed[s]++;
      end
    end
  endfunction

  // An answer for the slot that the exchange has queued and the model has not yet seen
  function automatic bit answer_coming(int slot);
    int          kind;
    logic [31:0] token;
    for (int s = 0; s < int'(SIZES.sessions); s++) begin
      for (int k = answers_consumed[s]; k < exchange.answered[s].size(); k++) begin
        kind = message_type(exchange.answered[s][k]);
        token = kind == MSG_REPLACED ? field32(exchange.answered[s][k], 8) :
            field32(exchange.answered[s][k], 4);
        if (kind >= MSG_ACCEPTED && kind <= MSG_EXECUTED && int'(token[31:21]) == slot) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A side that a new request meets without a race
  bit slot_queued[SLOTS];

  function automatic bit slot_quiet(int slot);
    return model.quiet(slot, cycle) && !answer_coming(slot) && !slot_queued[slot];
  endfunction

  // Verdict for a request just taken, from the automatic settings
  function automatic void plan_verdict(logic [127:0] request);
    bit          pass;
    int          slot;
    longint      delay;
    pass = $urandom_range(0, 999) < verdict_pass_permille;
    slot = request_slot(request);
    if ($urandom_range(0, 999) < verdict_mismatch_permille) slot = (slot + 2) % int'(SLOTS);
    delay = longint'($urandom_range(verdict_delay_min, verdict_delay_max));
    if ($urandom_range(0, 999) < verdict_late_permille) delay += 200;
    u_verdicts.push(make_verdict(slot, pass), cycle + delay);
  endfunction

  // The session of the frame offered now, or -1 when none is offered or its TCP ports are not
  // yet taken
  function automatic int wire_session();
    logic [7:0] bytes[$];
    if (!tx_valid) return -1;
    bytes = u_tx.current.bytes;
    if (bytes.size() < 36) return -1;
    return model.session_of_port(int'({bytes[34], bytes[35]}));
  endfunction

  function automatic void apply_cut(int session, int command, longint when);
    if (command == COMMAND_ABORT) model.session_end(session, when);
    else model.orders_off(session, when);
  endfunction

  // ORDERS_OFF and ABORT cut the model's queue at once, unless a frame of the session is on the
  // wire. Its last beat may be offered in the next cycle without abort and commit, so the flush
  // waits until the scoreboard has taken that frame, while the cut cycle is known at once. A frame
  // whose TCP ports are not yet taken is at least three beats from its last, so it is aborted.
  function automatic void cut_session(int session, int command);
    if (wire_session() == session && u_tx.current.first_cycle != last_frame_start) begin
      cut_command[session] = command;
      cut_write_cycle[session] = cycle;
      cut_frame_start[session] = u_tx.current.first_cycle;
      model.cut_cycle[session] = cycle;
      note($sformatf("session %0d: cut waits for the end of the frame on the wire", session));
    end else begin
      apply_cut(session, command, cycle);
    end
  endfunction

  // Judge a register write at its handshake where the answer depends on that cycle
  function automatic void write_taken(logic [11:0] address, logic [31:0] data);
    write_t write;
    int     session;
    write = '{address: address, data: data, judged: 1'b0, refused: 1'b0, cycle: cycle};
    if (address == ADDR_CONTROL) begin
      write.judged  = 1'b1;
      write.refused = model.control_write(data);
      verdicts_on_shadow = model.verdicts_on;
    end
    if (address == ADDR_INSTR_INDEX) staged_index = data;
    if (address == ADDR_INSTR_FLAGS) staged_flags = data;
    if (address == ADDR_INSTR_SECURITY) staged_security = data;
    if (address >= ADDR_SW_TX_BUFFER && address < ADDR_SW_TX_BUFFER + 12'h40) begin
      software_buffer[(address-ADDR_SW_TX_BUFFER)/4] = data;
    end
    if (address >= ADDR_SESSIONS && address < ADDR_SESSIONS + 12'h200) begin
      session = int'(address[8:7]);
      if ((address - ADDR_SESSIONS) % 12'h80 == SESSION_COMMAND) begin
        case (data)
          COMMAND_CONNECT: begin
            model.connect(session, BLOCK_ISS_BASE + 32'(session) * 32'h0010_0000);
            answer_bytes[session] = 0;
            answers_consumed[session] = exchange.answered[session].size();
          end
          COMMAND_ABORT: cut_session(session, COMMAND_ABORT);
          COMMAND_ORDERS_ON: model.orders_on(session, cycle);
          COMMAND_ORDERS_OFF: cut_session(session, COMMAND_ORDERS_OFF);
          default: ;
        endcase
      end
    end
    if (address == ADDR_SW_SEND) begin
      message_t message;
      for (int k = 0; k < int'(data[14:8]); k++) message.push_back(software_buffer[k/4][8*(k%4)+:8]);
      model.software_message(int'(data[1:0]), message);
    end
    writes_open.push_back(write);
  endfunction

  // Check a write response; an instrument write is judged when it is answered
  function automatic void write_response(logic [1:0] resp);
    write_t write;
    if (writes_open.size() == 0) begin
      fail("write response without a write");
      return;
    end
    write = writes_open.pop_front();
    if (write.address == ADDR_INSTR_WRITE) begin
      write.judged  = 1'b1;
      write.refused = model.instrument_write(int'(staged_index[9:0]), staged_flags, staged_security);
    end
    if (write.judged && resp != (write.refused ? RESP_SLVERR : RESP_OKAY)) begin
      fail($sformatf("write 0x%08h to 0x%03h answered %0d, the model expects %s", write.data,
                     write.address, resp, write.refused ? "SLVERR" : "OKAY"));
    end
  endfunction

  // Scoreboard: frames, answers, verdicts, writes, requests and reports of each cycle
  always @(posedge clk) begin
    frame_t frame;
    if (rst_ni && model != null) begin
      if (!ready_seen && req_ready) begin
        ready_seen  = 1'b1;
        ready_cycle = cycle;
      end

      // Frames taken on the transmit port
      while (u_tx.frames.size() > 0) begin
        frame = u_tx.frames.pop_front();
        if (keep_frames) frames_seen.push_back(frame);
        model.frame(frame);
        last_frame_start = frame.first_cycle;
        for (int s = 0; s < int'(SIZES.sessions); s++) begin
          if (cut_command[s] != 0 && cut_frame_start[s] == frame.first_cycle) begin
            apply_cut(s, cut_command[s], cut_write_cycle[s]);
            cut_command[s] = 0;
          end
        end
      end

      // Answers and verdicts first, as they enter the order pipeline ahead of requests
      feed_answers();
      if (verdict_valid && verdict_ready) begin
        verdicts++;
        model.verdict(verdict_data, cycle);
      end

      // Register writes
      if (awvalid && awready && wvalid && wready) write_taken(awaddr, wdata);
      if (bvalid && bready) write_response(bresp);

      // Requests
      if (req_valid && req_ready) begin
        requests++;
        last_request_cycle = cycle;
        model.request(req_data, cycle);
        slot_queued[request_slot(req_data)] = 1'b0;
        if (verdicts_auto && model.verdicts_on) plan_verdict(req_data);
      end

      // Reports, stamped with the cycle their valid rose
      if (ack_valid && ack_since < 0) ack_since = cycle;
      if (fill_valid && fill_since < 0) fill_since = cycle;
      if (ack_valid && ack_ready) begin
        acks++;
        last_ack_cycle = ack_since;
        model.report(1'b0, ack_data, ack_since);
        ack_since = -1;
      end
      if (fill_valid && fill_ready) begin
        fills++;
        last_fill_cycle = fill_since;
        model.report(1'b1, fill_data, fill_since);
        fill_since = -1;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (!finished && clock_count > deadline) begin
      finished = 1'b1;
      $display("[%0d] ERROR watchdog: test %s did not finish by clock %0d", cycle, test_name,
               deadline);
      $display("TEST %s FAILED (%0d errors)", test_name, tmq_oe_log::errors + 1);
      $finish;
    end
  end

  // Set the watchdog a number of cycles from now
  function automatic void watchdog(longint cycles);
    deadline = clock_count + cycles;
  endfunction

  // Wait whole cycles, ending after a falling edge
  task automatic step(input int unsigned cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  // Registers

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data,
                           output logic [1:0] resp);
    u_axi.write(address, data, resp);
  endtask

  task automatic write_ok(input logic [11:0] address, input logic [31:0] data);
    u_axi.write_ok(address, data);
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    u_axi.read_ok(address, data);
  endtask

  // Write and expect the given response
  task automatic write_expect(input logic [11:0] address, input logic [31:0] data,
                              input logic [1:0] wanted, input string what);
    logic [1:0] resp;
    u_axi.write(address, data, resp);
    if (resp != wanted) begin
      fail($sformatf("%s: write 0x%08h to 0x%03h answered %0d, expected %0d", what, data, address,
                     resp, wanted));
    end
  endtask

  // Read a register and compare it with the model
  task automatic check_reg(input logic [11:0] address, input string what);
    logic [31:0] value;
    logic [31:0] wanted;
    u_axi.read_ok(address, value);
    wanted = model.register_value(address);
    if (value !== wanted) begin
      fail($sformatf("%s: 0x%03h reads 0x%08h, model 0x%08h", what, address, value, wanted));
    end
  endtask

  // Counters that the order table decides
  task automatic check_order_counters(input string what);
    int indices[] = '{COUNT_VERDICT_MISMATCH, 10, 11, 12, 13, 14, 15, COUNT_UNMATCHED,
                      COUNT_EXCHANGE_CANCELS};
    foreach (indices[k]) begin
      check_reg(ADDR_COUNTERS + 12'(4 * indices[k]), $sformatf("%s, counter %0d", what, indices[k]));
    end
  endtask

  // Check the model's answer to the last request, for hand-worked expectations
  function automatic void expect_reason(int reason, string what);
    if (model.last_reason != reason) begin
      fail($sformatf("%s: model gives reason %0d, expected %0d", what, model.last_reason, reason));
    end
  endfunction

  // Exchange answering every message plainly, with a lossless network
  function automatic void exchange_plain();
    exchange.set_faults(0, 0, 0, 0, 0);
    exchange.reject_percent = 0;
    exchange.unknown_percent = 0;
    exchange.execute_percent = 0;
    exchange.partial_percent = 0;
    exchange.own_cancel_percent = 0;
    exchange.answer_delay = 0;
    exchange.heartbeat_interval = 0;
  endfunction

  // Reset and set-up

  // Wait for the ports to open after reset, then for STATUS bit 0
  task automatic wait_ready();
    logic [31:0] status;
    int unsigned waited = 0;
    do begin
      read_reg(ADDR_STATUS, status);
      waited++;
    end while (!status[STATUS_INIT_DONE] && waited < 2000);
    if (!status[STATUS_INIT_DONE]) fail("STATUS bit 0 never rose after reset");
    model.initialized = 1'b1;
    if (cycle > READY_LIMIT + 20) begin
      fail($sformatf("initialization seen done only in cycle %0d", cycle));
    end
  endtask

  // Apply reset with every source quiet, and wait for the sweep to end
  task automatic reset_block(input int unsigned low_cycles = 5, input bit wait_sweep = 1'b1);
    @(negedge clk);
    rst_ni = 1'b0;
    u_axi.abandon();
    fork
      u_source.flush();
      u_verdicts.flush();
    join
    step(low_cycles);
    rst_ni = 1'b1;
    if (wait_sweep) wait_ready();
  endtask

  // Block and session addresses, timers still, ACKs at once
  task automatic setup_block();
    write_ok(ADDR_MAC_LO, BLOCK_MAC[31:0]);
    write_ok(ADDR_MAC_HI, {16'd0, BLOCK_MAC[47:32]});
    write_ok(ADDR_IP, BLOCK_IP);
    write_ok(ADDR_TTL, 32'd64);
    write_ok(ADDR_TICK_DIVIDER, 32'd0);
    write_ok(ADDR_DELAYED_ACK, 32'd0);
    for (int s = 0; s < int'(SIZES.sessions); s++) begin
      write_ok(session_address(s, SESSION_PEER_MAC_LO), EXCHANGE_MAC[31:0]);
      write_ok(session_address(s, SESSION_PEER_MAC_HI), {16'd0, EXCHANGE_MAC[47:32]});
      write_ok(session_address(s, SESSION_PEER_IP), EXCHANGE_IP);
      write_ok(session_address(s, SESSION_PORTS), {16'(EXCHANGE_PORT_BASE + s),
                                                   16'(LOCAL_PORT_BASE + s)});
      write_ok(session_address(s, SESSION_ISS), BLOCK_ISS_BASE + 32'(s) * 32'h0010_0000);
      write_ok(session_address(s, SESSION_MSS), 32'd1460);
    end
  endtask

  // Read a session's TCP state
  task automatic session_state(input int session, output int state);
    logic [31:0] value;
    read_reg(session_address(session, SESSION_STATE), value);
    state = int'(value[3:0]);
  endtask

  // Connect a session, wait for ESTABLISHED and open it for orders
  task automatic connect(input int session, input bit orders = 1'b1);
    int          state;
    int unsigned waited = 0;
    write_expect(session_address(session, SESSION_COMMAND), COMMAND_CONNECT, RESP_OKAY, "CONNECT");
    do begin
      step(20);
      session_state(session, state);
      waited++;
    end while (state != TCP_ESTABLISHED && waited < 200);
    if (state != TCP_ESTABLISHED) begin
      fail($sformatf("session %0d not ESTABLISHED after CONNECT (state %0d)", session, state));
      return;
    end
    if (orders) begin
      write_expect(session_address(session, SESSION_COMMAND), COMMAND_ORDERS_ON, RESP_OKAY,
                   "ORDERS_ON");
      step(int'(QUEUE_WINDOW));
    end
  endtask

  // Write an instrument record and compare the response with the model's
  task automatic set_instrument(input int instrument, input bit enabled, input int session,
                                input logic [31:0] security_id);
    write_ok(ADDR_INSTR_INDEX, 32'(instrument));
    write_ok(ADDR_INSTR_FLAGS, {26'd0, 2'(session), 3'd0, enabled});
    write_ok(ADDR_INSTR_SECURITY, security_id);
    u_axi.write(ADDR_INSTR_WRITE, 32'd0, resp_unused);
  endtask

  // Write a range of instruments, enabled, spread over the sessions
  task automatic set_instruments(input int first, input int count, input int sessions = 1);
    for (int n = first; n < first + count; n++) set_instrument(n, 1'b1, n % sessions, 32'(1000 + n));
  endtask

  // Verdict port and speculation
  task automatic set_control(input bit verdicts_on, input bit speculation);
    write_ok(ADDR_CONTROL, {30'd0, speculation, verdicts_on});
  endtask

  // Standard start: block set up, sessions connected, instruments enabled
  task automatic bring_up(input int sessions = 1, input int instruments = 16);
    setup_block();
    for (int s = 0; s < sessions; s++) connect(s);
    set_instruments(0, instruments, sessions);
  endtask

  // Requests

  function automatic void push_request(int kind, int instrument, int side, int price = 1000,
                                       int quantity = 10, int unsigned idle = 0);
    slot_queued[(2*instrument+side)%SLOTS] = 1'b1;
    u_source.push(make_request(kind, instrument, side, 32'(price), 32'(quantity)), idle);
  endfunction

  task automatic send_request(input int kind, input int instrument, input int side,
                              input int price = 1000, input int quantity = 10,
                              output longint handshake);
    slot_queued[(2*instrument+side)%SLOTS] = 1'b1;
    u_source.send(make_request(kind, instrument, side, 32'(price), 32'(quantity)), handshake);
  endtask

  // Push a request and wait until its side has settled
  task automatic request_settled(input int kind, input int instrument, input int side,
                                 input int price = 1000, input int quantity = 10);
    longint handshake;
    send_request(kind, instrument, side, price, quantity, handshake);
    wait_slot(2 * instrument + side);
  endtask

  // Wait until nothing is due on a slot
  task automatic wait_slot(input int slot, input int unsigned limit = 20000);
    int unsigned waited = 0;
    step(2);
    while (!slot_quiet(slot) && waited < limit) begin
      step();
      waited++;
    end
    if (!slot_quiet(slot)) fail($sformatf("slot %0d still busy after %0d cycles", slot, limit));
  endtask

  // Everything quiet: sources empty, every report and message due has gone
  function automatic bit quiet();
    if (u_source.pending() != 0 || u_verdicts.pending() != 0 || !u_axi.idle()) return 1'b0;
    if (model.reports_due() != 0 || model.reports_unexpected() != 0) return 1'b0;
    for (int s = 0; s < int'(SIZES.sessions); s++) begin
      if (model.messages_due(s) != 0) return 1'b0;
      if (model.connected[s] && !exchange_settled(s)) return 1'b0;
    end
    return !ack_valid && !fill_valid && !tx_valid;
  endfunction

  // The exchange holds every committed message and has answered and been acknowledged
  function automatic bit exchange_settled(int session);
    if (answers_consumed[session] < exchange.answered[session].size()) return 1'b0;
    if (!(exchange.state[session] inside {tmq_oe_exchange_pkg::PEER_ESTABLISHED,
                                          tmq_oe_exchange_pkg::PEER_CLOSE_WAIT,
                                          tmq_oe_exchange_pkg::PEER_FIN_WAIT_1,
                                          tmq_oe_exchange_pkg::PEER_FIN_WAIT_2,
                                          tmq_oe_exchange_pkg::PEER_CLOSING,
                                          tmq_oe_exchange_pkg::PEER_LAST_ACK})) begin
      return 1'b1;
    end
    return exchange.committed[session].size() >= model.committed[session].size() &&
        exchange.quiet(session);
  endfunction

  task automatic settle(input int unsigned quiet_cycles = 32, input int unsigned limit = 100000);
    int unsigned waited = 0;
    int unsigned still = 0;
    while (still < quiet_cycles && waited < limit) begin
      step();
      waited++;
      if (quiet()) still++;
      else still = 0;
    end
    if (still < quiet_cycles) begin
      fail($sformatf(
           "not settled after %0d cycles: %0d requests and %0d verdicts queued, %0d reports due, %0d unexpected",
           limit,
           u_source.pending(),
           u_verdicts.pending(),
           model.reports_due(),
           model.reports_unexpected()
           ));
      for (int s = 0; s < int'(SIZES.sessions); s++) begin
        if (model.messages_due(s) != 0) begin
          fail($sformatf("session %0d: %0d messages never committed", s, model.messages_due(s)));
        end
        if (model.connected[s] && !exchange_settled(s)) begin
          fail($sformatf(
               "session %0d: the exchange holds %0d of %0d committed messages, %0d answers unread by the block, quiet %0d",
               s,
               exchange.committed[s].size(),
               model.committed[s].size(),
               exchange.answered[s].size() - answers_consumed[s],
               exchange.quiet(s)
               ));
        end
      end
    end
  endtask

  // Random traffic over instruments [0, count), keeping one request a side in flight
  task automatic random_traffic(input int unsigned total, input int instruments,
                                input int unsigned gap_max = 3, input bit break_rule = 1'b0,
                                input int unsigned tries_per_request = 200);
    int unsigned sent = 0;
    int unsigned tries = 0;
    int          instrument;
    int          side;
    int          slot;
    int          kind;
    while (sent < total && tries < total * tries_per_request) begin
      tries++;
      instrument = $urandom_range(0, instruments - 1);
      side = $urandom_range(0, 1);
      slot = 2 * instrument + side;
      if (!break_rule && (!slot_quiet(slot) || u_source.pending() > 2)) begin
        step();
        continue;
      end
      if (model.live(slot)) kind = $urandom_range(0, 9) < 7 ? KIND_REPLACE : KIND_CANCEL;
      else kind = $urandom_range(0, 9) < 9 ? KIND_NEW : KIND_CANCEL;
      push_request(kind, instrument, side, 1000 + $urandom_range(0, 500), 50 + $urandom_range(0, 99),
                   $urandom_range(0, gap_max));
      sent++;
      step();
    end
    if (sent < total) fail($sformatf("random traffic sent only %0d of %0d requests", sent, total));
  endtask

  // Close the test and report
  task automatic finish_test();
    int total;
    u_ack_sink.set_ready();
    u_fill_sink.set_ready();
    u_tx.set_random(1000);
    settle();
    model.report_leftovers();
    for (int s = 0; s < int'(SIZES.sessions); s++) begin
      if (exchange.committed[s].size() != model.committed[s].size()) begin
        fail($sformatf("session %0d: the exchange received %0d messages, the transmit port committed %0d",
                       s, exchange.committed[s].size(), model.committed[s].size()));
      end else begin
        for (int k = 0; k < int'(model.committed[s].size()); k++) begin
          if (exchange.committed[s][k] != model.committed[s][k]) begin
            fail($sformatf("session %0d: exchange message %0d is %s, committed %s", s, k,
                           message_text(exchange.committed[s][k]), message_text(model.committed[s][k])));
            break;
          end
        end
      end
    end
    check_order_counters("final");
    note($sformatf(
         "%0d requests, %0d verdicts, %0d acks, %0d fills; %0d reports and %0d messages checked; %0d frames, %0d aborted",
         requests,
         verdicts,
         acks,
         fills,
         model.reports_checked,
         model.messages_checked,
         u_tx.frames_taken,
         u_tx.frames_aborted
         ));
    total = int'(tmq_oe_log::errors + u_axi.errors + exchange.errors);
    finished = 1'b1;
    if (total == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED (%0d errors)", test_name, total);
    $finish;
  endtask

  // One process per test, each seeded from +SEED
  bit started = 1'b0;
  bit matched = 1'b0;

  `define OE_TEST(label, body) \
    initial begin \
      wait (started); \
      if (test_name == label) begin \
        matched = 1'b1; \
        void'($urandom(seed)); \
        body(); \
        finish_test(); \
      end \
    end

  `include "tmq_oe_tests_orders.svh"
  `include "tmq_oe_tests_verdicts.svh"
  `include "tmq_oe_tests_sessions.svh"
  `include "tmq_oe_tests_review.svh"
  `include "tmq_oe_tests_random.svh"
  `include "tmq_oe_tests_targets.svh"
  `include "tmq_oe_tests_tcp.svh"
  `include "tmq_oe_tests_findings.svh"
  `include "tmq_oe_tests_stream.svh"
  `include "tmq_oe_tests_answers.svh"
  `include "tmq_oe_tests_window.svh"
  `include "tmq_oe_tests_resend.svh"
  `include "tmq_oe_tests_meet.svh"

  `undef OE_TEST

  // Run the selected test
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "oe_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(SIZES);
    model.forget_streams();
    for (int s = 0; s < int'(SIZES.sessions); s++) model.local_port[s] = LOCAL_PORT_BASE + s;
    exchange = new(SIZES.sessions);
    for (int s = 0; s < int'(SIZES.sessions); s++) begin
      exchange.set_session(s, BLOCK_MAC, BLOCK_IP, 16'(LOCAL_PORT_BASE + s), EXCHANGE_MAC,
                           EXCHANGE_IP, 16'(EXCHANGE_PORT_BASE + s), EXCHANGE_ISS_BASE + 32'(s) * 32'h1000, 1460,
                           4096);
    end
    exchange_plain();
    $display("[%0d] test %s seed %0d", cycle, test_name, seed);
    watchdog(400000);
    if (test_name != "oe_review_o10" && test_name != "oe_reset_first_cycle") begin
      reset_block();
      note($sformatf("initialization done, request ready first seen in cycle %0d", ready_cycle));
    end
    started = 1'b1;
    step(2);
    if (!matched) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

endmodule
