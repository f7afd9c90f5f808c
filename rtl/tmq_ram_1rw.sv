// Single-port RAM

module tmq_ram_1rw #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned FLOP_BITS = 4096;
  localparam int unsigned MACROS = 9;

  // Single-port macros of the platform
  localparam tmq_ram_pkg::macro_list_t MACRO_DEPTH = '{2048, 256, 64, 256, 256, 128, 64, 64, 64};
  localparam tmq_ram_pkg::macro_list_t MACRO_WIDTH = '{39, 256, 256, 34, 32, 64, 28, 25, 21};
  // Liberty area in 0.001 um2, used only to break ties
  localparam tmq_ram_pkg::macro_list_t MACRO_AREA = '{
      3353857,
      2751883,
      1517411,
      365484,
      343985,
      343985,
      75247,
      67185,
      56435
  };


  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Write or registered read
    always_ff @(posedge clk) begin
      if (en_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk) begin
      if (en_i && !we_i) begin
        rdata_o <= mem[addr_i];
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

    logic [  ROW_W-1:0] row;
    logic [  ROW_W-1:0] read_row_q;
    logic [    MAW-1:0] macro_addr;
    logic [COLS*MW-1:0] wide_wdata;
    logic [COLS*MW-1:0] row_rdata  [2**ROW_W];

    // Split the address into row and macro address
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr_i >> MAW);
    end else begin : g_one_row
      assign row = '0;
    end
    assign macro_addr = MAW'(addr_i);
    assign wide_wdata = (COLS * MW)'(wdata_i);

    // Remember which row the read went to
    always_ff @(posedge clk) begin
      if (en_i && !we_i) begin
        read_row_q <= row;
      end
    end

    // Tile array
    for (genvar index = 0; index < ROWS; index++) begin : g_row

      logic chip_enable;

      assign chip_enable = en_i && (row == ROW_W'(index));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (chip_enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[col*MW+:MW]),
              .rd_out (row_rdata[index][col*MW+:MW])
          );
        end else if (MACRO == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (chip_enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[col*MW+:MW]),
              .rd_out (row_rdata[index][col*MW+:MW])
          );
        end else if (MACRO == 2) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (chip_enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[col*MW+:MW]),
              .rd_out (row_rdata[index][col*MW+:MW])
          );
        end else if (MACRO == 3) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (chip_enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[col*MW+:MW]),
              .rd_out (row_rdata[index][col*MW+:MW])
          );
        end else if (MACRO == 4) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (chip_enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[col*MW+:MW]),
              .rd_out (row_rdata[index][col*MW+:MW])
          );
        end else if (MACRO == 5) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (chip_enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[col*MW+:MW]),
              .rd_out (row_rdata[index][col*MW+:MW])
          );
        end else if (MACRO == 6) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (chip_enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[col*MW+:MW]),
              .rd_out (row_rdata[index][col*MW+:MW])
          );
        end else if (MACRO == 7) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (chip_enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[col*MW+:MW]),
              .rd_out (row_rdata[index][col*MW+:MW])
          );
        end else begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (chip_enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wide_wdata[col*MW+:MW]),
              .rd_out (row_rdata[index][col*MW+:MW])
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
  assert property (@(posedge clk) en_i |-> 32'(addr_i) < DEPTH)
  else $error("tmq_ram_1rw: address out of range");

endmodule
