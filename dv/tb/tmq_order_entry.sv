// Order-entry model

// Instrument and side arguments are plain integers for the tests, and only their low bits
// index the tables
/* verilator lint_off UNUSEDSIGNAL */

module tmq_order_entry
  import tmq_pkg::*;
  import tmq_tb_pkg::*;
(
    input  logic   clk,
    input  logic   rst_ni,
    input  longint cycle_i,
    input  logic   req_valid_i,
    input  logic   req_ready_i,
    input  req_t   req_i,
    output logic   ack_valid_o,
    input  logic   ack_ready_i,
    output ack_t   ack_o
);

  // Seed of this model's own random draws
  int unsigned seed_value = 1;
  bit          seeded = 1'b0;

  // Behaviour settings
  bit          auto_ack = 1'b1;
  bit          reset_with_engine = 1'b1;
  int unsigned delay_min = 4;
  int unsigned delay_max = 12;
  int unsigned reject_other_permille = 0;
  int unsigned reject_unknown_permille = 0;
  int unsigned mismatch_permille = 0;
  int unsigned ack_idle_permille = 0;

  // Resting order per instrument and side
  typedef struct {
    bit          live;
    logic [31:0] price;
    logic [31:0] quantity;
  } order_t;

  // Ack waiting for its due cycle, with the order as it was before the request
  typedef struct {
    ack_t   ack;
    longint due;
    bit     bogus;
    order_t previous;
  } pending_ack_t;

  order_t       book_orders    [1024] [2];
  bit           in_flight      [1024] [2];
  longint       in_flight_since[1024] [2];
  pending_ack_t ack_queue      [   $];

  // Acks held for a test to release, with the order as it was before the request
  typedef struct {
    ack_t   ack;
    order_t previous;
  } held_ack_t;

  held_ack_t   held                    [$];
  bit          presented_bogus = 1'b0;
  longint      acks_sent = 0;
  longint      last_ack_cycle = -1;
  int unsigned errors = 0;
  int unsigned injected_mismatches = 0;
  int unsigned rejects_unknown = 0;
  int unsigned rejects_other = 0;

  // Unacknowledged requests now and at their peak
  int unsigned unacked = 0;
  int unsigned unacked_peak = 0;

  // Status forced on the next ack of a side, -1 for none
  int          forced_status  [1024] [2];

  initial begin
    ack_valid_o = 1'b0;
    ack_o = '0;
    clear_state();
  end

  // Forget every order and ack
  function automatic void clear_state();
    for (int i = 0; i < 1024; i++) begin
      for (int s = 0; s < 2; s++) begin
        book_orders[i][s] = '{live: 1'b0, price: '0, quantity: '0};
        in_flight[i][s]   = 1'b0;
        forced_status[i][s] = -1;
      end
    end
    unacked = 0;
    unacked_peak = 0;
    ack_queue.delete();
    held.delete();
  endfunction

  // Queue an ack in due order
  function automatic void schedule(ack_t ack, longint due, bit bogus = 1'b0,
                                   order_t previous = '{live: 1'b0, price: '0, quantity: '0});
    pending_ack_t entry;
    int position;
    entry.ack = ack;
    entry.due = due;
    entry.bogus = bogus;
    entry.previous = previous;
    position = ack_queue.size();
    while (position > 0 && ack_queue[position-1].due > due) position--;
    ack_queue.insert(position, entry);
  endfunction

  // Ack record
  function automatic ack_t make_ack(req_t req, ack_status_e status);
    ack_t ack;
    ack = '0;
    ack.slot = req.slot;
    ack.instrument = req.instrument;
    ack.side = req.side;
    ack.status = status;
    return ack;
  endfunction

  // Reject a request: an unknown order is gone at the exchange, any other reject changes nothing
  function automatic ack_status_e reject_as(req_t req, ack_status_e status);
    if (status == ACK_REJECT_UNKNOWN) begin
      rejects_unknown++;
      book_orders[req.instrument][req.side].live = 1'b0;
    end else begin
      rejects_other++;
    end
    return status;
  endfunction

  // Apply a request to the resting orders and pick its status
  function automatic ack_status_e apply_request(req_t req);
    int i;
    int s;
    i = int'(req.instrument);
    s = int'(req.side);

    // Forced status, then random rejects
    if (forced_status[i][s] >= 0) begin
      ack_status_e status;
      status = ack_status_e'(forced_status[i][s]);
      forced_status[i][s] = -1;
      if (status != ACK_ACCEPTED) return reject_as(req, status);
    end else if (reject_other_permille > 0 && $urandom_range(0, 999) < reject_other_permille) begin
      return reject_as(req, ACK_REJECT_OTHER);
    end else if (reject_unknown_permille > 0 &&
                 $urandom_range(0, 999) < reject_unknown_permille) begin
      return reject_as(req, ACK_REJECT_UNKNOWN);
    end
    case (req.kind)
      REQ_NEW: begin
        book_orders[i][s] = '{live: 1'b1, price: req.price, quantity: req.quantity};
        return ACK_ACCEPTED;
      end
      REQ_REPLACE: begin
        if (!book_orders[i][s].live) begin
          rejects_unknown++;
          return ACK_REJECT_UNKNOWN;
        end
        book_orders[i][s] = '{live: 1'b1, price: req.price, quantity: req.quantity};
        return ACK_ACCEPTED;
      end
      REQ_CANCEL: begin
        if (!book_orders[i][s].live) begin
          rejects_unknown++;
          return ACK_REJECT_UNKNOWN;
        end
        book_orders[i][s].live = 1'b0;
        return ACK_ACCEPTED;
      end
      default: begin
        errors++;
        $display("[%0d] ERROR request of kind none: %s", cycle_i, req_text(req));
        return ACK_REJECT_OTHER;
      end
    endcase
  endfunction

  // Take requests, return acks
  always @(posedge clk or negedge rst_ni) begin
    ack_t ack;
    ack_t bogus;
    longint due;
    held_ack_t held_entry;

    if (!seeded) begin
      void'($urandom(seed_value));
      seeded = 1'b1;
    end

    if (!rst_ni) begin
      if (reset_with_engine) begin
        clear_state();
        ack_valid_o <= 1'b0;
      end
    end else begin
      if (ack_valid_o && ack_ready_i) begin
        if (!presented_bogus) begin
          in_flight[ack_o.instrument][ack_o.side] = 1'b0;
          if (unacked > 0) unacked--;
        end
        acks_sent <= acks_sent + 1;
        last_ack_cycle <= cycle_i;
      end

      if (req_valid_i && req_ready_i) begin
        if (in_flight[req_i.instrument][req_i.side]) begin
          errors++;
          $display("[%0d] ERROR second request in flight on instr %0d %s (first since %0d): %s",
                   cycle_i, req_i.instrument, side_name(req_i.side),
                   in_flight_since[req_i.instrument][req_i.side], req_text(req_i));
        end
        if (req_i.slot != {req_i.instrument, req_i.side}) begin
          errors++;
          $display("[%0d] ERROR slot %0d differs from instrument and side: %s", cycle_i,
                   req_i.slot, req_text(req_i));
        end
        in_flight[req_i.instrument][req_i.side] = 1'b1;
        in_flight_since[req_i.instrument][req_i.side] = cycle_i;
        unacked++;
        if (unacked > unacked_peak) unacked_peak = unacked;
        held_entry.previous = book_orders[req_i.instrument][req_i.side];
        ack = make_ack(req_i, apply_request(req_i));
        if (!auto_ack) begin
          held_entry.ack = ack;
          held.push_back(held_entry);
        end else begin
          due = cycle_i + 1 + longint'($urandom_range(delay_min, delay_max));
          if (mismatch_permille > 0 && $urandom_range(0, 999) < mismatch_permille) begin
            bogus = ack;
            bogus.side = (ack.side == SIDE_BID) ? SIDE_ASK : SIDE_BID;
            bogus.status = ACK_ACCEPTED;
            schedule(bogus, due, 1'b1);
            injected_mismatches++;
          end
          schedule(ack, due, 1'b0, held_entry.previous);
        end
      end

      // Present the next due ack, holding a waiting one
      if (ack_valid_o && !ack_ready_i) begin
        ack_valid_o <= 1'b1;
      end else if (ack_queue.size() > 0 && ack_queue[0].due <= cycle_i + 1 &&
                   (ack_idle_permille == 0 || $urandom_range(
              0, 999
          ) >= ack_idle_permille)) begin
        ack_valid_o <= 1'b1;
        ack_o <= ack_queue[0].ack;
        presented_bogus <= ack_queue[0].bogus;
        void'(ack_queue.pop_front());
      end else begin
        ack_valid_o <= 1'b0;
      end
    end
  end

  // Send one ack now, ahead of the queue order
  task automatic send_ack(input ack_t ack, output longint handshake_cycle, input bit bogus = 1'b0);
    longint target;
    target = acks_sent + longint'(ack_valid_o) + 1;
    schedule(ack, 0, bogus);
    while (acks_sent < target) @(negedge clk);
    handshake_cycle = last_ack_cycle;
  endtask

  // Queue an ack for a later cycle
  task automatic queue_ack(input ack_t ack, input longint due, input bit bogus = 1'b0);
    schedule(ack, due, bogus);
  endtask

  // Acks after a random delay drawn per request, so they return out of order across sides
  function automatic void slow_acks(int unsigned minimum = 2000, int unsigned maximum = 6000);
    auto_ack  = 1'b1;
    delay_min = minimum;
    delay_max = maximum;
  endfunction

  // Acks a few cycles after each request, in request order or nearly
  function automatic void fast_acks(int unsigned minimum = 4, int unsigned maximum = 12);
    auto_ack  = 1'b1;
    delay_min = minimum;
    delay_max = maximum;
  endfunction

  // Random reject rates in permille
  function automatic void reject_rates(int unsigned unknown_permille,
                                       int unsigned other_permille);
    reject_unknown_permille = unknown_permille;
    reject_other_permille   = other_permille;
  endfunction

  // Change the status of an ack that is queued or held, undoing the request where it is refused
  function automatic ack_t restatus(ack_t ack, order_t previous, ack_status_e status);
    if (status == ack.status) return ack;
    if (status == ACK_REJECT_UNKNOWN) begin
      rejects_unknown++;
      book_orders[ack.instrument][ack.side].live = 1'b0;
    end else if (status != ACK_ACCEPTED) begin
      rejects_other++;
      book_orders[ack.instrument][ack.side] = previous;
    end
    ack.status = status;
    return ack;
  endfunction

  // Force the status of the next ack of one side: the one already waiting, else the ack of the
  // next request. Accepting a request that was refused is not undone at the exchange.
  function automatic void force_next_status(int unsigned instrument, side_e side,
                                            ack_status_e status);
    for (int n = 0; n < ack_queue.size(); n++) begin
      if (!ack_queue[n].bogus && ack_queue[n].ack.instrument == INSTR_W'(instrument) &&
          ack_queue[n].ack.side == side) begin
        ack_queue[n].ack = restatus(ack_queue[n].ack, ack_queue[n].previous, status);
        return;
      end
    end
    for (int n = 0; n < held.size(); n++) begin
      if (held[n].ack.instrument == INSTR_W'(instrument) && held[n].ack.side == side) begin
        held[n].ack = restatus(held[n].ack, held[n].previous, status);
        return;
      end
    end
    forced_status[instrument[INSTR_W-1:0]][side] = int'(status);
  endfunction

  // Peak of unacknowledged requests since reset or the last restart of the peak
  function automatic int unsigned peak_unacked();
    return unacked_peak;
  endfunction

  function automatic void restart_peak();
    unacked_peak = unacked;
  endfunction

  // Fill part or all of a resting order; returns the fill quantity, 0 if none
  function automatic int fill_order(int unsigned instrument, side_e side, int unsigned quantity);
    int unsigned filled;
    if (!book_orders[instrument][side].live) return 0;
    filled = quantity;
    if (filled >= book_orders[instrument][side].quantity) begin
      filled = book_orders[instrument][side].quantity;
      book_orders[instrument][side].live = 1'b0;
    end
    book_orders[instrument][side].quantity -= filled;
    return int'(filled);
  endfunction

  // Release the held ack of one side for a due cycle, optionally with another status
  function automatic bit release_ack(int unsigned instrument, side_e side, int status = -1,
                                     longint due = 0);
    held_ack_t entry;
    for (int n = 0; n < held.size(); n++) begin
      if (held[n].ack.instrument == INSTR_W'(instrument) && held[n].ack.side == side) begin
        entry = held[n];
        held.delete(n);
        if (status >= 0) entry.ack = restatus(entry.ack, entry.previous, ack_status_e'(status));
        schedule(entry.ack, due);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Release every held ack in arrival order
  function automatic void release_all();
    foreach (held[n]) schedule(held[n].ack, 0);
    held.delete();
  endfunction

  // Wait until no ack is queued or on the port
  task automatic drain(input int unsigned limit = 1000000);
    int unsigned waited = 0;
    while ((ack_queue.size() > 0 || ack_valid_o) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

endmodule
