Port health
===========

This chapter is the specification of release 2 for ``msf_port_health`` and
the reset domains that it sequences. The unit is not built yet. The release 1
RTL has one reset domain (``rst_ni``), and the known-issues list carries
every feature below as not built. The protocol behind it is checked by the
plane and output Murphi models (protocol models chapter), and the findings
of those models are part of the rules given here.

``msf_port_health`` takes ingress ports and outputs out of service and
brings them back. For every ingress port and every output it keeps a state,
drives the enables that the other units follow, counts the times that its
rules need, asserts the port and output resets in the order given below, and
runs the watchdogs. It is one instance in the fabric reset domain, and it
holds no state other than its own and drives only the signals of its
interface. Every rule of this chapter follows one principle: a fault or
a command may delay or drop traffic, and every dropped cell is counted with
a reason, but no cell goes to the wrong port, is delivered twice, or
overtakes a cell of its own flow, and no output that is not itself out of
service stops.

Interface
---------

P is the number of ports. Every signal is in the fabric domain, and every
input from a unit in a port or output domain reads as its reset value
while that domain is in reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1 each
     - core clock, fabric reset
   * - ``tb_i``
     - in
     - ``tb_t``
     - the unit's own time base copy
   * - ``cmd_i``
     - in
     - struct
     - a command from ``PH_CMD`` or ``PORT_EN_IN`` and ``PORT_EN_OUT``, with
       its port and side, for one cycle
   * - ``cmd_ok_o``
     - out
     - 1
     - the command is allowed in the port's state (``pslverr_o`` otherwise)
   * - ``limits_i``
     - in
     - struct
     - the four watchdog limits and ``AUTO_FLUSH``
   * - ``in_state_o``
     - out
     - P x 3
     - state of every ingress port, as in ``PH_IN_STATE``
   * - ``out_state_o``
     - out
     - P x 3
     - state of every output, as in ``PH_OUT_STATE``; an output is enabled
       for the receivers, ingress schedulers and credit schedulers while
       its state is 0
   * - ``port_rst_no``
     - out
     - P
     - reset of each ingress port domain, from ``msf_rst_sync``
   * - ``out_rst_no``
     - out
     - P
     - reset of each output domain, and the synchronous clear of the
       output's registers in its OM
   * - ``epoch_o``
     - out
     - P
     - the epoch flop of each port, toggled when its reset is asserted
   * - ``rx_boundary_i``
     - in
     - P
     - the receiver is between cells
   * - ``buffer_empty_i``
     - in
     - P
     - the VOQ manager holds no cell
   * - ``walk_done_i``
     - in
     - P
     - the flush walk has visited every VOQ
   * - ``discard_busy_i``
     - in
     - P
     - some VOQ of the port has a discard pending
   * - ``fatal_i``
     - in
     - P
     - an uncorrectable error in a pointer or state memory of the port, or
       in the plane state an OM keeps for it
   * - ``handshake_i``
     - in
     - P x 3
     - from each ingress scheduler: every OM has answered ``STOPPED``, step 3
       is complete (quiet time, last launch, returns and rotation), every
       OM has answered ``CLEARED``
   * - ``queue_empty_i``
     - in
     - P
     - the OM holds no cell of the output
   * - ``outstanding_zero_i``
     - in
     - P
     - the credit scheduler's outstanding count of the output is zero
   * - ``beat_on_offer_i``
     - in
     - P
     - the egress has a beat on offer
   * - ``egress_waiting_i``
     - in
     - P
     - the egress or OM holds a cell of the output and ``m_axis_tready_i``
       is low
   * - ``om_fatal_i``
     - in
     - k
     - an uncorrectable error in state that the outputs of the OM share
   * - ``starved_i``, ``silent_i``
     - in
     - struct
     - credit starvation and plane silence reports of the ports and OMs,
       against ``limits_i``
   * - ``event_o``
     - out
     - struct
     - watchdog firings and completed commands, for the error logs and
       ``INT_STATUS``

