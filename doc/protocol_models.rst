Protocol models
===============

Two Murphi models check the protocols that the RTL must keep exact: the
request and credit plane, and the slot allocator with the port pipeline
that feeds it. Both are written for rumur. ``make model`` runs every
configuration through ``dv/murphi/run.sh``, which generates each verifier
with two threads, compiles it with ``cc -O2 -mcx16`` and stops it after five
minutes. The script fails on any error, on a verifier that does not finish,
on a cover that is not reached and on a missing tool. The two known
counterexamples below must reproduce with exactly their error message, so a
change in behaviour also fails the run. They are searched on one thread,
because with two threads the first error found can differ between runs.
``make model`` is not part of CI.

Request and credit plane
------------------------

``dv/murphi/plane.m`` models one OM with ``NOUT`` outputs, its credit
schedulers and the ingress ports that send to it, with the word format of
the revised plane chapter (section "Request and credit plane"), which the
RTL does not implement yet, so the model checks the revision before its RTL
is written. Each port has
one VOQ per (output, class) and an ordered request lane to the OM, and the
OM has an ordered credit lane back to each port. Both ends keep the
cumulative counters in groups of ``NOUT`` counters (requested, returned, idle
used and idle returned at the port, granted and parked at the OM), their
values last sent, and copies of the far end's counters.

A meeting is two words sent together from one snapshot. Word 0 carries two
increment fields. Word 1 carries two more, or the absolute value of the
next group in the sender's rotation. Each field takes the first group with
a pending change by the pick order of the specification (idle used first,
then requested and returned round-robin at the port, granted and parked
round-robin at the OM), and carries a delta of at most ``DMAX`` per
output, so a larger change stays pending. The receiver applies field A
before B and word 0 before word 1, with the range checks of the
specification. Every word carries the epoch and the link state.

The model contains the following steps, each as an independent rule:

* a cell is enqueued and either takes the port's idle credit for its output
  (idle used) or is requested,
* an output grants a credit to a (source, class) with pending requests below
  the cap, or parks an idle credit when no request waits,
* the port credits its oldest uncredited cells and returns any grant beyond
  them at once,
* a credited cell launches, reaches the OM, and later leaves it, which frees
  its credit,
* a port returns a held idle credit, or returns the granted credits of a VOQ
  and requests them again (the credit-hold return),
* a VOQ is flushed, dropping its cells and returning their credits through
  the returned counter of the class, idle-credited cells included,
* a sender sends a meeting of increments, or a meeting with an absolute
  word, with at least one absolute meeting in every ``RESYNC``,
* a word is lost on either lane,
* port 0 restarts once: it sends ``STOP``, waits for ``STOPPED`` and for its
  cells to leave the central stage, drops its cells and returns every credit
  and idle credit it holds, waits until every group has been sent absolute
  since its last change, toggles its epoch, restarts its counters at zero,
  sends ``CLEAR``, and runs again once ``CLEARED`` arrives.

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
   * - conservation across a restart
     - the same invariant, in which a port whose epoch differs from the OM's
       copy counts, against the counters it had at the toggle, the credits
       it left behind. The OM must find none of those at ``CLEAR``.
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
       ``STOPPED`` to a running port, ``CLEARED`` before the port cleared),
       and a ``CLEAR`` in the old epoch are errors
   * - idle credits
     - invariant: at most one idle credit per port and output, as each end
       counts it

A change that the specification discards and counts is an error in the model
when no word has been lost, because the model never corrupts a word and such
a change can then only come from the protocol itself. After a loss the
model records the discard and relies on the invariant and the liveness
check.

Two constants select rules that the specification does not yet have. With
``CLEAR_EPOCH`` set, an OM that has answered ``STOPPED`` takes a ``CLEAR``
word whose epoch differs from its copy, instead of discarding it. With
``CLEAR_RECLAIM`` set, the OM counts per (source, output) the credited cells
that arrive, and at ``CLEAR`` it frees from each output's outstanding count
the credits it issued to that port that neither came back nor arrived
(granted plus parked, less returned and idle returned, less arrived). The
model checks that this figure equals the credits the port left behind.

