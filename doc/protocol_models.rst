Protocol models
===============

Two Murphi models check the protocols that the RTL must keep exact: the
request and credit plane, and the slot allocator with the port pipeline
that feeds it. Both are written for rumur. ``make model`` runs every
configuration through ``dv/murphi/run.sh``, which generates each verifier
with two threads, compiles it with ``cc -O2 -mcx16`` and stops it after five
minutes. The script fails on any error, on a verifier that does not finish,
on a cover that is not reached and on a missing tool. The three known
counterexamples below must reproduce with exactly their error message, so a
change in behaviour also fails the run. They are searched on one thread,
because with two threads the first error found can differ between runs.
``make model`` is not part of CI.

Request and credit plane
------------------------

``dv/murphi/plane.m`` models one output, its credit scheduler and the
ingress ports that send to it. Each port has one VOQ per class and an
ordered request lane to the OM, and the OM has an ordered credit lane back
to each port. Both ends keep the cumulative counters of the
microarchitecture (requested, returned, idle used and idle returned at the
port, granted and parked at the OM) and copies of the far end's counters.

The model contains the following steps, each as an independent rule:

* a cell is enqueued and either takes the port's idle credit (idle used) or
  is requested,
* the OM grants a credit to a (source, class) with pending requests below
  the cap, or parks an idle credit when no request waits,
* the port credits its oldest uncredited cells and returns any grant beyond
  them at once,
* a credited cell launches, and later leaves the OM, which frees its credit,
* a port returns a held idle credit, or returns the granted credits of a VOQ
  and requests them again (the credit-hold return),
* a VOQ is flushed, dropping its cells and returning their granted credits,
* a sender sends an increment of one changed counter or the absolute value
  of the next counter in its rotation, with at least one absolute message in
  every ``RESYNC`` messages,
* a message is lost on either lane.

Counters are 3 bits wide and start two steps before the wrap, so every run
crosses it. Idle used is the exception. It starts at 0 in the passing runs,
because the OM adds it into the range check of returned credits, and a sum
of cumulative counters that crosses the wrap is a separate fault (known
issue 4).

The OM applies a change of the returned counter of (source, class) only up
to granted (that class) plus idle used less returned (that class). A change
beyond that is discarded, as in the RTL, and the OM keeps its copy until the
next absolute value. With ``DISCARD_ERROR`` set (the default) a discarded
change is an error unless a message has been lost, because without a loss
the protocol itself produced it. With ``DISCARD_ERROR`` clear the model only
records the discard and relies on the conservation invariant and the
liveness check to show that the credit still comes home.

.. list-table:: Plane checks
   :header-rows: 1

   * - Check
     - Form
   * - never more than the cap outstanding
     - the OM's outstanding count is a range 0 to ``CAP``
   * - no credit leaked for good
     - invariant: outstanding equals the credits held by cells at the ports,
       held idle, in the fabric, granted or parked but not yet seen by the
       port, and returned but not yet seen by the OM
   * - a lost message only delays
     - liveness: from every state, a state with no cell left and at most
       ``IDLE_LIMIT`` credits outstanding can be reached
   * - no deadlock
     - rumur's stuck-state check, with a no-op rule enabled only in the
       drained state
   * - unexpected messages
     - a change of granted above requested at the port, a discarded change
       of returned with no message lost, a change of idle used or idle
       returned above the idle credit held at the OM, and a requested count
       that moves backwards, are errors
   * - idle credits
     - invariant: at most one idle credit per port, as each end counts it

A change that a receiver does not expect is an error in the model, although
the RTL discards and counts it. The model loses messages but never corrupts
them, so such a change can only come from the protocol itself.

