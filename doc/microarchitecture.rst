Microarchitecture
=================

Miskolc-SF is a load-balanced Clos cell fabric with split central buffering.
The cell build has n = k = m = 8: eight input modules (IM), eight
central-input modules (CIM), eight central-output modules (COM) and eight
output modules (OM), each 8 x 8, for 64 ports. Between CIM(r) output p and
COM(r) input p sits central point (r,p) with one virtual output-module queue
(VOMQ) per destination OM. The core runs on one clock, and a slot is two
cycles. In every slot each port moves one 64-byte cell as two 256-bit beats,
with its header on a parallel bus.

All sizes come from one configuration struct, ``msf_pkg::cfg_t``. The
package holds three builds.

.. list-table:: Builds
   :header-rows: 1

   * - Build
     - Constant
     - n = k = m
     - Ingress buffer
     - VOMQ depth
     - OM buffer
   * - Cell, 64 ports
     - ``CFG_64``
     - 8
     - 1,024 cells
     - 32
     - 16 banks x 113
   * - Cell, 16 ports
     - ``CFG_16``
     - 4
     - 1,024 cells
     - 32
     - 8 banks x 102
   * - Proof
     - ``CFG_PROOF``
     - 2
     - 16 cells
     - 4
     - 4 banks x 5

Field widths in the structs are fixed for the largest build (6-bit port ids,
3-bit module ids), so every build uses the same types.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Instances
     - Job
   * - Ingress receiver
     - ``msf_ingress_rx``
     - per port
     - AXI4-Stream intake, tuser checks, header build, data SECDED
   * - VOQ buffer manager
     - ``msf_voq_mgr``
     - per port
     - 1,024-cell buffer, 256 VOQs, free list, thresholds, sequence numbers
   * - Ingress scheduler
     - ``msf_ingress_sched``
     - per port
     - credits, hold-down, launchable counts, VOQ pick, launch, plane messages
   * - Slot allocator
     - ``msf_slot_alloc``
     - one, k slices
     - exact VOMQ occupancy, class policy, one grant per port per slot
   * - Clos core
     - ``msf_clos_core``
     - one
     - slot counter, IM, CIM and COM crossbars, request and credit lanes
   * - Time base
     - ``msf_time_tree``, ``msf_time_base``
     - one tree, one leaf per unit instance
     - slot and phase of every unit, through registers of bounded load
   * - VOMQ bank
     - ``msf_vomq_bank``
     - per central point
     - k VOMQs in one cell RAM, service in the scheduled slot
   * - Output module
     - ``msf_om``
     - per OM
     - shared buffer, write-bank allocator, arrival-order queues, reads
   * - Credit scheduler
     - ``msf_credit_sched``
     - per OM
     - request tables, credit and idle-credit grants, credit lanes
   * - Egress
     - ``msf_egress``
     - per port
     - sequence check, error mark, AXI4-Stream output
   * - Registers
     - ``msf_regs``, ``msf_stats``
     - one each
     - APB4 slave, configuration, error log, interrupts, counters

Every unit boundary carries a struct from ``msf_pkg``, passed to the unit as
a type parameter with the package type as default.

Slot schedule
-------------

Throughout, t is a slot number, f = floor(t / k) mod m is the frame number,
IP(i,s) is port s of IM i and OP(j,d) is port d of OM j. The global port
number is i n + s on the ingress side and j n + d on the egress side.

.. list-table:: Connection in slot t
   :header-rows: 1

   * - Stage
     - Connection
   * - IM(i)
     - IP(i,s) to CIM r = (s + t + (f xor i)) mod m
   * - CIM(r)
     - input i to output p = (i + t) mod k
   * - VOMQ(r,p,j)
     - between CIM(r) output p and COM(r) input p, one per OM j
   * - COM(r)
     - input p to OM j = (p - t) mod k

The CIM and COM rotations are those of *Split Buffering in Clos-Network
Switches*, section "Deterministic Cyclic Interconnection Scheduling". The
frame term in the IM rotation makes every input visit every central point
once per k m slots, because for a fixed i the map from f to f xor i is a
bijection. Each IM therefore has its own permutation in a slot. The xor
differs from frame to frame in the diagonal of central points that a
permutation pattern meets, which the plain frame term (s + t + f) keeps for
a whole frame. The xor needs k and m to be powers of two, which every build
has. The functions ``im_to_cim`` (which takes the IM number i),
``cim_to_out``, ``com_to_om`` and ``vomq_wait`` in ``msf_pkg`` are the only
definition of the schedule.

