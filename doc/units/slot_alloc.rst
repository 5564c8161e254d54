Slot allocator
==============

The slot allocator (``msf_slot_alloc``) decides, for every ingress port and
every logical slot, which (OM j, class c) pair may launch a cell. It holds
the exact occupancy of all k m k VOMQs, counted from its own grants, and
returns each grant with the occupancy q that the cell will find. The port
uses q for the hold-down of the flow.

The block is built from k slices (``msf_alloc_slice``), one per IM, each with
n port deciders (``msf_alloc_port``) and one occupancy block
(``msf_alloc_occ``) that holds the slice's column, adds the slot's grants
and takes the next column from the neighbouring slice. The slice itself
contains only these instances, and the allocator's own level holds only the
logical slot, the row shifts and the wiring between slices. In logical slot T, slice i serves the
ports of IM i, which all reach CIM output p = (i + T) mod k. Slice i therefore
holds the occupancy of column p, that is the VOMQs (r, p, j) for every r and
j. After the slot the column moves to slice i - 1, which uses it in T + 1.
The register of slice i at position s holds the row r that port s of IM i
reaches in the current slot, so each port decider reads a fixed register and
no row multiplexer sits in the loop. Because the IM rotation
(s + t + (f xor i)) mod m depends on i, the row a column holds at position s
depends on the slice that holds it. When the column moves from slice i + 1
to slice i, its rows shift by
``im_to_cim(i, 0, T + 1)`` - ``im_to_cim(i + 1, 0, T)`` modulo m, so every
slice has its own shift. The shifts and the row and column offsets are
constant tables built at elaboration from the ``msf_pkg`` schedule
functions and indexed by the low bits of the logical slot and the slice
number, so no modulo operator acts on a signal.

The occupancy block of slice i also drives ``occ_o`` for CIM output
column p = i. Each block puts its own column in row order, and the block of
column p registers the row-ordered column of the slice that holds p in the
slot. Every leaf that needs the age tick or a read-out select registers its
own copy from the same next value, which the allocator's own level computes
from the logical slot. The copies are therefore equal in every cycle, and no
flop of the allocator's own level drives more than one leaf.
An elaboration check stops the simulation if a schedule does not fit this
scheme.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``tb_i``
     - in
     - ``tb_t``
     - time base, real slot and phase
   * - ``weight_i``
     - in
     - 3 x 8
     - weights of classes 1 to 3, 0 acts as 1
   * - ``cnt_i``
     - in
     - P x ``cnt_rpt_t``
     - launchable cells and flows, and the depth steps of held flows, per
       (OM, class) of every port (``lcnt_t``). Entries of OMs k and above
       are ignored
   * - ``grant_o``
     - out
     - P x ``grant_t``
     - grant per port: valid, OM, class, q
   * - ``occ_o``
     - out
     - m x k x k x 6
     - occupancy of VOMQ(r, p, j) at index [r][p][j]
   * - ``occ_slot_o``
     - out
     - 10
     - logical slot of ``occ_o``

Timing
------

The allocator decides logical slot T in real slot T - 6 (``ALLOC_AHEAD``).
It uses the reports ``cnt_i`` as registered at the end of real slot T - 7,
which the ports evaluated for logical slot T. The grant for T is on
``grant_o`` for both cycles of real slot T - 5 (``GRANT_LEAD``). In the same
real slot ``occ_o`` holds the occupancy after the service and the grants of
T, and ``occ_slot_o`` holds T. Both stay stable for the two cycles of the
slot.

``weight_i`` is read in the second cycle of real slot T - 6, when the class
pointer is advanced for the decision of T. A weight written in the first
cycle of that slot therefore already counts for that decision.

The reset is asynchronous and clears every occupancy, the report and
recent-grant registers, the class pointer, the ages, the designated
pairs with their pointers and the grant bus. After
reset no grant is valid until the ports report cells.

Decision rule
-------------

When it decides slot T, the allocator first serves every VOMQ scheduled in
T (VOMQ(r, p, j) with j = (p - T) mod k loses one cell if it holds any), and
only then counts the slot's arrivals. Port IP(i, s) meets central point
r = ``im_to_cim(i, s, T)``, p = ``cim_to_out(i, T)``, the central point
that the cell path uses. Let q(j) be the occupancy of VOMQ(r, p, j) at that
moment. A pair (j, c) is feasible for a released flow when all of the
following hold:

