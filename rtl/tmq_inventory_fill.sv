// Position store and fill path

module tmq_inventory_fill
  import tmq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type fill_t = tmq_pkg::fill_t
) (
    input  logic                              clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input  logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                              init_active_i,
    input  logic        [         INIT_W-1:0] init_index_i,
    input  logic                              fill_valid_i,
    output logic                              fill_ready_o,
    input  fill_t                             fill_i,
    input  logic                              pos_cmd_valid_i,
    input  pos_cmd_t                          pos_cmd_i,
    output logic                              pos_read_valid_o,
    output logic signed [          QTY_W-1:0] pos_read_value_o,
    output fill_evt_t                         fill_evt_o,
    input  logic        [CFG.instruments-1:0] bank_select_i,
    output logic                              slice_read_o,
    output logic        [          INSTR_W:0] slice_addr_o,
    input  fill_slice_t                       slice_i,
    output pull_evt_t                         pull_evt_o,
    input  logic                              snap_read_i,
    input  logic        [        INSTR_W-1:0] snap_instrument_i,
    output logic signed [          QTY_W-1:0] snap_position_o
);

  localparam int unsigned ADDR_W = $clog2(CFG.instruments);
  localparam logic signed [QTY_W-1:0] POS_MAX = {1'b0, {(QTY_W - 1) {1'b1}}};
  localparam logic signed [QTY_W-1:0] POS_MIN = {1'b1, {(QTY_W - 1) {1'b0}}};
  localparam int unsigned LIMIT_W = QTY_W + 2;

  typedef enum logic [1:0] {
    OP_FILL = 2'd0,
    OP_LOAD = 2'd1,
    OP_READ = 2'd2
  } op_e;

  typedef struct packed {
    logic                    valid;
    op_e                     kind;
    logic [INSTR_W-1:0]      instrument;
    side_e                   side;
    logic signed [QTY_W-1:0] value;
  } op_t;

  logic                      init_active_q;
  logic                      ready_q;
  logic                      fill_take;
  op_t                       op_d;
  op_t                       op_q;
  logic        [ ADDR_W-1:0] op_address;

  logic signed [  QTY_W-1:0] ram_a_rdata;
  logic                      forward;
  logic signed [  QTY_W-1:0] current;
  logic signed [    QTY_W:0] sum;
  logic signed [  QTY_W-1:0] saturated;
  logic signed [  QTY_W-1:0] next_position;
  logic                      op_write;

  logic                      last_valid_q;
  logic        [ ADDR_W-1:0] last_address_q;
  logic signed [  QTY_W-1:0] last_value_q;

  logic                      init_write;
  logic                      ram_we;
  logic        [ ADDR_W-1:0] ram_waddr;
  logic signed [  QTY_W-1:0] ram_wdata;

  logic                      read_valid_q;
  logic signed [  QTY_W-1:0] read_value_q;

  logic                      fill_op;
  logic                      check_q;
  logic        [INSTR_W-1:0] check_instrument_q;
  logic signed [LIMIT_W-1:0] limit;
  logic signed [LIMIT_W-1:0] position;
  logic                      over_long;
  logic                      over_short;
  pull_evt_t                 pull_q;

  // Open the port once the sweep has run
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      init_active_q <= init_active_i;
      if (init_active_q && !init_active_i) begin
        ready_q <= 1'b1;
      end
    end
  end

  // A position command borrows the fill slot for its cycle, so a fill waits
  assign fill_ready_o = ready_q && !pos_cmd_valid_i;
  assign fill_take = fill_valid_i && fill_ready_o;

  // Select the operation of this cycle
  always_comb begin
    op_d = '0;
    if (pos_cmd_valid_i && (pos_cmd_i.load || pos_cmd_i.read)) begin
      op_d.valid      = 1'b1;
      op_d.kind       = pos_cmd_i.load ? OP_LOAD : OP_READ;
      op_d.instrument = pos_cmd_i.instrument;
      op_d.value      = pos_cmd_i.value;
    end else if (fill_take) begin
      op_d.valid      = 1'b1;
      op_d.kind       = OP_FILL;
      op_d.instrument = fill_i.instrument;
      op_d.side       = fill_i.side;
      op_d.value      = fill_i.quantity;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= '0;
    end else begin
      op_q <= op_d;
    end
  end

  assign op_address = op_q.instrument[ADDR_W-1:0];

  // Forward the write of the previous cycle, which the RAM read missed
  assign forward = last_valid_q && (last_address_q == op_address);
  assign current = forward ? last_value_q : ram_a_rdata;

  // Add with saturation
  assign sum = {current[QTY_W-1], current} + {op_q.value[QTY_W-1], op_q.value};
  always_comb begin
    if (sum[QTY_W] != sum[QTY_W-1]) begin
      saturated = sum[QTY_W] ? POS_MIN : POS_MAX;
    end else begin
      saturated = sum[QTY_W-1:0];
    end
  end

  assign next_position = (op_q.kind == OP_LOAD) ? op_q.value : saturated;
  assign op_write = op_q.valid && (op_q.kind != OP_READ);

  // Zero both copies during the sweep
  assign init_write = init_active_i && (init_index_i < INIT_W'(CFG.instruments));
  assign ram_we = init_write || op_write;
  assign ram_waddr = init_active_i ? init_index_i[ADDR_W-1:0] : op_address;
  assign ram_wdata = init_active_i ? '0 : next_position;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q   <= 1'b0;
      last_address_q <= '0;
      last_value_q   <= '0;
    end else begin
      last_valid_q   <= op_write && !init_active_i;
      last_address_q <= op_address;
      last_value_q   <= next_position;
    end
  end

  // Position RAM A, fill path and read-back
  tmq_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(QTY_W)
  ) u_position_a (
      .clk    (clk),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (op_d.valid),
      .raddr_i(op_d.instrument[ADDR_W-1:0]),
      .rdata_o(ram_a_rdata)
  );

  // Position RAM B, pipeline snapshot. A read in the cycle of a write returns the old value, which
  // is what keeps a fill handshaked after the update out of its snapshot.
  tmq_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(QTY_W)
  ) u_position_b (
      .clk    (clk),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (snap_read_i),
      .raddr_i(snap_instrument_i[ADDR_W-1:0]),
      .rdata_o(snap_position_o)
  );

  // Return a read-back
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_value_q <= '0;
    end else begin
      read_valid_q <= op_q.valid && (op_q.kind == OP_READ);
      if (op_q.valid && (op_q.kind == OP_READ)) begin
        read_value_q <= current;
      end
    end
  end

  assign pos_read_valid_o = read_valid_q;
  assign pos_read_value_o = read_value_q;

  // Report each fill in the cycle after its handshake
  assign fill_op = op_q.valid && (op_q.kind == OP_FILL);
  assign fill_evt_o.valid = fill_op;
  assign fill_evt_o.instrument = op_q.instrument;
  assign fill_evt_o.side = op_q.side;

  // Read the soft limit under the bank select of the cycle after the handshake
  assign slice_read_o = fill_op;
  assign slice_addr_o = {bank_select_i[op_address], op_q.instrument};

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= fill_op;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_op) begin
      check_instrument_q <= op_q.instrument;
    end
  end

  // Compare the new position against both signs of the limit in parallel. The position register
  // last_value_q holds the fill's result in this cycle.
  assign limit = LIMIT_W'(slice_i.soft_limit);
  assign position = LIMIT_W'(last_value_q);
  assign over_long = position > limit;
  assign over_short = position + limit < 0;

  // Pull the exposure-increasing side, seen by the resolution three cycles after the handshake
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pull_q <= '0;
    end else begin
      pull_q.valid <= check_q && (over_long || over_short);
      if (check_q) begin
        pull_q.instrument <= check_instrument_q;
        pull_q.side       <= over_long ? SIDE_BID : SIDE_ASK;
      end
    end
  end

  assign pull_evt_o = pull_q;

  // Assertions