Reset domains
-------------

There is one clock. Each domain below has its own active-low reset, made by
``msf_port_health`` from a request flop and ``msf_rst_sync``, so each reset
is asserted asynchronously and released synchronously like ``rst_ni``.
``rst_ni`` asserts every domain.

.. list-table:: Reset domains
   :header-rows: 1

   * - Domain
     - Logic
     - Asserted by
   * - fabric
     - everything not listed below, including the time base copies of every
       unit, the slot allocator, the Clos core and its lanes, the VOMQ banks,
       the OM buffers and free rows, the credit schedulers with all their
       per-source plane state, ``msf_regs``, ``msf_stats`` and
       ``msf_port_health``
     - ``rst_ni``
   * - ingress port p
     - ``msf_ingress_rx``, ``msf_voq_mgr`` and ``msf_ingress_sched`` of port
       p, except the flops that the reset table of the interface chapter
       keeps
     - ``rst_ni``, or ``msf_port_health`` for port p
   * - output q
     - ``msf_egress`` of port q, except its time base copy
     - ``rst_ni``, or ``msf_port_health`` for output q

An output reset also clears, synchronously, the per-output registers of
output q inside its OM (queue head, tail and length, plan state, off-plan
flag and the pacing level). Those registers sit in the fabric domain with the
rest of the OM, and at the moment of the clear they describe an empty queue,
so the clear only restores their reset values.

What each reset clears and keeps, and when each port accepts transfers
again, is tabulated in the interface chapter (section
:ref:`interface-resets`).

Ingress port states
-------------------

The states of an ingress port, their transitions and what the port does
and drops in each are specified in the interface chapter (section
:ref:`interface-ingress-states`). The restart below is the path from
stopping through in reset and clearing back to enabled.

.. _port-health-restart:

Restart sequence
~~~~~~~~~~~~~~~~

The restart follows the five steps of the revised plane chapter (section
"Port restart"), with these rules added.

#. The port sends ``STOP`` to every OM and reports no launchable cell from
   the same slot. The allocator may still grant it for the grants already
   decided, and the port launches credited cells or voids for them as
   usual. A port that has just finished a restart stops again only after a
   good credit word with ``RUN`` from every OM, because a ``CLEARED`` word
   of the last restart can still be on its lane (``plane_restart_early``).
#. Each OM stops crediting the port and answers ``STOPPED``.
#. The port waits until every OM has answered ``STOPPED``, until
   ``RPT_AHEAD`` + ``GRANT_LEAD`` + 1 = 13 slots have passed since its first
   report of no cells, which is when its last grant has reached it, and
   until 1 + k ``vomq_depth`` = 257 slots (at k = 8) have passed since its
   last launch. From its first report of no cells on it launches only
   voids. It then returns every credit and idle credit it holds through
   ``RET`` and ``IRET`` (a fatal port returns none, below), and returns at
   once any grant or park that arrives later. It waits until every port
   group has been sent absolute to every OM since its last change, which
   takes one absolute rotation of the port (revised plane chapter, section
   :ref:`plane-cancelled`).
#. ``msf_port_health`` asserts the port reset, and the fabric-domain
   ``epoch`` flop of the port toggles in the same cycle. The reset clears
   the port's counters, so they restart at zero. After the reset is
   released the port clears its tables and then sends ``CLEAR`` with the
   new epoch. Each OM clears what it keeps for the port, frees the port's
   open counts once the port's cells queued in the OM have left, restarts
   the egress sequence check of that source behind those cells and answers
   ``CLEARED``.
#. Once every OM has answered ``CLEARED``, the port sends ``RUN`` and
   raises ``tready``.

