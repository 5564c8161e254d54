Credit scheduler
================

``msf_credit_sched`` is the output end of the request and credit plane for
one OM. Every OM has the same scheduler, and its number j comes in on
``om_idx_i``. It receives one request word per cycle from each port of one
IM, keeps a copy of every port's request counters, issues credits and idle
credits for the OM's n outputs, and sends each port of another IM one credit
word per cycle. The words and the rules they follow are those of the vector
plane in the revised plane chapter. It is built from five modules, and every
one except the top is a leaf that is synthesized and laid out alone, so the
lane, its word build and its two applies are siblings under the top.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Job
   * - ``msf_credit_sched``
     - one per OM
     - request word decode and checks, routing to port lanes, error
       counts, frame count
   * - ``msf_credit_lane``
     - n, one per port lane s
     - counter stores of the ports i n + s, store rows, top-ups, credit word
       encoding
   * - ``msf_credit_apply``
     - two per lane
     - holds one request word until its row is read, applies field A and
       then field B to the row, each in its own registered cycle at k of 4
       and above
   * - ``msf_credit_build``
     - one per lane
     - snapshot values, field picks and the two credit words of a meeting,
       registered
   * - ``msf_credit_out``
     - n, one per output d
     - budgets, class policy, source share, round-robin, idle credits,
       outstanding count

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
   * - ``share_i``
     - in
     - ``CREDIT_SHARE`` from the register block (``SHARE_W`` bits),
       registered there
   * - ``req_i[n]``
     - in
     - ``req_word_t`` per lane and cycle, from the ports of IM
       (j - Y + ``LANE_LAT``) mod k in slot Y, in any lane order
   * - ``crd_o[n]``
     - out
     - ``crd_word_t`` for port s of IM (j - Y) mod k for the meeting in
       slot Y, word 0 in phase 1 of slot Y and word 1 in phase 0 of slot
       Y + 1, from a register
   * - ``status_i[n]``
     - in
     - per output, held for a slot: ``freed`` (sampled once, in phase 1)
       and ``stop``
   * - ``pace_i[n]``
     - in
     - per output, from its egress port (``eg_pace_t``), registered there:
       ``level``, the cells the egress holds, ``drain``, one cycle per
       cell that left the port, and ``take`` with ``src``, one cycle per
       cell taken from the OM with its source port
   * - ``plane_err_o``
     - out
     - request words discarded and words with a change out of range, per
       cycle (at most 15, the rest carried to the next cycle)
   * - ``plane_corr_o``
     - out
     - request words with a corrected single-bit error, per cycle

Receiving
---------

Each lane of ``req_i`` is decoded with ``msf_secded_dec`` after the check
bits are inverted back. A single-bit error is corrected and counted on
``plane_corr_o``, and the word goes on. A word is discarded and counted on
``plane_err_o`` when any of the following holds.

* The code shows a double-bit error. An all-zero lane shows as one.
* ``src`` is P or above, or is not a port of the IM that the schedule
  expects in this slot.
* Two words of a cycle name the same port. Both are discarded.
* ``state`` is 3, or ``epoch`` is 1.
* A group code is reserved (11 to 15), an absolute field names group 0, or
  at n = 4 an absolute field has h = 1.
* An unused payload bit is set: bits 77 to 72 of an increment word, bits
  77 to 53 of an absolute word, a delta under group 0, or a delta of an
  output at n and above.

The port restart is not built, so the OM copy of every port's epoch stays
0 and a word with epoch 1 is discarded and counted, including a ``CLEAR``
word with epoch 1. ``STOP`` and ``CLEAR`` words are applied like ``RUN``
words. Every credit word carries ``OST_RUN`` and epoch 0.

Every lane is registered after these checks, together with its source
port, and the word is routed from that register to the lane of its port,
s = ``src`` mod n, in the next cycle. The routing therefore adds no cycle
to the request pipeline. The counts are taken from the registered flags,
so a discarded word shows on ``plane_err_o`` in the third cycle after it
arrives and a corrected word on ``plane_corr_o`` in the second. Words that
arrive while the stores clear after reset are dropped without a count.

Counter store
-------------

The counters of a port i n + s live in lane s, in two ``msf_ram_1r1w`` of k
rows, one row per IM. A row holds one group of counters of all n outputs in
every column, so a word of either kind reads one row and writes it back.

.. list-table:: Rows of lane s
   :header-rows: 1

   * - Store
     - Row contents (12 bits each, per output)
     - Written by
   * - request store
     - requested copy of classes 0 to 3, returned copy of classes 0 to 3,
       idle used copy, idle returned copy (960 bits at n = 8)
     - the request pipeline only
   * - credit store
     - allowance of classes 0 to 3 and parked count, then the value last
       sent of each (960 bits at n = 8)
     - the snapshot only

Splitting the counters by writer is what lets each (lane, output) pair take
two read-modify-writes per cycle. The request pipeline reads the whole row
of the arriving port once per slot and applies all four fields of the two
words to it in order in registers. The snapshot reads the credit row of
the next meeting once per slot. Neither writes what the other writes, so no
write is lost and neither waits.

.. list-table:: Store ports by phase
   :header-rows: 1

   * - Phase
     - Request store
     - Credit store
   * - 0
     - read the requested copies of the snapshot's port
     - read the allowances of the arriving port
   * - 1
     - read the arriving port's row, write the row of the port that
       arrived three slots before (two at k = 2)
     - read the next snapshot's row, write the row of the previous slot's
       snapshot

Every store pin is driven from a flop of the lane. Read addresses are
chosen by the lane's own copy of the phase, and each write-back is taken
into a write register (enable, address and row) in phase 0, when the
applies or the word build hand it over, and reaches the store in phase 1.
The store clear drives the stores straight from its counter. This keeps
every port of the lane off the store pins, because after clock tree
synthesis the macro clock arrives long after ``clk_i`` and a pin fed from
a port cannot meet hold.

A write-back is handed over in slot Z, where the request store takes the
row of IM (j - Z + LANE_LAT + 3) mod k (+ 2 at k = 2) and the credit store
the row of IM (j - Z) mod k. The table below gives the rows read in the
same slot. A read sees every write-back handed over in an earlier cycle.

.. list-table:: Rows read in the slot of a write-back
   :header-rows: 1

   * - Read
     - Row (mod k)
     - Meets the write register
   * - request store, phase 0
     - j - Z - 1
     - no, the register writes in phase 1
   * - request store, phase 1
     - j - Z + LANE_LAT
     - at k = 2 only
   * - credit store, phase 0
     - j - Z + LANE_LAT
     - no, the register writes in phase 1
   * - credit store, phase 1
     - j - Z - 2
     - at k = 2 only

A read can meet its store's write register only in phase 1, because the
register writes the store at the end of that cycle and a register file
returns the old row when a read and a write meet. At k of 4 and 8 the
phase 1 rows differ from the written rows by 3 and 2, so no read meets
the register and no port's row is read again before its write-back. At
k = 2 both phase 1 reads are of the row being written. There the lane
compares the read address with the register's address, registers the
match and returns the register's row in place of the store's. The
register is loaded only in phase 0, so it still holds that row in the
cycle of the read data. The write register therefore moves no read, no
credit and no request by a slot at any k.

At k = 2 the allowance read for a request check can be one snapshot old,
and at k of 4 and below the requested copies read for a top-up can miss
the latest request word. Both only delay a credit. A stale allowance makes
the check of an absolute ``REQ`` value slightly looser.

