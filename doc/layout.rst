Layout
======

The fabric is laid out with the stock OpenROAD flow scripts on the ASAP7
platform, one unit at a time at ``CFG_64``. One flow configuration
(``syn/pnr/config.mk``) and one constraint file (``syn/constraints.sdc``)
serve every unit, which is chosen by name. ``PNR_UNITS`` in ``syn/syn.mk``
lists the units that ``make synth`` puts under the leaf budget of 40,000
cells. A unit above the budget is laid out through its leaf modules: the
ingress scheduler as ``msf_isched_*``, the slot allocator as
``msf_alloc_port`` and ``msf_alloc_occ``, the credit scheduler as
``msf_credit_lane``, ``msf_credit_apply``, ``msf_credit_build`` and
``msf_credit_out``, the statistics as ``msf_stats_acc``, the crossbar as
``msf_clos_xbar_slice``, and the OM as its row, queue, reservation,
allocator and control blocks and the slice, word and header blocks of its
data path. The logic that a parent keeps at its own level, and the select
lookup and lane delays of the Clos core, are not laid out on their own.

A flat layout of the 16-port fabric does not fit the 23 GB build machine.
Its gate-level netlist holds 3,899,255 cells (``make gate``), more than a
hundred times the largest unit, and the detailed router of a unit of
23,000 nets already takes several gigabytes (see Memory). The unit layouts
cover the paths between two units only through the port budgets, and they
do not cover the logic and registers that no unit holds, so they do not
cover the 16-port fabric today (see Port budgets).

Running the flow
----------------

You lay out one unit with

.. code-block:: sh

   make pnr-unit UNIT=msf_isched_meter NUM_CORES=2

which runs ``syn/pnr/run.sh`` into ``build/pnr/msf_isched_meter``. ``make
pnr`` runs every unit of ``PNR_UNITS`` in turn. Each run writes
``build/results/pnr/<unit>``, whose first line is ``pass`` or ``fail``.
``FLOW_HOME`` must point at the flow scripts (``/opt/orfs/flow`` by
default). ``NUM_CORES`` sets the threads of each run, 4 by default, which
lets two runs fill the eight cores of the build machine. On a machine
shared with other jobs, use two threads and at most two runs at a time, and
check ``free -g`` before you start one. Most of the memory of a run goes
to detailed routing (see Memory). To stop a run that outgrows its share
instead of starving the machine, start it under ``ulimit -v``.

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

The router's final count is read from the last count that
``5_2_route.log`` gives. That is either a ``Number of violations`` line
(``DRT-0199``), which the router prints after each pass, or, in a log that
has none, the progress line at 100 percent of the last pass
(``Completing 100% with 0 violations``). When the last count in the log is
a progress line below 100 percent, or the log holds no count at all, the
check fails.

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
     - pin access and detailed routing, which take most of a run, scale
       with the threads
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
     - the five macros of RAM macros below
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
   * - ``DETAIL_PLACEMENT_ARGS``
     - ``-max_displacement {2000 400}``, up to 108 um
     - timing repair puts buffers on nets that cross a cluster of SRAM
       macros, some of them 30 to 50 um from a free site, beyond the
       default of 27 um (``msf_voq_mgr``)
   * - ``DIE_AREA``, ``CORE_AREA``
     - 50 x 50 um die for ``msf_om_rows`` and ``msf_voq_table``
     - at 45 percent their core is narrower than the 12 x 38 um that a
       ``fakeregfile_128x64`` takes with its halo
   * - ``DIE_AREA``, ``CORE_AREA``, ``PLACE_DENSITY``
     - 130 x 130 um die and density 0.40 for ``msf_alloc_occ``
     - see Die and utilization
   * - ``DIE_AREA``, ``CORE_AREA``, ``PLACE_DENSITY``,
       ``MACRO_PLACEMENT_TCL``
     - 176 x 176 um die, density 0.30 and the register files placed by
       ``syn/pnr/credit_lane_macros.tcl``, for ``msf_credit_lane``
     - see Die and utilization
   * - ``CORE_UTILIZATION``, ``MACRO_PLACE_HALO``, ``MACRO_BLOCKAGE_HALO``
     - 30 percent, 8 um and 1 um for ``msf_voq_mgr``
     - see Die and utilization
   * - ``PRE_CTS_TCL``, ``PRE_GLOBAL_ROUTE_TCL``
     - ``syn/pnr/repair.tcl``, timing repair may add buffers up to the
       instance count
     - hold repair of a small unit with wide ports reaches the default
       limit of 20 percent before the 20 ps margin is met
       (``msf_isched_launch``, 654 buffers on 1,831 cells)
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - hold is repaired on global-route parasitics, and the routed wires
       cost a little more at BC

