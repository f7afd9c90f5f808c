// Synchronous FIFO in flops

module tmq_fifo #(
    parameter type data_t = logic,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_ni,

    input  logic  push_i,
    output logic  full_o,
    input  data_t data_i,

    input  logic  pop_i,
    output logic  empty_o,
    output data_t data_o,

    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  data_t               entries[DEPTH];
  logic  [  PTR_W-1:0] head;
  logic  [  PTR_W-1:0] tail;
  logic  [COUNT_W-1:0] count;

  logic                push;
  logic                pop;

  assign push = push_i && !full_o;
  assign pop = pop_i && !empty_o;

  assign full_o = (count == COUNT_W'(DEPTH));
  assign empty_o = (count == '0);
  assign count_o = count;

  // Select the head entry without indexing past a depth that is not a power of two
  always_comb begin
    data_o = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (head == PTR_W'(index)) begin
        data_o = entries[index];
      end
    end
  end

  // Advance pointers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) begin
        tail <= (tail == LAST) ? '0 : tail + 1'b1;
      end
      if (pop) begin
        head <= (head == LAST) ? '0 : head + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // Store entry
  always_ff @(posedge clk) begin
    if (push) begin
      entries[tail] <= data_i;
    end
  end

  // Handshake rules
  assert property (@(posedge clk) disable iff (!rst_ni) !(push_i && full_o))
  else $error("tmq_fifo: push while full");

  assert property (@(posedge clk) disable iff (!rst_ni) !(pop_i && empty_o))
  else $error("tmq_fifo: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_ni) count <= COUNT_W'(DEPTH))
  else $error("tmq_fifo: count past depth");

  // Head entry stays put until popped
  assert property (@(posedge clk) disable iff (!rst_ni) !empty_o && !pop_i |=> !empty_o && $stable(
      data_o
  ))
  else $error("tmq_fifo: head entry changed before pop");

endmodule