.. list-table:: Plane configurations (``make model``)
   :header-rows: 1

   * - Run
     - Ports
     - Classes
     - Lane depth
     - Other limits
     - Result
   * - ``plane_classes``
     - 1
     - 2
     - 1
     - 2 cells, 1 loss, 1 flush, 1 hold return, 2 parks
     - passes, 4,112,969 states, 154 s
   * - ``plane_lane``
     - 1
     - 1
     - 2
     - as above
     - passes, 1,365,717 states, 50 s
   * - ``plane_sources``
     - 2
     - 1
     - 1
     - 1 cell per port, 2 parks, no loss, flush or hold return
     - passes, 1,500,932 states, 60 s
   * - ``plane_flush_idle``
     - 1
     - 2
     - 1
     - flush also drops cells riding an idle credit, discards allowed
       (``DISCARD_ERROR`` 0)
     - passes, 4,693,783 states, 144 s
   * - ``plane_return_race``
     - 1
     - 2
     - 1
     - as ``plane_flush_idle`` with ``DISCARD_ERROR`` 1
     - known issue 3
   * - ``plane_bound_wrap``
     - 1
     - 2
     - 1
     - idle used starts two steps before the wrap (``IUSE_START`` 6)
     - known issue 4
   * - ``plane_port_reset``
     - 1
     - 2
     - 1
     - port 0 may reset its counters once
     - known issue 2

The cap is 2, so the idle limit is 1. Every pass reaches each of the covers
that its configuration allows (output at its cap, a cell on an idle credit,
an idle credit returned, a lost message, a flush, a credit-hold return, two
ports holding credits at once, and in ``plane_flush_idle`` a discarded
returned change). The times are from ``make model`` with two threads on a
shared machine. Under heavier load the longest run, ``plane_classes``, took
219 s, so the margin to the five-minute limit is small.

Decisions made for the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The starved bit and the two timers are not modelled. A port may return its
  idle credit, or hold-return its granted credits, at any time, which covers
  every setting of ``idle_ret_time`` and ``credit_hold_time``.
* The class policy and the round-robin are replaced by a free choice among
  the eligible (source, class) pairs.
* A flush drops the uncredited cells and returns the granted credits of the
  VOQ. Requests already sent stay with the OM, and the credits later granted
  for them are returned at once on arrival.
* An absolute message is sent whenever the rotation allows it, not only
  every ``RESYNC`` messages. Absolute messages to a receiver whose copies
  already match are left out, because such a message cannot change anything.
* The OM checks idle used, idle returned and requested changes in addition
  to the returned check of the microarchitecture. You may want the RTL to do
  the same, because each of these catches a restarted counter.

What the plane model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The full size of two ports with two classes each runs past five minutes, so
it is split into the runs above. No single run has two ports, two classes
and message loss together, and the two-port run has no loss, flush or
credit-hold return. A lane with two messages in flight (an absolute behind
an increment) is only checked with one class. The model has one output, so
the sharing of the OM buffer by the outputs of an OM is not covered, nor is
the output stop while it is off the plan. Corruption of a message is
modelled as its loss, which is what the SECDED check turns it into.
The passing runs start idle used at 0, so none of them crosses the wrap of
the returned bound (``plane_bound_wrap`` does, and fails). Every discarded
returned change is a plain error in every run except ``plane_flush_idle``, so
only that run shows that the next absolute value repairs a discard.

Allocator and port pipeline
---------------------------

``dv/murphi/pipeline.m`` steps the fabric one real slot at a time at
n = k = m = 2 with the offsets of ``msf_pkg`` (``GRANT_LEAD`` 5,
``ALLOC_AHEAD`` 6, ``RPT_AHEAD`` 7, ``ALLOC_INFLIGHT`` 2). Within a real
slot Y the steps run in this order:

#. The VOMQ bank handles logical slot Y. It serves every VOMQ scheduled in
   Y, then writes the cells and voids launched in Y.
#. Each port advances its launch pipe.
#. Each port drives its report for logical slot Y + 7 (cells not yet taken
   by a grant, saturating at 3, of flows not held at Y + 7). The grant that
   arrives in Y is not yet counted.
#. Each port takes the grant for logical slot Y + 5. It launches the next
   cell of the flow and records the release slot T + 1 + k q, or launches a
   void if the flow has no cell or is held.
