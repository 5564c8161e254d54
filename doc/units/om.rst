Output module
=============

The output module (``msf_om``) takes up to m cells per slot from the COMs,
writes every cell that carries data into a shared buffer and hands each
output's cells to its egress in arrival order. Nothing is ever refused at
its inputs. The credit invariant (at most ``credit_cap_max`` cells
outstanding for each of the n outputs) is what keeps the buffer from
overflowing.

The module is built from leaves that can each be laid out alone at
``CFG_64``. The shared buffer is bit-sliced, so that each slice holds a part
of every bank and steers it for every lane and output.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Instances
     - Contents
   * - ``msf_om_ctrl``
     - 1
     - header intake, classification, planned slots, write pipeline, read
       scheduler, status and events
   * - ``msf_om_alloc``
     - 1
     - free-row counts, bank ranking, allocation chain
   * - ``msf_om_resv``
     - 2, one per group of 8 banks
     - read reservations of the next 180 slots
   * - ``msf_om_rows``
     - one per bank
     - free rows of the bank under SECDED
   * - ``msf_om_aq``
     - one per output
     - arrival-order address queue under SECDED
   * - ``msf_om_data``
     - 1
     - wrapper of the buffer slices and read checks, egress links
   * - ``msf_om_slice``
     - 18 (two header slices, two per data word)
     - write delay line, the slice of every bank, write and read steering
   * - ``msf_om_word``
     - 8, one per data word
     - SECDED correction of the word for every output
   * - ``msf_om_head``
     - 1
     - header decode, destination and class check, error mark, egress
       start and header

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - core clock, asynchronous active-low reset
   * - ``om_idx_i``
     - in
     - ``MOD_W`` bits
     - number j of this OM, tied to a constant
   * - ``tb_i``
     - in
     - ``tb_t``
     - slot number and phase from the Clos core
   * - ``in_i[r]``
     - in
     - ``link_t`` x m
     - cell from COM r, first beat and header in phase 0
   * - ``eg_o[d]``
     - out
     - ``link_t`` x n
     - cell to the egress of output d
   * - ``eg_rdy_i[d]``
     - in
     - n
     - the egress can take at least 4 more cells beyond those delivered
   * - ``status_o[d]``
     - out
     - ``om_out_status_t`` x n
     - per output: ``freed``, ``stop``, ``empty``
   * - ``ev_o``
     - out
     - ``om_ev_t``
     - event counts for the statistics block

Every OM is the same module, and its number j comes in on ``om_idx_i``
rather than as a parameter. Output d of OM j is global port j n + d. While
``vld`` of an input link is low, its ``sop``, ``hdr`` and ``beat`` are
ignored. ``status_o`` and ``ev_o`` are
registers that change at slot boundaries and hold their value for both
cycles of the slot, so you must sample them exactly once per slot.
``status_o`` describes the previous slot. The event flags are registered
before they are added up, so ``ev_o`` lags them by one cycle. The value seen
in slot S + 1 counts the events flagged in phase 1 of slot S - 1 and in
phase 0 of slot S. An event flagged in phase 1, such as an arrival or a
correction in an address queue, is therefore reported one slot later than
one flagged in phase 0. Every event is counted exactly once. The 4-bit
counts in ``ev_o`` saturate at 15.

Slot timing
-----------

A slot is phase 0 followed by phase 1. Each bank is a single-port RAM one
cell wide (header and both beats, 643 bits), built from one RAM per slice.
In every slot a bank gives phase 0 to a write and phase 1 to a read. A bank
with no planned read in a slot can take a second write in phase 1.

The table lists the pipeline for a cell that arrives in slot A and is read
in slot R.

