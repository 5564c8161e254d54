Ingress scheduler
=================

The ingress scheduler (``msf_ingress_sched``) is placed once per port
between the VOQ manager, the slot allocator and the request and credit
plane. It keeps the credit state and the hold-down of every VOQ of its port,
reports the launchable cells to the allocator, picks a VOQ when a grant
arrives, launches the cell or a void, and exchanges request and credit
words with the output modules over the vector plane.

The unit is built from the blocks below.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``msf_isched_elig``
     - the credited levels and fresh marks of every VOQ and the pick
       arbiters
   * - ``msf_isched_hold``
     - the hold states and step phases of every VOQ, the admission of a
       pick at the granted q and the count report
   * - ``msf_isched_cred``
     - the full credited count of every VOQ, kept as credits in and credits
       out in two tables with their read-modify-write pipelines
   * - ``msf_isched_cal``
     - the release calendar, one row of VOQs per release slot
   * - ``msf_isched_ecc_table``
     - one SECDED table for the three blocks above: a ``msf_ram_1r1w`` per
       read port with write forwarding, coded in segments of at most 64 bits
   * - ``msf_isched_ctr``
     - the port's plane counters (requested, returned, idle used, idle
       returned) in a RAM row per OM with their increments, the fold that
       feeds the snapshot, the enqueue, the credit-hold and idle-credit
       sweeps
   * - ``msf_isched_plane_rx``
     - the credit word receiver, made of the two blocks below
   * - ``msf_isched_credit_rx``
     - credit word correction and checks, the copies of granted and
       parked, and the range checks that decide the granted changes
   * - ``msf_isched_meter``
     - the metered count of every VOQ and the pick that hands them to the
       credited counts
   * - ``msf_isched_req``
     - the snapshot, the values last sent and the request word builder
   * - ``msf_isched_launch``
     - dequeue requests, the wait for the response, cell or void launch
   * - ``msf_isched_phase``
     - one local copy of the slot phase, a flop that follows ``tb_i.ph``
       and is checked against it, kept as a leaf so that synthesis does not
       merge the copies of a block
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
     - register (``req_word_t``), word 0 of the meeting in phase 0 and word
       1 in phase 1, all zero during table initialization
   * - ``crd_i``
     - in
     - ``crd_word_t``, sampled in every cycle, word 0 in phase 0 and word 1
       in phase 1
   * - ``ev_o``
     - out
     - ``void_sent``, ``plane_err``, ``ecc_corr`` and ``fatal``, one cycle
       per event; other bits zero

Reset and table initialization
------------------------------

Every flop is cleared by ``rst_ni``. The tables are RAMs and are cleared by
the unit itself: for 2 NV cycles after reset (512 cycles in ``CFG_64``) it
writes zero to every entry, and the calendar, which has at most 2 NV rows,
is cleared in the same cycles. During that time ``cnt_o`` reports zero, no
request word is sent, credit words are ignored, and ``enq_i`` and
``grant_i`` must stay low. An assertion checks this. The first enqueue may
come in the first cycle after those 2 NV cycles.

State
-----

Only the per-VOQ bits that the pick arbiters, the count report and the hold
sweep read in every slot are kept in flops, as vectors of NV bits. Every
event of a slot names its VOQ, so each vector is updated through a decoded
mask and no logic searches a table. The port's plane counters are a RAM
with one row per OM. Each counter has a small increment in flops, and the
row of the OM that the snapshot reads is folded in every slot: the row, its
increments and the events of that cycle are added, written back and
registered as the snapshot, and the increments of the row are cleared. The
values last sent and the copies of granted and parked are RAMs with one row
per OM, read and written once per meeting, and the other tables allow one
read and one write per cycle: ``msf_isched_table`` for the sweep ages and
``msf_isched_ecc_table``, with SECDED, for the eligibility state.

.. list-table:: Flops
   :header-rows: 1

   * - State
     - Per
     - Bits
     - Meaning
   * - credited levels
     - VOQ
     - 4
     - credited count at least 1, 2, 3 and 4 (a thermometer code)
   * - hold state
     - VOQ
     - 2
     - steps left to release as the report sees them: released, admissible
       into a VOMQ of one cell or more, of two cells or more, or waiting in
       the calendar
   * - pick free
     - VOQ
     - 1
     - released as the pick sees it
   * - step phase
     - VOQ
     - log2 k
     - slot modulo k in which the hold takes its steps
   * - slot copy
     - port
     - log2 k
     - the slot modulo k, a copy of ``tb_i`` for the step compares
   * - fresh
     - VOQ
     - 1
     - picked, or given its first credit, since the last visit of the hold
       sweep
   * - release row
     - VOQ
     - 1
     - the corrected calendar row of the next slot's two-cell steps, read
       a slot ahead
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
     - starved bit of the last good credit word from the output's OM
   * - requested, returned increments
     - VOQ
     - log2(k + 1) each
     - changes of ``REQ`` and ``RET`` since the last fold of their row
   * - idle used, idle returned increments
     - output
     - log2(k + 1) each
     - changes of ``IUSE`` and ``IRET`` since the last fold of their row
   * - room
     - output of one OM, class
     - 12
     - requested less granted for the credit word's OM, two copies (before
       and after word 0)
   * - open
     - VOQ
     - 1
     - requested is above granted, so an enqueue cannot take the idle
       credit
   * - metered
     - VOQ
     - 11
     - granted credits not yet added to the credited count

