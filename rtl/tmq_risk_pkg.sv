// Pre-trade risk gate package

package tmq_risk_pkg;

  // Gate sizes
  typedef struct packed {
    int unsigned instruments;
    int unsigned request_depth;
    int unsigned ack_depth;
    int unsigned fill_depth;
  } cfg_t;

  // The ack FIFO holds request_depth + ack_depth entries, so that every request that the
  // request FIFO can hold still has room for its reject and acks keep flowing past a stalled
  // request port.
  localparam cfg_t CFG_DEFAULT = '{
    instruments:   1024,
    request_depth: 16,
    ack_depth:     16,
    fill_depth:    16
  };

  // Field widths at the ports, the quote engine's
  localparam int unsigned INSTR_W = 10;
  localparam int unsigned SLOT_W = 11;
  localparam int unsigned PRICE_W = 32;
  localparam int unsigned QTY_W = 32;
  localparam int unsigned GEN_W = 16;
  localparam int unsigned REQ_SEQ_W = 24;
  localparam int unsigned PAYLOAD_W = 128;

  // Internal widths
  localparam int unsigned POS_W = 48;
  localparam int unsigned OPEN_W = QTY_W + 1;
  localparam int unsigned NOTIONAL_W = 48;
  localparam int unsigned PRODUCT_W = PRICE_W + QTY_W;
  localparam int unsigned RELEASE_W = NOTIONAL_W + 1;
  localparam int unsigned OPEN_NOTIONAL_W = 60;
  localparam int unsigned LIMIT_W = 32;
  localparam int unsigned TOKEN_FRAC_W = 16;
  localparam int unsigned TOKEN_W = 32;
  localparam int unsigned REFILL_W = 17;
  localparam int unsigned BURST_W = 16;
  localparam int unsigned VALUE_W = 64;
  localparam int unsigned COUNTER_W = 32;

  // Pipeline positions, cycles after an event's issue cycle
  localparam int unsigned STAGE_READ = 1;
  localparam int unsigned STAGE_CHECK = 2;
  localparam int unsigned STAGE_COMMIT_A = 3;
  localparam int unsigned STAGE_COMMIT_B = 4;
  localparam int unsigned STAGE_WRITE = 5;

  // A release lowers the open notional seen by requests issued this many cycles after the
  // releasing event, or later
  localparam int unsigned RELEASE_DELAY = 6;

  // Input handshake to the first beat of the answer, port ready and no other traffic
  localparam int unsigned LATENCY_LIMIT = 10;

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

  // Reject reasons in priority order, carried in bits 7:0 of a reject
  typedef enum logic [3:0] {
    REASON_NONE       = 4'd0,
    REASON_MALFORMED  = 4'd1,
    REASON_IN_FLIGHT  = 4'd2,
    REASON_LIVE       = 4'd3,
    REASON_KILL       = 4'd4,
    REASON_DISABLED   = 4'd5,
    REASON_QUANTITY   = 4'd6,
    REASON_PRICE      = 4'd7,
    REASON_NOTIONAL   = 4'd8,
    REASON_SELF_CROSS = 4'd9,
    REASON_LONG       = 4'd10,
    REASON_SHORT      = 4'd11,
    REASON_CREDIT     = 4'd12,
    REASON_RATE       = 4'd13
  } reason_e;

  localparam int unsigned REASONS = 13;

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
    logic [7:0]         reserved_low;
  } ack_t;

  // 64 bits
  typedef struct packed {
    logic [20:0]             reserved;
    logic [INSTR_W-1:0]      instrument;
    side_e                   side;
    logic signed [QTY_W-1:0] quantity;
  } fill_t;

  // Per-instrument limit record, one row of the limit RAM
  typedef struct packed {
    logic                  enabled;
    logic                  self_cross;
    logic [QTY_W-1:0]      max_quantity;
    logic [NOTIONAL_W-1:0] max_notional;
    logic [PRICE_W-1:0]    reference;
    logic [PRICE_W-1:0]    collar;
    logic [LIMIT_W-1:0]    long_limit;
    logic [LIMIT_W-1:0]    short_limit;
  } limit_t;

  // Request in flight on a side
  typedef enum logic [1:0] {
    FLIGHT_NONE    = 2'd0,
    FLIGHT_NEW     = 2'd1,
    FLIGHT_REPLACE = 2'd2,
    FLIGHT_CANCEL  = 2'd3
  } flight_e;

  // One side of an instrument. The open quantity counts the live remainder and the quantity
  // of a new or replace in flight, so it never falls below the live remainder.
  typedef struct packed {
    logic               live;
    flight_e            flight;
    logic [QTY_W-1:0]   live_quantity;
    logic [PRICE_W-1:0] live_price;
    logic [OPEN_W-1:0]  open_quantity;
    logic [PRICE_W-1:0] flight_price;
  } side_state_t;

  // One row of the state RAM, indexed by side_e
  typedef struct packed {
    logic signed [POS_W-1:0] position;
    side_state_t [1:0]       sides;
  } row_t;

  // Register commands, configuration to intake
  typedef enum logic [2:0] {
    CMD_LIMIT    = 3'd0,
    CMD_POSITION = 3'd1,
    CMD_RESET    = 3'd2,
    CMD_QUERY    = 3'd3,
    CMD_CREDIT   = 3'd4,
    CMD_REFILL   = 3'd5,
    CMD_BURST    = 3'd6,
    CMD_TOKENS   = 3'd7
  } cmd_op_e;

  // Commands that name no instrument carry instrument 0. The value holds the position
  // (sign-extended), the credit limit, the refill, the burst or the token count.
  typedef struct packed {
    cmd_op_e            op;
    logic [INSTR_W-1:0] instrument;
    side_e              side;
    logic [VALUE_W-1:0] value;
    limit_t             limit;
  } cmd_t;

  // Events, intake to the pipeline

  typedef enum logic [2:0] {
    EVENT_REQUEST = 3'd0,
    EVENT_ACK     = 3'd1,
    EVENT_FILL    = 3'd2,
    EVENT_COMMAND = 3'd3,
    EVENT_KILL    = 3'd4
  } event_kind_e;

  // One issued event, decoded. The payload is the input record as received, zero-extended,
  // and is what the output FIFOs carry for a passed request, ack or fill. A kill conversion
  // carries the converted request in its payload and its decoded fields.
  typedef struct packed {
    logic                    valid;
    event_kind_e             kind;
    logic                    malformed;
    logic [INSTR_W-1:0]      instrument;
    side_e                   side;
    logic [SLOT_W-1:0]       slot;
    req_kind_e               request;
    logic [PRICE_W-1:0]      price;
    logic [QTY_W-1:0]        quantity;
    ack_status_e             status;
    logic signed [QTY_W-1:0] fill_quantity;
    cmd_t                    cmd;
    logic [PAYLOAD_W-1:0]    payload;
  } event_t;

  // Stateless results of the limits unit for the event issued STAGE_COMMIT_B cycles earlier
  typedef struct packed {
    logic                               disabled;
    logic                               quantity_fail;
    logic                               price_fail;
    logic                               notional_fail;
    logic                               self_cross;
    logic [NOTIONAL_W-1:0]              notional;
    logic signed [LIMIT_W+1:0]          long_threshold;
    logic signed [LIMIT_W+1:0]          short_threshold;
    logic signed [OPEN_NOTIONAL_W+1:0]  credit_threshold;
  } check_t;

  // Outcome of an event, state to output and configuration, in cycle STAGE_WRITE after issue
  typedef enum logic [2:0] {
    OUTCOME_NONE   = 3'd0,
    OUTCOME_PASS   = 3'd1,
    OUTCOME_REJECT = 3'd2,
    OUTCOME_ACK    = 3'd3,
    OUTCOME_FILL   = 3'd4
  } outcome_kind_e;

  typedef struct packed {
    logic                 valid;
    outcome_kind_e        kind;
    logic                 converted;
    reason_e              reason;
    logic [INSTR_W-1:0]   instrument;
    side_e                side;
    logic [SLOT_W-1:0]    slot;
    logic [PAYLOAD_W-1:0] payload;
  } outcome_t;

  // Event pulses to the counters, one cycle each, in cycle STAGE_WRITE after issue
  typedef struct packed {
    logic               passed_new;
    logic               passed_replace;
    logic               passed_cancel;
    logic               ack;
    logic               fill;
    logic               reject;
    reason_e            reason;
    logic               ack_idle;
    logic               ack_malformed;
    logic               fill_malformed;
    logic [OPEN_W-1:0]  unmatched;
  } state_events_t;

  // Query result, state to configuration
  typedef struct packed {
    logic valid;
    row_t row;
  } query_t;

  // Register map, byte addresses
  localparam logic [11:0] ADDR_CONTROL = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h004;
  localparam logic [11:0] ADDR_SIZE = 12'h008;
  localparam logic [11:0] ADDR_LIMIT_FLAGS = 12'h010;
  localparam logic [11:0] ADDR_LIMIT_MAX_QUANTITY = 12'h014;
  localparam logic [11:0] ADDR_LIMIT_MAX_NOTIONAL_LO = 12'h018;
  localparam logic [11:0] ADDR_LIMIT_MAX_NOTIONAL_HI = 12'h01C;
  localparam logic [11:0] ADDR_LIMIT_REFERENCE = 12'h020;
  localparam logic [11:0] ADDR_LIMIT_COLLAR = 12'h024;
  localparam logic [11:0] ADDR_LIMIT_LONG = 12'h028;
  localparam logic [11:0] ADDR_LIMIT_SHORT = 12'h02C;
  localparam logic [11:0] ADDR_LIMIT_WRITE = 12'h030;
  localparam logic [11:0] ADDR_POSITION_LO = 12'h040;
  localparam logic [11:0] ADDR_POSITION_HI = 12'h044;
  localparam logic [11:0] ADDR_POSITION_LOAD = 12'h048;
  localparam logic [11:0] ADDR_RESET = 12'h04C;
  localparam logic [11:0] ADDR_QUERY = 12'h050;
  localparam logic [11:0] ADDR_QUERY_POSITION_LO = 12'h060;
  localparam logic [11:0] ADDR_QUERY_POSITION_HI = 12'h064;
  // Six words per side, bid at 0x068 and ask at 0x080
  localparam logic [11:0] ADDR_QUERY_SIDE = 12'h068;
  localparam int unsigned QUERY_SIDE_WORDS = 6;
  localparam logic [11:0] ADDR_CREDIT_LO = 12'h0A0;
  localparam logic [11:0] ADDR_CREDIT_HI = 12'h0A4;
  localparam logic [11:0] ADDR_OPEN_NOTIONAL_LO = 12'h0A8;
  localparam logic [11:0] ADDR_OPEN_NOTIONAL_HI = 12'h0AC;
  localparam logic [11:0] ADDR_REFILL = 12'h0B0;
  localparam logic [11:0] ADDR_BURST = 12'h0B4;
  localparam logic [11:0] ADDR_TOKENS = 12'h0B8;
  localparam logic [11:0] ADDR_COUNTERS = 12'h100;

  // Words of a side in a query result, in address order
  typedef enum int unsigned {
    QUERY_FLAGS        = 0,
    QUERY_LIVE_QTY     = 1,
    QUERY_LIVE_PRICE   = 2,
    QUERY_OPEN_QTY_LO  = 3,
    QUERY_OPEN_QTY_HI  = 4,
    QUERY_FLIGHT_PRICE = 5
  } query_word_e;

  // Counters in address order; counter i sits at ADDR_COUNTERS + 4 i
  typedef enum int unsigned {
    COUNT_PASSED_NEW     = 0,
    COUNT_PASSED_REPLACE = 1,
    COUNT_PASSED_CANCEL  = 2,
    COUNT_ACKS           = 3,
    COUNT_FILLS          = 4,
    COUNT_REJECTS        = 5,
    COUNT_ACK_IDLE       = 5 + REASONS,
    COUNT_ACK_MALFORMED  = 6 + REASONS,
    COUNT_FILL_MALFORMED = 7 + REASONS,
    COUNT_UNMATCHED      = 8 + REASONS
  } counter_e;

  // Rejects by reason: counter COUNT_REJECTS + reason - 1
  localparam int unsigned COUNTERS = 9 + REASONS;

  // CONTROL and STATUS bits
  localparam int unsigned CONTROL_KILL = 0;
  localparam int unsigned CONTROL_CLEAR_COUNTERS = 1;
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_KILL = 1;
  localparam int unsigned STATUS_QUERY_DONE = 2;

endpackage
