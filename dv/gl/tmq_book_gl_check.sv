// Builder gate-level control output check

module tmq_book_gl_check (
    input logic clk,
    input logic rst_ni,
    input logic msg_ready,
    input logic book_valid,
    input logic awready,
    input logic wready,
    input logic bvalid,
    input logic arready,
    input logic rvalid
);

  logic [6:0] controls;
  int unsigned checked = 0;
  int unsigned unknown = 0;

  assign controls = {msg_ready, book_valid, awready, wready, bvalid, arready, rvalid};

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
    if (checked == 0) $error("gl_check: the builder never left reset");
  end

endmodule

bind tmq_book_tb tmq_book_gl_check u_gl_check (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .msg_ready (msg_ready),
    .book_valid(book_valid),
    .awready   (awready),
    .wready    (wready),
    .bvalid    (bvalid),
    .arready   (arready),
    .rvalid    (rvalid)
);