.. list-table:: Pipeline
   :header-rows: 1

   * - Slot, phase
     - Step
   * - A, 0
     - headers decoded (``msf_hdr_dec``) and checked against ``om_idx_i``,
       first beats captured
   * - A, 1
     - arrival classified, rank among the slot's writes to the same output,
       planned slot computed, header re-encoded, second beats captured
   * - A + 1, 0
     - reservation lookups for each plan and for the write slot A + 3,
       bank ranking and row checks from the free-row counts
   * - A + 1, 1
     - allocation chain, first half of the lanes
   * - A + 2, 0
     - allocation chain, second half, picks registered
   * - A + 2, 1
     - rows popped for first writes, reservations recorded
   * - A + 3, 0
     - first writes, rows popped for second writes
   * - A + 3, 1
     - second writes, address queues pushed
   * - R, 0
     - read decision, ``eg_rdy_i`` sampled (R is at least A + 4)
   * - R, 1
     - bank read, row returned to its free list
   * - R + 1, 0
     - read data steered to its output in every slice
   * - R + 1, 1
     - SECDED correction of header and words, destination and class check
   * - R + 2
     - ``eg_o`` first beat and header in phase 0, second beat in phase 1

At zero load a cell arriving in slot A leaves on ``eg_o`` in slot A + 6,
12 cycles after its first beat arrived. Reads reach the egress two slots
after the decision, so at most three reads of one output are ever in
flight, which is what the egress promise of four cells covers.

Arrivals
--------

Each arriving header is decoded and classified.

.. list-table:: Arrival handling
   :header-rows: 1

   * - Condition
     - Action
     - Counted
   * - both routing copies bad, or two clean copies disagree
     - discarded, the credit is lost because the output is unknown
     - ``hdr_drop``, ``fatal``
   * - ``vd`` set
     - discarded
     - ``void_drop``
   * - dst / n differs from this OM
     - discarded
     - ``hdr_drop``, ``fatal``
   * - ``drp`` set
     - discarded, ``freed`` of output dst mod n raised
     - none here
   * - metadata uncorrectable, route good
     - discarded, ``freed`` raised
     - ``hdr_drop``
   * - otherwise
     - written to the buffer
     - single-bit header errors as ``ecc_corr``

The stored header is the corrected header, re-encoded.

Planned slot
------------

Every written cell gets a planned departure slot, the later of its earliest
read slot A + 4 and one after its output's previous plan. When an output
returns to its plan after its ``eg_rdy_i`` was low in 8 slots in a row at
some time since its previous return, and no cell of it arrives in the slot
of the return, its next written cell is planned no earlier than
A + 4 + 4 k. This rejoin lead is 32 slots in ``CFG_64`` and 16 slots in
``CFG_16`` (see Throughput under egress backpressure). Cells of one output in one slot take consecutive plans in
lane order. A lane's rank among
them is the number of earlier lanes that write to the same output, from
pairwise compares, and each output's write count is a population count over
the lanes, so neither waits on the lanes before it. The control block
keeps, per output, the distance from the next slot's earliest read slot to
the next free plan, so the rule needs no modular comparison. Plans are held
modulo a window of 2^PLAN_W slots, with PLAN_W = clog2(credit_cap_max + m +
16 + 4 k), which is 256 slots in ``CFG_64``.

Because an output receives at most one credit per slot and holds at most
``credit_cap_max`` of them, its plan never runs more than
``credit_cap_max`` + 4 k slots ahead of the earliest read slot, the rejoin
lead included, which the window covers. Plans are handed out the same way
whether or not the output is on its plan, so an output that returns to the
plan never has two cells planned for one slot.

Bank allocator
--------------

For every write of a slot the allocator picks a bank by these rules.

1. No two writes of the slot share a bank, except that a bank with no
   planned read in the write slot can take a second write.
2. The bank has a free row, or two for a second write.
3. Among the banks left, those that hold no other cell planned to leave in
   the cell's planned slot come first.
4. Within that preference the emptiest bank wins, ranked by the free-row
   counts, ties to the lower bank number.

