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
the block and maps it with ``dfflibmap`` and ``abc`` onto the RVT cells of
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

.. list-table:: Constraints (``syn/block.sdc``)
   :header-rows: 1

   * - Item
     - Value
   * - clock on ``clk_i``
     - 2,083 ps, ideal, 50 ps uncertainty
   * - input delay on every input except the clock
     - 0.3 of the period (625 ps)
   * - output delay on every output
     - 0.3 of the period (625 ps)
   * - input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 4 fF
   * - ``rst_ni``
     - false path

The reset is left out because its net is not buffered before layout, and
its recovery checks would otherwise dominate every report.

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
     - 3,030
     - 201
     - 344
     - 240 (in2reg)
     - 702
     - ``occ_i[11]`` to ``win_q[6]_reg``, 23 cells
     - ``make synth-block BLOCK=msf_alloc_port``
   * - ``msf_alloc_slice``
     - 29,819
     - 1,992
     - 3,389
     - 504 (in2reg)
     - 559
     - ``cnt_i[389]`` to ``g_port[3].u_port.many_flows_q_reg``, 19 cells
     - ``make synth-block BLOCK=msf_alloc_slice``
   * - ``msf_slot_alloc``
     - 280,146
     - 19,030
     - 31,570
     - 480 (in2reg)
     - 512
     - ``cnt_i[4997]`` to ``g_slice[4].u_slice.g_port[7].u_port.many_flows_q_reg``, 22 cells
     - ``make synth-block BLOCK=msf_slot_alloc``
   * - ``msf_om_alloc``
     - 124,705
     - 5,208
     - 13,407
     - -100 (in2reg)
     - 493
     - ``free_i[94]`` to ``c1_second_q[3]_reg``, 29 cells
     - ``make synth-block BLOCK=msf_om_alloc``
   * - ``msf_om_ctrl``
     - 189,182
     - 7,305
     - 20,316
     - -980 (in2reg)
     - -434
     - ``om_idx_i[1]`` to ``occ_q[53]_reg``, 52 cells
     - ``make synth-block BLOCK=msf_om_ctrl``
   * - ``msf_isched_elig``
     - 81,920
     - 6,383
     - 9,665
     - -562 (in2reg)
     - 3
     - ``tb_i[0]`` to ``cnt_q[115]_reg``, 43 cells
     - ``make synth-block BLOCK=msf_isched_elig``
   * - ``msf_isched_table``
     - 253
     - 14
     - 24
     - 1063 (reg2out)
     - 1751
     - ``g_copy[1].u_ram`` to ``rdata_o[13]``, 4 cells
     - ``make synth-block BLOCK=msf_isched_table``
   * - ``msf_credit_out``
     - 26,527
     - 1,237
     - 2,906
     - -580 (in2out)
     - 210
     - ``park_en_i[20]`` to ``park_src_o[0]``, 41 cells
     - ``make synth-block BLOCK=msf_credit_out``
   * - ``msf_egress``
     - 31,450
     - 4,504
     - 4,027
     - 478 (reg2out)
     - 897
     - ``u_seq_tbl`` to ``ev_o[3]``, 17 cells
     - ``MAX_FLOP_BITS=4176 make synth-block BLOCK=msf_egress``

Blocks that miss
----------------

Each entry gives the failing path as STA reports it and the RTL change that
would remove it. None of these changes has been made or tested.

``msf_om_ctrl`` (which contains ``msf_om_alloc``)
   The register-to-register path runs from the decoded header routes
   (``hd_route_q``) through the arrival classification and the per-output
   write count (``arr_count``) into the occupancy register (``occ_q``),
   51 cells deep. The count is built lane by lane, each lane adding one to
   the entry of its output, so eight dependent increments sit in series
   before the occupancy add. Count the writes of each output as a
   population count over the decoded lane-to-output matches, and form
   each lane's rank from pairwise compares with the earlier lanes, as the
   bank allocator already does for its plans. That replaces the chain with
   one compare level and a three-level adder tree. The input-to-register
   path starts at ``om_idx_i``, which is a constant in the fabric, so it
   is not a real path.

