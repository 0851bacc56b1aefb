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
array is 8 lines by 8 columns in the sense of the type table: eight lines
(rb + row_seg_bits = 3) and a data width of eight bits, with a column mux in
the address.

Every load takes a new type entry with width 8, col_bits of 2, 3 or 4,
row_seg_bits under the type table's rules, addr_bits = col_bits + 3 -
row_seg_bits, and col_high, row_key, latency and weight free. So the eight
lines are eight port rows, four port rows of two row segments or two port
rows of four, and the port row is taken from either end of the address at
every mux size. Four row segments force zero spare rows here. The
entry is below the type table's legal minimum of 256 words, because no legal
type has eight rows. The analyzer applies the same row field rule at every
size. The entry may give 0 to 2 spare rows and 0 or 1 spare column, which
covers a type with no spares.

The harness keeps its own map of the 64 cells. It records each word that the
specification says is taken (between load and finish, not in the load or
finish cycle) at the line it computes from the address. A cell is
covered when it is supplied by a new spare under the rules of the memory
model contract, with the committed spares in place. The harness decides
repairability by trying every placement of the free spares, each spare row
at one of the eight lines or unused and the spare column at one of the eight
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
  lines below 8 and column bits below 8 for every spare.
- Failing words carry any of the eight bits, none included, with address
  bits above addr_bits at zero. Gaps between words are free.
- No word in the cycle of load, in the cycle before load or in the cycle of
  finish.
- finish only while armed (after a load and before the next finish), never
  with load.
- No load in the two cycles after finish, so a result always belongs to
  the map it was computed from. A load in the cycle of result_valid is
  allowed. This is the specification's rule for the
  analyzer lane (`Analyzer lane` in the interface specification). The
  cluster never breaks it, and tj_bira_chk and tj_cluster_chk assert it in
  every simulation.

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
induct    prove   smtbmc bitwuzla  5      unbounded (k-induction, k = 5)      54 s
result    bmc     abc bmc3         9      results of maps of up to 3 words    45 s
exit      bmc     abc bmc3         7      all_failed after up to 3 words      39 s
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
on a_suspect_cols. With the row bits not moved past the segment bit in stage
1 (col_high with row segments), the result task fails on a_verdict. The unit
bench fires h_survivors_cover on the second fault.

Not proved
~~~~~~~~~~

- The enumerated forms a_verdict and a_early_exit beyond the depths above.
  The unit bench unit_bira_formal runs the same harness on longer maps (up
  to 20 words, 4,000 runs per seed on three seeds, a fifth of them verify
  loads and about one in twenty cut by a reset), with every assertion on.
- The full-size analyzer (four rows, two columns, 15 strings) and memories
  wider than eight bits. Its unit bench compares it with the model and the
  exhaustive solver.
- A load in the two cycles after finish. The specification forbids it and
  leaves that result undefined.


Scheduler power
---------------

Instance
~~~~~~~~

The harness (``fv_sched``) holds tj_regs and tj_sched as tj_top connects
them, with two clusters of three memories (types 0, 0, 1 and 1, 1, 0). APB,
the TAP requester, the network ENABLE writes, the chain engines, the link
status, the error sources and the boot and fuse busy flags are free inputs.
Budget, weights, program and ENABLE are therefore written at any cycle,
including during a run, and a run can start with any budget.

In place of each hub link port a small model holds a launched group from the
cycle after its launch until its completion, and keeps the weight of a
completed group for one more cycle while the scheduler releases it. The
weight of a group is taken at the launch port (type entry weight times the
valid lanes), not from the scheduler.

Assumptions
~~~~~~~~~~~

- Reset is asserted in the first cycle and may come again at any cycle.
- A link port completes only a group it holds, never in its launch cycle.
- The time estimates and the results of the launch policy's comparators are
  cut free (yosys ``cutpoint``). The budget is therefore proved for every
  group size and cluster order the policy can choose, including the ties the
  specification leaves open.