Die and utilization
~~~~~~~~~~~~~~~~~~~

The die of a unit follows from ``CORE_UTILIZATION`` at 45 percent of the
cell and macro area after synthesis, and global placement spreads the cells
to a local density of at most ``PLACE_DENSITY``. Four cases are set by
hand.

* ``msf_om_rows`` and ``msf_voq_table`` have a few hundred cells and one
  register file each, so 45 percent gives a core too narrow for the macro
  with its halo. They get a 50 x 50 um die.
* ``msf_alloc_occ`` has 5,068 ports, which need a perimeter of at least
  487 um, against 256 um at 45 percent. It gets a 130 um die and a
  placement density of 0.40.
* ``msf_credit_lane`` has 6,593 ports, which need a perimeter of at least
  633 um at the pin pitch that the I/O placer keeps, against 480 um at
  45 percent. Its 42 register files of 6.1 x 16.8 um carry their 154 pins
  on one edge. Left to the macro placer they are packed against the die
  edge, where their pins and the ports compete for the same tracks, and
  global routing overflows there. The lane therefore gets a 176 um die, a
  placement density of 0.30 so that its cells spread over the core, and
  its register files in a block of 9 columns and 5 rows in the middle of
  the core, with 6.9 um channels on their pin edges and 10.2 um between
  rows (``syn/pnr/credit_lane_macros.tcl``). Global routing then ends
  without overflow.
* ``msf_voq_mgr`` holds 12 SRAM macros of 33 x 84 um and 24 register
  files. With a 2 um halo the macro placer packs them 4 um apart, and the
  buffers of nets that cross such a cluster, clock buffers among them,
  find no free site within reach. Its macros get an 8 um halo, cells may
  sit up to 1 um from a macro, and the utilization is 30 percent to give
  the macro placer room.

Keep every channel between macros, and between a macro and the core
edge, wider than the 5.4 um pitch of the M5 power straps. A narrower
channel can hold rows that no strap crosses, and the flow then stops in
the power grid (``PDN-0179``).

Constraints
-----------

Every port of a unit is timed against a neighbouring block that the same
flow lays out. The neighbour's flops are clocked through a tree like the
unit's own, so the port delays count from the clock pin of one register of
the unit rather than from the ideal edge. After clock tree synthesis the
timer takes that pin's latency at each corner from the built tree, so each
corner's budgets follow its own insertion delay. Before the tree is built
the clock is ideal and the reference pin adds nothing.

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
     - (1 - share) x 2,083 ps after the reference, where the share is
       that of the port in ``syn/budgets.tsv`` (see Port budgets)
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
     - timed like a data input with its share in layout, false path in
       synthesis
   * - ``rst_ni`` of the fabric top
     - false path

The reference register is picked by name so that every run of a design
picks the same one, and ``write_sdc`` keeps the pin in the constraints that
each stage of the flow hands to the next. A latency set on a virtual clock
is not used, because it is one number for both corners and the flow drops
it once the clock is propagated.

Block synthesis (``syn/synth.sh`` and ``syn/sta.sh``) sets ``IO_FRACTION``
to 0.3, and the constraints then give every port 0.3 of the period for the
neighbour in place of the table, so the synthesis figures of :doc:`timing`
keep their meaning. Layout does not set it.

A unit's reset comes from the synchronizer flop in the fabric top and is
released on a clock edge, so layout times its recovery and removal once the
flow has buffered the net. Synthesis alone leaves it out, because the net
has no buffer tree before placement. At the fabric top the reset port feeds
only the synchronizer, which takes it asynchronously, so the port has no
timing relation to the clock.

Clock latency and port budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``syn/pnr/latency.tcl`` shows how far the built tree puts the flops from the
ideal edge on a placed unit before any timing repair. Its first run builds
the clock tree from ``3_place.odb`` with the clock tree command and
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
macro clock pins, and the worst setup and hold slack with the port delays
of the design and again with every port delay taken from the clock pin of
the median register.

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

