# Trujillo-BISR

Trujillo-BISR 1.1 is a memory built-in self-test and self-repair subsystem
for up to 1,024 embedded SRAMs in up to 32 clusters, each memory with up to
four spare rows and two spare columns. A memory type can split its spare
rows into two or four row segments, each of which repairs part of any row.
It marches the memories at speed,
analyzes their failing words in hardware with an exhaustive word-level
analyzer, applies the repairs at once as soft repair, records them in a
4,096-bit eFuse store over up to four passes and loads them back at every
power-on.

All logic runs on one 400 MHz clock, with APB4 synchronous to it, except the
JTAG TAP on its own clock. Each memory has a collar (`tj_collar`) placed next
to it. The collars of a cluster connect to that cluster's controller
(`tj_cluster`), its own block placed among its memories, and each cluster
reaches the hub (`tj_top`) over a narrow registered link with 0 to 4
`tj_link_pipe` stages per direction. The memories and the eFuse array are
testbench models. Ports, links, registers and algorithms are specified in
the interface specification (`doc/interface.rst`).

```
  JTAG --> tj_tap ==(handshake)==+
  APB4 ---------------------> tj_regs <--> tj_sched
                                 |  |         |
  eFuse <--> tj_fuse <--> tj_boot|  +---------|-------------------> tj_diag (512-entry log)
                                 |            |  launch,            ^
                                 |            |  results, power     |  diagnosis words
                                 |            |                     |
               +-----------------+------------+---------------------+---+
               | hub link port x N_CLUSTERS (tj_top ends here)          |
               +-------------------------+------------------------------+
                                         | link: 40-bit beats + chain bit per direction
                               tj_link_pipe (0 to 4 stages each way)
                                         |
  +--------------------------------------v-----------------------------------+
  | tj_cluster x N_CLUSTERS: link port, program copy, group sequencer        |
  |   tj_march   ---> command bus ---------------------> tj_collar ---> SRAM |
  |   tj_bira x4 <--- lane register <--- responses <---- tj_collar           |
  |   tj_rchain  ---> repair chain ----------------------> collar shadows    |
  +--------------------------------------------------------------------------+
```

## Features

- March engine per cluster with 32 elements of up to six operations, eight
  data backgrounds, fast-row or fast-column walks in physical order, exact
  pause elements and no idle cycle between elements.
- Up to four memories of one type tested in lockstep from one command stream.
- Spare test before the array test, so an uncommitted spare found bad is
  never allocated.
- Word-level analyzer with 15 sub-analyzers, one failing word per cycle with
  any number of failing bits, must-repair handling, early exit, and
  replacement of a committed spare that has gone bad by a free spare of
  higher index.
- Soft repair, verify and retry rounds that drop spares failing only in use.
- Row segments: a type can split each spare row into two or four row
  segments, each a repair element of its own that replaces an equal part of
  any row at any column position, so a defect along part of a row costs one
  element. Types
  without row segments behave as in release 1.0.
- Scheduler that launches groups across clusters within a power budget, with
  each group's power reserved from before its launch message leaves the hub
  until after its completion message has arrived.
- Hub-cluster links with a start handshake (epochs, retry, cluster reset
  detection), fault reporting and no dependence on the stage count. The
  protocol is model-checked with Murphi (`make model`).
- Repair chain per cluster, shifted by the hub over the link at most every
  other cycle, with a shadow clear, a length check inside the cluster (or,
  for the boot load, a pace held to exactly every other cycle) and an
  out-stream check that reject any length error, any stuck chain bit and a
  stuck shift enable, and APB access for loading repairs from boot flash.
- eFuse controller with triple-count headers, CRC-16 passes, overflow
  refusal before any bit is blown, timed program pulses with read-back, and
  commit of the programmed spares.
- Power-on loader that checks every pass, merges up to four passes from one
  shared store in chain order, and loads every chain at the same pace from
  the same start cycle.
- IEEE 1149.1 TAP controller with register access and an IEEE 1687-style
  network of one segment-insertion bit per cluster. It has no boundary-scan
  register, so EXTEST, SAMPLE and PRELOAD are not provided.
- Fail log of 512 raw failing words with an exact overflow count.
- APB4 registers with a 16-entry memory type table. The C header is
  `include/tj_regs.h`.

