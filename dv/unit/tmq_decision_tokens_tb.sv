// Token bucket unit testbench

module tmq_decision_tokens_tb;
  import tmq_pkg::*;

  localparam int unsigned DUTS = 2;
  localparam bit FULL = 1'b0;
  localparam bit REDUCED = 1'b1;
  // The early context is the stage 1 output, seen in cycle u+2, and resolves in u+21
  localparam int unsigned LATENCY = STAGE_RESOLVE - STAGE_BANK - 1;
  localparam int unsigned MAX_INSTRUMENTS = 1 << INSTR_W;

  // Reduced build: 16 instruments and a 16-bit cycle count that wraps every 65,536 cycles
  localparam cfg_t CFG_REDUCED = '{
      instruments: 16,
      fill_window: 20,
      price_bits: 32,
      time_bits: 16,
      replay_epoch: 256
  };

  typedef struct {
    int unsigned instrument;
    int unsigned depth;
    int unsigned shift;
    longint      resolve_cycle;
  } update_t;

  typedef struct {
    int unsigned depth;
    int unsigned shift;
  } bucket_config_t;

  logic clk;
  // verilator lint_off SYNCASYNCNET
  // Each build's reset is asynchronous in the design and sampled by its assertions.
  logic [DUTS-1:0] rst_n;
  // verilator lint_on SYNCASYNCNET
  logic [DUTS-1:0] init_active;
  logic [INIT_W-1:0] init_index[DUTS];
  ctx_t early[DUTS];
  dec_slice_t slice[DUTS];
  logic [15:0] global_depth[DUTS];
  logic [8:0] global_rate[DUTS];
  logic [1:0] available[DUTS];
  logic [1:0] taken[DUTS];

  // Model state per build
  int unsigned instruments[DUTS];
  longint idle_mark[DUTS];
  longint cycle[DUTS];
  longint full_time[DUTS][MAX_INSTRUMENTS];
  bucket_config_t bucket_config[DUTS][MAX_INSTRUMENTS];
  int unsigned level[DUTS];
  int unsigned depth_before[DUTS];
  update_t in_flight[DUTS][$];
  bit slice_due[DUTS];
  update_t slice_update[DUTS];

  // Inputs applied at the next cycle
  bit release_due[DUTS];
  int unsigned sweep_left[DUTS];
  int unsigned sweep_index[DUTS];
  logic [15:0] global_depth_next[DUTS];
  logic [8:0] global_rate_next[DUTS];

  // Results per phase
  int unsigned checks[DUTS];
  int unsigned mismatches[DUTS];
  int unsigned tokens[DUTS];
  int unsigned empty_seen[DUTS];
  int unsigned adjacent_seen[DUTS];
  int unsigned long_idle_seen[DUTS];
  int passed;
  int failed;

  tmq_decision_tokens #(
      .CFG(CFG_DEFAULT)
  ) u_full (
      .clk           (clk),
      .rst_ni        (rst_n[FULL]),
      .init_active_i (init_active[FULL]),
      .init_index_i  (init_index[FULL]),
      .early_i       (early[FULL]),
      .slice_i       (slice[FULL]),
      .global_depth_i(global_depth[FULL]),
      .global_rate_i (global_rate[FULL]),
      .available_o   (available[FULL]),
      .taken_i       (taken[FULL])
  );

  tmq_decision_tokens #(
      .CFG(CFG_REDUCED)
  ) u_reduced (
      .clk           (clk),
      .rst_ni        (rst_n[REDUCED]),
      .init_active_i (init_active[REDUCED]),
      .init_index_i  (init_index[REDUCED]),
      .early_i       (early[REDUCED]),
      .slice_i       (slice[REDUCED]),
      .global_depth_i(global_depth[REDUCED]),
      .global_rate_i (global_rate[REDUCED]),
      .available_o   (available[REDUCED]),
      .taken_i       (taken[REDUCED])
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Availability of the j-th token by the bucket rules
  function automatic bit instrument_token(bit dut, update_t update, int unsigned token);
    longint deficit;
    if (update.depth == 0) begin
      return 1'b1;
    end
    if (update.depth < token) begin
      return 1'b0;
    end
    deficit = full_time[dut][update.instrument] - cycle[dut];
    return deficit <= (longint'(update.depth) - longint'(token)) * (longint'(1) << update.shift);
  endfunction

  function automatic bit global_token(bit dut, int unsigned token);
    return global_depth[dut] == '0 || level[dut] >= 256 * token;
  endfunction

  // Draw a bucket size whose full refill stays below the idle mark
  function automatic bucket_config_t draw_config(bit dut);
    bucket_config_t result;
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 10) begin
      result.depth = 0;
    end else if (pick < 55) begin
      result.depth = $urandom_range(4, 1);
    end else begin
      result.depth = $urandom_range(255, 1);
    end
    pick = $urandom_range(99);
    if (dut == REDUCED || pick < 75) begin
      result.shift = $urandom_range(6);
    end else begin
      result.shift = $urandom_range(31);
    end
    while ((longint'(result.depth) << result.shift) >= idle_mark[dut]) begin
      result.shift--;
    end
    return result;
  endfunction

  // Reset the model as the rules state it: every bucket full, global level zero
  task automatic model_reset(bit dut);
    in_flight[dut].delete();
    slice_due[dut] = 1'b0;
    level[dut] = 0;
    depth_before[dut] = 0;
    for (int instrument = 0; instrument < MAX_INSTRUMENTS; instrument++) begin
      full_time[dut][instrument] = cycle[dut];
    end
  endtask

  // Run one cycle: drive the inputs, check a resolution, take tokens, advance the model
  task automatic step(bit dut, bit issue, int unsigned instrument);
    update_t resolving;
    int unsigned offered;
    int unsigned take;
    logic [1:0] expected;
    longint elapsed;

    @(negedge clk);
    cycle[dut]++;

    // Reset release, RAM sweep and global settings
    if (release_due[dut]) begin
      rst_n[dut] = 1'b1;
      model_reset(dut);
      release_due[dut] = 1'b0;
    end
    init_active[dut] = sweep_left[dut] != 0;
    init_index[dut]  = INIT_W'(sweep_index[dut]);
    if (sweep_left[dut] != 0) begin
      sweep_left[dut]--;
      sweep_index[dut]++;
    end
    global_depth[dut] = global_depth_next[dut];
    global_rate[dut] = global_rate_next[dut];

    // Slice of last cycle's update, random filler otherwise
    slice[dut].threshold = $urandom;
    if (slice_due[dut]) begin
      slice[dut].token_depth = 8'(slice_update[dut].depth);
      slice[dut].token_shift = 5'(slice_update[dut].shift);
    end else begin
      slice[dut].token_depth = 8'($urandom);
      slice[dut].token_shift = 5'($urandom);
    end
    slice_due[dut] = 1'b0;

    // Stage 1 context
    early[dut] = ctx_t'($bits(ctx_t)'({$urandom, $urandom, $urandom, $urandom, $urandom}));
    early[dut].valid = issue;
    early[dut].instrument = INSTR_W'(instrument);
    if (issue) begin
      update_t update;
      update.instrument = instrument;
      update.depth = bucket_config[dut][instrument].depth;
      update.shift = bucket_config[dut][instrument].shift;
      update.resolve_cycle = cycle[dut] + longint'(LATENCY);
      in_flight[dut].push_back(update);
      slice_update[dut] = update;
      slice_due[dut] = 1'b1;
    end

    // Resolution of the update that entered 19 cycles ago
    #0.25;
    take = 0;
    if (in_flight[dut].size() != 0 && in_flight[dut][0].resolve_cycle == cycle[dut]) begin
      resolving   = in_flight[dut].pop_front();
      expected[0] = instrument_token(dut, resolving, 1) && global_token(dut, 1);
      expected[1] = instrument_token(dut, resolving, 2) && global_token(dut, 2);
      checks[dut]++;
      if (available[dut] !== expected) begin
        mismatches[dut]++;
        if (mismatches[dut] <= 8) begin
          $display(
              "  %s cycle %0d instrument %0d: available %b, expected %b (F - t %0d, D %0d, s 2^%0d, L %0d)",
              dut == FULL ? "full" : "reduced", cycle[dut], resolving.instrument, available[dut],
              expected, full_time[dut][resolving.instrument] - cycle[dut], resolving.depth,
              resolving.shift, level[dut]);
        end
      end
      if (expected == 2'b00 && resolving.depth != 0) begin
        empty_seen[dut]++;
      end
      elapsed = cycle[dut] - full_time[dut][resolving.instrument];
      if (elapsed > longint'(idle_mark[dut]) * 2) begin
        long_idle_seen[dut]++;
      end

      // Take what is offered, less now and then
      offered = expected[1] ? 2 : (expected[0] ? 1 : 0);
      take = ($urandom_range(99) < 70) ? offered : $urandom_range(offered);
      tokens[dut] += take;

      // F <= max(F, t) + taken * s, no take counted when D = 0
      if (full_time[dut][resolving.instrument] < cycle[dut]) begin
        full_time[dut][resolving.instrument] = cycle[dut];
      end
      if (resolving.depth != 0) begin
        full_time[dut][resolving.instrument] += longint'(take) * (longint'(1) << resolving.shift);
      end
    end
    taken[dut] = 2'(take);

    // Global level for the next cycle
    if (int'(global_depth[dut]) != depth_before[dut]) begin
      level[dut] = 256 * global_depth[dut];
    end else if (global_depth[dut] == '0) begin
      level[dut] = 0;
    end else begin
      level[dut] = level[dut] + 32'(global_rate[dut]);
      if (level[dut] > 256 * global_depth[dut]) begin
        level[dut] = 256 * global_depth[dut];
      end
      level[dut] = level[dut] - 256 * take;
    end
    depth_before[dut] = 32'(global_depth[dut]);
  endtask

  // Note whether the update entering now resolves right behind one of its own instrument
  function automatic bit follows(bit dut, int unsigned instrument);
    int unsigned last;
    last = in_flight[dut].size();
    return last != 0 && in_flight[dut][last-1].instrument == instrument
        && in_flight[dut][last-1].resolve_cycle == cycle[dut] + longint'(LATENCY);
  endfunction

  task automatic issue_update(bit dut, int unsigned instrument);
    if (follows(dut, instrument)) begin
      adjacent_seen[dut]++;
    end
    step(dut, 1'b1, instrument);
  endtask

  task automatic idle(bit dut, int unsigned cycles);
    repeat (cycles) step(dut, 1'b0, 0);
  endtask

  // Reset, sweep the RAM, and start traffic in the first cycle after the sweep
  task automatic reset_and_init(bit dut);
    @(negedge clk);
    cycle[dut]++;
    rst_n[dut] = 1'b0;
    early[dut] = '0;
    taken[dut] = '0;
    init_active[dut] = 1'b0;
    repeat (3) begin
      @(negedge clk);
      cycle[dut]++;
    end
    release_due[dut] = 1'b1;
    sweep_left[dut]  = instruments[dut];
    sweep_index[dut] = 0;
    idle(dut, instruments[dut]);
  endtask

  task automatic start_phase(bit dut);
    checks[dut] = 0;
    mismatches[dut] = 0;
    tokens[dut] = 0;
    empty_seen[dut] = 0;
    adjacent_seen[dut] = 0;
    long_idle_seen[dut] = 0;
  endtask

  task automatic end_phase(bit dut, string name);
    idle(dut, LATENCY + 2);
    $display(
        "tokens: %s: %0d resolutions, %0d back-to-back, %0d tokens, %0d empty, %0d long idle, %0d mismatches",
        name, checks[dut], adjacent_seen[dut], tokens[dut], empty_seen[dut], long_idle_seen[dut],
        mismatches[dut]);
    if (mismatches[dut] == 0 && checks[dut] != 0) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  task automatic draw_all_configs(bit dut);
    for (int instrument = 0; instrument < instruments[dut]; instrument++) begin
      bucket_config[dut][instrument] = draw_config(dut);
    end
  endtask

  // Uniform traffic over every instrument, with commits now and then
  task automatic phase_uniform(bit dut, string name, int unsigned cycles);
    start_phase(dut);
    for (int unsigned count = 0; count < cycles; count++) begin
      if ($urandom_range(199) == 0) begin
        bucket_config[dut][$urandom_range(instruments[dut]-1)] = draw_config(dut);
      end
      if ($urandom_range(9) != 0) begin
        issue_update(dut, $urandom_range(instruments[dut] - 1));
      end else begin
        idle(dut, 1);
      end
    end
    end_phase(dut, name);
  endtask

  // Runs of one hot instrument every cycle, then a mix of gaps from 1 to 20 cycles
  task automatic phase_hot(bit dut, string name, int unsigned runs);
    int unsigned hot;
    int unsigned others[3];
    start_phase(dut);
    for (int unsigned run = 0; run < runs; run++) begin
      hot = $urandom_range(instruments[dut] - 1);
      foreach (others[index]) begin
        others[index] = $urandom_range(instruments[dut] - 1);
      end
      bucket_config[dut][hot].depth = $urandom_range(5, 1);
      bucket_config[dut][hot].shift = $urandom_range(3);
      repeat ($urandom_range(
          60, 1
      )) begin
        issue_update(dut, hot);
      end
      repeat ($urandom_range(
          40, 5
      )) begin
        case ($urandom_range(
            3
        ))
          0: issue_update(dut, hot);
          1: issue_update(dut, others[$urandom_range(2)]);
          2: idle(dut, $urandom_range(20, 1));
          default: begin
            issue_update(dut, hot);
            idle(dut, $urandom_range(20, 1));
          end
        endcase
      end
      if ($urandom_range(3) == 0) begin
        bucket_config[dut][hot] = draw_config(dut);
      end
    end
    end_phase(dut, name);
  endtask

  // A few instruments interleaved, with commits that change size while updates are in flight
  task automatic phase_gaps(bit dut, string name, int unsigned cycles);
    int unsigned set[4];
    start_phase(dut);
    foreach (set[index]) begin
      set[index] = $urandom_range(instruments[dut] - 1);
      bucket_config[dut][set[index]].depth = $urandom_range(6, 1);
      bucket_config[dut][set[index]].shift = $urandom_range(4);
    end
    for (int unsigned count = 0; count < cycles; count++) begin
      if ($urandom_range(63) == 0) begin
        bit [INSTR_W-1:0] chosen;
        chosen = INSTR_W'(set[$urandom_range(3)]);
        bucket_config[dut][chosen].depth = $urandom_range(6);
        bucket_config[dut][chosen].shift = $urandom_range(5);
      end
      if ($urandom_range(1) == 0) begin
        issue_update(dut, set[$urandom_range(3)]);
      end else if ($urandom_range(7) == 0) begin
        idle(dut, $urandom_range(21, 1));
      end else begin
        idle(dut, 1);
      end
    end
    end_phase(dut, name);
  endtask

  // A tight global bucket whose depth and rate change under traffic
  task automatic phase_global(bit dut, string name, int unsigned cycles);
    start_phase(dut);
    for (int unsigned count = 0; count < cycles; count++) begin
      if ($urandom_range(299) == 0) begin
        case ($urandom_range(
            3
        ))
          0: global_depth_next[dut] = '0;
          1: global_depth_next[dut] = 16'($urandom_range(4, 1));
          2: global_depth_next[dut] = global_depth_next[dut];
          default: global_depth_next[dut] = 16'($urandom_range(40, 1));
        endcase
        global_rate_next[dut] = 9'($urandom_range(300));
      end
      if ($urandom_range(3) != 0) begin
        issue_update(dut, $urandom_range(instruments[dut] - 1));
      end else begin
        idle(dut, 1);
      end
    end
    global_depth_next[dut] = '0;
    end_phase(dut, name);
  endtask

  // Reset in mid-traffic and carry on from the first cycle after the sweep
  task automatic phase_reset(bit dut, string name, int unsigned rounds);
    start_phase(dut);
    for (int unsigned round = 0; round < rounds; round++) begin
      repeat ($urandom_range(
          200, 30
      )) begin
        issue_update(dut, $urandom_range(3));
      end
      reset_and_init(dut);
      repeat ($urandom_range(
          100, 30
      )) begin
        issue_update(dut, $urandom_range(3));
      end
    end
    end_phase(dut, name);
  endtask

  // Traffic in which some instruments stay idle across several wraps of the cycle count
  task automatic phase_skewed(bit dut, string name, int unsigned cycles);
    start_phase(dut);
    draw_all_configs(dut);
    for (int unsigned count = 0; count < cycles; count++) begin
      int unsigned pick;
      pick = $urandom_range(99999);
      if (pick < 60000) begin
        issue_update(dut, $urandom_range(3));
      end else if (pick < 60400) begin
        issue_update(dut, $urandom_range(11, 4));
      end else if (pick < 60420) begin
        issue_update(dut, $urandom_range(instruments[dut] - 1, 12));
      end else begin
        idle(dut, 1);
      end
    end
    end_phase(dut, name);
  endtask

  // Drain one bucket, leave it idle for a random time up to three wraps, then ask again
  task automatic phase_wrap(bit dut, string name, int unsigned rounds);
    int unsigned target;
    int unsigned quiet;
    int unsigned mark;
    mark = 32'(idle_mark[dut]);
    start_phase(dut);
    for (int unsigned round = 0; round < rounds; round++) begin
      target = instruments[dut] - 1;
      bucket_config[dut][target].depth = $urandom_range(255, 2);
      bucket_config[dut][target].shift = 6;
      while ((longint'(bucket_config[dut][target].depth) << bucket_config[dut][target].shift)
             >= idle_mark[dut]) begin
        bucket_config[dut][target].shift--;
      end
      repeat (bucket_config[dut][target].depth / 2 + 4) begin
        issue_update(dut, target);
      end
      case (round % 4)
        0: quiet = mark * 2 + $urandom_range(64);
        1: quiet = mark * 2 - $urandom_range(64);
        2: quiet = mark * 4 + $urandom_range(mark * 8);
        default: quiet = $urandom_range(mark * 12, 1);
      endcase
      for (int unsigned count = 0; count < quiet; count++) begin
        if ($urandom_range(3) == 0) begin
          issue_update(dut, $urandom_range(target - 1));
        end else begin
          idle(dut, 1);
        end
      end
      issue_update(dut, target);
      issue_update(dut, target);
    end
    end_phase(dut, name);
  endtask

  task automatic run_full();
    reset_and_init(FULL);
    draw_all_configs(FULL);
    phase_uniform(FULL, "full_uniform", 6000);
    phase_hot(FULL, "full_hot", 120);
    phase_gaps(FULL, "full_gaps", 6000);
    phase_global(FULL, "full_global", 6000);
    phase_reset(FULL, "full_reset", 3);
  endtask

  task automatic run_reduced();
    reset_and_init(REDUCED);
    draw_all_configs(REDUCED);
    phase_hot(REDUCED, "reduced_hot", 200);
    phase_skewed(REDUCED, "reduced_skewed", 400000);
    phase_wrap(REDUCED, "reduced_wrap", 12);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    instruments[FULL] = CFG_DEFAULT.instruments;
    instruments[REDUCED] = CFG_REDUCED.instruments;
    idle_mark[FULL] = 64'd1 << (CFG_DEFAULT.time_bits - 2);
    idle_mark[REDUCED] = 64'd1 << (CFG_REDUCED.time_bits - 2);
    for (int index = 0; index < DUTS; index++) begin
      bit dut;
      dut = 1'(index);
      rst_n[dut] = 1'b0;
      init_active[dut] = 1'b0;
      init_index[dut] = '0;
      early[dut] = '0;
      slice[dut] = '0;
      global_depth[dut] = '0;
      global_rate[dut] = '0;
      global_depth_next[dut] = '0;
      global_rate_next[dut] = '0;
      release_due[dut] = 1'b0;
      sweep_left[dut] = 0;
      sweep_index[dut] = 0;
      taken[dut] = '0;
      cycle[dut] = 0;
      model_reset(dut);
    end
    $display("tokens: seed %0d, full build %0d instruments and %0d time bits, reduced %0d and %0d",
             seed, CFG_DEFAULT.instruments, CFG_DEFAULT.time_bits, CFG_REDUCED.instruments,
             CFG_REDUCED.time_bits);

    fork
      run_full();
      run_reduced();
    join

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("token bucket unit test failed");
    end
    $finish;
  end

endmodule
