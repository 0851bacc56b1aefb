Known issues
============

These are the checks that are bounded or run outside CI, the targets
missed, the weaknesses we know of and the tests that fail. Work can land
with them, but a release has every feature and no known data corruption or
hang.

Checks bounded or outside CI
----------------------------

- **Bounded and missing proofs.** make formal runs in CI (see
  ``doc/formal.rst``). The analyzer's enumerated verdict and early exit are
  checked only on fail maps of up to three words (bounded at depths 9 and
  7), and the full analyzer with four spare rows and two spare columns is
  not proved. Its instance uses a type of eight rows, below the type
  table's smallest legal size, because no legal type is that small.

  The chain proof's prove task covers every OPEN, LCH_OPEN included, and
  is unbounded. Its enable task is bounded at 50 steps on a chain of three
  one-bit pads, which hold one LCH_OPEN_PACED load and one LCH_OPEN,
  OPEN_ALL or OPEN_NEW answer. Its plain task is bounded at 91 steps on the
  same 3-bit chain and holds one LCH_OPEN check, load and UPDATE answer
  with a stuck enable, resets and shift timing free. Longer chains are
  checked in simulation only.

  The handshake crossing's safety properties hold to depth 56 with free
  clocks and a synchronizer model that samples a bus changing in several
  bits as any mix of old and new bits for a cycle, which checks the bounds
  of 4, 3 and 3 edges. The tighter bounds of 3, 2 and 2 of tj_sync2, and
  the progress bounds (a recovery step within 6 rounds, notice within 3,
  ready again within 8), are proved only by handshake_progress, with fair
  clocks to depth 32, which reaches the first recovery steps and no
  delivery. Otherwise tj_handshake_chk checks them in simulation.

  The REGACC rules against a clk reset (finished only if the answer was
  taken before the reset, and always cut off before the fourth tck edge
  after the acknowledge) are proved with the same synchronizer model to
  depth 56, from a start with both crossings idle and recovered. Accesses
  during a recovery or after a TAP reset, and the bound past the seventh
  edge, are checked in simulation only.

  The induction helpers name internal signals of tj_bira and tj_sched, so a
  restructure of either must update them.
- **Coverage counting.** make coverage runs in CI and counts each RTL line
  and branch once, summed over every instance and parameter variant. In
  Verilator's own records every parameter variant of a module has its own
  branch points, and counted that way the branches reached 89.1%, below
  the 90% asked, in a run of the CI lists with random_chips added on
  mix_b_full and mix_c_full. The exclusions in ``dv/tb/coverage.vlt`` name
  RTL line numbers. make coverage fails when an excluded line, or either
  end of an excluded range, no longer holds the text written next to its
  exclusion, but an edit inside a range that leaves both ends in place is
  not caught.
- **Full-size configuration.** The 32 x 32 build with every option
  (fullsize_full) is not in CI. make boot-full runs boot_accept and
  boot_reset at 0, 2 and 4 link stages (``fullsize_full.boot.list``) and
  is run on every release commit. On dad1437, release 1.0's RTL,
  it built the bench in 538 s and passed all six tests in 1,212 s with four
  jobs, the longest test (boot_reset at no stages) taking 597 s. The
  pre-build step verilates tj_cluster once, at 32 memories and with its
  bound checkers, as a Verilator library, and the bench links that one
  model at all 32 positions. The collars stay in the top-level model, and
  Verilator 5.052 writes the scheduling code of every collar and collar
  checker once per instance, so the bench is slow to build and to run.
  The bench is built without coverage. The min build at full size
  (fullsize) still places tj_cluster inline and has no list.
