Formal verification
===================

We prove with SymbiYosys, at small sizes, the properties that simulation
misses most easily. Each block has a harness under ``dv/formal/<block>/``
that instantiates the RTL, leaves its inputs free apart from the stated
assumptions, and keeps its own reference state. The same harness is driven
by a seeded random unit bench in Verilator, where every property also runs
as a concurrent assertion.

Yosys takes only immediate assertions or a clocked ``assert property`` of one
expression, so each property is written twice: the simple form under
``ifdef FORMAL`` for sby, and a concurrent form with implications and delays
for Verilator. The two forms check the same rule.

Running
-------

``make formal`` runs every ``dv/formal/*/*.sby`` file, one sby run per task,
in ``build/formal/<job>_<task>``, and prints the status and time of each
task. It fails unless the status file of every task reads PASS, so a task
that ends in FAIL, UNKNOWN or ERROR, or leaves no status, fails the target.

A task in prove mode is unbounded. A task in bmc mode is bounded, and its
depth is the number of clock cycles checked from the first cycle of reset.
Both are listed with each block below.


Analyzer
--------

Instance
~~~~~~~~

The harness (``fv_bira``) instantiates tj_bira with MAX_ROWS = 2 and
MAX_COLS = 1, which gives the three ordering strings RRC, RCR and CRR. The
array is 8 rows by 8 columns in the sense of the type table: eight port rows
(rb = 3) and a data width of eight bits, with a column mux in the address.

Every load takes a new type entry with width 8, col_bits of 2, 3 or 4,
addr_bits = col_bits + 3, and col_high, row_key, latency and weight free. So
the port row is taken from either end of the address at every mux size. The
entry is below the type table's legal minimum of 256 words, because no legal
type has eight rows. The analyzer applies the same row field rule at every
size. The entry may give 0 to 2 spare rows and 0 or 1 spare column, which
covers a type with no spares.

The harness keeps its own map of the 64 cells. It records each word that the
specification says is taken (between load and finish, not in the load or
finish cycle) at the port row it computes from the address. A cell is
covered when it is supplied by a new spare under the rules of the memory
model contract, with the committed spares in place. The harness decides
repairability by trying every placement of the free spares, each spare row
at one of the eight rows or unused and the spare column at one of the eight
bits or unused (729 placements), in one combinational check. It uses nothing
of the analyzer's orderings or must-repair rule.

Several properties take a free placement (``probe_rows``, ``probe_cols``)
instead of the enumeration. A property that must hold for every value of a
free input is proved for all 729 placements at once, and the solver handles
it much faster than the enumeration. In simulation the placement is drawn at
random in every cycle and the enumeration is checked as well.

Assumptions
~~~~~~~~~~~

The inputs are free in every cycle except for these rules, which the cluster
keeps:

- Reset is asserted in the first cycle and may come again in any cycle.
  The checks resume in the second cycle after a reset.
- At load the entry is one of the entries above, and the repair state holds
  row addresses below 8 and column bits below 8 for every spare.
- Failing words carry any of the eight bits, none included, with address
  bits above addr_bits at zero. Gaps between words are free.
- No word in the cycle of load, in the cycle before load or in the cycle of
  finish.
- finish only while armed (after a load and before the next finish), never
  with load.
- No load in the three cycles after finish, so a result always belongs to
  the map it was computed from.

Committed spares, bad spares, verify loads, words outside the armed window
and a new load in mid-stream are all left free. After a verify load the
harness records no words in its map, so the analysis properties see an empty
map there, which the analyzer must report as repairable with an empty repair.

Properties
~~~~~~~~~~

=============================== ===================================================== =======
Property                        Rule                                                  Task
=============================== ===================================================== =======
a_result_timing                 result_valid is high exactly 3 cycles after finish    induct
a_result_held                   repairable and repair hold until the next result      induct
a_result_follows_exit           repairable is the inverse of all_failed in the cycle  induct
                                after finish
a_free_spares_only              a repair uses only good, uncommitted spares of the    induct
                                type, with committed flags zero
a_no_spare_twice                no two new rows of a repair share an address          induct
a_within_array                  new rows and columns address rows and bits of the     induct
                                array
a_empty_when_unrepairable       repair is zero when repairable is low                 induct
a_repair_covers                 every failing cell is supplied by a new spare of the  induct
                                repair
a_must_repair                   a row whose failing bits, outside the committed       induct
                                column, outnumber the free columns gets a new row
a_no_cover_when_unrepairable    when repairable is low, no placement covers the map   induct
a_no_cover_when_all_failed      while all_failed is high, no placement covers the     induct
                                words taken so far
a_suspect_rows, a_suspect_cols, suspect_rows, suspect_cols and uncovered equal the      induct
a_uncovered                     harness's classification of the words taken since
                                the last verify load
a_verdict                       repairable equals the enumerated check of the map     result
a_early_exit                    all_failed is high exactly when the words taken so    exit
                                far cannot be repaired (enumerated check)
=============================== ===================================================== =======

all_failed and the classification are compared with the words taken up to
two cycles earlier, which is the specification's lag. The harness classifies
each failing bit against the enabled spares of the verify load: the highest
column holding the bit, else the highest row holding the word's row, else
uncovered. a_repair_covers, a_free_spares_only and
a_no_spare_twice give one half of the analyzer invariant of the
requirements, and a_no_cover_when_unrepairable the other: a memory is
declared repairable exactly when its good spares can cover every failing
cell, and the repair covers all of them with no spare used twice. So
a_verdict follows from the induct task at any depth, and the result task
checks it once more against the enumeration.

Helper invariants
~~~~~~~~~~~~~~~~~

k-induction needs invariants that hold in every reachable state. We state
them on the sub-analyzer state that the specification describes (row and
column slots, string position, failed flag), read through the hierarchy of
tj_bira. They are proved in the same task and run in simulation as well.

======================= ==================================================================
Invariant               Rule
======================= ==================================================================
h_config                the analyzer's registers from load match the harness's own copy
h_idle_before_load      nothing is armed or recorded before the first load
h_slots_in_array        valid slots hold rows and bits of the array
h_slots_consistent      slot counts within the budgets, a replacement slot sits on the
                        address of the committed row it replaces and its set has an
                        assignment, a normal slot never sits on a committed row
h_decisions_counted     the R and C decisions taken so far do not outnumber the slots
h_survivors_cover       a surviving sub-analyzer covers every failing cell taken so far
h_same_prefix_r,        sub-analyzers whose strings share their first k decisions hold the
h_same_start_0,         same state until one of them takes decision k and survives
h_same_start_1
h_survivor_within_probe for every placement that covers the words taken so far, some
                        survivor holds only rows and columns of that placement
======================= ==================================================================

The last invariant is the completeness argument of the parallel analyzer. A
survivor that follows a covering placement either keeps following it or
meets a decision that the placement takes the other way, and then the
sub-analyzer with the other letter at that position has the same state and
follows it. The placement is held fixed over the trace in formal so that the
induction step assumes it in every cycle.

Results
~~~~~~~

========= ======= ================ ====== =================================== ======
Task      Mode    Engine           Depth  Reach                               Time
========= ======= ================ ====== =================================== ======
induct    prove   smtbmc bitwuzla  5      unbounded (k-induction, k = 5)      46 s
result    bmc     abc bmc3         9      results of maps of up to 3 words    45 s
exit      bmc     abc bmc3         7      all_failed after up to 3 words      41 s
========= ======= ================ ====== =================================== ======

Times are wall clock on one core of a loaded machine, elaboration included.
The bounded depth counts the reset cycle, the load and the three cycles from
finish to result_valid, so a result at depth 9 covers every sequence of up
to three words with or without gaps. The bounded tasks stop where a fourth
word would take minutes per task, because the enumeration of 729 placements
is much harder for the solver than a free placement.

We checked that the tasks can fail. With the must-repair comparison changed
from greater to greater-or-equal in the sub-analyzer, the result task fails
on a_verdict and a_no_cover_when_unrepairable, and the induct task does not
close. With the row-slot match cut to two address bits, the result task
fails on a_repair_covers and a_must_repair, and induct does not close. With
the column suspects overwritten instead of accumulated, induct does not close
on a_suspect_cols. The unit bench fires h_survivors_cover on the second
fault.

Not proved
~~~~~~~~~~

- The enumerated forms a_verdict and a_early_exit beyond the depths above.
  The unit bench unit_bira_formal runs the same harness on longer maps (up
  to 20 words, 4,000 runs per seed on three seeds, a fifth of them verify
  loads and about one in twenty cut by a reset), with every assertion on.
- The full-size analyzer (four rows, two columns, 15 strings) and memories
  wider than eight bits. Its unit bench compares it with the model and the
  exhaustive solver.
- A load in the three cycles after finish, where the specification does not
  say which map the result belongs to.
