Known issues
============

These are the checks not run yet, the targets missed, the weaknesses we know
of and the tests that fail. Work can land with them, but a release has every
feature and no known data corruption or hang.

Checks not in CI yet
--------------------

- **Bounded and missing proofs.** make formal runs in CI (see
  ``doc/formal.rst``). The analyzer's enumerated verdict and early exit are
  checked only on fail maps of up to three words (bounded at depths 9 and
  7), and the full analyzer with four spare rows and two spare columns is
  not proved. The handshake crossing's safety properties hold to depth 56
  with free clocks. Its progress bounds (a recovery step within 6 rounds,
  notice within 3, ready again within 8) are checked by the proof only to
  depth 32, which reaches the first recovery steps and no delivery, and
  otherwise only by the checker in the simulations. The analyzer instance uses a type of eight rows,
  below the type table's smallest legal size, because no legal type is that
  small. The induction helpers name internal signals of tj_bira and
  tj_sched, so a restructure of either must update them.
- **Coverage counting.** make coverage runs in CI and counts each RTL line
  and branch once, summed over every instance and parameter variant. In
  Verilator's own records every parameter variant of a module (each collar
  of a mix, for example) has its own branch points, and counted that way
  the branches reached 89.1%, below the 90% asked, in a run of the CI
  lists with random_chips added on mix_b_full and mix_c_full. The
  exclusions in ``dv/tb/coverage.vlt`` name RTL line numbers, so an RTL edit
  above an excluded line must move its exclusion. Nothing checks that yet.
- **Full-size configuration.** The 32 x 32 build with every option
  (fullsize_full) now builds and passes its boot list, but not in CI time,
  so ``fullsize_full.boot.list`` runs outside CI. Its pre-build step
  verilates tj_cluster once, at 32 memories and with its bound checkers,
  as a Verilator library (about 60 s), and the bench links that one model
  at all 32 positions. The bench itself still writes 224 MB of C++, most
  of it the 32 tj_collar variants (one per memory index), their bound
  checkers and the top-level scheduling of 1,024 memories. On a loaded
  machine with two threads the build took 1,071 s, about 27 CPU minutes,
  with a peak of 1.7 GB. The simulation runs at about 90 cycles a second,
  four fifths of it in the bench rather than in the clusters, so
  boot_accept takes about 100 s and boot_reset 530 to 610 s. A CI list
  of boot_accept at 0, 2 and 4 stages and boot_reset at 2 would cost about
  42 CPU minutes, more than CI can take, so it runs as make boot-full.
  The min build at full size (fullsize) still places tj_cluster inline and
  has no list.
- **Cluster as a hierarchical block.** Verilating tj_cluster once as a
  Verilator hierarchical block (hier_block) would make the cost one cluster.
  With Verilator 5.052 it does not work yet:

  - The block's own run inherits -fno-inline, which breaks modport
    resolution inside the block (Modport item not found). Adding -finline
    to the configuration avoids it.
  - The block's own run reads every source file. Class tasks in tb_env_pkg
    and tb_tests_pkg make nonblocking assignments to virtual interface
    signals, which Verilator implements with delays, and delays are refused
    in a block (Unsupported: --lib-create with --timing and delays).
  - tb_cover.sv connects tb_top.clk to the checker it binds into
    tj_bira_if, and that name cannot be resolved inside the block.
  - With the testbench sources removed from the block's argument file by
    hand, the block verilated in 35 seconds into 7.7 MB of C++, but the
    top-level run still elaborated tj_cluster in full at every position
    (321 MB of tj_cluster C++) instead of using the block. We have not
    found why. A small case with a parameterized block, a parameter from a
    package, a bind and -finline does use its block.

- **Boot time at 1,024 memories.** Measured at the top level, outside CI
  (make boot-full).
  boot_accept with 150 records in four passes gives repair-done 1,931,
  1,948 and 1,905 cycles after reset release at 0, 2 and 4 link stages
  (seeds 41, 42 and 43), against the 6,000 required. Every repair port,
  and the chain read-back of clusters 0 and 31, equals the model's merge
  of the valid passes. The test's argument counts spares, and spares of
  one memory in one pass share a record, so the list asks for 154 spares
  to get 150 records. boot_reset passes at 0, 2 and 4 stages, with every
  reboot at 1,877 cycles at 0 stages.
