// Risk gate event intake

module tmq_risk_intake
  import tmq_risk_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type req_t = tmq_risk_pkg::req_t,
    parameter type ack_t = tmq_risk_pkg::ack_t,
    parameter type fill_t = tmq_risk_pkg::fill_t
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,

    input  logic ack_valid_i,
    output logic ack_ready_o,
    input  ack_t ack_i,

    input  logic  fill_valid_i,
    output logic  fill_ready_o,
    input  fill_t fill_i,

    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    input  cmd_t cmd_i,

    input  logic convert_valid_i,
    output logic convert_ready_o,
    input  req_t convert_i,

    input logic       init_done_i,
    input logic [1:0] request_free_i,
    input logic [1:0] ack_free_i,
    input logic       fill_free_i,

    output event_t event_o
);

  // Pending entries, numbered so that a lower rank wins a tie of one handshake cycle
  localparam int unsigned ENTRIES = 8;
  localparam int unsigned ENTRY_CONVERT = 0;
  localparam int unsigned ENTRY_ACK = 1;
  localparam int unsigned ENTRY_FILL = 3;
  localparam int unsigned ENTRY_COMMAND = 5;
  localparam int unsigned ENTRY_REQUEST = 6;
  localparam int unsigned RANK_W = 3;
  localparam logic [ENTRIES-1:0][RANK_W-1:0] RANK = {
    3'd4, 3'd4, 3'd3, 3'd2, 3'd2, 3'd1, 3'd1, 3'd0
  };

  // Credit counters
  localparam int unsigned REQUEST_CREDITS = CFG.request_depth;
  localparam int unsigned ACK_CREDITS = CFG.request_depth + CFG.ack_depth;
  localparam int unsigned FILL_CREDITS = CFG.fill_depth;
  localparam int unsigned REQUEST_CREDIT_W = $clog2(REQUEST_CREDITS + 1);
  localparam int unsigned ACK_CREDIT_W = $clog2(ACK_CREDITS + 1);
  localparam int unsigned FILL_CREDIT_W = $clog2(FILL_CREDITS + 1);

  // Handshakes
  logic                                       req_take;
  logic                                       ack_take;
  logic                                       fill_take;
  logic                                       cmd_take;
  logic                                       convert_take;
  logic                                       req_ready_q;
  logic                                       ack_ready_q;
  logic                                       fill_ready_q;
  logic                                       req_ready_d;
  logic                                       ack_ready_d;
  logic                                       fill_ready_d;

  // Credit
  logic   [REQUEST_CREDIT_W-1:0]              request_credit_q;
  logic   [REQUEST_CREDIT_W-1:0]              request_credit_d;
  logic   [    ACK_CREDIT_W-1:0]              ack_credit_q;
  logic   [    ACK_CREDIT_W-1:0]              ack_credit_d;
  logic   [   FILL_CREDIT_W-1:0]              fill_credit_q;
  logic   [   FILL_CREDIT_W-1:0]              fill_credit_d;

  // Entries and their arrival order
  req_t   [                 1:0]              req_entry;
  ack_t   [                 1:0]              ack_entry;
  fill_t  [                 1:0]              fill_entry;
  cmd_t                                       cmd_entry;
  req_t                                       convert_entry;
  logic   [         ENTRIES-1:0]              allocate;
  logic   [         ENTRIES-1:0]              pending_q;
  logic   [         ENTRIES-1:0]              pending_d;
  logic   [         ENTRIES-1:0][ENTRIES-1:0] older_q;
  logic   [         ENTRIES-1:0][ENTRIES-1:0] older_d;

  // Issue
  event_t [         ENTRIES-1:0]              decoded;
  logic   [         ENTRIES-1:0]              oldest;
  logic   [         ENTRIES-1:0]              issue;
  logic   [         INSTR_W-1:0]              oldest_instrument;
  logic                                       any_pending;
  logic                                       interlock;
  event_t                                     event_d;
  event_t                                     event_q;

  // Instrument range and slot checks
  function automatic logic instrument_bad(logic [INSTR_W-1:0] instrument);
    return 32'(instrument) >= CFG.instruments;
  endfunction

  function automatic logic slot_bad(logic [SLOT_W-1:0] slot, logic [INSTR_W-1:0] instrument,
                                    side_e side);
    return slot != {instrument, side};
  endfunction

  // Decode a request or a kill conversion
  // A conversion carries a request that passed every check, so it is never malformed.
  function automatic event_t request_event(req_t request, logic converted);
    event_t decode;
    decode = '0;
    decode.valid = 1'b1;
    decode.kind = converted ? EVENT_KILL : EVENT_REQUEST;
    decode.malformed = !converted && (req_kind_e'(request.kind) == REQ_NONE ||
                                      slot_bad(request.slot, request.instrument, request.side) ||
                                      instrument_bad(request.instrument));
    decode.instrument = request.instrument;
    decode.side = side_e'(request.side);
    decode.slot = request.slot;
    decode.request = req_kind_e'(request.kind);
    decode.price = request.price;
    decode.quantity = request.quantity;
    decode.payload = PAYLOAD_W'(request);
    return decode;
  endfunction

  // Decode an ack from order entry
  function automatic event_t ack_event(ack_t ack);
    event_t decode;
    decode = '0;
    decode.valid = 1'b1;
    decode.kind = EVENT_ACK;
    decode.malformed = slot_bad(ack.slot, ack.instrument, ack.side) ||
        instrument_bad(ack.instrument);
    decode.instrument = ack.instrument;
    decode.side = side_e'(ack.side);
    decode.slot = ack.slot;
    decode.status = ack_status_e'(ack.status);
    decode.payload = PAYLOAD_W'(ack);
    return decode;
  endfunction

  // Decode a fill
  function automatic event_t fill_event(fill_t fill);
    event_t decode;
    decode               = '0;
    decode.valid         = 1'b1;
    decode.kind          = EVENT_FILL;
    decode.malformed     = instrument_bad(fill.instrument);
    decode.instrument    = fill.instrument;
    decode.side          = side_e'(fill.side);
    decode.slot          = {fill.instrument, fill.side};
    decode.fill_quantity = fill.quantity;
    decode.payload       = PAYLOAD_W'(fill);
    return decode;
  endfunction

  // Decode a register command
  function automatic event_t command_event(cmd_t command);
    event_t decode;
    decode            = '0;
    decode.valid      = 1'b1;
    decode.kind       = EVENT_COMMAND;
    decode.instrument = command.instrument;
    decode.side       = command.side;
    decode.slot       = {command.instrument, command.side};
    decode.cmd        = command;
    return decode;
  endfunction

  // Take beats
  assign req_ready_o     = req_ready_q;
  assign ack_ready_o     = ack_ready_q;
  assign fill_ready_o    = fill_ready_q;
  assign cmd_ready_o     = init_done_i && !pending_q[ENTRY_COMMAND];
  assign convert_ready_o = !pending_q[ENTRY_CONVERT];

  assign req_take        = req_valid_i && req_ready_o;
  assign ack_take        = ack_valid_i && ack_ready_o;
  assign fill_take       = fill_valid_i && fill_ready_o;
  assign cmd_take        = cmd_valid_i && cmd_ready_o;
  assign convert_take    = convert_valid_i && convert_ready_o;

  // Place each beat in a free entry of its stream
  // A registered ready is only raised with a free entry, so no entry is freed and refilled
  // in one cycle.
  always_comb begin
    allocate                  = '0;
    allocate[ENTRY_CONVERT]   = convert_take;
    allocate[ENTRY_COMMAND]   = cmd_take;
    allocate[ENTRY_ACK]       = ack_take && !pending_q[ENTRY_ACK];
    allocate[ENTRY_ACK+1]     = ack_take && pending_q[ENTRY_ACK];
    allocate[ENTRY_FILL]      = fill_take && !pending_q[ENTRY_FILL];
    allocate[ENTRY_FILL+1]    = fill_take && pending_q[ENTRY_FILL];
    allocate[ENTRY_REQUEST]   = req_take && !pending_q[ENTRY_REQUEST];
    allocate[ENTRY_REQUEST+1] = req_take && pending_q[ENTRY_REQUEST];
  end

  // Store the beats
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < 2; i++) begin
      if (allocate[ENTRY_REQUEST+i]) begin
        req_entry[i] <= req_i;
      end
      if (allocate[ENTRY_ACK+i]) begin
        ack_entry[i] <= ack_i;
      end
      if (allocate[ENTRY_FILL+i]) begin
        fill_entry[i] <= fill_i;
      end
    end
    if (allocate[ENTRY_COMMAND]) begin
      cmd_entry <= cmd_i;
    end
    if (allocate[ENTRY_CONVERT]) begin
      convert_entry <= convert_i;
    end
  end

  // Record arrival order
  // older_q[i][j] is set when entry j was taken before entry i, or in the same cycle with a
  // lower rank. A new entry clears its column, so stale bits of a freed entry never count.
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      for (int unsigned j = 0; j < ENTRIES; j++) begin
        if (i == j) begin
          older_d[i][j] = 1'b0;
        end else if (allocate[i]) begin
          older_d[i][j] = pending_q[j] || (allocate[j] && RANK[j] < RANK[i]);
        end else if (allocate[j]) begin
          older_d[i][j] = 1'b0;
        end else begin
          older_d[i][j] = older_q[i][j];
        end
      end
    end
  end

  assign pending_d = (pending_q & ~issue) | allocate;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      older_q   <= '0;
    end else begin
      pending_q <= pending_d;
      older_q   <= older_d;
    end
  end

  // Decode every entry
  assign decoded[ENTRY_CONVERT]   = request_event(convert_entry, 1'b1);
  assign decoded[ENTRY_COMMAND]   = command_event(cmd_entry);
  assign decoded[ENTRY_ACK]       = ack_event(ack_entry[0]);
  assign decoded[ENTRY_ACK+1]     = ack_event(ack_entry[1]);
  assign decoded[ENTRY_FILL]      = fill_event(fill_entry[0]);
  assign decoded[ENTRY_FILL+1]    = fill_event(fill_entry[1]);
  assign decoded[ENTRY_REQUEST]   = request_event(req_entry[0], 1'b0);
  assign decoded[ENTRY_REQUEST+1] = request_event(req_entry[1], 1'b0);

  // Find the oldest pending entry
  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      oldest[i] = pending_q[i] && !(|(older_q[i] & pending_q));
    end
  end

  always_comb begin
    oldest_instrument = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      oldest_instrument |= oldest[i] ? decoded[i].instrument : '0;
    end
  end

  // Hold the oldest back one cycle behind an event of its instrument
  assign any_pending = |pending_q;
  assign interlock   = event_q.valid && event_q.instrument == oldest_instrument;
  assign issue       = (any_pending && !interlock) ? oldest : '0;

  // Register the issued event
  always_comb begin
    event_d = '0;
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      event_d |= issue[i] ? decoded[i] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  assign event_o = event_q;

  // Count credits, returns added and handshakes taken
  assign request_credit_d = request_credit_q + REQUEST_CREDIT_W'(request_free_i) -
      REQUEST_CREDIT_W'(req_take);
  assign ack_credit_d = ack_credit_q + ACK_CREDIT_W'(ack_free_i) - ACK_CREDIT_W'(req_take) -
      ACK_CREDIT_W'(ack_take);
  assign fill_credit_d = fill_credit_q + FILL_CREDIT_W'(fill_free_i) - FILL_CREDIT_W'(fill_take);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      request_credit_q <= REQUEST_CREDIT_W'(REQUEST_CREDITS);
      ack_credit_q     <= ACK_CREDIT_W'(ACK_CREDITS);
      fill_credit_q    <= FILL_CREDIT_W'(FILL_CREDITS);
    end else begin
      request_credit_q <= request_credit_d;
      ack_credit_q     <= ack_credit_d;
      fill_credit_q    <= fill_credit_d;
    end
  end

  // Open each stream for the next cycle with a free entry and its credit
  // When a single ack credit is left it goes to the ack stream, so a request and an ack taken
  // in one cycle never share it.
  assign ack_ready_d = init_done_i && !(pending_d[ENTRY_ACK] && pending_d[ENTRY_ACK+1]) &&
      ack_credit_d != '0;
  assign fill_ready_d = init_done_i && !(pending_d[ENTRY_FILL] && pending_d[ENTRY_FILL+1]) &&
      fill_credit_d != '0;
  assign req_ready_d = init_done_i &&
      !(pending_d[ENTRY_REQUEST] && pending_d[ENTRY_REQUEST+1]) && request_credit_d != '0 &&
      ack_credit_d > ACK_CREDIT_W'(ack_ready_d);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_q  <= 1'b0;
      ack_ready_q  <= 1'b0;
      fill_ready_q <= 1'b0;
    end else begin
      req_ready_q  <= req_ready_d;
      ack_ready_q  <= ack_ready_d;
      fill_ready_q <= fill_ready_d;
    end
  end

  // Input beats held until taken
  assert property (@(posedge clk) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("tmq_risk_intake: request beat changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    ack_valid_i && !ack_ready_o |=> ack_valid_i && $stable(
      ack_i
  ))
  else $error("tmq_risk_intake: ack beat changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    fill_valid_i && !fill_ready_o |=> fill_valid_i && $stable(
      fill_i
  ))
  else $error("tmq_risk_intake: fill beat changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("tmq_risk_intake: command changed before it was taken");

  // Conversions only into an empty buffer
  assert property (@(posedge clk) disable iff (!rst_ni) convert_valid_i |-> convert_ready_o)
  else $error("tmq_risk_intake: conversion offered while the buffer is full");

  // Streams closed during initialization
  assert property (@(posedge clk) disable iff (!rst_ni)
    !init_done_i |-> !req_ready_o && !ack_ready_o && !fill_ready_o && !cmd_ready_o)
  else $error("tmq_risk_intake: input open before initialization ended");

  // Entries
  assert property (@(posedge clk) disable iff (!rst_ni) (allocate & pending_q) == '0)
  else $error("tmq_risk_intake: beat stored over a pending entry");

  assert property (@(posedge clk) disable iff (!rst_ni) (issue & ~pending_q) == '0)
  else $error("tmq_risk_intake: entry issued while not pending");

  // Arrival order is a strict order over the pending entries
  for (genvar i = 0; i < ENTRIES; i++) begin : g_order_check
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_ni)
        pending_q[i] && pending_q[j] |-> older_q[i][j] != older_q[j][i])
      else $error("tmq_risk_intake: entries %0d and %0d without an order", i, j);
    end
  end

  // One issue a cycle, the oldest, and never while interlocked
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(issue))
  else $error("tmq_risk_intake: more than one event issued in a cycle");

  assert property (@(posedge clk) disable iff (!rst_ni) any_pending |-> $onehot(oldest))
  else $error("tmq_risk_intake: no single oldest entry");

  assert property (@(posedge clk) disable iff (!rst_ni) any_pending && !interlock |-> issue != '0)
  else $error("tmq_risk_intake: pending event held without an interlock");

  assert property (@(posedge clk) disable iff (!rst_ni) event_o.valid && $past(
      event_o.valid
  ) |-> event_o.instrument != $past(
      event_o.instrument
  ))
  else $error("tmq_risk_intake: same instrument issued in consecutive cycles");

  // Credits stay within their range
  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(request_credit_q) <= REQUEST_CREDITS && 32'(ack_credit_q) <= ACK_CREDITS &&
      32'(fill_credit_q) <= FILL_CREDITS)
  else $error("tmq_risk_intake: credit above its start value");

  assert property (@(posedge clk) disable iff (!rst_ni)
    req_take |-> request_credit_q != '0 && ack_credit_q > ACK_CREDIT_W'(ack_take))
  else $error("tmq_risk_intake: request taken without credit");

  assert property (@(posedge clk) disable iff (!rst_ni) ack_take |-> ack_credit_q != '0)
  else $error("tmq_risk_intake: ack taken without credit");

  assert property (@(posedge clk) disable iff (!rst_ni) fill_take |-> fill_credit_q != '0)
  else $error("tmq_risk_intake: fill taken without credit");

  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(request_credit_q) + 32'(request_free_i) <= REQUEST_CREDITS &&
      32'(ack_credit_q) + 32'(ack_free_i) <= ACK_CREDITS &&
      32'(fill_credit_q) + 32'(fill_free_i) <= FILL_CREDITS)
  else $error("tmq_risk_intake: credit returned that was never taken");

endmodule
