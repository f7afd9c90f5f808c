// Order-entry engine package

package tmq_oe_pkg;

  // Block sizes
  typedef struct packed {
    int unsigned instruments;
    int unsigned sessions;
    int unsigned tx_ring_bytes;
    int unsigned rx_ring_bytes;
    int unsigned queue_depth;
    int unsigned report_depth;
    int unsigned verdict_depth;
    int unsigned software_depth;
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
    instruments:    1024,
    sessions:       4,
    tx_ring_bytes:  4096,
    rx_ring_bytes:  4096,
    queue_depth:    32,
    report_depth:   32,
    verdict_depth:  32,
    software_depth: 64
  };

  // Field widths at the ports, the quote engine's
  localparam int unsigned INSTR_W = 10;
  localparam int unsigned SLOT_W = 11;
  localparam int unsigned PRICE_W = 32;
  localparam int unsigned QTY_W = 32;
  localparam int unsigned GEN_W = 16;
  localparam int unsigned REQ_SEQ_W = 24;
  localparam int unsigned VERDICT_W = 16;

  // Sessions, tokens and the exchange's fields
  localparam int unsigned MAX_SESSIONS = 4;
  localparam int unsigned SESSION_W = 2;
  localparam int unsigned COUNT_W = 21;
  localparam int unsigned TOKEN_W = SLOT_W + COUNT_W;
  localparam int unsigned SECURITY_W = 32;
  localparam int unsigned VSEQ_W = 8;

  // TCP and the MAC streams
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned KEEP_W = WORD_W / 8;
  localparam int unsigned MAC_ADDR_W = 48;
  localparam int unsigned IP_ADDR_W = 32;
  localparam int unsigned PORT_W = 16;
  localparam int unsigned SUM_W = 16;
  localparam int unsigned TICK_W = 16;
  localparam int unsigned COUNTER_W = 32;

  // Frame layout: Ethernet II, IPv4 and TCP headers of 14, 20 and 20 bytes
  localparam int unsigned ETH_HEADER_BYTES = 14;
  localparam int unsigned IP_HEADER_BYTES = 20;
  localparam int unsigned TCP_HEADER_BYTES = 20;
  localparam int unsigned TCP_SYN_HEADER_BYTES = 24;
  localparam int unsigned HEADER_BYTES = ETH_HEADER_BYTES + IP_HEADER_BYTES + TCP_HEADER_BYTES;
  localparam int unsigned MIN_FRAME_BYTES = 60;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [7:0] IP_PROTOCOL_TCP = 8'd6;
  localparam int unsigned MSS_DEFAULT = 536;

  // Pipeline target, request handshake to the first frame beat
  localparam int unsigned LATENCY_LIMIT = 8;

  typedef enum logic {
    SIDE_BID = 1'b0,
    SIDE_ASK = 1'b1
  } side_e;

  typedef enum logic [1:0] {
    REQ_NONE    = 2'd0,
    REQ_NEW     = 2'd1,
    REQ_REPLACE = 2'd2,
    REQ_CANCEL  = 2'd3
  } req_kind_e;

  typedef enum logic [1:0] {
    ACK_ACCEPTED       = 2'd0,
    ACK_REJECT_UNKNOWN = 2'd1,
    ACK_REJECT_OTHER   = 2'd2,
    ACK_RESERVED       = 2'd3
  } ack_status_e;

  // Reasons of the block's own rejects, carried in bits 7:0 of the ack; they do not overlap
  // the risk gate's codes 1 to 13
  typedef enum logic [7:0] {
    REASON_NONE         = 8'd0,
    REASON_MALFORMED    = 8'd33,
    REASON_IN_FLIGHT    = 8'd34,
    REASON_LIVE         = 8'd35,
    REASON_DISABLED     = 8'd36,
    REASON_SESSION_DOWN = 8'd37,
    REASON_SESSION_LOST = 8'd38
  } reason_e;

  localparam int unsigned REASONS = 6;
  localparam logic [7:0] REASON_FIRST = 8'd33;

  // An exchange reject other than unknown order carries 0x80 with the low seven bits of the
  // exchange's reason
  localparam logic [7:0] REASON_EXCHANGE = 8'h80;
  localparam logic [7:0] EXCHANGE_UNKNOWN_ORDER = 8'd1;

  // Port records, the quote engine's bit for bit

  // 128 bits
  typedef struct packed {
    req_kind_e            kind;
    side_e                side;
    logic [SLOT_W-1:0]    slot;
    logic [INSTR_W-1:0]   instrument;
    logic [GEN_W-1:0]     generation;
    logic [REQ_SEQ_W-1:0] seq_num;
    logic [PRICE_W-1:0]   price;
    logic [QTY_W-1:0]     quantity;
  } req_t;

  // 64 bits
  typedef struct packed {
    logic [31:0]        reserved;
    logic [SLOT_W-1:0]  slot;
    logic [INSTR_W-1:0] instrument;
    side_e              side;
    ack_status_e        status;
    logic [7:0]         reason;
  } ack_t;

  // 64 bits
  typedef struct packed {
    logic [20:0]             reserved;
    logic [INSTR_W-1:0]      instrument;
    side_e                   side;
    logic signed [QTY_W-1:0] quantity;
  } fill_t;

  // 16 bits, one per request in request order while the verdict port is enabled
  typedef struct packed {
    logic [3:0]        reserved;
    logic              pass;
    logic [SLOT_W-1:0] slot;
  } verdict_t;

  // Exchange protocol: little-endian, every message a multiple of 8 bytes, length in bytes 0
  // and 1, type in byte 2
  localparam logic [7:0] MSG_NEW = 8'h01;
  localparam logic [7:0] MSG_REPLACE = 8'h02;
  localparam logic [7:0] MSG_CANCEL = 8'h03;
  localparam logic [7:0] MSG_HEARTBEAT = 8'h04;
  localparam logic [7:0] MSG_ACCEPTED = 8'h11;
  localparam logic [7:0] MSG_REPLACED = 8'h12;
  localparam logic [7:0] MSG_CANCELED = 8'h13;
  localparam logic [7:0] MSG_REJECTED = 8'h14;
  localparam logic [7:0] MSG_EXECUTED = 8'h15;

  localparam int unsigned LEN_NEW = 24;
  localparam int unsigned LEN_REPLACE = 24;
  localparam int unsigned LEN_CANCEL = 8;
  localparam int unsigned LEN_HEARTBEAT = 8;
  localparam int unsigned LEN_ACCEPTED = 8;
  localparam int unsigned LEN_REPLACED = 16;
  localparam int unsigned LEN_CANCELED = 8;
  localparam int unsigned LEN_REJECTED = 8;
  localparam int unsigned LEN_EXECUTED = 24;
  localparam int unsigned MSG_MAX_BYTES = 64;
  localparam int unsigned MSG_MAX_WORDS = MSG_MAX_BYTES / 8;
  localparam int unsigned MSG_LEN_W = 7;

  // Words of one receive ring read, enough for the longest answer
  localparam int unsigned RX_READ_WORDS = LEN_EXECUTED / 8;

  // Token: slot in the upper 11 bits, the side's order count in the lower 21
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [COUNT_W-1:0] count;
  } token_t;

  // Instrument table, one record per instrument
  typedef struct packed {
    logic                  enabled;
    logic [SESSION_W-1:0]  session;
    logic [SECURITY_W-1:0] security;
  } instrument_t;

  // Order table, one row per instrument with both sides
  typedef enum logic [1:0] {
    FLIGHT_NONE    = 2'd0,
    FLIGHT_NEW     = 2'd1,
    FLIGHT_REPLACE = 2'd2,
    FLIGHT_CANCEL  = 2'd3
  } flight_e;

  typedef struct packed {
    logic               live;
    logic [COUNT_W-1:0] live_count;
    logic [COUNT_W-1:0] next_count;
    flight_e            flight;
    logic [COUNT_W-1:0] flight_count;
  } side_row_t;

  // Indexed by side_e
  typedef side_row_t [1:0] order_row_t;

  // Outbound message descriptors, orders and configuration to the send queue
  typedef enum logic [2:0] {
    KIND_NONE      = 3'd0,
    KIND_NEW       = 3'd1,
    KIND_REPLACE   = 3'd2,
    KIND_CANCEL    = 3'd3,
    KIND_HEARTBEAT = 3'd4,
    KIND_SOFTWARE  = 3'd5
  } msg_kind_e;

  // Verdict state of a queued message; a message that needs no verdict is queued as pass
  typedef enum logic [1:0] {
    VERDICT_WAIT   = 2'd0,
    VERDICT_PASS   = 2'd1,
    VERDICT_REJECT = 2'd2
  } verdict_state_e;

  typedef struct packed {
    msg_kind_e             kind;
    side_e                 side;
    logic [SLOT_W-1:0]     slot;
    token_t                token;
    token_t                old_token;
    logic [SECURITY_W-1:0] security;
    logic [PRICE_W-1:0]    price;
    logic [QTY_W-1:0]      quantity;
    verdict_state_e        verdict;
    logic [VSEQ_W-1:0]     vseq;
  } msg_t;

  // A verdict as the orders unit passes it on, after the slot check
  typedef struct packed {
    logic              valid;
    logic              pass;
    logic [VSEQ_W-1:0] vseq;
  } verdict_event_t;

  // An order message removed by orders-off before it committed, send queue to orders
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    msg_kind_e         kind;
    token_t            token;
    verdict_state_e    verdict;
    logic [VSEQ_W-1:0] vseq;
  } flush_t;

  // An exchange answer, decoder to orders
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [7:0]           msg_type;
    logic [7:0]           reason;
    token_t               token;
    token_t               new_token;
    logic [QTY_W-1:0]     quantity;
    logic [PRICE_W-1:0]   price;
    logic [QTY_W-1:0]     leaves;
  } answer_t;

  // Instrument record write, configuration to orders
  typedef struct packed {
    logic [INSTR_W-1:0] instrument;
    instrument_t        record;
  } instrument_write_t;

  // TCP client states
  typedef enum logic [3:0] {
    TCP_CLOSED      = 4'd0,
    TCP_SYN_SENT    = 4'd1,
    TCP_ESTABLISHED = 4'd2,
    TCP_FIN_WAIT_1  = 4'd3,
    TCP_FIN_WAIT_2  = 4'd4,
    TCP_CLOSING     = 4'd5,
    TCP_TIME_WAIT   = 4'd6,
    TCP_CLOSE_WAIT  = 4'd7,
    TCP_LAST_ACK    = 4'd8
  } tcp_state_e;

  // TCP flags in header order, bit 0 FIN
  localparam int unsigned TCP_FIN = 0;
  localparam int unsigned TCP_SYN = 1;
  localparam int unsigned TCP_RST = 2;
  localparam int unsigned TCP_PSH = 3;
  localparam int unsigned TCP_ACK = 4;

  // Session commands
  typedef enum logic [2:0] {
    COMMAND_NONE       = 3'd0,
    COMMAND_CONNECT    = 3'd1,
    COMMAND_CLOSE      = 3'd2,
    COMMAND_ABORT      = 3'd3,
    COMMAND_ORDERS_ON  = 3'd4,
    COMMAND_ORDERS_OFF = 3'd5
  } command_e;

  // Last error of a session, in its STATE register
  typedef enum logic [3:0] {
    ERROR_NONE        = 4'd0,
    ERROR_RESET       = 4'd1,
    ERROR_RETRIES     = 4'd2,
    ERROR_SYN_RETRIES = 4'd3,
    ERROR_PROTOCOL    = 4'd4,
    ERROR_ABORTED     = 4'd5,
    ERROR_FIN_TIMEOUT = 4'd6
  } session_error_e;

  // Global settings, configuration to every unit
  typedef struct packed {
    logic                  verdict_enable;
    logic                  speculation_enable;
    logic [MAC_ADDR_W-1:0] mac;
    logic [IP_ADDR_W-1:0]  ip;
    logic [7:0]            ttl;
    logic [TICK_W-1:0]     tick_divider;
    logic [TICK_W-1:0]     rto_initial;
    logic [TICK_W-1:0]     rto_max;
    logic [7:0]            retry_limit;
    logic [TICK_W-1:0]     delayed_ack;
    logic [TICK_W-1:0]     persist;
    logic [TICK_W-1:0]     heartbeat_idle;
    logic [TICK_W-1:0]     time_wait;
  } global_cfg_t;

  // Settings of one session
  typedef struct packed {
    logic [MAC_ADDR_W-1:0] peer_mac;
    logic [IP_ADDR_W-1:0]  peer_ip;
    logic [PORT_W-1:0]     local_port;
    logic [PORT_W-1:0]     peer_port;
    logic [SEQ_W-1:0]      iss;
    logic [15:0]           mss;
  } session_cfg_t;

  // Register map, byte addresses
  localparam int unsigned ADDR_W = 12;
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
  localparam int unsigned SESSION_STRIDE = 'h80;

  // Registers of a session, offsets within its block
  localparam logic [6:0] SESSION_PEER_MAC_LO = 7'h00;
  localparam logic [6:0] SESSION_PEER_MAC_HI = 7'h04;
  localparam logic [6:0] SESSION_PEER_IP = 7'h08;
  localparam logic [6:0] SESSION_PORTS = 7'h0C;
  localparam logic [6:0] SESSION_ISS = 7'h10;
  localparam logic [6:0] SESSION_MSS = 7'h14;
  localparam logic [6:0] SESSION_COMMAND = 7'h18;
  localparam logic [6:0] SESSION_STATE = 7'h1C;
  localparam logic [6:0] SESSION_SND_UNA = 7'h20;
  localparam logic [6:0] SESSION_SND_NXT = 7'h24;
  localparam logic [6:0] SESSION_SND_MAX = 7'h28;
  localparam logic [6:0] SESSION_RCV_NXT = 7'h2C;
  localparam logic [6:0] SESSION_PEER_WINDOW = 7'h30;
  localparam logic [6:0] SESSION_RETRANSMISSIONS = 7'h34;

  // CONTROL, STATUS and interrupt bits
  localparam int unsigned CONTROL_VERDICT_ENABLE = 0;
  localparam int unsigned CONTROL_SPECULATION_ENABLE = 1;
  localparam int unsigned CONTROL_CLEAR_COUNTERS = 2;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_SW_RX_VALID = 1;
  localparam int unsigned STATUS_SW_SEND_BUSY = 2;
  localparam int unsigned STATUS_VERDICT_WAIT = 3;
  // Interrupt causes: one event bit per session, then the global causes
  localparam int unsigned IRQ_SESSION = 0;
  localparam int unsigned IRQ_SW_RX = 4;
  localparam int unsigned IRQ_UNMATCHED = 5;
  localparam int unsigned IRQ_VERDICT_MISMATCH = 6;
  localparam int unsigned IRQ_PROTOCOL_ERROR = 7;
  localparam int unsigned IRQ_CAUSES = 8;

  // Counters in address order; counter i sits at ADDR_COUNTERS + 4 i
  typedef enum int unsigned {
    COUNT_TX_FRAMES          = 0,
    COUNT_TX_BYTES           = 1,
    COUNT_RX_FRAMES          = 2,
    COUNT_RX_BYTES           = 3,
    COUNT_RETRANSMITTED      = 4,
    COUNT_DUPLICATE_ACKS     = 5,
    COUNT_SPEC_COMMITTED     = 6,
    COUNT_SPEC_REJECTED      = 7,
    COUNT_SPEC_LATE          = 8,
    COUNT_VERDICT_MISMATCH   = 9,
    COUNT_REJECTS            = 10,
    COUNT_UNMATCHED          = 10 + REASONS,
    COUNT_EXCHANGE_CANCELS   = 11 + REASONS,
    COUNT_HEARTBEATS_IN      = 12 + REASONS,
    COUNT_HEARTBEATS_OUT     = 13 + REASONS,
    COUNT_SW_IN              = 14 + REASONS,
    COUNT_SW_OUT             = 15 + REASONS,
    COUNT_PROTOCOL_ERRORS    = 16 + REASONS,
    COUNT_RST_SENT           = 17 + REASONS,
    COUNT_DROPS              = 18 + REASONS
  } counter_e;

  // Receive drop reasons, counter COUNT_DROPS + reason
  typedef enum logic [3:0] {
    DROP_NOT_IPV4     = 4'd0,
    DROP_IP_HEADER    = 4'd1,
    DROP_NOT_TCP      = 4'd2,
    DROP_ADDRESS      = 4'd3,
    DROP_IP_CHECKSUM  = 4'd4,
    DROP_TCP_CHECKSUM = 4'd5,
    DROP_NO_SESSION   = 4'd6,
    DROP_MAC_ERROR    = 4'd7,
    DROP_LENGTH       = 4'd8
  } drop_e;

  localparam int unsigned DROPS = 9;
  localparam int unsigned COUNTERS = COUNT_DROPS + DROPS;

  // Configuration unit

  // Counter steps are amounts, since the byte counters add a whole frame in one cycle
  localparam int unsigned COUNT_STEP_W = 16;

  // Status of one session, session unit to configuration
  typedef struct packed {
    tcp_state_e           state;
    logic                 orders_on;
    logic                 sweep_running;
    session_error_e       last_error;
    logic [SEQ_W-1:0]     snd_una;
    logic [SEQ_W-1:0]     snd_nxt;
    logic [SEQ_W-1:0]     snd_max;
    logic [SEQ_W-1:0]     rcv_nxt;
    logic [WINDOW_W-1:0]  peer_window;
    logic [COUNTER_W-1:0] retransmissions;
    // One cycle, sets the session's interrupt cause
    logic                 alert;
  } session_status_t;

  // An answer that matched nothing, orders to configuration
  typedef struct packed {
    logic                 valid;
    logic [SESSION_W-1:0] session;
    logic [7:0]           msg_type;
    token_t               token;
  } unmatched_t;

  // Register fields
  localparam int unsigned INSTR_FLAGS_ENABLED = 0;
  localparam int unsigned INSTR_FLAGS_SESSION = 4;
  localparam int unsigned SIZE_INSTRUMENTS = 0;
  localparam int unsigned SIZE_SESSIONS = 16;
  localparam int unsigned UNMATCHED_TYPE = 0;
  localparam int unsigned UNMATCHED_SESSION = 8;
  localparam int unsigned SW_SEND_SESSION = 0;
  localparam int unsigned SW_SEND_LENGTH = 8;
  localparam int unsigned SW_RX_VALID = 0;
  localparam int unsigned SW_RX_SESSION = 8;
  localparam int unsigned SW_RX_LENGTH = 16;
  localparam int unsigned PORTS_LOCAL = 0;
  localparam int unsigned PORTS_PEER = 16;
  localparam int unsigned STATE_TCP = 0;
  localparam int unsigned STATE_ORDERS_ON = 4;
  localparam int unsigned STATE_SWEEP = 5;
  localparam int unsigned STATE_ERROR = 8;
  localparam int unsigned SW_BUFFER_WORDS = MSG_MAX_BYTES / 4;

  // Decoder

  // A received header with a bad length, decoder to configuration
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [7:0]           msg_type;
    logic [15:0]          length;
  } decode_error_t;

  // Send queue

  // Byte counts and entry counts between the send queue and transmit
  localparam int unsigned SENDQ_BYTES_W = 16;
  localparam int unsigned SENDQ_ENTRIES_W = 8;

  // Fields of an order message held in the descriptor RAM: the security id of a new, or the
  // live token of a replace, then price and quantity
  typedef struct packed {
    logic [31:0]        field;
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   quantity;
  } sendq_payload_t;

  // A removed order message with the answer that the orders unit writes for it
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    reason_e              answer;
    flush_t               message;
  } removal_t;

  // What a session can send now, send queue to transmit
  // head_bytes is the length of the message at the head, the first firm one whenever firm_bytes is
  // not 0, and 0 while a removed entry is there
  typedef struct packed {
    logic [SENDQ_BYTES_W-1:0] firm_bytes;
    logic [MSG_LEN_W-1:0]     head_bytes;
    logic                     speculative;
    logic [MSG_LEN_W-1:0]     speculative_bytes;
    logic                     abort_request;
  } sendq_status_t;

  // Length of the message that a new-data segment of the session would carry first, or 0
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [MSG_LEN_W-1:0] first_message_bytes(sendq_status_t status,
                                                               logic speculation_enable);
    // verilator lint_on UNUSEDSIGNAL
    if (status.firm_bytes != '0) begin
      return status.head_bytes;
    end else if (speculation_enable && status.speculative) begin
      return status.speculative_bytes;
    end
    return '0;
  endfunction

  // Batch query, transmit to send queue
  typedef struct packed {
    logic                     valid;
    logic [SESSION_W-1:0]     session;
    logic                     speculative;
    logic [SENDQ_BYTES_W-1:0] limit;
  } sendq_query_t;

  // Answer, one cycle after the query. An answer with bytes opens the frame.
  typedef struct packed {
    logic                       valid;
    logic [SENDQ_ENTRIES_W-1:0] entries;
    logic [SENDQ_BYTES_W-1:0]   bytes;
  } sendq_answer_t;

  // Checksum sum of the answered batch, three cycles after the query
  typedef struct packed {
    logic             valid;
    logic [SUM_W-1:0] sum;
  } sendq_sum_t;

  // Word of a queued message as it appears in the TCP payload, zero past its end. Software
  // messages are read from the configuration buffer instead.
  function automatic logic [WORD_W-1:0] sendq_word(msg_kind_e kind, side_e side, token_t token,
                                                   sendq_payload_t payload, int unsigned word);
    logic [WORD_W-1:0] value;
    value = '0;
    unique case (kind)
      KIND_NEW: begin
        case (word)
          0: value = {token, 7'b0, side, MSG_NEW, 16'(LEN_NEW)};
          1: value = {payload.price, payload.field};
          2: value = {32'b0, payload.quantity};
          default: value = '0;
        endcase
      end
      KIND_REPLACE: begin
        case (word)
          0: value = {payload.field, 8'b0, MSG_REPLACE, 16'(LEN_REPLACE)};
          1: value = {payload.price, token};
          2: value = {32'b0, payload.quantity};
          default: value = '0;
        endcase
      end
      KIND_CANCEL: begin
        if (word == 0) begin
          value = {token, 8'b0, MSG_CANCEL, 16'(LEN_CANCEL)};
        end
      end
      KIND_HEARTBEAT: begin
        if (word == 0) begin
          value = {32'b0, 8'b0, MSG_HEARTBEAT, 16'(LEN_HEARTBEAT)};
        end
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  // Orders unit

  // Counter events of the orders unit, one cycle each
  typedef struct packed {
    logic               verdict_mismatch;
    logic               unmatched;
    logic               exchange_cancel;
    logic [REASONS-1:0] rejects;
  } orders_counts_t;

  // Events of the order pipeline
  typedef enum logic [2:0] {
    ORDERS_IDLE    = 3'd0,
    ORDERS_ANSWER  = 3'd1,
    ORDERS_SWEEP   = 3'd2,
    ORDERS_REMOVAL = 3'd3,
    ORDERS_WRITE   = 3'd4,
    ORDERS_REQUEST = 3'd5
  } orders_event_e;

  // One pipeline event. The session is the request's from the port, the answer's, or the
  // swept one; count is the answer's or the removed message's token count.
  typedef struct packed {
    logic                 valid;
    orders_event_e        kind;
    logic                 row;
    logic [INSTR_W-1:0]   instrument;
    side_e                side;
    logic [SLOT_W-1:0]    slot;
    logic [SESSION_W-1:0] session;
    req_kind_e            request;
    logic                 malformed;
    logic [PRICE_W-1:0]   price;
    logic [QTY_W-1:0]     quantity;
    logic [7:0]           msg_type;
    logic [7:0]           reason;
    logic [COUNT_W-1:0]   count;
    logic                 leaves_zero;
    token_t               token;
    msg_kind_e            message;
    instrument_t          record;
    logic                 verdict_known;
    logic                 verdict_pass;
    logic [VSEQ_W-1:0]    vseq;
  } orders_event_t;

  // Mark an event's verdict known when it is taken in this cycle
  function automatic orders_event_t orders_observe(orders_event_t event_in,
                                                   verdict_event_t verdict);
    orders_event_t result;
    result = event_in;
    if (!event_in.verdict_known && verdict.valid && verdict.vseq == event_in.vseq) begin
      result.verdict_known = 1'b1;
      result.verdict_pass  = verdict.pass;
    end
    return result;
  endfunction

  // Both tables' records of one instrument, forwarded whole along the pipeline
  typedef struct packed {
    instrument_t instrument;
    order_row_t  order;
  } orders_row_t;

  // Session, transmit and receive

  // Segment kinds in the transmit unit's order of priority
  typedef enum logic [2:0] {
    SEGMENT_RST        = 3'd0,
    SEGMENT_SYN        = 3'd1,
    SEGMENT_ACK        = 3'd2,
    SEGMENT_RETRANSMIT = 3'd3,
    SEGMENT_FIN        = 3'd4,
    SEGMENT_DATA       = 3'd5,
    SEGMENT_HEARTBEAT  = 3'd6,
    SEGMENT_PROBE      = 3'd7
  } segment_kind_e;

  // What a session wants to send, session unit to transmit, held until the transmit unit takes
  // it at a frame boundary. Heartbeats reach the transmit unit as firm messages of the send
  // queue, so SEGMENT_HEARTBEAT is the segment that carries one alone.
  typedef struct packed {
    logic                rst;
    logic [SEQ_W-1:0]    rst_seq;
    logic [SEQ_W-1:0]    rst_ack;
    logic                rst_with_ack;
    logic                syn;
    logic                ack;
    logic                retransmit;
    logic                fin;
    logic                data;
    logic                probe;
    // Sequence numbers and the bytes new data and retransmission may use
    logic [SEQ_W-1:0]    snd_nxt;
    logic [SEQ_W-1:0]    snd_max;
    logic [SEQ_W-1:0]    snd_una;
    logic [15:0]         new_limit;
    logic [15:0]         retransmit_limit;
    logic [15:0]         mss;
    // Fields of every segment
    logic [SEQ_W-1:0]    rcv_nxt;
    logic [WINDOW_W-1:0] window;
    logic [15:0]         ip_id;
  } session_want_t;

  // A segment as the transmit unit starts it, and its end
  typedef struct packed {
    logic                 valid;
    logic [SESSION_W-1:0] session;
    segment_kind_e        kind;
    logic                 speculative;
    logic [SEQ_W-1:0]     seq;
    logic [15:0]          length;
    logic [5:0]           flags;
  } segment_start_t;

  typedef struct packed {
    logic                 valid;
    logic [SESSION_W-1:0] session;
    logic                 commit;
  } segment_end_t;

  // A received segment that passed every check, receive unit to session unit, at the frame's
  // end. The receive unit has already trimmed it against the session's rcv_nxt and window.
  typedef struct packed {
    logic                 valid;
    logic [SESSION_W-1:0] session;
    logic [5:0]           flags;
    logic [SEQ_W-1:0]     seq;
    logic [SEQ_W-1:0]     ack;
    logic [WINDOW_W-1:0]  window;
    // Payload length in the frame, and the bytes kept from rcv_nxt on
    logic [15:0]          length;
    logic [15:0]          kept;
    // The segment is acceptable by the standard test against rcv_nxt and the window
    logic                 acceptable;
    logic                 mss_valid;
    logic [15:0]          mss;
    // The session was CLOSED when the receive unit matched it, and the frame counts NO_SESSION
    logic                 closed;
  } segment_summary_t;

  // What the receive unit needs of each session to match, trim and place payload
  typedef struct packed {
    tcp_state_e          state;
    logic [SEQ_W-1:0]    rcv_nxt;
    logic [WINDOW_W-1:0] window;
    // Receive ring bytes committed since the connection started, where rcv_nxt's byte goes
    logic [SEQ_W-1:0]    committed;
  } session_receive_t;

endpackage
