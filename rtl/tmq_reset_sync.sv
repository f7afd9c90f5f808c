// Reset synchronizer

module tmq_reset_sync (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] stages;

  // Assert at once, release after two edges
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stages <= '0;
    end else begin
      stages <= {stages[0], 1'b1};
    end
  end

  assign rst_no = stages[1];

endmodule