- **Boot time at 1,024 memories.** Every layout measured boots within the
  6,000 cycles (see the specification's Timing). The loader's unit bench,
  with 2,112-bit chains and 150 records in four passes, runs every budget
  case at 0, 2 and 4 link stages each way (make test). Over the cases it
  gives 2,554 to 5,550, 2,562 to 5,558 and 2,570 to 5,566 cycles, and the
  worst boot, a stuck enable at four stages, leaves 434 cycles. The full-size
  top-level bench, whose chains hold 879 data bits and whose types differ
  between clusters in every slot, gives 3,272, 3,258 and 3,320 cycles at 0,
  2 and 4 stages (make boot-full), and every reboot of boot_reset came
  within 3,316 cycles. Every repair port, and the chain
  read-back of clusters 0 and 31, equals the model's merge of the valid
  passes, also after each reset during the boot.

  The unit bench leaves out two costs of the chip, so its margin is smaller
  there:

  - Its fuse array takes a read every five cycles, while the loader behind
    the fuse controller reads every six. With +fuse_latency=5 the bench's
    array reads every six cycles. Every budget case runs that way at four
    stages in make test (the _s4_read6 cases) and gives 2,784 to 5,794
    cycles, 180 to 228 more than with the required array. By hand at 0 and
    2 stages the same cases gave 2,767 to 5,777 and 2,775 to 5,785.
  - Its link is a fixed delay, one cycle per stage on the link start and on
    each command answer, so every case gains exactly 16 cycles from 0 to 4
    stages. The top-level figure rises by 48 cycles over the same range,
    though it is not monotonic (two stages give less than none), so the
    real cost per stage is not known from it.

  No top-level bench has 2,112-bit chains, so the worst layouts have run
  with the real fuse controller and link ports at no stage count. With
  both costs above added, the worst case would come to about 5,830 cycles.
- **Boot with a second load.** A chain whose first load had a late record
  is closed and loaded again after LCH_OPEN and its length check, so that
  boot pays the check and a whole second load. No budget case had a late
  record. A fuse array slower than required can cause one, and unit_boot
  paced runs that case without a time limit (its slow-array boots take up
  to 69,918 cycles). A pass out of key order also makes its cluster late,
  and since its record is out of order again in the second load, that
  cluster fails the boot only after the second load.
- **Sweep of abort offsets.** CI runs abort_estimate at every third offset.
  make sweep runs every offset at two seeds outside CI. On d857bcf, whose
  RTL is release 1.0's, it passed at every offset from +2 to +92 cycles
  both ways at seeds 504 and 514 (211 s).
- **Longest pause.** The top-level bench simulates about 3,900 cycles per
  CPU second, during a pause as elsewhere, so one pause of 2^24 - 1 cycles
  costs about 72 CPU minutes, and pause_max at the full count (four such
  pauses, about 67 million cycles) about 4.8 CPU hours. CI therefore runs
  pause_max with pauses of 131,071 cycles (pause_max_short), which never
  take the scheduler's per-type estimate to its saturation point, and make
  pause-max runs the full count outside CI. The full count has not been
  run. Only it reaches the saturated estimate and the top bits of the
  pause counter.
- **Acceptance runs.** make accept runs outside CI, 2,000 seeded chips in
  each build. On d857bcf, release 1.0's RTL, every verdict of
  the 2,000 chips of the build without TAP, fuses and diagnosis agreed
  with the model and the solver, and in the fuse build every verdict
  agreed and 1,558 passes were programmed, decoded to the model's records
  and rebooted with every re-test passing (4,094 s with six jobs).
- **Netlist checks.** make netlist-test and make netlist-x run outside CI,
  on tj_top and tj_cluster of the small configuration with every option.
  Both passed on 393c149, release 1.0's RTL. Yosys turns the
  loader's type map lookups into constant ROMs of up to 2,048 x 4 bits, so
  ``syn/block/config.mk`` raises the flow's RAM size limit to 8,192 bits.
  What the checks leave out:

  - The Verilator run uses each cell's Liberty function instead of the
    platform's Verilog model, so a fault in a Verilog cell model would show
    only in the Icarus check.
  - In the netlist run the bound checkers of the hub and cluster units are
    off and the cover points are not counted.
  - The X check drives no APB, TAP or collar traffic, so it shows only the
    state that reset and the link start reach.
  - Only the small configuration is simulated as a netlist.
- **Layout coverage.** make pnr runs outside CI. tj_top with every option
  on has 126,763 cells even at two clusters of four memories, so the hub
  is laid out unit by unit through flat-port shells in ``syn/hub/``, and
  tj_top itself holds no cell, which make pnr checks first (top-wiring-min
  and top-wiring-full). tj_cluster is laid out flat at two memories with
  register stand-ins for its four analyzers and its diagnosis buffer
  (pnr-cluster_flat), and the analyzer and the buffer are laid out alone
  (pnr-bira, pnr-cluster_diag). The cluster is not laid out with its
  analyzers in place: a run with four analyzer macros stopped in clock tree
  synthesis, where the hold repair could not place its buffers, and it has
  left make pnr. The README's layout table names the commit each block was
  laid out on. On release 1.0 (20b543f) make pnr-same showed every block
  to have the generic netlist of its row's commit. make pnr as one command
  is a missed target (see below).

  Row segments change the logic of 13 blocks, and none of them has been
  laid out again: tj_collar, tj_bira, the sequencer, tj_cluster flat,
  tj_cluster_link, tj_sched, tj_sched_scan, tj_sched_time, tj_hub_chain,
  tj_hub_link, tj_fuse, tj_boot and tj_regs (make pnr-same against
  20b543f). Most of them see the feature only as the wider type entry. The
  other seven (tj_cluster_diag, tj_cluster_rx, tj_rchain, tj_link_pipe,
  tj_diag, tj_tap and tj_sched_cmp) have the same logic as in release
  1.0. The full-size figures of tj_cluster, tj_top and
  tj_sched come from make synth only, those of tj_cluster and tj_top on
  earlier RTL (see the README).
- **Row segments outside CI.** The seg bench (two clusters of four
  memories in six types, with two and four row segments, col_high set and
  clear, and one type without row segments) runs its list in CI, and the
  unit benches of the memory model, the model, the solver, the analyzer
  and the loader run segmented cases. Nothing outside CI has run on this
  version: make accept draws no segmented type (its lists are the small
  benches), the full-size bench of make boot-full has no segmented type,
  and make synth, make netlist-test, make netlist-x, make sweep and make
  pause-max were not run. make synth-bira was run (+902 ps at 400 MHz, in
  the README). The analyzer proof covers types with one and two row
  segments, and four row segments only on a type without spare rows,
  because the proved instance has at most two spare rows, which four row
  segments cannot divide.
- **CI time on two cores.** The limit is 90 minutes on two cores, and the
  known issues keep 15 minutes of it to spare. This version has not been
  timed on two cores. It adds the seg bench (a build, its coverage build
  and 15 tests) and segmented cases to five unit benches. Its .ci/run took
  44 min 37 s on four cores while a layout ran on the other four, and
  release 1.0's took 71 min 36 s on two cores.
- **Murphi model.** make model runs outside CI. Its liveness check shows a
  good state can always be reached, not that it will be, and stray beats
  are injected only in runs without resets, because with resets the check
  ran past five minutes.

Targets missed
--------------

- **make pnr as one command.** Every block passes make pnr-<block> on its
  own (the README's layout table), but make pnr has not passed as one
  command. Under make -j the flow's own make looked for SDC files that its
  steps write as side effects, and every block failed at once.
  ``syn/block/pnr.sh`` now runs the flow's make serially. A second run,
  make -j3 with two threads per block on four cores, lost tj_sched to the
  kernel's out-of-memory kill when three detailed routes (tj_sched,
  tj_boot and tj_bira, 8.7, 7.7 and 6.9 GB) ran at once on the 24 GB
  machine, and it was stopped after 65 minutes with tj_boot and tj_bira
  still routing. A third run, make -j2 pnr on release 1.0 (20b543f) with
  two threads per block on four cores and the longest layouts first, had
  passed top-wiring-min, top-wiring-full and 7 of the 20 blocks when it
  was stopped after 178 minutes to free the machine: tj_boot (60 min),
  tj_sched (66), tj_bira (51), tj_cluster flat (52), tj_collar (7), the
  sequencer (29) and tj_cluster_link (55). Each gave the figures of its
  README row exactly. Two detailed routes at once (tj_sched at up to 10.4
  GB and tj_boot at 8.3 GB) fitted in memory. The 13 blocks left are the
  smaller ones, but their time at this pace is not known, so make pnr as
  one command has not been shown to finish within a working day beside
  CI.

Weaknesses found by reasoning
-----------------------------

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
- **Chain flops outside the collars.** The length check relies on every
  chain flop being a shadow flop that MG_CLEAR_SHADOW clears. Flops added in
  the chain wiring at integration (retiming flops, for example) keep their
  contents. With 16 or more of them between chain_si_o and collar 0, they
  hold the last data bits of the previous load, and a boot after a hub reset
  alone passes if those bits equal the marker. The testbench's extra flops
  clear like shadow flops, so no test covers this case.
- **Stuck bits inside a segment.** The chain proof places stuck wires only
  at the ends of segments. A stuck bit inside a segment follows the same
  argument in the specification but is not proved on its own.
- **Handshake recovery depth.** After a reset a side takes six recovery
  steps, because at most four mirrors from before the reset can still
  answer one. That count is our reasoning, written in the specification's
  Clock crossing section, and the proofs check it only as far as their
  depth of 56 steps reaches. A reset of one side after a delivered word,
  followed by a full recovery and a new word, first appears at step 70
  (source reset) and 75 (destination reset) of a cover run, so no proof
  reaches it. The unit and TAP benches run such resets with plain
  synchronizers only.
- **Synchronizers in simulation.** tj_sync2 samples every bit on time in
  simulation, so no test sees a bus sampled as a mix of old and new bits or
  a synchronizer that settles a cycle late. Only the handshake proofs and
  the REGACC proof model mixed samples, each to depth 56. The cut-off
  rules of a NETWORK scan have not been checked against late bits.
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
  abort_diag fills the buffer and aborts, and measured 80 to 83 cycles with
  16 words ahead at zero and four stages. No test sends RESULT reads or
  stray beats during such an abort. tj_cluster_chk and tj_hub_link_chk
  assert the bound in every simulation.
- **Refused DN_LAUNCH answers.** A cluster keeps one pending refused
  UP_DONE. Two refused launches before the first answer leaves would give
  one answer. The hub never sends a second launch before the first is
  answered, so only injected beats can reach this.
- **Cluster reset at the end of the boot.** The hub sees a cluster reset
  only when its UP_HELLO arrives. A cluster reset before its DN_RELEASE
  reaches it, whose UP_HELLO reaches the hub after that DN_RELEASE has
  left, counts as a restart after the boot. The cluster ignores the
  DN_RELEASE, so its collars stay busy with empty repair registers, and
  BOOT_CHAIN_ERR does not show it. ERR_LINK and LINK_FAULT do, so software
  that checks them after boot reloads the chain. The window is the
  cluster's link delay both ways plus a few cycles. boot_restart_release_edge
  runs resets into it, and the specification's Chains and links says so.
- **Cluster reset alone.** A cluster reset clears that cluster's repairs,
  and the hub only flags ERR_LINK. Software must reload the cluster's chain
  and release it.
- **Fuse controller bench at other seeds.** unit_fuse_ctrl passes at the
  seeds of its list, but at other seeds three of its cases fail, on release
  1.0's RTL as on this version: marker (seeds 101, 202 and 303), refused
  (303) and commit_lost (101 and 303). We have not settled the causes.
  For commit_lost our reading is that the bench's command delay (2 to 12
  cycles) can be shorter than its chain-bit delay (0 to 6), so a CLOSE
  overtakes chain bits still in flight, which a real link, whose messages
  share its pipe stages, cannot do. For marker the bench's expected count
  assumes an aligned decode that an extra flop in the stream shifts.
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
  free power. The wait ends at the latest once the other memories of the
  run have been launched and finished, so the run cannot hang, but no
  tighter bound is specified or tested.
