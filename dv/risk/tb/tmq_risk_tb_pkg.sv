// Risk gate testbench types and record builders

package tmq_risk_tb_pkg;
  import tmq_risk_pkg::*;
  import tmq_risk_model_pkg::*;

  // Builders take plain integers of which the low bits count
  /* verilator lint_off UNUSEDSIGNAL */

  // The log class lives in this package rather than in a file of its own
  /* verilator lint_off DECLFILENAME */

  // Error count and progress lines shared by the testbench
  class tmq_risk_log;
    static int unsigned errors      = 0;
    static longint      cycle       = -1;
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

  // Ready behaviour of a sink
  typedef enum int {
    SINK_READY,
    SINK_RANDOM,
    SINK_HOLD
  } sink_mode_e;

  // Request records

  function automatic req_t make_request(req_kind_e kind, int unsigned instrument, side_e side,
                                        longint unsigned price, longint unsigned quantity);
    req_t request;
    request = '0;
    request.kind = kind;
    request.side = side;
    request.instrument = INSTR_W'(instrument);
    request.slot = {INSTR_W'(instrument), side};
    request.price = PRICE_W'(price);
    request.quantity = QTY_W'(quantity);
    return request;
  endfunction

  function automatic req_t new_request(int unsigned instrument, side_e side, longint unsigned price,
                                       longint unsigned quantity);
    return make_request(REQ_NEW, instrument, side, price, quantity);
  endfunction

  function automatic req_t replace_request(int unsigned instrument, side_e side,
                                           longint unsigned price, longint unsigned quantity);
    return make_request(REQ_REPLACE, instrument, side, price, quantity);
  endfunction

  function automatic req_t cancel_request(int unsigned instrument, side_e side);
    return make_request(REQ_CANCEL, instrument, side, 0, 0);
  endfunction

  // Ack and fill records as order entry sends them

  function automatic ack_t make_ack(int unsigned instrument, side_e side, ack_status_e status);
    ack_t ack;
    ack = '0;
    ack.slot = {INSTR_W'(instrument), side};
    ack.instrument = INSTR_W'(instrument);
    ack.side = side;
    ack.status = status;
    return ack;
  endfunction

  function automatic fill_t make_fill(int unsigned instrument, side_e side, longint quantity);
    fill_t fill;
    fill = '0;
    fill.instrument = INSTR_W'(instrument);
    fill.side = side;
    fill.quantity = QTY_W'(quantity);
    return fill;
  endfunction

  // Signed fill quantity of an execution: a bid buys, an ask sells
  function automatic longint executed(side_e side, longint unsigned quantity);
    return side == SIDE_BID ? longint'(quantity) : -longint'(quantity);
  endfunction

  function automatic string kind_text(req_kind_e kind);
    case (kind)
      REQ_NEW: return "new";
      REQ_REPLACE: return "replace";
      REQ_CANCEL: return "cancel";
      default: return "kind 0";
    endcase
  endfunction

  function automatic string request_text(req_t request);
    return $sformatf(
        "%s instr %0d %s slot %0d gen %0d seq %0d price %0d qty %0d",
        kind_text(
            request.kind
        ),
        request.instrument,
        request.side == SIDE_ASK ? "ask" : "bid",
        request.slot,
        request.generation,
        request.seq_num,
        request.price,
        request.quantity
    );
  endfunction

  function automatic string ack_text(ack_t ack);
    return $sformatf(
        "ack instr %0d %s slot %0d status %0d reason %0d reserved %08h",
        ack.instrument,
        ack.side == SIDE_ASK ? "ask" : "bid",
        ack.slot,
        ack.status,
        ack.reserved_low,
        ack.reserved
    );
  endfunction

  function automatic string fill_text(fill_t fill);
    return $sformatf(
        "fill instr %0d %s qty %0d reserved %06h",
        fill.instrument,
        fill.side == SIDE_ASK ? "ask" : "bid",
        fill.quantity,
        fill.reserved
    );
  endfunction

  function automatic string beat_text(stream_e stream, logic [PAYLOAD_W-1:0] data);
    case (stream)
      STREAM_REQUEST: return request_text(req_t'(data));
      STREAM_ACK: return ack_text(ack_t'(data[63:0]));
      default: return fill_text(fill_t'(data[63:0]));
    endcase
  endfunction

  function automatic string stream_name(int stream);
    case (stream)
      STREAM_REQUEST: return "request";
      STREAM_ACK: return "ack";
      default: return "fill";
    endcase
  endfunction

endpackage
