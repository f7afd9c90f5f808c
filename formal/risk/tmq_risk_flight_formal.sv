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

  logic     started;
  logic     req_ready;
  logic     req_valid;
  req_t     req_out;
  logic     ack_ready;
  logic     ack_valid;
  ack_t     ack_out;
  logic     fill_ready;
  logic     fill_valid;
  fill_t    fill_out;
  logic     init_done;
  logic     cmd_valid;
  logic     cmd_ready;
  cmd_t     cmd;
  logic     convert_valid;
  logic     convert_ready;
  req_t     convert_request;
  outcome_t outcome;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  tmq_risk_formal_dut u_dut (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_in),
      .req_ready_o    (req_ready),
      .req_i          (req_in),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready_in),
      .req_o          (req_out),
      .ack_valid_i    (ack_valid_in),
      .ack_ready_o    (ack_ready),
      .ack_i          (ack_in),
      .ack_valid_o    (ack_valid),
      .ack_ready_i    (ack_ready_in),
      .ack_o          (ack_out),
      .fill_valid_i   (fill_valid_in),
      .fill_ready_o   (fill_ready),
      .fill_i         (fill_in),
      .fill_valid_o   (fill_valid),
      .fill_ready_i   (fill_ready_in),
      .fill_o         (fill_out),
      .kill_i         (kill_in),
      .init_done_o    (init_done),
      .cmd_valid_o    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_o          (cmd),
      .convert_valid_o(convert_valid),
      .convert_ready_o(convert_ready),
      .convert_o      (convert_request),
      .outcome_o      (outcome)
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
