Timing and area
===============

The blocks are synthesized one at a time onto the ASAP7 standard cells and
timed with OpenSTA at the slow corner against the 480 MHz core clock
(2,083 ps). The figures are a first estimate from wire-load-free synthesis
with ideal clocks and unbuffered high-fanout nets, not a sign-off result.

Running a block
---------------

You synthesize and time one block with

.. code-block:: sh

   make synth-block BLOCK=msf_om_alloc

which runs ``bash syn/synth.sh msf_om_alloc build/synth/msf_om_alloc``. The
first argument of the script is the module name and the second the output
folder.
Every block runs at ``CFG_64``, the default of its ``CFG`` parameter. The
script stops with an error when a tool or library is missing or a report
cannot be read, and it exits with status 2 when the worst setup slack is
negative. The output folder holds the netlist (``netlist.v``), the cell
statistics (``stat.txt``), the timing reports (``sta.txt``) and a summary
(``summary.txt``).

.. list-table:: Script settings
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``FLOW_HOME``
     - ``/opt/orfs/flow``
     - OpenROAD flow scripts, for the ASAP7 platform files
   * - ``CLOCK_PERIOD_PS``
     - 2083
     - clock period, also the ABC delay target
   * - ``IO_FRACTION``
     - 0.3
     - input and output delay as a fraction of the period
   * - ``RAM_ACCESS_PS``
     - 218
     - clock to read data of a RAM black box
   * - ``RAM_SETUP_PS``, ``RAM_HOLD_PS``
     - 50, 50
     - setup and hold of a RAM black box input
   * - ``MAX_FLOP_BITS``
     - 4096
     - largest memory outside the RAM wrappers that may become flops

Method
------

Yosys reads the RTL with ``read_slang`` and ``SYNTHESIS`` defined, flattens
the block down to the units below it (see "Hierarchy and leaves" below) and
maps it with ``dfflibmap`` and ``abc`` onto the RVT cells of
the slow-corner libraries (SS, 0.63 V, 100 C) of the OpenROAD flow
platform. The platform's ``DONT_USE_CELLS`` list is honoured. ABC gets the
clock period as its delay target, a ``BUFx2`` driver and the platform's
load of 3.9 fF.

Every instance of ``msf_ram_sp`` and ``msf_ram_1r1w`` becomes a black box,
whatever its size. Each size gets its own cell in a generated Liberty file,
with the timing of the platform's ``fakeram7`` macros: 218 ps from clock to
read data, and 50 ps setup and hold on every input. Those macros are
characterized at the typical corner only, so RAM paths are less pessimistic
than logic paths here. RAM area is not included in the area figures. A
memory outside the wrappers larger than ``MAX_FLOP_BITS`` stops the script,
because the layout flow refuses such an array (``SYNTH_MEMORY_MAX_BITS``).

.. list-table:: Constraints (``syn/constraints.sdc``)
   :header-rows: 1

   * - Item
     - Value
   * - clock on ``clk_i``
     - 2,083 ps, ideal, 50 ps setup and 20 ps hold uncertainty
   * - reference of every port delay
     - the clock pin of one register of the design, which adds no latency
       while the clock is ideal
   * - maximum input and output delay on every data port
     - 0.3 of the period (625 ps)
   * - minimum input delay
     - 20 ps
   * - minimum output delay
     - -40 ps
   * - input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
   * - ``rst_ni``
     - false path in synthesis, timed in layout

The same file constrains the layout (see :doc:`layout`). Synthesis leaves
the reset out because its net is not buffered before placement, and its
recovery checks would otherwise dominate every report.

STA reports the worst path of four groups: register to register, input to
register, register to output and input to output. The register-to-register
group is the block's own timing. The groups that touch a port depend on the
assumed 30 percent budget at each side. Several inputs come straight from
flops in the neighbouring block (the time base ``tb_i``, for instance) and
some are constant in the fabric (``om_idx_i``), so their real margin is
larger than reported. The summary gives the logic depth of a path as the
number of cells after the launching flop or port, buffers included.

Results
-------

The figures below were measured with ``syn/synth.sh`` at the defaults
above, on the RTL as it stands in this tree, so they must be measured again
after any RTL change. Cells include the
buffers that ABC inserts, and area excludes the RAM black boxes. Slack is
the worst setup slack in ps, first over all groups and then for
register-to-register paths alone.

