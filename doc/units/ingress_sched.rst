Ingress scheduler
=================

The ingress scheduler (``msf_ingress_sched``) is placed once per port
between the VOQ manager, the slot allocator and the request and credit
plane. It keeps the credit state and the hold-down of every VOQ of its port,
reports the launchable cells to the allocator, picks a VOQ when a grant
arrives, launches the cell or a void, and exchanges plane messages with the
output modules.

The unit is built from five blocks.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``msf_isched_elig``
     - per-VOQ credited counts and holds in flops, the pick arbiters and the
       count report
   * - ``msf_isched_ctr``
     - plane counter tables, enqueue and credit-message handling, the
       credit-hold and idle-credit sweeps
   * - ``msf_isched_req``
     - pending-counter tracking and the request message builder
   * - ``msf_isched_launch``
     - dequeue requests, the wait for the response, cell or void launch
   * - ``msf_isched_table``
     - one state table: a ``msf_ram_1r1w`` per read port with write
       forwarding

Throughout, X is the real slot shown by ``tb_i.slot``, phase 0 and phase 1
are its two cycles, i = ``port_idx_i`` / n (the upper bits of the port
number, taken by a shift), NV = 4 n k is the number of VOQs,
and P = n k is the number of outputs.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Timing
   * - ``port_idx_i``
     - in
     - port number, tied to a constant; the five blocks take it as an input
       after ``rst_ni``, so every port shares one elaborated module
   * - ``tb_i``
     - in
     - time base; the slot number is the same in both phases, and the
       phase alternates in every cycle after reset (asserted)
   * - ``cfg_i``
     - in
     - uses ``credit_hold_time``, ``idle_ret_time`` and ``resync_interval``
   * - ``enq_i``
     - in
     - one admitted cell per slot, valid in phase 0, phase 1 or both; a
       cell seen in both phases of one slot counts once
   * - ``deq_o``
     - out
     - register, held for the whole slot after the pick
   * - ``deq_i``
     - in
     - first beat with status in phase 0 of slot X + ``DEQ_LAT``, second
       beat in phase 1
   * - ``cnt_o``
     - out
     - register, changes at slot boundaries
   * - ``grant_i``
     - in
     - sampled in phase 0; it feeds the pick directly, so it must come
       from a register
   * - ``launch_o``
     - out
     - register, first beat in phase 0, second in phase 1
   * - ``req_o``
     - out
     - register, held for the whole slot, all zero on an idle lane slot
   * - ``crd_i``
     - in
     - sampled in phase 0
   * - ``ev_o``
     - out
     - ``void_sent`` and ``plane_err``, one cycle per event; other bits zero

Reset and table initialization
------------------------------

Every flop is cleared by ``rst_ni``. The tables are RAMs and are cleared by
the unit itself: for 2 NV cycles after reset (512 cycles in ``CFG_64``) it
writes zero to every entry. During that time ``cnt_o`` reports zero, no
request message is sent, credit messages are ignored, and ``enq_i`` and
``grant_i`` must stay low. An assertion checks this. The first enqueue may
come in the first cycle after those 2 NV cycles.

State
-----

Per-VOQ state that the pick and the report read in every slot is kept in
flops. Everything else is in per-field tables (``msf_isched_table``), each
of which allows one read and one write per cycle.

.. list-table:: Flops
   :header-rows: 1

   * - State
     - Per
     - Bits
     - Meaning
   * - credited
     - VOQ
     - 11
     - credited cells at the head of the VOQ
   * - release
     - VOQ
     - ``slot_w``
     - release slot T + 1 + k q of the last pick
   * - held at pick
     - VOQ
     - 1
     - flow held at logical slot X + ``GRANT_LEAD``
   * - held at report
     - VOQ
     - 1
     - flow held at logical slot X + ``RPT_AHEAD``
   * - fresh
     - VOQ
     - 1
     - picked, or given its first credit, since the last visit of the hold
       sweep
   * - idle held
     - output
     - 1
     - the port holds the idle credit of the output
   * - idle new
     - output
     - 1
     - the idle credit was parked since the last visit of the idle sweep
   * - starved
     - output
     - 1
     - starved bit of the last good credit message from the output's OM
   * - pending
     - counter
     - 1
     - the counter changed since its last request message

