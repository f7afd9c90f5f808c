Tamarack-MMQG design
====================

Tamarack-MMQG holds three blocks, the quote engine, the order-book builder and the pre-trade
risk gate, each with its own top and file list. This document describes how the RTL of each
produces the behavior that the interface specification gives at its ports.

Quote engine
------------

The engine is one fixed-latency pipeline on one clock (575 MHz, 1.739 ns). Every book update is
accepted in one cycle, passes every stage exactly once and in arrival order, and leaves its
requests in the output register at the end of cycle 22, so the first request beat of an update is
valid in cycle 23 against a limit of 24. Nothing in the pipeline stalls. In a cycle without a book
beat, the ingress can inject a replay of an instrument's stored book instead, which then passes
the pipeline like any update. Fills, acks and the configuration port have short paths of their
own that meet the pipeline at fixed stages, and the decision unit applies all of their effects at
one resolution point in cycle 21.

You can read this document beside the interface specification, which gives the behavior at the
ports. This document describes how the RTL produces it.

Units
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Unit
     - Modules
     - State it owns
   * - Ingress and instrument state
     - ``tmq_ingress``, ``tmq_ingress_replay``
     - Sequence RAM, book store, replay prefetch register, initialization sweep
   * - Reciprocal
     - ``tmq_recip``, ``tmq_recip_coeff_pkg``
     - Coefficient table (generated constant)
   * - Fair value
     - ``tmq_fairvalue``, ``tmq_lzc``
     - None beyond its pipeline
   * - Inventory and skew
     - ``tmq_inventory``, ``tmq_inventory_fill``
     - Position RAMs A and B, limit check of the fill path
   * - Tick and constraint
     - ``tmq_constraint``
     - None beyond its pipeline
   * - Quote decision and throttle
     - ``tmq_decision`` and ``tmq_decision_*``
     - Per-side control flops, quote data RAMs, token RAM, global bucket, replay bits and
       starved marks, request queues
   * - Configuration and commit
     - ``tmq_config`` and ``tmq_config_*``
     - Registers, counters, configuration slices, bank select, staged bits, generation, kill

Shared pieces are the package ``tmq_pkg`` (one configuration struct, the port records, the record
slices and the bundles between units), the RAM wrappers ``tmq_ram_1r1w`` and ``tmq_ram_1rw`` and the
reset synchronizer ``tmq_reset_sync``. The request queues of the decision unit are built into its
output stage, so the engine has no generic FIFO or skid buffer. The top level ``tmq_top`` only connects the units, and gates every port handshake with the synchronized
reset level.

Every unit reads its configuration slice through a read port of ``tmq_config`` with the address
{bank, instrument}, at the stage that first needs it. The bank is the instrument's bank select
sampled by the ingress in stage 1, so one update reads one record in every unit.

Pipeline
~~~~~~~~

Stage *k* is the logic between the registers at the end of cycles *k* - 1 and *k*, with cycle 0
the entry cycle (the book handshake, or the injection of a replay). Each stage holds at most one
16 x 16 multiply (1.5 ns at the slow corner) or one 32-bit add (1.1 ns) plus selection. The
estimates are those of the unit sections below.

.. list-table::
   :header-rows: 1
   :widths: 10 18 56 16

   * - Stage
     - Unit
     - Work
     - Estimate
   * - 0
     - ingress
     - input register, loaded with the book beat or the held replay
     - 0.1 ns
   * - 1
     - ingress
     - sequence RAM read, bank select and generation sampled, entry report, ``upd_t`` out
     - 0.5 ns
   * - 2
     - ingress
     - forwarding, two 32-bit sequence differences
     - 0.8 ns
   * - 2
     - fair value
     - presence, spread, level sums, fair-value slice read
     - 1.1 ns
   * - 2
     - inventory
     - position RAM B read (snapshot), inventory slice read
     - 0.3 ns
   * - 2
     - decision
     - token RAM and decision slice read, addressed from the stage 1 context
     - see the decision section
   * - 3
     - ingress
     - stale and gap verdict, sequence RAM and book store write, stale report, ``verdict_t`` out
     - 0.4 ns
   * - 3
     - fair value
     - source select, leading-zero count, shift of denominator and numerator
     - 1.0 ns
   * - 3
     - inventory
     - \|P\| and the size caps
     - 1.3 ns
   * - 4 to 7
     - reciprocal
     - table read and c2 times d, subtract from c1, times d, subtract from c0
     - 1.1 ns
   * - 4 and 5
     - fair value
     - X = spread times normalized numerator, two stages
     - 1.1 ns
   * - 4 to 9
     - inventory
     - skew and widening products, reduce-only and size caps, half-spread, lot rounding
     - 1.5 ns
   * - 8 and 9
     - fair value
     - X times the reciprocal, clamp, ``fv_t`` out
     - 1.1 ns
   * - 10
     - inventory
     - reservation price, side enables
     - 1.2 ns
   * - 11
     - inventory
     - raw bid floor and raw ask ceiling, ``inv_t`` out
     - 1.4 ns
   * - 12
     - constraint
     - constraint slice read, minimum spread, post-only clamp
     - 1.3 ns
   * - 13
     - constraint
     - band select by parallel edge compares, collar bounds
     - 1.4 ns
   * - 14 to 17
     - constraint
     - price times M (two stages), quotient times tick (two stages), exact correction
     - 1.5 ns
   * - 17 to 19
     - decision
     - token refill bounds, alongside the constraint unit
     - see the decision section
   * - 18
     - constraint
     - range and collar checks, side enables, ``cons_t`` out
     - 1.2 ns
   * - 19
     - decision
     - quote data RAM read (both entries of both sides)
     - see the decision section
   * - 20
     - decision
     - forwarding of the quote writes, move compares, fill window, side state read, token
       options
     - see the decision section
   * - 21
     - decision
     - resolution of the ack, fill, limit pull, decision, scanner and kill withdrawal
     - see the decision section
   * - 22
     - decision
     - send selection into the output register
     - see the decision section


Ingress and instrument state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ingress takes one book update per cycle and never stalls. Each update is registered at its
handshake, looks up the sequence state of its instrument, and leaves the unit twice: as ``upd_o``
at the end of cycle 1, carrying the book, the bank select of its instrument and the generation,
and as ``verdict_o`` at the end of cycle 3, carrying the stale and gap flags. Stage 1 samples
``bank_select_i`` and ``generation_i``, so an update entering in cycle *u* sees the values
present in cycle *u* + 1. In a cycle without a book handshake, the stage 0 register can take a
replay instead (`Book store and replays`_). The entry cycle *u* of an update is then the cycle of
its handshake or of its injection, and everything below counts from it.

The sequence RAM holds one entry per instrument: a seen bit and the last accepted sequence
number (1,024 x 33 bits). The difference ``seq - last`` is taken as a signed 32-bit number, so
sequence numbers may wrap. The first update after reset is always accepted. After that a book
update with a difference of zero or less is stale and leaves the RAM unchanged, and one with a
difference above one is accepted and flagged as a gap. A replay passes only when the seen bit is
set and the difference is exactly zero, so it carries the last accepted record of its
instrument. Otherwise it is stale. A replay never writes the sequence RAM or the book store and
is never flagged as a gap.

Pipeline
^^^^^^^^

The delay estimates are for the slow corner, from logic depth. The synthesis figures of the unit
are given in `Synthesis`_.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Logic
     - Registers at the end
     - Estimate
   * - 0
     - *u*
     - book beat on a handshake, otherwise the held replay, loaded every cycle and qualified by
       ``valid_s0``
     - ``book_s0``, ``valid_s0``, ``replay_s0``
     - 0.1 ns
   * - 1
     - *u* + 1
     - entry report, sequence RAM read address, 1,024-to-1 bank select mux, generation and the
       instrument compare with update *u* - 2
     - ``upd_s1`` (``upd_o``), ``older_same_s1``
     - 0.5 ns
   * - 2
     - *u* + 2
     - RAM output (0.22 ns clock to output and the row mux), bypass of update *u* - 2, and two
       32-bit differences (against update *u* - 1 and against the older state)
     - ``diff_prev_s2``, ``diff_older_s2``, ``older_seen_s2``, ``prev_same_s2``, the levels and
       sequence number for the book store
     - 0.76 ns
   * - 3
     - *u* + 3
     - choice of difference, zero, sign and one detection, the stale and gap flags, the sequence
       RAM and book store writes, the stale report and the gap event
     - ``verdict_s3`` (``verdict_o``), ``write_s3``
     - 0.35 ns

An accepted book update writes ``{1, seq}`` at the end of cycle *u* + 3. The read of a later
update *v* is issued in cycle *v* + 1 and sees every write that landed at the end of cycle *v* or
earlier. The two younger updates are covered by forwarding:

.. list-table::
   :header-rows: 1

   * - Earlier update of the same instrument
     - Where update *u* finds its state
   * - *u* - 1
     - The difference against its sequence number is formed in stage 2 and chosen in stage 3 if
       *u* - 1 wrote, which by then is a register.
   * - *u* - 2
     - The stage 3 register replaces the RAM output in stage 2 if *u* - 2 wrote.
   * - *u* - 3 and older
     - The RAM read.

A stale update or a replay in between is skipped, because it writes nothing and its write bit is
low. The instrument compare for *u* - 2 is made in stage 1 so that only an AND gate sits in front
of the stage 2 subtractor.

Book store and replays
^^^^^^^^^^^^^^^^^^^^^^

``tmq_ingress_replay`` keeps the book store and the prefetch register. The book store holds, for
every instrument, a seen bit, the sequence number and the six levels of the latest book update
with verdict accepted or gap (1,024 x 417 bits, 1R1W). The stage 3 write of the sequence RAM
writes it too, at the end of *u* + 3, from the stage 2 registers. The initialization sweep clears
it, so an instrument without a book update since reset has its seen bit clear.

The store is built in eight groups of 128 entries, each one row of seven ``fakeregfile_128x64``
(``book_groups()`` and ``BOOK_GROUP_DEPTH`` in ``tmq_pkg``). Each group selects between the sweep
and the stage 3 write by its own copy of the initialization flag (``sweep_q``, reset to 1 and
cleared with the flag at the end of the sweep), and reads at its own copy of the replay pick,
which the decision unit sends as one copy per group (``replay_pick_instrument_i[group]``). So no
select or address net reaches more than one row of macros. The read data of the group that was
read is picked after the macros by the group of the read, registered with it, as the RAM wrapper
does for its rows. The contents and the cycles of the store are those of a single 1,024-entry
RAM.

The decision unit offers one instrument at a time on the pick handshake
(``replay_pick_valid_i``, ``replay_pick_ready_o``). The ingress is ready when the sweep is over
and the prefetch register is empty and not being loaded. A replay then runs as follows.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Replay path
   * - *p*
     - Pick handshake. The book store is read at the picked instrument. A store write of the
       same instrument in this cycle is remembered, because the read returns the old record.
   * - *p* + 1
     - The record arrives. It is held from *p* + 2 only if its seen bit is set and no write of
       its instrument landed in *p* or *p* + 1.
   * - *p* + 2 on
     - The held record is injected into the stage 0 register in the first cycle without a book
       handshake, with the replay mark. A store write of its instrument while it waits discards
       it.

The ingress is ready for the next pick in the cycle after the injection, so at most one replay
enters every three cycles. ``book_ready_o`` never depends on the replay path. A pick that is
discarded leaves the replay bit set in the decision unit, which offers the instrument again
later.

A held record cannot be older than the book store, but a book update that entered in *u* - 3 to
*u* - 1 has not yet written the store when the replay enters in *u*. The sequence check catches
exactly that case, because the replay's sequence number then differs from the last accepted
one.

Reports to the decision unit
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Port
     - Seen in cycle
     - Contents
   * - ``entry_o``
     - *u* + 1
     - Instrument of every entry, book update or replay, taken from the stage 0 register. The
       decision unit clears the replay bit as of cycle *u*.
   * - ``replay_drop_o``
     - *u* + 3
     - Instrument of every stale book update and every dropped replay. The decision unit sets
       the replay bit again at the end of *u* + 3.
   * - ``upd_o.ctx.replay``
     - *u* + 2
     - Replay mark, carried with the update to the decision unit

Initialization
^^^^^^^^^^^^^^

After reset is released, ``init_active_o`` stays high for 2,048 cycles while ``init_index_o``
counts from 0 to 2,047. The ingress zeroes the sequence RAM and the book store at the indices
below the instrument count. ``book_ready_o`` is low during reset and during the sweep, and rises
in the first cycle in which ``init_active_o`` is low.

Events
^^^^^^

``events_o.accepted`` is 1 in every cycle with a book handshake and ``events_o.replays`` in every
cycle with an injection. ``events_o.gap`` and ``events_o.replay_dropped`` are 1 in stage 3 of a
book update flagged as a gap and of a dropped replay. All four are combinational, so you should
register ``events_o`` before summing it into the counters. Every other field is zero.

RAM wrappers
^^^^^^^^^^^^

``tmq_ram_1r1w`` and ``tmq_ram_1rw`` keep arrays of up to 4,096 bits in flops. Larger arrays are
tiled from the platform macros: the wrapper picks the macro that needs the fewest tiles (and the
least area on a tie), places width tiles side by side, and selects among depth tiles with a mux
after the macro outputs, driven by the row of the read registered with it. Read data is valid in
the cycle after the read. A read and a write of one address in the same cycle return the old
data. Synthesis reads the macros as black boxes from their Liberty files, and simulation and lint
read the behavioral models in ``rtl/macros/``.

.. list-table::
   :header-rows: 1

   * - Array
     - Depth x width
     - Type
     - Copies
     - Mapping
     - Macros
   * - Sequence state
     - 1,024 x 33
     - 1R1W
     - 1
     - ``fakeregfile_128x64``, 8 deep x 1 wide
     - 8
   * - Position (A and B)
     - 1,024 x 32
     - 1R1W
     - 2
     - ``fakeregfile_128x64``, 8 x 1
     - 16
   * - Book store
     - 1,024 x 417
     - 1R1W
     - 1
     - ``fakeregfile_128x64``, 8 groups of 1 x 7
     - 56
   * - Quote data (two entries per side, three copies)
     - 1,024 x 64
     - 1R1W
     - 12
     - ``fakeregfile_128x64``, 8 x 1
     - 96
   * - Token bucket
     - 1,024 x 48
     - 1R1W
     - 1
     - ``fakeregfile_128x64``, 8 x 1
     - 8
   * - Fair value slice
     - 2,048 x 2
     - 1RW
     - 2
     - flops (4,096 bits each)
     - 0
   * - Inventory slice
     - 2,048 x 260
     - 1RW
     - 2
     - ``fakeram7_2048x39``, 1 x 7
     - 14
   * - Constraint slice
     - 2,048 x 390
     - 1RW
     - 2
     - ``fakeram7_2048x39``, 1 x 10
     - 20
   * - Decision slice
     - 2,048 x 45
     - 1RW
     - 2
     - ``fakeram7_2048x39``, 1 x 2
     - 4
   * - Fill slice
     - 2,048 x 32
     - 1RW
     - 2
     - ``fakeram7_2048x39``, 1 x 1
     - 2

In all, the design places 184 ``fakeregfile_128x64`` (about 50,600 um2) and 40
``fakeram7_2048x39`` (about 134,200 um2), by the Liberty areas. The wider configuration slices
waste little of the 39-bit macro width (273 bits for 260, exactly 390 for 390), while the
33-bit, 48-bit and 417-bit 1R1W arrays leave part of their 64-bit register files unused.


Fair value and reciprocal
~~~~~~~~~~~~~~~~~~~~~~~~~

The fair value unit (``tmq_fairvalue``) turns the level-1 prices and the three
levels of quantity of every update into an offset from the best bid, in Q32.16.
It runs from stage 2 to stage 9 with one datapath for all three sources, so
every update leaves it exactly eight cycles after ``upd_t`` and in order. The
reciprocal unit (``tmq_recip``) sits beside it in stages 4 to 7 and returns the
reciprocal of the normalized denominator. Nothing in either unit stalls.

The source comes from the instrument's fair-value slice. The unit drives the
slice address ``{bank, instrument}`` from ``upd_t`` in stage 2 and uses the
returned slice in stage 3, where the numerator and denominator are selected.
All three denominators are formed in stage 2 in parallel, so the selection is
a multiplexer in front of the leading-zero count. The stale bit of the
sequence verdict joins the update context in stage 4, the first stage that
can see ``verdict_t``.

Stages
^^^^^^

The delays are the arrival times of the worst path into each stage's
registers at the slow corner, from a synthesis of the two units alone for a
1,100 ps clock, clock-to-output included. Built for the 1,739 ps clock, the
tool trades the spare time for area and the estimate of the layout meets the
clock.

=====  ============  ==========================================================  ==========
Stage  Unit          Work                                                        Delay (ps)
=====  ============  ==========================================================  ==========
2      fair value    presence, spread with borrow, level-1 sum, bid depth,       1,085
                     six-term depth sum, slice address
3      fair value    source select, leading-zero count of D, shift of D and N    1,037
4      fair value    spread times low and high halves of n17                     1,108
4      reciprocal    table read, c2 times d                                      1,131
5      fair value    sum of the two partial products (X)                         1,066
5      reciprocal    (c1 << 10) minus c2 times d                                 1,001
6      reciprocal    times d                                                     1,125
7      reciprocal    subtract from c0, drop the half LSB                         957
8      fair value    X times the low and high parts of R, weight times R         1,112
9      fair value    sum of the two partial products, scale, clamp, not-fair     1,055
=====  ============  ==========================================================  ==========

Stages 6 and 7 of the fair value unit only carry X and the context while the
reciprocal finishes.

Normalization
^^^^^^^^^^^^^

The leading-zero count is the module ``tmq_lzc``, a binary tree over the
operand padded to a power of two with a single one below it, so a zero operand
counts its full width and no separate case is needed in the tree. The
numerator is shifted by the same count as the denominator, and it never
exceeds the denominator, so the top 17 bits of the shifted numerator (n17)
are the weight N/D scaled by the normalized denominator.

Clamp
^^^^^

The offset is ``min(S << 16, (S * n17 * R) >> 16)``. Comparing the 50-bit
product with ``S << 16`` would need another wide adder after the last
product. Instead, stage 8 forms ``n17 * R`` (17 by 17 bits) beside the long
product. If ``n17 * R >= 2^32``, the long product is at least ``S << 16`` and
the minimum is ``S << 16``. Otherwise it is at most ``S << 16`` and the
minimum is the product. The two forms agree for every S, including S = 0, so
stage 9 only selects.

Coefficient fit
^^^^^^^^^^^^^^^

``scripts/gen_recip_coeff.py`` fits each of the 16 segments with a discrete
Remez exchange over the 4,096 values of d, in exact rational arithmetic
(Python ``fractions``), to the exact target 2^32 / (2^16 + f). It rounds the
minimax polynomial to the integer form, searches c1 and c2 within four units
of the rounded values, places c0 for each candidate, and keeps the candidate
with the smallest worst error. It then checks every operand of the segment
with integers against ``|R - 2^32 / (2^16 + f)| <= 1`` and writes
``rtl/tmq_recip_coeff_pkg.sv``. It takes about five seconds.

The evaluation form is

::

   R = (c0 - ((((c1 << 10) - c2 * d) * d) >> 22)) >> 1

with c0 held at 2^-17, twice the resolution of R. With c0 at the resolution
of R (``B = 23`` and no final shift) the bound cannot be met: segments 2 and 3
stay at 1.053 and 1.047 LSB even over a search of 20 units of c1 and 10 of
c2, and no single rounding constant before the shift suits all segments. The
extra half-LSB step of c0 is the same convention as the thesis's approximator
(N. Vincenti, "Approssimazione di funzioni mediante l'uso di hardware dedicato
e progetto di sistema per il calcolo del reciproco", Università di Pisa,
chapter 3), and it keeps the field widths at 17, 13 and 7 bits.

The fitted table agrees with the thesis's coefficient table (chapter 3) in all
16 values of c0 and in 15 of the 16 pairs of c1 and c2. Segment 5 differs by 3
in c1 and 1 in c2, because the thesis rounds the first multiply-add to 16 bits
and this datapath keeps it whole, which moves the best neighbour.

Measured error
^^^^^^^^^^^^^^

The exhaustive sweep (``dv/unit/tmq_recip_tb.sv``) checks all 65,536 operands
with integers, in the simulator and in Verilator, and finds no operand over
the bound. The worst error is exactly 1 LSB at f = 0, where R is 65535 against
65536. Without that operand the worst is 0.942 LSB (segment 1). 9,345 operands
are over half an LSB. R lies between 32768 and 65535, so bit 16 of the
reciprocal is always zero. The fair value unit forces R to 65536 for the mid.

=======  =========  =======  =========  =======  =========  =======  =========
Segment  Worst LSB  Segment  Worst LSB  Segment  Worst LSB  Segment  Worst LSB
=======  =========  =======  =========  =======  =========  =======  =========
0        1.000      4        0.800      8        0.776      12       0.685
1        0.942      5        0.885      9        0.662      13       0.752
2        0.802      6        0.738      10       0.754      14       0.728
3        0.825      7        0.726      11       0.667      15       0.646
=======  =========  =======  =========  =======  =========  =======  =========


Inventory and skew
~~~~~~~~~~~~~~~~~~

The inventory unit owns the positions. Fills and position commands share one fill path that
does a read-modify-write of position RAM A, one operation per cycle, and writes the same value
into position RAM B. RAM B has its own read port, which the pipeline uses for the snapshot, so
the pipeline never competes with fills. Both RAMs are 1,024 x 32 bits behind the 1R1W wrapper
and are zeroed by the initialization sweep. ``fill_ready_o`` is low in reset, during the sweep
and in the cycle after it, and in every cycle that carries a position command.

Fill path
^^^^^^^^^

A fill handshaked in cycle *f* moves through the fill path as follows.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Fill path
   * - *f*
     - Handshake. RAM A is read at the fill's instrument and the operation is registered.
   * - *f* + 1
     - RAM A returns the old position. If the previous cycle wrote the same instrument, that
       value is forwarded instead, because the RAM read ran alongside the write. The fill
       quantity is added with saturation at -2^31 and 2^31-1, and the sum is written into both
       RAMs and into the forwarding register at the end of the cycle. ``fill_evt_o`` is
       asserted, and the fill slice is read at {bank select in *f* + 1, instrument}.
   * - *f* + 2
     - Both RAMs hold the new position. The soft limit arrives from the fill slice, and the new
       position, taken from the forwarding register, is compared with +soft_limit and
       -soft_limit in parallel, on 34 bits.
   * - *f* + 3
     - ``pull_evt_o`` names the instrument and its exposure-increasing side when the position
       is past the limit: the bid when it is above +soft_limit, the ask when it is below
       -soft_limit. The decision unit applies the pull at step 3 of its resolution in this
       cycle.

Only the write of the previous cycle needs forwarding: a write two or more cycles earlier has
landed before the read. Fills of +5 and +3 in consecutive cycles of one instrument therefore
leave +8.

The limit pull is the fill path's own check, so the limits hold even while no update of the
instrument can pass the pipeline. It reads ``fill_slice_t`` (the soft limit alone) through a
read port of its own on ``tmq_config``, kept in two copies like every slice, so it never competes
with the pipeline's reads. The bank select of cycle *f* + 1 chooses the record, and stage writes
only reach the inactive bank, so the read always finds a committed record. Position loads and
read-backs read no slice and pull nothing.

A position command arrives as a one-cycle pulse in cycle *c*. ``fill_ready_o`` is low in that
cycle, so a waiting fill is taken in *c* + 1 or later. A load writes its value at the end of
*c* + 1 and emits no fill event. A read takes the forwarded RAM A value in *c* + 1 and
``pos_read_valid_o`` is asserted in *c* + 2, so a read-back includes every fill handshaked
before *c* and none after it.