- **MIX_B margin.** Test time on MIX_B at two link stages is 112.9% of the
  bound against a 115% limit. A larger per-group overhead would break the
  target there first.
- **March engine.** tj_march has its bound checker and the top-level
  scoreboard, which compares every port operation with the model, but no
  unit testbench of its own.
- **Gaps between phases.** The number of idle cycles between sections and
  phases on a cluster's cmd_o is not specified, so only the sequence within
  a section is checked cycle by cycle.
- **Out-of-order records.** The merge drops a record whose key is not
  above the last one merged, so a pass out of key order fails its clusters
  (see boot with a second load), while the model's merge keeps the record.
  Only a hand-made fuse image can hold such a record, because the fuse
  controller writes records in key order.
- **Stuck enable in a paused boot load.** A first boot load keeps its pace,
  so at the top level boot_enable_pause1 checks that no data at all passes
  the stream rules at the boot's spacing, and the UPDATE fails. A paused
  boot load of a chain whose enable is stuck at 1 happens only in a second
  load. With the required fuse array a second load follows only a pass out
  of key order, which fails its cluster again before any UPDATE, so no
  top-level test reaches a paused boot load that ends in UPDATE. unit_boot
  paced reaches it with a slow fuse array.
- **Scheduler estimate.** The specification's Work estimates give the
  estimate's rules, widths and saturation. launch_keys compares every
  launch of its diagnosis runs, where a group holds one memory, with the
  keys of Launch policy computed from those estimates, but no test compares
  the estimates themselves or the group sizes with them. The other
  top-level tests see them only through test time, and pause_max uses a budget that holds every
  group at once, so the order of groups cannot show in it. The model's
  group time, which the test-time bound uses, counts the spare pauses in
  each spare pass that runs, while the estimate counts them once per type.