- **Acceptance run with fuses.** make accept runs the 2,000 chips of the
  build with fuses (small_full.accept.list), where each chip programs a
  pass, decodes the image, reboots and re-tests. A partial run flagged
  only chips whose run had no verify pass, where the test demanded zero
  fails after the reboot although the model, which the re-test also
  matched, predicted the verify failure. The test now demands zero fails
  only after a run with a verify pass. The whole 2,000-chip run with that
  test has not been done, and the run without fuses has not been repeated
  since the cluster split.
- **Layout coverage.** make pnr runs outside CI and has laid out only
  part of the design. tj_top with every option on has 126,763 cells even
  at two clusters of four memories, and the parts that do not scale with
  the size (tj_regs, tj_fuse, tj_boot, tj_tap, tj_diag and the
  scheduler's comparators) pass the 40,000-cell limit of a block on their
  own. The hub is therefore laid out unit by unit, and most hub units have
  interface ports, so each needs a flat shell in ``syn/``. Shells exist
  for tj_diag and tj_tap. tj_regs, tj_regs_prog, tj_sched, tj_sched_time,
  tj_fuse, tj_boot, tj_hub_link, tj_hub_chain, tj_hub_chain_mux and the
  glue of tj_top have not been placed or routed. The full-size figures of
  tj_cluster, tj_top and tj_sched come from make synth only.
- **Cluster layout.** make pnr-cluster lays out tj_cluster whole at two
  memories, with its four analyzers placed as macros of the tj_bira layout.
  It has not completed a run yet, because the tj_bira layout it needs was
  still in detailed routing, so the cluster's own logic (lane register,
  command register, diagnosis push) has not been placed or routed. Its
  flow reads a stand-in for tj_bira (``syn/cluster/tj_bira_macro.sv``)
  because yosys-slang cannot keep a module with an interface port as a
  black box, and the stand-in must be kept in step with the ports of
  tj_bira and its lane interface. The sequencer block (tj_group_seq and
  tj_march in one shell) stops at pin placement, because its 2,913 ports
  do not fit around the die.
- **Murphi model.** make model runs outside CI. Its liveness check shows a
  good state can always be reached, not that it will be, and stray beats
  are injected only in runs without resets, because with resets the check
  ran past five minutes.

Targets missed
--------------

- **CI time.** On a clean clone with a cold compiler cache, ``.ci/run``
  took 26 minutes 21 seconds on eight cores with the earlier job packing.
  Pinned to two cores it took about 90 minutes and roughly 180 CPU minutes, against
  60 minutes. A build or mutant then waited for two free slots, so one
  core stood idle during the proofs, every verilation and every mutant's
  one-thread test. M17 was killed only by the 2,000,000-cycle watchdog
  after about 12 minutes, and M16 and M18 ran about 1.5 million cycles.

  Each job now takes one slot, and a second only when no queued job can
  use it. The proofs start first, then the builds, then each bench's
  mutant rows once its own build is done, then the tests. A test ends at
  its first failed check (random_chips excepted, so the acceptance run
  still reports every chip), and launch_order and power_parallel limit
  each run to eight times the model's lower bound plus 50,000 cycles.
  M17 is now killed after 132,000 cycles and M16 and M18 after 323,000.

  The two-core run of the new packing took 79 minutes 54 seconds on a loaded
  machine, 150 CPU minutes in all: builds 64 (the C++ compile of the eight
  top-level benches alone 48), tests 38, proofs 35 and mutant rows 20. A
  handshake progress task of that commit took 25 of the 35 proof minutes
  and now takes about 3. With the new handshake proofs and eleven new
  top-level tests, a clean-clone run took 27 minutes 33 seconds on eight
  cores while a synthesis job held two of them, so the 15-minute aim is
  missed. That run was not repeated on two cores. From the two-core run
  above, less the shorter proof and plus the new tests, we estimate about
  70 minutes, so the 60-minute limit is still missed. The six mix benches
  cost about 32 CPU minutes to build for nine tests that run about 3
  minutes.
  Compiling at -O0 saves a third of the C++ time but makes one_cluster run
  ten times slower.
