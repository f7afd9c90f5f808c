// Order-entry sessions

module tmq_oe_session
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned SESSIONS = CFG.sessions
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input global_cfg_t                     global_cfg_i,
    // Session blocks past the configured count are not read
    // verilator lint_off UNUSEDSIGNAL
    input session_cfg_t [MAX_SESSIONS-1:0] session_cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic                     command_valid_i,
    input logic     [SESSION_W-1:0] command_session_i,
    input command_e                 command_i,

    input segment_summary_t summary_i,
    input segment_start_t   segment_start_i,
    input segment_end_t     segment_end_i,

    output session_want_t    [    SESSIONS-1:0] want_o,
    output session_receive_t [    SESSIONS-1:0] receive_o,
    output session_status_t  [MAX_SESSIONS-1:0] status_o,

    output logic [SESSIONS-1:0]            decode_start_o,
    output logic [SESSIONS-1:0][SEQ_W-1:0] committed_o,
    input  logic [SESSIONS-1:0][SEQ_W-1:0] consumed_i,
    input  logic [SESSIONS-1:0]            decode_idle_i,
    input  logic [SESSIONS-1:0]            protocol_error_i,

    input sendq_status_t [SESSIONS-1:0] tx_status_i,

    input  logic [ SESSIONS-1:0] queue_empty_i,
    output logic                 heartbeat_valid_o,
    input  logic                 heartbeat_ready_i,
    output logic [SESSION_W-1:0] heartbeat_session_o,
    output logic [ SESSIONS-1:0] orders_off_o,
    output logic [ SESSIONS-1:0] loss_o,
    input  logic [ SESSIONS-1:0] flush_done_i,

    output logic [SESSIONS-1:0] orders_open_o,
    output logic [SESSIONS-1:0] sweep_request_o,
    input  logic [SESSIONS-1:0] sweep_busy_i,

    output logic [COUNTERS-1:0][COUNT_STEP_W-1:0] count_step_o
);

  // Tick divider
  logic             [   TICK_W-1:0] divider_q;
  logic                             tick_q;

  // Per-session signals
  logic             [ SESSIONS-1:0] command_valid;
  logic             [ SESSIONS-1:0] summary_valid;
  logic             [ SESSIONS-1:0] start_valid;
  logic             [ SESSIONS-1:0] end_valid;
  logic             [ SESSIONS-1:0] heartbeat_request;
  logic             [ SESSIONS-1:0] heartbeat_taken;
  logic             [ SESSIONS-1:0] duplicate;
  logic             [SESSION_W-1:0] heartbeat_pick;
  session_status_t  [ SESSIONS-1:0] status;

  // Payload bytes committed by each session
  logic [SESSIONS-1:0][15:0] received;

  // Count clock cycles to one tick every TICK_DIVIDER cycles, none at 0
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      divider_q <= '0;
      tick_q    <= 1'b0;
    end else if (global_cfg_i.tick_divider == '0) begin
      divider_q <= '0;
      tick_q    <= 1'b0;
    end else if (divider_q + TICK_W'(1) >= global_cfg_i.tick_divider) begin
      divider_q <= '0;
      tick_q    <= 1'b1;
    end else begin
      divider_q <= divider_q + TICK_W'(1);
      tick_q    <= 1'b0;
    end
  end

  // Steer each input to its session
  always_comb begin
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      command_valid[s] = command_valid_i && command_session_i == SESSION_W'(s);
      summary_valid[s] = summary_i.valid && summary_i.session == SESSION_W'(s);
      start_valid[s]   = segment_start_i.valid && segment_start_i.session == SESSION_W'(s);
      end_valid[s]     = segment_end_i.valid && segment_end_i.session == SESSION_W'(s);
    end
  end

  for (genvar s = 0; s < SESSIONS; s++) begin : g_session
    tmq_oe_session_tcp #(
        .CFG(CFG)
    ) u_tcp (
        .clk                (clk),
        .rst_ni             (rst_ni),
        .tick_i             (tick_q),
        .global_cfg_i       (global_cfg_i),
        .session_cfg_i      (session_cfg_i[s]),
        .command_valid_i    (command_valid[s]),
        .command_i          (command_i),
        .summary_valid_i    (summary_valid[s]),
        .summary_i          (summary_i),
        .start_valid_i      (start_valid[s]),
        .start_i            (segment_start_i),
        .end_valid_i        (end_valid[s]),
        .end_commit_i       (segment_end_i.commit),
        .want_o             (want_o[s]),
        .receive_o          (receive_o[s]),
        .status_o           (status[s]),
        .decode_start_o     (decode_start_o[s]),
        .committed_o        (committed_o[s]),
        .consumed_i         (consumed_i[s]),
        .decode_idle_i      (decode_idle_i[s]),
        .protocol_error_i   (protocol_error_i[s]),
        .queue_empty_i      (queue_empty_i[s]),
        .tx_status_i        (tx_status_i[s]),
        .heartbeat_request_o(heartbeat_request[s]),
        .heartbeat_taken_i  (heartbeat_taken[s]),
        .orders_off_o       (orders_off_o[s]),
        .loss_o             (loss_o[s]),
        .flush_done_i       (flush_done_i[s]),
        .orders_open_o      (orders_open_o[s]),
        .sweep_request_o    (sweep_request_o[s]),
        .sweep_busy_i       (sweep_busy_i[s]),
        .duplicate_o        (duplicate[s]),
        .received_o         (received[s])
    );
  end

  // Offer one heartbeat request at a time, lowest session first
  always_comb begin
    heartbeat_pick = '0;
    for (int s = int'(SESSIONS) - 1; s >= 0; s--) begin
      if (heartbeat_request[s]) begin
        heartbeat_pick = SESSION_W'(s);
      end
    end
  end

  assign heartbeat_valid_o   = |heartbeat_request;
  assign heartbeat_session_o = heartbeat_pick;

  always_comb begin
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      heartbeat_taken[s] = heartbeat_ready_i && heartbeat_request[s] && heartbeat_pick == SESSION_W'(s);
    end
  end

  // Status of every session block, zero past the configured sessions
  always_comb begin
    status_o = '0;
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      status_o[s] = status[s];
    end
  end

  // Duplicate ACKs, and payload bytes committed to the receive rings
  always_comb begin
    count_step_o = '0;
    for (int unsigned s = 0; s < SESSIONS; s++) begin
      count_step_o[COUNT_DUPLICATE_ACKS] = count_step_o[COUNT_DUPLICATE_ACKS] +
          COUNT_STEP_W'(duplicate[s]);
      count_step_o[COUNT_RX_BYTES] = count_step_o[COUNT_RX_BYTES] + COUNT_STEP_W'(received[s]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni)
    command_valid_i |-> 32'(command_session_i) < SESSIONS)
  else $error("tmq_oe_session: command for a session past the configured count");

  assert property (@(posedge clk) disable iff (!rst_ni)
    summary_i.valid |-> 32'(summary_i.session) < SESSIONS)
  else $error("tmq_oe_session: summary for a session past the configured count");

  assert property (@(posedge clk) disable iff (!rst_ni)
    segment_start_i.valid && segment_end_i.valid |-> segment_start_i.session != segment_end_i.session)
  else $error("tmq_oe_session: segment start and end of one session in one cycle");

  // Summaries come at most one per minimum frame
  assert property (@(posedge clk) disable iff (!rst_ni) summary_i.valid |=> !summary_i.valid [* 3])
  else $error("tmq_oe_session: summaries closer than a minimum frame");

endmodule
