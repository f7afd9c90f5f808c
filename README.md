# Tamarack-MMQG

Tamarack-MMQG holds four blocks in SystemVerilog for ASAP7 at 575 MHz: a quote engine, the
order-book builder that feeds it, a pre-trade risk gate that sits between the engine and order
entry, and an order-entry engine that speaks the exchange's protocol over TCP. Each block has
its own top, file list, package, registers, tests and proofs, and each builds, lints and tests
without the others. The builder's record is the engine's book record, so the builder can drive
the engine's book port directly. The gate's and the order-entry engine's records are the
engine's request, ack and fill records, so the gate can be placed in the engine's order path and
the order-entry engine can follow either of them without a change to any side.

## Quote engine

The quote engine is a market-making quote generator for 1,024 instruments. It takes three-level top-of-book updates and fills,
and it sends inventory-skewed, tick-legal, non-crossing two-sided quotes as new, replace and
cancel requests. One book update is accepted every cycle, and every update passes one
fixed-latency pipeline of seven units. When a fill, a commit or an ack calls for a new quote
while an instrument's book is quiet, the engine replays that instrument's latest book through
the same pipeline in a cycle with no book beat. The whole engine, AXI4-Lite port included,
runs on one clock.

```
                 +-------------+       +------------+       +------------+
 book (448) ---->|   ingress   |------>| fair value |<----->| reciprocal |
                 | book store, |       +------------+       +------------+
                 |   replays   |             |
                 +-------------+             v
                    ^     |       +-------------------------------+
                    |     +------>|      inventory and skew       |<---- fill (64)
                    |             |   fill path, soft-limit pull  |
                    |             +-------------------------------+
                    |                             |
                    |                             v
                    |             +-------------------------------+
                    |             |      tick and constraint      |
                    |             +-------------------------------+
                    |                             |
                    |  replay                     v
                    |  picks      +-------------------------------+
                    +-------------|  quote decision and throttle  |----> request (128)
                                  |  2,048 sides, replay bits,    |<---- ack (64)
                                  |  token buckets, lazy kill     |
                                  +-------------------------------+
                 +-------------------------------+
 AXI4-Lite <---->|   configuration and commit    |----> records, bank select,
                 +-------------------------------+      generation and kill to every unit
```

### Features

- Book, fill, request and ack streams with valid and ready, and a 32-bit AXI4-Lite
  configuration port, all on one clock. The book port's ready stays high after
  initialization.
- Sequence-gap and stale detection per instrument, with forwarding between back-to-back
  updates of one instrument.
- Fair value from the mid, the level-1 microprice or a depth-weighted microprice over three
  levels, through a piecewise-quadratic reciprocal.
- Position from fills, reservation price skewed by position, and a half-spread that widens
  with the position, with soft and hard limits. A fill that takes the position past the soft
  limit cancels the exposure-increasing side at once.
- Up to four price bands per instrument with their own ticks, post-only clamping, a price
  collar and lot rounding.
- Replace thresholds and one request in flight per side, tracked for all 2,048 sides, so up
  to 2,048 requests can wait for their acks. Per-instrument and global token buckets.
- Requotes without a book update: the latest book of every instrument is kept and replayed
  after a fill, a commit, a reject or a throttled quote. An instrument whose replay is held
  off by a full book stream has its quotes cancelled.
- Per-instrument records committed atomically under a generation number, and a global kill
  that cancels every live quote and drains before quoting resumes.

## Order-book builder

The order-book builder keeps every live order of a normalized market-by-order feed and the price
levels they form for 1,024 instruments, and publishes a three-level book record whenever the
top three levels of an instrument change. Its record is the quote engine's book record, so it
can drive the engine's book port directly, but it builds, lints and tests without the engine.
Its top is `tmq_book_top`, its file list `rtl/tmq_book.f` and its package `tmq_book_pkg`. The
large tables are one-port RAM macros, so the builder takes one message every two cycles
(287.5 million a second) and runs every message through one fixed-latency pipeline.

```
 message (256)                                                          book record (448)
 ----------->+---------+  op   +-------------+ level op +-------------+ result +-----------+
             | intake  |------>| order table |--------->| level book  |------->| publisher |---->
 ready <-----| seq,    |       | 4,096 sets  |          | 1,024 rows, |        | FIFO of 8 |
             | credit  |<--+   | x 4 ways,   |          | 16 ranked   |        +-----------+
             +---------+   |   | stash of 16 |          | levels/side |              |
                  ^        |   +-------------+          +-------------+              |
                  |        +------------------------ credit (free, retire) ---------+
 AXI4-Lite  +---------------+
 <--------->| configuration |  commands (clear, clear-all, query), counters, status
            +---------------+
```

### Builder features

