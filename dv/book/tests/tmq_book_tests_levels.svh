// Level-book tests: the ranked and unranked rule on full sides, degraded, replaces

// Full bid side: every unranked case, a drain into degraded, and both ways out of it
task automatic test_book_ranked_bid();
  int mark;

  // Fill the side to its sixteen levels under one ask
  void'(push(add_msg(60, SIDE_ASK, 64'hA000, 32'd2000, 32'd5)));
  for (int k = 0; k < 16; k++) begin
    void'(push(add_msg(60, SIDE_BID, 64'hB000 + 64'(k), 32'(1000 - 10 * k), 32'd10)));
  end
  settle();
  expect_last(record_of(60, 32'd4, '{1000, 10, 990, 10, 980, 10}, '{2000, 5, 0, 0, 0, 0}),
              "full bid side");
  query(60, "sixteen bid levels");
  if (model.query_result.book[4:0] != 16) fail("model holds no full side");
  note("bid side full");

  // Worse than the worst, behind the bound, between bound and worst, then better
  mark = predicted();
  send(add_msg(60, SIDE_BID, 64'hB100, 32'd840, 32'd10));
  send(add_msg(60, SIDE_BID, 64'hB101, 32'd830, 32'd10));
  send(add_msg(60, SIDE_BID, 64'hB102, 32'd845, 32'd10));
  settle();
  expect_published(mark, 0, "unranked pushes behind the side");
  send(add_msg(60, SIDE_BID, 64'hB103, 32'd995, 32'd10));
  send(add_msg(60, SIDE_BID, 64'hB104, 32'd850, 32'd10));
  send(add_msg(60, SIDE_BID, 64'hB105, 32'd990, 32'd7));
  settle();
  expect_published(mark, 2, "push out of the worst level");
  expect_last(record_of(60, 32'd6, '{1000, 10, 995, 10, 990, 17}, '{2000, 5, 0, 0, 0, 0}),
              "after the pushes");
  if (model.counters[COUNT_UNRANKED_PUSH] != 5) begin
    fail($sformatf("model counts %0d pushes, expected 5", model.counters[COUNT_UNRANKED_PUSH]));
  end
  query(60, "pushed");
  note("five unranked pushes");

  // Drain the ranked levels from the best until two are left
  void'(push(delete_msg(60, 64'hB000)));
  void'(push(delete_msg(60, 64'hB103)));
  void'(push(delete_msg(60, 64'hB001)));
  void'(push(delete_msg(60, 64'hB105)));
  for (int k = 2; k <= 12; k++) void'(push(delete_msg(60, 64'hB000 + 64'(k))));
  settle();
  expect_last(record_of(60, 32'd21, '{0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}),
              "two ranked levels and unranked quantity are degraded");
  query(60, "degraded");
  if (!model.query_result.book[18] || model.query_result.book[4:0] != 2) begin
    fail("bid side not degraded with two levels");
  end
  note("bid side degraded");

  // A third ranked level ends degraded
  send(add_msg(60, SIDE_BID, 64'hB106, 32'd865, 32'd3));
  settle();
  expect_last(record_of(60, 32'd22, '{870, 10, 865, 3, 860, 10}, '{2000, 5, 0, 0, 0, 0}),
              "three ranked levels again");
  send(delete_msg(60, 64'hB106));
  settle();
  expect_last(record_of(60, 32'd23, '{0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}), "degraded again");

  // Draining the unranked quantity ends degraded too
  mark = predicted();
  void'(push(delete_msg(60, 64'hB100)));
  void'(push(delete_msg(60, 64'hB101)));
  void'(push(delete_msg(60, 64'hB102)));
  void'(push(delete_msg(60, 64'hB00F)));
  settle();
  expect_published(mark, 0, "partial drain of the unranked quantity");
  send(delete_msg(60, 64'hB104));
  settle();
  expect_last(record_of(60, 32'd24, '{870, 10, 860, 10, 0, 0}, '{2000, 5, 0, 0, 0, 0}),
              "unranked quantity drained");

  // With no unranked quantity a worse price is ranked again
  send(add_msg(60, SIDE_BID, 64'hB107, 32'd850, 32'd4));
  settle();
  expect_last(record_of(60, 32'd25, '{870, 10, 860, 10, 850, 4}, '{2000, 5, 0, 0, 0, 0}),
              "ranked again");
  query(60, "recovered");
  note("recovered from degraded both ways");
endtask

// Full ask side, mirrored, with a level that gains from an equal price
task automatic test_book_ranked_ask();
  int mark;

  void'(push(add_msg(61, SIDE_BID, 64'hC000, 32'd2900, 32'd5)));
  for (int k = 0; k < 16; k++) begin
    void'(push(add_msg(61, SIDE_ASK, 64'hC100 + 64'(k), 32'(3000 + 5 * k), 32'd20)));
  end
  settle();

  // Better than every ask pushes the worst out
  mark = predicted();
  send(add_msg(61, SIDE_ASK, 64'hC200, 32'd2990, 32'd1));
  settle();
  expect_last(record_of(61, 32'd5, '{2900, 5, 0, 0, 0, 0}, '{2990, 1, 3000, 20, 3005, 20}),
              "better ask pushes the worst");

  // Behind the bound, at the bound, and onto a ranked level
  send(add_msg(61, SIDE_ASK, 64'hC201, 32'd3100, 32'd2));
  send(add_msg(61, SIDE_ASK, 64'hC202, 32'd3075, 32'd2));
  send(add_msg(61, SIDE_ASK, 64'hC203, 32'd3070, 32'd2));
  settle();
  expect_published(mark, 1, "deep asks");
  query(61, "full ask side");
  if (model.query_result.book[12:8] != 16 || !model.query_result.book[17]) begin
    fail("ask side not full with unranked quantity");
  end

  // Drain the asks from the best and watch the side degrade
  mark = predicted();
  void'(push(delete_msg(61, 64'hC200)));
  for (int k = 0; k < 13; k++) void'(push(delete_msg(61, 64'hC100 + 64'(k))));
  settle();
  query(61, "ask degraded");
  if (!model.query_result.book[19]) fail("ask side not degraded");
  expect_last(record_of(61, model.seq_num[61], '{0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}),
              "degraded ask side");

  // Drain the unranked quantity by an execute and deletes
  send(execute_msg(61, 64'hC201, 32'd2));
  send(delete_msg(61, 64'hC202));
  send(delete_msg(61, 64'hC10F));
  settle();
  expect_last(record_of(61, model.seq_num[61], '{2900, 5, 0, 0, 0, 0}, '{3065, 20, 3070, 22, 0, 0}),
              "unranked quantity drained");
  query(61, "recovered");
endtask

// Replaces that move the best price, keep it, sit deep, cross sides of the ask, or miss
task automatic test_book_replace_moves();
  int mark;

  void'(push(add_msg(70, SIDE_BID, 64'hD001, 32'd100, 32'd10)));
  void'(push(add_msg(70, SIDE_BID, 64'hD002, 32'd99, 32'd10)));
  void'(push(add_msg(70, SIDE_BID, 64'hD003, 32'd98, 32'd10)));
  void'(push(add_msg(70, SIDE_BID, 64'hD004, 32'd97, 32'd10)));
  void'(push(add_msg(70, SIDE_ASK, 64'hD011, 32'd102, 32'd10)));
  void'(push(add_msg(70, SIDE_ASK, 64'hD012, 32'd103, 32'd10)));
  settle();
  expect_last(record_of(70, 32'd5, '{100, 10, 99, 10, 98, 10}, '{102, 10, 103, 10, 0, 0}),
              "book 100/102");

  // Move the best bid up
  mark = predicted();
  send(replace_msg(70, 64'hD001, 64'hD021, 32'd101, 32'd10));
  settle();
  expect_last(record_of(70, 32'd6, '{101, 10, 99, 10, 98, 10}, '{102, 10, 103, 10, 0, 0}),
              "replace moves the best bid");

  // Keep the best price and quantity, then keep the price with a new quantity
  send(replace_msg(70, 64'hD021, 64'hD022, 32'd101, 32'd10));
  settle();
  expect_published(mark, 1, "replace that keeps the view");
  send(replace_msg(70, 64'hD022, 64'hD023, 32'd101, 32'd12));
  settle();
  expect_last(record_of(70, 32'd7, '{101, 12, 99, 10, 98, 10}, '{102, 10, 103, 10, 0, 0}),
              "replace keeps the best price");

  // A deep level moves without a record
  send(replace_msg(70, 64'hD004, 64'hD024, 32'd96, 32'd5));
  settle();
  expect_published(mark, 2, "deep replace");

  // The best ask moves behind the second: one record with the final asks
  send(replace_msg(70, 64'hD011, 64'hD025, 32'd104, 32'd10));
  settle();
  expect_published(mark, 3, "ask moved behind");
  expect_last(record_of(70, 32'd8, '{101, 12, 99, 10, 98, 10}, '{103, 10, 104, 10, 0, 0}),
              "ask moved behind the second level");

  // An unknown old reference drops both halves and empties the view
  send(replace_msg(70, 64'hDEAD, 64'hD026, 32'd105, 32'd1));
  expect_outcome(OUTCOME_UNKNOWN, "replace of an unknown order");
  settle();
  expect_last(record_of(70, 32'd9, '{0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}), "unknown replace");
  query(70, "after the unknown replace");
  if (model.is_live(64'hD026)) fail("new order of an unknown replace stored");

  // A clear of the inexact instrument publishes nothing, and the book starts again
  send(clear_msg(70));
  send(add_msg(70, SIDE_ASK, 64'hD030, 32'd110, 32'd1));
  settle();
  expect_published(mark, 5, "clear and a new ask");
  expect_last(record_of(70, 32'd10, '{0, 0, 0, 0, 0, 0}, '{110, 1, 0, 0, 0, 0}),
              "book after the clear");
endtask

`BOOK_TEST("book_ranked_bid", test_book_ranked_bid)
`BOOK_TEST("book_ranked_ask", test_book_ranked_ask)
`BOOK_TEST("book_replace_moves", test_book_replace_moves)