Granted credits are not counted in the store directly. The store holds the
allowance A, the requests handed to the output so far, and the output holds
a budget b of 4 bits per (class, source) in flops. A grant only decrements
b, so the n grants of a slot never touch a store. The granted count is
A - b.

Request pipeline
----------------

Each ``msf_credit_apply`` loads one word with its field groups decoded and
the allowances of those groups picked, one cycle before the word starts.
It applies field A to the row, registers the row, the bound, the hold
bits, the returns and the error flag, and in the next cycle applies field
B to that result and registers it again, so two fields on one counter add
up. The timing follows the word through the two applies.

.. list-table:: Request pipeline at k of 4 and above
   :header-rows: 1

   * - Cycle
     - Word 0 of slot Y
     - Word 1 of slot Y
   * - phase 1 of slot Y
     - decoded, row and allowances read, loaded at the end of the cycle
     - arrives and is decoded
   * - phase 0 of slot Y + 1
     - field A
     - loaded
   * - phase 1 of slot Y + 1
     - field B
     -
   * - phase 0 of slot Y + 2
     - result held
     - field A on word 0's result
   * - phase 1 of slot Y + 2
     - returns, idle clears and error to the outputs
     - field B
   * - phase 0 of slot Y + 3
     -
     - returns, idle clears and error to the outputs, row handed to the
       write register

The port of slot Y meets the OM again k slots later, and its row is read
in phase 1 of slot Y + k, after the write-back whenever k is 4 or more.
At k = 2 it is read in phase 1 of slot Y + 2, so there both fields of a
word are applied in one cycle. Word 0 then takes phase 0 of slot Y + 1 and
word 1 phase 1, and the row is handed over in phase 0 of slot Y + 2 and
forwarded to the read in phase 1.
The choice is made from ``CFG.k`` alone, and the lane asserts that every write-back goes to the row read
for its words and that no row or hold bit is read while a word for it is
still in the applies.

The lane registers the row indices one cycle ahead from the time base, so
no store address or table index depends on ``om_idx_i`` or ``tb_i`` in
the cycle that uses it.

.. list-table:: Applying a field
   :header-rows: 1

   * - Group
     - Change applied when
     - Effect
   * - ``REQ``
     - the new copy is not below the allowance
     - copy set
   * - ``RET``
     - the change is at most the bound left
     - copy set, outstanding count falls by the change, bound falls by it
   * - ``IUSE``
     - the change is at most the idle credit held (0 or 1)
     - copy set, the source no longer holds the idle credit
   * - ``IRET``
     - as ``IUSE`` and at most the bound left
     - as ``RET`` and ``IUSE``

An increment adds its delta to the copy, and an absolute value x gives a
change of x - copy modulo 4,096. A change of zero always passes. The bound
starts at the output's outstanding count (``outstanding_o`` of
``msf_credit_out``, registered) for word 0 and carries over to word 1, so
the ``RET`` and ``IRET`` changes of one port's meeting for one output are
checked as one sum. A change that fails keeps the copy, and a word with any
failing change counts one plane error. The hold bit of an idle credit is the
output's own flop, sampled when field A of word 0 is applied and carried
through both words. An accepted idle use or idle return clears it at the
end of the cycle in which its word's results reach the outputs (see the
table above). The returns of that cycle are taken off the outstanding count
one cycle later.

Issuing credits
---------------

Each output issues at most one credit per slot, in phase 1, and only while
its outstanding count is below ``credit_cap`` (clamped to
``CFG.credit_cap_max`` and registered, so a new value applies one cycle
after the write), ``stop`` is low, the stores are not being cleared and
the output holds a pacing token.

Pacing tokens follow the egress port of the output (see Output module,
section Throughput under egress backpressure). Each output keeps a count of
0 to 2 tokens, which is 2 after reset. At the end of phase 1 of every slot
the count loses the credit or idle credit issued in the slot and gains one
token when ``level`` sampled in phase 1 is at most 4 (``EG_PACE_LOW``), or
when ``drain`` was high in phase 0 or phase 1 of the slot, and it saturates
at 2. An egress that holds few cells therefore lets the output issue one
credit in every slot, as without pacing, and otherwise the output issues
one credit for each cell that leaves its port.

Each output also counts, per source, the credits that the source holds
for it and whose cells its egress port has not yet taken, and serves the
sources under a share first. Left to the round-robin alone, a source with
a burst keeps requesting and is served one credit per slot, so with bursts
an output's 128 credits end up as credited cells at 6 to 10 ports. Those
ports launch at most one cell per slot and are often held down, and the
output idles while cells for it wait at ports without a credit
(Slot-level performance model, sections "Burst loss attribution" and
"Source share").

.. list-table:: Share count of source s at output d
   :header-rows: 1

   * - Event
     - Change
     - Applied at the end of
   * - a credit or idle credit issued to s
     - +1
     - phase 1 of the issue
   * - ``pace_i.take`` with ``pace_i.src`` equal to s
     - -1
     - the cycle after the report
   * - an accepted returned or idle-returned change r of s for d, on
       ``ret`` of lane s mod n while the returns name IM s / n
     - -r
     - the cycle after the change reaches the output, the same cycle as
       the outstanding count
   * - the clear (below)
     - the count starts from 0
     - the cycle of the clear

The counts are ``SHARE_W`` (8) bits wide, P per output. The changes of a
cycle are added once, as (clear ? 0 : S) + issued - taken - returned on 11
signed bits, and the sum is clamped to 0 and 255, so a credit issued in
the cycle of a clear counts 1. A cell dropped in the OM frees its credit
but never reaches the egress port, and the egress does not report a cell
whose header fails its check, so the count of such a cell's source would
stay too high. Every count of an output is therefore cleared in each cycle
in which its outstanding count is 0 and has been 0, with no take report,
for the four whole slots before. The take reports of the last cells come
within two slots of their ``freed``, so the clear never meets a report
still on its way. While no cell is lost between the OM read and the
egress report, the sum of an output's counts is at most its outstanding
count plus 4, and no sum is clamped.

A source is under the share while its count is below ``share_i``, and
every source is under it while ``share_i`` is 0. The under flags are taken
at the end of phase 1 of every slot from the counts as they stood at the
start of that cycle, so they are up to a slot old and hold for both cycles
of the next slot.

In phase 0 each class offers one candidate. Its round-robin arbiter
(``msf_rr_arb``) takes the sources with a non-zero budget that are under
the share, or all sources with a non-zero budget if none of them is, and
in both cases only sources that are not held back (see Held sources). The
arbiters pick the lowest request at or above the pointer or else the
lowest request, and find it with a prefix OR in log2(P) levels. The
candidate of every eighth grant of a class, counted per class from reset,
comes instead from a second arbiter of the class over all sources with a
budget that are not held back, which has a pointer of its own. These picks are made only while
``share_i`` is not 0. A class counts as under the share when it has a
source under it with a budget.

The class is chosen in phase 0 as well. Class 0 wins whenever it has a
candidate, under or over the share. Otherwise the weighted classes take
turns: the class in turn keeps it for ``credit_weight`` grants (0 acts as
1) while it has a candidate, then the turn passes to the next class in the
order 1, 2, 3 that has one. This turn picks a class twice, once over the
classes with a candidate (the plain pick) and once over the classes under
the share, or over all of them if none is under it (the share pick). The
output grants the share pick and owes the plain pick's class one grant,
taking one from the share pick's class, unless the plain pick's class is
already owed 8. It then grants the plain pick. The turn and the weight
count always follow the plain pick, whatever class is granted.

