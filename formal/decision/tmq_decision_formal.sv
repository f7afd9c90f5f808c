// Decision unit proof harness

// Yosys reads the wrapper first, with the unit's own assertions ignored, because read_slang
// refuses their implications. The harness then instantiates the wrapper as an elaborated module.
`ifdef TMQ_FORMAL_DUT

module tmq_decision_formal_dut
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter  int unsigned INSTRUMENTS = 2,
    parameter  int unsigned TIME_BITS = 8,
    parameter  int unsigned REPLAY_EPOCH = 4,
    localparam int unsigned SIDES = 2 * INSTRUMENTS
) (
    input  logic                     clk,
    input  logic                     rst_ni,
    input  logic                     init_active_i,
    input  logic [       INIT_W-1:0] init_index_i,
    input  ctx_t                     early_i,
    input  cons_t                    cons_i,
    output logic                     slice_read_o,
    output logic [        INSTR_W:0] slice_addr_o,
    input  dec_slice_t               slice_i,
    input  entry_evt_t               entry_i,
    input  replay_drop_t             replay_drop_i,
    output logic                     replay_pick_valid_o,
    input  logic                     replay_pick_ready_i,
    output logic [      INSTR_W-1:0] replay_pick_instrument_o,
    input  fill_evt_t                fill_evt_i,
    input  pull_evt_t                pull_evt_i,
    input  logic [  INSTRUMENTS-1:0] bank_select_i,
    input  logic [        GEN_W-1:0] generation_i,
    input  logic                     kill_i,
    output logic                     kill_draining_o,
    input  logic [             15:0] global_depth_i,
    input  logic [              8:0] global_rate_i,
    output logic                     req_valid_o,
    input  logic                     req_ready_i,
    output req_t                     req_o,
    input  logic                     ack_valid_i,
    output logic                     ack_ready_o,
    input  ack_t                     ack_i,
    output events_t                  events_o,
    output logic [        SIDES-1:0] in_flight_o,
    output logic [        SIDES-1:0] sent_o,
    output logic [        SIDES-1:0] live_o,
    output logic [        SIDES-1:0] owed_o,
    output logic [        SIDES-1:0] forced_o,
    output logic [        SIDES-1:0] cancel_after_o,
    output logic [        SIDES-1:0] requote_after_o,
    output logic [  INSTRUMENTS-1:0] replay_o,
    output logic [        SIDES-1:0] decided_o,
    output logic [        SIDES-1:0] decided_cancel_o,
    output logic [        SIDES-1:0] issue_direct_o,
    output logic [        SIDES-1:0] issue_ack_o,
    output logic [        SIDES-1:0] issue_scan_o,
    output logic [        SIDES-1:0] issue_cancel_o,
    output logic [        SIDES-1:0] withdraw_o,
    output logic                     output_empty_o,
    output logic [        SIDES-1:0] cancel_o,
    output req_t [ DIRECT_DEPTH-1:0] direct_q_o,
    output logic [              1:0] direct_head_o,
    output logic [              2:0] direct_count_o,
    output req_t [RELEASE_DEPTH-1:0] release_q_o,
    output logic [              3:0] release_head_o,
    output logic [              4:0] release_count_o,
    output logic                     scanner_ok_o
);

  // Reduce the sizes, keeping every other field at its default
  function automatic cfg_t formal_cfg();
    cfg_t cfg;
    cfg              = CFG_DEFAULT;
    cfg.instruments  = INSTRUMENTS;
    cfg.time_bits    = TIME_BITS;
    cfg.replay_epoch = REPLAY_EPOCH;
    return cfg;
  endfunction

  localparam cfg_t FORMAL_CFG = formal_cfg();
  localparam int unsigned SW = $clog2(SIDES);

  tmq_decision #(
      .CFG(FORMAL_CFG)
  ) u_decision (
      .clk                     (clk),
      .rst_ni                  (rst_ni),
      .init_active_i           (init_active_i),
      .init_index_i            (init_index_i),
      .early_i                 (early_i),
      .cons_i                  (cons_i),
      .slice_read_o            (slice_read_o),
      .slice_addr_o            (slice_addr_o),
      .slice_i                 (slice_i),
      .entry_i                 (entry_i),
      .replay_drop_i           (replay_drop_i),
      .replay_pick_valid_o     (replay_pick_valid_o),
      .replay_pick_ready_i     (replay_pick_ready_i),
      .replay_pick_instrument_o(replay_pick_instrument_o),
      .fill_evt_i              (fill_evt_i),
      .pull_evt_i              (pull_evt_i),
      .bank_select_i           (bank_select_i),
      .generation_i            (generation_i),
      .kill_i                  (kill_i),
      .kill_draining_o         (kill_draining_o),
      .global_depth_i          (global_depth_i),
      .global_rate_i           (global_rate_i),
      .req_valid_o             (req_valid_o),
      .req_ready_i             (req_ready_i),
      .req_o                   (req_o),
      .ack_valid_i             (ack_valid_i),
      .ack_ready_o             (ack_ready_o),
      .ack_i                   (ack_i),
      .events_o                (events_o)
  );

  // Bring out the control state of every side
  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      in_flight_o[side]     = u_decision.u_sides.state_q[side].in_flight;
      cancel_o[side]        = u_decision.u_sides.state_q[side].cancel;
      sent_o[side]          = u_decision.u_sides.state_q[side].sent;
      live_o[side]          = u_decision.u_sides.state_q[side].live;
      owed_o[side]          = u_decision.u_sides.state_q[side].owed;
      forced_o[side]        = u_decision.u_sides.state_q[side].forced;
      cancel_after_o[side]  = u_decision.u_sides.state_q[side].cancel_after;
      requote_after_o[side] = u_decision.u_sides.state_q[side].requote_after;
    end
  end

  assign replay_o = u_decision.u_replay.bits_q;

  // Bring out the decision of this cycle's resolution
  always_comb begin
    decided_o        = '0;
    decided_cancel_o = '0;
    for (int unsigned side = 0; side < 2; side++) begin
      if (u_decision.u_resolve.active) begin
        decided_o[{SW'(u_decision.u_resolve.decision_i.instrument), 1'(side)}] = 1'b1;
        decided_cancel_o[{SW'(u_decision.u_resolve.decision_i.instrument), 1'(side)}] =
            u_decision.u_resolve.decided[side].action == ACT_CANCEL;
      end
    end
  end

  // Bring out the requests issued into the queues, by the path that issued them
  always_comb begin
    issue_direct_o = '0;
    issue_ack_o    = '0;
    issue_scan_o   = '0;
    issue_cancel_o = '0;
    for (int unsigned push = 0; push < 2; push++) begin
      if (u_decision.direct_push[push]) begin
        issue_direct_o[SW'(u_decision.direct_req[push].slot)] = 1'b1;
        if (u_decision.direct_req[push].kind == REQ_CANCEL) begin
          issue_cancel_o[SW'(u_decision.direct_req[push].slot)] = 1'b1;
        end
      end
      if (u_decision.release_push[push]) begin
        if (push == 0) begin
          issue_ack_o[SW'(u_decision.release_req[push].slot)] = 1'b1;
        end else begin
          issue_scan_o[SW'(u_decision.release_req[push].slot)] = 1'b1;
        end
        if (u_decision.release_req[push].kind == REQ_CANCEL) begin
          issue_cancel_o[SW'(u_decision.release_req[push].slot)] = 1'b1;
        end
      end
    end
  end

  assign output_empty_o = u_decision.output_empty;

  // Bring out the request queues
  always_comb begin
    for (int unsigned entry = 0; entry < DIRECT_DEPTH; entry++) begin
      direct_q_o[entry] = u_decision.u_output.direct_q[entry].request;
    end
    for (int unsigned entry = 0; entry < RELEASE_DEPTH; entry++) begin
      release_q_o[entry] = u_decision.u_output.release_q[entry].request;
    end
  end

  // Check that the scanner stays inside the sides
  assign scanner_ok_o = 32'(u_decision.u_scanner.pick_index_q) < SIDES
                     && 32'(u_decision.u_scanner.candidate_index_q) < SIDES
                     && 32'(u_decision.u_scanner.mask_chunk_q) * 64 < SIDES
                     && 32'(u_decision.u_scanner.next_chunk_q) * 64 < SIDES;

  assign direct_head_o   = u_decision.u_output.direct_head_q;
  assign direct_count_o  = u_decision.u_output.direct_count_q;
  assign release_head_o  = u_decision.u_output.release_head_q;
  assign release_count_o = u_decision.u_output.release_count_q;

  // Bring out the kill withdrawals, in the cycle the head leaves the queue
  always_comb begin
    withdraw_o = '0;
    if (u_decision.withdraw.valid) begin
      withdraw_o[SW'(u_decision.withdraw.index)] = 1'b1;
    end
  end

endmodule

`else

