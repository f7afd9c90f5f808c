// Random risk gate tests

// Shape of the random request stream
typedef struct {
  int unsigned first;
  int unsigned count;
  int unsigned requests;
  int unsigned idle_max;
  int unsigned violate_permille;
  int unsigned malformed_permille;
  int unsigned wild_permille;
} traffic_t;

// Limit records of the random tests: even instruments open, odd ones tight with self-cross
function automatic limit_t tight_limit();
  limit_t limit;
  limit = open_limit();
  limit.self_cross = 1'b1;
  limit.max_quantity = 32'd800;
  limit.max_notional = 48'd60_000_000;
  limit.collar = 32'd1_500;
  limit.long_limit = 32'd3_000;
  limit.short_limit = 32'd3_000;
  return limit;
endfunction

task automatic random_limits(input int unsigned first, input int unsigned count);
  stage_limit(open_limit());
  for (int unsigned n = first; n < first + count; n += 2) write_ok(ADDR_LIMIT_WRITE, 32'(n));
  stage_limit(tight_limit());
  for (int unsigned n = first + 1; n < first + count; n += 2) write_ok(ADDR_LIMIT_WRITE, 32'(n));
endtask

// A side with nothing outstanding in the source's view, or -1 after a few draws
function automatic int free_slot(traffic_t traffic);
  int slot;
  for (int tries = 0; tries < 8; tries++) begin
    slot = int'({
      INSTR_W'(traffic.first + $urandom_range(0, traffic.count - 1)), side_e'($urandom_range(0, 1))
    });
    if (!u_source.outstanding[slot]) return slot;
  end
  return -1;
endfunction

// One request of the stream, mostly what a quoting source would send
function automatic req_t random_request(traffic_t traffic);
  req_t        request;
  int unsigned instrument;
  side_e       side;
  int          slot;
  bit          violate;
  longint      price;
  longint      quantity;
  req_kind_e   kind;
  violate = $urandom_range(0, 999) < traffic.violate_permille;
  slot = free_slot(traffic);
  if (slot < 0) begin
    violate = 1'b1;
    slot = int'({
      INSTR_W'(traffic.first + $urandom_range(0, traffic.count - 1)), side_e'($urandom_range(0, 1))
    });
  end
  instrument = slot / 2;
  side = side_e'(slot % 2);

  // Kind from the source's view of the side
  if (violate) kind = req_kind_e'($urandom_range(1, 3));
  else if (!u_source.live[slot]) kind = $urandom_range(0, 9) == 0 ? REQ_REPLACE : REQ_NEW;
  else kind = $urandom_range(0, 9) < 7 ? REQ_REPLACE : REQ_CANCEL;

  // Bids below 100,000 and asks above, so that self-cross happens now and then
  price = side == SIDE_BID ? 100_000 - longint'($urandom_range(0, 1200)) :
      100_000 + longint'($urandom_range(0, 1200));
  quantity = longint'($urandom_range(1, 1000));
  if ($urandom_range(0, 999) < traffic.wild_permille) begin
    case ($urandom_range(
        0, 3
    ))
      0: quantity = $urandom_range(0, 1) != 0 ? 0 : longint'($urandom());
      1: price = $urandom_range(0, 1) != 0 ? 0 : longint'($urandom());
      2: begin
        price = longint'($urandom_range(1, 32'hFFFF_FFFF));
        quantity = longint'($urandom_range(1, 32'hFFFF_FFFF));
      end
      default: price = side == SIDE_BID ? 100_500 : 99_500;
    endcase
  end
  request = kind == REQ_CANCEL ? cancel_request(instrument, side) :
      make_request(kind, instrument, side, price, quantity);
  request.generation = GEN_W'($urandom());

  // Malformed records (kind 0, a slot that does not match) and stray fields
  if ($urandom_range(0, 999) < traffic.malformed_permille) begin
    case ($urandom_range(
        0, 2
    ))
      0: request.kind = REQ_NONE;
      1: request.slot = request.slot ^ SLOT_W'($urandom_range(1, 2047));
      default: request.price = $urandom();
    endcase
  end
  return request;
endfunction

// Send the stream, keeping only a short queue at the source so that its view stays fresh
task automatic random_requests(input traffic_t traffic);
  int unsigned waited;
  for (int unsigned n = 0; n < traffic.requests; n++) begin
    while (u_source.pending() > 2) step();

    // Wait a while for a side to come free, as a quoting source would
    waited = 0;
    while (free_slot(
        traffic
    ) < 0 && waited < 100) begin
      step();
      waited++;
    end
    push_request(random_request(traffic), traffic.idle_max == 0 ? 0 : $urandom_range(
                 0, traffic.idle_max));
    if (n % 1000 == 999) note($sformatf("%0d requests queued", n + 1));
  end
  u_source.drain();
endtask

// Back-pressure on every output
function automatic void random_backpressure(int unsigned permille);
  u_order_entry.set_random(permille);
  u_ack_sink.set_random(permille);
  u_fill_sink.set_random(permille);
endfunction