- **Full-size configuration in CI.** Not met, see above. With the cluster
  built once as a library, the 32 x 32 build and its boot tests still cost
  about 42 CPU minutes.

Weaknesses found by reasoning
-----------------------------

- **Marker check length.** The marker's last bit equals its first, so a
  chain 15 or more bits longer than the table can pass the check on old
  contents that match the marker, and with data behind the marker a shorter
  chain can pass on matching data. The chain proof is too small to reach
  either case.
- **Analyzer load after finish.** What a lane load does between finish and
  result_valid is not specified. The analyzer proof assumes none comes.
- **NETWORK polling.** Every NETWORK scan with a SIB open writes ENABLE
  again, so back-to-back polling scans keep STALE at 1. With 24 tck cycles
  in Run-Test/Idle between scans the written mask is seen. The
  specification does not state a minimum gap yet.
- **REGACC cut off by a clk reset after its clk side finished.** Whether
  the access then reads back as LOST is not specified, and the tests
  accept either answer.
- **Link pipe reset alone.** A link pipe that leaves reset before both of
  its ends enter theirs can join the first beat of one message to the
  second beat of another, and the receiver acts on it until its own reset.
  The specification says a pipe is never reset alone, which the integrator
  must keep.
- **Cluster answer time to DN_SYNC.** The hub's LINK_DRAIN (32 cycles)
  assumes the cluster answers a DN_SYNC sent before a hub reset within
  about LINK_DRAIN - Sd - Su - 2 cycles. Otherwise the hub takes a stale
  UP_READY and later flags the real one as a fault. No bound on the
  cluster's answer time is specified. link_double_hub_reset passes.
- **Out-of-order records.** The loader drops a record that arrives after
  its slot has been shifted, as its specification says. The model's merge
  keeps it. Only a hand-made fuse image can hold such a record, because the
  fuse controller writes records in chain order.
- **Refused DN_LAUNCH answers.** A cluster keeps one pending refused
  UP_DONE. Two refused launches before the first answer leaves would give
  one answer. The hub never sends a second launch before the first is
  answered, so only injected beats can reach this.
- **Boot staging.** The loader's fuse-data staging (slot buffers, stream
  windows, walk window, record pipeline) is 2,787 bits at 32 clusters,
  inside the 4 kbit allowed. Counting every flop of the loader, control
  included, it holds 4,547.
- **START while an APB chain is open.** START is now refused with ERR_BUSY
  while an APB chain access is open, where the earlier specification let
  the run start, because the cluster refuses a launch while its chain is
  open.
- **Cluster reset alone.** A cluster reset clears that cluster's repairs,
  and the hub only flags ERR_LINK. Software must reload the cluster's chain
  and release it.
- **Real-power check after a hub reset alone.** After a hub reset alone,
  groups of the earlier run keep running until the new DN_SYNC aborts
  them, without a reservation in the new hub. The testbench's power check
  counts those clusters separately. START is refused until every link is
  ready, so no new group adds to them.
- **Byte strobes on fuse registers.** Register accesses reach tj_fuse as
  whole words, so a FUSE_PULSE write with some PSTRB bits low clears the
  unstrobed bytes. The specification states this exception.
- **Scheduler backfill.** A memory whose weight is close to the budget can
  wait a long time while lighter groups of other clusters keep taking the
  free power. Nothing deadlocks, but no bound on the wait is specified or
  tested.
- **MIX_B margin.** Test time on MIX_B at two link stages is 112.9% of the
  bound against a 115% limit. A larger per-group overhead would break the
  target there first.
- **March engine.** tj_march has its bound checker and the top-level
  scoreboard, which compares every port operation with the model, but no
  unit testbench of its own.
- **Gaps between phases.** The number of idle cycles between sections and
  phases on a cluster's cmd_o is not specified, so only the sequence within
  a section is checked cycle by cycle.

Test failures
-------------

None. Every test, proof, coverage check and mutant row of make ci passes.