module tmq_decision_formal
  import tmq_pkg::*;
  import tmq_decision_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 2,
    parameter int unsigned PB = 4,
    parameter int unsigned TIME_BITS = 8,
    parameter int unsigned REPLAY_EPOCH = 4
) (
    input logic                   clk,
    input logic                   rst_ni,
    input ctx_t                   early_in,
    input cons_t                  cons_in,
    input dec_slice_t             slice_in,
    input entry_evt_t             entry_in,
    input replay_drop_t           replay_drop_in,
    input logic                   replay_pick_ready_in,
    input fill_evt_t              fill_in,
    input pull_evt_t              pull_in,
    input logic [INSTRUMENTS-1:0] bank_select_in,
    input logic [      GEN_W-1:0] generation_in,
    input logic                   kill_in,
    input logic [           15:0] global_depth_in,
    input logic [            8:0] global_rate_in,
    input logic                   req_ready_in,
    input logic                   ack_valid_in,
    input ack_t                   ack_in
);

  localparam int unsigned SIDES = 2 * INSTRUMENTS;
  localparam int unsigned SW = $clog2(SIDES);
  localparam int unsigned INIT_CYCLES = 2 * INSTRUMENTS;
  localparam logic [PRICE_W-1:0] PRICE_LIMIT = PRICE_W'(1) << PB;
  localparam int unsigned REFILL_LIMIT = 1 << (TIME_BITS - 2);

  logic              started;
  logic [INIT_W-1:0] init_count;
  logic              init_active;
  logic              running;

  // Unused outputs
  /* verilator lint_off UNUSEDSIGNAL */
  logic              slice_read;
  logic [INSTR_W:0]  slice_addr;
  logic              replay_pick_valid;
  logic [INSTR_W-1:0] replay_pick_instrument;
  events_t           events;
  /* verilator lint_on UNUSEDSIGNAL */

  logic              kill_draining;
  logic              req_valid;
  req_t              req;
  logic              ack_ready;
  logic [SIDES-1:0]  in_flight;
  logic [SIDES-1:0]  sent;
  logic [SIDES-1:0]  live;
  logic [SIDES-1:0]  owed;
  logic [SIDES-1:0]  forced;
  logic [SIDES-1:0]  cancel_after;
  logic [SIDES-1:0]  requote_after;
  logic [INSTRUMENTS-1:0] replay;
  logic [SIDES-1:0]  decided;
  logic [SIDES-1:0]  decided_cancel;
  logic [SIDES-1:0]  issue_direct;
  logic [SIDES-1:0]  issue_ack;
  logic [SIDES-1:0]  issue_scan;
  logic [SIDES-1:0]  issue_cancel;
  logic [SIDES-1:0]  withdraw;
  logic              output_empty;
  logic [SIDES-1:0]  cancel;
  req_t [DIRECT_DEPTH-1:0] direct_q;
  logic [1:0]        direct_head;
  logic [2:0]        direct_count;
  req_t [RELEASE_DEPTH-1:0] release_q;
  logic [3:0]        release_head;
  logic [4:0]        release_count;
  logic              scanner_ok;

  // Run the initialization sweep once after reset
  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_ni) begin
      init_count <= '0;
    end else if (init_active) begin
      init_count <= init_count + 1'b1;
    end
  end

  assign init_active = started && rst_ni && (32'(init_count) < INIT_CYCLES);
  assign running     = started && rst_ni && !init_active;

  tmq_decision_formal_dut u_dut (
      .clk                     (clk),
      .rst_ni                  (rst_ni),
      .init_active_i           (init_active),
      .init_index_i            (init_count),
      .early_i                 (early_in),
      .cons_i                  (cons_in),
      .slice_read_o            (slice_read),
      .slice_addr_o            (slice_addr),
      .slice_i                 (slice_in),
      .entry_i                 (entry_in),
      .replay_drop_i           (replay_drop_in),
      .replay_pick_valid_o     (replay_pick_valid),
      .replay_pick_ready_i     (replay_pick_ready_in),
      .replay_pick_instrument_o(replay_pick_instrument),
      .fill_evt_i              (fill_in),
      .pull_evt_i              (pull_in),
      .bank_select_i           (bank_select_in),
      .generation_i            (generation_in),
      .kill_i                  (kill_in),
      .kill_draining_o         (kill_draining),
      .global_depth_i          (global_depth_in),
      .global_rate_i           (global_rate_in),
      .req_valid_o             (req_valid),
      .req_ready_i             (req_ready_in),
      .req_o                   (req),
      .ack_valid_i             (ack_valid_in),
      .ack_ready_o             (ack_ready),
      .ack_i                   (ack_in),
      .events_o                (events),
      .in_flight_o             (in_flight),
      .sent_o                  (sent),
      .live_o                  (live),
      .owed_o                  (owed),
      .forced_o                (forced),
      .cancel_after_o          (cancel_after),
      .requote_after_o         (requote_after),
      .replay_o                (replay),
      .decided_o               (decided),
      .decided_cancel_o        (decided_cancel),
      .issue_direct_o          (issue_direct),
      .issue_ack_o             (issue_ack),
      .issue_scan_o            (issue_scan),
      .issue_cancel_o          (issue_cancel),
      .withdraw_o              (withdraw),
      .output_empty_o          (output_empty),
      .cancel_o                (cancel),
      .direct_q_o              (direct_q),
      .direct_head_o           (direct_head),
      .direct_count_o          (direct_count),
      .release_q_o             (release_q),
      .release_head_o          (release_head),
      .release_count_o         (release_count),
      .scanner_ok_o            (scanner_ok)
  );

  // Environment
  logic past_ack_valid;
  ack_t past_ack;
  logic past_ack_ready;

  always @(posedge clk) begin
    past_ack_valid <= ack_valid_in;
    past_ack       <= ack_in;
    past_ack_ready <= ack_ready;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    // Nothing arrives before the sweep ends, and reset clears the kill
    if (!running) begin
      assume (!early_in.valid);
      assume (!cons_in.ctx.valid);
      assume (!entry_in.valid);
      assume (!replay_drop_in.valid);
      assume (!fill_in.valid);
      assume (!pull_in.valid);
      assume (!kill_in);
      assume (!ack_valid_in);
      assume (bank_select_in == '0);
      assume (generation_in == '0);
    end

    // Every event names an instrument of the reduced engine
    assume (32'(early_in.instrument) < INSTRUMENTS);
    assume (32'(cons_in.ctx.instrument) < INSTRUMENTS);
    assume (32'(entry_in.instrument) < INSTRUMENTS);
    assume (32'(replay_drop_in.instrument) < INSTRUMENTS);
    assume (32'(fill_in.instrument) < INSTRUMENTS);
    assume (32'(pull_in.instrument) < INSTRUMENTS);
    assume (32'(ack_in.instrument) < INSTRUMENTS);

    // Prices, sizes and thresholds in the reduced width
    assume (cons_in.bid_price < PRICE_LIMIT);
    assume (cons_in.ask_price < PRICE_LIMIT);
    assume (cons_in.bid_size < PRICE_LIMIT);
    assume (cons_in.ask_size < PRICE_LIMIT);
    assume (slice_in.threshold < PRICE_LIMIT);

    // A reduced time width bounds the longest bucket refill
    assume ((32'(slice_in.token_depth) << slice_in.token_shift) < REFILL_LIMIT);
    assume (32'(slice_in.token_shift) < TIME_BITS);

    // An ack beat holds until its handshake
    if (running && past_ack_valid && !past_ack_ready) begin
      assume (ack_valid_in && ack_in == past_ack);
    end
  end

  // Requests issued this cycle, and two issued for one side
  logic [SIDES-1:0] issue;
  logic [SIDES-1:0] issue_twice;

  assign issue       = issue_direct | issue_ack | issue_scan;
  assign issue_twice = (issue_direct & issue_ack) | (issue_direct & issue_scan)
                     | (issue_ack & issue_scan);

  // Beats handshaked this cycle, and sides whose request in flight has had its beat
  logic [SIDES-1:0] beat;
  logic [SIDES-1:0] beat_seen;

  always_comb begin
    beat = '0;
    if (running && req_valid && req_ready_in) begin
      beat[SW'(req.slot)] = 1'b1;
    end
  end

  initial beat_seen = '0;
  always @(posedge clk) begin
    beat_seen <= (beat_seen | beat) & ~issue;
  end

  // Follow every ack from its handshake in a to its resolution in a+2. It is valid when its
  // slot names its side, the side is in flight in a+2, and the request in flight then had its
  // beat by a, so a request issued in a or a+1 does not count.
  logic            ack_first;
  logic            ack_first_named;
  logic [SW-1:0]   ack_first_side;
  ack_status_e     ack_first_status;
  logic            ack_first_beat;
  logic            ack_second;
  logic            ack_second_named;
  logic [SW-1:0]   ack_second_side;
  ack_status_e     ack_second_status;
  logic            ack_second_beat;
  logic [SIDES-1:0] ack_end;

  initial begin
    ack_first  = 1'b0;
    ack_second = 1'b0;
  end

  always @(posedge clk) begin
    ack_first         <= running && ack_valid_in && ack_ready;
    ack_first_named   <= 32'(ack_in.slot) < SIDES
                      && ack_in.slot == SLOT_W'({ack_in.instrument, ack_in.side});
    ack_first_side    <= SW'(ack_in.slot);
    ack_first_status  <= ack_in.status;
    ack_first_beat    <= (beat_seen[SW'(ack_in.slot)] || beat[SW'(ack_in.slot)])
                      && !issue[SW'(ack_in.slot)];
    ack_second        <= ack_first;
    ack_second_named  <= ack_first_named;
    ack_second_side   <= ack_first_side;
    ack_second_status <= ack_first_status;
    ack_second_beat   <= ack_first_beat && !issue[ack_first_side];
  end

  always_comb begin
    ack_end = '0;
    if (ack_second && ack_second_named && ack_second_beat && in_flight[ack_second_side]) begin
      ack_end[ack_second_side] = 1'b1;
    end
  end

  // A kill withdrawal in w ends its flight at the resolution in w+1
  logic [SIDES-1:0] withdraw_end;
  logic [SIDES-1:0] flight_end;

  initial withdraw_end = '0;
  always @(posedge clk) begin
    withdraw_end <= running ? withdraw : '0;
  end

  assign flight_end = ack_end | withdraw_end;

  // Registered history
  logic             past_running;
  logic             past_req_valid;
  logic             past_req_ready;
  req_t             past_req;
  logic             past_kill_draining;
  logic [3:0]       kill_history;
  logic [SIDES-1:0] past_in_flight;
  logic [SIDES-1:0] past_cancel;
  logic [SIDES-1:0] past_live;
  logic [SIDES-1:0] past_owed;
  logic [SIDES-1:0] past_forced;
  logic [SIDES-1:0] past_cancel_after;
  logic [SIDES-1:0] past_requote_after;
  logic [SIDES-1:0] past_decided;
  logic [SIDES-1:0] past_decided_cancel;
  logic [SIDES-1:0] past_issue;
  logic [SIDES-1:0] past_ack_end;
  logic [SIDES-1:0] past_withdraw_end;
  logic [SIDES-1:0] past_flight_end;
  logic [SIDES-1:0] replay_side;

  initial begin
    past_running = 1'b0;
    kill_history = '0;
  end

  always @(posedge clk) begin
    past_running        <= running;
    past_req_valid      <= req_valid;
    past_req_ready      <= req_ready_in;
    past_req            <= req;
    past_kill_draining  <= kill_draining;
    kill_history        <= {kill_history[2:0], kill_in && running};
    past_in_flight      <= in_flight;
    past_cancel         <= cancel;
    past_live           <= live;
    past_owed           <= owed;
    past_forced         <= forced;
    past_cancel_after   <= cancel_after;
    past_requote_after  <= requote_after;
    past_decided        <= decided;
    past_decided_cancel <= decided_cancel;
    past_issue          <= issue;
    past_ack_end        <= ack_end;
    past_withdraw_end   <= withdraw_end;
    past_flight_end     <= flight_end;
  end

  always_comb begin
    for (int unsigned side = 0; side < SIDES; side++) begin
      replay_side[side] = replay[side/2];
    end
  end

  // Properties
  logic checked;
  assign checked = running && past_running;

  always_comb begin
    if (checked) begin
      // 1. A request is issued only on a side not in flight once this cycle's ack has ended
      //    its flight, and never twice for one side
      assert (((issue & in_flight & ~flight_end) | issue_twice) == '0);

      // 2. A side's flight starts only by an issue and ends only by its own ack or withdrawal
      assert (in_flight == ((past_in_flight & ~past_flight_end) | past_issue));
      assert (((cancel ^ past_cancel) & in_flight & past_in_flight & ~past_issue) == '0);

      // 3. An ack that finds requote after ack sets the replay bit, outside the kill
      assert ((past_ack_end & past_requote_after & {SIDES{!past_kill_draining}} & ~replay_side)
              == '0);

      // 4a. A decided cancel is issued, owed or left as cancel after ack
      assert ((past_decided_cancel & ~past_issue & ~owed & ~cancel_after) == '0);

      // 4b. An owed cancel of a live side is cleared only by an issue, by the side leaving
      //     live, or by a decision when the cancel was not forced
      assert ((past_owed & past_live & ~owed & live & ~past_issue
               & ~(past_decided & ~past_forced)) == '0);

      // 4c. A flight that ends with its side live, under cancel after ack, the kill or a
      //     withdrawal, leaves a cancel issued or owed
      assert ((past_flight_end & (past_cancel_after | {SIDES{past_kill_draining}}
                                  | past_withdraw_end)
               & live & ~owed & ~past_issue & ~(past_decided & ~past_forced)) == '0);

      // 4d. Cancel after ack is cleared only by the end of its flight or by a decision when
      //     it was not forced
      assert ((past_cancel_after & ~cancel_after & ~past_flight_end
               & ~(past_decided & ~past_forced)) == '0);

      // 4e. Cancel owed is set only on a live side not in flight
      assert ((owed & ~(live & ~in_flight)) == '0);

      // 5. No side is live or in flight once the kill has drained
      assert (!(past_kill_draining && !kill_draining) || (live == '0 && in_flight == '0));

      // 6. A request beat holds with stable data until its handshake
      assert (!(past_req_valid && !past_req_ready) || (req_valid && req == past_req));

      // 7. No new or replace beat becomes valid from cycle k+4 of a kill written in cycle k
      assert (!(kill_history[2:0] == 3'b111 && kill_in && req_valid
                && (!past_req_valid || past_req_ready) && req.kind != REQ_CANCEL));

      // 8. A beat names a side of the engine as its slot
      assert (!req_valid || (32'(req.slot) < SIDES
                             && req.slot == SLOT_W'({req.instrument, req.side})));
    end
  end

  // Gather what waits in the queues and the port register, per side
  logic [SIDES-1:0][4:0] waiting;
  logic [SIDES-1:0]      waiting_bad;
  logic                  entry_bad;

  function automatic logic entry_named(input req_t request);
    return 32'(request.instrument) < INSTRUMENTS
        && request.slot == SLOT_W'({request.instrument, request.side});
  endfunction

  always_comb begin
    waiting     = '0;
    waiting_bad = '0;
    entry_bad   = 1'b0;
    for (int unsigned entry = 0; entry < DIRECT_DEPTH; entry++) begin
      req_t request;
      request = direct_q[2'(direct_head + 2'(entry))];
      if (entry < 32'(direct_count)) begin
        entry_bad = entry_bad || !entry_named(request) || request.kind == REQ_NONE;
        waiting[SW'(request.slot)] = waiting[SW'(request.slot)] + 5'd1;
        waiting_bad[SW'(request.slot)] = waiting_bad[SW'(request.slot)]
            || ((request.kind == REQ_CANCEL) != cancel[SW'(request.slot)]);
      end
    end
    for (int unsigned entry = 0; entry < RELEASE_DEPTH; entry++) begin
      req_t request;
      request = release_q[4'(release_head + 4'(entry))];
      if (entry < 32'(release_count)) begin
        entry_bad = entry_bad || !entry_named(request) || request.kind != REQ_CANCEL;
        waiting[SW'(request.slot)] = waiting[SW'(request.slot)] + 5'd1;
        waiting_bad[SW'(request.slot)] = waiting_bad[SW'(request.slot)]
            || !cancel[SW'(request.slot)];
      end
    end
    if (req_valid) begin
      entry_bad = entry_bad || !entry_named(req) || req.kind == REQ_NONE;
      waiting[SW'(req.slot)] = waiting[SW'(req.slot)] + 5'd1;
      waiting_bad[SW'(req.slot)] = waiting_bad[SW'(req.slot)]
          || ((req.kind == REQ_CANCEL) != cancel[SW'(req.slot)]);
    end
    for (int unsigned side = 0; side < SIDES; side++) begin
      waiting_bad[side] = waiting_bad[side]
          || waiting[side] != 5'(in_flight[side] && !sent[side] && !withdraw_end[side]);
    end
  end

  // Invariants that carry the induction
  always_comb begin
    if (started) begin
      assert (32'(init_count) <= INIT_CYCLES);
    end
    if (started && rst_ni) begin
      assert (scanner_ok);
    end
    if (started && rst_ni && !checked) begin
      assert (in_flight == '0 && live == '0 && owed == '0 && beat_seen == '0);
      assert (sent == '0 && forced == '0 && cancel_after == '0 && requote_after == '0);
      assert (!req_valid && output_empty && !kill_draining);
      assert (!ack_first && !ack_second && withdraw_end == '0);
    end
    if (checked) begin
      // The request in flight has had its beat exactly when the unit says so
      assert ((sent & in_flight) == (beat_seen & in_flight));
      assert ((sent & ~in_flight) == '0);

      // Every request in flight and not yet sent waits once, in a queue or the port register
      assert (!entry_bad && waiting_bad == '0);
      assert (direct_count <= 3'd3 && 32'(release_count) <= SIDES);

      // After-ack flags only on sides in flight
      assert (((cancel_after | requote_after) & ~in_flight) == '0);
    end
  end

  // Reachability
  always_comb begin
    if (checked) begin
      cover ((past_ack_end & past_issue) != '0);
      cover ((past_ack_end & past_requote_after) != '0 && !past_kill_draining);
      cover ((past_decided_cancel & owed) != '0);
      cover (past_withdraw_end != '0);
      cover (ack_second && ack_second_named && !ack_second_beat);
    end
  end

endmodule

`endif
