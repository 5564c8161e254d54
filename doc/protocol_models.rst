Protocol models
===============

Two Murphi models check the protocols that the RTL must keep exact: the
request and credit plane, and the slot allocator with the port pipeline
that feeds it. Both are written for rumur. ``make model`` runs every
configuration through ``dv/murphi/run.sh``, which generates each verifier
with two threads, compiles it with ``cc -O2 -mcx16`` and runs it under a
3 GB memory cap, stopping it after five minutes. The script fails on any
error, on a verifier that does not finish, on a cover that is not reached
and on a missing tool. ``make model`` is not part of CI.

Each fix that the models check has a constant that switches it off, and
``make model`` also runs the counterexample, or the faulty variant that the
fix rules out, with the fix switched off. Such a run must stop with exactly
its expected error message, so a fault that no longer shows, or shows
differently, also fails the run. These runs search on one thread, because
with two threads the first error found can differ between runs.

Request and credit plane
------------------------

``dv/murphi/plane.m`` models one OM with ``NOUT`` outputs, its credit
schedulers and the ingress ports that send to it, with the word format and
the port restart of the revised plane chapter (sections "Request and credit
plane" and "Port restart"). The model checks the plane as specified there,
including the open count and the port restart, which the RTL does not build
(Findings). Each port has
one VOQ per (output, class) and an ordered request lane to the OM, and the
OM has an ordered credit lane back to each port. Both ends keep the
cumulative counters in groups of ``NOUT`` counters (requested, returned, idle
used and idle returned at the port, granted and parked at the OM), their
values last sent, and copies of the far end's counters. The OM also keeps
the open count O(s,d) of every (source, output).

A meeting is two words sent together from one snapshot. Word 0 carries two
increment fields. Word 1 carries two more, or the absolute value of the
next group in the sender's rotation. Each field takes the first group with
a pending change by the pick order of the specification (idle used first,
then requested and returned round-robin at the port, granted and parked
round-robin at the OM), and carries a delta of at most ``DMAX`` per
output, so a larger change stays pending. The receiver applies field A
before B and word 0 before word 1, with the range checks of the
specification. The ``RET`` and ``IRET`` changes of one word are bounded
together by O(s,d). Every word carries the epoch and the link state.

The model contains the following steps, each as an independent rule:

* a cell is enqueued and either takes the port's idle credit for its output
  (idle used) or is requested,
* an output grants a credit to a (source, class) with pending requests below
  the cap, or parks an idle credit when no request waits,
* the port credits its oldest uncredited cells and returns any grant beyond
  them at once,
* a credited cell launches, reaches the OM, and later leaves it, which frees
  its credit and lowers O(s,d),
* a port returns a held idle credit, or returns the granted credits of a VOQ
  and requests them again (the credit-hold return),
* a VOQ is flushed, dropping its cells and returning their credits through
  the returned counter of the class, idle-credited cells included,
* a sender sends a meeting of increments, or a meeting with an absolute
  word, with at least one absolute meeting in every ``RESYNC``,
* a word is lost on either lane (with ``LOSS_DRAIN`` set, only a request
  word and only while port 0 waits for the absolute rotation),
* port 0 restarts once: it sends ``STOP``, waits for ``STOPPED`` and for its
  cells to leave the central stage, drops its cells and returns every credit
  and idle credit it holds, waits until every group has been sent absolute
  since its last change, toggles its epoch, restarts its counters at zero,
  sends ``CLEAR``, and runs again once ``CLEARED`` arrives,
* the OM takes the first ``CLEAR`` word of the toggled epoch, adopts the
  epoch and clears what it keeps for the port, and once the port's cells
  queued in the OM have left, it subtracts the port's remaining O(s,d) from
  the outstanding counts and answers ``CLEARED``.

Counters are 3 bits wide and start two steps before the wrap, idle used
included, so the returned bound and the counters cross it in every run.

.. list-table:: Plane checks
   :header-rows: 1

   * - Check
     - Form
   * - never more than the cap outstanding
     - each output's outstanding count is a range 0 to ``CAP``
   * - no credit lost or counted twice
     - invariant, per output: outstanding equals the cells in the central
       stage and in the OM, the credits held by cells at the ports, the idle
       credits held, the credits granted or parked but not yet seen by the
       port, and the returns not yet seen by the OM
   * - open count
     - invariant, per (source, output): O(s,d) equals that source's share of
       the sum above
   * - conservation across a restart
     - the same invariants, in which a port whose epoch differs from the
       OM's copy counts, against the counters it had at the toggle, the
       credits it left behind. When the OM frees the residue, it must equal
       those credits, and with ``CLEAR_RECLAIM`` switched off the OM must
       find none of them at ``CLEAR``.
   * - a lost word only delays, and a restart completes
     - liveness: from every state, a state with every port and the OM in
       ``RUN``, no cell left and at most ``IDLE_LIMIT`` credits outstanding
       per output can be reached
   * - no deadlock
     - rumur's stuck-state check, with a no-op rule enabled only in the
       drained state
   * - unexpected words
     - a change outside the range check of its counter with no word lost, a
       word of a foreign epoch while no restart is open, a link state that
       the receiver's state does not allow (``RUN`` to a stopped OM,
       ``STOPPED`` to a running port, ``CLEARED`` before the port cleared,
       ``RUN`` before ``CLEARED``), and a ``CLEAR`` in the old epoch are
       errors
   * - idle credits
     - invariant: at most one idle credit per port and output, as each end
       counts it

