Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan.
Every fault below was shown with a concrete failing case, and the plan was changed before the RTL
was written. A second reading of the plan against the requirements found six more cases, listed
after the first table. Cases B and C led to a revision of the plan: per-side in-flight tracking
of all 2,048 sides in place of the 64-slot table, requotes by replaying the latest book of an
instrument, the exposure-increasing side pulled on the fill path and a lazy kill. The revision was
reviewed in the same way, and its cases are in the third table. Where the revision changed a fix
of an earlier case, the row gives the fix as it stands now.

Each case has a directed test in the top-level testbench (``make test`` runs them all) that
reproduces its failing case at the ports and judges the result by the specification. A test that
fails on the present RTL is listed with its reason in ``dv/known_failures.txt``.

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
     - Per-side state, buckets and replay bits change only at the resolution stage, where the
       ack, fill, limit pull, decision, scanner and kill effects of one cycle are applied in a
       fixed order. A decision sees the acks handshaked two or more cycles before it. Against a
       request still in flight it only sets requote after ack, which the ack turns into a replay.
     - ``ack_meets_pending_store``, ``ack_window_same_side``
   * - 2
     - Hard limit 100, base size 50, position 60, live bid 40. A fill of +30 lands after an
       update's snapshot. The update sees the refresh flag and sends a replace of 40, so a full
       fill takes the position to 130.
     - high
     - One snapshot point per update. A fill handshaked after the snapshot and before the
       decision blocks new and replace requests of that update, which leaves refresh set. The
       fill sets the replay bit, and the replay recomputes the quote at the new position.
     - ``fill_after_snapshot``, ``ack_window_same_side``
   * - 3
     - Kill with a replace valid on a stalled request port. The kill stores a pending cancel,
       then the replace is acked, rejected or withdrawn and the cancel is dropped with the
       pending quotes. The quote stays live through the kill.
     - high
     - The kill acts lazily. The ack path cancels a side that is live after its ack, a queued new
       or replace is withdrawn and its live side gets a forced owed cancel, and the scanner
       cancels every live side not in flight. No decision clears a forced cancel.
     - ``kill_replace_on_port``, ``kill_many_live``
   * - 4
     - Every slot busy and an update pulls a live side. The cancel is throttled and a quiet
       instrument keeps its quote.
     - high
     - There are no slots. A cancel that the output budget cannot take sets the side's owed flag,
       and the scanner issues owed cancels of sides not in flight.
     - ``cancel_owed_slots_full``
   * - 5
     - Bid live at 100, a replace to 101 in flight, and a second update also wants 101. It is
       stored as pending because it differs from the live 100, and the ack releases a replace of
       101 to 101. On a hot instrument this repeats every round trip and drains the buckets.
     - medium
     - Nothing is stored for later. A desired quote is compared with the request in flight by the
       normal rules, and when nothing would be sent, requote after ack is cleared.
     - ``pending_equal_to_in_flight``
   * - 6
     - Reduce-only at position +10 with a replace in flight and a pending ask of 10. A fill of 10
       flattens the position, the replace is rejected as unknown and the pending ask goes out as a
       new while flat.
     - high
     - No quote waits for an ack. The requote after the ack and the fill's refresh both go through
       a replay, which recomputes the quote from the latest book, position and record.
     - ``reduce_only_fill_drops_pending``
   * - 7
     - A reset in mid-traffic zeroes positions, and an ack for a request sent before the reset
       frees a slot now held by another side, giving two requests in flight on that side.
     - medium
     - An ack is valid only when its slot equals 2 * instrument + side, that side is in flight and
       its request's beat has handshaked. Others are dropped and counted. A position-load command
       goes through the fill path. Order entry is reset with the engine.
     - ``ack_after_reset``
   * - 8
     - Empty bucket and an ask in flight. A pending cancel, which holds no tokens, is superseded
       by a quote that takes none because it supersedes. A flickering book bypasses both limits
       every round trip.
     - medium
     - A side in flight takes no tokens and sends nothing. The quote that follows its ack comes
       from a replay's decision, which needs tokens like any other and is throttled without them.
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
     - Nothing pending can be dropped. A commit sets the replay bit of every instrument whose bank
       select flips, and a requote after ack is served by a replay under the record in effect.
     - ``commit_keeps_other_pending``
   * - 11
     - Updates at one per cycle that each want two requests. The port sends one beat per cycle,
       so the backlog grows until requests miss the 24-cycle limit and the slots fill.
     - high
     - A direct request is issued only if it can be valid by cycle 24 with the port ready,
       otherwise it is throttled and counted (a cancel becomes owed). A throttled quote sets the
       replay bit and is sent by the replay.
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
     - While the kill is in effect, the ack path cancels every side that is live after its ack.
     - ``kill_new_unacked_quiet_book``
   * - B
     - An update whose replace is blocked by a recent fill is never retried when the book stays
       quiet, so the old quote stays live.
     - medium
     - The fill sets the replay bit of its instrument, and the replay recomputes the quote from the
       stored book at the new position while the book stays quiet.
     - ``update_meets_fill_quiet_book``
   * - C
     - The 64 request slots cap the engine at 60 unacknowledged new or replace requests, so a
       market-wide move with slow acks throttles most instruments, and a kill of many live quotes
       takes many round trips.
     - medium
     - Per-side tracking of all 2,048 sides. Only the token buckets and the output budget limit
       requests, so up to 2,048 can be unacknowledged.
     - ``inflight_sustained_uniform``, ``inflight_sustained_hot``, ``kill_many_live``
   * - D
     - A fully filled replace is in flight and its fill arrives before the ack. A first update
       stores a refresh replace as pending and clears refresh, a second update equal to the
       request in flight clears the pending entry, and the filled quote is then taken as live.
     - high
     - Refresh is cleared only when a decision issues a new or replace, and a rejected new or
       replace sets it again. Every reject sets the replay bit, so the side is requoted with a
       new without another update.
     - ``refresh_survives_second_update``
   * - E
     - An owed cancel that waits for a slot removes a newer quote that a later update issued.
     - medium
     - A later decision clears the owed flag when it issues a quote, issues the cancel or finds the
       live quote correct. A throttled decision keeps it. Cancels set by the kill, the limit pull
       or starvation are forced and never cleared by a decision.
     - ``owed_cancel_keeps_newer_quote``
   * - F
     - Direct requests use every beat under sustained traffic, so released and owed cancels wait
       without limit.
     - medium
     - After 16 waiting cycles the head of the release queue gets the next beat, and the direct
       budget counts that beat as used. The scanner visits every chunk of 64 sides once a sweep.
     - ``owed_cancels_bounded``, ``direct_deadline_with_releases``

