// Quote engine scoreboard

// The package is named for its contents, and the file for the class it holds
/* verilator lint_off DECLFILENAME */
package tmq_sb_pkg;
  /* verilator lint_on DECLFILENAME */

  import tmq_pkg::*;
  import tmq_model_pkg::*;

  // Beats and records are taken whole, and each check reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned INSTRUMENTS = 1 << INSTR_W;
  localparam int unsigned HISTORY_DEPTH = 64;
  localparam longint HISTORY_AGE = 64'd1 << 16;
  localparam longint EVENT_AGE = 64'd1 << 18;
  localparam longint RESOLVE = longint'(STAGE_RESOLVE);
  localparam longint FIRST_BEAT = longint'(STAGE_SEND) + 1;
  localparam longint FILL_WINDOW = 19;
  localparam longint REPLAY_GAP = 4;
  localparam longint KILL_LIMIT = 4;
  localparam longint LOAD_DELAY = 1;
  localparam longint NEVER = -64'sd1 <<< 40;
  localparam longint FOREVER = 64'sd1 <<< 60;

  typedef struct packed {
    longint                  cycle;
    logic                    load;
    logic signed [QTY_W-1:0] value;
    logic signed [QTY_W-1:0] after;
  } position_event_t;

  typedef struct packed {
    longint  cycle;
    longint  generation;
    record_t record;
  } version_t;

  typedef struct packed {
    longint cycle;
    book_t  book;
  } update_t;

  // Replay as the ingress reports it: entry cycle, verdict and the update whose record it carries
  typedef struct packed {
    longint cycle;
    logic   passed;
    longint source;
  } replay_t;

  // Counter event with the cycles in which the engine can report it
  typedef struct packed {
    longint first;
    longint last;
  } report_t;

  // Side state as the ports show it
  typedef struct packed {
    logic               in_flight;
    req_t               request;
    longint             request_valid;
    longint             request_beat;
    logic               live;
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   size;
    longint             live_valid;
    longint             last_quote;
    longint             last_refresh;
    longint             last_ack;
  } side_state_t;

  typedef struct packed {
    longint on;
    longint off;
    longint draining;
    longint drained;
  } kill_span_t;

  // One candidate computation of a request: the entry cycle, generation and position it used
  typedef struct packed {
    longint                  entry;
    longint                  generation;
    logic signed [QTY_W-1:0] position;
    logic                    fill_after;
  } candidate_t;

  // The scoreboard follows the ports only. Replays, owed cancels and token buckets are inside
  // the engine, so a missing request is never an error here. Every request that goes out is
  // checked against a computation it can have come from, and final_check compares the live
  // quotes after a quiet settle with what the latest book, position and record want.
  class tmq_scoreboard;
    string name;
    int errors;
    int verbose;
    longint now;

    // Counts the engine's counters can be compared with
    longint count_books;
    longint count_gap;
    longint count_stale;
    longint count_requests;
    longint count_acks;
    longint count_fills;
    longint count_rejected;
    longint count_bad_ack;
    longint count_matched;
    longint count_final_checked;
    longint count_final_exempt;

    // Records as software staged and committed them
    record_t staged[INSTRUMENTS];
    logic staged_valid[INSTRUMENTS];
    version_t versions[INSTRUMENTS][$];
    longint commits[$];
    logic [15:0] global_depth;

    // Sequence state and accepted updates
    logic seen[INSTRUMENTS];
    logic [SEQ_W-1:0] last_seq[INSTRUMENTS];
    update_t history[INSTRUMENTS][$];
    replay_t replays[INSTRUMENTS][$];
    logic entry_log;

    // Counter events that the entry log predicts, and counters left open by a clear
    report_t stale_reports[$];
    report_t replay_reports[$];
    report_t replay_drop_reports[$];
    logic [2:0] counters_open;
    longint count_replays;
    longint count_replay_dropped;

    // Positions
    logic signed [QTY_W-1:0] position_base[INSTRUMENTS];
    longint position_base_cycle[INSTRUMENTS];
    position_event_t position_events[INSTRUMENTS][$];
    longint last_fill[INSTRUMENTS];

    // Rounding of the last matched quote, for coverage: 1 when tick rounding moved the price
    // into another band, 2 when it landed on a band edge, 0 otherwise
    int last_rounding;

    // Sides and the kill
    side_state_t sides[INSTRUMENTS][2];
    int in_flight_now;
    kill_span_t kill_spans[$];
    logic kill_on;

    function new(string label = "scoreboard");
      this.name = label;
      this.verbose = 0;
      this.entry_log = 1'b0;
      void'($value$plusargs("SB_VERBOSE=%d", this.verbose));
      reset();
    endfunction

    // Forget everything, as a reset of the engine does
    function void reset();
      now = 0;
      count_books = 0;
      count_gap = 0;
      count_stale = 0;
      count_requests = 0;
      count_acks = 0;
      count_fills = 0;
      count_rejected = 0;
      count_bad_ack = 0;
      count_final_checked = 0;
      count_final_exempt = 0;
      count_replays = 0;
      count_replay_dropped = 0;
      stale_reports.delete();
      replay_reports.delete();
      replay_drop_reports.delete();
      counters_open = '0;
      commits.delete();
      global_depth = '0;
      for (int i = 0; i < INSTRUMENTS; i++) begin
        staged[i] = '0;
        staged_valid[i] = 1'b0;
        versions[i].delete();
        seen[i] = 1'b0;
        last_seq[i] = '0;
        history[i].delete();
        replays[i].delete();
        position_base[i] = '0;
        position_base_cycle[i] = NEVER;
        position_events[i].delete();
        last_fill[i] = NEVER;
        for (int s = 0; s < 2; s++) begin
          sides[i][s] = '0;
          sides[i][s].last_quote = NEVER;
          sides[i][s].last_refresh = NEVER;
          sides[i][s].last_ack = NEVER;
        end
      end
      kill_spans.delete();
      kill_on = 1'b0;
      last_rounding = 0;
      in_flight_now = 0;
    endfunction

    // Reporting helpers

    function string side_name(side_e side);
      return (side == SIDE_BID) ? "bid" : "ask";
    endfunction

    function string kind_name(req_kind_e kind);
      case (kind)
        REQ_NEW: return "new";
        REQ_REPLACE: return "replace";
        REQ_CANCEL: return "cancel";
        default: return "none";
      endcase
    endfunction

    function void fail(longint cycle, string what);
      errors++;
      $display("%s: ERROR cycle %0d: %s", name, cycle, what);
    endfunction

    function string describe(req_t request);
      return $sformatf(
          "%s %s instrument %0d slot %0d gen %0d seq %0d price %0d size %0d",
          kind_name(
              request.kind
          ),
          side_name(
              request.side
          ),
          request.instrument,
          request.slot,
          request.generation,
          request.seq_num,
          request.price,
          request.quantity
      );
    endfunction

    // Commit history

    // Generation sampled by an entry: a commit handshaked in c is seen from entry c+1 on
    function longint generation_at(longint entry);
      longint count;
      count = 0;
      foreach (commits[k]) if (commits[k] < entry) count++;
      return count;
    endfunction

    // Generation that GENERATION reads in a cycle, from c+2 on
    function longint generation_read(longint cycle);
      longint count;
      count = 0;
      foreach (commits[k]) if (commits[k] + 2 <= cycle) count++;
      return count;
    endfunction

    // Full generation with the request's low bits inside a range, -1 when none
    function longint generation_match(logic [GEN_W-1:0] low_bits, longint low, longint high);
      for (longint g = low; g <= high; g++) begin
        if (GEN_W'(g) == low_bits) return g;
      end
      return -1;
    endfunction

    // Record of an instrument in a generation
    function record_t record_at(int instrument, longint generation);
      for (int k = versions[instrument].size() - 1; k >= 0; k--) begin
        if (versions[instrument][k].generation <= generation) return versions[instrument][k].record;
      end
      return '0;
    endfunction

    function record_t record_now(int instrument);
      if (versions[instrument].size() == 0) return '0;
      return versions[instrument][$].record;
    endfunction

    // Positions

    function logic signed [QTY_W-1:0] apply_event(logic signed [QTY_W-1:0] position,
                                                  position_event_t entry);
      return entry.load ? entry.value : model_add_position(position, entry.value);
    endfunction

    // Position that an entry in a cycle snapshots: every fill handshaked up to that cycle
    function logic signed [QTY_W-1:0] position_at(int instrument, longint entry);
      for (int k = position_events[instrument].size() - 1; k >= 0; k--) begin
        if (position_events[instrument][k].cycle <= entry) return position_events[instrument][k].after;
      end
      return position_base[instrument];
    endfunction

    function logic signed [QTY_W-1:0] position_now(int instrument);
      if (position_events[instrument].size() == 0) return position_base[instrument];
      return position_events[instrument][$].after;
    endfunction

    function logic fill_between(int instrument, longint first, longint last);
      for (int k = position_events[instrument].size() - 1; k >= 0; k--) begin
        if (position_events[instrument][k].cycle < first) break;
        if (!position_events[instrument][k].load && position_events[instrument][k].cycle <= last)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Fold old events into the base
    function void prune(int instrument);
      while (position_events[instrument].size() > 1 &&
             position_events[instrument][0].cycle < now - EVENT_AGE) begin
        position_event_t entry;
        entry = position_events[instrument].pop_front();
        position_base[instrument] = entry.after;
        position_base_cycle[instrument] = entry.cycle;
      end
      while (history[instrument].size() > HISTORY_DEPTH &&
             history[instrument][1].cycle < now - HISTORY_AGE) begin
        void'(history[instrument].pop_front());
      end
      while (replays[instrument].size() > HISTORY_DEPTH &&
             replays[instrument][0].cycle < now - HISTORY_AGE) begin
        void'(replays[instrument].pop_front());
      end
    endfunction

    // Candidate computations of a request

    // Cycles in an entry window at which the generation range, the position or the fill window
    // can change. Checking each of them covers every entry in the window.
    function void window_points(int instrument, longint first, longint last, ref longint points[$]);
      points.delete();
      points.push_back(first);
      foreach (commits[k]) begin
        if (commits[k] + 1 > first && commits[k] + 1 <= last) points.push_back(commits[k] + 1);
      end
      for (int k = position_events[instrument].size() - 1; k >= 0; k--) begin
        longint cycle;
        cycle = position_events[instrument][k].cycle;
        if (cycle <= first) break;
        if (cycle <= last) points.push_back(cycle);
        if (cycle - FILL_WINDOW > first && cycle - FILL_WINDOW <= last)
          points.push_back(cycle - FILL_WINDOW);
      end
      points.sort();
    endfunction

    // Every computation of an update's book that can have produced a request valid in a cycle.
    // An update enters at its handshake, and a replay of its book may enter later until the
    // next update of the instrument. A replay is not seen at the ports, so its entry cycle is
    // unknown: every entry up to 21 cycles before the request is a candidate, with the record
    // of the request's generation and any position the instrument held in that window. A replay
    // that enters 1 to 3 cycles after its update is dropped, so those entries are left out.
    // This is looser than the engine, which replays once per trigger.
    function void candidates(int instrument, int index, logic [GEN_W-1:0] generation,
                             longint valid, ref candidate_t result[$]);
      longint first;
      longint last;
      longint points[$];
      candidate_t entry;
      result.delete();
      if (entry_log) begin
        exact_candidates(instrument, index, generation, valid, result);
        return;
      end
      first = history[instrument][index].cycle;
      last  = valid - RESOLVE;
      if (index + 1 < history[instrument].size() && history[instrument][index+1].cycle - 1 < last)
        last = history[instrument][index+1].cycle - 1;
      if (last < first) return;
      window_points(instrument, first, last, points);
      if (first + REPLAY_GAP <= last) begin
        points.push_back(first + REPLAY_GAP);
        points.sort();
      end
      foreach (points[k]) begin
        if (k > 0 && points[k] == points[k-1]) continue;
        if (points[k] > first && points[k] < first + REPLAY_GAP) continue;
        entry.entry = points[k];
        entry.generation = generation_at(points[k]);
        if (GEN_W'(entry.generation) != generation) continue;
        entry.position = position_at(instrument, points[k]);
        entry.fill_after = fill_between(instrument, points[k] + 1, points[k] + FILL_WINDOW);
        result.push_back(entry);
      end
    endfunction

    // With the entry log every entry of an update's record is known: its book handshake and
    // each replay that passed carrying it. Each one samples the generation in u+1, the position
    // in u+2 and sees fills in u+1 to u+19, and its first beat is valid in u+23 at the earliest.
    function void exact_candidates(int instrument, int index, logic [GEN_W-1:0] generation,
                                   longint valid, ref candidate_t result[$]);
      longint entries[$];
      candidate_t entry;
      entries.push_back(history[instrument][index].cycle);
      for (int r = 0; r < replays[instrument].size(); r++) begin
        if (replays[instrument][r].passed &&
            replays[instrument][r].source == history[instrument][index].cycle)
          entries.push_back(replays[instrument][r].cycle);
      end
      foreach (entries[k]) begin
        if (entries[k] > valid - FIRST_BEAT) continue;
        entry.entry = entries[k];
        entry.generation = generation_at(entries[k]);
        if (GEN_W'(entry.generation) != generation) continue;
        entry.position = position_at(instrument, entries[k]);
        entry.fill_after = fill_between(instrument, entries[k] + 1, entries[k] + FILL_WINDOW);
        result.push_back(entry);
      end
    endfunction

    function side_quote_t side_of(quote_t quote, side_e side);
      return (side == SIDE_BID) ? quote.bid : quote.ask;
    endfunction

    // A fill past the soft limit since a cycle forces a cancel of the exposure-increasing side
    function logic limit_pull_since(int instrument, side_e side, longint since);
      for (int k = position_events[instrument].size() - 1; k >= 0; k--) begin
        position_event_t entry;
        record_t record;
        logic signed [QTY_W-1:0] after;
        entry = position_events[instrument][k];
        if (entry.cycle < since) break;
        if (entry.load) continue;
        after = entry.after;
        foreach (versions[instrument][v]) begin
          record = versions[instrument][v].record;
          if (wide_abs(signed_value(after)) > unsigned_value(64'(record.soft_limit)) &&
              ((side == SIDE_BID && after > 0) || (side == SIDE_ASK && after < 0)))
            return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function logic kill_since(longint since);
      foreach (kill_spans[k]) begin
        if (kill_spans[k].off >= since) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Testbench calls

    function void stage(int unsigned instrument, record_t record);
      rule_e rule;
      if (instrument >= INSTRUMENTS) return;
      rule = model_validate(record);
      if (rule != RULE_NONE) begin
        if (verbose > 0)
          $display("%s: stage instrument %0d refused, rule %0d", name, instrument, rule);
        return;
      end
      staged[instrument] = record;
      staged_valid[instrument] = 1'b1;
    endfunction

    function void commit(longint cycle);
      if (cycle > now) now = cycle;
      commits.push_back(cycle);
      for (int i = 0; i < INSTRUMENTS; i++) begin
        if (staged_valid[i]) begin
          versions[i].push_back('{cycle: cycle, generation: longint'(commits.size()), record: staged[i]});
          staged_valid[i] = 1'b0;
        end
      end
      if (verbose > 0)
        $display("%s: commit cycle %0d, generation %0d", name, cycle, commits.size());
    endfunction

    function void set_global_depth(logic [31:0] depth);
      global_depth = depth[15:0];
    endfunction

    function void insert_event(int instrument, position_event_t entry);
      int slot;
      logic signed [QTY_W-1:0] position;
      slot = position_events[instrument].size();
      while (slot > 0 && position_events[instrument][slot-1].cycle > entry.cycle) slot--;
      position_events[instrument].insert(slot, entry);

      // Recompute the running positions from the insertion on
      position = (slot == 0) ? position_base[instrument] : position_events[instrument][slot-1].after;
      for (int k = slot; k < position_events[instrument].size(); k++) begin
        position = apply_event(position, position_events[instrument][k]);
        position_events[instrument][k].after = position;
      end
    endfunction

    function void fill(fill_t fill_beat, longint cycle);
      int instrument;
      if (cycle > now) now = cycle;
      instrument = int'(fill_beat.instrument);
      count_fills++;
      insert_event(instrument, '{cycle: cycle, load: 1'b0, value: fill_beat.quantity, after: '0});
      last_fill[instrument] = cycle;
      sides[instrument][fill_beat.side].last_refresh = cycle;
      prune(instrument);
    endfunction

    // A load takes the fill path in the cycle after its write handshake
    function void pos_load(int unsigned instrument, logic signed [QTY_W-1:0] value, longint cycle);
      if (instrument >= INSTRUMENTS) return;
      insert_event(int'(instrument), '{cycle: cycle + LOAD_DELAY, load: 1'b1, value: value,
                                       after: '0});
      prune(int'(instrument));
    endfunction

    function void book(book_t book_beat, longint cycle);
      seq_verdict_t verdict;
      int instrument;
      if (cycle > now) now = cycle;
      instrument = int'(book_beat.instrument);
      count_books++;

      // Apply the sequence rule
      verdict = model_sequence(seen[instrument], last_seq[instrument], book_beat.seq_num);
      if (verdict.stale) begin
        count_stale++;
        stale_reports.push_back('{first: cycle + RESOLVE, last: cycle + RESOLVE});
      end else begin
        seen[instrument] = 1'b1;
        last_seq[instrument] = book_beat.seq_num;
        history[instrument].push_back('{cycle: cycle, book: book_beat});
      end
      if (verdict.gap) count_gap++;
      if (verbose > 1)
        $display("%s: book of instrument %0d seq %0d entered %0d%s", name, instrument,
                 book_beat.seq_num, cycle, verdict.stale ? ", stale" : "");
      prune(instrument);
      if (count_books % 10000 == 0) begin
        $display("%s: %0d updates, %0d requests checked, %0d errors", name, count_books,
                 count_matched, errors);
      end
    endfunction

    // A replay reported by the ingress, entering in a cycle. It is dropped when a book update
    // with verdict accepted or gap entered 1 to 3 cycles before it, and otherwise carries the
    // latest accepted record.
    function void replay(int unsigned instrument, longint cycle);
      replay_t entry;
      int k;
      if (cycle > now) now = cycle;

      // The report comes a cycle late, so a book update of the next cycle may be logged already
      k = history[instrument].size() - 1;
      while (k >= 0 && history[instrument][k].cycle >= cycle) k--;
      if (k < 0) begin
        fail(cycle, $sformatf("replay of instrument %0d, which has no accepted update", instrument));
        return;
      end
      entry.cycle = cycle;
      entry.source = history[instrument][k].cycle;
      entry.passed = (entry.source < cycle - 3);
      replays[instrument].push_back(entry);
      count_replays++;
      replay_reports.push_back('{first: cycle, last: cycle + 1});
      if (!entry.passed) begin
        count_replay_dropped++;
        replay_drop_reports.push_back('{first: cycle, last: cycle + RESOLVE});
        stale_reports.push_back('{first: cycle + RESOLVE, last: cycle + RESOLVE});
      end
      if (verbose > 0)
        $display("%s: replay of instrument %0d entered %0d, %s", name, instrument, cycle,
                 entry.passed ? "passed" : "dropped");
      prune(int'(instrument));
    endfunction

    // Latest entry of an instrument that passed the sequence check, book update or replay
    function longint latest_entry(int instrument);
      longint latest;
      latest = (history[instrument].size() > 0) ? history[instrument][$].cycle : NEVER;
      if (replays[instrument].size() > 0 && replays[instrument][$].passed &&
          replays[instrument][$].cycle > latest)
        latest = replays[instrument][$].cycle;
      return latest;
    endfunction

    // Requests

    function void check_new_or_replace(req_t request, longint valid, longint cycle);
      int instrument;
      string tag;
      logic seq_found;
      logic generation_found;
      logic matched;
      candidate_t found[$];
      update_t update;
      record_t record;
      quote_t quote;
      side_quote_t wanted;
      side_quote_t first_wanted;
      longint first_entry;
      instrument = int'(request.instrument);
      tag = describe(request);

      // Check new against a side not live and replace against a live one
      if (request.kind == REQ_NEW && sides[instrument][request.side].live)
        fail(cycle, {tag, ": new on a live side"});
      if (request.kind == REQ_REPLACE && !sides[instrument][request.side].live)
        fail(cycle, {tag, ": replace on a side that is not live"});

      // Check the kill: no quote valid 4 cycles after its write while it is in effect
      foreach (kill_spans[k]) begin
        if (valid >= kill_spans[k].on + KILL_LIMIT &&
            (valid <= kill_spans[k].off || valid <= kill_spans[k].draining)) begin
          fail(cycle, $sformatf("%s: valid %0d cycles after the kill", tag,
                                valid - kill_spans[k].on));
        end
      end

      // Find a computation that wants exactly this quote
      seq_found = 1'b0;
      generation_found = 1'b0;
      matched = 1'b0;
      first_entry = NEVER;
      first_wanted = '0;
      for (int k = history[instrument].size() - 1; k >= 0 && !matched; k--) begin
        update = history[instrument][k];
        if (update.book.seq_num[REQ_SEQ_W-1:0] != request.seq_num) continue;
        seq_found = 1'b1;
        candidates(instrument, k, request.generation, valid, found);
        foreach (found[c]) begin
          generation_found = 1'b1;
          record = record_at(instrument, found[c].generation);
          quote = model_quote(update.book, record, found[c].position);
          wanted = side_of(quote, request.side);
          if (first_entry == NEVER) begin
            first_entry  = found[c].entry;
            first_wanted = wanted;
          end
          if (found[c].fill_after) continue;
          if (wanted.enable && wanted.price == request.price && wanted.size == request.quantity)
          begin
            matched = 1'b1;
            last_rounding = rounding(update.book, record, quote, request.side, request.price);
            check_book_rules(request, update, record, cycle);
            if (valid < update.cycle + FIRST_BEAT) begin
              fail(cycle, $sformatf("%s: valid %0d cycles after its update", tag,
                                    valid - update.cycle));
            end
            if (verbose > 0) begin
              $display("%s: cycle %0d %s matches entry %0d of update %0d", name, cycle, tag,
                       found[c].entry, update.cycle);
            end
            break;
          end
        end
      end

      if (!seq_found) fail(cycle, {tag, ": no accepted update has this sequence number"});
      else if (!generation_found)
        fail(cycle, {tag, ": no entry of its update can have sampled this generation"});
      else if (!matched) begin
        fail(cycle, $sformatf(
             "%s: no computation wants it; the entry at %0d wants %0d %0d@%0d", tag, first_entry,
             first_wanted.enable, first_wanted.size, first_wanted.price));
      end else begin
        count_matched++;
      end
      sides[instrument][request.side].last_quote = cycle;
    endfunction

    // Compare the band of the clamped price with that of the rounded one
    function int rounding(book_t levels, record_t record, quote_t quote, side_e side,
                          logic [PRICE_W-1:0] price);
      wide_t clamped;
      if (side == SIDE_BID) begin
        clamped = wide_min(unsigned_value(64'(quote.bid_raw)),
                           unsigned_value(64'(levels.ask[0].price)) - 1);
      end else begin
        clamped = wide_max(unsigned_value(64'(quote.ask_raw)), unsigned_value(64'(quote.bid_raw)) + 1);
        clamped = wide_max(clamped, unsigned_value(64'(levels.bid[0].price)) + 1);
      end
      if (model_band(record, clamped) != model_band(record, unsigned_value(64'(price)))) return 1;
      for (int e = 0; e + 1 < int'(record.band_count); e++) begin
        if (record.band_edge[e] == price) return 2;
      end
      return 0;
    endfunction

    // Post-only against the producing book and the tick grid of the price's band
    function void check_book_rules(req_t request, update_t update, record_t record, longint cycle);
      string tag;
      tag = describe(request);
      if (request.side == SIDE_BID && update.book.ask[0].quantity != 0 &&
          request.price >= update.book.ask[0].price) begin
        fail(cycle, $sformatf("%s: bid at or above best ask %0d of update seq %0d", tag,
                              update.book.ask[0].price, update.book.seq_num));
      end
      if (request.side == SIDE_ASK && update.book.bid[0].quantity != 0 &&
          request.price <= update.book.bid[0].price) begin
        fail(cycle, $sformatf("%s: ask at or below best bid %0d of update seq %0d", tag,
                              update.book.bid[0].price, update.book.seq_num));
      end
      if (!model_on_grid(record, request.price)) begin
        fail(cycle, $sformatf("%s: price off the tick grid of band %0d", tag,
                              model_band(record, wide_t'({96'd0, request.price}))));
      end
    endfunction

    // A cancel carries the live quote. A decision's cancel carries its update's sequence number
    // and generation, and its computation pulls the side or a forced cancel is pending. The ack
    // path and the scanner send sequence 0 with the generation current when they issue.
    function void check_cancel(req_t request, longint valid, longint cycle);
      int instrument;
      string tag;
      side_state_t side;
      logic explained;
      logic decision_seen;
      candidate_t found[$];
      update_t update;
      quote_t quote;
      longint generation;
      instrument = int'(request.instrument);
      side = sides[instrument][request.side];
      tag = describe(request);

      if (!side.live) fail(cycle, {tag, ": cancel of a side that is not live"});
      else if (request.price != side.price || request.quantity != side.size)
        fail(cycle, $sformatf("%s: live quote is %0d@%0d", tag, side.size, side.price));

      // Ack path or scanner
      explained = 1'b0;
      if (request.seq_num == '0) begin
        generation = generation_match(request.generation, generation_read(side.last_ack + 2),
                                      generation_read(valid - 1));
        if (generation >= 0) explained = 1'b1;
      end

      // Decision of an update or a replay
      decision_seen = 1'b0;
      for (int k = history[instrument].size() - 1; k >= 0 && !explained; k--) begin
        update = history[instrument][k];
        if (update.book.seq_num[REQ_SEQ_W-1:0] != request.seq_num) continue;
        candidates(instrument, k, request.generation, valid, found);
        foreach (found[c]) begin
          decision_seen = 1'b1;
          quote = model_quote(update.book, record_at(instrument, found[c].generation),
                              found[c].position);
          if (!side_of(quote, request.side).enable) begin
            explained = 1'b1;
            break;
          end
        end
      end
      if (!explained && decision_seen) begin
        explained = limit_pull_since(instrument, request.side, side.live_valid) ||
            kill_since(side.live_valid);
      end

      if (!explained) begin
        fail(cycle, decision_seen ? {tag, ": its computation keeps the side and no cancel is forced"}
             : {tag, ": no update or release path can have sent it"});
      end else begin
        count_matched++;
      end
    endfunction

    function void request(req_t request_beat, longint valid, longint cycle);
      int instrument;
      side_e side;
      if (cycle > now) now = cycle;
      count_requests++;
      instrument = int'(request_beat.instrument);
      side = request_beat.side;

      // Check the slot and one request in flight per side
      if (request_beat.kind == REQ_NONE) fail(cycle, {describe(request_beat), ": request kind 0"});
      if (request_beat.slot != {request_beat.instrument, request_beat.side})
        fail(cycle, {describe(request_beat), ": slot is not {instrument, side}"});
      if (sides[instrument][side].in_flight) begin
        fail(cycle, $sformatf("%s: side still in flight with %s", describe(request_beat),
                              describe(sides[instrument][side].request)));
      end

      if (request_beat.kind == REQ_CANCEL) check_cancel(request_beat, valid, cycle);
      else if (request_beat.kind != REQ_NONE) check_new_or_replace(request_beat, valid, cycle);

      if (!sides[instrument][side].in_flight) in_flight_now++;
      sides[instrument][side].in_flight = 1'b1;
      sides[instrument][side].request = request_beat;
      sides[instrument][side].request_valid = valid;
      sides[instrument][side].request_beat = cycle;
      if (count_requests % 1000 == 0) begin
        $display("%s: %0d requests, %0d checked, %0d errors", name, count_requests, count_matched,
                 errors);
      end
    endfunction

    // An ack is taken when its slot names its instrument and side, and that side has a request
    // whose beat handshaked in the ack's cycle or earlier. Requests are reported first within a
    // cycle, so the model's in-flight bit is that test.
    function void ack(ack_t ack_beat, longint cycle);
      int instrument;
      side_e side;
      req_t request_beat;
      if (cycle > now) now = cycle;
      count_acks++;
      instrument = int'(ack_beat.instrument);
      side = ack_beat.side;
      if (ack_beat.slot != {ack_beat.instrument, ack_beat.side} ||
          !sides[instrument][side].in_flight) begin
        count_bad_ack++;
        if (verbose > 0)
          $display("%s: cycle %0d ack slot %0d dropped", name, cycle, ack_beat.slot);
        return;
      end
      request_beat = sides[instrument][side].request;

      // Apply the ack to the live quote
      case (ack_beat.status)
        ACK_ACCEPTED: begin
          if (request_beat.kind == REQ_CANCEL) begin
            sides[instrument][side].live = 1'b0;
          end else begin
            sides[instrument][side].live = 1'b1;
            sides[instrument][side].price = request_beat.price;
            sides[instrument][side].size = request_beat.quantity;
            sides[instrument][side].live_valid = sides[instrument][side].request_valid;
          end
        end
        ACK_REJECT_UNKNOWN: sides[instrument][side].live = 1'b0;
        default: if (request_beat.kind != REQ_CANCEL) sides[instrument][side].last_refresh = cycle;
      endcase
      if (ack_beat.status != ACK_ACCEPTED) count_rejected++;
      sides[instrument][side].in_flight = 1'b0;
      sides[instrument][side].last_ack = cycle;
      in_flight_now--;
    endfunction

    // Kill

    function void kill(bit value, longint cycle);
      if (cycle > now) now = cycle;
      if (value && !kill_on) begin
        kill_on = 1'b1;
        kill_spans.push_back('{on: cycle, off: FOREVER, draining: NEVER, drained: FOREVER});
      end else if (!value && kill_on) begin
        kill_on = 1'b0;
        kill_spans[$].off = cycle;
      end
      $display("%s: kill %0d at cycle %0d", name, value, cycle);
    endfunction

    // STATUS as read by the testbench. Draining seen high after the clear extends the kill's
    // effect to that read. Draining seen low ends it, and then no side live or in flight may
    // date from before the clear.
    function void status(logic [31:0] value, longint cycle);
      kill_span_t span;
      if (cycle > now) now = cycle;
      if (kill_spans.size() == 0) return;
      span = kill_spans[$];
      if (span.off == FOREVER || span.drained != FOREVER) return;
      if (value[STATUS_KILL_DRAINING]) begin
        kill_spans[$].draining = cycle;
        return;
      end
      kill_spans[$].drained = cycle;
      for (int i = 0; i < INSTRUMENTS; i++) begin
        for (int s = 0; s < 2; s++) begin
          if (sides[i][s].live && sides[i][s].live_valid < span.off) begin
            fail(cycle, $sformatf("instrument %0d %s: live at %0d after the kill drained", i,
                                  side_name(side_e'(s)), sides[i][s].price));
          end
          if (sides[i][s].in_flight && sides[i][s].request_valid < span.off) begin
            fail(cycle, $sformatf("%s: still in flight after the kill drained",
                                  describe(sides[i][s].request)));
          end
        end
      end
      $display("%s: kill drained by cycle %0d, no side left live", name, cycle);
    endfunction

    // Final check

    // After a quiet settle every side is acked, every replay has run, and each live quote is
    // what the instrument's latest book, position and record want. A fill, a commit that flips
    // the instrument and every reject trigger a replay, so the latest entry followed all of
    // them. A position load triggers nothing, so any position held since the latest book or
    // fill is a candidate.
    function void final_check(longint cycle);
      int checked;
      int exempt;
      if (cycle > now) now = cycle;
      checked = 0;
      exempt  = 0;
      for (int i = 0; i < INSTRUMENTS; i++) begin
        for (int s = 0; s < 2; s++) begin
          if (sides[i][s].in_flight)
            fail(cycle, {describe(sides[i][s].request), ": no ack after the settle"});
        end
        if (history[i].size() == 0) begin
          for (int s = 0; s < 2; s++) begin
            if (sides[i][s].live)
              fail(cycle, $sformatf("instrument %0d %s: live with no update", i,
                                    side_name(side_e'(s))));
          end
          continue;
        end
        case (final_instrument(i, cycle))
          0: checked++;
          default: exempt++;
        endcase
      end
      count_final_checked += longint'(checked);
      count_final_exempt += longint'(exempt);
      $display("%s: final check of %0d instruments, %0d exempt by the kill or token limits", name,
               checked, exempt);
    endfunction

    // Check one instrument; returns 1 when the spec lets its quotes differ
    function int final_instrument(int instrument, longint cycle);
      update_t latest;
      record_t record;
      longint since;
      longint drained;
      logic killed;
      logic may_be_cancelled;
      logic limited;
      logic signed [QTY_W-1:0] positions[$];
      logic [1:0] side_ok;
      int result;
      latest = history[instrument][$];
      record = record_now(instrument);
      result = 0;

      // Kill in effect, or drained with no update of the instrument since
      killed = kill_on;
      may_be_cancelled = 1'b0;
      if (kill_spans.size() > 0 && !kill_on) begin
        drained = kill_spans[$].drained;
        if (drained == FOREVER) drained = now;
        if (latest.cycle <= drained) may_be_cancelled = 1'b1;
      end
      limited = (record.token_depth != '0) || (global_depth != '0);

      // Candidate positions since the latest book or fill
      since = latest.cycle;
      if (last_fill[instrument] > since) since = last_fill[instrument];
      positions.delete();
      positions.push_back(position_at(instrument, since));
      foreach (position_events[instrument][k]) begin
        if (position_events[instrument][k].cycle > since)
          positions.push_back(position_events[instrument][k].after);
      end

      side_ok = 2'b00;
      for (int s = 0; s < 2; s++) begin
        side_state_t state;
        state = sides[instrument][s];
        if (killed) begin
          side_ok[s] = !state.live;
          continue;
        end
        if (may_be_cancelled && !state.live) begin
          side_ok[s] = 1'b1;
          result = 1;
          continue;
        end
        foreach (positions[p]) begin
          quote_t quote;
          side_quote_t wanted;
          longint distance;
          quote  = model_quote(latest.book, record, positions[p]);
          wanted = side_of(quote, side_e'(s));
          distance = longint'(wanted.price) - longint'(state.price);
          if (distance < 0) distance = -distance;
          if (!wanted.enable && !state.live) side_ok[s] = 1'b1;
          if (wanted.enable && state.live && wanted.size == state.size) begin
            // A move below the threshold keeps the live quote unless a fill or reject set refresh
            if (distance == 0) side_ok[s] = 1'b1;
            else if (distance < longint'(record.threshold) &&
                     state.last_refresh < state.live_valid)
              side_ok[s] = 1'b1;
          end
        end
      end

      for (int s = 0; s < 2; s++) begin
        quote_t quote;
        side_quote_t wanted;
        if (side_ok[s]) continue;
        if (limited) begin
          result = 1;
          if (verbose > 0)
            $display("%s: instrument %0d %s differs under token limits", name, instrument,
                     side_name(side_e'(s)));
          continue;
        end
        quote  = model_quote(latest.book, record, positions[$]);
        wanted = side_of(quote, side_e'(s));
        fail(cycle, $sformatf(
             "instrument %0d %s: update %0d seq %0d, position %0d%s wants %0d %0d@%0d, live %0d %0d@%0d",
             instrument, side_name(side_e'(s)), latest.cycle, latest.book.seq_num, positions[$],
             killed ? " under the kill" : "", wanted.enable && !killed, wanted.size, wanted.price,
             sides[instrument][s].live, sides[instrument][s].size, sides[instrument][s].price));
      end
      return result;
    endfunction

    // Strict final check, for an engine that has been idle long enough for every replay to have
    // run (no entry for a while). The latest entry that passed the sequence check decided last,
    // so its book, the record of its generation and its position snapshot give each side exactly,
    // whatever the token limits. A live price may differ from it by less than the threshold when
    // no refresh came after the live quote was sent.
    function void final_check_strict(longint cycle);
      int checked;
      if (cycle > now) now = cycle;
      checked = 0;
      for (int i = 0; i < INSTRUMENTS; i++) begin
        for (int s = 0; s < 2; s++) begin
          if (sides[i][s].in_flight)
            fail(cycle, {describe(sides[i][s].request), ": no ack after the settle"});
        end
        if (history[i].size() == 0) begin
          for (int s = 0; s < 2; s++) begin
            if (sides[i][s].live)
              fail(cycle, $sformatf("instrument %0d %s: live with no update", i,
                                    side_name(side_e'(s))));
          end
          continue;
        end
        strict_instrument(i, cycle);
        checked++;
      end
      count_final_checked += longint'(checked);
      $display("%s: strict final check of %0d instruments", name, checked);
    endfunction

    function void strict_instrument(int instrument, longint cycle);
      longint entry;
      longint drained;
      longint generation;
      record_t record;
      logic signed [QTY_W-1:0] position;
      quote_t quote;
      logic may_be_cancelled;
      entry = latest_entry(instrument);
      generation = generation_at(entry);
      record = record_at(instrument, generation);
      position = position_at(instrument, entry);
      quote = model_quote(history[instrument][$].book, record, position);

      // A kill that drained after the latest entry leaves the instrument without quotes
      may_be_cancelled = 1'b0;
      if (kill_spans.size() > 0 && !kill_on) begin
        drained = kill_spans[$].drained;
        if (drained == FOREVER) drained = now;
        if (entry <= drained) may_be_cancelled = 1'b1;
      end

      for (int s = 0; s < 2; s++) begin
        side_state_t state;
        side_quote_t wanted;
        longint distance;
        logic ok;
        state = sides[instrument][s];
        wanted = side_of(quote, side_e'(s));
        distance = longint'(wanted.price) - longint'(state.price);
        if (distance < 0) distance = -distance;
        if (kill_on) ok = !state.live;
        else if (may_be_cancelled && !state.live) ok = 1'b1;
        else if (!wanted.enable) ok = !state.live;
        else if (!state.live || wanted.size != state.size) ok = 1'b0;
        else if (distance == 0) ok = 1'b1;
        else ok = distance < longint'(record.threshold) && state.last_refresh < state.live_valid;
        if (!ok) begin
          fail(cycle, $sformatf(
               "instrument %0d %s: entry %0d seq %0d gen %0d position %0d wants %0d %0d@%0d, live %0d %0d@%0d",
               instrument, side_name(side_e'(s)), entry, history[instrument][$].book.seq_num,
               generation, position, wanted.enable && !kill_on, wanted.size, wanted.price,
               state.live, state.size, state.price));
        end
      end
    endfunction

    // Kill written and not yet seen drained
    function logic kill_in_effect();
      if (kill_on) return 1'b1;
      return kill_spans.size() > 0 && kill_spans[$].drained == FOREVER;
    endfunction

    // Live set of the model, for tests
    function logic side_live(int unsigned instrument, side_e side);
      return sides[instrument][side].live;
    endfunction

    function int live_count();
      int count;
      count = 0;
      for (int i = 0; i < INSTRUMENTS; i++) count += int'(sides[i][0].live) + int'(sides[i][1].live);
      return count;
    endfunction

    // Expected counter value, or -1 where the ports do not fix it
    function longint expected_counter(int index);
      case (index)
        0: return count_books;
        1: return count_gap;
        2: return (entry_log && !counters_open[0]) ? longint'(stale_reports.size()) : -1;
        11: return (entry_log && !counters_open[1]) ? longint'(replay_reports.size()) : -1;
        20: return (entry_log && !counters_open[2]) ? longint'(replay_drop_reports.size()) : -1;
        13: return count_rejected;
        15: return count_bad_ack;
        16: return count_requests;
        17: return count_acks;
        18: return count_fills;
        default: return -1;
      endcase
    endfunction

    // Keep the events a clear in a cycle leaves counted. An event that the engine may report on
    // either side of the clear leaves its counter open until the next clear.
    function logic clear_reports(ref report_t reports[$], input longint cycle);
      report_t kept[$];
      logic open;
      open = 1'b0;
      foreach (reports[k]) begin
        if (reports[k].first >= cycle) kept.push_back(reports[k]);
        else if (reports[k].last >= cycle) open = 1'b1;
      end
      reports = kept;
      return open;
    endfunction

    // CONTROL bit 0 written: every counter restarts from zero
    function void clear_counters(longint cycle = FOREVER);
      counters_open[0] = clear_reports(stale_reports, cycle);
      counters_open[1] = clear_reports(replay_reports, cycle);
      counters_open[2] = clear_reports(replay_drop_reports, cycle);
      count_books = 0;
      count_gap = 0;
      count_rejected = 0;
      count_bad_ack = 0;
      count_requests = 0;
      count_acks = 0;
      count_fills = 0;
    endfunction

    function int report();
      $display("%s: %0d updates (%0d stale, %0d gaps), %0d requests (%0d checked)", name,
               count_books, count_stale, count_gap, count_requests, count_matched);
      $display("%s: %0d acks (%0d bad, %0d rejected), %0d fills, %0d errors", name, count_acks,
               count_bad_ack, count_rejected, count_fills, errors);
      return errors;
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
