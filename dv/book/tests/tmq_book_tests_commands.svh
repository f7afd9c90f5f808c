// Command and register tests: clears in traffic, FIFO full, registers, queries

// Clear message and clear command among operations of the same instrument
task automatic test_book_clear_mid_traffic();
  // Operations of instrument 81 on both sides of its clear message, back to back
  for (int n = 0; n < 30; n++) begin
    void'(push(add_msg(80 + n % 4, SIDE_BID, 64'hE000 + 64'(n), 32'(500 + n), 32'd3)));
  end
  void'(push(clear_msg(81)));
  void'(push(add_msg(81, SIDE_BID, 64'hE001, 32'd600, 32'd5)));
  void'(push(execute_msg(81, 64'hE005, 32'd1)));
  void'(push(add_msg(81, SIDE_ASK, 64'hE101, 32'd700, 32'd5)));
  for (int n = 30; n < 50; n++) begin
    void'(push(add_msg(80 + n % 4, SIDE_ASK, 64'hE000 + 64'(n), 32'(900 - n), 32'd3)));
  end
  drain();
  settle();
  query(81, "after the clear message");
  if (model.query_result.orders != 7 || !model.query_result.book[20]) begin
    fail("retired reference not free, or unknown execute not inexact, in the model");
  end
  note("clear message among its own operations done");

  // A clear command while the feed runs at the full rate
  for (int n = 0; n < 60; n++) begin
    void'(push(
        add_msg(
            80 + n % 4,
            (n % 2 == 0) ? SIDE_BID : SIDE_ASK,
            64'hE200 + 64'(n),
            (n % 2 == 0) ? 32'(300 + n) : 32'(1300 - n),
            32'd2)
    ));
  end
  step(40);
  clear_instrument(82);
  step(6);
  clear_instrument(83);
  drain();
  settle();
  query(82, "after the clear command");
  query(83, "after the second clear command");
  note("clear commands in traffic done");
endtask

// Clear-all in traffic: messages wait, every non-empty view publishes, numbers go on
task automatic test_book_clear_all_mid_traffic();
  logic   [31:0] status;
  logic   [ 1:0] resp;
  int            ticket;
  int            mark;
  longint        handshake;

  for (int n = 0; n < 40; n++) begin
    void'(push(add_msg(n % 10, SIDE_BID, 64'hF000 + 64'(n), 32'(200 + n), 32'd4)));
  end
  for (int n = 0; n < 6; n++) begin
    void'(push(add_msg(1000 + n, SIDE_ASK, 64'hF100 + 64'(n), 32'd900, 32'd4)));
  end
  step(30);
  mark   = predicted();
  ticket = u_axi.write_start(ADDR_CONTROL, 32'h1);

  // STATUS shows the command running while messages wait
  step(300);
  read_reg(ADDR_STATUS, status);
  if (!status[1]) fail($sformatf("STATUS 0x%08h during a clear-all", status));
  for (int n = 0; n < 10; n++) begin
    void'(push(add_msg(n, SIDE_ASK, 64'hF200 + 64'(n), 32'd950, 32'd1)));
  end
  u_axi.write_wait(ticket, resp);
  handshake = u_axi.write_cycle_of[ticket];
  if (resp != RESP_OKAY) fail($sformatf("clear-all answered %0d", resp));
  note($sformatf("clear-all answered after %0d cycles", u_axi.response_cycle_of[ticket] - handshake
       ));
  if (u_axi.response_cycle_of[ticket] - handshake < 2046) fail("clear-all answered too soon");
  read_reg(ADDR_STATUS, status);
  if (status[1]) fail($sformatf("STATUS 0x%08h after the clear-all", status));
  drain();
  settle();
  note($sformatf("%0d records after the clear-all handshake", predicted() - mark));
  for (int i = 0; i < 10; i++) query(i, $sformatf("instrument %0d after the clear-all", i));
  query(1003, "instrument 1003 after the clear-all");
  query(500, "an instrument never used");
endtask

// Record FIFO full with the sink held: the credit stops messages, then a replace and a command
task automatic test_book_fifo_full();
  longint        base;
  int            ticket;
  int            writes_before;
  logic   [ 1:0] resp;
  logic   [31:0] status;

  // Eight publishing adds are taken and no more
  u_sink.hold();
  base = u_feed.accepted;
  for (int n = 0; n < 20; n++) begin
    void'(push(add_msg(100 + n, SIDE_BID, 64'h1_0000 + 64'(n), 32'd100, 32'd1)));
  end
  step(200);
  if (u_feed.accepted - base != longint'(FIFO_DEPTH)) begin
    fail($sformatf(
         "%0d messages taken with the sink held, expected %0d", u_feed.accepted - base, FIFO_DEPTH
         ));
  end
  for (int n = 0; n < 40; n++) begin
    if (msg_ready) fail("msg_ready_o high with no credit left");
    step();
  end
  note($sformatf("%0d messages taken with the sink held", u_feed.accepted - base));
  u_sink.set_ready();
  drain();
  settle();

  // Seven records held, then a replace takes the last entry and publishes once
  u_sink.hold();
  base = u_feed.accepted;
  for (int n = 0; n < 7; n++) begin
    void'(push(add_msg(120 + n, SIDE_BID, 64'h1_1000 + 64'(n), 32'd200, 32'd1)));
  end
  step(60);
  void'(push(replace_msg(100, 64'h1_0000, 64'h1_0100, 32'd101, 32'd2)));
  for (int n = 0; n < 4; n++) begin
    void'(push(add_msg(130 + n, SIDE_BID, 64'h1_2000 + 64'(n), 32'd300, 32'd1)));
  end
  step(200);
  if (u_feed.accepted - base != 8) begin
    fail($sformatf("%0d messages taken around the replace, expected 8", u_feed.accepted - base));
  end
  u_sink.set_ready();
  drain();
  settle();
  note("replace into the last FIFO entry done");

  // A command waits for credit, and so does its write response
  u_sink.hold();
  for (int n = 0; n < 8; n++) begin
    void'(push(add_msg(140 + n, SIDE_ASK, 64'h1_3000 + 64'(n), 32'd400, 32'd1)));
  end
  drain();
  step(40);
  writes_before = u_axi.writes_done;
  ticket = u_axi.write_start(ADDR_CLEAR, 32'd120);
  void'(push(add_msg(150, SIDE_BID, 64'h1_4000, 32'd500, 32'd1)));
  step(200);
  if (u_axi.writes_done != writes_before) fail("clear command answered without credit");
  read_reg(ADDR_STATUS, status);
  if (!status[1]) fail($sformatf("STATUS 0x%08h while a command waits", status));
  u_sink.set_ready();
  u_axi.write_wait(ticket, resp);
  if (resp != RESP_OKAY) fail($sformatf("waiting clear answered %0d", resp));
  drain();
  settle();
  query(120, "cleared while the FIFO was full");
  note("command under a full FIFO done");