.. list-table:: Tables
   :header-rows: 1

   * - Table
     - Entries
     - Bits
     - Read ports
     - Contents
   * - credits in
     - NV
     - 11 + 5
     - 3
     - credits received: credit-message changes and enqueues on the idle
       credit, modulo 2,048
   * - credits out
     - NV
     - 11 + 5
     - 2
     - credits used: picks and credit-hold returns, modulo 2,048
   * - calendar
     - R
     - NV + SECDED per 64 bits
     - 1
     - one bit per VOQ whose two-cell step starts at the row's slot
   * - hold age
     - NV
     - 17 - log2 NV
     - 1
     - hold sweep visits that found the VOQ credited and not fresh
   * - idle age
     - P
     - 17 - log2 P
     - 1
     - idle sweep visits with the idle credit unused
   * - counters
     - k
     - 10 n 12
     - 1
     - ``REQ``, ``RET``, ``IUSE`` and ``IRET`` of the outputs of one OM, as
       of the row's last fold
   * - sent
     - k
     - 10 n 12
     - 1
     - values last sent of the 10 n counters of one OM, ordered by group
   * - copies
     - k
     - 5 n 12
     - 1
     - the port's copies of ``GRANT`` and ``PARK`` for the outputs of one OM

The uncredited cells of a VOQ are not stored. They are requested less
granted, because every uncredited cell has been requested and a granted
change is accepted only up to requested less granted. A grant beyond the
uncredited cells is therefore refused as a plane error, and nothing needs to
be returned for it. A cell of a VOQ holds either an uncredited request, a
metered credit or a credited count.

A table read in cycle c returns its data in cycle c + 1 and includes a write
of the same cycle c (both table modules forward it, because the RAM returns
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
   * - hold age
     - hold sweep (read, write a slot later)
     -
   * - idle age
     - idle sweep (read, write a slot later)
     -
   * - counters
     - fold of the snapshot's OM (read a cycle before, write); read of the
       credit word's OM
     - read of the next slot's snapshot row
   * - sent
     - write of the meeting's values sent; read of the row two meetings
       ahead, for the snapshot
     - read of the next meeting's row, for that write
   * - credits in, copy A
     - metered credits (read, + change)
     - enqueue on the idle credit (read, +1)
   * - credits in, copy B
     - hold sweep (read)
     -
   * - credits in, copy C
     -
     - refresh of the pick (read)
   * - credits out, copy A
     - hold return (read, + n)
     - pick (read, +1)
   * - credits out, copy B
     - hold sweep (read)
     -
   * - calendar
     - release row of the next slot (read, cleared in phase 1, registered)
     - hold of the pick (read, row written back with the VOQ set)

Every copy of a replicated table takes the same writes.

Credited counts
---------------

The credited count of a VOQ is credits in less credits out, modulo 2,048.
Split this way, each table takes at most two read-modify-writes per slot: the
metered credits of one VOQ are added to credits in during phase 0 and an enqueue
on the idle credit adds one during phase 1, while a hold return adds the
returned count n to credits out during phase 0 and a pick adds one during
phase 1. A hold return and metered credits on one VOQ in one slot leave
exactly the metered credits.

The flops keep four levels of each count, set when it is at least 1, 2, 3
and 4. The arbiters read the first level and the report the first three.
Every change is stepped on the levels from the event alone (a credit of a
cells lifts each level by a), except the fourth level after a pick, because
the levels cannot tell a count of 4, which drops below the fourth level,
from a larger one. The tables therefore return the
fourth level of the VOQ picked in slot X from a flop in phase 1 of slot
X + 1. The pick reads credits out of its VOQ on copy A in phase 1 of X for
its own write, and copy C of credits in reads the same VOQ in that cycle.
In phase 0 of X + 1 the count is formed from those two reads, less the
pick, plus an increment of phase 1 of X and metered credits of that phase 0
on the same VOQ, whose writes land after the reads. Its fourth level is
registered at the end of phase 0. The returned level replaces the fourth
level before the step of phase 1, so a VOQ picked in two consecutive slots
steps correctly. Copy C costs one more table of NV entries and keeps the
decoder and the subtraction of the credit tables out of the report path.
The hold sweep cannot return credits of that VOQ in X + 1, because the
sweep does not treat a VOQ picked in its visit cycle as stale.

The credited levels take their changes at fixed phases: metered credits and
a hold return at the end of phase 0, an enqueue on the idle credit and the
pick at the end of phase 1. An increment and a pick that meet on one VOQ
cancel. The hold sweep reads copy B of both tables in phase 0 of its visit
slot, with the VOQ held for the whole slot. In phase 1 it adds the metered
credits of that phase 0 on the same VOQ, whose write lands after the read,
and registers the count three times: as read, one up and one down. In the
next phase 0 it returns (``rd_cred``) the one that takes in the increment
and the pick of the visit cycle, whose writes also land after the read. The
hold return of phase 0 is written after the read too, but it belongs to
the VOQ of the previous visit (an assertion checks this). The count thus
reaches the fold and the snapshot in phase 0 of the slot after the visit
from a flop, not from a RAM read and its decoder, and the early read adds
no latency at the ports. Code errors of the sweep read are registered with
it and counted with its hold return. An assertion compares the levels with
every count that the sweep returns. The credit tables schedule their reads
and writes on their own copy of the phase, so the time base input does not
reach the write data of credits in.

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
     - X + 4
   * - grant in a credit word (``crd_i``)
     - X + 3 to X + NV + 2
     - X + 3 to X + NV + 2
     -
   * - pick (``grant_i``)
     - X + 1
     - X + 1
     -
   * - bad status on ``deq_i`` first beat
     -
     -
     - X + 3

An enqueue of slot X sees word 0 of the credit words of slot X, but not
word 1. It takes the idle credit when requested equals granted and the idle
credit is held. A word 1 grant cannot change that decision, because with
requested equal to granted every grant is refused.

A park in word 1 of slot X is checked against the idle credit as it was
before the enqueue of slot X. When that enqueue takes the idle credit, the
enqueue wins and the park is refused and counted in ``plane_err``. An OM
parks a new idle credit only after a request word has carried the use or
return of the previous one, so such a park never comes from a good OM, and
taking it would give the port an idle credit that the OM does not count.

A cell that comes back with any status other than ``DEQ_OK`` is replaced by
a void, and its credit goes back through the returned counter of its
(output, class), exactly once, even when the cell rode an idle credit. The
credit scheduler accepts returns up to the output's outstanding count,
which includes every idle credit issued, so the idle credit is not lost.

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
     - the picked VOQ loses one credited cell, its hold state is set from
       q, a hold with q of 3 or more reads the calendar row of its two-cell
       step X + ``GRANT_LEAD`` + 1 + k (q - 2), and the count report for
       slot X + 1 is built from the updated bits
   * - X + 1, 0
     - a hold with q of 3 or more is written into its calendar row; the
       count of the picked VOQ is formed from the reads of phase 1 and its
       fourth level registered for phase 1
   * - X + 1
     - ``deq_o`` is driven
   * - X + 4, 0
     - the first beat comes back; a status other than ``DEQ_OK`` turns the
       launch into a void and returns the credit
   * - X + 5
     - ``launch_o`` carries the cell or void of logical slot T = X + 5

A VOQ is pickable when it holds a credited cell, the hold sweep is not
returning its credits in the same cycle, and its flow is released or is
held and admissible at the granted q (q of 1 or 2 and at most q steps left
to release). The granted q selects one of three pickable vectors ahead of
the arbiters. A grant that finds no pickable VOQ in its group launches a
void.

The count report of slot Y sums, per OM and class, the saturated credited
count (0 to 3) of every VOQ released at Y + ``RPT_AHEAD`` and counts those
VOQs. It counts the held VOQs with a credited cell and one step left in
``step_flows[1]``, those with one or two steps left in ``step_flows[2]``,
and sums the saturated credited counts of the latter in ``step_cells``.
Every sum saturates at 3.

The report path is kept short for the clock. The next levels and hold states
are computed as vectors from the flops, the masks of the slot's events, the
release row and the returned fourth level, and the per-group sums are trees
of saturating adds. No RAM read or SECDED decoder lies on the path. The
release row comes from flops because the calendar reads and corrects it a
slot ahead (see "Holds"), and the returned fourth level comes from a flop
because the credit tables form it in phase 0 (see "Credited counts"). The
report and the hold flops load only in phase 1, so their next state is
built with the phase taken as 1. The refreshed VOQ and its level are held
for the whole slot after a pick, so they reach the report without the
phase. The calendar row of the pick is registered in phase 0, which is why
the slot number must not change within a slot.

A void carries route {vd 1, drp 0, dst j n, src ``port_idx_i``, class c},
metadata zero and an all-zero data beat, which is a valid SECDED codeword.

Holds
-----

A pick of logical slot T with occupancy q sets the key L = T + k q of its
flow. At a later logical slot T' the flow has e = ceil((L + 1 - T') / k)
steps left to release. It is released when e is zero, and while held it
may enter a VOMQ of q' cells when 1 <= q' <= ``HOLD_DEPTH`` and e <= q',
which is the rule T' + k q' > L. Every step of one hold falls in a slot
with T' = L + 1 modulo k, so the port keeps per VOQ the step phase
(L + 1) mod k and the steps left, not the key. Nothing is compared with a
stale key, however long a flow stays quiet, so the key needs no valid bit
and no sweep.