#. The allocator applies the services of logical slot Y + 6, then grants
   each port the feasible OM with the shortest VOMQ, after subtracting its
   grants of the last two decisions from the report of slot Y - 1.

Cells arrive between slots at any time, and a waiting cell may be dropped
before its grant, which stands for a header error or a flush between count
and grant. The schedule is that of ``msf_pkg`` with a 4-bit slot counter,
which wraps every 16 slots and so crosses the wrap inside holds. Release
slots are compared modulo the counter with a valid bit, as in the RTL.

.. list-table:: Pipeline checks
   :header-rows: 1

   * - Check
     - Form
   * - order per flow
     - at every service the cell's sequence number is the next of its flow,
       and no two cells of one flow leave in the same slot
   * - VOMQ limit
     - no cell or void is written into a VOMQ that holds ``DEPTH`` entries
   * - allocator and VOMQ counts agree
     - every arriving cell or void finds exactly the q of its grant in the
       bank
   * - progress
     - liveness: from every state, a state in which every offered cell has
       left the central stage can be reached (``pipeline_choice`` only)

.. list-table:: Pipeline configurations (``make model``)
   :header-rows: 1

   * - Run
     - Traffic
     - VOMQ depth
     - Result
   * - ``pipeline_order``
     - IP(1,0) sends 2 cells to OM 0, each other port 1 cell to OM 0, no drops
     - 3
     - passes, 1,547,168 states
   * - ``pipeline_choice``
     - IP(1,0) sends 2 cells to OM 0 and 1 to OM 1, one drop
     - 3
     - passes, 33,968 states

The covers show that a VOMQ reaches its limit, that a grant finds two cells
ahead of it, that two ports share a VOMQ, that voids are launched and that a
flow with a cell waiting is held at its grant.

The checks were tested against faults in a copy of the model. With the
release slot set to T + 1 (no k q) the order check fails in
``pipeline_order``. With the allocator serving the wrong logical slot the
count check fails. With the hold and the in-flight subtraction both removed
the order check fails.

Decisions made for the pipeline model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* There is one class and one output per OM, so a flow is one VOQ and the
  port's choice within (j, c) is trivial. Classes change which pair wins,
  never the offsets, and credits are taken as granted.
* Ties between OMs of equal occupancy are broken by a free choice that is
  the same for every port in a slot, in place of the round-robin pointer.
* The bank handles logical slot T in real slot T. The fixed transport delays
  ``VOMQ_IN_OFS``, ``VOMQ_OUT_OFS`` and ``OM_IN_OFS`` shift every cell alike
  and are left out.
* A report counts the waiting cells of a flow only while the flow is not
  held at the evaluated slot, and then counts the flow once.

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only k = 2 is checked, with at most five cells in a run. The progress
check runs in ``pipeline_choice`` only, because its proof takes most of the
five minutes in ``pipeline_order`` on a loaded machine. With more cells, or
with the OM choice and the queue-building traffic together, a run passes
five minutes, which is why the two configurations are separate. Classes and
their weights, credits, the OM and the egress are not modelled. The slot
counter is 4 bits wide, so the longest hold of the RTL (249 slots against
1,024) is not reproduced, only the wrap itself.

Findings
--------

The hold-down release slot only matters once a cell sees two or more cells
ahead of it. With q of at most 1 the in-flight subtraction alone keeps the
next cell of a flow back for the two decisions that could overtake it.
At k = 2 a q of 2 needs three other cells into one VOMQ within four slots
and a flow from IM 1, whose cells arrive between services. Directed order
tests must build that occupancy, or a fault in the release slot goes
unseen.

A flushed cell that rides an idle credit returns its credit through the
returned counter of its class. The OM now accepts a returned change up to
granted plus idle used less returned, so the credit comes home.
``plane_flush_idle`` shows it with every discard allowed: conservation holds,
and from every state the credits drain to the idle level. Under the earlier
rule (granted less returned) the same run left the credit outstanding for
good, which was counterexample 1.

