// Risk gate cover points

module tmq_risk_cover
  import tmq_risk_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned ACK_HELD_W = $clog2(CFG.request_depth + CFG.ack_depth + 2),
    parameter int unsigned REQUEST_CREDIT_W = $clog2(CFG.request_depth + 1)
) (
    input logic clk,
    input logic rst_ni,
    input logic rst_sync_ni,

    input logic  req_valid_i,
    input logic  req_ready_o,
    input req_t  req_i,
    input logic  ack_valid_i,
    input logic  ack_ready_o,
    input ack_t  ack_i,
    input logic  fill_valid_i,
    input logic  fill_ready_o,
    input fill_t fill_i,
    input logic  axi_write_valid_i,
    input logic  axi_write_ready_i,
    input logic  axi_read_valid_i,
    input logic  axi_read_ready_i,

    input logic req_valid_o,
    input logic req_ready_i,
    input req_t req_o,
    input logic ack_valid_o,
    input logic fill_valid_o,

    input logic pending_i,
    input logic interlock_i,
    input logic cmd_valid_i,
    input logic cmd_ready_i,
    input logic convert_valid_i,
    input logic convert_ready_i,
    input logic init_done_i,
    input logic [REQUEST_CREDIT_W-1:0] request_credit_i,
    input event_t issued_i,

    input logic [2:0] forward_select_i,

    input logic                    commit_request_i,
    input logic                    commit_pass_i,
    input reason_e                 commit_reason_i,
    input logic                    commit_ack_i,
    input logic                    commit_fill_i,
    input logic                    commit_malformed_i,
    input ack_status_e             commit_status_i,
    input side_state_t             commit_side_i,
    input logic        [QTY_W-1:0] commit_fill_size_i,
    input logic                    commit_open_cleared_i,
    input logic        [  POS_W:0] commit_position_sum_i,

    input logic                              release_i,
    input logic        [        PRICE_W-1:0] live_price_i,
    input logic        [          QTY_W-1:0] live_release_i,
    input logic        [        PRICE_W-1:0] flight_price_i,
    input logic        [         OPEN_W-1:0] flight_release_i,
    input logic        [OPEN_NOTIONAL_W-1:0] open_notional_i,
    input logic signed [OPEN_NOTIONAL_W+1:0] credit_threshold_i,

    input logic kill_seen_i,
    input logic head_valid_i,
    input logic head_cancel_i,
    input logic head_convertible_i,
    input logic [ACK_HELD_W-1:0] ack_held_i,

    input logic command_write_i,
    input logic command_ok_i,

    input logic bucket_load_tokens_i,
    input logic bucket_load_refill_i,
    input logic bucket_load_burst_i,
    input logic bucket_take_i,
    input logic bucket_keep_full_i,
    input logic bucket_take_full_i,

    input outcome_t      outcome_i,
    input state_events_t state_events_i
);

  localparam int unsigned ACK_CAPACITY = CFG.request_depth + CFG.ack_depth;
  localparam int unsigned RELEASE_WINDOW = RELEASE_DELAY - 1;
  localparam int unsigned PORTS = 5;

  typedef logic signed [79:0] wide_t;

  // Releases of the last cycles of commit B, youngest first
  wide_t             release_history   [RELEASE_WINDOW];
  wide_t             release_value;
  wide_t             release_pending;
  wide_t             exact_notional;

  // Reset tracking
  logic              rst_seen_q = 1'b0;
  logic              busy_q = 1'b0;
  logic              busy;
  logic  [PORTS-1:0] port_valid;
  logic  [PORTS-1:0] port_take;
  logic  [PORTS-1:0] waiting_q = '0;

  covergroup cg_tmq_risk_decision with function sample (int reject, int passed);
    cp_reject: coverpoint reject {
      bins malformed = {REASON_MALFORMED};
      bins in_flight = {REASON_IN_FLIGHT};
      bins live = {REASON_LIVE};
      bins kill = {REASON_KILL};
      bins disabled = {REASON_DISABLED};
      bins quantity = {REASON_QUANTITY};
      bins price = {REASON_PRICE};
      bins notional = {REASON_NOTIONAL};
      bins self_cross = {REASON_SELF_CROSS};
      bins long_limit = {REASON_LONG};
      bins short_limit = {REASON_SHORT};
      bins credit = {REASON_CREDIT};
      bins rate = {REASON_RATE};
    }
    cp_pass: coverpoint passed {
      bins new_request = {REQ_NEW};
      bins replace_request = {REQ_REPLACE};
      bins cancel_request = {REQ_CANCEL};
    }
  endgroup

  // Status times four plus the flight before the ack
  covergroup cg_tmq_risk_ack_flight with function sample (int status_flight);
    cp_status_flight: coverpoint status_flight {
      bins accepted_none = {0};
      bins accepted_new = {1};
      bins accepted_replace = {2};
      bins accepted_cancel = {3};
      bins reject_unknown_none = {4};
      bins reject_unknown_new = {5};
      bins reject_unknown_replace = {6};
      bins reject_unknown_cancel = {7};
      bins reject_other_none = {8};
      bins reject_other_new = {9};
      bins reject_other_replace = {10};
      bins reject_other_cancel = {11};
      bins reserved_none = {12};
      bins reserved_new = {13};
      bins reserved_replace = {14};
      bins reserved_cancel = {15};
    }
  endgroup

  covergroup cg_tmq_risk_fill_order with function sample (int order);
    cp_order: coverpoint order {bins before_new_ack = {1}; bins old_order_in_replace = {2};}
  endgroup

  covergroup cg_tmq_risk_fill_overflow with function sample (int overflow);
    cp_overflow: coverpoint overflow {bins beyond_open = {1}; bins position_saturated = {2};}
  endgroup

  covergroup cg_tmq_risk_interlock with function sample (int hold);
    cp_hold: coverpoint hold {bins held = {1};}
  endgroup

  // Forwarded rows by the issue distance of the event that committed them
  covergroup cg_tmq_risk_forwarding with function sample (int distance);
    cp_source: coverpoint distance {
      bins issued_two_before = {2}; bins issued_three_before = {3}; bins issued_four_before = {4};
    }
  endgroup

  covergroup cg_tmq_risk_same_cycle with function sample (int pair);
    cp_pair: coverpoint pair {
      bins request_with_report = {1};
      bins command_with_request = {2};
      bins conversion_with_input = {3};
    }
  endgroup

  covergroup cg_tmq_risk_release_delay with function sample (int credit);
    cp_credit: coverpoint credit {bins release_pending = {1};}
  endgroup

  covergroup cg_tmq_risk_kill_port with function sample (int head);
    cp_head: coverpoint head {
      bins offered_stalled = {1}; bins cancel_under_kill = {2}; bins conversion_busy = {3};
    }
  endgroup

  covergroup cg_tmq_risk_fifo_full with function sample (int fifo);
    cp_fifo: coverpoint fifo {bins request_credit_out = {1}; bins ack_full = {2};}
  endgroup

  covergroup cg_tmq_risk_command with function sample (int command);
    cp_command: coverpoint command {bins refused = {1}; bins entry_busy = {2};}
  endgroup

  covergroup cg_tmq_risk_bucket with function sample (int bucket);
    cp_bucket: coverpoint bucket {bins clamped = {1}; bins command = {2};}
  endgroup

  covergroup cg_tmq_risk_reset with function sample (int reset);
    cp_reset: coverpoint reset {bins mid_traffic = {1}; bins first_cycle_access = {2};}
  endgroup

  cg_tmq_risk_decision      cover_decision = new();
  cg_tmq_risk_ack_flight    cover_ack_flight = new();
  cg_tmq_risk_fill_order    cover_fill_order = new();
  cg_tmq_risk_fill_overflow cover_fill_overflow = new();
  cg_tmq_risk_interlock     cover_interlock = new();
  cg_tmq_risk_forwarding    cover_forwarding = new();
  cg_tmq_risk_same_cycle    cover_same_cycle = new();
  cg_tmq_risk_release_delay cover_release_delay = new();
  cg_tmq_risk_kill_port     cover_kill_port = new();
  cg_tmq_risk_fifo_full     cover_fifo_full = new();
  cg_tmq_risk_command       cover_command = new();
  cg_tmq_risk_bucket        cover_bucket = new();
  cg_tmq_risk_reset         cover_reset = new();

  function automatic logic same_side(logic [INSTR_W-1:0] instrument_a, side_e side_a,
                                     logic [INSTR_W-1:0] instrument_b, side_e side_b);
    return instrument_a == instrument_b && side_a == side_b;
  endfunction

  // Sum the releases that requests in commit B do not see yet
  assign release_value = wide_t'(live_price_i) * wide_t'(live_release_i) +
      wide_t'(flight_price_i) * wide_t'(flight_release_i);

  always_comb begin
    release_pending = '0;
    for (int unsigned age = 0; age < RELEASE_WINDOW; age++) begin
      release_pending += release_history[age];
    end
  end

  assign exact_notional = wide_t'(open_notional_i) - release_pending;

  // Collect the ports for the reset cases
  assign port_valid = {axi_read_valid_i, axi_write_valid_i, fill_valid_i, ack_valid_i, req_valid_i};
  assign port_take = port_valid & {axi_read_ready_i, axi_write_ready_i, fill_ready_o, ack_ready_o,
                                   req_ready_o};
  assign busy = pending_i || issued_i.valid || outcome_i.valid || req_valid_o || ack_valid_o ||
      fill_valid_o || (|port_valid[2:0]);

  // Keep the release history in step with commit B
  always @(posedge clk) begin
    if (!rst_sync_ni) begin
      release_history <= '{default: '0};
    end else begin
      release_history[0] <= release_i ? release_value : '0;
      for (int unsigned age = 1; age < RELEASE_WINDOW; age++) begin
        release_history[age] <= release_history[age-1];
      end
    end
  end

  // Sample the reset cases on the raw reset, which ends before the synchronized one
  always @(posedge clk) begin
    if (!rst_ni && rst_seen_q && busy_q) begin
      cover_reset.sample(1);
    end
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (rst_ni && port_take[port] && waiting_q[port]) begin
        cover_reset.sample(2);
      end
    end

    // Follow each port from the first cycle after the reset until its first handshake
    if (rst_ni && !rst_seen_q) begin
      waiting_q <= port_valid;
    end else begin
      waiting_q <= waiting_q & port_valid & ~port_take;
    end
    rst_seen_q <= rst_ni;
    busy_q     <= rst_sync_ni && busy;
  end

  // Sample each case in the cycle it happens
  always @(posedge clk) begin
    if (rst_sync_ni) begin
      // Decision of every request, in its write stage
      if (outcome_i.valid && outcome_i.kind == OUTCOME_REJECT && !outcome_i.converted) begin
        cover_decision.sample(int'(outcome_i.reason), 0);
      end
      if (state_events_i.passed_new) cover_decision.sample(0, int'(REQ_NEW));
      if (state_events_i.passed_replace) cover_decision.sample(0, int'(REQ_REPLACE));
      if (state_events_i.passed_cancel) cover_decision.sample(0, int'(REQ_CANCEL));

      // Ack against the flight of its side, in commit B
      if (commit_ack_i && !commit_malformed_i) begin
        cover_ack_flight.sample(4 * int'(commit_status_i) + int'(commit_side_i.flight));
      end

      // Fill against the orders of its side, in commit B
      if (commit_fill_i && !commit_malformed_i && commit_fill_size_i != '0) begin
        if (commit_side_i.flight == FLIGHT_NEW) begin
          cover_fill_order.sample(1);
        end
        if (commit_side_i.flight == FLIGHT_REPLACE && commit_side_i.live_quantity != '0) begin
          cover_fill_order.sample(2);
        end
        if (commit_open_cleared_i) begin
          cover_fill_overflow.sample(1);
        end
        if (commit_position_sum_i[POS_W] != commit_position_sum_i[POS_W-1]) begin
          cover_fill_overflow.sample(2);
        end
      end

      // Interlock and forwarding
      if (pending_i && interlock_i) begin
        cover_interlock.sample(1);
      end
      for (int unsigned source = 0; source < 3; source++) begin
        if (forward_select_i[source]) cover_forwarding.sample(int'(source) + 2);
      end

      // Handshakes that meet in one cycle
      if (port_take[0] && ((port_take[1] && same_side(
              req_i.instrument, req_i.side, ack_i.instrument, ack_i.side
          )) || (port_take[2] && same_side(
              req_i.instrument, req_i.side, fill_i.instrument, fill_i.side
          )))) begin
        cover_same_cycle.sample(1);
      end
      if (cmd_valid_i && cmd_ready_i && port_take[0]) begin
        cover_same_cycle.sample(2);
      end
      if (convert_valid_i && convert_ready_i && (|port_take[2:0])) begin
        cover_same_cycle.sample(3);
      end

      // CREDIT reject that the releases on their way would have turned into a pass
      if (commit_request_i && !commit_pass_i && commit_reason_i == REASON_CREDIT &&
          exact_notional <= wide_t'(credit_threshold_i)) begin
        cover_release_delay.sample(1);
      end

      // Request port and FIFO head under kill
      if (kill_seen_i && req_valid_o && !req_ready_i &&
          req_kind_e'(req_o.kind) inside {REQ_NEW, REQ_REPLACE}) begin
        cover_kill_port.sample(1);
      end
      if (kill_seen_i && head_valid_i && head_cancel_i) begin
        cover_kill_port.sample(2);
      end
      if (kill_seen_i && head_valid_i && head_convertible_i && !convert_ready_i) begin
        cover_kill_port.sample(3);
      end

      // Request credit used up while reports pass, and every ack credit held at the output
      if (request_credit_i == '0 && (|port_take[2:1])) begin
        cover_fifo_full.sample(1);
      end
      if (32'(ack_held_i) == ACK_CAPACITY) begin
        cover_fifo_full.sample(2);
      end

      // Commands
      if (command_write_i && !command_ok_i) begin
        cover_command.sample(1);
      end
      if (init_done_i && cmd_valid_i && !cmd_ready_i) begin
        cover_command.sample(2);
      end

      // Rate bucket
      if (!bucket_load_tokens_i && (bucket_take_i ? bucket_take_full_i : bucket_keep_full_i)) begin
        cover_bucket.sample(1);
      end
      if (bucket_load_tokens_i || bucket_load_refill_i || bucket_load_burst_i) begin
        cover_bucket.sample(2);
      end
    end
  end

endmodule

// Attach the cover points to every gate top
bind tmq_risk_top tmq_risk_cover #(
    .CFG(CFG)
) u_cover (
    .clk                  (clk),
    .rst_ni               (rst_ni),
    .rst_sync_ni          (rst_sync_n),
    .req_valid_i          (req_valid_i),
    .req_ready_o          (req_ready_o),
    .req_i                (req_i),
    .ack_valid_i          (ack_valid_i),
    .ack_ready_o          (ack_ready_o),
    .ack_i                (ack_i),
    .fill_valid_i         (fill_valid_i),
    .fill_ready_o         (fill_ready_o),
    .fill_i               (fill_i),
    .axi_write_valid_i    (s_axi_awvalid && s_axi_wvalid),
    .axi_write_ready_i    (s_axi_awready),
    .axi_read_valid_i     (s_axi_arvalid),
    .axi_read_ready_i     (s_axi_arready),
    .req_valid_o          (req_valid_o),
    .req_ready_i          (req_ready_i),
    .req_o                (req_o),
    .ack_valid_o          (ack_valid_o),
    .fill_valid_o         (fill_valid_o),
    .pending_i            (u_intake.any_pending),
    .interlock_i          (u_intake.interlock),
    .cmd_valid_i          (cmd_valid),
    .cmd_ready_i          (cmd_ready),
    .convert_valid_i      (convert_valid),
    .convert_ready_i      (convert_ready),
    .init_done_i          (init_done),
    .request_credit_i     (u_intake.request_credit_q),
    .issued_i             (issued),
    .forward_select_i     (u_state.select_s3),
    .commit_request_i     (u_state.u_commit.request_b),
    .commit_pass_i        (u_state.u_commit.pass),
    .commit_reason_i      (u_state.u_commit.reason),
    .commit_ack_i         (u_state.u_commit.ack_b),
    .commit_fill_i        (u_state.u_commit.fill_b),
    .commit_malformed_i   (u_state.u_commit.event_b.malformed),
    .commit_status_i      (u_state.u_commit.event_b.status),
    .commit_side_i        (u_state.u_commit.own_b),
    .commit_fill_size_i   (u_state.u_commit.event_b.fill_size),
    .commit_open_cleared_i(u_state.u_commit.sums_b.open_cleared),
    .commit_position_sum_i(u_state.u_commit.sums_b.position_sum),
    .release_i            (u_state.commit_release),
    .live_price_i         (u_state.live_price),
    .live_release_i       (u_state.live_release),
    .flight_price_i       (u_state.flight_price),
    .flight_release_i     (u_state.flight_release),
    .open_notional_i      (u_state.open_notional),
    .credit_threshold_i   (check.credit_threshold),
    .kill_seen_i          (kill_seen),
    .head_valid_i         (u_output.req_head_valid),
    .head_cancel_i        (u_output.head_cancel),
    .head_convertible_i   (u_output.head_convertible),
    .ack_held_i           (u_output.ack_count + u_output.ack_valid_q),
    .command_write_i      (u_config.write && u_config.command),
    .command_ok_i         (u_config.command_ok),
    .bucket_load_tokens_i (u_state.u_bucket.load_tokens_i),
    .bucket_load_refill_i (u_state.u_bucket.load_refill_i),
    .bucket_load_burst_i  (u_state.u_bucket.load_burst_i),
    .bucket_take_i        (u_state.u_bucket.take_i),
    .bucket_keep_full_i   (u_state.u_bucket.keep_full),
    .bucket_take_full_i   (u_state.u_bucket.take_full),
    .outcome_i            (outcome),
    .state_events_i       (state_events)
);