The Clos core builds select tables from these functions at elaboration. It
looks each select up three cycles early, from a count that is loaded from
the slot counter through one or two registers in every cycle, and
registers it twice more inside the crossbar, so no logic lies between the
slot counter and a crossbar within one cycle. The selects that the
crossbars hold, and with them every pipeline offset below, do not depend on
that lead (see the Clos core chapter). Because no count advances from its
own value, a register of the select pipeline that leaves reset late or
takes an upset is right again within a few cycles (section Time base).

VOMQ(r,p,j) is served in the slots with j = (p - t) mod k, and within a slot
the service comes before the arrival. A cell that enters an empty VOMQ from
IM i in slot t leaves in slot t + w(i,j), with
w(i,j) = ((i - j - 1) mod k) + 1. With q cells ahead of it, it leaves in
slot t + w + k q.

Logical slots and pipeline offsets
----------------------------------

Every unit reads the time base ``tb_t`` (slot number and phase) from its
own leaf of the time base tree (section Time base), which shows the value
of the slot counter in ``msf_clos_core`` in every cycle. The slot that the
counter shows is the real slot. The logical slot T of a cell is the slot in which it crosses
IM and CIM, and every schedule rule above is written in logical slots. Each
stage runs a fixed number of real slots behind, given by the constants
below. The slot counter is 10 bits wide and wraps. Because 1,024 is a
multiple of k m, the schedule is continuous across the wrap.

.. list-table:: Pipeline offsets (``msf_pkg``)
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``ALLOC_AHEAD``
     - 6
     - the allocator decides logical slot T in real slot T - 6
   * - ``GRANT_LEAD``
     - 5
     - the grant for T is on the grant bus in real slot T - 5
   * - ``RPT_AHEAD``
     - 7
     - a count report driven in real slot Y is evaluated for logical slot Y + 7
   * - ``ALLOC_INFLIGHT``
     - 2
     - decisions of the last two real slots are not yet in the report used
   * - ``DEQ_LAT``
     - 3
     - a dequeue request in real slot X returns the cell in real slot X + 3
   * - ``VOMQ_IN_OFS``
     - 1
     - the cell of launch slot T is on the VOMQ bank input in real slot T + 1
   * - ``VOMQ_OUT_OFS``
     - 3
     - the cell served in logical slot S is on the bank output in real slot S + 3
   * - ``OM_IN_OFS``
     - 4
     - the cell served in logical slot S is on the OM input in real slot S + 4
   * - ``LANE_LAT``
     - 2
     - a plane message driven in real slot X is at the far end in real slot X + 2

The launch bus of a port carries the cell of logical slot T in real slot T.
A credit word is built for a phase of real slot X but leaves the credit
scheduler from a register one cycle later, and the Clos core carries credit
words in three cycles rather than the four of a request word, so the word
reaches the port in the phase it was built for and ``LANE_LAT`` holds in
both directions.

Time base
---------

Each unit instance that takes the time base (the slot allocator, the VOQ
manager and ingress scheduler of every port, the VOMQ bank of every central
point, and the OM and credit scheduler of every OM) has its own leaf
register, ``msf_time_base``, placed beside it in ``msf_fabric_cell``. The
leaves are fed by a registered tree, ``msf_time_tree``, in which every
register drives at most eight others. The root of the tree is loaded in
every cycle from the slot counter of the Clos core, plus the lead given
below. Every hop from the counter to a leaf is a one-cycle path between two
flops, so no net of the time base spans the fabric, and the unit ports are
those of a single counter. The OM's leaf also masks the OM's events in
phase 1 for the statistics.

.. list-table:: Time base tree
   :header-rows: 1

   * - Build
     - Leaves
     - Registers per level, root first
     - Depth L
   * - Cell, 64 ports
     - 209
     - 1, 4, 27
     - 3
   * - Cell, 16 ports
     - 57
     - 1, 8
     - 2
   * - Proof
     - 17
     - 1, 3
     - 2

The root runs L cycles ahead of the leaves, where L is the number of
registers below the root on the way to a leaf, so it loads the slot
counter's count plus L + 1 cycles. A register at depth d (the root at
depth 0, a leaf at depth L) resets to the count of cycle L - d, that is
slot (L - d) / 2 and phase (L - d) mod 2. Every leaf therefore shows slot 0
and phase 0 in reset, and the count of cycle c in the c-th cycle after
reset, exactly as the slot counter of the Clos core does. No pipeline
offset depends on L.

