// Builder configuration port

module tmq_book_config
  import tmq_book_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [11:0] s_axi_awaddr,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    input  logic [ 3:0] s_axi_wstrb,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    input  logic [11:0] s_axi_araddr,
    input  logic [ 2:0] s_axi_arprot,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,

    output logic cmd_valid_o,
    input  logic cmd_ready_i,
    output cmd_t cmd_o,

    input logic   query_valid_i,
    input query_t query_i,

    input logic init_done_i,

    input intake_events_t intake_events_i,
    input orders_events_t orders_events_i,
    input levels_events_t levels_events_i,
    input logic           published_i
);

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned WORD_W = ADDR_W - 2;
  localparam int unsigned EVENT_COUNTERS = COUNT_LIVE;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Word addresses
  localparam logic [WORD_W-1:0] WORD_CONTROL = ADDR_CONTROL[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_STATUS = ADDR_STATUS[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_ERROR = ADDR_ERROR[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CLEAR = ADDR_CLEAR[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_QUERY = ADDR_QUERY[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_QUERY_BOOK = ADDR_QUERY_BOOK[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_QUERY_ORDERS = ADDR_QUERY_ORDERS[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_QUERY_SEQ = ADDR_QUERY_SEQ[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_SIZE = ADDR_SIZE[ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_COUNTERS = ADDR_COUNTERS[ADDR_W-1:2];

  // Register fields
  localparam int unsigned CONTROL_CLEAR_ALL = 0;
  localparam int unsigned CONTROL_CLEAR_COUNTERS = 1;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_BUSY = 1;
  localparam int unsigned STATUS_ERROR = 2;
  localparam int unsigned QUERY_BID_COUNT = 0;
  localparam int unsigned QUERY_ASK_COUNT = 8;
  localparam int unsigned QUERY_FLAGS = 16;
  localparam int unsigned QUERY_FLAGS_W = 5;
  localparam int unsigned SIZE_LEVELS = 16;
  localparam int unsigned SIZE_INSTRUMENTS_W = 16;
  localparam int unsigned SIZE_LEVELS_W = 8;

  // Port enable and slot phase
  logic                                             enable_q;
  logic                                             phase_q;
  logic                                             init_done_q;
  logic                                             init_open;

  // Write channel
  logic                                             write_ready_q;
  logic           [         WORD_W-1:0]             write_word_q;
  logic           [         DATA_W-1:0]             write_data_q;
  logic                                             write;
  logic                                             write_pending;
  logic                                             bvalid_q;
  logic           [                1:0]             bresp_q;

  // Read channel
  logic                                             read;
  logic                                             read_pending_q;
  logic           [         WORD_W-1:0]             read_word_q;
  logic                                             rvalid_q;
  logic           [         DATA_W-1:0]             rdata_q;
  logic           [         DATA_W-1:0]             read_data;

  // Write decode
  logic                                             hit_control;
  logic                                             hit_clear;
  logic                                             hit_query;
  logic                                             command;
  logic                                             command_ok;
  logic           [        INSTR_W-1:0]             command_instrument;
  logic                                             instrument_ok;
  logic                                             command_start;
  logic                                             counters_clear;

  // Commands
  logic                                             cmd_valid_q;
  cmd_t                                             cmd_q;
  logic                                             query_wait_q;
  logic           [        INSTR_W-1:0]             query_instrument_q;
  query_t                                           query_q;

  // Events, errors and counters
  intake_events_t                                   intake_events_q;
  orders_events_t                                   orders_events_q;
  levels_events_t                                   levels_events_q;
  logic                                             published_q;
  logic                                             drop_event;
  logic           [     ERROR_BITS-1:0]             error_q;
  logic           [     ERROR_BITS-1:0]             error_set;
  logic           [     ERROR_BITS-1:0]             error_clear;
  logic           [ EVENT_COUNTERS-1:0]             event_bits;
  logic           [ EVENT_COUNTERS-1:0][DATA_W-1:0] count_q;
  logic           [       ORDERS_W-1:0]             live_q;
  logic           [       ORDERS_W-1:0]             live_peak_q;
  logic signed    [          DELTA_W:0]             live_sum;
  logic           [COUNTER_INDEX_W-1:0]             counter_index;
  logic           [         DATA_W-1:0]             counter_value;

  // Open the port one cycle after reset
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // Mark initialization done in a slot's first cycle
  // The phase flop runs as the intake's does, so commands are taken, and STATUS bit 0 reads 1, from
  // the cycle in which msg_ready_o first rises and not one cycle ahead of it.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= 1'b1;
      init_done_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
      if (init_done_i && phase_q) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_open = init_done_q || (init_done_i && phase_q);

  // Take address and data together, one cycle after both are valid
  // Address and data are registered while ready rises, since the master holds them until then.
  assign write_pending = cmd_valid_q || query_wait_q || bvalid_q;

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
  assign hit_clear = write_word_q == WORD_CLEAR;
  assign hit_query = write_word_q == WORD_QUERY;
  assign command_instrument = write_data_q[INSTR_W-1:0];
  assign instrument_ok = 32'(command_instrument) < CFG.instruments;
  assign command = (hit_control && write_data_q[CONTROL_CLEAR_ALL]) || hit_clear || hit_query;
  assign command_ok = init_open && (hit_control || instrument_ok);
  assign command_start = write && command && command_ok;
  assign counters_clear = write && hit_control && write_data_q[CONTROL_CLEAR_COUNTERS];

  // Hand the command to the intake
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '{kind: CMD_CLEAR, instrument: '0};
    end else if (command_start) begin
      cmd_valid_q <= 1'b1;
      if (hit_control) begin
        cmd_q <= '{kind: CMD_CLEAR_ALL, instrument: '0};
      end else if (hit_clear) begin
        cmd_q <= '{kind: CMD_CLEAR, instrument: command_instrument};
      end else begin
        cmd_q <= '{kind: CMD_QUERY, instrument: command_instrument};
      end
    end else if (cmd_ready_i) begin
      cmd_valid_q <= 1'b0;
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;

  // Wait for the query result
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      query_wait_q <= 1'b0;
    end else if (cmd_valid_q && cmd_ready_i && cmd_q.kind == CMD_QUERY) begin
      query_wait_q <= 1'b1;
    end else if (query_valid_i) begin
      query_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      query_instrument_q <= '0;
      query_q            <= '0;
    end else if (query_wait_q && query_valid_i) begin
      query_instrument_q <= cmd_q.instrument;
      query_q            <= query_i;
    end
  end

  // Respond at once, or once the command has entered or its result is in
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RESP_OKAY;
    end else if (write && !command_start) begin
      bvalid_q <= 1'b1;
      bresp_q  <= command ? RESP_SLVERR : RESP_OKAY;
    end else if (cmd_valid_q && cmd_ready_i && cmd_q.kind != CMD_QUERY) begin
      bvalid_q <= 1'b1;
      bresp_q  <= RESP_OKAY;
    end else if (query_wait_q && query_valid_i) begin
      bvalid_q <= 1'b1;
      bresp_q  <= RESP_OKAY;
    end else if (s_axi_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  assign s_axi_bvalid = bvalid_q;
  assign s_axi_bresp = bresp_q;

  // Register the read address, then the data
  // The counters make a wide read multiplexer, so it gets a cycle of its own.
  assign s_axi_arready = enable_q && !read_pending_q && !rvalid_q;
  assign read = s_axi_arvalid && s_axi_arready;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_word_q    <= '0;
    end else begin
      read_pending_q <= read;
      if (read) begin
        read_word_q <= s_axi_araddr[ADDR_W-1:2];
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

  assign s_axi_rvalid  = rvalid_q;
  assign s_axi_rdata   = rdata_q;
  assign s_axi_rresp   = RESP_OKAY;

  // Select the read data
  assign counter_index = COUNTER_INDEX_W'(read_word_q - WORD_COUNTERS);

  always_comb begin
    if (32'(counter_index) < EVENT_COUNTERS) begin
      counter_value = count_q[counter_index];
    end else if (counter_index == COUNTER_INDEX_W'(COUNT_LIVE)) begin
      counter_value = DATA_W'(live_q);
    end else if (counter_index == COUNTER_INDEX_W'(COUNT_LIVE_PEAK)) begin
      counter_value = DATA_W'(live_peak_q);
    end else begin
      counter_value = '0;
    end
  end

  always_comb begin
    read_data = '0;
    if (read_word_q >= WORD_COUNTERS && read_word_q < WORD_COUNTERS + WORD_W'(COUNTERS)) begin
      read_data = counter_value;
    end else begin
      case (read_word_q)
        // The data is selected a cycle after the address handshake, when init_done_q shows what
        // init_open was in the handshake cycle
        WORD_STATUS: begin
          read_data[STATUS_INIT_DONE] = init_done_q;
          read_data[STATUS_BUSY]      = cmd_valid_q || query_wait_q;
          read_data[STATUS_ERROR]     = error_q != '0;
        end
        WORD_ERROR: read_data = DATA_W'(error_q);
        WORD_QUERY: read_data = DATA_W'(query_instrument_q);
        WORD_QUERY_BOOK: begin
          read_data[QUERY_BID_COUNT+:COUNT_W] = query_q.bid_count;
          read_data[QUERY_ASK_COUNT+:COUNT_W] = query_q.ask_count;
          read_data[QUERY_FLAGS+:QUERY_FLAGS_W] = {
            query_q.inexact,
            query_q.ask_degraded,
            query_q.bid_degraded,
            query_q.ask_unranked,
            query_q.bid_unranked
          };
        end
        WORD_QUERY_ORDERS: read_data = DATA_W'(query_q.orders);
        WORD_QUERY_SEQ: read_data = query_q.seq_num;
        WORD_SIZE: begin
          read_data[0+:SIZE_INSTRUMENTS_W] = SIZE_INSTRUMENTS_W'(CFG.instruments);
          read_data[SIZE_LEVELS+:SIZE_LEVELS_W] = SIZE_LEVELS_W'(CFG.levels);
        end
        default: read_data = '0;
      endcase
    end
  end

  // Register the events of the four units
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_events_q <= '0;
      orders_events_q <= '0;
      levels_events_q <= '0;
      published_q     <= 1'b0;
    end else begin
      intake_events_q <= intake_events_i;
      orders_events_q <= orders_events_i;
      levels_events_q <= levels_events_i;
      published_q     <= published_i;
    end
  end

  // Set and clear the sticky errors
  // A bit set by an event survives a clearing write in the same cycle.
  assign drop_event = intake_events_q.drop_kind || intake_events_q.drop_zero ||
      intake_events_q.drop_range;

  always_comb begin
    error_set                    = '0;
    error_set[ERROR_STALE]       = intake_events_q.stale;
    error_set[ERROR_GAP]         = intake_events_q.gap;
    error_set[ERROR_DROP]        = drop_event;
    error_set[ERROR_UNKNOWN]     = orders_events_q.unknown;
    error_set[ERROR_DUPLICATE]   = orders_events_q.duplicate;
    error_set[ERROR_MISMATCH]    = orders_events_q.mismatch;
    error_set[ERROR_TABLE_FULL]  = orders_events_q.table_full;
    error_set[ERROR_OVER_REDUCE] = orders_events_q.over_reduce;
    error_set[ERROR_LEVEL_SHORT] = levels_events_q.level_short;
  end

  assign error_clear = write && write_word_q == WORD_ERROR ? write_data_q[ERROR_BITS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      error_q <= (error_q & ~error_clear) | error_set;
    end
  end

  // Gather the event counts in counter order
  always_comb begin
    event_bits                      = '0;
    event_bits[COUNT_ADD]           = intake_events_q.add;
    event_bits[COUNT_EXECUTE]       = intake_events_q.execute;
    event_bits[COUNT_CANCEL]        = intake_events_q.cancel;
    event_bits[COUNT_DELETE]        = intake_events_q.delete;
    event_bits[COUNT_REPLACE]       = intake_events_q.replace;
    event_bits[COUNT_CLEAR]         = intake_events_q.clear;
    event_bits[COUNT_STALE]         = intake_events_q.stale;
    event_bits[COUNT_GAP]           = intake_events_q.gap;
    event_bits[COUNT_DROP_KIND]     = intake_events_q.drop_kind;
    event_bits[COUNT_DROP_ZERO]     = intake_events_q.drop_zero;
    event_bits[COUNT_DROP_RANGE]    = intake_events_q.drop_range;
    event_bits[COUNT_UNKNOWN]       = orders_events_q.unknown;
    event_bits[COUNT_DUPLICATE]     = orders_events_q.duplicate;
    event_bits[COUNT_MISMATCH]      = orders_events_q.mismatch;
    event_bits[COUNT_TABLE_FULL]    = orders_events_q.table_full;
    event_bits[COUNT_OVER_REDUCE]   = orders_events_q.over_reduce;
    event_bits[COUNT_LEVEL_SHORT]   = levels_events_q.level_short;
    event_bits[COUNT_UNRANKED_PUSH] = levels_events_q.unranked_push;
    event_bits[COUNT_RECORDS]       = published_q;
  end

  // Count the events
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (counters_clear) begin
      count_q <= '0;
    end else begin
      for (int index = 0; index < EVENT_COUNTERS; index++) begin
        count_q[index] <= count_q[index] + DATA_W'(event_bits[index]);
      end
    end
  end

  // Track the live orders and their peak
  // The peak trails the count by one cycle, which keeps its compare off the adder.
  assign live_sum = $signed({1'b0, live_q}) + (DELTA_W + 1)'(levels_events_q.live_delta);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= '0;
      live_peak_q <= '0;
    end else begin
      if (levels_events_q.live_valid) begin
        live_q <= ORDERS_W'(live_sum);
      end
      if (counters_clear || live_q > live_peak_q) begin
        live_peak_q <= live_q;
      end
    end
  end

  // Write handshake
  assert property (@(posedge clk) disable iff (!rst_ni) s_axi_awready == s_axi_wready)
  else $error("tmq_book_config: address and data ready differ");

  assert property (@(posedge clk) disable iff (!rst_ni) s_axi_awready |-> s_axi_awvalid && s_axi_wvalid)
  else $error("tmq_book_config: address or data withdrawn before the handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ))
  else $error("tmq_book_config: write address dropped or changed before awready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ))
  else $error("tmq_book_config: write data dropped or changed before wready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ))
  else $error("tmq_book_config: read address dropped or changed before arready");

  // Responses
  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ))
  else $error("tmq_book_config: write response dropped or changed before bready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ))
  else $error("tmq_book_config: read response dropped or changed before rready");

  assert property (@(posedge clk) disable iff (!rst_ni) $rose(
      s_axi_bvalid
  ) |-> $past(
      write || (cmd_valid_q && cmd_ready_i) || (query_wait_q && query_valid_i)
  ))
  else $error("tmq_book_config: write response without a write");

  assert property (@(posedge clk) disable iff (!rst_ni) read |=> ##1 s_axi_rvalid)
  else $error("tmq_book_config: read without response");

  assert property (@(posedge clk) disable iff (!rst_ni) write |=> write_pending)
  else $error("tmq_book_config: write without response");

  // Commands
  assert property (@(posedge clk) disable iff (!rst_ni)
    cmd_valid_o && !cmd_ready_i |=> cmd_valid_o && $stable(
      cmd_o
  ))
  else $error("tmq_book_config: command changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_ni) cmd_ready_i |-> cmd_valid_o)
  else $error("tmq_book_config: command taken while none was offered");

  assert property (@(posedge clk) disable iff (!rst_ni) query_valid_i |-> query_wait_q)
  else $error("tmq_book_config: query result without a query");

  assert property (@(posedge clk) disable iff (!rst_ni) cmd_valid_o |-> init_done_q)
  else $error("tmq_book_config: command before initialization ended");

  // Live orders never go below zero or past the table
  assert property (@(posedge clk) disable iff (!rst_ni)
    levels_events_q.live_valid |-> live_sum[DELTA_W:ORDERS_W] == '0)
  else $error("tmq_book_config: live order count out of range");

endmodule