The report and the pick look at different logical slots. The hold state
holds e for the report, saturated at 3 (the calendar state), and steps in
every phase 1 for logical slot Y + ``RPT_AHEAD`` + 1.

The step phases of all VOQs are compared with a local copy of the slot
modulo k, which is reloaded in every cycle with the slot of the next cycle,
so the ``tb_i`` input does not drive NV compares. The copy is exact from the
second cycle after reset, inside table initialization, and ``a_slot_copy``
checks it against ``tb_i`` from the end of initialization. For the same
reason the hold flops, step phases and report of each OM load on their own
copy of the phase (``msf_isched_phase``, one per OM), and the pick's hold
state on one more.

.. list-table:: Hold state after a pick in slot X (k of 4 or more)
   :header-rows: 1

   * - q
     - State
     - Next step
   * - 0
     - released
     - none
   * - 1
     - one step left
     - released at L + 1
   * - 2
     - two steps left
     - one step left at L + 1 - k
   * - 3 or more
     - waiting in the calendar
     - two steps left at the calendar row of L + 1 - 2 k

A state of one or two steps moves on in every slot whose logical slot
modulo k equals the step phase. The pick reads its own view, two slots
behind the report. A step that the report took in its last two logical
slots is not yet seen by the pick, which therefore adds one step while
the report slot lies 0 or 1 slots past the step phase. The pick free bit
marks VOQs released two slots before, so a long-released VOQ whose step
phase comes round again is not taken for a new step. When k is 4 or more
the steps of one hold are at least four slots apart, so at most one step
lies between the two views. An elaboration check requires it.

Holds with q of 3 or more go into the release calendar at the row of their
two-cell step. It has R_rows rows, the power of two at or above
k (``vomq_depth`` - 1) + 1 (256 in ``CFG_64`` and 128 in ``CFG_16``), and
one bit per VOQ in each row. The pick reads the row modulo R_rows in phase
1 and writes it back with its VOQ set in phase 0 of the next slot. In phase
0 of every slot Y the calendar reads the row of Y + ``RPT_AHEAD`` + 2,
clears it in phase 1 and loads the corrected row into the release row
flops at the end of phase 1. The VOQs of that row take two steps left in
phase 1 of Y + 1. Reading a slot ahead keeps the SECDED decoder of the
calendar off the report path, and the release row costs NV flops.