A change that the specification discards and counts is an error in the model
when no word has been lost, because the model never corrupts a word and such
a change can then only come from the protocol itself. After a loss the
model records the discard and relies on the invariant and the liveness
check.

Two constants switch the fixes of the port restart off. ``CLEAR_EPOCH``
set to 0 makes the OM discard a ``CLEAR`` word whose epoch differs from its
copy, which was the receive rule before review row P3. ``CLEAR_RECLAIM`` set
to 0 makes the OM keep the restarted port's open counts outstanding, which
was the restart before review row P2. Both are 1 by default, as the
specification is written.

.. list-table:: Plane configurations (``make model``)
   :header-rows: 1

   * - Run
     - Ports, outputs, classes, cap
     - Other limits
     - Result
   * - ``plane_outputs``
     - 1, 2, 1, 1
     - 2 cells, 1 flush, 2 parks, no loss
     - passes, 1,034,486 states, 149 s
   * - ``plane_classes``
     - 1, 1, 2, 2
     - 2 cells, 1 loss, 1 flush, 1 park
     - passes, 922,586 states, 77 s
   * - ``plane_sources``
     - 2, 1, 1, 2
     - 1 cell per port, counters one step before the wrap, 1 park per port,
       no loss or flush
     - passes, 1,107,560 states, 156 s
   * - ``plane_return_race``
     - 1, 1, 2, 2
     - 2 cells, 1 flush, 2 parks, no loss
     - passes, 641,363 states, 56 s
   * - ``plane_bound_wrap``
     - 1, 1, 1, 2
     - as ``plane_return_race``
     - passes, 138,484 states, 9 s
   * - ``plane_restart``
     - 1, 1, 1, 2
     - one restart, 2 cells, 1 flush, 2 parks, no loss
     - passes, 1,557,458 states, 118 s
   * - ``plane_port_reset``
     - 1, 1, 1, 2
     - as ``plane_restart``, ``CLEAR_EPOCH`` 0
     - fails as expected, 660,986 states, 97 s
   * - ``plane_restart_lossy``
     - 1, 1, 1, 2
     - one restart, 2 cells, 1 park, 1 loss, no flush
     - passes, 692,440 states, 44 s
   * - ``plane_restart_loss``
     - 1, 1, 1, 2
     - as ``plane_restart_lossy``, ``CLEAR_RECLAIM`` 0
     - fails as expected, 22,562 states, 1 s
   * - ``plane_restart_residue``
     - 1, 1, 1, 3
     - one restart, 2 cells, 1 park, no flush, 1 request word lost during
       the rotation wait (``LOSS_LANE`` 1, ``LOSS_DRAIN`` 1)
     - passes, 416,353 states, 26 s
   * - ``plane_residue_leak``
     - 1, 1, 1, 3
     - as ``plane_restart_residue``, ``CLEAR_RECLAIM`` 0
     - fails as expected, 85,244 states, 4 s
   * - ``plane_restart_reclaim``
     - 1, 1, 1, 2
     - one restart, 1 cell, counters one step before the wrap, 1 park,
       1 loss, no flush
     - passes, 99,501 states, 4 s