Properties
~~~~~~~~~~

=========================== ================================================
Property                    Rule
=========================== ================================================
a_power_budget              POWER never exceeds BUDGET
a_power_held                POWER equals the weights held by the ports plus
                            the weight of a group completed in the previous
                            cycle
a_launch_fits               at a launch, POWER plus the group's weight is
                            within BUDGET
a_budget_locked             BUDGET does not change while a run, boot or fuse
                            operation is busy
a_table_locked              the type table does not change while a run, boot
                            or fuse operation is busy
a_launch_single             no launch to a cluster whose group is not
                            completed
a_launch_idle               a launch goes only to a cluster whose port
                            was idle in the previous cycle
a_launch_members            a group has at least one lane and distinct
                            present memories, all of the group's type
a_launch_enabled            every member was enabled at START
a_launch_once               no memory is launched twice in a run
a_idle_empty                outside a run no group is held or launched
a_done_answered             a run ends only after every launched group has
                            completed
a_done_once                 done rises only in the cycle busy falls
a_estimate_own              the time estimate gives no done pulse in the
                            cycle after a start, so a START drops the pulse
                            of an estimate an aborted run left running
=========================== ================================================

A lowered budget or a rewritten weight during a run is refused by the lock,
so a_budget_locked, a_table_locked and a_power_budget together cover both
cases. The h\_ assertions are induction helpers. They name scheduler
internals and its state codes, so they must follow a restructuring of
tj_sched.

The concurrent forms are in tj_sched_chk (a_power_budget_reg, a_power_ports,
a_budget_locked, a_table_locked, a_run_answered, a_done_held,
a_launch_answered_first, a_launch_group, a_launch_enabled_once, next to the
existing a_power_budget and a_launch_fits), so every top-level test runs
them. There a_done_held checks the port behavior that the proof assumes.

Results
~~~~~~~

========== ======= ================ ====== ========== ===========
Job        Mode    Engine           Depth  Reach      Time
========== ======= ================ ====== ========== ===========
sched      prove   smtbmc bitwuzla  16     unbounded  about 2 min
========== ======= ================ ====== ========== ===========

Not proved
~~~~~~~~~~

- That every pending memory is launched or skipped and that a run ends
  (liveness).
- Power at the memories behind the real link port and its stages.
- The launch policy's choices and the time estimates.

The specification's rules that a run waits for the estimate of its own
START and that a START after an abort begins from idle scheduler state are
not proved. tj_sched_chk asserts both in every top-level test
(a_estimate_own, a_start_idle, a_start_loaded, a_scan_fresh, a_form_fresh
and a_form_answer).


Repair chain length
-------------------

Instance
~~~~~~~~

The harness (``fv_chain``) connects tj_rchain to three tj_collar instances
through the command bus register of tj_cluster, with 256-word collars of
col_bits 4 (four row bits). Collar 0 has two spare rows (10 bits), collar 1
has no spares (the 1-bit pad segment) and collar 2 has one spare column
(9 bits). The harness computes the chain length, 20 bits, with its own
function from the segment layout of the specification. It keeps a
reference shift register of that length that knows every bit after a
shadow clear and forgets them all on a capture.

The harness follows the out-stream from each OPEN. The length check of
OPEN_ALL and OPEN_NEW ends when their capture is sent. LCH_OPEN sends no
capture, so for it the harness ends the check once L + 16 check shifts have
left the chain, and counts the load from there. The controller must answer
LCH_OPEN after that point, and every shift it makes before the answer is a
check shift that must not go upstream.

A stuck wire can be placed on any of the four chain wires: the cluster's
chain input, the two wires between collars and the wire back into the
controller. It holds 0 or 1 and changes only during a reset. The wire
into a collar stands for a stuck first bit of that segment, and the wire
into the controller for a stuck last bit of the chain. Bits inside a
segment are not modelled on their own.

