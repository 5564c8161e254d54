Protocol models
===============

Three Murphi models check the protocols that the RTL must keep exact: the
request and credit plane with the port and output resets of release 2, the
flush and reset of one output behind its egress, and the slot allocator with
the port pipeline that feeds it. All are written for rumur. ``make model`` runs every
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
plane" and "Port restart"), the cancelled requests of the same chapter
(section "Cancelled requests (release 2)") and the port reset and output reset of the
port health chapter. The model checks the plane as
specified there, including the open count, the port restart and every
release 2 rule, none of which the RTL builds yet (Findings). Each port has
one VOQ per (output, class) and an ordered request lane to the OM, and the
OM has an ordered credit lane back to each port. Both ends keep the
cumulative counters in groups of ``NOUT`` counters (requested, returned, idle
used, idle returned and cancelled at the port, granted and parked at the
OM), their
values last sent, and copies of the far end's counters. The OM also keeps
the open count O(s,d) of every (source, output).

A meeting is two words sent together from one snapshot. Word 0 carries two
increment fields. Word 1 carries two more, or the absolute value of the
next group in the sender's rotation. Each field takes the first group with
a pending change by the pick order of the specification (idle used first,
then requested and returned round-robin, and cancelled last at the port,
granted and parked round-robin at the OM), and carries a delta of at most
``DMAX`` per output, so a larger change stays pending. A cancelled change is
sent only as far as the requested value sent, less the cancelled value
sent, less the port's granted copy, stays at zero or above. The receiver applies field A
before B and word 0 before word 1, with the range checks of the
specification. The ``RET`` and ``IRET`` changes of one word are bounded
together by O(s,d). Every word carries the epoch and the link state.

The model contains the following steps, each as an independent rule:

* a cell is enqueued and either takes the port's idle credit for its output
  (idle used) or is requested,
* an output grants a credit to a (source, class) whose requested less
  cancelled less granted count is above zero, below the cap, or parks an
  idle credit when no request waits,
* the port credits its oldest uncredited cells, and returns any grant beyond
  them at once through the returned counter and counts it in the requested
  counter again,
* a credited cell launches, reaches the OM, and later leaves it, which frees
  its credit and lowers O(s,d),
* a port returns a held idle credit, or returns the granted credits of a VOQ
  and requests them again (the credit-hold return),
* a VOQ is flushed, dropping its cells, returning their credits through
  the returned counter of the class, idle-credited cells included, and
  cancelling the requests of its uncredited cells,
* output 0 is disabled once (``OUT_DISABLE``): receivers take no cell for
  it, every port cancels its uncredited cells for it, the output issues no
  credit, its credited cells still arrive and leave, and once its
  outstanding count is zero and no cell of it is left its reset is asserted
  and it is enabled again,
* with ``ALLOC`` set, launches follow the allocator: a port reports its
  credited cells (none once it has stopped), the allocator grants a report
  that exceeds its grants in flight while the VOMQ has room, and each grant
  reaches the launch stage, which launches a credited cell, or a void when
  there is none, into a VOMQ that serves cells and voids,
* a sender sends a meeting of increments, or a meeting with an absolute
  word, with at least one absolute meeting in every ``RESYNC``,
* a word is lost on either lane (with ``LOSS_DRAIN`` set, only a request
  word and only while port 0 waits for the absolute rotation),
* port 0 restarts up to ``PORT_RESET`` times: it sends ``STOP``, waits for
  ``STOPPED``, for its last grant (the allocator holds its report of no cells
  and no grant is in flight) and for its cells to leave the central stage,
  drops its cells and returns every credit and idle credit it holds (none
  with ``FATAL`` set), waits until every group has been sent absolute since
  its last change, then its reset is asserted, which toggles the epoch
  and restarts its counters at zero, and the reset is released, the port
  sends ``CLEAR``, and runs again once ``CLEARED`` arrives,
* the OM takes the first ``CLEAR`` word of the toggled epoch, adopts the
  epoch and clears what it keeps for the port, and once the port's cells
  queued in the OM have left, it subtracts the port's remaining O(s,d) from
  the outstanding counts and answers ``CLEARED``.