The early arrivals, which hold checks use, are 14 to 32 ps lower. The tree
is about three times as deep at WC as the 150 ps that a fixed minimum input
delay of 200 ps from the ideal edge allowed for. With that delay, 2,694 of
the 2,838 endpoints that missed hold at WC were fed from input ports, and
the registered outputs missed setup. Timed from the median register clock
pin, no port path into or out of a register failed either check at either
corner. Any register lies within the spread of its own tree, 55 ps at WC
and 51 ps at BC in this unit, so a port path that the skew margin and the
hold uncertainty do not cover is left to hold repair.

The macro branch of the tree has long wires (286 um to a sink on average in
this unit), which do not speed up at BC as the buffers do, so a macro clock
pin can be clocked 120 ps after the flop that writes it. The fake macros
add a hold time of 50 ps. RAM write pins driven from the rising edge
straight from a flop or a port therefore miss hold at BC by up to 113 ps.

RAM macros
----------

With ``MSF_RAM_MACROS`` defined, as the synthesis and layout scripts do,
the RAM wrappers ``msf_ram_sp`` and ``msf_ram_1r1w`` build every array of
1,024 bits or more from the platform's fake macros, tiled by rows and
columns. The row of the last read is registered and selects the read data.
Smaller arrays stay behavioural and become flops. Simulation always uses
the behavioural array. The flow refuses flop arrays over 4,096 bits, and
the wrappers go further because a flop array of a few thousand bits, with
its read multiplexer, costs more cells than a leaf block can afford.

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

Write launch
~~~~~~~~~~~~

Each group of macro write pins is launched either straight from the logic
in front of the wrapper, on the rising edge, or from flops on the falling
edge of the clock. Either way the word is written at the same rising edge.
The choice is a parameter of the wrapper and is set on every instance.

.. list-table:: Write launch parameters
   :header-rows: 1

   * - Wrapper
     - Parameter
     - Pins
     - Default
   * - ``msf_ram_1r1w``
     - ``WDATA_FALL``
     - write data of every register file
     - 1, falling edge
   * - ``msf_ram_1r1w``
     - ``WADDR_FALL``
     - write address
     - 1, falling edge
   * - ``msf_ram_1r1w``
     - ``WEN_FALL``
     - write enable of each row
     - 0, rising edge
   * - ``msf_ram_sp``
     - ``WDATA_FALL``
     - write data of every SRAM
     - 1, falling edge

The address, chip enable and write enable of an SRAM are shared with the
read and always launch on the rising edge. ``msf_voq_table`` passes the
three parameters of ``msf_ram_1r1w`` on.

Each launch has its own hazard, and you pick the one that the path in front
of the pins can stand.

* A rising-edge launch meets the macro clock about 120 ps late at BC (see
  Clock latency and port budgets). A pin driven straight from a flop or a
  port then misses hold by up to 113 ps, and every bit needs hold buffers.
  A wide bus launched this way can exhaust hold repair (a 256-bit beat
  written straight from ``om_i`` of ``msf_egress`` did).
* A falling-edge launch puts the pin half a cycle away from the macro edge,
  so hold is met by about 1,000 ps. It leaves the logic in front of the
  flop half a cycle, 1,041 ps less the uncertainty and the flop setup, so a
  path through more logic than that misses setup.
* A path from an input port into a falling-edge flop has less, because the
  input arrives (1 - share) x 2,083 ps after the reference register (see
  Port budgets). The default share of 0.80 leaves 625 ps before the falling
  edge. The share of 0.50 that an input behind an unregistered neighbour
  takes leaves nothing, so such an input misses setup at a falling-edge
  flop even with no logic between.

The rule is therefore as follows.

* Write data and write address come from the falling edge when they are
  driven through little logic from a flop or from an input with the default
  share, which is the usual case.
* The write enable of a register file comes from the rising edge, because
  it is usually decoded from the request and the checks of the same cycle,
  and it is one bit per macro row, so its hold costs a few buffers.
* A group whose logic does not fit half a cycle comes from the rising edge
  and leaves its hold at the macro pins to repair. A group driven from
  flops through no logic can take the falling edge for hold margin, even
  the enable.
* A group that an input with a share below 0.80 reaches comes from the
  rising edge. It may stay on the falling edge only if the driver of the
  input can take less of the period and the input gets a larger share,
  with the reason in its row of ``syn/budgets.tsv``.

