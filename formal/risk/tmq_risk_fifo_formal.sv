// Output FIFO proof harness

module tmq_risk_fifo_formal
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

  localparam int unsigned ACK_ENTRIES = REQUEST_DEPTH + ACK_DEPTH;
  localparam int unsigned COUNT_W = $clog2(ACK_ENTRIES + 2);
  localparam int unsigned REQUEST_SLOTS = 2 ** $clog2(REQUEST_DEPTH);
  localparam int unsigned ACK_SLOTS = 2 ** $clog2(ACK_ENTRIES);
  localparam int unsigned FILL_SLOTS = 2 ** $clog2(FILL_DEPTH);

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

  // Credits, entries and stages inside the gate
  logic                             [              7:0]      request_credit;
  logic                             [              7:0]      ack_credit;
  logic                             [              7:0]      fill_credit;
  logic                             [              7:0]      pending;
  logic                             [              7:0][7:0] older;
  logic                             [              2:0]      ready;
  tmq_risk_state_pkg::stage_event_t [              2:0]      stage;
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
  fill_t                            [   FILL_SLOTS-1:0]      fill_entry;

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
      .ack_entry_o     (ack_entry),
      .fill_entry_o    (fill_entry)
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

  // Reset for one cycle, then hold every offered beat until taken. Records are otherwise free,
  // malformed ones included, and commands name a configured instrument as the configuration
  // unit lets through. Prices, quantities and command values are kept small, and fields that
  // no property reads are held at zero.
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
  end

  // Shadow of every output FIFO with its output register, written from the outcomes
  logic  [    COUNT_W-1:0] req_stored;
  logic  [    COUNT_W-1:0] ack_stored;
  logic  [    COUNT_W-1:0] fill_stored;
  req_t  [REQUEST_DEPTH:0] req_queue;
  ack_t  [  ACK_ENTRIES:0] ack_queue;
  logic  [  ACK_ENTRIES:0] ack_is_reject;
  fill_t [   FILL_DEPTH:0] fill_queue;

  logic                    req_write;
  logic                    ack_write;
  logic                    fill_write;
  logic                    req_leave;
  logic                    ack_leave;
  logic                    fill_leave;
  logic                    convert;
  logic  [    COUNT_W-1:0] convert_index;
  ack_t                    ack_expected;

  assign req_write  = outcome.valid && outcome.kind == OUTCOME_PASS;
  assign ack_write  = outcome.valid && outcome.kind inside {OUTCOME_REJECT, OUTCOME_ACK};
  assign fill_write = outcome.valid && outcome.kind == OUTCOME_FILL;
  assign req_leave  = req_valid && req_ready_in;
  assign ack_leave  = ack_valid && ack_ready_in;
  assign fill_leave = fill_valid && fill_ready_in;
  assign convert    = convert_valid && convert_ready;

  // The converted entry is the FIFO head, behind the beat in the output register
  assign convert_index = req_valid ? COUNT_W'(1) : COUNT_W'(0);

  // Assemble the record that a reject should carry
  always_comb begin
    ack_expected = ack_t'(outcome.payload[$bits(ack_t)-1:0]);
    if (outcome.kind == OUTCOME_REJECT) begin
      ack_expected              = '0;
      ack_expected.slot         = outcome.slot;
      ack_expected.instrument   = outcome.instrument;
      ack_expected.side         = outcome.side;
      ack_expected.status       = ACK_REJECT_OTHER;
      ack_expected.reserved_low = 8'(outcome.reason);
    end
  end

  // Advance the shadow queues
  always @(posedge clk) begin
    if (!rst_ni) begin
      req_stored  <= '0;
      ack_stored  <= '0;
      fill_stored <= '0;
    end else begin
      req_stored  <= req_stored + COUNT_W'(req_write) - COUNT_W'(req_leave) - COUNT_W'(convert);
      ack_stored  <= ack_stored + COUNT_W'(ack_write) - COUNT_W'(ack_leave);
      fill_stored <= fill_stored + COUNT_W'(fill_write) - COUNT_W'(fill_leave);
    end
  end

  req_t  [REQUEST_DEPTH:0] req_queue_next;
  ack_t  [  ACK_ENTRIES:0] ack_queue_next;
  logic  [  ACK_ENTRIES:0] ack_is_reject_next;
  fill_t [   FILL_DEPTH:0] fill_queue_next;
  logic  [    COUNT_W-1:0] req_left;
  logic  [    COUNT_W-1:0] ack_left;
  logic  [    COUNT_W-1:0] fill_left;

  // Remove the converted entry first, then the beat that left, then append the write
  always_comb begin
    req_queue_next = req_queue;
    req_left = req_stored;
    if (convert && req_left > convert_index) begin
      for (int unsigned n = 0; n < REQUEST_DEPTH; n++) begin
        if (COUNT_W'(n) >= convert_index) req_queue_next[n] = req_queue_next[n+1];
      end
      req_left = req_left - 1'b1;
    end
    if (req_leave && req_left != '0) begin
      for (int unsigned n = 0; n < REQUEST_DEPTH; n++) req_queue_next[n] = req_queue_next[n+1];
      req_left = req_left - 1'b1;
    end
    if (req_write && 32'(req_left) <= REQUEST_DEPTH) begin
      req_queue_next[req_left] = req_t'(outcome.payload[$bits(req_t)-1:0]);
    end
  end

  always_comb begin
    ack_queue_next = ack_queue;
    ack_is_reject_next = ack_is_reject;
    ack_left = ack_stored;
    if (ack_leave && ack_left != '0) begin
      for (int unsigned n = 0; n < ACK_ENTRIES; n++) begin
        ack_queue_next[n] = ack_queue_next[n+1];
        ack_is_reject_next[n] = ack_is_reject_next[n+1];
      end
      ack_left = ack_left - 1'b1;
    end
    if (ack_write && 32'(ack_left) <= ACK_ENTRIES) begin
      ack_queue_next[ack_left] = ack_expected;
      ack_is_reject_next[ack_left] = outcome.kind == OUTCOME_REJECT;
    end
  end

  always_comb begin
    fill_queue_next = fill_queue;
    fill_left = fill_stored;
    if (fill_leave && fill_left != '0) begin
      for (int unsigned n = 0; n < FILL_DEPTH; n++) fill_queue_next[n] = fill_queue_next[n+1];
      fill_left = fill_left - 1'b1;
    end
    if (fill_write && 32'(fill_left) <= FILL_DEPTH) begin
      fill_queue_next[fill_left] = fill_t'(outcome.payload[$bits(fill_t)-1:0]);
    end
  end

  always @(posedge clk) begin
    req_queue     <= req_queue_next;
    ack_queue     <= ack_queue_next;
    ack_is_reject <= ack_is_reject_next;
    fill_queue    <= fill_queue_next;
  end

  // Compare a reject on the fields the gate fills in, and anything else whole
  function automatic logic ack_matches(ack_t seen, ack_t expected, logic reject);
    if (!reject) return seen == expected;
    return seen.slot == expected.slot && seen.instrument == expected.instrument &&
        seen.side == expected.side && seen.status == expected.status &&
        seen.reserved_low == expected.reserved_low;
  endfunction

  // Properties
  always_comb begin
    if (running) begin
      // 1. No FIFO holds more than its depth, and nothing leaves an empty one
      assert (32'(req_stored) <= REQUEST_DEPTH);
      assert (32'(ack_stored) <= ACK_ENTRIES);
      assert (32'(fill_stored) <= FILL_DEPTH);
      assert (!req_leave || req_stored != '0);
      assert (!convert || req_stored > convert_index);
      assert (!ack_leave || ack_stored != '0);
      assert (!fill_leave || fill_stored != '0);

      // 2. Every beat is the next entry written, so nothing was dropped or overwritten
      assert (!req_leave || req_out == req_queue[0]);
      assert (!convert || convert_request == req_queue[convert_index]);
      assert (!convert || convert_request.kind inside {REQ_NEW, REQ_REPLACE});
      assert (!ack_leave || ack_matches(ack_out, ack_queue[0], ack_is_reject[0]));
      assert (!fill_leave || fill_out == fill_queue[0]);
    end
  end

  // Credits, intake order and FIFO pointers, which make the induction close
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

  // The shadow queues hold what the FIFOs and the port registers hold, in order
  always_comb begin
    if (running) begin
      assert (32'(req_stored) == 32'(req_count) + 32'(req_valid));
      assert (32'(ack_stored) == 32'(ack_count) + 32'(ack_valid));
      assert (32'(fill_stored) == 32'(fill_count) + 32'(fill_valid));
      if (req_valid) assert (req_queue[0] == req_out);
      if (ack_valid) assert (ack_queue[0] == ack_out);
      if (fill_valid) assert (fill_queue[0] == fill_out);
      for (int unsigned n = 0; n < REQUEST_DEPTH; n++) begin
        if (n < 32'(req_count)) begin
          assert (req_queue[32'(req_valid)+n] == req_entry[(32'(req_head)+n)%REQUEST_SLOTS]);
        end
      end
      for (int unsigned n = 0; n < ACK_ENTRIES; n++) begin
        if (n < 32'(ack_count)) begin
          assert (ack_queue[32'(ack_valid)+n] == ack_entry[(32'(ack_head)+n)%ACK_SLOTS]);
        end
      end
      for (int unsigned n = 0; n < FILL_DEPTH; n++) begin
        if (n < 32'(fill_count)) begin
          assert (fill_queue[32'(fill_valid)+n] == fill_entry[(32'(fill_head)+n)%FILL_SLOTS]);
        end
      end
    end
  end

  // Reach each FIFO full, a forwarded request, a reject and a kill conversion
  always_comb begin
    if (running) begin
      cover (req_leave);
      cover (ack_leave && ack_is_reject[0]);
      cover (convert);
      cover (32'(req_stored) == REQUEST_DEPTH);
      cover (32'(ack_stored) == ACK_ENTRIES);
      cover (32'(fill_stored) == FILL_DEPTH && !fill_ready_in);
    end
  end

endmodule