- Add, execute, cancel, delete, replace and clear messages, with a feed sequence check that
  drops stale messages and counts gaps, and drops of unknown kinds and zero quantities.
- An order table of 4,096 four-way sets, hashed by an XOR fold of the reference, and a stash of
  16 entries, with every error outcome counted (no room, duplicate, unknown reference,
  over-reduce, mismatched instrument). A clear retires an instrument's orders at once by epoch.
- Sixteen ranked levels per side, with the rest of the side kept as one unranked quantity and
  bound, so the top three levels are exact whenever they can be. A side that cannot show three
  exact levels, or an instrument that lost track of an order, publishes an empty record.
- A record only when the published view changes, with consecutive sequence numbers per
  instrument, and one record for a replace.
- A record FIFO with credit, so records are never dropped, merged or reordered under
  back-pressure.
- AXI4-Lite registers with status, sticky errors, 21 counters, a status query per instrument,
  and clear and clear-all commands.

## Pre-trade risk gate

The pre-trade risk gate checks every request of an order source, such as the quote engine,
before it reaches order entry. A request that passes is forwarded unchanged, and one that fails
is answered by the gate with a reject that carries the reason. Acks and fills from order entry
pass back to the source unchanged, and on the way they keep the gate's view of every
instrument's position, live orders and requests in flight. The gate serves 1,024 instruments
and runs every request, ack, fill and register command through one ordered pipeline that issues
one event a cycle. Its top is `tmq_risk_top`, its file list `rtl/tmq_risk.f` and its package
`tmq_risk_pkg`, and it builds, lints and tests without the engine.

```
                +-----------+ event  +------------+ checks +---------------+ result +------------+
 request (128)->|  intake   |---+--->|   limits   |------->|     state     |------->|   output   |-> request (128)
 ack (64) ----->|  credit,  |   |    | limit rows,|        |  positions,   |        |  FIFOs,    |-> ack (64)
 fill (64) ---->| handshake |   |    |  price x   |   +--->| 2,048 sides,  |        |  rejects,  |-> fill (64)
                |  order,   |   |    |  quantity  |   |    | open notional,|        |    kill    |
                | interlock |   |    +------------+   |    |  rate bucket  |        | conversion |
                +-----------+   +---------------------+    +---------------+        +------------+
                  ^   ^   ^                                                              |    |
                  |   |   +---------------------- kill conversions ----------------------+    |
                  |   +---------------------------- credit return ----------------------------+
                  | commands
            +---------------+
 AXI4-Lite  | configuration |----> kill, ORed with kill_i, to state and output
 <--------->|               |<---- counters, query results, open notional, tokens
            +---------------+
```

### Gate features

- Request, ack and fill streams in and out with valid and ready, carrying the quote engine's
  records bit for bit, a kill input and a 32-bit AXI4-Lite configuration port, all on one
  clock.
- Thirteen checks in a fixed priority, with the reason code in the reject: malformed, in
  flight, live, kill, disabled, quantity, price collar, order notional, self-cross, long and
  short exposure, global credit and a global rate bucket. Cancels are checked only for
  malformed and in flight, so no limit, kill or view of the gate stops a cancel.
- Per-instrument limit records and state in register-file RAMs, with forwarding between
  back-to-back events of one instrument: a 48-bit saturating position and, for each side, the
  live order, the open quantity and the request in flight.
- Exact updates from acks and fills that order entry offers in exchange order for each side,
  fills before acks included.
- The open notional of all orders held exactly in 60 bits. A release reaches the credit check
  6 cycles late, so the check never sees less than the exact value.
- One event a cycle in handshake order, and the first beat of the answer 8 cycles after the
  handshake with no queueing.
- Output FIFOs with credit reserved at the input handshake, so a stalled request port never
  stops acks or fills, and nothing is dropped or reordered.
- A kill that rejects new and replace requests and converts those still waiting for the
  request port into rejects, while cancels go out.
- A fail-closed reset: every instrument is disabled until its limit record is written.
  Registers for staged limit records, position loads, side resets, queries of an instrument's
  state, the credit limit, the bucket, the open notional and 22 counters.

## Order-entry engine

The order-entry engine turns the requests of an order source into messages of the exchange's
order-entry protocol and sends them in TCP segments over up to four sessions, and it turns the
exchange's answers back into ack and fill records. Its request, ack and fill records are the
quote engine's, so it can follow the engine directly or the risk gate's request output. With
the verdict port on, a message may start its frame before its verdict arrives, and the frame's
last beat is aborted if the verdict rejects it or comes too late. Its top is `tmq_oe_top`, its
file list `rtl/tmq_oe.f` and its package `tmq_oe_pkg`, and it builds, lints and tests without
the other blocks.

