Test plan
=========

We verify at three levels. The analyzer has its own testbench, because it is the hardest unit and
its exact repair is compared bit for bit. The transaction-level model and the exhaustive solver
have self-tests with hand-worked cases. Everything else is tested at the top level, where tj_top,
one tj_collar per memory and the behavioral SRAM models run together and every memory port
operation is compared with the model cycle by cycle within each section.

Expected values come from the model (``dv/model/tj_dv_pkg.sv``) and from the solver
(``dv/model/tj_solver_pkg.sv``), which share no code. Both were written from the interface
specification. Every simulation runs with assertions on, from random initial state, and has a
cycle watchdog.

Unit and model tests
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - tb_bira (eight runs)
     - Every string, zero to four rows and zero to two columns, bad and committed spares, committed
       spares that fail, words with more failing bits than spare columns, back-to-back words on one
       row, early exit, verify classification and reset mid-stream. Repairs equal the model's, the
       verdict equals the solver's, and the three-string instance builds from the same source.
   * - tb_model
     - Scramble, march walks, fault evaluation with spare priority, analyzer cases, group flows of
       DR-1 to DR-3, chain images and the bounds of the three mixes, all worked out by hand.
   * - tb_solver
     - About thirty hand-worked fail maps and a random cross-check against brute-force enumeration.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Config
     - What it checks
   * - one_cluster
     - small
     - One cluster over APB with SPARE, ARRAY, REPAIR and VERIFY, directed and random maps. Verdicts
       against model and solver, the chain image against the model, and a VERIFY-only re-test of
       every repaired memory with zero fails.
   * - random_chips
     - small, mix_a
     - Seeded chips with random cells, rows, columns, clusters, faulty spares and faults that appear
       only while a spare is in use, a third with committed spares loaded first and a third with a
       random phase subset. ``make accept`` runs 2,000 chips.
   * - power_parallel
     - small
     - Clusters in parallel under several budgets, POWER polled on the bus, SKIPPED memories and the
       result table.
   * - corners
     - small
     - More failing bits than spare columns, a bad spare row when the array needs every spare row, a
       spare column that fails only in verify, a type with no spares.
   * - dr1_row_key, dr2_committed, dr3_retry, dr5_locks, dr10_busy
     - small
     - The design review cases of ``doc/design_review.rst``.
   * - raw_latency3
     - small
     - Read-after-write to one address across an element boundary at read latency 3.
   * - march_fill
     - small
     - 10N march on 8,192 x 144 mux 16 (at least 99.9% of cycles) and exact pause lengths.
   * - reset_midrun
     - small
     - clk reset in the array and verify phases and during chain shifting, an APB access in the
       first cycle after reset, and a correct run afterwards.
   * - abort_phases
     - small
     - ABORT in the spare, array and verify phases, ABORTED verdicts and no new spare left enabled.
   * - regs_access, chain_mismatch
     - small
     - Register map, strobes, PSLVERR cases, ERR_CONFIG, and a type table that disagrees with the
       collars (chain error, no update).
   * - test_time
     - mix_a, mix_b, mix_c
     - Run time within 115% of the model's lower bound on the three fixed mixes.

Link, fuse, boot, TAP and log tests
-----------------------------------

The tests of ``small.list`` run at 0 and at 4 link stages in each direction (the ``_s4`` entries),
and the default build's list (``small_full.list``) runs its tests at stage counts from 0 to 4.
The stage count is chosen at run time, so one build serves every count. The testbench's
real-power check at the collars runs in every test.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Test
     - Config
     - What it checks
   * - link_resets, link_double_hub_reset, link_chain_reset
     - small
     - Per-block reset delays of 0 to 6 cycles and pulses of 1 to 10, hub first or cluster first,
       with a run, a chain access and result reads in flight and an APB access in the first cycle
       after each reset. Refusals only while a link is down, a correct run afterwards.
   * - link_chain_pad, link_program, link_faults, link_cut_launch
     - small
     - Chain loads through no-spare pad segments with L + 16 not a multiple of 32, the program copy
       after a cluster reset, injected unexpected and cut-off messages in both directions.
   * - power_check
     - small
     - A launch injected behind the hub is reported by the check at the collars and by the hub.
   * - boot_accept, boot_reset, boot_bad_crc, boot_chain_broken
     - small_full
     - Boot against the model's union of valid passes, a reset during shifting and reboot, a bad
       CRC pass skipped and counted, one cluster's chain broken (LR-4).
   * - fuse_accumulate, fuse_overflow, fuse_refused_bit, fuse_refused_header
     - small_full
     - Later passes add repairs, overflow and a fifth pass refused before any bit, refused record
       and header bits.
   * - fuse_chain_mismatch, fuse_chain_late, fuse_locks, fuse_tap_reset, wafer_sort
     - small_full
     - Chain length mismatch before and during programming, locks during boot and fuse
       operations, a TAP reset during a pulse, the wafer-sort flow with image decode and reboot.
   * - random_chips_fuse
     - small_full
     - Seeded chips that program a pass, decode the image, reboot and re-test.
   * - tap_access, tap_trst, tap_clk_reset, tap_network_run, tap_chain_open, tap_openocd
     - small_full
     - IDCODE, BYPASS, REGACC, the SIB network, TRST with tck stopped, a clk reset with a REGACC
       write in flight, and one session driven from OpenOCD over remote_bitbang.
   * - diag_order, diag_column, diag_overflow, diag_unrepairable, diag_clear
     - small_full
     - The log against the injected fails in order, a fail on every cycle, exact overflow, an
       unrepairable memory's full log, and the clear.

The full-size boot test (``fullsize_full.boot.list``) is outside CI, see the known-issues list.

Cover points
------------

Coverage is not collected yet. The points we will collect are: every verdict, every retry count, every
spare count pair, every rmode at the memory port, every management command, committed and
replacement spares in a winning repair, early exit, abort in each phase, every PSLVERR case, every
chain command and a chain error, and a launch refused for power.
