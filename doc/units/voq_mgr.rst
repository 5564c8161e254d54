VOQ buffer manager
==================

The VOQ buffer manager (``msf_voq_mgr``) stores the cells of one ingress
port. It takes cells from the receiver, admits or drops them by the dynamic
threshold, gives each admitted cell the next sequence number of its VOQ and
links it into one of 256 VOQs (``{destination[5:0], class[1:0]}``). The
ingress scheduler then asks for the head cell of a VOQ, and the manager
returns it, checked and re-encoded, exactly ``DEQ_LAT`` = 3 slots later.

The cell buffer is one single-port RAM, used for one read in phase 0 and one
write in phase 1 of every slot. The VOQ state is split into one table per
field, each a ``msf_ram_1r1w`` behind ``msf_voq_table``, so that an enqueue
and a dequeue complete in every slot. The free cells are kept as a pool of
never-used addresses (a counter) and a FIFO of freed addresses. No memory is
initialized after reset, so the port is ready in the first slot.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``port_idx_i``
     - in
     - 6
     - port number, tied to a constant; only an assertion reads it (every
       good dequeued cell has this port as its source)
   * - ``tb_i``
     - in
     - ``tb_t``
     - time base; only the phase is used, and it must alternate in every
       cycle after reset and be 0 in the first cycle (asserted), because
       the block runs its own copy of the phase from reset
   * - ``thresh_shift_i``
     - in
     - 4
     - threshold shift (register ``THRESH_SHIFT``)
   * - ``cell_i``
     - in
     - ``link_t``
     - cells from ``msf_ingress_rx``, two beats in consecutive cycles in
       either phase
   * - ``enq_o``
     - out
     - ``voq_evt_t``
     - one admitted cell and its VOQ, held for a whole slot
   * - ``deq_i``
     - in
     - ``voq_evt_t``
     - dequeue request, held for a whole slot; the head read is issued from
       the port in phase 0, and the request is sampled at the end of
       phase 0
   * - ``deq_o``
     - out
     - ``deq_rsp_t``
     - response to the request of three slots earlier
   * - ``ev_o``
     - out
     - ``in_ev_t``
     - statistics events, one count per bit and cycle

Memories
--------

.. list-table::
   :header-rows: 1

   * - Instance
     - Contents
     - Words x bits
     - Wrapper
     - Reads per slot
     - Writes per slot
   * - ``u_cell_ram``
     - header, second beat, first beat
     - 1,024 x 643
     - ``msf_ram_sp``
     - 1 (phase 0, dequeue)
     - 1 (phase 1, enqueue)
   * - ``u_len``
     - VOQ length, 11 bits
     - 256 x 16
     - ``msf_ram_1r1w``
     - 2 (phase 0 enqueue, phase 1 dequeue)
     - 2 (phase 0 enqueue, phase 1 dequeue)
   * - ``u_seq``
     - next sequence number, 16 bits
     - 256 x 22
     - ``msf_ram_1r1w``
     - 1 (phase 0)
     - 1 (phase 0)
   * - ``u_tail``
     - tail cell address
     - 256 x 15
     - ``msf_ram_1r1w``
     - 1 (phase 0)
     - 1 (phase 0)
   * - ``u_head``
     - head cell address
     - 256 x 15
     - ``msf_ram_1r1w``
     - 1 (phase 0)
     - 2 (phase 0 enqueue into an empty VOQ, phase 1 dequeue)
   * - ``u_link``
     - next cell of each stored cell
     - 1,024 x 15
     - ``msf_ram_1r1w``
     - 1 (phase 0)
     - 1 (phase 0)
   * - ``u_free``
     - FIFO of freed cell addresses
     - 1,024 x 15
     - ``msf_ram_1r1w``
     - 1 (phase 0)
     - 1 (phase 1)

Every table word carries SECDED over its field. A stored cell carries the
fabric codes: four SECDED words per beat and the header with its two routing
copies and the metadata code. The word layout of ``u_cell_ram`` is the packed
struct ``{hdr_t hdr; beat_t b1; beat_t b0}``.

The metadata code carries the sequence number read in the same cycle, so
it reaches the cell RAM from the rising edge. The two beats and the routing
copies come from falling-edge flops of the unit, which keeps hold at the
macro pins met without buffers. The wrapper passes the write data straight
through (``WDATA_FALL`` = 0), because its launch parameter covers the whole
word.

The length and sequence tables each have a 256-bit register of entries
written since reset. An entry that has not been written reads as zero, and
its RAM word is ignored. The head, tail and link words of a VOQ are only
read while its length shows that they are valid.