.. list-table:: Block figures at 2,083 ps, slow corner
   :header-rows: 1

   * - Block
     - Cells
     - Flops
     - Area (um2)
     - Worst slack (group)
     - Register-to-register slack
     - Worst path
     - Measured by
   * - ``msf_alloc_port``
     - 4,034
     - 305
     - 467
     - 196 (in2reg)
     - 549
     - ``occ_i[23]`` to ``win_q[5]_reg``, 28 cells
     - ``make synth-block BLOCK=msf_alloc_port``
   * - ``msf_alloc_slice``
     - 44,412
     - 2,768
     - 4,852
     - 543 (reg2reg)
     - 543
     - ``u_occ/occ_q[92]_reg`` to ``g_port[1].u_port/win_q[1]_reg``, 31 cells
     - ``make synth-block BLOCK=msf_alloc_slice``
   * - ``msf_slot_alloc``
     - 280,146
     - 19,030
     - 31,570
     - 480 (in2reg)
     - 512
     - ``cnt_i[4997]`` to ``g_slice[4].u_slice.g_port[7].u_port.many_flows_q_reg``, 22 cells
     - ``make synth-block BLOCK=msf_slot_alloc``
   * - ``msf_om_ctrl``
     - 31,419
     - 1,424
     - 3,588
     - 332 (in2out)
     - 690
     - ``row_i[46]`` to ``aq_push_entry_o[14]``, 10 cells
     - ``make synth-block BLOCK=msf_om_ctrl``
   * - ``msf_om_alloc``
     - 18,821
     - 1,350
     - 2,208
     - 119 (reg2reg)
     - 119
     - ``lk_xeq_q[2]_reg`` to ``c1_sel_q[63]_reg``, 37 cells
     - ``make synth-block BLOCK=msf_om_alloc``
   * - ``msf_om_resv``
     - 28,084
     - 1,240
     - 2,889
     - 605 (in2reg)
     - 1,510
     - ``pick_second_i[0]`` to ``resv_q[438]_reg``, 18 cells
     - ``make synth-block BLOCK=msf_om_resv``
   * - ``msf_om_rows``
     - 352
     - 36
     - 44
     - 776 (reg2out)
     - 1,506
     - free-row RAM to ``row_o[2]``, 9 cells
     - ``make synth-block BLOCK=msf_om_rows``
   * - ``msf_om_aq``
     - 3,570
     - 41
     - 357
     - 434 (reg2out)
     - 1,013
     - lane RAM 5 to ``fatal_o``, 17 cells
     - ``make synth-block BLOCK=msf_om_aq``
   * - ``msf_om_slice``
     - 23,799
     - 1,200
     - 2,453
     - 845 (reg2out)
     - 1,580
     - bank RAM 5 to ``raw_o[93]``, 9 cells
     - ``make synth-block BLOCK=msf_om_slice``
   * - ``msf_om_word``
     - 12,642
     - 1,152
     - 1,614
     - 304 (reg2out)
     - 682
     - ``raw[495]_reg`` to ``uncorr_o[6]``, 20 cells
     - ``make synth-block BLOCK=msf_om_word``
   * - ``msf_om_head``
     - 10,690
     - 960
     - 1,318
     - 829 (in2reg)
     - 854
     - ``word_uncorr_i[25]`` to ``eg_hdr_o[206]_reg``, 13 cells
     - ``make synth-block BLOCK=msf_om_head``
   * - ``msf_isched_elig``
     - 51,078
     - 3,979
     - 6,205
     - 265.5 (in2out)
     - 340.6
     - ``rd_voq_i[1]`` to ``stale_o``, 13 cells
     - ``make synth-block BLOCK=msf_isched_elig``
   * - ``msf_isched_cred``
     - 1,688
     - 140
     - 218
     - 422.9 (reg2reg)
     - 422.9
     - credits-out copy A read-modify-write, 30 cells
     - ``make synth-block BLOCK=msf_isched_cred``
   * - ``msf_isched_cal``
     - 8,991
     - 573
     - 1,022
     - 207.6 (reg2out)
     - 208.2
     - ``u_tbl.fwd_q_reg`` to ``corr_o``, 25 cells
     - ``make synth-block BLOCK=msf_isched_cal``
   * - ``msf_isched_launch``
     - 3,833
     - 789
     - 514
     - 636 (in2out)
     - 1,501
     - ``ph_i`` to ``ret_vld_o``, 4 cells
     - ``make synth-block BLOCK=msf_isched_launch``
   * - ``msf_isched_table``
     - 253
     - 14
     - 24
     - 1,063 (reg2out)
     - 1,751
     - ``g_copy[1].u_ram`` to ``rdata_o[13]``, 4 cells
     - ``make synth-block BLOCK=msf_isched_table``
   * - ``msf_voq_mgr``
     - 22,280
     - 2,402
     - 2,760
     - 334 (reg2reg)
     - 334
     - ``ph_q_reg`` to ``free_cnt_q[9]_reg``, 40 cells
     - ``make synth-block BLOCK=msf_voq_mgr``
   * - ``msf_ingress_rx``
     - 7,127
     - 839
     - 872
     - 939 (in2reg)
     - 1,033
     - ``port_idx_i[2]`` to ``cell_q[316]_reg``, 10 cells
     - ``make synth-block BLOCK=msf_ingress_rx``
   * - ``msf_credit_out``
     - 18,341
     - 1,249
     - 2,051
     - 99.3 (in2out)
     - 786.7
     - ``weight_i[23]`` to ``grant_src_o[3]``, 18 cells
     - ``make synth-block BLOCK=msf_credit_out``
   * - ``msf_egress``
     - 5,146
     - 159
     - 614
     - 264 (reg2out)
     - 887
     - beat RAM to ``m_axis_tuser_o[8]``, 20 cells
     - ``make synth-block BLOCK=msf_egress``

``msf_slot_alloc`` was measured before the age override, and its run after
it was stopped for lack of memory.

The blocks of the vector plane were measured after their last change, with
the same script.

.. list-table:: Vector plane blocks at 2,083 ps, slow corner
   :header-rows: 1

   * - Block
     - Cells
     - Worst slack in ps
     - Measured by
   * - ``msf_isched_req``
     - 36,253
     - 150.5
     - ``make synth-block BLOCK=msf_isched_req``
   * - ``msf_isched_ctr``
     - 24,119
     - 88.0
     - ``make synth-block BLOCK=msf_isched_ctr``
   * - ``msf_isched_credit_rx``
     - 19,472
     - 256.5
     - ``make synth-block BLOCK=msf_isched_credit_rx``
   * - ``msf_isched_meter``
     - 36,544
     - 88.7
     - ``make synth-block BLOCK=msf_isched_meter``
   * - ``msf_credit_lane``
     - 18,424
     - 158.7
     - ``make synth-block BLOCK=msf_credit_lane``
   * - ``msf_credit_build``
     - 23,294
     - 423.9
     - ``make synth-block BLOCK=msf_credit_build``
   * - ``msf_credit_apply``
     - 27,245
     - 274.1 (748.8 register to register)
     - ``make synth-block BLOCK=msf_credit_apply``

``msf_isched_plane_rx`` is laid out through its two leaves,
``msf_isched_credit_rx`` and ``msf_isched_meter``. Before the split it was
one block of 63,938 cells with 23.8 ps of slack. The accepted changes cross
from the receiver to the meter unregistered, so the receiver checks the two
fields of a word side by side to meet the output budget. Both words are
applied from registers that hold the copy row and its room, so its worst
path runs from the registered field A through the range checks to
``change_row_o``.
``msf_credit_apply`` applies field A and field B of a request
word in two registered cycles, and its worst path now runs from the store
row (``ctr_i``) through field A to the register between the fields. The
k = 2 build applies both fields in one cycle and is not timed. Every block
in the first table meets the clock. The output module is laid out from the eight
blocks above, each synthesized alone at its ``CFG_64`` defaults:
``msf_om_slice`` at 36 bits (the widest of its 18 instances, two per data
word and two of 33 and 34 bits for the header) and ``msf_om_resv`` with the
8 banks of one of its two instances. The thinnest margin of the output
module is the allocation chain inside ``msf_om_alloc`` (119 ps,
register to register), four lane picks in series in one cycle. The RAMs of
the slices hold 113 rows because of the row bound in the unit chapter.

The changes that closed the earlier misses were, in the output module,
free-row counts kept inside ``msf_om_alloc`` and compared one phase ahead,
registered reservation lookups, registered write enables, write lanes and
row pops, and population counts and pairwise lane ranks in ``msf_om_ctrl``
in place of lane-by-lane chains, and elsewhere a find-first tree in
``msf_rr_arb`` in place of a priority scan, and the egress cell store in
``msf_ram_1r1w`` in place of a 4,176-bit flop array.