## Directory layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, file lists (`tj_min.f`, `tj_full.f`, `tj_collar.f`, `tj_chk.f`, `tj_chk_full.f`) |
| `rtl/chk/` | Assertion checkers bound to the units |
| `dv/model/` | Transaction-level model, the exhaustive repair solver and the Murphi link model |
| `dv/formal/` | SymbiYosys proofs and their harnesses |
| `dv/tb/` | Top-level testbench, memory model and tests |
| `dv/unit/` | Unit testbenches |
| `dv/tests/cases/` | Test lists and the known-failure list |
| `dv/fourstate/` | Four-state boot and type table testbench, its link responder and driver |
| `dv/netlist/` | Netlist checks: the parameter printer, the Icarus reset testbench and their driver |
| `dv/mutants/` | Mutant draw, run and proof scripts |
| `doc/` | Interface specification, design review, test plan, formal proofs, mutants, known issues |
| `include/` | C register header |
| `syn/` | Synthesis and layout configuration |

## Build and test

The flow needs Verilator 5.052, slang, Yosys with `read_slang`, Icarus
Verilog 13, SymbiYosys with Yices and Bitwuzla, eqy, GNU make, Python 3,
ccache, lcov and OpenOCD. `make model` also needs rumur, and the synthesis
and netlist targets need the OpenROAD flow scripts in `$FLOW_HOME`.

```
make lint     # Verilator -Wall and slang on both builds, the cluster, the collar and the link pipe
make elab     # Yosys: no latch, loop, undriven or multiply driven net
make test     # every unit and top-level test, on both builds, and make test-4state
make test-4state # boot loads and reset type table of a generic tj_top netlist in Icarus from X
make coverage # the tests built with coverage; lines and branches of rtl/ and the cover points
make formal   # SymbiYosys proofs of dv/formal/ (doc/formal.rst)
make mutants  # the mutant table, each row against its test
make mutant-proofs # the eqy proofs of the rows settled by proof, without their tests
make model    # Murphi model of the hub-cluster link (outside CI)
make accept   # 2,000 seeded chips against the model and the solver (outside CI)
make boot-full # the boot tests at full size, 32 clusters of 32 memories (outside CI, run on every release commit)
make sweep    # abort_estimate at every offset outside CI, where CI runs every third
make pause-max # pause_max with pauses of 2^24 - 1 cycles, about five CPU hours (outside CI)
make full-count # 32 clusters of two memories, a long compile (outside CI)
make synth    # tj_collar, tj_cluster and tj_top through synthesis and timing (outside CI)
make synth-bira  # tj_bira alone through synthesis and timing (outside CI)
make synth-sched # tj_sched alone at full size, between registers (outside CI)
make netlist-test # one_cluster on the synthesized tj_top and tj_cluster netlists (outside CI)
make netlist-x    # the same netlists reset from X in Icarus, every control output known (outside CI)
make pnr      # each block placed and routed at the slow and fast corners (outside CI)
make pnr-same-<block> OLD=<commit> # whether a block's logic is the one laid out at that commit (outside CI)
```

CI runs `bash .ci/run`, which installs what is missing and calls `make ci`
(lint, elaboration, formal, the tests with the coverage check, and mutants). Results are written under `build/`,
and the last line of a run counts passes and failures. The three memory
mixes run in the default build only. A test that reaches no optional unit
runs in one build only, and the build without options keeps its
APB chain load and release, the refused accesses to left-out units, its
reset tests and a random flow test. The full-size build (32 clusters of 32
memories, every option on) is not in CI. make boot-full runs its boot
tests at 0, 2 and 4 link stages, and the loader's unit budget cases at 32
clusters run in CI. Tests listed in
`dv/tests/cases/known_failures.list` are expected to fail and are also listed
in `doc/known_issues.rst`.

## Build options

| Parameter | Default | Unit |
|---|---|---|
| `HAS_TAP` | 1 | JTAG TAP and network |
| `HAS_FUSE` | 1 | Fuse controller and boot loader |
| `HAS_DIAG` | 1 | Diagnosis log |

A left-out unit keeps its ports, drives them idle and its registers read
zero, and a write to them gets PSLVERR and ERR_NOT_BUILT. Without the TAP the chip is reached over APB only. Without fuses,
repairs are loaded over the APB chain access and released with
`CTRL.RELEASE`. CI tests the default build and the build with all three
options off.

## Measured results

Figures from the fixed-seed runs of `make test`, from the synthesis
targets and from `make pnr`. Synthesis timing is taken before placement at
the slow corner, with the reset excluded, so it is an early figure and not a
sign-off result. The full-size figures of tj_cluster, tj_top and tj_sched
come from synthesis only. Every figure below was measured on the RTL of
this version, except where a row names an older commit, and such a row
says the run was not repeated. Release 1.0 is commit 20b543f, and a row
that names it or an earlier commit was measured before row segments were
added. Test time is measured with two link stages
in each direction.

