Layout
======

The fabric is laid out with the stock OpenROAD flow scripts on the ASAP7
platform. One flow configuration (``syn/pnr/config.mk``) and one constraint
file (``syn/constraints.sdc``) serve every design, which is chosen by name.
Every unit under the leaf budget is laid out alone at ``CFG_64``. The
16-port fabric is too large for a flat run on a 23 GB machine, where the
flow needs about 18 GB for 60,000 cells, so it is covered unit by unit from
the same configuration.

Running the flow
----------------

You lay out one design with

.. code-block:: sh

   make pnr-unit UNIT=msf_credit_out

which runs ``syn/pnr/run.sh`` into ``build/pnr/msf_credit_out``. ``make pnr``
runs every unit of ``PNR_UNITS`` in ``syn/syn.mk`` in turn. Each run writes
``build/results/pnr/<unit>``, whose first line is ``pass`` or ``fail``.
``FLOW_HOME`` must point at the flow scripts (``/opt/orfs/flow`` by
default), and ``NUM_CORES`` sets the threads (2 by default). On a shared
machine with two threads, ``msf_credit_out`` (19,436 cells after the flow's
synthesis) reached detailed routing in about 35 minutes and grew to 4.6 GB
in it, so keep to one layout at a time.

The script runs the flow to its final stage, times the routed design again
at both corners on the extracted parasitics (``syn/pnr/signoff.tcl``), and
checks the reports with ``syn/pnr/check.py``. A run passes only when all of
the following hold.

.. list-table:: Pass criteria
   :header-rows: 1

   * - Check
     - Read from
   * - every signal net with two or more pins has a routed wire
     - ``signoff.txt``
   * - the detailed router ends with no violation
     - ``5_2_route.log`` and ``5_route_drc.rpt``
   * - no negative setup slack at the WC and BC corners
     - ``signoff.txt``
   * - no negative hold slack at the WC and BC corners
     - ``signoff.txt``

The checker fails when a report is missing, when a section it needs is
absent, or when a line of the sign-off report does not parse.

Flow settings
-------------

.. list-table:: ``syn/pnr/config.mk``
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``DESIGN_NAME``
     - any module of the cell build
     - set on the command line
   * - ``VERILOG_FILES``
     - ``rtl/fabric_cell.f`` and the 16-port top
     - read from the project file lists
   * - ``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``
     - ``slang``, ``-noabc``
     - SystemVerilog frontend, and technology mapping by the flow
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - optimize at the slow corner, time both
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - the five macros below
     - RAM arrays of 1,024 bits or more
   * - ``MACRO_PLACE_HALO``
     - 2 um
     - the platform default of 10 um wastes most of a small block
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the fake macros have no layout
   * - ``ADDER_MAP_FILE``
     - empty
     - the platform adder map is not used
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 45 percent, 0.60
     - room for the buffers that timing repair adds

Constraints
-----------

.. list-table:: ``syn/constraints.sdc``
   :header-rows: 1

   * - Item
     - Value
   * - clock on ``clk_i``
     - 2,083 ps (480 MHz), 50 ps setup and 20 ps hold uncertainty,
       propagated after clock tree synthesis
   * - maximum input and output delay on every data port
     - 625 ps, 0.3 of the period
   * - minimum input delay on every data port
     - 200 ps, the insertion delay of a neighbouring block's clock tree plus
       its clock-to-output
   * - minimum output delay on every data port
     - -20 ps, the hold time of a neighbouring flop, which must balance
       its own insertion delay
   * - input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
   * - ``rst_ni`` of a unit
     - timed like a data input in layout, false path in synthesis
   * - ``rst_ni`` of the fabric top
     - false path

The minimum input delay was first 40 ps, the bare clock-to-output of a
neighbouring flop. Every flop fed straight from a port then missed hold by
the clock insertion delay (127 ps at worst in ``msf_isched_launch``), and
clock tree synthesis stopped at its buffer limit after 654 hold buffers. A
neighbouring block's flops are clocked through a tree like this block's, so
the earliest input change includes that insertion delay.

A unit's reset comes from the synchronizer flop in the fabric top and is
released on a clock edge, so layout times its recovery and removal once the
flow has buffered the net. Synthesis alone leaves it out, because the net
has no buffer tree before placement. At the fabric top the reset port feeds
only the synchronizer, which takes it asynchronously, so the port has no
timing relation to the clock.

RAM macros
----------

With ``MSF_RAM_MACROS`` defined, as the synthesis and layout scripts do,
the RAM wrappers ``msf_ram_sp`` and ``msf_ram_1r1w`` build every array of 1,024 bits or more from the platform's fake macros,
tiled by rows and columns. The row of the last read is registered and
selects the read data. Smaller arrays stay behavioural and become flops.
Simulation always uses the behavioural array.

The flow itself refuses flop arrays over 4,096 bits, and the wrappers go
further because a flop array of a few thousand bits, with its read
multiplexer, costs more cells than a leaf block can afford. With the limit
at 4,096 bits, ``make synth`` gave ``msf_voq_mgr`` 111,811 cells, of which
the three 256-entry VOQ state tables in flops were most.

