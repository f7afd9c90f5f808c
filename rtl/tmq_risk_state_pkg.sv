// Risk state pipeline types

package tmq_risk_state_pkg;

  import tmq_risk_pkg::*;

  // Sum of the position and an open quantity, wide enough never to wrap
  localparam int unsigned EXPOSURE_W = POS_W + 2;

  // One token of the rate bucket in 16.16
  localparam logic [TOKEN_W-1:0] TOKEN = TOKEN_W'(1) << TOKEN_FRAC_W;

  // An event on its way from the RAM read to the commit, with the fields that the state uses.
  // Reads and writes mark the events that take part in the row forwarding.
  typedef struct packed {
    logic                    valid;
    logic                    reads;
    logic                    writes;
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
    logic [QTY_W-1:0]        fill_size;
    cmd_op_e                 op;
    logic [VALUE_W-1:0]      value;
    logic [PAYLOAD_W-1:0]    payload;
  } stage_event_t;

endpackage