Review of the revision
----------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - R1
     - A replay of an instrument is prefetched while the book is busy, a newer update clears the
       replay bit, and a commit to mode off sets it again. The held record then enters, clears the
       bit and is dropped as not the latest, so both quotes stay live in mode off.
     - high
     - The bit is cleared by every entry of the instrument, a dropped replay sets it again, and a
       held record is discarded when its instrument's book store entry is written.
     - ``r1_prefetch_then_update_then_commit``
   * - R2
     - A book beat every cycle on other instruments. A replay can enter only in a cycle without a
       beat, so an instrument whose mode or position changed on a quiet book keeps quoting on the
       old record.
     - high
     - A replay bit that stays set across two epoch ticks marks the instrument starved, and the
       scanner and the ack path cancel its live sides within 1,024 cycles.
     - ``r2_starved_replay_cancels``, ``fill_past_soft_limit_busy_book``
   * - R3
     - A fill past the soft limit owes a cancel of the live bid. The replay finds the cancel in
       flight and clears the after-ack flags, and order entry rejects the cancel as "other", so the
       bid stays live. A refresh replace rejected as "unknown order" leaves the side unquoted.
     - high
     - Every reject sets the replay bit, and a cancel rejected for another reason than "unknown
       order" sets cancel owed again with forced kept.
     - ``cancel_rejected_other_after_pull``
   * - R4
     - Position +20, soft limit 40, an ask replace in flight and an update in the pipeline. A fill
       of 70 takes the position to -50 and sets cancel after ack on the ask. The update, inside the
       fill window, wants exactly the replace and clears the flag, and the ack leaves the ask live.
     - high
     - A decision with outcome position may set the after-ack flags but never clears them, and a
       forced cancel after ack is cleared only by its ack.
     - ``fill_flips_sign_replace_in_flight``
   * - R5
     - Back-to-back updates of a hot instrument need a token refill, test and subtract in the
       resolution stage, which misses the clock or delays the request past cycle 24.
     - medium
     - The token RAM is read early, the refill is computed in the constraint stages, and each
       resolution forwards its new level, so the resolution stage only selects and subtracts.
     - ``tokens_hot_back_to_back``

