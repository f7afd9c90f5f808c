// Random traffic on fixed seeds

// Random records, traffic, fills, backpressure and order-entry behaviour
task automatic random_run(input mix_e mix, input int unsigned updates, input bit harsh);
  int unsigned instruments[$];
  int unsigned count;

  count = 12 + $urandom_range(0, 20);
  for (int i = 0; i < int'(count); i++) instruments.push_back(i);
  foreach (instruments[n]) u_axi.stage(instruments[n], random_record_unlimited());
  commit_now();
  note($sformatf("%0d instruments with random records", count));

  u_book.mix = mix;
  u_book.instrument_count = count + 4;
  u_book.hot_instrument = 1;
  u_book.odd_shape_permille = 60;
  u_book.stale_permille = 20;
  u_book.duplicate_permille = 10;
  u_book.gap_permille = 20;
  u_book.idle_permille = $urandom_range(0, 500);
  u_sink.ready_permille = harsh ? $urandom_range(300, 900) : 1000;
  u_oe.delay_min = $urandom_range(1, 6);
  u_oe.delay_max = u_oe.delay_min + $urandom_range(0, 40);
  u_oe.reject_other_permille = harsh ? 20 : 0;
  u_oe.mismatch_permille = harsh ? 20 : 0;
  u_oe.ack_idle_permille = harsh ? 100 : 0;

  fork
    u_book.stream_traffic(updates);
    random_fills(updates, harsh ? 30 : 10);
    begin
      if (harsh) begin
        for (int n = 0; n < 3; n++) begin
          step($urandom_range(500, 1500));
          u_sink.hold_low($urandom_range(20, 120));
          u_axi.stage(instruments[$urandom_range(0, count-1)], random_record_unlimited());
          commit_now();
          note($sformatf("record change %0d during traffic", n));
        end
      end
    end
  join
  note("traffic done");
  settle();
  refresh_and_check(instruments);
  check_outcome_sum();
  sb.final_check(cycle);
endtask

// Uniform mix
task automatic test_random_uniform();
  random_run(MIX_UNIFORM, 6000, 1'b0);
endtask

// Half the traffic on one instrument
task automatic test_random_hot();
  random_run(MIX_HOT, 6000, 1'b0);
endtask

// One instrument back to back
task automatic test_random_single();
  random_run(MIX_SINGLE, 3000, 1'b0);
endtask

// Backpressure, rejects, mismatched acks and record changes
task automatic test_random_harsh();
  random_run(MIX_UNIFORM, 8000, 1'b1);
endtask

// Harsh settings with a hot instrument
task automatic test_random_harsh_hot();
  random_run(MIX_HOT, 8000, 1'b1);
endtask

// Kills set and cleared at random during harsh traffic
task automatic test_random_kill();
  int unsigned instruments [$];
  longint      kill_cycle;
  longint      clear_cycle;
  int          mark;
  int          late;

  for (int i = 0; i < 16; i++) instruments.push_back(i);
  foreach (instruments[n]) u_axi.stage(instruments[n], random_record_unlimited());
  commit_now();
  u_book.instrument_count = 18;
  u_book.odd_shape_permille = 60;
  u_book.idle_permille = 200;
  u_sink.ready_permille = 600;
  u_oe.delay_max = 30;
  u_oe.reject_other_permille = 20;

  fork
    u_book.stream_traffic(8000);
    random_fills(8000, 20);
    begin
      for (int n = 0; n < 4; n++) begin
        step($urandom_range(600, 1200));
        mark = u_sink.log.size();
        u_axi.kill(1'b1, kill_cycle);
        step($urandom_range(100, 400));
        u_axi.kill(1'b0, clear_cycle);

        // No new or replace may become valid from 4 cycles after the kill until it is cleared
        late = 0;
        for (int r = mark; r < u_sink.log.size(); r++) begin
          if (u_sink.log[r].req.kind != REQ_CANCEL && u_sink.log[r].valid_cycle >= kill_cycle + 4 &&
              u_sink.log[r].valid_cycle <= clear_cycle) begin
            late++;
          end
        end
        note($sformatf(
             "kill %0d held %0d cycles, %0d requests, %0d new or replace late",
             n,
             clear_cycle - kill_cycle,
             u_sink.log.size() - mark,
             late
             ));
        if (late != 0) fail("new or replace valid during the kill");
      end
    end
  join
  note("traffic done");
  clear_kill();
  settle();
  refresh_and_check(instruments);
  check_outcome_sum();
  sb.final_check(cycle);
endtask
