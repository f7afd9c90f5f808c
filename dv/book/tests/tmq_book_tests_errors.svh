// Message outcome tests: duplicates, unknown references, mismatches, table full, drops

// Build a one-level book on an instrument and let it publish
task automatic seed_book(input int unsigned instrument, input logic [63:0] reference,
                         input logic [31:0] price);
  void'(push(add_msg(instrument, SIDE_BID, reference, price, 32'd10)));
  void'(push(add_msg(instrument, SIDE_ASK, reference + 64'h1, price + 32'd5, 32'd10)));
  settle();
endtask

// Duplicate add, over-reduce, unknown references of every kind, and mismatched instruments
task automatic test_book_outcomes();
  int   mark;
  msg_t msg;

  // A duplicate add empties the view and leaves the level book alone
  seed_book(20, 64'h2000, 32'd300);
  mark = predicted();
  send(add_msg(20, SIDE_BID, 64'h2000, 32'd310, 32'd7));
  expect_outcome(OUTCOME_DUPLICATE, "duplicate add");
  settle();
  expect_published(mark, 1, "duplicate add");
  expect_last(record_of(20, 32'd3, '{0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}),
              "duplicate add makes the instrument inexact");
  query(20, "inexact after a duplicate");
  if (!model.query_result.book[20]) fail("instrument 20 not inexact after a duplicate");

  // A clear of an inexact instrument publishes nothing, and the reference is free again
  mark = predicted();
  send(clear_msg(20));
  send(add_msg(20, SIDE_BID, 64'h2000, 32'd301, 32'd8));
  expect_outcome(OUTCOME_STORED, "add of a retired reference");
  settle();
  expect_published(mark, 1, "clear of an inexact instrument, then an add");
  expect_last(record_of(20, 32'd4, '{301, 8, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}),
              "add after the clear");
  note("duplicate add and clear done");

  // Over-reduce takes only the remaining quantity and marks the stored instrument
  mark = predicted();
  send(execute_msg(20, 64'h2000, 32'd9));
  expect_outcome(OUTCOME_OVER_REDUCE, "execute past the remaining quantity");
  settle();
  expect_published(mark, 1, "over-reduce");
  query(20, "after over-reduce");
  if (model.query_result.book[4:0] != 0 || model.query_result.orders != 0) begin
    fail("over-reduce left the order or its level");
  end
  send(clear_msg(20));
  seed_book(20, 64'h2010, 32'd320);
  send(cancel_msg(20, 64'h2010, 32'd11));
  expect_outcome(OUTCOME_OVER_REDUCE, "cancel past the remaining quantity");
  note("over-reduce done");

  // Unknown references of every kind mark the message instrument, a replace counted once
  for (int kind = 1; kind <= 4; kind++) begin
    seed_book(20 + kind, 64'h2100 + 64'(16 * kind), 32'd400);
    mark = predicted();
    msg = make_msg(
        msg_kind_e'(kind),
        20 + kind,
        SIDE_BID,
        64'hDEAD_0000 + 64'(kind),
        64'hBEEF_0000,
        32'd401,
        32'd3
    );
    send(msg);
    expect_outcome(OUTCOME_UNKNOWN, $sformatf("unknown reference of kind %0d", kind));
    settle();
    expect_published(mark, 1, $sformatf("unknown reference of kind %0d", kind));
    expect_last(record_of(20 + kind, 32'd3, '{0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}),
                "unknown reference empties the view");
  end
  if (model.counters[COUNT_UNKNOWN] != 4) fail("a replace of an unknown order not counted once");
  note("unknown references done");

  // Mismatched instruments act on the stored order
  seed_book(30, 64'h3000, 32'd600);
  void'(push(add_msg(30, SIDE_BID, 64'h3002, 32'd599, 32'd10)));
  void'(push(add_msg(30, SIDE_BID, 64'h3003, 32'd598, 32'd10)));
  void'(push(add_msg(30, SIDE_BID, 64'h3004, 32'd597, 32'd10)));
  settle();
  mark = predicted();
  send(execute_msg(31, 64'h3000, 32'd2));
  expect_outcome(OUTCOME_REDUCED, "mismatched execute");
  send(cancel_msg(32, 64'h3000, 32'd3));
  send(delete_msg(33, 64'h3002));
  send(replace_msg(34, 64'h3003, 64'h3005, 32'd601, 32'd4));
  expect_outcome(OUTCOME_REPLACED, "mismatched replace");
  settle();
  expect_published(mark, 4, "four mismatched messages");
  expect_last(record_of(30, 32'd8, '{601, 4, 600, 5, 597, 10}, '{605, 10, 0, 0, 0, 0}),
              "mismatched messages applied to instrument 30");
  if (model.counters[COUNT_MISMATCH] != 4) fail("mismatches not counted");
  query(30, "after mismatches");
  query(34, "message instrument of a mismatch");
  note("mismatches done");

  // A replace whose new reference is live drops the new order
  mark = predicted();
  send(replace_msg(30, 64'h3004, 64'h3005, 32'd602, 32'd4));
  expect_outcome(OUTCOME_DUPLICATE, "replace onto a live reference");
  settle();
  expect_published(mark, 1, "replace onto a live reference");
  query(30, "after the replace duplicate");
  if (model.query_result.orders != 3) fail("replace duplicate did not remove the old order");

  // A replace onto its own reference
  send(clear_msg(30));
  seed_book(30, 64'h3100, 32'd700);
  mark = predicted();
  send(replace_msg(30, 64'h3100, 64'h3100, 32'd702, 32'd6));
  expect_outcome(OUTCOME_REPLACED, "replace onto its own reference");
  settle();
  expect_last(record_of(30, 32'd12, '{702, 6, 0, 0, 0, 0}, '{705, 10, 0, 0, 0, 0}),
              "replace onto its own reference");
  send(execute_msg(30, 64'h3100, 32'd6));
  expect_outcome(OUTCOME_REMOVED, "execute of the replaced order");
  settle();
  note("replace duplicates done");
endtask

// Fill one set and the stash, then adds and replaces without room
task automatic test_book_table_full();
  logic [63:0] reference;
  int          mark;

  // Four ways and sixteen stash entries take orders of one set
  for (int k = 0; k < 20; k++) begin
    reference = reference_in_set(100, k, SET_BITS);
    if (fold_reference(reference, SET_BITS) != 100) fail("reference outside set 100");
    void'(push(add_msg(40, SIDE_BID, reference, 32'd500, 32'd1)));
  end
  void'(push(add_msg(40, SIDE_ASK, 64'h4_0000, 32'd510, 32'd1)));
  settle();
  query(40, "set 100 and the stash full");
  if (model.query_result.orders != 21) fail("model does not hold 21 orders");
  note("set 100 and the stash hold 20 orders");

  // The next add of the set finds no room, and its quantity still counts
  mark = predicted();
  send(add_msg(40, SIDE_BID, reference_in_set(100, 20, SET_BITS), 32'd500, 32'd1));
  expect_outcome(OUTCOME_TABLE_FULL, "add to a full set");
  settle();
  expect_published(mark, 1, "table full");
  query(40, "after table full");

  // A freed stash entry and a freed way take the next adds
  send(delete_msg(40, reference_in_set(100, 10, SET_BITS)));
  send(add_msg(40, SIDE_BID, reference_in_set(100, 21, SET_BITS), 32'd500, 32'd1));
  expect_outcome(OUTCOME_STORED, "add into the freed stash entry");
  send(delete_msg(40, reference_in_set(100, 1, SET_BITS)));
  send(add_msg(40, SIDE_BID, reference_in_set(100, 22, SET_BITS), 32'd500, 32'd1));
  expect_outcome(OUTCOME_STORED, "add into the freed way");
  send(add_msg(40, SIDE_BID, reference_in_set(100, 23, SET_BITS), 32'd500, 32'd1));
  expect_outcome(OUTCOME_TABLE_FULL, "add to the full set again");
  query(40, "after refills");
  note("freed entries reused");

  // Fill the four ways of set 200 on another instrument
  for (int k = 0; k < 4; k++) begin
    void'(push(add_msg(41, SIDE_ASK, reference_in_set(200, k, SET_BITS), 32'd800, 32'd2)));
  end
  void'(push(add_msg(41, SIDE_BID, 64'h4_1000, 32'd790, 32'd2)));
  settle();

  // A replace from a way into the full set 200 has no room
  mark = predicted();
  send(replace_msg(
       40, reference_in_set(100, 0, SET_BITS), reference_in_set(200, 4, SET_BITS), 32'd499, 32'd3));
  expect_outcome(OUTCOME_TABLE_FULL, "replace with no room");
  settle();
  query(40, "after the replace with no room");

  // A replace from the stash into set 200 takes the stash entry it frees
  send(replace_msg(
       40, reference_in_set(100, 12, SET_BITS), reference_in_set(200, 5, SET_BITS), 32'd498, 32'd3
       ));
  expect_outcome(OUTCOME_REPLACED, "replace from the stash into a full set");
  send(add_msg(41, SIDE_ASK, reference_in_set(200, 6, SET_BITS), 32'd801, 32'd2));
  expect_outcome(OUTCOME_TABLE_FULL, "add to set 200 with the stash full");
  settle();
  query(41, "set 200");
  note("replaces without room done");

  // A clear frees every way and stash entry of the instrument
  send(clear_msg(40));
  for (int k = 0; k < 20; k++) begin
    void'(push(add_msg(42, SIDE_BID, reference_in_set(100, 100 + k, SET_BITS), 32'd300 + 32'(k % 3),
                       32'd1)));
  end
  settle();
  expect_outcome(OUTCOME_STORED, "set 100 refilled after the clear");
  query(40, "cleared");
  query(42, "refilled");
  check_registers("table full");
