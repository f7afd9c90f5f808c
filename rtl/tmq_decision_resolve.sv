// Resolution of acks, fills, limit pulls, decisions and the scanner

module tmq_decision_resolve
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type req_t = tmq_pkg::req_t,
    localparam int unsigned DQ_W = $clog2(DIRECT_DEPTH),
    localparam int unsigned RQ_W = $clog2(RELEASE_DEPTH)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input decision_t               decision_i,
    input side_state_t [      1:0] decision_state_i,
    input logic        [      1:0] ack_hit_i,
    input logic        [      1:0] fill_hit_i,
    input logic                    kill_i,
    input logic        [GEN_W-1:0] generation_i,

    input ack_step_t              ack_i,
    input side_state_t            ack_state_i,
    input logic                   ack_sent_before_i,
    input quote_t      [1:0][1:0] ack_entry_i,
    input logic                   ack_starved_i,

    input pull_evt_t pull_i,

    input logic                                candidate_i,
    input logic        [SIDE_INDEX_W-1:0]      candidate_index_i,
    input side_state_t                         candidate_state_i,
    input quote_t      [             1:0][1:0] candidate_entry_i,
    input logic                                candidate_starved_i,

    input side_mark_t  withdraw_i,
    input side_state_t withdraw_state_i,

    input  logic [1:0] token_available_i,
    output logic [1:0] taken_o,

    input logic [DQ_W:0] direct_count_i,
    input logic          slack_i,
    input logic          guard_i,
    input logic [RQ_W:0] release_count_i,

    output side_write_t  [4:0] write_o,
    output side_mark_t         pull_o,
    output quote_write_t       quote_write_o,

    output logic [1:0] direct_push_o,
    output req_t [1:0] direct_req_o,
    output logic [1:0] release_push_o,
    output req_t [1:0] release_req_o,

    output entry_evt_t replay_decision_o,
    output entry_evt_t replay_ack_o,
    output entry_evt_t replay_withdraw_o,

    output events_t events_o
);

  localparam int unsigned WRITE_ACK = 0;
  localparam int unsigned WRITE_BID = 1;
  localparam int unsigned WRITE_ASK = 2;
  localparam int unsigned WRITE_SCAN = 3;
  localparam int unsigned WRITE_WITHDRAW = 4;

  // Decision of one side
  typedef struct packed {
    side_state_t state;
    action_e     action;
    logic        issue;
    logic        take;
    logic        throttle;
    logic        owe;
    logic        flag;
  } side_result_t;

  logic         [             1:0] previous_valid_q;
  logic         [             1:0] previous_entry_q;
  quote_t       [             1:0] previous_quote_q;

  // Ack step
  logic                            ack_valid;
  logic                            ack_bad;
  logic                            ack_rejected;
  logic                            ack_sweep;
  logic                            ack_cancel;
  logic                            ack_push;
  logic                            ack_dropped;
  logic                            ack_replay;
  side_state_t                     ack_state;
  quote_t                          ack_quote;

  // Decision step
  logic                            active;
  side_state_t  [             1:0] view;
  quote_t       [             1:0] live_quote;
  logic         [             1:0] moved_live;
  logic         [             1:0] moved_request;
  side_result_t [             1:0] decided;
  logic         [             1:0] budget;
  logic         [             1:0] token;
  logic                            bid_request;

  // Scanner step
  logic                            scan_sweep;
  logic                            scan_eligible;
  logic                            scan_blocked;
  logic                            scan_issue;
  side_state_t                     scan_view;
  side_state_t                     scan_state;
  quote_t                          scan_quote;
  side_state_t                     withdraw_state;

  logic         [SIDE_INDEX_W-1:0] pull_index;

  assign pull_index = {pull_i.instrument, pull_i.side};

  // Apply the ack to its side
  always_comb begin
    side_state_t state;
    state = ack_state_i;

    ack_valid = ack_i.valid && ack_i.index_ok && state.in_flight && ack_sent_before_i;
    ack_bad = ack_i.valid && !ack_valid;
    ack_rejected = ack_valid && ack_i.status != ACK_ACCEPTED;
    ack_sweep = kill_i || ack_starved_i;

    // Install or clear the live quote
    state.in_flight = 1'b0;
    state.sent = 1'b0;
    unique case (ack_i.status)
      ACK_ACCEPTED: begin
        if (ack_state_i.cancel) begin
          state.live = 1'b0;
        end else begin
          state.live = 1'b1;
          state.pointer = !ack_state_i.pointer;
        end
      end
      ACK_REJECT_UNKNOWN: state.live = 1'b0;
      default: begin
        if (ack_state_i.cancel) begin
          state.owed = 1'b1;
        end else begin
          state.refresh = 1'b1;
        end
      end
    endcase
    if (!state.live) begin
      state.owed   = 1'b0;
      state.forced = 1'b0;
    end

    // Send the cancel after ack, or owe it when the release queue is full
    ack_cancel = state.live && (ack_state_i.cancel_after || ack_sweep);
    ack_push = ack_valid && ack_cancel && release_count_i < (RQ_W + 1)'(RELEASE_DEPTH);
    ack_dropped = ack_valid && ack_state_i.cancel_after && !state.live;
    ack_quote = ack_entry_i[ack_i.index[0]][state.pointer];
    if (ack_cancel) begin
      state.forced = state.forced || ack_sweep;
      if (ack_push) begin
        state.in_flight = 1'b1;
        state.cancel    = 1'b1;
        state.owed      = 1'b0;
      end else begin
        state.owed = 1'b1;
      end
    end
    ack_replay = ack_valid && (ack_rejected || (ack_state_i.requote_after && !kill_i));
    state.cancel_after = 1'b0;
    state.requote_after = 1'b0;

    // Pull the same side after the ack
    if (pull_i.valid && pull_index == ack_i.index) begin
      state = pull_side(state);
    end
    ack_state = state;
  end

  // Find each side of the update as the ack, fill and pull leave it
  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      side_state_t       state;
      logic              previous;
      logic        [1:0] moved;
      quote_t      [1:0] entry;

      if (ack_valid && ack_hit_i[side]) begin
        state = ack_state;
      end else begin
        state = decision_state_i[side];
        if (pull_i.valid && pull_index == {decision_i.instrument, side_e'(side)}) begin
          state = pull_side(state);
        end
      end
      if (fill_hit_i[side]) begin
        state.refresh = 1'b1;
      end
      view[side] = state;

      // Take the previous resolution's quote where it wrote this side
      for (int unsigned index = 0; index < 2; index++) begin
        previous = decision_i.same_previous && previous_valid_q[side]
                && previous_entry_q[side] == index[0];
        moved[index] = previous ? decision_i.side[side].moved_previous
                                : decision_i.side[side].moved_entry[index];
        entry[index] = previous ? previous_quote_q[side] : decision_i.side[side].entry[index];
      end
      moved_live[side] = moved[state.pointer];
      moved_request[side] = moved[!state.pointer];
      live_quote[side] = entry[state.pointer];
    end
  end

  // Compare a desired quote with its reference
  function automatic action_e act(input logic enable, input logic reference_live,
                                  input logic refresh, input logic moved);
    action_e action;
    if (!enable) begin
      action = reference_live ? ACT_CANCEL : ACT_NOTHING;
    end else if (!reference_live) begin
      action = ACT_NEW;
    end else if (refresh || moved) begin
      action = ACT_REPLACE;
    end else begin
      action = ACT_NOTHING;
    end
    return action;
  endfunction

  // Decide one side with the tokens and beats left to it
  function automatic side_result_t decide(
      input side_state_t state, input logic enable, input logic live_moved,
      input logic request_moved, input logic position, input logic token_ok, input logic budget_ok);
    side_result_t outcome;
    logic         quote;
    outcome = '0;
    outcome.state = state;
    if (!state.in_flight) begin
      outcome.action =
          act(enable && !(state.owed && state.forced), state.live, state.refresh, live_moved);
      quote = outcome.action inside {ACT_NEW, ACT_REPLACE};
      if (quote) begin
        if (position) begin
          outcome.action = ACT_NOTHING;
        end else if (token_ok && budget_ok) begin
          outcome.issue = 1'b1;
          outcome.take = 1'b1;
          outcome.state.in_flight = 1'b1;
          outcome.state.cancel = 1'b0;
          outcome.state.refresh = 1'b0;
          outcome.state.owed = 1'b0;
        end else begin
          outcome.throttle = 1'b1;
        end
      end else if (outcome.action == ACT_CANCEL) begin
        if (budget_ok) begin
          outcome.issue = 1'b1;
          outcome.state.in_flight = 1'b1;
          outcome.state.cancel = 1'b1;
          outcome.state.owed = 1'b0;
          outcome.state.forced = 1'b0;
        end else begin
          outcome.owe = 1'b1;
          outcome.state.owed = 1'b1;
        end
      end else if (!position && !state.forced) begin
        outcome.state.owed = 1'b0;
      end
    end else begin
      outcome.action = act(enable, !state.cancel, state.refresh, request_moved);
      quote = outcome.action inside {ACT_NEW, ACT_REPLACE};
      if (quote) begin
        outcome.flag = 1'b1;
        outcome.state.requote_after = 1'b1;
        if (!position && !state.forced) begin
          outcome.state.cancel_after = 1'b0;
        end
      end else if (outcome.action == ACT_CANCEL) begin
        outcome.flag = 1'b1;
        outcome.state.cancel_after = 1'b1;
        if (!position) begin
          outcome.state.requote_after = 1'b0;
        end
      end else if (!position) begin
        outcome.state.requote_after = 1'b0;
        if (!state.forced) begin
          outcome.state.cancel_after = 1'b0;
        end
      end
    end
    outcome.state.sent = outcome.state.sent && !outcome.issue;
    return outcome;
  endfunction

  assign active = decision_i.valid && !decision_i.stale && !kill_i;

  // Decide the bid, then the ask with what the bid left
  always_comb begin
    budget[SIDE_BID] = direct_count_i + (DQ_W + 1)'(slack_i) + (DQ_W + 1)'(guard_i)
                    <= (DQ_W + 1)'(2);
    token[SIDE_BID] = token_available_i[0];
    decided[SIDE_BID] = decide(
      view[SIDE_BID],
      decision_i.side[SIDE_BID].enable,
      moved_live[SIDE_BID],
      moved_request[SIDE_BID],
      decision_i.position,
      token[SIDE_BID],
      budget[SIDE_BID]
    );
    bid_request = decided[SIDE_BID].issue;
    budget[SIDE_ASK] = direct_count_i + (DQ_W + 1)'(bid_request) + (DQ_W + 1)'(slack_i)
                    + (DQ_W + 1)'(guard_i) <= (DQ_W + 1)'(2);
    token[SIDE_ASK] = token_available_i[decided[SIDE_BID].take];
    decided[SIDE_ASK] = decide(
      view[SIDE_ASK],
      decision_i.side[SIDE_ASK].enable,
      moved_live[SIDE_ASK],
      moved_request[SIDE_ASK],
      decision_i.position,
      token[SIDE_ASK],
      budget[SIDE_ASK]
    );
  end

  assign taken_o = active ? 2'(decided[SIDE_BID].take) + 2'(decided[SIDE_ASK].take) : 2'd0;

  // Send an owed cancel found by the scanner, with the side as steps 1 to 4 leave it. A valid
  // ack never meets the candidate, because a side picked while not in flight cannot have a
  // beat sent two cycles later, and the decision never works on the candidate's instrument.
  always_comb begin
    scan_view = candidate_state_i;
    if (pull_i.valid && pull_index == candidate_index_i) begin
      scan_view = pull_side(scan_view);
    end
    scan_sweep = kill_i || candidate_starved_i;
    scan_eligible = candidate_i && scan_view.live && !scan_view.in_flight
                 && (scan_view.owed || scan_sweep);
    scan_blocked = decision_i.valid && decision_i.instrument == candidate_index_i[SIDE_INDEX_W-1:1];
    scan_issue = scan_eligible && !scan_blocked
              && release_count_i + (RQ_W + 1)'(ack_push) < (RQ_W + 1)'(2);
    scan_quote = candidate_entry_i[candidate_index_i[0]][scan_view.pointer];
    scan_state = scan_view;
    scan_state.in_flight = 1'b1;
    scan_state.sent = 1'b0;
    scan_state.cancel = 1'b1;
    scan_state.owed = 1'b0;
    scan_state.forced = scan_view.forced || scan_sweep;
  end

  // Take a kill withdrawal of the cycle before out of flight
  always_comb begin
    withdraw_state = withdraw_state_i;
    withdraw_state.in_flight = 1'b0;
    withdraw_state.sent = 1'b0;
    withdraw_state.cancel_after = 1'b0;
    withdraw_state.requote_after = 1'b0;
    if (withdraw_state_i.live) begin
      withdraw_state.owed   = 1'b1;
      withdraw_state.forced = 1'b1;
    end
  end

  // Write the sides in step order
  always_comb begin
    write_o[WRITE_ACK] = '{valid: ack_valid, index: ack_i.index, state: ack_state};
    write_o[WRITE_BID] = '{
        valid: active,
        index: {decision_i.instrument, SIDE_BID},
        state: decided[SIDE_BID].state
    };
    write_o[WRITE_ASK] = '{
        valid: active,
        index: {decision_i.instrument, SIDE_ASK},
        state: decided[SIDE_ASK].state
    };
    write_o[WRITE_SCAN] = '{valid: scan_issue, index: candidate_index_i, state: scan_state};
    write_o[WRITE_WITHDRAW] = '{
        valid: withdraw_i.valid,
        index: withdraw_i.index,
        state: withdraw_state
    };
  end

  assign pull_o = '{valid: pull_i.valid, index: pull_index};

  // Write the desired quote into the free entry of every side not in flight
  always_comb begin
    quote_write_o.instrument = decision_i.instrument;
    for (int unsigned side = 0; side < 2; side++) begin
      quote_write_o.valid[side] = decision_i.valid && !view[side].in_flight;
      quote_write_o.entry[side] = !view[side].pointer;
      quote_write_o.quote[side] = decision_i.side[side].desired;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= '0;
      previous_entry_q <= '0;
      previous_quote_q <= '0;
    end else begin
      previous_valid_q <= quote_write_o.valid;
      previous_entry_q <= quote_write_o.entry;
      previous_quote_q <= quote_write_o.quote;
    end
  end

  // Form the requests
  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      req_t request;
      request = '0;
      unique case (decided[side].action)
        ACT_NEW: request.kind = REQ_NEW;
        ACT_REPLACE: request.kind = REQ_REPLACE;
        default: request.kind = REQ_CANCEL;
      endcase
      request.side = side_e'(side);
      request.slot = SLOT_W'({decision_i.instrument, side_e'(side)});
      request.instrument = decision_i.instrument;
      request.generation = decision_i.generation;
      request.seq_num = decision_i.seq_num;
      if (decided[side].action == ACT_CANCEL) begin
        request.price = live_quote[side].price;
        request.quantity = live_quote[side].quantity;
      end else begin
        request.price = decision_i.side[side].desired.price;
        request.quantity = decision_i.side[side].desired.quantity;
      end
      direct_push_o[side] = active && decided[side].issue;
      direct_req_o[side]  = request;
    end

    release_push_o = {scan_issue, ack_push};
    for (int unsigned port = 0; port < 2; port++) begin
      req_t                      request;
      logic   [SIDE_INDEX_W-1:0] index;
      quote_t                    quote;
      index = (port == 0) ? ack_i.index : candidate_index_i;
      quote = (port == 0) ? ack_quote : scan_quote;
      request = '0;
      request.kind = REQ_CANCEL;
      request.side = side_e'(index[0]);
      request.slot = SLOT_W'(index);
      request.instrument = index[SIDE_INDEX_W-1:1];
      request.generation = generation_i;
      request.price = quote.price;
      request.quantity = quote.quantity;
      release_req_o[port] = request;
    end
  end

  // Set the replay bits of this resolution
  always_comb begin
    logic replay;
    replay = active && !decision_i.mode_off && decision_i.fair
          && (decision_i.position || decided[SIDE_BID].throttle || decided[SIDE_ASK].throttle);
    replay_decision_o = '{valid: replay, instrument: decision_i.instrument};
    replay_ack_o = '{valid: ack_replay, instrument: ack_i.index[SIDE_INDEX_W-1:1]};
    replay_withdraw_o = '{
        valid: withdraw_i.valid,
        instrument: withdraw_i.index[SIDE_INDEX_W-1:1]
    };
  end

  // Count the outcome of the update and the events
  always_comb begin
    logic [1:0] issued;
    logic [1:0] flagged;
    logic [1:0] throttled;
    issued = {decided[SIDE_ASK].issue, decided[SIDE_BID].issue};
    flagged = {decided[SIDE_ASK].flag, decided[SIDE_BID].flag};
    throttled = {
      decided[SIDE_ASK].throttle || decided[SIDE_ASK].owe,
      decided[SIDE_BID].throttle || decided[SIDE_BID].owe
    };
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
      end else if (flagged != '0) begin
        events_o.out_in_flight = 2'd1;
      end else if (throttled != '0) begin
        events_o.out_throttled = 2'd1;
      end else begin
        events_o.out_unchanged = 2'd1;
      end
    end
    if (active) begin
      events_o.owed = 2'(decided[SIDE_BID].owe) + 2'(decided[SIDE_ASK].owe);
    end
    events_o.rejected = 2'(ack_rejected);
    events_o.released = 2'(ack_push);
    events_o.bad_ack  = 2'(ack_bad);
    events_o.dropped  = 2'(ack_dropped) + 2'(withdraw_i.valid);
    events_o.starved  = 2'(ack_push && ack_starved_i) + 2'(scan_issue && candidate_starved_i);
  end

  // Check that every request starts on a side that is not in flight
  for (genvar side = 0; side < 2; side++) begin : g_checks
    assert property (@(posedge clk) disable iff (!rst_ni)
      direct_push_o[side] |-> !view[side].in_flight)
    else $error("tmq_decision_resolve: request issued on a side already in flight");

    // Check that a decided cancel is issued or left owed or pending
    assert property (@(posedge clk) disable iff (!rst_ni)
      active && decided[side].action == ACT_CANCEL
        |-> decided[side].issue || write_o[WRITE_BID+side].state.owed
            || write_o[WRITE_BID+side].state.cancel_after)
    else $error("tmq_decision_resolve: decided cancel dropped");

    // Check that every request carries the generation of its update
    assert property (@(posedge clk) disable iff (!rst_ni)
      direct_push_o[side] |-> direct_req_o[side].generation == decision_i.generation)
    else $error("tmq_decision_resolve: request with a foreign generation");
  end

  assert property (@(posedge clk) disable iff (!rst_ni)
    scan_issue |-> !(ack_valid && ack_i.index == candidate_index_i))
  else $error("tmq_decision_resolve: owed cancel on the side of this cycle's ack");

  // Check that a withdrawal finds its queued quote in flight
  assert property (@(posedge clk) disable iff (!rst_ni)
    withdraw_i.valid |-> withdraw_state_i.in_flight && !withdraw_state_i.sent
      && !withdraw_state_i.cancel)
  else $error("tmq_decision_resolve: withdrawn request was not a queued quote");

  // Check that a cancel after ack on a live side is sent or left owed
  assert property (@(posedge clk) disable iff (!rst_ni)
    ack_valid && ack_cancel |-> ack_push || ack_state.owed)
  else $error("tmq_decision_resolve: cancel after ack dropped");

  // Check that a requote after ack always asks for a replay
  assert property (@(posedge clk) disable iff (!rst_ni)
    ack_valid && ack_state_i.requote_after && !kill_i |-> replay_ack_o.valid)
  else $error("tmq_decision_resolve: requote after ack without a replay");

  // Check that the kill stops every quote and every requote
  assert property (@(posedge clk) disable iff (!rst_ni)
    kill_i |-> direct_push_o == '0 && taken_o == '0)
  else $error("tmq_decision_resolve: quote issued under the kill");

  // Check that every write stays inside the sides
  for (genvar writer = 0; writer < 5; writer++) begin : g_write_checks
    assert property (@(posedge clk) disable iff (!rst_ni)
      write_o[writer].valid |-> 32'(write_o[writer].index) < 2 * CFG.instruments)
    else $error("tmq_decision_resolve: side written outside the instruments");
  end

  assert property (@(posedge clk) disable iff (!rst_ni)
    scan_issue |-> scan_state.cancel && scan_state.in_flight)
  else $error("tmq_decision_resolve: scanner request is not a cancel");

  // Check that the scanner issues only on a live side out of flight, never beside a decision
  // of the same instrument, and that a valid ack ends its flight unless its own cancel goes out
  assert property (@(posedge clk) disable iff (!rst_ni)
    scan_issue |-> scan_view.live && !scan_view.in_flight)
  else $error("tmq_decision_resolve: owed cancel issued on a side in flight or not live");

  assert property (@(posedge clk) disable iff (!rst_ni)
    scan_issue |-> !(decision_i.valid
                     && decision_i.instrument == candidate_index_i[SIDE_INDEX_W-1:1]))
  else $error("tmq_decision_resolve: owed cancel beside a decision of its instrument");

  assert property (@(posedge clk) disable iff (!rst_ni)
    ack_valid |-> !ack_state.in_flight || ack_push)
  else $error("tmq_decision_resolve: ack left its side in flight");

endmodule