.. list-table:: Write launch of every wrapper instance
   :header-rows: 1

   * - Unit and instance
     - Data, address, enable
     - Reason
   * - ``msf_voq_mgr`` ``u_head``
     - rising, falling, rising
     - the write data in phase 1 is the link table read, decoded and
       encoded again, which does not fit half a cycle
   * - ``msf_voq_mgr`` ``u_free``, ``u_len``, ``u_seq``, ``u_tail``,
       ``u_link``
     - falling, falling, rising
     - the rule
   * - ``msf_voq_mgr`` ``u_cell_ram``
     - rising (SRAM)
     - the cell word carries the sequence number read from ``u_seq`` in
       the same cycle, which missed the half cycle by 160 ps in synthesis
   * - ``msf_egress`` ``u_beat_ram``
     - falling, falling, rising
     - the data comes straight from ``om_i``, while the enable comes from
       ``om_i`` through the header decode and check
   * - ``msf_egress`` ``u_seq_tbl``
     - falling, falling, rising
     - the rule
   * - ``msf_credit_lane`` ``u_req_store``, ``u_crd_store``
     - falling, falling, falling
     - every write pin comes from a register of the lane
   * - ``msf_vomq_bank`` ``u_ram``
     - falling (SRAM)
     - the cell comes from the arrival registers and the port
   * - ``msf_isched_ctr`` ``u_row_ram``
     - rising, falling, rising
     - the folded row is the row read with the increments added, which
       missed the half cycle by 550 ps
   * - ``msf_isched_req`` ``u_sent_ram``, ``msf_isched_credit_rx``
       ``u_copy_ram``, ``msf_isched_ecc_table`` (calendar and credit
       tables), ``msf_stats`` ``u_ram``
     - rising, falling, rising
     - the written values are read, checked or summed in the cycle of the
       write, which missed the half cycle by 197 to 672 ps in synthesis
   * - ``msf_isched_table``
     - falling, falling, rising
     - the rule
   * - ``msf_om_rows`` ``u_ram``
     - rising, falling, rising
     - the write data is ``push_row_i`` through the check encoder, and
       ``push_row_i`` comes through logic of ``msf_om_ctrl`` with a share of
       0.50, so it arrives at the falling edge
   * - ``msf_om_slice``
     - falling (SRAM)
     - the rule
   * - ``msf_om_aq``
     - wrapper defaults
     - no macro, because each lane array holds 16 words of 29 bits and is
       built from flops

``make ram-map`` checks the wrappers with their default launches against
the behavioural array. Each of the eight combinations of the three
parameters of ``msf_ram_1r1w``, with ``msf_ram_sp`` at both values, passed
the same testbench, run by hand with the defaults changed in copies of the
wrappers.

The falling-edge flops carry no reset and take the idle write enable at the
first falling edge while the fabric is still in reset.

The platform gives only layout views and timing for these macros, so
``rtl/macros`` holds a simulation model of each. The models assume what a
compiled SRAM normally does and what the wrappers rely on: the read data
holds its value through writes and idle cycles, and a register file read in
the cycle of a write to the same word returns the old word. A real SRAM
without an output latch would need a hold register behind each wrapper.
The fake macros are characterized at the typical corner only, so their
timing is the same at WC and BC.

Port budgets
------------

Two units laid out apart cover the path between them only when the time
that the driver takes to its output and the time that the receiver takes
from its input fit in the period together. Every port of a unit therefore
has a share of the period for the logic inside the unit, and the
neighbour gets the rest. ``syn/budgets.tsv`` holds the shares, one row per
port with its reason, and the constraints set the maximum output and input
delay of each port to (1 - share) x 2,083 ps after the reference register.
An output that is driven by a flop, a register file or a registered memory
read takes the default for a registered output. An input without a row
takes the default for an input. Every other output must have a row.

.. list-table:: Default rows of ``syn/budgets.tsv``
   :header-rows: 1

   * - Row
     - Share
     - Time (ps)
     - Covers
   * - ``registered_output``
     - 0.15
     - 312
     - the clock-to-output of the flop or macro and the buffer to the port
   * - ``input``
     - 0.80
     - 1,666
     - the rest of the period after a registered driver and the wire
   * - ``wire``
     - 0.05
     - 104
     - the buffered wire between two unit blocks in the assembly

The shares compose under two rules.

* A connection from an output of one unit to an input of another composes
  when the driver's share, the receiver's share and the wire margin add up
  to at most 1.
* A path from an input to an output of the same unit with no flop between
  them has (input share + output share - 1) of the period inside the unit.
  The two shares must leave at least the wire margin there.