In the enable and plain tasks the fault can instead be one collar's
chain_en_i, stuck at 0 or at 1. These tasks use a chain of three pads
(3 bits), so that whole loads fit in the search, and the cover job uses the
same chain. The harness also has an 8-bit layout for it (a 512-word collar
with one spare row of 6 bits, then two pads), which the search does not
finish in time for CI (see the results). The reference shift register does
not model a stuck enable, so a_chain_length is not asserted while one is
placed, and the enable, plain and cover jobs leave out the induction aids.

At 20 bits the check that compared only the last 16 bits out was wrong.
On that controller, this harness finds an OPEN_ALL with L = 3, whose
captured contents hold the marker at out-stream bits 3 to 18, and whose
UPDATE then passes on a chain 17 bits longer than L (bounded search,
27 steps).

On the controller before shifts were spaced, the enable task, without
a_probe_paced and the induction aids that this controller does not meet,
fails: an OPEN_ALL with the right L and the last pad's enable stuck at 1
runs its length check back to back and is answered with marker_ok = 1
(bounded search, 29 steps). On the 8-bit layout the same happens with
collar 0's enable (34 steps). A first version of the task with free link timing, on
an 11-bit chain, found the case of the design review there: a plain OPEN
whose marker and data come back to back, and MG_UPDATE sent (35 steps).

Assumptions
~~~~~~~~~~~

- Reset is asserted in the first cycle and may come again at any cycle.
- A chain command reaches the controller only while it is idle.
- A close (link restart) is followed by three cycles without a command or a
  shift, because the cluster takes nothing until the hub has seen its
  UP_READY.
- The group sequencer issues no capture, clear, update or commit. Its
  MG_WRITE, MG_READ and MG_CLEAR_NEW commands are free, so captured
  contents are arbitrary. The enable and plain tasks leave the sequencer
  out.
- A stuck enable shortens the chain, so an L that is too short by the same
  amount hides it. The length properties leave out that pair of faults:
  with a stuck enable they are stated for L equal to the chain length.
- In the plain task every OPEN is LCH_OPEN with L = 3, the length of its
  chain. Other lengths after LCH_OPEN are in the prove task.

Commands, lengths, refusals, shift data and repair_done are otherwise free.
In particular the hub's stream after LCH_OPEN_PACED need not start with the
marker. The length property for it is stated for the streams that do. The
timing of link shifts is free too in every task, back to back and with
pauses of any length, so the enable task shows that a paced load with a
stuck enable fails however its shifts are spaced. The length check is the
controller's own and keeps its timing.

Properties
~~~~~~~~~~

========================= ===================================================
Property                  Rule
========================= ===================================================
a_chain_length            every bit leaves the chain exactly 20 shifts after
                          it entered, never earlier or later, stuck wire
                          included
a_no_shift_after_mg       no shift reaches the collars in the cycle after a
                          capture, clear or update on the command bus
a_update_checked          MG_UPDATE is sent only after exactly L + 16 shifts,
                          none right after a link shift, whose last 16 bits
                          out were the marker, with out-stream bits 0 to L-1
                          zero after LCH_OPEN and LCH_OPEN_PACED, no pause
                          before shift L + 16 after LCH_OPEN_PACED, and a
                          passed length check after the other OPENs
a_update_marker           marker_ok of an UPDATE answer is that rule
a_update_refused          an UPDATE is refused exactly when no chain is open
                          or a group runs
a_open_cleared            every OPEN answer follows a shadow clear
a_open_marker             marker_ok of an LCH_OPEN, OPEN_ALL or OPEN_NEW
                          answer is the result of its length check, made
                          before the capture of OPEN_ALL and OPEN_NEW
a_open_length             an LCH_OPEN, OPEN_ALL or OPEN_NEW answered with
                          marker_ok = 1 has L equal to the collars' length
                          and no stuck wire or enable, for every L
