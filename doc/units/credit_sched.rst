Credit scheduler
================

``msf_credit_sched`` is the output end of the request and credit plane for
one OM. Every OM has the same scheduler, and its number j comes in on
``om_idx_i``. It keeps a copy of every port's request counters, issues
credits and idle credits for the OM's n outputs, and sends each port the
granted and parked counts on the credit lanes. It is built from three
modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Job
   * - ``msf_credit_sched``
     - one per OM
     - request lane decode, routing to source lanes, plane error count
   * - ``msf_credit_lane``
     - n, one per source lane s
     - counter table of the sources i n + s, request updates, credit
       messages to those sources
   * - ``msf_credit_out``
     - n, one per output d
     - budgets, class policy, round-robin, idle credits, outstanding count

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``om_idx_i``
     - in
     - number j of this OM (``MOD_W`` bits), tied to a constant
   * - ``tb_i``
     - in
     - time base (real slot and phase)
   * - ``cfg_i``
     - in
     - ``credit_cap``, ``idle_limit``, ``credit_weight``,
       ``resync_interval``, ``port_en_in``, ``fabric_en``
   * - ``req_i[n]``
     - in
     - request messages of the slot, one per lane, held for the whole slot
   * - ``crd_o[n]``
     - out
     - credit message for port s of IM (j - slot) mod k, held for
       the whole slot
   * - ``status_i[n]``
     - in
     - per output, held for a slot: ``freed`` (sampled once, in phase 1)
       and ``stop``
   * - ``plane_err_o``
     - out
     - request messages discarded, one count per slot in the phase-0 cycle

Counter tables
--------------

The counters of a source s' = i n + s live in the table of lane s, so the n
request messages of one slot, which come from the n ports of one IM, and the
n credit messages of one slot, which go to the n ports of one IM, each touch
a different table. Each lane has one ``msf_ram_1r1w`` of 5 k n words of 48
bits (320 words for ``CFG_64``).

.. list-table:: Table words of lane s
   :header-rows: 1

   * - Word
     - Per
     - Fields (12 bits each)
   * - counter word
     - (IM i, output d, class c)
     - requested copy, allowance, returned copy, granted value last sent
   * - idle word
     - (IM i, output d)
     - parked, idle used copy, idle returned copy, parked value last sent

Each table is accessed once per cycle. Phase 1 reads the word of the
request message taken in phase 0, and phase 0 reads the word of the credit
message of the next slot. Every word is written back one cycle after its
read, and a read that meets that write takes the written word, so the two
accesses of a slot can hit the same word.

Granted credits are not counted in the table directly. The table holds the
allowance A, the number of requests handed to the output so far, and the
output holds a budget b of 4 bits per (class, source) in flops. A grant only
decrements b, so the n grants of a slot never touch a table. Granted is
A - b. Whenever a lane visits a counter word (a request message for it, or a
credit message about it) it moves up to 15 - b further requests from the
requested copy into the budget and adds them to A. Every grant leaves its
counter waiting to be sent, and the credit message that sends it tops the
budget up again, so a source that still has requests never waits for more
than one visit. Budget changes are applied at the end of phase 1 only, which
keeps the budgets constant over the slot.

Request messages
----------------

Every lane of ``req_i`` is decoded with ``msf_secded_dec``. A message is
discarded and counted on ``plane_err_o`` when the code shows any error
(single or double), when its output is not on this OM, when its source is P
or above, when an idle-credit counter carries a non-zero class, or when two
messages of the slot name sources of the same lane. An all-zero lane is
idle. A good message is routed to the lane of its source and applied one
slot later. When the lane takes the message it also samples the output's
park pending bit of the message's idle word as it will stand in the next
cycle, so the apply in phase 0 does not wait on the output's flops.

