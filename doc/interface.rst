Trujillo-BISR interface
=======================

Trujillo-BISR tests and repairs up to 1,024 embedded SRAMs, grouped in up to
32 clusters of up to 32 memories. Every memory has up to four spare rows and
two spare columns. A spare column is a spare bit-slice, so it replaces one
data bit in every word. Each memory gets a collar (tj_collar) that is placed
next to it. The collars of a cluster connect to that cluster's controller
(tj_cluster), which is its own block placed among its memories with a march
engine, four analyzers and the repair chain counter. The clusters reach the
hub (tj_top) over narrow registered links. The hub holds the registers
(tj_regs), the scheduler (tj_sched), one link port per cluster and the
optional TAP, fuse controller, boot loader and diagnosis log.

A run tests groups of up to four memories of one type in lockstep. It tests
the spares, marches the array, analyzes the failing words in hardware, writes
the repair into the collars (soft repair) and verifies it. Repairs can be read
and loaded over the repair chain. In builds with the fuse option they are also
recorded in a 4,096-bit eFuse store and loaded back at every power-on.

This note is what we verify against. It covers what is seen at the ports of
tj_top, tj_cluster and tj_collar, on the links and at the registers, and the
rules behind them.

Clocks, resets and build options
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Signal
     - Frequency
     - Use
   * - clk
     - 400 MHz
     - Every unit except the TAP, including the collars, APB4 and the eFuse
       interface
   * - tck
     - 50 MHz
     - TAP and its IEEE 1687-style network only
   * - rst_n
     - clk
     - Active low, synchronous to clk. The integrator synchronizes its
       deassertion.
   * - trst_n
     - async
     - Active low, asynchronous, TAP only. It resets the TAP without tck
       running, as IEEE 1149.1 requires.

The TAP reaches the clk domain only through request and acknowledge handshakes
with the data held stable.

Three top-level parameters select optional units. HAS_TAP selects the TAP,
HAS_FUSE selects the fuse controller and the boot loader together, and
HAS_DIAG selects the diagnosis log. The default build has all three on. The
port list never changes. A left-out unit drives its outputs to their idle
values, its registers read as zero, and a write to them gets PSLVERR. A build
without the TAP is reached over APB only. A build without fuses loads its
repairs over APB (see `Repair chain`_) and raises repair_done with
CTRL.RELEASE.


tj_top
------

Parameters
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Parameter
     - Range
     - Meaning
   * - N_CLUSTERS
     - 1 to 32, default 2
     - Number of clusters
   * - N_MEMS
     - 1 to 32, default 4
     - Memories in every cluster
   * - TYPE_MAP
     - 4 bits per memory
     - Type of memory m of cluster c at bits [(c*32+m)*4 +: 4] of a
       4,096-bit vector. The index uses 32 whatever N_MEMS is.
   * - TYPE_RESET
     - type_entry_t [15:0]
     - Reset contents of the type table
   * - HAS_TAP, HAS_FUSE, HAS_DIAG
     - 0 or 1, default 1
     - Build options

By default tj_top has the three memory types below (fields as in `Memory
types`_). The default TYPE_MAP gives memories 0 and 1 of cluster 0 type 0,
memories 2 and 3 of cluster 0 type 2, and memories 0 to 3 of cluster 1
type 1. Every other position of TYPE_MAP holds type 0. Entries 3 to 15 of the
default TYPE_RESET are zero, so their TYPE_GEOM and TYPE_AUX read zero after
reset.

==== ========= ===== ======== ======= ========== ========== ======== ============ ======= ======
Type addr_bits width col_bits latency spare_rows spare_cols col_high row_seg_bits row_key weight
==== ========= ===== ======== ======= ========== ========== ======== ============ ======= ======
0    8         32    2        1       2          1          0        0            0x000   10
1    10        16    3        2       4          2          0        0            0x015   8
2    9         72    2        3       1          0          1        0            0x005   12
==== ========= ===== ======== ======= ========== ========== ======== ============ ======= ======

Ports
~~~~~

Every port is synchronous to clk unless the table says otherwise. Reset values
hold while rst_n (or trst_n for the TAP) is low. CMD_W is 100 and RESP_W is 159.

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 10 10 38

   * - Port
     - Dir
     - Width
     - Clock
     - Reset
     - Description
   * - clk
     - in
     - 1
     -
     -
     - System clock
   * - rst_n
     - in
     - 1
     - clk
     -
     - System reset
   * - psel, penable, pwrite
     - in
     - 1 each
     - clk
     -
     - APB4 control
   * - paddr
     - in
     - 16
     - clk
     -
     - Byte address, word aligned
   * - pwdata
     - in
     - 32
     - clk
     -
     - Write data
   * - pstrb
     - in
     - 4
     - clk
     -
     - Byte strobes, honored on RW fields
   * - pprot
     - in
     - 3
     - clk
     -
     - Ignored
   * - prdata
     - out
     - 32
     - clk
     - 0
     - Read data
   * - pready
     - out
     - 1
     - clk
     - 0
     - Low throughout reset, so no transfer completes
   * - pslverr
     - out
     - 1
     - clk
     - 0
     - Error response (see `PSLVERR`_)
   * - tck
     - in
     - 1
     -
     -
     - TAP clock
   * - trst_n
     - in
     - 1
     - async
     -
     - TAP reset
   * - tms, tdi
     - in
     - 1 each
     - tck
     -
     - TAP inputs
   * - tdo
     - out
     - 1
     - tck
     - 0
     - TAP output, 0 without the TAP
   * - tdo_en
     - out
     - 1
     - tck
     - 0
     - High while tdo is driven (Shift-IR, Shift-DR), 0 without the TAP
   * - fuse_rd
     - out
     - 1
     - clk
     - 0
     - Read strobe, one cycle, one read outstanding
   * - fuse_raddr
     - out
     - 7
     - clk
     - 0
     - 32-bit word address of the read
   * - fuse_rdata
     - in
     - 32
     - clk
     -
     - Read data, valid 4 cycles after fuse_rd
   * - fuse_pgm
     - out
     - 1
     - clk
     - 0
     - Program pulse, high for the programmed width
   * - fuse_paddr
     - out
     - 12
     - clk
     - 0
     - Bit address of the pulse, stable while fuse_pgm is high
   * - repair_done
     - out
     - 1
     - clk
     - 0
     - Repairs loaded. Set when boot ends in builds with fuses, or by
       CTRL.RELEASE in any build. Sticky until reset.
   * - irq
     - out
     - 1
     - clk
     - 0
     - OR of IRQ_STATUS and IRQ_EN, level
   * - link_dn_valid
     - out
     - N_CLUSTERS x 2
     - clk
     - 0
     - Downstream valid bits of cluster c: [0] a message beat, [1] a chain
       shift
   * - link_dn_data
     - out
     - N_CLUSTERS x 41
     - clk
     -
     - Downstream data of cluster c: [39:0] the beat, [40] the chain bit
   * - link_up_valid
     - in
     - N_CLUSTERS x 2
     - clk
     -
     - Upstream valid bits of cluster c: [0] a message beat, [1] a chain
       bit that left the chain
   * - link_up_data
     - in
     - N_CLUSTERS x 41
     - clk
     -
     - Upstream data of cluster c: [39:0] the beat, [40] the chain bit

Every link output is driven from a flop, and every link input goes to a
flop before any logic, so each port has a whole cycle of wire outside the
block only through tj_link_pipe stages.

Integration
~~~~~~~~~~~

The testbench connects the blocks the way an integrator does:

- Each link direction of cluster c runs through one tj_link_pipe with
  VALID_W = 2 and DATA_W = 41: link_dn_valid[c] and link_dn_data[c] to the
  cluster's dn_valid_i and dn_data_i, and the cluster's up_valid_o and
  up_data_o to link_up_valid[c] and link_up_data[c]. STAGES may be 0 to 4
  in each direction and may differ between links and directions.
- tj_cluster c has N_MEMS set to the number of its memories. It has no
  other parameter, so one compiled cluster serves every position.
- cmd_o of the cluster goes to cmd_i of every collar of the cluster, and
  resp_o of collar m goes to resp_i[m].
- The chain runs from the cluster's chain_si_o into collar 0, from
  chain_so_o of collar m into chain_si_i of collar m+1, and from collar
  N_MEMS-1 into the cluster's chain_so_i. chain_en_o and repair_done_o go
  to every collar of the cluster.
- mem_index_i of collar m is tied to the constant m, and the collar's
  geometry parameters must match the type entry of that memory (TYPE_MAP).
  A mismatch that changes a cluster's chain length shows up as a chain
  error (see `Repair chain`_). One that keeps every segment's length (a
  different width, latency or scramble, for example), or two mismatches in
  one cluster whose length errors cancel, is not detected.
  Collars of one geometry are one module, whatever their position.
- A cluster and its collars share one reset. The hub, each cluster and each
  link pipe may take rst_n through their own pipelines, so they can enter
  and leave reset a few cycles apart in either order (see `Link start and
  resets`_). A link pipe is never reset on its own (see `Link pipe
  reset`_).


tj_cluster
----------

tj_cluster is the controller of one cluster, placed among its memories. It
holds the cluster's link port, its copy of the march program, the group
sequencer, the march engine, four analyzers, the registered lane mux, the
result latches and the repair chain counter. Memory types, the type table
and the cluster's index stay in the hub. What the cluster needs of them
arrives over the link: the running group's type entry with each launch, and
the chain length with each chain open.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Parameter
     - Range
     - Meaning
   * - N_MEMS
     - 1 to 32
     - Memories of this cluster

.. list-table::
   :header-rows: 1
   :widths: 16 8 16 10 50

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - clk, rst_n
     - in
     - 1 each
     -
     - Clock and the cluster's reset (shared with its collars)
   * - dn_valid_i, dn_data_i
     - in
     - 2, 41
     -
     - Downstream half of the link, as link_dn_valid and link_dn_data
   * - up_valid_o, up_data_o
     - out
     - 2, 41
     - 0
     - Upstream half of the link, as link_up_valid and link_up_data
   * - cmd_o
     - out
     - CMD_W
     - 0
     - Command bus to every collar, driven from a flop
   * - resp_i
     - in
     - N_MEMS x RESP_W
     -
     - Response bus of collar m at index m
   * - chain_en_o
     - out
     - 1
     - 0
     - Repair chain shift enable to every collar
   * - chain_si_o
     - out
     - 1
     - 0
     - Repair chain data into collar 0
   * - chain_so_i
     - in
     - 1
     -
     - Repair chain data out of collar N_MEMS-1
   * - repair_done_o
     - out
     - 1
     - 0
     - Repair-done to every collar. Set by DN_RELEASE, cleared only by the
       cluster's reset.

Every link output is driven from a flop and every link input goes to a flop
before any logic, as at tj_top. The cluster's own side of the link protocol
is given in `Hub-cluster link`_. The rules below add what that section leaves
to the cluster.

Cluster timing
~~~~~~~~~~~~~~

Cycle a is the cycle in which a beat or shift is on dn_valid_i and dn_data_i
at the cluster's port, so link stages do not enter these figures.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event at the port in cycle a
     - Effect
   * - First beat of DN_ABORT, or of DN_SYNC while a group runs
     - Test operations on cmd_o through cycle a+4 at most, none from cycle
       a+5 on
   * - Downstream chain shift
     - chain_en_o high in cycle a+2, and the bit that left the chain on
       up_valid_o[1] and up_data_o[40] in cycle a+3
   * - Reset released (rst_n high from cycle a)
     - UP_HELLO on up_valid_o[0] in cycle a+1, then every 16 cycles until a
       DN_SYNC is taken
   * - First beat of DN_SYNC
     - UP_READY with its epoch on up_valid_o[0] by cycle a+20 (LINK_ANSWER),
       unless the cluster is reset first. A later DN_SYNC restarts the count.
   * - First beat of DN_ABORT while a group runs
     - The group's UP_DONE on up_valid_o[0] by cycle a+128 (LINK_ABORT_MAX),
       unless a DN_SYNC arrives or the cluster is reset first
   * - First beat of DN_SYNC, with answers, UP_FAULT or UP_DIAG words still
       waiting
     - Each of them whose first beat is on up_valid_o[0] by cycle a+3 is
       sent whole, and the others are dropped

The abort bound is set by the diagnosis buffer rather than by the group. The
group stops within about 20 cycles, as for a DN_SYNC, and pause elements end
at once. Its UP_DONE then waits for every failing word still buffered for the
log or still in flight, and for any single-beat answer that goes first. The
buffer holds 16 words and the march holds before it overflows, so at most 17
UP_DIAG messages of five beats leave from the DN_ABORT on, the first within
three cycles of it. By our reasoning the longest case is therefore 88 cycles
plus one cycle for each UP_FAULT, UP_CHAIN or UP_RESULT that leaves in
between. No chain command runs beside a group, and the hub has at most one
result read out at a time, so this stays far inside LINK_ABORT_MAX.

The answer to an OPEN leaves after the shadow clear has taken effect in
every collar, and for OPEN, OPEN_ALL or OPEN_NEW after the length check and
the capture if any, which takes 2L+36 cycles more. The answer to an UPDATE or COMMIT
leaves after the collars have applied MG_UPDATE or MG_COMMIT. A DN_RESULT is answered with the
record as it stands when the request is decoded. Because the records of a
group are written before its UP_DONE leaves, a DN_RESULT sent after UP_DONE
arrives reads the final record.

Cluster rules
~~~~~~~~~~~~~

These cases are handled by the cluster as follows.

- A cycle without a beat inside a message cuts the message off, like a new
  first beat. It is dropped and reported as FAULT_SHORT, and a later beat of
  it is then an orphan.
- A DN_LAUNCH while a group runs, while a chain is open, or while a DN_CHAIN
  waits for its UP_CHAIN gets UP_FAULT (FAULT_UNEXPECTED) and an UP_DONE with
  all four lanes ABORTED. A group counts as running from its DN_LAUNCH until
  its UP_DONE has left.
- A second DN_RESULT or DN_CHAIN before the first is answered is ignored
  with UP_FAULT (FAULT_UNEXPECTED).
- A chain command while a group runs is answered with refused = 1 and has no
  other effect.
- A shift is taken only while no chain command is being carried out, so
  shifts that arrive between a DN_CHAIN and its UP_CHAIN are dropped and
  produce no upstream bit. Shifts outside an open chain are carried out, but
  not counted.
- One UP_FAULT waits at a time. A fault found while one waits is merged into
  it and leaves its reason and opcode as they were, because the hub keeps a
  single fault flag per cluster.
- Before the first DN_SYNC, and between a DN_SYNC and the UP_READY that
  answers it, no fault is reported. A DN_SYNC drops every answer still owed,
  a waiting UP_FAULT and every buffered diagnosis word, because the hub drops
  them until the link is up. A message already partly sent upstream is
  finished first.
- UP_READY waits until the group sequencer and the chain controller are idle
  and the diagnosis buffer is empty. A DN_SYNC that arrives meanwhile only
  replaces the epoch that UP_READY will carry.
- When several upstream messages wait, they leave in this order: UP_READY,
  UP_HELLO, UP_FAULT, UP_CHAIN, UP_RESULT, UP_DONE, UP_DIAG. UP_DONE of a
  group waits until its last UP_DIAG has left.


Hub-cluster link
----------------

Each cluster talks to the hub over one link. In each direction a link
carries, every cycle, at most one message beat (40 bits) and at most one
chain bit. Both ends take a beat and a chain bit every cycle, so there is no
backpressure, and the stages between them are plain flops. Nothing depends
on the number of stages: every request that needs an answer waits for its
answer message, chain bits carry their own valid, and the cluster checks its
chain marker itself.

Beats and messages
~~~~~~~~~~~~~~~~~~

A message is one or more beats in consecutive cycles. A beat
(tj_pkg::link_beat_t) is laid out as follows.

=========== =========== =======================================================
Bits        Beat        Meaning
=========== =========== =======================================================
[39]        every       first: 1 on the first beat of a message, 0 on later
                        beats
[38:34]     first       Opcode (tj_pkg::down_op_e or up_op_e)
[33:0]      first       Payload bits [33:0]
[38:0]      beat k >= 1 Payload bits [34+39(k-1) +: 39]
=========== =========== =======================================================

Payload bits above a message's payload width are zero. The payload of each
message is the packed struct named in the tables below, with bit 0 of the
struct as payload bit 0. Every message of one opcode has the same number of
beats. Beats of two messages never interleave in one direction.

The payload structs of tj_pkg are laid out as follows.

============= ========= ========== ==============================================
Payload       Width     Bits       Field
============= ========= ========== ==============================================
dn_sync_t     8         [7:0]      epoch
dn_elem_t     37        [4:0]      index, the element number
dn_elem_t               [36:5]     elem, the ELEM word (see `Elements`_)
dn_bg_t       37        [2:0]      index, the background number
dn_bg_t                 [34:3]     tile, as BG_TILE
dn_bg_t                 [35]       invert on odd rows, BG_FLAGS bit 0
dn_bg_t                 [36]       invert on odd columns, BG_FLAGS bit 1
dn_sections_t 30        [9:0]      SPARE section, first in [4:0], last in [9:5]
dn_sections_t           [19:10]    ARRAY section, the same way
dn_sections_t           [29:20]    VERIFY section, the same way
dn_launch_t   73        [3:0]      lane_valid, bit k for lane k
dn_launch_t             [23:4]     lane_mem, lane k in [4+5k +: 5]
dn_launch_t             [28:24]    phases SPARE, ARRAY, REPAIR, VERIFY and DIAG
                                   from bit 24, as CTRL[12:8]
dn_launch_t             [72:29]    type entry of the group (type_entry_t, see
                                   `Memory types`_)
dn_mark_t     8         [4:0]      mem, the memory index
dn_mark_t               [7:5]      verdict (see `Verdicts`_)
dn_result_t   5         [4:0]      mem, the memory index
dn_chain_t    15        [2:0]      cmd (link_chain_e)
dn_chain_t              [14:3]     length L, used by the OPEN commands
up_ready_t    8         [7:0]      epoch of the DN_SYNC it answers
up_done_t     12        [11:0]     verdict of lane k in [3k +: 3]
up_result_t   23        [4:0]      mem, the memory index of the DN_RESULT
up_result_t             [22:5]     result record (mem_result_t, see `Result
                                   record`_)
up_chain_t    5         [2:0]      cmd of the DN_CHAIN it answers
up_chain_t              [3]        refused
up_chain_t              [4]        marker_ok
up_diag_t     164       [4:0]      mem, the memory index
up_diag_t               [6:5]      phase (0 spare, 1 array, 2 verify)
up_diag_t               [19:7]     port address
up_diag_t               [163:20]   failing-bit vector
up_fault_t    8         [4:0]      op, the opcode of the faulty message (0 for
                                   FAULT_ORPHAN)
up_fault_t              [7:5]      reason
============= ========= ========== ==============================================

The chain commands of dn_chain_t and up_chain_t are coded as follows. The
cluster answers code 7 with refused = 1.

==== ==============
Code link_chain_e
==== ==============
0    LCH_OPEN_ALL
1    LCH_OPEN_NEW
2    LCH_OPEN
3    LCH_UPDATE
4    LCH_CLOSE
5    LCH_COMMIT
6    LCH_OPEN_PACED
==== ==============

The fault reasons of up_fault_t are these.

==== ================ ========================================================
Code Reason           Case
==== ================ ========================================================
1    FAULT_OPCODE     Opcode not defined downstream
2    FAULT_SHORT      Message cut off by a first beat or a cycle without a
                      beat
3    FAULT_ORPHAN     Later beat with no message open
4    FAULT_UNEXPECTED Message that the cluster's state does not take
==== ================ ========================================================

A receiver that sees a first beat while it still expects later beats of a
message drops the unfinished message. A later beat that arrives with no
message open is dropped. Either case is a fault (see `Faults`_).

Downstream messages
~~~~~~~~~~~~~~~~~~~

=========== ==== ===== ============== ==========================================
Message     Op   Beats Payload        Meaning
=========== ==== ===== ============== ==========================================
DN_SYNC     1    1     dn_sync_t      Start of the link, with an epoch number
DN_ELEM     2    2     dn_elem_t      One program element
DN_BG       3    2     dn_bg_t        One background (tile and flags)
DN_SECTIONS 4    1     dn_sections_t  The three section ranges
DN_LAUNCH   5    2     dn_launch_t    Start a group: lanes, phases, type entry
DN_ABORT    6    1     none           Abort the running group
DN_CLEAR    7    1     none           Every result to NOT_TESTED
DN_MARK     8    1     dn_mark_t      Write a verdict without a group
DN_RESULT   9    1     dn_result_t    Read one memory's result
DN_CHAIN    10   1     dn_chain_t     Chain command (link_chain_e)
DN_RELEASE  11   1     none           Set repair_done_o
=========== ==== ===== ============== ==========================================

Upstream messages
~~~~~~~~~~~~~~~~~

=========== ==== ===== ============== ==========================================
Message     Op   Beats Payload        Meaning
=========== ==== ===== ============== ==========================================
UP_HELLO    17   1     none           Out of reset, waiting for DN_SYNC
UP_READY    18   1     up_ready_t     Answer to DN_SYNC, with its epoch
UP_DONE     19   1     up_done_t      Group finished, verdict of each lane
UP_RESULT   20   1     up_result_t    Answer to DN_RESULT
UP_CHAIN    21   1     up_chain_t     Answer to DN_CHAIN
UP_DIAG     22   5     up_diag_t      One failing word for the log
UP_FAULT    23   1     up_fault_t     The cluster saw a fault
=========== ==== ===== ============== ==========================================

Requests and answers
~~~~~~~~~~~~~~~~~~~~

The hub has at most one launch, one chain command and one result read
outstanding per cluster, and never sends a second of a kind before the first
is answered. UP_DONE answers DN_LAUNCH, UP_CHAIN answers DN_CHAIN and
UP_RESULT answers DN_RESULT. Answers of different kinds can come back in any
order. Program messages, DN_CLEAR, DN_MARK, DN_ABORT and DN_RELEASE have no
answer of their own, but once DN_ABORT is sent the hub times the aborted
group's UP_DONE (see `Link start and resets`_).

