// Configuration and commit

module tmq_config
  import tmq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input  logic                              clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input  logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                              init_active_i,
    input  logic        [         INIT_W-1:0] init_index_i,
    input  logic                              s_axi_awvalid,
    output logic                              s_axi_awready,
    input  logic        [               11:0] s_axi_awaddr,
    input  logic        [                2:0] s_axi_awprot,
    input  logic                              s_axi_wvalid,
    output logic                              s_axi_wready,
    input  logic        [               31:0] s_axi_wdata,
    input  logic        [                3:0] s_axi_wstrb,
    output logic                              s_axi_bvalid,
    input  logic                              s_axi_bready,
    output logic        [                1:0] s_axi_bresp,
    input  logic                              s_axi_arvalid,
    output logic                              s_axi_arready,
    input  logic        [               11:0] s_axi_araddr,
    input  logic        [                2:0] s_axi_arprot,
    output logic                              s_axi_rvalid,
    input  logic                              s_axi_rready,
    output logic        [               31:0] s_axi_rdata,
    output logic        [                1:0] s_axi_rresp,
    output logic        [CFG.instruments-1:0] bank_select_o,
    output logic        [          GEN_W-1:0] generation_o,
    output logic                              kill_o,
    input  logic                              kill_draining_i,
    output logic        [               15:0] global_depth_o,
    output logic        [                8:0] global_rate_o,
    input  logic                              fv_slice_read_i,
    input  logic        [          INSTR_W:0] fv_slice_addr_i,
    output fv_slice_t                         fv_slice_o,
    input  logic                              inv_slice_read_i,
    input  logic        [          INSTR_W:0] inv_slice_addr_i,
    output inv_slice_t                        inv_slice_o,
    input  logic                              cons_slice_read_i,
    input  logic        [          INSTR_W:0] cons_slice_addr_i,
    output cons_slice_t                       cons_slice_o,
    input  logic                              dec_slice_read_i,
    input  logic        [          INSTR_W:0] dec_slice_addr_i,
    output dec_slice_t                        dec_slice_o,
    input  logic                              fill_slice_read_i,
    input  logic        [          INSTR_W:0] fill_slice_addr_i,
    output fill_slice_t                       fill_slice_o,
    output logic                              pos_cmd_valid_o,
    output pos_cmd_t                          pos_cmd_o,
    input  logic                              pos_read_valid_i,
    input  logic signed [          QTY_W-1:0] pos_read_value_i,
    input  events_t                           events_i
);

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned GLOBAL_DEPTH_W = 16;
  localparam int unsigned GLOBAL_RATE_W = 9;
  localparam int unsigned INDEX_W = CFG.instruments > 1 ? $clog2(CFG.instruments) : 1;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned ERROR_FLAGS = 4;
  localparam int unsigned RULE_W = $bits(rule_e);

  // Post-commit write guard, longer than the last slice read of any update
  localparam int unsigned GUARD_CYCLES = 24;
  localparam int unsigned GUARD_W = $clog2(GUARD_CYCLES + 1);

  localparam logic [ADDR_W-1:0] COUNTER_END = REG_COUNTER_BASE + ADDR_W'(4 * COUNTERS);

  typedef enum logic [2:0] {
    STAGE_IDLE,
    STAGE_DERIVE,
    STAGE_HOLD,
    STAGE_WRITE_FIRST,
    STAGE_WRITE_SECOND
  } stage_state_e;

  // Ready after initialization
  logic                                        init_active_q;
  logic                                        ready_q;
  logic                                        axi_enable;

  // Register interface
  logic                                        write_valid;
  logic         [         ADDR_W-1:0]          write_addr;
  logic         [         ADDR_W-1:0]          write_word;
  logic         [         DATA_W-1:0]          write_data;
  logic                                        write_error;
  logic                                        write_mapped;
  logic                                        read_valid;
  logic         [         ADDR_W-1:0]          read_addr;
  logic         [         ADDR_W-1:0]          read_word;
  logic         [         DATA_W-1:0]          read_data;
  logic                                        read_error;
  logic                                        read_counter;
  logic                                        write_counter;
  logic         [COUNTER_INDEX_W-1:0]          counter_index;
  logic         [         DATA_W-1:0]          counter_value;

  // Registers
  record_t                                     window_q;
  logic                                        kill_q;
  logic         [ GLOBAL_DEPTH_W-1:0]          global_depth_q;
  logic         [  GLOBAL_RATE_W-1:0]          global_rate_q;
  logic         [    ERROR_FLAGS-1:0]          error_q;
  rule_e                                       error_rule_q;

  // Commands
  logic         [        INSTR_W-1:0]          command_instrument;
  logic                                        instrument_ok;
  logic                                        stage_hit;
  logic                                        commit_hit;
  logic                                        pos_load_hit;
  logic                                        pos_read_hit;
  logic                                        stage_accept;
  logic                                        commit_accept;
  logic                                        pos_accept;
  logic                                        pos_load_accept;
  logic                                        pos_read_accept;
  logic                                        pos_value_write;
  logic                                        counters_clear;
  logic         [    ERROR_FLAGS-1:0]          error_set;
  logic         [    ERROR_FLAGS-1:0]          error_clear;
  logic                                        stage_busy;
  logic                                        pos_busy;

  // Stage engine
  stage_state_e                                stage_state_q;
  logic         [        INSTR_W-1:0]          stage_instrument_q;
  logic         [        INDEX_W-1:0]          stage_index;
  logic                                        stage_bank_q;
  logic                                        derive_start;
  logic                                        derive_busy;
  logic                                        derive_done;
  logic                                        derive_ok;
  rule_e                                       derive_rule;
  // Skew and widen reach the slices only as factors
  // verilator lint_off UNUSEDSIGNAL
  record_t                                     derived_record;
  // verilator lint_on UNUSEDSIGNAL
  logic         [          BANDS-1:0][M_W-1:0] derived_tick_m;
  logic         [            M_W-1:0]          derived_lot_m;
  logic         [        PRICE_W-1:0]          derived_skew_factor;
  logic         [        PRICE_W-1:0]          derived_widen_factor;
  logic                                        slice_write;
  logic                                        guard_ending;
  logic                                        slice_write_copy;
  logic         [          INSTR_W:0]          slice_write_addr;
  fv_slice_t                                   fv_write;
  inv_slice_t                                  inv_write;
  cons_slice_t                                 cons_write;
  dec_slice_t                                  dec_write;
  fill_slice_t                                 fill_write;

  // Position commands
  logic signed  [          QTY_W-1:0]          pos_value;
  logic                                        pos_valid;

  // Commit and banks
  logic         [CFG.instruments-1:0]          bank_select_q;
  logic         [CFG.instruments-1:0]          staged_q;
  logic         [          GEN_W-1:0]          generation_q;
  logic                                        commit_pending_q;
  logic         [        GUARD_W-1:0]          guard_q;

  // Track the end of the initialization sweep
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      init_active_q <= init_active_i;
      if (init_active_q && !init_active_i) begin
        ready_q <= 1'b1;
      end
    end
  end

  assign axi_enable = ready_q && !init_active_i;

  // AXI4-Lite slave
  tmq_config_axi #(
      .CFG   (CFG),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_axi (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .enable_i     (axi_enable),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .write_o      (write_valid),
      .write_addr_o (write_addr),
      .write_data_o (write_data),
      .write_error_i(write_error),
      .read_o       (read_valid),
      .read_addr_o  (read_addr),
      .read_data_i  (read_data),
      .read_error_i (read_error)
  );

  // Protection and strobes carry nothing here, every write is a full word
  // verilator lint_off UNUSEDSIGNAL
  logic unused_axi;
  assign unused_axi = ^{s_axi_awprot, s_axi_arprot, s_axi_wstrb, write_addr[1:0], read_addr[1:0]};
  // verilator lint_on UNUSEDSIGNAL

  // Align addresses to words
  assign write_word = {write_addr[ADDR_W-1:2], 2'b00};
  assign read_word = {read_addr[ADDR_W-1:2], 2'b00};
  assign read_counter = read_word >= REG_COUNTER_BASE && read_word < COUNTER_END;
  assign write_counter = write_word >= REG_COUNTER_BASE && write_word < COUNTER_END;
  assign counter_index = COUNTER_INDEX_W'((read_word - REG_COUNTER_BASE) >> 2);

  // Decode commands
  assign command_instrument = write_data[INSTR_W-1:0];
  assign instrument_ok = 32'(command_instrument) < CFG.instruments;
  assign stage_hit = write_valid && write_word == REG_STAGE;
  assign commit_hit = write_valid && write_word == REG_COMMIT;
  assign pos_load_hit = write_valid && write_word == REG_POS_LOAD;
  assign pos_read_hit = write_valid && write_word == REG_POS_READ;

  assign stage_busy = stage_state_q != STAGE_IDLE;

  assign stage_accept = stage_hit && instrument_ok && !stage_busy && !pos_busy;
  assign commit_accept = commit_hit && !stage_busy;
  assign pos_accept = (pos_load_hit || pos_read_hit) && instrument_ok && !pos_busy;
  assign pos_load_accept = pos_accept && pos_load_hit;
  assign pos_read_accept = pos_accept && pos_read_hit;
  assign pos_value_write = write_valid && write_word == REG_POS_VALUE;

  // Check the write address against the map
  always_comb begin
    case (write_word)
      REG_ID, REG_CONTROL, REG_KILL, REG_STATUS, REG_GENERATION, REG_ERROR, REG_STAGE,
      REG_COMMIT, REG_POS_VALUE, REG_POS_LOAD, REG_POS_READ, REG_GLOBAL_DEPTH,
      REG_GLOBAL_RATE, REG_W_MODE, REG_W_SOURCE, REG_W_BAND_COUNT, REG_W_HALF_SPREAD,
      REG_W_SKEW, REG_W_WIDEN, REG_W_BASE_SIZE, REG_W_SOFT_LIMIT, REG_W_HARD_LIMIT,
      REG_W_LOT, REG_W_EDGE0, REG_W_EDGE1, REG_W_EDGE2, REG_W_TICK0, REG_W_TICK1,
      REG_W_TICK2, REG_W_TICK3, REG_W_COLLAR, REG_W_THRESHOLD, REG_W_TOKEN_DEPTH,
      REG_W_TOKEN_SHIFT: begin
        write_mapped = 1'b1;
      end
      default: begin
        write_mapped = write_counter;
      end
    endcase
  end

  assign write_error = !write_mapped ||
      (stage_hit && !stage_accept) ||
      (commit_hit && !commit_accept) ||
      ((pos_load_hit || pos_read_hit) && !pos_accept);

  assign counters_clear = write_valid && write_word == REG_CONTROL && write_data[0];

  // Collect error flags
  always_comb begin
    error_set = '0;
    error_set[ERROR_BUSY] = (stage_hit && (stage_busy || pos_busy)) ||
        (commit_hit && stage_busy) ||
        ((pos_load_hit || pos_read_hit) && pos_busy);
    error_set[ERROR_INVALID] = derive_done && !derive_ok;
    error_set[ERROR_INSTRUMENT] = (stage_hit || pos_load_hit || pos_read_hit) && !instrument_ok;
    error_set[ERROR_ADDRESS] = (write_valid && !write_mapped) || (read_valid && read_error);
    error_clear = '0;
    if (write_valid && write_word == REG_ERROR) begin
      error_clear = write_data[ERROR_FLAGS-1:0];
    end
  end

  // Select read data, sampled before a write of the same cycle lands
  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    case (read_word)
      REG_ID: read_data = ID_VALUE;
      REG_CONTROL, REG_STAGE, REG_COMMIT, REG_POS_LOAD, REG_POS_READ: read_data = '0;
      REG_KILL: read_data = DATA_W'(kill_q);
      REG_STATUS: begin
        read_data[STATUS_READY] = ready_q;
        read_data[STATUS_BUSY] = stage_busy || pos_busy;
        read_data[STATUS_GUARD] = guard_q != '0;
        read_data[STATUS_KILL] = kill_q;
        read_data[STATUS_KILL_DRAINING] = kill_q || kill_draining_i;
        read_data[STATUS_POS_VALID] = pos_valid;
      end
      REG_GENERATION: read_data = DATA_W'(generation_q);
      REG_ERROR: begin
        read_data[ERROR_FLAGS-1:0] = error_q;
        read_data[ERROR_RULE_LSB+:RULE_W] = error_rule_q;
      end
      REG_POS_VALUE: read_data = pos_value;
      REG_GLOBAL_DEPTH: read_data = DATA_W'(global_depth_q);
      REG_GLOBAL_RATE: read_data = DATA_W'(global_rate_q);
      REG_W_MODE: read_data = DATA_W'(window_q.mode);
      REG_W_SOURCE: read_data = DATA_W'(window_q.source);
      REG_W_BAND_COUNT: read_data = DATA_W'(window_q.band_count);
      REG_W_HALF_SPREAD: read_data = window_q.half_spread;
      REG_W_SKEW: read_data = window_q.skew;
      REG_W_WIDEN: read_data = window_q.widen;
      REG_W_BASE_SIZE: read_data = window_q.base_size;
      REG_W_SOFT_LIMIT: read_data = window_q.soft_limit;
      REG_W_HARD_LIMIT: read_data = window_q.hard_limit;
      REG_W_LOT: read_data = window_q.lot;
      REG_W_EDGE0: read_data = window_q.band_edge[0];
      REG_W_EDGE1: read_data = window_q.band_edge[1];
      REG_W_EDGE2: read_data = window_q.band_edge[2];
      REG_W_TICK0: read_data = window_q.tick[0];
      REG_W_TICK1: read_data = window_q.tick[1];
      REG_W_TICK2: read_data = window_q.tick[2];
      REG_W_TICK3: read_data = window_q.tick[3];
      REG_W_COLLAR: read_data = window_q.collar;
      REG_W_THRESHOLD: read_data = window_q.threshold;
      REG_W_TOKEN_DEPTH: read_data = DATA_W'(window_q.token_depth);
      REG_W_TOKEN_SHIFT: read_data = DATA_W'(window_q.token_shift);
      default: begin
        if (read_counter) begin
          read_data = counter_value;
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

  // Event counters
  tmq_config_counters #(
      .CFG    (CFG),
      .COUNT_W(DATA_W)
  ) u_counters (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .clear_i (counters_clear),
      .events_i(events_i),
      .index_i (counter_index),
      .count_o (counter_value)
  );

  // Write plain registers and the staging window
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q       <= '0;
      kill_q         <= 1'b0;
      global_depth_q <= '0;
      global_rate_q  <= '0;
    end else if (write_valid) begin
      case (write_word)
        REG_KILL: kill_q <= write_data[0];
        REG_GLOBAL_DEPTH: global_depth_q <= write_data[GLOBAL_DEPTH_W-1:0];
        REG_GLOBAL_RATE: global_rate_q <= write_data[GLOBAL_RATE_W-1:0];
        REG_W_MODE: window_q.mode <= mode_e'(write_data[$bits(mode_e)-1:0]);
        REG_W_SOURCE: window_q.source <= source_e'(write_data[$bits(source_e)-1:0]);
        REG_W_BAND_COUNT: window_q.band_count <= write_data[$bits(window_q.band_count)-1:0];
        REG_W_HALF_SPREAD: window_q.half_spread <= write_data;
        REG_W_SKEW: window_q.skew <= write_data;
        REG_W_WIDEN: window_q.widen <= write_data;
        REG_W_BASE_SIZE: window_q.base_size <= write_data;
        REG_W_SOFT_LIMIT: window_q.soft_limit <= write_data;
        REG_W_HARD_LIMIT: window_q.hard_limit <= write_data;
        REG_W_LOT: window_q.lot <= write_data;
        REG_W_EDGE0: window_q.band_edge[0] <= write_data;
        REG_W_EDGE1: window_q.band_edge[1] <= write_data;
        REG_W_EDGE2: window_q.band_edge[2] <= write_data;
        REG_W_TICK0: window_q.tick[0] <= write_data;
        REG_W_TICK1: window_q.tick[1] <= write_data;
        REG_W_TICK2: window_q.tick[2] <= write_data;
        REG_W_TICK3: window_q.tick[3] <= write_data;
        REG_W_COLLAR: window_q.collar <= write_data;
        REG_W_THRESHOLD: window_q.threshold <= write_data;
        REG_W_TOKEN_DEPTH: window_q.token_depth <= write_data[$bits(window_q.token_depth)-1:0];
        REG_W_TOKEN_SHIFT: window_q.token_shift <= write_data[$bits(window_q.token_shift)-1:0];
        default: begin
        end
      endcase
    end
  end

  // Update the error register, a new error winning over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q      <= '0;
      error_rule_q <= RULE_NONE;
    end else begin
      error_q <= (error_q & ~error_clear) | error_set;
      if (error_set[ERROR_INVALID]) begin
        error_rule_q <= derive_rule;
      end else if (error_clear[ERROR_INVALID]) begin
        error_rule_q <= RULE_NONE;
      end
    end
  end

  // Sequence the stage command
  assign derive_start = stage_accept;
  assign stage_index = INDEX_W'(stage_instrument_q);
  assign slice_write = stage_state_q == STAGE_WRITE_FIRST || stage_state_q == STAGE_WRITE_SECOND;
  assign slice_write_copy = stage_state_q == STAGE_WRITE_SECOND;

  // Decide the first write a cycle ahead, so the RAM selects come from state flops.
  // No commit can start while a stage command runs, so the guard only counts down.
  assign guard_ending = guard_q <= GUARD_W'(1);
  assign slice_write_addr = {stage_bank_q, stage_instrument_q};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_state_q      <= STAGE_IDLE;
      stage_instrument_q <= '0;
      stage_bank_q       <= 1'b0;
    end else begin
      case (stage_state_q)
        STAGE_IDLE: begin
          if (stage_accept) begin
            stage_state_q      <= STAGE_DERIVE;
            stage_instrument_q <= command_instrument;
          end
        end
        // Sample the inactive bank off the write path. No commit can land while a stage runs.
        STAGE_DERIVE: begin
          stage_bank_q <= !bank_select_q[stage_index];
          if (derive_done) begin
            if (!derive_ok) begin
              stage_state_q <= STAGE_IDLE;
            end else begin
              stage_state_q <= guard_ending ? STAGE_WRITE_FIRST : STAGE_HOLD;
            end
          end
        end
        STAGE_HOLD: begin
          if (guard_ending) begin
            stage_state_q <= STAGE_WRITE_FIRST;
          end
        end
        STAGE_WRITE_FIRST: begin
          stage_state_q <= STAGE_WRITE_SECOND;
        end
        STAGE_WRITE_SECOND: begin
          stage_state_q <= STAGE_IDLE;
        end
        default: begin
          stage_state_q <= STAGE_IDLE;
        end
      endcase
    end
  end

  tmq_config_derive #(
      .CFG(CFG)
  ) u_derive (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .start_i       (derive_start),
      .record_i      (window_q),
      .busy_o        (derive_busy),
      .done_o        (derive_done),
      .ok_o          (derive_ok),
      .rule_o        (derive_rule),
      .record_o      (derived_record),
      .tick_m_o      (derived_tick_m),
      .lot_m_o       (derived_lot_m),
      .skew_factor_o (derived_skew_factor),
      .widen_factor_o(derived_widen_factor)
  );

  // Assemble the slices
  always_comb begin
    fv_write.source = derived_record.source;

    inv_write.mode = derived_record.mode;
    inv_write.half_spread = derived_record.half_spread;
    inv_write.skew_factor = derived_skew_factor;
    inv_write.widen_factor = derived_widen_factor;
    inv_write.base_size = derived_record.base_size;
    inv_write.soft_limit = derived_record.soft_limit;
    inv_write.hard_limit = derived_record.hard_limit;
    inv_write.lot = derived_record.lot;
    inv_write.lot_m = derived_lot_m;

    cons_write.band_last = 2'(derived_record.band_count - 1'b1);
    cons_write.band_edge = derived_record.band_edge;
    cons_write.tick = derived_record.tick;
    cons_write.tick_m = derived_tick_m;
    cons_write.collar = derived_record.collar;

    dec_write.threshold = derived_record.threshold;
    dec_write.token_depth = derived_record.token_depth;
    dec_write.token_shift = derived_record.token_shift;

    fill_write.soft_limit = derived_record.soft_limit;
  end

  // Slice stores, two copies each
  tmq_config_store #(
      .CFG    (CFG),
      .slice_t(fv_slice_t)
  ) u_fv_store (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .init_active_i(init_active_i),
      .init_index_i (init_index_i),
      .write_i      (slice_write),
      .write_copy_i (slice_write_copy),
      .write_addr_i (slice_write_addr),
      .write_data_i (fv_write),
      .read_i       (fv_slice_read_i),
      .read_addr_i  (fv_slice_addr_i),
      .slice_o      (fv_slice_o)
  );

  tmq_config_store #(
      .CFG    (CFG),
      .slice_t(inv_slice_t)
  ) u_inv_store (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .init_active_i(init_active_i),
      .init_index_i (init_index_i),
      .write_i      (slice_write),
      .write_copy_i (slice_write_copy),
      .write_addr_i (slice_write_addr),
      .write_data_i (inv_write),
      .read_i       (inv_slice_read_i),
      .read_addr_i  (inv_slice_addr_i),
      .slice_o      (inv_slice_o)
  );

  tmq_config_store #(
      .CFG    (CFG),
      .slice_t(cons_slice_t)
  ) u_cons_store (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .init_active_i(init_active_i),
      .init_index_i (init_index_i),
      .write_i      (slice_write),
      .write_copy_i (slice_write_copy),
      .write_addr_i (slice_write_addr),
      .write_data_i (cons_write),
      .read_i       (cons_slice_read_i),
      .read_addr_i  (cons_slice_addr_i),
      .slice_o      (cons_slice_o)
  );

  tmq_config_store #(
      .CFG    (CFG),
      .slice_t(dec_slice_t)
  ) u_dec_store (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .init_active_i(init_active_i),
      .init_index_i (init_index_i),
      .write_i      (slice_write),
      .write_copy_i (slice_write_copy),
      .write_addr_i (slice_write_addr),
      .write_data_i (dec_write),
      .read_i       (dec_slice_read_i),
      .read_addr_i  (dec_slice_addr_i),
      .slice_o      (dec_slice_o)
  );

  tmq_config_store #(
      .CFG    (CFG),
      .slice_t(fill_slice_t)
  ) u_fill_store (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .init_active_i(init_active_i),
      .init_index_i (init_index_i),
      .write_i      (slice_write),
      .write_copy_i (slice_write_copy),
      .write_addr_i (slice_write_addr),
      .write_data_i (fill_write),
      .read_i       (fill_slice_read_i),
      .read_addr_i  (fill_slice_addr_i),
      .slice_o      (fill_slice_o)
  );

  // Commit one cycle after the handshake, then guard the old bank
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_select_q    <= '0;
      staged_q         <= '0;
      generation_q     <= '0;
      commit_pending_q <= 1'b0;
      guard_q          <= '0;
    end else begin
      commit_pending_q <= commit_accept;
      if (commit_pending_q) begin
        bank_select_q <= bank_select_q ^ staged_q;
        staged_q      <= '0;
        generation_q  <= generation_q + 1'b1;
        guard_q       <= GUARD_W'(GUARD_CYCLES);
      end else begin
        if (stage_state_q == STAGE_WRITE_SECOND) begin
          staged_q[stage_index] <= 1'b1;
        end
        if (guard_q != '0) begin
          guard_q <= guard_q - 1'b1;
        end
      end
    end
  end

  // Position commands and read-back
  tmq_config_position #(
      .CFG(CFG)
  ) u_position (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .load_i          (pos_load_accept),
      .read_i          (pos_read_accept),
      .instrument_i    (command_instrument),
      .value_write_i   (pos_value_write),
      .value_i         (write_data),
      .busy_o          (pos_busy),
      .value_o         (pos_value),
      .valid_o         (pos_valid),
      .pos_cmd_valid_o (pos_cmd_valid_o),
      .pos_cmd_o       (pos_cmd_o),
      .pos_read_valid_i(pos_read_valid_i),
      .pos_read_value_i(pos_read_value_i)
  );

  // Outputs
  assign bank_select_o = bank_select_q;
  assign generation_o = generation_q;
  assign kill_o = kill_q;
  assign global_depth_o = global_depth_q;
  assign global_rate_o = global_rate_q;

  // Commit and stage never overlap
  assert property (@(posedge clk) disable iff (!rst_ni) commit_pending_q |-> !stage_busy)
  else $error("tmq_config: commit while a stage command runs");

  assert property (@(posedge clk) disable iff (!rst_ni) commit_pending_q |-> !write_valid)
  else $error("tmq_config: register write in the commit cycle");

  // Slice writes only reach inactive entries, outside the guard
  assert property (@(posedge clk) disable iff (!rst_ni)
    slice_write |-> slice_write_addr[INSTR_W] != bank_select_q[stage_index])
  else $error("tmq_config: slice write to an active bank entry");

  assert property (@(posedge clk) disable iff (!rst_ni) slice_write |-> guard_q == '0)
  else $error("tmq_config: slice write inside the post-commit guard");

  assert property (@(posedge clk) disable iff (!rst_ni) slice_write |-> !init_active_i)
  else $error("tmq_config: slice write during initialization");

  assert property (@(posedge clk) disable iff (!rst_ni)
    stage_state_q == STAGE_WRITE_FIRST |=> slice_write && slice_write_copy)
  else $error("tmq_config: second copy not written in the next cycle");

  assert property (@(posedge clk) disable iff (!rst_ni) derive_busy |-> stage_state_q == STAGE_DERIVE)
  else $error("tmq_config: derivation outside a stage command");

  // Accesses wait for initialization
  assert property (@(posedge clk) disable iff (!rst_ni) write_valid || read_valid |-> !init_active_i)
  else $error("tmq_config: register access during initialization");

endmodule
