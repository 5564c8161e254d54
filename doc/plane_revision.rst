Revised plane, hold-down and schedule
=====================================

The IM rotation, the hold-down rule and the request and credit plane differ
from the first plan, because at 64 ports the plan's forms slowed some
admissible patterns. The slot-level performance model chose each revised
form (:doc:`perf_model`), and the design review table lists the faults found
against them (rows P1 to P11). The RTL implements the IM rotation, the
refined hold-down with its count report and allocator rule, lanes in
``msf_clos_core`` that carry one word per cycle, and both ends of the vector
plane. Port restart and the cancelled requests of release 2 are not built,
and the known issues list where the RTL departs from this chapter. The microarchitecture chapter gives the
schedule, the count report and the allocator rules as built, and this
chapter gives the reasons for them and the plane in full.

Slot schedule
-------------

IP(i,s) connects to CIM r = (s + t + (f xor i)) mod m in slot t, with the
frame number f = floor(t / k) mod m (microarchitecture chapter, section
"Slot schedule"). The CIM and COM rotations are those of *Split Buffering
in Clos-Network Switches*, section "Deterministic Cyclic Interconnection
Scheduling". The frame term makes every input visit every central point
once per k m slots, because for a fixed i the map from f to f xor i is a
bijection. The functions ``im_to_cim``, ``cim_to_out``, ``com_to_om`` and
``vomq_wait`` in ``msf_pkg`` are the only definition of the schedule, and
``im_to_cim`` takes the IM number i for the frame term. The xor needs k and
m to be powers of two, which every build has.

The IM rotation was chosen by its worst case over the patterns of the
reference document, the permutation IP(i,s) to OP((i - s) mod k, s) of
review finding D1 and the transpose IP(i,s) to OP(s, i). The performance
model chapter gives the table. Every rotation of the form
(s + t + f + g(i)) gives one of these permutations a single diagonal of
central points for a whole frame, and the xor changes that diagonal from
frame to frame. With (s + t + f) the worst case was 0.40 of offered (the
permutation) and with (s + t + (f xor i)) it is 0.51 (the transpose), with
every other pattern within 0.002. Neither meets the throughput target on
the two permutations. ``im_to_cim`` and every unit that calls it use
(s + t + (f xor i)): the IM tables of ``msf_clos_core`` hold one
permutation per IM, and each slice of ``msf_slot_alloc`` shifts its column
rows by its own table.

Slot allocator and hold-down
----------------------------

Each port reports, for every (OM, class), its launchable cells and flows
and, for each depth step s from 1 to ``HOLD_DEPTH`` (2), the held flows
that may enter a VOMQ of s cells, with their credited cells (``cnt_rpt_t``
of ``lcnt_t`` fields, 320 bits in all). The allocator reads the VOMQ of the
central point that ``im_to_cim`` gives for the port's IM, the same one that
the cell path uses, so the row that a slice reads depends on its IM i. A
pair is feasible for released flows, or for held flows into a VOMQ of 1 to
``HOLD_DEPTH`` cells. The microarchitecture chapter (section "Slot
allocator and hold-down") gives the report fields and both rules.

A released lone flow is kept out of a VOMQ that already holds cells,
because the hold that follows would cost it more than waiting for an empty
VOMQ. The fallback of ``msf_alloc_port`` relaxes that rule as the slot
allocator chapter describes.

Hold-down and its refinement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each flow keeps the key L = T + k q of its last cell, modulo the slot
counter, with a valid bit. Its last cell leaves the central stage in slot
L + w(i,j), and w is the same for every cell of the flow. A flow is
released at slot T' when T' > L. A released flow may be granted into any
VOMQ below the depth limit, and its next cell then leaves after its
predecessor whatever the occupancy. This is the reference rule of *Split
Buffering in Clos-Network Switches*, section "In-Sequence Cell Forwarding
Policy", with the exact q returned with the grant.

A held flow (T' <= L) may still enter a VOMQ of occupancy q' at slot T' when

    1 <= q' <= ``HOLD_DEPTH`` and T' + k q' > L.

Its cell then leaves in T' + w + k q', after its predecessor. The least
admissible occupancy of a held flow at T' is floor((L - T') / k) + 1, and
the flow is counted in ``step_flows[s]`` for every s from that value up to
``HOLD_DEPTH``. Without the refinement, a lone flow that entered a VOMQ of
one cell at T stops until T + 1 + k. With it, the flow can follow into the
next VOMQ of one or two cells in the following slots.