| Figure | Target | Result | Measured by |
|---|---|---|---|
| March fill, 10N march on 8,192 x 144 mux 16 | at least 99.9% of cycles | 100% (81,920 operations in 81,920 cycles) | `make test` (march_fill, in the `.ci/run` of 6b9a540) |
| Test time, MIX_A | at most 115% of the model's bound | 104.3% (5,341 against 5,120 cycles) | `make test` (test_time, in the `.ci/run` of 6b9a540) |
| Test time, MIX_B | at most 115% of the model's bound | 112.9% (18,500 against 16,384 cycles) | `make test` (test_time, in the `.ci/run` of 6b9a540) |
| Test time, MIX_C | at most 115% of the model's bound | 105.7% (72,320 against 68,438 cycles) | `make test` (test_time, in the `.ci/run` of 6b9a540) |
| Boot to repair-done, 1,024 memories, 150 records in four passes, fuse answer in four cycles | at most 6,000 cycles at 0, 2 and 4 link stages | loader's unit budget cases with 2,112-bit chains: 2,554 to 5,550, 2,562 to 5,558 and 2,570 to 5,566 cycles at 0, 2 and 4 stages, and 2,784 to 5,794 at four stages with the array read every six cycles as behind the fuse controller; top level with 879-bit chains and types that differ between clusters: 3,272, 3,258 and 3,320 cycles at 0, 2 and 4 stages, on dad1437, release 1.0's RTL (not repeated) | `make test` (unit_boot budget cases), `make boot-full` (boot_accept) |
| Reset during the boot, then reboot, 1,024 memories | every repair register equals the model's merge | equal after each of five resets, a hub reset alone and a cluster reset alone at 0, 2 and 4 stages, every reboot within 3,316 cycles, on dad1437, release 1.0's RTL (not repeated) | `make boot-full` (boot_reset) |
| Boot staging | at most 4 kbit | 3,973 bits of fuse data and records at 32 clusters | count from the RTL |
| Verdicts of 2,000 seeded chips (26,000 memories) | every memory agrees with the model and the solver | build without TAP, fuses and diagnosis: all 2,000 chips, 0 disagreements; fuse build: all 2,000 chips, 0 disagreements, 1,558 fuse passes programmed, decoded and rebooted with every check passing, on d857bcf, release 1.0's RTL (not repeated) | `make accept` |
| Line and branch coverage of rtl/, each line and branch counted once | at least 90% each | 99.7% of lines (4,712 of 4,728), 98.2% of branches (1,985 of 2,022) | `make coverage` (in the `.ci/run` of 6b9a540) |
| Test plan cover points | every point hit | 156 of 156 | `make coverage` (in the `.ci/run` of 6b9a540) |
| Formal proofs | every property proved | all 19 tasks pass, some of them bounded (see the known issues) | `make formal` (in the `.ci/run` of 6b9a540) |
| tj_bira setup slack at 400 MHz | no negative slack | +902 ps, hold +95 ps | `make synth-bira` |
| tj_collar, 8,192 x 144, latency 3, 4 + 2 spares | no negative slack | 2,471 cells, +1,447 ps, hold +100 ps, on dac671d, whose collar is release 1.0's (not repeated) | `make synth-collar` |
| tj_cluster at 32 memories | no negative slack | 159,453 cells, +1,288 ps, hold +75 ps, on 00aeb65, whose cluster RTL is release 1.0's except for a package function the cluster does not use (not repeated) | `make synth-cluster` |
| tj_top at 32 clusters, every option on | no negative slack | 590,017 cells, +678 ps, hold +55 ps, on the RTL of 00aeb65 (not repeated) | `make synth-top` |
| tj_sched alone at full size (32 x 32, every option on) | no negative slack | 99,345 cells, +606 ps (hold +74 ps), on dad1437, release 1.0's RTL (not repeated) | `make synth-sched` |
| Synthesized tj_top and tj_cluster, small configuration with every option, one top-level test | passes | one_cluster_s4 passes, 108,819 cycles, the same cycles, port sections (133), operations (231,068) and APB transfers (4,174) as on the RTL, on 393c149, release 1.0's RTL (not repeated) | `make netlist-test` (outside CI) |
| Same netlists reset from X in Icarus | every control output known | none X or off its reset value in 8 reset cycles, none X in the 1,000 cycles after, on 393c149, release 1.0's RTL (not repeated) | `make netlist-x` (outside CI) |
| Link protocol model (one hub port, one cluster, resets, stray beats, answer time-out) | no error | no error in 3,197,110 states, 96 s on two threads on a loaded machine (the link protocol is unchanged in this version) | `make model` (outside CI) |
| Mutant table (33 one-line faults) | every row killed, or proved equivalent by eqy, at most two waived | 32 killed and M03 proved by eqy, none waived | `make mutants` (in the `.ci/run` of 6b9a540) |
| Layout of each block, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | met by the 20 blocks routed (Layout below), tj_cluster among them flat with stand-ins for its analyzers and tj_sched whole, every one with the logic of release 1.0: tj_sched and tj_hub_link laid out on fd1c42c and the other 18 on older commits, each of which `make pnr-same` shows to have it. Row segments change 13 of the blocks, which have not been laid out again, and make pnr as one command has not passed (see the known issues) | `make pnr-<block>`, `make pnr-same-<block>` |
| CI time on eight cores | about 30 minutes | 29 min 43 s for a clean clone of 6b9a540 (496 passed, 0 failed, exit 0), empty HOME, cold compiler cache, the missing apt packages installed in the run | `.ci/run` |
| CI time on two cores | at most 90 minutes, with 15 minutes to spare | not measured on this version (see the known issues). 71 min 36 s for a clean clone of dad1437, release 1.0's code and tests, pinned to two cores with taskset, empty HOME, cold compiler cache | `.ci/run` |
| CI of this version | every check passes | 496 passed and 0 failed for a clean clone of 6b9a540, and the run exits 0: 29 min 43 s on eight cores, empty HOME, cold compiler cache, build folder 4.8 GB at the end | `.ci/run` |

