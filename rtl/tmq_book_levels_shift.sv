// Level book side update

module tmq_book_levels_shift
  import tmq_book_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned VIEW_LEVELS = 3,
    localparam int unsigned LEVELS = CFG.levels
) (
    input logic               increase_i,
    input logic               decrease_i,
    input logic [PRICE_W-1:0] price_i,
    input logic [  QTY_W-1:0] quantity_i,

    input logic [ LEVELS-1:0][PRICE_W-1:0] level_price_i,
    input logic [ LEVELS-1:0][  AGG_W-1:0] level_quantity_i,
    input logic [COUNT_W-1:0]              count_i,
    input logic [  AGG_W-1:0]              unranked_i,
    input logic [PRICE_W-1:0]              bound_i,

    input logic [LEVELS-1:0]            hit_i,
    input logic [LEVELS-1:0]            ahead_i,
    input logic [LEVELS-1:0][AGG_W-1:0] sum_i,
    input logic [LEVELS-1:0]            exact_i,
    input logic [LEVELS-1:0]            short_i,
    input logic                         full_i,
    input logic [ AGG_W-1:0]            unranked_sum_i,
    input logic                         unranked_exact_i,
    input logic                         unranked_short_i,
    input logic                         unranked_zero_i,
    input logic [ AGG_W-1:0]            evict_sum_i,
    input logic                         better_bound_i,

    output logic [ LEVELS-1:0][PRICE_W-1:0] level_price_o,
    output logic [ LEVELS-1:0][  AGG_W-1:0] level_quantity_o,
    output logic [COUNT_W-1:0]              count_o,
    output logic [  AGG_W-1:0]              unranked_o,
    output logic [PRICE_W-1:0]              bound_o,
    output logic                            unranked_nonzero_o,
    output logic                            level_short_o,
    output logic                            unranked_push_o,

    output logic [VIEW_LEVELS-1:0] pick_update_o,
    output logic [VIEW_LEVELS-1:0] pick_new_o,
    output logic [VIEW_LEVELS-1:0] pick_down_o,
    output logic [VIEW_LEVELS-1:0] pick_up_o
);

  logic              hit;
  logic              hit_exact;
  logic              hit_short;
  logic              rankable;
  logic              update;
  logic              insert;
  logic              evict;
  logic              push;
  logic              remove;
  logic              take;
  logic              drain;

  logic [LEVELS-1:0] pick_update;
  logic [LEVELS-1:0] pick_new;
  logic [LEVELS-1:0] pick_down;
  logic [LEVELS-1:0] pick_up;

  // Find the matching level
  assign hit             = |hit_i;
  assign hit_exact       = |(hit_i & exact_i);
  assign hit_short       = |(hit_i & short_i);
  assign rankable        = unranked_zero_i || better_bound_i;

  // Classify the operation
  assign update          = hit && (increase_i || (decrease_i && !hit_exact && !hit_short));
  assign remove          = hit && decrease_i && (hit_exact || hit_short);
  assign insert          = increase_i && !hit && rankable && !(full_i && ahead_i[LEVELS-1]);
  assign evict           = insert && full_i;
  assign push            = increase_i && !hit && !insert;
  assign take            = decrease_i && !hit;
  assign drain           = take && (unranked_exact_i || unranked_short_i);

  assign level_short_o   = decrease_i && (hit ? hit_short : unranked_short_i);
  assign unranked_push_o = push || evict;

  // Shift and insert or remove, one mux per level
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    logic               front;
    logic               pick_keep;
    logic [PRICE_W-1:0] prior_price;
    logic [  AGG_W-1:0] prior_quantity;
    logic [PRICE_W-1:0] next_price;
    logic [  AGG_W-1:0] next_quantity;

    // Adjacent levels, empty past either end
    if (level == 0) begin : g_first
      assign front          = 1'b1;
      assign prior_price    = '0;
      assign prior_quantity = '0;
    end else begin : g_rest
      assign front          = ahead_i[level-1];
      assign prior_price    = level_price_i[level-1];
      assign prior_quantity = level_quantity_i[level-1];
    end

    if (level == LEVELS - 1) begin : g_last
      assign next_price    = '0;
      assign next_quantity = '0;
    end else begin : g_inner
      assign next_price    = level_price_i[level+1];
      assign next_quantity = level_quantity_i[level+1];
    end

    assign pick_update[level] = update && hit_i[level];
    assign pick_new[level] = insert && !ahead_i[level] && front;
    assign pick_down[level] = insert && !ahead_i[level] && !front;
    assign pick_up[level] = remove && !ahead_i[level];

    assign pick_keep = !(pick_update[level] || pick_new[level] || pick_down[level] || pick_up[level]);

    // Mux the selects in parallel, because they are exclusive and arrive last
    assign level_price_o[level] = ({PRICE_W{pick_keep || pick_update[level]}} & level_price_i[level])
        | ({PRICE_W{pick_new[level]}} & price_i)
        | ({PRICE_W{pick_down[level]}} & prior_price)
        | ({PRICE_W{pick_up[level]}} & next_price);
    assign level_quantity_o[level] = ({AGG_W{pick_keep}} & level_quantity_i[level])
        | ({AGG_W{pick_update[level]}} & sum_i[level])
        | ({AGG_W{pick_new[level]}} & AGG_W'(quantity_i))
        | ({AGG_W{pick_down[level]}} & prior_quantity)
        | ({AGG_W{pick_up[level]}} & next_quantity);
  end

  assign pick_update_o = pick_update[VIEW_LEVELS-1:0];
  assign pick_new_o    = pick_new[VIEW_LEVELS-1:0];
  assign pick_down_o   = pick_down[VIEW_LEVELS-1:0];
  assign pick_up_o     = pick_up[VIEW_LEVELS-1:0];

  // Update the count
  always_comb begin
    count_o = count_i;
    if (insert && !full_i) begin
      count_o = count_i + 1'b1;
    end else if (remove) begin
      count_o = count_i - 1'b1;
    end
  end

  // Update the unranked quantity and its bound
  always_comb begin
    unranked_o         = unranked_i;
    bound_o            = bound_i;
    unranked_nonzero_o = !unranked_zero_i;
    if (push) begin
      unranked_o         = unranked_sum_i;
      unranked_nonzero_o = 1'b1;
      if (rankable) begin
        bound_o = price_i;
      end
    end else if (evict) begin
      unranked_o         = evict_sum_i;
      bound_o            = level_price_i[LEVELS-1];
      unranked_nonzero_o = 1'b1;
    end else if (take) begin
      unranked_o         = drain ? '0 : unranked_sum_i;
      unranked_nonzero_o = !drain;
      if (drain) begin
        bound_o = '0;
      end
    end
  end

endmodule