No register of the tree counts on its own. The slot counter of the Clos
core is the only counter of the time base, and every other register of the
time base, in the tree and in the select lookups of the core, is loaded
from it or from its parent in every cycle. A register whose reset release
misses the recovery time, so that it leaves reset s cycles after the
counter, holds its reset value for s cycles too many and then follows its
parent again. An upset lasts one cycle in the register and moves down by
one register per cycle. The table below gives the bounds, with cycles numbered from 0,
the first cycle after reset. Both are far shorter than the initialization
before ``STATUS.INIT_DONE`` (2,048 cycles), so a late release is over
before a cell can be accepted.

.. list-table:: Recovery of the time base
   :header-rows: 1

   * - Registers
     - Right again after a release s cycles late
     - Right again after an upset in cycle c
   * - Every leaf of the tree
     - cycle s + L + 1
     - cycle c + L + 1
   * - Every crossbar select of the Clos core
     - cycle s + 5
     - cycle c + 5

An upset in the slot counter itself moves the time base of the whole
fabric at once, like an upset in any other single control register. The
tree and its leaves are in the fabric reset domain, and no port or output
reset may reach them. The assertion ``a_time_base_leaves`` at the end of
``msf_fabric_cell`` compares every leaf with the slot counter in every
cycle of every top-level run, and names the first unit whose leaf differs.
It checks the wiring and the reset value of every level. The top-level
runs release every flop in the same cycle, so a late release and an upset
are tested in ``make unit-clos_core`` (see the Clos core chapter).

Cell links
----------

A cell link (``link_t``) carries one beat per cycle. The first beat of a
cell is in phase 0 of the slot with ``sop`` set and the header valid. The
second beat follows in phase 1 with ``sop`` clear. ``vld`` is set on both
beats of a cell or void, and clear on an idle slot. While ``vld`` is low,
``sop``, the header and the beat are ignored. A beat is four 72-bit SECDED
words over 64 data bits each.

The header (``hdr_t``, 67 bits) holds the routing fields twice, each copy
under its own SECDED, and the metadata under a third.

.. list-table:: Header fields
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``vd``
     - 1
     - void: no data, no credit, discarded at the OM
   * - ``drp``
     - 1
     - dropped for a header error on the way; no data, but its credit returns
   * - ``dst``
     - 6
     - output port j n + d
   * - ``src``
     - 6
     - ingress port i n + s
   * - ``cls``
     - 2
     - class, 0 strict, 1 to 3 weighted
   * - ``seq``
     - 16
     - sequence number per (source, destination, class)
   * - ``err``
     - 1
     - uncorrectable data was found on the path

A stage that reads a header decodes both routing copies. It uses copy A if
that copy decodes, else copy B, and counts a header error if neither does.
Single-bit errors are corrected and the header is re-encoded before it
moves on. An uncorrectable metadata code with a good routing copy turns the
cell into a dropped cell (``drp`` set), which keeps its place so that every
count and credit stays exact.

Ingress port
------------

The receiver takes two beats per cell, checks tuser and tlast, builds the
header (both routing copies, ``seq`` zero) and encodes the data. The VOQ
manager admits or drops the cell, assigns the sequence number of its VOQ,
writes it into the buffer and reports the enqueue to the scheduler on
``enq`` (one ``voq_evt_t`` per admitted cell, VOQ = {destination, class}).

The scheduler asks for a cell with ``deq`` (at most one per slot). The VOQ
manager returns the head cell of that VOQ on ``deq_rsp`` exactly
``DEQ_LAT`` slots later, with the data checked and re-encoded and a status:
ok, header error, queue mismatch (destination or class disagree with the
VOQ), or empty. The cell leaves the VOQ in every case but empty. The
scheduler launches a void in place of any cell whose status is not ok.

Slot allocator and hold-down
----------------------------

Every slot, each port reports ``cnt_rpt_t``. For every (OM j, class c) it
holds the number of launchable cells and launchable flows, and for each
depth step s from 1 to ``HOLD_DEPTH`` (2) the number of held flows that may
enter a VOMQ of s cells, with their credited cells. A cell is launchable
when it holds a credit and its flow is released. A flow is one VOQ, that is
one (destination, class) of the port. The report driven in real slot Y
counts the grants received up to real slot Y - 1 and evaluates the holds
for logical slot Y + ``RPT_AHEAD``.

