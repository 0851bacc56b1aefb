Design review
=============

The plan was reviewed before any design work by engineers who had no part in
it and saw only the requirements and the plan. They worked concrete cases
through it step by step, recomputed its budgets and reported only faults they
could show. A second review of the revised plan added five more cases
(RV-1 to RV-5). Every finding below has its failing case, its severity, what
we changed or why we did not, and the test or run that covers it.

Test names are those of the test lists in dv/tests/cases. A name such as
unit_boot is a unit testbench, followed by its cases, and proofs are named
as make formal reports them (chain_prove). Whether each test currently
passes is kept in the known-issues list, not here.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - DR-1
     - A 4,096 x 72 type, mux 8, four spare rows and row key 0x0A4. In
       spare-row map the spares replace port rows 0 to 3, but a walk of
       physical rows 0 to 3 reaches port rows 0x0A4 to 0x0A7. No spare row is
       tested, a fault in spare row 2 goes unseen, and a fail on main row
       0x0A4 marks a good spare bad, so a repairable memory is called
       unrepairable.
     - high
     - A spare-row pass walks port rows 0 to Rs-1 with the row key bypassed,
       and a fail on port row i marks spare row i bad.
     - dr1_row_key
   * - DR-2
     - Spare row 0 takes row 100 at wafer sort and is committed. At final
       test spare row 0 fails on bit 9. The plan called the memory
       unrepairable, although a new spare column on bit 9 covers the only
       failing cell.
     - high
     - The array phase runs with the committed spares active. A fail on a
       committed row can be covered by new columns or a higher replacement
       row, and a fail under a committed column only by a higher column.
       The spare test does not judge committed spares, and the solver takes
       them as fixed.
     - dr2_committed, unit_bira committed, unit_solver
   * - DR-3
     - Bit 9 fails in rows 10, 20 and 30, and both spare columns fail only
       when mapped onto bit 9. One retry takes column 1 after column 0, fails
       verify again and gives up, while four spare rows would repair the
       memory.
     - high
     - Retry repeats while every suspect of the latest verify is a new spare,
       at most Rs + Cs rounds.
     - dr3_retry
   * - DR-4
     - A type entry is edited so its segment is 24 bits while the collars
       hold 22. The fuse count pass decodes misaligned chains, makes records
       for spares never enabled, and blows a valid-looking pass. Fuse bits
       cannot be cleared.
     - high
     - The count pass shifts behind the marker and refuses the pass before
       any bit is blown unless every marker appears at its computed length.
       The check is repeated before the CRC, and a late failure programs the
       CRC complement and reports an error. Configuration is locked during
       fuse operations (DR-5).
     - fuse_chain_mismatch (nothing blown), fuse_chain_late (CRC
       complement, ERR_CHAIN) and the six fuse_chain_length_* tests
   * - DR-5
     - Budget 100, groups of types A (40) and B (50) running, active power
       90. Firmware raises A's weight to 60 mid-run. Active power reads 110,
       or a subtract-at-end counter later lets a launch reach 120. Program
       and section writes mid-run also escape the start check.
     - high
     - Budget, type table, march program and section ranges are locked from
       the start of a run, boot or fuse operation until it ends (PSLVERR, no
       effect). Group weights are latched at launch.
     - dr5_locks for runs and fuse_locks for boot and fuse operations. The
       scheduler's power assertion and the testbench's power check at the
       collars are on in every test.
   * - DR-6
     - A response enters tj_top from a collar flop, crosses the 32-to-1 lane
       mux and then all of analyzer stage 1, about 26 gate levels plus the
       input delay, more than 2.5 ns.
     - high
     - The lane mux output is registered in tj_cluster, inside the fixed
       response latency, so stage 1 starts from a flop.
     - make synth-bira times tj_bira alone at 400 MHz, and make pnr lays
       out tj_bira (pnr-bira) and the cluster's own logic with its lane
       register at two memories (pnr-cluster_flat) at both corners. The
       32-to-1 lane mux is timed at 32 memories only by make synth-cluster.
   * - DR-7
     - Budget 100, four memories of weight 20 in cluster 0 and four of weight
       30 in cluster 1, equal group time T. First-come forming takes 3T
       against a bound of 2T. A second shape (budget 5, sixteen short
       memories against four long ones of 4T) loses 25%. A bound taken from
       the groups the scheduler formed would hide the loss.
     - medium
     - The bound is computed from full groups, independent of the
       scheduler. The launch policy is designed on the model against three
       fixed mixes that include both shapes.
     - test_time on MIX_A, MIX_B and MIX_C
   * - DR-8
     - One cluster already holds four analyzers (about 52,000 cells), so no
       reduced tj_top gets under 40,000 cells, and a 65,000-cell layout needs
       about 20 GB and over two hours.
     - medium
     - Layout runs unit by unit from one config and SDC.
     - make pnr, one layout per block as listed in the README's layout
       table, and top-wiring-min and top-wiring-full, which check that
       tj_top holds no cell. The cluster is laid out flat with stand-ins
       for its analyzers, which are laid out alone (see the known issues).
   * - DR-9
     - With diagnosis on, early exit ends the array phase of an unrepairable
       memory, so the log misses later fails.
     - low
     - Diagnosis disables early exit.
     - diag_unrepairable
   * - DR-10
     - After a clk reset the collars pass functional traffic before the
       repairs are reloaded.
     - low
     - Collars hold func_busy_o from reset until repair_done.
     - dr10_busy in the build without fuses, boot_chain_broken and
       boot_accept_s0 and boot_accept_s4 in the build with fuses
   * - RV-1
     - A committed spare goes bad at a later pass. Unless a new spare can
       take over its cells, the memory is lost although spares remain.
     - high
     - Fixed by the cell supply priority (the highest-index enabled spare
       supplies the cell) and the analyzer's replacement rows and columns.
     - dr2_committed, unit_bira committed, unit_solver
   * - RV-2
     - A clk reset while a TAP register write is in flight. The TCK side
       still holds its request, and after reset the write would be replayed
       into the freshly reset registers.
     - medium
     - Rule settled. After a clk reset the clk side raises a reset flag and
       accepts no TAP request until the TCK side has dropped its request and
       acknowledged the flag.
     - tap_clk_reset_s0 and tap_clk_reset_s4 (a clk reset with a REGACC
       write in flight, with tck running and stopped), unit_tap clk_reset
       and trst
   * - RV-3
     - Collars sit far from tj_top in the floorplan. The command bus,
       response buses and chain are registered only at their ends, so those
       wires must cross the die in one 2.5 ns cycle.
     - medium
     - Fixed by the cluster split. Each tj_cluster is its own block placed
       among its memories, the wide buses stay local, and the hub reaches
       each cluster over a narrow link with 0 to 4 register stages per
       direction (see the review of the split below).
     - the top-level tests at no stages and their _s4 variants at four
       (one_cluster_s4, random_chips_s4, link_resets_s4 and the others),
       and test_time at two stages on MIX_A, MIX_B and MIX_C
   * - RV-4
     - A memory fails verify, or runs out of retry rounds, with new spares
       still in its active register. A later fuse pass captures them and
       records a repair that was never verified.
     - high
     - Fixed. At the end of a group every lane whose verdict is
       UNREPAIRABLE or VERIFY_FAIL, and every lane of an aborted group, gets
       its new spares cleared, so a spare that failed verify or was never
       verified by an aborted group is never captured or committed. A
       VERIFY-only re-test that passes keeps the earlier soft repair.
     - corners (a spare column that fails only in verify), dr3_retry and
       abort_phases (no new spare left after an abort), and wafer_sort and
       random_chips in the build with fuses, where the fuse image is
       compared with the model's records.
   * - RV-5
     - A fuse bit of a pass header is refused. The records behind it are
       still blown, and the header count that later passes depend on may be
       wrong.
     - medium
     - Rule settled. No record is blown unless the header reads back with
       the intended majority count, and the whole pass is read back bit for
       bit before success or commit.
     - fuse_refused_header, fuse_refused_bit