``msf_isched_elig`` contains ``msf_isched_hold``, ``msf_isched_cred`` and
``msf_isched_cal``, so its row includes theirs. It keeps the credited counts
in SECDED tables and the long holds in a release calendar, with only the
credited levels, hold states, fresh marks and the release row of the 256
VOQs in flops. With the counts and release slots in flops it was 82,341
cells. Its RAMs are five 256 x 16 tables (three copies of credits in, two
of credits out) and one 256 x 288 calendar. Its own level is 20,160 cells
with 1,396 flops, ``msf_isched_hold`` 23,529 cells with 1,861 flops,
``msf_isched_cal`` 1,752 cells with 283 flops and its table 3,912 cells,
and the ten ``msf_isched_phase`` copies of the hold block and the credit
tables 4 cells each (the ``leaf`` lines of the same run), so every leaf is
under the leaf budget. The input-to-register group has 403.2 ps of slack
and the register-to-register group 340.6 ps, the latter on the
read-modify-write of a calendar row from the table's forwarding register
to the RAM input. The sweep count leaves ``msf_isched_cred`` from flops,
so the worst path of the block runs from the sweep address through the
stale bit to ``stale_o``.

No RAM read and no port lies on the path into the count report. The
calendar reads each release row a slot ahead and registers it corrected,
the credit tables form the fourth credited level of the picked VOQ in
phase 0 from a third copy of credits in and register it, and the hold
block compares the step phases with a local copy of the low slot bits
(``a_slot_copy`` checks it against ``tb_i``). The report and the hold
flops load only in phase 1 and the pick reads the admission only in phase
0, so both are built with their phase as a constant (see the ingress
scheduler chapter). Before these changes the block missed by 67.3 ps from
the calendar table's forwarding register through its SECDED decoder into
the report register, and by 54.0 ps from the ``tb_i.ph`` input through the
refresh output of ``msf_isched_cred``. The report still reaches the
allocator in the same slot as before, so no protocol timing changed.

Notes on the results
--------------------

The allocator slice and the whole slot allocator meet the clock with
margin. The slice contains only its eight ``msf_alloc_port`` leaves of
4,670 cells each and one ``msf_alloc_occ`` leaf of 7,043 cells with 384
flops, which holds the occupancy column (the ``leaf`` lines of the slice
run). The loop from occupancy to grant to occupancy, including the
column hand-over between slices, was timed inside ``msf_slot_alloc`` and
not split at a block boundary. The slot allocator is 280,000 cells, so it
must be laid out through the leaves of its slices, because a whole
``msf_alloc_slice`` is 44,412 cells.

``msf_isched_table`` was run with two read ports and the counter width and
depth of the request table in ``msf_isched_ctr``.

What was not run
----------------

* No wire load, placement, clock tree or reset buffering. Expect the
  slack of every block to shrink once wires are added.
* No hold analysis and no fast corner.
* The RAM black boxes carry the typical-corner timing of the platform's
  fake macros, not characterized SRAMs.
* ``msf_credit_sched``, ``msf_credit_lane``, ``msf_vomq_bank``, the Clos
  core, the registers, the statistics and the top level were not
  synthesized. ``msf_om`` and ``msf_om_data`` were not synthesized whole,
  only their leaves.
* ``msf_alloc_port``, ``msf_alloc_slice`` and ``msf_slot_alloc`` were
  timed before the last change of the arbiter, which they do not use, and
  ``msf_isched_launch`` and ``msf_ingress_rx`` before the last change of
  the ingress blocks, which left their RTL unchanged.
* The full-size figures are in the next section, and the layout results
  in :doc:`layout`.

Full-size synthesis
-------------------

``make synth`` synthesizes every distinct unit of ``msf_fabric_cell`` at
``CFG_64`` and the whole 16-port fabric, and times each at the slow corner
with the constraints that layout uses. The units are found by
``syn/units.py``, which walks the instances down from the top and leaves
out the shared pieces of ``rtl/common.f`` and the checkers, which have no
outputs, so a new leaf module is picked up without a change to the flow.
You run one design with ``make synth-unit-msf_egress``.

Each run is ``syn/synth.sh`` with ``RAM_MODE=macro``. The RAM wrappers are
built as layout builds them (see :doc:`layout`). Arrays of 1,024 bits or
more become the platform's fake macros with their own Liberty timing, and
smaller arrays become flops, so the cell counts below include those flops
and are larger than the block figures above, where every wrapper is a
black box. Each design writes ``build/results/synth/<design>``, and the
target ends with a table of every design, with its largest leaf, and a line
for every design that did not pass. A unit passes when it has no negative
setup slack.

Hierarchy and leaves
~~~~~~~~~~~~~~~~~~~~

A design keeps its hierarchy at the boundary of every unit below it, and
only the shared pieces are flattened into the unit that uses them. The
frontend (``read_slang`` with instance caching) builds one module per
distinct parameter set, so a leaf that is instantiated many times is mapped
once. OpenSTA then times the hierarchical netlist as a whole, across the
leaf boundaries, or through models of its leaves when the design has more
than 1,000,000 cells (see "Timing through leaf models" below). The leaf budget of 40,000 cells applies to every module
on its own, without the leaves below it. ``summary.txt`` gives one
``leaf`` line per distinct module with its own cells, flops and number of
copies, and ``stat_modules.txt`` has the cell list of each.

Note that nothing is optimized across a kept boundary. A constant on a leaf
input, such as an identity crossbar select, is no longer propagated into
the leaf, and ABC maps each leaf with the same driver and load at its ports
as a block. A path that
crosses leaves is therefore timed correctly only in the parent. The
``ram_macro`` lines of a summary count each RAM wrapper once per distinct
module, not per instance, while the ``pdk_macro`` lines count instances.

The totals of a design (cells, flops and area) are the ``design
hierarchy`` section of the statistics of the kept hierarchy, so the script
no longer flattens a copy of the netlist to count it. They leave out the
``$scopeinfo`` markers of Yosys, which a flattened count included, so the
Clos core now counts 1,548,304 cells where the flattened count gave
1,548,536 for the same netlist.

When the frontend flattens every instance, the output module goes to
mapping as one netlist of about 890,000 cells, with each of its 18 slices,
8 address queues and 16 row blocks mapped separately. A flat run of it was
stopped before it finished and was not repeated. With the hierarchy kept,
``make synth-unit-msf_om`` takes 461 s with a peak of 2.8 GB (in the timing
run) and ``make synth-unit-msf_om_data`` 287 s with 1.8 GB.
``msf_om_ctrl`` and ``msf_om_alloc`` have no unit below them, so their
netlists are the same either way. They take 73 s and 36 s and stay below
0.3 GB, and no cause was recorded for the flat runs that did not finish.

Buffers on ports
~~~~~~~~~~~~~~~~

Before the netlist is written, the script hides the names of internal wires
(``rename -hide``), splits the remaining buses into bits (``splitnets``),
removes unused wires (``opt_clean -purge``) and then lets ``insbuf`` place
a ``BUFx2`` on every connection that is left. A connection is left only
where two ports of a module share one net, for example an input passed
straight to an output or one net that drives two output bits, because the
netlist has no other way to join two port names. A buffer on such a wire
carries no logic, but it is a real cell in layout. The split into bits is
needed because two bits of one bus on the same net, which merged flops
leave behind, otherwise lost their driver in the clean, and ``check
-assert`` stopped the run.

