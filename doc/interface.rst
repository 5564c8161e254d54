Interface
=========

This chapter specifies what you see at the ports and registers of the cell
build, ``msf_fabric_cell``. It is written so that you can verify the fabric
from it alone. P is the number of ports (64 in ``CFG_64``, 16 in ``CFG_16``,
4 in ``CFG_PROOF``), and a slot is two clock cycles.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - core clock, 480 MHz target; APB4 runs on it too
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset, synchronized inside
   * - ``s_axis_tvalid_i``
     - in
     - P
     - ingress AXI4-Stream valid, one bit per port
   * - ``s_axis_tready_o``
     - out
     - P
     - ingress ready
   * - ``s_axis_tdata_i``
     - in
     - P x 256
     - ingress data
   * - ``s_axis_tuser_i``
     - in
     - P x 16
     - ingress destination and class, see below
   * - ``s_axis_tlast_i``
     - in
     - P
     - ingress last beat of a cell
   * - ``m_axis_tvalid_o``
     - out
     - P
     - egress valid
   * - ``m_axis_tready_i``
     - in
     - P
     - egress ready (backpressure)
   * - ``m_axis_tdata_o``
     - out
     - P x 256
     - egress data
   * - ``m_axis_tuser_o``
     - out
     - P x 16
     - egress source, class and marks, see below
   * - ``m_axis_tlast_o``
     - out
     - P
     - egress last beat of a cell
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes, protection (ignored)
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB4 read data, ready, error
   * - ``irq_o``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set

Port p of a packed array is bits ``[p]`` (or ``[p][255:0]`` for data). Global
port p belongs to module p / n, position p mod n.

Cells
-----

A cell is 64 bytes, sent as exactly two beats of 256 bits, the first beat
carrying bytes 0 to 31 in ``tdata[255:0]``. There is no ``tkeep``. The second
beat has ``tlast`` set.

.. list-table:: Ingress tuser (sampled on the first beat)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - destination
     - output port, valid below P
   * - 10:8
     - class
     - 0 to 3 valid, 4 to 7 invalid
   * - 15:11
     - reserved
     - ignored

.. list-table:: Egress tuser (the same on both beats)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 5:0
     - source
     - ingress port of the cell
   * - 7:6
     - class
     - class of the cell
   * - 8
     - error
     - the data had an uncorrectable error somewhere on its path
   * - 9
     - gap
     - one or more cells of this (source, class) were lost before this one
   * - 15:10
     - reserved
     - zero

The ingress accepts a beat whenever ``tvalid`` and ``tready`` are high.
``tready`` is low only while the fabric is in reset, while ``CTRL.ENABLE``
is clear, or while the port's bit in ``PORT_EN_IN`` is clear. It is never
low for congestion. A cell that cannot be stored is dropped and counted.

A cell is dropped at the receiver, and counted, when its destination is P or
above or is disabled in ``PORT_EN_OUT`` (bad destination), when its class is
4 to 7 (bad class), or when ``tlast`` is not exactly on its second beat
(malformed). After a malformed cell the receiver discards beats up to and
including the next beat with ``tlast`` set, and then expects a new cell. A
first beat with ``tlast`` set is a malformed one-beat cell.

Every dropped cell is counted once. A malformed cell counts as malformed
only. A well-formed cell with both a bad destination and a bad class counts
as a bad destination. A cell refused while no buffer cell is free counts as
buffer-full, and otherwise as a threshold drop. A dequeued cell counted as a
queue mismatch is not also counted as a header drop.

An accepted cell is delivered exactly once on the egress port of its
destination, or counted in one drop counter. Cells of one (source,
destination, class) leave in the order they arrived. Cells of different
sources, or of different classes, have no order between them.

The egress drives a cell as two beats with ``tlast`` on the second and holds
each beat until ``tready`` is high. It may insert idle cycles between cells
and between the beats of a cell.

An egress port may hold ``m_axis_tready_i`` low for any time. An output
whose port takes fewer cells than are offered to it is given credits only as
fast as its port drains, so the rest of its traffic waits at the ingress
ports, and a slow or stalled port does not slow the other outputs. Cells that a slow
port cannot take fill their ingress VOQs and are dropped there by the
thresholds, like any congestion. The Output module chapter, section
Throughput under egress backpressure, gives the figures that the fabric
meets under backpressure, and how soon an output is back at its rate after
a stall.

Ordering rules where requests meet
----------------------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - two inputs' cells for one output in one slot
     - order between them is free; each flow keeps its own order
   * - cells of one flow in different classes
     - separate flows, order between them is free
   * - cells for an output whose ``PORT_EN_OUT`` bit clears while they are
       in the fabric
     - cells already accepted are delivered; new ones are dropped as bad
       destination
   * - an APB write and a hardware update to one counter or status bit in
       the same cycle
     - the write to clear wins for that cycle's event, which is counted or
       set again in the next cycle
   * - an APB read of a statistics counter and an event on it in the same
       cycle
     - the read returns the value before or after the event; the order is
       free, and no event is lost
   * - a register write and traffic that uses the register
     - the new value applies from a slot boundary within 4 cycles of the
       access; cells in flight are not re-evaluated