Review of the cluster split
---------------------------

Moving each tj_cluster out of tj_top onto a narrow registered link was
reviewed by an engineer who saw only the requirements and the revised plan.
The power reservation across the link, the boot budget with link latency,
the diagnosis hold and the per-group link overhead were checked and found
sound. The cases below were fixed in the plan before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - LR-1
     - The cluster leaves a 3-cycle reset 5 cycles before the hub enters
       its own. Its one-time ready report is lost in the hub's reset and
       boot waits for ever, or the hub still out of reset sends a launch
       that the fresh cluster runs without a power reservation, or half a
       message is completed by the first beat of the next one. With the hub
       reset first, a chain access in the first cycle after reset is lost
       in the cluster and PREADY never rises, and diagnosis beats from
       before the reset shift every later log word.
     - high
     - The hub repeats DN_SYNC with a new epoch until UP_READY with that
       epoch returns and drops other upstream messages meanwhile. The
       cluster ignores everything until DN_SYNC and drops partial messages.
       Every beat marks a message start. A request to a cluster whose link
       is not ready is refused with ERR_LINK, never left waiting. The
       protocol is model-checked (make model).
     - link_resets, link_double_hub_reset, link_chain_reset,
       link_cut_launch, link_faults and reset_midrun, each with its _s4
       variant at four stages, and boot_reset_s0 and boot_reset_s4
   * - LR-2
     - A chain of 224 bits plus the 16-bit marker is not a multiple of the
       32-bit APB shift, so software cannot make the marker leave at the
       checked position.
     - none
     - The specification already shifts min(32, L + 16 - 32k) bits on the
       k-th write, so the marker always lands exactly.
     - link_chain_pad, chain_capture
   * - LR-3
     - A collar with no spares passes its chain input straight to its
       output, so a row of 32 such collars is one combinational path across
       the cluster that no unit layout times.
     - medium
     - A collar with no spares has a one-bit pad segment, so every collar's
       chain output is a flop.
     - make lint-collar at a no-spare geometry, link_chain_pad, and the
       chain proof's prove task (chain_prove), whose chain holds a pad
       segment
   * - LR-4
     - At boot cluster 5 fails its marker check and is not updated, yet
       repair-done releases its collars to mission traffic on unrepaired
       memories.
     - low
     - Repair-done reaches only the clusters whose update passed. The
       others stay busy until software writes CTRL.RELEASE.
     - boot_chain_broken and the six boot_chain_length_* tests