When every connection composes and every unit meets its own constraints,
every path between two units fits the period, provided that the clock tree
of the assembly keeps the reference registers of neighbouring units within
the 50 ps setup uncertainty.

Where an output through logic drives an input through logic, the table
splits the period, 0.45 for the driver and 0.50 for the receiver, unless
its reason says otherwise. An output into a flop of the receiver, or to a
fabric port, takes 0.80, and the receiving input 0.15. An output that only
assertions of the parent read takes 0.80 as well (``grant_o``,
``grant_src_o``, ``park_o`` and ``park_src_o`` of ``msf_credit_out``),
and so do the check flags of ``msf_isched_cal`` and ``msf_isched_cred``
(``corr_o``, ``uncorr_o``), which ``msf_isched_elig`` ORs straight into a
flop. The events of ``msf_egress`` (``ev_o``) take 0.60, because they come
from the beat RAM read through its check decoder, while ``msf_regs`` and
``msf_stats_acc`` only merge or add them into flops and take 0.35. In the
same way the check flags of ``msf_om_word`` take 0.55 and the inputs of
``msf_om_head`` that receive them 0.40, because the head only ORs the
words and encodes the error mark into the header before a flop.

These shares follow from the structure of each port, so a unit that passed
with 0.7 of the period on every port can miss on a port whose share is now
0.45 or 0.50. An input share below the default also shortens every path
from that input into a falling-edge flop, which then has no time left (see
Write launch).

``msf_isched_launch``, whose ports all take the defaults, has its worst
setup slack at the registered output ``deq_o`` (see Results), where the
uniform budget left 917.0 ps at WC. The share of a registered output
therefore leaves little margin even in a small unit, and a large unit with
long wires from its flops to its ports can miss it.

Some outputs are registered in their own unit where the flop can take the
value that the port will have in the next cycle, so that no hand-over
between units moves (``crd_o`` and ``fold_vld_o`` of ``msf_credit_lane``,
``ret_vld_o`` of ``msf_isched_launch``, ``snap_om_o`` of
``msf_isched_req``, the snapshot and sweep outputs of ``msf_isched_ctr``
and ``open_clr_o`` of ``msf_isched_credit_rx``). Registering any of the
outputs that still come through logic moves a hand-over between two units
by a cycle, because the value depends on an input, a RAM read or a pick of
the same cycle, so each needs its own change of the pipeline on both
sides. ``msf_isched_launch``, ``msf_ingress_rx``, ``msf_alloc_port``,
``msf_isched_req``, ``msf_vomq_bank``, ``msf_voq_mgr``,
``msf_clos_xbar_slice``, ``msf_stats_acc``, ``msf_credit_apply`` and
``msf_om_head`` drive every output from a flop.

Budget check
~~~~~~~~~~~~

``make pnr-budgets`` checks the table against the 16-port fabric
(``syn/budgets.sh``). It runs outside CI, like the layouts.

#. ``syn/outputs.sh`` elaborates every unit of ``PNR_UNITS`` alone, as
   layout reads it, and classifies each port. An output is registered when
   every bit is driven by a flop, a macro or a clocked memory read. An
   input is registered when every bit meets only flop data pins, macro
   pins or clocked memory pins. For each output it also lists the inputs
   that reach it through logic, and it marks every input that reaches a
   falling-edge flop, directly or through logic. ``make pnr-outputs`` runs
   this step alone and writes ``build/outputs/outputs.tsv`` (the outputs
   not straight from a flop) and ``build/outputs/ports.tsv`` (every port).
#. Yosys elaborates the 16-port fabric with every instance kept as its own
   module, turns the module of every instance of a unit of ``PNR_UNITS``
   into a black box and flattens the rest. What remains is the logic and
   the registers that no unit holds, between the unit instances.
#. ``syn/budgets.py`` traces every bit that ends at a unit input, a
   register or a fabric output back through that logic to its sources,
   which are unit outputs, registers and fabric inputs, and judges every
   pair of connected ports on every pair of instances.

A fabric port counts as a registered neighbour with the share of a
registered output. The clock is left out, because the flow builds its
tree, and so is the fabric's ``rst_ni`` into the synchronizer. The check
fails, and lists each case, in the following cases.

* The table or the port classes cannot be read, a row has no reason, a
  default row is missing, or a row names a port that no unit has.
* An output through logic has no row.
* An input with a share below the input default reaches a falling-edge
  flop.
* A path from an input to an output of one unit leaves less than the wire
  margin inside the unit.