Counters are 3 bits wide and start two steps before the wrap, idle used
included, so the returned bound and the counters cross it in every run. The
cancelled counter starts at 3 and the granted counter at the requested
start less 3, so requested less granted is already 3 at the start, as after
three cancels.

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
   * - no phantom request, no request lost
     - invariants, per (source, output, class) whenever both ends run in
       one epoch and agree on the requested, cancelled and granted
       counters: the OM's requested less cancelled less granted equals the
       port's uncredited cells (two invariants, one for each side of the
       equality)
   * - every grant lands in the VOMQ bank
     - invariant, per output: the allocator's count equals the entries in
       the VOMQ plus the grants in flight, and no service finds the
       allocator's count at zero
   * - order across a restart
     - a port that runs again while a cell of its closed epoch is still in
       the central stage or the OM is an error, so no cell of the new epoch
       can overtake one of the old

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

The release 2 rules have switches of their own, each 1 by default.

.. list-table:: Release 2 switches of the plane model
   :header-rows: 1

   * - Constant
     - Set to 0
   * - ``CANCEL``
     - a flush or a disabled output drops uncredited cells without
       cancelling their requests (review row F2)
   * - ``EXCESS_REREQUEST``
     - a grant that finds no uncredited cell is only returned, as the
       architecture first stated
   * - ``PENDING_CHECK``
     - the OM checks a requested copy against granted and a cancelled copy
       against requested, and the port a grant against requested less
       granted, the checks of the revised plane chapter
   * - ``CAN_BOUND``
     - a cancelled change is sent without regard to the requested value sent
   * - ``RESET_ORDER``
     - the port may drop its cells and its reset may be asserted with a
       grant still in flight or a report of cells still at the allocator
       (review row F3)
   * - ``RESET_VOID``
     - a grant reaching a port in reset is lost with the port's launch
       stage, instead of becoming a void in the fabric domain (F3)
   * - ``EPOCH_KEPT``
     - the port reset clears the epoch flop before it toggles (F3)
   * - ``RESTART_AFTER_RUN``
     - a port may stop again before the OM has answered ``RUN``

``OUT_RESET_PLANE`` set to 1 makes the output reset clear the OM's plane
state for the output, the fault of review row F1, and ``FATAL`` set to 1
makes the restart drop the port's cells without returning any credit, as a
port with a fatal error must (F4).

