// Book store and replay prefetch

module tmq_ingress_replay
  import tmq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type book_t = tmq_pkg::book_t
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic              init_active_i,
    input logic [INIT_W-1:0] init_index_i,

    input  logic               pick_valid_i,
    output logic               pick_ready_o,
    input  logic [INSTR_W-1:0] pick_instrument_i,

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

  logic                  pick_take;
  logic                  reading_q;
  logic                  held_q;
  logic                  pick_hit_q;
  logic    [INSTR_W-1:0] instrument_q;
  stored_t               record_q;
  logic                  write_hit;
  logic                  keep;
  logic                  inject;

  logic                  ram_we;
  logic    [ ADDR_W-1:0] ram_waddr;
  stored_t               ram_wdata;
  stored_t               ram_rdata;

  // Take a pick only with the prefetch register empty
  assign pick_ready_o = !init_active_i && !reading_q && !held_q;
  assign pick_take = pick_valid_i && pick_ready_o;

  // Write the accepted record, or zero during the sweep
  always_comb begin
    if (init_active_i) begin
      ram_we    = (32'(init_index_i) < INSTRUMENTS);
      ram_waddr = ADDR_W'(init_index_i);
      ram_wdata = '0;
    end else begin
      ram_we            = store_write_i;
      ram_waddr         = ADDR_W'(store_instrument_i);
      ram_wdata.seen    = 1'b1;
      ram_wdata.seq_num = store_seq_num_i;
      ram_wdata.bid     = store_bid_i;
      ram_wdata.ask     = store_ask_i;
    end
  end

  tmq_ram_1r1w #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(STORED_W)
  ) u_book_store (
      .clk    (clk),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (pick_take),
      .raddr_i(ADDR_W'(pick_instrument_i)),
      .rdata_o(ram_rdata)
  );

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
