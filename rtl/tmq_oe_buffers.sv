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

    input  logic                                 rx_read_i,
    input  logic [    SESSION_W-1:0]             rx_read_session_i,
    input  logic [    RX_RING_W-1:0]             rx_read_address_i,
    output logic [RX_READ_WORDS-1:0][WORD_W-1:0] rx_read_data_o
);

  localparam int unsigned SESSIONS = CFG.sessions;
  localparam int unsigned TX_DEPTH = SESSIONS * TX_RING_WORDS;
  localparam int unsigned RX_DEPTH = SESSIONS * RX_RING_WORDS;
  localparam int unsigned TX_AW = $clog2(TX_DEPTH);
  // Receive banks by word address, enough that one read returns consecutive words
  localparam int unsigned RX_BANKS = 2 ** $clog2(RX_READ_WORDS);
  localparam int unsigned RX_BANK_W = $clog2(RX_BANKS);
  localparam int unsigned RX_ROW_W = RX_RING_W - RX_BANK_W;
  localparam int unsigned RX_BANK_DEPTH = RX_DEPTH / RX_BANKS;
  localparam int unsigned RX_BANK_AW = $clog2(RX_BANK_DEPTH);

  typedef logic [RX_BANK_W-1:0] bank_t;
  typedef logic [RX_ROW_W-1:0] row_t;

  logic  [     TX_AW-1:0]                 tx_write_address;
  logic  [     TX_AW-1:0]                 tx_read_address;
  bank_t                                  rx_write_bank;
  logic  [RX_BANK_AW-1:0]                 rx_write_address;
  bank_t                                  rx_read_first;
  row_t                                   rx_read_row;
  bank_t                                  rx_read_first_q;
  logic  [  RX_BANKS-1:0][RX_BANK_AW-1:0] rx_read_address;
  logic  [  RX_BANKS-1:0][    WORD_W-1:0] rx_bank_data;

  // Check the sizes the addressing relies on
  if (SESSIONS < 1 || SESSIONS > MAX_SESSIONS) begin : g_sessions_check
    $error("tmq_oe_buffers: sessions must be within 1 to 4");
  end
  if (TX_RING_WORDS < MSG_MAX_WORDS || (1 << TX_RING_W) != TX_RING_WORDS ||
      TX_RING_WORDS * 8 != CFG.tx_ring_bytes)
  begin : g_tx_ring_check
    $error("tmq_oe_buffers: tx_ring_bytes must be a power of two of at least 64");
  end
  if (RX_RING_WORDS < 2 * RX_BANKS || (1 << RX_RING_W) != RX_RING_WORDS ||
      RX_RING_WORDS * 8 != CFG.rx_ring_bytes)
  begin : g_rx_ring_check
    $error("tmq_oe_buffers: rx_ring_bytes must be a power of two of at least 64");
  end

  // Place each session's ring above the one before it
  assign tx_write_address = TX_AW'(tx_write_session_i) * TX_AW'(TX_RING_WORDS) +
      TX_AW'(tx_write_address_i);
  assign tx_read_address  = TX_AW'(tx_read_session_i) * TX_AW'(TX_RING_WORDS) +
      TX_AW'(tx_read_address_i);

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

  // Split a receive word address into its bank and the row within the bank
  assign rx_write_bank = bank_t'(rx_write_address_i);
  assign rx_write_address = RX_BANK_AW'(rx_write_session_i) *
      RX_BANK_AW'(RX_RING_WORDS / RX_BANKS) + RX_BANK_AW'(rx_write_address_i >> RX_BANK_W);
  assign rx_read_first = bank_t'(rx_read_address_i);
  assign rx_read_row = row_t'(rx_read_address_i >> RX_BANK_W);

  // Read the banks below the first word one row on, wrapping inside the session's ring
  for (genvar bank = 0; bank < RX_BANKS; bank++) begin : g_rx_bank

    row_t row;

    if (bank == RX_BANKS - 1) begin : g_same_row
      assign row = rx_read_row;
    end else begin : g_next_row
      assign row = bank_t'(bank) < rx_read_first ? rx_read_row + 1'b1 : rx_read_row;
    end
    assign rx_read_address[bank] = RX_BANK_AW'(rx_read_session_i) *
        RX_BANK_AW'(RX_RING_WORDS / RX_BANKS) + RX_BANK_AW'(row);

    tmq_ram_1r1w #(
        .DEPTH(RX_BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_rx_ram (
        .clk    (clk),
        .we_i   (rx_write_i && rx_write_bank == bank_t'(bank)),
        .waddr_i(rx_write_address),
        .wdata_i(rx_write_data_i),
        .re_i   (rx_read_i),
        .raddr_i(rx_read_address[bank]),
        .rdata_o(rx_bank_data[bank])
    );

  end

  // Put the words back in address order
  always_ff @(posedge clk) begin
    if (rx_read_i) begin
      rx_read_first_q <= rx_read_first;
    end
  end

  for (genvar word = 0; word < RX_READ_WORDS; word++) begin : g_rx_word
    assign rx_read_data_o[word] = rx_bank_data[bank_t'(rx_read_first_q+bank_t'(word))];
  end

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