```
 request (128) ->+--------------+ message  +------------+ batch  +------------+ frame
 verdict (16) -->|    orders    |--------->| send queue |------->|  transmit  |--------> MAC tx (64)
 ack (64) <------| order table, |<---------| 4 sessions,|<-------| headers,   |
 fill (64) <-----| tokens,      | removal  | prefixes   | commit | checksums, |<---+
                 | report FIFO  |          +------------+ abort  | speculation|    |
                 +--------------+                                +------------+    |
                    ^        ^ sweep, open      +-------------+   wants |  ^ ring  |
                    |        +------------------|   session   |<--------+  |       |
                    | answers                   | TCP states, |------------+ +-----------+
                 +--------------+  committed    | timers      |  summary    |  buffers  |
                 |   decoder    |<--------------|             |<--------+   | tx and rx |
                 | software FIFO|               +-------------+         |   |   rings   |
                 +--------------+                                +------------+ +-----------+
                    ^    ring reads                              |  receive   |      ^
                    +--------------------------------------------| parse, trim|------+
 AXI4-Lite  +---------------+                                    +------------+  ring writes
 <--------->| configuration |  settings, commands, status          ^
            +---------------+                                     MAC rx (64)
```

### Order-entry features

- Request, verdict, ack and fill streams with valid and ready, a 64-bit MAC transmit stream with
  keep, last and abort, a 64-bit MAC receive stream without ready, an interrupt and a 32-bit
  AXI4-Lite configuration port, all on one clock.
- An order table of 1,024 instruments with both sides in RAM, read and written back at one
  event a cycle with whole-row forwarding, 32-bit tokens of slot and order count, immediate
  rejects (MALFORMED, IN_FLIGHT, LIVE, DISABLED, SESSION_DOWN) and every answer of the exchange
  matched by token.
- Verdicts in request order, kept out of the order pipeline when they pass, with the block's
  own answers held until their verdict passes and dropped on a reject.
- Per-session send queues with running byte-count and checksum prefixes, so a full MSS batch
  meets the header's deadlines, and one-message speculative segments.
- Ethernet II, IPv4 and TCP with MSS option, go-back-N retransmission from per-session rings,
  duplicate ACKs, persist probes, delayed ACKs, window updates, heartbeats, FIN and RST, and a
  sweep of the order table when a session ends.
- Receive at one beat a cycle with every drop counted, trimming, and word assembly into
  per-session receive rings, with the window closing rather than dropping when the source
  holds its ports off.
- Software messages both ways, 33 counters, and a fail-closed reset.

## Running

You need the tools listed in [tools/README.rst](tools/README.rst). From the top of the
repository:

| Command | What it does |
|---|---|
| `make test` | The unit testbenches (reciprocal sweep, token buckets, replay bits, level book, builder into engine, the gate's output FIFO, the order-entry units and exchange model) and the top-level lists of the four blocks, ending with the line `N passed, N failed`. `make test-engine`, `make test-book`, `make test-risk` and `make test-oe` run one block's list. |
| `make lint` | Verilator `-Wall` and slang on every shipped build of the four blocks (`make lint-engine`, `make lint-book`, `make lint-risk`, `make lint-oe`). |
| `make elab` | Elaboration of each block by the synthesis tool's lint, which refuses latches, loops and undriven or multiply driven nets (`make elab-engine`, `make elab-book`, `make elab-risk`, `make elab-oe`). |
| `make formal` | The SymbiYosys proofs in `formal/`. |
| `make coverage` | Line and branch coverage of each block's RTL and its test plan's cover points, from its top-level list, judged for each block apart. |
| `make mutants` | Each row of `dv/mutants/table.csv` planted in a copy of the RTL and run against its test. |
| `make synth` | Synthesis of the full-size engine at the slow corner and 575 MHz, with reports in `build/synth`. |
| `make synth-book` | The same for the full-size builder, with reports in `build/synth-book`. |
| `make synth-risk` | The same for the full-size gate, with reports in `build/synth-risk`. |
| `make synth-oe` | The same for the full-size order-entry engine, with reports in `build/synth-oe`. |
| `make pnr` | Synthesis, layout, report check and equivalence check of each unit, described in [syn/README.rst](syn/README.rst). `BLOCK=risk` (or `engine`, `book`) lays out one block's units. |
| `make model` | The Murphi models of the order-entry engine's TCP rules, checked by rumur (installed from Debian's packages when missing), each under a limit of five minutes. |
| `make gl` | The `smoke` test on the netlist of `make synth`, `book_smoke` on that of `make synth-book` and `risk_smoke` on that of `make synth-risk`, each started from unknown values (`make gl-engine`, `make gl-book`, `make gl-risk`). |
| `make clean` | Removes `build`. |