The times are wall-clock times of one ``make model`` run, with two
threads for the passing runs and one for the others. ``plane_port_reset``
must fail the liveness check,
``plane_restart_loss`` must stop with "OM: restarted port leaves credits
outstanding", and ``plane_residue_leak`` with "OM: restarted port leaves
the credits of a lost absolute return outstanding", an error the model
raises only when an absolute word of returns was lost during the rotation
wait.

Every run except ``plane_outputs`` has one output.
Every pass reaches each cover that its configuration allows: an output at
its cap, both outputs holding credits (``plane_outputs``), a cell on an
idle credit, an idle credit returned, a lost word, a flush, a counter past
the wrap, a change held back by the delta limit (except
``plane_restart_reclaim``, where one cell cannot make it), two ports holding
credits at once (``plane_sources``), a restart completed, a word of a
closed epoch discarded and ``CLEARED`` waiting for the port's cells in the
OM (the restart runs), a non-zero residue freed (the restart runs with a
loss) and an absolute word of returns lost during the rotation wait
(``plane_restart_residue``).

Decisions made for the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The starved bit and the timers are not modelled. A port may return its
  idle credit, or hold-return its granted credits, at any time, which
  covers every setting of ``idle_ret_time`` and ``credit_hold_time``.
* The class policy and the round-robin over sources are replaced by a free
  choice among the eligible (source, class, output).
* Deltas saturate at ``DMAX`` of 1 in place of 15, so a change of two
  already needs a second field. The counters are 3 bits wide in place of
  12, and the requested check allows a new copy up to half the modulus
  above granted.
* Meetings are sent at any time rather than one per frame, and a meeting
  that would carry nothing new (no pending change, no out-of-step copy at
  the far end, no link state to report) is left out, because it cannot
  change the receiver. Idle words are therefore never sent, and the
  all-zero codeword is not modelled.
* A lane holds one meeting (two words). An absolute word may go in any
  meeting, so every ``resync_interval`` is covered.
* The wait of 1 + 32 k slots after the last launch is modelled as a wait
  for the port's cells to leave the central stage. The wait for one full
  absolute rotation is modelled per group: a group counts once it has been
  sent absolute since its last change, or when the OM's copy already equals
  it, since its absolute could then change nothing.
* The port toggles its epoch only while no credit word is on its lane,
  because the rotation of 20 meetings outlasts any word in flight. Without
  this rule the model let the port take ``STOPPED`` from word 0 of a
  meeting, drain and toggle before word 1 arrived, and a grant in word 1
  was then discarded as a word of the closed epoch. The open count frees
  such a credit too, but the rule keeps the runs with ``CLEAR_RECLAIM``
  switched off to the faults that the RTL timing allows.
* While the residue is open, the OM's link state stays ``STOPPED`` in the
  new epoch. It has nothing new for the port then, so no word is sent in
  that time, and a ``STOPPED`` word reaching a port in ``CLEAR`` would be
  an error. The specification does not say what the OM sends while it
  waits for the port's cells.
* A port in restart launches nothing, and its dropped cells return their
  credits through the returned counter of their class, as for a flush.
* Outputs and sources share one OM, so the handshake to several OMs is
  modelled with one. The sequence numbers are not modelled.

What the plane model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two outputs with two classes, two ports with loss, one class with a
credit-hold return and two parks, and a restart with two cells, a flush,
two parks and a loss each run past five minutes, so the model is split into
the runs above. No run has a credit-hold return (``HOLD_BUDGET`` is 0), and
every run treats a discard with no word lost as an error, so none shows a
discard repaired by the next absolute value. No single run has two outputs
and message loss, or two ports and a flush, a loss or a restart. The
restart runs with a loss have no flush. The returned bound by O(s,d) is
checked only against a correct port, so a faulty port that returns credits
it does not hold is not modelled. The model has one OM, so the restart
handshake across k OMs, the sharing of the OM buffer by its outputs and
the output stop while it is off the plan are not covered. Corruption of a
word is modelled as its loss, which is what the SECDED check turns it into.
The egress sequence restart is not modelled.

Allocator and port pipeline
---------------------------

