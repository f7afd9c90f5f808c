// Order-entry testbench definitions

// The register map is listed whole, though the tests use part of it
/* verilator lint_off UNUSEDPARAM */

package tmq_oe_tb_pkg;

  // Registers
  localparam logic [11:0] ADDR_CONTROL = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h004;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h008;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h00C;
  localparam logic [11:0] ADDR_MAC_LO = 12'h010;
  localparam logic [11:0] ADDR_MAC_HI = 12'h014;
  localparam logic [11:0] ADDR_IP = 12'h018;
  localparam logic [11:0] ADDR_TTL = 12'h01C;
  localparam logic [11:0] ADDR_TICK_DIVIDER = 12'h020;
  localparam logic [11:0] ADDR_RTO_INITIAL = 12'h024;
  localparam logic [11:0] ADDR_RTO_MAX = 12'h028;
  localparam logic [11:0] ADDR_RETRY_LIMIT = 12'h02C;
  localparam logic [11:0] ADDR_DELAYED_ACK = 12'h030;
  localparam logic [11:0] ADDR_PERSIST = 12'h034;
  localparam logic [11:0] ADDR_HEARTBEAT_IDLE = 12'h038;
  localparam logic [11:0] ADDR_TIME_WAIT = 12'h03C;
  localparam logic [11:0] ADDR_INSTR_INDEX = 12'h040;
  localparam logic [11:0] ADDR_INSTR_FLAGS = 12'h044;
  localparam logic [11:0] ADDR_INSTR_SECURITY = 12'h048;
  localparam logic [11:0] ADDR_INSTR_WRITE = 12'h04C;
  localparam logic [11:0] ADDR_SIZE = 12'h050;
  localparam logic [11:0] ADDR_UNMATCHED_INFO = 12'h060;
  localparam logic [11:0] ADDR_UNMATCHED_TOKEN = 12'h064;
  localparam logic [11:0] ADDR_SW_TX_BUFFER = 12'h080;
  localparam logic [11:0] ADDR_SW_SEND = 12'h0C0;
  localparam logic [11:0] ADDR_SW_RX_STATUS = 12'h0D0;
  localparam logic [11:0] ADDR_SW_RX_DATA = 12'h0D4;
  localparam logic [11:0] ADDR_COUNTERS = 12'h200;
  localparam logic [11:0] ADDR_SESSIONS = 12'h400;

  // Session registers, offsets from ADDR_SESSIONS + 0x80 x session
  localparam logic [11:0] SESSION_PEER_MAC_LO = 12'h00;
  localparam logic [11:0] SESSION_PEER_MAC_HI = 12'h04;
  localparam logic [11:0] SESSION_PEER_IP = 12'h08;
  localparam logic [11:0] SESSION_PORTS = 12'h0C;
  localparam logic [11:0] SESSION_ISS = 12'h10;
  localparam logic [11:0] SESSION_MSS = 12'h14;
  localparam logic [11:0] SESSION_COMMAND = 12'h18;
  localparam logic [11:0] SESSION_STATE = 12'h1C;
  localparam logic [11:0] SESSION_SND_UNA = 12'h20;
  localparam logic [11:0] SESSION_SND_NXT = 12'h24;
  localparam logic [11:0] SESSION_SND_MAX = 12'h28;
  localparam logic [11:0] SESSION_RCV_NXT = 12'h2C;

  // Commands and TCP states
  localparam logic [31:0] COMMAND_CONNECT = 32'd1;
  localparam logic [31:0] COMMAND_CLOSE = 32'd2;
  localparam logic [31:0] COMMAND_ABORT = 32'd3;
  localparam logic [31:0] COMMAND_ORDERS_ON = 32'd4;
  localparam logic [31:0] COMMAND_ORDERS_OFF = 32'd5;
  localparam int TCP_CLOSED = 0;
  localparam int TCP_SYN_SENT = 1;
  localparam int TCP_ESTABLISHED = 2;

  // CONTROL and STATUS bits
  localparam int CONTROL_VERDICTS = 0;
  localparam int CONTROL_SPECULATION = 1;
  localparam int CONTROL_CLEAR = 2;
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_VERDICT_WAIT = 3;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Addresses of the block and the exchange
  localparam logic [47:0] BLOCK_MAC = 48'h02_00_00_00_0E_01;
  localparam logic [31:0] BLOCK_IP = 32'h0A_00_00_01;
  localparam logic [47:0] EXCHANGE_MAC = 48'h02_00_00_00_0E_F0;
  localparam logic [31:0] EXCHANGE_IP = 32'h0A_00_01_00;
  localparam int LOCAL_PORT_BASE = 40000;
  localparam int EXCHANGE_PORT_BASE = 9000;
  localparam logic [31:0] BLOCK_ISS_BASE = 32'h1000_0000;
  localparam logic [31:0] EXCHANGE_ISS_BASE = 32'h7000_0000;

  // Ready behaviour of a sink
  typedef enum int {
    SINK_READY,
    SINK_RANDOM,
    SINK_HOLD
  } sink_mode_e;

  function automatic logic [11:0] session_address(int session, logic [11:0] offset);
    return ADDR_SESSIONS + 12'(8'h80 * session) + offset;
  endfunction

endpackage