.. list-table:: Class choice, registered at the end of phase 0
   :header-rows: 1

   * - Case
     - Class granted
     - Owed counts
   * - class 0 has a candidate
     - 0
     - unchanged
   * - share pick equals plain pick
     - the plain pick
     - unchanged
   * - picks differ, plain pick owed fewer than 8
     - the share pick
     - plain pick +1, share pick -1
   * - picks differ, plain pick owed 8
     - the plain pick
     - unchanged

The owed counts start at 0 and change only when a grant is issued, so they
stay between -16 and 8 and add up to 0. No weighted class therefore falls
more than 8 grants behind the turn without the share, and while
``share_i`` is 0 the two picks agree and the choice is the turn alone.

In phase 1 the output grants the registered class's candidate. Only the
arbiter that gave the candidate advances, to the source after the one it
picks in phase 1. That is the source granted unless a top-up at the end of
phase 0 gave a budget to a source between the pointer and it.

The share never leaves a credit unissued while any class has a candidate,
and it does not gate idle credits. A (source, class) with a budget whose
source is not held back is served within 8 P grants of its class (512 at
``CFG_64``) whatever its count, and sooner once its count falls below the
share. A change of
``share_i`` applies to the flags taken at the end of the next phase 1. A
value above ``credit_cap`` plus 4 acts like 0 while no cell is lost after
the OM read, because every count then stays below it.

Held sources
~~~~~~~~~~~~

The share orders the sources but never withholds a credit, so it cannot
stop a source whose cells do not reach the output from collecting
credits. A port whose class-3 VOQ is credited but starved by its own
class-0 stream to another output is such a source. Its requests stay
pending, the sparse requests of other sources often leave it the only
candidate, and it keeps every credit it gets until the port's credit-hold
return. Several such ports at one output would hold its whole cap between
them, even when each launches a cell now and then. Three rules therefore
hold back sources, whatever ``share_i`` is. The first bounds a single
source that has many credits and no takes, and the other two bound what
the sources hold together beyond the credits that their own takes
account for. A held-back source still gets one credit for a take, so
holding it back does not lower the rate at which its cells already flow.

.. list-table:: Flags and counts of source s at output d
   :header-rows: 1

   * - Name
     - Meaning
   * - heavy
     - the share count of s is above ``credit_cap`` / 4 (above 32 at the
       reset value of 128)
   * - quiet
     - no take report has named s, and the share count of s has not been
       0, since the start of the previous epoch
   * - fresh
     - the last take report that named s left its share count at 0, or
       no take has named s since the counts were last cleared
   * - silent
     - no take report has named s, and the share count of s has not been
       0, since the start of the third epoch before the present one
   * - active
     - a take report has named s, or the share count of s has been 0, in
       the present window or the one before
   * - recent takes
     - 7 bits, one more for every take report that names s, halved at the
       end of every epoch, saturating at 127, and 0 while s is not active
   * - used count
     - the share count of s, less 1 while s holds an idle credit for d,
       less twice the recent takes rounded down to a multiple of 8, but
       not below 0
   * - stale count
     - the used count less ``credit_cap`` / 32 (4 at reset), if s is
       silent or not fresh and the used count is above it, and otherwise 0
   * - stale total
     - the sum of the stale counts of the P sources
   * - used total
     - the sum of the used counts of the P sources
   * - crowded
     - the stale total is above ``credit_cap`` / 4
   * - full
     - the used total is above ``credit_cap`` / 2
   * - held back
     - heavy and quiet, or crowded while the stale count of s is not 0,
       or full while the used count of s is above ``credit_cap`` / 32
   * - refill
     - set by a take report that names s, cleared by the next grant to s

Here ``credit_cap`` is the clamped cap, and all divisions round down.
Epochs are 64 slots long and windows 8 slots, both counted per output from
reset, so every epoch ends with a window. A quiet source has had no take
report for at least the last 64 slots and at most the last 128, and a
silent one for at least the last 192 and at most the last 256. A source
that is not active has had no take report and a count above 0 for at least
the last 8 slots and at most the last 16. A take or a zero count in the
last cycle of an epoch or a window counts in that epoch or window, and the
recent takes are halved before the take is added. Active is kept in two
bits per source, for the present window and the one before, and it follows
a take or a zero count from the next cycle. The recent takes are cleared at
the same clock edge at which active falls, so they are 0 in every cycle in
which s is not active, and a take of a source that is not active makes them
1 and the source active again. At a steady rate of r cells per slot, with
its takes no more than 8 slots apart, the recent takes stay between 64 r
and 128 r. Fresh is set by reset and by the clear of the counts, and a
take report that names s sets it when the changes of its cycle, an issue
aside, leave the count at 0, and clears it otherwise. A count that falls to 0 by returns
leaves the flag as it was. The idle credit of s is its hold bit. The share
count can be 0 while the hold bit is still set, when a cell sent on the
idle credit has reached the egress before its idle use clears the bit, so
the used count is floored at 0. The refill flag is set at the end of the
cycle after the take report reaches the output, with the share count's
fall, and a take and a grant of s in the same cycle leave it set, so one
take not yet answered is remembered, not two.

The flags are taken at the end of phase 1 of every slot, with the under
flags, from the counts as they stood at the start of that cycle, and they
hold for the whole of the next slot. The two totals are summed in a
pipeline, so crowded and full are taken from the counts of the slot
before. Both totals share one adder tree of two registered stages, which
takes the stale terms in phase 1 and the used counts in phase 0. The
flags taken at the end of phase 1 of slot t therefore compare the stale
total of the counts at the start of phase 1 of slot t - 1 and the used
total of the counts at the start of phase 0 of slot t - 1. A stale term
enters the tree whole, as the used count of a source whose stale count is
not 0. The first stage registers, beside each group sum of four sources,
the number of stale sources in the group, and ``credit_cap`` / 32 beside
them. The second stage subtracts the number of stale sources times
``credit_cap`` / 32 from the sum, which gives the stale total without a
subtracter per source. The trickle
allowance is taken with the flags from the same stale total. Every used
count is clamped at 127 before it is summed, which leaves every
comparison of a total exact, because no threshold is above 64.

A held-back source is offered to no arbiter in any class, including the
fair pick, and it gets no idle credit, unless its refill flag is set, in
which case it is offered as if it were not held back, for grants only.
Class 0 stays strict and the turn and round-robin order stay as above
among the sources that are offered. An output at which every source with
a budget is held back and has no refill issues no credit and may park
idle credits at other sources.

Once every 8 epochs (512 slots) the output offers the held-back sources
for one grant, if the stale total is at most ``credit_cap`` / 4 plus
``credit_cap`` / 8 (48 at reset) and the output is not full. The flag is set at the end of every
eighth epoch, counted from reset, and cleared by the first grant to a
held-back source whose refill flag is clear. While it is set and the
total allows it, every source with a budget is offered as if none were
held back, for grants only. A count left high by cells lost after the OM
read cannot be told from a starved source at the output, and a cell that
reaches the egress on such a grant brings the source one more credit.

The rules rest on the following figures at the reset cap of 128.