Order-book builder
------------------

The builder's plan was reviewed in the same way, by one reviewer with only the requirements and
the plan, before its RTL was written. The plan contains each fix below. Each case has a directed
test in the builder's top-level list (``make test-book``) that reproduces it at the ports and
judges the records and registers by the builder's reference model.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - B1
     - Three operations on one instrument enter two cycles apart. The level row of the first is
       read in cycle 6 and written in cycle 10, when the third reads it, so the one-port RAM sees
       a read and a write in one cycle in every slot. The second operation's compare also needs
       the first one's row, final only after its quantity add in the same cycle, so half the
       traffic on one instrument cannot be sustained.
     - high
     - Both tables are read in even and written in odd cycles of each slot. The level book reads
       in cycle 6, compares and precomputes every sum in 7, selects and shifts in 8 and writes
       in 9, and the row it is about to write is forwarded ahead of the compares of the next
       slot.
     - ``book_review_b1``
   * - B2
     - An instrument bids 100 to 97 with last record 41. An add at 96 changes nothing in the top
       three, then an add at 101 does. The sequence number was written as 42 with the first row
       before the publisher found that it publishes nothing, so the second record carries 43
       and the engine sees a gap on most traffic.
     - high
     - The level book compares the published view before and after an operation before its
       write, and increments the number and publishes only when the view changed.
     - ``book_review_b2``
   * - B3
     - Bid 100 and ask 102, the ask held by one order. A replace of that order at 102 with a new
       quantity publishes the book between its halves, with no ask, a deeper ask or a degraded
       side, and the engine may raise its bid through the live ask before the second record.
     - high
     - A replace publishes once. The delete half carries the view before it in the forwarded
       row, and the add half compares the final view with that one. The replace has its own
       latency target of 18 cycles.
     - ``book_review_b3``
   * - B4
     - An instrument at output sequence 1000 with a book of 100 and 102. A clear-all that only
       swept the level rows leaves the stored number at 0 and tells the engine nothing, so the
       engine quotes on the old book and then drops the next 1,000 records as stale.
     - high
     - A clear-all injects one clear per instrument under credit. Each publishes an empty record
       when the view changes and keeps the sequence number. A reset restarts the numbers, and the
       specification requires a consumer that drops old numbers to be reset with the builder.
     - ``book_review_b4``
   * - B5
     - The record port is stalled and the FIFO holds seven of its eight records with nothing in
       flight. A replace is accepted, its delete half's record fills the FIFO and the add half's
       record is lost. Or, with message ready low, a clear command takes the last free entry and
       two records compete for it.
     - medium
     - A message publishes at most one record. Register commands pass the same credit check as
       messages, and the write response of a command waits until it has entered the pipeline.
       The FIFO proof covers both cases.
     - ``book_review_b5``

Pre-trade risk gate
-------------------

