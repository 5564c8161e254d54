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
thresholds, like any congestion. A single (source, destination, class) flow
can also be held below its offer when other inputs load its OM, although
neither its input nor its output is congested, and its excess is then
dropped at its VOQ threshold. At 16 ports a flow offered 0.7 cells per slot
from an idle input to an idle output whose VOMQ wait w(i, j) is 1
(microarchitecture chapter, section Slot schedule), beside 0.6 from every
other input into the other outputs, delivers 0.85 to 0.90 of its offer
on four seeds. No make target runs this case. The
Output module chapter, section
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
     - A disabled output offers no new beat. Its accepted cells wait in the
       fabric and leave once the bit is set again. A beat already offered
       stays offered, so the port can stop between the two beats of a cell.
       New cells for the output are dropped as bad destination.
   * - an APB write and a hardware update to one counter or status bit in
       the same cycle
     - the write to clear wins for that cycle's event, which is counted or
       set again in the next cycle
   * - an APB read of a statistics counter and the events it counts
     - No event is lost. With A the first access-phase cycle of the read, the
       read includes a receiver drop (``BAD_DST``, ``BAD_CLS``,
       ``MALFORMED``) whose deciding beat is taken in cycle A - 1 or
       earlier, a ``TX_CELL`` whose second beat is taken in A or earlier, and
       an ``RX_CELL``, ``THR_DROP`` or ``FULL_DROP`` whose last beat is taken
       in A - 5 or earlier. It leaves out later ones, except that a cell
       whose last beat is taken in A - 4 may be counted or not, by the slot
       phase.
   * - a register write and traffic that uses the register
     - The write takes effect at the end of its first access-phase cycle A,
       and the units see the new value from cycle A + 2. A unit that works
       per slot applies it from a slot boundary within 4 cycles of A. Cells
       already judged are not judged again. A change of ``PORT_EN_OUT``
       judges every cell whose first beat is taken in cycle A + 2 or later,
       and the old value every earlier one.
       A change of ``THRESH_SHIFT`` judges every cell whose last beat is
       taken in cycle A - 1 or later, the old value judges one taken in
       A - 3 or earlier, and one taken in A - 2 is judged by either, by the
       slot phase.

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
is set at the 2,050th rising edge of ``clk_i`` after ``rst_ni`` rises, so a
read whose access phase starts after that edge returns 1. Until then
``tready`` stays low even if you have set ``CTRL.ENABLE``, and the outputs
issue no credits. You can write every register during this time, and a
write to ``CTRL.ENABLE`` takes effect when ``STATUS.INIT_DONE`` sets.

Once ``STATUS.INIT_DONE`` and ``CTRL.ENABLE`` are both set, every output
parks one idle credit per slot, at the sources in turn, until every source
holds one for it (at the reset values of ``IDLE_LIMIT`` and
``CREDIT_CAP``). The last park reaches its port within P + 2 k + 3 slots,
the P slots of parks and the lag of a park on the plane (revised plane
chapter, section Loop bound). A cell that reaches its port before the idle
credit for its output waits for a requested credit, so its latency can
exceed the zero-load latency by up to the request-to-credit loop. At 16
ports, with ``CTRL.ENABLE`` set before ``STATUS.INIT_DONE``, a cell offered
in the first 20 cycles after ``STATUS.INIT_DONE`` sets took 86 to 96 cycles,
and one offered from 40 cycles on took 48 to 53 (harness runs outside the
make targets).

