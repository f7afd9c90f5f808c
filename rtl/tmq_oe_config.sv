// Order-entry configuration port

module tmq_oe_config
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Protection, strobes and the byte offset are ignored, since every access is a whole word
    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ADDR_W-1:0] s_axi_awaddr,
    input  logic [       2:0] s_axi_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    input  logic [      31:0] s_axi_wdata,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [       3:0] s_axi_wstrb,
    // verilator lint_on UNUSEDSIGNAL
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    output logic [       1:0] s_axi_bresp,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ADDR_W-1:0] s_axi_araddr,
    input  logic [       2:0] s_axi_arprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready,
    output logic [      31:0] s_axi_rdata,
    output logic [       1:0] s_axi_rresp,

    output logic irq_o,

    output global_cfg_t                     global_cfg_o,
    output session_cfg_t [MAX_SESSIONS-1:0] session_cfg_o,

    input logic init_done_i,
    input logic verdict_wait_i,

    output logic                     command_valid_o,
    output logic     [SESSION_W-1:0] command_session_o,
    output command_e                 command_o,

    input session_status_t [MAX_SESSIONS-1:0] session_status_i,

    output logic              instrument_valid_o,
    input  logic              instrument_ready_i,
    output instrument_write_t instrument_o,
    input  logic              instrument_done_i,
    input  logic              instrument_refused_i,

    input unmatched_t unmatched_i,

    output logic                                 sw_send_valid_o,
    input  logic                                 sw_send_ready_i,
    output logic [    SESSION_W-1:0]             sw_send_session_o,
    output logic [    MSG_LEN_W-1:0]             sw_send_length_o,
    output logic [MSG_MAX_WORDS-1:0][WORD_W-1:0] sw_message_o,
    input  logic                                 sw_send_done_i,

    input  logic                 sw_rx_valid_i,
    input  logic [SESSION_W-1:0] sw_rx_session_i,
    input  logic [MSG_LEN_W-1:0] sw_rx_length_i,
    input  logic [         31:0] sw_rx_data_i,
    output logic                 sw_rx_pop_o,

    input logic [COUNTERS-1:0][COUNT_STEP_W-1:0] count_step_i
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned INDEX_W = ADDR_W - 2;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned BUFFER_INDEX_W = $clog2(SW_BUFFER_WORDS);
  localparam int unsigned STRIDE_WORDS = SESSION_STRIDE / 4;
  localparam int unsigned OFFSET_W = $clog2(STRIDE_WORDS);
  localparam int unsigned SIZE_W = 16;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Causes that stay set until software writes 1, every cause but the receive level
  localparam logic [IRQ_CAUSES-1:0] IRQ_STICKY = ~(IRQ_CAUSES'(1) << IRQ_SW_RX);

  // Word addresses
  localparam logic [INDEX_W-1:0] WORD_CONTROL = ADDR_CONTROL[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_STATUS = ADDR_STATUS[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_IRQ_STATUS = ADDR_IRQ_STATUS[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_IRQ_ENABLE = ADDR_IRQ_ENABLE[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_MAC_LO = ADDR_MAC_LO[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_MAC_HI = ADDR_MAC_HI[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_IP = ADDR_IP[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_TTL = ADDR_TTL[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_TICK_DIVIDER = ADDR_TICK_DIVIDER[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_RTO_INITIAL = ADDR_RTO_INITIAL[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_RTO_MAX = ADDR_RTO_MAX[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_RETRY_LIMIT = ADDR_RETRY_LIMIT[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_DELAYED_ACK = ADDR_DELAYED_ACK[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_PERSIST = ADDR_PERSIST[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_HEARTBEAT_IDLE = ADDR_HEARTBEAT_IDLE[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_TIME_WAIT = ADDR_TIME_WAIT[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_INSTR_INDEX = ADDR_INSTR_INDEX[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_INSTR_FLAGS = ADDR_INSTR_FLAGS[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_INSTR_SECURITY = ADDR_INSTR_SECURITY[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_INSTR_WRITE = ADDR_INSTR_WRITE[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_SIZE = ADDR_SIZE[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_UNMATCHED_INFO = ADDR_UNMATCHED_INFO[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_UNMATCHED_TOKEN = ADDR_UNMATCHED_TOKEN[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_SW_TX_BUFFER = ADDR_SW_TX_BUFFER[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_SW_SEND = ADDR_SW_SEND[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_SW_RX_STATUS = ADDR_SW_RX_STATUS[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_SW_RX_DATA = ADDR_SW_RX_DATA[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_COUNTERS = ADDR_COUNTERS[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_SESSIONS = ADDR_SESSIONS[ADDR_W-1:2];
  localparam logic [INDEX_W-1:0] WORD_SESSIONS_END =
      WORD_SESSIONS + INDEX_W'(MAX_SESSIONS * STRIDE_WORDS);

  // Session register words
  localparam logic [OFFSET_W-1:0] OFFSET_PEER_MAC_LO = SESSION_PEER_MAC_LO[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_PEER_MAC_HI = SESSION_PEER_MAC_HI[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_PEER_IP = SESSION_PEER_IP[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_PORTS = SESSION_PORTS[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_ISS = SESSION_ISS[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_MSS = SESSION_MSS[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_COMMAND = SESSION_COMMAND[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_STATE = SESSION_STATE[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_SND_UNA = SESSION_SND_UNA[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_SND_NXT = SESSION_SND_NXT[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_SND_MAX = SESSION_SND_MAX[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_RCV_NXT = SESSION_RCV_NXT[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_PEER_WINDOW = SESSION_PEER_WINDOW[OFFSET_W+1:2];
  localparam logic [OFFSET_W-1:0] OFFSET_RETRANSMISSIONS = SESSION_RETRANSMISSIONS[OFFSET_W+1:2];

  // Port enable
  logic                                           enable_q;

  // Write channel
  logic                                           write_ready_q;
  logic         [        INDEX_W-1:0]             write_word_q;
  logic         [         DATA_W-1:0]             write_data_q;
  logic                                           write;
  logic                                           write_pending;
  logic                                           bvalid_q;
  logic         [                1:0]             bresp_q;

  // Write decode
  logic                                           write_in_sessions;
  logic         [      SESSION_W-1:0]             write_session;
  logic         [       OFFSET_W-1:0]             write_offset;
  tcp_state_e                                     write_state;
  logic                                           write_sweep;
  logic                                           write_session_known;
  logic                                           write_session_setting;
  logic                                           write_in_buffer;
  logic                                           hit_control;
  logic                                           hit_address;
  logic                                           hit_instrument_write;
  logic                                           hit_sw_send;
  logic                                           hit_command;
  logic         [   MAX_SESSIONS-1:0]             session_closed;
  logic                                           verdict_change;
  logic                                           instrument_ok;
  command_e                                       command_code;
  logic                                           command_allowed;
  logic         [      SESSION_W-1:0]             send_session;
  logic         [      MSG_LEN_W-1:0]             send_length;
  logic                                           send_length_ok;
  logic                                           send_ok;
  logic                                           refuse;
  logic                                           accept;
  logic                                           instrument_start;
  logic                                           send_start;
  logic                                           counters_clear;

  // Registers
  global_cfg_t                                    global_q;
  session_cfg_t [   MAX_SESSIONS-1:0]             session_q;
  logic         [        INSTR_W-1:0]             instrument_index_q;
  instrument_t                                    staged_q;
  logic         [SW_BUFFER_WORDS-1:0][DATA_W-1:0] buffer_q;
  logic         [     IRQ_CAUSES-1:0]             irq_enable_q;

  // Requests to other units
  logic                                           instrument_valid_q;
  logic                                           instrument_wait_q;
  logic                                           send_valid_q;
  logic                                           send_busy_q;
  logic         [      SESSION_W-1:0]             send_session_q;
  logic         [      MSG_LEN_W-1:0]             send_length_q;

  // Interrupt and unmatched answer
  logic         [     IRQ_CAUSES-1:0]             irq_set;
  logic         [     IRQ_CAUSES-1:0]             irq_clear;
  logic         [     IRQ_CAUSES-1:0]             irq_sticky_q;
  logic         [     IRQ_CAUSES-1:0]             irq_status;
  logic                                           irq_q;
  logic         [      SESSION_W-1:0]             unmatched_session_q;
  logic         [                7:0]             unmatched_type_q;
  token_t                                         unmatched_token_q;

  // Read channel
  logic                                           read;
  logic         [        INDEX_W-1:0]             read_address;
  logic         [      SESSION_W-1:0]             read_address_session;
  logic         [       OFFSET_W-1:0]             read_address_offset;
  logic                                           read_pending_q;
  logic         [        INDEX_W-1:0]             read_word_q;
  logic         [         DATA_W-1:0]             live_word;
  logic         [         DATA_W-1:0]             live_word_q;
  logic                                           read_error_q;
  logic                                           pop_q;
  logic                                           rvalid_q;
  logic         [         DATA_W-1:0]             rdata_q;
  logic         [                1:0]             rresp_q;
  logic         [         DATA_W-1:0]             read_data;
  logic                                           read_in_sessions;
  logic         [      SESSION_W-1:0]             read_session;
  logic         [       OFFSET_W-1:0]             read_offset;
  session_cfg_t                                   read_settings;
  logic         [         DATA_W-1:0]             session_data;
  logic         [COUNTER_INDEX_W-1:0]             counter_index;
  logic         [      COUNTER_W-1:0]             counter_value;

  // Open the port one cycle after reset
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Take address and data together, one cycle after both are valid
  // The master holds both until ready, so ready alone marks the write and they are registered
  // in the cycles before it.
  assign write_pending = instrument_wait_q || bvalid_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ready_q <= 1'b0;
    end else begin
      write_ready_q <= enable_q && !write_pending && !write_ready_q && s_axi_awvalid &&
          s_axi_wvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (!write_ready_q) begin
      write_word_q <= s_axi_awaddr[ADDR_W-1:2];
      write_data_q <= s_axi_wdata;
    end
  end

  assign s_axi_awready = write_ready_q;
  assign s_axi_wready = write_ready_q;
  assign write = write_ready_q;

  // Find the session of a session register
  assign write_in_sessions = write_word_q >= WORD_SESSIONS && write_word_q < WORD_SESSIONS_END;
  assign write_session = SESSION_W'((write_word_q - WORD_SESSIONS) >> OFFSET_W);
  assign write_offset = write_word_q[OFFSET_W-1:0];
  assign write_state = session_status_i[write_session].state;
  assign write_sweep = session_status_i[write_session].sweep_running;
  assign write_session_known = 32'(write_session) < CFG.sessions;
  assign write_session_setting = write_offset <= OFFSET_MSS;
  assign write_in_buffer = write_word_q >= WORD_SW_TX_BUFFER &&
      write_word_q < WORD_SW_TX_BUFFER + INDEX_W'(SW_BUFFER_WORDS);

  // Decode the writes that can be refused
  assign hit_control = write_word_q == WORD_CONTROL;
  assign hit_address = write_word_q == WORD_MAC_LO || write_word_q == WORD_MAC_HI ||
      write_word_q == WORD_IP;
  assign hit_instrument_write = write_word_q == WORD_INSTR_WRITE;
  assign hit_sw_send = write_word_q == WORD_SW_SEND;
  assign hit_command = write_in_sessions && write_offset == OFFSET_COMMAND;

  // Check the sessions that are closed
  always_comb begin
    for (int session = 0; session < MAX_SESSIONS; session++) begin
      session_closed[session] = 32'(session) >= CFG.sessions ||
          session_status_i[session].state == TCP_CLOSED;
    end
  end

  // Check a command against its session's state
  assign command_code = command_e'(write_data_q[$bits(command_e)-1:0]);

  always_comb begin
    case (command_code)
      COMMAND_CONNECT:    command_allowed = write_state == TCP_CLOSED && !write_sweep;
      COMMAND_CLOSE: begin
        command_allowed = write_state == TCP_ESTABLISHED || write_state == TCP_CLOSE_WAIT;
      end
      COMMAND_ABORT:      command_allowed = write_state != TCP_CLOSED;
      COMMAND_ORDERS_ON:  command_allowed = write_state == TCP_ESTABLISHED;
      COMMAND_ORDERS_OFF: command_allowed = write_state == TCP_ESTABLISHED;
      default:            command_allowed = 1'b0;
    endcase
    if (write_data_q[DATA_W-1:$bits(command_e)] != '0) begin
      command_allowed = 1'b0;
    end
  end

  // Check the other refusals
  assign verdict_change = write_data_q[CONTROL_VERDICT_ENABLE] != global_q.verdict_enable;
  assign instrument_ok = 32'(instrument_index_q) < CFG.instruments &&
      32'(staged_q.session) < CFG.sessions;

  assign send_session = write_data_q[SW_SEND_SESSION+:SESSION_W];
  assign send_length = write_data_q[SW_SEND_LENGTH+:MSG_LEN_W];
  assign send_length_ok = send_length[2:0] == 3'd0 && send_length != '0 &&
      32'(send_length) <= MSG_MAX_BYTES;
  assign send_ok = send_length_ok && 32'(send_session) < CFG.sessions &&
      session_status_i[send_session].state == TCP_ESTABLISHED;

  always_comb begin
    refuse = 1'b0;
    if (hit_control) begin
      refuse = verdict_change && verdict_wait_i;
    end
    if (hit_address) begin
      refuse = !(&session_closed);
    end
    if (hit_instrument_write) begin
      refuse = !init_done_i || !instrument_ok;
    end
    if (hit_sw_send) begin
      refuse = !init_done_i || send_busy_q || !send_ok;
    end
    if (write_in_buffer) begin
      refuse = send_busy_q;
    end
    if (write_in_sessions) begin
      if (!write_session_known) begin
        refuse = 1'b1;
      end else if (write_session_setting) begin
        refuse = write_state != TCP_CLOSED;
      end else if (hit_command) begin
        refuse = !init_done_i || !command_allowed;
      end
    end
  end

  assign accept = write && !refuse;
  assign instrument_start = accept && hit_instrument_write;
  assign send_start = accept && hit_sw_send;
  assign counters_clear = accept && hit_control && write_data_q[CONTROL_CLEAR_COUNTERS];

  // Write the global settings and the instrument staging registers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      global_q           <= '0;
      instrument_index_q <= '0;
      staged_q           <= '0;
      irq_enable_q       <= '0;
    end else if (accept) begin
      case (write_word_q)
        WORD_CONTROL: begin
          global_q.verdict_enable     <= write_data_q[CONTROL_VERDICT_ENABLE];
          global_q.speculation_enable <= write_data_q[CONTROL_SPECULATION_ENABLE];
        end
        WORD_IRQ_ENABLE: irq_enable_q <= write_data_q[IRQ_CAUSES-1:0];
        WORD_MAC_LO: global_q.mac[DATA_W-1:0] <= write_data_q;
        WORD_MAC_HI: global_q.mac[MAC_ADDR_W-1:DATA_W] <= write_data_q[MAC_ADDR_W-DATA_W-1:0];
        WORD_IP: global_q.ip <= write_data_q;
        WORD_TTL: global_q.ttl <= write_data_q[7:0];
        WORD_TICK_DIVIDER: global_q.tick_divider <= write_data_q[TICK_W-1:0];
        WORD_RTO_INITIAL: global_q.rto_initial <= write_data_q[TICK_W-1:0];
        WORD_RTO_MAX: global_q.rto_max <= write_data_q[TICK_W-1:0];
        WORD_RETRY_LIMIT: global_q.retry_limit <= write_data_q[7:0];
        WORD_DELAYED_ACK: global_q.delayed_ack <= write_data_q[TICK_W-1:0];
        WORD_PERSIST: global_q.persist <= write_data_q[TICK_W-1:0];
        WORD_HEARTBEAT_IDLE: global_q.heartbeat_idle <= write_data_q[TICK_W-1:0];
        WORD_TIME_WAIT: global_q.time_wait <= write_data_q[TICK_W-1:0];
        WORD_INSTR_INDEX: instrument_index_q <= write_data_q[INSTR_W-1:0];
        WORD_INSTR_FLAGS: begin
          staged_q.enabled <= write_data_q[INSTR_FLAGS_ENABLED];
          staged_q.session <= write_data_q[INSTR_FLAGS_SESSION+:SESSION_W];
        end
        WORD_INSTR_SECURITY: staged_q.security <= write_data_q;
        default: ;
      endcase
    end
  end

  assign global_cfg_o = global_q;

  // Write the session settings
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      session_q <= '0;
    end else if (accept && write_in_sessions) begin
      case (write_offset)
        OFFSET_PEER_MAC_LO: session_q[write_session].peer_mac[DATA_W-1:0] <= write_data_q;
        OFFSET_PEER_MAC_HI: begin
          session_q[write_session].peer_mac[MAC_ADDR_W-1:DATA_W] <=
              write_data_q[MAC_ADDR_W-DATA_W-1:0];
        end
        OFFSET_PEER_IP: session_q[write_session].peer_ip <= write_data_q;
        OFFSET_PORTS: begin
          session_q[write_session].local_port <= write_data_q[PORTS_LOCAL+:PORT_W];
          session_q[write_session].peer_port  <= write_data_q[PORTS_PEER+:PORT_W];
        end
        OFFSET_ISS: session_q[write_session].iss <= write_data_q;
        OFFSET_MSS: session_q[write_session].mss <= write_data_q[15:0];
        default: ;
      endcase
    end
  end

  assign session_cfg_o = session_q;

  // Write the software message buffer
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= '0;
    end else if (accept && write_in_buffer) begin
      buffer_q[write_word_q[BUFFER_INDEX_W-1:0]] <= write_data_q;
    end
  end

  // The buffer's words are the message's bytes in stream order, so the 32-bit registers are
  // exported unchanged as 64-bit words.
  assign sw_message_o = buffer_q;

  // Issue a session command in the cycle of its check
  // The command is checked against the status of this very cycle and the session unit takes it
  // at the same edge, so no segment can change the state in between.
  assign command_valid_o = accept && hit_command;
  assign command_session_o = write_session;
  assign command_o = command_valid_o ? command_code : COMMAND_NONE;

  // Offer the instrument write and wait for its outcome
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      instrument_valid_q <= 1'b0;
      instrument_wait_q  <= 1'b0;
    end else begin
      if (instrument_start) begin
        instrument_valid_q <= 1'b1;
      end else if (instrument_ready_i) begin
        instrument_valid_q <= 1'b0;
      end
      if (instrument_start) begin
        instrument_wait_q <= 1'b1;
      end else if (instrument_done_i) begin
        instrument_wait_q <= 1'b0;
      end
    end
  end

  // The staging registers hold still while the write waits, because the next AXI write is only
  // taken after its response.
  assign instrument_valid_o = instrument_valid_q;
  assign instrument_o = '{instrument: instrument_index_q, record: staged_q};

  // Offer the software message and stay busy until it is committed or dropped
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q   <= 1'b0;
      send_busy_q    <= 1'b0;
      send_session_q <= '0;
      send_length_q  <= '0;
    end else begin
      if (send_start) begin
        send_valid_q   <= 1'b1;
        send_session_q <= send_session;
        send_length_q  <= send_length;
      end else if (sw_send_ready_i) begin
        send_valid_q <= 1'b0;
      end
      if (send_start) begin
        send_busy_q <= 1'b1;
      end else if (sw_send_done_i) begin
        send_busy_q <= 1'b0;
      end
    end
  end

  assign sw_send_valid_o   = send_valid_q;
  assign sw_send_session_o = send_session_q;
  assign sw_send_length_o  = send_length_q;

  // Respond to a write at once, or to an instrument write with the orders unit's outcome
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RESP_OKAY;
    end else if (write && !instrument_start) begin
      bvalid_q <= 1'b1;
      bresp_q  <= refuse ? RESP_SLVERR : RESP_OKAY;
    end else if (instrument_wait_q && instrument_done_i) begin
      bvalid_q <= 1'b1;
      bresp_q  <= instrument_refused_i ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axi_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  assign s_axi_bvalid = bvalid_q;
  assign s_axi_bresp  = bresp_q;

  // Gather the interrupt causes
  always_comb begin
    irq_set = '0;
    for (int session = 0; session < MAX_SESSIONS; session++) begin
      if (32'(session) < CFG.sessions) begin
        irq_set[IRQ_SESSION+session] = session_status_i[session].alert;
      end
    end
    irq_set[IRQ_UNMATCHED] = unmatched_i.valid;
    irq_set[IRQ_VERDICT_MISMATCH] = count_step_i[COUNT_VERDICT_MISMATCH] != '0;
    irq_set[IRQ_PROTOCOL_ERROR] = count_step_i[COUNT_PROTOCOL_ERRORS] != '0;
  end

  // A cause raised in the cycle of its clear stays set, so no event is lost.
  assign irq_clear = accept && write_word_q == WORD_IRQ_STATUS ?
      write_data_q[IRQ_CAUSES-1:0] & IRQ_STICKY : '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_sticky_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_sticky_q <= ((irq_sticky_q & ~irq_clear) | irq_set) & IRQ_STICKY;
      irq_q        <= |(irq_status & irq_enable_q);
    end
  end

  always_comb begin
    irq_status            = irq_sticky_q;
    irq_status[IRQ_SW_RX] = sw_rx_valid_i;
  end

  assign irq_o = irq_q;

  // Latch the newest unmatched answer
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      unmatched_session_q <= '0;
      unmatched_type_q    <= '0;
      unmatched_token_q   <= '0;
    end else if (unmatched_i.valid) begin
      unmatched_session_q <= unmatched_i.session;
      unmatched_type_q    <= unmatched_i.msg_type;
      unmatched_token_q   <= unmatched_i.token;
    end
  end

  // Count the events
  tmq_oe_config_counters u_counters (
      .clk    (clk),
      .rst_ni (rst_ni),
      .clear_i(counters_clear),
      .step_i (count_step_i),
      .index_i(counter_index),
      .value_o(counter_value)
  );

  // Take one read at a time
  assign s_axi_arready = enable_q && !read_pending_q && !rvalid_q;
  assign read = s_axi_arvalid && s_axi_arready;
  assign read_address = s_axi_araddr[ADDR_W-1:2];
  assign read_address_session = SESSION_W'((read_address - WORD_SESSIONS) >> OFFSET_W);
  assign read_address_offset = read_address[OFFSET_W-1:0];

  // Select the word of a live input at the address handshake
  // Live inputs are sampled in the handshake cycle, so a read returns their values in that cycle
  // and the full read multiplexer gets the next cycle to itself.
  always_comb begin
    live_word = '0;
    if (read_address >= WORD_SESSIONS && read_address < WORD_SESSIONS_END) begin
      case (read_address_offset)
        OFFSET_STATE: begin
          live_word[STATE_TCP+:$bits(tcp_state_e)] = session_status_i[read_address_session].state;
          live_word[STATE_ORDERS_ON] = session_status_i[read_address_session].orders_on;
          live_word[STATE_SWEEP] = session_status_i[read_address_session].sweep_running;
          live_word[STATE_ERROR+:$bits(session_error_e)] =
              session_status_i[read_address_session].last_error;
        end
        OFFSET_SND_UNA: live_word = session_status_i[read_address_session].snd_una;
        OFFSET_SND_NXT: live_word = session_status_i[read_address_session].snd_nxt;
        OFFSET_SND_MAX: live_word = session_status_i[read_address_session].snd_max;
        OFFSET_RCV_NXT: live_word = session_status_i[read_address_session].rcv_nxt;
        OFFSET_PEER_WINDOW: live_word = DATA_W'(session_status_i[read_address_session].peer_window);
        OFFSET_RETRANSMISSIONS: live_word = session_status_i[read_address_session].retransmissions;
        default: live_word = '0;
      endcase
    end else begin
      case (read_address)
        WORD_STATUS: begin
          live_word[STATUS_INIT_DONE]    = init_done_i;
          live_word[STATUS_SW_RX_VALID]  = sw_rx_valid_i;
          live_word[STATUS_SW_SEND_BUSY] = send_busy_q;
          live_word[STATUS_VERDICT_WAIT] = verdict_wait_i;
        end
        WORD_IRQ_STATUS: live_word = DATA_W'(irq_status);
        WORD_SW_RX_STATUS: begin
          live_word[SW_RX_VALID] = sw_rx_valid_i;
          if (sw_rx_valid_i) begin
            live_word[SW_RX_SESSION+:SESSION_W] = sw_rx_session_i;
            live_word[SW_RX_LENGTH+:MSG_LEN_W]  = sw_rx_length_i;
          end
        end
        WORD_SW_RX_DATA: live_word = sw_rx_valid_i ? sw_rx_data_i : '0;
        default:         live_word = '0;
      endcase
    end
  end

  // Register the read address and the live word, and pop the receive word one cycle later
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_word_q    <= '0;
      live_word_q    <= '0;
      read_error_q   <= 1'b0;
      pop_q          <= 1'b0;
    end else begin
      read_pending_q <= read;
      pop_q          <= read && read_address == WORD_SW_RX_DATA && sw_rx_valid_i;
      if (read) begin
        read_word_q  <= read_address;
        live_word_q  <= live_word;
        read_error_q <= read_address == WORD_SW_RX_DATA && !sw_rx_valid_i;
      end
    end
  end

  assign sw_rx_pop_o = pop_q;

  // Select a session register
  assign read_in_sessions = read_word_q >= WORD_SESSIONS && read_word_q < WORD_SESSIONS_END;
  assign read_session = SESSION_W'((read_word_q - WORD_SESSIONS) >> OFFSET_W);
  assign read_offset = read_word_q[OFFSET_W-1:0];
  assign read_settings = session_q[read_session];

  always_comb begin
    session_data = '0;
    case (read_offset)
      OFFSET_PEER_MAC_LO: session_data = read_settings.peer_mac[DATA_W-1:0];
      OFFSET_PEER_MAC_HI: session_data = DATA_W'(read_settings.peer_mac[MAC_ADDR_W-1:DATA_W]);
      OFFSET_PEER_IP:     session_data = read_settings.peer_ip;
      OFFSET_PORTS: begin
        session_data[PORTS_LOCAL+:PORT_W] = read_settings.local_port;
        session_data[PORTS_PEER+:PORT_W]  = read_settings.peer_port;
      end
      OFFSET_ISS:         session_data = read_settings.iss;
      OFFSET_MSS:         session_data = DATA_W'(read_settings.mss);
      default:            session_data = live_word_q;
    endcase
    if (32'(read_session) >= CFG.sessions) begin
      session_data = '0;
    end
  end

  // Select the read data
  assign counter_index = COUNTER_INDEX_W'(read_word_q - WORD_COUNTERS);

  always_comb begin
    read_data = '0;
    if (read_in_sessions) begin
      read_data = session_data;
    end else if (read_word_q >= WORD_COUNTERS &&
                 read_word_q < WORD_COUNTERS + INDEX_W'(COUNTERS)) begin
      read_data = counter_value;
    end else if (read_word_q >= WORD_SW_TX_BUFFER &&
                 read_word_q < WORD_SW_TX_BUFFER + INDEX_W'(SW_BUFFER_WORDS)) begin
      read_data = buffer_q[read_word_q[BUFFER_INDEX_W-1:0]];
    end else begin
      case (read_word_q)
        WORD_CONTROL: begin
          read_data[CONTROL_VERDICT_ENABLE]     = global_q.verdict_enable;
          read_data[CONTROL_SPECULATION_ENABLE] = global_q.speculation_enable;
        end
        WORD_STATUS, WORD_IRQ_STATUS, WORD_SW_RX_STATUS, WORD_SW_RX_DATA: read_data = live_word_q;
        WORD_IRQ_ENABLE: read_data = DATA_W'(irq_enable_q);
        WORD_MAC_LO: read_data = global_q.mac[DATA_W-1:0];
        WORD_MAC_HI: read_data = DATA_W'(global_q.mac[MAC_ADDR_W-1:DATA_W]);
        WORD_IP: read_data = global_q.ip;
        WORD_TTL: read_data = DATA_W'(global_q.ttl);
        WORD_TICK_DIVIDER: read_data = DATA_W'(global_q.tick_divider);
        WORD_RTO_INITIAL: read_data = DATA_W'(global_q.rto_initial);
        WORD_RTO_MAX: read_data = DATA_W'(global_q.rto_max);
        WORD_RETRY_LIMIT: read_data = DATA_W'(global_q.retry_limit);
        WORD_DELAYED_ACK: read_data = DATA_W'(global_q.delayed_ack);
        WORD_PERSIST: read_data = DATA_W'(global_q.persist);
        WORD_HEARTBEAT_IDLE: read_data = DATA_W'(global_q.heartbeat_idle);
        WORD_TIME_WAIT: read_data = DATA_W'(global_q.time_wait);
        WORD_INSTR_INDEX: read_data = DATA_W'(instrument_index_q);
        WORD_INSTR_FLAGS: begin
          read_data[INSTR_FLAGS_ENABLED]            = staged_q.enabled;
          read_data[INSTR_FLAGS_SESSION+:SESSION_W] = staged_q.session;
        end
        WORD_INSTR_SECURITY: read_data = staged_q.security;
        WORD_SIZE: begin
          read_data[SIZE_INSTRUMENTS+:SIZE_W] = SIZE_W'(CFG.instruments);
          read_data[SIZE_SESSIONS+:8]         = 8'(CFG.sessions);
        end
        WORD_UNMATCHED_INFO: begin
          read_data[UNMATCHED_TYPE+:8]            = unmatched_type_q;
          read_data[UNMATCHED_SESSION+:SESSION_W] = unmatched_session_q;
        end
        WORD_UNMATCHED_TOKEN: read_data = unmatched_token_q;
        WORD_SW_SEND: begin
          read_data[SW_SEND_SESSION+:SESSION_W] = send_session_q;
          read_data[SW_SEND_LENGTH+:MSG_LEN_W]  = send_length_q;
        end
        default: read_data = '0;
      endcase
    end
  end

  // Return the read data
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      rresp_q  <= RESP_OKAY;
    end else if (read_pending_q) begin
      rvalid_q <= 1'b1;
      rdata_q  <= read_data;
      rresp_q  <= read_error_q ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axi_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  assign s_axi_rvalid = rvalid_q;
  assign s_axi_rdata  = rdata_q;
  assign s_axi_rresp  = rresp_q;

  // Write handshake
  assert property (@(posedge clk) disable iff (!rst_ni) s_axi_awready == s_axi_wready)
  else $error("tmq_oe_config: address and data ready differ");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_awready |-> s_axi_awvalid && s_axi_wvalid)
  else $error("tmq_oe_config: address or data withdrawn before the handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ))
  else $error("tmq_oe_config: write address dropped or changed before awready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ))
  else $error("tmq_oe_config: write data dropped or changed before wready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ))
  else $error("tmq_oe_config: read address dropped or changed before arready");

  // One write and one read at a time
  assert property (@(posedge clk) disable iff (!rst_ni) write |-> !bvalid_q && !instrument_wait_q)
  else $error("tmq_oe_config: write taken while another waits for its response");

  assert property (@(posedge clk) disable iff (!rst_ni) write |=> write_pending)
  else $error("tmq_oe_config: write without response");

  assert property (@(posedge clk) disable iff (!rst_ni) read |-> !read_pending_q && !rvalid_q)
  else $error("tmq_oe_config: read taken while another is outstanding");

  assert property (@(posedge clk) disable iff (!rst_ni) read |=> ##1 s_axi_rvalid)
  else $error("tmq_oe_config: read without response");

  // Responses
  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ))
  else $error("tmq_oe_config: write response dropped or changed before bready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ))
  else $error("tmq_oe_config: read response dropped or changed before rready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_bvalid |-> s_axi_bresp == RESP_OKAY || s_axi_bresp == RESP_SLVERR)
  else $error("tmq_oe_config: write response code other than OKAY or SLVERR");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_rvalid |-> s_axi_rresp == RESP_OKAY || s_axi_rresp == RESP_SLVERR)
  else $error("tmq_oe_config: read response code other than OKAY or SLVERR");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_rvalid && s_axi_rresp == RESP_SLVERR |-> s_axi_rdata == '0)
  else $error("tmq_oe_config: refused read returned data");

  // Requests to other units
  assert property (@(posedge clk) disable iff (!rst_ni) command_valid_o |-> init_done_i)
  else $error("tmq_oe_config: session command during the reset sweep");

  assert property (@(posedge clk) disable iff (!rst_ni)
    instrument_valid_o && !instrument_ready_i |=> instrument_valid_o && $stable(
      instrument_o
  ))
  else $error("tmq_oe_config: instrument write changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_ni)
    instrument_done_i |-> instrument_wait_q && !(instrument_valid_o && !instrument_ready_i))
  else $error("tmq_oe_config: instrument outcome without a taken write");

  assert property (@(posedge clk) disable iff (!rst_ni) instrument_valid_o |-> init_done_i)
  else $error("tmq_oe_config: instrument write during the reset sweep");

  assert property (@(posedge clk) disable iff (!rst_ni)
    sw_send_valid_o && !sw_send_ready_i |=> sw_send_valid_o &&
        $stable(
      sw_send_session_o
  ) && $stable(
      sw_send_length_o
  ))
  else $error("tmq_oe_config: software send changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_ni)
    sw_send_done_i |-> send_busy_q && !(sw_send_valid_o && !sw_send_ready_i))
  else $error("tmq_oe_config: software send done without a taken send");

  assert property (@(posedge clk) disable iff (!rst_ni) send_busy_q |-> $stable(buffer_q))
  else $error("tmq_oe_config: software message buffer written while a send is busy");

  assert property (@(posedge clk) disable iff (!rst_ni) sw_rx_pop_o |-> sw_rx_valid_i)
  else $error("tmq_oe_config: software receive word popped from an empty FIFO");

endmodule
