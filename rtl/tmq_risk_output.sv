// Risk gate output ports

module tmq_risk_output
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

    input outcome_t outcome_i,
    input logic     kill_i,

    output logic req_valid_o,
    input  logic req_ready_i,
    output req_t req_o,

    output logic ack_valid_o,
    input  logic ack_ready_i,
    output ack_t ack_o,

    output logic  fill_valid_o,
    input  logic  fill_ready_i,
    output fill_t fill_o,

    output logic convert_valid_o,
    input  logic convert_ready_i,
    output req_t convert_o,

    output logic [1:0] request_free_o,
    output logic [1:0] ack_free_o,
    output logic       fill_free_o
);

  // Each FIFO takes every credit of its stream, so it never overflows even while the port
  // register is empty. That happens when a kill holds a new or replace at the request head.
  localparam int unsigned REQUEST_FIFO_DEPTH = CFG.request_depth;
  localparam int unsigned ACK_FIFO_DEPTH = CFG.request_depth + CFG.ack_depth;
  localparam int unsigned FILL_FIFO_DEPTH = CFG.fill_depth;
  localparam int unsigned REQUEST_COUNT_W = $clog2(REQUEST_FIFO_DEPTH + 1);
  localparam int unsigned ACK_COUNT_W = $clog2(ACK_FIFO_DEPTH + 1);
  localparam int unsigned FILL_COUNT_W = $clog2(FILL_FIFO_DEPTH + 1);
  localparam int unsigned REASON_FIELD_W = 8;

  // FIFO writes
  logic                            req_write;
  logic                            ack_write;
  logic                            fill_write;
  logic                            reject_returns;
  req_t                            pass_entry;
  ack_t                            ack_entry;
  ack_t                            reject_entry;
  fill_t                           fill_entry;

  // Request FIFO, head action and port
  logic                            req_head_valid;
  req_t                            req_head;
  req_kind_e                       head_kind;
  logic                            head_convertible;
  logic                            head_cancel;
  logic                            convert;
  logic                            req_load;
  logic                            req_pop;
  logic                            req_leave;
  logic      [REQUEST_COUNT_W-1:0] req_count;
  logic                            req_valid_q;
  req_t                            req_q;

  // Ack FIFO and port
  logic                            ack_head_valid;
  ack_t                            ack_head;
  logic                            ack_load;
  logic                            ack_leave;
  logic      [    ACK_COUNT_W-1:0] ack_count;
  logic                            ack_valid_q;
  ack_t                            ack_q;

  // Fill FIFO and port
  logic                            fill_head_valid;
  fill_t                           fill_head;
  logic                            fill_load;
  logic                            fill_leave;
  logic      [   FILL_COUNT_W-1:0] fill_count;
  logic                            fill_valid_q;
  fill_t                           fill_q;

  // Sort the outcome into its FIFO
  assign req_write = outcome_i.valid && outcome_i.kind == OUTCOME_PASS;
  assign ack_write = outcome_i.valid &&
      (outcome_i.kind == OUTCOME_REJECT || outcome_i.kind == OUTCOME_ACK);
  assign fill_write = outcome_i.valid && outcome_i.kind == OUTCOME_FILL;
  assign reject_returns = outcome_i.valid && outcome_i.kind == OUTCOME_REJECT &&
      !outcome_i.converted;

  assign pass_entry = req_t'(outcome_i.payload[$bits(req_t)-1:0]);
  assign fill_entry = fill_t'(outcome_i.payload[$bits(fill_t)-1:0]);

  // Build the reject ack
  always_comb begin
    reject_entry              = '0;
    reject_entry.slot         = outcome_i.slot;
    reject_entry.instrument   = outcome_i.instrument;
    reject_entry.side         = outcome_i.side;
    reject_entry.status       = ACK_REJECT_OTHER;
    reject_entry.reserved_low = REASON_FIELD_W'(outcome_i.reason);
  end

  assign ack_entry = outcome_i.kind == OUTCOME_REJECT ? reject_entry :
      ack_t'(outcome_i.payload[$bits(
      ack_t
  )-1:0]);

  // Request stage
  tmq_risk_output_fifo #(
      .DEPTH  (REQUEST_FIFO_DEPTH),
      .entry_t(req_t)
  ) u_request_fifo (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .write_i     (req_write),
      .write_data_i(pass_entry),
      .head_valid_o(req_head_valid),
      .head_o      (req_head),
      .pop_i       (req_pop),
      .count_o     (req_count)
  );

  // Convert a new or replace at the head under kill, or load the head into the port register
  assign head_kind = req_kind_e'(req_head.kind);
  assign head_convertible = head_kind == REQ_NEW || head_kind == REQ_REPLACE;
  assign head_cancel = head_kind == REQ_CANCEL;
  assign req_leave = req_valid_q && req_ready_i;
  assign convert = kill_i && req_head_valid && head_convertible && convert_ready_i;
  assign req_load = req_head_valid && (!kill_i || head_cancel) && (!req_valid_q || req_ready_i);
  assign req_pop = convert || req_load;

  assign convert_valid_o = convert;
  assign convert_o = req_head;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (req_leave) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_q <= req_head;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o       = req_q;

  // Ack stage
  tmq_risk_output_fifo #(
      .DEPTH  (ACK_FIFO_DEPTH),
      .entry_t(ack_t)
  ) u_ack_fifo (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .write_i     (ack_write),
      .write_data_i(ack_entry),
      .head_valid_o(ack_head_valid),
      .head_o      (ack_head),
      .pop_i       (ack_load),
      .count_o     (ack_count)
  );

  assign ack_leave = ack_valid_q && ack_ready_i;
  assign ack_load  = ack_head_valid && (!ack_valid_q || ack_ready_i);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
    end else if (ack_load) begin
      ack_valid_q <= 1'b1;
    end else if (ack_leave) begin
      ack_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ack_load) begin
      ack_q <= ack_head;
    end
  end

  assign ack_valid_o = ack_valid_q;
  assign ack_o       = ack_q;

  // Fill stage
  tmq_risk_output_fifo #(
      .DEPTH  (FILL_FIFO_DEPTH),
      .entry_t(fill_t)
  ) u_fill_fifo (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .write_i     (fill_write),
      .write_data_i(fill_entry),
      .head_valid_o(fill_head_valid),
      .head_o      (fill_head),
      .pop_i       (fill_load),
      .count_o     (fill_count)
  );

  assign fill_leave = fill_valid_q && fill_ready_i;
  assign fill_load  = fill_head_valid && (!fill_valid_q || fill_ready_i);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= 1'b0;
    end else if (fill_load) begin
      fill_valid_q <= 1'b1;
    end else if (fill_leave) begin
      fill_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_load) begin
      fill_q <= fill_head;
    end
  end

  assign fill_valid_o   = fill_valid_q;
  assign fill_o         = fill_q;

  // Return credits in the cycle each entry leaves
  assign request_free_o = 2'(req_leave) + 2'(reject_returns) + 2'(convert);
  assign ack_free_o     = 2'(ack_leave) + 2'(req_leave);
  assign fill_free_o    = fill_leave;

  // Port beats held until taken
  assert property (@(posedge clk) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("tmq_risk_output: request beat withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
      ack_o
  ))
  else $error("tmq_risk_output: ack beat withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(
      fill_o
  ))
  else $error("tmq_risk_output: fill beat withdrawn or changed before its handshake");

  // Conversion only under kill, only of a new or replace, and only into a free buffer
  assert property (@(posedge clk) disable iff (!rst_ni)
    convert_valid_o |-> kill_i && convert_ready_i && head_convertible)
  else $error("tmq_risk_output: conversion without kill, buffer or new or replace");

  assert property (@(posedge clk) disable iff (!rst_ni) !(convert && req_load))
  else $error("tmq_risk_output: head converted and loaded in one cycle");

  assert property (@(posedge clk) disable iff (!rst_ni) req_load |-> !kill_i || head_cancel)
  else $error("tmq_risk_output: new or replace loaded under kill");

  // Entries held stay within the credits
  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(req_count) + 32'(req_valid_q) <= REQUEST_FIFO_DEPTH)
  else $error("tmq_risk_output: more requests held than request credits");

  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(ack_count) + 32'(ack_valid_q) <= ACK_FIFO_DEPTH)
  else $error("tmq_risk_output: more acks held than ack credits");

  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(fill_count) + 32'(fill_valid_q) <= FILL_FIFO_DEPTH)
  else $error("tmq_risk_output: more fills held than fill credits");

  // Outcome fields
  assert property (@(posedge clk) disable iff (!rst_ni)
    outcome_i.valid && outcome_i.converted |-> outcome_i.kind == OUTCOME_REJECT)
  else $error("tmq_risk_output: converted outcome that is not a reject");

  assert property (@(posedge clk) disable iff (!rst_ni)
    outcome_i.valid && outcome_i.kind == OUTCOME_REJECT |-> outcome_i.reason != REASON_NONE)
  else $error("tmq_risk_output: reject without a reason");

endmodule
