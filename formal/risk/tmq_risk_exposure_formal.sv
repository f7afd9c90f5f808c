// Exposure limit proof harness

module tmq_risk_exposure_formal
  import tmq_risk_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned REQUEST_DEPTH = 2,
    parameter int unsigned ACK_DEPTH = 2,
    parameter int unsigned FILL_DEPTH = 2,
    parameter int unsigned PB = 2,
    parameter int unsigned QB = 1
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
  localparam int unsigned SUM_W = POS_W + 3;

  // The gate's view of one side, as the specification updates it
  typedef struct packed {
    logic              live;
    flight_e           flight;
    logic [QTY_W-1:0]  live_quantity;
    logic [OPEN_W-1:0] open_quantity;
  } side_view_t;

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

  // Side updates of the specification
  function automatic side_view_t after_ack(side_view_t view, ack_status_e status);
    side_view_t next;
    next = view;
    if (view.flight == FLIGHT_NONE) return next;
    next.flight = FLIGHT_NONE;
    if (status == ACK_ACCEPTED && view.flight == FLIGHT_NEW) begin
      next.live = 1'b1;
      next.live_quantity = view.open_quantity[QTY_W-1:0];
    end else if (status == ACK_ACCEPTED && view.flight == FLIGHT_REPLACE) begin
      next.live = 1'b1;
      next.live_quantity = QTY_W'(view.open_quantity - OPEN_W'(view.live_quantity));
      next.open_quantity = view.open_quantity - OPEN_W'(view.live_quantity);
    end else if ((status == ACK_ACCEPTED && view.flight == FLIGHT_CANCEL) ||
                 (status == ACK_REJECT_UNKNOWN && view.flight != FLIGHT_NEW)) begin
      next.live = 1'b0;
      next.live_quantity = '0;
      next.open_quantity = '0;
    end else begin
      next.open_quantity = OPEN_W'(view.live_quantity);
    end
    return next;
  endfunction

  function automatic side_view_t after_fill(side_view_t view, logic [OPEN_W-1:0] amount);
    side_view_t next;
    next = view;
    next.live_quantity = (OPEN_W'(view.live_quantity) > amount) ?
        QTY_W'(OPEN_W'(view.live_quantity) - amount) : '0;
    next.open_quantity = (view.open_quantity > amount) ? view.open_quantity - amount : '0;
    return next;
  endfunction

  function automatic side_view_t after_pass(side_view_t view, req_t req);
    side_view_t next;
    next = view;
    if (req.kind == REQ_CANCEL) begin
      next.flight = FLIGHT_CANCEL;
    end else begin
      next.flight = (req.kind == REQ_NEW) ? FLIGHT_NEW : FLIGHT_REPLACE;
      next.open_quantity = view.open_quantity + OPEN_W'(req.quantity);
    end
    return next;
  endfunction

  localparam logic signed [POS_W:0] POSITION_MAX = {2'b00, {(POS_W - 1) {1'b1}}};
  localparam logic signed [POS_W:0] POSITION_MIN = {2'b11, {(POS_W - 1) {1'b0}}};

  // Add a fill to a position, stopping at the bounds
  function automatic logic [POS_W-1:0] add_position(logic [POS_W-1:0] position,
                                                    logic signed [QTY_W-1:0] delta);
    logic signed [POS_W:0] sum;
    sum = $signed({position[POS_W-1], position}) + (POS_W + 1)'(delta);
    if (sum > POSITION_MAX) return POSITION_MAX[POS_W-1:0];
    if (sum < POSITION_MIN) return POSITION_MIN[POS_W-1:0];
    return sum[POS_W-1:0];
  endfunction

  // Handshakes and decisions of this cycle
  logic req_take;
  logic ack_take;
  logic fill_take;
  logic cmd_take;
  logic passed;
  logic refused;

  assign req_take  = req_valid_in && req_ready;
  assign ack_take  = ack_valid_in && ack_ready;
  assign fill_take = fill_valid_in && fill_ready;
  assign cmd_take  = cmd_valid && cmd_ready;
  assign passed    = outcome.valid && outcome.kind == OUTCOME_PASS;
  assign refused   = outcome.valid && outcome.kind == OUTCOME_REJECT;

  // Shadow state. A request that has not been decided keeps a second view of its side, as if
  // it had passed, and its decision picks one.
  side_view_t  [      SLOTS-1:0]              view;
  side_view_t  [      SLOTS-1:0]              view_if_passed;
  logic        [      SLOTS-1:0]              undecided;
  logic        [      SLOTS-1:0]              breach;
  logic        [      SLOTS-1:0]              outstanding;
  logic        [      SLOTS-1:0]              exchange;
  logic        [INSTRUMENTS-1:0][  POS_W-1:0] position;
  logic        [INSTRUMENTS-1:0][LIMIT_W-1:0] long_limit;
  logic        [INSTRUMENTS-1:0][LIMIT_W-1:0] short_limit;

  side_view_t  [      SLOTS-1:0]              view_next;
  side_view_t  [      SLOTS-1:0]              view_if_passed_next;
  logic        [INSTRUMENTS-1:0][  POS_W-1:0] position_next;
  logic        [INSTRUMENTS-1:0][LIMIT_W-1:0] long_limit_next;
  logic        [INSTRUMENTS-1:0][LIMIT_W-1:0] short_limit_next;
  logic                                       request_breach;
  logic signed [      SUM_W-1:0]              exposure;
  logic signed [      SUM_W-1:0]              limit;

  // Apply this cycle's handshakes in issue order: ack, fill, command, request
  always_comb begin
    view_next = view;
    view_if_passed_next = view_if_passed;
    position_next = position;
    long_limit_next = long_limit;
    short_limit_next = short_limit;
    request_breach = 1'b0;
    exposure = '0;
    limit = '0;

    if (ack_take) begin
      view_next[ack_in.slot] = after_ack(view_next[ack_in.slot], ack_in.status);
      view_if_passed_next[ack_in.slot] = after_ack(view_if_passed_next[ack_in.slot], ack_in.status);
    end

    if (fill_take && 32'(fill_in.instrument) < INSTRUMENTS) begin
      logic signed [OPEN_W-1:0] delta;
      logic        [OPEN_W-1:0] amount;
      logic        [SLOT_W-1:0] slot;
      delta = OPEN_W'(fill_in.quantity);
      amount = (delta < 0) ? -delta : delta;
      slot = {fill_in.instrument, fill_in.side};
      view_next[slot] = after_fill(view_next[slot], amount);
      view_if_passed_next[slot] = after_fill(view_if_passed_next[slot], amount);
      position_next[fill_in.instrument] =
          add_position(position_next[fill_in.instrument], fill_in.quantity);
    end

    if (cmd_take) begin
      case (cmd.op)
        CMD_LIMIT: begin
          long_limit_next[cmd.instrument]  = cmd.limit.long_limit;
          short_limit_next[cmd.instrument] = cmd.limit.short_limit;
        end
        CMD_POSITION: position_next[cmd.instrument] = cmd.value[POS_W-1:0];
        CMD_RESET: begin
          view_next[{cmd.instrument, cmd.side}] = '0;
          view_if_passed_next[{cmd.instrument, cmd.side}] = '0;
        end
        default: ;
      endcase
    end

    if (req_take) begin
      view_if_passed_next[req_in.slot] = after_pass(view_next[req_in.slot], req_in);
      if (req_in.side == SIDE_BID) begin
        exposure = SUM_W'($signed(position_next[req_in.instrument])) +
            SUM_W'(view_next[req_in.slot].open_quantity) + SUM_W'(req_in.quantity);
        limit = SUM_W'(long_limit_next[req_in.instrument]);
      end else begin
        exposure = SUM_W'(view_next[req_in.slot].open_quantity) + SUM_W'(req_in.quantity) -
            SUM_W'($signed(position_next[req_in.instrument]));
        limit = SUM_W'(short_limit_next[req_in.instrument]);
      end
      request_breach = req_in.kind inside {REQ_NEW, REQ_REPLACE} && exposure > limit;
    end
  end

  always @(posedge clk) begin
    if (!rst_ni) begin
      view           <= '0;
      view_if_passed <= '0;
      undecided      <= '0;
      breach         <= '0;
      outstanding    <= '0;
      exchange       <= '0;
      position       <= '0;
      long_limit     <= '0;
      short_limit    <= '0;
    end else begin
      view           <= view_next;
      view_if_passed <= view_if_passed_next;
      position       <= position_next;
      long_limit     <= long_limit_next;
      short_limit    <= short_limit_next;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (req_take && 32'(req_in.slot) == s) begin
          undecided[s]   <= 1'b1;
          breach[s]      <= request_breach;
          outstanding[s] <= 1'b1;
        end
        if (passed && 32'(outcome.slot) == s) begin
          view[s]      <= view_if_passed_next[s];
          undecided[s] <= 1'b0;
          exchange[s]  <= 1'b1;
        end
        if (refused && 32'(outcome.slot) == s) begin
          undecided[s]   <= 1'b0;
          outstanding[s] <= 1'b0;
        end
        if (ack_take && 32'(ack_in.slot) == s) begin
          exchange[s]    <= 1'b0;
          outstanding[s] <= 1'b0;
        end
      end
    end
  end

  // Reset for one cycle, then hold every offered beat until taken. The source keeps one
  // request per slot until it is refused or order entry has acked it, and order entry acks each
  // passed request once and reports fills in any order. No conversion happens without the kill. Prices, quantities, limits,
  // command values and loaded positions are narrowed to keep the products and sums small, and
  // fields that nothing reads are held at zero. The kill stays off and only commands that move
  // the checked state or open the gate are sent, because the rest can only refuse requests.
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
    assume (cmd.op inside {CMD_LIMIT, CMD_POSITION, CMD_RESET, CMD_CREDIT});
    assume (cmd.op == CMD_POSITION || cmd.value < (1 << 20));
    assume (!kill_in);
    assume (!convert_valid);
    assume (cmd.limit.reference < (1 << (PB + 1)) && cmd.limit.collar < (1 << (PB + 1)));
    assume (cmd.limit.max_quantity < (1 << (QB + 1)));
    assume (cmd.limit.max_notional < (1 << (PB + QB + 1)));
    assume (req_in.generation == '0 && req_in.seq_num == '0);
    assume (ack_in.reserved == '0 && fill_in.reserved == '0);
    if (cmd_valid && cmd.op == CMD_LIMIT) begin
      assume (cmd.limit.long_limit < (1 << (QB + 2)) && cmd.limit.short_limit < (1 << (QB + 2)));
    end
    if (cmd_valid && cmd.op == CMD_POSITION) begin
      assume ($signed(cmd.value) < (1 << (QB + 1)) && $signed(cmd.value) > -(1 << (QB + 1)));
    end
    if (req_valid_in) begin
      assume (32'(req_in.instrument) < INSTRUMENTS);
      assume (req_in.slot == {req_in.instrument, req_in.side});
      assume (!outstanding[req_in.slot]);
      assume (req_in.price < (1 << PB));
      assume (req_in.quantity < (1 << QB));
    end
    if (ack_valid_in) begin
      assume (32'(ack_in.instrument) < INSTRUMENTS);
      assume (ack_in.slot == {ack_in.instrument, ack_in.side});
      assume (ack_in.reserved_low == '0);
      assume (exchange[ack_in.slot]);
    end
    if (fill_valid_in) begin
      assume (32'(fill_in.instrument) < INSTRUMENTS);
      assume (fill_in.quantity < (1 << QB) && fill_in.quantity > -(1 << QB));
    end
  end

  // Properties
  always_comb begin
    if (running && passed) begin
      // 1. No bid new or replace passes when position plus open buys after it exceed the long
      // limit, and no ask when open sells after it less the position exceed the short limit.
      // The FIFO proof shows that the request port carries exactly the passed requests.
      assert (32'(outcome.slot) < SLOTS);
      assert (undecided[outcome.slot]);
      assert (!breach[outcome.slot]);
    end
  end

  // Reach a bid passed exactly at its long limit, an ask at its short limit, and a LONG and a
  // SHORT reject
  logic [SLOTS-1:0] at_limit;

  always @(posedge clk) begin
    if (!rst_ni) begin
      at_limit <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (req_take && 32'(req_in.slot) == s) begin
          at_limit[s] <= req_in.kind inside {REQ_NEW, REQ_REPLACE} && exposure == limit &&
              limit != '0;
        end
      end
    end
  end

  always_comb begin
    if (running) begin
      cover (passed && outcome.side == SIDE_BID && at_limit[outcome.slot]);
      cover (passed && outcome.side == SIDE_ASK && at_limit[outcome.slot]);
      cover (refused && outcome.reason == REASON_LONG);
      cover (refused && outcome.reason == REASON_SHORT);
    end
  end

endmodule
