// Engine, risk gate and order-entry chain testbench

module tmq_oe_chain_tb;
  timeunit 1ns; timeprecision 1ps;

  // The bench ignores the outputs it checks nothing about
  /* verilator lint_off UNUSEDSIGNAL */

  import tmq_tb_pkg::*;
  import tmq_oe_tb_pkg::*;
  import tmq_oe_exchange_pkg::tmq_oe_exchange;
  import tmq_oe_exchange_pkg::byte_q;
  import tmq_oe_exchange_pkg::get_le;

  typedef tmq_risk_pkg::req_t gate_req_t;
  typedef tmq_risk_pkg::ack_t gate_ack_t;
  typedef tmq_risk_pkg::fill_t gate_fill_t;

  localparam int unsigned INSTRUMENTS = 8;
  localparam int unsigned SESSIONS = 2;
  localparam int unsigned LONG_INSTRUMENT = 3;
  localparam logic [31:0] LONG_LIMIT = 32'd50;
  localparam int unsigned ACK_DEPTH = 4;
  localparam int unsigned QUIET_CYCLES = 300;
  localparam int unsigned DETAIL_LIMIT = 10;
  localparam longint WATCHDOG_CYCLES = 600000;

  // Order-entry counters read by the bench
  localparam int COUNT_SPEC_COMMITTED = 6;
  localparam int COUNT_SPEC_REJECTED = 7;
  localparam int COUNT_SPEC_LATE = 8;
  localparam int COUNT_VERDICT_MISMATCH = 9;
  localparam int COUNT_REJECTS = 10;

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
  logic           engine_fill_valid;
  logic           engine_fill_ready;
  logic           engine_req_valid;
  logic           engine_req_ready;
  tmq_pkg::req_t  engine_req;
  logic           engine_ack_valid = 1'b0;
  logic           engine_ack_ready;
  tmq_pkg::ack_t  engine_ack = '0;

  // Gate ports
  logic           gate_req_valid_in;
  logic           gate_req_ready;
  logic           gate_req_valid;
  logic           gate_req_ready_in;
  gate_req_t      gate_req;
  logic           gate_ack_valid_in;
  logic           gate_ack_ready;
  logic           gate_ack_valid;
  gate_ack_t      gate_ack;
  logic           gate_fill_valid_in;
  logic           gate_fill_ready;
  logic           gate_fill_valid;
  gate_fill_t     gate_fill;
  logic           kill = 1'b0;

  // Order-entry ports
  logic           entry_req_valid;
  logic           entry_req_ready;
  logic           verdict_valid;
  logic           verdict_ready;
  logic [ 15:0]   verdict_data;
  logic           entry_ack_valid;
  logic           entry_ack_ready;
  logic [ 63:0]   entry_ack;
  logic           entry_fill_valid;
  logic           entry_fill_ready;
  logic [ 63:0]   entry_fill;
  logic           tx_valid;
  logic           tx_ready = 1'b1;
  logic [ 63:0]   tx_data;
  logic [  7:0]   tx_keep;
  logic           tx_last;
  logic           tx_abort;
  logic           rx_valid;
  logic [ 63:0]   rx_data;
  logic [  7:0]   rx_keep;
  logic           rx_last;
  logic           rx_error;
  logic           irq;

  // Configuration ports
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
  logic entry_awvalid;
  logic entry_awready;
  logic [11:0] entry_awaddr;
  logic [2:0] entry_awprot;
  logic entry_wvalid;
  logic entry_wready;
  logic [31:0] entry_wdata;
  logic [3:0] entry_wstrb;
  logic entry_bvalid;
  logic entry_bready;
  logic [1:0] entry_bresp;
  logic entry_arvalid;
  logic entry_arready;
  logic [11:0] entry_araddr;
  logic [2:0] entry_arprot;
  logic entry_rvalid;
  logic entry_rready;
  logic [31:0] entry_rdata;
  logic [1:0] entry_rresp;

  // Request split: the engine's ready is held until the gate and order entry have both taken
  // the beat, and each side sees valid fall only after its own handshake
  logic gate_req_taken = 1'b0;
  logic entry_req_taken = 1'b0;

  assign gate_req_valid_in = engine_req_valid && !gate_req_taken;
  assign entry_req_valid   = engine_req_valid && !entry_req_taken;
  assign engine_req_ready  = (gate_req_taken || gate_req_ready) &&
                             (entry_req_taken || entry_req_ready);

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_req_taken  <= 1'b0;
      entry_req_taken <= 1'b0;
    end else if (engine_req_valid && engine_req_ready) begin
      gate_req_taken  <= 1'b0;
      entry_req_taken <= 1'b0;
    end else begin
      if (gate_req_valid_in && gate_req_ready) gate_req_taken <= 1'b1;
      if (entry_req_valid && entry_req_ready) entry_req_taken <= 1'b1;
    end
  end

  // Ack split: order entry's ack goes to the gate's ack input and to the engine's ack queue
  logic gate_ack_taken = 1'b0;
  logic queue_ack_taken = 1'b0;
  logic ack_room = 1'b1;

  assign gate_ack_valid_in = entry_ack_valid && !gate_ack_taken;
  assign entry_ack_ready   = (gate_ack_taken || gate_ack_ready) && (queue_ack_taken || ack_room);

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_ack_taken  <= 1'b0;
      queue_ack_taken <= 1'b0;
    end else if (entry_ack_valid && entry_ack_ready) begin
      gate_ack_taken  <= 1'b0;
      queue_ack_taken <= 1'b0;
    end else begin
      if (gate_ack_valid_in && gate_ack_ready) gate_ack_taken <= 1'b1;
      if (entry_ack_valid && ack_room) queue_ack_taken <= 1'b1;
    end
  end

  // Fill split: order entry's fill goes to the engine and the gate
  logic gate_fill_taken = 1'b0;
  logic engine_fill_taken = 1'b0;

  assign gate_fill_valid_in = entry_fill_valid && !gate_fill_taken;
  assign engine_fill_valid  = entry_fill_valid && !engine_fill_taken;
  assign entry_fill_ready   = (gate_fill_taken || gate_fill_ready) &&
                              (engine_fill_taken || engine_fill_ready);

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_fill_taken   <= 1'b0;
      engine_fill_taken <= 1'b0;
    end else if (entry_fill_valid && entry_fill_ready) begin
      gate_fill_taken   <= 1'b0;
      engine_fill_taken <= 1'b0;
    end else begin
      if (gate_fill_valid_in && gate_fill_ready) gate_fill_taken <= 1'b1;
      if (engine_fill_valid && engine_fill_ready) engine_fill_taken <= 1'b1;
    end
  end

  // The gate's outputs are all drained by the bench; its forwarded requests stall at random
  int unsigned gate_stall_permille = 0;
  always @(posedge clk) gate_req_ready_in <= $urandom_range(0, 999) >= gate_stall_permille;

  tmq_top u_engine (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .book_valid_i (book_valid),
      .book_ready_o (book_ready),
      .book_i       (book_data),
      .fill_valid_i (engine_fill_valid),
      .fill_ready_o (engine_fill_ready),
      .fill_i       (tmq_pkg::fill_t'(entry_fill)),
      .req_valid_o  (engine_req_valid),
      .req_ready_i  (engine_req_ready),
      .req_o        (engine_req),
      .ack_valid_i  (engine_ack_valid),
      .ack_ready_o  (engine_ack_ready),
      .ack_i        (engine_ack),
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
      .req_valid_i  (gate_req_valid_in),
      .req_ready_o  (gate_req_ready),
      .req_i        (gate_req_t'(engine_req)),
      .req_valid_o  (gate_req_valid),
      .req_ready_i  (gate_req_ready_in),
      .req_o        (gate_req),
      .ack_valid_i  (gate_ack_valid_in),
      .ack_ready_o  (gate_ack_ready),
      .ack_i        (gate_ack_t'(entry_ack)),
      .ack_valid_o  (gate_ack_valid),
      .ack_ready_i  (1'b1),
      .ack_o        (gate_ack),
      .fill_valid_i (gate_fill_valid_in),
      .fill_ready_o (gate_fill_ready),
      .fill_i       (gate_fill_t'(entry_fill)),
      .fill_valid_o (gate_fill_valid),
      .fill_ready_i (1'b1),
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

  tmq_risk_props u_gate_props (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .req_valid_i  (gate_req_valid_in),
      .req_ready_o  (gate_req_ready),
      .req_i        (gate_req_t'(engine_req)),
      .req_valid_o  (gate_req_valid),
      .req_ready_i  (gate_req_ready_in),
      .req_o        (gate_req),
      .ack_valid_i  (gate_ack_valid_in),
      .ack_ready_o  (gate_ack_ready),
      .ack_i        (gate_ack_t'(entry_ack)),
      .ack_valid_o  (gate_ack_valid),
      .ack_ready_i  (1'b1),
      .ack_o        (gate_ack),
      .fill_valid_i (gate_fill_valid_in),
      .fill_ready_o (gate_fill_ready),
      .fill_i       (gate_fill_t'(entry_fill)),
      .fill_valid_o (gate_fill_valid),
      .fill_ready_i (1'b1),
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

  tmq_oe_top u_entry (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .req_valid_i    (entry_req_valid),
      .req_ready_o    (entry_req_ready),
      .req_i          (engine_req),
      .verdict_valid_i(verdict_valid),
      .verdict_ready_o(verdict_ready),
      .verdict_i      (verdict_data),
      .ack_valid_o    (entry_ack_valid),
      .ack_ready_i    (entry_ack_ready),
      .ack_o          (entry_ack),
      .fill_valid_o   (entry_fill_valid),
      .fill_ready_i   (entry_fill_ready),
      .fill_o         (entry_fill),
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
      .s_axi_awvalid  (entry_awvalid),
      .s_axi_awready  (entry_awready),
      .s_axi_awaddr   (entry_awaddr),
      .s_axi_awprot   (entry_awprot),
      .s_axi_wvalid   (entry_wvalid),
      .s_axi_wready   (entry_wready),
      .s_axi_wdata    (entry_wdata),
      .s_axi_wstrb    (entry_wstrb),
      .s_axi_bvalid   (entry_bvalid),
      .s_axi_bready   (entry_bready),
      .s_axi_bresp    (entry_bresp),
      .s_axi_arvalid  (entry_arvalid),
      .s_axi_arready  (entry_arready),
      .s_axi_araddr   (entry_araddr),
      .s_axi_arprot   (entry_arprot),
      .s_axi_rvalid   (entry_rvalid),
      .s_axi_rready   (entry_rready),
      .s_axi_rdata    (entry_rdata),
      .s_axi_rresp    (entry_rresp)
  );

  logic verdicts_on = 1'b0;

  tmq_oe_props u_entry_props (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .req_valid_i    (entry_req_valid),
      .req_ready_o    (entry_req_ready),
      .req_i          (engine_req),
      .verdict_valid_i(verdict_valid),
      .verdict_ready_o(verdict_ready),
      .verdict_i      (verdict_data),
      .ack_valid_o    (entry_ack_valid),
      .ack_ready_i    (entry_ack_ready),
      .ack_o          (entry_ack),
      .fill_valid_o   (entry_fill_valid),
      .fill_ready_i   (entry_fill_ready),
      .fill_o         (entry_fill),
      .mac_tx_valid_o (tx_valid),
      .mac_tx_ready_i (tx_ready),
      .mac_tx_data_o  (tx_data),
      .mac_tx_keep_o  (tx_keep),
      .mac_tx_last_o  (tx_last),
      .mac_tx_abort_o (tx_abort),
      .mac_rx_valid_i (rx_valid),
      .mac_rx_keep_i  (rx_keep),
      .mac_rx_last_i  (rx_last),
      .verdicts_on_i  (verdicts_on),
      .one_per_side_i (1'b1)
  );

  // Bus-functional models
  tmq_book_source u_book (
      .clk    (clk),
      .cycle_i(clock_count),
      .valid_o(book_valid),
      .ready_i(book_ready),
      .data_o (book_data)
  );

  tmq_oe_verdict_source u_verdicts (
      .clk    (clk),
      .rst_ni (rst_ni),
      .cycle_i(clock_count),
      .valid_o(verdict_valid),
      .ready_i(verdict_ready),
      .data_o (verdict_data)
  );

  tmq_oe_mac_rx_driver u_rx (
      .clk    (clk),
      .rst_ni (rst_ni),
      .cycle_i(clock_count),
      .valid_o(rx_valid),
      .data_o (rx_data),
      .keep_o (rx_keep),
      .last_o (rx_last),
      .error_o(rx_error)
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

  tmq_axi_lite_master u_entry_axi (
      .clk    (clk),
      .cycle_i(clock_count),
      .start_i(1'b1),
      .awvalid(entry_awvalid),
      .awready(entry_awready),
      .awaddr (entry_awaddr),
      .awprot (entry_awprot),
      .wvalid (entry_wvalid),
      .wready (entry_wready),
      .wdata  (entry_wdata),
      .wstrb  (entry_wstrb),
      .bvalid (entry_bvalid),
      .bready (entry_bready),
      .bresp  (entry_bresp),
      .arvalid(entry_arvalid),
      .arready(entry_arready),
      .araddr (entry_araddr),
      .arprot (entry_arprot),
      .rvalid (entry_rvalid),
      .rready (entry_rready),
      .rdata  (entry_rdata),
      .rresp  (entry_rresp)
  );

  // Results
  string       phase = "start";
  int unsigned checks = 0;
  int unsigned mismatches = 0;
  int          passed = 0;
  int          failed = 0;
  bit          finished = 1'b0;

  function automatic void mismatch(string message);
    mismatches++;
    if (mismatches <= DETAIL_LIMIT) $display("  [%0d] %s: %s", clock_count, phase, message);
  endfunction

  // Exchange: each beat taken, then the next receive beat, then its timers, once a cycle
  tmq_oe_exchange exchange;
  logic           tx_taken = 1'b0;
  logic [63:0]    tx_taken_data;
  logic [ 7:0]    tx_taken_keep;
  logic           tx_taken_last;
  logic           tx_taken_abort;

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
      valid = exchange.get_rx_beat(data, keep, last, error);
      u_rx.drive(valid, data, keep, last, error);
      exchange.tick();
    end
  end

  // Requests waiting for the gate's outcome, in request order
  typedef struct {
    tmq_pkg::req_t request;
    bit            known;
    bit            pass;
  } pending_t;

  pending_t      pending                 [$];
  tmq_pkg::req_t forwarded               [SESSIONS][$];
  tmq_pkg::ack_t engine_acks             [$];
  tmq_pkg::ack_t rejects_held            [$];
  tmq_pkg::ack_t rejects_released        [$];
  longint        release_cycles          [$];

  // Cycles added between a reject verdict and its gate reject reaching the engine (+reject_hold),
  // which shows how long order entry keeps the side in flight after the verdict
  longint        reject_hold = 0;
  logic [63:0]   ack_echoes              [$];
  logic [63:0]   fill_echoes             [$];
  bit            engine_in_flight        [1024][2];
  string         slot_history            [2048][$];

  // Totals
  longint        engine_requests = 0;
  longint        engine_answers = 0;
  longint        engine_fills = 0;
  longint        second_requests = 0;
  longint        gate_forwarded = 0;
  longint        gate_rejects = 0;
  longint        gate_rejects_by_reason  [16];
  longint        entry_acks = 0;
  longint        entry_acks_by_status    [4];
  longint        entry_fills = 0;
  longint        verdicts_pass = 0;
  longint        verdicts_reject = 0;
  int unsigned   ack_queue_peak = 0;

  function automatic int session_of(int instrument);
    return instrument % int'(SESSIONS);
  endfunction

  // Keep the last events of each slot for the messages below
  function automatic void note_slot(int slot, string event_text);
    slot_history[slot].push_back($sformatf("%0d %s", clock_count, event_text));
    if (slot_history[slot].size() > 8) void'(slot_history[slot].pop_front());
  endfunction

  function automatic string history_text(int slot);
    string text;
    text = "";
    for (int k = 0; k < slot_history[slot].size(); k++) text = {text, "; ", slot_history[slot][k]};
    return text;
  endfunction

  // Record the gate's outcome for the oldest request of the slot that has none yet
  function automatic void gate_outcome(int slot, bit pass, tmq_pkg::req_t request);
    for (int k = 0; k < pending.size(); k++) begin
      if (!pending[k].known && int'(pending[k].request.slot) == slot) begin
        if (pass && request != pending[k].request) begin
          mismatch($sformatf("gate forwarded %s for %s", req_text(request),
                             req_text(pending[k].request)));
        end
        pending[k].known = 1'b1;
        pending[k].pass  = pass;
        return;
      end
    end
    mismatch($sformatf("gate outcome for slot %0d with no request waiting", slot));
  endfunction

  // Turn the known outcomes at the head into verdicts. The gate's outcome comes 8 cycles after
  // the request and a lone frame's last beat falls due about 9 cycles later, so a short delay
  // meets the frame and a long one is late.
  function automatic void issue_verdicts();
    while (pending.size() != 0 && pending[0].known) begin
      pending_t head;
      longint   delay;
      head  = pending.pop_front();
      if ($urandom_range(0, 99) < 60) delay = longint'($urandom_range(0, 4));
      else delay = longint'($urandom_range(8, 30));
      u_verdicts.push({4'd0, head.pass, head.request.slot}, clock_count + delay);
      if (head.pass) verdicts_pass++;
      else verdicts_reject++;
    end
  endfunction

  // Engine request port, gate outputs and order entry's reports
  always @(posedge clk) begin
    if (rst_ni) begin
      if (engine_req_valid && engine_req_ready) begin
        int i;
        int s;
        i = int'(engine_req.instrument);
        s = int'(engine_req.side);
        engine_requests++;
        if (engine_in_flight[i][s]) begin
          second_requests++;
          mismatch($sformatf("second request in flight at the engine: %s", req_text(engine_req)));
        end
        engine_in_flight[i][s] = 1'b1;
        note_slot(int'(engine_req.slot), $sformatf("request kind %0d", engine_req.kind));
        pending.push_back('{request: engine_req, known: 1'b0, pass: 1'b0});
      end

      if (gate_req_valid && gate_req_ready_in) begin
        tmq_pkg::req_t request;
        request = tmq_pkg::req_t'(gate_req);
        gate_forwarded++;
        gate_outcome(int'(request.slot), 1'b1, request);
        forwarded[session_of(int'(request.instrument))].push_back(request);
      end

      if (gate_ack_valid) begin
        tmq_pkg::ack_t ack;
        ack = tmq_pkg::ack_t'(gate_ack);
        if (ack.status == tmq_pkg::ACK_REJECT_OTHER && ack.reserved_low >= 8'd1 &&
            ack.reserved_low <= 8'd13) begin
          gate_rejects++;
          gate_rejects_by_reason[ack.reserved_low[3:0]]++;
          gate_outcome(int'(ack.slot), 1'b0, '0);
          note_slot(int'(ack.slot), $sformatf("gate reject %0d", ack.reserved_low));
          rejects_held.push_back(ack);
        end else if (ack_echoes.size() == 0) begin
          mismatch($sformatf("gate passed ack %016h that order entry never sent", gate_ack));
        end else begin
          logic [63:0] sent;
          sent = ack_echoes.pop_front();
          if (sent != gate_ack) mismatch($sformatf("gate passed ack %016h for %016h", gate_ack, sent));
        end
      end

      if (gate_fill_valid) begin
        if (fill_echoes.size() == 0) begin
          mismatch($sformatf("gate passed fill %016h that order entry never sent", gate_fill));
        end else begin
          logic [63:0] sent;
          sent = fill_echoes.pop_front();
          if (sent != gate_fill) mismatch($sformatf("gate passed fill %016h for %016h", gate_fill, sent));
        end
      end

      // Release a gate reject to the engine only once order entry has taken its reject verdict.
      // Released earlier, the engine could ask again while the old request still counts as in
      // flight at order entry, which then answers IN_FLIGHT.
      if (verdict_valid && verdict_ready) begin
        note_slot(int'(verdict_data[10:0]), $sformatf("verdict pass %0d", verdict_data[11]));
      end
      if (verdict_valid && verdict_ready && !verdict_data[11]) begin
        if (rejects_held.size() == 0) begin
          mismatch($sformatf("reject verdict for slot %0d with no gate reject held",
                             verdict_data[10:0]));
        end else begin
          tmq_pkg::ack_t reject;
          reject = rejects_held.pop_front();
          if (reject.slot != verdict_data[10:0]) begin
            mismatch($sformatf("reject verdict for slot %0d, gate reject for slot %0d",
                               verdict_data[10:0], reject.slot));
          end
          rejects_released.push_back(reject);
          release_cycles.push_back(clock_count + reject_hold);
        end
      end
      while (release_cycles.size() != 0 && release_cycles[0] <= clock_count) begin
        void'(release_cycles.pop_front());
        engine_acks.push_back(rejects_released.pop_front());
      end

      if (entry_ack_valid && entry_ack_ready) begin
        entry_acks++;
        entry_acks_by_status[entry_ack[9:8]]++;
        note_slot(int'(entry_ack[31:21]), $sformatf("order-entry ack status %0d reason %0d",
                                                    entry_ack[9:8], entry_ack[7:0]));

        // The engine keeps one request a side in flight, so order entry never finds a second
        if (entry_ack[9:8] == 2'd2 && entry_ack[7:0] == 8'd34) begin
          mismatch($sformatf("order entry answered IN_FLIGHT for slot %0d%s", entry_ack[31:21],
                             history_text(int'(entry_ack[31:21]))));
        end
        ack_echoes.push_back(entry_ack);
        engine_acks.push_back(tmq_pkg::ack_t'(entry_ack));
      end

      if (entry_fill_valid && entry_fill_ready) begin
        entry_fills++;
        fill_echoes.push_back(entry_fill);
      end

      if (engine_fill_valid && engine_fill_ready) engine_fills++;
      issue_verdicts();
    end
  end

  // Offer the merged acks to the engine in arrival order, each held until taken
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_ack_valid <= 1'b0;
    end else begin
      bit taken;
      taken = engine_ack_valid && engine_ack_ready;
      if (taken) begin
        int i;
        int s;
        i = int'(engine_ack.instrument);
        s = int'(engine_ack.side);
        engine_answers++;
        if (!engine_in_flight[i][s]) begin
          mismatch($sformatf("ack for instr %0d side %0d with nothing in flight", i, s));
        end
        engine_in_flight[i][s] = 1'b0;
        note_slot(int'(engine_ack.slot), $sformatf("engine ack status %0d", engine_ack.status));
      end
      if (!engine_ack_valid || taken) begin
        if (engine_acks.size() != 0) begin
          engine_ack_valid <= 1'b1;
          engine_ack <= engine_acks.pop_front();
        end else begin
          engine_ack_valid <= 1'b0;
        end
      end
    end
  end

  // Room in the engine's ack queue for order entry's next ack, judged once a cycle
  always @(negedge clk) begin
    ack_room = engine_acks.size() < int'(ACK_DEPTH);
    if (engine_acks.size() > int'(ack_queue_peak)) ack_queue_peak = engine_acks.size();
  end

  // Watchdog
  always @(posedge clk) begin
    if (!finished && clock_count > WATCHDOG_CYCLES) begin
      finished = 1'b1;
      $display("[%0d] ERROR watchdog: chain stuck in %s", clock_count, phase);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $error("chain test failed");
      $finish;
    end
  end

  function automatic int unsigned in_flight_at_engine();
    int unsigned count;
    count = 0;
    for (int i = 0; i < 1024; i++) begin
      for (int s = 0; s < 2; s++) if (engine_in_flight[i][s]) count++;
    end
    return count;
  endfunction

  function automatic bit exchange_quiet();
    if (!exchange.network_idle()) return 1'b0;
    for (int s = 0; s < int'(SESSIONS); s++) if (!exchange.quiet(s)) return 1'b0;
    return 1'b1;
  endfunction

  // Wait until the book feed is empty and no request, verdict, ack, fill or frame has moved
  task automatic settle(input longint limit = 200000);
    longint quiet_since;
    longint waited;
    quiet_since = clock_count;
    waited = 0;
    while (clock_count - quiet_since < longint'(QUIET_CYCLES) && waited < limit) begin
      @(negedge clk);
      waited++;
      if (u_book.queue.size() != 0 || book_valid || engine_req_valid || gate_req_valid ||
          gate_ack_valid || gate_fill_valid || entry_ack_valid || entry_fill_valid ||
          engine_ack_valid || engine_acks.size() != 0 || rejects_held.size() != 0 ||
          rejects_released.size() != 0 ||
          pending.size() != 0 ||
          u_verdicts.pending() != 0 || tx_valid || rx_valid || !exchange_quiet()) begin
        quiet_since = clock_count;
      end
    end
    if (clock_count - quiet_since < longint'(QUIET_CYCLES)) begin
      mismatch($sformatf("traffic never settled: %0d pending, %0d verdicts, %0d acks queued",
                         pending.size(), u_verdicts.pending(), engine_acks.size()));
    end
    $display("[%0d] chain: settled after %0d cycles", clock_count, waited);
  endtask

  // Reset the three blocks together and wait for all of them to take traffic
  task automatic reset_all();
    int unsigned waited;
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (5) @(negedge clk);
    rst_ni = 1'b1;
    waited = 0;
    while (!(book_ready && gate_req_ready && gate_ack_ready && entry_req_ready) &&
           waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    $display("[%0d] chain: three blocks initialized after %0d cycles", clock_count, waited);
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

  // Write an order-entry register and expect OKAY
  task automatic entry_write(input logic [11:0] address, input logic [31:0] data);
    logic [1:0] resp;
    u_entry_axi.write(address, data, resp);
    if (resp != RESP_OKAY) begin
      mismatch($sformatf("order-entry write 0x%08h to 0x%03h answered %0d", data, address, resp));
    end
  endtask

  task automatic entry_read(input logic [11:0] address, output logic [31:0] data);
    u_entry_axi.read_ok(address, data);
  endtask

  function automatic logic [11:0] counter_address(int index);
    return ADDR_COUNTERS + 12'(4 * index);
  endfunction

  // Addresses, timers, sessions connected and open for orders, instruments enabled on them, and
  // verdicts with speculation
  task automatic configure_entry();
    logic [31:0] status;
    int unsigned waited;
    waited = 0;
    do begin
      entry_read(ADDR_STATUS, status);
      waited++;
    end while (!status[STATUS_INIT_DONE] && waited < 2000);
    checks++;
    if (!status[STATUS_INIT_DONE]) mismatch("order-entry initialization never ended");

    // Block addresses and timers; retransmission is needed once the network loses frames
    entry_write(ADDR_MAC_LO, BLOCK_MAC[31:0]);
    entry_write(ADDR_MAC_HI, {16'd0, BLOCK_MAC[47:32]});
    entry_write(ADDR_IP, BLOCK_IP);
    entry_write(ADDR_TTL, 32'd64);
    entry_write(ADDR_TICK_DIVIDER, 32'd1);
    entry_write(ADDR_RTO_INITIAL, 32'd400);
    entry_write(ADDR_RTO_MAX, 32'd1600);
    entry_write(ADDR_RETRY_LIMIT, 32'd12);
    entry_write(ADDR_DELAYED_ACK, 32'd0);
    entry_write(ADDR_PERSIST, 32'd300);
    entry_write(ADDR_TIME_WAIT, 32'd100);

    // Sessions
    for (int s = 0; s < int'(SESSIONS); s++) begin
      entry_write(session_address(s, SESSION_PEER_MAC_LO), EXCHANGE_MAC[31:0]);
      entry_write(session_address(s, SESSION_PEER_MAC_HI), {16'd0, EXCHANGE_MAC[47:32]});
      entry_write(session_address(s, SESSION_PEER_IP), EXCHANGE_IP);
      entry_write(session_address(s, SESSION_PORTS), {16'(EXCHANGE_PORT_BASE + s),
                                                      16'(LOCAL_PORT_BASE + s)});
      entry_write(session_address(s, SESSION_ISS), BLOCK_ISS_BASE + 32'(s) * 32'h0010_0000);
      entry_write(session_address(s, SESSION_MSS), 32'd1460);
    end
    for (int s = 0; s < int'(SESSIONS); s++) begin
      logic [31:0] state;
      entry_write(session_address(s, SESSION_COMMAND), COMMAND_CONNECT);
      waited = 0;
      do begin
        repeat (20) @(negedge clk);
        entry_read(session_address(s, SESSION_STATE), state);
        waited++;
      end while (int'(state[3:0]) != TCP_ESTABLISHED && waited < 500);
      checks++;
      if (int'(state[3:0]) != TCP_ESTABLISHED) begin
        mismatch($sformatf("session %0d not ESTABLISHED (state %0d)", s, state[3:0]));
      end
      entry_write(session_address(s, SESSION_COMMAND), COMMAND_ORDERS_ON);
    end

    // Instruments, spread over the sessions
    for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
      entry_write(ADDR_INSTR_INDEX, 32'(i));
      entry_write(ADDR_INSTR_FLAGS, {26'd0, 2'(session_of(int'(i))), 3'd0, 1'b1});
      entry_write(ADDR_INSTR_SECURITY, 32'(1000 + i));
      entry_write(ADDR_INSTR_WRITE, 32'd0);
    end

    // Verdict port and speculation on, counters cleared
    entry_write(ADDR_CONTROL, 32'h7);
    verdicts_on = 1'b1;
    repeat (10) @(negedge clk);
  endtask

  task automatic read_counter(input int index, output longint value);
    logic [31:0] data;
    entry_read(counter_address(index), data);
    value = longint'(data);
  endtask

  // Counters of order entry at the start of a phase
  longint spec_committed_start;
  longint spec_rejected_start;
  longint spec_late_start;
  longint gate_rejects_start;
  longint verdicts_reject_start;

  task automatic start_phase(string name);
    phase = name;
    mismatches = 0;
    checks = 0;
    read_counter(COUNT_SPEC_COMMITTED, spec_committed_start);
    read_counter(COUNT_SPEC_REJECTED, spec_rejected_start);
    read_counter(COUNT_SPEC_LATE, spec_late_start);
    gate_rejects_start = gate_rejects;
    verdicts_reject_start = verdicts_reject;
    $display("[%0d] chain: %s", clock_count, name);
  endtask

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
    checks++;
    if (ack_echoes.size() != 0 || fill_echoes.size() != 0) begin
      mismatch($sformatf("%0d acks and %0d fills never passed the gate", ack_echoes.size(),
                         fill_echoes.size()));
    end
    checks++;
    if (engine_fills != entry_fills) begin
      mismatch($sformatf("%0d fills from order entry, %0d reached the engine", entry_fills,
                         engine_fills));
    end
  endfunction

  task automatic end_phase(output longint spec_committed, output longint spec_rejected,
                           output longint spec_late);
    settle();
    check_answers();
    read_counter(COUNT_SPEC_COMMITTED, spec_committed);
    read_counter(COUNT_SPEC_REJECTED, spec_rejected);
    read_counter(COUNT_SPEC_LATE, spec_late);
    spec_committed -= spec_committed_start;
    spec_rejected -= spec_rejected_start;
    spec_late -= spec_late_start;
    $display(
        "[%0d] chain: %s: %0d requests so far, %0d gate rejects; speculative frames %0d committed, %0d aborted by reject, %0d late; %0d reject verdicts",
        clock_count, phase, engine_requests, gate_rejects - gate_rejects_start, spec_committed,
        spec_rejected, spec_late, verdicts_reject - verdicts_reject_start);
  endtask

  task automatic close_phase();
    $display("[%0d] chain: %s: %0d checks, %0d mismatches", clock_count, phase, checks,
             mismatches);
    if (mismatches == 0 && checks != 0) passed++;
    else failed++;
  endtask

  // Count committed messages of one slot at the exchange
  function automatic int unsigned messages_of_slot(int slot, bit quotes_only);
    int unsigned count;
    count = 0;
    for (int s = 0; s < int'(SESSIONS); s++) begin
      for (int k = 0; k < exchange.committed[s].size(); k++) begin
        byte_q       message;
        logic [31:0] token;
        message = exchange.committed[s][k];
        if (message[2] == tmq_oe_exchange_pkg::TYPE_REPLACE) token = get_le(message, 8, 4);
        else token = get_le(message, 4, 4);
        if (quotes_only && message[2] == tmq_oe_exchange_pkg::TYPE_CANCEL) continue;
        if (message[2] >= tmq_oe_exchange_pkg::TYPE_NEW &&
            message[2] <= tmq_oe_exchange_pkg::TYPE_CANCEL && int'(token[31:21]) == slot) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // A committed message carries the forwarded request's kind, slot, price and quantity
  function automatic bit message_matches(byte_q message, tmq_pkg::req_t request);
    logic [31:0] token;
    case (message[2])
      tmq_oe_exchange_pkg::TYPE_NEW: begin
        token = get_le(message, 4, 4);
        return request.kind == tmq_pkg::REQ_NEW && int'(token[31:21]) == int'(request.slot) &&
            get_le(message, 8, 4) == 32'(1000 + int'(request.instrument)) &&
            message[3] == 8'(request.side) && get_le(message, 12, 4) == request.price &&
            get_le(message, 16, 4) == request.quantity;
      end
      tmq_oe_exchange_pkg::TYPE_REPLACE: begin
        token = get_le(message, 8, 4);
        return request.kind == tmq_pkg::REQ_REPLACE && int'(token[31:21]) == int'(request.slot) &&
            get_le(message, 12, 4) == request.price && get_le(message, 16, 4) == request.quantity;
      end
      tmq_oe_exchange_pkg::TYPE_CANCEL: begin
        token = get_le(message, 4, 4);
        return request.kind == tmq_pkg::REQ_CANCEL && int'(token[31:21]) == int'(request.slot);
      end
      default: return 1'b0;
    endcase
  endfunction

  // The exchange's committed orders are the gate's forwarded requests of their session, in
  // order, where order entry may answer a forwarded request itself and send nothing
  function automatic void check_exchange_stream();
    int unsigned news;
    int unsigned replaces;
    int unsigned cancels;
    news = 0;
    replaces = 0;
    cancels = 0;
    for (int s = 0; s < int'(SESSIONS); s++) begin
      int next;
      next = 0;
      for (int k = 0; k < exchange.committed[s].size(); k++) begin
        byte_q message;
        bit    found;
        message = exchange.committed[s][k];
        if (message[2] < tmq_oe_exchange_pkg::TYPE_NEW ||
            message[2] > tmq_oe_exchange_pkg::TYPE_CANCEL) begin
          continue;
        end
        if (message[2] == tmq_oe_exchange_pkg::TYPE_NEW) news++;
        else if (message[2] == tmq_oe_exchange_pkg::TYPE_REPLACE) replaces++;
        else cancels++;
        found = 1'b0;
        while (!found && next < forwarded[s].size()) begin
          found = message_matches(message, forwarded[s][next]);
          next++;
        end
        checks++;
        if (!found) begin
          mismatch($sformatf("session %0d message %0d (%s) matches no forwarded request", s, k,
                             tmq_oe_exchange_pkg::describe_message(message)));
          break;
        end
      end
    end
    $display("[%0d] chain: exchange committed %0d NEW, %0d REPLACE, %0d CANCEL", clock_count,
             news, replaces, cancels);
    checks++;
    if (news == 0 || replaces == 0) mismatch("quoting never committed both NEWs and REPLACEs");
  endfunction

  // Quote every instrument with the gate open
  task automatic phase_quoting();
    longint committed;
    longint rejected;
    longint late;
    start_phase("quoting through the chain");
    gate_stall_permille = 100;
    for (int unsigned i = 0; i < INSTRUMENTS; i++) u_book.push(u_book.next_book(i, SHAPE_NORMAL));
    u_book.instrument_base  = 0;
    u_book.instrument_count = INSTRUMENTS;
    u_book.stream_traffic(400);
    gate_stall_permille = 0;
    end_phase(committed, rejected, late);
    check_exchange_stream();
    checks++;
    if (committed == 0) mismatch("no speculative frame committed");
    close_phase();
  endtask

  // A long limit below the engine's bid size: every bid new and replace of that instrument is
  // refused by the gate and must never reach the exchange
  task automatic phase_long_limit();
    longint      earlier;
    int unsigned bids_before;
    longint      committed;
    longint      rejected;
    longint      late;
    start_phase("long limit under the bid size");
    earlier = gate_rejects_by_reason[tmq_risk_pkg::REASON_LONG];
    bids_before = messages_of_slot(2 * int'(LONG_INSTRUMENT), 1'b1);
    gate_limit(LONG_INSTRUMENT, LONG_LIMIT, 32'hFFFF_FFFF);
    for (int n = 0; n < 40; n++) begin
      u_book.mid_price[LONG_INSTRUMENT] += 32'd3;
      u_book.push(u_book.next_book(LONG_INSTRUMENT, SHAPE_NORMAL));
      u_book.push(u_book.next_book((LONG_INSTRUMENT + 1) % INSTRUMENTS, SHAPE_NORMAL));
      repeat (30) @(negedge clk);
    end

    // The engine asks again after every reject, so the traffic only stops with the limit gone
    repeat (1000) @(negedge clk);
    checks++;
    if (gate_rejects_by_reason[tmq_risk_pkg::REASON_LONG] == earlier) begin
      mismatch("no request refused as LONG");
    end
    checks++;
    if (messages_of_slot(2 * int'(LONG_INSTRUMENT), 1'b1) != bids_before) begin
      mismatch($sformatf("%0d bid quotes of the limited instrument reached the exchange",
                         messages_of_slot(2 * int'(LONG_INSTRUMENT), 1'b1) - bids_before));
    end
    $display("[%0d] chain: %0d LONG rejects", clock_count,
             gate_rejects_by_reason[tmq_risk_pkg::REASON_LONG] - earlier);
    gate_limit(LONG_INSTRUMENT, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    end_phase(committed, rejected, late);
    checks++;
    if (rejected == 0) mismatch("no speculative frame aborted by a reject");
    $display("[%0d] chain: %0d reject verdicts, %0d aborted a speculative frame, %0d removed queued or late messages",
             clock_count, verdicts_reject - verdicts_reject_start, rejected,
             verdicts_reject - verdicts_reject_start - rejected);
    close_phase();
  endtask

  // A nearly empty rate bucket under a burst of book moves
  task automatic phase_rate_limit();
    longint earlier;
    longint committed;
    longint rejected;
    longint late;
    start_phase("rate limit under a burst");
    earlier = gate_rejects_by_reason[tmq_risk_pkg::REASON_RATE];
    gate_bucket(32'h0000_0400, 32'd2, 32'd2);
    u_book.stream_traffic(300);
    u_book.drain();
    repeat (500) @(negedge clk);
    checks++;
    if (gate_rejects_by_reason[tmq_risk_pkg::REASON_RATE] == earlier) begin
      mismatch("no request refused as RATE");
    end
    $display("[%0d] chain: %0d RATE rejects", clock_count,
             gate_rejects_by_reason[tmq_risk_pkg::REASON_RATE] - earlier);
    gate_bucket(32'h1_0000, 32'hFFFF, 32'hFFFF);
    end_phase(committed, rejected, late);
    checks++;
    if (verdicts_reject == verdicts_reject_start) mismatch("no reject verdict given");
    $display("[%0d] chain: %0d reject verdicts, %0d aborted a speculative frame, %0d removed queued or late messages",
             clock_count, verdicts_reject - verdicts_reject_start, rejected,
             verdicts_reject - verdicts_reject_start - rejected);
    close_phase();
  endtask

  // Final tally over the whole run
  task automatic phase_totals();
    longint value;
    start_phase("totals");
    settle();
    check_answers();
    check_exchange_stream();
    read_counter(COUNT_VERDICT_MISMATCH, value);
    checks++;
    if (value != 0) mismatch($sformatf("VERDICT_MISMATCH reads %0d", value));

    // Check that order entry rejected nothing itself, held and dropped rejects included, since
    // every request it meets is one the engine and the gate already judged. IN_FLIGHT is the
    // exception: the interface specification lets a CANCEL after a rejected CANCEL of its side,
    // or a request while eight removals are outstanding, find the side in flight. Such a request
    // was itself rejected by the gate, so its held reject is dropped, and none may reach the
    // engine.
    for (int reason = 0; reason < 6; reason++) begin
      read_counter(COUNT_REJECTS + reason, value);
      checks++;
      if (reason == 1 && value != 0) begin
        $display("[%0d] chain: %0d IN_FLIGHT rejects held and dropped by reject verdicts",
                 clock_count, value);
      end else if (value != 0) begin
        mismatch($sformatf("order entry rejected %0d requests with reason %0d", value,
                           33 + reason));
      end
    end
    checks++;
    if (entry_acks_by_status[2] + entry_acks_by_status[3] != 0) begin
      mismatch($sformatf("%0d rejects of order entry reached the engine",
                         entry_acks_by_status[2] + entry_acks_by_status[3]));
    end

    // Show the engine's counters and check that it found no ack out of place
    begin
      logic [31:0] counters[tmq_pkg::COUNTERS];
      string       text;
      u_engine_axi.read_counters(counters);
      text = "";
      for (int c = 0; c < int'(tmq_pkg::COUNTERS) && c < $size(COUNTER_NAMES); c++) begin
        text = {text, $sformatf(" %s %0d", COUNTER_NAMES[c], counters[c])};
      end
      $display("[%0d] chain: engine counters:%s", clock_count, text);
      checks++;
      if (counters[CNT_BAD_ACK] != 0) begin
        mismatch($sformatf("the engine counted %0d acks out of place", counters[CNT_BAD_ACK]));
      end
    end
    checks++;
    if (second_requests != 0) begin
      mismatch($sformatf("%0d second requests in flight at the engine", second_requests));
    end
    checks++;
    if (exchange.errors != 0) mismatch($sformatf("%0d exchange model errors", exchange.errors));
    $display(
        "[%0d] chain: %0d requests, %0d forwarded, %0d gate rejects, %0d pass and %0d reject verdicts, %0d acks (%0d accepted, %0d unknown, %0d rejected) and %0d fills from order entry, ack queue peak %0d",
        clock_count, engine_requests, gate_forwarded, gate_rejects, verdicts_pass,
        verdicts_reject, entry_acks, entry_acks_by_status[0], entry_acks_by_status[1],
        entry_acks_by_status[2] + entry_acks_by_status[3], entry_fills, ack_queue_peak);
    for (int s = 0; s < int'(SESSIONS); s++) begin
      $display("[%0d] chain: session %0d: %0d frames, %0d aborted, %0d retransmissions at the exchange, %0d bytes resent",
               clock_count, s, exchange.tx_frames[s], exchange.aborted_frames[s],
               exchange.retransmissions[s], exchange.tx_resent_bytes[s]);
    end
    close_phase();
  endtask

  initial begin
    int unsigned seed;
    bit          faults;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    faults = $test$plusargs("faults");
    if (!$value$plusargs("reject_hold=%d", reject_hold)) reject_hold = 0;
    void'($urandom(seed));
    u_book.seed_value = seed * 8 + 5;
    $display("[%0d] chain: seed %0d, network faults %s", clock_count, seed, faults ? "on" : "off");

    // Exchange: plain answers with a few executions, faults only when asked
    exchange = new(SESSIONS);
    for (int s = 0; s < int'(SESSIONS); s++) begin
      exchange.set_session(s, BLOCK_MAC, BLOCK_IP, 16'(LOCAL_PORT_BASE + s), EXCHANGE_MAC,
                           EXCHANGE_IP, 16'(EXCHANGE_PORT_BASE + s),
                           EXCHANGE_ISS_BASE + 32'(s) * 32'h1000, 1460, 4096);
      exchange.client_mss[s] = 1460;
    end
    exchange.set_faults(0, 0, 0, 0, 0);
    exchange.reject_percent = 0;
    exchange.unknown_percent = 0;
    exchange.execute_percent = 5;
    exchange.partial_percent = 50;
    exchange.own_cancel_percent = 0;
    exchange.answer_delay = 0;
    exchange.heartbeat_interval = 0;

    reset_all();
    configure_engine();
    configure_gate();
    configure_entry();
    if (faults) begin
      exchange.set_faults(2, 1, 2, 1, 1);
      exchange.set_delay(2, 20);
    end
    $display("[%0d] chain: three blocks configured for %0d instruments on %0d sessions",
             clock_count, INSTRUMENTS, SESSIONS);

    phase_quoting();
    phase_long_limit();
    phase_rate_limit();
    phase_totals();

    checks = u_engine_axi.errors + u_gate_axi.errors + u_entry_axi.errors;
    if (checks != 0) begin
      $display("chain: %0d errors in the bus-functional models", checks);
      failed++;
    end
    finished = 1'b1;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("chain test failed");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