- **Branches not reached.** make coverage finds 37 of the 2,007 branch
  points of rtl/ not reached by any test and not excluded (in the
  ``.ci/run`` of 27e6f62): eight in tj_boot_chains, five in tj_fuse_write,
  four each in tj_hub_link and tj_tap, two each in tj_boot_layout,
  tj_cluster_link and tj_fuse_chain, and one each in ten other files. We
  have read three of them. By our reading the default arm of tj_sched's
  state case and the return from group sizing to the scan with no memory
  taken cannot be reached by any legal input (the state register is reset
  and only takes named states, and a cluster is admitted only when its
  first pending memory fits or is over the whole budget), and the
  saturation of tj_sched_time's estimate needs a selected section with a
  pause of at least 2^24 - 32 cycles, which only the full count of
  pause_max (outside CI) has. The other 34 have not been read one by one.
- **Boot checks of the full-size bench.** boot_accept checks that the
  boot takes at least as many cycles as the model's shift count, but the
  model counts one cycle per shift where a paced load takes two, so the
  check is loose. The model's boot estimate (2,091 cycles) is printed but
  not checked against the measured boot (3,272 cycles at no stages).
- **Rules without a test.** Two outcomes of the specification's rule for a
  cluster reset during a run are not reached by any test: a memory that an
  ABORT marks while its cluster's link is down, and a group whose UP_DONE is
  on its way to the hub when the reset comes. meet_diag and
  meet_reset_launch check the rest of that rule. In every run of meet_diag
  the link was back before the next launch, so a group launched while the
  link is down after a reset that ends at once is reached only through the
  answer time-out, by meet_reset_launch. A RESULT read taken while the
  group's UP_DONE is already owed, whose wait the owed time shortens (the
  specification's wait-state table), is not driven by any test either.
  A launch in the cycle in which the port takes UP_READY, which the
  Scheduler and power section counts as a launch while the link is down,
  is reached by no test either (a probe of launch_after_reset,
  abort_after_reset, meet_diag and meet_reset_launch found launches while
  the link was down only in meet_reset_launch, none of them in that
  cycle).
  tj_hub_link_chk's a_launch_current and a_launch_down_unsent watch that
  cycle in every simulation.