The rows in use in slot Y belong to slots Y + ``RPT_AHEAD`` + 1 (in the
release row flops) to Y + ``GRANT_LEAD`` + 1 + k (``vomq_depth`` - 3),
fewer than R_rows, so a row is empty before it is reused, and the wrap of
the slot counter (a multiple of R_rows) is harmless. A VOQ waits in at most
one row, because a held VOQ in the calendar state is never picked. The row
of a new hold in slot X is at least X + ``GRANT_LEAD`` + 1 + k, so it lies
beyond the row read in X, which an assertion (``a_ins_ahead``) checks. At k
of 4 it can be the row read in X + 1, in the same cycle as the hold's own
write. The table then forwards the write, so the hold is released on time.

In simulation the block also keeps the key L and a valid bit of every flow,
cleared in the slot before the flow is released, and checks the hold state
against them.

.. list-table:: Hold assertions
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_hold_key``
     - in every slot, the steps left in the report and pick views equal
       those computed from the key
   * - ``a_held_pick``
     - a held flow is picked only with q from 1 to ``HOLD_DEPTH`` and with
       T' + k q - L between 1 and 2^(``slot_w`` - 1) - 1 modulo the slot
       counter
   * - ``a_key_near``
     - no valid key lies more than 31 k + 1 slots ahead, so the modular
       compare is exact

Code errors
-----------

Every word of the credit tables and the calendar carries SECDED, the
calendar in 64-bit segments. A read whose data is used corrects a
single-bit error and reports ``ecc_corr``. The read-modify-writes and the
row clear write corrected words back. Copies B and C of a count table are
only written together with copy A, so an error there is corrected at every
use until the entry next changes. The refresh read of copy C counts its
errors in phase 0, when the refresh uses it. A single-bit error in the
release row is corrected before the row is registered, and is counted in
the cycle of its read. An uncorrectable error is reported as
``fatal`` and the data is used as read. The reports are registered and
counted once per cycle. The credits-in read of phase 0 is made for every
slot at the credit-message VOQ, before the unit knows whether a change is
applied, and its errors are counted only when the change is.

Request words
-------------

The meeting of slot X goes to OM (i + X) mod k. Its words are built in a
pipeline that starts two slots before it.

.. list-table:: Request word pipeline for the meeting of slot X
   :header-rows: 1

   * - Slot, phase
     - Step
   * - X - 3, 1
     - the counter row of the OM is read for its fold
   * - X - 2, 0
     - snapshot: the counter row is folded and registered, and the row of
       values last sent for the OM is read
   * - X - 2, 1
     - the 10 n counters of the snapshot less the values last sent give
       the pending changes, saturated at 127, and per group four level
       bits, set when the largest change of its n counters is above 0, 15,
       30 and 45; the four counters of the absolute field are kept whole
   * - X - 1, 0
     - fields 0 and 1 are picked
   * - X - 1, 1
     - word 0 is built from fields 0 and 1, encoded and registered; fields
       2 and 3 are picked (none beside an absolute field), the round-robin
       pointers and the absolute rotation of the OM move on, and the row of
       values last sent is read again
   * - X, 0
     - word 1 is built, encoded and registered; the row of values last sent
       is written back

A group has a field left while its level bit for the fields it already
has is set. The fields are filled by the pick order of the revised plane
chapter, with the round-robin pointers of the OM (one over the four ``REQ``
classes, one over the four ``RET`` classes and ``IRET``). A group in its
u-th field of the meeting carries, per counter, its pending change less
15 u, clamped to 0 to 15. The row of values last sent is written back with
each value advanced by what the meeting carried, or set to the snapshot for
the four counters of an absolute field. The saturation is exact for the
deltas, because a meeting carries at most 60 per counter.

The counter block registers the snapshot, because a unit output must
leave a flop in layout, and the pending changes are formed in the cycle
after the fold. Fields 2 and 3 are picked while word 0 is built, since
word 0 carries only fields 0 and 1. Both words therefore keep their
cycles. At k = 2 the previous meeting with the same OM writes its row in
the cycle of the snapshot read, which returns the old row, so the unit
forwards that write.

Word 1 is absolute in every ``resync_interval``-th frame. The frame count
starts when table initialization ends, so the first whole frame after it
is absolute, and a new interval takes effect at the next absolute frame. The absolute field takes the next of the 20 (group, half) entries of
the OM (10 at n = 4), group codes 1 to 10 in order and half 0 before half 1.

Credit words
------------

