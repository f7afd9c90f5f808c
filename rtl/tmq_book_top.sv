// Tamarack-MMQG order-book builder

module tmq_book_top
  import tmq_book_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type msg_t = tmq_book_pkg::msg_t,
    parameter type book_t = tmq_book_pkg::book_t
) (
    input logic clk,
    input logic rst_ni,

    input  logic msg_valid_i,
    output logic msg_ready_o,
    input  msg_t msg_i,

    output logic  book_valid_o,
    input  logic  book_ready_i,
    output book_t book_o,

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
    output logic [ 1:0] s_axi_rresp
);

  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);

  logic                          rst_sync_n;

  logic                          msg_ready;
  logic                          book_valid;
  logic                          axi_awready;
  logic                          axi_wready;
  logic                          axi_bvalid;
  logic                          axi_arready;
  logic                          axi_rvalid;

  logic                          orders_init_done;
  logic                          levels_init_done;
  logic                          init_done;

  logic                          cmd_valid;
  logic                          cmd_ready;
  cmd_t                          cmd;

  op_t                           op;
  level_op_t                     level_op;
  logic                          result_valid;
  logic                          result_publish;
  book_t                         result_record;
  logic                          query_valid;
  query_t                        query;
  logic           [CREDIT_W-1:0] free;
  logic                          retire;
  logic                          published;

  intake_events_t                intake_events;
  orders_events_t                orders_events;
  levels_events_t                levels_events;

  // Reset synchronizer
  tmq_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Both sweeps must end before the first operation
  assign init_done = orders_init_done && levels_init_done;

  // Message intake
  tmq_book_intake #(
      .CFG  (CFG),
      .msg_t(msg_t)
  ) u_intake (
      .clk        (clk),
      .rst_ni     (rst_sync_n),
      .msg_valid_i(msg_valid_i),
      .msg_ready_o(msg_ready),
      .msg_i      (msg_i),
      .cmd_valid_i(cmd_valid),
      .cmd_ready_o(cmd_ready),
      .cmd_i      (cmd),
      .init_done_i(init_done),
      .free_i     (free),
      .retire_i   (retire),
      .op_o       (op),
      .events_o   (intake_events)
  );

  // Order table
  tmq_book_orders #(
      .CFG(CFG)
  ) u_orders (
      .clk        (clk),
      .rst_ni     (rst_sync_n),
      .op_i       (op),
      .level_op_o (level_op),
      .init_done_o(orders_init_done),
      .events_o   (orders_events)
  );

  // Level book
  tmq_book_levels #(
      .CFG   (CFG),
      .book_t(book_t)
  ) u_levels (
      .clk             (clk),
      .rst_ni          (rst_sync_n),
      .level_op_i      (level_op),
      .result_valid_o  (result_valid),
      .result_publish_o(result_publish),
      .result_record_o (result_record),
      .query_valid_o   (query_valid),
      .query_o         (query),
      .init_done_o     (levels_init_done),
      .events_o        (levels_events)
  );

  // Publisher and record FIFO
  tmq_book_publish #(
      .book_t(book_t)
  ) u_publish (
      .clk             (clk),
      .rst_ni          (rst_sync_n),
      .result_valid_i  (result_valid),
      .result_publish_i(result_publish),
      .result_record_i (result_record),
      .book_valid_o    (book_valid),
      .book_ready_i    (book_ready_i),
      .book_o          (book_o),
      .free_o          (free),
      .retire_o        (retire),
      .published_o     (published)
  );

  // Configuration port
  tmq_book_config #(
      .CFG(CFG)
  ) u_config (
      .clk            (clk),
      .rst_ni         (rst_sync_n),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (axi_awready),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awprot   (s_axi_awprot),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (axi_wready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_bvalid   (axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (axi_arready),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arprot   (s_axi_arprot),
      .s_axi_rvalid   (axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .cmd_valid_o    (cmd_valid),
      .cmd_ready_i    (cmd_ready),
      .cmd_o          (cmd),
      .query_valid_i  (query_valid),
      .query_i        (query),
      .init_done_i    (init_done),
      .intake_events_i(intake_events),
      .orders_events_i(orders_events),
      .levels_events_i(levels_events),
      .published_i    (published)
  );

  // Gate the handshakes with the reset level
  // A power-up with the reset already low has no edge to clear the flops in simulation, so the
  // port flops would show random values until the first clock.
  assign msg_ready_o   = msg_ready && rst_sync_n;
  assign book_valid_o  = book_valid && rst_sync_n;
  assign s_axi_awready = axi_awready && rst_sync_n;
  assign s_axi_wready  = axi_wready && rst_sync_n;
  assign s_axi_bvalid  = axi_bvalid && rst_sync_n;
  assign s_axi_arready = axi_arready && rst_sync_n;
  assign s_axi_rvalid  = axi_rvalid && rst_sync_n;

  // Message beat held until taken
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    msg_valid_i && !msg_ready_o |=> msg_valid_i && $stable(
      msg_i
  ))
  else $error("tmq_book_top: message beat changed before its handshake");

  // Record beat held until taken
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    book_valid_o && !book_ready_i |=> book_valid_o && $stable(
      book_o
  ))
  else $error("tmq_book_top: record beat changed before its handshake");

  // Ports closed until both sweeps have ended
  assert property (@(posedge clk) disable iff (!rst_sync_n) msg_ready_o |-> init_done)
  else $error("tmq_book_top: message port open during initialization");

  assert property (@(posedge clk) disable iff (!rst_sync_n) book_valid_o |-> init_done)
  else $error("tmq_book_top: record offered during initialization");

endmodule
