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
default), and ``NUM_CORES`` sets the threads (4 by default, see Flow
settings). On a shared
machine with two threads, ``msf_credit_out`` (19,436 cells after the flow's
synthesis) reached detailed routing in about 35 minutes and grew to 4.6 GB
in it, so keep to one layout at a time. The run times below were measured
with

.. code-block:: sh

   ulimit -v 7000000
   /usr/bin/time -v make pnr-unit UNIT=msf_om_rows NUM_CORES=2

so that a run which outgrows 7 GB of address space stops instead of
starving the machine. A run stopped that way counts as a failure.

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

The sign-off report also gives, for each check at each corner, the total
negative slack over the violating endpoints. The checker fails when a
report is missing, when a section it needs is absent, or when a line of the
sign-off report does not parse.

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
   * - ``NUM_CORES``
     - 4, unless set in the environment
     - two layouts at a time fill the eight cores of the build machine, and
       pin access and detailed routing, which take most of a run, scale
       with the threads (the runs before this setting used 2)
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
   * - ``DIE_AREA``, ``CORE_AREA``
     - 50 x 50 um die for ``msf_om_rows`` and ``msf_voq_table`` only
     - at 45 percent their core is narrower than the 12 x 38 um that a
       ``fakeregfile_128x64`` takes with its halo, so the floorplan fails
   * - ``DIE_AREA``, ``CORE_AREA``
     - 165 x 165 um die for ``msf_credit_lane``
     - its 6,593 ports need a die perimeter of at least 633 um at the pin
       spacing of the I/O placer, against 480 um at 45 percent, and the
       floorplan at 45 percent also left a strip of rows that the power grid
       could not connect (``PDN-0179``)
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - hold is repaired on global-route parasitics, and the routed wires
       cost a little more at BC (``msf_egress`` ended 0.5 ps short without
       the margin)

Constraints
-----------

Every port of a unit is timed against a neighbouring block that the same
flow lays out. The neighbour's flops are clocked through a tree like this
block's own, which the flow builds 456 to 512 ps deep at WC and 311 to
362 ps deep at BC in ``msf_credit_lane`` (see Clock latency and port
budgets). The port delays therefore count from the clock pin of one
register of the design being laid out rather than from the ideal edge.
After clock tree synthesis the timer takes that pin's latency at each
corner from the built tree, so each corner's budgets follow its own
insertion delay. Before the tree is built the clock is ideal and the
reference pin adds nothing.

.. list-table:: ``syn/constraints.sdc``
   :header-rows: 1

   * - Item
     - Value
   * - clock on ``clk_i``
     - 2,083 ps (480 MHz), 50 ps setup and 20 ps hold uncertainty,
       propagated after clock tree synthesis
   * - reference of every port delay
     - the clock pin of the middle rising-edge register of the design in
       name order (``-reference_pin``), or the ideal edge in a design without
       a register
   * - maximum input and output delay on every data port
     - 625 ps after the reference, 0.3 of the period
   * - minimum input delay on every data port
     - 20 ps after the reference, the 40 ps clock-to-output of a
       neighbouring flop less the skew margin
   * - minimum output delay on every data port
     - -40 ps after the reference, the 20 ps hold time of a neighbouring
       flop plus the skew margin
   * - skew margin
     - 20 ps, for a neighbouring flop clocked ahead of or behind the
       reference register, on top of the hold uncertainty
   * - input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
   * - ``rst_ni`` of a unit
     - timed like a data input in layout, false path in synthesis
   * - ``rst_ni`` of the fabric top
     - false path

The reference register is picked by name so that every run of a design
picks the same one, and ``write_sdc`` keeps the pin in the constraints that
each stage of the flow hands to the next. Any register of the block lies
within the spread of its own tree, 55 ps from the earliest to the latest
late arrival at WC and 51 ps at BC in ``msf_credit_lane``, so a port path that the skew margin and the
hold uncertainty do not cover is left to hold repair. A latency set on a
virtual clock is not used, because it is one number for both corners and
the flow drops it once the clock is propagated.

A unit's reset comes from the synchronizer flop in the fabric top and is
released on a clock edge, so layout times its recovery and removal once the
flow has buffered the net. Synthesis alone leaves it out, because the net
has no buffer tree before placement. At the fabric top the reset port feeds
only the synchronizer, which takes it asynchronously, so the port has no
timing relation to the clock.

Clock latency and port budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The port budgets count from the ideal clock edge, while every flop of a
unit is clocked through its own tree. ``syn/pnr/latency.tcl`` shows how far
apart the two are on a placed unit before any timing repair. Its first run
builds the clock tree from ``3_place.odb`` with the clock tree command and
settings of the flow and saves it as ``4_latency.odb``. Each later run
times one corner on the placement parasitics estimate, because OpenSTA
takes the arrival property of a pin over all loaded corners. Copy
``3_place.odb`` and ``3_place.sdc`` of the unit into the results folder of
a work folder of your own and run, from the top of the repository,

.. code-block:: sh

   flow="make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/pnr/config.mk
     DESIGN_NAME=msf_credit_lane WORK_HOME=$PWD/build/pnr/msf_credit_lane
     run RUN_SCRIPT=$PWD/syn/pnr/latency.tcl"
   $flow RUN_LOG_NAME_STEM=latency_tree
   $flow CORNERS=WC RUN_LOG_NAME_STEM=latency_WC
   $flow CORNERS=BC RUN_LOG_NAME_STEM=latency_BC

The script reports the early and late clock arrival at the register and
macro clock pins (the ``arrival_min_rise`` and ``arrival_max_rise`` pin
properties, and ``report_clock_latency``). It then reports the worst setup
and hold slack twice, first under the constraints that the design was
placed with and then with every port delay taken from the clock pin of the
median register
(``set_input_delay -reference_pin`` and ``set_output_delay
-reference_pin``). The second set keeps the maximum delays and the minimum
output delay, and the minimum input delay becomes 40 ps, the
clock-to-output of a neighbouring flop. On the shared machine the tree
took 30 seconds and each corner about 2.5 minutes, all under 0.6 GB.

The flow writes no database when clock tree synthesis fails, so for
``msf_credit_lane`` the script rebuilt the tree from the placement of the
failed ``make pnr-unit UNIT=msf_credit_lane`` run on the present RTL. It
has the same 212 clock buffers and one delay buffer as that run.

.. list-table:: Late clock arrival in ``msf_credit_lane`` before repair (ps)
   :header-rows: 1

   * - Clock pins
     - WC, lowest, median and highest
     - BC, lowest, median and highest
   * - 2,649 registers
     - 456.2, 474.1, 511.6
     - 310.8, 326.7, 362.0
   * - 84 macros
     - 389.0, 487.8, 554.3
     - 319.3, 369.4, 427.1