* A source whose cells flow at rate r holds about r times its credit
  turnaround, the slots from a credit's issue to its cell's take report.
  That is the ``GRANT`` lag of the plane chapter (2 k + 1 + ``LANE_LAT``,
  11 slots at k = 4 and 19 at k = 8), up to 3 slots to the port's credited
  count, and about 18 + w slots from the report to the egress, so up to
  about 36 slots at k = 4 and 48 at k = 8 with empty VOMQs. Congestion
  at the ingress lengthens it, to about 100 slots on bursts of 10 at 0.98
  load (Slot-level performance model, section "Source share").
* Twice the recent takes of a flowing source, rounded down to a multiple
  of 8, at least 128 r - 6, cover its r T credits in flight, but for 6,
  while its turnaround T is at most 128 slots. An
  output that delivers a cell every slot has a turnaround of at most the
  cap, 128 slots, so the used count of a flowing source is 0 but for a
  few credits of a flow that is still speeding up. The allowance lasts
  only while the takes keep coming. A flow whose takes are more than 8
  slots apart can lose it between two takes, and it then counts its r T
  credits in flight, at most 16 at T = 128. The two totals
  therefore count the credits that no take accounts for. A starved port
  that launches a cell now and then is not fresh after its first take
  and counts in the stale total from then on. Its take lowers its used
  count by one, and its refill brings back one credit. Fewer than four
  takes in an epoch give it no room, so such a port cannot climb a
  little with every launch.
* A flow that starts from nothing is fresh until its first take, one
  turnaround later, and counts only in the used total until then, so the
  start of a burst is never stale. A flow at full rate holds at most
  about 48 credits at its first take, below half the cap. If it holds
  more than 36, it is crowded on its own for the few slots in which its
  recent takes catch up with its count, and its refills keep its count
  in that time.
* A source whose cells stop launching while its requests stay pending
  keeps its allowance until it is no longer active, 8 to 16 slots after
  its last take, which comes about one turnaround after its last launch.
  Until then it can gain one credit per slot. From then on its used count
  is its whole count less the idle credit, and because it is not fresh
  its stale count is that less ``credit_cap`` / 32, so it is held back as
  soon as the output is crowded or full.
* A source that is held back keeps the credits it has and gets one more
  for each take, so a flow held back keeps its rate. Silence takes three
  whole epochs rather than the one of quiet, because at a congested
  output the cells of a flowing fresh source can wait long enough for it
  to turn quiet. At an output at its cap shared by many sources, a
  source can go a long time without a take while it holds a few credits,
  and the allowance of ``credit_cap`` / 32 keeps such sources out of the
  stale total.
* While the output is full, no source with more than ``credit_cap`` / 32
  credits beyond twice its recent takes gets another. The sources whose
  cells do not arrive therefore hold together at most half the cap, or
  ``credit_cap`` / 32 + 1 each if that is more, plus the idle credits
  they held before their cells came and one credit for each slot of the
  pipeline. Once they have had a take or are silent, they also hold at
  most a quarter of the cap plus ``credit_cap`` / 32 each. In the 16-port case of four starved inputs, with the 12 other
  inputs offering 0.075 cells per slot each to d, the others need only
  about 0.9 x 36, so about 32 credits. With 15 starved inputs the 16th
  keeps at least 128 - 15 x 5 = 53.
* The trickle adds at most one credit per 512 slots to the held-back
  sources of an output, and none while the stale total is above 48 or
  the output is full.
  Idle credits are parked only while the idle credit holders and the
  stale total together are below half the cap, so parked and stale
  credits leave the others half the cap.

A source whose count is above a quarter of the cap only because cells of
it were lost after the OM read (see Known limits) is not fresh, and its
used count keeps the loss. It gets a trickle grant within 512 slots while
the stale total is at most 48, and each cell of it that reaches the
egress then brings it one more credit, so it keeps at least one cell in
flight, and its recent takes lower its used count as its rate grows.
Such a source can stay held back until the clear of its output's counts,
which does not come while idle credits are parked.

When no class has a candidate, the output parks an idle credit at the next
source round-robin that holds none for it and whose ``port_en_in`` bit is
set, as long as fewer than ``idle_limit`` sources and fewer than cap / 2
sources hold one, and the sources that hold one, with the stale total (see
Held sources), are fewer than cap / 2. The holders are counted in phase 0
of the slot of the park, and the stale total is the one that the crowded
flag holding in that slot was taken from. A park sets the source's hold
bit and its park pending bit, and the next snapshot of that source folds
the pending park into the parked count.

Budgets grow by the top-ups at the end of phase 0 and fall by the grant at
the end of phase 1, so a budget never grows under a pick already made and
never falls twice in a slot.

The outstanding count rises by one for every credit and idle credit issued
and falls by ``freed`` once per slot and by every returned and
idle-returned change. The changes of a cycle are summed in a tree and taken
off in the next cycle.

Credit words
------------

In phase 0 of slot Y each lane takes the snapshot for port s of IM
(j - Y - 1) mod k, whose meeting is slot Y + 1. The credit row was read in
phase 1 of slot Y - 1, and nothing writes it in between. Budgets and park
pending bits do not change in phase 0 for a port whose snapshot is being
taken, so the snapshot is the state of slot Y before its grant and park.
For every group and output the value is A - b (``GRANT``) or the parked
count plus the pending park (``PARK``), and the pending change is the value
less the value last sent. ``msf_credit_build`` registers the values, the
changes and the number of fields each counter needs.

In phase 1 ``msf_credit_build`` picks the groups of word 0 field A, word 0
field B, word 1 field A and word 1 field B in that order, each the next
group round-robin over ``GRANT`` 0 to 3 and ``PARK`` that still has a
pending change, up to 15 per counter. A group with more than 15 pending can take a
second field. The pointer, one per (lane, IM), moves past each group sent.
Word 1 is absolute in every ``resync_interval``-th frame (0 acts as 1),
counted from reset with frame 0 absolute, and then carries the next entry
of the fixed rotation (``GRANT`` 0 half 0, ``GRANT`` 0 half 1, and so on to
``PARK`` half 1, 10 entries at n = 8 and 5 at n = 4). The absolute field
sets the values last sent of its four counters.

The four picks are made at once rather than one after another. A group
that needs u fields takes one field in each of the first u laps of the
round-robin, so the fields go to the first four set places of a list of
20 (4 laps of 5 groups, each lap starting at the pointer), found from a
count of the set places ahead of each. Word 0 is filled and registered in
phase 1. The picks of word 1 are registered, and word 1 is filled in phase
0 of the meeting from the snapshot registers, which hold the meeting's
values until the end of that cycle.

Also in phase 1 the lane works out the top-up of each budget of the
snapshot's port, min(requested - A, 15 - b), from the requested copies read
in phase 0. In phase 0 of the meeting it hands A plus the top-up, the
parked count and the values last sent, which the build forms from the
registered picks, to the credit store's write register, which writes them
in phase 1. The output clears the port's park pending bits at the
end of that cycle (a park of the same cycle wins) and adds the top-ups one
cycle later, at the end of phase 0, where no grant can meet them. Nothing
reads that port's budgets or allowances for a snapshot before its next
meeting, so the cycle in between is harmless.