Each cluster's link port sends one message in every cycle it can start one.
When several are due it sends them in this order: DN_SYNC, DN_ABORT,
DN_CLEAR, DN_MARK, DN_LAUNCH, DN_RESULT, DN_CHAIN, DN_RELEASE, then the
program copy. DN_ABORT, DN_CLEAR and DN_MARK are never due in the cycle
after a launch, so nothing goes ahead of DN_LAUNCH. While the link is not
ready the port sends nothing but DN_SYNC, and in the cycle it acts on an
UP_HELLO or a time-out it starts no message.

A chain command of the loader, the fuse controller or the APB chain
controller is handed to the cluster's link port only in a cycle in which
that link is ready and the port is not acting on an UP_HELLO or the answer
time-out. A command due in any other cycle, the cycle of that UP_HELLO or
time-out included, is not sent, not even once the link is ready again, and
the cluster sees nothing of it. The hub answers it to its owner as refused two cycles
later, when the port would have refused it, so each owner sees exactly
what it sees for any other refused command. This covers a link lost in the
cycle before a command would leave, such as the UPDATE that follows the
last fill shift of an APB load.

An answer that the port takes always belongs to a command sent on the
present link. The port takes no answer before the UP_READY of its latest
DN_SYNC, a cluster drops every answer it owes at a DN_SYNC (see `Cluster
rules`_), and a cluster out of reset takes no command before its next
DN_SYNC. An UP_CHAIN for a command sent before a link restart is therefore
never taken as the answer of a later command.

Power is reserved in the hub from the cycle DN_LAUNCH leaves the hub until
the cycle its UP_DONE arrives, so power at the memories stays inside the
reservation at any stage count. The cluster runs test operations for a
group only between the arrival of its DN_LAUNCH and the departure of its
UP_DONE.

Program copy
~~~~~~~~~~~~

Every cluster keeps its own copy of the 32 elements, eight backgrounds and
three section ranges. The hub sends an element, background or the section
ranges after each register write that changes them, and the whole program
after every DN_SYNC that completes. The scheduler launches to a cluster
only once every change has been sent to it, so the cluster's copy equals
the hub's before any launch. The program is locked during a run, so the
copies cannot change while groups run.

Chain stream
~~~~~~~~~~~~

A downstream chain shift (link_dn_valid[1]) carries one bit into the
cluster's chain. The cluster shifts its chain one place for each shift, in
order, and sends the bit that left the chain upstream with link_up_valid[1]
set. Upstream chain bits come in the order of the shifts. The hub schedules
every link shift, and the cluster only executes and counts them. The shifts
of a length check are the cluster's own and never go upstream. Shifts are
dropped while the cluster is not synchronized.

Two shifts of one chain are never in consecutive cycles. The hub leaves at
least one cycle without a shift after every link shift to a cluster, and the
length check shifts every other cycle. A link shift in the cycle after
another is still carried out, but the load in progress then fails its check
(see `Marker and update`_). The idle cycle is what exposes a collar whose
chain_en_i is stuck at 1. Longer pauses between shifts are allowed, except in
a load opened with LCH_OPEN_PACED.

A chain is open between an OPEN command and its UPDATE or CLOSE. The
cluster answers an OPEN only when its shadow clear, its length check (all
OPEN commands but LCH_OPEN_PACED) and its capture (LCH_OPEN_ALL and
LCH_OPEN_NEW) have taken effect in the shadow registers. The hub sends no
shift between an OPEN and its answer. The cluster counts the hub's shifts
from the answer, and on LCH_UPDATE it checks them by the rule of `Marker and
update`_. marker_ok of UP_CHAIN carries the result of that check for
LCH_UPDATE and the result of the length check for LCH_OPEN_ALL, LCH_OPEN_NEW
and LCH_OPEN. It is 1 for LCH_OPEN_PACED and 0 for the other commands. An UPDATE or CLOSE with no chain open, and any chain command while
a group runs, are answered with refused = 1. LCH_COMMIT sends MG_COMMIT to
every collar and needs no open chain.

Link start and resets
~~~~~~~~~~~~~~~~~~~~~

The hub link port of each cluster and the cluster's own port synchronize
after every reset of either side.

Hub side, per cluster:

1. After its reset the port drops upstream traffic for LINK_DRAIN (32)
   cycles and sends nothing but chain-idle. If the reset ends in cycle r
   (rst_n high from r), every upstream message whose last beat is on
   link_up_valid before cycle r+31 (r + LINK_DRAIN - 1) is dropped, and the
   first DN_SYNC is on link_dn_valid in cycle r+33.
2. It then sends DN_SYNC with an epoch, starting at 0, and waits up to
   LINK_RETRY (64) cycles for UP_READY with that epoch. Every other upstream
   message is dropped meanwhile. Without an answer it adds one to the epoch
   and sends DN_SYNC again, for as long as it takes, so DN_SYNCs without an
   answer are LINK_RETRY + 1 (65) cycles apart.
3. With the matching UP_READY the link is ready. The port marks the whole
   program for sending, and only then takes launches, chain commands and
   result reads for that cluster.
4. UP_HELLO on a ready link means the cluster was reset. The port answers
   what was outstanding as if the cluster had refused it: a launched group
   completes with every lane ABORTED (its power is released), a chain
   command gets refused, and a result read gets refused. It records a fault
   and goes back to step 2 with the next epoch.
5. An answer that the cluster owes and has not given after LINK_TIMEOUT
   (8,192) cycles means the cluster is held in reset. The port acts exactly
   as in step 4.

Cluster side:

1. After its reset the cluster ignores every downstream beat and shift
   except DN_SYNC, and sends UP_HELLO at once and then every LINK_HELLO
   (16) cycles.
2. On DN_SYNC, in any state, it drops a message it was assembling, aborts a
   running group as DN_ABORT does, and closes an open chain without update.
   A chain command still being carried out, a length check included, stops
   in the cycle after the DN_SYNC, and the clear of the next OPEN makes a
   half-shifted chain harmless.
   Once the group sequencer and the chain are idle it answers UP_READY with
   the epoch of that DN_SYNC, within LINK_ANSWER cycles (`Cluster timing`_).
   Until that UP_READY has left it again takes no message but DN_SYNC and
   executes no shift.
3. From then on it takes messages as the tables above describe. Its result
   latches, program copy and repair_done_o are kept through a DN_SYNC.

The hub sends a cluster nothing but DN_SYNC, neither a message nor a chain
shift, until it has taken the UP_READY with the epoch of its latest DN_SYNC.
The first other message or shift is on link_dn_valid four cycles after that
UP_READY is on link_up_valid at the earliest. After an UP_HELLO on a ready
link the same holds from the fourth cycle after the UP_HELLO is on
link_up_valid until the next matching UP_READY. A message or shift that
leaves before then was chosen before the port acted on the UP_HELLO, and the
reset cluster drops it.

A DN_SYNC sent before a hub reset can still be answered after it. Its
UP_READY carries an epoch that the new hub will use again, so the hub tells
it apart by time alone. The DN_SYNC is on link_dn_valid in the first cycle
of the reset at the latest, so its answer is on link_up_valid by cycle
r-1 + Sd + LINK_ANSWER + Su, with Sd and Su the stage counts of the two
directions. Step 1 drops it as long as Sd + Su + LINK_ANSWER <= LINK_DRAIN - 1,
which holds with three cycles to spare at four stages each way.

The answer time-out of step 5 works as follows.

- The port counts the cycles in which its link is ready and the cluster
  owes it something: a result read or chain command that the port has
  taken and that is not answered yet, the upstream bit of a chain shift
  it has sent, or the UP_DONE of a group to which it has sent DN_ABORT.
- Every UP_RESULT, UP_CHAIN, UP_DONE or upstream chain bit restarts the
  count at zero, and so does a cycle in which nothing is owed.
- When the count reaches LINK_TIMEOUT, the port acts as at an UP_HELLO in
  that cycle. A request taken in cycle t, with nothing owed before it and
  no answer of any kind after it, is refused in cycle t + LINK_TIMEOUT, and
  the next DN_SYNC is on link_dn_valid two cycles later. With an older
  answer still owed, the count started by that one ends the wait sooner.

A live cluster never meets the time-out, for these reasons.

- It answers a result read or chain command within LINK_WAIT_MAX (4,400)
  cycles of the port taking it. The longest answer is that of an OPEN_ALL
  or OPEN_NEW of the longest chain. It is shorter than the whole access in
  the wait-state table of `Registers <register map_>`_, which also holds
  the hub's length pass and the marker's round trip. We take that access with a length check
  of 2L + 30 cycles, twice the present one, so the bound still holds if the
  check grows. That is N_MEMS + 2L + 93 + 2(Sd + Su) cycles, or 4,365 at
  N_MEMS = 32, L = 2,112 and four stages each way.
- Messages that go ahead of a chain command add at most 7 beats in the two
  directions, because no run, and so no DN_MARK, DN_CLEAR or DN_ABORT, is
  under way while a chain write is served. A result read can wait behind
  a DN_LAUNCH or one DN_MARK per memory of the cluster at a START, which is
  still far inside the bound.
- A chain bit comes back Sd + Su + 5 cycles after its shift. The hub sends
  no shift while a chain command waits for its answer, so the cluster
  carries out every shift it gets on a ready link.
- It sends the UP_DONE of an aborted group within LINK_ABORT_MAX (128)
  cycles of DN_ABORT reaching it (`Cluster timing`_). That UP_DONE is
  therefore on link_up_valid within LINK_ABORT_MAX + Sd + Su cycles of
  DN_ABORT on link_dn_valid, 136 at four stages each way.
- Every answer restarts the count, so the count is never larger than the
  age of the oldest answer owed. It reaches LINK_TIMEOUT only when that
  answer is more than 3,700 cycles past LINK_WAIT_MAX.

The checker of the hub port asserts that every answer comes within
LINK_WAIT_MAX of its request, that the UP_DONE of an aborted group is
taken within LINK_ABORT_MAX + 10 cycles of its DN_ABORT, and that the
time-out fires only once an answer has been owed for LINK_TIMEOUT - 1
cycles.

A launch is not timed, because a group can legitimately run for a very long
time (one pause element can last 2^24 - 1 cycles). An aborted group is timed
as follows.

- From the cycle DN_ABORT is on link_dn_valid, the UP_DONE of the group it
  aborts is owed like any other answer. If DN_ABORT is on link_dn_valid in
  cycle s and no answer of any kind arrives after it, the port acts as at
  an UP_HELLO in cycle s + LINK_TIMEOUT - 1, or earlier if another answer
  was already owed. The group completes with every lane ABORTED, its power
  is released, and the next DN_SYNC is on link_dn_valid in cycle
  s + LINK_TIMEOUT + 1.
- DN_ABORT always follows the group's DN_LAUNCH, also when ABORT is written
  before the launch has left the port, so the rule covers a group that
  never reached the cluster.
- A reset that ends before then ends the group at once through its
  UP_HELLO (step 4).

While a cluster's link is not ready, the hub refuses every request for it
without waiting: a CHAIN_CTRL or CHAIN_DATA write and a RESULT read get
PSLVERR and ERR_LINK, START gets PSLVERR and ERR_LINK when any present
cluster is not ready, and the boot loader waits until every cluster is
ready. A cluster reset alone clears that cluster's repairs. The hub records
ERR_LINK when it sees UP_HELLO on a ready link or meets the time-out, and
software must reload the cluster.

Faults
~~~~~~

A message that a state does not expect is never dropped silently.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - What happens
   * - Cluster: unknown opcode, cut-off message, later beat with no message
       open
     - Dropped, UP_FAULT with the reason
   * - Cluster: DN_LAUNCH while a group runs or a chain is open
     - UP_FAULT, and UP_DONE with every lane ABORTED so the hub never waits
   * - Cluster: DN_LAUNCH cut off (a first beat or an idle cycle where its
       second beat belongs) while no group runs
     - UP_FAULT with FAULT_SHORT, and UP_DONE with every lane ABORTED, so the
       hub releases the power it holds for that launch
   * - Cluster: DN_ELEM, DN_BG or DN_SECTIONS while a group runs
     - Ignored, UP_FAULT
   * - Cluster: DN_ABORT with no group running
     - Ignored without a fault, because an abort can cross UP_DONE
   * - Hub: UP_DONE, UP_RESULT or UP_CHAIN with nothing of its kind
       outstanding, UP_READY on a ready link, unknown opcode, cut-off
       message
     - Dropped, fault flag of that cluster set, ERR_LINK recorded
   * - Hub: UP_FAULT
     - Fault flag of that cluster set, ERR_LINK recorded
   * - Hub: an answer owed for LINK_TIMEOUT cycles on a ready link
     - Link lost as at UP_HELLO, fault flag set, ERR_LINK recorded

Cluster status
~~~~~~~~~~~~~~

The hub keeps a 16-bit status per cluster (tj_pkg::net_status_t), which the
TAP's segment network captures and LINK_STATUS reads.

======= ================ =====================================================
Bits    Field            Meaning
======= ================ =====================================================
[0]     ready            Link up
[1]     running          A group is launched and not done
[2]     fault            A fault or a lost link since reset
[3]     chain_error      The last UPDATE did not find its marker
[4]     any_repaired     A memory got REPAIRED since START
[5]     any_unrepairable A memory got UNREPAIRABLE since START
[6]     any_verify_fail  A memory got VERIFY_FAIL since START
[7]     any_other        A memory got SKIPPED or ABORTED since START
[13:8]  finished         Memories with a verdict since START
[15:14] zero
======= ================ =====================================================

Model check
~~~~~~~~~~~

The link protocol is model-checked at message level in dv/model/link/tj_link.m,
one hub port and one cluster. ``make model`` runs it through rumur. It
explores about 3.2 million states in under a minute and finds no error.

The model holds two beats in flight in each direction. Chain shifts and
upstream chain bits share the queue with the beats, so their order is kept.
Any part can be reset at any step: the hub alone, the cluster alone, or a chip
reset in which the hub, the cluster and both pipes each enter reset once, in
any order. A pipe in reset loses every beat in it. While the cluster is in
reset, the hub may give up an owed answer (a result read, a chain command or
the UP_DONE of an aborted group) at any step and take the link down, as the
answer time-out does. Traffic comes in three
scenarios, chosen at the start so that the state space is a sum and not a
product:

- launches with aborts and result reads, so an abort can cross UP_DONE and
  answers of two kinds are in flight together
- launches whose groups send multi-beat UP_DIAG words
- an APB chain access (open, writes, update or close)

Each scenario is also run without resets, with one stray beat (an unknown
opcode or a later beat) put on either link at any step.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Check
     - Kind
   * - While the link is ready, the cluster has taken a DN_SYNC of the hub's
       current session with the hub's epoch, unless the cluster was reset
       since
     - invariant
   * - A group of the current session runs only while the hub holds its power
     - invariant
   * - No group of an earlier session runs while the link is ready
     - invariant
   * - Every UP_READY, UP_DONE, UP_RESULT, UP_CHAIN, chain bit and UP_DIAG the
       hub takes answers the request it is matched with, in the current session
     - assertion
   * - Beats of two messages are never joined into one
     - assertion
   * - The hub records a link fault only after a cluster reset or a stray beat
     - assertion
   * - A message that a state does not expect
     - error
   * - After the last reset or stray beat, the link can come up, power is
       released, a result read is answered and a chain access ends
     - liveness
   * - No state without a next step
     - deadlock

The checks pause while a chip reset is under way, because the part still to
be reset loses whatever it did meanwhile. A session starts at a hub reset or
at an UP_HELLO on a ready link. Everything in flight or owed before it is
stale.

We had to decide how time enters an untimed model:

- LINK_RETRY and LINK_HELLO are longer than a pipe, so a DN_SYNC or UP_HELLO
  is sent again only after the last one has left the pipe. The model's epoch
  has four values and a retry never reuses one still in flight, as the real
  256 values never do.
- LINK_DRAIN outlasts the skew of a chip reset and every answer to a request
  sent before the hub reset. For UP_READY this follows from the bound on the
  cluster's answer time (`Link start and resets`_), and the first
  counterexample below shows what happens without it.

Each rule the model rests on can be switched off in the model, which then
finds the counterexample below. Each counterexample is a directed test.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Rule switched off
     - Counterexample
     - Test
   * - LINK_DRAIN outlasts the cluster's answer to a DN_SYNC of the hub's
       previous reset
     - The hub sends DN_SYNC with epoch 0 and is reset. The cluster takes that
       DN_SYNC and answers after the new hub's drain has ended. The new hub,
       waiting for epoch 0 again, takes that UP_READY, and the answer to its own
       DN_SYNC then arrives on a ready link as a fault.
     - link_double_hub_reset
   * - A DN_SYNC drops the answers still owed and the UP_DONE of the group it
       aborts (`Cluster rules`_)
     - A hub reset hits a running group. The UP_DONE of the aborted group leaves
       after UP_READY and reaches the hub with no launch outstanding, or would be
       matched with the next launch.
     - link_resets
   * - A cut-off DN_LAUNCH is answered with UP_DONE, every lane ABORTED
     - A stray beat cuts the launch off, the cluster drops it, and the hub
       holds the group's power for ever. The specification does not have this
       rule yet.
     - link_cut_launch
   * - UP_HELLO refuses a chain write whose bits are still out (`Requests that
       meet`_)
     - A cluster reset drops the shifts of a chain write and the hub waits for
       bits that never come.
     - link_chain_reset

The model also shows that a pipe that leaves reset before both ends have
entered theirs can join the first beat of one message to a later beat of
another. The receiver acts on the joined message until its own reset comes,
or the message belongs to an earlier session and is cleaned up by the next
DN_SYNC.

The model takes the answer time-out as a step the hub may make at any time
while the cluster is in reset, because no cluster out of reset meets it,
and leaves out its cycle count (tested by link_timeout, abort_held_bound
and abort_in_reset). It also leaves out the program copy (DN_ELEM, DN_BG,
DN_SECTIONS, tested by link_program), DN_CLEAR, DN_MARK and DN_RELEASE,
message contents, messages
longer than two beats (UP_DIAG has two), writes longer than one chain bit,
cycle timing beyond the two assumptions above, more than one cluster, the
loader and fuse controller as chain owners, and a pipe reset alone, which the
specification excludes (`Link pipe reset`_). Stray beats are put on a link
only in runs without resets, one per run, because with resets the liveness
check runs past five minutes.


tj_collar
---------

Parameters
~~~~~~~~~~

============ ============ ===================================================
Parameter    Range        Meaning
============ ============ ===================================================
ADDR_BITS    8 to 13      log2 of the word count
WIDTH        8 to 144     Data bits
COL_BITS     2 to 4       log2 of the column mux
LATENCY      1 to 3       Read latency of the memory in cycles
SPARE_ROWS   0 to 4       Spare rows (Rs)
SPARE_COLS   0 to 2       Spare columns (Cs)
ROW_SEG_BITS 0 to 2       log2 of the row segments of a spare row (S)
============ ============ ===================================================

With ROW_SEG_BITS above zero, S must be at most 2^COL_BITS / 4 and
SPARE_ROWS a multiple of S (see `Row segments`_).

Ports
~~~~~

Every port is synchronous to clk. W is WIDTH and A is ADDR_BITS.

.. list-table::
   :header-rows: 1
   :widths: 18 6 14 12 50

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - clk, rst_n
     - in
     - 1 each
     -
     - Clock and synchronous reset
   * - mem_index_i
     - in
     - 5
     -
     - Position of the memory in its cluster (0 to 31), tied to a constant
       at integration. It must be stable while rst_n is high.
   * - cmd_i
     - in
     - CMD_W
     -
     - Command bus, registered in the collar
   * - resp_o
     - out
     - RESP_W
     - 0
     - Response bus, from a flop
   * - chain_en_i
     - in
     - 1
     -
     - Chain shift enable
   * - chain_si_i
     - in
     - 1
     -
     - Chain data in
   * - chain_so_o
     - out
     - 1
     - 0
     - Chain data out, from a flop
   * - repair_done_i
     - in
     - 1
     -
     - Repairs loaded, from the cluster's repair_done_o
   * - func_ce_i, func_we_i
     - in
     - 1 each
     -
     - Functional access, ignored while func_busy_o is high
   * - func_addr_i
     - in
     - A
     -
     - Functional address
   * - func_wdata_i
     - in
     - W
     -
     - Functional write data
   * - func_rdata_o
     - out
     - W
     -
     - mem_rdata_i passed through
   * - func_busy_o
     - out
     - 1
     - 1
     - High from reset. It falls in the cycle after repair_done_i is first
       high with the collar outside a group, and it is high while the memory
       is in a group.
   * - mem_ce_o, mem_we_o
     - out
     - 1 each
     - 0
     - Memory port control
   * - mem_addr_o
     - out
     - A
     - 0
     - Memory port address
   * - mem_wdata_o
     - out
     - W
     - 0
     - Memory port write data
   * - mem_rdata_i
     - in
     - W
     -
     - Memory port read data
   * - mem_rr_en_o
     - out
     - 4
     - 0
     - Spare row enables
   * - mem_rr_addr_o
     - out
     - 4 x 11
     - 0
     - Spare row element lines (see `Row segments`_)
   * - mem_rc_en_o
     - out
     - 2
     - 0
     - Spare column enables
   * - mem_rc_bit_o
     - out
     - 2 x 8
     - 0
     - Spare column data-bit indices

In mission mode, with func_busy_o low, the functional port passes straight
to the memory port in the same cycle. func_rdata_o is mem_rdata_i without a
register, so the functional read latency is the memory's own LATENCY. Spares
with an index at or above SPARE_ROWS or SPARE_COLS are never enabled.

The collar also behaves as follows:

- A spare row address is a line of rb + ROW_SEG_BITS bits, with
  rb = ADDR_BITS - COL_BITS. MG_WRITE drops the higher bits of mg_addr, and
  MG_READ and mem_rr_addr_o return them as zero.