Review of the chain length check, the link answer bound and the crossing recovery
---------------------------------------------------------------------------------

The shadow clear and length check of the repair chain, the cluster's answer
bound to DN_SYNC and the single-bit recovery of tj_handshake were reviewed
from the requirements, the plan and the specification alone, without the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - CR-1
     - Collar 1 of a cluster of two 66-bit segments has chain_en_i stuck at
       1. During back-to-back shifts it shifts with the others, so the out
       stream is 132 zeros and the marker, and the UPDATE passes. Between
       the last shift and MG_UPDATE it shifts twice more on its own, so its
       segment is loaded two places off with marker_ok = 1.
     - high
     - Two shifts of one chain are never in consecutive cycles. The APB
       chain engine, the loader and the fuse read-out leave an idle cycle
       after every shift, the length check shifts every other cycle, and a
       link shift right after another fails the load. The faulty collar
       then also shifts in every idle cycle, its segment looks shorter and
       the marker leaves below L. A stuck-at-0 enable already failed. Boot
       at 1,024 memories of 66-bit segments now takes about 5,000 cycles.
       A pause longer than one cycle still let data that repeats the marker
       pass after a plain OPEN. LCH_OPEN now runs the length check as well,
       and where its slots allow the loader opens with LCH_OPEN_PACED,
       whose UPDATE fails on any such pause. A paced chain that fails is
       loaded again after LCH_OPEN.
     - top-level tests enable_stuck*, fuse_enable_stuck* and
       boot_enable_stuck*, the chain proof's enable task (either enable
       value on each collar of a 3-bit chain, free shift timing, bounded at
       50 steps), unit_boot budget_1 and budget_2 (one paced load per
       chain), and shift_paced and update_checked in the tj_rchain checker
       on every top-level test
   * - CR-2
     - A DN_SYNC reaches a cluster in the middle of an OPEN_ALL length check
       of 2,112 bits. If the check ran on, UP_READY would leave about 2,100
       cycles late, a second hub reset would take it as the answer to its
       own DN_SYNC, and the real answer would raise a false link fault.
     - medium
     - A DN_SYNC stops every chain command, the length check included, in
       the next cycle. The specification says so in Link start and resets.
     - a_sync_answered in the cluster checker on every top-level test; no
       directed test sends DN_SYNC during a length check yet
   * - CR-3
     - With a synchronizer bit that settles one edge late, a clk reset just
       before the tck side takes a REGACC answer is learned after its
       two-cycle watch, and the access reads as finished where the REGACC
       section promises LOST.
     - low
     - The tck side now watches three tck cycles after it takes an answer,
       and the REGACC section states the bound that holds with late bits
       (always LOST before the fourth rising edge).
     - tap_regacc_prove holds the finished rule and the LOST bound with
       late and mixed synchronizer samples to depth 56, and
       handshake_mixed_sync, handshake_mixed_async and
       handshake_mixed_dst_async hold a_deliver_data with late bits to the
       same depth. unit_tap regacc_cut checks the bound in simulation.
   * - CR-4
     - The crossing text gave three round trips (about 12 tck cycles) in one
       section and six steps (at most 39) in another, and its per-step
       bound ignored a late-settling bit.
     - specification
     - Clock crossing, TAP reset and REGACC now give one bound in rounds
       that holds with late bits.
     - handshake_progress (to depth 32)
   * - CR-5
     - A collar of width 72 wired where its type entry says 144 has the
       same segment length, so no chain check sees it, although the
       Integration section said a geometry mismatch shows up as a chain
       error.
     - specification
     - The Integration section now says which mismatches are seen.
     - chain_mismatch and the six chain_length_* tests for the mismatches
       that are seen. A mismatch of equal length cannot be seen and stays
       in the known-issues list.


