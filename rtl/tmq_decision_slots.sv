// Request slot table

module tmq_decision_slots
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned SLOTS = CFG.slots,
    localparam int unsigned SI_W = $clog2(CFG.slots)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [GEN_W-1:0] generation_i,
    input logic             generation_step_i,

    input logic                   ack_i,
    input logic        [SI_W-1:0] ack_slot_i,
    input logic                   ack_install_i,
    input logic                   ack_clear_live_i,
    input ack_action_e            ack_action_i,
    input req_kind_e              ack_kind_i,

    input logic               fill_i,
    input logic [INSTR_W-1:0] fill_instrument_i,

    input logic          [INSTR_W-1:0]            decision_instrument_i,
    input logic          [        1:0]            alloc_i,
    input slot_alloc_t   [        1:0]            alloc_entry_i,
    input logic          [        1:0]            store_i,
    input logic          [        1:0]            clear_i,
    input logic          [        1:0][SLOTS-1:0] pending_slot_i,
    input slot_pending_t [        1:0]            pending_entry_i,

    input logic                           scan_alloc_i,
    input logic        [SIDE_INDEX_W-1:0] scan_side_index_i,
    input slot_alloc_t                    scan_entry_i,

    input logic kill_i,

    input logic                      load_i,
    input logic [SI_W-1:0]           load_slot_i,
    input logic                      sent_i,
    input logic [SI_W-1:0]           sent_slot_i,
    input logic [     1:0]           void_i,
    input logic [     1:0][SI_W-1:0] void_slot_i,

    output slot_t [SLOTS-1:0] slots_o,
    output logic  [   SI_W:0] free_count_o,
    output logic  [ SI_W-1:0] free_low_o,
    output logic  [ SI_W-1:0] free_high_o,
    output logic  [ SI_W-1:0] free_third_o,
    output logic  [SLOTS-1:0] freed_o,
    output logic  [SLOTS-1:0] unheld_o,
    output logic  [SLOTS-1:0] void_dropped_o,
    output logic  [SLOTS-1:0] fill_dropped_o,
    output logic              any_pending_cancel_o,
    output logic              any_kill_request_o
);

  slot_t [SLOTS-1:0] slots_q;
  slot_t [SLOTS-1:0] slots_d;
  logic  [   SI_W:0] free_count_q;
  logic  [SLOTS-1:0] freed;
  logic  [SLOTS-1:0] unheld;
  logic  [SLOTS-1:0] void_dropped;
  logic  [ SI_W-1:0] free_low;
  logic  [ SI_W-1:0] free_high;
  logic  [ SI_W-1:0] free_third;
  logic  [SLOTS-1:0] fill_dropped;
  logic  [   SI_W:0] frees;
  logic  [   SI_W:0] allocs;

  // Make a queued request from an allocation
  function automatic slot_t allocate(input slot_alloc_t entry, input logic [INSTR_W-1:0] instrument,
                                     input side_e side);
    slot_t result;
    result            = '0;
    result.busy       = 1'b1;
    result.status     = SLOT_QUEUED;
    result.instrument = instrument;
    result.side       = side;
    result.live       = entry.live;
    result.live_quote = entry.live_quote;
    result.request    = entry.request;
    return result;
  endfunction

  // Give every quote a pending cancel under the kill, and withdraw a queued quote
  function automatic slot_t convert(input slot_t entry, input logic [GEN_W-1:0] generation,
                                    output logic voided);
    slot_t result;
    result = entry;
    voided = 1'b0;
    if (entry.busy && entry.status != SLOT_VOID) begin
      if (entry.pending.valid) begin
        result.pending.cancel = 1'b1;
        result.pending.kill   = 1'b1;
      end else if (entry.request.kind != REQ_CANCEL) begin
        result.pending        = '0;
        result.pending.valid  = 1'b1;
        result.pending.cancel = 1'b1;
        result.pending.kill   = 1'b1;
      end
      if (result.pending.valid) begin
        result.pending.generation = generation;
        result.pending.seq_num    = '0;
      end
      if (entry.status == SLOT_QUEUED && entry.request.kind != REQ_CANCEL) begin
        result.pending.valid = 1'b0;
        if (entry.live) begin
          result.request.kind       = REQ_CANCEL;
          result.request.quote      = entry.live_quote;
          result.request.generation = generation;
          result.request.seq_num    = '0;
          result.request.released   = 1'b0;
          result.request.kill       = 1'b1;
        end else begin
          result.status = SLOT_VOID;
          voided = 1'b1;
        end
      end
    end
    return result;
  endfunction

  // Update every slot in parallel. The kill path does not wait for the decision, which is
  // idle under the kill.
  always_comb begin
    freed        = '0;
    unheld       = '0;
    void_dropped = '0;
    fill_dropped = '0;

    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_t entry;
      slot_t normal;
      slot_t killed;
      logic  voided;
      entry = slots_q[slot];

      // Apply the ack to its slot
      if (ack_i && 32'(ack_slot_i) == slot) begin
        if (ack_install_i) begin
          entry.live       = 1'b1;
          entry.live_quote = entry.request.quote;
        end else if (ack_clear_live_i) begin
          entry.live = 1'b0;
        end
        unique case (ack_action_i)
          ACK_RELEASE_QUOTE: begin
            entry.request.kind       = ack_kind_i;
            entry.request.quote      = entry.pending.quote;
            entry.request.generation = entry.pending.generation;
            entry.request.seq_num    = entry.pending.seq_num;
            entry.request.released   = 1'b1;
            entry.request.kill       = 1'b0;
            entry.status             = SLOT_QUEUED;
          end
          ACK_RELEASE_CANCEL: begin
            entry.request.kind       = REQ_CANCEL;
            entry.request.quote      = entry.live_quote;
            entry.request.generation = entry.pending.generation;
            entry.request.seq_num    = entry.pending.seq_num;
            entry.request.released   = 1'b1;
            entry.request.kill       = entry.pending.kill;
            entry.status             = SLOT_QUEUED;
          end
          default: begin
            entry.busy  = 1'b0;
            freed[slot] = 1'b1;
          end
        endcase
        entry.pending.valid = 1'b0;
      end

      // Drop the pending quotes of a filled instrument
      if (fill_i && entry.busy && entry.instrument == fill_instrument_i && entry.pending.valid
          && !entry.pending.cancel) begin
        entry.pending.valid = 1'b0;
        fill_dropped[slot]  = 1'b1;
      end

      // Write every allocation into its free slot whatever the decision, and let only the busy
      // bit wait for it, to keep the late issue signals off the wide slot write
      normal = entry;
      if (!slots_q[slot].busy) begin
        if (32'(free_low) == slot) begin
          normal      = allocate(alloc_entry_i[SIDE_BID], decision_instrument_i, SIDE_BID);
          normal.busy = alloc_i[SIDE_BID];
        end else if (32'(free_high) == slot) begin
          normal      = allocate(alloc_entry_i[SIDE_ASK], decision_instrument_i, SIDE_ASK);
          normal.busy = alloc_i[SIDE_ASK];
        end else if (32'(free_third) == slot) begin
          normal = allocate(scan_entry_i, scan_side_index_i[SIDE_INDEX_W-1:1],
                            side_e'(scan_side_index_i[0]));
          normal.busy = scan_alloc_i;
        end
      end
      for (int unsigned side = 0; side < 2; side++) begin
        if (pending_slot_i[side][slot] && store_i[side]) begin
          normal.pending = pending_entry_i[side];
        end else if (pending_slot_i[side][slot] && clear_i[side]) begin
          normal.pending.valid = 1'b0;
        end
      end

      // Convert for the kill the slots as the ack and fill left them
      killed = convert(entry, generation_i, voided);
      if (!slots_q[slot].busy) begin
        killed = normal;
        voided = 1'b0;
      end
      if (kill_i) begin
        entry = killed;
        unheld[slot] = voided;
        void_dropped[slot] = voided;
      end else begin
        entry = normal;
      end

      // Count the commits seen since each pending quote was computed
      if (generation_step_i && entry.pending.commits != 2'd2) begin
        entry.pending.commits = entry.pending.commits + 2'd1;
      end

      // Track the port
      if (load_i && 32'(load_slot_i) == slot) begin
        entry.status = SLOT_PORT;
      end
      if (sent_i && 32'(sent_slot_i) == slot) begin
        entry.status = SLOT_SENT;
      end
      if ((void_i[0] && 32'(void_slot_i[0]) == slot) || (void_i[1] && 32'(void_slot_i[1]) == slot)) begin
        entry.busy = 1'b0;
      end
      slots_d[slot] = entry;
    end

    frees  = (SI_W + 1)'(freed != '0) + (SI_W + 1)'(void_i[0]) + (SI_W + 1)'(void_i[1]);
    allocs = (SI_W + 1)'(alloc_i[0]) + (SI_W + 1)'(alloc_i[1]) + (SI_W + 1)'(scan_alloc_i);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        slots_q[slot] <= '0;
      end
      free_count_q <= (SI_W + 1)'(SLOTS);
    end else begin
      slots_q      <= slots_d;
      free_count_q <= free_count_q + frees - allocs;
    end
  end

  // Find the lowest, highest and second lowest free slot
  always_comb begin
    free_low   = '0;
    free_high  = '0;
    free_third = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!slots_q[slot].busy) begin
        free_low = SI_W'(slot);
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slots_q[slot].busy) begin
        free_high = SI_W'(slot);
      end
    end
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!slots_q[slot].busy && SI_W'(slot) != free_low) begin
        free_third = SI_W'(slot);
      end
    end
  end

  assign free_low_o   = free_low;
  assign free_high_o  = free_high;
  assign free_third_o = free_third;

  // Report what the kill drain waits for
  always_comb begin
    any_pending_cancel_o = 1'b0;
    any_kill_request_o   = 1'b0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (slots_q[slot].busy && slots_q[slot].pending.valid && slots_q[slot].pending.cancel) begin
        any_pending_cancel_o = 1'b1;
      end
      if (slots_q[slot].busy && slots_q[slot].status != SLOT_VOID && slots_q[slot].request.kill) begin
        any_kill_request_o = 1'b1;
      end
    end
  end

  assign slots_o        = slots_q;
  assign free_count_o   = free_count_q;
  assign freed_o        = freed;
  assign unheld_o       = freed | unheld;
  assign void_dropped_o = void_dropped;
  assign fill_dropped_o = fill_dropped;

  // Check the invariants
  logic [SI_W:0] free_popcount;
  always_comb begin
    free_popcount = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      free_popcount = free_popcount + (SI_W + 1)'(!slots_q[slot].busy);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) free_popcount == free_count_q)
  else $error("tmq_decision_slots: free count out of step with the table");

  for (genvar first = 0; first < SLOTS; first++) begin : g_unique
    for (genvar second = first + 1; second < SLOTS; second++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_ni)
        !(slots_q[first].busy && slots_q[second].busy
          && slots_q[first].status != SLOT_VOID && slots_q[second].status != SLOT_VOID
          && slots_q[first].instrument == slots_q[second].instrument
          && slots_q[first].side == slots_q[second].side))
      else $error("tmq_decision_slots: two slots hold one side");
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) ack_i |-> slots_q[ack_slot_i].busy
                   && slots_q[ack_slot_i].status == SLOT_SENT)
  else $error("tmq_decision_slots: ack applied to a slot that was not sent");

  assert property (@(posedge clk) disable iff (!rst_ni) alloc_i[SIDE_BID] |-> free_count_q >= 1)
  else $error("tmq_decision_slots: bid allocation without a free slot");

  assert property (@(posedge clk) disable iff (!rst_ni) alloc_i[SIDE_ASK] |-> free_count_q >= 2)
  else $error("tmq_decision_slots: ask allocation without two free slots");

  assert property (@(posedge clk) disable iff (!rst_ni) scan_alloc_i |-> free_count_q >= 3)
  else $error("tmq_decision_slots: scanner allocation without three free slots");

  assert property (@(posedge clk) disable iff (!rst_ni) (!store_i[0] || $onehot(
      pending_slot_i[0]
  )) && (!store_i[1] || $onehot(
      pending_slot_i[1]
  )))
  else $error("tmq_decision_slots: pending entry without exactly one slot");

  for (genvar side = 0; side < 2; side++) begin : g_pending_owner
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assert property (@(posedge clk) disable iff (!rst_ni)
        store_i[side] && pending_slot_i[side][slot]
        |-> slots_d[slot].busy && slots_d[slot].instrument == decision_instrument_i
            && slots_d[slot].side == side_e'(side))
      else $error("tmq_decision_slots: pending entry written into a slot of another side");
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni)
    load_i |-> slots_q[load_slot_i].busy && slots_q[load_slot_i].status == SLOT_QUEUED)
  else $error("tmq_decision_slots: load of a slot that was not queued");

  assert property (@(posedge clk) disable iff (!rst_ni)
    sent_i |-> slots_q[sent_slot_i].busy && slots_q[sent_slot_i].status == SLOT_PORT)
  else $error("tmq_decision_slots: handshake of a slot that was not on the port");

endmodule
