// Gate output FIFO unit testbench

module tmq_risk_output_fifo_tb;
  import tmq_risk_pkg::ack_t;
  import tmq_risk_pkg::req_t;
  import tmq_risk_pkg::fill_t;

  localparam int unsigned FIFOS = 4;
  localparam int unsigned INDEX_W = $clog2(FIFOS);
  localparam int unsigned MAX_WIDTH = 128;
  localparam int unsigned PERIOD = 10;
  localparam int unsigned REPORT_LIMIT = 8;

  // One build in flops and three above 4,096 bits, which the RAM wrapper holds
  localparam int unsigned FLOP_DEPTH = 16;
  localparam int unsigned ACK_DEPTH = 80;
  localparam int unsigned REQUEST_DEPTH = 40;
  localparam int unsigned FILL_DEPTH = 128;

  typedef logic [INDEX_W-1:0] fifo_t;
  typedef logic [MAX_WIDTH-1:0] word_t;
  typedef logic [63:0] flop_entry_t;

  localparam fifo_t FLOP_FIFO = 0;
  localparam fifo_t ACK_FIFO = 1;
  localparam fifo_t REQUEST_FIFO = 2;
  localparam fifo_t FILL_FIFO = 3;

  localparam int unsigned DEPTHS[FIFOS] = '{FLOP_DEPTH, ACK_DEPTH, REQUEST_DEPTH, FILL_DEPTH};
  localparam int unsigned WIDTHS[FIFOS] = '{
      $bits(flop_entry_t),
      $bits(ack_t),
      $bits(req_t),
      $bits(fill_t)
  };

  logic clk;
  // verilator lint_off SYNCASYNCNET
  // Each FIFO's reset is asynchronous in the design and sampled by its assertions.
  logic rst_n[FIFOS];
  // verilator lint_on SYNCASYNCNET
  logic write[FIFOS];
  word_t write_data[FIFOS];
  logic pop[FIFOS];
  logic head_valid[FIFOS];
  word_t head[FIFOS];
  logic [31:0] count[FIFOS];

  flop_entry_t flop_head;
  ack_t ack_head;
  req_t request_head;
  fill_t fill_head;
  logic [$clog2(FLOP_DEPTH + 1)-1:0] flop_count;
  logic [$clog2(ACK_DEPTH + 1)-1:0] ack_count;
  logic [$clog2(REQUEST_DEPTH + 1)-1:0] request_count;
  logic [$clog2(FILL_DEPTH + 1)-1:0] fill_count;

  // Model and results per FIFO
  word_t model[FIFOS][$];
  string names[FIFOS];
  longint cycle[FIFOS];
  int unsigned reported[FIFOS];
  int unsigned checks[FIFOS];
  int unsigned errors[FIFOS];
  int unsigned writes[FIFOS];
  int unsigned beats[FIFOS];
  int unsigned overlaps[FIFOS];
  int unsigned full_seen[FIFOS];
  int unsigned single_beats[FIFOS];
  int unsigned resets[FIFOS];
  int passed;
  int failed;

  tmq_risk_output_fifo #(
      .DEPTH  (FLOP_DEPTH),
      .entry_t(flop_entry_t)
  ) u_flop (
      .clk         (clk),
      .rst_ni      (rst_n[FLOP_FIFO]),
      .write_i     (write[FLOP_FIFO]),
      .write_data_i(write_data[FLOP_FIFO][$bits(flop_entry_t)-1:0]),
      .head_valid_o(head_valid[FLOP_FIFO]),
      .head_o      (flop_head),
      .pop_i       (pop[FLOP_FIFO]),
      .count_o     (flop_count)
  );

  tmq_risk_output_fifo #(
      .DEPTH  (ACK_DEPTH),
      .entry_t(ack_t)
  ) u_ack (
      .clk         (clk),
      .rst_ni      (rst_n[ACK_FIFO]),
      .write_i     (write[ACK_FIFO]),
      .write_data_i(ack_t'(write_data[ACK_FIFO][$bits(ack_t)-1:0])),
      .head_valid_o(head_valid[ACK_FIFO]),
      .head_o      (ack_head),
      .pop_i       (pop[ACK_FIFO]),
      .count_o     (ack_count)
  );

  tmq_risk_output_fifo #(
      .DEPTH  (REQUEST_DEPTH),
      .entry_t(req_t)
  ) u_request (
      .clk         (clk),
      .rst_ni      (rst_n[REQUEST_FIFO]),
      .write_i     (write[REQUEST_FIFO]),
      .write_data_i(req_t'(write_data[REQUEST_FIFO][$bits(req_t)-1:0])),
      .head_valid_o(head_valid[REQUEST_FIFO]),
      .head_o      (request_head),
      .pop_i       (pop[REQUEST_FIFO]),
      .count_o     (request_count)
  );

  tmq_risk_output_fifo #(
      .DEPTH  (FILL_DEPTH),
      .entry_t(fill_t)
  ) u_fill (
      .clk         (clk),
      .rst_ni      (rst_n[FILL_FIFO]),
      .write_i     (write[FILL_FIFO]),
      .write_data_i(fill_t'(write_data[FILL_FIFO][$bits(fill_t)-1:0])),
      .head_valid_o(head_valid[FILL_FIFO]),
      .head_o      (fill_head),
      .pop_i       (pop[FILL_FIFO]),
      .count_o     (fill_count)
  );

  // Widen every head and count to one shape
  assign head[FLOP_FIFO] = MAX_WIDTH'(flop_head);
  assign head[ACK_FIFO] = MAX_WIDTH'(ack_head);
  assign head[REQUEST_FIFO] = MAX_WIDTH'(request_head);
  assign head[FILL_FIFO] = MAX_WIDTH'(fill_head);
  assign count[FLOP_FIFO] = 32'(flop_count);
  assign count[ACK_FIFO] = 32'(ack_count);
  assign count[REQUEST_FIFO] = 32'(request_count);
  assign count[FILL_FIFO] = 32'(fill_count);

  initial clk = 1'b0;
  always #(PERIOD / 2) clk = !clk;

  // Draw an entry of the FIFO's width
  function automatic word_t random_word(fifo_t fifo);
    word_t value;
    word_t mask;
    value = {$urandom, $urandom, $urandom, $urandom};
    mask  = (word_t'(1) << WIDTHS[fifo]) - word_t'(1);
    return value & mask;
  endfunction

  function automatic int unsigned held(fifo_t fifo);
    return model[fifo].size();
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic mismatch(fifo_t fifo, string message);
    errors[fifo]++;
    if (reported[fifo] < REPORT_LIMIT) begin
      $display("fifo: %s: cycle %0d: %s", names[fifo], cycle[fifo], message);
    end
    reported[fifo]++;
  endtask

  // Compare the outputs with the model just ahead of the edge
  task automatic check_outputs(fifo_t fifo);
    bit expect_valid;
    expect_valid = held(fifo) != 0;
    checks[fifo]++;
    if (head_valid[fifo] !== expect_valid) begin
      mismatch(fifo, $sformatf("head_valid_o %b with %0d held", head_valid[fifo], held(fifo)));
    end
    if (expect_valid && head[fifo] !== model[fifo][0]) begin
      mismatch(fifo, $sformatf("head_o %h, expected %h", head[fifo], model[fifo][0]));
    end
    if (count[fifo] !== 32'(held(fifo))) begin
      mismatch(fifo, $sformatf("count_o %0d with %0d held", count[fifo], held(fifo)));
    end
    if (held(fifo) == DEPTHS[fifo]) begin
      full_seen[fifo]++;
    end
  endtask

  // Run one cycle: drive the inputs after the edge, check before the next and update the model
  task automatic step(fifo_t fifo, bit want_write, bit want_pop);
    bit do_write;
    bit do_pop;
    word_t data;

    // Pop only a valid head, and never write into a full FIFO
    do_pop = want_pop && head_valid[fifo] === 1'b1 && held(fifo) != 0;
    do_write = want_write && held(fifo) < DEPTHS[fifo];
    data = random_word(fifo);
    write[fifo] = do_write;
    write_data[fifo] = data;
    pop[fifo] = do_pop;

    #(PERIOD - 2);
    check_outputs(fifo);

    @(posedge clk);
    #1;
    cycle[fifo]++;
    if (do_pop) begin
      void'(model[fifo].pop_front());
      beats[fifo]++;
    end
    if (do_write) begin
      model[fifo].push_back(data);
      writes[fifo]++;
    end
    if (do_pop && do_write) begin
      overlaps[fifo]++;
    end
  endtask

  task automatic idle(fifo_t fifo, int unsigned cycles);
    repeat (cycles) step(fifo, 1'b0, 1'b0);
  endtask

  // Assert the reset after an edge and release it after one, as the gate's synchronizer does
  task automatic reset_fifo(fifo_t fifo);
    rst_n[fifo] = 1'b0;
    write[fifo] = 1'b0;
    pop[fifo] = 1'b0;
    write_data[fifo] = random_word(fifo);
    model[fifo].delete();
    repeat (3) begin
      #(PERIOD - 2);
      check_outputs(fifo);
      @(posedge clk);
      #1;
      cycle[fifo]++;
    end
    rst_n[fifo] = 1'b1;
    resets[fifo]++;
  endtask

  // Fill to a level with pops held off
  task automatic fill_to(fifo_t fifo, int unsigned level, int unsigned write_percent);
    for (int unsigned guard = 0; guard < 8 * DEPTHS[fifo] && held(fifo) < level; guard++) begin
      step(fifo, chance(write_percent), 1'b0);
    end
  endtask

  // Pop until empty with writes held off
  task automatic drain(fifo_t fifo, int unsigned pop_percent);
    for (int unsigned guard = 0; guard < 8 * DEPTHS[fifo] + 64 && held(fifo) != 0; guard++) begin
      step(fifo, 1'b0, chance(pop_percent));
    end
    if (held(fifo) != 0) begin
      mismatch(fifo, $sformatf("drain stalled with %0d held", held(fifo)));
    end
  endtask

  task automatic start_phase(fifo_t fifo);
    checks[fifo] = 0;
    errors[fifo] = 0;
    writes[fifo] = 0;
    beats[fifo] = 0;
    overlaps[fifo] = 0;
    full_seen[fifo] = 0;
    single_beats[fifo] = 0;
    resets[fifo] = 0;
  endtask

  task automatic end_phase(fifo_t fifo, string phase, bit covered);
    $display(
        "fifo: %s %s: %0d cycles checked, %0d writes, %0d beats, %0d with both, %0d full, %0d errors",
        names[fifo], phase, checks[fifo], writes[fifo], beats[fifo], overlaps[fifo],
        full_seen[fifo], errors[fifo]);
    if (!covered) begin
      $display("fifo: %s %s: phase did not reach its case", names[fifo], phase);
    end
    if (errors[fifo] == 0 && covered && beats[fifo] != 0 && beats[fifo] <= writes[fifo]) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  // Single entries through an empty FIFO, starting in the first cycle after reset
  task automatic phase_single(fifo_t fifo, int unsigned rounds);
    int unsigned cycles;
    start_phase(fifo);
    for (int unsigned round = 0; round < rounds; round++) begin
      step(fifo, 1'b1, 1'b0);
      idle(fifo, round % 3 == 0 ? 0 : $urandom_range(3));

      // Pop the one held entry, on odd rounds while the next one is written
      if (round % 2 == 1) begin
        cycles = $urandom_range(6, 1);
        repeat (cycles) begin
          step(fifo, 1'b1, 1'b1);
          single_beats[fifo]++;
        end
      end
      step(fifo, 1'b0, 1'b1);
      single_beats[fifo]++;
      idle(fifo, $urandom_range(2));
    end
    end_phase(fifo, "single", single_beats[fifo] == beats[fifo] && held(fifo) == 0);
  endtask

  // Fill to full depth with pops held off, hold, then drain to empty
  task automatic phase_fill(fifo_t fifo, int unsigned rounds);
    int unsigned full_rounds;
    start_phase(fifo);
    full_rounds = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned cycles;

      // Fill, every cycle in the first round and with gaps later
      fill_to(fifo, DEPTHS[fifo], round == 0 ? 100 : 70);
      idle(fifo, $urandom_range(4, 1));
      if (held(fifo) == DEPTHS[fifo]) begin
        full_rounds++;
      end

      // Drain, every cycle in the first round and with gaps later
      drain(fifo, round == 0 ? 100 : 70);
      idle(fifo, $urandom_range(3, 1));

      // Move the pointers on before the next round
      cycles = $urandom_range(DEPTHS[fifo] - 1);
      repeat (cycles) step(fifo, 1'b1, 1'b1);
      drain(fifo, 100);
    end
    end_phase(fifo, "fill", full_rounds == rounds);
  endtask

  // A write and a pop every cycle at several levels, empty and full included
  task automatic phase_stream(fifo_t fifo, int unsigned cycles);
    int unsigned levels[8];
    start_phase(fifo);
    levels = '{0, 1, 2, 3, DEPTHS[fifo] / 2, DEPTHS[fifo] - 2, DEPTHS[fifo] - 1, DEPTHS[fifo]};
    foreach (levels[index]) begin
      fill_to(fifo, levels[index], 100);
      repeat (cycles) step(fifo, 1'b1, 1'b1);
      drain(fifo, 100);
      idle(fifo, 1);
    end
    end_phase(fifo, "stream", overlaps[fifo] >= 8 * (cycles - 2) && full_seen[fifo] != 0);
  endtask

  // Random writes and pops with the balance changed every few hundred cycles
  task automatic phase_random(fifo_t fifo, int unsigned blocks);
    int unsigned write_percent;
    int unsigned pop_percent;
    int unsigned cycles;
    start_phase(fifo);
    for (int unsigned block = 0; block < blocks; block++) begin
      case (block % 4)
        0: begin
          write_percent = 80;
          pop_percent   = 40;
        end
        1: begin
          write_percent = 40;
          pop_percent   = 80;
        end
        2: begin
          write_percent = 95;
          pop_percent   = 90;
        end
        default: begin
          write_percent = $urandom_range(100, 10);
          pop_percent   = $urandom_range(100, 10);
        end
      endcase
      cycles = $urandom_range(400, 100);
      repeat (cycles) step(fifo, chance(write_percent), chance(pop_percent));
    end
    drain(fifo, 100);
    end_phase(fifo, "random", overlaps[fifo] != 0);
  endtask

  // Reset with entries held, full on some rounds, and write in the first cycle after it
  task automatic phase_reset(fifo_t fifo, int unsigned rounds);
    int unsigned cycles;
    start_phase(fifo);
    for (int unsigned round = 0; round < rounds; round++) begin
      if (round % 2 == 0) begin
        fill_to(fifo, DEPTHS[fifo], 100);
        idle(fifo, 1);
      end else begin
        cycles = $urandom_range(2 * DEPTHS[fifo], 10);
        repeat (cycles) step(fifo, chance(80), chance(50));
      end
      reset_fifo(fifo);
      cycles = $urandom_range(3 * DEPTHS[fifo], 20);
      repeat (cycles) step(fifo, 1'b1, chance(60));
      drain(fifo, 100);
    end
    end_phase(fifo, "reset", resets[fifo] == rounds);
  endtask

  task automatic run_fifo(fifo_t fifo);
    rst_n[fifo] = 1'b0;
    write[fifo] = 1'b0;
    pop[fifo] = 1'b0;
    write_data[fifo] = '0;
    cycle[fifo] = 0;
    reported[fifo] = 0;
    @(posedge clk);
    #1;
    reset_fifo(fifo);
    phase_single(fifo, 40);
    phase_fill(fifo, 4);
    phase_stream(fifo, 60);
    phase_random(fifo, 12);
    phase_reset(fifo, 4);

    // Park the inputs while the other FIFOs finish
    write[fifo] = 1'b0;
    pop[fifo]   = 1'b0;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    names[FLOP_FIFO] = "flop";
    names[ACK_FIFO] = "ack";
    names[REQUEST_FIFO] = "request";
    names[FILL_FIFO] = "fill";
    for (int index = 0; index < FIFOS; index++) begin
      $display("fifo: %s build, %0d entries of %0d bits (%0d bits), seed %0d", names[index],
               DEPTHS[index], WIDTHS[index], DEPTHS[index] * WIDTHS[index], seed);
    end

    fork
      run_fifo(FLOP_FIFO);
      run_fifo(ACK_FIFO);
      run_fifo(REQUEST_FIFO);
      run_fifo(FILL_FIFO);
    join

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("output FIFO unit test failed");
    end
    $finish;
  end

endmodule
