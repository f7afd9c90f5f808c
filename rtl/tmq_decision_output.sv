// Request queues and request port

module tmq_decision_output
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type req_t = tmq_pkg::req_t,
    localparam int unsigned DQ_W = $clog2(DIRECT_DEPTH),
    localparam int unsigned RQ_W = $clog2(RELEASE_DEPTH)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic kill_i,

    input logic [1:0] direct_push_i,
    input req_t [1:0] direct_req_i,
    input logic [1:0] release_push_i,
    input req_t [1:0] release_req_i,

    output logic [DQ_W:0] direct_count_o,
    output logic          slack_o,
    output logic          guard_o,
    output logic [RQ_W:0] release_count_o,

    output side_mark_t withdraw_o,
    output side_mark_t sent_o,
    output logic       empty_o,

    output logic req_valid_o,
    input  logic req_ready_i,
    output req_t req_o
);

  localparam int unsigned GUARD_CYCLES = 16;
  localparam int unsigned STAMP_W = $clog2(GUARD_CYCLES);

  typedef struct packed {
    req_t request;
    logic fresh;
  } direct_entry_t;

  typedef struct packed {
    req_t               request;
    logic [STAMP_W-1:0] stamp;
    logic               aged;
  } release_entry_t;

  direct_entry_t  [ DIRECT_DEPTH-1:0] direct_q;
  logic           [         DQ_W-1:0] direct_head_q;
  logic           [           DQ_W:0] direct_count_q;

  release_entry_t [RELEASE_DEPTH-1:0] release_q;
  logic           [         RQ_W-1:0] release_head_q;
  logic           [           RQ_W:0] release_count_q;

  logic           [      STAMP_W-1:0] stamp_q;

  logic                               port_valid_q;
  req_t                               port_q;

  req_t                               direct_head;
  req_t                               release_head;
  logic                               direct_present;
  logic                               release_present;
  logic                               direct_quote_killed;
  logic                               direct_ready;
  logic                               slack;
  logic                               take_release;
  logic                               can_load;
  logic                               load_direct;
  logic                               load_release;
  logic                               withdraw;
  logic                               pop_direct;
  logic                               handshake;

  // Read the queue heads
  assign direct_present = direct_count_q != '0;
  assign release_present = release_count_q != '0;
  assign direct_head = direct_q[direct_head_q].request;
  assign release_head = release_q[release_head_q].request;

  // Withdraw a quote at the head under the kill
  assign direct_quote_killed = direct_present && kill_i && direct_head.kind != REQ_CANCEL;
  assign withdraw = direct_quote_killed;
  assign direct_ready = direct_present && !direct_quote_killed;

  // Give the beat to a release only if the direct queue still makes its deadline
  assign slack = (direct_count_q == '0)
              || (direct_count_q == (DQ_W + 1)'(1) && direct_q[direct_head_q].fresh);
  assign take_release = release_present && (slack || !direct_ready);

  assign handshake = port_valid_q && req_ready_i;
  assign can_load = !port_valid_q || req_ready_i;
  assign load_release = can_load && take_release;
  assign load_direct = can_load && direct_ready && !take_release;
  assign pop_direct = load_direct || withdraw;

  // Report the budget terms, assuming the port is ready
  assign direct_count_o = direct_count_q;
  assign slack_o = slack;
  assign guard_o         = release_present
                        && (release_q[release_head_q].aged
                            || release_q[release_head_q].stamp == stamp_q);
  assign release_count_o = release_count_q;

  // Push and pop the direct queue
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      direct_q       <= '0;
      direct_head_q  <= '0;
      direct_count_q <= '0;
    end else begin
      logic [DQ_W-1:0] tail;
      logic [  DQ_W:0] count;

      for (int unsigned entry = 0; entry < DIRECT_DEPTH; entry++) begin
        direct_q[entry].fresh <= 1'b0;
      end
      count = direct_count_q;
      if (pop_direct) begin
        count = count - 1'b1;
      end
      tail = DQ_W'(direct_head_q + DQ_W'(direct_count_q));
      for (int unsigned push = 0; push < 2; push++) begin
        if (direct_push_i[push]) begin
          direct_q[tail] <= '{request: direct_req_i[push], fresh: 1'b1};
          tail  = DQ_W'(tail + 1'b1);
          count = count + 1'b1;
        end
      end
      if (pop_direct) begin
        direct_head_q <= DQ_W'(direct_head_q + 1'b1);
      end
      direct_count_q <= count;
    end
  end

  // Push and pop the release queue, oldest first
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q       <= '0;
      release_head_q  <= '0;
      release_count_q <= '0;
      stamp_q         <= '0;
    end else begin
      logic [RQ_W-1:0] tail;
      logic [  RQ_W:0] count;

      stamp_q <= stamp_q + STAMP_W'(1);
      for (int unsigned entry = 0; entry < RELEASE_DEPTH; entry++) begin
        if (release_q[entry].stamp == stamp_q) begin
          release_q[entry].aged <= 1'b1;
        end
      end
      count = release_count_q;
      if (load_release) begin
        count = count - 1'b1;
      end
      tail = RQ_W'(release_head_q + RQ_W'(release_count_q));
      for (int unsigned push = 0; push < 2; push++) begin
        if (release_push_i[push]) begin
          release_q[tail] <= '{request: release_req_i[push], stamp: stamp_q, aged: 1'b0};
          tail  = RQ_W'(tail + 1'b1);
          count = count + 1'b1;
        end
      end
      if (load_release) begin
        release_head_q <= RQ_W'(release_head_q + 1'b1);
      end
      release_count_q <= count;
    end
  end

  // Load the output register
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      port_q       <= '0;
    end else begin
      if (load_direct || load_release) begin
        port_valid_q <= 1'b1;
        port_q       <= load_release ? release_head : direct_head;
      end else if (handshake) begin
        port_valid_q <= 1'b0;
      end
    end
  end

  assign req_valid_o = port_valid_q;
  assign req_o       = port_q;
  assign withdraw_o  = '{valid: withdraw, index: {direct_head.instrument, direct_head.side}};
  assign sent_o      = '{valid: handshake, index: {port_q.instrument, port_q.side}};
  assign empty_o     = !direct_present && !release_present && !port_valid_q;

  // Check the port stream rules
  assert property (@(posedge clk) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("tmq_decision_output: request changed or dropped before its handshake");

  // Check the queue bounds
  assert property (@(posedge clk) disable iff (!rst_ni) direct_count_q <= (DQ_W + 1)'(3))
  else $error("tmq_decision_output: direct queue beyond the output budget");

  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(release_count_q) + 32'(release_push_i[0]) + 32'(release_push_i[1])
      <= RELEASE_DEPTH + 32'(load_release))
  else $error("tmq_decision_output: release queue overflow");

  assert property (@(posedge clk) disable iff (!rst_ni)
    release_present |-> release_head.kind == REQ_CANCEL)
  else $error("tmq_decision_output: quote in the release queue");

  // Check that every request names its own side as its slot
  assert property (@(posedge clk) disable iff (!rst_ni)
    req_valid_o |-> req_o.slot == SLOT_W'({req_o.instrument, req_o.side}))
  else $error("tmq_decision_output: request slot differs from its side");

  assert property (@(posedge clk) disable iff (!rst_ni)
    req_valid_o |-> 32'(req_o.instrument) < CFG.instruments)
  else $error("tmq_decision_output: request for an instrument outside the engine");

  // Check that the queues and the port hold at most one request of each side
  logic [DIRECT_DEPTH+RELEASE_DEPTH:0]                   check_held;
  logic [DIRECT_DEPTH+RELEASE_DEPTH:0][SIDE_INDEX_W-1:0] check_side;
  logic                                                  check_twice;

  always_comb begin
    for (int unsigned entry = 0; entry < DIRECT_DEPTH; entry++) begin
      logic [DQ_W-1:0] position;
      position = DQ_W'(direct_head_q + DQ_W'(entry));
      check_held[entry] = entry < 32'(direct_count_q);
      check_side[entry] = {direct_q[position].request.instrument, direct_q[position].request.side};
    end
    for (int unsigned entry = 0; entry < RELEASE_DEPTH; entry++) begin
      logic [RQ_W-1:0] position;
      position = RQ_W'(release_head_q + RQ_W'(entry));
      check_held[DIRECT_DEPTH+entry] = entry < 32'(release_count_q);
      check_side[DIRECT_DEPTH+entry] = {
        release_q[position].request.instrument, release_q[position].request.side
      };
    end
    check_held[DIRECT_DEPTH+RELEASE_DEPTH] = port_valid_q;
    check_side[DIRECT_DEPTH+RELEASE_DEPTH] = {port_q.instrument, port_q.side};
    check_twice = 1'b0;
    for (int unsigned first = 0; first <= DIRECT_DEPTH + RELEASE_DEPTH; first++) begin
      for (int unsigned second = first + 1; second <= DIRECT_DEPTH + RELEASE_DEPTH; second++) begin
        if (check_held[first] && check_held[second] && check_side[first] == check_side[second]) begin
          check_twice = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) !check_twice)
  else $error("tmq_decision_output: two requests of one side waiting at once");

  // Check that no quote enters the port register under the kill
  assert property (@(posedge clk) disable iff (!rst_ni)
    kill_i && load_direct |-> direct_head.kind == REQ_CANCEL)
  else $error("tmq_decision_output: quote loaded while killed");

endmodule