Snapshot
^^^^^^^^

The pipeline reads RAM B in stage 2 (cycle *u* + 2) at the address from ``upd_i``. A fill
handshaked in cycle *f* writes at the end of *f* + 1, so the read sees every fill with
*f* <= *u*. The fill of cycle *u* + 1 writes in cycle *u* + 2, the cycle of the read, and the
wrapper returns the old data for a read and write of one address in one cycle. The snapshot
therefore contains exactly the fills handshaked in cycles up to *u* with no bypass logic. Note
that this relies on the read-old-data behavior of the wrapper. A RAM that forwarded the write
data would add the fill of *u* + 1. Position loads follow the same rule as fills.

Pipeline
^^^^^^^^

Stage *k* runs in cycle *u* + *k*. The 32 x 32 products are split into four 16 x 16 partial
products (17 bits where a signed or 33-bit operand needs it) in one stage and summed in the
next. The estimates are for the slow corner, from logic depth against the figures of 1.5 ns
for a 16 x 16 multiply and 1.1 ns for a 32-bit add.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Stage
     - Logic
     - Estimate
   * - 2
     - RAM B read address and slice read address from ``upd_i``
     - 0.3 ns
   * - 3
     - RAM B output, magnitude \|P\|, caps hard_limit - P and hard_limit + P, slice registered
       (zeroed for bubbles)
     - 1.3 ns
   * - 4
     - Partial products of P x skew_factor (signed) and \|P\| x widen_factor, base size against
       both caps, \|P\| against soft_limit and the effective mode
     - 1.5 ns
   * - 5
     - Sums of both products (shift and widening term), reduce-only cap at \|P\|, negative
       sizes to zero
     - 1.4 ns
   * - 6
     - base = (Pb1 << 16) - shift, H = half_spread + widening term, partial products of
       size x lot_m for both sides
     - 1.5 ns
   * - 7
     - H + 2^16 - 1 for the ceiling, lot quotients
     - 1.4 ns
   * - 8
     - Partial products of quotient x lot
     - 1.5 ns
   * - 9
     - Lot multiple, one correction step and selection of the rounded sizes
     - 1.4 ns
   * - 10
     - Reservation Rv = base + offset from ``fv_i``, side enables
     - 1.2 ns
   * - 11
     - Rv - H and Rv + H + 2^16 - 1, arithmetic shift by 16, clamp to 0 and 2^32, ``inv_o``
     - 1.35 ns

The quotient of the lot rounding is ``(size * lot_m) >> 32``, which is the exact quotient or
one less. The correction compares ``size - q * lot - lot`` against zero and adds one lot when
it is not negative. The quotient times lot product never exceeds the size, so its high-by-high
partial product is left out.

Tick and constraint
~~~~~~~~~~~~~~~~~~~

The constraint unit reads its slice in stage 12, because the update's bank and instrument first
reach it in ``inv_i``. Band selection therefore moves to stage 13, and the exact correction is
folded into the stage that sums the quotient x tick partial products. The output is still
registered at the end of cycle 18.

The ask is carried both as its price ask2, for the band compare, and as ask2 - 1. Rounding up
is then done as ``(floor((ask2 - 1) / tick) + 1) * tick``, which keeps every operand of the
quotient multiply below 2^32. When ask2 reaches 2^32, ask2 - 1 is held at 2^32 - 1, which still
rounds to at least 2^32 and so pulls the side. A bid clamped to -1 by an empty ask side is
rounded as 0 and pulled.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Stage
     - Logic
     - Estimate
   * - 12
     - Slice read. Minimum spread and post-only clamp: the compares run on the raw values in
       parallel with the increments and decrements, then a 3-to-1 select. Touch sum Pb1 + Pa1
     - 1.3 ns
   * - 13
     - Band of the bid and the ask by six parallel edge compares, tick and tick_m select, collar
       bounds (Pb1 + Pa1) +/- 2 collar
     - 1.35 ns
   * - 14
     - Partial products of value x tick_m
     - 1.5 ns
   * - 15
     - Quotients, sum of the partial products shifted by 32
     - 1.4 ns
   * - 16
     - Partial products of quotient x tick
     - 1.5 ns
   * - 17
     - Multiple q x tick, correction (value - multiple - tick >= 0), bid selects multiple or
       multiple + tick, ask selects multiple + tick or multiple + 2 tick
     - 1.45 ns
   * - 18
     - Range and collar compares on 2 x price, side enables, disabled sides driven to zero,
       ``cons_o``
     - 1.2 ns

Both units were synthesized alone at the slow corner with a 1,739 ps clock. Each met the clock
in the layout estimate of synthesis, with the latest paths in stage 14 (constraint) and stage 6
(inventory), both partial-product stages.

Proof
^^^^^

The SymbiYosys harness of the constraint unit holds one valid record for the whole run (ticks
at least 1, tick_m = floor(2^B / tick), increasing edges on the ticks of both neighboring bands)
and drives any update into ``inv_i`` every cycle, with the price width reduced to B bits through
``CFG.price_bits``. It proves that every enabled side is on the grid of its own band, below the
best ask (bid) or above the best bid (ask), within the collar and within 1 to 2^B - 1, that the
ask is at least one tick of the bid's band above the bid, and that a disabled side has zero
price and size. The proofs are k-induction of depth 10, which covers the seven pipeline stages.

.. list-table::
   :header-rows: 1

   * - Task
     - Price width B
     - Result
     - Run time
   * - ``prove``
     - 4
     - Passed (k-induction, depth 10)
     - 2 min
   * - ``prove_wide``
     - 6
     - Passed (k-induction, depth 10)
     - 12.5 min
   * - ``cover``
     - 4
     - All three covers reached at step 8 (bid and ask in different bands, spread of exactly
       one tick, ask on the collar bound)
     - 5 s

At 8 bits the base case did not finish within 5 minutes, so no wider proof was run.


Quote decision and throttle
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit takes the constrained quote of every update at the end of cycle 18 and decides each of
its two sides at the resolution in cycle 21. Each of the 2,048 sides is tracked on its own, with
its index {instrument, side} as the slot number of its requests. The control state of a side is
a set of flops, and its quote data (price and quantity) sits in RAM in two entries, one for the
live quote and one for the request in flight, with a pointer flop that says which is which. The
ack path, the fill path, the limit pull, the owed-cancel scanner and the kill withdrawal all
change the same state, and every change is made at the resolution in the order given in the
interface specification (section Resolution). Stages 19 and 20 compare the desired quote
with every value that the resolution could pick, so stage 21 selects among finished compares.

Modules
^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``tmq_decision``
     - Stages 19 and 20, threshold delay line, fill window, ack and fill registers, early
       compares of the ack and fill against the update, kill and drain, event register
   * - ``tmq_decision_pkg``
     - Side state, side writes and marks, stage 20 view, decision record, quote write, ack
       step, the pull of one side
   * - ``tmq_decision_sides``
     - Control flops of the 2,048 sides, merge of every step's writes, five read ports, owed
       sides of one chunk for the scanner, live and busy reductions
   * - ``tmq_decision_quotes``
     - Quote data RAMs of the pipeline, the ack path and the scanner, delayed write, forwarding
       of the two resolutions that the stage 19 read misses
   * - ``tmq_decision_resolve``
     - Ack step, views of the bid and ask, actions and decisions, scanner step, kill
       withdrawal, side and quote writes, requests, replay sets, outcome and events
   * - ``tmq_decision_output``
     - Direct queue (4), release queue (16), budget terms, kill withdrawal, output register,
       sent marks
   * - ``tmq_decision_scanner``
     - Owed-cancel scanner: chunk walk, pick, candidate, sweep count
   * - ``tmq_decision_tokens``
     - Token RAM, refill bounds, take options, write-back, idle marks, global bucket, cycle
       counters
   * - ``tmq_decision_replay``
     - Replay bits, replay scanner and pick handshake, starvation epoch and starved marks

Storage
^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 22 22 28 28

   * - Storage
     - Size
     - Writer
     - Readers
   * - Per-side control
     - 2,048 x 10 flops
     - resolution (five whole-side writes in step order), limit pull, fill refresh, port
       handshake
     - five read ports (bid, ask, ack, scanner candidate, withdrawal), scanner chunk,
       reductions
   * - Quote data, pipeline
     - 4 RAMs, 1,024 x 64
     - resolution, one cycle late
     - stage 19
   * - Quote data, ack path and scanner
     - 8 RAMs, 1,024 x 64
     - the same writes
     - ack path (cycle a+1), scanner pick
   * - Token RAM
     - 1,024 x 48
     - write-back register, one cycle after the resolution
     - stage 2
   * - Idle marks
     - 2 x 1,024 flops
     - resolution, idle tick
     - stage 20
   * - Global bucket
     - 24-bit level
     - every cycle
     - resolution
   * - Replay bits
     - 1,024 flops, with the sets of the last cycle and a copy of bank select (1,024 each)
     - fill, commit, decision, ack path, withdrawal, ingress stale report, entry (clear)
     - replay scanner
   * - Starvation
     - armed and starved marks, 2 x 1,024 flops
     - epoch tick, entry (clear)
     - scanner chunk, ack path, scanner candidate
   * - Request queues
     - direct 4 x 129, release 16 x 133 flops
     - resolution (direct, release), ack path and scanner (release)
     - output stage

The ten control bits of a side are: in flight, sent (the request's beat has handshaked), cancel
(the request in flight is a cancel), live, pointer, refresh, owed, forced, cancel after ack and
requote after ack. The quote data is kept in one RAM per side and entry, because the RAM wrapper
has no write mask, and the RAMs are copied for the ack path and the scanner so that each has a
read port of its own in every cycle. The live quote of a side is entry ``pointer``, and the
request in flight is the other entry. The resolution writes the desired quote of every side that
is not in flight into the entry that is not live, whatever it decides, so a new or replace
issued in that cycle finds its data there. An accepted new or replace flips the pointer, and the
ack path never writes quote data.

Stages
^^^^^^

The timing figures come from the unit synthesized alone at the slow corner against 575 MHz
(``make synth TOP=tmq_decision THREADS=4 BUILD=build/synth_decision``). Each is the latest
register-to-register path into the registers of the stage, timed on that run's netlist before
repair (ideal clock, wires by fan-out), with its arrival and its slack against the 1,739 ps
clock. Paths that start at the unit's own input ports are left out, because the constraints give
those ports a fixed budget, while in the engine they start at registers of the other units.

.. list-table::
   :header-rows: 1
   :widths: 9 45 32 14

   * - Stage
     - Work
     - Latest path before repair
     - Slack (ps)
   * - 2
     - Token RAM read and decision slice read, at the instrument of the stage 1 context. The
       write-back of the token RAM landing in the same cycle is kept aside.
     - no register-to-register logic
     -
   * - 3 to 19
     - The bucket travels with the update, replaced by every write-back of its instrument.
     - 1,029 ps, write-back register into the carried bucket
     - +673
   * - 17 to 19
     - Refill bounds: the deficits (D - j) * s of the first and second token (17), the limits
       t + (D - j) * s (18), and each limit less 0, 1 and 2 steps of the update one cycle ahead
       (19).
     - 1,249 ps, step of the update ahead into the bounds
     - +448
   * - 19
     - Quote data read, both entries of both sides, at the instrument of ``cons_t``. The
       threshold of the decision slice reaches stage 20 through a delay line.
     - no register-to-register logic
     -
   * - 20
     - Forwarding of the two quote writes that the read missed. Move compares of each desired
       quote with both entries and with the desired quote of the update one cycle ahead. Fill
       window. Read of the bid and ask state. Ack and fill compares against the instrument,
       starved marks of the ack and the scanner candidate. Token options for the update's own
       bucket and for each take count of the update one cycle ahead.
     - 1,282 ps, kill register through the resolution's write into the bid and ask read
       port. Move compare 1,213 ps (+488), token options 1,191 ps (+511)
     - +442
   * - 21
     - Resolution: ack step, views of both sides, bid then ask, scanner step, kill withdrawal.
       Side writes, quote write, queue pushes, token take and write-back, replay sets, events.
     - 1,275 ps, scanner candidate into the side flops. Direct queue 1,123 ps (+578), token
       write-back 1,196 ps (+504)
     - +426
   * - 22
     - Output register loaded from the release or the direct head, kill withdrawal at the
       direct head. Quote data written into the RAMs from the write register.
     - 970 ps, direct head into the output register. The RAM write address, one gate driving
       96 macro pins, arrives at 3,499 ps (-1,810)
     - +757
   * - ack path
     - Cycle a+1: slot check, read of the ack's side state and of its quote data.
     - 1,816 ps, ack register through the side read port
     - -115
   * - scanner
     - Owed-cancel scanner: chunk walk and pick, then the candidate's side state and quote data
       in the next cycle.
     - 1,840 ps, picked side index through the side read port. Walk 1,257 ps (+441)
     - -141
   * - replay
     - Replay scanner: pointer, chunk select, lowest set bit, offer. Replay bits and marks.
     - 1,328 ps, mask of the pick that the ingress holds into the pointer. Replay bits
       1,060 ps (+642)
     - +371
   * - tokens
     - Global bucket refill, cap and take.
     - 1,177 ps, level through refill, cap and take back into the level
     - +523

The whole unit has 260,707 cells (33,914 registers) and 65,043 um2, of which 28,620 um2 are the
104 ``fakeregfile_128x64`` of the quote data and token RAMs. The layout estimate of the same run
gives a period of 1,220 ps, with the latest path in the stage 20 move compare (``threshold_q`` to
``s20_q``). Before repair the worst slack is -141 ps and the total -1.37 ns, all of it on the
ack path's and the scanner's reads of the side state, where one gate drives 41 to 44 pins of the
2,048-to-1 read decode. Like the RAM write address in stage 22, these are nets of high fan-out
that the layout estimate meets. The scanner's read of the side state is also the worst path of
the full design before repair (see `Synthesis`_). The figures of this run are those of release
1.0, before the offer register of the replay scanner had its copies.

Stage 20 computes the move test (size differs, or price differs by at least the threshold) as
two three-operand differences, desired minus reference minus threshold and the reverse, so each
direction is one carry chain. It does so against every quote the resolution can compare with:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Write of the quote data
     - How the update resolving in *t* sees it
   * - Resolution *t* - 4 or earlier
     - In the RAM read at stage 19 (cycle *t* - 2)
   * - Resolution *t* - 3
     - Forwarded in stage 20 from the write register of the cycle before (``older_q``), because
       its RAM write lands in the cycle of the read
   * - Resolution *t* - 2
     - Forwarded in stage 20 from the write register (``write_q``)
   * - Resolution *t* - 1
     - Compared in stage 20 with the desired quote of that update (``moved_previous``), and
       its written quote registered in the resolution (``previous_quote_q``)

At the resolution each side knows its pointer only after the ack step, so stage 21 takes the
compare of entry ``pointer`` for the live quote and of the other entry for the request in
flight. Where the previous resolution wrote that entry, it takes the compare against the
previous update instead. The ack's pointer flip therefore costs a 2-to-1 select, not a compare.

The side state follows the same rule. Each read port reads the state flops a cycle ahead and
applies the writes of that cycle, so the state it delivers at the resolution includes every
step before it. Only the writes of the current cycle pass the final merge, which keeps the late
write values off the 2,048-to-1 mux. The resolution then applies the ack, the limit pull and the
fill's refresh to the bid and ask views with index compares made a cycle early (``ack_hit_q``,
``fill_hit_q``).

The tokens are handled the same way. The option for every take count (0, 1 or 2) of the
resolution one cycle ahead is evaluated in stage 20, and stage 21 selects it by that
resolution's registered take count when both are of the same instrument. The write-back is
``max(F, t) + taken * s``, with both sums formed from registers, so the take count of the
resolution only selects among them. The written value is also the base of a resolution of the
same instrument in the next cycle, which needs no compare.

Resolution
^^^^^^^^^^

The resolution writes the state of up to five sides in one cycle, each as a whole side: the
ack's side, the bid, the ask, the scanner's candidate and a withdrawn side, in that order. A
later write of the same side replaces an earlier one. The ack, decision and scanner writes
already contain the limit pull of their side, and the pull of a side that no step wrote is
applied on its own. A withdrawal needs none, because it leaves a live side owed and forced,
which is all the pull would add. The fill's
refresh mark and the port's sent mark are applied last, which makes a fill's set win over a
decision's clear.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Step
     - What the resolution computes
   * - Ack
     - Valid when the early index check passed (slot equals {instrument, side}), the side is
       in flight and the beat of its request handshaked no later than the ack. Live, the
       pointer, refresh and owed as the specification's table gives. A cancel into the release
       queue when the side is live and has cancel after ack, or the kill is in effect, or the
       instrument is marked starved, and owed when the queue is full. Replay set on every reject
       and on requote after ack outside the kill.
   * - Fill
     - Refresh of its side and the replay bit of its instrument, from the fill event of cycle
       *f* + 1, registered once.
   * - Limit pull
     - On the side ``pull_evt_i`` names: forced cancel after ack when in flight, forced owed
       when live and not in flight.
   * - Decision
     - The bid, then the ask with the bid's beat and token counted. A side not in flight acts
       against the live quote and is issued, throttled or owed by tokens and budget. A side in
       flight acts against its request and only sets the after-ack flags. A forced owed side
       counts as disabled. Nothing is written under the kill or for a stale update.
   * - Scanner
     - The candidate, as the pull leaves it, is issued a cancel when it is live, not in flight,
       and owed or swept, its instrument is not the one being decided, and the release queue
       held fewer than two entries counting the ack's cancel.
   * - Withdrawal
     - A quote withdrawn at the direct head in the cycle before leaves flight, with its
       after-ack flags cleared and, when live, a forced owed cancel. Replay bit set.

The budget of the direct requests is ``Q + k + S + G <= 2``, with Q, S and G from registers of
the output stage (queue count, a single entry queued in the cycle before, and the release head
aged 16 cycles), so the ask's budget adds only the bid's issue bit.

Replay bits and the replay scanner
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``tmq_decision_replay`` keeps one replay bit per instrument. The sets of a cycle come from the fill
event of *f* + 1 registered once, the decision, the ack path and the withdrawal of the resolution,
from the ingress's stale report, and from a compare of bank select with its copy of the cycle
before, which sees a commit's flip at the end of *c* + 1. An entry is reported by the ingress in
the cycle after its entry cycle, so it clears the bit unless a set of the entry cycle, which the
module keeps for one cycle, won over it.

The replay scanner keeps a pointer over the 1,024 bits, divided into 16 chunks of 64. In each cycle
in which its offer is free or taken, it looks at the chunk of the pointer, takes the lowest set bit
at or above the pointer and offers that instrument to the ingress. When the chunk holds none, the
pointer moves to the start of the next chunk with a set bit (the current chunk last), found from a
16-bit vector of non-empty chunks. The instrument on offer and the one that the ingress still holds
are masked out, so one instrument is never in the replay path twice. An offer stays on the pick
port until the ingress takes it.

The offer register has copies, loaded in the same cycles with the same value and kept apart in
synthesis (``keep``): one per chunk (``g_offer_bank``), from which that chunk decodes its part of
the mask of the instrument on offer, and one per group of the ingress's book store beyond the
first (``g_offer_group``), which drive the pick port's copies. The offer register itself drives
the first copy. So no copy drives more than one chunk of the mask or one row of book store
macros.

Starvation is counted in epochs of ``CFG.replay_epoch`` (256) cycles, from an 8-bit counter that
starts at the end of the initialization sweep and ticks when it is zero. At a tick every bit that
is set is armed, and every instrument that was armed at the tick before and had no entry since is
marked starved. An entry clears the armed and starved marks of its instrument, and the marks
given out already mask the entry reported in the current cycle. The marks feed three places:
the scanner's chunk (live sides not in flight count as owed), the ack path and the scanner
candidate. The last two read the mark a cycle ahead, to keep the 1,024-to-1 select off the
resolution, and remove it at the resolution when the entry reported in that cycle is of the same
instrument. A mark that a tick sets in the cycle of that read therefore reaches them one cycle
late, and the scanner cancels such a side on a later visit.

Owed-cancel scanner
^^^^^^^^^^^^^^^^^^^

``tmq_decision_scanner`` walks the 32 chunks of 64 sides in order. At the start of a visit it
takes the chunk's owed sides from ``tmq_decision_sides``: live, not in flight, and owed, or under
the kill, or of a starved instrument. It picks the lowest one in every cycle of the visit and
drops it from its copy of the chunk, and the next visit starts when the copy is empty (one cycle
for an empty chunk). A side picked in cycle *c* is registered, reads its live quote from the
scanner's copy of the RAMs and its state through a read port in *c* + 1, and is tried at the
resolution in *c* + 2. A side that is not issued waits for the next visit of its chunk.

The scanner also counts sweeps for the kill. After the kill takes effect, the first start of
chunk 0 begins a sweep and the next one ends it.

Kill
^^^^

The kill acts lazily, because no path can rewrite 2,048 sides in one cycle. The KILL register
bit is registered once in the unit, so the kill is in effect from *k* + 2 for a write in *k*, and
it stays in effect while the drain runs. While it is in effect:

* every decision is killed and writes no side and issues nothing,
* the scanner's chunk counts every live side that is not in flight as owed, and its cancels are
  forced,
* the ack path cancels a side that is live after its ack (forced) and sets no replay bit for
  requote after ack,
* the output stage withdraws a new or replace at the head of the direct queue instead of loading
  it, and the resolution of the next cycle takes the side out of flight.

Because the output register can no longer load a new or replace from the end of *k* + 2, no new
or replace beat becomes valid from *k* + 3 on. A beat already valid completes, and its ack
cancels the side.

The drain ends when KILL has been seen at 0, the scanner has finished a sweep that began after
the kill took effect, no side is live, in flight, owed or waiting for a cancel after ack, and the
queues and the output register are empty. The busy test is an OR over 2,048 sides, which is
reduced through two registers (32 chunks, then one bit), so it looks at the state two cycles
back. Nothing can become busy again while the kill is in effect and every side is idle, so the
delay only lengthens the drain.

Keeping the resolution short
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- The move compares are finished in stage 20 for both entries and the previous update, and the
  ack's pointer only selects among them.
- The side state reaches the resolution through registered read ports that already hold the
  writes of the cycle before. The ack's slot check, the ack and fill hits on the update's
  instrument and the starved marks of the ack and candidate are all read a cycle early.
- The token options are evaluated in stage 20 for every take count of the resolution before, and
  the refill bounds in stages 17 to 19. The token write-back adds from registers.
- The budget terms are registers of the output stage.
- The quote data and token writes reach their RAMs one cycle late through a register, and the
  readers forward them, so the resolution drives no RAM pin.
- The outcome events are registered before they leave the unit.

Proof
^^^^^

The SymbiYosys harness of the decision unit (``formal/decision``) instantiates ``tmq_decision``
through ``CFG`` at 2 instruments (4 sides) for ``prove`` and ``cover``, and at 4 instruments
(8 sides) for ``prove_wide``, with ``time_bits`` 8, ``replay_epoch`` 4, and prices, sizes and the
threshold below 16. After reset the harness runs an initialization sweep of 2 x
``CFG.instruments`` cycles. From then on every input is free in every cycle: acks with any slot
and status, bad ones included, fills, limit pulls, entries, replay drops, the kill, the bank
selects, the generation, the replay pick's ready and ``req_ready_i``. The only assumptions are:

* reset is applied in the first cycle only, and nothing arrives during the sweep,
* every event names a configured instrument,
* an ack beat that is not accepted holds valid and its data until the handshake,
* ``token_depth << token_shift`` stays below 2^(``time_bits`` - 2), as a reduced build of the
  token module requires.

