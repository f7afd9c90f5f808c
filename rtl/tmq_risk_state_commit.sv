// Risk state commit

module tmq_risk_state_commit
  import tmq_risk_pkg::*;
  import tmq_risk_state_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input stage_event_t event_i,
    input row_t         row_i,

    input check_t                       check_i,
    input logic                         kill_i,
    input logic   [OPEN_NOTIONAL_W-1:0] open_notional_i,
    input logic   [        TOKEN_W-1:0] tokens_i,

    output logic               write_o,
    output logic [INSTR_W-1:0] write_instrument_o,
    output row_t               row_o,

    output logic                  add_o,
    output logic [NOTIONAL_W-1:0] notional_o,

    output logic               release_o,
    output logic [PRICE_W-1:0] live_price_o,
    output logic [  QTY_W-1:0] live_release_o,
    output logic [PRICE_W-1:0] flight_price_o,
    output logic [ OPEN_W-1:0] flight_release_o,

    output logic               load_tokens_o,
    output logic               load_refill_o,
    output logic               load_burst_o,
    output logic [TOKEN_W-1:0] value_o,

    output outcome_t      outcome_o,
    output state_events_t events_o,
    output query_t        query_o
);

  localparam logic signed [POS_W-1:0] POSITION_MAX = {1'b0, {(POS_W - 1) {1'b1}}};
  localparam logic signed [POS_W-1:0] POSITION_MIN = {1'b1, {(POS_W - 1) {1'b0}}};

  // Commit A results that commit B selects from
  typedef struct packed {
    logic signed [EXPOSURE_W-1:0] exposure;
    logic                         crosses;
    logic [OPEN_W-1:0]            open_plus;
    logic [OPEN_W-1:0]            flight_quantity;
    logic                         live_cleared;
    logic [QTY_W-1:0]             live_less;
    logic [QTY_W-1:0]             live_excess;
    logic                         open_cleared;
    logic [OPEN_W-1:0]            open_less;
    logic [OPEN_W-1:0]            open_excess;
    logic signed [POS_W:0]        position_sum;
  } sums_t;

  // Commit A
  // verilator lint_off UNUSEDSIGNAL
  // Commit A reads the quantities of the own side and the prices of the other.
  side_state_t                    own_a;
  side_state_t                    other_a;
  // verilator lint_on UNUSEDSIGNAL
  logic                           other_flight_open;
  logic          [       QTY_W:0] live_difference;
  logic          [      OPEN_W:0] open_difference;
  logic signed   [EXPOSURE_W-1:0] position_wide;
  logic signed   [EXPOSURE_W-1:0] open_wide;
  sums_t                          sums_a;

  // Commit B
  // verilator lint_off UNUSEDSIGNAL
  // The fill quantity and the request quantity have been used up in commit A.
  stage_event_t                   event_b;
  // verilator lint_on UNUSEDSIGNAL
  row_t                           row_b;
  sums_t                          sums_b;
  side_state_t                    own_b;
  logic                           request_b;
  logic                           opens_b;
  logic                           ack_b;
  logic                           fill_b;
  logic                           kill_b;
  logic                           command_b;
  logic signed   [   LIMIT_W+1:0] threshold;
  logic                           exposure_over;
  logic                           credit_over;
  logic          [     REASONS:1] fail;
  logic                           pass;
  reason_e                        reason;
  side_state_t                    side_next;
  row_t                           row_next;
  logic                           live_release;
  outcome_t                       outcome;
  state_events_t                  events;
  query_t                         query;

  // Outputs in the write stage
  outcome_t                       outcome_q;
  state_events_t                  events_q;
  query_t                         query_q;

  // Pick the event's own side and the opposite one
  assign own_a = row_i.sides[event_i.side];
  assign other_a = row_i.sides[~event_i.side];
  assign other_flight_open = other_a.flight inside {FLIGHT_NEW, FLIGHT_REPLACE};

  // Subtract the fill from the live and open quantities
  assign live_difference = {1'b0, own_a.live_quantity} - {1'b0, event_i.fill_size};
  assign open_difference = {1'b0, own_a.open_quantity} - {2'b0, event_i.fill_size};

  // Sign-extend the position for the exposure sums
  assign position_wide = $signed({{2{row_i.position[POS_W-1]}}, row_i.position});
  assign open_wide = $signed(EXPOSURE_W'(own_a.open_quantity));

  always_comb begin
    sums_a = '0;

    // Sum position and open quantity of the own side
    if (event_i.side == SIDE_BID) begin
      sums_a.exposure = position_wide + open_wide;
    end else begin
      sums_a.exposure = open_wide - position_wide;
    end

    // Compare with the opposite side's live and in-flight prices
    if (event_i.side == SIDE_BID) begin
      sums_a.crosses = (other_a.live && event_i.price >= other_a.live_price) ||
          (other_flight_open && event_i.price >= other_a.flight_price);
    end else begin
      sums_a.crosses = (other_a.live && event_i.price <= other_a.live_price) ||
          (other_flight_open && event_i.price <= other_a.flight_price);
    end

    sums_a.open_plus = own_a.open_quantity + OPEN_W'(event_i.quantity);
    sums_a.flight_quantity = own_a.open_quantity - OPEN_W'(own_a.live_quantity);

    sums_a.live_cleared = live_difference[QTY_W];
    sums_a.live_less = live_difference[QTY_W-1:0];
    sums_a.live_excess = event_i.fill_size - own_a.live_quantity;
    sums_a.open_cleared = open_difference[OPEN_W];
    sums_a.open_less = open_difference[OPEN_W-1:0];
    sums_a.open_excess = OPEN_W'(event_i.fill_size) - own_a.open_quantity;

    sums_a.position_sum = $signed({row_i.position[POS_W-1], row_i.position}) +
        $signed({{(POS_W + 1 - QTY_W) {event_i.fill_quantity[QTY_W-1]}}, event_i.fill_quantity});
  end

  // Register commit A
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_b <= '0;
    end else begin
      event_b <= event_i;
    end
  end

  always_ff @(posedge clk) begin
    if (event_i.valid) begin
      row_b  <= row_i;
      sums_b <= sums_a;
    end
  end

  // Commit B: decode
  assign own_b = row_b.sides[event_b.side];
  assign request_b = event_b.valid && event_b.kind == EVENT_REQUEST;
  assign opens_b = event_b.request inside {REQ_NEW, REQ_REPLACE};
  assign ack_b = event_b.valid && event_b.kind == EVENT_ACK;
  assign fill_b = event_b.valid && event_b.kind == EVENT_FILL;
  assign kill_b = event_b.valid && event_b.kind == EVENT_KILL;
  assign command_b = event_b.valid && event_b.kind == EVENT_COMMAND;

  // Compare against the thresholds, the open notional and the bucket
  assign threshold = (event_b.side == SIDE_BID) ? check_i.long_threshold : check_i.short_threshold;
  assign exposure_over = $signed(sums_b.exposure) > $signed(EXPOSURE_W'(threshold));
  assign credit_over = $signed({2'b00, open_notional_i}) > $signed(check_i.credit_threshold);

  // Collect the failing checks. A cancel sees only the first two.
  always_comb begin
    fail = '0;
    fail[REASON_MALFORMED] = event_b.malformed;
    fail[REASON_IN_FLIGHT] = own_b.flight != FLIGHT_NONE;
    if (opens_b) begin
      fail[REASON_LIVE]       = event_b.request == REQ_NEW && own_b.live;
      fail[REASON_KILL]       = kill_i;
      fail[REASON_DISABLED]   = check_i.disabled;
      fail[REASON_QUANTITY]   = check_i.quantity_fail;
      fail[REASON_PRICE]      = check_i.price_fail;
      fail[REASON_NOTIONAL]   = check_i.notional_fail;
      fail[REASON_SELF_CROSS] = check_i.self_cross && sums_b.crosses;
      fail[REASON_LONG]       = event_b.side == SIDE_BID && exposure_over;
      fail[REASON_SHORT]      = event_b.side == SIDE_ASK && exposure_over;
      fail[REASON_CREDIT]     = credit_over;
      fail[REASON_RATE]       = tokens_i < TOKEN;
    end
  end

  assign pass = request_b && !(|fail);

  // Report the first failing check
  always_comb begin
    reason = REASON_NONE;
    for (int unsigned index = REASONS; index >= 1; index--) begin
      if (fail[index]) begin
        reason = reason_e'(index);
      end
    end
  end

  // Update the own side of the row
  always_comb begin
    side_next = own_b;
    row_next  = row_b;
    unique case (event_b.kind)
      EVENT_REQUEST: begin
        if (pass && opens_b) begin
          side_next.open_quantity = sums_b.open_plus;
          side_next.flight        = (event_b.request == REQ_NEW) ? FLIGHT_NEW : FLIGHT_REPLACE;
          side_next.flight_price  = event_b.price;
        end else if (pass) begin
          side_next.flight = FLIGHT_CANCEL;
        end
      end
      EVENT_ACK: begin
        if (own_b.flight != FLIGHT_NONE) begin
          side_next.flight = FLIGHT_NONE;
          if (event_b.status == ACK_ACCEPTED && own_b.flight == FLIGHT_NEW) begin
            side_next.live          = 1'b1;
            side_next.live_quantity = own_b.open_quantity[QTY_W-1:0];
            side_next.live_price    = own_b.flight_price;
          end else if (event_b.status == ACK_ACCEPTED && own_b.flight == FLIGHT_REPLACE) begin
            side_next.live          = 1'b1;
            side_next.live_quantity = sums_b.flight_quantity[QTY_W-1:0];
            side_next.open_quantity = sums_b.flight_quantity;
            side_next.live_price    = own_b.flight_price;
          end else if (event_b.status == ACK_ACCEPTED ||
                       (event_b.status == ACK_REJECT_UNKNOWN && own_b.flight != FLIGHT_NEW)) begin
            side_next.live          = 1'b0;
            side_next.live_quantity = '0;
            side_next.open_quantity = '0;
          end else begin
            side_next.open_quantity = OPEN_W'(own_b.live_quantity);
          end
        end
      end
      EVENT_KILL: begin
        side_next.flight        = FLIGHT_NONE;
        side_next.open_quantity = OPEN_W'(own_b.live_quantity);
      end
      EVENT_FILL: begin
        side_next.live_quantity = sums_b.live_cleared ? '0 : sums_b.live_less;
        side_next.open_quantity = sums_b.open_cleared ? '0 : sums_b.open_less;
        if (sums_b.position_sum[POS_W] != sums_b.position_sum[POS_W-1]) begin
          row_next.position = sums_b.position_sum[POS_W] ? POSITION_MIN : POSITION_MAX;
        end else begin
          row_next.position = sums_b.position_sum[POS_W-1:0];
        end
      end
      default: begin
        if (event_b.op == CMD_RESET) begin
          side_next = '0;
        end else if (event_b.op == CMD_POSITION) begin
          row_next.position = event_b.value[POS_W-1:0];
        end
      end
    endcase
    row_next.sides[event_b.side] = side_next;
  end

  assign write_o            = event_b.writes;
  assign write_instrument_o = event_b.instrument;
  assign row_o              = row_next;

  // Add the notional of a passing new or replace
  assign add_o              = pass && opens_b;
  assign notional_o         = check_i.notional;

  // Pick the released quantities at the prices before the update
  always_comb begin
    live_release     = 1'b0;
    live_release_o   = '0;
    flight_release_o = '0;
    if (ack_b && !event_b.malformed && own_b.flight != FLIGHT_NONE) begin
      if (event_b.status == ACK_ACCEPTED) begin
        live_release = own_b.flight != FLIGHT_NEW;
        if (own_b.flight == FLIGHT_CANCEL) begin
          flight_release_o = sums_b.flight_quantity;
        end
      end else if (event_b.status == ACK_REJECT_UNKNOWN && own_b.flight != FLIGHT_NEW) begin
        live_release     = 1'b1;
        flight_release_o = sums_b.flight_quantity;
      end else begin
        flight_release_o = sums_b.flight_quantity;
      end
    end else if (kill_b) begin
      flight_release_o = sums_b.flight_quantity;
    end else if (fill_b && !event_b.malformed) begin
      if (!sums_b.live_cleared) begin
        live_release_o = event_b.fill_size;
      end else begin
        live_release = 1'b1;
        flight_release_o = sums_b.open_cleared ? sums_b.flight_quantity :
            OPEN_W'(sums_b.live_excess);
      end
    end else if (command_b && event_b.op == CMD_RESET) begin
      live_release     = 1'b1;
      flight_release_o = sums_b.flight_quantity;
    end
    if (live_release) begin
      live_release_o = own_b.live_quantity;
    end
  end

  assign release_o      = event_b.writes && !request_b;
  assign live_price_o   = own_b.live_price;
  assign flight_price_o = own_b.flight_price;

  // Hand bucket commands on
  assign load_tokens_o  = command_b && event_b.op == CMD_TOKENS;
  assign load_refill_o  = command_b && event_b.op == CMD_REFILL;
  assign load_burst_o   = command_b && event_b.op == CMD_BURST;
  assign value_o        = event_b.value[TOKEN_W-1:0];

  // Build the outcome
  always_comb begin
    outcome            = '0;
    outcome.valid      = event_b.valid;
    outcome.kind       = OUTCOME_NONE;
    outcome.reason     = REASON_NONE;
    outcome.instrument = event_b.instrument;
    outcome.side       = event_b.side;
    outcome.slot       = event_b.slot;
    outcome.payload    = event_b.payload;
    unique case (event_b.kind)
      EVENT_REQUEST: begin
        outcome.kind   = pass ? OUTCOME_PASS : OUTCOME_REJECT;
        outcome.reason = reason;
      end
      EVENT_KILL: begin
        outcome.kind      = OUTCOME_REJECT;
        outcome.converted = 1'b1;
        outcome.reason    = REASON_KILL;
      end
      EVENT_ACK: begin
        outcome.kind = OUTCOME_ACK;
      end
      EVENT_FILL: begin
        outcome.kind = OUTCOME_FILL;
      end
      default: begin
        outcome.kind = OUTCOME_NONE;
      end
    endcase
  end

  // Count the event
  always_comb begin
    events                = '0;
    events.reason         = REASON_NONE;
    events.passed_new     = pass && event_b.request == REQ_NEW;
    events.passed_replace = pass && event_b.request == REQ_REPLACE;
    events.passed_cancel  = pass && event_b.request == REQ_CANCEL;
    events.ack            = ack_b;
    events.fill           = fill_b;
    if (request_b && !pass) begin
      events.reject = 1'b1;
      events.reason = reason;
    end else if (kill_b) begin
      events.reject = 1'b1;
      events.reason = REASON_KILL;
    end
    events.ack_idle       = ack_b && !event_b.malformed && own_b.flight == FLIGHT_NONE;
    events.ack_malformed  = ack_b && event_b.malformed;
    events.fill_malformed = fill_b && event_b.malformed;
    if (fill_b && !event_b.malformed && sums_b.open_cleared) begin
      events.unmatched = sums_b.open_excess;
    end
  end

  // Read the row back
  always_comb begin
    query       = '0;
    query.valid = command_b && event_b.op == CMD_QUERY;
    query.row   = row_b;
  end

  // Register the results for the write stage
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_q <= '0;
      events_q  <= '0;
      query_q   <= '0;
    end else begin
      outcome_q <= outcome;
      events_q  <= events;
      if (query.valid) begin
        query_q <= query;
      end else begin
        query_q.valid <= 1'b0;
      end
    end
  end

  assign outcome_o = outcome_q;
  assign events_o  = events_q;
  assign query_o   = query_q;

  // One request in flight per side: a passing request finds the side idle
  assert property (@(posedge clk) disable iff (!rst_ni) pass |-> own_b.flight == FLIGHT_NONE)
  else $error("tmq_risk_state_commit: request passed with one in flight");

  // A flight ends before another begins
  assert property (@(posedge clk) disable iff (!rst_ni)
    event_b.writes && own_b.flight != FLIGHT_NONE && side_next.flight != FLIGHT_NONE |->
      side_next.flight == own_b.flight)
  else $error("tmq_risk_state_commit: in-flight kind changed without an answer");

  // Side invariants of every row written
  for (genvar side = 0; side < 2; side++) begin : g_side_checks
    assert property (@(posedge clk) disable iff (!rst_ni)
      event_b.writes |-> row_next.sides[side].open_quantity >=
        OPEN_W'(row_next.sides[side].live_quantity))
    else $error("tmq_risk_state_commit: open quantity below the live quantity");

    assert property (@(posedge clk) disable iff (!rst_ni)
      event_b.writes && !(row_next.sides[side].flight inside {FLIGHT_NEW, FLIGHT_REPLACE}) |->
        row_next.sides[side].open_quantity == OPEN_W'(row_next.sides[side].live_quantity))
    else $error("tmq_risk_state_commit: open quantity differs from live without a new in flight");

    assert property (@(posedge clk) disable iff (!rst_ni)
      event_b.writes && !row_next.sides[side].live |-> row_next.sides[side].live_quantity == '0)
    else $error("tmq_risk_state_commit: live quantity on a side that is not live");
  end

  // Quantities copied into 32-bit fields fit
  assert property (@(posedge clk) disable iff (!rst_ni)
    ack_b && !event_b.malformed && own_b.flight == FLIGHT_NEW |-> !own_b.open_quantity[QTY_W])
  else $error("tmq_risk_state_commit: new order above 32 bits");

  // Known controls
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(
      {event_b.valid, event_b.writes}
  ))
  else $error("tmq_risk_state_commit: event valid unknown");

  assert property (@(posedge clk) disable iff (!rst_ni) event_b.valid |-> !$isunknown(
      {pass, outcome.kind, events}
  ))
  else $error("tmq_risk_state_commit: decision unknown");

endmodule