The early arrivals, which hold checks use, are 14 to 32 ps lower. At WC
the tree is about three times as deep as the 150 ps that a minimum input
delay of 200 ps from the ideal edge allows for at the slow corner. The worst hold path into the write
data registers runs from ``sent_i[220]`` to ``crd_wdata_q[220]``. At WC its
data arrives at 294.2 ps and the clock of the register at 511.2 ps, so it
misses hold by 260.0 ps. At BC the data arrives at 244.5 ps and the clock
at 361.5 ps, and the miss is 147.5 ps.

.. list-table:: Worst slack of ``msf_credit_lane`` before repair (ps)
   :header-rows: 1

   * - Port delays
     - Check
     - WC, failing endpoints
     - BC, failing endpoints
   * - from the ideal edge, 200 ps minimum input delay
     - setup
     - -170.0 at ``snap_budget_o[121]``, 106
     - 327.9, none
   * - from the ideal edge, 200 ps minimum input delay
     - hold
     - -271.9 at ``RESETN`` of ``topup_o[27]``, 2,838
     - -147.5 at ``crd_wdata_q[220]``, 4,519
   * - from the median register clock pin
     - setup
     - -98.5 at ``crd_o[4]``, 3
     - 327.9, none
   * - from the median register clock pin
     - hold
     - -23.9 at a register file write data pin, 144
     - -113.3 at a register file write data pin, 1,987
   * - from the median register clock pin
     - hold of port paths only
     - 18.5 from inputs, 95.4 to outputs
     - 1.9 from inputs, 19.7 to outputs

With the ports timed from the ideal edge, 2,694 of the 2,838 endpoints that miss hold
at WC and 2,532 of the 4,519 at BC are fed from input ports, because their
data leaves the neighbour 200 ps after the ideal edge and the capturing
flop is clocked 310 to 510 ps after it. The registered outputs miss setup
at WC for the opposite reason. Timed from the median register clock pin,
no port path into or out of a register fails either check at either
corner. Two groups fail with both sets of port delays, so new port budgets
alone do not close the unit without repair.

* ``crd_o`` is encoded from ``word0_i`` and ``word1_i`` without a register
  in between, so that path must fit between two port budgets of 625 ps and
  misses setup by 98.5 ps at WC.
* The write data of the register file macros misses hold. The macro branch
  of the tree has long wires (286 um to a sink on average), which do not
  speed up at BC as the buffers do, so a macro clock pin can be clocked
  120 ps after the flop that writes it. The fake macros add a hold time of
  50 ps from their typical-corner model.

OpenSTA accepts ``-reference_pin`` on both commands, and ``write_sdc``
keeps it (on the credit lane a file written with it and read back gave the
same worst hold slack into ``crd_wdata_q`` at both corners). The port
budgets of ``syn/constraints.sdc`` are built on this (see Constraints). The
lane now registers ``crd_o``, and the RAM wrappers launch the macro write
pins on the falling edge (see RAM macros).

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

The wrappers launch the write pins of every macro from flops on the
falling edge of the clock: the write enable, address and data of a register
file, and the write data of an SRAM. The clock tree reaches the macro
clock pins up to 120 ps after the flops that drive them, because the macro
branch has long wires that do not speed up at BC as the buffers do (see
Clock latency and port budgets). A write pin driven from the rising edge
then misses hold at BC by up to 113 ps on hundreds of bits. Launched on the
falling edge, every write pin changes half a cycle away from the macro
edge, so hold is met by about 1,000 ps and setup keeps half a cycle, while
the word is still written at the same rising edge. The address, chip
enable and write enable of an SRAM are shared with the read and stay on
the rising edge, where hold repair buffers their few bits. The falling-edge
launch leaves half a cycle for the logic in front of the write port, so a
write port whose data comes through more logic than that sets the wrapper
parameter ``WRITE_FALL`` to 0 and keeps the rising-edge launch, with hold
repaired at the macro pins. ``make ram-map`` checks the wrappers with the
falling-edge flops against the behavioural array, and the same testbench
with ``WRITE_FALL`` at 0 passed as well (run by hand, outside the target).

The platform gives only layout views and timing for these macros, so
``rtl/macros`` holds a simulation model of each. The models assume what a
compiled SRAM normally does and what the wrappers rely on: the read data
holds its value through writes and idle cycles, and a register file read in
the cycle of a write to the same word returns the old word. A real SRAM
without an output latch would need a hold register behind each wrapper.
The fake macros are characterized at the typical corner only, so their
timing is the same at WC and BC.

Registered outputs
------------------

Every output of a unit that is laid out alone should leave a flop, so that
the neighbour's budget starts at a clean clock-to-output. ``make
pnr-outputs`` elaborates each unit of ``PNR_UNITS`` as layout reads it,
traces every output bit to its driver and writes the ports with a bit that
is not driven by a flop, a macro or a registered memory read to
``build/outputs/outputs.tsv`` (``syn/outputs.sh``, ``syn/outputs.py``). A
unit that does not elaborate fails the target.

``crd_o`` and ``fold_vld_o`` of ``msf_credit_lane``, ``ret_vld_o`` of
``msf_isched_launch`` and ``snap_om_o`` of ``msf_isched_req`` now come
from flops, with no change of cycle at the port. The ports below are still
driven through logic. In ``msf_credit_lane`` these are the store reads
behind the clear mask and the forward select (``row_o``, ``allow0_o``,
``snap_base_o``, ``snap_sent_o``), input ports selected by IM or phase
(``hold_o``, ``snap_budget_o``, ``snap_pend_o``, ``ret_o``,
``hold_clr_o``, ``range_err_o``), and table selects of registers
(``snap_dst_o``, ``snap_entry_o``, ``snap_ptr_o``). Registering any of
them moves a hand-over between two units by a cycle, so each needs its own
change of the pipeline. The other units were not read for the cause.