- **Longest RELEASE wait.** The Control section gives the latest cycle at
  which the collars leave the busy state after RELEASE as t+Sd+M+7, for an
  ABORT that makes the scheduler send a DN_MARK for each pending memory of
  the cluster ahead of the DN_RELEASE. That figure is our reasoning over
  the port's send order. tj_hub_link_chk asserts the wait in every
  simulation, but no test drives that case.

- **Four-state boot check.** make test-4state (part of make test) runs three
  boot loads of tj_top, at two clusters of four memories with every option
  on, in Icarus from unknown initial values, and reads the reset type table
  in one of them. Icarus 13 cannot read our RTL (named assignment patterns
  in tj_pkg, interface ports, inside), so the test runs a generic netlist
  that Yosys writes after reading the RTL through slang, which keeps the
  language's four-state rules for selects. A construct that slang and
  another four-state simulator read differently would not show. Only the
  boot and the reset type table are checked this way.

- **Default parameters.** Only the four-state bench builds tj_top with its
  default TYPE_MAP and TYPE_RESET, and only at the default size of two
  clusters of four memories. Its boot loads check the chain lengths the
  defaults give, and reset_types reads all 16 type table entries. No bench
  runs a test program on the default types, and a position of the default
  TYPE_MAP outside the two clusters of four memories has no memory, so a
  change there shows at no output of the default build.

Test failures
-------------

``dv/tests/cases/known_failures.list`` lists no test.
