// Book stream source

// Instrument and side arguments are plain integers for the tests, and only their low bits
// index the tables
/* verilator lint_off UNUSEDSIGNAL */

module tmq_book_source
  import tmq_pkg::*;
  import tmq_tb_pkg::*;
(
    input  logic   clk,
    input  longint cycle_i,
    output logic   valid_o,
    input  logic   ready_i,
    output book_t  data_o
);

  // Seed of this model's own random draws
  int unsigned        seed_value = 1;
  bit                 seeded = 1'b0;

  // Rate and anomaly settings, per mille
  int unsigned        idle_permille = 0;
  int unsigned        stale_permille = 0;
  int unsigned        duplicate_permille = 0;
  int unsigned        gap_permille = 0;
  int unsigned        odd_shape_permille = 0;

  // Instrument mix
  mix_e               mix = MIX_UNIFORM;
  int unsigned        instrument_count = 1024;
  int unsigned        instrument_base = 0;
  int unsigned        hot_instrument = 0;

  // One cycle left empty on request, and filler beats on a range of instruments
  longint             empty_cycle = -1;
  bit                 filler_on = 1'b0;
  int unsigned        filler_first = 0;
  int unsigned        filler_count = 1;
  int unsigned        filler_turn = 0;

  book_t              queue                   [   $];
  longint             accepted = 0;
  longint             last_cycle = -1;
  logic        [31:0] next_sequence           [1024];
  logic        [31:0] mid_price               [1024];

  initial begin
    valid_o = 1'b0;
    data_o  = '0;
    for (int i = 0; i < 1024; i++) begin
      next_sequence[i] = 32'd1;
      mid_price[i] = 32'd5000 + 32'(i * 13);
    end
  end

  // Drive the stream
  always @(posedge clk) begin
    if (!seeded) begin
      void'($urandom(seed_value));
      seeded = 1'b1;
    end

    if (valid_o && ready_i) begin
      void'(queue.pop_front());
      accepted   <= accepted + 1;
      last_cycle <= cycle_i;
    end

    // Top up the filler after the pop, so a beat is offered in every cycle
    if (filler_on && queue.size() == 0) begin
      queue.push_back(next_book(filler_first + filler_turn, SHAPE_NORMAL));
      filler_turn = (filler_turn + 1) % filler_count;
    end

    if (valid_o && !ready_i) begin
      valid_o <= 1'b1;
    end else if (cycle_i + 1 == empty_cycle) begin
      valid_o <= 1'b0;
    end else if (queue.size() > 0 && (idle_permille == 0 || $urandom_range(
            0, 999
        ) >= idle_permille)) begin
      valid_o <= 1'b1;
      data_o  <= queue[0];
    end else begin
      valid_o <= 1'b0;
    end
  end

  // Leave one cycle, counted like cycle_i, without a beat. Beats before and after it keep
  // their order.
  function automatic void leave_empty(longint target);
    empty_cycle = target;
  endfunction

  // Offer a beat in every cycle on instruments first to first + count - 1 in turn, behind any
  // queued update
  function automatic void filler_start(int unsigned first, int unsigned count);
    filler_first = first;
    filler_count = (count == 0) ? 1 : count;
    filler_turn = 0;
    filler_on = 1'b1;
  endfunction

  // Stop the filler and wait until its last beat is taken
  task automatic filler_stop();
    filler_on = 1'b0;
    drain();
  endtask

  // Queue one update
  task automatic push(input book_t book);
    queue.push_back(book);
  endtask

  // Send one update and return its handshake cycle
  task automatic send(input book_t book, output longint handshake_cycle);
    longint target;
    target = accepted + longint'(queue.size()) + 1;
    queue.push_back(book);
    while (accepted < target) @(negedge clk);
    handshake_cycle = last_cycle;
  endtask

  // Wait until every queued update is accepted
  task automatic drain(input int unsigned limit = 1000000);
    int unsigned waited = 0;
    while ((queue.size() > 0 || valid_o) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
  endtask

  // Drop queued updates
  task automatic flush();
    queue.delete();
    valid_o <= 1'b0;
  endtask

  // Next sequence number, with stale, duplicate and gap draws
  function automatic logic [31:0] take_sequence(int unsigned instrument);
    logic [31:0] seq_value;
    int unsigned draw;
    draw = $urandom_range(0, 999);
    seq_value = next_sequence[instrument];
    if (draw < stale_permille) begin
      return seq_value - 32'($urandom_range(2, 5));
    end
    if (draw < stale_permille + duplicate_permille) begin
      return seq_value - 1;
    end
    if (draw < stale_permille + duplicate_permille + gap_permille) begin
      seq_value = seq_value + 32'($urandom_range(1, 4));
    end
    next_sequence[instrument] = seq_value + 1;
    return seq_value;
  endfunction

  // Instrument by the current mix
  function automatic int unsigned draw_instrument();
    case (mix)
      MIX_SINGLE: return hot_instrument;
      MIX_HOT: begin
        if ($urandom_range(0, 1) == 0) return hot_instrument;
        return instrument_base + $urandom_range(0, instrument_count - 1);
      end
      default: return instrument_base + $urandom_range(0, instrument_count - 1);
    endcase
  endfunction

  // Book for one instrument after a small price move
  function automatic book_t next_book(int unsigned instrument, shape_e shape);
    int move;
    move = $urandom_range(0, 6) - 3;
    mid_price[instrument] = mid_price[instrument] + 32'(move);
    if (mid_price[instrument] < 32'd100) mid_price[instrument] = 32'd100;
    return make_book(instrument, take_sequence(instrument), shape, mid_price[instrument]);
  endfunction

  // Queue random traffic by the current mix
  task automatic random_traffic(input int unsigned count);
    int unsigned instrument;
    for (int unsigned n = 0; n < count; n++) begin
      instrument = draw_instrument();
      queue.push_back(next_book(instrument, draw_shape(odd_shape_permille)));
    end
  endtask

  // Queue random traffic, keeping the queue short
  task automatic stream_traffic(input int unsigned count);
    int unsigned instrument;
    for (int unsigned n = 0; n < count; n++) begin
      while (queue.size() > 8) @(negedge clk);
      instrument = draw_instrument();
      queue.push_back(next_book(instrument, draw_shape(odd_shape_permille)));
    end
  endtask

endmodule
