// Builder testbench types and message builders

package tmq_book_tb_pkg;
  import tmq_book_pkg::*;
  import tmq_book_model_pkg::*;

  // Builders take plain integers of which the low bits count
  /* verilator lint_off UNUSEDSIGNAL */

  // The log class lives in this package rather than in a file of its own
  /* verilator lint_off DECLFILENAME */

  // Error count and progress lines shared by the testbench
  class tmq_book_log;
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

  // Ready behavior of the record sink
  typedef enum int {
    SINK_READY,
    SINK_RANDOM,
    SINK_HOLD
  } sink_mode_e;

  // One record as the sink saw it
  typedef struct {
    book_t  record;
    longint valid_cycle;
    longint handshake_cycle;
  } sink_entry_t;

  // One record that the model predicts, with the entry that published it
  typedef struct {
    book_t  record;
    longint source_cycle;
    bit     replace;
    bit     command;
    int     kind;
  } expected_t;

  // Messages, with feed_seq left for the feed to stamp

  function automatic msg_t make_msg(msg_kind_e kind, int unsigned instrument, side_e side,
                                    logic [REF_W-1:0] reference, logic [REF_W-1:0] new_reference,
                                    price_t price, quantity_t quantity);
    msg_t msg;
    msg = '0;
    msg.kind = kind;
    msg.instrument = INSTR_W'(instrument);
    msg.side = side;
    msg.reference = reference;
    msg.new_reference = new_reference;
    msg.price = price;
    msg.quantity = quantity;
    return msg;
  endfunction

  function automatic msg_t add_msg(int unsigned instrument, side_e side,
                                   logic [REF_W-1:0] reference, price_t price, quantity_t quantity);
    return make_msg(KIND_ADD, instrument, side, reference, '0, price, quantity);
  endfunction

  function automatic msg_t execute_msg(int unsigned instrument, logic [REF_W-1:0] reference,
                                       quantity_t quantity);
    return make_msg(KIND_EXECUTE, instrument, SIDE_BID, reference, '0, '0, quantity);
  endfunction

  function automatic msg_t cancel_msg(int unsigned instrument, logic [REF_W-1:0] reference,
                                      quantity_t quantity);
    return make_msg(KIND_CANCEL, instrument, SIDE_BID, reference, '0, '0, quantity);
  endfunction

  function automatic msg_t delete_msg(int unsigned instrument, logic [REF_W-1:0] reference);
    return make_msg(KIND_DELETE, instrument, SIDE_BID, reference, '0, '0, '0);
  endfunction

  function automatic msg_t replace_msg(int unsigned instrument, logic [REF_W-1:0] reference,
                                       logic [REF_W-1:0] new_reference, price_t price,
                                       quantity_t quantity);
    return make_msg(KIND_REPLACE, instrument, SIDE_BID, reference, new_reference, price, quantity);
  endfunction

  function automatic msg_t clear_msg(int unsigned instrument);
    return make_msg(KIND_CLEAR, instrument, SIDE_BID, '0, '0, '0, '0);
  endfunction

  // Message of a kind number the enum does not name
  function automatic msg_t kind_msg(int unsigned kind, int unsigned instrument,
                                    logic [REF_W-1:0] reference, quantity_t quantity);
    msg_t msg;
    msg = make_msg(KIND_ADD, instrument, SIDE_BID, reference, '0, 32'd100, quantity);
    msg.kind = msg_kind_e'(kind[2:0]);
    return msg;
  endfunction

  // The index-th reference (from 0) whose fold lands in set; index must stay below 2^set_bits - 1
  function automatic logic [REF_W-1:0] reference_in_set(int unsigned set, int unsigned index,
                                                        int unsigned set_bits);
    logic [REF_W-1:0] high;
    high = REF_W'(index + 1);
    return (high << set_bits) | (REF_W'(index + 1) ^ REF_W'(set));
  endfunction

  function automatic string msg_text(msg_t msg);
    string kind_name;
    case (int'(msg.kind))
      0: kind_name = "add";
      1: kind_name = "execute";
      2: kind_name = "cancel";
      3: kind_name = "delete";
      4: kind_name = "replace";
      5: kind_name = "clear";
      default: kind_name = $sformatf("kind %0d", msg.kind);
    endcase
    return $sformatf(
        "%s instr %0d %s seq %0d ref %0h new %0h price %0d qty %0d",
        kind_name,
        msg.instrument,
        msg.side == SIDE_ASK ? "ask" : "bid",
        msg.feed_seq,
        msg.reference,
        msg.new_reference,
        msg.price,
        msg.quantity
    );
  endfunction

endpackage