.. list-table:: Applying a request message
   :header-rows: 1

   * - Counter
     - Increment v
     - Absolute v
     - Discarded when
   * - requested
     - copy + v
     - copy = v
     - absolute below the allowance
   * - returned
     - copy + v, outstanding - v
     - copy = v, outstanding - (v - copy)
     - change above the output's outstanding count
   * - idle used
     - copy + v
     - copy = v
     - change above parked - used - returned
   * - idle returned
     - copy + v, outstanding - change
     - copy = v, outstanding - change
     - change above parked - used - returned

A port returns the credit of a cell that it drops through the returned
counter of the cell's class, even when the cell rode an idle credit, which
was never granted. A returned change is therefore bounded by the output's
outstanding count (``outstanding_i``, the registered count of
``msf_credit_out``), not by the grants of its class. That count never
exceeds the cap, so the bound does not wrap, and it does not read idle
used, so a return that arrives ahead of its idle use is applied. Every
legal return is part of the outstanding count, so none is discarded. The
bound is loose: the returns of several lanes in one slot are each checked
alone, and a faulty port can return credits that other sources hold. The
outstanding count then saturates at zero instead of wrapping.

Discarded changes are counted as plane errors in the same slot count as the
code errors of their message.

Issuing credits
---------------

Each output issues at most one credit per slot, in phase 1, and only while
its outstanding count is below ``credit_cap`` (clamped to
``CFG.credit_cap_max``), ``stop`` is low and the tables are not being
cleared.

In phase 0 one round-robin arbiter per class picks the next source with a
non-zero budget. The arbiters (``msf_rr_arb``) pick the lowest request at or
above the pointer or else the lowest request, and find it with a prefix OR in
log2(P) levels instead of a scan over P sources. In phase 1 class 0 wins if it has a candidate. Otherwise the
weighted classes take turns: the class in turn keeps it for
``credit_weight`` grants (0 acts as 1) while it has candidates, then the
turn passes to the next class in the order 1, 2, 3 that has one. Only the
chosen class's arbiter advances.

When no class has a candidate, the output parks an idle credit at the next
source round-robin that holds none for it and whose ``port_en_in`` bit is
set, as long as fewer than min(``idle_limit``, cap / 2) sources hold one.
This pick is made in phase 1 by a tree arbiter of the same kind. The
lanes hand their idle used and idle returned changes to the output in phase
1, registered, and the output applies them at the end of that cycle. The
pick of that cycle therefore still sees the source as holding its idle
credit, which can delay a park by one slot but never parks a second one. A
credit message built in the same cycle from the idle word just written
leaves out the pending park that the table already holds.

The outstanding count rises by one for every credit and idle credit issued
and falls by ``freed`` once per slot and by every returned and idle-returned
change. The returned changes arrive in phase 1, are summed in a tree and
are taken off in phase 0 of the next slot, so the count that phase 1
checks against the cap is the same as if they were taken off at once. A port holds an idle credit while parked - used - returned is not
zero.

Credit messages
---------------

In phase 0 of slot X - 1 each lane picks the message that port s of IM
(j - X) mod k receives in slot X. Every ``resync_interval``-th visit
to a port (0 acts as 1) carries the absolute value of the next counter in a
cycle through all 5 n counters of that port (granted per output and class,
then parked per output), whether or not it changed. Other visits carry the
increment of the next counter round-robin whose value changed since it was
last sent, or nothing (an all-zero lane). Every message carries ``starved``,
one bit per output, set while the output is at its cap and has a candidate.
A counter's value is taken before any grant issued in the same cycle, and
that grant marks it to be sent again.

Reset
-----

Reset clears every flop. The tables are then cleared one word per cycle
(5 k n cycles, 320 for ``CFG_64``). In that time request messages are
ignored without being counted, credit lanes are idle and no credit is
issued. The ports start from zero too, and their absolute messages repair a
request sent in that window.

Assertions
----------

The modules assert that a credit is issued only below the cap, that the
outstanding count never exceeds ``CFG.credit_cap_max``, that an output issues
at most one credit per slot and only in phase 1, that a grant has a non-zero
budget, that an idle credit goes only to a source without one and only below
the limit, that budget top-ups never overflow, and that the table accesses
keep to their phases.

