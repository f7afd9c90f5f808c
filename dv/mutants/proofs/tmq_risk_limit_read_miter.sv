// Limit read enable miter

module tmq_risk_limit_read_miter
  import tmq_risk_pkg::*;
(
    input logic   clk,
    input logic   rst_ni,
    input event_t event_i
);

  localparam cfg_t CFG = '{instruments: 4, request_depth: 16, ack_depth: 16, fill_depth: 16};

  check_t check[2];
  logic   init_done[2];

  tmq_risk_limits #(
      .CFG(CFG)
  ) u_original (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .event_i    (event_i),
      .check_o    (check[0]),
      .init_done_o(init_done[0])
  );

  tmq_risk_limits_mutant #(
      .CFG(CFG)
  ) u_mutant (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .event_i    (event_i),
      .check_o    (check[1]),
      .init_done_o(init_done[1])
  );

  // Start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Issue no event before the sweep ends, as the gate's top holds them
  always_comb if (event_i.valid) assume (init_done[0]);

  // Track which check results belong to a valid request in range
  logic [2:0] request_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
    end else begin
      request_q <= {request_q[1:0], event_i.valid && event_i.kind == EVENT_REQUEST &&
          32'(event_i.instrument) < CFG.instruments};
    end
  end

  // Match the outputs that the commit reads
  always_comb begin
    if (started_q) begin
      assert (init_done[0] == init_done[1]);
      if (request_q[2]) begin
        assert (check[0] == check[1]);
      end
    end
  end

  // Relate the state: both copies write the same rows and differ only in when they read.
  // A row holds its start value until the sweep has written it.
  always_comb begin
    if (started_q) begin
      for (int row = 0; row < CFG.instruments; row++) begin
        if (!u_original.sweep_q || row < 32'(u_original.sweep_index_q)) begin
          assert (u_mutant.u_limit_ram.g_flops.mem[row] ==
                  u_original.u_limit_ram.g_flops.mem[row]);
        end
      end
      assert (u_original.init_done_q == !u_original.sweep_q);
      assert (u_mutant.sweep_q == u_original.sweep_q);
      assert (u_mutant.sweep_index_q == u_original.sweep_index_q);
      assert (u_mutant.credit_limit_q == u_original.credit_limit_q);
      assert (u_mutant.compare_credit_q == u_original.compare_credit_q);
      assert (u_mutant.compare_credit_value_q == u_original.compare_credit_value_q);
    end
  end

endmodule