.. list-table:: Tables
   :header-rows: 1

   * - Table
     - Entries
     - Bits
     - Read ports
     - Contents
   * - requested
     - NV
     - 12
     - 2
     - ``RCTR_REQ`` counter
   * - granted
     - NV
     - 12
     - 1
     - the port's copy of ``CCTR_GRANT``
   * - returned
     - NV
     - 12
     - 1
     - ``RCTR_RET`` counter
   * - hold age
     - NV
     - 17 - log2 NV
     - 1
     - hold sweep visits that found the VOQ credited and not fresh
   * - parked
     - P
     - 12
     - 1
     - the port's copy of ``CCTR_PARK``
   * - idle used
     - P
     - 12
     - 2
     - ``RCTR_IUSE`` counter
   * - idle returned
     - P
     - 12
     - 1
     - ``RCTR_IRET`` counter
   * - idle age
     - P
     - 17 - log2 P
     - 1
     - idle sweep visits with the idle credit unused
   * - sent per VOQ
     - 2 NV
     - 12
     - 1
     - last value sent of ``RCTR_REQ`` and ``RCTR_RET``
   * - sent per output
     - 2 P
     - 12
     - 1
     - last value sent of ``RCTR_IUSE`` and ``RCTR_IRET``

The uncredited cells of a VOQ are not stored. They are requested less
granted, because every uncredited cell has been requested and a granted
change is accepted only up to requested less granted. A grant beyond the
uncredited cells is therefore refused as a plane error, and nothing needs to
be returned for it.

A table read in cycle c returns its data in cycle c + 1 and includes a write
of the same cycle c (``msf_isched_table`` forwards it, because the RAM returns
the old data). Each operation below reads in one cycle and writes in the
next, so an operation sees the writes of every operation that read before
it, and two operations on one entry in consecutive cycles need no further
bypass.

Table schedule
--------------

In every slot each table gets at most one operation per phase. An operation
named in phase 0 reads in phase 0 and writes in phase 1. An operation named
in phase 1 reads in phase 1 and writes in phase 0 of the next slot.

.. list-table::
   :header-rows: 1

   * - Table
     - Phase 0
     - Phase 1
   * - requested, copy A
     - enqueue (read, +1)
     - hold return (read, + n)
   * - requested, copy B
     - request message (read)
     - credit message (read for the range check)
   * - granted
     - enqueue (read)
     - credit message (read, write)
   * - returned
     - request message (read)
     - hold return (+ n) or bad-status return (+1)
   * - hold age
     - hold sweep (read, write a slot later)
     -
   * - parked
     -
     - credit message (read, write)
   * - idle used
     - enqueue (read, +1); request message (read, copy B)
     -
   * - idle returned
     - request message (read)
     - idle return (read, +1)
   * - idle age
     - idle sweep (read, write a slot later)
     -
   * - sent tables
     - request message (read, write)
     -

Both copies of a replicated table take the same writes. A bad-status return
and a hold return cannot share the returned table in one slot, so the hold
sweep waits a slot when a bad status comes in.

The credited counts in flops take their changes at fixed phases: a credit
message adds at the end of phase 0 and a hold return clears at the end of
phase 0; an enqueue on the idle credit adds one and the pick takes one at
the end of phase 1. Changes that meet on one VOQ in one cycle are merged.

Event timing
------------

.. list-table:: When an event is seen
   :header-rows: 1

   * - Event in slot X
     - Seen by the pick from slot
     - Seen in ``cnt_o`` from slot
     - Seen in ``req_o`` from slot
   * - enqueue (``enq_i``)
     - X + 2
     - X + 2
     - X + 3
   * - credit message (``crd_i``)
     - X + 2
     - X + 2
     -
   * - pick (``grant_i``)
     - X + 1
     - X + 1
     -
   * - bad status on ``deq_i`` first beat
     -
     -
     - X + 2

An enqueue of slot X sees the credit message of slot X. It takes the idle
credit when requested equals granted and the idle credit is held.

A cell that comes back with any status other than ``DEQ_OK`` is replaced by
a void, and its credit goes back through the returned counter of its
(output, class), exactly once, even when the cell rode an idle credit. The
output module accepts returns up to granted plus idle used less returned,
so the idle credit is not lost.

Pick pipeline
-------------

.. list-table::
   :header-rows: 1

   * - Slot, phase
     - Step
   * - X, 0
     - the 4 k arbiters (one per OM and class, ``msf_rr_arb`` of n) run
       from flops; ``grant_i`` selects one and the result is registered
   * - X, 1
     - the picked VOQ loses one credited cell, its release slot is set to
       X + ``GRANT_LEAD`` + 1 + k q, both held bits are updated, and the
       count report for slot X + 1 is built from the updated bits
   * - X + 1
     - ``deq_o`` is driven
   * - X + 4, 0
     - the first beat comes back; a status other than ``DEQ_OK`` turns the
       launch into a void and returns the credit
   * - X + 5
     - ``launch_o`` carries the cell or void of logical slot T = X + 5