Slot timing
-----------

An enqueue belongs to the slot S in which the second beat of the cell
arrives. If the cell arrives in phases 0 and 1 of S, the second beat is
written from ``cell_i`` directly. If it arrives in phase 1 of S - 1 and
phase 0 of S, both beats are written from registers. Two beat registers are
therefore enough for back-to-back cells in any phase.

.. list-table:: Enqueue of the cell whose second beat arrives in slot S
   :header-rows: 1

   * - Cycle
     - Action
   * - S, phase 0
     - read length, sequence number and tail of the VOQ, and the free FIFO
       head
   * - S, phase 1
     - admission, cell written into ``u_cell_ram`` with its sequence number,
       free pool popped, event counted
   * - S + 1, phase 0
     - length + 1, sequence number + 1, tail set to the new cell, and either
       the head set (empty VOQ) or the link of the old tail set
   * - S + 1, both phases
     - ``enq_o`` asserted with the VOQ

.. list-table:: Dequeue requested in slot X
   :header-rows: 1

   * - Cycle
     - Action
   * - X, phase 0
     - read head of the VOQ from ``deq_i``, ``deq_i`` sampled
   * - X, phase 1
     - read length of the VOQ, head held in a register
   * - X + 1, phase 0
     - empty check, read the head cell from ``u_cell_ram`` and its link
   * - X + 1, phase 1
     - length - 1, head set to the link if cells remain, head address
       pushed into the free FIFO, first beat corrected, header decoded
   * - X + 2, phase 0
     - second beat corrected
   * - X + 2, phase 1
     - header re-encoded with the error mark
   * - X + 3, phase 0
     - ``deq_o`` first beat with ``sop``, header and status
   * - X + 3, phase 1
     - ``deq_o`` second beat

The head is held in a register, so the cell RAM and link addresses of
phase 0 come from a flop. The head cell and its link are read on every
request, whatever the length, so that their enables do not wait for the
empty check, and the reads of a request that finds the VOQ empty are never
used.

The beat decoder takes the first beat in phase 1 and the second in phase 0.
Its input is selected by a flop that runs one cycle ahead of ``tb_i.ph``,
because the phase net reaches hundreds of loads and would otherwise sit in
front of the decoder. The free pool counters change in phase 1 only, and
the phase is their enable rather than an input of their adders.

Order of operations and bypasses
--------------------------------

The operations take effect in the order of their length reads: the enqueue
of slot S, then the dequeue of slot S, then the enqueue of slot S + 1. A
dequeue therefore finds a cell whose second beat arrived in the same slot or
earlier. Because ``enq_o`` follows one slot later, a dequeue that the
scheduler issues in any slot after ``enq_o`` always finds the cell.

Each table returns a read one cycle after it is issued and forwards two
writes to it: the write made in the cycle the data returns, and the write
made in the cycle the read was issued (a 1R1W RAM returns the old word in
that case). Every operation writes a table no later than the cycle in which
the next operation's read on that table returns, with one exception. An
enqueue into an empty VOQ sets the head in phase 0 of the next slot, one
cycle after the head read of a dequeue in the same slot has returned, so
the head register takes that cell's address from the admission instead.
The cases that meet on one VOQ are the following.

.. list-table::
   :header-rows: 1

   * - Case
     - How it resolves
   * - enqueue into an empty VOQ and dequeue of it in the same slot
     - the dequeue's length read returns in the cycle of the enqueue's
       table update and takes the new length from the write port; the head
       register takes the new cell's address at the admission; the cell was
       written into the buffer one cycle earlier
   * - enqueue behind a single cell and dequeue of that cell in the same slot
     - the dequeue's link read is issued in the cycle of the enqueue's link
       write and takes the new link from the previous-write register
   * - dequeues of one VOQ in consecutive slots
     - the second dequeue's head read returns in the cycle in which the
       first dequeue writes the head from its link and takes it from the
       write port
   * - a cell dequeued, its address reused
     - the address enters the free FIFO in phase 1 of X + 1 and can be
       popped by the enqueue of X + 2 at the earliest, after the cell was
       read in phase 0 of X + 1; the RAM output holds until the next read

Admission
---------

A cell for VOQ v is admitted when all of these hold:

* the free count F is above zero,
* the length of v is below ``F >> THRESH_SHIFT``,
* no fatal error has been found, and
* the receiver's header decodes.

