Ingress receiver
================

The ingress receiver (``msf_ingress_rx``) takes the AXI4-Stream cells of one
port, checks them, and hands good cells to the VOQ manager on a cell link.
A cell is two 256-bit beats. The destination and class are taken from
``tuser`` of the first beat. The receiver builds the header with
``msf_hdr_enc`` (destination, class, source ``port_idx_i``, sequence number
zero, both routing copies) and encodes the data with ``msf_beat_enc``.

``s_axis_tready_o`` comes straight from a flop that follows ``port_en_i``
one cycle late and is low in reset. It is never low for congestion, because
the VOQ manager takes a cell every slot and drops what it cannot store.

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
     - port number, tied to a constant
   * - ``port_en_i``
     - in
     - 1
     - ``CTRL.ENABLE`` and the port's bit of ``PORT_EN_IN``
   * - ``out_en_i``
     - in
     - 64
     - ``PORT_EN_OUT``, one bit per destination
   * - ``s_axis_*``
     - in/out
     - see :doc:`../interface`
     - AXI4-Stream intake
   * - ``cell_o``
     - out
     - ``link_t``
     - good cells, two beats in consecutive cycles, in either phase
   * - ``ev_o``
     - out
     - ``in_ev_t``
     - ``bad_dst``, ``bad_cls`` and ``malformed``, one cycle each

Operation
---------

The receiver expects a first beat, then a second beat, and keeps the first
beat in a register while it waits, so the source may leave gaps between the
beats and between cells. When the second beat arrives with ``tlast`` and the
cell passes its checks, the first beat leaves on ``cell_o`` two cycles later
with ``sop`` and the header, and the second beat follows in the next cycle.
The output does not wait for a slot boundary. Cells arriving back to back
leave back to back.

Drop rules
----------

Every dropped cell is counted once, under the first reason in this table.

.. list-table::
   :header-rows: 1

   * - Reason
     - Condition
     - Event
   * - malformed
     - ``tlast`` on the first beat, or no ``tlast`` on the second beat
     - ``malformed``
   * - bad destination
     - destination ``tuser[7:0]`` is P or above, or its ``out_en_i`` bit is
       clear when the first beat is accepted
     - ``bad_dst``
   * - bad class
     - class ``tuser[10:8]`` is 4 or above
     - ``bad_cls``

A first beat with ``tlast`` is a one-beat malformed cell, and the next beat
is taken as a new first beat. After a second beat without ``tlast`` the
receiver discards beats up to and including the next beat with ``tlast``,
and then expects a first beat. ``tuser[15:11]`` is ignored.

Reset and disable
-----------------

Reset clears the framing state and any half-received cell. ``tready`` is low
during reset and in the first cycle after it, so no beat is accepted while
the logic behind the port is in reset. Clearing ``port_en_i`` lowers
``tready`` one cycle later and keeps the framing state, so a cell cut by a
disable completes when the port is enabled again.

Verification
------------

``make unit-ingress_rx`` runs ``tb_ingress_rx`` at 16 ports with a fixed
seed. Its model splits the accepted beats into frames at ``tlast``. A frame
of two beats is a cell, subject to the destination and class checks, and a
frame of any other length is one malformed cell. The testbench checks every
output cell (header fields and code, both beats, exactly two cycles after
the last beat), the three drop counts and ``tready`` in every cycle. It
covers back-to-back cells, random gaps, destinations above P and disabled,
invalid classes, one-beat and long frames, port disable under traffic, a
beat offered in the first cycle after reset, and a reset in the middle of a
cell. The link rules on ``cell_o`` (a first beat is always followed by its
second beat in the next cycle, and a second beat never comes alone) are
asserted by ``msf_link_check``, which the VOQ manager and the scheduler use
on their links as well.
