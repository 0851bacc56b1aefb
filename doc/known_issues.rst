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
  not proved. The chain proof's stuck-enable task is bounded at 50 steps
  on a chain of three one-bit pads, which holds one LCH_OPEN_PACED load
  and one OPEN_ALL or OPEN_NEW answer. An earlier run on a chain of 8 bits,
  with the link's shifts held exactly two cycles apart, found no failure
  through step 54 but did not finish, and it has not been repeated with
  free shift timing. The chain proof leaves out LCH_OPEN, whose length
  check is the one of OPEN_ALL and OPEN_NEW without the capture, so that
  command is checked only in simulation. The handshake crossing's safety properties hold to depth 56
  with free clocks, with tj_sync2 and with a synchronizer model that samples
  a bus changing in several bits as any mix of old and new bits for a cycle
  (see the handshake recovery depth below). Its progress
  bounds (a recovery step within 6 rounds, notice within 3, ready again
  within 8) are checked by the proof only to depth 32, with plain
  synchronizers, which reaches the first recovery steps and no delivery,
  and otherwise only by the checker in the simulations. The analyzer
  instance uses a type of eight rows, below the type table's smallest legal
  size, because no legal type is that small. The induction helpers name internal signals of tj_bira and
  tj_sched, so a restructure of either must update them.
- **Coverage counting.** make coverage runs in CI and counts each RTL line
  and branch once, summed over every instance and parameter variant. In
  Verilator's own records every parameter variant of a module (each collar
  of a mix, for example) has its own branch points, and counted that way
  the branches reached 89.1%, below the 90% asked, in a run of the CI
  lists with random_chips added on mix_b_full and mix_c_full. The
  exclusions in ``dv/tb/coverage.vlt`` name RTL line numbers. make coverage
  fails when an excluded line, or either end of an excluded range, no
  longer holds the text written next to its exclusion, but an edit inside
  a range that leaves both ends in place is not caught.
- **Full-size configuration.** The 32 x 32 build with every option
  (fullsize_full) runs boot_accept at two link stages in CI
  (``fullsize_full.list``). boot_accept at 0 and 4 stages and boot_reset
  at 0, 2 and 4 stages stay in ``fullsize_full.boot.list`` and run only in
  make boot-full, because boot_reset takes 1,206 to 2,169 s on a loaded
  machine. The pre-build step verilates tj_cluster once, at 32 memories and
  with its bound checkers, as a Verilator library, and the bench links that
  one model at all 32 positions. The bench is built without coverage, so its
  counters do not enlarge the build.

  make boot-full with two jobs, from no compiler cache, built the bench in
  1,186 s (pre-build step, verilation and C++ compile) and peaked at
  6.8 GB of resident memory summed over its processes (1.9 GB in
  verilation, the largest one), while two layouts and other builds kept 12
  to 19 jobs runnable on the eight cores. Its tests, and boot_accept at two
  stages on the same build, took these wall times:

  =============== ======= =========
  Test            Stages  Wall time
  =============== ======= =========
  boot_accept     0       394 s
  boot_accept     2       218 s
  boot_accept     4       361 s
  boot_reset      0       2,049 s
  boot_reset      2       2,169 s
  boot_reset      4       1,206 s
  =============== ======= =========

  Verilator 5.052 writes the scheduling code of every collar and every
  collar checker once per instance, under the instance's name, for all
  1,024 memories, so the simulation ran at 60 to 110 cycles a second on
  the loaded machine. A cheaper bench needs the collars out of the
  top-level model, for example inside the cluster library, which we have
  not tried. The min build at full size (fullsize) still places tj_cluster
  inline and has no list.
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