The cell build of this release has this single reset domain. The port and
output resets of release 2 are specified in section :ref:`interface-resets`
and are not built (:doc:`known_issues`).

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
     - [0] ENABLE: ingress accepts cells once ``STATUS.INIT_DONE`` is set.
       While the bit is clear, every egress port stops at its next beat
       boundary and no output parks idle credits. Accepted cells wait in the
       fabric until the bit is set again.
   * - 0x0014
     - ``CREDIT_CAP``
     - RW
     - 128
     - [7:0] credited cells outstanding per output, 1 to 128. A write is
       refused with ``pslverr_o`` when the field, after the byte strobes, is
       0 or above 128. Bits [31:8] are reserved, so a write of 0x180 sets
       128. The output schedulers apply a new cap one cycle after the
       write. Lowering the cap takes back no credit already issued. A source
       that holds more than a quarter of the cap can be held back at that
       output while its cells stop reaching the egress, and sources that
       hold credits beyond what their cells' take reports account for can
       be held back while such credits add up to more than a quarter or
       half of the cap. Take reports count for a source only while one has
       come in the last 8 to 16 slots (Credit scheduler chapter, section
       Held sources).
   * - 0x0018
     - ``IDLE_LIMIT``
     - RW
     - 64
     - [6:0] idle credits parked per output. The fabric uses the smaller of
       this and half of ``CREDIT_CAP``. Lowering either takes back no idle
       credit already parked. Each stays with its source until it is used,
       or returned after ``IDLE_RET_TIME`` while the output is starved, so
       long after the write an output can still receive one cell at once
       from every source that holds one (P cells at the reset values).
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
       applies from the next slot. The held-back sources of that section
       apply whatever this value is.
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

The three interrupt registers act on every status bit alike.

.. list-table:: Interrupt registers
   :header-rows: 1

   * - Register
     - Read
     - Write of 1 to a bit
     - Write of 0 to a bit
   * - ``INT_STATUS``
     - status bits
     - clears the bit
     - no change
   * - ``INT_ENABLE``
     - enable bits
     - enables the bit onto ``irq_o``
     - disables it
   * - ``INT_TEST``
     - zero
     - sets the status bit at the end of the write cycle
     - no change

An event sets its status bit two cycles after the cycle in which it occurs,
whether or not the bit is enabled, and the bit stays set until it is
cleared. Seen at the port, with L the cycle in which the last beat of a
dropped cell is taken (the deciding beat of a malformed one), ``RX_DROP`` is
set at the end of cycle L + 2, and ``CONG_DROP`` at the end of cycle L + 5
or L + 6, by the slot phase. ``irq_o`` is high while some bit is set in
both ``INT_STATUS`` and ``INT_ENABLE``.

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

.. _interface-release2:

Release 2: port health
----------------------

Release 2 adds port health: enable, drain, flush and reset of each ingress
port and each output, four watchdogs, error logs per event class and their
interrupts. None of it is in the cell build of this release. In that build
``rst_ni`` is the only reset, the addresses 0x0100 to 0x02FC are unmapped
and complete with ``pslverr_o``, and the ports and registers behave as the
sections above describe. The unit that sequences port health is specified
in :doc:`units/port_health`.

Release 2 keeps every port and register of release 1 and changes three of
its rules:

* A port's bit of ``PORT_EN_IN`` or ``PORT_EN_OUT`` becomes a command
  (section :ref:`interface-release2-registers`). Clearing it starts a
  drain, and ``tready`` or ``tvalid`` falls only at a cell boundary, where
  release 1 lowers ``tready`` one cycle after the bit clears.
* When an output leaves enabled, its accepted cells that hold no credit are
  discarded at their ingress ports and counted as ``DIS_DROP``. In release
  1 the accepted cells of a disabled output wait in the fabric and leave
  once its bit is set again (section Ordering rules where requests meet).
* ``INT_STATUS``, ``INT_ENABLE`` and ``INT_TEST`` gain bits 9 to 14, and
  the statistics gain events 13, 14, 15 and 23.

The rule behind every section below is that a command, a watchdog or a
fault may delay or drop traffic, and every dropped cell is counted with a
reason, but no cell goes to the wrong port, is delivered twice or overtakes
a cell of its own flow, and no output that is not itself out of service
stops.

.. _interface-resets:

Resets
~~~~~~

There is one clock and three kinds of reset domain: the fabric
(``rst_ni``), each ingress port and each output. You request a port or
output reset with the ``RESET`` command, and leaving the disabled state
passes through the reset as well. ``msf_port_health`` first takes the port
or output out of service, then asserts its reset and brings it back.
``rst_ni`` asserts every domain. The table lists what each reset clears and
what it keeps.

