// Level book proof harness

// Yosys reads the wrapper first, with the unit's own assertions ignored, because read_slang
// refuses their implications. The harness then instantiates the wrapper as an elaborated module.
`ifdef TMQ_FORMAL_DUT

module tmq_book_levels_formal_dut
  import tmq_book_pkg::*;
#(
    parameter  int unsigned INSTRUMENTS = 2,
    parameter  int unsigned LEVELS = 4,
    localparam int unsigned SIDE_W = LEVELS * (PRICE_W + AGG_W) + COUNT_W + AGG_W + PRICE_W,
    localparam int unsigned ROW_W = 2 * SIDE_W + 1 + ORDERS_W + SEQ_W,
    localparam int unsigned VIEW_W = 2 * 3 * (PRICE_W + QTY_W)
) (
    input  logic                              clk,
    input  logic                              rst_ni,
    input  level_op_t                         level_op_i,
    output logic                              result_valid_o,
    output logic                              result_publish_o,
    output book_t                             result_record_o,
    output logic                              query_valid_o,
    output query_t                            query_o,
    output logic                              init_done_o,
    output levels_events_t                    events_o,
    output logic                              init_active_o,
    output logic                              init_index_o,
    output logic           [INSTRUMENTS-1:0][ROW_W-1:0] rows_o,
    output logic                              valid_c7_o,
    output logic                              valid_c8_o,
    output logic                              valid_c9_o,
    output logic           [    INSTR_W-1:0]  instrument_c9_o,
    output logic           [      ROW_W-1:0]  row_c9_o,
    output logic                              replace_first_c9_o,
    output logic           [     VIEW_W-1:0]  view_before_c9_o,
    output level_op_t                         op_c7_o,
    output logic                              forward_c7_o,
    output logic           [      ROW_W-1:0]  read_row_c7_o,
    output level_op_t                         op_c8_o,
    output logic           [      ROW_W-1:0]  row_c8_o,
    output logic           [     VIEW_W-1:0]  view_before_c8_o,
    output logic                              write_select_o,
    output logic                              write_enable_o,
    output logic                              write_index_o,
    output logic                              ram_enable_o,
    output logic                              ram_same_address_o
);

  localparam cfg_t FORMAL_CFG = '{
      instruments: INSTRUMENTS,
      sets: 2,
      ways: 2,
      stash: 2,
      levels: LEVELS
  };

  tmq_book_levels #(
      .CFG(FORMAL_CFG)
  ) u_levels (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .level_op_i      (level_op_i),
      .result_valid_o  (result_valid_o),
      .result_publish_o(result_publish_o),
      .result_record_o (result_record_o),
      .query_valid_o   (query_valid_o),
      .query_o         (query_o),
      .init_done_o     (init_done_o),
      .events_o        (events_o)
  );

  // Bring out the level rows, held in flops as two halves
  always_comb begin
    for (int unsigned instrument = 0; instrument < INSTRUMENTS; instrument++) begin
      rows_o[instrument] = {
        u_levels.u_ram_high.g_flops.mem[instrument], u_levels.u_ram_low.g_flops.mem[instrument]
      };
    end
  end

  // Bring out the sweep and the write of cycle 9
  assign init_active_o      = u_levels.init_active;
  assign init_index_o       = 1'(u_levels.init_index);
  assign valid_c7_o         = u_levels.valid_c7;
  assign valid_c8_o         = u_levels.valid_c8;
  assign valid_c9_o         = u_levels.valid_c9;
  assign instrument_c9_o    = u_levels.instrument_c9;
  assign row_c9_o           = u_levels.row_c9;
  assign replace_first_c9_o = u_levels.replace_first_c9;
  assign view_before_c9_o   = u_levels.view_before_c9;

  // Bring out the operation and row of cycles 7 and 8
  assign op_c7_o            = u_levels.op_c7;
  assign forward_c7_o       = u_levels.forward_c7;
  assign read_row_c7_o      = u_levels.ram_rdata;
  assign op_c8_o            = u_levels.op_c8;
  assign row_c8_o           = u_levels.row_c8;
  assign view_before_c8_o   = u_levels.view_before_c8;

  // Bring out the RAM controls registered a cycle ahead
  assign write_select_o     = u_levels.write_select_q;
  assign write_enable_o     = u_levels.write_enable_q;
  assign write_index_o      = 1'(u_levels.write_index_q);
  assign ram_enable_o       = u_levels.ram_en;
  assign ram_same_address_o = u_levels.ram_addr_low == u_levels.ram_addr_high;

endmodule

`else

