// Order-entry reference model

// The record helpers read a few fields of wider words, and the log class shares the file
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off DECLFILENAME */

package tmq_oe_model_pkg;

  typedef bit [7:0] message_t[$];

  // Log shared by the model and the testbench
  class tmq_oe_log;
    static int unsigned errors = 0;
    static longint      cycle = -1;
    static int unsigned shown_limit = 200;

    static function void fail(string message);
      errors++;
      if (errors <= shown_limit) $display("[%0d] ERROR %s", cycle, message);
      else if (errors == shown_limit + 1) $display("[%0d] ERROR further errors not shown", cycle);
    endfunction

    static function void note(string message);
      $display("[%0d] %s", cycle, message);
    endfunction
  endclass

  // Sizes of the block under test
  typedef struct {
    int unsigned instruments;
    int unsigned sessions;
    int unsigned queue_depth;
    int unsigned report_depth;
    int unsigned verdict_depth;
  } sizes_t;

  localparam int unsigned SLOTS = 2048;
  localparam int unsigned MAX_SESSIONS = 4;

  // Request kinds and in-flight kinds
  localparam int KIND_NONE = 0;
  localparam int KIND_NEW = 1;
  localparam int KIND_REPLACE = 2;
  localparam int KIND_CANCEL = 3;

  // Ack status and the block's reasons
  localparam int STATUS_ACCEPTED = 0;
  localparam int STATUS_UNKNOWN = 1;
  localparam int STATUS_REJECTED = 2;
  localparam int REASON_MALFORMED = 33;
  localparam int REASON_IN_FLIGHT = 34;
  localparam int REASON_LIVE = 35;
  localparam int REASON_DISABLED = 36;
  localparam int REASON_SESSION_DOWN = 37;
  localparam int REASON_SESSION_LOST = 38;

  // Message types
  localparam int MSG_NEW = 'h01;
  localparam int MSG_REPLACE = 'h02;
  localparam int MSG_CANCEL = 'h03;
  localparam int MSG_HEARTBEAT = 'h04;
  localparam int MSG_ACCEPTED = 'h11;
  localparam int MSG_REPLACED = 'h12;
  localparam int MSG_CANCELED = 'h13;
  localparam int MSG_REJECTED = 'h14;
  localparam int MSG_EXECUTED = 'h15;

  // Counters
  localparam int COUNTERS = 33;
  localparam int COUNT_SPEC_COMMITTED = 6;
  localparam int COUNT_SPEC_REJECTED = 7;
  localparam int COUNT_SPEC_LATE = 8;
  localparam int COUNT_VERDICT_MISMATCH = 9;
  localparam int COUNT_REJECTS = 10;
  localparam int COUNT_UNMATCHED = 16;
  localparam int COUNT_EXCHANGE_CANCELS = 17;
  localparam int COUNT_HEARTBEATS_IN = 18;
  localparam int COUNT_HEARTBEATS_OUT = 19;
  localparam int COUNT_SW_OUT = 21;

  // Interrupt causes
  localparam int IRQ_UNMATCHED = 5;
  localparam int IRQ_VERDICT_MISMATCH = 6;

  // Verdict and message states of a request
  localparam int VERDICT_NONE = 0;
  localparam int VERDICT_WAIT = 1;
  localparam int VERDICT_PASS = 2;
  localparam int VERDICT_REJECT = 3;
  localparam int MESSAGE_NONE = 0;
  localparam int MESSAGE_QUEUED = 1;
  localparam int MESSAGE_COMMITTED = 2;
  localparam int MESSAGE_REMOVED = 3;

  // Cycles around a queue write in which the design may take either of two orders
  localparam longint QUEUE_WINDOW = 16;

  // Record fields

  function automatic int request_kind(logic [127:0] request);
    return int'(request[127:126]);
  endfunction

  function automatic int request_side(logic [127:0] request);
    return int'(request[125]);
  endfunction

  function automatic int request_slot(logic [127:0] request);
    return int'(request[124:114]);
  endfunction

  function automatic int request_instrument(logic [127:0] request);
    return int'(request[113:104]);
  endfunction

  function automatic logic [127:0] make_request(int kind, int instrument, int side,
                                                logic [31:0] price, logic [31:0] quantity,
                                                logic [23:0] sequence_number = '0);
    logic [127:0] request;
    request = '0;
    request[127:126] = 2'(kind);
    request[125] = 1'(side);
    request[124:114] = 11'(2 * instrument + side);
    request[113:104] = 10'(instrument);
    request[87:64] = sequence_number;
    request[63:32] = price;
    request[31:0] = quantity;
    return request;
  endfunction

  function automatic logic [63:0] make_ack(logic [127:0] request, int status, int reason);
    logic [63:0] ack;
    ack = '0;
    ack[31:21] = request[124:114];
    ack[20:11] = request[113:104];
    ack[10] = request[125];
    ack[9:8] = 2'(status);
    ack[7:0] = 8'(reason);
    return ack;
  endfunction

  function automatic logic [63:0] make_fill(int instrument, int side, logic [31:0] quantity);
    logic [63:0] fill;
    fill = '0;
    fill[42:33] = 10'(instrument);
    fill[32] = 1'(side);
    fill[31:0] = side == 0 ? quantity : -quantity;
    return fill;
  endfunction

  function automatic int ack_slot(logic [63:0] ack);
    return int'(ack[31:21]);
  endfunction

  function automatic int fill_slot(logic [63:0] fill);
    return 2 * int'(fill[42:33]) + int'(fill[32]);
  endfunction

  function automatic logic [15:0] make_verdict(int slot, bit pass);
    return {4'd0, pass, 11'(slot)};
  endfunction

  function automatic logic [31:0] make_token(int slot, int unsigned count);
    return {11'(slot), 21'(count)};
  endfunction

  // Little-endian fields of a message
  function automatic logic [31:0] field32(message_t message, int offset);
    if (message.size() < offset + 4) return '0;
    return {message[offset+3], message[offset+2], message[offset+1], message[offset]};
  endfunction

  function automatic void put32(ref message_t message, input int offset, input logic [31:0] value);
    for (int k = 0; k < 4; k++) message[offset+k] = value[8*k+:8];
  endfunction

  function automatic message_t blank_message(int length, int kind);
    message_t message;
    for (int k = 0; k < length; k++) message.push_back(8'h00);
    message[0] = 8'(length);
    message[1] = 8'(length >> 8);
    message[2] = 8'(kind);
    return message;
  endfunction

  function automatic int message_length(message_t message);
    if (message.size() < 2) return 0;
    return int'({message[1], message[0]});
  endfunction

  function automatic int message_type(message_t message);
    if (message.size() < 3) return -1;
    return int'(message[2]);
  endfunction

  function automatic string message_text(message_t message);
    string text;
    text = $sformatf("type 0x%02h length %0d", message_type(message), message_length(message));
    case (message_type(message))
      MSG_NEW:
      text = $sformatf(
          "NEW side %0d token 0x%08h security %0d price %0d quantity %0d",
          message[3],
          field32(
              message, 4
          ),
          field32(
              message, 8
          ),
          field32(
              message, 12
          ),
          field32(
              message, 16
          )
      );
      MSG_REPLACE:
      text = $sformatf(
          "REPLACE token 0x%08h new 0x%08h price %0d quantity %0d",
          field32(
              message, 4
          ),
          field32(
              message, 8
          ),
          field32(
              message, 12
          ),
          field32(
              message, 16
          )
      );
      MSG_CANCEL: text = $sformatf("CANCEL token 0x%08h", field32(message, 4));
      MSG_ACCEPTED: text = $sformatf("ACCEPTED token 0x%08h", field32(message, 4));
      MSG_REPLACED:
      text = $sformatf("REPLACED 0x%08h new 0x%08h", field32(message, 4), field32(message, 8));
      MSG_CANCELED: text = $sformatf("CANCELED token 0x%08h", field32(message, 4));
      MSG_REJECTED:
      text = $sformatf("REJECTED token 0x%08h reason %0d", field32(message, 4), message[3]);
      MSG_EXECUTED:
      text = $sformatf(
          "EXECUTED token 0x%08h quantity %0d price %0d leaves %0d",
          field32(
              message, 4
          ),
          field32(
              message, 8
          ),
          field32(
              message, 12
          ),
          field32(
              message, 16
          )
      );
      MSG_HEARTBEAT: text = "HEARTBEAT";
      default: ;
    endcase
    return text;
  endfunction

  function automatic string report_text(bit fill, logic [63:0] data);
    if (fill) begin
      return $sformatf("fill instrument %0d side %0d quantity %0d", data[42:33], data[32],
                       $signed(data[31:0]));
    end
    return $sformatf("ack slot %0d instrument %0d side %0d status %0d reason %0d", data[31:21],
                     data[20:11], data[10], data[9:8], data[7:0]);
  endfunction

  // One side of the order table
  typedef struct {
    bit          live;
    int unsigned live_count;
    int unsigned next_count;
    int          flight;
    int unsigned flight_count;
    int          flight_request;
    // Counts that a request rejected near its queue write may or may not have taken
    int unsigned slack;
  } side_t;

  // A request taken at the port
  typedef struct {
    longint       cycle;
    logic [127:0] data;
    int           kind;
    int           slot;
    int           instrument;
    int           side;
    int           session;
    int           verdict;
    longint       verdict_cycle;
    int           message;
    message_t     bytes;
    int unsigned  slack;
    bit           queued_count;
    int           reports;
  } request_t;

  // A report the block must send, in its slot's order
  typedef struct {
    logic [63:0] data;
    logic [63:0] alternative;
    bit          has_alternative;
    bit          fill;
    bit          self_made;
    int          request;
    longint      origin;
  } expected_t;

  // A report seen at the ports
  typedef struct {
    logic [63:0] data;
    bit          fill;
    longint      cycle;
  } observed_t;

  // A queued outbound message: an order message (request index) or a software message (-1)
  typedef struct {
    int       request;
    message_t bytes;
  } queued_t;

  // A frame taken on the MAC transmit port
  typedef struct {
    logic [7:0] bytes[$];
    bit         abort;
    longint     first_cycle;
    longint     last_offer_cycle;
    longint     end_cycle;
  } frame_t;

  // Fields of a frame's IPv4 and TCP headers
  typedef struct {
    bit          tcp;
    int          local_port;
    int          peer_port;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [7:0]  flags;
    int          window;
    int          payload_offset;
    int          payload_length;
  } segment_t;

  function automatic logic [15:0] be16(logic [7:0] bytes[$], int offset);
    if (bytes.size() < offset + 2) return '0;
    return {bytes[offset], bytes[offset+1]};
  endfunction

  function automatic logic [31:0] be32(logic [7:0] bytes[$], int offset);
    if (bytes.size() < offset + 4) return '0;
    return {bytes[offset], bytes[offset+1], bytes[offset+2], bytes[offset+3]};
  endfunction

  function automatic segment_t parse_segment(logic [7:0] bytes[$]);
    segment_t segment;
    int       total;
    int       header;
    segment = '{default: 0};
    if (bytes.size() < 54 || be16(bytes, 12) != 16'h0800 || bytes[23] != 8'd6) return segment;
    total = int'(be16(bytes, 16));
    header = 4 * int'(bytes[46][7:4]);
    segment.tcp = 1'b1;
    segment.local_port = int'(be16(bytes, 34));
    segment.peer_port = int'(be16(bytes, 36));
    segment.seq = be32(bytes, 38);
    segment.ack = be32(bytes, 42);
    segment.flags = bytes[47];
    segment.window = int'(be16(bytes, 48));
    segment.payload_offset = 34 + header;
    segment.payload_length = total - 20 - header;
    if (segment.payload_length < 0) segment.payload_length = 0;
    return segment;
  endfunction

  localparam logic [7:0] TCP_SYN = 8'h02;
  localparam logic [7:0] TCP_RST = 8'h04;

  class tmq_oe_model;
    sizes_t                   sizes;

    // Instrument table and order table
    bit                       enabled            [            ];
    int                       session_of         [            ];
    logic        [31:0]       security           [            ];
    side_t                    sides              [       SLOTS];

    // Requests in port order, and those waiting for their verdicts in verdict order
    request_t                 requests           [           $];
    int                       verdict_queue      [           $];
    int                       open_requests      [       SLOTS];
    longint                   quiet_after        [       SLOTS];

    // Reports by slot
    expected_t                expected           [       SLOTS] [$];
    observed_t                observed           [       SLOTS] [$];

    // Sessions
    bit                       orders_open        [MAX_SESSIONS];
    longint                   open_changed       [MAX_SESSIONS];
    logic        [31:0]       iss                [MAX_SESSIONS];
    bit                       connected          [MAX_SESSIONS];
    queued_t                  pending            [MAX_SESSIONS] [$];
    message_t                 committed          [MAX_SESSIONS] [$];
    logic        [7:0]        stream             [MAX_SESSIONS] [$];
    longint                   cut_cycle          [MAX_SESSIONS];
    int unsigned              heartbeats_out     [MAX_SESSIONS];

    // Global state
    bit                       initialized;
    bit                       verdicts_on;
    bit                       speculation_on;
    logic        [31:0]       counters           [    COUNTERS];
    logic        [7:0]        irq_status;
    logic        [31:0]       unmatched_info;
    logic        [31:0]       unmatched_token;
    longint                   reports_checked;
    longint                   messages_checked;
    int                       last_reason;

    // Latency of the last matched report, from its origin
    longint                   last_latency;

    function new(sizes_t configuration);
      sizes = configuration;
      enabled = new[sizes.instruments];
      session_of = new[sizes.instruments];
      security = new[sizes.instruments];
      reset();
    endfunction

    function void fail(string message);
      tmq_oe_log::fail(message);
    endfunction

    // Block reset: the tables are swept and every session is closed
    function void reset();
      for (int n = 0; n < int'(sizes.instruments); n++) begin
        enabled[n] = 1'b0;
        session_of[n] = 0;
        security[n] = '0;
      end
      for (int n = 0; n < int'(SLOTS); n++) begin
        sides[n] = '{default: 0};
        sides[n].flight_request = -1;
        open_requests[n] = 0;
        quiet_after[n] = 0;
        expected[n].delete();
        observed[n].delete();
      end
      for (int s = 0; s < int'(MAX_SESSIONS); s++) begin
        orders_open[s] = 1'b0;
        open_changed[s] = -1000;
        iss[s] = '0;
        connected[s] = 1'b0;
        pending[s].delete();
        cut_cycle[s] = -1;
      end
      requests.delete();
      verdict_queue.delete();
      initialized = 1'b0;
      verdicts_on = 1'b0;
      speculation_on = 1'b0;
      clear_counters();
      irq_status = '0;
      unmatched_info = '0;
      unmatched_token = '0;
      last_reason = -1;
    endfunction

    // Streams and totals survive a reset, so that a test can compare them with the exchange
    function void forget_streams();
      for (int s = 0; s < int'(MAX_SESSIONS); s++) begin
        committed[s].delete();
        stream[s].delete();
        heartbeats_out[s] = 0;
      end
      reports_checked = 0;
      messages_checked = 0;
    endfunction

    function void clear_counters();
      for (int n = 0; n < COUNTERS; n++) counters[n] = '0;
    endfunction

    function void count(int index);
      counters[index] = counters[index] + 32'd1;
    endfunction

    // Registers

    // CONTROL: a change of the verdict enable is refused while a request waits for its verdict
    function bit control_write(logic [31:0] data);
      if (data[0] != verdicts_on && verdict_queue.size() > 0) return 1'b1;
      verdicts_on = data[0];
      speculation_on = data[1];
      if (data[2]) clear_counters();
      return 1'b0;
    endfunction

    // INSTR_WRITE of a staged record, applied when its response comes
    function bit instrument_write(int index, logic [31:0] flags, logic [31:0] security_id);
      bit     only_enable;
      side_t  bid;
      side_t  ask;
      if (!initialized || index >= int'(sizes.instruments)) return 1'b1;
      bid = sides[2*index];
      ask = sides[2*index+1];
      only_enable = session_of[index] == int'(flags[5:4]) && security[index] == security_id;
      if (!only_enable && (bid.live || ask.live || bid.flight != KIND_NONE ||
                           ask.flight != KIND_NONE)) begin
        return 1'b1;
      end
      enabled[index] = flags[0];
      session_of[index] = int'(flags[5:4]);
      security[index] = security_id;
      return 1'b0;
    endfunction

    function logic [31:0] register_value(logic [11:0] address);
      if (address >= 12'h200 && address < 12'h200 + 12'(4 * COUNTERS)) begin
        return counters[(address-12'h200)/4];
      end
      case (address)
        12'h060: return unmatched_info;
        12'h064: return unmatched_token;
        default: return '0;
      endcase
    endfunction

    // Sessions

    function void connect(int session, logic [31:0] initial_sequence);
      iss[session] = initial_sequence;
      connected[session] = 1'b1;
      stream[session].delete();
    endfunction

    function void orders_on(int session, longint cycle);
      orders_open[session] = 1'b1;
      open_changed[session] = cycle;
    endfunction

    // ORDERS_OFF: every order message not yet committed is removed and answered SESSION_DOWN
    function void orders_off(int session, longint cycle);
      orders_open[session] = 1'b0;
      open_changed[session] = cycle;
      cut_cycle[session] = cycle;
      flush(session, REASON_SESSION_DOWN, 1'b0, cycle);
    endfunction

    // End of a connection: flush with SESSION_LOST, then the sweep of the order table
    function void session_end(int session, longint cycle, bit exact_cut = 1'b1);
      side_t side;
      orders_open[session] = 1'b0;
      open_changed[session] = cycle;
      if (exact_cut) cut_cycle[session] = cycle;
      connected[session] = 1'b0;
      flush(session, REASON_SESSION_LOST, 1'b1, cycle);
      for (int n = 0; n < int'(sizes.instruments); n++) begin
        if (session_of[n] != session) continue;
        for (int k = 0; k < 2; k++) begin
          side = sides[2*n+k];
          if (side.flight != KIND_NONE) begin
            if (side.flight_request >= 0) begin
              reject(side.flight_request, REASON_SESSION_LOST, 1'b0, cycle);
            end
            side.flight = KIND_NONE;
            side.flight_request = -1;
          end
          side.live = 1'b0;
          sides[2*n+k] = side;
        end
      end
    endfunction

    function void flush(int session, int reason, bit drop_software, longint cut);
      queued_t kept[$];
      int      id;
      for (int k = 0; k < int'(pending[session].size()); k++) begin
        id = pending[session][k].request;
        if (id < 0) begin
          if (!drop_software) kept.push_back(pending[session][k]);
          continue;
        end
        requests[id].message = MESSAGE_REMOVED;
        clear_flight(id);
        reject(id, reason, requests[id].verdict == VERDICT_WAIT, requests[id].cycle);

        // A request taken near the cut, or after it while the flush waits for a frame, may instead
        // meet the closed session at its queue
        if (drop_software && requests[id].cycle >= cut - QUEUE_WINDOW) begin
          expected[requests[id].slot][$].alternative =
              make_ack(requests[id].data, STATUS_REJECTED, REASON_SESSION_DOWN);
          expected[requests[id].slot][$].has_alternative = 1'b1;
        end
        if (requests[id].cycle >= cut - QUEUE_WINDOW) add_slack(requests[id].slot, id);
      end
      pending[session] = kept;
    endfunction

    // Reports

    function void expect_report(int request, bit fill, logic [63:0] data, bit self_made,
                                longint origin);
      expected_t entry;
      int        slot;
      slot = fill ? fill_slot(data) : ack_slot(data);
      entry = '{data: data, alternative: data, has_alternative: 1'b0, fill: fill,
                self_made: self_made, request: request, origin: origin};
      expected[slot].push_back(entry);
      if (request >= 0) requests[request].reports++;

      // A report may have left before the model saw the answer that makes it
      if (!held(entry)) compare_slot(slot);
    endfunction

    // A reject of the block for a request, held while its verdict is unknown
    function void reject(int request, int reason, bit held, longint origin);
      expect_report(request, 1'b0, make_ack(requests[request].data, STATUS_REJECTED, reason), held,
                    origin);
      count(COUNT_REJECTS + reason - REASON_MALFORMED);
      last_reason = reason;
    endfunction

    function void finish_request(int id, longint cycle);
      int slot;
      slot = requests[id].slot;
      if (open_requests[slot] > 0) open_requests[slot]--;
      if (quiet_after[slot] < cycle) quiet_after[slot] = cycle;
    endfunction

    function bit held(expected_t entry);
      return entry.self_made && entry.request >= 0 && requests[entry.request].verdict == VERDICT_WAIT;
    endfunction

    // A report left the block: compare it in its slot's order
    function void report(bit fill, logic [63:0] data, longint cycle);
      int slot;
      slot = fill ? fill_slot(data) : ack_slot(data);
      observed[slot].push_back('{data: data, fill: fill, cycle: cycle});
      compare_slot(slot);
    endfunction

    function void compare_slot(int slot);
      expected_t want;
      observed_t got;
      while (observed[slot].size() > 0 && expected[slot].size() > 0) begin
        want = expected[slot][0];
        got  = observed[slot][0];
        if (held(want)) begin
          fail($sformatf(
               "slot %0d: %s left while the %s for request %0d waits for its verdict",
               slot,
               report_text(
                   got.fill, got.data
               ),
               report_text(
                   want.fill, want.data
               ),
               want.request
               ));
          void'(observed[slot].pop_front());
          continue;
        end
        void'(expected[slot].pop_front());
        void'(observed[slot].pop_front());
        reports_checked++;
        last_latency = got.cycle - want.origin;
        if (got.fill != want.fill ||
            (got.data !== want.data && !(want.has_alternative && got.data === want.alternative)))
        begin
          fail($sformatf("slot %0d: report differs\n  expected %s%s\n  observed %s", slot,
                         report_text(want.fill, want.data),
                         want.has_alternative ? {" or ", report_text(want.fill, want.alternative)} : "",
                         report_text(got.fill, got.data)));
        end
        if (want.request >= 0 && !want.fill) finish_request(want.request, got.cycle);
      end
    endfunction

    // Requests

    function bit session_open(int session);
      return orders_open[session];
    endfunction

    function void request(logic [127:0] data, longint cycle);
      request_t entry;
      int       id;
      side_t    side;
      bit       wait_verdict;
      int       instrument;

      entry.cycle = cycle;
      entry.data = data;
      entry.kind = request_kind(data);
      entry.slot = request_slot(data);
      entry.instrument = request_instrument(data);
      entry.side = request_side(data);
      entry.verdict = verdicts_on ? VERDICT_WAIT : VERDICT_NONE;
      entry.message = MESSAGE_NONE;
      id = requests.size();
      requests.push_back(entry);
      open_requests[entry.slot]++;
      if (verdicts_on) verdict_queue.push_back(id);
      wait_verdict = verdicts_on;
      instrument = entry.instrument;

      // Checks in priority
      if (entry.kind == KIND_NONE || entry.instrument >= int'(sizes.instruments) ||
          entry.slot != 2 * entry.instrument + entry.side) begin
        reject(id, REASON_MALFORMED, wait_verdict, cycle);
        return;
      end
      side = sides[entry.slot];
      requests[id].session = session_of[instrument];
      if (side.flight != KIND_NONE) begin
        reject(id, REASON_IN_FLIGHT, wait_verdict, cycle);
        return;
      end
      if (entry.kind == KIND_NEW && side.live) begin
        reject(id, REASON_LIVE, wait_verdict, cycle);
        return;
      end
      if (entry.kind != KIND_CANCEL && !enabled[instrument]) begin
        reject(id, REASON_DISABLED, wait_verdict, cycle);
        return;
      end
      if (entry.kind != KIND_NEW && !side.live) begin
        expect_report(id, 1'b0, make_ack(data, STATUS_UNKNOWN, 0), wait_verdict, cycle);
        last_reason = 0;
        return;
      end
      // A new or replace that fails only the session check still takes its count
      if (!session_open(requests[id].session)) begin
        if (entry.kind != KIND_CANCEL) begin
          side.next_count = (side.next_count + 1) % (1 << 21);
          sides[entry.slot] = side;
        end
        reject(id, REASON_SESSION_DOWN, wait_verdict, cycle);
        return;
      end
      if (cycle - open_changed[requests[id].session] < QUEUE_WINDOW) begin
        fail($sformatf(
             "test error: request %0d taken %0d cycles after session %0d opened",
             id,
             cycle - open_changed[requests[id].session],
             requests[id].session
             ));
      end

      // Passed: in flight, message queued
      requests[id].message = MESSAGE_QUEUED;
      requests[id].slack = side.slack;
      requests[id].queued_count = 1'b1;
      side.flight = entry.kind;
      side.flight_request = id;
      case (entry.kind)
        KIND_NEW: begin
          side.flight_count = side.next_count;
          side.next_count = (side.next_count + 1) % (1 << 21);
          requests[id].bytes = blank_message(24, MSG_NEW);
          requests[id].bytes[3] = 8'(entry.side);
          put32(requests[id].bytes, 4, make_token(entry.slot, side.flight_count));
          put32(requests[id].bytes, 8, security[instrument]);
          put32(requests[id].bytes, 12, data[63:32]);
          put32(requests[id].bytes, 16, data[31:0]);
        end
        KIND_REPLACE: begin
          side.flight_count = side.next_count;
          side.next_count = (side.next_count + 1) % (1 << 21);
          requests[id].bytes = blank_message(24, MSG_REPLACE);
          put32(requests[id].bytes, 4, make_token(entry.slot, side.live_count));
          put32(requests[id].bytes, 8, make_token(entry.slot, side.flight_count));
          put32(requests[id].bytes, 12, data[63:32]);
          put32(requests[id].bytes, 16, data[31:0]);
        end
        default: begin
          side.flight_count = side.live_count;
          requests[id].bytes = blank_message(8, MSG_CANCEL);
          put32(requests[id].bytes, 4, make_token(entry.slot, side.live_count));
          requests[id].slack = 0;
        end
      endcase
      sides[entry.slot] = side;
      pending[requests[id].session].push_back('{request: id, bytes: requests[id].bytes});
      last_reason = -1;
    endfunction

    // Take a request's side out of flight when its kind and count still match
    function void clear_flight(int id);
      side_t side;
      side = sides[requests[id].slot];
      if (side.flight_request == id) begin
        side.flight = KIND_NONE;
        side.flight_request = -1;
        sides[requests[id].slot] = side;
      end
    endfunction

    // Verdicts

    function void verdict(logic [15:0] data, longint cycle);
      int id;
      bit pass;
      if (verdict_queue.size() == 0) begin
        fail($sformatf("verdict 0x%04h taken while no request waits for one", data));
        return;
      end
      id = verdict_queue.pop_front();
      pass = data[11];
      if (int'(data[10:0]) != requests[id].slot) begin
        count(COUNT_VERDICT_MISMATCH);
        irq_status[IRQ_VERDICT_MISMATCH] = 1'b1;
        pass = 1'b0;
      end
      requests[id].verdict = pass ? VERDICT_PASS : VERDICT_REJECT;
      requests[id].verdict_cycle = cycle;
      if (pass) return;

      // Drop the held answers of the request
      drop_held(id);

      // Remove the message unless it is committed already
      if (requests[id].message == MESSAGE_QUEUED) begin
        remove_pending(id);
        requests[id].message = MESSAGE_REMOVED;
        clear_flight(id);
      end else if (requests[id].message == MESSAGE_COMMITTED) begin
        fail($sformatf("request %0d: reject verdict for a message already committed", id));
      end
      finish_request(id, cycle + 40);
    endfunction

    // A request taken just before a cut may meet the closed session at its queue write, before it
    // takes a count, or be queued and flushed with its count taken
    function void add_slack(int slot, int id);
      side_t side;
      side = sides[slot];
      if (requests[id].kind != KIND_CANCEL) side.slack++;
      sides[slot] = side;
    endfunction

    function void drop_held(int id);
      int        slot;
      expected_t kept[$];
      slot = requests[id].slot;
      for (int k = 0; k < int'(expected[slot].size()); k++) begin
        if (expected[slot][k].request == id && expected[slot][k].self_made) continue;
        kept.push_back(expected[slot][k]);
      end
      expected[slot] = kept;
      for (int n = 0; n < int'(SLOTS); n++) begin
        if (n == slot) continue;
        if (expected[n].size() == 0) continue;
        kept.delete();
        for (int k = 0; k < int'(expected[n].size()); k++) begin
          if (expected[n][k].request == id && expected[n][k].self_made) continue;
          kept.push_back(expected[n][k]);
        end
        expected[n] = kept;
      end
    endfunction

    function void remove_pending(int id);
      int session;
      session = requests[id].session;
      for (int k = 0; k < int'(pending[session].size()); k++) begin
        if (pending[session][k].request == id) begin
          pending[session].delete(k);
          return;
        end
      end
    endfunction

    // Outbound stream

    // Software message queued by SW_SEND
    function void software_message(int session, message_t bytes);
      pending[session].push_back('{request: -1, bytes: bytes});
    endfunction

    // Session of a local port, or -1; the testbench fills in the ports
    /* verilator lint_off UNDRIVEN */
    int local_port[MAX_SESSIONS];
    /* verilator lint_on UNDRIVEN */

    function int session_of_port(int port);
      for (int s = 0; s < int'(sizes.sessions); s++) if (local_port[s] == port) return s;
      return -1;
    endfunction

    // A frame taken on the transmit port: new data commits its messages in queue order
    function void frame(frame_t taken);
      segment_t    segment;
      int          session;
      longint      offset;
      int          length;
      message_t    messages[$];
      message_t    message;
      int          position;
      segment = parse_segment(taken.bytes);
      if (!segment.tcp) begin
        fail("transmit frame without an IPv4 TCP header");
        return;
      end
      session = session_of_port(segment.local_port);
      if (session < 0) begin
        fail($sformatf("transmit frame from local port %0d of no session", segment.local_port));
        return;
      end
      if ((segment.flags & (TCP_SYN | TCP_RST)) != 0 || segment.payload_length == 0) return;
      offset = longint'(32'(segment.seq - iss[session] - 32'd1));
      length = segment.payload_length;
      if (taken.bytes.size() < segment.payload_offset + length) begin
        fail($sformatf("session %0d: frame of %0d bytes shorter than its IP length",
                       session, taken.bytes.size()));
        return;
      end

      // Retransmitted bytes must equal the committed stream
      if (offset + longint'(length) <= longint'(stream[session].size())) begin
        for (int k = 0; k < length; k++) begin
          int at;
          at = int'(offset) + k;
          if (taken.bytes[segment.payload_offset+k] != stream[session][at]) begin
            fail($sformatf("session %0d: resent byte at offset %0d differs", session, at));
            break;
          end
        end
        return;
      end
      if (offset != longint'(stream[session].size())) begin
        fail($sformatf(
             "session %0d: new data at stream offset %0d, committed data ends at %0d",
             session,
             offset,
             stream[session].size()
             ));
        return;
      end

      // Messages of the segment
      position = segment.payload_offset;
      while (position < segment.payload_offset + length) begin
        message.delete();
        for (int k = 0; k < 2; k++) message.push_back(taken.bytes[position+k]);
        if (message_length(message) < 8 || position + message_length(message) >
            segment.payload_offset + length) begin
          fail($sformatf("session %0d: segment splits or holds a bad message (length %0d)",
                         session, message_length(message)));
          return;
        end
        message.delete();
        for (int k = 0; k < int'({taken.bytes[position+1], taken.bytes[position]}); k++) begin
          message.push_back(taken.bytes[position+k]);
        end
        messages.push_back(message);
        position += message.size();
      end

      if (taken.abort) begin
        aborted(session, taken, messages);
        return;
      end

      // A frame whose last beat was offered after a cut of its session must not commit
      if (cut_cycle[session] >= taken.first_cycle && taken.last_offer_cycle > cut_cycle[session] + 1)
      begin
        fail($sformatf(
             "session %0d: new-data frame with last beat offered in cycle %0d committed after the cut in cycle %0d",
             session,
             taken.last_offer_cycle,
             cut_cycle[session]
             ));
      end
      begin
        for (int k = 0; k < length; k++) stream[session].push_back(taken.bytes[segment.payload_offset+k]);
        foreach (messages[k]) commit(session, messages[k], taken);
      end
    endfunction

    // An aborted new-data frame: a speculative one carries one order message
    function void aborted(int session, frame_t taken, message_t messages[$]);
      int id;
      if (cut_cycle[session] >= taken.first_cycle - 2) return;
      id = messages.size() > 0 ? find_request(session, messages[0]) : -1;
      if (messages.size() != 1 || id < 0) begin
        fail($sformatf("session %0d: aborted frame with %0d messages and no cut of the session",
                       session, messages.size()));
        return;
      end
      if (requests[id].verdict == VERDICT_PASS && requests[id].verdict_cycle < taken.last_offer_cycle)
      begin
        fail($sformatf(
             "request %0d: frame aborted though its pass was taken in cycle %0d, before the last beat in %0d",
             id,
             requests[id].verdict_cycle,
             taken.last_offer_cycle
             ));
      end else if (requests[id].verdict == VERDICT_REJECT &&
                   requests[id].verdict_cycle < taken.last_offer_cycle) begin
        count(COUNT_SPEC_REJECTED);
      end else begin
        count(COUNT_SPEC_LATE);
      end
    endfunction

    // The request whose message matches, first among the session's pending or removed ones
    function int find_request(int session, message_t message);
      for (int k = 0; k < int'(pending[session].size()); k++) begin
        if (pending[session][k].request >= 0 &&
            same_message(pending[session][k].bytes, message, requests[pending[session][k].request].slack))
          return pending[session][k].request;
      end
      for (int id = int'(requests.size()) - 1; id >= 0 && id >= int'(requests.size()) - 4096; id--)
      begin
        if (requests[id].session == session && requests[id].queued_count &&
            same_message(requests[id].bytes, message, requests[id].slack))
          return id;
      end
      return -1;
    endfunction

    // Equal, but for a new token whose count may run ahead by the slack
    function bit same_message(message_t want, message_t got, int unsigned slack);
      int          offset;
      int unsigned difference;
      if (want.size() != got.size()) return 1'b0;
      offset = message_type(want) == MSG_NEW ? 4 : message_type(want) == MSG_REPLACE ? 8 : -1;
      foreach (want[k]) begin
        if (offset >= 0 && k >= offset && k < offset + 4) continue;
        if (want[k] !== got[k]) return 1'b0;
      end
      if (offset < 0) return 1'b1;
      if (field32(want, offset) >> 21 != field32(got, offset) >> 21) return 1'b0;
      difference = (field32(got, offset) - field32(want, offset)) & 32'h1F_FFFF;
      return difference <= slack;
    endfunction

    function void commit(int session, message_t message, frame_t taken);
      queued_t head;
      int      id;
      side_t   side;
      int      count_offset;
      committed[session].push_back(message);
      if (message_type(message) == MSG_HEARTBEAT && message_length(message) == 8) begin
        heartbeats_out[session]++;
        count(COUNT_HEARTBEATS_OUT);
        return;
      end
      messages_checked++;
      if (pending[session].size() == 0) begin
        fail($sformatf("session %0d: committed %s, the model has nothing queued", session,
                       message_text(message)));
        return;
      end
      head = pending[session][0];
      id = head.request;
      if (id < 0) begin
        if (head.bytes != message) begin
          fail($sformatf("session %0d: committed %s, expected the software message %s", session,
                         message_text(message), message_text(head.bytes)));
        end
        void'(pending[session].pop_front());
        count(COUNT_SW_OUT);
        return;
      end
      if (!same_message(head.bytes, message, requests[id].slack)) begin
        fail($sformatf("session %0d: committed %s\n  expected %s (request %0d)", session,
                       message_text(message), message_text(head.bytes), id));
        id = find_request(session, message);
        if (id < 0) return;
        remove_pending(id);
      end else begin
        void'(pending[session].pop_front());
      end
      if (requests[id].verdict == VERDICT_WAIT || requests[id].verdict == VERDICT_REJECT) begin
        fail($sformatf("request %0d: message committed with its verdict %s", id,
                       requests[id].verdict == VERDICT_WAIT ? "unknown" : "a reject"));
      end else if (requests[id].verdict == VERDICT_PASS &&
                   requests[id].verdict_cycle >= taken.last_offer_cycle) begin
        fail($sformatf(
             "request %0d: committed by a pass taken in cycle %0d, not before the last beat in %0d",
             id,
             requests[id].verdict_cycle,
             taken.last_offer_cycle
             ));
      end
      if (requests[id].verdict == VERDICT_PASS && requests[id].verdict_cycle >= taken.first_cycle)
        count(COUNT_SPEC_COMMITTED);
      requests[id].message = MESSAGE_COMMITTED;

      // Settle a count the slack left open
      count_offset = message_type(message) == MSG_NEW ? 4 :
          message_type(message) == MSG_REPLACE ? 8 : -1;
      if (count_offset >= 0 && requests[id].slack > 0) begin
        side = sides[requests[id].slot];
        if (side.flight_request == id) begin
          side.flight_count = int'(field32(message, count_offset) & 32'h1F_FFFF);
          side.next_count = (side.flight_count + 1) % (1 << 21);
        end
        side.slack = 0;
        sides[requests[id].slot] = side;
      end
    endfunction

    // Inbound answers, in each session's stream order

    function void unmatched(int session, message_t message, bit count_it);
      if (count_it) count(COUNT_UNMATCHED);
      if (count_it) irq_status[IRQ_UNMATCHED] = 1'b1;
      unmatched_info = {22'd0, 2'(session), 8'(message_type(message))};
      unmatched_token = field32(message, 4);
    endfunction

    function void answer(int session, message_t message, longint cycle);
      logic [31:0] token;
      int          slot;
      int          instrument;
      int unsigned number;
      side_t       side;
      int          id;
      int          kind;
      kind = message_type(message);
      if (kind == MSG_HEARTBEAT) begin
        count(COUNT_HEARTBEATS_IN);
        return;
      end
      if (kind < MSG_ACCEPTED || kind > MSG_EXECUTED) return;
      token = kind == MSG_REPLACED ? field32(message, 8) : field32(message, 4);
      slot = int'(token[31:21]);
      number = int'(token[20:0]);
      instrument = slot / 2;
      if (instrument >= int'(sizes.instruments) || session_of[instrument] != session) begin
        unmatched(session, message, 1'b1);
        return;
      end
      side = sides[slot];
      id = side.flight_request;
      case (kind)
        MSG_ACCEPTED:
        if (side.flight == KIND_NEW && side.flight_count == number) begin
          side.live = 1'b1;
          side.live_count = number;
          side.flight = KIND_NONE;
          side.flight_request = -1;
          expect_report(id, 1'b0, make_ack(requests[id].data, STATUS_ACCEPTED, 0), 1'b0, cycle);
        end else begin
          unmatched(session, message, 1'b1);
        end
        MSG_REPLACED:
        if (side.flight == KIND_REPLACE && side.flight_count == number) begin
          side.live_count = number;
          side.flight = KIND_NONE;
          side.flight_request = -1;
          expect_report(id, 1'b0, make_ack(requests[id].data, STATUS_ACCEPTED, 0), 1'b0, cycle);
        end else begin
          unmatched(session, message, 1'b1);
        end
        MSG_CANCELED:
        if (side.live && side.live_count == number && side.flight == KIND_CANCEL &&
            requests[id].message == MESSAGE_COMMITTED) begin
          side.live = 1'b0;
          side.flight = KIND_NONE;
          side.flight_request = -1;
          expect_report(id, 1'b0, make_ack(requests[id].data, STATUS_ACCEPTED, 0), 1'b0, cycle);
        end else if (side.live && side.live_count == number) begin

          // The exchange's own cancel, also while the side's CANCEL is unsent. That cancel stays
          // in flight until its REJECTED, its removal or its reject verdict answers it.
          side.live = 1'b0;
          count(COUNT_EXCHANGE_CANCELS);
          unmatched(session, message, 1'b0);
          irq_status[IRQ_UNMATCHED] = 1'b1;
          if (quiet_after[slot] < cycle + 200) quiet_after[slot] = cycle + 200;
        end else begin
          unmatched(session, message, 1'b1);
        end
        MSG_REJECTED:
        if (side.flight != KIND_NONE && side.flight_count == number) begin
          if (message[3] == 8'd1) begin
            if (side.flight != KIND_NEW) side.live = 1'b0;
            expect_report(id, 1'b0, make_ack(requests[id].data, STATUS_UNKNOWN, 0), 1'b0, cycle);
          end else begin
            expect_report(id, 1'b0, make_ack(requests[id].data, STATUS_REJECTED,
                                             int'({1'b1, message[3][6:0]})), 1'b0, cycle);
          end
          side.flight = KIND_NONE;
          side.flight_request = -1;
        end else begin
          unmatched(session, message, 1'b1);
        end
        default: begin
          expect_report(-1, 1'b1, make_fill(instrument, slot % 2, field32(message, 8)), 1'b0,
                        cycle);
          if (side.live && side.live_count == number && field32(message, 16) == 0)
            side.live = 1'b0;
        end
      endcase
      sides[slot] = side;
    endfunction

    // Stimulus helpers

    // No request of the slot open and nothing due on it, so a new request meets no race
    function bit quiet(int slot, longint cycle);
      return open_requests[slot] == 0 && expected[slot].size() == 0 && observed[slot].size() == 0 &&
          cycle >= quiet_after[slot];
    endfunction

    function bit live(int slot);
      return sides[slot].live;
    endfunction

    // Reports still due, and held ones among them
    function int unsigned reports_due();
      int unsigned total = 0;
      for (int n = 0; n < int'(SLOTS); n++) total += expected[n].size();
      return total;
    endfunction

    function int unsigned reports_unexpected();
      int unsigned total = 0;
      for (int n = 0; n < int'(SLOTS); n++) total += observed[n].size();
      return total;
    endfunction

    function int unsigned messages_due(int session);
      int unsigned total = 0;
      for (int k = 0; k < int'(pending[session].size()); k++) begin
        if (pending[session][k].request < 0 ||
            requests[pending[session][k].request].verdict != VERDICT_REJECT)
          total++;
      end
      return total;
    endfunction

    // Describe what is still due, for the closing checks
    function void report_leftovers();
      int shown = 0;
      for (int n = 0; n < int'(SLOTS); n++) begin
        for (int k = 0; k < int'(expected[n].size()); k++) begin
          if (shown++ < 20)
            fail($sformatf("slot %0d: %s never left%s", n, report_text(expected[n][k].fill,
                                                                        expected[n][k].data),
                           held(expected[n][k]) ? " (held for its verdict)" : ""));
        end
        for (int k = 0; k < int'(observed[n].size()); k++) begin
          if (shown++ < 20)
            fail($sformatf("slot %0d: %s left, the model predicts nothing more", n, report_text(
                           observed[n][k].fill, observed[n][k].data)));
        end
      end
      if (shown > 20) fail($sformatf("%0d report mismatches in all", shown));
    endfunction

  endclass

endpackage
