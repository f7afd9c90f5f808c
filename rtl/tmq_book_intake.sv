// Builder message intake

module tmq_book_intake
  import tmq_book_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type msg_t = tmq_book_pkg::msg_t,
    localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic msg_valid_i,
    output logic msg_ready_o,
    input  msg_t msg_i,

    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    input  cmd_t cmd_i,

    input logic                init_done_i,
    input logic [CREDIT_W-1:0] free_i,
    input logic                retire_i,

    output op_t            op_o,
    output intake_events_t events_o
);

  localparam int unsigned SET_BITS = $clog2(CFG.sets);
  localparam logic [INSTR_W-1:0] LAST_INSTRUMENT = INSTR_W'(CFG.instruments - 1);
  localparam logic [CREDIT_W-1:0] CREDIT_DEPTH = CREDIT_W'(FIFO_DEPTH);

  // Slot phase and entry
  logic                          slot_start_q;
  logic                          open;
  logic                          msg_take;
  logic                          cmd_take;
  logic                          cmd_last;
  logic           [ INSTR_W-1:0] clear_index_q;
  logic                          replace_pending_q;

  // Credit
  logic           [CREDIT_W-1:0] in_flight_q;
  logic                          credit_ok;
  logic                          enter;

  // Stage 1
  logic                          msg_valid_s1;
  logic                          cmd_valid_s1;
  logic                          second_valid_s1;
  // verilator lint_off UNUSEDSIGNAL
  // The reserved bits of the message are registered with it and never read.
  msg_t                          msg_s1;
  // verilator lint_on UNUSEDSIGNAL
  op_kind_e                      cmd_kind_s1;
  logic           [ INSTR_W-1:0] cmd_instrument_s1;

  // Feed sequence
  logic                          seen_q;
  logic           [   SEQ_W-1:0] last_seq_q;
  logic           [   SEQ_W-1:0] next_seq_q;
  logic           [   SEQ_W-1:0] seq_diff;
  logic                          stale;
  logic                          gap;
  logic                          seq_pass;

  // Decode
  logic                          kind_known;
  logic                          range_ok;
  logic                          needs_quantity;
  logic                          zero_quantity;
  logic                          msg_enter;
  op_kind_e                      msg_kind;
  logic           [   REF_W-1:0] op_reference;
  op_t                           op_d;
  op_t                           op_q;
  intake_events_t                events_d;
  intake_events_t                events_q;

  // Flip the slot phase every cycle
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_start_q <= 1'b1;
    end else begin
      slot_start_q <= !slot_start_q;
    end
  end

  // Admit one operation per slot, commands first
  assign credit_ok = free_i > in_flight_q;
  assign open = slot_start_q && init_done_i && !replace_pending_q && credit_ok;
  assign msg_ready_o = open && !cmd_valid_i;
  assign msg_take = msg_valid_i && msg_ready_o;
  assign cmd_take = open && cmd_valid_i;
  assign cmd_last = cmd_i.kind != CMD_CLEAR_ALL || clear_index_q == LAST_INSTRUMENT;
  assign cmd_ready_o = cmd_take && cmd_last;

  // Step through the instruments of a clear-all
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_index_q <= '0;
    end else if (cmd_take && cmd_i.kind == CMD_CLEAR_ALL) begin
      clear_index_q <= cmd_last ? '0 : clear_index_q + 1'b1;
    end
  end

  // Stage 1 valids
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_s1    <= 1'b0;
      cmd_valid_s1    <= 1'b0;
      second_valid_s1 <= 1'b0;
    end else begin
      msg_valid_s1    <= msg_take;
      cmd_valid_s1    <= cmd_take;
      second_valid_s1 <= slot_start_q && replace_pending_q;
    end
  end

  // Hold the message until its replace half has been issued
  always_ff @(posedge clk) begin
    if (msg_take) begin
      msg_s1 <= msg_i;
    end
  end

  // Take the command's operation
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_kind_s1       <= OP_CLEAR;
      cmd_instrument_s1 <= '0;
    end else if (cmd_take) begin
      cmd_kind_s1       <= cmd_i.kind == CMD_QUERY ? OP_QUERY : OP_CLEAR;
      cmd_instrument_s1 <= cmd_i.kind == CMD_CLEAR_ALL ? clear_index_q : cmd_i.instrument;
    end
  end

  // Check the feed sequence
  // The equality compares run beside the subtraction, so only its sign bit is on the path.
  assign seq_diff = msg_s1.feed_seq - last_seq_q;
  assign stale = seen_q && (seq_diff[SEQ_W-1] || msg_s1.feed_seq == last_seq_q);
  assign gap = seen_q && !stale && msg_s1.feed_seq != next_seq_q;
  assign seq_pass = msg_valid_s1 && !stale;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q     <= 1'b0;
      last_seq_q <= '0;
      next_seq_q <= '0;
    end else if (seq_pass) begin
      seen_q     <= 1'b1;
      last_seq_q <= msg_s1.feed_seq;
      next_seq_q <= msg_s1.feed_seq + 1'b1;
    end
  end

  // Decode the message
  assign kind_known = msg_s1.kind inside {KIND_ADD, KIND_EXECUTE, KIND_CANCEL, KIND_DELETE,
                                          KIND_REPLACE, KIND_CLEAR};
  assign range_ok = 32'(msg_s1.instrument) < CFG.instruments;
  assign needs_quantity = msg_s1.kind inside {KIND_ADD, KIND_EXECUTE, KIND_CANCEL, KIND_REPLACE};
  assign zero_quantity = needs_quantity && msg_s1.quantity == '0;
  assign msg_enter = seq_pass && kind_known && range_ok && !zero_quantity;

  always_comb begin
    case (msg_s1.kind)
      KIND_ADD:                  msg_kind = OP_ADD;
      KIND_EXECUTE, KIND_CANCEL: msg_kind = OP_REDUCE;
      KIND_DELETE:               msg_kind = OP_DELETE;
      KIND_REPLACE:              msg_kind = OP_REPLACE_DELETE;
      default:                   msg_kind = OP_CLEAR;
    endcase
  end

  // Build the operation
  assign op_reference = second_valid_s1 ? msg_s1.new_reference : msg_s1.reference;

  always_comb begin
    op_d = '0;
    if (cmd_valid_s1) begin
      op_d.valid      = 1'b1;
      op_d.kind       = cmd_kind_s1;
      op_d.instrument = cmd_instrument_s1;
    end else if (msg_enter || second_valid_s1) begin
      op_d.valid      = 1'b1;
      op_d.kind       = second_valid_s1 ? OP_REPLACE_ADD : msg_kind;
      op_d.instrument = msg_s1.instrument;
      op_d.side       = msg_s1.side;
      op_d.reference  = op_reference;
      op_d.set        = set_of(op_reference, SET_BITS);
      op_d.price      = msg_s1.price;
      op_d.quantity   = msg_s1.quantity;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else begin
      op_q <= op_d;
    end
  end

  assign op_o = op_q;

  // Hold the slot after a delete half for its add half
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      replace_pending_q <= 1'b0;
    end else begin
      replace_pending_q <= msg_enter && msg_s1.kind == KIND_REPLACE;
    end
  end

  // Count operations owed a record slot
  // A replace is counted once, at its delete half, so its add half needs no credit of its own.
  assign enter = msg_enter || cmd_valid_s1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + CREDIT_W'(enter) - CREDIT_W'(retire_i);
    end
  end

  // Report message outcomes
  always_comb begin
    events_d            = '0;
    events_d.add        = msg_enter && msg_s1.kind == KIND_ADD;
    events_d.execute    = msg_enter && msg_s1.kind == KIND_EXECUTE;
    events_d.cancel     = msg_enter && msg_s1.kind == KIND_CANCEL;
    events_d.delete     = msg_enter && msg_s1.kind == KIND_DELETE;
    events_d.replace    = msg_enter && msg_s1.kind == KIND_REPLACE;
    events_d.clear      = msg_enter && msg_s1.kind == KIND_CLEAR;
    events_d.stale      = msg_valid_s1 && stale;
    events_d.gap        = msg_valid_s1 && gap;
    events_d.drop_kind  = seq_pass && !kind_known;
    events_d.drop_range = seq_pass && kind_known && !range_ok;
    events_d.drop_zero  = seq_pass && kind_known && range_ok && zero_quantity;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events_d;
    end
  end

  assign events_o = events_q;

  // Slot rules
  assert property (@(posedge clk) disable iff (!rst_ni) op_o.valid |=> !op_o.valid)
  else $error("tmq_book_intake: operations in consecutive cycles");

  assert property (@(posedge clk) disable iff (!rst_ni) op_o.valid |-> slot_start_q)
  else $error("tmq_book_intake: operation outside the first cycle of its slot");

  assert property (@(posedge clk) disable iff (!rst_ni) msg_ready_o || cmd_ready_o |-> slot_start_q)
  else $error("tmq_book_intake: entry outside the first cycle of a slot");

  assert property (@(posedge clk) disable iff (!rst_ni) !init_done_i |-> !msg_ready_o && !cmd_take)
  else $error("tmq_book_intake: entry before initialization ended");

  assert property (@(posedge clk) disable iff (!rst_ni) cmd_valid_i |-> !msg_ready_o)
  else $error("tmq_book_intake: message port open beside a command");

  assert property (@(posedge clk) disable iff (!rst_ni)
    !(msg_valid_s1 && cmd_valid_s1) && !(msg_valid_s1 && second_valid_s1) &&
      !(cmd_valid_s1 && second_valid_s1))
  else $error("tmq_book_intake: two operations in one slot");

  // Replace halves in consecutive slots
  assert property (@(posedge clk) disable iff (!rst_ni)
    op_d.valid && op_d.kind == OP_REPLACE_DELETE |-> ##1 op_o.valid ##2 op_o.valid &&
      op_o.kind == OP_REPLACE_ADD)
  else $error("tmq_book_intake: replace add half not in the next slot");

  assert property (@(posedge clk) disable iff (!rst_ni)
    op_d.valid && op_d.kind == OP_REPLACE_ADD |-> $past(
      op_d.valid && op_d.kind == OP_REPLACE_DELETE, 2
  ))
  else $error("tmq_book_intake: replace add half without its delete half");

  // Credit
  assert property (@(posedge clk) disable iff (!rst_ni) in_flight_q <= CREDIT_DEPTH)
  else $error("tmq_book_intake: more operations in flight than record slots");

  assert property (@(posedge clk) disable iff (!rst_ni) retire_i |-> in_flight_q != '0)
  else $error("tmq_book_intake: retire with nothing in flight");

  assert property (@(posedge clk) disable iff (!rst_ni) msg_take || cmd_take |-> free_i > in_flight_q)
  else $error("tmq_book_intake: entry without credit");

  // Command handshake
  assert property (@(posedge clk) disable iff (!rst_ni)
    cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("tmq_book_intake: command changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_ni)
    cmd_valid_i |-> cmd_i.kind inside {CMD_CLEAR, CMD_CLEAR_ALL, CMD_QUERY})
  else $error("tmq_book_intake: unknown command kind");

  // One outcome per message
  assert property (@(posedge clk) disable iff (!rst_ni) msg_valid_s1 |-> $onehot(
      {
        events_d.add,
        events_d.execute,
        events_d.cancel,
        events_d.delete,
        events_d.replace,
        events_d.clear,
        events_d.stale,
        events_d.drop_kind,
        events_d.drop_range,
        events_d.drop_zero
      }
  ))
  else $error("tmq_book_intake: message without exactly one outcome");

endmodule