The epoch flop must stay outside the port reset. With the flop reset to 0
and toggled, a second restart restarts the port's counters in the epoch
that the OM already holds, so the two ends disagree on every credit
(model run ``plane_epoch_reset``), and its ``CLEAR`` word is refused, so
the handshake never finishes. The reset must not be asserted while a grant is on
its way to the port, or the grant's VOMQ entry is lost and the allocator
counts one cell more than the bank (``plane_reset_grant_lost``). The launch
guard below makes the counts exact even then, so the quiet time and the
guard each keep every grant in the bank, and the fabric uses both.

A restart needs every lane of the port. An OM that never answers, because
its lane is broken, holds the restart in step 3 or 5. The plane silence
watchdog reports it, and only the fabric reset recovers the port.

Fatal port
~~~~~~~~~~

An uncorrectable error in the link list, the free list or the VOQ state of
a port is fatal for that port. Its lists are never walked, because a damaged
link can hand a cell out twice, leave the list early or loop. The port goes
straight to stopping. In step 3 it returns nothing, and the OMs give back
its credits from their open counts at ``CLEAR``. At the port reset the
VOQ manager adds the buffer size less its protected free count to event 14
(``FATAL_DROP``), so every stranded cell is counted once. The free count is
a flop counter with its own parity, kept beside the free pool and the
FIFO of freed addresses. Model run ``plane_fatal_restart`` checks that the
open counts return exactly the credits that a fatal port leaves, and
``plane_fatal_leak`` shows that without them the output keeps those credits
outstanding for good.