Review of the abort time-out and the paced chain load
-----------------------------------------------------

The answer time-out that now covers the UP_DONE of an aborted group, with
the cluster's bound LINK_ABORT_MAX, and the paced boot load (LCH_OPEN_PACED,
with the length check moved onto LCH_OPEN) were reviewed from the
requirements and the specification alone, without the RTL.

We found no fault when ABORT crosses UP_DONE, when a cluster reset ends
just before, in or just after the cycle of the time-out, when the hub is
reset during the wait, or when START follows the time-out. The abort bound
recomputes to 88 cycles behind a full diagnosis buffer plus one cycle per
single-beat answer (at most about six RESULT reads fit in that time), so the hub
takes the UP_DONE within 136 cycles at four stages each way, inside the 138
its checker allows. We worked a collar with chain_en_i stuck at 0 or 1 at
the first, a middle and the last position through segments of 1 to 66 bits.
With shifts exactly two cycles apart the faulty segment always looks at
least one bit short, or loses every bit when it is first and of odd length,
so every length check, every paced load and the second load fail whatever
data follows the marker. We found no fault in the fuse read-outs or in a
reset during shifting followed by a reboot. The faults are below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - AR-1
     - Cluster 1 is reset alone during a run and comes back. Its UP_READY is
       on link_up_valid in cycle R, and the port sends the whole program
       (81 beats) from R+4 to about R+84. Power frees and the scheduler
       launches a group to cluster 1 in R+10, and ABORT completes in
       t = R+11. DN_LAUNCH waits behind the program until about R+85, so
       DN_ABORT, which must follow it, is on link_dn_valid in about R+87.
       The Abort section promises it by t+4 (R+15), and its cmd_o bound of
       t+Sd+9 rests on that.
     - specification
     - The design never queues a launch behind the copy. The scheduler
       launches only to a cluster whose port was idle in the cycle before,
       and a port is not idle while its program copy is on the link, so the
       launch in R+10 cannot happen. The Abort and Scheduler and power
       sections say so.
     - abort_after_copy (the launch waits for the copy, DN_ABORT by t+4,
       no operation after t+Sd+9), launch_after_reset and
       abort_after_reset (the same after a cluster reset alone)
   * - AR-2
     - Cluster 1 is held in reset from before its group's launch, as in
       abort_held_bound. DN_ABORT is on link_dn_valid in cycle s, and
       software reads RESULT[1][0], whose request the port takes in
       s+2,000. The count started at s, so the read is refused in about
       s+8,191 after about 6,200 wait states. The wait-state table for an
       access to a cluster already held in reset gives LINK_TIMEOUT + 6
       (8,198), and the answer time-out rule says a request with no answer
       after it is refused LINK_TIMEOUT cycles after it is taken.
     - specification
     - Both places now say that an answer already owed shortens the
       wait by the cycles it has been owed.
     - abort_held_bound and abort_in_reset check that an owed UP_DONE
       times out with DN_SYNC LINK_TIMEOUT + 1 cycles after DN_ABORT, and
       link_timeout that a RESULT read with nothing owed is refused after
       LINK_TIMEOUT + 6 wait states. No test reads RESULT while an answer
       is already owed.
   * - AR-3
     - Cluster reset alone says that a group launched to a cluster held in
       reset waits until the reset ends or until a RESULT read or a chain
       write to that cluster meets the time-out. A chain write during a
       run is refused at once with PSLVERR, so no chain write can end that
       wait.
     - specification
     - The sentence now names the RESULT read only.
     - meet_reset_launch (a RESULT read ends the wait of a group launched
       to a cluster held in reset)
   * - AR-4
     - 1,024 memories of 66-bit segments, one type, a fuse array answering
       in four cycles and 150 records in four passes, of which 60 name
       slot 1 (two spare rows of memory 30 in each of 30 clusters). At one read every five
       cycles a record of 24 bits takes about 3.75 cycles, so the 164
       cycles of the marker and slot 0 read about 43 of them. Slot 1
       waits, the paced load fails its pace rule, and every chain is
       loaded a second time after LCH_OPEN. That adds the length check of
       2L+36 = 4,260 cycles and a whole load of about 4,270, so
       repair-done comes after about 13,600 cycles instead of 6,000. The
       known-issues entry for the second load gives about one and a half
       times a paced boot, where this case is about 2.7 times.
     - high
     - Fixed by the paced load with a shared store (PR-1 to PR-3). Every
       chain starts together and records wait in need order, so slot 1
       no longer waits.
     - unit_boot budget_crowded, every chain loaded once
   * - AR-5
     - 1,023 memories of a 66-bit type (8,192 words, mux 4, four spare
       rows, two spare columns) and one memory without spares at index 0
       of cluster 5, so cluster 5 has a one-bit pad slot and a chain of
       2,047 bits while the other clusters have 2,112. A slot is shorter
       than 16 bits and the slots differ between clusters, so every chain
       is opened with LCH_OPEN. The 2,112-bit clusters answer 4,260
       cycles after their clear, the marker starts at about cycle 4,350,
       and the 2,128 shifts and the update bring repair-done to about
       8,600 cycles, against 6,000. Any mix of two segment lengths behaves
       the same. Before the change this layout booted in about 5,000
       cycles.
     - high
     - Fixed by the paced load with a shared store (PR-1 to PR-3). Every
       chain is opened with LCH_OPEN_PACED and follows its own layout, so
       slots may differ between clusters.
     - unit_boot budget_mixed, every chain loaded once


