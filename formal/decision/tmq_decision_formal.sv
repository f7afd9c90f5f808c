// Decision unit proof harness

// Yosys reads the wrapper first, with the unit's own assertions ignored, because read_slang
// refuses their implications. The harness then instantiates the wrapper as an elaborated module.
`ifdef TMQ_FORMAL_DUT

module tmq_decision_formal_dut
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned SLOTS = 4,
    parameter int unsigned PB = 4,
    localparam int unsigned SI_W = $clog2(SLOTS)
) (
    input  logic                   clk,
    input  logic                   rst_ni,
    input  logic                   init_active_i,
    input  logic [INIT_W-1:0]      init_index_i,
    input  cons_t                  cons_i,
    output logic                   slice_read_o,
    output logic [INSTR_W:0]       slice_addr_o,
    input  dec_slice_t             slice_i,
    input  fill_evt_t              fill_evt_i,
    input  logic [INSTRUMENTS-1:0] bank_select_i,
    input  logic [GEN_W-1:0]       generation_i,
    input  logic                   kill_i,
    output logic                   kill_draining_o,
    input  logic [15:0]            global_depth_i,
    input  logic [8:0]             global_rate_i,
    output logic                   req_valid_o,
    input  logic                   req_ready_i,
    output req_t                   req_o,
    input  logic                   ack_valid_i,
    output logic                   ack_ready_o,
    input  ack_t                   ack_i,
    output events_t                events_o,
    output slot_t [SLOTS-1:0]      slots_o,
    output logic [SI_W:0]          free_count_o,
    output logic                   decided_o,
    output logic [INSTR_W-1:0]     decided_instrument_o,
    output action_e [1:0]          decided_action_o,
    output logic [2*INSTRUMENTS-1:0] owed_o,
    output logic [2*INSTRUMENTS-1:0] live_o,
    output logic [SIDE_INDEX_W-1:0] pick_index_o,
    output logic [SIDE_INDEX_W-1:0] candidate_index_o,
    output logic [7:0]             mask_chunk_o,
    output logic [7:0]             next_chunk_o,
    output logic [3:0][SI_W-1:0]   direct_slot_o,
    output logic [1:0]             direct_head_o,
    output logic [2:0]             direct_count_o,
    output logic [SLOTS-1:0][SI_W-1:0] release_slot_o,
    output logic [SI_W-1:0]        release_head_o,
    output logic [SI_W:0]          release_count_o,
    output logic                   port_valid_o,
    output logic [SI_W-1:0]        port_slot_o
);

  localparam cfg_t FORMAL_CFG = '{
      instruments: INSTRUMENTS,
      slots: SLOTS,
      slot_reserve: 1,
      fill_window: 4,
      price_bits: PB,
      time_bits: 48,
      replay_epoch: 256
  };

  tmq_decision #(
      .CFG(FORMAL_CFG)
  ) u_decision (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .init_active_i  (init_active_i),
      .init_index_i   (init_index_i),
      .cons_i         (cons_i),
      .slice_read_o   (slice_read_o),
      .slice_addr_o   (slice_addr_o),
      .slice_i        (slice_i),
      .fill_evt_i     (fill_evt_i),
      .bank_select_i  (bank_select_i),
      .generation_i   (generation_i),
      .kill_i         (kill_i),
      .kill_draining_o(kill_draining_o),
      .global_depth_i (global_depth_i),
      .global_rate_i  (global_rate_i),
      .req_valid_o    (req_valid_o),
      .req_ready_i    (req_ready_i),
      .req_o          (req_o),
      .ack_valid_i    (ack_valid_i),
      .ack_ready_o    (ack_ready_o),
      .ack_i          (ack_i),
      .events_o       (events_o)
  );

  // Bring out the slot table
  assign slots_o      = u_decision.u_slots.slots_q;
  assign free_count_o = u_decision.u_slots.free_count_q;

  // Bring out the decision of each resolution and the owed flags
  assign decided_o            = u_decision.u_resolve.active;
  assign decided_instrument_o = u_decision.s20_q.instrument;
  assign decided_action_o     = u_decision.u_resolve.action;
  assign owed_o               = u_decision.u_flags.owed_q;
  assign live_o               = u_decision.u_flags.live_q;

  // Bring out the scanner position
  assign pick_index_o      = u_decision.u_scanner.pick_index;
  assign candidate_index_o = u_decision.u_scanner.candidate_index_q;
  assign mask_chunk_o      = 8'(u_decision.u_scanner.mask_chunk_q);
  assign next_chunk_o      = 8'(u_decision.u_scanner.next_chunk_q);

  // Bring out the send queues and the port register
  for (genvar entry = 0; entry < 4; entry++) begin : g_direct
    assign direct_slot_o[entry] = u_decision.u_output.direct_q[entry].slot;
  end
  for (genvar entry = 0; entry < SLOTS; entry++) begin : g_release
    assign release_slot_o[entry] = u_decision.u_output.release_q[entry].slot;
  end
  assign direct_head_o   = u_decision.u_output.direct_head_q;
  assign direct_count_o  = u_decision.u_output.direct_count_q;
  assign release_head_o  = u_decision.u_output.release_head_q;
  assign release_count_o = u_decision.u_output.release_count_q;
  assign port_valid_o    = u_decision.u_output.port_valid_q;
  assign port_slot_o     = u_decision.u_output.port_slot_q;

endmodule

`else