Verification
------------

``make unit-credit_sched`` runs ``tb_credit_sched`` on ``CFG_64`` (OM 2)
with fixed seeds. The testbench models all 64 ports: their cumulative
requested, returned, idle used and idle returned counters, their own
increment and absolute message schedule, their copies of granted and parked
counts, cells waiting for a credit, credited cells, one launch per port per
slot, and the cells' release from the OM ten slots later. It watches every
credit issued and checks, independently of the design:

* no credit at or above the cap (against the model's own outstanding count),
  none while ``stop`` is driven, and at most one per output per slot,
* every absolute credit message against the credits issued before it was
  built, every message's destination and code, and idle lanes all zero,
* idle credits parked at every source up to half the cap (cap 128, limit
  64), exactly five per output with a limit of five, never at a source that
  holds one, and never more than the limit,
* the grant order of 70 grants over three weighted classes (weights 1, 2, 3)
  and six sources, against a model of the class policy and round-robin,
  then 24 class-0 grants in a row once class-0 requests arrive,
* a stopped output that issues nothing while others run,
* with a cap of 32, a flow from a source that holds no idle credit, which
  must finish,
* one idle-credited cell dropped at its port, whose credit comes back
  through the returned counter of class 2 some 40 slots after its idle used
  change, must bring the output's outstanding count back to the idle
  credits held, with no plane error; the same case fails with the former
  limit of granted less returned,
* return race: an idle-credited cell dropped in the slot in which it took
  the idle credit, with the returned change sent ahead of the idle used
  change, must settle with no plane error (the return race counterexample
  of the plane model),
* a returned change one above the output's outstanding count must be
  counted as a plane error and leave the outstanding count unchanged,
* bound wrap: with no idle credits, one flow of 4,095 cells, then a 4,096th
  cell whose credit is returned when it is credited, with no grant after
  it, must settle with no plane error and the outstanding count back at
  zero (the bound wrap counterexample of the plane model),
* 4,000 slots of random traffic at about 0.88 cells per slot per output with
  2 percent of request messages corrupted by one or two bits, 1 percent of
  credit messages lost at the port, random returns of held credits, idle
  credits returned at starved outputs, cap changes (128, 32, 100, 8) and a
  stop of two outputs.

After every scenario the traffic stops and the test waits for the absolute
values to repair every loss. It then requires every cell delivered, every
port's granted and parked copies equal to the credits issued, the design's
outstanding count equal to the model's, and that count equal to the idle
credits the ports hold. The number of plane errors reported must equal the
number of corrupted messages.

Alongside the scenarios, the testbench drives ``msf_rr_arb`` with random
requests and advances, at 64 and at 5 sources, compares its grant, index and
valid in every cycle with a scan from its own copy of the pointer, and
requires at least 100 picks that wrap below the pointer.

Known limits
------------

* A budget holds at most 15 credits. A source with many active counters at
  one OM is visited for a given counter less often, and a heavy flow among
  many light ones from the same source can then wait for its top-up. No test
  measures this case.
* The returned bound is the output's outstanding count, so a port that
  reports too many returns is believed up to that count, and the output can
  then issue credits that other sources still hold, beyond what the buffer
  holds.
* The counter tables have no SECDED. The copies of the ports' counters are
  repaired by absolute messages, but an error in the allowance or the last
  sent values is not.
* ``msf_credit_lane`` alone is 11,307 cells with 803 flops and one
  320 x 48 table, and meets 480 MHz with 39 ps of slack on its
  credit-message pick (``make synth-block BLOCK=msf_credit_lane``). Before
  the budgets, park pending bits and idle changes were registered at the
  lane boundary it missed by 682 ps. ``msf_credit_out`` and the whole
  ``msf_credit_sched`` (8 lanes and 8 outputs, so well above 40,000 cells)
  were not synthesized.