Earlier runs placed ``insbuf`` before the clean. Yosys keeps a named wire
driven by a flop or by a leaf output in preference to the output port that
it feeds, so every such port bit was written as an alias of that wire, and
``insbuf`` turned each alias into a buffer. This added one buffer per bit
of every output port driven from a flop or a leaf, and one per bit of
every named internal alias. The own level of ``msf_clos_core`` had 75,078
buffers, nearly all of them from ``insbuf``, out of 114,391 cells, and the
whole core had about 2.48 million cells. Rows of the table below that were measured before this change say
so, and their cell counts include those buffers. The layout flow
synthesizes the RTL itself with the OpenROAD flow scripts, flat and with
the clean ahead of ``insbuf``, and does not read this netlist, so it is not
affected.

Timing through leaf models
~~~~~~~~~~~~~~~~~~~~~~~~~~

A design of more than 1,000,000 cells (``STA_FLAT_MAX_CELLS``) is timed
through models of the modules below it, because OpenSTA does not finish a
flat run of the Clos core within the memory of this machine. You can time
any synthesized design either way with

.. code-block:: sh

   make sta-hier DESIGN=msf_clos_core
   make sta-flat DESIGN=msf_ingress_sched

which reads the netlist that ``make synth-unit-DESIGN`` left in
``build/synth_full/DESIGN`` and writes its reports and summary to
``build/sta_hier/DESIGN`` or ``build/sta_flat/DESIGN``. The script is
``syn/sta.sh``, and the method is in ``syn/sta_hier.py``,
``syn/sta_level.tcl`` and ``syn/sta.tcl``.

Every module of the netlist is timed on its own, from the leaves up. A
leaf is read from its own netlist, and a module with children is read with
each child replaced by its model. Each run takes the clock, its
uncertainty and the reset false path of ``syn/constraints.sdc``, writes
the module's model with OpenSTA's ``write_timing_model``, and then reports
the worst path that starts and ends inside the module, with its port
delays removed. The top is timed last with its children as models and the
full constraints, so its paths from and to ports keep the 30 percent
budgets of a flat run. The worst slack of the design is the lowest of the
top's and of every module's internal figure. The summary lists each
module's internal path as a group named after the module, and the totals
and counts of failing endpoints below the top are taken once per distinct
module, not per instance.

.. list-table:: What a model holds
   :header-rows: 1

   * - Arc
     - Value
   * - input to ``clk_i``, setup and hold
     - one value per input and edge, the worst over every register that
       the input reaches
   * - ``clk_i`` to output
     - the latest arrival at the output, as a table over the output load
   * - input to output
     - the latest combinational delay, as a table over the output load
   * - every pin
     - its capacitance inside the module

A model keeps no dependence on the slew at an input, so the slews are
found first. Models are built once with a nominal input slew of 20 ps
(``SYN_LEVEL_SLEW``), then each level is timed from the top down to record
the slew at every model input, and the models are built again with the
worst slew that any instance of the module sees at each input. The slew at
an input depends only on the cell that drives it and on the input's
capacitance, so this second set of models is final. The model is built
without the driving cell of ``syn/constraints.sdc``, because the parent
times the real driver.

The top is timed in blocks of 4,000 input ports (``SYN_INPUT_BLOCK``),
each block in its own OpenSTA run, and one more run times the paths from
registers. OpenSTA keeps separate arrival tags for every input delay, and
the time of a timing update grows much faster than the number of inputs
with a delay. On the top level of the Clos core (57,985 input ports) it
took 6 s of work for 4,000 inputs, 16 s for 8,000 and 142 s for 16,000,
and a run with every input delay had not finished after 30 minutes. A
path depends only on the delay of its own input, so the worst path of
each group and the worst slack of each endpoint over the blocks are those
of one run.

The models leave out the following, so a figure from them can differ from
a flat run:

* the input slew beyond the worst one seen at that input, which makes a
  path into a lightly driven instance slightly pessimistic;
* the load that an output net has inside the module, which the model
  counts at the parent only through the driver's table over the external
  load;
* every earliest delay, because the model carries only the latest clock
  to output and combinational delays, so no hold check across a module
  boundary is made (see below);
* the reset, whose false path leaves ``rst_ni`` without arcs;
* an output tied to a constant inside the module, which has no arc and is
  listed by ``check_setup`` as an unconstrained endpoint of the parent.

As in every figure of this chapter, there are no wires between the units
or inside them, the clock is ideal with no skew between units, and no
high-fanout net is buffered.

.. list-table:: The same netlists timed flat and through models
   :header-rows: 1

   * - Design
     - Flat (``make sta-flat``)
     - Through models (``make sta-hier``)
     - Worst path
   * - ``msf_ingress_sched``
     - 48.9 ps
     - 47.8 ps
     - ``u_elig/u_cred/u_in_tbl/fwd_q[0]_reg`` to
       ``u_elig/u_cred/u_in_tbl/fwd_cw_q[4]_reg`` in both
   * - ``msf_voq_mgr``
     - 305.2 ps
     - 301.9 ps
     - flat ``cell_i[348]`` to ``u_len/raddr_q[5]_reg``, through models
       ``enq_q[6]_reg`` to ``free_cnt_q[10]_reg``

In ``msf_ingress_sched`` both runs find the read-modify-write of
credits-in copy A, which leaves the table ``u_in_tbl``, passes the logic
of ``msf_isched_cred`` and returns to the table. The model run gives
1.1 ps less, because the setup value of the table input is the worst over
its registers and both edges. Its input path to ``u_req`` has 287.9 ps in
both runs. In ``msf_voq_mgr`` the input path to ``u_len`` has 305.2 ps in
both runs. The register path from ``enq_q[6]_reg`` passes the
combinational arc of ``u_len`` from its inputs to ``rdata_o``, which the
model gives as the worst over its inputs and edges, so it has 301.9 ps
against 307.0 ps flat and becomes the worst path. The ``msf_voq_mgr``
netlist is from ``syn/synth.sh`` run alone with ``RAM_MODE=macro``, and
the one of ``msf_ingress_sched`` from ``make
synth-unit-msf_ingress_sched``.

No hold analysis is made. The platform has fast-corner libraries for the
standard cells but not for its RAM macros, and the models carry no
earliest delays, so a hold figure across units could only come from a
flat run, which does not fit.


Results
~~~~~~~

