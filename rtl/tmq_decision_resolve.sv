// Resolution of acks, fills, decisions and kill

module tmq_decision_resolve
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type ack_t = tmq_pkg::ack_t,
    localparam int unsigned SLOTS = CFG.slots,
    localparam int unsigned SI_W = $clog2(CFG.slots)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input decision_t                                  decision_i,
    input logic      [                1:0][SLOTS-1:0] decision_slot_i,
    input logic                                       kill_i,
    input logic      [CFG.instruments-1:0]            bank_select_i,
    input logic      [          GEN_W-1:0]            generation_i,
    input logic                                       ack_early_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The reserved fields of the ack record carry nothing.
    input ack_t                                       ack_early_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                       ack_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The reserved fields of the ack record carry nothing.
    input ack_t                                       ack_i,
    // verilator lint_on UNUSEDSIGNAL
    input fill_evt_t                                  fill_i,

    input slot_t [SLOTS-1:0] slots_i,
    input logic  [   SI_W:0] free_count_i,
    input logic  [ SI_W-1:0] free_low_i,
    input logic  [ SI_W-1:0] free_high_i,
    input logic [SI_W-1:0] free_third_i,
    input logic  [SLOTS-1:0] unheld_i,

    input logic [1:0] live_i,
    input logic [1:0] refresh_i,

    input  logic [1:0] token_available_i,
    input  logic [1:0] global_available_i,
    output logic [1:0] taken_o,

    input logic [   2:0] direct_count_i,
    input logic          slack_i,
    input logic          guard_i,
    input logic [SI_W:0] release_count_i,

    input logic                      candidate_i,
    input logic   [SIDE_INDEX_W-1:0] candidate_index_i,
    input quote_t                    candidate_quote_i,
    input logic                      candidate_owed_i,

    output logic                   ack_o,
    output logic        [SI_W-1:0] ack_slot_o,
    output logic                   ack_install_o,
    output logic                   ack_clear_live_o,
    output ack_action_e            ack_action_o,
    output req_kind_e              ack_kind_o,

    output logic          [1:0]            alloc_o,
    output slot_alloc_t   [1:0]            alloc_entry_o,
    output logic          [1:0]            store_o,
    output logic          [1:0]            clear_o,
    output logic          [1:0][SLOTS-1:0] pending_slot_o,
    output slot_pending_t [1:0]            pending_entry_o,

    output logic        scan_alloc_o,
    output slot_alloc_t scan_entry_o,

    output logic [1:0]           direct_push_o,
    output logic [1:0][SI_W-1:0] direct_slot_o,
    output logic [1:0]           release_push_o,
    output logic [1:0][SI_W-1:0] release_slot_o,

    output logic                      live_write_o,
    output logic   [SIDE_INDEX_W-1:0] live_index_o,
    output logic                      live_value_o,
    output logic                      live_ram_write_o,
    output quote_t                    live_ram_quote_o,
    output logic                      refresh_ack_set_o,
    output logic   [             1:0] refresh_clear_o,
    output logic   [             1:0] owed_set_o,
    output logic   [             1:0] owed_clear_o,

    output logic                                 last_write_o,
    output logic   [SIDE_INDEX_W-1:0]            last_write_index_o,
    output quote_t                               last_write_quote_o,
    output logic   [       SLOTS-1:0]            last_freed_o,
    output logic                                 last_decision_o,
    output logic   [             1:0][SLOTS-1:0] last_alloc_o,
    output logic                                 last_scan_o,
    output logic   [       SLOTS-1:0]            last_scan_slot_o,

    output events_t events_o
);

  typedef struct packed {
    logic               valid;
    logic [INSTR_W-1:0] instrument;
  } fill_mark_t;

  // Side state after the earlier steps of this resolution
  typedef struct packed {
    logic             in_flight;
    logic [SLOTS-1:0] slot;
    ref_e             target;
    logic             pending_valid;
    logic             pending_cancel;
    ref_e             pending_source;
    logic             live_from_request;
  } view_t;

  // Previous resolution, as the next update sees it
  ack_effect_t                                last_ack_q;
  fill_mark_t                                 last_fill_q;
  logic                                       last_decision_q;
  logic         [     INSTR_W-1:0]            last_instrument_q;
  side_effect_t [             1:0]            last_effect_q;
  logic         [             1:0][SLOTS-1:0] last_alloc_q;
  logic                                       last_scan_q;
  logic         [SIDE_INDEX_W-1:0]            last_scan_index_q;
  logic         [       SLOTS-1:0]            last_scan_slot_q;
  logic         [       SLOTS-1:0]            last_freed_q;
  logic                                       last_write_q;
  logic         [SIDE_INDEX_W-1:0]            last_write_index_q;
  quote_t                                     last_write_quote_q;

  // Ack step
  // verilator lint_off UNUSEDSIGNAL
  // The ack step reads only the request, pending and live fields of its slot.
  slot_t                                      ack_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       ack_match_q;
  logic                                       ack_bank_q;
  // verilator lint_off UNUSEDSIGNAL
  // The early check reads only the identity and state of the slot.
  slot_t                                      ack_early_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       ack_valid;
  logic                                       ack_bad;
  logic                                       ack_rejected;
  logic                                       ack_refresh;
  logic                                       ack_live;
  logic                                       ack_stale;
  logic                                       ack_dropped;
  ack_effect_t                                ack_effect;

  // Decision step
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_NONE = 0;
  localparam int unsigned WAY_ISSUED_QUOTE = 1;
  localparam int unsigned WAY_ISSUED_CANCEL = 2;
  localparam int unsigned WAY_STORED_TOKEN = 3;

  typedef struct packed {
    logic issue;
    logic store;
    logic clear;
    logic throttle;
    logic owe;
    logic owed_clear;
    logic refresh_clear;
    logic take;
    logic supersede;
  } choice_t;

  choice_t      [     1:0] choice;
  logic         [WAYS-1:0] slot_quote;
  logic         [WAYS-1:0] slot_cancel;
  logic         [WAYS-1:0] token_ok;
  logic         [WAYS-1:0] budget_ok;
  logic                    active;
  view_t        [     1:0] view;
  side_effect_t [     1:0] effect;
  action_e      [     1:0] action;
  logic         [     1:0] side_live;
  logic         [     1:0] side_refresh;
  quote_t       [     1:0] live_quote;
  logic         [     1:0] issued;
  logic         [     1:0] stored;
  logic         [     1:0] throttled;
  logic         [     1:0] superseded;
  logic         [     1:0] owed;
  logic         [     1:0] tokens;
  logic                    scan_blocked;
  logic         [SI_W-1:0] scan_slot;
  logic                    scan_in_flight;
  logic         [     1:0] ack_consistent;

  // Check instrument and side against the slot one cycle early
  assign ack_early_entry = slots_i[SI_W'(ack_early_i.slot)];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_match_q <= 1'b0;
      ack_bank_q  <= 1'b0;
    end else begin
      ack_match_q <= ack_early_valid_i && 32'(ack_early_i.slot) < SLOTS && ack_early_entry.busy
                  && (ack_early_entry.status inside {SLOT_PORT, SLOT_SENT})
                  && ack_early_entry.instrument == ack_early_i.instrument
                  && ack_early_entry.side == ack_early_i.side;
      ack_bank_q <= bank_select_i[$clog2(CFG.instruments)'(ack_early_i.instrument)];
    end
  end

  // Check that the slot is still sent; one freed, released or reallocated since is not
  assign ack_entry = slots_i[SI_W'(ack_i.slot)];

  always_comb begin
    ack_valid = ack_valid_i && ack_match_q && ack_entry.busy && ack_entry.status == SLOT_SENT;
    ack_bad = ack_valid_i && !ack_valid;
    ack_rejected = ack_valid && ack_i.status != ACK_ACCEPTED;

    ack_install_o = 1'b0;
    ack_clear_live_o = 1'b0;
    ack_refresh = 1'b0;
    unique case (ack_i.status)
      ACK_ACCEPTED: begin
        ack_install_o = ack_entry.request.kind != REQ_CANCEL;
        ack_clear_live_o = ack_entry.request.kind == REQ_CANCEL;
      end
      ACK_REJECT_UNKNOWN: ack_clear_live_o = 1'b1;
      default: ack_refresh = ack_entry.request.kind != REQ_CANCEL;
    endcase
    ack_install_o = ack_install_o && ack_valid;
    ack_clear_live_o = ack_clear_live_o && ack_valid;
    ack_refresh = ack_refresh && ack_valid;
    ack_live = ack_install_o || (ack_entry.live && !ack_clear_live_o);

    // Judge a pending quote by commits and bank as of the cycle after the handshake
    ack_stale = kill_i || ack_entry.pending.commits == 2'd2
             || (ack_entry.pending.commits == 2'd1 && ack_bank_q != ack_entry.pending.bank);

    ack_dropped = 1'b0;
    ack_action_o = ACK_FREE;
    if (ack_entry.pending.valid && ack_entry.pending.cancel) begin
      if (ack_live) begin
        ack_action_o = ACK_RELEASE_CANCEL;
      end else begin
        ack_dropped = 1'b1;
      end
    end else if (ack_entry.pending.valid) begin
      if (ack_stale) begin
        ack_dropped = 1'b1;
      end else begin
        ack_action_o = ACK_RELEASE_QUOTE;
      end
    end
    ack_dropped = ack_dropped && ack_valid;
    ack_kind_o = ack_live ? REQ_REPLACE : REQ_NEW;

    ack_effect = '{
        valid: ack_valid,
        instrument: ack_i.instrument,
        side: ack_i.side,
        install: ack_install_o,
        action: ack_action_o
    };
  end

  assign ack_o      = ack_valid;
  assign ack_slot_o = SI_W'(ack_i.slot);

  // Rebuild each side as the previous resolution and this ack and fill leave it
  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      // verilator lint_off UNUSEDSIGNAL
      // Each step reads only some fields of the stage 20 view.
      side_view_t info;
      // verilator lint_on UNUSEDSIGNAL
      view_t      current;
      info = decision_i.side[side];

      current.in_flight = info.in_flight;
      current.slot = decision_slot_i[side];
      current.target = (info.request_kind == REQ_CANCEL) ? REF_NONE : REF_REQUEST;
      current.pending_valid = info.pending_valid;
      current.pending_cancel = info.pending_cancel;
      current.pending_source = REF_PENDING;
      current.live_from_request = 1'b0;

      // Apply the previous resolution in its own step order
      if (last_ack_q.valid && last_ack_q.instrument == decision_i.instrument
          && last_ack_q.side == side_e'(side)) begin
        current.live_from_request = last_ack_q.install;
        unique case (last_ack_q.action)
          ACK_RELEASE_QUOTE: current.target = current.pending_source;
          ACK_RELEASE_CANCEL: current.target = REF_NONE;
          default: current.in_flight = 1'b0;
        endcase
        current.pending_valid = 1'b0;
      end
      if ((current.slot & last_freed_q) != '0) begin
        current.in_flight = 1'b0;
        current.pending_valid = 1'b0;
      end
      if (last_fill_q.valid && last_fill_q.instrument == decision_i.instrument
          && !current.pending_cancel) begin
        current.pending_valid = 1'b0;
      end
      if (last_decision_q && last_instrument_q == decision_i.instrument) begin
        if (last_effect_q[side].alloc) begin
          current.in_flight = 1'b1;
          current.slot = last_alloc_q[side];
          current.target = last_effect_q[side].alloc_cancel ? REF_NONE : REF_PREVIOUS;
          current.pending_valid = 1'b0;
        end else if (last_effect_q[side].store) begin
          current.pending_valid  = 1'b1;
          current.pending_cancel = last_effect_q[side].store_cancel;
          current.pending_source = REF_PREVIOUS;
        end else if (last_effect_q[side].clear) begin
          current.pending_valid = 1'b0;
        end
      end
      if (last_scan_q && last_scan_index_q == {decision_i.instrument, side_e'(side)}) begin
        current.in_flight = 1'b1;
        current.slot = last_scan_slot_q;
        current.target = REF_NONE;
        current.pending_valid = 1'b0;
      end

      // Apply this resolution's ack and fill
      ack_consistent[side] = !(ack_valid && ack_i.instrument == decision_i.instrument
                               && ack_i.side == side_e'(side))
                          || (current.in_flight && current.slot == (SLOTS'(1) << ack_slot_o));
      side_live[side] = live_i[side];
      side_refresh[side] = refresh_i[side];
      if (ack_valid && ack_i.instrument == decision_i.instrument && ack_i.side == side_e'(side)) begin
        current.live_from_request = current.live_from_request || ack_install_o;
        unique case (ack_action_o)
          ACK_RELEASE_QUOTE: current.target = current.pending_source;
          ACK_RELEASE_CANCEL: current.target = REF_NONE;
          default: current.in_flight = 1'b0;
        endcase
        current.pending_valid = 1'b0;
        side_live[side] = ack_live;
        side_refresh[side] = side_refresh[side] || ack_refresh;
      end
      if (fill_i.valid && fill_i.instrument == decision_i.instrument) begin
        if (!current.pending_cancel) begin
          current.pending_valid = 1'b0;
        end
        if (fill_i.side == side_e'(side)) begin
          side_refresh[side] = 1'b1;
        end
      end

      view[side] = current;
      live_quote[side] = current.live_from_request ? info.request_quote : info.live_quote;
    end
  end

  // Find the action of each side against its target
  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      // verilator lint_off UNUSEDSIGNAL
      side_view_t info;
      // verilator lint_on UNUSEDSIGNAL
      logic reference_live;
      logic moved;
      info = decision_i.side[side];
      if (view[side].in_flight) begin
        reference_live = view[side].target != REF_NONE;
        unique case (view[side].target)
          REF_PENDING: moved = info.moved_pending;
          REF_PREVIOUS: moved = info.moved_previous;
          default: moved = info.moved_request;
        endcase
      end else begin
        reference_live = side_live[side];
        moved = view[side].live_from_request ? info.moved_request : info.moved_live;
      end
      if (!info.enable) begin
        action[side] = reference_live ? ACT_CANCEL : ACT_NOTHING;
      end else if (!reference_live) begin
        action[side] = ACT_NEW;
      end else if (side_refresh[side] || moved) begin
        action[side] = ACT_REPLACE;
      end else begin
        action[side] = ACT_NOTHING;
      end
    end
  end

  // Decide one side with the slots, tokens and beats left to it
  function automatic choice_t choose(
      input action_e side_action, input logic in_flight, input logic pending_valid,
      input logic pending_cancel, input logic position, input logic quote_slot,
      input logic cancel_slot, input logic token, input logic budget);
    choice_t result;
    logic    quote;
    result = '0;
    quote  = side_action == ACT_NEW || side_action == ACT_REPLACE;
    if (!in_flight) begin
      if (quote && !position) begin
        if (quote_slot && token && budget) begin
          result.issue = 1'b1;
          result.take = 1'b1;
          result.refresh_clear = 1'b1;
          result.owed_clear = 1'b1;
        end else begin
          result.throttle = 1'b1;
        end
      end else if (side_action == ACT_CANCEL) begin
        if (cancel_slot && budget) begin
          result.issue = 1'b1;
          result.owed_clear = 1'b1;
        end else begin
          result.throttle = 1'b1;
          result.owe = 1'b1;
        end
      end else if (side_action == ACT_NOTHING && !position) begin
        result.owed_clear = 1'b1;
      end
    end else begin
      if (quote && !position) begin
        if (pending_valid && !pending_cancel) begin
          result.store = 1'b1;
        end else if (token) begin
          result.store = 1'b1;
          result.take  = 1'b1;
        end else begin
          result.throttle = 1'b1;
        end
      end else if (side_action == ACT_CANCEL) begin
        result.store = !(pending_valid && pending_cancel);
      end else if (side_action == ACT_NOTHING && !position) begin
        result.clear = pending_valid;
      end
      result.supersede = pending_valid && (result.store || result.clear);
    end
    return result;
  endfunction

  // Count the resources left for each way the bid can use them
  always_comb begin
    logic [1:0] way_used;
    logic way_tokens;
    for (int unsigned way = 0; way < WAYS; way++) begin
      way_used = (way == WAY_ISSUED_QUOTE || way == WAY_ISSUED_CANCEL) ? 2'd1 : 2'd0;
      way_tokens = way == WAY_ISSUED_QUOTE || way == WAY_STORED_TOKEN;
      slot_quote[way] = free_count_i > (SI_W + 1)'(CFG.slot_reserve) + (SI_W + 1)'(way_used)
                     && free_count_i >= (SI_W + 1)'(2);
      slot_cancel[way] = free_count_i >= (SI_W + 1)'(2);
      token_ok[way] = token_available_i[way_tokens] && global_available_i[way_tokens];
      budget_ok[way] = 3'(direct_count_i) + 3'(way_used) + 3'(slack_i) + 3'(guard_i) <= 3'd2;
    end
  end

  assign active = decision_i.valid && !decision_i.stale && !kill_i;

  always_comb begin
    choice_t [WAYS-1:0] ask_way;

    choice[SIDE_BID] = choose(
      action[SIDE_BID],
      view[SIDE_BID].in_flight,
      view[SIDE_BID].pending_valid,
      view[SIDE_BID].pending_cancel,
      decision_i.position,
      free_count_i > (SI_W + 1)'(CFG.slot_reserve),
      free_count_i != '0,
      token_ok[WAY_NONE],
      budget_ok[WAY_NONE]
    );
    for (int unsigned way = 0; way < WAYS; way++) begin
      ask_way[way] = choose(
        action[SIDE_ASK],
        view[SIDE_ASK].in_flight,
        view[SIDE_ASK].pending_valid,
        view[SIDE_ASK].pending_cancel,
        decision_i.position,
        slot_quote[way],
        slot_cancel[way],
        token_ok[way],
        budget_ok[way]
      );
    end
    if (choice[SIDE_BID].issue) begin
      choice[SIDE_ASK] = choice[SIDE_BID].take ? ask_way[WAY_ISSUED_QUOTE]
                                               : ask_way[WAY_ISSUED_CANCEL];
    end else begin
      choice[SIDE_ASK] = choice[SIDE_BID].take ? ask_way[WAY_STORED_TOKEN] : ask_way[WAY_NONE];
    end
    if (!active) begin
      choice = '0;
    end
  end

  // Form the requests, pending entries and flag writes of the decision
  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      // verilator lint_off UNUSEDSIGNAL
      side_view_t info;
      // verilator lint_on UNUSEDSIGNAL
      logic quote;
      logic [SI_W-1:0] slot;
      info = decision_i.side[side];
      quote = action[side] == ACT_NEW || action[side] == ACT_REPLACE;
      slot = (side == 1) ? free_high_i : free_low_i;

      issued[side] = choice[side].issue;
      stored[side] = choice[side].store;
      throttled[side] = choice[side].throttle;
      superseded[side] = choice[side].supersede;
      owed[side] = choice[side].owe;

      alloc_o[side] = choice[side].issue;
      alloc_entry_o[side] = '{
          request: '{
              kind:
              (
              action[side] == ACT_NEW
              ) ?
              REQ_NEW
              : (
              action[side] == ACT_REPLACE
              ) ?
              REQ_REPLACE
              :
              REQ_CANCEL,
              quote: quote ? info.desired : live_quote[side],
              generation: decision_i.generation,
              seq_num: decision_i.seq_num,
              released: 1'b0,
              kill: 1'b0
          },
          live: side_live[side],
          live_quote: live_quote[side]
      };
      direct_push_o[side] = choice[side].issue;
      direct_slot_o[side] = slot;

      store_o[side] = choice[side].store;
      clear_o[side] = choice[side].clear;
      pending_slot_o[side] = view[side].slot;
      pending_entry_o[side] = '{
          valid: 1'b1,
          cancel: !quote,
          kill: 1'b0,
          quote: info.desired,
          generation: decision_i.generation,
          seq_num: decision_i.seq_num,
          bank: decision_i.bank,
          commits: decision_i.commits
      };

      refresh_clear_o[side] = choice[side].refresh_clear;
      owed_set_o[side] = choice[side].owe;
      owed_clear_o[side] = choice[side].owed_clear;

      effect[side] = '{
          alloc: choice[side].issue,
          alloc_cancel: !quote,
          store: choice[side].store,
          store_cancel: !quote,
          clear: choice[side].clear
      };
    end
    tokens = 2'(choice[SIDE_BID].take) + 2'(choice[SIDE_ASK].take);
  end

  assign taken_o = tokens;

  // Let the scanner take a third free slot, never on the decision's instrument
  always_comb begin
    scan_in_flight = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slots_i[slot].busy && slots_i[slot].status != SLOT_VOID
          && {slots_i[slot].instrument, slots_i[slot].side} == candidate_index_i) begin
        scan_in_flight = 1'b1;
      end
    end
    scan_blocked = (decision_i.valid && decision_i.instrument == candidate_index_i[SIDE_INDEX_W-1:1])
                || (ack_valid && {ack_i.instrument, ack_i.side} == candidate_index_i);
    scan_alloc_o = candidate_i && candidate_owed_i && !scan_in_flight && !scan_blocked
                && free_count_i >= (SI_W + 1)'(3)
                && release_count_i < (SI_W + 1)'(2);
    scan_slot = free_third_i;
    scan_entry_o = '{
        request: '{
            kind: REQ_CANCEL,
            quote: candidate_quote_i,
            generation: generation_i,
            seq_num: '0,
            released: 1'b0,
            kill: kill_i
        },
        live: 1'b1,
        live_quote: candidate_quote_i
    };
  end

  // Queue ack releases first, then the scanner
  assign release_push_o    = {scan_alloc_o, ack_valid && ack_action_o != ACK_FREE};
  assign release_slot_o    = {scan_slot, SI_W'(ack_i.slot)};

  // Write the flags of the ack step
  assign live_write_o      = ack_install_o || ack_clear_live_o;
  assign live_index_o      = {ack_i.instrument, ack_i.side};
  assign live_value_o      = ack_install_o;
  assign live_ram_write_o  = ack_install_o;
  assign live_ram_quote_o  = ack_entry.request.quote;
  assign refresh_ack_set_o = ack_refresh;

  // Remember this resolution for the next update
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ack_q         <= '0;
      last_fill_q        <= '0;
      last_decision_q    <= 1'b0;
      last_instrument_q  <= '0;
      last_effect_q      <= '0;
      last_alloc_q       <= '0;
      last_scan_q        <= 1'b0;
      last_scan_index_q  <= '0;
      last_scan_slot_q   <= '0;
      last_freed_q       <= '0;
      last_write_q       <= 1'b0;
      last_write_index_q <= '0;
      last_write_quote_q <= '0;
    end else begin
      last_ack_q        <= ack_effect;
      last_fill_q       <= '{valid: fill_i.valid, instrument: fill_i.instrument};
      last_decision_q   <= active;
      last_instrument_q <= decision_i.instrument;
      last_effect_q     <= effect;
      for (int unsigned side = 0; side < 2; side++) begin
        last_alloc_q[side] <= alloc_o[side] ? (SLOTS'(1) << direct_slot_o[side]) : '0;
      end
      last_scan_q        <= scan_alloc_o;
      last_scan_index_q  <= candidate_index_i;
      last_scan_slot_q   <= SLOTS'(1) << scan_slot;
      last_freed_q       <= unheld_i;
      last_write_q       <= ack_install_o;
      last_write_index_q <= {ack_i.instrument, ack_i.side};
      last_write_quote_q <= ack_entry.request.quote;
    end
  end

  assign last_write_o       = last_write_q;
  assign last_write_index_o = last_write_index_q;
  assign last_write_quote_o = last_write_quote_q;
  assign last_freed_o       = last_freed_q;
  assign last_decision_o    = last_decision_q;
  assign last_alloc_o       = last_alloc_q;
  assign last_scan_o        = last_scan_q;
  assign last_scan_slot_o   = last_scan_slot_q;

  // Count the outcome of the update and the events
  always_comb begin
    events_o = '0;
    if (decision_i.valid) begin
      if (decision_i.stale) begin
        events_o.out_stale = 2'd1;
      end else if (kill_i) begin
        events_o.out_killed = 2'd1;
      end else if (decision_i.mode_off) begin
        events_o.out_mode_off = 2'd1;
      end else if (!decision_i.fair) begin
        events_o.out_no_fair = 2'd1;
      end else if (decision_i.position) begin
        events_o.out_position = 2'd1;
      end else if (issued != '0) begin
        events_o.out_quoted = 2'd1;
      end else if (stored != '0) begin
        events_o.out_in_flight = 2'd1;
      end else if (throttled != '0) begin
        events_o.out_throttled = 2'd1;
      end else begin
        events_o.out_unchanged = 2'd1;
      end
    end
    events_o.replays = 2'(superseded[0]) + 2'(superseded[1]);
    events_o.owed       = 2'(owed[0]) + 2'(owed[1]);
    events_o.rejected   = 2'(ack_rejected);
    events_o.released   = 2'(ack_valid && ack_action_o != ACK_FREE);
    events_o.bad_ack    = 2'(ack_bad);
    events_o.dropped    = 2'(ack_dropped);
  end

  // Check that an ack on a side being decided acts on the slot the decision sees
  for (genvar side = 0; side < 2; side++) begin : g_checks
    assert property (@(posedge clk) disable iff (!rst_ni) active |-> ack_consistent[side])
    else $error("tmq_decision_resolve: ack slot differs from the decision's view");

    assert property (@(posedge clk) disable iff (!rst_ni)
      store_o[side] |-> view[side].in_flight && $onehot(
        view[side].slot
    ))
    else $error("tmq_decision_resolve: pending entry stored for a side not in flight");
  end

  // Check that scanner and decision never allocate one instrument together
  assert property (@(posedge clk) disable iff (!rst_ni)
    scan_alloc_o |-> !(active && decision_i.instrument == candidate_index_i[SIDE_INDEX_W-1:1]))
  else $error("tmq_decision_resolve: scanner and decision allocate one instrument");

endmodule