.. list-table:: Plane configurations (``make model``)
   :header-rows: 1

   * - Run
     - Ports, outputs, classes, cap
     - Other limits
     - Result
   * - ``plane_outputs``
     - 1, 2, 1, 1
     - 2 cells, 1 flush, 2 parks, no loss
     - passes, 1,034,486 states, 59 s
   * - ``plane_classes``
     - 1, 1, 2, 2
     - 2 cells, 1 loss, 1 flush, 1 park
     - passes, 922,586 states, 33 s
   * - ``plane_sources``
     - 2, 1, 1, 2
     - 1 cell per port, counters one step before the wrap, 1 park per port,
       no loss or flush
     - passes, 1,054,888 states, 61 s
   * - ``plane_return_race``
     - 1, 1, 2, 2
     - 2 cells, 1 flush, 2 parks, no loss
     - passes, 641,363 states, 27 s
   * - ``plane_bound_wrap``
     - 1, 1, 1, 2
     - as ``plane_return_race``
     - passes, 138,484 states, 5 s
   * - ``plane_port_reset``
     - 1, 1, 1, 2
     - one restart by the rules of the specification, no loss
     - known issue, restart never completes (84 s, one thread)
   * - ``plane_restart``
     - 1, 1, 1, 2
     - one restart with ``CLEAR_EPOCH``, no loss
     - passes, 1,524,537 states, 69 s
   * - ``plane_restart_loss``
     - 1, 1, 1, 2
     - one restart with ``CLEAR_EPOCH``, 1 loss
     - known issue, credit leaked at ``CLEAR`` (2 s, one thread)
   * - ``plane_restart_reclaim``
     - 1, 1, 1, 2
     - one restart with ``CLEAR_EPOCH`` and ``CLEAR_RECLAIM``, 1 cell,
       counters one step before the wrap, 1 park, 1 loss, no flush
     - passes, 95,785 states, 5 s

The times are from one ``make model`` run with two threads on a shared
machine at a load of about 20 on 8 cores. Every run except
``plane_outputs`` has one output, so ``NOUT`` is 1 there.
Every pass reaches each cover that its configuration allows: an output at
its cap, both outputs holding credits (``plane_outputs``), a cell on an
idle credit, an idle credit returned, a lost word, a flush, a counter past
the wrap, a change held back by the delta limit (except
``plane_restart_reclaim``, where one cell cannot make it), two ports holding
credits at once (``plane_sources``), a restart completed and a word of a
closed epoch discarded (the restart runs).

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
* A port in restart launches nothing, and its dropped cells return their
  credits through the returned counter of their class, as for a flush.
* Outputs and sources share one OM, so the handshake to several OMs is
  modelled with one. The sequence numbers are not modelled.