* the reported cells of (j, c) exceed the port's grants to (j, c) in the
  last two decisions (``ALLOC_INFLIGHT``),
* the reported flows of (j, c) exceed the port's grants to (j, c) with q of
  one or more in the last two decisions,
* q(j) is below ``CFG.vomq_depth``,
* q(j) is zero, or the reported flows of (j, c) exceed those grants by at
  least two.

The last rule keeps the only launchable flow of a pair out of a VOMQ that
holds cells, because the flow would then be held for 1 + k q slots. A pair
with more than one flow still takes such a VOMQ, since another flow can
launch while the first one is held.

A pair is also feasible for a held flow when all of the following hold:

* q(j) is between 1 and ``HOLD_DEPTH`` (2),
* the reported ``step_flows[q(j)]`` of (j, c) exceed the port's grants to
  (j, c) with q of one or more in the last two decisions,
* the reported ``step_cells`` of (j, c) exceed the port's grants to (j, c)
  in the last two decisions.

At a port whose report shows cells or ``step_cells`` for exactly one OM, a
pair is also feasible for a held flow when all of the following hold:

* the latest of the port's grants to (j, c) in the last two decisions
  carried q0 of 1 or 2,
* q(j) is at least q0 and at most ``HOLD_DEPTH``,
* the reported cells and ``step_cells`` of (j, c) together exceed the
  port's grants to (j, c) in the last two decisions.

The report does not show the hold of those grants yet, and the key of the
granted flow admits it at any q of at least q0 in every later slot. The
count of the last condition is taken over the pair, so in a pair of two or
more flows the follow can be granted for a flow whose key does not yet
admit it, and the port then launches a void (design review row A6).

Such a pair joins the pairs of the first rule set, so the fallback below is
not used while it exists. The port checks the hold-down rule again against
the granted q and launches a void if no flow qualifies, so a stale report
costs a slot, never the order.

When no pair of the port is feasible under these rules, the allocator falls
back to the pairs that meet the first two rules and whose q(j) is at most
``LONE_Q_MAX`` (1), provided the port's report of the previous real slot
lists at least ``FALLBACK_FLOWS`` (3) launchable flows summed over all
(OM, class) entries of OMs 0 to k - 1. The fallback uses a slot that would
otherwise go unused, and its hold of 1 + k slots costs little while other
flows of the port are ready. A port with fewer flows, or a lone flow facing a
deeper VOMQ, still waits for an empty VOMQ. The class and OM choice below
then runs over the fallback pairs. The performance model (``make perf``)
shows what both rules gain, and its chapter gives the figures.

Among the feasible pairs, class 0 wins. Otherwise a weighted round-robin
pointer over classes 1 to 3 picks the class. The pointer starts at class 1
after reset. The first class with a feasible pair, searched from the
pointer in the order 1, 2, 3, 1, wins. A class that wins while the pointer
is on it uses one of its ``weight_i`` grants, and the pointer moves to the
next class once the weight is used up. A class that wins while the pointer
is elsewhere takes the pointer and uses its first grant. Class 0 grants
leave the pointer alone.

Within the class the OM with the smallest q(j) wins. Among OMs of equal
q(j) the one with the smallest wait w(i, j) = ((i - j - 1) mod k) + 1 wins,
that is the OM whose VOMQ at the port's central point is served first. The
waits of IM i differ for every OM, so the order is total and fixed per IM
(``IM`` parameter of ``msf_alloc_port``). The grant carries q = q(j), and
q(j) grows by one.

A port always receives at most one grant per slot. The allocator does not
see launches, so a port that reports cells it does not launch (a void) still
fills its VOMQ entry, exactly as the VOMQ bank counts it.

Age override
~~~~~~~~~~~~

The second-flow rule, the fallback limits and the shortest-VOMQ ranking can
each keep a pair waiting while other ports keep its VOMQs occupied. The age
override bounds that wait. A pair (j, c) of a port is *ready* in a decision
when it meets the first two rules above, that is when its reported cells and
flows exceed its grants in flight.

