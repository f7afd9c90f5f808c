// Engine through risk gate chain testbench

module tmq_risk_chain_tb;
  timeunit 1ns; timeprecision 1ps;

  // The bench ignores the outputs it checks nothing about, and instrument arguments are plain
  // integers of which the low bits count
  /* verilator lint_off UNUSEDSIGNAL */

  import tmq_tb_pkg::*;

  typedef tmq_risk_pkg::req_t gate_req_t;
  typedef tmq_risk_pkg::ack_t gate_ack_t;
  typedef tmq_risk_pkg::fill_t gate_fill_t;

  localparam int unsigned INSTRUMENTS = 8;
  localparam int unsigned LONG_INSTRUMENT = 3;
  localparam logic [31:0] LONG_LIMIT = 32'd50;
  localparam int unsigned KILL_TARGET = 4;
  localparam int unsigned QUIET_CYCLES = 300;
  localparam int unsigned DETAIL_LIMIT = 10;

  // Clock at 575 MHz, period 1.739 ns
  logic clk = 1'b0;
  always begin
    #0.870 clk = 1'b1;
    #0.869 clk = 1'b0;
  end

  // Reset falls just after time 0 so that flops with an asynchronous reset see an edge
  logic rst_ni = 1'b1;
  initial #0.1 rst_ni = 1'b0;

  longint clock_count = 0;
  always @(posedge clk) clock_count <= clock_count + 1;

  // Engine ports
  logic           book_valid;
  logic           book_ready;
  tmq_pkg::book_t book_data;
  logic           engine_fill_ready;
  logic           engine_req_valid;
  tmq_pkg::req_t  engine_req;
  logic           engine_ack_ready;

  // Gate ports
  logic           gate_req_ready;
  logic           gate_req_valid;
  logic           gate_req_ready_in;
  gate_req_t      gate_req;
  logic           gate_ack_valid_in;
  logic           gate_ack_ready;
  gate_ack_t      gate_ack_in;
  logic           gate_ack_valid;
  gate_ack_t      gate_ack;
  logic           gate_fill_valid_in;
  logic           gate_fill_ready;
  gate_fill_t     gate_fill_in;
  logic           gate_fill_valid;
  gate_fill_t     gate_fill;
  logic           kill = 1'b0;
  tmq_pkg::req_t  entry_req;
  tmq_pkg::ack_t  entry_ack;
  tmq_pkg::fill_t entry_fill;

  // Request port of the gate stalls at random, as order entry would
  int unsigned    entry_stall_permille = 0;
  always @(posedge clk) begin
    gate_req_ready_in <= $urandom_range(0, 999) >= entry_stall_permille;
  end

  // Configuration ports, engine first
  logic engine_awvalid;
  logic engine_awready;
  logic [11:0] engine_awaddr;
  logic [2:0] engine_awprot;
  logic engine_wvalid;
  logic engine_wready;
  logic [31:0] engine_wdata;
  logic [3:0] engine_wstrb;
  logic engine_bvalid;
  logic engine_bready;
  logic [1:0] engine_bresp;
  logic engine_arvalid;
  logic engine_arready;
  logic [11:0] engine_araddr;
  logic [2:0] engine_arprot;
  logic engine_rvalid;
  logic engine_rready;
  logic [31:0] engine_rdata;
  logic [1:0] engine_rresp;
  logic gate_awvalid;
  logic gate_awready;
  logic [11:0] gate_awaddr;
  logic [2:0] gate_awprot;
  logic gate_wvalid;
  logic gate_wready;
  logic [31:0] gate_wdata;
  logic [3:0] gate_wstrb;
  logic gate_bvalid;
  logic gate_bready;
  logic [1:0] gate_bresp;
  logic gate_arvalid;
  logic gate_arready;
  logic [11:0] gate_araddr;
  logic [2:0] gate_arprot;
  logic gate_rvalid;
  logic gate_rready;
  logic [31:0] gate_rdata;
  logic [1:0] gate_rresp;

  tmq_top u_engine (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .book_valid_i (book_valid),
      .book_ready_o (book_ready),
      .book_i       (book_data),
      .fill_valid_i (gate_fill_valid),
      .fill_ready_o (engine_fill_ready),
      .fill_i       (tmq_pkg::fill_t'(gate_fill)),
      .req_valid_o  (engine_req_valid),
      .req_ready_i  (gate_req_ready),
      .req_o        (engine_req),
      .ack_valid_i  (gate_ack_valid),
      .ack_ready_o  (engine_ack_ready),
      .ack_i        (tmq_pkg::ack_t'(gate_ack)),
      .s_axi_awvalid(engine_awvalid),
      .s_axi_awready(engine_awready),
      .s_axi_awaddr (engine_awaddr),
      .s_axi_awprot (engine_awprot),
      .s_axi_wvalid (engine_wvalid),
      .s_axi_wready (engine_wready),
      .s_axi_wdata  (engine_wdata),
      .s_axi_wstrb  (engine_wstrb),
      .s_axi_bvalid (engine_bvalid),
      .s_axi_bready (engine_bready),
      .s_axi_bresp  (engine_bresp),
      .s_axi_arvalid(engine_arvalid),
      .s_axi_arready(engine_arready),
      .s_axi_araddr (engine_araddr),
      .s_axi_arprot (engine_arprot),
      .s_axi_rvalid (engine_rvalid),
      .s_axi_rready (engine_rready),
      .s_axi_rdata  (engine_rdata),
      .s_axi_rresp  (engine_rresp)
  );

  tmq_risk_top u_gate (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .req_valid_i  (engine_req_valid),
      .req_ready_o  (gate_req_ready),
      .req_i        (gate_req_t'(engine_req)),
      .req_valid_o  (gate_req_valid),
      .req_ready_i  (gate_req_ready_in),
      .req_o        (gate_req),
      .ack_valid_i  (gate_ack_valid_in),
      .ack_ready_o  (gate_ack_ready),
      .ack_i        (gate_ack_in),
      .ack_valid_o  (gate_ack_valid),
      .ack_ready_i  (engine_ack_ready),
      .ack_o        (gate_ack),
      .fill_valid_i (gate_fill_valid_in),
      .fill_ready_o (gate_fill_ready),
      .fill_i       (gate_fill_in),
      .fill_valid_o (gate_fill_valid),
      .fill_ready_i (engine_fill_ready),
      .fill_o       (gate_fill),
      .kill_i       (kill),
      .s_axi_awvalid(gate_awvalid),
      .s_axi_awready(gate_awready),
      .s_axi_awaddr (gate_awaddr),
      .s_axi_awprot (gate_awprot),
      .s_axi_wvalid (gate_wvalid),
      .s_axi_wready (gate_wready),
      .s_axi_wdata  (gate_wdata),
      .s_axi_wstrb  (gate_wstrb),
      .s_axi_bvalid (gate_bvalid),
      .s_axi_bready (gate_bready),
      .s_axi_bresp  (gate_bresp),
      .s_axi_arvalid(gate_arvalid),
      .s_axi_arready(gate_arready),
      .s_axi_araddr (gate_araddr),
      .s_axi_arprot (gate_arprot),
      .s_axi_rvalid (gate_rvalid),
      .s_axi_rready (gate_rready),
      .s_axi_rdata  (gate_rdata),
      .s_axi_rresp  (gate_rresp)
  );

  tmq_risk_props u_props (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .req_valid_i  (engine_req_valid),
      .req_ready_o  (gate_req_ready),
      .req_i        (gate_req_t'(engine_req)),
      .req_valid_o  (gate_req_valid),
      .req_ready_i  (gate_req_ready_in),
      .req_o        (gate_req),
      .ack_valid_i  (gate_ack_valid_in),
      .ack_ready_o  (gate_ack_ready),
      .ack_i        (gate_ack_in),
      .ack_valid_o  (gate_ack_valid),
      .ack_ready_i  (engine_ack_ready),
      .ack_o        (gate_ack),
      .fill_valid_i (gate_fill_valid_in),
      .fill_ready_o (gate_fill_ready),
      .fill_i       (gate_fill_in),
      .fill_valid_o (gate_fill_valid),
      .fill_ready_i (engine_fill_ready),
      .fill_o       (gate_fill),
      .kill_i       (kill),
      .s_axi_awvalid(gate_awvalid),
      .s_axi_awready(gate_awready),
      .s_axi_awaddr (gate_awaddr),
      .s_axi_awprot (gate_awprot),
      .s_axi_wvalid (gate_wvalid),
      .s_axi_wready (gate_wready),
      .s_axi_wdata  (gate_wdata),
      .s_axi_wstrb  (gate_wstrb),
      .s_axi_bvalid (gate_bvalid),
      .s_axi_bready (gate_bready),
      .s_axi_bresp  (gate_bresp),
      .s_axi_arvalid(gate_arvalid),
      .s_axi_arready(gate_arready),
      .s_axi_araddr (gate_araddr),
      .s_axi_arprot (gate_arprot),
      .s_axi_rvalid (gate_rvalid),
      .s_axi_rready (gate_rready),
      .s_axi_rdata  (gate_rdata),
      .s_axi_rresp  (gate_rresp)
  );

  // Bus-functional models of the engine's testbench
  tmq_book_source u_book (
      .clk    (clk),
      .cycle_i(clock_count),
      .valid_o(book_valid),
      .ready_i(book_ready),
      .data_o (book_data)
  );

  assign entry_req    = tmq_pkg::req_t'(gate_req);
  assign gate_ack_in  = gate_ack_t'(entry_ack);
  assign gate_fill_in = gate_fill_t'(entry_fill);

  tmq_order_entry u_oe (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .cycle_i    (clock_count),
      .req_valid_i(gate_req_valid),
      .req_ready_i(gate_req_ready_in),
      .req_i      (entry_req),
      .ack_valid_o(gate_ack_valid_in),
      .ack_ready_i(gate_ack_ready),
      .ack_o      (entry_ack)
  );

  tmq_fill_source u_fill (
      .clk    (clk),
      .cycle_i(clock_count),
      .valid_o(gate_fill_valid_in),
      .ready_i(gate_fill_ready),
      .data_o (entry_fill)
  );

  tmq_axi_master u_engine_axi (
      .clk    (clk),
      .cycle_i(clock_count),
      .awvalid(engine_awvalid),
      .awready(engine_awready),
      .awaddr (engine_awaddr),
      .awprot (engine_awprot),
      .wvalid (engine_wvalid),
      .wready (engine_wready),
      .wdata  (engine_wdata),
      .wstrb  (engine_wstrb),
      .bvalid (engine_bvalid),
      .bready (engine_bready),
      .bresp  (engine_bresp),
      .arvalid(engine_arvalid),
      .arready(engine_arready),
      .araddr (engine_araddr),
      .arprot (engine_arprot),
      .rvalid (engine_rvalid),
      .rready (engine_rready),
      .rdata  (engine_rdata),
      .rresp  (engine_rresp)
  );

  tmq_axi_master u_gate_axi (
      .clk    (clk),
      .cycle_i(clock_count),
      .awvalid(gate_awvalid),
      .awready(gate_awready),
      .awaddr (gate_awaddr),
      .awprot (gate_awprot),
      .wvalid (gate_wvalid),
      .wready (gate_wready),
      .wdata  (gate_wdata),
      .wstrb  (gate_wstrb),
      .bvalid (gate_bvalid),
      .bready (gate_bready),
      .bresp  (gate_bresp),
      .arvalid(gate_arvalid),
      .arready(gate_arready),
      .araddr (gate_araddr),
      .arprot (gate_arprot),
      .rvalid (gate_rvalid),
      .rready (gate_rready),
      .rdata  (gate_rdata),
      .rresp  (gate_rresp)
  );

  // Results
  string       phase = "start";
  int unsigned checks = 0;
  int unsigned mismatches = 0;
  int          passed = 0;
  int          failed = 0;

  function automatic void mismatch(string message);
    mismatches++;
    if (mismatches <= DETAIL_LIMIT) $display("  [%0d] %s: %s", clock_count, phase, message);
  endfunction

  // Requests of the engine in flight until their answer reaches it, and what came back
  bit             engine_in_flight      [1024]         [2];
  longint         engine_requests = 0;
  longint         engine_answers = 0;
  longint         rejects_by_reason     [  16];
  longint         forwarded_new = 0;
  longint         forwarded_replace = 0;
  longint         forwarded_cancel = 0;
  longint         fills_to_engine = 0;
  tmq_pkg::book_t latest                [int unsigned];

  always @(posedge clk) begin
    if (rst_ni && engine_req_valid && gate_req_ready) begin
      int i;
      int s;
      i = int'(engine_req.instrument);
      s = int'(engine_req.side);
      engine_requests++;
      if (engine_in_flight[i][s]) begin
        mismatch($sformatf("second request in flight: %s", req_text(engine_req)));
      end
      engine_in_flight[i][s] = 1'b1;
    end
    if (rst_ni && gate_ack_valid && engine_ack_ready) begin
      int i;
      int s;
      i = int'(gate_ack.instrument);
      s = int'(gate_ack.side);
      engine_answers++;
      if (!engine_in_flight[i][s]) begin
        mismatch(
            $sformatf(
            "answer with no request in flight: instr %0d side %0d status %0d", i, s, gate_ack.status
            ));
      end
      engine_in_flight[i][s] = 1'b0;
      rejects_by_reason[gate_ack.reserved_low[3:0]]++;
    end
    if (rst_ni && gate_req_valid && gate_req_ready_in) begin
      case (gate_req.kind)
        tmq_risk_pkg::REQ_NEW: forwarded_new++;
        tmq_risk_pkg::REQ_REPLACE: forwarded_replace++;
        default: forwarded_cancel++;
      endcase
    end
    if (rst_ni && gate_fill_valid && engine_fill_ready) fills_to_engine++;
    if (rst_ni && book_valid && book_ready) latest[int'(book_data.instrument)] = book_data;
  end

  // New and replace requests offered after a cycle of the bench's choosing, per instrument and
  // side, on the gate's request output or, for the engine's own kill, on its input
  longint watch_from = -1;
  int     watch_instrument = -1;
  int     watch_side = -1;
  bit     watch_input = 1'b0;
  longint watched_quotes = 0;

  always @(posedge clk) begin
    logic          valid;
    tmq_pkg::req_t req;
    valid = watch_input ? engine_req_valid : gate_req_valid;
    req   = watch_input ? engine_req : tmq_pkg::req_t'(gate_req);
    if (rst_ni && watch_from >= 0 && clock_count >= watch_from && valid &&
        req.kind != tmq_pkg::REQ_CANCEL &&
        (watch_instrument < 0 || int'(req.instrument) == watch_instrument) &&
        (watch_side < 0 || int'(req.side) == watch_side)) begin
      watched_quotes++;
      if (watched_quotes <= longint'(DETAIL_LIMIT)) begin
        $display("  [%0d] %s: quote offered %0d cycles after the watch began: %s", clock_count,
                 phase, clock_count - watch_from, req_text(req));
      end
    end
  end

  function automatic void watch(longint from, int instrument, int side, bit on_input = 1'b0);
    watch_from = from;
    watch_instrument = instrument;
    watch_side = side;
    watch_input = on_input;
    watched_quotes = 0;
  endfunction

  // Wait until the book feed is empty and no request, ack or fill has moved for a while
  task automatic settle();
    longint quiet_since;
    longint waited;
    quiet_since = clock_count;
    waited = 0;
    while (clock_count - quiet_since < longint'(QUIET_CYCLES) && waited < 400000) begin
      @(negedge clk);
      waited++;
      if (u_book.queue.size() != 0 || book_valid || engine_req_valid || gate_req_valid ||
          gate_ack_valid || gate_ack_valid_in || gate_fill_valid || gate_fill_valid_in ||
          u_oe.ack_queue.size() != 0 || u_fill.queue.size() != 0) begin
        quiet_since = clock_count;
      end
    end
    if (clock_count - quiet_since < longint'(QUIET_CYCLES)) mismatch("traffic never settled");
    $display("[%0d] chain: settled after %0d cycles", clock_count, waited);
  endtask

  // Reset both blocks together and wait for both to take traffic
  task automatic reset_both();
    int unsigned waited;
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (5) @(negedge clk);
    rst_ni = 1'b1;
    waited = 0;
    while (!(book_ready && gate_req_ready && gate_ack_ready) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    $display("[%0d] chain: both blocks initialized after %0d cycles", clock_count, waited);
  endtask

  // Stage the default record for the instruments in use and commit it
  tmq_pkg::record_t engine_record;

  task automatic configure_engine();
    longint commit_cycle;
    engine_record = default_record();
    engine_record.lot = 32'd1;
    u_engine_axi.write_window(engine_record);
    for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
      u_engine_axi.write_ok(tmq_pkg::REG_STAGE, 32'(i));
      u_engine_axi.wait_not_busy();
    end
    u_engine_axi.commit(commit_cycle);
    repeat (30) @(negedge clk);
  endtask

  // Write one limit record of the gate through its staging registers
  task automatic gate_limit(int unsigned instrument, logic [31:0] long_limit,
                            logic [31:0] short_limit);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_LIMIT_FLAGS, 32'd1);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_LIMIT_MAX_QUANTITY, 32'd1_000_000);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_LIMIT_MAX_NOTIONAL_LO, 32'hFFFF_FFFF);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_LIMIT_MAX_NOTIONAL_HI, 32'h0000_FFFF);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_LIMIT_REFERENCE, 32'd100_000);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_LIMIT_COLLAR, 32'd100_000);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_LIMIT_LONG, long_limit);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_LIMIT_SHORT, short_limit);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_LIMIT_WRITE, 32'(instrument));
  endtask

  // Program the rate bucket: refill in 1/65,536 token a cycle, burst and tokens in whole tokens
  task automatic gate_bucket(logic [31:0] refill, logic [31:0] burst, logic [31:0] tokens);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_BURST, burst);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_REFILL, refill);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_TOKENS, tokens << 16);
  endtask

  // Open every instrument in use with limits far above the engine's quotes
  task automatic configure_gate();
    for (int unsigned i = 0; i < INSTRUMENTS; i++) gate_limit(i, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_CREDIT_HI, 32'h0FFF_FFFF);
    u_gate_axi.write_ok(tmq_risk_pkg::ADDR_CREDIT_LO, 32'hFFFF_FFFF);
    gate_bucket(32'h1_0000, 32'hFFFF, 32'hFFFF);
  endtask

  function automatic int unsigned live_at_entry();
    int unsigned count;
    count = 0;
    for (int i = 0; i < int'(INSTRUMENTS); i++) begin
      for (int s = 0; s < 2; s++) if (u_oe.book_orders[i][s].live) count++;
    end
    return count;
  endfunction

  function automatic int unsigned in_flight_at_engine();
    int unsigned count;
    count = 0;
    for (int i = 0; i < 1024; i++) begin
      for (int s = 0; s < 2; s++) if (engine_in_flight[i][s]) count++;
    end
    return count;
  endfunction

  // Compare the quotes resting at order entry with the engine model's quote of the latest book
  function automatic void check_quotes();
    for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
      tmq_pkg::book_t book;
      bit enable;
      logic [31:0] price;
      logic [31:0] quantity;
      book = latest.exists(int'(i)) ? latest[int'(i)] : '0;
      for (int s = 0; s < 2; s++) begin
        tmq_tb_model::side_quote(book, engine_record, '0, tmq_pkg::side_e'(s), enable, price,
                                 quantity);
        checks++;
        if (u_oe.book_orders[i][s].live != enable) begin
          mismatch($sformatf(
                   "instr %0d side %0d live %0d, engine model wants %0d",
                   i,
                   s,
                   u_oe.book_orders[i][s].live,
                   enable
                   ));
        end else if (enable && (u_oe.book_orders[i][s].price != price ||
                                u_oe.book_orders[i][s].quantity != quantity)) begin
          mismatch($sformatf(
                   "instr %0d side %0d resting %0d@%0d, engine model wants %0d@%0d",
                   i,
                   s,
                   u_oe.book_orders[i][s].quantity,
                   u_oe.book_orders[i][s].price,
                   quantity,
                   price
                   ));
        end
      end
    end
  endfunction

  // Every answer has reached the engine, which holds nothing in flight
  function automatic void check_answers();
    checks++;
    if (in_flight_at_engine() != 0) begin
      mismatch($sformatf("%0d engine sides still in flight after settling", in_flight_at_engine()));
    end
    checks++;
    if (engine_answers != engine_requests) begin
      mismatch($sformatf("%0d requests, %0d answers", engine_requests, engine_answers));
    end
  endfunction

  function automatic longint rejects(tmq_risk_pkg::reason_e reason);
    return rejects_by_reason[reason];
  endfunction

  task automatic start_phase(string name);
    phase = name;
    mismatches = 0;
    checks = 0;
    $display("[%0d] chain: %s", clock_count, name);
  endtask

  task automatic end_phase();
    settle();
    check_answers();
    $display(
        "[%0d] chain: %s: %0d requests, %0d forwarded (%0d new, %0d replace, %0d cancel), %0d checks, %0d mismatches",
        clock_count, phase, engine_requests, forwarded_new + forwarded_replace + forwarded_cancel,
        forwarded_new, forwarded_replace, forwarded_cancel, checks, mismatches);
    if (mismatches == 0 && checks != 0) passed++;
    else failed++;
  endtask

  // Quote every instrument through an open gate, with the request port stalling
  task automatic phase_quoting();
    start_phase("quoting through an open gate");
    entry_stall_permille = 200;
    for (int unsigned i = 0; i < INSTRUMENTS; i++) u_book.push(u_book.next_book(i, SHAPE_NORMAL));
    u_book.instrument_base  = 0;
    u_book.instrument_count = INSTRUMENTS;
    u_book.stream_traffic(400);
    settle();
    check_quotes();
    checks++;
    if (forwarded_new < longint'(2 * INSTRUMENTS)) begin
      mismatch($sformatf("only %0d news forwarded", forwarded_new));
    end
    entry_stall_permille = 0;
    end_phase();
  endtask

  // A long limit below the engine's bid size: every bid new and replace of that instrument is
  // refused and asked again, while its ask keeps moving
  task automatic phase_long_limit();
    longint earlier;
    logic [31:0] resting_price;
    start_phase("long limit under the bid size");
    earlier = rejects(tmq_risk_pkg::REASON_LONG);
    resting_price = u_oe.book_orders[LONG_INSTRUMENT][0].price;
    gate_limit(LONG_INSTRUMENT, LONG_LIMIT, 32'hFFFF_FFFF);
    watch(clock_count, int'(LONG_INSTRUMENT), int'(tmq_pkg::SIDE_BID));
    for (int n = 0; n < 40; n++) begin
      u_book.mid_price[LONG_INSTRUMENT] += 32'd3;
      u_book.push(u_book.next_book(LONG_INSTRUMENT, SHAPE_NORMAL));
      u_book.push(u_book.next_book((LONG_INSTRUMENT + 1) % INSTRUMENTS, SHAPE_NORMAL));
      repeat (30) @(negedge clk);
    end

    // The engine asks again after every reject, so the traffic only stops with the limit gone
    repeat (1000) @(negedge clk);
    checks++;
    if (rejects(tmq_risk_pkg::REASON_LONG) == earlier) mismatch("no request refused as LONG");
    checks++;
    if (watched_quotes != 0) begin
      mismatch($sformatf("%0d bids of the limited instrument reached order entry", watched_quotes));
    end
    checks++;
    if (u_oe.book_orders[LONG_INSTRUMENT][0].live &&
        u_oe.book_orders[LONG_INSTRUMENT][0].price != resting_price) begin
      mismatch("the resting bid moved past the limit");
    end
    checks++;
    if (!u_oe.book_orders[LONG_INSTRUMENT][1].live) mismatch("the ask stopped quoting");
    $display("[%0d] chain: %0d LONG rejects", clock_count, rejects(tmq_risk_pkg::REASON_LONG
             ) - earlier);
    watch(-1, -1, -1);
    gate_limit(LONG_INSTRUMENT, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    end_phase();
  endtask

  // A nearly empty rate bucket under a burst of book moves
  task automatic phase_rate_limit();
    longint earlier;
    start_phase("rate limit under a burst");
    earlier = rejects(tmq_risk_pkg::REASON_RATE);
    gate_bucket(32'h0000_0100, 32'd2, 32'd2);
    u_book.stream_traffic(300);
    u_book.drain();
    repeat (500) @(negedge clk);
    checks++;
    if (rejects(tmq_risk_pkg::REASON_RATE) == earlier) mismatch("no request refused as RATE");
    $display("[%0d] chain: %0d RATE rejects", clock_count, rejects(tmq_risk_pkg::REASON_RATE
             ) - earlier);
    gate_bucket(32'h1_0000, 32'hFFFF, 32'hFFFF);
    end_phase();
  endtask

  // Fills of resting orders pass the gate into the engine, whose quotes then skew
  task automatic phase_fills();
    longint earlier;
    int unsigned sent;
    start_phase("fills through the gate");
    earlier = fills_to_engine;
    sent = 0;
    for (int n = 0; n < 60; n++) begin
      int unsigned i;
      int unsigned s;
      int quantity;
      i = $urandom_range(INSTRUMENTS - 1);
      s = $urandom_range(1);
      if (!u_oe.in_flight[i][s] && u_oe.ack_queue.size() == 0) begin
        quantity = u_oe.fill_order(i, tmq_pkg::side_e'(s), $urandom_range(30, 1));
        if (quantity != 0) begin
          u_fill.push(u_fill.make_fill(i, tmq_pkg::side_e'(s), (s == 0) ? quantity : -quantity));
          sent++;
        end
      end
      u_fill.drain();
      u_book.push(u_book.next_book(i, SHAPE_NORMAL));
      repeat (20) @(negedge clk);
    end
    settle();
    checks++;
    if (fills_to_engine - earlier != longint'(sent)) begin
      mismatch($sformatf("%0d fills sent, %0d reached the engine", sent, fills_to_engine - earlier
               ));
    end
    $display("[%0d] chain: %0d fills passed to the engine", clock_count, sent);
    end_phase();
  endtask

  // The engine's kill cancels every quote through the gate, and nothing new enters the gate
  // after it
  task automatic phase_engine_kill();
    longint kill_cycle;
    longint clear_cycle;
    start_phase("engine kill");
    entry_stall_permille = 300;
    checks++;
    if (live_at_entry() == 0) mismatch("nothing live at order entry earlier the kill");
    fork
      u_book.stream_traffic(600);
      u_engine_axi.kill(1'b1, kill_cycle);
    join
    watch(kill_cycle + longint'(KILL_TARGET), -1, -1, 1'b1);
    u_book.stream_traffic(300);
    entry_stall_permille = 0;
    settle();
    checks++;
    if (live_at_entry() != 0) begin
      mismatch($sformatf("%0d quotes still live at order entry under the kill", live_at_entry()));
    end
    checks++;
    if (watched_quotes != 0) begin
      mismatch($sformatf("%0d new or replace requests offered under the kill", watched_quotes));
    end
    $display("[%0d] chain: kill written in cycle %0d, %0d sides live at order entry", clock_count,
             kill_cycle, live_at_entry());
    watch(-1, -1, -1);
    u_engine_axi.kill(1'b0, clear_cycle);
    u_book.stream_traffic(200);
    end_phase();
  endtask

  // The gate's own kill refuses the engine's quotes within its target and passes its cancels
  task automatic phase_gate_kill();
    longint earlier;
    longint forwarded_earlier;
    start_phase("gate kill");
    earlier = rejects(tmq_risk_pkg::REASON_KILL);
    entry_stall_permille = 300;
    fork
      u_book.stream_traffic(400);
      begin
        repeat (200) @(negedge clk);
        kill = 1'b1;
        watch(clock_count + longint'(KILL_TARGET), -1, -1);
      end
    join
    u_book.drain();
    repeat (1000) @(negedge clk);
    checks++;
    if (watched_quotes != 0) begin
      mismatch($sformatf("%0d new or replace requests offered under kill_i", watched_quotes));
    end
    checks++;
    if (rejects(tmq_risk_pkg::REASON_KILL) == earlier) mismatch("no request refused as KILL");
    $display("[%0d] chain: %0d KILL rejects", clock_count, rejects(tmq_risk_pkg::REASON_KILL
             ) - earlier);

    // Release the kill and quote again
    watch(-1, -1, -1);
    kill = 1'b0;
    entry_stall_permille = 0;
    forwarded_earlier = forwarded_new + forwarded_replace;
    u_book.stream_traffic(300);
    settle();
    checks++;
    if (forwarded_new + forwarded_replace == forwarded_earlier) begin
      mismatch("no quote passed after the kill was released");
    end
    end_phase();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_oe.seed_value   = seed * 8 + 4;
    u_book.seed_value = seed * 8 + 5;
    u_fill.seed_value = seed * 8 + 6;
    $display("[%0d] chain: seed %0d", clock_count, seed);
    reset_both();
    configure_engine();
    configure_gate();
    $display("[%0d] chain: engine and gate configured for %0d instruments", clock_count,
             INSTRUMENTS);

    phase_quoting();
    phase_long_limit();
    phase_rate_limit();
    phase_fills();
    phase_engine_kill();
    phase_gate_kill();

    checks = u_oe.errors + u_engine_axi.errors + u_gate_axi.errors;
    if (checks != 0) begin
      $display("chain: %0d errors in the bus-functional models", checks);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("chain test failed");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
