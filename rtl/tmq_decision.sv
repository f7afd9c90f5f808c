// Quote decision and throttle

module tmq_decision
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter cfg_t CFG   = CFG_DEFAULT,
    parameter type  req_t = tmq_pkg::req_t,
    parameter type  ack_t = tmq_pkg::ack_t
) (
    input logic              clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic              init_active_i,
    input logic [INIT_W-1:0] init_index_i,

    input  cons_t                  cons_i,
    output logic                   slice_read_o,
    output logic       [INSTR_W:0] slice_addr_o,
    input  dec_slice_t             slice_i,

    input  fill_evt_t                       fill_evt_i,
    input  logic      [CFG.instruments-1:0] bank_select_i,
    input  logic      [          GEN_W-1:0] generation_i,
    input  logic                            kill_i,
    output logic                            kill_draining_o,
    input  logic      [               15:0] global_depth_i,
    input  logic      [                8:0] global_rate_i,

    output logic req_valid_o,
    input  logic req_ready_i,
    output req_t req_o,

    input  logic ack_valid_i,
    output logic ack_ready_o,
    input  ack_t ack_i,

    output events_t events_o
);

  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned SI_W = $clog2(CFG.slots);
  localparam int unsigned AW = $clog2(CFG.instruments);
  localparam int unsigned SIDES = 2 * CFG.instruments;
  localparam int unsigned CHUNK_W = (SIDES < 64) ? SIDES : 64;
  localparam int unsigned CHUNKS = SIDES / CHUNK_W;
  localparam int unsigned CHUNK_INDEX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;

  // Fills handshaked after the snapshot and before the resolution reach stage 20 from here
  localparam int unsigned FILL_HISTORY = STAGE_CONSTRAINED;

  typedef struct packed {
    logic valid;
    ack_t ack;
  } ack_stage_t;

  // Stage 19 compares with what resolves in the same cycle
  typedef struct packed {
    logic       previous;
    logic       decision;
    logic [1:0] scan;
    logic [1:0] write;
  } same_t;

  // Control state
  logic                                         init_seen_q;
  logic                                         ack_ready_q;
  ack_stage_t                                   ack_first_q;
  ack_stage_t                                   ack_second_q;
  fill_evt_t                                    fill_q;
  fill_evt_t     [ FILL_HISTORY-1:0]            fill_history_q;
  logic                                         kill_q;
  logic                                         draining_q;
  logic                                         kill_active;
  logic                                         drain_done;
  logic          [        GEN_W-1:0]            generation_q;
  logic                                         generation_step;
  logic          [              7:0]            dropped_backlog_q;
  logic          [              7:0]            dropped_total;
  logic          [              1:0]            dropped_now;

  // Stage 19 and 20 registers
  cons_t                                        s19_q;
  logic          [              1:0][SLOTS-1:0] match_s19_q;
  same_t                                        same_s19_q;
  decision_t                                    s20_q;
  logic          [              1:0][SLOTS-1:0] slot_s20_q;
  decision_t                                    s20_d;
  logic          [              1:0][SLOTS-1:0] slot_s20_d;

  // Live-quote RAMs, one per side
  logic          [              1:0]            live_we;
  logic          [           AW-1:0]            live_waddr;
  quote_t                                       live_wdata;
  quote_t        [              1:0]            live_rdata;

  // Slot table
  slot_t         [        SLOTS-1:0]            slots;
  logic          [           SI_W:0]            free_count;
  logic          [         SI_W-1:0]            free_low;
  logic          [         SI_W-1:0]            free_high;
  logic          [        SLOTS-1:0]            freed_now;
  logic          [        SLOTS-1:0]            unheld;
  logic          [        SLOTS-1:0]            void_dropped;
  logic          [        SLOTS-1:0]            fill_dropped;
  logic          [        SLOTS-1:0]            void_dropped_q;
  logic          [        SLOTS-1:0]            fill_dropped_q;
  logic                                         ack_dropped_q;
  events_t                                      events_d;
  events_t                                      events_q;
  logic                                         any_pending_cancel;
  logic                                         any_kill_request;

  // Resolution
  logic                                         ack_apply;
  logic          [         SI_W-1:0]            ack_slot;
  logic                                         ack_install;
  logic                                         ack_clear_live;
  ack_action_e                                  ack_action;
  req_kind_e                                    ack_kind;
  logic          [              1:0]            alloc;
  slot_alloc_t   [              1:0]            alloc_entry;
  logic          [              1:0]            store;
  logic          [              1:0]            clear;
  logic          [              1:0][SLOTS-1:0] pending_slot;
  slot_pending_t [              1:0]            pending_entry;
  logic                                         scan_alloc;
  logic          [         SI_W-1:0]            free_third;
  slot_alloc_t                                  scan_entry;
  logic          [              1:0]            direct_push;
  logic          [              1:0][ SI_W-1:0] direct_slot;
  logic          [              1:0]            release_push;
  logic          [              1:0][ SI_W-1:0] release_slot;
  logic                                         live_write;
  logic          [ SIDE_INDEX_W-1:0]            live_index;
  logic                                         live_value;
  logic                                         live_ram_write;
  quote_t                                       live_ram_quote;
  logic                                         refresh_ack_set;
  logic          [              1:0]            refresh_clear;
  logic          [              1:0]            owed_set;
  logic          [              1:0]            owed_clear;
  logic                                         last_write;
  logic          [ SIDE_INDEX_W-1:0]            last_write_index;
  quote_t                                       last_write_quote;
  logic          [        SLOTS-1:0]            last_freed;
  logic                                         last_decision;
  logic          [              1:0][SLOTS-1:0] last_alloc;
  logic                                         last_scan;
  logic          [        SLOTS-1:0]            last_scan_slot;
  events_t                                      resolve_events;

  // Flags
  logic          [              1:0]            flag_live;
  logic          [              1:0]            flag_refresh;
  logic          [CHUNK_INDEX_W-1:0]            chunk_index;
  logic          [      CHUNK_W-1:0]            chunk_owed;
  logic                                         candidate_owed;
  logic                                         any_owed;

  // Tokens
  logic          [              1:0]            taken;
  logic          [              1:0]            token_available;
  logic          [              1:0]            global_available;

  // Output
  logic          [              2:0]            direct_count;
  logic                                         slack;
  logic                                         guard;
  logic          [           SI_W:0]            release_count;
  logic                                         load;
  logic          [         SI_W-1:0]            load_slot;
  logic                                         sent;
  logic          [         SI_W-1:0]            sent_slot;
  logic          [              1:0]            void_pop;
  logic          [              1:0][ SI_W-1:0] void_slot;
  logic                                         port_refresh_clear;
  logic          [ SIDE_INDEX_W-1:0]            port_refresh_index;

  // Scanner
  logic                                         candidate;
  logic          [ SIDE_INDEX_W-1:0]            candidate_index;
  quote_t                                       candidate_quote;

  // Raise ack ready after the sweep, whatever the request port does
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q <= 1'b0;
      ack_ready_q <= 1'b0;
    end else begin
      if (init_active_i) begin
        init_seen_q <= 1'b1;
      end
      ack_ready_q <= (init_seen_q || init_active_i) && !init_active_i;
    end
  end

  assign ack_ready_o = ack_ready_q;

  // Delay acks by two cycles and fill events by one, to their resolution
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_first_q    <= '0;
      ack_second_q   <= '0;
      fill_q         <= '0;
      fill_history_q <= '0;
      kill_q         <= 1'b0;
      draining_q     <= 1'b0;
      generation_q   <= '0;
    end else begin
      ack_first_q    <= '{valid: ack_valid_i && ack_ready_q, ack: ack_i};
      ack_second_q   <= ack_first_q;
      fill_q         <= fill_evt_i;
      fill_history_q <= {fill_history_q[FILL_HISTORY-2:0], fill_evt_i};
      kill_q         <= kill_i;
      draining_q     <= kill_q || (draining_q && !drain_done);
      generation_q   <= generation_i;
    end
  end

  // Keep the kill in effect until nothing it started is left
  assign drain_done      = !any_owed && !any_pending_cancel && !any_kill_request;
  assign kill_active     = kill_q || draining_q;
  assign kill_draining_o = kill_active;
  assign generation_step = generation_i != generation_q;

  // Read and compare with the slots in stage 19
  assign slice_read_o    = cons_i.ctx.valid;
  assign slice_addr_o    = {cons_i.ctx.bank, cons_i.ctx.instrument};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s19_q       <= '0;
      match_s19_q <= '0;
      same_s19_q  <= '0;
    end else begin
      s19_q <= cons_i;

      // Compare with the updates and replies resolving meanwhile, to keep stage 20 short
      same_s19_q.previous <= s19_q.ctx.valid && !s19_q.ctx.stale
                          && s19_q.ctx.instrument == cons_i.ctx.instrument;
      same_s19_q.decision <= s20_q.instrument == cons_i.ctx.instrument;
      for (int unsigned side = 0; side < 2; side++) begin
        same_s19_q.scan[side] <= candidate_index == {cons_i.ctx.instrument, side_e'(side)};
        same_s19_q.write[side] <= {ack_second_q.ack.instrument, ack_second_q.ack.side}
                               == {cons_i.ctx.instrument, side_e'(side)};
      end
      for (int unsigned side = 0; side < 2; side++) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          match_s19_q[side][slot] <= slots[slot].busy && slots[slot].status != SLOT_VOID
                                  && slots[slot].instrument == cons_i.ctx.instrument
                                  && slots[slot].side == side_e'(side);
        end
      end
    end
  end

  // Share the live-quote write port between the sweep and the ack path
  always_comb begin
    if (init_active_i) begin
      live_we    = {2{!init_index_i[INSTR_W]}};
      live_waddr = AW'(init_index_i);
      live_wdata = '0;
    end else begin
      live_we    = {live_ram_write && live_index[0], live_ram_write && !live_index[0]};
      live_waddr = AW'(live_index[SIDE_INDEX_W-1:1]);
      live_wdata = live_ram_quote;
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_live
    tmq_ram_1r1w #(
        .DEPTH(CFG.instruments),
        .WIDTH($bits(quote_t))
    ) u_live_ram (
        .clk    (clk),
        .we_i   (live_we[side]),
        .waddr_i(live_waddr),
        .wdata_i(live_wdata),
        .re_i   (cons_i.ctx.valid),
        .raddr_i(AW'(cons_i.ctx.instrument)),
        .rdata_o(live_rdata[side])
    );
  end

  // Test a move by the threshold or a size change
  function automatic logic moved(input quote_t desired, input quote_t reference,
                                 input logic [PRICE_W-1:0] threshold);
    logic signed [PRICE_W+2:0] up;
    logic signed [PRICE_W+2:0] down;

    // Form three-operand differences, so each side of the move is one carry chain
    up = $signed({3'b0, desired.price}) - $signed({3'b0, reference.price}) -
        $signed({3'b0, threshold});
    down = $signed({3'b0, reference.price}) - $signed({3'b0, desired.price}) -
        $signed({3'b0, threshold});
    return desired.quantity != reference.quantity
        || (desired.price != reference.price && (up >= 0 || down >= 0));
  endfunction

  // Compare in stage 20 against every value the resolution may find
  always_comb begin
    logic [GEN_W-1:0] commits;
    logic             previous;

    s20_d.valid      = s19_q.ctx.valid;
    s20_d.stale      = s19_q.ctx.stale;
    s20_d.instrument = s19_q.ctx.instrument;
    s20_d.generation = s19_q.ctx.generation;
    s20_d.seq_num    = s19_q.ctx.seq_num[REQ_SEQ_W-1:0];
    s20_d.bank       = s19_q.ctx.bank;
    s20_d.mode_off   = s19_q.mode_off;
    s20_d.fair       = s19_q.fair;

    // Find a fill of this instrument handshaked after the snapshot
    s20_d.position   = fill_evt_i.valid && fill_evt_i.instrument == s19_q.ctx.instrument;
    for (int unsigned age = 0; age < FILL_HISTORY; age++) begin
      if (fill_history_q[age].valid && fill_history_q[age].instrument == s19_q.ctx.instrument) begin
        s20_d.position = 1'b1;
      end
    end

    // Count commits since the update sampled its generation, up to two
    commits = generation_i - s19_q.ctx.generation;
    s20_d.commits = (commits > GEN_W'(2)) ? 2'd2 : commits[1:0];

    previous = same_s19_q.previous;

    for (int unsigned side = 0; side < 2; side++) begin
      side_view_t             view;
      // verilator lint_off UNUSEDSIGNAL
      // Stage 20 reads only the request and pending fields of the slot.
      slot_t                  entry;
      // verilator lint_on UNUSEDSIGNAL
      quote_t                 live_quote;
      logic       [SLOTS-1:0] match;
      logic       [ SI_W-1:0] match_index;

      // Correct the slot match for the previous resolution
      match = match_s19_q[side] & ~last_freed;
      if (last_decision && same_s19_q.decision) begin
        match = match | last_alloc[side];
      end
      if (last_scan && same_s19_q.scan[side]) begin
        match = match | last_scan_slot;
      end
      slot_s20_d[side] = match;

      // Read the matching slot by index, so the read is a tree of multiplexers
      match_index = '0;
      for (int unsigned position = 0; position < SI_W; position++) begin
        logic [SLOTS-1:0] half;
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          half[slot] = slot[position];
        end
        match_index[position] = |(match & half);
      end
      entry = slots[match_index];

      // Forward the live-quote write of the previous resolution
      if (last_write && same_s19_q.write[side]) begin
        live_quote = last_write_quote;
      end else begin
        live_quote = live_rdata[side];
      end

      view.enable = (side == 0) ? s19_q.bid_enable : s19_q.ask_enable;
      view.desired.price = (side == 0) ? s19_q.bid_price : s19_q.ask_price;
      view.desired.quantity = (side == 0) ? s19_q.bid_size : s19_q.ask_size;
      view.in_flight = match != '0;
      view.request_kind = entry.request.kind;
      view.request_quote = entry.request.quote;
      view.pending_valid = entry.pending.valid;
      view.pending_cancel = entry.pending.cancel;
      view.pending_kill = entry.pending.kill;
      view.live_quote = live_quote;
      view.moved_live = moved(view.desired, live_quote, slice_i.threshold);
      view.moved_request = moved(view.desired, entry.request.quote, slice_i.threshold);
      view.moved_pending = moved(view.desired, entry.pending.quote, slice_i.threshold);
      view.moved_previous = previous &&
          moved(view.desired, s20_q.side[side].desired, slice_i.threshold);
      s20_d.side[side] = view;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s20_q      <= '0;
      slot_s20_q <= '0;
    end else begin
      s20_q      <= s20_d;
      slot_s20_q <= slot_s20_d;
    end
  end

  // Token buckets
  tmq_decision_tokens #(
      .CFG(CFG)
  ) u_tokens (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .init_active_i      (init_active_i),
      .init_index_i       (init_index_i),
      .read_i             (cons_i.ctx.valid),
      .read_instrument_i  (cons_i.ctx.instrument),
      .lookup_valid_i     (s19_q.ctx.valid && !s19_q.ctx.stale),
      .lookup_instrument_i(s19_q.ctx.instrument),
      .lookup_depth_i     (slice_i.token_depth),
      .lookup_shift_i     (slice_i.token_shift),
      .taken_i            (taken),
      .available_o        (token_available),
      .global_depth_i     (global_depth_i),
      .global_rate_i      (global_rate_i),
      .global_taken_i     (taken),
      .global_available_o (global_available)
  );

  // Per-side flags
  tmq_decision_flags #(
      .CFG(CFG)
  ) u_flags (
      .clk                       (clk),
      .rst_ni                    (rst_ni),
      .live_write_i              (live_write),
      .live_index_i              (live_index),
      .live_value_i              (live_value),
      .refresh_ack_set_i         (refresh_ack_set),
      .refresh_ack_index_i       (live_index),
      .refresh_fill_set_i        (fill_q.valid),
      .refresh_fill_index_i      ({fill_q.instrument, fill_q.side}),
      .refresh_clear_i           (refresh_clear),
      .refresh_clear_instrument_i(s20_q.instrument),
      .refresh_port_clear_i      (port_refresh_clear),
      .refresh_port_index_i      (port_refresh_index),
      .owed_set_i                (owed_set),
      .owed_clear_i              (owed_clear),
      .owed_instrument_i         (s20_q.instrument),
      .owed_scan_clear_i         (scan_alloc),
      .owed_scan_index_i         (candidate_index),
      .kill_i                    (kill_active),
      .read_instrument_i         (s20_q.instrument),
      .live_o                    (flag_live),
      .refresh_o                 (flag_refresh),
      .chunk_index_i             (chunk_index),
      .chunk_owed_o              (chunk_owed),
      .check_index_i             (candidate_index),
      .check_owed_o              (candidate_owed),
      .any_owed_o                (any_owed)
  );

  // Slot table
  tmq_decision_slots #(
      .CFG(CFG)
  ) u_slots (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .generation_i         (generation_i),
      .generation_step_i    (generation_step),
      .ack_i                (ack_apply),
      .ack_slot_i           (ack_slot),
      .ack_install_i        (ack_install),
      .ack_clear_live_i     (ack_clear_live),
      .ack_action_i         (ack_action),
      .ack_kind_i           (ack_kind),
      .fill_i               (fill_q.valid),
      .fill_instrument_i    (fill_q.instrument),
      .decision_instrument_i(s20_q.instrument),
      .alloc_i              (alloc),
      .alloc_entry_i        (alloc_entry),
      .store_i              (store),
      .clear_i              (clear),
      .pending_slot_i       (pending_slot),
      .pending_entry_i      (pending_entry),
      .scan_alloc_i         (scan_alloc),
      .scan_side_index_i    (candidate_index),
      .scan_entry_i         (scan_entry),
      .kill_i               (kill_active),
      .load_i               (load),
      .load_slot_i          (load_slot),
      .sent_i               (sent),
      .sent_slot_i          (sent_slot),
      .void_i               (void_pop),
      .void_slot_i          (void_slot),
      .slots_o              (slots),
      .free_count_o         (free_count),
      .free_low_o           (free_low),
      .free_high_o          (free_high),
      .free_third_o         (free_third),
      .freed_o              (freed_now),
      .unheld_o             (unheld),
      .void_dropped_o       (void_dropped),
      .fill_dropped_o       (fill_dropped),
      .any_pending_cancel_o (any_pending_cancel),
      .any_kill_request_o   (any_kill_request)
  );

  // Resolution
  tmq_decision_resolve #(
      .CFG  (CFG),
      .ack_t(ack_t)
  ) u_resolve (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .decision_i        (s20_q),
      .decision_slot_i   (slot_s20_q),
      .kill_i            (kill_active),
      .bank_select_i     (bank_select_i),
      .generation_i      (generation_i),
      .ack_early_valid_i (ack_first_q.valid),
      .ack_early_i       (ack_first_q.ack),
      .ack_valid_i       (ack_second_q.valid),
      .ack_i             (ack_second_q.ack),
      .fill_i            (fill_q),
      .slots_i           (slots),
      .free_count_i      (free_count),
      .free_low_i        (free_low),
      .free_high_i       (free_high),
      .free_third_i      (free_third),
      .unheld_i          (unheld),
      .live_i            (flag_live),
      .refresh_i         (flag_refresh),
      .token_available_i (token_available),
      .global_available_i(global_available),
      .taken_o           (taken),
      .direct_count_i    (direct_count),
      .slack_i           (slack),
      .guard_i           (guard),
      .release_count_i   (release_count),
      .candidate_i       (candidate),
      .candidate_index_i (candidate_index),
      .candidate_quote_i (candidate_quote),
      .candidate_owed_i  (candidate_owed),
      .ack_o             (ack_apply),
      .ack_slot_o        (ack_slot),
      .ack_install_o     (ack_install),
      .ack_clear_live_o  (ack_clear_live),
      .ack_action_o      (ack_action),
      .ack_kind_o        (ack_kind),
      .alloc_o           (alloc),
      .alloc_entry_o     (alloc_entry),
      .store_o           (store),
      .clear_o           (clear),
      .pending_slot_o    (pending_slot),
      .pending_entry_o   (pending_entry),
      .scan_alloc_o      (scan_alloc),
      .scan_entry_o      (scan_entry),
      .direct_push_o     (direct_push),
      .direct_slot_o     (direct_slot),
      .release_push_o    (release_push),
      .release_slot_o    (release_slot),
      .live_write_o      (live_write),
      .live_index_o      (live_index),
      .live_value_o      (live_value),
      .live_ram_write_o  (live_ram_write),
      .live_ram_quote_o  (live_ram_quote),
      .refresh_ack_set_o (refresh_ack_set),
      .refresh_clear_o   (refresh_clear),
      .owed_set_o        (owed_set),
      .owed_clear_o      (owed_clear),
      .last_write_o      (last_write),
      .last_write_index_o(last_write_index),
      .last_write_quote_o(last_write_quote),
      .last_freed_o      (last_freed),
      .last_decision_o   (last_decision),
      .last_alloc_o      (last_alloc),
      .last_scan_o       (last_scan),
      .last_scan_slot_o  (last_scan_slot),
      .events_o          (resolve_events)
  );

  // Send queues and the port
  tmq_decision_output #(
      .CFG  (CFG),
      .req_t(req_t)
  ) u_output (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .kill_i         (kill_active),
      .slots_i        (slots),
      .direct_push_i  (direct_push),
      .direct_slot_i  (direct_slot),
      .release_push_i (release_push),
      .release_slot_i (release_slot),
      .direct_count_o (direct_count),
      .slack_o        (slack),
      .guard_o        (guard),
      .release_count_o(release_count),
      .load_o         (load),
      .load_slot_o    (load_slot),
      .sent_o         (sent),
      .sent_slot_o    (sent_slot),
      .void_o         (void_pop),
      .void_slot_o    (void_slot),
      .refresh_clear_o(port_refresh_clear),
      .refresh_index_o(port_refresh_index),
      .req_valid_o    (req_valid_o),
      .req_ready_i    (req_ready_i),
      .req_o          (req_o)
  );

  // Owed-cancel scanner
  tmq_decision_scanner #(
      .CFG(CFG)
  ) u_scanner (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .chunk_index_o     (chunk_index),
      .chunk_owed_i      (chunk_owed),
      .live_we_i         (live_we),
      .live_waddr_i      (live_waddr),
      .live_wdata_i      (live_wdata),
      .last_write_i      (last_write),
      .last_write_index_i(last_write_index),
      .last_write_quote_i(last_write_quote),
      .candidate_o       (candidate),
      .candidate_index_o (candidate_index),
      .candidate_quote_o (candidate_quote)
  );

  // Dropped entries can come many at once under the kill, so they are counted a cycle late
  // and drain into the counter at three per cycle.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      void_dropped_q    <= '0;
      fill_dropped_q    <= '0;
      ack_dropped_q     <= 1'b0;
      dropped_backlog_q <= '0;
      events_q          <= '0;
    end else begin
      void_dropped_q    <= void_dropped;
      fill_dropped_q    <= fill_dropped;
      ack_dropped_q     <= resolve_events.dropped[0];
      dropped_backlog_q <= dropped_total - 8'(dropped_now);
      events_q          <= events_d;
    end
  end

  assign dropped_total = dropped_backlog_q + 8'($countones(
      void_dropped_q
  )) + 8'($countones(
      fill_dropped_q
  )) + 8'(ack_dropped_q);
  assign dropped_now = (dropped_total > 8'd3) ? 2'd3 : dropped_total[1:0];

  // Register the event counts of this unit
  always_comb begin
    events_d          = resolve_events;
    events_d.dropped  = dropped_now;
    events_d.requests = 2'(req_valid_o && req_ready_i);
    events_d.acks     = 2'(ack_valid_i && ack_ready_o);
  end

  assign events_o = events_q;

  // Check the port rules
  assert property (@(posedge clk) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("tmq_decision: request changed or dropped before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni) init_active_i |-> !ack_ready_o)
  else $error("tmq_decision: ack stream ready during the initialization sweep");

  // Check that an ack frees only its own slot
  assert property (@(posedge clk) disable iff (!rst_ni) $countones(
      freed_now
  ) <= 1 && (freed_now == '0 || (ack_apply && freed_now[ack_slot])))
  else $error("tmq_decision: slot freed without its ack");

  // Check that no quote becomes valid four or more cycles after the kill write
  assert property (@(posedge clk) disable iff (!rst_ni) $past(
      kill_i, 3
  ) && kill_i && req_valid_o && !$past(
      req_valid_o
  ) |-> req_o.kind == REQ_CANCEL)
  else $error("tmq_decision: quote became valid on the port after the kill");

  assert property (@(posedge clk) disable iff (!rst_ni) $past(
      kill_i, 3
  ) && kill_i && req_valid_o && $past(
      req_valid_o && req_ready_i
  ) |-> req_o.kind == REQ_CANCEL)
  else $error("tmq_decision: quote followed another beat on the port after the kill");

  // Check that every request carries the generation it was made under
  assert property (@(posedge clk) disable iff (!rst_ni)
    alloc[0] |-> alloc_entry[0].request.generation == s20_q.generation)
  else $error("tmq_decision: bid request with a foreign generation");

  assert property (@(posedge clk) disable iff (!rst_ni)
    alloc[1] |-> alloc_entry[1].request.generation == s20_q.generation)
  else $error("tmq_decision: ask request with a foreign generation");

  assert property (@(posedge clk) disable iff (!rst_ni)
    store[0] |-> pending_entry[0].generation == s20_q.generation)
  else $error("tmq_decision: pending bid with a foreign generation");

  assert property (@(posedge clk) disable iff (!rst_ni)
    store[1] |-> pending_entry[1].generation == s20_q.generation)
  else $error("tmq_decision: pending ask with a foreign generation");

  assert property (@(posedge clk) disable iff (!rst_ni)
    scan_alloc |-> scan_entry.request.generation == generation_i)
  else $error("tmq_decision: owed cancel with a stale generation");

endmodule