- **Boot time at 1,024 memories.** Every layout measured boots within the
  6,000 cycles (see the specification's Timing). The loader's unit bench,
  with 2,112-bit chains, 150 records in four passes and two link stages,
  gives 2,561 to 5,557 cycles over its budget cases (make test). The
  full-size top-level bench, whose chains hold 1,472 data bits and whose
  types differ between clusters in every slot, gives 3,271, 3,257
  and 3,319 cycles at 0, 2 and 4 stages (make boot-full and make test), and
  every reboot of boot_reset came within 3,315 cycles. Every repair port,
  and the chain read-back of clusters 0 and 31, equals the model's merge of
  the valid passes, also after each reset during the boot. No top-level
  bench has 2,112-bit chains, so the worst layouts run on the unit bench
  only, and at two stages only. From 0 to 4 stages the top-level figure
  rises by 48 cycles, which would put the worst unit case near 5,580 at four
  stages. That has not been run.
- **Boot with a second load.** A chain whose first load had a late record
  is closed and loaded again after LCH_OPEN and its length check, so that
  boot pays the check and a whole second load. No budget case had a late
  record. A fuse array slower than required can cause one, and unit_boot
  paced runs that case without a time limit (its slow-array boots take up
  to 69,918 cycles). A pass out of key order also makes its cluster late,
  and since its record is out of order again in the second load, that
  cluster fails the boot only after the second load.
- **Acceptance run with fuses.** make accept runs the 2,000 chips of the
  build with fuses (small_full.accept.list), where each chip programs a
  pass, decodes the image, reboots and re-tests. A partial run flagged
  only chips whose run had no verify pass, where the test demanded zero
  fails after the reboot although the model, which the re-test also
  matched, predicted the verify failure. The test now demands zero fails
  only after a run with a verify pass. The whole 2,000-chip run with that
  test has not been done, and the run without fuses has not been repeated
  since the cluster split.
- **Netlist checks.** make netlist-test and make netlist-x run outside CI,
  on tj_top and tj_cluster of the small configuration with every option
  (see the test plan). make netlist-synth gives 132,383 cells for tj_top,
  with 12 fakeram7_256x32 macros, and 130,862 for tj_cluster. The two
  syntheses took 1,006 s and 988 s side by side, and mapping the cells to
  their Liberty functions another 66 s and 72 s. What was run:

  - make netlist-x passes. No control output bit was X or away from its
    reset value in the 8 reset cycles, and none went X in the 1,000 cycles
    after release. Icarus took 60 s to compile and 162 s to run. In a copy
    run by hand with activity counters, the links carried beats both ways
    after release and repair_done rose at cycle 380. By hand, the same
    bench with no reset at all named 349 failing bits, and with a sample
    before the first clk edge 319.
  - make netlist-test passes one_cluster_s4 on the netlists: 106,136 cycles
    in 101 s after a 1,401 s build with two jobs on a loaded machine. The
    scoreboard checked 133 port sections (231,068 operations) and 4,163
    APB transfers, the same figures as the RTL run of that test (19 s).
    This run used netlists made by hand with the commands of make
    netlist-synth, and the later make netlist-synth wrote byte-identical
    netlists and flat netlists.

  What the checks leave out:

  - The Verilator run uses each cell's Liberty function instead of the
    platform's Verilog model, so a fault in a Verilog cell model would show
    only in the Icarus check.
  - In the netlist run the 20 bound checkers of the hub and cluster units
    are off and the cover points are not counted.
  - The X check drives no APB, TAP or collar traffic, so it shows only the
    state that reset and the link start reach.
  - Only the small configuration is simulated as a netlist.

- **Layout coverage.** make pnr runs outside CI and has laid out only
  part of the design. tj_top with every option on has 126,763 cells even
  at two clusters of four memories, so the hub is laid out unit by unit
  through flat-port shells in ``syn/hub/``. tj_top itself holds no cell,
  which make pnr checks first (top-wiring-min and top-wiring-full). The
  README's layout table names the commit each block was laid out on. Still
  open:

  - tj_sched whole has 71,204 cells when synthesized with its hierarchy
    kept, because each of its eight comparators keeps its full width, and
    36,060 when synthesized flat, where constant and narrow operands shrink
    them. make pnr-sched takes it flat at two clusters of four memories.
    Its first run passed placement and clock tree synthesis and was killed
    for memory in detailed routing (7,409 violations after the first pass,
    5,469 in the first repair iteration, 9.8 GB), while other layouts and a
    CI run shared the machine. The second run resumed at detailed routing
    and had not finished at our stop. tj_sched_scan was laid out
    with an empty type map, not with tj_top's, so the scan as tj_top places
    it, and the repair-done flop and OR gates moved from tj_top into
    tj_sched, are laid out only inside that flat tj_sched.
  - tj_regs was laid out on c2fa9f3. One line of it changed since (a failed
    APB OPEN now records ERR_CHAIN) and has not been laid out again.

  The full-size figures of tj_cluster, tj_top and tj_sched come from make
  synth only.
- **Murphi model.** make model runs outside CI. Its liveness check shows a
  good state can always be reached, not that it will be, and stray beats
  are injected only in runs without resets, because with resets the check
  ran past five minutes.

Targets missed
--------------

- **Cluster layout.** make pnr-cluster lays out tj_cluster whole at two
  memories, with its four analyzers placed as macros of the tj_bira layout
  (routed up to M5 under its own ring, see the README). It has not
  completed, so the cluster's own logic (lane register, command register,
  diagnosis push) has not been placed and routed. The attempts so far:

  - The first run stopped at power grid generation (PDN-0006), because
    tj_bira was then routed up to M7 with its power pins on M6.
  - The second was stopped unfinished.
  - The third stopped at power grid generation (PDN-0351), because the
    macro grid's M5/M6 ring needs about 1.7 um between core and die. The
    pnr-cluster line now sets a core margin of 2 um for that block only.
  - The fourth passed the grid and placement (35,596 cells at 40%
    utilization, 34,171 um^2 of core) and stopped in clock tree synthesis
    (DPL-0036). The hold repair found 1,234 endpoints with hold violations
    and inserted 13,802 hold buffers, and 2,206 of them could not be
    placed. We have not found the cause. Our guess is that the macro's
    Liberty view from the tj_bira abstract carries the macro's own clock
    insertion delay as hold time at its inputs, which the cluster's clock
    tree does not balance.

  The cluster's flow reads a stand-in for tj_bira
  (``syn/cluster/tj_bira_macro.sv``) because yosys-slang cannot keep a
  module with an interface port as a black box, and the stand-in must be
  kept in step with the ports of tj_bira and its lane interface. The
  cluster's other units are laid out alone (tj_cluster_link at 32 memories,
  tj_cluster_diag, tj_cluster_rx, tj_rchain, and tj_group_seq with tj_march
  below), so what is left unplaced is the cluster's own logic.

  The sequencer block (tj_group_seq and tj_march in one shell) stopped at
  pin placement while its shell had flat ports, because their 2,914 bits
  did not fit around the die. Its shell now loads the unit inputs from
  eight registered shift lanes and folds the outputs into eight
  registered XOR shift lanes, so the block has 18 pins. In the synthesis
  step of make pnr-sequencer, tj_group_seq has 4,305 cells and tj_march
  3,648, with the same 759 and 301 flops as in the flat-port shell, where
  the same flow gave 4,305 and 3,627. The shell adds 3,464 cells of its
  own, 11,417 in all. make pnr-sequencer on 0576a00 routed it with no
  router DRC violation and no negative slack at either corner (see the
  README), so it no longer stands among the missed targets.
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
  ten times slower. Since the chain proof grew to a 20-bit chain, its cover
  job takes about 7 minutes of one core instead of 40 s, which the
  figures above do not include. Neither do the 202 to 252 CPU seconds of
  the eqy proof of M03 (make mutant-proofs), which the mutant stage now runs
  after the row's test.

  The mixes now run in the default build only. The min-build mix benches
  have left CI, and their random_chips seeds run on mix_a_full, mix_b_full
  and mix_c_full instead, so every test that ran before still runs in one
  build. Built with coverage from a cold cache at 4b4a4ed, the three
  min-build benches took 21.4 CPU minutes (6.2, 7.3 and 7.9, verilation
  and C++ compile, link not counted) and their six tests took 84 s. The
  three moved random_chips tests take 87 s in the default build, where
  each chip also programs a fuse pass and reboots. Line and branch
  coverage and the cover points of the CI lists come out the same with and
  without the min-build mixes (see the README). boot_accept at full size
  adds about 25 CPU minutes of build and 2 of test (see the full-size
  configuration above). From the 70-minute estimate above, with the longer
  chain cover job, we estimate about 78 minutes for make ci on two cores,
  inside the 90-minute limit but with little margin, and we have not
  measured it.

  A clean-clone ``.ci/run`` of 389eb7a (empty HOME, cold compiler cache)
  passed in 38 minutes 16 seconds on eight cores while layout jobs held two
  to four of them, against the aim of about 30. The full-size bench set the
  length: its build took 2,130 s of the run, and its boot test 143 s. The
  handshake proofs took 25 to 241 s each on that run, much less than on the
  loaded machine where they were first timed.

  With the packing of that run the full-size build took one slot, because
  when its turn came more jobs were queued than slots were free. On six or
  more slots it now starts with the proofs and takes up to half the slots
  for its pre-build, verilation and C++ compile. On fewer slots the packing
  is unchanged.

  With that packing, a clean-clone ``.ci/run`` of f77a8ec (empty HOME,
  cold compiler cache) passed in 42 minutes 41 seconds on eight cores,
  while four layout jobs ran beside it with eight to ten threads, so the
  machine carried 11 to 14 runnable jobs. The full-size build took 981 s
  and its boot test 149 s. That commit has 34 more jobs than 321f209: the
  chain proof's enable task (908 s on that run) and 33 top-level tests.
  Pinned to two cores with taskset, a clean-clone ``.ci/run`` of 321f209,
  before those jobs, passed in 74 minutes 40 seconds while layouts ran on
  the other six cores. Adding the new jobs at their two-core cost we
  estimate about 85 minutes for f77a8ec, inside the 90-minute limit with
  little margin. The two-core run of f77a8ec has not been done.

