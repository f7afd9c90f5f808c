// Replay bit and scanner unit testbench

module tmq_decision_replay_tb;
  import tmq_pkg::*;

  localparam int unsigned DUTS = 3;
  localparam int unsigned MAX_INSTRUMENTS = 1 << INSTR_W;
  localparam int unsigned SETS = 4;
  localparam int unsigned EPOCH = CFG_DEFAULT.replay_epoch;

  // A mark shows more than one epoch and at most two epochs after the start of the first cycle
  // in which the bit is set with no entry since
  localparam longint MARK_EARLIEST = longint'(EPOCH) + 1;
  localparam longint MARK_LATEST = 2 * longint'(EPOCH);

  localparam cfg_t CFG_TWO_CHUNKS = '{
      instruments: 128,
      fill_window: 20,
      price_bits: 32,
      time_bits: 48,
      replay_epoch: 256
  };

  localparam cfg_t CFG_SMALL = '{
      instruments: 32,
      fill_window: 20,
      price_bits: 32,
      time_bits: 48,
      replay_epoch: 256
  };

  typedef logic [1:0] dut_t;

  typedef enum int {
    INGRESS_REAL,
    INGRESS_OPEN
  } ingress_mode_e;

  logic clk;
  // verilator lint_off SYNCASYNCNET
  // Each build's reset is asynchronous in the design and sampled by its assertions.
  logic [DUTS-1:0] rst_n;
  // verilator lint_on SYNCASYNCNET
  logic [DUTS-1:0] init_active;
  logic [MAX_INSTRUMENTS-1:0] bank_select[DUTS];
  entry_evt_t entry[DUTS];
  replay_drop_t replay_drop[DUTS];
  entry_evt_t [SETS-1:0] set[DUTS];
  logic [DUTS-1:0] pick_valid;
  logic [DUTS-1:0] pick_ready;
  logic [INSTR_W-1:0] pick_instrument[DUTS];
  logic [MAX_INSTRUMENTS-1:0] starved[DUTS];

  // Stimulus settings per build
  int unsigned instruments[DUTS];
  logic [MAX_INSTRUMENTS-1:0] instrument_mask[DUTS];
  logic [MAX_INSTRUMENTS-1:0] starved_last[DUTS];
  int unsigned chunks[DUTS];
  ingress_mode_e ingress_mode[DUTS];
  int unsigned beat_percent[DUTS];
  int unsigned beat_range[DUTS];
  int unsigned set_percent[DUTS];
  int unsigned ready_percent[DUTS];
  bit in_reset[DUTS];
  int unsigned sweep_left[DUTS];

  // Model: replay bits, the first cycle of each clean run, and the starvation rule
  longint cycle[DUTS];
  bit model_bit[DUTS][MAX_INSTRUMENTS];
  longint run_start[DUTS][MAX_INSTRUMENTS];
  logic [MAX_INSTRUMENTS-1:0] model_vector[DUTS];
  logic [MAX_INSTRUMENTS-1:0] armed_model[DUTS];
  logic [MAX_INSTRUMENTS-1:0] mark_pending[DUTS];
  logic [MAX_INSTRUMENTS-1:0] expected_starved[DUTS];
  logic [MAX_INSTRUMENTS-1:0] pending_flips[DUTS];
  longint first_cycle[DUTS];
  bit init_before[DUTS];
  longint rise_cycle[DUTS][MAX_INSTRUMENTS];
  longint fall_cycle[DUTS][MAX_INSTRUMENTS];
  longint wait_handshakes[DUTS][MAX_INSTRUMENTS];
  longint wait_cycle[DUTS][MAX_INSTRUMENTS];
  longint held_until[DUTS][MAX_INSTRUMENTS];
  longint handshakes[DUTS];

  // Ingress model
  bit reading[DUTS];
  bit holding[DUTS];
  int unsigned ingress_instrument[DUTS];
  longint hold_since[DUTS];
  entry_evt_t entry_next[DUTS];
  int unsigned injected[DUTS][SETS];

  // Outputs of the previous cycle
  bit valid_before[DUTS];
  bit ready_before[DUTS];
  logic [INSTR_W-1:0] instrument_before[DUTS];

  // Results per phase
  int unsigned errors[DUTS];
  int unsigned offers[DUTS];
  int unsigned marks[DUTS];
  longint worst_wait_offers[DUTS];
  longint worst_wait_cycles[DUTS];
  longint worst_mark[DUTS];
  longint first_mark[DUTS];
  int passed;
  int failed;

  tmq_decision_replay #(
      .CFG(CFG_DEFAULT)
  ) u_full (
      .clk              (clk),
      .rst_ni           (rst_n[0]),
      .init_active_i    (init_active[0]),
      .bank_select_i    (bank_select[0]),
      .entry_i          (entry[0]),
      .replay_drop_i    (replay_drop[0]),
      .set_i            (set[0]),
      .pick_valid_o     (pick_valid[0]),
      .pick_ready_i     (pick_ready[0]),
      .pick_instrument_o(pick_instrument[0]),
      .starved_o        (starved[0])
  );

  tmq_decision_replay #(
      .CFG(CFG_TWO_CHUNKS)
  ) u_two_chunks (
      .clk              (clk),
      .rst_ni           (rst_n[1]),
      .init_active_i    (init_active[1]),
      .bank_select_i    (bank_select[1][CFG_TWO_CHUNKS.instruments-1:0]),
      .entry_i          (entry[1]),
      .replay_drop_i    (replay_drop[1]),
      .set_i            (set[1]),
      .pick_valid_o     (pick_valid[1]),
      .pick_ready_i     (pick_ready[1]),
      .pick_instrument_o(pick_instrument[1]),
      .starved_o        (starved[1][CFG_TWO_CHUNKS.instruments-1:0])
  );

  tmq_decision_replay #(
      .CFG(CFG_SMALL)
  ) u_small (
      .clk              (clk),
      .rst_ni           (rst_n[2]),
      .init_active_i    (init_active[2]),
      .bank_select_i    (bank_select[2][CFG_SMALL.instruments-1:0]),
      .entry_i          (entry[2]),
      .replay_drop_i    (replay_drop[2]),
      .set_i            (set[2]),
      .pick_valid_o     (pick_valid[2]),
      .pick_ready_i     (pick_ready[2]),
      .pick_instrument_o(pick_instrument[2]),
      .starved_o        (starved[2][CFG_SMALL.instruments-1:0])
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  function automatic string build_name(dut_t dut);
    return $sformatf("%0d", instruments[dut]);
  endfunction

  task automatic report(dut_t dut, string message);
    errors[dut]++;
    if (errors[dut] <= 10) begin
      $display("  replay %s cycle %0d: %s", build_name(dut), cycle[dut], message);
    end
  endtask

  // Reset the model as the rules state it: every bit and mark clear
  task automatic model_reset(dut_t dut);
    for (int instrument = 0; instrument < MAX_INSTRUMENTS; instrument++) begin
      model_bit[dut][instrument] = 1'b0;
      run_start[dut][instrument] = cycle[dut];
      rise_cycle[dut][instrument] = -10;
      fall_cycle[dut][instrument] = -10;
      wait_handshakes[dut][instrument] = handshakes[dut];
      wait_cycle[dut][instrument] = cycle[dut];
      held_until[dut][instrument] = -10;
    end
    model_vector[dut] = '0;
    armed_model[dut] = '0;
    mark_pending[dut] = '0;
    expected_starved[dut] = '0;
    pending_flips[dut] = '0;
    reading[dut] = 1'b0;
    holding[dut] = 1'b0;
    entry_next[dut] = '0;
    valid_before[dut] = 1'b0;
    ready_before[dut] = 1'b0;
    for (int index = 0; index < SETS; index++) begin
      injected[dut][index] = MAX_INSTRUMENTS;
    end
  endtask

  // Apply one cycle's events to one instrument: a set wins over an entry of the same cycle
  task automatic apply(dut_t dut, logic [INSTR_W-1:0] instrument, bit set_event, bit entry_event);
    if (entry_event) begin
      armed_model[dut][instrument] = 1'b0;
      mark_pending[dut][instrument] = 1'b0;
      expected_starved[dut][instrument] = 1'b0;
      if (set_event) begin
        if (!model_bit[dut][instrument]) begin
          rise_cycle[dut][instrument] = cycle[dut];
          wait_handshakes[dut][instrument] = handshakes[dut];
          wait_cycle[dut][instrument] = cycle[dut];
        end
        model_bit[dut][instrument] = 1'b1;
        run_start[dut][instrument] = cycle[dut] + 1;
      end else if (model_bit[dut][instrument]) begin
        model_bit[dut][instrument]  = 1'b0;
        fall_cycle[dut][instrument] = cycle[dut];
      end
    end else if (set_event && !model_bit[dut][instrument]) begin
      model_bit[dut][instrument] = 1'b1;
      run_start[dut][instrument] = cycle[dut] + 1;
      rise_cycle[dut][instrument] = cycle[dut];
      wait_handshakes[dut][instrument] = handshakes[dut];
      wait_cycle[dut][instrument] = cycle[dut];
    end
    model_vector[dut][instrument] = model_bit[dut][instrument];
  endtask

  // Bit as the scanner saw it in the cycle before: events up to two cycles back
  function automatic bit bit_before(dut_t dut, logic [INSTR_W-1:0] instrument);
    if (model_bit[dut][instrument]) begin
      return rise_cycle[dut][instrument] <= cycle[dut] - 2;
    end
    return fall_cycle[dut][instrument] == cycle[dut] - 1;
  endfunction

  // Check the outputs of this cycle against the model of all earlier cycles
  task automatic check_outputs(dut_t dut);
    bit fresh;
    int unsigned instrument;
    longint waited;

    // Handshake stability
    if (valid_before[dut] && !ready_before[dut]) begin
      if (!pick_valid[dut] || pick_instrument[dut] !== instrument_before[dut]) begin
        report(dut, "pick changed before it was taken");
      end
    end

    // A new offer names a waiting instrument that ingress does not hold, within the bound
    fresh = pick_valid[dut] && (!valid_before[dut] || ready_before[dut]);
    if (fresh) begin
      instrument = int'(pick_instrument[dut]);
      offers[dut]++;
      if (instrument >= instruments[dut]) begin
        report(dut, $sformatf("pick of instrument %0d out of range", instrument));
      end else begin
        if (!bit_before(dut, INSTR_W'(instrument))) begin
          report(dut, $sformatf("pick of instrument %0d whose bit is clear", instrument));
        end
        if (cycle[dut] <= held_until[dut][instrument] + 1) begin
          report(dut, $sformatf("pick of instrument %0d while ingress holds it", instrument));
        end
        waited = handshakes[dut] - wait_handshakes[dut][instrument];
        if (waited > worst_wait_offers[dut]) begin
          worst_wait_offers[dut] = waited;
        end
        if (waited > longint'(instruments[dut])) begin
          report(dut, $sformatf("instrument %0d offered after %0d other picks", instrument, waited
                 ));
        end
        if (ingress_mode[dut] == INGRESS_OPEN) begin
          waited = cycle[dut] - wait_cycle[dut][instrument];
          if (waited > worst_wait_cycles[dut]) begin
            worst_wait_cycles[dut] = waited;
          end
          if (waited > longint'(instruments[dut]) + longint'(chunks[dut]) + 4) begin
            report(dut, $sformatf(
                   "instrument %0d offered %0d cycles after its bit was set", instrument, waited));
          end
        end
      end
    end

  endtask

  // Check the marks, which an entry reported in this cycle already masks
  task automatic check_marks(dut_t dut);
    if (((starved[dut] ^ expected_starved[dut]) & instrument_mask[dut]) !== '0) begin
      for (int index = 0; index < instruments[dut]; index++) begin
        if (starved[dut][index] !== expected_starved[dut][index]) begin
          report(dut, $sformatf(
                 "instrument %0d starved %b, expected %b (bit %b, clean run of %0d cycles)",
                 index,
                 starved[dut][index],
                 expected_starved[dut][index],
                 model_bit[dut][index],
                 cycle[dut] - run_start[dut][index]
                 ));
          break;
        end
      end
    end
  endtask

  // Note when each mark rose, for the report
  task automatic note_marks(dut_t dut, logic [MAX_INSTRUMENTS-1:0] previous);
    longint waited;
    for (int index = 0; index < instruments[dut]; index++) begin
      if (starved[dut][index] && !previous[index]) begin
        marks[dut]++;
        waited = cycle[dut] - run_start[dut][index];
        if (waited > worst_mark[dut]) begin
          worst_mark[dut] = waited;
        end
        if (waited < first_mark[dut]) begin
          first_mark[dut] = waited;
        end
        if (waited < MARK_EARLIEST || waited > MARK_LATEST) begin
          report(dut, $sformatf(
                 "instrument %0d marked after a clean run of %0d cycles", index, waited));
        end
      end
    end
  endtask

  function automatic int unsigned random_instrument(dut_t dut);
    return $urandom_range(instruments[dut] - 1);
  endfunction

  // Run one cycle: check the outputs, drive this cycle's events and advance the model
  task automatic step(dut_t dut, int unsigned forced_entry = MAX_INSTRUMENTS,
                      int unsigned forced_set = MAX_INSTRUMENTS, int unsigned flips = 0,
                      int unsigned forced_flip = MAX_INSTRUMENTS);
    logic [MAX_INSTRUMENTS-1:0] starved_before;
    bit set_event[MAX_INSTRUMENTS];
    bit beat;
    bit inject;
    bit handshake;
    int unsigned entry_instrument;
    bit entry_event;
    bit tick;
    logic [INSTR_W-1:0] flipped;

    @(negedge clk);
    cycle[dut]++;
    if (!in_reset[dut] && !init_active[dut]) begin
      check_outputs(dut);
    end
    in_reset[dut] = 1'b0;
    init_active[dut] = sweep_left[dut] != 0;
    if (sweep_left[dut] != 0) begin
      sweep_left[dut]--;
    end

    // Entry of the last cycle, as ingress reports it
    entry[dut] = entry_next[dut];
    #0.1;
    starved_before = starved_last[dut];
    starved_last[dut] = starved[dut];
    if (!in_reset[dut] && !init_active[dut]) begin
      check_marks(dut);
      note_marks(dut, starved_before);
    end

    // Ready as the ingress prefetch allows it
    if (ingress_mode[dut] == INGRESS_OPEN) begin
      pick_ready[dut] = 1'b1;
    end else begin
      pick_ready[dut] = !reading[dut] && !holding[dut] && !init_active[dut] &&
          ($urandom_range(99) < ready_percent[dut]);
    end
    handshake = pick_valid[dut] && pick_ready[dut];

    // A book beat or else an injection of the held replay
    beat = forced_entry < MAX_INSTRUMENTS || $urandom_range(99) < beat_percent[dut];
    inject = holding[dut] && !beat && cycle[dut] >= hold_since[dut];
    entry_event = beat || inject;
    if (forced_entry < MAX_INSTRUMENTS) begin
      entry_instrument = forced_entry;
    end else if (beat) begin
      entry_instrument = $urandom_range(beat_range[dut] - 1);
    end else begin
      entry_instrument = ingress_instrument[dut];
    end
    entry_next[dut].valid = entry_event && !init_active[dut];
    entry_next[dut].instrument = INSTR_W'(entry_instrument);

    // Sets from the fill path, decision, ack path and kill, a dropped replay and commit flips
    foreach (set_event[index]) begin
      set_event[index] = 1'b0;
    end
    for (int source = 0; source < SETS; source++) begin
      set[dut][source].valid = $urandom_range(99) < set_percent[dut];
      set[dut][source].instrument = INSTR_W'(random_instrument(dut));
      if (source == 1 && forced_set < MAX_INSTRUMENTS) begin
        set[dut][source].valid = 1'b1;
        set[dut][source].instrument = INSTR_W'(forced_set);
      end
    end
    replay_drop[dut].valid = injected[dut][2] < MAX_INSTRUMENTS && $urandom_range(9) == 0;
    replay_drop[dut].instrument = INSTR_W'(injected[dut][2]);
    // A commit sets the bits of this cycle, and bank select flips in the next one
    bank_select[dut] ^= pending_flips[dut];
    pending_flips[dut] = '0;
    if (!init_active[dut]) begin
      repeat (flips) begin
        flipped = INSTR_W'(random_instrument(dut));
        pending_flips[dut][flipped] = !pending_flips[dut][flipped];
      end
      if (forced_flip < MAX_INSTRUMENTS) begin
        pending_flips[dut][forced_flip] = 1'b1;
      end
    end
    if (!init_active[dut]) begin
      for (int source = 0; source < SETS; source++) begin
        if (set[dut][source].valid) begin
          set_event[set[dut][source].instrument] = 1'b1;
        end
      end
      if (replay_drop[dut].valid) begin
        set_event[replay_drop[dut].instrument] = 1'b1;
      end
      for (int index = 0; index < instruments[dut]; index++) begin
        if (pending_flips[dut][index]) begin
          set_event[index] = 1'b1;
        end
      end
    end

    // Advance the ingress model
    for (int index = SETS - 1; index > 0; index--) begin
      injected[dut][index] = injected[dut][index-1];
    end
    injected[dut][0] = inject ? ingress_instrument[dut] : MAX_INSTRUMENTS;
    if (inject) begin
      holding[dut] = 1'b0;
      held_until[dut][ingress_instrument[dut]] = cycle[dut];
    end
    if (reading[dut]) begin
      reading[dut] = 1'b0;
      if ($urandom_range(9) == 0) begin
        held_until[dut][ingress_instrument[dut]] = cycle[dut];
      end else begin
        holding[dut] = 1'b1;
        hold_since[dut] = cycle[dut] + 1;
      end
    end
    if (handshake) begin
      handshakes[dut]++;
      wait_handshakes[dut][pick_instrument[dut]] = handshakes[dut];
      wait_cycle[dut][pick_instrument[dut]] = cycle[dut];
      if (ingress_mode[dut] == INGRESS_REAL) begin
        reading[dut] = 1'b1;
        ingress_instrument[dut] = int'(pick_instrument[dut]);
        held_until[dut][ingress_instrument[dut]] = cycle[dut] + 1000000;
      end
    end

    // Tick in the first cycle after initialization and every epoch after it: take the marks of
    // the last epoch, and arm with the bits set at the start of this cycle
    if (init_before[dut] && !init_active[dut]) begin
      first_cycle[dut] = cycle[dut];
    end
    init_before[dut] = init_active[dut];
    tick = !init_active[dut] && (cycle[dut] - first_cycle[dut]) % longint'(EPOCH) == 0;
    if (tick) begin
      mark_pending[dut] = armed_model[dut];
      armed_model[dut]  = model_vector[dut];
    end

    // Advance the model bits
    if (!init_active[dut]) begin
      for (int index = 0; index < instruments[dut]; index++) begin
        if (set_event[index] || (entry_next[dut].valid && entry_instrument == index)) begin
          apply(dut, INSTR_W'(index), set_event[index],
                entry_next[dut].valid && entry_instrument == index);
        end
      end
    end
    if (tick) begin
      expected_starved[dut] |= mark_pending[dut];
    end
    valid_before[dut] = pick_valid[dut];
    ready_before[dut] = pick_ready[dut];
    instrument_before[dut] = pick_instrument[dut];
  endtask

  // Reset in any state, sweep, and drive events from the first cycle after the sweep
  task automatic reset_and_init(dut_t dut, int unsigned sweep);
    @(negedge clk);
    cycle[dut]++;
    in_reset[dut] = 1'b1;
    rst_n[dut] = 1'b0;
    entry[dut] = '0;
    replay_drop[dut] = '0;
    set[dut] = '0;
    pick_ready[dut] = 1'b0;
    repeat (3) begin
      @(negedge clk);
      cycle[dut]++;
    end
    rst_n[dut] = 1'b1;
    init_active[dut] = 1'b1;
    model_reset(dut);
    sweep_left[dut] = sweep;
    repeat (sweep) begin
      step(dut, MAX_INSTRUMENTS, MAX_INSTRUMENTS, $urandom_range(2));
    end
  endtask

  task automatic start_phase(dut_t dut);
    errors[dut] = 0;
    offers[dut] = 0;
    marks[dut] = 0;
    worst_wait_offers[dut] = 0;
    worst_wait_cycles[dut] = 0;
    worst_mark[dut] = 0;
    first_mark[dut] = 1 << 30;
  endtask

  // Let ingress replay everything, then check that every bit was served and nothing is offered
  task automatic drain(dut_t dut);
    int unsigned left;
    ingress_mode[dut]  = INGRESS_REAL;
    beat_percent[dut]  = 0;
    set_percent[dut]   = 0;
    ready_percent[dut] = 100;
    for (int unsigned count = 0; count < 8 * instruments[dut] + 100; count++) begin
      step(dut);
    end
    left = 0;
    for (int index = 0; index < instruments[dut]; index++) begin
      left += model_bit[dut][index];
    end
    if (left != 0 || pick_valid[dut] || starved[dut] != '0) begin
      report(dut, $sformatf(
             "after the drain %0d bits are set, pick valid %b, marks %0d",
             left,
             pick_valid[dut],
             $countones(
                 starved[dut]
             )
             ));
    end
  endtask

  task automatic end_phase(dut_t dut, string name);
    drain(dut);
    $display(
        "replay %s: %s: %0d offers, %0d marks (after %0d to %0d clean cycles), wait up to %0d picks and %0d cycles, %0d errors",
        build_name(dut), name, offers[dut], marks[dut], marks[dut] != 0 ? first_mark[dut] : 0,
        worst_mark[dut], worst_wait_offers[dut], worst_wait_cycles[dut], errors[dut]);
    if (errors[dut] == 0 && offers[dut] != 0) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  // Random sets, drops, commits and entries, with ingress holding each pick as it does
  task automatic phase_random(dut_t dut, int unsigned cycles);
    start_phase(dut);
    ingress_mode[dut] = INGRESS_REAL;
    for (int unsigned count = 0; count < cycles; count++) begin
      if (count % 500 == 0) begin
        beat_percent[dut]  = $urandom_range(90);
        set_percent[dut]   = $urandom_range(12);
        ready_percent[dut] = $urandom_range(100, 20);
      end
      step(dut, MAX_INSTRUMENTS, MAX_INSTRUMENTS, ($urandom_range(199) == 0) ? $urandom_range(40
           ) : 0);
    end
    end_phase(dut, "random");
  endtask

  // A set and an entry of one instrument in the same cycle: the set wins
  task automatic phase_set_wins(dut_t dut, int unsigned rounds);
    int unsigned target;
    start_phase(dut);
    ingress_mode[dut]  = INGRESS_REAL;
    beat_percent[dut]  = 0;
    set_percent[dut]   = 2;
    ready_percent[dut] = 50;
    for (int unsigned round = 0; round < rounds; round++) begin
      target = random_instrument(dut);
      case (round % 5)
        0: begin
          step(dut, MAX_INSTRUMENTS, target);
          repeat ($urandom_range(3)) step(dut);
          step(dut, target, target);
        end
        1: step(dut, target, target);
        2: begin
          step(dut, MAX_INSTRUMENTS, target);
          repeat ($urandom_range(3)) step(dut);
          step(dut, target);
        end
        3: step(dut, target, MAX_INSTRUMENTS, 0, target);
        default: begin
          step(dut, MAX_INSTRUMENTS, MAX_INSTRUMENTS, 0, target);
          step(dut, target);
        end
      endcase
      repeat ($urandom_range(30, 1)) step(dut);
    end
    end_phase(dut, "set_wins");
  endtask

  // Every bit set at once, taken as fast as offered: each is offered within one sweep
  task automatic phase_fairness(dut_t dut, int unsigned rounds);
    start_phase(dut);
    ingress_mode[dut]  = INGRESS_OPEN;
    beat_percent[dut]  = 0;
    ready_percent[dut] = 100;
    for (int unsigned round = 0; round < rounds; round++) begin
      set_percent[dut] = (round % 2 == 0) ? 0 : 20;
      step(dut, MAX_INSTRUMENTS, MAX_INSTRUMENTS, 4 * instruments[dut]);
      repeat (3 * instruments[dut]) step(dut);
      beat_percent[dut] = 100;
      repeat (4 * instruments[dut]) step(dut);
      beat_percent[dut] = 0;
    end
    end_phase(dut, "fairness");
  endtask

  // A beat every cycle holds replays off, so waiting instruments are marked starved. Beats go to
  // the lower half only, to leave the upper half without entries.
  task automatic phase_starvation(dut_t dut, int unsigned cycles);
    start_phase(dut);
    ingress_mode[dut] = INGRESS_REAL;
    beat_percent[dut] = 100;
    beat_range[dut] = instruments[dut] / 2;
    ready_percent[dut] = 100;
    for (int unsigned count = 0; count < cycles; count++) begin
      int unsigned flip;
      set_percent[dut] = (count % 700 < 20) ? 30 : 1;

      // Commit an instrument of the quiet half in the cycle before a tick now and then
      flip = MAX_INSTRUMENTS;
      if ((cycle[dut] + 2 - first_cycle[dut]) % longint'(EPOCH) == 0 && $urandom_range(
              1
          ) == 0) begin
        flip = $urandom_range(instruments[dut] - 1, instruments[dut] / 2);
      end
      step(dut, MAX_INSTRUMENTS, MAX_INSTRUMENTS, ($urandom_range(299) == 0) ? 3 : 0, flip);
    end
    beat_range[dut] = instruments[dut];
    end_phase(dut, "starvation");
  endtask

  // Reset in mid-traffic, then events in the first cycle after the sweep
  task automatic phase_reset(dut_t dut, int unsigned rounds);
    start_phase(dut);
    ingress_mode[dut] = INGRESS_REAL;
    for (int unsigned round = 0; round < rounds; round++) begin
      beat_percent[dut]  = 50;
      set_percent[dut]   = 10;
      ready_percent[dut] = 80;
      repeat ($urandom_range(800, 300)) step(dut);
      reset_and_init(dut, $urandom_range(40, 2));
      step(dut, random_instrument(dut), random_instrument(dut), 2);
      repeat ($urandom_range(700, 300)) step(dut);
    end
    end_phase(dut, "reset");
  endtask

  task automatic run_build(dut_t dut);
    reset_and_init(dut, 20);
    phase_random(dut, 20000);
    phase_set_wins(dut, 300);
    phase_fairness(dut, 2);
    phase_starvation(dut, 3000);
    phase_reset(dut, 3);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    instruments[0] = CFG_DEFAULT.instruments;
    instruments[1] = CFG_TWO_CHUNKS.instruments;
    instruments[2] = CFG_SMALL.instruments;
    for (int index = 0; index < DUTS; index++) begin
      dut_t dut;
      dut = dut_t'(index);
      chunks[dut] = (instruments[dut] + 63) / 64;
      starved_last[dut] = '0;
      instrument_mask[dut] = '0;
      for (int bit_index = 0; bit_index < instruments[dut]; bit_index++) begin
        instrument_mask[dut][bit_index] = 1'b1;
      end
      rst_n[dut] = 1'b0;
      init_active[dut] = 1'b0;
      bank_select[dut] = '0;
      entry[dut] = '0;
      replay_drop[dut] = '0;
      set[dut] = '0;
      pick_ready[dut] = 1'b0;
      ingress_mode[dut] = INGRESS_REAL;
      beat_percent[dut] = 0;
      beat_range[dut] = instruments[dut];
      set_percent[dut] = 0;
      ready_percent[dut] = 100;
      in_reset[dut] = 1'b1;
      init_before[dut] = 1'b1;
      first_cycle[dut] = 0;
      sweep_left[dut] = 0;
      cycle[dut] = 0;
      handshakes[dut] = 0;
      model_reset(dut);
    end
    $display("replay: seed %0d, builds of %0d, %0d and %0d instruments, epoch %0d cycles", seed,
             instruments[0], instruments[1], instruments[2], EPOCH);

    fork
      run_build(dut_t'(0));
      run_build(dut_t'(1));
      run_build(dut_t'(2));
    join

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("replay unit test failed");
    end
    $finish;
  end

endmodule