Each word is encoded from its register in the build by one
``msf_secded_enc``, with the check bits inverted, and taken into the lane
register, which drives ``crd_o``. Word 0 is encoded in phase 0 of the
meeting and drives the lane in phase 1, and word 1 is encoded in phase 1
and drives the lane in phase 0 of the slot after. The Clos core carries
credit words in three cycles rather than four, so both words still reach
the port in slot Y + ``LANE_LAT``, in the phase they were built for. Every
word carries ``starved``, one bit per output, set while the output is at
its cap and has a candidate.

.. list-table:: Credit word pipeline for the meeting in slot M
   :header-rows: 1

   * - Cycle
     - Word 0
     - Word 1
   * - phase 0 of slot M - 1
     - snapshot taken and registered in the build
     - snapshot taken and registered in the build
   * - phase 1 of slot M - 1
     - groups picked, filled and registered in the build
     - groups picked and registered in the build
   * - phase 0 of slot M
     - encoded into the lane register
     - filled from the snapshot registers and registered in the build
   * - phase 1 of slot M
     - on ``crd_o``
     - encoded into the lane register
   * - phase 0 of slot M + 1
     - in the Clos core
     - on ``crd_o``
   * - phase 0 and 1 of slot M + 2
     - at the port, in phase 0
     - at the port, in phase 1

A request applied to the store is topped up at the next snapshot of its
port, at most k - LANE_LAT - 1 slots later, and not in the apply itself,
because the allowance belongs to the credit store. This adds up to 5 slots
at k = 8 to the loop bound of the revised plane chapter.

Reset
-----

Reset clears every flop, so every share count and owed count is 0 and
every source is under the share. The stores are then cleared one row per
cycle (k cycles). In that time request words are ignored without being counted and
no credit is issued. Words are built from the start, from zero counters, so
every lane carries a codeword for its port from slot 1 on. In slot 0 every
lane carries the codeword of an all-zero body, which names port 0.

The row index registers come out of reset at zero, which is wrong for the
first cycle only. In that cycle they select nothing but flops that are
still at their reset value and store reads that the clear masks, and the
destination of a word is taken from them one cycle later.

A credit row read during the clear is masked at the store output. A
request row read during the clear is zeroed in ``msf_credit_apply`` after
field A, because its flag reaches every one of the 960 counter bits and
would otherwise delay the start of field A. Word 0 of such a row is always
dropped, so field A leaves the row as read and the result is the same as a
mask at the store. The top-up reads request rows only after the clear and
needs no mask.

Assertions
----------

The modules assert that a credit is issued only below the cap, that the
outstanding count never exceeds ``CFG.credit_cap_max``, that an output
issues at most one credit per slot and only in phase 1, that a grant has a
non-zero budget, that an idle credit goes only to an enabled source without
one and only below the limit, that a top-up never overflows a budget and
never lifts the allowance above the requested copy (granted never passes
requested), that no ``GRANT`` or ``PARK`` delta exceeds its pending change
and no value last sent runs ahead of its value, that every field goes to a
group with a change pending, that field B sees field A when both name one
counter and follows it by one cycle where they are split, that every
request row is written back to the row read for its words, that no row or
hold bit is read while a word for it is still in the applies, that every
row read after the clear equals a mirror of the store written when each
write-back is handed over, that above k = 2 no read meets a write register,
that the row index registers follow the time base from the second cycle
after reset, that an idle credit is cleared only at a holder, that the
lanes stay in step and that the stores take no write in phase 0 after the
clear. For the share, ``msf_credit_out`` asserts that class 0 is never
passed over, that a grant goes to a source over the share only on a pick
past the share, in class 0 when no class-0 source is under it, or among the
weighted classes when none of them has a source under it or the turn's
class is owed 8, that an output below the cap, running, not stopped and
holding a token issues a credit whenever a source that is not held back had
a non-zero budget in phase 0, that no credit or idle credit goes to a
held-back source, that the owed counts stay in range and add up to 0, and
that a count never wraps. A checker of its own forms every source's stale
and used terms again from the registers in whole numbers, and asserts that
the total register holds their sums at the lag of the pipeline, that no
credit or idle credit goes to a source that crowded or full holds back
(trickle and refill grants aside), and that trickle grants and parks
respect their limits on the totals. It also counts the slots since each
source's last take report or zero count and asserts that the source is
active exactly while that slot lies in the present window or the one
before, and that its recent takes are 0 while it is not active. Two more
checks hold only while no cell is lost between the OM read and the egress
report, and a testbench that drops such cells turns them off through the
variable ``share_exact``: no count is clamped, and the counts of an output
add up to at most its outstanding count plus 4. ``msf_egress`` asserts that
``take`` and ``src`` report exactly the cell whose first beat passed the
header check in the cycle before.

Verification
------------

``make unit-credit_sched`` runs ``tb_credit_sched`` on ``CFG_64`` (OM 2)
with fixed seeds. The testbench models all 64 ports from the revised plane
chapter, independently of the design: their requested, returned, idle used
and idle returned counters, their pick order, round-robin pointers and
20-entry absolute rotation, their copies of granted and parked counts,
cells waiting for a credit, credited cells, one launch per port per slot,
and the cells' release from the OM ten slots later. It also models the
output's sender: from the credits it has seen issued before each snapshot
it predicts both credit words of every meeting, and it compares every
96-bit word with its own encoding of the prediction (the ``starved`` bits
are taken from the word). It checks:

* every credit word's code, inverted check bits, destination, state, group
  codes, deltas, absolute cadence and 10-entry rotation, and that every
  pending group gets a field within two meetings,
* at the port, that no grant passes the port's requests and that no port
  holds two idle credits,
