// Fill stream source

// Instrument and side arguments are plain integers for the tests, and only their low bits
// index the tables
/* verilator lint_off UNUSEDSIGNAL */

module tmq_fill_source
  import tmq_pkg::*;
(
    input  logic   clk,
    input  longint cycle_i,
    output logic   valid_o,
    input  logic   ready_i,
    output fill_t  data_o
);

  // Seed of this model's own random draws
  int unsigned seed_value = 1;
  bit          seeded = 1'b0;

  int unsigned idle_permille = 0;

  fill_t       queue             [$];
  longint      accepted = 0;
  longint      last_cycle = -1;

  initial begin
    valid_o = 1'b0;
    data_o  = '0;
  end

  // Drive the stream
  always @(posedge clk) begin
    if (!seeded) begin
      void'($urandom(seed_value));
      seeded = 1'b1;
    end

    if (valid_o && ready_i) begin
      void'(queue.pop_front());
      accepted   <= accepted + 1;
      last_cycle <= cycle_i;
    end

    if (valid_o && !ready_i) begin
      valid_o <= 1'b1;
    end else if (queue.size() > 0 && (idle_permille == 0 || $urandom_range(
            0, 999
        ) >= idle_permille)) begin
      valid_o <= 1'b1;
      data_o  <= queue[0];
    end else begin
      valid_o <= 1'b0;
    end
  end

  // Fill record
  function automatic fill_t make_fill(int unsigned instrument, side_e side, int quantity);
    fill_t fill;
    fill = '0;
    fill.instrument = INSTR_W'(instrument);
    fill.side = side;
    fill.quantity = QTY_W'(quantity);
    return fill;
  endfunction

  // Queue one fill
  task automatic push(input fill_t fill);
    queue.push_back(fill);
  endtask

  // Send one fill and return its handshake cycle
  task automatic send(input fill_t fill, output longint handshake_cycle);
    longint target;
    target = accepted + longint'(queue.size()) + 1;
    queue.push_back(fill);
    while (accepted < target) @(negedge clk);
    handshake_cycle = last_cycle;
  endtask

  // Wait until every queued fill is accepted
  task automatic drain(input int unsigned limit = 1000000);
    int unsigned waited = 0;
    while ((queue.size() > 0 || valid_o) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // Drop queued fills
  task automatic flush();
    queue.delete();
    valid_o <= 1'b0;
  endtask

endmodule