* The shares of a connection and the wire margin add up to more than the
  period.
* A path crosses logic outside every unit, or starts or ends at a register
  outside every unit.
* The elaboration fails, or logic of a unit was not kept as a black box.

It writes the list to ``build/budgets/report.txt`` and ``pass`` or
``fail`` to ``build/results/pnr/budgets``. The report gives the
connections checked, passed and failed for every pair of units, with
``register`` and ``port`` standing for a register outside every unit and a
fabric port.

.. list-table:: Budget check of the 16-port fabric (``make pnr-budgets``)
   :header-rows: 1

   * - Connections
     - Checked
     - Passed
     - Failed
   * - unit output straight to a unit input
     - 3,696
     - 3,696
     - 0
   * - unit port straight to a fabric port
     - 171
     - 171
     - 0
   * - unit output to a unit input through logic outside every unit
     - 604
     - 0
     - 604
   * - unit port to or from a register outside every unit, directly or
       through logic
     - 6,545
     - 0
     - 6,545
   * - all of the above
     - 11,016
     - 3,867
     - 7,149

The check fails. The table has no error, every port path inside a unit
keeps the wire margin, and every connection straight between two units
composes. Every failure is a path through logic or registers that no unit
holds, and none of them is timed by a unit layout. The report also lists
6,963 pairs of such registers that meet no unit port, 1,601 of them the
reset of a register from the synchronizer.

.. list-table:: Paths that no unit layout times, by the module that holds the logic or register
   :header-rows: 1

   * - Module
     - Report lines
     - Connections with a unit
   * - ``msf_isched_elig`` and its ``msf_rr_arb`` arbiters
     - 53
     - 2,912
   * - ``msf_ingress_sched``
     - 16
     - 320
   * - ``msf_credit_sched``
     - 17
     - 928
   * - ``msf_fabric_cell`` (event and enable logic into ``msf_regs``,
       ``msf_stats_acc``, ``msf_ingress_rx`` and ``msf_egress``)
     - 16
     - 272
   * - ``msf_stats`` and its ``msf_ram_1r1w``
     - 18
     - 171
   * - ``msf_slot_alloc``
     - 4
     - 28
   * - ``msf_om`` and ``msf_om_data``
     - 3
     - 144
   * - ``msf_clos_core`` (``msf_clos_lane_dly`` and ``msf_clos_xbar``)
     - 7
     - 1,328
   * - ``msf_time_base`` leaves of the time tree
     - 23
     - 512
   * - ``msf_rst_sync``, to ``rst_ni`` of every unit instance
     - 29
     - 534

The list is the set of untimed paths of the fabric. It shrinks only when
logic moves into a unit or a timed assembly of the fabric is laid out.

Reset
~~~~~

``msf_rst_sync`` in ``msf_fabric_cell`` releases the reset two edges after
``rst_ni`` of the fabric rises, from one flop. That one net goes with no
logic to ``rst_ni`` of every unit instance (534 in the 16-port fabric) and
to the reset pins of the registers outside the units. Each unit layout
times recovery and removal from its own ``rst_ni`` port once the flow has
buffered the net inside the unit, with the default input share (a
maximum arrival of 417 ps and a minimum of 20 ps after the reference).
Nothing times the synchronizer flop, the net from it across the fabric,
which needs a buffer tree of its own, or the resets of the registers
outside the units. The check lists every one of these connections as a
path from a register outside every unit and fails on them, so it covers
the reset only in that it reports it as untimed.

Results
-------

The table gives every unit laid out with the port budgets of
``syn/budgets.tsv`` as they are now, each by ``make pnr-unit UNIT=<unit>
NUM_CORES=2`` (1 for ``msf_isched_launch`` and ``msf_om_rows``, 4 for
``msf_credit_out``) on the present RTL, at 2,083 ps. Cells after synthesis
are those of the flow's own synthesis, which keeps arrays under 1,024 bits as
flops, so the count can be far above the block figure of :doc:`timing`. A
figure after global routing is the worse of the two corners from the
flow's global-route metrics, and is given for a run that did not reach
sign-off. A run that reached sign-off has a total negative slack of zero
at both corners unless its result says otherwise.

