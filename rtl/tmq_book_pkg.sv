// Order-book builder package

package tmq_book_pkg;

  // Builder sizes
  typedef struct packed {
    int unsigned instruments;
    int unsigned sets;
    int unsigned ways;
    int unsigned stash;
    int unsigned levels;
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
    instruments: 1024,
    sets:        4096,
    ways:        4,
    stash:       16,
    levels:      16
  };

  // Field widths at the ports
  localparam int unsigned INSTR_W = 10;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned REF_W = 64;
  localparam int unsigned PRICE_W = 32;
  localparam int unsigned QTY_W = 32;

  // Internal widths, sized for the largest configuration
  localparam int unsigned SET_W = 16;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned AGG_W = 48;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned ORDERS_W = 16;
  localparam int unsigned DELTA_W = ORDERS_W + 1;

  // Record FIFO and pipeline positions, cycles after the message handshake
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned STAGE_ORDERS = 2;
  localparam int unsigned STAGE_LEVELS = 6;
  localparam int unsigned STAGE_PUBLISH = 10;
  localparam int unsigned LATENCY_LIMIT = 16;
  localparam int unsigned REPLACE_LATENCY_LIMIT = 18;

  typedef enum logic {
    SIDE_BID = 1'b0,
    SIDE_ASK = 1'b1
  } side_e;

  // Message kinds; 6 and 7 are unknown and dropped
  typedef enum logic [2:0] {
    KIND_ADD     = 3'd0,
    KIND_EXECUTE = 3'd1,
    KIND_CANCEL  = 3'd2,
    KIND_DELETE  = 3'd3,
    KIND_REPLACE = 3'd4,
    KIND_CLEAR   = 3'd5
  } msg_kind_e;

  // Port records

  // 256 bits
  typedef struct packed {
    logic [17:0]        reserved;
    msg_kind_e          kind;
    logic [INSTR_W-1:0] instrument;
    side_e              side;
    logic [SEQ_W-1:0]   feed_seq;
    logic [REF_W-1:0]   reference;
    logic [REF_W-1:0]   new_reference;
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   quantity;
  } msg_t;

  typedef struct packed {
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   quantity;
  } level_t;

  // 448 bits, the quote engine's book record bit for bit, level 1 first within each side
  typedef struct packed {
    logic [21:0]        reserved;
    logic [INSTR_W-1:0] instrument;
    logic [SEQ_W-1:0]   seq_num;
    level_t [0:2]       bid;
    level_t [0:2]       ask;
  } book_t;

  // Operations between units

  typedef enum logic [2:0] {
    OP_ADD            = 3'd0,
    OP_REDUCE         = 3'd1,
    OP_DELETE         = 3'd2,
    OP_REPLACE_DELETE = 3'd3,
    OP_REPLACE_ADD    = 3'd4,
    OP_CLEAR          = 3'd5,
    OP_QUERY          = 3'd6
  } op_kind_e;

  // Intake to order table, valid in cycle STAGE_ORDERS of its slot. The add half of a replace
  // carries the new reference, its set, price and quantity; its instrument and side are
  // ignored, because the order table takes them from the order that the delete half removed.
  typedef struct packed {
    logic               valid;
    op_kind_e           kind;
    logic [INSTR_W-1:0] instrument;
    side_e              side;
    logic [REF_W-1:0]   reference;
    logic [SET_W-1:0]   set;
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   quantity;
  } op_t;

  typedef enum logic [2:0] {
    LEVEL_NONE     = 3'd0,
    LEVEL_INCREASE = 3'd1,
    LEVEL_DECREASE = 3'd2,
    LEVEL_CLEAR    = 3'd3,
    LEVEL_QUERY    = 3'd4
  } level_kind_e;

  // Order table to level book, valid in cycle STAGE_LEVELS of its slot. The delete half of a
  // replace sets replace_first and publishes nothing; the add half sets replace_second and
  // compares its final view with the view before the delete half.
  typedef struct packed {
    logic                      valid;
    level_kind_e               kind;
    logic                      replace_first;
    logic                      replace_second;
    logic                      mark_inexact;
    logic signed [1:0]         order_delta;
    logic [INSTR_W-1:0]        instrument;
    side_e                     side;
    logic [PRICE_W-1:0]        price;
    logic [QTY_W-1:0]          quantity;
  } level_op_t;

  // Instrument status returned by a query
  typedef struct packed {
    logic [COUNT_W-1:0]  bid_count;
    logic [COUNT_W-1:0]  ask_count;
    logic                bid_unranked;
    logic                ask_unranked;
    logic                bid_degraded;
    logic                ask_degraded;
    logic                inexact;
    logic [ORDERS_W-1:0] orders;
    logic [SEQ_W-1:0]    seq_num;
  } query_t;

  // Register commands, configuration to intake
  typedef enum logic [1:0] {
    CMD_CLEAR     = 2'd0,
    CMD_CLEAR_ALL = 2'd1,
    CMD_QUERY     = 2'd2
  } cmd_kind_e;

  typedef struct packed {
    cmd_kind_e          kind;
    logic [INSTR_W-1:0] instrument;
  } cmd_t;

  // Event pulses to the counters, one cycle each

  typedef struct packed {
    logic add;
    logic execute;
    logic cancel;
    logic delete;
    logic replace;
    logic clear;
    logic stale;
    logic gap;
    logic drop_kind;
    logic drop_zero;
    logic drop_range;
  } intake_events_t;

  typedef struct packed {
    logic unknown;
    logic duplicate;
    logic mismatch;
    logic table_full;
    logic over_reduce;
  } orders_events_t;

  typedef struct packed {
    logic                      level_short;
    logic                      unranked_push;
    logic                      live_valid;
    logic signed [DELTA_W-1:0] live_delta;
  } levels_events_t;

  // Register map, byte addresses
  localparam logic [11:0] ADDR_CONTROL = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h004;
  localparam logic [11:0] ADDR_ERROR = 12'h008;
  localparam logic [11:0] ADDR_CLEAR = 12'h00C;
  localparam logic [11:0] ADDR_QUERY = 12'h010;
  localparam logic [11:0] ADDR_QUERY_BOOK = 12'h014;
  localparam logic [11:0] ADDR_QUERY_ORDERS = 12'h018;
  localparam logic [11:0] ADDR_QUERY_SEQ = 12'h01C;
  localparam logic [11:0] ADDR_SIZE = 12'h020;
  localparam logic [11:0] ADDR_COUNTERS = 12'h100;

  // Counters in address order
  typedef enum int unsigned {
    COUNT_ADD           = 0,
    COUNT_EXECUTE       = 1,
    COUNT_CANCEL        = 2,
    COUNT_DELETE        = 3,
    COUNT_REPLACE       = 4,
    COUNT_CLEAR         = 5,
    COUNT_STALE         = 6,
    COUNT_GAP           = 7,
    COUNT_DROP_KIND     = 8,
    COUNT_DROP_ZERO     = 9,
    COUNT_DROP_RANGE    = 10,
    COUNT_UNKNOWN       = 11,
    COUNT_DUPLICATE     = 12,
    COUNT_MISMATCH      = 13,
    COUNT_TABLE_FULL    = 14,
    COUNT_OVER_REDUCE   = 15,
    COUNT_LEVEL_SHORT   = 16,
    COUNT_UNRANKED_PUSH = 17,
    COUNT_RECORDS       = 18,
    COUNT_LIVE          = 19,
    COUNT_LIVE_PEAK     = 20
  } counter_e;

  localparam int unsigned COUNTERS = 21;

  // ERROR register bits
  typedef enum int unsigned {
    ERROR_STALE       = 0,
    ERROR_GAP         = 1,
    ERROR_DROP        = 2,
    ERROR_UNKNOWN     = 3,
    ERROR_DUPLICATE   = 4,
    ERROR_MISMATCH    = 5,
    ERROR_TABLE_FULL  = 6,
    ERROR_OVER_REDUCE = 7,
    ERROR_LEVEL_SHORT = 8
  } error_e;

  localparam int unsigned ERROR_BITS = 9;

  // Set index of a reference: its bits cut into set_bits-wide pieces from bit 0 up, the last
  // piece zero-extended, all XORed together
  function automatic logic [SET_W-1:0] set_of(input logic [REF_W-1:0] reference,
                                              input int unsigned set_bits);
    logic [SET_W-1:0] folded;
    logic [SET_W-1:0] mask;
    folded = '0;
    mask = SET_W'((32'd1 << set_bits) - 1);
    for (int unsigned bit_index = 0; bit_index < REF_W; bit_index += set_bits) begin
      folded ^= SET_W'(reference >> bit_index) & mask;
    end
    return folded;
  endfunction

endpackage