When the grant for logical slot T' reaches the port, the port picks, by
round-robin, one VOQ of (j, c) with a credited head cell that is either
released at T' or held and admissible at the granted q by the rule above.
It sets L = T' + k q and counts the flow as released again from slot
L + 1. If no VOQ qualifies, or the cell comes back with a bad status, the
port launches a void for (j, c) in slot T'. The void occupies its VOMQ entry
and service slot like a cell, so the allocator's counts and every departure
slot stay exact. The OM discards and counts it.

The rule cannot ratchet, which is how the exact-departure rule of review
finding D2 failed. A held flow only enters VOMQs of at most
``HOLD_DEPTH`` cells, so every key it sets is at most k ``HOLD_DEPTH``
slots ahead of its slot, and no flow is ever held longer than after a
released grant into a VOMQ of 31 cells (1 + 31 k = 249 slots). The model
tried the rule also for released flows and with deeper bounds. Both
deepen the VOMQs and lose throughput (the performance model chapter gives
the figures), so the bound is 2 and applies to held flows only.

Order rests on the port alone. The report and the allocator only decide
which pairs are offered, and a stale count costs a void, never an order
error, because the port checks the rule against the granted q. The
following must be proved or asserted:

* at every pick, T' + k q - L lies between 1 and 2^(``slot_w`` - 1) - 1
  modulo the slot counter for a held flow, and the flow is released
  otherwise (an assertion in the eligibility block, and the order check of
  the pipeline model at k = 2 with ``HOLD_DEPTH`` of 2),
