// Risk gate testbench

module tmq_risk_tb;
  timeunit 1ns; timeprecision 1ps;

  // Tests ignore outputs of tasks where they check nothing about them
  /* verilator lint_off UNUSEDSIGNAL */
  import tmq_risk_pkg::*;
  import tmq_risk_model_pkg::*;
  import tmq_risk_tb_pkg::*;

`ifdef TMQ_GATE_LEVEL
  localparam cfg_t CFG = CFG_DEFAULT;
`elsif TMQ_RISK_SMALL
  // Sizes at which instrument fields reach past the count and the FIFOs and credits run full
  localparam cfg_t CFG = '{instruments: 40, request_depth: 4, ack_depth: 4, fill_depth: 4};
`else
  localparam cfg_t CFG = CFG_DEFAULT;
`endif
  // Readies rise by cycle instruments + 16, counted from the first cycle after reset as 0; the
  // testbench numbers that cycle -1
  localparam longint READY_LIMIT = longint'(CFG.instruments) + 15;

  // Latency kinds
  localparam int LATENCY_FORWARD = 0;
  localparam int LATENCY_REJECT = 1;
  localparam int LATENCY_ACK = 2;
  localparam int LATENCY_FILL = 3;
  localparam int LATENCY_KINDS = 4;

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
    if (!rst_ni) begin
      cycle <= -1;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always @(posedge clk) clock_count <= clock_count + 1;

  always @(cycle) tmq_risk_log::cycle = cycle;

  // Ports
  logic         req_in_valid;
  logic         req_in_ready;
  req_t         req_in;
  logic         req_out_valid;
  logic         req_out_ready;
  req_t         req_out;
  logic         ack_in_valid;
  logic         ack_in_ready;
  ack_t         ack_in;
  logic         ack_out_valid;
  logic         ack_out_ready;
  ack_t         ack_out;
  logic         fill_in_valid;
  logic         fill_in_ready;
  fill_t        fill_in;
  logic         fill_out_valid;
  logic         fill_out_ready;
  fill_t        fill_out;
  logic         kill = 1'b0;
  logic         awvalid;
  logic         awready;
  logic  [11:0] awaddr;
  logic  [ 2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic  [31:0] wdata;
  logic  [ 3:0] wstrb;
  logic         bvalid;
  logic         bready;
  logic  [ 1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic  [11:0] araddr;
  logic  [ 2:0] arprot;
  logic         rvalid;
  logic         rready;
  logic  [31:0] rdata;
  logic  [ 1:0] rresp;

  // Design under test. The netlist has no parameters and is synthesized at the default sizes.
`ifdef TMQ_GATE_LEVEL
  tmq_risk_top u_dut (
`else
  tmq_risk_top #(
      .CFG   (CFG),
      .req_t (req_t),
      .ack_t (ack_t),
      .fill_t(fill_t)
  ) u_dut (
`endif
      .clk          (clk),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_in_valid),
      .req_ready_o  (req_in_ready),
      .req_i        (req_in),
      .req_valid_o  (req_out_valid),
      .req_ready_i  (req_out_ready),
      .req_o        (req_out),
      .ack_valid_i  (ack_in_valid),
      .ack_ready_o  (ack_in_ready),
      .ack_i        (ack_in),
      .ack_valid_o  (ack_out_valid),
      .ack_ready_i  (ack_out_ready),
      .ack_o        (ack_out),
      .fill_valid_i (fill_in_valid),
      .fill_ready_o (fill_in_ready),
      .fill_i       (fill_in),
      .fill_valid_o (fill_out_valid),
      .fill_ready_i (fill_out_ready),
      .fill_o       (fill_out),
      .kill_i       (kill),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_awaddr (awaddr),
      .s_axi_awprot (awprot),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_bresp  (bresp),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_araddr (araddr),
      .s_axi_arprot (arprot),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp)
  );

  // Port properties
  tmq_risk_props #(
      .CFG   (CFG),
      .req_t (req_t),
      .ack_t (ack_t),
      .fill_t(fill_t)
  ) u_props (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_in_valid),
      .req_ready_o  (req_in_ready),
      .req_i        (req_in),
      .req_valid_o  (req_out_valid),
      .req_ready_i  (req_out_ready),
      .req_o        (req_out),
      .ack_valid_i  (ack_in_valid),
      .ack_ready_o  (ack_in_ready),
      .ack_i        (ack_in),
      .ack_valid_o  (ack_out_valid),
      .ack_ready_i  (ack_out_ready),
      .ack_o        (ack_out),
      .fill_valid_i (fill_in_valid),
      .fill_ready_o (fill_in_ready),
      .fill_i       (fill_in),
      .fill_valid_o (fill_out_valid),
      .fill_ready_i (fill_out_ready),
      .fill_o       (fill_out),
      .kill_i       (kill),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_awaddr (awaddr),
      .s_axi_awprot (awprot),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_bresp  (bresp),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_araddr (araddr),
      .s_axi_arprot (arprot),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp)
  );

  // Bus-functional models
  tmq_risk_source u_source (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .cycle_i       (cycle),
      .valid_o       (req_in_valid),
      .ready_i       (req_in_ready),
      .data_o        (req_in),
      .answer_valid_i(ack_out_valid),
      .answer_ready_i(ack_out_ready),
      .answer_i      (ack_out)
  );

  tmq_risk_order_entry u_order_entry (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .cycle_i     (cycle),
      .req_valid_i (req_out_valid),
      .req_ready_o (req_out_ready),
      .req_i       (req_out),
      .ack_valid_o (ack_in_valid),
      .ack_ready_i (ack_in_ready),
      .ack_o       (ack_in),
      .fill_valid_o(fill_in_valid),
      .fill_ready_i(fill_in_ready),
      .fill_o      (fill_in)
  );

  tmq_risk_sink u_ack_sink (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(ack_out_valid),
      .ready_o(ack_out_ready)
  );

  tmq_risk_sink u_fill_sink (
      .clk    (clk),
      .rst_ni (rst_ni),
      .valid_i(fill_out_valid),
      .ready_o(fill_out_ready)
  );

  tmq_axi_lite_master u_axi (
      .clk    (clk),
      .cycle_i(cycle),
      .start_i(1'b1),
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
  tmq_risk_model model;
  string         test_name = "risk_smoke";
  int unsigned   seed = 1;
  longint        deadline = 200000;
  bit            finished = 1'b0;

  // Beats seen on each output, waiting for the model's prediction
  typedef struct {
    logic [PAYLOAD_W-1:0] data;
    longint               valid_cycle;
    longint               handshake_cycle;
  } observed_t;

  // Writes between handshake and response
  typedef struct {
    logic [11:0] address;
    logic [31:0] data;
    bit          command;
    bit          before_ready;
  } write_t;

  observed_t observed                   [      STREAMS]                    [$];
  write_t    writes_open                [            $];
  longint    valid_since                [      STREAMS] = '{default: -1};
  bit        timing_ok                  [      STREAMS] = '{default: 1'b1};
  int        answers                    [int];
  bit        ready_seen = 1'b0;
  longint    ready_cycle = -1;
  bit        ready_late_reported = 1'b0;
  int        reads_open = 0;

  // Totals and latency figures
  longint    beats_checked              [      STREAMS] = '{default: 0};
  longint    requests = 0;
  longint    acks = 0;
  longint    fills = 0;
  longint    commands = 0;
  int        worst_latency              [LATENCY_KINDS] = '{default: -1};
  int        last_latency               [LATENCY_KINDS] = '{default: -1};
  longint    timing_errors = 0;

  // Input handshakes by cycle, kept while a test asks for them
  bit        keep_history = 1'b0;
  longint    event_cycles               [            $];

  // Report an error
  function automatic void fail(string message);
    tmq_risk_log::fail(message);
  endfunction

  // Report progress
  function automatic void note(string message);
    tmq_risk_log::note(message);
  endfunction

  // Forget everything that a reset discards
  function automatic void reset_scoreboard();
    if (model != null) model.reset();
    for (int s = 0; s < STREAMS; s++) begin
      observed[s].delete();
      valid_since[s] = -1;
      timing_ok[s]   = 1'b1;
    end
    writes_open.delete();
    answers.delete();
    ready_seen = 1'b0;
    ready_cycle = -1;
    ready_late_reported = 1'b0;
    reads_open = 0;
  endfunction

  always @(negedge rst_ni) reset_scoreboard();

  // Compare observed beats with the model's in order, and keep the latency figures
  function automatic void compare_beats(int stream);
    beat_t     want;
    observed_t got;
    int        latency;
    int        kind;
    while (observed[stream].size() > 0 && model.expected[stream].size() > 0) begin
      want = model.expected[stream].pop_front();
      got  = observed[stream].pop_front();
      beats_checked[stream]++;
      if (got.data !== want.data) begin
        fail($sformatf(
             "%s beat %0d differs\n  expected %s\n  observed %s",
             stream_name(
                 stream
             ),
             beats_checked[stream],
             beat_text(
                 stream_e'(stream), want.data
             ),
             beat_text(
                 stream_e'(stream), got.data
             )
             ));
      end
      if (stream == STREAM_REQUEST || want.reject) begin
        answers[want.serial]++;
        if (answers[want.serial] > 1) begin
          fail(
              $sformatf(
              "request %0d answered twice: %s", want.serial, beat_text(stream_e'(stream), want.data)
              ));
        end
      end
      case (stream)
        STREAM_REQUEST: kind = LATENCY_FORWARD;
        STREAM_ACK: kind = want.reject ? LATENCY_REJECT : LATENCY_ACK;
        default: kind = LATENCY_FILL;
      endcase
      latency = int'(got.valid_cycle - want.origin);
      last_latency[kind] = latency;
      if (latency > worst_latency[kind]) worst_latency[kind] = latency;
    end
    if (observed[stream].size() > 0 && model.idle() && model.expected[stream].size() == 0) begin
      got = observed[stream].pop_front();
      fail($sformatf(
           "%s beat that the model does not predict: %s",
           stream_name(
               stream
           ),
           beat_text(
               stream_e'(stream), got.data
           )
           ));
    end
  endfunction

  // Check a write response against the model's verdict
  function automatic void write_response(logic [1:0] resp);
    write_t       write;
    logic   [1:0] wanted;
    if (writes_open.size() == 0) begin
      fail("write response without a write");
      return;
    end
    write = writes_open.pop_front();
    wanted = write.command && model.command_refused(write.address, write.data) ? RESP_SLVERR :
        RESP_OKAY;
    if (write.before_ready && write.command && resp == RESP_SLVERR) return;
    if (resp != wanted) begin
      fail($sformatf(
           "write 0x%08h to 0x%03h answered %0d, expected %0d",
           write.data,
           write.address,
           resp,
           wanted
           ));
    end
  endfunction

  // Timing of each output against the model's output stage
  function automatic void compare_timing(int stream, bit valid);
    bit wanted;
    wanted = model.out_valid[stream];
    if (valid != wanted) begin
      timing_errors++;
      if (timing_ok[stream]) begin
        fail($sformatf(
             "%s valid is %0b, the model's output stage has %0b", stream_name(stream), valid, wanted
             ));
      end
      timing_ok[stream] = 1'b0;
    end else begin
      timing_ok[stream] = 1'b1;
    end
  endfunction

  // Scoreboard: every handshake and output beat of the cycle, then one model step
  always @(posedge clk) begin
    inputs_t                 in;
    bit                      valid[STREAMS];
    bit                      ready[STREAMS];
    logic    [PAYLOAD_W-1:0] data [STREAMS];
    if (rst_ni && model != null) begin
      // Mark the sweep over in the model before this edge's write responses are judged. This
      // stays in the scoreboard's process, so that every simulator takes the two in this order.
      if (!ready_seen) begin
        if (req_in_ready || ack_in_ready || fill_in_ready) begin
          ready_seen = 1'b1;
          ready_cycle = cycle;
          model.initialized = 1'b1;
        end else if (cycle > READY_LIMIT && !ready_late_reported) begin
          ready_late_reported = 1'b1;
          fail($sformatf("input ready still low in cycle %0d after reset", cycle));
        end
      end

      valid = '{req_out_valid, ack_out_valid, fill_out_valid};
      ready = '{req_out_ready, ack_out_ready, fill_out_ready};
      data  = '{PAYLOAD_W'(req_out), PAYLOAD_W'(ack_out), PAYLOAD_W'(fill_out)};

      // Output beats
      for (int s = 0; s < STREAMS; s++) begin
        compare_timing(s, valid[s]);
        if (valid[s] && valid_since[s] < 0) valid_since[s] = cycle;
        if (valid[s] && ready[s]) begin
          observed[s].push_back('{data: data[s], valid_cycle: valid_since[s],
                                handshake_cycle: cycle});
          valid_since[s] = -1;
        end
      end

      // Input handshakes
      in.req_taken = req_in_valid && req_in_ready;
      in.req = req_in;
      in.ack_taken = ack_in_valid && ack_in_ready;
      in.ack = ack_in;
      in.fill_taken = fill_in_valid && fill_in_ready;
      in.fill = fill_in;
      in.kill = kill;
      in.ready = ready;
      in.write_taken = awvalid && awready && wvalid && wready;
      in.write_address = awaddr;
      in.write_data = wdata;
      in.response = bvalid && bready;
      in.response_code = bresp;
      if (in.req_taken) requests++;
      if (in.ack_taken) acks++;
      if (in.fill_taken) fills++;
      if (keep_history) begin
        repeat (int'(in.req_taken) + int'(in.ack_taken) + int'(in.fill_taken)) begin
          event_cycles.push_back(cycle);
        end
      end

      // Writes: responses of earlier ones first
      if (bvalid && bready) write_response(bresp);
      if (in.write_taken) begin
        if (is_command_address(awaddr)) commands++;
        writes_open.push_back('{address: awaddr, data: wdata,
                              command: is_command_address(awaddr), before_ready: !ready_seen});
      end

      // Reads
      if (rvalid && reads_open == 0) fail("s_axi_rvalid with no read address taken");
      if (arvalid && arready) begin
        reads_open++;
        model.read(araddr);
      end
      if (rvalid && rready && reads_open > 0) reads_open--;

      model.step(cycle, in);
      while (model.error_log.size() > 0) fail({"model: ", model.error_log.pop_front()});
      for (int s = 0; s < STREAMS; s++) compare_beats(s);
    end
  end

  // Ports closed until the sweep ends, and AXI readies out of reset
  always @(posedge clk) begin
    if (!rst_ni) begin
      if (req_in_ready || ack_in_ready || fill_in_ready || req_out_valid || ack_out_valid ||
          fill_out_valid || awready || wready || arready || bvalid || rvalid) begin
        fail("a ready or valid output is high during reset");
      end
    end else if (model != null) begin
      if (cycle < 2 && (awready || wready || arready)) begin
        fail($sformatf("AXI ready in cycle %0d after reset", cycle));
      end
      if (awready != wready) fail("s_axi_awready and s_axi_wready differ");
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (!finished && clock_count > deadline) begin
      finished = 1'b1;
      $display("[%0d] ERROR watchdog: test %s did not finish by clock %0d", cycle, test_name,
               deadline);
      $display("TEST %s FAILED (%0d errors)", test_name, tmq_risk_log::errors + 1);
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

  // Wait for the input ports to open after reset
  task automatic wait_ready();
    int unsigned waited = 0;
    while (!ready_seen && longint'(waited) < READY_LIMIT + 100) begin
      step();
      waited++;
    end
    if (!ready_seen) fail("no input ready rose after reset");
  endtask

  // Apply reset and wait for the initialization sweep to end; the peers forget with the gate
  task automatic reset_gate(input int unsigned low_cycles = 5);
    @(negedge clk);
    rst_ni = 1'b0;
    u_axi.abandon();
    fork
      u_source.flush();
      u_order_entry.forget();
    join
    u_source.forget();
    step(low_cycles);
    rst_ni = 1'b1;
    wait_ready();
  endtask

  // Requests, acks and fills

  // Queue a request with the next sequence number
  function automatic void push_request(req_t request, int unsigned idle = 0);
    u_source.push(request, idle);
  endfunction

  // Queue a request and wait for its handshake
  task automatic send_request(input req_t request, output longint handshake_cycle);
    u_source.send(request, handshake_cycle);
  endtask

  // Queue an ack or a fill on order entry's ports, ahead of its own answers
  function automatic void push_ack(ack_t ack, int unsigned idle = 0);
    u_order_entry.push_ack(ack, idle);
  endfunction

  function automatic void push_fill(fill_t fill, int unsigned idle = 0);
    u_order_entry.push_fill(fill, idle);
  endfunction

  // Raise kill_i for a number of cycles
  task automatic pulse_kill(input int unsigned cycles);
    @(negedge clk);
    kill = 1'b1;
    step(cycles);
    kill = 1'b0;
  endtask

  // Every source and sink ready, the gate's outputs quiet
  function automatic bit quiet();
    if (u_source.pending() != 0 || u_order_entry.pending() != 0) return 1'b0;
    if (!model.idle() || !u_axi.idle()) return 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      if (observed[s].size() > 0 || model.expected[s].size() > 0) return 1'b0;
    end
    return !req_out_valid && !ack_out_valid && !fill_out_valid && !req_in_valid && !ack_in_valid &&
        !fill_in_valid;
  endfunction

  // Wait until the gate and every model have been quiet for the given cycles
  task automatic settle(input int unsigned quiet_cycles = 16, input int unsigned limit = 200000);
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
           "not settled after %0d cycles: %0d requests queued, %0d reports queued, model idle %0b, %0d/%0d/%0d beats due",
           limit,
           u_source.pending(),
           u_order_entry.pending(),
           model.idle(),
           model.expected[STREAM_REQUEST].size(),
           model.expected[STREAM_ACK].size(),
           model.expected[STREAM_FILL].size()
           ));
    end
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

  // Read a register and compare it with the model
  task automatic check_reg(input logic [11:0] address, input string what);
    logic [31:0] value;
    logic [31:0] wanted;
    u_axi.read_ok(address, value);
    wanted = model.register(address);
    if (value !== wanted) begin
      fail($sformatf("%s: 0x%03h reads 0x%08h, model 0x%08h", what, address, value, wanted));
    end
  endtask

  // Read TOKENS, which moves every cycle while the bucket refills: a read returns the bucket
  // four cycles before its address handshake
  task automatic check_tokens(input string what);
    int          ticket;
    logic [31:0] value;
    logic [ 1:0] resp;
    logic [63:0] wanted;
    ticket = u_axi.read_start(ADDR_TOKENS);
    u_axi.read_wait(ticket, value, resp);
    wanted = model.tokens_at(u_axi.read_cycle_of[ticket] - longint'(STAGE_COMMIT_B));
    if (resp != RESP_OKAY || {32'd0, value} != wanted) begin
      fail($sformatf("%s: TOKENS reads 0x%08h (resp %0d), model 0x%08h", what, value, resp, wanted
           ));
    end
  endtask

  // Compare STATUS, CONTROL, the open notional, the bucket and every counter with the model
  task automatic check_registers(input string what);
    check_reg(ADDR_STATUS, {what, ", STATUS"});
    check_reg(ADDR_CONTROL, {what, ", CONTROL"});
    check_reg(ADDR_SIZE, {what, ", SIZE"});
    check_reg(ADDR_OPEN_NOTIONAL_LO, {what, ", OPEN_NOTIONAL_LO"});
    check_reg(ADDR_OPEN_NOTIONAL_HI, {what, ", OPEN_NOTIONAL_HI"});
    check_reg(ADDR_CREDIT_LO, {what, ", CREDIT_LO"});
    check_reg(ADDR_CREDIT_HI, {what, ", CREDIT_HI"});
    check_reg(ADDR_REFILL, {what, ", REFILL"});
    check_reg(ADDR_BURST, {what, ", BURST"});
    check_tokens(what);
    for (int i = 0; i < int'(COUNTERS); i++) begin
      check_reg(ADDR_COUNTERS + 12'(4 * i), $sformatf("%s, counter %s", what, counter_e'(i)));
    end
  endtask

  // Limit record that lets ordinary traffic through
  function automatic limit_t open_limit();
    limit_t limit;
    limit.enabled = 1'b1;
    limit.self_cross = 1'b0;
    limit.max_quantity = 32'd1_000_000;
    limit.max_notional = 48'hFFFF_FFFF_FFFF;
    limit.reference = 32'd100_000;
    limit.collar = 32'd100_000;
    limit.long_limit = 32'hFFFF_FFFF;
    limit.short_limit = 32'hFFFF_FFFF;
    return limit;
  endfunction

  // Stage a limit record and write it to one instrument
  task automatic set_limit(input int unsigned instrument, input limit_t limit);
    stage_limit(limit);
    write_ok(ADDR_LIMIT_WRITE, 32'(instrument));
  endtask

  task automatic stage_limit(input limit_t limit);
    write_ok(ADDR_LIMIT_FLAGS, {30'd0, limit.self_cross, limit.enabled});
    write_ok(ADDR_LIMIT_MAX_QUANTITY, limit.max_quantity);
    write_ok(ADDR_LIMIT_MAX_NOTIONAL_LO, limit.max_notional[31:0]);
    write_ok(ADDR_LIMIT_MAX_NOTIONAL_HI, {16'd0, limit.max_notional[47:32]});
    write_ok(ADDR_LIMIT_REFERENCE, limit.reference);
    write_ok(ADDR_LIMIT_COLLAR, limit.collar);
    write_ok(ADDR_LIMIT_LONG, limit.long_limit);
    write_ok(ADDR_LIMIT_SHORT, limit.short_limit);
  endtask

  // Write one staged record to a range of instruments
  task automatic set_limits(input int unsigned first, input int unsigned count,
                            input limit_t limit);
    stage_limit(limit);
    for (int unsigned n = 0; n < count; n++) write_ok(ADDR_LIMIT_WRITE, 32'(first + n));
  endtask

  // Load an instrument's position
  task automatic set_position(input int unsigned instrument, input longint position);
    write_ok(ADDR_POSITION_LO, position[31:0]);
    write_ok(ADDR_POSITION_HI, {16'd0, position[47:32]});
    write_ok(ADDR_POSITION_LOAD, 32'(instrument));
  endtask

  // Reset one side of an instrument by command
  task automatic reset_side(input int unsigned instrument, input side_e side);
    write_ok(ADDR_RESET, 32'(instrument) | (32'(side) << 16));
  endtask

  task automatic set_credit(input longint unsigned limit);
    write_ok(ADDR_CREDIT_HI, {4'd0, limit[59:32]});
    write_ok(ADDR_CREDIT_LO, limit[31:0]);
  endtask

  // Bucket in 16.16 tokens: refill a cycle, burst in whole tokens, and the count itself
  task automatic set_bucket(input int unsigned refill, input int unsigned burst,
                            input longint unsigned tokens);
    write_ok(ADDR_REFILL, 32'(refill));
    write_ok(ADDR_BURST, 32'(burst));
    write_ok(ADDR_TOKENS, tokens[31:0]);
  endtask

  // Kill register, keeping the clear bit low
  task automatic set_kill(input bit on);
    write_ok(ADDR_CONTROL, {31'd0, on});
  endtask

  task automatic clear_counters();
    write_ok(ADDR_CONTROL, {30'd0, 1'b1, model.kill_register});
  endtask

  // Every limit open, the credit limit and bucket out of the way
  task automatic open_gate(input int unsigned first = 0,
                           input int unsigned count = CFG.instruments);
    set_limits(first, count, open_limit());
    set_credit(64'h0FFF_FFFF_FFFF_FFFF);
    set_bucket(32'h10000, 32'hFFFF, 64'hFFFF_0000);
  endtask

  // Query an instrument and compare every result word with the model
  task automatic query(input int unsigned instrument, input string what);
    write_ok(ADDR_QUERY, 32'(instrument));
    check_query(instrument, what);
  endtask

  // Wait for a query written already and compare its results
  task automatic check_query(input int unsigned instrument, input string what);
    logic [31:0] status;
    int unsigned waited = 0;
    do begin
      read_reg(ADDR_STATUS, status);
      waited++;
    end while (!status[STATUS_QUERY_DONE] && waited < 100);
    if (!status[STATUS_QUERY_DONE])
      fail($sformatf("%s: query of %0d never done", what, instrument));
    check_reg(ADDR_QUERY, {what, ", QUERY"});
    check_reg(ADDR_QUERY_POSITION_LO, {what, ", QUERY_POSITION_LO"});
    check_reg(ADDR_QUERY_POSITION_HI, {what, ", QUERY_POSITION_HI"});
    for (int i = 0; i < 2 * int'(QUERY_SIDE_WORDS); i++) begin
      check_reg(ADDR_QUERY_SIDE + 12'(4 * i), $sformatf(
                "%s, query %s word %0d",
                what,
                i < int'(QUERY_SIDE_WORDS) ? "bid" : "ask",
                i % int'(QUERY_SIDE_WORDS)
                ));
    end
  endtask

  // Check the model's decision on the last committed event, for hand-worked expectations
  function automatic void expect_reason(reason_e reason, string what);
    if (model.last_decision.reason != reason) begin
      fail($sformatf(
           "%s: model gives %s, expected %s", what, model.last_decision.reason.name(), reason.name()
           ));
    end
  endfunction

  // The model's open notional must equal the sum over every side once the gate is idle
  function automatic void check_open_notional();
    wide_t total;
    total = '0;
    for (int n = 0; n < int'(CFG.instruments); n++) begin
      total += side_notional(model.rows[n].sides[0]) + side_notional(model.rows[n].sides[1]);
    end
    if (total != model.open_notional) begin
      fail($sformatf("model open notional %0d, sum over the sides %0d", model.open_notional, total
           ));
    end
  endfunction

  // Rejects by reason since the last clear, from the model
  function automatic string reason_summary();
    string   text;
    reason_e reason;
    text = "rejects:";
    for (int n = 1; n <= int'(REASONS); n++) begin
      reason = reason_e'(n);
      if (model.counters[COUNT_REJECTS+n-1] != 0) begin
        text = {text, $sformatf(" %s %0d", reason.name(), model.counters[COUNT_REJECTS+n-1])};
      end
    end
    return text;
  endfunction

  // Close the test and report
  task automatic finish_test();
    int total;
    u_ack_sink.set_ready();
    u_fill_sink.set_ready();
    u_order_entry.set_ready();
    settle();
    for (int s = 0; s < STREAMS; s++) begin
      if (model.expected[s].size() > 0) begin
        fail($sformatf("%0d %s beats missing", model.expected[s].size(), stream_name(s)));
      end
      if (observed[s].size() > 0) begin
        fail($sformatf("%0d %s beats extra", observed[s].size(), stream_name(s)));
      end
    end
    if (answers.num() != model.requests_taken) begin
      fail($sformatf(
           "%0d requests taken since reset, %0d answered", model.requests_taken, answers.num()));
    end
    if (u_order_entry.forwarded.size() > 0) begin
      note($sformatf(
           "%0d forwarded requests left unanswered by the test", u_order_entry.forwarded.size()));
    end
    check_registers("final");
    check_open_notional();
    note($sformatf(
         "%0d requests, %0d acks, %0d fills, %0d commands; %0d/%0d/%0d request/ack/fill beats checked",
         requests,
         acks,
         fills,
         commands,
         beats_checked[STREAM_REQUEST],
         beats_checked[STREAM_ACK],
         beats_checked[STREAM_FILL]
         ));
    note(reason_summary());
    total = int'(tmq_risk_log::errors + u_axi.errors + u_order_entry.errors);
    finished = 1'b1;
    if (total == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED (%0d errors)", test_name, total);
    $finish;
  endtask

  // One process per test, each seeded from +SEED
  bit started = 1'b0;
  bit matched = 1'b0;

  `define RISK_TEST(label, body) \
    initial begin \
      wait (started); \
      if (test_name == label) begin \
        matched = 1'b1; \
        void'($urandom(seed)); \
        body(); \
        finish_test(); \
      end \
    end

  `include "tmq_risk_tests_basic.svh"
  `include "tmq_risk_tests_checks.svh"
  `include "tmq_risk_tests_state.svh"
  `include "tmq_risk_tests_review.svh"
  `include "tmq_risk_tests_commands.svh"
  `include "tmq_risk_tests_kill.svh"
  `include "tmq_risk_tests_reset.svh"
  `include "tmq_risk_tests_random.svh"
  `include "tmq_risk_tests_targets.svh"

  `undef RISK_TEST

  // Run the selected test
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "risk_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(CFG);
    $display("[%0d] test %s seed %0d", cycle, test_name, seed);
    watchdog(400000);
    reset_gate();
    step();
    note($sformatf("initialization done, input ready rose in cycle %0d", ready_cycle));
    started = 1'b1;
    step(2);
    if (!matched) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

endmodule