.. list-table:: Plane configurations (``make model``)
   :header-rows: 1

   * - Run
     - Ports, outputs, classes, cap
     - Other limits
     - Result
   * - ``plane_outputs``
     - 1, 2, 1, 1
     - 2 cells, 2 parks, no loss or flush
     - passes, 330,880 states, 49 s
   * - ``plane_classes``
     - 1, 1, 2, 2
     - 2 cells, 1 loss, 1 park, no flush
     - passes, 293,594 states, 36 s
   * - ``plane_sources``
     - 2, 1, 1, 2
     - 1 cell per port, counters one step before the wrap, 1 park per port,
       no loss or flush
     - passes, 1,107,560 states, 92 s
   * - ``plane_return_race``
     - 1, 1, 2, 1
     - 2 cells, 1 flush, 1 park, no loss
     - passes, 802,093 states, 94 s
   * - ``plane_bound_wrap``
     - 1, 1, 1, 2
     - 2 cells, 1 flush, 1 park, no loss
     - passes, 508,574 states, 44 s
   * - ``plane_phantom``
     - 1, 1, 1, 2
     - as ``plane_bound_wrap``, ``CANCEL`` 0
     - fails as expected, 41 states, 0 s
   * - ``plane_cancel_cross``
     - 1, 1, 1, 2
     - as ``plane_bound_wrap``, ``EXCESS_REREQUEST`` 0
     - fails as expected, 1,768 states, 0 s
   * - ``plane_pending_wrap``
     - 1, 1, 1, 2
     - as ``plane_bound_wrap``, ``PENDING_CHECK`` 0
     - fails as expected, 34 states, 0 s
   * - ``plane_cancel_lossy``
     - 1, 1, 1, 2
     - as ``plane_bound_wrap`` with 1 loss
     - passes, 2,828,883 states, 221 s
   * - ``plane_output_reset``
     - 1, 1, 1, 2
     - output disabled, reset and enabled once, 2 cells, 1 park, no loss
       or flush
     - passes, 513,531 states, 46 s
   * - ``plane_output_clear``
     - 1, 1, 1, 2
     - as ``plane_output_reset``, ``OUT_RESET_PLANE`` 1
     - fails as expected, 12 states, 0 s
   * - ``plane_restart``
     - 1, 1, 1, 2
     - one restart, 2 cells, 1 flush, 1 park, no loss
     - passes, 3,607,409 states, 239 s
   * - ``plane_port_reset``
     - 1, 1, 1, 2
     - as ``plane_restart`` without the flush, ``CLEAR_EPOCH`` 0
     - fails as expected, 110,376 states, 34 s
   * - ``plane_restart_lossy``
     - 1, 1, 1, 2
     - one restart, 2 cells, 1 park, 1 loss, no flush
     - passes, 788,347 states, 43 s
   * - ``plane_restart_loss``
     - 1, 1, 1, 2
     - as ``plane_restart_lossy``, ``CLEAR_RECLAIM`` 0
     - fails as expected, 32,572 states, 1 s
   * - ``plane_restart_residue``
     - 1, 1, 1, 3
     - one restart, 2 cells, 1 park, no flush, 1 request word lost during
       the rotation wait (``LOSS_LANE`` 1, ``LOSS_DRAIN`` 1)
     - passes, 450,277 states, 20 s
   * - ``plane_residue_leak``
     - 1, 1, 1, 3
     - as ``plane_restart_residue``, ``CLEAR_RECLAIM`` 0
     - fails as expected, 99,339 states, 3 s
   * - ``plane_restart_reclaim``
     - 1, 1, 1, 2
     - one restart, 1 cell, counters one step before the wrap, 1 park,
       1 loss, no flush
     - passes, 111,460 states, 5 s
   * - ``plane_reset_order``
     - 1, 1, 1, 2
     - allocator, one restart, 2 cells, no park, loss or flush
     - passes, 154,365 states, 21 s
   * - ``plane_reset_void``
     - 1, 1, 1, 2
     - allocator, one restart, 1 cell, counters one step before the wrap,
       1 park, no loss or flush, ``RESET_ORDER`` 0
     - passes, 182,239 states, 18 s
   * - ``plane_reset_lossy``
     - 1, 1, 1, 2
     - as ``plane_reset_order`` with 1 loss
     - passes, 413,891 states, 44 s
   * - ``plane_reset_grant_lost``
     - 1, 1, 1, 2
     - allocator, one restart, 2 cells, 1 park, no loss or flush,
       ``RESET_ORDER`` 0, ``RESET_VOID`` 0
     - fails as expected, 90,376 states, 4 s
   * - ``plane_restart_twice``
     - 1, 1, 1, 2
     - two restarts, 2 cells, 1 park, no loss or flush
     - passes, 750,764 states, 92 s
   * - ``plane_restart_early``
     - 1, 1, 1, 2
     - as ``plane_restart_twice``, ``RESTART_AFTER_RUN`` 0
     - fails as expected, 39,145 states, 2 s
   * - ``plane_epoch_reset``
     - 1, 1, 1, 2
     - as ``plane_restart_twice``, ``EPOCH_KEPT`` 0
     - fails as expected, 180,301 states, 12 s
   * - ``plane_fatal_restart``
     - 1, 1, 1, 2
     - one fatal restart, 2 cells, 1 park, no loss or flush
     - passes, 237,254 states, 13 s
   * - ``plane_fatal_leak``
     - 1, 1, 1, 2
     - as ``plane_fatal_restart``, ``CLEAR_RECLAIM`` 0
     - fails as expected, 12,044 states, 1 s
   * - ``plane_healthy_source``
     - 2, 1, 1, 2
     - port 0 restarts while port 1 sends, 1 cell per port, counters one
       step before the wrap, no park, loss or flush
     - passes, 406,056 states, 85 s

