// Risk gate reference model

package tmq_risk_model_pkg;

  import tmq_risk_pkg::*;

  // Functions take whole records and read only the fields each step needs
  /* verilator lint_off UNUSEDSIGNAL */

  // Sums of notionals are held far wider than the gate's 60 bits, so that the model never wraps
  typedef logic [95:0] wide_t;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam longint POSITION_MAX = 64'sd140737488355327;
  localparam longint POSITION_MIN = -64'sd140737488355328;
  localparam logic [63:0] TOKEN_ONE = 64'h10000;
  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);

  // Output streams
  typedef enum int {
    STREAM_REQUEST = 0,
    STREAM_ACK     = 1,
    STREAM_FILL    = 2
  } stream_e;

  localparam int STREAMS = 3;

  // Tie order of handshakes in one cycle
  typedef enum int {
    SOURCE_CONVERT = 0,
    SOURCE_ACK     = 1,
    SOURCE_FILL    = 2,
    SOURCE_COMMAND = 3,
    SOURCE_REQUEST = 4
  } source_e;

  // One side as the model holds it
  typedef struct {
    bit                 live;
    flight_e            flight;
    logic [QTY_W-1:0]   live_quantity;
    logic [PRICE_W-1:0] live_price;
    logic [OPEN_W-1:0]  open_quantity;
    logic [PRICE_W-1:0] flight_price;
  } side_model_t;

  typedef struct {
    logic signed [POS_W-1:0] position;
    side_model_t             sides[2];
  } row_model_t;

  // Command as the configuration port builds it at the write handshake
  typedef struct {
    cmd_op_e            op;
    logic [INSTR_W-1:0] instrument;
    side_e              side;
    logic [VALUE_W-1:0] value;
    limit_t             limit;
  } command_t;

  // Event from its handshake to its commit
  typedef struct {
    source_e            source;
    longint             handshake;
    longint             issue;
    longint             origin;
    int                 serial;
    logic [INSTR_W-1:0] instrument;
    req_t               request;
    ack_t               ack;
    fill_t              fill;
    command_t           command;
  } event_model_t;

  // Beat in an output FIFO or register, with the input handshake that caused it
  typedef struct {
    logic [PAYLOAD_W-1:0] data;
    longint               available;
    longint               origin;
    int                   serial;
    bit                   reject;
  } beat_t;

  // Observations of one clock cycle at the gate's ports
  typedef struct {
    bit          req_taken;
    req_t        req;
    bit          ack_taken;
    ack_t        ack;
    bit          fill_taken;
    fill_t       fill;
    bit          kill;
    bit          ready[STREAMS];
    bit          write_taken;
    logic [11:0] write_address;
    logic [31:0] write_data;
    bit          response;
    logic [1:0]  response_code;
  } inputs_t;

  // Outcome of the last committed event, for tests and progress lines
  typedef struct {
    source_e source;
    int      serial;
    bit      passed;
    reason_e reason;
    longint  issue;
  } decision_t;

  // Arithmetic helpers

  function automatic logic [63:0] product(logic [31:0] price, logic [31:0] quantity);
    return 64'(price) * 64'(quantity);
  endfunction

  function automatic wide_t side_notional(side_model_t side);
    wide_t live_part;
    wide_t flight_part;
    live_part = wide_t'(side.live_price) * wide_t'(side.live_quantity);
    flight_part = wide_t'(side.flight_price) * wide_t'(OPEN_W'(side.open_quantity - OPEN_W'(side.live_quantity)));
    return live_part + flight_part;
  endfunction

  function automatic logic [OPEN_W-1:0] clamp_subtract(logic [OPEN_W-1:0] value,
                                                       logic [OPEN_W-1:0] amount);
    if (value > amount) return value - amount;
    return '0;
  endfunction

  function automatic logic signed [POS_W-1:0] saturate_position(longint value);
    if (value > POSITION_MAX) return POS_W'(POSITION_MAX);
    if (value < POSITION_MIN) return POS_W'(POSITION_MIN);
    return POS_W'(value);
  endfunction

  function automatic bit is_command_address(logic [11:0] address);
    return address inside {ADDR_LIMIT_WRITE, ADDR_POSITION_LOAD, ADDR_RESET, ADDR_QUERY,
                           ADDR_CREDIT_LO, ADDR_REFILL, ADDR_BURST, ADDR_TOKENS};
  endfunction

  function automatic ack_t reject_of(req_t request, reason_e reason);
    ack_t ack;
    ack = '0;
    ack.slot = request.slot;
    ack.instrument = request.instrument;
    ack.side = request.side;
    ack.status = ACK_REJECT_OTHER;
    ack.reserved_low = 8'(reason);
    return ack;
  endfunction

  class tmq_risk_model;
    cfg_t                               cfg;

    // Per-instrument state and limits
    row_model_t                         rows                   [];
    limit_t                             limits                 [];

    // Open notional, exact, and releases not yet seen by every later request
    wide_t                              open_notional;
    longint                             release_issue          [$       ];
    wide_t                              release_amount         [$       ];
    logic         [OPEN_NOTIONAL_W-1:0] credit_limit;

    // Rate bucket: bucket_value is T(bucket_cycle)
    logic         [               63:0] bucket_value;
    longint                             bucket_cycle;
    logic         [       REFILL_W-1:0] refill;
    logic         [        BURST_W-1:0] burst;

    // Registers of the configuration port
    logic         [               31:0] staged_flags;
    logic         [               31:0] staged_max_quantity;
    logic         [               31:0] staged_max_notional_lo;
    logic         [               31:0] staged_max_notional_hi;
    logic         [               31:0] staged_reference;
    logic         [               31:0] staged_collar;
    logic         [               31:0] staged_long;
    logic         [               31:0] staged_short;
    logic         [               31:0] position_lo;
    logic         [               31:0] position_hi;
    logic         [               31:0] credit_lo;
    logic         [               31:0] credit_hi;
    logic         [               31:0] refill_register;
    logic         [               31:0] burst_register;
    logic         [               31:0] query_instrument;
    logic         [               31:0] open_notional_hi;
    bit                                 kill_register;
    bit                                 query_done;
    row_model_t                         query_row;
    bit                                 initialized;

    // Kill history: kill_seen(c) = kill_i(c-1) or CONTROL.KILL(c-1)
    bit                                 kill_input_before;
    bit                                 kill_register_before;
    bit                                 kill_seen;

    // Counters and their updates still to land, with the cycle they land in
    logic         [      COUNTER_W-1:0] counters               [COUNTERS];
    int                                 count_index            [$       ];
    logic         [               63:0] count_amount           [$       ];
    longint                             count_cycle            [$       ];

    // Events between handshake and issue, and between issue and commit
    event_model_t                       pending                [$       ];
    event_model_t                       pipeline               [$       ];
    command_t                           command_waiting        [$       ];
    logic         [               11:0] command_address        [$       ];
    logic         [               31:0] command_data           [$       ];
    bit                                 initialized_before;
    longint                             last_issue_cycle;
    logic         [        INSTR_W-1:0] last_issue_instrument;
    int                                 serial_count;

    // Output stages
    beat_t                              fifo                   [STREAMS ] [$];
    bit                                 out_valid              [STREAMS ];
    beat_t                              out_beat               [STREAMS ];
    beat_t                              expected               [STREAMS ] [$];
    bit                                 conversion_free;

    // Credits in use by the model's reckoning, which counts returns no later than the gate can
    int                                 request_credits;
    int                                 ack_credits;
    int                                 fill_credits;

    // Answers and decisions
    decision_t                          last_decision;
    decision_t                          decisions              [$       ];
    bit                                 keep_decisions;
    int                                 requests_taken;
    int                                 requests_forwarded;
    int                                 requests_rejected;
    int                                 conversions;
    longint                             cycle;
    int unsigned                        self_errors;
    string                              error_log              [$       ];

    function new(cfg_t configuration);
      cfg = configuration;
      rows = new[cfg.instruments];
      limits = new[cfg.instruments];
      keep_decisions = 1'b0;
      reset();
    endfunction

    // Forget everything, as a reset of the gate does
    function void reset();
      foreach (rows[i]) rows[i] = empty_row();
      foreach (limits[i]) limits[i] = '0;
      open_notional = '0;
      release_issue.delete();
      release_amount.delete();
      credit_limit = '0;
      bucket_value = 0;
      bucket_cycle = 0;
      refill = '0;
      burst = '0;
      staged_flags = '0;
      staged_max_quantity = '0;
      staged_max_notional_lo = '0;
      staged_max_notional_hi = '0;
      staged_reference = '0;
      staged_collar = '0;
      staged_long = '0;
      staged_short = '0;
      position_lo = '0;
      position_hi = '0;
      credit_lo = '0;
      credit_hi = '0;
      refill_register = '0;
      burst_register = '0;
      query_instrument = '0;
      open_notional_hi = '0;
      kill_register = 1'b0;
      query_done = 1'b0;
      query_row = empty_row();
      initialized = 1'b0;
      kill_input_before = 1'b0;
      kill_register_before = 1'b0;
      kill_seen = 1'b0;
      foreach (counters[i]) counters[i] = '0;
      count_index.delete();
      count_amount.delete();
      count_cycle.delete();
      pending.delete();
      pipeline.delete();
      command_waiting.delete();
      command_address.delete();
      command_data.delete();
      last_issue_cycle = -10;
      last_issue_instrument = '0;
      for (int s = 0; s < STREAMS; s++) begin
        fifo[s].delete();
        out_valid[s] = 1'b0;
        out_beat[s]  = '{data: '0, available: 0, origin: 0, serial: 0, reject: 0};
        expected[s].delete();
      end
      request_credits = 0;
      ack_credits = 0;
      fill_credits = 0;
      conversion_free = 1'b1;
      requests_taken = 0;
      requests_forwarded = 0;
      requests_rejected = 0;
      conversions = 0;
      decisions.delete();
      last_decision = '{
          source: SOURCE_REQUEST,
          serial: -1,
          passed: 0,
          reason: REASON_NONE,
          issue: -1
      };
      cycle = -1;
    endfunction

    function row_model_t empty_row();
      row_model_t row;
      row.position = '0;
      for (int s = 0; s < 2; s++) begin
        row.sides[s] = '{
            live: 0,
            flight: FLIGHT_NONE,
            live_quantity: '0,
            live_price: '0,
            open_quantity: '0,
            flight_price: '0
        };
      end
      return row;
    endfunction

    function void model_error(string message);
      self_errors++;
      error_log.push_back(message);
    endfunction

    // Configuration port

    // A command is refused at once when it names an instrument beyond the count or comes
    // before the sweep ends
    function bit command_refused(logic [11:0] address, logic [31:0] data);
      if (!is_command_address(address)) return 1'b0;
      if (!initialized) return 1'b1;
      if (address inside {ADDR_LIMIT_WRITE, ADDR_POSITION_LOAD, ADDR_RESET, ADDR_QUERY}) begin
        return int'(data[INSTR_W-1:0]) >= int'(cfg.instruments);
      end
      return 1'b0;
    endfunction

    function command_t build_command(logic [11:0] address, logic [31:0] data);
      command_t command;
      command.op = CMD_LIMIT;
      command.instrument = '0;
      command.side = SIDE_BID;
      command.value = '0;
      command.limit = staged_limit();
      case (address)
        ADDR_LIMIT_WRITE: begin
          command.op = CMD_LIMIT;
          command.instrument = data[INSTR_W-1:0];
        end
        ADDR_POSITION_LOAD: begin
          command.op = CMD_POSITION;
          command.instrument = data[INSTR_W-1:0];
          command.value = VALUE_W'(signed'({position_hi[15:0], position_lo}));
        end
        ADDR_RESET: begin
          command.op = CMD_RESET;
          command.instrument = data[INSTR_W-1:0];
          command.side = side_e'(data[16]);
        end
        ADDR_QUERY: begin
          command.op = CMD_QUERY;
          command.instrument = data[INSTR_W-1:0];
        end
        ADDR_CREDIT_LO: begin
          command.op = CMD_CREDIT;
          command.value = VALUE_W'({credit_hi[27:0], data});
        end
        ADDR_REFILL: begin
          command.op = CMD_REFILL;
          command.value = VALUE_W'(data[REFILL_W-1:0]);
        end
        ADDR_BURST: begin
          command.op = CMD_BURST;
          command.value = VALUE_W'(data[BURST_W-1:0]);
        end
        default: begin
          command.op = CMD_TOKENS;
          command.value = VALUE_W'(data);
        end
      endcase
      return command;
    endfunction

    function limit_t staged_limit();
      limit_t limit;
      limit.enabled = staged_flags[0];
      limit.self_cross = staged_flags[1];
      limit.max_quantity = staged_max_quantity;
      limit.max_notional = {staged_max_notional_hi[15:0], staged_max_notional_lo};
      limit.reference = staged_reference;
      limit.collar = staged_collar;
      limit.long_limit = staged_long;
      limit.short_limit = staged_short;
      return limit;
    endfunction

    // Write handshake in the current cycle
    function void write(logic [11:0] address, logic [31:0] data);
      case (address)
        ADDR_CONTROL: begin
          kill_register = data[CONTROL_KILL];
          if (data[CONTROL_CLEAR_COUNTERS]) clear_counters();
        end
        ADDR_LIMIT_FLAGS: staged_flags = {30'd0, data[1:0]};
        ADDR_LIMIT_MAX_QUANTITY: staged_max_quantity = data;
        ADDR_LIMIT_MAX_NOTIONAL_LO: staged_max_notional_lo = data;
        ADDR_LIMIT_MAX_NOTIONAL_HI: staged_max_notional_hi = {16'd0, data[15:0]};
        ADDR_LIMIT_REFERENCE: staged_reference = data;
        ADDR_LIMIT_COLLAR: staged_collar = data;
        ADDR_LIMIT_LONG: staged_long = data;
        ADDR_LIMIT_SHORT: staged_short = data;
        ADDR_POSITION_LO: position_lo = data;
        ADDR_POSITION_HI: position_hi = {16'd0, data[15:0]};
        ADDR_CREDIT_HI: credit_hi = {4'd0, data[27:0]};
        default: ;
      endcase
      // A command waits for its response, which tells whether the gate took it: during the
      // sweep the model cannot know the cycle in which the gate starts to take commands
      if (is_command_address(address)) begin
        initialized_before = initialized;
        initialized = 1'b1;
        if (!command_refused(address, data)) begin
          command_waiting.push_back(build_command(address, data));
          command_address.push_back(address);
          command_data.push_back(data);
        end
        initialized = initialized_before;
      end
    endfunction

    // Register effects of a command that the gate took
    function void command_taken(logic [11:0] address, logic [31:0] data);
      case (address)
        ADDR_QUERY: begin
          query_instrument = {22'd0, data[INSTR_W-1:0]};
          query_done = 1'b0;
        end
        ADDR_CREDIT_LO: credit_lo = data;
        ADDR_REFILL: refill_register = {15'd0, data[REFILL_W-1:0]};
        ADDR_BURST: burst_register = {16'd0, data[BURST_W-1:0]};
        default: ;
      endcase
    endfunction

    // A clear lands at the end of its write handshake, and updates landing then are lost
    function void clear_counters();
      foreach (counters[i]) counters[i] = '0;
      for (int n = count_cycle.size() - 1; n >= 0; n--) begin
        if (count_cycle[n] <= cycle) begin
          count_cycle.delete(n);
          count_index.delete(n);
          count_amount.delete(n);
        end
      end
    endfunction

    // Register value as a read returns it when the gate is idle
    function logic [31:0] register(logic [11:0] address);
      int unsigned word;
      side_model_t side;
      if (address >= ADDR_COUNTERS && address < ADDR_COUNTERS + 12'(4 * COUNTERS)) begin
        return counters[COUNTER_INDEX_W'((address-ADDR_COUNTERS)>>2)];
      end
      if (address >= ADDR_QUERY_SIDE && address < ADDR_QUERY_SIDE + 12'(8 * QUERY_SIDE_WORDS)) begin
        word = 32'(address - ADDR_QUERY_SIDE) >> 2;
        side = query_row.sides[word/QUERY_SIDE_WORDS];
        case (word % QUERY_SIDE_WORDS)
          QUERY_FLAGS: return {26'd0, side.flight, 3'd0, side.live};
          QUERY_LIVE_QTY: return side.live_quantity;
          QUERY_LIVE_PRICE: return side.live_price;
          QUERY_OPEN_QTY_LO: return side.open_quantity[31:0];
          QUERY_OPEN_QTY_HI: return {31'd0, side.open_quantity[32]};
          default: return side.flight_price;
        endcase
      end
      case (address)
        ADDR_CONTROL: return {31'd0, kill_register};
        ADDR_STATUS: return {29'd0, query_done, kill_seen, initialized};
        ADDR_SIZE: return {16'd0, 16'(cfg.instruments)};
        ADDR_LIMIT_FLAGS: return staged_flags;
        ADDR_LIMIT_MAX_QUANTITY: return staged_max_quantity;
        ADDR_LIMIT_MAX_NOTIONAL_LO: return staged_max_notional_lo;
        ADDR_LIMIT_MAX_NOTIONAL_HI: return staged_max_notional_hi;
        ADDR_LIMIT_REFERENCE: return staged_reference;
        ADDR_LIMIT_COLLAR: return staged_collar;
        ADDR_LIMIT_LONG: return staged_long;
        ADDR_LIMIT_SHORT: return staged_short;
        ADDR_POSITION_LO: return position_lo;
        ADDR_POSITION_HI: return position_hi;
        ADDR_QUERY: return query_instrument;
        ADDR_QUERY_POSITION_LO: return query_row.position[31:0];
        ADDR_QUERY_POSITION_HI: return {16'd0, query_row.position[47:32]};
        ADDR_CREDIT_LO: return credit_lo;
        ADDR_CREDIT_HI: return credit_hi;
        ADDR_OPEN_NOTIONAL_LO: return open_notional[31:0];
        ADDR_OPEN_NOTIONAL_HI: return open_notional_hi;
        ADDR_REFILL: return refill_register;
        ADDR_BURST: return burst_register;
        ADDR_TOKENS: return 32'(tokens_at(cycle));
        default: return '0;
      endcase
    endfunction

    // A read of the low word latches the high word
    function void read(logic [11:0] address);
      if (address == ADDR_OPEN_NOTIONAL_LO) open_notional_hi = {4'd0, open_notional[59:32]};
    endfunction

    // Addresses whose value the model knows exactly at any idle moment
    function bit register_known(logic [11:0] address);
      if (address inside {ADDR_LIMIT_WRITE, ADDR_POSITION_LOAD, ADDR_RESET}) return 1'b0;
      return 1'b1;
    endfunction

    // Bucket at a cycle after the last issued event's next cycle
    function logic [63:0] tokens_at(longint when);
      logic [63:0] limit;
      logic [63:0] value;
      limit = {48'd0, burst} << TOKEN_FRAC_W;
      value = bucket_value;
      if (when > bucket_cycle) begin
        value = value + 64'(when - bucket_cycle) * {47'd0, refill};
        if (value > limit) value = limit;
      end
      return value;
    endfunction

    // Counters

    function void count(counter_e index, logic [63:0] amount, longint when);
      count_index.push_back(int'(index));
      count_amount.push_back(amount);
      count_cycle.push_back(when);
    endfunction

    function void land_counts();
      while (count_cycle.size() > 0 && count_cycle[0] <= cycle) begin
        counters[count_index[0]] += COUNTER_W'(count_amount[0]);
        void'(count_cycle.pop_front());
        void'(count_index.pop_front());
        void'(count_amount.pop_front());
      end
    endfunction

    // Events

    function void enter(event_model_t entry);
      int position;
      position = pending.size();
      for (int n = 0; n < pending.size(); n++) begin
        if (pending[n].handshake > entry.handshake ||
            (pending[n].handshake == entry.handshake && pending[n].source > entry.source)) begin
          position = n;
          break;
        end
      end
      pending.insert(position, entry);
    endfunction

    function event_model_t new_event(source_e source, longint handshake);
      event_model_t entry;
      entry.source = source;
      entry.handshake = handshake;
      entry.issue = -1;
      entry.origin = handshake;
      entry.serial = serial_count++;
      entry.instrument = '0;
      entry.request = '0;
      entry.ack = '0;
      entry.fill = '0;
      entry.command = '{op: CMD_LIMIT, instrument: '0, side: SIDE_BID, value: '0, limit: '0};
      return entry;
    endfunction

    function bit conversion_waiting();
      foreach (pending[n]) if (pending[n].source == SOURCE_CONVERT) return 1'b1;
      return 1'b0;
    endfunction

    // Issue at most one event in the current cycle
    function void issue();
      event_model_t entry;
      if (pending.size() == 0 || pending[0].handshake >= cycle) return;
      if (last_issue_cycle == cycle - 1 && pending[0].instrument == last_issue_instrument) return;
      entry = pending.pop_front();
      entry.issue = cycle;
      last_issue_cycle = cycle;
      last_issue_instrument = entry.instrument;
      pipeline.push_back(entry);
    endfunction

    // Open notional seen by a request issued in the given cycle
    function wide_t open_notional_seen(longint issue_cycle);
      wide_t seen;
      while (release_issue.size() > 0 && release_issue[0] <= issue_cycle - longint'(RELEASE_DELAY)) begin
        void'(release_issue.pop_front());
        void'(release_amount.pop_front());
      end
      seen = open_notional;
      foreach (release_issue[n]) seen += release_amount[n];
      return seen;
    endfunction

    function void release_side(longint issue_cycle, side_model_t previous, side_model_t updated);
      wide_t old_value;
      wide_t new_value;
      old_value = side_notional(previous);
      new_value = side_notional(updated);
      if (new_value > old_value) begin
        model_error($sformatf(
                    "an update raised the open notional from %0d to %0d", old_value, new_value));
        open_notional += new_value - old_value;
        return;
      end
      if (new_value == old_value) return;
      open_notional -= old_value - new_value;
      release_issue.push_back(issue_cycle);
      release_amount.push_back(old_value - new_value);
    endfunction

    // Bring the bucket to the issue cycle of the event being committed. The value goes through
    // a local, because Verilator 5.052 returned a wrong sum when the member was read inside the
    // call and assigned from it in one statement.
    function void bucket_advance(longint issue_cycle);
      logic [63:0] value;
      value = tokens_at(issue_cycle);
      bucket_value = value;
      bucket_cycle = issue_cycle;
    endfunction

    // Next-cycle bucket after an issue cycle, with the event's take
    function void bucket_next(bit take);
      logic [63:0] limit;
      logic [63:0] value;
      limit = {48'd0, burst} << TOKEN_FRAC_W;
      value = bucket_value + {47'd0, refill};
      if (take) value = value - TOKEN_ONE;
      if (value > limit) value = limit;
      bucket_value = value;
      bucket_cycle++;
    endfunction

    // Commit of one event in issue order
    function void commit(event_model_t entry);
      longint land;
      land = entry.issue + longint'(STAGE_WRITE);
      bucket_advance(entry.issue);
      case (entry.source)
        SOURCE_REQUEST: commit_request(entry, land);
        SOURCE_ACK: begin
          commit_ack(entry, land);
          bucket_next(1'b0);
        end
        SOURCE_FILL: begin
          commit_fill(entry, land);
          bucket_next(1'b0);
        end
        SOURCE_COMMAND: commit_command(entry, land);
        default: begin
          commit_conversion(entry, land);
          bucket_next(1'b0);
        end
      endcase
    endfunction

    function reason_e request_reason(event_model_t entry, output logic [63:0] notional);
      req_t        request;
      row_model_t  row;
      side_model_t own;
      side_model_t other;
      limit_t      limit;
      bit          bid;
      longint      exposure;
      wide_t       credit_use;
      longint      lower;
      request  = entry.request;
      notional = 0;
      if (request.kind == REQ_NONE || request.slot != {request.instrument, request.side} ||
          int'(request.instrument) >= int'(cfg.instruments)) begin
        return REASON_MALFORMED;
      end
      row   = rows[request.instrument];
      own   = row.sides[request.side];
      other = row.sides[!request.side];
      limit = limits[request.instrument];
      bid   = request.side == SIDE_BID;
      if (own.flight != FLIGHT_NONE) return REASON_IN_FLIGHT;
      if (request.kind == REQ_CANCEL) return REASON_NONE;
      if (request.kind == REQ_NEW && own.live) return REASON_LIVE;
      if (kill_seen) return REASON_KILL;
      if (!limit.enabled) return REASON_DISABLED;
      if (request.quantity == 0 || request.quantity > limit.max_quantity) return REASON_QUANTITY;
      lower = longint'(limit.reference) - longint'(limit.collar);
      if (request.price == 0 ||
          (bid && longint'(request.price) > longint'(limit.reference) + longint'(limit.collar)) ||
          (!bid && longint'(request.price) < lower)) begin
        return REASON_PRICE;
      end
      notional = product(request.price, request.quantity);
      if (notional > 64'(limit.max_notional) || notional >= (64'd1 << NOTIONAL_W)) begin
        return REASON_NOTIONAL;
      end
      if (limit.self_cross) begin
        if (bid && ((other.live && request.price >= other.live_price) ||
                    (other.flight inside {FLIGHT_NEW, FLIGHT_REPLACE} &&
                     request.price >= other.flight_price))) begin
          return REASON_SELF_CROSS;
        end
        if (!bid && ((other.live && request.price <= other.live_price) ||
                     (other.flight inside {FLIGHT_NEW, FLIGHT_REPLACE} &&
                      request.price <= other.flight_price))) begin
          return REASON_SELF_CROSS;
        end
      end
      if (bid) begin
        exposure = longint'(row.position) + longint'(own.open_quantity) + longint'(request.quantity);
        if (exposure > longint'(limit.long_limit)) return REASON_LONG;
      end else begin
        exposure = longint'(own.open_quantity) + longint'(request.quantity) - longint'(row.position);
        if (exposure > longint'(limit.short_limit)) return REASON_SHORT;
      end
      credit_use = open_notional_seen(entry.issue) + wide_t'(notional);
      if (credit_use > wide_t'(credit_limit)) return REASON_CREDIT;
      if (bucket_value < TOKEN_ONE) return REASON_RATE;
      return REASON_NONE;
    endfunction

    function void commit_request(event_model_t entry, longint land);
      req_t               request;
      reason_e            reason;
      logic        [63:0] notional;
      side_model_t        side;
      bit                 take;
      request = entry.request;
      reason = request_reason(entry, notional);
      take = 1'b0;
      if (reason == REASON_NONE) begin
        side = rows[request.instrument].sides[request.side];
        if (request.kind == REQ_CANCEL) begin
          side.flight = FLIGHT_CANCEL;
          count(COUNT_PASSED_CANCEL, 1, land);
        end else begin
          side.open_quantity += OPEN_W'(request.quantity);
          side.flight = request.kind == REQ_NEW ? FLIGHT_NEW : FLIGHT_REPLACE;
          side.flight_price = request.price;
          open_notional += wide_t'(notional);
          take = 1'b1;
          count(request.kind == REQ_NEW ? COUNT_PASSED_NEW : COUNT_PASSED_REPLACE, 1, land);
        end
        rows[request.instrument].sides[request.side] = side;
        push_beat(STREAM_REQUEST, PAYLOAD_W'(request), entry, land, 1'b0);
        requests_forwarded++;
      end else begin
        count(counter_e'(COUNT_REJECTS + int'(reason) - 1), 1, land);
        push_beat(STREAM_ACK, PAYLOAD_W'(reject_of(request, reason)), entry, land, 1'b1);
        requests_rejected++;
      end
      bucket_next(take);
      decide(entry, reason == REASON_NONE, reason);
    endfunction

    function void commit_ack(event_model_t entry, longint land);
      ack_t        ack;
      side_model_t previous;
      side_model_t side;
      ack = entry.ack;
      count(COUNT_ACKS, 1, land);
      push_beat(STREAM_ACK, PAYLOAD_W'(ack), entry, land, 1'b0);
      if (ack.slot != {ack.instrument, ack.side} || int'(ack.instrument) >= int'(cfg.instruments)) begin
        count(COUNT_ACK_MALFORMED, 1, land);
        decide(entry, 1'b1, REASON_MALFORMED);
        return;
      end
      previous = rows[ack.instrument].sides[ack.side];
      side = previous;
      if (side.flight == FLIGHT_NONE) begin
        count(COUNT_ACK_IDLE, 1, land);
        decide(entry, 1'b1, REASON_NONE);
        return;
      end
      case (ack.status)
        ACK_ACCEPTED: begin
          case (side.flight)
            FLIGHT_NEW: begin
              side.live = 1'b1;
              side.live_quantity = QTY_W'(side.open_quantity);
              side.live_price = side.flight_price;
            end
            FLIGHT_REPLACE: begin
              side.live = 1'b1;
              side.live_quantity = QTY_W'(side.open_quantity - OPEN_W'(side.live_quantity));
              side.open_quantity = OPEN_W'(side.live_quantity);
              side.live_price = side.flight_price;
            end
            default: side = cleared_side(side);
          endcase
        end
        ACK_REJECT_UNKNOWN: begin
          if (side.flight == FLIGHT_NEW) side.open_quantity = OPEN_W'(side.live_quantity);
          else side = cleared_side(side);
        end
        default: side.open_quantity = OPEN_W'(side.live_quantity);
      endcase
      side.flight = FLIGHT_NONE;
      rows[ack.instrument].sides[ack.side] = side;
      release_side(entry.issue, previous, side);
      decide(entry, 1'b1, REASON_NONE);
    endfunction

    // An order that the exchange ended: prices are kept, as only the quantities count
    function side_model_t cleared_side(side_model_t side);
      side.live = 1'b0;
      side.live_quantity = '0;
      side.open_quantity = '0;
      return side;
    endfunction

    function void commit_fill(event_model_t entry, longint land);
      fill_t                    fill;
      side_model_t              previous;
      side_model_t              side;
      logic        [OPEN_W-1:0] amount;
      logic        [OPEN_W-1:0] taken;
      fill = entry.fill;
      count(COUNT_FILLS, 1, land);
      push_beat(STREAM_FILL, PAYLOAD_W'(fill), entry, land, 1'b0);
      if (int'(fill.instrument) >= int'(cfg.instruments)) begin
        count(COUNT_FILL_MALFORMED, 1, land);
        decide(entry, 1'b1, REASON_MALFORMED);
        return;
      end
      previous = rows[fill.instrument].sides[fill.side];
      side = previous;
      amount = OPEN_W'(fill.quantity);
      if (fill.quantity < 0) amount = OPEN_W'(-longint'(fill.quantity));
      side.live_quantity = QTY_W'(clamp_subtract(OPEN_W'(side.live_quantity), amount));
      side.open_quantity = clamp_subtract(side.open_quantity, amount);
      taken = previous.open_quantity - side.open_quantity;
      if (amount > taken) count(COUNT_UNMATCHED, 64'(amount - taken), land);
      rows[fill.instrument].sides[fill.side] = side;
      rows[fill.instrument].position =
          saturate_position(longint'(rows[fill.instrument].position) + longint'(fill.quantity));
      release_side(entry.issue, previous, side);
      decide(entry, 1'b1, REASON_NONE);
    endfunction

    function void commit_conversion(event_model_t entry, longint land);
      req_t        request;
      side_model_t previous;
      side_model_t side;
      request = entry.request;
      previous = rows[request.instrument].sides[request.side];
      side = previous;
      side.open_quantity = OPEN_W'(side.live_quantity);
      side.flight = FLIGHT_NONE;
      rows[request.instrument].sides[request.side] = side;
      release_side(entry.issue, previous, side);
      count(counter_e'(COUNT_REJECTS + int'(REASON_KILL) - 1), 1, land);
      push_beat(STREAM_ACK, PAYLOAD_W'(reject_of(request, REASON_KILL)), entry, land, 1'b1);
      decide(entry, 1'b0, REASON_KILL);
    endfunction

    function void commit_command(event_model_t entry, longint land);
      command_t    command;
      side_model_t previous;
      row_model_t  blank;
      command = entry.command;
      blank   = empty_row();
      case (command.op)
        CMD_LIMIT: limits[command.instrument] = command.limit;
        CMD_POSITION: rows[command.instrument].position = command.value[POS_W-1:0];
        CMD_RESET: begin
          previous = rows[command.instrument].sides[command.side];
          rows[command.instrument].sides[command.side] = blank.sides[0];
          release_side(entry.issue, previous, rows[command.instrument].sides[command.side]);
        end
        CMD_QUERY: begin
          query_row  = rows[command.instrument];
          query_done = 1'b1;
        end
        CMD_CREDIT: credit_limit = command.value[OPEN_NOTIONAL_W-1:0];
        default: ;
      endcase

      // Bucket commands act on the next cycle's value
      if (command.op == CMD_TOKENS) begin
        bucket_value = {32'd0, command.value[TOKEN_W-1:0]};
        bucket_cycle++;
      end else begin
        bucket_next(1'b0);
      end
      if (command.op == CMD_REFILL) refill = command.value[REFILL_W-1:0];
      if (command.op == CMD_BURST) burst = command.value[BURST_W-1:0];
      decide(entry, 1'b1, REASON_NONE);
    endfunction

    function void decide(event_model_t entry, bit passed, reason_e reason);
      last_decision = '{
          source: entry.source,
          serial: entry.serial,
          passed: passed,
          reason: reason,
          issue: entry.issue
      };
      if (keep_decisions) decisions.push_back(last_decision);
    endfunction

    function void push_beat(stream_e stream, logic [PAYLOAD_W-1:0] data, event_model_t entry,
                            longint land, bit reject);
      fifo[stream].push_back('{data: data, available: land + 1, origin: entry.origin,
                             serial: entry.serial, reject: reject});
      if (reject && entry.source == SOURCE_REQUEST) begin
        request_credits--;
      end
    endfunction

    // Output stages in the current cycle
    function void outputs(inputs_t in);
      bit    leave[STREAMS];
      beat_t head;
      req_t  request;
      for (int s = 0; s < STREAMS; s++) begin
        leave[s] = out_valid[s] && in.ready[s];
        if (leave[s]) begin
          if (s == STREAM_REQUEST) begin
            request_credits--;
            ack_credits--;
          end else if (s == STREAM_ACK) begin
            ack_credits--;
          end else begin
            fill_credits--;
          end
          out_valid[s] = 1'b0;
        end
      end

      // Request head: convert under kill, else load
      if (fifo[STREAM_REQUEST].size() > 0 && fifo[STREAM_REQUEST][0].available <= cycle) begin
        head = fifo[STREAM_REQUEST][0];
        request = req_t'(head.data);
        if (kill_seen && request.kind != REQ_CANCEL) begin
          if (conversion_free) begin
            convert(head);
            void'(fifo[STREAM_REQUEST].pop_front());
          end
        end else if (!out_valid[STREAM_REQUEST]) begin
          load(STREAM_REQUEST);
        end
      end

      for (int s = STREAM_ACK; s < STREAMS; s++) begin
        if (fifo[s].size() > 0 && fifo[s][0].available <= cycle && !out_valid[s])
          load(stream_e'(s));
      end
    endfunction

    function void load(stream_e stream);
      beat_t beat;
      beat = fifo[stream].pop_front();
      out_valid[stream] = 1'b1;
      out_beat[stream] = beat;
      expected[stream].push_back(beat);
    endfunction

    function void convert(beat_t head);
      event_model_t entry;
      entry = new_event(SOURCE_CONVERT, cycle);
      entry.request = req_t'(head.data);
      entry.instrument = entry.request.instrument;
      entry.origin = head.origin;
      entry.serial = head.serial;
      enter(entry);
      request_credits--;
      conversions++;
    endfunction

    // One clock cycle: the issue, the commit of the event issued four cycles earlier, the
    // output stages and the handshakes, in the order that keeps every rule of the cycle
    function void step(longint now, inputs_t in);
      event_model_t entry;
      cycle = now;
      kill_seen = kill_input_before || kill_register_before;
      land_counts();

      // Enter the command taken in the cycle before its response
      if (in.response) begin
        if (command_waiting.size() > 0) begin
          if (in.response_code == RESP_OKAY) begin
            command_taken(command_address[0], command_data[0]);
            entry = new_event(SOURCE_COMMAND, now - 1);
            entry.command = command_waiting[0];
            entry.instrument = entry.command.instrument;
            enter(entry);
          end
          void'(command_waiting.pop_front());
          void'(command_address.pop_front());
          void'(command_data.pop_front());
        end
      end

      // Issue, then commit the event issued STAGE_COMMIT_B cycles earlier. The conversion
      // buffer counts as free only when it was empty at the start of the cycle.
      conversion_free = !conversion_waiting();
      issue();
      while (pipeline.size() > 0 && pipeline[0].issue <= now - longint'(STAGE_COMMIT_B)) begin
        commit(pipeline.pop_front());
      end

      outputs(in);

      // Handshakes of this cycle, pending from the next
      if (in.ack_taken) begin
        entry = new_event(SOURCE_ACK, now);
        entry.ack = in.ack;
        entry.instrument = in.ack.instrument;
        enter(entry);
        ack_credits++;
      end
      if (in.fill_taken) begin
        entry = new_event(SOURCE_FILL, now);
        entry.fill = in.fill;
        entry.instrument = in.fill.instrument;
        enter(entry);
        fill_credits++;
      end
      if (in.req_taken) begin
        entry = new_event(SOURCE_REQUEST, now);
        entry.request = in.req;
        entry.instrument = in.req.instrument;
        enter(entry);
        request_credits++;
        ack_credits++;
        requests_taken++;
      end
      if (request_credits > int'(cfg.request_depth)) begin
        model_error($sformatf(
                    "%0d requests held in the gate, more than the request FIFO depth %0d",
                    request_credits,
                    cfg.request_depth
                    ));
      end
      if (ack_credits > int'(cfg.request_depth + cfg.ack_depth)) begin
        model_error($sformatf(
                    "%0d ack entries held in the gate, more than the ack FIFO capacity", ack_credits
                    ));
      end
      if (fill_credits > int'(cfg.fill_depth)) begin
        model_error($sformatf(
                    "%0d fills held in the gate, more than the fill FIFO depth", fill_credits));
      end

      // Keep this cycle's kill for the next cycle's kill_seen, then take the write, whose kill
      // bit reaches the register in the next cycle
      kill_input_before = in.kill;
      kill_register_before = kill_register;
      if (in.write_taken) write(in.write_address, in.write_data);
    endfunction

    // Nothing pending, in the pipeline or in an output stage
    function bit idle();
      if (pending.size() > 0 || pipeline.size() > 0 || command_waiting.size() > 0) return 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        if (fifo[s].size() > 0 || out_valid[s]) return 1'b0;
      end
      return count_cycle.size() == 0;
    endfunction

    function row_model_t row(int unsigned instrument);
      return rows[instrument];
    endfunction

  endclass

endpackage