``dv/murphi/pipeline.m`` steps the fabric one real slot at a time at
n = k = m = 2 with the offsets of ``msf_pkg`` (``GRANT_LEAD`` 5,
``ALLOC_AHEAD`` 6, ``RPT_AHEAD`` 7, ``ALLOC_INFLIGHT`` 2), the IM rotation
(s + t + (f xor i)) mod m and the refined hold of the revised chapter
(section "Slot allocator and hold-down") with ``HOLD_DEPTH`` 2, as the RTL
builds them. Within a real slot Y the steps run in this order:

#. The VOMQ bank handles logical slot Y. It serves every VOMQ scheduled in
   Y, then writes the cells and voids launched in Y.
#. Each port advances its launch pipe.
#. Each port drives its report for logical slot Y + 7. A flow released at
   Y + 7 counts its cells not yet taken by a grant (saturating at 3) and
   itself as a flow. A held flow counts in ``step_flows[s]`` for every s
   from its least admissible occupancy floor((L - T) / k) + 1 up to
   ``HOLD_DEPTH``, and its cells in ``step_cells``. The grant that arrives
   in Y is not yet counted.
#. Each port takes the grant for logical slot T' = Y + 5. It launches the
   next cell of the flow if the flow is released at T', or if it is held
   and 1 <= q <= ``HOLD_DEPTH`` and T' + k q > L for the granted q, and
   then sets the key L = T' + k q. Otherwise it launches a void.
#. The allocator applies the services of logical slot Y + 6, then grants
   each port the OM with the shortest VOMQ among the pairs that either rule
   of the revised chapter makes feasible, after subtracting its grants of
   the last two decisions from the report of slot Y - 1. It reads the VOMQ
   of the central point ``im_to_cim`` gives for the port's IM.

Cells arrive between slots at any time, and a waiting cell may be dropped
before its grant, which stands for a header error or a flush between count
and grant. The slot counter is 4 bits wide and wraps every 16 slots, so it
crosses the wrap inside holds. Keys are compared modulo the counter with a
valid bit, and a key's valid bit clears in the slot after L.

Three constants switch parts of the revision off. ``HOLD_RULE`` 1 admits a
held flow also into an empty VOMQ (q of 0), and ``HOLD_RULE`` 2 admits it
into a VOMQ of 1 to ``HOLD_DEPTH`` cells without the test T' + k q > L.
``ALLOC_XOR`` 0 makes the allocator read the central point of the rotation
(s + T + f), while the cell path keeps the xor, which is the fault of
review row P1.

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
   * - modular compare
     - at every grant to a held flow, L - T' is below k (``DEPTH`` - 1),
       the model's form of the bound of 31 k slots
   * - progress
     - liveness: from every state, a state in which every offered cell has
       left the central stage can be reached (``pipeline_choice`` only)

.. list-table:: Pipeline configurations (``make model``)
   :header-rows: 1

   * - Run
     - Traffic and switches
     - VOMQ depth
     - Result
   * - ``pipeline_order``
     - IP(1,0) sends 2 cells to OM 0, each other port 1 cell to OM 0, no
       drops
     - 3
     - passes, 1,547,360 states, 117 s
   * - ``pipeline_choice``
     - IP(1,0) sends 2 cells to OM 0 and 1 to OM 1, one drop
     - 3
     - passes, 33,968 states, 6 s
   * - ``pipeline_hold_empty``
     - as ``pipeline_order``, ``HOLD_RULE`` 1
     - 3
     - fails as expected, 706,195 states, 58 s
   * - ``pipeline_alloc_row``
     - as ``pipeline_order``, ``ALLOC_XOR`` 0
     - 3
     - fails as expected, 27,280 states, 2 s

``pipeline_hold_empty`` must stop with "flow out of order at the COM" and
``pipeline_alloc_row`` with "allocator and VOMQ bank disagree on
occupancy". The times are from the same ``make model`` run as the plane
times.

The covers show that a VOMQ reaches its limit, that a grant finds two cells
ahead of it, that two ports share a VOMQ, that voids are launched, that a
flow with a cell waiting is held at its grant and that a held flow enters a
VOMQ that holds cells by the refined rule.

Three faults that are not switches of the model were run on earlier
copies of it, and each was caught. With the release slot set to T + 1 (no
k q) the order check fails in ``pipeline_order``. With the allocator
serving the wrong logical slot the count check fails. With the hold and the
in-flight subtraction both removed the order check fails.