Reset
-----

``rst_ni`` resets the whole fabric. It is synchronized by a two-flop
synchronizer, so the fabric leaves reset two clock edges after ``rst_ni``
rises. Reset clears every queue, buffer link, counter, credit and register to
its reset value. Cells in the fabric at reset are lost. Statistics counters
read zero after reset.

While the fabric is in reset, ``s_axis_tready_o`` and ``m_axis_tvalid_o``
are low and ``pready_o`` is low. An APB access that starts in the first cycle
after ``rst_ni`` rises is held with ``pready_o`` low until the fabric is out
of reset and then completes normally. A transfer offered in the first cycle
after reset is not accepted, because ``CTRL.ENABLE`` resets to zero.

After reset the units clear their tables for 2,048 cycles. ``STATUS.INIT_DONE``
is set when they are done. Until then ``tready`` stays low even if you have
set ``CTRL.ENABLE``, and the outputs issue no credits. You can write every
register during this time, and a write to ``CTRL.ENABLE`` takes effect when
``STATUS.INIT_DONE`` sets.

Release 1 has a single reset domain. Per-port reset under traffic is not
built (:doc:`known_issues`).

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. Reads of
reserved bits return zero. Writes to reserved bits are ignored. An access to
an unmapped address, or a write to a read-only register, completes with
``pslverr_o`` high and changes nothing. Byte strobes apply to writable
registers. Accesses take one wait state, except statistics reads, which take
up to eight. ``pslverr_o`` is high only in the cycle in which ``pready_o`` is
high, and low at all other times, in reset too.

.. list-table:: Register map
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4D534643
     - identification, "MSFC"
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - major 1, minor 0
   * - 0x0008
     - ``BUILD``
     - RO
     - build
     - [7:0] n, [15:8] k, [23:16] m
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - [0] INIT_DONE: the units have cleared their tables after reset
   * - 0x0010
     - ``CTRL``
     - RW
     - 0
     - [0] ENABLE: ingress accepts cells once ``STATUS.INIT_DONE`` is set
   * - 0x0014
     - ``CREDIT_CAP``
     - RW
     - 128
     - [7:0] credited cells outstanding per output, 1 to 128; other values
       are refused with ``pslverr_o``
   * - 0x0018
     - ``IDLE_LIMIT``
     - RW
     - 64
     - [6:0] idle credits parked per output; the fabric uses the smaller of
       this and half of ``CREDIT_CAP``
   * - 0x001C
     - ``IDLE_RET_TIME``
     - RW
     - 1024
     - [15:0] slots an idle credit stays unused before it can be returned
   * - 0x0020
     - ``CREDIT_HOLD_TIME``
     - RW
     - 4096
     - [15:0] slots a granted credit stays unlaunched before it is returned
       and requested again
   * - 0x0024
     - ``THRESH_SHIFT``
     - RW
     - 0
     - [3:0] a VOQ admits a cell while its length is below the free buffer
       shifted right by this value
   * - 0x0028
     - ``RESYNC_INTERVAL``
     - RW
     - 8
     - [7:0] word 1 of a meeting is absolute in one frame of this many,
       counted from reset by each sender; 0 acts as 1
   * - 0x002C
     - ``ALLOC_WEIGHT``
     - RW
     - 0x00010101
     - [7:0], [15:8], [23:16] allocator weights of classes 1, 2, 3; 0 acts
       as 1
   * - 0x0030
     - ``CREDIT_WEIGHT``
     - RW
     - 0x00010101
     - credit scheduler weights of classes 1, 2, 3, as above
   * - 0x0038
     - ``CREDIT_SHARE``
     - RW
     - 8
     - [7:0] source share of every output: a source that holds this many
       of an output's credits is served after the sources under it (Credit
       scheduler chapter, section Issuing credits); 0 turns the share off,
       and so in effect does a value above ``CREDIT_CAP`` plus 4; a change
       applies from the next slot
   * - 0x0040
     - ``PORT_EN_IN_LO``
     - RW
     - all ones
     - ingress enable of ports 0 to 31
   * - 0x0044
     - ``PORT_EN_IN_HI``
     - RW
     - all ones
     - ingress enable of ports 32 to 63
   * - 0x0048
     - ``PORT_EN_OUT_LO``
     - RW
     - all ones
     - output enable of ports 0 to 31
   * - 0x004C
     - ``PORT_EN_OUT_HI``
     - RW
     - all ones
     - output enable of ports 32 to 63
   * - 0x0080
     - ``INT_STATUS``
     - RW1C
     - 0
     - interrupt status, bits below; write 1 to clear
   * - 0x0084
     - ``INT_ENABLE``
     - RW
     - 0
     - interrupt enable, same bits
   * - 0x0088
     - ``INT_TEST``
     - WO
     - 0
     - write 1 to set the status bit
   * - 0x0090
     - ``ERR_FIRST``
     - RO
     - 0
     - [0] valid, [12:8] event number, [21:16] index of the first error since
       the last clear
   * - 0x0094
     - ``ERR_COUNT``
     - RO
     - 0
     - [31:0] errors since the last clear, saturating
   * - 0x0098
     - ``ERR_CLEAR``
     - WO
     - 0
     - write 1 to bit 0 to clear ``ERR_FIRST`` and ``ERR_COUNT``
   * - 0x1000 to 0x2FFC
     - ``STAT[index][event]``
     - RO
     - 0
     - 32-bit wrapping counter at 0x1000 + (index x 32 + event) x 4