### Layout

`make pnr` takes each block through the stock OpenROAD flow on ASAP7 with
the config and SDC of `syn/block/`, which `make synth` also uses. Every
port has its own minimum and maximum delay, the resets included, clk runs at
2.5 ns and tck at 20 ns, and every block is timed after routing at the slow
(WC) and fast (BC) corners. `syn/pnr_report.py` reads the figures from the
flow's reports. A block must stay under 40,000 cells, so:

- tj_collar is laid out whole at its largest geometry.
- tj_bira is laid out alone, routed only up to M5 under its own power
  ring as a block placed as a macro would be. The cluster is not laid out
  with its analyzers in place (see the known issues).
- tj_cluster is laid out flat at two memories (pnr-cluster_flat). Its four
  analyzers and its diagnosis buffer keep it past 40,000 cells at any size,
  so in this layout they are register stand-ins
  (`syn/cluster/tj_bira_fold.sv`, `syn/cluster/tj_cluster_diag_fold.sv`)
  built on one fold register (`syn/cluster/tj_fold.sv`). Every input of a
  stand-in ends in a flop and every output starts at one, as the
  analyzer's outputs do. The layout holds the cluster's own logic
  (lane register, command register, diagnosis push) with tj_cluster_rx,
  tj_cluster_link, tj_group_seq, tj_march and tj_rchain. It routed with no
  router DRC violation and no negative slack at either corner.
- tj_cluster_diag, tj_rchain, tj_cluster_rx, tj_cluster_link (at 32
  memories) and tj_link_pipe are also laid out alone.
- tj_group_seq and tj_march are laid out together. Their 2,914 port bits
  do not fit around a die of their size, so the shell
  (`syn/cluster/tj_seq_march_syn.sv`) loads every unit input from eight
  registered shift lanes and folds every output into eight registered XOR
  shift lanes. The block has 18 pins, synthesis keeps both units whole,
  and their paths are timed between registers.
- tj_top with every option on has 126,763 cells even at two clusters of
  four memories, so the hub is laid out unit by unit, each through a
  flat-port shell in `syn/hub/` at two clusters of four memories. tj_tap
  holds both clock crossings, which the SDC bounds to one clk period. As
  IEEE 1149.1 times them, tms and tdi are constrained from the falling
  edge of tck and tdo and tdo_en to the rising edge, so each path has half
  a tck period less its 4 ns external delay. The worst of them, tdo_en,
  has +5,697 ps at WC. The pin-heavy shells get a lower utilization so
  their pins fit around the die.
- tj_sched is laid out whole through its shell at two clusters of four
  memories, synthesized flat (pnr-sched), which also places the
  repair-done flop and the OR gates that tj_top's wiring leaves to it.
  Its comparator, scan and timing units are also laid out alone.