Each cycle's word from OM (i + X - ``LANE_LAT``) mod k is registered, then
corrected and checked in the next cycle, and applied in the cycle after
that. The receiver takes its row address from a flop set in the cycle
before and its phase from nine copies of ``msf_isched_phase``, one for
its control and one per output for the row registers, so no path starts at
``tb_i``. A single-bit error is corrected and counted in ``ecc_corr``. The word
is discarded and counted in ``plane_err`` when its code shows a double-bit
error, ``dst`` is not ``port_idx_i``, ``state`` is 3, ``epoch`` is not 0
(the port's own generation, because a port restart is not built), a group
code is reserved, an absolute field names group 0 or half 1 at n = 4, or an
unused bit is set (the zero bits of an absolute payload, the deltas of a
group 0 field, or deltas of outputs n and above).

The copy row of the meeting's OM is read in phase 0 of the slot in which
word 0 arrives, and so is the counter row of that OM. In phase 1 the
receiver registers the copy row and, for every counter of the row,
requested (with its increment and the enqueue of that cycle) less the
granted copy. The same registers take the result of word 0 in phase 0, so
the phase selects only at their inputs and both words are applied from
flops. The range
checks of both words compare each ``GRANT`` change with that difference,
which every applied change lowers, and a difference of zero clears the open
bit. No fold touches that row while the words are applied, because the
snapshot's OM is then ``LANE_LAT`` + 3 OMs ahead, and ``REQ`` only grows in
phase 1. Word 0 is applied to it in phase 0 of the next slot, word 1
to that result in phase 1, and the row is written back at the end of
phase 1. A good word records the starved bits of the OM and applies field
A, then field B on its result. A ``GRANT`` change (the delta, or the absolute value
less the copy, modulo 4,096) is applied when it is at most requested less
granted. The copy then takes it at once, and the change is added to the
metered count of the VOQ. Field B is an increment in every word (an
absolute word leaves it empty), so the receiver checks both fields of a
counter side by side: field B is accepted when its delta, plus the delta of
field A if that was accepted, is at most requested less granted. The result
is the same as applying them in turn, and the accepted change of each
counter is ready early enough in the cycle to leave the block unregistered.
A ``PARK`` change is applied when it is 0, or 1 while the output holds no
idle credit. A refused change leaves its copy as
it was. The word counts one ``plane_err`` when any of its changes is
refused. A park reaches the idle held bits a cycle after its word is
applied, so the enqueue and the next word's park check read the park
itself in that cycle. Each applied row also clears the open bit of every
VOQ whose granted copy now equals requested, unless an enqueue or a hold
return sets it in the same cycle. The clears are registered and reach the
open bits in the next cycle, where the enqueue reads them through the same
mask, and a set of the applying cycle is registered beside them so that it
still wins.

The metered counts are kept in ``msf_isched_meter``, a block of its own,
which takes the accepted changes of the applied row (its OM and one change
per counter) from ``msf_isched_credit_rx`` in the applying cycle and
registers them at its input. The two blocks share nothing else, and the
meter takes its phase from its own flop.
In phase 0 of every slot a round-robin arbiter over the NV metered counts
picks a VOQ with a count above zero and adds the whole count to its
credited count, the same add that a credit message made before. The changes
of an applied word reach the metered counts a cycle later, and until then
the arbiter and the added count take them from the register that holds
them. The arbiter searches as ``msf_rr_arb`` does, and carries each count
through its tree beside the index, because a multiplexer of the NV counts
driven by the found index misses the clock. A change
therefore reaches the pick from slot X + 3 for a word of slot X, and from
slot X + NV + 2 at the latest when every VOQ of the port has a metered
count.

Sweeps
------

The hold sweep visits one VOQ per slot, so it sees each VOQ every NV slots.
In slot Y it visits a VOQ of the OM whose counter row is folded in slot
Y + 1, taking the VOQs of each OM in turn from one frame to the next, so
that a hold return of up to 1,024 cells goes into the fold and not into the
small increments. A bad-status return in the same slot goes into the
increments or the same fold, so the sweep never waits. A
VOQ counts as fresh from its first credit (credited count from zero to
above zero), and from every pick, until the next visit. A visit ages a VOQ
that holds credited cells and is not fresh, and clears the age of any other
VOQ. When the age reaches ``credit_hold_time`` / NV, rounded up, the
credited cells n are taken back: returned + n, requested + n, credited 0.
The return therefore comes at least ``credit_hold_time`` slots after the
later of the first credit and the last pick, and less than
``credit_hold_time`` + 2 NV slots after it (+ NV when ``credit_hold_time``
is a multiple of NV). More credits for a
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
port 10, a fixed seed and assertions on, and ``make unit-ingress_sched16``
runs the same testbench on ``CFG_16`` (k = 4) with port 6. The testbench
holds its own model of the port: a VOQ manager with a FIFO per VOQ that
answers ``DEQ_LAT`` slots after a dequeue, an allocator that grants pairs
whose reported counts, less its grants of the last ``ALLOC_INFLIGHT``
slots, are above zero, with random q, and otherwise pairs whose depth
steps allow a held flow, with a q the steps admit, and an OM end written
from the revised plane chapter.
The OM end keeps the far-end copy of every port counter and, for each
meeting, computes the two request words that the sending rules give from
the port counters of the model and its own round-robin pointers and
rotation. It sends credit words with increment and absolute fields, and
puts every fault of the receiving rules on them: single-bit and double-bit
errors, a wrong ``dst``, ``state`` 3, a reserved group code, a set unused
bit, epoch 1, grants beyond the uncredited cells and parks on a held idle
credit. Its model of the port applies each word by the receiving rules and
meters the granted credits as the unit does. It checks:

* every pick against the model's credited cells and keys under the
  hold-down rule at the granted q, and a void exactly when the model has no
  VOQ in the granted group that the rule admits,
* the launched cell and its order per VOQ, and the void header fields,
* ``cnt_o`` in every slot against the model, depth steps included,
* in every slot, whether the calendar's release read took its row from the
  table's write forwarding. The model expects it in slot X + 1 when a hold
  of q of 3 or more picked in slot X goes into the row read in X + 1, which
  happens when k (q - 2) = 4, so only at k = 4 and q = 3,
* both words of every meeting: check bits, header, every group code and
  delta, the absolute (group, half) and values, the cadence of absolute
  frames, and that a pending idle used group takes the first field,
* the lag of every request change, from the slot in which it is counted
  to the slot in which the OM applies it, against 3 k + 2 + ``LANE_LAT``
  (4 k + 4 with ``resync_interval`` of 1) in the loop cases,
* that all counters settle at the end,
* the ``void_sent``, ``plane_err`` and plane ``ecc_corr`` counts, and that
  ``fatal`` stays low unless a case injects a code error,
* the time from a credit or a park to its return, where a case measures it.

The cases of each run go in one simulation. Each case, and each trial of
the timing and ecc cases, starts from reset. Both runs take every case, and
the run at k = 4 starts with the calendar forwarding case. The cases name
OMs and outputs of the 64-port build, which the testbench takes modulo k
and n, so at k = 4 some VOQ sets overlap and the hold meet case runs on
VOQs of OMs 1 and 2.

The calendar carries two cover properties at the end of
``msf_isched_cal``: ``c_ins_forward`` (a release read of the row that a
new hold writes in the same cycle) and ``c_ins_forward_shared`` (the same,
with an earlier hold already in the row). ``make coverage`` records them
with the RTL's other points outside the plan, and the forwarding check
above counts the same events in the testbench.

The stimulus and checks of a slot run in one ``always`` block, and the
test sequence hands it one slot at a time, because Verilator otherwise
copies the slot task into each of its callers and the build takes about
four times as long.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Stimulus
   * - random
     - 6,000 slots on 24 VOQs of 3 OMs, q up to 31 starting 300 slots
       before the slot-counter wrap, 2 % bad dequeue status, a fault on
       2 % of the credit words, idle credits parked, then a drain
   * - hot
     - 3,000 slots on two VOQs of one OM and class, q = 0, a grant in every
       feasible slot
   * - plane faults
     - 4,000 slots on 24 VOQs of 4 OMs, a fault on 8 % of the credit words,
       a refused grant or park in 5 % of the free fields; every fault,
       a correction, a refused grant, a refused park and an absolute repair
       of a lost change must occur. At k = 4 a park in word 1 of a slot
       whose enqueue takes the idle credit must also be refused
   * - plane loop
     - 3,000 slots with an enqueue in every slot on the 32 VOQs of one OM
       and 8 VOQs of others, idle credits parked, once with
       ``resync_interval`` 8 and once with 1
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
   * - hold spread
     - the hold case with the three cells enqueued 300 slots apart, so that
       their credits arrive one by one; the return must come within the
       same window after the first credit, because a later credit does not
       restart the age of a VOQ that already holds one
   * - calendar forwarding (k = 4 only)
     - a lone flow with 6 credited cells granted q 3, 2, 2, 2, 2, 2 in
       consecutive slots, where the rule gives pick, void, void, void, void,
       pick (the q 3 hold is released through the forwarded row, and the
       last grant meets its two-cell step). Then two flows of different
       groups granted q 4 and, four slots later, q 3, which puts both into
       one row that is forwarded with the earlier hold in it, then q 2 for
       each a slot before and at its two-cell step (void, then pick). It must
       see exactly 2 forwarded rows, 1 of them with an earlier hold
   * - hold meet
     - 8,000 slots on two VOQs of different OMs, q of 0 to 3 (a hold of
       q = 3 goes through the calendar), grants only for released flows, a
       grant in every feasible slot, idle credits parked; it must see picks
       in the first slot after a calendar hold, such a pick with an enqueue
       and a credit message on its VOQ in the same slot, and a calendar
       hold started in the slot in which a calendar row is read. At k = 4
       it runs on VOQs of OMs 1 and 2 and must also see forwarded rows
   * - hold follow
     - one VOQ with 8 credited cells and grants of q 1, 1, 2, 3, 1, 2, 1 in
       consecutive slots; the rule gives pick, pick, pick, void (q beyond
       ``HOLD_DEPTH``), void (T' + k does not pass the key), pick, void, and
       three of the picks are of a held flow. Over this and the earlier
       cases the model must have counted a held flow in ``step_flows[1]``
       and one in ``step_flows[2]`` only
   * - hold quiet
     - one cell picked at q = 31, then 600 slots of quiet after its
       release, then two cells granted at q = 0, which must both be picked
   * - hold pick
     - six trials, each with three credited cells of one VOQ that the hold
       sweep has visited once, ``credit_hold_time`` = 1 from then on, and
       one grant that picks a cell d slots before the next visit of the
       VOQ, for d from 0 to ``GRANT_LEAD``; the picked cell must launch,
       and the credit-hold return that follows must carry exactly the two
       cells not picked
   * - ecc
     - errors placed on a fixed schedule, each trial from reset. In every
       64-bit segment of the calendar, the bit of a lone flow held at q = 7,
       flipped after its row is written and before the row is read, then
       grants at q = 2 a slot before and at its two-cell step (void, then
       pick). In each read copy of the credit tables, one data bit of a lone
       flow's word ahead of the read that uses it: copy A of credits in
       before the first credit add, copy C of credits in and copy A of
       credits out before the first of two picks, and both copies B before a
       hold return of three credited cells with ``credit_hold_time`` = 1.
       Then a double-bit error in the check bits of a credits-out word
       before a pick, and in the check bits of a calendar row before its
       read. Each single-bit error must be corrected exactly once per read
       that uses it (four times for copy C, which the picks read and do not
       write), with no fatal error, and each double-bit error must be
       counted exactly once as fatal

The figures below come from ``make unit-ingress_sched`` (seed 1).

.. list-table:: Measured at ``CFG_64``
   :header-rows: 1

   * - Case
     - Cells launched
     - Voids (model)
     - Bad status
     - Plane errors (model)
     - Other
   * - random
     - 4,038
     - 103 (103)
     - 102
     - 603 (603)
     - 122 holds across the wrap, 145 idle credit uses, 115 corrected
       credit words, 39 changes repaired by absolute words
   * - hot
     - 1,891
     - 0 (0)
     - 0
     - 0 (0)
     - 35 slots with enqueue, pick and credit word on one VOQ, 102 with
       enqueue, pick and request word on one VOQ
   * - plane faults
     - 2,380
     - 2 (2)
     - 0
     - 897 (897)
     - faults: 88 single-bit, 92 double-bit, 114 ``dst``, 97 ``state``,
       93 reserved code, 93 unused bit, 93 epoch; 155 refused grants and
       160 refused parks in 315 words, 106 repairs, at most 3 VOQs metered
       at once
   * - plane loop, interval 8
     - 1,881
     - 0 (0)
     - 0
     - 0 (0)
     - request lag at most 20 slots (bound 28), 88 meetings with idle
       used ahead of a pending return
   * - plane loop, interval 1
     - 1,886
     - 0 (0)
     - 0
     - 0 (0)
     - request lag at most 28 slots (bound 36), 10,198 absolute words
   * - reset
     - 1,207
     - 0 (0)
     - 0
     - 0 (0)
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
     - credits seen returned at the far end 1,170 slots after they were
       all granted
   * - hold timing
     - 3 per trial
     - 0 (0)
     - 0
     - 0 (0)
     - returns seen 1,042 to 1,234 slots after the first credit
   * - hold spread
     - 3
     - 0 (0)
     - 0
     - 0 (0)
     - returned 1,170 slots after the first credit
   * - hold meet
     - 3,042
     - 0 (0)
     - 0
     - 0 (0)
     - 857 picks in the first slot after a hold, 277 of them after a
       calendar hold and 9 with an enqueue and a credit word on the VOQ,
       5 long holds started in the slot of a row release
   * - hold follow
     - 8
     - 3 (3)
     - 0
     - 0 (0)
     - the seven grants gave pick, pick, pick, void, void, pick, void
   * - hold pick
     - 3 in the last trial
     - 0 (0)
     - 0
     - 0 (0)
     - the two unpicked credits returned 515 slots after the visit for
       d = 0 and 259 slots after it for d = 1 to 5
   * - hold quiet
     - 3
     - 0 (0)
     - 0
     - 0 (0)
     - both cells after the quiet time picked at q = 0
   * - ecc
     - 26
     - 4 (4)
     - 0
     - 0 (0)
     - 4 calendar and 5 credit-table errors, 12 corrections, no fatal
       error; each double-bit error counted once as fatal

Of the 103 voids of the random case, 102 replace cells with a bad status.
The model expects every void of every case.

The figures below come from ``make unit-ingress_sched16`` (seed 1).

.. list-table:: Measured at ``CFG_16``
   :header-rows: 1

   * - Case
     - Cells launched
     - Voids (model)
     - Bad status
     - Plane errors (model)
     - Other
   * - calendar forwarding
     - 12
     - 6 (6)
     - 0
     - 0 (0)
     - 2 forwarded rows, 1 of them with an earlier hold in the row
   * - random
     - 5,552
     - 137 (137)
     - 131
     - 609 (609)
     - 83 holds across the wrap, 411 idle credit uses, 106 corrected
       credit words, 62 changes repaired by absolute words
   * - hot
     - 2,720
     - 0 (0)
     - 0
     - 0 (0)
     - 111 slots with enqueue, pick and credit word on one VOQ, 277 with
       enqueue, pick and request word on one VOQ
   * - plane faults
     - 2,410
     - 1 (1)
     - 0
     - 1,329 (1,329)
     - faults: 71 single-bit, 90 double-bit, 103 ``dst``, 96 ``state``,
       84 reserved code, 101 unused bit, 108 epoch; 168 refused grants
       and 579 refused parks in 747 words, 2 of the parks in word 1 of a
       slot whose enqueue took the idle credit, 141 repairs, at most 3
       VOQs metered at once
   * - plane loop, interval 8
     - 2,843
     - 4 (4)
     - 0
     - 0 (0)
     - request lag at most 12 slots (bound 16), 129 meetings with idle
       used ahead of a pending return
   * - plane loop, interval 1
     - 2,923
     - 3 (3)
     - 0
     - 0 (0)
     - request lag at most 15 slots (bound 20), 10,197 absolute words
   * - reset
     - 1,216
     - 1 (1)
     - 0
     - 0 (0)
     -
   * - idle
     - 1
     - 0 (0)
     - 0
     - 0 (0)
     - idle credit returned 18 slots after the first starved mark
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
     - returns seen 618 to 630 slots after the park
   * - hold
     - 3
     - 0 (0)
     - 0
     - 0 (0)
     - credits seen returned at the far end 1,022 slots after they were
       all granted
   * - hold timing
     - 3 per trial
     - 0 (0)
     - 0
     - 0 (0)
     - returns seen 1,026 to 1,030 slots after the first credit
   * - hold spread
     - 3
     - 0 (0)
     - 0
     - 0 (0)
     - returned 1,030 slots after the first credit
   * - hold meet
     - 4,623
     - 0 (0)
     - 0
     - 0 (0)
     - 1,230 picks in the first slot after a hold, 417 of them after a
       calendar hold and 53 with an enqueue and a credit word on the
       VOQ, 16 long holds started in the slot of a row release, 484
       forwarded rows
   * - hold follow
     - 8
     - 3 (3)
     - 0
     - 0 (0)
     - the seven grants gave pick, pick, pick, void, void, pick, void
   * - hold pick
     - 3 in the last trial
     - 0 (0)
     - 0
     - 0 (0)
     - the two unpicked credits returned 131 slots after the visit for d
       = 0 and 67 slots after it for d = 1 to 5
   * - hold quiet
     - 3
     - 0 (0)
     - 0
     - 0 (0)
     - both cells after the quiet time picked at q = 0
   * - ecc
     - 20
     - 1 (1)
     - 0
     - 0 (0)
     - 1 calendar and 5 credit-table errors, 9 corrections, no fatal
       error; each double-bit error counted once as fatal

A coverage build of ``make unit-ingress_sched16`` (``COVERAGE=1``) hits
``c_ins_forward`` 1,121 times and ``c_ins_forward_shared`` 24 times. The
forwarding check runs in every slot, so each of them is checked against
the model, including those of the cases other than calendar forwarding and
hold meet, whose random grants also include q of 3. The same build takes
both arms of the forwarded counter row of ``msf_isched_ctr``
(``g_rx_fwd``), the forwarded one in most cycles, so that path at k = 4
runs under the request and credit word checks of every case, the faults
and refused changes of the plane faults case included.

The calendar forwarding and ecc cases were run against copies of the RTL
in which ``msf_isched_ecc_table`` was changed as the table below says.
These copies are made by hand and are not part of CI. Each change was run
with ``make unit-ingress_sched16``, and the first row also with ``make
unit-ingress_sched``. A change that the RTL's own assertions also catch was
run again built with ``--no-assert``, to show that the testbench's checks
catch it alone. The runs at k = 4 had only the calendar forwarding, hold
meet and ecc cases then, and they have not been repeated with every case.

.. list-table:: Faulty copies of ``msf_isched_ecc_table``
   :header-rows: 1

   * - Change
     - First failure
   * - no correction in any table
     - ecc, first calendar trial: the count report lacks the held flow
       at its two-cell step, then ``a_hold_key`` stops the run, at
       ``CFG_64`` as at ``CFG_16``
   * - no correction in the calendar
     - as above. Without assertions the count check and then the grant at
       the two-cell step fail (a void where the rule gives a pick)
   * - no correction on read port A of credits in
     - ecc, copy A of credits in: the count report shows a cell too many
       after the picks
   * - no correction on read port B of credits in
     - ecc, copy B of credits in: ``a_levels_match`` stops the run on a
       count of 131. Without assertions the request words carry a larger
       return than the three credited cells, which the meeting check
       reports, and the credits are never seen returned
   * - no correction on read port C of credits in
     - ecc, copy C of credits in: the count report shows a cell too many
       after the picks
   * - no correction on read port A of credits out
     - ecc, copy A of credits out: ``a_refresh_in_range`` stops the run.
       Without assertions the count report shows a cell too many after the
       picks, and a VOQ without credited cells is picked
   * - no correction on read port B of credits out
     - ecc, copy B of credits out: ``a_count_in_range`` stops the run on a
       count of 2,019. Without assertions the meeting check reports
       request words that the model does not expect, and the credits are
       never seen returned
   * - no correction flags
     - ecc: every single-bit trial reports 0 corrections (6 errors)
   * - no uncorrectable flags
     - ecc: neither double-bit error is counted as fatal
   * - no write forwarding in the calendar
     - calendar forwarding, first grant plan: the count report lacks the
       held flow at its two-cell step, then ``a_hold_key`` stops the run.
       Without assertions the count check and then the pick at the
       two-cell step fail

Note that in ``CFG_64`` the credit words and the request words of one slot
always belong to different OMs (the lanes are ``LANE_LAT`` OMs apart), so
a credit word and a request word cannot name the same VOQ in one slot. The
hot case therefore counts the two three-way meetings that can occur on one
VOQ.

Timing
------

``make synth-unit-msf_ingress_sched`` synthesizes and times the unit whole
with its leaves kept. The timing chapter gives its cell count and slack,
and the RTL they were measured on. The worst path is the read-modify-write
of credits-in copy A inside ``msf_isched_cred``. Three choices keep the paths across its leaves short.
The hold sweep's count reaches the fold and the snapshot from a flop (see
"Credited counts"). The credit receiver applies both words from registered
rows. Every block that loads wide state on the phase takes it from its own
copies of ``msf_isched_phase``, so ``tb_i.ph`` drives no VOQ or row state.
The timing chapter gives the leaves and the paths that these changes
closed.

Known limits
------------

* A hold return or a bad status can leave a count that the allocator has
  already used, so the grant that follows may find nothing and launch a
  void.
* ``CFG_PROOF`` is linted but not simulated.
* A fatal code error in a scheduler table is counted, but the port keeps
  admitting and scheduling cells on the data as read, because the flush that
  would take the port out of service is not built.
* Code errors are counted once per cycle, so errors in several tables in one
  cycle count once. The ingress merges the events of its three units by OR,
  so a scheduler event and a VOQ manager event of the same kind in one cycle
  also count once.
* The hold states need k of 4 or more, which ``CFG_64`` and ``CFG_16``
  have. ``CFG_PROOF`` (k = 2) cannot build this block.
* A pick marks its VOQ fresh, so a hold sweep visit in the slots between
  the pick and its launch never returns credits of that VOQ. The hold pick
  case therefore sees the return one or two sweeps later, and it checks the
  credited count that the return carries, not a return inside that
  window.
* The plane counters, the copy rows and the rows of values last sent have
  no SECDED. A lost change is repaired by the next absolute value only where
  the far end lost it, not where the port's own state is hit.
* Granted credits can wait for the meter up to NV + 2 slots after their
  word when every VOQ of the port has a change pending, which is beyond the
  loop bound of the revised plane chapter.
* A plane correction and a state table correction in one cycle count once
  in ``ecc_corr``.
* The 256 metered counts stay in flops (2,816 bits, below the size at
  which an array must be a RAM), because the meter picks a VOQ and adds its
  count in one phase 0, and a RAM read would need the pick a cycle earlier
  and so move every metered credit a slot later.
* The forwarded values last sent at k = 2 are linted but not simulated.