Rules 1 and 2 always hold. Rule 3 is a preference, so a write always finds
a bank (see the argument below). A write that can only be placed in a bank
already reserved for its planned slot takes that bank and is marked as a
clash. Its output then leaves the plan when the cell comes due (see Reads).

The allocator keeps its own free-row count per bank. The picks of a slot are
subtracted and the rows freed by the slot's reads are added at the end of
the slot, so the count is exact for every pick already made. Rule 2 also
subtracts the previous slot's picks, which the count holds only from the
end of their slot. Each lane's row check is a lookup into comparisons of the
counts with 1 to 4, made in phase 0. Rule 4 is precomputed as a
bank-over-bank precedence matrix, so each pick is one masked AND-OR over
16 banks.

Rule 3 and the second-write test of rule 1 use the read reservations. They
are kept in ``msf_om_resv`` as one row of bits per bank, where column c
stands for the read slot c slots ahead. A pick sets its bank's bit in the
column of its plan, and every row shifts by one column at the end of each
slot, which retires the current slot. The window holds 180 columns
(``credit_cap_max`` + 2 m + 4 + 4 k), because a plan never runs more than
``credit_cap_max`` + m + 4 k slots past its earliest read slot. Two blocks
of 8 banks hold 2,880 flops in all. The rows are flops because every slot
needs eight lookups at unrelated plans and up to sixteen bit sets, which a
single- or two-port RAM cannot serve. Each lookup is registered by the
allocator at the end of phase 0. ``msf_om_ctrl`` hands over the plans as
their lead over the earliest read slot (``ahead`` plus the lane's rank), so
the lookups do not depend on the slot number. The picks of the slot before,
which are not yet in the window at lookup time, are added by comparing
plans.

The chain of lane picks runs over two cycles, lanes 0 to 3 in phase 1 of
slot A + 1 and lanes 4 to 7 in phase 0 of slot A + 2. Lane 3 finishes its
second-write and clash flags, and its mark on later lanes with the same
plan, at the start of the second cycle. The critical path is one half of
that chain: the candidate mask of a lane (banks already written and free
rows), the two ranked picks with and without reserved banks, the choice
between them, and the update of the written-bank masks that feed the next
lane, four times in series (:doc:`../timing` gives its slack).

Argument
~~~~~~~~

Take a write of a slot. Rule 1 excludes at most the m - 1 banks written by
the other writes of the slot, and each of them holds at least that write's
cell. A write therefore finds no bank only if every other bank is full,
which needs at least (B - m + 1) R + (m - 1) other cells in the buffer, for
B banks of R rows. The credit invariant leaves at most n x cap - 1 other
cells when a credited cell is written, so every write finds a bank when

   (B - m + 1) R  >=  n x cap - m + 1.

With n = m = 8, B = 16 and a cap of 128 that is R >= 1,017 / 9, so 113 rows
per bank. ``msf_om`` computes the row count from the configuration as the
larger of ``om_bank_rows`` and this bound. The buffer therefore holds
16 x 113 = 1,808 rows, of which at most 1,024 are ever in use, since the
1,024-cell accounting and the credit cap are unchanged. The argument uses
neither the ranking nor the reservations, so it holds whatever traffic,
stalls and plans do. It does not hold with 64 rows, where a write can find
every bank it may use full.

Reserved banks are only preferred, because with rule 3 as a hard rule a
write could be left with two candidate banks (m - 1 excluded by rule 1,
n - 1 by the reservations), and the same count then needs 512 rows per bank.

.. list-table:: Rows per bank for each build
   :header-rows: 1

   * - Build
     - n x cap
     - Banks
     - ``om_bank_rows``
     - Rows used
   * - ``CFG_64``
     - 1,024
     - 16
     - 64
     - 113
   * - ``CFG_16``
     - 512
     - 8
     - 64
     - 102
   * - ``CFG_PROOF``
     - 16
     - 4
     - 4
     - 5

Proof
~~~~~

``dv/formal/om_bank`` holds a harness (``fv_om_bank``) around
``msf_om_resv`` and ``msf_om_alloc``. The environment gives each output one
new credit per slot at most, never more than ``cap`` outstanding, lets any
credited cell arrive on any lane, plans it by the rule above, and reads any
held cell at any time (one read per output and per bank in a slot), so it
over-approximates the real read scheduler. A picked cell becomes readable
one slot after its pick, a read frees its row at once and its credit two
slots later, which is far shorter than the real credit loop. The assertion
is that every write gets a bank.

The harness runs on a cut of the allocator with n = m = 2, 4 banks, a cap of
4 cells per output (8 cells in all) and a plan window of 16 slots. The bound
above gives 3 rows per bank for that cut. You run it with
``dv/formal/om_bank/run.sh <build dir>``, which runs the two tasks marked
below and fails unless each gives its expected result. The other tasks run
by hand with ``sby``.

.. list-table:: Proof runs (``om_bank.sby``)
   :header-rows: 1

   * - Task
     - Rows per bank
     - Engine, depth
     - Result
   * - ``undersized`` (in ``run.sh``)
     - 1 (4 rows for 8 cells)
     - abc bmc3, 20 cycles, failure expected
     - counterexample at step 15, as expected, which shows that the
       harness can see a write with no bank
   * - ``headroom`` (in ``run.sh``)
     - 3 (the bound)
     - abc bmc3, 26 cycles
     - no failure within 26 cycles (about 11 slots after reset)
   * - ``tight``
     - 2 (8 rows for 8 cells)
     - abc bmc3, 40 cycles, failure expected
     - undecided, no failure within 24 cycles in 30 minutes
   * - ``headroom_prove``
     - 3
     - abc pdr, unbounded
     - undecided after 15 minutes
   * - ``clash_cover``
     - 3
     - smtbmc yices, cover of a clash, 30 cycles
     - undecided, not reached within 29 cycles in 20 minutes

So at the proof size the bounded run agrees with the bound, and a buffer
with too few rows fails. Neither run reaches a clash, which needs an almost
full buffer, so the clash path is covered only by the unit test, which
forces it. The proof does not extend the argument to full size; the
argument itself does.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Wrapper
     - Size (``CFG_64``)
     - Protection
     - Accesses per slot
   * - cell banks
     - ``msf_ram_sp``
     - 16 x 113 rows x 643 bits, as 18 slices of 33 to 36 bits
     - header code and SECDED per 64-bit word, as received
     - one write and one read, or two writes
   * - free rows
     - ``msf_ram_1r1w``
     - 16 x 113 x 12 bits
     - SECDED(12,7)
     - two pops, one push
   * - address queues
     - ``msf_ram_1r1w``
     - 8 outputs x 8 lanes x 16 x 29 bits
     - SECDED(29,23)
     - up to 8 pushes (one per lane RAM), one read

A free-row list hands out never-used rows from a counter before it reuses
returned rows, so it needs no initial fill after reset. Each bank also keeps
its free-row count in a register, moved by the same pops and pushes, so the
allocator's bank ranking and row checks start from a flop. An address queue is
spread over m lane RAMs, so that m cells of one output in one slot each go
to their own RAM. The entry behind the head is read in phase 0 of every
slot, so a pop at the end of the slot always has its successor ready. An
entry holds bank, row, class, planned slot, a flag for a clash and a flag
for a cell that found no bank.

Reads
-----

In phase 0 of each slot the read scheduler looks at the head of every
output's queue.

* An output on its plan whose head is planned for this slot is read if
  ``eg_rdy_i`` is high and the head is not marked as a clash. Otherwise the
  output leaves the plan and the cell stays at the head. The cell that holds
  the reservation is read on its plan, so two planned reads never meet in
  one bank.
* An output off its plan is read when ``eg_rdy_i`` is high and its head's
  bank has a spare read cycle in this slot, that is no planned read and no
  second write. Outputs off the plan are served from a start that rotates
  with the slot number, so two of them that want one bank take turns. The
  turn is resolved in parallel, and a request loses only to a request for
  the same bank that comes earlier in the turn.

``status_o[d].stop`` is high while output d is off its plan and holds at
least one cell, counting cells still in the write pipeline. When such an
output holds no cell at the end of a slot it returns to the plan.
``status_o[d].empty`` is high when the output holds no cell. Because the
credit scheduler issues nothing while ``stop`` is high, the output always
drains and returns.

``status_o[d].freed`` counts, per slot, the cells of output d read from the
buffer (delivered or dropped at the read check) and the cells discarded on
arrival with ``drp`` set or with bad metadata. A read frees its credit in
the slot of the read decision.

At the read the header is decoded again. A cell whose routing copies are
both bad, or whose metadata is uncorrectable, is dropped and counted as
``hdr_drop``. A cell whose destination is not this output or whose class
differs from its queue entry is dropped and counted as ``q_mismatch``.
Both free the credit. An uncorrectable data word sets ``err`` in the
outgoing header and the cell is delivered, counted as ``ecc_uncorr``.
Corrected single-bit errors are counted once per cell as ``ecc_corr``.
An uncorrectable error in a free-row or address-queue entry raises
``ev_o.fatal``.

A write that finds no bank cannot happen while the credit invariant holds
(see the argument above), and an assertion checks it in simulation. Should
the invariant be broken elsewhere, the cell is not written, its credit is
freed, its queue entry is marked, ``ev_o.fatal`` is raised, and an output
whose head entry is marked leaves its plan and drops the entry.

Verification
------------

``make unit-om`` runs ``tb_om`` at ``CFG_64`` with OM index 2 against a
model in the testbench. The model keeps a queue per output, the credit
invariant (one new credit per output and slot, at most 128 outstanding,
none while ``stop`` is high), an egress of 24 cells that raises ``rdy``
while 4 are free, and the plan rule. For every cell delivered while the
model knows the output to be on its plan it checks the exact delivery slot,
so a planned output that is backlogged must deliver one cell per slot. It
also checks order per output, exactly-once delivery, data and header
contents, the error mark, egress overflow, the ``freed`` totals, the
``stop`` flag and the event totals. In the hostile and clash phases the
module may take an output off its plan for a shared read slot, which the
model cannot foresee, so delivery slots are not checked there and
everything else is.

.. list-table:: Unit test phases
   :header-rows: 1

   * - Phase
     - Stimulus
   * - burst
     - eight cells for output 5 in one slot
   * - fill
     - 128 credits per output collected, every egress stalled, 1,024 cells
       sent, every output leaves the plan, the allocator's free rows are
       checked against 16 x 113 - 1,024, one bit flipped in each of the
       three entries behind the head of every address queue, then released
   * - crowd
     - every egress stalled and 1,008 cells sent, then two cells for each of
       outputs 0 to 3 in one slot and two for each of outputs 4 to 7 in the
       next; the free rows are checked as in fill, then released
   * - stall
     - 0.9 load on every output, output 3 stalled for 20 slots; output 3
       must report ``stop`` and return to the plan, the others keep their
       plan
   * - errors
     - 0.5 load with voids, ``drp`` cells, bad metadata, single-bit header
       and data errors, double-bit data errors, one cell with both routing
       copies bad and one cell for another OM
   * - random
     - three fixed seeds, 0.6 to 0.9 load, random egress drain
   * - hostile
     - four fixed seeds of 4,000 slots with every output at its credit cap:
       credits collected and spent with every egress stalled so that the
       buffer holds 1,024 cells, bursts of eight cells of one output in
       turn so that plans run far ahead and every planned slot holds up to
       eight reserved banks, cells of two or three outputs only, random
       egress stalls of 20 to 300 slots and random egress drain; each seed
       must reach at least 1,016 cells held and no write may find no bank
   * - clash
     - random traffic in which the testbench forces every bank to look
       reserved for 12 slots, so that writes share read slots; at least one
       write must be marked and at least one output must leave its plan,
       and every cell must still be delivered once and in order
   * - reset
     - reset asserted under 0.8 load, eight cells sent in the first cycle
       after it ends, then 200 slots of random traffic

On every idle lane the test drives random ``sop`` bits in both phases and a
random header, which the module must ignore.

The test injects bit errors on the input links, so errors reach the
banks with the cells, and single-bit errors into the address-queue RAMs in
the fill phase, each of which must be counted once as ``ecc_corr``. It
does not flip bits inside the free-row RAMs, and it flips no second bit in
an address-queue entry, so the correction of the free rows, the ``fatal``
path of both memories and the ``q_mismatch`` drop are not exercised. The marked entry of a write that
found no bank is never exercised either, since no run reaches it.

Measured results
----------------

All figures come from ``make unit-om``, which builds ``tb_om`` at
``CFG_64`` and runs it with the fixed seeds of the test. The testbench file
list turns C++ optimization off, because the generated
model is large and the run is short. The hostile phase is about three
quarters of the simulated slots.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells delivered and checked
     - 52,796
   * - of which delivered in exactly their planned slot
     - 14,506
   * - zero-load latency, first beat in to first beat out, checked on every
       cell of the burst phase
     - 12 cycles (6 slots)
   * - fill test, cells held with every egress stalled
     - 1,024, with 784 rows free and no write refused
   * - stalled output after release (0.9 load, 20-slot stall, 24-cell
       egress)
     - reported ``stop``, planned again, 465 cells delivered in their
       planned slot in the 600 slots after the release
   * - hostile phase, most cells held on each of the four seeds
     - 1,024
   * - hostile phase, writes that found no bank
     - 0
   * - hostile phase, writes that shared a read slot
     - 0
   * - clash phase, writes that shared a read slot
     - 96, with all 8 outputs leaving their plan and every cell delivered
   * - corrected, uncorrectable and header-drop events checked
     - 185 (24 of them in the address queues), 83 and 78

Throughput under egress backpressure
------------------------------------

The plan reads a backlogged output at one cell per slot, while an egress
port whose ``m_axis_tready_i`` is high on a fraction r of cycles takes r
cells per slot. Left alone, the egress queue of such an output grows by
1 - r cells per slot of backlog until a planned read finds ``rdy`` low, and
the output leaves the plan. The off-plan stop then withholds the output's
credits until its queue is empty, which takes about 60 slots, and the credit
scheduler cannot make those slots up, because it issues at most one credit
per slot. The output would settle well below its egress rate (about 0.80
cells per slot at r = 0.97 and 0.87 cells per slot offered, with an egress
queue of eight cells).

Credits are therefore paced by the egress. Each egress port reports the
cells it holds and every cell that leaves it (``pace_o``), and the credit
scheduler of the output issues a credit only when it holds a pacing token
(Credit scheduler, section Issuing credits). While the egress holds at most
4 cells a token comes every slot, so the output is not paced at all. Once
it holds more, a token comes only for each cell that leaves the port. The
number of cells between the credit scheduler and the egress port (credits
outstanding, cells queued at the OM and cells held by the egress) then stays
constant, so the credit rate follows the egress rate with no loop to settle,
and the cells that an output cannot take wait at their ingress ports as
requests. A short pause of the port stops the tokens for as long as it
lasts, and the cells already credited fill the egress queue and drain again
afterwards.

The egress queue holds 24 cells, and ``rdy`` falls when fewer than 4 cells
of room remain, so the egress can hold 20 cells before a planned read is
refused. It must absorb the cells credited at one per slot before pacing
took hold. About 50 to 60 slots pass from a credit to the read of its cell,
and the egress gains 1 - r cells in each of them, so at r = 0.9 the queue
rises by up to 6 cells above the 4 at which pacing starts, plus the two
tokens in hand, and changes of the loop delay move it by a few cells more.

With ``m_axis_tready_i`` always high, at most one cell reaches the egress
in a slot and each leaves within two slots of its first beat, so the egress
holds at most three cells, a token comes in every slot and credits are
issued exactly as without pacing. Pacing refuses no
cell and adds no credit beyond the cap, so every arrival still finds a bank
by the argument above, and no stage after the VOMQs ever stalls. Reads stay
in queue order and planned reads keep their reserved banks, so pacing
changes neither flow order nor the plan.

The off-plan stop is kept for long stalls. An egress port that stops taking
cells stops the tokens at once, the cells already credited arrive and fill
the egress queue, the next planned read finds ``rdy`` low and the output
leaves the plan. When the port takes cells again, the egress queue drains,
the queued cells are read in spare bank cycles, and once the queue is empty
the output returns to the plan and credits flow again. The output does not
return to the plan earlier, because every queued cell is then past its
planned slot, and the cells credited after the return would wait behind
them. A port that stalls for longer than its egress queue can cover (about
20 slots) therefore costs its output about one credit loop beyond the
stall. Ready patterns of long on and off periods, such as 100 slots on and
100 off, run well below their egress rate for that reason
(:doc:`../known_issues`).

An output that returns to the plan restarts its credit loop empty. Behind
a port that is always ready, its credits and its planned reads then both
run at one per slot, so the cells queued at the OM stay at the number the
loop left there and grow only when a planned read finds no cell, by one
cell for good. Without a margin, every slot in which the loop brings no
cell in time (a hold-down, a grant or a VOMQ wait that runs long) would be
lost to the output, and such single misses would go on for thousands of
slots after a long stall.

The first cell planned after such a return is therefore planned 4 k slots
late (section Planned slot), which keeps that many cells standing in the
queue while the output stays backlogged, at the cost of 4 k slots of extra
delay for the first cells after a stall. Only a return after a stall (8
slots in a row without ``rdy``) takes the lead. A port that is merely slow
keeps its slack in the egress queue, and the lead would push its paced
queue past its room, so that the output would leave the plan again and
again.

The lead is lost when a cell credited before the stall arrives first and
the new credits come more than 4 k slots after it. The runs that measure
the figures below are in :doc:`../verification`, section Egress
backpressure.

.. list-table:: Egress backpressure figures
   :header-rows: 1

   * - Case
     - Required behaviour
   * - every egress port ready on a fraction r of cycles, drawn at random
       for each cycle, r in {0.90, 0.97, 0.99, 1.0}, uniform load L in
       {0.8, 0.9, 0.95} with L at most r - 0.02
     - no congestion drop, delivered within 1% of offered over 20,000 slots
       after warm-up
   * - L above r
     - every output delivers within 1% of its egress rate, and outputs whose
       ports are always ready deliver as in the same run without the slow
       ports
   * - one egress port held not ready for 1,000 slots under full load to its
       output, spread evenly over all sources, then released and always
       ready
     - no cell lost or reordered, every other output keeps its rate
       throughout, and from 400 slots after the release on, the held output
       delivers at least 99% of its egress rate (the ready cycles of the
       window over two) in every window of 200 slots while cells for it
       wait

The bound of 400 slots is the sum of the egress drain (24 cells), the
off-plan reads of the queued cells, the credit loop and the rejoin lead. The cells queued at
the OM are those credited before the stall, at most ``credit_cap`` (128)
and about 50 at full load, and are read in spare bank cycles at about
0.6 cells per slot when the other outputs run at full load. After the queue
empties, the first newly credited cell reaches the egress about 50 slots
later. Spare bank cycles are not guaranteed, so the bound rests on the
allocator's spreading of cells over the banks, and the test checks it.