Weaknesses found by reasoning
-----------------------------


  A clean-clone ``.ci/run`` of ad32aa2 took 54 minutes 59 seconds on
  eight cores, while three layout jobs of about five threads ran beside it
  and a stray acceptance run held two more cores at its start. That run
  had four unexpected results (meet_open_group at three entries, which
  expected ERR_LINK where the refused OPEN now records ERR_CHAIN first, and
  M24, which now survives unit_boot/random_1). Both were corrected in the
  test list and the mutant table, checked by running those entries and the
  row alone, and the whole run was not repeated. The two-core time was not
  measured this time. The chain proof's enable task now takes about 53 s
  (it took 908 s), the M03 proof adds 202 to 252 CPU seconds, and the
  unit_boot bench now builds a second 1,024-memory instance.
- **Lead of a plain load.** After a plain OPEN the length guarantee needs
  the hub's stream to start with the marker. Every hub path does so, but
  the cluster does not check the first 16 bits it is sent, so a hub fault
  that sent zeros first could pass a short chain. The chain proof states
  the property for marker-led streams only.
- **Geometry mismatch of equal length.** A collar whose geometry differs
  from its type entry but whose segment has the same length (a different
  width, latency or scramble), or two mismatches in one cluster whose length
  errors cancel, passes every chain check. The specification's Integration
  section says so.
