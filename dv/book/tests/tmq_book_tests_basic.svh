// Basic builder tests: smoke, message kinds, feed sequence, latency, reset

// A small two-sided book built, reduced and taken down, then a burst at the full rate
task automatic test_book_smoke();
  book_t  record;
  int     mark;
  longint first_cycle;
  longint last_cycle;

  // Build bid 100 and 99, ask 102
  mark = predicted();
  void'(push(add_msg(5, SIDE_BID, 64'h10, 32'd100, 32'd10)));
  void'(push(add_msg(5, SIDE_BID, 64'h11, 32'd99, 32'd20)));
  void'(push(add_msg(5, SIDE_ASK, 64'h12, 32'd102, 32'd30)));
  settle();
  expect_published(mark, 3, "three adds");
  record = record_of(5, 32'd3, '{100, 10, 99, 20, 0, 0}, '{102, 30, 0, 0, 0, 0});
  expect_last(record, "after three adds");
  note("book 100/102 built on instrument 5");

  // Reduce and remove
  void'(push(execute_msg(5, 64'h10, 32'd4)));
  void'(push(cancel_msg(5, 64'h11, 32'd20)));
  void'(push(delete_msg(5, 64'h12)));
  settle();
  expect_published(mark, 6, "execute, cancel and delete");
  record = record_of(5, 32'd6, '{100, 6, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0});
  expect_last(record, "after the reductions");
  query(5, "instrument 5");
  note("reductions published");

  // Send a burst of adds over many instruments and check the rate
  u_feed.forget();
  for (int n = 0; n < 60; n++) begin
    void'(push(
        add_msg(
            n % 17,
            (n % 2 == 0) ? SIDE_BID : SIDE_ASK,
            64'h1000 + 64'(n),
            (n % 2 == 0) ? 32'(1000 - n) : 32'(2000 + n),
            32'(n + 1))
    ));
  end
  drain();
  first_cycle = u_feed.handshake_cycles[0];
  last_cycle  = u_feed.handshake_cycles[$];
  if (last_cycle - first_cycle != 2 * 59) begin
    fail($sformatf("60 adds took %0d cycles, expected 118", last_cycle - first_cycle));
  end
  settle();
  note($sformatf("burst of 60 adds in %0d cycles", last_cycle - first_cycle));
endtask