The gate's plan was reviewed in the same way, by one reviewer with only the requirements and
the plan, before its RTL was written. The plan contains each fix below, and so does the
chapter "Pre-trade risk gate" of the interface specification. Each case has a directed test in the gate's
top-level list (``make test-risk``) that reproduces it at the ports and judges every output beat
and read-back by the gate's reference model.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - G1
     - Long limit 20 and a live bid of 10 at 100 (L 10, O 10). A replace of 10 at 101 passes
       (O 20). At the exchange 4 of the old order trade, then the replace rests with 10. The gate
       takes the ack first (L 10, O 10) and the fill after it (L 6, O 6, position 4), so it
       counts 10 where the worst case is 14, and the next replace of 10 passes at a true worst
       case of 24.
     - high
     - Order entry offers a report of a side only after every earlier report of that side has
       been taken, so acks and fills of one side arrive in exchange order, and the gate
       processes them in handshake order. The updates are then exact. The testbench's
       order-entry model keeps that order.
     - ``risk_review_g1_fill_before_ack``, ``risk_review_g1_fill_after_ack``, and the order
       proof (``formal/risk/tmq_risk_order.sby``)
   * - G2
     - Fills bring the gate's L of a side to 0 while 4 lots still rest at the exchange, or the
       gate alone was reset, or an instrument reset command ran. The source's cancel is
       refused as unknown and never forwarded, so the order stays at the exchange, unseen by
       both blocks, even through a kill.
     - high
     - A cancel is checked only for MALFORMED and IN_FLIGHT, so nothing in the gate's view of
       a side stops it. A live flag that only acks set and clear replaces the test of L = 0,
       and a replace of a side that the gate does not hold live is checked like a new and
       forwarded.
     - ``risk_review_g2_cancel_after_fills``, ``risk_review_g2_cancel_after_gate_reset``,
       ``risk_review_g2_cancel_after_instrument_reset``
   * - G3
     - The long limit is lowered from 100 to 50 with a position of 80 and a bid of 10 open. The
       source goes reduce-only and sends an ask of 20. A long check applied to every request
       computes 80 + 10 = 90 > 50 and rejects the ask every time, so the gate traps the
       breached position.
     - high
     - LONG applies to bid new and replace requests only, and SHORT to asks only. The proofs
       are stated for each side.
     - ``risk_review_g3_reduce_only_ask``, and the exposure proof
       (``formal/risk/tmq_risk_exposure.sby``)
   * - G4
     - A bid of 10 at 100 is live and G is 1,000. A new of 10 at 105 for the same side passes
       (O 20, G 2,050), and its ack sets L 20 at 105 with no release, so G is 50 below the
       exact 2,100 and a later cancel drives it negative or wraps it. A reference model with
       the same rule does not see it.
     - high
     - A new for a side that holds a live order is rejected with reason LIVE.
     - ``risk_review_g4_new_on_live``
   * - G5
     - A price of 8.4 million increments times a quantity of 100 million is 8.4 x 10^14, above
       2^48. With the order notional limit at all ones the order passes and G gains only the
       saturated 2.8 x 10^14, while two fills of half release 5.6 x 10^14. G ends below the
       sum of the other orders, or wraps.
     - high
     - An order of 2^48 or more fails NOTIONAL whatever the limit, and G is held exactly in
       60 bits.
     - ``risk_review_g5_notional_overflow``, ``risk_review_g5_exact_open_notional``

The reviewer also recomputed the gate's budgets. The product's final sum, its saturation and the credit
threshold chained in one cycle came to about 2.4 ns, so the product is finished
one cycle earlier and the compare and thresholds take the next cycle, still within the latency
target. No credit deadlock was found with the quote engine as the source.

Order-entry engine
------------------

