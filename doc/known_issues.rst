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

- **Coverage.** Not in CI yet, because it is added once every unit runs at
  the top level.
- **Formal.** The proofs of analyzer soundness, the power budget and the
  chain bit count are not in CI yet, for the same reason.
- **Mutants.** The mutant table and its runs are not in CI yet.
- **make synth and make pnr.** Not run yet, except where the measured
  results of the README give a figure. The DR-6 timing of tj_cluster and
  tj_bira has no result yet.

Architecture
------------

- **Collars far from tj_top.** The command bus, the response buses and the
  repair chain are registered only at their two ends. A collar placed far
  from tj_top in the floorplan may not close timing at 400 MHz. The fix
  needs pipeline stages on the cluster buses, which changes the fixed
  latencies, so it waits for a reviewed architecture change.

Test failures
-------------

None are listed yet.