* no credit at or above the cap (against the model's own outstanding count),
  none while ``stop`` is driven, and at most one per output per slot,
* idle credits parked at every source up to half the cap (cap 128, limit
  64), exactly five per output with a limit of five, never at a source that
  holds one, and never more than the limit,
* double-bit errors, a wrong ``src``, ``state`` 3, reserved group codes,
  unused bits, epoch 1, an all-zero lane, a group-0 field with deltas, an
  absolute field of group 0 and two words for one port, in either word of a
  meeting, each discarded and counted exactly, with none of the requests
  they carry granted,
* every word with one bit flipped for 60 slots, with absolute words almost
  off (interval 255), each corrected, counted and applied,
* 23 requests sent as two fields of one group in one word, all granted
  without an absolute word,
* range checks: a returned change one above the outstanding count, an idle
  use and an idle return without an idle credit, each counted with the
  outstanding count and hold bit unchanged, and a word whose ``RET`` field
  equals the outstanding count and whose ``IRET`` field adds one, where
  field A is applied and field B discarded,
* the idle-credited drop, whose credit comes back through the returned
  counter of its class 40 slots after its idle use, and the return race, in
  which the returned change reaches the OM a meeting ahead of the idle use,
  both with no plane error,
* bound wrap: with no idle credits, one flow of 4,095 cells, then a 4,096th
  cell whose credit is returned when it is credited, with no plane error,
* the grant order of 70 grants over three weighted classes (weights 1, 2, 3)
  and six sources against a model of the class policy and round-robin, then
  24 class-0 grants in a row,
* a stopped output that issues nothing while others run, and with a cap of
  32 a flow from a source that holds no idle credit, which must finish,
* pacing: an egress model behind every output reports its level and
  drained cells, the pacing tokens of every output are checked against a
  model of the rule in every slot, and with outputs 0 to 2 draining at 30,
  60 and 90 percent against 0.88 cells per slot offered, their credits over
  3,000 slots must follow their drained cells within 48 and their egress
  ports must not starve, while the other outputs run unpaced,
* 4,000 slots of random traffic at about 0.88 cells per slot per output with
  2 percent of request words hit by one or two bit errors, 1 percent of
  credit words lost at the port, random returns of held credits, idle
  credits returned at starved outputs, cap changes (128, 32, 100, 8) and a
  stop of two outputs.

After every scenario the traffic stops and the test waits for the absolute
values to repair every loss. It then requires every cell delivered, every
port's granted and parked copies equal to the credits issued, the design's
outstanding count equal to the model's, and that count equal to the idle
credits the ports hold. The plane errors and corrected words reported must
equal those injected.

Alongside the scenarios, the testbench drives ``msf_rr_arb`` with random
requests and advances, at 64 and at 5 sources, compares its grant, index and
valid in every cycle with a scan from its own copy of the pointer, and
requires at least 100 picks that wrap below the pointer.

Three store cases, each a lone ``msf_credit_lane`` at k = 2 (``CFG_PROOF``),
k = 4 (``CFG_16``) and k = 8, run alongside for 400 slots. Each hands the
lane a random request row in 70 percent of the phase 0 cycles from cycle
16 on and a random credit write-back in every slot after the clear, with
every budget full so that no top-up changes an allowance. A model of the
two stores, written from the slot formulas above, predicts the request
row, snapshot and allowances read in every cycle after the clear, and the
case also checks that the clear takes k cycles. At k = 2 every write-back
is read back in the next cycle (about 270 request rows and 400 credit
rows), and the case requires at least 100 of each.

The starved bits are not checked against a model of their own.

Every ``msf_credit_out`` has a model of its own bound to it
(``tb_issue_check``), written from the section Issuing credits. It takes
the unit's inputs in every cycle (budget top-ups, returns, idle credit
clears, ``freed``, ``stop``, the pace report, the cap, limit, weights and
share) and keeps its own budgets, arbiter pointers, turn, owed counts,
tokens, outstanding count and share counts, and the flags and counts of the
section Held sources (fresh, quiet and silent flags, the slot of the last
take or zero count of each source for the active flag, recent takes, stale
counts and the two totals at their lags). In every cycle it checks the
grant, its class and source, the idle credit and its source, the
outstanding count and all P share counts and recent takes. The cases above
run with ``share_i`` at 0, and the share's own cases with a share of 8:

* a source at the share waits behind sources under it of its own class and
  of another weighted class, and is then served (work conservation), and
  class 0 of a source over the share goes ahead of every weighted class,
* returns and egress take reports bring a count from 19 to 0 while another
  source keeps credits out, a cell dropped in the OM leaves a count high
  until the output has had nothing outstanding for four slots, a grant in
  the cycle of the clear counts 1, and a take report after the clear is
  clamped at 0,
* 300 cells of one source dropped in the OM, whose count must stay at
  130 or below, because the source is held back at most 128 slots after
  its count was last 0,
* class 1 from one source and class 2 from 40 sources at output 0, weights
  1, for 4,000 slots: over the last 3,000 class 1 must get within 25 grants
  of half of the weighted grants, and a class-0 source over the share gets
  every credit it asks for,
* a count left 20 high by cells dropped in the OM, in class 2 and in class
  0, against 40 sources under the share at full load: the source must be
  served within 512 grants of its class every time,
* 3,000 slots of random traffic as above with the share changed from 8 to
  0, 1 and back to 8 under traffic,
* starved ports at output 0: port 5 requests 200 class-3 cells and never
  launches, while ports 32 to 46 offer 0.06 cells per slot each in random
  classes. After 500 slots the others' cells that leave the output must be
  at least 0.95 of their offer in each of eight windows of 1,000 slots and
  0.99 over all of them, at a share of 8 and of 0, and with ports 5 and 9
  both starved at a share of 8,
* three starved ports (5, 9 and 13) and four (5, 9, 13 and 17) against
  the same offer from ports 32 to 46 and with the same window checks, at a
  share of 8 and of 0,
* eight starved ports (5 to 26, three apart) that request 400 slots
  before ports 32 to 46 start, at a share of 8 and with no idle credits
  parked, with the same window checks from 500 slots after the others
  start,
* four starved ports that launch a credited cell with probability 1/500
  in each slot and return the credits they hold for output 0 once they
  have held them for 4,096 slots since their first credit or last launch,
  as the credit-hold return of the ingress does, and four that launch
  with probability 1/5,000 and return after 2,048 slots, at a share of 8
  and of 0, with the same window checks,
* eight starved ports (5 to 26) and fifteen (1 to 29, two apart) that
  launch with probability 1/500 and return after 4,096 slots, at a share
  of 8 and of 0, with the same window checks,
* stopped flows: two ports (5 and 9) and four (5, 9, 13 and 17) offer
  class-3 cells to output 0 at 1.2 cells per slot in all for 2,000 slots,
  then launch nothing while their requests stay pending, and return the
  credits they hold for output 0 4,096 slots after their last launch.
  Ports 32 to 46 start offering 0.06 cells per slot each 0, 50, 100, 200
  or 400 slots after the stop, at a share of 8 and of 0 (20 cases). No
  idle credits are parked, and a cell reaches the OM 30 slots after its
  launch, which gives a credit turnaround of about 40 slots. The others'
  offer is measured in four windows of 1,000 slots from 500 slots after
  they start, and they keep offering for 200 slots after the last window.
  A cell counts as served when it leaves the output by the end of its
  window plus 200 slots. The 200 slots are an allowance for the cells
  still on their way at the end of a window, which an ideal output has as
  well, because a cell needs a request, a credit, a launch and the trip to
  the OM before it leaves. At least 0.95 of the cells offered in each
  window, and 0.99 of those offered over the four windows (served by the
  end of the last window plus 200 slots), must be served,
* stray launches: the two stopped flows at output 0 as above, each of
  whose ports launches one more cell 20 and 36 slots after the stop, so
  that their takes come about 50 and 66 slots after it, with ports 32 to
  46 starting 100 or 400 slots after the stop, at a share of 8 and of 0
  (4 cases), with the same checks,
* every source holding an idle credit at every output (cap 128, limit 64),
  then random traffic at about 0.3 and then 0.9 cells per slot per output
  for 2,000 slots each, with no port starved. The model of every output
  must find no source whose stale count holds it back,
* a count left 40 high by cells dropped in the OM at a source that then
  goes quiet, after which its 20 new cells must all leave the output
  within 3,000 slots while 15 other sources offer 0.05 cells per slot
  each.

