// Order-entry transmit and receive rings

module tmq_oe_buffers
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned TX_RING_WORDS = CFG.tx_ring_bytes / 8,
    localparam int unsigned RX_RING_WORDS = CFG.rx_ring_bytes / 8,
    localparam int unsigned TX_RING_W = $clog2(TX_RING_WORDS),
    localparam int unsigned RX_RING_W = $clog2(RX_RING_WORDS)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                 tx_write_i,
    input logic [SESSION_W-1:0] tx_write_session_i,
    input logic [TX_RING_W-1:0] tx_write_address_i,
    input logic [   WORD_W-1:0] tx_write_data_i,

    input  logic                 tx_read_i,
    input  logic [SESSION_W-1:0] tx_read_session_i,
    input  logic [TX_RING_W-1:0] tx_read_address_i,
    output logic [   WORD_W-1:0] tx_read_data_o,

    input logic                 rx_write_i,
    input logic [SESSION_W-1:0] rx_write_session_i,
    input logic [RX_RING_W-1:0] rx_write_address_i,
    input logic [   WORD_W-1:0] rx_write_data_i,

    input  logic                 rx_read_i,
    input  logic [SESSION_W-1:0] rx_read_session_i,
    input  logic [RX_RING_W-1:0] rx_read_address_i,
    output logic [   WORD_W-1:0] rx_read_data_o
);

  localparam int unsigned SESSIONS = CFG.sessions;
  localparam int unsigned TX_DEPTH = SESSIONS * TX_RING_WORDS;
  localparam int unsigned RX_DEPTH = SESSIONS * RX_RING_WORDS;
  localparam int unsigned TX_AW = $clog2(TX_DEPTH);
  localparam int unsigned RX_AW = $clog2(RX_DEPTH);

  logic [TX_AW-1:0] tx_write_address;
  logic [TX_AW-1:0] tx_read_address;
  logic [RX_AW-1:0] rx_write_address;
  logic [RX_AW-1:0] rx_read_address;

  // Check the sizes the addressing relies on
  if (SESSIONS < 1 || SESSIONS > MAX_SESSIONS) begin : g_sessions_check
    $error("tmq_oe_buffers: sessions must be within 1 to 4");
  end
  if (TX_RING_WORDS < 2 || (1 << TX_RING_W) != TX_RING_WORDS ||
      TX_RING_WORDS * 8 != CFG.tx_ring_bytes)
  begin : g_tx_ring_check
    $error("tmq_oe_buffers: tx_ring_bytes must be a power of two of at least 16");
  end
  if (RX_RING_WORDS < 2 || (1 << RX_RING_W) != RX_RING_WORDS ||
      RX_RING_WORDS * 8 != CFG.rx_ring_bytes)
  begin : g_rx_ring_check
    $error("tmq_oe_buffers: rx_ring_bytes must be a power of two of at least 16");
  end

  // Place each session's ring above the one before it
  assign tx_write_address = TX_AW'(tx_write_session_i) * TX_AW'(TX_RING_WORDS) +
      TX_AW'(tx_write_address_i);
  assign tx_read_address  = TX_AW'(tx_read_session_i) * TX_AW'(TX_RING_WORDS) +
      TX_AW'(tx_read_address_i);
  assign rx_write_address = RX_AW'(rx_write_session_i) * RX_AW'(RX_RING_WORDS) +
      RX_AW'(rx_write_address_i);
  assign rx_read_address  = RX_AW'(rx_read_session_i) * RX_AW'(RX_RING_WORDS) +
      RX_AW'(rx_read_address_i);

  tmq_ram_1r1w #(
      .DEPTH(TX_DEPTH),
      .WIDTH(WORD_W)
  ) u_tx_ram (
      .clk    (clk),
      .we_i   (tx_write_i),
      .waddr_i(tx_write_address),
      .wdata_i(tx_write_data_i),
      .re_i   (tx_read_i),
      .raddr_i(tx_read_address),
      .rdata_o(tx_read_data_o)
  );

  tmq_ram_1r1w #(
      .DEPTH(RX_DEPTH),
      .WIDTH(WORD_W)
  ) u_rx_ram (
      .clk    (clk),
      .we_i   (rx_write_i),
      .waddr_i(rx_write_address),
      .wdata_i(rx_write_data_i),
      .re_i   (rx_read_i),
      .raddr_i(rx_read_address),
      .rdata_o(rx_read_data_o)
  );

  // Word addresses fill their width, so only a session can fall outside the RAM
  assert property (@(posedge clk) disable iff (!rst_ni)
    tx_write_i |-> 32'(tx_write_session_i) < SESSIONS)
  else $error("tmq_oe_buffers: transmit write to a session out of range");

  assert property (@(posedge clk) disable iff (!rst_ni)
    tx_read_i |-> 32'(tx_read_session_i) < SESSIONS)
  else $error("tmq_oe_buffers: transmit read from a session out of range");

  assert property (@(posedge clk) disable iff (!rst_ni)
    rx_write_i |-> 32'(rx_write_session_i) < SESSIONS)
  else $error("tmq_oe_buffers: receive write to a session out of range");

  assert property (@(posedge clk) disable iff (!rst_ni)
    rx_read_i |-> 32'(rx_read_session_i) < SESSIONS)
  else $error("tmq_oe_buffers: receive read from a session out of range");

endmodule
