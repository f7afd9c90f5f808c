// Order-entry proof properties in simulation

// The checker reads only some fields of the records it is given
/* verilator lint_off UNUSEDSIGNAL */

module tmq_oe_formal_props
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    // The reset clears the counts at once and also disables the assertions on the clock
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic              req_valid_i,
    input logic              req_ready_o,
    input logic [SLOT_W-1:0] req_slot_i,
    input logic              verdict_valid_i,
    input logic              verdict_ready_o,
    input logic              verdict_pass_i,
    input logic [SLOT_W-1:0] verdict_slot_i,
    input logic              verdict_enable_i,
    input logic              ack_valid_o,
    input logic              ack_ready_i,
    input logic [SLOT_W-1:0] ack_slot_o,

    // Order table write-back and queue pushes of the orders unit
    input logic          init_active_i,
    input logic          order_write_i,
    input order_row_t    row_old_i,
    input order_row_t    row_new_i,
    input orders_event_e write_kind_i,
    input logic          push_valid_i,
    input msg_t          push_msg_i,

    // Segments, commands and send variables of the sessions
    input segment_start_t                     segment_start_i,
    input segment_end_t                       segment_end_i,
    input logic                               command_valid_i,
    input logic            [   SESSION_W-1:0] command_session_i,
    input command_e                           command_i,
    input session_status_t [MAX_SESSIONS-1:0] session_status_i
);

  localparam int unsigned SLOTS = 2 ** SLOT_W;
  localparam int unsigned SESSIONS = CFG.sessions;
  localparam logic [SEQ_W-1:0] RING = SEQ_W'(CFG.tx_ring_bytes);

  // Count each side's requests still owed an answer or a reject verdict
  int unsigned              owed          [SLOTS];
  logic        [SLOT_W-1:0] verdict_slots [CFG.verdict_depth];
  int unsigned              verdict_head;
  int unsigned              verdict_count;
  logic                     req_take;
  logic                     verdict_take;
  logic                     ack_leave;
  logic                     verdict_reject;
  logic        [SLOT_W-1:0] verdict_slot;

  assign req_take       = req_valid_i && req_ready_o;
  assign verdict_take   = verdict_valid_i && verdict_ready_o;
  assign ack_leave      = ack_valid_o && ack_ready_i;
  assign verdict_slot   = verdict_slots[verdict_head];
  assign verdict_reject = verdict_take && !(verdict_pass_i && verdict_slot_i == verdict_slot);

  // Update only the slots named in this cycle, since the table is large
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < SLOTS; i++) owed[i] <= 0;
      verdict_head  <= 0;
      verdict_count <= 0;
    end else begin
      if (req_take) begin
        owed[req_slot_i] <= owed[req_slot_i] + 1 - 32'(ack_leave && ack_slot_o == req_slot_i) -
            32'(verdict_reject && verdict_slot == req_slot_i);
      end
      if (ack_leave && !(req_take && req_slot_i == ack_slot_o)) begin
        owed[ack_slot_o] <= owed[ack_slot_o] - 1 - 32'(verdict_reject && verdict_slot == ack_slot_o);
      end
      if (verdict_reject && !(req_take && req_slot_i == verdict_slot) &&
          !(ack_leave && ack_slot_o == verdict_slot)) begin
        owed[verdict_slot] <= owed[verdict_slot] - 1;
      end
      if (req_take && verdict_enable_i) begin
        verdict_slots[(verdict_head + verdict_count) % CFG.verdict_depth] <= req_slot_i;
      end
      if (verdict_take) verdict_head <= (verdict_head + 1) % CFG.verdict_depth;
      verdict_count <= verdict_count + 32'(req_take && verdict_enable_i) - 32'(verdict_take);
    end
  end

  // Exactly one answer: never an ack or a reject verdict for a side that is owed none
  assert property (@(posedge clk) disable iff (!rst_ni) ack_leave |-> owed[ack_slot_o] != 0)
  else $error("tmq_oe_formal_props: ack for slot %0d with no request owed one", ack_slot_o);

  assert property (@(posedge clk) disable iff (!rst_ni)
    verdict_reject && !(ack_leave && ack_slot_o == verdict_slot) |-> owed[verdict_slot] != 0)
  else $error("tmq_oe_formal_props: reject verdict for slot %0d already answered", verdict_slot);

  // One request in flight a side: flight set only by its push, cleared only by an answer, a
  // removal or a sweep step. A push may replace the flight of a message whose verdict rejected,
  // which the unit's own assertions check.
  for (genvar side = 0; side < 2; side++) begin : g_side
    assert property (@(posedge clk) disable iff (!rst_ni)
      order_write_i && !init_active_i && row_old_i[side].flight != FLIGHT_NONE &&
        row_new_i[side].flight != row_old_i[side].flight |->
        (row_new_i[side].flight == FLIGHT_NONE && (write_kind_i == ORDERS_ANSWER ||
        write_kind_i == ORDERS_REMOVAL || write_kind_i == ORDERS_SWEEP)) ||
        (write_kind_i == ORDERS_REQUEST && push_valid_i && push_msg_i.side == side_e'(side)))
    else $error("tmq_oe_formal_props: side %0d flight cleared by the wrong event", side);

    assert property (@(posedge clk) disable iff (!rst_ni)
      order_write_i && !init_active_i && row_old_i[side].flight == FLIGHT_NONE &&
        row_new_i[side].flight != FLIGHT_NONE |-> push_valid_i && push_msg_i.side == side_e'(side))
    else $error("tmq_oe_formal_props: side %0d flight set without a push", side);
  end

  // snd_max moves only at a commit, by the segment's length and FIN, and the transmit ring
  // never holds more than its size of unacknowledged data and the FIN
  for (genvar s = 0; s < SESSIONS; s++) begin : g_session
    logic             open_data;
    logic [SEQ_W-1:0] open_end;
    logic             start;
    logic             commit;
    logic             connect;
    logic             synchronized;

    assign start = segment_start_i.valid && segment_start_i.session == SESSION_W'(s);
    assign commit = segment_end_i.valid && segment_end_i.commit &&
        segment_end_i.session == SESSION_W'(s);
    assign connect = command_valid_i && command_session_i == SESSION_W'(s) &&
        command_i == COMMAND_CONNECT;
    assign synchronized = session_status_i[s].state != TCP_CLOSED &&
        session_status_i[s].state != TCP_SYN_SENT;

    always_ff @(posedge clk) begin
      if (start) begin
        open_data <= segment_start_i.kind == SEGMENT_DATA ||
            segment_start_i.kind == SEGMENT_HEARTBEAT;
        open_end <= segment_start_i.seq + SEQ_W'(segment_start_i.length) +
            SEQ_W'(segment_start_i.flags[TCP_FIN]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_ni)
      start && (segment_start_i.kind == SEGMENT_DATA || segment_start_i.kind == SEGMENT_HEARTBEAT)
        |-> segment_start_i.seq == session_status_i[s].snd_max)
    else $error("tmq_oe_formal_props: session %0d new data not at snd_max", s);

    assert property (@(posedge clk) disable iff (!rst_ni)
      commit && open_data && synchronized && !connect |=> session_status_i[s].snd_max == $past(
        open_end
    ))
    else $error("tmq_oe_formal_props: session %0d commit moved snd_max wrongly", s);

    assert property (@(posedge clk) disable iff (!rst_ni)
      !commit && !connect && session_status_i[s].state != TCP_SYN_SENT |=> $stable(
        session_status_i[s].snd_max
    ))
    else $error("tmq_oe_formal_props: session %0d snd_max moved without a commit", s);

    assert property (@(posedge clk) disable iff (!rst_ni)
      session_status_i[s].snd_max - session_status_i[s].snd_una <= RING + SEQ_W'(1))
    else $error("tmq_oe_formal_props: session %0d transmit ring overfilled", s);
  end

endmodule

// Attach the checker to every order-entry top
bind tmq_oe_top tmq_oe_formal_props #(
    .CFG(CFG)
) u_formal_props (
    .clk              (clk),
    .rst_ni           (rst_sync_n),
    .req_valid_i      (req_valid_i),
    .req_ready_o      (req_ready_o),
    .req_slot_i       (req_i.slot),
    .verdict_valid_i  (verdict_valid_i),
    .verdict_ready_o  (verdict_ready_o),
    .verdict_pass_i   (verdict_i.pass),
    .verdict_slot_i   (verdict_i.slot),
    .verdict_enable_i (global_cfg.verdict_enable),
    .ack_valid_o      (ack_valid_o),
    .ack_ready_i      (ack_ready_i),
    .ack_slot_o       (ack_o.slot),
    .init_active_i    (u_orders.u_pipe.init_active_q),
    .order_write_i    (u_orders.u_pipe.order_write),
    .row_old_i        (u_orders.u_pipe.row_old_q.order),
    .row_new_i        (u_orders.u_pipe.final_row.order),
    .write_kind_i     (u_orders.u_pipe.e4_q.kind),
    .push_valid_i     (push_valid),
    .push_msg_i       (push_msg),
    .segment_start_i  (segment_start),
    .segment_end_i    (segment_end),
    .command_valid_i  (command_valid),
    .command_session_i(command_session),
    .command_i        (command),
    .session_status_i (session_status)
);
