// Request source

module tmq_oe_request_source (
    input  logic           clk,
    input  logic           rst_ni,
    input  longint         cycle_i,
    output logic           valid_o,
    input  logic           ready_i,
    output logic   [127:0] data_o
);

  typedef struct {
    logic [127:0] request;
    int unsigned  idle;
  } entry_t;

  int unsigned  idle_permille = 0;
  entry_t       queue           [$];
  longint       accepted = 0;
  longint       last_cycle = -1;
  longint       handshake_cycles[$];
  bit           keep_history = 1'b0;

  initial begin
    valid_o = 1'b0;
    data_o  = '0;
  end

  // Offer the head of the queue and hold it until the handshake
  always @(posedge clk) begin
    bit taken;
    taken = valid_o && ready_i && rst_ni;
    if (taken) begin
      accepted++;
      last_cycle = cycle_i;
      if (keep_history) handshake_cycles.push_back(cycle_i);
    end
    if (!valid_o || taken) begin
      if (queue.size() == 0) begin
        valid_o <= 1'b0;
      end else if (queue[0].idle > 0) begin
        queue[0].idle--;
        valid_o <= 1'b0;
      end else if (idle_permille != 0 && $urandom_range(0, 999) < idle_permille) begin
        valid_o <= 1'b0;
      end else begin
        valid_o <= 1'b1;
        data_o <= queue.pop_front().request;
      end
    end
  end

  // Queue one request after idle cycles
  function automatic void push(logic [127:0] request, int unsigned idle = 0);
    queue.push_back('{request: request, idle: idle});
  endfunction

  // Requests queued or offered and not yet taken
  function automatic int unsigned pending();
    return queue.size() + (valid_o ? 1 : 0);
  endfunction

  // Queue one request and wait for its handshake
  task automatic send(input logic [127:0] request, output longint handshake_cycle);
    longint target;
    target = accepted + longint'(pending()) + 1;
    push(request);
    while (accepted < target) @(negedge clk);
    handshake_cycle = last_cycle;
  endtask

  // Wait until every queued request is taken, or the limit in cycles passes
  task automatic drain(input int unsigned limit = 1000000);
    int unsigned waited = 0;
    while (pending() > 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // Drop queued requests, and the one offered
  task automatic flush();
    queue.delete();
    @(negedge clk);
    valid_o = 1'b0;
  endtask

endmodule
