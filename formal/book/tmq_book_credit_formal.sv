// Record credit proof harness

// Yosys reads the wrapper first, with the units' own assertions ignored, because read_slang
// refuses their implications. The harness then instantiates the wrapper as an elaborated module.
`ifdef TMQ_FORMAL_DUT

module tmq_book_credit_formal_dut
  import tmq_book_pkg::*;
#(
    parameter  int unsigned INSTRUMENTS = 2,
    parameter  int unsigned SETS = 2,
    localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst_ni,
    input  logic                msg_valid_i,
    output logic                msg_ready_o,
    input  msg_t                msg_i,
    input  logic                cmd_valid_i,
    output logic                cmd_ready_o,
    input  cmd_t                cmd_i,
    input  logic                init_done_i,
    output op_t                 op_o,
    input  logic                result_valid_i,
    input  logic                result_publish_i,
    input  logic [         1:0] result_record_i,
    output logic                book_valid_o,
    input  logic                book_ready_i,
    output logic [CREDIT_W-1:0] free_o,
    output logic                retire_o,
    output logic [CREDIT_W-1:0] stored_o,
    output logic [CREDIT_W-1:0] in_flight_o,
    output logic                slot_start_o,
    output logic                stage_enter_o,
    output logic                second_half_o,
    output logic                cmd_take_o
);

  localparam cfg_t FORMAL_CFG = '{
      instruments: INSTRUMENTS,
      sets: SETS,
      ways: 2,
      stash: 2,
      levels: 4
  };

  logic [CREDIT_W-1:0] free;
  logic                retire;

  // Unused outputs
  /* verilator lint_off UNUSEDSIGNAL */
  intake_events_t      events;
  logic [1:0]          book;
  logic                published;
  /* verilator lint_on UNUSEDSIGNAL */

  tmq_book_intake #(
      .CFG(FORMAL_CFG)
  ) u_intake (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .msg_valid_i(msg_valid_i),
      .msg_ready_o(msg_ready_o),
      .msg_i      (msg_i),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .cmd_i      (cmd_i),
      .init_done_i(init_done_i),
      .free_i     (free),
      .retire_i   (retire),
      .op_o       (op_o),
      .events_o   (events)
  );

  // Narrow the records to two bits, because no property reads their contents
  tmq_book_publish #(
      .book_t(logic [1:0])
  ) u_publish (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .result_valid_i  (result_valid_i),
      .result_publish_i(result_publish_i),
      .result_record_i (result_record_i),
      .book_valid_o    (book_valid_o),
      .book_ready_i    (book_ready_i),
      .book_o          (book),
      .free_o          (free),
      .retire_o        (retire),
      .published_o     (published)
  );

  assign free_o   = free;
  assign retire_o = retire;

  // Bring out the FIFO fill and the intake's credit state
  assign stored_o      = u_publish.stored;
  assign in_flight_o   = u_intake.in_flight_q;
  assign slot_start_o  = u_intake.slot_start_q;
  assign stage_enter_o = u_intake.enter;
  assign second_half_o = u_intake.second_valid_s1;
  assign cmd_take_o    = u_intake.cmd_take;

endmodule

`else

