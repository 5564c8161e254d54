Clos core
=========

``msf_clos_core`` holds the time base of the fabric and the three
bufferless stages: the IM and CIM crossbars in front of the VOMQ banks, the
COM crossbar behind them, and the request and credit lanes of the plane. It
has no arbitration. Every connection is a permutation chosen by the slot
number, so the core only steers and registers.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``tb_o``
     - out
     - time base (real slot and phase), driven from flops
   * - ``launch_i[P]``
     - in
     - launch bus of every port, indexed i n + s
   * - ``cp_in_o[CP]``
     - out
     - cell into central point (r,p), indexed r k + p
   * - ``cp_out_i[CP]``
     - in
     - cell out of central point (r,p), indexed r k + p
   * - ``om_in_o[k][m]``
     - out
     - cell into OM j from COM r, indexed [j][r]
   * - ``req_i[P]``
     - in
     - request lane word of every port in every cycle (``req_word_t``)
   * - ``om_req_o[k][n]``
     - out
     - request lane words at OM j, indexed [j][lane], lane = CIM r
   * - ``om_crd_i[k][n]``
     - in
     - credit lane word of OM j for port s of IM (j - slot) mod k, indexed
       [j][s] (``crd_word_t``)
   * - ``crd_o[P]``
     - out
     - credit lane word at every port, indexed i n + s

The lane types are the type parameters ``req_word_t`` and ``crd_word_t``,
by default the plane words of ``msf_pkg``. The core carries them whole in
every cycle and reads no field of them, so it also carries a message type
held for both cycles of a slot, as the unit test does.

Time base
---------

The slot counter is ``SLOT_W_MAX`` (10) bits wide and the phase toggles
every cycle. Both reset to zero, so the first cycle after reset is phase 0
of slot 0. ``tb_o`` comes straight from the counter flops and is the real
slot of every unit. It feeds the root of the time base tree, and the
counter also feeds the select lookups below. No other register of the
fabric counts slots, so a register of the time base that leaves reset late
follows the counter again a few cycles later.

Schedule tables
---------------

The core never computes the schedule itself. At elaboration it calls
``im_to_cim``, ``cim_to_out`` and ``com_to_om`` from ``msf_pkg`` for every
slot of the k m slot period and every input, and inverts the results into
select tables. The IM rotation depends on the IM number, so the IM table
holds one permutation per IM and slot. At run time a table is indexed with the low bits of the slot
counter, which is slot mod k m. A change of those functions therefore
changes every crossbar and lane. The functions must be periodic in k m
slots, and k m must be a power of two that divides 1,024. An elaboration
check stops the build otherwise, and also when n, k and m differ.

Cell path
---------

Every stage of every module is one instance of ``msf_clos_xbar``, a k x k
crossbar whose outputs are each a k:1 multiplexer followed by a register,
with a reset valid bit per output. Its payload is cut into
``msf_clos_xbar_slice`` blocks of at most 96 bits (three of 90 bits and
one of 87 for a cell link), so that the layout repeats one small block.
The core holds three crossbars per module index for the cells (IM, CIM and
COM) and five for the lanes. Every crossbar and every slice of a crossbar
holds its own registered select, so the data path of a stage is one
multiplexer. The selects reach the crossbars through the pipeline described
under "Select distribution" below. The COM
input register has no select and is a plain register row
(``msf_clos_lane_dly``). A crossbar with the identity select would not
reduce to flops in synthesis, because the constant does not cross the kept
boundary of the leaf.

Every cell and lane output of the core is driven straight from a leaf
register, and the core's own level holds only the time base and the wiring
between stages.