module tmq_book_levels_formal
  import tmq_book_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned LEVELS = 4,
    parameter int unsigned PB = 3,
    parameter int unsigned QB = 2
) (
    input logic      clk,
    input logic      rst_ni,
    input level_op_t level_op_in
);

  localparam int unsigned VIEW_LEVELS = 3;
  localparam int unsigned INDEX_W = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1;

  // Mirror the unit's row layout
  typedef struct packed {
    logic [PRICE_W-1:0] price;
    logic [AGG_W-1:0]   quantity;
  } rank_t;

  typedef rank_t [LEVELS-1:0] ranks_t;

  typedef struct packed {
    ranks_t             level;
    logic [COUNT_W-1:0] count;
    logic [AGG_W-1:0]   unranked;
    logic [PRICE_W-1:0] bound;
  } side_t;

  typedef struct packed {
    side_t [1:0]         side;
    logic                inexact;
    logic [ORDERS_W-1:0] orders;
    logic [SEQ_W-1:0]    seq_num;
  } row_t;

  typedef level_t [VIEW_LEVELS-1:0] side_view_t;
  typedef side_view_t [1:0] view_t;

  // Side after one operation, with its events
  typedef struct packed {
    side_t side;
    logic  level_short;
    logic  pushed;
  } step_t;

  logic                              started;
  logic                              result_valid;
  logic                              result_publish;
  book_t                             result_record;
  logic                              query_valid;
  query_t                            query;
  logic                              init_done;
  levels_events_t                    events;
  logic                              init_active;
  logic                              init_index;
  row_t           [INSTRUMENTS-1:0]  rows;
  logic                              valid_c7;
  logic                              valid_c8;
  logic                              valid_c9;
  logic           [    INSTR_W-1:0]  instrument_c9;
  row_t                              row_c9;
  logic                              replace_first_c9;
  view_t                             view_before_c9;
  level_op_t                         op_c7;
  logic                              forward_c7;
  row_t                              read_row_c7;
  level_op_t                         op_c8;
  row_t                              row_c8;
  view_t                             view_before_c8;
  logic                              write_select;
  logic                              write_enable;
  logic                              write_index;
  logic                              ram_enable;
  logic                              ram_same_address;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  tmq_book_levels_formal_dut u_dut (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .level_op_i        (level_op_in),
      .result_valid_o    (result_valid),
      .result_publish_o  (result_publish),
      .result_record_o   (result_record),
      .query_valid_o     (query_valid),
      .query_o           (query),
      .init_done_o       (init_done),
      .events_o          (events),
      .init_active_o     (init_active),
      .init_index_o      (init_index),
      .rows_o            (rows),
      .valid_c7_o        (valid_c7),
      .valid_c8_o        (valid_c8),
      .valid_c9_o        (valid_c9),
      .instrument_c9_o   (instrument_c9),
      .row_c9_o          (row_c9),
      .replace_first_c9_o(replace_first_c9),
      .view_before_c9_o  (view_before_c9),
      .op_c7_o           (op_c7),
      .forward_c7_o      (forward_c7),
      .read_row_c7_o     (read_row_c7),
      .op_c8_o           (op_c8),
      .row_c8_o          (row_c8),
      .view_before_c8_o  (view_before_c8),
      .write_select_o    (write_select),
      .write_enable_o    (write_enable),
      .write_index_o     (write_index),
      .ram_enable_o      (ram_enable),
      .ram_same_address_o(ram_same_address)
  );

  // Apply the level rule of the specification, one operation at a time

  function automatic logic better(input logic ask, input logic [PRICE_W-1:0] price,
                                  input logic [PRICE_W-1:0] other);
    return ask ? (price < other) : (price > other);
  endfunction

  function automatic step_t increase(input side_t side, input logic ask,
                                     input logic [PRICE_W-1:0] price,
                                     input logic [QTY_W-1:0] quantity);
    step_t       result;
    logic        hit;
    int unsigned place;
    result = '0;
    result.side = side;
    hit = 1'b0;
    place = 0;
    for (int unsigned index = 0; index < LEVELS; index++) begin
      if (COUNT_W'(index) < side.count) begin
        if (side.level[index].price == price) begin
          hit = 1'b1;
          result.side.level[index].quantity = side.level[index].quantity + AGG_W'(quantity);
        end
        if (better(ask, side.level[index].price, price)) begin
          place++;
        end
      end
    end
    if (!hit) begin
      if (side.unranked == '0 || better(ask, price, side.bound)) begin
        if (place == LEVELS) begin
          // Worse than every level of a full side
          result.side.unranked = side.unranked + AGG_W'(quantity);
          result.side.bound    = price;
          result.pushed        = 1'b1;
        end else begin
          // Insert in order, the worst level leaving a full side
          for (int unsigned index = 0; index < LEVELS; index++) begin
            if (index == place) begin
              result.side.level[index].price    = price;
              result.side.level[index].quantity = AGG_W'(quantity);
            end else if (index > place) begin
              result.side.level[index] = side.level[index-1];
            end
          end
          if (side.count == COUNT_W'(LEVELS)) begin
            result.side.unranked = side.unranked + side.level[LEVELS-1].quantity;
            result.side.bound    = side.level[LEVELS-1].price;
            result.pushed        = 1'b1;
          end else begin
            result.side.count = side.count + 1'b1;
          end
        end
      end else begin
        result.side.unranked = side.unranked + AGG_W'(quantity);
        result.pushed        = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic step_t decrease(input side_t side, input logic [PRICE_W-1:0] price,
                                     input logic [QTY_W-1:0] quantity);
    step_t       result;
    logic        hit;
    int unsigned place;
    logic [AGG_W-1:0] amount;
    result = '0;
    result.side = side;
    hit = 1'b0;
    place = 0;
    amount = AGG_W'(quantity);
    for (int unsigned index = 0; index < LEVELS; index++) begin
      if (COUNT_W'(index) < side.count && side.level[index].price == price) begin
        hit = 1'b1;
        place = index;
      end
    end
    if (hit) begin
      for (int unsigned index = 0; index < LEVELS; index++) begin
        if (index == place) begin
          if (amount < side.level[index].quantity) begin
            result.side.level[index].quantity = side.level[index].quantity - amount;
          end else begin
            result.level_short = amount > side.level[index].quantity;
            result.side.count  = side.count - 1'b1;
          end
        end
      end
      // Close the gap of a removed level
      if (result.side.count != side.count) begin
        for (int unsigned index = 0; index < LEVELS; index++) begin
          if (index >= place) begin
            result.side.level[index] = (index + 1 < LEVELS) ? side.level[index+1] : '0;
          end
        end
      end
    end else if (amount >= side.unranked) begin
      result.level_short   = amount > side.unranked;
      result.side.unranked = '0;
      result.side.bound    = '0;
    end else begin
      result.side.unranked = side.unranked - amount;
    end
    return result;
  endfunction

  function automatic logic degraded(input side_t side);
    return side.unranked != '0 && side.count < COUNT_W'(VIEW_LEVELS);
  endfunction

  function automatic view_t view_of(input row_t row);
    view_t view;
    view = '0;
    if (!row.inexact && !degraded(row.side[SIDE_BID]) && !degraded(row.side[SIDE_ASK])) begin
      for (int unsigned side = 0; side < 2; side++) begin
        for (int unsigned position = 0; position < VIEW_LEVELS; position++) begin
          view[side][position].price = row.side[side].level[position].price;
          view[side][position].quantity =
              (row.side[side].level[position].quantity >> QTY_W) != '0
              ? '1 : QTY_W'(row.side[side].level[position].quantity);
        end
      end
    end
    return view;
  endfunction

  // Check the ranked levels strictly sorted with nonzero quantities and empty past the count,
  // and the bound cleared with the unranked quantity and behind every ranked level
  function automatic logic side_ordered(input side_t side, input logic ask);
    logic ok;
    ok = side.count <= COUNT_W'(LEVELS);
    ok &= side.unranked != '0 || side.bound == '0;
    for (int unsigned index = 0; index < LEVELS; index++) begin
      if (COUNT_W'(index) < side.count) begin
        ok &= side.level[index].quantity != '0;
        if (index + 1 < LEVELS && COUNT_W'(index + 1) < side.count) begin
          ok &= better(ask, side.level[index].price, side.level[index+1].price);
        end
        if (side.unranked != '0) begin
          ok &= better(ask, side.level[index].price, side.bound);
        end
      end else begin
        ok &= side.level[index] == '0;
      end
    end
    return ok;
  endfunction

  function automatic logic row_ordered(input row_t row);
    return side_ordered(row.side[SIDE_BID], 1'b0) && side_ordered(row.side[SIDE_ASK], 1'b1);
  endfunction

  // Track the slot phase and the delete halves of replaces
  logic               phase;
  logic               past_first;
  logic               second_first;
  logic [INSTR_W-1:0] past_instrument;
  logic [INSTR_W-1:0] second_instrument;
  logic               running;

  always @(posedge clk) begin
    if (!rst_ni) begin
      phase        <= 1'b0;
      past_first   <= 1'b0;
      second_first <= 1'b0;
    end else begin
      phase             <= !phase;
      past_first        <= level_op_in.valid && level_op_in.replace_first;
      second_first      <= past_first;
      past_instrument   <= level_op_in.instrument;
      second_instrument <= past_instrument;
    end
  end

  assign running = started && rst_ni;

  // Constrain the level operations to what the order table sends, after one reset cycle
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    // Allow one operation per slot at a fixed phase, none during the sweep
    if (!running || !init_done || !phase) begin
      assume (!level_op_in.valid);
    end

    // Follow every delete half with its add half in the next slot, on the same instrument
    if (running) begin
      assume ((level_op_in.valid && level_op_in.replace_second) == second_first);
      if (second_first) begin
        assume (level_op_in.instrument == second_instrument);
      end
    end
    if (level_op_in.replace_first) begin
      assume (!level_op_in.replace_second);
      assume (level_op_in.kind inside {LEVEL_NONE, LEVEL_DECREASE});
    end
    if (level_op_in.replace_second) begin
      assume (level_op_in.kind inside {LEVEL_NONE, LEVEL_INCREASE});
    end

    // Keep kinds and deltas legal, sizes small and quantities nonzero
    assume (level_op_in.kind inside {LEVEL_NONE, LEVEL_INCREASE, LEVEL_DECREASE, LEVEL_CLEAR,
                                     LEVEL_QUERY});
    assume (level_op_in.order_delta != -2'sd2);
    assume (32'(level_op_in.instrument) < INSTRUMENTS);
    assume (level_op_in.price < (PRICE_W'(1) << PB));
    assume (level_op_in.quantity < (QTY_W'(1) << QB));
    if (level_op_in.kind inside {LEVEL_INCREASE, LEVEL_DECREASE}) begin
      assume (level_op_in.quantity != '0);
    end
    if (level_op_in.kind inside {LEVEL_CLEAR, LEVEL_QUERY}) begin
      assume (!level_op_in.mark_inexact && level_op_in.order_delta == '0);
      assume (!level_op_in.replace_first && !level_op_in.replace_second);
    end
  end

  // Model rows and the view carried from a delete half to its add half
  row_t  [INSTRUMENTS-1:0] model_row;
  view_t                   model_carry;
  logic                    model_carry_changed;

  // Keep every aggregate below half its range, inside the limit of the level book, so that no
  // sum wraps from an unreachable start state of the induction
  always_comb begin
    for (int unsigned instrument = 0; instrument < INSTRUMENTS; instrument++) begin
      for (int unsigned side = 0; side < 2; side++) begin
        assume (!model_row[instrument].side[side].unranked[AGG_W-1]);
        for (int unsigned index = 0; index < LEVELS; index++) begin
          assume (!model_row[instrument].side[side].level[index].quantity[AGG_W-1]);
        end
      end
    end
  end

  // Delay the operation to cycles 7 and 8
  level_op_t op_h7;
  level_op_t op_h8;

  always @(posedge clk) begin
    if (!rst_ni) begin
      op_h7.valid <= 1'b0;
      op_h8.valid <= 1'b0;
    end else begin
      op_h7 <= level_op_in;
      op_h8 <= op_h7;
    end
  end

  // Apply the operation of cycle 8 and predict the unit's outputs
  row_t           before_row;
  row_t           after_row;
  step_t          step;
  view_t          view_before;
  view_t          view_after;
  logic           publish;
  logic           expect_result;
  logic           expect_publish;
  logic           expect_query;
  book_t          expect_record;
  query_t         expect_status;
  levels_events_t expect_events;

  always_comb begin
    before_row = model_row[INDEX_W'(op_h8.instrument)];
    after_row  = before_row;
    step       = '0;
    step.side  = before_row.side[op_h8.side];
    if (op_h8.kind == LEVEL_INCREASE) begin
      step = increase(before_row.side[op_h8.side], op_h8.side == SIDE_ASK, op_h8.price,
                      op_h8.quantity);
    end else if (op_h8.kind == LEVEL_DECREASE) begin
      step = decrease(before_row.side[op_h8.side], op_h8.price, op_h8.quantity);
    end
    after_row.side[op_h8.side] = step.side;

    if (op_h8.kind == LEVEL_CLEAR) begin
      after_row.side    = '0;
      after_row.inexact = 1'b0;
      after_row.orders  = '0;
    end else begin
      after_row.inexact = before_row.inexact || op_h8.mark_inexact || step.level_short;
      after_row.orders  = before_row.orders + ORDERS_W'(signed'(op_h8.order_delta));
    end

    view_before = op_h8.replace_second ? model_carry : view_of(before_row);
    view_after  = view_of(after_row);
    publish     = !op_h8.replace_first && op_h8.kind != LEVEL_QUERY && view_after != view_before;
    if (publish) begin
      after_row.seq_num = before_row.seq_num + 1'b1;
    end

    expect_result  = op_h8.valid && !op_h8.replace_first;
    expect_publish = op_h8.valid && publish;
    expect_query   = op_h8.valid && op_h8.kind == LEVEL_QUERY;

    expect_record            = '0;
    expect_record.instrument = op_h8.instrument;
    expect_record.seq_num    = after_row.seq_num;
    for (int unsigned position = 0; position < VIEW_LEVELS; position++) begin
      expect_record.bid[position] = view_after[SIDE_BID][position];
      expect_record.ask[position] = view_after[SIDE_ASK][position];
    end

    expect_status.bid_count    = after_row.side[SIDE_BID].count;
    expect_status.ask_count    = after_row.side[SIDE_ASK].count;
    expect_status.bid_unranked = after_row.side[SIDE_BID].unranked != '0;
    expect_status.ask_unranked = after_row.side[SIDE_ASK].unranked != '0;
    expect_status.bid_degraded = degraded(after_row.side[SIDE_BID]);
    expect_status.ask_degraded = degraded(after_row.side[SIDE_ASK]);
    expect_status.inexact      = after_row.inexact;
    expect_status.orders       = after_row.orders;
    expect_status.seq_num      = after_row.seq_num;

    expect_events               = '0;
    expect_events.level_short   = op_h8.valid && step.level_short;
    expect_events.unranked_push = op_h8.valid && step.pushed;
    if (op_h8.kind == LEVEL_CLEAR) begin
      expect_events.live_valid = op_h8.valid && before_row.orders != '0;
      expect_events.live_delta = -DELTA_W'(before_row.orders);
    end else begin
      expect_events.live_valid = op_h8.valid && op_h8.order_delta != '0;
      expect_events.live_delta = DELTA_W'(op_h8.order_delta);
    end
    if (!expect_events.live_valid) begin
      expect_events.live_delta = '0;
    end
  end

  // Commit in cycle 8, when the unit forms the row it writes in cycle 9
  always @(posedge clk) begin
    if (!rst_ni) begin
      model_row           <= '0;
      model_carry         <= '0;
      model_carry_changed <= 1'b0;
    end else if (op_h8.valid) begin
      model_row[INDEX_W'(op_h8.instrument)] <= after_row;
      if (op_h8.replace_first) begin
        model_carry         <= view_before;
        model_carry_changed <= view_after != view_before;
      end
    end
  end

  // Carry the prediction to cycle 10
  logic           valid_h9;
  logic           expect_result_c9;
  logic           expect_publish_c9;
  logic           expect_query_c9;
  book_t          expect_record_c9;
  query_t         expect_status_c9;
  levels_events_t expect_events_c9;
  logic           expect_result_c10;
  logic           expect_publish_c10;
  logic           expect_query_c10;
  book_t          expect_record_c10;
  query_t         expect_status_c10;
  levels_events_t expect_events_c10;

  always @(posedge clk) begin
    if (!rst_ni) begin
      expect_result_c9   <= 1'b0;
      expect_publish_c9  <= 1'b0;
      expect_query_c9    <= 1'b0;
      expect_events_c9   <= '0;
      expect_result_c10  <= 1'b0;
      expect_publish_c10 <= 1'b0;
      expect_query_c10   <= 1'b0;
      expect_events_c10  <= '0;
    end else begin
      expect_result_c9   <= expect_result;
      expect_publish_c9  <= expect_publish;
      expect_query_c9    <= expect_query;
      expect_events_c9   <= expect_events;
      expect_result_c10  <= expect_result_c9;
      expect_publish_c10 <= expect_publish_c9;
      expect_query_c10   <= expect_query_c9;
      expect_events_c10  <= expect_events_c9;
    end
    valid_h9          <= rst_ni && op_h8.valid;
    expect_record_c9  <= expect_record;
    expect_status_c9  <= expect_status;
    expect_record_c10 <= expect_record_c9;
    expect_status_c10 <= expect_status_c9;
  end

  // Overlay the write of cycle 9 on the level rows
  row_t [INSTRUMENTS-1:0] table_rows;

  always_comb begin
    for (int unsigned instrument = 0; instrument < INSTRUMENTS; instrument++) begin
      table_rows[instrument] = (valid_c9 && 32'(instrument_c9) == instrument)
                             ? row_c9 : rows[instrument];
    end
  end

  // Properties
  always_comb begin
    if (running && init_done) begin
      // 1. Every row, and the row written, keeps its ranked levels strictly sorted with
      //    nonzero quantities, at most LEVELS of them
      for (int unsigned instrument = 0; instrument < INSTRUMENTS; instrument++) begin
        assert (row_ordered(table_rows[instrument]));
      end
      assert (!valid_c9 || row_ordered(row_c9));

      // 2. Every result, record, status and event is the one-at-a-time result
      assert (result_valid == expect_result_c10);
      assert (result_publish == expect_publish_c10);
      assert (!result_publish || result_record == expect_record_c10);
      assert (query_valid == expect_query_c10);
      assert (!query_valid || query == expect_status_c10);
      assert (events == expect_events_c10);
    end
  end

  // Invariants that carry the induction
  always_comb begin
    if (running) begin
      assert (init_active == !init_done);
      assert (valid_c7 == op_h7.valid && valid_c8 == op_h8.valid);
      assert (valid_c9 == valid_h9);
      assert (write_select == (init_active || valid_c9));
      assert (!ram_enable || (write_enable == write_select && ram_same_address));
      if (init_active) begin
        assert (write_index == init_index && row_c9 == '0);
      end else if (valid_c9) begin
        assert (write_index == 1'(instrument_c9));
      end
    end
    if (running && init_active) begin
      assert (model_row == '0 && !valid_c9 && !op_h7.valid && !op_h8.valid);
      assert (!expect_result_c9 && !expect_result_c10 && !expect_publish_c9);
      assert (!expect_publish_c10 && !expect_query_c9 && !expect_query_c10);
      assert (expect_events_c9 == '0 && expect_events_c10 == '0);
      if (init_index) begin
        assert (rows[0] == '0);
      end
    end
    if (running && init_done) begin
      for (int unsigned instrument = 0; instrument < INSTRUMENTS; instrument++) begin
        assert (table_rows[instrument] == model_row[instrument]);
      end
      if (valid_c9) begin
        assert (32'(instrument_c9) < INSTRUMENTS);
      end
      if (valid_c9 && replace_first_c9) begin
        assert (view_before_c9 == model_carry);
      end

      // Every stored price comes from an operation
      for (int unsigned instrument = 0; instrument < INSTRUMENTS; instrument++) begin
        for (int unsigned side = 0; side < 2; side++) begin
          assert (model_row[instrument].side[side].bound < (PRICE_W'(1) << PB));
          for (int unsigned index = 0; index < LEVELS; index++) begin
            assert (model_row[instrument].side[side].level[index].price < (PRICE_W'(1) << PB));
          end
        end
      end

      // The unit reads and forwards the row that the model holds
      if (valid_c7) begin
        assert (op_c7 == op_h7);
        assert (forward_c7 == (valid_c9 && instrument_c9 == op_c7.instrument));
        assert (read_row_c7 == rows[INDEX_W'(op_c7.instrument)]);
      end
      if (valid_c8) begin
        assert (op_c8 == op_h8);
        assert (row_c8 == before_row);
        assert (view_before_c8 == view_before);
      end
    end
  end

  // Reachability
  always_comb begin
    if (running && init_done) begin
      cover (events.unranked_push && result_publish);
      cover (op_h8.valid && op_h8.replace_second && op_h8.kind == LEVEL_INCREASE && publish);

      // A delete half that alone would change the view, in a replace that publishes nothing
      cover (op_h8.valid && op_h8.replace_second && model_carry_changed && !publish);
      cover (valid_c9 && row_c9.side[SIDE_ASK].count == COUNT_W'(LEVELS)
             && row_c9.side[SIDE_ASK].unranked != '0);
      cover (events.level_short);
      cover (result_valid && !result_publish && expect_events_c10.live_valid);
    end
  end

endmodule

`endif