- tj_top itself is only wiring between its units. The repair-done flop
  and the OR gates of the chain owner and the link error sit in tj_sched.
  make pnr first synthesizes tj_top with its hierarchy kept and fails if
  it holds a cell of its own (top-wiring-min and top-wiring-full).

Cells are the standard cells after routing, tap cells and buffers
included. The commit column names a commit whose RTL, shell and layout
settings the block was laid out from. Every row is of release 1.0's RTL
(20b543f): for every block whose row names an older commit,
`make pnr-same-<block> OLD=<commit>` synthesized the block at that commit
and on release 1.0 to generic gates, with the slang options that
`syn/block/config.mk` gives the flow, and the two netlists were the same
text. Row segments change the logic of 13 of the 20 blocks, which have not
been laid out on this version (see the known issues). top-wiring-min and
top-wiring-full pass on this version.

| Block | Size | Corner | Cells | Area (um^2) | Utilization | Setup WNS (ps) | Hold WNS (ps) | Router DRC | Commit | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|
| tj_collar | 8,192 x 144, latency 3, 4 + 2 spares | WC | 3,369 | 434 | 47% | +1,343 | +31.2 | 0 | 389eb7a | `make pnr` (pnr-collar) |
| tj_collar | 8,192 x 144, latency 3, 4 + 2 spares | BC | 3,369 | 434 | 47% | +1,412 | +44.0 | 0 | 389eb7a | `make pnr` (pnr-collar) |
| tj_bira | alone, as a macro routed up to M5 | WC | 22,447 | 2,815 | 41% | +829 | +43.6 | 0 | 321f209 | `make pnr` (pnr-bira) |
| tj_bira | alone, as a macro routed up to M5 | BC | 22,447 | 2,815 | 41% | +1,494 | +46.9 | 0 | 321f209 | `make pnr` (pnr-bira) |
| tj_cluster, flat | 2 memories, analyzers and diagnosis buffer as register stand-ins | WC | 23,898 | 3,374 | 43% | +1,244 | +40.6 | 0 | 3abb5c2 | `make pnr` (pnr-cluster_flat) |
| tj_cluster, flat | 2 memories, analyzers and diagnosis buffer as register stand-ins | BC | 23,898 | 3,374 | 43% | +1,607 | +34.5 | 0 | 3abb5c2 | `make pnr` (pnr-cluster_flat) |
| tj_group_seq with tj_march | shift-lane shell, 18 pins | WC | 11,867 | 2,250 | 42% | +1,362 | +44.3 | 0 | 0576a00 | `make pnr` (pnr-sequencer) |
| tj_group_seq with tj_march | shift-lane shell, 18 pins | BC | 11,867 | 2,250 | 42% | +1,744 | +27.6 | 0 | 0576a00 | `make pnr` (pnr-sequencer) |
| tj_rchain | as built | WC | 794 | 95 | 43% | +1,724 | +51.8 | 0 | 281572f | `make pnr` (pnr-rchain) |
| tj_rchain | as built | BC | 794 | 95 | 43% | +1,874 | +48.8 | 0 | 281572f | `make pnr` (pnr-rchain) |
| tj_link_pipe | 4 stages | WC | 434 | 81 | 50% | +1,743 | +27.1 | 0 | 3512083 | `make pnr` (pnr-pipe) |
| tj_link_pipe | 4 stages | BC | 434 | 81 | 50% | +1,883 | +33.6 | 0 | 3512083 | `make pnr` (pnr-pipe) |
| tj_cluster_rx | as built | WC | 866 | 118 | 48% | +1,739 | +27.0 | 0 | 3512083 | `make pnr` (pnr-cluster_rx) |
| tj_cluster_rx | as built | BC | 866 | 118 | 48% | +1,881 | +49.2 | 0 | 3512083 | `make pnr` (pnr-cluster_rx) |
| tj_cluster_link | 32 memories | WC | 19,917 | 2,436 | 43% | +920 | +32.5 | 0 | 68e8617 | `make pnr` (pnr-cluster_link) |
| tj_cluster_link | 32 memories | BC | 19,917 | 2,436 | 43% | +1,237 | +50.9 | 0 | 68e8617 | `make pnr` (pnr-cluster_link) |
| tj_cluster_diag | as built | WC | 15,041 | 2,045 | 42% | +847 | +32.8 | 0 | c2fa9f3 | `make pnr` (pnr-cluster_diag) |
| tj_cluster_diag | as built | BC | 15,041 | 2,045 | 42% | +1,441 | +43.5 | 0 | c2fa9f3 | `make pnr` (pnr-cluster_diag) |
| tj_diag | 2 clusters, 12 fakeram7_256x32 | WC | 5,186 | 4,673 | 42% | +1,471 | +40.4 | 0 | 3512083 | `make pnr` (pnr-diag) |
| tj_diag | 2 clusters, 12 fakeram7_256x32 | BC | 5,186 | 4,673 | 42% | +1,730 | +1.1 | 0 | 3512083 | `make pnr` (pnr-diag) |
| tj_tap | 2 clusters | WC | 4,980 | 737 | 43% | +1,465 | +30.4 | 0 | f996214 | `make pnr` (pnr-tap) |
| tj_tap | 2 clusters | BC | 4,980 | 737 | 43% | +1,742 | +25.7 | 0 | f996214 | `make pnr` (pnr-tap) |
| tj_sched | 2 clusters of 4 memories, flat | WC | 38,128 | 4,632 | 41% | +552 | +58.3 | 0 | fd1c42c | `make pnr` (pnr-sched) |
| tj_sched | 2 clusters of 4 memories, flat | BC | 38,128 | 4,632 | 41% | +1,366 | +40.9 | 0 | fd1c42c | `make pnr` (pnr-sched) |
| tj_sched_cmp | as built | WC | 5,869 | 639 | 41% | +816 | +27.7 | 0 | 321f209 | `make pnr` (pnr-sched_cmp) |
| tj_sched_cmp | as built | BC | 5,869 | 639 | 41% | +1,476 | +43.4 | 0 | 321f209 | `make pnr` (pnr-sched_cmp) |
| tj_sched_scan | 2 clusters of 4 memories, empty type map | WC | 7,989 | 922 | 42% | +937 | +45.0 | 0 | d0bb004 | `make pnr` (pnr-sched_scan) |
| tj_sched_scan | 2 clusters of 4 memories, empty type map | BC | 7,989 | 922 | 42% | +1,518 | +41.7 | 0 | d0bb004 | `make pnr` (pnr-sched_scan) |
| tj_hub_chain with tj_hub_chain_mux | 4 memories per cluster | WC | 1,882 | 230 | 43% | +1,215 | +60.7 | 0 | c338020 | `make pnr` (pnr-hub_chain) |
| tj_hub_chain with tj_hub_chain_mux | 4 memories per cluster | BC | 1,882 | 230 | 43% | +1,365 | +52.9 | 0 | c338020 | `make pnr` (pnr-hub_chain) |
| tj_hub_link | as built | WC | 6,520 | 738 | 30% | +1,183 | +28.9 | 0 | fd1c42c | `make pnr` (pnr-hub_link) |
| tj_hub_link | as built | BC | 6,520 | 738 | 30% | +1,619 | +45.2 | 0 | fd1c42c | `make pnr` (pnr-hub_link) |
| tj_fuse | 2 clusters of 4 memories | WC | 8,077 | 1,035 | 41% | +1,249 | +47.1 | 0 | cd35803 | `make pnr` (pnr-fuse) |
| tj_fuse | 2 clusters of 4 memories | BC | 8,077 | 1,035 | 41% | +1,376 | +43.6 | 0 | cd35803 | `make pnr` (pnr-fuse) |
| tj_boot | 2 clusters of 4 memories | WC | 27,218 | 3,422 | 40% | +527 | +55.3 | 0 | c338020 | `make pnr` (pnr-boot) |
| tj_boot | 2 clusters of 4 memories | BC | 27,218 | 3,422 | 40% | +1,337 | +43.8 | 0 | c338020 | `make pnr` (pnr-boot) |
| tj_sched_time | as built | WC | 12,878 | 1,492 | 22% | +612 | +41.4 | 0 | a8043be | `make pnr` (pnr-sched_time) |
| tj_sched_time | as built | BC | 12,878 | 1,492 | 22% | +1,424 | +52.6 | 0 | a8043be | `make pnr` (pnr-sched_time) |
| tj_regs | 2 clusters of 4 memories | WC | 19,931 | 2,329 | 22% | +507 | +59.5 | 0 | 2f34de6 | `make pnr` (pnr-regs) |
| tj_regs | 2 clusters of 4 memories | BC | 19,931 | 2,329 | 22% | +1,152 | +49.7 | 0 | 2f34de6 | `make pnr` (pnr-regs) |
