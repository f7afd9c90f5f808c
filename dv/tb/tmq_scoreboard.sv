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
  localparam int unsigned SLOT_COUNT = 1 << SLOT_W;
  localparam int unsigned HISTORY_DEPTH = 2048;
  localparam longint FILL_HISTORY = 64'd1 << 20;
  localparam longint RESOLVE = longint'(STAGE_RESOLVE);
  localparam longint FIRST_BEAT = longint'(STAGE_SEND) + 1;
  localparam longint FILL_WINDOW = 19;
  localparam longint KILL_LIMIT = 4;
  localparam longint LOAD_DELAY = 1;
  localparam longint NEVER = -64'sd1 <<< 40;
  localparam longint FOREVER = 64'sd1 <<< 60;
  localparam longint DRAIN_MARGIN = 2048;

  typedef struct packed {
    longint                  cycle;
    logic                    load;
    logic signed [QTY_W-1:0] value;
  } position_event_t;

  typedef struct packed {
    longint  cycle;
    record_t record;
  } version_t;

  typedef struct packed {
    logic   valid;
    req_t   request;
    longint cycle;
  } outstanding_t;

  typedef struct packed {
    logic               live;
    logic [PRICE_W-1:0] price;
    logic [QTY_W-1:0]   size;
  } live_t;

  typedef struct packed {
    ack_t   ack;
    longint cycle;
  } early_ack_t;

  typedef struct packed {
    longint on;
    longint off;
    longint drained;
  } kill_span_t;

  // One accepted update and its desired quotes
  class tmq_update;
    longint                cycle;
    logic    [INSTR_W-1:0] instrument;
    logic    [  SEQ_W-1:0] seq_num;
    logic    [  GEN_W-1:0] generation;
    logic                  bank;
    logic                  stale;
    logic                  gap;
    book_t                 book;
    record_t               record;
    logic                  finalized;
    int                    commit_epoch;
    int                    load_epoch;
    int                    outcome;
    logic                  late_fill;
    quote_t                quotes       [$];

    function new(longint accepted, book_t beat);
      this.cycle = accepted;
      this.book = beat;
      this.instrument = beat.instrument;
      this.seq_num = beat.seq_num;
      this.generation = '0;
      this.bank = 1'b0;
      this.stale = 1'b0;
      this.gap = 1'b0;
      this.record = '0;
      this.finalized = 1'b0;
      this.commit_epoch = 0;
      this.load_epoch = 0;
      this.outcome = 0;
      this.late_fill = 1'b0;
    endfunction

    function side_quote_t side_quote(int candidate, side_e side);
      return (side == SIDE_BID) ? quotes[candidate].bid : quotes[candidate].ask;
    endfunction

    function logic wants(side_e side, logic [PRICE_W-1:0] price, logic [QTY_W-1:0] size);
      foreach (quotes[k]) begin
        side_quote_t quote;
        quote = side_quote(k, side);
        if (quote.enable && quote.price == price && quote.size == size) return 1'b1;
      end
      return 1'b0;
    endfunction

    function logic pulls(side_e side);
      foreach (quotes[k]) begin
        if (!side_quote(k, side).enable) return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // Token buckets and the output budget are not modelled, so a missing request is never an
  // error here. Every request that does go out is checked, and final_check finds a quote that
  // was left wrong after a settle.
  class tmq_scoreboard;
    string name;
    int errors;
    int verbose;
    longint load_window;
    longint now;

    // Counts the engine's counters can be compared with
    longint count_books;
    longint count_gap;
    longint count_stale;
    longint count_mode_off;
    longint count_no_fair;
    longint count_position;
    longint count_requests;
    longint count_acks;
    longint count_fills;
    longint count_rejected;
    longint count_bad_ack;
    longint count_matched;
    longint count_final_skipped;
    logic kill_seen;

    // Records as software staged and committed them
    record_t staged[INSTRUMENTS];
    logic staged_valid[INSTRUMENTS];
    version_t versions[INSTRUMENTS][$];
    longint flips[INSTRUMENTS][$];
    longint commits[$];

    // Sequence state
    logic seen[INSTRUMENTS];
    logic [SEQ_W-1:0] last_seq[INSTRUMENTS];

    // Positions
    logic signed [QTY_W-1:0] position_base[INSTRUMENTS];
    position_event_t position_events[INSTRUMENTS][$];
    longint last_load[INSTRUMENTS];
    longint fill_cycles[INSTRUMENTS][$];

    // Updates
    tmq_update history[INSTRUMENTS][$];
    tmq_update unfinished[$];

    // Order entry as seen at the ports
    outstanding_t outstanding[SLOT_COUNT];
    int in_flight[INSTRUMENTS][2];
    live_t live[INSTRUMENTS][2];
    longint last_ack_cycle[INSTRUMENTS][2];
    longint last_quote_cycle[INSTRUMENTS][2];
    int last_quote_kill[INSTRUMENTS][2];

    // Kill
    logic kill_on;
    longint kill_cycle;
    int kill_epoch;
    kill_span_t kill_spans[$];
    early_ack_t early_acks[$];
    int commit_calls;
    int load_calls;
    longint last_request_cycle;

    function new(string label = "scoreboard");
      this.name = label;
      this.verbose = 0;
      void'($value$plusargs("SB_VERBOSE=%d", this.verbose));
      this.load_window = 0;
      reset();
    endfunction

    // Forget everything, as a reset of the engine does
    function void reset();
      now = 0;
      count_books = 0;
      count_gap = 0;
      count_stale = 0;
      count_mode_off = 0;
      count_no_fair = 0;
      count_position = 0;
      count_requests = 0;
      count_acks = 0;
      count_fills = 0;
      count_rejected = 0;
      count_bad_ack = 0;
      count_final_skipped = 0;
      kill_seen = 1'b0;
      commits.delete();
      unfinished.delete();
      for (int i = 0; i < INSTRUMENTS; i++) begin
        staged[i] = '0;
        staged_valid[i] = 1'b0;
        versions[i].delete();
        flips[i].delete();
        seen[i] = 1'b0;
        last_seq[i] = '0;
        position_base[i] = '0;
        position_events[i].delete();
        last_load[i] = NEVER;
        fill_cycles[i].delete();
        history[i].delete();
        for (int s = 0; s < 2; s++) begin
          in_flight[i][s] = -1;
          live[i][s] = '0;
          last_ack_cycle[i][s] = NEVER;
          last_quote_cycle[i][s] = NEVER;
          last_quote_kill[i][s] = 0;
        end
      end
      for (int k = 0; k < SLOT_COUNT; k++) outstanding[k] = '0;
      kill_on = 1'b0;
      kill_cycle = NEVER;
      kill_epoch = 0;
      kill_spans.delete();
      early_acks.delete();
      commit_calls = 0;
      load_calls = 0;
      last_request_cycle = NEVER;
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

    // Record, bank and generation seen by an update accepted in a cycle

    function record_t record_for(int instrument, longint cycle);
      for (int k = versions[instrument].size() - 1; k >= 0; k--) begin
        if (versions[instrument][k].cycle + 1 <= cycle) return versions[instrument][k].record;
      end
      return '0;
    endfunction

    // Count stamps in a cycle range, scanning back from the newest
    function int flips_between(int instrument, longint first, longint last);
      int count;
      count = 0;
      for (int k = flips[instrument].size() - 1; k >= 0 && flips[instrument][k] >= first; k--) begin
        if (flips[instrument][k] <= last) count++;
      end
      return count;
    endfunction

    function int commits_between(longint first, longint last);
      int count;
      count = 0;
      for (int k = commits.size() - 1; k >= 0 && commits[k] >= first; k--) begin
        if (commits[k] <= last) count++;
      end
      return count;
    endfunction

    // Position snapshot candidates of an update

    function logic signed [QTY_W-1:0] apply_event(logic signed [QTY_W-1:0] position,
                                                  position_event_t event_entry);
      return event_entry.load ? event_entry.value : model_add_position(position, event_entry.value);
    endfunction

    // A load takes the fill path in the cycle after its write handshake and counts like a fill
    // handshaked then. A non-zero load_window allows it to land up to that many cycles later,
    // and then every order of the load against the fills of that window is a candidate.
    function void snapshots(int instrument, longint cycle, ref logic signed [QTY_W-1:0] result[$]);
      logic signed [QTY_W-1:0] prior;
      logic signed [QTY_W-1:0] position;
      position_event_t window[$];
      position_event_t later[$];
      longint load_cycle;
      logic signed [QTY_W-1:0] load_value;
      logic ambiguous;
      result.delete();
      load_cycle = last_load[instrument];
      ambiguous = (load_cycle != NEVER) && (load_cycle <= cycle);
      prior = position_base[instrument];
      load_value = '0;

      for (int k = 0; k < position_events[instrument].size(); k++) begin
        position_event_t entry;
        entry = position_events[instrument][k];
        if (entry.cycle > cycle) break;
        if (!ambiguous || entry.cycle < load_cycle) begin
          prior = apply_event(prior, entry);
        end else if (entry.load && entry.cycle == load_cycle) begin
          load_value = entry.value;
        end else if (entry.cycle <= load_cycle + load_window) begin
          window.push_back(entry);
        end else begin
          later.push_back(entry);
        end
      end
      if (!ambiguous) begin
        result.push_back(prior);
        return;
      end

      for (int split = 0; split <= window.size(); split++) begin
        position = load_value;
        for (int k = split; k < window.size(); k++) position = apply_event(position, window[k]);
        foreach (later[k]) position = apply_event(position, later[k]);
        add_position(result, position);
      end
      if (cycle < load_cycle + load_window) begin
        position = prior;
        foreach (window[k]) position = apply_event(position, window[k]);
        add_position(result, position);
      end
    endfunction

    function void add_position(ref logic signed [QTY_W-1:0] result[$],
                               input logic signed [QTY_W-1:0] position);
      foreach (result[k]) begin
        if (result[k] == position) return;
      end
      result.push_back(position);
    endfunction

    // Work out what an update sampled and wanted. The testbench reports commits and loads at
    // their write response, after later updates, so an update is worked out again whenever a
    // commit or load has been reported since.
    function void finalize(tmq_update update);
      logic signed [QTY_W-1:0] positions[$];
      quote_t quote;
      int instrument;
      instrument = int'(update.instrument);
      update.record = record_for(instrument, update.cycle);
      update.generation = GEN_W'(commits.size() - commits_between(update.cycle, FOREVER));
      update.bank = (flips[instrument].size() - flips_between(instrument, update.cycle, FOREVER)) %
          2 == 1;

      // Quote every position the snapshot can hold
      update.quotes.delete();
      snapshots(instrument, update.cycle, positions);
      foreach (positions[k]) begin
        logic known;
        quote = model_quote(update.book, update.record, positions[k]);
        known = 1'b0;
        foreach (update.quotes[q]) begin
          if (update.quotes[q] == quote) known = 1'b1;
        end
        if (!known) update.quotes.push_back(quote);
      end

      update.finalized = 1'b1;
      classify(update);
      update.commit_epoch = commit_calls;
      update.load_epoch   = load_calls;
      if (verbose > 1) begin
        $display(
            "%s: update cycle %0d instrument %0d seq %0d gen %0d: bid %0d %0d@%0d ask %0d %0d@%0d",
            name, update.cycle, update.instrument, update.seq_num, update.generation,
            update.quotes[0].bid.enable, update.quotes[0].bid.size, update.quotes[0].bid.price,
            update.quotes[0].ask.enable, update.quotes[0].ask.size, update.quotes[0].ask.price);
      end
    endfunction

    // Keep the counts of the outcomes that precede quoting in step with the update
    function void classify(tmq_update update);
      if (update.outcome == 1) count_mode_off--;
      if (update.outcome == 2) count_no_fair--;
      if (update.outcome == 3) count_position--;
      update.outcome = 0;
      if (update.stale || !update.finalized) update.outcome = 0;
      else if (update.record.mode == MODE_OFF) update.outcome = 1;
      else if (!update.quotes[0].fair) update.outcome = 2;
      else if (update.late_fill) update.outcome = 3;
      if (update.outcome == 1) count_mode_off++;
      if (update.outcome == 2) count_no_fair++;
      if (update.outcome == 3) count_position++;
    endfunction

    function void settle(tmq_update update);
      if (!update.finalized || update.commit_epoch != commit_calls
          || update.load_epoch != load_calls) begin
        finalize(update);
      end
    endfunction

    function void prune(int instrument);
      longint horizon;
      horizon = now - 4 * load_window;
      while (position_events[instrument].size() > 0
             && position_events[instrument][0].cycle < horizon) begin
        position_base[instrument] =
            apply_event(position_base[instrument], position_events[instrument].pop_front());
      end
      if (last_load[instrument] != NEVER && last_load[instrument] < horizon) begin
        last_load[instrument] = NEVER;
      end
      while (fill_cycles[instrument].size() > 0
             && fill_cycles[instrument][0] < now - FILL_HISTORY) begin
        void'(fill_cycles[instrument].pop_front());
      end
    endfunction

    function void advance(longint cycle);
      if (cycle > now) now = cycle;
      expire_acks(cycle, 1'b0);
      while (unfinished.size() > 0 && unfinished[0].cycle < cycle) begin
        settle(unfinished.pop_front());
      end
    endfunction

    // Match a request to its producing update
    function tmq_update find_update(int instrument, logic [REQ_SEQ_W-1:0] seq_num,
                                    logic [GEN_W-1:0] generation, output logic other_generation);
      other_generation = 1'b0;
      for (int k = history[instrument].size() - 1; k >= 0; k--) begin
        tmq_update update;
        update = history[instrument][k];
        if (update.stale || update.seq_num[REQ_SEQ_W-1:0] != seq_num) continue;
        settle(update);
        if (update.generation == generation) return update;
        other_generation = 1'b1;
      end
      return null;
    endfunction

    function logic fill_between(int instrument, longint first, longint last);
      for (
          int k = fill_cycles[instrument].size() - 1;
          k >= 0 && fill_cycles[instrument][k] >= first;
          k--
      ) begin
        if (fill_cycles[instrument][k] <= last) return 1'b1;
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
      advance(cycle);
      commit_calls++;
      commits.push_back(cycle);
      for (int i = 0; i < INSTRUMENTS; i++) begin
        if (staged_valid[i]) begin
          versions[i].push_back('{cycle: cycle, record: staged[i]});
          flips[i].push_back(cycle);
          staged_valid[i] = 1'b0;
        end
      end
      if (verbose > 0)
        $display("%s: commit cycle %0d, generation %0d", name, cycle, commits.size());
    endfunction

    function void fill(fill_t fill_beat, longint cycle);
      int instrument;
      advance(cycle);
      instrument = int'(fill_beat.instrument);
      count_fills++;
      position_events[instrument].push_back('{cycle: cycle, load: 1'b0, value: fill_beat.quantity
                                            });
      fill_cycles[instrument].push_back(cycle);
      prune(instrument);

      // Mark the updates whose recent-fill window holds this fill
      for (
          int k = history[instrument].size() - 1;
          k >= 0 && history[instrument][k].cycle >= cycle - FILL_WINDOW;
          k--
      ) begin
        if (history[instrument][k].cycle < cycle && !history[instrument][k].late_fill) begin
          history[instrument][k].late_fill = 1'b1;
          settle(history[instrument][k]);
          classify(history[instrument][k]);
        end
      end
    endfunction

    function void pos_load(int unsigned instrument, logic signed [QTY_W-1:0] value, longint cycle);
      advance(cycle);
      if (instrument >= INSTRUMENTS) return;
      begin
        int slot;
        slot = position_events[instrument].size();
        while (slot > 0 && position_events[instrument][slot-1].cycle > cycle + LOAD_DELAY) slot--;
        position_events[instrument].insert(
            slot, '{cycle: cycle + LOAD_DELAY, load: 1'b1, value: value});
      end
      if (last_load[instrument] == NEVER || cycle + LOAD_DELAY > last_load[instrument]) begin
        last_load[instrument] = cycle + LOAD_DELAY;
      end
      load_calls++;
      prune(int'(instrument));
    endfunction

    function void book(book_t book_beat, longint cycle);
      tmq_update update;
      seq_verdict_t verdict;
      int instrument;
      advance(cycle);
      instrument = int'(book_beat.instrument);
      count_books++;

      // Apply the sequence rule
      verdict = model_sequence(seen[instrument], last_seq[instrument], book_beat.seq_num);
      if (!verdict.stale) begin
        seen[instrument] = 1'b1;
        last_seq[instrument] = book_beat.seq_num;
      end
      if (verdict.stale) count_stale++;
      if (verdict.gap) count_gap++;

      // Record the update with what it sampled
      update = new(cycle, book_beat);
      update.stale = verdict.stale;
      update.gap = verdict.gap;
      history[instrument].push_back(update);
      if (history[instrument].size() > HISTORY_DEPTH) void'(history[instrument].pop_front());
      unfinished.push_back(update);
      prune(instrument);
      if (count_books % 10000 == 0) begin
        $display("%s: %0d updates, %0d requests checked, %0d errors", name, count_books,
                 count_matched, errors);
      end
    endfunction

    function void check_quote_request(req_t request, longint cycle);
      tmq_update update;
      logic other_generation;
      int instrument;
      longint last_ack;
      longint resolve;
      longint fill_limit;
      side_quote_t expected;
      string tag;
      logic late;
      instrument = int'(request.instrument);
      tag = describe(request);

      // Check new against a side not live and replace against a live one
      if (request.kind == REQ_NEW && live[instrument][request.side].live) begin
        fail(cycle, {tag, ": new on a live side"});
      end
      if (request.kind == REQ_REPLACE && !live[instrument][request.side].live) begin
        fail(cycle, {tag, ": replace on a side that is not live"});
      end

      // Only handshakes are seen here, so a quote is flagged when another beat handshaked at or
      // after cycle k+3, which proves that the quote became valid in cycle k+4 or later.
      late = kill_on && cycle >= kill_cycle + KILL_LIMIT;
      late &= last_request_cycle >= kill_cycle + KILL_LIMIT - 1;
      if (late) begin
        fail(cycle, $sformatf("%s: quote sent %0d cycles after the kill", tag, cycle - kill_cycle));
      end

      update = find_update(instrument, request.seq_num, request.generation, other_generation);
      if (update == null) begin
        fail(cycle,
             other_generation ? {tag, ": generation differs from its update's"}
                                     : {tag, ": no producing update"});
        return;
      end

      // Check the earliest beat of the update
      if (cycle < update.cycle + FIRST_BEAT) begin
        fail(cycle, $sformatf(
             "%s: sent %0d cycles after its update, before the first beat cycle",
             tag,
             cycle - update.cycle
             ));
      end

      // Compare with the desired quote
      if (!update.wants(request.side, request.price, request.quantity)) begin
        expected = update.side_quote(0, request.side);
        fail(cycle, $sformatf(
             "%s: update cycle %0d seq %0d wants %0d %0d@%0d",
             tag,
             update.cycle,
             update.seq_num,
             expected.enable,
             expected.size,
             expected.price
             ));
      end

      // Check post-only against the producing book
      if (request.side == SIDE_BID && request.price >= update.book.ask[0].price) begin
        fail(cycle, $sformatf(
             "%s: bid at or above best ask %0d of update seq %0d",
             tag,
             update.book.ask[0].price,
             update.seq_num
             ));
      end
      if (request.side == SIDE_ASK && request.price <= update.book.bid[0].price) begin
        fail(cycle, $sformatf(
             "%s: ask at or below best bid %0d of update seq %0d",
             tag,
             update.book.bid[0].price,
             update.seq_num
             ));
      end

      // Check the tick grid of the price's band
      if (!model_on_grid(update.record, request.price)) begin
        fail(cycle, $sformatf(
             "%s: price off the tick grid of band %0d",
             tag,
             model_band(
                 update.record, wide_t'({96'd0, request.price})
             )
             ));
      end

      // Refuse a quote computed before a later fill
      last_ack = last_ack_cycle[instrument][request.side];
      resolve = update.cycle + RESOLVE;
      fill_limit = update.cycle + FILL_WINDOW;
      if (last_ack - 1 > fill_limit) fill_limit = last_ack - 1;
      if (fill_between(instrument, update.cycle + 1, fill_limit)) begin
        fail(cycle, $sformatf(
             "%s: update cycle %0d seq %0d had a fill before its quote went out",
             tag,
             update.cycle,
             update.seq_num
             ));
      end

      // Check a release against the commit and kill rules
      if (last_ack + 2 > resolve) begin
        longint release_cycle;
        release_cycle = last_ack + 2;
        if (flips_between(instrument, update.cycle, release_cycle - 3) % 2 == 1) begin
          fail(cycle, $sformatf("%s: released after its instrument's bank changed", tag));
        end
        if (commits_between(update.cycle, release_cycle - 3) > 1) begin
          fail(cycle, $sformatf("%s: released after more than one commit", tag));
        end
        foreach (kill_spans[k]) begin
          if (kill_spans[k].on + 3 <= release_cycle && release_cycle <= kill_spans[k].off) begin
            fail(cycle, $sformatf("%s: released while the kill was in effect", tag));
          end
        end
      end

      last_quote_cycle[instrument][request.side] = update.cycle;
      last_quote_kill[instrument][request.side]  = kill_epoch;
      count_matched++;
      if (verbose > 0)
        $display("%s: cycle %0d %s matches update cycle %0d", name, cycle, tag, update.cycle);
    endfunction

    function void check_cancel(req_t request, longint cycle);
      tmq_update update;
      logic other_generation;
      logic justified;
      int instrument;
      live_t quote;
      string tag;
      instrument = int'(request.instrument);
      quote = live[instrument][request.side];
      tag = describe(request);

      // Check the cancel against the live quote
      if (!quote.live) begin
        fail(cycle, {tag, ": cancel of a side that is not live"});
      end else if (request.price != quote.price || request.quantity != quote.size) begin
        fail(cycle, $sformatf("%s: live quote is price %0d size %0d", tag, quote.price, quote.size
             ));
      end

      // Find the update or kill that pulled the side
      justified = kill_on || (kill_epoch != last_quote_kill[instrument][request.side]);
      update = find_update(instrument, request.seq_num, request.generation, other_generation);
      if (update != null && update.pulls(request.side)) justified = 1'b1;
      if (update == null && other_generation && !justified) begin
        fail(cycle, {tag, ": generation differs from its update's"});
      end
      for (
          int k = history[instrument].size() - 1;
          k >= 0 && history[instrument][k].cycle > last_quote_cycle[instrument][request.side];
          k--
      ) begin
        if (history[instrument][k].stale) continue;
        settle(history[instrument][k]);
        if (history[instrument][k].pulls(request.side)) justified = 1'b1;
      end

      if (!justified) begin
        fail(cycle, $sformatf(
             "%s: no update since the last quote (cycle %0d) pulled this side",
             tag,
             last_quote_cycle[instrument][request.side]
             ));
      end else begin
        count_matched++;
        if (verbose > 0) $display("%s: cycle %0d %s justified", name, cycle, tag);
      end
    endfunction

    function void request(req_t request_beat, longint cycle);
      int instrument;
      int slot;
      advance(cycle);
      count_requests++;
      instrument = int'(request_beat.instrument);
      slot = int'(request_beat.slot);

      // Check one request per slot and per side
      if (request_beat.kind == REQ_NONE) begin
        fail(cycle, {describe(request_beat), ": request kind 0"});
      end
      if (slot >= int'(CFG_DEFAULT.slots)) begin
        fail(cycle, {describe(request_beat), ": slot out of range"});
      end
      if (outstanding[slot].valid) begin
        fail(cycle, $sformatf(
             "%s: slot still holds %s", describe(request_beat), describe(outstanding[slot].request)
             ));
      end
      if (in_flight[instrument][request_beat.side] >= 0) begin
        fail(cycle, $sformatf(
             "%s: side already in flight in slot %0d",
             describe(
                 request_beat
             ),
             in_flight[instrument][request_beat.side]
             ));
      end

      if (request_beat.kind == REQ_CANCEL) check_cancel(request_beat, cycle);
      else if (request_beat.kind != REQ_NONE) check_quote_request(request_beat, cycle);

      outstanding[slot] = '{valid: 1'b1, request: request_beat, cycle: cycle};
      in_flight[instrument][request_beat.side] = slot;
      last_request_cycle = cycle;

      // Take an ack that arrived in this cycle or the one before
      for (int k = 0; k < early_acks.size(); k++) begin
        if (early_acks[k].ack.slot == request_beat.slot && acks_request(
                early_acks[k].ack, slot
            )) begin
          apply_ack(early_acks[k].ack, early_acks[k].cycle);
          early_acks.delete(k);
          break;
        end
      end
      if (count_requests % 1000 == 0) begin
        $display("%s: %0d requests, %0d checked, %0d errors", name, count_requests, count_matched,
                 errors);
      end
    endfunction

    // An ack may handshake one cycle before its request's beat, so an ack that matches no
    // request waits a cycle before it counts as bad.
    function void ack(ack_t ack_beat, longint cycle);
      int slot;
      advance(cycle);
      count_acks++;
      slot = int'(ack_beat.slot);
      if (acks_request(ack_beat, slot)) apply_ack(ack_beat, cycle);
      else early_acks.push_back('{ack: ack_beat, cycle: cycle});
    endfunction

    function logic acks_request(ack_t ack_beat, int slot);
      return outstanding[slot].valid && outstanding[slot].request.instrument == ack_beat.instrument
          && outstanding[slot].request.side == ack_beat.side;
    endfunction

    // Count waiting acks as bad once no request can match them any more
    function void expire_acks(longint cycle, logic all);
      for (int k = early_acks.size() - 1; k >= 0; k--) begin
        if (all || early_acks[k].cycle < cycle - 1) begin
          count_bad_ack++;
          if (verbose > 0) begin
            $display("%s: cycle %0d ack slot %0d fails the slot check", name, early_acks[k].cycle,
                     early_acks[k].ack.slot);
          end
          early_acks.delete(k);
        end
      end
    endfunction

    function void apply_ack(ack_t ack_beat, longint cycle);
      int   slot;
      req_t request_beat;
      int   instrument;
      slot = int'(ack_beat.slot);
      request_beat = outstanding[slot].request;
      instrument = int'(request_beat.instrument);

      // Apply the ack to the live quote
      case (ack_beat.status)
        ACK_ACCEPTED: begin
          if (request_beat.kind == REQ_CANCEL) begin
            live[instrument][request_beat.side].live = 1'b0;
          end else begin
            live[instrument][request_beat.side] = '{
                1'b1,
                request_beat.price,
                request_beat.quantity
            };
          end
        end
        ACK_REJECT_UNKNOWN: live[instrument][request_beat.side].live = 1'b0;
        default: ;
      endcase
      if (ack_beat.status != ACK_ACCEPTED) count_rejected++;
      outstanding[slot].valid = 1'b0;
      in_flight[instrument][request_beat.side] = -1;
      last_ack_cycle[instrument][request_beat.side] = cycle;
    endfunction

    function void kill(bit value, longint cycle);
      advance(cycle);
      kill_seen = 1'b1;
      if (value && !kill_on) begin
        kill_on = 1'b1;
        kill_cycle = cycle;
        kill_epoch++;
        kill_spans.push_back('{on: cycle, off: FOREVER, drained: FOREVER});
      end else if (!value && kill_on) begin
        kill_on = 1'b0;
        kill_spans[$].off = cycle;
        kill_spans[$].drained = cycle + DRAIN_MARGIN;
      end
      $display("%s: kill %0d at cycle %0d", name, value, cycle);
    endfunction

    // Optional: the cycle in which STATUS kill draining was seen low after a kill cleared
    function void kill_drained(longint cycle);
      advance(cycle);
      if (!kill_on && kill_spans.size() > 0 && cycle < kill_spans[$].drained) begin
        kill_spans[$].drained = cycle;
      end
    endfunction

    // Live quotes after a quiet settle equal each instrument's last desired quote
    function void final_check(longint cycle);
      int checked;
      advance(cycle + 1);
      checked = 0;
      foreach (outstanding[k]) begin
        if (outstanding[k].valid) begin
          fail(cycle, {describe(outstanding[k].request), ": no ack after the settle"});
        end
      end
      for (int i = 0; i < INSTRUMENTS; i++) begin
        tmq_update last;
        logic cancelled;
        logic unknown;
        last = null;
        for (int k = history[i].size() - 1; k >= 0; k--) begin
          if (!history[i][k].stale) begin
            last = history[i][k];
            break;
          end
        end

        // Skip instruments filled after their last update, a listed limitation, and those whose
        // last quote may have been pending when a commit dropped it
        if (last != null) begin
          logic skip;
          skip = fill_between(i, last.cycle + 1, now);
          skip |= commits_between(last.cycle, now) > 1;
          skip |= flips_between(i, last.cycle, now) > 0;
          if (skip) begin
            count_final_skipped++;
            continue;
          end
        end

        // Find kills that cancelled the last quote or whose drain hides it
        cancelled = (last == null) || kill_on;
        unknown   = 1'b0;
        if (last != null) begin
          settle(last);
          foreach (kill_spans[k]) begin
            if (kill_spans[k].on + 2 > last.cycle + RESOLVE) cancelled = 1'b1;
            else if (last.cycle + RESOLVE <= kill_spans[k].off) cancelled = 1'b1;
            else if (last.cycle + RESOLVE <= kill_spans[k].drained) unknown = 1'b1;
          end
        end
        if (unknown && !cancelled) begin
          count_final_skipped++;
          continue;
        end

        for (int s = 0; s < 2; s++) begin
          check_final_side(i, side_e'(s), last, cancelled, cycle);
          if (last != null) checked++;
        end
      end
      $display("%s: final check of %0d sides, %0d instruments skipped", name, checked,
               count_final_skipped);
    endfunction

    function void check_final_side(int instrument, side_e side, tmq_update last, logic cancelled,
                                   longint cycle);
      live_t quote;
      side_quote_t wanted;
      longint distance;
      logic matched;
      quote = live[instrument][side];
      if (cancelled) begin
        if (quote.live) begin
          fail(cycle, $sformatf(
               "instrument %0d %s: live at %0d with no quote wanted",
               instrument,
               side_name(
                   side
               ),
               quote.price
               ));
        end
        return;
      end

      // Accept a threshold's worth of price difference
      matched = 1'b0;
      foreach (last.quotes[k]) begin
        wanted   = last.side_quote(k, side);
        distance = longint'(wanted.price) - longint'(quote.price);
        if (distance < 0) distance = -distance;
        if (!wanted.enable && !quote.live) matched = 1'b1;
        if (wanted.enable && quote.live && wanted.size == quote.size
            && (distance == 0 || distance < longint'(last.record.threshold))) begin
          matched = 1'b1;
        end
      end
      if (!matched) begin
        wanted = last.side_quote(0, side);
        fail(cycle, $sformatf(
             "instrument %0d %s: update cycle %0d seq %0d wants %0d %0d@%0d, %s",
             instrument,
             side_name(
                 side
             ),
             last.cycle,
             last.seq_num,
             wanted.enable,
             wanted.size,
             wanted.price,
             $sformatf(
                 "live %0d %0d@%0d", quote.live, quote.size, quote.price
             )
             ));
      end
    endfunction

    // Expected counter value, or -1 where the scoreboard cannot predict it
    function longint expected_counter(int index);
      expire_acks(now, 1'b1);
      case (index)
        0: return count_books;
        1: return count_gap;
        2: return count_stale;
        3: return kill_seen ? -1 : count_no_fair;
        8: return kill_seen ? -1 : count_position;
        10: return kill_seen ? -1 : count_mode_off;
        13: return kill_seen ? -1 : count_rejected;
        15: return count_bad_ack;
        16: return count_requests;
        17: return count_acks;
        18: return count_fills;
        default: return -1;
      endcase
    endfunction

    function void clear_counters();
      count_books = 0;
      count_gap = 0;
      count_stale = 0;
      count_no_fair = 0;
      count_position = 0;
      count_mode_off = 0;
      count_rejected = 0;
      count_bad_ack = 0;
      count_requests = 0;
      count_acks = 0;
      count_fills = 0;
    endfunction

    function int report();
      advance(now + 1);
      expire_acks(now, 1'b1);
      $display("%s: %0d updates (%0d stale, %0d gaps), %0d requests (%0d checked)", name,
               count_books, count_stale, count_gap, count_requests, count_matched);
      $display("%s: %0d acks (%0d bad), %0d fills, %0d errors", name, count_acks, count_bad_ack,
               count_fills, errors);
      return errors;
    endfunction
  endclass

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
