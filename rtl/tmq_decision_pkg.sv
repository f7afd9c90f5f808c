// Quote decision types

package tmq_decision_pkg;

  import tmq_pkg::*;

  // Bucket full time and cycle counter
  localparam int unsigned TIME_W = 48;

  // Side flags are indexed {instrument, side}
  localparam int unsigned SIDE_INDEX_W = INSTR_W + 1;

  typedef enum logic [1:0] {
    SLOT_QUEUED = 2'd0,
    SLOT_PORT   = 2'd1,
    SLOT_SENT   = 2'd2,
    SLOT_VOID   = 2'd3
  } slot_status_e;

  // Reference a desired quote is compared with
  typedef enum logic [1:0] {
    REF_NONE    = 2'd0,
    REF_REQUEST = 2'd1,
    REF_PENDING = 2'd2,
    REF_PREVIOUS = 2'd3
  } ref_e;

  typedef struct packed {
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   quantity;
  } quote_t;

  typedef struct packed {
    req_kind_e            kind;
    quote_t               quote;
    logic [GEN_W-1:0]     generation;
    logic [REQ_SEQ_W-1:0] seq_num;
    logic                 released;
    logic                 kill;
  } slot_request_t;

  typedef struct packed {
    logic                 valid;
    logic                 cancel;
    logic                 kill;
    quote_t               quote;
    logic [GEN_W-1:0]     generation;
    logic [REQ_SEQ_W-1:0] seq_num;
    logic                 bank;
    logic [1:0]           commits;
  } slot_pending_t;

  typedef struct packed {
    logic               busy;
    slot_status_e       status;
    logic [INSTR_W-1:0] instrument;
    side_e              side;
    logic               live;
    quote_t             live_quote;
    slot_request_t      request;
    slot_pending_t      pending;
  } slot_t;

  // Action of one side against its reference
  typedef enum logic [1:0] {
    ACT_NOTHING = 2'd0,
    ACT_NEW     = 2'd1,
    ACT_REPLACE = 2'd2,
    ACT_CANCEL  = 2'd3
  } action_e;

  // What the ack step did to its slot
  typedef enum logic [1:0] {
    ACK_FREE           = 2'd0,
    ACK_RELEASE_QUOTE  = 2'd1,
    ACK_RELEASE_CANCEL = 2'd2
  } ack_action_e;

  // Ack step result, one per resolution
  typedef struct packed {
    logic               valid;
    logic [INSTR_W-1:0] instrument;
    side_e              side;
    logic               install;
    ack_action_e        action;
  } ack_effect_t;

  // Decision result for one side, as seen by the next update
  typedef struct packed {
    logic alloc;
    logic alloc_cancel;
    logic store;
    logic store_cancel;
    logic clear;
  } side_effect_t;

  // Stage 20 view of one side, against the slots after the resolution two cycles back
  typedef struct packed {
    logic      enable;
    quote_t    desired;
    logic      in_flight;
    req_kind_e request_kind;
    quote_t    request_quote;
    logic      pending_valid;
    logic      pending_cancel;
    logic      pending_kill;
    quote_t    live_quote;
    logic      moved_live;
    logic      moved_request;
    logic      moved_pending;
    logic      moved_previous;
  } side_view_t;

  // Slot allocation as written by the resolution
  typedef struct packed {
    slot_request_t request;
    logic          live;
    quote_t        live_quote;
  } slot_alloc_t;

  // Update at stage 20, registered for the resolution
  typedef struct packed {
    logic                 valid;
    logic                 stale;
    logic [INSTR_W-1:0]   instrument;
    logic [GEN_W-1:0]     generation;
    logic [REQ_SEQ_W-1:0] seq_num;
    logic                 bank;
    logic                 mode_off;
    logic                 fair;
    logic                 position;
    logic [1:0]           commits;
    side_view_t [1:0]     side;
  } decision_t;

endpackage
