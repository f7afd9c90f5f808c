// Tests of the failing cases found when the builder's plan was reviewed

// Operations on one instrument in consecutive slots: each reads the level row that the one
// before it is still writing, so the row must be forwarded ahead of the compares and sums.
// Half the traffic on one instrument, and operations on one set, must also keep one message
// every two cycles with the one-at-a-time result.
task automatic test_book_review_b1();
  logic   [63:0] reference;
  longint        spacing;

  // Every slot on instrument 7, each operation touching the order or level of the one before
  u_feed.forget();
  for (int i = 0; i < 24; i++) begin
    void'(push(add_msg(7, SIDE_BID, 64'h7_0000 + 64'(i), 32'(100 + i % 5), 32'd10)));
    void'(push(execute_msg(7, 64'h7_0000 + 64'(i), 32'd3)));
    void'(push(add_msg(7, SIDE_ASK, 64'h7_1000 + 64'(i), 32'(110 - i % 5), 32'd10)));
    void'(push(cancel_msg(7, 64'h7_1000 + 64'(i), 32'd10)));
    if (i % 3 == 2) void'(push(delete_msg(7, 64'h7_0000 + 64'(i - 1))));
  end
  drain();
  for (int n = 1; n < u_feed.handshake_cycles.size(); n++) begin
    spacing = u_feed.handshake_cycles[n] - u_feed.handshake_cycles[n-1];
    if (spacing != 2)
      fail($sformatf("message %0d on one instrument taken %0d cycles after the last", n, spacing));
  end
  settle();
  note($sformatf(
       "%0d messages on instrument 7 at one every two cycles", u_feed.handshake_cycles.size()));

  // Half the traffic on instrument 7
  u_feed.forget();
  for (int i = 0; i < 40; i++) begin
    void'(push(
        add_msg(
            7,
            (i % 2 == 0) ? SIDE_BID : SIDE_ASK,
            64'h7_2000 + 64'(i),
            (i % 2 == 0) ? 32'(90 + i % 7) : 32'(120 - i % 7),
            32'(1 + i))
    ));
    void'(push(add_msg(20 + i % 30, SIDE_BID, 64'h7_3000 + 64'(i), 32'(50 + i), 32'd2)));
  end
  drain();
  if (u_feed.handshake_cycles[$] - u_feed.handshake_cycles[0] != 2 * 79) begin
    fail($sformatf(
         "80 messages took %0d cycles", u_feed.handshake_cycles[$] - u_feed.handshake_cycles[0]));
  end
  settle();

  // Back to back on one set across instruments
  u_feed.forget();
  for (int i = 0; i < 12; i++) begin
    reference = reference_in_set(77, i, SET_BITS);
    void'(push(add_msg(60 + i % 3, SIDE_BID, reference, 32'(70 + i), 32'd5)));
    void'(push(execute_msg(60 + i % 3, reference, 32'd2)));
    if (i >= 2) void'(push(delete_msg(60 + (i - 2) % 3, reference_in_set(77, i - 2, SET_BITS))));
  end
  drain();
  for (int n = 1; n < u_feed.handshake_cycles.size(); n++) begin
    spacing = u_feed.handshake_cycles[n] - u_feed.handshake_cycles[n-1];
    if (spacing != 2)
      fail($sformatf("message %0d on one set taken %0d cycles after the last", n, spacing));
  end
  settle();
  query(7, "instrument 7");
  query(61, "instrument 61");
endtask