// Query a sample of instruments and every one of the first few
task automatic query_sample(input int unsigned first, input int unsigned count,
                            input int unsigned samples);
  for (int unsigned n = 0; n < samples; n++) begin
    query(first + (n < count ? n : $urandom_range(0, count - 1)), "random");
  end
endtask

// Bucket and credit of the random tests: 0.375 tokens a cycle, bursts of 24, credit 2^36
task automatic random_globals();
  set_credit(64'd1 << 36);
  set_bucket(32'h6000, 32'd24, 64'd24 << 16);
endtask

// Uniform traffic over every instrument with back-pressure on every output
task automatic test_risk_random_uniform();
  traffic_t traffic;
  watchdog(600000);
  random_limits(0, CFG.instruments);
  random_globals();
  note("limits written on every instrument");
  random_backpressure(750);
  u_order_entry.overfill_permille = 20;
  traffic = '{
      first: 0,
      count: CFG.instruments,
      requests: 4000,
      idle_max: 1,
      violate_permille: 30,
      malformed_permille: 0,
      wild_permille: 60
  };
  random_requests(traffic);
  settle();
  note("stream done");
  query_sample(0, CFG.instruments, 12);
endtask

// Every request, ack and fill on one instrument
task automatic test_risk_random_one_instrument();
  traffic_t traffic;
  int unsigned instrument;
  watchdog(600000);
  instrument = $urandom_range(0, CFG.instruments - 1);
  set_limit(instrument, $urandom_range(0, 1) != 0 ? open_limit() : tight_limit());
  random_globals();
  note($sformatf("all traffic on instrument %0d", instrument));
  random_backpressure(800);
  u_order_entry.overfill_permille = 20;
  u_order_entry.delay_min = 1;
  u_order_entry.delay_max = 6;
  traffic = '{
      first: instrument,
      count: 1,
      requests: 3000,
      idle_max: 2,
      violate_permille: 150,
      malformed_permille: 0,
      wild_permille: 60
  };
  random_requests(traffic);
  settle();
  query(instrument, "one instrument");
endtask

// Random commands, kill pulses and counter clears beside the traffic
task automatic random_commands(input int unsigned first, input int unsigned count,
                               input int unsigned rounds, ref bit done);
  int unsigned instrument;
  for (int unsigned n = 0; n < rounds && !done; n++) begin
    step($urandom_range(20, 200));
    instrument = first + $urandom_range(0, count - 1);
    case ($urandom_range(
        0, 11
    ))
      0: set_limit(instrument, $urandom_range(0, 1) != 0 ? open_limit() : tight_limit());
      1: begin
        limit_t limit;
        limit = tight_limit();
        limit.enabled = $urandom_range(0, 3) != 0;
        limit.long_limit = $urandom_range(0, 4000);
        limit.short_limit = $urandom_range(0, 4000);
        limit.reference = 32'(100_000 + $urandom_range(0, 1000) - 500);
        limit.collar = $urandom_range(0, 2000);
        set_limit(instrument, limit);
      end
      2: set_position(instrument, longint'($urandom_range(0, 6000)) - 3000);
      3: reset_side(instrument, side_e'($urandom_range(0, 1)));
      4: query(instrument, "mid-traffic");
      5: set_credit(64'd1 << $urandom_range(28, 40));
      6: write_ok(ADDR_REFILL, $urandom_range(0, 32'h14000));
      7: write_ok(ADDR_BURST, $urandom_range(0, 40));
      8: write_ok(ADDR_TOKENS, $urandom_range(0, 32'h30_0000));
      9: pulse_kill($urandom_range(1, 40));
      10: begin
        set_kill(1'b1);
        step($urandom_range(0, 40));
        set_kill(1'b0);
      end
      default: if ($urandom_range(0, 3) == 0) clear_counters();
    endcase
  end
endtask

// Everything at once: commands, kill pulses, malformed and stray records, back-pressure
task automatic test_risk_random_mixed();
  traffic_t    traffic;
  bit          done;
  int unsigned count;
  watchdog(800000);
  count = CFG.instruments < 64 ? CFG.instruments : 64;
  random_limits(0, count);
  random_globals();
  note($sformatf("limits written on instruments 0 to %0d", count - 1));
  random_backpressure(700);
  u_order_entry.overfill_permille = 30;
  u_order_entry.idle_ack_permille = 30;
  u_order_entry.malformed_permille = 30;
  u_order_entry.random_reserved = 1'b1;
  u_order_entry.check_single_flight = 1'b0;
  traffic = '{
      first: 0,
      count: count,
      requests: 4000,
      idle_max: 3,
      violate_permille: 100,
      malformed_permille: 30,
      wild_permille: 80
  };
  done = 1'b0;
  fork
    begin
      random_requests(traffic);
      done = 1'b1;
    end
    random_commands(0, count, 1000, done);
  join
  set_kill(1'b0);
  settle();
  note("stream done");
  query_sample(0, count, 8);
endtask

`RISK_TEST("risk_random_uniform", test_risk_random_uniform)
`RISK_TEST("risk_random_one_instrument", test_risk_random_one_instrument)
`RISK_TEST("risk_random_mixed", test_risk_random_mixed)