a_update_length           an UPDATE answered with marker_ok = 1 has L equal
                          to the collars' length and no stuck wire or
                          enable, for every L and every data, when the
                          chain was opened with LCH_OPEN, OPEN_ALL or
                          OPEN_NEW or the stream after LCH_OPEN_PACED
                          started with the marker
a_update_sent_length      the same for every MG_UPDATE sent, so also for one
                          whose answer a link restart drops
a_probe_paced             a length check shift never follows a shift in the
                          cycle before
a_out_follows             each bit that left the chain for a link shift goes
                          upstream in the next cycle, and no bit of a length
                          check does
========================= ===================================================

Covers show an OPEN with a length check (LCH_OPEN, OPEN_ALL or OPEN_NEW)
whose check passes, fails on a shorter and a longer L and fails on a stuck wire or a stuck enable, an
UPDATE that passes at the right length, UPDATEs after LCH_OPEN_PACED that
fail for a shorter and a longer L, and a whole paced load with a stuck
enable that reaches its UPDATE.

The bound checker of tj_rchain holds the controller's rules (update,
length check, clear, upstream bits) as concurrent assertions in every
simulation. The length properties need the real chain, so their concurrent
form is in the harness and runs in unit_formal.

Results
~~~~~~~

============= ======= ================ ====== ============ =========
Job           Mode    Engine           Depth  Reach        Time
============= ======= ================ ====== ============ =========
chain_prove   prove   smtbmc yices     10     unbounded    18 s
chain_enable  bmc     abc bmc3         50     50 steps     69 s
chain_plain   bmc     abc bmc3         91     91 steps     110 s
chain_cover   cover   smtbmc yices     52     49 steps     27 s
============= ======= ================ ====== ============ =========

The times are from one run of ``make formal`` on the chain jobs alone, on a
loaded machine. The prove task covers every OPEN, LCH_OPEN included. The
enable task with free shift timing took 69 s, where the earlier one with
shifts held two cycles apart took 15 minutes. At this size it cannot show
the case that the pace rule of LCH_OPEN_PACED closes, because 3 data bits
cannot hold the 16-bit marker: with the pace rule taken out of the
controller (and the update rule properties, which name it, left out) the
task still passed. The pace rule itself is held by a_update_checked and
a_update_marker here and by update_checked in the bound checker of every
simulation. The enable task is bounded: 50 steps hold one whole paced load
of the 3-bit chain (19 shifts two cycles apart) up to its MG_UPDATE, and one
LCH_OPEN, OPEN_ALL or OPEN_NEW up to its answer, with a few cycles to spare.
On the 8-bit layout an earlier run, with the link's shifts held exactly two
cycles apart, found no failure through step 54 in about 11 minutes, and
step 55 had not finished a few minutes later, so that run was stopped short
of the 58 steps that a whole load needs, and that layout is not covered.
The covers need 49 steps, because a passing length check of 3 bits takes 19
shifts two cycles apart.

The plain task holds one whole load after LCH_OPEN. The length check of the
3-bit chain is answered at step 47 at the earliest, and a passing load of
19 more shifts sends its MG_UPDATE at step 87 and is answered at step 90. So
depth 91 holds the check, the load and the UPDATE answer, with stuck enables,
resets and shift timing free. We found those steps with a bounded run in
which that UPDATE was asserted never to happen (not kept as a task). The
task sends only LCH_OPEN, and only with L = 3, to stay within a few minutes.
The enable task run to depth 95 with LCH_OPEN reached only step 55 in
4 minutes, and the plain task with L free took more than 6 minutes to reach
step 87. LCH_OPEN with other lengths is in the prove task.

On this chain the load's own three rules already fail every stuck enable,
because 3 data bits cannot hold the marker. So the plain task cannot show
that an UPDATE after LCH_OPEN needs the result of the length check. That
rule is part of a_update_checked and a_update_marker, which the prove task
holds at every depth.

