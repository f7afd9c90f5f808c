// Feed message source

module tmq_book_feed
  import tmq_book_pkg::*;
(
    input  logic   clk,
    input  longint cycle_i,
    output logic   valid_o,
    input  logic   ready_i,
    output msg_t   data_o
);

  typedef struct {
    msg_t        msg;
    int unsigned idle;
  } entry_t;

  // Sequence stamping and random idle cycles between messages
  bit                 stamp_sequence = 1'b1;
  logic        [31:0] next_seq = 32'd1;
  int unsigned        idle_permille = 0;

  // Queue and handshake record
  entry_t             queue                 [$];
  longint             accepted = 0;
  longint             last_cycle = -1;
  longint             handshake_cycles      [$];
  msg_t               accepted_msgs         [$];

  initial begin
    valid_o = 1'b0;
    data_o  = '0;
  end

  // Offer the head of the queue and hold it until the handshake
  always @(posedge clk) begin
    bit taken;
    taken = valid_o && ready_i;
    if (taken) begin
      accepted++;
      last_cycle = cycle_i;
      handshake_cycles.push_back(cycle_i);
      accepted_msgs.push_back(data_o);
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
        data_o  <= queue.pop_front().msg;
      end
    end
  end

  // Queue one message after idle cycles, stamping the next feed sequence number
  function automatic msg_t queue_message(msg_t msg, int unsigned idle = 0);
    if (stamp_sequence) begin
      msg.feed_seq = next_seq;
      next_seq++;
    end
    queue.push_back('{msg: msg, idle: idle});
    return msg;
  endfunction

  // Queue one message as it is, feed_seq included
  function automatic void push_raw(msg_t msg, int unsigned idle = 0);
    queue.push_back('{msg: msg, idle: idle});
  endfunction

  // Messages queued or offered and not yet taken
  function automatic int unsigned pending();
    return queue.size() + (valid_o ? 1 : 0);
  endfunction

  // Queue one message and wait for its handshake
  task automatic send(input msg_t msg, output longint handshake_cycle);
    longint target;
    target = accepted + longint'(pending()) + 1;
    void'(queue_message(msg));
    while (accepted < target) @(negedge clk);
    handshake_cycle = last_cycle;
  endtask

  // Wait until every queued message is taken, or the limit in cycles passes
  task automatic drain(input int unsigned limit = 1000000);
    int unsigned waited = 0;
    while (pending() > 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // Drop queued messages, and the one offered unless it is being taken
  task automatic flush();
    queue.delete();
    @(negedge clk);
    valid_o = 1'b0;
  endtask

  // Forget the handshake record
  function automatic void forget();
    handshake_cycles.delete();
    accepted_msgs.delete();
  endfunction

endmodule
