// Fill decode miter

module tmq_risk_fill_decode_miter
  import tmq_risk_pkg::*;
(
    input logic        clk,
    input logic        rst_ni,
    input logic        req_valid_i,
    input req_t        req_i,
    input logic        ack_valid_i,
    input ack_t        ack_i,
    input logic        fill_valid_i,
    input fill_t       fill_i,
    input logic        cmd_valid_i,
    input cmd_t        cmd_i,
    input logic        convert_valid_i,
    input req_t        convert_i,
    input logic  [1:0] request_free_i,
    input logic  [1:0] ack_free_i,
    input logic        fill_free_i,
    input logic        kill_i
);

  localparam cfg_t CFG = '{instruments: 2, request_depth: 2, ack_depth: 2, fill_depth: 2};
  localparam int unsigned ENTRIES = 8;
  localparam int unsigned ENTRY_CONVERT = 0;
  localparam int unsigned ENTRY_ACK = 1;
  localparam int unsigned ENTRY_FILL = 3;
  localparam int unsigned ENTRY_COMMAND = 5;
  localparam int unsigned ENTRY_REQUEST = 6;

  // Compare two events, ignoring the fields that a fill leaves unset
  function automatic logic same_event(event_t original, event_t mutant);
    event_t masked;
    masked = mutant;
    if (original.kind == EVENT_FILL) begin
      masked.request  = original.request;
      masked.price    = original.price;
      masked.quantity = original.quantity;
      masked.status   = original.status;
      masked.cmd      = original.cmd;
    end
    return masked == original;
  endfunction

  function automatic logic same_stage(tmq_risk_state_pkg::stage_event_t original,
                                      tmq_risk_state_pkg::stage_event_t mutant);
    tmq_risk_state_pkg::stage_event_t masked;
    masked = mutant;
    if (original.kind == EVENT_FILL) begin
      masked.request  = original.request;
      masked.price    = original.price;
      masked.quantity = original.quantity;
      masked.status   = original.status;
      masked.op       = original.op;
      masked.value    = original.value;
    end
    return masked == original;
  endfunction

  // Outputs of each chain, original first
  logic                                req_ready    [2];
  logic                                ack_ready    [2];
  logic                                fill_ready   [2];
  logic                                cmd_ready    [2];
  logic                                convert_ready[2];
  event_t                              issued       [2];
  check_t                              check        [2];
  logic                                limits_done  [2];
  logic                                state_done   [2];
  outcome_t                            outcome      [2];
  state_events_t                       events       [2];
  query_t                              query        [2];
  logic          [OPEN_NOTIONAL_W-1:0] open_notional[2];
  logic          [        TOKEN_W-1:0] tokens       [2];

  // Original intake, limits and state
  tmq_risk_intake #(
      .CFG(CFG)
  ) u_intake_original (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready[0]),
      .req_i          (req_i),
      .ack_valid_i    (ack_valid_i),
      .ack_ready_o    (ack_ready[0]),
      .ack_i          (ack_i),
      .fill_valid_i   (fill_valid_i),
      .fill_ready_o   (fill_ready[0]),
      .fill_i         (fill_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready[0]),
      .cmd_i          (cmd_i),
      .convert_valid_i(convert_valid_i),
      .convert_ready_o(convert_ready[0]),
      .convert_i      (convert_i),
      .init_done_i    (limits_done[0] && state_done[0]),
      .request_free_i (request_free_i),
      .ack_free_i     (ack_free_i),
      .fill_free_i    (fill_free_i),
      .event_o        (issued[0])
  );

  tmq_risk_limits #(
      .CFG(CFG)
  ) u_limits_original (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .event_i    (issued[0]),
      .check_o    (check[0]),
      .init_done_o(limits_done[0])
  );

  tmq_risk_state #(
      .CFG(CFG)
  ) u_state_original (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .event_i        (issued[0]),
      .check_i        (check[0]),
      .kill_i         (kill_i),
      .outcome_o      (outcome[0]),
      .events_o       (events[0]),
      .query_o        (query[0]),
      .open_notional_o(open_notional[0]),
      .tokens_o       (tokens[0]),
      .init_done_o    (state_done[0])
  );

  // Mutant intake with its own limits and state
  tmq_risk_intake_mutant #(
      .CFG(CFG)
  ) u_intake_mutant (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready[1]),
      .req_i          (req_i),
      .ack_valid_i    (ack_valid_i),
      .ack_ready_o    (ack_ready[1]),
      .ack_i          (ack_i),
      .fill_valid_i   (fill_valid_i),
      .fill_ready_o   (fill_ready[1]),
      .fill_i         (fill_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready[1]),
      .cmd_i          (cmd_i),
      .convert_valid_i(convert_valid_i),
      .convert_ready_o(convert_ready[1]),
      .convert_i      (convert_i),
      .init_done_i    (limits_done[1] && state_done[1]),
      .request_free_i (request_free_i),
      .ack_free_i     (ack_free_i),
      .fill_free_i    (fill_free_i),
      .event_o        (issued[1])
  );

  tmq_risk_limits #(
      .CFG(CFG)
  ) u_limits_mutant (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .event_i    (issued[1]),
      .check_o    (check[1]),
      .init_done_o(limits_done[1])
  );

  tmq_risk_state #(
      .CFG(CFG)
  ) u_state_mutant (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .event_i        (issued[1]),
      .check_i        (check[1]),
      .kill_i         (kill_i),
      .outcome_o      (outcome[1]),
      .events_o       (events[1]),
      .query_o        (query[1]),
      .open_notional_o(open_notional[1]),
      .tokens_o       (tokens[1]),
      .init_done_o    (state_done[1])
  );

  // Start in reset. Every other input is free, the reset included, because both chains get
  // the same ones and the output and configuration units see only what the chains give them.
  // The one exception is a kill conversion during the sweep, which the output unit never offers
  // because its FIFOs hold no passed request until the sweep has ended.
  logic started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (!(limits_done[0] && state_done[0])) assume (!convert_valid_i);
  end

  // Mark the RAM rows written since the start, which are the only ones both copies agree on
  logic [CFG.instruments-1:0] limit_written_q = '0;
  logic [CFG.instruments-1:0] state_written_q = '0;

  always_ff @(posedge clk) begin
    for (int row = 0; row < CFG.instruments; row++) begin
      if (u_limits_original.ram_we && 32'(u_limits_original.ram_waddr) == row) begin
        limit_written_q[row] <= 1'b1;
      end
      if (u_state_original.write_enable_q && 32'(u_state_original.write_index_q) == row) begin
        state_written_q[row] <= 1'b1;
      end
    end
  end

  // Mark the cycles after a fill was issued
  logic [0:0] fill_history_q = '0;

  always_ff @(posedge clk) begin
    fill_history_q[0] <= u_intake_original.event_q.valid &&
        u_intake_original.event_q.kind == EVENT_FILL;
  end

  // Give equal partial products for equal operands. The script cuts every partial product
  // register of both chains to a free value, so that the solver never has to show two
  // multipliers equal. The limits unit multiplies the event's own price and quantity, which
  // differ only for a fill, and the release unit's operands are equal whenever they are valid.
  always_comb begin
    if (!fill_history_q[0]) begin
      assume (u_limits_mutant.partial_low_low_q == u_limits_original.partial_low_low_q);
      assume (u_limits_mutant.partial_low_high_q == u_limits_original.partial_low_high_q);
      assume (u_limits_mutant.partial_high_low_q == u_limits_original.partial_high_low_q);
      assume (u_limits_mutant.partial_high_high_q == u_limits_original.partial_high_high_q);
    end
    if (u_state_original.u_release.partial_valid_q) begin
      assume (u_state_mutant.u_release.live_partial_q == u_state_original.u_release.live_partial_q);
      assume (u_state_mutant.u_release.flight_partial_q ==
              u_state_original.u_release.flight_partial_q);
    end
  end

  // Match every output that leaves the three units. An outcome is read only while it is valid,
  // and in an idle cycle its fields come from commit registers that are loaded only by events.
  always_comb begin
    if (started_q) begin
      assert (req_ready[0] == req_ready[1]);
      assert (ack_ready[0] == ack_ready[1]);
      assert (fill_ready[0] == fill_ready[1]);
      assert (cmd_ready[0] == cmd_ready[1]);
      assert (convert_ready[0] == convert_ready[1]);
      assert (limits_done[0] == limits_done[1]);
      assert (state_done[0] == state_done[1]);
      assert (outcome[0].valid == outcome[1].valid);
      if (outcome[0].valid) begin
        assert (outcome[0] == outcome[1]);
      end
      assert (events[0] == events[1]);
      assert (query[0] == query[1]);
      assert (open_notional[0] == open_notional[1]);
      assert (tokens[0] == tokens[1]);
    end
  end

  // Relate the two chains. Events and the registers that carry them agree except in the fields
  // that a fill leaves unset. The limit checks, the RAM read data and the commit's row and sums
  // are left to the induction depth, which spans the pipeline from the RAM read to the commit.
  always_comb begin
    if (started_q) begin
      assert (same_event(u_intake_original.event_q, u_intake_mutant.event_q));
      assert (u_intake_mutant.pending_q == u_intake_original.pending_q);
      assert (u_intake_mutant.older_q == u_intake_original.older_q);

      // Nothing enters the pipeline before both sweeps have ended
      if (!(limits_done[0] && state_done[0])) begin
        assert (u_intake_original.pending_q == '0);
        assert (!u_intake_original.event_q.valid);
        assert (!u_state_original.event_s2.valid);
        assert (!u_state_original.event_s3.valid);
        assert (!u_state_original.u_commit.event_b.valid);
      end

      // Pending entries stay in a strict order, so that a single entry is issued
      for (int i = 0; i < ENTRIES; i++) begin
        for (int j = 0; j < ENTRIES; j++) begin
          if (i != j && u_intake_original.pending_q[i] && u_intake_original.pending_q[j]) begin
            assert (u_intake_original.older_q[i][j] != u_intake_original.older_q[j][i]);
            for (int k = 0; k < ENTRIES; k++) begin
              if (u_intake_original.pending_q[k] && u_intake_original.older_q[i][j] &&
                  u_intake_original.older_q[j][k]) begin
                assert (u_intake_original.older_q[i][k]);
              end
            end
          end
        end
      end
      assert (u_intake_mutant.request_credit_q == u_intake_original.request_credit_q);
      assert (u_intake_mutant.ack_credit_q == u_intake_original.ack_credit_q);
      assert (u_intake_mutant.fill_credit_q == u_intake_original.fill_credit_q);
      assert (u_intake_mutant.req_ready_q == u_intake_original.req_ready_q);
      assert (u_intake_mutant.ack_ready_q == u_intake_original.ack_ready_q);
      assert (u_intake_mutant.fill_ready_q == u_intake_original.fill_ready_q);
      for (int i = 0; i < 2; i++) begin
        if (u_intake_original.pending_q[ENTRY_REQUEST+i]) begin
          assert (u_intake_mutant.req_entry[i] == u_intake_original.req_entry[i]);
        end
        if (u_intake_original.pending_q[ENTRY_ACK+i]) begin
          assert (u_intake_mutant.ack_entry[i] == u_intake_original.ack_entry[i]);
        end
        if (u_intake_original.pending_q[ENTRY_FILL+i]) begin
          assert (u_intake_mutant.fill_entry[i] == u_intake_original.fill_entry[i]);
        end
      end
      if (u_intake_original.pending_q[ENTRY_COMMAND]) begin
        assert (u_intake_mutant.cmd_entry == u_intake_original.cmd_entry);
      end
      if (u_intake_original.pending_q[ENTRY_CONVERT]) begin
        assert (u_intake_mutant.convert_entry == u_intake_original.convert_entry);
      end

      assert (u_limits_mutant.sweep_q == u_limits_original.sweep_q);
      assert (u_limits_mutant.sweep_index_q == u_limits_original.sweep_index_q);
      assert (u_limits_mutant.init_done_q == u_limits_original.init_done_q);
      assert (u_limits_mutant.credit_limit_q == u_limits_original.credit_limit_q);

      assert (u_state_mutant.sweep_active == u_state_original.sweep_active);
      assert (u_state_mutant.sweep_index == u_state_original.sweep_index);
      assert (u_state_mutant.init_done == u_state_original.init_done);
      assert (u_limits_original.init_done_q == !u_limits_original.sweep_q);
      for (int row = 0; row < CFG.instruments; row++) begin
        if (u_limits_original.init_done_q ||
            (u_limits_original.sweep_q && row < 32'(u_limits_original.sweep_index_q))) begin
          assert (limit_written_q[row]);
        end
      end

      assert (u_state_original.init_done == !u_state_original.sweep_active);
      if (u_state_original.sweep_active) begin
        assert (u_state_original.write_enable_q && !u_state_original.write_commit_q);
        assert (u_state_original.write_index_q == u_state_original.sweep_index);
      end
      for (int row = 0; row < CFG.instruments; row++) begin
        if (u_state_original.init_done ||
            (u_state_original.sweep_active && row < 32'(u_state_original.sweep_index))) begin
          assert (state_written_q[row]);
        end
      end
      assert (same_stage(u_state_original.event_s2, u_state_mutant.event_s2));
      assert (same_stage(u_state_original.event_s3, u_state_mutant.event_s3));
      assert (same_stage(u_state_original.u_commit.event_b, u_state_mutant.u_commit.event_b));
      assert (u_state_mutant.select_s3 == u_state_original.select_s3);
      assert (u_state_mutant.write_enable_q == u_state_original.write_enable_q);
      assert (u_state_mutant.write_commit_q == u_state_original.write_commit_q);
      assert (u_state_mutant.write_index_q == u_state_original.write_index_q);
      assert (u_state_mutant.write_row_q == u_state_original.write_row_q);
      assert (u_state_mutant.past_valid_q == u_state_original.past_valid_q);

      assert (u_state_mutant.u_release.operand_valid_q == u_state_original.u_release.operand_valid_q);
      assert (u_state_mutant.u_release.partial_valid_q == u_state_original.u_release.partial_valid_q);
      assert (u_state_mutant.u_release.product_valid_q == u_state_original.u_release.product_valid_q);
      assert (u_state_mutant.u_release.sum_valid_q == u_state_original.u_release.sum_valid_q);
      assert (u_state_mutant.u_release.g_pad.pad_valid_q ==
              u_state_original.u_release.g_pad.pad_valid_q);
      if (u_state_original.u_release.operand_valid_q) begin
        assert (u_state_mutant.u_release.live_price_q == u_state_original.u_release.live_price_q);
        assert (u_state_mutant.u_release.live_quantity_q ==
                u_state_original.u_release.live_quantity_q);
        assert (u_state_mutant.u_release.flight_price_q ==
                u_state_original.u_release.flight_price_q);
        assert (u_state_mutant.u_release.flight_quantity_q ==
                u_state_original.u_release.flight_quantity_q);
      end
      if (u_state_original.u_release.partial_valid_q) begin
        assert (u_state_mutant.u_release.flight_top_q == u_state_original.u_release.flight_top_q);
      end
      if (u_state_original.u_release.product_valid_q) begin
        assert (u_state_mutant.u_release.live_product_q ==
                u_state_original.u_release.live_product_q);
        assert (u_state_mutant.u_release.flight_product_q ==
                u_state_original.u_release.flight_product_q);
      end
      if (u_state_original.u_release.sum_valid_q) begin
        assert (u_state_mutant.u_release.release_q == u_state_original.u_release.release_q);
      end
      if (u_state_original.u_release.g_pad.pad_valid_q[0]) begin
        assert (u_state_mutant.u_release.g_pad.pad_value_q ==
                u_state_original.u_release.g_pad.pad_value_q);
      end
      assert (u_state_mutant.u_commit.query_q == u_state_original.u_commit.query_q);
      assert (u_state_mutant.u_release.open_notional_q ==
              u_state_original.u_release.open_notional_q);
      assert (u_state_mutant.u_bucket.tokens_q == u_state_original.u_bucket.tokens_q);
      assert (u_state_mutant.u_bucket.refill_q == u_state_original.u_bucket.refill_q);
      assert (u_state_mutant.u_bucket.burst_q == u_state_original.u_bucket.burst_q);
      assert (u_state_mutant.u_bucket.refill_less_q == u_state_original.u_bucket.refill_less_q);
      assert (u_state_mutant.u_bucket.keep_limit_q == u_state_original.u_bucket.keep_limit_q);
      assert (u_state_mutant.u_bucket.take_limit_q == u_state_original.u_bucket.take_limit_q);

      for (int row = 0; row < CFG.instruments; row++) begin
        if (limit_written_q[row]) begin
          assert (u_limits_mutant.u_limit_ram.g_flops.mem[row] ==
                  u_limits_original.u_limit_ram.g_flops.mem[row]);
        end
        if (state_written_q[row]) begin
          assert (u_state_mutant.u_state_ram.g_flops.mem[row] ==
                  u_state_original.u_state_ram.g_flops.mem[row]);
        end
      end
    end
  end

  // Show that a fill is issued whose unset fields differ between the two chains
  always_comb begin
    if (started_q) begin
      cover (issued[0].valid && issued[0].kind == EVENT_FILL && issued[0] != issued[1]);
    end
  end

endmodule
