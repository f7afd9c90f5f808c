// Reciprocal exhaustive sweep

module tmq_recip_tb;
  import tmq_pkg::*;

  localparam int unsigned LATENCY = 4;
  localparam int unsigned OPERANDS = 1 << FRAC_W;
  localparam int unsigned SEGMENTS = tmq_recip_coeff_pkg::SEGMENTS;
  localparam int unsigned PER_SEGMENT = OPERANDS / SEGMENTS;
  localparam int unsigned DELTA_W = tmq_recip_coeff_pkg::DELTA_W;
  localparam int unsigned SEG_W = tmq_recip_coeff_pkg::SEG_W;
  localparam longint unsigned SCALE = 64'd1 << (2 * FRAC_W);

  logic clk;
  logic rst_n;
  logic valid;
  logic [FRAC_W-1:0] operand;
  logic [RECIP_W-1:0] result;

  logic [LATENCY-1:0] valid_history;
  logic [LATENCY-1:0][FRAC_W-1:0] operand_history;

  int unsigned violations[SEGMENTS];
  int unsigned mismatches[SEGMENTS];
  int unsigned checked;
  longint unsigned worst_error;
  longint unsigned worst_divisor;
  int unsigned worst_operand;
  logic [RECIP_W-1:0] worst_result;

  tmq_recip u_dut (
      .clk      (clk),
      .rst_ni   (rst_n),
      .valid_i  (valid),
      .operand_i(operand),
      .result_o (result)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Evaluate the documented formula from the table
  function automatic longint unsigned formula(logic [FRAC_W-1:0] fraction);
    tmq_recip_coeff_pkg::coeff_t entry;
    longint unsigned delta;
    longint unsigned slope;
    longint unsigned correction;
    entry = tmq_recip_coeff_pkg::COEFF[fraction[FRAC_W-1:DELTA_W]];
    delta = 64'(fraction[DELTA_W-1:0]);
    slope = (64'(entry.c1) << tmq_recip_coeff_pkg::SHIFT_A) - 64'(entry.c2) * delta;
    correction = (slope * delta) >> tmq_recip_coeff_pkg::SHIFT_B;
    return (64'(entry.c0) - correction) >> 1;
  endfunction

  // Check one result against the exact bound
  task automatic check(logic [FRAC_W-1:0] fraction, logic [RECIP_W-1:0] value);
    longint unsigned divisor;
    longint unsigned scaled;
    longint unsigned error;
    logic [SEG_W-1:0] segment;
    divisor = (64'd1 << FRAC_W) + 64'(fraction);
    scaled  = 64'(value) * divisor;
    error   = (scaled > SCALE) ? scaled - SCALE : SCALE - scaled;
    segment = fraction[FRAC_W-1:DELTA_W];
    checked++;

    // error / divisor is |R - 2^32 / (2^16 + f)| in LSB
    if (error > divisor) begin
      violations[segment]++;
      if (violations[segment] <= 4) begin
        $display("  operand %0d: result %0d, error %0d/%0d LSB over the bound", fraction, value,
                 error, divisor);
      end
    end
    if (64'(value) != formula(fraction)) begin
      mismatches[segment]++;
      if (mismatches[segment] <= 4) begin
        $display("  operand %0d: result %0d, formula gives %0d", fraction, value, formula(fraction
                 ));
      end
    end
    if (error * worst_divisor > worst_error * divisor) begin
      worst_error   = error;
      worst_divisor = divisor;
      worst_operand = int'(fraction);
      worst_result  = value;
    end

    // Report each segment as it completes
    if (fraction[DELTA_W-1:0] == '1) begin
      $display("recip: segment %2d: %0d operands, %0d over the bound, %0d formula mismatches",
               segment, PER_SEGMENT, violations[segment], mismatches[segment]);
    end
  endtask

  // Compare each result with the operand four cycles back
  always @(posedge clk) begin
    if (rst_n && valid_history[LATENCY-1]) begin
      check(operand_history[LATENCY-1], result);
    end
    valid_history   <= {valid_history[LATENCY-2:0], valid};
    operand_history <= {operand_history[LATENCY-2:0], operand};
  end

  initial begin
    int passed;
    int failed;
    longint unsigned micro;
    rst_n = 1'b0;
    valid = 1'b0;
    operand = '0;
    valid_history = '0;
    operand_history = '0;
    checked = 0;
    worst_error = 0;
    worst_divisor = 1;
    worst_operand = 0;
    worst_result = '0;
    foreach (violations[segment]) begin
      violations[segment] = 0;
      mismatches[segment] = 0;
    end

    // Release reset
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Sweep every operand, one per cycle
    $display("recip: sweeping %0d operands in %0d segments", OPERANDS, SEGMENTS);
    for (int unsigned index = 0; index < OPERANDS; index++) begin
      valid   <= 1'b1;
      operand <= FRAC_W'(index);
      @(posedge clk);
    end
    valid <= 1'b0;
    repeat (LATENCY + 2) @(posedge clk);

    // Count one check per segment
    passed = 0;
    failed = 0;
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      if (violations[segment] == 0 && mismatches[segment] == 0) begin
        passed++;
      end else begin
        failed++;
      end
    end
    if (checked != OPERANDS) begin
      $display("recip: %0d results checked, expected %0d", checked, OPERANDS);
      failed++;
    end
    micro = (worst_error * 64'd1000000 + worst_divisor / 2) / worst_divisor;
    $display("recip: worst error %0d.%06d LSB (%0d/%0d) at operand %0d, result %0d",
             micro / 1000000, micro % 1000000, worst_error, worst_divisor, worst_operand,
             worst_result);
    if (failed == 0) begin
      $display("TEST recip_sweep PASSED");
    end else begin
      $display("TEST recip_sweep FAILED (%0d errors)", failed);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("recip sweep failed");
    end
    $finish;
  end

endmodule