We checked that the plain task can fail. With the marker left out of the
result of the LCH_OPEN length check (clean_q and marker_ok_q in RC_SETTLE),
it fails on a_open_length and a_open_marker at step 47 (11 s). In that
trace collar 0's chain_en_i is stuck at 1, so the chain loses every bit and
the zeros that leave it pass the check. The enable task fails in the same
way at step 41, the prove task no longer closes (h_clean and h_settled),
and unit_formal fails on s_open_marker.

Link pipe
---------

The harness (``fv_pipe``) compares tj_link_pipe with a delay line of its own
that drops every beat present during a reset, and counts beats in and out
for each valid bit. Inputs and reset are free after the first cycle.

==================== ========================================================
Property             Rule
==================== ========================================================
a_valid_delay        valid_o equals valid_i of STAGES cycles earlier, zero
                     if a reset came since
a_data_delay         with a valid bit set, data_o is data_i of STAGES cycles
                     earlier
a_beats_kept         beats in minus beats out equals the beats inside, so
                     none is lost or duplicated
==================== ========================================================

The jobs pipe_s0, pipe_s1 and pipe_s4 prove this unboundedly (k-induction,
depth 8, smtbmc yices) in about 1 s each.


Chain port ownership
--------------------

The harness (``fv_chainmux``) places tj_hub_chain_mux between three free
owners (loader, fuse controller, APB chain engine) and a link port model
with one command waiting at a time, a free answer and a free ready input.
It follows on its own each command held back for a link that is not
ready.

Assumptions: an owner requests only while its command slot is free, the
link answers only a waiting command, and ownership moves only while no
command waits at the port or is held back.

==================== ========================================================
Property             Rule
==================== ========================================================
a_owner_request      the link carries the commands and shifts of the owner
                     and of no other port, commands only while it is ready
a_ready_only         no command reaches the link port while it is not ready
a_only_owner         a port that does not own the chain sees a busy slot,
                     no answer and no chain bits
a_one_answer         an answer or chain bit reaches at most one port
a_answer_kept        every answer and chain bit reaches the owner, and a
                     held-back command is answered two cycles after it
a_held_refused       that answer is refused with marker_ok low
a_held_busy          every port sees a busy slot in the cycle between
a_issuer_answered    an answer goes to the port that issued the command
a_single_issuer      at most one command is outstanding over all ports
==================== ========================================================

The job chainmux proves this unboundedly (depth 4, smtbmc yices) in about
1 s.


Handshake
---------

Instance
~~~~~~~~

The harness (``fv_handshake``) runs tj_handshake with 4-bit data and two
clocks on a global step (``multiclock on``). Both sides are in reset for the
first edge of each clock, and with RESETS either side may be reset again at
any step, synchronously or, where the task says so, asynchronously. With
FREE_CLOCKS either clock may stop or run at any ratio. Without it each clock
toggles at least every second step, so both periods are 2 to 4 steps (fair
clocks). The source notes each word it hands over and how many words the
destination had taken by then, so every delivery is matched to one word.

The safety proofs with free clocks are the three tasks of
``handshake_mixed``, one each for synchronous resets, an asynchronous source
reset and an asynchronous destination reset. They use a synchronizer model
(``fv_sync2_skew``) in place of tj_sync2. When two or more
bits of its input have changed since its last edge, any of them but not all
may be sampled at the old value, once, so the bus shows any mix of old and
new bits for one cycle. Every bit that crosses is a signal of its own, so a
mix only delays some of them by a cycle. The harness parameter MIXED_SAMPLES
therefore adds one edge to each bound that counts synchronizer edges: 4
destination cycles for presentation, 3 late destination edges after a source
reset, and 3 source edges for a destination reset to stop acceptance. The
other tasks keep tj_sync2 and the bounds of 3, 2 and 2.

