// Traffic tests: back-pressure with commands, counter reads in traffic, saturated quantities

// Mixed messages with a random and stalling sink, and clear commands among them
task automatic test_book_backpressure();
  logic [63:0] live[$];
  int unsigned remaining[logic [63:0]];
  int unsigned owner[logic [63:0]];
  logic [63:0] reference;
  logic [63:0] new_reference;
  int unsigned instrument;
  int unsigned pick;
  int unsigned draw;
  int unsigned quantity;

  watchdog(150000);
  u_sink.set_random(400);
  for (int n = 0; n < 600; n++) begin
    draw = $urandom_range(0, 99);
    if (draw < 45 || live.size() < 4) begin
      reference  = 64'h40_0000 + 64'(n);
      instrument = 400 + $urandom_range(0, 5);
      quantity   = $urandom_range(1, 9);
      void'(push(
          add_msg(
              instrument,
              side_e'($urandom_range(
                  0, 1
              )),
              reference,
              32'($urandom_range(
                  90, 110
              )),
              32'(quantity))
      ));
      live.push_back(reference);
      remaining[reference] = quantity;
      owner[reference] = instrument;
    end else begin
      pick = $urandom_range(0, live.size() - 1);
      reference = live[pick];
      instrument = owner[reference];
      if (draw < 65 && remaining[reference] > 1) begin
        quantity = $urandom_range(1, remaining[reference] - 1);
        void'(push(execute_msg(instrument, reference, 32'(quantity))));
        remaining[reference] -= quantity;
      end else if (draw < 85) begin
        void'(push(delete_msg(instrument, reference)));
        live.delete(pick);
      end else begin
        new_reference = 64'h50_0000 + 64'(n);
        quantity = $urandom_range(1, 9);
        void'(push(
            replace_msg(
                instrument, reference, new_reference, 32'($urandom_range(90, 110)), 32'(quantity))
        ));
        live[pick] = new_reference;
        remaining[new_reference] = quantity;
        owner[new_reference] = instrument;
      end
    end

    // Stall the sink now and then, and clear an instrument by command
    if (n % 150 == 75) u_sink.stall(60);
    if (n % 200 == 100) begin
      drain();
      instrument = 400 + n / 200;
      clear_instrument(instrument);
      foreach (live[i]) begin
        if (owner[live[i]] == instrument) live[i] = '0;
      end
      for (int i = live.size() - 1; i >= 0; i--) begin
        if (live[i] == '0) live.delete(i);
      end
    end
  end
  drain();
  settle();
  note($sformatf("%0d records through a random sink", records_checked));
  for (int i = 400; i < 406; i++) query(i, $sformatf("instrument %0d", i));
  if (model.counters[COUNT_UNKNOWN] != 0) fail("the feed of this test names unknown orders");
endtask

// Counter reads during traffic see every event 16 cycles older than their handshake
task automatic test_book_counters_in_traffic();
  logic   [31:0] lowest;
  logic   [31:0] highest;
  logic   [31:0] value;
  logic   [ 1:0] resp;
  longint        handshake;
  int            ticket;
  int            index;

  keep_history = 1'b1;
  for (int n = 0; n < 300; n++) begin
    void'(push(add_msg(410 + n % 7, SIDE_BID, 64'h60_0000 + 64'(n), 32'(100 + n), 32'd1)));
  end
  step(20);
  for (int r = 0; r < 40; r++) begin
    index  = (r % 2 == 0) ? int'(COUNT_ADD) : int'(COUNT_RECORDS);
    ticket = u_axi.reads_issued;
    u_axi.read(ADDR_COUNTERS + 12'(4 * index), value, resp);
    handshake = u_axi.read_cycle_of[ticket];
    if (!adds_at.exists(handshake - 16)) begin
      fail($sformatf("no model history at cycle %0d", handshake - 16));
      continue;
    end
    lowest  = (r % 2 == 0) ? adds_at[handshake-16] : records_at[handshake-16];
    highest = model.counters[index];
    if (value < lowest || value > highest) begin
      fail($sformatf(
           "counter %0d reads %0d at handshake %0d, model %0d to %0d",
           index,
           value,
           handshake,
           lowest,
           highest
           ));
    end
  end
  keep_history = 1'b0;
  drain();
  settle();
  note("counter reads in traffic done");
endtask

// Aggregate quantities past 32 bits saturate in the record and stay exact inside. The view is
// compared as the record shows it, so a change hidden by saturation publishes nothing.
task automatic test_book_saturation();
  int mark;

  void'(push(add_msg(420, SIDE_BID, 64'h70_0000, 32'd500, 32'hFFFF_FFFF)));
  void'(push(add_msg(420, SIDE_ASK, 64'h70_0002, 32'd510, 32'd7)));
  settle();
  expect_last(record_of(420, 32'd2, '{500, 32'hFFFF_FFFF, 0, 0, 0, 0}, '{510, 7, 0, 0, 0, 0}),
              "largest order");

  // Past 2^32 and back above it, both hidden by saturation
  mark = predicted();
  send(add_msg(420, SIDE_BID, 64'h70_0001, 32'd500, 32'hFFFF_FFFF));
  send(execute_msg(420, 64'h70_0000, 32'hFFFF_FFF0));
  settle();
  expect_published(mark, 0, "changes above 2^32");

  // Back under 2^32 the record shows the exact sum
  send(execute_msg(420, 64'h70_0001, 32'h0000_0010));
  settle();
  expect_published(mark, 1, "back under 2^32");
  expect_last(record_of(420, 32'd3, '{500, 32'hFFFF_FFFE, 0, 0, 0, 0}, '{510, 7, 0, 0, 0, 0}),
              "sum under 2^32 exact");
  query(420, "saturation");
endtask

// Clear and query commands written at every offset around a replace of their instrument
task automatic test_book_command_meets_replace();
  logic [63:0] reference;
  int          ticket;
  logic [ 1:0] resp;

  for (int k = 0; k < 16; k++) begin
    reference = 64'h80_0000 + 64'(16 * k);
    void'(push(clear_msg(430)));
    void'(push(add_msg(430, SIDE_BID, reference, 32'(100 + k), 32'd5)));
    void'(push(add_msg(430, SIDE_ASK, reference + 64'h1, 32'(200 + k), 32'd5)));
    settle(4);

    // Query at this offset, then clear around the next replace
    void'(push(replace_msg(430, reference, reference + 64'h2, 32'(101 + k), 32'd6)));
    step(k);
    query(430, $sformatf("query %0d cycles after a replace", k));
    settle(4);
    if (k < 4) begin
      ticket = u_axi.write_start(ADDR_CLEAR, 32'd430);
      step(k);
      void'(push(replace_msg(430, reference + 64'h2, reference + 64'h3, 32'(102 + k), 32'd7)));
    end else begin
      void'(push(replace_msg(430, reference + 64'h2, reference + 64'h3, 32'(102 + k), 32'd7)));
      step(k - 4);
      ticket = u_axi.write_start(ADDR_CLEAR, 32'd430);
    end
    u_axi.write_wait(ticket, resp);
    if (resp != RESP_OKAY) fail($sformatf("CLEAR answered %0d", resp));
    settle(4);
    note($sformatf(
         "CLEAR taken %0d cycles after the replace: %s",
         u_axi.write_cycle_of[ticket] - u_feed.handshake_cycles[$],
         model.instrument_text(
             430
         )
         ));
  end
endtask

`BOOK_TEST("book_backpressure", test_book_backpressure)
`BOOK_TEST("book_counters_in_traffic", test_book_counters_in_traffic)
`BOOK_TEST("book_saturation", test_book_saturation)
`BOOK_TEST("book_command_meets_replace", test_book_command_meets_replace)