.. list-table:: Outputs not straight from a flop (``make pnr-outputs``)
   :header-rows: 1

   * - Unit
     - Port, bits through logic of all bits
   * - ``msf_credit_out``
     - ``grant_cls_o`` 2 of 2, ``grant_o`` 1 of 1, ``grant_src_o`` 6 of
       6, ``park_o`` 1 of 1, ``park_src_o`` 6 of 6
   * - ``msf_egress``
     - ``ev_o`` 5 of 5, ``m_axis_tdata_o`` 256 of 256, ``m_axis_tuser_o``
       10 of 16, ``m_axis_tvalid_o`` 1 of 1
   * - ``msf_om_rows``
     - ``corr_o`` 1 of 1, ``fatal_o`` 1 of 1, ``row_o`` 7 of 7
   * - ``msf_voq_table``
     - ``corr_o`` 1 of 1, ``rdata_o`` 10 of 10, ``uncorr_o`` 1 of 1
   * - ``msf_isched_table``
     - ``rdata_o`` 24 of 24
   * - ``msf_regs``
     - ``irq_o`` 1 of 1
   * - ``msf_credit_lane``
     - ``allow0_o`` 384 of 384, ``hold_clr_o`` 8 of 8, ``hold_o`` 8 of 8,
       ``range_err_o`` 1 of 1, ``ret_o`` 72 of 72, ``row_o`` 960 of 960,
       ``snap_base_o`` 480 of 480, ``snap_budget_o`` 128 of 128,
       ``snap_dst_o`` 6 of 6, ``snap_entry_o`` 4 of 4, ``snap_pend_o`` 8
       of 8, ``snap_ptr_o`` 3 of 3, ``snap_sent_o`` 480 of 480
   * - ``msf_credit_build``
     - ``sent_o`` 480 of 480
   * - ``msf_om_aq``
     - ``corr_o`` 1 of 1, ``fatal_o`` 1 of 1, ``head_vld_o`` 1 of 1
   * - ``msf_isched_ctr``
     - ``block_o`` 1 of 1, ``clr_o`` 1 of 1, ``inc_o`` 1 of 1,
       ``rd_voq_o`` 3 of 8, ``rx_req_inc_o`` 32 of 32, ``rx_req_o`` 384
       of 384, ``snap_iret_o`` 96 of 96, ``snap_iuse_o`` 96 of 96,
       ``snap_req_o`` 384 of 384, ``snap_ret_o`` 384 of 384, ``visit_o``
       1 of 1
   * - ``msf_alloc_occ``
     - ``col_o`` 384 of 384, ``rows_o`` 384 of 384
   * - ``msf_om_alloc``
     - ``pick_bank_o`` 32 of 32
   * - ``msf_om_ctrl``
     - ``aq_push_cnt_o`` 32 of 32, ``aq_push_entry_o`` 1472 of 1472,
       ``next_lead_o`` 64 of 64, ``rd_en_o`` 16 of 16, ``rd_row_o`` 112
       of 112, ``read_free_o`` 16 of 16, ``row_push_o`` 16 of 16,
       ``row_push_row_o`` 112 of 112, ``store_hdr_o`` 144 of 536,
       ``wr_row_o`` 112 of 112, straight from an input
   * - ``msf_isched_credit_rx``
     - ``change_row_o`` 352 of 352, ``open_clr_o`` 256 of 256
   * - ``msf_isched_meter``
     - ``add_o`` 1 of 1, ``add_val_o`` 11 of 11, ``add_voq_o`` 8 of 8

The other units of ``PNR_UNITS`` (``msf_ingress_rx``, ``msf_alloc_port``,
``msf_vomq_bank``, ``msf_voq_mgr``, ``msf_clos_xbar_slice``,
``msf_stats_acc``, ``msf_isched_launch`` and ``msf_isched_req``) drive
every output from a flop.

Results
-------

``PNR_UNITS`` in ``syn/syn.mk`` lists every unit that ``make synth`` puts
under the leaf budget of 40,000 cells at ``CFG_64``. A unit above the budget
is laid out through its leaf modules: the ingress scheduler as
``msf_isched_*``, the slot allocator as ``msf_alloc_port`` and
``msf_alloc_occ``, the credit scheduler as ``msf_credit_lane``,
``msf_credit_build`` and ``msf_credit_out``, the statistics as
``msf_stats_acc``, the crossbar as ``msf_clos_xbar_slice``, and the OM as
its row, queue, data, allocator and control blocks. Leaves that miss the
budget or the clock (the known-issues list names them) stay out of the
list until they are fixed.

