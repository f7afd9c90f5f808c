// Send queues and request port

module tmq_decision_output
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type req_t = tmq_pkg::req_t,
    localparam int unsigned SLOTS = CFG.slots,
    localparam int unsigned SI_W = $clog2(CFG.slots)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic kill_i,

    input slot_t [SLOTS-1:0] slots_i,

    input logic [1:0]           direct_push_i,
    input logic [1:0][SI_W-1:0] direct_slot_i,
    input logic [1:0]           release_push_i,
    input logic [1:0][SI_W-1:0] release_slot_i,

    output logic [   2:0] direct_count_o,
    output logic          slack_o,
    output logic          guard_o,
    output logic [SI_W:0] release_count_o,

    output logic                      load_o,
    output logic [SI_W-1:0]           load_slot_o,
    output logic                      sent_o,
    output logic [SI_W-1:0]           sent_slot_o,
    output logic [     1:0]           void_o,
    output logic [     1:0][SI_W-1:0] void_slot_o,

    output logic                    refresh_clear_o,
    output logic [SIDE_INDEX_W-1:0] refresh_index_o,

    output logic req_valid_o,
    input  logic req_ready_i,
    output req_t req_o
);

  localparam int unsigned DIRECT_DEPTH = 4;
  localparam int unsigned GUARD_CYCLES = 16;
  localparam int unsigned STAMP_W = $clog2(GUARD_CYCLES);
  localparam int unsigned RQ_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  typedef struct packed {
    logic [SI_W-1:0] slot;
    logic            fresh;
  } direct_entry_t;

  typedef struct packed {
    logic [SI_W-1:0]    slot;
    logic [STAMP_W-1:0] stamp;
    logic               aged;
  } release_entry_t;

  direct_entry_t  [DIRECT_DEPTH-1:0] direct_q;
  logic           [             1:0] direct_head_q;
  logic           [             2:0] direct_count_q;

  release_entry_t [       SLOTS-1:0] release_q;
  logic           [        RQ_W-1:0] release_head_q;
  logic           [          SI_W:0] release_count_q;

  logic           [     STAMP_W-1:0] stamp_q;

  logic                              port_valid_q;
  logic           [        SI_W-1:0] port_slot_q;
  logic                              port_refresh_q;
  req_t                              port_q;

  logic                              refresh_clear_q;
  logic           [SIDE_INDEX_W-1:0] refresh_index_q;

  logic           [        SI_W-1:0] direct_slot;
  logic           [        SI_W-1:0] release_slot;
  // verilator lint_off UNUSEDSIGNAL
  // The heads and the loaded slot are read only for their request and status fields.
  slot_t                             direct_head;
  slot_t                             release_head;
  logic                              direct_present;
  logic                              release_present;
  logic                              direct_void;
  logic                              release_void;
  logic                              direct_ready;
  logic                              release_ready;
  logic                              slack;
  logic                              take_release;
  logic                              can_load;
  logic                              load_direct;
  logic                              load_release;
  logic                              pop_direct;
  logic                              pop_release;
  logic                              handshake;
  slot_t                             load_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic           [        SI_W-1:0] load_slot;

  // Read the queue heads
  assign direct_present = direct_count_q != '0;
  assign release_present = release_count_q != '0;
  assign direct_slot = direct_q[direct_head_q].slot;
  assign release_slot = release_q[release_head_q].slot;
  assign direct_head = slots_i[direct_slot];
  assign release_head = slots_i[release_slot];

  // Pop voided heads without a beat, and hold a quote under the kill for its withdrawal
  assign direct_void = direct_present && direct_head.status == SLOT_VOID;
  assign release_void = release_present && release_head.status == SLOT_VOID;
  assign direct_ready = direct_present && !direct_void
                     && !(kill_i && direct_head.request.kind != REQ_CANCEL);
  assign release_ready = release_present && !release_void
                      && !(kill_i && release_head.request.kind != REQ_CANCEL);

  // Give the beat to a release only if the direct queue still makes its deadline
  assign slack = (direct_count_q == 3'd0)
              || (direct_count_q == 3'd1 && direct_q[direct_head_q].fresh);
  assign take_release = release_ready && (slack || !direct_ready);

  assign handshake = port_valid_q && req_ready_i;
  assign can_load = !port_valid_q || req_ready_i;
  assign load_release = can_load && take_release;
  assign load_direct = can_load && direct_ready && !take_release;
  assign pop_direct = load_direct || direct_void;
  assign pop_release = load_release || release_void;
  assign load_slot = load_release ? release_slot : direct_slot;
  assign load_entry = load_release ? release_head : direct_head;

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
      logic [1:0] tail;
      logic [2:0] count;

      for (int unsigned entry = 0; entry < DIRECT_DEPTH; entry++) begin
        direct_q[entry].fresh <= 1'b0;
      end
      count = direct_count_q;
      if (pop_direct) begin
        count = count - 3'd1;
      end
      tail = direct_head_q + direct_count_q[1:0];
      for (int unsigned push = 0; push < 2; push++) begin
        if (direct_push_i[push]) begin
          direct_q[tail] <= '{slot: direct_slot_i[push], fresh: 1'b1};
          tail  = tail + 2'd1;
          count = count + 3'd1;
        end
      end
      if (pop_direct) begin
        direct_head_q <= direct_head_q + 2'd1;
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
      logic [  SI_W:0] count;

      stamp_q <= stamp_q + STAMP_W'(1);
      for (int unsigned entry = 0; entry < SLOTS; entry++) begin
        if (release_q[entry].stamp == stamp_q) begin
          release_q[entry].aged <= 1'b1;
        end
      end
      count = release_count_q;
      if (pop_release) begin
        count = count - 1'b1;
      end
      tail = RQ_W'(release_head_q + RQ_W'(release_count_q));
      for (int unsigned push = 0; push < 2; push++) begin
        if (release_push_i[push]) begin
          release_q[tail] <= '{slot: release_slot_i[push], stamp: stamp_q, aged: 1'b0};
          tail  = RQ_W'(tail + 1'b1);
          count = count + 1'b1;
        end
      end
      if (pop_release) begin
        release_head_q <= RQ_W'(release_head_q + 1'b1);
      end
      release_count_q <= count;
    end
  end

  // Load the output register
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q    <= 1'b0;
      port_slot_q     <= '0;
      port_refresh_q  <= 1'b0;
      port_q          <= '0;
      refresh_clear_q <= 1'b0;
      refresh_index_q <= '0;
    end else begin
      refresh_clear_q <= handshake && port_refresh_q;
      refresh_index_q <= {port_q.instrument, port_q.side};
      if (load_direct || load_release) begin
        port_valid_q      <= 1'b1;
        port_slot_q       <= load_slot;
        port_refresh_q    <= load_entry.request.released && load_entry.request.kind != REQ_CANCEL;
        port_q.kind       <= load_entry.request.kind;
        port_q.side       <= load_entry.side;
        port_q.slot       <= SLOT_W'(load_slot);
        port_q.instrument <= load_entry.instrument;
        port_q.generation <= load_entry.request.generation;
        port_q.seq_num    <= load_entry.request.seq_num;
        port_q.price      <= load_entry.request.quote.price;
        port_q.quantity   <= load_entry.request.quote.quantity;
      end else if (handshake) begin
        port_valid_q <= 1'b0;
      end
    end
  end

  assign req_valid_o     = port_valid_q;
  assign req_o           = port_q;
  assign load_o          = load_direct || load_release;
  assign load_slot_o     = load_slot;
  assign sent_o          = handshake;
  assign sent_slot_o     = port_slot_q;
  assign void_o          = {release_void, direct_void};
  assign void_slot_o     = {release_slot, direct_slot};
  assign refresh_clear_o = refresh_clear_q;
  assign refresh_index_o = refresh_index_q;

  // Check the port stream rules
  assert property (@(posedge clk) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("tmq_decision_output: request changed or dropped before its handshake");

  // Check the queue bounds
  assert property (@(posedge clk) disable iff (!rst_ni) direct_count_q <= 3'd3)
  else $error("tmq_decision_output: direct queue beyond the output budget");

  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(release_count_q) + 32'(release_push_i[0]) + 32'(release_push_i[1]) <= SLOTS + 32'(pop_release))
  else $error("tmq_decision_output: release queue overflow");

  assert property (@(posedge clk) disable iff (!rst_ni)
    direct_present |-> direct_head.busy && (direct_head.status inside {SLOT_QUEUED, SLOT_VOID}))
  else $error("tmq_decision_output: direct queue entry without a queued slot");

  assert property (@(posedge clk) disable iff (!rst_ni)
    release_present |-> release_head.busy && (release_head.status inside {SLOT_QUEUED, SLOT_VOID}))
  else $error("tmq_decision_output: release queue entry without a queued slot");

  // Check that no quote enters the port register under the kill
  assert property (@(posedge clk) disable iff (!rst_ni)
    kill_i && load_o |-> load_entry.request.kind == REQ_CANCEL)
  else $error("tmq_decision_output: quote loaded while killed");

endmodule