.. list-table:: Count report per (OM, class) (``lcnt_t``, 10 bits)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``cells``
     - 2
     - credited cells of released flows, saturating at 3
   * - ``flows``
     - 2
     - released flows with a credited cell, saturating at 3
   * - ``step_flows[s]``, s = 1 to ``HOLD_DEPTH``
     - 2 each
     - held flows with a credited cell whose least admissible occupancy is
       s or less, saturating at 3
   * - ``step_cells``
     - 2
     - credited cells of the flows in ``step_flows[HOLD_DEPTH]``, saturating
       at 3

The allocator holds the exact occupancy of all k m k VOMQs, counted from the
grants. When it decides logical slot T it first applies that slot's
services, then for every port (i,s) looks at central point
r = ``im_to_cim(i, s, T)``, p = (i + T) mod k, the same central point that
the cell path uses. A pair (j, c) is feasible for released flows when

* the reported cells, less the port's grants to (j, c) in the last
  ``ALLOC_INFLIGHT`` decisions, are above zero,
* the reported flows, less the port's grants to (j, c) with q of one or more
  in the last ``ALLOC_INFLIGHT`` decisions, are above zero, and
* q of VOMQ(r,p,j) is below the VOMQ depth, and
* if q is one or more, the reported flows less those grants with q of one or
  more are at least two.

The last rule keeps a lone flow out of a VOMQ that already holds cells,
because its hold of 1 + k q slots would cost it more than waiting for an
empty VOMQ in a later slot. Another flow of the same pair can use the slot
without that cost. The slot-level model (``make perf``) gives the hot-spot
pattern 0.56 of offered without the rule and 1.00 with it.

A pair is also feasible for held flows when q of VOMQ(r,p,j) is between 1
and ``HOLD_DEPTH``, ``step_flows[q]`` less the port's grants to (j, c) with q
of one or more in the last ``ALLOC_INFLIGHT`` decisions is above zero, and
``step_cells`` less all its grants to (j, c) in those decisions is above
zero. The report does not yet show the hold of a grant in flight, so at a
port whose report shows cells or ``step_cells`` for exactly one OM, a pair
is also feasible
for held flows when its latest grant in the last ``ALLOC_INFLIGHT``
decisions carried q0 of 1 to ``HOLD_DEPTH``, q of VOMQ(r,p,j) is between
q0 and ``HOLD_DEPTH``, and its cells and ``step_cells``, less all its
grants in those decisions, are above zero. The flow of that grant has the
key T0 + k q0 with T0 one or two slots before T, so T + k q > T0 + k q0
for every q of at least q0, whatever k is. The port checks the key at the
pick as for every held flow, so a wrong guess costs a void. The rule is
kept to ports with one OM, because at other ports a lone flow that keeps
following stays in VOMQs that hold cells and meets shallower ones (hot
spot in one class at 64 ports, performance model chapter). When no pair of a port
passes either rule set, a lone flow may still enter a VOMQ of at most one
cell, provided the port reports at least three launchable flows.

Because other ports can keep a VOMQ occupied for as long as they like, these
rules alone could leave a lone flow waiting without bound. An age override
prevents that. A pair that stays ready (cells and flows left after the
grants in flight) without a grant is aged within 48 decisions. Each port
designates one aged class-0 pair and one aged pair of classes 1 to 3,
round-robin, and a designated pair whose VOMQ is below the depth is granted
ahead of the other pairs of its classes, whatever its q. Only the VOMQ limit
and the in-flight subtraction still apply to it, and class 0 stays strict.
A ready class-0 pair is therefore granted within 48 + k decisions and a pair
of classes 1 to 3 within 48 + 3 k decisions, not counting decisions in
which the port's designated pair meets a full VOMQ, nor, for classes 1 to 3,
decisions that grant the port class 0. At 64 ports that is 56 and 72
decisions. A credited, launchable flow is granted within n (48 + k + 2) and
n (48 + 3 k + 2) such decisions, 464 and 592 at 64 ports, because the port
picks among the flows of a pair round-robin. The slot allocator chapter
gives the exact rule and the scenario that exercises it.

Among feasible pairs class 0 goes first. Classes 1 to 3 share the rest by
weighted round-robin with the programmable weights. Within the chosen class
the OM with the shortest VOMQ wins. Among VOMQs of equal occupancy the one
with the shortest wait w(i,j) wins, so the port takes the earliest
departure T + w + k q that its feasible pairs offer. For a port of IM i,
w(i,j) differs for every OM j, so no tie is left. The grant
(``grant_t``: OM, class, q) goes out on the grant bus in real slot
T - ``GRANT_LEAD``, and the allocator adds the cell to VOMQ(r,p,j).