Each time is the wall-clock time of the run alone through
``dv/murphi/run.sh build/murphi RUN``, with two threads for the passing
runs and one for the others, on a machine shared with other jobs (a load
of two to three per core), so an idle machine takes less. Under that load
``plane_restart`` and ``plane_sources`` took up to 239 s and 263 s, the
closest to the limit, and a whole ``make model`` run takes about half an
hour. The fault runs
must stop with exactly these messages: ``plane_port_reset`` the liveness
check, ``plane_restart_loss`` and ``plane_fatal_leak`` "OM: restarted port
leaves credits outstanding", ``plane_residue_leak`` "OM: restarted port
leaves the credits of a lost absolute return outstanding" (an error the
model raises only when an absolute word of returns was lost during the
rotation wait), ``plane_phantom``, ``plane_cancel_cross`` and
``plane_reset_grant_lost`` the invariants "no phantom request", "no request
lost" and "every grant lands in the VOMQ bank", ``plane_output_clear`` and
``plane_epoch_reset`` "credit conservation", ``plane_pending_wrap`` "OM:
requested count below the allowance" and ``plane_restart_early`` "port:
CLEARED before the port cleared".

Every run except ``plane_outputs`` has one output. With the cancelled
counter the state space grew, and six runs were cut to stay within five
minutes: ``plane_outputs`` and ``plane_classes`` lost their flush,
``plane_bound_wrap`` and ``plane_restart`` went from two parks to one,
``plane_return_race`` also from a cap of 2 to 1, and ``plane_port_reset``
lost a park and its flush. The flush with two classes stays in
``plane_return_race``, and the flush with a restart in ``plane_restart``.

Every pass reaches each cover that its configuration allows: an output at
its cap, both outputs holding credits (``plane_outputs``), a cell on an
idle credit and an idle credit returned (runs with a park), a lost word, a
flush, a counter past the wrap, a change held back by the delta limit
(runs with two cells at a port), two ports holding credits at once
(``plane_sources``, ``plane_healthy_source``), a restart completed, a word
of a closed epoch discarded and ``CLEARED`` waiting for the port's cells in
the OM (the restart runs), a non-zero residue freed (the restart runs with
a loss), an absolute word of returns lost during the rotation wait
(``plane_restart_residue``), a grant that finds no uncredited cell (runs
with a flush or a disabled output), an output reset
(``plane_output_reset``), a void in the VOMQ and a cell launched after
``STOP`` (the allocator runs) and a grant reaching a port in reset
(``plane_reset_void``).

Decisions made for the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The starved bit and the timers are not modelled. A port may return its
  idle credit, or hold-return its granted credits, at any time, which
  covers every setting of ``idle_ret_time`` and ``credit_hold_time``.
* The class policy and the round-robin over sources are replaced by a free
  choice among the eligible (source, class, output). A field that takes a
  cancelled group takes the lowest class with a pending change, in place of
  a round-robin, because a late cancel only costs a grant that is returned
  at once.
* Deltas saturate at ``DMAX`` of 1 in place of 15, so a change of two
  already needs a second field. The counters are 3 bits wide in place of
  12, and the requested and cancelled checks take a pending count below half
  the modulus or down to -``CAP``, as the 12-bit check takes -128 to
  2,047.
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
* The quiet time of ``RPT_AHEAD`` + ``GRANT_LEAD`` + 1 slots after the
  first report of no cells is modelled as its effect: the allocator holds
  the report of no cells and no grant of the port is in flight. Reports and
  grants take any time, so the in-flight subtraction sees every staleness
  that the offsets allow and more. The allocator grants per (source,
  output) and the launch stage picks the class, and the VOMQ serves cells
  and voids in any order, since the plane model has no slots.
* The port's cells are dropped at the start of its credit return (step 3)
  and the reset only restarts its counters. In the RTL the cells stay in
  the buffer until the reset, and from the first report of no cells the
  port launches only voids, which comes to the same.
