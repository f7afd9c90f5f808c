// Order-entry order pipeline

module tmq_oe_orders_pipe
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type ack_t = tmq_oe_pkg::ack_t,
    parameter type fill_t = tmq_oe_pkg::fill_t,
    localparam int unsigned CLAIM_W = 3,
    localparam int unsigned FREED = 8,
    localparam int unsigned REPORT_W = $bits(ack_t) > $bits(fill_t) ? $bits(ack_t) : $bits(fill_t)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input orders_event_t                     event_i,
    input logic                              event_held_i,
    input logic                              event_unsent_i,
    input verdict_event_t                    verdict_i,

    // Sides whose request was rejected by its verdict after its message was queued
    input logic    [FREED-1:0]              freed_valid_i,
    input logic    [FREED-1:0]              freed_new_i,
    input logic    [FREED-1:0][ SLOT_W-1:0] freed_slot_i,
    input flight_e [FREED-1:0]              freed_flight_i,
    input logic    [FREED-1:0][COUNT_W-1:0] freed_count_i,
    input logic           [MAX_SESSIONS-1:0] orders_open_i,

    output logic                                 init_done_o,
    output logic                                 write_busy_o,
    output logic                                 sweep_busy_o,
    output logic [MAX_SESSIONS-1:0][CLAIM_W-1:0] claims_o,

    output logic                 push_valid_o,
    output logic [SESSION_W-1:0] push_session_o,
    output msg_t                 push_msg_o,

    output logic                report_write_o,
    output logic                report_fill_o,
    output logic                report_held_o,
    output logic [  VSEQ_W-1:0] report_vseq_o,
    output logic [REPORT_W-1:0] report_data_o,
    output logic                release_o,

    output logic              instrument_update_o,
    output instrument_write_t instrument_record_o,
    output logic              instrument_done_o,
    output logic              instrument_refused_o,

    output unmatched_t     unmatched_o,
    output orders_counts_t counts_o
);

  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned INDEX_W = INSTRUMENTS > 1 ? $clog2(INSTRUMENTS) : 1;
  localparam logic [INDEX_W-1:0] INDEX_LAST = INDEX_W'(INSTRUMENTS - 1);
  localparam int unsigned ORDER_W = $bits(order_row_t);
  localparam int unsigned RECORD_W = $bits(instrument_t);
  localparam int unsigned STAGES = 4;

  // Reset sweep
  logic                         init_active_q;
  logic          [ INDEX_W-1:0] init_index_q;

  // Stage events, read in E1, forwarded and captured in E2, decided in E3, written in E4
  orders_event_t                e1_q;
  orders_event_t                e2_q;
  orders_event_t                e3_q;

  // Freed flight of the event's side, looked up in E1
  logic                         e1_held_q;
  logic                         freed_e2_q;
  logic          [   FREED-1:0] freed_hit;
  flight_e                      freed_flight_e2_q;
  logic          [ COUNT_W-1:0] freed_count_e2_q;
  logic                         freed_e3_q;
  flight_e                      freed_flight_e3_q;
  logic          [ COUNT_W-1:0] freed_count_e3_q;
  logic                         side_busy;
  logic                         freed_used_q;
  orders_event_t                e4_q;

  // The side's CANCEL still unsent: queued, or pushed after the answer was taken
  logic                         unsent_e1_q;
  logic                         unsent_e2_q;
  logic                         unsent_e3_q;
  logic                         unsent;
  orders_event_t [  STAGES-1:0] stage;

  // RAMs
  logic                         ram_read;
  order_row_t                   order_rdata;
  instrument_t                  record_rdata;
  logic                         order_write;
  logic                         record_write;
  logic          [ INDEX_W-1:0] write_index;
  order_row_t                   order_wdata;
  instrument_t                  record_wdata;

  // Forwarding
  logic                         from_e4_e2_q;
  logic                         from_past_e2_q;
  logic                         from_e4_e3_q;
  orders_row_t                  past_row_q;
  orders_row_t                  captured_q;
  orders_row_t                  row_in;
  orders_row_t                  final_row;

  // E3 decisions
  side_row_t                    side_in;
  side_row_t                    side_out;
  orders_row_t                  row_out;
  logic                         report_d;
  logic                         fill_d;
  logic                         own_answer_d;
  logic                         push_pending_d;
  logic                         refused_d;
  logic                         unmatched_d;
  logic                         exchange_cancel_d;
  ack_t                         ack;
  fill_t                        fill;
  token_t                       token_d;
  token_t                       old_token_d;

  // E4 registers
  orders_row_t                  row_new_q;
  orders_row_t                  row_old_q;
  logic                         report_q;
  logic                         fill_q;
  logic                         own_answer_q;
  logic                         push_pending_q;
  logic                         refused_q;
  logic                         unmatched_q;
  logic                         exchange_cancel_q;
  logic          [REPORT_W-1:0] report_data_q;
  logic          [         7:0] reason_q;
  token_t                       token_q;
  token_t                       old_token_q;

  // E4 outcome
  logic                         verdict_rejected;
  logic                         session_open;
  logic                         push;
  logic                         session_down;
  logic                         session_closed;
  logic                         commit;
  logic                         report_write;
  logic          [         7:0] report_reason;

  function automatic flight_e flight_of(msg_kind_e kind);
    unique case (kind)
      KIND_NEW:     return FLIGHT_NEW;
      KIND_REPLACE: return FLIGHT_REPLACE;
      KIND_CANCEL:  return FLIGHT_CANCEL;
      default:      return FLIGHT_NONE;
    endcase
  endfunction

  // The message pushed in this cycle is the CANCEL that the answer names
  function automatic logic cancel_pushed(logic [SESSION_W-1:0] session, token_t token);
    return push && e4_q.request == REQ_CANCEL && e4_q.session == session && token_q == token;
  endfunction

  // Write every row of both tables after reset
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_index_q  <= '0;
    end else if (init_active_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == INDEX_LAST) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_active_q;

  // Move the events along, each seeing the verdicts taken on the way
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_q <= '0;
      e2_q <= '0;
      e3_q <= '0;
      e4_q <= '0;
    end else begin
      e1_q <= orders_observe(event_i, verdict_i);
      e2_q <= orders_observe(e1_q, verdict_i);
      e3_q <= orders_observe(e2_q, verdict_i);
      e4_q <= orders_observe(e3_q, verdict_i);
    end
  end

  assign stage = {e4_q, e3_q, e2_q, e1_q};

  // Follow an answer's CANCEL from its lookup at issue to E3
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_e1_q <= 1'b0;
      unsent_e2_q <= 1'b0;
      unsent_e3_q <= 1'b0;
    end else begin
      unsent_e1_q <= event_unsent_i;
      unsent_e2_q <= unsent_e1_q || cancel_pushed(e1_q.session, e1_q.token);
      unsent_e3_q <= unsent_e2_q || cancel_pushed(e2_q.session, e2_q.token);
    end
  end

  assign unsent = unsent_e3_q || cancel_pushed(e3_q.session, e3_q.token);

  // Read both tables in E1
  assign ram_read = e1_q.valid && e1_q.row;

  tmq_ram_1r1w #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(ORDER_W)
  ) u_order_ram (
      .clk    (clk),
      .we_i   (order_write),
      .waddr_i(write_index),
      .wdata_i(order_wdata),
      .re_i   (ram_read),
      .raddr_i(INDEX_W'(e1_q.instrument)),
      .rdata_o(order_rdata)
  );

  tmq_ram_1r1w #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(RECORD_W)
  ) u_record_ram (
      .clk    (clk),
      .we_i   (record_write),
      .waddr_i(write_index),
      .wdata_i(record_wdata),
      .re_i   (ram_read),
      .raddr_i(INDEX_W'(e1_q.instrument)),
      .rdata_o(record_rdata)
  );

  // Pick the rows that the read in E1 will miss: E3 writes back two cycles later, E4 one
  // cycle later, both after the read has sampled the RAM
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      from_e4_e2_q   <= 1'b0;
      from_past_e2_q <= 1'b0;
      from_e4_e3_q   <= 1'b0;
    end else begin
      from_e4_e2_q <= ram_read && e3_q.valid && e3_q.row && e3_q.instrument == e1_q.instrument;
      from_past_e2_q <= ram_read && e4_q.valid && e4_q.row && e4_q.instrument == e1_q.instrument;
      from_e4_e3_q <= e2_q.valid && e2_q.row && e3_q.valid && e3_q.row &&
          e3_q.instrument == e2_q.instrument;
    end
  end

  // Capture the row in E2, the youngest copy first
  always_ff @(posedge clk) begin
    if (e2_q.valid && e2_q.row) begin
      if (from_e4_e2_q) begin
        captured_q <= final_row;
      end else if (from_past_e2_q) begin
        captured_q <= past_row_q;
      end else begin
        captured_q <= '{instrument: record_rdata, order: order_rdata};
      end
    end
  end

  // Keep the row written last cycle for the read that missed it
  always_ff @(posedge clk) begin
    if (e4_q.valid && e4_q.row) begin
      past_row_q <= final_row;
    end
  end

  // Look up the side in the freed set in E1 and carry the result to E3. A side has one entry at
  // most, and the entry is read before any later removal can clear it. A request that was held
  // was taken a cycle before it entered, so it ignores an entry added in the cycle it entered.
  always_comb begin
    for (int k = 0; k < FREED; k++) begin
      freed_hit[k] = freed_valid_i[k] && !(e1_held_q && freed_new_i[k]) &&
          freed_slot_i[k] == e1_q.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_held_q  <= 1'b0;
      freed_e2_q <= 1'b0;
      freed_e3_q <= 1'b0;
    end else begin
      e1_held_q  <= event_held_i;
      freed_e2_q <= freed_hit != '0;
      freed_e3_q <= freed_e2_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < FREED; k++) begin
      if (freed_hit[k]) begin
        freed_flight_e2_q <= freed_flight_i[k];
        freed_count_e2_q  <= freed_count_i[k];
      end
    end
    freed_flight_e3_q <= freed_flight_e2_q;
    freed_count_e3_q  <= freed_count_e2_q;
    freed_used_q      <= side_in.flight != FLIGHT_NONE && !side_busy;
  end

  // A flight whose reject verdict was taken counts as over before its removal arrives. A cancel
  // after a rejected cancel still waits, because both carry the live count, and the removal of
  // the first would clear the flight of the second.
  assign side_busy = side_in.flight != FLIGHT_NONE &&
      !(freed_e3_q && side_in.flight == freed_flight_e3_q &&
        side_in.flight_count == freed_count_e3_q &&
        !(freed_flight_e3_q == FLIGHT_CANCEL && e3_q.request == REQ_CANCEL));

  // Decide the event in E3 on the row left by every older event
  assign row_in  = from_e4_e3_q ? final_row : captured_q;
  assign side_in = row_in.order[e3_q.side];

  always_comb begin
    side_out          = side_in;
    row_out           = row_in;
    report_d          = 1'b0;
    fill_d            = 1'b0;
    own_answer_d      = 1'b0;
    push_pending_d    = 1'b0;
    refused_d         = 1'b0;
    unmatched_d       = 1'b0;
    exchange_cancel_d = 1'b0;
    token_d           = '{slot: e3_q.slot, count: side_in.next_count};
    old_token_d       = '{slot: e3_q.slot, count: side_in.live_count};

    ack               = '0;
    ack.slot          = e3_q.slot;
    ack.instrument    = e3_q.instrument;
    ack.side          = e3_q.side;
    ack.status        = ACK_ACCEPTED;
    ack.reason        = REASON_NONE;

    fill              = '0;
    fill.instrument   = e3_q.instrument;
    fill.side         = e3_q.side;
    fill.quantity     = e3_q.side == SIDE_BID ? e3_q.quantity : -e3_q.quantity;

    unique case (e3_q.kind)

      // Requests, checked in priority order
      ORDERS_REQUEST: begin
        report_d     = 1'b1;
        own_answer_d = 1'b1;
        ack.status   = ACK_REJECT_OTHER;
        if (e3_q.malformed) begin
          ack.reason = REASON_MALFORMED;
        end else if (side_busy) begin
          ack.reason = REASON_IN_FLIGHT;
        end else if (e3_q.request == REQ_NEW && side_in.live) begin
          ack.reason = REASON_LIVE;
        end else if (e3_q.request != REQ_CANCEL && !e3_q.record.enabled) begin
          ack.reason = REASON_DISABLED;
        end else if (e3_q.request != REQ_NEW && !side_in.live) begin
          ack.status = ACK_REJECT_UNKNOWN;
          ack.reason = REASON_NONE;
        end else begin
          report_d       = 1'b0;
          push_pending_d = 1'b1;
          ack.reason     = REASON_SESSION_DOWN;
          if (e3_q.request == REQ_CANCEL) begin
            side_out.flight       = FLIGHT_CANCEL;
            side_out.flight_count = side_in.live_count;
            token_d               = old_token_d;
          end else begin
            side_out.flight       = e3_q.request == REQ_NEW ? FLIGHT_NEW : FLIGHT_REPLACE;
            side_out.flight_count = side_in.next_count;
            side_out.next_count   = side_in.next_count + 1'b1;
          end
        end
      end

      // Exchange answers, matched by slot, session and count
      ORDERS_ANSWER: begin
        if (!e3_q.row || row_in.instrument.session != e3_q.session) begin
          unmatched_d = 1'b1;
        end else begin
          unique case (e3_q.msg_type)
            MSG_ACCEPTED: begin
              if (side_in.flight == FLIGHT_NEW && side_in.flight_count == e3_q.count) begin
                side_out.live       = 1'b1;
                side_out.live_count = side_in.flight_count;
                side_out.flight     = FLIGHT_NONE;
                report_d            = 1'b1;
              end else begin
                unmatched_d = 1'b1;
              end
            end
            MSG_REPLACED: begin
              if (side_in.flight == FLIGHT_REPLACE && side_in.flight_count == e3_q.count) begin
                side_out.live_count = side_in.flight_count;
                side_out.flight     = FLIGHT_NONE;
                report_d            = 1'b1;
              end else begin
                unmatched_d = 1'b1;
              end
            end
            // A CANCEL still queued cannot have been answered, so its flight stays
            MSG_CANCELED: begin
              if (side_in.live && side_in.live_count == e3_q.count) begin
                side_out.live = 1'b0;
                if (side_in.flight == FLIGHT_CANCEL && !unsent) begin
                  side_out.flight = FLIGHT_NONE;
                  report_d        = 1'b1;
                end else begin
                  exchange_cancel_d = 1'b1;
                end
              end else begin
                unmatched_d = 1'b1;
              end
            end
            MSG_REJECTED: begin
              if (side_in.flight != FLIGHT_NONE && side_in.flight_count == e3_q.count) begin
                side_out.flight = FLIGHT_NONE;
                report_d        = 1'b1;
                if (e3_q.reason == EXCHANGE_UNKNOWN_ORDER) begin
                  ack.status = ACK_REJECT_UNKNOWN;
                  if (side_in.flight != FLIGHT_NEW) begin
                    side_out.live = 1'b0;
                  end
                end else begin
                  ack.status = ACK_REJECT_OTHER;
                  ack.reason = REASON_EXCHANGE | {1'b0, e3_q.reason[6:0]};
                end
              end else begin
                unmatched_d = 1'b1;
              end
            end
            MSG_EXECUTED: begin
              report_d = 1'b1;
              fill_d   = 1'b1;
              if (side_in.live && side_in.live_count == e3_q.count && e3_q.leaves_zero) begin
                side_out.live = 1'b0;
              end
            end
            default: begin
              unmatched_d = 1'b1;
            end
          endcase
        end
      end

      // Session-loss sweep of one side
      ORDERS_SWEEP: begin
        if (row_in.instrument.session == e3_q.session) begin
          side_out.live = 1'b0;
          if (side_in.flight != FLIGHT_NONE) begin
            side_out.flight = FLIGHT_NONE;
            report_d        = 1'b1;
            ack.status      = ACK_REJECT_OTHER;
            ack.reason      = REASON_SESSION_LOST;
          end
        end
      end

      // Message removed from a send queue unsent
      ORDERS_REMOVAL: begin
        if (side_in.flight == flight_of(e3_q.message) && side_in.flight_count == e3_q.count) begin
          side_out.flight = FLIGHT_NONE;
        end
        if (e3_q.reason != REASON_NONE) begin
          report_d     = 1'b1;
          own_answer_d = 1'b1;
          ack.status   = ACK_REJECT_OTHER;
          ack.reason   = e3_q.reason;
        end
      end

      // Instrument record write; a change of the enable alone is always allowed
      ORDERS_WRITE: begin
        refused_d = (row_in.order[SIDE_BID].live || row_in.order[SIDE_ASK].live ||
                     row_in.order[SIDE_BID].flight != FLIGHT_NONE ||
                     row_in.order[SIDE_ASK].flight != FLIGHT_NONE) &&
            (e3_q.record.session != row_in.instrument.session ||
             e3_q.record.security != row_in.instrument.security);
        if (!refused_d) begin
          row_out.instrument = e3_q.record;
        end
      end

      default: begin
      end
    endcase

    if (e3_q.kind != ORDERS_WRITE) begin
      row_out.order[e3_q.side] = side_out;
    end
  end

  always_ff @(posedge clk) begin
    row_new_q     <= row_out;
    row_old_q     <= row_in;
    report_data_q <= fill_d ? REPORT_W'(fill) : REPORT_W'(ack);
    reason_q      <= ack.status == ACK_REJECT_OTHER ? ack.reason : REASON_NONE;
    token_q       <= token_d;
    old_token_q   <= old_token_d;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q          <= 1'b0;
      fill_q            <= 1'b0;
      own_answer_q      <= 1'b0;
      push_pending_q    <= 1'b0;
      refused_q         <= 1'b0;
      unmatched_q       <= 1'b0;
      exchange_cancel_q <= 1'b0;
    end else begin
      report_q          <= e3_q.valid && report_d;
      fill_q            <= fill_d;
      own_answer_q      <= own_answer_d;
      push_pending_q    <= e3_q.valid && push_pending_d;
      refused_q         <= refused_d;
      unmatched_q       <= e3_q.valid && unmatched_d;
      exchange_cancel_q <= e3_q.valid && exchange_cancel_d;
    end
  end

  // Queue write in E4: the session must be open now, and the verdict must not be a known reject
  assign verdict_rejected = e4_q.verdict_known && !e4_q.verdict_pass;
  assign session_open = orders_open_i[e4_q.session];
  assign push = push_pending_q && !verdict_rejected && session_open;
  assign session_closed = push_pending_q && !session_open;
  assign session_down = session_closed && !verdict_rejected;
  assign commit = !push_pending_q || push;

  // A request that is not queued still keeps the count it took
  always_comb begin
    final_row = commit ? row_new_q : row_old_q;
    final_row.order[e4_q.side].next_count = row_new_q.order[e4_q.side].next_count;
  end

  assign push_valid_o = push;
  assign push_session_o = e4_q.session;

  always_comb begin
    push_msg_o = '0;
    push_msg_o.kind      = e4_q.request == REQ_NEW ? KIND_NEW :
        e4_q.request == REQ_REPLACE ? KIND_REPLACE : KIND_CANCEL;
    push_msg_o.side = e4_q.side;
    push_msg_o.slot = e4_q.slot;
    push_msg_o.token = token_q;
    push_msg_o.old_token = e4_q.request == REQ_REPLACE ? old_token_q : '0;
    push_msg_o.security = row_old_q.instrument.security;
    push_msg_o.price = e4_q.price;
    push_msg_o.quantity = e4_q.quantity;
    push_msg_o.verdict = e4_q.verdict_known ? VERDICT_PASS : VERDICT_WAIT;
    push_msg_o.vseq = e4_q.vseq;
  end

  // Write the report; answers of the block's own are held until the verdict, and dropped
  // after a reject
  assign report_write = (report_q || session_down) && !(own_answer_q && verdict_rejected);
  assign report_reason = session_closed ? REASON_SESSION_DOWN : reason_q;

  assign report_write_o = report_write;
  assign report_fill_o = fill_q;
  assign report_held_o = own_answer_q && !e4_q.verdict_known;
  assign report_vseq_o = e4_q.vseq;
  assign report_data_o = report_data_q;
  assign release_o = e4_q.valid && e4_q.kind != ORDERS_WRITE && !report_write;

  // Write both tables back in E4, or clear them during the reset sweep
  assign order_write = init_active_q || (e4_q.valid && e4_q.row);
  assign record_write = init_active_q ||
      (e4_q.valid && e4_q.row && e4_q.kind == ORDERS_WRITE && !refused_q);
  assign write_index = init_active_q ? init_index_q : INDEX_W'(e4_q.instrument);
  assign order_wdata = init_active_q ? '0 : final_row.order;
  assign record_wdata = init_active_q ? '0 : final_row.instrument;

  // Answer the configuration's instrument write
  assign instrument_update_o = e4_q.valid && e4_q.kind == ORDERS_WRITE && e4_q.row && !refused_q;
  assign instrument_record_o = '{instrument: e4_q.instrument, record: e4_q.record};
  assign instrument_done_o = e4_q.valid && e4_q.kind == ORDERS_WRITE;
  assign instrument_refused_o = instrument_done_o && (refused_q || !e4_q.row);

  // Unmatched answers and the exchange's own cancels go to software
  always_comb begin
    unmatched_o          = '0;
    unmatched_o.valid    = unmatched_q || exchange_cancel_q;
    unmatched_o.session  = e4_q.session;
    unmatched_o.msg_type = e4_q.msg_type;
    unmatched_o.token    = e4_q.token;
  end

  // Count events. A reject of the block's own counts whatever its request's verdict, also when
  // a reject verdict keeps it out of the FIFO.
  always_comb begin
    counts_o                 = '0;
    counts_o.unmatched       = unmatched_q;
    counts_o.exchange_cancel = exchange_cancel_q;
    for (int unsigned r = 0; r < REASONS; r++) begin
      counts_o.rejects[r] = (report_q || session_closed) && report_reason == REASON_FIRST + 8'(r);
    end
  end

  // Report the events in the pipeline
  always_comb begin
    write_busy_o = 1'b0;
    sweep_busy_o = 1'b0;
    claims_o     = '0;
    for (int unsigned s = 0; s < STAGES; s++) begin
      write_busy_o |= stage[s].valid && stage[s].kind == ORDERS_WRITE;
      sweep_busy_o |= stage[s].valid && stage[s].kind == ORDERS_SWEEP;
      if (stage[s].valid && stage[s].kind == ORDERS_REQUEST && stage[s].row) begin
        claims_o[stage[s].session] += 1'b1;
      end
    end
  end

  // One request in flight per side
  assert property (@(posedge clk) disable iff (!rst_ni)
    push |-> row_old_q.order[e4_q.side].flight == FLIGHT_NONE || freed_used_q)
  else $error("tmq_oe_orders_pipe: message pushed for a side already in flight");

  // Pushes come only from requests, and reports only from events that hold a credit
  assert property (@(posedge clk) disable iff (!rst_ni)
    push_pending_q |-> e4_q.valid && e4_q.kind == ORDERS_REQUEST && !e4_q.malformed)
  else $error("tmq_oe_orders_pipe: push from an event other than a request");

  assert property (@(posedge clk) disable iff (!rst_ni)
    report_write |-> e4_q.valid && e4_q.kind != ORDERS_WRITE)
  else $error("tmq_oe_orders_pipe: report written without a reservation");

  // Self-made answers are the only held ones
  assert property (@(posedge clk) disable iff (!rst_ni)
    report_write && report_held_o |-> own_answer_q || session_down)
  else $error("tmq_oe_orders_pipe: exchange answer held for a verdict");

  // Nothing moves during the reset sweep
  assert property (@(posedge clk) disable iff (!rst_ni)
    init_active_q |-> !e1_q.valid && !event_i.valid)
  else $error("tmq_oe_orders_pipe: event issued during the reset sweep");

  // Events read and write rows of the table only
  assert property (@(posedge clk) disable iff (!rst_ni)
    e4_q.valid && e4_q.row |-> 32'(e4_q.instrument) < INSTRUMENTS)
  else $error("tmq_oe_orders_pipe: row written outside the table");

endmodule