.. list-table:: What each reset clears and keeps
   :header-rows: 1

   * - State
     - Fabric reset
     - Port reset (port p)
     - Output reset (output q)
   * - time base copies
     - restarts all copies together
     - keeps
     - keeps
   * - receiver framing, half-received cell
     - clears
     - clears (the reset waits for a cell boundary)
     - keeps
   * - ingress buffer, link and free lists, VOQ state, sequence numbers per
       VOQ
     - clears
     - clears; the free pool restarts at zero and the tables are cleared
       for 2,048 cycles as after ``rst_ni``
     - keeps
   * - credited, uncredited and discard counts per VOQ, hold-down state,
       count report
     - clears
     - clears
     - keeps
   * - plane counters, values last sent and copies at port p
     - clears
     - clears (step 4 of the restart)
     - keeps
   * - plane epoch of port p (``epoch`` flop)
     - clears to 0
     - keeps; toggles when the port reset is asserted
     - keeps
   * - launch guard and lane guard of port p
     - clears
     - keeps (they drive the port's voids and idle words during the reset)
     - keeps
   * - slot allocator state, grants in flight to port p
     - clears
     - keeps
     - keeps
   * - VOMQ contents and occupancy
     - clears
     - keeps
     - keeps
   * - OM plane state per source (``REQ``, ``CAN``, ``RET``, ``IUSE``,
       ``IRET`` copies, ``GRANT`` and ``PARK`` counters, values last sent,
       open counts O(s,d), link state, epoch copy)
     - clears
     - keeps; cleared for source p by the OM when it accepts ``CLEAR``
     - keeps
   * - outstanding count, source share counts and budgets of output q
     - clears
     - keeps
     - keeps (all zero when the reset is asserted)
   * - OM shared buffer and free rows
     - clears
     - keeps
     - keeps
   * - output q's arrival-order queue and plan state in the OM
     - clears
     - keeps
     - clears (empty when the reset is asserted)
   * - egress FIFO, beat register, sequence table of output q
     - clears
     - keeps
     - clears, after the FIFO's cells are counted in ``OUT_DROP``
   * - registers, statistics counters, error logs
     - clear
     - keep
     - keep

While ingress port p is in reset its ``s_axis_tready_o[p]`` is low, and
while output q is in reset its ``m_axis_tvalid_o[q]`` is low. Every other
port, the APB interface and the statistics keep running, and an APB access
never waits for a port or output reset.

.. list-table:: When transfers are accepted again
   :header-rows: 1

   * - Reset
     - Ingress
     - Egress
   * - fabric
     - ``tready`` rises once ``STATUS.INIT_DONE`` and ``CTRL.ENABLE`` are
       both set (section Reset)
     - ``tvalid`` rises with the first cell delivered
   * - port p
     - ``s_axis_tready_o[p]`` stays low until the port is enabled again,
       which is after its tables are cleared (2,048 cycles after the reset
       is released) and every OM has answered its ``CLEAR``
     - unaffected; cells of port p already in the central stages and the
       OMs are delivered
   * - output q
     - every receiver drops new cells for q as ``BAD_DST`` until q is
       enabled again (section :ref:`interface-output-states`)
     - ``m_axis_tvalid_o[q]`` stays low until q is enabled, which is after
       its sequence table is cleared, one entry per cycle (P x 4 cycles,
       256 in ``CFG_64``), and rises with the first cell that arrives after
       that

.. _interface-ingress-states:

Ingress port states
~~~~~~~~~~~~~~~~~~~

Every ingress port is in one of the states below, which you read in
``PH_IN_STATE``. The link state is what the port's request words tell every
OM (revised plane chapter, section Port restart). A port that is not
enabled or draining sends ``STOP``, so no OM credits it.

.. list-table:: Ingress port states (``PH_IN_STATE``)
   :header-rows: 1

   * - Code
     - State
     - ``tready``
     - Link state sent
     - What the port does
     - Cells dropped (event)
   * - 0
     - enabled
     - high
     - ``RUN``
     - normal operation
     - as in release 1; queued uncredited cells of an output that is not
       enabled (15)
   * - 1
     - draining
     - low after the current cell
     - ``RUN``
     - launches its queued cells under credits it holds or still receives
     - queued uncredited cells of an output that is not enabled (15)
   * - 2
     - flushing
     - low
     - ``STOP``
     - discards its queued cells by walking the VOQ lists, and returns
       their credits
     - every queued cell (13)
   * - 3
     - disabled
     - low
     - ``STOP``
     - holds no cell, has returned every credit and idle credit, and
       returns at once any grant or park that still arrives
     - none
   * - 4
     - stopping
     - low
     - ``STOP``
     - restart steps 1 to 3: waits for ``STOPPED``, the quiet time, the
       last launch, returns and the absolute rotation
     - none; a fatal port's cells are counted at its reset
   * - 5
     - in reset
     - low
     - idle words with ``STOP`` from the lane guard
     - port reset asserted, then the tables cleared
     - after a fatal error, the buffer size less the protected free count,
       once at the reset (14)
   * - 6
     - clearing
     - low
     - ``CLEAR``
     - restart steps 4 and 5: waits for ``CLEARED`` from every OM
     - none

Codes 7 to 15 are not used. In any state, a cell whose first beat was taken
and whose second beat does not arrive within the ingress stall limit is
dropped as ``MALFORMED`` (event 3, section :ref:`interface-watchdogs`).

.. list-table:: Ingress port transitions
   :header-rows: 1

   * - From
     - To
     - When
   * - enabled
     - draining
     - command ``DRAIN``, or the port's bit of ``PORT_EN_IN`` cleared
   * - draining
     - disabled
     - the buffer is empty (free count equal to the buffer size); the port
       then sends ``STOP`` and returns every idle credit through ``IRET``
   * - enabled, draining, disabled
     - flushing
     - command ``FLUSH``
   * - flushing
     - disabled
     - the walk has visited every VOQ and the buffer is empty
   * - disabled
     - stopping
     - command ``ENABLE``, or the port's bit of ``PORT_EN_IN`` set
   * - enabled, draining
     - flushing, then stopping
     - command ``RESET``; the flush runs first, then the restart
   * - any state but in reset and clearing
     - stopping
     - an uncorrectable error in a pointer or state memory of the port
       (fatal), without a flush walk; an error found in clearing is held
       until the port is enabled, and one found in reset is ignored,
       because the tables are being cleared
   * - stopping
     - in reset
     - every condition of step 3 of the :ref:`restart sequence
       <port-health-restart>` has held, and the receiver is at a cell
       boundary
   * - in reset
     - clearing
     - the tables are cleared (2,048 cycles after the reset is released)
   * - clearing
     - enabled
     - every OM has answered ``CLEARED`` in the new epoch

A command that the state does not allow completes with ``pslverr_o`` high
and changes nothing. Every path out of disabled passes through the port
reset, because the OMs take ``RUN`` only after ``CLEAR``, and a disabled
port holds nothing that a reset would lose.

.. _interface-output-states:

Output states
~~~~~~~~~~~~~

Every output is in one of the states below, which you read in
``PH_OUT_STATE``. An output is enabled for the receivers, the ingress
schedulers and the credit schedulers only in state 0. The receivers follow a
change of state from a slot boundary within 4 cycles of it.

.. list-table:: Output states (``PH_OUT_STATE``)
   :header-rows: 1

   * - Code
     - State
     - Credits
     - ``m_axis_tvalid``
     - What the output does
     - Cells dropped (event)
   * - 0
     - enabled
     - issued
     - as the egress runs
     - normal operation
     - as in release 1
   * - 1
     - draining
     - none, idle credits revoked
     - as the egress runs
     - delivers its queued and credited cells
     - new cells for it at every receiver (1); uncredited cells for it
       queued at every ingress port (15)
   * - 2
     - flushing
     - none, idle credits revoked
     - low after the current cell
     - discards its queued and arriving cells without waiting for its sink
     - as draining; its cells read from the OM buffer (23)
   * - 3
     - disabled
     - none
     - low after the current cell
     - queue empty, outstanding count zero
     - as draining
   * - 4
     - in reset
     - none
     - low
     - output reset asserted, then the sequence table cleared
     - as draining; the cells in its egress FIFO, once at the reset (23)

Codes 5 to 15 are not used. When an output leaves enabled, every ingress
port cancels the requests of its uncredited cells for the output, returns
any idle credit it holds for it, and discards those cells. Credited cells
still launch and reach the output, because nothing after the VOMQs may
stall, and the output delivers them while it drains and discards them while
it flushes.

.. list-table:: Output transitions
   :header-rows: 1

   * - From
     - To
     - When
   * - enabled
     - draining
     - command ``DRAIN``, or the output's bit of ``PORT_EN_OUT`` cleared
   * - draining
     - disabled
     - the output's queue and egress FIFO are empty and its outstanding
       count is zero
   * - enabled, draining
     - flushing
     - command ``FLUSH`` or ``RESET``, or the egress stall watchdog with
       ``AUTO_FLUSH`` set
   * - flushing
     - disabled
     - the queue is empty and the outstanding count is zero (the flush
       ends), and the flush was not started by ``RESET``
   * - flushing
     - in reset
     - the flush ends, it was started by ``RESET``, no beat of the output's
       egress is on offer and no ingress port has a discard pending
   * - disabled
     - in reset
     - command ``ENABLE`` or ``RESET``, or the output's bit of
       ``PORT_EN_OUT`` set, once no beat is on offer and no ingress port
       has a discard pending
   * - in reset
     - enabled
     - the egress has cleared its sequence table after the reset is
       released, one entry per cycle

Leaving disabled passes through the output reset, which restarts the
sequence check of every (source, class) at the next cell that arrives, so
the sequence numbers that the ports used up for discarded cells show no
gap. A sink that holds ``m_axis_tready_i`` low between the two beats of a
cell keeps that beat on offer, and the output stays disabled, until it
takes the beat. The flush itself does not wait for the sink.

.. _interface-axis-rules:

AXI4-Stream rules
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Change
     - Ingress (``s_axis``)
     - Egress (``m_axis``)
   * - port or output leaves enabled
     - ``tready`` falls in the cycle after the second beat of the cell that
       has started, or at once between cells
     - draining: no change; flushing and disabled: no new first beat, the
       cell on offer is held until taken
   * - reset asserted
     - only at a cell boundary; ``tready`` is already low
     - only with no beat on offer; ``tvalid`` is already low
   * - reset released
     - ``tready`` stays low until the port is enabled again
     - ``tvalid`` rises with the first cell that arrives after enabled
   * - first cycle after a reset ends
     - a transfer offered is not accepted, because ``tready`` is low until
       the handshake ends
     - ``tvalid`` is low
   * - fabric reset (``rst_ni``)
     - as in release 1
     - as in release 1

Once ``tvalid`` is high it stays high with the same beat until ``tready``
is high. A beat is never withdrawn and a cell is never cut, by any command,
watchdog or reset except ``rst_ni``. A second beat that a source offers
only after its partial cell was dropped by the ingress stall watchdog is
taken, once the port is enabled, as a first beat with ``tlast`` set and
counted as a malformed one-beat cell, so one stalled cell can count twice.

.. _interface-watchdogs:

Watchdogs
~~~~~~~~~

Each watchdog has a limit register, and a limit of 0 disables it. A firing
is logged in its class (section :ref:`interface-error-logs`), sets its
interrupt status bit, and fires again only after its condition has cleared.

.. list-table:: Watchdogs
   :header-rows: 1

   * - Watchdog
     - Condition
     - Limit
     - Action
   * - egress stall
     - output q holds a cell in its queue or FIFO and ``m_axis_tready_i[q]``
       has been low for the limit
     - ``WD_EGRESS`` [15:0], slots
     - log; with ``WD_EGRESS.AUTO_FLUSH`` set the output goes to flushing
   * - ingress stall
     - port p has taken the first beat of a cell and not its second within
       the limit
     - ``WD_INGRESS`` [15:0], cycles
     - log; the partial cell is dropped and counted as ``MALFORMED``; an
       enabled port then discards beats up to the next ``tlast``, and a port
       that waits for its reset is at a boundary at once
   * - credit starvation, port
     - a VOQ holds an uncredited cell and no ``GRANT`` change for it has
       arrived for the limit
     - ``WD_CREDIT`` [15:0], slots, checked by a sweep of one VOQ per slot,
       so a firing comes between the limit and the limit plus 256 slots
     - log with the port and VOQ
   * - credit starvation, output
     - an enabled output has pending requests (requested less cancelled
       less granted above 0) from some source and has issued no credit for
       the limit
     - ``WD_CREDIT``, slots
     - log with the output
   * - plane silence
     - no good word from a meeting partner (port to OM or OM to port) for
       the limit in meetings
     - ``WD_PLANE`` [7:0], meetings
     - log with the port and OM

A credit starvation firing means a credit that resynchronization did not
repair, or a port starved by strict priority. Only the egress stall
watchdog with ``AUTO_FLUSH`` and the ingress stall watchdog change traffic.
With the ingress stall watchdog disabled, a port reset waits for the
missing second beat for good.

.. _interface-error-logs:

Error logs and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~

Each event class has its own log of four registers (``LOG_INFO``,
``LOG_ADDR``, ``LOG_COUNT``, ``LOG_CLEAR``). The log counts every event of
its class, saturating at 2^32 - 1, and captures the first event since its
last clear. Events of one class that meet in one cycle are each counted,
and the one with the lowest port or OM number, then the lowest memory
number, is captured. ``ERR_FIRST``, ``ERR_COUNT`` and ``ERR_CLEAR`` stay as
in release 1.

.. list-table:: Event classes
   :header-rows: 1

   * - Class
     - Name
     - Events
     - Interrupt bit
   * - 0
     - ``ECC_CORR``
     - single-bit errors corrected in any memory or lane word
     - 9
   * - 1
     - ``ECC_UNCORR``
     - double-bit errors in cell data
     - 0
   * - 2
     - ``HDR``
     - header drops and queue mismatches
     - 1, 2
   * - 3
     - ``FATAL_PORT``
     - double-bit errors in ingress pointer or state memories, and in plane
       state an OM keeps for one source
     - 6
   * - 4
     - ``FATAL_OM``
     - double-bit errors in state the outputs of an OM share
     - 6
   * - 5
     - ``PLANE``
     - discarded plane words and refused changes
     - 3
   * - 6
     - ``WD_EGRESS``
     - egress stall firings
     - 10
   * - 7
     - ``WD_INGRESS``
     - ingress stall firings
     - 11
   * - 8
     - ``WD_CREDIT``
     - credit starvation firings
     - 12
   * - 9
     - ``WD_PLANE``
     - plane silence firings
     - 13
   * - 10
     - ``HEALTH``
     - a port or output reached the state its command asked for
     - 14

.. list-table:: Interrupt status bits added
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 9
     - ``ECC_CORR``
     - an event of class 0
   * - 10
     - ``WD_EGRESS``
     - an egress stall firing
   * - 11
     - ``WD_INGRESS``
     - an ingress stall firing
   * - 12
     - ``WD_CREDIT``
     - a credit starvation firing, of a port or an output
   * - 13
     - ``WD_PLANE``
     - a plane silence firing
   * - 14
     - ``HEALTH``
     - an event of class 10

Bits 9 to 14 follow the interrupt registers of release 1 (table Interrupt
registers). In the cell build of this release they read zero and writes to
them are ignored.

.. list-table:: Memory numbers in a log
   :header-rows: 1

   * - Number
     - Memory
   * - 0
     - ingress cell buffer data
   * - 1
     - ingress cell header
   * - 2
     - ingress link list
   * - 3
     - ingress free FIFO and free count
   * - 4
     - VOQ state tables
   * - 5
     - port plane counter store
   * - 6
     - VOMQ memory
   * - 7
     - OM buffer data
   * - 8
     - OM buffer header
   * - 9
     - OM address queue
   * - 10
     - OM free rows and bank state
   * - 11
     - credit scheduler request and credit stores
   * - 12
     - egress sequence table
   * - 13
     - egress FIFO
   * - 14
     - request lane word
   * - 15
     - credit lane word

The kind of a log entry is 0 for a corrected error, 1 for an uncorrectable
one, 2 for a mismatch or a discarded word, and 3 for a watchdog firing.

.. _interface-release2-registers:

Registers added
~~~~~~~~~~~~~~~

The registers of release 2 take the free range 0x0100 to 0x02FC. Access
rules, reserved bits and ``pslverr_o`` behave as in section Registers.

.. list-table:: Release 2 register map
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
     - Side effects
   * - 0x0100
     - ``PH_CMD``
     - WO
     - 0
     - [5:0] port, [8] side (0 ingress, 1 output), [11:9] command: 1
       ``ENABLE``, 2 ``DRAIN``, 3 ``FLUSH``, 4 ``RESET``
     - starts the transition of the command (tables Ingress port
       transitions and Output transitions); other commands, a port at or
       above P, or a command the state does not allow are refused with
       ``pslverr_o``
   * - 0x0104
     - ``PH_BUSY``
     - RO
     - 0
     - [0] a command is in progress on some ingress port, [1] on some
       output
     - none
   * - 0x0110 to 0x012C
     - ``PH_IN_STATE[0..7]``
     - RO
     - 0
     - state code of ingress port 8 w + i in bits [4 i + 3:4 i] of word w
     - none
   * - 0x0130 to 0x014C
     - ``PH_OUT_STATE[0..7]``
     - RO
     - 0
     - state code of output 8 w + i in bits [4 i + 3:4 i] of word w
     - none
   * - 0x0150
     - ``PH_FATAL_LO``
     - RW1C
     - 0
     - ports 0 to 31 that had a fatal error since the bit was cleared
     - a clear does not change the port's state
   * - 0x0154
     - ``PH_FATAL_HI``
     - RW1C
     - 0
     - ports 32 to 63, as above
     - as above
   * - 0x0160
     - ``WD_EGRESS``
     - RW
     - 0
     - [15:0] limit in slots, 0 disables; [16] ``AUTO_FLUSH``
     - none
   * - 0x0164
     - ``WD_INGRESS``
     - RW
     - 0
     - [15:0] limit in cycles, 0 disables
     - none
   * - 0x0168
     - ``WD_CREDIT``
     - RW
     - 0
     - [15:0] limit in slots, 0 disables
     - none
   * - 0x016C
     - ``WD_PLANE``
     - RW
     - 0
     - [7:0] limit in meetings, 0 disables
     - none
   * - 0x0200 + 16 c
     - ``LOG_INFO[c]``
     - RO
     - 0
     - class c (0 to 10): [0] valid, [2:1] kind, [7:4] memory, [13:8] port
       or OM number, [14] 1 for an OM number, [15] 1 for an output port
     - none
   * - 0x0204 + 16 c
     - ``LOG_ADDR[c]``
     - RO
     - 0
     - [15:0] address in the memory, or the VOQ of a credit starvation, or
       the OM of a plane silence
     - none
   * - 0x0208 + 16 c
     - ``LOG_COUNT[c]``
     - RO
     - 0
     - events of the class since the last clear, saturating
     - none
   * - 0x020C + 16 c
     - ``LOG_CLEAR[c]``
     - WO
     - 0
     - [0] clear
     - writing 1 clears the log of class c

These release 1 registers behave differently in release 2.

.. list-table:: Registers changed in release 2
   :header-rows: 1

   * - Register
     - Release 2 behaviour
   * - ``PORT_EN_IN_LO``, ``PORT_EN_IN_HI``
     - clearing a bit is the command ``DRAIN`` of that ingress port, and
       setting it is ``ENABLE``; a read returns 1 for a port that is
       enabled
   * - ``PORT_EN_OUT_LO``, ``PORT_EN_OUT_HI``
     - clearing a bit is the command ``DRAIN`` of that output, and setting
       it is ``ENABLE``; a read returns 1 for an output that is enabled
   * - ``INT_STATUS``, ``INT_ENABLE``, ``INT_TEST``
     - bits 9 to 14 added (table Interrupt status bits added)

.. list-table:: Statistics events added
   :header-rows: 1

   * - Event
     - Name
     - Index
     - Counts
   * - 13
     - ``FLUSH_DROP``
     - ingress port
     - cells freed by a flush walk
   * - 14
     - ``FATAL_DROP``
     - ingress port
     - cells stranded by a fatal error, counted at the port reset
   * - 15
     - ``DIS_DROP``
     - ingress port
     - cancelled cells discarded for an output that is not enabled
   * - 23
     - ``OUT_DROP``
     - output port
     - cells discarded at the OM for a flushing output, and cells in the
       egress FIFO at an output reset

In the cell build of this release these counters read zero.