.. list-table:: Layout results at 2,083 ps
   :header-rows: 1

   * - Design
     - Cells after synthesis
     - Cells placed, macros
     - Area (um2), cells and macros
     - Setup slack WC, BC (ps)
     - Hold slack WC, BC (ps)
     - Total negative slack, setup and hold (ps)
     - Unrouted nets
     - Router violations
     - Result
     - Measured by
   * - ``msf_isched_launch``
     - 1,831
     - not recorded
     - not recorded
     - 465.2, 648.2
     - 41.1, 15.4
     - 0, 0
     - 0 of 3,307
     - 0
     - pass
     - ``make pnr-unit UNIT=msf_isched_launch``
   * - ``msf_om_rows``
     - 233
     - 867, 1
     - 62 and 281
     - 762.1, 984.0
     - 66.4, 18.5
     - 0, 0
     - 0 of 454
     - 0
     - pass
     - ``make pnr-unit UNIT=msf_om_rows``
   * - ``msf_voq_table``
     - 306
     - 966, 2
     - 69 and 562
     - 209.5, 522.7
     - 90.8, 29.7
     - 0, 0
     - 0 of 660
     - 0
     - pass
     - ``make pnr-unit UNIT=msf_voq_table``
   * - ``msf_ingress_rx``
     - 5,318
     - not recorded, none
     - 855 (design area, 51 percent utilization)
     - 837.9, 1,135.1
     - 43.8, 24.2
     - 0, 0
     - 0 of 6,928
     - 0
     - pass
     - ``make pnr-unit UNIT=msf_ingress_rx``
   * - ``msf_egress``
     - 3,577
     - 5,573, 9
     - 605 and 1,277
     - 156.5, 584.9
     - 35.3, 15.1
     - 0, 0
     - 0 of 5,707
     - 0
     - pass
     - ``make pnr-unit UNIT=msf_egress``
   * - ``msf_egress``, without the hold margin
     - 3,577
     - 5,337, 9
     - 587 and 1,277
     - 157.3, 584.1
     - 35.0, -0.5 (one endpoint)
     - 0, -0.5 at BC
     - 0 of 5,471
     - 0
     - fail, hold at BC
     - ``make pnr-unit UNIT=msf_egress``
   * - ``msf_om_aq``
     - 23,869
     - 24,023, none, after clock tree synthesis
     - 3,325 and none, after clock tree synthesis
     - 165.6 at the worse corner after clock tree synthesis
     - 20.7 at the worse corner after clock tree synthesis
     - not finished
     - not finished
     - not finished
     - stopped in global routing
     - ``make pnr-unit UNIT=msf_om_aq``
   * - ``msf_credit_out``
     - 19,436
     - not recorded
     - not recorded
     - 11.5 at WC after global routing
     - 19.7 at BC after global routing
     - not finished
     - not finished
     - not finished
     - stopped in detailed routing (memory exhausted on the machine)
     - the flow of ``make pnr-unit``, timed at global routing by
       ``syn/pnr/signoff.tcl``
   * - ``msf_alloc_port``
     - 3,799
     - 4,650, none
     - 508 and none
     - 293.7, 917.4
     - 49.6, 18.4
     - 0, 0
     - 0 of 4,713
     - 0
     - pass
     - ``make pnr-unit UNIT=msf_alloc_port``
   * - ``msf_alloc_occ``
     - 4,836
     - 6,525, none
     - 683 and none
     - 473.4, 640.3
     - 52.4, 18.1
     - 0, 0
     - 0 of 6,600
     - 0
     - pass
     - ``make pnr-unit UNIT=msf_alloc_occ``
   * - ``msf_isched_table``
     - 193
     - 1,169, 4
     - 64 and 1,124
     - 886.6, 1,035.8
     - 81.4, 31.9
     - 0, 0
     - 0 of 828
     - 0
     - pass
     - ``make pnr-unit UNIT=msf_isched_table``
   * - ``msf_regs``
     - 9,293
     - not recorded, none
     - 1,691 (design area, 54 percent utilization)
     - 618.0, 1,060.6
     - 36.1, 16.7
     - 0, 0
     - 0 of 13,995
     - 0
     - pass, 33 minutes and 4.2 GB with two threads
     - ``make pnr-unit UNIT=msf_regs``
   * - ``msf_credit_out``
     - 16,120
     - not recorded, none
     - 2,143 (design area, 49 percent utilization)
     - 23.9, 439.5
     - 58.1, 17.9
     - 0, 0
     - 0 of 18,315
     - 0
     - pass, 34 minutes and 6.0 GB with three threads
     - ``make pnr-unit UNIT=msf_credit_out``
   * - ``msf_stats_acc``
     - 18,926
     - not recorded
     - 2,932 (design area, 50 percent utilization)
     - 645.6, 1,052.3
     - 52.5, 20.3
     - 0, 0
     - 0 of 22,476
     - 0
     - pass, 56 minutes and 6.8 GB with two threads
     - ``make pnr-unit UNIT=msf_stats_acc``
   * - ``msf_isched_credit_rx``
     - 27,219
     - not recorded
     - 4,608 (design area, 48 percent utilization)
     - 44.8, 695.0
     - 78.7, 19.5
     - 0, 0
     - 0 of 31,151
     - 0
     - pass, 65 minutes and 9.1 GB with three threads
     - ``make pnr-unit UNIT=msf_isched_credit_rx``
   * - ``msf_credit_lane``
     - 15,815
     - not recorded, 42
     - not recorded
     - 2.8 at the worse corner after setup repair in clock tree synthesis
     - -305.0 before and -232.4 after hold repair in clock tree synthesis,
       both with the 20 ps repair margin
     - hold -307,702 before repair, with the margin
     - not finished
     - not finished
     - fail, hold in clock tree synthesis (see below)
     - ``make pnr-unit UNIT=msf_credit_lane``
   * - ``msf_credit_lane``, store writes registered, 165 x 165 um die
     - 20,723
     - not recorded, 42
     - not recorded
     - -63.4 at the worse corner after setup repair in clock tree synthesis
     - -271.9 before and -157.7 after hold repair in clock tree synthesis
     - hold -208,879 after repair
     - not finished
     - not finished
     - fail, hold repair stopped at its buffer limit (see Clock latency and
       port budgets)
     - ``make pnr-unit UNIT=msf_credit_lane``
   * - ``msf_voq_mgr``
     - 23,149
     - not recorded
     - not recorded
     - -191.7 at the worse corner after setup repair in clock tree synthesis
     - -663.7 before and -492.9 after hold repair in clock tree synthesis
     - hold -347,751 after repair
     - not finished
     - not finished
     - fail, hold repair stopped at its buffer limit
     - ``make pnr-unit UNIT=msf_voq_mgr``
   * - ``msf_credit_lane``, 45 percent utilization
     - 15,815
     - not placed, 42
     - none
     - not timed
     - not timed
     - not finished
     - not finished
     - not finished
     - fail, power grid (``PDN-0179``)
     - ``make pnr-unit UNIT=msf_credit_lane``
   * - ``msf_credit_lane``, 40 percent utilization
     - 15,815
     - not placed, 42
     - none
     - not timed
     - not timed
     - not finished
     - not finished
     - not finished
     - fail, pin placement (``PPL-0024``)
     - ``make pnr-unit UNIT=msf_credit_lane``
   * - ``msf_credit_build``
     - 21,745
     - 25,789, none, after global routing
     - 2,889 and none, after global routing
     - 1.5 at the worse corner after global routing
     - 20.9 at the worse corner after global routing
     - 0, 0 after global routing
     - not finished
     - not finished
     - stopped in detailed routing (memory exhausted on the machine)
     - ``make pnr-unit UNIT=msf_credit_build``, figures from the flow's
       global routing metrics
   * - ``msf_isched_req``
     - 30,383
     - not finished
     - not finished
     - not timed
     - not timed
     - not finished
     - not finished
     - not finished
     - stopped in global routing
     - ``make pnr-unit UNIT=msf_isched_req``
   * - ``msf_clos_xbar_slice``
     - 11,980
     - not finished
     - not finished
     - not timed
     - not timed
     - not finished
     - not finished
     - not finished
     - stopped in detailed routing
     - ``make pnr-unit UNIT=msf_clos_xbar_slice``

``msf_credit_lane`` misses hold for a reason in its RTL. The write data of
its request store (``req_wdata``) comes from the port ``row1_i`` through one
gate into the register-file macros, with no flop between. After clock tree
synthesis the clock reaches those macros 412 ps after ``clk_i`` at BC, while
the data may change 200 ps after the edge (the minimum input delay) plus
about 40 ps of logic, so 2,216 endpoints miss hold, the worst by 305.0 ps
with the 20 ps repair margin (total -307,702 ps). Hold repair stopped at the
flow's buffer limit after 5,522 buffers, with the worst endpoint still at
-232.4 ps. The endpoint figures are from the flow's clock tree log, and the
412 ps and the path through ``row1_i`` from a timing report of the same
placed design after clock tree synthesis without repair, run outside
``make pnr-unit``. Registering the write data of the store in front of the
macros removes these paths. The die of this unit is set by hand (see Flow
settings), and its last run continued from a floorplan and pin placement
that the flow had made with the same die given on the command line.

