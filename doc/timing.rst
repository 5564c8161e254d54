Timing and area
===============

Every unit of the fabric is synthesized onto the ASAP7 standard cells at
``CFG_64`` and timed with OpenSTA at the slow corner against the 480 MHz
core clock (2,083 ps). The 16-port fabric is synthesized and timed whole in
the same way. The figures come from synthesis without wires, clock tree or
buffering of high-fanout nets, so they estimate the timing ahead of layout
(:doc:`layout`) and are not a sign-off result.

Running the flow
----------------

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - What it runs
     - Results
   * - ``make synth``
     - every distinct unit of ``msf_fabric_cell`` at ``CFG_64`` and the
       16-port fabric, then a table of all designs
     - ``build/synth_full/<design>``, ``build/results/synth/<design>``
   * - ``make synth-unit-<design>``
     - one design of ``make synth``
     - the same
   * - ``make sta-hier DESIGN=<design>``, ``make sta-flat DESIGN=<design>``
     - the netlist of ``make synth-unit-<design>`` timed again, through
       models of its leaves or flat
     - ``build/sta_hier/<design>``, ``build/sta_flat/<design>``,
       ``build/results/sta_hier/<design>``
   * - ``make synth-block BLOCK=<module>``
     - one module with every RAM wrapper as a black box, for a quick check
       of a block under change
     - ``build/synth/<module>``

The units are found by ``syn/units.py``, which walks the instances down
from the top and leaves out the shared pieces of ``rtl/common.f`` and the
checkers, so a new unit is picked up without a change to the flow. A result
file holds ``pass`` when the design has no negative setup slack and every
report could be read, and ``fail`` otherwise. The table at the end of
``make synth`` lists every design with its largest leaf and ends with a
line for each design that did not pass, and the target then fails.

Each output folder holds the netlist (``netlist.v``), the cell statistics
of the kept hierarchy (``stat_modules.txt``) and of the design
(``stat.txt``), the timing report (``sta.txt``) and a summary
(``summary.txt``) with the worst path of each group and one ``leaf`` line
per distinct module. The scripts are ``syn/synth.sh`` and ``syn/sta.sh``,
which stop with an error when a tool, a library or a report section is
missing.

``make synth-unit-msf_clos_core`` alone takes 10 minutes with
``STA_JOBS=2`` and 1.1 GB. No run needs more than 3.7 GB (the mapping of
the 16-port fabric), and two jobs together take at most 5.1 GB. When other
jobs share the machine, run it under ``ulimit -v``, so that a run which
outgrows its share stops instead of starving them.

.. list-table:: Settings
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``FLOW_HOME``
     - ``/opt/orfs/flow``
     - OpenROAD flow scripts, for the ASAP7 platform files
   * - ``CLOCK_PERIOD_PS``
     - 2083
     - clock period, also the delay target of ABC
   * - ``IO_FRACTION``
     - 0.3
     - maximum input and output delay as a fraction of the period
   * - ``RAM_MODE``
     - ``macro`` in ``make synth``, ``blackbox`` in ``synth-block``
     - how the RAM wrappers are built (see Memories)
   * - ``RAM_ACCESS_PS``, ``RAM_SETUP_PS``, ``RAM_HOLD_PS``
     - 218, 50, 50
     - timing of a RAM black box
   * - ``MAX_FLOP_BITS``
     - 4096
     - largest memory outside the RAM wrappers that may become flops
   * - ``STA_FLAT_MAX_CELLS``
     - 1000000
     - largest design that is timed flat
   * - ``STA_JOBS``
     - 2
     - OpenSTA runs at a time in timing through models
   * - ``SYN_INPUT_BLOCK``
     - 4000
     - input ports per OpenSTA run at the top of timing through models
   * - ``SYN_LEVEL_SLEW``
     - 20
     - input slew in ps of the first set of leaf models

Method
------

Synthesis
~~~~~~~~~