`ifndef SYNTHESIS
  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_ni)
    fill_valid_i && !fill_ready_o |=> fill_valid_i && $stable(
      fill_i
  ))
  else $error("fill stream changed before its handshake");

  a_ready_closed_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_ni) init_active_i |-> !fill_ready_o);

  a_command_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_ni) pos_cmd_valid_i |-> ready_q);

  a_command_blocks_fill :
  assert property (@(posedge clk) disable iff (!rst_ni) pos_cmd_valid_i |-> !fill_ready_o);

  a_command_one_kind :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pos_cmd_valid_i |-> !(pos_cmd_i.load && pos_cmd_i.read));

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_ni)
    pos_cmd_valid_i && pos_cmd_i.read && !pos_cmd_i.load |-> ##2 pos_read_valid_o);

  a_fill_event :
  assert property (@(posedge clk) disable iff (!rst_ni)
    fill_take |=> fill_evt_o.valid && (fill_evt_o.instrument == $past(
      fill_i.instrument
  )));

  a_event_needs_fill :
  assert property (@(posedge clk) disable iff (!rst_ni) fill_evt_o.valid |-> $past(fill_take));

  a_pull_needs_fill :
  assert property (@(posedge clk) disable iff (!rst_ni) pull_evt_o.valid |-> $past(
      fill_evt_o.valid, 2
  ) && pull_evt_o.instrument == $past(
      fill_evt_o.instrument, 2
  ))
  else $error("pull without a fill two cycles before");

  a_pull_one_sign :
  assert property (@(posedge clk) disable iff (!rst_ni) check_q |-> !(over_long && over_short))
  else $error("position past the soft limit on both sides");

  a_pull_side :
  assert property (@(posedge clk) disable iff (!rst_ni)
    check_q && (over_long || over_short) |=> pull_evt_o.valid && (pull_evt_o.side == SIDE_BID) == ($past(
      last_value_q
  ) > 0))
  else $error("pull on the wrong side");

  a_slice_read_fill :
  assert property (@(posedge clk) disable iff (!rst_ni) slice_read_o |-> fill_evt_o.valid);
`endif

endmodule