Every pair of every port has a two-bit age. The age of a pair that is not
ready, or that is granted, returns to 0 at the end of the decision. The age
of a pair that is ready and not granted grows by one at the end of every
decision of a logical slot T with T mod 16 = 0 (``AGE_TICK``), and stops at
3. A pair of age 3 is *aged*. A pair that waits through 48 consecutive
decisions is therefore always aged, and one that waits through 32 never is.

Each port designates at most one aged class-0 pair and at most one aged pair
of classes 1 to 3. A designated pair keeps its designation while it stays
aged. When it is granted or stops being ready, the next aged pair of its
group is designated at the end of the same decision, round-robin from the
one after the last designated pair. The class-0 group has k pairs in OM
order, and the weighted group has 3 k pairs ordered by class, then OM.

When the designated class-0 pair is ready and its VOMQ q(j) is below
``CFG.vomq_depth``, it replaces every other pair of class 0. When the
designated weighted pair is ready and its VOMQ is below the depth, it
replaces every pair of classes 1 to 3. The class pick and the ranking then
run as above, so class 0 still wins over a designated weighted pair, and a
designated weighted pair wins whenever no class-0 pair is feasible. An
override grant updates the class pointer like any other grant.
Only the VOMQ limit and the in-flight subtraction can hold back a designated
pair. A lone flow granted this way may enter a VOMQ of up to 31 cells and is
then held for 1 + k q slots by its port.

Wait bound
~~~~~~~~~~

Count the decisions in which a pair is ready and not granted, starting
again from zero whenever it is granted or not ready. A decision is not
counted for a pair when the designated pair of its group is ready and held
by a full VOMQ. For classes 1 to 3 a decision in which the port is granted
class 0 is not counted either, because class 0 is strict. With these
counts the allocator guarantees the following.

.. list-table:: Wait bound of a ready pair
   :header-rows: 1

   * - Class
     - Most counted decisions without a grant
     - k = 8
     - k = 4
   * - 0
     - 48 + k - 1
     - 55
     - 51
   * - 1 to 3
     - 48 + 3 k - 1
     - 71
     - 59

A pair is aged after at most 48 counted waits. At most k - 1 (or 3 k - 1)
other pairs are designated before it, and each designation ends in the
first counted decision, because a designated pair that is ready and has
room is granted there. The pair is then granted in its own first counted
decision as the designated pair.

The port picks the VOQ of a granted pair round-robin among its launchable
VOQs, so a flow that stays credited and launchable is picked within n grants
of its pair. After each grant the pair may look not ready for up to
``ALLOC_INFLIGHT`` decisions. A launchable flow is therefore granted within
n (48 + k + 2) counted decisions in class 0 and n (48 + 3 k + 2) in classes 1
to 3, that is 464 and 592 at 64 ports and 216 and 248 at 16 ports.

The VOMQ limit is never overridden, so the bound counts only decisions in
which the designated pair has room. At 64 ports the credit cap keeps at most
1,024 cells bound for one OM in its 64 VOMQs of 32 places. A port meets each
of them once in 64 slots, and a VOMQ loses at most one cell in 8 slots, so
full VOMQs of that OM in 35 consecutive meetings would hold at least 1,030
cells and voids. At 16 ports the 16 VOMQs of an OM can all be full, and how
long a port then waits for room depends on the credit schedulers.

A scenario that shows the override at the top level is a port whose only
launchable flow goes to OM j while every other port keeps the VOMQs of OM j
at two cells or more with three or more flows each. The port then reports one
flow, so neither the second-flow rule nor the fallback lets it into a VOMQ,
and without the override it waits for an empty VOMQ that never comes. With
the override it is granted within the bound above each time its hold has
ended. The hostile phase of the unit test below drives this case with
reports alone and grants each lone flow about once every 48 decisions.

Pipeline and critical path
--------------------------

Each decision takes the two cycles of a real slot, and the loop from
occupancy to grant to occupancy closes within them. Every register in the
loop is written at the end of one of the two cycles, so each cycle is one
register-to-register path.