Port enables beyond P read zero and are ignored.

.. list-table:: Interrupt status bits
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``ECC_UNCORR``
     - any uncorrectable data error (events 9, 25, 28)
   * - 1
     - ``HDR_DROP``
     - any header drop (events 6, 20, 26, 29)
   * - 2
     - ``Q_MISMATCH``
     - any queue mismatch (events 7, 31)
   * - 3
     - ``PLANE_ERR``
     - any plane message error (events 11, 21)
   * - 4
     - ``SEQ_GAP``
     - event 17
   * - 5
     - ``SEQ_REPEAT``
     - event 18
   * - 6
     - ``FATAL``
     - events 12, 22
   * - 7
     - ``RX_DROP``
     - events 1, 2, 3
   * - 8
     - ``CONG_DROP``
     - events 4, 5

Error events are all events of the interrupt table except 1 to 5. The first
one since the last clear is captured in ``ERR_FIRST``. When several meet in
one cycle, the lowest event number, then the lowest index, is captured.

Statistics
----------

Every counter counts the events of its index and event number. The index is
the ingress port for events 0 to 15, the output port for events 16 to 20,
the central point r k + p for events 24 to 26, and the OM number for events
21, 22 and 27 to 31.

.. list-table:: Statistics events
   :header-rows: 1

   * - Event
     - Name
     - Counts
   * - 0
     - ``RX_CELL``
     - cells accepted into the ingress buffer
   * - 1
     - ``BAD_DST``
     - cells dropped for a bad or disabled destination
   * - 2
     - ``BAD_CLS``
     - cells dropped for an invalid class
   * - 3
     - ``MALFORMED``
     - cells dropped for a misplaced ``tlast``
   * - 4
     - ``THR_DROP``
     - cells dropped over the VOQ threshold
   * - 5
     - ``FULL_DROP``
     - cells dropped with the buffer full
   * - 6
     - ``HDR_DROP``
     - cells dropped at the ingress for a header error
   * - 7
     - ``Q_MISMATCH``
     - ingress dequeues whose cell disagreed with its VOQ
   * - 8
     - ``ECC_CORR``
     - corrected single-bit errors in the ingress memories and in credit
       words received at the port
   * - 9
     - ``ECC_UNCORR``
     - uncorrectable data errors found at the ingress
   * - 10
     - ``VOID_SENT``
     - voids launched
   * - 11
     - ``PLANE_ERR``
     - credit words received at the port that were discarded or had a
       change refused, one per word
   * - 12
     - ``FATAL``
     - uncorrectable errors in ingress pointer or state memories
   * - 16
     - ``TX_CELL``
     - cells delivered at the egress
   * - 17
     - ``SEQ_GAP``
     - sequence gaps found at the egress
   * - 18
     - ``SEQ_REPEAT``
     - cells dropped at the egress as repeated or old
   * - 19
     - ``ERR_MARKED``
     - cells delivered with the error mark
   * - 20
     - ``EG_HDR_DROP``
     - cells dropped at the egress for a header error
   * - 21
     - ``OM_PLANE_ERR``
     - request words discarded at the OM, and request word changes
       discarded there for their range (one per word)
   * - 22
     - ``OM_FATAL``
     - uncorrectable errors in OM pointer memories
   * - 24
     - ``CP_ECC_CORR``
     - corrected single-bit errors in a VOMQ memory
   * - 25
     - ``CP_ECC_UNCORR``
     - uncorrectable data errors in a VOMQ memory
   * - 26
     - ``CP_HDR_DROP``
     - cells turned into dropped cells at a VOMQ bank
   * - 27
     - ``OM_ECC_CORR``
     - corrected single-bit errors in an OM buffer
   * - 28
     - ``OM_ECC_UNCORR``
     - uncorrectable data errors in an OM buffer
   * - 29
     - ``OM_HDR_DROP``
     - cells dropped at the OM for a header error
   * - 30
     - ``OM_VOID``
     - voids discarded at the OM
   * - 31
     - ``OM_Q_MISMATCH``
     - OM dequeues whose cell disagreed with its output queue

The register header ``sw/msf_regs.h`` gives these addresses and fields for
software.