The rows of ``msf_clos_core`` and ``msf_slot_alloc`` at the end were
measured with the hierarchical flow and the buffer change above, on the RTL
of this tree, and the Clos core was timed through leaf models. The rows of ``msf_stats``, ``msf_voq_mgr``, ``msf_clos_xbar``
and the four output module designs were measured with the hierarchical
flow before the buffer change, so their cell counts include the port
buffers. The ``msf_clos_xbar`` row also predates the select register in the
crossbar, and its worst path starts at a port that the crossbar no longer
has. The other rows were measured with the earlier flat flow and were
not run again. Their totals are comparable with the hierarchical ones, but
they have no leaf figures.

.. list-table:: Full-size figures at 2,083 ps, slow corner
   :header-rows: 1

   * - Design
     - Cells
     - Flops
     - Macros
     - Worst slack in ps (group)
     - Worst path
     - Measured by
   * - ``msf_regs``
     - 12,691
     - 1,542
     - none
     - 473 (reg2reg)
     - ``err_delta_q[2]_reg`` to ``err_count_q[18]_reg``
     - ``make synth-unit-msf_regs``
   * - ``msf_stats``
     - 90,408
     - 11,064
     - 16 x ``fakeregfile_64x64``
     - 270 (in2reg)
     - ``rd_i`` to ``g_group[0].u_acc/g_row[6].g_ev[20].g_acc.acc_q[2]_reg``
     - ``make synth-unit-msf_stats``
   * - ``msf_ingress_rx``
     - 7,127
     - 839
     - none
     - 939 (in2reg)
     - ``port_idx_i[2]`` to ``cell_q[316]_reg``
     - ``make synth-unit-msf_ingress_rx``
   * - ``msf_voq_mgr``
     - 28,785
     - 2,414
     - 12 x ``fakeram7_256x256``, 24 x ``fakeregfile_128x64``
     - 290 (reg2reg)
     - ``ph_q_reg`` to ``free_cnt_q[10]_reg``
     - ``make synth-unit-msf_voq_mgr``
   * - ``msf_egress``
     - 5,210
     - 160
     - 2 x ``fakeregfile_128x64``, 7 x ``fakeregfile_32x46``
     - 332 (reg2out)
     - ``u_beat_ram.g_macro.g_row[0].g_col[3].g_d32.u_macro`` to ``ev_o[1]``
     - ``make synth-unit-msf_egress``
   * - ``msf_vomq_bank``
     - 16,461
     - 1,482
     - 3 x ``fakeram7_256x256``
     - 187 (in2reg)
     - ``in_i[327]`` to ``arr_hdr_q[28]_reg``
     - ``make synth-unit-msf_vomq_bank``
   * - ``msf_clos_xbar``
     - 53,942
     - 2,864
     - none
     - 1,016 (in2reg)
     - ``sel_i[21]`` to ``g_slice[0].u_slice/data_q[635]_reg``
     - ``make synth-unit-msf_clos_xbar``
   * - ``msf_alloc_slice``
     - 29,819
     - 1,992
     - none
     - 504 (in2reg)
     - ``cnt_i[389]`` to ``g_port[3].u_port.many_flows_q_reg``
     - ``make synth-unit-msf_alloc_slice``
   * - ``msf_voq_table``
     - 412
     - 29
     - 2 x ``fakeregfile_128x64``
     - 354 (in2out)
     - ``waddr_i[0]`` to ``rdata_o[0]``
     - ``make synth-unit-msf_voq_table``
   * - ``msf_isched_ctr``
     - 28,240
     - 3,483
     - 10 x ``fakeregfile_128x64``
     - 258 (reg2out)
     - ``u_grant_tbl.g_copy[0].u_ram.g_macro.g_row[1].g_col[0].g_d128.u_macro`` to ``add_o``
     - ``make synth-unit-msf_isched_ctr``
   * - ``msf_isched_req``
     - 11,447
     - 907
     - 5 x ``fakeregfile_128x64``
     - 521 (in2reg)
     - ``msg_val_i[0]`` to ``req_q[6]_reg``
     - ``make synth-unit-msf_isched_req``
   * - ``msf_isched_launch``
     - 3,833
     - 789
     - none
     - 636 (in2out)
     - ``ph_i`` to ``ret_vld_o``
     - ``make synth-unit-msf_isched_launch``
   * - ``msf_credit_lane``
     - 18,437
     - 2,649
     - 42 x ``fakeregfile_32x46``
     - 175 (in2out)
     - ``word0_i[71]`` to ``crd_o[7]``
     - ``make synth-unit-msf_credit_lane``
   * - ``msf_credit_out``
     - 26,720
     - 1,252
     - none
     - 84 (in2out)
     - ``weight_i[15]`` to ``grant_src_o[5]``
     - ``make synth-unit-msf_credit_out``
   * - ``msf_alloc_port``
     - 3,030
     - 201
     - none
     - 240 (in2reg)
     - ``occ_i[11]`` to ``win_q[6]_reg``
     - ``make synth-unit-msf_alloc_port``
   * - ``msf_isched_table``
     - 352
     - 16
     - 4 x ``fakeregfile_128x64``
     - 1,038 (reg2out)
     - ``g_copy[0].u_ram.g_macro.g_row[0].g_col[0].g_d128.u_macro`` to ``rdata_o[10]``
     - ``make synth-unit-msf_isched_table``
   * - ``msf_om_rows``
     - 5,211
     - 754
     - none
     - 895 (reg2out)
     - ``u_ram.rdata_o[6]_reg`` to ``row_o[5]``
     - ``make synth-unit-msf_om_rows``
   * - ``msf_om_aq``
     - 26,928
     - 3,574
     - none
     - 421 (in2out)
     - ``slot_end_i`` to ``fatal_o``
     - ``make synth-unit-msf_om_aq``

   * - ``msf_om``
     - 896,288
     - 68,790
     - 288 x ``fakeram7_256x256``, 16 x ``fakeregfile_128x64``
     - 57 (reg2reg)
     - ``u_alloc/lk_xeq_q[2]_reg`` to ``u_alloc/c1_w1_q[14]_reg``
     - ``make synth-unit-msf_om``
   * - ``msf_om_data``
     - 542,905
     - 31,080
     - 288 x ``fakeram7_256x256``
     - 407 (reg2reg)
     - ``g_word[5].u_word/raw[206]_reg`` to ``u_head/eg_hdr_o[139]_reg``
     - ``make synth-unit-msf_om_data``
   * - ``msf_om_ctrl``
     - 31,419
     - 1,424
     - none
     - 332 (in2out)
     - ``row_i[46]`` to ``aq_push_entry_o[14]``
     - ``make synth-unit-msf_om_ctrl``
   * - ``msf_om_alloc``
     - 18,821
     - 1,350
     - none
     - 119 (reg2reg)
     - ``lk_xeq_q[2]_reg`` to ``c1_sel_q[63]_reg``
     - ``make synth-unit-msf_om_alloc``

   * - ``msf_clos_core``
     - 1,549,865
     - 147,979
     - none
     - 1,179.8 (in2reg)
     - ``launch_i[11066]`` to ``g_module[3].u_im``
     - ``make synth-unit-msf_clos_core``, timed with ``make sta-hier
       DESIGN=msf_clos_core``
   * - ``msf_slot_alloc``
     - 339,342
     - 25,353
     - none
     - 539.7 (in2reg)
     - ``tb_i[0]`` to
       ``g_slice[0].u_slice/g_port[0].u_port/many_flows_q_reg``
     - ``make synth-unit-msf_slot_alloc``

