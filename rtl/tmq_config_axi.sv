// AXI4-Lite register slave

module tmq_config_axi
  import tmq_pkg::*;
#(
    // Taken for uniformity with the other unit modules, no size here depends on it
    // verilator lint_off UNUSEDPARAM
    parameter cfg_t CFG = CFG_DEFAULT,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
) (
    input  logic              clk,
    input  logic              rst_ni,
    input  logic              enable_i,
    input  logic              s_axi_awvalid,
    output logic              s_axi_awready,
    input  logic [ADDR_W-1:0] s_axi_awaddr,
    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    input  logic [DATA_W-1:0] s_axi_wdata,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready,
    output logic [       1:0] s_axi_bresp,
    input  logic              s_axi_arvalid,
    output logic              s_axi_arready,
    input  logic [ADDR_W-1:0] s_axi_araddr,
    output logic              s_axi_rvalid,
    input  logic              s_axi_rready,
    output logic [DATA_W-1:0] s_axi_rdata,
    output logic [       1:0] s_axi_rresp,
    output logic              write_o,
    output logic [ADDR_W-1:0] write_addr_o,
    output logic [DATA_W-1:0] write_data_o,
    input  logic              write_error_i,
    output logic              read_o,
    output logic [ADDR_W-1:0] read_addr_o,
    input  logic [DATA_W-1:0] read_data_i,
    input  logic              read_error_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic              bvalid_q;
  logic [       1:0] bresp_q;
  logic              rvalid_q;
  logic [DATA_W-1:0] rdata_q;
  logic [       1:0] rresp_q;
  logic              write_ready_q;
  logic              read_ready;

  // Raise both readies together, one cycle after address and data are both valid.
  // Registering them keeps the port free of a combinational valid-to-ready path.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ready_q <= 1'b0;
    end else begin
      write_ready_q <= enable_i && !bvalid_q && !write_ready_q && s_axi_awvalid && s_axi_wvalid;
    end
  end

  assign read_ready = enable_i && !rvalid_q;

  assign s_axi_awready = write_ready_q;
  assign s_axi_wready = write_ready_q;
  assign s_axi_arready = read_ready;

  assign write_o = write_ready_q && s_axi_awvalid && s_axi_wvalid;
  assign write_addr_o = s_axi_awaddr;
  assign write_data_o = s_axi_wdata;
  assign read_o = read_ready && s_axi_arvalid;
  assign read_addr_o = s_axi_araddr;

  // Write response
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RESP_OKAY;
    end else if (write_o) begin
      bvalid_q <= 1'b1;
      bresp_q  <= write_error_i ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axi_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  // Read response
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      rdata_q  <= '0;
      rresp_q  <= RESP_OKAY;
    end else if (read_o) begin
      rvalid_q <= 1'b1;
      rdata_q  <= read_data_i;
      rresp_q  <= read_error_i ? RESP_SLVERR : RESP_OKAY;
    end else if (s_axi_rready) begin
      rvalid_q <= 1'b0;
    end
  end

  assign s_axi_bvalid = bvalid_q;
  assign s_axi_bresp  = bresp_q;
  assign s_axi_rvalid = rvalid_q;
  assign s_axi_rdata  = rdata_q;
  assign s_axi_rresp  = rresp_q;

  // Handshake rules
  assert property (@(posedge clk) disable iff (!rst_ni) s_axi_awready == s_axi_wready)
  else $error("tmq_config_axi: address and data ready differ");

  assert property (@(posedge clk) disable iff (!rst_ni) s_axi_awready || s_axi_arready |-> enable_i)
  else $error("tmq_config_axi: ready before initialization ends");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ))
  else $error("tmq_config_axi: write response dropped or changed before bready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ))
  else $error("tmq_config_axi: read response dropped or changed before rready");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_awready |-> s_axi_awvalid && s_axi_wvalid)
  else $error("tmq_config_axi: address or data withdrawn before the handshake");

  assert property (@(posedge clk) disable iff (!rst_ni) write_o |=> s_axi_bvalid)
  else $error("tmq_config_axi: write without response");

  assert property (@(posedge clk) disable iff (!rst_ni) read_o |=> s_axi_rvalid)
  else $error("tmq_config_axi: read without response");

endmodule
