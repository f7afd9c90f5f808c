// Record validation and derivation

module tmq_config_derive
  import tmq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  record_t                        record_i,
    output logic                           busy_o,
    output logic                           done_o,
    output logic                           ok_o,
    output rule_e                          rule_o,
    output record_t                        record_o,
    output logic    [  BANDS-1:0][M_W-1:0] tick_m_o,
    output logic    [    M_W-1:0]          lot_m_o,
    output logic    [PRICE_W-1:0]          skew_factor_o,
    output logic    [PRICE_W-1:0]          widen_factor_o
);

  localparam int unsigned DIVIDEND_W = PRICE_W + FRAC_W;
  localparam int unsigned DIVISOR_W = PRICE_W;
  localparam int unsigned STEP_W = $clog2(DIVIDEND_W + 1);
  localparam int unsigned EDGES = BANDS - 1;
  localparam logic [QTY_W-1:0] HARD_LIMIT_MAX = {1'b0, {(QTY_W - 1) {1'b1}}};

  // 2^32 as a 33-bit dividend, left-aligned
  localparam logic [DIVIDEND_W-1:0] UNIT_DIVIDEND = {1'b1, {(DIVIDEND_W - 1) {1'b0}}};

  typedef enum logic [3:0] {
    JOB_GRID_0_LOW,
    JOB_GRID_0_HIGH,
    JOB_GRID_1_LOW,
    JOB_GRID_1_HIGH,
    JOB_GRID_2_LOW,
    JOB_GRID_2_HIGH,
    JOB_CHECK,
    JOB_TICK_0,
    JOB_TICK_1,
    JOB_TICK_2,
    JOB_TICK_3,
    JOB_LOT,
    JOB_SKEW,
    JOB_WIDEN
  } job_e;

  typedef enum logic [1:0] {
    DERIVE_IDLE,
    DERIVE_RULES,
    DERIVE_JOB,
    DERIVE_WAIT
  } state_e;

  state_e                               state_q;
  job_e                                 job_q;
  record_t                              record_q;
  logic                                 grid_bad_q;
  logic                                 done_q;
  logic                                 ok_q;
  rule_e                                rule_q;
  logic    [        BANDS-1:0][M_W-1:0] tick_m_q;
  logic    [          M_W-1:0]          lot_m_q;
  logic    [      PRICE_W-1:0]          skew_factor_q;
  logic    [      PRICE_W-1:0]          widen_factor_q;

  logic                                 band_count_bad;
  logic                                 tick_bad;
  logic                                 lot_bad;
  logic                                 edge_order_bad;
  logic                                 limits_bad;
  logic                                 hard_limit_bad;
  logic                                 mode_bad;
  logic                                 source_bad;
  rule_e                                early_rule;
  rule_e                                late_rule;

  logic    [$clog2(EDGES)-1:0]          grid_edge;
  logic    [      PRICE_W-1:0]          grid_value;
  logic    [$clog2(BANDS)-1:0]          grid_band;
  logic    [$clog2(BANDS)-1:0]          tick_band;
  logic                                 job_used;
  logic                                 divide_start;
  logic    [   DIVIDEND_W-1:0]          dividend;
  logic    [    DIVISOR_W-1:0]          divisor;
  logic    [       STEP_W-1:0]          steps;
  logic                                 divide_busy;
  logic                                 divide_done;
  logic    [   DIVIDEND_W-1:0]          quotient;
  logic    [    DIVISOR_W-1:0]          remainder;
  logic    [      PRICE_W-1:0]          saturated_quotient;

  // Rule checks on the latched record
  always_comb begin
    band_count_bad = record_q.band_count == '0 || 32'(record_q.band_count) > BANDS;
    tick_bad = 1'b0;
    for (int band = 0; band < BANDS; band++) begin
      if (32'(band) < 32'(record_q.band_count) && record_q.tick[band] == '0) begin
        tick_bad = 1'b1;
      end
    end
    lot_bad = record_q.lot == '0;
    edge_order_bad = 1'b0;
    for (int edge_index = 1; edge_index < EDGES; edge_index++) begin
      if (32'(edge_index) + 2 <= 32'(record_q.band_count) &&
          record_q.band_edge[edge_index] <= record_q.band_edge[edge_index-1]) begin
        edge_order_bad = 1'b1;
      end
    end
    limits_bad = record_q.soft_limit > record_q.hard_limit;
    hard_limit_bad = record_q.hard_limit == '0 || record_q.hard_limit > HARD_LIMIT_MAX;
    mode_bad = record_q.mode > MODE_REDUCE_ONLY;
    source_bad = record_q.source > SOURCE_MICRO3;
  end

  // Pick the first failing rule of each group
  always_comb begin
    if (band_count_bad) begin
      early_rule = RULE_BAND_COUNT;
    end else if (tick_bad) begin
      early_rule = RULE_TICK;
    end else if (lot_bad) begin
      early_rule = RULE_LOT;
    end else if (edge_order_bad) begin
      early_rule = RULE_EDGE_ORDER;
    end else begin
      early_rule = RULE_NONE;
    end

    if (limits_bad) begin
      late_rule = RULE_LIMITS;
    end else if (hard_limit_bad) begin
      late_rule = RULE_HARD_LIMIT;
    end else if (mode_bad) begin
      late_rule = RULE_MODE;
    end else if (source_bad) begin
      late_rule = RULE_SOURCE;
    end else begin
      late_rule = RULE_NONE;
    end
  end

  // Decode the job into divider operands
  assign grid_edge = job_q[2:1];
  assign grid_band = job_q[2:1] + {1'b0, job_q[0]};
  assign tick_band = 2'(job_q - JOB_TICK_0);

  // Select the edge by case, so that no index can pass the last edge
  always_comb begin
    case (grid_edge)
      2'd0: grid_value = record_q.band_edge[0];
      2'd1: grid_value = record_q.band_edge[1];
      default: grid_value = record_q.band_edge[EDGES-1];
    endcase
  end

  always_comb begin
    job_used = 1'b0;
    dividend = UNIT_DIVIDEND;
    divisor  = record_q.lot;
    steps    = STEP_W'(PRICE_W + 1);
    case (job_q)
      JOB_GRID_0_LOW, JOB_GRID_0_HIGH, JOB_GRID_1_LOW,
      JOB_GRID_1_HIGH, JOB_GRID_2_LOW, JOB_GRID_2_HIGH: begin
        job_used = 32'(grid_edge) + 2 <= 32'(record_q.band_count);
        dividend = {grid_value, {FRAC_W{1'b0}}};
        divisor  = record_q.tick[grid_band];
        steps    = STEP_W'(PRICE_W);
      end
      JOB_TICK_0, JOB_TICK_1, JOB_TICK_2, JOB_TICK_3: begin
        job_used = 32'(tick_band) < 32'(record_q.band_count);
        divisor  = record_q.tick[tick_band];
      end
      JOB_LOT: begin
        job_used = 1'b1;
      end
      JOB_SKEW: begin
        job_used = 1'b1;
        dividend = {record_q.skew, {FRAC_W{1'b0}}};
        divisor  = record_q.hard_limit;
        steps    = STEP_W'(DIVIDEND_W);
      end
      JOB_WIDEN: begin
        job_used = 1'b1;
        dividend = {record_q.widen, {FRAC_W{1'b0}}};
        divisor  = record_q.hard_limit;
        steps    = STEP_W'(DIVIDEND_W);
      end
      default: begin
        job_used = 1'b0;
      end
    endcase
  end

  assign divide_start = state_q == DERIVE_JOB && job_q != JOB_CHECK && job_used;

  // Shift-and-subtract divider
  tmq_config_divider #(
      .CFG       (CFG),
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W)
  ) u_divider (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .start_i    (divide_start),
      .dividend_i (dividend),
      .divisor_i  (divisor),
      .steps_i    (steps),
      .busy_o     (divide_busy),
      .done_o     (divide_done),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  // Saturate factors at 2^32-1
  assign saturated_quotient = quotient[DIVIDEND_W-1:PRICE_W] != '0 ? '1 : quotient[PRICE_W-1:0];

  // Job sequencer
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= DERIVE_IDLE;
      job_q          <= JOB_GRID_0_LOW;
      record_q       <= '0;
      grid_bad_q     <= 1'b0;
      done_q         <= 1'b0;
      ok_q           <= 1'b0;
      rule_q         <= RULE_NONE;
      tick_m_q       <= '0;
      lot_m_q        <= '0;
      skew_factor_q  <= '0;
      widen_factor_q <= '0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        DERIVE_IDLE: begin
          if (start_i) begin
            state_q        <= DERIVE_RULES;
            job_q          <= JOB_GRID_0_LOW;
            record_q       <= record_i;
            grid_bad_q     <= 1'b0;
            ok_q           <= 1'b0;
            rule_q         <= RULE_NONE;
            tick_m_q       <= '0;
            lot_m_q        <= '0;
            skew_factor_q  <= '0;
            widen_factor_q <= '0;
          end
        end

        DERIVE_RULES: begin
          if (early_rule != RULE_NONE) begin
            state_q <= DERIVE_IDLE;
            done_q  <= 1'b1;
            rule_q  <= early_rule;
          end else begin
            state_q <= DERIVE_JOB;
          end
        end

        DERIVE_JOB: begin
          if (job_q == JOB_CHECK) begin
            if (grid_bad_q || late_rule != RULE_NONE) begin
              state_q <= DERIVE_IDLE;
              done_q  <= 1'b1;
              rule_q  <= grid_bad_q ? RULE_EDGE_GRID : late_rule;
            end else begin
              job_q <= job_e'(job_q + 1'b1);
            end
          end else if (job_used) begin
            state_q <= DERIVE_WAIT;
          end else begin
            job_q <= job_e'(job_q + 1'b1);
          end
        end

        DERIVE_WAIT: begin
          if (divide_done) begin
            case (job_q)
              JOB_TICK_0, JOB_TICK_1, JOB_TICK_2, JOB_TICK_3: begin
                tick_m_q[tick_band] <= quotient[M_W-1:0];
              end
              JOB_LOT: begin
                lot_m_q <= quotient[M_W-1:0];
              end
              JOB_SKEW: begin
                skew_factor_q <= saturated_quotient;
              end
              JOB_WIDEN: begin
                widen_factor_q <= saturated_quotient;
              end
              default: begin
                grid_bad_q <= grid_bad_q || remainder != '0;
              end
            endcase

            if (job_q == JOB_WIDEN) begin
              state_q <= DERIVE_IDLE;
              done_q  <= 1'b1;
              ok_q    <= 1'b1;
            end else begin
              state_q <= DERIVE_JOB;
              job_q   <= job_e'(job_q + 1'b1);
            end
          end
        end

        default: begin
          state_q <= DERIVE_IDLE;
        end
      endcase
    end
  end

  assign busy_o = state_q != DERIVE_IDLE;
  assign done_o = done_q;
  assign ok_o = ok_q;
  assign rule_o = rule_q;
  assign record_o = record_q;
  assign tick_m_o = tick_m_q;
  assign lot_m_o = lot_m_q;
  assign skew_factor_o = skew_factor_q;
  assign widen_factor_o = widen_factor_q;

  // Sequencer invariants
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> state_q == DERIVE_IDLE)
  else $error("tmq_config_derive: start while busy");

  assert property (@(posedge clk) disable iff (!rst_ni)
    state_q == DERIVE_WAIT |-> divide_busy || divide_done)
  else $error("tmq_config_derive: waiting on an idle divider");

  assert property (@(posedge clk) disable iff (!rst_ni) done_o |-> ok_o == (rule_o == RULE_NONE))
  else $error("tmq_config_derive: result and rule code disagree");

endmodule