CI runs `.ci/run`, which calls `make lint test elab formal coverage mutants` over the four blocks.
Every output goes into `build`, which is not kept under version control. `make synth`,
`make synth-book`, `make synth-risk`, `make synth-oe`, `make pnr`, `make gl` and `make model`
run outside CI.

The engine is laid out unit by unit, because the full engine is far past the size that one
layout run handles. The decision and configuration units are laid out at 64 instruments through
the configuration struct, and the other five at full size. The builder is laid out the same way,
with its order table at 64 instruments and 256 sets, its level book at 64 instruments, and its
other three units at full size. The gate's five units are laid out at full size.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers and the behavior seen at them, a chapter for each block. |
| `doc/design.rst` | Units, pipeline stages, storage, proofs and the synthesis result, a chapter for each block. |
| `doc/design_review.rst` | Failing cases found in the plans and the test that covers each. |
| `syn/README.rst` | Layout method, constraints, pass criteria and results per unit. |
| `include/tmq_regs.h` | Register offsets and fields of the engine for software. |
| `include/tmq_book_regs.h` | Register offsets and fields of the builder for software. |
| `include/tmq_risk_regs.h` | Register offsets and fields of the gate for software. |
| `include/tmq_oe_regs.h` | Register offsets and fields of the order-entry engine for software. |

## Measured results

### Quote engine

The figures below are measured on the present RTL. Each names the make target that measured it.

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Latency from the book handshake to the first request beat, unthrottled | 24 cycles | 24 cycles worst (`latency_unthrottled`), 24 with acks returning after 2,000 to 6,000 cycles (`inflight_latency_slow_acks`), 24 with replays in the traffic (`replay_throughput_with_fills`) | `make test` |
| Sustained rate, uniform over 1,024 instruments | 1 update per cycle | 48,013 updates in 48,013 cycles with every instrument quoting and slow acks (`inflight_sustained_uniform`) | `make test` |
| Sustained rate, half the traffic on one instrument | 1 update per cycle | one update per cycle with slow acks (`inflight_sustained_hot`) and with the fast order entry (`throughput_hot`) | `make test` |
| Requests waiting for their acks at once | up to 2,048 (one per side) | peak 1,840 uniform, 1,661 hot (`inflight_sustained_uniform`, `inflight_sustained_hot`) | `make test` |
| A commit governs every update accepted this many cycles after it | 8 cycles | 1 cycle (`commit_update_offsets`) | `make test` |
| Kill blocks new and replace beats | within 4 cycles | no new or replace beat valid 4 or more cycles after the kill's handshake (`kill_under_backpressure`, `kill_many_live`, `random_kill`) | `make test` |
| Kill of 2,048 live quotes with 600 unacknowledged, port backpressured | every side cancelled | every side cancelled, none live or in flight after the drain, 12,775 cycles from the write to the drain (`kill_many_live`) | `make test` |
| Fill on a quiet book to the requote's request beat, idle book stream | | 30 cycles (`replay_fill_quiet_book`) | `make test` |
| Cancels of an instrument whose replay is held off by a full book stream | within 1,024 cycles of its replay bit | 296 to 513 cycles (`r2_starved_replay_cancels`) | `make test` |
| Reciprocal error over all 65,536 operands | within 2^-16 | all within, worst exactly 2^-16 at the operand 1.0 (`tmq_recip_tb`) | `make test` |
| Clock at the slow corner, full design | 575 MHz (1,739 ps) | 1,189 ps by the layout estimate of synthesis, worst path before repair -140 ps (known issues) | `make synth` |
| Cells and area, full design | | 393,279 cells (56,242 registers), 239,849 um2 with the RAM macros | `make synth` |
| Line and branch coverage of the RTL | 90% | lines 100.0%, branches 99.8%, every exclusion with its reason in `lint/verilator.vlt`; the five corner cases of the requirements each hit | `make coverage` |
| Mutants caught | 30 of 30, at most two waived | 30 rows over all seven units, 15 control and 15 data: 25 killed, 3 proved equivalent, 2 waived with reasons (`dv/mutants/table.csv`) | `make mutants` |
| Formal proofs | constraint unit and in-flight tracking | constraint unit (grid, post-only, ordering, collar, range) at 4-bit prices by k-induction of depth 10; per-side in-flight tracking (one request per side, own flight, requote after ack, no cancel dropped, no side live after the kill drains, request stream, kill bound) at 2 instruments by k-induction of depth 6 | `make formal` |
| Layout per unit, both corners | routed, no DRC violation, no negative slack, equivalent | met by all seven units in one run (decision and configuration at 64 instruments, inventory and ingress with trimmed register-file rails), worst setup slack 150.8 ps at the slow corner (configuration unit), worst hold slack 16.6 ps at the fast one (inventory unit), recovery and removal of the reset met with at least 409.2 and 33.0 ps, each proved equivalent to its RTL (`syn/README.rst`) | `make pnr` |
| Synthesized netlist started from unknown values | one top-level test passes, control outputs known out of reset | `smoke` passes, every valid and ready output known at each of the 2,637 edges out of reset | `make gl` |