Review of the paced boot load
-----------------------------

The change of the boot load from lockstep slots to one pace per chain was
reviewed from the requirements, the plan and the chain and loader sections
of the specification. The change itself answers AR-4 and AR-5. We found
sound the stuck shift enable guarantee under the new pacing, a reset in
mid-load, a bad pass, the four-way merge with one fuse read outstanding and
the read-out writing records in need order. The faults are below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - PR-1
     - Shorter chains start later so that all end together. Cluster 0
       holds 32 memories of 66 bits (a 2,112-bit chain) and clusters 1 to
       31 hold two 66-bit memories and 30 pads (162 bits). Records ordered
       by segment position put the 124 short-cluster records ahead of
       cluster 0's slot 2, which is needed 3,636 cycles before them, so
       they must be held that long or cluster 0 stalls.
     - high
     - Every chain starts in the same cycle, so field offset and then
       cluster is the order of need.
     - unit_boot budget_pr1
   * - PR-2
     - Every chain has 2,112 bits. In 25 clusters slot 0 names only spare
       row 0 and slot 1 names the other five spares (150 records). Slot
       1's records are needed 188 to 278 cycles after the start, but 71
       of them must be read before the slot-0 bits leave 66-bit segment
       buffers, and the staging left beside 32 such buffers holds about
       54. Every chain loses its pace and is loaded again, about 13,500
       cycles.
     - high
     - Records wait in one shared store in need order, with two field
       registers per cluster, instead of 32 expanded segment buffers.
       Staging is 3,973 bits, counted from the RTL.
     - unit_boot budget_pr2
   * - PR-3
     - The start cannot be chosen from the first segments. With slot 0
       empty and slot 1 full in 25 clusters, an early start leaves record
       150 arriving 280 cycles late. With all 150 records in slot 0 of 25
       clusters, reading them takes about 585 cycles against a need within
       146 cycles of the start.
     - high
     - The chains start once every record is merged or the store is
       nearly full, whichever comes first, so the start follows the records
       actually read. The store feeds four records a cycle into the field
       registers.
     - unit_boot budget_pr3a, budget_pr3b, budget_dense_fields,
       budget_types, each against 6,000 cycles
   * - PR-4
     - Collar 5 of cluster 9 has its shift enable stuck at 0. The paced
       load fails its update, the plan loads it again after a 4,260-cycle
       length check, it fails again, and repair-done comes after about
       13,500 cycles while the 31 good clusters stay busy.
     - medium
     - A chain the loader paced exactly that fails its update is faulty.
       It is not loaded again, its error is reported and the other
       clusters are released at once. Only a chain with a late record is
       loaded again, and the loader closes it without update first.
     - unit_boot stuck_enable, stuck_enable_high, paced

