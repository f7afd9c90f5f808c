// Builder cover points

module tmq_book_cover
  import tmq_book_pkg::*;
#(
    parameter int unsigned FREE_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_ni,

    input logic                msg_valid_i,
    input logic                cmd_valid_i,
    input cmd_t                cmd_i,
    input logic                clear_step_i,
    input logic [  FREE_W-1:0] free_i,
    input logic [  FREE_W-1:0] in_flight_i,

    input level_op_t      level_op_i,
    input orders_events_t orders_events_i,

    input logic               operation_i,
    input logic               replace_second_i,
    input side_e              side_i,
    input logic               clear_i,
    input logic [COUNT_W-1:0] count_before_i,
    input logic [  AGG_W-1:0] unranked_before_i,
    input logic [COUNT_W-1:0] count_after_i,
    input logic [  AGG_W-1:0] unranked_after_i,
    input logic               direct_push_i,
    input logic               evict_push_i,

    input logic                     publish_i,
    input logic [1:0][PRICE_W-1:0] best_before_i,
    input logic [1:0][PRICE_W-1:0] best_after_i,
    input logic [1:0]              best_present_i
);

  localparam int unsigned VIEW_LEVELS = 3;

  // Sampled values, one per cover point
  int replace_move;
  int replace_reference;
  int add_room;
  int unranked_push;
  int degraded_change;
  int clear_all_traffic;
  int command_credit;

  // Replace halves and the side they act on, one cycle behind the level book's update stage
  logic  replace_second_q;
  side_e side_q;

  covergroup cg_tmq_builder_replace_move;
    cp_best: coverpoint replace_move {bins kept = {0}; bins moved = {1}; bins emptied = {2};}
  endgroup

  covergroup cg_tmq_builder_replace_reference;
    cp_reference: coverpoint replace_reference {bins known = {0}; bins unknown = {1};}
  endgroup

  covergroup cg_tmq_builder_table;
    cp_room: coverpoint add_room {bins stored = {0}; bins full = {1};}
  endgroup

  covergroup cg_tmq_builder_unranked;
    cp_push: coverpoint unranked_push {bins unranked_add = {1}; bins evicted = {2};}
  endgroup

  covergroup cg_tmq_builder_degraded;
    cp_change: coverpoint degraded_change {
      bins entered = {1}; bins recovered_by_rank = {2}; bins recovered_by_drain = {3};
      bins cleared = {4};
    }
  endgroup

  covergroup cg_tmq_builder_clear_all;
    cp_feed: coverpoint clear_all_traffic {bins quiet = {0}; bins message_waiting = {1};}
  endgroup

  covergroup cg_tmq_builder_command_credit;
    cp_fifo: coverpoint command_credit {
      bins credit = {0}; bins promised = {1}; bins fifo_full = {2};
    }
  endgroup

  cg_tmq_builder_replace_move      cover_replace_move = new();
  cg_tmq_builder_replace_reference cover_replace_reference = new();
  cg_tmq_builder_table             cover_table = new();
  cg_tmq_builder_unranked          cover_unranked = new();
  cg_tmq_builder_degraded          cover_degraded = new();
  cg_tmq_builder_clear_all         cover_clear_all = new();
  cg_tmq_builder_command_credit    cover_command_credit = new();

  function automatic logic degraded(input logic [COUNT_W-1:0] count,
                                    input logic [AGG_W-1:0] unranked);
    return (unranked != '0) && (count < COUNT_W'(VIEW_LEVELS));
  endfunction

  // Delay the replace flag of the update stage to the record stage
  always @(posedge clk) begin
    replace_second_q <= operation_i && replace_second_i;
    side_q           <= side_i;
  end

  // Sample each case in the cycle it happens
  always @(posedge clk) begin
    if (rst_ni) begin
      // Best price of a replace's side, before the delete half and after the add half
      if (replace_second_q && publish_i) begin
        replace_move = !best_present_i[side_q] ? 2 :
            int'(best_after_i[side_q] != best_before_i[side_q]);
        cover_replace_move.sample();
      end

      // Old reference of a replace, at its delete half
      if (level_op_i.valid && level_op_i.replace_first) begin
        replace_reference = int'(orders_events_i.unknown);
        cover_replace_reference.sample();
      end

      // Room for an add in the order table
      if (level_op_i.valid && level_op_i.kind == LEVEL_INCREASE) begin
        add_room = int'(orders_events_i.table_full);
        cover_table.sample();
      end

      // Quantity pushed into the unranked aggregate
      if (operation_i && (direct_push_i || evict_push_i)) begin
        unranked_push = evict_push_i ? 2 : 1;
        cover_unranked.sample();
      end

      // Degraded status of the operated side
      if (operation_i) begin
        degraded_change = 0;
        if (degraded(count_before_i, unranked_before_i)) begin
          if (clear_i) degraded_change = 4;
          else if (unranked_after_i == '0) degraded_change = 3;
          else if (!degraded(count_after_i, unranked_after_i)) degraded_change = 2;
        end else if (!clear_i && degraded(count_after_i, unranked_after_i)) begin
          degraded_change = 1;
        end
        if (degraded_change != 0) cover_degraded.sample();
      end

      // Feed against each instrument that a clear-all empties
      if (clear_step_i && cmd_i.kind == CMD_CLEAR_ALL) begin
        clear_all_traffic = int'(msg_valid_i);
        cover_clear_all.sample();
      end

      // Record FIFO while a command waits
      if (cmd_valid_i) begin
        command_credit = free_i == '0 ? 2 : free_i <= in_flight_i ? 1 : 0;
        cover_command_credit.sample();
      end
    end
  end

endmodule

// Attach the cover points to every builder top
bind tmq_book_top tmq_book_cover u_cover (
    .clk              (clk),
    .rst_ni           (rst_sync_n),
    .msg_valid_i      (msg_valid_i),
    .cmd_valid_i      (cmd_valid),
    .cmd_i            (cmd),
    .clear_step_i     (u_intake.cmd_take),
    .free_i           (free),
    .in_flight_i      (u_intake.in_flight_q),
    .level_op_i       (level_op),
    .orders_events_i  (orders_events),
    .operation_i      (u_levels.valid_c8),
    .replace_second_i (u_levels.op_c8.replace_second),
    .side_i           (u_levels.op_c8.side),
    .clear_i          (u_levels.clear_c8),
    .count_before_i   (u_levels.side_c8.count),
    .unranked_before_i(u_levels.side_c8.unranked),
    .count_after_i    (u_levels.new_side_c8.count),
    .unranked_after_i (u_levels.new_side_c8.unranked),
    .direct_push_i    (u_levels.u_shift.push),
    .evict_push_i     (u_levels.u_shift.evict),
    .publish_i        (u_levels.publish_c9),
    .best_before_i    ({u_levels.view_before_c9[tmq_book_pkg::SIDE_ASK][0].price,
                        u_levels.view_before_c9[tmq_book_pkg::SIDE_BID][0].price}),
    .best_after_i     ({u_levels.view_after_c9[tmq_book_pkg::SIDE_ASK][0].price,
                        u_levels.view_after_c9[tmq_book_pkg::SIDE_BID][0].price}),
    .best_present_i   ({u_levels.view_after_c9[tmq_book_pkg::SIDE_ASK][0].quantity != '0,
                        u_levels.view_after_c9[tmq_book_pkg::SIDE_BID][0].quantity != '0})
);
