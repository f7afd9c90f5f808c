// Order-entry model behind the gate

module tmq_risk_order_entry
  import tmq_risk_pkg::*;
  import tmq_risk_tb_pkg::*;
(
    input logic   clk,
    input logic   rst_ni,
    input longint cycle_i,

    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,

    output logic ack_valid_o,
    input  logic ack_ready_i,
    output ack_t ack_o,

    output logic  fill_valid_o,
    input  logic  fill_ready_i,
    output fill_t fill_o
);

  localparam int unsigned SLOTS = 2048;

  // Answers of forwarded requests
  bit          auto_answer = 1'b1;
  int unsigned delay_min = 2;
  int unsigned delay_max = 12;
  int unsigned accept_permille = 850;
  int unsigned unknown_permille = 50;
  int unsigned other_permille = 70;

  // Fills: of a new before its ack, and of resting orders after the ack
  int unsigned fill_before_permille = 100;
  int unsigned fill_after_permille = 300;
  int unsigned fill_delay_max = 30;
  int unsigned overfill_permille = 0;

  // Stray reports: acks of sides with nothing in flight, malformed acks and fills
  int unsigned idle_ack_permille = 0;
  int unsigned malformed_permille = 0;
  bit          random_reserved = 1'b0;

  // A second request on a side before the first one's ack is taken is an error unless off
  bit          check_single_flight = 1'b1;

  // Ready to the request port
  sink_mode_e  mode = SINK_READY;
  int unsigned ready_permille = 1000;
  int unsigned stall_left = 0;

  // One report in exchange order, offered once due and at the head of its side
  typedef struct {
    bit     is_ack;
    ack_t   ack;
    fill_t  fill;
    longint due;
  } report_t;

  typedef struct {
    bit          is_ack;
    ack_t        ack;
    fill_t       fill;
    int unsigned idle;
  } raw_t;

  report_t     reports            [SLOTS] [$];
  int          active             [    $];
  raw_t        raw_acks           [    $];
  raw_t        raw_fills          [    $];
  req_t        forwarded          [    $];
  longint      forwarded_cycles   [    $];

  // Exchange view of each side
  bit          exchange_live      [SLOTS];
  longint      exchange_left      [SLOTS];
  bit          awaiting_ack       [SLOTS];

  int          ack_slot = -1;
  int          fill_slot = -1;
  bit          ack_raw = 1'b0;
  bit          fill_raw = 1'b0;
  longint      requests_taken = 0;
  longint      acks_sent = 0;
  longint      fills_sent = 0;
  int unsigned errors = 0;

  initial begin
    req_ready_o = 1'b1;
    ack_valid_o = 1'b0;
    ack_o = '0;
    fill_valid_o = 1'b0;
    fill_o = '0;
  end

  function automatic int slot_of(logic [INSTR_W-1:0] instrument, side_e side);
    return int'({instrument, side});
  endfunction

  function automatic void queue_report(int slot, report_t report);
    if (reports[slot].size() == 0) active.push_back(slot);
    reports[slot].push_back(report);
  endfunction

  function automatic ack_t answer(int slot, ack_status_e status);
    ack_t ack;
    ack = make_ack(slot / 2, side_e'(slot % 2), status);
    if (random_reserved) ack.reserved = $urandom();
    return ack;
  endfunction

  function automatic fill_t execution(int slot, longint unsigned quantity);
    fill_t fill;
    fill = make_fill(slot / 2, side_e'(slot % 2), executed(side_e'(slot % 2), quantity));
    if (random_reserved) fill.reserved = 21'($urandom());
    return fill;
  endfunction

  function automatic ack_status_e draw_status();
    int unsigned draw;
    draw = $urandom_range(0, 999);
    if (draw < accept_permille) return ACK_ACCEPTED;
    draw -= accept_permille;
    if (draw < unknown_permille) return ACK_REJECT_UNKNOWN;
    draw -= unknown_permille;
    if (draw < other_permille) return ACK_REJECT_OTHER;
    return ACK_RESERVED;
  endfunction

  // Fill quantity of a resting order, now and then beyond what rests
  function automatic longint unsigned draw_fill(longint left);
    if (overfill_permille != 0 && $urandom_range(0, 999) < overfill_permille) begin
      return longint'($urandom_range(1, 1000)) + (left > 0 ? left : 0);
    end
    if (left <= 0) return 0;
    return longint'($urandom_range(1, left > 1000 ? 1000 : int'(left)));
  endfunction

  // Answer one forwarded request with fills and an ack in exchange order
  function automatic void answer_request(req_kind_e kind, logic [INSTR_W-1:0] instrument,
                                         side_e side, logic [QTY_W-1:0] request_quantity,
                                         longint now);
    int              slot;
    report_t         report;
    longint          due;
    ack_status_e     status;
    longint          left;
    longint unsigned quantity;
    slot = slot_of(instrument, side);
    due = now + longint'($urandom_range(delay_min, delay_max));
    status = draw_status();
    if (kind == REQ_CANCEL) status = exchange_live[slot] ? status : ACK_REJECT_UNKNOWN;
    if (kind == REQ_REPLACE && !exchange_live[slot] && status == ACK_ACCEPTED) begin
      status = ACK_REJECT_UNKNOWN;
    end
    if (kind == REQ_CANCEL && status == ACK_REJECT_OTHER) status = ACK_ACCEPTED;

    // The exchange may fill a new at once and report the fill ahead of the ack
    left = longint'(request_quantity);
    if (kind == REQ_NEW && status == ACK_ACCEPTED && fill_before_permille != 0 && $urandom_range(
            0, 999
        ) < fill_before_permille) begin
      quantity = draw_fill(left);
      if (quantity > 0) begin
        report = '{is_ack: 1'b0, ack: '0, fill: execution(slot, quantity), due: due - 1};
        queue_report(slot, report);
        left -= longint'(quantity);
      end
    end
    report = '{is_ack: 1'b1, ack: answer(slot, status), fill: '0, due: due};
    queue_report(slot, report);

    // Exchange view after the ack
    if (status == ACK_ACCEPTED) begin
      if (kind == REQ_CANCEL) begin
        exchange_live[slot] = 1'b0;
        exchange_left[slot] = 0;
      end else begin
        exchange_live[slot] = 1'b1;
        exchange_left[slot] = left > 0 ? left : 0;
      end
    end else if (status == ACK_REJECT_UNKNOWN && kind != REQ_NEW) begin
      exchange_live[slot] = 1'b0;
      exchange_left[slot] = 0;
    end

    // Fills of the resting order after the ack
    if (exchange_live[slot] && fill_after_permille != 0 && $urandom_range(
            0, 999
        ) < fill_after_permille) begin
      quantity = draw_fill(exchange_left[slot]);
      if (quantity > 0) begin
        due += longint'($urandom_range(1, fill_delay_max));
        report = '{is_ack: 1'b0, ack: '0, fill: execution(slot, quantity), due: due};
        queue_report(slot, report);
        exchange_left[slot] -= longint'(quantity);
        if (exchange_left[slot] < 0) exchange_left[slot] = 0;
      end
    end

    // Stray reports behind the answer
    if (idle_ack_permille != 0 && $urandom_range(0, 999) < idle_ack_permille) begin
      report = '{is_ack: 1'b1, ack: answer(slot, draw_status()), fill: '0, due: due + 1};
      queue_report(slot, report);
    end
    if (malformed_permille != 0 && $urandom_range(0, 999) < malformed_permille) begin
      report = '{is_ack: 1'b1, ack: answer(slot, draw_status()), fill: '0, due: due + 1};
      report.ack.slot = report.ack.slot ^ SLOT_W'($urandom_range(1, 2047));
      queue_report(slot, report);
    end
  endfunction

  // Take forwarded requests
  always @(posedge clk) begin
    logic [SLOT_W-1:0] slot;
    if (rst_ni && req_valid_i && req_ready_o) begin
      requests_taken++;
      slot = SLOT_W'(slot_of(req_i.instrument, req_i.side));
      if (check_single_flight && awaiting_ack[slot]) begin
        errors++;
        $display("[%0d] ERROR order entry got a second request on a side in flight: %s", cycle_i,
                 request_text(req_i));
      end
      awaiting_ack[slot] = 1'b1;
      if (auto_answer) begin
        answer_request(req_i.kind, req_i.instrument, req_i.side, req_i.quantity, cycle_i);
      end else begin
        forwarded.push_back(req_i);
        forwarded_cycles.push_back(cycle_i);
      end
    end

    // Ready for the next cycle
    if (stall_left > 0) begin
      stall_left--;
      req_ready_o <= 1'b0;
    end else begin
      case (mode)
        SINK_HOLD: req_ready_o <= 1'b0;
        SINK_RANDOM: req_ready_o <= $urandom_range(0, 999) < ready_permille;
        default: req_ready_o <= 1'b1;
      endcase
    end
  end

  // Head of a side that a port may offer now
  function automatic int find_head(bit want_ack, longint now);
    int count;
    int start;
    int slot;
    count = active.size();
    if (count == 0) return -1;
    start = $urandom_range(0, count - 1);
    for (int n = 0; n < count; n++) begin
      slot = active[(start+n)%count];
      if (slot == ack_slot || slot == fill_slot) continue;
      if (reports[slot][0].is_ack == want_ack && reports[slot][0].due <= now) return slot;
    end
    return -1;
  endfunction

  function automatic void retire(int slot);
    void'(reports[slot].pop_front());
    if (reports[slot].size() == 0) begin
      foreach (active[n]) begin
        if (active[n] == slot) begin
          active.delete(n);
          break;
        end
      end
    end
  endfunction

  // Ack port: raw acks first, then due heads
  always @(posedge clk) begin
    bit taken;
    int slot;
    taken = ack_valid_o && ack_ready_i && rst_ni;
    if (taken) begin
      acks_sent++;
      if (ack_o.slot == {ack_o.instrument, ack_o.side}) awaiting_ack[ack_o.slot] = 1'b0;
      if (!ack_raw) retire(ack_slot);
      ack_slot = -1;
    end
    if (!ack_valid_o || taken) begin
      ack_valid_o <= 1'b0;
      ack_raw = 1'b0;
      if (raw_acks.size() > 0) begin
        if (raw_acks[0].idle > 0) begin
          raw_acks[0].idle--;
        end else begin
          ack_valid_o <= 1'b1;
          ack_o <= raw_acks.pop_front().ack;
          ack_raw = 1'b1;
        end
      end else begin
        slot = find_head(1'b1, cycle_i + 1);
        if (slot >= 0) begin
          ack_slot = slot;
          ack_valid_o <= 1'b1;
          ack_o <= reports[slot][0].ack;
        end
      end
    end
  end

  // Fill port: raw fills first, then due heads
  always @(posedge clk) begin
    bit taken;
    int slot;
    taken = fill_valid_o && fill_ready_i && rst_ni;
    if (taken) begin
      fills_sent++;
      if (!fill_raw) retire(fill_slot);
      fill_slot = -1;
    end
    if (!fill_valid_o || taken) begin
      fill_valid_o <= 1'b0;
      fill_raw = 1'b0;
      if (raw_fills.size() > 0) begin
        if (raw_fills[0].idle > 0) begin
          raw_fills[0].idle--;
        end else begin
          fill_valid_o <= 1'b1;
          fill_o <= raw_fills.pop_front().fill;
          fill_raw = 1'b1;
        end
      end else begin
        slot = find_head(1'b0, cycle_i + 1);
        if (slot >= 0) begin
          fill_slot = slot;
          fill_valid_o <= 1'b1;
          fill_o <= reports[slot][0].fill;
        end
      end
    end
  end

  // Queue an ack or a fill exactly as given, ahead of the automatic answers
  function automatic void push_ack(ack_t ack, int unsigned idle = 0);
    raw_acks.push_back('{is_ack: 1'b1, ack: ack, fill: '0, idle: idle});
  endfunction

  function automatic void push_fill(fill_t fill, int unsigned idle = 0);
    raw_fills.push_back('{is_ack: 1'b0, ack: '0, fill: fill, idle: idle});
  endfunction

  // Reports queued or offered and not yet taken
  function automatic int unsigned pending();
    int unsigned total;
    total = raw_acks.size() + raw_fills.size() + (ack_valid_o ? 1 : 0) + (fill_valid_o ? 1 : 0);
    foreach (active[n]) total += reports[active[n]].size();
    if (ack_valid_o && !ack_raw) total--;
    if (fill_valid_o && !fill_raw) total--;
    return total;
  endfunction

  // Always ready
  function automatic void set_ready();
    mode = SINK_READY;
    stall_left = 0;
  endfunction

  // Ready in each cycle with a probability in per mille
  function automatic void set_random(int unsigned permille);
    mode = SINK_RANDOM;
    ready_permille = permille;
  endfunction

  // Ready low for the next cycles, then back to the mode
  function automatic void stall(int unsigned cycles);
    stall_left = cycles;
  endfunction

  // Hold ready low until set_ready or set_random
  task automatic hold();
    mode = SINK_HOLD;
    @(negedge clk);
    req_ready_o = 1'b0;
  endtask

  // Forget every order and report, as a reset of the gate and its peers does
  task automatic forget();
    for (int n = 0; n < int'(SLOTS); n++) begin
      reports[n].delete();
      exchange_live[n] = 1'b0;
      exchange_left[n] = 0;
      awaiting_ack[n]  = 1'b0;
    end
    active.delete();
    raw_acks.delete();
    raw_fills.delete();
    forwarded.delete();
    forwarded_cycles.delete();
    @(negedge clk);
    ack_valid_o = 1'b0;
    fill_valid_o = 1'b0;
    ack_slot = -1;
    fill_slot = -1;
    ack_raw = 1'b0;
    fill_raw = 1'b0;
  endtask

endmodule
