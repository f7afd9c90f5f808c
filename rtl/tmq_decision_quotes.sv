// Quote data of every side, two entries each

module tmq_decision_quotes
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned AW = $clog2(CFG.instruments)
) (
    input logic              clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic              init_active_i,
    input logic [INIT_W-1:0] init_index_i,

    input  logic                      read_i,
    input  logic   [INSTR_W-1:0]      read_instrument_i,
    output quote_t [        1:0][1:0] entry_o,

    input quote_write_t write_i,

    input  logic                      ack_read_i,
    input  logic   [INSTR_W-1:0]      ack_instrument_i,
    output quote_t [        1:0][1:0] ack_entry_o,

    input  logic                      scan_read_i,
    input  logic   [INSTR_W-1:0]      scan_instrument_i,
    output quote_t [        1:0][1:0] scan_entry_o
);

  // Resolution writes reach the RAMs one cycle late, and the stage 20 view forwards them
  quote_write_t                    write_q;
  quote_write_t                    older_q;
  logic         [INSTR_W-1:0]      read_instrument_q;

  logic         [        1:0][1:0] ram_we;
  logic         [     AW-1:0]      ram_waddr;
  quote_t       [        1:0]      ram_wdata;
  quote_t       [        1:0][1:0] pipe_rdata;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q           <= '0;
      older_q           <= '0;
      read_instrument_q <= '0;
    end else begin
      write_q           <= write_i;
      older_q           <= write_q;
      read_instrument_q <= read_instrument_i;
    end
  end

  // Share the write port between the sweep and the resolution
  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      for (int unsigned entry = 0; entry < 2; entry++) begin
        if (init_active_i) begin
          ram_we[side][entry] = !init_index_i[INSTR_W];
        end else begin
          ram_we[side][entry] = write_q.valid[side] && write_q.entry[side] == entry[0];
        end
      end
      ram_wdata[side] = init_active_i ? '0 : write_q.quote[side];
    end
    ram_waddr = init_active_i ? AW'(init_index_i) : AW'(write_q.instrument);
  end

  // Pipeline RAMs, and one copy each for the ack path and the scanner, one per side and entry.
  // The copies have a read port each, so both cancel paths read in every cycle.
  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar entry = 0; entry < 2; entry++) begin : g_entry
      tmq_ram_1r1w #(
          .DEPTH(CFG.instruments),
          .WIDTH($bits(quote_t))
      ) u_pipe_ram (
          .clk    (clk),
          .we_i   (ram_we[side][entry]),
          .waddr_i(ram_waddr),
          .wdata_i(ram_wdata[side]),
          .re_i   (read_i),
          .raddr_i(AW'(read_instrument_i)),
          .rdata_o(pipe_rdata[side][entry])
      );

      tmq_ram_1r1w #(
          .DEPTH(CFG.instruments),
          .WIDTH($bits(quote_t))
      ) u_ack_ram (
          .clk    (clk),
          .we_i   (ram_we[side][entry]),
          .waddr_i(ram_waddr),
          .wdata_i(ram_wdata[side]),
          .re_i   (ack_read_i),
          .raddr_i(AW'(ack_instrument_i)),
          .rdata_o(ack_entry_o[side][entry])
      );

      tmq_ram_1r1w #(
          .DEPTH(CFG.instruments),
          .WIDTH($bits(quote_t))
      ) u_scan_ram (
          .clk    (clk),
          .we_i   (ram_we[side][entry]),
          .waddr_i(ram_waddr),
          .wdata_i(ram_wdata[side]),
          .re_i   (scan_read_i),
          .raddr_i(AW'(scan_instrument_i)),
          .rdata_o(scan_entry_o[side][entry])
      );
    end
  end

  // Forward the two resolutions whose writes the stage 19 read missed, newest first
  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      for (int unsigned entry = 0; entry < 2; entry++) begin
        if (write_q.valid[side] && write_q.entry[side] == entry[0]
            && write_q.instrument == read_instrument_q) begin
          entry_o[side][entry] = write_q.quote[side];
        end else if (older_q.valid[side] && older_q.entry[side] == entry[0]
                     && older_q.instrument == read_instrument_q) begin
          entry_o[side][entry] = older_q.quote[side];
        end else begin
          entry_o[side][entry] = pipe_rdata[side][entry];
        end
      end
    end
  end

  // Check that the resolution writes inside the array, and not during the sweep
  assert property (@(posedge clk) disable iff (!rst_ni)
    write_i.valid != '0 |-> 32'(write_i.instrument) < CFG.instruments)
  else $error("tmq_decision_quotes: quote written outside the instruments");

  assert property (@(posedge clk) disable iff (!rst_ni) init_active_i |-> write_q.valid == '0)
  else $error("tmq_decision_quotes: resolution write during the initialization sweep");

endmodule