The same three tasks used to run with tj_sync2 as well
(handshake_reset_sync, handshake_reset_async and
handshake_reset_dst_async). They were taken out of ``make formal``, because
the model may also sample every bit new at every edge, as tj_sync2 does, so
every trace of those tasks is a trace of the mixed tasks. The model never
samples all changed bits old, because that only delays the whole bus by a
cycle. Note that the mixed tasks check the bounds of 4, 3 and 3. The
tighter bounds of 3, 2 and 2 are now held only by handshake_progress, with
fair clocks to depth 32, and by tj_handshake_chk in simulation. On the last
run before their removal, one task at a time on a loaded machine, the three
tasks passed at depth 56 in 60, 56 and 201 s, so ``make formal`` is about
5 minutes shorter.

A recovery step takes one round trip, and a round trip takes a different
number of cycles on each side, so the harness counts rounds. A round ends at
a destination edge that follows at least one source edge since the previous
destination edge. Every round holds an edge of each clock.

Properties
~~~~~~~~~~

==================== ========================================================
Property             Rule
==================== ========================================================
a_taken_once         a word is delivered at most once
a_deliver_accepted   a delivery belongs to the latest word handed over
a_deliver_data       the delivered data is that word
a_done_delivered     src_done follows the delivery of that word
a_ready_in_reset     the source is not ready while it is in reset
a_valid_in_reset     the destination presents nothing while it is in reset
a_present_live       a word is presented only while its source has not been
                     reset since, or within 2 destination edges of that reset
                     (3 with mixed samples)
a_present_in_time    an accepted word is presented within 3 destination
                     cycles (4 with mixed samples), unless its source is
                     reset or the destination is reset after the second
                     source edge before acceptance (the third with mixed
                     samples)
a_step_in_time       a recovering side takes its next step within 6 rounds
                     of its last step or of the end of the resets
a_notice_in_time     once neither side is recovering, both sides see the
                     other as ready within 3 rounds
a_ready_in_time      after a delivery the source is ready again within 8
                     rounds
==================== ========================================================

Rounds in which the destination presents a word do not count towards
a_step_in_time and a_notice_in_time, because the destination mirrors nothing
until its user takes the word. A reset of either side clears every count.
The last three properties assume fair clocks and are checked only without
FREE_CLOCKS. a_present_in_time holds for any clocks, because the request
needs two destination edges to cross and the capture one more.

The six recovery steps and the notice give the bound the crossing owes
after a reset: at most 6 x 6 + 3 = 39 rounds from the end of the later reset
until both sides are ready, with the destination idle. At 50 MHz tck and
400 MHz clk a round is one tck cycle.

Covers show a word completed, a word delivered after resets, a word
delivered after a later reset of each side, and each bound reached exactly.
The steps are in the results below.

Results
~~~~~~~

========================= ===== ============ ===== ============ ======== ======
Task                      Mode  Engine       Depth Clocks and   Status   Time
                                                   resets
========================= ===== ============ ===== ============ ======== ======
handshake_progress        bmc   abc bmc3     32    fair, sync   PASS     88 s
handshake_cover           cover smtbmc yices 52    fair, sync   PASS     32 s
handshake_mixed_sync      bmc   abc bmc3     56    free, sync,  PASS     661 s
                                                   mixed
handshake_mixed_async     bmc   abc bmc3     56    free, source PASS     579 s
                                                   async, mixed
handshake_mixed_dst_async bmc   smtbmc       56    free,        PASS     118 s
                                bitwuzla
                                                   destination
                                                   async, mixed
========================= ===== ============ ===== ============ ======== ======

The depth is in global steps. The times are wall-clock seconds on a machine
with about twice as many runnable jobs as cores, elaboration included, with
sby started once per task and up to three proofs running at once. Past depth
56 the tasks grow quickly. handshake_mixed_dst_async runs on Bitwuzla,
because abc bmc3 slows by about a third per step past step 40 on it and
took 489 s here (817 s in one eight-core CI run). Its time is from one run
alone on a quiet machine, so it does not compare with the other rows.