- func_busy_o and mem_ce_o follow rst_n without a register. In every cycle
  in which rst_n is low, the first one included, func_busy_o is high and
  mem_ce_o is low, so the memory port is idle throughout reset. The other
  memory and repair port outputs reach their reset value of 0 at the first
  clock edge of the reset.
- func_busy_o rises at the same clock edge as the first test operation of a
  group reaches the memory port. A command that puts the collar in the group
  in cycle t makes it busy from cycle t+1. It falls in the cycle after the
  first command without the collar in the group, provided repair_done_i is
  high.


Memory types
------------

The type table holds 16 entries. Software can rewrite it over APB, so one
build can serve many geometries, but every collar is built with its own
memory's geometry and the two must agree.

============ ======================================= ===========
Field        Meaning                                 Legal
============ ======================================= ===========
addr_bits    log2 of words (a power of 2)            8 to 13
width        Data bits                               8 to 144
col_bits     log2 of the column mux (4, 8 or 16)     2 to 4
latency      Read latency in cycles                  1 to 3
spare_rows   Spare rows, Rs                          0 to 4
spare_cols   Spare columns, Cs                       0 to 2
col_high     Column-select bits above the row bits   0 or 1
row_seg_bits log2 of row segments per spare row (S)  0 to 2
row_key      XOR key on the row bits                 any
weight       Power weight                            0 to 255
============ ======================================= ===========

The row bits are rb = addr_bits - col_bits, so a type has 2^rb rows (16 to
2,048). An entry outside the legal ranges is invalid, and so is an entry
with row segments unless S <= M/4 and Rs is a multiple of S. Only the low
rb bits of row_key are used. An entry with row_seg_bits zero has no row
segments and behaves as in a build without the field.

Two registers hold an entry. Bits not listed read zero and ignore writes.

========== ========= ============
Register   Bits      Field
========== ========= ============
TYPE_GEOM  [3:0]     addr_bits
TYPE_GEOM  [11:4]    width
TYPE_GEOM  [14:12]   col_bits
TYPE_GEOM  [17:16]   latency
TYPE_GEOM  [22:20]   spare_rows
TYPE_GEOM  [25:24]   spare_cols
TYPE_GEOM  [27:26]   row_seg_bits
TYPE_GEOM  [28]      col_high
TYPE_AUX   [10:0]    row_key
TYPE_AUX   [23:16]   weight
========== ========= ============

The packed form (tj_pkg::type_entry_t, 44 bits, used by TYPE_RESET) is, from
bit 0: addr_bits [3:0], width [11:4], col_bits [14:12], latency [16:15],
spare_rows [19:17], spare_cols [21:20], col_high [22], row_key [33:23],
weight [41:34] and row_seg_bits [43:42].


Addresses and the physical walk
-------------------------------

A port address a has addr_bits bits. With col_high = 0 it is {port_row, col},
and with col_high = 1 it is {col, port_row}, where col has col_bits bits and
port_row has rb bits. The repair port, the analyzer, the chain and fuse
records use the word's line (see `Row segments`_), which is port_row for a
type without row segments.

The memory stores cells physically. Physical row = port_row XOR (row_key
masked to rb bits), and physical column = col. Faults are injected at
physical cells.

The march engine walks physical counters (row, col) with row in 0 to R-1 and
col in 0 to M-1, where M = 2^col_bits. Normally R = 2^rb and port_row = row
XOR key. In a spare-row pass R = Rs/S and port_row = row, so the key is
bypassed and the pass reaches port rows 0 to Rs/S-1, whose lines 0 to Rs-1
the spare row elements replace in that mode.

Row segments
------------

A type can split each of its spare rows into S = 2^row_seg_bits row
segments, and each row segment is a repair element of its own. Row segment
j of a port row holds the M/S column positions whose col field has j in its
top row_seg_bits bits, every bit of each. A word therefore lies in exactly
one line, {port_row, j} = port_row x S + j, which has rb + row_seg_bits
bits, at most 11. For S = 1 the line is port_row.

Rs counts elements. Element i is slot i mod S of physical spare row i / S,
and slot k holds column positions k x M/S to (k+1) x M/S - 1 of that spare
row. When element i replaces line {r, j}, column position j x M/S + t of
port row r is supplied by position (i mod S) x M/S + t of physical spare
row i / S. A defect along part of a row thus costs one element, and the
other elements of that spare row stay usable on other lines. A memory whose
bits are interleaved across column positions gains from row segments only
for defects that follow column positions. With S = 2 a
type has Rs/2 physical spare rows and Rs elements, with S = 4 one physical
spare row and four elements.

Wherever this specification names a spare row's address, its enable or its
index on the repair port, in the repair state, the chain, the analyzer,
verify and fuse records, it means the element's line, enable and index. A
fault that shows only when an element is used away from its own slot is a
spare that fails only in use, so verify and retry handle it.


March program
-------------

The program is shared by every cluster. It has 32 elements (ELEM), eight
backgrounds (BG_TILE, BG_FLAGS) and three section ranges (SEC_SPARE,
SEC_ARRAY, SEC_VERIFY).

Elements
~~~~~~~~

An element is a march element or a pause element, selected by bit 31.

======== ======== ==========================================================
Kind     Bits     Field
======== ======== ==========================================================
both     [31]     pause (1 = pause element)
pause    [23:0]   Cycle count, 1 or more
march    [0]      down (1 = descending addresses)
march    [1]      fast_col (0 = fast-row order, 1 = fast-column order)
march    [4:2]    Background index
march    [7:5]    Operation count, 1 to 6
march    [19:8]   Operations, operation i in [9+2i:8+2i]
march    [30:20]  Must be zero
======== ======== ==========================================================

Each operation is one of four codes. The tile is the background tile after the
odd-row and odd-column inversion for the address.

====== ====== =====================================
Code   Name   Action
====== ====== =====================================
0      R0     Read, expect the tile
1      R1     Read, expect the inverted tile
2      W0     Write the tile
3      W1     Write the inverted tile
====== ====== =====================================

Backgrounds
~~~~~~~~~~~

BG_TILE[k] is a 32-bit tile. BG_FLAGS[k] bit 0 inverts the tile on odd rows
and bit 1 inverts it on odd columns. At physical counters (row, col) the tile
is BG_TILE XOR 32 copies of ((flag0 AND row[0]) XOR (flag1 AND col[0])). Bit
b of a word takes tile bit (b mod 32). Note that the inversion follows the
physical counters, not the port address.

Sections
~~~~~~~~

SEC_SPARE, SEC_ARRAY and SEC_VERIFY each hold first in [4:0] and last in
[12:8]. A section runs elements first to last in index order, and first must
not be above last.

A program used by a run is valid when every selected section has first <=
last and every element in it is valid. A march element is valid with an
operation count of 1 to 6 and bits [30:20] zero, and a pause element is valid
with a count of at least 1. Bits [30:24] of a pause element are not checked
and have no effect.

Operation sequence
~~~~~~~~~~~~~~~~~~

Within a section the command bus carries exactly this sequence, one operation
per cycle:

1. Elements run in index order from first to last.
2. A march element visits addresses in this order. Up with fast_col = 0 is
   for col in 0..M-1, for row in 0..R-1. Up with fast_col = 1 is for row in
   0..R-1, for col in 0..M-1. Down is the exact reverse of the matching up
   sequence.
3. At every address the element's operations are issued in listed order, one
   per cycle.
4. A pause element of count n leaves exactly n cycles with no operation.
5. There is no idle cycle between operations, inside an element or across an
   element boundary, other than pause cycles.

Reads carry op_compare = 1 and writes op_compare = 0. The number of cycles
before the first operation of a section, and between sections and phases, is
not specified. A test aligns on the first operation of each section.

A read of the address written in the previous cycle is legal and returns the
new data, so the engine has no hazard logic. The testbench checks this at read
latency 3 across an element boundary.


Command bus
-----------

Each cluster drives one command bus (tj_pkg::cmd_t, 100 bits) to all of its
collars. It carries at most one test operation per cycle, the group, and at
most one management command per cycle.

============ ========= ====================================================
Field        Bits      Meaning
============ ========= ====================================================
op_valid     [99]      Test operation present
op_write     [98]      1 = write, 0 = read
op_compare   [97]      Compare the read data
op_addr      [96:84]   Port address
op_tile      [83:52]   Data tile, already inverted for this address
lane_valid   [51:48]   Lane k in use
lane_mem     [47:28]   Memory index of lane k at [28+5k +: 5]
rmode        [27:25]   Repair-port mode
mg_op        [24:21]   Management command (0 = none)
mg_all       [20]      Address every collar of the cluster
mg_mem       [19:15]   Addressed collar when mg_all = 0
mg_col       [14]      MG_WRITE: 1 = spare column, 0 = spare row
mg_spare     [13:12]   MG_WRITE: spare index
mg_en        [11]      MG_WRITE: enable
mg_addr      [10:0]    MG_WRITE: row address, or bit index in [7:0]
============ ========= ====================================================

Groups
~~~~~~

A collar is in the group in a cycle when lane_valid[k] is set and lane_mem[k]
equals its mem_index_i for some k. A collar acts on a test operation only while
it is in the group, so up to four memories of one type run from one stream.

In the group, the collar drives its memory port from the command bus (idle
when op_valid = 0), holds func_busy_o high and drives its repair port as
rmode says. Outside a group the repair port drives the active repair register
and the memory port belongs to the functional side, which is gated by
func_busy_o.

================= ===== ====================================================
rmode             Code  Spares enabled on the repair port
================= ===== ====================================================
RMODE_OFF         0     None
RMODE_ROW_MAP     1     Spare row element i at line i, for every i < Rs
RMODE_COL_MAP     2     Spare column j at bit j, for every j < Cs
RMODE_COMMITTED   3     Enabled spares whose committed flag is set
RMODE_ACTIVE      4     Every enabled spare
(unused)          5-7   None, as RMODE_OFF
================= ===== ====================================================

Timing and compare
~~~~~~~~~~~~~~~~~~

A test operation on cmd_i in cycle t is on the memory port in cycle t+1,
with mem_ce_o = 1, mem_we_o = op_write, mem_addr_o = op_addr and, for a
write, op_tile replicated across the word (bit b takes tile bit b mod 32). For
a compared read the collar compares the read data with the tile of cycle t
replicated across the word. The failing-bit vector is (read data XOR expected)
masked to bits below WIDTH, and in RMODE_COL_MAP further masked to bits below
Cs. A compared read with a nonzero vector puts a failing word on resp_o in
cycle t + 2 + LATENCY, and resp_o carries fail = 1 in no other cycle. A reset
drops the compared reads still in the collar, so after a reset no failing word
comes before that of a read presented after it, whatever the memory port
holds.

The cluster selects the four lane responses and registers them before the
analyzers. A failing word therefore reaches its analyzer in cycle
t + 3 + LATENCY. Nothing between collar and analyzer can stall.

Response bus
~~~~~~~~~~~~

Each collar returns tj_pkg::resp_t (159 bits) from a flop.

======== ========== =========================================================
Field    Bits       Meaning
======== ========== =========================================================
fail     [158]      Failing word
state    [157]      Repair state read (MG_READ)
addr     [156:144]  Port address of the failing word
vec      [143:0]    Failing-bit vector (bits at or above WIDTH zero), or the
                    72-bit repair state in [71:0] when state = 1
======== ========== =========================================================

In a cycle with neither fail nor state set, addr and vec carry no
information. The cluster never issues MG_READ while failing words can still
arrive from that collar. If the two ever met, the compared read would win,
whether it failed or not, and the state response would be lost.


Management commands
-------------------

A management command goes to the collar named by mg_mem, or to every collar of
the cluster when mg_all is set. One can be issued per cycle.

================ ===== ======================================================
Command          Code  Effect
================ ===== ======================================================
MG_NONE          0     None
MG_READ          1     resp_o carries state = 1 and the repair state in
                       vec[71:0] in cycle t+2
MG_WRITE         2     Spare mg_spare (column if mg_col, else row) gets enable
                       mg_en and address mg_addr. Its committed flag clears.
                       With mg_en = 0 the address is still stored.
MG_CAPTURE_ALL   3     Shadow register gets the segment of the whole active
                       register
MG_CAPTURE_NEW   4     Shadow register gets the segment of the active
                       register with committed spares written as zero
MG_UPDATE        5     Active register gets the shadow register, and each
                       spare's committed flag gets its enable
MG_COMMIT        6     Committed flag set on every enabled spare
MG_CLEAR_NEW     7     Every uncommitted spare gets enable 0 and address 0
MG_CLEAR_SHADOW  8     Shadow register cleared, pad bit included. The active
                       register and the committed flags are kept.
================ ===== ======================================================

A command on cmd_i in cycle t takes effect at the end of cycle t+1. A
management command or test operation presented in cycle t+1 or later sees
the new state. A test operation presented in the same cycle t still runs
with the old repair state. MG_READ samples the state of cycle t+1, so it
sees every command presented up to cycle t-1.


Memory model contract
---------------------

The memory is a testbench model. The collar expects this behavior from it.

- Plain port: ce, we, addr, wdata and rdata. A write takes place at the clock
  edge. A read issued in cycle t (ce = 1, we = 0) gives rdata during cycle
  t + latency. A read of the address written in the previous cycle returns
  the new data.
- Repair port: rr_en[3:0], rr_addr[3:0][10:0] (element lines), rc_en[1:0]
  and rc_bit[1:0][7:0]. It is sampled with each access.
- Faults: stuck-at cells in the main array, the spare rows and the spare
  columns, row, column and cluster patterns, and faults that appear only
  while a spare is mapped to a given line or bit.

The model lays out a physical row as its column positions side by side,
with the bits of each position together, so a row segment is a contiguous
part of the physical row. Each access supplies cell (port_row, col, bit b)
from exactly one place:

1. If an enabled spare column has bit index b, the highest-index such column
   supplies it. Spare column j holds one cell per physical row and column
   position.
2. Otherwise, if an enabled spare row element has the word's line, the
   highest-index such element supplies it, from the position of its
   physical spare row that `Row segments`_ gives. A physical spare row holds
   one cell per column position and bit.
3. Otherwise the main array cell (physical row, col, b) supplies it.

The highest index wins so that a new spare can take over from a committed
spare that has gone bad. Note that a spare column wins over a spare row on a
cell they share.


Repair state
------------

Each collar holds three pieces of repair state.

- Active register. It drives the repair port in mission mode and in
  RMODE_ACTIVE.
- Shadow register. It is the collar's segment of the cluster repair chain.
- Committed flags, one per spare. A committed spare is one that came from the
  chain (boot or APB load) or was committed after a fuse pass.

The state as read by MG_READ (tj_pkg::repair_state_t, 72 bits) is laid out as
follows. Spares at or above Rs or Cs read zero.

================ ================== ==========================================
Field            Bits               Meaning
================ ================== ==========================================
row_addr[i]      [11i+10:11i]       Line of spare row element i
row_en           [47:44]            Spare row enables
col_bit[j]       [48+8j+7:48+8j]    Bit index of spare column j
col_en           [65:64]            Spare column enables
row_committed    [69:66]            Committed flags of the spare rows
col_committed    [71:70]            Committed flags of the spare columns
================ ================== ==========================================

A spare counts as committed only while both its enable and its committed
flag are set.

The committed flags change as follows:

- MG_UPDATE sets the flag of every spare it enables and clears the others.
  The chain update of a boot or an APB load is an MG_UPDATE to every collar.
- MG_COMMIT sets the flag of every enabled spare. The fuse controller issues
  it after a pass is programmed.
- MG_WRITE clears the flag of the spare it writes. Analyzer repairs are
  written this way, so they are new spares until committed.
- MG_CLEAR_NEW leaves committed spares alone.

A clk reset clears the active and shadow registers and every committed flag.


Repair chain
------------

Segments
~~~~~~~~

A memory's segment has L = Rs*(1+rb+row_seg_bits) + Cs*9 bits, at most 66.
Bit 0 leaves the collar first. From bit 0 the segment holds, for each spare
row element i in turn, its enable and then its line bits LSB first, and then, for each spare
column j, its enable and its 8 bit-index bits LSB first.

A type with no spares has a one-bit pad segment (L = 1). The pad flop
shifts like any segment bit and captures 0, and MG_UPDATE ignores it, so it
holds no repair. Every collar's chain_so_o is therefore a flop, and no
combinational path runs through a row of collars without spares. The type
table gives such a type a segment length of 1 as well.

When chain_en_i is high the collar shifts its shadow register one place
toward bit 0, taking chain_si_i into bit L-1, and chain_so_o is the flop
holding bit 0.

When a capture or a shadow clear and a shift fall in the same cycle, the
capture or clear wins and the shift is lost. MG_UPDATE loads the shadow as
it was before a shift in the same cycle. For a capture, clear or update on
cmd_i in cycle t, chain_en_i must therefore be low in cycle t+1, and the
first shift after it can come in cycle t+2. The cluster keeps chain_en_o
low from the cycle before a capture, clear, update or commit reaches cmd_o
until that command has taken effect, because it takes no shift while a
chain command is being carried out.

Chain order
~~~~~~~~~~~

The chain of a cluster runs from the cluster's chain_si_o into collar 0,
through every collar and back out of collar N_MEMS-1 into chain_so_i. Slot s is collar N_MEMS-1-s, the memory s
places from the far end. The cluster length is the sum of its segments, at
most 2,112 bits. The stream that leaves the chain is slot 0 first, each
segment bit 0 first. A data stream shifted in is in the same order, so its
first bit ends in slot 0, bit 0.

Marker and update
~~~~~~~~~~~~~~~~~

Every OPEN first sends MG_CLEAR_SHADOW to every collar, so the chain holds
only zeros, pad bits included. A load then shifts the 16-bit marker 0xC3A5
in first, LSB first, and then the L data bits, where L is the length carried
by the OPEN. The hub schedules these shifts. The cluster counts the shifts
made since the OPEN was answered and checks the bits that left the chain.

Every load is checked on LCH_UPDATE. The cluster sends MG_UPDATE to every
collar, and answers with marker_ok = 1, only if

- exactly L+16 shifts were made, no two of them in consecutive cycles,
- out-stream bits 0 to L-1 were all zero, and
- out-stream bits L to L+15 were the marker.

Otherwise no collar updates, and the hub sets the cluster's chain error.

LCH_OPEN, LCH_OPEN_ALL and LCH_OPEN_NEW run a length check inside the
cluster. After the clear the cluster shifts its own chain L+16 times,
exactly every other cycle, the marker first and then zeros, and checks the
out-stream by the three rules above. These shifts do not go upstream. The
OPEN is answered with marker_ok set to the result of the length check, and
the chain opens whatever the result. The UPDATE passes only if the length
check passed too. After LCH_OPEN the chain holds the zeros of the check, so
the UPDATE applies all three rules. LCH_OPEN_ALL and LCH_OPEN_NEW capture
with MG_CAPTURE_ALL or MG_CAPTURE_NEW after the check, so the captured bits
can still be read. Out-stream bits 0 to L-1 of the hub's shifts are then the
captured contents, and the UPDATE checks only the count, the spacing and the
marker.

LCH_OPEN_PACED runs no length check. Its UPDATE adds a fourth rule: from
the first shift to shift L+16 every shift came exactly two cycles after the
one before. A longer pause anywhere in the load fails it. The link carries
shifts at a fixed latency, so the spacing the hub sends is the spacing the
cluster sees.

The check gives this guarantee. Take a chain whose faults stay the same
from the OPEN to the UPDATE. If its length differs from L by any number of
bits, or one of its bits or chain wires is stuck at 0 or at 1, or one
collar's chain_en_i is stuck at 0 or at 1, then the length check of an
OPEN, OPEN_ALL or OPEN_NEW fails, and an UPDATE is answered with
marker_ok = 0 after every kind of OPEN, whatever the chain held before,
whatever data follows the marker and however the hub's shifts are spaced.
This holds on every path that loads a chain: the APB chain access, both
fuse read-outs and the boot load. The reasons are these:

- A chain shorter than L delivers the marker's bit 0, a 1, as an
  out-stream bit below L.
- A chain longer than L delivers a cleared 0 as out-stream bit L, where
  the marker has a 1.
- A bit stuck at 0 removes every 1 of the marker.
- A bit stuck at 1 makes every out-stream bit from some point on a 1. If
  that point is below L, a bit below L reads 1. Otherwise the 16 bits from
  L start with a 0 or are all ones, and the marker is neither.
- A collar whose chain_en_i is stuck at 0 never shifts. Its bit 0 keeps the
  cleared 0, so it removes every 1 of the marker like a bit stuck at 0.
- A collar whose chain_en_i is stuck at 1 shifts in every cycle. With a
  shift exactly every other cycle it holds each bit for at most half as
  many shifts as its length, so the chain is shorter than L and the
  marker's bit 0 leaves below L. In the first collar, whose input is 0 in
  the idle cycles, a segment of odd length loses every bit it takes, and
  the marker never leaves. A length check and a paced load shift exactly
  every other cycle, so they fail.

The last reason needs the exact spacing. In a longer pause a collar whose
chain_en_i is stuck at 1 goes on shifting and fills with copies of the bit
at its input, so marker bits inside it can be lost, and data that holds the
marker behind zeros could then pass the three stream rules. This is why
every OPEN but LCH_OPEN_PACED runs the length check, and why LCH_OPEN_PACED
fails on any pause.

After LCH_OPEN_PACED the guarantee needs the stream to start with the
marker. The loader shifts it first, and the cluster does not check what it
is sent.

The cluster acts on the link chain commands as follows.

============== =============================================================
Command        Action in the cluster
============== =============================================================
LCH_OPEN_ALL   MG_CLEAR_SHADOW, length check, MG_CAPTURE_ALL, shift count
               restarts at 0
LCH_OPEN_NEW   MG_CLEAR_SHADOW, length check, MG_CAPTURE_NEW, shift count
               restarts at 0