``msf_om_alloc``
   The worst path starts at the free-row counts (``free_i``), compares
   them with the previous slot's picks to form the has-one-row and
   has-two-rows masks, and then runs the first half of the allocation
   chain (four lanes) into ``c1_second_q``. Inside the block the chain
   alone has margin (register to register). The count comes from
   ``msf_om_rows`` as ``recycled_q + (rows - fresh_q)``, an add after the
   flops, so the 30 percent input budget is close to what the fabric will
   see. Keep a registered free count in ``msf_om_rows``, updated with the
   same pushes and pops, so that ``free_o`` leaves a flop. The block is
   also three times the 40,000-cell leaf budget, because the reservation
   bitmap (256 planned slots of 16 banks) sits in 4,096 flops with nine
   256-way read multiplexers. That is already listed in the known issues.

``msf_isched_elig``
   The register-to-register path runs from the registered pick
   (``pick_d_q``) through the shared read port of the credit counters
   (``cred_b``, a 256-way multiplexer of 11-bit counts), the saturating
   decrement ``min3_dec``, the per-VOQ select of ``min3_next``, and the
   eight-term sums of cells and flows per (OM, class) into ``cnt_q``,
   42 cells deep, with 3 ps of slack. The phase bit of the time base
   selects the read address, so the same path also starts at ``tb_i`` and
   misses by 562 ps under the 30 percent input budget. Even with ``tb_i``
   straight from a flop the margin would be near zero, so any wire load
   breaks it. Derive the increment and
   decrement of ``min3`` for each VOQ from its own counter, since only the
   counter's low bits and a non-zero test of the rest are needed, and keep
   the shared read port for the written value alone. The count report then
   no longer goes through a 256-way multiplexer.

``msf_credit_out``
   The 64-way park arbiter (``msf_rr_arb`` with N = 64) is built as a
   linear priority scan, about 40 cells deep. Its index goes out
   combinationally on ``park_src_o`` and feeds the outstanding-credit
   update (``outstanding_q``) through ``issue_park``. The input-to-output
   path from ``park_en_i`` to ``park_src_o`` and the register-to-output
   path from the arbiter pointer both miss. Build the arbiter as two
   levels of eight (a group pick and a pick within the group, each with
   its own pointer), or as a parallel-prefix find-first, and register the
   park pick in phase 0 for use in phase 1, where the park is issued. The
   same applies to every ``msf_rr_arb`` instance with N = 64.

Notes on the results
--------------------

The allocator slice and the whole slot allocator meet the clock with
margin. The loop from occupancy to grant to occupancy, including the
column hand-over between slices, was timed inside ``msf_slot_alloc`` and
not split at a block boundary. The slot allocator is 280,000 cells, so it
must be laid out slice by slice (``msf_alloc_slice`` is about 30,000).

``msf_egress`` meets the clock, but its cell FIFO (``msf_fifo`` with
8 cells of 522 bits, 4,176 bits) is a flop array outside the RAM wrappers
and above the 4,096-bit limit of the layout flow. The script stops on it at
the default limit, and the figure in the table was taken with
``MAX_FLOP_BITS=4176``. Either the FIFO data moves into ``msf_ram_1r1w`` or
the limit is raised for this block with a written reason. The sequence
table (16 x 256, exactly 4,096 bits) is at the limit.

``msf_isched_table`` was run with two read ports and the counter width and
depth of the request table in ``msf_isched_ctr``.

What was not run
----------------

* No wire load, placement, clock tree or reset buffering. Expect the
  slack of every block to shrink once wires are added.
* No hold analysis and no fast corner.
* The RAM black boxes carry the typical-corner timing of the platform's
  fake macros, not characterized SRAMs.
* ``msf_credit_sched``, ``msf_credit_lane``, ``msf_vomq_bank``,
  ``msf_om_data``, ``msf_voq_mgr``, ``msf_isched_ctr`` and the other
  ingress scheduler blocks, the Clos core, the registers and the top
  level were not synthesized.
* ``make pnr`` and ``make synth`` of the full design were not run.