The cover task reaches its covers at these steps:

====================== ==== =================================================
Cover                  Step Trace
====================== ==== =================================================
c_step_slowest         21   a step that waits 5 rounds
c_notice_slowest       34   a notice that waits 2 rounds
c_present_slowest      38   a word presented on its third destination cycle
c_word_after_resets    38   a word delivered after the first recovery
c_word_after_src_reset 38   a word delivered after a later source reset
c_word_after_dst_reset 38   a word delivered after a later destination reset
c_word_done            45   a word completed back to the source
====================== ==== =================================================

After a reset of both sides the reset values of the mirror flop and the
synchronized step bit answer the first steps at once, so the first word
crosses by step 38. Recovery from a reset of one side after a word has been
delivered takes six full round trips. A cover run of the same
harness at depth 90 with the two reset flags set only by a reset after a
delivery (not kept as a task, 1012 s) first reached a word after such a
source reset at step 70 and after such a destination reset at step 75. The
proofs at depth 56 therefore cover resets during the first recovery and
around the first words, and not a full recovery after a delivery.

With the number of recovery steps cut from six to four,
handshake_mixed_dst_async fails on a_deliver_data at step 48 (670 s). In
that trace the destination is reset after it has recovered, while the
source is still recovering. The destination then takes its four steps on
four consecutive edges, faster than any round trip, so every answer is
stale. It captures a request that the source had dropped and delivers a
word that was never handed over. With five steps the same task passes to depth
56 (833 s), so the proofs show that four steps are too few but not that
five are. The sixth step comes from the count of stale mirrors in the
specification, which leaves two answers made after the other side dropped
its word.

handshake_progress is bounded well short of the bounds it checks. At depth
32 it covers the first steps of the recovery from the first reset, where
c_step_slowest is reached. It reaches no notice and no delivery, so
a_notice_in_time and a_ready_in_time are not exercised in that task. The
bounds of 6, 3 and 8 rounds were set with the earlier recovery codes, whose
steps took the same round trip, from these runs:

- bmc finds a trace with a step bound of 5 (step 15) and with a notice bound
  of 2 (step 38). With a ready bound of 8 and resets it passes to depth 48.
- A step bound of 6 passed to depth 38 before the run was stopped, and a
  notice bound of 3 passed to depth 48.
- The unit bench unit_formal runs the same harness at a clock ratio of 7 to
  3 with resets on both sides. With a ready bound of 7 it fails on every seed
  tried (4 to 10), and with 8 it passes on seeds 4 to 18.

With the earlier codes we also checked that the progress properties can
fail. With the recovery code held at its second step, handshake_progress
failed on a_step_in_time at step 27, and unit_formal failed on
s_step_in_time. With the destination acknowledge never released,
unit_formal failed on s_ready_in_time. These runs were not repeated with
the step bits.

The concurrent forms run in unit_formal, which also runs tj_handshake_chk.
That checker holds every word to the 3-cycle presentation bound in the TAP
tests at the top level.

Not proved
~~~~~~~~~~

- Transfers and resets past the depths above, in particular a full
  recovery from a reset of one side after a word has been delivered.
- a_notice_in_time and a_ready_in_time in formal, and a_step_in_time for a
  reset of one side after the first recovery. The unit bench checks them.
- The tj_sync2 bounds of a_present_live and a_present_in_time (2 late
  edges, 3 cycles, 2 source edges) with free clocks or past depth 32. The
  mixed tasks prove each of them with one more edge.
- A word may still be presented on the first 2 destination edges after its
  source is reset, because the request is already in the synchronizer. That
  word was handed over before the reset, and the specification lets it
  complete.


TAP register access
-------------------

Instance
~~~~~~~~