Yosys reads the RTL with ``read_slang``, with ``SYNTHESIS`` and
``MSF_RAM_MACROS`` defined, and keeps the hierarchy at the boundary of
every unit below the design. The shared pieces are flattened into the unit
that uses them. The frontend builds one module per distinct parameter set,
so a unit instantiated many times is mapped once. The design is mapped
with ``dfflibmap`` and ``abc`` onto the RVT cells of the slow-corner
libraries (SS, 0.63 V, 100 C) of the platform, with the platform's
dont-use list, the clock period as the delay target, a ``BUFx2`` driver
and a load of 3.9 fF on every port. Nothing is optimized across a kept
boundary, and ABC sees each leaf with the same driver and load at its
ports.

Before the netlist is written, internal wire names are hidden, buses are
split into bits and unused wires are removed, and ``insbuf`` then places a
``BUFx2`` only where two ports of a module share one net (an input passed
straight to an output, for example). The totals of a design are taken from
the ``design hierarchy`` section of its statistics, with every instance
counted.

The leaf budget of 40,000 cells applies to every module on its own,
without the leaves below it. A flat synthesis of the 16-port fabric does
not finish on the 23 GB build machine, which is why the hierarchy is kept.

``msf_isched_table`` runs with two read ports, its use in
``msf_isched_ctr``. ``msf_clos_sel_lookup`` runs with the rotation
(port + slot) mod 8 of a 64-port stage as its table, because its default
table is zero and leaves no logic to time.

Memories
~~~~~~~~

In ``make synth`` the RAM wrappers are built as layout builds them. An
array of 1,024 bits or more becomes the platform's fake macros
(``fakeram7`` or ``fakeregfile``) with their own Liberty timing, and a
smaller array becomes flops, which the cell counts include. The macros are
characterized at the typical corner only, so a path to or from a macro is
less pessimistic than a logic path. Macro area is not in the figures.

The wrappers launch each pin group of a macro on its own edge (layout
chapter, section RAM macros). The write enable leaves a rising-edge flop,
and so does the write data wherever it comes through logic: the calendar
and credit tables of the port scheduler, its copy and sent-values RAMs, the
counter block's row RAM, the VOQ cell and head RAMs and the statistics RAM.
Write data that comes straight from a flop leaves a falling-edge flop
(``WRITE_FALL``) for its hold margin at the macro, and the logic in front of
such a flop has half a period, 1,041.5 ps less the clock uncertainty.
Rising-edge write data from logic relies on hold repair in layout where its
shortest path is short.

In ``make synth-block`` every wrapper becomes a black box with a cell of
its own size in a generated Liberty file, 218 ps from clock to read data
and 50 ps setup and hold on every input. A memory outside the wrappers
larger than ``MAX_FLOP_BITS`` stops either script, because the layout flow
refuses such an array.

Constraints
~~~~~~~~~~~

Synthesis and layout read the same constraints (``syn/constraints.sdc``).

.. list-table:: Constraints
   :header-rows: 1

   * - Item
     - Value
   * - clock on ``clk_i``
     - 2,083 ps, ideal, with 50 ps setup and 20 ps hold uncertainty
   * - reference of every port delay
     - the clock pin of one rising-edge register of the design, which adds
       no latency while the clock is ideal
   * - maximum input and output delay
     - 0.3 of the period (625 ps)
   * - minimum input delay
     - 20 ps
   * - minimum output delay
     - -40 ps
   * - input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
   * - ``rst_ni``
     - false path in synthesis (``SYNTH_RESET_UNTIMED``), timed in layout

The reset is left out because its net has no buffer tree before placement,
and its recovery checks would otherwise set every report.

What is timed
~~~~~~~~~~~~~

Only setup is checked, at the slow corner. The platform has fast-corner
libraries for the standard cells but not for its macros, and the models
below carry no earliest delays, so hold is left to layout. A flat report
gives the worst path of four groups: register to register, input to
register, register to output and input to output. The groups that touch a
port depend on the 30 percent budget at each side. Several inputs come
straight from flops of the neighbouring unit, so their real margin is
larger than reported. The summary gives the logic depth of a path as the
number of cells after the launching flop or port, buffers included.

