// Builder into engine chain testbench

module tmq_book_chain_tb;
  timeunit 1ns; timeprecision 1ps;

  // The bench ignores the outputs it checks nothing about, and instrument arguments are plain
  // integers of which the low bits count
  /* verilator lint_off UNUSEDSIGNAL */

  import tmq_tb_pkg::*;

  typedef tmq_book_pkg::msg_t msg_t;
  typedef tmq_book_pkg::book_t book_t;

  localparam int unsigned DETAIL_LIMIT = 10;
  localparam int unsigned QUIET_CYCLES = 400;

  // Clock at 575 MHz, period 1.739 ns
  logic clk = 1'b0;
  always begin
    #0.870 clk = 1'b1;
    #0.869 clk = 1'b0;
  end

  // Reset falls just after time 0 so that flops with an asynchronous reset see an edge
  logic rst_ni = 1'b1;
  initial #0.1 rst_ni = 1'b0;

  longint clock_count = 0;
  always @(posedge clk) clock_count <= clock_count + 1;

  // Builder ports
  logic msg_valid = 1'b0;
  logic msg_ready;
  msg_t msg_data = '0;
  logic record_valid;
  logic record_ready;
  book_t record_data;

  // Engine ports
  logic fill_ready;
  logic req_valid;
  logic req_ready = 1'b1;
  tmq_pkg::req_t req_data;
  logic ack_valid;
  logic ack_ready;
  tmq_pkg::ack_t ack_data;

  // Configuration ports, builder first
  logic book_awvalid;
  logic book_awready;
  logic [11:0] book_awaddr;
  logic [2:0] book_awprot;
  logic book_wvalid;
  logic book_wready;
  logic [31:0] book_wdata;
  logic [3:0] book_wstrb;
  logic book_bvalid;
  logic book_bready;
  logic [1:0] book_bresp;
  logic book_arvalid;
  logic book_arready;
  logic [11:0] book_araddr;
  logic [2:0] book_arprot;
  logic book_rvalid;
  logic book_rready;
  logic [31:0] book_rdata;
  logic [1:0] book_rresp;
  logic engine_awvalid;
  logic engine_awready;
  logic [11:0] engine_awaddr;
  logic [2:0] engine_awprot;
  logic engine_wvalid;
  logic engine_wready;
  logic [31:0] engine_wdata;
  logic [3:0] engine_wstrb;
  logic engine_bvalid;
  logic engine_bready;
  logic [1:0] engine_bresp;
  logic engine_arvalid;
  logic engine_arready;
  logic [11:0] engine_araddr;
  logic [2:0] engine_arprot;
  logic engine_rvalid;
  logic engine_rready;
  logic [31:0] engine_rdata;
  logic [1:0] engine_rresp;

  tmq_book_top u_builder (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .msg_valid_i  (msg_valid),
      .msg_ready_o  (msg_ready),
      .msg_i        (msg_data),
      .book_valid_o (record_valid),
      .book_ready_i (record_ready),
      .book_o       (record_data),
      .s_axi_awvalid(book_awvalid),
      .s_axi_awready(book_awready),
      .s_axi_awaddr (book_awaddr),
      .s_axi_awprot (book_awprot),
      .s_axi_wvalid (book_wvalid),
      .s_axi_wready (book_wready),
      .s_axi_wdata  (book_wdata),
      .s_axi_wstrb  (book_wstrb),
      .s_axi_bvalid (book_bvalid),
      .s_axi_bready (book_bready),
      .s_axi_bresp  (book_bresp),
      .s_axi_arvalid(book_arvalid),
      .s_axi_arready(book_arready),
      .s_axi_araddr (book_araddr),
      .s_axi_arprot (book_arprot),
      .s_axi_rvalid (book_rvalid),
      .s_axi_rready (book_rready),
      .s_axi_rdata  (book_rdata),
      .s_axi_rresp  (book_rresp)
  );

  tmq_top u_engine (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .book_valid_i (record_valid),
      .book_ready_o (record_ready),
      .book_i       (record_data),
      .fill_valid_i (1'b0),
      .fill_ready_o (fill_ready),
      .fill_i       ('0),
      .req_valid_o  (req_valid),
      .req_ready_i  (req_ready),
      .req_o        (req_data),
      .ack_valid_i  (ack_valid),
      .ack_ready_o  (ack_ready),
      .ack_i        (ack_data),
      .s_axi_awvalid(engine_awvalid),
      .s_axi_awready(engine_awready),
      .s_axi_awaddr (engine_awaddr),
      .s_axi_awprot (engine_awprot),
      .s_axi_wvalid (engine_wvalid),
      .s_axi_wready (engine_wready),
      .s_axi_wdata  (engine_wdata),
      .s_axi_wstrb  (engine_wstrb),
      .s_axi_bvalid (engine_bvalid),
      .s_axi_bready (engine_bready),
      .s_axi_bresp  (engine_bresp),
      .s_axi_arvalid(engine_arvalid),
      .s_axi_arready(engine_arready),
      .s_axi_araddr (engine_araddr),
      .s_axi_arprot (engine_arprot),
      .s_axi_rvalid (engine_rvalid),
      .s_axi_rready (engine_rready),
      .s_axi_rdata  (engine_rdata),
      .s_axi_rresp  (engine_rresp)
  );

  // Bus-functional models of the engine's testbench
  tmq_order_entry u_oe (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .cycle_i    (clock_count),
      .req_valid_i(req_valid),
      .req_ready_i(req_ready),
      .req_i      (req_data),
      .ack_valid_o(ack_valid),
      .ack_ready_i(ack_ready),
      .ack_o      (ack_data)
  );

  tmq_axi_master u_engine_axi (
      .clk    (clk),
      .cycle_i(clock_count),
      .awvalid(engine_awvalid),
      .awready(engine_awready),
      .awaddr (engine_awaddr),
      .awprot (engine_awprot),
      .wvalid (engine_wvalid),
      .wready (engine_wready),
      .wdata  (engine_wdata),
      .wstrb  (engine_wstrb),
      .bvalid (engine_bvalid),
      .bready (engine_bready),
      .bresp  (engine_bresp),
      .arvalid(engine_arvalid),
      .arready(engine_arready),
      .araddr (engine_araddr),
      .arprot (engine_arprot),
      .rvalid (engine_rvalid),
      .rready (engine_rready),
      .rdata  (engine_rdata),
      .rresp  (engine_rresp)
  );

  tmq_axi_master u_book_axi (
      .clk    (clk),
      .cycle_i(clock_count),
      .awvalid(book_awvalid),
      .awready(book_awready),
      .awaddr (book_awaddr),
      .awprot (book_awprot),
      .wvalid (book_wvalid),
      .wready (book_wready),
      .wdata  (book_wdata),
      .wstrb  (book_wstrb),
      .bvalid (book_bvalid),
      .bready (book_bready),
      .bresp  (book_bresp),
      .arvalid(book_arvalid),
      .arready(book_arready),
      .araddr (book_araddr),
      .arprot (book_arprot),
      .rvalid (book_rvalid),
      .rready (book_rready),
      .rdata  (book_rdata),
      .rresp  (book_rresp)
  );

  // Order that the random feed holds resting
  typedef struct {
    longint              reference;
    tmq_book_pkg::side_e side;
    logic [31:0]         price;
    logic [31:0]         quantity;
  } resting_t;

  // Feed and expectations
  msg_t feed_queue[$];
  logic [31:0] feed_seq = 0;
  longint messages_accepted = 0;
  book_t expected_records[$];
  book_t latest[int unsigned];
  book_t record_by_key[longint];
  tmq_pkg::record_t engine_record;
  int unsigned configured[$];
  int unsigned emptied[$];

  // Results
  string phase = "start";
  int unsigned checks = 0;
  int unsigned record_checks = 0;
  int unsigned request_checks = 0;
  int unsigned mismatches = 0;
  longint records_seen = 0;
  longint empty_records = 0;
  longint requests_seen = 0;
  int passed = 0;
  int failed = 0;

  // Queue a predicted record, and keep it as its instrument's latest book
  function automatic void expect_record(book_t book);
    expected_records.push_back(book);
    latest[int'(book.instrument)] = book;
    record_by_key[record_key(book.instrument, book.seq_num[23:0])] = book;
  endfunction

  // Builder reference model, fed every message at its handshake
  tmq_book_model_pkg::tmq_book_model book_model;

  function automatic void chain_model_reset();
    if (book_model == null) book_model = new(tmq_book_pkg::CFG_DEFAULT);
    else book_model.reset();
  endfunction

  function automatic void take_published();
    while (book_model.published.size() != 0) expect_record(book_model.published.pop_front());
  endfunction

  function automatic void predict_message(msg_t msg);
    book_model.message(msg);
    take_published();
  endfunction

  function automatic void predict_clear_command(int unsigned instrument);
    book_model.clear_command(instrument);
    take_published();
  endfunction

  function automatic void mismatch(string message);
    mismatches++;
    if (mismatches <= DETAIL_LIMIT) $display("  [%0d] %s: %s", clock_count, phase, message);
  endfunction

  function automatic string record_text(book_t book);
    string text;
    text = $sformatf("instr %0d seq %0d bid", book.instrument, book.seq_num);
    for (int l = 0; l < 3; l++)
    text = {text, $sformatf(" %0d@%0d", book.bid[l].quantity, book.bid[l].price)};
    text = {text, " ask"};
    for (int l = 0; l < 3; l++)
    text = {text, $sformatf(" %0d@%0d", book.ask[l].quantity, book.ask[l].price)};
    return text;
  endfunction

  function automatic longint record_key(logic [9:0] instrument, logic [23:0] sequence_low);
    return longint'({instrument, sequence_low});
  endfunction

  // Drive queued messages, each held until its handshake
  initial begin
    forever begin
      @(negedge clk);
      if (!msg_valid && feed_queue.size() != 0) begin
        msg_data  = feed_queue.pop_front();
        msg_valid = 1'b1;
      end
      @(posedge clk);
      if (msg_valid && msg_ready && rst_ni) begin
        predict_message(msg_data);
        messages_accepted++;
        @(negedge clk);
        msg_valid = 1'b0;
        msg_data  = '0;
      end
    end
  end

  // Compare every record that enters the engine with the next prediction
  always @(posedge clk) begin
    if (rst_ni && record_valid && record_ready) begin
      records_seen++;
      if (record_data.bid[0].quantity == 0 && record_data.ask[0].quantity == 0) empty_records++;
      record_checks++;
      if (expected_records.size() == 0) begin
        mismatch($sformatf("record with none expected: %s", record_text(record_data)));
      end else begin
        book_t want;
        want = expected_records.pop_front();
        if (record_data !== want) begin
          mismatch($sformatf("record %s, expected %s", record_text(record_data), record_text(want)
                   ));
        end
      end
    end
  end

  // Every new or replace keeps clear of the touch of the book that produced it
  always @(posedge clk) begin
    if (rst_ni && req_valid && req_ready) begin
      requests_seen++;
      if (req_data.kind == tmq_pkg::REQ_NEW || req_data.kind == tmq_pkg::REQ_REPLACE) begin
        longint key;
        book_t  book;
        key = record_key(req_data.instrument, req_data.seq_num);
        request_checks++;
        if (!record_by_key.exists(key)) begin
          mismatch($sformatf("request from no record the builder sent: %s", req_text(req_data)));
        end else begin
          book = record_by_key[key];
          if (req_data.side == tmq_pkg::SIDE_BID && book.ask[0].quantity != 0 &&
              req_data.price >= book.ask[0].price) begin
            mismatch(
                $sformatf(
                "bid at or above the best ask: %s, book %s", req_text(req_data), record_text(book)
                ));
          end
          if (req_data.side == tmq_pkg::SIDE_ASK && book.bid[0].quantity != 0 &&
              req_data.price <= book.bid[0].price) begin
            mismatch(
                $sformatf(
                "ask at or below the best bid: %s, book %s", req_text(req_data), record_text(book)
                ));
          end
        end
      end
    end
  end

  // Message builders

  // Price on a side of the mid, from one to range increments away
  function automatic logic [31:0] away_from(logic [31:0] mid, tmq_book_pkg::side_e side,
                                            int unsigned range);
    if (side == tmq_book_pkg::SIDE_BID) return mid - 32'($urandom_range(range, 1));
    return mid + 32'($urandom_range(range, 1));
  endfunction

  function automatic msg_t make_msg(tmq_book_pkg::msg_kind_e kind, int unsigned instrument,
                                    tmq_book_pkg::side_e side, longint reference,
                                    logic [31:0] price, logic [31:0] quantity);
    msg_t msg;
    msg = '0;
    msg.kind = kind;
    msg.instrument = 10'(instrument);
    msg.side = side;
    msg.reference = 64'(reference);
    msg.price = price;
    msg.quantity = quantity;
    return msg;
  endfunction

  task automatic send(msg_t msg);
    feed_seq++;
    msg.feed_seq = feed_seq;
    feed_queue.push_back(msg);
  endtask

  task automatic add(int unsigned instrument, tmq_book_pkg::side_e side, longint reference,
                     logic [31:0] price, logic [31:0] quantity);
    send(make_msg(tmq_book_pkg::KIND_ADD, instrument, side, reference, price, quantity));
  endtask

  task automatic reduce(tmq_book_pkg::msg_kind_e kind, int unsigned instrument, longint reference,
                        logic [31:0] quantity);
    send(make_msg(kind, instrument, tmq_book_pkg::SIDE_BID, reference, '0, quantity));
  endtask

  task automatic replace(int unsigned instrument, longint reference, longint new_reference,
                         logic [31:0] price, logic [31:0] quantity);
    msg_t msg;
    msg = make_msg(tmq_book_pkg::KIND_REPLACE, instrument, tmq_book_pkg::SIDE_BID, reference, price,
                   quantity);
    msg.new_reference = 64'(new_reference);
    send(msg);
  endtask

  task automatic clear_message(int unsigned instrument);
    send(make_msg(tmq_book_pkg::KIND_CLEAR, instrument, tmq_book_pkg::SIDE_BID, 0, '0, '0));
  endtask

  // Wait until the feed is empty and no record, request or ack has moved for a while
  task automatic settle();
    longint quiet_since;
    longint waited;
    quiet_since = clock_count;
    waited = 0;
    while (clock_count - quiet_since < longint'(QUIET_CYCLES) && waited < 400000) begin
      @(negedge clk);
      waited++;
      if (feed_queue.size() != 0 || msg_valid || record_valid || req_valid || ack_valid ||
          u_oe.ack_queue.size() != 0) begin
        quiet_since = clock_count;
      end
    end
    if (clock_count - quiet_since < longint'(QUIET_CYCLES)) mismatch("traffic never settled");
  endtask

  // Reset both blocks together and wait for both to take traffic
  task automatic reset_both();
    int unsigned waited;
    @(negedge clk);
    rst_ni = 1'b0;
    repeat (5) @(negedge clk);
    rst_ni = 1'b1;
    waited = 0;
    while (!(msg_ready && record_ready) && waited < 20000) begin
      @(negedge clk);
      if (feed_queue.size() == 0 && !msg_valid) begin
        waited++;
      end
    end
    $display("[%0d] chain: both blocks initialized after %0d cycles", clock_count, waited);
  endtask

  // Stage the default record for every instrument in use and commit it
  task automatic configure_engine(int unsigned instruments[$]);
    engine_record = default_record();
    engine_record.lot = 32'd1;
    u_engine_axi.write_window(engine_record);
    foreach (instruments[n]) begin
      u_engine_axi.write_ok(tmq_pkg::REG_STAGE, 32'(instruments[n]));
      u_engine_axi.wait_not_busy();
    end
    begin
      longint commit_cycle;
      u_engine_axi.commit(commit_cycle);
    end
    repeat (30) @(negedge clk);
    $display("[%0d] chain: engine configured for %0d instruments, two-sided", clock_count,
             instruments.size());
  endtask

  // Compare the quotes resting at order entry with the engine model's quote of the latest book
  function automatic void check_quotes();
    foreach (configured[n]) begin
      int unsigned instrument;
      tmq_pkg::book_t book;
      tmq_model_pkg::quote_t quote;
      bit enable[2];
      logic [31:0] price[2];
      logic [31:0] size[2];
      bit empty;
      instrument = configured[n];
      book = latest.exists(instrument) ? tmq_pkg::book_t'(latest[instrument]) : '0;
      empty = book.bid[0].quantity == 0 && book.ask[0].quantity == 0;
      if (instrument inside {emptied}) begin
        checks++;
        if (!empty) mismatch($sformatf("instr %0d should be empty in the model", instrument));
      end
      quote  = tmq_model_pkg::model_quote(book, engine_record, '0);
      enable = '{quote.bid.enable, quote.ask.enable};
      price  = '{quote.bid.price, quote.ask.price};
      size   = '{quote.bid.size, quote.ask.size};
      for (int s = 0; s < 2; s++) begin
        string where;
        where = $sformatf("instr %0d %s", instrument, (s == 0) ? "bid" : "ask");
        checks++;
        if (u_oe.book_orders[instrument][s].live != enable[s]) begin
          mismatch($sformatf(
                   "%s live %0d, model wants %0d for %s",
                   where,
                   u_oe.book_orders[instrument][s].live,
                   enable[s],
                   record_text(
                       book_t'(book)
                   )
                   ));
        end else if (enable[s] && (u_oe.book_orders[instrument][s].price != price[s] ||
                                   u_oe.book_orders[instrument][s].quantity != size[s])) begin
          mismatch($sformatf(
                   "%s resting %0d@%0d, model wants %0d@%0d",
                   where,
                   u_oe.book_orders[instrument][s].quantity,
                   u_oe.book_orders[instrument][s].price,
                   size[s],
                   price[s]
                   ));
        end
        if ((empty || instrument inside {emptied}) && u_oe.book_orders[instrument][s].live) begin
          mismatch($sformatf("%s still live on an empty book", where));
        end
        if (u_oe.book_orders[instrument][s].live && book.bid[0].quantity != 0 &&
            book.ask[0].quantity != 0) begin
          if (s == 0 && u_oe.book_orders[instrument][s].price >= book.ask[0].price) begin
            mismatch($sformatf("%s at or above the best ask %0d", where, book.ask[0].price));
          end
          if (s == 1 && u_oe.book_orders[instrument][s].price <= book.bid[0].price) begin
            mismatch($sformatf("%s at or below the best bid %0d", where, book.bid[0].price));
          end
        end
      end
    end
  endfunction

  task automatic start_phase(string name);
    phase = name;
    mismatches = 0;
    checks = 0;
    record_checks = 0;
    request_checks = 0;
    $display("[%0d] chain: %s", clock_count, name);
  endtask

  task automatic end_phase();
    settle();
    checks += record_checks + request_checks;
    record_checks  = 0;
    request_checks = 0;
    checks++;
    if (expected_records.size() != 0) begin
      mismatch($sformatf("%0d predicted records never arrived", expected_records.size()));
    end
    check_quotes();
    $display(
        "[%0d] chain: %s: %0d messages, %0d records (%0d empty), %0d requests, %0d checks, %0d mismatches",
        clock_count, phase, messages_accepted, records_seen, empty_records, requests_seen, checks,
        mismatches);
    if (mismatches == 0 && checks != 0) passed++;
    else failed++;
  endtask

  // Books built by adds, then changed by executes, cancels, deletes and replaces
  task automatic phase_directed();
    start_phase("directed books");

    // Build four levels a side on instrument 3, then trade at the touch
    for (longint l = 0; l < 4; l++) begin
      add(3, tmq_book_pkg::SIDE_BID, longint'(300 + l), 32'(10000 - 2 * l), 32'(100 + l));
      add(3, tmq_book_pkg::SIDE_ASK, longint'(310 + l), 32'(10010 + 2 * l), 32'(200 + l));
    end
    add(3, tmq_book_pkg::SIDE_BID, 320, 32'd10000, 32'd50);
    reduce(tmq_book_pkg::KIND_EXECUTE, 3, 300, 32'd40);
    reduce(tmq_book_pkg::KIND_CANCEL, 3, 310, 32'd200);
    replace(3, 311, 330, 32'd10008, 32'd90);
    reduce(tmq_book_pkg::KIND_DELETE, 3, 303, '0);

    // Replace at the same price on instrument 7, then clear its book
    for (longint l = 0; l < 3; l++) begin
      add(7, tmq_book_pkg::SIDE_BID, longint'(700 + l), 32'(5000 - l), 32'd30);
      add(7, tmq_book_pkg::SIDE_ASK, longint'(710 + l), 32'(5004 + l), 32'd30);
    end
    replace(7, 710, 720, 32'd5004, 32'd45);
    clear_message(7);

    // Make instrument 12 inexact by deleting an unknown order
    for (longint l = 0; l < 3; l++) begin
      add(12, tmq_book_pkg::SIDE_BID, longint'(1200 + l), 32'(800 - l), 32'd5);
      add(12, tmq_book_pkg::SIDE_ASK, longint'(1210 + l), 32'(806 + l), 32'd5);
    end
    reduce(tmq_book_pkg::KIND_DELETE, 12, 1299, '0);

    // Empty the best ask of instrument 20 by executes, then move its best bid by a replace
    for (longint l = 0; l < 3; l++) begin
      add(20, tmq_book_pkg::SIDE_BID, longint'(2000 + l), 32'(20000 - 5 * l), 32'd70);
      add(20, tmq_book_pkg::SIDE_ASK, longint'(2010 + l), 32'(20020 + 5 * l), 32'd70);
    end
    add(20, tmq_book_pkg::SIDE_ASK, 2013, 32'd20040, 32'd10);
    reduce(tmq_book_pkg::KIND_EXECUTE, 20, 2010, 32'd30);
    reduce(tmq_book_pkg::KIND_EXECUTE, 20, 2010, 32'd40);
    replace(20, 2000, 2020, 32'd20010, 32'd15);
    emptied = '{7, 12};
    end_phase();
  endtask

  // Clear one instrument by a command through the builder's configuration port
  task automatic phase_clear_command();
    start_phase("clear command");
    for (longint l = 0; l < 3; l++) begin
      add(25, tmq_book_pkg::SIDE_BID, longint'(2500 + l), 32'(3000 - l), 32'd12);
      add(25, tmq_book_pkg::SIDE_ASK, longint'(2510 + l), 32'(3003 + l), 32'd12);
    end
    settle();
    u_book_axi.write_ok(tmq_book_pkg::ADDR_CLEAR, 32'd25);
    predict_clear_command(25);
    add(3, tmq_book_pkg::SIDE_BID, 340, 32'd10001, 32'd20);
    emptied.push_back(25);
    end_phase();
  endtask

  // Random adds, trades and replaces over a few instruments, as a correct feed sends them
  task automatic phase_random(int unsigned messages);
    longint next_reference;
    resting_t resting[4][$];
    int unsigned instruments[4];
    logic [31:0] mids[4];
    start_phase("random traffic");

    // Keep the mids of the directed books, so no book crosses
    instruments = '{3, 20, 31, 40};
    mids = '{32'd10005, 32'd20010, 32'd41000, 32'd50000};
    next_reference = 100000;
    for (int unsigned n = 0; n < messages; n++) begin
      int unsigned slot;
      int unsigned instrument;
      int unsigned pick;
      int unsigned held;
      logic [31:0] mid;
      slot = $urandom_range(3);
      instrument = instruments[slot];
      mid = mids[slot];
      held = resting[slot].size();
      pick = $urandom_range(99);

      // Keep the books thin, so the touch moves often
      if (held > 16 && pick < 40) pick += 40;
      if (pick < 40 || held < 4) begin
        resting_t order;
        order.reference = next_reference++;
        order.side = tmq_book_pkg::side_e'($urandom_range(1));
        order.price = away_from(mid, order.side, 8);
        order.quantity = 32'($urandom_range(80, 1));
        add(instrument, order.side, order.reference, order.price, order.quantity);
        resting[slot].push_back(order);
      end else begin
        int unsigned index;
        logic [31:0] amount;
        index  = $urandom_range(held - 1);
        amount = 32'($urandom_range(resting[slot][index].quantity, 1));
        if (pick < 60) begin
          reduce(tmq_book_pkg::KIND_EXECUTE, instrument, resting[slot][index].reference, amount);
        end else if (pick < 70) begin
          reduce(tmq_book_pkg::KIND_CANCEL, instrument, resting[slot][index].reference, amount);
        end else if (pick < 85) begin
          reduce(tmq_book_pkg::KIND_DELETE, instrument, resting[slot][index].reference, '0);
          amount = resting[slot][index].quantity;
        end else begin
          resting_t order;
          order = resting[slot][index];
          order.reference = next_reference++;
          if ($urandom_range(2) != 0) order.price = away_from(mid, order.side, 8);
          order.quantity = 32'($urandom_range(80, 1));
          replace(instrument, resting[slot][index].reference, order.reference, order.price,
                  order.quantity);
          resting[slot][index] = order;
          amount = 0;
        end
        if (amount == resting[slot][index].quantity) resting[slot].delete(index);
        else resting[slot][index].quantity -= amount;
      end
      if ($urandom_range(9) == 0) begin
        repeat ($urandom_range(30, 1)) @(negedge clk);
      end
      while (feed_queue.size() > 8) @(negedge clk);
    end
    end_phase();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_oe.seed_value = seed * 8 + 4;
    configured = '{3, 7, 12, 20, 25, 31, 40};
    chain_model_reset();
    $display("[%0d] chain: seed %0d", clock_count, seed);
    reset_both();
    configure_engine(configured);

    phase_directed();
    phase_clear_command();
    phase_random(3000);

    checks = u_oe.errors + u_engine_axi.errors + u_book_axi.errors;
    if (checks != 0) begin
      $display("chain: %0d errors in the bus-functional models", checks);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("chain test failed");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
