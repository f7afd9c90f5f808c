// Issue order proof harness

module tmq_risk_order_formal
  import tmq_risk_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned REQUEST_DEPTH = 2,
    parameter int unsigned ACK_DEPTH = 2,
    parameter int unsigned FILL_DEPTH = 2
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

  localparam int unsigned ENTRIES = 8;
  localparam int unsigned ENTRY_CONVERT = 0;
  localparam int unsigned ENTRY_ACK = 1;
  localparam int unsigned ENTRY_FILL = 3;
  localparam int unsigned ENTRY_COMMAND = 5;
  localparam int unsigned ENTRY_REQUEST = 6;
  localparam int unsigned QUEUE = ENTRIES + 1;
  localparam int unsigned QUEUE_W = $clog2(QUEUE + 1);

  // A record as taken, with its stream. A command keeps its operation, instrument, side and
  // value, because the harness holds its limit record at zero.
  typedef struct packed {
    event_kind_e          kind;
    logic [PAYLOAD_W-1:0] data;
  } record_t;

  logic                started;
  logic                req_ready;
  logic                req_valid;
  req_t                req_out;
  logic                ack_ready;
  logic                ack_valid;
  ack_t                ack_out;
  logic                fill_ready;
  logic                fill_valid;
  fill_t               fill_out;
  logic                init_done;
  logic                cmd_valid;
  logic                cmd_ready;
  cmd_t                cmd;
  logic                convert_valid;
  logic                convert_ready;
  req_t                convert_request;
  outcome_t            outcome;
  event_t              issued;

  // Entries inside intake
  logic     [7:0]      pending;
  logic     [7:0][7:0] older;
  logic     [2:0]      ready;
  req_t     [1:0]      intake_req;
  ack_t     [1:0]      intake_ack;
  fill_t    [1:0]      intake_fill;
  req_t                intake_convert;
  cmd_t                intake_cmd;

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
      .pending_o       (pending),
      .older_o         (older),
      .ready_o         (ready),
      .intake_req_o    (intake_req),
      .intake_ack_o    (intake_ack),
      .intake_fill_o   (intake_fill),
      .intake_convert_o(intake_convert),
      .intake_cmd_o    (intake_cmd)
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
  end

  assign running = started && rst_ni;

  // Events as the specification decodes each record
  function automatic event_t request_event(req_t request, logic converted);
    event_t decode;
    decode = '0;
    decode.valid = 1'b1;
    decode.kind = converted ? EVENT_KILL : EVENT_REQUEST;
    decode.malformed = !converted && (req_kind_e'(request.kind) == REQ_NONE ||
                                      request.slot != {request.instrument, request.side} ||
                                      32'(request.instrument) >= INSTRUMENTS);
    decode.instrument = request.instrument;
    decode.side = side_e'(request.side);
    decode.slot = request.slot;
    decode.request = req_kind_e'(request.kind);
    decode.price = request.price;
    decode.quantity = request.quantity;
    decode.payload = PAYLOAD_W'(request);
    return decode;
  endfunction

  function automatic event_t ack_event(ack_t ack);
    event_t decode;
    decode = '0;
    decode.valid = 1'b1;
    decode.kind = EVENT_ACK;
    decode.malformed = ack.slot != {ack.instrument, ack.side} || 32'(ack.instrument) >= INSTRUMENTS;
    decode.instrument = ack.instrument;
    decode.side = side_e'(ack.side);
    decode.slot = ack.slot;
    decode.status = ack_status_e'(ack.status);
    decode.payload = PAYLOAD_W'(ack);
    return decode;
  endfunction

  function automatic event_t fill_event(fill_t fill);
    event_t decode;
    decode = '0;
    decode.valid = 1'b1;
    decode.kind = EVENT_FILL;
    decode.malformed = 32'(fill.instrument) >= INSTRUMENTS;
    decode.instrument = fill.instrument;
    decode.side = side_e'(fill.side);
    decode.slot = {fill.instrument, fill.side};
    decode.fill_quantity = fill.quantity;
    decode.payload = PAYLOAD_W'(fill);
    return decode;
  endfunction

  function automatic event_t command_event(cmd_t command);
    event_t decode;
    decode = '0;
    decode.valid = 1'b1;
    decode.kind = EVENT_COMMAND;
    decode.instrument = command.instrument;
    decode.side = command.side;
    decode.slot = {command.instrument, command.side};
    decode.cmd = command;
    return decode;
  endfunction

  // Compare an issued event with the expected one on the fields that its kind defines
  function automatic logic same_event(event_t seen, event_t expected);
    logic same;
    same = seen.valid == expected.valid && seen.kind == expected.kind &&
        seen.malformed == expected.malformed && seen.instrument == expected.instrument &&
        seen.side == expected.side && seen.slot == expected.slot;
    unique case (expected.kind)
      EVENT_REQUEST, EVENT_KILL: begin
        same &= seen.request == expected.request && seen.price == expected.price &&
            seen.quantity == expected.quantity && seen.payload == expected.payload;
      end
      EVENT_ACK: same &= seen.status == expected.status && seen.payload == expected.payload;
      EVENT_FILL: begin
        same &= seen.fill_quantity == expected.fill_quantity && seen.payload == expected.payload;
      end
      default:   same &= seen.cmd == expected.cmd;
    endcase
    return same;
  endfunction

  function automatic record_t command_record(cmd_t command);
    return
    '{
        kind: EVENT_COMMAND,
        data: PAYLOAD_W'({command.op, command.instrument, command.side, command.value})
    }
    ;
  endfunction

  // Decode a record as the specification does
  function automatic event_t decode(record_t record);
    cmd_t command;
    unique case (record.kind)
      EVENT_REQUEST: return request_event(req_t'(record.data[$bits(req_t)-1:0]), 1'b0);
      EVENT_KILL: return request_event(req_t'(record.data[$bits(req_t)-1:0]), 1'b1);
      EVENT_ACK: return ack_event(ack_t'(record.data[$bits(ack_t)-1:0]));
      EVENT_FILL: return fill_event(fill_t'(record.data[$bits(fill_t)-1:0]));
      default: begin
        command = '0;
        {command.op, command.instrument, command.side, command.value} =
            record.data[$bits(cmd_op_e)+INSTR_W+1+VALUE_W-1:0];
        return command_event(command);
      end
    endcase
  endfunction

  // Handshakes of this cycle in the order the specification gives them: kill conversion, ack,
  // fill, command, request
  logic    [4:0] taken;
  record_t [4:0] arriving;

  assign taken = {
    req_valid_in && req_ready,
    cmd_valid && cmd_ready,
    fill_valid_in && fill_ready,
    ack_valid_in && ack_ready,
    convert_valid && convert_ready
  };
  assign arriving = {
    record_t'{kind: EVENT_REQUEST, data: PAYLOAD_W'(req_in)},
    command_record(cmd),
    record_t'{kind: EVENT_FILL, data: PAYLOAD_W'(fill_in)},
    record_t'{kind: EVENT_ACK, data: PAYLOAD_W'(ack_in)},
    record_t'{kind: EVENT_KILL, data: PAYLOAD_W'(convert_request)}
  };

  // Records in handshake order, the oldest first
  record_t [QUEUE-1:0]   queue;
  logic    [QUEUE_W-1:0] queued;

  always @(posedge clk) begin
    if (!rst_ni) begin
      queued <= '0;
    end else begin
      record_t [QUEUE-1:0] next_queue;
      logic [QUEUE_W-1:0] next_queued;
      next_queue  = queue;
      next_queued = queued;
      if (issued.valid && queued != '0) begin
        for (int unsigned n = 0; n < QUEUE - 1; n++) next_queue[n] = next_queue[n+1];
        next_queued = next_queued - 1'b1;
      end
      for (int unsigned s = 0; s < 5; s++) begin
        if (taken[s] && 32'(next_queued) < QUEUE) begin
          next_queue[next_queued] = arriving[s];
          next_queued = next_queued + 1'b1;
        end
      end
      queue  <= next_queue;
      queued <= next_queued;
    end
  end

  // Reset for one cycle, then hold every offered beat until taken. Records are otherwise free,
  // malformed ones included. The output unit and the configuration unit's commands are cut,
  // so conversions and commands are free as well, except that no conversion comes before the
  // sweep has ended, since the request FIFO is empty until then. The values that intake only
  // copies are narrowed, and fields that nothing reads are held at zero.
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
      assume (!convert_valid);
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
    assume (req_in.generation == '0 && req_in.seq_num == '0);
    assume (req_in.price < 16 && req_in.quantity < 16);
    assume (convert_request.generation == '0 && convert_request.seq_num == '0);
    assume (convert_request.price < 16 && convert_request.quantity < 16);
    assume (ack_in.reserved == '0 && fill_in.reserved == '0);
    assume (fill_in.quantity < 16 && fill_in.quantity > -16);
    assume (cmd.limit == '0 && cmd.value < 16);
  end

  // Properties
  logic               past_issued_valid = 1'b0;
  logic [INSTR_W-1:0] past_issued_instrument;

  always @(posedge clk) begin
    past_issued_valid      <= issued.valid && rst_ni;
    past_issued_instrument <= issued.instrument;
  end

  always_comb begin
    if (running) begin
      // 1. Intake issues every taken record once, in handshake order, decoded as specified
      if (issued.valid) begin
        assert (queued != '0);
        assert (same_event(issued, decode(queue[0])));
      end

      // 2. No event follows one of its instrument in the next cycle
      if (issued.valid && past_issued_valid) begin
        assert (issued.instrument != past_issued_instrument);
      end
    end
  end

  // Invariants that make the induction close: a stream is open only with a free entry, pending
  // entries keep a strict order, and the records held are the issued event's and then the
  // pending entries', oldest first
  always_comb begin
    if (running) begin
      if (ready[0]) assert (!(pending[ENTRY_REQUEST] && pending[ENTRY_REQUEST+1]));
      if (ready[1]) assert (!(pending[ENTRY_ACK] && pending[ENTRY_ACK+1]));
      if (ready[2]) assert (!(pending[ENTRY_FILL] && pending[ENTRY_FILL+1]));
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        for (int unsigned j = 0; j < ENTRIES; j++) begin
          if (i != j && pending[i] && pending[j]) begin
            assert (older[i][j] != older[j][i]);
            for (int unsigned k = 0; k < ENTRIES; k++) begin
              if (pending[k] && older[i][j] && older[j][k]) assert (older[i][k]);
            end
          end
        end
      end

      assert (32'(queued) == 32'(issued.valid) + $countones(pending));
      if (pending[ENTRY_COMMAND]) assert (intake_cmd.limit == '0);
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        record_t entry;
        if (i == ENTRY_CONVERT) begin
          entry = '{kind: EVENT_KILL, data: PAYLOAD_W'(intake_convert)};
        end else if (i < ENTRY_FILL) begin
          entry = '{kind: EVENT_ACK, data: PAYLOAD_W'(intake_ack[i-ENTRY_ACK])};
        end else if (i < ENTRY_COMMAND) begin
          entry = '{kind: EVENT_FILL, data: PAYLOAD_W'(intake_fill[i-ENTRY_FILL])};
        end else if (i == ENTRY_COMMAND) begin
          entry = command_record(intake_cmd);
        end else begin
          entry = '{kind: EVENT_REQUEST, data: PAYLOAD_W'(intake_req[i-ENTRY_REQUEST])};
        end
        for (int unsigned q = 0; q < QUEUE; q++) begin
          if (pending[i] && 32'(issued.valid) + $countones(older[i] & pending) == q) begin
            assert (queue[q] == entry);
          end
        end
      end
    end
  end

  // Reach four records taken in one cycle, and events issued in consecutive cycles
  always_comb begin
    if (running) begin
      cover ($countones(taken) >= 4);
      cover (issued.valid && past_issued_valid);
    end
  end

endmodule
