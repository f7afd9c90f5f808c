// Risk gate netlist control output check

module tmq_risk_gl_check (
    input logic clk,
    input logic rst_ni,
    input logic req_ready,
    input logic req_valid,
    input logic ack_ready,
    input logic ack_valid,
    input logic fill_ready,
    input logic fill_valid,
    input logic awready,
    input logic wready,
    input logic bvalid,
    input logic arready,
    input logic rvalid
);

  logic [10:0] controls;
  int unsigned checked = 0;
  int unsigned unknown = 0;

  assign controls = {
    req_ready, req_valid, ack_ready, ack_valid, fill_ready, fill_valid, awready, wready, bvalid,
    arready, rvalid
  };

  // Check every control output at each edge out of reset
  always @(posedge clk) begin
    if (rst_ni === 1'b1) begin
      if (checked == 0) $display("gl_check: first edge out of reset, controls %b", controls);
      checked++;
      if ($isunknown(controls)) begin
        unknown++;
        $error("gl_check: control output unknown out of reset: %b", controls);
      end
    end
  end

  final begin
    $display("gl_check: %0d edges out of reset checked, %0d with an unknown control output",
             checked, unknown);
    if (checked == 0) $error("gl_check: the gate never left reset");
  end

endmodule

// Bind to the ports of the netlist's top, which keeps the port names of the RTL
bind tmq_risk_top tmq_risk_gl_check u_gl_check (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .req_ready (req_ready_o),
    .req_valid (req_valid_o),
    .ack_ready (ack_ready_o),
    .ack_valid (ack_valid_o),
    .fill_ready(fill_ready_o),
    .fill_valid(fill_valid_o),
    .awready   (s_axi_awready),
    .wready    (s_axi_wready),
    .bvalid    (s_axi_bvalid),
    .arready   (s_axi_arready),
    .rvalid    (s_axi_rvalid)
);