.. list-table:: Others' cells left at output 0 (``make unit-credit_sched``)
   :header-rows: 1

   * - Starved ports
     - Share
     - Over all / worst window, per mille
     - Starved ports hold, first and last window
   * - 1
     - 8
     - 1,002 / 983
     - 36 to 50
   * - 1
     - 0
     - 1,000 / 976
     - 36 to 49
   * - 2
     - 8
     - 999 / 979
     - 45 to 58
   * - 3
     - 8
     - 997 / 979
     - 51 to 59
   * - 3
     - 0
     - 1,003 / 976
     - 51 to 60
   * - 4
     - 8
     - 1,003 / 984
     - 55 to 62
   * - 4
     - 0
     - 1,000 / 958
     - 57 to 61
   * - 8, others 400 slots later
     - 8
     - 1,001 / 987
     - 67 to 67
   * - 4, launching 1 in 500
     - 8
     - 998 / 969
     - 55 to 61
   * - 4, launching 1 in 500
     - 0
     - 1,000 / 986
     - 55 to 61
   * - 4, launching 1 in 5,000, returns after 2,048
     - 8
     - 998 / 971
     - 57 to 53
   * - 4, launching 1 in 5,000, returns after 2,048
     - 0
     - 999 / 983
     - 55 to 50
   * - 8, launching 1 in 500
     - 8
     - 999 / 988
     - 58 to 63
   * - 8, launching 1 in 500
     - 0
     - 999 / 979
     - 62 to 60
   * - 15, launching 1 in 500
     - 8
     - 999 / 979
     - 82 to 86
   * - 15, launching 1 in 500
     - 0
     - 1,006 / 978
     - 78 to 88

The starved ports gain a few credits over the run from the trickle until
the stale total passes 48 or the output is full. In the case of parked
idle credits the stale total of output 0 stayed at 0, and no source was
held back for its stale count at any output.

.. list-table:: Others' cells served at output 0 after stopped flows (``make unit-credit_sched``)
   :header-rows: 1

   * - Stopped flows
     - Share
     - Others start after the stop, slots
     - Served over all / worst window, per mille
     - Stopped flows hold, at the stop / at most
   * - 2
     - 8
     - 0
     - 1,000 / 1,000
     - 41 / 45
   * - 2
     - 8
     - 50
     - 1,000 / 1,000
     - 41 / 59
   * - 2
     - 8
     - 100
     - 1,000 / 1,000
     - 41 / 59
   * - 2
     - 8
     - 200
     - 1,000 / 1,000
     - 41 / 58
   * - 2
     - 8
     - 400
     - 1,000 / 1,000
     - 41 / 58
   * - 4
     - 8
     - 0
     - 1,000 / 1,000
     - 40 / 50
   * - 4
     - 8
     - 50
     - 1,000 / 1,000
     - 41 / 52
   * - 4
     - 8
     - 100
     - 1,000 / 1,000
     - 41 / 59
   * - 4
     - 8
     - 200
     - 1,000 / 1,000
     - 40 / 52
   * - 4
     - 8
     - 400
     - 1,000 / 1,000
     - 40 / 53
   * - 2
     - 0
     - 0
     - 1,000 / 1,000
     - 41 / 44
   * - 2
     - 0
     - 50
     - 1,000 / 1,000
     - 41 / 59
   * - 2
     - 0
     - 100
     - 1,000 / 1,000
     - 41 / 58
   * - 2
     - 0
     - 200
     - 1,000 / 1,000
     - 40 / 58
   * - 2
     - 0
     - 400
     - 1,000 / 1,000
     - 40 / 58
   * - 4
     - 0
     - 0
     - 999 / 998
     - 40 / 44
   * - 4
     - 0
     - 50
     - 1,000 / 1,000
     - 40 / 52
   * - 4
     - 0
     - 100
     - 1,000 / 1,000
     - 41 / 59
   * - 4
     - 0
     - 200
     - 1,000 / 1,000
     - 40 / 52
   * - 4
     - 0
     - 400
     - 1,000 / 1,000
     - 40 / 53
   * - 2, stray launches
     - 8
     - 100
     - 1,000 / 1,000
     - 41 / 59
   * - 2, stray launches
     - 8
     - 400
     - 1,000 / 1,000
     - 41 / 58
   * - 2, stray launches
     - 0
     - 100
     - 1,000 / 1,000
     - 41 / 59
   * - 2, stray launches
     - 0
     - 400
     - 1,000 / 1,000
     - 41 / 59

The stopped flows hold about one turnaround of credits at the stop and
gain at most one per slot until they are no longer active and the output
is crowded or full, so together they never held more than 59. Their last
cells before the stop leave the output 27 to 32 slots after it. The stray
launches leave 50 and 66 slots after the stop, about 19 and 16 slots after
the take before them, and the two ports held no more than without them.
The others' cells left the output 56 to 60 slots after their offer on
average, and 288 slots at most. From the others' start to the end of the
allowance, recent takes were cleared 1,763 to 1,891 times per case at
output 0, nearly all of them at the others, and the others were held back
in 4,500 to 5,993 of their 67,500 source-slots (15 sources over 4,500
slots).

The test fails unless every share case above is reached: grants over the
share, grants decided by it, class 0 over it ahead of weighted classes,
picks past it, slots taken from the class in turn and grants to a class
owed its turn, falls by take reports and returns, clears, an issue in the
cycle of a clear and a clamp. It also fails unless the starved cases hold
a source back for quiet, for its stale count while the output is crowded
and for its used count while it is full, pass over a request of a
held-back source, make a trickle grant, make a grant to a held-back
source for its take and clear the recent takes of a source that holds
credits and is no longer active.

Parts
~~~~~

The scenarios above are 57 cases, and every case begins with a reset of the
unit and of the testbench model. The cases run in the parts below, which
make runs side by side from one build. ``make unit-credit_sched-PART`` runs
one part and records ``unit/credit_sched-PART``. ``make unit-credit_sched``
runs every part and then passes only if every part passed except those
listed as known failures (``CREDIT_SCHED_KNOWN``), every case ran
in exactly one part, and each share and held-back case above was reached in
some part, which ``dv/unit/credit_sched/reached.awk`` adds up from the run
logs. The arbiter check and the lane store cases run in every part. You can
run all cases in one simulation with ``./sim +part=all`` in
``build/unit_credit_sched``.

Every case sets its own settings and starts from its own random state (the
table ``CaseSeed``), so a part run alone drives the same stimulus as a
simulation of all cases. Because the cases up to the random traffic run in order within
their part, the check that the share stays idle is made at the end of each
of them.

.. list-table:: Parts of ``make unit-credit_sched``
   :header-rows: 1

   * - Part
     - Cases
     - Run time
   * - ``starved-flow8``
     - two and four flows that stop after an overload, with the others
       starting 0 to 400 slots later, and two with stray launches, with
       the others starting 100 and 400 slots later, at a share of 8
     - 490 s
   * - ``starved-flow0``
     - the cases of ``starved-flow8`` at a share of 0
     - 484 s
   * - ``starved-many``
     - eight and fifteen starved ports that launch now and then, at a
       share of 8 and of 0
     - 218 s
   * - ``starved-launch``
     - four starved ports that launch 1 cell in 500 slots, at a share of
       8 and of 0
     - 126 s
   * - ``starved-return``
     - four starved ports that launch 1 cell in 5,000 slots and return
       their credits, at a share of 8 and of 0
     - 114 s
   * - ``starved-pair``
     - ports 5 and 9 starved at a share of 8
     - 64 s
   * - ``starved8``
     - port 5 starved at a share of 8
     - 57 s
   * - ``starved0``
     - port 5 starved at a share of 0
     - 55 s
   * - ``held``
     - count 40 high at a quiet source, random traffic with the share
     - 44 s
   * - ``leak``
     - count 20 high in class 0
     - 22 s
   * - ``leak2``
     - count 20 high in class 2
     - 21 s
   * - ``pacing``
     - egress pacing, idle credits parked at every source
     - 61 s
   * - ``wrap``
     - bound wrap, cap 32 flow, eight starved ports ahead of the others
     - 73 s
   * - ``plane``
     - idle parking, faulty words, idle-credited drop and return race,
       range checks, two fields of one group and corrected words, idle
       limit, three starved ports at a share of 0
     - 76 s
   * - ``random``
     - random traffic with the share off, three starved ports at a share
       of 8
     - 90 s
   * - ``class``
     - class pair, four starved ports at a share of 0
     - 84 s
   * - ``policy``
     - class policy and stopped output, directed share cases, saturation,
       four starved ports at a share of 8
     - 93 s