- **REGACC answer window with a late synchronizer bit.** The tck side
  watches for a clk reset for two tck cycles after it takes an answer. With
  a synchronizer bit that settles one edge late, a clk reset whose first edge
  falls just before the answer is taken can be learned a cycle after that
  window, and the access then reads as finished, not LOST. The data is
  right (the handshake proofs hold a_deliver_data with late bits), but the
  REGACC section's "before the third rising edge, always LOST" bound does
  not hold under that model. Simulation has no late bits.
- **Stuck bits inside a segment.** The chain proof places stuck wires only
  at the ends of segments. A stuck bit inside a segment follows the same
  argument in the specification but is not proved on its own.
- **Handshake recovery depth.** After a reset a side takes six recovery
  steps, because at most four mirrors from before the reset can still
  answer one. That count is our reasoning, written in the specification's
  Clock crossing section, and the proofs check it only as far as their
  depth of 56 steps reaches. There they cover resets of either side during
  the first recovery and around the first words. A reset of one side after
  a delivered word, followed by a full recovery and a new word, first
  appears at step 70 (source reset) and 75 (destination reset) of a cover
  run, so no proof reaches it. The unit and TAP benches run such resets
  with plain synchronizers only.
- **Synchronizers in simulation.** tj_sync2 samples every bit on time in
  simulation, so no test sees a bus sampled as a mix of old and new bits or
  a synchronizer that settles a cycle late. Only the handshake reset proofs
  model mixed samples, to depth 56.