Review of segmented spare rows
------------------------------

Row segments of spare rows (see the specification's Row segments) were
reviewed by one engineer who saw only the requirements and the plan. The
review worked a segmented memory from the spare test to the boot, a second
pass over committed elements, S = 4 at mux 16 with both col_high settings,
the smallest and largest types, verify-only failures and types without
spares, and recomputed the line width, the chain lengths and the analyzer
size. It found no serious fault. The minor cases below were settled in the
plan before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - SR-1
     - S = 2. Element 0 works in its own slot, but its remapped column
       select is faulty. The spare test passes it, the analyzer places it
       on line {10, 1}, verify fails, and retry marks it bad and uses
       element 1. Element 0 is lost for the pass, so a second fault at
       {20, 0} with no spare column left leaves the memory unrepairable.
     - minor
     - None. A fault that shows only away from an element's own slot is a
       spare that fails only in use, and verify and retry handle it. The
       solver sees the same good set.
     - seg_remap
   * - SR-2
     - tj_fuse counts records from the chain stream and reads the pass
       back. With the row entry width of a type without row segments it
       misreads every field after the first row entry of an S > 1 memory,
       and the boot loads wrong repairs.
     - minor in the plan, data corruption if built
     - The fuse encoder, record count and read-back, the loader's layout
       and the hub's chain length all take the row entry width and the
       segment length from the package functions row_entry_w_of and
       seg_len_of.
     - seg_fuse_boot
   * - SR-3
     - S stored as 1, 2 or 4 with 0 illegal, or fields moved, so that a
       TYPE_RESET value or software written before the field existed
       decodes wrongly or has every run refused.
     - minor
     - The field holds log2(S) in TYPE_GEOM bits that were unused before,
       so zero is S = 1 and no field moves.
     - seg_regs, and every earlier test unchanged
   * - SR-4
     - With the usual bit-interleaved column mux, a short physical defect
       across three adjacent bits covers every column position, hits every
       row segment and needs a whole spare row.
     - minor
     - The memory model lays out a row as column positions side by side,
       with the bits of each position together, and the row-segment fault
       class is defined that way. The specification states the limit for
       bit-interleaved memories.
     - seg_flow and random_chips on the seg bench, with the row-segment
       fault class
   * - SR-5
     - "Segment" meant both a slice of a spare row and a collar's share of
       the chain, next to chain budgets.
     - minor
     - Row segment names the slice and chain segment, or segment alone in
       the Repair chain section, names the chain.
     - none