The rule has two faults of its own. The first is known issue 3
(``plane_return_race``). A port sends its pending counters in round-robin
order, so the returned change of a flushed idle-credited cell can reach the
OM before the idle used change that makes room for it. The OM discards the
change and counts a plane error although no message was lost. The next
absolute value of returned repairs the copy once idle used has arrived, so
the credit is only delayed, but the plane error count of a fault-free fabric
is no longer zero. The shortest case is:

* state: one port, no cells, nothing outstanding,
* messages: the OM parks an idle credit and the port sees it, a class-0 cell
  takes it (idle used plus 1), the VOQ is flushed (returned(0) plus 1), and
  the port sends the returned increment before the idle used increment,
* expected: the OM applies the return, whatever the order of the two
  counters,
* observed: the change exceeds granted(0) plus idle used less returned(0),
  which is 0 as the OM sees it, so it is discarded and counted.

Either a port sends a pending idle used of an output before any returned
counter of that output, or the OM bounds the change by counters it owns
(granted plus parked less returned), which do not wait for a message. A
bound made of cumulative counters still wraps, as the next case shows.

The second is known issue 4 (``plane_bound_wrap``). Granted, idle used and
returned are cumulative 12-bit counters, so the bound is their sum modulo
4,096. Granted less returned grows by one for every cell that launches on a
granted credit, and idle used by one for every cell that launches on an idle
credit. Once that sum for one (source, output, class) passes a multiple of
4,096 the bound falls to a few credits, and a legitimate return larger than
that is discarded. If no later grant of that class raises the bound, as after
a flush, the credit stays outstanding for good. The shortest case, with 3-bit
counters and idle used starting at 6, is:

* state: one port, no cells, granted(0), returned(0) and idle used at 6, so
  the bound is 6,
* messages: a class-0 cell is requested and flushed, the OM parks an idle
  credit, a new class-0 cell takes it (idle used 7, seen by the OM), the OM
  grants the earlier request (granted(0) 7), and the port, which has no
  uncredited cell, returns the grant at once (returned(0) plus 1),
* expected: the OM applies the return,
* observed: the bound is 7 plus 7 less 6, which wraps to 0, so the return is
  discarded and the credit stays outstanding.

The granted less returned term of the earlier rule has the same exposure,
found by reasoning, after about 4,096 cells of one (source, output, class)
launch on granted credits. Adding idle used only makes the sum wrap sooner. A
bound that does not grow with traffic is needed, for example the credits
the OM counts as held by that source for that output.

A port that resets its counters alone breaks the plane. This is known issue
2 (``plane_port_reset``). The first case found is:

* state: one port with a cell enqueued in each class, the class-0 VOQ
  flushed,
* messages: the port sends requested(0) plus 1, resets, and then sends the
  absolute requested(0) of its restarted counter,
* expected: the OM's copy follows the port without inventing requests,
* observed: the absolute value lies below the OM's copy, which the OM reads
  as a backward move (with 12-bit counters, as about 4,095 new requests).

In the same run the port also reads the OM's granted counter as beyond its
restarted requested counter and discards every later grant, and every credit
that the port held at the reset stays outstanding at the OM. The fabric has
no per-port reset handshake yet. One is needed that clears, or rebases, the
OM's copies and counters for that port and gives back its outstanding
credits.

Known issues
~~~~~~~~~~~~

Counterexample 1 (the idle credit of a flushed cell leaks) no longer occurs
with the returned rule above. Its run, ``plane_flush_idle``, now passes.

.. list-table::
   :header-rows: 1

   * - Issue
     - Run
     - Reason
   * - 2. port reset corrupts the plane
     - ``plane_port_reset``
     - no reset handshake, so restarted counters are read as huge changes
   * - 3. returned change ahead of its idle used
     - ``plane_return_race``
     - the range check of returned reads the OM's copy of idle used, which
       can lag behind the port's returned counter
   * - 4. returned bound wraps
     - ``plane_bound_wrap``
     - the bound is a sum of cumulative modular counters, so it can fall
       below a legitimate return
