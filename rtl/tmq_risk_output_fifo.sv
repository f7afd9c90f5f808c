// Risk gate output FIFO

module tmq_risk_output_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter type entry_t = logic [63:0],
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic   write_i,
    input entry_t write_data_i,

    output logic   head_valid_o,
    output entry_t head_o,
    input  logic   pop_i,

    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned WIDTH = $bits(entry_t);
  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);

  logic [COUNT_W-1:0] count_q;

  // Count the entries held
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(write_i) - COUNT_W'(pop_i);
    end
  end

  assign count_o      = count_q;
  assign head_valid_o = count_q != '0;

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    // Round the storage up to a power of two, so the pointers wrap by themselves
    localparam int unsigned SLOTS = 2 ** PTR_W;

    entry_t             entry  [SLOTS];
    logic   [PTR_W-1:0] head_q;
    logic   [PTR_W-1:0] tail_q;

    // Write at the tail
    always_ff @(posedge clk) begin
      if (write_i) begin
        entry[tail_q] <= write_data_i;
      end
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q <= '0;
        tail_q <= '0;
      end else begin
        tail_q <= tail_q + PTR_W'(write_i);
        head_q <= head_q + PTR_W'(pop_i);
      end
    end

    assign head_o = entry[head_q];

  end else begin : g_ram

    // Two head registers in front of the RAM keep its read latency out of sight. Whenever the
    // RAM holds entries, the head registers and the read in flight hold two, so a pop every
    // cycle always finds a head, exactly as in the flop FIFO.
    localparam int unsigned PREFETCH = 2;

    logic   [  PTR_W-1:0] ram_head_q;
    logic   [  PTR_W-1:0] ram_tail_q;
    logic   [COUNT_W-1:0] stored_q;
    logic                 reading_q;
    entry_t               read_data;
    logic                 ram_write;
    logic                 ram_read;
    logic                 direct;

    entry_t               prefetch       [PREFETCH];
    logic                 near_head_q;
    logic                 near_tail_q;
    logic   [        1:0] near_count_q;
    logic   [        1:0] near_after_pop;
    logic                 direct_slot;

    // Write past the RAM while it is empty and a head register is free
    assign near_after_pop = near_count_q - 2'(pop_i) + 2'(reading_q);
    assign direct = write_i && stored_q == '0 && near_after_pop < 2'(PREFETCH);
    assign ram_write = write_i && !direct;

    // Read ahead to keep the head registers full
    assign ram_read = stored_q != '0 && near_after_pop < 2'(PREFETCH);

    tmq_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .we_i   (ram_write),
        .waddr_i(ram_tail_q),
        .wdata_i(write_data_i),
        .re_i   (ram_read),
        .raddr_i(ram_head_q),
        .rdata_o(read_data)
    );

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        ram_head_q <= '0;
        ram_tail_q <= '0;
        stored_q   <= '0;
        reading_q  <= 1'b0;
      end else begin
        if (ram_write) begin
          ram_tail_q <= ram_tail_q == PTR_LAST ? '0 : ram_tail_q + 1'b1;
        end
        if (ram_read) begin
          ram_head_q <= ram_head_q == PTR_LAST ? '0 : ram_head_q + 1'b1;
        end
        stored_q  <= stored_q + COUNT_W'(ram_write) - COUNT_W'(ram_read);
        reading_q <= ram_read;
      end
    end

    // Fill the head registers, read data ahead of a direct write
    assign direct_slot = near_tail_q ^ reading_q;

    always_ff @(posedge clk) begin
      if (reading_q) begin
        prefetch[near_tail_q] <= read_data;
      end
      if (direct) begin
        prefetch[direct_slot] <= write_data_i;
      end
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        near_head_q  <= 1'b0;
        near_tail_q  <= 1'b0;
        near_count_q <= '0;
      end else begin
        near_head_q  <= near_head_q ^ pop_i;
        near_tail_q  <= near_tail_q ^ reading_q ^ direct;
        near_count_q <= near_after_pop + 2'(direct);
      end
    end

    assign head_o = prefetch[near_head_q];

    // The head registers hold every entry that has left the RAM
    assert property (@(posedge clk) disable iff (!rst_ni)
      32'(count_q) == 32'(stored_q) + 32'(reading_q) + 32'(near_count_q))
    else $error("tmq_risk_output_fifo: head registers out of step with the count");

    assert property (@(posedge clk) disable iff (!rst_ni)
      stored_q != '0 |-> 32'(near_count_q) + 32'(reading_q) == PREFETCH)
    else $error("tmq_risk_output_fifo: head registers short while the RAM holds entries");

  end

  // Never written full or read empty
  assert property (@(posedge clk) disable iff (!rst_ni) write_i |-> 32'(count_q) < DEPTH)
  else $error("tmq_risk_output_fifo: write into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_ni) pop_i |-> head_valid_o)
  else $error("tmq_risk_output_fifo: pop from an empty FIFO");

  assert property (@(posedge clk) disable iff (!rst_ni) 32'(count_q) <= DEPTH)
  else $error("tmq_risk_output_fifo: more entries than the depth");

endmodule
