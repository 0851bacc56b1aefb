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
   * - tb_bira (twelve runs)
     - Every string, zero to four rows and zero to two columns, bad and committed spares, committed
       spares that fail, words with more failing bits than spare columns, back-to-back words on one
       row, early exit, verify classification and reset mid-stream. Repairs equal the model's, the
       verdict equals the solver's, and the three-string instance builds from the same source. Four
       runs (+row_segments) repeat the random, committed, verify and early-exit maps with types
       that have row segments wherever the column mux and Rs allow them.
   * - tb_model
     - Scramble, march walks, fault evaluation with spare priority, analyzer cases, group flows of
       DR-1 to DR-3, chain images, the record order of a pass and the bounds of the three mixes,
       all worked out by hand. In the order case the spares of two clusters interleave by field
       offset, and the cluster breaks a tie. With row segments at S = 2 and S = 4 it checks lines
       and element positions (against the solver's own lines on every address of six types), row-map
       passes of Rs/S rows, the analyzer on lines (part of a row, both segments of one row, a defect
       across a segment boundary, bad and committed elements, verify suspects), group flows where
       the spare test marks one element of a spare row, the chain segment, field offsets, records
       and merge, and the spare pass in the test-time figure. 3,000 random segmented maps are
       compared with the solver.
   * - tb_fuse, tb_fuse_ctrl
     - tb_fuse checks the fuse model: pass format, walk, merge and record order. The expected order
       is built by walking each cluster's data stream bit by bit and taking the enable bits at each
       position in cluster order, on three clusters with mixed types and pads. tb_fuse_ctrl runs
       tj_fuse against a chain and fuse array model and takes its expected records, also those
       decoded from a misread chain, in the order of the fuse model. Its registers run checks the
       refusal codes of PROGRAM in their order, an open APB or REGACC load among them, and that a
       refused write opens no chain. Its commit_lost run drops one link for a few cycles during
       the header pulses, after the second read-out and in the count read-out. The first two
       passes must end with error, ERR_LINK and commit_lost while the pass is valid and committed
       everywhere, the third must be refused with commit_lost, and the next PROGRAM clears the bit.
   * - tb_mem
     - The behavioral SRAM at one, two and four row segments, with the column bits low and high:
       which element and which position of its physical spare row supply a word, the highest
       element on a line, spare columns over elements, the line range of the repair port, a defect
       along part of a physical row and an element that fails only away from its own slot, all
       worked out by hand. A random run then compares it with the model's memory store.
   * - tb_solver
     - About thirty hand-worked fail maps and a random cross-check against brute-force enumeration.
       With row segments it checks line formation with both column placements and about twenty
       more hand-worked maps (a defect along part of a row, two segments of one row, a defect
       across a segment boundary, bad and committed elements), and 2,000 of the random maps have
       row segments.
   * - tb_tap (eight runs)
     - IDCODE, BYPASS, REGACC accesses and refusals, the SIB network, TRST with tck stopped and clk
       resets during a write. Back-to-back NETWORK scans with no Run-Test/Idle cycle between them,
       where a cluster written with its own mask stays fresh and one given a new mask is stale at
       the next capture and fresh once a copy shows it. A REGACC read cut by a clk reset 1 to 81
       clk cycles after its acknowledge, LOST before the fourth tck edge and finished after the
       seventh.

Loader unit tests
-----------------

tb_boot runs tj_boot with its own fuse encoder, a fuse array that answers four cycles after the
strobe, and a link and chain model per cluster, on six chips built at once: 3 clusters of 5
memories, 1 of 1, and four of 32 clusters of 32 memories. The full-size chips differ in their type
map. One spreads the types so that neighbours differ, one gives memory 0 of cluster 5 its own
type, one holds every type twice per cluster in a shuffled order of its own, and one puts type 0
in all of cluster 0 and in two neighbouring memories of every other cluster. The type table
itself is chosen by each case.

The encoder writes every pass in the order of need, by the field offset of each record's spare in
its cluster's chain and then by cluster. A spare row field is its enable and a line of rb + log2(S)
bits, so the bench's layout counts the row segment bits of each type. A record that names an absent
cluster or memory goes to the front of its pass, and one that names a spare its type lacks goes to
the end, because the loader must drop such records wherever they stand. The expected repair
registers are the passes merged in order, so a later valid pass wins on a spare. After every boot
each cluster's chain is compared bit for bit with them, and BOOT_STATUS, BOOT_CHAIN_ERR, the error
codes and the DN_RELEASE of every cluster are checked. The chain model applies the rules of the
marker check, including the zeros ahead of the marker, and a cluster opened with LCH_OPEN_PACED must
see its shifts exactly two cycles apart. Every case also checks that the first load opens every
chain with LCH_OPEN_PACED and that every chain takes its first shift in the same cycle.

When the valid passes name fewer than 71 distinct spares, the store of 80 records never gets down
to 9 free places, so the load starts only after every record is merged. No record can then be
late, and every case checks that each cluster that kept its link was opened exactly once, faulty
ones included, whatever the fuse array's speed.

A case named budget or stuck_enable checks 150 records, repair-done within 6,000 cycles of reset
release and the DN_RELEASE of every good cluster within the same bound. Every such case but
budget_mixed and budget_crowded also checks that each chain is opened once. Its fuse array
answers four cycles after the strobe and its links have two stages each way. Each of these cases
runs again with no stages and with four stages each way, under its name with _s0 or _s4 added
(budget_1_s0, stuck_enable_s4), with the same seed and so the same layout and records. The stage
count comes from +stages, and a count outside 0 to 4 fails the test. The plusarg +fuse_latency
sets the array's answer in these cases (4 unless given, and never less). At 5 the array takes a
read every six cycles, as the loader reads behind the fuse controller, and every case runs that
way at four stages under its name with _s4_read6 added (stuck_enable_s4_read6).
The bench's link port sends each DN_RELEASE in the cycle after its request, unless +release_hold
holds it, and drops it when the link goes down first. A cluster counts as released only when its
DN_RELEASE is sent.
All the budget setups start from one set of defaults (the widest types, 38, 38, 37 and 37
records, the fuse array above and the stage count), and each changes only what its case needs.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Chip and records
   * - random_1, random_2
     - Random types, link delays, fuse latency and busy cycles, up to four passes with stray
       records, rewrites, bad CRCs and an overlong header.
   * - faults
     - One cluster broken, one bit too long or short, or reset in mid-load. It must fail alone.
   * - reset
     - A hub reset at a random cycle of the boot, then the whole boot again.
   * - edges
     - A blank array, four bad passes, an overlong header, and every spare of the chip named twice.
   * - release_window
     - Three clusters, two passes in key order. At DN_RELEASE holds of 0, 1 and 2 cycles, one
       cluster's link is lost for 1 to 3 cycles at every cycle from four before its release
       request to three after done, each from a fresh reset. The cluster must fail (its
       BOOT_CHAIN_ERR bit, no DN_RELEASE, one ERR_CHAIN as done rises) when the loss starts no
       later than the cycle its DN_RELEASE would leave, and be released once otherwise. The other
       clusters are released once, and done rises in the cycle after the last DN_RELEASE left or
       was dropped. Entries at 0, 2 and 4 stages.
   * - random_hold, faults_hold, reset_hold
     - As random_1, faults and reset, with the DN_RELEASE of cluster c held c mod 3 cycles after
       the cycle it could leave (+release_hold=2), so the loader waits for the releases in turn.
   * - dense
     - Many records on few memories, so the fuse reads outweigh the shifts.
   * - paced
     - Fuse arrays up to 60 cycles slow with busy cycles on the small chip, some cases with a
       broken chain or one a bit too long. The case no longer expects a second load there. By the
       Boot section of the specification the load waits for the records that fit the store, so a
       slow array alone does not make a chain lose its pace, and the case asks for a single load in
       every boot whose records all fit and for at least one such boot. The small chip holds 90
       spares. On a full-size chip, 150 records in two clusters behind an array 150 to 200 cycles
       slow overflow the store, so healthy chains must be loaded again after a length check, while
       a broken chain is not loaded again.
   * - budget_1, budget_2
     - 66-bit segments everywhere, 150 random records in four passes.
   * - budget_mixed
     - As budget_1, with memory 0 of cluster 5 a type without spares.
   * - budget_crowded
     - 60 of the 150 records in slot 1.
   * - budget_types
     - The shuffled chip, all 16 types random, two of them without spares and two with
       segments under 16 bits. Two cases, each with its own type table and records.
   * - budget_pr1
     - Cluster 0 of 32 memories with 66-bit segments (2,112 bits), the others with two such
       memories among 30 pads (162 bits). 60 records in cluster 0 and 90 in the short chains.
   * - budget_pr2
     - Every chain 2,112 bits. In 25 clusters slot 0 names spare row 0 only and slot 1 the other
       five spares.
   * - budget_pr3a, budget_pr3b
     - Every spare of slot 0 in 25 clusters, and every spare of slot 1 in 25 clusters with slot 0
       empty.
   * - budget_one_cluster
     - 150 of the 192 spares of one cluster.
   * - budget_four_passes
     - Four passes drawn from the same 50 spares, so each rewrites spares of the ones before.
   * - budget_dense_fields
     - Memories of 256 words with a mux of 16 and four spare rows, so every field is 5 bits. The
       records fill the first five fields of every cluster, which asks for records faster than
       any other layout.
   * - budget_reset
     - A clean boot, then the same image with a hub reset for 1 to 10 cycles inside the shifting
       of the clean boot. The reboot must give the same chains and meet the bound again.
   * - stuck_enable, stuck_enable_high
     - The chain model holds chain_en_i of one collar at 0 or at 1 (collar 5 of cluster 9,
       collar 0, collar 31 and a random one). That cluster must get its BOOT_CHAIN_ERR bit, no
       DN_RELEASE and no second load, and every other cluster its release within the bound.
   * - segmented_1, segmented_2
     - Random types with one, two or four row segments (S at most M/4, spare rows a multiple of
       S), random links, fuse latency and busy cycles, and up to four passes with stray records.
       Twenty cases on the small and the one-memory chips, two on the spread and the shuffled
       full-size chips.
   * - budget_segmented
     - 66-bit segments everywhere, the types taking S = 1, 2 and 4 in turn, so every line is 11
       bits. 150 random records in four passes.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Test
     - Config
     - What it checks
   * - one_cluster
     - small, small_full
     - One cluster over APB with SPARE, ARRAY, REPAIR and VERIFY, directed and random maps. Verdicts
       against model and solver, the chain image against the model, and a VERIFY-only re-test of
       every repaired memory with zero fails.
   * - random_chips
     - small, small_full, mix_a_full, mix_b_full, mix_c_full
     - Seeded chips with random cells, rows, columns, clusters, faulty spares and faults that appear
       only while a spare is in use, a third with committed spares loaded first and a third with a
       random phase subset. In a build with fuses every chip that runs REPAIR and VERIFY then
       programs a pass, and the image is decoded, booted and re-tested. ``make accept`` runs 2,000
       chips outside CI.
   * - power_parallel
     - small, small_full
     - Clusters in parallel under several budgets, POWER polled on the bus, SKIPPED memories and the
       result table.
   * - corners
     - small_full
     - More failing bits than spare columns, a bad spare row when the array needs every spare row, a
       spare column that fails only in verify, a type with no spares.
   * - dr1_row_key, dr3_retry, dr5_locks
     - small_full
     - The cases DR-1, DR-3 and DR-5 of the design review.
   * - dr2_committed, dr10_busy
     - small, small_full
     - The cases DR-2 and DR-10 of the design review.
   * - raw_latency3
     - small_full
     - Read-after-write to one address across an element boundary at read latency 3.
   * - march_fill
     - small, small_full
     - 10N march on 8,192 x 144 mux 16 (at least 99.9% of cycles) and exact pause lengths.
   * - pause_max
     - small_full
     - Pause elements of the largest count, 2^24 - 1 cycles, between the march elements of the
       array section. One pause runs on one memory and then on a group of four memories of one
       cluster, and two pauses in the one section then run on a memory of each cluster, with a
       stuck cell in some of them. Each pause alone takes the scheduler's per-type estimate past
       its saturation point. Every run is checked against the model by the port scoreboard, the
       idle gaps of every array section must equal the pause counts, and CYCLES must lie between
       the model's lower bound and 115% of it, with a budget that holds every group at once. CI
       runs it with pauses of 131,071 cycles (``+pause``), which leave the estimate below
       saturation, and make pause-max runs the full count.
   * - reset_midrun
     - small, small_full
     - clk reset in the array and verify phases and during chain shifting, an APB access in the
       first cycle after reset, and a correct run afterwards.
   * - abort_phases
     - small_full
     - ABORT in the spare, array and verify phases, ABORTED verdicts and no new spare left enabled.
   * - regs_access, chain_mismatch
     - small, small_full
     - Register map, strobes, PSLVERR cases, ERR_CONFIG, and a type table that disagrees with the
       collars (chain error, no update).
   * - chain_length
     - small, small_full
     - Plain OPEN and OPEN_ALL loads over a chain one bit or one segment short or long or stuck at
       0 or 1, with old contents or data that put the marker at the checked bits.
   * - test_time
     - mix_a_full, mix_b_full, mix_c_full
     - Run time within 115% of the model's lower bound on the three fixed mixes.
   * - cover_repair_pairs
     - small
     - Every pair of new spare row and column counts in a found repair, forced by whole-row and
       whole-bit-line faults on the four-row, two-column memories, two pairs per run.
   * - cover_retries
     - small
     - Three to six retry rounds, from spares that fail only where the analyzer maps them, so
       each verify blames the one spare in use. The last case ends UNREPAIRABLE with every spare
       bad.
   * - cover_abort_columns
     - small
     - ABORT during the spare column pass (RMODE_COL_MAP), checked like abort_phases, then a
       clean run.
   * - abort_prepare, abort_end
     - small
     - ABORT in every cycle (or every stride-th) from START to the first launches and around the
       end of a run, each followed by a START at once, a few cycles later or at every cycle of the
       window. A restarted run must launch the same groups in the same cycles after START and end
       with the same CYCLES as the same run from idle.
   * - abort_estimate
     - small
     - Two programs that differ in one pause count and launch a different cluster first. A run of
       one is aborted in every third cycle of its preparation, from a phase the seed chooses, the
       pause is rewritten and the other is started at once. The restarted run must equal the
       other program's run from idle. ``make sweep`` aborts in every cycle, outside CI.
   * - cover_refusals
     - small, small_full
     - START refused while an APB chain is open, writes to left-out units (ERR_NOT_BUILT),
       refused log writes with no code, a fuse pass with no new spare (done, no error, no pulse),
       and PROGRAM refused while one link is down, then a checked run.
   * - seg_regs
     - small, small_full, seg_full
     - TYPE_GEOM.row_seg_bits after reset, as the packed TYPE_RESET gives it, and on write and
       read-back. Each legality rule (more row segments than a quarter of the mux, spare rows not
       a multiple of the row segments, and the value 3) makes an enabled type invalid, so START
       gets PSLVERR and ERR_CONFIG and no run starts. An invalid type that no enabled memory uses
       refuses nothing, a release 1.0 word keeps its meaning in a checked run, and on the seg
       bench a segmented entry written again repairs a defect with one element.
   * - seg_flow
     - seg_full
     - A full run at two and four row segments, with column bits low and high, on defects along
       part of one row, in two row segments of one row, across a segment boundary and beside bit
       line faults. A type with two elements is left unrepairable and a type without row segments
       runs beside them. Verdicts, masks and element lines are compared with the model, the
       solver and values worked out by hand, the chains with the model, and every repaired memory
       re-tests clean with VERIFY alone. Random maps with the row-segment class follow.
   * - seg_spare_test
     - seg_full
     - A bad cell in a physical spare row marks exactly the element whose slot holds it, also
       with a row key and column bits high, and the other elements of that spare row take lines
       in the array pass.
   * - seg_remap
     - seg_full
     - SR-1 of the design review. An element that fails only away from its own slot passes the
       spare test, fails verify, is marked bad by the retry and its line moves to the next
       element. With two elements and a second line found later in the march, the memory ends
       UNREPAIRABLE after one retry.
   * - seg_fuse_boot
     - seg_full
     - SR-2 of the design review. A wafer-sort pass with two elements and a column on one memory,
       then a final-test pass with a new line on it and a defect inside a committed element of
       another. Each image decodes to the model's records, lines worked out by hand among them,
       and after each boot every repair register and chain equals the union of the passes.
       Repaired memories re-test clean.

Link, fuse, boot, TAP and log tests
-----------------------------------

The link stage count of a top-level test is chosen at run time (``+stages_dn`` and ``+stages_up``,
0 to 4 in each direction), so one build serves every count. Many tests have an entry with no
stages and one with four stages each way (the ``_s4`` entries), and some run once at an uneven
count such as one stage down and two up.

A test that reaches none of the optional units (the TAP, the fuse controller and loader, and the
diagnosis log) runs in the default build (``small_full.list``) alone, unless the build without
options (``small.list``) needs it. That build keeps these tests:

- its APB chain load and release tests
- the refused accesses to left-out units (cover_refusals)
- its reset tests
- one random flow test (random_chips)
- the tests and stage counts that run in no other list
- the tests that rows of the mutant table run on this build

A test that is in both lists may run at other stage counts in each (one_cluster with no stages in
``small.list`` and at four in ``small_full.list``, march_fill the other way round). The testbench's
real-power check at the collars runs in every test. So does a check at the hub's downstream pins
that every payload bit above a message's payload width is zero, for every downstream message,
with the widths of the payload table in the interface specification (zero for DN_ABORT, DN_CLEAR
and DN_RELEASE).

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
   * - link_late_ready
     - small, small_full
     - A one-cycle hub reset whose first cycle is that of the DN_SYNC sent after an earlier hub
       reset, while a group runs. At the hub's input the clusters' own answers are removed for the
       drain and an UP_READY is placed as a cluster would send it LINK_ANSWER cycles after the
       DN_SYNC reached it (``+answer``, 19 in the ``_inside`` entry). The hub must drop it, refuse
       a RESULT read in the first cycle after the reset, send its own DN_SYNC in cycle r+33, come
       up on the answer to it with no fault and no ERR_LINK, and send no other message or shift
       until four cycles after that answer.
   * - link_zero_payload
     - small_full
     - After a chip reset, cluster 0's answers are removed at the hub's input until the DN_SYNC of
       epoch 1, 2 or 255 has left, so its link comes up on that epoch. The DN_RELEASE of the boot,
       the DN_RELEASE of a CTRL.RELEASE write, the DN_CLEAR of a START with no
       phase bit and a BUDGET of 100, and the DN_ABORT of an aborted run must each reach cluster 0
       exactly once with beat bits [33:0] zero. Every memory of cluster 0 reads PASS after the run
       with no phase, the aborted memory reads ABORTED, and the link keeps its epoch with no fault
       and no error code.
   * - link_chain_pad, link_program, link_faults, link_cut_launch
     - small
     - Chain loads through no-spare pad segments with L + 16 not a multiple of 32, the program copy
       after a cluster reset, injected unexpected and cut-off messages in both directions.
   * - chain_update_link_lost
     - small, small_full
     - An APB load of one cluster and its UPDATE write, with a reset of that cluster alone placed
       so that its UP_HELLO reaches the hub at every offset from 10 cycles before the cycle in which
       LCH_UPDATE leaves the hub to 6 cycles after its answer, one trial per offset in one
       simulation. The offsets are measured from the logs and must all be reached. Each trial must
       end as a finished update (no PSLVERR, ports loaded), a refusal with PSLVERR and ERR_LINK, or
       an UPDATE that finds no chain open once the link is back, as the timing seen at the hub's
       pins decides. At the hub's pins no chain command may leave for that cluster from the fourth
       cycle after its UP_HELLO until four cycles after the UP_READY that brings the link back, and
       an LCH_UPDATE that had not left by then must never leave. Every trial starts with
       LINK_STATUS chain_error clear, and after a refusal chain_error must be set exactly when
       CHAIN_CTRL.error shows that the port took the UPDATE. The outcome of every offset is
       printed.
   * - link_timeout
     - small_full
     - One cluster held in reset for three answer time-outs while APB reads its RESULT during a run
       of the other cluster, sends it OPEN_ALL, and sends SHIFT, UPDATE and CLOSE to its open chain,
       and while a group of it runs. Each access ends with PSLVERR and ERR_LINK after the wait states
       the specification gives, other registers are served at once, the other cluster's run matches
       the model, the lost group releases its power, DN_SYNC is repeated through the reset, and the
       link, RESULT reads and chain loads work once the reset ends.
   * - abort_held_bound
     - small_full
     - ABORT of a run whose group was launched to a cluster already held in reset, so neither
       DN_LAUNCH nor DN_ABORT reaches it. The next DN_SYNC must leave exactly LINK_TIMEOUT + 1
       cycles after DN_ABORT, and the run must end with the lane ABORTED, its power released, the
       fault bit and ERR_LINK, before the reset ends.
   * - abort_in_reset
     - small, small_full
     - An ABORT with every cluster answering must end the run within 200 cycles, with no ERR_LINK
       and no lost link. Then a group runs on the largest memory of cluster 1, cluster 0 finishes,
       and cluster 1 is held in reset before ABORT is written. In the ``timeout`` case the DN_ABORT
       leaves within four cycles, the time-out's DN_SYNC follows LINK_TIMEOUT + 1 cycles after it,
       and the run ends within 64 cycles of that. In the ``early`` case the reset ends 100 to 4,000
       cycles after the ABORT and the run ends at the UP_HELLO. The ``before`` case holds the
       cluster from before START, so its DN_LAUNCH is lost, and is timed like ``timeout``. Each
       checks ERR_LINK, the fault bit, the status word of a lost group, zero power, cluster 0's
       results against the model, a link that comes back without another error, and a checked run
       afterwards.
   * - abort_after_copy
     - small
     - Cluster 1 is reset alone while cluster 0 runs a long group that keeps cluster 1's memories
       waiting for power. The reset is timed from a reference run so that the launch to cluster 1
       comes due while the program copy goes out, and ABORT is written as soon as POWER shows the
       launch. No program beat may follow DN_LAUNCH, DN_ABORT must leave by t+4, and no operation
       may reach cluster 1's memories after t + Sd + 9. The run must end with every cluster 1 memory ABORTED and its repair
       port empty, zero power, and no ERR_LINK or lost link beyond the one recorded at the reset's
       UP_HELLO. The long memory is checked against the model, and a checked run follows. It runs
       with no stages and with four stages each way.
   * - abort_release
     - small_full
     - A CTRL write with ABORT and RELEASE (PSTRB[0] set) completes in every cycle from three
       before to three after each of the five launches of a run from idle, one run per cycle. The
       launch is not seen at the pins, so its cycle is taken as two cycles before DN_LAUNCH's
       first beat in the run from idle, where no other message goes ahead of it. Both clusters
       are reset alone before every run, so their collars are busy until a DN_RELEASE reaches
       them. At the hub's pins every cluster with a running group must get DN_ABORT after its
       DN_LAUNCH and by t+3, or by t+4 when its group was launched in cycle t. No group may launch
       after t, every ready cluster must get exactly one DN_RELEASE, no operation may reach a
       memory port after t + Sd + 9, and repair_done must stay high from t+1.

       The release is checked per cluster from the cycle r of its DN_RELEASE on link_dn_valid.
       r must be t+2 plus one for every beat of another message from t+2 on, so every cycle from
       t+2 to r-1 carries such a beat, and none of those messages may be one that the send order
       puts after DN_RELEASE. A collar outside a group must leave the busy state exactly in
       r + Sd + 4, which must be no later than t + Sd + M + 7. DN_RELEASE must leave ahead of
       DN_ABORT, except on a cluster whose group was launched in t or t-1, where DN_ABORT goes
       first. The run must end once, the swept group must read ABORTED, and the other memories
       are checked as in abort_end. The ``_control`` entries write ABORT alone, and there every
       collar must stay busy. The ``_release_only`` entries write RELEASE alone at two cycles
       either side of each launch. There the release rule above applies, no DN_ABORT may be
       sent, every launch of the run from idle must reach its cluster with the same group, and
       the run must end normally with every verdict equal to the model's. It runs at 0, 2 and 4
       stages, and RELEASE alone at 0 and 4.
   * - launch_after_reset
     - small_full
     - Five memories of cluster 0 run one group at a time. While the first group runs, the
       cluster is reset alone for 1, 6 or 40 cycles, with the reset end swept over 33
       consecutive cycles (three scan periods), so the link comes back at every point of the
       scan that leads to the next launch to that cluster. LINK_STATUS[0] is read back to back
       from the reset on, and running, which rises in the cycle after a launch, bounds each
       launch from both sides. After the DN_SYNC that brings the link back, the whole program
       must be sent before any DN_LAUNCH, the first DN_LAUNCH must leave two cycles or more
       after the copy's last beat, and running must not rise before that beat has left. Every
       DN_LAUNCH must leave no earlier than two cycles after a poll that saw running low, and no
       later than one cycle after the first poll that saw it high. An ABORT then ends the run,
       which must end once with no power left. It runs at 0 and 4 stages.
   * - abort_after_reset
     - small_full
     - Cluster 1 is reset alone for 1, 6 or 40 cycles while its first group and a group of cluster 0
       run, each one memory of weight 10 under a budget of 20, so the cluster is idle with power to
       spare once its link is back. LINK_STATUS[1] is read back to back from the UP_HELLO. ABORT is
       written as soon as running rises again (22 consecutive reset ends per length), 30, 50 or 70
       cycles after the UP_READY while the program copy is out (every reset end, at 1 and 40
       cycles), or in every cycle from 92 to 130 after it, around the launch that follows the copy
       (two reset ends, at 1 and 40 cycles). For the write completing in cycle t, every cluster with
       a running group must get DN_ABORT after its DN_LAUNCH and by t+3, or by t+4 when the group
       was launched in t. A launch is two cycles before its DN_LAUNCH, and one seen in LINK_STATUS
       lies between the reads that saw running low and high. No DN_LAUNCH may leave after t+2 or
       less than two cycles after the copy's last beat, running must not rise before that beat, and
       no operation may reach a memory port after t + Sd + 9. The run must end once with
       STATUS.done, no power left, ERR_LINK from the UP_HELLO and every enabled memory counted as
       finished in its cluster's status word. The memory lost at the UP_HELLO must read NOT_TESTED,
       a memory launched on the new link ABORTED, and a memory never launched ABORTED with every
       other field zero. It runs at 0 and 4 stages.
   * - power_check
     - small_full
     - A launch injected behind the hub is reported by the check at the collars and by the hub.
   * - link_reset_compare
     - small, small_full
     - Three resets of one cluster, 1 to 10 cycles long, while its collars compare reads. A
       monitor at every collar requires each failing word on resp_o to follow a compared read of
       that collar by 2 + LATENCY cycles with no reset in between. ERR_LINK after each reset, the
       cluster's fault bit, and a checked run afterwards.
   * - meet_table_open, meet_two_chains, meet_held_reset
     - small
     - A type table write while a chain is open (CHAIN_CTRL.length follows the table, the load
       keeps the length of its OPEN), OPEN of a second cluster with the first still open (START
       refused until both are closed, the first load intact), and a RESULT read sent to a
       cluster held in reset for 400 cycles, refused only after the reset ends.
   * - meet_result_start
     - small
     - RESULT reads of every enabled memory queued behind the START of a second run. Each must
       read NOT_TESTED or the second run's final record, never the first run's, and at least one
       must find a record of the first run cleared. ENABLE is rewritten during the second run
       without a refusal or an effect on it, and a third run must use the new mask.
   * - meet_open_group
     - small, small_full
     - OPEN of a cluster that runs a group started by an injected DN_LAUNCH. The cluster answers
       refused, CHAIN_CTRL shows no load open and the error bit, a CHAIN_DATA write shifts
       nothing, the stray UP_DONE records ERR_LINK, and START is taken afterwards.
   * - meet_program_open, meet_regacc_chain
     - small_full
     - PROGRAM written after the first CHAIN_DATA word of an OPEN_ALL load, with new spares of a
       run waiting to be programmed. The write must get PSLVERR and ERR_BUSY and leave FUSE_STATUS,
       FUSE_ERR_ADDR and FUSE_ERR_COUNT as they were, with no fuse read or pulse in the next 2,000
       cycles and the load still open. The rest of the load and its UPDATE must then pass, the
       captured bits must equal the model's active state, and every repair port must show the
       loaded spares in cluster 0 and the model's elsewhere. A PROGRAM written after the UPDATE
       must then program the model's records, with RELEASE written during the pass. A chain
       opened over REGACC refuses START from APB and from REGACC until it is closed.
   * - fuse_commit_lost
     - small_full
     - A wafer-sort run that leaves new spares in both clusters, then PROGRAM, with one cluster
       that holds records reset alone after the second read-out's LCH_CLOSE answers reach the hub
       and its link ready again before LCH_COMMIT leaves for it, at 0 and 4 stages. The test checks
       that timing from the link logs and fails when the reset missed it. FUSE_STATUS must show
       done, error and commit_lost without refused, ERROR must hold ERR_LINK, the array must hold
       the pass valid and decode to the model's records, and a reboot must give every repair
       register the model's merge of the valid passes.
   * - meet_hub_reset_pass, meet_cluster_reset_pass, meet_program_first
     - small_full
     - Resets of one domain during a program pass, at 0 and 4 stages. The hub is reset inside a
       record pulse. The pulse must end by the cycle after the reset begins, the array must hold
       exactly the pass's 1 bits up to the cut bit, the fuse registers must read their reset
       values, and the reload must give every repair register the model's union of valid passes.
       A second pass must then start behind the cut one by its header count. One cluster is reset
       at each stage of the specification's table (``+case``). In the walk, with the link up again
       before the count read-out opens the chains, the pass must be valid with the other cluster's
       records only. In the count read-out it must be refused with ERR_LINK and nothing blown. In
       the header, with the link up again, the array must hold the header, the other cluster's
       records, zero records and the complement CRC, with ERR_CHAIN. In the records it must hold
       the header, a prefix of the records, zero records and the complement CRC, with ERR_LINK.
       Held from the answer to the second LCH_CLOSE to the end, the pass must be valid and its
       LCH_COMMIT refused with ERR_LINK. FUSE_STATUS.commit_lost must be set in every case but the
       walk, where the test also checks that no LCH_OPEN_NEW left before the link was back. Every
       case checks FUSE_STATUS, the pulses, the repair
       ports, the committed flags and a reboot. PROGRAM with its setup phase in the first cycle
       after a chip reset and after a hub reset alone must get PSLVERR and ERR_BUSY and leave
       the boot and FUSE_STATUS untouched.
   * - meet_run_release
     - small
     - RELEASE written while a group runs. repair_done must be high in the next cycle and
       IRQ_STATUS[2] set. From then until the run ends, a collar named in the lane table in two
       cycles running must be busy in the second, and a collar named in neither must be free once
       Sd + 24 cycles have passed, so memories in a running group stay busy and the others are
       released. A CTRL write with only PSTRB[1] set, carrying START, ABORT and RELEASE in its data
       and new phase bits with DIAG, is taken without PSLVERR or a code, reads back without DIAG,
       and leaves the run busy and equal to the model. The next START, written with only PSTRB[0]
       set, must run with those phase bits against the model.
   * - meet_release_open
     - small
     - RELEASE written after the first CHAIN_DATA word of a plain OPEN load on a random cluster.
       repair_done rises, every collar leaves the busy state with empty repair ports, and the load
       stays open without a code. The rest of the load reads back cleared, its UPDATE passes, the
       repair ports show the loaded spares, and a checked run follows.
   * - meet_clear_set
     - small
     - An unknown opcode injected on one cluster's upstream link records ERR_LINK. The cycle of
       the code is taken from the irq pin of a reference beat, with the pins timed by a RELEASE
       write whose repair_done must rise in the next cycle. Clears are then written to complete
       one cycle before, in and one cycle after that cycle. A clear of IRQ_STATUS[1] must leave
       the bit set up to and in the cycle of the code, and clear it after. An ERROR clear must
       leave ERR_LINK up to and in that cycle when ERROR was zero, and with ERR_NOT_BUILT held
       from a fuse register write it must leave ERR_LINK only when it comes before. A checked run
       follows.
   * - meet_boot_busy
     - small_full
     - ABORT written during a program pass gets no PSLVERR, records no code, leaves the earlier
       run's STATUS.done and sets no IRQ_STATUS[0], and RESULT reads during the pass return the
       model's records of that run. The chip is then reset with the last cluster held in reset for
       600 cycles. START in the first access gets ERR_BUSY. With that cluster's link still down,
       CHAIN_CTRL and CHAIN_DATA writes for it and a BUDGET write get PSLVERR without a code,
       ABORT is taken without one, RELEASE and PROGRAM get ERR_BUSY, and a RESULT read of the held
       cluster gets ERR_LINK. None of them takes effect. RESULT reads of cluster 0 once its link
       is up are served with NOT_TESTED while boot waits, and START still gets ERR_BUSY. The boot
       must then load the programmed pass, and a checked run follows.
   * - meet_tap_reset
     - small_full
     - A chain opened with OPEN_ALL over REGACC stays open through trst_n and through a reset by
       tms. After each, START and PROGRAM over APB and over REGACC get ERR_BUSY, until an UPDATE
       over REGACC closes the load. An ENABLE write over APB served while a NETWORK scan is in
       Shift-DR must be overwritten by the scan's mask at Update-DR, and stay so 200 cycles later.
   * - meet_diag
     - small_full
     - A CTRL write with only PSTRB[1] set, carrying START, ABORT, ARRAY, VERIFY and DIAG, during a
       run without DIAG. It is taken without a code, reads back, and the run logs nothing. The
       next START, written with only PSTRB[0] set, must run in diagnosis with ARRAY and VERIFY,
       with results and log equal to the model's. Diagnosis runs on a memory with a stuck data
       bit then meet a reset once eight words are logged. For the reset of its cluster every small
       memory of that cluster runs, in index order. The run must end, the log must hold only the
       first words of the model's, with no overflow or collision, and ERR_LINK and the cluster's
       fault bit must be set. The logging memory and those that finished before it must read
       NOT_TESTED with every field zero, a later one the model's record only if its DN_LAUNCH left
       the hub once the link was ready again, and LINK_STATUS must count every lane, the lost one
       as ABORTED. After a hub reset the log and its counters must read zero, right away and 3,000
       cycles after the links are back, and the memory must read ABORTED.
   * - meet_irq_done
     - small_full
     - Runs of three fault-free memories, each the same length from its START write, with a clear
       of IRQ_STATUS[0] written to complete one cycle before, in and one cycle after the cycle the
       bit is set. That cycle comes from a reference run and is confirmed in every run from the irq
       pin. The pins are timed by a RELEASE write: repair_done rises in the next cycle, and the
       collars of a busy cluster (one just reset) leave the busy state Sd + 6 cycles after it.
       The bit must stay set unless the clear comes after the set cycle, and the test fails unless
       each of the three placements happened. In the build without fuses
       IRQ_STATUS[2] is set only by a RELEASE write, and APB alone cannot place a clear in that
       cycle, so the min build has no case of it.
   * - meet_boot_clear
     - small_full
     - Chip resets with one good pass and one with a bad CRC in the array, every boot the same
       length from the reset. Clears of IRQ_STATUS[2] placed around the cycle repair_done rises,
       and ERROR clears placed around the loader's ERR_FUSE_CRC, with ERROR zero and with ERROR
       holding ERR_BUSY from a START during the boot. A clear in the cycle of the set leaves the
       bit set, and the code is kept when ERROR was zero and lost when it held a code. Pins and
       placements are checked as in meet_irq_done, and the boot must load the good pass.
   * - meet_fuse_clear
     - small_full
     - PROGRAM with four passes in the array, so the pass ends after its walk with ERR_FUSE_FULL
       and blows nothing. ERROR clears placed around that code, with ERROR zero and with ERROR
       holding ERR_CONFIG from a refused START, with the outcomes and checks of meet_boot_clear.
   * - meet_network_capture
     - small_full
     - NETWORK scans that go from Capture-DR through Pause-DR to Update-DR without a cycle in
       Shift-DR, with one SIB open and with every SIB open. ENABLE writes over APB served while the
       scan waits in Pause-DR must be overwritten by the captured mask where the SIB is open and
       kept where it is closed, and stay so 200 cycles later.
   * - meet_boot_links
     - small_full
     - A chip reset with every cluster held in reset, so no link is ready while the boot waits.
       START, RELEASE and PROGRAM get ERR_BUSY, chain writes and writes to every kind of locked
       register get PSLVERR without a code, ABORT and a FUSE_CTRL write with bit 0 clear are taken
       without one, and RESULT reads get ERR_LINK. LINK_READY must read zero after every request,
       none may take effect, and once the clusters leave reset the boot must load the array.
   * - meet_reset_launch
     - small_full
     - One cluster held in reset while its first group runs, with a budget that holds one group at
       a time. A RESULT read of it must end at the answer time-out after LINK_TIMEOUT + 6 wait
       states with ERR_LINK. The lost group and every group launched while the link is down must
       complete, so the run ends before the reset does, with LINK_STATUS counting every lane as
       ABORTED and no power left. Once the reset ends the link must come back without another
       code, every memory of the cluster must read NOT_TESTED with every field zero, and a checked
       run follows.
   * - boot_accept, boot_reset, boot_bad_crc, boot_chain_broken
     - small_full
     - Boot against the model's union of valid passes, a reset during shifting and reboot, a bad
       CRC pass skipped and counted, one cluster's chain broken (LR-4). boot_accept and
       boot_reset also run at full size, outside CI (see below).
   * - boot_restart_second_load, boot_restart_answer_owed
     - small_full
     - A cluster reset alone after that cluster's UPDATE answer while the boot goes on, with its
       link ready again before the release, at 0, 2 and 4 stages. The image is one valid pass that
       names every spare of the chip. In boot_restart_second_load two neighbouring records of
       cluster 1 are swapped, so cluster 1 is closed after the first load, loaded again and fails.
       A reference boot must show this, with cluster 0 updated and released. Cluster 0 is then
       reset at four offsets, from the cycle after its UP_CHAIN answer to 150 cycles before the
       end of the reference boot. In boot_restart_answer_owed the pass is in key order, and
       cluster 1 is held in reset from four shifts before the end of its load until cluster 0's
       link is back, so its UPDATE answer is owed while cluster 0 is reset at five offsets after
       its own answer. The timing is checked from the link logs, and a reset that missed its
       window fails the test. Every boot must raise repair_done with BOOT_CHAIN_ERR 0x3,
       BOOT_STATUS showing the chain error and every record applied, LINK_FAULT set for each reset
       cluster, no DN_RELEASE on either link, empty repair ports and busy collars. ERROR must
       hold ERR_LINK once the link is back and, after a clear, ERR_CHAIN at the end of the boot,
       or ERR_LINK when cluster 1 was reset too. Software then loads both chains over APB and
       writes RELEASE, after which every collar is free and every repair register equals the
       model's merge.
   * - boot_restart_release_edge
     - small_full
     - A cluster reset alone at the end of a boot of one pass in key order, at 0, 2 and 4 stages.
       A reference boot without a reset gives the cycle of repair_done. The end of cluster 0's
       reset is then swept over every cycle from 12 before to 6 after it, each from a fresh chip
       reset, with resets of 3, 2 and 1 cycles, so its UP_HELLO reaches the hub in the loader's
       last busy cycles and in the first cycles after them. A 3-cycle reset that spares the UPDATE
       answer ends too late to reach the cycle of the DN_RELEASE request, so the shorter resets
       are needed for it. Each offset must end either with DN_RELEASE on cluster 0's link and its
       BOOT_CHAIN_ERR bit clear, or with no DN_RELEASE and the bit set. For each reset length, no
       offset may fail after an earlier one was released, and both outcomes must occur.
       ERROR must hold ERR_LINK, or ERR_CHAIN when the boot failed, because the two codes can
       arrive in the same cycle when the link is lost in the loader's last busy cycle. LINK_FAULT
       must show cluster 0, cluster 1 must be released with the model's merge, and cluster 0
       must be busy with empty repair ports.
   * - boot_restart_release_held
     - small_full
     - A cluster reset alone while the boot's DN_RELEASE waits behind a DN_RESULT, at 0, 2 and 4
       stages. A RESULT read of cluster 0 is the only request that software can send to a cluster
       during a boot, so it is placed at each of five cycles around the DN_RELEASE of a reference
       boot, and the placement that delays that DN_RELEASE is kept. Each such boot must release
       both clusters with the model's merge, answer the read with zero and raise repair_done as
       long after the last DN_RELEASE as in the reference. Cluster 0 is then reset for one cycle,
       with its UP_HELLO on the hub's pins swept from 6 cycles before to 2 after the reference
       release, and each offset must end with DN_RELEASE and a clear BOOT_CHAIN_ERR bit, or with
       its bit set and no DN_RELEASE. Every DN_RELEASE of the sweep must have waited, no offset may
       fail after an earlier one was released, and both outcomes must occur. The read must return
       zero, with PSLVERR exactly when no UP_RESULT came before the UP_HELLO. The last failed
       offset is run again without the read and must be released, which shows that its UP_HELLO
       was taken while the release waited. The other checks are those of boot_restart_release_edge.
   * - fuse_accumulate, fuse_overflow, fuse_refused_bit, fuse_refused_header
     - small_full
     - Later passes add repairs, overflow and a fifth pass refused before any bit, refused record
       and header bits.
   * - fuse_chain_mismatch, fuse_chain_late, fuse_locks, fuse_tap_reset, wafer_sort
     - small_full
     - Chain length mismatch before and during programming, locks during boot and fuse
       operations, a TAP reset during a pulse, the wafer-sort flow with image decode and reboot.
   * - fuse_chain_length
     - small_full
     - The chain_length faults in the count read-out (refused, nothing blown) and the program
       read-out (header blown, CRC complement), with new spares that put the marker in place.
   * - boot_chain_length
     - small_full
     - The chain_length faults at boot from a chip reset and after a hub reset alone, with
       records or old contents that put the marker in place.
   * - fourstate boot_blank, boot_passes, reset_types
     - make test-4state (default build, 2 x 4, Icarus)
     - A power-on load in a four-state simulator, from unknown initial values. Icarus does not take
       the RTL, so Yosys reads tj_top through slang and writes a generic netlist that keeps unknown
       values. tj_top keeps its default TYPE_MAP and TYPE_RESET, and the bench takes the chain
       layout from its own copy of the default type table of the specification. Each cluster is a
       link responder with a chain model behind two link stages, and the fuse array drives X
       outside the cycle of its read data. At the hub's pins the first 16 shifts of every load must
       carry 0xC3A5 LSB first, with no X or Z, and every later shift a known bit. boot_blank reads
       a blank array. boot_passes reads two passes from the bench's own encoder, the second
       overriding a spare of the first, and each data bit must equal the records. Every UPDATE must
       pass, every cluster must get DN_RELEASE, repair_done must rise within 6,000 cycles, and
       BOOT_STATUS and BOOT_CHAIN_ERR must show a clean boot. reset_types runs the blank boot and
       reads TYPE_GEOM and TYPE_AUX of all 16 entries over APB twice, first from the first cycle
       after reset while the boot is busy and again after repair_done. Every word must equal, bit
       for bit, that table packed by the specification's TYPE_GEOM and TYPE_AUX layout, with
       entries 3 to 15 zero. The three tests are run by ``make test-4state`` and counted as one
       result of ``make test``.
   * - enable_pause, boot_enable_pause
     - small, small_full (boot_enable_pause in small_full only)
     - chain_en_i of one collar held at 0 or 1 through plain loads that pause. Over APB the
       collars first get committed spares, then every load pauses 150 to 600 cycles where the
       marker sits in the held collar, every other load at random elsewhere too. A cycle model
       of the held chain, fed with the shift cycles of a load with the same pauses, chooses data
       whose out-stream passes the stream rules. It must predict every CHAIN_DATA read, and with
       the enable held at 1 two loads must pass the rules, with up to 16 more crafted loads run
       until they do (``+crafted``, 0 at four stages, where no data does). The spacing of a load
       can differ from the one before by a few cycles. At boot, records of an absent cluster stand
       ahead of one slot and the held cluster's records are chosen the same way from the shift
       cycles of the previous boot. A first load keeps its pace, so when the held chain's L + 16
       shifts come exactly two cycles apart, the model must find no data at all that passes the
       rules at that spacing. A boot that pauses must instead carry an image that passes them.
       Every UPDATE must fail with ERR_CHAIN and leave every active register as it was, and the
       boot must report the cluster in BOOT_CHAIN_ERR and keep its collars busy.
   * - tap_access, tap_trst, tap_clk_reset, tap_network_run, tap_chain_open, tap_openocd
     - small_full
     - IDCODE, BYPASS, REGACC, the SIB network, TRST with tck stopped, a clk reset with a REGACC
       write in flight, and one session driven from OpenOCD over remote_bitbang.
   * - tap_network_poll
     - small_full
     - NETWORK polls that go from Update-DR straight to Select-DR, each writing the same masks,
       with every SIB open and with one, and in one round with new masks from the third poll on.
       Every capture with STALE = 0 must show the masks of the scan before it. The polls must
       reach STALE = 0 after a scan that wrote the masks in force, and ENABLE over APB must then
       show them.
   * - tap_race_write, tap_race_read, tap_race_network
     - small_full
     - TRST, a clk reset or both cut into a REGACC access or a NETWORK write at offsets from the
       launching tck edge to well past the answer, at several tck to clk ratios. Every capture
       must be a row of the REGACC table that the cut allows, and the registers must hold an
       allowed value over APB. A clk reset that begins before the third rising tck edge after
       Update-DR, or while tck is stopped, comes before the answer can reach the tck side, so the
       access must read as cut off. A later one may leave either row, because the clk edge that
       samples the acknowledge is not seen at the ports. tap_clk_reset holds its cut-off accesses
       to the same rule.
   * - diag_order, diag_column, diag_overflow, diag_unrepairable, diag_clear, diag_live
     - small_full
     - The log against the injected fails in order, a fail on every cycle, exact overflow, an
       unrepairable memory's full log, the clear, and the newest entry read over APB while words
       are stored, with a clear in mid-run.

       The specification gives no rate for reads of a filling log, so diag_live paces its own
       stimulus. A stuck cell in every eighth row of one mux column is read six times in a row by
       each of five elements, which gives 240 words per memory at about one word in 32 cycles. An
       entry read takes about 90 cycles, so more than ten entries must be read before the clear,
       which comes after 60 to 140 entries.
   * - diag_capture
     - small_full
     - Register reads at random spacing while words arrive: 16 words injected against a clear
       written 0 to 15 cycles later, 8 pairs of words injected on both links in the same cycles,
       a diagnosis run with six reads of one entry across a clear (the last two 200 cycles later,
       once the index has been stored again), and a second run past the end of the log. The
       specification does not give the cycles from a word's last beat at the hub's link input to
       tj_diag, so the test replays the log for every read with each latency D from 1 to 16.
       One D must explain every read: DIAG_COUNT, DIAG_OVERFLOW and DIAG_COLLIDE as they
       stood two cycles before the request, an entry at or above the count read as zero with 4
       wait states, a stored entry with 6, or 7 when a word is stored in its bank in the cycle
       after the request, and words cleared up to the clear's request cycle. The final log and
       counters must fit the same D, and the words on the links must be the model's and the
       injected ones. The test fails when a case is not reached, such as a word in the clear's
       cycle and one in the cycle after it, a read delayed by a same-bank store, or a late read
       across the clear that finds the new entry. It runs at 0 and 4 stages.
   * - abort_diag
     - small_full
     - ABORT while a failing read on every cycle keeps the cluster's diagnosis buffer full. The
       group's UP_DONE must leave within LINK_ABORT_MAX of DN_ABORT at the cluster's port, with
       the lane ABORTED and at least 12 words still ahead of it, at zero and four stages.
   * - launch_keys
     - small_full
     - Launch decisions of fault-free diagnosis runs, replayed from the keys of the launch policy.
       Two memories of one type and two of another in cluster 0 and four of a third type in
       cluster 1 run under POLICY = 9 (``index``, SPARE and ARRAY, budget 127) and POLICY = 0
       (``full``, ARRAY, budget 45), with weights that keep cluster 0 first by the keys at every
       one of its decisions. Eleven runs each add a pause of 1 to 11 cycles to the array section,
       so the cycle in which the released power clears meets every cycle of a scan that finds
       no cluster (N_CLUSTERS + 9 cycles apart). The launch order must be the one the keys give
       whatever the groups drew. Every DN_LAUNCH must also name the lowest pending memory of a
       cluster that can win under the keys, with D taken from the power spans seen at the hub's
       pins (to two cycles) and a comparison within 2^-12 of equality left open, and must leave
       at least 7 cycles after the previous UP_DONE. The ``random`` case draws policy, budget, weights (some over the budget), enables, phases
       and pause for each run, and only the decisions are checked. Results and port sequences
       are checked against the model.

At full size (fullsize_full) the bench has 32 clusters of 32 memories and every option. Every
cluster holds the same 32 memories of six types, rotated by the cluster's index, so the chains are
equally long while one slot holds different types in neighbouring clusters and the fields of a slot
start at different offsets. No CI list runs this bench. ``make boot-full`` runs boot_accept and
boot_reset on it at 0, 2 and 4 link stages (``fullsize_full.boot.list``), outside CI, on every
release commit. In CI the loader's budget cases at 32 clusters run in its unit bench (unit_boot),
and boot_accept and boot_reset run on the small default build. The configuration has a pre-build
step (``dv/tb/configs/fullsize_full.pre``) that verilates tj_cluster once, at 32 memories and with
its bound checkers, as a Verilator library. The bench is then built with ``TB_CLUSTER_LIB`` defined
and places the library's wrapper (tj_cluster_lib) at every cluster position, and the cover points
bound inside the cluster are left out of that build. It is built without coverage, and make
coverage does not run it.

``make full-count`` builds the bench without options at the full cluster count (wide, 32 clusters
of two memories) and runs ``wide.full.list`` outside CI, because the build takes long. It runs
one_cluster on cluster 31, random_chips, power_parallel at one budget and regs_access, and two
tests that run nowhere else. time_bound runs March C- on every memory and holds CYCLES between the
model's lower bound and 115% of it, and array_all runs a fault-free array pass in which every
memory must read PASS.

The row segment bench (seg_full, every option) has two clusters of four memories. Its six types
cover two row segments at mux 8 with two physical spare rows, four at mux 16 with one, both with
the column bits high and a row key, two elements on one spare row, and a type without row segments
in each cluster. ``seg_full.list`` runs one_cluster on each cluster, random_chips, regs_access,
power_parallel, array_all, wafer_sort and boot_accept on it. On types with row segments the chip
generator adds defects along part of a physical row and elements that fail only away from their
own slot, and types without row segments draw exactly the faults they drew before.

Rules that other checks rest on
-------------------------------

The link model and the proofs each assume a rule about the other side of an interface. The
specification now states these rules, and we looked for a top-level test of each.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Rule
     - Top-level test
     - What the test reaches
   * - A cluster answers a DN_SYNC within LINK_ANSWER (20) cycles, and the hub drops upstream
       messages that end before r+31 after its reset
     - link_late_ready, link_double_hub_reset
     - link_late_ready places an answer at the bound and one cycle inside it, at zero and four
       stages. The clusters' own answer times are measured only where they have nothing to abort.
       link_double_hub_reset lets a real cluster answer while it aborts a group. No test reaches
       the cluster's worst case, an abort with four lanes at read latency 3, because the small
       configuration, where the link tests run, has no four memories of one type at that latency
       in a cluster.
   * - A cluster sends the UP_DONE of an aborted group within LINK_ABORT_MAX (128) cycles of
       DN_ABORT
     - abort_diag
     - A full diagnosis buffer, the longest case we found, at zero and four stages. No test adds
       single-beat answers or stray beats to it.
   * - The hub sends a cluster nothing but DN_SYNC until four cycles after the UP_READY of its
       latest DN_SYNC, after its own reset and after an UP_HELLO on a ready link
     - link_late_ready, link_resets
     - Messages and chain shifts, taken from the logs at the cluster's input. After a hub reset
       only the default build sends shifts at once (the loader), so the min build checks
       messages alone. link_resets checks every cluster reset alone that took a ready link down.
   * - A run forms no group before the estimate of its own START has finished, and a START drops
       an estimate that an aborted run left running
     - abort_estimate, abort_prepare
     - abort_estimate changes the estimate between the aborted run and the restart, and the two
       programs launch a different cluster first, so an old estimate would show in the launch
       order. abort_prepare restarts with other phases, enables and budget.
   * - A START after an abort begins from the scheduler state of a START from idle
     - abort_prepare, abort_end, abort_estimate
     - The restarted run must launch the same groups in the same cycles after START and end with
       the same CYCLES as the same run from idle, with no slack.
   * - No analyzer lane load in the cycle of finish or the three cycles after it
     - none
     - The cluster issues every lane load, and the specification says it never issues one
       there. We found no sequence at the ports of tj_top that could make it do so, so no
       top-level test covers it. The specification leaves it to the checkers of the analyzer
       and of the cluster.

Netlist checks
--------------

Before a release we run two checks on the synthesized netlists of tj_top and tj_cluster, outside CI.
``make netlist-synth`` takes both blocks of the small configuration with every option on
(small_full) through the stock flow's synthesis of ``syn/block``, with exactly the parameters the
bench gives them. A small program (``dv/netlist/tb_params.sv``) prints those parameters from
``tb_cfg_pkg``, so they are written only once. The collars, link pipes, memory models and fuse
model stay RTL or behavioral, and the fakeram7_256x32 macros in tj_top run on our own model in
``dv/model``. The flow drops every initial value, so no flop or RAM starts known.

Icarus runs the netlists on the platform's ASAP7 cell models (``*RVT*.v`` and ``empty.v``).
Verilator 5.052 cannot take them at this size, because its run time grows much faster than the
cell count (a chain of 4,000 AND2 cells took 17 s, one of 8,000 took 206 s), and tj_cluster alone
had not verilated after 15 minutes. For the Verilator run Yosys therefore replaces every cell by its function from
the platform's RVT TT Liberty files and flattens the cells into their modules
(``tj_top_flat.v`` and ``tj_cluster_flat.v`` beside the netlists). The wiring between cells is the
flow's, and only the cell models differ between the two runs.

``make netlist-test`` builds the top-level bench in Verilator with ``TB_NETLIST`` defined, which
places the two netlists without parameter overrides, and runs one_cluster_s4 of
``small_full.list`` from random initial state with the pass rule of ``make test``. The bench takes
its files from ``dv/tb/bench.f``, which is the top-level file list without the bound checkers and
the cover points.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Check
     - Netlist run
     - Reason
   * - Scoreboard, model and solver checks, chain read-back and result records
     - on
     - They look only at ports, links, registers and memory ports
   * - Assertions of tb_top (idle_outputs, no_ready_in_reset, idle_in_reset) and the real-power
       check
     - on
     - They look only at ports
   * - tj_collar_chk
     - on
     - The collars stay RTL
   * - The 20 checkers of ``rtl/tj_chk.f`` and ``rtl/tj_chk_full.f``
     - off
     - They are bound into units inside tj_top and tj_cluster and read signals that the netlist
       does not keep
   * - Cover points of ``dv/tb/tb_cover.sv``
     - off
     - They are bound with the RTL parameters of tj_top and tj_cluster and into tj_bira_if. They
       count events and check nothing

``make netlist-x`` runs both netlists in Icarus from X with a small testbench
(``dv/netlist/tb_reset_x.sv``). The clusters are linked to the hub without stages, no collar
answers (resp_i and chain_so_i are 0), APB is idle, tms is high and the fuse array reads blank.

- trst_n falls 1 ns after the start with tck stopped, and tdo and tdo_en are sampled before the
  first tck edge.
- rst_n is low from the start. Every output is sampled at the falling clk edge of each of the 8
  reset cycles that follow the first rising edge, with trst_n low and tck running at 50 MHz.
- rst_n and trst_n then rise together, and every output is sampled for 1,000 more cycles, in which
  the links come up and the boot loader reads the blank fuse array and ends.

The specification holds reset values while rst_n is low and gives no minimum reset length, so we
expect them from the first clk edge of the reset, as it states for the collar's memory port.

Control outputs are the outputs of tj_top and tj_cluster that have a reset value in the port
tables of the interface specification, and every valid, enable, busy, ready or interrupt output.
A data bus qualified by a valid may stay X only if it has no reset value, and among these ports
that is link_dn_data alone. In reset every control output must be known and at its reset value.
After reset it must stay known. The check prints every failing bit by name with its cycle and
fails on any.

Cover points
------------

The cover points are ``cover property`` statements in ``dv/tb/tb_cover.sv``, bound to the ports
of tj_top, tj_cluster and tj_collar and to the analyzer lane interface (tj_bira_if). They look
only at what the specification fixes there: APB transfers, link beats and their payloads, the
command bus, the fuse pins and the TAP pins. Where a case shows at the ports only over time, the
bound module keeps a shadow of it:

- run, boot and fuse busy, from accepted writes and from STATUS and FUSE_STATUS reads (boot is
  busy until repair_done rises in a build with fuses)
- an APB chain left open, the budget and the pulse width, from accepted writes
- each link's start handshake, as LINK_READY shows it
- the power each running group reserves, from its DN_LAUNCH until its UP_DONE
- the TAP state, followed on tck and tms
- at each cluster, its copy of the program, so an array section that ends short of its length
  can be told apart

``make coverage`` builds every bench with ``--coverage-line --coverage-user``, so each point is a
record of the coverage database under its label. ``dv/tests/cases/cover_points.list`` names the
points that must each be hit at least once over the CI lists of both builds. A point that is not
hit fails the check. Points in ``tb_cover.sv`` that are not in the list are kept for
information. Two of them are not reached at the top level by design: ``cov_diag_collide`` needs
words of two clusters in one cycle, and ``cov_mg_write_disable`` needs an MG_WRITE with mg_en = 0,
which the cluster never issues because it clears spares with MG_CLEAR_NEW.

One listed point is not in ``tb_cover.sv``. ``cov_chain_update_link_lost`` is in the bound checker
of tj_hub_chain_mux, because an UPDATE held back for a link that went down in the cycle before
never shows at the ports.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Points
     - Event
   * - ``cov_verdict_*``
     - UP_RESULT with each of the eight verdicts
   * - ``cov_retries_0`` to ``_6``
     - UP_RESULT with each retry count up to Rs + Cs
   * - ``cov_repair_r<R>_c<C>``
     - REPAIRED or REPAIRABLE result with R new spare rows and C new spare columns (14 pairs)
   * - ``cov_type_r<R>_c<C>``
     - DN_LAUNCH of a type with R spare rows and C spare columns, for the pairs of the CI
       configurations
   * - ``cov_type_seg2``, ``cov_type_seg4``, ``cov_mg_write_element_seg2``, ``_seg4``
     - DN_LAUNCH of a type with two and with four row segments, and MG_WRITE of an enabled spare
       row element in such a group
   * - ``cov_rmode_*``
     - Test operation on cmd_o with a lane in the group, for each repair-port mode, and
       RMODE_OFF outside a group
   * - ``cov_mg_*``
     - Each management command on cmd_o
   * - ``cov_win_with_committed``, ``cov_win_replacement_row``, ``cov_win_replacement_col``
     - Analyzer result after a load with committed spares, with a new row at a committed row's
       address, and with spare column 1 at committed column 0's bit
   * - ``cov_early_exit``
     - Array section shorter than its program with no abort, no DN_SYNC and DIAG clear
   * - ``cov_abort_spare_rows``, ``_spare_cols``, ``_array``, ``_verify``
     - DN_ABORT reaching a cluster while it runs each phase
   * - ``cov_pslverr_*``
     - Each row of the PSLVERR table, told apart by address, write data, wait states and the
       shadows, and the refusals of the fuse and log windows
   * - ``cov_chain_*``
     - Each link chain command, a refused UP_CHAIN and an UPDATE without its marker, and an
       UPDATE due in the cycle after its link went down (hub checker)
   * - ``cov_launch_waited_power``, ``cov_power_full``
     - A DN_LAUNCH whose group did not fit in the free budget at some cycle since its cluster went
       idle, and reserved power equal to the budget
   * - ``cov_error_*``
     - ERROR read back with each code
   * - ``cov_fuse_*``
     - FUSE_STATUS after a programmed, empty, refused and failed pass, FUSE_ERR_ADDR valid, and
       trst_n or Test-Logic-Reset during a program pulse
   * - ``cov_boot_*``
     - Each BOOT_STATUS flag, BOOT_CHAIN_ERR set, and a hub reset during boot
   * - ``cov_tap_*``
     - Update-IR with each instruction code and another code, Test-Logic-Reset through tms, and
       trst_n
   * - ``cov_diag_*``
     - Overflow counted, a full log, a clear, and UP_DIAG words of each phase
   * - ``cov_dn_*``, ``cov_up_*``, ``cov_fault_*``, ``cov_link_*``
     - Every link message, every fault reason of UP_FAULT, UP_HELLO on a ready link with and
       without a group in flight, and DN_SYNC with a new epoch
   * - ``cov_hub_reset_in_run``, ``cov_cluster_reset_in_group``, ``cov_sync_in_group``,
       ``cov_apb_first_cycle``
     - Resets under traffic and an access in the first cycle after a reset

Line and branch coverage
------------------------

``make coverage`` builds every bench of the CI lists with line, branch and user coverage, runs
the lists, merges the tests' databases with verilator_coverage and summarizes ``rtl/`` with
lcov, checkers left out. The target is 90% of the lines and of the branches of ``rtl/``, and we
also hold every file to it.

Lines that no test can reach are switched off with ``coverage_off`` in ``dv/tb/coverage.vlt``,
which the coverage build gives Verilator with the RTL. An exclusion names RTL line numbers, so
each one also carries the text of its line, or of the first and last lines of its range. Before
it builds anything, ``make coverage`` compares that text with the RTL (runs of whitespace count
as one space) and fails with the exclusion's file and lines when they differ, also naming the
line that now holds the text if exactly one does. An edit inside a range that leaves both ends
in place is not caught. Every exclusion is listed here, and the line numbers are in
``dv/tb/coverage.vlt``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Reason
   * - tj_bira.sv
     - string_count and string_table size parameters and run during elaboration only
   * - tj_bira_sub.sv
     - decisions_of sizes a parameter and runs during elaboration only
   * - tj_cluster_rx.sv
     - Return statements in the case arms of beats_of. Verilator 5.052 never counts a return in
       a branch of a function, although the function's first line counts every call.
   * - tj_regs_prog.sv
     - Return statement in a branch of elem_valid, as above
   * - tj_boot_check.sv, tj_diag.sv, tj_fuse_seq.sv, tj_group_seq.sv, tj_hub_chain.sv,
       tj_hub_link.sv, tj_rchain.sv, tj_regs.sv, tj_sched_time.sv, tj_tap.sv, tj_tap_net.sv,
       tj_tap_regacc.sv
     - Default arm of a state machine's case statement. Every state register is reset and is
       only ever assigned named states, so the arm needs an encoding the state type does not use.
   * - tj_fuse_write.sv
     - Empty default arm of the programming state machine, as above

We measured both builds with the CI lists of ``small.list`` and ``small_full.list`` as they stood
before the cover_unexpected test and the no-chain cases of cover_refusals, the five unit benches
that hold RTL (bira, boot, diag, fuse_ctrl, tap) and the lists of the three min-build mixes, with
the exclusions above. The mixes of the default build were not run.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Count
     - Lines
     - Branches
   * - lcov summary of ``rtl/``
     - 99.1% (4,468 of 4,510)
     - 90.0% (29,080 of 32,312)
   * - Each branch point once (line, block and arm)
     - 99.1%
     - 98.1% (4,472 of 4,560)

lcov counts a branch once per record, and Verilator writes a record per module instance, so the
lcov figure weighs a branch by the number of its instances. The mixes add many collar and
cluster instances that a fault-free test_time run reaches only in part. Without the mixes the
lcov figure is 97.4%. With mix_b and mix_c running test_time alone it was 87.3%, so every mix
runs random_chips as well. The mixes now run in the default build only, each with test_time and
random_chips.

Counted once per branch point, every file is above 90%. The files below 100% in the small,
small_full and unit runs are these.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - File
     - Lines
     - Branches
     - What is left
   * - tj_cluster.sv
     - 42 of 44
     - 12 of 13
     - A lane naming a memory index the cluster does not have
   * - tj_cluster_link.sv
     - 166 of 170
     - 69 of 73
     - A DN_LAUNCH the cluster cannot take, FAULT_UNEXPECTED (reached by cover_unexpected)
   * - tj_fuse_chain.sv
     - 311 of 318
     - 356 of 380
     - A stray chain bit and the 1,024-cycle timeout in a read-out
   * - tj_fuse_seq.sv, tj_fuse_write.sv
     - 134 of 137, 175 of 177
     - 158 of 163, 208 of 214
     - A link lost at the end of a pass, a record beyond the count after the last record
   * - tj_hub_chain.sv
     - 143 of 148
     - 165 of 172
     - CHAIN_DATA and UPDATE with no chain open (reached by cover_refusals), a refused chain
       command
   * - tj_hub_link.sv, tj_hub_link_rx.sv
     - 229 of 236, 55 of 56
     - 71 of 76, 17 of 18
     - Two DN_MARK queued, a chain request lost with its link, a release held for a link,
       an upstream message cut off by a new first beat
   * - tj_rchain.sv, tj_tap_net.sv
     - 97 of 99, 81 of 84
     - 23 of 25, 99 of 103
     - Undefined link chain command codes, a network request dropped by a reset
   * - other files below 100%
     - at least 99.7%
     - at least 94.4%
     - Single lines and branches