The length of v includes every operation ordered before the enqueue. The
free count F seen by the enqueue of slot S includes the cells freed by the
dequeues of slots up to S - 2, so the cell freed by the dequeue of S - 1 is
not yet free for it. A cell that fails is dropped and counted as a header
drop, a buffer-full drop (F is zero or the port is fatal) or a threshold
drop, in that order. The ingress never back-pressures.

Admitted cells get the next 16-bit sequence number of their VOQ, starting at
zero after reset. Dropped cells take no number.

Dequeue response
----------------

Every request gets a response in slot X + 3 with ``vld`` on both beats and
``sop`` and the status on the first.

.. list-table::
   :header-rows: 1

   * - Status
     - Condition
     - Cell
     - Counted as
   * - ``DEQ_OK``
     - header decodes and matches the VOQ
     - corrected data and header; ``err`` set if any data word was
       uncorrectable
     - ``ecc_uncorr`` if ``err`` was newly found
   * - ``DEQ_HDR_ERR``
     - neither routing copy decodes, the copies disagree, or the metadata
       code is uncorrectable
     - leaves the VOQ, buffer freed, contents undefined
     - ``hdr_drop``
   * - ``DEQ_MISMATCH``
     - destination or class differs from the VOQ
     - leaves the VOQ, buffer freed
     - ``q_mismatch``
   * - ``DEQ_EMPTY``
     - VOQ empty, port fatal, or an uncorrectable length or head word
     - zero header and data, nothing changes
     - none

Errors
------

A single-bit error in any table, header or data word is corrected and
counted in ``ecc_corr``, one count per word group (table entry, header or
beat). The corrections of a cycle are flagged in a register first, then
queued in a 4-bit counter in the next cycle and reported one per cycle. A table entry with a single-bit error that is read
without being rewritten is counted again on its next read.

An uncorrectable error in the length, sequence, head, tail, link or free
FIFO memory is fatal for the port. It is counted once in ``fatal``. From the
next slot on, every arriving cell is dropped as a buffer-full drop and every
dequeue returns ``DEQ_EMPTY``, until reset. The cells still stored are
stranded, because a damaged list could otherwise hand out a cell twice. A
double-bit error in cell data is passed on with ``err`` set.

Events
------

.. list-table::
   :header-rows: 1

   * - Event
     - Raised
   * - ``rx_cell``
     - phase 0 after an admission
   * - ``thr_drop``, ``full_drop``
     - phase 0 after the drop
   * - ``hdr_drop``
     - phase 0 for a receiver header that does not decode, phase 1 for a
       dequeue with ``DEQ_HDR_ERR``
   * - ``q_mismatch``, ``ecc_uncorr``
     - phase 1 of slot X + 2
   * - ``ecc_corr``
     - one cycle per correction
   * - ``fatal``
     - once

Verification
------------

``make unit-voq_mgr`` runs ``tb_voq_mgr`` with assertions on and a fixed
seed. The testbench keeps its own model of 256 FIFOs, the free count rule
above and the sequence numbers, and checks every ``enq_o`` and every
``deq_o`` beat against it, decoding the response codes with the shared
decoders. It runs these phases:

* enqueue and dequeue of one VOQ in the same slot with 0, 1 and 2 cells
  already stored, in both arrival phases, then dequeues past empty; one VOQ
  streamed at one cell per slot with a dequeue in every slot; a backlog
  dequeued back to back while cells keep arriving,
* random traffic over 24 and then 64 destinations and all classes,
* hot VOQs at threshold shifts 0 to 4, each with threshold drops,
* the buffer filled to 1,024 cells with buffer-full drops, then drained,
* stored cells corrupted through the RAM wrapper's ``mem`` array between
  enqueue and dequeue: both routing copies broken, a clean header for
  another destination, single-bit errors in each beat and the header, and a
  double-bit error in a data word; corrections are counted exactly,
* single-bit errors in the length, sequence, head and tail entries of busy
  VOQs, in the links of stored cells and in every free FIFO word, followed
  by traffic; here corrections are only checked to be at least one per
  damaged VOQ,
* a double-bit error in a length word, found by a dequeue, after which
  every cell is dropped and every dequeue returns ``DEQ_EMPTY``.

At the end of each phase the testbench compares every event count with the
model. Double-bit errors in the sequence, head, tail, link and free memories
are not injected. The link rules on ``cell_i`` and on the response
``deq_o`` (a first beat is always followed by its second beat in the next
cycle) are asserted by ``msf_link_check``.

The slot driver of the testbench is one ``always`` block that the test
phases hand one slot at a time, because Verilator copies a task into each
of its callers, which doubles the build time.
