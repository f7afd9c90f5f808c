// Stamp direction miter of the request queues

module tmq_output_stamp_miter
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
(
    input logic clk,
    input logic rst_ni,
    input logic kill_i,
    input logic [1:0] direct_push_i,
    input req_t [1:0] direct_req_i,
    input logic [1:0] release_push_i,
    input req_t [1:0] release_req_i,
    input logic req_ready_i
);

  localparam int unsigned DQ_W = $clog2(DIRECT_DEPTH);
  localparam int unsigned RQ_W = $clog2(RELEASE_DEPTH);

  logic [DQ_W:0] direct_count[2];
  logic          slack[2];
  logic          guard[2];
  logic [RQ_W:0] release_count[2];
  side_mark_t    withdraw[2];
  side_mark_t    sent[2];
  logic          empty[2];
  logic          req_valid[2];
  req_t          req[2];

  tmq_decision_output u_original (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .kill_i         (kill_i),
      .direct_push_i  (direct_push_i),
      .direct_req_i   (direct_req_i),
      .release_push_i (release_push_i),
      .release_req_i  (release_req_i),
      .direct_count_o (direct_count[0]),
      .slack_o        (slack[0]),
      .guard_o        (guard[0]),
      .release_count_o(release_count[0]),
      .withdraw_o     (withdraw[0]),
      .sent_o         (sent[0]),
      .empty_o        (empty[0]),
      .req_valid_o    (req_valid[0]),
      .req_ready_i    (req_ready_i),
      .req_o          (req[0])
  );

  tmq_decision_output_mutant u_mutant (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .kill_i         (kill_i),
      .direct_push_i  (direct_push_i),
      .direct_req_i   (direct_req_i),
      .release_push_i (release_push_i),
      .release_req_i  (release_req_i),
      .direct_count_o (direct_count[1]),
      .slack_o        (slack[1]),
      .guard_o        (guard[1]),
      .release_count_o(release_count[1]),
      .withdraw_o     (withdraw[1]),
      .sent_o         (sent[1]),
      .empty_o        (empty[1]),
      .req_valid_o    (req_valid[1]),
      .req_ready_i    (req_ready_i),
      .req_o          (req[1])
  );

  // Start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // Match every output
  always_comb begin
    if (started_q) begin
      assert (direct_count[0] == direct_count[1]);
      assert (slack[0] == slack[1]);
      assert (guard[0] == guard[1]);
      assert (release_count[0] == release_count[1]);
      assert (withdraw[0] == withdraw[1]);
      assert (sent[0] == sent[1]);
      assert (empty[0] == empty[1]);
      assert (req_valid[0] == req_valid[1]);
      assert (req[0] == req[1]);
    end
  end

  // Relate the state: the mutant's stamps are the negated originals, all else is equal
  always_comb begin
    if (started_q) begin
      assert (u_mutant.stamp_q == -u_original.stamp_q);
      assert (u_mutant.direct_q == u_original.direct_q);
      assert (u_mutant.direct_head_q == u_original.direct_head_q);
      assert (u_mutant.direct_count_q == u_original.direct_count_q);
      assert (u_mutant.release_head_q == u_original.release_head_q);
      assert (u_mutant.release_count_q == u_original.release_count_q);
      assert (u_mutant.port_valid_q == u_original.port_valid_q);
      assert (u_mutant.port_q == u_original.port_q);
      for (int entry = 0; entry < RELEASE_DEPTH; entry++) begin
        assert (u_mutant.release_q[entry].request == u_original.release_q[entry].request);
        assert (u_mutant.release_q[entry].aged == u_original.release_q[entry].aged);
        assert (u_mutant.release_q[entry].stamp == -u_original.release_q[entry].stamp);
      end
    end
  end

endmodule
