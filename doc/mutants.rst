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
and tj_fuse, tj_boot, tj_tap, tj_diag and the link ports of hub and cluster (M19 to M33). When
the chain controller was rewritten for the link, the chain length sum and the APB open flag moved
from tj_rchain to the hub's tj_hub_chain, and the lines of M10, M11 and M12 were gone. Their logic
is still in the design, so we put the same three faults on the lines of tj_hub_chain that now do
that job, as new rows:

- M34 carries the fault of M10 (first-segment flag of the length sum),
- M35 carries the fault of M11 (wrap of the memory index of the length sum),
- M36 carries the fault of M12 (open flag cleared when an OPEN starts).

M10, M11 and M12 stay out of the table.

The loader's rows M22, M23 and M24 were drawn from ``tj_boot_slots``, which held a slot buffer
per cluster. The loader that replaced it has a shared store, a field register queue per cluster
and its own layout unit, and ``tj_boot_slots`` is gone with its lines. We looked for the logic of
each row in the new units:

- M22 ends the walk of chain lengths one memory per cycle (``==`` made ``!=``). The walk is now
  in ``tj_boot_layout``, where the same test ends it, so M39 carries the fault of M22 on that line.
- M23 took a record into the buffer of the slot being filled, and M24 computed the top bit of a
  record's field to refuse a field past the end of its segment. The new loader fills no slot
  buffer and refuses a record by its spare index against the type, so neither has a counterpart.

For those two, ``draw.py`` drew two new rows from ``tj_boot_layout``, ``tj_boot_store`` and
``tj_boot_chains`` (``draw.py boot unit_boot/random_1 <files> --count 2``), one control and one
data, as M37 and M38. The loader keeps three rows, and the table has 33. ``make mutants`` runs
every row and prints the count of each outcome.

A row that survives its test needs a new test, or a proof of equivalence with eqy or mcy. At most
two rows may be waived, each with its reason, and ``dv/mutants/waived.list`` holds them. No row is
waived now. M03 was waived until it was proved equivalent, and M09 until a test caught it (both
below).

The first run had M01 and M02 survive ``random_1``, the analyzer test they were drawn with. They
fail the analyzer's ``committed`` and ``verify`` runs, so their rows name those tests. In the same
way M27 survived ``unit_tap/regacc`` and fails ``unit_tap/clk_reset`` (it keeps an access
outstanding after a clk reset dropped it), M32 survived ``link_resets`` and fails
``link_double_hub_reset`` (the hub ends its drain early and takes a stale UP_READY), and M33
survived ``link_resets``, which has no multi-beat upstream message, and fails ``diag_order``.
M08, M15 and M17 were moved to ``chain_capture``, ``chain_errors`` and ``launch_order`` in the
landing that added those tests. No row's fault (its old and new text) has been rewritten, and no
row was redrawn. The rule on reset branches above was corrected after the first draw to say what
``draw.py`` does: it skips lines that test ``rst_n``, so M03 and M09 were drawn from reset
branches.

Two more rows now name a test other than the one they were drawn with:

- M09 sets the collar's compare flag in reset. It survived ``one_cluster``, because the cluster
  drops the spurious failing word while no group runs. The collar does put that word on resp_o
  once a reset ends, compared against whatever its memory port holds, and ``link_reset_compare``
  checks every resp_o against the compared reads of its collar across three cluster resets.
  M09 was waived until then.
- M36 sets the hub's open flag when an OPEN starts. It survived ``dr2_committed``, because the
  flag is set again when the marker is in, and a lost link clears it. It shows only when a
  cluster with a ready link refuses the OPEN, which happens when a group the hub never launched
  runs there. ``meet_open_group`` injects such a launch and fails on the open flag that the
  refused OPEN leaves set.

M34 and M35 fail ``dr2_committed``, the test that M10 and M11 named. M37, M38 and M39 fail
``unit_boot/random_1``, the test they name. M37 writes each record into the field registers of
every cluster but its own and trips the bound on their count, M38 dispatches no record, so the
boot never ends and the test's watchdog stops it, and M39 ends the length walk at once, so every
OPEN carries length 0. A row that survives its test and is not waived is in the known-issues
list with its reason.

Proofs of equivalence
---------------------

``dv/mutants/proved.list`` names the rows settled by proof, with the tool and the reason, and
``dv/mutants/<id>.eqy`` holds each row's eqy configuration. ``dv/mutants/prove.py`` applies the
fault to a copy under ``build/`` exactly as the runner does, places the unchanged ``rtl/`` beside
it as the original, and runs eqy there. In the mutant stage the row's own test runs first and must
not catch the fault, then the proof runs. The row counts as proved only when eqy reports PASS. A
failed, undecided or timed-out proof, a missing eqy, or a kill by the test fails the stage.

eqy starts the original with every register unknown and compares an output only in cycles in
which the original's value is known, while the mutant may start in any state. The design has a
synchronous reset and relies on no initial value, so this is equivalence from the first reset on,
for every input sequence, later resets included. The configuration of M03 keeps only register
outputs named, so eqy cuts the design at every matched register and proves one partition per
register.
The registers that the fault changes are left unmatched together with the flags that decide when
they are read. They then share one partition, where PDR (``abc pdr``) finds the invariant without
a depth bound.

======  ========  =================================================  ====================  ============
Row     Unit      Size                                               Result                CPU time
======  ========  =================================================  ====================  ============
M03     tj_bira   as shipped, four spare rows and two spare columns  PASS, 187 partitions  202 to 252 s
======  ========  =================================================  ====================  ============

M03 changes the reset value of the analyzer's verify flag. Every load writes the flag, and the flag
is read only for a word that was accepted after a load. The CPU time is that of two runs of
``make mutant-proofs`` with two jobs on a shared machine (215 and 253 s of wall time), which runs
the proofs without the tests.

The same check fails on M09, with the collar at 256 words of 8 bits, read latency 2, one spare row
and one spare column, checked whole with only its ports matched (``dv/mutants/M09.eqy``, run by
``python3 dv/mutants/prove.py M09`` in 14 CPU seconds). In its trace the mutant's compare flag is
set in the first cycle after reset, the memory read data is 0x80 two cycles later, and the collar
then reports a failing word on resp_o instead of answering a state read. That is the fault that
``link_reset_compare`` catches at the top level.
