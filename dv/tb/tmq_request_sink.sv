// Request stream sink

module tmq_request_sink
  import tmq_pkg::*;
  import tmq_tb_pkg::*;
(
    input  logic   clk,
    input  logic   rst_ni,
    input  longint cycle_i,
    input  logic   valid_i,
    output logic   ready_o,
    input  req_t   data_i
);

  // Seed of this model's own random draws
  int unsigned seed_value = 1;
  bit          seeded = 1'b0;

  // Ready probability per mille, and a count of cycles held low
  int unsigned ready_permille = 1000;
  int unsigned hold_cycles = 0;

  req_log_t    log                   [$];
  longint      received = 0;
  int unsigned errors = 0;

  logic        was_waiting = 1'b0;
  req_t        waiting_data;
  longint      valid_since = 0;

  initial ready_o = 1'b0;

  // Sample handshakes and check the stream rules
  always @(posedge clk) begin
    req_log_t entry;
    if (!seeded) begin
      void'($urandom(seed_value));
      seeded = 1'b1;
    end

    if (valid_i && !was_waiting) valid_since = cycle_i;

    // A reset of the engine withdraws whatever was waiting
    if (was_waiting && !valid_i && rst_ni) begin
      errors++;
      $display("[%0d] ERROR request valid dropped before its handshake", cycle_i);
    end
    if (was_waiting && valid_i && data_i !== waiting_data) begin
      errors++;
      $display("[%0d] ERROR request changed while waiting: %s", cycle_i, req_text(data_i));
    end

    if (valid_i && ready_o) begin
      entry.req = data_i;
      entry.valid_cycle = valid_since;
      entry.handshake_cycle = cycle_i;
      log.push_back(entry);
      received <= received + 1;
      was_waiting <= 1'b0;
    end else begin
      was_waiting  <= valid_i;
      waiting_data <= data_i;
    end

    if (hold_cycles > 0) begin
      hold_cycles <= hold_cycles - 1;
      ready_o <= 1'b0;
    end else begin
      ready_o <= (ready_permille >= 1000) || ($urandom_range(0, 999) < ready_permille);
    end
  end

  // Hold ready low for a number of cycles
  task automatic hold_low(input int unsigned cycles);
    hold_cycles = cycles;
  endtask

  // Wait for a count of requests beyond the given mark
  task automatic wait_count(input int count, input int unsigned limit, output bit timed_out);
    int unsigned waited = 0;
    timed_out = 1'b0;
    while (received < longint'(count)) begin
      if (waited >= limit) begin
        timed_out = 1'b1;
        return;
      end
      @(negedge clk);
      waited++;
    end
  endtask

  // Wait for quiet on the port
  task automatic wait_quiet(input int unsigned quiet, input int unsigned limit);
    int unsigned still = 0;
    int unsigned waited = 0;
    longint seen;
    seen = received;
    while (still < quiet && waited < limit) begin
      @(negedge clk);
      waited++;
      if (received != seen || valid_i) begin
        still = 0;
        seen  = received;
      end else begin
        still++;
      end
    end
  endtask

endmodule