.. list-table:: Layout results with the port budget table (``make pnr-unit``)
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Setup slack WC, BC (ps)
     - Hold slack WC, BC (ps)
     - Unrouted nets
     - Router violations
     - Result
   * - ``msf_isched_table``
     - 212
     - 480.5, 543.9
     - 59.7, 17.1
     - 0 of 906
     - 0
     - pass
   * - ``msf_om_rows``
     - 239
     - 13.1, 197.8
     - 44.8, 16.2
     - 0 of 479
     - 0
     - pass
   * - ``msf_voq_table``
     - 322
     - 28.1, 270.6
     - 44.5, 9.7
     - 0 of 695
     - 0
     - pass
   * - ``msf_isched_launch``
     - 1,831
     - 42.9, 162.1
     - 35.4, 13.0
     - 0 of 4,840
     - 0
     - pass
   * - ``msf_isched_cred``
     - 2,579
     - 52.2, 165.2
     - 42.6, 11.9
     - 0 of 4,223
     - 0
     - pass
   * - ``msf_alloc_port``
     - 3,619
     - 44.5, 165.3
     - 47.2, 16.2
     - 0 of 4,566
     - 0
     - pass
   * - ``msf_egress``
     - 4,863
     - 46.9, 167.0
     - 37.9, 16.1
     - 0 of 6,728
     - 0
     - pass
   * - ``msf_ingress_rx``
     - 5,318
     - 41.5, 161.6
     - 34.5, 14.2
     - 0 of 7,788
     - 0
     - pass
   * - ``msf_om_head``
     - 7,690
     - 21.1, 154.6
     - 30.6, 14.9
     - 0 of 11,019
     - 0
     - pass
   * - ``msf_om_word``
     - 8,521
     - 44.0, 163.0
     - 32.5, 15.2
     - 0 of 12,244
     - 0
     - pass
   * - ``msf_isched_cal``
     - 8,716
     - 41.4, 166.9
     - 40.5, 13.3
     - 0 of 10,478
     - 0
     - pass
   * - ``msf_regs``
     - 9,414
     - 43.0, 165.8
     - 37.7, 9.8
     - 0 of 15,635
     - 0
     - pass
   * - ``msf_clos_xbar_slice``
     - 12,064
     - 29.3, 158.8
     - 40.9, 17.9
     - 0 of 14,766
     - 0
     - pass
   * - ``msf_credit_out``
     - 43,992
     - 22.9, 155.4
     - 50.9, 16.4
     - 0 of 49,071
     - 0
     - pass
   * - ``msf_om_alloc``
     - 17,224
     - 1.3 after global routing
     - 20.2 after global routing
     - not finished
     - not finished
     - fail, memory in detailed routing

Fourteen units of the 31 in ``PNR_UNITS`` pass on the present RTL. The
other units have no layout with the budget table, and most of them have
none on the present RTL at all. In ``msf_credit_out`` the worst setup
path at WC runs from ``ret_i`` to the register of the return sum, and the
worst hold path at BC from a flop of ``budget_o`` to its output port.

Misses
~~~~~~

Each unit that does not pass is listed once, with the reason and its best
figure. The figures of the earlier runs below were taken with the uniform
budget of 0.3 of the period for the neighbour on every port, so they do
not show whether the unit meets the table.

* ``msf_om_alloc`` meets setup by 1.3 ps and hold by 20.2 ps after global
  routing, at an internal path from ``pick_second_mask_o`` to
  ``c1_w1_q``. Its detailed router reached 6.3 GB at 30 percent of the
  first pass and stopped at the 7 GB limit of its run.
* ``msf_alloc_occ`` met setup by 146.1 ps and hold by 20.1 ps after global
  routing in an earlier run, with 25,368 nets. Its 5,068 ports set a 130 um
  die, and its detailed router had taken 7.5 GB at a fifth of the first
  pass (see Memory).
* ``msf_credit_lane`` met setup by 219.4 ps and hold by 20.0 ps after
  global routing in an earlier run, without overflow, with 38,897 nets. Its
  6,593 ports set a 176 um die, and its detailed router had taken 9.8 GB at
  a fifth of the first pass.
* ``msf_om_aq`` met setup and hold at both corners with every net routed in
  an earlier run on earlier RTL, but that run's router log was never
  checked. It needs 7.33 GB in detailed routing (see
  Memory) and has not been laid out again.
* ``msf_voq_mgr`` missed setup by 171.4 ps after global routing in an
  earlier run. ``msf_isched_ctr`` (39,476 cells) met setup after global
  routing by 2.4 ps, and its detailed router ran out of a 12 GB limit at 70
  percent of the first pass. ``msf_vomq_bank`` had 1,623 router violations
  open at 60 percent of the first pass, at 8.3 GB, on earlier RTL.