LCH_OPEN       MG_CLEAR_SHADOW, length check, shift count restarts at 0, no
               capture
LCH_OPEN_PACED MG_CLEAR_SHADOW, shift count restarts at 0, no capture, the
               load's shifts must come exactly two cycles apart
LCH_UPDATE     Out-stream check, then MG_UPDATE if it passed, chain closed
LCH_CLOSE      Chain closed, no collar touched
LCH_COMMIT     MG_COMMIT to every collar, open chain left as it is
============== =============================================================

An OPEN while a chain is open starts a new load. UPDATE or CLOSE with no
chain open is answered with refused = 1.

APB chain access
~~~~~~~~~~~~~~~~

Software reaches one cluster's chain at a time through CHAIN_CTRL and
CHAIN_DATA. Chips without fuses load their repairs from boot flash this way.

==== =========== ==========================================================
Code Command     Action
==== =========== ==========================================================
0    OPEN_ALL    LCH_OPEN_ALL to the cluster (clear, length check and
                 MG_CAPTURE_ALL), then shift the marker in
1    OPEN_NEW    LCH_OPEN_NEW to the cluster (clear, length check and
                 MG_CAPTURE_NEW), then shift the marker in
2    OPEN        LCH_OPEN to the cluster (clear and length check, no
                 capture), then shift the marker in
3    SHIFT       Shift up to 32 data bits (issued by a CHAIN_DATA write,
                 see below for a CHAIN_CTRL write of this code)
4    UPDATE      Shift the remaining data bits as zero, check the
                 out-stream, then MG_UPDATE every collar of the cluster
5    CLOSE       Abandon without update
==== =========== ==========================================================

A chain access runs as follows:

1. Write CHAIN_CTRL with an OPEN command and the cluster in [12:8].
2. Write CHAIN_DATA once per 32 data bits. The k-th write (from 0) shifts
   min(32, L - 32k) bits of the write data in, LSB first.
3. After the k-th write, a read of CHAIN_DATA gives out-stream bits
   [32k +: 32]. The 16 bits pushed out by the marker are held, so software
   sees the captured contents from bit 0 after OPEN_ALL or OPEN_NEW. After
   OPEN the chain holds the zeros of the length check, so these bits read
   zero.
4. Write CHAIN_CTRL with UPDATE, or with CLOSE to leave the collars as they
   were.

CHAIN_CTRL.length is the cluster length computed from the type table.
After any OPEN command, CHAIN_CTRL.error is set when the cluster's length
check failed. The chain is open all the same, so the captured bits can be
read, but its UPDATE will fail. After UPDATE, CHAIN_CTRL.error is set
when the out-stream check failed. In both cases ERROR records ERR_CHAIN
(see `Marker and update`_). The cluster selected by the last CHAIN_CTRL
write stays selected for CHAIN_DATA and for CHAIN_CTRL reads.

Every command is one APB transfer. A CHAIN_CTRL or CHAIN_DATA write completes
only when the chain controller has finished the command. The controller is
busy only while such a write waits, and the registers serve one access at a
time, so CHAIN_CTRL.busy reads 0 in every read and software never polls it.
The controller spaces its shifts as `Chain stream`_ requires, and the time
between two writes is free. Codes 6 and 7 and an
absent cluster are refused (see `PSLVERR`_).

The chain controller adds these rules:

- An OPEN command restarts the sum of the segment lengths from the type
  table, one memory per cycle, so a table write made just before it is
  always seen.
- The marker shift starts only after the OPEN is answered, so after the
  clear, and the capture if any, have reached the shadow registers (see
  `Segments`_).
- In step 3, an out-stream bit that has not left the chain by the end of
  the write reads as zero. Out-stream bits L and above are marker bits, so
  when L mod 32 is 1 to 15 the top 16 - (L mod 32) bits of the last read are
  zero. A CHAIN_DATA write after all L data bits are in shifts nothing and
  follows the same rule.
- A CHAIN_CTRL write of code 3 selects the cluster in [12:8] and acts as a
  CHAIN_DATA write of zero to it. With that cluster's load open it shifts
  min(32, L - 32k) zero bits and counts as the k-th write, and a read of
  CHAIN_DATA then follows step 3. With no load open it shifts nothing, and
  CHAIN_DATA reads zero, as after a CHAIN_DATA write with no load open.
- The CHAIN_DATA value of a cluster is kept until the next CHAIN_DATA write
  to that cluster, and it is zero after reset.
- A CHAIN_DATA write while no chain is open shifts nothing, completes
  without PSLVERR and sets CHAIN_DATA to zero.
- UPDATE while no chain is open shifts nothing and sets CHAIN_CTRL.error, so
  ERROR records ERR_CHAIN.
- CHAIN_CTRL.error is cleared when the next OPEN command of that cluster
  starts. CLOSE leaves it as it is.
- A CLOSE whose LCH_CLOSE is answered as refused still completes without
  PSLVERR and closes the load. When that answer is an UP_CHAIN for another
  command, the port also records ERR_LINK and sets the cluster's fault bit
  (see `Link status`_).
- UPDATE closes the chain whether or not its check passed. It keeps
  the chain controller busy, and its APB write waiting, until every collar
  of the cluster has applied MG_UPDATE.
- A link restart (a cluster reset or the answer time-out) closes an open
  load without update and leaves CHAIN_CTRL.error as it was. CHAIN_CTRL.open
  reads 0 afterwards, and a later UPDATE finds no chain open. A chain write
  refused at once because the link is not ready does not change error
  either.
- A chain write whose link is lost while it waits ends with PSLVERR and
  ERR_LINK, and ERROR never records ERR_CHAIN for it. If it is an OPEN or
  UPDATE whose link command the link port took in a cycle before the loss,
  the port answers that command as refused, so CHAIN_CTRL.error reads 1.
  Otherwise error keeps its value. For an OPEN that is 0 before its command
  was taken and the result of its length check during its marker shifts.
- The controller sends no link command in a cycle in which the link is not
  ready. When the link goes down in the cycle before a command would leave
  (the UPDATE after the last fill shift, or an OPEN after its length sum),
  the command is not sent, and the write ends with PSLVERR and ERR_LINK and
  with error as the rule above gives for a command the port has not taken.
- The loader and the fuse controller have chain ports of their own, and the
  chain controller stays idle during a boot or a pass. CHAIN_CTRL then reads
  busy and open as 0, error as the last APB or REGACC chain command left it
  (0 during the boot that follows a reset), and length as computed from the
  type table. CHAIN_DATA reads its kept value. Neither shows the outcome of
  the loader's or the pass's own chain commands, which BOOT_CHAIN_ERR,
  FUSE_STATUS and LINK_STATUS report.
- A read sampled in the first N_MEMS + 1 cycles after reset gets
  CHAIN_CTRL.length 0, because the first sum is not ready yet.
- An OPEN command while a chain is open starts a new load.
- An OPEN that the cluster refuses because a group runs there (see
  `Cluster rules`_) opens no load. Its write completes without PSLVERR, and
  CHAIN_CTRL.open reads 0 and CHAIN_CTRL.error reads 1 after it, and ERROR
  records ERR_CHAIN, as for a failed length check. A CHAIN_DATA
  write then shifts nothing, and START is not refused for it. Outside a run
  this happens only after a link fault, such as a DN_LAUNCH that the hub never
  sent.


Analyzer
--------

The analyzer is fixed exactly, because a test compares its repairs with the
model's. Each cluster has four analyzers (tj_bira), one per lane, and each
takes one failing word (line r, failing-bit vector F) per cycle with no
backpressure. For a type with row segments, the rows and spare rows of this
section are the lines and elements of `Row segments`_, and nothing else
changes. The fault classes (single, sparse, must-repair), the rule that
a fail already covered by a chosen spare is skipped, and the parallel
sub-analyzers with one ordering of row and column spares each follow the
survey *Built-in Repair Analysis* (section 1, RA, and section 3, Previous
Works, on CRESTA).

Spares and budgets
~~~~~~~~~~~~~~~~~~

At load the analyzer takes the memory's repair state and the good flags from
the spare test.

- Spare row i < Rs is committed when its enable and committed flag are set.
  FR is the set of rows i < Rs that are not committed and are good. The row
  budget is the size of FR.
- The same rules with the column good flags give FC and the column budget.
- Committed spares take no budget and no string position, and the spare
  test never judges them.

Sub-analyzers
~~~~~~~~~~~~~

There is one sub-analyzer per ordering string of the build's maximum spares,
four R and two C, which gives 15. A string is read as a 6-bit number with C
as 1 and the first decision as the most significant bit, and the strings are
numbered in ascending order of that number. Number 0 is RRRRCC and number 14
is CCRRRR. The strings do not depend on the type, because the budgets limit
what a sub-analyzer may take. A build with smaller maximums derives its
string set the same way (two rows and one column give three strings).

Each sub-analyzer holds four row slots (valid, address, and a replacement flag
with the committed index it replaces), two column slots (valid, bit, and a
replacement flag), a string position p and a failed flag.

Per failing word
~~~~~~~~~~~~~~~~

Every sub-analyzer that has not failed handles the word (r, F) in these steps.

1. Committed columns. Bit b of F is supplied by a committed column if one or
   more committed columns hold b, the highest-index one supplying it.

   - If a bit of F is supplied by committed column 1, the sub-analyzer fails.
   - If a bit b of F is supplied by committed column 0, it is covered when a
     replacement column slot holds b. Otherwise a replacement column at b is
     allocated if spare column 1 is in FC and the column budget is not used
     up, and the sub-analyzer fails if not. This step is forced and p does
     not move.

   Fn is F without the bits supplied by committed columns.
2. If r is in an allocated row slot, Fn is covered.
3. U is Fn without the bits of the allocated column slots. If U is empty the
   word is covered.
4. Let k be the number of bits in U and cr the column budget that remains.
5. If r is the address of an enabled committed row, let i be the index of
   the highest such row. The row option is a replacement row for i. It is
   allowed when the row budget remains and the replacement rows would still
   have an assignment. That holds when, for every t, the number of
   replacement rows whose committed index is t or more does not exceed the
   number of FR indices above t.

   - If k > cr the word is must-repair. The row option is taken, or the
     sub-analyzer fails, and p does not move.
   - Otherwise string[p] decides. R takes the row option or fails. C
     allocates the bits of U as columns. In both cases p advances.
6. Otherwise, if k > cr, the word is must-repair. Row r is allocated if the
   row budget remains, and the sub-analyzer fails if not. p does not move.
7. Otherwise string[p] decides. R allocates row r if the row budget remains
   and fails if not. C allocates the bits of U as columns, the lowest bit
   index into the lowest free slot. p advances.

A type with no spares is therefore unrepairable on its first failing word.
When every sub-analyzer has failed the analyzer reports all_failed.

Result
~~~~~~

After the last word of the array phase, the memory is repairable if any
sub-analyzer survives. The winner is the survivor with the fewest new spares,
counting rows, columns and replacements, and the lowest number among equals.
Its spares go to physical spares as follows:

- Replacement rows first, in descending order of the committed index they
  replace, each to the lowest FR index above that committed index.
- Then normal rows in allocation order to the remaining FR indices in
  ascending order.
- A replacement column takes spare column 1.
- Normal columns in allocation order go to the remaining FC indices in
  ascending order.

The result holds the new spares only, with committed flags zero. Its timing
inside the cluster is given in `Analyzer lane`_.

Verify classification
~~~~~~~~~~~~~~~~~~~~~

In the verify phase the analyzer is loaded with the active repair and only
classifies. For each failing bit b of a word at line r:

- If an enabled spare column holds b, the highest-index such column is a
  suspect.
- Otherwise, if an enabled spare row element holds line r, the
  highest-index such element is a suspect.
- Otherwise the bit is uncovered.

The exhaustive solver of the testbench decides repairability from the
definition, independently of these steps. A memory is repairable exactly when
its good, uncommitted spares can be enabled so that every failing cell is
supplied by a new spare under the rules of `Memory model contract`_, with the
committed spares in place.


Group flow
----------

A group is up to four memories of one type in one cluster. The cluster's
group sequencer runs the phases selected in CTRL.

1. SPARE. If Rs > 0, the spare section runs with row_map set and rmode
   RMODE_ROW_MAP over port rows 0 to Rs/S-1, and a fail on line i marks
   spare row element i bad, so one bad cell costs one element. If Cs > 0,
   the spare section runs again over every row with rmode RMODE_COL_MAP, and
   a fail on bit j marks spare column j bad. Only uncommitted spares are
   marked. The bad flags start clear at launch. Testing the spares before
   the array and leaving bad ones out follows *Global block level redundancy
   scheme for repair of clustered fault cells* (section 3, Proposed Method).
2. State read (with SPARE or ARRAY). At group start, before the spare test,
   MG_READ of each lane memory. The state it returns tells the spare test
   which spares are committed and is loaded into the analyzer at the start
   of ARRAY. The reads are management commands only and add nothing to the
   operations on the memory port.
3. ARRAY. The array section runs with rmode RMODE_COMMITTED, so old defects
   under committed spares are hidden and a defect inside a committed spare
   shows at the address it repairs. Failing words go to the lane's analyzer,
   and to the log when DIAG is set. When the analyzer of every lane has
   failed and DIAG is clear, the array section ends early. If the failing
   word that makes the last lane fail is on resp_o in cycle t, test
   operations continue on cmd_o through cycle t+4 and none appears from
   cycle t+5 on.
4. REPAIR (with ARRAY). Lane by lane, every lane of the group gets
   MG_CLEAR_NEW, followed by MG_WRITE of each new spare when the lane is
   repairable.
5. VERIFY. MG_READ of each lane, analyzer load for classification, then the
   verify section with rmode RMODE_ACTIVE and every bit compared. Verify is
   skipped only when every lane of the group is UNREPAIRABLE.
6. Retry (ARRAY, REPAIR and VERIFY all selected). A lane whose verify failed
   with no uncovered bit and only uncommitted suspects gets its suspects
   marked bad and MG_CLEAR_NEW, and phases 2 to 5 run again with only the
   retrying lanes in the group. Each round marks at least one more spare bad,
   so a lane gets at most Rs + Cs rounds. A lane out of rounds is
   VERIFY_FAIL.
7. End. Every lane whose verdict is UNREPAIRABLE or VERIFY_FAIL gets
   MG_CLEAR_NEW, and so does every lane of an aborted group. Failed or
   unfinished new spares are therefore never captured for fuses or
   committed. Other lanes keep their new spares, so a VERIFY-only re-test
   that passes keeps the soft repair of the earlier run.

The group's result records are written one cycle before the sequencer
finishes, so every record is final before UP_DONE leaves. The sequencer drops
the group from lane_valid in the cycle after it finishes, and cmd_o shows this
one cycle later.

Verdicts
~~~~~~~~

===== ============== ===========================================================
Code  Verdict        Meaning
===== ============== ===========================================================
0     NOT_TESTED     Not enabled, or no run since reset or START
1     PASS           No fail in the array test or verify, whichever ran.
                     A run with SPARE only, or with no phase, gives PASS.
2     REPAIRED       Array fails, soft repair written, verify passed or not
                     selected
3     UNREPAIRABLE   Array fails that the good spares cannot cover
4     VERIFY_FAIL    Verify failed and no retry round followed (an
                     uncovered bit, a committed suspect, no rounds left, or
                     no repair written in this run)
5     SKIPPED        Weight alone above the budget, never launched
6     ABORTED        Stopped by ABORT, or enabled but not launched before it
7     REPAIRABLE     Array fails that can be repaired, REPAIR not selected,
                     verify passed or not selected
===== ============== ===========================================================

A fail in the spare test only marks spares bad and does not change the
verdict by itself. A run with ARRAY and VERIFY but without REPAIR writes no
repair, and its verify runs against the active repair the memory already
holds. A lane with repairable array fails then gets VERIFY_FAIL if verify
fails and REPAIRABLE if it passes. An UNREPAIRABLE lane keeps its verdict
whatever verify finds.

Result record
~~~~~~~~~~~~~

RESULT[c][m] holds tj_pkg::mem_result_t in bits [17:0]. Bits [31:18] read
zero.

=========== ======== =====================================================
Field       Bits     Meaning
=========== ======== =====================================================
verdict     [2:0]    Verdict code
retries     [5:3]    Retry rounds run
new_rows    [9:6]    New spare rows of the analyzer's repair, bit i is spare
                     row i
new_cols    [11:10]  New spare columns of the analyzer's repair, bit j is
                     spare column j
bad_rows    [15:12]  Uncommitted spare rows marked bad (spare test or retry),
                     bit i is spare row i
bad_cols    [17:16]  Uncommitted spare columns marked bad, bit j is spare
                     column j
=========== ======== =====================================================

new_rows and new_cols are set only for REPAIRED and REPAIRABLE, and read
zero for every other verdict. For REPAIRABLE they show the repair that was
found but not written. A memory that gets ABORTED in a running group keeps
the retry count and bad-spare masks it had reached. A memory marked SKIPPED,
or ABORTED without being launched, has every field but the verdict zero.


Cluster internals
-----------------

The interfaces of the march engine and the analyzer lanes inside the cluster
are fixed here as well, for the analyzer's unit testbench and the checkers
of both units.

March engine
~~~~~~~~~~~~

tj_march runs one section per start, on the tj_march_if interface.

- A start is taken only while busy is low. For a start in cycle t the first
  operation of the section is on the engine's outputs in cycle t+4, or the
  first idle cycle if the section begins with a pause element. The cluster's
  command flop adds one cycle, so cmd_o carries it in cycle t+5.
- busy is high from cycle t+1 through the cycle of the last operation or
  pause cycle on the outputs. done is high for one cycle, the cycle after
  that, and busy is already low in it. A start in the done cycle is taken.
- An abort in cycle t, while busy, lets the operation already on the outputs
  stand and issues nothing from cycle t+1. done is high in cycle t+1. An
  abort while busy is low is ignored.
- In a cycle without an operation, op_valid, op_write and op_compare are low,
  and op_addr and op_tile keep the values of the last operation.
- hold in cycle t keeps the operation that would be on the outputs in cycle
  t+1 back, and the address and operation counters stand. A pause element
  keeps counting under hold, so a pause always lasts its programmed count.
  The cluster raises hold only in a diagnosis group (see `Diagnosis log`_).

Analyzer lane
~~~~~~~~~~~~~

Each tj_bira serves one lane on the tj_bira_if interface. The lane input is
the cluster's lane register, so a failing word on resp_o in cycle t is on
the lane input in cycle t+1.

- Words are taken only between load and finish. A word in the cycle of load,
  in the cycle of finish or in the cycle before load is dropped, and the
  analyzer's checker flags it.
- all_failed, suspect_rows, suspect_cols and uncovered include a word two
  cycles after it is on the lane input.
- result_valid is high for one cycle, exactly BIRA_RESULT_LAT = 3 cycles
  after finish. repairable and repair are valid from that cycle and hold
  until the next result. repair is zero when repairable is low.
- No load comes in the cycle of finish or in the two cycles after it. A
  load there clears the sub-analyzers while the result is formed, so that
  result is undefined. A load in the cycle of result_valid is taken
  normally, and repairable and repair keep that result. The group
  sequencer never issues a load in that window, and the checkers of the
  analyzer and of the cluster flag one.
- suspect_rows, suspect_cols and uncovered clear on a load with load_verify
  and are kept by a plain load.

Scheduler and power
-------------------

START samples the phases, BUDGET and the ENABLE masks, clears every result to
NOT_TESTED, and makes every enabled memory pending. An idle cluster with
pending memories forms a group from its lowest pending memory and up to three
more pending memories of the same type, in index order, within the launch
policy's weight limit. A memory whose own weight exceeds the budget gets
SKIPPED and is not launched.

Active power is the sum of the weights of the running groups, where a group's
weight is the sum of its members' weights. It is latched at launch and
released when the group is done, so no later table write can change it. A
group launches only when active power plus its weight stays within the
budget, and an assertion checks active power against the budget every cycle.
With DIAG set only one memory runs at a time in the whole system, so failing
words reach the log in march order. The run is done when nothing is pending
and every cluster is idle.

A launch goes to the cluster's link port. A cluster is idle when it has no
group outstanding and either its program copy is current or its link is
down, except in the cycle in which the port takes UP_READY. A cluster whose
copy is still being sent, after a program write or a link start, is not
idle and takes no launch (see `Launch policy`_). On a ready link DN_LAUNCH's
first beat is therefore on link_dn_valid in the second cycle after the
launch (see `Requests and answers`_). The group is done when its UP_DONE
arrives at the port.

POWER counts a group's weight from the cycle after its launch, which is
before DN_LAUNCH leaves the hub. If UP_DONE is on link_up_valid in cycle a,
the weight leaves POWER in cycle a+6 (input flop, message flop, done flag and
two release stages). Both margins only delay launches, so power at the
memories always stays inside the reservation.

A cluster whose link is lost during a run is not waited for. The port
completes an outstanding group at once with every lane ABORTED, and a group
launched while the link is down completes the same way without being sent.
A launch in the cycle the port takes UP_READY counts as one made while the
link is down. The run therefore ends, and the memories of that cluster need
a new run once software has reloaded it (see `Resets`_).

Launch policy
~~~~~~~~~~~~~

The scheduler forms one group at a time for an idle cluster. The POLICY bits
each switch part of the rule off, so the reset value 0 selects the full rule.

========= ============= ======================================================
Bit       Name          Effect when set
========= ============= ======================================================
[0]       FIRST_COME    Same as INDEX_ORDER, NO_SHARE and NO_NEED together
[1]       NO_SHARE      No cap at the cluster's share of the budget (the cap
                        of step 2 is 4)
[2]       NO_NEED       No raise to the size the cluster needs (the raise of
                        step 3 is 1)
[3]       INDEX_ORDER   Lowest index first, after a skip, with no critical or
                        full-group-time order
========= ============= ======================================================

With the full rule a group is formed in these steps, from the estimates of
`Work estimates`_. The cluster is c, its first pending memory has type t
with weight w and group time G(t), and n is the number of c's pending
memories of type t.

