// Gate wrapper for the proof harnesses

// Yosys reads this wrapper first, with the gate's own assertions ignored, because read_slang
// refuses their implications. Each harness then instantiates it as an elaborated module.

module tmq_risk_formal_dut
  import tmq_risk_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned REQUEST_DEPTH = 2,
    parameter int unsigned ACK_DEPTH = 2,
    parameter int unsigned FILL_DEPTH = 2
) (
    input  logic     clk,
    input  logic     rst_ni,
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  req_t     req_i,
    output logic     req_valid_o,
    input  logic     req_ready_i,
    output req_t     req_o,
    input  logic     ack_valid_i,
    output logic     ack_ready_o,
    input  ack_t     ack_i,
    output logic     ack_valid_o,
    input  logic     ack_ready_i,
    output ack_t     ack_o,
    input  logic     fill_valid_i,
    output logic     fill_ready_o,
    input  fill_t    fill_i,
    output logic     fill_valid_o,
    input  logic     fill_ready_i,
    output fill_t    fill_o,
    input  logic     kill_i,
    output logic     init_done_o,
    output logic     cmd_valid_o,
    output logic     cmd_ready_o,
    output cmd_t     cmd_o,
    output logic     convert_valid_o,
    output logic     convert_ready_o,
    output req_t     convert_o,
    output outcome_t outcome_o,
    output event_t   issued_o
);

  localparam cfg_t FORMAL_CFG = '{
      instruments: INSTRUMENTS,
      request_depth: REQUEST_DEPTH,
      ack_depth: ACK_DEPTH,
      fill_depth: FILL_DEPTH
  };

  // Unused configuration port outputs
  /* verilator lint_off UNUSEDSIGNAL */
  logic        axi_awready;
  logic        axi_wready;
  logic        axi_bvalid;
  logic [ 1:0] axi_bresp;
  logic        axi_arready;
  logic        axi_rvalid;
  logic [31:0] axi_rdata;
  logic [ 1:0] axi_rresp;
  /* verilator lint_on UNUSEDSIGNAL */

  // The script cuts the configuration unit's command and kill outputs, so the harness drives
  // commands straight into intake and the AXI port stays idle
  tmq_risk_top #(
      .CFG(FORMAL_CFG)
  ) u_top (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req_i),
      .req_valid_o  (req_valid_o),
      .req_ready_i  (req_ready_i),
      .req_o        (req_o),
      .ack_valid_i  (ack_valid_i),
      .ack_ready_o  (ack_ready_o),
      .ack_i        (ack_i),
      .ack_valid_o  (ack_valid_o),
      .ack_ready_i  (ack_ready_i),
      .ack_o        (ack_o),
      .fill_valid_i (fill_valid_i),
      .fill_ready_o (fill_ready_o),
      .fill_i       (fill_i),
      .fill_valid_o (fill_valid_o),
      .fill_ready_i (fill_ready_i),
      .fill_o       (fill_o),
      .kill_i       (kill_i),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(axi_awready),
      .s_axi_awaddr ('0),
      .s_axi_awprot ('0),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (axi_wready),
      .s_axi_wdata  ('0),
      .s_axi_wstrb  ('0),
      .s_axi_bvalid (axi_bvalid),
      .s_axi_bready (1'b1),
      .s_axi_bresp  (axi_bresp),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(axi_arready),
      .s_axi_araddr ('0),
      .s_axi_arprot ('0),
      .s_axi_rvalid (axi_rvalid),
      .s_axi_rready (1'b1),
      .s_axi_rdata  (axi_rdata),
      .s_axi_rresp  (axi_rresp)
  );

  // Bring out the command, conversion and outcome interfaces of the top
  assign init_done_o     = u_top.init_done;
  assign cmd_valid_o     = u_top.cmd_valid;
  assign cmd_ready_o     = u_top.cmd_ready;
  assign cmd_o           = u_top.cmd;
  assign convert_valid_o = u_top.convert_valid;
  assign convert_ready_o = u_top.convert_ready;
  assign convert_o       = u_top.convert_request;
  assign outcome_o       = u_top.outcome;
  assign issued_o        = u_top.issued;

endmodule