Runs with the present constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below use the port delays from a register clock pin, the
registered ``crd_o`` of the credit lane and the falling-edge write pins of
the RAM wrappers, with ``NUM_CORES=2``.

.. list-table:: Layout results with the present constraints at 2,083 ps
   :header-rows: 1

   * - Design
     - Cells after synthesis
     - Setup slack WC, BC (ps)
     - Hold slack WC, BC (ps)
     - Total negative slack, setup and hold (ps)
     - Unrouted nets
     - Router violations
     - Result
     - Measured by
   * - ``msf_credit_lane``
     - 22,952
     - no violation at the worse corner in clock tree synthesis
     - -16.9 before and 20.0 after hold repair in clock tree synthesis, with the 20 ps margin
     - hold -331.8 before repair, with the margin
     - not finished
     - not finished
     - fail, global routing congestion (``GRT-0116``, see below)
     - ``make pnr-unit UNIT=msf_credit_lane``, figures from the flow's
       clock tree log
   * - ``msf_voq_mgr``
     - 21,715
     - -532.6 before and -475.9 after setup repair in clock tree synthesis,
       at the worse corner, 17 endpoints left
     - -225.3 before hold repair in clock tree synthesis, 830 endpoints,
       and -205.3 when the run was stopped, both with the 20 ps margin
     - setup -51,352 after repair
     - not finished
     - not finished
     - fail, setup of the falling-edge write data (hold repair not
       finished)
     - ``make pnr-unit UNIT=msf_voq_mgr``
   * - ``msf_vomq_bank``
     - 11,694
     - no violation in clock tree synthesis, 179.8 at the worse corner after
       global routing
     - -27.4 before and 20.0 after hold repair in clock tree synthesis, with
       the 20 ps margin, and 20.2 at BC after global routing
     - hold -2,226 before repair, with the margin, and 0, 0 after global
       routing
     - not finished
     - 1,623 at 60 percent of the first optimization pass when stopped
     - not finished, in detailed routing at 8.3 GB
     - ``make pnr-unit UNIT=msf_vomq_bank``, figures from the flow's clock
       tree log and global routing report
   * - ``msf_egress``, falling-edge write pins
     - 4,950
     - -348.3, 27.7
     - 55.5, 20.1
     - setup -348.3, hold 0
     - 0 of 6,940
     - 0
     - fail, setup at WC from ``om_i`` to the falling-edge write enable of
       the beat RAM
     - ``make pnr-unit UNIT=msf_egress``
   * - ``msf_egress``, rising-edge write pins (``WRITE_FALL`` 0)
     - 4,950
     - not timed
     - -12.6 after 1,281 hold buffers in clock tree synthesis, at the
       write data of the beat RAM
     - hold -656.4 after repair
     - not finished
     - not finished
     - fail, hold repair stopped at the buffer limit (``RSZ-0060``)
     - ``make pnr-unit UNIT=msf_egress``

``msf_egress`` was laid out on its present RTL, with the 24-cell queue and
the pace report, in both launches of the RAM write pins. With the
falling-edge launch every net routed and only the write enable of the beat
RAM misses setup at WC, by 348.3 ps, because it comes from ``om_i`` through
the header decode and check, which do not fit the half cycle. With the
rising-edge launch the write data of the beat RAM, which comes straight
from ``om_i``, misses hold at the macro pins, and repair stopped at the
buffer limit. A launch of the data and address on the falling edge and of
the enable on the rising edge would meet both, and the RAM wrappers do not
offer it yet. The RTL keeps the falling-edge launch, the better of the two.

In ``msf_credit_lane`` clock tree synthesis found no setup violation and 640
endpoints that missed hold with the 20 ps margin, the worst by 16.9 ps at a
read address of a register file, against 4,782 endpoints and -271.9 ps in
the run before. Hold repair closed them with 937 buffers, where the run
before stopped at the flow's buffer limit after 6,456. Global routing then
failed on congestion (``GRT-0116``) after 2 hours and 10 minutes of the
run, at 1.3 GB. After the 30 extra iterations of its first round it dropped
the clock's routing rule and ran 30 more, and its final report still had
3,275 congested grid cells and a total overflow of 7,711 tracks, around the
nets of the ports (``row1_i``, ``snap_sent_o``) and of the store read data.
The 165 x 165 um die that the 6,593 ports need also holds the
42 register files and the 22,952 cells of the flow's synthesis, so the lane
is now limited by routing rather than by timing.

``msf_vomq_bank`` closed hold in clock tree synthesis with 820 buffers at
45 percent utilization and a placement density of 0.60, where an earlier
run put 2,814 buffers at the write data of its macros and could not
legalize them (see What was not run). Its detailed routing did not finish,
and needs more than 8.3 GB.

``msf_voq_mgr`` misses setup at the falling-edge write data of its VOQ head
table (``u_head``), 532.6 ps short before repair. Its write data is the read
of the link table, decoded and encoded again, which fits a whole cycle but
not the half cycle that the falling-edge flops leave. Its worst hold
endpoint, the output register of ``deq_o[169]``, which is fed from the cell
read registers (``d3_beat_q`` and ``d4_beat_q``), stayed at -205.3 ps
through the first 361 hold buffers, and its cause was not analysed. The falling-edge
launch therefore suits a write port whose data comes from a flop or a port,
as in the credit lane stores and the VOMQ bank. A table whose write data
comes through logic (``msf_voq_table``) needs the rising-edge launch and
hold repair at its macro pins, which ``WRITE_FALL`` at 0 selects. The
run did not go on past clock tree synthesis.

The runs up to ``msf_alloc_occ`` were made before the sign-off report gave
the total negative slack. Their totals follow from the worst slack, which
is zero or more except at the one failing endpoint of ``msf_egress``
without the hold margin.

Cells placed are the standard cells of the finished layout, including tap
cells, tie cells and the buffers that timing repair adds, and excluding
filler. The flow's synthesis keeps arrays under 1,024 bits as flops, so its
cell count can be far above the block figure of :doc:`timing`, which counts
every RAM as a black box (``msf_om_aq`` has 3,570 cells there and 23,869
here).