Decisions made for the pipeline model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* There is one class and one output per OM, so a flow is one VOQ and the
  port's choice within (j, c) is trivial. Classes change which pair wins,
  never the offsets, and credits are taken as granted.
* A released flow may enter any VOMQ below the depth. The second-flow rule,
  the fallback and the age override of the slot allocator chapter are not
  modelled. Order rests on the port's rule, which the model keeps exact.
* Ties between OMs of equal occupancy are broken by a free choice that is
  the same for every port in a slot, in place of the round-robin pointer.
* The bank handles logical slot T in real slot T. The fixed transport delays
  ``VOMQ_IN_OFS``, ``VOMQ_OUT_OFS`` and ``OM_IN_OFS`` shift every cell alike
  and are left out.
* A key's valid bit clears in the slot after L, in place of the sweep that
  visits one VOQ per slot.

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only k = 2 is checked, with at most five cells in a run. The progress
check runs in ``pipeline_choice`` only, because in ``pipeline_order`` its
proof takes most of the five minutes. With more cells, or
with the OM choice and the queue-building traffic together, a run passes
five minutes, which is why the two configurations are separate. Classes and
their weights, credits, the OM and the egress are not modelled. The slot
counter is 4 bits wide, so the longest hold of the RTL (249 slots against
1,024) is not reproduced, only the wrap itself.

The key test T' + k q > L is never decisive at a VOMQ depth of 3 (see
Findings), and the deeper run it needs did not finish, so no run of
``make model`` checks it. ``HOLD_RULE`` 2 is used only by the search
``pipeline_key_test``, which ``dv/murphi/run.sh`` runs when it is named and
which fails on its time limit.

Findings
--------

The hold-down release slot only matters once a cell sees two or more cells
ahead of it. With q of at most 1 the in-flight subtraction alone keeps the
next cell of a flow back for the two decisions that could overtake it.
At k = 2 a q of 2 needs three other cells into one VOMQ within four slots
and a flow from IM 1, whose cells arrive between services. Directed order
tests must build that occupancy, or a fault in the release slot goes
unseen.

The refined hold keeps order at k = 2 in ``pipeline_order``, and a held
flow does enter a VOMQ that holds cells there. A held flow that may also
enter an empty VOMQ breaks order (``pipeline_hold_empty``): the flow's
first cell enters a VOMQ of two cells at T, so L = T + 4, and its second
cell enters an empty VOMQ before L and leaves ahead of the first. The
allocator reading the central point of (s + T + f) while the cell path
uses the xor is caught at once by the count check (``pipeline_alloc_row``),
which is review row P1.

The key test itself is not decisive at k = 2 with a VOMQ depth of 3. The
report for slot T + 3 is the first to see the key L = T + k q of a grant at
T, and the in-flight subtraction keeps the flow out of the decisions of
T + 1 and T + 2. So the next grant comes at T' >= T + 3, where
L - T' <= k q - 3 <= 1 for q <= 2, and every q' of 1 or more passes the
test. The test decides only from q = 3, which needs a VOMQ depth of 4 and
at least five cells of other ports into one VOMQ in consecutive slots.
A search with the test switched off (``MODEL_LIMIT=600 bash
dv/murphi/run.sh build/murphi pipeline_key_test``, depth 4, two cells from
each of IP(0,0) and IP(0,1), one from IP(1,1), two from IP(1,0) and
``HOLD_RULE`` 2) does not finish in ten minutes on one thread. It explores
about 7.9 million states, with 2.8 million still queued, and finds no
error. At the RTL's depth of 32 the test decides for every q above 1, so
the order of held flows at depth steps rests on the RTL assertion and on
directed tests until a larger model is run.

The vector words keep the plane exact in normal operation. Every credit
is owned exactly once and comes home in ``plane_outputs`` (two outputs, a
flush), ``plane_classes`` (two classes, a flush and a lost word on either
lane) and ``plane_sources`` (two ports), with the counters crossing the
wrap and deltas that saturate. The open count O(s,d) equals each source's
credits in every state of every run, and no word's returns ever exceed it
when no word is lost.

``plane_return_race`` has a flushed idle-credited cell return its credit
through the returned counter of its class, and the returned bound does not
read idle used, so the order of idle used and returned does not matter.
``plane_bound_wrap`` runs with idle used two steps before the wrap, and the
bound cannot wrap. Both runs pass with every discard an error.