1. The scheduler scans every idle cluster with pending memories. A scan
   that starts in cycle s judges every cluster on the state of cycle s:
   whether the cluster is idle with pending memories, POWER, E and the
   DIAG gate below. The first scan of a run starts only once E holds the
   work of every cluster. The scan takes cluster c in cycle s+1+c, and the
   cluster drops out if it is not idle with pending memories in that cycle
   too. A cluster takes part only if w fits in BUDGET minus POWER, or alone
   exceeds BUDGET. If no cluster takes part, the next scan starts in cycle
   s + N_CLUSTERS + 9. Otherwise the launch or skip is in cycle
   s + N_CLUSTERS + 19 (21 cycles after s at 2 clusters, 51 at 32), and
   the next scan starts in the cycle after it. A cluster that becomes idle
   after cycle s is therefore seen by the next scan at the earliest. A
   launch is made only if the chosen cluster is still idle in the cycle
   before it. Otherwise nothing launches, nothing pending or estimated
   changes, and the next scan starts as it would after a launch. A skip
   does not need the cluster to be idle then. Among the clusters that take
   part, the first of these keys on which two clusters differ decides:

   - A cluster whose w exceeds BUDGET. That memory gets SKIPPED and nothing
     launches.
   - A critical cluster, which is one with (R(c) + G(t)) x BUDGET > E.
   - The larger R(c).
   - The lower index.

2. The share cap is the largest k from 2 to 4 with k x w x E <=
   BUDGET x W(c), or 1 if there is none.
3. The size raise is the smallest k from 1 to 4 with
   (ceil(n/k) x G(t) + max(0, R(c) - ceil(n/4) x G(t))) x BUDGET <= E,
   or 4 if there is none. This is the smallest size that still lets the
   cluster finish by the time E fills the budget, with its other types in
   full groups.
4. The group takes the cluster's lowest pending memories of type t. Their
   number is the larger of the cap and the raise, cut to n and to the
   largest k with k x w <= BUDGET - POWER.

Steps 2 to 4 size the group while it is formed after the scan, against the
values of that time. With the launch in cycle l, steps 2 and 3 take E of
cycle l-5 and step 4 takes POWER of cycle l-8.

A skip takes one memory. Each product comparison is made on 16-bit
mantissas, so a comparison within about 2^-14 of equality can go either
way.

With DIAG set a group holds one memory, and a scan launches nothing unless
at its start no group runs and no released power is still pending.

Work estimates
~~~~~~~~~~~~~~

At START the scheduler estimates a group time G(t) for each of the 16
types from the program and the type table. Only the sections whose phase
bit is set in CTRL count. For such a section s, O(s) is the sum of the
operation counts of its march elements and P(s) is the sum of the cycle
counts of its pause elements. With N = 2^addr_bits words, M = 2^col_bits
columns, Rs spare row elements in rows of S row segments and Cs spare
columns, the estimate is::

  G(t) = min(2^24 - 1, (O(ARRAY) + O(VERIFY)) x N + Q
                       + P(SPARE) + P(ARRAY) + P(VERIFY) + 32)

where Q, the spare operations, is O(SPARE) x N when Cs > 0, plus
O(SPARE) x (Rs/S) x M when Rs > 0. The 32 cycles stand for a group's start,
drain and result writes. These rules follow from the formula:

- The spare section's operations count once for each spare pass that runs,
  over N words for the column pass and over (Rs/S) x M words for the row
  pass.
  A type with no spare rows and no spare columns counts no spare
  operations.
- Its pauses count once whenever SPARE is selected, for every type. A type
  with no spares still counts P(SPARE), although no spare pass runs for it,
  and a type with both kinds counts it once, although the spare section
  runs twice.
- The verify section counts whenever VERIFY is selected, also when a
  group's verify is skipped. Retry rounds and an early end of the array
  section are not counted.
- G(t) is therefore not the test-time bound's T (see `Test time`_), which
  has no 32-cycle term and counts the spare pauses in each spare pass that
  runs.

A run forms no group before the estimate started by its own START has
finished. START restarts an estimate that an aborted run left running, and
the result of that earlier estimate is never used.

The figures built on G(t) are kept as below. A memory is pending from START
until it is launched or SKIPPED, and a memory over the budget therefore
counts until its skip. None of the sums can wrap at 32 clusters of 32
memories.

====== ===== ================================================================
Figure Bits  Value
====== ===== ================================================================
G(t)   24    Group time of type t, at most 16,777,215 cycles
W(t)   32    Weight of type t times G(t)
R(c)   30    Full-group time left in cluster c, the sum over the types of
             ceil(p/4) x G, with p the number of the cluster's pending
             memories of that type
W(c)   38    Work left in cluster c, the sum of W(t) over its pending
             memories
D      44    Work the running groups still draw. A launch adds the group's
             weight times its G. In each cycle that adds no launch D drops
             by POWER, and it never goes below zero.
E      44    Remaining work, the sum of W(c) over the clusters plus D
====== ===== ================================================================

A type whose sum exceeds 2^24 - 1 enters every figure and every comparison
as 16,777,215 cycles, and its true time is never used. It therefore counts
as shorter than it is in the critical test, the share cap and the size
raise. Two clusters whose pending groups all saturate compare R(c) by their
number of groups, and at equal counts the lower index goes first.
Saturation changes only which cluster launches next and how many memories
it takes. The budget check uses weights alone and does not depend on the
estimate.

Test time
~~~~~~~~~

The model's lower bound for a run does not depend on the scheduler. Each
cluster's enabled memories are taken by type into full groups of up to four.
A group's time T is the model's cycle count of its phases (operations plus
pause cycles), and its weight is the sum of its members' weights. The bound
is the larger of two figures:

- the summed group time of the longest cluster
- the sum over all groups of weight times T, divided by the budget.

The run time is CYCLES,
from START to done, and it must not exceed 1.15 times the bound. The
scheduler's, the links' and the clusters' own overhead counts against the
margin, and the figure is taken with two link stages in each direction.

Three memory mixes are fixed for this target. Every memory is fault free, the
run selects ARRAY only, and the array section is the March C- program (10N)
with no pause. For a type of N words T is therefore 10N cycles.

.. list-table::
   :header-rows: 1
   :widths: 10 10 50 30

   * - Mix
     - Budget
     - Clusters
     - Types
   * - MIX_A
     - 100
     - Cluster 0 has four A, cluster 1 has four B
     - A: 256 x 32, mux 4, weight 20. B: 256 x 32, mux 4, weight 30.
   * - MIX_B
     - 5
     - Cluster 0 has sixteen S, cluster 1 has four L
     - S: 256 x 16, mux 4, weight 1. L: 1,024 x 16, mux 4, weight 1.
   * - MIX_C
     - 60
     - Cluster 0 has 8 X. Cluster 1 has 4 Y, then 4 Z. Cluster 2 has 8 Z.
       Cluster 3 has 2 X, 2 Y, then 4 Z.
     - X: 1,024 x 32, mux 4, weight 10. Y: 512 x 64, mux 8, weight 15.
       Z: 2,048 x 16, mux 16, weight 8.

From the formula, the bounds are 2T (5,120 cycles) for MIX_A, 6.4T (16,384
cycles, with T of type S) for MIX_B and 68,437.3 cycles for MIX_C. MIX_A
and MIX_B are the two shapes where first-come group forming misses the target
(3T and 8T).


.. _register map:

Registers
---------

tj_regs is an APB4 slave on clk with 16-bit byte addresses. Every register is
a 32-bit word. On writes, a byte of a RW field whose strobe is low keeps its
value. PSTRB is ignored on reads, and PPROT is ignored. Bits not listed read
zero and ignore writes.

The TAP is a second requester on the same registers, with the same decode
and the same error rules. Its writes always write the whole word. An ENABLE
write from the TAP's segment network is a third requester, served as a
whole-word write of ENABLE[c]. One access is served at a time. When several
wait, APB goes first, then a REGACC access, then a network write. The engine
is idle for at least the cycle between two APB transfers, so a waiting TAP
access is served after at most one APB transfer. Two accesses to one
register have the outcome of their order of service.

Every access has wait states, because decode, write and read data all start
from flops. A RESULT read and a chain write make a round trip over the
cluster's link, so their wait states grow with the link stages. Sd and Su
are the stage counts of the cluster's downstream and upstream link pipes.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Access
     - Wait states
   * - Any register not listed below
     - 2
   * - RESULT[c][m]
     - 14 + Sd + Su
   * - CHAIN_CTRL or CHAIN_DATA write
     - See the next table
   * - Fuse or diagnosis register, unit present
     - 3, plus the cycles from the request to the unit's answer
   * - Refused access (PSLVERR)
     - 2, except at a word-aligned address in the window of a present fuse
       controller or log, which the unit refuses after its wait states as
       above
   * - Any access while a TAP access is being served
     - The rest of that access in addition

A read returns the state of one cycle, and every field of the word comes
from that cycle. For a register held in tj_regs it is the last wait state,
the cycle before PREADY rises (or before the REGACC answer). A fuse or boot
register is sampled in the cycle the fuse controller takes the request, two
cycles before PREADY. A RESULT read returns the record as the cluster holds
it when it decodes the DN_RESULT (see `Cluster timing`_), and the diagnosis
registers are read as `Reads during capture`_ gives.

A chain write has these wait states. n is the number of data bits the write
shifts, which for UPDATE are the data bits still missing. The figures
include the cluster's own answer time (see `Cluster timing`_), and L is the
chain length. An OPEN makes two round trips, one for the command and one for
the marker bits.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Chain command
     - Wait states
   * - OPEN, OPEN_ALL or OPEN_NEW
     - N_MEMS + 2L + 93 + 2(Sd + Su)
   * - SHIFT (CHAIN_DATA write) with n >= 1
     - 2n + 10 + Sd + Su
   * - SHIFT with every data bit already in
     - 6
   * - UPDATE, check passed
     - 2n + 22 + Sd + Su, or 23 + Sd + Su with n = 0
   * - UPDATE, check failed
     - 2n + 19 + Sd + Su, or 20 + Sd + Su with n = 0
   * - CLOSE
     - 16 + Sd + Su
   * - SHIFT or UPDATE with no chain open
     - 5

These figures hold while no other message of the cluster waits for the link.
A message sent ahead of the request adds its beats. A chain write or RESULT
read that finds the cluster's link not ready is refused at once with 2 wait
states. If the link is lost while the access
waits for its answer, the access ends at once with PSLVERR.

An access to a cluster that is already held in reset when the access starts
ends at the answer time-out of `Link start and resets`_. Its wait states
then do not depend on the link stages. The table gives them for an access
that finds no other answer of that cluster owed. When one is already owed
(the UP_DONE of an aborted group, for example), the time-out counts from
that earlier request, and the wait is shorter by the cycles it has already
been owed.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Access ended by the answer time-out
     - Wait states
   * - RESULT[c][m]
     - LINK_TIMEOUT + 6
   * - OPEN_ALL, OPEN_NEW or OPEN
     - N_MEMS + LINK_TIMEOUT + 8
   * - SHIFT or UPDATE with n >= 1, or CLOSE
     - LINK_TIMEOUT + 7

.. list-table::
   :header-rows: 1
   :widths: 14 16 12 14 44

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x544A0100
     - Identification
   * - 0x0004
     - BUILD
     - RO
     - from parameters
     - [0] HAS_TAP, [1] HAS_FUSE, [2] HAS_DIAG, [12:8] N_CLUSTERS-1,
       [20:16] N_MEMS-1
   * - 0x0008
     - CTRL
     - RW, W1
     - 0
     - [0] START, [1] ABORT, [2] RELEASE (write 1, read 0), [8] SPARE,
       [9] ARRAY, [10] REPAIR, [11] VERIFY, [12] DIAG (reads 0 without the
       diagnosis log)
   * - 0x000C
     - STATUS
     - RO
     - 0
     - [0] busy, [1] done since the last START, [2] error, [3] repair_done,
       [4] boot busy, [5] fuse busy, [8] a memory is UNREPAIRABLE or
       VERIFY_FAIL
   * - 0x0010
     - ERROR
     - RO, write clears
     - 0
     - [3:0] first error code since the last clear
   * - 0x0014
     - IRQ_EN
     - RW
     - 0
     - [0] done, [1] error, [2] repair_done
   * - 0x0018
     - IRQ_STATUS
     - W1C
     - 0
     - Same bits as IRQ_EN
   * - 0x001C
     - BUDGET
     - RW, locked
     - 0
     - [15:0] power budget
   * - 0x0020
     - POWER
     - RO
     - 0
     - [15:0] active power, [31:16] peak since START
   * - 0x0024
     - CYCLES
     - RO
     - 0
     - clk cycles of the last or current run
   * - 0x0028
     - SEC_SPARE
     - RW, locked
     - 0
     - [4:0] first, [12:8] last
   * - 0x002C
     - SEC_ARRAY
     - RW, locked
     - 0
     - [4:0] first, [12:8] last
   * - 0x0030
     - SEC_VERIFY
     - RW, locked
     - 0
     - [4:0] first, [12:8] last
   * - 0x0034
     - POLICY
     - RW, locked
     - 0
     - [0] FIRST_COME, [1] NO_SHARE, [2] NO_NEED, [3] INDEX_ORDER
   * - 0x0038
     - LINK_READY
     - RO
     - 0
     - Bit c: the link of cluster c is ready
   * - 0x003C
     - LINK_FAULT
     - RO
     - 0
     - Bit c: a fault or a lost link on cluster c since reset
   * - 0x0040 + 4k
     - BG_TILE[k]
     - RW, locked
     - 0
     - Tile of background k (k = 0 to 7)
   * - 0x0060 + 4k
     - BG_FLAGS[k]
     - RW, locked
     - 0
     - [0] invert on odd row, [1] invert on odd column
   * - 0x0080 + 4e
     - ELEM[e]
     - RW, locked
     - 0
     - Element e (e = 0 to 31)
   * - 0x0100 + 8t
     - TYPE_GEOM[t]
     - RW, locked
     - TYPE_RESET
     - Type t geometry (t = 0 to 15)
   * - 0x0104 + 8t
     - TYPE_AUX[t]
     - RW, locked
     - TYPE_RESET
     - Type t row key and weight
   * - 0x0200 + 4c
     - ENABLE[c]
     - RW
     - every present memory
     - Memory enable mask of cluster c, sampled at START
   * - 0x0280 + 4c
     - LINK_STATUS[c]
     - RO
     - 0
     - [15:0] status of cluster c (see `Cluster status`_)
   * - 0x0300
     - CHAIN_CTRL
     - RW
     - 0
     - Write [2:0] command, [12:8] cluster. Read [0] busy, [1] open,
       [2] error, [12:8] cluster, [27:16] chain length in bits.
   * - 0x0304
     - CHAIN_DATA
     - RW
     - 0
     - A write shifts data in, a read gives the bits shifted out
   * - 0x0400 to 0x04FC
     - fuse and boot
     -
     -
     - Served by tj_fuse and tj_boot (see `Fuse store and boot`_)
   * - 0x0500 to 0x05FC
     - diagnosis
     -
     -
     - Served by tj_diag (see `Diagnosis log`_)
   * - 0x1000 + 4(32c+m)
     - RESULT[c][m]
     - RO
     - 0
     - Result record of memory m of cluster c

Control
~~~~~~~

START, ABORT and RELEASE act only when PSTRB[0] is set, and the phase bits
[12:8] are written only when PSTRB[1] is set. A CTRL write with START starts
a run with the phase bits as they stand after the write, which are those of
the same write when PSTRB[1] is set. A phase write during a run is accepted
and used from the next START. ABORT stops the run (see `Abort`_), and has no
effect and no error while no run is busy. RELEASE sets repair_done, which
stays set until reset, and sends DN_RELEASE to every cluster whose link is
ready, so their collars leave the busy state. If the RELEASE write completes
in cycle t, repair_done is high from cycle t+1. When no other message of a
cluster is due, its DN_RELEASE is on link_dn_valid in cycle t+2, and with Sd
downstream stages its collars leave the busy state in cycle t+Sd+6. Every
beat of a message that goes ahead of DN_RELEASE (see `Requests and
answers`_) delays both by one cycle. A launch in cycle t, with ABORT in the
same write, delays the release to t+Sd+9, because DN_LAUNCH and DN_ABORT go
first. The latest case is t+Sd+M+7 for a cluster of M memories, when an
ABORT has the scheduler send a DN_MARK for each pending memory of that
cluster. A cluster whose link is not ready does not get DN_RELEASE and must
be released again once its link is up. In a
build with fuses RELEASE is refused with ERR_BUSY while boot is busy, and
after boot it releases the clusters whose marker was not found. The W1 bits
read zero, and DIAG reads zero in a build without the diagnosis log. ENABLE
bits of absent memories read zero and ignore writes.

Note that a refused CTRL write has no effect at all. A write that sets START
while a run is busy is refused, so ABORT, RELEASE and the phase bits of that
write are dropped too. Software writes ABORT on its own.

The checks of a write are made in one cycle of its wait states, against the
state of that cycle. A START whose transfer overlaps the end of a run can
therefore be taken or refused with ERR_BUSY. STATUS.done rises only after
busy has fallen, so a START written after STATUS.done or IRQ_STATUS[0] was
seen is never refused for the run that ended.

A run, a boot and a fuse operation are each busy from their start until they
end. While any of them is busy the locked registers (BUDGET, SEC_SPARE,
SEC_ARRAY, SEC_VERIFY, POLICY, BG_TILE, BG_FLAGS, ELEM, TYPE_GEOM and
TYPE_AUX) refuse writes, so a run always uses the values it started with.
ENABLE is not locked and a write to it takes effect at the next START.

STATUS.done is set when a run ends and cleared by the next START.
STATUS.error is high while ERROR is not zero. STATUS[8] is set when a memory
of the current or last run gets UNREPAIRABLE or VERIFY_FAIL, and is cleared
by the next START. Boot busy and fuse busy read zero in a build without
fuses. CYCLES is cleared by START and counts the cycles in which
STATUS.busy is high, stopping at 2^32 - 1, so after a run it holds the
run's length.

A write to ERROR with PSTRB[0] set clears it, whatever the data. IRQ_STATUS[0]
is set when a run ends, [1] when an error code is recorded (even if ERROR
already holds an earlier code), and [2] when repair_done rises. A write of 1
with PSTRB[0] set clears a bit, and a bit set in the same cycle as the
clear stays set. irq is a flop holding the OR of the IRQ_STATUS bits whose
IRQ_EN bit is set, so it follows a status bit by one cycle.

At START the registers check the configuration, and refuse the START with
ERR_CONFIG if any of these holds:

- a type used by a memory enabled in ENABLE is invalid (a field outside its
  legal range in `Memory types`_)
- a selected section has first above last, where a section is selected by
  its phase bit (SPARE, ARRAY or VERIFY) as it stands after the write
- an element inside a selected section is a march element with an operation
  count of 0 or more than 6, or with bits [30:20] not zero
- an element inside a selected section is a pause element with a count of 0

Unused types, unselected sections and elements outside the selected sections
are not checked. Note that the reset program is invalid (element 0 has an
operation count of zero) and the reset budget is zero, so software must load
both before the first run.

START is also refused with ERR_LINK while the link of any present cluster is
not ready, and with ERR_BUSY while a chain opened over APB or REGACC is
still open on any cluster. A cluster takes no launch while its chain is open,
so software closes or updates every open chain first.

Link status
~~~~~~~~~~~

LINK_READY and LINK_FAULT gather the ready and fault bits of every cluster's
status word, and LINK_STATUS[c] gives the whole word. The hub keeps the word
as follows.

- ready follows the link state. It is low from reset until the first
  UP_READY with the current epoch, and again from an UP_HELLO on a ready link
  or an answer time-out until the next one.
- running rises in the cycle after the launch of a group, so on a ready
  link one cycle before DN_LAUNCH's first beat is on link_dn_valid (see
  `Scheduler and power`_). If the group's UP_DONE is on link_up_valid in
  cycle a, running is low from cycle a+4. A lost link also clears it.
- fault is set by every case that records ERR_LINK in `Faults`_, by
  UP_HELLO on a ready link and by the answer time-out. Only a reset of the
  hub clears it.
- chain_error takes the answer to the latest LCH_UPDATE sent by any chain
  owner (loader, fuse controller or APB), and is set when the marker was not
  found or the UPDATE was refused. An UPDATE that is not sent because the
  link is not ready (see `Requests and answers`_) leaves it as it was.
- The verdict flags and finished are cleared by START. They count the lanes
  of every UP_DONE, every memory marked SKIPPED or ABORTED by the scheduler,
  and the lanes of a group lost with its link, which count as ABORTED.

Besides the cases of `Faults`_, the hub port treats these as faults of a
ready link. Each sets the fault bit and records ERR_LINK.

- A cycle without a beat inside an upstream message cuts the message off,
  like a new first beat.
- An UP_RESULT for another memory than the one asked for, or an UP_CHAIN
  for another command than the one sent, is dropped, and the outstanding
  request is answered as refused so that no access waits for ever.

DN_CLEAR, DN_MARK, DN_ABORT and DN_RELEASE for a cluster whose link is not
ready are dropped, because that cluster's state was reset or is about to be
synchronized.

PSLVERR
~~~~~~~

A refused access gets PSLVERR and has no effect, and a refused read returns
zero. A TAP access gets its error flag in the same cases.

