// Order table

module tmq_book_orders
  import tmq_book_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  op_t            op_i,
    output level_op_t      level_op_o,
    output logic           init_done_o,
    output orders_events_t events_o
);

  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned SETS = CFG.sets;
  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned STASH = CFG.stash;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned INSTR_INDEX_W = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1;
  localparam logic [SET_BITS-1:0] SET_LAST = SET_BITS'(SETS - 1);
  localparam logic signed [1:0] DELTA_ADD = 2'sd1;
  localparam logic signed [1:0] DELTA_REMOVE = -2'sd1;

  // One way of a set row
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

  localparam int unsigned ROW_W = $bits(row_t);

  // Stored order apart from its reference, valid bit and epoch
  typedef struct packed {
    logic [INSTR_W-1:0] instrument;
    side_e              side;
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   remaining;
  } order_t;

  // Initialization sweep
  logic                                          sweep_active;
  logic                                          sweep_next;
  logic           [   SET_BITS-1:0]              sweep_index;
  logic                                          init_done;

  // Table state in flops
  logic           [INSTRUMENTS-1:0][EPOCH_W-1:0] epoch_q;
  logic           [      STASH-1:0]              stash_valid_q;
  logic           [      STASH-1:0][  REF_W-1:0] stash_reference_q;
  order_t         [      STASH-1:0]              stash_q;

  // Replace hand-over from the delete half to the add half
  logic                                          handover_hit_q;
  logic           [    INSTR_W-1:0]              handover_instrument_q;
  side_e                                         handover_side_q;

  // Set RAM ports
  logic                                          ram_enable;
  logic                                          ram_write;
  logic           [   SET_BITS-1:0]              ram_addr;
  row_t                                          ram_wdata;
  row_t                                          ram_rdata;
  logic                                          read_enable;

  // Write of cycle 5, also the forwarded row
  logic                                          write_q;
  logic           [   SET_BITS-1:0]              write_set_q;
  row_t                                          write_row_q;

  // Write of the next cycle, sweep included
  logic                                          write_select_q;
  logic                                          write_enable_q;

  // Cycle 3
  logic                                          valid_s3;
  op_t                                           op_s3;
  logic                                          same_set_s3;
  row_t                                          row_s3;
  op_t                                           operation_s3;
  logic           [       WAYS-1:0]              reference_match_s3;
  logic           [       WAYS-1:0][EPOCH_W-1:0] way_epoch_s3;
  logic           [      STASH-1:0]              stash_match_s3;
  order_t                                        stash_order_s3;
  logic           [      STASH-1:0]              stash_free_s3;

  // Cycle 4
  logic                                          valid_s4;
  // verilator lint_off UNUSEDSIGNAL
  // The operation's own valid bit is carried by valid_s4.
  op_t                                           op_s4;
  // verilator lint_on UNUSEDSIGNAL
  logic                                          adds_s4;
  logic                                          reduces_s4;
  logic                                          removes_s4;
  logic                                          clears_s4;
  logic                                          replace_missed_s4;
  row_t                                          row_s4;
  logic           [       WAYS-1:0]              reference_match_s4;
  logic           [       WAYS-1:0][EPOCH_W-1:0] way_epoch_s4;
  logic           [    EPOCH_W-1:0]              own_epoch_s4;
  logic           [      STASH-1:0]              stash_match_s4;
  order_t                                        stash_order_s4;
  logic           [      STASH-1:0]              stash_free_s4;
  logic           [       WAYS-1:0]              live;
  logic           [       WAYS-1:0]              way_hit;
  logic           [       WAYS-1:0]              way_free;
  logic                                          stash_hit;
  logic                                          hit;
  logic           [       WAYS-1:0]              way_keep;
  logic           [       WAYS-1:0][  QTY_W-1:0] way_rest;
  logic                                          stash_keep;
  logic           [      QTY_W-1:0]              stash_rest;
  order_t                                        found;
  logic                                          store;
  logic                                          store_way;
  logic                                          store_stash;
  logic                                          table_full;
  row_t                                          row_next;
  logic                                          row_changed;

  // Cycle 5
  logic                                          valid_s5;
  op_kind_e                                      kind_s5;
  logic           [    INSTR_W-1:0]              instrument_s5;
  side_e                                         side_s5;
  logic           [    PRICE_W-1:0]              price_s5;
  logic           [      QTY_W-1:0]              quantity_s5;
  logic                                          hit_s5;
  logic                                          stored_s5;
  logic                                          full_s5;
  logic                                          replace_missed_s5;
  order_t                                        found_s5;
  level_op_t                                     level_op;
  orders_events_t                                events;

  // Cycle 6
  level_op_t                                     level_op_q;
  orders_events_t                                events_q;

  // Lowest set bit of a vector, as one-hot
  function automatic logic [WAYS-1:0] lowest_way(input logic [WAYS-1:0] candidates);
    logic [WAYS-1:0] result;
    logic            taken;
    result = '0;
    taken  = 1'b0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (candidates[way] && !taken) begin
        result[way] = 1'b1;
        taken       = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic logic [STASH-1:0] lowest_entry(input logic [STASH-1:0] candidates);
    logic [STASH-1:0] result;
    logic             taken;
    result = '0;
    taken  = 1'b0;
    for (int unsigned entry = 0; entry < STASH; entry++) begin
      if (candidates[entry] && !taken) begin
        result[entry] = 1'b1;
        taken         = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic logic table_kind(input op_kind_e kind);
    return kind inside {OP_ADD, OP_REDUCE, OP_DELETE, OP_REPLACE_DELETE, OP_REPLACE_ADD};
  endfunction

  // Sweep every set invalid after reset
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active <= 1'b1;
      sweep_index  <= '0;
      init_done    <= 1'b0;
    end else if (sweep_active) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == SET_LAST) begin
        sweep_active <= 1'b0;
        init_done    <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done;

  // Cycle 2: read the set, register the operation
  assign read_enable = op_i.valid && table_kind(op_i.kind);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= op_i.valid;
    end
  end

  // Compare the set with the one in cycle 4 now, so that the forward in cycle 3 needs only the
  // write enable
  always_ff @(posedge clk) begin
    if (op_i.valid) begin
      op_s3       <= op_i;
      same_set_s3 <= SET_BITS'(op_i.set) == SET_BITS'(op_s4.set);
    end
  end

  assign sweep_next = sweep_active && (sweep_index != SET_LAST);

  // Register the write of the sweep or of cycle 5 a cycle ahead, so that the heavily loaded RAM
  // pins follow registers. The write enable may also be set in the cycle after an operation, when
  // the RAM is idle, which keeps it a register apart from the select.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_select_q <= 1'b1;
      write_enable_q <= 1'b1;
      write_set_q    <= '0;
    end else begin
      write_select_q <= sweep_next || row_changed;
      write_enable_q <= sweep_next || row_changed || op_i.valid;
      if (sweep_next) begin
        write_set_q <= sweep_index + 1'b1;
      end else if (row_changed) begin
        write_set_q <= SET_BITS'(op_s4.set);
      end
    end
  end

  // Set RAM port: the sweep, the write of cycle 5 or the read of cycle 2
  assign ram_enable = write_select_q || read_enable;
  assign ram_write  = write_enable_q;
  assign ram_addr   = write_select_q ? write_set_q : SET_BITS'(op_i.set);
  assign ram_wdata  = write_row_q;

  tmq_ram_1rw #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) u_set_ram (
      .clk    (clk),
      .en_i   (ram_enable),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Cycle 3: take the row being written when it is the same set
  assign row_s3 = (same_set_s3 && write_q) ? write_row_q : ram_rdata;

  // Take instrument and side of a replace's add half from the order its delete half removed
  always_comb begin
    operation_s3 = op_s3;
    if (op_s3.kind == OP_REPLACE_ADD) begin
      operation_s3.instrument = handover_instrument_q;
      operation_s3.side       = handover_side_q;
    end
  end

  // Compare references and look up the current epoch of every way
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      reference_match_s3[way] = row_s3[way].reference == op_s3.reference;
      way_epoch_s3[way] = epoch_q[INSTR_INDEX_W'(row_s3[way].instrument)];
    end
  end

  // Search the stash and pick its lowest free entry
  always_comb begin
    stash_order_s3 = '0;
    for (int unsigned entry = 0; entry < STASH; entry++) begin
      stash_match_s3[entry] = stash_valid_q[entry] && stash_reference_q[entry] == op_s3.reference;
      if (stash_match_s3[entry]) begin
        stash_order_s3 |= stash_q[entry];
      end
    end
  end

  assign stash_free_s3 = lowest_entry(~stash_valid_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      op_s4 <= operation_s3;
      adds_s4 <= op_s3.kind == OP_ADD || (op_s3.kind == OP_REPLACE_ADD && handover_hit_q);
      reduces_s4 <= op_s3.kind == OP_REDUCE;
      removes_s4 <= op_s3.kind inside {OP_DELETE, OP_REPLACE_DELETE};
      clears_s4 <= op_s3.kind == OP_CLEAR;
      replace_missed_s4 <= op_s3.kind == OP_REPLACE_ADD && !handover_hit_q;
      row_s4 <= row_s3;
      reference_match_s4 <= reference_match_s3;
      way_epoch_s4 <= way_epoch_s3;
      own_epoch_s4 <= epoch_q[INSTR_INDEX_W'(operation_s3.instrument)];
      stash_match_s4 <= stash_match_s3;
      stash_order_s4 <= stash_order_s3;
      stash_free_s4 <= stash_free_s3;
    end
  end

  // Cycle 4: find the live ways and the hit
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      live[way] = row_s4[way].valid && row_s4[way].epoch == way_epoch_s4[way];
    end
  end

  assign way_hit   = live & reference_match_s4;
  assign way_free  = lowest_way(~live);
  assign stash_hit = |stash_match_s4;
  assign hit       = |way_hit || stash_hit;

  // Reduce every candidate in parallel and select after the hit
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      way_keep[way] = row_s4[way].remaining > op_s4.quantity;
      way_rest[way] = row_s4[way].remaining - op_s4.quantity;
    end
  end

  assign stash_keep = stash_order_s4.remaining > op_s4.quantity;
  assign stash_rest = stash_order_s4.remaining - op_s4.quantity;

  // Select the order that was hit
  always_comb begin
    found = stash_order_s4;
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (way_hit[way]) begin
        found.instrument = row_s4[way].instrument;
        found.side       = row_s4[way].side;
        found.price      = row_s4[way].price;
        found.remaining  = row_s4[way].remaining;
      end
    end
  end

  // Place a new order
  assign store       = valid_s4 && adds_s4 && !hit;
  assign store_way   = store && |way_free;
  assign store_stash = store && !(|way_free) && |stash_free_s4;
  assign table_full  = store && !(|way_free) && !(|stash_free_s4);

  // Build the row to write back. Ways that are valid but no longer live go back invalid.
  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      row_next[way]       = row_s4[way];
      row_next[way].valid = live[way];
      if (way_hit[way] && (removes_s4 || (reduces_s4 && !way_keep[way]))) begin
        row_next[way].valid = 1'b0;
      end
      if (way_hit[way] && reduces_s4 && way_keep[way]) begin
        row_next[way].remaining = way_rest[way];
      end
      if (store_way && way_free[way]) begin
        row_next[way].valid      = 1'b1;
        row_next[way].reference  = op_s4.reference;
        row_next[way].instrument = op_s4.instrument;
        row_next[way].side       = op_s4.side;
        row_next[way].price      = op_s4.price;
        row_next[way].remaining  = op_s4.quantity;
        row_next[way].epoch      = own_epoch_s4;
      end
    end
  end

  assign row_changed = valid_s4 && (store_way || (|way_hit && (reduces_s4 || removes_s4)));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= row_changed;
    end
  end

  // Keep the written row at zero through the sweep, which writes it to every set
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_row_q <= '0;
    end else if (row_changed) begin
      write_row_q <= row_next;
    end
  end

  // Update the stash: clear, removal, reduce or new entry
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_valid_q <= '0;
    end else if (valid_s4) begin
      for (int unsigned entry = 0; entry < STASH; entry++) begin
        if (clears_s4 && stash_q[entry].instrument == op_s4.instrument) begin
          stash_valid_q[entry] <= 1'b0;
        end
        if (stash_match_s4[entry] && (removes_s4 || (reduces_s4 && !stash_keep))) begin
          stash_valid_q[entry] <= 1'b0;
        end
        if (store_stash && stash_free_s4[entry]) begin
          stash_valid_q[entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < STASH; entry++) begin
      if (valid_s4 && stash_match_s4[entry] && reduces_s4 && stash_keep) begin
        stash_q[entry].remaining <= stash_rest;
      end
      if (store_stash && stash_free_s4[entry]) begin
        stash_reference_q[entry]  <= op_s4.reference;
        stash_q[entry].instrument <= op_s4.instrument;
        stash_q[entry].side       <= op_s4.side;
        stash_q[entry].price      <= op_s4.price;
        stash_q[entry].remaining  <= op_s4.quantity;
      end
    end
  end

  // Advance the epoch of a cleared instrument, which retires its orders in every set
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned instrument = 0; instrument < INSTRUMENTS; instrument++) begin
        epoch_q[instrument] <= '0;
      end
    end else if (valid_s4 && clears_s4) begin
      for (int unsigned instrument = 0; instrument < INSTRUMENTS; instrument++) begin
        if (INSTR_INDEX_W'(op_s4.instrument) == INSTR_INDEX_W'(instrument)) begin
          epoch_q[instrument] <= own_epoch_s4 + 1'b1;
        end
      end
    end
  end

  // Hand the removed order to the add half. A miss hands on the message instrument, which the
  // add half then names in its level operation.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      handover_hit_q        <= 1'b0;
      handover_instrument_q <= '0;
      handover_side_q       <= SIDE_BID;
    end else if (valid_s4 && op_s4.kind == OP_REPLACE_DELETE) begin
      handover_hit_q        <= hit;
      handover_instrument_q <= hit ? found.instrument : op_s4.instrument;
      handover_side_q       <= found.side;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      kind_s5           <= op_s4.kind;
      instrument_s5     <= op_s4.instrument;
      side_s5           <= op_s4.side;
      price_s5          <= op_s4.price;
      quantity_s5       <= op_s4.quantity;
      hit_s5            <= hit;
      stored_s5         <= store_way || store_stash;
      full_s5           <= table_full;
      replace_missed_s5 <= replace_missed_s4;
      found_s5          <= found;
    end
  end

  // Cycle 5: form the level operation and the events
  always_comb begin
    logic over;
    logic removed;
    over                    = quantity_s5 > found_s5.remaining;
    removed                 = !(found_s5.remaining > quantity_s5);
    level_op                = '0;
    level_op.valid          = valid_s5;
    level_op.kind           = LEVEL_NONE;
    level_op.replace_first  = kind_s5 == OP_REPLACE_DELETE;
    level_op.replace_second = kind_s5 == OP_REPLACE_ADD;
    level_op.instrument     = instrument_s5;
    events                  = '0;
    unique case (kind_s5)
      OP_ADD, OP_REPLACE_ADD: begin
        if (replace_missed_s5) begin
          level_op.kind = LEVEL_NONE;
        end else if (hit_s5) begin
          level_op.mark_inexact = 1'b1;
          events.duplicate      = 1'b1;
        end else begin
          level_op.kind         = LEVEL_INCREASE;
          level_op.mark_inexact = full_s5;
          level_op.order_delta  = stored_s5 ? DELTA_ADD : '0;
          level_op.side         = side_s5;
          level_op.price        = price_s5;
          level_op.quantity     = quantity_s5;
          events.table_full     = full_s5;
        end
      end
      OP_REDUCE, OP_DELETE, OP_REPLACE_DELETE: begin
        if (hit_s5) begin
          level_op.kind        = LEVEL_DECREASE;
          level_op.instrument  = found_s5.instrument;
          level_op.side        = found_s5.side;
          level_op.price       = found_s5.price;
          level_op.quantity    = found_s5.remaining;
          level_op.order_delta = DELTA_REMOVE;
          events.mismatch      = found_s5.instrument != instrument_s5;
          if (kind_s5 == OP_REDUCE) begin
            level_op.quantity     = over ? found_s5.remaining : quantity_s5;
            level_op.order_delta  = removed ? DELTA_REMOVE : '0;
            level_op.mark_inexact = over;
            events.over_reduce    = over;
          end
        end else begin
          level_op.mark_inexact = 1'b1;
          events.unknown        = 1'b1;
        end
      end
      OP_CLEAR: begin
        level_op.kind = LEVEL_CLEAR;
      end
      default: begin
        level_op.kind = LEVEL_QUERY;
      end
    endcase
    if (!valid_s5) begin
      events = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      level_op_q <= '0;
      events_q   <= '0;
    end else begin
      level_op_q <= level_op;
      events_q   <= events;
    end
  end

  assign level_op_o = level_op_q;
  assign events_o   = events_q;

  // Gather the uniqueness checks of the row being written and of the stash
  logic check_row_unique;
  logic check_stash_unique;

  always_comb begin
    check_row_unique = 1'b1;
    for (int unsigned way = 0; way < WAYS; way++) begin
      for (int unsigned other = way + 1; other < WAYS; other++) begin
        if (write_row_q[way].valid && write_row_q[other].valid
            && write_row_q[way].reference == write_row_q[other].reference) begin
          check_row_unique = 1'b0;
        end
      end
      for (int unsigned entry = 0; entry < STASH; entry++) begin
        if (write_row_q[way].valid && stash_valid_q[entry]
            && write_row_q[way].reference == stash_reference_q[entry]) begin
          check_row_unique = 1'b0;
        end
      end
    end
  end

  always_comb begin
    check_stash_unique = 1'b1;
    for (int unsigned entry = 0; entry < STASH; entry++) begin
      for (int unsigned other = entry + 1; other < STASH; other++) begin
        if (stash_valid_q[entry] && stash_valid_q[other]
            && stash_reference_q[entry] == stash_reference_q[other]) begin
          check_stash_unique = 1'b0;
        end
      end
    end
  end

  // A reference is live at most once
  assert property (@(posedge clk) disable iff (!rst_ni) write_q |-> check_row_unique)
  else $error("tmq_book_orders: written set row repeats a live reference");

  assert property (@(posedge clk) disable iff (!rst_ni) check_stash_unique)
  else $error("tmq_book_orders: stash holds a reference twice");

  assert property (@(posedge clk) disable iff (!rst_ni) valid_s4 && table_kind(
      op_s4.kind
  ) |-> $onehot0(
      way_hit
  ) && !(|way_hit && stash_hit))
  else $error("tmq_book_orders: reference hit more than once");

  assert property (@(posedge clk) disable iff (!rst_ni) valid_s4 && table_kind(
      op_s4.kind
  ) |-> $onehot0(
      stash_match_s4
  ))
  else $error("tmq_book_orders: stash hit more than once");

  // One level operation per operation, four cycles later
  assert property (@(posedge clk) disable iff (!rst_ni) op_i.valid |-> ##4 level_op_o.valid)
  else $error("tmq_book_orders: operation without its level operation");

  assert property (@(posedge clk) disable iff (!rst_ni) level_op_o.valid |-> $past(op_i.valid, 4))
  else $error("tmq_book_orders: level operation without an operation");

  // Operations in slots of two cycles, none during the sweep
  assert property (@(posedge clk) disable iff (!rst_ni) op_i.valid |-> ##1 !op_i.valid)
  else $error("tmq_book_orders: operations in consecutive cycles");

  assert property (@(posedge clk) disable iff (!rst_ni) op_i.valid |-> init_done)
  else $error("tmq_book_orders: operation during the initialization sweep");

  assert property (@(posedge clk) disable iff (!rst_ni) !(read_enable && (write_q || sweep_active)))
  else $error("tmq_book_orders: set read and write in one cycle");

  // Write controls registered ahead agree with the write they stand for
  assert property (@(posedge clk) disable iff (!rst_ni) write_select_q == (sweep_active || write_q))
  else $error("tmq_book_orders: set RAM write select out of step");

  assert property (@(posedge clk) disable iff (!rst_ni) ram_enable |-> ram_write == write_select_q)
  else $error("tmq_book_orders: set RAM write enable out of step");

  // Add half right after its delete half
  assert property (@(posedge clk) disable iff (!rst_ni)
    op_i.valid && op_i.kind == OP_REPLACE_ADD |-> $past(
      op_i.valid && op_i.kind == OP_REPLACE_DELETE, 2
  ))
  else $error("tmq_book_orders: replace add half without its delete half");

  // Known valids
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(op_i.valid))
  else $error("tmq_book_orders: operation valid unknown");

  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(
      {level_op_o.valid, write_q, stash_valid_q, init_done_o}
  ))
  else $error("tmq_book_orders: valid bit unknown");

  assert property (@(posedge clk) disable iff (!rst_ni) valid_s4 && table_kind(
      op_s4.kind
  ) |-> !$isunknown(
      live
  ))
  else $error("tmq_book_orders: set row valid bits unknown");

endmodule
