// Book ingress and sequence state

module tmq_ingress
  import tmq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type book_t = tmq_pkg::book_t,
    // Copies of the replay pick, one per group of the book store
    localparam int unsigned PICK_COPIES = book_groups(CFG.instruments)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic  book_valid_i,
    output logic  book_ready_o,
    input  book_t book_i,

    input logic [CFG.instruments-1:0] bank_select_i,
    input logic [          GEN_W-1:0] generation_i,

    input  logic                                replay_pick_valid_i,
    output logic                                replay_pick_ready_o,
    // One copy of the pick per group of the book store
    input  logic [PICK_COPIES-1:0][INSTR_W-1:0] replay_pick_instrument_i,

    output logic              init_active_o,
    output logic [INIT_W-1:0] init_index_o,

    output entry_evt_t   entry_o,
    output upd_t         upd_o,
    output verdict_t     verdict_o,
    output replay_drop_t replay_drop_o,
    output events_t      events_o
);

  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned ADDR_W = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1;
  localparam int unsigned STATE_W = SEQ_W + 1;
  localparam logic [INIT_W-1:0] INIT_LAST = '1;
  localparam logic [SEQ_W-1:0] SEQ_ONE = SEQ_W'(1);

  // Sequence RAM entry
  typedef struct packed {
    logic             seen;
    logic [SEQ_W-1:0] last;
  } seq_state_t;

  logic                     handshake;
  logic                     inject;
  book_t                    replay_book;

  // Initialization sweep
  logic                     init_active;
  logic       [ INIT_W-1:0] init_index;
  logic                     ready;

  // Stage 0
  logic                     valid_s0;
  logic                     replay_s0;
  // verilator lint_off UNUSEDSIGNAL
  // The reserved bits of the book record are registered with it and never read.
  book_t                    book_s0;
  // verilator lint_on UNUSEDSIGNAL

  // Stage 1
  logic                     valid_s1;
  logic                     older_same_s1;
  upd_t                     upd_s1;

  // Stage 2
  logic                     valid_s2;
  logic                     replay_s2;
  logic       [INSTR_W-1:0] instrument_s2;
  logic       [  SEQ_W-1:0] sequence_s2;
  // verilator lint_off ASCRANGE
  // Levels keep the order of the port record, level 1 at index 0.
  level_t     [        0:2] bid_s2;
  level_t     [        0:2] ask_s2;
  // verilator lint_on ASCRANGE
  logic                     prev_same_s2;
  logic       [  SEQ_W-1:0] diff_prev_s2;
  logic                     older_seen_s2;
  logic       [  SEQ_W-1:0] diff_older_s2;

  // Stage 3
  logic                     valid_s3;
  logic                     write_s3;
  logic       [INSTR_W-1:0] instrument_s3;
  logic       [  SEQ_W-1:0] sequence_s3;
  verdict_t                 verdict_s3;

  // Sequence RAM ports
  logic                     ram_we;
  logic       [ ADDR_W-1:0] ram_waddr;
  seq_state_t               ram_wdata;
  logic                     ram_re;
  logic       [ ADDR_W-1:0] ram_raddr;
  seq_state_t               ram_rdata;

  // Stage 2 logic
  logic                     prev_same;
  logic                     older_hit;
  seq_state_t               older_state;

  // Stage 3 logic
  logic                     use_prev;
  logic                     seen;
  logic       [  SEQ_W-1:0] diff;
  logic                     newer;
  logic                     match;
  logic                     stale;
  logic                     gap;
  logic                     write;
  logic                     drop;

  assign handshake = book_valid_i && book_ready_o;

  // Count out the sweep, then open the book port
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active <= 1'b1;
      init_index  <= '0;
      ready       <= 1'b0;
    end else if (init_active) begin
      init_index <= init_index + 1'b1;
      if (init_index == INIT_LAST) begin
        init_active <= 1'b0;
        ready       <= 1'b1;
      end
    end
  end

  assign init_active_o = init_active;
  assign init_index_o  = init_index;
  assign book_ready_o  = ready;

  // Book store and replay prefetch
  tmq_ingress_replay #(
      .CFG   (CFG),
      .book_t(book_t)
  ) u_replay (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .init_active_i     (init_active),
      .init_index_i      (init_index),
      .pick_valid_i      (replay_pick_valid_i),
      .pick_ready_o      (replay_pick_ready_o),
      .pick_instrument_i (replay_pick_instrument_i[0]),
      .pick_copies_i     (replay_pick_instrument_i),
      .store_write_i     (write),
      .store_instrument_i(instrument_s2),
      .store_seq_num_i   (sequence_s2),
      .store_bid_i       (bid_s2),
      .store_ask_i       (ask_s2),
      .handshake_i       (handshake),
      .inject_o          (inject),
      .replay_book_o     (replay_book)
  );

  // Stage 0: input register, a book beat or else the held replay
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s0  <= 1'b0;
      replay_s0 <= 1'b0;
    end else begin
      valid_s0  <= handshake || inject;
      replay_s0 <= inject;
    end
  end

  // Load every cycle so no enable tree is needed; valid_s0 qualifies the data
  always_ff @(posedge clk) begin
    book_s0 <= handshake ? book_i : replay_book;
  end

  // Report every entry from the stage 0 register. The entry of cycle e (book handshake or
  // injection) is seen on entry_o in cycle e+1, and the decision clears the replay bit as of e.
  assign entry_o.valid      = valid_s0;
  assign entry_o.instrument = book_s0.instrument;

  // Stage 1: read sequence state, sample bank and generation
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  assign ram_re    = valid_s0;
  assign ram_raddr = ADDR_W'(book_s0.instrument);

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      upd_s1.ctx.valid      <= 1'b1;
      upd_s1.ctx.replay     <= replay_s0;
      upd_s1.ctx.stale      <= 1'b0;
      upd_s1.ctx.instrument <= book_s0.instrument;
      upd_s1.ctx.seq_num    <= book_s0.seq_num;
      upd_s1.ctx.bank       <= bank_select_i[ADDR_W'(book_s0.instrument)];
      upd_s1.ctx.generation <= generation_i;
      upd_s1.ctx.best_bid   <= book_s0.bid[0].price;
      upd_s1.ctx.best_ask   <= book_s0.ask[0].price;
      upd_s1.bid            <= book_s0.bid;
      upd_s1.ask            <= book_s0.ask;
    end
  end

  // Match against update u-2 here to keep the compare off the stage 2 adder
  always_ff @(posedge clk) begin
    if (valid_s0) begin
      older_same_s1 <= valid_s2 && (instrument_s2 == book_s0.instrument);
    end
  end

  always_comb begin
    upd_o           = upd_s1;
    upd_o.ctx.valid = valid_s1;
  end

  // Stage 2: forward older writes, subtract against both candidates
  // The RAM read of cycle u+1 already holds every write of updates u-3 and older. Update u-2
  // writes in cycle u+1 and is taken from the stage 3 register. Update u-1 is still deciding, so
  // its difference is formed here and chosen in stage 3 once its verdict is registered.
  assign prev_same = valid_s2 && (instrument_s2 == upd_s1.ctx.instrument);
  assign older_hit = older_same_s1 && write_s3;

  always_comb begin
    if (older_hit) begin
      older_state.seen = 1'b1;
      older_state.last = sequence_s3;
    end else begin
      older_state = ram_rdata;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      replay_s2     <= upd_s1.ctx.replay;
      instrument_s2 <= upd_s1.ctx.instrument;
      sequence_s2   <= upd_s1.ctx.seq_num;
      bid_s2        <= upd_s1.bid;
      ask_s2        <= upd_s1.ask;
      prev_same_s2  <= prev_same;
      diff_prev_s2  <= upd_s1.ctx.seq_num - sequence_s2;
      older_seen_s2 <= older_state.seen;
      diff_older_s2 <= upd_s1.ctx.seq_num - older_state.last;
    end
  end

  // Stage 3: pick the live state and classify. A book update passes when it is newer than the
  // last accepted one, a replay only when it is exactly the last accepted one.
  assign use_prev = prev_same_s2 && write_s3;
  assign seen     = use_prev || older_seen_s2;
  assign diff     = use_prev ? diff_prev_s2 : diff_older_s2;
  assign match    = seen && diff == '0;
  assign newer    = !seen || !(diff[SEQ_W-1] || diff == '0);
  assign stale    = replay_s2 ? !match : !newer;
  assign gap      = !replay_s2 && seen && newer && diff != SEQ_ONE;
  assign write    = valid_s2 && !replay_s2 && newer;
  assign drop     = valid_s2 && replay_s2 && !match;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3   <= 1'b0;
      write_s3   <= 1'b0;
      verdict_s3 <= '0;
    end else begin
      valid_s3         <= valid_s2;
      write_s3         <= write;
      verdict_s3.valid <= valid_s2;
      verdict_s3.stale <= valid_s2 && stale;
      verdict_s3.gap   <= valid_s2 && gap;
    end
  end

  assign verdict_o = verdict_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      instrument_s3 <= instrument_s2;
      sequence_s3   <= sequence_s2;
    end
  end

  // Report stale book updates and dropped replays in their stage 3 cycle, so the decision sets
  // the replay bit again at its end. Their entry cleared the bit, and no quote follows them.
  assign replay_drop_o.valid      = valid_s2 && stale;
  assign replay_drop_o.instrument = instrument_s2;

  // Write accepted state, or zero during the sweep
  always_comb begin
    if (init_active) begin
      ram_we    = (32'(init_index) < INSTRUMENTS);
      ram_waddr = ADDR_W'(init_index);
      ram_wdata = '0;
    end else begin
      ram_we         = write;
      ram_waddr      = ADDR_W'(instrument_s2);
      ram_wdata.seen = 1'b1;
      ram_wdata.last = sequence_s2;
    end
  end

  tmq_ram_1r1w #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(STATE_W)
  ) u_sequence_ram (
      .clk    (clk),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // Events
  always_comb begin
    events_o                = '0;
    events_o.accepted       = {1'b0, handshake};
    events_o.gap            = {1'b0, valid_s2 && gap};
    events_o.replays        = {1'b0, inject};
    events_o.replay_dropped = {1'b0, drop};
  end

  // Port closed while the sweep runs
  assert property (@(posedge clk) disable iff (!rst_ni) init_active |-> !book_ready_o)
  else $error("tmq_ingress: book port ready during the initialization sweep");

  assert property (@(posedge clk) disable iff (!rst_ni) !(init_active && (valid_s0 || valid_s1 || valid_s2)))
  else $error("tmq_ingress: update in flight during the initialization sweep");

  // Verdict two cycles behind its update
  assert property (@(posedge clk) disable iff (!rst_ni) upd_o.ctx.valid |-> ##2 verdict_o.valid)
  else $error("tmq_ingress: verdict missing for an update");

  assert property (@(posedge clk) disable iff (!rst_ni) verdict_o.valid |-> $past(
      upd_o.ctx.valid, 2
  ))
  else $error("tmq_ingress: verdict without an update");

  assert property (@(posedge clk) disable iff (!rst_ni)
    verdict_o.valid |-> !(verdict_o.stale && verdict_o.gap))
  else $error("tmq_ingress: update both stale and gapped");

  // Same-entry read and write must be covered by the stage 2 bypass
  assert property (@(posedge clk) disable iff (!rst_ni)
    !init_active && ram_we && ram_re && ram_waddr == ram_raddr |=> older_hit)
  else $error("tmq_ingress: same-entry read and write without forwarding");

  // Back-to-back updates of one entry are handled in stage 3
  assert property (@(posedge clk) disable iff (!rst_ni)
    valid_s2 && prev_same_s2 |-> valid_s3 && instrument_s3 == instrument_s2)
  else $error("tmq_ingress: previous-update forward lost its source");

  // Accepted book updates write the state, replays never do
  assert property (@(posedge clk) disable iff (!rst_ni) valid_s3 && !$past(
      replay_s2
  ) |-> write_s3 == !verdict_o.stale)
  else $error("tmq_ingress: RAM write disagrees with the verdict");

  assert property (@(posedge clk) disable iff (!rst_ni) valid_s2 && replay_s2 |-> !ram_we)
  else $error("tmq_ingress: replay wrote the sequence state or the book store");

  assert property (@(posedge clk) disable iff (!rst_ni) verdict_o.valid && verdict_o.gap |-> !$past(
      replay_s2
  ))
  else $error("tmq_ingress: replay counted as a gap");

  // Every stale verdict was reported in the cycle before
  assert property (@(posedge clk) disable iff (!rst_ni)
    replay_drop_o.valid |=> verdict_o.valid && verdict_o.stale)
  else $error("tmq_ingress: drop report without a stale verdict");

  assert property (@(posedge clk) disable iff (!rst_ni) verdict_o.stale |-> $past(
      replay_drop_o.valid
  ))
  else $error("tmq_ingress: stale verdict without a drop report");

  // Replays enter only into a cycle without a book handshake
  assert property (@(posedge clk) disable iff (!rst_ni) inject |-> !handshake)
  else $error("tmq_ingress: replay injected beside a book beat");

  // Book port stays open once the sweep has run
  assert property (@(posedge clk) disable iff (!rst_ni) !init_active |-> book_ready_o)
  else $error("tmq_ingress: book port closed after initialization");

  // Every entry is reported in the next cycle
  assert property (@(posedge clk) disable iff (!rst_ni)
    handshake || inject |=> entry_o.valid && entry_o.instrument == $past(
      handshake ? book_i.instrument : replay_book.instrument
  ))
  else $error("tmq_ingress: entry not reported");

  // Instrument inside the configured range
  assert property (@(posedge clk) disable iff (!rst_ni)
    handshake |-> 32'(book_i.instrument) < INSTRUMENTS)
  else $error("tmq_ingress: instrument number out of range");

endmodule
