Known issues
============

These are the features not built yet, the checks not run yet and the tests
that fail. Work can land with them, but a release has every feature and no
known data corruption or hang.

Features not built
------------------

- **TAP (tj_tap).** Not built yet, so a chip is reached over APB only.
- **Fuse controller and boot loader (tj_fuse, tj_boot).** Not built yet, so
  repairs are loaded over the APB chain access and released with
  CTRL.RELEASE.
- **Diagnosis log (tj_diag).** Not built yet, so failing words are not
  logged and DIAG has no effect.
- **Default build.** Because of the three items above, the default build
  (HAS_TAP, HAS_FUSE and HAS_DIAG all on) does not elaborate. CI lints,
  elaborates and tests only the reduced build with all three left out, and
  lint-full and elab-full are listed as expected failures.
- **OpenOCD test.** The top-level test that drives the TAP from OpenOCD over
  remote_bitbang is not written, because the TAP is not built.

Checks not in CI yet
--------------------

- **Coverage.** Not collected yet. It joins CI once every unit runs at the
  top level.
- **Formal.** The proofs of analyzer soundness on an 8 x 8 array with two
  spare rows and one spare column, of the power budget and of the chain bit
  count are not written yet. The power budget and the chain length are
  checked by concurrent assertions in every simulation, and tj_bira builds
  the three-string instance that the proof will use.
- **Mutants.** The rows of tj_bira, tj_march, tj_collar, tj_rchain, tj_regs
  and tj_sched run in CI. The TAP, fuse controller, boot loader and
  diagnosis log get their rows when they are built.
- **make synth and make pnr.** Not written yet. Only tj_bira has been
  synthesized and timed alone (``make synth-bira``), before placement. The
  DR-6 timing of tj_cluster with its lane register has no result yet.
- **Acceptance run.** CI runs six seeded chips per configuration. The
  2,000-chip run against the model and the solver is ``make accept``,
  outside CI because it takes about 40 minutes on eight cores. Its last run
  had no disagreement.
- **Full cluster count.** The configuration of 32 clusters with two
  memories each (``make full-count``) passes its six tests, but its
  Verilator build takes 16 to 20 minutes, so it is not in CI.
- **Full-size smoke run.** The 32 x 32 configuration builds in about 11
  minutes with its checkers left out and C++ at -O0, but a fault-free run of
  all 1,024 memories did not finish within 25 minutes of simulation, so the
  full-size smoke run has not been done.

- **CI time.** A full ``make ci`` took 25 minutes on eight cores against an
  aim of ten, because every mutant row rebuilds its testbench. Lint,
  elaboration and the tests alone took about ten.

Weaknesses found by reasoning
-----------------------------

- **Scheduler backfill.** A memory whose weight is close to the budget can
  wait a long time while lighter groups of other clusters keep taking the
  free power. Nothing deadlocks, because those clusters run out of work, but
  no bound on the wait is specified or tested.
- **MIX_B margin.** Test time on MIX_B is 112.3% of the bound against a 115%
  limit. A larger per-group overhead in the cluster or the scheduler would
  break the target there first.
- **TRST with TCK stopped.** Both sides of tj_handshake use synchronous
  resets. A TRST while TCK is stopped does not reach the cell's TCK side, so
  the TAP must present its reset there synchronously when it is built.
- **March engine.** tj_march has its bound checker and the top-level
  scoreboard, which compares every port operation with the model, but no
  unit testbench of its own.
- **Gaps between phases.** The number of idle cycles between sections and
  phases on cl_cmd is not specified at the ports, so only the sequence
  within a section is checked cycle by cycle.

Architecture
------------

- **Collars far from tj_top.** The command bus, the response buses and the
  repair chain are registered only at their two ends, and every memory's
  158-wire response bus runs to tj_top. A collar placed far from tj_top may
  not close timing at 400 MHz, and the response latency is fixed, so the
  integrator cannot add stages. The fix (tj_cluster as its own block placed
  among its memories, with narrow registered links to tj_top) changes the
  architecture and waits for a reviewed change.

Test failures
-------------

- **Mutant M12 survives.** The row sets the chain controller's open flag at
  the start of an open instead of at its end. The flag is only visible in
  CHAIN_CTRL, and the APB write that opens the chain holds the bus until the
  open has finished, so no test can read the difference in a build without
  the TAP. It is not waived, because two rows are waived already, and it
  needs either a test through the TAP's register access or a proof of
  equivalence with eqy.
