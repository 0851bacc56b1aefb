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
two rows may be waived, each with its reason, and ``dv/mutants/waived.list`` holds them. M09 is the
one waived row. It changes the reset value of the collar's compare flag, which only qualifies a
read, and no read is issued in the first cycle after reset. Note that eqy shows the change can be
seen all the same (see below).

The first run had M01 and M02 survive ``random_1``, the analyzer test they were drawn with. They
fail the analyzer's ``committed`` and ``verify`` runs, so their rows name those tests. In the same
way M27 survived ``unit_tap/regacc`` and fails ``unit_tap/clk_reset`` (it keeps an access
outstanding after a clk reset dropped it), M32 survived ``link_resets`` and fails
``link_double_hub_reset`` (the hub ends its drain early and takes a stale UP_READY), and M33
survived ``link_resets``, which has no multi-beat upstream message, and fails ``diag_order``.
Rows that still survive are in the known-issues list with their reason.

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
and one spare column, checked whole with only its ports matched (``dv/mutants/M09.eqy``). The
command ``python3 dv/mutants/prove.py M09`` repeats it in 14 CPU seconds and leaves this trace under
``build/mutants/M09_proof/``:

- cycle 0: reset;
- cycle 1: the first cycle after reset, where the mutant's compare flag is set;
- cycle 2: a management state read (MG_READ) for this collar;
- cycle 3: the memory read data is 0x80 while the mutant's last compare stage is set;
- cycle 4: the mutant responds with fail set, address 0 and vector 0x80, and the original responds
  with the state read.

Without the state read, any nonzero read data in cycle LATENCY + 1 after reset gives a false fail
one cycle later, so a test that leaves nonzero data on the memory's read port across a collar
reset can catch M09.