Token availability is cut to a free input, because the buckets can only hold a request back and
have their own testbench. The stage 1 and stage 18 inputs of an update are not tied together,
which admits every real pairing and more. An ack is valid exactly as the interface specification
defines it, from the port history.

Yosys reads the unit in two passes. The first ignores the unit's own concurrent assertions,
which read_slang refuses, and the harness read in the second states each property as one
expression over registered history.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - One request per side
     - No request is issued on a side still in flight after this cycle's ack, and never two for
       one side in one cycle.
   * - Own flight
     - A flight starts only by an issue and ends only by its own valid ack or a kill withdrawal.
       The kind of a request in flight never changes.
   * - Requote after ack
     - An ack that finds requote after ack sets the instrument's replay bit, outside the kill.
   * - Cancel kept
     - A decided cancel is issued, made owed or set as cancel after ack. An owed cancel on a
       live side is cleared only by its issue, by the side leaving live, or by a decision when
       it is not forced. Cancel after ack is cleared only at the end of its flight or by a
       decision when it is not forced. A flight that ends live under cancel after ack, the kill
       or a withdrawal leaves the cancel issued or owed. Owed is set only on a live side that
       is not in flight.
   * - Kill drained
     - Once STATUS kill draining falls, no side is live or in flight.
   * - Request stream
     - ``req_valid_o`` that is not accepted stays high with ``req_o`` unchanged.
   * - Kill bound
     - No new or replace beat becomes valid from k+4 of a KILL write.
   * - Slot
     - Every beat's slot names its own side.

Further invariants are proved together with these: the sent flag matches the beats seen, every
request in flight that has not been sent waits exactly once in a queue or the output register
with its kind, the scanner stays within range, and every side is clear during the sweep.

Each property also stands as a concurrent assertion in the RTL (``tmq_decision_sides``,
``tmq_decision_resolve``, ``tmq_decision_output`` and ``tmq_decision``), so every top-level test
checks it in the simulator. ``random_kill``, ``random_harsh``, ``random_hot`` and the kill tests
exercise all of them.

.. list-table::
   :header-rows: 1

   * - Task
     - Size
     - Result
     - Run time
   * - ``prove``
     - 2 instruments
     - Passed (k-induction, depth 6)
     - 45 to 85 s
   * - ``prove_wide``
     - 4 instruments
     - Passed (k-induction, depth 6)
     - 4 min 44 s, not run by ``make formal``
   * - ``cover``
     - 2 instruments
     - All five covers reached by step 12 (depth 13)
     - 77 to 165 s

The run times were measured on a machine under heavy load. The 8-instrument size was not run.

To check that the properties can fail, the ``prove`` task was run as a bounded check of depth 14
against copies of the RTL with one fault each.

.. list-table::
   :header-rows: 1

   * - Fault
     - Failed property
   * - Requote after ack does not set the replay bit
     - Requote after ack
   * - A cancel without budget is not made owed
     - Cancel kept
   * - The ack check ignores the slot
     - One request per side
   * - The kill drains without waiting for sides in flight
     - Kill drained
   * - The resolution's scanner step ignores whether the side is in flight
     - No counterexample within 14 steps, because the side state filters the scanner's
       candidates. The full proof does not close with this fault.

Configuration and commit
~~~~~~~~~~~~~~~~~~~~~~~~

The configuration unit (``tmq_config``) holds the registers behind the AXI4-Lite
port, the staging window, the derivation engine, the five configuration slice
stores and the commit state. It is split into a register and command top
level and six submodules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``tmq_config``
     - Register decode, error register, stage sequencer, commit, bank-select
       and staged vectors, generation, write guard, position commands
   * - ``tmq_config_axi``
     - AXI4-Lite handshakes and the registered write and read responses
   * - ``tmq_config_derive``
     - Validation rules and the derivation job sequencer
   * - ``tmq_config_divider``
     - Restoring shift-and-subtract divider, one quotient bit per cycle
   * - ``tmq_config_store``
     - One configuration slice, two copies of ``tmq_ram_1rw``
   * - ``tmq_config_position``
     - Position load and read-back commands, POS_VALUE
   * - ``tmq_config_counters``
     - Event counters

Register access
^^^^^^^^^^^^^^^

The port accepts one write at a time. When AWVALID and WVALID are both high and
no write response is waiting, AWREADY and WREADY are raised together in the
next cycle, so the handshake takes place one cycle after both valids are seen.
The readies are registered, and the port has no combinational path from a
valid to a ready. The register effect of a write lands at the end of its
handshake cycle, and BVALID is high from the next cycle until BREADY.

ARREADY is high whenever no read response is waiting. RDATA is sampled in the
handshake cycle, so a read that completes in the same cycle as a write returns
the value from before the write. All three readies stay low in reset, during
the initialization sweep and in the cycle in which ``init_active_i`` falls.

Writes to read-only registers and counters are ignored with an OKAY response,
and reads of write-only registers return zero. Address bits 1 and 0 are
ignored, so every access is to a whole word.

Stage command
^^^^^^^^^^^^^

A STAGE write copies the staging window into the derivation engine, so you can
rewrite the window while the command runs. The response is OKAY when the
command starts. A validation failure is reported only in the error register,
with ERROR_INVALID and the rule code of the first failing rule.

The derivation engine runs a fixed list of jobs through one divider. Each
division takes one cycle to start, one cycle per quotient bit and one cycle to
hand over its result. A job whose band is not used takes a single cycle.

.. list-table::
   :header-rows: 1

   * - Job
     - Dividend
     - Divisor
     - Steps
     - Cycles
   * - Edge grid, two per used edge
     - edge[e]
     - tick[e], tick[e+1]
     - 32
     - 34
   * - Rule check
     - none
     - none
     - none
     - 1
   * - tick_m, one per used band
     - 2^32
     - tick[b]
     - 33
     - 35
   * - lot_m
     - 2^32
     - lot
     - 33
     - 35
   * - skew_factor
     - skew * 2^16
     - hard_limit
     - 48
     - 50
   * - widen_factor
     - widen * 2^16
     - hard_limit
     - 48
     - 50

The edge-grid jobs produce only remainders, and any non-zero remainder fails
rule 5. The rule check after them reports rule 5 or the first failing rule of
6 to 9, and only a record that passes every rule goes on to the remaining jobs.
Factors of 2^32 or more saturate at 2^32-1.

With the STAGE handshake in cycle 0 and B bands in use, the timeline is as
follows.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Rules 1 to 4 checked
     - 1
   * - Error visible, rules 1 to 4
     - 3
   * - Error visible, rules 5 to 9
     - 10 + 66 (B - 1)
   * - Slice write, copy 0
     - 183 + 100 (B - 1)
   * - Slice write, copy 1
     - 184 + 100 (B - 1)
   * - Staged bit set, STATUS busy clear
     - 185 + 100 (B - 1)

A four-band record therefore takes 485 cycles. STATUS busy is set from the
cycle after the handshake until the staged bit is set or the error is visible.

Commit and write guard
^^^^^^^^^^^^^^^^^^^^^^

A COMMIT handshake in cycle c changes bank select, the staged bits and the
generation at the end of cycle c+1. An update accepted in cycle c samples the
old values in its stage 1, and an update accepted in cycle c+1 or later samples
the new ones. The write guard then runs for the 24 cycles c+2 to c+25 (STATUS
guard), and the first slice write can take place in cycle c+26. Every update
that sampled the old bank must finish its configuration reads by cycle c+25.

A stage command that is accepted during the guard runs its derivation at once
and holds only its slice writes. Because the shortest derivation (one band)
takes 180 cycles, a stage command issued after a commit never waits in
practice. The hold is kept so that the guard does not depend on the derivation
length.

Refusals
^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Command
     - Refused while
     - Response and error
   * - STAGE
     - A stage or position command runs
     - SLVERR, ERROR_BUSY
   * - COMMIT
     - A stage command runs
     - SLVERR, ERROR_BUSY
   * - POS_LOAD, POS_READ
     - A position command runs
     - SLVERR, ERROR_BUSY
   * - STAGE, POS_LOAD, POS_READ
     - Instrument number not below the instrument count
     - SLVERR, ERROR_INSTRUMENT
   * - Any
     - Address not in the register map
     - SLVERR, ERROR_ADDRESS

A refused command changes nothing else. A command that is both busy and out
of range sets both error bits. A new error wins over a write-one-to-clear of
the same bit in the same cycle.

Position commands
^^^^^^^^^^^^^^^^^

An accepted POS_LOAD or POS_READ in cycle p drives ``pos_cmd_valid_o`` for
exactly cycle p+1, with the instrument and the POS_VALUE register as it was in
cycle p. STATUS pos valid is cleared at the end of cycle p. A load keeps STATUS
busy for the cycles p+1 to p+4. A read keeps it busy until ``pos_read_valid_i``
pulses, which must happen within 4 cycles of the command pulse. The result is
written to POS_VALUE and sets STATUS pos valid at the end of that cycle. It
wins over a register write to POS_VALUE in the same cycle.

Counters
^^^^^^^^

``events_i`` is registered before it is summed, so events of cycle e are
visible to a read handshake in cycle e+2 or later. A CONTROL write with bit 0
set zeroes every counter at the end of its handshake cycle, and the events of
the cycle before the handshake are dropped.

Slice store
^^^^^^^^^^^

Each slice is kept 2,048 deep with address {bank, instrument}, in two copies of
``tmq_ram_1rw``. A stage write goes to the inactive bank entry of its
instrument, in copy 0 in one cycle and in copy 1 in the next. A pipeline read
uses whichever copy is not being written in that cycle, and the answer is
selected by a registered copy bit in the following cycle. Because both copies
agree on every entry that an update can read, the pipeline never waits for a
stage write.

.. list-table::
   :header-rows: 1

   * - Slice
     - Width (bits)
     - Storage per copy
   * - fv_slice_t
     - 2
     - Flops (4,096 bits)
   * - inv_slice_t
     - 260
     - 7 fakeram7_2048x39
   * - cons_slice_t
     - 390
     - 10 fakeram7_2048x39
   * - dec_slice_t
     - 45
     - 2 fakeram7_2048x39
   * - fill_slice_t
     - 32
     - 1 fakeram7_2048x39

The initialization sweep writes zero into both copies of every slice at
``init_index_i``. The store registers the sweep control, so the last entry is
written in the cycle after ``init_active_i`` falls. No update can read a slice
before the cycle after that.

Synthesis
~~~~~~~~~

``make synth`` synthesizes the full-size design for the ASAP7 slow corner (RVT, SS) at 575 MHz
with the RAM macros, from ``syn/tmq.sdc``. It builds for speed against the clock, because the
default balanced build makes the wide compares of the decision unit into ripple chains. The
figures below come from that run and are estimates of synthesis. Layout runs unit by unit with
``make pnr``, as the document Synthesis and layout describes, and its results are given there.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Cells (registers)
     - 393,279 (56,242)
   * - Area, macros included
     - 239,849 um2, most of it the 40 ``fakeram7_2048x39`` and 184 ``fakeregfile_128x64``
       macros
   * - Period by the layout estimate of synthesis (wires, clock tree, port buffers)
     - 1,189 ps against 1,739 ps
   * - Worst slack before repair (ideal clock, fan-out wires)
     - -140 ps, total -1.00 ns
   * - Latest path by the estimate
     - ``threshold_q`` to ``s20_q`` in the decision unit (the stage 20 move compare)

The figures before repair are pessimistic on nets with a large fan-out, because no buffer has
been placed on them yet. The worst path into each unit before repair is listed below. In release
1.0 two such nets missed by far: the ingress's initialization flag selected the write address of
all 56 book store macros (-971 ps), and the replay scanner's offer register drove the one-hot mask
of the 1,024 replay bits and the book store's read address (-866 ps). Both registers now have
copies per group of book store macros and per chunk of replay bits (see `Book store and
replays`_ and `Replay bits and the replay scanner`_), and neither shows among the worst paths.
Two paths still miss before repair, both on the read address of a wide read from flops, where
one gate of synthesis drives 27 to 41 pins: the scanner's picked side index into the side
state read of the decision unit (-140 ps), and the ingress's stage 1 instrument into the read of
the fair-value slice store in the configuration unit (-91 ps). The layout estimate, which sizes
such nets as repair will, meets the clock with the latest path elsewhere.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Unit
     - Worst end point
     - Slack before repair
   * - ingress
     - ``upd_s1``, from the stage 0 register
     - +571 ps
   * - reciprocal
     - ``correction_s6``
     - +504 ps
   * - fair value
     - ``product_low_s8``
     - +419 ps
   * - inventory
     - position RAM A write data
     - +155 ps
   * - constraint
     - ``s14_q``
     - +490 ps
   * - decision
     - side state read register ``peek_q``, from the scanner's picked side index
     - -140 ps
   * - configuration
     - fair-value slice read register, from the ingress's ``upd_s1``
     - -91 ps

Order-book builder
------------------

The builder is one fixed-latency pipeline on the same 575 MHz clock as the engine. Its two large
tables, the order sets and the level rows, are one-port RAMs, so the pipeline works in slots of
two cycles. Every operation reads each table in an even cycle of its own timeline and writes it
in an odd one, and the row that an operation is about to write is forwarded into the first
compute stage of the operation in the next slot. A message enters in the first cycle of a slot,
an operation of a register command enters the same way, and a replace takes two slots. The
record of an operation is published in cycle 10 and is valid on ``book_o`` in cycle 11 when the
record FIFO is empty and the port is ready, against the limit of 16 cycles (18 for a replace,
whose add half enters two cycles after the handshake).

Builder units
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Unit
     - Module
     - Function
   * - Intake
     - ``tmq_book_intake``
     - Slot phase, feed sequence check, decode, set hash, replace split, command entry, credit
   * - Order table
     - ``tmq_book_orders``
     - Set read, way and stash compares, epochs, allocation, reduce and removal, write back
   * - Level book
     - ``tmq_book_levels``, ``tmq_book_levels_scan``, ``tmq_book_levels_shift``
     - Level row read-modify-write, ranked and unranked rule, view compare, sequence number
   * - Publisher
     - ``tmq_book_publish``
     - Record FIFO and output register, free count and retire pulse for the credit
   * - Configuration
     - ``tmq_book_config``
     - AXI4-Lite slave, registers, counters, commands
   * - Top
     - ``tmq_book_top``
     - Reset synchronizer and the five units

Builder pipeline
~~~~~~~~~~~~~~~~

Cycles count from the first cycle of the operation's slot, which is the handshake cycle of a
message.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Cycle
     - Unit
     - Work
   * - 0
     - intake
     - Handshake, message or command operation registered
   * - 1
     - intake
     - Sequence check, kind, instrument and quantity checks, XOR fold of the reference,
       operation formed, credit count raised
   * - 2
     - order table
     - Set read address from the operation, operation registered, its set compared with the set
       of the operation one slot ahead
   * - 3
     - order table
     - Forward mux ahead of everything, reference compare of every way, epoch lookup of every
       way's instrument, stash compare and lowest free stash entry
   * - 4
     - order table
     - Live ways, hit, lowest free way, reduce of every candidate in parallel, new row; stash,
       epoch and replace hand-over updated at the end of the cycle
   * - 5
     - order table
     - Set write when a way changed, level operation and events formed
   * - 6
     - level book
     - Row read address from the level operation, forward hit against the operation in its
       cycle 8
   * - 7
     - level book
     - Forward mux, side select, price compares and every sum the operation can need, view
       before, matches of every candidate view position against it, sequence number plus one
   * - 8
     - level book
     - Case select, shift of each level by one mux, count, unranked quantity and bound, view
       changed, publish decision
   * - 9
     - level book
     - Row write, record and query status formed from the written row
   * - 10
     - publisher
     - Result in, record into the output register or the FIFO
   * - 11
     - publisher
     - Record valid on ``book_o``, retire pulse and free count to the intake

Builder storage
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 22 20 36

   * - Store
     - Shape at the default size
     - Kind
     - Contents
   * - Order sets
     - 4,096 x 624 bits
     - 32 ``fakeram7_2048x39``
     - Four ways of valid, reference, instrument, side, price, remaining quantity and epoch
   * - Level rows
     - 1,024 x 2,779 bits
     - 44 ``fakeram7_256x256``
     - Both sides (16 levels of 32-bit price and 48-bit quantity, ranked count, unranked
       quantity, bound), inexact, live order count, output sequence number
   * - Epochs
     - 1,024 x 16 bits
     - flops
     - Current epoch of every instrument
   * - Stash
     - 16 entries
     - flops
     - Valid, reference, instrument, side, price, remaining quantity
   * - Record FIFO
     - 8 x 448 bits
     - flops
     - Records waiting for the port, the output register included

At small sizes (for the proofs) the RAM wrapper keeps both tables in flops.

Intake
~~~~~~

A phase flop that toggles every cycle from reset marks the first cycle of each slot, and
``msg_ready_o`` can be high only there. A message is registered at its handshake. In cycle 1 the
intake checks the feed sequence, decodes the kind, checks the instrument and the quantity and
folds the reference into its set, and the operation reaches the order table in cycle 2. The
sequence check keeps the last number and the last number plus one in registers, so only the sign
bit of the subtraction is on the path. A replace sends its delete half and holds the message for
one more slot, in which the add half leaves with the new reference and its set, and the port
stays closed in that slot. A waiting register command takes the next open slot ahead of any
message, and a clear-all issues one clear per slot in instrument order.

An operation enters only while the record FIFO has more free entries than operations in flight.
The in-flight count rises when an operation leaves cycle 1, once for a replace, and falls with
each retire pulse of the publisher. The publisher counts a record in its free count from the
cycle of that record's retire pulse, so the two never disagree by one, and a dropped message
uses no credit.

Order table
~~~~~~~~~~~

An operation reads its set in cycle 2. In cycle 3 it compares the reference with every way and
every stash entry and looks up the current epoch of each way's instrument, and in cycle 4 it
decides which ways are live, finds the hit and the lowest free way and builds the new row. It
writes the row in cycle 5, only when a way changed, and sends its level operation in cycle 6.
The next operation reads its set before this write lands, so the row being written is
registered and passed into the next operation's cycle 3 when the sets match. The set compare is
done a cycle early, so the forward select needs only the write enable.

A clear adds one to its instrument's epoch and invalidates its stash entries at the end of its
cycle 4, in time for the next operation's cycle 3, so no epoch forwarding is needed. Every order
of the instrument stops being live at once, because a way is live only while its epoch equals
its instrument's current epoch, and ways that are valid but no longer live are written back
invalid whenever their set is written. The add half of a replace takes the instrument and side
of the order that its delete half removed, handed over in a register between the two slots.

Level book
~~~~~~~~~~

An operation reads its instrument's row in cycle 6 and writes it back in cycle 9. The row being
written is forwarded, compared by instrument, into cycle 7 of the next slot's operation, where
the forward mux is the first thing after the RAM. In cycle 7 the unit compares the price with
every ranked level of the side, works out every sum the operation can need (each level plus and
minus the quantity, the unranked quantity plus and minus it, plus the worst level) with their
equal and short flags, and compares each level that can move into the top three with the view
before, so that cycle 8 only selects. In cycle 8 one mux per level shifts the side, and the unit
updates the count, the unranked quantity and the bound, decides whether the view changed and
takes the next sequence number. Levels past the ranked count are kept at zero, so the view is a
direct slice of the row.

The delete half of a replace writes its row but gives no result, and it passes its view before
to the add half beside the forwarded row. The add half then compares its final view with that
one, so a replace publishes at most once.

Table RAM ports
~~~~~~~~~~~~~~~

The address, enable and write enable pins of the table macros carry a high load, so both units
drive them from registers. The write of the next cycle (a sweep step, or the write of cycle 5 or
9) is registered a cycle ahead as a write select, a write enable and a write address, and the
only logic ahead of an address pin is the mux between that address and the read address of the
operation. The write enable register is also set in the cycle after an operation, when the RAM
is idle, which keeps it a register of its own. The write data come straight from the registered
row, which is reset to zero and held there through the initialization sweep.

The level RAM is built as two halves, split on a macro column boundary, each with its own
address mux to halve the load on each address net. One half selects by the write select and the
other by the valid bit of the level operation. The two forms agree whenever the RAM is enabled,
and synthesis cannot join them into one driver.

Publisher
~~~~~~~~~

The publisher holds up to eight records, counting the one in the output register. A record that
arrives in cycle 10 with the FIFO empty goes straight into the output register and is valid in
cycle 11. Valid and the data are held until the handshake, and records leave in the order in
which they were published.

Builder configuration
~~~~~~~~~~~~~~~~~~~~~

The AXI4-Lite slave handles one write and one read at a time. It raises ``awready`` and
``wready`` together one cycle after it sees both valids and registers the address and data in
that cycle, so a write is decoded from flops. A read registers its address at the handshake and
its data one cycle later, which gives the counter multiplexer a cycle of its own. A command is
held on the intake's command port until its last operation has entered, and its write response
follows, or for a query follows the level book's result, which loads the query registers in the
same cycle. The unit keeps its own copy of the slot phase, so STATUS bit 0 rises in the cycle in
which ``msg_ready_o`` first rises. Event pulses from the four units are registered once and then
drive the counters, the sticky ERROR bits and the LIVE count, whose peak follows it by one cycle.

Builder proofs
~~~~~~~~~~~~~~

Three SymbiYosys harnesses in ``formal/book`` prove the order table, the level book and the
record credit at a small size: 2 instruments, 2 sets of 2 ways, a stash of 2 and 4 ranked levels
per side. Each reads its units in two passes, like the decision unit's harness, and states every
property as one expression over registered history. Reset is applied in the first cycle only,
and the RAM wrapper keeps both tables in flops at this size, so the harnesses see every row.

The order table harness (``tmq_book_orders_formal``) issues operations as the intake does: one
in the first cycle of every slot after the sweep, the add half of a replace exactly one slot
after its delete half, references below 8 with their set from the XOR fold, and prices and
quantities below 4, with the quantity of an add, reduce or add half never zero. It keeps a model
of the table in which every operation takes effect at once, in issue order: for each reference,
whether it is live, whether it sits in a way or in the stash, and its instrument, side, price and
remaining quantity. Room for an add is counted from the live orders of the set and of the stash.
The harness assumes that no epoch reaches 65,535, which stays inside the table's limit on clears.

The level book harness (``tmq_book_levels_formal``) sends level operations as the order table
does, one a slot after the sweep, with the add half of a replace one slot after its delete half
on the same instrument, prices below 8 and quantities from 1 to 3. Its model applies the level
rule of the interface specification to a row per instrument, one operation at a time, carries
the view before a delete half to its add half, and predicts each result, record, query status
and event. Aggregates are assumed to stay below 2^47, inside the level book's limit.

The credit harness (``tmq_book_credit_formal``) connects the intake to the publisher and
replaces the order table and level book with an 8-cycle delay from ``op_o`` to the result. The
delete half of a replace gives no result, and the publish flag of every other result is a free
input. Messages, commands, the record port's ready and the end of the sweep are free, except
that a message or command that is not taken holds until it is.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Property
     - Statement
   * - Live once
     - No reference is live twice over every set row (the pending write included) and the
       stash. The written row and the stash never repeat a reference.
   * - Order table one at a time
     - Every level operation and event of the order table equals what the model gives for the
       same operation, whatever the sets and instruments of consecutive slots.
   * - Levels sorted
     - Every level row, and every row written, holds at most 4 ranked levels per side, strictly
       sorted best first with nonzero quantities and empty past the count, with the bound
       cleared when no unranked quantity is held and behind every ranked level.
   * - Level book one at a time
     - Every result, publish flag, record, query status and event of the level book equals what
       the model gives, replaces and consecutive operations on one instrument included.
   * - No FIFO overflow
     - No record is written while the free count is 0, and the FIFO and output register never
       hold more than 8 records. A cover reaches each case of finding B5: a replace taken with
       7 of 8 entries held, whose record then takes the last entry, and a clear command taking
       the last entry while a message waits with ``msg_ready_o`` low.

