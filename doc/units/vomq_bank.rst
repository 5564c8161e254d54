VOMQ bank
=========

``msf_vomq_bank`` is the buffer of one central point (r,p). It holds the k
VOMQs of that point, one per destination OM, serves each in its scheduled
slot and stores the slot's arrival. One instance sits behind every CIM
output, and the constant input ``com_in_idx_i`` gives its position p.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``com_in_idx_i``
     - in
     - position p of the bank's COM input, constant
   * - ``tb_i``
     - in
     - time base
   * - ``in_i``
     - in
     - cell from CIM(r), launch slot T in real slot T + ``VOMQ_IN_OFS``
   * - ``out_o``
     - out
     - cell to COM(r), service slot S in real slot S + ``VOMQ_OUT_OFS``
   * - ``occ_o[k]``
     - out
     - occupancy of each VOMQ after the service and arrival of ``occ_slot_o``
   * - ``occ_slot_o``
     - out
     - logical slot that ``occ_o`` describes
   * - ``ev_o``
     - out
     - ``cp_ev_t`` events, each a one-cycle pulse

Memory
------

The cells live in one ``msf_ram_sp`` of k x ``vomq_depth`` words (256 in
``CFG_64``). VOMQ j owns the fixed circular region of addresses
j x ``vomq_depth`` to (j + 1) x ``vomq_depth`` - 1, addressed by its head
and tail pointers. A word is one whole cell:

.. list-table:: RAM word (643 bits, most significant first)
   :header-rows: 1

   * - Field
     - Bits
     - Code
   * - header ``hdr_t``
     - 67
     - both routing copies and the metadata, each under its own SECDED
   * - first beat ``beat_t``
     - 288
     - four SECDED(72,64) words
   * - second beat ``beat_t``
     - 288
     - four SECDED(72,64) words

The RAM is read in phase 0 and written in phase 1 of every slot, so it sees
one access per cycle. Head and tail pointers (5 bits each) and counts
(6 bits) per VOMQ are flops.

Slot timing
-----------

Real slot X handles logical slot S = X - ``VOMQ_IN_OFS``. The served VOMQ is
j = com_to_om(p, S), computed each slot as (p - S) mod k from the low bits
of S.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Service
     - Arrival
   * - X, phase 0
     - read the head of VOMQ j if it is not empty
     - check the header of the first beat, register it and the beat
   * - X, phase 1
     - read data available
     - write the cell to the tail of VOMQ dst / n
   * - end of X
     - head advances, count falls
     - tail advances, count rises; ``occ_o`` and ``occ_slot_o`` = S
   * - X + 1, phase 0
     - check header and both beats from the held read data
     -
   * - X + 1, phase 1
     - fix and re-encode the header
     -
   * - X + 2, phase 0 and 1
     - first beat with ``sop`` and header, then second beat, on ``out_o``
     -

The out slot X + 2 equals S + ``VOMQ_OUT_OFS``. Because the service of a
slot is counted before its arrival, a VOMQ that is full at the start of its
own service slot can take that slot's cell. Every VOMQ that is not empty is
served in its slot, so a cell that meets q cells in its VOMQ leaves exactly
k q slots after it would have left an empty one. Voids and dropped cells
occupy their entries and service slots like any other cell.

The bank never drops an arrival. An arrival into a full VOMQ is a fault of
the allocator and fires ``a_no_overflow``. In synthesis such a cell is not
written, and the counts stay in range.

Header and data checks
----------------------

The bank decodes the header with ``msf_hdr_dec`` at enqueue and again at
dequeue, and re-encodes it with ``msf_hdr_enc``, so single errors never pile
up in the RAM. Both beats are checked with ``msf_beat_dec`` at dequeue and
leave corrected and re-encoded.

.. list-table::
   :header-rows: 1

   * - Finding
     - Action
     - Events
   * - single error in any header code, or one routing copy uncorrectable
       and the other good
     - correct, rebuild both copies
     - ``ecc_corr``
   * - metadata uncorrectable, routing good
     - set ``drp``; the cell keeps its place and its credit returns at the OM
     - ``hdr_drop``
   * - no routing copy usable
     - make a dropped cell (``drp`` set, ``vd`` clear) from copy A's raw fields
     - ``hdr_drop`` and ``ecc_uncorr``
   * - dequeued destination OM differs from the served VOMQ
     - set ``drp``
     - ``hdr_drop``
   * - single error in a data word (cells with data only)
     - correct
     - ``ecc_corr``
   * - uncorrectable data word (cells with data only)
     - set ``err`` in the metadata; the bad word passes unchanged
     - ``ecc_uncorr``

When no routing copy can be used at enqueue, the cell goes to the VOMQ given
by copy A's raw destination bits. The bank has no better source for the
destination, and keeping the cell means the bank never loses an entry the
allocator counted. When it happens at dequeue, the bank knows the VOMQ, so
the destination becomes {served OM, copy A's port bits}. Either case needs
at least two bit errors in each routing copy.

Data checks are skipped for voids and dropped cells, because they carry no
data. Enqueue events are pulsed in the phase-1 cycle and dequeue events in
the phase-0 cycle, so the two checks of one slot are counted separately.

Occupancy and the cross-check
-----------------------------

``occ_o`` and ``occ_slot_o`` change together at the end of every slot. After
reset ``occ_slot_o`` reads slot 1,022 and every count is zero.

``msf_occ_check`` (``rtl/top``) compares these counts with the slot
allocator's. It keeps the allocator's ``occ_o`` in a ring of 16 entries
tagged with ``occ_slot_o``, which covers the ``ALLOC_AHEAD`` +
``VOMQ_IN_OFS`` slots between the two reports with margin. Whenever a bank
reports a slot found in the ring, every VOMQ count of the bank must equal
the allocator's count of VOMQ(r,p,j). The allocator's ``occ_o`` is read as
[r][p][j]. Slot tags are compared on ``CFG.slot_w`` bits, the width the
allocator uses. After 64 cycles out of reset every bank slot must be found
in the ring (``a_alloc_reported``), so a drift in the allocator's timing
fails loudly instead of turning the check off. The module is simulation
only; its body sits inside ``ifndef SYNTHESIS``.

Verification
------------

``make unit-vomq_bank`` runs ``tb_vomq_bank``, which tests three banks side
by side: ``CFG_64`` with p = 5, ``CFG_16`` with p = 2 and ``CFG_PROOF`` with
p = 1. Each runs 16,000 slots in five phases: full load aimed at one OM, 95 % uniform, full
load at another OM, 30 % and empty. A FIFO model per VOMQ, with the service
rule written out from the slot schedule table, predicts every output cell
and its slot and every occupancy report. Arrivals never exceed the depth
limit, and thousands of them (about 4,000 in ``CFG_64``) are steered away
from a full VOMQ, so the queues sit at their depth for long stretches. The testbench also sends
voids, dropped cells and cells with ``err`` set.

Errors are injected in two places. About 6 % of arrivals carry a corrupted
header (single bit, double in the metadata, double in copy A, double in both
copies). In about 4 % of slots the testbench flips bits of a stored cell in
the RAM's ``mem`` array (single and double data errors and the same header
cases). Every output header must be a clean codeword with the expected
routing fields, data must come out corrected, and the totals of
``ecc_corr``, ``ecc_uncorr`` and ``hdr_drop`` must equal the model's. The
test fails if any injection kind was never used or no VOMQ ever filled.

``msf_occ_check`` has no unit test of its own. It runs in the fabric-level
tests where the allocator is present.