* L - T' never exceeds 31 k, so the modular compare is exact
  (L - T' is at most 248 against a 1,024-slot counter),
* the allocator's q equals the VOMQ occupancy at entry, as before.

A key compared modulo the slot counter would read as a hold again once its
difference to the slot passes 511, so a kept key needs a valid bit that
clears after the release, for example by a sweep that visits one VOQ per
slot and clears it within 257 slots. The RTL keeps no key. Each VOQ holds
the steps left to release and the slot modulo k in which they are taken,
and a released VOQ stays released until its next pick, so no quiet flow is
held on a stale key. The ingress scheduler chapter describes the states,
and in simulation the block keeps the keys beside them and asserts the
three properties above.

Request and credit plane
------------------------

Each output keeps at most ``credit_cap`` credited cells outstanding (128 at
most), and the outputs of an OM share its buffer, so nothing behind the
VOMQs can refuse a cell. Ports ask for credits and outputs grant them over
the request and credit plane, which rides the slot schedule beside the cell
path.

This section specifies the vector plane. The ports and the credit
schedulers build it as specified here, and their unit chapters give their
pipelines. The known-issues chapter lists where they depart from it.

Lanes and meetings
~~~~~~~~~~~~~~~~~~

In real slot X, port IP(i,s) drives one request lane word in each cycle of
the slot. The words follow the IM and CIM connections of slot X, pass
straight through the COM, and reach OM (i + X) mod k in slot
X + ``LANE_LAT``. In the other direction, OM j drives one credit lane word
per cycle to each port of IM (j - X) mod k. A port and an OM therefore meet
once every k slots in each direction, and every frame of k slots holds
exactly one meeting of every (port, OM) pair. A meeting carries two words,
which reach the port as word 0 in phase 0 and word 1 in phase 1. The OM
drives each word one cycle later than that, from a register (word 0 in
phase 1 and word 1 in phase 0 of the next slot), and the credit lanes of
the Clos core take one register less, so the words still reach the port in
those phases (Clos core, section Request and credit lanes).

.. list-table:: Bits per port and cycle
   :header-rows: 1

   * - Path
     - Bits
     - Contents
   * - cell link (``link_t``)
     - 357
     - ``vld``, ``sop``, 67-bit header, 288-bit beat
   * - request lane (``req_word_t``)
     - 96
     - 88-bit body and 8 SECDED check bits
   * - credit lane (``crd_word_t``)
     - 96
     - 88-bit body and 8 SECDED check bits

The check bits are the extended Hamming code of ``msf_secded_enc`` over the
88-bit body, sent inverted, so that an all-zero lane is not a codeword and
shows as a code error. A sender drives a word in both cycles of every
meeting, with group 0 in any field that has nothing to carry, so no lane is
ever idle after reset.

Counters
~~~~~~~~

Both ends keep modular 12-bit cumulative counters. They only count up,
and every range check below compares differences that never exceed
2,047, so the wrap is harmless.

.. list-table:: Plane counters
   :header-rows: 1

   * - Counter
     - Per
     - Kept by
     - Meaning
   * - requested (``REQ``)
     - source, output, class
     - port
     - cells that need a granted credit
   * - returned (``RET``)
     - source, output, class
     - port
     - granted credits given back unused
   * - idle used (``IUSE``)
     - source, output
     - port
     - idle credits taken by a cell
   * - idle returned (``IRET``)
     - source, output
     - port
     - idle credits given back unused
   * - granted (``GRANT``)
     - source, output, class
     - OM
     - credits issued
   * - parked (``PARK``)
     - source, output
     - OM
     - idle credits issued

The counters toward one OM form groups of n counters, one per output d of
the OM: four ``REQ`` groups and four ``RET`` groups (one per class), one
``IUSE`` and one ``IRET`` group at the port, four ``GRANT`` groups and one
``PARK`` group at the OM. A field of a word carries one group.

Word format
~~~~~~~~~~~

.. list-table:: Request word body (``req_wbody_t``, 88 bits, most significant first)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``abs``
     - 1
     - absolute word, else increment word
   * - ``epoch``
     - 1
     - counter generation of the sending port
   * - ``state``
     - 2
     - link state of the port: ``RUN`` 0, ``STOP`` 1, ``CLEAR`` 2
   * - ``src``
     - 6
     - sending port i n + s
   * - ``payload``
     - 78
     - two increment fields or one absolute field

.. list-table:: Credit word body (``crd_wbody_t``, 88 bits, most significant first)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``abs``
     - 1
     - absolute word, else increment word
   * - ``epoch``
     - 1
     - the port's generation as last accepted by the OM
   * - ``state``
     - 2
     - link state seen by the OM: ``RUN`` 0, ``STOPPED`` 1, ``CLEARED`` 2
   * - ``dst``
     - 6
     - receiving port i n + s
   * - ``starved``
     - 8
     - one bit per output of the OM, set while it is at its cap with a
       request waiting
   * - ``payload``
     - 70
     - two increment fields or one absolute field

An increment field is a group code and n deltas of 4 bits, delta d in
bits 4d + 3 to 4d. The group code is 4 bits in a request word and 3 bits
in a credit word, so two request fields take 72 payload bits and two credit
fields 70. Unused high bits are zero.

.. list-table:: Group codes
   :header-rows: 1

   * - Code
     - Request word
     - Credit word
   * - 0
     - none
     - none
   * - 1 to 4
     - ``REQ`` of class code - 1
     - ``GRANT`` of class code - 1
   * - 5 to 8
     - ``RET`` of class code - 5
     - 5: ``PARK``, 6 and 7 reserved
   * - 9
     - ``IUSE``
     -
   * - 10
     - ``IRET``
     -
   * - 11 to 15
     - reserved
     -

An absolute field is a group code, a half bit h and four 12-bit values,
the counters of outputs 4 h to 4 h + 3 of the group, value 0 lowest. It
takes 53 payload bits in a request word and 52 in a credit word. An
absolute field never names group 0.

Field A of an increment word takes the lowest payload bits and field B the
bits above it, and an absolute field also starts at bit 0. ``msf_pkg``
defines the words as ``req_word_t`` and ``crd_word_t``, with the bodies
``req_wbody_t`` and ``crd_wbody_t`` and the payload views
``req_inc_pl_t``, ``req_abs_pl_t``, ``crd_inc_pl_t`` and ``crd_abs_pl_t``.
Fields are sized for n = 8, and at n = 4 the deltas of outputs 4 to 7 are
zero and an absolute field always has h = 0.

Sending
~~~~~~~

Each end keeps, per counter, the value last sent, and a counter is pending
while it differs from that value. The pending change of a counter is its
value less the value last sent. Sending a delta v adds v to the value last
sent, so a change of more than 15 stays pending for a later field.

The words of a meeting are built from one snapshot of the counters, taken
in one cycle. A change written in that cycle is in the snapshot. The OM takes
its snapshot in the slot before the meeting. The port takes it two slots
before, because its field pick and word build are pipelined over three
cycles to meet the clock.

Word 1 of a meeting is absolute in every ``resync_interval``-th frame (0
acts as 1, and an interval of 1 makes word 1 absolute in every frame). Each
sender counts frames itself from reset, because the receiver needs no
notice of the cadence.
The absolute field carries the next (group, half) in a fixed rotation per
(port, OM), 20 entries at the port and 10 at the OM, whether or not those
counters are pending. It sets their values last sent to the values carried,
so it clears their pending changes.

Every other word is an increment word, and its fields are filled in order
(word 0 field A, word 0 field B, word 1 field A, word 1 field B), each with
the first group that has a pending change by this list:

.. list-table:: Pick order per field
   :header-rows: 1

   * - Sender
     - Fields A and B of word 0, field A of word 1
     - Field B of word 1
   * - port
     - ``IUSE``; next ``REQ`` class round-robin; next of ``RET`` 0 to 3 and
       ``IRET`` round-robin
     - ``IUSE``; next of ``RET`` 0 to 3 and ``IRET`` round-robin; next
       ``REQ`` class round-robin
   * - OM
     - next of ``GRANT`` 0 to 3 and ``PARK`` round-robin
     - the same

A group may fill a second field of the same meeting if a change of more
than 15 is still pending. Each round-robin pointer (one per kind and
(port, OM) pair) moves past the group it sends. A field with no pending
group is group 0 with zero deltas.

``IUSE`` goes first in every field, so a ``RET`` group is never sent
while the ``IUSE`` group of the same OM has a pending change. The receiver
applies field A before field B and word 0 before word 1, so an increment of
returned never reaches the OM ahead of the idle use that it rests on. An
absolute value of returned can, but the ``RET`` bound below does not read
idle used, so that order no longer matters for the bound.

Receiving
~~~~~~~~~

A receiver corrects a single-bit error, counts it and applies the word. It
discards a whole word, and counts a plane error, when the code shows a
double-bit error, ``src`` or ``dst`` is not the expected port of the
schedule, ``state`` is 3, a group code is reserved, or the unused high bits
are not zero. Correcting single errors matters, because a lane bit stuck at
one value would otherwise discard every absolute word that needs it, and a
change lost before the fault would then never be repaired.

A word whose ``epoch`` differs from the receiver's copy is discarded
without a count while a port restart is open (below), and counted
otherwise. The one exception is a good request word with ``state``
``CLEAR`` and the complement of the OM's copy, which the OM accepts and
whose epoch becomes its copy. The fields of a good word are applied in
order. An increment adds v to the copy. An absolute value x gives a change
of x - copy, modulo 4,096.

.. list-table:: Range checks
   :header-rows: 1

   * - Receiver
     - Counter
     - Change applied when
     - Effect
   * - OM
     - ``REQ``
     - the new copy is not below the requests already handed to the output
       (the allowance)
     - pending requests grow
   * - OM
     - ``RET``
     - the ``RET`` and ``IRET`` changes of the word for that output,
       summed, are at most the open count O(s,d)
     - outstanding and O(s,d) fall by the change
   * - OM
     - ``IUSE``
     - the change is at most the idle credits the source holds
       (parked - used - idle returned, 0 or 1)
     - the source no longer holds the idle credit
   * - OM
     - ``IRET``
     - as ``IUSE``, and within O(s,d) as for ``RET``
     - outstanding and O(s,d) fall by the change
   * - port
     - ``GRANT``
     - the change is at most requested - granted (the uncredited cells)
     - the oldest uncredited cells are credited
   * - port
     - ``PARK``
     - the port then holds at most one idle credit for the output
     - the port holds the idle credit

A change outside its range is discarded and counted as a plane error, and
the copy keeps its value until the next absolute value.

The OM keeps an open count O(s,d) of 8 bits per (source, output): the
credits and idle credits issued to source s for output d, less the returns
applied from s, less the credited cells of s that left the buffer of output
d or were dropped there. The OM's status must therefore name the source of
every credited cell that it frees. O(s,d) never exceeds the cap, so the
bound never wraps, unlike every cumulative sum of the former bound, which
wrapped after 4,096 cells of one source and output. It does not read
``IUSE``, so a return can no longer be discarded for an idle use that is
still on its way. A faulty port can return only credits issued to itself,
and the changes of one word are checked as one sum, so two fields cannot
pass the bound together. The outputs of one OM receive words from n ports
in a cycle, and each port's fields touch only its own open counts.

The RTL bounds ``RET`` by the output's outstanding count instead, because
the OM status does not yet name the source of a freed cell. That bound also
never wraps and ignores ``IUSE``, but a faulty port can then return
credits that other sources hold and push the output past its cap.

A lost or corrupted word only delays traffic, because each counter's next
absolute value carries every change sent before it, and words on one lane
arrive in the order sent.

Loop bound
~~~~~~~~~~

The worst-case lag of a change, from the slot in which it is counted to the
slot in which the far end applies it, is set by the pick order.

* Port to OM, ``REQ``: ``IUSE`` takes at most one field per meeting,
  because the port holds at most one idle credit per output and the fields
  of a meeting come from one snapshot. ``REQ`` therefore gets at least two
  fields in a meeting without an absolute word and at least one in a
  meeting with one, and never two absolute meetings in a row when
  ``resync_interval`` is 2 or more. Four ``REQ`` classes in round-robin
  then get every pending class a field within 3 meetings. The lag is at most
  3 k + 2 + ``LANE_LAT`` = 28 slots at k = 8, the two extra slots for the
  snapshot.
* OM to port, ``GRANT`` and ``PARK``: five groups in round-robin, at least
  four fields in a meeting without an absolute word and two in one with it,
  so every pending group gets a field within 2 meetings, and the lag is at
  most 2 k + 1 + ``LANE_LAT`` = 19 slots.
* A field carries up to 15 per counter. A port has at most k arrivals per
  frame, and an output issues at most one credit per slot, so a counter
  that waits three meetings for its field has shared those arrivals with
  the other pending classes. A counter can exceed 15 per field only
  after a credit-hold return or a burst of grants to one source, and the
  rest then goes in the next field of that group.

The request-to-credit loop of a (port, output, class), without the wait for
the output's own turn among its sources, is therefore at most
28 + 1 + 19 + 1 = 49 slots at k = 8, the two single slots for the credit
scheduler and the port's credit update. That is well under the cap of 128. The
credit scheduler tops up a budget at the snapshot of the port's next
meeting rather than when the request is applied, which adds up to
k - ``LANE_LAT`` - 1 = 5 slots, so the loop of the RTL is at most 54 slots
at k = 8.
With ``resync_interval`` of 0 or 1 word 1 is absolute in every meeting,
``REQ`` may get only one field per meeting and the OM two, so the lags grow
to 4 k + 4 = 36 and 3 k + 3 = 27 slots and the loop to 65 slots.
The former format sent one counter per meeting, so a port with all 40
counters of one OM pending waited up to 40 meetings (320 slots) in each
direction. ``make perf`` measures the lags (columns "req lag" and "crd
lag").

The loop also has a least length, against which you can check the cap at
the ports. A credit crosses the credit lane (``LANE_LAT``, 2 slots), its
cell launches no sooner than ``RPT_AHEAD`` (7 slots) after the report that
counts it credited, and the cell reaches the OM ``VOMQ_IN_OFS`` plus
``OM_IN_OFS`` (5 slots) after the launch. Only its departure from the OM
buffer frees the credit, so the next credit that the departure allows comes
at least 14 slots after the first. Idle credits count against the cap too.
An output at ``CREDIT_CAP`` c whose port is always ready therefore delivers
at most c cells in any 14 slots, apart from the few cycles by which the
egress can shift a delivery. The cap-1 probe of the harness checks that no
two deliveries at one output come closer than 24 cycles, and the
verification chapter (section Results at 64 ports) gives the shortest gap
it measured.

Port side
~~~~~~~~~

When a cell is enqueued and its VOQ has no cell waiting for a credit, the
port uses the idle credit it holds for the output, if any, and counts it as
idle used. Otherwise the cell is requested. Granted credits go to the oldest
uncredited cells of the VOQ, so every VOQ holds its credited cells at the
head.

A port holds an idle credit for an output while parked less used less
returned is one. It returns the idle credit through the idle-returned
counter when it has held it unused for ``idle_ret_time`` slots and the last
credit word from that OM marked the output as starved. A quiet fabric
therefore keeps its idle credits.

A port also returns the credited cells of a VOQ whose credited head cell
has not launched for at least ``credit_hold_time`` slots, and requests them
again at once. The credited count of a VOQ falls at the pick, so a return
takes only credited cells that are not yet picked, and a picked cell on
its way to launch keeps its credit. When a ``GRANT`` change and a return
meet on one VOQ in one cycle, the return takes the cells credited before
the change, and the change is added after it. The return frees the
credits of a port starved by strict priority only after
``credit_hold_time``, so the output limits what such a port collects in
the meantime (Credit scheduler chapter, section Held sources). A cell that
comes back from the VOQ manager with a bad status returns its credit
through the returned counter of its class, even when it rode an idle
credit.

A port applies a good ``GRANT`` change to its copy at once, so the range
check of the next word already sees it, but its credited counts take one
VOQ per slot. The change waits in a pending count of its VOQ, and in every
slot the port moves the whole pending count of one VOQ to the credited
count, taking the VOQs with a pending count in round-robin order. A change
in a word of slot X reaches the pick from slot X + 3 when no other VOQ
waits, and at the latest from slot X + NV + 2 (258 slots at k = 8) when
every VOQ of the port has a change pending. The loop bound above assumes
the first case. A credit-hold return takes only the credited count, so a
pending change stays credited after it.

The absolute field of a port takes the group codes 1 to 10 in order, half
0 before half 1 (half 0 only at n = 4). A port counts frames from the end
of its table initialization, and the first whole frame after it carries
absolute words.

The port counts a plane error once per credit word, whether the word is
discarded or only some of its changes are refused. A ``PARK`` change is
applied when it is 0, or 1 while the port holds no idle credit for the
output, and every other value is refused, because the parked counter only
counts up.

Output side
~~~~~~~~~~~

Each output's credit scheduler issues at most one credit per slot to a
(source, class) with pending requests (requested less granted), class 0
first, classes 1 to 3 by weighted round-robin, and round-robin over sources
within a class. It issues nothing while outstanding credits are at
``credit_cap``, while the OM reports the output off the plan, or to a
source whose link state is not ``RUN``. When it has room, no request waits,
and the source holds no idle credit for the output, it parks one idle
credit at a source, up to ``idle_limit`` parked idle credits per output.

The outstanding count of an output rises by one for every credit or idle
credit issued, and falls by one for every credited cell that leaves the OM
buffer or is dropped there, and by every returned and idle-returned change
applied.

In every cycle the OM applies one word from each of the n ports of one IM,
that is up to 2 n fields, each of which names one counter of each of its n
outputs, and it builds one credit word for each of those ports from a
snapshot of 5 groups of n counters and their values last sent. The counter
store must give each (port lane s, output d) pair two read-modify-writes
per cycle, field B seeing the result of field A when both name one
counter. A store of one 1R1W table per output cannot do it. The credit
scheduler keeps one row per port that holds every group of all n outputs,
and splits it into a request store, written only by the request words, and
a credit store, written only by the snapshot. Each word then costs one row
access per slot, and its fields are applied in order in registers.

Port restart
~~~~~~~~~~~~

The ``state`` and ``epoch`` fields carry the handshake that a per-port reset
needs (review case R3). The fabric does not yet reset one port alone, so
every port sends ``RUN`` and epoch 0, and the steps below fix only what the
words carry. The credit scheduler keeps every port's epoch at 0, so it
discards and counts any word with epoch 1, the ``CLEAR`` exception
included, applies ``STOP`` and ``CLEAR`` words like ``RUN`` words, and
answers ``RUN`` with epoch 0.

#. The port sends ``STOP`` to every OM. It reports no launchable cells, so
   the allocator grants it nothing more.
#. Each OM, on a good word with ``STOP``, issues no further credit or idle
   credit to that port and answers ``STOPPED`` in every credit word to it.
   Because a lane keeps its order, every grant sent before the first
   ``STOPPED`` word reaches the port before it.
#. Once every OM has answered ``STOPPED``, and 1 + 32 k slots have passed
   since its last launch so that its cells have left the VOMQs, the port
   returns every credit and idle credit it holds through ``RET`` and
   ``IRET``. It then waits for one full absolute rotation to every OM, so
   that every OM has applied the returns. A grant or park that arrives
   during that wait, such as one in word 1 of the meeting whose word 0
   brought ``STOPPED``, is returned at once, because the port has no cell
   left to credit.
#. The port toggles ``epoch``, restarts all its counters and sequence
   numbers at zero and sends ``CLEAR``. Each OM takes the first good word
   with ``CLEAR`` and the new epoch (the exception of the epoch check
   above), adopts the new epoch and clears every copy and counter it keeps
   for that port. Once the cells of that port already queued in the OM have
   left, it subtracts the port's remaining open counts O(s,d) from the
   outstanding counts, so that a credit word or a return lost before the
   restart leaks nothing. It restarts the egress sequence check of that
   source behind those cells, answers ``CLEARED`` with the new epoch, and
   discards any later word that still carries the old epoch.
#. Once every OM has answered ``CLEARED``, the port sends ``RUN`` and
   accepts cells again.

.. _plane-cancelled:

Cancelled requests (release 2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plane counters only count up, so a request for a cell that is
discarded before it is credited would keep drawing credits from its output
(review row F2). Release 2 adds a counter of cancelled requests at the port
for this. It is not in the RTL of this release, where both ends treat the
group codes 11 to 14 as reserved.

.. list-table:: Plane counter added
   :header-rows: 1

   * - Counter
     - Per
     - Kept by
     - Meaning
   * - cancelled (``CAN``)
     - source, output, class
     - port
     - requests withdrawn for cells discarded before they were credited

The port adds one to ``CAN`` for every uncredited cell that it discards: a
cell freed by a flush walk, and every uncredited cell of an output's four
VOQs when that output leaves enabled (port health chapter, section What
each unit does). A fatal port cancels nothing, because its lists are never
walked, and its counters restart at its reset. Like the other counters,
``CAN`` is a modular 12-bit cumulative count, kept in four groups of n
counters toward each OM, one group per class.

In a request word the group codes 11 to 14 carry ``CAN`` of class
code - 11, and code 15 stays reserved. Increment and absolute fields of
``CAN`` have the format of every other group. The absolute field of a port
takes the group codes 1 to 14 in order, half 0 before half 1, so its
rotation has 28 entries at n = 8 in place of 20 (14 in place of 10 at
n = 4). A full rotation then takes 28 meetings with an absolute word, 1,792 slots at
k = 8 with the default ``RESYNC_INTERVAL`` of 8, and step 3 of the port
restart waits for it. The credit word does not change.

The OM keeps a copy of ``CAN`` per (source, output, class) with the other
copies, and its pending requests for (s, d, c) become

    P = ``REQ`` - ``CAN`` - ``GRANT``, modulo 4,096,

taken as a signed value. P replaces requested less granted in the credit
scheduler (section Output side). The rules below replace the ``REQ`` row
of the OM and the ``GRANT`` row of the port in table Range checks, and the
other rows stay as they are.

.. list-table:: Plane rules added for cancelled requests
   :header-rows: 1

   * - Rule
     - Reason
   * - A ``CAN`` group, lowest class first, takes a field only when no
       ``IUSE``, ``REQ``, ``RET`` or ``IRET`` group has a pending change, and
       its change is sent, in an increment or an absolute field, only as far
       as the ``REQ`` value last sent, less the cancelled value last sent,
       less the port's ``GRANT`` copy, stays at zero or above.
     - A cancel that overtakes the request it withdraws would make P
       negative beyond its range, and the word would be discarded.
   * - The OM applies a ``REQ`` or ``CAN`` change when the P that results
       lies between -``credit_cap_max`` (-128) and 2,047. The port applies a
       ``GRANT`` change of at most ``credit_cap_max``.
     - ``REQ`` less ``GRANT`` and ``REQ`` less ``CAN`` grow with every
       cancel and every grant, and wrap after 2,048 of them, so the former
       checks (``REQ`` not below ``GRANT``, a grant not above ``REQ`` less
       ``GRANT``) refuse good changes on a long run. P itself stays small: the
       port's uncredited cells, less the grants in flight, plus the cancels
       not yet sent.
   * - A grant that finds no uncredited cell is returned at once through
       ``RET`` and counted in ``REQ`` again.
     - A grant that crosses a cancel is counted in ``GRANT`` and its cell in
       ``CAN``, so without the second count P stays one below the port's
       uncredited cells for good and the next request is never credited.
   * - P is a request only while it lies between 1 and 2,047. A P below 0
       means that grants crossed cancels, and the output issues nothing to
       that (source, class) until it is 0 again.
     - Grants in flight are returned by the rule above.

With these rules P equals the port's uncredited cells whenever both ends
are in step. The plane model checks this as the invariants "no phantom
request" and "no request lost" (protocol models chapter, sections Request
and credit plane and Release 2 findings). ``plane_bound_wrap`` and ``plane_cancel_lossy`` pass with every
rule, and ``plane_phantom``, ``plane_cancel_cross`` and
``plane_pending_wrap`` fail as expected with, in turn, the cancels, the
second count of an excess grant and the pending-count checks switched off.
With at most two cells per port the bound on cancelled changes is never
decisive in the model, and ``plane_cancel_unbounded`` passes without it,
so no model run shows that rule to be needed.