.. list-table:: Run time and memory
   :header-rows: 1

   * - Design
     - Wall time
     - Peak memory
     - Measured by
   * - ``msf_isched_launch``
     - 48 minutes
     - not recorded
     - ``make pnr-unit UNIT=msf_isched_launch``
   * - ``msf_om_rows``
     - 12.5 minutes
     - 1.29 GB
     - ``/usr/bin/time -v make pnr-unit UNIT=msf_om_rows``
   * - ``msf_voq_table``
     - 23.9 minutes
     - 1.59 GB
     - ``/usr/bin/time -v make pnr-unit UNIT=msf_voq_table``
   * - ``msf_egress``
     - 57.5 minutes
     - 2.47 GB
     - ``/usr/bin/time -v make pnr-unit UNIT=msf_egress``
   * - ``msf_egress``, without the hold margin
     - 33 minutes in the flow, sign-off not timed
     - 2.5 GB in detailed routing, from the flow's own log
     - ``make pnr-unit UNIT=msf_egress``
   * - ``msf_om_aq``
     - 52 minutes when stopped
     - 0.71 GB up to then, from the flow's own log
     - ``make pnr-unit UNIT=msf_om_aq``
   * - ``msf_alloc_port``
     - 68.5 minutes
     - 2.05 GB in detailed routing, from the flow's own log
     - ``make pnr-unit UNIT=msf_alloc_port``
   * - ``msf_alloc_occ``
     - 46.0 minutes
     - 3.04 GB
     - ``/usr/bin/time -v make pnr-unit UNIT=msf_alloc_occ``
   * - ``msf_isched_table``
     - 16.3 minutes
     - 1.56 GB, from the flow's own log
     - ``make pnr-unit UNIT=msf_isched_table``
   * - ``msf_credit_lane``
     - about 27 minutes of flow steps up to the failure, of which 12 in
       the floorplan
     - 0.79 GB, from the flow's own log
     - ``make pnr-unit UNIT=msf_credit_lane``
   * - ``msf_credit_lane``, 45 percent utilization
     - 6.5 minutes up to the failure
     - below 0.5 GB, from the flow's own log
     - ``make pnr-unit UNIT=msf_credit_lane``
   * - ``msf_credit_build``
     - 83 minutes when stopped, of which 31 in detailed routing
     - 6.54 GB in detailed routing, from the flow's own log
     - ``make pnr-unit UNIT=msf_credit_build``
   * - ``msf_isched_req``
     - 61 minutes when stopped, of which 9.4 in synthesis
     - 4.78 GB in synthesis, from the flow's own log
     - ``/usr/bin/time -v make pnr-unit UNIT=msf_isched_req``
   * - ``msf_clos_xbar_slice``
     - 45 minutes when stopped
     - 4.16 GB resident in detailed routing when stopped
     - ``/usr/bin/time -v make pnr-unit UNIT=msf_clos_xbar_slice``

The machine was shared with other jobs, at a load average between 14 and
24 on eight cores for the earlier runs and between 6 and 26 for the runs
from ``msf_alloc_port`` on, so the wall times are long for the cell counts.
The runs measured with ``/usr/bin/time`` also ran under ``ulimit -v
7000000``. Two layouts ran at a time, and three for 12 minutes while
``msf_credit_lane`` was placed. ``msf_om_aq`` had spent 31 minutes in global
routing, still in its pin access, when it was stopped to leave time for the
other layouts, so it has no result.

``msf_isched_req`` has 30,383 cells after the flow's synthesis, against
11,447 in :doc:`timing`. It was in global routing after 61 minutes and was
stopped, because at that pace it would have run well past 70 minutes.
``msf_clos_xbar_slice`` was in the first pass of detailed routing, at 40
percent with 2,255 violations open, when it was stopped after 45 minutes.
Together with ``msf_credit_build`` beside it, it then held 9.8 GB, over the
8 GB that the layouts may take on this machine.

Gate-level check
----------------

``make gate`` synthesizes the 16-port fabric with its unit hierarchy kept
(``dv/gate/synth.sh``) and runs ``dv/gate/tb_gate.sv`` in Icarus on that
netlist, with every standard cell replaced by a lean primitive built from
its Liberty function and with the macro models above. A flat synthesis of
the fabric does not finish on this machine (see :doc:`timing`), so the
netlist is built as follows.

#. Yosys reads the RTL with ``read_slang --keep-hierarchy``. The frontend
   gives every instance a module of its own, 4,686 below the top.
#. ``dv/gate/share_modules.py`` merges the modules whose elaborated text is
   the same once their internal names are numbered in order, and points
   every instance at the one copy that is kept. 116 modules remain, one
   for each distinct parameter set of a unit (``msf_egress`` once for its
   16 instances, ``msf_om_slice`` four times for its 72).
#. Each kept module is mapped on its own with the libraries, dont-use list
   and commands of ``make synth`` (``dfflibmap``, then ``abc`` at 2,083 ps),
   except that plain wires stay assignments instead of ``BUFx2`` cells.

Because each module is mapped alone, no logic is optimized across a unit
boundary, so the netlist holds somewhat more cells than a flat synthesis
would. Every Yosys, Icarus and simulator run of the check is capped with
``ulimit -v`` at ``GATE_MEM_KB`` (9,000,000 kB by default), so a run that
outgrows the machine fails instead of starving the jobs beside it.

.. list-table:: Gate-level netlist of the 16-port fabric
   :header-rows: 1

   * - Step
     - Figure
     - Measured by
   * - synthesis
     - 16 minutes, 4.5 GB peak
     - ``bash dv/gate/synth.sh build/gate/synth`` under ``/usr/bin/time -v``
   * - cells of the fabric, every instance counted
     - 3,708,273, of which 428,124 flops, 293,296 buffers and 2,183 macros
     - ``stat`` at the end of ``dv/gate/synth.sh``


Lean cell primitives
~~~~~~~~~~~~~~~~~~~~

The ASAP7 Verilog models of the flow, with their timing checks and the
extra gates that serve them, need 10 to 14 kB of Icarus memory per cell,
which for the fabric comes to 37 to 52 GB. ``dv/gate/run.sh`` therefore
builds its own models at run time in ``build/gate`` and never copies a PDK
file into the repository.

#. ``dv/gate/lean_cells.py`` reads the function of every cell that the
   netlist uses from the slow-corner Liberty files. Each output of a
   combinational cell becomes a user-defined primitive whose table lists
   every combination of 0, 1 and x on its inputs, evaluated as the Verilog
   operators would. Each flop becomes one sequential primitive from its
   ``ff`` group: the clock edge loads the next state, and clear and preset
   act as levels, with the cell's own rule when both are asserted.
