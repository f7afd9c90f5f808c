// Order table proof harness

// Yosys reads the wrapper first, with the unit's own assertions ignored, because read_slang
// refuses their implications. The harness then instantiates the wrapper as an elaborated module.
`ifdef TMQ_FORMAL_DUT

module tmq_book_orders_formal_dut
  import tmq_book_pkg::*;
#(
    parameter  int unsigned INSTRUMENTS = 2,
    parameter  int unsigned SETS = 2,
    parameter  int unsigned WAYS = 2,
    parameter  int unsigned STASH = 2,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_W = 1 + REF_W + INSTR_W + 1 + PRICE_W + QTY_W + EPOCH_W,
    localparam int unsigned ORDER_W = INSTR_W + 1 + PRICE_W + QTY_W
) (
    input  logic                                        clk,
    input  logic                                        rst_ni,
    input  op_t                                         op_i,
    output level_op_t                                   level_op_o,
    output logic                                        init_done_o,
    output orders_events_t                              events_o,
    output logic                                        sweep_active_o,
    output logic           [   SET_BITS-1:0]            sweep_index_o,
    output logic           [       SETS-1:0][WAYS*WAY_W-1:0] rows_o,
    output logic                                        write_o,
    output logic           [   SET_BITS-1:0]            write_set_o,
    output logic           [WAYS*WAY_W-1:0]             write_row_o,
    output logic           [      STASH-1:0]            stash_valid_o,
    output logic           [      STASH-1:0][REF_W-1:0] stash_reference_o,
    output logic           [      STASH-1:0][ORDER_W-1:0] stash_order_o,
    output logic           [INSTRUMENTS-1:0][EPOCH_W-1:0] epoch_o,
    output logic                                        handover_hit_o,
    output logic           [    INSTR_W-1:0]            handover_instrument_o,
    output side_e                                       handover_side_o,
    output logic                                        valid_s3_o,
    output logic                                        valid_s4_o,
    output logic                                        valid_s5_o,
    output op_t                                         op_s3_o,
    output logic                                        same_set_s3_o,
    output logic           [WAYS*WAY_W-1:0]             read_row_o,
    output logic                                        row_unique_o,
    output logic                                        stash_unique_o,
    output logic                                        write_select_o,
    output logic                                        write_enable_o,
    output logic                                        ram_enable_o
);

  localparam cfg_t FORMAL_CFG = '{
      instruments: INSTRUMENTS,
      sets: SETS,
      ways: WAYS,
      stash: STASH,
      levels: 4
  };

  tmq_book_orders #(
      .CFG(FORMAL_CFG)
  ) u_orders (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .op_i       (op_i),
      .level_op_o (level_op_o),
      .init_done_o(init_done_o),
      .events_o   (events_o)
  );

  // Bring out the set rows held in flops
  always_comb begin
    for (int unsigned set = 0; set < SETS; set++) begin
      rows_o[set] = u_orders.u_set_ram.g_flops.mem[set];
    end
  end

  // Bring out the table state and the cycle 3 registers
  assign sweep_active_o        = u_orders.sweep_active;
  assign sweep_index_o         = u_orders.sweep_index;
  assign write_o               = u_orders.write_q;
  assign write_set_o           = u_orders.write_set_q;
  assign write_row_o           = u_orders.write_row_q;
  assign stash_valid_o         = u_orders.stash_valid_q;
  assign stash_reference_o     = u_orders.stash_reference_q;
  assign stash_order_o         = u_orders.stash_q;
  assign epoch_o               = u_orders.epoch_q;
  assign handover_hit_o        = u_orders.handover_hit_q;
  assign handover_instrument_o = u_orders.handover_instrument_q;
  assign handover_side_o       = u_orders.handover_side_q;
  assign valid_s3_o            = u_orders.valid_s3;
  assign valid_s4_o            = u_orders.valid_s4;
  assign valid_s5_o            = u_orders.valid_s5;
  assign op_s3_o               = u_orders.op_s3;
  assign same_set_s3_o         = u_orders.same_set_s3;
  assign read_row_o            = u_orders.ram_rdata;

  // Bring out the RAM controls registered a cycle ahead
  assign write_select_o        = u_orders.write_select_q;
  assign write_enable_o        = u_orders.write_enable_q;
  assign ram_enable_o          = u_orders.ram_enable;

  // The uniqueness checks of the unit's own assertions
  assign row_unique_o          = u_orders.check_row_unique;
  assign stash_unique_o        = u_orders.check_stash_unique;

endmodule

`else

