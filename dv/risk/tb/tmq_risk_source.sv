// Request source

module tmq_risk_source
  import tmq_risk_pkg::*;
(
    input  logic   clk,
    input  logic   rst_ni,
    input  longint cycle_i,
    output logic   valid_o,
    input  logic   ready_i,
    output req_t   data_o,

    // Answers as the gate's ack output hands them over
    input logic answer_valid_i,
    input logic answer_ready_i,
    input ack_t answer_i
);

  localparam int unsigned SLOTS = 2048;

  typedef struct {
    req_t        request;
    int unsigned idle;
  } entry_t;

  int unsigned        idle_permille = 0;

  entry_t             queue               [    $];
  longint             accepted = 0;
  longint             last_cycle = -1;
  longint             handshake_cycles    [    $];
  bit                 keep_history = 1'b0;

  // The source's own view of each side, for stimulus that mostly makes sense
  bit                 outstanding         [SLOTS];
  bit                 live                [SLOTS];
  req_kind_e          sent_kind           [SLOTS];
  logic        [23:0] next_seq = 24'd1;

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
        data_o  <= queue.pop_front().request;
      end
    end
  end

  // Answer fields the source ignores
  logic unused_answer;
  assign unused_answer = ^{answer_i.reserved, answer_i.instrument, answer_i.side};

  // Follow the answers: a reject or order entry's ack ends what was outstanding on the side
  always @(posedge clk) begin
    if (rst_ni && answer_valid_i && answer_ready_i) begin
      outstanding[answer_i.slot] = 1'b0;
      if (answer_i.reserved_low == 8'd0) begin
        if (answer_i.status == ACK_ACCEPTED)
          live[answer_i.slot] = sent_kind[answer_i.slot] != REQ_CANCEL;
        if (answer_i.status == ACK_REJECT_UNKNOWN && sent_kind[answer_i.slot] != REQ_NEW) begin
          live[answer_i.slot] = 1'b0;
        end
      end
    end
  end

  // Queue one request after idle cycles, stamping the next sequence number. The side counts as
  // outstanding from here, so that the stimulus does not pile requests onto it.
  function automatic void push(req_t request, int unsigned idle = 0);
    request.seq_num = next_seq;
    next_seq++;
    push_raw(request, idle);
  endfunction

  // Queue one request exactly as given
  function automatic void push_raw(req_t request, int unsigned idle = 0);
    outstanding[request.slot] = 1'b1;
    sent_kind[request.slot]   = request.kind;
    queue.push_back('{request: request, idle: idle});
  endfunction

  // Requests queued or offered and not yet taken
  function automatic int unsigned pending();
    return queue.size() + (valid_o ? 1 : 0);
  endfunction

  // Queue one request and wait for its handshake
  task automatic send(input req_t request, output longint handshake_cycle);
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

  // Forget the view of every side, as a reset of the source would
  function automatic void forget();
    for (int n = 0; n < int'(SLOTS); n++) begin
      outstanding[n] = 1'b0;
      live[n] = 1'b0;
      sent_kind[n] = REQ_NONE;
    end
    handshake_cycles.delete();
  endfunction

endmodule