The wait decides which ports fill a VOMQ that its OM has just served. The
IM with w = k reaches it in the slot of the service, the IM with w = 1 in
the last slot before the next one. A port that has several flows for the
OM can enter the VOMQ at any depth, and with the wait it prefers a VOMQ
that is served soon, so it leaves a VOMQ that was just served to the IMs
that reach it later. A lone flow, which the rules above keep to empty
VOMQs, then finds them empty more often when its IM reaches them late. With
ties taken round-robin, ports of the IMs with long waits filled those VOMQs
first, and a hot spot whose every input sends half its load to output
(u + N / 2) mod N in one class delivered 0.79 of offered in the slot-level
model at 16 ports, against 1.00 with the wait. A lone flow at an IM that
reaches the VOMQs last before their service gains less, and the
performance model chapter gives such a case.
The ranking only chooses among feasible pairs, so the order argument below
does not change.

Each flow has the key L = T + k q of its last cell, whose departure from the
central stage is L + w. The flow is released at slot T' when T' > L. A held
flow (T' <= L) may still enter a VOMQ of occupancy q' when
1 <= q' <= ``HOLD_DEPTH`` and T' + k q' > L, because its cell then leaves in
T' + w + k q', after its predecessor. Its least admissible occupancy at T'
is floor((L - T') / k) + 1. This refines the rule of *Split Buffering in
Clos-Network Switches*, section "In-Sequence Cell Forwarding Policy", with
the exact q returned with the grant. A lone flow that entered a VOMQ of one
cell can thus follow into the next VOMQ of one or two cells in the
following slots, where the reference rule stops it for 1 + k slots.

When the grant for logical slot T reaches the port, the port picks, by
round-robin, one VOQ of (j, c) whose head cell is credited and whose flow is
either released at T or held and admissible at the granted q. It sets the
key L = T + k q. Order therefore rests on the port alone, and a stale report
costs a void, never an order error. A held flow only enters VOMQs of at
most ``HOLD_DEPTH`` cells, so every key it sets is at most
k ``HOLD_DEPTH`` slots ahead, and no key lies more than 31 k = 248 slots
ahead of the slot, well inside the 1,024-slot wrap. The ingress scheduler
chapter describes how the port keeps the steps of every hold without a
compare per VOQ.

If no VOQ qualifies, or the cell comes back with a bad status, the port
launches a void for (j, c) in slot T. The void occupies its VOMQ entry and
service slot like a cell, so the allocator's counts and every departure slot
stay exact. The OM discards and counts it.

Request and credit plane
------------------------

Each output keeps at most ``credit_cap`` credited cells outstanding (128 at
most), and the outputs of an OM share its buffer, so nothing behind the VOMQs
can refuse a cell.

Ports ask for credits and outputs grant them over the request and credit
plane, which rides the slot schedule beside the cell path. In real slot X,
port IP(i,s) drives one request word per cycle toward OM (i + X) mod k,
which receives it in slot X + ``LANE_LAT``, and OM j drives one credit word
per cycle to each port of IM (j - X) mod k. Each port therefore meets each
OM once every k slots in each direction, and a meeting carries two words.
Both ends keep modular 12-bit cumulative counters (requested, returned, idle
used and idle returned at the port, granted and parked at the OM). A word
carries increments of whole groups of n counters, one per output of the OM,
or the absolute value of one group, so a lost or corrupted word only delays
traffic until the counter's next absolute value. A receiver applies a change
only within the range that the sender could have reached, and discards and
counts any other change as a plane error.

When a cell is enqueued and its VOQ has no cell waiting for a credit, the
port uses the idle credit it holds for the output, if any. Otherwise the
cell is requested. Each output's credit scheduler issues at most one credit
per slot, class 0 first, classes 1 to 3 by weighted round-robin and sources
round-robin within a class, and parks one idle credit at a source when no
request waits. A port returns an idle credit that it has held unused for
``idle_ret_time`` slots while the output is starved, and the credited cells
of a VOQ whose head has not launched for ``credit_hold_time`` slots. Until
then an output holds back a source with more than a quarter of its cap
while none of that source's cells has reached the egress for 64 slots,
and it bounds the credits that sources hold beyond what their recent take
reports account for: at half the cap over all sources, and at a quarter
of the cap over the sources that are silent or whose counts do not
return to zero. Recent takes count only while they keep coming, and a
source with no take for 8 to 16 slots counts with all its credits. A
held-back source still gets one credit for each take. Ports starved by
strict priority, whether or not their cells flowed just before, therefore
hold together about half of an output's cap and ``credit_cap`` / 32 + 1
credits each besides. At 16 ports that leaves the other sources at least
about 50 of the 128 credits whatever the number of starved ports, and at
64 ports about 20 or more starved ports at one output leave the others
too few (see the known issues).

The revised plane chapter specifies the word format, the counters, the
range checks, the loop bound and both ends in full.

Output module
-------------

The OM receives up to m cells per slot from the COMs. Voids are discarded
and counted. Dropped cells free their credit and are discarded. Every other
cell is written into the shared buffer and queued in arrival order for its
output.

Each cell gets a planned departure slot, the later of its earliest read slot
and one after the previous plan of its output. The write-bank allocator gives
each arrival of the slot a bank that no other arrival of the slot uses and
that has a free row. A bank with no read in a slot can take a second write.
Among those banks it prefers one that holds no other cell planned to leave in
the cell's slot, then the emptiest. Each bank holds 113 rows at ``CFG_64``,
the least for which every arrival finds a bank (the OM unit chapter gives the
argument), while the credits still limit the buffer to 1,024 cells. The bank
size is the larger of ``om_bank_rows`` and that bound. An arrival that can
only use a bank already holding a read of its slot takes it, and its output
leaves the plan when that cell comes due.

The OM reads a planned cell into the egress FIFO of its output only while the
egress reports room (``rdy``). If a planned read finds no room, the output
leaves the plan. Its cells are then read in spare bank cycles, and the OM
reports the output as stopped until its queue is empty, so that its credit
scheduler issues nothing in that time. When the queue empties the output
returns to the plan.

The credit scheduler paces each output by its egress port, which reports the
cells it holds and every cell that leaves it. While the egress holds at most
4 cells the output issues a credit in every slot it may. Above that it
earns one credit for each cell that leaves the port, so the credit rate
follows the egress rate and the plan is fed no faster than the port drains.
Cells that a slow port cannot take wait at their ingress ports. The OM unit
chapter, section Throughput under egress backpressure, gives the figures
that follow.

The egress port also reports the source of every cell it takes from the OM.
Each output counts, per source, the credits it has issued whose cells the
egress port has not yet taken, and gives its credit to a source below the
share of ``CREDIT_SHARE`` (8 after reset) ahead of one at or above it, so
that an output's credits spread over more ports. Class 0 stays strict, and
bounds on the grants a weighted class can be passed over and on the wait of
a source keep the class weights and every source served. The credit
scheduler chapter, section Issuing credits, gives the rules.

Egress
------

The egress keeps the next expected sequence number per (source, class). A
cell with the expected number, or a later one, is delivered, and a later one
is logged as a gap and marked in tuser. A cell with an older or repeated
number is dropped and counted. A number is older when it lies in the half of
the 16-bit space behind the expected one. A cell whose ``err`` bit is set, or
whose data fails SECDED at the egress, is delivered with the error mark in
tuser.

Zero-load latency
-----------------

The table follows a lone cell whose port holds an idle credit for its
output, from its first beat at the ingress to its first beat at the egress.
Stages set by a pipeline offset are exact. The others are taken from the
unit chapters, and w is the VOMQ wait of 1 to k slots.

.. list-table:: Zero-load path
   :header-rows: 1

   * - Stage
     - Cycles
     - Set by
   * - receiver, both beats and the header build
     - 3
     - ``msf_ingress_rx``
   * - buffer write and enqueue report
     - 3 to 4
     - ``msf_voq_mgr``, slot alignment
   * - credited cell counted in the report
     - 2
     - ``msf_ingress_sched``
   * - report to launch
     - 14
     - ``RPT_AHEAD``
   * - launch to VOMQ bank
     - 2
     - ``VOMQ_IN_OFS``
   * - VOMQ wait, read and COM
     - 2 w + 6
     - ``vomq_wait``, ``VOMQ_OUT_OFS``, ``OM_IN_OFS``
   * - OM write, planned read and egress FIFO
     - 12
     - ``msf_om``
   * - egress output register
     - 2 to 3
     - ``msf_egress``
   * - total
     - 44 + 2 w to 46 + 2 w
     -

That gives 46 to 54 cycles at k = 4 and 46 to 62 cycles at k = 8, against
the requirement of 80. The verification chapter, section Measurements,
gives the figures that ``make latency`` measures.
