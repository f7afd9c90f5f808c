// Order-entry report FIFO

module tmq_oe_orders_reports
  import tmq_oe_pkg::*;
#(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned USED_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic              write_i,
    input logic              write_fill_i,
    input logic              write_held_i,
    input logic [VSEQ_W-1:0] write_vseq_i,
    input logic [ WIDTH-1:0] write_data_i,

    input verdict_event_t verdict_i,

    output logic             ack_valid_o,
    input  logic             ack_ready_i,
    output logic             fill_valid_o,
    input  logic             fill_ready_i,
    output logic [WIDTH-1:0] head_o,
    output logic             free_o,

    output logic [USED_W-1:0] count_o
);

  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  // Round the storage up to a power of two, so the pointers wrap by themselves
  localparam int unsigned SLOTS = 2 ** PTR_W;

  logic [USED_W-1:0]             count_q;
  logic [ PTR_W-1:0]             head_q;
  logic [ PTR_W-1:0]             tail_q;
  logic [ WIDTH-1:0]             data_q       [SLOTS];
  logic [ SLOTS-1:0]             fill_q;
  logic [ SLOTS-1:0]             held_q;
  logic [ SLOTS-1:0]             dropped_q;
  logic [ SLOTS-1:0][VSEQ_W-1:0] vseq_q;
  logic [ SLOTS-1:0]             resolved;

  logic                          head_valid;
  logic                          head_held;
  logic                          head_dropped;
  logic                          head_fill;
  logic                          pop;

  // Offer the head alone, on its own port, once its verdict has passed
  assign head_valid = count_q != '0;
  assign head_held = held_q[head_q];
  assign head_dropped = dropped_q[head_q];
  assign head_fill = fill_q[head_q];

  assign ack_valid_o = head_valid && !head_held && !head_dropped && !head_fill;
  assign fill_valid_o = head_valid && !head_held && !head_dropped && head_fill;
  assign head_o = data_q[head_q];

  // Pop a taken head, or a dropped one without offering it
  assign pop = (ack_valid_o && ack_ready_i) || (fill_valid_o && fill_ready_i) ||
      (head_valid && head_dropped);
  assign free_o = pop;

  always_ff @(posedge clk) begin
    if (write_i) begin
      data_q[tail_q] <= write_data_i;
      fill_q[tail_q] <= write_fill_i;
      vseq_q[tail_q] <= write_vseq_i;
    end
  end

  // Settle every held entry of the verdict's request
  always_comb begin
    for (int unsigned i = 0; i < SLOTS; i++) begin
      resolved[i] = verdict_i.valid && held_q[i] && vseq_q[i] == verdict_i.vseq;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      head_q    <= '0;
      tail_q    <= '0;
      held_q    <= '0;
      dropped_q <= '0;
    end else begin
      count_q <= count_q + USED_W'(write_i) - USED_W'(pop);
      head_q  <= head_q + PTR_W'(pop);
      tail_q  <= tail_q + PTR_W'(write_i);
      for (int unsigned i = 0; i < SLOTS; i++) begin
        if (write_i && tail_q == PTR_W'(i)) begin
          held_q[i]    <= write_held_i;
          dropped_q[i] <= 1'b0;
        end else if (resolved[i]) begin
          held_q[i]    <= 1'b0;
          dropped_q[i] <= !verdict_i.pass;
        end
      end
    end
  end

  assign count_o = count_q;

  // Never written full or popped empty
  assert property (@(posedge clk) disable iff (!rst_ni) write_i |-> 32'(count_q) < DEPTH)
  else $error("tmq_oe_orders_reports: write into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_ni) 32'(count_q) <= DEPTH)
  else $error("tmq_oe_orders_reports: more entries than the depth");

  // A held report is written only before its verdict
  assert property (@(posedge clk) disable iff (!rst_ni)
    write_i && write_held_i && verdict_i.valid |-> write_vseq_i != verdict_i.vseq)
  else $error("tmq_oe_orders_reports: report held for a verdict that is arriving now");

  // Head offered on one port at a time and kept until taken
  assert property (@(posedge clk) disable iff (!rst_ni) !(ack_valid_o && fill_valid_o))
  else $error("tmq_oe_orders_reports: head offered on both ports");

  assert property (@(posedge clk) disable iff (!rst_ni)
    ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
      head_o
  ))
  else $error("tmq_oe_orders_reports: ack withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(
      head_o
  ))
  else $error("tmq_oe_orders_reports: fill withdrawn or changed before its handshake");

endmodule
