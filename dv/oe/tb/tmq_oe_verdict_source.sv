// Verdict source

module tmq_oe_verdict_source (
    input  logic          clk,
    input  logic          rst_ni,
    input  longint        cycle_i,
    output logic          valid_o,
    input  logic          ready_i,
    output logic   [15:0] data_o
);

  typedef struct {
    logic [15:0] verdict;
    longint      not_before;
  } entry_t;

  entry_t      queue[$];
  longint      accepted = 0;

  initial begin
    valid_o = 1'b0;
    data_o  = '0;
  end

  // Offer each verdict from its cycle on and hold it until the handshake
  always @(posedge clk) begin
    bit taken;
    taken = valid_o && ready_i && rst_ni;
    if (taken) begin
      accepted++;
    end
    if (!valid_o || taken) begin
      if (queue.size() != 0 && queue[0].not_before <= cycle_i + 1) begin
        valid_o <= 1'b1;
        data_o  <= queue.pop_front().verdict;
      end else begin
        valid_o <= 1'b0;
      end
    end
  end

  // Queue a verdict to be offered from the given cycle
  function automatic void push(logic [15:0] verdict, longint not_before = 0);
    queue.push_back('{verdict: verdict, not_before: not_before});
  endfunction

  // Offer a verdict at once, in the cycle that follows this call's falling edge
  task automatic offer_now(input logic [15:0] verdict);
    queue.push_front('{verdict: verdict, not_before: 0});
    if (!valid_o) begin
      valid_o = 1'b1;
      data_o  = queue.pop_front().verdict;
    end
  endtask

  function automatic int unsigned pending();
    return queue.size() + (valid_o ? 1 : 0);
  endfunction

  task automatic flush();
    queue.delete();
    @(negedge clk);
    valid_o = 1'b0;
  endtask

endmodule