// A message that leaves the top three alone must not use up an output sequence number:
// bids 100 to 97 with 41 records out, an add at 96 publishes nothing, and the add at 101 that
// follows it in the next slot must carry 42.
task automatic test_book_review_b2();
  int mark;

  void'(push(add_msg(7, SIDE_BID, 64'h8000, 32'd100, 32'd1000)));
  void'(push(add_msg(7, SIDE_BID, 64'h8001, 32'd99, 32'd10)));
  void'(push(add_msg(7, SIDE_BID, 64'h8002, 32'd98, 32'd10)));
  void'(push(add_msg(7, SIDE_BID, 64'h8003, 32'd97, 32'd10)));
  for (int n = 0; n < 38; n++) void'(push(execute_msg(7, 64'h8000, 32'd1)));
  settle();
  expect_last(record_of(7, 32'd41, '{100, 962, 99, 10, 98, 10}, '{0, 0, 0, 0, 0, 0}), "41 records");

  // The two adds in consecutive slots
  mark = predicted();
  void'(push(add_msg(7, SIDE_BID, 64'h8004, 32'd96, 32'd10)));
  void'(push(add_msg(7, SIDE_BID, 64'h8005, 32'd101, 32'd10)));
  settle();
  expect_published(mark, 1, "add at 96 then at 101");
  expect_last(record_of(7, 32'd42, '{101, 10, 100, 962, 99, 10}, '{0, 0, 0, 0, 0, 0}),
              "the add at 101 carries 42");
  query(7, "after the two adds");
endtask

// A replace of the only order on the best ask must publish once, after both halves: the book
// between them has no ask at all (or a deeper one, or a degraded side), and a consumer that saw
// it could quote through the real ask.
task automatic test_book_review_b3();
  int mark;

  worst_replace_latency = -1;

  // Keep the price of the only ask with a new quantity
  void'(push(add_msg(7, SIDE_BID, 64'h9000, 32'd100, 32'd5)));
  void'(push(add_msg(7, SIDE_ASK, 64'h9100, 32'd102, 32'd10)));
  settle();
  mark = predicted();
  send(replace_msg(7, 64'h9100, 64'h9101, 32'd102, 32'd7));
  settle();
  expect_published(mark, 1, "replace of the only ask");
  expect_last(record_of(7, 32'd3, '{100, 5, 0, 0, 0, 0}, '{102, 7, 0, 0, 0, 0}),
              "one record with the new ask");

  // The only best ask moves behind the next one
  void'(push(add_msg(7, SIDE_ASK, 64'h9200, 32'd103, 32'd4)));
  settle();
  mark = predicted();
  send(replace_msg(7, 64'h9101, 64'h9102, 32'd104, 32'd7));
  settle();
  expect_published(mark, 1, "replace of the best ask behind the next");
  expect_last(record_of(7, 32'd5, '{100, 5, 0, 0, 0, 0}, '{103, 4, 104, 7, 0, 0}),
              "asks 103 and 104");

  // Three ranked asks over unranked quantity: the delete half alone would be degraded
  for (int k = 0; k < 14; k++) begin
    void'(push(add_msg(7, SIDE_ASK, 64'h9300 + 64'(k), 32'(105 + k), 32'd1)));
  end
  void'(push(add_msg(7, SIDE_ASK, 64'h9400, 32'd99, 32'd1)));
  settle();
  for (int k = 12; k >= 0; k--) void'(push(delete_msg(7, 64'h9300 + 64'(k))));
  settle();
  query(7, "three asks over unranked quantity");
  if (model.query_result.book[12:8] != 3 || !model.query_result.book[17]) begin
    fail("model does not hold three ranked asks over unranked quantity");
  end
  mark = predicted();
  send(replace_msg(7, 64'h9400, 64'h9401, 32'd99, 32'd1));
  settle();
  expect_published(mark, 0, "replace that returns the same view");
  send(replace_msg(7, 64'h9200, 64'h9201, 32'd103, 32'd9));
  settle();
  expect_published(mark, 1, "replace of a ranked ask over unranked quantity");
  query(7, "after the replaces");
  note($sformatf("worst replace latency %0d cycles", worst_replace_latency));
  if (worst_replace_latency > int'(REPLACE_LATENCY_LIMIT)) begin
    fail($sformatf(
         "replace latency %0d cycles, limit %0d", worst_replace_latency, REPLACE_LATENCY_LIMIT));
  end
endtask

// A clear-all must tell a consumer that the books are gone and keep the output numbers:
// instrument 7 at record 1000 with book 100/102 gets an empty record numbered 1001, and its
// next record is 1002, so a consumer that drops old numbers keeps taking them.
task automatic test_book_review_b4();
  int mark;
  int found;

  watchdog(100000);
  void'(push(add_msg(7, SIDE_BID, 64'hA000, 32'd100, 32'd100000)));
  void'(push(add_msg(7, SIDE_ASK, 64'hA001, 32'd102, 32'd10)));
  void'(push(add_msg(9, SIDE_ASK, 64'hA002, 32'd300, 32'd10)));
  for (int n = 0; n < 998; n++) void'(push(execute_msg(7, 64'hA000, 32'd1)));
  settle();
  expect_last(record_of(7, 32'd1000, '{100, 99002, 0, 0, 0, 0}, '{102, 10, 0, 0, 0, 0}),
              "instrument 7 at record 1000");
  note("instrument 7 at record 1000");

  mark = predicted();
  clear_all();
  settle();
  expect_published(mark, 2, "clear-all of two non-empty books");
  found = 0;
  for (int n = mark; n < predicted(); n++) begin
    if (predicted_log[n].instrument == 7) begin
      found++;
      if (predicted_log[n] != record_of(
              7, 32'd1001, '{0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}
          )) begin
        fail($sformatf("clear-all record %s", record_text(predicted_log[n])));
      end
    end
  end
  if (found != 1) fail($sformatf("%0d clear-all records of instrument 7", found));

  send(add_msg(7, SIDE_BID, 64'hA000, 32'd101, 32'd3));
  settle();
  expect_last(record_of(7, 32'd1002, '{101, 3, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}),
              "record after the clear-all");
  query(7, "after the clear-all");
endtask

// With the port stalled, seven records held and nothing in flight, a replace takes the last
// FIFO entry: its halves must publish one record, not two. With message ready low, a clear
// command and a waiting message compete for that one entry, and only one may enter.
task automatic test_book_review_b5();
  longint       base;
  int           ticket;
  int           writes_before;
  int           entered;
  logic   [1:0] resp;

  // Books for the replace and the clear to change
  void'(push(add_msg(7, SIDE_BID, 64'hB000, 32'd100, 32'd5)));
  void'(push(add_msg(8, SIDE_BID, 64'hB001, 32'd200, 32'd5)));
  settle();

  // Seven records held, then the replace
  u_sink.hold();
  for (int n = 0; n < 7; n++) begin
    void'(push(add_msg(160 + n, SIDE_ASK, 64'hB100 + 64'(n), 32'd50, 32'd1)));
  end
  drain();
  step(40);
  base = u_feed.accepted;
  void'(push(replace_msg(7, 64'hB000, 64'hB002, 32'd101, 32'd6)));
  void'(push(add_msg(170, SIDE_ASK, 64'hB200, 32'd60, 32'd1)));
  step(200);
  if (u_feed.accepted - base != 1) begin
    fail($sformatf("%0d messages taken for the last FIFO entry, expected 1", u_feed.accepted - base
         ));
  end
  u_sink.set_ready();
  drain();
  settle();
  note("replace into the last entry published once");

  // Seven records held, then a message and a clear command for the last entry
  u_sink.hold();
  for (int n = 0; n < 7; n++) begin
    void'(push(add_msg(180 + n, SIDE_ASK, 64'hB300 + 64'(n), 32'd70, 32'd1)));
  end
  drain();
  step(40);
  base = u_feed.accepted;
  writes_before = u_axi.writes_done;
  ticket = u_axi.write_start(ADDR_CLEAR, 32'd8);
  void'(push(add_msg(190, SIDE_ASK, 64'hB400, 32'd80, 32'd1)));
  step(200);
  entered = int'(u_feed.accepted - base) + (u_axi.writes_done - writes_before);
  if (entered != 1) begin
    fail($sformatf("%0d of a message and a command entered for the last entry", entered));
  end
  u_sink.set_ready();
  u_axi.write_wait(ticket, resp);
  if (resp != RESP_OKAY) fail($sformatf("clear answered %0d", resp));
  drain();
  settle();
  query(8, "cleared by the command");
endtask

`BOOK_TEST("book_review_b1", test_book_review_b1)
`BOOK_TEST("book_review_b2", test_book_review_b2)
`BOOK_TEST("book_review_b3", test_book_review_b3)
`BOOK_TEST("book_review_b4", test_book_review_b4)
`BOOK_TEST("book_review_b5", test_book_review_b5)
