// Gate-level control output check

module tmq_gl_check (
    input logic clk,
    input logic rst_ni,
    input logic book_ready,
    input logic fill_ready,
    input logic req_valid,
    input logic ack_ready,
    input logic awready,
    input logic wready,
    input logic bvalid,
    input logic arready,
    input logic rvalid
);

  logic [8:0] controls;
  int unsigned checked = 0;
  int unsigned unknown = 0;

  assign controls = {book_ready, fill_ready, req_valid, ack_ready, awready, wready, bvalid,
                     arready, rvalid};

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
    if (checked == 0) $error("gl_check: the design never left reset");
  end

endmodule

bind tmq_tb tmq_gl_check u_gl_check (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .book_ready(book_ready),
    .fill_ready(fill_ready),
    .req_valid (req_valid),
    .ack_ready (ack_ready),
    .awready   (awready),
    .wready    (wready),
    .bvalid    (bvalid),
    .arready   (arready),
    .rvalid    (rvalid)
);