Timing through leaf models
~~~~~~~~~~~~~~~~~~~~~~~~~~

A design of more than 1,000,000 cells is timed through models of the
modules below it, because a flat OpenSTA run of the Clos core does not
finish within the 23 GB of the build machine. This applies to
``msf_clos_core`` and to the 16-port fabric. The method is in
``syn/sta_hier.py``, ``syn/sta_level.tcl`` and ``syn/sta.tcl``.

Every module is timed on its own, from the leaves up. A leaf is read from
its own netlist, and a module with children is read with each child
replaced by its model. Each run takes the clock, its uncertainty and the
reset false path of the constraints, but no port delay, so it reports the
worst path that starts and ends inside the module. It then writes the
module's model with ``write_timing_model``. The top is timed last with its
children as models and the full constraints, so its paths from and to
ports keep the 30 percent budgets. The worst slack of the design is the
lowest of the top's and of every module's own figure. The summary lists
each module's internal path as a group named after the module, and the
counts of failing endpoints below the top are taken once per distinct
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
found first. Models are built once with the nominal input slew
(``SYN_LEVEL_SLEW``), then each level is timed from the top down to record
the slew at every model input, and the models are built again with the
worst slew that any instance of the module sees at each input. That slew
depends only on the driving cell and on the input capacitance, so the
second set of models is final.

The top is timed in blocks of ``SYN_INPUT_BLOCK`` input ports, each in its
own OpenSTA run, and one more run times the paths from registers. OpenSTA
keeps separate arrival tags for every input delay, and the time of a
timing update grows much faster than the number of inputs with a delay. A
path depends only on the delay of its own input, so the worst path of each
group and the worst slack of each endpoint over the blocks are those of
one run.

The models leave out the following, so a figure from them can differ from
a flat run:

* the input slew beyond the worst one seen at that input;
* the load that the parent puts on an output, for a path inside the module
  that passes that output's net on its way to another output, because a
  model is built without the loads of the parent on its outputs;
* every earliest delay, so no hold check across a module boundary is made;
* the reset, whose false path leaves ``rst_ni`` without arcs;
* an output tied to a constant inside the module, which has no arc and is
  listed by ``check_setup`` as an unconstrained endpoint of the parent.

.. list-table:: The same netlists timed flat and through models
   :header-rows: 1

   * - Design
     - Flat (``make synth-unit-<design>``)
     - Through models (``make sta-hier DESIGN=<design>``)
   * - ``msf_voq_mgr``
     - -160.5
     - -161.1
   * - ``msf_ingress_sched``
     - -664.3
     - -665.2
   * - ``msf_om``
     - 1.2
     - 106.8

The three netlists are of an earlier RTL, on which every write pin of the
RAM wrappers left a falling-edge flop, so the table compares the methods
and not the present designs. For ``msf_voq_mgr`` and ``msf_ingress_sched``
the models give slightly
less slack than the flat run, because a setup value or an arc of a model
is the worst over the module's registers, inputs and edges. For ``msf_om``
they give 105.6 ps more. Its flat worst path leaves ``msf_om_ctrl``
through nets that also drive outputs of that leaf into the other leaves,
and the model of ``msf_om_ctrl`` is built without those loads, so the same
output is reached at 609.6 ps in the model and at 777.6 ps flat. A figure
through models can therefore be optimistic, by 168 ps on that path, and
you should read a small margin from models as unconfirmed.

Results
-------

The rows of ``msf_om`` and ``msf_om_data`` were synthesized with an
earlier write launch of the RAM wrappers below them, which changes no logic
but the edge of the write pins. The 16-port fabric is described in section
Time base of the 16-port fabric. Every other row is of the present RTL.

Cells include the flops of small memories and the buffers that ABC and
``insbuf`` place, and exclude the macros. Slack is the worst setup slack
over all groups in ps. A failing endpoint is counted once per distinct
module below the top.