- **Link pipe reset alone.** A link pipe that leaves reset before both of
  its ends enter theirs can join the first beat of one message to the
  second beat of another, and the receiver acts on it until its own reset.
  The specification says a pipe is never reset alone, which the integrator
  must keep.
- **Cluster answer time to DN_SYNC.** LINK_ANSWER (20 cycles) is the
  cluster's worst case found by reasoning over the group abort path: a
  compared read at read latency 3 in the abort cycle and four lanes to
  clear. No test drives that case. link_double_hub_reset at four stages
  answered within 17 cycles over seeds 1 to 8. The hub's drop window leaves
  three cycles to spare at four stages each way, so a longer abort path in
  the cluster breaks the rule, which tj_cluster_chk then flags.
- **Cluster answer time to DN_ABORT.** LINK_ABORT_MAX (128 cycles) rests on
  our reasoning over the diagnosis buffer. At most 17 UP_DIAG messages of
  five beats go ahead of the aborted group's UP_DONE, which gives 88 cycles,
  and each UP_FAULT, UP_CHAIN or UP_RESULT that leaves meanwhile adds one.
  abort_diag fills the buffer and aborts. Its CI entries (make test) and
  runs of seeds 251 to 254 with 40 aborts each, at zero and four stages,
  measured 80 to 83 cycles with 16 words ahead. No test sends RESULT reads
  or stray beats during such an abort. tj_cluster_chk and tj_hub_link_chk
  assert the bound in every simulation.
- **Out-of-order records.** The merge drops a record whose key is not
  above the last one merged, so a pass out of key order fails its clusters
  (see boot with a second load), while the model's merge keeps the record.
  Only a hand-made fuse image can hold such a record, because the fuse
  controller writes records in key order.
- **Refused DN_LAUNCH answers.** A cluster keeps one pending refused
  UP_DONE. Two refused launches before the first answer leaves would give
  one answer. The hub never sends a second launch before the first is
  answered, so only injected beats can reach this.
- **Boot staging.** The loader holds 3,973 bits of fuse contents and
  records at 32 clusters (see the specification's Staging), inside the
  4 kbit allowed. The count takes every flop that holds fuse data or a
  record. Yosys finds 18,302 flop bits in the loader after proc at 32
  clusters of 32 memories. 12,288 of them are the table of slot offsets,
  filled from the type table and TYPE_MAP after reset, which holds no fuse
  data, and the rest are type geometry, cursors, chain lengths and control.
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
- **PROGRAM with an APB chain open.** PROGRAM is now refused with ERR_BUSY
  while a chain opened over APB or REGACC is open, like START, where the
  earlier specification let the pass close that load without update.
  meet_program_open checks that the load stays open and its UPDATE works.
- **Chain flops outside the collars.** The length check relies on every
  chain flop being a shadow flop that MG_CLEAR_SHADOW clears. Flops added in
  the chain wiring at integration (retiming flops, for example) keep their
  contents. With 16 or more of them between chain_si_o and collar 0, they
  hold the last data bits of the previous load, and a boot after a hub reset
  alone passes if those bits equal the marker. The testbench's extra flops
  clear like shadow flops, so no test covers this case.

Test failures
-------------

No test is listed in ``known_failures.list``.
