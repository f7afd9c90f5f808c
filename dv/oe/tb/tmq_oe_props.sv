// Order-entry port properties

// The checker reads every port, and only some fields of each record
/* verilator lint_off UNUSEDSIGNAL */

module tmq_oe_props #(
    parameter int unsigned INSTRUMENTS = 1024
) (
    input logic clk,
    // The reset clears the shadow at once and also disables the assertions on the clock
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic         req_valid_i,
    input logic         req_ready_o,
    input logic [127:0] req_i,

    input logic        verdict_valid_i,
    input logic        verdict_ready_o,
    input logic [15:0] verdict_i,

    input logic        ack_valid_o,
    input logic        ack_ready_i,
    input logic [63:0] ack_o,

    input logic        fill_valid_o,
    input logic        fill_ready_i,
    input logic [63:0] fill_o,

    input logic        mac_tx_valid_o,
    input logic        mac_tx_ready_i,
    input logic [63:0] mac_tx_data_o,
    input logic [ 7:0] mac_tx_keep_o,
    input logic        mac_tx_last_o,
    input logic        mac_tx_abort_o,

    input logic        mac_rx_valid_i,
    input logic [ 7:0] mac_rx_keep_i,
    input logic        mac_rx_last_i,

    // Testbench state: the verdict port enable, and whether the source keeps one request a side
    input logic verdicts_on_i,
    input logic one_per_side_i
);

  localparam int unsigned SLOTS = 2048;

  logic req_take;
  logic verdict_take;
  logic ack_leave;
  logic tx_take;

  assign req_take     = req_valid_i && req_ready_o;
  assign verdict_take = verdict_valid_i && verdict_ready_o;
  assign ack_leave    = ack_valid_o && ack_ready_i;
  assign tx_take      = mac_tx_valid_o && mac_tx_ready_i;

  // Shadow of the ports
  int unsigned outstanding   [SLOTS];
  int          waiting       [    $];
  logic        tx_in_frame = 1'b0;
  logic        rx_in_frame = 1'b0;
  int unsigned cycles_out_of_reset = 0;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < int'(SLOTS); n++) outstanding[n] = 0;
      waiting.delete();
      tx_in_frame = 1'b0;
      rx_in_frame = 1'b0;
      cycles_out_of_reset = 0;
    end else begin
      if (cycles_out_of_reset < INSTRUMENTS + 100) cycles_out_of_reset++;

      // A verdict is taken only while a request taken in an earlier cycle waits for one
      if (verdict_ready_o && waiting.size() == 0) begin
        $error("verdict ready with no request from an earlier cycle waiting");
      end

      // Verdicts answer the requests that wait, in order; a reject leaves the request unanswered
      if (verdict_take) begin
        if (waiting.size() == 0) begin
          $error("verdict taken while no request waits for one");
        end else begin
          int slot;
          slot = waiting.pop_front();
          if (!verdict_i[11] || int'(verdict_i[10:0]) != slot) begin
            if (outstanding[slot] > 0) outstanding[slot]--;
          end
        end
      end

      // Every ack answers a request of its slot that is still open
      if (ack_leave) begin
        if (outstanding[ack_o[31:21]] == 0) begin
          $error("ack for slot %0d, which has no request open", ack_o[31:21]);
        end else begin
          outstanding[ack_o[31:21]]--;
        end
      end
      if (req_take) begin
        if (one_per_side_i && outstanding[req_i[124:114]] != 0) begin
          $error("source sent a second request for slot %0d", req_i[124:114]);
        end
        outstanding[req_i[124:114]]++;
        if (verdicts_on_i) waiting.push_back(int'(req_i[124:114]));
      end

      if (tx_take) tx_in_frame = !mac_tx_last_o;
      if (mac_rx_valid_i) rx_in_frame = !mac_rx_last_i;
    end
  end

  // Nothing offered or taken in reset
  always @(posedge clk) begin
    if (!rst_ni) begin
      assert (!req_ready_o && !verdict_ready_o && !ack_valid_o && !fill_valid_o && !mac_tx_valid_o)
      else
        $error("a port is open during reset: req_ready %b verdict_ready %b ack_valid %b fill_valid %b mac_tx_valid %b",
               req_ready_o, verdict_ready_o, ack_valid_o, fill_valid_o, mac_tx_valid_o);
    end
  end

  // Nothing offered or taken during the sweep, which takes at least one cycle an instrument
  property closed_in_sweep;
    @(posedge clk) disable iff (!rst_ni)
    cycles_out_of_reset < INSTRUMENTS |->
        !req_ready_o && !verdict_ready_o && !ack_valid_o && !fill_valid_o && !mac_tx_valid_o;
  endproperty
  assert property (closed_in_sweep)
  else $error("a port opened during the initialization sweep");

  // Handshakes hold valid and data until taken
  property request_stable;
    @(posedge clk) disable iff (!rst_ni) req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i);
  endproperty
  assert property (request_stable)
  else $error("request source changed an offered request");

  property verdict_stable;
    @(posedge clk) disable iff (!rst_ni)
    verdict_valid_i && !verdict_ready_o |=> verdict_valid_i && $stable(verdict_i);
  endproperty
  assert property (verdict_stable)
  else $error("verdict source changed an offered verdict");

  property ack_stable;
    @(posedge clk) disable iff (!rst_ni) ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(ack_o);
  endproperty
  assert property (ack_stable)
  else $error("ack dropped or changed before its handshake");

  property fill_stable;
    @(posedge clk) disable iff (!rst_ni)
    fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(fill_o);
  endproperty
  assert property (fill_stable)
  else $error("fill dropped or changed before its handshake");

  property tx_stable;
    @(posedge clk) disable iff (!rst_ni)
    mac_tx_valid_o && !mac_tx_ready_i |=>
        mac_tx_valid_o && $stable(mac_tx_data_o) && $stable(mac_tx_keep_o) &&
        $stable(mac_tx_last_o) && $stable(mac_tx_abort_o);
  endproperty
  assert property (tx_stable)
  else $error("transmit beat dropped or changed before its handshake");

  // No gap inside a transmit frame
  property tx_no_underrun;
    @(posedge clk) disable iff (!rst_ni) tx_in_frame |-> mac_tx_valid_o;
  endproperty
  assert property (tx_no_underrun)
  else $error("transmit valid fell inside a frame");

  // Keep is full but on the last beat, where it is contiguous from bit 0
  property tx_keep_full;
    @(posedge clk) disable iff (!rst_ni) mac_tx_valid_o && !mac_tx_last_o |-> mac_tx_keep_o == 8'hFF;
  endproperty
  assert property (tx_keep_full)
  else $error("transmit keep not full on a beat before the last");

  property tx_keep_contiguous;
    @(posedge clk) disable iff (!rst_ni)
    mac_tx_valid_o && mac_tx_last_o |->
        mac_tx_keep_o != 8'h00 && ((mac_tx_keep_o & (mac_tx_keep_o + 8'd1)) == 8'h00);
  endproperty
  assert property (tx_keep_contiguous)
  else $error("transmit keep on the last beat not contiguous from bit 0");

  // Abort only on a last beat
  property tx_abort_last;
    @(posedge clk) disable iff (!rst_ni) mac_tx_valid_o && mac_tx_abort_o |-> mac_tx_last_o;
  endproperty
  assert property (tx_abort_last)
  else $error("transmit abort on a beat that is not the last");

  // The receive driver keeps the same rules
  property rx_keep_full;
    @(posedge clk) disable iff (!rst_ni) mac_rx_valid_i && !mac_rx_last_i |-> mac_rx_keep_i == 8'hFF;
  endproperty
  assert property (rx_keep_full)
  else $error("receive keep not full on a beat before the last");

endmodule