### Order-book builder

The figures below are those of the builder's first release, 1.0, but for the layout row, which was measured again on the present constraints. Each names the make target that measured it.

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Latency from the message handshake to the record's first beat, port ready and FIFO empty | 16 cycles, 18 for a replace | 11 cycles for every kind, 13 for a replace (`book_latency`, `book_latency_all`) | `make test` |
| Sustained rate, uniform over 1,024 instruments | one message every two cycles, a replace every four | one slot every 2.000 cycles over 6,000 messages with 16% replaces (`book_rate_uniform`) | `make test` |
| Sustained rate, half the traffic on one instrument | as above | one slot every 2.000 cycles (`book_rate_hot`) | `make test` |
| Sustained rate, back-to-back operations on one set | as above | one slot every 2.000 cycles (`book_rate_same_set`) | `make test` |
| Table fill at the first drop, sequential references | every slot (16,400) | 16,400 (`book_fill_sequential`) | `make test` |
| Table fill at the first drop, random references | measured and reported | 4,109, 4,054 and 4,012 of 16,400, about 25% (`book_fill_random`, seeds 1 to 3) | `make test` |
| Records against the reference model | exact for every message sequence | every record bit for bit in 83 top-level runs at the default and a small configuration, 30 level book unit scenarios and the run into the engine (`tmq_book_levels_tb`, `tmq_book_chain_tb`) | `make test` |
| Clock at the slow corner | 575 MHz (1,739 ps) | worst path before repair +46.6 ps of slack, 878 ps by the layout estimate | `make synth-book` |
| Cells and area | | 229,114 cells (33,860 registers), 261,048 um2 with 76 RAM macros | `make synth-book` |
| Layout per unit, both corners | routed, no DRC violation, no negative slack, equivalent | met by all five units (order table and level book at reduced sizes), worst setup slack 699.2 ps at the slow corner and worst hold slack 11.1 ps at the fast one, recovery and removal of the reset met with at least 699.2 and 21.7 ps, each proved equivalent to its RTL | `make pnr` |
| Line and branch coverage of the RTL | 90% | lines 808 of 815 (99.1%), branches 293 of 297 (98.7%), with no exclusion; the 9 cover points of the test plan each hit | `make coverage` |
| Mutants caught | 30 of 30, at most two waived | 30 rows over the five units, 15 control and 15 data: 27 killed, 3 proved equivalent, none waived (`dv/mutants/table.csv`) | `make mutants` |
| Formal proofs | live once, sorted levels, forwarding, no FIFO overflow | all four at 2 instruments, 2 sets of 2 ways, a stash of 2 and 4 levels by k-induction (order table depth 8, level book depth 4, credit depth 12), with covers of both FIFO cases of the review | `make formal` |
| Synthesized netlist started from unknown values | one top-level test passes, control outputs known out of reset | `book_smoke` passes, every valid and ready output known at each of the 4,483 edges out of reset | `make gl` |

### Pre-trade risk gate