#. Yosys splits every vector below the top into single-bit nets
   (``splitnets``, with ``-ports`` on every module but the top, whose
   ports the testbench connects). Icarus builds a part select for every
   vector bit that a cell reads or drives, and the split lowered the
   compile's memory at the end of elaboration from 5.2 GB to 4.6 GB. No
   cell is added or removed.
#. ``dv/gate/lean_cells.py`` replaces every cell instance of the split
   netlist by instances of its primitives on the same nets. Tie cells
   become constant assignments. Nothing else in the netlist changes.

Two checks prove the substitution before the fabric runs, and each writes
its own result (``build/results/gate/lean_cells`` and
``build/results/gate/lean_units``).

* Every cell used is checked against its PDK model in Icarus. A
  combinational cell is driven through every combination of 0, 1 and x on
  its inputs. A flop is driven for 4,000 steps that change one input at a
  time, the clock between 0 and 1 and every other input at random, with x
  allowed in the last 1,000 steps. The check fails on any difference,
  except that the lean model may give x where the PDK model gives a known
  value.
* ``dv/gate/unit_bench.py`` picks a few small units that together use every
  cell type of the fabric. Each goes through the same splitting and
  inlining as the fabric with itself as the top, and runs for 200 cycles of
  random inputs (unknown in the first two) from the same seed, once on the
  PDK models and once on the lean primitives. The two output traces must be
  identical.

.. list-table:: Checks of the lean primitives
   :header-rows: 1

   * - Check
     - Result
     - Measured by
   * - 45 cell types of the fabric netlist against their PDK models
     - pass, no difference, and 68 steps where only the lean
       ``DFFASRHQNx1_ASAP7_75t_R`` is x, all with x on ``RESETN`` or
       ``SETN``
     - ``make gate`` (``dv/gate/run.sh``)
   * - ``msf_rr_arb__0``, ``msf_rr_arb__2``, ``msf_voq_table__2``,
       ``msf_alloc_port``, ``msf_isched_cred`` and ``msf_credit_lane__1``
     - pass, identical traces
     - ``make gate`` (``dv/gate/run.sh``)

The lean flop with both clear and preset gives x when either is unknown,
while the PDK model keeps its state where the two outcomes agree. That is
the only difference found. It can only add unknowns, so the lean run may
report an unknown control output that the PDK models would not, and the
reverse was seen in neither check. The clock of the fabric is never unknown
after time zero, and the check never drives it unknown, so the lean
primitives make a clock edge to or from x load x without comparing that
case.

.. list-table:: Icarus memory per cell
   :header-rows: 1

   * - Models
     - Compile
     - Simulation
     - Measured by
   * - PDK cell models
     - 10 to 14 kB per cell above a base of 404 MB
     - not measured
     - ``iverilog -s <unit>`` on ``msf_stats``, ``msf_om_ctrl`` and
       ``msf_isched_elig`` under ``/usr/bin/time``
   * - lean primitives, vectors kept
     - 1.8 kB per cell above a base of 434 MB
     - 0.9 kB per cell
     - ``msf_om`` (250,367 cells) and ``msf_isched_req`` (16,269 cells)
       with the ``dv/gate/unit_bench.py`` testbench under ``/usr/bin/time``
   * - lean primitives, vectors split, whole fabric
     - 7.48 GB for 3,706,090 cells, 2.0 kB per cell
     - 3.5 GB, 0.95 kB per cell
     - ``dv/gate/run.sh`` with ``GATE_MEM_KB=14000000``

