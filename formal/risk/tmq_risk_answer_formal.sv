// Request answer proof harness

module tmq_risk_answer_formal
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
  localparam int unsigned ENTRY_W = $clog2(REQUEST_DEPTH + 2);
  localparam int unsigned OUTCOME_DELAY = STAGE_WRITE - STAGE_READ;
  localparam int unsigned ACK_ENTRIES = REQUEST_DEPTH + ACK_DEPTH;
  localparam int unsigned REQUEST_SLOTS = 2 ** $clog2(REQUEST_DEPTH);
  localparam int unsigned ACK_SLOTS = 2 ** $clog2(ACK_ENTRIES);
  localparam int unsigned ENTRY_CONVERT = 0;
  localparam int unsigned ENTRY_ACK = 1;
  localparam int unsigned ENTRY_REQUEST = 6;

  // What the harness keeps of an issued event until its outcome
  typedef struct packed {
    logic              valid;
    event_kind_e       kind;
    logic [SLOT_W-1:0] slot;
  } issue_t;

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

  // Credits, entries, stages and the output FIFOs inside the gate
  logic                             [              7:0]      request_credit;
  logic                             [              7:0]      ack_credit;
  logic                             [              7:0]      fill_credit;
  logic                             [              7:0]      pending;
  logic                             [              7:0][7:0] older;
  logic                             [              2:0]      ready;
  tmq_risk_state_pkg::stage_event_t [              2:0]      stage;
  req_t                             [              1:0]      intake_req;
  ack_t                             [              1:0]      intake_ack;
  req_t                                                      intake_convert;
  logic                             [              7:0]      req_count;
  logic                             [              7:0]      ack_count;
  logic                             [              7:0]      fill_count;
  logic                             [              7:0]      req_head;
  logic                             [              7:0]      ack_head;
  logic                             [              7:0]      fill_head;
  logic                             [              7:0]      req_tail;
  logic                             [              7:0]      ack_tail;
  logic                             [              7:0]      fill_tail;
  req_t                             [REQUEST_SLOTS-1:0]      req_entry;
  ack_t                             [    ACK_SLOTS-1:0]      ack_entry;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  tmq_risk_formal_dut u_dut (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .req_valid_i     (req_valid_in),
      .req_ready_o     (req_ready),
      .req_i           (req_in),
      .req_valid_o     (req_valid),
      .req_ready_i     (req_ready_in),
      .req_o           (req_out),
      .ack_valid_i     (ack_valid_in),
      .ack_ready_o     (ack_ready),
      .ack_i           (ack_in),
      .ack_valid_o     (ack_valid),
      .ack_ready_i     (ack_ready_in),
      .ack_o           (ack_out),
      .fill_valid_i    (fill_valid_in),
      .fill_ready_o    (fill_ready),
      .fill_i          (fill_in),
      .fill_valid_o    (fill_valid),
      .fill_ready_i    (fill_ready_in),
      .fill_o          (fill_out),
      .kill_i          (kill_in),
      .init_done_o     (init_done),
      .cmd_valid_o     (cmd_valid),
      .cmd_ready_o     (cmd_ready),
      .cmd_o           (cmd),
      .convert_valid_o (convert_valid),
      .convert_ready_o (convert_ready),
      .convert_o       (convert_request),
      .outcome_o       (outcome),
      .issued_o        (issued),
      .request_credit_o(request_credit),
      .ack_credit_o    (ack_credit),
      .fill_credit_o   (fill_credit),
      .pending_o       (pending),
      .older_o         (older),
      .ready_o         (ready),
      .stage_o         (stage),
      .intake_req_o    (intake_req),
      .intake_ack_o    (intake_ack),
      .intake_convert_o(intake_convert),
      .req_count_o     (req_count),
      .ack_count_o     (ack_count),
      .fill_count_o    (fill_count),
      .req_head_o      (req_head),
      .ack_head_o      (ack_head),
      .fill_head_o     (fill_head),
      .req_tail_o      (req_tail),
      .ack_tail_o      (ack_tail),
      .fill_tail_o     (fill_tail),
      .req_entry_o     (req_entry),
      .ack_entry_o     (ack_entry)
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
  logic req_take;
  logic ack_take;
  logic forward;
  logic reject;
  logic passed_ack;

  assign req_take   = req_valid_in && req_ready;
  assign ack_take   = ack_valid_in && ack_ready;
  assign forward    = req_valid && req_ready_in;
  assign reject     = ack_valid && ack_ready_in && ack_out.reserved_low != '0;
  assign passed_ack = ack_valid && ack_ready_in && ack_out.reserved_low == '0;

  // Per slot: waiting for an answer, in flight at the source, at the exchange, and an ack of
  // order entry inside the gate
  logic [SLOTS-1:0] waiting;
  logic [SLOTS-1:0] outstanding;
  logic [SLOTS-1:0] exchange;
  logic [SLOTS-1:0] acked;
  req_t [SLOTS-1:0] sent;
  ack_t [SLOTS-1:0] ack_sent;

  always @(posedge clk) begin
    if (!rst_ni) begin
      waiting     <= '0;
      outstanding <= '0;
      exchange    <= '0;
      acked       <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (req_take && 32'(req_in.slot) == s) begin
          waiting[s]     <= 1'b1;
          outstanding[s] <= 1'b1;
          sent[s]        <= req_in;
        end
        if ((forward && 32'(req_out.slot) == s) || (reject && 32'(ack_out.slot) == s)) begin
          waiting[s] <= 1'b0;
        end
        if (forward && 32'(req_out.slot) == s) exchange[s] <= 1'b1;
        if (ack_take && 32'(ack_in.slot) == s) begin
          exchange[s] <= 1'b0;
          acked[s]    <= 1'b1;
          ack_sent[s] <= ack_in;
        end
        if ((reject || passed_ack) && 32'(ack_out.slot) == s) outstanding[s] <= 1'b0;
        if (passed_ack && 32'(ack_out.slot) == s) acked[s] <= 1'b0;
      end
    end
  end

  // Requests handshaked and not yet issued, in order, and issued events on their way to
  // their outcome
  req_t   [  REQUEST_DEPTH:0] entry;
  logic   [      ENTRY_W-1:0] entered;
  issue_t [OUTCOME_DELAY-1:0] delayed;
  logic                       issue_request;

  assign issue_request = issued.valid && issued.kind == EVENT_REQUEST && entered != '0;

  always @(posedge clk) begin
    if (!rst_ni) begin
      entered <= '0;
      delayed <= '0;
    end else begin
      req_t [REQUEST_DEPTH:0] next_entry;
      logic [ENTRY_W-1:0] next_entered;
      next_entry   = entry;
      next_entered = entered;
      if (issue_request) begin
        for (int unsigned n = 0; n < REQUEST_DEPTH; n++) next_entry[n] = next_entry[n+1];
        next_entered = next_entered - 1'b1;
      end
      if (req_take && 32'(next_entered) <= REQUEST_DEPTH) begin
        next_entry[next_entered] = req_in;
        next_entered = next_entered + 1'b1;
      end
      entry <= next_entry;
      entered <= next_entered;
      delayed <= {
        delayed[OUTCOME_DELAY-2:0],
        issue_t'{valid: issued.valid, kind: issued.kind, slot: issued.slot}
      };
    end
  end

  // Reset for one cycle, then hold every offered beat until taken. The source keeps one
  // request per slot until its answer has come back on the ack output, and order entry acks
  // each forwarded request once. Requests of kind none are allowed and must be rejected.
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
    if (req_valid_in) begin
      assume (32'(req_in.instrument) < INSTRUMENTS);
      assume (req_in.slot == {req_in.instrument, req_in.side});
      assume (!outstanding[req_in.slot]);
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
    if (running) begin
      // 1. A forwarded request answers the request waiting on its slot, bit for bit
      if (forward) begin
        assert (32'(req_out.slot) < SLOTS);
        assert (waiting[req_out.slot]);
        assert (req_out == sent[req_out.slot]);
      end

      // 2. A reject answers the request waiting on its slot, with a reason
      if (reject) begin
        assert (32'(ack_out.slot) < SLOTS);
        assert (waiting[ack_out.slot]);
        assert (ack_out.instrument == sent[ack_out.slot].instrument);
        assert (ack_out.side == sent[ack_out.slot].side);
        assert (ack_out.status == ACK_REJECT_OTHER);
        assert (ack_out.reserved_low <= 8'(REASONS));
      end

      // 3. Never both answers at once
      assert (!(forward && reject && req_out.slot == ack_out.slot));

      // 4. Every ack of order entry comes back once and unchanged
      if (passed_ack) begin
        assert (32'(ack_out.slot) < SLOTS);
        assert (acked[ack_out.slot]);
        assert (ack_out == ack_sent[ack_out.slot]);
      end

      // 5. Intake issues every request once, in handshake order
      if (issued.valid && issued.kind == EVENT_REQUEST) begin
        assert (entered != '0);
        assert (req_t'(issued.payload[$bits(req_t)-1:0]) == entry[0]);
      end
      assert (32'(entered) <= REQUEST_DEPTH);

      // 6. Every issued request or conversion has its outcome when the pipeline says, and
      // nothing else passes or is rejected
      if (delayed[OUTCOME_DELAY-1].valid && delayed[OUTCOME_DELAY-1].kind == EVENT_REQUEST) begin
        assert (outcome.valid && outcome.kind inside {OUTCOME_PASS, OUTCOME_REJECT});
        assert (outcome.slot == delayed[OUTCOME_DELAY-1].slot && !outcome.converted);
      end else if (delayed[OUTCOME_DELAY-1].valid && delayed[OUTCOME_DELAY-1].kind == EVENT_KILL)
          begin
        assert (outcome.valid && outcome.kind == OUTCOME_REJECT && outcome.converted);
        assert (outcome.reason == REASON_KILL);
        assert (outcome.slot == delayed[OUTCOME_DELAY-1].slot);
      end else begin
        assert (!outcome.valid || !(outcome.kind inside {OUTCOME_PASS, OUTCOME_REJECT}));
      end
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

  // Find each slot's request and its order entry ack inside the gate: a request before its
  // decision, passed in the request FIFO or its port register, or converted by the kill on its
  // way back as a reject; a reject in the ack FIFO or its port register; an ack anywhere from
  // intake to the ack port. Every copy found must match what the harness kept of the slot.
  logic [SLOTS-1:0][3:0] requests_found;
  logic [SLOTS-1:0][3:0] acks_found;
  logic [SLOTS-1:0]      request_wrong;
  logic [SLOTS-1:0]      ack_wrong;

  function automatic logic is_request(logic valid, event_kind_e kind);
    return valid && kind inside {EVENT_REQUEST, EVENT_KILL};
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      requests_found[s] = '0;
      acks_found[s] = '0;
      request_wrong[s] = 1'b0;
      ack_wrong[s] = 1'b0;

      // Requests taken by intake, then issued down to the write stage
      for (int unsigned n = 0; n < 2; n++) begin
        if (pending[ENTRY_REQUEST+n] && 32'(intake_req[n].slot) == s) begin
          requests_found[s] += 4'd1;
          request_wrong[s] |= intake_req[n] != sent[s];
        end
        if (pending[ENTRY_ACK+n] && 32'(intake_ack[n].slot) == s) begin
          acks_found[s] += 4'd1;
          ack_wrong[s] |= intake_ack[n] != ack_sent[s];
        end
      end
      if (pending[ENTRY_CONVERT] && 32'(intake_convert.slot) == s) begin
        requests_found[s] += 4'd1;
        request_wrong[s] |= intake_convert != sent[s];
      end
      if (is_request(issued.valid, issued.kind) && 32'(issued.slot) == s) begin
        requests_found[s] += 4'd1;
        request_wrong[s] |= req_t'(issued.payload[$bits(req_t)-1:0]) != sent[s];
      end
      if (issued.valid && issued.kind == EVENT_ACK && 32'(issued.slot) == s) begin
        acks_found[s] += 4'd1;
        ack_wrong[s] |= ack_t'(issued.payload[$bits(ack_t)-1:0]) != ack_sent[s];
      end
      for (int unsigned n = 0; n < 3; n++) begin
        if (is_request(stage[n].valid, stage[n].kind) && 32'(stage[n].slot) == s) begin
          requests_found[s] += 4'd1;
          request_wrong[s] |= req_t'(stage[n].payload[$bits(req_t)-1:0]) != sent[s];
        end
        if (stage[n].valid && stage[n].kind == EVENT_ACK && 32'(stage[n].slot) == s) begin
          acks_found[s] += 4'd1;
          ack_wrong[s] |= ack_t'(stage[n].payload[$bits(ack_t)-1:0]) != ack_sent[s];
        end
      end
      if (outcome.valid && outcome.kind inside {OUTCOME_PASS, OUTCOME_REJECT} &&
          32'(outcome.slot) == s) begin
        requests_found[s] += 4'd1;
        request_wrong[s] |= req_t'(outcome.payload[$bits(req_t)-1:0]) != sent[s];
      end
      if (outcome.valid && outcome.kind == OUTCOME_ACK && 32'(outcome.slot) == s) begin
        acks_found[s] += 4'd1;
        ack_wrong[s] |= ack_t'(outcome.payload[$bits(ack_t)-1:0]) != ack_sent[s];
      end

      // Passed requests and answers on their way out
      for (int unsigned n = 0; n < REQUEST_DEPTH; n++) begin
        if (n < 32'(req_count) && 32'(req_entry[(32'(req_head)+n)%REQUEST_SLOTS].slot) == s) begin
          requests_found[s] += 4'd1;
          request_wrong[s] |= req_entry[(32'(req_head)+n)%REQUEST_SLOTS] != sent[s];
        end
      end
      if (req_valid && 32'(req_out.slot) == s) begin
        requests_found[s] += 4'd1;
        request_wrong[s] |= req_out != sent[s];
      end
      for (int unsigned n = 0; n < ACK_ENTRIES; n++) begin
        if (n < 32'(ack_count)) begin
          ack_t entry;
          entry = ack_entry[(32'(ack_head)+n)%ACK_SLOTS];
          if (32'(entry.slot) == s && entry.reserved_low != '0) begin
            requests_found[s] += 4'd1;
            request_wrong[s] |= !reject_of(entry, sent[s]);
          end
          if (32'(entry.slot) == s && entry.reserved_low == '0) begin
            acks_found[s] += 4'd1;
            ack_wrong[s] |= entry != ack_sent[s];
          end
        end
      end
      if (ack_valid && 32'(ack_out.slot) == s && ack_out.reserved_low != '0) begin
        requests_found[s] += 4'd1;
        request_wrong[s] |= !reject_of(ack_out, sent[s]);
      end
      if (ack_valid && 32'(ack_out.slot) == s && ack_out.reserved_low == '0) begin
        acks_found[s] += 4'd1;
        ack_wrong[s] |= ack_out != ack_sent[s];
      end
    end
  end

  // A reject carries its request's slot, instrument and side and a reason
  function automatic logic reject_of(ack_t answer, req_t request);
    return answer.instrument == request.instrument && answer.side == request.side &&
        answer.status == ACK_REJECT_OTHER && answer.reserved_low <= 8'(REASONS) &&
        answer.reserved == '0;
  endfunction

  // Invariants that make the induction close: a slot waits for an answer exactly while its
  // request is in the gate, its order entry ack is in the gate exactly while the harness marks
  // it acked, a source request is in one of the three phases, the requests in intake are the
  // harness's entries in order, and the issued events on their way to their outcome are the
  // harness's
  always_comb begin
    if (running) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        assert (requests_found[s] == 4'(waiting[s]));
        assert (acks_found[s] == 4'(acked[s]));
        assert (!request_wrong[s] && !ack_wrong[s]);
        assert (outstanding[s] == (waiting[s] || exchange[s] || acked[s]));
        assert (32'(waiting[s]) + 32'(exchange[s]) + 32'(acked[s]) <= 1);
        if (waiting[s] || exchange[s]) begin
          assert (sent[s].slot == s && 32'(sent[s].instrument) < INSTRUMENTS);
          assert (sent[s].slot == {sent[s].instrument, sent[s].side});
        end
        if (acked[s]) assert (ack_sent[s].slot == s && ack_sent[s].reserved_low == '0);
      end

      // Every request and ack inside the gate names one of the slots
      for (int unsigned n = 0; n < 2; n++) begin
        if (pending[ENTRY_REQUEST+n]) assert (32'(intake_req[n].slot) < SLOTS);
        if (pending[ENTRY_ACK+n]) assert (32'(intake_ack[n].slot) < SLOTS);
      end
      if (pending[ENTRY_CONVERT]) assert (32'(intake_convert.slot) < SLOTS);
      if (issued.valid && issued.kind inside {EVENT_REQUEST, EVENT_KILL, EVENT_ACK}) begin
        assert (32'(issued.slot) < SLOTS);
      end
      for (int unsigned n = 0; n < 3; n++) begin
        if (stage[n].valid && stage[n].kind inside {EVENT_REQUEST, EVENT_KILL, EVENT_ACK}) begin
          assert (32'(stage[n].slot) < SLOTS);
        end
      end
      if (outcome.valid && outcome.kind inside {OUTCOME_PASS, OUTCOME_REJECT, OUTCOME_ACK}) begin
        assert (32'(outcome.slot) < SLOTS);
      end
      for (int unsigned n = 0; n < REQUEST_DEPTH; n++) begin
        if (n < 32'(req_count))
          assert (32'(req_entry[(32'(req_head)+n)%REQUEST_SLOTS].slot) < SLOTS);
      end
      if (req_valid) assert (32'(req_out.slot) < SLOTS);
      for (int unsigned n = 0; n < ACK_ENTRIES; n++) begin
        if (n < 32'(ack_count)) assert (32'(ack_entry[(32'(ack_head)+n)%ACK_SLOTS].slot) < SLOTS);
      end
      if (ack_valid) assert (32'(ack_out.slot) < SLOTS);

      // The harness drops an entry when its event leaves intake, a cycle after its pending bit
      assert (32'(entered) == 32'(issue_request) + 32'(pending[ENTRY_REQUEST]) +
              32'(pending[ENTRY_REQUEST+1]));
      if (pending[ENTRY_REQUEST] && !pending[ENTRY_REQUEST+1]) begin
        assert (entry[32'(issue_request)] == intake_req[0]);
      end
      if (!pending[ENTRY_REQUEST] && pending[ENTRY_REQUEST+1]) begin
        assert (entry[32'(issue_request)] == intake_req[1]);
      end
      if (pending[ENTRY_REQUEST] && pending[ENTRY_REQUEST+1]) begin
        if (older[ENTRY_REQUEST][ENTRY_REQUEST+1]) begin
          assert (entry[32'(issue_request)] == intake_req[1]);
          assert (entry[32'(issue_request)+1] == intake_req[0]);
        end else begin
          assert (entry[32'(issue_request)] == intake_req[0]);
          assert (entry[32'(issue_request)+1] == intake_req[1]);
        end
      end

      for (int unsigned n = 0; n < 3; n++) begin
        assert (delayed[n].valid == stage[n].valid);
        if (stage[n].valid) begin
          assert (delayed[n].kind == stage[n].kind && delayed[n].slot == stage[n].slot);
        end
      end
    end
  end

  // Reach a forwarded request, a reject, a kill conversion and its reject
  always_comb begin
    if (running) begin
      cover (forward && req_out.kind == REQ_NEW);
      cover (reject && ack_out.reserved_low != 8'(REASON_KILL));
      cover (convert_valid && convert_ready);
      cover (reject && ack_out.reserved_low == 8'(REASON_KILL));
    end
  end

endmodule
