Registers and statistics
========================

``msf_regs`` is the APB4 slave of the fabric. It holds the configuration
registers, the interrupt registers and the error log, and it forwards
statistics reads to ``msf_stats``, which keeps the statistics counters in
one RAM. The register map, reset values, field layout and event numbers are
those of the interface chapter (sections "Registers" and "Statistics"), and
``sw/msf_regs.h`` gives them to software.

Ports
-----

.. list-table:: msf_regs
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``psel_i`` ... ``pslverr_o``
     - APB4
     - slave port; ``pprot_i`` is ignored
   * - ``irq_o``
     - out
     - high while any bit of ``INT_STATUS`` and ``INT_ENABLE`` is set in both
   * - ``cfg_o``
     - out
     - ``cfg_regs_t`` to the units, registered
   * - ``share_o``
     - out
     - ``CREDIT_SHARE`` to the credit schedulers, registered like ``cfg_o``
   * - ``stat_rd_o``, ``stat_addr_o``
     - out
     - one-cycle read request and counter number index x 32 + event
   * - ``stat_vld_i``, ``stat_data_i``
     - in
     - read answer
   * - ``in_ev_i``, ``eg_ev_i``, ``cp_ev_i``, ``om_ev_i``
     - in
     - event arrays, also wired to ``msf_stats``

``msf_stats`` has the same event inputs and the read port ``rd_i``,
``rd_addr_i``, ``rd_vld_o``, ``rd_data_o``.

Event inputs
------------

Both blocks count an event input in every cycle in which it is set. A unit
must therefore show each event for exactly one cycle per occurrence. An OM
count field adds its value in each cycle. An event held for both cycles of
a slot is counted twice.

APB timing
----------

An access completes with ``pready_o`` in the second cycle of its access
phase, one wait state, except a statistics read, which completes in the
sixth cycle, five wait states. ``pready_o`` is a register and is low while
``rst_ni`` is low. An access whose access phase is already present when
reset ends, or starts in the first cycle after it, is decoded in the next
cycle and completes normally. A write takes effect at the end of the first
access-phase cycle.

.. list-table:: Responses
   :header-rows: 1

   * - Access
     - Result
   * - read of a mapped register
     - value, reserved bits zero; ``INT_TEST`` and ``ERR_CLEAR`` read zero
   * - read of 0x1000 to 0x2FFC
     - counter value; indices that do not exist in the build read zero
   * - write of a RW, RW1C or WO register
     - byte strobes select the bytes written
   * - write of ``CREDIT_CAP`` whose field [7:0], after the byte strobes,
       is 0 or above 128 (bits [31:8] are ignored, so 0x180 is taken as 128)
     - ``pslverr_o``, register unchanged
   * - write of ``ID``, ``VERSION``, ``BUILD``, ``ERR_FIRST``, ``ERR_COUNT``
       or a statistics address
     - ``pslverr_o``, nothing changes
   * - any other address, or an address with bits [1:0] not zero
     - ``pslverr_o``, nothing changes

Configuration outputs
---------------------

``cfg_o`` is registered from the registers one cycle after a write, so a new
value reaches the units within two cycles of the access. Three fields are
substituted on the way, so that no unit has to repeat the rule.

.. list-table::
   :header-rows: 1

   * - Field
     - Driven as
   * - ``idle_limit``
     - the smaller of ``IDLE_LIMIT`` and ``CREDIT_CAP`` / 2
   * - ``resync_interval``
     - 1 when ``RESYNC_INTERVAL`` is 0
   * - ``alloc_weight``, ``credit_weight``
     - 1 for a class whose weight is 0
   * - ``port_en_in``, ``port_en_out``
     - register bits; bits of ports P and above reset to zero and cannot be
       set

Interrupts and error log
------------------------

The event inputs are registered once, and the status bit is set from that
register, which gives the timing of the interface chapter (section
Registers, table Interrupt registers). When a write-one-to-clear of
``INT_STATUS`` and a hardware set of the same bit meet in one cycle, the
bit is cleared and set again in the next cycle.

The error log takes a four-stage pipeline, so an error is in ``ERR_COUNT``
and ``ERR_FIRST`` four cycles after it is on the input.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - register the 15 error events of every index, and the sum of each OM's
       error counts
   * - 2
     - per event, any index set and the lowest index set; per group of eight
       indices, the number of errors
   * - 3
     - total errors of the cycle; lowest event number with an error and its
       lowest index
   * - 4
     - ``ERR_COUNT`` adds the total and saturates at 0xFFFFFFFF;
       ``ERR_FIRST`` takes the pick if it is not yet valid

