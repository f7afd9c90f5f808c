// Risk gate configuration port

module tmq_risk_config
  import tmq_risk_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Protection and strobes are ignored, since every write is a whole word
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [11:0] s_axi_awaddr,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ 2:0] s_axi_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ 3:0] s_axi_wstrb,
    // verilator lint_on UNUSEDSIGNAL
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    input  logic [11:0] s_axi_araddr,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [ 2:0] s_axi_arprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,

    output logic kill_o,
    input  logic kill_seen_i,

    output logic cmd_valid_o,
    input  logic cmd_ready_i,
    output cmd_t cmd_o,

    input logic init_done_i,

    // The unmatched quantity never reaches bit 32, and the counter wraps at 32 bits anyway
    // verilator lint_off UNUSEDSIGNAL
    input state_events_t events_i,
    // verilator lint_on UNUSEDSIGNAL

    input query_t                       query_i,
    input logic   [OPEN_NOTIONAL_W-1:0] open_notional_i,
    input logic   [        TOKEN_W-1:0] tokens_i
);

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned WORD_W = ADDR_W - 2;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned QUERY_INDEX_W = $clog2(2 * QUERY_SIDE_WORDS);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Word addresses
  localparam logic [WORD_W-1:0] WORD_CONTROL = ADDR_CONTROL[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_STATUS = ADDR_STATUS[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_SIZE = ADDR_SIZE[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_LIMIT_FLAGS = ADDR_LIMIT_FLAGS[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_LIMIT_MAX_QUANTITY = ADDR_LIMIT_MAX_QUANTITY[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_LIMIT_MAX_NOTIONAL_LO = ADDR_LIMIT_MAX_NOTIONAL_LO[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_LIMIT_MAX_NOTIONAL_HI = ADDR_LIMIT_MAX_NOTIONAL_HI[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_LIMIT_REFERENCE = ADDR_LIMIT_REFERENCE[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_LIMIT_COLLAR = ADDR_LIMIT_COLLAR[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_LIMIT_LONG = ADDR_LIMIT_LONG[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_LIMIT_SHORT = ADDR_LIMIT_SHORT[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_LIMIT_WRITE = ADDR_LIMIT_WRITE[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_POSITION_LO = ADDR_POSITION_LO[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_POSITION_HI = ADDR_POSITION_HI[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_POSITION_LOAD = ADDR_POSITION_LOAD[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_RESET = ADDR_RESET[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_QUERY = ADDR_QUERY[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_QUERY_POSITION_LO = ADDR_QUERY_POSITION_LO[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_QUERY_POSITION_HI = ADDR_QUERY_POSITION_HI[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_QUERY_SIDE = ADDR_QUERY_SIDE[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CREDIT_LO = ADDR_CREDIT_LO[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CREDIT_HI = ADDR_CREDIT_HI[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_OPEN_NOTIONAL_LO = ADDR_OPEN_NOTIONAL_LO[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_OPEN_NOTIONAL_HI = ADDR_OPEN_NOTIONAL_HI[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_REFILL = ADDR_REFILL[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_BURST = ADDR_BURST[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_TOKENS = ADDR_TOKENS[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_COUNTERS = ADDR_COUNTERS[ADDR_W-1:2];

  // Register fields
  localparam int unsigned FLAGS_ENABLED = 0;
  localparam int unsigned FLAGS_SELF_CROSS = 1;
  localparam int unsigned NOTIONAL_HIGH_W = NOTIONAL_W - DATA_W;
  localparam int unsigned POSITION_HIGH_W = POS_W - DATA_W;
  localparam int unsigned CREDIT_HIGH_W = OPEN_NOTIONAL_W - DATA_W;
  localparam int unsigned RESET_SIDE = 16;
  localparam int unsigned QUERY_LIVE = 0;
  localparam int unsigned QUERY_FLIGHT = 4;
  localparam int unsigned SIZE_INSTRUMENTS_W = 16;

  // Port enable
  logic                                             enable_q;

  // Write channel
  logic                                             write_ready_q;
  logic        [         WORD_W-1:0]                write_word_q;
  logic        [         DATA_W-1:0]                write_data_q;
  logic                                             write;
  logic                                             write_pending;
  logic                                             bvalid_q;
  logic        [                1:0]                bresp_q;

  // Read channel
  logic                                             read;
  logic                                             read_pending_q;
  logic        [         WORD_W-1:0]                read_word_q;
  logic                                             rvalid_q;
  logic        [         DATA_W-1:0]                rdata_q;
  logic        [         DATA_W-1:0]                read_data;
  logic                                             init_done_q;
  logic                                             kill_seen_q;
  logic        [OPEN_NOTIONAL_W-1:0]                open_notional_q;
  logic        [        TOKEN_W-1:0]                tokens_q;

  // Write decode
  logic                                             hit_control;
  logic                                             hit_limit_write;
  logic                                             hit_position_load;
  logic                                             hit_reset;
  logic                                             hit_query;
  logic                                             hit_credit_lo;
  logic                                             hit_refill;
  logic                                             hit_burst;
  logic                                             hit_tokens;
  logic                                             command;
  logic                                             names_instrument;
  logic        [        INSTR_W-1:0]                command_instrument;
  logic                                             instrument_ok;
  logic                                             command_ok;
  logic                                             command_start;
  logic                                             counters_clear;

  // Registers
  logic                                             kill_q;
  limit_t                                           staged_q;
  logic        [         DATA_W-1:0]                position_low_q;
  logic        [POSITION_HIGH_W-1:0]                position_high_q;
  logic        [        INSTR_W-1:0]                query_instrument_q;
  logic                                             query_done_q;
  row_t                                             query_row_q;
  logic        [         DATA_W-1:0]                credit_low_q;
  logic        [  CREDIT_HIGH_W-1:0]                credit_high_q;
  logic        [  CREDIT_HIGH_W-1:0]                open_notional_high_q;
  logic        [       REFILL_W-1:0]                refill_q;
  logic        [        BURST_W-1:0]                burst_q;
  logic signed [          POS_W-1:0]                position_load;

  // Commands
  logic                                             cmd_valid_q;
  cmd_op_e                                          cmd_op_q;
  logic        [        INSTR_W-1:0]                cmd_instrument_q;
  side_e                                            cmd_side_q;
  logic        [        VALUE_W-1:0]                cmd_value_q;
  logic                                             cmd_taken;

  // Counters
  logic        [       COUNTERS-1:0]                count_step;
  logic        [       COUNTERS-1:0][COUNTER_W-1:0] count_q;
  logic        [COUNTER_INDEX_W-1:0]                counter_index;
  logic        [      COUNTER_W-1:0]                counter_value;

  // Query result words
  logic        [  QUERY_INDEX_W-1:0]                query_offset;
  side_e                                            query_side;
  logic        [  QUERY_INDEX_W-1:0]                query_word;
  side_state_t                                      query_side_state;
  logic        [         DATA_W-1:0]                query_value;

  // Open the port one cycle after reset
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Take address and data together, one cycle after both are valid
  // Address and data are registered while ready rises, since the master holds them until then.
  assign write_pending = cmd_valid_q || bvalid_q;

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
  assign write = write_ready_q && s_axi_awvalid && s_axi_wvalid;

  // Decode the write
  assign hit_control = write_word_q == WORD_CONTROL;
  assign hit_limit_write = write_word_q == WORD_LIMIT_WRITE;
  assign hit_position_load = write_word_q == WORD_POSITION_LOAD;
  assign hit_reset = write_word_q == WORD_RESET;
  assign hit_query = write_word_q == WORD_QUERY;
  assign hit_credit_lo = write_word_q == WORD_CREDIT_LO;
  assign hit_refill = write_word_q == WORD_REFILL;
  assign hit_burst = write_word_q == WORD_BURST;
  assign hit_tokens = write_word_q == WORD_TOKENS;

  assign names_instrument = hit_limit_write || hit_position_load || hit_reset || hit_query;
  assign command = names_instrument || hit_credit_lo || hit_refill || hit_burst || hit_tokens;
  assign command_instrument = write_data_q[INSTR_W-1:0];
  assign instrument_ok = 32'(command_instrument) < CFG.instruments;
  assign command_ok = init_done_i && (!names_instrument || instrument_ok);
  assign command_start = write && command && command_ok;
  assign counters_clear = write && hit_control && write_data_q[CONTROL_CLEAR_COUNTERS];

  // Write the kill and the staging registers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q          <= 1'b0;
      staged_q        <= '0;
      position_low_q  <= '0;
      position_high_q <= '0;
      credit_high_q   <= '0;
    end else if (write) begin
      case (write_word_q)
        WORD_CONTROL: kill_q <= write_data_q[CONTROL_KILL];
        WORD_LIMIT_FLAGS: begin
          staged_q.enabled    <= write_data_q[FLAGS_ENABLED];
          staged_q.self_cross <= write_data_q[FLAGS_SELF_CROSS];
        end
        WORD_LIMIT_MAX_QUANTITY: staged_q.max_quantity <= write_data_q;
        WORD_LIMIT_MAX_NOTIONAL_LO: staged_q.max_notional[DATA_W-1:0] <= write_data_q;
        WORD_LIMIT_MAX_NOTIONAL_HI: begin
          staged_q.max_notional[NOTIONAL_W-1:DATA_W] <= write_data_q[NOTIONAL_HIGH_W-1:0];
        end
        WORD_LIMIT_REFERENCE: staged_q.reference <= write_data_q;
        WORD_LIMIT_COLLAR: staged_q.collar <= write_data_q;
        WORD_LIMIT_LONG: staged_q.long_limit <= write_data_q;
        WORD_LIMIT_SHORT: staged_q.short_limit <= write_data_q;
        WORD_POSITION_LO: position_low_q <= write_data_q;
        WORD_POSITION_HI: position_high_q <= write_data_q[POSITION_HIGH_W-1:0];
        WORD_CREDIT_HI: credit_high_q <= write_data_q[CREDIT_HIGH_W-1:0];
        default: ;
      endcase
    end
  end

  assign kill_o = kill_q;

  // Keep the values of accepted commands for read-back
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      query_instrument_q <= '0;
      credit_low_q       <= '0;
      refill_q           <= '0;
      burst_q            <= '0;
    end else if (command_start) begin
      if (hit_query) begin
        query_instrument_q <= command_instrument;
      end
      if (hit_credit_lo) begin
        credit_low_q <= write_data_q;
      end
      if (hit_refill) begin
        refill_q <= write_data_q[REFILL_W-1:0];
      end
      if (hit_burst) begin
        burst_q <= write_data_q[BURST_W-1:0];
      end
    end
  end

  // Build the command
  assign position_load = {position_high_q, position_low_q};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q      <= 1'b0;
      cmd_op_q         <= CMD_LIMIT;
      cmd_instrument_q <= '0;
      cmd_side_q       <= SIDE_BID;
      cmd_value_q      <= '0;
    end else if (command_start) begin
      cmd_valid_q      <= 1'b1;
      cmd_instrument_q <= names_instrument ? command_instrument : '0;
      cmd_side_q       <= hit_reset ? side_e'(write_data_q[RESET_SIDE]) : SIDE_BID;
      if (hit_limit_write) begin
        cmd_op_q    <= CMD_LIMIT;
        cmd_value_q <= '0;
      end else if (hit_position_load) begin
        cmd_op_q    <= CMD_POSITION;
        cmd_value_q <= VALUE_W'(position_load);
      end else if (hit_reset) begin
        cmd_op_q    <= CMD_RESET;
        cmd_value_q <= '0;
      end else if (hit_query) begin
        cmd_op_q    <= CMD_QUERY;
        cmd_value_q <= '0;
      end else if (hit_credit_lo) begin
        cmd_op_q    <= CMD_CREDIT;
        cmd_value_q <= VALUE_W'({credit_high_q, write_data_q});
      end else if (hit_refill) begin
        cmd_op_q    <= CMD_REFILL;
        cmd_value_q <= VALUE_W'(write_data_q[REFILL_W-1:0]);
      end else if (hit_burst) begin
        cmd_op_q    <= CMD_BURST;
        cmd_value_q <= VALUE_W'(write_data_q[BURST_W-1:0]);
      end else begin
        cmd_op_q    <= CMD_TOKENS;
        cmd_value_q <= VALUE_W'(write_data_q);
      end
    end else if (cmd_ready_i) begin
      cmd_valid_q <= 1'b0;
    end
  end

  assign cmd_taken = cmd_valid_q && cmd_ready_i;

  // The staged record is stable while a command waits, because no write is taken until its
  // response, so the limit field is read straight from the staging registers.
  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = '{
          op: cmd_op_q,
          instrument: cmd_instrument_q,
          side: cmd_side_q,
          value: cmd_value_q,
          limit: staged_q
      };

  // Respond at once to a refused or plain write, or once the command is taken
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RESP_OKAY;
    end else if (write && !command_start) begin
      bvalid_q <= 1'b1;
      bresp_q  <= command ? RESP_SLVERR : RESP_OKAY;
    end else if (cmd_taken) begin
      bvalid_q <= 1'b1;
      bresp_q  <= RESP_OKAY;
    end else if (s_axi_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  assign s_axi_bvalid = bvalid_q;
  assign s_axi_bresp  = bresp_q;

  // Hold the query result
  // A query accepted in the cycle of an older query's result keeps the done bit clear.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      query_done_q <= 1'b0;
      query_row_q  <= '0;
    end else begin
      if (command_start && hit_query) begin
        query_done_q <= 1'b0;
      end else if (query_i.valid) begin
        query_done_q <= 1'b1;
      end
      if (query_i.valid) begin
        query_row_q <= query_i.row;
      end
    end
  end

  // Register the read address, then the data
  // The live inputs are sampled at the address handshake, so a read returns their values in
  // that cycle while the wide multiplexer gets the next cycle to itself.
  assign s_axi_arready = enable_q && !read_pending_q && !rvalid_q;
  assign read = s_axi_arvalid && s_axi_arready;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q  <= 1'b0;
      read_word_q     <= '0;
      init_done_q     <= 1'b0;
      kill_seen_q     <= 1'b0;
      open_notional_q <= '0;
      tokens_q        <= '0;
    end else begin
      read_pending_q <= read;
      if (read) begin
        read_word_q     <= s_axi_araddr[ADDR_W-1:2];
        init_done_q     <= init_done_i;
        kill_seen_q     <= kill_seen_i;
        open_notional_q <= open_notional_i;
        tokens_q        <= tokens_i;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
    end else if (read_pending_q) begin
      rvalid_q <= 1'b1;
      rdata_q  <= read_data;
    end else if (s_axi_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  assign s_axi_rvalid = rvalid_q;
  assign s_axi_rdata  = rdata_q;
  assign s_axi_rresp  = RESP_OKAY;

  // Latch the high word of G with the low word's read
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      open_notional_high_q <= '0;
    end else if (read_pending_q && read_word_q == WORD_OPEN_NOTIONAL_LO) begin
      open_notional_high_q <= open_notional_q[OPEN_NOTIONAL_W-1:DATA_W];
    end
  end

  // Select a counter
  assign counter_index = COUNTER_INDEX_W'(read_word_q - WORD_COUNTERS);

  always_comb begin
    counter_value = '0;
    for (int index = 0; index < COUNTERS; index++) begin
      if (counter_index == COUNTER_INDEX_W'(index)) begin
        counter_value = count_q[index];
      end
    end
  end

  // Select a word of a queried side
  assign query_offset = QUERY_INDEX_W'(read_word_q - WORD_QUERY_SIDE);
  assign query_side = side_e'(32'(query_offset) >= QUERY_SIDE_WORDS);
  assign query_word = query_side == SIDE_ASK ?
      query_offset - QUERY_INDEX_W'(QUERY_SIDE_WORDS) : query_offset;
  assign query_side_state = query_row_q.sides[query_side];

  always_comb begin
    query_value = '0;
    case (32'(query_word))
      QUERY_FLAGS: begin
        query_value[QUERY_LIVE] = query_side_state.live;
        query_value[QUERY_FLIGHT+:$bits(flight_e)] = query_side_state.flight;
      end
      QUERY_LIVE_QTY: query_value = query_side_state.live_quantity;
      QUERY_LIVE_PRICE: query_value = query_side_state.live_price;
      QUERY_OPEN_QTY_LO: query_value = query_side_state.open_quantity[DATA_W-1:0];
      QUERY_OPEN_QTY_HI: begin
        query_value = DATA_W'(query_side_state.open_quantity[OPEN_W-1:DATA_W]);
      end
      QUERY_FLIGHT_PRICE: query_value = query_side_state.flight_price;
      default: query_value = '0;
    endcase
  end

  // Select the read data
  always_comb begin
    read_data = '0;
    if (read_word_q >= WORD_COUNTERS && read_word_q < WORD_COUNTERS + WORD_W'(COUNTERS)) begin
      read_data = DATA_W'(counter_value);
    end else if (read_word_q >= WORD_QUERY_SIDE &&
                 read_word_q < WORD_QUERY_SIDE + WORD_W'(2 * QUERY_SIDE_WORDS)) begin
      read_data = query_value;
    end else begin
      case (read_word_q)
        WORD_CONTROL:               read_data[CONTROL_KILL] = kill_q;
        WORD_STATUS: begin
          read_data[STATUS_INIT_DONE]  = init_done_q;
          read_data[STATUS_KILL]       = kill_seen_q;
          read_data[STATUS_QUERY_DONE] = query_done_q;
        end
        WORD_SIZE:                  read_data = DATA_W'(SIZE_INSTRUMENTS_W'(CFG.instruments));
        WORD_LIMIT_FLAGS: begin
          read_data[FLAGS_ENABLED]    = staged_q.enabled;
          read_data[FLAGS_SELF_CROSS] = staged_q.self_cross;
        end
        WORD_LIMIT_MAX_QUANTITY:    read_data = staged_q.max_quantity;
        WORD_LIMIT_MAX_NOTIONAL_LO: read_data = staged_q.max_notional[DATA_W-1:0];
        WORD_LIMIT_MAX_NOTIONAL_HI: begin
          read_data = DATA_W'(staged_q.max_notional[NOTIONAL_W-1:DATA_W]);
        end
        WORD_LIMIT_REFERENCE:       read_data = staged_q.reference;
        WORD_LIMIT_COLLAR:          read_data = staged_q.collar;
        WORD_LIMIT_LONG:            read_data = staged_q.long_limit;
        WORD_LIMIT_SHORT:           read_data = staged_q.short_limit;
        WORD_POSITION_LO:           read_data = position_low_q;
        WORD_POSITION_HI:           read_data = DATA_W'(position_high_q);
        WORD_QUERY:                 read_data = DATA_W'(query_instrument_q);
        WORD_QUERY_POSITION_LO:     read_data = query_row_q.position[DATA_W-1:0];
        WORD_QUERY_POSITION_HI:     read_data = DATA_W'(query_row_q.position[POS_W-1:DATA_W]);
        WORD_CREDIT_LO:             read_data = credit_low_q;
        WORD_CREDIT_HI:             read_data = DATA_W'(credit_high_q);
        WORD_OPEN_NOTIONAL_LO:      read_data = open_notional_q[DATA_W-1:0];
        WORD_OPEN_NOTIONAL_HI:      read_data = DATA_W'(open_notional_high_q);
        WORD_REFILL:                read_data = DATA_W'(refill_q);
        WORD_BURST:                 read_data = DATA_W'(burst_q);
        WORD_TOKENS:                read_data = tokens_q;
        default:                    read_data = '0;
      endcase
    end
  end

  // Gather the counter steps in counter order
  always_comb begin
    count_step                       = '0;
    count_step[COUNT_PASSED_NEW]     = events_i.passed_new;
    count_step[COUNT_PASSED_REPLACE] = events_i.passed_replace;
    count_step[COUNT_PASSED_CANCEL]  = events_i.passed_cancel;
    count_step[COUNT_ACKS]           = events_i.ack;
    count_step[COUNT_FILLS]          = events_i.fill;
    for (int reason = 1; reason <= REASONS; reason++) begin
      count_step[COUNT_REJECTS+reason-1] = events_i.reject && events_i.reason == reason_e'(reason);
    end
    count_step[COUNT_ACK_IDLE]       = events_i.ack_idle;
    count_step[COUNT_ACK_MALFORMED]  = events_i.ack_malformed;
    count_step[COUNT_FILL_MALFORMED] = events_i.fill_malformed;
  end

  // Count the events
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (counters_clear) begin
      count_q <= '0;
    end else begin
      for (int index = 0; index < COUNTERS; index++) begin
        if (index == COUNT_UNMATCHED) begin
          count_q[index] <= count_q[index] + events_i.unmatched[COUNTER_W-1:0];
        end else begin
          count_q[index] <= count_q[index] + COUNTER_W'(count_step[index]);
        end
      end
    end
  end

  // Write handshake
  assert property (@(posedge clk) disable iff (!rst_ni) s_axi_awready == s_axi_wready)
  else $error("tmq_risk_config: address and data ready differ");

  assert property (@(posedge clk) disable iff (!rst_ni) s_axi_awready |-> s_axi_awvalid && s_axi_wvalid)
  else $error("tmq_risk_config: address or data withdrawn before the handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ))
  else $error("tmq_risk_config: write address dropped or changed before awready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ))
  else $error("tmq_risk_config: write data dropped or changed before wready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ))
  else $error("tmq_risk_config: read address dropped or changed before arready");

  // Responses
  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ))
  else $error("tmq_risk_config: write response dropped or changed before bready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ))
  else $error("tmq_risk_config: read response dropped or changed before rready");

  assert property (@(posedge clk) disable iff (!rst_ni) $rose(
      s_axi_bvalid
  ) |-> $past(
      (write && !command_start) || cmd_taken
  ))
  else $error("tmq_risk_config: write response without a write or a taken command");

  assert property (@(posedge clk) disable iff (!rst_ni) read |=> ##1 s_axi_rvalid)
  else $error("tmq_risk_config: read without response");

  assert property (@(posedge clk) disable iff (!rst_ni) write |=> write_pending)
  else $error("tmq_risk_config: write without response");

  // Commands
  assert property (@(posedge clk) disable iff (!rst_ni)
    cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(
      cmd_o
  ))
  else $error("tmq_risk_config: command changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_ni) command_start |-> !cmd_valid_q)
  else $error("tmq_risk_config: second command while one is outstanding");

  assert property (@(posedge clk) disable iff (!rst_ni) cmd_valid_o |-> !s_axi_bvalid)
  else $error("tmq_risk_config: write response before the command was taken");

  assert property (@(posedge clk) disable iff (!rst_ni) cmd_valid_o |-> init_done_i)
  else $error("tmq_risk_config: command before initialization ended");

endmodule
