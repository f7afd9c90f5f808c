// Request in flight proof harness

module tmq_risk_flight_formal
  import tmq_risk_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned REQUEST_DEPTH = 2,
    parameter int unsigned ACK_DEPTH = 2,
    parameter int unsigned FILL_DEPTH = 2,
    parameter int unsigned PB = 4,
    parameter int unsigned QB = 4
) (
    input logic  clk,
    input logic  rst_ni,
    input logic  req_valid_in,
    input req_t  req_in,
    input logic  req_ready_in,
    input logic  ack_valid_in,
    input ack_t  ack_in,
    input logic  ack_ready_in,
    input logic  fill_valid_in,
    input fill_t fill_in,
    input logic  fill_ready_in,
    input logic  kill_in
);

  localparam int unsigned SLOTS = 2 * INSTRUMENTS;
  localparam int unsigned REQUEST_SLOTS = 2 ** $clog2(REQUEST_DEPTH);
  localparam int unsigned ENTRY_CONVERT = 0;
  localparam int unsigned ENTRY_ACK = 1;
  localparam int unsigned ENTRY_COMMAND = 5;

  logic                                                      started;
  logic                                                      req_ready;
  logic                                                      req_valid;
  req_t                                                      req_out;
  logic                                                      ack_ready;
  logic                                                      ack_valid;
  ack_t                                                      ack_out;
  logic                                                      fill_ready;
  logic                                                      fill_valid;
  fill_t                                                     fill_out;
  logic                                                      init_done;
  logic                                                      cmd_valid;
  logic                                                      cmd_ready;
  cmd_t                                                      cmd;
  logic                                                      convert_valid;
  logic                                                      convert_ready;
  req_t                                                      convert_request;
  outcome_t                                                  outcome;
  event_t                                                    issued;

  // Credits, entries, stages, rows and the output FIFOs inside the gate
  logic                             [              7:0]      request_credit;
  logic                             [              7:0]      ack_credit;
  logic                             [              7:0]      fill_credit;
  logic                             [              2:0]      ready;
  logic                             [              7:0]      ack_count;
  logic                             [              7:0]      fill_count;
  logic                             [              7:0]      ack_head;
  logic                             [              7:0]      fill_head;
  logic                             [              7:0]      ack_tail;
  logic                             [              7:0]      fill_tail;
  logic                             [              7:0]      pending;
  logic                             [              7:0][7:0] older;
  tmq_risk_state_pkg::stage_event_t [              2:0]      stage;
  ack_t                             [              1:0]      intake_ack;
  req_t                                                      intake_convert;
  cmd_t                                                      intake_cmd;
  row_t                             [  INSTRUMENTS-1:0]      row;
  logic                                                      row_write;
  logic                             [              7:0]      row_write_index;
  row_t                                                      row_write_data;
  logic                             [              7:0]      req_count;
  logic                             [              7:0]      req_head;
  logic                             [              7:0]      req_tail;
  req_t                             [REQUEST_SLOTS-1:0]      req_entry;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  tmq_risk_formal_dut u_dut (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid_in),
      .req_ready_o      (req_ready),
      .req_i            (req_in),
      .req_valid_o      (req_valid),
      .req_ready_i      (req_ready_in),
      .req_o            (req_out),
      .ack_valid_i      (ack_valid_in),
      .ack_ready_o      (ack_ready),
      .ack_i            (ack_in),
      .ack_valid_o      (ack_valid),
      .ack_ready_i      (ack_ready_in),
      .ack_o            (ack_out),
      .fill_valid_i     (fill_valid_in),
      .fill_ready_o     (fill_ready),
      .fill_i           (fill_in),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready_in),
      .fill_o           (fill_out),
      .kill_i           (kill_in),
      .init_done_o      (init_done),
      .cmd_valid_o      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_o            (cmd),
      .convert_valid_o  (convert_valid),
      .convert_ready_o  (convert_ready),
      .convert_o        (convert_request),
      .outcome_o        (outcome),
      .issued_o         (issued),
      .request_credit_o (request_credit),
      .ack_credit_o     (ack_credit),
      .fill_credit_o    (fill_credit),
      .ready_o          (ready),
      .ack_count_o      (ack_count),
      .fill_count_o     (fill_count),
      .ack_head_o       (ack_head),
      .fill_head_o      (fill_head),
      .ack_tail_o       (ack_tail),
      .fill_tail_o      (fill_tail),
      .pending_o        (pending),
      .older_o          (older),
      .stage_o          (stage),
      .intake_ack_o     (intake_ack),
      .intake_convert_o (intake_convert),
      .intake_cmd_o     (intake_cmd),
      .row_o            (row),
      .row_write_o      (row_write),
      .row_write_index_o(row_write_index),
      .row_write_data_o (row_write_data),
      .req_count_o      (req_count),
      .req_head_o       (req_head),
      .req_tail_o       (req_tail),
      .req_entry_o      (req_entry)
  );

  // Register the input handshakes
  logic  past_req_valid;
  logic  past_req_ready;
  req_t  past_req;
  logic  past_ack_valid;
  logic  past_ack_ready;
  ack_t  past_ack;
  logic  past_fill_valid;
  logic  past_fill_ready;
  fill_t past_fill;
  logic  past_cmd_valid;
  logic  past_cmd_ready;
  cmd_t  past_cmd;
  logic  running;

  always @(posedge clk) begin
    past_req_valid  <= req_valid_in;
    past_req_ready  <= req_ready;
    past_req        <= req_in;
    past_ack_valid  <= ack_valid_in;
    past_ack_ready  <= ack_ready;
    past_ack        <= ack_in;
    past_fill_valid <= fill_valid_in;
    past_fill_ready <= fill_ready;
    past_fill       <= fill_in;
    past_cmd_valid  <= cmd_valid;
    past_cmd_ready  <= cmd_ready;
    past_cmd        <= cmd;
  end

  assign running = started && rst_ni;

  // Handshakes and answers of this cycle
  logic ack_take;
  logic forward;

  assign ack_take = ack_valid_in && ack_ready;
  assign forward  = req_valid && req_ready_in;

  // Slots whose forwarded request order entry has not acked yet
  logic [SLOTS-1:0] exchange;

  always @(posedge clk) begin
    if (!rst_ni) begin
      exchange <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (forward && 32'(req_out.slot) == s) exchange[s] <= 1'b1;
        if (ack_take && 32'(ack_in.slot) == s) exchange[s] <= 1'b0;
      end
    end
  end

  // Reset for one cycle, then hold every offered beat until taken. The source may send a slot
  // again at any time, so the gate's own in-flight check must hold the line. Order entry acks
  // each forwarded request once, and no instrument reset command runs, because a reset of a
  // side clears its request in flight by design.
  // Prices, quantities and command values are kept small, and fields that no property reads
  // are held at zero.
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    if (!running) begin
      assume (!req_valid_in && !ack_valid_in && !fill_valid_in);
    end
    if (!running || !init_done) begin
      assume (!cmd_valid);
    end
    if (running && past_req_valid && !past_req_ready) begin
      assume (req_valid_in && req_in == past_req);
    end
    if (running && past_ack_valid && !past_ack_ready) begin
      assume (ack_valid_in && ack_in == past_ack);
    end
    if (running && past_fill_valid && !past_fill_ready) begin
      assume (fill_valid_in && fill_in == past_fill);
    end
    if (running && past_cmd_valid && !past_cmd_ready) begin
      assume (cmd_valid && cmd == past_cmd);
    end
    assume (32'(cmd.instrument) < INSTRUMENTS);
    assume (cmd.value < (1 << 20));
    assume (req_in.generation == '0 && req_in.seq_num == '0);
    assume (ack_in.reserved == '0 && fill_in.reserved == '0);
    assume (cmd.limit == '0);
    assume (req_in.price < (1 << PB) && req_in.quantity < (1 << QB));
    assume (fill_in.quantity < (1 << QB) && fill_in.quantity > -(1 << QB));
    assume (!cmd_valid || cmd.op != CMD_RESET);
    if (req_valid_in) begin
      assume (32'(req_in.instrument) < INSTRUMENTS);
      assume (req_in.slot == {req_in.instrument, req_in.side});
    end
    if (ack_valid_in) begin
      assume (32'(ack_in.instrument) < INSTRUMENTS);
      assume (ack_in.slot == {ack_in.instrument, ack_in.side});
      assume (ack_in.reserved_low == '0);
      assume (exchange[ack_in.slot]);
    end
  end

  // Properties
  always_comb begin
    if (running && forward) begin
      // 1. No request leaves while the last one of its slot waits for its ack
      assert (32'(req_out.slot) < SLOTS);
      assert (!exchange[req_out.slot]);
    end
  end

  // A request that passed names a configured instrument and its own slot
  function automatic logic well_formed(req_t request);
    return 32'(request.instrument) < INSTRUMENTS &&
        request.slot == {request.instrument, request.side};
  endfunction

  // Find where each slot's request that may still reach order entry is: passed in the write
  // stage, in the request FIFO or its port register, converted by the kill on its way back
  // through the pipeline, or at order entry. Find the acks of each slot inside the gate.
  logic [SLOTS-1:0][3:0] copies;
  logic [SLOTS-1:0][3:0] acking;
  flight_e [SLOTS-1:0] flight;

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      row_t current;
      copies[s] = 4'(exchange[s]);
      copies[s] += 4'(outcome.valid && outcome.kind == OUTCOME_PASS && 32'(outcome.slot) == s);
      copies[s] += 4'(req_valid && 32'(req_out.slot) == s);
      for (int unsigned n = 0; n < REQUEST_DEPTH; n++) begin
        copies[s] += 4'(n < 32'(req_count) &&
                        32'(req_entry[(32'(req_head)+n)%REQUEST_SLOTS].slot) == s);
      end
      copies[s] += 4'(pending[ENTRY_CONVERT] && 32'(intake_convert.slot) == s);
      copies[s] += 4'(issued.valid && issued.kind == EVENT_KILL && 32'(issued.slot) == s);
      acking[s] = 4'(issued.valid && issued.kind == EVENT_ACK && 32'(issued.slot) == s);
      for (int unsigned n = 0; n < 3; n++) begin
        copies[s] += 4'(stage[n].valid && stage[n].kind == EVENT_KILL && 32'(stage[n].slot) == s);
        acking[s] += 4'(stage[n].valid && stage[n].kind == EVENT_ACK && 32'(stage[n].slot) == s);
      end
      for (int unsigned n = 0; n < 2; n++) begin
        acking[s] += 4'(pending[ENTRY_ACK+n] && 32'(intake_ack[n].slot) == s);
      end

      // Take the row as the next read will see it, the write register ahead of the RAM
      current = row[s/2];
      if (row_write && 32'(row_write_index) == s / 2) current = row_write_data;
      flight[s] = current.sides[s%2].flight;
    end
  end

  // Credits, intake order and FIFO pointers
  tmq_risk_formal_credit #(
      .REQUEST_DEPTH(REQUEST_DEPTH),
      .ACK_DEPTH    (ACK_DEPTH),
      .FILL_DEPTH   (FILL_DEPTH)
  ) u_credit (
      .running       (running),
      .request_credit(request_credit),
      .ack_credit    (ack_credit),
      .fill_credit   (fill_credit),
      .pending       (pending),
      .older         (older),
      .ready         (ready),
      .issued        (issued),
      .stage         (stage),
      .outcome       (outcome),
      .req_count     (req_count),
      .ack_count     (ack_count),
      .fill_count    (fill_count),
      .req_head      (req_head),
      .ack_head      (ack_head),
      .fill_head     (fill_head),
      .req_tail      (req_tail),
      .ack_tail      (ack_tail),
      .fill_tail     (fill_tail),
      .req_valid     (req_valid),
      .ack_valid     (ack_valid),
      .fill_valid    (fill_valid)
  );

  // Invariants that make the induction close: a slot's request is in one place at most, the
  // gate holds its side in flight while it is anywhere, and the one ack of a slot inside the
  // gate finds the request gone from the gate and its side still in flight
  always_comb begin
    if (running) begin
      if (req_valid) assert (well_formed(req_out));
      for (int unsigned n = 0; n < REQUEST_DEPTH; n++) begin
        if (n < 32'(req_count)) assert (well_formed(req_entry[(32'(req_head)+n)%REQUEST_SLOTS]));
      end
      if (pending[ENTRY_CONVERT]) assert (well_formed(intake_convert));
      if (outcome.valid && outcome.kind == OUTCOME_PASS) begin
        assert (32'(outcome.instrument) < INSTRUMENTS);
        assert (outcome.slot == {outcome.instrument, outcome.side});
      end
      if (issued.valid && issued.kind == EVENT_KILL) begin
        assert (32'(issued.instrument) < INSTRUMENTS);
        assert (issued.slot == {issued.instrument, issued.side});
      end
      for (int unsigned n = 0; n < 3; n++) begin
        if (stage[n].valid && stage[n].kind == EVENT_KILL) begin
          assert (32'(stage[n].instrument) < INSTRUMENTS);
          assert (stage[n].slot == {stage[n].instrument, stage[n].side});
        end
      end

      // Commands name a configured instrument and reset no side, as the harness sends them
      if (pending[ENTRY_COMMAND]) begin
        assert (32'(intake_cmd.instrument) < INSTRUMENTS && intake_cmd.op != CMD_RESET);
      end
      if (issued.valid && issued.kind == EVENT_COMMAND) begin
        assert (32'(issued.instrument) < INSTRUMENTS && issued.cmd.op != CMD_RESET);
      end
      for (int unsigned n = 0; n < 3; n++) begin
        if (stage[n].valid && stage[n].kind == EVENT_COMMAND) begin
          assert (32'(stage[n].instrument) < INSTRUMENTS && stage[n].op != CMD_RESET);
        end
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        assert (copies[s] <= 4'd1);
        if (copies[s] != '0) assert (flight[s] != FLIGHT_NONE);
        assert (acking[s] <= 4'd1);
        if (acking[s] != '0) assert (copies[s] == '0 && flight[s] != FLIGHT_NONE);
      end
    end
  end

  // Reach a request taken in the same cycle as the ack of its slot, which the gate orders after
  // the ack, a kill conversion and a reject for a request in flight
  always_comb begin
    if (running) begin
      cover (ack_take && req_valid_in && req_ready && req_in.slot == ack_in.slot);
      cover (convert_valid && convert_ready);
      cover (ack_valid && ack_ready_in && ack_out.reserved_low == 8'(REASON_IN_FLIGHT));
    end
  end

endmodule