An OM event field counts as its value in ``ERR_COUNT``. When ``ERR_CLEAR``
meets the fourth stage of an error in one cycle, the clear wins and that
cycle's errors are counted, and captured if first, in the next cycle.

Statistics counters
-------------------

``msf_stats`` keeps every counter as 32 bits in one ``msf_ram_1r1w`` of P
rows (64 in ``CFG_64``). Row i holds the 32 counters of index i, one per
event number, in a 1,024-bit word. Columns of events that do not exist, and
rows beyond the index range of an event (an OM event above k), stay zero.

Events first go into small accumulators in flops, one per counter that
exists: 7 bits for one-bit events and 11 bits for the OM count fields. The
accumulators sit in ``msf_stats_acc`` blocks of 16 rows each (four in
``CFG_64``), so that each block is a leaf of its own in layout. A drain
visits one row per cycle in turn. In the cycle it reads row i, it takes the
row's accumulators and restarts them from that cycle's events, so no event
is lost. In the next cycle it writes the RAM word plus the taken values
back. A row is therefore drained at least every P cycles, plus one cycle
for every statistics read in between. The accumulators cannot wrap while
reads are at least four cycles apart (``a_read_spacing``), and
``msf_regs`` issues at most one read every seven cycles. Every accumulator
also carries an assertion that it never wraps.

A read of counter (i, e) takes row i out of turn in its first cycle, in
place of the drain, which pauses for that cycle. The value returned is
column e of the word written back in the next cycle, so no accumulator has
a read port of its own. It counts every event up to the cycle before the
read reaches the block. Events in later cycles are not included, which the
interface allows.

When the same row is taken in two consecutive cycles (a read just before or
just after the drain reaches its row), the second RAM read returns the word
as it was before the first write-back. The block keeps the amounts of the
last write-back and adds them once more to the second one, so nothing is
lost.

.. list-table:: Read pipeline
   :header-rows: 1

   * - Cycle
     - Work
   * - 0 (``rd_i``)
     - RAM read of row i; take the accumulators of row i
   * - 1
     - write back the RAM word plus the taken amounts; keep column e of the
       RAM word, or zero if row i has not been written since reset, and
       column e of the amounts
   * - 2
     - add the two parts
   * - 3
     - ``rd_vld_o`` with ``rd_data_o``

After reset a valid bit per row is clear, and a row whose bit is clear
reads as zero in the drain and in a read. The first pass of the drain, P
cycles long, therefore clears the RAM, and reads during that pass return
exact values without waiting.

Counters wrap at 2^32. The wrap itself is not reached in any test.

Register header
---------------

``sw/msf_regs.h`` defines every register offset, the field masks and
limits, the interrupt bits, the ``ERR_FIRST`` field accessors, the event
numbers and ``MSF_STAT(index, event)``, which returns the byte offset of a
counter.

Verification
------------

``make unit-regs`` runs ``tb_regs`` on ``CFG_64`` with ``msf_regs`` and
``msf_stats`` connected as in the fabric top. The testbench keeps its own
table of the register map and an event counter model, and checks:

* an access held across the end of reset, with ``pready_o`` low in reset,
  and an access that starts in the first cycle after reset;
* the reset value of every register and every ``cfg_o`` field;
* 400 random writes with random byte strobes, each read back, and ``cfg_o``
  against the model;
* the ``CREDIT_CAP`` limits, read-only writes and unmapped and misaligned
  addresses, each with ``pslverr_o`` and no change;
* ``INT_TEST``, ``INT_ENABLE``, ``irq_o`` and write-one-to-clear with and
  without the strobe of the bit;
* every event number at a random index: its interrupt bit, and for error
  events ``ERR_FIRST`` and ``ERR_COUNT``;
* 40 rounds of 2 to 12 simultaneous errors, with the lowest event, then
  lowest index, captured and the total counted;
* a clear of ``INT_STATUS`` and of ``ERR_CLEAR`` in the same cycle as an
  event, with the event present afterwards;
* 6,000 cycles of random events on every index, including cycles with every
  event of every index set and OM counts of 8, with 600 counter reads during
  the traffic, each between the model's counts at its start and end, and
  then a read of all 2,048 counters, each exact;
* reads during the clearing pass after a second reset.

The wait states of every access are checked: one for registers, at most
eight for statistics (five measured).