module tmq_decision_formal
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned SLOTS = 4,
    parameter int unsigned PB = 4
) (
    input logic        clk,
    input logic        rst_ni,
    input cons_t       cons_in,
    input dec_slice_t  slice_in,
    input fill_evt_t   fill_in,
    input logic [INSTRUMENTS-1:0] bank_select_in,
    input logic [GEN_W-1:0] generation_in,
    input logic        kill_in,
    input logic [15:0] global_depth_in,
    input logic [8:0]  global_rate_in,
    input logic        req_ready_in,
    input logic        ack_valid_in,
    input ack_t        ack_in
);

  localparam int unsigned SI_W = $clog2(SLOTS);
  localparam int unsigned INIT_CYCLES = 2 * INSTRUMENTS;
  localparam int unsigned DIRECT_DEPTH = 4;
  localparam int unsigned CHUNK_W = (2 * INSTRUMENTS < 64) ? 2 * INSTRUMENTS : 64;
  localparam logic [PRICE_W-1:0] PRICE_LIMIT = PRICE_W'(1) << PB;

  logic                started;
  logic [INIT_W-1:0]   init_count;
  logic                init_active;
  logic                running;
  dec_slice_t          slice_q;

  // Unused outputs
  /* verilator lint_off UNUSEDSIGNAL */
  logic                slice_read;
  logic [INSTR_W:0]    slice_addr;
  logic                kill_draining;
  events_t             events;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                req_valid;
  req_t                req;
  logic                ack_ready;
  slot_t [SLOTS-1:0]   slots;
  logic  [SI_W:0]      free_count;
  logic  [SI_W:0]      busy_count;
  logic                decided;
  logic [INSTR_W-1:0]  decided_instrument;
  action_e [1:0]       decided_action;
  logic [2*INSTRUMENTS-1:0] owed;
  logic [2*INSTRUMENTS-1:0] live;
  logic [SIDE_INDEX_W-1:0] pick_index;
  logic [SIDE_INDEX_W-1:0] candidate_index;
  logic [7:0]          mask_chunk;
  logic [7:0]          next_chunk;
  logic [DIRECT_DEPTH-1:0][SI_W-1:0] direct_slot;
  logic [1:0]          direct_head;
  logic [2:0]          direct_count;
  logic [SLOTS-1:0][SI_W-1:0] release_slot;
  logic [SI_W-1:0]     release_head;
  logic [SI_W:0]       release_count;
  logic                port_valid;
  logic [SI_W-1:0]     port_slot;

  // Run the initialization sweep once after reset
  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    slice_q <= slice_in;
    if (!rst_ni) begin
      init_count <= '0;
    end else if (init_active) begin
      init_count <= init_count + 1'b1;
    end
  end

  assign init_active = started && rst_ni && (32'(init_count) < INIT_CYCLES);
  assign running     = started && rst_ni && !init_active;

  tmq_decision_formal_dut u_dut (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .init_active_i  (init_active),
      .init_index_i   (init_count),
      .cons_i         (cons_in),
      .slice_read_o   (slice_read),
      .slice_addr_o   (slice_addr),
      .slice_i        (slice_q),
      .fill_evt_i     (fill_in),
      .bank_select_i  (bank_select_in),
      .generation_i   (generation_in),
      .kill_i         (kill_in),
      .kill_draining_o(kill_draining),
      .global_depth_i (global_depth_in),
      .global_rate_i  (global_rate_in),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready_in),
      .req_o          (req),
      .ack_valid_i    (ack_valid_in),
      .ack_ready_o    (ack_ready),
      .ack_i          (ack_in),
      .events_o       (events),
      .slots_o        (slots),
      .free_count_o   (free_count),
      .decided_o      (decided),
      .decided_instrument_o(decided_instrument),
      .decided_action_o(decided_action),
      .owed_o         (owed),
      .live_o         (live),
      .pick_index_o   (pick_index),
      .candidate_index_o(candidate_index),
      .mask_chunk_o   (mask_chunk),
      .next_chunk_o   (next_chunk),
      .direct_slot_o  (direct_slot),
      .direct_head_o  (direct_head),
      .direct_count_o (direct_count),
      .release_slot_o (release_slot),
      .release_head_o (release_head),
      .release_count_o(release_count),
      .port_valid_o   (port_valid),
      .port_slot_o    (port_slot)
  );

  // Registered history of the ports
  logic               past_running;
  logic               past_req_valid;
  logic               past_req_ready;
  req_t               past_req;
  logic               past_ack_valid;
  ack_t               past_ack;
  logic [GEN_W-1:0]   past_generation;
  logic [INSTRUMENTS-1:0] past_bank_select;
  logic [3:0]         kill_history;
  logic [1:0]         ack_taken;
  ack_t [1:0]         ack_history;

  initial begin
    past_running = 1'b0;
    kill_history = '0;
    ack_taken    = '0;
  end

  always @(posedge clk) begin
    past_running     <= running;
    past_req_valid   <= req_valid;
    past_req_ready   <= req_ready_in;
    past_req         <= req;
    past_ack_valid   <= ack_valid_in;
    past_ack         <= ack_in;
    past_generation  <= generation_in;
    past_bank_select <= bank_select_in;
    kill_history     <= {kill_history[2:0], kill_in && running};
    ack_taken        <= {ack_taken[0], ack_valid_in && ack_ready && running};
    ack_history      <= {ack_history[0], ack_in};
  end

  // Environment
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    // Nothing arrives before the sweep ends, and reset clears the kill
    if (!running) begin
      assume (!cons_in.ctx.valid);
      assume (!fill_in.valid);
      assume (!kill_in);
      assume (!ack_valid_in);
      assume (generation_in == '0);
      assume (bank_select_in == '0);
    end

    // Updates and fills name configured instruments, with prices and sizes in the reduced width
    assume (32'(cons_in.ctx.instrument) < INSTRUMENTS);
    assume (32'(fill_in.instrument) < INSTRUMENTS);
    assume (cons_in.bid_price < PRICE_LIMIT);
    assume (cons_in.ask_price < PRICE_LIMIT);
    assume (cons_in.bid_size < PRICE_LIMIT);
    assume (cons_in.ask_size < PRICE_LIMIT);
    assume (slice_in.threshold < PRICE_LIMIT);

    // Commits step the generation by one and flip bank selects only with it
    if (past_running) begin
      assume (generation_in == past_generation || generation_in == past_generation + 1'b1);
      if (generation_in == past_generation) begin
        assume (bank_select_in == past_bank_select);
      end
    end

    // An ack beat holds until its handshake
    if (past_running && past_ack_valid && !ack_ready) begin
      assume (ack_valid_in && ack_in == past_ack);
    end
  end

  // Count the busy slots

  always_comb begin
    busy_count = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      busy_count = busy_count + (SI_W + 1)'(slots[slot].busy);
    end
  end

  // Classify the ack resolving in this cycle against its slot
  logic          ack_due;
  logic [SI_W-1:0] ack_slot;
  slot_t         ack_entry;
  logic          ack_matches;
  logic          ack_foreign;
  logic          past_ack_matches;
  logic          past_ack_foreign;
  logic [SI_W-1:0] past_ack_slot;
  slot_t         past_ack_entry;

  assign ack_due   = ack_taken[1] && 32'(ack_history[1].slot) < SLOTS;
  assign ack_slot  = SI_W'(ack_history[1].slot);
  assign ack_entry = slots[ack_slot];
  assign ack_matches = ack_due && ack_entry.busy && ack_entry.status == SLOT_SENT
                    && ack_entry.instrument == ack_history[1].instrument
                    && ack_entry.side == ack_history[1].side;
  assign ack_foreign = ack_due && ack_entry.busy && ack_entry.status == SLOT_SENT
                    && !(ack_entry.instrument == ack_history[1].instrument
                         && ack_entry.side == ack_history[1].side);

  initial begin
    past_ack_matches = 1'b0;
    past_ack_foreign = 1'b0;
  end

  always @(posedge clk) begin
    past_ack_matches <= ack_matches && running;
    past_ack_foreign <= ack_foreign && running;
    past_ack_slot    <= ack_slot;
    past_ack_entry   <= ack_entry;
  end

  // Remember the cancels decided in this resolution
  logic [1:0]         past_cancel;
  logic [INSTR_W-1:0] past_cancel_instrument;
  logic [1:0]         cancel_kept;

  initial past_cancel = '0;

  always @(posedge clk) begin
    for (int unsigned side = 0; side < 2; side++) begin
      past_cancel[side] <= running && decided && decided_action[side] == ACT_CANCEL;
    end
    past_cancel_instrument <= decided_instrument;
  end

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      cancel_kept[side] = owed[{past_cancel_instrument[$clog2(INSTRUMENTS)-1:0], 1'(side)}];
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (slots[slot].busy && slots[slot].status != SLOT_VOID
            && slots[slot].instrument == past_cancel_instrument
            && slots[slot].side == side_e'(side)
            && (slots[slot].request.kind == REQ_CANCEL
                || (slots[slot].pending.valid && slots[slot].pending.cancel))) begin
          cancel_kept[side] = 1'b1;
        end
      end
    end
  end

  slot_t ack_after;
  assign ack_after = slots[past_ack_slot];

  // Properties
  always_comb begin
    if (running) begin
      // One slot per side in flight
      for (int unsigned first = 0; first < SLOTS; first++) begin
        for (int unsigned second = first + 1; second < SLOTS; second++) begin
          assert (!(slots[first].busy && slots[second].busy
                    && slots[first].status != SLOT_VOID && slots[second].status != SLOT_VOID
                    && slots[first].instrument == slots[second].instrument
                    && slots[first].side == slots[second].side));
        end
      end

      // Busy and free slots add up to the table
      assert (busy_count + free_count == (SI_W + 1)'(SLOTS));

      // A good ack frees its slot or moves it to the released request
      if (past_ack_matches) begin
        assert (!ack_after.busy
                || (ack_after.status == SLOT_QUEUED && ack_after.request.released
                    && ack_after.instrument == past_ack_entry.instrument
                    && ack_after.side == past_ack_entry.side));
      end

      // A foreign ack leaves the sent slot as it was
      if (past_ack_foreign) begin
        assert (ack_after.busy && ack_after.status == SLOT_SENT
                && ack_after.instrument == past_ack_entry.instrument
                && ack_after.side == past_ack_entry.side);
      end

      // A cancel decided for a live side is issued, pending or owed
      for (int unsigned side = 0; side < 2; side++) begin
        if (past_running && past_cancel[side]) begin
          assert (cancel_kept[side]);
        end
      end

      // A request beat holds until its handshake
      if (past_running && past_req_valid && !past_req_ready) begin
        assert (req_valid && req == past_req);
      end

      // No quote becomes valid from cycle k+4 of a kill written in cycle k
      if (kill_in && kill_history[2:0] == 3'b111 && req_valid
          && (!past_req_valid || past_req_ready)) begin
        assert (req.kind == REQ_CANCEL);
      end
    end
  end

  // Count the queue entries of each slot
  logic [SLOTS-1:0][7:0] queued;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      queued[slot] = '0;
      for (int unsigned entry = 0; entry < DIRECT_DEPTH; entry++) begin
        if (entry < 32'(direct_count)
            && 32'(direct_slot[2'(direct_head + 2'(entry))]) == slot) begin
          queued[slot] = queued[slot] + 8'd1;
        end
      end
      for (int unsigned entry = 0; entry < SLOTS; entry++) begin
        if (entry < 32'(release_count)
            && 32'(release_slot[SI_W'(release_head + SI_W'(entry))]) == slot) begin
          queued[slot] = queued[slot] + 8'd1;
        end
      end
    end
  end

  // Invariants that carry the induction
  always_comb begin
    if (started && rst_ni && !running) begin
      assert (busy_count == '0 && free_count == (SI_W + 1)'(SLOTS));
      assert (direct_count == '0 && release_count == '0 && !port_valid);
      assert (live == '0 && owed == '0);
    end
    if (running) begin
      assert (direct_count <= 3'd3);
      assert (32'(release_count) <= SLOTS);
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        assert (queued[slot] == ((slots[slot].busy && (slots[slot].status == SLOT_QUEUED
                                  || slots[slot].status == SLOT_VOID)) ? 8'd1 : 8'd0));
        assert ((slots[slot].busy && slots[slot].status == SLOT_PORT)
                == (port_valid && 32'(port_slot) == slot));
        if (slots[slot].busy && slots[slot].status != SLOT_VOID) begin
          assert (32'(slots[slot].instrument) < INSTRUMENTS);
          assert (slots[slot].live == live[2 * 32'(slots[slot].instrument) + 32'(slots[slot].side)]);
        end
      end
      assert (req_valid == port_valid);
    end
    if (started && rst_ni) begin
      assert (32'(pick_index) < 2 * INSTRUMENTS);
      assert (32'(candidate_index) < 2 * INSTRUMENTS);
      assert (32'(mask_chunk) * CHUNK_W < 2 * INSTRUMENTS);
      assert (32'(next_chunk) * CHUNK_W < 2 * INSTRUMENTS);
    end
  end

  // Reachability
  always_comb begin
    if (running) begin
      cover (busy_count == (SI_W + 1)'(SLOTS));
      cover (past_ack_matches && !ack_after.busy);
      cover (past_ack_matches && ack_after.busy && ack_after.request.released);
      cover (past_ack_foreign);
      cover (req_valid && req.kind == REQ_REPLACE);
      cover (past_cancel != '0 && owed != '0);
      cover (kill_in && kill_history == 4'b1111 && req_valid && !past_req_valid
             && req.kind == REQ_CANCEL);
    end
  end

endmodule

`endif
