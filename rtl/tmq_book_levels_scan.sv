// Level book side compares and sums

module tmq_book_levels_scan
  import tmq_book_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned LEVELS = CFG.levels
) (
    input logic               ask_i,
    input logic               increase_i,
    input logic [PRICE_W-1:0] price_i,
    input logic [  QTY_W-1:0] quantity_i,

    input logic [ LEVELS-1:0][PRICE_W-1:0] level_price_i,
    input logic [ LEVELS-1:0][  AGG_W-1:0] level_quantity_i,
    input logic [COUNT_W-1:0]              count_i,
    input logic [  AGG_W-1:0]              unranked_i,
    input logic [PRICE_W-1:0]              bound_i,

    output logic [LEVELS-1:0]            hit_o,
    output logic [LEVELS-1:0]            ahead_o,
    output logic [LEVELS-1:0][AGG_W-1:0] sum_o,
    output logic [LEVELS-1:0]            exact_o,
    output logic [LEVELS-1:0]            short_o,
    output logic                         full_o,
    output logic [ AGG_W-1:0]            unranked_sum_o,
    output logic                         unranked_exact_o,
    output logic                         unranked_short_o,
    output logic                         unranked_zero_o,
    output logic [ AGG_W-1:0]            evict_sum_o,
    output logic                         better_bound_o
);

  logic [AGG_W-1:0] amount;

  assign amount = AGG_W'(quantity_i);

  // Compare and add at every level
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    logic used;
    logic above;
    logic below;

    assign used = COUNT_W'(level) < count_i;
    assign above = level_price_i[level] > price_i;
    assign below = level_price_i[level] < price_i;

    assign hit_o[level] = used && (level_price_i[level] == price_i);
    assign ahead_o[level] = used && (ask_i ? below : above);

    assign sum_o[level] = increase_i ? level_quantity_i[level] + amount
                                     : level_quantity_i[level] - amount;
    assign exact_o[level] = level_quantity_i[level] == amount;
    assign short_o[level] = level_quantity_i[level] < amount;
  end

  assign full_o = count_i == COUNT_W'(LEVELS);

  // Unranked quantity and its bound
  assign unranked_sum_o = increase_i ? unranked_i + amount : unranked_i - amount;
  assign unranked_exact_o = unranked_i == amount;
  assign unranked_short_o = unranked_i < amount;
  assign unranked_zero_o = unranked_i == '0;
  assign better_bound_o = ask_i ? (price_i < bound_i) : (price_i > bound_i);

  // Worst level joining the unranked quantity
  assign evict_sum_o = unranked_i + level_quantity_i[LEVELS-1];

endmodule
