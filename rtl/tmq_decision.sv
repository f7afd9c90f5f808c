// Quote decision and throttle

module tmq_decision
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type req_t = tmq_pkg::req_t,
    parameter type ack_t = tmq_pkg::ack_t,
    // Copies of the replay pick, one per group of the ingress's book store
    localparam int unsigned PICK_COPIES = book_groups(CFG.instruments)
) (
    input logic              clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic              init_active_i,
    input logic [INIT_W-1:0] init_index_i,

    input  ctx_t                   early_i,
    input  cons_t                  cons_i,
    output logic                   slice_read_o,
    output logic       [INSTR_W:0] slice_addr_o,
    input  dec_slice_t             slice_i,

    input  entry_evt_t                                  entry_i,
    input  replay_drop_t                                replay_drop_i,
    output logic                                        replay_pick_valid_o,
    input  logic                                        replay_pick_ready_i,
    // One copy of the pick per group of the ingress's book store
    output logic         [PICK_COPIES-1:0][INSTR_W-1:0] replay_pick_instrument_o,

    input  fill_evt_t                       fill_evt_i,
    input  pull_evt_t                       pull_evt_i,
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
    // verilator lint_off UNUSEDSIGNAL
    // The reserved fields of the ack record carry nothing.
    input  ack_t ack_i,
    // verilator lint_on UNUSEDSIGNAL

    output events_t events_o
);

  localparam int unsigned AW = $clog2(CFG.instruments);
  localparam int unsigned SIDES = 2 * CFG.instruments;
  localparam int unsigned CHUNK_W = (SIDES < 64) ? SIDES : 64;
  localparam int unsigned CHUNKS = SIDES / CHUNK_W;
  localparam int unsigned CHUNK_INDEX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int unsigned DQ_W = $clog2(DIRECT_DEPTH);
  localparam int unsigned RQ_W = $clog2(RELEASE_DEPTH);

  // Fills handshaked after the snapshot and before the resolution reach stage 20 from here
  localparam int unsigned FILL_HISTORY = STAGE_CONSTRAINED;

  // Stage 1 contexts meet their stage 18 update, and the slice read at stage 1 meets the
  // stage 20 compares, after the same number of registers
  localparam int unsigned EARLY_DELAY = STAGE_CONSTRAINED - STAGE_BANK;
  localparam int unsigned THRESHOLD_DELAY = EARLY_DELAY;

  // Peek ports of the side state
  localparam int unsigned PEEK_BID = 0;
  localparam int unsigned PEEK_ASK = 1;
  localparam int unsigned PEEK_ACK = 2;
  localparam int unsigned PEEK_SCAN = 3;
  localparam int unsigned PEEK_WITHDRAW = 4;
  localparam int unsigned PORTS = 5;

  // Control state
  logic                                                 init_seen_q;
  logic                                                 ack_ready_q;
  logic                                                 running;
  ack_step_t                                            ack_first_q;
  ack_step_t                                            ack_second_q;
  logic         [                1:0]                   ack_hit_q;
  logic                                                 ack_starved_q;
  logic                                                 ack_starved;
  fill_evt_t                                            fill_q;
  logic         [                1:0]                   fill_hit_q;
  fill_evt_t    [   FILL_HISTORY-1:0]                   fill_history_q;
  logic                                                 candidate_starved_q;
  logic                                                 candidate_starved;
  logic                                                 kill_q;
  logic                                                 draining_q;
  logic                                                 kill_active;
  logic                                                 drain_done;
  logic         [        PRICE_W-1:0]                   threshold_q         [THRESHOLD_DELAY];
  entry_evt_t   [    EARLY_DELAY-1:0]                   early_history_q;
  events_t                                              events_q;
  events_t                                              events_d;

  // Stage 19 and 20 registers
  cons_t                                                s19_q;
  decision_t                                            s20_q;
  decision_t                                            s20_d;

  // Quote data
  quote_t       [                1:0][             1:0] entry_s20;
  quote_write_t                                         quote_write;
  quote_t       [                1:0][             1:0] ack_entry;
  quote_t       [                1:0][             1:0] scan_entry;

  // Side state
  side_write_t  [          PORTS-1:0]                   side_write;
  side_mark_t                                           pull_mark;
  side_mark_t                                           refresh_mark;
  side_mark_t                                           sent_mark;
  logic         [          PORTS-1:0][SIDE_INDEX_W-1:0] peek_index;
  side_state_t  [          PORTS-1:0]                   peek;
  logic         [          PORTS-1:0]                   peek_sent_before;
  logic         [  CHUNK_INDEX_W-1:0]                   chunk_index;
  logic         [        CHUNK_W-1:0]                   chunk_owed;
  logic                                                 any_busy;
  logic                                                 any_live;
  logic                                                 live_now;

  // Scanner
  logic                                                 pick;
  logic         [   SIDE_INDEX_W-1:0]                   pick_index;
  logic                                                 candidate;
  logic         [   SIDE_INDEX_W-1:0]                   candidate_index;
  logic                                                 sweep_done;

  // Replay bits and tokens
  entry_evt_t   [                3:0]                   replay_set;
  entry_evt_t                                           replay_decision;
  entry_evt_t                                           replay_ack;
  entry_evt_t                                           replay_withdraw;
  logic         [CFG.instruments-1:0]                   starved;
  logic         [                1:0]                   token_available;
  logic         [                1:0]                   taken;

  // Resolution and output
  logic         [                1:0]                   direct_push;
  req_t         [                1:0]                   direct_req;
  logic         [                1:0]                   release_push;
  req_t         [                1:0]                   release_req;
  logic         [             DQ_W:0]                   direct_count;
  logic                                                 slack;
  logic                                                 guard;
  logic         [             RQ_W:0]                   release_count;
  side_mark_t                                           withdraw;
  side_mark_t                                           withdraw_q;
  logic                                                 output_empty;
  events_t                                              resolve_events;
  logic                                                 ack_handshake;
  logic                                                 ack_slot_ok;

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

  assign ack_ready_o   = ack_ready_q;
  assign running       = (init_seen_q || init_active_i) && !init_active_i;
  assign ack_handshake = ack_valid_i && ack_ready_q;

  // Read the decision slice at stage 1, and carry the threshold to stage 20
  assign slice_read_o  = early_i.valid;
  assign slice_addr_o  = {early_i.bank, early_i.instrument};

  always_ff @(posedge clk) begin
    threshold_q[0] <= slice_i.threshold;
    for (int unsigned stage = 1; stage < THRESHOLD_DELAY; stage++) begin
      threshold_q[stage] <= threshold_q[stage-1];
    end
  end

  // Keep the stage 1 contexts for the check against stage 18
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      early_history_q <= '0;
    end else begin
      early_history_q <= {
        early_history_q[EARLY_DELAY-2:0], entry_evt_t'({early_i.valid, early_i.instrument})
      };
    end
  end

  // The ack's slot names a side of this build, and the very side that the ack names
  assign ack_slot_ok = 32'(ack_i.slot) < SIDES
      && ack_i.slot == SLOT_W'({ack_i.instrument, ack_i.side});

  // Carry acks to their resolution, and kill withdrawals to the next one
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_first_q  <= '0;
      ack_second_q <= '0;
      withdraw_q   <= '0;
    end else begin
      ack_first_q <= '{
          valid: ack_handshake,
          index_ok: ack_slot_ok,
          index: SIDE_INDEX_W'(ack_i.slot),
          status: ack_i.status
      };
      ack_second_q <= ack_first_q;
      withdraw_q <= withdraw;
    end
  end

  // Delay fills to their resolution and keep the window of recent ones
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q         <= '0;
      fill_history_q <= '0;
      kill_q         <= 1'b0;
      draining_q     <= 1'b0;
    end else begin
      fill_q         <= fill_evt_i;
      fill_history_q <= {fill_history_q[FILL_HISTORY-2:0], fill_evt_i};
      kill_q         <= kill_i;
      draining_q     <= kill_q || (draining_q && !drain_done);
    end
  end

  // Keep the kill in effect until one sweep has passed and nothing it started is left
  assign drain_done      = !kill_q && sweep_done && !any_busy && output_empty;
  assign kill_active     = kill_q || draining_q;
  assign kill_draining_o = kill_active;

  // Compare sides of the steps to come with the update they meet, one cycle ahead
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_hit_q  <= '0;
      fill_hit_q <= '0;
    end else begin
      for (int unsigned side = 0; side < 2; side++) begin
        ack_hit_q[side] <= ack_first_q.index == {s19_q.ctx.instrument, side_e'(side)};
        fill_hit_q[side] <= fill_evt_i.valid && fill_evt_i.instrument == s19_q.ctx.instrument
                         && fill_evt_i.side == side_e'(side);
      end
    end
  end

  // Read the starved marks of the sides that the ack path and the scanner meet one cycle
  // early, to keep the wide select off the resolution, and clear a mark whose entry is seen
  // in the resolution cycle. A mark that a tick sets in the cycle of the read is seen one
  // cycle late, which the scanner then serves.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_starved_q       <= 1'b0;
      candidate_starved_q <= 1'b0;
    end else begin
      ack_starved_q       <= starved[AW'(ack_first_q.index[SIDE_INDEX_W-1:1])];
      candidate_starved_q <= starved[AW'(pick_index[SIDE_INDEX_W-1:1])];
    end
  end

  assign ack_starved = ack_starved_q
      && !(entry_i.valid && entry_i.instrument == ack_second_q.index[SIDE_INDEX_W-1:1]);
  assign candidate_starved = candidate_starved_q
      && !(entry_i.valid && entry_i.instrument == candidate_index[SIDE_INDEX_W-1:1]);

  // Stage 19: read the quote data
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s19_q <= '0;
    end else begin
      s19_q <= cons_i;
    end
  end

  // Stage 20: compare with both entries of each side, and with the update resolving now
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

  always_comb begin
    logic [PRICE_W-1:0] threshold;
    threshold           = threshold_q[THRESHOLD_DELAY-1];

    s20_d.valid         = s19_q.ctx.valid;
    s20_d.stale         = s19_q.ctx.stale;
    s20_d.instrument    = s19_q.ctx.instrument;
    s20_d.generation    = s19_q.ctx.generation;
    s20_d.seq_num       = s19_q.ctx.seq_num[REQ_SEQ_W-1:0];
    s20_d.mode_off      = s19_q.mode_off;
    s20_d.fair          = s19_q.fair;
    s20_d.same_previous = s20_q.valid && s20_q.instrument == s19_q.ctx.instrument;

    // Find a fill of this instrument handshaked after the snapshot
    s20_d.position      = fill_evt_i.valid && fill_evt_i.instrument == s19_q.ctx.instrument;
    for (int unsigned age = 0; age < FILL_HISTORY; age++) begin
      if (fill_history_q[age].valid && fill_history_q[age].instrument == s19_q.ctx.instrument) begin
        s20_d.position = 1'b1;
      end
    end

    for (int unsigned side = 0; side < 2; side++) begin
      side_view_t view;
      view.enable = (side == 0) ? s19_q.bid_enable : s19_q.ask_enable;
      view.desired.price = (side == 0) ? s19_q.bid_price : s19_q.ask_price;
      view.desired.quantity = (side == 0) ? s19_q.bid_size : s19_q.ask_size;
      view.entry = entry_s20[side];
      for (int unsigned entry = 0; entry < 2; entry++) begin
        view.moved_entry[entry] = moved(view.desired, entry_s20[side][entry], threshold);
      end
      view.moved_previous = moved(view.desired, s20_q.side[side].desired, threshold);
      s20_d.side[side] = view;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s20_q <= '0;
    end else begin
      s20_q <= s20_d;
    end
  end

  // Quote data, with the reads of the ack path and the scanner
  tmq_decision_quotes #(
      .CFG(CFG)
  ) u_quotes (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .init_active_i    (init_active_i),
      .init_index_i     (init_index_i),
      .read_i           (cons_i.ctx.valid),
      .read_instrument_i(cons_i.ctx.instrument),
      .entry_o          (entry_s20),
      .write_i          (quote_write),
      .ack_read_i       (ack_first_q.valid),
      .ack_instrument_i (ack_first_q.index[SIDE_INDEX_W-1:1]),
      .ack_entry_o      (ack_entry),
      .scan_read_i      (pick),
      .scan_instrument_i(pick_index[SIDE_INDEX_W-1:1]),
      .scan_entry_o     (scan_entry)
  );

  // Per-side control state
  assign peek_index[PEEK_BID] = {s19_q.ctx.instrument, SIDE_BID};
  assign peek_index[PEEK_ASK] = {s19_q.ctx.instrument, SIDE_ASK};
  assign peek_index[PEEK_ACK] = ack_first_q.index;
  assign peek_index[PEEK_SCAN] = pick_index;
  assign peek_index[PEEK_WITHDRAW] = withdraw.index;
  assign refresh_mark = '{valid: fill_q.valid, index: {fill_q.instrument, fill_q.side}};

  tmq_decision_sides #(
      .CFG    (CFG),
      .WRITERS(PORTS),
      .PEEKS  (PORTS)
  ) u_sides (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .write_i           (side_write),
      .pull_i            (pull_mark),
      .refresh_i         (refresh_mark),
      .sent_i            (sent_mark),
      .peek_index_i      (peek_index),
      .peek_o            (peek),
      .peek_sent_before_o(peek_sent_before),
      .kill_i            (kill_active),
      .starved_i         (starved),
      .chunk_index_i     (chunk_index),
      .chunk_owed_o      (chunk_owed),
      .any_busy_o        (any_busy),
      .any_live_o        (any_live),
      .live_now_o        (live_now)
  );

  // Owed-cancel scanner
  tmq_decision_scanner #(
      .CFG(CFG)
  ) u_scanner (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .chunk_index_o    (chunk_index),
      .chunk_owed_i     (chunk_owed),
      .run_i            (running),
      .pick_o           (pick),
      .pick_index_o     (pick_index),
      .candidate_o      (candidate),
      .candidate_index_o(candidate_index),
      .sweep_restart_i  (!kill_active),
      .sweep_done_o     (sweep_done)
  );

  // Token buckets
  tmq_decision_tokens #(
      .CFG(CFG)
  ) u_tokens (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .init_active_i (init_active_i),
      .init_index_i  (init_index_i),
      .early_i       (early_i),
      .slice_i       (slice_i),
      .global_depth_i(global_depth_i),
      .global_rate_i (global_rate_i),
      .available_o   (token_available),
      .taken_i       (taken)
  );

  // Replay bits, scanner and starvation marks
  assign replay_set = {
    replay_withdraw, replay_ack, replay_decision, entry_evt_t'({fill_q.valid, fill_q.instrument})
  };

  tmq_decision_replay #(
      .CFG        (CFG),
      .PICK_COPIES(PICK_COPIES)
  ) u_replay (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .init_active_i    (init_active_i),
      .bank_select_i    (bank_select_i),
      .entry_i          (entry_i),
      .replay_drop_i    (replay_drop_i),
      .set_i            (replay_set),
      .pick_valid_o     (replay_pick_valid_o),
      .pick_ready_i     (replay_pick_ready_i),
      .pick_instrument_o(replay_pick_instrument_o),
      .starved_o        (starved)
  );

  // Resolution
  tmq_decision_resolve #(
      .CFG  (CFG),
      .req_t(req_t)
  ) u_resolve (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .decision_i         (s20_q),
      .decision_state_i   ({peek[PEEK_ASK], peek[PEEK_BID]}),
      .ack_hit_i          (ack_hit_q),
      .fill_hit_i         (fill_hit_q),
      .kill_i             (kill_active),
      .generation_i       (generation_i),
      .ack_i              (ack_second_q),
      .ack_state_i        (peek[PEEK_ACK]),
      .ack_sent_before_i  (peek_sent_before[PEEK_ACK]),
      .ack_entry_i        (ack_entry),
      .ack_starved_i      (ack_starved),
      .pull_i             (pull_evt_i),
      .candidate_i        (candidate),
      .candidate_index_i  (candidate_index),
      .candidate_state_i  (peek[PEEK_SCAN]),
      .candidate_entry_i  (scan_entry),
      .candidate_starved_i(candidate_starved),
      .withdraw_i         (withdraw_q),
      .withdraw_state_i   (peek[PEEK_WITHDRAW]),
      .token_available_i  (token_available),
      .taken_o            (taken),
      .direct_count_i     (direct_count),
      .slack_i            (slack),
      .guard_i            (guard),
      .release_count_i    (release_count),
      .write_o            (side_write),
      .pull_o             (pull_mark),
      .quote_write_o      (quote_write),
      .direct_push_o      (direct_push),
      .direct_req_o       (direct_req),
      .release_push_o     (release_push),
      .release_req_o      (release_req),
      .replay_decision_o  (replay_decision),
      .replay_ack_o       (replay_ack),
      .replay_withdraw_o  (replay_withdraw),
      .events_o           (resolve_events)
  );

  // Request queues and the port
  tmq_decision_output #(
      .CFG  (CFG),
      .req_t(req_t)
  ) u_output (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .kill_i         (kill_active),
      .direct_push_i  (direct_push),
      .direct_req_i   (direct_req),
      .release_push_i (release_push),
      .release_req_i  (release_req),
      .direct_count_o (direct_count),
      .slack_o        (slack),
      .guard_o        (guard),
      .release_count_o(release_count),
      .withdraw_o     (withdraw),
      .sent_o         (sent_mark),
      .empty_o        (output_empty),
      .req_valid_o    (req_valid_o),
      .req_ready_i    (req_ready_i),
      .req_o          (req_o)
  );

  // Register the event counts of this unit
  always_comb begin
    events_d          = resolve_events;
    events_d.requests = 2'(req_valid_o && req_ready_i);
    events_d.acks     = 2'(ack_handshake);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_d;
    end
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

  // Check that the update at stage 18 is the one whose slice was read at stage 1
  assert property (@(posedge clk) disable iff (!rst_ni)
    cons_i.ctx.valid |-> early_history_q[EARLY_DELAY-1].valid
      && early_history_q[EARLY_DELAY-1].instrument == cons_i.ctx.instrument)
  else $error("tmq_decision: stage 18 update differs from its stage 1 context");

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

  // Check that no side is live once the kill has drained
  assert property (@(posedge clk) disable iff (!rst_ni) $past(
      draining_q
  ) && !kill_active |-> !live_now && !any_live && !any_busy)
  else $error("tmq_decision: side live after the kill drained");

  // Check that every owed cancel carries the present generation
  assert property (@(posedge clk) disable iff (!rst_ni)
    release_push[1] |-> release_req[1].generation == generation_i)
  else $error("tmq_decision: owed cancel with a stale generation");

endmodule