.. list-table:: Cell timing
   :header-rows: 1

   * - Stage
     - Input
     - Select for
     - Output
   * - IM(i)
     - ``launch_i`` in real slot T
     - slot T
     - IM register, one cycle later
   * - CIM(r)
     - IM register
     - slot T (the slot of the beat's IM cycle)
     - ``cp_in_o`` in real slot T + ``VOMQ_IN_OFS``, first beat in phase 0
   * - COM input
     - ``cp_out_i`` in real slot S + ``VOMQ_OUT_OFS``
     - none
     - COM input register, one cycle later
   * - COM(r)
     - COM input register
     - service slot S
     - ``om_in_o`` in real slot S + ``OM_IN_OFS``, first beat in phase 0

IM(i) connects port (i,s) to CIM im_to_cim(i, s, T), CIM(r) connects input i
to output cim_to_out(i, T), and COM(r) connects input p to OM
com_to_om(p, S). Both beats of a cell take the same path, because the select
of a stage changes only between the two beats of different cells. The
offsets in ``msf_pkg`` must satisfy ``VOMQ_IN_OFS`` = 1,
``OM_IN_OFS`` = ``VOMQ_OUT_OFS`` + 1 and ``LANE_LAT`` = 2, which is what the
registers give. The core checks this at elaboration.

The valid bit of every cell register is reset, and so is the whole word of
the COM input register. The header and beats of the crossbar registers are
not, so a consumer must qualify ``sop`` and the payload with ``vld``.

Request and credit lanes
------------------------

A lane carries one word per cycle. A request word driven in phase ph of
real slot X arrives in phase ph of real slot X + ``LANE_LAT`` (2). Each
request stage is two registers, a crossbar register followed by a delay
register in its own ``msf_clos_lane_dly`` instance, so a stage adds exactly
one slot and a word keeps its phase. Both registers are needed because four
words of a lane are in flight at once. The credit scheduler drives each
credit word from a register one cycle into its slot (word 0 in phase 1,
word 1 in phase 0 of the next slot). The credit direction is three
crossbar registers with no delay register: the lane register, a crossbar
per OM that puts each word on its lane, then the CIM and the IM crossbar
registers. A credit word therefore reaches its port in the phase it was
built for, two slots after its meeting slot, as a request word does. The
credit lane and IM selects change between phase 0 and phase 1, and the
credit CIM select at the slot boundary, trailing the slot's selects by one,
two and three cycles. Every lane register is reset, because the far end
reads the word in every cycle.

.. list-table:: Lane timing, word of phase ph
   :header-rows: 1

   * - Direction
     - Driven in real slot X
     - Stage 1, out in slot X + 1
     - Stage 2, out in slot X + 2
   * - Request
     - ``req_i[i n + s]``
     - IM(i) output r = im_to_cim(i, s, X)
     - CIM(r) output j = cim_to_out(i, X), on ``om_req_o[j][r]``
   * - Credit
     - ``om_crd_i[j][s]``
     - CIM(r) input j, on lane r = im_to_cim(i, s, X) with
       i = (j - X) mod k, to CIM output i
     - IM(i) output, on ``crd_o[i n + s]``

A request word therefore reaches OM (i + X) mod k, and OM j receives the
words of all ports of IM (j - X) mod k in the same cycle. The COM passes
the lanes straight through, so the lane number at the OM is the CIM the
word crossed. A credit word that OM j drives for port s of IM (j - X) mod k
arrives at that port. The first stage of each direction uses the selects of
the current slot and the second stage those of the slot before, each loaded
at the slot boundary and held for both cycles.

Select distribution
-------------------

Every select is a fixed function of the slot counter, so it is looked up
three cycles early and passed down three registers to the multiplexers.
With c = 2 slot + ph, the cycle number within the k m slot period, a
crossbar holds in cycle c the permutation of table row
floor((c - D) / 2) mod k m, where D is the delay of its stage in the table
below. A row lasts two cycles, so a lane select holds for both cycles of a
slot although every select register loads in every cycle.

.. list-table:: Select pipeline in cycle c
   :header-rows: 1

   * - Register
     - Module
     - Holds
     - Drives
   * - ``count_q``
     - ``msf_clos_sel_lookup``
     - cycle c + 3 - D of the period
     - the lookup's own table, and in the first lookup of a group the
       ``count_i`` of the others
   * - ``sel_q``
     - ``msf_clos_sel_lookup``
     - select of cycle c + 2
     - ``sel_ahead_i`` of the crossbars it feeds
   * - ``sel_next_q``
     - ``msf_clos_xbar``
     - select of cycle c + 1
     - the crossbar's select and the select of each of its slices
   * - ``sel_q``
     - ``msf_clos_xbar``, ``msf_clos_xbar_slice``
     - select of cycle c
     - the multiplexers of the valid bits and of the slice

.. list-table:: Lookups
   :header-rows: 1

   * - Lookup
     - Copies
     - Table
     - D
     - Count from
     - Feeds
   * - ``u_im_sel``
     - one per IM
     - inverse IM permutation of IM(i)
     - 0
     - slot counter for IM 0, ``u_im_sel`` of IM 0 for the others
     - IM(i) cell crossbar and request IM crossbar
   * - ``u_cim_sel``
     - 1
     - inverse CIM permutation
     - 1
     - slot counter
     - every CIM cell crossbar
   * - ``u_com_sel``
     - 1
     - inverse COM permutation
     - 1 + 2 ``VOMQ_OUT_OFS`` (7)
     - ``u_cim_sel``
     - every COM crossbar
   * - ``u_req_cim_sel``
     - 1
     - inverse CIM permutation
     - 2
     - ``u_cim_sel``
     - every request CIM crossbar
   * - ``u_crd_lane_sel``
     - one per OM
     - credit lane select of OM(j)
     - 1
     - slot counter for OM 0, ``u_crd_lane_sel`` of OM 0 for the others
     - the credit lane register of OM(j)
   * - ``u_crd_cim_sel``
     - 1
     - CIM permutation
     - 2
     - ``u_cim_sel``
     - every credit CIM crossbar
   * - ``u_crd_im_sel``
     - one per IM
     - IM permutation of IM(i)
     - 3
     - slot counter for IM 0, ``u_crd_im_sel`` of IM 0 for the others
     - the credit IM crossbar of IM(i)

No lookup counts on its own. In every cycle ``count_q`` loads the count on
``count_i`` plus a constant (parameters ``START``, the count in the first
cycle after reset, and ``SOURCE_START``, the count on ``count_i`` in that
cycle). The slot counter therefore drives four lookups and the tree root,
and the count of the first lookup of a group drives its own table and at
most k - 1 other lookups. Every crossbar stages its select in its own
register, so no flop of the core drives more than k crossbar inputs.
Synthesis merges equal flops of one module, so the copies stay in separate
instances, which the synthesis script keeps as leaves. Each register
resets to the value that it holds in the first cycle after reset.

A crossbar select passes at most five registers after the slot counter
(two counts, the lookup's select and the crossbar's two select registers).
A register that leaves reset s cycles after the counter holds its reset
value for s cycles too many and then loads the right value, so every
select follows its table from cycle s + 5 after reset on (the first cycle
after reset is cycle 0). A register that takes a wrong value in cycle c is
right again in cycle c + 1, and every select from cycle c + 5 on. The CIM and COM cell crossbars hold ``CIM_INV[0]`` and
``COM_INV[-VOMQ_OUT_OFS]`` in that first cycle, which is not the row that
the rule above gives. Their inputs are the reset IM and COM input
registers, so no valid cell is steered by it.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_im_perm``, ``a_cim_perm``, ``a_com_perm``, ``a_lane_perm``
     - every stage select, cell and lane, is a permutation in every cycle
   * - ``a_im_beats``, ``a_cim_beats``, ``a_com_beats``
     - the select does not change between the two beats of a cell
   * - ``a_lane_beats``
     - the request lane selects and the credit CIM select do not change
       between the two cycles of a slot
   * - ``a_lane_dly_slot``, ``a_lane_dly_beats``
     - the credit CIM select is the CIM select of the slot before, and the
       credit lane and IM selects do not change from phase 1 into phase 0
       of the next slot
   * - ``a_crd_lane_match``
     - the credit lane select of OM 0 equals the IM permutation of
       IM (0 - X) mod k
   * - ``a_sel_copies``
     - every crossbar holds the same copy of the CIM, COM and shared lane
       selects
   * - ``a_sel_ahead``
     - every lookup output equals its table row for cycle c + 2
   * - ``a_sel_held``
     - every crossbar select equals its table row for cycle c, and the
       reset value in the first cycle after reset
   * - ``a_visit_once``, ``a_visit_all``
     - every input port reaches every central point exactly once in each
       k m slot period

The proof of the core (``make formal-clos_perm``) reads the RTL with
``SYNTHESIS`` defined, so it sees none of the assertions above. It gets
``a_sel_ahead`` and ``a_sel_held`` as the one-expression assertions
``f_sel_ahead`` and ``f_sel_held``, under ``FORMAL``. Without them the
induction step can start from lookup counts out of step with the time base.

Size
----

The cell stages hold four registers of P link words (357 bits each) at the
IM, CIM, COM input and COM output, about 91,000 flops at 64 ports. This is
the cost of registering every crossbar stage at 480 MHz. One cell crossbar
instance holds k link words (2,856 flops at k = 8), so the core can be laid
out as a set of small blocks. The lanes hold four registers of P words in
each direction (two per stage), 49,152 flops at 64 ports with the 96-bit
plane words. The select distribution adds 28 lookups of 7 count bits and 24
select bits and one staging register of 24 bits in each of the 64
crossbars at 64 ports. The synthesis figures of the core and its leaves are in
:doc:`../timing`.

Verification
------------

``make unit-clos_core`` runs ``tb_clos_core``, which drives the 64-port,
16-port and proof builds side by side for 3,000 slots each, past the wrap of
the slot counter. The testbench writes out the schedule from the slot
schedule table with its own arithmetic, tags every beat with its slot,
source and phase, drives random valid bits on the launch buses and bank
outputs, and checks every output beat of every slot against that model. It
does the same for every request and credit lane, and it checks the time
base. Beside the core with the message types it drives a second core with
``req_word_t`` and ``crd_word_t`` lanes, with a different word in every
cycle that carries the slot, the phase, the sender and a random tag, and
checks every word at the far end in the same phase two slots later. In the
64-port build ``make unit-clos_core`` checks 689,900 cell beats, 383,552
lane slots of the message core and 383,552 lane words of the word core.
Beside each build a time base tree with its leaves is wired as in
``msf_fabric_cell``, and the testbench compares every leaf with the slot
counter in every cycle.

The testbench then runs each build again for 1,200 slots with faults
injected through ``force`` and hierarchical writes, with no switch in the
RTL.

.. list-table:: Fault cases
   :header-rows: 1

   * - Build
     - Lookup released late
     - Tree released late
     - Lookup count upset in cycle 1,401
   * - 64 ports
     - ``g_module[1].u_im_sel``, one cycle
     - one cycle
     - ``u_cim_sel``
   * - 16 ports
     - ``u_cim_sel``, two cycles
     - one cycle
     - ``g_module[0].u_im_sel``
   * - Proof
     - ``g_lane[1].u_crd_im_sel``, two cycles
     - two cycles
     - ``u_com_sel``

The tree root takes an upset in the same cycle. From the bound on (cycle
s + 5 after reset, with s the larger of the two delays, and the fifth cycle
after the upset), the testbench requires in every cycle that the core's
comparison of every lookup and crossbar select with its table holds and
that every leaf equals the counter, and it checks every cell, lane message
and lane word whose slot uses no select before the bound. It also requires
that the late release and the upset each made some select and some leaf
differ inside the bound, so a fault that was not injected fails the test.
In the proof build a one-cycle delay of that lookup changes no select,
because the rows that it would repeat are equal there, so the proof case
delays it by two cycles.

The ``$assertoff`` task of Verilator switches off every assertion of the
simulation, so the fault cases run after the other builds. The core's
assertions are off from the release until the first frame of k m slots
that starts after the bound, and again around the upset, because the visit
assertions count the central points of a whole frame.

The select lookup three cycles ahead changes no cell at the ports. With
seed 1 and ``+dump=FILE``, the 16-port dumps of ``harness-random`` (21,820
cells), ``harness-all-pairs`` (2,048 cells) and the uniform throughput
pattern over 4,000 slots (94,028 cells) are byte-identical to those of the
same fabric with the selects computed in their own cycle. This comparison
is not a make target.