.. list-table:: Leaves of the designs measured with the hierarchical flow
   :header-rows: 1

   * - Design
     - Leaf (instance)
     - Copies
     - Cells
     - Flops
   * - ``msf_stats``
     - ``msf_stats`` (top)
     - 1
     - 12,871
     - 411
   * -
     - ``msf_stats_acc`` (``g_group[0]``, with the OM counters)
     - 1
     - 23,113
     - 3,156
   * -
     - ``msf_stats_acc`` (``g_group[1]`` to ``g_group[3]``)
     - 3
     - 18,140
     - 2,499
   * - ``msf_clos_xbar``
     - ``msf_clos_xbar`` (top)
     - 1
     - 3,051
     - 8
   * -
     - ``msf_clos_xbar_slice`` (90 bits)
     - 3
     - 12,825
     - 720
   * -
     - ``msf_clos_xbar_slice`` (87 bits)
     - 1
     - 12,412
     - 696
   * - ``msf_voq_mgr``
     - ``msf_voq_mgr`` (top)
     - 1
     - 22,136
     - 1,709
   * -
     - ``msf_voq_table`` (``u_len``, ``u_seq``, ``u_free`` and ``u_link``, ``u_head`` and ``u_tail``)
     - 6
     - 2,016, 2,233, 785 (2), 412 (2)
     - 286, 291, 35, 29
   * - ``msf_om``
     - ``msf_om`` (top)
     - 1
     - 32
     - 0
   * -
     - ``msf_om_ctrl``
     - 1
     - 31,375
     - 1,424
   * -
     - ``msf_om_aq``
     - 8
     - 30,179
     - 3,985
   * -
     - ``msf_om_resv`` (two parameter sets)
     - 2
     - 28,072 and 28,106
     - 1,240
   * -
     - ``msf_om_alloc``
     - 1
     - 18,778
     - 1,350
   * -
     - ``msf_om_rows``
     - 16
     - 356
     - 36
   * -
     - ``msf_om_data``
     - 1
     - 9,768
     - 0
   * -
     - ``msf_om_slice`` (data words 0 to 3, words 4 to 7, header high and low)
     - 8, 8, 1, 1
     - 23,742, 22,589, 21,423, 20,836
     - 1,200, 912, 864, 840
   * -
     - ``msf_om_word`` (words 0 to 3, words 4 to 7)
     - 4, 4
     - 11,712, 15,643
     - 1,152, 1,728
   * -
     - ``msf_om_head``
     - 1
     - 10,646
     - 960

``msf_om_data`` run alone gives leaves within 6 percent of those in the
table (15,439 cells for the words 4 to 7 of ``msf_om_word``). The two new
leaves were also run alone at their parameter defaults, which cover their
largest use. ``msf_clos_xbar_slice`` at 96 bits is 13,692 cells with 768
flops and 1,040 ps of slack (``make synth-unit-msf_clos_xbar_slice``), and
``msf_stats_acc`` with the OM counters is 23,108 cells with 3,156 flops and
878 ps (``make synth-unit-msf_stats_acc``). Every leaf is under the budget
of 40,000 cells.

The statistics block keeps its accumulators in four ``msf_stats_acc``
blocks of 16 rows and answers a read by draining the row out of turn, so
the 2,048-way read multiplexer of the accumulators is gone. It was 99,706
cells in one module before. The crossbar is cut into slices of at most 96
bits, so its total is unchanged (54,006 cells before) while every leaf is
about 13,000 cells.

The Clos core was run with ``make synth-unit-msf_clos_core`` after the
buffer change above and after two changes to its RTL. The credit lane
select, a k:1 multiplexer per credit word that sat in the core's own level,
is now a lane register built from ``msf_clos_xbar``, and the COM input
register is a plain register row (``msf_clos_lane_dly``) in place of a
crossbar with the identity select. That run gave an own level of 1,090
cells with 241 flops (the time base, the select registers and 60 ABC
buffers), against 114,391 cells, 75,078 of them ``insbuf`` buffers, for the
RTL and script before these changes.