The figures below are those of the gate's first release, 1.0, but for the layout row, which was
measured again on the present constraints. Each names the make target that measured it.

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Latency from the input handshake to the first beat of the forwarded request, reject, ack or fill, port ready and no other traffic | 10 cycles | 8 cycles for each of the four (`risk_latency`) | `make test` |
| Sustained rate, uniform over 1,024 instruments | one event a cycle | 3,988 events in 4,000 cycles, 0.997 a cycle (`risk_rate_uniform`); the lost cycles are interlock holds of back-to-back events of one instrument (known issues) | `make test` |
| Sustained rate, all traffic on one instrument | one event every two cycles | 2,003 events in 4,000 cycles, 0.501 a cycle (`risk_rate_one_instrument`) | `make test` |
| Kill | no new or replace beat offered from 4 cycles after the kill write or the rise of `kill_i`, and at most the one already offered leaves | none offered from 4 cycles after, for the register and for `kill_i`, with the request port stalled and its FIFO full; the one beat already offered left (`risk_kill_target`, `risk_kill_timing_register`, `risk_kill_timing_input`) | `make test` |
| Passes, rejects, reasons and state against the reference model | exact for every event sequence | every beat bit for bit and every read-back and counter in 67 top-level runs at the default and a small configuration, and in the run of the engine through the gate (`tmq_risk_chain_tb`) | `make test` |
| Clock at the slow corner | 575 MHz (1,739 ps) | worst path before repair +220.2 ps of slack, 919 ps by the layout estimate | `make synth-risk` |
| Cells and area | | 65,351 cells (13,417 registers), 29,394 um2 with 72 RAM macros | `make synth-risk` |
| Layout per unit, both corners | routed, no DRC violation, no negative slack, equivalent | met by all five units at full size, worst setup slack 230.9 ps at the slow corner (state unit) and worst hold slack 12.9 ps at the fast one (intake unit), recovery and removal of the reset met with at least 771.6 and 22.9 ps, each proved equivalent to its RTL (`syn/README.rst`) | `make pnr` |
| Line and branch coverage of the RTL | 90%, and the test plan's cover points | lines 863 of 863 (100%), branches 264 of 265 (99.6%), with no exclusion; the 55 bins of the test plan's cover points each hit | `make coverage` |
| Mutants caught | 30 of 30, at most two waived | 30 rows over the five units, 15 control and 15 data: 26 killed, 4 proved equivalent (rows 72, 76, 86 and 93), none waived (`dv/mutants/table.csv`) | `make mutants` |
| Formal proofs | long and short limits per side, one answer per request, one request in flight per side, no FIFO overflow | all four closed by k-induction at 2 instruments and FIFO depths of 2 (depth 6 for the limits, answers and in-flight proofs, 4 for the FIFOs), with a fifth proof of the intake's issue order (depth 4); the planted faults they are meant to catch, row 89 among them, each fail them, and the cuts are listed under "Gate verification plan" in the design description | `make formal` |
| Synthesized netlist started from unknown values | one top-level test passes, control outputs known out of reset | `risk_smoke` passes, every valid and ready output known at each of the 2,887 edges out of reset | `make gl` |

### Order-entry engine

The order-entry engine is not released yet. The figures below are measured on the present RTL,
and each names the make target that measured it.

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Request handshake to the first beat of its frame, idle link, session and window open | 8 cycles, verdicts off or speculation on | 7 cycles with verdicts off, 6 with speculation on and the verdict late in the frame (`oe_target_request_latency`) | `make test` |
| Last beat of a received segment to the first beat of its answer's ack or fill, ports ready | 12 cycles | 12 cycles for each of ACCEPTED, REPLACED, EXECUTED, CANCELED and REJECTED, each alone in its segment (`oe_answer_latency_each_kind`), 12 worst for ACCEPTED (`oe_target_answer_latency`), and 3 decoder cycles from the commit for every answer kind in the decoder's bench (`tmq_oe_decode_tb`) | `make test` |
| Requests taken while the session queues have room | one a cycle | 64 requests over 4 sessions in 64 cycles (`oe_target_request_rate`), 24 in 24 cycles with the verdict port on (`oe_review_o6`) | `make test` |
| Transmit | back-to-back new-data frames with at most one idle cycle, full MSS segments when messages wait | one idle cycle at most between new-data frames, 28 waiting NEWs in one segment (`oe_review_o7`) | `make test` |
| Receive | one beat a cycle, back-to-back minimum frames, nothing dropped | 300 back-to-back minimum frames taken at one beat a cycle with none dropped, in the receive unit's bench (`tmq_oe_rx_tb`); no top-level test measures it | `make test` |
| Acks, fills and committed messages against the reference and exchange models | exact | every ack and fill per side, and every message each session committed, in 104 top-level runs (directed, TCP, small windows with lost updates, commands and reconnections meeting received segments, the design review's cases O1 to O11, the protocol models' two cases, random on fixed seeds with network faults and small changing windows) and in the chain of engine, gate and this block (`tmq_oe_chain_tb`) | `make test` |
| Clock at the slow corner | 575 MHz (1,739 ps) | 1,435 ps by the layout estimate, worst slack before repair -21.2 ps (known issues) | `make synth-oe` |
| Cells and area | | 207,536 cells (40,284 registers), 48,715 um2 with the RAM macros | `make synth-oe` |
| Line and branch coverage of the RTL | 90%, and the test plan's cover points | lines 3,300 of 3,367 (98.0%), branches 1,138 of 1,174 (96.9%), with five exclusions, each with its reason in `lint/verilator.vlt`; the 60 bins of the test plan's cover points each hit | `make coverage` |
| Mutants caught | 30 of 30, at most two waived | 30 rows over seven units (the rings drew none), 15 control and 15 data: 25 killed, 4 proved equivalent, none waived, and row 120 surviving without a closed proof (known issues) | `make mutants` |
| Formal proofs | one answer per request, one request in flight per side, snd_max moves only at a commit and by its length, no overflow | all seven pass: at most one answer per request (bounded, depth 12), one request in flight per side (bounded, depth 22), snd_max (depth 24), report FIFO (depth 24), send queues (depth 14), transmit ring (depth 24), software receive FIFO (unbounded). Each property also runs as concurrent assertions in every top-level test. | `make formal` |
| Protocol models | | messages model 3,953,736 states in 79 s, transmit pipeline model 494,800 states in 105 s, no error | `make model` |

