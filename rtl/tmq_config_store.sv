// Configuration slice store

module tmq_config_store
  import tmq_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type slice_t = logic
) (
    input  logic                clk,
    input  logic                rst_ni,
    input  logic                init_active_i,
    input  logic   [INIT_W-1:0] init_index_i,
    input  logic                write_i,
    input  logic                write_copy_i,
    input  logic   [ INSTR_W:0] write_addr_i,
    input  slice_t              write_data_i,
    input  logic                read_i,
    input  logic   [ INSTR_W:0] read_addr_i,
    output slice_t              slice_o
);

  localparam int unsigned INDEX_W = CFG.instruments > 1 ? $clog2(CFG.instruments) : 1;
  localparam int unsigned RAM_AW = INDEX_W + 1;
  localparam int unsigned DEPTH = 2 ** RAM_AW;
  localparam int unsigned WIDTH = $bits(slice_t);
  localparam int unsigned COPIES = 2;

  logic [COPIES-1:0]             copy_write;
  logic [COPIES-1:0]             copy_enable;
  logic [COPIES-1:0][RAM_AW-1:0] copy_addr;
  logic [COPIES-1:0][ WIDTH-1:0] copy_rdata;
  logic [ WIDTH-1:0]             ram_wdata;
  logic [RAM_AW-1:0]             init_addr;
  logic                          init_active_q;
  logic [INIT_W-1:0]             init_index_q;
  logic [RAM_AW-1:0]             stage_addr;
  logic [RAM_AW-1:0]             pipe_addr;
  logic                          read_copy;
  logic                          read_copy_q;

  // Fold {bank, instrument} onto the RAM address
  assign init_addr  = {init_index_q[INSTR_W], init_index_q[INDEX_W-1:0]};
  assign stage_addr = {write_addr_i[INSTR_W], write_addr_i[INDEX_W-1:0]};
  assign pipe_addr  = {read_addr_i[INSTR_W], read_addr_i[INDEX_W-1:0]};
  assign ram_wdata  = init_active_q ? '0 : WIDTH'(write_data_i);

  // Read the copy that is not being written
  assign read_copy  = write_i && !write_copy_i;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    assign copy_write[copy] = init_active_q || (write_i && write_copy_i == 1'(copy));
    assign copy_enable[copy] = copy_write[copy] || (read_i && read_copy == 1'(copy));
    assign copy_addr[copy] = init_active_q ? init_addr : copy_write[copy] ? stage_addr : pipe_addr;

    tmq_ram_1rw #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .en_i   (copy_enable[copy]),
        .we_i   (copy_write[copy]),
        .addr_i (copy_addr[copy]),
        .wdata_i(ram_wdata),
        .rdata_o(copy_rdata[copy])
    );
  end

  // Sweep one cycle late, so the sweep control starts at flops and not at a port.
  // The last entry is written in the cycle after init_active_i falls, before any
  // update can read.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b0;
      init_index_q  <= '0;
    end else begin
      init_active_q <= init_active_i;
      init_index_q  <= init_index_i;
    end
  end

  // Remember which copy answers the read
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_copy_q <= 1'b0;
    end else if (read_i) begin
      read_copy_q <= read_copy;
    end
  end

  assign slice_o = slice_t'(copy_rdata[read_copy_q]);

  // Port rules
  assert property (@(posedge clk) disable iff (!rst_ni) !(write_i && (init_active_i || init_active_q)))
  else $error("tmq_config_store: stage write during initialization");

  assert property (@(posedge clk) disable iff (!rst_ni)
    read_i && !init_active_q |-> !copy_write[read_copy])
  else $error("tmq_config_store: read from the copy being written");

endmodule
