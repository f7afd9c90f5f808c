// Constraint unit proof harness

module tmq_constraint_formal
  import tmq_pkg::*;
#(
    parameter int unsigned PB = 4
) (
    input logic        clk,
    input logic        rst_ni,
    input inv_t        inv_in,
    input cons_slice_t slice_in
);

  localparam cfg_t FORMAL_CFG = '{
      instruments: 4,
      fill_window: 4,
      price_bits: PB,
      time_bits: 48,
      replay_epoch: 256
  };
  localparam logic [PRICE_W:0] PRICE_LIMIT = (PRICE_W + 1)'(1) << PB;
  localparam logic [PRICE_W-1:0] PRICE_TOP = PRICE_W'(PRICE_LIMIT - 1'b1);

  logic                    started;
  cons_slice_t             slice_q;
  // The harness returns its one record for every address
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    slice_read;
  logic        [INSTR_W:0] slice_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  cons_slice_t             slice;
  // The fair and mode flags pass through and carry no property here
  /* verilator lint_off UNUSEDSIGNAL */
  cons_t                   cons;
  /* verilator lint_on UNUSEDSIGNAL */

  // One record for the whole run, returned one cycle after each read
  initial started = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    slice_q <= slice_in;
  end

  assign slice = slice_q;

  tmq_constraint #(
      .CFG(FORMAL_CFG)
  ) u_dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .inv_i       (inv_in),
      .slice_read_o(slice_read),
      .slice_addr_o(slice_addr),
      .slice_i     (slice),
      .cons_o      (cons)
  );

  typedef logic [PB-1:0] price_t;

  function automatic logic [1:0] band_of(input price_t price);
    logic [1:0] band;
    band = '0;
    for (int b = 1; b < BANDS; b++) begin
      if ((b <= int'(slice_q.band_last)) && (price >= slice_q.band_edge[b-1][PB-1:0])) begin
        band = 2'(b);
      end
    end
    return band;
  endfunction

  function automatic logic [PB+1:0] distance(input price_t price);
    logic [PB+1:0] doubled;
    logic [PB+1:0] touch;
    doubled = {1'b0, price, 1'b0};
    touch   = (PB + 2)'(cons.ctx.best_bid[PB-1:0]) + (PB + 2)'(cons.ctx.best_ask[PB-1:0]);
    return (doubled > touch) ? doubled - touch : touch - doubled;
  endfunction

  price_t          bid_price;
  price_t          ask_price;
  price_t          best_bid;
  price_t          best_ask;
  price_t          bid_tick;
  price_t          ask_tick;
  logic   [PB+1:0] collar_span;

  assign bid_price = cons.bid_price[PB-1:0];
  assign ask_price = cons.ask_price[PB-1:0];
  assign best_bid = cons.ctx.best_bid[PB-1:0];
  assign best_ask = cons.ctx.best_ask[PB-1:0];
  assign bid_tick = slice_q.tick[band_of(bid_price)][PB-1:0];
  assign ask_tick = slice_q.tick[band_of(ask_price)][PB-1:0];
  assign collar_span = {1'b0, slice_q.collar[PB-1:0], 1'b0};

  // Environment: reset first, one valid record, prices within the reduced width
  always_comb begin
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (slice_in == slice_q);
    end
    assume (inv_in.bid_raw <= RAW_W'(PRICE_LIMIT));
    assume (inv_in.ask_raw <= RAW_W'(PRICE_LIMIT));
    assume (inv_in.ctx.best_bid <= PRICE_TOP);
    assume (inv_in.ctx.best_ask <= PRICE_TOP);
    assume (slice_in.collar <= PRICE_TOP);
    for (int b = 0; b < BANDS; b++) begin
      if (b <= int'(slice_in.band_last)) begin
        assume (slice_in.tick[b] >= 1);
        assume (slice_in.tick[b] <= PRICE_TOP);
        assume (slice_in.tick_m[b] <= M_W'(PRICE_LIMIT));
        assume ((PB * 2 + 2)'(slice_in.tick_m[b][PB:0]) * slice_in.tick[b][PB-1:0]
                <= (PB * 2 + 2)'(PRICE_LIMIT));
        assume ((PB * 2 + 2)'(slice_in.tick_m[b][PB:0] + 1'b1) * slice_in.tick[b][PB-1:0]
                > (PB * 2 + 2)'(PRICE_LIMIT));
      end
    end
    for (int e = 0; e < BANDS - 1; e++) begin
      if (e < int'(slice_in.band_last)) begin
        assume (slice_in.band_edge[e] <= PRICE_TOP);
        assume (slice_in.band_edge[e][PB-1:0] % slice_in.tick[e][PB-1:0] == 0);
        assume (slice_in.band_edge[e][PB-1:0] % slice_in.tick[e+1][PB-1:0] == 0);
        if (e > 0) begin
          assume (slice_in.band_edge[e] > slice_in.band_edge[e-1]);
        end
      end
    end
  end

  // Properties on the output register
  always_comb begin
    if (started && rst_ni) begin
      if (cons.bid_enable) begin
        assert (cons.bid_price <= PRICE_TOP);
        assert (bid_price != 0);
        assert (bid_price % bid_tick == 0);
        assert (bid_price < best_ask);
        if (slice_q.collar != 0) begin
          assert (distance(bid_price) <= collar_span);
        end
      end
      if (cons.ask_enable) begin
        assert (cons.ask_price <= PRICE_TOP);
        assert (ask_price != 0);
        assert (ask_price % ask_tick == 0);
        assert (ask_price > best_bid);
        if (slice_q.collar != 0) begin
          assert (distance(ask_price) <= collar_span);
        end
      end
      if (!cons.bid_enable) begin
        assert (cons.bid_price == '0 && cons.bid_size == '0);
      end
      if (!cons.ask_enable) begin
        assert (cons.ask_price == '0 && cons.ask_size == '0);
      end
      if (cons.bid_enable && cons.ask_enable) begin
        assert ((PB + 1)'(ask_price) >= (PB + 1)'(bid_price) + bid_tick);
      end
    end
  end

  // Reachability of the interesting outputs
  always_comb begin
    if (started && rst_ni) begin
      cover (cons.bid_enable && cons.ask_enable && band_of(bid_price) != band_of(ask_price));
      cover (cons.bid_enable && cons.ask_enable && ask_price == bid_price + bid_tick);
      cover (cons.ask_enable && slice_q.collar != 0 && distance(ask_price) == collar_span);
    end
  end

endmodule
