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
| `make lint test elab` | Lint of every shipped build, the unit and top-level tests, and the elaboration check. CI runs exactly this. |
| `make synth` | Synthesis of the full-size design at the slow corner and 575 MHz, with reports in `build/synth`. |
| `make coverage` | Line and branch coverage of the top-level test list. |
| `make formal` | Formal proofs of every harness in `formal`. |
| `make mutants` | Runs each row of `dv/mutants/table.csv` against its test, on a copy of the RTL. |
| `make clean` | Removes `build`. |

Every output goes into `build`, which is not kept under version control.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers and the behaviour seen at them. |
| `doc/design.rst` | Units, pipeline stages and storage. |
| `doc/design_review.rst` | Failing cases found in the design and how each is covered. |

## Measured results

| Target | Specification | Measured | Make target |
|---|---|---|---|
| Latency from the last book beat to the first request beat, unthrottled | 24 cycles | not measured yet | `make test` |
| Sustained rate, uniform over 1,024 instruments | 1 update per cycle | not measured yet | `make test` |
| Sustained rate, half the traffic on one instrument | 1 update per cycle | not measured yet | `make test` |
| Commit governs every update accepted after it | 8 cycles | not measured yet | `make test` |
| Kill blocks new quotes | 4 cycles | not measured yet | `make test` |
| Reciprocal error over all 16-bit operands | 2^-16 | not measured yet | `make test` |
| Worst negative slack at 575 MHz, slow corner | 0 | not measured yet | `make synth` |
| Cells and area | | not measured yet | `make synth` |
| Line and branch coverage | 90% | not measured yet | `make coverage` |
| Mutants caught | 30 | not measured yet | `make mutants` |

## Known issues

No known issues are listed yet.