A double-bit error in the plane state that an OM keeps for one source (one
row of the credit scheduler's request or credit store) is repaired by a
restart of that source port, which ``msf_port_health`` starts as for a
fatal port. A double-bit error in state that the outputs of an OM share
(free rows, bank state, address queues) takes every output of that OM
through flushing and reset together.

Output states
-------------

The states of an output, their transitions and what the output does and
drops in each are specified in the interface chapter (section
:ref:`interface-output-states`).

What each unit does
-------------------

Receiver
~~~~~~~~

The receiver (``msf_ingress_rx``) lowers ``tready`` only at a cell boundary:
when the port leaves enabled it lets the cell that has started finish, and
``tready`` is low from the cycle after its second beat. A port in draining,
flushing, disabled, stopping or clearing therefore never cuts a cell. The
port reset waits for the same boundary. If the source never sends the
second beat, the ingress stall watchdog drops the partial cell and the
receiver is then at a boundary, with ``tready`` low (interface chapter,
sections :ref:`interface-axis-rules` and :ref:`interface-watchdogs`).

Every receiver drops new cells for an output that is not enabled, as
``BAD_DST``, following ``out_state_o`` with the delay that the interface
chapter gives (section :ref:`interface-output-states`).

VOQ manager
~~~~~~~~~~~

A flush walks the VOQ lists of the port at the read rate, one cell per
slot on the read port, visiting the 256 VOQs in order and each list from its
head. Every cell that it frees is counted once in event 13
(``FLUSH_DROP``), and the scheduler is told the cell's VOQ and whether it
held a credit, so that its credit returns through ``RET`` of its class (idle
credits included) or its request is cancelled through ``CAN``. The walk
starts 13 slots after the port's first report of no cells, when its last
grant has reached it. From then on the port launches only voids, so the
walk has the read port in every slot and ends within 1,024 slots.

A discard for a disabled output is a dequeue with a discard flag. The
ingress scheduler issues it for a VOQ of that output whose credited cells
have all launched and whose discard count is not zero, in a slot with no
launch dequeue. While any VOQ of the port has a discard pending the port
reports no launchable cell in every second slot, so the discards take at
least half of the read rate. The cell is counted in event 15
(``DIS_DROP``). The port reports ``discard_busy`` to ``msf_port_health``
while any discard count is not zero.

After a port reset the free pool counter restarts at zero and the FIFO of
freed addresses is empty, so every address is free without a walk, and the
VOQ state tables are cleared one entry per cycle. The port takes no cell
until its tables are cleared.

Ingress scheduler
~~~~~~~~~~~~~~~~~

The ingress scheduler drives the link state of its request words from the
port state (``RUN`` in enabled and draining, ``STOP`` from flushing to
stopping, ``CLEAR`` in clearing) and reports no launchable cell in every
state but enabled and draining.

When an output leaves enabled, the scheduler cancels at once the
uncredited cells of the output's four VOQs. It adds each VOQ's uncredited
count to ``CAN`` of its (output, class) and to the VOQ's discard count, and
sets its uncredited count to zero. It also returns any idle credit it holds
for the output. Credited cells still launch, because nothing after the
VOMQs may stall, and the output delivers them while it drains and discards
them while it flushes.

Cancelled requests
~~~~~~~~~~~~~~~~~~

Every uncredited cell that a port discards has its request withdrawn
through the cancelled counter ``CAN`` of its (output, class), so the
output's pending requests stay equal to the port's uncredited cells. The
counter group, its words, the pending count at the OM and its range checks
are specified in the revised plane chapter (section
:ref:`plane-cancelled`).

Launch guard and lane guard
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port has a launch guard and a lane guard in the fabric domain, placed
between ``msf_ingress_sched`` and the IM input of the Clos core. The launch
guard takes every grant of the port from the grant bus, as the port does,
and holds it until its launch slot. In a slot in which the port is in reset
it drives a void for the grant's (j, c) with the port as source in place of
``launch_o``, so every grant lands in the VOMQ bank. An assertion checks
that the allocator's count of every VOMQ equals the bank's at its fixed
offset. While the port is in reset, the lane guard drives a good idle
request word in both cycles of every meeting, with group 0 in every field,
``STOP`` and the port's ``epoch``, and the port's count report to the
allocator is held at zero. Credit words that reach the port in reset are
dropped with the port's plane receiver.

Credit scheduler
~~~~~~~~~~~~~~~~

An output that is not enabled issues no credit and parks no idle credit.
Its outstanding count falls as its credited cells are delivered or
discarded and as the ports return their idle credits. Its plane state per
source is never cleared by an output reset. Clearing it made the next
absolute ``REQ`` of every port a burst of phantom requests, and the
model's credit conservation fails at the first output reset that does it
(``plane_output_clear``). The source share counts of the output clear
themselves, because the outstanding count is zero for the four slots that
their clear needs before the output reset.

Output module
~~~~~~~~~~~~~

The OM reads a flushing output's cells and discards them without waiting
for ``eg_rdy_i``: in their planned slots while the output is on the plan,
and in spare bank cycles while it is off. A cell of a flushing output that
arrives from the COM is written and read like any other, so the bank rules
are unchanged, and it is discarded at its read. Each discarded cell frees
its credit and is counted in event 23 (``OUT_DROP``). A discarded cell is
reported to the credit scheduler with its source, as a cell taken by the
egress is. The flush ends when the output's queue is empty and its
outstanding count is zero.

With reads that waited for ``eg_rdy_i``, an output that had left the plan
with its egress FIFO full behind a stalled port was never read again, and
its flush never ended (``output_flush_stall``).

Egress
~~~~~~

A draining output delivers normally. A flushing or disabled output takes no
new cell into its FIFO and starts no new cell on ``m_axis``, and finishes
the cell on offer if the sink takes it. When the output reset is asserted,
the cells still in the FIFO are added to event 23 before the FIFO is cleared
(``output_fifo_clear`` shows the loss without that count). The reset is
asserted only while no beat is on offer, so a sink that holds
``m_axis_tready_i`` low in the middle of a cell keeps that cell's second
beat on offer, and the output stays disabled, until it takes it
(``output_beat_cut`` shows the withdrawn beat otherwise). The flush itself
does not wait for the sink.

AXI4-Stream rules, watchdogs, logs and registers
-------------------------------------------------

What the ports do at every change of state, the watchdogs and their
limits, the event classes and error logs with their interrupt bits, the
release 2 registers and the statistics events added are specified in the
interface chapter (sections :ref:`interface-axis-rules`,
:ref:`interface-watchdogs`, :ref:`interface-error-logs` and
:ref:`interface-release2-registers`). ``msf_port_health`` counts the limits
and reports every firing and every completed command on ``event_o``.
``msf_regs`` keeps the logs and the interrupt bits.

Verification
------------

The tests below are written from this chapter, and none exists yet. Each
names the review row or model run it comes from. Every test checks, with
the exactly-once scoreboard of the harness against the reference model,
that every accepted cell is delivered once, in order, to its own port, or
counted in one drop counter, and that every output's outstanding count
returns to its idle level, and it runs with the AXI4-Stream protocol
assertions on every port.

.. list-table:: Directed tests to write
   :header-rows: 1

   * - Test
     - From
     - Stimulus and check
   * - restart handshake
     - P3, ``plane_restart``
     - with one port quiet, restart it; ``CLEARED`` with the new epoch from
       every OM within a frame of the first ``CLEAR`` word
   * - two restarts back to back
     - F3, ``plane_epoch_reset``
     - restart one port twice with no traffic between; both complete and the
       second ``CLEAR`` carries epoch 0
   * - lost park at restart
     - P2, ``plane_restart_loss``
     - corrupt the credit word that carries a parked increment to a port
       that has just sent ``STOP``; the outstanding count returns to its
       idle level after ``CLEARED`` and no later park is refused
   * - lost grant at restart
     - P2
     - as above with one requested cell and its grant's word corrupted
   * - lost absolute return at restart
     - P2, ``plane_residue_leak``
     - with two granted cells and an idle credit at the port, corrupt the
       absolute word of returns during the rotation wait
   * - cells in the OM at ``CLEAR``
     - P2
     - restart a port while its cells sit in an OM whose output is stalled;
       ``CLEARED`` only after they have left
   * - port reset under full load
     - F3, ``plane_reset_grant_lost``
     - reset one port while the others send into the same OMs at 0.98;
       the VOMQ count assertion holds and every flow stays in order
   * - grant to a port in reset
     - F3, ``plane_reset_void``
     - force a grant onto the grant bus of a port in reset (testbench
       backdoor); a void lands in the VOMQ and is counted at the OM
   * - fatal port
     - F4, ``plane_fatal_restart``
     - a double-bit error in a link entry, a head, a tail and a length
       under traffic; ``FATAL_DROP`` equals the cells the port held, and
       every output's outstanding count returns
   * - disable, flush and re-enable an output
     - F2, ``plane_output_reset``
     - 16 sources load one output, which is flushed and enabled again;
       every source's rate after the enable equals its rate before
   * - cancel crossing a grant
     - ``plane_cancel_cross``
     - disable an output in the slot in which its grant to a port is on
       the credit lane; the port returns the grant, and a cell sent after
       the re-enable is credited
   * - cancelled counter across the wrap
     - ``plane_pending_wrap``
     - flush 5,000 uncredited cells of one VOQ in bursts; no plane error is
       counted and later cells are credited
   * - port held disabled
     - F2
     - keep a port disabled under traffic to its outputs; the other sources
       keep their rates and the port holds no credit
   * - output reset under full load
     - F1, ``plane_output_clear``
     - reset an output under full load from every source; after one resync
       rotation every counter pair agrees and the output's rate is back
   * - egress stall with auto flush
     - F5, ``output_flush_stall``
     - hold ``m_axis_tready_i`` low until the watchdog flushes an output
       that is off the plan with its FIFO full; the flush ends, and
       ``OUT_DROP`` counts the FIFO's cells at the reset
   * - disable and reset in the middle of a cell
     - F6, ``output_beat_cut``
     - disable and reset an output, and an ingress port, in the cycle after
       each first beat; no beat is withdrawn and no cell is cut
   * - access after each reset
     - requirements
     - an APB access and an AXI4-Stream transfer in the first cycle after a
       port reset and after an output reset ends
   * - double-bit error in a credit scheduler row
     - F1
     - the source port restarts, and every other source keeps its rate
