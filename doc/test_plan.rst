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

Planned tests
-------------

These belong to units that are not built yet. Each case is specified in ``doc/interface.rst``.

- TAP reset during a fuse program pulse, where the pulse still ends on time.
- clk reset while a TAP register write is in flight and TCK is stopped or runs slower than the
  reset: the write must not be replayed after the reset.
- A refused fuse bit in a pass header: no record is blown, and the pass stays invalid.
- A refused fuse bit in a record: the pass is invalid by its CRC and the error names the bit.
- A pass that would overflow the fuse array is refused before any bit is blown.
- A fuse pass after a group with a VERIFY_FAIL memory captures none of its spares.
- A later pass adds repairs to a memory that is already repaired.
- Power-on boot with 1,024 memories and 150 records within 6,000 cycles, and a reset during
  shifting followed by a reboot.
- The diagnosis log against the injected fails in order, with exact overflow counting, including
  an unrepairable memory (no early exit with diagnosis on).
- One test that drives the TAP from OpenOCD over remote_bitbang.
- Locks during boot and fuse operations.

Cover points
------------

Coverage is not collected yet. The points we will collect are: every verdict, every retry count, every
spare count pair, every rmode at the memory port, every management command, committed and
replacement spares in a winning repair, early exit, abort in each phase, every PSLVERR case, every
chain command and a chain error, and a launch refused for power.
