// Two-port RAM, one read and one write

module tmq_ram_1r1w #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic clk,

    input logic             we_i,
    input logic [   AW-1:0] waddr_i,
    input logic [WIDTH-1:0] wdata_i,

    input  logic             re_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned MACROS = 3;

  // Register file macros of the platform, largest first, padded to the list length
  localparam tmq_ram_pkg::macro_list_t MACRO_DEPTH = '{128, 64, 32, 1, 1, 1, 1, 1, 1};
  localparam tmq_ram_pkg::macro_list_t MACRO_WIDTH = '{64, 64, 46, 1, 1, 1, 1, 1, 1};
  // Liberty area in 0.001 um2, used only to break ties
  localparam tmq_ram_pkg::macro_list_t MACRO_AREA = '{275188, 229324, 82413, 0, 0, 0, 0, 0, 0};


  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Write port
    always_ff @(posedge clk) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
    end

    // Registered read, old data on a same-address write
    always_ff @(posedge clk) begin
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
    end

  end else begin : g_macros

    localparam int unsigned MACRO = tmq_ram_pkg::pick_macro(
        DEPTH, WIDTH, MACROS, MACRO_DEPTH, MACRO_WIDTH, MACRO_AREA
    );
    localparam int unsigned MD = MACRO_DEPTH[MACRO];
    localparam int unsigned MW = MACRO_WIDTH[MACRO];
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned ROWS = (DEPTH + MD - 1) / MD;
    localparam int unsigned COLS = (WIDTH + MW - 1) / MW;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [  ROW_W-1:0] write_row;
    logic [  ROW_W-1:0] read_row;
    logic [  ROW_W-1:0] read_row_q;
    logic [    MAW-1:0] macro_waddr;
    logic [    MAW-1:0] macro_raddr;
    logic [COLS*MW-1:0] wide_wdata;
    logic [COLS*MW-1:0] row_rdata   [2**ROW_W];

    // Split addresses into row and macro address
    if (ROWS > 1) begin : g_rows
      assign write_row = ROW_W'(waddr_i >> MAW);
      assign read_row  = ROW_W'(raddr_i >> MAW);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end
    assign macro_waddr = MAW'(waddr_i);
    assign macro_raddr = MAW'(raddr_i);
    assign wide_wdata  = (COLS * MW)'(wdata_i);

    // Remember which row the read went to
    always_ff @(posedge clk) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    // Tile array
    for (genvar row = 0; row < ROWS; row++) begin : g_row

      logic write_enable;
      logic read_enable;

      assign write_enable = we_i && (write_row == ROW_W'(row));
      assign read_enable  = re_i && (read_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (wide_wdata[col*MW+:MW]),
              .wmask_in ({MW{1'b1}}),
              .ren_in   (read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][col*MW+:MW])
          );
        end else if (MACRO == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (wide_wdata[col*MW+:MW]),
              .wmask_in ({MW{1'b1}}),
              .ren_in   (read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][col*MW+:MW])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .wen_in   (write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (wide_wdata[col*MW+:MW]),
              .wmask_in ({MW{1'b1}}),
              .ren_in   (read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[row][col*MW+:MW])
          );
        end
      end

    end

    // Tie rows past the last tile so the mux never reads outside the array
    for (genvar spare = ROWS; spare < 2 ** ROW_W; spare++) begin : g_spare_row
      assign row_rdata[spare] = '0;
    end

    // Row mux after the macro outputs, selected by the registered row
    // verilator lint_off UNUSEDSIGNAL
    // Padding columns of the last width tile are never read.
    logic [COLS*MW-1:0] selected_rdata;
    // verilator lint_on UNUSEDSIGNAL
    assign selected_rdata = row_rdata[read_row_q];
    assign rdata_o = selected_rdata[WIDTH-1:0];

  end

  // Address range
  assert property (@(posedge clk) we_i |-> 32'(waddr_i) < DEPTH)
  else $error("tmq_ram_1r1w: write address out of range");

  assert property (@(posedge clk) re_i |-> 32'(raddr_i) < DEPTH)
  else $error("tmq_ram_1r1w: read address out of range");

endmodule