The model equality of each table carries the induction, with a few invariants on the pipeline
registers, the sweep and, for the credit, the count of records owed an entry, which never
exceeds the free count. Each property stands as a concurrent assertion in its unit as well:
``tmq_book_orders`` checks the written row and the stash for a repeated reference and that the
next slot on a set sees the row written before it, ``tmq_book_levels`` checks the written row's
order and bound, the forwarded row and the view carried through a replace, and
``tmq_book_publish`` and ``tmq_book_intake`` check the free count and the credit.

.. list-table::
   :header-rows: 1

   * - Harness
     - Task
     - Result
     - Run time
   * - Order table
     - ``prove``
     - Passed (k-induction, depth 8)
     - 86 to 136 s
   * - Order table
     - ``cover``
     - All five covers reached by step 20 (depth 24)
     - 84 to 113 s
   * - Level book
     - ``prove``
     - Passed (k-induction, depth 4)
     - 2 to 2.5 min
   * - Level book
     - ``cover``
     - All six covers reached by step 16 (depth 20)
     - 4 min
   * - Credit
     - ``prove``
     - Passed (k-induction, depth 12)
     - 2 s
   * - Credit
     - ``cover``
     - All three covers reached by step 37 (depth 44)
     - 8 s

The times were measured on a shared machine, both alone and under ``make formal``, which runs
the two tasks of a harness side by side. Every proof is unbounded, because each induction closed
at the depth given.

To check that the proofs can fail, each ``prove`` task was run against a copy of the RTL with
one fault. Each fault made the induction fail, so the task did not pass, and a bounded check
from reset found a counterexample to the order table and credit faults at steps 9 and 18.

.. list-table::
   :header-rows: 1

   * - Fault
     - Harness
   * - Order table forwards no row (``row_s3`` always the RAM's)
     - Order table
   * - Level book forwards no row (``row_c7`` always the RAM's)
     - Level book
   * - Add half of a replace compares with its own view before (``carried_c7`` low)
     - Level book
   * - Credit taken when the free count equals the operations in flight
     - Credit

Builder synthesis
~~~~~~~~~~~~~~~~~

``make synth-book`` synthesizes the full-size builder at the slow corner against the 1,739 ps
clock, with the same script, libraries and constraints as the engine. The figures below are
those of its last run.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 229,114, of which 33,860 registers
   * - Area
     - 261,048 um2 with the 76 RAM macros (32 ``fakeram7_2048x39``, 44 ``fakeram7_256x256``)
   * - Worst slack before repair
     - +46.6 ps, on the write enable register of the level RAM into the 24 macros of one half
   * - Layout estimate
     - 878 ps, on the epoch lookup of the order table (``write_q`` through the forward select,
       the way's instrument and the epoch mux into ``way_epoch_s4``)

By the rough count in the synthesis log, about a quarter of the gates serve the four epoch
lookups of the order table, each a 16-bit read out of the 1,024 epochs, and a sixth are the epoch
flops themselves. They are the cost of retiring an instrument's orders at a clear without a
search.

Pre-trade risk gate
-------------------

The gate is one ordered event pipeline on the same 575 MHz clock as the engine. Requests, acks,
fills, register commands and kill conversions wait in a small set of entries in the intake,
which issues the oldest one each cycle. From its issue cycle i an event reads its instrument's
limit row and state row in i+1, is checked against the limits in i+2 and i+3, is decided and
applied to the state in the two commit cycles i+3 and i+4, and is written back and handed to its
output FIFO in i+5. Both RAMs have one read and one write port, so there is no slot structure.
An event of the same instrument as the one issued in the cycle before waits one cycle, which
leaves the commit two cycles for each instrument, and the rows committed between an event's read
and its commit are forwarded into it. With no queueing the first beat of the answer is valid 8
cycles after the input handshake, against the limit of 10.

Gate units
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Unit
     - Module
     - Function
   * - Intake
     - ``tmq_risk_intake``
     - Entries for every input, arrival order, interlock, issue, decode and malformed checks,
       credit counters and the input readies
   * - Limits
     - ``tmq_risk_limits``
     - Limit RAM, limit writes, price times quantity, stateless checks, thresholds, credit limit
   * - State
     - ``tmq_risk_state``, ``tmq_risk_state_commit``, ``tmq_risk_state_release``,
       ``tmq_risk_state_bucket``
     - State RAM with forwarding, commit A and B, open notional with its release multipliers,
       rate bucket
   * - Output
     - ``tmq_risk_output``, ``tmq_risk_output_fifo``
     - Three FIFOs and port registers, reject acks, kill conversion at the request FIFO head,
       credit return
   * - Configuration
     - ``tmq_risk_config``
     - AXI4-Lite slave, registers, staging, commands, counters, query results
   * - Top
     - ``tmq_risk_top``
     - Reset synchronizer, kill register and the five units

Gate pipeline
~~~~~~~~~~~~~

Cycles count from the event's issue cycle i. With no queueing an event that handshakes in h is
issued in h+1.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Cycle
     - Unit
     - Work
   * - h
     - intake
     - Handshake, beat stored in a free entry of its stream, arrival order recorded, credit
       taken
   * - i
     - intake
     - Oldest pending entry found, interlock compare with the event issued in i-1, event
       decoded and registered
   * - i+1
     - limits, state
     - Limit and state RAM read addresses from the issued event, limit row written by a limit
       command, four 16 x 16 partial products of price and quantity
   * - i+2
     - limits, state
     - Carry-save reduction and final add of the product, collar bounds from the limit row,
       forward hits against the three rows committed since the read
   * - i+3
     - limits, state
     - Quantity, price and notional checks, long, short and credit thresholds (commit A:
       forward mux, exposure sum, self-cross compares, open quantity plus q, fill differences,
       position sum)
   * - i+4
     - state
     - Commit B: threshold compares, first failing reason, new row, add to the open notional,
       token take or bucket command, release operands, outcome
   * - i+5
     - state, output
     - Row written to the RAM, outcome, counter pulses and query result registered, FIFO
       written at the end of the cycle
   * - i+6
     - output
     - FIFO head loaded into the port register, or converted under kill
   * - i+7
     - output
     - Beat valid on its port, credit returned when it leaves

Gate storage
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 22 22 36

   * - Store
     - Shape at the default size
     - Kind
     - Contents
   * - Limit rows
     - 1,024 x 210 bits
     - 32 ``fakeregfile_128x64``
     - One limit record per instrument
   * - State rows
     - 1,024 x 312 bits
     - 40 ``fakeregfile_128x64``
     - Position and both sides of each instrument
   * - Request FIFO
     - 16 x 128 bits
     - flops
     - Passed requests waiting for the port
   * - Ack FIFO
     - 32 x 64 bits
     - flops
     - Acks and rejects waiting for the port
   * - Fill FIFO
     - 16 x 64 bits
     - flops
     - Fills waiting for the port
   * - Intake entries
     - 8 records
     - flops
     - Two requests, two acks, two fills, one command and one conversion waiting for issue

The RAM wrapper picks the register-file macro that needs the fewest tiles. A FIFO of more than
4,096 bits goes into the wrapper with two head registers in front of it, which no default size
needs.

Gate reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both RAMs are swept in parallel from the release of the synchronized reset, one row a cycle. The
limits unit writes zeros, and the state unit writes its write register, which is reset to zero
and held there through the sweep. Each unit raises its done flag after its last row, and the top
ANDs the two. The intake opens its streams from the cycle after, and the configuration unit
refuses commands until then. The top also gates every ready and valid output with the
synchronized reset, because at power-up with the reset already low there is no clock edge to
clear the port flops in simulation.

Intake
~~~~~~

Each input stream has two entries, and commands and conversions one each. A beat taken at a
handshake goes into a free entry of its stream. An 8 x 8 matrix of older bits records the
arrival order: when an entry is filled, its row marks every entry already pending and every
entry filled in the same cycle with a lower rank, in the order conversion, ack, fill, command,
request. The oldest entry is the pending one with no older pending entry, which takes one AND-OR
per entry rather than a search. The intake issues it into its event register unless its
instrument equals that of the event in the register, in which case nothing is issued for a
cycle. Commands that name no instrument carry 0 and take part in the same compare.

Decode is done from the entries before the issue select, so the event register holds the
decoded event, malformed flag included. A conversion carries a request that passed, so it is
never malformed.

The input readies are registered. A stream's ready is raised for the next cycle when it will
have a free entry and credit after this cycle's takes and returns. The request stream needs a
request credit and an ack credit, and when the ack stream is also being opened, more than one
ack credit, so that a request and an ack taken in one cycle never share the last one. The
command port is ready while the command entry is free and the sweep has ended, and the
conversion port while the conversion entry is free. The output unit converts only into a free
entry.

Limits
~~~~~~

The limit RAM is read in i+1 by every event but a command whose instrument is in range,
although only requests use the row. A limit command writes its record into the RAM in its own i+1. The next event of
that instrument is issued two cycles later at the earliest and reads the row after the write
has landed, so the limit RAM needs no forwarding.

The product p * q is split into four 16 x 16 partial products, formed in i+1. In i+2 the two
outer products share one row, because they do not overlap, so three rows are reduced by one
carry-save stage and one 64-bit add. The collar bounds reference + collar and reference - collar
are formed from the row in the same cycle. In i+3 the unit compares q, p and the product with
the row and forms the three thresholds against which commit B compares: long_limit - q,
short_limit - q and credit_limit - n. A product of 2^48 or more fails NOTIONAL, which is checked
before CREDIT, so the credit threshold uses the low 48 bits of the product. The credit limit is
a register of this unit, loaded by its command in the command's i+3, which is where the
thresholds of later requests are formed.

State
~~~~~

The state RAM is read in i+1 by every event that works on a row: requests, acks, fills, kill
conversions and the position, reset and query commands, unless malformed. The row comes back in
i+2. Three older events can have committed a row of the same instrument that the read missed:
the one issued in i-2, whose commit B is in i+2, the one issued in i-3, in its write stage in
i+2, and the one issued in i-4, whose write lands in i+1 while the RAM returns old data on a
same-address write. The event issued in i-1 never matches, because of the interlock. In i+2 the
unit compares the instrument with these three, and in i+3 the forward mux, ahead of every add,
takes the youngest match from the write register or one of its two older copies. The compares
use a copy of the committed instrument that only commits load, kept apart from the RAM write
address. That address drives every macro of the state RAM, and a plain second copy of it would
be merged back by synthesis. The sweep's rows need no forwarding, because the last of them is
written before the first event can be issued.

Commit A in i+3 works out everything that commit B might need from the forwarded row: the
exposure sum P + O of a bid or O - P of an ask, the self-cross compares against the other
side's live and flight prices, O + q, the quantity in flight O - L, the differences of L and O
less the fill with their borrow, and the position plus the fill. Commit B in i+4 only compares
the exposure with the threshold from the limits, compares G with the credit threshold and the
token count with one token, picks the first failing reason, selects the new side from the
prepared sums and saturates the position. An event of the same instrument issued two cycles
later reaches commit A in the cycle after this commit B and takes the new row from the write
register, which is the commit loop of two cycles.

Commit B also picks the quantities that the update releases at the prices before it: the live
quantity released at Lp and the quantity in flight released at Fp. An accepted ack of a replace
releases the old live quantity and keeps the new order's term, an accepted ack of a new releases
nothing, and a fill takes from the live quantity first and from the quantity in flight after
it. A passing new or replace gives its notional to the open notional and takes a token.

Open notional
~~~~~~~~~~~~~

G is one 60-bit register updated in every cycle by commit B. Its two possible next values, G
less the release that is due and G plus the request's notional less the release, are added in
parallel and selected by the pass, so the loop holds one add and a mux. The release of an
event passes a registered multiplier after commit B: operands in i+5, four 16 x 16 partial
products for each of the two products in i+6, the products in i+7 and their sum in i+8, then
one more register. It is subtracted in G's update of i+9, so a request issued in i+6 or later,
whose commit B is in i+10 or later, sees it, and one issued earlier does not. The flight
quantity has 33 bits, and its top bit adds the price at 2^32.

Rate bucket
~~~~~~~~~~~

The token count is a register updated in every cycle by commit B, so it runs 4 cycles behind
the issue-cycle recurrence of the interface specification. The count plus the refill, with and
without a token taken, is added in parallel with the compares that decide whether the sum would
pass the burst. Those compare against limits (the burst less the refill, and that plus one
token) that are prepared in a register whenever the refill or the burst changes, so the clamp
sits beside the add and not behind it. A tokens command loads the count directly.

Output and credits
~~~~~~~~~~~~~~~~~~

Each output has a FIFO of exactly its stream's credits (``request_depth``, ``request_depth`` +
``ack_depth`` and ``fill_depth``) and a port register. A FIFO of more than 4,096 bits would hold
its entries in the RAM wrapper behind two head registers. The storage is rounded up to a power
of two, so the pointers wrap by themselves. The FIFO and its port register together never hold
more entries than their credits, which covers the case in which a kill holds a new or replace at
the request head with the port register empty.

The outcome in i+5 is sorted into its FIFO. A passed request is written as received, an ack or
fill as received, and a reject is built from the slot, instrument and side of the outcome with
status 2 and the reason in bits 7:0. Each port register is loaded from its FIFO head when it is
empty or its beat leaves in the same cycle.

Credits go back to the intake in the cycle the entry leaves: the request credit when a request
leaves the port, when a reject of a request is written or when a request is converted (up to
three a cycle), the ack credit when an ack or reject leaves the ack port or a request leaves the
request port (up to two), and the fill credit when a fill leaves.

Kill conversion
~~~~~~~~~~~~~~~

The top registers the OR of ``kill_i`` and the kill register once, and that flop feeds commit B
and the request FIFO head. While it is high, a new or replace at the head is removed and sent to
the intake's conversion entry if that entry is free, and a cancel at the head is loaded as
usual. A new or replace is never loaded into the port register under kill, and the head is never
converted and loaded in one cycle. The conversion re-enters the pipeline as an event of its own,
and commit B turns it into a reject with reason KILL that makes the update of a reject (other),
so its quantity and notional are released through the normal path. Its reject uses the ack
credit that the request took at its handshake, and it returns no request credit a second time.

Gate configuration
~~~~~~~~~~~~~~~~~~

The AXI4-Lite slave handles one write and one read at a time, as the builder's does. It raises
``awready`` and ``wready`` one cycle after it sees both valids and registers the address and data
in that cycle, so a write is decoded from flops. A command write that names an instrument in
range after the sweep loads a command register, which is offered to the intake's command entry
from the next cycle, and its write response follows in the cycle after the intake takes it. Any
other write, a refused command included, is answered in the next cycle. No write is taken while
a command or a response waits, so the staging registers cannot change under a waiting command,
and the limit record of a limit command is read from them directly rather than copied. The
values of accepted commands (the queried instrument, CREDIT_LO, REFILL and BURST) are kept only
for read-back, because the values in use live in the limits and state units.

A read registers its address at the handshake together with samples of the live inputs
(initialization done, kill_seen, G and the token count), and registers its data one cycle later,
which gives the wide read multiplexer a cycle of its own. A read of OPEN_NOTIONAL_LO latches the
high word of the same sample. The query result arrives from the state unit in the query's i+5
and is held as one row register, which the multiplexer slices into words. The 22 counters take
the event pulses that the state unit registers in i+5, and UNMATCHED adds the unmatched quantity
instead of one. A counter clear wins over the pulses of its cycle.

The query done bit is cleared by an accepted query write and set by any query result, so a
result that is still on its way when a second query is written sets the bit again. The interface
specification asks software to wait for the bit before the next query for that reason.

Gate verification plan
~~~~~~~~~~~~~~~~~~~~~~

The gate is verified at its ports against one transaction-level reference model
(``dv/risk/model``), written from the interface specification without the RTL. The model keeps
the limit rows, the state rows, G with its release delay, the bucket and the request output
stage. It takes the handshake cycles that the testbench's monitors record, applies the
processing order of the interface specification to them, and predicts every pass, reject,
reason, output beat, read-back and counter. The testbench (``dv/risk/tb``) drives the three
input streams with bus-functional models, and an order-entry model answers forwarded requests
after random delays with random statuses and partial fills, fills before acks included, while
keeping each side's reports in exchange order. The three output sinks apply random
back-pressure. Every output beat is compared bit for bit, and the output valids are compared
cycle by cycle with the model's output stage.

The top-level list (``make test-risk``) holds directed tests for every check and reason, the
state table, the commands and registers, the kill, resets in mid-traffic and in the first cycle
after a reset, the review cases, and the targets, and random tests spread over all instruments,
on one instrument, and mixed. One test starts the gate from random flop values. A second build
of the testbench at 40 instruments and depths of 4 (define ``TMQ_RISK_SMALL``) reaches the cases
of an instrument at or above the count and keeps the FIFOs and credits full, and the tests that
need it carry the option ``small`` in the list. A chain bench
runs the quote engine, the gate and the engine's order-entry model together.

Concurrent assertions in every unit check the handshakes, the entry order of the intake, the
forward select, the side invariants of every row written, the release and credit ranges and the
FIFO fill. A checker bound to the ports (``dv/risk/tb/tmq_risk_props.sv``) states the
properties that the proofs also state: no bid new or replace leaves the request port when the
position plus the open buy quantity after it exceeds the long limit, and likewise for asks and
the short limit; every request gets exactly one answer; at most one request per side is in
flight through the gate; and no output FIFO overflows.

Five SymbiYosys harnesses in ``formal/risk`` prove these properties, and the order in which
the intake issues events, on the gate at 2 instruments and FIFO depths of 2, set through the
configuration struct. Every proof is a k-induction, so it holds at any depth. The depth in the
table below is that of the induction and of its base case from reset. The harnesses cut the
configuration unit's command and kill outputs and drive commands straight into the intake. They
leave free the values that can only refuse a request: the open notional, the rate bucket and,
in all but the exposure harness, the stateless check results. Each harness also asserts the
invariants that make its induction close, which tie its own bookkeeping to the gate's
registers: every credit is held by exactly one entry between the intake and the output ports
(``tmq_risk_formal_credit.sv``, shared by three harnesses), the pending intake entries keep a
strict order, the FIFO pointers agree with the counts, and each slot's request and ack sit in
exactly one place. The wrapper ``tmq_risk_formal_dut.sv`` brings these registers out to the
harnesses.

.. list-table::
   :header-rows: 1
   :widths: 12 50 8 30

   * - Harness
     - Property
     - Depth
     - Further cuts and limits
   * - order
     - The intake issues every record it takes once, in handshake order (in one cycle: kill
       conversion, ack, fill, command, request), decoded as the interface specification gives,
       and never issues two events of one instrument in consecutive cycles
     - 4
     - Output unit cut, so conversions and returned credits are free; command limit records
       zero, copied values below 16
   * - exposure
     - No bid new or replace passes when the position plus the open buys and its quantity pass
       the long limit, and no ask when the open sells and its quantity less the position pass
       the short limit. Checked at the decision against a shadow of every row and limit record,
       updated in issue order with the update table of the interface specification from the
       events that the intake decoded; the gate's rows must equal the shadow's. The order
       harness ties those events to the handshakes, and the FIFO harness carries the decision
       to the port.
     - 6
     - Multipliers and output unit cut, so conversions are free; prices and quantities below
       256, limits below 1,024, loaded positions within 511 of zero
   * - answer
     - Every forward or reject answers a request waiting on its slot, bit for bit, never both;
       every ack of order entry passes once and unchanged; requests are issued once and in
       order, and each has its outcome in its write stage
     - 6
     -
   * - flight
     - No second request of a slot leaves before order entry's ack of the first, whatever the
       source sends
     - 6
     - No instrument reset command, which clears a side in flight by design
   * - fifo
     - Each output FIFO stays within its depth, never underflows, and every beat is the next
       entry written
     - 4
     -

Each harness also has a ``cover`` task that shows its cases can happen, at the depths of 12
(order), 17 (exposure), 20 (answer and fifo) and 24 (flight), and every cover is reached by
step 16. The answer harness reaches a forwarded request, a reject and a kill conversion, and the
exposure harness reaches a bid and an ask passed exactly at their limits and a LONG and a SHORT
reject.

The times below were measured in two runs on the shared 8-core machine, under a load of about
7 to 15 from other work, with at most four of these tasks running at once. ``make formal`` as a
whole, which starts every proof of every block together, was not run for this measurement.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Harness
     - ``prove``
     - ``cover``
     - Result
   * - order
     - 185 to 261 s
     - 26 to 117 s
     - Passed (k-induction, depth 4), both covers by step 8
   * - exposure
     - 260 to 359 s
     - 115 to 240 s
     - Passed (k-induction, depth 6), four covers by step 13
   * - answer
     - 235 to 315 s
     - 84 to 210 s
     - Passed (k-induction, depth 6), four covers by step 14
   * - flight
     - 106 to 113 s
     - 116 to 121 s
     - Passed (k-induction, depth 6), three covers by step 16
   * - fifo
     - 33 to 40 s
     - 102 to 229 s
     - Passed (k-induction, depth 4), six covers by step 14

To check that the proofs can fail, each ``prove`` task was run against a copy of the RTL with
each mutant row planted whose fault breaks one of these properties at the proof size. None of
them passed. Every induction failed, and row 85 also fails the base case:

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Row
     - Fault
     - Harness
   * - 78
     - Every command other than a reset or a position load sets the position
     - exposure
   * - 79
     - Interlock on a different instrument
     - order
   * - 80, 91
     - Fill quantity added to the open quantity, or request quantity subtracted from it
     - exposure
   * - 85
     - State sweep never ends (a counterexample from reset at step 5)
     - exposure
   * - 87
     - Ack port register never raises valid
     - fifo, answer
   * - 88
     - Replace and new in flight swapped
     - exposure
   * - 89
     - Ack credit returned with the wrong sign when a request leaves
     - fifo
   * - 98, 100
     - Live or open quantity set to all ones by an accepted cancel or an unknown-order reject
     - exposure

Row 89 also fails a bounded check of the fifo harness from reset, at step 15, where the ack
credit count falls out of step with the entries that hold it. Row 77 (the limits unit's sweep
never ends) leaves every safety property true, because no port ever opens, and makes the
``cover`` tasks fail instead, which a run of the order harness's cover task shows. Row 83 (the
state sweep ends after its first index) changes nothing at 2 instruments, because the sweep's
row writes still reach both rows before the intake opens, so only the top-level tests see it.

The coverage run (``make coverage``) requires every bin of the gate's cover module
(``dv/risk/tb/tmq_risk_cover.sv``), one covergroup for each case of the test plan:

.. list-table::
   :header-rows: 1
   :widths: 28 32 40

   * - Case
     - Covergroup
     - Bins
   * - Every reason
     - ``cg_tmq_risk_decision``
     - A reject with each of the 13 reasons, and a pass of a new, a replace and a cancel
   * - Ack against flight
     - ``cg_tmq_risk_ack_flight``
     - An ack of each of the four statuses with the side's flight NONE, NEW, REPLACE and CANCEL
       (16 bins)
   * - Fill order
     - ``cg_tmq_risk_fill_order``
     - A fill before the ack of a new, and a fill of the old order while a replace is in
       flight
   * - Fill overflow
     - ``cg_tmq_risk_fill_overflow``
     - A fill beyond the open quantity, and a fill that saturates the position
   * - Interlock
     - ``cg_tmq_risk_interlock``
     - An event held for a cycle by the interlock
   * - Forwarding
     - ``cg_tmq_risk_forwarding``
     - A row forwarded from the event issued two, three and four cycles before
   * - Same-cycle handshakes
     - ``cg_tmq_risk_same_cycle``
     - A request with an ack or fill of its side, a command with a request, and a conversion
       with an input handshake
   * - Release delay
     - ``cg_tmq_risk_release_delay``
     - A request rejected for CREDIT that the releases still on their way would have let pass
   * - Kill on a stalled port
     - ``cg_tmq_risk_kill_port``
     - A kill while a beat is offered with ``req_ready_i`` low, a cancel at the head under
       kill, and a head waiting for a busy conversion entry
   * - Full FIFOs
     - ``cg_tmq_risk_fifo_full``
     - ``req_ready_o`` low for lack of request credit, and the ack FIFO full
   * - Commands
     - ``cg_tmq_risk_command``
     - A refused command, and a command waiting for a busy command entry
   * - Bucket
     - ``cg_tmq_risk_bucket``
     - The count clamped at the burst, and a refill, burst or tokens command
   * - Reset
     - ``cg_tmq_risk_reset``
     - A reset in mid-traffic, and an access in the first cycle after a reset

Thirty mutants of the gate are drawn over its five units (intake, limits, state, output and
configuration) and kept in the project's mutation table, each row run against the test that it
names. Two rows sit in the storage that an output FIFO uses above 4,096 bits, which no build of
the top-level testbench reaches, so a unit testbench of the FIFO (``tmq_risk_output_fifo_tb``)
runs it at both kinds of storage and catches them. Of the thirty, 26 are caught and 4 are
proved equivalent (rows 72, 76, 86 and 93, with the proofs named in their notes). Row 93 (a
fill decoded from all ones) is closed by a miter of both versions of the intake, each feeding
its own limits and state units, which passes by k-induction of depth 5 in 8 to 14 minutes.

Gate synthesis
~~~~~~~~~~~~~~

``make synth-risk`` synthesizes the full-size gate at the slow corner against the 1,739 ps clock,
with the same script, libraries and constraints as the engine and the builder. The figures below
are those of its last run.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Cells
     - 65,351, of which 13,417 registers
   * - Area
     - 29,394 um2 with the 72 RAM macros (``fakeregfile_128x64``, 32 for the limit rows and 40
       for the state rows), which take 19,814 um2 of it
   * - Worst slack before repair
     - +220.2 ps, on the write address register of the state RAM into its 40 macros
   * - Layout estimate
     - 919 ps, on the partial products of the release multipliers

The worst path into each unit before repair is +226.3 ps for the limits (the limit RAM's write
address into its 32 macros), +612.2 ps for the intake (``req_ready_i`` through the credit return
into the request ready), +733.1 ps for the output and +829.2 ps for the configuration. The
state unit's forwarding compare used to share the write address register with the macros and
missed the clock by 375 ps before repair, so it now compares against a copy of the committed
instrument that only commits load.

Order-entry engine
------------------

The order-entry engine is built from eight units around two paths. On the way out, a request
passes the orders unit's read-modify-write pipeline, its message enters the send queue of its
session, and the transmit unit frames it. On the way in, the receive unit parses each frame into
the session's receive ring, the session unit runs TCP, the decoder frames the exchange's
messages, and their answers pass the same orders pipeline on their way to the ack and fill
ports.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Job and storage
   * - ``tmq_oe_orders``
     - Request and verdict intake, instrument and order tables in register-file RAMs, one event a
       cycle with whole-row forwarding, held answers, the loss sweep, the report FIFO
   * - ``tmq_oe_sendq``
     - Message descriptors per session, verdict state, running byte and checksum prefixes,
       flushes
   * - ``tmq_oe_tx``
     - Segment choice, headers and checksums, payload, speculative commit and abort,
       retransmission staging
   * - ``tmq_oe_buffers``
     - Transmit rings of all sessions in one 2,048 x 64 RAM, receive rings in four banks of
       512 x 64
   * - ``tmq_oe_rx``
     - Parsing at one beat a cycle, the TCP option list, checks and drops, trimming, word
       assembly
   * - ``tmq_oe_decode``
     - Message framing from committed bytes, answers, the software receive FIFO
   * - ``tmq_oe_session``
     - TCP state of each session, sequence variables, timers, the session end
   * - ``tmq_oe_config``
     - AXI4-Lite registers, commands, counters, interrupt

Synthesis of the whole block at the slow corner (``make synth-oe``) gives 207,536 cells, 40,284
of them registers, and 48,715 um2 with the RAM macros. Its layout estimate is 1,435 ps against
the 1,739 ps period. Before repair, paths from the request port (``req_i``) into the sessions'
timers miss by up to 21.2 ps.

The top (``tmq_oe_top``) joins the eight units below and synchronizes the reset with
``tmq_reset_sync``. It gates the request and verdict readies and the ack, fill and transmit
valids with the synchronized reset, because at power-up with the reset already low there is no
clock edge to clear the port flops in simulation.

Order-entry configuration
~~~~~~~~~~~~~~~~~~~~~~~~~

The configuration unit (``tmq_oe_config``) holds the engine's registers, checks every write that
can be refused, and passes accepted commands, instrument writes and software SENDs to the units
that carry them out. Its 33 event counters sit in a submodule (``tmq_oe_config_counters``).
Every register resets to 0, so after reset the verdict port and speculation are off and the tick
divider is 0, which stops the timer tick.

A write is taken one cycle after its address and data are both valid, and it is checked in that
cycle against the inputs of that cycle. Its response follows in the next cycle, except for
INSTR_WRITE, whose response waits for the orders unit's outcome. The port takes the next write
only after the response has been accepted, so the staging registers and the software message
buffer hold still while an instrument write or a SEND is outstanding. A read samples its live
inputs (STATUS, IRQ_STATUS, the software receive head and the session status) in the address
handshake cycle and returns the data two cycles later, with the full read multiplexer in the
cycle between.

.. list-table:: Configuration unit ports besides the AXI4-Lite slave
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Function
   * - ``global_cfg_o``
     - out
     - Global settings (``global_cfg_t``), straight from the registers
   * - ``session_cfg_o``
     - out
     - Settings of each session (``session_cfg_t``), 0 for a session beyond the count
   * - ``init_done_i``
     - in
     - The reset sweep has ended
   * - ``verdict_wait_i``
     - in
     - A request waits for its verdict, or one is taken in this cycle with the port enabled
   * - ``command_valid_o``, ``command_session_o``, ``command_o``
     - out
     - One-cycle session command (``command_e``), already checked against the state
   * - ``session_status_i``
     - in
     - Status of each session (``session_status_t``), with a one-cycle ``alert``
   * - ``instrument_valid_o``, ``instrument_ready_i``, ``instrument_o``
     - out, in, out
     - Instrument write (``instrument_write_t``), held until ready
   * - ``instrument_done_i``, ``instrument_refused_i``
     - in
     - One-cycle outcome of the taken instrument write, in or after its handshake cycle
   * - ``unmatched_i``
     - in
     - An unmatched answer (``unmatched_t``), latched for software
   * - ``sw_send_valid_o``, ``sw_send_ready_i``, ``sw_send_session_o``, ``sw_send_length_o``
     - out, in, out, out
     - Software SEND, held until ready
   * - ``sw_message_o``
     - out
     - The message buffer as eight 64-bit words in stream order
   * - ``sw_send_done_i``
     - in
     - The SEND's message was committed, or dropped at loss of its session
   * - ``sw_rx_valid_i``, ``sw_rx_session_i``, ``sw_rx_length_i``, ``sw_rx_data_i``
     - in
     - Head of the decoder's software receive FIFO, one 32-bit word at a time
   * - ``sw_rx_pop_o``
     - out
     - Removes the head word, one cycle after a SW_RX_DATA read that found a message
   * - ``count_step_i``
     - in
     - Amount to add to each counter in this cycle, 16 bits each
   * - ``irq_o``
     - out
     - Interrupt, a level

A session command is issued in the cycle that its write is checked, and the session unit must
take it in that cycle. No segment can then change the session's state between the check and
the command. The session unit decides the order of a command and a segment that arrive in the
same cycle.

``verdict_wait_i`` must also be high in the cycle that a request is taken with the verdict port
enabled. Otherwise a write that turns the port off in that cycle would pass its check and leave
the new request waiting for a verdict that never comes.

The counters add their steps one cycle late, because the steps are registered before the
32-bit adders. A counter clear therefore drops the steps of the write's own cycle and the cycle
before it. Every interrupt cause except the software receive level is sticky. The verdict
mismatch and protocol error causes are raised by nonzero steps of their counters, and a cause
that is raised in the cycle of its clear stays set.

The unit testbench (``tmq_oe_config_tb``, run by ``make unit``) drives the unit directly with
models of the neighbouring units. It checks the reset values, every refusal of the register
table, the command table in seven states, instrument writes with both outcomes, software sends
and receives, the interrupt causes and the counters, with 205 checks. Lint (``make lint-oe``)
covers the unit and its testbench. The unit has not yet been synthesized or timed on its own.

Order-entry rings
~~~~~~~~~~~~~~~~~

The buffers unit (``tmq_oe_buffers``) holds every session's transmit ring and receive ring as
64-bit words without a write mask. The transmit rings of all sessions share one RAM of
``sessions`` x ``tx_ring_bytes`` / 8 words behind the RAM wrapper. Word ``a`` of session ``s``
sits at ``s`` x ring words + ``a``, so a ring size must be a power of two and the session
number only selects the upper address bits. At the default size this RAM is 2,048 x 64 bits,
which the wrapper builds from 16 ``fakeregfile_128x64`` macros.

The receive rings are split into four banks by the low two bits of the word address, each bank
a RAM of ``sessions`` x ``rx_ring_bytes`` / 32 words behind the wrapper (512 x 64 bits and four
macros at the default size, 16 macros in all as for the transmit ring). A receive read returns
the three words from its address on (``RX_READ_WORDS``, the longest answer), in address order
and wrapping inside the session's ring. The banks below the first word's bank read one row
further on, and the unit rotates the bank outputs by the registered low address bits.

Each port has exactly one user. Read data is valid in the cycle after the read. A read of the
word that is written in the same cycle returns the old word, and the unit has no bypass for it.
The decoder never needs one, because it uses a receive word only when the committed count
covered it in the cycle before the read, and the count never covers a word before the cycle of
its write. The transmit unit must not read a ring word in the cycle it writes that word.

.. list-table:: Buffers unit ports
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Function
   * - ``tx_write_i``, ``tx_write_session_i``, ``tx_write_address_i``, ``tx_write_data_i``
     - in
     - Transmit ring write from the transmit unit, word address within the session's ring
   * - ``tx_read_i``, ``tx_read_session_i``, ``tx_read_address_i``
     - in
     - Transmit ring read from the transmit unit
   * - ``tx_read_data_o``
     - out
     - Word of the transmit read, one cycle after it
   * - ``rx_write_i``, ``rx_write_session_i``, ``rx_write_address_i``, ``rx_write_data_i``
     - in
     - Receive ring write from the receive unit
   * - ``rx_read_i``, ``rx_read_session_i``, ``rx_read_address_i``
     - in
     - Receive ring read from the decoder
   * - ``rx_read_data_o``
     - out
     - The three words of the receive read from its address on, one cycle after it

Order-entry decoder
~~~~~~~~~~~~~~~~~~~

The decoder (``tmq_oe_decode``) reads each session's committed receive bytes out of its ring,
frames the exchange's messages by their length field and hands each one on whole. Answers and
executions go to the orders unit as ``answer_t`` records, a heartbeat becomes a one-cycle pulse
for its session, and every other type goes to the software receive FIFO
(``tmq_oe_decode_fifo``). Because every message starts on a word of the stream, the decoder
works on whole words and ignores the part of the committed count below a word.

A word passes through three stages:

.. list-table:: Decoder stages
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - Pick
     - Finds the sessions whose committed count is ahead of their read pointer and that are not
       waiting for room, and picks one. The read address is registered here, so the ring
       macros see it straight from a flop, along with how many of the three words from it on
       are committed.
   * - Read
     - The ring banks read the word and the two after it.
   * - Decode
     - Checks the word against the session's decode pointer, decodes a header's length and
       type straight from the RAM output, and then accepts the word, replays it or stops the
       session. An accepted answer is loaded into the answer register whole.

The pick stage serves the sessions round robin. Once it picks a session, it stays on it for up
to four words, because a header's length reaches the pick stage three cycles after the header
was picked. An answer of any length is taken in the cycle its header reaches the decode stage,
from the words of the header's own read, and only when all its words were committed in the
pick cycle. The words after the header that the pick stage has already read are then discarded
as they arrive, a pick in that cycle of one of them is dropped, and the read pointer moves past
the answer if it was behind. A software message longer than one word is taken only when all of
its words are committed and the FIFO has room for all of them. The decoder then locks onto
that session until the message's last word, and the pick stage reads the rest of the message
back to back. While the lock is held, another session's message is taken only if it leaves
whole in that cycle (an answer or a heartbeat).

The pick stage reads ahead of the decode stage, so a word can reach the decode stage when it
cannot be taken. Such a word is replayed: its session's read pointer goes back to the word, the
words read after it are discarded as they arrive, and the session is left out of the pick stage
until the cause has cleared (the rest of the message committed, FIFO room, or the answer
register free). Nothing is dropped. While the orders unit or software does not take its words,
the session's consumed count stays put and its window closes.

.. list-table:: Decoder ports
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Function
   * - ``start_i``
     - in
     - One cycle per session at a new connection. Zeroes the session's pointers, its consumed
       count and its stop, and drops a software message of the session that is half written.
       The committed count must be the new connection's from the next cycle.
   * - ``committed_i``
     - in
     - Bytes committed to each session's receive ring since its connection started, 32 bits
   * - ``consumed_o``
     - out
     - Bytes of whole messages decoded per session, always a multiple of 8. The window is the
       ring size minus the committed count plus this count.
   * - ``heartbeat_o``
     - out
     - One-cycle pulse per received HEARTBEAT, per session
   * - ``protocol_error_o``
     - out
     - One-cycle pulse per session at a protocol error
   * - ``error_o``
     - out
     - Session, type and length of the last bad header (``decode_error_t``), valid from the
       pulse on
   * - ``ring_read_o``, ``ring_session_o``, ``ring_address_o``
     - out
     - Receive ring read, straight from flops
   * - ``ring_data_i``
     - in
     - Word of the ring read, one cycle after it
   * - ``answer_valid_o``, ``answer_ready_i``, ``answer_o``
     - out, in, out
     - Answer to the orders unit (``answer_t``), held until ready
   * - ``sw_valid_o``, ``sw_session_o``, ``sw_length_o``
     - out
     - A whole software message is at the FIFO head, with its session and length in bytes
   * - ``sw_data_o``
     - out
     - Next 32-bit word of the head message, in stream order
   * - ``sw_pop_i``
     - in
     - Removes ``sw_data_o``. Allowed in any cycle with ``sw_valid_o`` high.

A header is a protocol error when its length is below 8, not a multiple of 8, above 64, or
differs from the table for a known inbound type (HEARTBEAT and 0x11 to 0x15). Outbound types
received from the exchange are software messages. At an error the decoder pulses
``protocol_error_o``, latches the header in ``error_o`` and stops reading the session until
its next ``start_i``. The consumed count then ends at the message before the bad header. The
zero bytes of the answer layouts are not checked.

Each ``answer_t`` carries the session, the type and the token of bytes 4 to 7. The other
fields are those of its type and zero otherwise: ``reason`` (byte 3) for REJECTED,
``new_token`` for REPLACED, and ``quantity``, ``price`` and ``leaves`` for EXECUTED.

The software FIFO holds ``software_depth`` 64-bit words, through the RAM wrapper (in flops at
the default 64 words). A message is written only once the FIFO has room for the whole of it,
and it reaches the head only after its last word is written. The head word pair sits in two
registers in front of the RAM, which are refilled as software pops, so ``sw_valid_o`` stays high
from the first 32-bit word of a message to its last one. Messages of different sessions leave
in the order they were decoded.

Cycle 0 below is the first cycle in which ``committed_i`` covers the message's last word, with
the decoder idle and the answer register free. The decode stage works on the RAM output without
a register in front of it, which saves a cycle against the 12-cycle target from a segment's
last beat to its first ack or fill beat.

.. list-table:: Decoder latency
   :header-rows: 1
   :widths: 50 50

   * - Message
     - ``answer_valid_o`` high in cycle
   * - ACCEPTED, CANCELED, REJECTED, REPLACED, EXECUTED
     - 3

Every word of another session that the pick stage reads first adds one cycle. A heartbeat
pulses in cycle 3, and a one-word software message reaches the FIFO head in cycle 6.

The other units take 9 cycles of the path from a segment's last beat to its first ack or fill
beat, the same for every answer kind, so every answer takes 12.

.. list-table:: Segment to answer path, cycle 0 being the segment's last beat
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - Receive unit's segment summary
     - 2
   * - Committed count covers the segment (cycle 0 of the decoder)
     - 4
   * - ``answer_valid_o`` high and taken by the orders unit
     - 7
   * - Ack or fill valid at the port
     - 12

The unit testbench (``tmq_oe_decode_tb``, run by ``make unit``) runs the decoder and the rings
together. A behavioural writer fills the receive rings of all four sessions with streams of
every message kind and commits them in random steps, often inside a word or a message, under
random back-pressure on the answer port and on software pops. It checks every answer field,
every software word, the heartbeat and consumed counts, each of 13 bad headers, connection
restarts and resets in mid-stream, the latency of each answer kind, and the transmit ring with
reads that meet a write to the same word. With committed answers waiting on all sessions it
measured 1.09 to 1.11 words a cycle over seeds 1 to 3, above one because an answer's later
words are not decoded one by one. It passes in the simulator and under Verilator, and
``make lint-oe`` covers both units and the testbench. The two units pass the elaboration check
for latches, loops and undriven nets on their own. They have not been synthesized or timed.

Order-entry send queues
~~~~~~~~~~~~~~~~~~~~~~~

The send queue unit (``tmq_oe_sendq``) holds one queue of ``queue_depth`` message descriptors
per session, in the order the messages were queued. Each entry keeps its control state in flops:
whether it holds a message or a removed one, the kind, side, flight token, verdict state and
verdict sequence number, its length in words, and the checksum sum of its bytes. The fields of an
order message that only the payload needs (security id or live token, price and quantity) sit in
one RAM of ``sessions`` x ``queue_depth`` rows of 96 bits behind the RAM wrapper, written by the
orders unit's push and read by the word stream. Software messages are read from the configuration
unit's buffer, which holds still until the message has been committed or dropped, and a
heartbeat is a constant word. The batch query (``tmq_oe_sendq_query``) and the word stream
(``tmq_oe_sendq_stream``) are submodules.

Normal operation
^^^^^^^^^^^^^^^^

A message enters at the tail of its session's queue from one of three sources: the orders unit
(no ready, since it reserves entries against ``free_o``), configuration's SEND (valid and ready)
and the session unit's heartbeat request (valid and ready). A queue takes one message a cycle,
orders first, then software, then heartbeats. Two entries of every queue are kept back from
``free_o``, one for the software message and one for a heartbeat, so the orders unit never sees
them. A heartbeat request for a session that already holds a heartbeat is taken and dropped.

A verdict broadcast is compared with the sequence number of every entry that waits for one, and
a verdict that arrives in the cycle of its own push is taken by the push. An order message whose
verdict is a reject is removed in the next cycle unless it is in a frame on the wire, in which
case it is removed after the frame's abort. A removed entry stays in place as a gap until its
removal event has been taken and the head has passed it, so the queue never moves entries.

A message becomes firm when its verdict is a pass and every entry ahead of it is firm or removed.
A walk pointer per session passes one entry a cycle: it stops at a message that waits for its
verdict or is marked for a flush, and at a removed entry whose event has not yet been taken.

Prefixes
^^^^^^^^

Each session keeps a running byte count and a running checksum sum over its firm messages, and
the walk writes the values after each entry into that entry (``end_bytes``, ``end_sum``). A gap
takes the values of the entry before it. The base is the running value at the first unsent
entry. The firm bytes that a session can send are the running count minus the base, and a batch
that ends at entry k has the length and sum of entry k's values minus the base. The byte count
is 12 bits for 32 entries, enough for a full queue of 64-byte messages.

The checksum sum of a message is the plain binary sum of its 16-bit big-endian payload words (at
most 21 bits), computed in the cycle after the message enters from a registered copy of the
push. The running sums are plain binary sums of 26 bits, which cannot wrap within one queue, so
a difference of two prefixes is exact and is folded into a 16-bit ones'-complement sum (end-around
carry twice) only at the end of the query. The sum half of the walk runs one cycle behind the
byte half, so that a message's sum is always ready when the walk adds it.

