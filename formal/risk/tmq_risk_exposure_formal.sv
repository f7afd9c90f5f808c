// Exposure limit proof harness

module tmq_risk_exposure_formal
  import tmq_risk_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned REQUEST_DEPTH = 2,
    parameter int unsigned ACK_DEPTH = 2,
    parameter int unsigned FILL_DEPTH = 2,
    parameter int unsigned PB = 8,
    parameter int unsigned QB = 8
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

  localparam int unsigned SUM_W = POS_W + 3;
  localparam int unsigned ENTRIES = 8;
  localparam int unsigned ENTRY_CONVERT = 0;
  localparam int unsigned ENTRY_COMMAND = 5;
  localparam int unsigned STAGE_B = 2;

  logic                                                    started;
  logic                                                    req_ready;
  logic                                                    req_valid;
  req_t                                                    req_out;
  logic                                                    ack_ready;
  logic                                                    ack_valid;
  ack_t                                                    ack_out;
  logic                                                    fill_ready;
  logic                                                    fill_valid;
  fill_t                                                   fill_out;
  logic                                                    init_done;
  logic                                                    cmd_valid;
  logic                                                    cmd_ready;
  cmd_t                                                    cmd;
  logic                                                    convert_valid;
  logic                                                    convert_ready;
  req_t                                                    convert_request;
  outcome_t                                                outcome;
  event_t                                                  issued;

  // Entries, stages, rows and limits inside the gate
  logic                             [            7:0]      pending;
  logic                             [            7:0][7:0] older;
  tmq_risk_state_pkg::stage_event_t [            2:0]      stage;
  cmd_t                                                    intake_cmd;
  req_t                                                    intake_convert;
  row_t                             [INSTRUMENTS-1:0]      row;
  logic                                                    row_write;
  logic                             [            7:0]      row_write_index;
  row_t                                                    row_write_data;
  row_t                                                    commit_row;
  logic                                                    commit_pass;
  limit_t                           [INSTRUMENTS-1:0]      limit_row;
  logic                                                    state_sweep;
  logic                             [            7:0]      state_sweep_index;
  logic                                                    limits_sweep;
  logic                             [            7:0]      limits_sweep_index;

  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
  end

  tmq_risk_formal_dut u_dut (
      .clk                 (clk),
      .rst_ni              (rst_ni),
      .req_valid_i         (req_valid_in),
      .req_ready_o         (req_ready),
      .req_i               (req_in),
      .req_valid_o         (req_valid),
      .req_ready_i         (req_ready_in),
      .req_o               (req_out),
      .ack_valid_i         (ack_valid_in),
      .ack_ready_o         (ack_ready),
      .ack_i               (ack_in),
      .ack_valid_o         (ack_valid),
      .ack_ready_i         (ack_ready_in),
      .ack_o               (ack_out),
      .fill_valid_i        (fill_valid_in),
      .fill_ready_o        (fill_ready),
      .fill_i              (fill_in),
      .fill_valid_o        (fill_valid),
      .fill_ready_i        (fill_ready_in),
      .fill_o              (fill_out),
      .kill_i              (kill_in),
      .init_done_o         (init_done),
      .cmd_valid_o         (cmd_valid),
      .cmd_ready_o         (cmd_ready),
      .cmd_o               (cmd),
      .convert_valid_o     (convert_valid),
      .convert_ready_o     (convert_ready),
      .convert_o           (convert_request),
      .outcome_o           (outcome),
      .issued_o            (issued),
      .pending_o           (pending),
      .older_o             (older),
      .stage_o             (stage),
      .intake_cmd_o        (intake_cmd),
      .intake_convert_o    (intake_convert),
      .row_o               (row),
      .row_write_o         (row_write),
      .row_write_index_o   (row_write_index),
      .row_write_data_o    (row_write_data),
      .commit_row_o        (commit_row),
      .commit_pass_o       (commit_pass),
      .limit_row_o         (limit_row),
      .state_sweep_o       (state_sweep),
      .state_sweep_index_o (state_sweep_index),
      .limits_sweep_o      (limits_sweep),
      .limits_sweep_index_o(limits_sweep_index)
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
  function automatic side_state_t after_ack(side_state_t side, ack_status_e status);
    side_state_t next;
    next = side;
    if (side.flight == FLIGHT_NONE) return next;
    next.flight = FLIGHT_NONE;
    if (status == ACK_ACCEPTED && side.flight == FLIGHT_NEW) begin
      next.live = 1'b1;
      next.live_quantity = side.open_quantity[QTY_W-1:0];
      next.live_price = side.flight_price;
    end else if (status == ACK_ACCEPTED && side.flight == FLIGHT_REPLACE) begin
      next.live = 1'b1;
      next.live_quantity = QTY_W'(side.open_quantity - OPEN_W'(side.live_quantity));
      next.open_quantity = side.open_quantity - OPEN_W'(side.live_quantity);
      next.live_price = side.flight_price;
    end else if ((status == ACK_ACCEPTED && side.flight == FLIGHT_CANCEL) ||
                 (status == ACK_REJECT_UNKNOWN && side.flight != FLIGHT_NEW)) begin
      next.live = 1'b0;
      next.live_quantity = '0;
      next.open_quantity = '0;
    end else begin
      next.open_quantity = OPEN_W'(side.live_quantity);
    end
    return next;
  endfunction

  function automatic side_state_t after_fill(side_state_t side, logic [OPEN_W-1:0] amount);
    side_state_t next;
    next = side;
    next.live_quantity = (OPEN_W'(side.live_quantity) > amount) ?
        QTY_W'(OPEN_W'(side.live_quantity) - amount) : '0;
    next.open_quantity = (side.open_quantity > amount) ? side.open_quantity - amount : '0;
    return next;
  endfunction

  function automatic side_state_t after_pass(side_state_t side, req_kind_e kind,
                                             logic [QTY_W-1:0] quantity, logic [PRICE_W-1:0] price);
    side_state_t next;
    next = side;
    if (kind == REQ_CANCEL) begin
      next.flight = FLIGHT_CANCEL;
    end else begin
      next.flight = (kind == REQ_NEW) ? FLIGHT_NEW : FLIGHT_REPLACE;
      next.open_quantity = side.open_quantity + OPEN_W'(quantity);
      next.flight_price = price;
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

  // Compare two rows on every field that the specification defines. A price counts only while
  // the order it belongs to exists.
  function automatic logic same_row(row_t seen, row_t expected);
    logic same;
    same = seen.position == expected.position;
    for (int unsigned side = 0; side < 2; side++) begin
      same &= seen.sides[side].live == expected.sides[side].live;
      same &= seen.sides[side].flight == expected.sides[side].flight;
      same &= seen.sides[side].live_quantity == expected.sides[side].live_quantity;
      same &= seen.sides[side].open_quantity == expected.sides[side].open_quantity;
      if (expected.sides[side].live) begin
        same &= seen.sides[side].live_price == expected.sides[side].live_price;
      end
      if (expected.sides[side].flight inside {FLIGHT_NEW, FLIGHT_REPLACE}) begin
        same &= seen.sides[side].flight_price == expected.sides[side].flight_price;
      end
    end
    return same;
  endfunction

  // Shadow state, updated at the commit in issue order from the events that the gate decoded.
  // The limits of each request are those that its issue cycle saw, carried to the commit.
  tmq_risk_state_pkg::stage_event_t                                event_b;
  row_t                             [INSTRUMENTS-1:0]              shadow;
  logic                             [INSTRUMENTS-1:0][LIMIT_W-1:0] long_limit;
  logic                             [INSTRUMENTS-1:0][LIMIT_W-1:0] short_limit;
  logic                             [      STAGE_B:0][LIMIT_W-1:0] long_seen;
  logic                             [      STAGE_B:0][LIMIT_W-1:0] short_seen;
  row_t                                                            row_next;
  side_state_t                                                     own;

  assign event_b = stage[STAGE_B];
  assign own = shadow[event_b.instrument].sides[event_b.side];

  // Apply the event in commit B to its row
  always_comb begin
    row_next = shadow[event_b.instrument];
    if (event_b.valid && !event_b.malformed) begin
      unique case (event_b.kind)
        EVENT_REQUEST: begin
          if (commit_pass) begin
            row_next.sides[event_b.side] =
                after_pass(own, event_b.request, event_b.quantity, event_b.price);
          end
        end
        EVENT_ACK: row_next.sides[event_b.side] = after_ack(own, event_b.status);
        EVENT_FILL: begin
          row_next.sides[event_b.side] = after_fill(own, OPEN_W'(event_b.fill_size));
          row_next.position = add_position(row_next.position, event_b.fill_quantity);
        end
        EVENT_KILL: begin
          row_next.sides[event_b.side].flight = FLIGHT_NONE;
          row_next.sides[event_b.side].open_quantity = OPEN_W'(own.live_quantity);
        end
        default: begin
          if (event_b.op == CMD_POSITION) row_next.position = event_b.value[POS_W-1:0];
          if (event_b.op == CMD_RESET) row_next.sides[event_b.side] = '0;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_ni) begin
      shadow      <= '0;
      long_limit  <= '0;
      short_limit <= '0;
    end else begin
      if (event_b.valid && !event_b.malformed) begin
        shadow[event_b.instrument] <= row_next;
      end
      if (issued.valid && issued.kind == EVENT_COMMAND && issued.cmd.op == CMD_LIMIT) begin
        long_limit[issued.instrument]  <= issued.cmd.limit.long_limit;
        short_limit[issued.instrument] <= issued.cmd.limit.short_limit;
      end
    end
    long_seen  <= {long_seen[STAGE_B-1:0], long_limit[issued.instrument]};
    short_seen <= {short_seen[STAGE_B-1:0], short_limit[issued.instrument]};
  end

  // Reset for one cycle, then hold every offered beat until taken. Requests, acks, fills and the
  // kill are otherwise free, malformed records and acks of sides with nothing in flight
  // included, and commands name a configured instrument as the configuration unit lets through.
  // The output unit is cut, so kill conversions are free too, but come after the sweep and name
  // a configured instrument and its slot, as every request that passed does.
  // Prices, quantities, limits and loaded positions are narrowed to keep the sums small, and
  // fields that nothing reads are held at zero.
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
    if (convert_valid) begin
      assume (init_done);
      assume (32'(convert_request.instrument) < INSTRUMENTS);
      assume (convert_request.slot == {convert_request.instrument, convert_request.side});
    end
    assume (cmd.op == CMD_POSITION || cmd.value < (1 << 20));
    assume (cmd.limit.reference < (1 << PB) && cmd.limit.collar < (1 << PB));
    assume (cmd.limit.max_quantity < (1 << QB));
    assume (cmd.limit.max_notional < (1 << (PB + QB)));
    assume (cmd.limit.long_limit < (1 << (QB + 2)) && cmd.limit.short_limit < (1 << (QB + 2)));
    if (cmd.op == CMD_POSITION) begin
      assume ($signed(cmd.value) < (1 << (QB + 1)) && $signed(cmd.value) > -(1 << (QB + 1)));
    end
    assume (req_in.generation == '0 && req_in.seq_num == '0);
    assume (req_in.price < (1 << PB) && req_in.quantity < (1 << QB));
    assume (ack_in.reserved == '0 && fill_in.reserved == '0);
    assume (fill_in.quantity < (1 << QB) && fill_in.quantity > -(1 << QB));
  end

  // Properties
  logic signed [SUM_W-1:0] exposure;
  logic signed [SUM_W-1:0] limit;
  logic                    opens;

  always_comb begin
    opens = event_b.valid && event_b.kind == EVENT_REQUEST && !event_b.malformed &&
        event_b.request inside {REQ_NEW, REQ_REPLACE};
    if (event_b.side == SIDE_BID) begin
      exposure = SUM_W'($signed(shadow[event_b.instrument].position)) + SUM_W'(own.open_quantity) +
          SUM_W'(event_b.quantity);
      limit = SUM_W'(long_seen[STAGE_B]);
    end else begin
      exposure = SUM_W'(own.open_quantity) + SUM_W'(event_b.quantity) -
          SUM_W'($signed(shadow[event_b.instrument].position));
      limit = SUM_W'(short_seen[STAGE_B]);
    end
  end

  always_comb begin
    if (running && opens && commit_pass) begin
      // 1. No bid new or replace passes when position plus open buys after it exceed the long
      // limit, and no ask when open sells after it less the position exceed the short limit.
      // The FIFO proof shows that the request port carries exactly the passed requests.
      assert (exposure <= limit);
    end
  end

  // Invariants that make the induction close: the gate's rows and limit records are the
  // shadow's, before and after the sweep, the row in commit B is its instrument's, and events
  // enter only after the sweep, one at a time and in range
  always_comb begin
    if (running) begin
      assert (init_done == (!state_sweep && !limits_sweep));
      if (!init_done) begin
        assert (pending == '0 && !issued.valid);
        for (int unsigned n = 0; n <= STAGE_B; n++) assert (!stage[n].valid);
        for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
          assert (shadow[i] == '0 && long_limit[i] == '0 && short_limit[i] == '0);
        end
      end

      if (state_sweep) begin
        assert (row_write && row_write_index == state_sweep_index && row_write_data == '0);
      end
      for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
        row_t current;
        current = row[i];
        if (row_write && 32'(row_write_index) == i) current = row_write_data;
        if (!state_sweep) begin
          assert (same_row(current, shadow[i]));
        end else if (i < 32'(state_sweep_index)) begin
          assert (current == '0);
        end
        if (!limits_sweep) begin
          assert (limit_row[i].long_limit == long_limit[i]);
          assert (limit_row[i].short_limit == short_limit[i]);
        end else if (i < 32'(limits_sweep_index)) begin
          assert (limit_row[i] == '0);
        end
      end
      if (event_b.valid && event_b.reads) begin
        assert (32'(event_b.instrument) < INSTRUMENTS);
        assert (same_row(commit_row, shadow[event_b.instrument]));
      end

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
      if (pending[ENTRY_COMMAND]) assert (32'(intake_cmd.instrument) < INSTRUMENTS);
      if (pending[ENTRY_CONVERT]) begin
        assert (32'(intake_convert.instrument) < INSTRUMENTS);
        assert (intake_convert.slot == {intake_convert.instrument, intake_convert.side});
      end
      if (issued.valid && !issued.malformed) assert (32'(issued.instrument) < INSTRUMENTS);
      for (int unsigned n = 0; n <= STAGE_B; n++) begin
        if (stage[n].valid && !stage[n].malformed) begin
          assert (32'(stage[n].instrument) < INSTRUMENTS);
        end
      end
    end
  end

  // Reach a bid passed exactly at its long limit, an ask at its short limit, and a LONG and a
  // SHORT reject
  always_comb begin
    if (running) begin
      cover (opens && commit_pass && event_b.side == SIDE_BID && exposure == limit && limit != 0);
      cover (opens && commit_pass && event_b.side == SIDE_ASK && exposure == limit && limit != 0);
      cover (outcome.valid && outcome.kind == OUTCOME_REJECT && outcome.reason == REASON_LONG);
      cover (outcome.valid && outcome.kind == OUTCOME_REJECT && outcome.reason == REASON_SHORT);
    end
  end

endmodule
