// Risk gate port properties

// The checker reads every port, and only some fields of each record
/* verilator lint_off UNUSEDSIGNAL */

module tmq_risk_props
  import tmq_risk_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type req_t = tmq_risk_pkg::req_t,
    parameter type ack_t = tmq_risk_pkg::ack_t,
    parameter type fill_t = tmq_risk_pkg::fill_t,
    parameter int unsigned ANSWER_LIMIT = 20000
) (
    input logic clk,
    // The reset clears the shadow at once and also disables the assertions on the clock
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic req_valid_i,
    input logic req_ready_o,
    input req_t req_i,

    input logic req_valid_o,
    input logic req_ready_i,
    input req_t req_o,

    input logic ack_valid_i,
    input logic ack_ready_o,
    input ack_t ack_i,

    input logic ack_valid_o,
    input logic ack_ready_i,
    input ack_t ack_o,

    input logic  fill_valid_i,
    input logic  fill_ready_o,
    input fill_t fill_i,

    input logic  fill_valid_o,
    input logic  fill_ready_i,
    input fill_t fill_o,

    input logic kill_i,

    input logic        s_axi_awvalid,
    input logic        s_axi_awready,
    input logic [11:0] s_axi_awaddr,
    input logic [ 2:0] s_axi_awprot,
    input logic        s_axi_wvalid,
    input logic        s_axi_wready,
    input logic [31:0] s_axi_wdata,
    input logic [ 3:0] s_axi_wstrb,
    input logic        s_axi_bvalid,
    input logic        s_axi_bready,
    input logic [ 1:0] s_axi_bresp,
    input logic        s_axi_arvalid,
    input logic        s_axi_arready,
    input logic [11:0] s_axi_araddr,
    input logic [ 2:0] s_axi_arprot,
    input logic        s_axi_rvalid,
    input logic        s_axi_rready,
    input logic [31:0] s_axi_rdata,
    input logic [ 1:0] s_axi_rresp
);

  localparam int unsigned SIDES = 1 << SLOT_W;
  localparam int unsigned INSTRUMENT_SLOTS = 1 << INSTR_W;
  localparam int unsigned ACK_ENTRIES = CFG.request_depth + CFG.ack_depth;
  localparam int unsigned KILL_TARGET = 4;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic signed [POS_W:0] POSITION_MAX = {2'b00, {(POS_W - 1) {1'b1}}};
  localparam logic signed [POS_W:0] POSITION_MIN = {2'b11, {(POS_W - 1) {1'b0}}};

  // The gate's view of one side, as the specification updates it
  typedef struct packed {
    logic              live;
    flight_e           flight;
    logic [QTY_W-1:0]  live_quantity;
    logic [OPEN_W-1:0] open_quantity;
  } side_view_t;

  // Exposure bookkeeping of one side. While a request of the side waits for its answer, a second
  // view holds the side as if it had passed, and the answer picks one. A side whose source sent
  // a second request before the first was answered is not exact until a cancel or a reset
  // clears it.
  typedef struct packed {
    side_view_t view;
    side_view_t view_if_passed;
    logic       undecided;
    logic       breach;
    logic       exact;
    req_kind_e  last_forwarded;
  } side_track_t;

  // A request waiting for its answer
  typedef struct {
    req_t   req;
    longint stamp;
  } waiting_t;

  // Handshakes of one cycle, replayed a cycle later in issue order
  typedef struct packed {
    logic  ack;
    ack_t  ack_record;
    logic  fill;
    fill_t fill_record;
    logic  request;
    req_t  req_record;
    logic  forward;
    req_t  forward_record;
    logic  reject;
    ack_t  reject_record;
  } cycle_events_t;

  // Handshakes and answers of this cycle
  logic req_take;
  logic ack_take;
  logic fill_take;
  logic forward;
  logic ack_leave;
  logic reject;
  logic passed_ack;
  logic fill_leave;
  logic write_take;

  assign req_take   = req_valid_i && req_ready_o;
  assign ack_take   = ack_valid_i && ack_ready_o;
  assign fill_take  = fill_valid_i && fill_ready_o;
  assign forward    = req_valid_o && req_ready_i;
  assign ack_leave  = ack_valid_o && ack_ready_i;
  // Order entry's own rejects carry codes above the gate's, so only 1 to 13 marks a gate reject
  assign reject     = ack_leave && ack_o.reserved_low != '0 && ack_o.reserved_low <= 8'(REASONS);
  assign passed_ack = ack_leave && !reject;
  assign fill_leave = fill_valid_o && fill_ready_i;
  assign write_take = s_axi_awvalid && s_axi_awready && s_axi_wvalid && s_axi_wready;

  // Shadow state
  waiting_t                    waiting                    [               $];
  int unsigned                 waiting_count              [           SIDES];
  int unsigned                 requests_waiting = 0;
  int unsigned                 exchange                   [           SIDES];
  bit                          exempt                     [           SIDES];
  side_track_t                 track                      [           SIDES];
  logic          [  POS_W-1:0] position                   [INSTRUMENT_SLOTS];
  logic          [LIMIT_W-1:0] long_limit                 [INSTRUMENT_SLOTS];
  logic          [LIMIT_W-1:0] short_limit                [INSTRUMENT_SLOTS];
  ack_t                        acks_inside                [               $];
  fill_t                       fills_inside               [               $];
  longint                      ready_cycles = 0;

  // Configuration shadow: staging registers, the write in progress and the kill register
  logic          [LIMIT_W-1:0] staged_long = '0;
  logic          [LIMIT_W-1:0] staged_short = '0;
  logic          [       31:0] staged_position_low = '0;
  logic          [       31:0] staged_position_high = '0;
  logic                        write_open = 1'b0;
  logic          [       11:0] write_address = '0;
  logic          [       31:0] write_data = '0;
  logic                        past_bvalid = 1'b0;
  logic                        kill_register = 1'b0;
  int unsigned                 kill_cycles = 0;
  logic                        kill_before = 1'b0;
  cycle_events_t               last_cycle = '0;

  // Results of the checks in the previous cycle
  logic                        exposure_breach = 1'b0;
  logic                        exposure_unanswered = 1'b0;

  function automatic logic slot_well_formed(logic [SLOT_W-1:0] slot, logic [INSTR_W-1:0] instrument,
                                            side_e side);
    return slot == {instrument, side} && 32'(instrument) < CFG.instruments;
  endfunction

  // Side updates of the specification
  function automatic side_view_t after_ack(side_view_t view, ack_status_e status);
    side_view_t next;
    next = view;
    if (view.flight == FLIGHT_NONE) return next;
    next.flight = FLIGHT_NONE;
    if (status == ACK_ACCEPTED && view.flight == FLIGHT_NEW) begin
      next.live = 1'b1;
      next.live_quantity = view.open_quantity[QTY_W-1:0];
    end else if (status == ACK_ACCEPTED && view.flight == FLIGHT_REPLACE) begin
      next.live = 1'b1;
      next.live_quantity = QTY_W'(view.open_quantity - OPEN_W'(view.live_quantity));
      next.open_quantity = view.open_quantity - OPEN_W'(view.live_quantity);
    end else if ((status == ACK_ACCEPTED && view.flight == FLIGHT_CANCEL) ||
                 (status == ACK_REJECT_UNKNOWN && view.flight != FLIGHT_NEW)) begin
      next = '0;
    end else begin
      next.open_quantity = OPEN_W'(view.live_quantity);
    end
    return next;
  endfunction

  function automatic side_view_t after_fill(side_view_t view, logic [OPEN_W-1:0] amount);
    side_view_t next;
    next = view;
    next.live_quantity = (OPEN_W'(view.live_quantity) > amount) ?
        QTY_W'(OPEN_W'(view.live_quantity) - amount) : '0;
    next.open_quantity = (view.open_quantity > amount) ? view.open_quantity - amount : '0;
    return next;
  endfunction

  function automatic side_view_t after_pass(side_view_t view, req_t req);
    side_view_t next;
    next = view;
    if (req.kind == REQ_CANCEL) begin
      next.flight = FLIGHT_CANCEL;
    end else begin
      next.flight = (req.kind == REQ_NEW) ? FLIGHT_NEW : FLIGHT_REPLACE;
      next.open_quantity = view.open_quantity + OPEN_W'(req.quantity);
    end
    return next;
  endfunction

  function automatic logic [POS_W-1:0] add_position(logic [POS_W-1:0] value,
                                                    logic signed [QTY_W-1:0] delta);
    logic signed [POS_W:0] sum;
    sum = $signed({value[POS_W-1], value}) + (POS_W + 1)'(delta);
    if (sum > POSITION_MAX) return POSITION_MAX[POS_W-1:0];
    if (sum < POSITION_MIN) return POSITION_MIN[POS_W-1:0];
    return sum[POS_W-1:0];
  endfunction

  // Exposure after a new or replace, and whether it passes the side's limit
  function automatic logic breaches(req_t req, side_view_t view);
    logic signed [POS_W+2:0] exposure;
    logic signed [POS_W+2:0] limit;
    if (!(req.kind inside {REQ_NEW, REQ_REPLACE})) return 1'b0;
    if (req.side == SIDE_BID) begin
      exposure = (POS_W + 3)'($signed(position[req.instrument])) +
          (POS_W + 3)'(view.open_quantity) + (POS_W + 3)'(req.quantity);
      limit = (POS_W + 3)'(long_limit[req.instrument]);
    end else begin
      exposure = (POS_W + 3)'(view.open_quantity) + (POS_W + 3)'(req.quantity) -
          (POS_W + 3)'($signed(position[req.instrument]));
      limit = (POS_W + 3)'(short_limit[req.instrument]);
    end
    return exposure > limit;
  endfunction

  function automatic void clear_shadow();
    waiting.delete();
    requests_waiting = 0;
    for (int s = 0; s < int'(SIDES); s++) begin
      waiting_count[s] = 0;
      exchange[s] = 0;
      exempt[s] = 1'b0;
      track[s] = '0;
      track[s].exact = 1'b1;
    end
    for (int i = 0; i < int'(INSTRUMENT_SLOTS); i++) begin
      position[i] = '0;
      long_limit[i] = '0;
      short_limit[i] = '0;
    end
    acks_inside.delete();
    fills_inside.delete();
    staged_long = '0;
    staged_short = '0;
    staged_position_low = '0;
    staged_position_high = '0;
    write_open = 1'b0;
    kill_register = 1'b0;
    last_cycle = '0;
    exposure_breach = 1'b0;
    exposure_unanswered = 1'b0;
  endfunction

  initial clear_shadow();

  // Forget the requests of a slot once it has none waiting. A reject of a slot with several
  // requests waiting cannot be told apart, so its request stays listed until then.
  function automatic void purge(logic [SLOT_W-1:0] slot);
    if (waiting_count[slot] != 0) return;
    for (int n = waiting.size() - 1; n >= 0; n--) begin
      if (waiting[n].req.slot == slot) waiting.delete(n);
    end
  endfunction

  // Drop the request that a forwarded beat answers
  function automatic void take_forward(req_t forwarded);
    if (waiting_count[forwarded.slot] == 0) return;
    foreach (waiting[n]) begin
      if (waiting[n].req == forwarded) begin
        waiting.delete(n);
        break;
      end
    end
    waiting_count[forwarded.slot]--;
    requests_waiting--;
    purge(forwarded.slot);
  endfunction

  function automatic void take_reject(ack_t rejected);
    if (waiting_count[rejected.slot] == 0) return;
    waiting_count[rejected.slot]--;
    requests_waiting--;
    purge(rejected.slot);
  endfunction

  // A side leaves the exemption once nothing of it is waiting or at the exchange
  function automatic void settle_exempt(logic [SLOT_W-1:0] slot);
    if (exchange[slot] == 0 && waiting_count[slot] == 0) exempt[slot] = 1'b0;
  endfunction

  // Apply one cycle's handshakes to the exposure shadow in issue order: ack, fill, command,
  // request, and then the answers seen on the outputs in that cycle
  function automatic void replay(cycle_events_t events, bit command, logic [11:0] address,
                                 logic [31:0] data);
    exposure_breach = 1'b0;

    if (events.ack && slot_well_formed(
            events.ack_record.slot, events.ack_record.instrument, events.ack_record.side
        )) begin
      side_track_t side;
      side = track[events.ack_record.slot];
      side.view = after_ack(side.view, events.ack_record.status);
      side.view_if_passed = after_ack(side.view_if_passed, events.ack_record.status);

      // Take the side back once its last forwarded request ended the order
      if (!side.exact && waiting_count[events.ack_record.slot] == 0 &&
          ((side.last_forwarded == REQ_CANCEL &&
            events.ack_record.status inside {ACK_ACCEPTED, ACK_REJECT_UNKNOWN}) ||
           (side.last_forwarded == REQ_REPLACE &&
            events.ack_record.status == ACK_REJECT_UNKNOWN))) begin
        side = '0;
        side.exact = 1'b1;
      end
      track[events.ack_record.slot] = side;
    end

    if (events.fill && 32'(events.fill_record.instrument) < CFG.instruments) begin
      logic signed [OPEN_W-1:0] delta;
      logic        [OPEN_W-1:0] amount;
      logic        [SLOT_W-1:0] slot;
      delta = OPEN_W'(events.fill_record.quantity);
      amount = (delta < 0) ? -delta : delta;
      slot = {events.fill_record.instrument, events.fill_record.side};
      track[slot].view = after_fill(track[slot].view, amount);
      track[slot].view_if_passed = after_fill(track[slot].view_if_passed, amount);
      position[events.fill_record.instrument] =
          add_position(position[events.fill_record.instrument], events.fill_record.quantity);
    end

    if (command) begin
      logic [INSTR_W-1:0] instrument;
      instrument = data[INSTR_W-1:0];
      case (address)
        ADDR_LIMIT_WRITE: begin
          long_limit[instrument]  = staged_long;
          short_limit[instrument] = staged_short;
        end
        ADDR_POSITION_LOAD: begin
          position[instrument] = {staged_position_high[POS_W-33:0], staged_position_low};
        end
        ADDR_RESET: begin
          logic [SLOT_W-1:0] slot;
          slot = {instrument, side_e'(data[16])};
          if (waiting_count[slot] == 0) begin
            track[slot] = '0;
            track[slot].exact = 1'b1;
          end else begin
            track[slot].exact = 1'b0;
          end
          if (exchange[slot] != 0 || waiting_count[slot] != 0) exempt[slot] = 1'b1;
        end
        default: ;
      endcase
    end

    if (events.request && slot_well_formed(
            events.req_record.slot, events.req_record.instrument, events.req_record.side
        )) begin
      side_track_t side;
      side = track[events.req_record.slot];
      if (side.undecided) begin
        side.exact = 1'b0;
        side.undecided = 1'b0;
      end else if (side.exact) begin
        side.undecided = 1'b1;
        side.breach = breaches(events.req_record, side.view);
        side.view_if_passed = after_pass(side.view, events.req_record);
      end
      track[events.req_record.slot] = side;
    end

    if (events.forward && slot_well_formed(
            events.forward_record.slot, events.forward_record.instrument, events.forward_record.side
        )) begin
      side_track_t side;
      side = track[events.forward_record.slot];
      side.last_forwarded = events.forward_record.kind;
      if (side.exact && side.undecided) begin
        if (side.breach) exposure_breach = 1'b1;
        side.view = side.view_if_passed;
        side.undecided = 1'b0;
      end else if (side.exact) begin
        exposure_unanswered = 1'b1;
      end
      track[events.forward_record.slot] = side;
    end

    if (events.reject && slot_well_formed(
            events.reject_record.slot, events.reject_record.instrument, events.reject_record.side
        )) begin
      track[events.reject_record.slot].undecided = 1'b0;
    end
  endfunction

  // Update the shadow at every clock edge
  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_shadow();
      kill_cycles = 0;
      kill_before = 1'b0;
      past_bvalid = 1'b0;
    end else begin
      cycle_events_t now;
      bit            command;
      bit            kill_request;

      // Check this cycle's beats against the shadow before it moves
      check_beats();

      // A command enters intake the cycle before its write response rises
      command = write_open && s_axi_bvalid && !past_bvalid && s_axi_bresp == RESP_OKAY &&
          write_address inside {ADDR_LIMIT_WRITE, ADDR_POSITION_LOAD, ADDR_RESET};
      replay(last_cycle, command, write_address, write_data);
      if (s_axi_bvalid && !past_bvalid) write_open = 1'b0;
      past_bvalid = s_axi_bvalid;

      // Record this cycle's handshakes for the replay
      now = '0;
      now.ack = ack_take;
      now.ack_record = ack_i;
      now.fill = fill_take;
      now.fill_record = fill_i;
      now.request = req_take;
      now.req_record = req_i;
      now.forward = forward;
      now.forward_record = req_o;
      now.reject = reject;
      now.reject_record = ack_o;
      last_cycle = now;

      // Staging registers and the kill register take a write at its handshake
      if (write_take) begin
        write_open = 1'b1;
        write_address = s_axi_awaddr;
        write_data = s_axi_wdata;
        case (s_axi_awaddr)
          ADDR_LIMIT_LONG: staged_long = s_axi_wdata;
          ADDR_LIMIT_SHORT: staged_short = s_axi_wdata;
          ADDR_POSITION_LO: staged_position_low = s_axi_wdata;
          ADDR_POSITION_HI: staged_position_high = s_axi_wdata;
          default: ;
        endcase
      end

      // Kill age, counted from the write's handshake or the rise of kill_i
      kill_request = kill_i || kill_register ||
          (write_take && s_axi_awaddr == ADDR_CONTROL && s_axi_wdata[CONTROL_KILL]);
      kill_cycles = (kill_request && kill_before) ? kill_cycles + 1 : 0;
      kill_before = kill_request;
      if (write_take && s_axi_awaddr == ADDR_CONTROL) kill_register = s_axi_wdata[CONTROL_KILL];

      // Requests waiting for an answer
      if (req_ready_i && ack_ready_i) ready_cycles++;
      if (forward) take_forward(req_o);
      if (reject) take_reject(ack_o);
      if (req_take) begin
        waiting.push_back('{req: req_i, stamp: ready_cycles});
        waiting_count[req_i.slot]++;
        requests_waiting++;
      end

      // Requests at the exchange, with the sides whose gate state a command or a stray ack
      // may have cleared
      if (forward) exchange[req_o.slot]++;
      if (ack_take && slot_well_formed(ack_i.slot, ack_i.instrument, ack_i.side)) begin
        if (exchange[ack_i.slot] != 0) begin
          exchange[ack_i.slot]--;
        end else if (waiting_count[ack_i.slot] != 0) begin
          exempt[ack_i.slot] = 1'b1;
        end
        settle_exempt(ack_i.slot);
      end
      if (forward) settle_exempt(req_o.slot);
      if (reject) settle_exempt(ack_o.slot);

      // Acks of order entry and fills pass in order
      if (passed_ack && acks_inside.size() != 0) void'(acks_inside.pop_front());
      if (ack_take) acks_inside.push_back(ack_i);
      if (fill_leave && fills_inside.size() != 0) void'(fills_inside.pop_front());
      if (fill_take) fills_inside.push_back(fill_i);
    end
  end

  // Results of the beat checks, one cycle after the beat
  logic  forward_unasked = 1'b0;
  logic  forward_changed = 1'b0;
  logic  reject_unasked = 1'b0;
  logic  double_answer = 1'b0;
  logic  ack_unsent = 1'b0;
  logic  ack_changed = 1'b0;
  logic  fill_unsent = 1'b0;
  logic  fill_changed = 1'b0;
  logic  second_in_flight = 1'b0;
  logic  answer_late = 1'b0;
  logic  ack_credit_over = 1'b0;
  logic  fill_credit_over = 1'b0;
  req_t  checked_request = '0;
  ack_t  checked_ack = '0;
  fill_t checked_fill = '0;
  req_t  late_request = '0;

  function automatic void check_beats();
    forward_unasked  = 1'b0;
    forward_changed  = 1'b0;
    reject_unasked   = 1'b0;
    double_answer    = 1'b0;
    ack_unsent       = 1'b0;
    ack_changed      = 1'b0;
    fill_unsent      = 1'b0;
    fill_changed     = 1'b0;
    second_in_flight = 1'b0;
    answer_late      = 1'b0;
    checked_request  = req_o;
    checked_ack      = ack_o;
    checked_fill     = fill_o;
    if (forward) begin
      forward_unasked = waiting_count[req_o.slot] == 0;
      forward_changed = !forward_unasked;
      foreach (waiting[n]) begin
        if (waiting[n].req == req_o) forward_changed = 1'b0;
      end
      second_in_flight = exchange[req_o.slot] != 0 && !exempt[req_o.slot];
    end
    if (reject) reject_unasked = waiting_count[ack_o.slot] == 0;
    double_answer = forward && reject && req_o.slot == ack_o.slot && waiting_count[req_o.slot] < 2;
    if (passed_ack) begin
      ack_unsent  = acks_inside.size() == 0;
      ack_changed = !ack_unsent && ack_o != acks_inside[0];
    end
    if (fill_leave) begin
      fill_unsent  = fills_inside.size() == 0;
      fill_changed = !fill_unsent && fill_o != fills_inside[0];
    end

    // Report a late request once for every limit it waits
    if (waiting.size() != 0 && ready_cycles - waiting[0].stamp > longint'(ANSWER_LIMIT)) begin
      answer_late = 1'b1;
      late_request = waiting[0].req;
      waiting[0].stamp = ready_cycles;
    end
    ack_credit_over  = requests_waiting + acks_inside.size() > ACK_ENTRIES;
    fill_credit_over = fills_inside.size() > CFG.fill_depth;
  endfunction

  // Exposure limits
  assert property (@(posedge clk) disable iff (!rst_ni) !exposure_breach)
  else $error("tmq_risk_props: new or replace forwarded past its long or short limit");

  assert property (@(posedge clk) disable iff (!rst_ni) !exposure_unanswered)
  else $error("tmq_risk_props: request forwarded on a side with nothing waiting");

  // One answer for every request
  assert property (@(posedge clk) disable iff (!rst_ni) !forward_unasked)
  else
    $error("tmq_risk_props: request 0x%h forwarded with none waiting on its slot", checked_request);

  assert property (@(posedge clk) disable iff (!rst_ni) !forward_changed)
  else
    $error(
        "tmq_risk_props: forwarded request 0x%h differs from every one waiting", checked_request
    );

  assert property (@(posedge clk) disable iff (!rst_ni) !reject_unasked)
  else $error("tmq_risk_props: reject 0x%h with no request waiting on its slot", checked_ack);

  assert property (@(posedge clk) disable iff (!rst_ni)
    reject |-> ack_o.status == ACK_REJECT_OTHER && ack_o.reserved_low <= 8'(REASONS))
  else $error("tmq_risk_props: reject 0x%h with a wrong status or reason", ack_o);

  assert property (@(posedge clk) disable iff (!rst_ni) !double_answer)
  else $error("tmq_risk_props: forward and reject of slot %0d at once", checked_request.slot);

  assert property (@(posedge clk) disable iff (!rst_ni) !answer_late)
  else
    $error(
        "tmq_risk_props: request 0x%h unanswered after %0d ready cycles", late_request, ANSWER_LIMIT
    );

  // Acks and fills pass unchanged and in order
  assert property (@(posedge clk) disable iff (!rst_ni) !ack_unsent && !ack_changed)
  else $error("tmq_risk_props: ack 0x%h is not the next one order entry sent", checked_ack);

  assert property (@(posedge clk) disable iff (!rst_ni) !fill_unsent && !fill_changed)
  else $error("tmq_risk_props: fill 0x%h is not the next one order entry sent", checked_fill);

  // One request per side at the exchange
  assert property (@(posedge clk) disable iff (!rst_ni) !second_in_flight)
  else
    $error(
        "tmq_risk_props: second request of slot %0d forwarded before the ack", checked_request.slot
    );

  // Ack and fill credit
  assert property (@(posedge clk) disable iff (!rst_ni) !ack_credit_over)
  else $error("tmq_risk_props: more requests and acks inside than the ack FIFO holds");

  assert property (@(posedge clk) disable iff (!rst_ni) !fill_credit_over)
  else $error("tmq_risk_props: more fills inside than the fill FIFO holds");

  // Kill
  assert property (@(posedge clk) disable iff (!rst_ni)
    kill_cycles >= KILL_TARGET && req_valid_o && !($past(
      req_valid_o
  ) && !$past(
      req_ready_i
  )) |-> req_o.kind == REQ_CANCEL)
  else $error("tmq_risk_props: new or replace offered %0d cycles into a kill", kill_cycles);

  // Output beats held until taken
  assert property (@(posedge clk) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("tmq_risk_props: request beat withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
      ack_o
  ))
  else $error("tmq_risk_props: ack beat withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(
      fill_o
  ))
  else $error("tmq_risk_props: fill beat withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ))
  else $error("tmq_risk_props: write response withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ))
  else $error("tmq_risk_props: read data withdrawn or changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_ni) s_axi_awready == s_axi_wready)
  else $error("tmq_risk_props: write address and data taken apart");

  // Nothing moves in reset
  assert property (@(posedge clk)
    !rst_ni |-> !req_valid_o && !ack_valid_o && !fill_valid_o && !req_ready_o && !ack_ready_o &&
        !fill_ready_o && !s_axi_awready && !s_axi_wready && !s_axi_bvalid && !s_axi_arready &&
        !s_axi_rvalid)
  else $error("tmq_risk_props: port handshake open in reset");

endmodule