A commit moves the base to the last committed entry's values and frees the committed entries. A
speculative message that commits before the walk has reached it moves the base by its own
length and sum, and the walk continues after it.

Transmit interface
^^^^^^^^^^^^^^^^^^

The transmit unit sees per session what can go now (``tx_status_o``, ``sendq_status_t``), asks
for a batch with a byte limit, and takes the payload words of the batch one a cycle.

.. list-table:: Send queue ports
   :header-rows: 1
   :widths: 32 12 56

   * - Port
     - Dir
     - Function
   * - ``push_valid_i``, ``push_session_i``, ``push_msg_i``
     - in
     - Order message from the orders unit (``msg_t``), at most one a cycle. ``token`` is the
       token in flight (the new token of a replace, the live token of a cancel) and
       ``old_token`` the live token of a replace.
   * - ``free_o``
     - out
     - Entries of each queue that the orders unit may still fill
   * - ``verdict_i``
     - in
     - Verdict broadcast (``verdict_event_t``), at most one a cycle
   * - ``removal_valid_o``, ``removal_ready_i``, ``removal_o``
     - out, in, out
     - Removed order message (``removal_t``) with the answer for it: none after a reject
       verdict, SESSION_DOWN after orders-off, SESSION_LOST after loss
   * - ``cancel_session_i``, ``cancel_token_i``, ``cancel_queued_o``
     - in, in, out
     - Lookup of an unsent CANCEL: the session's queue holds a CANCEL with the token, queued or
       removed with its event not yet taken. Combinational.
   * - ``sw_send_valid_i``, ``sw_send_ready_o``, ``sw_send_session_i``, ``sw_send_length_i``
     - in, out, in, in
     - Software message from configuration
   * - ``sw_message_i``
     - in
     - Configuration's software message buffer, eight 64-bit words
   * - ``sw_send_done_o``, ``sw_send_dropped_o``
     - out
     - One cycle after the software message was committed, or dropped by a loss flush
       (``sw_send_dropped_o`` set)
   * - ``heartbeat_valid_i``, ``heartbeat_ready_o``, ``heartbeat_session_i``
     - in, out, in
     - Heartbeat request from the session unit
   * - ``orders_off_i``, ``loss_i``
     - in
     - One-cycle flush pulse per session
   * - ``flush_done_o``
     - out
     - One-cycle pulse per session when its flush has ended
   * - ``tx_status_o``
     - out
     - Per session: firm bytes from the first unsent message, the length of the message at
       the head (``head_bytes``, 0 while a removed entry is there), speculation offered with the
       message's length, and ``abort_request``. The session unit takes it too.
   * - ``tx_query_i``
     - in
     - Batch query (``sendq_query_t``): session, byte limit, and whether it is speculative
   * - ``tx_answer_o``
     - out
     - Entries and bytes of the batch, one cycle after the query
   * - ``tx_sum_o``
     - out
     - Ones'-complement sum of the batch's payload, three cycles after the query
   * - ``tx_frame_verdict_o``
     - out
     - Verdict of the open frame's last message, including a verdict broadcast in this cycle
   * - ``tx_frame_unknown_o``
     - out
     - The open frame is speculative and its message's verdict was still unknown after the
       verdict broadcast of the query cycle
   * - ``tx_word_valid_o``, ``tx_word_ready_i``, ``tx_word_o``, ``tx_word_last_o``
     - out, in, out, out
     - Payload words of the open frame in order, little-endian as in the message table
   * - ``tx_commit_i``, ``tx_abort_i``
     - in
     - End of the open frame

