// Order-book builder testbench

// A test is a task in a file under dv/book/tests, registered there with BOOK_TEST("book_name",
// task). It queues messages with push() or send(), built by add_msg(), execute_msg(),
// cancel_msg(), delete_msg(), replace_msg() and clear_msg() of tmq_book_tb_pkg (the feed stamps
// the sequence number, u_feed.push_raw() keeps it). Registers go through write_reg(),
// read_reg(), check_reg(), clear_instrument(), clear_all() and query(), and the sink takes
// set_ready(), set_random(), stall() and hold(). settle() waits until every predicted record has
// arrived. A test can check the model's predictions by hand with predicted(),
// expect_published(), expect_last(record_of(...)) and expect_outcome(). The scoreboard gives
// every handshaked message and command to the model in entry order and compares every record,
// and finish_test() checks that none is missing or extra and that the counters and ERROR match.

module tmq_book_tb;
  timeunit 1ns; timeprecision 1ps;

  // Tests ignore outputs of tasks where they check nothing about them
  /* verilator lint_off UNUSEDSIGNAL */
  import tmq_book_pkg::*;
  import tmq_book_model_pkg::*;
  import tmq_book_tb_pkg::*;

`ifdef TMQ_BOOK_SMALL
  // Sizes at which sets, ways, the stash and the ranked levels fill and collide all the time
  localparam cfg_t CFG = '{instruments: 4, sets: 4, ways: 2, stash: 2, levels: 4};
`else
  localparam cfg_t CFG = CFG_DEFAULT;
