// Gate credit invariants for the proof harnesses

module tmq_risk_formal_credit
  import tmq_risk_pkg::*;
#(
    parameter int unsigned REQUEST_DEPTH = 2,
    parameter int unsigned ACK_DEPTH = 2,
    parameter int unsigned FILL_DEPTH = 2
) (
    input logic                                        running,
    input logic                             [7:0]      request_credit,
    input logic                             [7:0]      ack_credit,
    input logic                             [7:0]      fill_credit,
    input logic                             [7:0]      pending,
    input logic                             [7:0][7:0] older,
    input logic                             [2:0]      ready,
    input event_t                                      issued,
    input tmq_risk_state_pkg::stage_event_t [2:0]      stage,
    input outcome_t                                    outcome,
    input logic                             [7:0]      req_count,
    input logic                             [7:0]      ack_count,
    input logic                             [7:0]      fill_count,
    input logic                             [7:0]      req_head,
    input logic                             [7:0]      ack_head,
    input logic                             [7:0]      fill_head,
    input logic                             [7:0]      req_tail,
    input logic                             [7:0]      ack_tail,
    input logic                             [7:0]      fill_tail,
    input logic                                        req_valid,
    input logic                                        ack_valid,
    input logic                                        fill_valid
);

  localparam int unsigned ACK_ENTRIES = REQUEST_DEPTH + ACK_DEPTH;
  localparam int unsigned REQUEST_SLOTS = 2 ** $clog2(REQUEST_DEPTH);
  localparam int unsigned ACK_SLOTS = 2 ** $clog2(ACK_ENTRIES);
  localparam int unsigned FILL_SLOTS = 2 ** $clog2(FILL_DEPTH);
  localparam int unsigned ENTRIES = 8;
  localparam int unsigned ENTRY_CONVERT = 0;
  localparam int unsigned ENTRY_ACK = 1;
  localparam int unsigned ENTRY_FILL = 3;
  localparam int unsigned ENTRY_REQUEST = 6;

  // Count the events of one kind between intake and the write stage
  function automatic int unsigned held(event_kind_e kind);
    int unsigned total;
    total = 32'(issued.valid && issued.kind == kind);
    for (int unsigned n = 0; n < 3; n++) begin
      total += 32'(stage[n].valid && stage[n].kind == kind);
    end
    return total;
  endfunction

  function automatic int unsigned entries(int unsigned first, int unsigned count);
    int unsigned total;
    total = 0;
    for (int unsigned n = 0; n < count; n++) total += 32'(pending[first+n]);
    return total;
  endfunction

  int unsigned requests_held;
  int unsigned answers_held;
  int unsigned fills_held;

  // Sum the holders of each credit. A request holds a request credit until it leaves the port,
  // is rejected or is converted, and an ack credit until it leaves the request port or its
  // reject leaves the ack port. An ack or fill holds its own credit until it leaves its port.
  always_comb begin
    requests_held = entries(ENTRY_REQUEST, 2) + held(EVENT_REQUEST) +
        32'(outcome.valid && outcome.kind inside {OUTCOME_PASS, OUTCOME_REJECT} &&
            !outcome.converted) + 32'(req_count) + 32'(req_valid);
    answers_held = entries(ENTRY_REQUEST, 2) + entries(ENTRY_ACK, 2) + entries(ENTRY_CONVERT, 1) +
        held(EVENT_REQUEST) + held(EVENT_ACK) + held(EVENT_KILL) +
        32'(outcome.valid && outcome.kind inside {OUTCOME_PASS, OUTCOME_REJECT, OUTCOME_ACK}) +
        32'(req_count) + 32'(req_valid) + 32'(ack_count) + 32'(ack_valid);
    fills_held = entries(ENTRY_FILL, 2) + held(EVENT_FILL) +
        32'(outcome.valid && outcome.kind == OUTCOME_FILL) + 32'(fill_count) + 32'(fill_valid);
  end

  // Every credit is held by exactly one entry, a stream is open only with credit and a free
  // entry, pending entries keep a strict order, and each FIFO's tail is its count past its head.
  // The FIFOs round their storage up to a power of two, over which their pointers wrap.
  always_comb begin
    if (running) begin
      assert (32'(request_credit) + requests_held == REQUEST_DEPTH);
      assert (32'(ack_credit) + answers_held == ACK_ENTRIES);
      assert (32'(fill_credit) + fills_held == FILL_DEPTH);
      if (ready[0]) begin
        assert (request_credit != '0 && ack_credit > 8'(ready[1]));
        assert (!(pending[ENTRY_REQUEST] && pending[ENTRY_REQUEST+1]));
      end
      if (ready[1]) begin
        assert (ack_credit != '0);
        assert (!(pending[ENTRY_ACK] && pending[ENTRY_ACK+1]));
      end
      if (ready[2]) begin
        assert (fill_credit != '0);
        assert (!(pending[ENTRY_FILL] && pending[ENTRY_FILL+1]));
      end

      for (int unsigned i = 0; i < ENTRIES; i++) begin
        for (int unsigned j = 0; j < ENTRIES; j++) begin
          if (i != j && pending[i] && pending[j]) begin
            assert (older[i][j] != older[j][i]);
            for (int unsigned k = 0; k < ENTRIES; k++) begin
              if (pending[k] && older[i][j] && older[j][k]) assert (older[i][k]);
            end
          end
        end
      end

      assert (req_tail == 8'((req_head + req_count) % REQUEST_SLOTS));
      assert (ack_tail == 8'((ack_head + ack_count) % ACK_SLOTS));
      assert (fill_tail == 8'((fill_head + fill_count) % FILL_SLOTS));
    end
  end

endmodule