The run times were measured with ``make -j3 unit-credit_sched``, without
coverage, while the machine ran other jobs. The whole target took 951 s,
216 s of it for the build.

Timing
------

``make synth-unit-msf_credit_sched`` synthesizes the scheduler at
``CFG_64`` with the hierarchy kept at its leaves and the stores as
``fakeregfile_32x46`` macros, and ``make synth-unit-<leaf>`` each leaf.
The figures are in :doc:`../timing`. Four choices keep the scheduler's own
level and the lane's store flags off the long paths. None of them moves a
word, a credit or a write-back, and the error and correction counts are
reported one cycle later than they would be without the lane register.

* The checked lanes are registered before the routing to the port lanes,
  which follows the register, and the error and correction counts
  take the registered flags (see Receiving).
* The request row is zeroed after field A rather than at the store
  output (see Reset). Synthesis merges the read flags of the two stores
  into one flop, and its buffers to a 960-bit mask at the store output
  took about 750 ps ahead of field A.
* The top-up reads the request row without a mask.
* The share's phase-0 registers take a local copy of the phase, because
  every flop enabled by ``tb_i.ph`` loads the start of the return sum path.
  The share registers the returns and the take report before they reach
  the counts, so it adds no logic behind the return sum, and its class
  choice comes from flops, which keeps ``weight_i`` off the grant outputs.

No input of the lane reaches a store pin without a flop (see the timing
chapter for the query). ``CFG_16`` was not synthesized.

The held-back flags, the recent takes and the trickle flag are registered,
and the flags are formed from registered counts, so they add one gate at
the arbiter requests and nothing behind the return sum. The stale and used
terms are formed from registers and summed on one adder tree in two
registered stages (see Held sources). Neither stage follows the return
sum, and the flags and the trickle and park limits are compared from
registered totals. Because the stale terms enter the tree whole and the
second stage takes the stale sources' ``credit_cap`` / 32 off the sum, no
source has a subtracter ahead of the tree. The active flag takes two flops
per source, is formed from the same take and zero-count terms as quiet,
and gates only the next value of the recent takes. The park compares the
holder count with ``idle_limit`` and with cap / 2 side by side, because a
comparison with their minimum would put two comparators in series on the
late ``credit_cap`` input.

``make synth-unit-msf_credit_out`` gives 38,434 cells (3,246 flops) and a
worst slack of 129.3 ps, on the register path from ``stale_group_q`` to
``total_q``.

Known limits
------------

* A count falls when the egress takes a cell, not when the OM reads it,
  because the OM does not keep the source of a stored cell. A cell dropped
  in the OM or by the egress header check, or lost on the link at an
  egress reset, therefore leaves its source's count one too high until the
  output has had nothing outstanding for four slots, which under load or
  with parked idle credits may never come. The source is then served only
  on the picks past the share while other sources of its class are under
  the share, which the bound of 8 P grants of its class covers. The port
  restart, which would also clear a source's counts, is not built.
* With class 0 strict and the class bound, the share gains little on
  bursts of 30 in the performance model (:doc:`../perf_model`).

* The returned bound is the output's outstanding count, not the open count
  O(s,d) of the revised plane chapter, because the OM status does not name
  the source of a freed cell. A port that reports too many returns is
  believed up to that count, and the output can then issue credits that
  other sources still hold. The bound of each lane is checked alone, so the
  words of several ports in one cycle can together pass it, and the count
  then saturates at zero.
* The port restart is not built (see Receiving).
* A source whose count is lost by more than ``credit_cap`` / 32 beyond
  twice its recent takes is held back while its output is crowded or
  full, and then gets the trickle of one grant per 512 slots and one
  credit per take. The trickle stops while the stale total is above
  ``credit_cap`` / 4 plus ``credit_cap`` / 8 or the output is full (see
  Held sources). A flowing source with a count lost by 20 beside four
  starved ports delivered 0.55 to 0.95 of its offer in a rough model of
  one output (design review row H25). A lost count also counts in both
  totals, so it lowers what starved sources at that output may hold.
* A source whose cells stop launching keeps its allowance until 8 to 16
  slots after its last take, and while no other source requests at its
  output it gains one credit in every slot of that time. A stray take
  within that time keeps the source active, with its old recent takes,
  for another 8 to 16 slots. The source keeps what it holds until its
  credit-hold return. The stopped-flow and stray-launch cases (see
  Verification) give what such sources held.
* A flow whose takes come more than 8 to 16 slots apart, such as one of
  0.06 cells per slot, loses its allowance in the gaps, and its credits in
  flight then count in both totals. While the output is crowded or full
  such a flow can be held back in those gaps. It keeps its credits and
  gets one more for each take, but cells that arrive close together wait.
  A window that follows each source's rate would keep the allowance
  through such gaps. It needs a counter per source, which took
  ``msf_credit_out`` over the leaf budget of 40,000 cells in synthesis, so
  it is not built.
* Sources whose launches thin out over 50 to 100 slots after a slow flow
  keep coming back to active, and several of them can hold most of the
  cap. At 64 ports, eight sources that each flowed at 1/8 cell per slot
  held 93 to 107 credits in a rough model (design review row H34). Takes
  alone cannot tell such a tail from flows that slow down, and no unit
  test drives it.
* Each source keeps ``credit_cap`` / 32 + 1 credits outside the limit of
  the used total, and an idle credit it held before its cells came, so N
  starved sources can hold up to 5 N credits and more at the reset cap
  once N is above 12. With 14 starved inputs at one output of the 16-port
  fabric that leaves about 50 credits to the others (``make
  harness-starved-ports14``). At 64 ports, about 20 or more starved inputs
  at one output leave the others fewer than the 32 that 0.9 cells per
  slot need, which no test runs.
* The epoch, the quiet time and the trickle period do not scale with
  ``credit_cap``. At a lowered cap, starved sources can hold more than the
  others need before they are quiet.
* A budget holds at most 15 credits and is topped up once per meeting, so
  one (source, output, class) gets at most 15 grants per k slots. At one
  grant per slot per output that is never the limit at k = 8.
* Corrected request words are counted on ``plane_corr_o``, which the
  statistics block does not yet take.
* At k = 2 both fields of a word are applied in one cycle (see Request
  pipeline), and that build is not timed at 480 MHz. No test runs the
  credit scheduler at k = 2.
* The budget top-up stays at the snapshot of the port's next meeting, so
  the loop of the RTL is 54 slots at k = 8 rather than the 49 of the
  revised plane chapter. Applying the fields in two cycles does not lengthen
  it at k of 4 or 8, because the snapshot that took a word of slot Y before
  (in slot Y + 5) still reads the requested copies after the write-back in
  slot Y + 3. The returns and idle clears of a word reach the outputs one
  slot later than with one cycle per word.
* The stores have no SECDED. The copies of the ports' counters are repaired
  by absolute words, but an error in an allowance or a value last sent is
  not.
