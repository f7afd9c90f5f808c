# Tamarack-MMQG

Tamarack-MMQG is a market-making quote generator for 1,024 instruments, written in
SystemVerilog for ASAP7 at 575 MHz. It takes three-level top-of-book updates and fills,
and it sends inventory-skewed, tick-legal, non-crossing two-sided quotes as new, replace and
cancel requests. One book update is accepted every cycle, and every update passes one
fixed-latency pipeline of seven units. The whole engine, AXI4-Lite port included, runs on
one clock.

```
                 +-----------+        +------------+        +------------+
 book (448) ---->|  ingress  |------->| fair value |<------>| reciprocal |
                 +-----------+        +------------+        +------------+
                       |                     |
                       v                     v
                 +-------------------------------+
 fill (64) ----->|      inventory and skew       |
                 +-------------------------------+
                                 |
                                 v
                 +-------------------------------+        +------------+
                 |      tick and constraint      |------->|   quote    |----> request (128)
                 +-------------------------------+        |  decision  |<---- ack (64)
                                                          +------------+
                 +-------------------------------+
 AXI4-Lite <---->|   configuration and commit    |----> records, bank select,
                 +-------------------------------+      generation and kill to every unit
```

## Features

- Book, fill, request and ack streams with valid and ready, and a 32-bit AXI4-Lite
  configuration port, all on one clock.
- Sequence-gap and stale detection per instrument, with forwarding between back-to-back
  updates of one instrument.
- Fair value from the mid, the level-1 microprice or a depth-weighted microprice over three
  levels, through a piecewise-quadratic reciprocal.
- Position from fills, reservation price skewed by position, and a half-spread that widens
  with the position, with soft and hard limits.
- Up to four price bands per instrument with their own ticks, post-only clamping, a price
  collar and lot rounding.
- Replace thresholds, one request in flight per side, and per-instrument and global token
  buckets.
- Per-instrument records committed atomically under a generation number, and a global kill.

## Running

You need the tools listed in [tools/README.rst](tools/README.rst). From the top of the
repository:

| Command | What it does |
|---|---|
| `make test` | The reciprocal's exhaustive sweep and the top-level test list, ending with the line `N passed, N failed`. |
| `make lint` | Verilator `-Wall` and slang on every shipped build. |
| `make elab` | Elaboration of the whole design by the synthesis tool's lint, which refuses latches, loops and undriven or multiply driven nets. |
| `make formal` | The SymbiYosys proofs in `formal/`. |
| `make coverage` | Line and branch coverage of the RTL from the top-level test list. |
| `make mutants` | Each row of `dv/mutants/table.csv` planted in a copy of the RTL and run against its test. |
| `make synth` | Synthesis of the full-size design at the slow corner and 575 MHz, with reports in `build/synth`. |
| `make clean` | Removes `build`. |

CI runs `.ci/run`, which calls `make lint test elab formal coverage mutants`. Every output goes
into `build`, which is not kept under version control.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers and the behaviour seen at them. |
| `doc/design.rst` | Units, pipeline stages, storage and the synthesis result. |
| `doc/design_review.rst` | Failing cases found in the plan and the test that covers each. |
| `include/tmq_regs.h` | Register offsets and fields for software. |

## Measured results

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Latency from the book handshake to the first request beat, unthrottled | 24 cycles | 24 cycles worst, 23 for a lone update (`latency_unthrottled`) | `make test` |
| Sustained rate, uniform over 1,024 instruments | 1 update per cycle | 20,013 updates in 20,013 cycles (`throughput_uniform`) | `make test` |
| Sustained rate, half the traffic on one instrument | 1 update per cycle | 20,013 updates in 20,013 cycles (`throughput_hot`) | `make test` |
| A commit governs every update accepted this many cycles after it | 8 cycles | 1 cycle (`commit_update_offsets`) | `make test` |
| Kill blocks new and replace beats | within 4 cycles | no new or replace beat valid 4 or more cycles after the kill's handshake (`kill_under_backpressure`, `random_kill`) | `make test` |
| Reciprocal error over all 65,536 operands | within 2^-16 | all within, worst exactly 2^-16 at the operand 1.0 (`tmq_recip_tb`) | `make test` |
| Clock at the slow corner | 575 MHz (1,739 ps) | 1,530 ps by the layout estimate of synthesis, -103 ps worst slack before repair | `make synth` |
| Cells and area | | 302,327 cells, 189,507 um2 with the RAM macros | `make synth` |
| Line and branch coverage of the RTL | 90% | lines 98.3%, branches 99.1% | `make coverage` |
| Mutants caught | 30 of 30, at most two waived | 23 killed, 5 proved equivalent, 2 waived with reasons (`dv/mutants/table.csv`) | `make mutants` |
| Formal proofs | constraint unit and in-flight tracking | Constraint unit (grid, post-only, ordering, collar, range) at 4-bit prices by k-induction of depth 10, decision unit (one request per side, no slot lost, ack handling, request stream, kill bound, no cancel dropped) at 2 instruments and 4 slots by k-induction of depth 6 | `make formal` |

## Known issues

| Issue | Reason |
|---|---|
| An update whose new or replace is blocked by a fill after its snapshot is not retried while the book stays quiet, so the old quote stays live until the next update. | Retrying needs the last book of each instrument kept and replayed through the pipeline, which is not built. `update_meets_fill_quiet_book` shows the behaviour. |
| The 64 request slots cap the engine at 60 unacknowledged new or replace requests, so with slow acks most of a market-wide move is throttled, and a kill of many live quotes takes several round trips. | Tracking every side in RAM is not built. `cancel_owed_slots_full` shows the cap. |
| Timing is known only from synthesis. The worst slack before repair is -103 ps, on nets of high fan-out that the layout estimate meets. | Layout, the equivalence check of the netlists and the gate-level simulation from unknown values have not been run, and the Makefile has no target for them yet. |
| The cycle count behind the instrument buckets wraps after 2^48 cycles (about 5.7 days), after which a bucket can stay empty for up to one wrap. | Reset the engine at least once in that time. |
| The mutant draw put no row in the ingress or the reciprocal. | The 30 rows were drawn once at random over all units, and later draws only add rows. |
| ERROR instrument cannot be raised at the full size. | Commands decode the instrument from 10 bits, which cannot name an instrument of 1,024 or more. |
| The coverage build compiles the C++ at -O0. | At higher optimization the compiler did not finish the inlined testbench in 30 minutes. |
| The proofs hold at reduced sizes only (4-bit prices, 2 instruments with 4 slots), and at 8 instruments with 16 slots the decision proof stayed undecided. | k-induction at larger sizes did not finish. Wider runs (6-bit prices, 4 instruments with 8 slots) pass with `FORMAL_TASKS="prove prove_wide cover"`. |
| The decision harness's property that a decided cancel is never dropped has no concurrent twin in the RTL, so simulation does not check it. The other harness properties have concurrent assertions of the same kind in the decision RTL (one slot per side, free count, a slot freed only by its own ack, request held until ready, kill bound), which were not compared with the harness one by one. | Not written yet. |