A query may be made only while no frame is open. A firm query answers the longest run of firm
messages from the first unsent one whose length is within the limit. A speculative query answers
the message that ``tx_status_o`` offers for speculation, which is offered only while the
session has no firm bytes, speculation has not been refused to the message by a late abort, and
no flush is pending. An answer with bytes opens the frame: its entries are locked from the
query's edge on, so neither a reject verdict, a flush nor the head can move them. The entry
count of the answer includes gaps and is for information only. An answer with no bytes opens
nothing.

The first payload word is offered three cycles after the answer, and then one word a cycle
while ``tx_word_ready_i`` is high. The frame ends with ``tx_commit_i`` or ``tx_abort_i``, once
its last word has been taken. A commit frees the frame's entries and, one cycle later, ends a
software message in it. An abort leaves every entry queued. A speculative message whose frame
is aborted is not offered for speculation again until its verdict is known, and it is removed
after the abort if its verdict was a reject. A speculative frame may commit only when
``tx_frame_verdict_o`` shows a pass.

Flush
^^^^^

An orders-off pulse marks every queued order message of the session, and a loss pulse marks
every queued message. A message whose verdict is already a reject is not marked, since it leaves
with no answer. A push in the cycle of the pulse is marked with the others. While any message of
a session is marked, ``abort_request`` is high and the session offers nothing, and the transmit
unit must end an open frame of the session with abort. The marked messages are removed in the
first cycle with no frame of the session open and no query for it. Every removed order message
sends one removal event with SESSION_DOWN or SESSION_LOST and its verdict state as known in the
cycle before the event is offered, heartbeats and software messages are dropped at a loss, and a dropped
software message pulses ``sw_send_done_o`` with ``sw_send_dropped_o``. The walk then starts
again from the head, since the removed messages leave gaps in the prefixes.

``flush_done_o`` pulses once every marked message has gone and its event has been taken, and
after a loss once the queue is empty, so the orders unit can start its sweep. A frame whose last
beat was already offered for commit when the pulse came still commits, and its messages leave
with no removal event.

Timing
^^^^^^

A message pushed in cycle 0 can be offered for speculation in cycle 1. A firm message shows in
the firm bytes in cycle 2, its sum is part of the prefixes in cycle 3, and a query in cycle 2
or later includes it. The query's first cycle compares every entry's prefix of the session with
the limit and picks the last that fits. The second subtracts the base sum, and the third folds
the carries. The removal event leaves one cycle after the entry was removed or after the
previous event was taken, one a cycle, and holds still until it is taken. A verdict that
arrives while the event waits is left to the orders unit, which takes every verdict itself. These steps were split across cycles for the 1,739 ps
period, with at most one adder of 26 bits or less in each, but none of them has been timed.

Verification
^^^^^^^^^^^^

The unit testbench (``tmq_oe_sendq_tb``, run by ``make unit``) drives the unit at the default
sizes with a behavioural transmit side that queries with random limits, takes the words under
random back-pressure, and commits or aborts. A reference model written from the rules above
checks every answer, word, last flag and checksum sum, the firm bytes, the head message's
length and speculation offers,
the unknown-verdict flag of each speculative frame, every removal event with its answer and
the verdict it was offered with, the unsent-cancel lookup in every cycle, the flush pulses, and
the software message's end. Once a session has been quiet for ``3 x queue_depth + 16`` cycles, answers must be the
longest batch. Its phases are firm messages only, verdicts with rejects, speculation with late
verdicts, full queues, orders-off and loss under traffic, everything at once with back-pressure
on the removal events, and reset in mid-traffic with a push in the first cycle after reset.
The unit passes the lint targets and the elaboration check for latches, loops and undriven nets
on its own. It has not been synthesized or timed.

Protocol models
~~~~~~~~~~~~~~~

The engine's TCP ordering and replay rules are checked in two Murphi models in ``model/``,
written before the session, transmit, buffer and receive RTL. ``make model`` runs both outside
CI. It installs rumur from the distribution's packages when ``rumur`` is missing, generates each
checker into ``build/model``, compiles it with ``cc -O2 -mcx16 -pthread``, and runs it on two
threads under a 300 s limit. A model passes only when its checker exits 0 within the limit and
its summary says that no error was found. An error, a failed invariant, a deadlock, a non-zero
exit or a run cut off by the limit fails the target. Deadlock means a state with no rule
enabled, and each model has an explicit rule for its final state.

The messages model (``tmq_oe_messages.m``) holds the block's TCP client and the exchange's TCP
as two end points over a network bag, with one session. The client connects, retries its SYN,
sends speculative and firm new data of whole messages, commits or aborts at the last beat,
resends go-back-N from snd_una, sends zero-length persist probes at snd_una - 1, owes window
updates, closes with a FIN from either side, and ends with an RST at its retry limit or its
FIN_WAIT_2 timer. Its messages are one word and two words long, in that order. The client counts
the exchange's window as closed while it holds no whole word, or while nothing is outstanding
and the window is smaller than the first message that would go (the first firm message, or the
speculative one). Probes go while the window is closed and data waits. A timeout of the client
with its window closed and an answer of the exchange since the previous timeout is not a retry.
The exchange is a standard TCP server with go-back-N, a two-word receive buffer that its
application empties in one read, and standard one-word probes. Every segment that a state does
not expect is either given the block's standard handling (an ACK for an unacceptable segment, a
SYN on a synchronized session or an ACK beyond snd_max, an RST from CLOSED) or is an explicit
error rule.

.. list-table:: Model sizes
   :header-rows: 1
   :widths: 30 35 35

   * - Parameter
     - Messages model
     - Transmit model
   * - Sessions
     - 1
     - 1
   * - Client messages
     - 2, of one and two words
     - 3, of one, one and two words
   * - Exchange messages
     - 1 word
     - none (ACKs only)
   * - Sequence space
     - SYN, 3 words and FIN, counted in words
     - 4 words of 2 bytes each, so that an ACK can end mid-word
   * - Segment size
     - 2 words
     - 2 words
   * - Network bag
     - 2 segments, any order, 1 loss per run
     - none, the peer's ACKs are inputs
   * - Windows and rings
     - exchange window 0 to 2 words, client receive ring 1 word
     - peer window 0 to 4 bytes, transmit ring 2 words
   * - Retries
     - 1 before the RST
     - not modelled

The messages model checks that the exchange receives exactly the committed messages, in order,
and never an aborted one. It checks that the exchange never acknowledges beyond the client's
snd_max, that snd_una <= snd_nxt <= snd_max, and that a graceful close on both sides leaves both
streams delivered whole with every request settled. Every word that either side takes is
compared with the sender's committed stream, so the client's receive side is checked in the same
way. When messages wait with nothing outstanding, nothing in flight and nothing unread at the
exchange, no ACK can open the window. The model checks that the next message can then go at
once or that probes can go.

The transmit model (``tmq_oe_transmit.m``) runs one rule per clock cycle. Its inputs are the MAC's
ready and at most one of a verdict, a request, ORDERS_OFF, a retransmission timeout, a persist
expiry or an ACK with any number from snd_una up and any window. At each frame boundary it applies
a pending move back of snd_nxt and picks the segment in the order pure ACK, retransmission, new
data, probe. New data is a firm batch of as many whole messages as fit, or the head message alone
and speculative while its verdict is unknown. The window counts as closed by the same rule as in
the messages model. A persist expiry can come while the window is closed and data waits. It owes a
probe, and so does a timeout with the window closed. An owed probe is dropped as soon as the window
is no longer closed. A frame then goes out beat by beat, two header beats and one beat per word. A
retransmission first reads its words from the ring into the staging buffer, one a cycle. New-data
words are written into the ring as their beats leave. The abort flag is fixed when the last beat is
first offered, and the commit or abort happens when that beat is taken. The model checks that every
retransmitted word equals the committed stream at its sequence number, and that no unacknowledged
ring word is overwritten. It also checks that (snd_una rounded down to its word) <= snd_nxt <=
snd_max, that a commit advances snd_max by exactly the segment's length, and that no flushed or
settled message is ever committed. A waiting message with nothing outstanding must go at the next
frame boundary or keep the persist timer running. From every state it also checks that all
committed data can still be acknowledged and that every request can still settle.

The two runs of ``make model`` gave these figures, each checker on two threads.

.. list-table:: Model results
   :header-rows: 1
   :widths: 30 25 25 20

   * - Model
     - States
     - Rules fired
     - Time
   * - ``tmq_oe_messages``
     - 3,953,736
     - 12,540,473
     - 79 s
   * - ``tmq_oe_transmit``
     - 494,800
     - 19,925,577
     - 105 s

Both models passed. The rules decided while writing them belong in the interface
specification. The transmit model found that the orders-off rule of the design review, applied
as written, fails when the last beat is already offered. A speculative NEW gets its pass
verdict before its last beat, so the last beat is offered without abort. The MAC holds ready low
on that beat, and ORDERS_OFF is written in that cycle. The abort flag can no longer change, so
the frame commits a message that the flush has already answered with SESSION_DOWN. The rule is
therefore that ORDERS_OFF aborts only a new-data frame whose last beat has not yet been offered.
A frame already offered without abort commits, and its messages are not flushed. The messages
model found that a session in FIN_WAIT_2 waits for good when the exchange's RST is lost, so
FIN_WAIT_2 has a timer that ends the session with an RST as lost. Each case is a directed test
of the block.

The messages model had to be cut down to finish within the limit, and these cases are left
out of it:

- A retransmission timeout while segments are still in flight. Timeouts fire only with the
  network empty, so spurious timeouts are not covered.
- More than one loss per run, and duplication by the network. Duplicates still come from
  retransmission. A step that sends on its own waits for a free place in the bag, and no segment
  is dropped for lack of room.
- The ABORT command and an RST from the exchange at an arbitrary time. RSTs come only from the
  retry limit, the FIN_WAIT_2 timer and a closed end point.
- A segment of more than one message. The two messages take three words against a two-word
  MSS, and batches are checked in the transmit model only.
- Partial reads by the exchange's application, which empties its receive buffer in one step.
- Requests arriving after the connection opens, and ORDERS_OFF. Both requests are queued at
  once, and orders-off is checked in the transmit model.
- The exchange's delayed ACK (it acknowledges at once), and the standard check on which
  segment last updated the window. The window is taken from every acceptable segment that
  acknowledges snd_una, which only adds behaviours.
- Reconnection, sequence wrap and old duplicates from an earlier connection. A SYN-ACK that
  does not acknowledge the SYN therefore cannot arise, and it is an error rule that never
  fires.
- Liveness. A check that committed data can always still be acknowledged made the run far
  longer than the limit, so only deadlock and the waiting-message check are made.

The transmit model leaves out the choice of RST, SYN, FIN and heartbeat frames, the retry limit,
more than one session, and the round robin between sessions. Each 8-byte word is modelled as two
bytes, which is enough for an ACK to end mid-word. The model also shows that a retransmission
leaves one idle cycle per word staged before its first beat, because the staging read precedes
the frame. The transmit target of at most one idle cycle between frames can therefore hold only
for new-data frames.

Order-entry transmit
~~~~~~~~~~~~~~~~~~~~

The transmit unit (``tmq_oe_tx``) picks one segment at each frame boundary, builds its
Ethernet, IPv4 and TCP headers and checksums, streams its payload from the send queue or from
the retransmission staging buffer, decides commit or abort at the last beat, and drives the MAC
transmit port. The header beats and checksums sit in ``tmq_oe_tx_beats`` and the resend staging
in ``tmq_oe_tx_stage``. One frame is open at a time, and its first beat leaves in the cycle after
the choice.

.. list-table:: Transmit unit ports
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Dir
     - Function
   * - ``global_cfg_i``, ``session_cfg_i``
     - in
     - Speculation enable, the block's MAC and IP address, TTL, and each session's peer
       addresses, ports, ISS and MSS register
   * - ``want_i``
     - in
     - What each session wants to send (``session_want_t``)
   * - ``segment_start_o``
     - out
     - One-cycle report of the segment the unit started, three cycles after its choice
   * - ``segment_end_o``
     - out
     - One-cycle report in the cycle the last beat is taken, with commit or abort
   * - ``tx_status_i``, ``tx_query_o``, ``tx_answer_i``, ``tx_sum_i``
     - in, out, in, in
     - Send queue status per session, batch query, answer and payload sum
   * - ``tx_frame_verdict_i``, ``tx_frame_unknown_i``
     - in
     - Verdict of the open send queue frame's message, with a broadcast of the same cycle, and
       whether it was still unknown in the query cycle
   * - ``tx_word_valid_i``, ``tx_word_ready_o``, ``tx_word_i``, ``tx_word_last_i``
     - in, out, in, in
     - Payload words of the open batch
   * - ``tx_commit_o``, ``tx_abort_o``
     - out
     - End of the send queue frame, in the cycle its last beat is taken
   * - ``ring_write_o``, ``ring_write_session_o``, ``ring_write_address_o``,
       ``ring_write_data_o``
     - out
     - New-data words into the transmit ring, each one cycle after it leaves
   * - ``ring_read_o``, ``ring_read_session_o``, ``ring_read_address_o``, ``ring_read_data_i``
     - out, out, out, in
     - Ring reads for the staging buffer, data one cycle after the read
   * - ``mac_tx_*``
     - out, in
     - The MAC transmit port of the block
   * - ``count_step_o``
     - out
     - Steps of the unit's counters, zero for every other counter

The parameter ``STAGE_BYTES`` (default 2,048) sizes the staging buffer and so caps a resent
segment. At the default the buffer is 256 x 64 bits behind the RAM wrapper.

Segment choice
^^^^^^^^^^^^^^

In a cycle with no frame open, the unit takes the first kind that any session offers, in the
order RST, SYN, pure ACK, retransmission, FIN, new data and window probe, and among the
sessions that offer it the next one round robin after the last session served. A session
offers only once its constant checksum sums (below) hold its current identification and the
current TTL.

.. list-table:: Offers and header fields of each kind
   :header-rows: 1
   :widths: 16 36 18 30

   * - Kind
     - Offered when
     - Sequence number
     - Flags, acknowledgment, window
   * - RST
     - ``rst``
     - ``rst_seq``
     - RST, with ACK and ``rst_ack`` when ``rst_with_ack``, window 0
   * - SYN
     - ``syn``
     - ``snd_una``
     - SYN, acknowledgment 0, MSS option
   * - Pure ACK
     - ``ack``
     - ``snd_nxt``
     - ACK, ``rcv_nxt``, ``window``
   * - Retransmission
     - ``retransmit`` and a staged segment that matches it
     - ``snd_nxt``
     - ACK and PSH, with FIN when ``fin`` is set and the segment ends one below ``snd_max``
   * - FIN
     - ``fin`` without ``retransmit``
     - ``snd_nxt``
     - ACK and FIN
   * - New data
     - ``data``, no ``abort_request``, and a firm batch or a speculative message that fits
     - ``snd_max``
     - ACK and PSH
   * - Window probe
     - ``probe``
     - ``snd_una`` - 1
     - ACK

New data uses the limit min(``mss``, ``new_limit``). A firm batch is offered when its first
message surely fits the limit: the message at the head fits, all firm bytes fit, or the limit is
at least 64 bytes. A removed entry at the head hides the first message's length until the send
queue frees it. Otherwise, with speculation enabled and no firm bytes, the message that the send queue
offers for speculation is offered alone when its length fits the limit. The query leaves in the
cycle after the choice. An answer with no bytes, which a verdict or a flush between the choice
and the query can cause, still sends the frame as a pure ACK, and the start report then names
the kind ACK.

The session unit must take a segment end in cycle T into ``want_i`` by cycle T + 1, the next
possible choice, and must take a segment start report before the frame's last beat. A heartbeat
is a firm message of the send queue and goes as new data, so the unit never reports the kind
HEARTBEAT.

Frame beats
^^^^^^^^^^^

Cycle c is the choice, so the first beat is offered in cycle c + 1. Every later beat waits for
the one before it to be taken, and the table gives the earliest cycle in which a beat is
offered with the MAC always ready. The later inputs of a beat always arrive before that cycle,
so valid never drops inside a frame.

.. list-table:: Beat map
   :header-rows: 1
   :widths: 8 12 50 30

   * - Beat
     - Bytes
     - Contents
     - Earliest, and what it waits for
   * - 0
     - 0 to 7
     - Peer MAC, first two bytes of the block's MAC
     - c + 1, the choice
   * - 1
     - 8 to 15
     - Rest of the block's MAC, EtherType, 0x45, 0
     - c + 2
   * - 2
     - 16 to 23
     - Total length, identification, 0x4000, TTL, 6
     - c + 3, the answer of c + 2
   * - 3
     - 24 to 31
     - IP checksum, source IP, first half of the destination IP
     - c + 4, the IP checksum
   * - 4
     - 32 to 39
     - Rest of the destination IP, ports, upper half of the sequence number
     - c + 5
   * - 5
     - 40 to 47
     - Lower half of the sequence number, acknowledgment, data offset, flags
     - c + 6
   * - 6
     - 48 to 55
     - Window, TCP checksum, urgent pointer 0, payload bytes 0 and 1 (SYN: 2, 4)
     - c + 7, the TCP checksum and payload word 0
   * - 6 + k
     - 48 + 8k to 55 + 8k
     - Bytes 2 to 7 of payload word k - 1, bytes 0 and 1 of word k
     - c + 7 + k, word k
   * - last
     -
     - Bytes 2 to 7 of the last word with keep 0x3F, or for a frame without payload the MSS
       value (SYN) or zeros with keep 0x0F
     -

A frame without payload has 8 beats and is padded to 60 bytes. A frame with n payload words has
7 + n beats and 54 + 8n bytes. A new-data word is written into the ring at word
((seq - ISS - 1) mod ``tx_ring_bytes``) / 8 + k of the session in the cycle after it is taken for
its beat, so an aborted frame's words are written too and are overwritten by the next.

Checksums
^^^^^^^^^

For each session the unit keeps two constant sums, updated every cycle in two stages: the IP
header's fixed fields, addresses, TTL and identification, and the TCP pseudo-header's
addresses, protocol and ports with the 20 bytes of the header length. Each stage holds one
adder tree of at most seven 16-bit terms or one end-around fold. The choice captures the sums
of its session, with the identification and TTL that they hold.

In cycle c + 1 the sequence and acknowledgment numbers, the window and the SYN option are
summed with the TCP constant. In cycle c + 2 the answer's length completes the IP checksum and
the TCP header sum. The send queue's payload sum arrives in cycle c + 4 and is added, the
carries are folded in cycle c + 5, and the TCP checksum is ready for beat 6 in cycle c + 6. A
resent segment's sum comes from the staging buffer, and a frame without payload adds 0, both in
cycle c + 3. Every sum is a plain binary sum until a fold, so no step has more than one carry
chain, of at most 26 bits in the staging sum and 21 bits elsewhere.

Latency
^^^^^^^

The send queue offers a message for speculation in the cycle after its push and shows it in the
firm bytes two cycles after its push. With the orders unit's push in cycle 4 after the request
handshake, a speculative frame's first beat leaves in cycle 6 and a firm one in cycle 7. The
next frame is chosen in the cycle after the last beat is taken, so back-to-back frames have
exactly one idle cycle between them. After a reset the constant sums take two cycles before the
first choice.

Commit and abort
^^^^^^^^^^^^^^^^

The abort flag of a new-data frame is decided in the cycle the last beat is first offered: the
frame aborts if the session's ``abort_request`` is high then or was high earlier in the frame,
or if the frame is speculative and ``tx_frame_verdict_i`` does not show a pass. The decision is
held while the MAC holds ready low. Because the send queue's frame verdict includes a verdict
broadcast of the same cycle, the flag is combinational from that broadcast and the send queue
status in the beat's first cycle, and registered after it. This path is a timing exception to
keep in mind at the MAC boundary. It lets a verdict taken at the block's port in any cycle
before the last beat is first offered decide the frame.

In the cycle the last beat is taken, the unit pulses ``tx_commit_o`` or ``tx_abort_o`` for a
send queue frame and ``segment_end_o`` for every frame. Frames other than new data always
commit.

Retransmission staging
^^^^^^^^^^^^^^^^^^^^^^

Whenever the staging buffer is free, the unit stages the next session (round robin) that wants
a resend. It captures ``snd_nxt``, ``retransmit_limit`` and ``mss``, sizes the segment as the
smallest of the two limits and ``STAGE_BYTES`` in whole words, then reads the words from the
ring one a cycle into the buffer while summing them. The ring read address and session leave
from flops, one cycle after the address is formed, because the address adder cannot also drive
the address pins of every ring macro within the period. The segment is offered once its sum is
folded, about as many cycles as it has words plus eight, and only while the session still wants
a resend from the same ``snd_nxt`` with a limit that the segment fits. A stale segment is
dropped and staged again. While its frame is on the wire, a reader keeps up to four words ahead
of the beats.

Counters
^^^^^^^^

The unit steps these counters in the cycle the last beat is taken, except HEARTBEATS_OUT and
SW_OUT, which step one cycle later because the payload words are registered before their
message headers are read.

.. list-table:: Counter steps of the transmit unit
   :header-rows: 1
   :widths: 24 76

   * - Counter
     - Step
   * - TX_FRAMES, TX_BYTES
     - 1 and the frame's bytes with padding, for a frame without abort
   * - RETRANSMITTED, RST_SENT
     - 1 for a resent segment or an RST
   * - SPEC_COMMITTED, SPEC_REJECTED, SPEC_LATE
     - 1 for a speculative frame that commits, aborts on a reject, or aborts with no verdict
       and no abort request
   * - HEARTBEATS_OUT, SW_OUT
     - The heartbeats and the software messages of a committed new-data frame, found by the
       length and type in the first word of each message

A frame counts as speculative when its message was queried for speculation and its verdict was
still unknown in the query cycle, which is the cycle in which the first beat is first offered.
The send queue tells this with ``tx_frame_unknown_i``. The frame verdict cannot serve, because
in the cycle after the query it already includes the broadcast of a verdict that the block's port
took in the query cycle. The send queue counts neither heartbeats nor software messages, so the
unit does.

Verification
^^^^^^^^^^^^

The unit testbench (``tmq_oe_tx_tb``, run by ``make unit``) drives the unit with behavioural
models of the send queue, the session unit and the transmit ring, and a MAC sink with random
ready. It parses every frame and checks every header field against the session's settings and
the segment start report, both checksums with its own sums, the payload against the messages it
queued or the committed stream for a resend, the padding, keep and the frame length. It checks
the abort flag of every new-data frame from the verdict and abort request it drove in the cycle
the last beat was first offered, each ring write, every counter step, the query limit, the
priority of RST, SYN and pure ACK at the choice, and the handshake rules of the MAC port. Its
phases are: directed segments in priority order, latency on an idle link, firm batches under
back-pressure, a saturated link with every gap checked, speculation with passes, rejects and
late verdicts, resends from the ring, a FIN carried on the last resent segment with a staged
sum that needs both carries, orders-off flushes, all of these at once, reset in mid-traffic
with an offer in the first cycle after it, and firm data offered by the length of the first
message (a window of 40 bytes with a 24-byte head and 48 firm bytes, a removed entry at the
head, and a head longer than the window). The unit passes the lint targets and the elaboration
check on its own. It has not been synthesized or timed.

