// Testbench types and stimulus helpers

package tmq_tb_pkg;
  import tmq_pkg::*;
  import tmq_model_pkg::*;

  // Instrument mixes
  typedef enum int {
    MIX_UNIFORM,
    MIX_HOT,
    MIX_SINGLE
  } mix_e;

  // Book shapes
  typedef enum int {
    SHAPE_NORMAL,
    SHAPE_BID_ONLY,
    SHAPE_ASK_ONLY,
    SHAPE_LOCKED,
    SHAPE_CROSSED,
    SHAPE_EMPTY,
    SHAPE_WIDE,
    SHAPE_THIN,
    SHAPE_HUGE_QTY,
    SHAPE_LOW_PRICE,
    SHAPE_HIGH_PRICE
  } shape_e;

  localparam int unsigned SHAPES = 11;

  // Counter indices in events_t order, the whole map although tests read only some
  /* verilator lint_off UNUSEDPARAM */
  localparam int CNT_ACCEPTED = 0;
  localparam int CNT_GAP = 1;
  localparam int CNT_STALE = 2;
  localparam int CNT_NO_FAIR = 3;
  localparam int CNT_QUOTED = 4;
  localparam int CNT_IN_FLIGHT = 5;
  localparam int CNT_UNCHANGED = 6;
  localparam int CNT_THROTTLED = 7;
  localparam int CNT_POSITION = 8;
  localparam int CNT_KILLED = 9;
  localparam int CNT_MODE_OFF = 10;
  localparam int CNT_REPLAYS = 11;
  localparam int CNT_DROPPED = 12;
  localparam int CNT_REJECTED = 13;
  localparam int CNT_RELEASED = 14;
  localparam int CNT_BAD_ACK = 15;
  localparam int CNT_REQUESTS = 16;
  localparam int CNT_ACKS = 17;
  localparam int CNT_FILLS = 18;
  localparam int CNT_OWED = 19;
  localparam int CNT_REPLAY_DROPPED = 20;
  localparam int CNT_STARVED = 21;
  localparam int CNT_OUTCOME_FIRST = CNT_STALE;
  localparam int CNT_OUTCOME_LAST = CNT_MODE_OFF;

  // Old name of index 11, read only by tests of the pending-quote store that the per-side
  // decision replaced
  localparam int CNT_SUPERSEDED = CNT_REPLAYS;
  /* verilator lint_on UNUSEDPARAM */

  localparam string COUNTER_NAMES[22] = '{
      "accepted",
      "gap",
      "out_stale",
      "out_no_fair",
      "out_quoted",
      "out_in_flight",
      "out_unchanged",
      "out_throttled",
      "out_position",
      "out_killed",
      "out_mode_off",
      "replays",
      "dropped",
      "rejected",
      "released",
      "bad_ack",
      "requests",
      "acks",
      "fills",
      "owed",
      "replay_dropped",
      "starved"
  };

  // Request as seen at the port
  typedef struct {
    req_t   req;
    longint valid_cycle;
    longint handshake_cycle;
  } req_log_t;

  // Book update as accepted at the port
  typedef struct {
    book_t  book;
    longint cycle;
  } book_log_t;

  // Two-sided record with one band, tokens unlimited
  function automatic record_t default_record();
    record_t rec;
    rec = '0;
    rec.mode = MODE_TWO_SIDED;
    rec.source = SOURCE_MID;
    rec.band_count = 3'd1;
    rec.half_spread = 32'd2 << 16;
    rec.skew = 32'd4 << 16;
    rec.widen = 32'd2 << 16;
    rec.base_size = 32'd100;
    rec.soft_limit = 32'd400;
    rec.hard_limit = 32'd1000;
    rec.lot = 32'd10;
    rec.tick[0] = 32'd1;
    rec.collar = '0;
    rec.threshold = '0;
    rec.token_depth = '0;
    rec.token_shift = '0;
    return rec;
  endfunction

  // Record with random legal fields
  function automatic record_t random_record();
    record_t rec;
    int unsigned bands;
    logic [31:0] edge_value;
    logic [31:0] grid;

    rec = default_record();
    rec.mode = mode_e'($urandom_range(1, 4));
    rec.source = source_e'($urandom_range(0, 2));
    rec.half_spread = $urandom_range(0, 40 << 16);
    rec.skew = $urandom_range(0, 64 << 16);
    rec.widen = $urandom_range(0, 16 << 16);
    rec.base_size = $urandom_range(1, 500);
    rec.hard_limit = $urandom_range(200, 3000);
    rec.soft_limit = $urandom_range(rec.hard_limit / 4, rec.hard_limit);
    rec.lot = $urandom_range(1, 25);
    rec.collar = ($urandom_range(0, 3) == 0) ? $urandom_range(5, 400) : 0;
    rec.threshold = $urandom_range(0, 3);

    // Bands: every edge a multiple of both neighbouring ticks
    bands = $urandom_range(1, 4);
    rec.band_count = 3'(bands);
    rec.tick = '0;
    rec.band_edge = '0;
    for (int b = 0; b < int'(bands); b++) rec.tick[b] = 32'(1 << $urandom_range(0, 3));
    edge_value = 32'd4000;
    for (int e = 0; e + 1 < int'(bands); e++) begin
      grid = (rec.tick[e] > rec.tick[e+1]) ? rec.tick[e] : rec.tick[e+1];
      edge_value = edge_value + grid * $urandom_range(200, 3000);
      edge_value = edge_value - (edge_value % grid);
      rec.band_edge[e] = edge_value;
    end
    return rec;
  endfunction

  // Book with the given shape around a mid price
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic book_t make_book(int unsigned instrument, logic [31:0] seq_value,
                                      shape_e shape, logic [31:0] mid);
    book_t book;
    logic [31:0] half;
    logic [31:0] bid_price;
    logic [31:0] ask_price;

    book = '0;
    book.instrument = INSTR_W'(instrument);
    book.seq_num = seq_value;
    half = $urandom_range(1, 6);

    case (shape)
      SHAPE_WIDE: half = $urandom_range(40, 400);
      SHAPE_THIN: half = 1;
      default: ;
    endcase

    bid_price = mid - half;
    ask_price = mid + half;
    if (shape == SHAPE_LOCKED) begin
      bid_price = mid;
      ask_price = mid;
    end
    if (shape == SHAPE_CROSSED) begin
      bid_price = mid + half;
      ask_price = mid - half;
    end
    if (shape == SHAPE_LOW_PRICE) begin
      bid_price = $urandom_range(1, 3);
      ask_price = bid_price + $urandom_range(1, 3);
    end
    if (shape == SHAPE_HIGH_PRICE) begin
      ask_price = 32'hFFFF_FFFF - $urandom_range(0, 3);
      bid_price = ask_price - $urandom_range(1, 4);
    end

    // Levels step away from the touch
    for (int l = 0; l < 3; l++) begin
      book.bid[l].price = bid_price - 32'(l);
      book.ask[l].price = ask_price + 32'(l);
      book.bid[l].quantity = $urandom_range(1, 2000);
      book.ask[l].quantity = $urandom_range(1, 2000);
      if (shape == SHAPE_HUGE_QTY) begin
        book.bid[l].quantity = 32'hFFFF_FFFF - $urandom_range(0, 7);
        book.ask[l].quantity = 32'hFFFF_FFFF - $urandom_range(0, 7);
      end
    end

    // Empty levels
    if (shape == SHAPE_BID_ONLY || shape == SHAPE_EMPTY) book.ask = '0;
    if (shape == SHAPE_ASK_ONLY || shape == SHAPE_EMPTY) book.bid = '0;
    if (shape == SHAPE_NORMAL && $urandom_range(0, 7) == 0) begin
      book.bid[2].quantity = '0;
      book.ask[1].quantity = '0;
    end
    return book;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Random shape, mostly normal books
  function automatic shape_e draw_shape(int unsigned odd_permille);
    if ($urandom_range(0, 999) >= odd_permille) return SHAPE_NORMAL;
    return shape_e'($urandom_range(1, SHAPES - 1));
  endfunction

  // The helper classes live in this package rather than in files of their own
  /* verilator lint_off DECLFILENAME */

  // Error count and progress lines. Class methods keep one copy of the code where the
  // simulator would otherwise inline it at every call.
  class tmq_tb_log;
    static int unsigned errors = 0;
    static longint      cycle  = -1;

    static function void fail(string message);
      errors++;
      $display("[%0d] ERROR %s", cycle, message);
    endfunction

    static function void note(string message);
      $display("[%0d] %s", cycle, message);
    endfunction
  endclass

  // Desired quote of one side from the reference model
  class tmq_tb_model;
    // The other fields of the model's quote are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    static function void side_quote(book_t book, record_t rec, logic signed [31:0] position,
                                    side_e side, output bit enable, output logic [31:0] price,
                                    output logic [31:0] quantity);
      quote_t quote;
      quote = model_quote(book, rec, position);
      if (side == SIDE_BID) begin
        enable = quote.bid.enable;
        price = quote.bid.price;
        quantity = quote.bid.size;
      end else begin
        enable = quote.ask.enable;
        price = quote.ask.price;
        quantity = quote.ask.size;
      end
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */
  endclass

  // Side as text
  function automatic string side_name(side_e side);
    return (side == SIDE_BID) ? "bid" : "ask";
  endfunction

  // Request as text
  function automatic string req_text(req_t req);
    string kind;
    case (req.kind)
      REQ_NEW: kind = "new";
      REQ_REPLACE: kind = "replace";
      REQ_CANCEL: kind = "cancel";
      default: kind = "none";
    endcase
    return $sformatf(
        "%s %s instr %0d slot %0d gen %0d seq %0d price %0d qty %0d",
        kind,
        side_name(
            req.side
        ),
        req.instrument,
        req.slot,
        req.generation,
        req.seq_num,
        req.price,
        req.quantity
    );
  endfunction

endpackage
