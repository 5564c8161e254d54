Output module
=============

The output module (``msf_om``) takes up to m cells per slot from the COMs,
writes every cell that carries data into a shared buffer and hands each
output's cells to its egress in arrival order. Nothing is ever refused at
its inputs. The credit invariant (at most ``credit_cap_max`` cells
outstanding for each of the n outputs) is what keeps the buffer from
overflowing.

The module is split into a control block and a bank-side block, so that
each can be laid out alone.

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
     - 1, in the control block
     - reservation bitmap, bank ranking, allocation chain
   * - ``msf_om_rows``
     - one per bank
     - free rows of the bank under SECDED
   * - ``msf_om_aq``
     - one per output
     - arrival-order address queue under SECDED
   * - ``msf_om_data``
     - 1
     - cell delay line, banks, write and read steering, read-side SECDED
       correction and header check, egress links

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
cycles of the slot. Each value describes the previous slot, so you must
sample them exactly once per slot. The 4-bit counts in ``ev_o`` saturate at
15.

Slot timing
-----------

A slot is phase 0 followed by phase 1. Each bank is a single-port RAM one
cell wide (header and both beats, 643 bits). In every slot a bank gives
phase 0 to a write and phase 1 to a read. A bank with no planned read in a
slot can take a second write in phase 1.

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
       bank ranking from the free-row counts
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
     - read data steered to its output
   * - R + 1, 1
     - SECDED correction of header and beats, destination and class check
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
read slot A + 4 and one after its output's previous plan. Cells of one
output in one slot take consecutive plans in lane order. A lane's rank among
them is the number of earlier lanes that write to the same output, from
pairwise compares, and each output's write count is a population count over
the lanes, so neither waits on the lanes before it. The control block
keeps, per output, the distance from the next slot's earliest read slot to
the next free plan, so the rule needs no modular comparison. Plans are held
modulo a window of 2^PLAN_W slots, with PLAN_W = clog2(credit_cap_max + m +
16), which is 256 slots in ``CFG_64``.

Because an output receives at most one credit per slot and holds at most
``credit_cap_max`` of them, its plan never runs more than
``credit_cap_max`` slots ahead of the earliest read slot, which the window
covers. Plans are handed out the same way whether or not the output is on
its plan, so an output that returns to the plan never has two cells planned
for one slot.

Bank allocator
--------------

For every write of a slot the allocator picks a bank by these rules.

1. No two writes of the slot share a bank, except that a bank with no
   planned read in the write slot can take a second write.
2. The bank holds no other cell planned to leave in the cell's planned slot.
3. The bank has a free row, or two for a second write.
4. Among the banks left, the emptiest wins, ranked by the free-row counts
   of the previous slot, ties to the lower bank number.

Rule 2 is kept in a reservation bitmap of one bank mask per planned slot.
A pick sets its bank in the column of its plan, and a column is cleared in
its own slot. The picks of the slot before, which are not yet in the
bitmap at lookup time, are added by comparing plans. Rule 3 uses the exact
free-row count of every bank, less the previous slot's picks whose rows
are not popped yet. Rule 4 is precomputed as a bank-over-bank precedence
matrix, so each pick is one masked AND-OR over 16 banks.

The lookups and the ranking take phase 0 of slot A + 1. The chain of lane
picks runs over the next two cycles, lanes 0 to 3 in phase 1 and lanes 4 to
7 in phase 0 of slot A + 2. The critical path is one half of that chain:
the candidate mask of a lane (reservations, banks already written, free
rows), the ranked pick through the precedence matrix, and the update of the
written-bank masks that feed the next lane, four times in series. Each step
is a 16-wide AND, a 16-input OR and a mask update, a few gate levels
deep. No ASAP7 synthesis or timing run has been made, so this path has no
measured slack.

The reservation bitmap is the size problem of this block. It holds 256
columns of 16 bits in flops, with nine read ports (eight plans and the
write slot) and eight set ports per slot. A generic Yosys ``synth`` of
``msf_om_alloc`` alone at ``CFG_64``, run by hand and not by a make target,
gives about 171,000 gates, far above the 40,000-cell budget of a leaf
block. The allocator must be restructured (for example with the
reservations held in RAM per output) before it can be laid out.

Argument
~~~~~~~~

Take a write of output d planned for slot P. Rule 2 excludes at most the
banks of the other n - 1 outputs' cells planned for P, because each output
has at most one cell per planned slot. Rule 1 excludes at most the m - 1
banks taken by the other writes of the slot. With 16 banks, n = m = 8 that
leaves at least two candidates before rule 3.

Rule 3 is where the row count matters. Let K be the candidates left by
rules 1 and 2 (at least B - (n - 1) - (m - 1) banks). A write fails only
if every bank in K is full. The buffer holds at most n x cap - 1 other
cells when a credited cell arrives, so every bank in K can be full only if
|K| x rows is at most n x cap - 1. Rows per bank of at least
(n x cap) / (B - n - m + 2) are therefore always enough, whatever the
ranking does. That is 8 rows in ``CFG_PROOF`` (16 cells, 2 candidates) and
512 rows in ``CFG_64``. The argument cannot show 64 rows sufficient at full
size. The emptiest-first ranking keeps the banks level in every test run
(the fill test puts 1,024 cells into exactly 1,024 rows), but this is not a
proof.

Proof
~~~~~

``dv/formal/om_bank`` holds a harness (``fv_om_bank``) around
``msf_om_alloc`` alone. The environment gives each output one new credit
per slot at most, never more than ``cap`` outstanding, lets any credited
cell arrive on any lane, plans it by the rule above, and reads any held
cell at any time (one read per output and per bank in a slot), so it
over-approximates the real read scheduler. A picked cell becomes readable one
slot after its pick, a read frees its row at once and its credit two slots
later, which is far shorter than the real credit loop.
The assertion is that every write gets a bank.