The testbench starts every input unknown during the first half of reset and
initializes nothing. It drives ``rst_ni`` high and then low before the first
clock edge, so the reset has a falling edge. From the third cycle after
reset it checks on every cycle that ``s_axis_tready_o``,
``m_axis_tvalid_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` are known, and
that ``m_axis_tlast_o`` and ``m_axis_tuser_o`` are known while a cell is
valid. It then waits for ``STATUS.INIT_DONE``, sets ``CTRL.ENABLE`` and sends
eight cells from each of the 16 ports, two per (source, destination, class)
flow. Each cell must arrive once, at its destination, with its data, source
and class, no error or gap mark, and in order within its flow. A watchdog of
20,000 cycles ends the run. The lean primitives carry no delay, so the run
is a zero-delay functional check. ``dv/gate/run.sh`` writes
``build/results/gate/fabric_16``, which reads ``pass`` only when the
netlist exists, both checks of the primitives pass, the netlist compiles
within the memory cap and the testbench ends with ``PASS``. It refuses to
start the compile while the machine has less memory available than the cap.

.. list-table:: Runs of the gate-level test on the 16-port netlist
   :header-rows: 1

   * - Netlist form and memory cap
     - Result
     - Measured by
   * - lean primitives, vectors kept, 7 GB
     - compile stopped at the cap in the Icarus code generator after 423 s
     - ``dv/gate/run.sh`` with ``GATE_MEM_KB=7000000``
   * - lean primitives, vectors split, 7 GB
     - compile stopped by the operating system at 4.6 GB, when the shared
       machine ran out of memory
     - the compile command of ``dv/gate/run.sh`` under ``ulimit -v 7000000``
   * - lean primitives, vectors split, 7 GB
     - compile stopped at the cap in the Icarus code generator after 351 s
     - ``dv/gate/run.sh`` with ``GATE_MEM_KB=7000000``
   * - lean primitives, vectors split, 14 GB, started with 18 GB available
     - compile 410 s and 7.48 GB peak, simulation 38 minutes and 3.5 GB
       peak, fail (see below)
     - ``dv/gate/run.sh`` with ``GATE_MEM_KB=14000000``
   * - the same netlist with the corrected testbench, 9 GB
     - compile 475 s and 7.48 GB peak, simulation 2,446 s and 3.5 GB peak,
       pass (128 cells, 0 errors)
     - ``dv/gate/run.sh`` with ``GATE_MEM_KB=9000000``
   * - a netlist of the RTL of commit e5df769 (3,706,657 cells), 9 GB
     - compile 436.8 s and 7.54 GB peak, simulation 2,898 s and 3.5 GB peak,
       pass (128 cells, 0 errors)
     - ``make gate``
   * - a netlist of the RTL of commit c2ae608 (3,751,846 cells, 288,722
       cell instances inlined, 39,891 of them flops), 9 GB
     - synthesis 15.6 minutes and 4.5 GB peak, compile 298 s and 7.61 GB
       peak, simulation 3,153 s and 3.6 GB peak, pass (128 cells, 0 errors)
     - ``make gate``, its second step (``dv/gate/run.sh``) started again by
       hand once the machine had the memory free
   * - a netlist of the RTL of commit 4694c03 (3,756,729
       cells, 289,548 cell instances inlined, 40,143 of them flops), 9 GB
     - synthesis 12.2 minutes and 4.6 GB peak, compile 232 s and 7.62 GB peak, simulation
       2,325 s and 3.6 GB peak, pass (128 cells, 0 errors)
     - ``make gate``, as its two steps (``dv/gate/synth.sh`` and
       ``dv/gate/run.sh``), the second started once the machine had the
       memory free
   * - a netlist of the present RTL, commit ded3ff4, with the falling-edge
       flops of the RAM wrappers (3,852,461 cells, 293,969 cell instances
       inlined, 43,848 of them flops, 46 cell types), 9 GB
     - compile 162 s and 7.94 GB peak, simulation 1,590 s and 3.7 GB peak,
       pass (128 cells, 0 errors)
     - ``make gate``

In the 14 GB run the testbench counted all 128 cells as delivered, each at
its destination with its data, source and class and in order within its
flow, and printed no mismatch. ``STATUS.INIT_DONE`` was set at cycle 2,064.
The run still failed, because the testbench tested the control outputs as
one concatenation, which Icarus reports unknown even when every bit is
known. It counted 2,256 errors from cycle 13 on, while the ten values it
printed (cycles 13 to 22) were all known. The testbench now tests each
output on its own. In Icarus that version flags an undriven output and
reports no error when every output is known. Run on the same netlist, it
found every control output known from the first cycle after reset and all
128 cells delivered correctly, and passed. That netlist was synthesized
from the RTL of commit 4931e72. Netlists of three later versions of the RTL
passed as well (table above), the latest of the present RTL, and in every
run the control outputs were known from the
first cycle after reset (cycle 12).

``make gate-rtl`` runs the same testbench on the RTL in Verilator, with
assertions on and every flop at a random value at start
(``+verilator+rand+reset+2``, seed set by ``GATE_RTL_SEED``). It writes
``build/results/gate/fabric_16_rtl``. Verilator has no unknown value, so
there the check of known outputs cannot fail, and the run shows only that
the reset sequence and the traffic check work from random state.

.. list-table:: Runs of the gate-level testbench on the RTL
   :header-rows: 1

   * - Seed
     - Result
     - Measured by
   * - 1
     - pass, 128 cells delivered, no assertion failed, also with the
       testbench that tests each output on its own
     - ``make gate-rtl GATE_RTL_SEED=1``
   * - 2
     - pass, 128 cells delivered, no assertion failed
     - ``make gate-rtl GATE_RTL_SEED=2``
   * - 3
     - pass, 128 cells delivered, no assertion failed
     - ``make gate-rtl GATE_RTL_SEED=3``

What was not run
----------------

* ``make pnr`` over the whole of ``PNR_UNITS``. Only the layouts in the
  results tables and in the list below were run. ``msf_ingress_rx`` took
  49 minutes and 2.5 GB beside other jobs. ``msf_isched_ctr``,
  ``msf_om_ctrl`` and ``msf_isched_meter`` have no finished layout yet, and ``msf_isched_req`` and
  ``msf_clos_xbar_slice`` were stopped before routing finished.
* ``msf_voq_mgr`` stopped in clock tree synthesis (``make pnr-unit
  UNIT=msf_voq_mgr``, 50 minutes beside other jobs). 5,836 endpoints
  missed hold before repair, worst -663.7 ps at the write data
  (``wd_in``) of a cell RAM macro. Repair stopped at its buffer limit
  (``RSZ-0060``) after 8,318 buffers with -492.9 ps left, and setup after
  repair was -191.7 ps at 60 endpoints (``d4_beat_q``). Its macro clock
  net had 60 sinks at a depth of 2 to 3 buffers, and its register clock
  net 2,521 sinks at a depth of 5 to 6.
* ``msf_vomq_bank`` ran three times. At the default 45 percent utilization
  and a placement density of 0.60, hold repair in clock tree synthesis put
  2,814 buffers at the write data of its macros and met hold with the
  20 ps margin, but detailed placement could not legalize 31 of them
  (``DPL-0036``). At 35 percent utilization, and at 45 percent with a
  placement density of 0.50, the power grid left channels under the
  macros unconnected (``PDN-0179``). The config keeps the defaults for it.
* ``msf_om_alloc`` was stopped by hand after 2 hours, in the first
  optimization pass of detailed routing at 6.56 GB, with 11,832 violations
  after the first pass and 5,814 at 90 percent of the second, so that the
  gate-level run and CI had memory.
* ``msf_credit_build`` was stopped by the operating system (signal 9, memory
  exhausted on the shared machine) in the first pass of detailed routing,
  after 83 minutes and at 6.54 GB. Global routing had finished with 1.5 ps
  of setup slack and 20.9 ps of hold slack at the worse corners.
* A layout of ``msf_credit_lane`` that passes. The run with the registered
  store writes and a 165 x 165 um die stopped in clock tree synthesis when
  hold repair reached its buffer limit (``RSZ-0060``) after 6,456 buffers,
  with 4,782 endpoints failing before repair (worst -271.9 ps) and
  -157.7 ps left. See Clock latency and port budgets for the causes. The
  run with the present constraints passed clock tree synthesis and failed
  in global routing on congestion (see Runs with the present constraints).
* A layout of ``msf_voq_mgr`` or ``msf_vomq_bank`` that passes (see Runs
  with the present constraints).
* With the present constraints, a layout of ``msf_isched_ctr``,
  ``msf_isched_meter``, ``msf_isched_req``, ``msf_clos_xbar_slice``,
  ``msf_om_aq``, ``msf_credit_build``, ``msf_om_alloc`` and
  ``msf_om_ctrl``, and a second layout of the units that passed under the
  earlier constraints. Their passes in Results were timed with the ports
  counted from the ideal edge. ``msf_credit_out`` and ``msf_egress`` were
  left out on purpose.
* A first run of ``msf_vomq_bank`` with the present constraints was stopped
  by hand in macro placement, so that ``msf_credit_lane`` could take its
  place. The run in Runs with the present constraints started afresh.
* ``msf_isched_launch`` first ran with a minimum input delay of 40 ps and
  stopped in clock tree synthesis (see Constraints).
* ``msf_om_aq`` was stopped in global routing (see Results).
* A flat layout of the 16-port fabric, and a layout of the units over the
  leaf budget.
* The gate-level test on the PDK cell models themselves, which need more
  memory than the machine has. They are compared with the lean primitives
  cell by cell and on six units only (see Gate-level check).
* A gate-level run with timing. The lean primitives carry no delay.
* No IR drop, antenna or KLayout DRC check beyond what the flow reports.