.. list-table:: Work per cycle of real slot T - 6
   :header-rows: 1

   * - Cycle
     - Registers read
     - Logic
     - Registers written
   * - phase 0
     - pair flags, column registers, class pointer, designated pairs
     - feasibility of the 4 k pairs, override of the designated pairs, class
       pick, pairwise occupancy ranking, one-hot winner
     - winner, class, valid
   * - phase 1
     - winner, column registers, class pointer, weights, ages, designated
       pairs
     - q and OM encoding, column plus winners, row rotation, service of the
       next slot, class pointer arithmetic, ``occ_o`` map, age steps,
       round-robin pick of the next designated pairs
     - grant bus, last grant, pair flags of the next slot, column
       registers of the next slot, class pointer, ``occ_o``, ages,
       designated pairs

The phase 0 path is the longer one. It starts at a column register and
runs through the 6-bit comparisons of q(j) against the depth and against
zero, the AND that forms each feasible bit, the select between the
second-flow and fallback sets, the select of a designated pair, the k-input
OR per class, the priority pick over class 0 and the weighted pointer, a four-way multiplexer
of the chosen class's feasible bits, and the (k - 1)-input AND that forms
each winner bit, into the winner register. The comparisons of the
k (k - 1) / 2 OM pairs of a row depend on the column registers and on
constants of the waits only,
so they run in parallel with the feasibility and class logic. The in-flight
subtraction is off the path. In phase 1 each port decider compares the
next slot's report with the grants that will then be in flight (the
decision of the slot and the one before it) and registers four flags per
pair: a released cell and flow left, a second released flow left, and a
held flow admissible at one and at two cells. Phase 0 reads only those
flags and the occupancy.
At k = 8 this comes to roughly 17 gate levels.

The phase 1 path starts at the winner register and runs through the 6-bit
increment of the granted VOMQ, the wire to the previous slice, the m-way
row rotation and the saturating 6-bit decrement of the VOMQ served in the
next slot, into the column registers. The ``occ_o`` map hangs off the same
incremented columns through two rotations and is registered, so it adds
area but no loop delay. The row rotation sits in the occupancy block of the
slice that holds the column, and the slice rotation in the occupancy block
of the column's own CIM output.

The gate-level estimates above come from reading the RTL. The block
synthesis figures are in the timing chapter.

Assertions
----------

The RTL checks that the winner is one-hot or empty and matches its valid
bit, that a granted VOMQ is below its depth, that no column register exceeds
the depth, that the class pointer is never class 0, and that the time base
alternates its phase and advances the slot by one every two cycles. For the
override it checks that each designated pair is one-hot or empty, that a
designated class-0 pair with room wins, and that a designated weighted pair
with room wins unless class 0 does. Each port also counts the decisions of
every pair as defined under the wait bound, and an assertion fails when a
count passes 48 + k - 1 in class 0 or 48 + 3 k - 1 in classes 1 to 3.

Unit test
---------

Two tests run the same testbench, ``tb_slot_alloc``, against a reference
model of the allocator written in the testbench.

.. list-table::
   :header-rows: 1

   * - Target
     - Top
     - Build
     - Ports
   * - ``make unit-slot_alloc``
     - ``tb_slot_alloc``
     - ``CFG_16`` (n = k = m = 4)
     - 16
   * - ``make unit-slot_alloc64``
     - ``tb_slot_alloc64``
     - ``CFG_64`` (n = k = m = 8)
     - 64

The 16-port build exercises every rule. The 64-port build adds the full
width of the class and rank logic and the eight-step row rotation.

The model keeps the occupancy of every VOMQ(r, p, j) in a plain array and
applies the decision rule above slot by slot. It writes the IM rotation
(s + t + (f xor i)) mod m out from the schedule table and uses the CIM and
COM functions of ``msf_pkg``, so a row read by the wrong IM shows as a
mismatch of q or of ``occ_o``. It keeps the ages, the designated pairs and the
counts of the wait bound per pair, and stops the test when a count passes
the bound. It does not copy the rotating columns, the tables
or the pairwise ranking of the RTL. Every slot the testbench compares
every grant (valid, OM, class and q) and all k m k entries of ``occ_o`` with
``occ_slot_o`` against the model, and checks that the grant bus and
``occ_o`` hold over the second cycle. The model decides slot T in real slot
T - 6 from the report that the testbench drove in real slot T - 7 and
expects the grant in real slot T - 5, so a grant or a report sampled one
cycle early or late fails the comparison. The slot counter starts 200 slots
before its wrap and wraps several times in a run. The seed is fixed
(0x5107A110).