`endif
  localparam int unsigned SET_BITS = $clog2(CFG.sets);
  localparam longint READY_LIMIT = longint'(CFG.sets) + 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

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

  always @(cycle) tmq_book_log::cycle = cycle;

  // Ports
  logic         msg_valid;
  logic         msg_ready;
  msg_t         msg_data;
  logic         book_valid;
  logic         book_ready;
  book_t        book_data;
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
  tmq_book_top u_dut (
`else
  tmq_book_top #(
      .CFG   (CFG),
      .msg_t (msg_t),
      .book_t(book_t)
  ) u_dut (
`endif
      .clk          (clk),
      .rst_ni       (rst_ni),
      .msg_valid_i  (msg_valid),
      .msg_ready_o  (msg_ready),
      .msg_i        (msg_data),
      .book_valid_o (book_valid),
      .book_ready_i (book_ready),
      .book_o       (book_data),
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
  tmq_book_feed u_feed (
      .clk    (clk),
      .cycle_i(cycle),
      .valid_o(msg_valid),
      .ready_i(msg_ready),
      .data_o (msg_data)
  );

  tmq_book_sink u_sink (
      .clk    (clk),
      .rst_ni (rst_ni),
      .cycle_i(cycle),
      .valid_i(book_valid),
      .ready_o(book_ready),
      .data_i (book_data)
  );

  tmq_axi_lite_master u_axi (
      .clk    (clk),
      .cycle_i(cycle),
      .start_i(msg_ready),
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
  tmq_book_model model;
  string         test_name = "book_smoke";
  int unsigned   seed = 1;
  longint        deadline = 200000;
  bit            finished = 1'b0;

  // Entries in entry order that the model has not taken yet, a command until its response
  typedef struct {
    bit          command;
    msg_t        msg;
    logic [11:0] address;
    logic [31:0] data;
    longint      cycle;
    bit          resolved;
    logic [1:0]  resp;
  } entry_t;

  // Writes between handshake and response
  typedef struct {
    logic [11:0] address;
    logic [31:0] data;
    longint      cycle;
    bit          command;
    bit          before_ready;
  } write_t;

  entry_t             entries                        [$];
  write_t             writes_open                    [$];
  expected_t          expected                       [$];
  sink_entry_t        observed                       [$];
  book_t              predicted_log                  [$];
  msg_t               message_log                    [$];

  // Port history since the last reset
  bit                 ready_seen = 1'b0;
  longint             ready_cycle = -1;
  bit                 ready_before = 1'b0;
  longint             replace_cycle = -100;
  longint             command_cycle = -100;
  longint             clear_all_cycle = -100000;
  bit                 ready_late_reported = 1'b0;
  longint             book_valid_since = -1;

  // AXI handshake history for the ready rules
  bit                 write_offered_before = 1'b0;
  bit                 awready_before = 1'b0;
  bit                 read_waiting = 1'b0;

  // Totals and latency figures
  longint             messages = 0;
  longint             commands = 0;
  longint             records_checked = 0;
  int                 worst_latency = -1;
  int                 worst_replace_latency = -1;
  int                 best_latency = 1000000;
  int                 best_replace_latency = 1000000;
  int                 latency_samples = 0;
  int                 worst_kind_latency             [8] = '{default: -1};

  // Model counts by cycle, kept while a test asks for them
  bit                 keep_history = 1'b0;
  logic        [31:0] adds_at                        [longint];
  logic        [31:0] records_at                     [longint];

  // Addresses taken without their response yet
  int                 reads_open = 0;

  // Report an error
  function automatic void fail(string message);
    tmq_book_log::fail(message);
  endfunction

  // Report progress
  function automatic void note(string message);
    tmq_book_log::note(message);
  endfunction

  // Forget everything that a reset discards
  function automatic void reset_scoreboard();
    if (model != null) model.reset();
    entries.delete();
    writes_open.delete();
    expected.delete();
    observed.delete();
    ready_seen = 1'b0;
    ready_cycle = -1;
    ready_before = 1'b0;
    replace_cycle = -100;
    command_cycle = -100;
    clear_all_cycle = -100000;
    ready_late_reported = 1'b0;
    book_valid_since = -1;
    reads_open = 0;
  endfunction

  always @(negedge rst_ni) reset_scoreboard();

  // Give the model every entry up to the first command without a response
  function automatic void apply_entries();
    entry_t entry;
    book_t  record;
    while (entries.size() > 0) begin
      entry = entries[0];
      if (entry.command && !entry.resolved) return;
      void'(entries.pop_front());
      if (entry.command) begin
        if (entry.resp == RESP_OKAY) model.command(entry.address, entry.data);
      end else begin
        model.message(entry.msg);

        // Only a replace that enters the pipeline takes the next slot for its add half
        if (entry.msg.kind == KIND_REPLACE && !(model.outcome inside {OUTCOME_STALE,
            OUTCOME_DROP_KIND, OUTCOME_DROP_RANGE, OUTCOME_DROP_ZERO})) begin
          replace_cycle = entry.cycle;
        end
      end
      while (model.published.size() > 0) begin
        record = model.published.pop_front();
        predicted_log.push_back(record);
        expected.push_back('{record: record, source_cycle: entry.cycle,
                           replace: !entry.command && entry.msg.kind == KIND_REPLACE,
                           command: entry.command, kind: entry.command ? -1 : int'(entry.msg.kind)
                           });
      end
    end
  endfunction

  // Compare records in order and keep the latency figures
  function automatic void compare_records();
    expected_t   want;
    sink_entry_t got;
    int          latency;
    while (expected.size() > 0 && observed.size() > 0) begin
      want = expected.pop_front();
      got  = observed.pop_front();
      records_checked++;
      if (got.record !== want.record) begin
        fail($sformatf(
             "record %0d differs\n  expected %s\n  observed %s",
             records_checked,
             record_text(
                 want.record
             ),
             record_text(
                 got.record
             )
             ));
      end
      if (!want.command) begin
        latency = int'(got.valid_cycle - want.source_cycle);
        latency_samples++;
        if (latency > worst_kind_latency[want.kind]) worst_kind_latency[want.kind] = latency;
        if (want.replace) begin
          if (latency > worst_replace_latency) worst_replace_latency = latency;
          if (latency < best_replace_latency) best_replace_latency = latency;
        end else begin
          if (latency > worst_latency) worst_latency = latency;
          if (latency < best_latency) best_latency = latency;
        end
      end
    end
    if (observed.size() > 0 && entries.size() == 0) begin
      got = observed.pop_front();
      fail($sformatf("record that the model does not predict: %s", record_text(got.record)));
    end
  endfunction

  // Resolve the oldest write at its response
  function automatic void write_response(logic [1:0] resp);
    write_t write;
    logic [1:0] wanted;
    if (writes_open.size() == 0) begin
      fail("write response without a write");
      return;
    end
    write = writes_open.pop_front();
    if (!write.command) begin
      if (resp != RESP_OKAY) begin
        fail($sformatf("write of 0x%08h to 0x%03h answered %0d", write.data, write.address, resp));
      end
      return;
    end
    wanted = model.command_refused(write.address, write.data) ? RESP_SLVERR : RESP_OKAY;
    if (resp != wanted && !(write.before_ready && resp == RESP_SLVERR)) begin
      fail($sformatf(
           "command 0x%08h to 0x%03h answered %0d, expected %0d",
           write.data,
           write.address,
           resp,
           wanted
           ));
    end
    foreach (entries[i]) begin
      if (entries[i].command && !entries[i].resolved) begin
        entries[i].resolved = 1'b1;
        entries[i].resp = resp;
        break;
      end
    end
  endfunction

  // Scoreboard: every handshake in the order of entry
  always @(posedge clk) begin
    if (rst_ni && model != null) begin
      if (msg_valid && msg_ready) begin
        messages++;
        message_log.push_back(msg_data);
        entries.push_back('{command: 1'b0, msg: msg_data, address: '0, data: '0, cycle: cycle,
                          resolved: 1'b1, resp: RESP_OKAY});
      end
      if (awvalid && awready && wvalid && wready) begin
        if (tmq_book_model::is_command(awaddr, wdata)) begin
          commands++;
          entries.push_back('{command: 1'b1, msg: '0, address: awaddr, data: wdata,
                            cycle: cycle, resolved: 1'b0, resp: RESP_OKAY});
          writes_open.push_back('{address: awaddr, data: wdata, cycle: cycle, command: 1'b1,
                                before_ready: !ready_seen});

          // A refused command enters nothing, so message ready need not fall for it
          if (ready_seen && !model.command_refused(awaddr, wdata)) command_cycle = cycle;
          if (awaddr == ADDR_CONTROL && ready_seen) clear_all_cycle = cycle;
        end else begin
          writes_open.push_back('{address: awaddr, data: wdata, cycle: cycle, command: 1'b0,
                                before_ready: !ready_seen});
        end
        model.write(awaddr, wdata);
      end
      if (bvalid && writes_open.size() == 0) fail("bvalid_o with no write taken");
      if (bvalid && bready) write_response(bresp);
      apply_entries();

      // A read's data follows its address handshake
      if (rvalid && reads_open == 0) fail("rvalid_o with no read address taken");
      if (arvalid && arready) reads_open++;
      if (rvalid && rready && reads_open > 0) reads_open--;

      if (book_valid && book_valid_since < 0) book_valid_since = cycle;
      if (book_valid && book_ready) begin
        observed.push_back('{record: book_data, valid_cycle: book_valid_since,
                           handshake_cycle: cycle});
        book_valid_since = -1;
      end
      compare_records();
    end
  end

  // Keep the counts that include every handshake up to the cycle before
  always @(posedge clk) begin
    if (keep_history && model != null) begin
      adds_at[cycle] = model.counters[COUNT_ADD];
      records_at[cycle] = model.counters[COUNT_RECORDS];
    end
  end

  // Port rules of reset, initialization, slots and commands
  always @(posedge clk) begin
    if (!rst_ni) begin
      write_offered_before = 1'b0;
      awready_before = 1'b0;
      read_waiting = 1'b0;
      if (msg_ready || book_valid || awready || wready || arready || bvalid || rvalid) begin
        fail($sformatf(
             "an output is high during reset: msg_ready %b book_valid %b axi %b",
             msg_ready,
             book_valid,
             {
               awready, wready, arready, bvalid, rvalid
             }
             ));
      end
    end else if (model != null) begin
      // AXI readies out of reset and around each access
      if (cycle < 2 && (awready || wready || arready)) begin
        fail($sformatf("AXI ready in cycle %0d after reset", cycle));
      end
      if (awready != wready) fail("s_axi_awready and s_axi_wready differ");
      if (awready && !(write_offered_before && awvalid && wvalid)) begin
        fail("s_axi_awready high without a write offered in the cycle before");
      end
      if (awready && awready_before) fail("s_axi_awready high in two consecutive cycles");
      if (cycle >= 2 && !read_waiting && !arready) begin
        fail($sformatf("s_axi_arready low in cycle %0d with no read waiting", cycle));
      end
      write_offered_before = awvalid && wvalid && !awready;
      awready_before = awready;
      if (arvalid && arready) read_waiting = 1'b1;
      if (rvalid && rready) read_waiting = 1'b0;

      if (!ready_seen) begin
        if (book_valid) fail("book_valid_o before initialization ended");
        if (msg_ready) begin
          ready_seen = 1'b1;
          ready_cycle = cycle;
          model.initialized = 1'b1;
        end else if (cycle > READY_LIMIT && !ready_late_reported) begin
          ready_late_reported = 1'b1;
          fail($sformatf("msg_ready_o still low in cycle %0d after reset", cycle));
        end
      end
      if (msg_ready && ready_before) fail("msg_ready_o high in two consecutive cycles");
      if (msg_ready && cycle > replace_cycle && cycle <= replace_cycle + 3) begin
        fail($sformatf("msg_ready_o high %0d cycles after a replace", cycle - replace_cycle));
      end
      if (msg_ready && cycle == command_cycle + 1) fail("msg_ready_o high after a command");
      if (msg_ready && cycle > clear_all_cycle &&
          cycle <= clear_all_cycle + 2 * longint'(CFG.instruments) - 2) begin
        fail($sformatf("msg_ready_o high %0d cycles into a clear-all", cycle - clear_all_cycle));
      end
      ready_before = msg_ready;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (!finished && clock_count > deadline) begin
      finished = 1'b1;
      $display("[%0d] ERROR watchdog: test %s did not finish by clock %0d", cycle, test_name,
               deadline);
      $display("TEST %s FAILED (%0d errors)", test_name, tmq_book_log::errors + 1);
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

  // Wait for message ready after reset
  task automatic wait_ready();
    int unsigned waited = 0;
    while (!msg_ready && longint'(waited) < READY_LIMIT + 100) begin
      step();
      waited++;
    end
    if (!msg_ready) fail("msg_ready_o never rose after reset");
  endtask

  // Apply reset and wait for the initialization sweep to end
  task automatic reset_builder(input int unsigned low_cycles = 5);
    @(negedge clk);
    rst_ni = 1'b0;
    step(low_cycles);
    rst_ni = 1'b1;
    wait_ready();
  endtask

  // Messages

  // Queue a message with the next feed sequence number
  function automatic msg_t push(msg_t msg, int unsigned idle = 0);
    return u_feed.queue_message(msg, idle);
  endfunction

  // Queue a message and wait for its handshake
  task automatic send(input msg_t msg);
    longint handshake_cycle;
    u_feed.send(msg, handshake_cycle);
  endtask

  // Wait until the feed is empty
  task automatic drain();
    u_feed.drain();
  endtask

  // Wait until every message is taken, every predicted record has arrived, and the builder
  // has been quiet for the given cycles
  task automatic settle(input int unsigned quiet = 24, input int unsigned limit = 100000);
    int unsigned waited = 0;
    int unsigned still = 0;
    while (still < quiet && waited < limit) begin
      step();
      waited++;
      if (u_feed.pending() == 0 && entries.size() == 0 && expected.size() == 0 &&
          observed.size() == 0 && u_axi.idle() && !book_valid) begin
        still++;
      end else begin
        still = 0;
      end
    end
    if (still < quiet) begin
      fail($sformatf(
           "not settled after %0d cycles: %0d queued, %0d entries, %0d records due",
           limit,
           u_feed.pending(),
           entries.size(),
           expected.size()
           ));
    end
  endtask

  // Records that the model has predicted so far
  function automatic int predicted();
    return predicted_log.size();
  endfunction

  // Check how many records the model predicted since a mark
  function automatic void expect_published(int mark, int count, string what);
    if (predicted_log.size() - mark != count) begin
      fail($sformatf(
           "%s: %0d records published, expected %0d", what, predicted_log.size() - mark, count));
    end
  endfunction

  // Check the last predicted record against one written by hand
  function automatic void expect_last(book_t record, string what);
    if (predicted_log.size() == 0) begin
      fail($sformatf("%s: no record published", what));
    end else if (predicted_log[$] != record) begin
      fail($sformatf(
           "%s: record\n  is     %s\n  wanted %s",
           what,
           record_text(
               predicted_log[$]
           ),
           record_text(
               record
           )
           ));
    end
  endfunction

  // Check the outcome of the last entry that the model took
  function automatic void expect_outcome(outcome_e outcome, string what);
    if (model.outcome != outcome) begin
      fail($sformatf("%s: outcome %s, expected %s", what, model.outcome.name(), outcome.name()));
    end
  endfunction

  // Record of the hand-written view: price and quantity pairs, best first
  function automatic book_t record_of(int unsigned instrument, logic [31:0] seq_num,
                                      logic [31:0] bid[6], logic [31:0] ask[6]);
    book_t record;
    record = '0;
    record.instrument = INSTR_W'(instrument);
    record.seq_num = seq_num;
    for (int i = 0; i < 3; i++) begin
      record.bid[i].price = bid[2*i];
      record.bid[i].quantity = bid[2*i+1];
      record.ask[i].price = ask[2*i];
      record.ask[i].quantity = ask[2*i+1];
    end
    return record;
  endfunction

  // Registers

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data,
                           output logic [1:0] resp);
    u_axi.write(address, data, resp);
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

  // Compare STATUS, ERROR and every counter with the model after settle()
  task automatic check_registers(input string what);
    check_reg(ADDR_STATUS, {what, ", STATUS"});
    check_reg(ADDR_ERROR, {what, ", ERROR"});
    for (int i = 0; i < int'(COUNTERS); i++) begin
      check_reg(ADDR_COUNTERS + 12'(4 * i), $sformatf("%s, counter %s", what, counter_e'(i)));
    end
  endtask

  // Clear one instrument by command and expect OKAY
  task automatic clear_instrument(input int unsigned instrument);
    u_axi.write_ok(ADDR_CLEAR, 32'(instrument));
  endtask

  // Clear every instrument by command and expect OKAY
  task automatic clear_all();
    u_axi.write_ok(ADDR_CONTROL, 32'h1);
  endtask

  // Query an instrument and compare the three results with the model
  task automatic query(input int unsigned instrument, input string what);
    u_axi.write_ok(ADDR_QUERY, 32'(instrument));
    check_reg(ADDR_QUERY, {what, ", QUERY"});
    check_reg(ADDR_QUERY_BOOK, {what, ", QUERY_BOOK"});
    check_reg(ADDR_QUERY_ORDERS, {what, ", QUERY_ORDERS"});
    check_reg(ADDR_QUERY_SEQ, {what, ", QUERY_SEQ"});
  endtask

  // Close the test and report
  task automatic finish_test();
    int total;
    u_sink.set_ready();
    settle();
    if (expected.size() > 0) fail($sformatf("%0d records missing", expected.size()));
    if (observed.size() > 0) fail($sformatf("%0d records extra", observed.size()));
    check_registers("final");
    note($sformatf(
         "%0d messages, %0d commands, %0d records checked", messages, commands, records_checked));
    if (latency_samples > 0) begin
      note($sformatf(
           "worst latency %0d cycles, replace %0d cycles", worst_latency, worst_replace_latency));
    end
    total = int'(tmq_book_log::errors + u_axi.errors + u_sink.errors + model.self_errors);
    finished = 1'b1;
    if (total == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED (%0d errors)", test_name, total);
    $finish;
  endtask

  // One process per test, each seeded from +SEED
  bit started = 1'b0;
  bit matched = 1'b0;

  `define BOOK_TEST(label, body) \
    initial begin \
      wait (started); \
      if (test_name == label) begin \
        matched = 1'b1; \
        void'($urandom(seed)); \
        body(); \
        finish_test(); \
      end \
    end

  `include "tmq_book_tests_basic.svh"
  `include "tmq_book_tests_errors.svh"
  `include "tmq_book_tests_levels.svh"
  `include "tmq_book_tests_commands.svh"
  `include "tmq_book_tests_review.svh"
  `include "tmq_book_tests_traffic.svh"
  `include "tmq_book_tests_random.svh"
  `include "tmq_book_tests_targets.svh"
  `include "tmq_book_tests_small.svh"

  `undef BOOK_TEST

  // Run the selected test
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "book_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new(CFG);
    $display("[%0d] test %s seed %0d", cycle, test_name, seed);
    watchdog(200000);
    reset_builder();
    step();
    note($sformatf("initialization done, msg_ready_o rose in cycle %0d", ready_cycle));
    started = 1'b1;
    step(2);
    if (!matched) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

endmodule
