// Book record FIFO and port

module tmq_book_publish
  import tmq_book_pkg::*;
#(
    parameter type book_t = tmq_book_pkg::book_t,
    localparam int unsigned FREE_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic  result_valid_i,
    input logic  result_publish_i,
    input book_t result_record_i,

    output logic  book_valid_o,
    input  logic  book_ready_i,
    output book_t book_o,

    output logic [FREE_W-1:0] free_o,
    output logic              retire_o,
    output logic              published_o
);

  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(FIFO_DEPTH - 1);

  book_t              entry   [FIFO_DEPTH];
  logic  [ PTR_W-1:0] head;
  logic  [ PTR_W-1:0] tail;
  logic  [FREE_W-1:0] stored;

  logic               write;
  logic               leave;
  logic               advance;
  logic               pop;
  logic               bypass;
  logic               push;

  // Take a record straight into the output register when the FIFO is empty
  assign write   = result_valid_i && result_publish_i;
  assign leave   = book_valid_o && book_ready_i;
  assign advance = !book_valid_o || book_ready_i;
  assign pop     = advance && (stored != '0);
  assign bypass  = advance && (stored == '0) && write;
  assign push    = write && !bypass;

  // Store behind the output register
  always_ff @(posedge clk) begin
    if (push) begin
      entry[tail] <= result_record_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head   <= '0;
      tail   <= '0;
      stored <= '0;
    end else begin
      if (push) begin
        tail <= (tail == PTR_LAST) ? '0 : tail + 1'b1;
      end
      if (pop) begin
        head <= (head == PTR_LAST) ? '0 : head + 1'b1;
      end
      stored <= stored + FREE_W'(push) - FREE_W'(pop);
    end
  end

  // Load the output register when it is empty or being taken
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      book_valid_o <= 1'b0;
    end else if (advance) begin
      book_valid_o <= pop || bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      book_o <= entry[head];
    end else if (bypass) begin
      book_o <= result_record_i;
    end
  end

  // Count the free entries, the output register included, and report each result
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      free_o      <= FREE_W'(FIFO_DEPTH);
      retire_o    <= 1'b0;
      published_o <= 1'b0;
    end else begin
      free_o      <= free_o - FREE_W'(write) + FREE_W'(leave);
      retire_o    <= result_valid_i;
      published_o <= write;
    end
  end

  // Records held never pass the depth
  assert property (@(posedge clk) disable iff (!rst_ni) write |-> free_o != '0)
  else $error("tmq_book_publish: record written into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_ni) pop |-> stored != '0)
  else $error("tmq_book_publish: record read from an empty FIFO");

  assert property (@(posedge clk) disable iff (!rst_ni)
    32'(free_o) + 32'(stored) + 32'(book_valid_o) == FIFO_DEPTH)
  else $error("tmq_book_publish: free count out of step with the records held");

  assert property (@(posedge clk) disable iff (!rst_ni) result_publish_i |-> result_valid_i)
  else $error("tmq_book_publish: record without a result");

  // The port holds valid and data until the handshake
  assert property (@(posedge clk) disable iff (!rst_ni)
    book_valid_o && !book_ready_i |-> ##1 book_valid_o && $stable(
      book_o
  ))
  else $error("tmq_book_publish: record changed or withdrawn before its handshake");

endmodule