The harness runs on a cut of the allocator with n = m = 2, 4 banks, a cap
of 4 cells per output (8 cells in all) and a plan window of 16 slots. That
cut has the same ratio of rows to credits as ``CFG_64`` when it has 2 rows
per bank. ``make formal`` is not wired to it yet, so you run it with
``dv/formal/om_bank/run.sh <build dir>``, which runs two tasks of
``om_bank.sby`` and fails unless both give their expected result.

.. list-table:: Proof runs (``dv/formal/om_bank/run.sh``)
   :header-rows: 1

   * - Task
     - Rows per bank
     - Engine, depth
     - Result
   * - ``exact_fit``
     - 2 (8 rows for 8 cells)
     - abc bmc3, 24 cycles
     - counterexample at step 19, as expected: the last free row sits in a
       bank that another output has reserved for the same planned slot
   * - ``headroom``
     - 3 (12 rows for 8 cells)
     - abc bmc3, 26 cycles
     - no failure within 26 cycles (11 slots after reset), 35 s
   * - ``headroom_prove``
     - 3
     - abc pdr, unbounded
     - undecided after 15 minutes, not part of ``run.sh``

So a buffer that holds exactly the credited cells is not enough, and one
row of headroom per two rows was enough within the bounded depth of the
cut. The bounded run does not show that the same relative headroom is
enough at full size, and no depth beyond 26 cycles finished in 5 minutes.
At full size the counting argument above is the only proof, and it needs
512 rows per bank. The shipped ``CFG_64`` keeps 64 rows, so a write can in
principle find no bank there. The design then raises ``fatal`` and frees
the credit, and the fill test shows that a full buffer of 1,024 cells is
reached without any failure under that stimulus.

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
     - 16 x 64 rows x 643 bits
     - header code and SECDED per 64-bit word, as received
     - one write and one read, or two writes
   * - free rows
     - ``msf_ram_1r1w``
     - 16 x 64 x 11 bits
     - SECDED(11,6)
     - two pops, one push
   * - address queues
     - ``msf_ram_1r1w``
     - 8 outputs x 8 lanes x 16 x 27 bits
     - SECDED(27,21)
     - up to 8 pushes (one per lane RAM), one read

A free-row list hands out never-used rows from a counter before it reuses
returned rows, so it needs no initial fill after reset. Each bank also keeps
its free-row count in a register, moved by the same pops and pushes, so the
allocator's bank ranking and row checks start from a flop. An address queue is
spread over m lane RAMs, so that m cells of one output in one slot each go
to their own RAM. The entry behind the head is read in phase 0 of every
slot, so a pop at the end of the slot always has its successor ready. An
entry holds bank, row, class, planned slot and a flag for a cell that found
no bank.

Reads
-----

In phase 0 of each slot the read scheduler looks at the head of every
output's queue.

* An output on its plan whose head is planned for this slot is read if
  ``eg_rdy_i`` is high. If it is low, the output leaves the plan and the
  cell stays at the head.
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

A write that finds no bank is not written. Its credit is freed, its queue
entry is marked, ``ev_o.fatal`` is raised and an assertion fires in
simulation. An output whose head entry is marked leaves its plan and drops
the entry.

Verification
------------

``make unit-om`` runs ``tb_om`` at ``CFG_64`` with OM index 2 against a
model in the testbench. The model keeps a queue per output, the credit
invariant (one new credit per output and slot, at most 128 outstanding,
none while ``stop`` is high), an egress of 8 cells that raises ``rdy``
while 4 are free, and the plan rule. For every cell delivered while the
model knows the output to be on its plan it checks the exact delivery slot,
so a planned output that is backlogged must deliver one cell per slot. It
also checks order per output, exactly-once delivery, data and header
contents, the error mark, egress overflow, the ``freed`` totals, the
``stop`` flag and the event totals.

.. list-table:: Unit test phases
   :header-rows: 1

   * - Phase
     - Stimulus
   * - burst
     - eight cells for output 5 in one slot
   * - fill
     - 128 credits per output collected, every egress stalled, 1,024 cells
       sent, every output leaves the plan, the buffer is checked full, then
       released
   * - crowd
     - every egress stalled and 1,008 cells sent, one per output and slot,
       which must leave exactly one free row in every bank; then two cells
       for each of outputs 0 to 3 in one slot and two for each of outputs 4
       to 7 in the next, so that cells with different plans compete for
       banks that have room for one write only; the buffer is checked full,
       then released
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
   * - reset
     - reset asserted under 0.8 load, eight cells sent in the first cycle
       after it ends, then 200 slots of random traffic

On every idle lane the test drives random ``sop`` bits in both phases and a
random header, which the module must ignore.

The test injects bit errors only on the input links, so errors reach the
banks with the cells. It does not flip bits inside the free-row or
address-queue RAMs, so the ``fatal`` path of those memories and the
``q_mismatch`` drop are not exercised.

Measured results
----------------

All figures come from ``make unit-om``, which builds ``tb_om`` at
``CFG_64`` and runs it with the fixed seeds of the test. The testbench
file list turns C++ optimization off, because the generated model is large
and the run takes only seconds. Build and run then take about 95 seconds
on two cores.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells delivered and checked
     - 16,541
   * - of which delivered in exactly their planned slot
     - 14,339
   * - zero-load latency, first beat in to first beat out, checked on every
       cell of the burst phase
     - 12 cycles (6 slots)
   * - fill test, cells held with every egress stalled
     - 1,024, with no free row left and no write refused
   * - stalled output back on its plan after release
     - 56 slots (0.9 load, 20-slot stall)
   * - corrected, uncorrectable and header-drop events checked
     - 152, 86 and 84