The order-entry engine's plan was reviewed in the same way, by one reviewer with only the
requirements and the plan, before its RTL was written. The plan contains each fix below, and so
does the chapter "Order-entry engine" of the interface specification. Each case has a directed
test in the block's top-level list (``make test-oe``), named in the last column, that
reproduces it at the ports and judges every ack, fill and committed message by the block's
reference model and the exchange model.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Test
   * - O1
     - A NEW bid and a NEW ask of instrument 9 are taken back to back. The ask's event reads
       row 9 before the bid's update is written and writes the row back with the stale bid
       half, so the bid stays in flight for good and every later bid request, its cancel
       included, is rejected IN_FLIGHT. An interlock of one side does not help, since the row
       is read two stages before it is written.
     - high
     - Every event sees the row as left by every earlier event of its instrument, whatever the
       kind and side, by whole-row forwarding from every stage between the read and the
       write-back.
     - ``oe_review_o1``
   * - O2
     - A NEW's speculative frame is on the wire when software writes ORDERS_OFF. The flush
       answers it SESSION_DOWN, held for its verdict, the pass arrives, the frame commits and
       the held answer is released. The order is live at the exchange while the source
       believes it dead, and its next NEW opens a second one.
     - high
     - At ORDERS_OFF a new-data frame of the session on the wire is aborted at its last beat
       before the flush, so no flushed message commits. Software messages and heartbeats in it
       stay queued.
     - ``oe_review_o2``
   * - O3
     - An RST closes session 1 and its sweep runs for many cycles under traffic. Software
       reconnects and a NEW for instrument 900 goes out on the new connection, and the sweep
       then reaches row 900 and answers SESSION_LOST, orphaning a live order. A request that
       passed the open check at the port just before the close is queued after the flush and
       sent on the next connection.
     - high
     - The session check is made when the request reaches its queue, and CONNECT is refused
       until the session's sweep has ended.
     - ``oe_review_o3``
   * - O4
     - A NEW for instrument 5 is taken on session 0 in cycle r. In cycle r + 1 software's write
       moving instrument 5 to session 2 reads the row before the NEW's update and is accepted.
       The NEW goes on session 0 and the later cancel on session 2, where it is unknown, so
       the bid rests unseen.
     - high
     - Whole-row forwarding covers instrument writes, the request port takes nothing while an
       instrument write is in the pipeline, and a request carries the session chosen at the
       port. The write is refused because the side is in flight.
     - ``oe_review_o4``
   * - O5
     - The source holds the ack port off. The report FIFO fills, then the receive ring, and the
       window closes. When it reopens session 1 has nothing to send, and the exchange's
       zero-length probe below rcv_nxt is trimmed and dropped without an ACK, so acks and fills
       of the session stall until a heartbeat, or the exchange drops the connection.
     - high
     - Every unacceptable segment that is not an RST is answered with an ACK, and a window
       that grows from below the MSS to the MSS or more owes a pure ACK.
     - ``oe_review_o5``
   * - O6
     - With the verdict port on, every request brings a verdict event into the order pipeline
       and verdicts outrank requests, so requests settle at one every two cycles.
     - medium
     - A pass verdict does not enter the pipeline. It marks its queued message firm and
       releases held answers. A reject reaches the pipeline only as the removal of its
       message.
     - ``oe_review_o6``
   * - O7
     - Sixty NEWs wait on one session. The IP length is due at the third beat and the TCP
       checksum at the seventh, but the messages' sums sit one per queue entry behind a busy
       read port, so either a gap of about 60 cycles or small batches miss the transmit
       target.
     - medium
     - Each session keeps running byte-count and checksum prefixes over its firm messages, and
       a batch's length and sum are the difference of two prefixes.
     - ``oe_review_o7``
   * - O8
     - After a reset of the source alone, its NEW for a side that the table holds live is sent.
       The ACCEPTED overwrites the live token and the earlier order is orphaned at the
       exchange.
     - medium
     - A new for a side that is live is rejected LIVE.
     - ``oe_review_o8``
   * - O9
     - The 21-bit count of a side wraps after 2,097,152 orders, which a busy side reaches within
       a trading day, against a rule that tokens are never reused in a session.
     - medium
     - The protocol's rule is that a token is never reused while an order or request with it
       is open on the session, and the wrap is stated.
     - ``oe_review_o9``
   * - O10
     - An instrument write in the first cycle after reset reads a row that the reset sweep has
       not written, gets OKAY, and is then overwritten with disabled.
     - medium
     - Instrument writes and commands get SLVERR until the reset sweep ends.
     - ``oe_review_o10``
   * - O11
     - The verdict port enable is cleared while a self-made answer waits for its verdict. The
       report FIFO's head is held for good and every ack and fill stops.
     - medium
     - A change of the verdict port enable gets SLVERR while any request waits for its
       verdict.
     - ``oe_review_o11``

The reviewer found O6 and O7 by recomputing the budgets.