* A port in reset sends no request word and drops every credit word that
  reaches it. The lane guard's idle ``STOP`` words carry nothing that the
  OM would apply, so leaving them out loses no behaviour. The reset is
  released at any time after it is asserted.
* The output that is disabled is output 0, once. Its drain, flush and
  disabled states are one state in the model, since they differ only in
  what the OM and the egress do with cells that have arrived, which the
  output model checks. The ports see the output disabled at once.
* A fatal restart keeps the credits of the dropped cells in a check-only
  count (``stranded``) until the OM clears, so the conservation invariant
  still holds while no counter of either end records them.
* A second restart needs the epoch toggled twice, so ``EPOCH_KEPT`` 0 sets
  the epoch to 1 at every reset, as a flop reset to 0 and toggled would.

What the plane model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two outputs with two classes, two ports with loss, one class with a
credit-hold return and two parks, and a restart with two cells, a flush,
two parks and a loss each run past five minutes, so the model is split into
the runs above. No run has a credit-hold return (``HOLD_BUDGET`` is 0), and
every run treats a discard with no word lost as an error, so none shows a
discard repaired by the next absolute value. No single run has two outputs
and a flush or a loss, or two ports and a flush or a loss, and the one run
with two ports and a restart (``plane_healthy_source``) has no park. The
restart runs with a loss have no flush. The returned bound by O(s,d) is
checked only against a correct port, so a faulty port that returns credits
it does not hold is not modelled. The model has one OM, so the restart
handshake across k OMs, the sharing of the OM buffer by its outputs and
the output stop while it is off the plan are not covered. Corruption of a
word is modelled as its loss, which is what the SECDED check turns it into.
The egress sequence restart is not modelled.

The release 2 runs each switch on one feature at a time to stay within five
minutes (``plane_reset_void`` with two cells, and ``plane_healthy_source``
with a park, ran past it). Only two runs combine features with a lost word:
``plane_cancel_lossy`` loses a word with cancels in flight, so a lost
cancelled change is repaired there by the next absolute value, and
``plane_reset_lossy`` loses one with the allocator and a restart.
``plane_restart`` has cancels and a restart together. The allocator runs
have one port, so a grant into a VOMQ shared with another port's flow is
not checked here (the pipeline model checks order there). With at most two
cells a requested change never outgrows the fields of one meeting, so the
bound on cancelled changes is never decisive, and a run with ``CAN_BOUND``
0 passes as well (``plane_cancel_unbounded``, run by name only, 508,574
states in 43 s). The quiet time is not modelled in slots, so the figure of
13 slots rests on the offsets of the pipeline, and the wait of 1 + 32 k
slots on the VOMQ depth.

Output flush and reset
----------------------

The plane model covers what an output reset does to the credits. Whether
the flush behind it ends, and whether the reset can cut a cell, depends on
the OM's reads and the egress, which the plane model leaves out, so
``dv/murphi/output.m`` models them for one output: the credit scheduler
with its cap and its stop while the output is off the plan, credited cells
that always arrive, the output's queue read in planned slots on the plan
and in spare bank cycles off it, the egress FIFO, the two beats of the cell
on offer, and a sink that takes beats or stalls for good. The egress stall
watchdog (with ``AUTO_FLUSH``) or a command flushes the output, the flush
ends when the queue is empty and nothing is outstanding, and the output
reset then counts the FIFO's cells, clears the FIFO and enables the output
again.

.. list-table:: Output checks
   :header-rows: 1

   * - Check
     - Form
   * - every cell delivered once or counted
     - invariant: the cells credited equal those delivered, counted as
       discarded (at the OM or in the FIFO at the reset), in flight, queued
       and in the FIFO
   * - cap
     - invariant: at most ``CAP`` outstanding
   * - a flush ends without the egress
     - liveness: from every state, a state that is not flushing can be
       reached, including states in which the sink has stalled for good
   * - every reset completes
     - liveness: from every state, the output can be enabled again, unless
       the sink holds a beat on offer for good
   * - no beat withdrawn
     - an output reset asserted with a beat on offer is an error
   * - no deadlock
     - rumur's stuck-state check, with a no-op rule enabled where the run is
       over and where a stalled sink holds a beat