.. list-table::
   :header-rows: 1
   :widths: 75 25

   * - Case
     - ERROR code
   * - Address not in the map, including ENABLE of an absent cluster,
       RESULT of an absent cluster or memory, and any address with
       PADDR[1:0] not zero
     - none
   * - Write to a read-only register (ID, BUILD, STATUS, POWER, CYCLES,
       LINK_READY, LINK_FAULT, LINK_STATUS, RESULT)
     - none
   * - Write to a locked register while a run, boot or fuse operation is busy
     - none
   * - CHAIN_CTRL or CHAIN_DATA write while a run, boot or fuse operation is
       busy
     - none
   * - CHAIN_CTRL write with command 6 or 7, or naming an absent cluster
     - none
   * - CHAIN_CTRL or CHAIN_DATA write, or RESULT read, for a cluster whose
       link is not ready (the cluster named by a CHAIN_CTRL write, else the
       selected one)
     - ERR_LINK
   * - Chain write or RESULT read whose link is lost before the answer, by
       UP_HELLO or by the answer time-out
     - ERR_LINK
   * - CTRL write with START while a run, boot or fuse operation is busy, or
       while a chain is open
     - ERR_BUSY
   * - CTRL write with RELEASE while boot is busy (builds with fuses)
     - ERR_BUSY
   * - CTRL write with START while a present cluster's link is not ready
     - ERR_LINK
   * - CTRL write with START and an invalid configuration
     - ERR_CONFIG
   * - Write to a fuse or diagnosis register in a build without that unit
     - ERR_NOT_BUILT

When several cases hold, the first row of the table decides the code. A read
of a left-out unit's registers returns zero without PSLVERR. Reads of
CHAIN_CTRL and CHAIN_DATA are served during a run and while the link is not
ready, because they return state kept in the hub. The cluster selected for
CHAIN_DATA is always present, because a CHAIN_CTRL write naming an absent
cluster is refused.

Error codes
~~~~~~~~~~~

==== ================ =========================================================
Code Name             Cause
==== ================ =========================================================
0    ERR_NONE         No error since the last clear
1    ERR_BUSY         START while a run, boot or fuse operation is busy
2    ERR_CONFIG       Invalid type entry or march program at START
3    ERR_CHAIN        Length check failed, or marker not found at the computed
                      chain length
4    ERR_FUSE_FULL    Fuse pass does not fit, or four passes already present
5    ERR_FUSE_BIT     Fuse bit refused or read back wrong
6    ERR_FUSE_CRC     Pass with a bad CRC found at boot
7    ERR_NOT_BUILT    Write to a register of a unit the build leaves out
8    ERR_LINK         Request to a cluster whose link is not ready, a link
                      lost under a request or by the answer time-out, or a
                      fault on a link
==== ================ =========================================================

ERROR keeps the first code recorded since it was last cleared, and later
codes are dropped. Codes also come from the fuse controller, the loader and
the link ports, independently of the access being served. When several
arrive in one cycle, the one kept is, in this order, the code of the access
being served, ERR_CHAIN of an APB OPEN or UPDATE, ERR_LINK of an access whose link
was lost, then the fuse controller's, the loader's and the link ports'.


Abort
-----

ABORT stops every running group at the next operation boundary. Management
commands still waiting in the group are dropped. The collars' responses
drain, every lane of the group gets MG_CLEAR_NEW and the verdict ABORTED,
and the collars return to mission mode. No group launches after the cycle
the ABORT write completes, and a group launched in that cycle is aborted at
once. Enabled memories that were never launched are marked ABORTED.
Memories that finished before the abort keep their verdicts.

Every run ends exactly once, with one rise of STATUS.done and one setting of
IRQ_STATUS[0], also when the abort meets the natural end of the run.

The scheduler keeps nothing of an aborted run, whatever step it had reached.
A START after an abort begins from the same scheduler state as a START with
the system idle. With the same registers and ENABLE, and clusters that
answer in the same cycles, the run launches the same groups in the same
order and in the same cycles after START, and its CYCLES equals that of the
same run started from idle.

The abort travels to each cluster as DN_ABORT. If the ABORT write completes
(PREADY high) in cycle t, DN_ABORT is on link_dn_valid of every cluster with
a running group by cycle t+4 (t+3 unless the group was launched in cycle t).
A DN_ABORT always follows its group's DN_LAUNCH. After a cluster reset the
port sends the whole program first once the link is ready, and from then
its cluster takes no launch until the copy has left. A launch while the
link is down is never sent (see `Scheduler and power`_). DN_LAUNCH's first
beat is therefore on link_dn_valid in the second cycle after its launch and
is never queued behind the copy when ABORT is written. With Sd stages on the
cluster's downstream link, test operations continue on that cluster's cmd_o
through cycle t+Sd+8 at most and none appears from cycle t+Sd+9 on (see
`Cluster timing`_).

A cluster held in reset never answers its DN_ABORT. Its link is then taken
down at the answer time-out (see `Link start and resets`_), which completes
the group with every lane ABORTED, so an aborted run always ends.

A group that has already begun its end step (step 7 of `Group flow`_), or
whose UP_DONE has left the cluster, finishes normally and keeps its
verdicts. Because that point is not seen at the ports, a lane that finishes
close to the abort may end with either verdict.


Resets
------

The hub, each cluster with its collars and each link pipe may be reset
through their own pipelines, so they can enter and leave reset a few cycles
apart in either order. The link start of `Link start and resets`_ brings
every link back after any such reset. A reset of the whole subsystem is
described first, then a reset of the hub alone and of one cluster alone.

clk reset
~~~~~~~~~

While rst_n is low everywhere:

- pready is low, and a transfer in its access phase is not taken and has no
  effect
- every clk-domain unit returns to idle and the result table reads
  NOT_TESTED
- every collar holds func_busy_o high, drives its memory port idle and clears
  its active and shadow registers and committed flags
- link_dn_valid, fuse_rd, fuse_pgm, repair_done and irq are low from the
  first clk edge of the reset, because they come from flops, and so are
  every cluster's up_valid_o, cmd_o, chain_en_o and repair_done_o
- the registers return to their reset values

Memory contents are not touched. A run, open chain access or fuse operation in
progress is lost. The TAP keeps running on tck, and its requests wait (see
`TAP`_).

A transfer whose setup phase is in the first cycle after rst_n rises is
served normally. Every link starts as not ready, and a RESULT read is refused
with ERR_LINK until LINK_READY shows its cluster. With no stages and the
cluster out of reset, a link is ready about LINK_DRAIN + 10 + Sd + Su cycles
after the hub's reset ends.

In a build without fuses nothing runs. A chain write is refused with
ERR_LINK until its cluster's link is ready, and START until LINK_READY shows
every cluster. The collars stay busy until software loads the chains and
writes CTRL.RELEASE.

In a build with fuses the boot loader starts at once and waits for every
link. Boot is busy from the first cycle after the reset, and the first row of
the PSLVERR table that holds decides the code, so until boot ends START gets
ERR_BUSY, and chain writes and writes to locked registers get PSLVERR
without a code, even while links are not ready.

Hub reset alone
~~~~~~~~~~~~~~~

A reset of tj_top alone returns the registers, the scheduler, the link
ports and the optional units to their reset values, as above. The clusters
keep running until the new DN_SYNC reaches them.

- Every link port drops upstream traffic for LINK_DRAIN cycles and then
  synchronizes with epoch 0. The DN_SYNC aborts a running group in the
  cluster, so its lanes read ABORTED, and closes an open chain without
  update.
- The clusters keep their result records, their collars' repair state and
  their repair_done_o. RESULT therefore reads the records of the run that
  the reset cut off, while POWER, CYCLES and STATUS start from zero. A
  memory not launched yet reads NOT_TESTED once the DN_CLEAR of that run's
  START has reached its cluster.
- The program registers and the type table are back at their reset values,
  and every cluster gets the whole program again once its link is ready.
- The repair_done pin is low again. In a build with fuses the boot loader
  runs again and reloads every chain. In a build without fuses software
  writes CTRL.RELEASE to raise the pin, and the collars stay released.

Cluster reset alone
~~~~~~~~~~~~~~~~~~~

A reset of one cluster and its collars clears that cluster's result records
and repair state, lowers its repair_done_o, so its collars are busy again,
and makes it send UP_HELLO when the reset ends. The hub takes the link down
when that UP_HELLO arrives on a ready link, or earlier when an answer the
cluster owes is LINK_TIMEOUT cycles late (see `Link start and resets`_).
In both cases it acts as follows.

- ERR_LINK is recorded in cycle h+3, for an UP_HELLO on link_up_valid in
  cycle h, and the cluster's fault bit is set.
- An outstanding group completes at once with every lane ABORTED, and its
  power is released. A run in progress goes on without that cluster (see
  `Scheduler and power`_).
- An outstanding chain command or result read is refused, so the APB access
  that waits for it gets PSLVERR and ERR_LINK. An open APB chain is closed.
- The port synchronizes again with the next epoch and sends the whole
  program once the link is ready.

A RESULT read or chain write sent to a cluster held in reset therefore ends
with PSLVERR and ERR_LINK once the time-out is reached (its wait states are
given in `Registers <register map_>`_), and the APB, REGACC and network
accesses behind it wait no longer than that. A reset that ends sooner ends the access at its
UP_HELLO. While the link is down every request for the cluster is refused
at once, and the port sends DN_SYNC every LINK_RETRY + 1 cycles until the
cluster answers after its reset.

A group launched to a cluster held in reset waits, with its power
reserved, until the reset ends or a RESULT read of that cluster meets the
time-out (chain writes are refused during a run). ABORT also ends it, because the group's UP_DONE
is owed from its DN_ABORT (see the answer time-out in `Link start and
resets`_). The group then completes with every lane ABORTED and the aborted
run ends.

Software must load the cluster's repairs again and write CTRL.RELEASE. A
cluster reset that ends before the hub's own link start has finished is not
seen as a fault. In particular, the UP_HELLO of a reset that already met
the time-out arrives on a link that is not ready, so the reset records
ERR_LINK once.

Link pipe reset
~~~~~~~~~~~~~~~

A link pipe must be reset together with the hub, with its cluster or with
both. A pipe reset alone can drop a whole message. A dropped answer leaves
its request waiting until the answer time-out takes the link down.

TAP reset
~~~~~~~~~

trst_n low resets the TAP at once, with or without tck running, and also
resets the tck side of every crossing. Entering Test-Logic-Reset through tms
resets the TAP but not the crossings. Either reset selects IDCODE, closes
every SIB, clears the REGACC report and marks the network copy stale, and
tdo_en is low. A REGACC access or ENABLE write not yet handed to the clk
domain is dropped. One already handed over completes there and its answer is
dropped, so it is never reported. After trst_n rises each crossing recovers
in six recovery steps, at most 39 tck cycles at 50 MHz tck and 400 MHz clk
(see `Clock crossing`_), and an access started meanwhile waits. Recovery also
waits while the clk side holds a word that tj_regs has not taken yet, for
example a REGACC access behind an APB OPEN_ALL of a 2,112-bit chain, which
takes about 2,200 clk cycles. The recovery counts
no cycles, so a slow or stopped clock delays it but never cuts it short. Nothing in
the clk domain is reset, and clk-domain sequences, fuse program pulses among
them, continue and keep their timing.


Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - APB, TAP and network access to one register
     - Served one at a time, APB first, then REGACC, then a network ENABLE
       write. The outcome is that of the order of service.
   * - Chain access over APB and over REGACC
     - One chain controller and one cluster selection serve both. A load
       opened by one requester can be shifted, read, updated or closed by
       the other, and the accesses act in their order of service.
   * - NETWORK Update-DR and an ENABLE write served after its Capture-DR
     - The Update-DR writes ENABLE[c] of every open SIB with the mask in its
       segment, which is the captured mask when the scan shifted nothing.
       The earlier write is therefore overwritten (see `NETWORK`_).
   * - Management command and test operation in one cycle
     - Both are carried. The test operation uses the repair state from
       before the command.
   * - MG_READ and failing words from one collar
     - Never issued together (see `Response bus`_)
   * - START and ABORT in one write while a run is busy
     - The whole write is refused (PSLVERR, ERR_BUSY), so the ABORT is lost
   * - START and ABORT in one write while idle
     - The run starts, and ABORT has no effect because no run was busy
   * - START and RELEASE in one write
     - Both act if the write is accepted. A write whose START is refused
       (ERR_BUSY, ERR_LINK or ERR_CONFIG) has no effect, so its RELEASE is
       dropped as well.
   * - ABORT and RELEASE in one write while a run is busy
     - Both act. DN_RELEASE leaves ahead of DN_ABORT, except on a cluster
       whose group was launched in the write cycle or the cycle before.
       There DN_LAUNCH finishes first, then DN_ABORT goes ahead of
       DN_RELEASE (see `Control`_ and `Abort`_).
   * - START while a chain opened over APB or REGACC is open
     - PSLVERR, ERR_BUSY, nothing starts. The chain stays open.
   * - START whose transfer overlaps the end of a run
     - Taken or refused with ERR_BUSY (see `Control`_)
   * - OPEN of one cluster while another cluster's chain is open
     - Both loads stay open, each with its own state, and CHAIN_CTRL and
       CHAIN_DATA serve the cluster of the last CHAIN_CTRL write. START is
       refused until every open chain has been closed.
   * - TAP reset while a chain opened over REGACC is open
     - The chain stays open, because a TAP reset resets nothing in the clk
       domain. START and PROGRAM stay refused until the chain is updated or
       closed over APB or REGACC.
   * - Type table write while a chain is open
     - Accepted. The open load keeps the length its OPEN carried, for its
       shifts and for the check of its UPDATE. CHAIN_CTRL.length shows the
       new length in a read that starts 2 x N_MEMS cycles or more after the
       write completes.
   * - PROGRAM while a chain opened over APB or REGACC is open
     - PSLVERR, ERR_BUSY, nothing starts. The chain stays open, and its
       UPDATE still succeeds (see `Program pass`_).
   * - CTRL.RELEASE during a boot (builds with fuses)
     - PSLVERR, ERR_BUSY, no effect. At its end the boot releases every
       cluster whose last chain check passed, and software writes RELEASE
       for the others (see `Boot`_).
   * - CTRL.RELEASE during a fuse pass
     - Accepted. repair_done rises if it was low, DN_RELEASE goes to every
       ready cluster, and the pass goes on.
   * - CTRL.RELEASE while a chain is open
     - Accepted. DN_RELEASE only sets the cluster's repair_done_o, so the
       load goes on and its UPDATE still applies. The collars leave the busy
       state with the active repair they hold, so software writes RELEASE
       after its last UPDATE.
   * - Functional access and an APB chain load after RELEASE
     - Neither waits for the other. The collars stay released, and the
       OPEN and the shifts change only the shadow registers, so the
       functional port keeps the old repair. With MG_UPDATE on the
       cluster's cmd_o in cycle t, an access in cycle t+1 or earlier uses
       the old repair and one in cycle t+2 or later the new one, every spare
       of every collar changing in the same cycle. The UPDATE write
       completes after cycle t+2, so an access that starts after its PREADY
       sees the new repair. A failed UPDATE leaves the old repair.
   * - CHAIN_CTRL or CHAIN_DATA write during a run, boot or fuse operation
     - PSLVERR, no effect. Reads are served, and `APB chain access`_ gives
       what they return during a boot or a pass.
   * - A locked register written during a run, boot or fuse operation
     - PSLVERR, no effect. The run keeps the values it started with.
   * - ENABLE written during a run
     - Accepted, used at the next START
   * - START during a boot or fuse operation
     - PSLVERR, ERR_BUSY, nothing starts
   * - RESULT read during a boot or fuse operation
     - Served as at any other time, so it is refused only while its link is
       not ready. It returns the record as it stands.
   * - ABORT when no run is busy
     - No effect and no error, also during a boot or fuse operation
   * - ABORT and a lane finishing in one cycle
     - Either verdict (see `Abort`_)
   * - ERROR cleared in the cycle a new error is recorded
     - A new code is kept if ERROR was zero, and is lost to the clear
       otherwise. IRQ_STATUS[1] is set in both cases. Codes of the fuse
       controller, the loader and the link ports can meet a clear.
   * - Several error codes in one cycle
     - One is kept, in the order given in `Error codes`_. IRQ_STATUS[1] is
       set once.
   * - IRQ_STATUS bit cleared in the cycle it is set
     - The bit stays set
   * - Chain UPDATE of a cluster and soft repairs of an earlier run
     - The update replaces the whole active register of every collar in the
       cluster, so a soft repair that the loaded data does not hold is
       lost. Every spare the update enables is committed, and every other
       spare loses its committed flag.
   * - Clusters that become idle together
     - Groups are formed one at a time in the order of `Launch policy`_, and
       the budget holds after every launch
   * - RESULT read during a run
     - The current record. A memory not finished yet reads NOT_TESTED. This
       holds from the first read served after the START write, because the
       DN_CLEAR of that START leaves ahead of the read's DN_RESULT, so no
       record of the earlier run is returned.
   * - RESULT read and UP_DONE of the same memory
     - The read returns the final record if its DN_RESULT leaves after the
       UP_DONE has arrived. Otherwise either record.
   * - CTRL.RELEASE during a run
     - repair_done rises. Memories in a running group stay busy until their
       group ends. DN_RELEASE can wait behind the cluster's DN_LAUNCH,
       DN_ABORT, DN_MARK and DN_RESULT (see `Control`_).
   * - CTRL.RELEASE while a cluster's link is not ready
     - repair_done rises. That cluster gets no DN_RELEASE, and software
       writes RELEASE again once its link is ready.
   * - Chain write or RESULT read and a cluster reset
     - Refused at once if the link is already down. Otherwise answered as
       refused when UP_HELLO arrives, or at the answer time-out if the
       cluster is still in reset then (see `Cluster reset alone`_). PSLVERR
       and ERR_LINK in every case. A chain write whose link command falls
       due in a cycle in which the link is down, even the cycle right after
       the port acted on the UP_HELLO, sends that command neither then nor
       after the link is ready again (see `Requests and answers`_), and
       CHAIN_CTRL.error is as for a command the port has not taken (see
       `APB chain access`_).
   * - ABORT and a cluster reset during a run
     - The run ends. The reset cluster's group completes with every lane
       ABORTED when UP_HELLO arrives, or at the answer time-out counted from
       DN_ABORT if the cluster is still in reset then. This holds also when
       the ABORT write comes before the group's DN_LAUNCH has reached the
       cluster (see `Cluster reset alone`_). ERR_LINK is recorded.
   * - DIAG_DATA read while the log fills
     - An entry stored while the read waits reads as zero (see `Diagnosis
       log`_)
   * - Cluster reset while its group sends UP_DIAG
     - The words still in the cluster's buffer are lost, and an UP_DIAG cut
       off by the reset is dropped by the hub as a cut-off message (see
       `Faults`_). Neither is stored in the log or counted. The group ends as
       in `Cluster reset alone`_.
   * - Cluster reset during a run, a diagnosis run included
     - The reset clears the cluster's records to NOT_TESTED with every field
       zero. A memory of that cluster reads a verdict again only if its group
       is launched once the link is ready again, which LINK_READY shows after
       its drop at the UP_HELLO or the time-out, and it then runs as usual.
       Every other memory of the cluster reads NOT_TESTED. This holds for a
       group that had finished, was running or had sent its UP_DONE when the
       reset came, for a group launched after the reset but before the link is
       ready again, and for a memory that an ABORT marks while the link is
       down. No memory reads ABORTED because of a cluster reset. The lanes that
       the port completes at the UP_HELLO or the time-out count as ABORTED only
       in LINK_STATUS, and an UP_DONE that reaches the hub before the UP_HELLO
       counts there and in STATUS[8] with its own verdicts.
   * - Hub reset during a diagnosis run
     - The log is emptied and its counters are zeroed, and the DN_SYNC that
       follows drops the words still in the cluster's buffer
   * - Program register written while a link resynchronizes
     - The write is kept in the hub, and the cluster gets the whole program
       once its link is ready
   * - Launch and a program write for one cluster
     - Cannot meet during a run, because the program is locked. DN_LAUNCH
       always waits until every change has been sent.
   * - Two clusters' link errors in one cycle
     - ERR_LINK is recorded once, and each cluster's fault bit is set


TAP
---

tj_tap is an IEEE 1149.1 TAP controller on tck with a 4-bit instruction
register. Besides BYPASS and IDCODE it has two instructions of our own.
REGACC reaches the APB registers from the tck domain, and NETWORK
selects an IEEE 1687-style network with one segment-insertion bit (SIB) per
cluster. The TAP has no boundary-scan register, so EXTEST, SAMPLE and
PRELOAD are not provided. Every transfer between tck and clk goes through a
request and acknowledge handshake with the data held stable.

========= =========== ==========================================
Code      Instruction Data register and length
========= =========== ==========================================
0x1       IDCODE      Identification, 32 bits
0x8       REGACC      Register access, 52 bits
0x9       NETWORK     SIBs and open segments, N_CLUSTERS + 49 per open SIB
0xF       BYPASS      One bit, captures 0
any other BYPASS      One bit, captures 0
========= =========== ==========================================

The instruction register captures 0b0001. Test-Logic-Reset selects IDCODE.
Every register shifts from tdi toward tdo, and bit 0 is the bit next to tdo,
so it leaves first and a value shifted in LSB first ends with its bit 0 there.
tdo changes on the falling edge of tck. tdo_en rises on the falling edge
after the TAP enters Shift-IR or Shift-DR and falls on the falling edge after
it leaves, and tdo is 0 while tdo_en is low. The instruction, the SIB states
and the requests of REGACC and NETWORK take effect on the rising edge of tck
that leaves Update-IR or Update-DR.

IDCODE
~~~~~~

IDCODE is 0x1544A001. The JEDEC manufacturer field is zero, which is no
company's code, because the part has no assigned identity.

======= ======= ===========================
Bits    Value   Field
======= ======= ===========================
[0]     1       Fixed by IEEE 1149.1
[11:1]  0x000   Manufacturer (none)
[27:12] 0x544A  Part number
[31:28] 0x1     Version
======= ======= ===========================

REGACC
~~~~~~

======= ============================ =======================================
Bits    Shifted in                   Captured
======= ============================ =======================================
[0]     GO: start an access          BUSY: an access is in flight
[1]     WRITE: 1 write, 0 read       DONE: the reported access has finished
[2]     ignored                      ERROR: the access was refused or lost
[3]     ignored                      LOST: the access was cut off by a clk
                                     reset
[19:4]  Register address             Address of the reported access
[51:20] Write data                   Read data of the reported access
======= ============================ =======================================