// Every message kind once on a live order, with the kind counters
task automatic test_book_kinds();
  int mark;

  mark = predicted();
  void'(push(add_msg(9, SIDE_BID, 64'hA0, 32'd500, 32'd100)));
  void'(push(add_msg(9, SIDE_ASK, 64'hA1, 32'd510, 32'd100)));
  void'(push(add_msg(9, SIDE_ASK, 64'hA2, 32'd511, 32'd50)));
  settle();
  expect_published(mark, 3, "adds");

  // Execute part, cancel part, delete
  send(execute_msg(9, 64'hA0, 32'd30));
  expect_outcome(OUTCOME_REDUCED, "execute of 30");
  send(cancel_msg(9, 64'hA0, 32'd20));
  expect_outcome(OUTCOME_REDUCED, "cancel of 20");
  send(execute_msg(9, 64'hA1, 32'd100));
  expect_outcome(OUTCOME_REMOVED, "execute of the whole order");
  send(delete_msg(9, 64'hA2));
  expect_outcome(OUTCOME_REMOVED, "delete");
  settle();
  expect_last(record_of(9, 32'd7, '{500, 50, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}),
              "bid 500 of 50 left");

  // Replace the bid to a new price and clear
  send(replace_msg(9, 64'hA0, 64'hA3, 32'd505, 32'd70));
  expect_outcome(OUTCOME_REPLACED, "replace");
  settle();
  expect_last(record_of(9, 32'd8, '{505, 70, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}), "replaced");
  send(clear_msg(9));
  expect_outcome(OUTCOME_CLEARED, "clear");
  settle();
  expect_last(record_of(9, 32'd9, '{0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}), "cleared");
  expect_published(mark, 9, "every kind");
  query(9, "after the clear");

  // The counters of every kind
  check_registers("kinds");
  if (model.counters[COUNT_ADD] != 3 || model.counters[COUNT_EXECUTE] != 2 ||
      model.counters[COUNT_CANCEL] != 1 || model.counters[COUNT_DELETE] != 1 ||
      model.counters[COUNT_REPLACE] != 1 || model.counters[COUNT_CLEAR] != 1) begin
    fail("kind counters in the model are off");
  end
  note("every kind counted once or more");
endtask

// First message, in order, stale, gap and the wrap of the feed sequence number
task automatic test_book_feed_sequence();
  msg_t msg;
  int   mark;

  mark = predicted();
  u_feed.stamp_sequence = 1'b0;

  // The first message passes whatever its number
  msg = add_msg(3, SIDE_BID, 64'h300, 32'd200, 32'd5);
  msg.feed_seq = 32'hFFFF_FFFD;
  u_feed.push_raw(msg);
  drain();
  settle();
  expect_outcome(OUTCOME_STORED, "first message at 2^32-3");
  if (model.counters[COUNT_GAP] != 0 || model.counters[COUNT_STALE] != 0) begin
    fail("first message counted as stale or gap");
  end

  // In order across the wrap
  for (int n = 0; n < 4; n++) begin
    msg = add_msg(3, SIDE_BID, 64'h301 + 64'(n), 32'd201 + 32'(n), 32'd5);
    msg.feed_seq = 32'hFFFF_FFFE + 32'(n);
    u_feed.push_raw(msg);
  end
  settle();
  expect_published(mark, 5, "in order across the wrap");

  // Equal and older numbers are stale and change nothing
  msg = add_msg(3, SIDE_ASK, 64'h310, 32'd210, 32'd5);
  msg.feed_seq = 32'd1;
  u_feed.push_raw(msg);
  msg.feed_seq  = 32'hFFFF_FFF0;
  msg.reference = 64'h311;
  u_feed.push_raw(msg);
  settle();
  expect_outcome(OUTCOME_STALE, "older number");
  expect_published(mark, 5, "stale messages");

  // Half the number space ahead reads as older
  msg.feed_seq  = 32'h8000_0001;
  msg.reference = 64'h312;
  u_feed.push_raw(msg);
  settle();
  expect_outcome(OUTCOME_STALE, "2^31 ahead");

  // A gap is counted and the message used
  msg.feed_seq  = 32'd5;
  msg.reference = 64'h313;
  u_feed.push_raw(msg);
  settle();
  expect_outcome(OUTCOME_STORED, "gap to 5");
  expect_published(mark, 6, "gap message used");

  // A dropped message still moves the last number, a stale one does not
  msg = kind_msg(6, 3, 64'h320, 32'd5);
  msg.feed_seq = 32'd6;
  u_feed.push_raw(msg);
  msg = add_msg(3, SIDE_ASK, 64'h321, 32'd211, 32'd5);
  msg.feed_seq = 32'd6;
  u_feed.push_raw(msg);
  msg.feed_seq  = 32'd7;
  msg.reference = 64'h322;
  u_feed.push_raw(msg);
  settle();
  expect_outcome(OUTCOME_STORED, "7 after a dropped 6");
  expect_published(mark, 7, "after the dropped kind");

  // A dropped message with a gap moves its drop counter and GAP, and the next number follows it
  msg = kind_msg(7, 3, 64'h330, 32'd5);
  msg.feed_seq = 32'd10;
  u_feed.push_raw(msg);
  msg = add_msg(3, SIDE_ASK, 64'h331, 32'd212, 32'd5);
  msg.feed_seq = 32'd11;
  u_feed.push_raw(msg);
  settle();
  expect_outcome(OUTCOME_STORED, "11 after a dropped 10");

  check_registers("sequence");
  if (model.counters[COUNT_STALE] != 4 || model.counters[COUNT_GAP] != 2 ||
      model.counters[COUNT_DROP_KIND] != 2) begin
    fail($sformatf(
         "model counts %0d stale, %0d gaps and %0d drops, expected 4, 2 and 2",
         model.counters[COUNT_STALE],
         model.counters[COUNT_GAP],
         model.counters[COUNT_DROP_KIND]
         ));
  end
  u_feed.stamp_sequence = 1'b1;
  u_feed.next_seq = 32'd12;
  note("feed sequence checks done");
endtask

// Handshake to record valid with the sink ready and the FIFO empty
task automatic test_book_latency();
  int instrument;

  worst_latency = -1;
  worst_replace_latency = -1;
  best_latency = 1000000;
  best_replace_latency = 1000000;
  latency_samples = 0;

  // Send spaced messages of every kind that publishes
  for (int n = 0; n < 40; n++) begin
    instrument = n % 8;
    send(add_msg(instrument, SIDE_BID, 64'h5000 + 64'(n), 32'(300 + n), 32'd10));
    settle(4);
    send(add_msg(instrument, SIDE_ASK, 64'h6000 + 64'(n), 32'(900 - n), 32'd10));
    settle(4);
    send(replace_msg(instrument, 64'h5000 + 64'(n), 64'h7000 + 64'(n), 32'(301 + n), 32'd11));
    settle(4);
    send(execute_msg(instrument, 64'h6000 + 64'(n), 32'd3));
    settle(4);
  end
  note($sformatf(
       "worst latency %0d cycles over %0d records, replace %0d",
       worst_latency,
       latency_samples,
       worst_replace_latency
       ));
  if (worst_latency < 0 || worst_replace_latency < 0) fail("no latency measured");
  if (best_latency != worst_latency || best_replace_latency != worst_replace_latency) begin
    fail($sformatf(
         "latency varies from %0d to %0d cycles, replace from %0d to %0d",
         best_latency,
         worst_latency,
         best_replace_latency,
         worst_replace_latency
         ));
  end
  if (worst_latency > int'(LATENCY_LIMIT)) begin
    fail($sformatf("latency %0d cycles, limit %0d", worst_latency, LATENCY_LIMIT));
  end
  if (worst_replace_latency > int'(REPLACE_LATENCY_LIMIT)) begin
    fail($sformatf(
         "replace latency %0d cycles, limit %0d", worst_replace_latency, REPLACE_LATENCY_LIMIT));
  end
endtask

// Reset in mid-traffic, then an AXI command and a message in the first cycle after the sweep
task automatic test_book_reset_mid_traffic();
  logic   [31:0] value;
  logic   [ 1:0] resp;
  logic   [31:0] size;
  msg_t          msg;
  int            ticket;
  int            read_ticket;
  int            mark;
  longint        write_cycle;

  // Traffic with records in the FIFO and in flight
  u_sink.set_random(300);
  for (int n = 0; n < 80; n++) begin
    void'(push(add_msg(n % 5, SIDE_BID, 64'h9000 + 64'(n), 32'(400 + n), 32'd7)));
  end
  step(60);
  note($sformatf(
       "reset with %0d messages queued and %0d records due", u_feed.pending(), expected.size()));
  u_feed.queue.delete();
  @(negedge clk);
  rst_ni = 1'b0;
  step(3);
  u_feed.flush();
  u_sink.set_ready();

  // Hold a counter clear and a read of SIZE through reset
  ticket = u_axi.write_start(ADDR_CONTROL, 32'h2);
  read_ticket = u_axi.read_start(ADDR_SIZE);
  step(2);
  rst_ni = 1'b1;
  u_axi.write_wait(ticket, resp);
  if (resp != RESP_OKAY) fail($sformatf("counter clear held through reset answered %0d", resp));
  u_axi.read_wait(read_ticket, size, resp);
  if (resp != RESP_OKAY) fail($sformatf("read held through reset answered %0d", resp));
  note($sformatf(
       "accesses held through reset: read taken in cycle %0d, write in cycle %0d",
       u_axi.read_cycle_of[read_ticket],
       u_axi.write_cycle_of[ticket]
       ));
  if (u_axi.read_cycle_of[read_ticket] != 2 || u_axi.write_cycle_of[ticket] != 3) begin
    fail("accesses held through reset not taken in cycles 2 and 3");
  end
  if (size != 32'h0010_0400) fail($sformatf("SIZE reads 0x%08h after reset", size));

  // A command written during the sweep is refused, and STATUS reads not initialized
  step(20);
  write_reg(ADDR_CLEAR, 32'd1, resp);
  if (resp != RESP_SLVERR) fail($sformatf("CLEAR during the sweep answered %0d", resp));
  read_reg(ADDR_STATUS, value);
  if (value[0] || msg_ready) fail($sformatf("STATUS 0x%08h during the sweep", value));

  // Hold a message valid and an AXI write and read for the first ready cycle
  mark = predicted();
  msg = push(add_msg(2, SIDE_ASK, 64'h9100, 32'd777, 32'd9));
  u_axi.write_on_start = 1'b1;
  u_axi.read_on_start = 1'b1;
  ticket = u_axi.write_start(ADDR_CLEAR, 32'd2);
  read_ticket = u_axi.read_start(ADDR_STATUS);
  wait_ready();
  u_axi.write_wait(ticket, resp);
  write_cycle = u_axi.write_offer_cycle_of[ticket];
  if (resp != RESP_OKAY) fail($sformatf("CLEAR in the first ready cycle answered %0d", resp));
  if (u_feed.handshake_cycles[$] != ready_cycle) begin
    fail($sformatf(
         "held message taken in cycle %0d, ready rose in %0d",
         u_feed.handshake_cycles[$],
         ready_cycle
         ));
  end
  if (write_cycle != ready_cycle) begin
    fail($sformatf("write offered in cycle %0d, ready rose in %0d", write_cycle, ready_cycle));
  end
  if (u_axi.write_cycle_of[ticket] != ready_cycle + 1) begin
    fail($sformatf(
         "write offered in cycle %0d taken in cycle %0d", ready_cycle, u_axi.write_cycle_of[ticket]
         ));
  end
  note($sformatf(
       "message taken in cycle %0d, CLEAR offered then and taken in cycle %0d",
       ready_cycle,
       u_axi.write_cycle_of[ticket]
       ));
  u_axi.read_wait(read_ticket, value, resp);
  if (!value[0]) fail($sformatf("STATUS 0x%08h in the first ready cycle", value));
  settle();

  // The message entered before the clear, so two records, numbered from 1 again
  expect_published(mark, 2, "message and clear after reset");
  expect_last(record_of(2, 32'd2, '{0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}),
              "clear after the message");
  check_registers("after reset");
  note("first cycle after the sweep served");
endtask

`BOOK_TEST("book_smoke", test_book_smoke)
`BOOK_TEST("book_kinds", test_book_kinds)
`BOOK_TEST("book_feed_sequence", test_book_feed_sequence)
`BOOK_TEST("book_latency", test_book_latency)
`BOOK_TEST("book_reset_mid_traffic", test_book_reset_mid_traffic)
