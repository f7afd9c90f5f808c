// Level book unit testbench

module tmq_book_levels_tb;
  // Scenarios read only the status fields of their case, and instrument and delta arguments are
  // plain integers of which the low bits count
  /* verilator lint_off UNUSEDSIGNAL */
  import tmq_book_pkg::*;

  localparam int unsigned DUTS = 2;
  localparam bit SMALL = 1'b0;
  localparam bit FULL = 1'b1;
  localparam int unsigned RESULT_LATENCY = 4;
  localparam int unsigned EVENT_LATENCY_MAX = 4;
  localparam int unsigned MAX_INSTRUMENTS = 1 << INSTR_W;
  localparam int unsigned DETAIL_LIMIT = 10;

  // Four levels a side over four instruments. The order table sizes do not reach this unit.
  localparam cfg_t CFG_SMALL = '{instruments: 4, sets: 16, ways: 4, stash: 2, levels: 4};

  // Result of one operation as the reference model predicts it
  typedef struct {
    level_op_t      op;
    bit             result;
    bit             publish;
    book_t          record;
    bit             query;
    query_t         status;
    levels_events_t events;
  } expect_t;

  // Order that the stimulus holds resting, as a feed would
  typedef struct {
    side_e       side;
    logic [31:0] price;
    logic [31:0] quantity;
  } order_t;

  // Clock at 575 MHz, period 1.739 ns
  logic clk = 1'b0;
  always begin
    #0.870 clk = 1'b1;
    #0.869 clk = 1'b0;
  end

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // verilator lint_off SYNCASYNCNET
  // Each build's reset is asynchronous in the design and sampled by its assertions.
  logic [DUTS-1:0] rst_n = '0;
  // verilator lint_on SYNCASYNCNET
  level_op_t level_op[DUTS];
  logic [DUTS-1:0] result_valid;
  logic [DUTS-1:0] result_publish;
  book_t result_record[DUTS];
  logic [DUTS-1:0] query_valid;
  query_t query[DUTS];
  logic [DUTS-1:0] init_done;
  levels_events_t events[DUTS];

  tmq_book_levels #(
      .CFG(CFG_SMALL)
  ) u_small (
      .clk             (clk),
      .rst_ni          (rst_n[SMALL]),
      .level_op_i      (level_op[SMALL]),
      .result_valid_o  (result_valid[SMALL]),
      .result_publish_o(result_publish[SMALL]),
      .result_record_o (result_record[SMALL]),
      .query_valid_o   (query_valid[SMALL]),
      .query_o         (query[SMALL]),
      .init_done_o     (init_done[SMALL]),
      .events_o        (events[SMALL])
  );

  tmq_book_levels #(
      .CFG(CFG_DEFAULT)
  ) u_full (
      .clk             (clk),
      .rst_ni          (rst_n[FULL]),
      .level_op_i      (level_op[FULL]),
      .result_valid_o  (result_valid[FULL]),
      .result_publish_o(result_publish[FULL]),
      .result_record_o (result_record[FULL]),
      .query_valid_o   (query_valid[FULL]),
      .query_o         (query[FULL]),
      .init_done_o     (init_done[FULL]),
      .events_o        (events[FULL])
  );

  // Sizes and slot phase per build
  int unsigned instruments[DUTS];
  int unsigned levels[DUTS];
  longint release_cycle[DUTS];
  longint last_issue[DUTS];
  bit in_reset[DUTS];
  longint reset_cycle[DUTS];
  logic [INSTR_W-1:0] last_op_instrument[DUTS];
  int unsigned slot_phase = 0;
  bit calm = 1'b0;
  bit at_once = 1'b0;

  // Expected results by due cycle, expected events by issue cycle
  expect_t expected_at[DUTS][longint];
  levels_events_t events_of[DUTS][longint];
  int unsigned event_mismatches[DUTS][EVENT_LATENCY_MAX+1];
  string event_first_error[DUTS][EVENT_LATENCY_MAX+1];
  int unsigned events_seen[DUTS];

  // Sequence number of the last record seen per instrument, 0 before the first
  logic [31:0] last_seq_seen[DUTS][MAX_INSTRUMENTS];

  // Stimulus state per build
  order_t resting[DUTS][MAX_INSTRUMENTS][$];
  logic [31:0] mid_price[DUTS][MAX_INSTRUMENTS];

  // Tallies of the scenario that runs
  string scenario = "none";
  int unsigned checks;
  int unsigned mismatches;
  int unsigned ops_issued;
  int unsigned publishes;
  int unsigned pushes;
  int unsigned shorts;
  int unsigned queries;
  int unsigned back_to_back;
  int unsigned empty_views;
  int passed = 0;
  int failed = 0;

  // Reference model, one per build, driven one operation at a time
  tmq_book_model_pkg::tmq_book_model model[DUTS];
  book_t view_before_replace[DUTS];

  function automatic void model_reset(bit dut);
    if (model[dut] == null) model[dut] = new((dut == SMALL) ? CFG_SMALL : CFG_DEFAULT);
    else model[dut].reset();
  endfunction

  // Status of an instrument in the query's layout
  function automatic query_t model_status(bit dut, int unsigned instrument);
    query_t status;
    model[dut].query(instrument);
    status.bid_count = model[dut].query_result.book[4:0];
    status.ask_count = model[dut].query_result.book[12:8];
    status.bid_unranked = model[dut].query_result.book[16];
    status.ask_unranked = model[dut].query_result.book[17];
    status.bid_degraded = model[dut].query_result.book[18];
    status.ask_degraded = model[dut].query_result.book[19];
    status.inexact = model[dut].query_result.book[20];
    status.orders = model[dut].query_result.orders[ORDERS_W-1:0];
    status.seq_num = model[dut].query_result.seq_num;
    return status;
  endfunction

  // Apply one operation to the model and return the result, status and events it predicts.
  // The order count moves by the operation's delta here, because this unit only counts.
  function automatic expect_t model_apply(bit dut, level_op_t op);
    tmq_book_model_pkg::tmq_book_model m;
    expect_t want;
    book_t view_before;
    int unsigned instrument;
    logic [31:0] pushes_before;
    logic [31:0] shorts_before;
    int orders_before;
    m = model[dut];
    want.op = op;
    instrument = int'(op.instrument);
    want.result = !op.replace_first;
    want.publish = 1'b0;
    want.record = '0;
    want.query = op.kind == LEVEL_QUERY;
    want.status = '0;
    want.events = '0;
    pushes_before = m.counters[COUNT_UNRANKED_PUSH];
    shorts_before = m.counters[COUNT_LEVEL_SHORT];
    orders_before = int'(m.orders_of[instrument]);
    view_before = op.replace_second ? view_before_replace[dut] : m.view(instrument);
    if (op.replace_first) view_before_replace[dut] = view_before;

    // Quantity, marks and the order count
    case (op.kind)
      LEVEL_INCREASE: m.increase(instrument, op.side, op.price, op.quantity);
      LEVEL_DECREASE: m.decrease(instrument, op.side, op.price, op.quantity);
      default: ;
    endcase
    if (op.mark_inexact) m.inexact[instrument] = 1'b1;
    m.orders_of[instrument] = 32'(orders_before + int'(op.order_delta));
    want.events.live_delta  = DELTA_W'(int'(op.order_delta));

    // Clear keeps the sequence number, and a query reads the status left before it
    if (op.kind == LEVEL_CLEAR) begin
      m.clear(instrument);
      m.orders_of[instrument] = 0;
      want.events.live_delta  = DELTA_W'(-orders_before);
    end else if (op.kind == LEVEL_QUERY) begin
      want.status = model_status(dut, instrument);
    end else if (!op.replace_first) begin
      m.publish(instrument, view_before);
    end
    want.events.live_valid = want.events.live_delta != '0;
    want.events.unranked_push = m.counters[COUNT_UNRANKED_PUSH] != pushes_before;
    want.events.level_short = m.counters[COUNT_LEVEL_SHORT] != shorts_before;

    // Take the record the operation published
    if (m.published.size() != 0) begin
      want.publish = 1'b1;
      want.record  = m.published.pop_front();
    end
    return want;
  endfunction

  // Text helpers

  function automatic string side_text(side_e side);
    return (side == SIDE_BID) ? "bid" : "ask";
  endfunction

  function automatic string kind_text(level_kind_e kind);
    case (kind)
      LEVEL_NONE: return "none";
      LEVEL_INCREASE: return "increase";
      LEVEL_DECREASE: return "decrease";
      LEVEL_CLEAR: return "clear";
      LEVEL_QUERY: return "query";
      default: return "unknown";
    endcase
  endfunction

  function automatic string op_text(level_op_t op);
    return $sformatf(
        "%s instr %0d %s %0d@%0d%s%s%s delta %0d",
        kind_text(
            op.kind
        ),
        op.instrument,
        side_text(
            op.side
        ),
        op.quantity,
        op.price,
        op.mark_inexact ? " inexact" : "",
        op.replace_first ? " replace-first" : "",
        op.replace_second ? " replace-second" : "",
        op.order_delta
    );
  endfunction

  function automatic string book_text(book_t book);
    string text;
    text = $sformatf("instr %0d seq %0d bid", book.instrument, book.seq_num);
    for (int l = 0; l < 3; l++)
    text = {text, $sformatf(" %0d@%0d", book.bid[l].quantity, book.bid[l].price)};
    text = {text, " ask"};
    for (int l = 0; l < 3; l++)
    text = {text, $sformatf(" %0d@%0d", book.ask[l].quantity, book.ask[l].price)};
    if (book.reserved != '0) text = {text, $sformatf(" reserved %h", book.reserved)};
    return text;
  endfunction

  function automatic string status_text(query_t status);
    return $sformatf(
        "ranked %0d/%0d unranked %b%b degraded %b%b inexact %b orders %0d seq %0d",
        status.bid_count,
        status.ask_count,
        status.bid_unranked,
        status.ask_unranked,
        status.bid_degraded,
        status.ask_degraded,
        status.inexact,
        status.orders,
        status.seq_num
    );
  endfunction

  function automatic string dut_text(bit dut);
    return (dut == SMALL) ? "small" : "full";
  endfunction

  function automatic void mismatch(bit dut, string message);
    mismatches++;
    if (mismatches <= DETAIL_LIMIT) begin
      $display("  [%0d] %s %s: %s", cycle, dut_text(dut), scenario, message);
    end
  endfunction

  function automatic void result_mismatch(bit dut, expect_t want, string message);
    mismatch(dut, $sformatf("%s after %s", message, op_text(want.op)));
  endfunction

  // Signed live-order change an event pulse carries
  function automatic int live_change(levels_events_t value);
    return value.live_valid ? int'(value.live_delta) : 0;
  endfunction

  // Compare the outputs of both builds with the expected results of this cycle
  always @(negedge clk) begin
    for (int index = 0; index < DUTS; index++) begin
      bit dut;
      bit expected_at_hit;
      expect_t want;
      dut = 1'(index);

      // Quiet outputs in reset, from the cycle after it is asserted
      if (in_reset[dut] && cycle == reset_cycle[dut]) continue;
      if (in_reset[dut]) begin
        if (result_valid[dut] !== 1'b0 || query_valid[dut] !== 1'b0 || init_done[dut] !== 1'b0 ||
            events[dut].level_short !== 1'b0 || events[dut].unranked_push !== 1'b0 ||
            events[dut].live_valid !== 1'b0) begin
          mismatch(dut, $sformatf(
                   "outputs active in reset: valid %b query %b init %b events %b",
                   result_valid[dut],
                   query_valid[dut],
                   init_done[dut],
                   events[dut]
                   ));
        end
        continue;
      end

      // Result and query
      expected_at_hit = expected_at[dut].exists(cycle);
      if (expected_at_hit) begin
        want = expected_at[dut][cycle];
        expected_at[dut].delete(cycle);
        checks++;
        if (result_valid[dut] !== 1'b1) begin
          result_mismatch(dut, want, "result_valid low at its due cycle");
        end else if (result_publish[dut] !== want.publish) begin
          result_mismatch(dut, want, $sformatf(
                          "publish %b, expected %b; record %s, model %s",
                          result_publish[dut],
                          want.publish,
                          book_text(
                              result_record[dut]
                          ),
                          book_text(
                              want.record
                          )
                          ));
        end else if (want.publish &&
                     result_record[dut].seq_num !== last_seq_seen[dut][want.op.instrument] + 1) begin
          result_mismatch(dut, want, $sformatf(
                          "record %s does not follow sequence %0d",
                          book_text(
                              result_record[dut]
                          ),
                          last_seq_seen[dut][want.op.instrument]
                          ));
        end else if (want.publish && result_record[dut] !== want.record) begin
          result_mismatch(
              dut, want, $sformatf(
              "record %s, expected %s", book_text(result_record[dut]), book_text(want.record)));
        end
        if (query_valid[dut] !== want.query) begin
          result_mismatch(dut, want, $sformatf(
                          "query_valid %b, expected %b", query_valid[dut], want.query));
        end else if (want.query && query[dut] !== want.status) begin
          result_mismatch(
              dut, want, $sformatf(
              "status %s, expected %s", status_text(query[dut]), status_text(want.status)));
        end
      end else if (result_valid[dut] !== 1'b0 || query_valid[dut] !== 1'b0) begin
        mismatch(
            dut, $sformatf(
            "result_valid %b query_valid %b with no result due", result_valid[dut], query_valid[dut]
            ));
      end

      if (expected_at_hit && result_valid[dut] === 1'b1 && result_publish[dut] === 1'b1) begin
        last_seq_seen[dut][result_record[dut].instrument] = result_record[dut].seq_num;
      end

      // Events at each candidate latency
      if (events[dut].level_short || events[dut].unranked_push || events[dut].live_valid) begin
        events_seen[dut]++;
      end
      for (int latency = 1; latency <= EVENT_LATENCY_MAX; latency++) begin
        levels_events_t due;
        due = events_of[dut].exists(cycle - longint'(latency)) ?
            events_of[dut][cycle-longint'(latency)] : '0;
        if (events[dut].level_short !== due.level_short ||
            events[dut].unranked_push !== due.unranked_push ||
            live_change(
                events[dut]
            ) != live_change(
                due
            )) begin
          event_mismatches[dut][latency]++;
          if (event_first_error[dut][latency] == "") begin
            event_first_error[dut][latency] = $sformatf(
                "[%0d] short %b push %b live %0d, expected %b %b %0d",
                cycle,
                events[dut].level_short,
                events[dut].unranked_push,
                live_change(
                  events[dut]
                ),
                due.level_short,
                due.unranked_push,
                live_change(
                  due
                )
            );
          end
        end
      end
      if (events_of[dut].exists(cycle - longint'(EVENT_LATENCY_MAX) - 1)) begin
        events_of[dut].delete(cycle - longint'(EVENT_LATENCY_MAX) - 1);
      end
    end
  end

  // Wait for the next slot of a build, at least two cycles after its last operation
  task automatic wait_slot(bit dut);
    do
      @(negedge clk);
    while (((cycle - release_cycle[dut]) % 2) != longint'(slot_phase) ||
           cycle < last_issue[dut] + 2);
  endtask

  // Present one operation for one cycle and record what the model predicts
  task automatic issue(bit dut, level_op_t op);
    expect_t want;
    op.valid = 1'b1;
    if (!at_once || cycle < last_issue[dut] + 2) wait_slot(dut);
    at_once = 1'b0;
    if (cycle == last_issue[dut] + 2 && last_op_instrument[dut] == op.instrument) back_to_back++;
    level_op[dut] = op;
    last_issue[dut] = cycle;
    last_op_instrument[dut] = op.instrument;
    want = model_apply(dut, op);
    events_of[dut][cycle] = want.events;
    if (want.result) expected_at[dut][cycle+longint'(RESULT_LATENCY)] = want;
    ops_issued++;
    if (want.publish) publishes++;
    if (want.query) queries++;
    if (want.events.unranked_push) pushes++;
    if (want.events.level_short) shorts++;
    if (want.publish && want.record.bid[0].quantity == '0 && want.record.ask[0].quantity == '0) begin
      empty_views++;
    end
    @(posedge clk);
    #0.1;
    level_op[dut] = '0;
    level_op[dut].instrument = INSTR_W'($urandom);
    level_op[dut].price = $urandom;
  endtask

  // Leave slots empty
  task automatic idle(bit dut, int unsigned slots);
    repeat (slots) wait_slot(dut);
    if (slots != 0) last_issue[dut] = cycle;
  endtask

  // Operation builders

  function automatic level_op_t make_op(level_kind_e kind, int unsigned instrument, side_e side,
                                        logic [31:0] price, logic [31:0] quantity, int order_delta);
    level_op_t op;
    op = '0;
    op.valid = 1'b1;
    op.kind = kind;
    op.instrument = INSTR_W'(instrument);
    op.side = side;
    op.price = price;
    op.quantity = quantity;
    op.order_delta = 2'(order_delta);
    return op;
  endfunction

  task automatic increase(bit dut, int unsigned instrument, side_e side, logic [31:0] price,
                          logic [31:0] quantity, int order_delta = 1);
    issue(dut, make_op(LEVEL_INCREASE, instrument, side, price, quantity, order_delta));
  endtask

  task automatic decrease(bit dut, int unsigned instrument, side_e side, logic [31:0] price,
                          logic [31:0] quantity, int order_delta = 0);
    issue(dut, make_op(LEVEL_DECREASE, instrument, side, price, quantity, order_delta));
  endtask

  task automatic no_change(bit dut, int unsigned instrument, bit mark_inexact, int order_delta = 0);
    level_op_t op;
    op = make_op(LEVEL_NONE, instrument, side_e'($urandom_range(1)), $urandom, $urandom,
                 order_delta);
    op.mark_inexact = mark_inexact;
    issue(dut, op);
  endtask

  task automatic clear(bit dut, int unsigned instrument);
    issue(dut, make_op(LEVEL_CLEAR, instrument, side_e'($urandom_range(1)), $urandom, $urandom, 0));
    resting[dut][instrument].delete();
  endtask

  task automatic query_status(bit dut, int unsigned instrument);
    issue(dut, make_op(LEVEL_QUERY, instrument, side_e'($urandom_range(1)), $urandom, $urandom, 0));
  endtask

  // Remove the old order and rest the new one, in consecutive slots
  task automatic replace(bit dut, int unsigned instrument, side_e side, logic [31:0] old_price,
                         logic [31:0] old_quantity, logic [31:0] new_price,
                         logic [31:0] new_quantity);
    level_op_t first;
    level_op_t second;
    first = make_op(LEVEL_DECREASE, instrument, side, old_price, old_quantity, -1);
    first.replace_first = 1'b1;
    second = make_op(LEVEL_INCREASE, instrument, side, new_price, new_quantity, 1);
    second.replace_second = 1'b1;
    issue(dut, first);
    issue(dut, second);
  endtask

  // Check a status field through the model, so a scenario fails if it misses its case
  function automatic void expect_case(bit dut, bit condition, string what);
    checks++;
    if (!condition) mismatch(dut, $sformatf("scenario did not reach: %s", what));
  endfunction

  // Reset one build, and wait for its sweep while checking that nothing leaves
  task automatic reset_build(bit dut);
    int unsigned waited;
    @(negedge clk);
    rst_n[dut] = 1'b0;
    in_reset[dut] = 1'b1;
    reset_cycle[dut] = cycle;
    level_op[dut] = '0;
    expected_at[dut].delete();
    events_of[dut].delete();
    for (int instrument = 0; instrument < int'(instruments[dut]); instrument++) begin
      last_seq_seen[dut][instrument] = '0;
      resting[dut][instrument].delete();
      mid_price[dut][instrument] = 32'd10000 + 32'(instrument * 50);
    end
    model_reset(dut);
    repeat (4) @(negedge clk);
    rst_n[dut] = 1'b1;
    in_reset[dut] = 1'b0;
    release_cycle[dut] = cycle;
    last_issue[dut] = cycle - 2;
    waited = 0;
    while (init_done[dut] !== 1'b1 && waited < instruments[dut] * 4 + 1000) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (init_done[dut] !== 1'b1) begin
      mismatch(dut, $sformatf("init_done never rose, %0d cycles after reset", waited));
    end else begin
      $display("levels: %s build swept %0d rows in %0d cycles", dut_text(dut), instruments[dut],
               waited);
    end
  endtask

  task automatic start_scenario(string name);
    scenario = name;
    checks = 0;
    mismatches = 0;
    ops_issued = 0;
    publishes = 0;
    pushes = 0;
    shorts = 0;
    queries = 0;
    back_to_back = 0;
    empty_views = 0;
  endtask

  task automatic end_scenario(bit dut);
    idle(dut, RESULT_LATENCY);
    repeat (2) @(negedge clk);
    if (expected_at[dut].size() != 0) begin
      mismatch(dut, $sformatf("%0d results never checked", expected_at[dut].size()));
    end
    $display(
        "levels: %s %s: %0d ops, %0d checks, %0d records, %0d pushes, %0d short, %0d queries, %0d back-to-back, %0d empty views, %0d mismatches",
        dut_text(dut), scenario, ops_issued, checks, publishes, pushes, shorts, queries,
        back_to_back, empty_views, mismatches);
    if (mismatches == 0 && checks != 0) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  // Directed scenarios

  // Fill the bid side, then let a better price push the worst level out
  task automatic scenario_full_side(bit dut);
    int unsigned depth;
    logic [31:0] worst;
    query_t status;
    depth = levels[dut];
    worst = 32'(1000 - 2 * (depth - 1));
    start_scenario("full side and push");
    clear(dut, 0);
    for (int l = 0; l < int'(depth); l++)
      increase(dut, 0, SIDE_BID, 32'(1000 - 2 * l), 32'(10 + l));
    query_status(dut, 0);
    status = model_status(dut, 0);
    expect_case(dut, int'(status.bid_count) == int'(depth) && !status.bid_unranked,
                "full bid side");

    // Push the worst level into the unranked quantity
    increase(dut, 0, SIDE_BID, 32'd1002, 32'd7);
    query_status(dut, 0);
    status = model_status(dut, 0);
    expect_case(dut, status.bid_unranked && int'(status.bid_count) == int'(depth),
                "worst level pushed");

    // Move the bound with a price between it and the worst ranked level
    increase(dut, 0, SIDE_BID, worst + 1, 32'd5);

    // Add at the old bound and far behind it, which leaves the bound
    increase(dut, 0, SIDE_BID, worst, 32'd4);
    increase(dut, 0, SIDE_BID, 32'd900, 32'd3);
    query_status(dut, 0);
    expect_case(dut, pushes == 4, "four unranked increases");

    // Ranked again between the levels, pushing the next worst out
    increase(dut, 0, SIDE_BID, 32'd1001, 32'd2);
    increase(dut, 0, SIDE_ASK, 32'd1100, 32'd1);
    query_status(dut, 0);
    end_scenario(dut);
  endtask

  // Full side with no unranked quantity takes a worse price as unranked, which sets the bound
  task automatic scenario_unranked_bound(bit dut);
    int unsigned depth;
    query_t status;
    depth = levels[dut];
    start_scenario("unranked bound");
    clear(dut, 1);
    for (int l = 0; l < int'(depth); l++) increase(dut, 1, SIDE_ASK, 32'(2000 + 2 * l), 32'd4);
    increase(dut, 1, SIDE_ASK, 32'(2000 + 2 * depth + 4), 32'd6);
    status = model_status(dut, 1);
    expect_case(dut, status.ask_unranked, "unranked behind a full side");

    // A better unranked price moves the bound, a worse one leaves it
    increase(dut, 1, SIDE_ASK, 32'(2000 + 2 * depth), 32'd2);
    increase(dut, 1, SIDE_ASK, 32'(2000 + 2 * depth + 10), 32'd2);

    // Drain the unranked quantity, which clears the bound
    decrease(dut, 1, SIDE_ASK, 32'(2000 + 2 * depth + 4), 32'd6);
    decrease(dut, 1, SIDE_ASK, 32'(2000 + 2 * depth), 32'd2);
    query_status(dut, 1);
    decrease(dut, 1, SIDE_ASK, 32'(2000 + 2 * depth + 10), 32'd2);
    query_status(dut, 1);
    status = model_status(dut, 1);
    expect_case(dut, !status.ask_unranked, "unranked quantity drained");

    // With no unranked quantity a level leaves and a worse price is ranked again
    decrease(dut, 1, SIDE_ASK, 32'd2002, 32'd4, -1);
    increase(dut, 1, SIDE_ASK, 32'(2000 + 2 * depth + 20), 32'd9);
    query_status(dut, 1);
    status = model_status(dut, 1);
    expect_case(dut, int'(status.ask_count) == int'(depth) && !status.ask_unranked,
                "worse price ranked after the drain");
    end_scenario(dut);
  endtask

  // Remove ranked levels until a side with unranked quantity is degraded, then recover twice
  task automatic scenario_degraded(bit dut);
    int unsigned depth;
    query_t status;
    depth = levels[dut];
    start_scenario("degraded and recovery");
    clear(dut, 2);
    for (int l = 0; l < int'(depth); l++) increase(dut, 2, SIDE_BID, 32'(500 - l), 32'd10);
    for (int l = 0; l < 3; l++) increase(dut, 2, SIDE_ASK, 32'(510 + l), 32'd10);
    increase(dut, 2, SIDE_BID, 32'd501, 32'd10);
    increase(dut, 2, SIDE_BID, 32'd502, 32'd10);

    // Remove ranked levels from the top until fewer than three remain
    for (int l = 0; l < int'(depth) - 2; l++) decrease(dut, 2, SIDE_BID, 32'(502 - l), 32'd10, -1);
    query_status(dut, 2);
    status = model_status(dut, 2);
    expect_case(dut, status.bid_degraded, "bid degraded");

    // Recover by ranking better prices
    increase(dut, 2, SIDE_BID, 32'd505, 32'd3);
    query_status(dut, 2);
    status = model_status(dut, 2);
    expect_case(dut, !status.bid_degraded, "recovered by a third ranked level");

    // Degrade again, then recover by draining the unranked quantity
    decrease(dut, 2, SIDE_BID, 32'd505, 32'd3, -1);
    status = model_status(dut, 2);
    expect_case(dut, status.bid_degraded, "bid degraded again");
    decrease(dut, 2, SIDE_BID, 32'(500 - depth + 2), 32'd10, -1);
    decrease(dut, 2, SIDE_BID, 32'(500 - depth + 1), 32'd10, -1);
    query_status(dut, 2);
    status = model_status(dut, 2);
    expect_case(dut, !status.bid_degraded && !status.bid_unranked, "recovered by draining");
    end_scenario(dut);
  endtask

  // Partial and whole decreases of ranked levels, the middle one removed
  task automatic scenario_ranked_removal(bit dut);
    start_scenario("ranked decrease and removal");
    clear(dut, 3);
    for (int l = 0; l < 4; l++) increase(dut, 3, SIDE_ASK, 32'(300 + l), 32'd20);
    for (int l = 0; l < 4; l++) increase(dut, 3, SIDE_BID, 32'(290 - l), 32'd20);
    decrease(dut, 3, SIDE_ASK, 32'd301, 32'd5);
    decrease(dut, 3, SIDE_ASK, 32'd301, 32'd15, -1);
    decrease(dut, 3, SIDE_BID, 32'd290, 32'd20, -1);
    decrease(dut, 3, SIDE_BID, 32'd288, 32'd20, -1);
    query_status(dut, 3);
    increase(dut, 3, SIDE_BID, 32'd291, 32'd1);
    decrease(dut, 3, SIDE_ASK, 32'd300, 32'd20, -1);
    end_scenario(dut);
  endtask

  // Level short from a ranked level and from the unranked quantity, then a clear
  task automatic scenario_level_short(bit dut);
    int unsigned depth;
    query_t status;
    depth = levels[dut];
    start_scenario("level short and clear");

    // Ranked path
    clear(dut, 0);
    for (int l = 0; l < 3; l++) increase(dut, 0, SIDE_BID, 32'(700 - l), 32'd10);
    for (int l = 0; l < 3; l++) increase(dut, 0, SIDE_ASK, 32'(710 + l), 32'd10);
    decrease(dut, 0, SIDE_BID, 32'd699, 32'd11, -1);
    query_status(dut, 0);
    status = model_status(dut, 0);
    expect_case(dut, status.inexact && shorts == 1, "ranked level short");
    increase(dut, 0, SIDE_BID, 32'd701, 32'd10);
    clear(dut, 0);
    query_status(dut, 0);
    status = model_status(dut, 0);
    expect_case(dut, !status.inexact && status.bid_count == '0, "inexact cleared");

    // Unranked path
    for (int l = 0; l < int'(depth) + 1; l++) increase(dut, 0, SIDE_ASK, 32'(710 + l), 32'd10);
    for (int l = 0; l < 3; l++) increase(dut, 0, SIDE_BID, 32'(700 - l), 32'd10);
    decrease(dut, 0, SIDE_ASK, 32'd2000, 32'd11);
    query_status(dut, 0);
    status = model_status(dut, 0);
    expect_case(dut, status.inexact && !status.ask_unranked && shorts == 2, "unranked short");

    // Changes while inexact publish nothing
    increase(dut, 0, SIDE_ASK, 32'd705, 32'd1);
    decrease(dut, 0, SIDE_BID, 32'd700, 32'd10, -1);
    clear(dut, 0);
    increase(dut, 0, SIDE_ASK, 32'd705, 32'd1);
    end_scenario(dut);
  endtask

  // Marks of inexact from other units, a clear of an inexact instrument, counts of orders
  task automatic scenario_inexact(bit dut);
    query_t status;
    start_scenario("inexact mark, clear and order count");
    clear(dut, 1);
    for (int l = 0; l < 3; l++) begin
      increase(dut, 1, SIDE_BID, 32'(400 - l), 32'd10);
      increase(dut, 1, SIDE_ASK, 32'(402 + l), 32'd10);
    end
    no_change(dut, 1, 1'b0, 1);
    query_status(dut, 1);
    status = model_status(dut, 1);
    expect_case(dut, int'(status.orders) == 7, "seven live orders");

    // Mark inexact with and without a quantity change
    no_change(dut, 1, 1'b1);
    query_status(dut, 1);
    begin
      level_op_t op;
      op = make_op(LEVEL_INCREASE, 1, SIDE_BID, 32'd401, 32'd5, 0);
      op.mark_inexact = 1'b1;
      issue(dut, op);
      op = make_op(LEVEL_DECREASE, 1, SIDE_ASK, 32'd402, 32'd10, -1);
      op.mark_inexact = 1'b1;
      issue(dut, op);
    end
    status = model_status(dut, 1);
    expect_case(dut, status.inexact, "inexact by mark");

    // A clear of an inexact instrument leaves the empty view, so it publishes nothing
    clear(dut, 1);
    query_status(dut, 1);
    status = model_status(dut, 1);
    expect_case(dut, status.orders == '0 && !status.inexact, "orders and inexact cleared");
    no_change(dut, 1, 1'b0, 1);
    increase(dut, 1, SIDE_ASK, 32'd402, 32'd10);
    query_status(dut, 1);
    end_scenario(dut);
  endtask

  // An operation in every slot on one instrument, then alternating between two
  task automatic scenario_back_to_back(bit dut);
    start_scenario("back-to-back and alternating");
    clear(dut, 2);
    clear(dut, 3);
    for (int n = 0; n < 12; n++) begin
      increase(dut, 2, side_e'(n % 2), (n % 2 == 1) ? 32'(820 + n) : 32'(800 - n), 32'(n + 1));
    end
    for (int n = 0; n < 12; n++) begin
      decrease(dut, 2, side_e'(n % 2), (n % 2 == 1) ? 32'(820 + n) : 32'(800 - n), 32'd1,
               (n == 0) ? -1 : 0);
      query_status(dut, 2);
    end
    for (int n = 0; n < 16; n++) begin
      increase(dut, 2 + n % 2, side_e'((n / 2) % 2), 32'(600 + n / 2), 32'd3);
    end
    for (int n = 0; n < 16; n++) begin
      if (n % 2 == 1) query_status(dut, 3);
      else decrease(dut, 2, side_e'((n / 2) % 2), 32'(600 + n / 2), 32'd1);
    end
    clear(dut, 2);
    increase(dut, 2, SIDE_BID, 32'd5, 32'd5);
    query_status(dut, 2);
    expect_case(dut, back_to_back >= 35, "operations in consecutive slots");
    end_scenario(dut);
  endtask

  // Replace pairs: one that moves the best price, one that keeps it, one that changes nothing
  task automatic scenario_replace(bit dut);
    query_t status;
    start_scenario("replace pairs");
    clear(dut, 0);
    for (int l = 0; l < 3; l++) begin
      increase(dut, 0, SIDE_BID, 32'(100 - l), 32'd10);
      increase(dut, 0, SIDE_ASK, 32'(102 + l), 32'd10);
    end
    replace(dut, 0, SIDE_ASK, 32'd102, 32'd10, 32'd102, 32'd15);
    replace(dut, 0, SIDE_BID, 32'd100, 32'd10, 32'd101, 32'd10);
    replace(dut, 0, SIDE_ASK, 32'd102, 32'd15, 32'd102, 32'd15);
    replace(dut, 0, SIDE_ASK, 32'd103, 32'd10, 32'd110, 32'd10);
    query_status(dut, 0);

    // Replaces whose halves pass through a degraded side: three ranked bids and unranked ones
    clear(dut, 1);
    for (int l = 0; l <= int'(levels[dut]); l++) increase(dut, 1, SIDE_BID, 32'(200 - l), 32'd5);
    for (int l = 3; l < int'(levels[dut]); l++) decrease(dut, 1, SIDE_BID, 32'(200 - l), 32'd5, -1);
    for (int l = 0; l < 3; l++) increase(dut, 1, SIDE_ASK, 32'(210 + l), 32'd5);
    status = model_status(dut, 1);
    expect_case(dut, status.bid_unranked && status.bid_count == 3,
                "three ranked bids over unranked quantity");
    replace(dut, 1, SIDE_BID, 32'd200, 32'd5, 32'd200, 32'd5);
    replace(dut, 1, SIDE_BID, 32'd199, 32'd5, 32'd201, 32'd7);
    replace(dut, 1, SIDE_BID, 32'd198, 32'd5, 32'd150, 32'd5);
    query_status(dut, 1);

    // A replace whose second half is dropped as a duplicate
    begin
      level_op_t first;
      level_op_t second;
      first = make_op(LEVEL_DECREASE, 0, SIDE_ASK, 32'd104, 32'd10, -1);
      first.replace_first = 1'b1;
      second = make_op(LEVEL_NONE, 0, SIDE_ASK, 32'd104, 32'd10, 0);
      second.replace_second = 1'b1;
      second.mark_inexact = 1'b1;
      issue(dut, first);
      issue(dut, second);
    end
    query_status(dut, 0);
    clear(dut, 0);
    end_scenario(dut);
  endtask

  // Operations that leave the view alone between ones that change it
  task automatic scenario_sequence(bit dut);
    start_scenario("unchanged views keep the sequence");
    clear(dut, 3);
    for (int l = 0; l < 4; l++) increase(dut, 3, SIDE_BID, 32'(100 - l), 32'd10);
    increase(dut, 3, SIDE_BID, 32'd96, 32'd10);
    increase(dut, 3, SIDE_BID, 32'd101, 32'd10);
    increase(dut, 3, SIDE_BID, 32'd95, 32'd10);
    no_change(dut, 3, 1'b0);
    query_status(dut, 3);
    increase(dut, 3, SIDE_ASK, 32'd110, 32'd10);
    decrease(dut, 3, SIDE_BID, 32'd97, 32'd5);
    decrease(dut, 3, SIDE_BID, 32'd101, 32'd5);
    query_status(dut, 3);
    end_scenario(dut);
  endtask

  // Aggregates past 32 bits saturate in the record
  task automatic scenario_saturation(bit dut);
    start_scenario("quantity saturation");
    clear(dut, 2);
    increase(dut, 2, SIDE_BID, 32'd50, 32'hFFFF_FFF0);
    increase(dut, 2, SIDE_BID, 32'd50, 32'h0000_0020);
    increase(dut, 2, SIDE_BID, 32'd49, 32'hFFFF_FFFF);
    increase(dut, 2, SIDE_BID, 32'd48, 32'd1);
    increase(dut, 2, SIDE_ASK, 32'd51, 32'hFFFF_FFFF);
    decrease(dut, 2, SIDE_BID, 32'd50, 32'h0000_0030);
    decrease(dut, 2, SIDE_BID, 32'd50, 32'hFFFF_FFE0, -1);
    query_status(dut, 2);
    end_scenario(dut);
  endtask

  // Random traffic

  // Add a resting order on a price near the touch
  task automatic random_add(bit dut, int unsigned instrument, int unsigned spread);
    order_t order;
    level_op_t op;
    order.side = side_e'($urandom_range(1));
    if (order.side == SIDE_BID) begin
      order.price = mid_price[dut][instrument] - 32'($urandom_range(spread, 1));
    end else begin
      order.price = mid_price[dut][instrument] + 32'($urandom_range(spread, 1));
    end
    order.quantity = ($urandom_range(99) == 0) ? 32'hFFFF_FFFF - $urandom_range(100) :
        32'($urandom_range(60, 1));
    op = make_op(LEVEL_INCREASE, instrument, order.side, order.price, order.quantity, 1);

    // A table-full add changes the level but stores nothing
    if (!calm && $urandom_range(199) == 0) begin
      op.order_delta  = 2'sd0;
      op.mark_inexact = 1'b1;
    end else begin
      resting[dut][instrument].push_back(order);
    end
    issue(dut, op);
  endtask

  // Reduce, remove or over-reduce a resting order
  task automatic random_reduce(bit dut, int unsigned instrument);
    int unsigned pick;
    order_t order;
    level_op_t op;
    logic [31:0] amount;
    int unsigned kind;
    pick = $urandom_range(resting[dut][instrument].size() - 1);
    order = resting[dut][instrument][pick];
    op = make_op(LEVEL_DECREASE, instrument, order.side, order.price, order.quantity, -1);
    kind = $urandom_range(79);

    // Over-reduce, which takes the remaining quantity and marks the instrument inexact
    if (kind == 0 && !calm) begin
      op.mark_inexact = 1'b1;
      resting[dut][instrument].delete(pick);
    end else if (kind <= 32 || order.quantity == 1) begin
      resting[dut][instrument].delete(pick);
    end else begin
      amount = 32'($urandom_range(order.quantity - 1, 1));
      op.quantity = amount;
      op.order_delta = 2'sd0;
      resting[dut][instrument][pick].quantity = order.quantity - amount;
    end
    issue(dut, op);
  endtask

  // Replace a resting order by one on the same side at a nearby price
  task automatic random_replace(bit dut, int unsigned instrument, int unsigned spread);
    int unsigned pick;
    order_t order;
    order_t moved;
    level_op_t first;
    level_op_t second;
    pick  = $urandom_range(resting[dut][instrument].size() - 1);
    order = resting[dut][instrument][pick];
    resting[dut][instrument].delete(pick);
    moved = order;
    if ($urandom_range(3) != 0) begin
      moved.price = (order.side == SIDE_BID) ? mid_price[dut][instrument] - 32'(
          $urandom_range(spread, 1)) : mid_price[dut][instrument] + 32'($urandom_range(spread, 1));
    end
    if ($urandom_range(1) == 0) moved.quantity = 32'($urandom_range(60, 1));
    first = make_op(LEVEL_DECREASE, instrument, order.side, order.price, order.quantity, -1);
    first.replace_first = 1'b1;
    second = make_op(LEVEL_INCREASE, instrument, moved.side, moved.price, moved.quantity, 1);
    second.replace_second = 1'b1;
    case (calm ? 2 : $urandom_range(
        19
    ))
      0: begin
        second.kind = LEVEL_NONE;
        second.order_delta = 2'sd0;
        second.mark_inexact = 1'b1;
      end
      1: begin
        second.order_delta  = 2'sd0;
        second.mark_inexact = 1'b1;
      end
      default: resting[dut][instrument].push_back(moved);
    endcase
    issue(dut, first);
    issue(dut, second);
  endtask

  // One random operation on an instrument, or an empty slot
  task automatic random_op(bit dut, int unsigned instrument, int unsigned spread);
    int unsigned pick;
    int unsigned held;
    query_t status;
    bit inexact;
    held = resting[dut][instrument].size();
    status = model_status(dut, instrument);
    inexact = status.inexact;
    pick = $urandom_range(999);

    // Keep the books from growing without bound, and leave out broken-feed cases when calm
    if (held > 24 * levels[dut] && pick < 500) pick += 150;
    if (calm && pick >= 780 && pick < 870) pick = 880;

    if (pick < 400) begin
      random_add(dut, instrument, spread);
    end else if (pick < 700) begin
      if (held != 0) random_reduce(dut, instrument);
      else random_add(dut, instrument, spread);
    end else if (pick < 780) begin
      if (held != 0) random_replace(dut, instrument, spread);
      else query_status(dut, instrument);
    end else if (pick < 785) begin
      // A decrease larger than anything held at the price, as a broken feed would send
      decrease(dut, instrument, side_e'($urandom_range(1)),
               mid_price[dut][instrument] + 32'($urandom_range(2 * spread)) - 32'(spread),
               32'hFFFF_FFFF);
    end else if (pick < 790) begin
      no_change(dut, instrument, 1'b1);
    end else if (pick < 830) begin
      no_change(dut, instrument, 1'b0);
    end else if (pick < 835 || (pick < 870 && inexact)) begin
      clear(dut, instrument);
    end else if (pick < 900) begin
      query_status(dut, instrument);
    end else if (pick < 910 && !calm) begin
      mid_price[dut][instrument] = mid_price[dut][instrument] + 32'($urandom_range(6)) - 32'd3;
      idle(dut, 1);
    end else begin
      idle(dut, $urandom_range(3, 1));
    end
  endtask

  // Random traffic over every instrument, over a hot one, and alternating between two
  task automatic scenario_random(bit dut, string name, int unsigned operations, int unsigned seed);
    int unsigned hot;
    int unsigned pair[2];
    int unsigned spread;
    void'($urandom(seed));
    start_scenario(name);
    hot = $urandom_range(instruments[dut] - 1);
    pair[0] = $urandom_range(instruments[dut] - 1);
    pair[1] = (pair[0] + 1) % instruments[dut];
    spread = levels[dut] + levels[dut] / 2;
    for (int unsigned n = 0; n < operations; n++) begin
      int unsigned instrument;
      case ((n / 2000) % 3)
        0: instrument = $urandom_range(instruments[dut] - 1);
        1: instrument = ($urandom_range(1) == 0) ? hot : $urandom_range(instruments[dut] - 1);
        default: instrument = pair[n%2];
      endcase
      random_op(dut, instrument, spread);
      if (n % 5000 == 4999) begin
        $display("levels: %s %s: %0d of %0d ops, %0d mismatches", dut_text(dut), name, n + 1,
                 operations, mismatches);
      end
    end
    end_scenario(dut);
  endtask

  // Deep books on three instruments, with no broken-feed cases to clear them
  task automatic scenario_deep(bit dut, int unsigned operations, int unsigned seed);
    int unsigned chosen[3];
    void'($urandom(seed));
    start_scenario("deep books");
    calm = 1'b1;
    foreach (chosen[index]) chosen[index] = $urandom_range(instruments[dut] - 1);
    foreach (chosen[index]) clear(dut, chosen[index]);
    for (int unsigned n = 0; n < operations; n++) begin
      random_op(dut, chosen[$urandom_range(2)], 2 * levels[dut]);
    end
    calm = 1'b0;
    expect_case(dut, pushes > operations / 50, "unranked pushes in deep books");
    end_scenario(dut);
  endtask

  // Reset in mid-traffic, then an operation in the first slot after the sweep
  task automatic scenario_reset(bit dut, int unsigned seed);
    void'($urandom(seed));
    start_scenario("reset in traffic");
    for (int round = 0; round < 3; round++) begin
      repeat ($urandom_range(
          300, 50
      )) begin
        random_op(dut, $urandom_range(instruments[dut] - 1), levels[dut] + 2);
      end
      reset_build(dut);

      // Present the first operation in the cycle in which init_done is first seen high
      at_once = 1'b1;
      increase(dut, 0, SIDE_BID, 32'd100, 32'd1);
      query_status(dut, 0);
    end
    end_scenario(dut);
  endtask

  // Events come at one fixed latency after their operation, the same for every kind
  task automatic check_events(bit dut);
    int unsigned best;
    best = 1;
    for (int latency = 2; latency <= EVENT_LATENCY_MAX; latency++) begin
      if (event_mismatches[dut][latency] < event_mismatches[dut][best]) best = latency;
    end
    $display("levels: %s events: %0d pulses, latency %0d fits with %0d mismatches", dut_text(dut),
             events_seen[dut], best, event_mismatches[dut][best]);
    if (event_mismatches[dut][best] == 0 && events_seen[dut] != 0) begin
      passed++;
    end else begin
      failed++;
      $display("  first mismatch at latency %0d: %s", best, event_first_error[dut][best]);
    end
  endtask

  task automatic run_build(bit dut, int unsigned seed);
    reset_build(dut);
    scenario_full_side(dut);
    scenario_unranked_bound(dut);
    scenario_degraded(dut);
    scenario_ranked_removal(dut);
    scenario_level_short(dut);
    scenario_inexact(dut);
    scenario_back_to_back(dut);
    scenario_replace(dut);
    scenario_sequence(dut);
    scenario_saturation(dut);
    scenario_random(dut, "random", (dut == SMALL) ? 30000 : 20000, seed);
    scenario_random(dut, "random second seed", 10000, seed + 7);
    scenario_deep(dut, 8000, seed + 11);
    scenario_reset(dut, seed + 13);
    check_events(dut);
    if (model[dut].self_errors != 0) begin
      $display("levels: %s model disagreed with its full-depth book %0d times", dut_text(dut),
               model[dut].self_errors);
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("phase=%d", slot_phase)) slot_phase = 0;
    instruments[SMALL] = CFG_SMALL.instruments;
    instruments[FULL] = CFG_DEFAULT.instruments;
    levels[SMALL] = CFG_SMALL.levels;
    levels[FULL] = CFG_DEFAULT.levels;
    for (int index = 0; index < DUTS; index++) begin
      level_op[index] = '0;
      in_reset[index] = 1'b1;
      last_issue[index] = 0;
      release_cycle[index] = 0;
      reset_cycle[index] = -1;
      last_op_instrument[index] = '0;
      events_seen[index] = 0;
      for (int latency = 0; latency <= EVENT_LATENCY_MAX; latency++) begin
        event_mismatches[index][latency]  = 0;
        event_first_error[index][latency] = "";
      end
    end
    $display("levels: seed %0d, small build %0d instruments and %0d levels, full %0d and %0d",
             seed, instruments[SMALL], levels[SMALL], instruments[FULL], levels[FULL]);
    #0.1;

    run_build(SMALL, seed);
    run_build(FULL, seed + 100);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("level book unit test failed");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