.. list-table:: Macros and their use
   :header-rows: 1

   * - Macro
     - Depth x width
     - Used for
   * - ``fakeram7_64x256``
     - 64 x 256
     - single-port arrays of up to 64 words
   * - ``fakeram7_256x256``
     - 256 x 256
     - deeper single-port arrays
   * - ``fakeregfile_32x46``
     - 32 x 46
     - two-port arrays of up to 32 words
   * - ``fakeregfile_64x64``
     - 64 x 64
     - two-port arrays of up to 64 words
   * - ``fakeregfile_128x64``
     - 128 x 64
     - deeper two-port arrays

The platform gives only layout views and timing for these macros, so
``rtl/macros`` holds a simulation model of each. The models assume what a
compiled SRAM normally does and what the wrappers rely on: the read data
holds its value through writes and idle cycles, and a register file read in
the cycle of a write to the same word returns the old word. A real SRAM
without an output latch would need a hold register behind each wrapper.
The fake macros are characterized at the typical corner only, so their
timing is the same at WC and BC.

Results
-------

``PNR_UNITS`` in ``syn/syn.mk`` lists every unit that ``make synth`` puts
under the leaf budget of 40,000 cells at ``CFG_64``. A unit above the budget
is laid out through its leaf modules: the ingress scheduler as
``msf_isched_*``, the slot allocator as ``msf_alloc_slice``, the credit
scheduler as ``msf_credit_lane`` and ``msf_credit_out``, and the OM as its
row, queue, data and control blocks. ``msf_stats`` (99,706 cells),
``msf_clos_xbar`` (54,006 cells) and the OM control and allocator blocks
are over the budget themselves and have no layout yet.

.. list-table:: Layout results at 2,083 ps
   :header-rows: 1

   * - Design
     - Cells after synthesis
     - WC setup slack (ps)
     - BC hold slack (ps)
     - Unrouted nets
     - Router violations
     - Result
     - Measured by
   * - ``msf_isched_launch``
     - 1,831
     - 465.2 (BC 648.2)
     - 15.4 (WC 41.1)
     - 0 of 3,307
     - 0
     - pass, in 48 minutes
     - ``make pnr-unit UNIT=msf_isched_launch``
   * - ``msf_credit_out``
     - 19,436
     - 11.5 after global routing
     - 19.7 after global routing
     - not finished
     - not finished
     - stopped in detailed routing (memory exhausted on the machine)
     - the flow of ``make pnr-unit``, timed at global routing by
       ``syn/pnr/signoff.tcl``

Gate-level check
----------------

``make gate`` runs ``dv/gate/tb_gate.sv`` in Icarus on the netlist of the
16-port fabric that ``make synth`` writes, with the ASAP7 cell models of the
flow and the macro models above. Every input is unknown during the first
half of reset, and nothing is initialized. From the third cycle after reset
the testbench checks on every cycle that ``s_axis_tready_o``,
``m_axis_tvalid_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` are known, and
that ``m_axis_tlast_o`` and ``m_axis_tuser_o`` are known while a cell is
valid. It then waits for ``STATUS.INIT_DONE``, sets ``CTRL.ENABLE`` and sends
eight cells from each of the 16 ports, two per (source, destination, class)
flow. Each cell must arrive once, at its destination, with its data, source
and class, no error or gap mark, and in order within its flow. A watchdog of
20,000 cycles ends the run. The cell models are read without their specify
blocks, so the run is a zero-delay functional check.

What was not run
----------------

* ``make pnr`` over the whole of ``PNR_UNITS``. Only the layouts in the
  results table were run, and only ``msf_isched_launch`` finished. Its
  first run, with a minimum input delay of 40 ps, stopped in clock tree
  synthesis (see Constraints).
* ``msf_credit_out`` was stopped by the operating system (signal 9, memory
  exhausted on the shared machine) at 30 percent of the first detailed
  routing pass, after 41 minutes and 4.6 GB. Global routing had finished
  with 11.5 ps of setup slack at WC and 19.7 ps of hold slack at BC. That
  run used the earlier minimum input delay of 40 ps.
* A flat layout of the 16-port fabric, and a layout of the units over the
  leaf budget.
* The gate-level check (``make gate``). The 16-port synthesis that it reads
  did not finish in the time available (see :doc:`timing`), so the
  testbench has not run on a netlist. It was run once on the RTL in
  Verilator: with every flop starting at zero
  (``+verilator+rand+reset+0``) all 128 cells arrived with no error. With
  random initial state (``+verilator+rand+reset+2``) an assertion of
  ``msf_isched_req`` (``a_idle_zero``) fired at the first clock edge,
  because the testbench holds ``rst_ni`` low from time zero, so the reset
  has no falling edge and reaches the units only at that edge. The
  testbench must drive ``rst_ni`` high and then low before the first clock
  edge.
* No IR drop, antenna or KLayout DRC check beyond what the flow reports.