## Known issues

| Issue | Reason |
|---|---|
| The inventory and ingress units route cleanly only with copies of the register-file abstracts whose power rails stop 0.144 um inside the macro edge (`syn/trim_macro_rails.py`). On the platform's own abstracts they ended with 783 and 5,075 router faults. | The macros have no real layout, so only their abstracts change. A real register file would bring its own abstract. |
| The decision and configuration units are laid out at 64 instruments. | At full size the decision unit has about 260,000 cells, far past what one layout run handles. |
| Before repair, synthesis of the full design reports -140 ps on the decision unit's side state read, from the scanner's picked side index, and -91 ps on the configuration unit's fair-value slice read, from the ingress's stage 1 instrument (`make synth`). | Both are reads from flops whose address net drives 27 to 41 pins through one gate. The layout estimate, which buffers such nets, meets the clock at 1,189 ps, and the unit layouts meet it after repair. The full design is not laid out as a whole. |
| Equivalence of each routed unit was proved without pairing its registers one to one with the RTL, which is a weaker claim than a register-by-register match. | The equivalence job in `tools/` is set up that way; a paired run was not tried. |
| With a book beat in every cycle, an instrument that needs a replay cannot get one, so its quotes are cancelled within 1,024 cycles (the starved counter moves by 6,512 in `inflight_sustained_uniform`). | This is the specified behaviour: an instrument loses its quotes rather than quote on an old record, position or mode. |
| An instrument never seen since reset keeps a set replay bit until its first update, and every sweep of the replay scanner offers it once, which the ingress discards. | It costs a few cycles of replay bandwidth per such instrument and sweep. |
| The idle rule of the instrument buckets (full after 2^(time_bits-2) cycles) is shown by the token unit testbench at a 16-bit time only. | The 48-bit period is too long to simulate. |
| ERROR instrument cannot be raised at the full size. | Commands decode the instrument from 10 bits, which cannot name an instrument of 1,024 or more. |
| The proofs hold at reduced sizes only (4-bit prices for the constraint unit, 2 and 4 instruments for the decision unit). | k-induction at larger sizes was not run within the time of a CI run. `FORMAL_TASKS="prove prove_wide cover"` adds the 4-instrument proof, which takes about 5 minutes. |
| A bounded check of depth 14 did not find the fault of a scanner step that ignores whether its side is in flight. | The side state filters the scanner's candidates, so the fault shows only in the full proof, which does not close with it. |
| The builder's level book is laid out at 64 instruments with about 52,000 cells, past the 40,000 cells of one layout run. | Its 16 levels a side set the logic that must meet the clock, so only the RAM was reduced. It routes cleanly in about 5 minutes, and a run at full size with the present constraints (76,317 cells after layout) passed every check with 142.5 ps of setup slack (`syn/README.rst`). |
| The builder's level short (LEVEL_SHORT, ERROR bit 8) is reached at the ports only past the epoch limit, so no top-level test reaches it. The level book unit testbench (`tmq_book_levels_tb`) drives both of its cases directly. | The order table governs every decrease, so a short needs an order that came back after 65,536 clears of its instrument, which `book_small_epoch_wrap` avoids by writing the order's set. |
| The gate's proofs hold at 2 instruments and FIFO depths of 2, with the configuration unit cut away, the open notional and the rate bucket left free, and narrow values in the exposure proof. | Induction at larger sizes was not tried within the minutes a proof can have in CI. The top-level tests and the checker bound to the gate's ports run the same properties on every test. |
| The gate's sustained rate with uniform traffic is 0.997 events a cycle, not one (`risk_rate_uniform`). | The specification holds an event for one cycle when the event issued before it names the same instrument, and random traffic over 1,024 instruments meets that case about once in a few hundred events. |
| A reset of the gate alone loses every request that is inside the gate at the time, with no answer, and forgets every order and position. | This is the specified behaviour. Reset the source with the gate, or let it cancel by slot, and reload the limits and positions. |
| A second QUERY written before the first one's result has arrived sees STATUS bit 2 set by the first result. | Software must wait for STATUS bit 2 before writing the next QUERY, as the interface specification says. |
| The port checker of the gate's testbench stops checking the exposure of a side whose source sends a second request before the first is answered, until a cancel or a reset clears the side. | The checker keeps a small shadow of each side and cannot tell which of two waiting requests a reject answers. The reference model checks every such case exactly. |
| While a refusal of the gate lasts (a long limit or the kill), the quote engine requotes the refused side about every 30 cycles (`tmq_risk_chain_tb`). | This is the engine's specified behaviour. It adds message load between the engine and the gate, not at order entry. |
| The order-entry engine is not laid out, its routed netlists are not proved equivalent, no gate-level run was made of it, and it is not released. | Its specification, RTL, tests, proofs, mutants and coverage are in place; layout, equivalence, the gate-level run and the release are the next steps. |
| The reset from a block's synchronizer to its units' `rst_ni` ports is timed in no layout. Each unit layout times its own reset tree from that port, for recovery and removal at both corners. | No block is laid out as a whole, and synthesis leaves reset nets unbuffered. The stretch in the top is given the port budget of 347.8 ps (`syn/README.rst`). |
| An order-entry session whose peer's window is closed with no data outstanding is never ended for unanswered probes. | Retries are counted only at retransmission expiries, which need data outstanding. |
| No order-entry test drives an exchange's own CANCELED that crosses the commit of the side's CANCEL within a few cycles, or one that arrives after the CANCEL's reject verdict but before its removal reaches the order table. | The reference model decides whether a CANCEL was sent at its frame's end, so such a race can be judged differently by the model and the block. |
| The order-entry testbench counts a window update (cover bin `window_update`) against the MSS register, not the session's MSS. | The cover module reads the register, while the rule of the interface specification names the session's MSS, which a peer's smaller MSS option lowers. |
| The order-entry exchange model checks new data against the largest window edge it has ever offered, so it would not catch new data sent past a window that has since shrunk. | The specification sends new data only within the window last taken from the peer. The window tests (`oe_window_below_message_update_lost` and the three beside it) check that bound themselves, and no other test does. |
| Before repair, synthesis of the order-entry engine reports -21.2 ps from the request port (`req_i`) into a session's retransmission timer, and -14.1 ps into another session's delayed-ACK timer (`make synth-oe`). | The paths start after the port's input budget of 347.8 ps. The layout estimate, which buffers such paths, gives 1,435 ps against the 1,739 ps clock, and the engine is not laid out yet. |
| An order-entry session holds one owed RST. A second RST owed before the first is picked replaces it, so while the transmit unit serves other sessions an ABORT's RST can be replaced by the answer to a segment applied in CLOSED, and of two segments for a closed session only the last is answered. | An RST owed since the started one was picked is kept (`rst_owed_since_chosen` in the session unit's testbench), but no test fills the slot twice before a pick. |
| The interface specification does not say where a software message (SW_SEND) lands in a session's queue relative to order requests still inside the orders pipeline. | `oe_small_windows_random` keeps requests 16 cycles away from a SEND, so no test depends on the order. |
| `oe_small_windows_random` leaves the exchange's own cancels off. | The reference model applies answers only once they are acknowledged, so it cannot tell whether an exchange's CANCELED came before or after the CANCEL went out. |
| The order-entry answer proof shows at most one answer per request, bounded at depth 12 at one instrument, and not that every request is answered. | The solver's time grows about fourfold a step past step 10. The top-level tests check that every request gets exactly one answer. |
| Mutant row 120 of the order-entry engine (the send queue's removal pick defaulting to another session) survives its test without a closed proof, and is listed in `dv/mutants/known_survivors.txt`. | It changes the removal event only while the event is not valid, which the orders unit never reads. An eqy run proves 4,232 of 4,234 partitions equal, and the two left are the event's session bits. |
| Rows 109 and 124 of the order-entry engine are proved equivalent at four sessions only. | The specification allows fewer sessions, where both faults are real, and no test runs a build of fewer than four sessions. |
| A CANCEL that follows a rejected CANCEL of the same side is rejected IN_FLIGHT until the first one's removal has passed the order table, and so is any request of a side while eight such removals are outstanding. | Both cancels name the same live order, so the first removal would otherwise clear the second cancel's flight. The interface specification states the exception. |
| The order-entry messages model is cut down to finish within five minutes: no timeouts while segments are in flight, one loss a run, no duplication by the network, no ABORT or exchange RST at any time, segments of one word, no orders after the connection opens, no reconnection, and no liveness check. A liveness violation that a smaller variant reported after a FIN lost in FIN_WAIT_1 was not analysed. | The full model passed 28 million states at five minutes without finishing. The transmit model does check liveness. |
| A session in SYN_SENT accepts a SYN-ACK that arrives before its SYN has gone out. | Only a duplicate SYN-ACK of an earlier connection with the same ports can do this. The session proof rules it out by an assumption. |
| The decoder's record of an inbound protocol error (type and length) is not readable by software. | Software sees the error as the session's last error and in the PROTOCOL_ERRORS counter. |
| The checker that states the order-entry proofs' properties as concurrent assertions (`dv/oe/tb/tmq_oe_formal_props.sv`) is bound only in the simulator's top-level runs, not in the coverage build. | In the coverage build its snd_max check failed early in most tests, which was not analysed. |