endtask

// Register map, ERROR write-one-to-clear, counter clear, unmapped addresses
task automatic test_book_registers();
  logic [31:0] value;
  logic [ 1:0] resp;
  msg_t        msg;

  // Constant and idle values
  read_reg(ADDR_SIZE, value);
  if (value != 32'h0010_0400) fail($sformatf("SIZE reads 0x%08h", value));
  check_reg(ADDR_STATUS, "idle STATUS");
  check_reg(ADDR_CONTROL, "CONTROL");
  check_reg(ADDR_CLEAR, "CLEAR");
  check_reg(12'h024, "unmapped 0x024");
  check_reg(12'h0FC, "unmapped 0x0FC");
  check_reg(12'h154, "first address past the counters");
  check_reg(12'hFFC, "unmapped 0xFFC");
  write_reg(12'h024, 32'hFFFF_FFFF, resp);
  if (resp != RESP_OKAY) fail($sformatf("unmapped write answered %0d", resp));
  write_reg(ADDR_CONTROL, 32'h0, resp);
  if (resp != RESP_OKAY) fail($sformatf("CONTROL write of 0 answered %0d", resp));
  check_registers("idle");

  // One event of each kind that messages alone can raise quickly
  void'(push(add_msg(200, SIDE_BID, 64'h2_0000, 32'd100, 32'd5)));
  void'(push(add_msg(200, SIDE_BID, 64'h2_0000, 32'd100, 32'd5)));
  void'(push(execute_msg(201, 64'h2_0000, 32'd1)));
  void'(push(execute_msg(200, 64'h2_0001, 32'd1)));
  void'(push(kind_msg(7, 200, 64'h2_0002, 32'd1)));
  void'(push(cancel_msg(200, 64'h2_0000, 32'd10)));
  drain();
  msg = add_msg(202, SIDE_ASK, 64'h2_0003, 32'd300, 32'd5);
  msg.feed_seq = u_feed.next_seq + 5;
  u_feed.push_raw(msg);
  msg.feed_seq  = u_feed.next_seq;
  msg.reference = 64'h2_0004;
  u_feed.push_raw(msg);
  u_feed.next_seq += 6;
  settle();
  read_reg(ADDR_ERROR, value);
  if (value != 32'h0000_00BF) fail($sformatf("ERROR reads 0x%08h, expected 0x000000BF", value));
  check_registers("after one event of each kind");

  // Clear two bits, then all
  write_reg(ADDR_ERROR, 32'h0000_0009, resp);
  check_reg(ADDR_ERROR, "ERROR after clearing bits 0 and 3");
  check_reg(ADDR_STATUS, "STATUS with errors left");
  write_reg(ADDR_ERROR, 32'h0000_01FF, resp);
  read_reg(ADDR_ERROR, value);
  if (value != 0) fail($sformatf("ERROR reads 0x%08h after clearing all", value));
  check_reg(ADDR_STATUS, "STATUS with no errors");
  note("write-one-to-clear of ERROR done");

  // Counter clear keeps LIVE and brings LIVE_PEAK down to it
  for (int n = 0; n < 6; n++) begin
    void'(push(add_msg(203, SIDE_BID, 64'h2_1000 + 64'(n), 32'(50 + n), 32'd1)));
  end
  for (int n = 0; n < 4; n++) void'(push(delete_msg(203, 64'h2_1000 + 64'(n))));
  settle();
  check_registers("before the counter clear");
  write_reg(ADDR_CONTROL, 32'h2, resp);
  if (resp != RESP_OKAY) fail($sformatf("counter clear answered %0d", resp));
  if (model.counters[COUNT_LIVE_PEAK] != model.counters[COUNT_LIVE] ||
      model.counters[COUNT_ADD] != 0) begin
    fail("model counters not cleared");
  end
  check_registers("after the counter clear");
  send(add_msg(203, SIDE_BID, 64'h2_1010, 32'd70, 32'd1));
  settle();
  check_registers("one add after the counter clear");
endtask

// Query results in every state, a query right behind a message, and commands in the sweep
task automatic test_book_query();
  logic   [ 1:0] resp;
  logic   [31:0] value;
  longint        handshake;

  // An instrument never used
  query(300, "untouched instrument");
  if (model.query_result != '0) fail("model reports state for an untouched instrument");

  // Both sides, a query right behind the message that changed them
  void'(push(add_msg(301, SIDE_BID, 64'h3_0000, 32'd100, 32'd5)));
  void'(push(add_msg(301, SIDE_ASK, 64'h3_0001, 32'd105, 32'd5)));
  u_feed.send(add_msg(301, SIDE_ASK, 64'h3_0002, 32'd106, 32'd5), handshake);
  query(301, "query behind an add");
  if (model.query_result.orders != 3 || model.query_result.book[12:8] != 2) begin
    fail("query in the model missed the add before it");
  end

  // Inexact, and the number of the last record
  send(delete_msg(301, 64'h3_0009));
  settle();
  query(301, "inexact instrument");
  if (!model.query_result.book[20] || model.query_result.seq_num != 4) begin
    fail("model query of the inexact instrument is off");
  end
  note("queries done");

  // Commands in the initialization sweep are refused, a counter clear is not
  @(negedge clk);
  rst_ni = 1'b0;
  step(4);
  rst_ni = 1'b1;
  step(10);
  write_reg(ADDR_CONTROL, 32'h1, resp);
  if (resp != RESP_SLVERR) fail($sformatf("clear-all in the sweep answered %0d", resp));
  write_reg(ADDR_CLEAR, 32'd5, resp);
  if (resp != RESP_SLVERR) fail($sformatf("CLEAR in the sweep answered %0d", resp));
  write_reg(ADDR_QUERY, 32'd5, resp);
  if (resp != RESP_SLVERR) fail($sformatf("QUERY in the sweep answered %0d", resp));
  write_reg(ADDR_CONTROL, 32'h2, resp);
  if (resp != RESP_OKAY) fail($sformatf("counter clear in the sweep answered %0d", resp));
  read_reg(ADDR_SIZE, value);
  if (value != 32'h0010_0400) fail($sformatf("SIZE reads 0x%08h in the sweep", value));
  if (msg_ready) fail("sweep ended before the checks");
  wait_ready();
  step(2);
  query(301, "after reset");
  if (model.query_result != '0) fail("model keeps state across reset");
  check_registers("after reset");
endtask

`BOOK_TEST("book_clear_mid_traffic", test_book_clear_mid_traffic)
`BOOK_TEST("book_clear_all_mid_traffic", test_book_clear_all_mid_traffic)
`BOOK_TEST("book_fifo_full", test_book_fifo_full)
`BOOK_TEST("book_registers", test_book_registers)
`BOOK_TEST("book_query", test_book_query)