.. list-table:: Designs at 2,083 ps, slow corner
   :header-rows: 1

   * - Design
     - Cells
     - Flops
     - Macros
     - Worst slack (group)
     - Failing endpoints
     - Measured by
   * - ``msf_regs``
     - 8,869
     - 1,558
     - none
     - 502.2 (reg2reg)
     - 0
     - ``make synth-unit-msf_regs``
   * - ``msf_stats``
     - 62,972
     - 11,070
     - 16 x ``fakeregfile_64x64``
     - 91.2 (in2reg)
     - 0
     - ``make synth-unit-msf_stats``
   * - ``msf_clos_core``
     - 1,537,658
     - 141,847
     - none
     - 1,179.8 (in2reg)
     - 0
     - ``make synth-unit-msf_clos_core``, through models of its leaves
   * - ``msf_slot_alloc``
     - 344,021
     - 23,369
     - none
     - 364.1 (in2reg)
     - 0
     - ``make synth-unit-msf_slot_alloc``
   * - ``msf_ingress_rx``
     - 4,484
     - 839
     - none
     - 983.9 (in2reg)
     - 0
     - ``make synth-unit-msf_ingress_rx``
   * - ``msf_voq_mgr``
     - 21,353
     - 3,149
     - 12 x ``fakeram7_256x256``, 24 x ``fakeregfile_128x64``
     - 43.9 (reg2reg)
     - 0
     - ``make synth-unit-msf_voq_mgr``
   * - ``msf_ingress_sched``
     - 159,248
     - 16,007
     - 22 x ``fakeregfile_128x64``, 53 x ``fakeregfile_32x46``
     - 1.9 (in2reg)
     - 0
     - ``make synth-unit-msf_ingress_sched``
   * - ``msf_egress``
     - 4,804
     - 655
     - 2 x ``fakeregfile_128x64``, 5 x ``fakeregfile_64x64``
     - 255.8 (reg2out)
     - 0
     - ``make synth-unit-msf_egress``
   * - ``msf_vomq_bank``
     - 12,517
     - 2,103
     - 3 x ``fakeram7_256x256``
     - 225.8 (in2reg)
     - 0
     - ``make synth-unit-msf_vomq_bank``
   * - ``msf_om``
     - 714,307
     - 79,942
     - 288 x ``fakeram7_256x256``, 16 x ``fakeregfile_128x64``
     - 32.4 (reg2reg)
     - 0
     - ``make synth-unit-msf_om``
   * - ``msf_credit_sched``
     - 907,093
     - 117,615
     - 336 x ``fakeregfile_32x46``
     - 147.8 (in2reg)
     - 0
     - ``make synth-unit-msf_credit_sched``
   * - ``msf_stats_acc``
     - 16,034
     - 3,156
     - none
     - 927.4 (in2reg)
     - 0
     - ``make synth-unit-msf_stats_acc``
   * - ``msf_clos_sel_lookup``
     - 75
     - 21
     - none
     - 1,223.5 (reg2out)
     - 0
     - ``make synth-unit-msf_clos_sel_lookup``
   * - ``msf_clos_xbar``
     - 39,877
     - 3,008
     - none
     - 1,130.5 (in2reg)
     - 0
     - ``make synth-unit-msf_clos_xbar``
   * - ``msf_clos_lane_dly``
     - 17
     - 8
     - none
     - 1,290.0 (reg2out)
     - 0
     - ``make synth-unit-msf_clos_lane_dly``
   * - ``msf_alloc_slice``
     - 42,703
     - 2,918
     - none
     - 604.1 (in2reg)
     - 0
     - ``make synth-unit-msf_alloc_slice``
   * - ``msf_voq_table``
     - 332
     - 51
     - 2 x ``fakeregfile_128x64``
     - 72.6 (in2reg)
     - 0
     - ``make synth-unit-msf_voq_table``
   * - ``msf_isched_elig``
     - 51,572
     - 4,006
     - 20 x ``fakeregfile_128x64``
     - 36.8 (in2reg)
     - 0
     - ``make synth-unit-msf_isched_elig``
   * - ``msf_isched_ctr``
     - 32,151
     - 4,513
     - 2 x ``fakeregfile_128x64``, 21 x ``fakeregfile_32x46``
     - 108.6 (in2out)
     - 0
     - ``make synth-unit-msf_isched_ctr``
   * - ``msf_isched_plane_rx``
     - 49,121
     - 5,117
     - 11 x ``fakeregfile_32x46``
     - 106.7 (reg2out)
     - 0
     - ``make synth-unit-msf_isched_plane_rx``
   * - ``msf_isched_req``
     - 24,536
     - 1,552
     - 21 x ``fakeregfile_32x46``
     - 87.7 (in2reg)
     - 0
     - ``make synth-unit-msf_isched_req``
   * - ``msf_isched_launch``
     - 1,836
     - 789
     - none
     - 996.7 (in2reg)
     - 0
     - ``make synth-unit-msf_isched_launch``
   * - ``msf_om_ctrl``
     - 25,294
     - 1,472
     - none
     - 317.4 (reg2out)
     - 0
     - ``make synth-unit-msf_om_ctrl``
   * - ``msf_om_resv``
     - 30,674
     - 1,496
     - none
     - 630.0 (in2reg)
     - 0
     - ``make synth-unit-msf_om_resv``
   * - ``msf_om_alloc``
     - 15,321
     - 1,350
     - none
     - 168.7 (reg2reg)
     - 0
     - ``make synth-unit-msf_om_alloc``
   * - ``msf_om_rows``
     - 239
     - 43
     - 1 x ``fakeregfile_128x64``
     - 824.0 (reg2reg)
     - 0
     - ``make synth-unit-msf_om_rows``
   * - ``msf_om_aq``
     - 22,021
     - 3,985
     - none
     - 462.4 (in2out)
     - 0
     - ``make synth-unit-msf_om_aq``
   * - ``msf_om_data``
     - 434,067
     - 41,368
     - 288 x ``fakeram7_256x256``
     - 15.7 (in2reg)
     - 0
     - ``make synth-unit-msf_om_data``
   * - ``msf_credit_lane``
     - 20,523
     - 4,673
     - 42 x ``fakeregfile_32x46``
     - 543.5 (in2out)
     - 0
     - ``make synth-unit-msf_credit_lane``
   * - ``msf_credit_apply``
     - 19,214
     - 2,704
     - none
     - 321.9 (in2reg)
     - 0
     - ``make synth-unit-msf_credit_apply``
   * - ``msf_credit_build``
     - 17,806
     - 1,292
     - none
     - 477.1 (in2reg)
     - 0
     - ``make synth-unit-msf_credit_build``
   * - ``msf_credit_out``
     - 38,434
     - 3,246
     - none
     - 129.3 (reg2reg)
     - 0
     - ``make synth-unit-msf_credit_out``
   * - ``msf_clos_xbar_slice``
     - 10,673
     - 792
     - none
     - 1,163.5 (in2reg)
     - 0
     - ``make synth-unit-msf_clos_xbar_slice``
   * - ``msf_alloc_occ``
     - 13,051
     - 774
     - none
     - 421.8 (in2out)
     - 0
     - ``make synth-unit-msf_alloc_occ``
   * - ``msf_alloc_port``
     - 3,928
     - 268
     - none
     - 233.7 (in2reg)
     - 0
     - ``make synth-unit-msf_alloc_port``
   * - ``msf_isched_cred``
     - 1,834
     - 159
     - 10 x ``fakeregfile_128x64``
     - 99.2 (reg2reg)
     - 0
     - ``make synth-unit-msf_isched_cred``
   * - ``msf_isched_cal``
     - 5,976
     - 581
     - 10 x ``fakeregfile_128x64``
     - 85.5 (in2reg)
     - 0
     - ``make synth-unit-msf_isched_cal``
   * - ``msf_isched_hold``
     - 23,533
     - 1,870
     - none
     - 382.3 (in2out)
     - 0
     - ``make synth-unit-msf_isched_hold``
   * - ``msf_isched_table``
     - 224
     - 37
     - 4 x ``fakeregfile_128x64``
     - 259.3 (in2reg)
     - 0
     - ``make synth-unit-msf_isched_table``
   * - ``msf_isched_credit_rx``
     - 20,221
     - 1,425
     - 11 x ``fakeregfile_32x46``
     - 206.1 (in2reg)
     - 0
     - ``make synth-unit-msf_isched_credit_rx``
   * - ``msf_isched_meter``
     - 29,128
     - 3,692
     - none
     - 136.5 (reg2out)
     - 0
     - ``make synth-unit-msf_isched_meter``
   * - ``msf_om_slice``
     - 19,729
     - 1,776
     - 16 x ``fakeram7_256x256``
     - 63.5 (in2reg)
     - 0
     - ``make synth-unit-msf_om_slice``
   * - ``msf_om_word``
     - 9,093
     - 1,152
     - none
     - 401.6 (reg2out)
     - 0
     - ``make synth-unit-msf_om_word``
   * - ``msf_om_head``
     - 7,825
     - 960
     - none
     - 895.2 (reg2reg)
     - 0
     - ``make synth-unit-msf_om_head``
   * - ``msf_isched_ecc_table``
     - 254
     - 44
     - 2 x ``fakeregfile_128x64``
     - 74.4 (in2reg)
     - 0
     - ``make synth-unit-msf_isched_ecc_table``
   * - ``msf_isched_phase``
     - 4
     - 1
     - none
     - 1,290.0 (reg2out)
     - 0
     - ``make synth-unit-msf_isched_phase``
   * - ``msf_time_tree``
     - 752
     - 352
     - none
     - 1,198.0 (in2reg)
     - 0
     - ``make synth-unit-msf_time_tree``
   * - ``msf_time_base``
     - 23
     - 11
     - none
     - 1,290.0 (reg2out)
     - 0
     - ``make synth-unit-msf_time_base``
   * - ``msf_fabric_cell_16``
     - 3,865,481
     - 542,993
     - 816 x ``fakeram7_256x256``, 448 x ``fakeregfile_128x64``, 727 x ``fakeregfile_32x46``, 176 x ``fakeregfile_64x64``
     - -3.4 at the level of ``msf_voq_mgr``, from ``ew_seq_q[0]`` to
       the sequence store (:doc:`known_issues`)
     - 1
     - ``make synth-unit-msf_fabric_cell_16``, through models of its
       leaves

