// Quote decision types

package tmq_decision_pkg;

  import tmq_pkg::*;

  // Sides are indexed {instrument, side}, which is also the slot number of their requests
  localparam int unsigned SIDE_INDEX_W = INSTR_W + 1;

  // Request queues between the resolution and the port
  localparam int unsigned DIRECT_DEPTH = 4;
  localparam int unsigned RELEASE_DEPTH = 16;

  typedef struct packed {
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   quantity;
  } quote_t;

  // Control state of one side
  typedef struct packed {
    logic in_flight;
    logic sent;
    logic cancel;
    logic live;
    logic pointer;
    logic refresh;
    logic owed;
    logic forced;
    logic cancel_after;
    logic requote_after;
  } side_state_t;

  // Whole-state write of one side by a resolution step
  typedef struct packed {
    logic                    valid;
    logic [SIDE_INDEX_W-1:0] index;
    side_state_t             state;
  } side_write_t;

  // Single-bit mark on one side (fill refresh, port handshake, limit pull)
  typedef struct packed {
    logic                    valid;
    logic [SIDE_INDEX_W-1:0] index;
  } side_mark_t;

  // Action of one side against its reference
  typedef enum logic [1:0] {
    ACT_NOTHING = 2'd0,
    ACT_NEW     = 2'd1,
    ACT_REPLACE = 2'd2,
    ACT_CANCEL  = 2'd3
  } action_e;

  // Stage 20 view of one side of the update
  typedef struct packed {
    logic         enable;
    quote_t       desired;
    quote_t [1:0] entry;
    logic [1:0]   moved_entry;
    logic         moved_previous;
  } side_view_t;

  // Update at stage 20, registered for the resolution
  typedef struct packed {
    logic                 valid;
    logic                 stale;
    logic [INSTR_W-1:0]   instrument;
    logic [GEN_W-1:0]     generation;
    logic [REQ_SEQ_W-1:0] seq_num;
    logic                 mode_off;
    logic                 fair;
    logic                 position;
    logic                 same_previous;
    side_view_t [1:0]     side;
  } decision_t;

  // Quote data written by one resolution, one entry per side at most
  typedef struct packed {
    logic [1:0]         valid;
    logic [INSTR_W-1:0] instrument;
    logic [1:0]         entry;
    quote_t [1:0]       quote;
  } quote_write_t;

  // Ack on its way to the resolution
  typedef struct packed {
    logic                    valid;
    logic                    index_ok;
    logic [SIDE_INDEX_W-1:0] index;
    ack_status_e             status;
  } ack_step_t;

  // Pull a side with a forced cancel, after its ack when it is in flight, else owed when it
  // is live
  function automatic side_state_t pull_side(input side_state_t state);
    side_state_t result;
    result = state;
    if (state.in_flight) begin
      result.cancel_after = 1'b1;
      result.forced = 1'b1;
    end else if (state.live) begin
      result.owed   = 1'b1;
      result.forced = 1'b1;
    end
    return result;
  endfunction

endpackage