.. list-table:: Test phases
   :header-rows: 1

   * - Phase
     - Slots
     - Stimulus
     - Must reach
   * - ties
     - 60
     - one cell and one flow in class 1 for every OM
     - a decision between equal occupancies
   * - one cell
     - 40
     - one cell and one flow in class 2 for OM 1
     - a pair blocked by a cell grant in flight
   * - one flow
     - 80
     - three cells and one flow in class 3 for OMs 0 and 2
     - a pair blocked by the second-flow rule, a lone flow kept out because
       the port reports only two flows, and no fallback grant
   * - two flows
     - 80
     - three cells and two flows in class 3 for OMs 0 and 2
     - a pair blocked by a held flow in flight
   * - limit
     - 400
     - three cells and three flows in class 0 for OM 0
     - a pair blocked at the VOMQ depth, and an occupancy of 32
   * - drain
     - 300
     - no reports
     - every VOMQ empty
   * - weights 1/2/4
     - 400
     - random reports in classes 1 to 3
     - a move of the class pointer
   * - weights 0/3/1
     - 400
     - random reports in all classes
     - class 0 chosen over a feasible weighted class
   * - hold-down
     - 2,600
     - port models with VOQs, the key L = T + k q modulo the slot counter,
       the depth steps of held flows and voids, with every flow's departure
       T + w + k q checked to grow
     - a hold across the counter wrap, and a void
   * - random
     - 4 x 250
     - random reports, masks and weights 0 to 7 in every slot
     - a cell entering a VOMQ in the VOMQ's own service slot
   * - before reset, after reset
     - 2 x 450
     - random reports, a reset in the first (then the second) cycle of a
       slot, random reports again
     - a counter wrap after each reset
   * - weights 128/1/255
     - 600
     - random reports in classes 1 to 3
     -
   * - drain, lone flows
     - 300 + 120
     - no reports, then three cells and one flow in class 2 for OMs 0, 1
       and 3
     - a lone flow granted into a VOMQ of one cell, and a lone flow kept out
       of a deeper VOMQ
   * - hostile
     - 1,200
     - feeders (port 0 and every port outside IM 0) report three cells and
       three flows in class 0 for OMs 1 and 2 while the VOMQ they meet holds
       fewer than 6 cells. Ports 1 to 3 report lone flows: (OM 1, class 1) at
       port 1, (OM 1, class 0) and (OM 2, class 3) at port 2, and
       (OM 2, class 2) at port 3, which also reports three flows of
       (OM k - 1, class 0) in about half of the slots
     - each of the four lone flows granted at least 10 times, and an override
       grant of each group into a VOMQ of two cells or more
   * - drain, held flows
     - 300 + 2,000
     - no reports, then port models at 20 percent load in classes 0 and 1,
       mostly lone flows
     - a grant under the held-flow rule, and a held flow picked by its port
       into a VOMQ of one or two cells

In the fixed, random and hostile phases the depth steps are zero and the reports are never followed by launches,
as with ports that launch voids. The allocator must count every grant all
the same. In the random phases the report entries of OMs k to 7 carry
random values, which the 16-port build must ignore. Each phase ends with a report line of the rule counters, and the
test stops with ``$fatal`` at the first phase that misses its goal or after
any mismatch.

Build options
~~~~~~~~~~~~~

Both ``tb.f`` files pass ``--unroll-count 1`` to Verilator. Unrolled, the
loops of the port deciders and of the model make the C++ of the 64-port
build several times larger and its compile at ``-O2`` many minutes longer.
The model also
clears its arrays with loops rather than aggregate assignments, and every
phase runs through a single slot task, because Verilator expands an
aggregate assignment element by element and inlines a task at every call.
With ``JOBS=2``, ``make unit-slot_alloc`` builds in 102 s and ``make
unit-slot_alloc64`` in 412 to 463 s.