Three constants switch the rules of the port health chapter off.
``READ_ANY`` 0 lets a flushing output read only when its FIFO has room, as
before review row F5. ``FIFO_COUNT`` 0 clears the FIFO at the reset without
counting its cells (F5). ``BEAT_WAIT`` 0 lets the reset be asserted with a
beat on offer (F6).

.. list-table:: Output configurations (``make model``)
   :header-rows: 1

   * - Run
     - Limits and switches
     - Result
   * - ``output_reset``
     - 3 credits, cap 2, FIFO of 2 cells, automatic flush, one commanded
       flush
     - passes, 1,226 states, 0 s
   * - ``output_flush_stall``
     - as ``output_reset``, ``READ_ANY`` 0
     - fails as expected, 425 states, 0 s
   * - ``output_fifo_clear``
     - as ``output_reset``, ``FIFO_COUNT`` 0
     - fails as expected, 79 states, 0 s
   * - ``output_beat_cut``
     - as ``output_reset``, ``BEAT_WAIT`` 0
     - fails as expected, 120 states, 0 s

``output_flush_stall`` must stop at a stuck state ("deadlock"),
``output_fifo_clear`` with the invariant "every cell delivered once or
counted" and ``output_beat_cut`` with "egress: offered beat withdrawn by the
output reset". Every pass reaches its covers: a flush with the sink
stalled, the output off the plan and the FIFO full, FIFO cells counted at
the reset, a flushed output waiting for a beat on offer, and a reset.

The output model is small enough to hold the whole cap, FIFO and plan
together. It has one output, so the sharing of banks with other outputs,
and the spare bank cycles that they leave, are a free choice, and credits
are not paced by the egress. It takes the flush end as the plane model
checks it, from the outstanding count.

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
occupancy". The pipeline model did not change with release 2, and these
times are from an earlier ``make model`` run.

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
is owned exactly once and comes home in ``plane_outputs`` (two outputs),
``plane_classes`` (two classes and a lost word on either lane),
``plane_return_race`` (two classes and a flush) and ``plane_sources`` (two
ports), with the counters crossing the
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
credit, but step 3 of the restart in the revised plane chapter only says
that the port returns every credit it holds at that moment. The port
health chapter (section Restart sequence) states that a grant or park that
arrives later is returned at once.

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

Release 2 findings
~~~~~~~~~~~~~~~~~~

Each counterexample below was found while the model was extended, each
fault is kept as a run that must fail with its message, and the rule that
removes it is part of the port health chapter, or for the cancelled
requests of the revised plane chapter. The port health chapter's test list
names the directed RTL test that each one becomes.

``plane_phantom`` (``CANCEL`` 0) is review row F2. A port that discards an
uncredited cell without cancelling its request leaves the OM with a
pending request and no cell: the port requests one cell, the OM applies the
request, and the port flushes the VOQ. Both ends then agree on every
counter, and the OM still counts one request.

``plane_cancel_cross`` (``EXCESS_REREQUEST`` 0) shows that the cancelled
counter as the architecture first gave it loses requests. The trace found
is:

#. The port requests two cells, and flushes the VOQ before sending, so its
   next meeting carries two requests in word 0 and two cancels in word 1.
#. The OM applies word 0 and issues a credit for the first request.
#. The OM applies word 1. Requested less cancelled less granted is now -1.
#. The grant reaches the port, finds no uncredited cell and is returned at
   once.
#. Both ends agree on every counter, and the OM's pending count is -1
   while the port holds no uncredited cell. Every later request of that
   (source, output, class) is one short, so the port's next cell is never
   credited.

The cell of the crossing grant is counted both in granted and in
cancelled. Counting a grant that finds no uncredited cell in requested
again, as well as returning it, keeps the pending count equal to the
port's uncredited cells, and with that rule every run passes.

