// Book store and replay prefetch

module tmq_ingress_replay
  import tmq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type book_t = tmq_pkg::book_t,
    // Copies of the replay pick, one per group of the store
    localparam int unsigned PICK_COPIES = book_groups(CFG.instruments)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic              init_active_i,
    input logic [INIT_W-1:0] init_index_i,

    input  logic                                pick_valid_i,
    output logic                                pick_ready_o,
    input  logic [    INSTR_W-1:0]              pick_instrument_i,
    // One copy of the pick per group of the store, the first the same as pick_instrument_i
    input  logic [PICK_COPIES-1:0][INSTR_W-1:0] pick_copies_i,

    input logic                 store_write_i,
    input logic   [INSTR_W-1:0] store_instrument_i,
    input logic   [  SEQ_W-1:0] store_seq_num_i,
    // verilator lint_off ASCRANGE
    // Levels keep the order of the port record, level 1 at index 0.
    input level_t [        0:2] store_bid_i,
    input level_t [        0:2] store_ask_i,
    // verilator lint_on ASCRANGE

    input  logic  handshake_i,
    output logic  inject_o,
    output book_t replay_book_o
);

  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned ADDR_W = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1;

  // Book store entry
  // verilator lint_off ASCRANGE
  typedef struct packed {
    logic             seen;
    logic [SEQ_W-1:0] seq_num;
    level_t [0:2]     bid;
    level_t [0:2]     ask;
  } stored_t;
  // verilator lint_on ASCRANGE

  localparam int unsigned STORED_W = $bits(stored_t);

  // The store is built in groups of one row of register-file macros each (128 entries, the
  // rows in which the RAM wrapper tiles 1,024 entries of this width). Each group selects its
  // write port by its own copy of the initialization flag and reads at its own copy of the
  // pick, so no select or address net reaches more than one row of macros.
  localparam int unsigned GROUP_DEPTH = (INSTRUMENTS < BOOK_GROUP_DEPTH) ? INSTRUMENTS : BOOK_GROUP_DEPTH;
  localparam int unsigned GROUPS = book_groups(INSTRUMENTS);
  localparam int unsigned GROUP_AW = (GROUP_DEPTH > 1) ? $clog2(GROUP_DEPTH) : 1;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam logic [INIT_W-1:0] INIT_LAST = '1;

  logic                  pick_take;
  logic                  reading_q;
  logic                  held_q;
  logic                  pick_hit_q;
  logic    [INSTR_W-1:0] instrument_q;
  stored_t               record_q;
  logic                  write_hit;
  logic                  keep;
  logic                  inject;

  logic                  sweep_write;
  logic    [ ADDR_W-1:0] sweep_addr;
  logic    [ ADDR_W-1:0] store_addr;
  logic    [ ADDR_W-1:0] pick_addr;
  stored_t               ram_wdata;
  logic    [GROUP_W-1:0] read_group_q;
  stored_t               group_rdata  [2**GROUP_W];
  stored_t               ram_rdata;

  // Take a pick only with the prefetch register empty
  assign pick_ready_o = !init_active_i && !reading_q && !held_q;
  assign pick_take = pick_valid_i && pick_ready_o;

  // Write the accepted record, or zero during the sweep
  assign sweep_write = 32'(init_index_i) < INSTRUMENTS;
  assign sweep_addr = ADDR_W'(init_index_i);
  assign store_addr = ADDR_W'(store_instrument_i);
  assign pick_addr = ADDR_W'(pick_instrument_i);

  always_comb begin
    if (init_active_i) begin
      ram_wdata = '0;
    end else begin
      ram_wdata.seen    = 1'b1;
      ram_wdata.seq_num = store_seq_num_i;
      ram_wdata.bid     = store_bid_i;
      ram_wdata.ask     = store_ask_i;
    end
  end

  for (genvar group = 0; group < GROUPS; group++) begin : g_group

    // Copy of the ingress's initialization flag, kept apart from its twins
    (* keep *) logic     sweep_q;
    logic                we;
    logic [GROUP_AW-1:0] waddr;
    logic                re;
    logic [  ADDR_W-1:0] raddr;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        sweep_q <= 1'b1;
      end else if (sweep_q && init_index_i == INIT_LAST) begin
        sweep_q <= 1'b0;
      end
    end

    always_comb begin
      if (sweep_q) begin
        we    = sweep_write && 32'(sweep_addr >> GROUP_AW) == group;
        waddr = GROUP_AW'(sweep_addr);
      end else begin
        we    = store_write_i && 32'(store_addr >> GROUP_AW) == group;
        waddr = GROUP_AW'(store_addr);
      end
    end

    assign raddr = ADDR_W'(pick_copies_i[group]);
    assign re    = pick_take && 32'(raddr >> GROUP_AW) == group;

    tmq_ram_1r1w #(
        .DEPTH(GROUP_DEPTH),
        .WIDTH(STORED_W)
    ) u_book_store (
        .clk    (clk),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(ram_wdata),
        .re_i   (re),
        .raddr_i(GROUP_AW'(raddr)),
        .rdata_o(group_rdata[group])
    );

    assert property (@(posedge clk) disable iff (!rst_ni) sweep_q == init_active_i)
    else $error("tmq_ingress_replay: copy of the initialization flag differs from the flag");

  end

  // Tie groups past the last one so the mux never reads outside the store
  for (genvar spare = GROUPS; spare < 2 ** GROUP_W; spare++) begin : g_spare_group
    assign group_rdata[spare] = '0;
  end

  // Select the group that the read went to
  always_ff @(posedge clk) begin
    if (pick_take) begin
      read_group_q <= GROUP_W'(pick_addr >> GROUP_AW);
    end
  end

  assign ram_rdata = group_rdata[read_group_q];

  // Discard the prefetch once a newer record of its instrument is written. A write in the pick
  // cycle itself is missed by the read, so it is remembered apart.
  assign write_hit = store_write_i && (store_instrument_i == instrument_q);
  assign keep = ram_rdata.seen && !pick_hit_q && !write_hit;

  // Inject only into a cycle with no book handshake
  assign inject = held_q && !handshake_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q  <= 1'b0;
      held_q     <= 1'b0;
      pick_hit_q <= 1'b0;
    end else begin
      reading_q  <= pick_take;
      pick_hit_q <= pick_take && store_write_i && (store_instrument_i == pick_instrument_i);
      if (reading_q) begin
        held_q <= keep;
      end else if (inject || write_hit) begin
        held_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      instrument_q <= pick_instrument_i;
    end
  end

  always_ff @(posedge clk) begin
    if (reading_q) begin
      record_q <= ram_rdata;
    end
  end

  // Present the held record as a book beat
  always_comb begin
    replay_book_o            = '0;
    replay_book_o.instrument = instrument_q;
    replay_book_o.seq_num    = record_q.seq_num;
    replay_book_o.bid        = record_q.bid;
    replay_book_o.ask        = record_q.ask;
  end

  assign inject_o = inject;

  // Pick handshake
  assert property (@(posedge clk) disable iff (!rst_ni) pick_take |-> !reading_q && !held_q)
  else $error("tmq_ingress_replay: pick taken with the prefetch register in use");

  assert property (@(posedge clk) disable iff (!rst_ni) init_active_i |-> !pick_ready_o)
  else $error("tmq_ingress_replay: pick ready during the initialization sweep");

  assert property (@(posedge clk) disable iff (!rst_ni)
    pick_take |-> 32'(pick_instrument_i) < INSTRUMENTS)
  else $error("tmq_ingress_replay: picked instrument out of range");

  // Held record stays put until injected or discarded
  assert property (@(posedge clk) disable iff (!rst_ni)
    held_q && !inject && !write_hit |=> held_q && $stable(
      record_q
  ) && $stable(
      instrument_q
  ))
  else $error("tmq_ingress_replay: held record changed before injection");

  // Injection only from a held record and never beside a book beat
  assert property (@(posedge clk) disable iff (!rst_ni) inject_o |-> held_q && !handshake_i)
  else $error("tmq_ingress_replay: injection beside a book handshake");

  // Never-seen instruments and overtaken records are not held
  assert property (@(posedge clk) disable iff (!rst_ni) reading_q && !ram_rdata.seen |=> !held_q)
  else $error("tmq_ingress_replay: record of an instrument never seen was held");

  assert property (@(posedge clk) disable iff (!rst_ni) held_q |-> record_q.seen)
  else $error("tmq_ingress_replay: held record without its seen bit");

  assert property (@(posedge clk) disable iff (!rst_ni) write_hit |=> !held_q)
  else $error("tmq_ingress_replay: record kept after its instrument was written");

  // Sweep and writes never meet
  assert property (@(posedge clk) disable iff (!rst_ni) init_active_i |-> !store_write_i)
  else $error("tmq_ingress_replay: book store written during the initialization sweep");

endmodule
