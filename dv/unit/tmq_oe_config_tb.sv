// Order-entry configuration unit testbench

module tmq_oe_config_tb;
  import tmq_oe_pkg::*;

  localparam int unsigned PERIOD = 10;
  localparam int unsigned TIMEOUT = 200;
  localparam int unsigned SESSIONS = 3;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Three sessions, so that the fourth session block is out of range
  localparam cfg_t CFG = '{
      instruments: 1024,
      sessions: SESSIONS,
      tx_ring_bytes: 4096,
      rx_ring_bytes: 4096,
      queue_depth: 32,
      report_depth: 32,
      verdict_depth: 32,
      software_depth: 64
  };

  logic clk;
  // verilator lint_off SYNCASYNCNET
  logic rst_n;
  // verilator lint_on SYNCASYNCNET

  logic awvalid;
  logic awready;
  logic [ADDR_W-1:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [ADDR_W-1:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;

  logic irq;
  global_cfg_t global_cfg;
  session_cfg_t [MAX_SESSIONS-1:0] session_cfg;
  logic init_done;
  logic verdict_wait;
  logic command_valid;
  logic [SESSION_W-1:0] command_session;
  command_e command;
  session_status_t [MAX_SESSIONS-1:0] session_status;
  logic instrument_valid;
  logic instrument_ready;
  instrument_write_t instrument;
  logic instrument_done;
  logic instrument_refused;
  unmatched_t unmatched;
  logic sw_send_valid;
  logic sw_send_ready;
  logic [SESSION_W-1:0] sw_send_session;
  logic [MSG_LEN_W-1:0] sw_send_length;
  logic [MSG_MAX_WORDS-1:0][WORD_W-1:0] sw_message;
  logic sw_send_done;
  logic sw_rx_valid;
  logic [SESSION_W-1:0] sw_rx_session;
  logic [MSG_LEN_W-1:0] sw_rx_length;
  logic [31:0] sw_rx_data;
  logic sw_rx_pop;
  logic [COUNTERS-1:0][COUNT_STEP_W-1:0] count_step;

  // Bench state
  int passed;
  int failed;
  int commands_seen;
  logic [SESSION_W-1:0] last_command_session;
  command_e last_command;
  int instruments_taken;
  instrument_write_t last_instrument;
  bit refuse_next;
  int sends_taken;
  int pops;
  logic [31:0] rx_words[$];

  tmq_oe_config #(
      .CFG(CFG)
  ) dut (
      .clk                 (clk),
      .rst_ni              (rst_n),
      .s_axi_awvalid       (awvalid),
      .s_axi_awready       (awready),
      .s_axi_awaddr        (awaddr),
      .s_axi_awprot        (3'b000),
      .s_axi_wvalid        (wvalid),
      .s_axi_wready        (wready),
      .s_axi_wdata         (wdata),
      .s_axi_wstrb         (4'hF),
      .s_axi_bvalid        (bvalid),
      .s_axi_bready        (bready),
      .s_axi_bresp         (bresp),
      .s_axi_arvalid       (arvalid),
      .s_axi_arready       (arready),
      .s_axi_araddr        (araddr),
      .s_axi_arprot        (3'b000),
      .s_axi_rvalid        (rvalid),
      .s_axi_rready        (rready),
      .s_axi_rdata         (rdata),
      .s_axi_rresp         (rresp),
      .irq_o               (irq),
      .global_cfg_o        (global_cfg),
      .session_cfg_o       (session_cfg),
      .init_done_i         (init_done),
      .verdict_wait_i      (verdict_wait),
      .command_valid_o     (command_valid),
      .command_session_o   (command_session),
      .command_o           (command),
      .session_status_i    (session_status),
      .instrument_valid_o  (instrument_valid),
      .instrument_ready_i  (instrument_ready),
      .instrument_o        (instrument),
      .instrument_done_i   (instrument_done),
      .instrument_refused_i(instrument_refused),
      .unmatched_i         (unmatched),
      .sw_send_valid_o     (sw_send_valid),
      .sw_send_ready_i     (sw_send_ready),
      .sw_send_session_o   (sw_send_session),
      .sw_send_length_o    (sw_send_length),
      .sw_message_o        (sw_message),
      .sw_send_done_i      (sw_send_done),
      .sw_rx_valid_i       (sw_rx_valid),
      .sw_rx_session_i     (sw_rx_session),
      .sw_rx_length_i      (sw_rx_length),
      .sw_rx_data_i        (sw_rx_data),
      .sw_rx_pop_o         (sw_rx_pop),
      .count_step_i        (count_step)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = !clk;
  end

  // Record the session commands
  always @(posedge clk) begin
    if (rst_n && command_valid) begin
      commands_seen++;
      last_command_session = command_session;
      last_command = command;
    end
  end

  // Answer instrument writes three cycles after they are taken
  initial begin
    instrument_ready = 1'b0;
    instrument_done = 1'b0;
    instrument_refused = 1'b0;
    forever begin
      @(negedge clk);
      if (instrument_valid) begin
        instrument_ready = 1'b1;
        @(posedge clk);
        last_instrument = instrument;
        instruments_taken++;
        @(negedge clk);
        instrument_ready = 1'b0;
        repeat (2) @(negedge clk);
        instrument_done = 1'b1;
        instrument_refused = refuse_next;
        @(negedge clk);
        instrument_done = 1'b0;
        instrument_refused = 1'b0;
      end
    end
  end

  // Take software sends at once, and the pops of the receive FIFO
  always @(posedge clk) begin
    if (rst_n && sw_send_valid && sw_send_ready) begin
      sends_taken++;
    end
    if (rst_n && sw_rx_pop) begin
      pops++;
      void'(rx_words.pop_front());
    end
  end

  always_comb begin
    sw_rx_valid = rx_words.size() != 0;
    sw_rx_data  = rx_words.size() != 0 ? rx_words[0] : '0;
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  task automatic axi_write(input logic [ADDR_W-1:0] address, input logic [31:0] data,
                           output logic [1:0] response);
    int unsigned waited;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = address;
    wvalid  = 1'b1;
    wdata   = data;
    waited  = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(awready && wready) && waited < TIMEOUT);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    while (!bvalid && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    response = waited < TIMEOUT ? bresp : 2'b11;
    @(negedge clk);
  endtask

  task automatic axi_read(input logic [ADDR_W-1:0] address, output logic [31:0] data,
                          output logic [1:0] response);
    int unsigned waited;
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = address;
    waited  = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!arready && waited < TIMEOUT);
    @(negedge clk);
    arvalid = 1'b0;
    while (!rvalid && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    data = rdata;
    response = waited < TIMEOUT ? rresp : 2'b11;
    @(negedge clk);
  endtask

  task automatic expect_write(input logic [ADDR_W-1:0] address, input logic [31:0] data,
                              input logic [1:0] expected, input string what);
    logic [1:0] response;
    axi_write(address, data, response);
    check(response == expected, $sformatf(
          "%s: write response %0d, expected %0d", what, response, expected));
  endtask

  task automatic expect_read(input logic [ADDR_W-1:0] address, input logic [31:0] expected,
                             input logic [1:0] expected_response, input string what);
    logic [31:0] data;
    logic [ 1:0] response;
    axi_read(address, data, response);
    check(data == expected && response == expected_response, $sformatf(
          "%s: read %h resp %0d, expected %h resp %0d",
          what,
          data,
          response,
          expected,
          expected_response
          ));
  endtask

  function automatic logic [ADDR_W-1:0] session_address(input int session,
                                                        input logic [6:0] offset);
    return ADDR_SESSIONS + ADDR_W'(session * SESSION_STRIDE) + ADDR_W'(offset);
  endfunction

  // Run every command in one state and compare with the table
  task automatic check_commands(input tcp_state_e state, input bit sweep, input bit [5:1] allowed);
    int count_before;
    session_status[1].state = state;
    session_status[1].sweep_running = sweep;
    for (int code = 0; code < 8; code++) begin
      bit ok;
      ok = code >= 1 && code <= 5 && allowed[code];
      count_before = commands_seen;
      expect_write(session_address(1, SESSION_COMMAND), 32'(code), ok ? OKAY : SLVERR, $sformatf(
                   "command %0d in state %0d sweep %0d", code, state, sweep));
      check(
          commands_seen == count_before + (ok ? 1 : 0) &&
            (!ok || (last_command == command_e'(code) && last_command_session == 1)),
          $sformatf("command %0d in state %0d issued as expected", code, state));
    end
    session_status[1].state = TCP_CLOSED;
    session_status[1].sweep_running = 1'b0;
  endtask

  initial begin
    passed = 0;
    failed = 0;
    commands_seen = 0;
    instruments_taken = 0;
    sends_taken = 0;
    pops = 0;
    refuse_next = 1'b0;
    awvalid = 1'b0;
    awaddr = '0;
    wvalid = 1'b0;
    wdata = '0;
    bready = 1'b1;
    arvalid = 1'b0;
    araddr = '0;
    rready = 1'b1;
    init_done = 1'b0;
    verdict_wait = 1'b0;
    session_status = '0;
    unmatched = '0;
    sw_send_ready = 1'b1;
    sw_send_done = 1'b0;
    sw_rx_session = 2'd2;
    sw_rx_length = 7'd16;
    count_step = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Check the reset values
    $display("test: reset values");
    expect_read(ADDR_CONTROL, 32'h0, OKAY, "CONTROL after reset");
    expect_read(ADDR_STATUS, 32'h0, OKAY, "STATUS during the sweep");
    expect_read(ADDR_TICK_DIVIDER, 32'h0, OKAY, "TICK_DIVIDER after reset");
    expect_read(ADDR_SIZE, 32'h0003_0400, OKAY, "SIZE");
    expect_read(12'h0FC, 32'h0, OKAY, "undefined address");
    check(global_cfg == '0 && session_cfg == '0 && !irq, "outputs zero after reset");

    // Refuse instrument writes and commands during the reset sweep
    $display("test: reset sweep");
    expect_write(ADDR_INSTR_WRITE, 32'h0, SLVERR, "instrument write during the sweep");
    expect_write(session_address(0, SESSION_COMMAND), 32'(COMMAND_CONNECT), SLVERR,
                 "CONNECT during the sweep");
    check(instruments_taken == 0 && commands_seen == 0, "nothing issued during the sweep");
    init_done = 1'b1;
    expect_read(ADDR_STATUS, 32'h1, OKAY, "STATUS after the sweep");

    // Write and read the global settings
    $display("test: global settings");
    expect_write(ADDR_MAC_LO, 32'h4433_2211, OKAY, "MAC_LO");
    expect_write(ADDR_MAC_HI, 32'hFFFF_6655, OKAY, "MAC_HI");
    expect_write(ADDR_IP, 32'h0A00_0001, OKAY, "IP");
    expect_write(ADDR_TTL, 32'h140, OKAY, "TTL");
    expect_write(ADDR_TICK_DIVIDER, 32'd575, OKAY, "TICK_DIVIDER");
    expect_write(ADDR_RTO_INITIAL, 32'd200, OKAY, "RTO_INITIAL");
    expect_write(ADDR_TIME_WAIT, 32'd1000, OKAY, "TIME_WAIT");
    expect_read(ADDR_MAC_HI, 32'h6655, OKAY, "MAC_HI read");
    expect_read(ADDR_TTL, 32'h40, OKAY, "TTL read");
    check(
        global_cfg.mac == 48'h6655_4433_2211 && global_cfg.ip == 32'h0A00_0001 &&
          global_cfg.ttl == 8'h40 && global_cfg.tick_divider == 16'd575 &&
          global_cfg.rto_initial == 16'd200 && global_cfg.time_wait == 16'd1000,
        "global settings at the output");

    // Refuse an address change while a session is open
    session_status[2].state = TCP_SYN_SENT;
    expect_write(ADDR_IP, 32'h0A00_0002, SLVERR, "IP with a session open");
    session_status[2].state = TCP_CLOSED;
    check(global_cfg.ip == 32'h0A00_0001, "IP kept after the refusal");

    // Accept an address change whatever the status beyond the session count reads
    session_status[3].state = TCP_ESTABLISHED;
    expect_write(ADDR_IP, 32'h0A00_0001, OKAY, "IP with a status beyond the count");
    session_status[3].state = TCP_CLOSED;

    // Refuse a verdict enable change while a request waits
    $display("test: verdict port enable");
    verdict_wait = 1'b1;
    expect_write(ADDR_CONTROL, 32'h3, SLVERR, "verdict enable change while waiting");
    check(!global_cfg.verdict_enable && !global_cfg.speculation_enable, "CONTROL kept");
    expect_write(ADDR_CONTROL, 32'h2, OKAY, "speculation change while waiting");
    verdict_wait = 1'b0;
    expect_write(ADDR_CONTROL, 32'h3, OKAY, "verdict enable change with none waiting");
    expect_read(ADDR_CONTROL, 32'h3, OKAY, "CONTROL read");
    verdict_wait = 1'b1;
    expect_read(ADDR_STATUS, 32'h9, OKAY, "STATUS with a request waiting");
    expect_write(ADDR_CONTROL, 32'h0, SLVERR, "verdict disable while waiting");
    check(global_cfg.verdict_enable, "verdict port kept enabled");
    verdict_wait = 1'b0;

    // Write the session settings and refuse the block beyond the sessions
    $display("test: session settings");
    expect_write(session_address(1, SESSION_PEER_MAC_LO), 32'hDDCC_BBAA, OKAY, "peer MAC");
    expect_write(session_address(1, SESSION_PORTS), 32'h3039_C000, OKAY, "ports");
    expect_write(session_address(1, SESSION_ISS), 32'h1234_5678, OKAY, "ISS");
    expect_write(session_address(1, SESSION_MSS), 32'd1460, OKAY, "MSS");
    check(
        session_cfg[1].peer_mac[31:0] == 32'hDDCC_BBAA && session_cfg[1].local_port == 16'hC000 &&
          session_cfg[1].peer_port == 16'h3039 && session_cfg[1].iss == 32'h1234_5678 &&
          session_cfg[1].mss == 16'd1460 && session_cfg[0] == '0,
        "session settings at the output");
    expect_read(session_address(1, SESSION_PORTS), 32'h3039_C000, OKAY, "ports read");
    expect_write(session_address(3, SESSION_ISS), 32'h1, SLVERR, "session beyond the count");
    session_status[3].snd_una = 32'h55;
    expect_read(session_address(3, SESSION_SND_UNA), 32'h0, OKAY, "status beyond the count");
    session_status[1].state = TCP_ESTABLISHED;
    expect_write(session_address(1, SESSION_ISS), 32'h9, SLVERR, "ISS while established");
    check(session_cfg[1].iss == 32'h1234_5678, "ISS kept after the refusal");
    session_status[1].snd_nxt = 32'hCAFE_0001;
    session_status[1].orders_on = 1'b1;
    session_status[1].last_error = ERROR_RETRIES;
    expect_read(session_address(1, SESSION_SND_NXT), 32'hCAFE_0001, OKAY, "SND_NXT read");
    expect_read(session_address(1, SESSION_STATE), 32'h0212, OKAY, "STATE read");
    session_status[1] = '0;

    // Run the command table
    $display("test: command table");
    check_commands(TCP_CLOSED, 1'b0, 5'b00001);
    check_commands(TCP_CLOSED, 1'b1, 5'b00000);
    check_commands(TCP_SYN_SENT, 1'b0, 5'b00100);
    check_commands(TCP_ESTABLISHED, 1'b0, 5'b11110);
    check_commands(TCP_CLOSE_WAIT, 1'b0, 5'b00110);
    check_commands(TCP_FIN_WAIT_1, 1'b0, 5'b00100);
    check_commands(TCP_TIME_WAIT, 1'b0, 5'b00100);
    expect_write(session_address(1, SESSION_COMMAND), 32'h101, SLVERR, "command with high bits");

    // Write instruments
    $display("test: instrument writes");
    expect_write(ADDR_INSTR_INDEX, 32'd1023, OKAY, "INSTR_INDEX");
    expect_write(ADDR_INSTR_FLAGS, 32'h21, OKAY, "INSTR_FLAGS");
    expect_write(ADDR_INSTR_SECURITY, 32'hABCD_0123, OKAY, "INSTR_SECURITY");
    expect_write(ADDR_INSTR_WRITE, 32'h0, OKAY, "instrument write done");
    check(
        instruments_taken == 1 && last_instrument.instrument == 10'd1023 &&
          last_instrument.record.enabled && last_instrument.record.session == 2'd2 &&
          last_instrument.record.security == 32'hABCD_0123,
        "instrument record offered");
    refuse_next = 1'b1;
    expect_write(ADDR_INSTR_WRITE, 32'h0, SLVERR, "instrument write refused by orders");
    refuse_next = 1'b0;
    expect_write(ADDR_INSTR_FLAGS, 32'h31, OKAY, "INSTR_FLAGS session 3");
    expect_write(ADDR_INSTR_WRITE, 32'h0, SLVERR, "instrument on a session beyond the count");
    check(instruments_taken == 2, "refused instrument writes not offered");

    // Send a software message
    $display("test: software send");
    expect_write(ADDR_SW_TX_BUFFER, 32'h0001_0010, OKAY, "buffer word 0");
    expect_write(ADDR_SW_TX_BUFFER + 12'h4, 32'h1111_2222, OKAY, "buffer word 1");
    expect_write(ADDR_SW_SEND, 32'h1000, SLVERR, "send on a closed session");
    session_status[0].state = TCP_ESTABLISHED;
    expect_write(ADDR_SW_SEND, 32'h0C00, SLVERR, "send of 12 bytes");
    expect_write(ADDR_SW_SEND, 32'h4800, SLVERR, "send of 72 bytes");
    expect_write(ADDR_SW_SEND, 32'h0000, SLVERR, "send of 0 bytes");
    expect_write(ADDR_SW_SEND, 32'h1003, SLVERR, "send on a session beyond the count");
    expect_write(ADDR_SW_SEND, 32'h1000, OKAY, "send of 16 bytes");
    check(
        sends_taken == 1 && sw_send_session == 2'd0 && sw_send_length == 7'd16 &&
          sw_message[0] == 64'h1111_2222_0001_0010 &&
          sw_message[MSG_MAX_WORDS-1:1] == '0,
        "send offered with its message");
    expect_read(ADDR_STATUS, 32'h5, OKAY, "STATUS with a send busy");
    expect_write(ADDR_SW_SEND, 32'h0800, SLVERR, "send while busy");
    expect_write(ADDR_SW_TX_BUFFER, 32'h0, SLVERR, "buffer write while busy");
    @(negedge clk);
    sw_send_done = 1'b1;
    @(negedge clk);
    sw_send_done = 1'b0;
    expect_write(ADDR_SW_SEND, 32'h4000, OKAY, "send of 64 bytes after done");
    check(sends_taken == 2, "second send offered");
    @(negedge clk);
    sw_send_done = 1'b1;
    @(negedge clk);
    sw_send_done = 1'b0;
    session_status[0].state = TCP_CLOSED;

    // Read a received message
    $display("test: software receive");
    expect_read(ADDR_SW_RX_DATA, 32'h0, SLVERR, "receive data when empty");
    rx_words.push_back(32'h0009_0010);
    rx_words.push_back(32'h1);
    rx_words.push_back(32'h2);
    rx_words.push_back(32'h3);
    expect_read(ADDR_SW_RX_STATUS, 32'h0010_0201, OKAY, "SW_RX_STATUS");
    expect_read(ADDR_IRQ_STATUS, 32'h10, OKAY, "receive level in IRQ_STATUS");
    expect_read(ADDR_SW_RX_DATA, 32'h0009_0010, OKAY, "receive word 0");
    expect_read(ADDR_SW_RX_DATA, 32'h1, OKAY, "receive word 1");
    expect_read(ADDR_SW_RX_DATA, 32'h2, OKAY, "receive word 2");
    expect_read(ADDR_SW_RX_DATA, 32'h3, OKAY, "receive word 3");
    check(pops == 4, "one pop per word");
    expect_read(ADDR_SW_RX_STATUS, 32'h0, OKAY, "SW_RX_STATUS when empty");

    // Raise, mask and clear the interrupt causes
    $display("test: interrupts");
    expect_write(ADDR_IRQ_ENABLE, 32'hFF, OKAY, "IRQ_ENABLE");
    check(!irq, "no interrupt with no cause");
    @(negedge clk);
    session_status[2].alert = 1'b1;
    unmatched = '{valid: 1'b1, session: 2'd1, msg_type: MSG_CANCELED, token: 32'h0040_0007};
    count_step[COUNT_PROTOCOL_ERRORS] = 16'd1;
    @(negedge clk);
    session_status[2].alert = 1'b0;
    unmatched = '0;
    count_step = '0;
    @(negedge clk);
    check(irq, "interrupt raised");
    expect_read(ADDR_IRQ_STATUS, 32'hA4, OKAY, "IRQ_STATUS causes");
    expect_read(ADDR_UNMATCHED_INFO, 32'h0113, OKAY, "UNMATCHED_INFO");
    expect_read(ADDR_UNMATCHED_TOKEN, 32'h0040_0007, OKAY, "UNMATCHED_TOKEN");
    expect_write(ADDR_IRQ_STATUS, 32'h24, OKAY, "clear two causes");
    expect_read(ADDR_IRQ_STATUS, 32'h80, OKAY, "IRQ_STATUS after the clear");
    expect_write(ADDR_IRQ_ENABLE, 32'h7F, OKAY, "mask the protocol error");
    repeat (2) @(negedge clk);
    check(!irq, "masked cause raises no interrupt");
    expect_write(ADDR_IRQ_STATUS, 32'hFF, OKAY, "clear every cause");
    expect_read(ADDR_IRQ_STATUS, 32'h0, OKAY, "IRQ_STATUS empty");

    // Count and clear
    $display("test: counters");
    @(negedge clk);
    count_step[COUNT_TX_BYTES] = 16'd1514;
    count_step[COUNT_DROPS+1]  = 16'd1;
    repeat (3) @(negedge clk);
    count_step = '0;
    repeat (2) @(negedge clk);
    expect_read(ADDR_COUNTERS + 12'(4 * COUNT_TX_BYTES), 32'd4542, OKAY, "byte counter");
    expect_read(ADDR_COUNTERS + 12'(4 * (COUNT_DROPS + 1)), 32'd3, OKAY, "drop counter");
    expect_write(ADDR_CONTROL, 32'h7, OKAY, "clear the counters");
    expect_read(ADDR_COUNTERS + 12'(4 * COUNT_TX_BYTES), 32'd0, OKAY, "byte counter cleared");
    expect_read(ADDR_CONTROL, 32'h3, OKAY, "CONTROL keeps its enables");
    expect_read(ADDR_COUNTERS + 12'(4 * COUNTERS), 32'd0, OKAY, "past the last counter");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("configuration unit test failed");
    end
    $finish;
  end

endmodule