* ``msf_credit_build``, ``msf_credit_apply``, ``msf_om_ctrl``,
  ``msf_om_resv``, ``msf_om_slice``, ``msf_isched_req``,
  ``msf_isched_hold``, ``msf_isched_meter``, ``msf_isched_credit_rx`` and
  ``msf_stats_acc`` have not been laid out on the present RTL. Most of
  them have 15,000 to 30,000 cells, which need 5 to 10 GB in detailed
  routing, so the build machine routes one at a time beside at most one
  small unit.

Memory
~~~~~~

The detailed router takes most of the memory of a run. It routes the core
in tiles of seven global-routing cells, in four interleaved sets, and
keeps every routed tile of a set until the whole set is done. Its memory
therefore climbs steeply through the first quarter of the first pass and
slowly after it, and it grows with the area and wiring of the core rather
than with the threads.

.. list-table:: Memory of the detailed router in its first pass (GB)
   :header-rows: 1

   * - Unit
     - Nets
     - Start
     - 10 percent
     - 20 percent
     - 50 percent
     - 80 percent
     - Peak of the run
   * - ``msf_regs``
     - 16,159
     - 0.71
     - 1.50
     - 2.42
     - 2.97
     - 3.53
     - 4.16
   * - ``msf_om_aq``
     - 22,918
     - 0.99
     - 2.69
     - 4.63
     - 5.70
     - 6.49
     - 7.33
   * - ``msf_credit_out``
     - 49,233
     - 1.53
     - 4.62
     - 7.87
     - 10.16
     - 12.11
     - 13.70

The nets are those of global routing, and the figures are the router's
own report in ``5_2_route.log`` (``make pnr-unit``). ``msf_alloc_occ`` had
reached 7.5 GB and ``msf_credit_lane`` 9.8 GB at a fifth of the first
pass. Two runs at a time may each take 9 GB of virtual memory (``ulimit
-v``), so these two units and ``msf_credit_out`` must be routed alone,
with up to 15 GB. The whole run of ``msf_credit_out`` peaked at 14.0 GB
resident (``make pnr-unit`` under ``/usr/bin/time -v``), close to that
cap. The resident memory of a run counts against the whole machine, and a
run can be stopped by the kernel when the jobs beside it take the rest,
even below its own cap.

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
     - 3,899,255 (commit 0b32714), of which 42,590 flops among the
       298,042 cell instances that the check inlines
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

.. list-table:: Gate-level result
   :header-rows: 1

   * - Netlist
     - Result
     - Measured by
   * - RTL of commit 0b32714, with the source share, the rejoin lead and
       the per-pin RAM write launch, 3,899,255 cells, 9 GB cap
     - compile 160 s and 8.03 GB peak, simulation 1,535 s and 3.7 GB peak,
       pass (128 cells, 0 errors, every control output known from the
       first cycle after reset, out of reset at cycle 12)
     - ``make gate``

The lean cell check found no mismatch against the PDK models on that
netlist, with 298,042 cell instances inlined, 42,590 of them flops.

``make gate-rtl`` runs the same testbench on the RTL in Verilator, with
assertions on and every flop at a random value at start
(``+verilator+rand+reset+2``, seed set by ``GATE_RTL_SEED``). It writes
``build/results/gate/fabric_16_rtl``. Verilator has no unknown value, so
there the check of known outputs cannot fail, and the run shows only that
the reset sequence and the traffic check work from random state. It has
not been run on this RTL.

What was not run
----------------

* ``make pnr`` over the whole of ``PNR_UNITS`` in one go. The units were
  laid out one at a time, and the rows of Results marked as not run have
  no layout on this RTL.
* Detailed routing of the units whose router needs more memory than a run
  beside a second one may take (see Memory).
* A flat layout of the 16-port fabric, a layout of the units over the leaf
  budget, and a layout of the logic that a parent keeps at its own level.
* A layout with the port budgets of ``syn/budgets.tsv`` of every unit not
  in the table of Results, and a timed assembly of the 16-port fabric from
  the unit layouts.
* The gate-level test on the PDK cell models themselves, which need more
  memory than the machine has. They are compared with the lean primitives
  cell by cell and on six units only (see Gate-level check).
* A gate-level run with timing. The lean primitives carry no delay.
* No IR drop, antenna or KLayout DRC check beyond what the flow reports.
