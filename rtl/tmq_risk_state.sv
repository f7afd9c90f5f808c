// Risk state

module tmq_risk_state
  import tmq_risk_pkg::*;
  import tmq_risk_state_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni synchronously in their disable condition.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // verilator lint_off UNUSEDSIGNAL
    // The limit record of a command belongs to the limits unit.
    input event_t event_i,
    // verilator lint_on UNUSEDSIGNAL
    input check_t check_i,
    input logic   kill_i,

    output outcome_t                            outcome_o,
    output state_events_t                       events_o,
    output query_t                              query_o,
    output logic          [OPEN_NOTIONAL_W-1:0] open_notional_o,
    output logic          [        TOKEN_W-1:0] tokens_o,
    output logic                                init_done_o
);

  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned INDEX_W = (INSTRUMENTS > 1) ? $clog2(INSTRUMENTS) : 1;
  localparam logic [INDEX_W-1:0] INDEX_LAST = INDEX_W'(INSTRUMENTS - 1);
  localparam int unsigned ROW_W = $bits(row_t);

  // Rows committed after a RAM read and before the commit: the write register and two older
  // copies of it, youngest first. They belong to the events issued from two cycles (the
  // interlock) to STAGE_WRITE - STAGE_READ cycles earlier, whose writes the read missed.
  localparam int unsigned SOURCES = STAGE_WRITE - STAGE_READ - 1;
  localparam int unsigned PAST = SOURCES - 1;

  // Initialization sweep
  logic                               sweep_active;
  logic                               sweep_next;
  logic         [        INDEX_W-1:0] sweep_index;
  logic                               init_done;

  // Read stage
  stage_event_t                       event_read;
  logic                               ram_read;
  row_t                               ram_rdata;

  // Check stage
  stage_event_t                       event_s2;
  logic         [        SOURCES-1:0] hit_s2;
  logic         [        SOURCES-1:0] select_s2;

  // Commit A
  stage_event_t                       event_s3;
  logic         [        SOURCES-1:0] select_s3;
  row_t                               ram_row_s3;
  row_t                               row_s3;

  // Commit B results
  logic                               commit_write;
  logic         [        INSTR_W-1:0] commit_instrument;
  row_t                               commit_row;
  logic                               commit_add;
  logic         [     NOTIONAL_W-1:0] commit_notional;
  logic                               commit_release;
  logic         [        PRICE_W-1:0] live_price;
  logic         [          QTY_W-1:0] live_release;
  logic         [        PRICE_W-1:0] flight_price;
  logic         [         OPEN_W-1:0] flight_release;
  logic                               load_tokens;
  logic                               load_refill;
  logic                               load_burst;
  logic         [        TOKEN_W-1:0] command_value;
  logic         [OPEN_NOTIONAL_W-1:0] open_notional;
  logic         [        TOKEN_W-1:0] tokens;

  // Write stage and the older rows
  logic                               write_enable_q;
  logic                               write_commit_q;
  logic         [        INDEX_W-1:0] write_index_q;
  logic         [        INDEX_W-1:0] write_instrument_q;
  row_t                               write_row_q;
  logic                               past_valid_q;
  logic         [        INDEX_W-1:0] past_index_q;
  row_t         [           PAST-1:0] past_row_q;

  // Commands that work on a row
  function automatic logic row_command(cmd_op_e op);
    return op inside {CMD_POSITION, CMD_RESET, CMD_QUERY};
  endfunction

  // Sweep every row to zero after reset
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active <= 1'b1;
      sweep_index  <= '0;
      init_done    <= 1'b0;
    end else if (sweep_active) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == INDEX_LAST) begin
        sweep_active <= 1'b0;
        init_done    <= 1'b1;
      end
    end
  end

  assign sweep_next  = sweep_active && (sweep_index != INDEX_LAST);
  assign init_done_o = init_done;

  // Read stage: decode the fields that the state uses
  always_comb begin
    event_read = '0;
    event_read.valid = event_i.valid;
    event_read.kind = event_i.kind;
    event_read.malformed = event_i.malformed;
    event_read.instrument = event_i.instrument;
    event_read.side = event_i.side;
    event_read.slot = event_i.slot;
    event_read.request = event_i.request;
    event_read.price = event_i.price;
    event_read.quantity = event_i.quantity;
    event_read.status = event_i.status;
    event_read.fill_quantity = event_i.fill_quantity;
    event_read.op = event_i.cmd.op;
    event_read.value = event_i.cmd.value;
    event_read.payload = event_i.payload;
    event_read.fill_size     = event_i.fill_quantity[QTY_W-1] ?
        QTY_W'(-event_i.fill_quantity) : QTY_W'(event_i.fill_quantity);
    event_read.reads = event_i.valid && !event_i.malformed &&
        (event_i.kind != EVENT_COMMAND || row_command(event_i.cmd.op));
    event_read.writes = event_read.reads &&
        !(event_i.kind == EVENT_COMMAND && event_i.cmd.op == CMD_QUERY);
  end

  assign ram_read = event_read.reads;

  // State RAM, written in the write stage or by the sweep
  tmq_ram_1r1w #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(ROW_W)
  ) u_state_ram (
      .clk    (clk),
      .we_i   (write_enable_q),
      .waddr_i(write_index_q),
      .wdata_i(write_row_q),
      .re_i   (ram_read),
      .raddr_i(INDEX_W'(event_i.instrument)),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_s2 <= '0;
    end else begin
      event_s2 <= event_read;
    end
  end

  // Check stage: find the rows that the RAM data will miss. The row in commit B now is in the
  // write register at commit A, and the write register moves to the first older copy.
  assign hit_s2[0] = commit_write && INDEX_W'(commit_instrument) == INDEX_W'(event_s2.instrument);
  assign hit_s2[1] = write_commit_q && write_instrument_q == INDEX_W'(event_s2.instrument);
  assign hit_s2[2] = past_valid_q && past_index_q == INDEX_W'(event_s2.instrument);

  // Take the youngest hit
  always_comb begin
    select_s2 = '0;
    if (event_s2.reads) begin
      if (hit_s2[0]) begin
        select_s2[0] = 1'b1;
      end else if (hit_s2[1]) begin
        select_s2[1] = 1'b1;
      end else if (hit_s2[2]) begin
        select_s2[2] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_s3  <= '0;
      select_s3 <= '0;
    end else begin
      event_s3  <= event_s2;
      select_s3 <= select_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (event_s2.reads) begin
      ram_row_s3 <= ram_rdata;
    end
  end

  // Commit A: forward the youngest committed row ahead of every add
  always_comb begin
    row_s3 = ram_row_s3;
    if (select_s3[0]) begin
      row_s3 = write_row_q;
    end else if (select_s3[1]) begin
      row_s3 = past_row_q[0];
    end else if (select_s3[2]) begin
      row_s3 = past_row_q[1];
    end
  end

  // Checks, decision and row update
  tmq_risk_state_commit u_commit (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .event_i           (event_s3),
      .row_i             (row_s3),
      .check_i           (check_i),
      .kill_i            (kill_i),
      .open_notional_i   (open_notional),
      .tokens_i          (tokens),
      .write_o           (commit_write),
      .write_instrument_o(commit_instrument),
      .row_o             (commit_row),
      .add_o             (commit_add),
      .notional_o        (commit_notional),
      .release_o         (commit_release),
      .live_price_o      (live_price),
      .live_release_o    (live_release),
      .flight_price_o    (flight_price),
      .flight_release_o  (flight_release),
      .load_tokens_o     (load_tokens),
      .load_refill_o     (load_refill),
      .load_burst_o      (load_burst),
      .value_o           (command_value),
      .outcome_o         (outcome_o),
      .events_o          (events_o),
      .query_o           (query_o)
  );

  // Open notional and its release multipliers
  tmq_risk_state_release u_release (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .add_i           (commit_add),
      .notional_i      (commit_notional),
      .release_i       (commit_release),
      .live_price_i    (live_price),
      .live_release_i  (live_release),
      .flight_price_i  (flight_price),
      .flight_release_i(flight_release),
      .open_notional_o (open_notional)
  );

  // Rate bucket
  tmq_risk_state_bucket u_bucket (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .take_i       (commit_add),
      .load_tokens_i(load_tokens),
      .load_refill_i(load_refill),
      .load_burst_i (load_burst),
      .value_i      (command_value),
      .tokens_o     (tokens)
  );

  assign open_notional_o = open_notional;
  assign tokens_o        = tokens;

  // Write stage: register the sweep's next row or the committed row. The row register stays
  // zero through the sweep, which writes it to every row.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_enable_q <= 1'b1;
      write_commit_q <= 1'b0;
      write_index_q  <= '0;
    end else if (sweep_next) begin
      write_enable_q <= 1'b1;
      write_commit_q <= 1'b0;
      write_index_q  <= sweep_index + 1'b1;
    end else begin
      write_enable_q <= commit_write;
      write_commit_q <= commit_write;
      write_index_q  <= INDEX_W'(commit_instrument);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_row_q <= '0;
    end else if (commit_write) begin
      write_row_q <= commit_row;
    end
  end

  // Keep the committed instrument apart from the RAM write address for the forwarding compares.
  // The address drives every macro, and a copy loaded from commits alone stays a register of its
  // own in synthesis. The sweep's rows need no forwarding, because the last one is written
  // before the first event can be issued.
  always_ff @(posedge clk) begin
    if (commit_write) begin
      write_instrument_q <= INDEX_W'(commit_instrument);
    end
  end

  // Keep the rows of the two writes before the current one. Only the first older write still
  // needs its valid bit and index, for the compare in the check stage.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= write_commit_q;
    end
  end

  always_ff @(posedge clk) begin
    past_index_q <= write_instrument_q;
    past_row_q   <= {past_row_q[0], write_row_q};
  end

  // The forwarding below is written for three sources
  if (SOURCES != 3) begin : g_sources_check
    $error("tmq_risk_state: forwarding written for three sources");
  end

  // The interlock keeps events of one instrument two cycles apart, so adjacent sources never
  // name the same row and at most one source is taken
  assert property (@(posedge clk) disable iff (!rst_ni)
    event_s2.reads |-> !(hit_s2[0] && hit_s2[1]) && !(hit_s2[1] && hit_s2[2]))
  else $error("tmq_risk_state: one row forwarded from adjacent stages");

  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(select_s3))
  else $error("tmq_risk_state: more than one forwarding source taken");

  // Rows written by events only after the sweep, and no event during it
  assert property (@(posedge clk) disable iff (!rst_ni) event_i.valid |-> init_done)
  else $error("tmq_risk_state: event during the initialization sweep");

  assert property (@(posedge clk) disable iff (!rst_ni) commit_write |-> init_done && !sweep_active)
  else $error("tmq_risk_state: row committed during the initialization sweep");

  assert property (@(posedge clk) disable iff (!rst_ni) write_commit_q |-> write_enable_q)
  else $error("tmq_risk_state: committed row not written");

  assert property (@(posedge clk) disable iff (!rst_ni)
    write_commit_q |-> write_instrument_q == write_index_q)
  else $error("tmq_risk_state: forwarding index differs from the write address");

  // One outcome for every event, in the write stage
  assert property (@(posedge clk) disable iff (!rst_ni)
    event_i.valid |-> ##(STAGE_WRITE - STAGE_READ) outcome_o.valid)
  else $error("tmq_risk_state: event without its outcome");

  assert property (@(posedge clk) disable iff (!rst_ni) outcome_o.valid |-> $past(
      event_i.valid, STAGE_WRITE - STAGE_READ
  ))
  else $error("tmq_risk_state: outcome without an event");

  // Known controls
  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(
      {event_i.valid, write_enable_q, write_commit_q, past_valid_q, select_s3, init_done}
  ))
  else $error("tmq_risk_state: control unknown");

  assert property (@(posedge clk) disable iff (!rst_ni) event_i.valid |-> !$isunknown(
      {event_i.kind, event_i.malformed}
  ))
  else $error("tmq_risk_state: event kind unknown");

endmodule
