Egress port
===========

``msf_egress`` takes the cells that the output module reads for one output
port, checks their header, data and sequence number, and drives them on the
port's AXI4-Stream master. There is one instance per port, and every
instance is the same module, so the port number comes in on ``port_idx_i``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - core clock, asynchronous active-low reset
   * - ``port_idx_i``
     - in
     - global number of this port (``PORT_W`` bits), tied to a constant
   * - ``port_en_i``
     - in
     - port enable; while low no new beat is offered and cells wait
   * - ``om_i``
     - in
     - cells from the OM (``link_t``): first beat with ``sop`` and the
       header, second beat in the next cycle
   * - ``rdy_o``
     - out
     - the port can take at least four more cells than it already holds
   * - ``pace_o``
     - out
     - to the credit scheduler (``eg_pace_t``), registered (see Flow
       control to the OM)
   * - ``m_axis_*``
     - out, in
     - AXI4-Stream master (``tvalid``, ``tready``, ``tdata``, ``tuser``,
       ``tlast``)
   * - ``ev_o``
     - out
     - statistics events (``eg_ev_t``), each a one-cycle pulse

Operation
---------

The first beat of a cell is decoded with ``msf_hdr_dec`` and its data with
``msf_beat_dec``, and the expected sequence number of the cell's (source,
class) is read from a 1R1W table of P x 4 entries of 16 bits. In the next
cycle the second beat is decoded and the cell is judged. The difference
between the cell's number and the expected number is taken modulo 2^16.

.. list-table:: Sequence decision
   :header-rows: 1

   * - Difference
     - Outcome
     - Event
   * - 0
     - delivered, expected number becomes the cell's number plus one
     - ``tx_cell`` when sent
   * - 1 to 0x7FFF
     - delivered with the gap bit, expected number as above
     - ``seq_gap``
   * - 0x8000 to 0xFFFF
     - dropped as repeated or old, expected number unchanged
     - ``seq_repeat``

A cell is dropped with ``hdr_drop`` when neither routing copy decodes, when
the two clean copies disagree, when the metadata code is uncorrectable, when
``vd`` or ``drp`` is set, when the destination is not this port, or when the
source is P or above. The OM never sends such cells, so the check catches
corruption between the OM buffer and the port. A delivered cell carries the
error mark when its ``err`` bit is set or either beat has an uncorrectable
word. Data words with a single-bit error are corrected.

When a cell is judged, the next expected number is written back. A read in
the same cycle as that write takes the written value, so back-to-back cells
of one flow are checked correctly.

Delivered cells wait in a queue of ``CFG.eg_fifo_cells`` cells. The beats
are kept as received, under their SECDED code, in a 1R1W beat RAM
(``msf_ram_1r1w``, two entries per cell, 48 x 288 bits for ``CFG_64``),
and the tuser fields in a small ``msf_fifo`` of the same depth. Each beat
is written in the cycle it arrives, the first one into the free cell slot
at the write pointer before the sequence check, and the slot is taken only
when the cell is delivered. A dropped cell's beats are overwritten by the
next cell.

The head cell is sent as two beats with ``tlast`` on the second, and each
beat is held until ``tready`` is high. The RAM reads the beat to be shown
next in every cycle in which no offered beat is waiting, and the read data
is decoded (``msf_beat_dec``) on its way to ``m_axis_tdata_o``. A cell is
therefore offered in the cycle after its second beat, as it would be from a
flop FIFO, and one beat per cycle can leave the port. A beat once offered
stays offered even if ``port_en_i`` falls, as AXI4-Stream requires, so a
disabled port stops at the next beat boundary.

A beat that went bad in the RAM is corrected on the way out if one bit
flipped. With an uncorrectable word it is sent with the error mark, and so
is the second beat of the cell when the first one was bad. The cell is
counted in ``err_marked``. Note that the mark can then be set on the second
beat only, because the first one has already left.

.. list-table:: Egress tuser (same on both beats, except for the mark of a stored-beat error)
   :header-rows: 1

   * - Bits
     - Field
   * - 5:0
     - source port
   * - 7:6
     - class
   * - 8
     - error mark
   * - 9
     - sequence gap before this cell
   * - 15:10
     - zero

Flow control to the OM
----------------------

The port counts every cell from its first beat until the cell is dropped or
its last beat is taken. ``rdy_o`` is registered and is high when that count
plus four fits in the queue. Because the OM keeps at most three reads in
flight and reads only while ``rdy_o`` is high, the queue never overflows. With
``CFG_64`` and ``CFG_16`` (24 cells) the port can hold 20 cells before
``rdy_o`` falls.

The port reports to the credit scheduler of its output on ``pace_o``.
Every field comes from a flop, so each one shows the cycle before.

.. list-table:: Pace report
   :header-rows: 1

   * - Field
     - Meaning
   * - ``level``
     - the cells held, as counted above, at the end of the cycle before
   * - ``drain``
     - the last beat of a cell was taken in the cycle before
   * - ``take``
     - a first beat arrived from the OM in the cycle before and its
       header passed the header check
   * - ``src``
     - the source port of that cell, valid with ``take``

The credit scheduler paces the output's credits by ``level`` and
``drain``, so that the plan is fed no faster than the port drains, and
counts the credits of each source by ``take`` and ``src`` (Credit
scheduler, section Issuing credits). ``take`` is reported for every cell
whose header passes, including a cell that the sequence check then drops
as repeated or old, because that cell has left the OM buffer as well. A
cell dropped with ``hdr_drop`` is not reported, because its source field
cannot be trusted.

Reset
-----

Reset empties the queue and the pipeline. After reset the sequence table is
cleared to zero, one entry per cycle (P x 4 cycles, 256 for ``CFG_64``).
``rdy_o`` stays low until the clear is done, so the OM sends nothing in that
time, and ``m_axis_tvalid_o`` is low because the queue is empty.

Verification
------------

``make unit-egress`` runs ``tb_egress`` on ``CFG_64`` with a fixed seed. A
driver behaves like the OM (a read in a slot only while ``rdy_o`` is high,
at most three reads in flight, cells three slots later). An independent
model holds its own expected numbers, predicts every delivered beat and every
event, and checks ``rdy_o`` against its own count of held cells. The test
covers in-order flows, gap, repeat, old numbers, the exact half-space
boundary, the wrap of the 16-bit space, error marks from the ``err`` bit and
from double-bit data errors, corrected single-bit data and metadata errors,
bit errors written into the beat RAM while cells wait (two flips in the
head cell's second beat must mark that beat, one flip in the next cell's
first beat must be corrected),
header drops (both copies bad, wrong destination, void), 4,000 random cells
with 45 percent ``tready`` and 85 percent port enable, and a reset in
mid-traffic followed by traffic that starts again at sequence number zero. In
every cycle it also checks ``pace_o`` against its own count of the cells
at the port (each first beat adds one, each drop or last beat taken removes
one) and against the last beats taken, and it requires the reported level
to reach at least the point where ``rdy_o`` falls. It checks ``take`` and
``src`` in every cycle against the first beat it sent in the cycle before,
with ``take`` expected exactly when its own model finds the routing fields
good, and it requires reports for delivered cells and for cells dropped as
repeated or old, and none for header drops.
