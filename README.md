# Trujillo-BISR

Trujillo-BISR is a memory built-in self-test and self-repair subsystem for up
to 1,024 embedded SRAMs in up to 32 clusters, each memory with up to four
spare rows and two spare columns. It marches the memories at speed, analyzes
their failing words in hardware with an exhaustive word-level analyzer, and
applies the repairs at once as soft repair. Repairs are read and loaded over
one repair chain per cluster.

All logic runs on one 400 MHz clock, with APB4 synchronous to it. Each memory
has a collar (`tj_collar`) placed next to it, outside `tj_top`. The memories
and the eFuse array are testbench models. The interface, registers and
algorithms are specified in `doc/interface.rst`.

```
                  +---------+      +----------+
  APB4 ---------->|         |      |          |
                  | tj_regs |<---->| tj_sched |<----> [tj_diag]
  JTAG -> [tj_tap]|         |      |          |
                  +---------+      +----------+
                                        |  launch, results, power
  eFuse <-> [tj_fuse] <-> [tj_boot]     |
                              |         |
  +---------------------------v---------v---------+
  | tj_cluster (one per cluster)                  |
  |   tj_march   ---> command bus ----------------+---> tj_collar ---> SRAM
  |   tj_bira x4 <--- registered lane mux <-------+---- tj_collar
  |   tj_rchain  ---> repair chain -------------->+<--> tj_collar shadow registers
  +-----------------------------------------------+
                     tj_top                          one collar per memory
  [ ] not built yet
```

## Features

- March engine per cluster with 32 elements of up to six operations, eight
  data backgrounds, fast-row or fast-column walks in physical order, exact
  pause elements and no idle cycle between elements.
- Up to four memories of one type tested in lockstep from one command stream.
- Spare test before the array test, so bad spares are never used.
- Word-level analyzer with 15 sub-analyzers, one failing word per cycle with
  any number of failing bits, must-repair handling, early exit, and
  replacement of committed spares that have gone bad.
- Soft repair, verify and retry rounds that drop spares failing only in use.
- Scheduler that launches groups across clusters within a power budget.
- Repair chain per cluster with a marker check of length and connectivity,
  and APB access for loading repairs from boot flash.
- APB4 registers with a 16-entry memory type table. The C header is
  `include/tj_regs.h`.

Not built yet: the JTAG TAP and IEEE 1687-style network (`tj_tap`), the fuse
controller (`tj_fuse`), the boot loader (`tj_boot`) and the diagnosis log
(`tj_diag`). See `doc/known_issues.rst`.

## Directory layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, file lists (`tj_min.f`, `tj_full.f`, `tj_collar.f`, `tj_chk.f`) |
| `rtl/chk/` | Assertion checkers bound to the units |
| `dv/model/` | Transaction-level model and the exhaustive repair solver |
| `dv/tb/` | Top-level testbench, memory model and tests |
| `dv/unit/` | Unit testbenches |
| `dv/tests/cases/` | Test lists and the known-failure list |
| `dv/mutants/` | Mutant draw and run scripts |
| `doc/` | Interface specification, design review, known issues |
| `include/` | C register header |
| `syn/` | Synthesis and layout configuration |

## Build and test

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, GNU make and
Python 3.

```
make lint     # Verilator -Wall and slang on the reduced build and the collar
make elab     # Yosys: no latch, loop, undriven or multiply driven net
make test     # every unit and top-level test
make mutants  # the mutant table, each row against its test
make accept   # 2,000 seeded chips against the model and the solver (outside CI, about 40 minutes)
make full-count  # 32 clusters of two memories (outside CI, its build takes about 20 minutes)
```

CI runs `bash .ci/run`, which checks the tools and calls `make ci` (lint, elaboration, tests and
mutants). Results
are written under `build/`, and the last line of a run counts passes and
failures. Tests listed in `dv/tests/cases/known_failures.list` are expected to
fail and are also listed in `doc/known_issues.rst`.

## Build options

| Parameter | Default | Unit |
|---|---|---|
| `HAS_TAP` | 1 | JTAG TAP and network |
| `HAS_FUSE` | 1 | Fuse controller and boot loader |
| `HAS_DIAG` | 1 | Diagnosis log |

A left-out unit keeps its ports, drives them idle and its registers read
zero. Without the TAP the chip is reached over APB only. Without fuses,
repairs are loaded over the APB chain access and released with
`CTRL.RELEASE`. The default build does not elaborate until the four missing
units are built, so CI builds only the reduced build (all three options off).

## Measured results

Figures from the fixed-seed runs of `make test` and from `make synth-bira`. The analyzer timing is
taken after synthesis and before placement, with an ideal clock, 500 ps input and output delays and
the reset excluded, so it is an early figure and not a sign-off result.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| March fill, 10N march on 8,192 x 144 mux 16 | at least 99.9% of cycles | 100% (81,920 operations in 81,920 cycles) | `make test` (march_fill) |
| Test time, MIX_A | at most 115% of the model's bound | 103.6% (5,305 against 5,120 cycles) | `make test` (test_time) |
| Test time, MIX_B | at most 115% of the model's bound | 112.3% (18,405 against 16,384 cycles) | `make test` (test_time) |
| Test time, MIX_C | at most 115% of the model's bound | 105.5% (72,175 against 68,438 cycles) | `make test` (test_time) |
| tj_bira setup slack at 400 MHz, ASAP7 slow corner | no negative slack | +884 ps before placement | `make synth-bira` |
| Verdicts of 2,000 seeded chips (26,000 memories) | every memory agrees with the model and the solver | 0 disagreements | `make accept` |
| Full cluster count, 32 clusters of two memories | every test passes | 6 of 6 pass (run one by one with the target's build flags; the target has not been run end to end) | `make full-count` |
| Timing of the full design at 400 MHz | no negative slack | not run | `make synth` (not written yet) |
| Layout per unit | routed, no DRC, no negative slack | not run | `make pnr` (not written yet) |
| Boot to repair-done, 1,024 memories, 150 records | at most 6,000 cycles | not built | |
