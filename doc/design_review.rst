Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
Every fault below was shown with a concrete failing case, and the plan was changed before the RTL
was written. A second reading of the plan against the requirements found six more cases, listed
after the first table. Each case has a directed test in the top-level testbench (``make test``
runs them all) that reproduces its failing case at the ports.

Every test named below passes in ``make test``. The tests of cases B and C of the second review
show the behaviour the specification states for these known limitations, not a fix.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - 1
     - A side is in flight in a slot. An update's lookup finds the slot and decides to store a
       pending quote, but the ack frees the slot one cycle before the store lands. The quote is
       lost, or lands in a slot that is then given to another instrument.
     - high
     - Slots, flags and tokens change only at the resolution stage, where ack, fill, decision and
       kill effects of one cycle are applied in a fixed order. The decision is evaluated against
       the slot state after the ack of that cycle.
     - ``ack_meets_pending_store``
   * - 2
     - Hard limit 100, base size 50, position 60, live bid 40. A fill of +30 lands after an
       update's snapshot. The update sees the refresh flag and sends a replace of 40, so a full
       fill takes the position to 130.
     - high
     - One snapshot point per update. A fill handshaked after the snapshot and before the
       decision blocks new and replace requests of that update, which leaves refresh set.
     - ``fill_after_snapshot``
   * - 3
     - Kill with a replace valid on a stalled request port. The kill stores a pending cancel,
       then the replace is acked, rejected or withdrawn and the cancel is dropped with the
       pending quotes. The quote stays live through the kill.
     - high
     - A pending cancel goes out whenever the side is live after the ack, reject or withdrawal.
       Kill, commit and fill rules drop pending quotes only, never cancels.
     - ``kill_replace_on_port``
   * - 4
     - Every slot busy and an update pulls a live side. The cancel is throttled and a quiet
       instrument keeps its quote.
     - high
     - A cancel that finds no slot or no beat sets the side's owed flag. A scanner issues owed
       cancels as slots free.
     - ``cancel_owed_slots_full``
   * - 5
     - Bid live at 100, a replace to 101 in flight, and a second update also wants 101. It is
       stored as pending because it differs from the live 100, and the ack releases a replace of
       101 to 101. On a hot instrument this repeats every round trip and drains the buckets.
     - medium
     - A desired quote is compared with the request in flight by the normal rules. When nothing
       would be sent, no entry is stored and an older one is cleared.
     - ``pending_equal_to_in_flight``
   * - 6
     - Reduce-only at position +10 with a replace in flight and a pending ask of 10. A fill of 10
       flattens the position, the replace is rejected as unknown and the pending ask goes out as a
       new while flat.
     - high
     - A fill drops the pending quotes of its instrument, counted. A quote computed before a fill
       on its instrument is never released.
     - ``reduce_only_fill_drops_pending``
   * - 7
     - A reset in mid-traffic zeroes positions, and an ack for a request sent before the reset
       frees a slot now held by another side, giving two requests in flight on that side.
     - medium
     - Acks are checked against the slot's instrument, side and sent state, and mismatches are
       dropped and counted. A position-load command goes through the fill path. Order entry is
       reset with the engine.
     - ``ack_after_reset``
   * - 8
     - Empty bucket and an ask in flight. A pending cancel, which holds no tokens, is superseded
       by a quote that takes none because it supersedes. A flickering book bypasses both limits
       every round trip.
     - medium
     - A pending entry records whether it holds tokens. A quote that replaces an entry holding
       none must take tokens or be throttled, leaving the older entry.
     - ``token_supersede_pending_cancel``
   * - 9
     - The sequence RAM is zeroed at start, so a first update with sequence 0 is stale, and after
       the sequence wraps every later update is stale.
     - medium
     - A seen bit per instrument and a serial-arithmetic compare (signed 32-bit difference).
     - ``seq_first_zero``, ``seq_wrap``
   * - 10
     - A commit of one instrument drops the pending quotes of every instrument, because the check
       compares the global generation.
     - low
     - A pending quote is dropped only if its own instrument's bank select changed or more than
       one commit has happened since it was computed.
     - ``commit_keeps_other_pending``
   * - 11
     - Updates at one per cycle that each want two requests. The port sends one beat per cycle,
       so the backlog grows until requests miss the 24-cycle limit and the slots fill.
     - high
     - A direct request is issued only if it can be valid by cycle 24 with the port ready,
       otherwise it is throttled and counted (a cancel becomes owed).
     - ``output_budget_two_per_update``
   * - 12
     - The constraint and fair-value stages of the first plan need more than 24 cycles.
     - high
     - Stage plan rebuilt around M = floor(2^32/d), the spread product formed beside the
       reciprocal, fair value folded into the reservation add, and the compares merged.
     - ``latency_unthrottled`` and ``make synth``
   * - 13
     - Single-port configuration RAMs lose one book cycle per stage write, so one update per cycle
       is not sustained while records are staged during trading.
     - medium
     - Two copies of each slice. The pipeline reads the copy not being written, which is safe
       because a stage write only touches entries that no update can read.
     - ``stage_during_traffic``
   * - 14
     - Fills of +5 and +3 for one instrument in consecutive cycles leave the position at 3,
       because the fill path's read-modify-write had no forwarding.
     - medium
     - Forwarding on the fill path. A position read-back takes a cycle with fill ready low.
     - ``fill_back_to_back``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - A
     - Kill while a new is sent but not acked and its slot holds no pending entry. Nothing turns
       into a cancel, the side is not live so nothing is owed, and the ack then makes the quote
       live under the kill.
     - high
     - On a kill every slot holding a new or replace gets a pending cancel, and no update clears a
       kill cancel.
     - ``kill_new_unacked_quiet_book``
   * - B
     - An update whose replace is blocked by a recent fill is never retried when the book stays
       quiet, so the old quote stays live.
     - medium
     - None yet. The refresh flag stays set and the next update of the instrument requotes. Listed
       as a known issue.
     - ``update_meets_fill_quiet_book``
   * - C
     - The 64 request slots cap the engine at 60 unacknowledged new or replace requests, so a
       market-wide move with slow acks throttles most instruments, and a kill of many live quotes
       takes many round trips.
     - medium
     - None yet. Listed as a known issue.
     - ``cancel_owed_slots_full`` shows the cap (60 new requests and 4 cancels fill every slot)
   * - D
     - A fully filled replace is in flight and its fill arrives before the ack. A first update
       stores a refresh replace as pending and clears refresh, a second update equal to the
       request in flight clears the pending entry, and the filled quote is then taken as live.
     - high
     - Refresh is cleared only when a quote computed after the fill is sent, and a rejected new or
       replace sets it again.
     - ``refresh_survives_second_update``
   * - E
     - An owed cancel that waits for a slot removes a newer quote that a later update issued.
     - medium
     - A later decision clears the owed flag when it issues a quote, issues the cancel or finds the
       live quote correct. A throttled decision keeps it, and kill flags are never cleared this way.
     - ``owed_cancel_keeps_newer_quote``
   * - F
     - Direct requests use every beat under sustained traffic, so released and owed cancels wait
       without limit.
     - medium
     - After 16 waiting cycles the oldest released or owed request gets the next beat, and the
       direct budget counts that beat as used.
     - ``owed_cancels_bounded``