Order-entry sessions
~~~~~~~~~~~~~~~~~~~~

The session unit (``tmq_oe_session``) holds the TCP client of each session: its state, the
send and receive sequence variables, the peer's window, the duplicate count, the retransmission
timeout and its retries, and the owed ACK, RST, SYN and probe. Each session is an instance of
``tmq_oe_session_tcp`` with a received-segment stage (``tmq_oe_session_receive``), a send-limit
pipeline (``tmq_oe_session_limits``) and four timers (``tmq_oe_session_timer``). The top of the
unit divides ``clk`` into the timer tick, steers commands, summaries and segment reports to
their session, and offers one heartbeat request at a time to the send queue, lowest session
first.

Sequence variables
^^^^^^^^^^^^^^^^^^

Besides snd_una, snd_nxt and snd_max, each session keeps the end of committed data (snd_max
without the FIN) and snd_una rounded down to its word of the stream. Words start at ISS + 1, so
the rounding subtracts ``(x - ISS - 1) mod 8``. These values keep the order that the
specification requires, snd_una's word <= snd_nxt <= snd_max, in every cycle: an ACK that
advances snd_una also pulls snd_nxt up to the new word in the same cycle, a move back sets
snd_nxt to the word, and a commit only raises snd_nxt.

A commit advances snd_nxt to the larger of itself and the segment's end only when snd_nxt
equalled the segment's sequence number in the cycle of its start and no move back is pending.
A move back that happened between the transmit unit's choice and the start therefore keeps its
effect. A move back decided while a segment of the session is open waits for the segment's
end, and is applied in the first cycle with no segment open, no start and no received segment
being applied.

Received segments
^^^^^^^^^^^^^^^^^

A summary is compared with the session in its own cycle and applied in the next, so
``session_receive_t`` and the committed count that the decoder reads change two cycles after
the summary. The summary comes straight from the receive unit's flops, which leaves the compare
a full cycle. The compare stage holds every 32-bit add and compare (ACK against snd_una and
snd_max, the window's sequence and ACK numbers against the ones that last set it, rcv_nxt plus
the kept bytes, the reply RST's acknowledgment number, the ACK rounded down to its word, the
committed count and the free ring). The apply stage only selects between those results and the
table of the specification. A segment end, a command or a protocol error of the session in the apply
cycle holds the summary for one cycle. Summaries must come at least four cycles apart, which
back-to-back minimum frames always are. A commit between the compare and the apply moves
snd_max past the compared value, so an ACK that then equals the old snd_max neither stops the
retransmission timer nor counts as the FIN's acknowledgment, and the timer reloads for the
segment just committed. A CONNECT in the compare's cycle or before the apply replaces every
number the segment was compared with. Such a segment met the session in CLOSED, because CONNECT
is taken only there, so it is applied by the CLOSED rules, which read only the segment's own
fields. So is a summary with ``closed`` set, which the receive unit counted NO_SESSION before a
CONNECT that the session took since. CONNECT loads ISS + 1 together with snd_una, so a segment
compared in the first cycle of SYN_SENT already meets the new ISS.

The session takes the ACK and window of a payload segment that starts beyond rcv_nxt inside the
advertised window, although the receive unit marks it not acceptable, and owes an ACK for it.
Kept bytes count only in ESTABLISHED, FIN_WAIT_1 and FIN_WAIT_2 and only for a segment whose
ACK the session takes. The receive unit must therefore follow ``committed`` and ``rcv_nxt`` of
``session_receive_t`` rather than the bytes it kept. For the same reason the session unit, not
the receive unit, steps RX_BYTES, by the bytes of each commit in the cycle after it.

The advertised window is ``rx_ring_bytes`` minus committed plus consumed, capped at 65,535,
and is computed in the cycle that committed changes, so rcv_nxt, committed and the window always
move together. A window update is owed when the registered window rises from below the smaller
of the MSS and ``rx_ring_bytes`` to that value or more in ESTABLISHED, FIN_WAIT_1 or
FIN_WAIT_2.

Wants and limits
^^^^^^^^^^^^^^^^

``session_want_t`` is taken from the session's registers. Every want is low while the session
has a segment open, from the cycle after its start to the cycle of its end, so a segment end in
cycle T shows in the wants from T + 1.

.. list-table:: Wants of a session
   :header-rows: 1
   :widths: 16 84

   * - Want
     - Raised when
   * - ``rst``
     - An RST is owed: ABORT, the retry limit, a FIN_WAIT_2 timeout or a protocol error (at
       snd_nxt with ACK of rcv_nxt), a wrong ACK in SYN_SENT (at the ACK, without ACK), or a
       segment for a closed session. It is held while the first SYN of a connection has not
       started, so that the SYN carries identification 0.
   * - ``syn``
     - SYN_SENT, at CONNECT and at each SYN timeout below the retry limit
   * - ``ack``
     - A pure ACK is owed and the session is synchronized
   * - ``retransmit``
     - A move back has been applied and ``retransmit_limit`` holds a word, five cycles after
       the last change of the values it is computed from
   * - ``fin``
     - CLOSE was taken, the send queue is empty and snd_nxt = snd_max, or a FIN already sent
       must go again and snd_nxt is either at its sequence number or below it with
       ``retransmit`` raised. The transmit unit sends ``fin`` without ``retransmit`` as a FIN
       alone, so a FIN to send again goes alone only from its own sequence number and otherwise
       rides on the resent segment that ends at it.
   * - ``data``
     - ESTABLISHED or CLOSE_WAIT, no FIN sent, snd_nxt = snd_max, no move back pending and
       ``new_limit`` of at least 8
   * - ``probe``
     - A persist expiry, or a retransmission expiry, with the peer's window still closed

``new_limit`` is the smaller of the peer's window and ``tx_ring_bytes``, less the bytes from
snd_una to the end of data. While a new-data segment is open, its length counts as sent, so the
limit is already exact in the cycle after a commit and is low for two cycles after an abort.
``retransmit_limit`` is the distance from snd_nxt to the smaller of the end of data and the last
word at or below snd_una plus the window, in words. Both come out of short pipelines with one
adder a stage, and ``mss`` is registered when the SYN-ACK is applied.

Timers
^^^^^^

A tick divider counts ``clk`` cycles and pulses the tick every TICK_DIVIDER cycles, or never
at 0. A timer loaded with N expires at the Nth tick after its load, so it runs between N - 1 and
N ticks, and a load of 0 expires at the first tick. Each session has four timers.

.. list-table:: Timers of a session
   :header-rows: 1
   :widths: 20 80

   * - Timer
     - Use
   * - Retransmission
     - The SYN timer in SYN_SENT, loaded at each SYN's start that finds the session still in
       SYN_SENT. The retransmission timer while
       data or a FIN is outstanding. The TIME_WAIT and FIN_WAIT_2 timers, loaded with the
       TIME_WAIT setting, since nothing is outstanding in those states.
   * - Delayed ACK
     - Loaded by kept payload if not running, stopped by the start of any segment that carries
       an ACK
   * - Persist
     - Runs while the session may send, the peer's window is closed and data waits, and reloads
       after each expiry
   * - Heartbeat
     - Runs in ESTABLISHED before CLOSE with HEARTBEAT_IDLE above 0, and reloads at the
       commit of every segment with payload and after each expiry

HEARTBEAT_IDLE 0 turns heartbeats off. An expiry of the retransmission timer in the cycle of an
advancing ACK still moves snd_nxt back, which only resends bytes once more.