A VOQ is pickable when it holds a credited cell, its flow is not held at T,
and the hold sweep is not returning its credits in the same cycle. The held
bits are updated every slot by comparing the release slot for equality with
X + ``GRANT_LEAD`` + 1 and X + ``RPT_AHEAD`` + 1, so a hold survives the
slot-counter wrap. The longest hold (1 + 31 k slots) must be shorter than
the slot counter, which an elaboration check enforces.

The count report of slot Y sums, per OM and class, the saturated credited
count (0 to 3) of every VOQ not held at Y + ``RPT_AHEAD``, and counts those
VOQs, each saturating at 3.

The report path is kept short for the clock. Each VOQ steps its own
saturated count for the pick and the increment of phase 1, so the report
never waits for a read of the NV credited counts, and the per-group sums
are trees of saturating adds. The compare values X + ``GRANT_LEAD`` + 1 and
X + ``RPT_AHEAD`` + 1 and the release slot of the pick are registered in
phase 0, which is why the slot number must not change within a slot. The
read ports of the credited counts are switched between the phases by a
local flop that follows ``tb_i.ph``.

A void carries route {vd 1, drp 0, dst j n, src ``port_idx_i``, class c},
metadata zero and an all-zero data beat, which is a valid SECDED codeword.

Request messages
----------------

The message of slot X goes to OM (i + X) mod k. The counter is chosen in
phase 1 of slot X - 2, read in phase 0 of slot X - 1 and encoded in phase 1
of slot X - 1. The 10 n counters of each OM (requested and returned per
output and class, idle used and idle returned per output) each have a
pending bit, and one ``msf_rr_arb`` per OM picks among them. A pending
idle used counter of the OM goes first, lowest output first, and the
arbiter does not advance in that slot, so a returned change never leaves
ahead of an idle use that was pending when it was chosen. An increment
carries the counter less its last sent value. Every ``resync_interval``-th
lane slot of an OM (0 acts as 1) sends the absolute value of the next
counter in a fixed cycle over all 10 n counters instead, whether or not it
is pending. Sending a counter clears its pending bit and stores the value
sent. A change written in the read cycle is included in the value, so the
clear wins over a set in that cycle.

Credit messages
---------------

A message from OM (i + X - ``LANE_LAT``) mod k is discarded, and counted as
``plane_err``, when it is not all zero and its code shows any error, its
``dst`` is not ``port_idx_i``, or, with ``vld`` set, its output does not
belong to that OM or its counter is reserved. A good message records the
starved bits of the OM. A ``CCTR_GRANT`` change (the increment, or the
absolute value less the copy) is applied only if it does not exceed
requested less granted. A ``CCTR_PARK`` change is applied only if it leaves
the idle credit at zero or one. A change outside those ranges is discarded
and counted.

Sweeps
------

The hold sweep visits one VOQ per slot, so it sees each VOQ every NV slots,
and one slot later for every slot in which a bad-status return holds it. A
VOQ counts as fresh from its first credit (credited count from zero to
above zero), and from every pick, until the next visit. A visit ages a VOQ
that holds credited cells and is not fresh, and clears the age of any other
VOQ. When the age reaches ``credit_hold_time`` / NV, rounded up, the
credited cells n are taken back: returned + n, requested + n, credited 0.
The return therefore comes at least ``credit_hold_time`` slots after the
later of the first credit and the last pick, and less than
``credit_hold_time`` + 2 NV slots after it (+ NV when ``credit_hold_time``
is a multiple of NV), plus the slots the sweep was held. More credits for a
VOQ that already holds some do not make it fresh, so a VOQ starved by
strict priority still returns its credits.

The count n is read with the visit in phase 1, with that cycle's increment
or pick applied, and registered, so the return in phase 0 does not wait for
a read of the NV credited counts.

The idle sweep visits one output per slot, every P slots. A park marks the
idle credit as new, and the next visit clears the mark and the age. After
that the credit ages at each visit while it stays unused. It is returned
(idle returned + 1) at the first visit where the age has reached
``idle_ret_time`` / P, rounded up, and the starved bit of the output is
set. The return therefore comes no earlier than ``idle_ret_time`` slots
after the park and, when the output is already starved, less than
``idle_ret_time`` + 2 P slots after it (+ P when ``idle_ret_time`` is a
multiple of P).

Both limits are computed from the registers into flops, so a register write
takes effect one cycle later.

Verification
------------

``make unit-ingress_sched`` runs ``tb_ingress_sched`` on ``CFG_64`` with
port 10, a fixed seed and assertions on. The testbench holds its own model
of the port: a VOQ manager with a FIFO per VOQ that answers ``DEQ_LAT``
slots after a dequeue, an allocator that grants only pairs whose reported
counts, less its grants of the last ``ALLOC_INFLIGHT`` slots, are above
zero, with random q, and an OM that decodes ``req_o``, keeps the far-end
copy of every counter and sends grants, parks, absolute values, corrupted
messages and over-grants. It checks:

* every pick against the model's credited cells and release slots, and a
  void exactly when the model has no launchable VOQ in the granted group,
* the launched cell and its order per VOQ, and the void header fields,
* ``cnt_o`` in every slot against the model,
* every request message, whose far-end value must equal the port's counter
  at the read time, and that all counters settle at the end,
* the ``void_sent`` and ``plane_err`` counts,
* the time from a credit or a park to its return, where a case measures it.

The cases run in one simulation. Each case, and each trial of the two
timing cases, starts from reset.

The stimulus and checks of a slot run in one ``always`` block, and the
test sequence hands it one slot at a time. Verilator would otherwise copy
the slot task into each of its callers, and the build of the unit test
took about four minutes instead of about one.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Stimulus
   * - random
     - 6,000 slots on 24 VOQs of 3 OMs, q up to 31 starting 300 slots
       before the slot-counter wrap, 2 % bad dequeue status, 2 % damaged or
       misaddressed credit messages, 1 % over-grants, idle credits parked,
       then a drain
   * - hot
     - 3,000 slots on two VOQs of one OM and class, q = 0, a grant in every
       feasible slot
   * - reset
     - reset after 700 slots of traffic on 16 VOQs of all OMs, then an
       enqueue in the first slot after table initialization
   * - idle
     - one idle credit taken by a cell, a second one held for 2,000 slots
       without a starved mark, then starved, with ``idle_ret_time`` = 640
   * - idle drop
     - two cells that each take an idle credit and come back with
       ``DEQ_HDR_ERR`` and ``DEQ_MISMATCH``; the returned counter of the
       class must read exactly 1, idle used 1, requested and idle returned 0
   * - idle timing
     - eight parks on a starved output, 8 slots apart in the phase of the
       idle sweep, ``idle_ret_time`` = 600; each return must come at least
       600 and at most 736 slots after the park
   * - hold
     - three credited cells never granted, ``credit_hold_time`` = 1,024
   * - hold timing
     - the hold case eight times, with ``credit_hold_time`` 1,000 and 1,024
       and the first credit 37 slots later in the sweep each time; each
       return must come at least ``credit_hold_time`` - 2 slots (the model
       applies a grant two slots after the port) and at most the limit
       rounded up to NV, plus NV and 64 slots, after the first credit

The figures below were measured by ``make unit-ingress_sched`` (seed 1).

.. list-table:: Measured
   :header-rows: 1

   * - Case
     - Cells launched
     - Voids (model)
     - Bad status
     - Plane errors (model)
     - Other
   * - random
     - 3,022
     - 63 (63)
     - 62
     - 94 (94)
     - 145 holds across the wrap, 36 idle credit uses
   * - hot
     - 1,610
     - 0 (0)
     - 0
     - 6 (6)
     - 21 slots with enqueue, pick and credit message on one VOQ, 44
       with enqueue, pick and request message on one VOQ
   * - reset
     - 1,184
     - 0 (0)
     - 0
     - 8 (8)
     -
   * - idle
     - 1
     - 0 (0)
     - 0
     - 0 (0)
     - idle credit returned 38 slots after the first starved mark
   * - idle drop
     - 0
     - 2 (2)
     - 2
     - 0 (0)
     - 2 idle credit uses, each output's returned counter at 1
   * - idle timing
     - 0
     - 0 (0)
     - 0
     - 0 (0)
     - returns seen 654 to 710 slots after the park
   * - hold
     - 3
     - 0 (0)
     - 0
     - 0 (0)
     - credits seen returned at the far end 1,203 slots after they were
       all granted
   * - hold timing
     - 3 per trial
     - 0 (0)
     - 0
     - 0 (0)
     - returns seen 1,035 to 1,227 slots after the first credit

Of the 63 voids in the random case, 62 replace cells with a bad status and
1 follows a grant for a pair that had no launchable VOQ at the pick.

Note that in ``CFG_64`` the credit message and the request message of one
slot always belong to different OMs (the lanes are ``LANE_LAT`` OMs apart),
so a credit message and a request message cannot name the same VOQ in one
slot. The hot case therefore counts the two three-way meetings that can
occur on one VOQ.

Known limits
------------

* A hold return or a bad status can leave a count that the allocator has
  already used, so the grant that follows may find nothing and launch a
  void.
* The testbench runs ``CFG_64`` only. ``CFG_16`` and ``CFG_PROOF`` are
  linted but not simulated.