What the plane model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two outputs with two classes, two ports with loss, one class with a
credit-hold return and two parks, and a restart with two cells and
``CLEAR_RECLAIM`` each run past five minutes, so the model is split into
the runs above. No run has a credit-hold return (``HOLD_BUDGET`` is 0), and
every run treats a discard with no word lost as an error, so none shows a
discard repaired by the next absolute value. No single run has two outputs and message loss,
or two ports and a flush, a loss or a restart. ``CLEAR_RECLAIM`` is shown
with one cell and one park only. A run that loses words only on the request
lane during a restart (``LOSS_LANE`` 1) did not finish in five minutes and
is not in ``make model``, so a lost absolute return during the rotation
wait is argued below, not shown. The faulty port of the returned bound
(the bound is the output's outstanding count) is not modelled. The model
has one OM, so the restart handshake across k OMs, the sharing of the OM
buffer by its outputs and the output stop while it is off the plan are not
covered. Corruption of a word is modelled as its loss, which is what the
SECDED check turns it into. The egress sequence restart is not modelled.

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

The model checks the release rule T + 1 + k q and not its refinement (a
held flow entering a VOMQ of 1 to ``HOLD_DEPTH`` cells when T' + k q' > L),
which the microarchitecture (section "Hold-down and its refinement") asks
the order check to cover at k = 2 with ``HOLD_DEPTH`` of 2. The model is
unchanged, so that proof is still open.

Findings
--------

The hold-down release slot only matters once a cell sees two or more cells
ahead of it. With q of at most 1 the in-flight subtraction alone keeps the
next cell of a flow back for the two decisions that could overtake it.
At k = 2 a q of 2 needs three other cells into one VOMQ within four slots
and a flow from IM 1, whose cells arrive between services. Directed order
tests must build that occupancy, or a fault in the release slot goes
unseen.

The vector words keep the plane exact in normal operation. Every credit
is owned exactly once and comes home in ``plane_outputs`` (two outputs, a
flush), ``plane_classes`` (two classes, a flush and a lost word on either
lane) and ``plane_sources`` (two ports), with the counters crossing the
wrap and deltas that saturate.

The two former counterexamples no longer occur. ``plane_return_race`` has
a flushed idle-credited cell return its credit through the returned counter
of its class, and the OM now bounds a returned change by the output's
outstanding count, so the order of idle used and returned no longer
matters (idle used is also sent first). ``plane_bound_wrap`` runs with idle
used two steps before the wrap, and the bound no longer adds cumulative
counters, so it cannot wrap. Both runs pass with every discard an error.

The port restart of the specification has two faults.

The first is ``plane_port_reset``. The receive rule discards a word whose
epoch differs from the receiver's copy while a restart is open, and the
``CLEAR`` word is exactly such a word, so the OM never clears and the port
waits for ``CLEARED`` for good. The liveness check fails. The trace found
runs some traffic first, and its restart part is:

#. The port sends ``STOP``, and the OM answers ``STOPPED``.
#. The port's cells have left the central stage, so it drops its cells,
   returns its credits and waits for the absolute rotation.
#. The port toggles its epoch to 1, restarts its counters and sends
   ``CLEAR`` with epoch 1.
#. The OM, in ``STOPPED`` with epoch 0, discards every ``CLEAR`` word
   without a count, and keeps answering ``STOPPED`` with epoch 0, which
   the port discards in turn.

The expected outcome is ``CLEARED`` with epoch 1 within a meeting of the
``CLEAR`` word. ``CLEAR_EPOCH`` takes a ``CLEAR`` word of the other epoch at
an OM in ``STOPPED``, and with it ``plane_restart`` passes without loss.

The second is ``plane_restart_loss``. A credit word lost just before the
restart leaks a credit for good, because its repair comes too late. The
case found is:

#. The port sends ``STOP``. Before the OM takes it, the OM parks an idle
   credit at the port (outstanding 1).
#. The OM takes ``STOP`` and sends a meeting whose word 0 carries the
   parked increment and whose word 1 carries ``STOPPED``.
#. Word 0 is lost. The port takes ``STOPPED`` and does not know of the idle
   credit.
#. The port drops its cells and returns what it holds, which is nothing,
   and every counter is already in step at the OM, so it toggles its epoch
   and sends ``CLEAR``.
#. The OM clears its counters for the port with the idle credit still in
   the outstanding count. No counter of either end now records it.

The expected outcome is an outstanding count of zero after ``CLEARED``. The
OM's absolute parked value, which would repair the loss, either arrives
after the toggle and is discarded as a word of the old epoch, or arrives
during the rotation wait, after the port returned its credits, and the port
then drops the idle credit at the toggle. A lost grant leaks the same way.
By the same reasoning, an absolute returned word lost during the rotation
wait leaks the credits it carried, because the port restarts its counter
before any later absolute value. The model did not finish that case in
five minutes.

``CLEAR_RECLAIM`` closes both, because the OM then frees at ``CLEAR``
whatever it issued to the port that neither came back nor arrived with a
cell, and needs no word from the port to know it. ``plane_restart_reclaim``
passes with a loss, and the freed count equals the credits the port left
behind in every state in which the OM clears. That run is small (one cell,
one park), so a larger one is still needed before the RTL relies on it.

The receive rule also treats an all-zero word as idle, and it is a valid
codeword. The model does not send idle words, so it neither shows nor
refutes a fault there. By reasoning, an all-zero word reads as an increment
word of port 0 in epoch 0 and ``RUN`` with no fields, which changes
nothing, but a lane stuck at zero (a dead port, or a port held in reset)
then looks quiet rather than faulty, and an OM waiting for ``STOP`` or
``CLEAR`` from that port waits without a plane error.

The returned bound is the output's outstanding count, which is loose. A
port that returns a credit it does not hold is believed while the output
has that many outstanding, and the output then issues beyond its cap. The
model has no faulty port, so this rests on the specification's own
statement.

Known issues
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Issue
     - Run
     - Reason
   * - port restart never completes
     - ``plane_port_reset``
     - the ``CLEAR`` word carries the new epoch, which the OM discards while
       the restart is open
   * - credit lost at a port restart
     - ``plane_restart_loss``
     - a grant or park lost before ``STOPPED`` is repaired only by an
       absolute value that the port discards or drops, and the OM clears
       its counters with the credit still outstanding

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
* Lost absolute return at restart: with two granted cells at the port,
  start the restart, and during the rotation wait drop the absolute word
  that carries returned, then require the outstanding count back at its
  idle level after ``CLEARED``.