The peer's window is closed (``peer_closed``) while it is below 8 bytes, or while nothing is
outstanding and ``new_limit`` is below the first message that new data would carry
(``first_message_bytes`` of the send queue's status, registered as ``window_short_q``). With
nothing outstanding no ACK is due that could open the window, so only a probe can learn of a
lost window update. ``window_short_q`` follows a new window three cycles late, and a probe
owed in those cycles can still go, which costs one extra probe. An owed probe is dropped in any cycle
the window is not closed.

A flag of each session (``answered_q``) is set by every segment whose window the session takes
or whose ACK advances snd_una, and cleared by every expiry of the retransmission timer. An
expiry that finds the peer's window closed also owes a probe, and when it also finds the flag
set it clears the retry count and skips the retry limit. While the window stays closed, the
count therefore grows only over expiries with no answer between them.

Session end
^^^^^^^^^^^

A session that reaches CLOSED pulses ``loss_o``, clears its wants but a pending RST, stops its
timers and sets STATE bit 5. It then waits for the send queue's ``flush_done_i`` and for the
decoder to have consumed every committed byte or to report the session idle (a partial message
at the end is never decoded), unless the end was a protocol error. It then pulses
``sweep_request_o``, waits for ``sweep_busy_i`` to fall, clears STATE bit 5 and pulses the
alert. CONNECT pulses ``decode_start_o`` and clears the identification counter, the last error
and the session's retransmission count. It keeps an owed RST. Every segment start steps the
identification counter, except a start of another kind before the first SYN of the connection,
which the transmit unit chose before the CONNECT with the old count. An RST's start clears the
owed RST only if the RST owed is still the one started, because another can be owed between the
transmit unit's choice and the start.

Ports
^^^^^

.. list-table:: Session unit ports
   :header-rows: 1
   :widths: 34 10 56

   * - Port
     - Dir
     - Function
   * - ``global_cfg_i``, ``session_cfg_i``
     - in
     - Timer settings, tick divider, ISS and MSS registers
   * - ``command_valid_i``, ``command_session_i``, ``command_i``
     - in
     - Session command, already checked against the state by configuration
   * - ``summary_i``
     - in
     - Received segment summary (``segment_summary_t``)
   * - ``segment_start_i``, ``segment_end_i``
     - in
     - Segment reports of the transmit unit
   * - ``want_o``, ``receive_o``, ``status_o``
     - out
     - ``session_want_t``, ``session_receive_t`` per session, ``session_status_t`` per
       session block (zero past ``sessions``)
   * - ``decode_start_o``, ``committed_o``, ``consumed_i``, ``decode_idle_i``,
       ``protocol_error_i``
     - out, out, in, in, in
     - Decoder start at CONNECT, committed and consumed byte counts, decoder idle, protocol
       error
   * - ``queue_empty_i``
     - in
     - No message of the session in the send queue
   * - ``heartbeat_valid_o``, ``heartbeat_ready_i``, ``heartbeat_session_o``
     - out, in, out
     - Heartbeat request to the send queue
   * - ``orders_off_o``, ``loss_o``, ``flush_done_i``
     - out, out, in
     - Flush pulses to the send queue and its flush done
   * - ``orders_open_o``, ``sweep_request_o``, ``sweep_busy_i``
     - out, out, in
     - ESTABLISHED with ORDERS_ON, and the sweep of the orders unit
   * - ``count_step_o``
     - out
     - Counter steps, DUPLICATE_ACKS and RX_BYTES

Decisions beyond the specification
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

* ORDERS_ON after CLOSE leaves orders closed, since the FIN must follow the last message.
* Leaving ESTABLISHED for CLOSE_WAIT clears ORDERS_ON without flushing the queue, and queued
  messages still go before the FIN.
* A FIN that is not in order, a FIN or payload after the peer's FIN, and a SYN on a
  synchronized session each owe an ACK at once.
* The SYN retry limit closes the session without an RST. ABORT in SYN_SENT sends an RST with
  ACK of 0.
* The session's RETRANSMISSIONS register is cleared at CONNECT.

Verification
^^^^^^^^^^^^

The unit testbench (``tmq_oe_session_tb``, run by ``make unit``) drives two sessions, one
whose sequence space wraps soon after its SYN, with behavioural stand-ins for the send queue,
the orders unit and the decoder, and plays the transmit unit's segment reports and the receive
unit's summaries by hand. Its expected values are worked out from the specification. Its cases
are the handshake, SYN retries with doubling up to the retry limit, RST and a wrong ACK in
SYN_SENT, data acknowledged, duplicate ACKs, timeouts with doubling up to the retry limit, window
updates, the delayed ACK, probes, FIN both ways, simultaneous close, TIME_WAIT with a FIN again,
a FIN resent on the last resent segment, a go-back with the FIN outstanding, probes answered
with a closed and a sub-word window and with a retry limit of 0, unanswered probes up to the
retry limit, SYN on an established session, an ACK beyond snd_max, RX_BYTES for payload dropped
with such an ACK and for committed payload, a segment for a closed session, RSTs in and out of
the window, the session end after ABORT, after a protocol error and with a partial message, a
stopped tick, and reset in mid-traffic with a CONNECT right after it. Each counterexample and
rule of the protocol models has a case of its own: a third duplicate ACK meeting a frame on the
wire, an ACK past snd_nxt during a resend, an ACK ending mid-word, a resend bounded by the
window, acceptance of segments beyond rcv_nxt, a receive ring smaller than the MSS, the
FIN_WAIT_2 timeout and a commit after ORDERS_OFF. Further cases drive windows of 16 and 8
bytes that cannot take a 24-byte first message with nothing outstanding, the same with a
speculative first message, a small usable window with data outstanding (no probe), a window
that just takes the first message, and an ACK of all earlier bytes applied around the next
segment's or the FIN's commit. One case reconnects with a new ISS and gives a SYN-ACK, an
RST-ACK and an ACK of the old ISS + 1, and the SYN-ACK of the new one, from three cycles before
to three cycles after the CONNECT, while a SYN chosen right after the CONNECT is on its way.
Three more cases play the transmit unit's choice three cycles ahead of each start. The first
closes the session between a SYN's choice and its start, by ABORT one to five cycles after
CONNECT and by an RST-ACK or a SYN-ACK of ISS + 1 from one cycle before to two cycles after the
choice of a SYN retry. It checks that the retransmission timer never runs in CLOSED, or in
ESTABLISHED with nothing outstanding, for as long as a running timer would need to reach the
retry limit. The second applies a second segment for a closed session after the first one's RST
was chosen and before it starts, and both RSTs must go, each with its own sequence number and
ACK flag. The third owes an RST before a CONNECT while the transmit unit is busy, starts an RST
chosen in CLOSED one to three cycles after a CONNECT, and owes one for a wrong ACK in SYN_SENT
before the SYN is chosen. The first SYN must carry identification 0 and go ahead of the RST, and
the next frame must carry 1. All 45 cases pass in the simulator and in Verilator with assertions
on. The unit passes both lint tools and the elaboration check for
latches, loops and undriven nets on its own. Synthesized alone with four sessions at the slow
corner with the project's constraints, it has 28,135 cells, 5,105 of them registers, and a
worst setup slack of +512 ps against the 1,739 ps clock before layout. Its worst paths run from
the MSS register and the summary input into the receive unit's negotiated MSS and reply
acknowledgment number. It has not been placed and routed.

Order-entry receive
~~~~~~~~~~~~~~~~~~~

The receive unit (``tmq_oe_rx``) parses each frame of the MAC receive port at one beat a cycle,
checks it, matches it to a session, trims its payload against the session's rcv_nxt and window,
and writes the kept bytes into the session's receive ring as whole words. At the end of a frame
that passes every check it gives the session unit a ``segment_summary_t``. The walk of the TCP
option list and the word assembly sit in submodules (``tmq_oe_rx_options`` and
``tmq_oe_rx_assemble``).

Every beat is registered once as it arrives. In this header stage each field is taken from its
beat by the beat's number in the frame, and the IP and TCP checksums are summed. Each sum is
kept as a carry-save pair of 16-bit words whose carries out of bit 15 wrap to bit 0, so a beat
adds in three full-adder levels with no carry chain. A pair is 0 modulo 65,535 exactly when its
two words are complements, both all ones or both zero, so the TCP checksum is judged in the
cycle of the last beat. The TCP sum starts at byte 26, which brings in both addresses of the
pseudo-header, and the word of bytes 24 and 25 carries the rest of it (the IP total length minus
14). Bytes past the IP total length are left out of the sum.

The peer IP address (bytes 26 to 29) and both ports (bytes 34 to 37) are compared with the
settings of every session at beat 4. A session that is not CLOSED is taken before a closed one,
and the lowest number wins among equals. At beat 5 the unit reads the session's
``session_receive_t`` and places the payload in two steps.

.. list-table:: Payload placement
   :header-rows: 1
   :widths: 16 84

   * - Step
     - Work
   * - Beat 5
     - rcv_nxt - SEQ and SEQ - rcv_nxt, the payload length (IP total length - 20 - 4 x data
       offset), its span with the FIN, and the frame offsets of the first payload byte and of
       the window's right edge
   * - Next cycle
     - Acceptability, the kept byte count, and the frame offsets of the first kept byte and of
       the byte after the last one

A segment with payload or FIN is acceptable when the window is open and rcv_nxt - SEQ is below
its span. A segment with neither is acceptable when SEQ - rcv_nxt is below the window, or when
SEQ = rcv_nxt with the window closed. The kept bytes are the payload from rcv_nxt up to the
window's right edge, min(length - (rcv_nxt - SEQ), window), and they are kept only when all of
these hold: the checks up to the IP checksum pass, the session is matched and not CLOSED, its
state is ESTABLISHED, FIN_WAIT_1 or FIN_WAIT_2, ACK is set, SYN and RST are clear, the window is
open, and the payload reaches past rcv_nxt. Otherwise the summary reports 0 kept bytes.

Option list
^^^^^^^^^^^

The options run from byte 54 (lane 6 of beat 6) to the data offset, at most byte 93 in beat 11,
so a list spans up to six beats and a beat can hold eight option starts. Walking a beat's
starts one after another in a cycle would chain eight kind and length decodes, so the walk is
split. In the header stage every lane of the beat is first taken as an option start, which
gives either the next start in the same beat (one-hot) or where the list goes on past the beat.
Three doubling levels then follow these steps, each level one AND-OR deep because the steps are
one-hot, and give for every lane the set of starts it reaches in the beat and where that chain
leaves the beat. The start at which the last beat left off picks one of the eight results.

Between beats the unit carries the next start, counted from the next beat's lane 0, a stop
after an end of list or a bad length, or an option starting in lane 7 whose length byte opens
the next beat. An MSS option starting in lane 5 or 6 leaves its value to the next beat, which
completes it. A lane counts as an MSS option only when its kind is 2, its length is 4 and the
option ends at or before the data offset. The walk is reset at beat 6 and ``mss_valid`` and
``mss`` are cleared at beat 0, so both are settled in the cycle after the last beat, when the
summary is taken.

Word assembly
^^^^^^^^^^^^^

After the header stage each beat passes a lane stage and a merge stage. The lane stage marks the
lanes inside the kept range and rotates the beat by (committed count - first kept offset) mod 8
lanes, so that every kept byte sits at its lane of the ring word. The merge stage puts the kept
lanes into the open word, writes the word to the ring in the cycle that its lane 7 is filled,
and opens the next word with the rest of the beat. Kept bytes are contiguous, so a beat never
completes more than one word. The word address is the committed count plus the byte's offset
from rcv_nxt, divided by 8, modulo the ring's words. Words are written as they complete, even
when the frame fails later, because the decoder reads only committed bytes and the window keeps
every write inside the ring's free space.

The first word of a frame starts from a saved word that holds the committed bytes below the
committed count. Each session has two saved words, each tagged with the low 17 bits of a
committed count. At the end of a frame that passed, the unit saves the word that the frame
started from, tagged with the committed count it read, and the word that the frame ended on,
tagged with that count plus the kept bytes. The next frame starts from the word whose tag
matches the session's committed count at its beat 5. The session unit may still drop a segment
with kept bytes (an ACK beyond snd_max is one case), and its committed count then stays where it
was, so the receive unit follows the session's count rather than its own. A frame that fails
leaves both words as they were.

Frames whose first beat arrives while ``init_done_i`` is low are dropped whole without a count,
summary or ring write, including a frame still running when the sweep ends.

Ports
^^^^^

.. list-table:: Receive unit ports
   :header-rows: 1
   :widths: 36 8 56

   * - Port
     - Dir
     - Function
   * - ``init_done_i``
     - in
     - The reset sweep has ended
   * - ``global_cfg_i``, ``session_cfg_i``
     - in
     - The block's MAC and IP address, and each session's peer IP address and ports
   * - ``session_receive_i``
     - in
     - State, rcv_nxt, window and committed count of each session (``session_receive_t``)
   * - ``mac_rx_valid_i``, ``mac_rx_data_i``, ``mac_rx_keep_i``, ``mac_rx_last_i``,
       ``mac_rx_error_i``
     - in
     - The MAC receive port, with no ready
   * - ``summary_o``
     - out
     - One ``segment_summary_t`` per frame that passed, valid for one cycle
   * - ``ring_write_o``, ``ring_session_o``, ``ring_address_o``, ``ring_data_o``
     - out
     - Receive ring write to the buffers unit, word address within the session's ring
   * - ``count_step_o``
     - out
     - Counter steps: RX_FRAMES for a kept frame, DROPS + reason for a drop

Timing
^^^^^^

Cycle 0 below is the cycle in which the last beat of a frame is on the port.

.. list-table:: Receive unit timing
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - ``summary_o`` valid, counter steps
     - 2
   * - Last ring word of the frame written
     - 3 at the latest
   * - Saved words updated
     - end of 3

The next frame can start in cycle 1, and its beat 5 reads ``session_receive_i`` in cycle 7 at
the earliest. The session unit must therefore show a summary's effect on rcv_nxt and
the committed count within five cycles of the summary (it takes two). The committed count
that the decoder sees must not cover the frame's last word before cycle 3, which a registered
update always meets. The unit adds two cycles to the 12-cycle path from a received segment's
last beat to its first ack or fill beat.

Decisions beyond the specification
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

* LENGTH is decided at the last beat. The frame must reach beat 6, its data offset must be 5
  or more, the IP total length must hold the IP and TCP headers, and the frame must reach the
  IP total length. Since LENGTH is the first reason, a short frame of another EtherType counts
  as LENGTH.
* A fragment is a frame with MF set or a nonzero fragment offset. DF and the reserved flag bit
  are ignored.
* Every segment's summary carries the MSS option found in its list, although only the
  SYN-ACK's is used. Without one ``mss_valid`` is low and ``mss`` is 0.
* A segment for a CLOSED session that passes every other check gives a summary with 0 kept bytes
  and ``closed`` set, and counts as NO_SESSION. With the MAC error flag it counts as NO_SESSION
  and gives no summary.

Verification
^^^^^^^^^^^^

The unit testbench (``tmq_oe_rx_tb``, run by ``make unit``) builds frames with its own header
and checksum code and keeps its own model of four sessions: their state, rcv_nxt, committed and
consumed counts and the stream each peer sends. It applies each summary one cycle later as the
session unit would, and it can refuse one to stand for a segment that the session drops. It
checks every summary field, the cycle of every summary, every counter step, every ring write
against the stream and the free space, and the ring below each committed count. Its phases are
frames during reset and the sweep, 300 back-to-back minimum frames, frames with pauses, every
drop reason with a frame that fails two checks, trimming at both edges of the window and every
acceptability case, payload at odd offsets across frames, failing and refused frames after good
ones, closed and shared sessions, the MSS option and other options, SYN, RST, FIN and missing
ACK, option lists, a reset in mid-traffic, and 600 random frames with corruption, truncation,
padding and trailing bytes. The bench walks each option list itself by the specification's
rules. The option lists are an MSS option after two NOPs, after one NOP with padding behind it,
first, after an end of list and cut by the data offset, then 400 random lists of 4 to 40 bytes
with NOPs, MSS options, other kinds, ends of list and bad lengths, behind which some frames carry
payload. It passes with 5,243 checks in the simulator and with assertions on in Verilator.
``make lint-oe`` covers the unit and its testbench, and the unit passes the elaboration check
for latches, loops and undriven nets on its own. Synthesized alone at the slow corner with the
project's constraints, it has 9,806 cells, 1,548 of them registers, and a worst setup slack of
+792 ps against the 1,739 ps clock before layout. Its worst paths are the 32-bit subtractions of
beat 5 from the session's rcv_nxt, and the option walk has +938 ps. It has not been placed and
routed.

Order-entry orders unit
~~~~~~~~~~~~~~~~~~~~~~~

The orders unit (``tmq_oe_orders``) takes requests, verdicts, exchange answers, removals from
the send queues, instrument writes and session-loss sweeps, and runs every one of them that
touches an instrument through one read-modify-write pipeline at one event a cycle. The pipeline
(``tmq_oe_orders_pipe``) holds the two tables, and the report FIFO
(``tmq_oe_orders_reports``) holds the acks and fills until the ack or fill port takes them.

Tables
^^^^^^

Both tables have one row per instrument and sit behind ``tmq_ram_1r1w``. The instrument RAM
holds the whole ``instrument_t`` record (enable, session, security id), and the order RAM holds
``order_row_t`` with both sides. The enable and session of every instrument are also kept in
flops, which the request port and the sweep read. The flops and both RAMs are written in the
same cycle, at the write-back of an accepted instrument write. A reset sweep writes every row of
both RAMs to zero in the first ``instruments`` cycles after reset, and every port stays closed
until it ends.

Issue
^^^^^

One event enters the pipeline in a cycle, in this order: a held request, an exchange answer, a
sweep step, a removal, an instrument write, a request from the port. A lower port is not ready
in a cycle when a higher one is valid, except the request port. A request taken in a cycle in
which another event enters is held in a register and enters in the next cycle, ahead of every
event taken after it, so events still enter in the order in which they were taken and the
request port takes one request a cycle. While requests keep arriving every cycle after such a
cycle, each one is held in turn, and answers, removals and sweep steps wait for a cycle without a
request.

The request port is closed while a sweep step waits, while an instrument write is offered or is
anywhere in the pipeline, while the verdict port is enabled and ``verdict_depth`` requests wait
for verdicts, and while the session that the instrument's flops name has no queue entry left. A
session's free entries are counted past the requests of that session already held or in the
pipeline. An instrument write waits until no request is held. The request carries the session
and the enable that the port read.

Pipeline
^^^^^^^^

.. list-table:: Pipeline stages, cycle 0 being the handshake
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 0
     - Port arbitration, request decode and MALFORMED check, session lookup in the flops
   * - E1 (1)
     - Read of both RAMs by instrument, forwarding selects for E2
   * - E2 (2)
     - RAM data, or a forwarded row, captured for E3
   * - E3 (3)
     - The event's rule on the row: request checks, token counts, answer matching, sweep and
       removal effects, the instrument write check, and the report and message fields
   * - E4 (4)
     - Queue write and its session check, write-back of both tables, report FIFO write, the
       instrument write outcome, unmatched information and counter events

A request that passes its checks in E3 writes its message into the send queue in E4, in the
same cycle as its row, and only when the session it carries is open for orders in that cycle
and its verdict is not already known as a reject. Otherwise E4 writes the row as E3 read it,
except the side's next count, so the request keeps the count it took.
A report written in E4 reaches the head of an empty FIFO in cycle 5.

Forwarding
^^^^^^^^^^

The RAM read in E1 misses the rows that the three older events in E2, E3 and E4 will write. E2
therefore takes the row that E4 writes in that cycle, or else the row that E4 wrote one cycle
earlier, kept in a register, and E3 takes the row that E4 writes in its own cycle. The match is
made on the instrument alone, so every event sees the whole row (both sides and the instrument
record) as left by every older event of its instrument, whatever the kinds and sides. The
selects for E2 are computed one cycle earlier, so E2 only multiplexes. The row forwarded from E4
is the row that E4 writes, after its session and verdict checks.

Answers to an unsent cancel
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A CANCELED of the live count answers a cancel in flight only once its CANCEL has been sent. In
the cycle an answer is taken, the unit looks its token up in the send queue of its session
(``cancel_queued_i``) and compares it with the push of that cycle. The result travels with the
event, and each push of a CANCEL with that token and session until the event's E3 sets it too,
so E3 knows whether the CANCEL was still unsent when the answer came. An unsent one makes the
CANCELED the exchange's own cancel, and the flight stays.

Verdicts and held answers
^^^^^^^^^^^^^^^^^^^^^^^^^

Requests taken with the verdict port enabled are numbered (vseq). The verdict port is ready
while a request from an earlier cycle waits. A verdict is checked against the slot of its
request, which the unit keeps for every waiting request, and a mismatch counts as a reject. The
unit broadcasts every verdict on ``verdict_event_o`` one cycle after it is taken. A pass never
enters the pipeline. Each event carries its own verdict state along the stages, updated from
the verdicts taken on the way, so a message is queued as VERDICT_PASS when its verdict was
taken before its E4 cycle and as VERDICT_WAIT otherwise. A broadcast therefore never concerns
the message written in the same cycle, and the send queue applies it only to messages already
queued.

A reject of a message that is already queued frees its side at once, although the flight in the
table ends only when the message's removal passes the pipeline. For each vseq the unit notes
whether its message was queued before its verdict, with the flight kind and count it set. The
reject then places the side's slot, kind and count in a freed set of eight entries, replacing an
older entry of the same slot, and the entry leaves when the message's removal is taken. A request
looks its slot up in the set in E1, and in E3 a flight that equals the entry's kind and count
does not make it IN_FLIGHT. A held request ignores an entry added in the cycle it entered, since
it was taken before that verdict. The removal later clears the flight only when kind and count
still match, so it leaves the new request's flight alone. A cancel after a rejected cancel is the
exception: both carry the live count, so the second one is still IN_FLIGHT until the first one's
removal has passed. A reject taken before the request's E4 needs
no entry, since the request then writes no flight. A reject that finds the set full takes no
entry, and its side waits for the removal as before. Holding the verdict port instead could
deadlock, because the removal needs a report credit that a held answer at the FIFO's head may
keep.

An answer that the unit makes itself for a request whose verdict is unknown in E4 (an
immediate reject, the unknown-order ack, SESSION_DOWN) is written into the FIFO held with its
vseq. The broadcast releases a held entry on a pass and marks it dropped on a reject. The head
waits while held, and a dropped head leaves without being offered. A removal carries its
message's verdict state as the send queue knew it when the event was offered, and the event
holds still until it is taken. When that state is VERDICT_WAIT, the unit takes the verdict from
its own record of verdicts already taken, and it keeps a verdict taken while the event waits in
a register, because a long wait lets later verdicts overwrite the record.

Report FIFO and credits
^^^^^^^^^^^^^^^^^^^^^^^

The FIFO has ``report_depth`` entries in flops. Only its head is offered, on the ack port or the
fill port, so every report leaves in pipeline order. Every event except an instrument write
reserves one credit when it is issued, and a request when the port takes it, so two credits can
be reserved in one cycle. The credit returns when the event's report leaves the
FIFO, or at its write-back when it writes none (a queued message, an answer that matches nothing,
a removal after a reject verdict). A full FIFO thus stalls the answer, removal and request ports and
never overflows.

Session-loss sweep
^^^^^^^^^^^^^^^^^^

A pulse on ``sweep_request_i`` sets a pending bit for the session, and ``sweep_busy_o`` stays
high from then until the sweep has ended and its last step has left the pipeline. Sweeps run one
at a time, lowest session first. The sweep walks the instruments in order and skips an instrument
whose flops name another session in one cycle. For an instrument on the session it issues one
step per side, each holding a credit. A step answers a side in flight with SESSION_LOST and
clears its flight, and it clears a live side. You must request the sweep only after the send
queue has handed over every removal of the session's flush, so that every removal is ahead of
the sweep in the pipeline.

Ports
^^^^^

.. list-table:: Orders unit ports besides the request, verdict, ack and fill ports
   :header-rows: 1
   :widths: 36 10 54

   * - Port
     - Dir
     - Function
   * - ``verdict_enable_i``
     - in
     - The verdict port enable
   * - ``verdict_wait_o``
     - out
     - A request waits for its verdict, or one is taken in this cycle with the port enabled
   * - ``init_done_o``
     - out
     - The reset sweep has ended
   * - ``push_valid_o``, ``push_session_o``, ``push_msg_o``
     - out
     - Message write into a send queue (``msg_t``), one cycle, always taken
   * - ``queue_free_i``
     - in
     - Free order entries of each send queue, counted before this cycle's write
   * - ``verdict_event_o``
     - out
     - Every verdict taken, one cycle later (``verdict_event_t``)
   * - ``removal_valid_i``, ``removal_ready_o``, ``removal_i``
     - in, out, in
     - Message removed from a send queue (``removal_t``), with the reject it answers by
   * - ``cancel_session_o``, ``cancel_token_o``, ``cancel_queued_i``
     - out, out, in
     - Session and token of the offered answer, and whether the send queue holds that CANCEL
       unsent
   * - ``answer_valid_i``, ``answer_ready_o``, ``answer_i``
     - in, out, in
     - Exchange answer from the decoder (``answer_t``)
   * - ``orders_open_i``
     - in
     - Each session is ESTABLISHED with ORDERS_ON
   * - ``sweep_request_i``, ``sweep_busy_o``
     - in, out
     - Start of a session's sweep, and the sweep pending or running
   * - ``instrument_valid_i``, ``instrument_ready_o``, ``instrument_i``
     - in, out, in
     - Instrument write (``instrument_write_t``)
   * - ``instrument_done_o``, ``instrument_refused_o``
     - out
     - One-cycle outcome of the write, four cycles after its handshake
   * - ``unmatched_o``
     - out
     - An unmatched answer or an exchange's own cancel (``unmatched_t``), one cycle
   * - ``counts_o``
     - out
     - One-cycle counter events (``orders_counts_t``): verdict mismatch, unmatched answer,
       exchange cancel, and rejects by reason

Timing
^^^^^^

.. list-table:: Orders unit latencies
   :header-rows: 1
   :widths: 70 30

   * - Path
     - Cycles
   * - Request handshake to its queue write
     - 4, or 5 when the request is held
   * - Answer handshake to its report at the FIFO head, FIFO empty
     - 5
   * - Instrument write handshake to its outcome
     - 4
   * - Verdict handshake to its broadcast
     - 1

E3 holds the longest logic: the row multiplexer, 21-bit compares of the counts and the 21-bit
increment of the next count. The E4 session check and verdict state select which row is written
and forwarded, which adds one multiplexer ahead of E2 and E3.

Decisions beyond the specification
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

- An answer's slot is taken from its token, and from the new token for REPLACED.
- A removal always writes its reject when it carries one, also when the side's flight no longer
  matches the message, since its request has no other answer.
- The exchange's own cancel is reported on ``unmatched_o`` as well as counted as an exchange
  cancel, so software sees its token.
- A request naming a session beyond the configured count is rejected SESSION_DOWN rather than
  holding the port.
- A message's vseq is the request's sequence number also when the verdict port is off, and is
  then meaningless.

Verification
^^^^^^^^^^^^

The unit testbench (``tmq_oe_orders_tb``) runs two builds side by side, a small one (8
instruments, queues of 4, 8 reports, 4 waiting verdicts) and the default sizes. It drives the
ports with behavioural send queues, a decoder and an exchange that answers committed messages
and trades and cancels resting orders, and checks every ack, fill, queue write and instrument
write outcome against a reference written from the event table, per side and in order. Its
tests cover the reset sweep, every request reject, every answer kind, executions, unmatched
answers, review cases O1, O4, O6, O8, O9 (through a forced count in the small build only),
O10 (the ports stay closed through the reset sweep) and O11, held answers and verdict
mismatches, verdicts before, at and after the queue write, the exchange's own cancel of an
order whose CANCEL is still queued, REJECTS for immediate rejects whose verdict passes or
rejects 1 to 8 cycles after the request, orders-off and a session loss with
sides in flight, live and waiting for verdicts, and random traffic on fixed seeds with
back-pressure on the ack and fill ports. With verdicts on, the default build takes 256 requests
in 256 cycles. ``make unit`` runs it, and ``make lint-oe`` lints the unit and the testbench. The
unit passes the elaboration check for latches, loops and undriven nets on its own. It was timed
only within the whole block (``make synth-oe``), where its worst path before repair has +37 ps of
slack. Its proofs are in `Order-entry proofs`_.

Chain bench
~~~~~~~~~~~

The chain bench (``tmq_oe_chain_tb``) runs the quote engine, the risk gate and this block
together on 8 instruments spread over two sessions, with the exchange model answering through
its network. The engine's request stream is split to the gate and to this block, and the
engine's ready is held until both have taken the beat. The gate's forwarded requests and its
rejects become this block's verdicts, in request order, each after a delay of 0 to 4 cycles
(most of them) or 8 to 30 cycles, so that some verdicts meet their speculative frame and
others are late. Acks and fills of this block go to the engine and to the gate's inputs, and a
transfer completes only when both sides have taken it. The gate's rejects join this block's
acks in one queue to the engine, and each reject is released only after this block has taken
its reject verdict, because the engine may otherwise ask again while the side still counts as
in flight here. The gate's own ack and fill outputs must repeat this block's acks and fills in
order, and the bench checks that.

All three blocks are configured through their AXI ports: the engine and the gate as in the
engine-to-gate chain bench, and this block with its addresses, two connected sessions with
ORDERS_ON, the instrument table, and the verdict port and speculation on. The bench then runs
three phases. Plain quoting must commit NEWs and REPLACEs at the exchange. A long limit of 50 on
one instrument must keep every bid quote of it from the exchange while the gate rejects it as
LONG. A nearly empty rate bucket under a burst must give RATE rejects. After each phase the
bench reads SPEC_COMMITTED, SPEC_REJECTED and SPEC_LATE. At the end it checks that every
request got one answer, that the engine never had two requests of one side in flight, that the
exchange's committed orders are the gate's forwarded requests of their session in order, and
that this block rejected nothing itself. ``make unit`` runs it with the network faults off. Add
``+faults`` to the simulator's command line for the run with faults on, ``+seed=N`` for another
seed, and ``+reject_hold=N`` to delay each released reject by N cycles.

.. list-table:: Chain bench results, seed 1
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - Faults off
     - Faults on
   * - Requests, forwarded, gate rejects
     - 402, 137, 265
     - 353, 91, 262
   * - LONG and RATE rejects
     - 59 and 198
     - 58 and 203
   * - Speculative frames committed, rejected, late
     - 23, 42, 47
     - 12, 43, 48
   * - NEWs and REPLACEs committed at the exchange
     - 23 and 111
     - 16 and 73
   * - IN_FLIGHT rejects of this block
     - 22
     - 16
   * - Result
     - 3 passed, 1 failed
     - 2 passed, 2 failed

The bench fails today because this block answers IN_FLIGHT to a request that arrives 2 to 7
cycles after the reject verdict of the side's previous request. With ``+reject_hold=10`` the
same runs pass. The gate's property checker then also reports errors, because the gate's
chapter expects zero in bits 7:0 of this block's acks and an IN_FLIGHT reject carries 34 there.
Each run takes under 20 seconds of wall time, the build included.

Order-entry proofs
~~~~~~~~~~~~~~~~~~

SymbiYosys harnesses in ``formal/oe`` prove the orders unit, the send queues, the decoder and the
session unit at small sizes, set through ``cfg_t`` by a wrapper per unit
(``tmq_oe_*_formal_dut``). Yosys reads each wrapper with its unit and the unit's own assertions
ignored, and then the harness, which states every property as one expression over registered
history. Reset is applied in the first cycle only, and every flop without a reset, RAM contents
included, starts from any value. ``make formal`` runs the proofs with those of the other blocks,
and you can run one alone with ``sby -f tmq_oe_flight.sby prove`` in ``formal/oe``.

The orders harness (``tmq_oe_orders_formal``) serves three proofs through its ``CHECK``
parameter. It replaces the send queue and the exchange with a model that keeps, for each side,
the message pushed for it, its verdict as the send queue learns it, whether it was committed,
and whether a flush marked it, and for the exchange each side's live token. The model answers
the unsent-cancel lookup from the message that it keeps. Its environment may do any of the
following in a cycle:

- offer a request (any kind, slot or instrument, malformed ones included) and a verdict of any
  pass and slot, each held until taken, with the verdict port on or off for the whole run;
- commit a queued message whose verdict passed, or offer the removal of a queued message that
  a flush marked or whose verdict rejects, with SESSION_DOWN, SESSION_LOST or no answer;
- offer the exchange's answer to a committed message (an accept or a reject with any reason,
  but a CANCELED only while the exchange holds the order), an execution of any count, a message
  of an unknown type, or the exchange's own cancel of a live order, which is the answer of a
  committed CANCEL of that order;
- pulse orders-off or a loss for a session, close or open it for orders, and request its sweep
  once no queued message of it is left, and write any instrument record.

A drain input then stops new requests, writes and noise, holds every ready high, and moves every
queued message on at once. The send queue's room is held at ``queue_depth`` - 2.

The send queue harness (``tmq_oe_sendq_formal``) stands in for the orders unit with claims: a
request claims an entry while ``free_o`` is above the open claims, and later pushes its message
or is rejected, and a session closed by a flush pulse takes no claim or push until its flush is
done. The transmit side makes one query at a time with no frame open, speculative only when the
session offers it, takes words at will, and ends the frame once its last word is taken,
committing a speculative one only on a pass. Software sends one message at a time, and software
messages and heartbeats go only to a session that is not lost.

The decoder harness (``tmq_oe_decode_formal``) commits one word a cycle to a session while its
ring has room, and restarts the count at a start. The ring contents are arbitrary but fixed for
the run, so every header length and type occurs. The software FIFO is popped at will.

The session harness (``tmq_oe_session_formal``) plays the transmit unit: it chooses a segment
that the session wants, takes its sequence number from the want as the transmit unit does,
starts it two cycles later, and ends it with a commit or an abort no sooner than six cycles
after its start, the beats of a minimum frame. New-data lengths are whole words up to
``new_limit``. Received summaries are free, at most one in four cycles, and none arrives in
CLOSED or SYN_SENT before the SYN has started. Commands follow the configuration unit's state
rules, and the timers are short.

.. list-table:: Order-entry proofs
   :header-rows: 1
   :widths: 20 22 58

   * - Proof
     - Size
     - Property
   * - ``tmq_oe_answer``
     - 1 instrument, 1 session, queues of 4, 4 reports, 2 waiting verdicts
     - For each side, the requests taken less the acks sent and the reject verdicts taken never
       falls below zero. After 12 cycles of drain it is zero for every side.
   * - ``tmq_oe_flight``
     - as above
     - No message is pushed for a side whose earlier message is still queued or at the exchange.
       A written row sets a side in flight only with its push, and clears it only for an answer,
       a removal or a sweep step. A push may replace the flight of a side whose message has a
       reject verdict, since the reject takes the side out of flight before the removal.
   * - ``tmq_oe_sndmax``
     - 1 session, rings of 128 bytes
     - snd_max changes only at a commit, to snd_max plus the segment's length and FIN, at CONNECT
       or when the SYN-ACK is applied. A committed new-data segment always moves it so.
   * - ``tmq_oe_bounds_reports``
     - as ``tmq_oe_answer``
     - The report FIFO is never written full and never holds more than its depth.
   * - ``tmq_oe_bounds_sendq``
     - 2 sessions, queues of 4
     - ``used_q`` plus the software and heartbeat entries still reserved never exceeds the depth,
       no entry is written into a full queue, and no order message is pushed while ``free_o``
       is 0.
   * - ``tmq_oe_bounds_decode``
     - 2 sessions, rings of 128 bytes, software FIFO of 8 words
     - The software receive FIFO is never written full, and never holds more words than its
       depth or publishes more than it holds.
   * - ``tmq_oe_bounds_ring``
     - as ``tmq_oe_sndmax``
     - snd_max - snd_una never exceeds ``tx_ring_bytes``, plus 1 once the FIN is sent.

Every proof is a bounded check from reset at the depth in the table below, with ``abc bmc3``,
except the decoder's, which ``abc pdr`` proves for every depth. The ``cover`` task of each proof
reaches the cases that its properties are about: a full FIFO or queue taking its last entry, a
flight cleared by a sweep and by a removal, a SESSION_LOST and a SESSION_DOWN ack, a full drain
with the verdict port on, and a commit of new data and of a FIN that moves snd_max.

.. list-table:: Order-entry proof results
   :header-rows: 1
   :widths: 24 16 34 26

   * - Proof
     - Depth
     - Result
     - Run time (``prove``, ``cover``)
   * - ``tmq_oe_answer``
     - 12
     - Passed. The drain check is not reached within the depth.
     - 143 to 261 s, 41 s
   * - ``tmq_oe_flight``
     - 22
     - Passed
     - 264 s, 42 s
   * - ``tmq_oe_sndmax``
     - 24
     - Passed
     - 175 s, 16 s
   * - ``tmq_oe_bounds_reports``
     - 24
     - Passed
     - 38 to 53 s, 5 s
   * - ``tmq_oe_bounds_sendq``
     - 14
     - Passed
     - 112 s, 7 s
   * - ``tmq_oe_bounds_decode``
     - unbounded
     - Passed
     - 29 s, 7 s
   * - ``tmq_oe_bounds_ring``
     - 24
     - Passed
     - 276 to 351 s, 16 s

The times were measured on a shared machine with two proofs running at once. The depths were
chosen so that each ``prove`` task ends within a few minutes. The answer proof grows fastest,
about fourfold a step past step 10, and a run to depth 14 was stopped at step 12 after three
minutes. So only the first half of its property (at most one answer a request) is checked, from
reset to step 12. The completion half, every request answered after a drain, needs a depth of
about 25 and has not been run. The cover task shows that a full drain is reachable. The send queue
proof was first tried with ``abc pdr``, which did not converge in fifteen minutes.

The flight proof is checked to depth 22, because past step 20 each step takes three to four
times as long as the one before, and step 23 had not ended after 12 minutes. Its harness plays
the exchange by two rules about cancels. A CANCELED of the live order after the side's CANCEL
has been committed is that CANCEL's answer, and the exchange accepts a CANCEL only while it
still holds the order. A CANCELED while the CANCEL is unsent is the exchange's own cancel, and
the harness answers the orders unit's lookup of an unsent CANCEL from the message it keeps for
each side.

The harnesses show that two rules of the other units are needed. The ring bound holds only if
every segment stays open at least six cycles after its start, because ``new_limit`` counts an
open segment's length only from the second cycle after the start. A real frame has at least
eight beats, so this holds on the wire. The session unit also accepts a SYN-ACK that arrives
before its SYN has started, after which a segment of the previous connection can commit into
the new one, so the session harness sends no summary in CLOSED or SYN_SENT before the SYN.

Each property is also a concurrent assertion in simulation. The checker
``dv/oe/tb/tmq_oe_formal_props.sv`` binds itself into ``tmq_oe_top`` and counts the answers
owed per side, checks each written row's flight against the event that wrote it, checks that
new data starts at snd_max and that snd_max moves only at a commit, CONNECT or the SYN-ACK, and
bounds snd_max - snd_una by ``tx_ring_bytes`` + 1. The FIFO and queue bounds are already
assertions of ``tmq_oe_orders_reports``, ``tmq_oe_sendq`` and ``tmq_oe_decode_fifo``. The
checker passes both lint tools with the block. The simulator's top-level runs of ``make test``
compile it with the testbench, so it is bound in every run of the order-entry list, and a copy
with one assertion made false fails at the first ack. The coverage build leaves it out.