``plane_pending_wrap`` (``PENDING_CHECK`` 0) shows that the range checks of
the revised plane chapter fail once requests are cancelled. With cancels,
requested less granted (and requested less cancelled) grow by every cancel
(and every grant) and are no longer bounded by the buffer, so after 2,048
of them at 12 bits a good change reads as a copy below the allowance. The
model starts with requested less granted at 3, as after three cancels, and
the second new request is refused. The checks of the revised plane chapter
(section "Cancelled requests (release 2)") bound the pending count itself, which stays between -``credit_cap`` and the
buffer size, and a grant by the cap.

``plane_output_clear`` (``OUT_RESET_PLANE`` 1) is review row F1. An output
reset that clears the OM's plane state for the output while the ports keep
theirs breaks credit conservation at the first reset, since the cleared
granted and parked counters no longer match the ports' copies.

``plane_reset_grant_lost`` (``RESET_ORDER`` 0 and ``RESET_VOID`` 0) is
review row F3. The trace found is:

#. The OM parks an idle credit at the port, and a cell enqueued on it is
   credited.
#. The port reports the cell and the allocator grants it.
#. The port stops, takes ``STOPPED``, drops the cell and returns its
   credit, and waits out the rotation.
#. The port reset is asserted with the grant still in flight, and the
   grant reaches the port's launch stage in reset and is lost. The
   allocator counts one VOMQ entry more than the bank.

``plane_reset_order`` (both fixes on) passes, with an error raised if a
grant ever reaches the port in reset, so the quiet time alone keeps every
grant out of the reset. ``plane_reset_void`` (quiet time off, voids on)
passes too, so the launch guard alone also keeps the counts exact.

``plane_epoch_reset`` (``EPOCH_KEPT`` 0) is the second half of F3. The
second restart resets the epoch flop to 0 and toggles it to the value the
OM already holds, so the port restarts its counters in what both ends take
for the same epoch, and credit conservation fails at that reset. In the RTL
the ``CLEAR`` word would then carry the OM's own epoch and be refused, and
the handshake would never end.

``plane_restart_early`` (``RESTART_AFTER_RUN`` 0) was found while building
the two-restart run. A port that runs again after ``CLEARED`` and stops at
once for its next restart can still receive a ``CLEARED`` word of the last
restart, which the model's receive rules treat as an error, and which
would let a port in stopping count a stale answer. The port therefore
stops again only after a good credit word with ``RUN`` from every OM.

``plane_fatal_leak`` (``FATAL`` 1, ``CLEAR_RECLAIM`` 0) is review row F4. A
fatal port returns no credit, and without the open counts the OM keeps
the credits of its credited cells outstanding after ``CLEAR``.
``plane_fatal_restart`` passes with them, and the residue the OM frees
equals those credits exactly.

``output_flush_stall`` (``READ_ANY`` 0) is review row F5. The output leaves
the plan with its egress FIFO full behind a sink that has stalled for good,
the watchdog flushes it, and no read can take place, because every read
waits for room in the FIFO. rumur stops at the stuck state. With reads that
do not wait the flush ends in every run, sink stalled or not.
``output_fifo_clear`` (``FIFO_COUNT`` 0) loses the FIFO's cells at the
reset, and ``output_beat_cut`` (``BEAT_WAIT`` 0, review row F6) withdraws an
offered beat. The passing run also shows the cost of the AXI4-Stream rule:
a sink that stalls between the two beats of a cell holds the output
disabled, with the second beat on offer, for as long as it stalls. The
flush itself still ends, so no credit is held, and only the output's own
reset waits.

Known issues
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason
   * - the key test of the refined hold is not checked by a model run
     - at k = 2 it decides only from a VOMQ depth of 4, and the run that
       reaches it does not finish in five minutes
   * - the port restart, the cancelled requests and the port and output
       resets are checked in the models only
     - release 2 is not built, so the directed tests of the port health
       chapter are not written
   * - the release 2 runs of the plane model check one feature each, and
       six earlier runs lost a park or their flush
     - the cancelled counter grew the state space, and the runs must stay
       within five minutes

Directed RTL tests
~~~~~~~~~~~~~~~~~~

Every counterexample of the plane and output models becomes a directed RTL
test, with those of review rows P2 and P3. The port health chapter
(section Verification) lists them, with the run that each comes from.