The harness (``fv_tap_regacc``) runs tj_tap_regacc with its two crossings
and the synchronizer model of the mixed handshake tasks (``fv_sync2_skew``),
on a global step with free clocks. It checks the answer window of the tck
side against a clk reset, which the handshake harness cannot see.

A trace starts with both sides idle and both crossings recovered, as they
are long after a reset. From reset the first word of a crossing arrives at
step 38 (see the handshake covers), which would leave little depth for an
access. In the start state every recovering bit is low, every step count is
at six, every step bit, request, acknowledge and presented word is low, and
every synchronizer has settled on the bits it samples. The mirror flops are
free. The tck side and the clk side of tj_tap_regacc start idle, with the
report fields free.

The shift register is a cut point, so at every Update-DR the solver picks any
GO bit, address and data. That is more than a tester can shift, and it lets
one trace hold several accesses. TRST and Test-Logic-Reset are not used.

Assumptions
~~~~~~~~~~~

- REGACC is the instruction. Capture-DR, Shift-DR and Update-DR never come
  together, and an Update-DR follows a Capture-DR since the previous one.
- The register port acknowledges only a request, and error comes only with
  the acknowledge. The acknowledge may come after any number of cycles.
- rst_n is free from the first step on. Both clocks may stop or run at any
  ratio.

Properties
~~~~~~~~~~

Clk resets are counted from their first clk edge, and the harness reads the
count on tck edges, so a reset counts as before a tck edge only if its first
edge comes at an earlier step.

======================= ======================================================
Property                Rule
======================= ======================================================
a_finished_after_answer an access that reads as finished had no clk reset
                        between its start and the tck edge that took its answer
a_lost_before_fourth    an access that reads as finished had no clk reset
                        between the clk edge that sampled its acknowledge and
                        the fourth rising tck edge after it
======================= ======================================================

The first is the rule of the REGACC section, and the second the bound
stated there. Both run in simulation as well, as a_finished_before_clk_reset
and a_lost_before_fourth of tj_tap_regacc_chk, in every test that has the
TAP.

Covers show an access finished, an access cut off by a reset that began
after its answer was taken, and an access finished although a reset began
before the fifth rising tck edge after its acknowledge. The last shows that
the bound cannot move one edge later.

Results
~~~~~~~

================ ===== ============== ===== ======== ======
Task             Mode  Engine         Depth Status   Time
================ ===== ============== ===== ======== ======
tap_regacc_prove bmc   smtbmc         56    PASS     68 s
                       bitwuzla
tap_regacc_cover cover smtbmc         40    PASS     32 s
                       bitwuzla
================ ===== ============== ===== ======== ======

The depth is in global steps from the idle start. The times are wall-clock
seconds, one task at a time on a shared machine. The covers are reached at step 19
(cut off after the answer was taken) and step 27 (finished, and finished
with a reset before the fifth edge), so the depth holds about twice the
shortest access with a reset in its window.

With the window of two tck edges that the tck side had before, the proof
fails on both properties at step 25 (18 s). In that trace the clk reset
begins one step before the tck edge that takes the answer. The acknowledge
of the request crossing falls on the clk edge on which its recovering bit
rises, and the model samples the recovering bit late, so the tck side would
act on the reset on the fourth tck edge, one edge after the window. With
a_finished_after_answer left out, the same change fails on
a_lost_before_fourth alone at step 25. A cut-off that ignores the reset flag
and acts only on a dropped request fails on both at step 27. The bound that
the specification gave with the old window, always cut off before the third
tck edge after the acknowledge, held on it to depth 56 (60 s), so the old
window broke only the rule on the edge that takes the answer.

Not proved
~~~~~~~~~~

- Traces past 56 steps, and accesses that begin during a recovery or after a
  TRST or a Test-Logic-Reset.
- The bound that a reset after the seventh rising tck edge never cuts the
  access off. It needs clk at least as fast as tck, and the tap unit bench
  checks it at 400 MHz clk and 50 MHz tck.
