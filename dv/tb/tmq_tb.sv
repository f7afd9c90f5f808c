// Quote engine testbench

module tmq_tb;
  timeunit 1ns; timeprecision 1ps;

  // Tests ignore the outputs of the tasks they call where they check nothing about them, and
  // instrument arguments are plain integers of which the low bits count
  /* verilator lint_off UNUSEDSIGNAL */
  import tmq_pkg::*;
  import tmq_tb_pkg::*;
  import tmq_model_pkg::*;
  import tmq_sb_pkg::*;

  // Clock at 575 MHz, period 1.739 ns
  logic clk = 1'b0;
  always begin
    #0.870 clk = 1'b1;
    #0.869 clk = 1'b0;
  end

  // Reset falls just after time 0 so that flops with an asynchronous reset see an edge
  logic rst_ni = 1'b1;
  initial #0.1 rst_ni = 1'b0;

  // Cycle counters: cycle restarts at every reset, clock_count never does
  longint cycle = -1;
  longint clock_count = 0;
  longint reset_base = 0;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= -1;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always @(posedge clk) clock_count <= clock_count + 1;

  // Ports
  logic         book_valid;
  logic         book_ready;
  book_t        book_data;
  logic         fill_valid;
  logic         fill_ready;
  fill_t        fill_data;
  logic         req_valid;
  logic         req_ready;
  req_t         req_data;
  logic         ack_valid;
  logic         ack_ready;
  ack_t         ack_data;
  logic         awvalid;
  logic         awready;
  logic  [11:0] awaddr;
  logic  [ 2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic  [31:0] wdata;
  logic  [ 3:0] wstrb;
  logic         bvalid;
  logic         bready;
  logic  [ 1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic  [11:0] araddr;
  logic  [ 2:0] arprot;
  logic         rvalid;
  logic         rready;
  logic  [31:0] rdata;
  logic  [ 1:0] rresp;

  // Design under test
  tmq_top u_dut (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .book_valid_i (book_valid),
      .book_ready_o (book_ready),
      .book_i       (book_data),
      .fill_valid_i (fill_valid),
      .fill_ready_o (fill_ready),
      .fill_i       (fill_data),
      .req_valid_o  (req_valid),
      .req_ready_i  (req_ready),
      .req_o        (req_data),
      .ack_valid_i  (ack_valid),
      .ack_ready_o  (ack_ready),
      .ack_i        (ack_data),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_awaddr (awaddr),
      .s_axi_awprot (awprot),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_bresp  (bresp),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_araddr (araddr),
      .s_axi_arprot (arprot),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp)
  );

  // Bus-functional models
  tmq_book_source u_book (
      .clk    (clk),
      .cycle_i(clock_count),
      .valid_o(book_valid),
      .ready_i(book_ready),
      .data_o (book_data)
  );

  tmq_fill_source u_fill (
      .clk    (clk),
      .cycle_i(clock_count),
      .valid_o(fill_valid),
      .ready_i(fill_ready),
      .data_o (fill_data)
  );

  tmq_request_sink u_sink (
      .clk    (clk),
      .rst_ni (rst_ni),
      .cycle_i(clock_count),
      .valid_i(req_valid),
      .ready_o(req_ready),
      .data_i (req_data)
  );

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

  tmq_axi_master u_axi (
      .clk    (clk),
      .cycle_i(clock_count),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .awprot (awprot),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp)
  );

  // Scoreboard and test state
  tmq_scoreboard        sb;
  string                test_name = "none";
  int unsigned          seed = 1;
  longint               deadline = 3000000;
  bit                   finished = 1'b0;

  // Book handshakes in order, and their cycle by instrument and sequence
  book_log_t            book_log                [       $];
  longint               book_cycle_of           [longint];

  // Shadow of the staging window and the write in flight
  record_t              window;
  logic          [11:0] write_address;
  logic          [31:0] write_data;
  longint               write_cycle;
  logic signed   [31:0] pos_value;
  bit                   write_open = 1'b0;

  // Records staged and committed, as the tests know them
  record_t              staged_record           [int unsigned];
  record_t              active_record           [int unsigned];

  // Positions from fills and loads, and the last book sent per instrument
  logic signed   [31:0] tb_position             [    1024];
  book_t                last_book               [int unsigned];

  // Counter values at a mark
  logic          [31:0] counter_base            [COUNTERS];

  // Handshakes per port since the last reset
  longint               book_count = 0;
  longint               fill_count = 0;
  longint               request_count = 0;
  longint               ack_count = 0;

  // Request beat waiting on the port since a cycle, and the read in flight
  bit                   request_waiting = 1'b0;
  longint               request_valid_cycle = 0;
  logic          [11:0] read_address;

  bit                   watch_book_ready = 1'b0;
  book_t                scratch_book;

  // Report an error
  function automatic void fail(string message);
    tmq_tb_log::fail(message);
  endfunction

  // Report progress
  function automatic void note(string message);
    tmq_tb_log::note(message);
  endfunction

  always @(cycle) tmq_tb_log::cycle = cycle;

  // Key of an update by instrument and low sequence bits
  function automatic longint update_key(logic [INSTR_W-1:0] instrument,
                                        logic [REQ_SEQ_W-1:0] seq_value);
    return longint'({instrument, seq_value});
  endfunction

  // Window field by address
  function automatic void window_write(logic [11:0] address, logic [31:0] data);
    case (address)
      REG_W_MODE: window.mode = mode_e'(data[2:0]);
      REG_W_SOURCE: window.source = source_e'(data[1:0]);
      REG_W_BAND_COUNT: window.band_count = data[2:0];
      REG_W_HALF_SPREAD: window.half_spread = data;
      REG_W_SKEW: window.skew = data;
      REG_W_WIDEN: window.widen = data;
      REG_W_BASE_SIZE: window.base_size = data;
      REG_W_SOFT_LIMIT: window.soft_limit = data;
      REG_W_HARD_LIMIT: window.hard_limit = data;
      REG_W_LOT: window.lot = data;
      REG_W_EDGE0: window.band_edge[0] = data;
      REG_W_EDGE1: window.band_edge[1] = data;
      REG_W_EDGE2: window.band_edge[2] = data;
      REG_W_TICK0: window.tick[0] = data;
      REG_W_TICK1: window.tick[1] = data;
      REG_W_TICK2: window.tick[2] = data;
      REG_W_TICK3: window.tick[3] = data;
      REG_W_COLLAR: window.collar = data;
      REG_W_THRESHOLD: window.threshold = data;
      REG_W_TOKEN_DEPTH: window.token_depth = data[7:0];
      REG_W_TOKEN_SHIFT: window.token_shift = data[4:0];
      default: ;
    endcase
  endfunction

  // Reset of the scoreboard and shadows
  function automatic void clear_shadows();
    if (sb != null) sb.reset();
    window = '0;
    write_open = 1'b0;
    pos_value = '0;
    staged_record.delete();
    active_record.delete();
    for (int i = 0; i < 1024; i++) tb_position[i] = '0;
    book_count = 0;
    request_waiting = 1'b0;
    fill_count = 0;
    request_count = 0;
    ack_count = 0;
  endfunction

  always @(negedge rst_ni) clear_shadows();

  // Saturating position update
  function automatic logic signed [31:0] add_position(logic signed [31:0] position,
                                                      logic signed [31:0] quantity);
    longint sum;
    sum = longint'(position) + longint'(quantity);
    if (sum > 64'sh7FFF_FFFF) return 32'sh7FFF_FFFF;
    if (sum < -64'sh8000_0000) return 32'sh8000_0000;
    return 32'(sum);
  endfunction

  // No port may accept during reset or the initialization sweep
  always @(posedge clk) begin
    if (!rst_ni || cycle < 2048) begin
      if (book_ready || fill_ready || ack_ready || awready || wready || arready) begin
        fail($sformatf(
             "a port is ready during reset or initialization at %0t: %b",
             $realtime,
             {
               book_ready, fill_ready, ack_ready, awready, wready, arready
             }
             ));
      end
      if (req_valid || bvalid || rvalid) begin
        fail($sformatf(
             "a response is valid during reset or initialization at %0t: %b",
             $realtime,
             {
               req_valid, bvalid, rvalid
             }
             ));
      end
    end
    if (watch_book_ready && rst_ni && !book_ready) fail("book ready low after initialization");
  end

  // Cover points at the ports. Each covergroup is named cg_tmq_*, and its bins appear in the
  // coverage data as cg_tmq_<group>.cp_<point>.<bin>.
  int          book_shape;
  int          commit_offset;
  bit          fill_flips;
  bit          fill_meets_replace;
  logic [ 1:0] kill_port;
  req_kind_e   request_kind;
  bit          other_in_flight;
  bit          ack_bad;
  int          ack_status;
  int          ack_request;
  int          unacked_now;
  longint      commit_clock = -1000;
  bit          commit_flipped[int unsigned];

  covergroup cg_tmq_book_shape;
    cp_shape: coverpoint book_shape {
      bins two_sided = {0}; bins bid_only = {1}; bins ask_only = {2}; bins locked = {3};
      bins crossed = {4}; bins empty = {5};
    }
  endgroup

  covergroup cg_tmq_band_rounding;
    cp_rounding: coverpoint sb.last_rounding {
      bins same_band = {0}; bins into_next_band = {1}; bins onto_edge = {2};
    }
  endgroup

  covergroup cg_tmq_commit_update;
    cp_offset: coverpoint commit_offset {
      bins earlier = {[-3 : -1]}; bins same_cycle = {0}; bins next_cycle = {1};
      bins later = {[2 : 12]};
    }
  endgroup

  covergroup cg_tmq_fill_flip;
    cp_flip: coverpoint fill_flips {bins keeps_sign = {0}; bins flips_sign = {1};}
    cp_replace: coverpoint fill_meets_replace {bins no_replace = {0}; bins replace_in_flight = {1};}
    cx_flip_replace: cross cp_flip, cp_replace;
  endgroup

  covergroup cg_tmq_kill_port;
    cp_port: coverpoint kill_port {
      bins idle = {2'b00, 2'b01}; bins stalled = {2'b10}; bins taken = {2'b11};
    }
  endgroup

  covergroup cg_tmq_side_state;
    cp_kind: coverpoint request_kind {bins new_quote = {REQ_NEW}; bins replace = {REQ_REPLACE};
                                      bins cancel = {REQ_CANCEL};}
    cp_other_side: coverpoint other_in_flight {bins idle = {0}; bins in_flight = {1};}
    cp_unacked: coverpoint unacked_now {
      bins one = {1}; bins up_to_slots = {[2 : 64]}; bins past_slots = {[65 : 2048]};
    }
    cx_kind_other: cross cp_kind, cp_other_side;
  endgroup

  covergroup cg_tmq_ack;
    cp_status: coverpoint ack_status {bins accepted = {0}; bins unknown = {1}; bins other = {[2 : 3]};}
    cp_request: coverpoint ack_request {
      bins new_quote = {REQ_NEW}; bins replace = {REQ_REPLACE}; bins cancel = {REQ_CANCEL};
    }
    cx_status_request: cross cp_status, cp_request;
  endgroup

  covergroup cg_tmq_ack_check;
    cp_check: coverpoint ack_bad {bins valid = {0}; bins bad = {1};}
  endgroup

  cg_tmq_book_shape    cover_book_shape = new();
  cg_tmq_band_rounding cover_band_rounding = new();
  cg_tmq_commit_update cover_commit_update = new();
  cg_tmq_fill_flip     cover_fill_flip = new();
  cg_tmq_kill_port     cover_kill_port = new();
  cg_tmq_side_state    cover_side_state = new();
  cg_tmq_ack           cover_ack = new();
  cg_tmq_ack_check     cover_ack_check = new();

  // Classify a book handshake, and time it against the last commit that flipped its instrument
  function automatic void sample_book(book_t book);
    bit bid;
    bit ask;
    bid = book.bid[0].quantity != 0;
    ask = book.ask[0].quantity != 0;
    if (bid && ask) begin
      if (book.bid[0].price == book.ask[0].price) book_shape = 3;
      else if (book.bid[0].price > book.ask[0].price) book_shape = 4;
      else book_shape = 0;
    end else begin
      book_shape = bid ? 1 : ask ? 2 : 5;
    end
    cover_book_shape.sample();
    if (clock_count - commit_clock >= 1 && clock_count - commit_clock <= 12 &&
        commit_flipped.exists(int'(book.instrument))) begin
      commit_offset = int'(clock_count - commit_clock);
      cover_commit_update.sample();
    end
  endfunction

  // Time a commit against the book handshakes of its instruments up to 3 cycles before it
  function automatic void sample_commit();
    commit_clock = clock_count;
    commit_flipped.delete();
    foreach (staged_record[i]) commit_flipped[i] = 1'b1;
    for (int n = book_log.size() - 1; n >= 0 && book_log[n].cycle >= clock_count - 3; n--) begin
      if (commit_flipped.exists(int'(book_log[n].book.instrument))) begin
        commit_offset = int'(book_log[n].cycle - clock_count);
        cover_commit_update.sample();
      end
    end
  endfunction

  // A fill that flips the position's sign, against a replace in flight on the instrument
  function automatic void sample_fill(fill_t fill);
    logic signed [31:0] previous;
    logic signed [31:0] next;
    previous = tb_position[fill.instrument];
    next = add_position(previous, fill.quantity);
    fill_flips = (previous > 0 && next < 0) || (previous < 0 && next > 0);
    fill_meets_replace = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (sb.sides[fill.instrument][s].in_flight &&
          sb.sides[fill.instrument][s].request.kind == REQ_REPLACE)
        fill_meets_replace = 1'b1;
    end
    cover_fill_flip.sample();
  endfunction

  // Request kind against the other side of its instrument, and acks against their requests
  function automatic void sample_request(req_t req);
    request_kind = req.kind;
    other_in_flight = sb.sides[req.instrument][!req.side].in_flight;
    unacked_now = sb.in_flight_now + 1;
    cover_side_state.sample();
  endfunction

  function automatic void sample_ack(ack_t ack);
    ack_bad = ack.slot != {ack.instrument, ack.side} ||
        !sb.sides[ack.instrument][ack.side].in_flight;
    cover_ack_check.sample();
    if (ack_bad) return;
    ack_status  = int'(ack.status);
    ack_request = int'(sb.sides[ack.instrument][ack.side].request.kind);
    cover_ack.sample();
  endfunction

  // Request port in every cycle of a kill
  always @(posedge clk) begin
    if (rst_ni && sb != null && sb.kill_in_effect()) begin
      kill_port = {req_valid, req_ready};
      cover_kill_port.sample();
    end
  end

  // Feed every handshake to the scoreboard
  always @(posedge clk) begin
    if (rst_ni && sb != null) begin
      if (book_valid && book_ready) begin
        book_log_t entry;
        sample_book(book_data);
        entry.book  = book_data;
        entry.cycle = clock_count;
        book_log.push_back(entry);
        book_cycle_of[update_key(book_data.instrument, book_data.seq_num[REQ_SEQ_W-1:0])] =
            clock_count;
        book_count++;
        sb.book(book_data, cycle);
      end
      if (fill_valid && fill_ready) begin
        sample_fill(fill_data);
        fill_count++;
        tb_position[fill_data.instrument] =
            add_position(tb_position[fill_data.instrument], fill_data.quantity);
        sb.fill(fill_data, cycle);
      end
      if (req_valid && !request_waiting) begin
        request_waiting = 1'b1;
        request_valid_cycle = cycle;
      end
      if (req_valid && req_ready) begin
        request_count++;
        request_waiting = 1'b0;
        sample_request(req_data);
        sb.request(req_data, request_valid_cycle, cycle);
        if (req_data.kind != REQ_CANCEL) cover_band_rounding.sample();
      end
      if (ack_valid && ack_ready) begin
        ack_count++;
        sample_ack(ack_data);
        sb.ack(ack_data, cycle);
      end

      // STATUS reads bound the kill's drain
      if (arvalid && arready) read_address = araddr;
      if (rvalid && rready && read_address == REG_STATUS) sb.status(rdata, cycle);

      // Writes take effect in the model at their response
      if (awvalid && awready && wvalid && wready) begin
        write_open = 1'b1;
        write_address = awaddr;
        write_data = wdata;
        write_cycle = cycle;
        if (awaddr == REG_KILL) begin
          sb.kill(wdata[0], cycle);
        end
        if (awaddr == REG_COMMIT) sample_commit();
        if (awaddr == REG_CONTROL && wdata[0]) sb.clear_counters(cycle);
      end
      if (bvalid && bready && write_open) begin
        write_open = 1'b0;
        if (bresp == 2'b00) begin
          if (write_address >= REG_W_MODE && write_address <= REG_W_TOKEN_SHIFT) begin
            window_write(write_address, write_data);
          end
          if (write_address == REG_POS_VALUE) pos_value = write_data;
          if (write_address == REG_GLOBAL_DEPTH) sb.set_global_depth(write_data);
          if (write_address == REG_STAGE) begin
            staged_record[int'(write_data[INSTR_W-1:0])] = window;
            sb.stage(int'(write_data[INSTR_W-1:0]), window);
          end
          if (write_address == REG_COMMIT) begin
            foreach (staged_record[i]) active_record[i] = staged_record[i];
            staged_record.delete();
            sb.commit(write_cycle);
          end
          if (write_address == REG_POS_LOAD) begin
            tb_position[write_data[INSTR_W-1:0]] = pos_value;
            sb.pos_load(int'(write_data[INSTR_W-1:0]), pos_value, write_cycle);
          end
        end
      end
    end
  end

  // Entries reported by the ingress in the cycle after each entry. A report with no book
  // handshake in the cycle before is a replay that entered then. A gate-level netlist has no
  // such hierarchy, so the check is left out there.
  longint             last_entry_cycle = -1;
  longint             replay_count = 0;
`ifndef TMQ_GATE_LEVEL
  logic               book_taken_before = 1'b0;
  logic [INSTR_W-1:0] book_instrument_before;

  always @(posedge clk) begin
    entry_evt_t entry;
    if (!rst_ni || sb == null) begin
      book_taken_before <= 1'b0;
    end else begin
      entry = u_dut.u_ingress.entry_o;
      if (entry.valid) begin
        last_entry_cycle = cycle - 1;
        if (!book_taken_before) begin
          replay_count++;
          sb.replay(int'(entry.instrument), cycle - 1);
        end else if (entry.instrument != book_instrument_before) begin
          fail($sformatf("entry of instrument %0d reported for a book handshake of instrument %0d",
                         entry.instrument, book_instrument_before));
        end
      end else if (book_taken_before) begin
        fail($sformatf("no entry reported for the book handshake of instrument %0d",
                       book_instrument_before));
      end
      book_taken_before <= book_valid && book_ready;
      book_instrument_before <= book_data.instrument;
    end
  end
`endif

  // Watchdog
  always @(posedge clk) begin
    if (!finished && clock_count > deadline) begin
      finished = 1'b1;
      $display("[%0d] ERROR watchdog: test %s did not finish by cycle %0d", cycle, test_name,
               deadline);
      $display("TEST %s FAILED (%0d errors)", test_name, tmq_tb_log::errors + 1);
      $finish;
    end
  end

  // Set the watchdog a number of cycles from now
  function automatic void watchdog(longint cycles);
    deadline = clock_count + cycles;
  endfunction

  // Wait whole cycles, ending after a falling edge
  task automatic step(input int unsigned cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  // Apply reset and wait for the initialization sweep to end
  task automatic reset_engine(input int unsigned low_cycles = 5);
    @(negedge clk);
    rst_ni = 1'b0;
    clear_shadows();
    step(low_cycles);
    rst_ni = 1'b1;
    reset_base = clock_count;
    wait_ready();
  endtask

  // Wait for the book stream to become ready after reset
  task automatic wait_ready();
    int unsigned waited = 0;
    while (!book_ready && waited < 5000) begin
      step();
      waited++;
    end
    if (!book_ready) fail("book ready never rose after reset");
  endtask

  // Stage one record for several instruments and commit
  task automatic configure(input int unsigned instruments[$], input record_t rec);
    u_axi.write_window(rec);
    foreach (instruments[n]) begin
      u_axi.write_ok(REG_STAGE, 32'(instruments[n]));
      u_axi.wait_not_busy();
    end
    commit_now();
  endtask

  // Configure one instrument
  task automatic configure_one(input int unsigned instrument, input record_t rec);
    int unsigned instruments[$];
    instruments.push_back(instrument);
    configure(instruments, rec);
  endtask

  // Commit and wait out the write guard
  task automatic commit_now();
    longint commit_cycle;
    u_axi.commit(commit_cycle);
    step(30);
  endtask

  // Clear the kill and wait until it has drained
  task automatic clear_kill();
    longint             clear_cycle;
    logic        [31:0] status;
    int unsigned        polls;
    u_axi.kill(1'b0, clear_cycle);
    polls = 0;
    do begin
      u_axi.read_ok(REG_STATUS, status);
      polls++;
    end while (status[STATUS_KILL_DRAINING] && polls < 1000);
    if (status[STATUS_KILL_DRAINING]) fail("kill still draining long after it was cleared");
  endtask

  // Random legal record without token limits
  function automatic record_t random_record_unlimited();
    record_t rec;
    rec = random_record();
    rec.token_depth = '0;
    return rec;
  endfunction

  // Let traffic, acks and fills settle. One process does the waiting, so each call site
  // stays small where the simulator inlines tasks.
  int unsigned settle_queue       [$];
  int          settles_issued = 0;
  int          settles_done = 0;

  initial begin
    int unsigned quiet;
    forever begin
      while (settle_queue.size() == 0) @(negedge clk);
      quiet = settle_queue.pop_front();
      u_book.drain();
      u_fill.drain();
      u_sink.wait_quiet(quiet, 200000);

      // Acks can start replays and their requests, so repeat until no ack is left to send
      do begin
        u_oe.drain();
        u_sink.wait_quiet(quiet, 200000);
      end while (u_oe.ack_queue.size() > 0 || u_oe.ack_valid_o);
      settles_done++;
    end
  end

  task automatic settle(input int unsigned quiet = 100);
    int ticket;
    ticket = settles_issued++;
    settle_queue.push_back(quiet);
    while (settles_done <= ticket) @(negedge clk);
  endtask

  // Requests logged since a mark
  function automatic int requests_since(int mark);
    return u_sink.log.size() - mark;
  endfunction

  // Desired quote of the model for one side
  function automatic void model_side(book_t book, record_t rec, logic signed [31:0] position,
                                     side_e side, output bit enable, output logic [31:0] price,
                                     output logic [31:0] quantity);
    tmq_tb_model::side_quote(book, rec, position, side, enable, price, quantity);
  endfunction

  // Check one request against expected fields
  function automatic void expect_request(req_log_t entry, req_kind_e kind, side_e side,
                                         int unsigned instrument, logic [31:0] price,
                                         logic [31:0] quantity, string what);
    req_t req;
    req = entry.req;
    if (req.kind != kind || req.side != side || req.instrument != INSTR_W'(instrument) ||
        req.price != price || req.quantity != quantity) begin
      fail($sformatf(
           "%s: got %s, expected kind %0d %s instr %0d price %0d qty %0d",
           what,
           req_text(
               req
           ),
           kind,
           side_name(
               side
           ),
           instrument,
           price,
           quantity
           ));
    end
  endfunction

  // Check that every order resting at order entry matches the model
  function automatic void check_resting(int unsigned instrument, book_t book, record_t rec,
                                        logic signed [31:0] position, string what);
    bit enable;
    logic [31:0] price;
    logic [31:0] quantity;
    logic [31:0] difference;
    for (int s = 0; s < 2; s++) begin
      model_side(book, rec, position, side_e'(s), enable, price, quantity);
      if (enable != u_oe.book_orders[instrument][s].live) begin
        fail($sformatf(
             "%s: instr %0d %s resting %0d, model wants %0d",
             what,
             instrument,
             side_name(
                 side_e'(s)
             ),
             u_oe.book_orders[instrument][s].live,
             enable
             ));
        dump_instrument(instrument);
      end else if (enable && u_oe.book_orders[instrument][s].quantity != quantity) begin
        fail($sformatf(
             "%s: instr %0d %s resting %0d@%0d, model wants size %0d",
             what,
             instrument,
             side_name(
                 side_e'(s)
             ),
             u_oe.book_orders[instrument][s].quantity,
             u_oe.book_orders[instrument][s].price,
             quantity
             ));
        dump_instrument(instrument);
      end else if (enable && u_oe.book_orders[instrument][s].price != price) begin
        // A move below the threshold leaves the live quote in place
        difference = (u_oe.book_orders[instrument][s].price > price) ?
            u_oe.book_orders[instrument][s].price - price :
            price - u_oe.book_orders[instrument][s].price;
        if (difference >= rec.threshold) begin
          fail($sformatf(
               "%s: instr %0d %s resting at %0d, model wants %0d (threshold %0d)",
               what,
               instrument,
               side_name(
                   side_e'(s)
               ),
               u_oe.book_orders[instrument][s].price,
               price,
               rec.threshold
               ));
          dump_instrument(instrument);
        end
      end
    end
  endfunction

  // Read one counter by events_t field index
  task automatic read_counter(input int index, output logic [31:0] value);
    u_axi.read_ok(REG_COUNTER_BASE + 12'(index * 4), value);
  endtask

  // First request from a mark for one instrument and side
  function automatic bit find_request(int mark, int unsigned instrument, side_e side,
                                      output req_log_t entry);
    for (int n = mark; n < u_sink.log.size(); n++) begin
      if (u_sink.log[n].req.instrument == INSTR_W'(instrument) && u_sink.log[n].req.side == side)
      begin
        entry = u_sink.log[n];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Send an update and check the requests it produces against the model
  task automatic expect_quotes(input book_t book, input record_t rec, input req_kind_e bid_kind,
                               input req_kind_e ask_kind, input string what);
    int               mark;
    int               wanted;
    longint           update_cycle;
    bit               timed_out;
    req_log_t         entry;
    req_kind_e        kind;
    bit               enable;
    logic      [31:0] price;
    logic      [31:0] quantity;

    wanted = int'(bid_kind != REQ_NONE) + int'(ask_kind != REQ_NONE);
    mark   = u_sink.log.size();
    u_book.send(book, update_cycle);
    last_book[int'(book.instrument)] = book;
    u_sink.wait_count(mark + wanted, 60, timed_out);
    step((wanted == 0) ? 40 : 4);
    if (requests_since(mark) != wanted) begin
      fail($sformatf("%s: %0d requests, expected %0d", what, requests_since(mark), wanted));
    end
    for (int s = 0; s < 2; s++) begin
      kind = (s == 0) ? bid_kind : ask_kind;
      if (kind == REQ_NONE) continue;
      if (!find_request(mark, int'(book.instrument), side_e'(s), entry)) begin
        fail($sformatf("%s: no %s request", what, side_name(side_e'(s))));
        continue;
      end
      if (kind == REQ_CANCEL) begin
        if (entry.req.kind != REQ_CANCEL)
          fail($sformatf("%s: got %s, expected a cancel", what, req_text(entry.req)));
      end else begin
        model_side(book, rec, tb_position[book.instrument], side_e'(s), enable, price, quantity);
        if (!enable)
          fail($sformatf("%s: the model pulls the %s side", what, side_name(side_e'(s))));
        expect_request(entry, kind, side_e'(s), int'(book.instrument), price, quantity, what);
      end
      if (entry.valid_cycle - update_cycle > longint'(LATENCY_LIMIT)) begin
        fail($sformatf(
             "%s: request valid %0d cycles after its update", what, entry.valid_cycle - update_cycle
             ));
      end
    end
    if (wanted == 2 && u_sink.log.size() >= mark + 2 && u_sink.log[mark].req.side != SIDE_BID) begin
      fail($sformatf("%s: ask sent ahead of bid", what));
    end
  endtask

  // Send an update with the next sequence number around a mid price and check its requests
  task automatic quote_book(input int unsigned instrument, input logic [31:0] mid,
                            input req_kind_e bid_kind, input req_kind_e ask_kind, input string what,
                            output book_t book);
    book = make_book(instrument, u_book.take_sequence(instrument), SHAPE_NORMAL, mid);
    if (!active_record.exists(instrument))
      fail($sformatf("%s: instrument %0d has no record", what, instrument));
    else expect_quotes(book, active_record[instrument], bid_kind, ask_kind, what);
  endtask

  // Request kind the decision owes a side that is not in flight, from the model and the order
  // resting at order entry (no threshold, no fill, no throttling)
  function automatic req_kind_e wanted_kind(book_t book, record_t rec, side_e side);
    bit          enable;
    logic [31:0] price;
    logic [31:0] quantity;
    bit          live;
    model_side(book, rec, tb_position[book.instrument], side, enable, price, quantity);
    live = u_oe.book_orders[book.instrument][side].live;
    if (!enable) return live ? REQ_CANCEL : REQ_NONE;
    if (!live) return REQ_NEW;
    if (u_oe.book_orders[book.instrument][side].price != price ||
        u_oe.book_orders[book.instrument][side].quantity != quantity) begin
      return REQ_REPLACE;
    end
    return REQ_NONE;
  endfunction

  // Send an update and check that it asks for exactly what the model wants, then settle
  task automatic expect_model(input book_t book, input string what);
    record_t rec;
    rec = active_record[int'(book.instrument)];
    expect_quotes(book, rec, wanted_kind(book, rec, SIDE_BID), wanted_kind(book, rec, SIDE_ASK),
                  what);
    settle(30);
  endtask

  // Send an update that must produce no request
  task automatic expect_silence(input book_t book, input string what);
    int     mark;
    longint update_cycle;
    mark = u_sink.log.size();
    u_book.send(book, update_cycle);
    step(40);
    if (requests_since(mark) != 0) begin
      fail($sformatf("%s: %0d requests, expected none", what, requests_since(mark)));
    end
  endtask

  // Counter values as the base of later deltas
  task automatic take_counter_base();
    step(50);
    u_axi.read_counters(counter_base);
  endtask

  // Deltas from reset
  task automatic take_counter_base_zero();
    foreach (counter_base[c]) counter_base[c] = '0;
  endtask

  // Compare a counter's change since the base
  task automatic check_counter_delta(input int index, input int expected);
    logic [31:0] value;
    step(50);
    read_counter(index, value);
    if (value - counter_base[index] != 32'(expected)) begin
      fail($sformatf(
           "counter %s moved by %0d, expected %0d",
           COUNTER_NAMES[index],
           value - counter_base[index],
           expected
           ));
    end
  endtask

  // Stale outcomes of book updates: out_stale less the replays dropped by the sequence check
  task automatic check_stale_delta(input int expected);
    logic [31:0] stale;
    logic [31:0] dropped;
    step(50);
    read_counter(CNT_STALE, stale);
    read_counter(CNT_REPLAY_DROPPED, dropped);
    stale = stale - counter_base[CNT_STALE];
    dropped = dropped - counter_base[CNT_REPLAY_DROPPED];
    if (stale - dropped != 32'(expected)) begin
      fail($sformatf("out_stale moved by %0d with %0d replays dropped, expected %0d stale updates",
                     stale, dropped, expected));
    end
  endtask

  // Outcome counters add up to accepted updates and replays, and port counters match the
  // handshakes
  task automatic check_outcome_sum();
    logic   [31:0] counters [COUNTERS];
    logic   [31:0] outcomes;
    longint        expected;
    step(60);
    u_axi.read_counters(counters);
    outcomes = '0;
    for (int c = CNT_OUTCOME_FIRST; c <= CNT_OUTCOME_LAST; c++) outcomes += counters[c];
    note($sformatf(
         "accepted %0d, replays %0d, outcomes %0d, requests %0d, acks %0d, fills %0d",
         counters[CNT_ACCEPTED],
         counters[CNT_REPLAYS],
         outcomes,
         counters[CNT_REQUESTS],
         counters[CNT_ACKS],
         counters[CNT_FILLS]
         ));
    if (counters[CNT_ACCEPTED] + counters[CNT_REPLAYS] != outcomes) begin
      fail($sformatf(
           "accepted %0d plus replays %0d differs from the outcome sum %0d",
           counters[CNT_ACCEPTED],
           counters[CNT_REPLAYS],
           outcomes
           ));
    end
    if (counters[CNT_ACCEPTED] != 32'(book_count)) begin
      fail($sformatf("accepted %0d, book handshakes %0d", counters[CNT_ACCEPTED], book_count));
    end
    if (counters[CNT_REQUESTS] != 32'(request_count)) begin
      fail($sformatf("requests %0d, handshakes %0d", counters[CNT_REQUESTS], request_count));
    end
    if (counters[CNT_ACKS] != 32'(ack_count)) begin
      fail($sformatf("acks %0d, handshakes %0d", counters[CNT_ACKS], ack_count));
    end
    if (counters[CNT_FILLS] != 32'(fill_count)) begin
      fail($sformatf("fills %0d, handshakes %0d", counters[CNT_FILLS], fill_count));
    end
    for (int c = 0; c < int'(COUNTERS); c++) begin
      expected = sb.expected_counter(c);
      if (expected >= 0 && counters[c] != 32'(expected)) begin
        fail($sformatf(
             "counter %s reads %0d, the model expects %0d", COUNTER_NAMES[c], counters[c], expected
             ));
      end
    end
  endtask

  // Fills of resting orders, and a few of orders already gone
  task automatic random_fills(input int unsigned cycles, input int unsigned permille);
    int unsigned instrument;
    side_e       side;
    int          quantity;
    for (int unsigned n = 0; n < cycles; n++) begin
      step();
      if ($urandom_range(0, 999) >= permille) continue;
      instrument = u_book.instrument_base + $urandom_range(0, u_book.instrument_count - 1);
      side = side_e'($urandom_range(0, 1));
      quantity = u_oe.fill_order(instrument, side, $urandom_range(1, 120));
      if (quantity == 0) begin
        if ($urandom_range(0, 19) != 0) continue;
        quantity = $urandom_range(1, 5);
      end
      u_fill.push(u_fill.make_fill(instrument, side, (side == SIDE_BID) ? quantity : -quantity));
    end
  endtask

  // Two fresh updates per instrument, then every resting order must match the model. The
  // second pass sends the new that follows an unknown-order reject of a fully filled quote.
  task automatic refresh_and_check(input int unsigned instruments[$]);
    book_t books[$];
    u_oe.reject_other_permille = 0;
    u_oe.mismatch_permille = 0;
    u_oe.ack_idle_permille = 0;
    u_sink.ready_permille = 1000;
    u_book.idle_permille = 0;
    u_book.stale_permille = 0;
    u_book.duplicate_permille = 0;
    settle();
    for (int pass = 0; pass < 2; pass++) begin
      books.delete();
      foreach (instruments[n]) begin
        books.push_back(u_book.next_book(instruments[n], SHAPE_NORMAL));
        u_book.push(books[n]);
        step(2);
      end
      settle();
    end
    foreach (instruments[n]) begin
      if (active_record.exists(instruments[n])) begin
        check_resting(instruments[n], books[n], active_record[instruments[n]],
                      tb_position[instruments[n]], "after the refresh");
      end
    end
    note($sformatf("resting orders of %0d instruments checked", instruments.size()));
  endtask

  // Print the requests logged since a mark
  function automatic void dump_requests(int mark);
    for (int n = mark; n < u_sink.log.size(); n++) begin
      $display("    request valid %0d, taken %0d: %s", u_sink.log[n].valid_cycle - reset_base,
               u_sink.log[n].handshake_cycle - reset_base, req_text(u_sink.log[n].req));
    end
  endfunction

  // Print the last updates and requests of one instrument
  function automatic void dump_instrument(int unsigned instrument);
    int shown;
    shown = 0;
    for (int n = book_log.size() - 1; n >= 0 && shown < 4; n--) begin
      if (book_log[n].book.instrument != INSTR_W'(instrument)) continue;
      shown++;
      $display("    update taken %0d: seq %0d bid %0d x %0d ask %0d x %0d",
               book_log[n].cycle - reset_base, book_log[n].book.seq_num,
               book_log[n].book.bid[0].price, book_log[n].book.bid[0].quantity,
               book_log[n].book.ask[0].price, book_log[n].book.ask[0].quantity);
    end
    shown = 0;
    for (int n = u_sink.log.size() - 1; n >= 0 && shown < 8; n--) begin
      if (u_sink.log[n].req.instrument != INSTR_W'(instrument)) continue;
      shown++;
      $display("    request taken %0d: %s", u_sink.log[n].handshake_cycle - reset_base, req_text(
               u_sink.log[n].req));
    end
    $display("    position %0d", tb_position[instrument]);
  endfunction

  // Close the test and report
  task automatic finish_test();
    int total;
    $display(
        "order entry: %0d requests, %0d rejected unknown, %0d rejected other, %0d mismatched acks",
        u_sink.received, u_oe.rejects_unknown, u_oe.rejects_other, u_oe.injected_mismatches);
    total = tmq_tb_log::errors + u_axi.errors + u_sink.errors + u_oe.errors + sb.report();
    finished = 1'b1;
    if (total == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED (%0d errors)", test_name, total);
    $finish;
  endtask

  `include "tmq_tests_basic.svh"
  `include "tmq_tests_config.svh"
  `include "tmq_tests_targets.svh"
  `include "tmq_tests_review.svh"
  `include "tmq_tests_random.svh"

  // One process per test, so no process holds every test's inlined code, each seeded from
  // +SEED
  bit started = 1'b0;
  bit matched = 1'b0;

  `define TMQ_TEST(label, body) \
    initial begin \
      wait (started); \
      if (test_name == label) begin \
        matched = 1'b1; \
        void'($urandom(seed)); \
        body(); \
        finish_test(); \
      end \
    end

  `TMQ_TEST("smoke", test_smoke)
  `TMQ_TEST("seq_first_zero", test_seq_first_zero)
  `TMQ_TEST("seq_wrap", test_seq_wrap)
  `TMQ_TEST("seq_stale_gap", test_seq_stale_gap)
  `TMQ_TEST("back_to_back_one_instrument", test_back_to_back_one_instrument)
  `TMQ_TEST("reset_mid_traffic", test_reset_mid_traffic)
  `TMQ_TEST("reset_first_cycle_access", test_reset_first_cycle_access)
  `TMQ_TEST("random_init_traffic", test_random_init_traffic)
  `TMQ_TEST("book_shapes", test_book_shapes)
  `TMQ_TEST("source_change_by_commit", test_source_change_by_commit)
  `TMQ_TEST("band_edge_crossing", test_band_edge_crossing)
  `TMQ_TEST("fill_flips_position_in_flight", test_fill_flips_position_in_flight)
  `TMQ_TEST("commit_update_offsets", test_commit_update_offsets)
  `TMQ_TEST("stage_during_traffic", test_stage_during_traffic)
  `TMQ_TEST("registers", test_registers)
  `TMQ_TEST("conservation", test_conservation)
  `TMQ_TEST("latency_unthrottled", test_latency_unthrottled)
  `TMQ_TEST("throughput_uniform", test_throughput_uniform)
  `TMQ_TEST("throughput_hot", test_throughput_hot)
  `TMQ_TEST("kill_under_backpressure", test_kill_under_backpressure)
  `TMQ_TEST("ack_meets_pending_store", test_ack_meets_pending_store)
  `TMQ_TEST("fill_after_snapshot", test_fill_after_snapshot)
  `TMQ_TEST("kill_replace_on_port", test_kill_replace_on_port)
  `TMQ_TEST("cancel_owed_slots_full", test_cancel_owed_slots_full)
  `TMQ_TEST("pending_equal_to_in_flight", test_pending_equal_to_in_flight)
  `TMQ_TEST("reduce_only_fill_drops_pending", test_reduce_only_fill_drops_pending)
  `TMQ_TEST("ack_after_reset", test_ack_after_reset)
  `TMQ_TEST("token_supersede_pending_cancel", test_token_supersede_pending_cancel)
  `TMQ_TEST("commit_keeps_other_pending", test_commit_keeps_other_pending)
  `TMQ_TEST("output_budget_two_per_update", test_output_budget_two_per_update)
  `TMQ_TEST("fill_back_to_back", test_fill_back_to_back)
  `TMQ_TEST("kill_new_unacked_quiet_book", test_kill_new_unacked_quiet_book)
  `TMQ_TEST("update_meets_fill_quiet_book", test_update_meets_fill_quiet_book)
  `TMQ_TEST("refresh_survives_second_update", test_refresh_survives_second_update)
  `TMQ_TEST("owed_cancel_keeps_newer_quote", test_owed_cancel_keeps_newer_quote)
  `TMQ_TEST("owed_cancels_bounded", test_owed_cancels_bounded)
  `TMQ_TEST("global_bucket", test_global_bucket)
  `TMQ_TEST("instrument_bucket_refill", test_instrument_bucket_refill)
  `TMQ_TEST("random_uniform", test_random_uniform)
  `TMQ_TEST("random_hot", test_random_hot)
  `TMQ_TEST("random_single", test_random_single)
  `TMQ_TEST("random_harsh", test_random_harsh)
  `TMQ_TEST("random_harsh_hot", test_random_harsh_hot)
  `TMQ_TEST("random_kill", test_random_kill)

  `include "tmq_tests_decision.svh"
  `include "tmq_tests_units.svh"
  `include "tmq_tests_inflight.svh"
  `include "tmq_tests_replay.svh"
  `include "tmq_tests_mutants.svh"
  `include "tmq_tests_stress.svh"
  `include "tmq_tests_coverage.svh"

  `undef TMQ_TEST

  // Run the selected test
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_book.seed_value = seed * 8 + 1;
    u_fill.seed_value = seed * 8 + 2;
    u_sink.seed_value = seed * 8 + 3;
    u_oe.seed_value = seed * 8 + 4;
    sb = new();
    sb.entry_log = 1'b1;
    $display("[%0d] test %s seed %0d", cycle, test_name, seed);
    watchdog(400000);
    reset_engine();
    note("initialization done");
    started = 1'b1;
    step(2);
    if (!matched) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

endmodule