Every leaf is under the budget of 40,000 cells. ``msf_credit_out`` has
38,434 cells and every other leaf fewer than 39,382, and the ``leaf``
lines of each summary give the figures.
``msf_clos_lane_dly`` is small at its defaults and
``msf_clos_sel_lookup`` with its rotation table, and both are timed at
their full size inside ``msf_clos_core``.

Time base of the 16-port fabric
-------------------------------

The 16-port fabric is timed through models of its leaves, at the slow
corner, by the timing step of ``make synth-unit-msf_fabric_cell_16``.
``make sta-hier DESIGN=msf_fabric_cell_16`` times the same netlist again
and gives the same figures. The mapping needs about 3.7 GB.

Every unit takes ``tb_i`` from a leaf of its own in the time base tree
(microarchitecture chapter, section Time base), and every register of the
tree drives at most eight others, because nothing buffers a net before
placement. The own level of ``msf_fabric_cell`` meets the clock by
170.2 ps, on a path from ``msf_regs`` to ``msf_stats``, and the top level by
378.3 ps. Every other level meets the clock except ``msf_voq_mgr``, which
misses at one endpoint, from ``ew_seq_q`` to the write pins of its ``u_seq``
table (:doc:`known_issues`), while the same unit alone at ``CFG_64`` meets
it (table above). The fabric was timed with the VOQ manager and the counter
store before their outputs were registered, and the flop count of that run
was not recorded.

Note that a unit whose RTL is unchanged need not map to the same netlist
in two runs of the fabric. In two such runs the own level of
``msf_ingress_sched`` differed by 65 ps of slack, and the cause was not
investigated.