module tmq_book_credit_formal
  import tmq_book_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned SETS = 2
) (
    input logic       clk,
    input logic       rst_ni,
    input logic       msg_valid_in,
    input msg_t       msg_in,
    input logic       cmd_valid_in,
    input cmd_t       cmd_in,
    input logic       init_done_in,
    input logic       publish_in,
    input logic [1:0] record_in,
    input logic       book_ready_in
);

  localparam int unsigned CREDIT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned DELAY = STAGE_PUBLISH - STAGE_ORDERS;

  logic                started;
  logic                msg_ready;
  logic                cmd_ready;
  op_t                 op;
  logic                book_valid;
  logic [CREDIT_W-1:0] free;
  logic                retire;
  logic [CREDIT_W-1:0] stored;
  logic [CREDIT_W-1:0] in_flight;
  logic                slot_start;
  logic                stage_enter;
  logic                second_half;
  logic                cmd_take;

  // Stand in for the order table and level book with a fixed delay from operation to result.
  // The delete half of a replace gives no result, as in the level book.
  logic [DELAY-1:0]    result_line;
  logic                result_valid;
  logic                result_publish;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_ni) begin
      result_line <= '0;
    end else begin
      result_line <= {result_line[DELAY-2:0], op.valid && op.kind != OP_REPLACE_DELETE};
    end
  end

  assign result_valid   = result_line[DELAY-1];
  assign result_publish = result_valid && publish_in;

  tmq_book_credit_formal_dut u_dut (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .msg_valid_i     (msg_valid_in),
      .msg_ready_o     (msg_ready),
      .msg_i           (msg_in),
      .cmd_valid_i     (cmd_valid_in),
      .cmd_ready_o     (cmd_ready),
      .cmd_i           (cmd_in),
      .init_done_i     (init_done_in),
      .op_o            (op),
      .result_valid_i  (result_valid),
      .result_publish_i(result_publish),
      .result_record_i (record_in),
      .book_valid_o    (book_valid),
      .book_ready_i    (book_ready_in),
      .free_o          (free),
      .retire_o        (retire),
      .stored_o        (stored),
      .in_flight_o     (in_flight),
      .slot_start_o    (slot_start),
      .stage_enter_o   (stage_enter),
      .second_half_o   (second_half),
      .cmd_take_o      (cmd_take)
  );

  // Register the inputs and handshakes
  logic past_msg_valid;
  logic past_msg_ready;
  msg_t past_msg;
  logic past_cmd_valid;
  logic past_cmd_ready;
  cmd_t past_cmd;
  logic past_init_done;
  logic running;

  always @(posedge clk) begin
    past_msg_valid <= msg_valid_in;
    past_msg_ready <= msg_ready;
    past_msg       <= msg_in;
    past_cmd_valid <= cmd_valid_in;
    past_cmd_ready <= cmd_ready;
    past_cmd       <= cmd_in;
    past_init_done <= init_done_in;
  end

  assign running = started && rst_ni;

  // Reset for one cycle, end the sweep once, and hold both sources until taken
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (!running) begin
      assume (!init_done_in);
      assume (!msg_valid_in && !cmd_valid_in);
    end
    if (running && past_init_done) begin
      assume (init_done_in);
    end
    if (running && past_msg_valid && !past_msg_ready) begin
      assume (msg_valid_in && msg_in == past_msg);
    end
    if (running && past_cmd_valid && !past_cmd_ready) begin
      assume (cmd_valid_in && cmd_in == past_cmd);
    end
    assume (cmd_in.kind inside {CMD_CLEAR, CMD_CLEAR_ALL, CMD_QUERY});
  end

  // Count the records owed an entry, entered and not yet written or dropped
  logic [CREDIT_W-1:0] owed;
  logic                write;

  assign owed  = CREDIT_W'(op.valid) + CREDIT_W'(second_half) + CREDIT_W'($countones(result_line));
  assign write = result_valid && result_publish;

  // Properties
  always_comb begin
    if (running) begin
      // 1. A record is never written into a full FIFO, which never holds more than its depth
      assert (!write || free != '0);
      assert (32'(stored) + 32'(book_valid) <= FIFO_DEPTH);
      assert (32'(free) + 32'(stored) + 32'(book_valid) == FIFO_DEPTH);
    end
  end

  // Invariants that carry the induction
  always_comb begin
    if (running) begin
      assert (in_flight == owed + CREDIT_W'(retire));
      assert (32'(free) >= 32'(owed) + 32'(stage_enter));
      assert (!(slot_start && stage_enter));
      assert (!(op.valid && second_half));
      if (!past_init_done || !init_done_in) begin
        assert (in_flight == '0 && !stage_enter && !op.valid && !second_half);
      end
    end
  end

  // Mark a replace taken with 7 of 8 entries held, and a clear command taking the last entry
  // while a message waits, until the next record is written
  logic last_replace;
  logic last_command;

  always @(posedge clk) begin
    if (!rst_ni) begin
      last_replace <= 1'b0;
      last_command <= 1'b0;
    end else begin
      if (write) begin
        last_replace <= 1'b0;
        last_command <= 1'b0;
      end
      if (msg_valid_in && msg_ready && msg_in.kind == KIND_REPLACE && free == CREDIT_W'(1)
          && in_flight == '0) begin
        last_replace <= 1'b1;
      end
      if (cmd_take && cmd_in.kind == CMD_CLEAR && msg_valid_in && !msg_ready
          && free == CREDIT_W'(1) && in_flight == '0) begin
        last_command <= 1'b1;
      end
    end
  end

  // Reach both overflow cases, each record taking the last entry
  always_comb begin
    if (running) begin
      cover (last_replace && write && free == CREDIT_W'(1) && !book_ready_in);
      cover (last_command && write && free == CREDIT_W'(1) && msg_valid_in && !msg_ready);
      cover (free == '0 && stored == CREDIT_W'(FIFO_DEPTH - 1));
    end
  end

endmodule

`endif
