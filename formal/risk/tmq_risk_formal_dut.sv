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
    output event_t   issued_o,

    // Credits, entries and stages that the harnesses relate to their own bookkeeping
    output logic [7:0] request_credit_o,
    output logic [7:0] ack_credit_o,
    output logic [7:0] fill_credit_o,
    output logic [7:0] pending_o,
    output logic [7:0][7:0] older_o,
    output logic [2:0] ready_o,
    output tmq_risk_state_pkg::stage_event_t [2:0] stage_o,
    output req_t [1:0] intake_req_o,
    output ack_t [1:0] intake_ack_o,
    output fill_t [1:0] intake_fill_o,
    output req_t intake_convert_o,
    output cmd_t intake_cmd_o,
    output row_t [INSTRUMENTS-1:0] row_o,
    output logic row_write_o,
    output logic [7:0] row_write_index_o,
    output row_t row_write_data_o,
    output row_t commit_row_o,
    output logic commit_pass_o,
    output limit_t [INSTRUMENTS-1:0] limit_row_o,
    output logic state_sweep_o,
    output logic [7:0] state_sweep_index_o,
    output logic limits_sweep_o,
    output logic [7:0] limits_sweep_index_o,
    output logic [7:0] req_count_o,
    output logic [7:0] ack_count_o,
    output logic [7:0] fill_count_o,
    output logic [7:0] req_head_o,
    output logic [7:0] ack_head_o,
    output logic [7:0] fill_head_o,
    output logic [7:0] req_tail_o,
    output logic [7:0] ack_tail_o,
    output logic [7:0] fill_tail_o,
    output req_t [2**$clog2(REQUEST_DEPTH)-1:0] req_entry_o,
    output ack_t [2**$clog2(REQUEST_DEPTH+ACK_DEPTH)-1:0] ack_entry_o,
    output fill_t [2**$clog2(FILL_DEPTH)-1:0] fill_entry_o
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
  assign init_done_o = u_top.init_done;
  assign cmd_valid_o = u_top.cmd_valid;
  assign cmd_ready_o = u_top.cmd_ready;
  assign cmd_o = u_top.cmd;
  assign convert_valid_o = u_top.convert_valid;
  assign convert_ready_o = u_top.convert_ready;
  assign convert_o = u_top.convert_request;
  assign outcome_o = u_top.outcome;
  assign issued_o = u_top.issued;

  // Bring out the credit counters and the entries taken, issued and stored
  assign request_credit_o = 8'(u_top.u_intake.request_credit_q);
  assign ack_credit_o = 8'(u_top.u_intake.ack_credit_q);
  assign fill_credit_o = 8'(u_top.u_intake.fill_credit_q);
  assign pending_o = u_top.u_intake.pending_q;
  assign older_o = u_top.u_intake.older_q;
  assign ready_o = {
    u_top.u_intake.fill_ready_q, u_top.u_intake.ack_ready_q, u_top.u_intake.req_ready_q
  };
  assign stage_o = {u_top.u_state.u_commit.event_b, u_top.u_state.event_s3, u_top.u_state.event_s2};
  assign intake_req_o = u_top.u_intake.req_entry;
  assign intake_ack_o = u_top.u_intake.ack_entry;
  assign intake_fill_o = u_top.u_intake.fill_entry;
  assign intake_convert_o = u_top.u_intake.convert_entry;
  assign intake_cmd_o = u_top.u_intake.cmd_entry;
  assign row_write_o = u_top.u_state.write_enable_q;
  assign row_write_index_o = 8'(u_top.u_state.write_index_q);
  assign row_write_data_o = u_top.u_state.write_row_q;

  assign commit_row_o = u_top.u_state.u_commit.row_b;
  assign commit_pass_o = u_top.u_state.u_commit.pass;
  assign state_sweep_o = u_top.u_state.sweep_active;
  assign state_sweep_index_o = 8'(u_top.u_state.sweep_index);
  assign limits_sweep_o = u_top.u_limits.sweep_q;
  assign limits_sweep_index_o = 8'(u_top.u_limits.sweep_index_q);

  for (genvar n = 0; n < INSTRUMENTS; n++) begin : g_row
    assign row_o[n]       = u_top.u_state.u_state_ram.g_flops.mem[n];
    assign limit_row_o[n] = u_top.u_limits.u_limit_ram.g_flops.mem[n];
  end

  assign req_count_o  = 8'(u_top.u_output.u_request_fifo.count_q);
  assign ack_count_o  = 8'(u_top.u_output.u_ack_fifo.count_q);
  assign fill_count_o = 8'(u_top.u_output.u_fill_fifo.count_q);
  assign req_head_o   = 8'(u_top.u_output.u_request_fifo.g_flops.head_q);
  assign ack_head_o   = 8'(u_top.u_output.u_ack_fifo.g_flops.head_q);
  assign fill_head_o  = 8'(u_top.u_output.u_fill_fifo.g_flops.head_q);
  assign req_tail_o   = 8'(u_top.u_output.u_request_fifo.g_flops.tail_q);
  assign ack_tail_o   = 8'(u_top.u_output.u_ack_fifo.g_flops.tail_q);
  assign fill_tail_o  = 8'(u_top.u_output.u_fill_fifo.g_flops.tail_q);

  for (genvar n = 0; n < 2 ** $clog2(REQUEST_DEPTH); n++) begin : g_req_entry
    assign req_entry_o[n] = u_top.u_output.u_request_fifo.g_flops.entry[n];
  end

  for (genvar n = 0; n < 2 ** $clog2(REQUEST_DEPTH + ACK_DEPTH); n++) begin : g_ack_entry
    assign ack_entry_o[n] = u_top.u_output.u_ack_fifo.g_flops.entry[n];
  end

  for (genvar n = 0; n < 2 ** $clog2(FILL_DEPTH); n++) begin : g_fill_entry
    assign fill_entry_o[n] = u_top.u_output.u_fill_fifo.g_flops.entry[n];
  end

endmodule