The selects now reach the crossbars through a pipeline (see "Select
distribution" in the Clos core chapter). Each of 28 ``msf_clos_sel_lookup``
leaves counts the cycles of the slot period in its own copy of the time
base and registers its table row two cycles ahead, and every crossbar
stages the select in its own register before its valid bits and slices
load it. The core was run again with ``make synth-unit-msf_clos_core`` on
this RTL. The target took 61 minutes on a loaded machine, about 13 of
them in synthesis, with 1.0 GB resident at most. The own level is 43 cells with
11 flops, the time base alone. The whole core is 1,549,865 cells with
147,979 flops and an area of 200,555 um2, which is 1,561 cells and 2,112
flops more than the run before. The slices are unchanged. The leaves
below are from this run.

.. list-table:: Leaves of ``msf_clos_core`` (``make synth-unit-msf_clos_core``)
   :header-rows: 1

   * - Leaf (instance)
     - Copies
     - Cells
     - Flops
   * - ``msf_clos_core`` (top)
     - 1
     - 43
     - 11
   * - ``msf_clos_sel_lookup`` (per-module IM, credit lane and credit IM
       selects)
     - 24
     - 83 to 107
     - 21
   * - ``msf_clos_sel_lookup`` (shared CIM, COM and lane CIM selects)
     - 4
     - 61
     - 18
   * - ``msf_clos_xbar_slice`` (cell links, 90 bits)
     - 72
     - 9,998
     - 744
   * - ``msf_clos_xbar_slice`` (cell links, 87 bits)
     - 24
     - 9,681
     - 720
   * - ``msf_clos_xbar_slice`` (lane words, 96 bits)
     - 40
     - 12,489
     - 792
   * - ``msf_clos_xbar`` (every crossbar)
     - 64
     - 202
     - 56
   * - ``msf_clos_lane_dly`` (COM input, 357-bit links)
     - 8
     - 5,713
     - 2,856
   * - ``msf_clos_lane_dly`` (request and credit delay rows)
     - 16, 8
     - 1,537
     - 768

A lookup has 7 count flops and fewer than 24 select flops, because
synthesis merges the select bits that follow the same function of the
count. Each merged flop drives the other output bits through ``insbuf``
buffers, so every output bit of a lookup is its own net in the core. The
select reset values differ between modules, so the frontend builds one
module per reset value, and the run maps 8 distinct modules of each slice
width.

In the netlist of this run no net of the core's own level drives more than
8 loads (a shared lookup output into the 8 crossbars of its stage), and no
net of an ``msf_clos_xbar`` more than 13, apart from the clock, the reset
and the tie cells. One ``TIELOx1`` in the core drives the 320 unused valid
inputs of the lane crossbars and one ``TIEHIx1`` the 75 constant enables.
These nets are constant, so they carry no timed path. The counts were
taken from ``netlist.v`` with a script outside the repository.

The core is timed through models of its leaves (see "Timing through leaf
models" above) by the timing step of ``make synth-unit-msf_clos_core``,
which selects that method for a design of this size, and again with
``make sta-hier DESIGN=msf_clos_core`` (42 minutes, 1.0 GB resident at
most), which gave the same figures. It meets the clock
with 1,179.8 ps of slack and no failing endpoint. The worst path runs from
the input port ``launch_i[11066]`` into the valid bits of
``g_module[3].u_im``, with the 30 percent input budget and a setup value
of 206.2 ps in the crossbar's model. The worst register-to-register path of the top
level is the time base increment, from ``tb_q[0]_reg`` to
``tb_q[10]_reg`` in 5 cells, with 1,665.9 ps, and ``tb_o[0]`` has
1,250.5 ps. Inside the leaves the worst path has 1,569.2 ps in the lane
crossbar slices, as before, every ``msf_clos_xbar`` has at least
1,708.2 ps and every lookup at least 1,631.6 ps.

Before this change the same run missed the clock by 2,795.3 ps at 1,250
endpoints, all in the core's own level. 1,240 endpoints were the
next-select inputs of every crossbar, 9 were time base flops and one was
``tb_o[1]``. The worst path ran from ``tb_q[1]_reg``, whose output drove
97 loads, through a buffer and the table logic to an ``AO21x1`` with 65
loads and an ``INVx1`` with 64, into a crossbar select input, because
every select bit that the core computed went to the matching input of
every crossbar of a stage and nothing buffers a net before placement.
Before every crossbar registered its own select, a hand run against leaf
models missed by 451.5 ps from two merged select flops, each of which
drove the select pins of 16 crossbars through one inverter. A flat run of
the timing step stopped at 3.9 to 4.2 GB without a report, and a run with
a 10 GB limit had written no report after about 95 minutes.

The slot allocator was timed whole with ``make synth-unit-msf_slot_alloc``
on the RTL of this tree. It is 339,342 cells with 25,353 flops and meets
the clock, and the run took 11 minutes with 1.5 GB at most. The worst path
is 539.7 ps, from ``tb_i[0]`` through the phase enable of a port decider
to its flow count register. The register-to-register group has 621.6 ps,
from a column register of ``msf_alloc_occ`` through 27 cells of a port's
decision to its winner register, and the register-to-output group has
1,233.3 ps.

The previous run missed by 62.0 ps at 256 endpoints. Its worst path
started at one age tick flop in the allocator's own level, whose inverter
drove 257 loads in the 64 port deciders in 1,025 ps. Every
``msf_alloc_port`` now registers its own age tick from the same slot
compare, and every ``msf_alloc_occ`` its own read-out selects, so no flop
of the allocator's own level drives more than one leaf.

The own level of ``msf_slot_alloc`` is now 171 cells with 25 flops, against
51,432 cells with 3,098 flops before. The read-out of the occupancy columns
onto ``occ_o`` moved into ``msf_alloc_occ``, where the slice that holds a
column puts it in row order and the block of its CIM output registers it.
``msf_alloc_occ`` grew from 4,667 to 4,673 cells with 384 flops to 13,022
to 13,037 cells with 774 flops (8 copies), and ``msf_alloc_port`` is 3,671
cells with 299 flops (64 copies). ``msf_alloc_slice`` has no cells of its
own. The whole block is 13,860 cells larger than before, so the read-out
costs more spread over eight leaves than it did in one module. The run
includes the reset values of phase 0 on the five read-out select flops of
each ``msf_alloc_occ``, and gives the same slack, paths and leaf sizes as
the run before that change. Its total of 339,342 cells is counted from the
statistics hierarchy, where the run before counted 339,422 in a flattened
copy.

Timing misses
~~~~~~~~~~~~~

``msf_om`` met the clock after one change. It missed by 22 ps at four
endpoints, where the time base (``tb_i[0]``) entered an address queue, left
it through 6 cells as a correction flag and was added up in
``msf_om_ctrl`` through 25 more before ``ev_o[23]``. Neither leaf missed
alone, because each saw the other side as a port with the 30 percent
budget. ``msf_om_ctrl`` now registers every event flag before it adds them
up, so no path from a port or another leaf reaches the event counters, and
an event flagged in phase 1 of a slot is reported one slot later than
before. This cost 81 flops. The worst path of ``msf_om`` is now the
allocation chain in ``msf_om_alloc`` at 57 ps, register to register, which
was the same before the change. The same leaf gives 119 ps when it is run
alone, and the cause of the difference was not investigated. The worst
path from a port is ``tb_i[8]`` to ``u_ctrl/aq_pop_q[6]_reg`` at 370 ps.

``msf_voq_mgr`` met the clock after two changes. The correction flags are
registered before they are counted, which took the time base out of the
32-cell path to ``corr_cnt_q``. With that path gone and the hierarchy kept
at the state tables, the next one ran from ``tb_i[0]`` through the length table
to ``free_cnt_q`` at -609 ps. The phase now
comes from a local flop that toggles with the time base, which leaves the
same reset in phase 0 (``a_phase_copy`` checks it), so no path starts at
the port.

In ``msf_credit_lane`` the OM index (``om_idx_i``) once reached the
round-robin pointer through 54 cells, at -614 ps. The lane now registers
its row indices one cycle ahead.

Every input pin of the lane's store macros is driven from a flop of the
lane or tied off, because the macro clock arrives late after clock tree
synthesis and a pin fed from a port missed hold in layout. The write-backs
of both stores pass through write registers, and the read addresses are
selected by the lane's own phase flop. You can check this on the netlist of
``make synth-unit-msf_credit_lane`` in OpenSTA with ``find_timing_paths
-from [all_inputs -no_clocks] -to $pins -unconstrained -path_delay
min_max``, where ``$pins`` holds the input pins of every ``u_macro``. It
finds no path from a port to any of the 4,452 macro input pins, and 2,214
paths from flops (the other pins are clocks, write masks, read enables and
unused address and data bits, all tied). The same query finds no path from a port to the
1,936 input pins of the two store black boxes in the netlist of ``make
synth-block BLOCK=msf_credit_lane``, nor from a port of the scheduler to
any of the 35,616 macro input pins in the netlist of ``make
synth-unit-msf_credit_sched``. In the block synthesis the
lane has 18,424 cells with 2,649 flops and a worst slack of 158.7 ps, from
``word0_i`` through the encoder to ``crd_o``. Every path from an input to a
flop has at least 641.9 ps, and register to register the slack is at least
1,153.5 ps.

The port scheduler was run whole with ``make synth-unit-msf_ingress_sched``
(about 20 minutes and 3 GB in Yosys, hierarchy kept at every leaf). It has
158,222 cells and 15,742 flops with 22 ``fakeregfile_128x64`` and 53
``fakeregfile_32x46`` macros, and it meets the clock with 48.9 ps of
slack and no failing endpoint. The worst path from a port has 287.9 ps.

.. list-table:: Leaves of ``msf_ingress_sched`` (``make synth-unit-msf_ingress_sched``)
   :header-rows: 1

   * - Leaf (instance)
     - Cells
     - Flops
   * - ``msf_ingress_sched`` (top)
     - 132
     - 30
   * - ``msf_isched_elig`` (``u_elig``)
     - 19,982
     - 1,396
   * - ``msf_isched_hold`` (``u_elig.u_hold``)
     - 23,490
     - 1,861
   * - ``msf_isched_cal`` (``u_elig.u_cal``)
     - 1,752
     - 283
   * - ``msf_isched_cred`` (``u_elig.u_cred``)
     - 916
     - 97
   * - ``msf_isched_ctr`` (``u_ctr``)
     - 24,123
     - 2,791
   * - ``msf_isched_credit_rx`` (``u_rx.u_word``)
     - 19,489
     - 1,193
   * - ``msf_isched_meter`` (``u_rx.u_meter``)
     - 29,149
     - 3,692
   * - ``msf_isched_req`` (``u_req``)
     - 28,212
     - 2,515
   * - ``msf_isched_launch`` (``u_launch``)
     - 1,834
     - 789
   * - ``msf_isched_ecc_table`` (calendar, credits in, credits out)
     - 4,224, 537 and 398
     - 291, 25 and 22
   * - ``msf_isched_table`` (``u_ctr.u_age_tbl``, ``u_ctr.u_iage_tbl``)
     - 101 and 3,773
     - 11 and 727
   * - ``msf_isched_phase`` (19 copies)
     - 4 each
     - 1 each

The worst path is the read-modify-write of credits-in copy A in
``msf_isched_cred``: from the table's forwarding flag through the read
multiplexer, the SECDED decoder, the add of the metered credits and the
encoder to the forwarding register, 31 cells. The worst path from a port
runs from the slot number (``tb_i[1]``) to the read address of the values
last sent in ``msf_isched_req``.

The first run of the whole unit missed by 501.8 ps with 1,640 failing
endpoints, and the run after the buffer change, on the RTL just before the
changes below, by 282.8 ps with 636 (160,584 cells). Three kinds of path
failed, and each was fixed in the RTL with the port's behaviour unchanged
at its ports:

* The credited count of the hold sweep came straight off a read of the
  credit tables and passed their SECDED decoders, the count, the fold of
  ``msf_isched_ctr`` and the snapshot stage of ``msf_isched_req``
  (``a_level_q``, -282.8 ps). The sweep now reads copy B in phase 0 of its
  visit slot and registers the count in phase 1, so the fold takes it from
  a flop in the same phase 0 as before (see "Credited counts" in the
  ingress scheduler chapter).
* The phase flop of ``msf_isched_credit_rx`` selected the copy and room
  rows between the RAM and the range checks and drove them through 18
  buffers, so the copy RAM write data missed (-241.5 ps in the second
  run). The receiver now registers the copy row and its room in phase 1 and
  applies both words from those registers, so the phase only selects at
  register inputs, and it takes the phase from nine local copies.
* ``tb_i.ph`` drove the hold flops of ``msf_isched_hold`` (-75.0 ps in the
  first run) and, once the two paths above were gone, the write data of
  the credits-in table (-85.4 ps, 7 endpoints, in an intermediate run of
  158,217 cells). Both blocks now take the phase from local copies.

Every copy of the phase is an instance of ``msf_isched_phase``, a leaf that
the synthesis script keeps, so copies are not merged back into one net,
and its ``a_phase_copy`` assertion checks it against ``tb_i.ph`` from the
second cycle after reset.

``msf_credit_sched`` met the clock after the changes below, measured with
``make synth-unit-msf_credit_sched`` at ``CFG_64`` with the hierarchy kept
at its leaves. It missed by 291.7 ps at 676 endpoints, where ``req_i``
passed the request decoder, the port routing and the discard count to
``dec_err_q`` in the scheduler's own level. The checked lanes are now
registered before the routing, which follows the register, and the counts
take the registered flags, so a plane error is reported one cycle later
than before. The request row of a lane is zeroed after field A in
``msf_credit_apply`` instead of at the store output, because synthesis
merged the two store read flags into one flop whose buffers to the
960-bit mask took about 750 ps ahead of field A. No word, credit or
write-back moved by a cycle.

With the write registers of the lane stores (see ``msf_credit_lane``
above) the run took 13 minutes under a 6 GB memory limit. It gives 687,584
cells with 85,439 flops and 336 ``fakeregfile_32x46`` macros (the top
level 9,667 cells with 655 flops, 16 copies of ``msf_credit_apply`` at
17,745 cells, eight of ``msf_credit_lane`` at up to 18,443 cells with
2,649 flops each) and a worst slack of 163.7 ps, from ``tb_i[0]`` into
``ret_sum_q`` of ``msf_credit_out``, with no failing endpoint. Register to
register the worst slack is 519.1 ps, and every path from ``req_i`` has
at least 460.7 ps. The run before the write registers
gave 963,841 cells with 70,015 flops and 84.6 ps. The RTL of the other
leaves is the same in both runs, and the cause of their lower cell counts
in this one was not looked into.

Not measured
~~~~~~~~~~~~

The following were not measured with ``make synth`` in this tree:

* the 16-port fabric, whose flat elaboration took about 10 minutes and
  3.6 GB and whose mapping had not left the coarse passes after 50
  minutes, when it was stopped, before the hierarchy was kept;
* ``msf_isched_elig`` alone at ``CFG_64`` with its RAMs as macros (it is
  timed with macros only inside the port scheduler run above);
* every row of the table above again with the buffer change, except
  ``msf_clos_core`` and ``msf_slot_alloc``.

Like the block figures, these must be measured again after any change to
the RTL of a unit or of the RAM wrappers.
