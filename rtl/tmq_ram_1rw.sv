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
  localparam int unsigned MACRO_DEPTH[MACROS] = '{2048, 256, 64, 256, 256, 128, 64, 64, 64};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{39, 256, 256, 34, 32, 64, 28, 25, 21};
  // Liberty area in 0.001 um2, used only to break ties
  localparam int unsigned MACRO_AREA[MACROS] = '{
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

  // The macro choice runs at elaboration only, so it never shows as covered.
  // verilator coverage_off
  function automatic int unsigned tiles(int unsigned macro_depth, int unsigned macro_width);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width);
  endfunction

  // Pick the macro with the fewest tiles, then the smallest area
  function automatic int unsigned pick_macro();
    int unsigned best;
    int unsigned best_tiles;
    int unsigned best_area;
    best = 0;
    best_tiles = tiles(MACRO_DEPTH[0], MACRO_WIDTH[0]);
    best_area = best_tiles * MACRO_AREA[0];
    foreach (MACRO_DEPTH[index]) begin
      int unsigned count;
      count = tiles(MACRO_DEPTH[index], MACRO_WIDTH[index]);
      if (count < best_tiles || (count == best_tiles && count * MACRO_AREA[index] < best_area)) begin
        best = index;
        best_tiles = count;
        best_area = count * MACRO_AREA[index];
      end
    end
    return best;
  endfunction
  // verilator coverage_on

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

    localparam int unsigned MACRO = pick_macro();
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
