// Replay bits, replay scanner and starvation marks

module tmq_decision_replay
  import tmq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    // Copies of the pick on its port, one per group of the ingress's book store
    parameter int unsigned PICK_COPIES = 1,
    localparam int unsigned INSTRUMENTS = CFG.instruments,
    localparam int unsigned AW = $clog2(CFG.instruments),
    localparam int unsigned CHUNK_W = (INSTRUMENTS < 64) ? INSTRUMENTS : 64,
    localparam int unsigned CHUNKS = INSTRUMENTS / CHUNK_W,
    localparam int unsigned CHUNK_INDEX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1,
    localparam int unsigned OFFSET_W = $clog2(CHUNK_W),
    localparam int unsigned EPOCH_W = $clog2(CFG.replay_epoch)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic init_active_i,

    input logic         [INSTRUMENTS-1:0] bank_select_i,
    input entry_evt_t                     entry_i,
    input replay_drop_t                   replay_drop_i,
    input entry_evt_t   [            3:0] set_i,

    output logic                                pick_valid_o,
    input  logic                                pick_ready_i,
    output logic [PICK_COPIES-1:0][INSTR_W-1:0] pick_instrument_o,

    output logic [INSTRUMENTS-1:0] starved_o
);

  localparam int unsigned SETS = 4;

  logic [  INSTRUMENTS-1:0] bits_q;
  logic [  INSTRUMENTS-1:0] set_last_q;
  logic [  INSTRUMENTS-1:0] armed_q;
  logic [  INSTRUMENTS-1:0] starved_q;
  logic [  INSTRUMENTS-1:0] bank_select_q;
  logic [      EPOCH_W-1:0] epoch_q;
  logic [           AW-1:0] pointer_q;
  logic                     offer_valid_q;
  logic [           AW-1:0] offer_q;
  logic                     taken_valid_q;
  logic [           AW-1:0] taken_q;

  logic [  INSTRUMENTS-1:0] entry_hit;
  logic [  INSTRUMENTS-1:0] flipped;
  logic [  INSTRUMENTS-1:0] set_now;
  logic [  INSTRUMENTS-1:0] clean;
  logic [  INSTRUMENTS-1:0] bits_next;
  logic [  INSTRUMENTS-1:0] offered;
  logic [  INSTRUMENTS-1:0] blocked;
  logic [  INSTRUMENTS-1:0] candidate;
  logic                     tick;

  logic [CHUNK_INDEX_W-1:0] chunk;
  logic [     OFFSET_W-1:0] offset;
  logic [      CHUNK_W-1:0] word;
  logic                     found;
  logic [     OFFSET_W-1:0] position;
  logic [       CHUNKS-1:0] chunk_any;
  logic                     any;
  logic [CHUNK_INDEX_W-1:0] next_chunk;
  logic [           AW-1:0] picked;
  logic [           AW-1:0] next_start;
  logic                     load;
  logic                     handshake;
  logic                     offer_waiting;

  // Check the sizes the scanner relies on
  if (INSTRUMENTS < 2 || INSTRUMENTS > (1 << INSTR_W) || (1 << AW) != INSTRUMENTS)
  begin : g_instruments_check
    $error("tmq_decision_replay: instruments must be a power of two within 2 to 1024");
  end
  if (CFG.replay_epoch < 2 || (1 << EPOCH_W) != CFG.replay_epoch) begin : g_epoch_check
    $error("tmq_decision_replay: replay_epoch must be a power of two of at least 2");
  end

  // Decode the events of this cycle
  assign flipped = bank_select_i ^ bank_select_q;

  always_comb begin
    entry_hit = '0;
    set_now   = '0;
    if (entry_i.valid) begin
      entry_hit[AW'(entry_i.instrument)] = 1'b1;
    end
    if (replay_drop_i.valid) begin
      set_now[AW'(replay_drop_i.instrument)] = 1'b1;
    end
    for (int source = 0; source < SETS; source++) begin
      if (set_i[source].valid) begin
        set_now[AW'(set_i[source].instrument)] = 1'b1;
      end
    end
  end

  // An entry is reported in the cycle after its entry cycle, so it clears the bit unless a set
  // of that entry cycle won over it. A flip of bank select is seen a cycle after the commit sets
  // the bit, so it counts as a set of the entry cycle reported now.
  assign clean     = bits_q & ~(entry_hit & ~set_last_q);
  assign bits_next = clean | set_now | flipped;

  // Tick in the first cycle after initialization and every epoch after it
  assign tick      = epoch_q == '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q        <= '0;
      set_last_q    <= '0;
      armed_q       <= '0;
      starved_q     <= '0;
      bank_select_q <= '0;
      epoch_q       <= '0;
    end else if (init_active_i) begin
      bits_q        <= '0;
      set_last_q    <= '0;
      armed_q       <= '0;
      starved_q     <= '0;
      bank_select_q <= bank_select_i;
      epoch_q       <= '0;
    end else begin
      bits_q        <= bits_next;
      set_last_q    <= set_now;
      bank_select_q <= bank_select_i;
      epoch_q       <= epoch_q + EPOCH_W'(1);

      // Mark what was set at the start of the last tick and stayed set with no entry up to the
      // start of this one. An entry in the tick cycle itself is only seen in the next cycle,
      // where it masks the new mark before it shows and clears it.
      if (tick) begin
        starved_q <= (starved_q | armed_q) & ~entry_hit;
        armed_q   <= clean | flipped;
      end else begin
        starved_q <= starved_q & ~entry_hit;
        armed_q   <= armed_q & ~entry_hit;
      end
    end
  end

  // Hide the instrument on offer and the one ingress still holds
  always_comb begin
    blocked = offered;
    if (taken_valid_q) begin
      blocked[taken_q] = 1'b1;
    end
  end

  assign candidate = clean & ~blocked;

  // Pick the lowest waiting bit of the chunk at or above the pointer
  if (CHUNKS > 1) begin : g_chunks
    assign chunk = pointer_q[AW-1:OFFSET_W];
  end else begin : g_one_chunk
    assign chunk = '0;
  end
  assign offset = pointer_q[OFFSET_W-1:0];
  assign word   = candidate[chunk*CHUNK_W+:CHUNK_W] & ({CHUNK_W{1'b1}} << offset);
  assign found  = word != '0;

  always_comb begin
    position = '0;
    for (int bit_index = CHUNK_W - 1; bit_index >= 0; bit_index--) begin
      if (word[bit_index]) begin
        position = OFFSET_W'(bit_index);
      end
    end
  end

  // Find the next chunk with a waiting bit, the current one last
  always_comb begin
    for (int index = 0; index < CHUNKS; index++) begin
      chunk_any[index] = candidate[index*CHUNK_W+:CHUNK_W] != '0;
    end
    any = chunk_any != '0;
    next_chunk = chunk;
    for (int distance = CHUNKS; distance >= 1; distance--) begin
      if (chunk_any[(32'(chunk)+distance)%CHUNKS]) begin
        next_chunk = CHUNK_INDEX_W'((32'(chunk) + distance) % CHUNKS);
      end
    end
  end

  if (CHUNKS > 1) begin : g_picked_chunk
    assign picked     = {chunk, position};
    assign next_start = {next_chunk, OFFSET_W'(0)};
  end else begin : g_picked_one
    // verilator lint_off UNUSEDSIGNAL
    // A build of one chunk always restarts the search at zero.
    logic unused_chunk;
    // verilator lint_on UNUSEDSIGNAL
    assign unused_chunk = next_chunk[0];
    assign picked       = position;
    assign next_start   = '0;
  end

  // Offer one pick at a time and hold it until ingress takes it
  assign handshake = offer_valid_q && pick_ready_i;
  assign load      = !offer_valid_q || pick_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q     <= '0;
      offer_valid_q <= 1'b0;
      offer_q       <= '0;
      taken_valid_q <= 1'b0;
      taken_q       <= '0;
    end else if (init_active_i) begin
      pointer_q     <= '0;
      offer_valid_q <= 1'b0;
      offer_q       <= '0;
      taken_valid_q <= 1'b0;
      taken_q       <= '0;
    end else begin
      if (load) begin
        offer_valid_q <= found;
        if (found) begin
          offer_q   <= picked;
          pointer_q <= picked + AW'(1);
        end else if (any) begin
          pointer_q <= next_start;
        end
      end

      // Ingress holds a taken pick until it is ready again, by then the entry has cleared its bit
      if (handshake) begin
        taken_valid_q <= 1'b1;
        taken_q       <= offer_q;
      end else if (pick_ready_i) begin
        taken_valid_q <= 1'b0;
      end
    end
  end

  // Copies of the offer register, loaded alike: one per chunk of the replay bits, which decodes
  // the instrument on offer within its chunk, and one more per group of the ingress's book
  // store beside the offer register itself, for the store's read address. No copy drives more
  // than one chunk or one row of macros.
  for (genvar bank = 0; bank < CHUNKS; bank++) begin : g_offer_bank
    (* keep *) logic [AW-1:0] copy_q;
    logic [CHUNK_W-1:0] mask;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_q <= '0;
      end else if (init_active_i) begin
        copy_q <= '0;
      end else if (load && found) begin
        copy_q <= picked;
      end
    end

    always_comb begin
      mask = '0;
      if (offer_valid_q && 32'(copy_q) / CHUNK_W == bank) begin
        mask[OFFSET_W'(copy_q)] = 1'b1;
      end
    end

    assign offered[bank*CHUNK_W+:CHUNK_W] = mask;

    assert property (@(posedge clk) disable iff (!rst_ni) copy_q == offer_q)
    else $error("tmq_decision_replay: copy of the offer register differs from it");
  end

  assign pick_instrument_o[0] = INSTR_W'(offer_q);

  for (genvar group = 1; group < PICK_COPIES; group++) begin : g_offer_group
    (* keep *) logic [AW-1:0] copy_q;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_q <= '0;
      end else if (init_active_i) begin
        copy_q <= '0;
      end else if (load && found) begin
        copy_q <= picked;
      end
    end

    assign pick_instrument_o[group] = INSTR_W'(copy_q);

    assert property (@(posedge clk) disable iff (!rst_ni) copy_q == offer_q)
    else $error("tmq_decision_replay: copy of the offer register differs from it");
  end

  assign pick_valid_o  = offer_valid_q;
  assign starved_o     = starved_q & ~entry_hit;

  // Pick handshake
  assign offer_waiting = offer_valid_q && !pick_ready_i;

  assert property (@(posedge clk) disable iff (!rst_ni) offer_waiting |=> offer_valid_q)
  else $error("tmq_decision_replay: pick withdrawn before ingress took it");

  assert property (@(posedge clk) disable iff (!rst_ni) offer_waiting |=> $stable(offer_q))
  else $error("tmq_decision_replay: pick changed before ingress took it");

  assert property (@(posedge clk) disable iff (!rst_ni) init_active_i |=> !pick_valid_o)
  else $error("tmq_decision_replay: pick offered during initialization");

  assert property (@(posedge clk) disable iff (!rst_ni) handshake |=> taken_valid_q)
  else $error("tmq_decision_replay: taken pick not held");

  assert property (@(posedge clk) disable iff (!rst_ni)
    offer_valid_q && taken_valid_q |-> offer_q != taken_q)
  else $error("tmq_decision_replay: instrument offered again while ingress holds it");

  // Marks and bits
  assert property (@(posedge clk) disable iff (!rst_ni) (starved_q & ~bits_q) == '0)
  else $error("tmq_decision_replay: starved instrument without its replay bit");

  assert property (@(posedge clk) disable iff (!rst_ni) (armed_q & ~bits_q) == '0)
  else $error("tmq_decision_replay: armed instrument without its replay bit");

  assert property (@(posedge clk) disable iff (!rst_ni) 32'(epoch_q) < CFG.replay_epoch)
  else $error("tmq_decision_replay: epoch counter out of range");

endmodule