module tmq_book_orders_formal
  import tmq_book_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned SETS = 2,
    parameter int unsigned WAYS = 2,
    parameter int unsigned STASH = 2,
    parameter int unsigned REFERENCES = 8,
    parameter int unsigned PB = 2,
    parameter int unsigned QB = 2
) (
    input logic clk,
    input logic rst_ni,
    input op_t  op_in
);

  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned REF_BITS = $clog2(REFERENCES);
  localparam int unsigned INSTR_INDEX_W = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1;
  localparam int unsigned WAY_W = 1 + REF_W + INSTR_W + 1 + PRICE_W + QTY_W + EPOCH_W;
  localparam int unsigned ORDER_W = INSTR_W + 1 + PRICE_W + QTY_W;

  // Mirror the unit's way and order layouts
  typedef struct packed {
    logic               valid;
    logic [REF_W-1:0]   reference;
    logic [INSTR_W-1:0] instrument;
    side_e              side;
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   remaining;
    logic [EPOCH_W-1:0] epoch;
  } way_t;

  typedef way_t [WAYS-1:0] row_t;

  typedef struct packed {
    logic [INSTR_W-1:0] instrument;
    side_e              side;
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   remaining;
  } order_t;

  logic                                   started;
  level_op_t                              level_op;
  logic                                   init_done;
  orders_events_t                         events;
  logic                                   sweep_active;
  logic           [SET_BITS-1:0]          sweep_index;
  row_t           [    SETS-1:0]          rows;
  logic                                   write;
  logic           [SET_BITS-1:0]          write_set;
  row_t                                   write_row;
  logic           [   STASH-1:0]          stash_valid;
  logic           [   STASH-1:0][REF_W-1:0] stash_reference;
  order_t         [   STASH-1:0]          stash_order;
  logic           [INSTRUMENTS-1:0][EPOCH_W-1:0] epoch;
  logic                                   handover_hit;
  logic           [ INSTR_W-1:0]          handover_instrument;
  logic                                   handover_side;
  logic                                   valid_s3;
  logic                                   valid_s4;
  logic                                   valid_s5;
  op_t                                    op_s3;
  logic                                   same_set_s3;
  row_t                                   read_row;
  logic                                   row_unique;
  logic                                   stash_unique;
  logic                                   write_select;
  logic                                   write_enable;
  logic                                   ram_enable;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  tmq_book_orders_formal_dut u_dut (
      .clk                  (clk),
      .rst_ni               (rst_ni),
      .op_i                 (op_in),
      .level_op_o           (level_op),
      .init_done_o          (init_done),
      .events_o             (events),
      .sweep_active_o       (sweep_active),
      .sweep_index_o        (sweep_index),
      .rows_o               (rows),
      .write_o              (write),
      .write_set_o          (write_set),
      .write_row_o          (write_row),
      .stash_valid_o        (stash_valid),
      .stash_reference_o    (stash_reference),
      .stash_order_o        (stash_order),
      .epoch_o              (epoch),
      .handover_hit_o       (handover_hit),
      .handover_instrument_o(handover_instrument),
      .handover_side_o      (handover_side),
      .valid_s3_o           (valid_s3),
      .valid_s4_o           (valid_s4),
      .valid_s5_o           (valid_s5),
      .op_s3_o              (op_s3),
      .same_set_s3_o        (same_set_s3),
      .read_row_o           (read_row),
      .row_unique_o         (row_unique),
      .stash_unique_o       (stash_unique),
      .write_select_o       (write_select),
      .write_enable_o       (write_enable),
      .ram_enable_o         (ram_enable)
  );

  function automatic logic table_kind(input op_kind_e kind);
    return kind inside {OP_ADD, OP_REDUCE, OP_DELETE, OP_REPLACE_DELETE, OP_REPLACE_ADD};
  endfunction

  function automatic logic [SET_BITS-1:0] set_of_reference(input logic [REF_W-1:0] reference);
    return SET_BITS'(set_of(reference, SET_BITS));
  endfunction

  // Track the slot phase and the delete halves of replaces
  logic     phase;
  logic     past_delete_half;
  logic     second_delete_half;
  logic     running;

  always @(posedge clk) begin
    if (!rst_ni) begin
      phase              <= 1'b0;
      past_delete_half   <= 1'b0;
      second_delete_half <= 1'b0;
    end else begin
      phase              <= !phase;
      past_delete_half   <= op_in.valid && op_in.kind == OP_REPLACE_DELETE;
      second_delete_half <= past_delete_half;
    end
  end

  assign running = started && rst_ni;

  // Constrain the operations to what the intake issues, after one reset cycle
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    // Allow one operation per slot at a fixed phase, none during the sweep
    if (!running || !init_done || !phase) begin
      assume (!op_in.valid);
    end

    // Follow every delete half with its add half in the next slot
    if (running) begin
      assume ((op_in.valid && op_in.kind == OP_REPLACE_ADD) == second_delete_half);
    end

    // Keep the sizes small and the quantities nonzero, as the intake leaves them
    assume (op_in.kind != op_kind_e'(3'd7));
    assume (32'(op_in.instrument) < INSTRUMENTS);
    assume (op_in.reference < REF_W'(REFERENCES));
    assume (op_in.set == SET_W'(set_of_reference(op_in.reference)));
    assume (op_in.price < (PRICE_W'(1) << PB));
    assume (op_in.quantity < (QTY_W'(1) << QB));
    if (op_in.kind inside {OP_ADD, OP_REDUCE, OP_REPLACE_ADD}) begin
      assume (op_in.quantity != '0);
    end

    // Keep every epoch below its last value. A wrapped epoch can bring an old way back to
    // life, which the specification states as the limit of the table.
    for (int unsigned instrument = 0; instrument < INSTRUMENTS; instrument++) begin
      assume (epoch[instrument] != '1);
    end
  end

  // Model every order by reference, with its place in a way or the stash
  logic [REFERENCES-1:0]              model_live;
  logic [REFERENCES-1:0]              model_stash;
  order_t [REFERENCES-1:0]            model_order;
  logic                               model_handover_hit;
  logic [INSTR_W-1:0]                 model_handover_instrument;
  side_e                              model_handover_side;

  // Delay the operation to cycles 3 and 4
  op_t                                op_h3;
  op_t                                op_h4;

  always @(posedge clk) begin
    if (!rst_ni) begin
      op_h3.valid <= 1'b0;
      op_h4.valid <= 1'b0;
    end else begin
      op_h3 <= op_in;
      op_h4 <= op_h3;
    end
  end

  // Apply the operation of cycle 4 to the model, and predict its level operation and events
  logic [REFERENCES-1:0]              next_live;
  logic [REFERENCES-1:0]              next_stash;
  order_t [REFERENCES-1:0]            next_order;
  logic                               next_handover_hit;
  logic [INSTR_W-1:0]                 next_handover_instrument;
  side_e                              next_handover_side;
  level_op_t                          expect_level;
  orders_events_t                     expect_events;

  always_comb begin
    logic [REF_BITS-1:0] reference;
    logic [SET_BITS-1:0] set;
    logic [INSTR_W-1:0]  instrument;
    side_e               side;
    int unsigned         ways_used;
    int unsigned         stash_used;
    logic                known;
    order_t              order;

    next_live                = model_live;
    next_stash               = model_stash;
    next_order               = model_order;
    next_handover_hit        = model_handover_hit;
    next_handover_instrument = model_handover_instrument;
    next_handover_side       = model_handover_side;
    expect_level             = '0;
    expect_events            = '0;

    reference  = REF_BITS'(op_h4.reference);
    set        = set_of_reference(op_h4.reference);
    instrument = op_h4.instrument;
    side       = op_h4.side;
    known      = model_live[reference];
    order      = model_order[reference];
    ways_used  = 0;
    stash_used = 0;
    for (int unsigned other = 0; other < REFERENCES; other++) begin
      if (model_live[other] && !model_stash[other]
          && set_of_reference(REF_W'(other)) == set) begin
        ways_used++;
      end
      if (model_live[other] && model_stash[other]) begin
        stash_used++;
      end
    end

    expect_level.valid          = op_h4.valid;
    expect_level.instrument     = instrument;
    expect_level.replace_first  = op_h4.kind == OP_REPLACE_DELETE;
    expect_level.replace_second = op_h4.kind == OP_REPLACE_ADD;

    if (op_h4.valid) begin
      unique case (op_h4.kind)
        OP_ADD, OP_REPLACE_ADD: begin
          if (op_h4.kind == OP_REPLACE_ADD) begin
            instrument              = model_handover_instrument;
            side                    = model_handover_side;
            expect_level.instrument = instrument;
          end
          if (op_h4.kind == OP_REPLACE_ADD && !model_handover_hit) begin
            expect_level.kind = LEVEL_NONE;
          end else if (known) begin
            expect_level.kind         = LEVEL_NONE;
            expect_level.mark_inexact = 1'b1;
            expect_events.duplicate   = 1'b1;
          end else begin
            expect_level.kind     = LEVEL_INCREASE;
            expect_level.side     = side;
            expect_level.price    = op_h4.price;
            expect_level.quantity = op_h4.quantity;
            if (ways_used < WAYS || stash_used < STASH) begin
              expect_level.order_delta        = 2'sd1;
              next_live[reference]            = 1'b1;
              next_stash[reference]           = ways_used >= WAYS;
              next_order[reference].instrument = instrument;
              next_order[reference].side      = side;
              next_order[reference].price     = op_h4.price;
              next_order[reference].remaining = op_h4.quantity;
            end else begin
              expect_level.mark_inexact = 1'b1;
              expect_events.table_full  = 1'b1;
            end
          end
        end
        OP_REDUCE, OP_DELETE, OP_REPLACE_DELETE: begin
          if (known) begin
            expect_level.kind        = LEVEL_DECREASE;
            expect_level.instrument  = order.instrument;
            expect_level.side        = order.side;
            expect_level.price       = order.price;
            expect_level.quantity    = order.remaining;
            expect_level.order_delta = -2'sd1;
            expect_events.mismatch   = order.instrument != instrument;
            next_live[reference]     = 1'b0;
            if (op_h4.kind == OP_REDUCE && op_h4.quantity > order.remaining) begin
              expect_level.mark_inexact = 1'b1;
              expect_events.over_reduce = 1'b1;
            end else if (op_h4.kind == OP_REDUCE && op_h4.quantity < order.remaining) begin
              expect_level.quantity           = op_h4.quantity;
              expect_level.order_delta        = '0;
              next_live[reference]            = 1'b1;
              next_order[reference].remaining = order.remaining - op_h4.quantity;
            end else if (op_h4.kind == OP_REDUCE) begin
              expect_level.quantity = op_h4.quantity;
            end
          end else begin
            expect_level.kind         = LEVEL_NONE;
            expect_level.mark_inexact = 1'b1;
            expect_events.unknown     = 1'b1;
          end
          if (op_h4.kind == OP_REPLACE_DELETE) begin
            next_handover_hit        = known;
            next_handover_instrument = known ? order.instrument : instrument;
            next_handover_side       = order.side;
          end
        end
        OP_CLEAR: begin
          expect_level.kind = LEVEL_CLEAR;
          for (int unsigned other = 0; other < REFERENCES; other++) begin
            if (model_order[other].instrument == instrument) begin
              next_live[other] = 1'b0;
            end
          end
        end
        default: begin
          expect_level.kind = LEVEL_QUERY;
        end
      endcase
    end
  end

  // Update the model in cycle 4, when the unit commits the operation
  always @(posedge clk) begin
    if (!rst_ni) begin
      model_live                <= '0;
      model_stash               <= '0;
      model_handover_hit        <= 1'b0;
      model_handover_instrument <= '0;
      model_handover_side       <= SIDE_BID;
    end else begin
      model_live                <= next_live;
      model_stash               <= next_stash;
      model_order               <= next_order;
      model_handover_hit        <= next_handover_hit;
      model_handover_instrument <= next_handover_instrument;
      model_handover_side       <= next_handover_side;
    end
  end

  // Carry the prediction to cycle 6
  logic           stash_hit_s5;
  logic           stash_hit_s6;
  level_op_t      expect_level_s5;
  level_op_t      expect_level_s6;
  orders_events_t expect_events_s5;
  orders_events_t expect_events_s6;

  always @(posedge clk) begin
    if (!rst_ni) begin
      expect_level_s5  <= '0;
      expect_level_s6  <= '0;
      expect_events_s5 <= '0;
      expect_events_s6 <= '0;
    end else begin
      expect_level_s5  <= expect_level;
      expect_level_s6  <= expect_level_s5;
      expect_events_s5 <= expect_events;
      expect_events_s6 <= expect_events_s5;
      stash_hit_s5     <= op_h4.valid && table_kind(op_h4.kind)
                       && model_live[REF_BITS'(op_h4.reference)]
                       && model_stash[REF_BITS'(op_h4.reference)];
      stash_hit_s6     <= stash_hit_s5;
    end
  end

  // Overlay the pending write on the set rows
  row_t [SETS-1:0] table_rows;

  always_comb begin
    for (int unsigned set = 0; set < SETS; set++) begin
      table_rows[set] = (write && write_set == SET_BITS'(set)) ? write_row : rows[set];
    end
  end

  function automatic logic way_live(input way_t entry, input logic [EPOCH_W-1:0] current);
    return entry.valid && entry.epoch == current;
  endfunction

  function automatic logic [EPOCH_W-1:0] current_epoch(input way_t entry);
    return epoch[INSTR_INDEX_W'(entry.instrument)];
  endfunction

  function automatic logic way_matches(input way_t entry, input order_t order);
    return entry.instrument == order.instrument && entry.side == order.side
        && entry.price == order.price && entry.remaining == order.remaining;
  endfunction

  // Count the live entries of every reference over all rows and the stash
  logic [REFERENCES-1:0][3:0] way_copies;
  logic [REFERENCES-1:0][3:0] stash_copies;
  logic                       table_unique;
  logic                       ways_agree;
  logic                       stash_agrees;
  logic                       epochs_ordered;

  always_comb begin
    way_copies     = '0;
    stash_copies   = '0;
    ways_agree     = 1'b1;
    stash_agrees   = 1'b1;
    epochs_ordered = 1'b1;
    for (int unsigned set = 0; set < SETS; set++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        way_t entry;
        entry = table_rows[set][way];
        if (entry.valid) begin
          epochs_ordered = epochs_ordered && 32'(entry.instrument) < INSTRUMENTS
                        && entry.epoch <= current_epoch(entry);
        end
        if (way_live(entry, current_epoch(entry))) begin
          ways_agree = ways_agree && entry.reference < REF_W'(REFERENCES)
                    && set_of_reference(entry.reference) == SET_BITS'(set);
          for (int unsigned reference = 0; reference < REFERENCES; reference++) begin
            if (entry.reference == REF_W'(reference)) begin
              way_copies[reference] = way_copies[reference] + 1'b1;
              ways_agree = ways_agree && model_live[reference] && !model_stash[reference]
                        && way_matches(entry, model_order[reference]);
            end
          end
        end
      end
    end
    for (int unsigned entry = 0; entry < STASH; entry++) begin
      if (stash_valid[entry]) begin
        stash_agrees = stash_agrees && stash_reference[entry] < REF_W'(REFERENCES);
        for (int unsigned reference = 0; reference < REFERENCES; reference++) begin
          if (stash_reference[entry] == REF_W'(reference)) begin
            stash_copies[reference] = stash_copies[reference] + 1'b1;
            stash_agrees = stash_agrees && model_live[reference] && model_stash[reference]
                        && stash_order[entry] == model_order[reference];
          end
        end
      end
    end
    table_unique = 1'b1;
    for (int unsigned reference = 0; reference < REFERENCES; reference++) begin
      table_unique = table_unique && 32'(way_copies[reference]) + 32'(stash_copies[reference]) <= 1;
      ways_agree = ways_agree
                && (way_copies[reference] != '0) == (model_live[reference] && !model_stash[reference]);
      stash_agrees = stash_agrees
                && (stash_copies[reference] != '0) == (model_live[reference] && model_stash[reference]);
    end
  end

  logic model_sane;

  always_comb begin
    model_sane = 32'(model_handover_instrument) < INSTRUMENTS;
    for (int unsigned reference = 0; reference < REFERENCES; reference++) begin
      if (model_live[reference]) begin
        model_sane = model_sane && 32'(model_order[reference].instrument) < INSTRUMENTS;
      end
    end
  end

  // Properties
  always_comb begin
    if (running && init_done) begin
      // 1. A reference is live at most once over every set row and the stash
      assert (table_unique);

      // 1a. The written row and the stash repeat no reference, as the unit asserts
      assert (!write || row_unique);
      assert (stash_unique);

      // 2. Every level operation and event is the one-at-a-time result
      assert (level_op.valid == expect_level_s6.valid);
      assert (!level_op.valid || level_op == expect_level_s6);
      assert (events == expect_events_s6);
    end
  end

  // Invariants that carry the induction
  always_comb begin
    if (running) begin
      assert (sweep_active == !init_done);
      assert (valid_s3 == op_h3.valid && valid_s4 == op_h4.valid);
      assert (valid_s5 == expect_level_s5.valid);
      assert (write_select == (sweep_active || write));
      assert (!ram_enable || write_enable == write_select);
    end
    if (running && sweep_active) begin
      assert (model_live == '0 && stash_valid == '0 && !write);
      assert (write_set == sweep_index && write_row == '0);
      assert (!op_h3.valid && !op_h4.valid && !expect_level_s5.valid && !expect_level_s6.valid);
      assert (expect_events_s5 == '0 && expect_events_s6 == '0);
      for (int unsigned set = 0; set < SETS; set++) begin
        if (set < 32'(sweep_index)) begin
          assert (rows[set] == '0);
        end
      end
    end
    if (running && init_done) begin
      assert (epochs_ordered);
      assert (ways_agree);
      assert (stash_agrees);
      assert (model_sane);
      assert (model_handover_hit == handover_hit);
      assert (model_handover_instrument == handover_instrument);
      assert (!handover_hit || model_handover_side == side_e'(handover_side));

      // The unit's cycle 3 registers hold the operation, its row and its forward
      if (valid_s3) begin
        assert (op_s3 == op_h3);
        assert (!write || same_set_s3 == (write_set == SET_BITS'(op_s3.set)));
        if (table_kind(op_s3.kind)) begin
          assert (read_row == rows[SET_BITS'(op_s3.set)]);
        end
      end
      if (write) begin
        assert (op_h4.valid == 1'b0 && !op_in.valid);
      end
    end
  end

  // Reachability
  always_comb begin
    if (running && init_done) begin
      cover (level_op.valid && events.table_full);
      cover (valid_s3 && op_s3.kind == OP_REPLACE_ADD && same_set_s3 && write);
      cover (level_op.valid && events.duplicate && stash_valid != '0);
      cover (level_op.valid && events.over_reduce);
      cover (level_op.valid && level_op.kind == LEVEL_DECREASE && stash_hit_s6);
    end
  end

endmodule

`endif
