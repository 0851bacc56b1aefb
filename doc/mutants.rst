Mutant table
============

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each one is a one-line fault that
``dv/mutants/run.py`` applies to a copy of the source tree under ``build/``. The product source is
never switched or edited by it. The row names the test that must catch the fault, and a fault is
caught only when that test reports a failure, its own cycle watchdog included. A build error or a
wall-clock time-out is not a catch.

We draw three rows per unit with ``dv/mutants/draw.py``, which shuffles the unit's candidate lines
with ``shuf`` and a fixed random source. Half of the rows, rounded up, come from control lines
(conditions, state, handshakes) and the rest from data lines. The fault is the first operator of a
fixed list that applies to the line (``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped, ``>`` and
``>=`` swapped, constants ``1'b0`` and ``1'b1`` swapped, ``&`` and ``|`` swapped, ``+ 1`` and ``- 1``
swapped, negation removed). Lines that test ``rst_n`` and elaboration-time parameter checks are not
candidates. Assignments inside a reset branch still are.

The table is committed before any run. A row leaves it only if it stops building or its line is
gone, and later draws only add rows, for units that have none yet, with new numbers. A line that
moved keeps its row: the runner finds it by its text and the line of code above it as they were
when the row was drawn, and only a unique match counts. A unit's rows run in CI from the landing in
which its own tests first pass.

The units drawn are tj_bira, tj_march, tj_collar, tj_rchain, tj_regs and tj_sched (M01 to M18),
and tj_fuse, tj_boot, tj_tap, tj_diag and the link ports of hub and cluster (M19 to M33). M10,
M11 and M12 left the table when the chain controller was rewritten for the link, because the
length computation and the APB open flag they named moved out of the cluster. That leaves 30
rows.

A row that survives its test needs a new test, or a proof of equivalence with eqy or mcy. At most
two rows may be waived, each with its reason, and ``dv/mutants/waived.list`` holds them:

- M03 changes the reset value of the analyzer's verify flag. Every load writes the flag, and the
  lane accepts no word before its first load, so the change cannot be seen.
- M09 changes the reset value of the collar's compare flag. The flag only qualifies a read, and no
  read is in flight in the first cycle after reset.

The first run had M01 and M02 survive ``random_1``, the analyzer test they were drawn with. They
fail the analyzer's ``committed`` and ``verify`` runs, so their rows name those tests. In the same
way M27 survived ``unit_tap/regacc`` and fails ``unit_tap/clk_reset`` (it keeps an access
outstanding after a clk reset dropped it), M32 survived ``link_resets`` and fails
``link_double_hub_reset`` (the hub ends its drain early and takes a stale UP_READY), and M33
survived ``link_resets``, which has no multi-beat upstream message, and fails ``diag_order``.
Rows that still survive are in the known-issues list with their reason.