An Update-DR with GO set starts an access only if the same scan captured
BUSY = 0. Otherwise the scan has no effect, so a tester polls with GO clear
and can never start a second access by accident. tj_regs serves the access
like an APB access of the whole word, with the same decode, locks and
error cases, and ERROR is set where APB would get PSLVERR. Read data is zero
for a write and for a refused access.

Capture-DR reports the latest access since the TAP was reset:

================================ ==== ==== ===== ==== ========= =========
Case                             BUSY DONE ERROR LOST Address   Data
================================ ==== ==== ===== ==== ========= =========
No access since the TAP reset    0    0    0     0    0         0
Started, not finished            1    0    0     0    its own   0
Finished                         0    1    from  0    its own   read data
                                           regs
Cut off by a clk reset           0    1    1     1    its own   0
================================ ==== ==== ===== ==== ========= =========

An access in flight when clk is reset may or may not have taken effect
before the reset, and it is never performed after it. After a clk reset the
clk side of each crossing shows its recovering bit to the tck side and
accepts no TAP request until the tck side has dropped its pending request
and answered six recovery steps, which takes at most 39 tck cycles once tck
runs (see `Clock crossing`_). A TAP write that was in flight when clk was
reset is therefore never replayed into the fresh registers.

The tck side learns of a clk reset from the recovering bit, at the latest on
the third rising edge of tck after the first clk edge of the reset (see
`Clock crossing`_ for a synchronizer that settles late). An
access started before that edge counts as in flight. If it has not yet
reached the clk domain, it is reported as cut off (DONE, ERROR and LOST set)
at that edge. An access started on that edge or later waits and is performed
once, after the recovery.

An access in flight reads as finished only if the tck side took its answer
before the first clk edge of the reset. Otherwise it is reported as cut off,
also when the register port had already acknowledged it and a write had been
made. The answer enters the response crossing on the clk edge after the one
that samples the acknowledge. It reaches the tck side on the third rising
edge of tck after that, or on the fourth when a synchronizer settles late,
and the tck side takes it on the next rising edge. BUSY then stays set for
three more tck cycles while the tck side watches for a clk reset, because a
reset that began just before the answer was taken can take that long to be
seen when a synchronizer settles late. A reset seen in that time also cuts
the access off. Counted from the clk edge that samples the acknowledge, a
reset whose first clk edge comes before the fourth rising edge of tck always
cuts the access off. With clk at least as fast as tck, one that comes after
the seventh never does. Between the two, either outcome can be reported.
These bounds already allow for a synchronizer that settles late.

A REGACC access and an APB access to one register have the outcome of their
order of service (see `Requests that meet`_).

NETWORK
~~~~~~~

The network runs from tdi through cluster N_CLUSTERS-1 down to cluster 0 and
on to tdo. Each cluster has a SIB, and while the SIB is open its 49-bit
segment is placed on the tdi side of the SIB. Bit 0 of the register is
therefore SIB 0, followed by segment 0 when SIB 0 is open, then SIB 1, and
so on. A SIB captures its own state (1 = open), and the bit shifted into it
becomes its state at Update-DR. After a TAP reset every SIB is closed, and
the register is N_CLUSTERS bits long.

======= ============================= ======================================
Bits    Captured                      At Update-DR
======= ============================= ======================================
[31:0]  ENABLE[c]                     Written to ENABLE[c]
[47:32] Cluster status (see `Cluster  Ignored
        status`_)
[48]    STALE                         Ignored
======= ============================= ======================================

Update-DR writes ENABLE[c] of every cluster whose SIB was open during the
scan, also when the scan shifted nothing, in which case the captured mask
is written back. A cluster whose SIB opens at this Update-DR is not written.
The write is served like an APB write of ENABLE[c], so ENABLE bits of absent
memories stay zero. A write that has not reached the clk domain when the
instruction changes is still made. A clk reset cuts writes off instead. The
tck side learns of the reset as it does for REGACC, and a write whose
Update-DR comes before that edge is never made after the reset, whether or
not it had left the tck domain.

While NETWORK is the instruction, the TAP fetches a copy of every cluster's
status and ENABLE mask from the clk domain, one request after another, and
Capture-DR loads the latest copy into the open segments. A copy taken for a
request that carried writes is taken at least one clk cycle after the last
write was acknowledged. STALE is 1 in any of these cases:

- no copy has arrived since the TAP reset or since a clk reset cut a request
  off
- a write of an earlier Update-DR to this cluster has not yet been followed
  by a copy taken after it, and the mask of the latest such write differs
  from the mask in the copy in a bit below N_MEMS

Bits of absent memories are not compared, because the copy always shows them
as zero. A write that repeats the mask in the copy leaves STALE at 0, so a
tester can poll with back-to-back scans that shift in the mask it expects,
with no Run-Test/Idle cycles between them, and sees STALE fall once that mask
is in force. The scans still write ENABLE[c] each time.

With STALE = 0 the latest NETWORK write of an earlier Update-DR to the
cluster since the last clk reset was made before the copy was taken, or
writes the mask that the copy shows in the bits of present memories. A copy
takes about five tck cycles at 50 MHz tck and 400 MHz clk, plus the time of
the writes it carries, so a tester polls STALE rather than counting cycles.

Clock crossing
~~~~~~~~~~~~~~

Every transfer between tck and clk goes through a crossing (tj_handshake)
with a request, an acknowledge and one data word, which is held stable from
the request until the acknowledge returns and is sampled without a
synchronizer. Only single-bit signals cross, through two-flop synchronizers
(tj_sync2), four in each direction:

============= ============================= ==================================
Signal        Source to destination         Destination to source
============= ============================= ==================================
Handshake     request (src_req_q)           acknowledge (dst_ack_q)
Recovering    src_recovering_q              dst_recovering_q
Step          src_step_q                    dst_step_q
Mirror        destination step bit as the   source step bit as the
              source last saw it            destination last saw it
              (src_mirror_q)                (dst_mirror_q)
============= ============================= ==================================

A synchronizer that settles late can delay a change of one of these bits by
a cycle, but it cannot make up a value, because no two of them are read as
one code. Words are accepted and captured only while the side that acts is
not recovering and sees the other side as not recovering. src_peer_rst_o
and dst_peer_rst_o show the other side's recovering bit as it arrives from
the synchronizer. After a side's own reset they read 0 until the
synchronizer holds real samples.

A reset sets the side's recovering bit and clears its step bit. The side
then takes six steps. It takes a step at an edge where the mirror it
receives equals its own step bit, and the step toggles that bit. The sixth
step clears the recovering bit. No step counts cycles, so a slow or stopped
clock delays recovery and never cuts it short.

A side that sees the other recovering drops what it holds. The source
withdraws a pending request and reports the word on src_drop_o. The
destination captures no new request, keeps a word it has already presented
until its user takes it, and lowers the acknowledge once it sees the request
low. A side mirrors the other's step bit only while it sees the other
recovering or is recovering itself, and only while it holds nothing in
flight. For the source that means no request pending. For the destination
it means no request seen, the acknowledge low and no word presented.

When a side is reset, up to four mirrors from before the reset can still
reach it: the other side's mirror flop, its two synchronizer flops and one
bit that settles late. Each of them answers at most one step, so at least
the last two steps are answered by mirrors that the other side made after it
had seen the recovering bit and dropped what it held. Its request or
acknowledge has then been low for a whole round trip when the recovering bit
falls, and no request or acknowledge from before the reset is still in a
synchronizer.

When both sides are reset, each mirrors the other while it recovers, and the
two recoveries run independently and may end in either order. Recovery
stalls only while the destination holds a word that its user has not taken.

A step takes one round trip, at most 6 rounds, where a round contains an
edge of each clock. Counted from the end of the later reset, with the
destination holding no word, both sides end recovery within 36 rounds and
see each other ready within 39. At 50 MHz tck and 400 MHz clk a round is one
tck cycle. These bounds hold with synchronizers that settle on time, and
handshake_progress checks them. A bit of each synchronizer in the loop that
settles late can stretch a step to 8 rounds, and the bounds to 48 and 52
rounds. After a reset of both sides the reset values of the mirror flop
(0) and of the synchronized step bit (1) usually answer the first steps at
once, so recovery is shorter.

A late-settling bit can also delay what one side sees by a cycle. The third
tck edge on which the tck side learns of a clk reset can then be the fourth.
The bounds of a REGACC access against a clk reset are stated with this delay
included.


Fuse store and boot
-------------------

The eFuse array holds 4,096 bits and is read 32 bits at a time. fuse_rdata
is valid four cycles after the fuse_rd strobe, and one read is outstanding at
a time. Fuse word w holds bits 32w to 32w+31, with bit 32w+i in
fuse_rdata[i]. A bit is programmed by holding fuse_pgm high with fuse_paddr
stable for the programmed pulse width in cycles, and a read then verifies it.
Only 1 bits are pulsed.

Pass format
~~~~~~~~~~~

Passes are packed from bit 0, at most four, each starting at the bit after
the end of the previous one. A pass of n records is 32 + 24n + 16 bits: the
header, the records and a CRC. Field bit i of the header is at the pass's
start address plus i, bit j of record k at start + 32 + 24k + j, and bit i of
the CRC at start + 32 + 24n + i. An all-zero header ends the list, so a pass
with no records is never written.

======= ========== ===========================================================
Item    Bits       Meaning
======= ========== ===========================================================
header  [9:0]      Record count n, first copy
header  [19:10]    Record count, second copy
header  [29:20]    Record count, third copy
header  [31:30]    Zero
record  [9:0]      Memory number, cluster in [9:5] and index in [4:0]
record  [10]       1 = spare column, 0 = spare row
record  [12:11]    Spare index
record  [23:13]    Line of a spare row element, or bit index in [20:13]
CRC     [15:0]     CRC-16 of the header and record bits
======= ========== ===========================================================

The count is read by bitwise majority of the three copies. The CRC is
CRC-16/CCITT with polynomial 0x1021, initial value 0xFFFF, no reflection
and no final XOR, fed one bit at a time in address order: for each bit b,
crc = (crc << 1) XOR (0x1021 if crc[15] XOR b else 0). A pass is valid when
its majority count fits in what remains of the array and the CRC over its
header and records equals the stored CRC.

Within a pass the records are sorted by field offset and then by cluster.
The field offset of a spare is the position of its enable bit in the data
stream of its cluster's chain (see `Chain order`_). For a memory in slot s
it is the sum of the segment lengths of slots 0 to s-1 of that cluster, plus
i(1 + rb + row_seg_bits) for spare row element i, or
Rs(1 + rb + row_seg_bits) + 9j for spare column j. L, Rs, rb and
row_seg_bits come from the type entry of the memory, and a memory without spares
counts L = 1. Offsets are below 2,112, and no two spares have the same key.
A boot load starts every chain in the same cycle and shifts it at one pace,
so this is the order in which it needs the records. A record is written for
every enabled spare that the chain delivers. Where two valid passes name the
same spare (memory, row or column, spare index), the later pass wins.

Program pass
~~~~~~~~~~~~

A write of FUSE_CTRL with bit 0 set starts a pass. The pass reads the new
spares out of every chain twice, once to count them and once to program
them, and it never updates a chain, so the soft repair in the active
registers is never changed by programming. The fuse busy flag and
FUSE_STATUS.busy rise in the cycle the PROGRAM write is answered and stay
high until the pass ends. While they are high the controller owns every
chain port and the fuse pins.

The PROGRAM write itself is refused in the cases below, checked in this
order. A refused write gets PSLVERR, records its code, starts nothing and
leaves FUSE_STATUS as it was.

======================================================== ==============
Case                                                     Code
======================================================== ==============
A run, a boot or a pass is busy                          ERR_BUSY
A chain opened over APB or REGACC is open (any cluster)  ERR_BUSY
A present cluster's link is not ready                    ERR_LINK
FUSE_PULSE is zero                                       ERR_CONFIG
======================================================== ==============

A PROGRAM write refused for an open chain sends no chain command and
touches no fuse pin. The open load keeps its state, so CHAIN_CTRL.open
still reads 1, and its CHAIN_DATA writes and its UPDATE work as if the
PROGRAM write had not been made. Software closes or updates its chain
before it writes PROGRAM.

A pass runs as follows:

1. The walk reads the headers from bit 0 by the rule of `Walk and
   records`_. Four passes found, valid or not, ends the pass with
   ERR_FUSE_FULL before any chain is opened.
2. The count read-out opens every chain with LCH_OPEN_NEW, shifts it out
   behind the marker and counts the records n.
3. The pass is refused before any bit is blown if a link went down or a
   chain command was refused during the read-out (ERR_LINK), if a cluster's
   length check failed or its marker is not found exactly after its chain
   length (ERR_CHAIN), or if
   32 + 24n + 16 bits do not fit between the next free bit and bit 4,095
   (ERR_FUSE_FULL). With n = 0 and no such fault the pass ends without
   error and nothing is programmed, even when the array is full.
4. The header is programmed and read back. No record bit is blown unless
   the majority count read back equals n. Otherwise ERR_FUSE_BIT is
   recorded and the pass stops.
5. The second read-out opens and shifts the chains again and supplies the
   records in order. They are programmed as they come. After the last
   record the marker check of this read-out decides the CRC. With every
   length check passed, every marker found, every link up and exactly n
   records delivered, the CRC of
   the header and records is programmed. Otherwise its complement is
   programmed so the pass can never be valid, and ERR_CHAIN is recorded
   (ERR_LINK for a lost link). Records beyond n are dropped, and missing
   records are written as zero records.
6. Every bit of the pass is read back and compared as programming goes
   (see `Programming order`_). A bad bit records ERR_FUSE_BIT, and
   programming continues with the CRC of the intended data, so the pass
   stays invalid while the triple count keeps later passes reachable.
7. With no bad bit and no fault, LCH_COMMIT goes to every cluster, so every
   collar sets the committed flags of its enabled spares. A refused
   LCH_COMMIT records ERR_LINK.
8. The pass ends. If the link of a present cluster was not ready in any
   cycle of the commit window, commit_lost is set, and a pass that would
   otherwise have succeeded ends with error = 1 and ERR_LINK.

The commit window runs from the cycle the count read-out sends its first
LCH_OPEN_NEW until every LCH_COMMIT of the pass is answered, and a pass
that ends without a commit closes it when it ends. We watch the whole
window, the gaps between the read-outs and the commit included, because a
cluster whose link restarts in it has had its collars cleared by the reset.
Such a cluster can be ready again in time to take LCH_COMMIT, which then
commits nothing there. A link that went down and came back counts as
well. LCH_COMMIT is sent to every cluster as usual, and a cluster whose
link is not ready refuses it as usual. The fuse contents of such a pass
are a valid pass, which the next boot loads.

Read-out
^^^^^^^^

Both read-outs run the same way. Each cluster gets LCH_OPEN_NEW with its
chain length from the type table and TYPE_MAP, and shifting starts when
every cluster has answered. The answer carries the result of the cluster's
length check (see `Marker and update`_), and a cluster that answers with
marker_ok = 0 counts as a misplaced marker.

Each chain is read field by field. A field is the enable and address bits
of one spare, or the pad bit of a memory without spares, and every cluster
walks its own fields in stream order. An offset cursor starts at 0. In each
cycle the field of the lowest cluster whose next field starts at the cursor
is issued, and when no cluster has a field there the cursor moves on by
one. Fields are therefore issued in the record order of `Pass format`_.
An issued field is shifted out of its chain, one shift per bit, with the
spacing of `Chain stream`_. The first 16 shifts of every chain carry the
marker 0xC3A5, LSB first, and every later shift carries a zero. The last
field of a chain is followed by 16 more shifts that bring its marker out.

Every cluster has one field register, which the bits coming back from its
chain fill whatever the link latency. A cluster's next field is issued only
after the previous one has left the register, and fields leave in the order
they were issued. A field whose enable bit is set becomes a record, and a
pad or a disabled spare gives none. In the second read-out a record leaves
only when it is programmed, and the read-out waits for it. Any such pause
between the shifts of a chain is allowed, because LCH_OPEN_NEW has run the
length check (see `Marker and update`_). The controller checks the 16
marker bits of each chain itself, because no LCH_UPDATE is sent, and
LCH_CLOSE then goes to every cluster.

A row record carries the rb address bits of its field with the bits above
them zero, and a column record carries its 8 bit-index bits in [20:13]
with [23:21] zero.

A chain bit that arrives while its cluster expects none, or no expected
bit for 1,024 cycles, counts as a misplaced marker. A link that goes down
during a read-out ends it at once, and the chains are closed.

We stage one field per cluster and one record. The field registers hold
12 bits each, 384 bits at 32 clusters, and the record on its way to the
writer holds 24. Besides these, each cluster keeps its walk position and
next field offset, and a queue of cluster numbers keeps the issue order.

A field of b bits takes 2b - 1 cycles to shift, and its register is free
about one link round trip and three cycles after its last shift. Chains
shift in parallel while their next fields are close in offset, and each
chain waits one round trip per field. The count read-out takes the times
below, from the first shift to the end of the read-out. In the second
read-out the programming of the records sets the pace. These figures come
from a simulation of tj_fuse_chain alone with a fixed round trip of 9
cycles from a shift to its returning bit, and no make target measures
them.

============================================ ============ ==============
Layout                                       Chain bits   Cycles
============================================ ============ ==============
Default build, 2 clusters of 4 memories      62 and 200   721
32 clusters of 32 memories, 66-bit segments  2,112 each   8,308
============================================ ============ ==============

Programming order
^^^^^^^^^^^^^^^^^

The pass is programmed in ascending bit address: the header, the records
and the CRC. Every 1 bit of the intended pass gets exactly one pulse of
FUSE_PULSE cycles, whatever the array already holds there, and a 0 bit is
never pulsed. After each pulse the word holding the bit is read, and the
bit counts as refused when it reads 0. The read strobe comes at least one
cycle after fuse_pgm falls, and the next pulse starts only after the read
data is back.

When the last bit of the pass in a 32-bit fuse word has been programmed,
that word is read and compared with the intended bits of the pass in it,
zeros included. Bits of other passes in a shared word are not compared.
The header read-back of step 4 reads the one or two words that hold the
header after its last bit.

Bad bits are reported as follows:

- A refused bit is reported by its own read. ERR_FUSE_BIT is recorded
  before the next pulse starts.
- Any other mismatch, such as a 0 of the pass that reads 1, is reported at
  the compare of its word.
- FUSE_ERR_COUNT counts every bad bit of the pass once, saturating at
  65,535.
- FUSE_ERR_ADDR holds the first bad bit found. Words are checked in
  ascending order, and within one word the refused bits come first in
  ascending order, then the mismatches of the compare.
- When the header read-back fails, the header bits of the open word are
  compared before the pass stops.

ERR_FUSE_BIT can be recorded several times in one pass. ERROR keeps the
first code.

Results
^^^^^^^

FUSE_STATUS.done is set when a pass ends, whatever the outcome, and with
the other result bits it holds until the next accepted PROGRAM. In the
commit_lost column, "window" means 1 when the link of a present cluster was
not ready in some cycle of the commit window (see `Program pass`_), and 0
otherwise.

=================================== ====== ======== =========== ============= ======= ========
Outcome                             error  refused  commit_lost Code          Blown   Commit
=================================== ====== ======== =========== ============= ======= ========
Programmed and read back            0      0        0           none          pass    yes
Link not ready in the commit window 1      0        1           ERR_LINK      pass    yes
No new spare (n = 0)                0      0        window      none          none    no
Four passes present                 1      1        0           ERR_FUSE_FULL none    no
Link down or command refused        1      1        window      ERR_LINK      none    no
Length check or marker failed       1      1        window      ERR_CHAIN     none    no
No room for the pass                1      1        window      ERR_FUSE_FULL none    no
Header read back wrong              1      0        window      ERR_FUSE_BIT  header  no
Refused or misread bit              1      0        window      ERR_FUSE_BIT  pass    no
Check or count changed (step 5)     1      0        window      ERR_CHAIN     pass    no
Link down in step 5                 1      0        window      ERR_LINK      pass    no
LCH_COMMIT refused                  1      0        window      ERR_LINK      pass    partly
=================================== ====== ======== =========== ============= ======= ========

The second row is a pass that is programmed and read back with no bad bit
and no chain fault, and whose LCH_COMMIT commands are all accepted, while a
link was not ready in its commit window. A cluster that restarted there
commits nothing. ERROR keeps its first code as usual, which is often the
ERR_LINK of the restart itself.

A loader read strobes fuse_rd in the cycle after its request and is
answered in the fifth cycle after the strobe, in the cycle its busy flag
drops, so the loader can issue one read every six cycles.

Boot
~~~~

After reset release in a build with fuses, tj_boot waits until every
present cluster's link is ready and then loads the chains from the array.
It holds no repair image. Records pass through a byte window per stream,
one shared store and two field registers per cluster on their way to the
chains (see `Staging`_).

1. The walk reads the array from word 0 and checks every pass by its
   majority count and CRC. A bad pass is counted, and ERR_FUSE_CRC is
   recorded for it. During the walk every cluster gets LCH_OPEN_PACED with
   its chain length from the type table and TYPE_MAP.
2. The valid passes are read again as up to four record streams and merged
   by their key (field offset, cluster), lowest first. The field offset is
   the stream position of the spare's enable bit in its cluster's data, as
   `Pass format`_ defines it. Where two passes name the same spare, the
   record of the earlier pass is dropped, so the later pass wins.
3. Merged records enter the store, which holds 80, in key order. Up to
   four records a cycle move from the front of the store into the field
   registers of their clusters, in store order, as long as each finds a
   free register. A record that finds none holds back the records behind
   it, which are needed no earlier.
4. The load starts once every cluster has answered its OPEN and either
   every record is merged or the store has at most 9 free places. Those
   places take the records read during the marker, so the reads go on. In
   that cycle (T0) every
   chain starts its 16 marker shifts, and then shifts its L data bits, one
   shift every other cycle with no pause. Data bit b of every chain is
   shifted in cycle T0 + 2(16 + b), so key order is the order of need. A
   shorter chain ends earlier.