The port restart of the specification completes and leaks nothing in
every restart run. With either fix switched off, the former counterexample
comes back.

``plane_port_reset`` (``CLEAR_EPOCH`` 0) fails the liveness check. The
receive rule discards a word whose epoch differs from the receiver's copy
while a restart is open, and the ``CLEAR`` word is exactly such a word, so
the OM never clears and the port waits for ``CLEARED`` for good.

``plane_restart_loss`` (``CLEAR_RECLAIM`` 0) leaks a credit. The trace
found is:

#. The port sends ``STOP``, and the OM parks an idle credit at the port
   before it takes ``STOP`` (outstanding 1).
#. The OM takes ``STOP`` and sends a meeting whose word 0 carries the
   parked increment and ``STOPPED``.
#. Word 0 is lost. The port takes ``STOPPED`` from word 1 and does not
   know of the idle credit.
#. The port drops its cells, returns what it holds, which is nothing,
   toggles its epoch and sends ``CLEAR``.
#. The OM clears its counters for the port with the idle credit still in
   the outstanding count.

``plane_residue_leak`` (``CLEAR_RECLAIM`` 0) leaks a credit when an
absolute word of returns is lost during the rotation wait. The trace found
is:

#. The port holds a granted credit and an idle credit when it takes
   ``STOPPED`` from word 0 of a credit meeting. It drops its cells and
   returns both.
#. Word 1 of that meeting brings a second grant, which the port returns at
   once, since it has no cell left to credit.
#. The port's next meeting carries one ``RET`` and one ``IRET`` increment
   in word 0 and the ``RET`` group, with the second return, in the absolute
   word 1.
#. Word 0 arrives and word 1 is lost. The port counts ``RET`` as sent
   absolute and toggles its epoch, so no later absolute value carries the
   second return.
#. The OM clears its counters for the port with that credit outstanding.

The two fields of word 0 cannot carry three changes, which is why this run
needs a cap of 3.

The trace also shows a gap in the text of the port restart. The port may
take ``STOPPED`` from word 0 of a meeting, and word 1 of the same meeting
can still bring a grant after the port has returned what it held. The
model returns such a grant at once, because the port has no cell left to
credit, but step 3 of the restart only says that the port returns every
credit it holds at that moment. The specification should state that a
grant or park that arrives during the rotation wait is returned at once.

With the open count, the OM frees exactly the credits that the port left
behind in every state in which it clears, and the output's outstanding
count returns to its idle level, in all three lossy restart runs.

The model sends no idle words, so it neither shows nor refutes a fault with
an all-zero word. The word format sends the check bits inverted, so a lane
stuck at zero shows as a code error.

The returned bound of the specification is the open count, which a faulty
port cannot use to return credits that other sources hold. The RTL still
bounds returns by the output's outstanding count. The model has no faulty
port, so neither bound is checked against one.

Known issues
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason
   * - the key test of the refined hold is not checked by a model run
     - at k = 2 it decides only from a VOMQ depth of 4, and the run that
       reaches it does not finish in five minutes
   * - the port restart is checked in the model only
     - the RTL does not reset one port alone yet, so the directed tests
       below are not written

Directed RTL tests
~~~~~~~~~~~~~~~~~~

* Restart handshake: with one port quiet, start its restart, wait for
  ``STOPPED`` from every OM, then require ``CLEARED`` with the new epoch
  from every OM within a frame of the first ``CLEAR`` word, and every
  output's outstanding count back at its idle level.
* Lost park at restart: with the OM due to park an idle credit at a port,
  start the port's restart, drop the credit word that carries the parked
  increment and deliver the next word (``STOPPED``), let the handshake run
  to ``RUN``, then require the output's outstanding count to return to its
  idle level and no later park to be refused.
* Lost grant at restart: the same with one cell requested, the grant's
  credit word dropped after the OM has taken ``STOP``.
* Lost absolute return at restart: with two granted cells and an idle
  credit at the port, start the restart, and during the rotation wait drop
  the absolute word that carries returned, then require the outstanding
  count back at its idle level after ``CLEARED``.
* Cells in the OM at ``CLEAR``: restart a port while cells of it are still
  queued in an OM whose output is stalled, and require ``CLEARED`` only
  after those cells have left, with the outstanding count at its idle level.
