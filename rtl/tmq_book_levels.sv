// Level book

module tmq_book_levels
  import tmq_book_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type book_t = tmq_book_pkg::book_t
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input level_op_t level_op_i,

    output logic           result_valid_o,
    output logic           result_publish_o,
    output book_t          result_record_o,
    output logic           query_valid_o,
    output query_t         query_o,
    output logic           init_done_o,
    output levels_events_t events_o
);

  localparam int unsigned LEVELS = CFG.levels;
  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned ADDR_W = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1;
  localparam logic [ADDR_W-1:0] ADDR_LAST = ADDR_W'(INSTRUMENTS - 1);
  localparam int unsigned VIEW_LEVELS = 3;

  // Ranked level as stored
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

  // Level RAM row, both sides of one instrument
  typedef struct packed {
    side_t [1:0]         side;
    logic                inexact;
    logic [ORDERS_W-1:0] orders;
    logic [SEQ_W-1:0]    seq_num;
  } row_t;

  // Published view, level 1 at index 0
  typedef level_t [VIEW_LEVELS-1:0] side_view_t;
  typedef side_view_t [1:0] view_t;

  localparam int unsigned ROW_W = $bits(row_t);

  // Level RAM halves, split on a boundary of the widest macro so that no macro is added
  localparam int unsigned MACRO_W = 256;
  localparam int unsigned LOW_W = (ROW_W / 2 + MACRO_W - 1) / MACRO_W * MACRO_W;
  localparam int unsigned HIGH_W = ROW_W - LOW_W;

  // Level as the record shows it, quantity saturated
  function automatic logic [QTY_W-1:0] saturate(input logic [AGG_W-1:0] quantity);
    return (|quantity[AGG_W-1:QTY_W]) ? '1 : quantity[QTY_W-1:0];
  endfunction

  function automatic level_t shown(input rank_t rank);
    level_t level;
    level.price = rank.price;
    level.quantity = saturate(rank.quantity);
    return level;
  endfunction

  // Level at an index, empty outside the array
  function automatic rank_t rank_at(input ranks_t level, input int index);
    if (index < 0 || index >= int'(LEVELS)) begin
      return '0;
    end
    return level[index];
  endfunction

  function automatic side_view_t side_view(input ranks_t level);
    side_view_t view;
    for (int position = 0; position < VIEW_LEVELS; position++) begin
      view[position] = shown(level[position]);
    end
    return view;
  endfunction

  function automatic logic degraded(input logic [COUNT_W-1:0] count,
                                    input logic [AGG_W-1:0] unranked);
    return (unranked != '0) && (count < COUNT_W'(VIEW_LEVELS));
  endfunction

  function automatic logic better(input logic ask, input logic [PRICE_W-1:0] price,
                                  input logic [PRICE_W-1:0] other);
    return ask ? (price < other) : (price > other);
  endfunction

  // Ranked levels sorted best first with nonzero quantities, empty past the count
  function automatic logic side_sorted(input ranks_t level, input logic [COUNT_W-1:0] count,
                                       input logic ask);
    logic ok;
    ok = count <= COUNT_W'(LEVELS);
    for (int index = 0; index < LEVELS; index++) begin
      if (COUNT_W'(index) < count) begin
        ok &= level[index].quantity != '0;
        if (COUNT_W'(index + 1) < count) begin
          ok &= better(ask, level[index].price, level[index+1].price);
        end
      end else begin
        ok &= level[index] == '0;
      end
    end
    return ok;
  endfunction

  // Bound cleared with the unranked quantity, and behind every ranked level
  function automatic logic side_bounded(input side_t side, input logic ask);
    logic ok;
    ok = (side.unranked != '0) || (side.bound == '0);
    for (int index = 0; index < LEVELS; index++) begin
      if (COUNT_W'(index) < side.count && side.unranked != '0) begin
        ok &= better(ask, side.level[index].price, side.bound);
      end
    end
    return ok;
  endfunction

  // Initialization sweep
  logic                                       init_active;
  logic                                       init_next;
  logic        [     ADDR_W-1:0]              init_index;

  // Write of the next cycle, sweep included
  logic                                       write_select_q;
  logic                                       write_enable_q;
  logic        [     ADDR_W-1:0]              write_index_q;

  // Level RAM ports
  logic                                       ram_en;
  logic                                       ram_we;
  logic        [     ADDR_W-1:0]              ram_addr_low;
  logic        [     ADDR_W-1:0]              ram_addr_high;
  row_t                                       ram_wdata;
  row_t                                       ram_rdata;

  // Cycle 7
  logic                                       valid_c7;
  logic                                       forward_c7;
  level_op_t                                  op_c7;
  row_t                                       row_c7;
  side_t                                      side_c7;
  side_e                                      other_c7;
  logic                                       increase_c7;
  logic                                       decrease_c7;
  logic                                       clear_c7;
  logic        [     LEVELS-1:0][PRICE_W-1:0] level_price_c7;
  logic        [     LEVELS-1:0][  AGG_W-1:0] level_quantity_c7;
  logic                                       carried_c7;
  logic                                       blank_before_c7;
  view_t                                      own_view_c7;
  view_t                                      view_before_c7;
  side_view_t                                 before_op_c7;
  side_view_t                                 before_other_c7;
  logic        [VIEW_LEVELS-1:0]              match_keep_c7;
  logic        [VIEW_LEVELS-1:0]              match_up_c7;
  logic        [VIEW_LEVELS-1:0]              match_down_c7;
  logic        [VIEW_LEVELS-1:0]              match_new_c7;
  logic        [VIEW_LEVELS-1:0]              match_price_c7;

  // Cycle 7 compares and sums
  logic        [     LEVELS-1:0]              hit_c7;
  logic        [     LEVELS-1:0]              ahead_c7;
  logic        [     LEVELS-1:0][  AGG_W-1:0] sum_c7;
  logic        [     LEVELS-1:0]              exact_c7;
  logic        [     LEVELS-1:0]              short_c7;
  logic                                       full_c7;
  logic        [      AGG_W-1:0]              unranked_sum_c7;
  logic                                       unranked_exact_c7;
  logic                                       unranked_short_c7;
  logic                                       unranked_zero_c7;
  logic        [      AGG_W-1:0]              evict_sum_c7;
  logic                                       better_bound_c7;

  // Cycle 8
  logic                                       valid_c8;
  // verilator lint_off UNUSEDSIGNAL
  // The valid bit, order delta and add-half flag are spent by cycle 7.
  level_op_t                                  op_c8;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       increase_c8;
  logic                                       decrease_c8;
  logic                                       clear_c8;
  row_t                                       row_c8;
  logic        [     LEVELS-1:0]              hit_c8;
  logic        [     LEVELS-1:0]              ahead_c8;
  logic        [     LEVELS-1:0][  AGG_W-1:0] sum_c8;
  logic        [     LEVELS-1:0]              exact_c8;
  logic        [     LEVELS-1:0]              short_c8;
  logic                                       full_c8;
  logic        [      AGG_W-1:0]              unranked_sum_c8;
  logic                                       unranked_exact_c8;
  logic                                       unranked_short_c8;
  logic                                       unranked_zero_c8;
  logic        [      AGG_W-1:0]              evict_sum_c8;
  logic                                       better_bound_c8;
  view_t                                      view_before_c8;
  logic        [VIEW_LEVELS-1:0]              match_keep_c8;
  logic        [VIEW_LEVELS-1:0]              match_up_c8;
  logic        [VIEW_LEVELS-1:0]              match_down_c8;
  logic        [VIEW_LEVELS-1:0]              match_new_c8;
  logic        [VIEW_LEVELS-1:0]              match_price_c8;
  logic                                       match_other_c8;
  logic                                       before_empty_c8;
  logic                                       other_degraded_c8;
  logic        [      SEQ_W-1:0]              seq_next_c8;
  logic        [   ORDERS_W-1:0]              orders_next_c8;
  logic                                       live_valid_c8;
  logic signed [    DELTA_W-1:0]              live_delta_c8;

  // Cycle 8 update
  side_t                                      side_c8;
  side_t                                      new_side_c8;
  logic        [     LEVELS-1:0][PRICE_W-1:0] level_price_c8;
  logic        [     LEVELS-1:0][  AGG_W-1:0] level_quantity_c8;
  logic        [     LEVELS-1:0][PRICE_W-1:0] new_price_c8;
  logic        [     LEVELS-1:0][  AGG_W-1:0] new_quantity_c8;
  logic                                       unranked_nonzero_c8;
  logic                                       level_short_c8;
  logic                                       unranked_push_c8;
  logic        [VIEW_LEVELS-1:0]              pick_update_c8;
  logic        [VIEW_LEVELS-1:0]              pick_new_c8;
  logic        [VIEW_LEVELS-1:0]              pick_down_c8;
  logic        [VIEW_LEVELS-1:0]              pick_up_c8;
  side_view_t                                 before_op_c8;
  logic        [VIEW_LEVELS-1:0]              same_c8;
  logic                                       inexact_c8;
  logic                                       blank_after_c8;
  logic                                       changed_c8;
  logic                                       publish_c8;
  row_t                                       row_next_c8;

  // Cycle 9
  logic                                       valid_c9;
  logic                                       result_c9;
  logic                                       publish_c9;
  logic                                       query_c9;
  logic                                       replace_first_c9;
  logic        [    INSTR_W-1:0]              instrument_c9;
  row_t                                       row_c9;
  view_t                                      view_before_c9;
  logic                                       blank_c9;
  logic                                       level_short_c9;
  logic                                       unranked_push_c9;
  logic                                       live_valid_c9;
  logic signed [    DELTA_W-1:0]              live_delta_c9;
  view_t                                      view_after_c9;
  book_t                                      record_c9;

  // Sweep every row to zero after reset
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active <= 1'b1;
      init_index  <= '0;
      init_done_o <= 1'b0;
    end else if (init_active) begin
      init_index <= init_index + 1'b1;
      if (init_index == ADDR_LAST) begin
        init_active <= 1'b0;
        init_done_o <= 1'b1;
      end
    end
  end

  assign init_next = init_active && (init_index != ADDR_LAST);

  // Register the write of the sweep or of cycle 9 a cycle ahead, so that the heavily loaded RAM
  // pins follow registers. The write enable may also be set in the cycle after an operation, when
  // the RAM is idle, which keeps it a register apart from the select.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_select_q <= 1'b1;
      write_enable_q <= 1'b1;
      write_index_q  <= '0;
    end else begin
      write_select_q <= init_next || valid_c8;
      write_enable_q <= init_next || valid_c8 || level_op_i.valid;
      write_index_q  <= init_next ? init_index + 1'b1 : ADDR_W'(op_c8.instrument);
    end
  end

  // Read in cycle 6 and write in cycle 9 of an operation, which never meet
  assign ram_en    = write_select_q || level_op_i.valid;
  assign ram_we    = write_enable_q;
  assign ram_wdata = row_c9;

  // Select the two address copies in two forms that agree whenever the RAM is enabled. Synthesis
  // would join two equal copies, and one driver for every macro misses the clock.
  assign ram_addr_low = write_select_q ? write_index_q : ADDR_W'(level_op_i.instrument);
  assign ram_addr_high = level_op_i.valid ? ADDR_W'(level_op_i.instrument) : write_index_q;

  tmq_ram_1rw #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(LOW_W)
  ) u_ram_low (
      .clk    (clk),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr_low),
      .wdata_i(ram_wdata[LOW_W-1:0]),
      .rdata_o(ram_rdata[LOW_W-1:0])
  );

  tmq_ram_1rw #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(HIGH_W)
  ) u_ram_high (
      .clk    (clk),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr_high),
      .wdata_i(ram_wdata[ROW_W-1:LOW_W]),
      .rdata_o(ram_rdata[ROW_W-1:LOW_W])
  );

  // Cycle 6: register the operation and spot the row that cycle 7 must forward
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c7 <= 1'b0;
    end else begin
      valid_c7 <= level_op_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    op_c7      <= level_op_i;
    forward_c7 <= valid_c8 && (op_c8.instrument == level_op_i.instrument);
  end

  // Cycle 7: take the row being written in place of the RAM's stale copy
  assign row_c7 = forward_c7 ? row_c9 : ram_rdata;
  assign side_c7 = row_c7.side[op_c7.side];
  assign other_c7 = side_e'(~op_c7.side);

  // Take a zero quantity as no change, so that no empty level or stray bound is stored
  assign increase_c7 = (op_c7.kind == LEVEL_INCREASE) && (op_c7.quantity != '0);
  assign decrease_c7 = (op_c7.kind == LEVEL_DECREASE) && (op_c7.quantity != '0);
  assign clear_c7 = op_c7.kind == LEVEL_CLEAR;

  // Split the operated side for the compares
  for (genvar level = 0; level < LEVELS; level++) begin : g_split_c7
    assign level_price_c7[level]    = side_c7.level[level].price;
    assign level_quantity_c7[level] = side_c7.level[level].quantity;
  end

  tmq_book_levels_scan #(
      .CFG(CFG)
  ) u_scan (
      .ask_i           (op_c7.side == SIDE_ASK),
      .increase_i      (increase_c7),
      .price_i         (op_c7.price),
      .quantity_i      (op_c7.quantity),
      .level_price_i   (level_price_c7),
      .level_quantity_i(level_quantity_c7),
      .count_i         (side_c7.count),
      .unranked_i      (side_c7.unranked),
      .bound_i         (side_c7.bound),
      .hit_o           (hit_c7),
      .ahead_o         (ahead_c7),
      .sum_o           (sum_c7),
      .exact_o         (exact_c7),
      .short_o         (short_c7),
      .full_o          (full_c7),
      .unranked_sum_o  (unranked_sum_c7),
      .unranked_exact_o(unranked_exact_c7),
      .unranked_short_o(unranked_short_c7),
      .unranked_zero_o (unranked_zero_c7),
      .evict_sum_o     (evict_sum_c7),
      .better_bound_o  (better_bound_c7)
  );

  // Form the view before. The add half of a replace takes the view that its delete half
  // carried, so that one record covers both halves.
  assign own_view_c7[SIDE_BID] = side_view(row_c7.side[SIDE_BID].level);
  assign own_view_c7[SIDE_ASK] = side_view(row_c7.side[SIDE_ASK].level);
  assign blank_before_c7 = row_c7.inexact || degraded(
      row_c7.side[SIDE_BID].count, row_c7.side[SIDE_BID].unranked
  ) || degraded(
      row_c7.side[SIDE_ASK].count, row_c7.side[SIDE_ASK].unranked
  );
  assign carried_c7 = forward_c7 && replace_first_c9 && op_c7.replace_second;

  always_comb begin
    if (carried_c7) begin
      view_before_c7 = view_before_c9;
    end else if (blank_before_c7) begin
      view_before_c7 = '0;
    end else begin
      view_before_c7 = own_view_c7;
    end
  end

  assign before_op_c7 = view_before_c7[op_c7.side];
  assign before_other_c7 = view_before_c7[other_c7];

  // Compare every level that can land in the view with the view before
  always_comb begin
    for (int position = 0; position < VIEW_LEVELS; position++) begin
      match_keep_c7[position] = shown(rank_at(side_c7.level, position)) == before_op_c7[position];
      match_up_c7[position] = shown(rank_at(side_c7.level, position + 1)) == before_op_c7[position];
      match_down_c7[position] = shown(rank_at(side_c7.level, position - 1)) ==
          before_op_c7[position];
      match_new_c7[position] = {op_c7.price, op_c7.quantity} == before_op_c7[position];
      match_price_c7[position] = op_c7.price == before_op_c7[position].price;
    end
  end

  // Cycle 7 to 8 registers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c8 <= 1'b0;
    end else begin
      valid_c8 <= valid_c7;
    end
  end

  always_ff @(posedge clk) begin
    op_c8             <= op_c7;
    increase_c8       <= increase_c7;
    decrease_c8       <= decrease_c7;
    clear_c8          <= clear_c7;
    row_c8            <= row_c7;
    hit_c8            <= hit_c7;
    ahead_c8          <= ahead_c7;
    sum_c8            <= sum_c7;
    exact_c8          <= exact_c7;
    short_c8          <= short_c7;
    full_c8           <= full_c7;
    unranked_sum_c8   <= unranked_sum_c7;
    unranked_exact_c8 <= unranked_exact_c7;
    unranked_short_c8 <= unranked_short_c7;
    unranked_zero_c8  <= unranked_zero_c7;
    evict_sum_c8      <= evict_sum_c7;
    better_bound_c8   <= better_bound_c7;
    view_before_c8    <= view_before_c7;
    match_keep_c8     <= match_keep_c7;
    match_up_c8       <= match_up_c7;
    match_down_c8     <= match_down_c7;
    match_new_c8      <= match_new_c7;
    match_price_c8    <= match_price_c7;
    match_other_c8    <= side_view(row_c7.side[other_c7].level) == before_other_c7;
    before_empty_c8   <= view_before_c7 == '0;
    other_degraded_c8 <= degraded(row_c7.side[other_c7].count, row_c7.side[other_c7].unranked);
    seq_next_c8       <= row_c7.seq_num + 1'b1;
  end

  // Count live orders, all of them leaving at a clear
  always_ff @(posedge clk) begin
    if (clear_c7) begin
      orders_next_c8 <= '0;
      live_valid_c8  <= row_c7.orders != '0;
      live_delta_c8  <= -DELTA_W'(row_c7.orders);
    end else begin
      orders_next_c8 <= row_c7.orders + ORDERS_W'(op_c7.order_delta);
      live_valid_c8  <= op_c7.order_delta != '0;
      live_delta_c8  <= DELTA_W'(op_c7.order_delta);
    end
  end

  // Cycle 8: apply the operation to its side
  assign side_c8 = row_c8.side[op_c8.side];

  for (genvar level = 0; level < LEVELS; level++) begin : g_split_c8
    assign level_price_c8[level]             = side_c8.level[level].price;
    assign level_quantity_c8[level]          = side_c8.level[level].quantity;
    assign new_side_c8.level[level].price    = new_price_c8[level];
    assign new_side_c8.level[level].quantity = new_quantity_c8[level];
  end

  tmq_book_levels_shift #(
      .CFG        (CFG),
      .VIEW_LEVELS(VIEW_LEVELS)
  ) u_shift (
      .increase_i        (increase_c8),
      .decrease_i        (decrease_c8),
      .price_i           (op_c8.price),
      .quantity_i        (op_c8.quantity),
      .level_price_i     (level_price_c8),
      .level_quantity_i  (level_quantity_c8),
      .count_i           (side_c8.count),
      .unranked_i        (side_c8.unranked),
      .bound_i           (side_c8.bound),
      .hit_i             (hit_c8),
      .ahead_i           (ahead_c8),
      .sum_i             (sum_c8),
      .exact_i           (exact_c8),
      .short_i           (short_c8),
      .full_i            (full_c8),
      .unranked_sum_i    (unranked_sum_c8),
      .unranked_exact_i  (unranked_exact_c8),
      .unranked_short_i  (unranked_short_c8),
      .unranked_zero_i   (unranked_zero_c8),
      .evict_sum_i       (evict_sum_c8),
      .better_bound_i    (better_bound_c8),
      .level_price_o     (new_price_c8),
      .level_quantity_o  (new_quantity_c8),
      .count_o           (new_side_c8.count),
      .unranked_o        (new_side_c8.unranked),
      .bound_o           (new_side_c8.bound),
      .unranked_nonzero_o(unranked_nonzero_c8),
      .level_short_o     (level_short_c8),
      .unranked_push_o   (unranked_push_c8),
      .pick_update_o     (pick_update_c8),
      .pick_new_o        (pick_new_c8),
      .pick_down_o       (pick_down_c8),
      .pick_up_o         (pick_up_c8)
  );

  // Decide the status after the operation
  assign inexact_c8 = (row_c8.inexact && !clear_c8) || op_c8.mark_inexact || level_short_c8;
  assign blank_after_c8 = clear_c8 || inexact_c8 || other_degraded_c8
      || (unranked_nonzero_c8 && (new_side_c8.count < COUNT_W'(VIEW_LEVELS)));

  // Compare the view after from the precomputed matches of whichever level each position takes
  assign before_op_c8 = view_before_c8[op_c8.side];

  always_comb begin
    for (int position = 0; position < VIEW_LEVELS; position++) begin
      if (pick_update_c8[position]) begin
        same_c8[position] = match_price_c8[position] &&
            (saturate(sum_c8[position]) == before_op_c8[position].quantity);
      end else if (pick_new_c8[position]) begin
        same_c8[position] = match_new_c8[position];
      end else if (pick_down_c8[position]) begin
        same_c8[position] = match_down_c8[position];
      end else if (pick_up_c8[position]) begin
        same_c8[position] = match_up_c8[position];
      end else begin
        same_c8[position] = match_keep_c8[position];
      end
    end
  end

  assign changed_c8 = blank_after_c8 ? !before_empty_c8 : !((&same_c8) && match_other_c8);
  assign publish_c8 = !op_c8.replace_first && (op_c8.kind != LEVEL_QUERY) && changed_c8;

  // Assemble the row to write back
  always_comb begin
    row_next_c8 = row_c8;
    if (clear_c8) begin
      row_next_c8.side = '0;
    end else begin
      row_next_c8.side[op_c8.side] = new_side_c8;
    end
    row_next_c8.inexact = inexact_c8;
    row_next_c8.orders  = orders_next_c8;
    row_next_c8.seq_num = publish_c8 ? seq_next_c8 : row_c8.seq_num;
  end

  // Cycle 8 to 9 registers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_c9         <= 1'b0;
      result_c9        <= 1'b0;
      publish_c9       <= 1'b0;
      query_c9         <= 1'b0;
      level_short_c9   <= 1'b0;
      unranked_push_c9 <= 1'b0;
      live_valid_c9    <= 1'b0;
    end else begin
      valid_c9         <= valid_c8;
      result_c9        <= valid_c8 && !op_c8.replace_first;
      publish_c9       <= valid_c8 && publish_c8;
      query_c9         <= valid_c8 && (op_c8.kind == LEVEL_QUERY);
      level_short_c9   <= valid_c8 && level_short_c8;
      unranked_push_c9 <= valid_c8 && unranked_push_c8;
      live_valid_c9    <= valid_c8 && live_valid_c8;
    end
  end

  // Hold the written row at zero through the sweep, which writes it to every row
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      row_c9 <= '0;
    end else if (!init_active) begin
      row_c9 <= row_next_c8;
    end
  end

  always_ff @(posedge clk) begin
    replace_first_c9 <= op_c8.replace_first;
    instrument_c9    <= op_c8.instrument;
    view_before_c9   <= view_before_c8;
    blank_c9         <= blank_after_c8;
    live_delta_c9    <= live_delta_c8;
  end

  // Cycle 9: the row is written back, and the record and status are formed from it
  always_comb begin
    if (blank_c9) begin
      view_after_c9 = '0;
    end else begin
      view_after_c9[SIDE_BID] = side_view(row_c9.side[SIDE_BID].level);
      view_after_c9[SIDE_ASK] = side_view(row_c9.side[SIDE_ASK].level);
    end
  end

  always_comb begin
    record_c9            = '0;
    record_c9.instrument = instrument_c9;
    record_c9.seq_num    = row_c9.seq_num;
    for (int position = 0; position < VIEW_LEVELS; position++) begin
      record_c9.bid[position] = view_after_c9[SIDE_BID][position];
      record_c9.ask[position] = view_after_c9[SIDE_ASK][position];
    end
  end

  // Cycle 10 outputs
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o   <= 1'b0;
      result_publish_o <= 1'b0;
      query_valid_o    <= 1'b0;
      events_o         <= '0;
    end else begin
      result_valid_o         <= result_c9;
      result_publish_o       <= publish_c9;
      query_valid_o          <= query_c9;
      events_o.level_short   <= level_short_c9;
      events_o.unranked_push <= unranked_push_c9;
      events_o.live_valid    <= live_valid_c9;
      events_o.live_delta    <= live_valid_c9 ? live_delta_c9 : '0;
    end
  end

  always_ff @(posedge clk) begin
    result_record_o <= record_c9;
  end

  always_ff @(posedge clk) begin
    query_o.bid_count    <= row_c9.side[SIDE_BID].count;
    query_o.ask_count    <= row_c9.side[SIDE_ASK].count;
    query_o.bid_unranked <= row_c9.side[SIDE_BID].unranked != '0;
    query_o.ask_unranked <= row_c9.side[SIDE_ASK].unranked != '0;
    query_o.bid_degraded <= degraded(row_c9.side[SIDE_BID].count, row_c9.side[SIDE_BID].unranked);
    query_o.ask_degraded <= degraded(row_c9.side[SIDE_ASK].count, row_c9.side[SIDE_ASK].unranked);
    query_o.inexact      <= row_c9.inexact;
    query_o.orders       <= row_c9.orders;
    query_o.seq_num      <= row_c9.seq_num;
  end

  // Operations arrive one a slot, after the sweep
  assert property (@(posedge clk) disable iff (!rst_ni) level_op_i.valid |-> init_done_o)
  else $error("tmq_book_levels: operation during the initialization sweep");

  assert property (@(posedge clk) disable iff (!rst_ni) level_op_i.valid |-> ##1 !level_op_i.valid)
  else $error("tmq_book_levels: operations in consecutive cycles");

  assert property (@(posedge clk) disable iff (!rst_ni) level_op_i.valid |-> !valid_c9)
  else $error("tmq_book_levels: row read and write in one cycle");

  // Write controls registered ahead agree with the write they stand for
  assert property (@(posedge clk) disable iff (!rst_ni) write_select_q == (init_active || valid_c9))
  else $error("tmq_book_levels: level RAM write select out of step");

  assert property (@(posedge clk) disable iff (!rst_ni) ram_en |-> ram_we == write_select_q)
  else $error("tmq_book_levels: level RAM write enable out of step");

  assert property (@(posedge clk) disable iff (!rst_ni) ram_en |-> ram_addr_low == ram_addr_high)
  else $error("tmq_book_levels: level RAM halves addressed apart");

  // The add half of a replace follows its delete half on the same instrument
  assert property (@(posedge clk) disable iff (!rst_ni)
    valid_c8 && op_c8.replace_first |->
        level_op_i.valid && level_op_i.replace_second && (level_op_i.instrument == op_c8.instrument))
  else $error("tmq_book_levels: delete half of a replace without its add half");

  // Rows written back keep the level invariants
  assert property (@(posedge clk) disable iff (!rst_ni) valid_c9 |-> side_sorted(
      row_c9.side[SIDE_BID].level, row_c9.side[SIDE_BID].count, 1'b0
  ) && side_sorted(
      row_c9.side[SIDE_ASK].level, row_c9.side[SIDE_ASK].count, 1'b1
  ))
  else $error("tmq_book_levels: ranked levels out of order, empty or past the count");

  assert property (@(posedge clk) disable iff (!rst_ni) valid_c9 |-> side_bounded(
      row_c9.side[SIDE_BID], 1'b0
  ) && side_bounded(
      row_c9.side[SIDE_ASK], 1'b1
  ))
  else $error("tmq_book_levels: unranked bound out of step with the unranked quantity");

  // Every operation but the delete half of a replace gives a result
  assert property (@(posedge clk) disable iff (!rst_ni)
    level_op_i.valid && !level_op_i.replace_first |-> ##4 result_valid_o)
  else $error("tmq_book_levels: operation without a result");

  assert property (@(posedge clk) disable iff (!rst_ni)
    level_op_i.valid && level_op_i.replace_first |-> ##4 !result_valid_o)
  else $error("tmq_book_levels: delete half of a replace gave a result");

  assert property (@(posedge clk) disable iff (!rst_ni)
    level_op_i.valid && (level_op_i.kind == LEVEL_QUERY) |-> ##4 query_valid_o)
  else $error("tmq_book_levels: query without a status");

  assert property (@(posedge clk) disable iff (!rst_ni) result_publish_o |-> result_valid_o)
  else $error("tmq_book_levels: record without a result");

endmodule
