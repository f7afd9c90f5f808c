// Tamarack-MMQG quote engine

module tmq_top
  import tmq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type book_t = tmq_pkg::book_t,
    parameter type fill_t = tmq_pkg::fill_t,
    parameter type req_t = tmq_pkg::req_t,
    parameter type ack_t = tmq_pkg::ack_t
) (
    input logic clk,
    input logic rst_ni,

    input  logic  book_valid_i,
    output logic  book_ready_o,
    input  book_t book_i,

    input  logic  fill_valid_i,
    output logic  fill_ready_o,
    input  fill_t fill_i,

    output logic req_valid_o,
    input  logic req_ready_i,
    output req_t req_o,

    input  logic ack_valid_i,
    output logic ack_ready_o,
    input  ack_t ack_i,

    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [11:0] s_axi_awaddr,
    input  logic [ 2:0] s_axi_awprot,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    input  logic [31:0] s_axi_wdata,
    input  logic [ 3:0] s_axi_wstrb,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    output logic [ 1:0] s_axi_bresp,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    input  logic [11:0] s_axi_araddr,
    input  logic [ 2:0] s_axi_arprot,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,
    output logic [31:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp
);

  // Copies of the replay pick, one per group of the ingress's book store
  localparam int unsigned PICK_COPIES = book_groups(CFG.instruments);
  typedef logic [PICK_COPIES-1:0][INSTR_W-1:0] pick_copies_t;

  logic                               rst_sync_n;

  logic                               book_ready;
  logic                               fill_ready;
  logic                               req_valid;
  logic                               ack_ready;
  logic                               axi_awready;
  logic                               axi_wready;
  logic                               axi_bvalid;
  logic                               axi_arready;
  logic                               axi_rvalid;

  logic                               init_active;
  logic         [         INIT_W-1:0] init_index;

  logic         [CFG.instruments-1:0] bank_select;
  logic         [          GEN_W-1:0] generation;
  logic                               kill;
  logic                               kill_draining;
  logic         [               15:0] global_depth;
  logic         [                8:0] global_rate;

  logic                               replay_pick_valid;
  logic                               replay_pick_ready;
  pick_copies_t                       replay_pick_instrument;
  entry_evt_t                         entry;
  replay_drop_t                       replay_drop;

  upd_t                               upd_s1;
  ctx_t                               early_s1;
  verdict_t                           verdict_s3;
  fv_t                                fv_s9;
  inv_t                               inv_s11;
  cons_t                              cons_s18;

  logic                               recip_valid;
  logic         [         FRAC_W-1:0] recip_operand;
  logic         [        RECIP_W-1:0] recip_result;

  logic                               fv_slice_read;
  logic         [          INSTR_W:0] fv_slice_addr;
  fv_slice_t                          fv_slice;
  logic                               inv_slice_read;
  logic         [          INSTR_W:0] inv_slice_addr;
  inv_slice_t                         inv_slice;
  logic                               cons_slice_read;
  logic         [          INSTR_W:0] cons_slice_addr;
  cons_slice_t                        cons_slice;
  logic                               dec_slice_read;
  logic         [          INSTR_W:0] dec_slice_addr;
  dec_slice_t                         dec_slice;
  logic                               fill_slice_read;
  logic         [          INSTR_W:0] fill_slice_addr;
  fill_slice_t                        fill_slice;

  pos_cmd_t                           pos_cmd;
  logic                               pos_cmd_valid;
  logic                               pos_read_valid;
  logic signed  [          QTY_W-1:0] pos_read_value;

  fill_evt_t                          fill_evt;
  pull_evt_t                          pull_evt;

  events_t                            ingress_events;
  events_t                            inventory_events;
  events_t                            decision_events;
  events_t                            events;

  // Reset synchronizer
  tmq_reset_sync u_reset_sync (
      .clk   (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Ingress and instrument state
  tmq_ingress #(
      .CFG   (CFG),
      .book_t(book_t)
  ) u_ingress (
      .clk                     (clk),
      .rst_ni                  (rst_sync_n),
      .book_valid_i            (book_valid_i),
      .book_ready_o            (book_ready),
      .book_i                  (book_i),
      .bank_select_i           (bank_select),
      .generation_i            (generation),
      .replay_pick_valid_i     (replay_pick_valid),
      .replay_pick_ready_o     (replay_pick_ready),
      .replay_pick_instrument_i(replay_pick_instrument),
      .init_active_o           (init_active),
      .init_index_o            (init_index),
      .entry_o                 (entry),
      .upd_o                   (upd_s1),
      .verdict_o               (verdict_s3),
      .replay_drop_o           (replay_drop),
      .events_o                (ingress_events)
  );

  // Stage 1 context for the decision's early token read
  assign early_s1 = upd_s1.ctx;

  // Reciprocal
  tmq_recip #(
      .CFG(CFG)
  ) u_recip (
      .clk      (clk),
      .rst_ni   (rst_sync_n),
      .valid_i  (recip_valid),
      .operand_i(recip_operand),
      .result_o (recip_result)
  );

  // Fair value
  tmq_fairvalue #(
      .CFG(CFG)
  ) u_fairvalue (
      .clk            (clk),
      .rst_ni         (rst_sync_n),
      .upd_i          (upd_s1),
      .verdict_i      (verdict_s3),
      .slice_read_o   (fv_slice_read),
      .slice_addr_o   (fv_slice_addr),
      .slice_i        (fv_slice),
      .recip_valid_o  (recip_valid),
      .recip_operand_o(recip_operand),
      .recip_result_i (recip_result),
      .fv_o           (fv_s9)
  );

  // Inventory and skew
  tmq_inventory #(
      .CFG   (CFG),
      .fill_t(fill_t)
  ) u_inventory (
      .clk              (clk),
      .rst_ni           (rst_sync_n),
      .init_active_i    (init_active),
      .init_index_i     (init_index),
      .fill_valid_i     (fill_valid_i),
      .fill_ready_o     (fill_ready),
      .fill_i           (fill_i),
      .pos_cmd_valid_i  (pos_cmd_valid),
      .pos_cmd_i        (pos_cmd),
      .pos_read_valid_o (pos_read_valid),
      .pos_read_value_o (pos_read_value),
      .bank_select_i    (bank_select),
      .fill_slice_read_o(fill_slice_read),
      .fill_slice_addr_o(fill_slice_addr),
      .fill_slice_i     (fill_slice),
      .pull_evt_o       (pull_evt),
      .upd_i            (upd_s1),
      .fv_i             (fv_s9),
      .slice_read_o     (inv_slice_read),
      .slice_addr_o     (inv_slice_addr),
      .slice_i          (inv_slice),
      .fill_evt_o       (fill_evt),
      .inv_o            (inv_s11),
      .events_o         (inventory_events)
  );

  // Tick and constraint
  tmq_constraint #(
      .CFG(CFG)
  ) u_constraint (
      .clk         (clk),
      .rst_ni      (rst_sync_n),
      .inv_i       (inv_s11),
      .slice_read_o(cons_slice_read),
      .slice_addr_o(cons_slice_addr),
      .slice_i     (cons_slice),
      .cons_o      (cons_s18)
  );

  // Quote decision and throttle
  tmq_decision #(
      .CFG  (CFG),
      .req_t(req_t),
      .ack_t(ack_t)
  ) u_decision (
      .clk                     (clk),
      .rst_ni                  (rst_sync_n),
      .init_active_i           (init_active),
      .init_index_i            (init_index),
      .cons_i                  (cons_s18),
      .slice_read_o            (dec_slice_read),
      .slice_addr_o            (dec_slice_addr),
      .slice_i                 (dec_slice),
      .early_i                 (early_s1),
      .entry_i                 (entry),
      .replay_drop_i           (replay_drop),
      .replay_pick_valid_o     (replay_pick_valid),
      .replay_pick_ready_i     (replay_pick_ready),
      .replay_pick_instrument_o(replay_pick_instrument),
      .fill_evt_i              (fill_evt),
      .pull_evt_i              (pull_evt),
      .bank_select_i           (bank_select),
      .generation_i            (generation),
      .kill_i                  (kill),
      .kill_draining_o         (kill_draining),
      .global_depth_i          (global_depth),
      .global_rate_i           (global_rate),
      .req_valid_o             (req_valid),
      .req_ready_i             (req_ready_i),
      .req_o                   (req_o),
      .ack_valid_i             (ack_valid_i),
      .ack_ready_o             (ack_ready),
      .ack_i                   (ack_i),
      .events_o                (decision_events)
  );

  // Each event field has exactly one source unit
  assign events = ingress_events | inventory_events | decision_events;

  // Configuration and commit
  tmq_config #(
      .CFG(CFG)
  ) u_config (
      .clk              (clk),
      .rst_ni           (rst_sync_n),
      .init_active_i    (init_active),
      .init_index_i     (init_index),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (axi_awready),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awprot     (s_axi_awprot),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (axi_wready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_bvalid     (axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (axi_arready),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arprot     (s_axi_arprot),
      .s_axi_rvalid     (axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .bank_select_o    (bank_select),
      .generation_o     (generation),
      .kill_o           (kill),
      .kill_draining_i  (kill_draining),
      .global_depth_o   (global_depth),
      .global_rate_o    (global_rate),
      .fv_slice_read_i  (fv_slice_read),
      .fv_slice_addr_i  (fv_slice_addr),
      .fv_slice_o       (fv_slice),
      .inv_slice_read_i (inv_slice_read),
      .inv_slice_addr_i (inv_slice_addr),
      .inv_slice_o      (inv_slice),
      .cons_slice_read_i(cons_slice_read),
      .cons_slice_addr_i(cons_slice_addr),
      .cons_slice_o     (cons_slice),
      .dec_slice_read_i (dec_slice_read),
      .dec_slice_addr_i (dec_slice_addr),
      .dec_slice_o      (dec_slice),
      .fill_slice_read_i(fill_slice_read),
      .fill_slice_addr_i(fill_slice_addr),
      .fill_slice_o     (fill_slice),
      .pos_cmd_valid_o  (pos_cmd_valid),
      .pos_cmd_o        (pos_cmd),
      .pos_read_valid_i (pos_read_valid),
      .pos_read_value_i (pos_read_value),
      .events_i         (events)
  );

  // Gate the handshakes with the reset level
  // An asynchronous reset clears a flop on its edge in simulation. A power-up with the reset already
  // low has no edge, so the port flops would show random values until the first clock.
  assign book_ready_o  = book_ready && rst_sync_n;
  assign fill_ready_o  = fill_ready && rst_sync_n;
  assign req_valid_o   = req_valid && rst_sync_n;
  assign ack_ready_o   = ack_ready && rst_sync_n;
  assign s_axi_awready = axi_awready && rst_sync_n;
  assign s_axi_wready  = axi_wready && rst_sync_n;
  assign s_axi_bvalid  = axi_bvalid && rst_sync_n;
  assign s_axi_arready = axi_arready && rst_sync_n;
  assign s_axi_rvalid  = axi_rvalid && rst_sync_n;

  // Request beat held until taken
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("tmq_top: request beat changed before its handshake");

  // Book port never closes after initialization
  assert property (@(posedge clk) disable iff (!rst_sync_n) book_ready_o |=> book_ready_o)
  else $error("tmq_top: book ready dropped after initialization");

  // Ack port closed during initialization
  assert property (@(posedge clk) disable iff (!rst_sync_n) $rose(ack_ready_o) |-> !init_active)
  else $error("tmq_top: ack port opened during initialization");

endmodule