endtask

// Unknown kinds and zero quantities are dropped, and a delete or clear needs no quantity
task automatic test_book_drops();
  int   mark;
  msg_t msg;

  seed_book(50, 64'h5000, 32'd100);
  mark = predicted();
  send(kind_msg(6, 50, 64'h5000, 32'd1));
  expect_outcome(OUTCOME_DROP_KIND, "kind 6");
  send(kind_msg(7, 50, 64'h5000, 32'd1));
  expect_outcome(OUTCOME_DROP_KIND, "kind 7");
  send(add_msg(50, SIDE_BID, 64'h5002, 32'd101, 32'd0));
  expect_outcome(OUTCOME_DROP_ZERO, "add of 0");
  send(execute_msg(50, 64'h5000, 32'd0));
  expect_outcome(OUTCOME_DROP_ZERO, "execute of 0");
  send(cancel_msg(50, 64'h5000, 32'd0));
  expect_outcome(OUTCOME_DROP_ZERO, "cancel of 0");
  send(replace_msg(50, 64'h5000, 64'h5003, 32'd102, 32'd0));
  expect_outcome(OUTCOME_DROP_ZERO, "replace of 0");
  settle();
  expect_published(mark, 0, "dropped messages");
  query(50, "after drops");

  // Reserved bits are ignored
  msg = add_msg(50, SIDE_BID, 64'h5004, 32'd99, 32'd4);
  msg.reserved = '1;
  send(msg);
  expect_outcome(OUTCOME_STORED, "add with reserved bits set");

  // Delete and clear carry no quantity
  send(delete_msg(50, 64'h5000));
  expect_outcome(OUTCOME_REMOVED, "delete with quantity 0");
  send(clear_msg(50));
  expect_outcome(OUTCOME_CLEARED, "clear with quantity 0");
  settle();
  expect_published(mark, 3, "reserved add, delete and clear");
  if (model.counters[COUNT_DROP_KIND] != 2 || model.counters[COUNT_DROP_ZERO] != 4) begin
    fail("drop counters in the model are off");
  end
endtask

`BOOK_TEST("book_outcomes", test_book_outcomes)
`BOOK_TEST("book_table_full", test_book_table_full)
`BOOK_TEST("book_drops", test_book_drops)
