// Tamarack-MMQG package

package tmq_pkg;

  // Engine sizes
  typedef struct packed {
    int unsigned instruments;
    int unsigned fill_window;
    int unsigned price_bits;
    int unsigned time_bits;
    int unsigned replay_epoch;
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
    instruments:  1024,
    fill_window:  20,
    price_bits:   32,
    time_bits:    48,
    replay_epoch: 256
  };

  // Field widths at the ports
  localparam int unsigned INSTR_W = 10;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned PRICE_W = 32;
  localparam int unsigned QTY_W = 32;
  localparam int unsigned GEN_W = 16;
  localparam int unsigned SLOT_W = 11;
  localparam int unsigned REQ_SEQ_W = 24;
  localparam int unsigned FRAC_W = 16;

  // Fixed-point widths inside the pricing path
  localparam int unsigned FV_W = PRICE_W + FRAC_W;
  localparam int unsigned RESV_W = FV_W + 3;
  localparam int unsigned RAW_W = PRICE_W + 1;
  localparam int unsigned RECIP_W = FRAC_W + 1;
  localparam int unsigned M_W = PRICE_W + 1;

  // Pipeline positions, cycles after the book handshake
  localparam int unsigned STAGE_BANK = 1;
  localparam int unsigned STAGE_SNAPSHOT = 2;
  localparam int unsigned STAGE_VERDICT = 3;
  localparam int unsigned STAGE_FAIR = 9;
  localparam int unsigned STAGE_RAW = 11;
  localparam int unsigned STAGE_CONSTRAINED = 18;
  localparam int unsigned STAGE_RESOLVE = 21;
  localparam int unsigned STAGE_SEND = 22;
  localparam int unsigned LATENCY_LIMIT = 24;

  // Initialization sweep covers the deepest RAM (two banks of records)
  localparam int unsigned INIT_W = INSTR_W + 1;

  // The ingress's book store is built in groups of one row of register-file macros, and the
  // replay scanner sends its pick in one copy per group
  localparam int unsigned BOOK_GROUP_DEPTH = 128;

  // The group count runs at elaboration only, so it never shows as covered.
  // verilator coverage_off
  function automatic int unsigned book_groups(int unsigned instruments);
    return (instruments + BOOK_GROUP_DEPTH - 1) / BOOK_GROUP_DEPTH;
  endfunction
  // verilator coverage_on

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

  typedef enum logic [2:0] {
    MODE_OFF         = 3'd0,
    MODE_TWO_SIDED   = 3'd1,
    MODE_BID_ONLY    = 3'd2,
    MODE_ASK_ONLY    = 3'd3,
    MODE_REDUCE_ONLY = 3'd4
  } mode_e;

  typedef enum logic [1:0] {
    SOURCE_MID    = 2'd0,
    SOURCE_MICRO1 = 2'd1,
    SOURCE_MICRO3 = 2'd2
  } source_e;

  // Port records

  typedef struct packed {
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   quantity;
  } level_t;

  // 448 bits, level 1 first within each side
  typedef struct packed {
    logic [21:0]        reserved;
    logic [INSTR_W-1:0] instrument;
    logic [SEQ_W-1:0]   seq_num;
    level_t [0:2]       bid;
    level_t [0:2]       ask;
  } book_t;

  // 64 bits
  typedef struct packed {
    logic [20:0]              reserved;
    logic [INSTR_W-1:0]       instrument;
    side_e                    side;
    logic signed [QTY_W-1:0]  quantity;
  } fill_t;

  // 128 bits
  typedef struct packed {
    req_kind_e              kind;
    side_e                  side;
    logic [SLOT_W-1:0]      slot;
    logic [INSTR_W-1:0]     instrument;
    logic [GEN_W-1:0]       generation;
    logic [REQ_SEQ_W-1:0]   seq_num;
    logic [PRICE_W-1:0]     price;
    logic [QTY_W-1:0]       quantity;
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

  // Per-instrument record as software stages it

  localparam int unsigned BANDS = 4;

  typedef struct packed {
    mode_e                          mode;
    source_e                        source;
    logic [2:0]                     band_count;
    logic [PRICE_W-1:0]             half_spread;
    logic [PRICE_W-1:0]             skew;
    logic [PRICE_W-1:0]             widen;
    logic [QTY_W-1:0]               base_size;
    logic [QTY_W-1:0]               soft_limit;
    logic [QTY_W-1:0]               hard_limit;
    logic [QTY_W-1:0]               lot;
    logic [BANDS-2:0][PRICE_W-1:0]  band_edge;
    logic [BANDS-1:0][PRICE_W-1:0]  tick;
    logic [PRICE_W-1:0]             collar;
    logic [PRICE_W-1:0]             threshold;
    logic [7:0]                     token_depth;
    logic [4:0]                     token_shift;
  } record_t;

  // Record slices as the pipeline reads them, one per unit

  typedef struct packed {
    source_e source;
  } fv_slice_t;

  typedef struct packed {
    mode_e              mode;
    logic [PRICE_W-1:0] half_spread;
    logic [PRICE_W-1:0] skew_factor;
    logic [PRICE_W-1:0] widen_factor;
    logic [QTY_W-1:0]   base_size;
    logic [QTY_W-1:0]   soft_limit;
    logic [QTY_W-1:0]   hard_limit;
    logic [QTY_W-1:0]   lot;
    logic [M_W-1:0]     lot_m;
  } inv_slice_t;

  typedef struct packed {
    logic [1:0]                     band_last;
    logic [BANDS-2:0][PRICE_W-1:0]  band_edge;
    logic [BANDS-1:0][PRICE_W-1:0]  tick;
    logic [BANDS-1:0][M_W-1:0]      tick_m;
    logic [PRICE_W-1:0]             collar;
  } cons_slice_t;

  typedef struct packed {
    logic [QTY_W-1:0] soft_limit;
  } fill_slice_t;

  typedef struct packed {
    logic [PRICE_W-1:0] threshold;
    logic [7:0]         token_depth;
    logic [4:0]         token_shift;
  } dec_slice_t;

  // Bundles between units

  // Update context, carried from stage 1 to the decision
  typedef struct packed {
    logic                  valid;
    logic                  replay;
    logic                  stale;
    logic [INSTR_W-1:0]    instrument;
    logic [SEQ_W-1:0]      seq_num;
    logic                  bank;
    logic [GEN_W-1:0]      generation;
    logic [PRICE_W-1:0]    best_bid;
    logic [PRICE_W-1:0]    best_ask;
  } ctx_t;

  // Ingress to fair value and inventory, stage 1
  typedef struct packed {
    ctx_t         ctx;
    level_t [0:2] bid;
    level_t [0:2] ask;
  } upd_t;

  // Ingress sequence verdict, stage 3
  typedef struct packed {
    logic valid;
    logic stale;
    logic gap;
  } verdict_t;

  // Fair value to inventory, stage 9
  typedef struct packed {
    ctx_t             ctx;
    logic             fair;
    logic [FV_W-1:0]  offset;
  } fv_t;

  // Inventory to constraint, stage 11
  typedef struct packed {
    ctx_t               ctx;
    logic               fair;
    logic               mode_off;
    logic               bid_enable;
    logic               ask_enable;
    logic [RAW_W-1:0]   bid_raw;
    logic [RAW_W-1:0]   ask_raw;
    logic [QTY_W-1:0]   bid_size;
    logic [QTY_W-1:0]   ask_size;
  } inv_t;

  // Constraint to decision, stage 18
  typedef struct packed {
    ctx_t               ctx;
    logic               fair;
    logic               mode_off;
    logic               bid_enable;
    logic               ask_enable;
    logic [PRICE_W-1:0] bid_price;
    logic [PRICE_W-1:0] ask_price;
    logic [QTY_W-1:0]   bid_size;
    logic [QTY_W-1:0]   ask_size;
  } cons_t;

  // Fill applied to the position, from inventory to decision
  typedef struct packed {
    logic               valid;
    logic [INSTR_W-1:0] instrument;
    side_e              side;
  } fill_evt_t;

  // Book update or replay entering stage 0
  typedef struct packed {
    logic               valid;
    logic [INSTR_W-1:0] instrument;
  } entry_evt_t;

  // Replay dropped by the sequence check, stage 3
  typedef struct packed {
    logic               valid;
    logic [INSTR_W-1:0] instrument;
  } replay_drop_t;

  // Fill that left the position past the soft limit, with the side to pull
  typedef struct packed {
    logic               valid;
    logic [INSTR_W-1:0] instrument;
    side_e              side;
  } pull_evt_t;

  // Position load and read-back, configuration to inventory
  typedef struct packed {
    logic                    load;
    logic                    read;
    logic [INSTR_W-1:0]      instrument;
    logic signed [QTY_W-1:0] value;
  } pos_cmd_t;

  // Event counts per cycle, summed into the counters
  typedef struct packed {
    logic [1:0] accepted;
    logic [1:0] gap;
    logic [1:0] out_stale;
    logic [1:0] out_no_fair;
    logic [1:0] out_quoted;
    logic [1:0] out_in_flight;
    logic [1:0] out_unchanged;
    logic [1:0] out_throttled;
    logic [1:0] out_position;
    logic [1:0] out_killed;
    logic [1:0] out_mode_off;
    logic [1:0] replays;
    logic [1:0] dropped;
    logic [1:0] rejected;
    logic [1:0] released;
    logic [1:0] bad_ack;
    logic [1:0] requests;
    logic [1:0] acks;
    logic [1:0] fills;
    logic [1:0] owed;
    logic [1:0] replay_dropped;
    logic [1:0] starved;
  } events_t;

  localparam int unsigned COUNTERS = $bits(events_t) / 2;

  // Register map, byte addresses

  localparam logic [11:0] REG_ID            = 12'h000;
  localparam logic [11:0] REG_CONTROL       = 12'h004;
  localparam logic [11:0] REG_KILL          = 12'h008;
  localparam logic [11:0] REG_STATUS        = 12'h00C;
  localparam logic [11:0] REG_GENERATION    = 12'h010;
  localparam logic [11:0] REG_ERROR         = 12'h014;
  localparam logic [11:0] REG_STAGE         = 12'h018;
  localparam logic [11:0] REG_COMMIT        = 12'h01C;
  localparam logic [11:0] REG_POS_VALUE     = 12'h020;
  localparam logic [11:0] REG_POS_LOAD      = 12'h024;
  localparam logic [11:0] REG_POS_READ      = 12'h028;
  localparam logic [11:0] REG_GLOBAL_DEPTH  = 12'h030;
  localparam logic [11:0] REG_GLOBAL_RATE   = 12'h034;

  // Staging window, one register per record field
  localparam logic [11:0] REG_W_MODE        = 12'h040;
  localparam logic [11:0] REG_W_SOURCE      = 12'h044;
  localparam logic [11:0] REG_W_BAND_COUNT  = 12'h048;
  localparam logic [11:0] REG_W_HALF_SPREAD = 12'h04C;
  localparam logic [11:0] REG_W_SKEW        = 12'h050;
  localparam logic [11:0] REG_W_WIDEN       = 12'h054;
  localparam logic [11:0] REG_W_BASE_SIZE   = 12'h058;
  localparam logic [11:0] REG_W_SOFT_LIMIT  = 12'h05C;
  localparam logic [11:0] REG_W_HARD_LIMIT  = 12'h060;
  localparam logic [11:0] REG_W_LOT         = 12'h064;
  localparam logic [11:0] REG_W_EDGE0       = 12'h068;
  localparam logic [11:0] REG_W_EDGE1       = 12'h06C;
  localparam logic [11:0] REG_W_EDGE2       = 12'h070;
  localparam logic [11:0] REG_W_TICK0       = 12'h074;
  localparam logic [11:0] REG_W_TICK1       = 12'h078;
  localparam logic [11:0] REG_W_TICK2       = 12'h07C;
  localparam logic [11:0] REG_W_TICK3       = 12'h080;
  localparam logic [11:0] REG_W_COLLAR      = 12'h084;
  localparam logic [11:0] REG_W_THRESHOLD   = 12'h088;
  localparam logic [11:0] REG_W_TOKEN_DEPTH = 12'h08C;
  localparam logic [11:0] REG_W_TOKEN_SHIFT = 12'h090;

  // Counters, one word each in events_t order from the most significant field
  localparam logic [11:0] REG_COUNTER_BASE  = 12'h100;

  localparam logic [31:0] ID_VALUE = 32'h544D_5101;

  // Status bits
  localparam int unsigned STATUS_READY = 0;
  localparam int unsigned STATUS_BUSY = 1;
  localparam int unsigned STATUS_GUARD = 2;
  localparam int unsigned STATUS_KILL = 3;
  localparam int unsigned STATUS_KILL_DRAINING = 4;
  localparam int unsigned STATUS_POS_VALID = 5;

  // Error register bits, write one to clear
  localparam int unsigned ERROR_BUSY = 0;
  localparam int unsigned ERROR_INVALID = 1;
  localparam int unsigned ERROR_INSTRUMENT = 2;
  localparam int unsigned ERROR_ADDRESS = 3;
  localparam int unsigned ERROR_RULE_LSB = 8;

  // Validation rule codes in the error register
  typedef enum logic [3:0] {
    RULE_NONE        = 4'd0,
    RULE_BAND_COUNT  = 4'd1,
    RULE_TICK        = 4'd2,
    RULE_LOT         = 4'd3,
    RULE_EDGE_ORDER  = 4'd4,
    RULE_EDGE_GRID   = 4'd5,
    RULE_LIMITS      = 4'd6,
    RULE_HARD_LIMIT  = 4'd7,
    RULE_MODE        = 4'd8,
    RULE_SOURCE      = 4'd9
  } rule_e;

endpackage