5. Each cluster follows its own chain layout. At the first bit of each
   spare's field it compares the field with its oldest field register. A
   record that names this field is shifted in as its enable bit and then its
   value bits, LSB first. Any other field is shifted in as zeros, and so is
   the pad bit of a memory without spares.
6. When every chain has ended and every record has been placed, LCH_UPDATE
   goes to every cluster whose load had no late record, and LCH_CLOSE to
   the others.
7. A chain closed in step 6 is loaded a second time. It gets LCH_OPEN, the
   valid passes are streamed again, and only these chains shift, all in
   the same cycles. Their data shifts may pause. Data bit b is shifted only
   when every record with an offset up to b has reached its field register.
   LCH_UPDATE follows as in step 6.
8. Every cluster that has not failed the boot (see `Chains and links`_)
   gets DN_RELEASE. A failed cluster has its bit in BOOT_CHAIN_ERR, and its
   collars stay busy until software writes CTRL.RELEASE. When any cluster
   failed, ERR_CHAIN is recorded once, in the cycle the loader's done
   output rises.

A record is late when it reaches its cluster's field registers after the
first bit of its field was shifted, or after the chain has ended. The
loader itself sees this, so a chain that lost a record is never updated.
The second load waits for its records, so only a pass out of order (see
`Walk and records`_) makes a record late there. In the first load a record
can be late when the array is slower than required. No budget case of
`Timing`_ had a late record. A chain whose first load had no late record
was shifted exactly at its pace. If its UPDATE fails, the chain is faulty,
and it is not loaded again. Its cluster fails the boot, and the other
clusters are released without waiting for it.

The loader is busy from the first cycle after rst_n rises. It requests
DN_RELEASE for every cluster that has not failed and then waits as
`Chains and links`_ describes. Its done output, which sets repair_done,
rises in the cycle in which the last DN_RELEASE of the boot is on
link_dn_valid, or in the cycle after the last link it waits for is lost,
and two cycles after the request when it requests none. repair_done is
high from the cycle after done rises. On an idle port a DN_RELEASE is on
link_dn_valid two cycles after its request. repair_done must rise within
6,000 cycles of reset release with 1,024 memories and 150 records, for
every layout of types and records.

Walk and records
^^^^^^^^^^^^^^^^

The walk ends at an all-zero header, after the fourth pass, where fewer
than 32 bits remain, or at a header whose count runs past the array. A
header that is not all zero always starts a pass, and a majority count of
zero gives a pass of 48 bits. A pass whose count runs past the array is
counted as found and bad. BOOT_STATUS reports what the walk found:

- Passes found counts every pass walked, good or bad.
- Bad passes counts the passes with a wrong CRC or a count that runs past
  the array. Bit 2 is set when there is at least one.
- Records applied counts the records of valid passes that name a spare, as
  the merge takes them in the first load. A record that a later pass
  overrides or that the merge drops as out of order (see below) is counted
  too, and a record that names no spare is not.

A record names a spare only when it names a present cluster (below
N_CLUSTERS), a present memory (below N_MEMS) and a spare that the memory's
type has. Other records are dropped, wherever they stand in their pass. A
row record keeps the low rb bits of its address and a column record keeps
bits [20:13]. Spares that no valid record names are shifted in as zero.

Records must be in key order within a pass. The merge takes a record when
every stream holds one, and its keys must rise. A record whose key is not
above the last one merged can only come from a pass out of order. It is
dropped and its cluster counts as late, so the chain is loaded again, and
when it happens again in the second load the cluster fails the boot.

Chains and links
^^^^^^^^^^^^^^^^

Shifts go to a cluster only between the answer to its OPEN and its
LCH_UPDATE or LCH_CLOSE, and only while its link is ready. A cluster fails
the boot, with its bit in BOOT_CHAIN_ERR, when its OPEN, LCH_UPDATE or
LCH_CLOSE is refused, when the check of its LCH_UPDATE fails (see `Marker
and update`_), when it has a late record in the second load, or when its
link is not ready in any cycle after the link wait until its DN_RELEASE has
left the hub, whether or not a command is still owed to it. A failed cluster
gets no DN_RELEASE from the boot, and every other cluster gets exactly one.

Because the port drops a DN_RELEASE that is still waiting when the link is
lost (see `Link status`_), the loader stays busy until each DN_RELEASE it
requested has left or the link of its cluster was lost. The cycle in which
the port acts on an UP_HELLO or a time-out counts as a cycle without a
ready link. A cluster reset that the port acts on after the cluster's
DN_RELEASE has left is a restart after the boot. The cluster ignores that
DN_RELEASE, because it takes no message before its next DN_SYNC, so its
collars stay busy, and only ERR_LINK and LINK_FAULT show the restart (see
`Cluster reset alone`_).

A reset of the hub during boot stops the boot, and it starts again from
the link wait after the reset ends. The link restart closes every open
chain without update, so the chains are loaded again from the start.

Fuse reads go through the fuse controller with one read outstanding. The
walk reads every word from word 0 up to the end of the list, and may read
one word beyond it. Each load reads again every word that holds a record
of a valid pass, so a word shared by two passes is read once per stream.

Timing
^^^^^^

With 1,024 memories of 66-bit segments, 150 records in four passes and two
link stages in each direction, boot takes the figures below. The fuse array
of the unit bench answers four cycles after the strobe and takes a read
every five cycles. Behind the fuse controller a read takes six cycles,
which adds one cycle for each of the 234 reads.

============================== ========= ======================================
Step                           Cycles    Source
============================== ========= ======================================
link ready                     42        LINK_DRAIN and the DN_SYNC round trip
walk                           about 600 120 words, about five cycles each
records before the start       480 to    every record merged, or the store
                               650       nearly full
shift                          4,255     marker and 2,112 data bits, two
                                         cycles apart
update and release             16        LCH_UPDATE round trip, DN_RELEASE
total, worst layout            5,558     unit_boot stuck_enable in make test
============================== ========= ======================================

Every budget case of unit_boot (make test) measured the figures below, in
cycles from reset release to repair-done. Each case runs at two link stages
in each direction under its own name, and again at none and at four under
that name with _s0 or _s4 added, with the same seed, so the layout and the
records are the same at each count. Each case loads every healthy chain
once, and a case with several boots gives the range over them.

========================= ================ ================ ================
Case                      0 stages         2 stages         4 stages
========================= ================ ================ ================
budget_1, budget_2        5,380 and 5,398  5,388 and 5,406  5,396 and 5,414
budget_mixed              5,468            5,476            5,484
budget_crowded            5,388            5,396            5,404
budget_types              2,554 and 2,916  2,562 and 2,924  2,570 and 2,932
budget_pr1                5,362            5,370            5,378
budget_pr2                5,488            5,496            5,504
budget_pr3a, budget_pr3b  5,494 and 5,490  5,502 and 5,498  5,510 and 5,506
budget_one_cluster        5,268            5,276            5,284
budget_four_passes        5,548            5,556            5,564
budget_dense_fields       2,592            2,600            2,608
budget_reset              5,488 to 5,494   5,496 to 5,502   5,504 to 5,510
stuck_enable              5,400 to 5,550   5,408 to 5,558   5,416 to 5,566
stuck_enable_high         5,444 to 5,488   5,452 to 5,496   5,460 to 5,504
========================= ================ ================ ================

The unit bench models a link as a delay of one cycle per stage on the link
start and on every command answer, and sends each DN_RELEASE in the cycle
after its request, as an idle port does. Two stages more in each direction add
exactly 8 cycles to every case (4 to the link start and 4 to the
LCH_UPDATE answer). The worst boot, the third of stuck_enable_s4 (collar
31 of cluster 2 stuck at 0), takes 5,566 cycles and leaves 434 of the 6,000.

At the top level the full-size testbench (32 clusters of 32 memories, every
option) places the same 32 memories in every cluster, rotated by one place
per cluster, so the types of one slot differ between clusters and every
chain holds 879 data bits. Its fuse model answers four cycles after the
strobe. With 150 records in four passes it measured the figures below.

========== ============ =========================== ===================
Stages     Test         repair-done after (cycles)  Run by
========== ============ =========================== ===================
0 and 0    boot_accept  3,272                       make boot-full
2 and 2    boot_accept  3,258                       make boot-full
4 and 4    boot_accept  3,320                       make boot-full
0 and 0    boot_reset   3,310 for every reboot      make boot-full
2 and 2    boot_reset   3,316 for every reboot      make boot-full
4 and 4    boot_reset   3,242 for every reboot      make boot-full
========== ============ =========================== ===================

boot_reset writes its 150 records in three passes and resets the chip at
30, 60, 80, 95 and 99 % of a clean boot. The reboot after each reset, and
the boot after a hub reset alone halfway through one, must give the
registers of the model's merge.

The OPEN answers come back during the walk. The start waits for the store,
not for a lead computed in advance. The store and the field registers hold
80 records plus two per cluster, so at 150 records the store fills before
every record is merged only when the records crowd into few clusters.
Those clusters need their records more slowly than the array delivers
them. The store feeds four records a cycle, so it keeps up with 32
clusters that each need a record every ten cycles (5-bit row fields).

Staging
^^^^^^^

At 32 clusters the loader holds 3,973 bits of fuse contents and records.

======================================== ======
Storage                                  Bits
======================================== ======
store, 80 x 24                           1,920
field registers, 32 x 2 x 19             1,216
field being shifted, 32 x 11             352
stream windows, 4 x 64                   256
walk byte window, header and CRC byte    104
stream head keys and last merged key     85
pass record counts, 4 x 10               40
======================================== ======

The chain layout is held apart from the staging. A table of the start
offset of every slot of every cluster (12 bits each, 12,288 bits at full
size) is filled from the type table and TYPE_MAP after reset, and each
cluster has a cursor of 18 bits that follows its chain's fields.

Registers
~~~~~~~~~

All fuse and boot registers read zero, and writes get PSLVERR and
ERR_NOT_BUILT, in a build without fuses. In a build with fuses the
controller answers every access one cycle after it is handed over, so a
fuse or boot register access has 4 wait states.

.. list-table::
   :header-rows: 1
   :widths: 12 16 12 12 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0400
     - FUSE_CTRL
     - W1
     - 0
     - [0] PROGRAM: start a program pass. Reads zero.
   * - 0x0404
     - FUSE_STATUS
     - RO
     - 0
     - [0] busy, [1] the last pass finished, [2] the last pass ended with an
       error, [3] the last pass was refused before any bit was blown,
       [6:4] passes found by the last walk, [15:8] records counted by the
       last pass (255 when more), [28:16] next free bit found by the last
       walk (0 to 4,096), [29] commit_lost: a present cluster's link was not
       ready in the commit window of the last pass (see `Results`_)
   * - 0x0408
     - FUSE_PULSE
     - RW, locked
     - 100
     - [15:0] program pulse width in cycles
   * - 0x040C
     - FUSE_ERR_ADDR
     - RO
     - 0
     - [11:0] bit address of the first bad bit of the last pass (see
       `Programming order`_), [31] valid
   * - 0x0410
     - FUSE_ERR_COUNT
     - RO
     - 0
     - [15:0] bad bits of the last pass
   * - 0x0414
     - BOOT_STATUS
     - RO
     - 0
     - [0] busy, [1] done, [2] a pass had a bad CRC, [3] a chain error,
       [6:4] passes found, [10:8] bad passes, [31:16] records applied
   * - 0x0418
     - BOOT_CHAIN_ERR
     - RO
     - 0
     - Bit c: cluster c failed its boot load

FUSE_STATUS bits [29:1], FUSE_ERR_ADDR and FUSE_ERR_COUNT are cleared when
a PROGRAM write is accepted. The walk, count and error fields then fill in
as the pass goes.

An access in the window gets PSLVERR without an error code when its
address is not in the table above, when it writes a read-only register, or
when it writes FUSE_PULSE while a run, a boot or a pass is busy. A FUSE_CTRL
write with bit 0 clear has no effect and no error. The refusals of a
PROGRAM write are listed in `Program pass`_.

The controller receives whole words without byte strobes, so a FUSE_PULSE
write with PSTRB[1:0] not both set writes zero into the bytes whose strobe
is low.

Locks: the type table, the program, the sections and the budget are locked
from the start of a program pass or boot until it ends, and FUSE_PULSE is
locked while a run, a boot or a pass is busy.

Requests that meet the fuse store
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pass and a boot load never overlap. PROGRAM is refused while the loader
is busy, and the loader starts only when a reset ends, which has already
stopped any pass. The meetings of a pass with START, CTRL.RELEASE, chain
accesses and locked registers are given in `Requests that meet`_. The
fuse-specific cases are below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - PROGRAM during a run, a boot load or a pass, or with a chain opened
       over APB or REGACC open
     - Refused with ERR_BUSY as in `Program pass`_. The test is made in
       the cycle the controller takes the write, so a PROGRAM that overlaps
       the end of a run or boot is either taken or refused. The loader is
       busy from the first cycle after rst_n rises, so a PROGRAM in the
       first access after a reset is refused.
   * - Loader read and a read or pulse of a pass
     - Never together, because PROGRAM is refused while the loader is
       busy and a reset stops a pass before the loader starts. fuse_rd and
       fuse_pgm are never high in the same cycle.
   * - Chain read-out of a pass and a boot load
     - Cannot meet. The chain ports belong to the pass while it is busy and
       to the loader while it is busy.
   * - FUSE_PULSE written while a pass is busy, a pulse in progress included
     - PSLVERR without an error code, no effect. Every pulse of a pass has
       the width FUSE_PULSE held when PROGRAM was taken.
   * - FUSE_CTRL written with [0] clear during a pass
     - No effect and no error
   * - Write to FUSE_STATUS, FUSE_ERR_ADDR, FUSE_ERR_COUNT, BOOT_STATUS or
       BOOT_CHAIN_ERR
     - PSLVERR without an error code, at any time
   * - Fuse or boot register read during a pass or a boot
     - Served with its 4 wait states and never held up by a pulse or a
       fuse read. It returns the fields as they stand (FUSE_STATUS.busy
       reads 1 and the walk, count and error fields fill as the pass goes).
   * - ABORT during a pass
     - No effect, because no run is busy

A reset of one domain during a pass has the outcome below. Only a reset of
the hub, alone or with the rest, ends a pulse early, because the pulse timer
counts clk.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Reset
     - Outcome for the pass
   * - clk reset
     - The pass stops at the first clk edge of the reset, where fuse_pgm
       and fuse_rd fall and the fuse registers return to their reset
       values. What was programmed stays in the array. A header cut off
       before its first 1 bit leaves no pass. Otherwise the walk steps over
       the cut-off pass by the majority count of its header as programmed,
       and the pass is invalid unless the CRC over what was written happens
       to equal the CRC bits already there.
   * - Hub reset alone
     - As for a clk reset, because the fuse controller and the loader take
       the hub's reset. The link start closes any chain a read-out had
       open, without update, and the loader then reloads every chain from
       the array. The collars of every chain whose load passes therefore
       lose the new spares of the cut-off pass.
   * - Cluster reset alone
     - The link goes down as in `Cluster reset alone`_, and the cluster's
       repair state is cleared. A reset that begins before the end of the
       count read-out refuses the pass with ERR_LINK, and nothing is blown,
       unless the reset has ended and the link is ready again when the
       read-out sends LCH_OPEN_NEW. The pass then goes on, and the cluster
       gives no record. A reset that begins later, up to the cluster's
       answer to the LCH_CLOSE of the second read-out, has the complement
       of the CRC programmed with ERR_LINK. If the link is ready again
       when the second read-out opens, the complement is programmed with
       ERR_CHAIN instead when the cluster had records among the n counted,
       and the pass is programmed valid when it had none. A reset after
       that answer also leaves the pass valid, and LCH_COMMIT to the
       cluster is refused with ERR_LINK while its link is down. If the link
       is ready again when LCH_COMMIT is sent, the cluster accepts it, but
       its collars hold no enabled spare, because the reset cleared them
       and neither a run nor an UPDATE can write them during a pass, so
       MG_COMMIT commits nothing there. A reset that begins after the
       count read-out has sent LCH_OPEN_NEW and before the cluster answers
       LCH_COMMIT takes the link down inside the commit window, and so does
       an earlier reset whose link is not ready by then, so
       FUSE_STATUS.commit_lost is set. A pass programmed valid then ends
       with error = 1, refused = 0 and ERR_LINK, whether its LCH_COMMIT was
       refused or accepted, and the next boot loads it. FUSE_STATUS shows
       every outcome as `Results`_ gives it. The cluster's collars stay busy until its repairs are
       loaded again and RELEASE is written. A reset that begins while a
       read-out's LCH_CLOSE commands are answered can give the outcome on
       either side.
   * - Link pipe reset
     - Only with the hub or the cluster (see `Link pipe reset`_). The
       outcome is that of the reset it goes with.
   * - TAP reset (trst_n or Test-Logic-Reset)
     - No effect on the pass, and a pulse in progress keeps its width. A
       PROGRAM write over REGACC that was already handed to the clk domain
       is carried out, and its answer is dropped (see `TAP reset`_).


Diagnosis log
-------------

tj_diag stores up to 512 raw failing words in arrival order. With DIAG set,
only one memory runs at a time in the whole system, and its cluster sends
every failing word of every phase to the log as UP_DIAG. DIAG disables early
exit in the array phase, so an unrepairable memory's log is complete.

The cluster buffers failing words in a 16-word FIFO, and each UP_DIAG takes
five cycles of the upstream link. The phase field is the section that
produced the word (spare, array or verify). In a diagnosis group only, the
march engine holds the next operation while the buffer could not take every
compared read still in flight, counted from the engine's outputs to the
lane register. A failing word on every cycle, as a failing column gives in a
fast-column walk, is therefore slowed to one operation per UP_DIAG but
never dropped, and the words leave in march order. Outside a diagnosis group
the engine never holds, so the operation sequence of `Operation sequence`_
holds exactly. The cluster sends UP_DONE only after the last UP_DIAG of the
group.
What a reset of the hub or of the sending cluster leaves in the log and
in the verdicts is given in `Resets`_ and `Requests that meet`_.

The log fills in arrival order, at up to one word per cycle. Only one
cluster sends in a diagnosis run. If words of several clusters reach the
log in one cycle anyway, the word of the lowest-numbered cluster is handled
as usual, and each of the others is counted in DIAG_COLLIDE and not stored.
Words that arrive when the log holds 512 entries are not stored and are
counted in DIAG_OVERFLOW. Every word that arrives after a clear is therefore
stored or counted exactly once, and DIAG_COUNT + DIAG_OVERFLOW + DIAG_COLLIDE
equals the number of words received. The two counters stop at 2^32 - 1.

A DIAG_CTRL write with [0] set empties the log and zeroes both counters.
Words that reach tj_diag up to the cycle in which the write is executed are
cleared with the log, so a word that arrives during the wait states of that
write may be cleared or kept. Later words are stored from entry 0. START
does not clear the log.

.. list-table::
   :header-rows: 1
   :widths: 12 16 12 12 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0500
     - DIAG_CTRL
     - W1
     - 0
     - [0] CLEAR
   * - 0x0504
     - DIAG_COUNT
     - RO
     - 0
     - [9:0] entries stored (0 to 512)
   * - 0x0508
     - DIAG_OVERFLOW
     - RO
     - 0
     - Words not stored because the log was full, since the last clear
   * - 0x050C
     - DIAG_INDEX
     - RW
     - 0
     - [8:0] entry read by DIAG_DATA, 0 is the oldest
   * - 0x0510 + 4k
     - DIAG_DATA[k]
     - RO
     - 0
     - Entry DIAG_INDEX, word k (k = 0 to 5). Word 0: [9:0] memory number
       (cluster in [9:5]), [11:10] phase (0 spare, 1 array, 2 verify),
       [28:16] port address. Words 1 to 5: failing-bit vector bits
       [32(k-1) +: 32], with bits above 143 zero.
   * - 0x0528
     - DIAG_COLLIDE
     - RO
     - 0
     - Words not stored because another cluster's word arrived in the same
       cycle, since the last clear

A write to a read-only diagnosis register or to an unlisted address from
0x0500 to 0x05FC gets PSLVERR with no ERROR code. In a build without the log
every diagnosis register reads zero, writes get PSLVERR and ERR_NOT_BUILT,
and CTRL.DIAG reads zero.

Reads during capture
~~~~~~~~~~~~~~~~~~~~

Software may read the log while words are still arriving, and a read never
holds up capture. A word reaches tj_diag two cycles after the last beat of
its UP_DIAG at the hub's link input, and it is handled in the cycle after
that.
It is either written into the log RAM whole, in that one cycle, or counted
as an overflow or a collision, and DIAG_COUNT, DIAG_OVERFLOW or DIAG_COLLIDE
includes it from the next cycle. tj_diag takes a register request in one cycle, which is the third
cycle of the APB access phase when no TAP access is being served. A read is
ordered before a word handled in that same cycle, so it sees exactly the
words that reached tj_diag at least two cycles earlier:

- DIAG_COUNT, DIAG_OVERFLOW and DIAG_COLLIDE return their values from before
  the word of that cycle.
- DIAG_DATA compares DIAG_INDEX with DIAG_COUNT once, in that cycle. An entry
  at or above the count returns zero with no error, and this includes an
  entry stored in that cycle or while the read waits.
- A stored entry does not change until the next clear, so a read never
  returns part of an entry, and the six words of one entry read by six
  accesses always belong together, whatever is stored between them. A clear
  between those accesses is the exception. The later ones then read zero, or
  the entry stored at the same index after the clear.

tj_diag answers a request in the cycle after it, so a read of a counter or
of an entry at or above the count has 4 wait states. A DIAG_DATA read of a
stored entry is answered in the third cycle after the request (6 wait
states), or in the fourth when a word is stored in the same RAM bank in the
cycle after the request (7 wait states).
Entries alternate between two banks, so capture delays a read by one cycle
at most.
