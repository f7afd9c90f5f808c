// Tamarack-MMQG pre-trade risk gate

module tmq_risk_top
  import tmq_risk_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type req_t = tmq_risk_pkg::req_t,
    parameter type ack_t = tmq_risk_pkg::ack_t,
    parameter type fill_t = tmq_risk_pkg::fill_t
) (
    input logic clk,
    input logic rst_ni,

    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,

    output logic req_valid_o,
    input  logic req_ready_i,
    output req_t req_o,

    input  logic ack_valid_i,
    output logic ack_ready_o,
    input  ack_t ack_i,

    output logic ack_valid_o,
    input  logic ack_ready_i,
    output ack_t ack_o,

    input  logic  fill_valid_i,
    output logic  fill_ready_o,
    input  fill_t fill_i,

    output logic  fill_valid_o,
    input  logic  fill_ready_i,
    output fill_t fill_o,

    input logic kill_i,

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

  logic                               rst_sync_n;

  logic                               req_ready;
  logic                               ack_ready;
  logic                               fill_ready;
  logic                               req_valid;
  logic                               ack_valid;
  logic                               fill_valid;
  logic                               axi_awready;
  logic                               axi_wready;
  logic                               axi_bvalid;
  logic                               axi_arready;
  logic                               axi_rvalid;

  logic                               limits_init_done;
  logic                               state_init_done;
  logic                               init_done;

  logic                               kill_register;
  logic                               kill_seen;

  logic                               cmd_valid;
  logic                               cmd_ready;
  cmd_t                               cmd;

  logic                               convert_valid;
  logic                               convert_ready;
  req_t                               convert_request;

  logic                 [        1:0] request_free;
  logic                 [        1:0] ack_free;
  logic                               fill_free;

  event_t                             issued;
  check_t                             check;
  outcome_t                           outcome;
  state_events_t                      state_events;
  query_t                             query;
  logic                 [OPEN_NOTIONAL_W-1:0] open_notional;
  logic                 [    TOKEN_W-1:0] tokens;

  // Reset synchronizer
  tmq_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Both sweeps must end before the first event
  assign init_done = limits_init_done && state_init_done;

  // Register the kill once for the commit and the request FIFO head
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      kill_seen <= 1'b0;
    end else begin
      kill_seen <= kill_i || kill_register;
    end
  end

  // Input registers, issue order and decode
  tmq_risk_intake #(
      .CFG   (CFG),
      .req_t (req_t),
      .ack_t (ack_t),
      .fill_t(fill_t)
  ) u_intake (
      .clk             (clk),
      .rst_ni          (rst_sync_n),
      .req_valid_i     (req_valid_i),
      .req_ready_o     (req_ready),
      .req_i           (req_i),
      .ack_valid_i     (ack_valid_i),
      .ack_ready_o     (ack_ready),
      .ack_i           (ack_i),
      .fill_valid_i    (fill_valid_i),
      .fill_ready_o    (fill_ready),
      .fill_i          (fill_i),
      .cmd_valid_i     (cmd_valid),
      .cmd_ready_o     (cmd_ready),
      .cmd_i           (cmd),
      .convert_valid_i (convert_valid),
      .convert_ready_o (convert_ready),
      .convert_i       (convert_request),
      .init_done_i     (init_done),
      .request_free_i  (request_free),
      .ack_free_i      (ack_free),
      .fill_free_i     (fill_free),
      .event_o         (issued)
  );

  // Limit records and the stateless checks
  tmq_risk_limits #(
      .CFG(CFG)
  ) u_limits (
      .clk        (clk),
      .rst_ni     (rst_sync_n),
      .event_i    (issued),
      .check_o    (check),
      .init_done_o(limits_init_done)
  );

  // Per-instrument state, commit, open notional and rate bucket
  tmq_risk_state #(
      .CFG(CFG)
  ) u_state (
      .clk            (clk),
      .rst_ni         (rst_sync_n),
      .event_i        (issued),
      .check_i        (check),
      .kill_i         (kill_seen),
      .outcome_o      (outcome),
      .events_o       (state_events),
      .query_o        (query),
      .open_notional_o(open_notional),
      .tokens_o       (tokens),
      .init_done_o    (state_init_done)
  );

  // Output FIFOs, rejects and kill conversion
  tmq_risk_output #(
      .CFG   (CFG),
      .req_t (req_t),
      .ack_t (ack_t),
      .fill_t(fill_t)
  ) u_output (
      .clk            (clk),
      .rst_ni         (rst_sync_n),
      .outcome_i      (outcome),
      .kill_i         (kill_seen),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready_i),
      .req_o          (req_o),
      .ack_valid_o    (ack_valid),
      .ack_ready_i    (ack_ready_i),
      .ack_o          (ack_o),
      .fill_valid_o   (fill_valid),
      .fill_ready_i   (fill_ready_i),
      .fill_o         (fill_o),
      .convert_valid_o(convert_valid),
      .convert_ready_i(convert_ready),
      .convert_o      (convert_request),
      .request_free_o (request_free),
      .ack_free_o     (ack_free),
      .fill_free_o    (fill_free)
  );

  // Configuration port
  tmq_risk_config #(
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
      .kill_o         (kill_register),
      .kill_seen_i    (kill_seen),
      .cmd_valid_o    (cmd_valid),
      .cmd_ready_i    (cmd_ready),
      .cmd_o          (cmd),
      .init_done_i    (init_done),
      .events_i       (state_events),
      .query_i        (query),
      .open_notional_i(open_notional),
      .tokens_i       (tokens)
  );

  // Gate the handshakes with the reset level
  // A power-up with the reset already low has no edge to clear the flops in simulation, so the
  // port flops would show random values until the first clock.
  assign req_ready_o   = req_ready && rst_sync_n;
  assign ack_ready_o   = ack_ready && rst_sync_n;
  assign fill_ready_o  = fill_ready && rst_sync_n;
  assign req_valid_o   = req_valid && rst_sync_n;
  assign ack_valid_o   = ack_valid && rst_sync_n;
  assign fill_valid_o  = fill_valid && rst_sync_n;
  assign s_axi_awready = axi_awready && rst_sync_n;
  assign s_axi_wready  = axi_wready && rst_sync_n;
  assign s_axi_bvalid  = axi_bvalid && rst_sync_n;
  assign s_axi_arready = axi_arready && rst_sync_n;
  assign s_axi_rvalid  = axi_rvalid && rst_sync_n;

  // Input beats held until taken
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
  else $error("tmq_risk_top: request beat changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_sync_n)
    ack_valid_i && !ack_ready_o |=> ack_valid_i && $stable(ack_i))
  else $error("tmq_risk_top: ack beat changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_sync_n)
    fill_valid_i && !fill_ready_o |=> fill_valid_i && $stable(fill_i))
  else $error("tmq_risk_top: fill beat changed before its handshake");

  // Output beats held until taken
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  else $error("tmq_risk_top: request beat withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_sync_n)
    ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(ack_o))
  else $error("tmq_risk_top: ack beat withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_sync_n)
    fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(fill_o))
  else $error("tmq_risk_top: fill beat withdrawn or changed before its handshake");

  // Ports closed until both sweeps have ended
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    req_ready_o || ack_ready_o || fill_ready_o |-> init_done)
  else $error("tmq_risk_top: input port open during initialization");

  assert property (@(posedge clk) disable iff (!rst_sync_n)
    req_valid_o || ack_valid_o || fill_valid_o |-> init_done)
  else $error("tmq_risk_top: output beat offered during initialization");

endmodule
