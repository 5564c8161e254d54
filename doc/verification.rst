Verification
============

The fabric is verified at its top level by a C++ testbench around the
Verilator model of the 16-port fabric (``msf_fabric_cell_16``), which
``make test`` runs, or of the 64-port fabric (``msf_fabric_cell`` in
``CFG_64``), which the measurements use. The testbench drives every
AXI4-Stream ingress port and the APB4 port, reads every egress port with
configurable backpressure, and checks every cell against a scoreboard and a
transaction-level reference model. It is written from ``doc/interface.rst``
and the top's port list alone. Expected values come from the reference model
or from the stimulus, never from the design. The units with a testbench of
their own (``make unit-NAME``) are described in their chapters, and the
formal proofs and mutants at the end of this chapter.

The model is built once with ``--assert`` and random initial state, and every
test runs on that one binary, chosen by plusargs. Assertions in the RTL stop
the run with an error, and so does a test that stops delivering.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - Files
     - Job
   * - Reference model
     - ``dv/model/msf_ref_model.*``
     - ideal output-queued switch with the fabric's classes, credit cap and
       drop rules, the delay yardstick
   * - Model self-test
     - ``dv/model/model_test.cpp``
     - directed checks of the model's rules, computed by hand
   * - Environment
     - ``dv/harness/tb_env.*``
     - clock and reset, ingress drivers, egress monitors, scoreboard, APB
       driver, statistics reconciliation, watchdog
   * - Traffic
     - ``dv/harness/tb_traffic.*``
     - the traffic patterns below
   * - Tests
     - ``dv/harness/tb_tests.cpp``
     - one function per test, selected with ``+test=``
   * - Build and targets
     - ``dv/harness/harness.mk``
     - included by the top ``Makefile``
   * - Unit libraries
     - ``dv/harness/unit_lib.sh``
     - compiles one repeated unit for the 64-port model, and writes the
       wrapper that ``make lint-64`` also uses

Builds
~~~~~~

The testbench builds either fabric. ``HARNESS_PORTS=16`` (the default for
``make test``) builds ``msf_fabric_cell_16``, and ``HARNESS_PORTS=64`` builds
``msf_fabric_cell`` with ``CFG_64``. Every test scales its ports to the
fabric it runs on. The measurement targets build the 64-port fabric unless
you set ``MEASURE_PORTS``. The two builds keep separate models under
``build/verif/obj16`` and ``build/verif/obj64``. The Verilator C++ is
compiled at ``-O1`` (``-O0`` for the slow-path code) with
``HARNESS_JOBS`` jobs (2 by default), because compile time, not run time,
dominates a test run. Each generated file is compiled alone
(``--output-groups 0``). Twelve files of the 16-port model took 77 s that
way on one core, and 96 s as one group beside the same load. The build
verilates first and compiles after, so that Verilator's memory is free
before the compiler starts.

.. list-table:: Cost of the builds
   :header-rows: 1

   * - Build
     - CPU time
     - Peak memory
     - Simulation speed
   * - ``make harness-build HARNESS_JOBS=1`` (16 ports)
     - 1,752 s, of which 340 s verilation, with the machine at a load of
       about 11 on eight cores
     - 3.9 GB
     - about 1,700 cycles per second at 0.98 load
   * - ``make harness-build COVERAGE=1`` (16 ports)
     - 1,515 s
     - not measured
     - 66 cycles per second in ``harness-regs``, against 120 for the plain
       build run beside it
   * - ``make harness-build HARNESS_PORTS=64``
     - 912 s
     - 1.33 GB
     - 81 to 87 cycles per CPU second
   * - ``make lint-64``
     - 150 s
     - 0.7 GB
     -
   * - ``make elab-64``
     - 290 s
     - 1.3 GB
     -

Verilator generates the logic of every instance as code of its own, whether
or not the module is inlined, so the repeated units make up nearly all of
the C++ of a flat 64-port model (1.8 GB, of which ``msf_ingress_sched``
alone is 12.2 MB per port). The 64-port build therefore compiles each unit
that repeats across ports, central points and OMs once, as a library that
all its instances share. The units are listed in ``HARNESS_LIB_UNITS``
(``msf_ingress_rx``, ``msf_voq_mgr``, ``msf_ingress_sched``, ``msf_egress``,
``msf_vomq_bank``, ``msf_om`` and ``msf_credit_sched``).
``dv/harness/unit_lib.sh`` verilates each of them alone at ``CFG_64`` with
``--lib-create``, compiles it into
``build/verif/obj64_units/<unit>/lib<unit>.a`` and writes the generated
wrapper to ``build/verif/obj64_units/<unit>.sv``. The fabric is then
verilated with the wrappers in place of the units' own files. A change
inside a unit rebuilds every library, but the compiler cache serves the
unchanged ones. The wrapper accepts the ``CFG`` parameter that the fabric
passes to every unit and stops the build (``$fatal``, made an error by
``-Werror-USERFATAL``) for any value but ``CFG_64``.

A wrapper presents every output as depending on every input. Verilator
therefore reports circular logic (``UNOPTFLAT``) through ``deq_i`` of
``msf_voq_mgr`` and ``eg_rdy_i`` of ``msf_om`` in the 64-port build log and
settles those signals by iteration. ``make elab-64`` checks the real logic
for loops across units.

Verilator's hierarchical mode (``hier_block``) cannot take these units in
release 5.052. A block whose type parameter defaults to a struct stops
verilation with an internal error in ``V3LinkDot``, and a block
instantiated with a parameter override (``CFG``) is compiled into its
parent again, so no code is shared. A coverage build at 64 ports
(``COVERAGE=1``) leaves ``HARNESS_LIB_UNITS`` empty and builds the flat
model, which does not finish in reasonable time.

You can pass extra plusargs to every run with ``HARNESS_ARGS``, for example
``HARNESS_ARGS=+enable_delay=2000`` to write ``CTRL.ENABLE`` 2,000 cycles
after reset.
With ``+dump=FILE`` the harness writes one line per cell that leaves an
egress port: the cycle of its first beat, the port, tuser in hex and the
eight 64-bit payload words. Two builds run with the same seed can be
compared cycle by cycle with ``cmp`` on their dumps.

Reference model
~~~~~~~~~~~~~~~

The model is an ideal output-queued switch that works slot by slot. A cell
that arrives is checked like the receiver does it: a destination of P or
above, or one disabled in ``PORT_EN_OUT``, is a bad destination, and a class
of 4 to 7 is a bad class. A malformed cell is counted as such. A good cell is
then admitted to its VOQ (destination, class) at the source port under the
ingress buffer rules:

* with no free cell in the 1,024-cell buffer it is a buffer-full drop,
* with the VOQ length at or above the free cells shifted right by
  ``THRESH_SHIFT`` it is a threshold drop,
* otherwise it is stored.

The cell waits in its VOQ until its output grants it a credit. Each output
grants at most one credit per slot while fewer than ``CREDIT_CAP`` cells hold
its credits, to class 0 first, then to classes 1 to 3 by weighted
round-robin with the ``CREDIT_WEIGHT`` weights, and round-robin over sources
within a class. A granted cell moves to the output queue at once, and the
output sends one cell per slot in grant order. The model therefore has no
fabric latency: a cell at an idle output leaves in its arrival slot.

The model gives the expected receiver drop counts exactly. Its threshold and
buffer-full drops depend on timing, so they are reported beside the fabric's
and decide nothing on their own, except in ``harness-full-drop``, where no
cell leaves the filled port (see Full ingress buffer). Its delays are the
yardstick for the latency and isolation figures, counted as two cycles per
slot plus the two cycles of a store-and-forward cell.

Cells and payload
~~~~~~~~~~~~~~~~~

Every cell carries a unique 32-bit id, its source, destination and tuser,
its index within its flow, and words derived from the id with a checksum.
The monitor recomputes the whole 512-bit payload from the id and the sent
record, so a corrupted, misrouted or invented cell is found at once.

Scoreboard checks
~~~~~~~~~~~~~~~~~

For every cell seen at an egress port the testbench checks that:

* the payload matches the cell's record in all eight words,
* the cell was accepted and not yet delivered (never twice, never after a
  reset that lost it, never after a receiver drop),
* it leaves on the port of its destination,
* the egress tuser carries its source and class, with the error and gap
  marks clear and the reserved bits zero,
* its flow index is above the last one delivered for (source, destination,
  class),
* ``tlast`` is set on the second beat only and tuser is the same on both
  beats.

While rst_ni is low, and for the two cycles after it rises,
``s_axis_tready_o``, ``m_axis_tvalid_o`` and ``pready_o`` must be low. The
first cycle of the power-on reset is not checked, because with random initial
state Verilator applies an asynchronous reset that is already low only at the
first clock edge. While
traffic runs, a test fails if no cell is delivered for 20,000 cycles with
cells in the fabric.

At the end of a test the traffic stops, the fabric drains until no cell has
been delivered for 4,000 cycles (longer where a test says so), and every
statistics counter is read over APB and reconciled:

* per ingress port, ``BAD_DST``, ``BAD_CLS`` and ``MALFORMED`` equal the
  model's counts,
* per ingress port, ``RX_CELL + THR_DROP + FULL_DROP`` equals the
  well-formed cells accepted at the port,
* per ingress port, ``RX_CELL`` equals the port's cells delivered, and the
  cells not delivered equal ``THR_DROP + FULL_DROP``,
* per output, ``TX_CELL`` equals the cells seen on the port,
* the voids sent (``VOID_SENT``) equal the voids discarded (``OM_VOID``),
* every error event (header drops, queue mismatches, ECC events, plane
  errors, fatal errors, sequence gaps and repeats, error marks) is zero,
  because release 1 injects no errors,
* congestion drops are zero unless the test allows them.

Traffic patterns
----------------

Every pattern draws one arrival per input and slot at most. Classes are drawn
uniformly from 0 to 3 per cell, or per burst for ON-OFF traffic. With the
plusarg ``+classes=1`` of the throughput test every cell and every burst is in
class 0 instead. The patterns of *Split Buffering in Clos-Network Switches*
have no classes, so this is each pattern as that document runs it. The class
is still drawn and then discarded, so a run in one class offers the same
cells in the same slots to the same outputs as the run in four classes on
the same seed. P is the number of ports and k the module size (64 and 8, or
16 and 4).

.. list-table::
   :header-rows: 1

   * - Pattern
     - Name
     - Destination of a cell from input src
   * - Uniform Bernoulli
     - ``uniform``
     - uniform over all P outputs
   * - ON-OFF, mean burst 10
     - ``burst10``
     - one uniform destination per burst; burst and idle lengths geometric,
       the idle mean set so that the load is as offered
   * - ON-OFF, mean burst 30
     - ``burst30``
     - as above with bursts of mean 30
   * - Unbalanced, weight 0.6
     - ``unbalanced``
     - output src with probability 0.6, otherwise uniform
   * - Hot spot
     - ``hotspot``
     - output (src + P/2) mod P with probability 0.5, otherwise uniform, so
       every output is loaded like its input
   * - Flows into one OM
     - ``om_flows``
     - every input of IM i sends uniformly to the outputs of OM
       (i + 3) mod k
   * - Permutation of finding D1
     - ``permutation``
     - IP(i,s) to OP((i - s) mod k, s)
   * - Transpose
     - ``transpose``
     - IP(i,s) to OP(s,i)

The unbalanced and flows-into-one-OM patterns follow *Split Buffering in
Clos-Network Switches*, section "Empirical Performance and Comparative
Evaluation". All patterns are admissible at every load up to 1. The
permutation and the transpose are the two permutations that the IM rotation
is judged by (revised plane chapter, section "Slot schedule"). Both lose
cells at 64 ports. At 16 ports the transpose loses cells at loads 0.90 and
0.98 and the permutation of finding D1 does not, but other permutations do
(:doc:`known_issues`). They are not patterns of the requirements, so their
figures are reported beside the others and are not requirement targets.

Tests
-----

You run a test with ``make harness-<name>``, for example
``make harness-all-pairs``. ``make test`` runs the set in ``HARNESS_TESTS``
on seed 1 on the 16-port fabric. Add ``HARNESS_PORTS=64`` to run a test on
the 64-port fabric, or use ``make harness-all-pairs-64``. Each test writes
its log to ``build/verif/<name>.log`` (``<name>-64.log`` at 64 ports) and
ends with a ``PASS`` or ``FAIL`` line. You can change the seed with
``HARNESS_SEED=n``.

Every test writes ``CTRL.ENABLE`` 2,000 cycles after reset
(``HARNESS_ENABLE_DELAY``), except two kinds. ``harness-enable-after-reset``
enables the fabric at once, because the interface specifies no such wait,
so that test carries the check and the others can exercise their own
features. The tests whose names begin with ``harness-starved-`` write it once
they read ``STATUS.INIT_DONE``.

A test listed in ``HARNESS_KNOWN`` fails on a known issue of the RTL. It still
runs in ``make test`` and prints its failure, followed by ``KNOWN ISSUE``, but
does not fail the target. Remove it from the list once it passes.

.. list-table::
   :header-rows: 1

   * - Target
     - In ``make test``
     - Stimulus
     - Checks beyond the scoreboard and reconciliation
   * - ``harness-model``
     - yes
     - directed cases of the reference model alone
     - receiver rules, threshold and buffer-full rules at shifts 0 and 2,
       credit cap, strict and weighted classes, source round-robin
   * - ``harness-regs``
     - yes
     - APB accesses only
     - reset value of every register, one wait state per register access,
       at most eight per statistics read, ``pslverr_o`` on unmapped
       addresses, read-only registers and refused ``CREDIT_CAP`` values,
       reserved bits, byte strobes, ``INT_TEST``, ``INT_ENABLE``, write 1 to
       clear and ``irq_o``
   * - ``harness-all-pairs``
     - yes
     - two cells (``+rounds=2``) of every (input, output, class), queued
       round by round with the output and class rotating per input
     - every flow delivers both its cells exactly once and in order (16,384
       flows at 64 ports, 1,024 at 16), no drops
   * - ``harness-enable-after-reset``
     - yes
     - ``CTRL.ENABLE`` written in the first access after reset, then uniform
       0.5 for 300 slots
     - as the scoreboard
   * - ``harness-rx-errors``
     - yes
     - bad destinations (64 to 255 and two disabled outputs), bad classes,
       one-beat and three-beat cells, reserved tuser bits, good cells
     - receiver drop counts, ``RX_DROP`` status and interrupt, empty error
       log
   * - ``harness-backpressure``
     - yes
     - uniform 0.3, egress ready 0.6 per cycle, ingress gaps 0.1
     - no drops
   * - ``harness-reset``
     - yes
     - uniform 0.5, rst_ni asserted mid-cell, an APB read of ``ID`` and an
       ingress cell in the first cycle after rst_ni rises
     - outputs low in reset, the APB read held and then completed with the
       ``ID`` value, the cell not taken while ``CTRL.ENABLE`` is clear and
       taken after it is set, registers and statistics at reset values, no
       pre-reset cell delivered afterwards
   * - ``harness-credit-cap32``
     - yes
     - ``CREDIT_CAP`` 32, idle credits parked, eight cells from every input
       to one output, then a 300-cell flow from one input (finding D8)
     - every cell delivered, no drops
   * - ``harness-cap-change``
     - yes
     - uniform 0.3 while ``CREDIT_CAP`` steps through 8, 128, 32, 1 and 128
       and ``IDLE_LIMIT`` through 2 and 64 (finding D8)
     - no drops, no hang
   * - ``harness-idle-class``
     - yes
     - one cell per input and class to one output, then a class-0 stream at
       0.98 from one input to that output (finding D4)
     - stream delivered within 1% of offered over its last third
   * - ``harness-egress-stall``
     - yes
     - uniform 0.98, one egress port held not ready for 20 slots (finding D7)
     - no drops, and that output delivers within 1% of its offered load in
       the 3,000 slots that start 1,000 slots after the stall
   * - ``harness-starvation``
     - yes
     - one input sends 100 class-3 cells to output D, then class 0 at 0.98
       to another output; seven inputs offer 0.12 each of class 1 to D;
       ``CREDIT_HOLD_TIME`` 512
     - the other inputs' cells to D delivered within 1% of offered, every
       class-3 cell delivered after the class-0 stream stops
   * - ``harness-random``
     - yes
     - random cells at 0.7 with 3% receiver errors, egress ready 0.9,
       ingress gaps 0.02
     - as the scoreboard
   * - ``harness-vomq-race``
     - yes
     - input s of IM 1 sends class 1 at 0.4 to output s of OM 1; every input
       adds 0.2 to the outputs of OM 1 in bursts of 60 slots with gaps of 40,
       for 24 rounds, so each output of OM 1 is offered 1.2 in a burst and
       0.88 on average
     - every tagged cell delivered exactly once, no drops
   * - ``harness-slot-wrap``
     - yes
     - six bursts of 400 slots at 0.5 from every input to the outputs of
       OM 2, each placed around one wrap of the slot counter (see below)
     - every cell delivered exactly once, no drops, and in every step at
       least one cell accepted before the wrap and delivered after it with a
       delay of 200 cycles or more
   * - ``harness-resync-race``
     - yes
     - uniform 0.75 plus 0.05 to OM 3 from every input, for 1,500 slots at
       each ``RESYNC_INTERVAL`` of 1, 2, 3 and 0; after 400 quiet slots one
       lone cell to every output; then ``CREDIT_CAP`` 1, one cell per
       (input, output), and 12 cells to every output from four inputs
     - every cell delivered exactly once, no plane errors, every lone cell
       within 80 cycles, and at cap 1 no two deliveries at one output closer
       than 24 cycles
   * - ``harness-return-wrap``
     - yes
     - four class-3 flows from inputs 4 to 7 to outputs 8, 10, 12 and 14
       deliver 4,095, 4,070, 4,040 and 4,010 cells, then each input sends
       100 more class-3 cells and class 0 at 0.98 to the next output, while
       the other inputs offer 0.03 of class 1 to each of the four outputs;
       ``CREDIT_HOLD_TIME`` 512
     - every cell delivered exactly once, no plane errors, and the cap-1
       probe of ``harness-resync-race``
   * - ``harness-output-disable``
     - yes
     - uniform 0.6 plus 0.05 per input to output 9, so that output is offered
       1.4; after 800 slots its ``PORT_EN_OUT`` bit is cleared between cells,
       and after 800 more it is set again
     - every cell of output 9 accepted before the write delivered, none of
       those sent while it is disabled delivered (counted as bad
       destination), every one sent after it is enabled again delivered
   * - ``harness-lone-flow``
     - yes
     - every port but 0 at 0.5 to the outputs of OM 1 in classes 1 and 3;
       port 0 keeps six cells of one flow to output 4 waiting, first in
       class 0, then in class 2
     - no delivery gap of the lone flow longer than the wait bound in
       cycles, OM 1 delivering at least 0.95 of its rate, every lone cell
       delivered once and in order
   * - ``harness-hold-return``
     - yes
     - ``CREDIT_CAP`` 32 and ``CREDIT_HOLD_TIME`` 512. Input n fills its
       line rate with class 0 to the outputs of OM 0 and holds 48 class-3
       cells for output 5P/8 behind that stream, while input P - 1 sends
       class 1 at 0.01 to that output
     - no class-3 cell delivered while the stream runs, every probe cell
       delivered within two return periods, at least one probe cell held back
       by the cap, lone cells within 80 cycles and the cap-1 probe afterwards
   * - ``harness-hold-return-wrap``
     - yes
     - as ``harness-hold-return`` with ``CREDIT_CAP`` 128,
       ``CREDIT_HOLD_TIME`` 1, 160 class-3 cells and a stream of 16,000 slots
     - as ``harness-hold-return`` without the check that a probe cell
       waited, with more than 4,096 credits returned by one (source, output,
       class) by estimate
   * - ``harness-hold-return-held``
     - yes
     - ``IDLE_LIMIT`` 0 and ``CREDIT_HOLD_TIME`` 1,024. Ports 0 to 3 of IM 1
       fill their line rate with class 0 to OMs 0 and 1 and hold 48
       class-3 cells each for output 5P/8, while input P - 1 sends one
       class-1 cell to that output every 100 slots
     - no class-3 cell delivered while the streams run, the first probe cell
       delivered no earlier than ``CREDIT_HOLD_TIME`` after the class-3
       cells were queued and before the streams stop, every probe cell
       within one return period, lone cells within 80 cycles and the cap-1
       probe afterwards
   * - ``harness-quiet-resume``
     - yes
     - uniform 0.9 for 1,500 slots, then one flow per input sends a cell,
       stays quiet for 600 slots after its delivery, sends one, and does the
       same after 900 slots
     - every resumed cell within the zero-load latency limit of 80 cycles,
       every cell of those flows delivered once and in order
   * - ``harness-vomq-full``
     - yes
     - every input queues 200 cells spread evenly over its 16 flows to the
       outputs of OM 1 (four outputs, four classes), so OM 1 is offered four
       times its rate; the backlog runs once freely and once with the egress
       of OM 1 stalled for 150 slots from 20 slots after it is queued
     - every cell of both rounds delivered exactly once and in order, no
       drops
   * - ``harness-full-drop``
     - yes
     - ``IDLE_LIMIT`` 0; three outputs stalled and their credits taken by
       three other inputs; input 5 fills eleven VOQs of those outputs past
       their thresholds until its buffer is full, offers more cells while it
       is full, and sends again after the stall ends
     - ``RX_CELL``, ``THR_DROP`` and ``FULL_DROP`` of input 5 equal the
       model's with the buffer full and at the end, a cell of input 5
       delivered exactly when the model admits it, one cell per slot taken,
       ``CONG_DROP`` the only status bit
   * - ``harness-starved-port``
     - yes
     - four cases on seeds n to n + 3 with input x and outputs d and e drawn
       from the seed; x queues 200 class-3 cells for d while d is held not
       ready for 500 slots, then x streams class 0 to e in every slot and the
       other inputs offer 0.06 each to d in random classes (see Starved port)
     - the other inputs' cells served by d at their offered rate, 0.99 over
       the 8,000 slots after the release and 0.95 in every window of 1,000
       slots
   * - ``harness-starved-port-share0``
     - yes
     - as ``harness-starved-port`` with ``CREDIT_SHARE`` 0
     - as ``harness-starved-port``
   * - ``harness-starved-ports4``
     - yes
     - three cases on seeds n to n + 2 with output d and four inputs drawn
       from the seed; each of the four queues 200 class-3 cells for d while
       d is held not ready, then streams class 0 to the other outputs in
       every slot, and the other twelve inputs offer 0.9 cells per slot to
       d between them in random classes (see Several starved ports)
     - as ``harness-starved-port``
   * - ``harness-starved-ports4-share0``
     - yes
     - as ``harness-starved-ports4`` with ``CREDIT_SHARE`` 0
     - as ``harness-starved-port``
   * - ``harness-starved-ports3``
     - yes
     - as ``harness-starved-ports4`` with three starved inputs and thirteen
       others
     - as ``harness-starved-port``
   * - ``harness-starved-ports3-share0``
     - yes
     - as ``harness-starved-ports3`` with ``CREDIT_SHARE`` 0
     - as ``harness-starved-port``
   * - ``harness-starved-ports8``
     - yes
     - as ``harness-starved-ports4`` with eight starved inputs and eight
       others
     - as ``harness-starved-port``, without the check of the reference
       model (see Several starved ports)
   * - ``harness-starved-ports8-share0``
     - yes
     - as ``harness-starved-ports8`` with ``CREDIT_SHARE`` 0
     - as ``harness-starved-ports8``
   * - ``harness-starved-ports14``
     - yes
     - as ``harness-starved-ports4`` with fourteen starved inputs and two
       others, d's own input among them
     - as ``harness-starved-ports8``
   * - ``harness-starved-ports14-share0``
     - yes
     - as ``harness-starved-ports14`` with ``CREDIT_SHARE`` 0
     - as ``harness-starved-ports8``
   * - ``harness-starved-overload2``
     - yes
     - three cases on seeds n to n + 2 with output d and two inputs drawn
       from the seed; the two offer 0.6 class-3 cells each per slot to d
       for 2,000 slots, then stream class 0 to the other outputs in every
       slot, and 400 slots later the other fourteen inputs start to offer
       0.9 cells per slot to d between them in random classes (see
       Overloaded inputs)
     - as ``harness-starved-port``, over the eight windows that begin 500
       slots after the other inputs start
   * - ``harness-starved-overload2-share0``
     - yes
     - as ``harness-starved-overload2`` with ``CREDIT_SHARE`` 0
     - as ``harness-starved-overload2``
   * - ``harness-starved-overload4``
     - yes
     - as ``harness-starved-overload2`` with four inputs at 0.3 class-3
       cells each per slot and twelve others
     - as ``harness-starved-overload2``
   * - ``harness-starved-overload4-share0``
     - yes
     - as ``harness-starved-overload4`` with ``CREDIT_SHARE`` 0
     - as ``harness-starved-overload2``
   * - ``harness-hotspot-1class``
     - yes
     - the hot spot at 0.98 with every cell in class 0, the warm-up and
       window of ``make throughput``
     - delivered within 1% of offered, no drops, the reference model's figure
       and the warm-up criterion as in ``make throughput``
   * - ``harness-long``
     - yes
     - ``harness-random`` on seeds 11, 12 and 13, then on seed 1 a
       backpressure run of 12,000 slots, a random run of 20,000 slots at
       load 0.9 with egress ready 0.97 per cycle, and ``harness-reset``
     - as the tests it runs; every run goes ahead after a failure, and the
       target records one result for all six
   * - ``harness-egress-r097-l090``, ``harness-egress-r097-l095``,
       ``harness-egress-r090-l095``, ``harness-egress-isolation``,
       ``harness-egress-hold``
     - yes
     - five runs of the egress backpressure sweep (see Egress backpressure)
     - as in that section
   * - ``harness-egress-sweep``
     - no
     - every run of the egress backpressure sweep, ``EGRESS_JOBS`` at a
       time
     - as in that section, with a summary table at the end
   * - ``harness-egress-hold-base``, ``harness-egress-hold-base-l098``,
       ``harness-egress-hold-surge``
     - no
     - the hold run without the hold, at full and at 0.98 load to the
       held output, and with its backlog built by a surge instead (see
       Egress backpressure)
     - as in that section
   * - ``harness-sweep``
     - no
     - the tests of ``SWEEP_TESTS`` on every seed of ``SEEDS`` (see Seed
       sweep)
     - as the tests it runs

Corner cases of the first release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``harness-vomq-race``, ``harness-slot-wrap``, ``harness-resync-race`` and
``harness-output-disable`` aim at the corner cases that the requirements
name for the cell build, and ``harness-return-wrap`` at the wrap of the
plane counters. Every flow in them is checked for
order and exactly-once delivery by the scoreboard, and every run ends with
the statistics reconciliation, so a plane error, a header drop, a void that
is not discarded or a congestion drop fails it.

``harness-vomq-race`` makes grants and departures meet on the VOMQs of one
OM while the allocator's decisions and the grants with their q are still in
flight. Every input feeds every central point in turn, so several inputs
reach each VOMQ(r,p,1), and the bursts make the occupancy rise and fall.
The checked flows start in IM 1, whose cells enter VOMQ(r,p,1) in its own
service slot. A q returned stale by even one cell shortens a hold, so the
next cell of the flow can overtake its predecessor, which the order check
reports. A VOMQ pushed past its depth stops the run on an RTL assertion.

``harness-slot-wrap`` places the held cells of many flows across the wrap
of the 10-bit slot counter. The counter shows slot 0, phase 0, in the first
cycle out of reset, which is two clock edges after ``rst_ni`` rises, so
slot 0 returns every 2,048 cycles after that cycle. The first wrap falls
where the table clear of 2,048 cycles ends and ``CTRL.ENABLE`` takes
effect, so the test uses the second, fourth and later wraps. Grants are
decided up to ``ALLOC_AHEAD`` slots and holds are evaluated up to
``RPT_AHEAD`` slots ahead of the real slot, and a hold lasts up to
1 + 31 k slots, so a burst starts a fixed lead before the wrap and the lead
is swept from 100 to 1,300 cycles in six steps, one every second wrap. The
wrap then falls early in a burst, late in it, and in the backlog behind it,
whatever the exact offset of the holds. Every port has 16 flows for OM 2,
so by the hold rule the ports keep launching until holds of 1 + k q slots
bring their total rate down to the k cells per slot that the VOMQs of OM 2
serve, which is near q = 16. A cell accepted before the wrap and delivered
after it with a delay of 200 cycles or more shows that the stimulus reached
the wrap. That check does not observe a hold directly, because the ports
show no VOMQ occupancy. You can move the sweep with ``+first_lead``,
``+last_lead`` and ``+steps``. A lead of 0 or above about 1,700 cycles
leaves no cell in the fabric at the wrap, and the check then fails.

``harness-resync-race`` sends absolute plane messages at the shortest
intervals while requests and credits run at high rates, so absolute values
cross increments on every lane. After a quiet period every port must hold
an idle credit for every output again, so a lone cell to each output must
meet the zero-load latency limit of 80 cycles. An output whose outstanding
count stayed at its cap parks none, and its lone cell waits for a request
round trip. The test then lowers ``CREDIT_CAP`` to 1, where no
idle credits are parked, spends the idle credits parked before, and sends
12 cells to every output. A credit lost in the race leaves its output at the
cap, so its probe cells are never delivered. A credit gained in the race
lets an output start two cells in one credit loop. The loop is at least
about 14 slots from ``LANE_LAT``, ``RPT_AHEAD``, ``VOMQ_IN_OFS`` and
``OM_IN_OFS``, so two deliveries at one output closer than 24 cycles fail
the test. The check catches a gained credit when it shortens a gap below
that bound, which it does when two credits leave an idle output in
consecutive slots, but not every gain. The test sets ``RESYNC_INTERVAL``
back to 8 before the probes, because at an interval of 1 every message is
absolute and a counter waits for its turn in the cycle, which lengthens the
credit loop.

``harness-output-disable`` clears an output's enable with cells of that
output in every stage, which the interface specifies for the cell build:
cells already accepted are delivered, and new ones are dropped as bad
destination. The testbench stops the ingress traffic for the write, so that
no cell meets the window of up to 4 cycles in which the new value takes
effect, and the reference model applies the new mask from that point. Port
disable with drain and flush is a later feature and is not tested.

``harness-return-wrap`` brings the cumulative 12-bit plane counters of four
(source, output, class) flows close to their wrap, each at its own distance
from it, and then has their credits hold-returned as in
``harness-starvation``. A returned change that the OM discards against a
wrapped bound is counted as an OM plane error, which the reconciliation
reports. The cap-1 probe of ``harness-resync-race`` then shows whether the
discarded credit stays outstanding. You can set the four counts with
``+count0`` to ``+count3``. With the age override of the slot allocator in
place, no hold return fires in this test or in ``harness-starvation``, so
the test passes without exercising a return past the wrap. ``harness-hold-return-wrap`` below does return credits past
the wrap.

Credit-hold return tests
~~~~~~~~~~~~~~~~~~~~~~~~

A credit-hold return needs a port that holds credited cells it cannot
launch, and strict class 0 gives that by the allocator's rules alone. In
``harness-hold-return`` input n (port 0 of IM 1) keeps its ingress busy with
class-0 cells spread over the outputs of OM 0, which no other input uses.
Those cells enter empty VOMQs, so each flow is held for one slot only, and
the class-0 pair is feasible in every decision while the input holds three
or more credited class-0 cells. The outputs of OM 0 are stalled for the
first 400 slots so that a backlog of class-0 cells builds up, and the
backlog stays because cells then arrive exactly as fast as they launch.

The 48 class-3 cells for output 5P/8 (output 10 at 16 ports) then arrive
inside the stream. The first one rides the input's idle credit for that
output, and the output credits the others up to its cap of 32, because no
other request waits there. Since the allocator grants the input class 0 in
every decision, and the wait bound of classes 1 to 3 does not count such
decisions, the age override never designates the class-3 pair. The
class-3 credits stay unused, and the sweep of the ingress scheduler must
return them after ``CREDIT_HOLD_TIME`` and request them again. The test
fails if any class-3 cell is delivered before the stream stops, because the
scenario was then not reached.

Input P - 1 sends class 1 to the same output at 0.01 during the stream. Its
cells need credits that only a return frees, because between returns the
class-3 cells hold the output's whole cap. The sweep returns a VOQ's credits
less than ``CREDIT_HOLD_TIME`` + 2 NV slots after its first credit (+ NV when
the time is a multiple of NV), where NV is the number of VOQs of a port (64
at 16 ports). The test adds 64 slots of plane loop to that period and allows
every probe cell two periods and 200 slots of path, 3,472 cycles at 16
ports. Without returns the probe cells would wait until the 6,000-slot
stream ends. The test also fails when no probe cell waited at least half of
``CREDIT_HOLD_TIME``, because the output was then never held at its cap and
no return was needed. With the held-back sources of the credit scheduler
that is what happens now. The class-3 source is held back long before it
holds the cap, the output never reaches its cap, and the longest probe
delay on seed 1 at 16 ports is 92 cycles, so the test fails and is listed
in :doc:`known_issues`.

After the stream the test restores ``CREDIT_CAP`` 128 and
``CREDIT_HOLD_TIME`` 4,096. It sends one lone cell to every output after 400
quiet slots, each of which must arrive within 80 cycles, and then runs the
cap-1 probe of ``harness-resync-race``. The interface has no register that
shows an output's outstanding count, so these two probes stand for it. A
credit lost in a return leaves its output at the cap, so the output's probe
cells are never delivered, and a credit gained lets two probe cells share one
loop. The statistics reconciliation also fails the run on any plane error, so
a return that the OM discards is reported.

``harness-hold-return-wrap`` runs the same scenario with ``CREDIT_CAP`` 128,
``CREDIT_HOLD_TIME`` 1, 160 class-3 cells and a stream of 16,000 slots (24,000
at 64 ports). The sweep then returns the class-3 credits at its second visit
after their first credit, so at least NV slots after it, and the output,
which has nothing else to serve, issues about one credit per slot in that
time. Every return therefore takes back at least the credits issued in NV
slots less those still on the credit lane, about 43 at 16 ports after the
probe flow's share. The ports show no return, but the 16-port coverage build
counts them in cover point ``cp_hold_return``, which counts 126 returns in
this test on seed 1. By that estimate more than 5,000 credits of one
(source, output, class 3) go back, and the returned, requested and granted
counters of that flow pass their 12-bit wrap. The number of credits is not
measured.

The probe bound is 1,172 cycles in this test. At cap 128 the class-3 cells
are returned before they fill the cap, so the probe cells are rarely held
back, and the test skips the check that one of them waited. It therefore
cannot show at the ports that the class-3 cells were credited at all, and
rests on ``harness-hold-return`` for that.

``harness-hold-return-held`` was written to build the case under the
held-back sources of the credit scheduler chapter (section "Held
sources") with four starved ports, which the rules of one source at a
time let take 132 credits. The rules that bound the starved sources
together keep them to about half the cap, so the output never reaches
its cap, the first probe cell leaves 86 cycles after it arrives, 686
cycles after the class-3 cells were queued and before any return could
come, and the test fails and is listed in :doc:`known_issues` (seed 1,
16 ports). It is kept as it was built.

The starved ports are ports 0 to 3 of IM 1 (inputs 4 to 7 at 16 ports).
Ports 0 and 1 stream class 0 to the outputs of OM 0, and ports 2 and 3 to
those of OM 1, which no other input uses, behind a stall of 400 slots as in
``harness-hold-return``. Two ports of one IM enter the same VOMQ at least k
slots apart, by which time the first cell has left, so the streams always
meet empty VOMQs and the class-0 pair of each port is feasible in every
decision. Each port then queues 48 class-3 cells for output 5P/8.

The test writes ``IDLE_LIMIT`` 0 before it enables the fabric, so no idle
credit is parked while the streams run. Otherwise every source would hold
one for the held output, and because the output marks itself starved in its
credit words while it is at its cap with a candidate, the ports would return
the idle credits unused for ``IDLE_RET_TIME``, which also frees the cap.
Without idle credits only a credit-hold return can free a credit of the held
output while the streams run. ``IDLE_LIMIT`` is set back to 64 after the streams.

Input P - 1 sends one class-1 cell to the held output every 100 slots, from
300 slots after the class-3 cells are queued, when the cap is full. The
sweep returns a VOQ's credits no earlier than ``CREDIT_HOLD_TIME`` slots
after its first credit, so the first probe cell must not leave before
``CREDIT_HOLD_TIME`` slots after the class-3 cells were queued. It must
also leave before the streams stop, because the class-3 cells then launch
and free credits themselves. Every class-3 VOQ that holds credits when a
probe cell arrives had its first credit before, so it returns them within
one return period, computed as for ``harness-hold-return``, and the returned
credits reach the probe flow within a few grants, because classes 1 and 3
take turns. Every probe cell must therefore leave within one period and 200
slots of path, 2,960 cycles at 16 ports with ``CREDIT_HOLD_TIME`` 1,024.
After the streams the test runs the lone cells and the cap-1 probe of
``harness-hold-return`` and the statistics reconciliation, so a credit lost
or gained in a return fails it.

The test fails if the first probe cell leaves before ``CREDIT_HOLD_TIME``
slots after the class-3 cells were queued, because the output was then not
held at its cap.

The test sees a return only through the probe flow's wait. It does not count
the returned credits or show which VOQ returned them, and it holds one
output with idle credits turned off, so a return at an output that also has
idle credits parked is not tested. The case of review row R1, one starved
port that holds an output's whole cap, cannot arise under the held rule,
and ``harness-hold-return``, which needs it, stays a known failure.

Quiet flow test
~~~~~~~~~~~~~~~

``harness-quiet-resume`` covers review row P6. A flow's hold is a slot
number compared modulo the 10-bit slot counter with a valid bit (the release
slot of the microarchitecture chapter, the key L of the revised plane
chapter). If the valid bit of a released flow were never cleared, the
compare would read the flow as held again once the slot counter is 512 or
more past it, and a flow that stays quiet for 512 to 1,023 slots would be
held for up to about 418 slots when it resumes.

The test first runs uniform 0.9 for 1,500 slots, so that the hold state of
every flow is in use, drains the fabric and waits 400 slots for the idle
credits. Then one flow per input (input s to output (5 s + 3) mod P, class
s mod 4) sends one cell, stays quiet for 600 slots after that cell is
delivered, sends one cell, and does the same again after 900 slots. The
flows start 40 slots apart, so every resumed cell meets an idle fabric and
its port's idle credit, and the zero-load latency limit of 80 cycles
applies. The resumed cell launches 600 to about 650 slots (900 to about 950)
after the release slot of the flow's last cell, inside the range in which a
stale hold would alias, and such a hold would add hundreds of cycles. The
scoreboard checks order and exactly-once delivery of every cell of the
flows, and the ``RESULT`` line gives the reference model's latency beside the
fabric's.

Full VOMQs
~~~~~~~~~~

``harness-vomq-full`` aims at the depth limit of the VOMQs of one OM. Every
input queues cells for all 16 of its flows to OM 1 at once, so the 256
flows of the OM compete for its 16 VOMQs at four times the rate of the OM.
The credit caps of the four outputs (512 cells) would allow every VOMQ to
fill. The second round adds a stall of all four egress ports of OM 1, so
the outputs leave the plan together with loaded VOMQs behind them and
rejoin it under load.

The test does not reach ``cp_vomq_full`` (``make harness-vomq-full
COVERAGE=1``, seed 1). The reason lies in the hold-down. A flow picked into
a VOMQ of q cells is held for 1 + k q slots (the holds of the ingress
scheduler chapter). At 16 ports an OM has 256 flows, so once each of its
VOMQs holds d cells, the flows can add at most 256 / (1 + 4 d) cells per
slot, while the 16 VOMQs lose 4. For d of 16 or more the VOMQs therefore
drain on average. A single VOMQ could still run ahead of the others, but
the allocator admits a pair into a VOMQ of 3 to 31 cells by the same rule
whatever its depth, and the fallback, the held-flow rule and lone flows
outside the age override add grants only to VOMQs of up to 2 cells (the decision rule of the slot
allocator chapter). Nothing therefore favours the deepest VOMQ. This bounds
the mean depth and does not prove that the limit cannot be reached, so the
point stays in the plan and is listed in ``dv/coverage/missed.tsv``.

Full ingress buffer
~~~~~~~~~~~~~~~~~~~

``harness-full-drop`` fills the 1,024-cell buffer of input 5 and checks every
drop against the reference model. The buffer only fills while none of its
cells leave, so the test first takes away every credit that the input could
get. The egress of outputs 1, P/2 + 2 and P - 3 (1, 10 and 13 at 16 ports) is
stalled, and inputs 6, 7 and 8 each send ``CREDIT_CAP`` + 64 class-0 cells to
one of these outputs. Each output then holds its cap in credited cells, and
it issues no credit while it is off the plan with cells queued, so input 5
gets none until the stall ends. ``IDLE_LIMIT`` is written to 0 before
``CTRL.ENABLE``, because an idle credit parked at input 5 would let the first
cell for each output leave, and the reference model has no idle credits.

With ``THRESH_SHIFT`` at 0 a VOQ admits a cell while its length is below the
free count. One VOQ therefore stops at 512 cells, and the last free cell can
only go to an empty VOQ. Input 5 fills eleven VOQs of the stalled outputs in
turn, which take 512, 256 and so on down to 2, 1 and 1 cells, and sends four
cells more to each. It then offers two cells to each of the twelve VOQs of
those outputs, one of which is still empty, and four cells to output 4, which
is not stalled. Input P - 1 sends class 1 to output 4 at 0.5 throughout. When
the stall ends and the backlog has been delivered, input 5 sends two cells to
each VOQ and four to output 4 again.

The model gives the following counts at input 5. The test compares them with
the statistics counters while the outputs are still stalled and again at the
end.

.. list-table::
   :header-rows: 1

   * - Counter
     - Buffer full
     - End
     - Cells
   * - ``RX_CELL``
     - 1,024
     - 1,052
     - the cells that fill the buffer, then the 28 of the second round
   * - ``THR_DROP``
     - 40
     - 40
     - the four extra cells of each of the first ten VOQs
   * - ``FULL_DROP``
     - 32
     - 32
     - the four extra cells of the eleventh VOQ and every cell offered while
       the buffer is full, including those for the empty VOQ and the open
       output

The test also checks that:

* every cell of input 5 that the model admits is delivered once and in
  order, and no cell that it drops is delivered,
* input 5 takes one cell per slot throughout the fill, so ``tready`` never
  falls for congestion,
* ``INT_STATUS`` shows ``CONG_DROP`` alone and ``ERR_FIRST`` and
  ``ERR_COUNT`` stay zero, because congestion drops are not error events,
* every cell of inputs 6, 7, 8 and P - 1, and every cell of the second
  round, is delivered.

A credit that reached input 5 during the fill would free a cell, and the
counts would no longer match the model. Without the ``IDLE_LIMIT`` write,
three cells of input 5 leave on parked idle credits, and the test fails
with 1,027 cells accepted and 37 threshold drops against the model's 1,024
and 40. The test passes on seeds 1 and 2 and with ``+margin=0`` and
``+cap=16``. You can change the cap with ``+cap``, the cells that inputs
6, 7 and 8 send beyond the cap with ``+margin`` and the extra cells per VOQ
with ``+extra``.

Lone flow test
~~~~~~~~~~~~~~

``harness-lone-flow`` builds the scenario of the slot allocator chapter
(section "Wait bound") at the top level. Port 0 has one launchable flow, to
output 4 of OM 1, while the other ports load every output of OM 1 with
eight flows each (four outputs in classes 1 and 3). OM 1 can only deliver
its n cells per slot if its VOMQs hold a cell at nearly every service slot,
and the test requires OM 1 to deliver at least 0.95 n cells per slot in the
measured window. It also prints a
lower bound on the share of OM 1's VOMQ services that carried a cell, which
is the OM's deliveries less n times ``CREDIT_CAP`` (the most it can hold at
the start of the window), divided by n per slot. Background cells to output
4 are in classes 1 and 3, so the lone flow in class 0 or class 2 is given
credits ahead of them or by the weighted round-robin, and stays credited.

The gap check converts the wait bound into cycles. After a grant with
occupancy q the flow is released k q + 1 slots later, is ready within
``ALLOC_INFLIGHT`` (2) decisions and is granted after at most 48 + k - 1
counted decisions in class 0 or 48 + 3 k - 1 in class 2. The next cell then
leaves the COM k q' slots after its grant, with q' at most 31, and can wait
behind at most ``CREDIT_CAP`` - 1 cells of its output at the OM. At 16 ports
this gives 2 (1 + 2 + 51 + 124 + 127) = 610 cycles in class 0 and 626 cycles
in class 2, and the test adds 4 cycles for the egress output stage. The
bound also holds for the open gap from the last lone delivery to the end of
the window. The conversion assumes, as the chapter does, that the lone flow
does not meet a full VOMQ and that it holds a credit.

Without the age override the lone flow would only be granted when it meets
an empty VOMQ of OM 1, because the port reports one flow, so neither the
second-flow rule nor the fallback admits it. Every other output keeps
delivering, so the watchdog of the testbench would not fire, and the gap
check is the one that must. It fires only if the background keeps the VOMQs
occupied at the lone port's decisions, and no background at the ports can be
shown to do that for every VOMQ of OM 1, for two reasons.

* Each VOMQ of OM 1 is served once every k slots, so all of them together
  lose n cells per slot while they hold cells. The outputs of OM 1 issue at
  most one credit each per slot, so the background can put at most n cells
  per slot into those VOMQs on average, exactly their service rate. The
  outputs never credit more than the services remove, so a level of two
  cells in every VOMQ can only be kept up with credited cells held in stock
  at the ports, and those ports launch under the rules of the next point.
* The background ports obey the same rules as the lone port. A pair enters a
  VOMQ that holds cells only while it reports two flows beyond its grants in
  flight (the fallback allows one cell with three flows), and every such grant
  holds the flow for 1 + k q slots. A pair has at most n flows, one per output
  of OM 1, so the deeper the VOMQs, the fewer flows a background port has
  released, and the more of its grants go to empty VOMQs. The rules pull the
  VOMQs toward one cell or none rather than holding them at two.

The runs agree. On seeds 1 to 3 with the default background the lone flow
delivered a cell every 12 to 16 slots on average (mean gaps of 24 to 32
cycles), far more often than an override grant can come (one per 33 or more
waiting decisions), and only 6 to 15 percent of the gaps were long enough for
an override grant. A background at full rate on every other port does not
change that (table below). The test therefore checks the bound under load but
is not shown to hang without the override, and it was not run against an
allocator without the override. Its gap bound stays the converted one above,
because the wait bound in decisions cannot be seen at the ports. You can set
the background with ``+load`` and ``+background_classes`` (the classes as
digits, ``13`` by default).

.. list-table:: ``make harness-lone-flow`` on the 16-port fabric, 8,000 measured slots per class
   :header-rows: 1

   * - Seed
     - Class
     - Lone cells
     - Gap mean
     - Gap max
     - Bound
     - Gaps of 66 cycles or more
     - OM 1 cells per slot
   * - 1
     - 0
     - 648
     - 24.6
     - 122
     - 614
     - 45
     - 3.987
   * - 1
     - 2
     - 514
     - 31.1
     - 160
     - 630
     - 65
     - 3.994
   * - 2
     - 0
     - 660
     - 24.2
     - 118
     - 614
     - 48
     - 3.987
   * - 2
     - 2
     - 508
     - 31.5
     - 142
     - 630
     - 78
     - 3.994
   * - 3
     - 0
     - 650
     - 24.6
     - 162
     - 614
     - 39
     - 3.991
   * - 3
     - 2
     - 522
     - 30.6
     - 148
     - 630
     - 65
     - 3.992

Gaps are in cycles. Every lone cell was delivered once and in order on all
three seeds.

Full-rate backgrounds in classes 1 and 3, in class 1 alone and in classes
1 to 3 (``+load=1.0`` with ``+background_classes``) left the class-0 lone
flow's mean gap at 23.5 to 36.4 cycles, with OM 1 at 3.948 to 3.998 cells
per slot (seed 1, 16 ports). With the background in class 2 as well, the
class-2 lone flow's mean gap grows to 95.9 cycles, because it shares the
class-2 credits of output 4 with fifteen other sources.

Starved port
~~~~~~~~~~~~

``harness-starved-port`` and ``harness-starved-port-share0`` cover review
row R1, an input that holds credits of an output which strict priority at
its own ingress keeps it from using. Each test runs four cases, one after
the other, each from a reset of its own. Case i uses seed n + i, where n is
``HARNESS_SEED``. The seed draws input x, output d and output e (e differs
from d) and the traffic of the case. Every register keeps its reset value,
except ``CREDIT_SHARE``, which the second test writes to 0 before it enables
the fabric. A case runs as follows:

#. The testbench reads ``STATUS`` until ``INIT_DONE`` is set, holds
   ``m_axis_tready_i`` of d low and sets ``CTRL.ENABLE``.
#. Input x queues 200 class-3 cells for d, which enter back to back.
#. 500 slots later d is made ready and stays ready. This is the release, in
   slot R. From R on, input x offers a class-0 cell to e in every slot, and
   each of the other inputs offers a cell to d with probability 0.06 per
   slot in a class drawn uniformly from 0 to 3.
#. After 8,000 slots the traffic stops and the fabric drains.

The figures count only the other inputs' cells to d, by the slot in which
the testbench offered each of them. A cell offered in a span [a, b) is
served when its first beat leaves d before slot b + 200. The allowance of
200 slots covers the fabric's latency and the queue at d, which first
delivers the cells that x had credited during the hold, so a cell offered
near the end of a span is not counted as missing.

* Over the span [R, R + 8,000) at least 0.99 of the cells must be served.
* In each window [R + 500 + 1,000 j, R + 1,500 + 1,000 j), for j = 0 to 6,
  at least 0.95 must be served. The first 500 slots after the release are
  left out, because d first delivers the cells of x.

The reference model is held to the same rules on the same cells, and the
test also fails if the model misses a bound, because the allowance would
then be too short for the traffic. A window that follows a backlog at d
counts the backlog's delay against itself, so these figures fall below a
plain rate. Each window's line also gives that rate, the cells that leave d
in the window shifted by 200 slots over the cells offered in the window,
which is the figure to compare with a measurement by delivery slot. The
rate decides nothing.

Every accepted cell, those of x included, must be delivered once and in
order or counted as a threshold or buffer-full drop. The ``RESULT`` line of
each case gives the span and the worst window for the fabric and for the
model, the class-3 cells of x delivered in the 8,000 slots and the largest
backlog of the other inputs' cells at d.

Both tests pass on the present RTL (seed 1, 16 ports). In all four cases
of each, with x, d and e at 12, 9 and 3, at 3, 1 and 9, at 4, 11 and 7 and
at 0, 9 and 11, the fabric and the model serve 1.0000 of the cells in the
span and in every window. x delivers 40 or 41 of its 200 class-3 cells
in the span, and all of them in the fourth case, where d and e are outputs
of one OM. The other inputs' backlog at d stays at 79 cells or fewer.

Several starved ports
~~~~~~~~~~~~~~~~~~~~~

``harness-starved-ports3``, ``-ports4``, ``-ports8`` and ``-ports14``
starve three, four, eight and fourteen inputs at one output. Bounded one
by one, such sources would together hold more of the output's credits
than the other inputs leave free at 0.9 cells per slot, which is the load
of these tests, so the tests show that the rules of the credit scheduler
chapter (section "Held sources") bound them together. The starved inputs
still launch a class-3 cell now and then. The ``-share0`` tests run the
same cases with ``CREDIT_SHARE`` 0.

Each test runs three cases, one after the other, each from a reset of its
own. Case i uses seed n + i, where n is ``HARNESS_SEED``. The seed draws
output d and the N starved inputs, all distinct port numbers, and the
traffic of the case. Every register keeps its reset value, except
``CREDIT_SHARE`` in the ``-share0`` tests, and the test reads
``CREDIT_CAP`` (128), ``CREDIT_SHARE`` (8) and ``CREDIT_HOLD_TIME`` (4,096)
after the reset to check that. A case runs as follows:

#. The testbench reads ``STATUS`` until ``INIT_DONE`` is set, holds
   ``m_axis_tready_i`` of d low and sets ``CTRL.ENABLE``.
#. Each starved input queues 200 class-3 cells for d, which enter back to
   back.
#. 500 slots after the last of them is accepted, d is made ready and stays
   ready. This is the release, in slot R. From R on, each starved input
   offers a class-0 cell in every slot to an output drawn uniformly from
   those other than d. Each of the other inputs offers a cell to d with
   probability 0.9 / (P - N) per slot in a class drawn uniformly from 0 to
   3, so d is offered 0.9 cells per slot in all.
#. After 8,000 slots the traffic stops and the fabric drains.

The served cells, the allowance of 200 slots, the span and window bounds
and the check of the reference model are those of the starved port tests.
Every accepted cell must be delivered once and in order or counted as a
threshold or buffer-full drop. An error for a window gives the case, d, the
cells served and offered, and the window's slots after the release and in
the run. You can run one case alone with ``HARNESS_SEED`` set to its seed
and ``HARNESS_ARGS=+cases=1``, and its slots in the run then count from
its own reset.

All eight tests pass on the present RTL. The table gives every case (seed
1, 16 ports).
The last column counts the starved inputs' class-3 cells delivered in the
8,000 slots.

.. list-table:: Starved inputs (``make harness-starved-portsN`` and ``-share0``)
   :header-rows: 1

   * - Test
     - Seed
     - Starved inputs
     - d
     - Span
     - Worst window
     - Model span (worst window)
     - Starved cells delivered
   * - ``harness-starved-ports3``
     - 1
     - 2, 4, 15
     - 14
     - 1.0000
     - 1.0000
     - 1.0000 (0.9935)
     - 59 of 600
   * - ``harness-starved-ports3``
     - 2
     - 5, 11, 14
     - 10
     - 1.0000
     - 1.0000
     - 1.0000 (0.9932)
     - 60 of 600
   * - ``harness-starved-ports3``
     - 3
     - 7, 10, 14
     - 13
     - 1.0000
     - 1.0000
     - 1.0000 (0.9934)
     - 64 of 600
   * - ``harness-starved-ports3-share0``
     - 1
     - 2, 4, 15
     - 14
     - 1.0000
     - 1.0000
     - 1.0000 (0.9935)
     - 57 of 600
   * - ``harness-starved-ports3-share0``
     - 2
     - 5, 11, 14
     - 10
     - 1.0000
     - 1.0000
     - 1.0000 (0.9932)
     - 62 of 600
   * - ``harness-starved-ports3-share0``
     - 3
     - 7, 10, 14
     - 13
     - 1.0000
     - 1.0000
     - 1.0000 (0.9934)
     - 65 of 600
   * - ``harness-starved-ports4``
     - 1
     - 2, 3, 4, 15
     - 14
     - 1.0000
     - 1.0000
     - 1.0000 (0.9888)
     - 66 of 800
   * - ``harness-starved-ports4``
     - 2
     - 5, 8, 11, 14
     - 10
     - 1.0000
     - 1.0000
     - 1.0000 (0.9944)
     - 64 of 800
   * - ``harness-starved-ports4``
     - 3
     - 5, 7, 10, 14
     - 13
     - 1.0000
     - 1.0000
     - 1.0000 (0.9738)
     - 71 of 800
   * - ``harness-starved-ports4-share0``
     - 1
     - 2, 3, 4, 15
     - 14
     - 1.0000
     - 1.0000
     - 1.0000 (0.9888)
     - 66 of 800
   * - ``harness-starved-ports4-share0``
     - 2
     - 5, 8, 11, 14
     - 10
     - 1.0000
     - 1.0000
     - 1.0000 (0.9944)
     - 63 of 800
   * - ``harness-starved-ports4-share0``
     - 3
     - 5, 7, 10, 14
     - 13
     - 1.0000
     - 1.0000
     - 1.0000 (0.9738)
     - 71 of 800
   * - ``harness-starved-ports8``
     - 1
     - 2, 3, 4, 6, 7, 9, 11, 15
     - 14
     - 1.0000
     - 1.0000
     - 0.9385 (0.7385)
     - 78 of 1600
   * - ``harness-starved-ports8``
     - 2
     - 0, 3, 5, 8, 9, 11, 12, 14
     - 10
     - 1.0000
     - 1.0000
     - 0.9273 (0.7137)
     - 83 of 1600
   * - ``harness-starved-ports8``
     - 3
     - 0, 1, 3, 5, 7, 10, 14, 15
     - 13
     - 1.0000
     - 1.0000
     - 0.9331 (0.7395)
     - 78 of 1600
   * - ``harness-starved-ports8-share0``
     - 1
     - 2, 3, 4, 6, 7, 9, 11, 15
     - 14
     - 1.0000
     - 1.0000
     - 0.9385 (0.7385)
     - 81 of 1600
   * - ``harness-starved-ports8-share0``
     - 2
     - 0, 3, 5, 8, 9, 11, 12, 14
     - 10
     - 1.0000
     - 1.0000
     - 0.9273 (0.7137)
     - 81 of 1600
   * - ``harness-starved-ports8-share0``
     - 3
     - 0, 1, 3, 5, 7, 10, 14, 15
     - 13
     - 1.0000
     - 1.0000
     - 0.9331 (0.7395)
     - 76 of 1600
   * - ``harness-starved-ports14``
     - 1
     - all but 14 and 8
     - 14
     - 1.0000
     - 1.0000
     - 0.7957 (0.7227)
     - 207 of 2800
   * - ``harness-starved-ports14``
     - 2
     - all but 10 and 7
     - 10
     - 1.0000
     - 1.0000
     - 0.7950 (0.7175)
     - 189 of 2800
   * - ``harness-starved-ports14``
     - 3
     - all but 13 and 6
     - 13
     - 1.0000
     - 0.9989
     - 0.7894 (0.7263)
     - 215 of 2800
   * - ``harness-starved-ports14-share0``
     - 1
     - all but 14 and 8
     - 14
     - 1.0000
     - 1.0000
     - 0.7957 (0.7227)
     - 199 of 2800
   * - ``harness-starved-ports14-share0``
     - 2
     - all but 10 and 7
     - 10
     - 1.0000
     - 1.0000
     - 0.7950 (0.7175)
     - 194 of 2800
   * - ``harness-starved-ports14-share0``
     - 3
     - all but 13 and 6
     - 13
     - 1.0000
     - 1.0000
     - 0.7894 (0.7263)
     - 198 of 2800


The reference model moves a credited cell to its output queue at once, so
in the model the class-3 cells of the starved inputs are not held at their
ingress and compete with the other inputs' cells at d. With eight or
fourteen starved inputs their 1,600 or 2,800 cells keep d busy in the
model well past the skipped 500 slots, so those tests report the model's
figures and do not check them. With four, the allowance of 200 slots is
not always long enough for the model either. With ``HARNESS_SEED=4`` the
third case (seed 6, inputs 3, 7, 11 and 14, d 4) serves only 0.9206 of
one window in the model, so both four-input tests fail on that case
whatever the fabric does. ``make test`` runs seed 1.

Overloaded inputs
~~~~~~~~~~~~~~~~~

In ``harness-starved-overload2`` and ``-overload4`` the class-3 backlog of
the starved inputs comes from a short overload of d, with every egress port
ready in every cycle, instead of from a held output. Each test runs three
cases, and case i draws d and the N overloaded inputs from seed n + i as in
Several starved ports. The registers keep their reset values, which the
test reads back, except ``CREDIT_SHARE`` in the ``-share0`` tests. Once
``STATUS.INIT_DONE`` reads 1 the testbench sets ``CTRL.ENABLE``, and for
the next 2,000 slots (``+overload``) each overloaded input offers a class-3
cell to d with probability 1.2 / N per slot, so that d is offered 1.2 cells
per slot and their VOQs for d fill. From then on each of them offers a
class-0 cell in every slot to an output drawn uniformly from those other
than d. 400 slots later (``+start``), in slot R, each of the other P - N
inputs starts to offer a cell to d with probability 0.9 / (P - N) per slot
in a class drawn uniformly from 0 to 3, and the traffic stops at R + 8,500.
The eight windows of 1,000 slots from R + 500 on, and the span of 8,000
slots that they make up, are judged with the bounds, the allowance and the
check of the reference model of the starved port tests. The log counts the
windows from R, which it calls the release. ``+starved`` sets N from 2 to 8.
The ``RESULT`` line of each case gives the span and the worst window with
its index for the fabric and the model, and the overloaded inputs'
class-3 cells delivered before and after R.

Until their streams start, the overloaded inputs take credits of d at a
high rate, so their recent takes are large when their cells stop. The
rules of the credit scheduler chapter (section "Held sources") must then
count each of them with all its credits soon after its last take, or the
credits it holds keep the other inputs waiting. The tests judge this only
by how d serves the other inputs.

All four tests pass (seed 1, 16 ports). In every case the fabric and the
model serve 1.0000 of the other inputs' cells over the span and in every
window, and no cell is dropped. The overloaded inputs deliver only 2 to 9
of their class-3 cells in the 8,500 slots from R. The other 306 to 420 of
each case wait behind the class-0 streams and leave d once the traffic
stops. The other inputs' backlog at d stays at 81 cells or fewer. The
lowest rate of a window is that of the last one in every case (0.84 to
0.86, model 0.79 to 0.82), because no cell is offered after R + 8,500 and
the last 200 slots of its shifted span only deliver the cells still in
flight.

.. list-table:: Overloaded inputs (``make harness-starved-overloadN`` and ``-share0``)
   :header-rows: 1

   * - Test
     - Seed
     - Overloaded inputs
     - d
     - Span
     - Worst window
     - Model span (worst window)
     - Class-3 cells offered, delivered before R and from R
   * - ``harness-starved-overload2``
     - 1
     - 4, 15
     - 14
     - 1.0000
     - 1.0000
     - 1.0000 (1.0000)
     - 2,383, 2,004, 4
   * - ``harness-starved-overload2``
     - 2
     - 5, 14
     - 10
     - 1.0000
     - 1.0000
     - 1.0000 (1.0000)
     - 2,432, 2,010, 2
   * - ``harness-starved-overload2``
     - 3
     - 7, 14
     - 13
     - 1.0000
     - 1.0000
     - 1.0000 (1.0000)
     - 2,409, 2,007, 3
   * - ``harness-starved-overload2-share0``
     - 1
     - 4, 15
     - 14
     - 1.0000
     - 1.0000
     - 1.0000 (1.0000)
     - 2,383, 2,005, 4
   * - ``harness-starved-overload2-share0``
     - 2
     - 5, 14
     - 10
     - 1.0000
     - 1.0000
     - 1.0000 (1.0000)
     - 2,432, 2,010, 2
   * - ``harness-starved-overload2-share0``
     - 3
     - 7, 14
     - 13
     - 1.0000
     - 1.0000
     - 1.0000 (1.0000)
     - 2,409, 2,007, 3
   * - ``harness-starved-overload4``
     - 1
     - 2, 3, 4, 15
     - 14
     - 1.0000
     - 1.0000
     - 1.0000 (1.0000)
     - 2,406, 2,028, 9
   * - ``harness-starved-overload4``
     - 2
     - 5, 8, 11, 14
     - 10
     - 1.0000
     - 1.0000
     - 1.0000 (1.0000)
     - 2,339, 2,024, 9
   * - ``harness-starved-overload4``
     - 3
     - 5, 7, 10, 14
     - 13
     - 1.0000
     - 1.0000
     - 1.0000 (1.0000)
     - 2,419, 2,023, 7
   * - ``harness-starved-overload4-share0``
     - 1
     - 2, 3, 4, 15
     - 14
     - 1.0000
     - 1.0000
     - 1.0000 (1.0000)
     - 2,406, 2,029, 8
   * - ``harness-starved-overload4-share0``
     - 2
     - 5, 8, 11, 14
     - 10
     - 1.0000
     - 1.0000
     - 1.0000 (1.0000)
     - 2,339, 2,024, 9
   * - ``harness-starved-overload4-share0``
     - 3
     - 5, 7, 10, 14
     - 13
     - 1.0000
     - 1.0000
     - 1.0000 (1.0000)
     - 2,419, 2,024, 8

Both tests without ``-share0`` also run on the 64-port fabric, as
``make harness-starved-overload2-64`` and ``harness-starved-overload4-64``
(see Harness tests at 64 ports), where they pass. You can try other counts
and delays by running the 64-port model directly with the plusargs of
``make harness-starved-overload2-64`` and one more, with the test
``starved_overload2_share0`` for ``CREDIT_SHARE`` 0, for example::

   cd build/verif
   ./obj64/msf_harness +test=starved_overload2_share0 +seed=1 +verilator+seed+1 \
     +verilator+rand+reset+2 +enable_delay=2000 +starved=8

The table gives six such probes. They are not make targets and are in no
test list. Each ran the three cases on seeds 1 to 3 and passed, and the
reference model served 1.0000 of the span and of every window in each.

.. list-table:: Probes at 64 ports, seed 1 (``msf_harness`` run directly as above)
   :header-rows: 1

   * - Probe plusarg
     - ``CREDIT_SHARE``
     - Overloaded inputs
     - Span, lowest case
     - Worst window, lowest case
     - Class-3 cells delivered from R per case
     - Largest backlog of the others at d
   * - ``+starved=8``
     - 8
     - 8
     - 1.0000
     - 1.0000
     - 18 to 24
     - 82
   * - ``+starved=8``
     - 0
     - 8
     - 1.0000
     - 1.0000
     - 18 to 24
     - 82
   * - ``+start=0``
     - 8
     - 2
     - 1.0000
     - 1.0000
     - 58 or 59
     - 83
   * - ``+start=0``
     - 0
     - 2
     - 1.0000
     - 1.0000
     - 58 or 59
     - 83
   * - ``+start=100``
     - 8
     - 2
     - 1.0000
     - 1.0000
     - 9 to 14
     - 91
   * - ``+start=100``
     - 0
     - 2
     - 1.0000
     - 1.0000
     - 9 to 14
     - 93

Hot spot in one class
~~~~~~~~~~~~~~~~~~~~~

``harness-hotspot-1class`` runs the throughput test on the hot spot with
every cell in class 0 at 0.98 load, with a warm-up of 2,000 slots and the
full window of 20,000 slots, as ``make throughput-hotspot_1class`` does. The
requirement sets its figure over 20,000 slots, so the window is not
shortened. The 16-port run took 48,882 cycles, 45 s at 1,098 cycles per
second on a shared machine. It fails on a drop, on a figure below 0.99 or
when the reference model's backlog is not stationary. On the present RTL
it passes with 0.9992 of offered delivered and no drops, against 0.9997 in
the reference model (seed 1).

Seed sweep
~~~~~~~~~~

``make harness-sweep`` runs a list of tests over a list of seeds, outside
``make test``, to look for failures on seeds that CI does not run. You name
the tests in ``SWEEP_TESTS`` as in their targets without the ``harness-``
prefix and the seeds in ``SEEDS``. Each run uses its seed for the testbench
and for the random initial state, as ``HARNESS_SEED`` does, and takes the
plusargs in ``HARNESS_ARGS``. For example::

   make harness-sweep SEEDS="101 102 103" SWEEP_TESTS="random reset"

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``SEEDS``
     - 101 102 103 104
     - seeds to run
   * - ``SWEEP_TESTS``
     - ``random reset backpressure vomq-race resync-race slot-wrap
       egress-stall output-disable``
     - tests to run on every seed
   * - ``SWEEP_JOBS``
     - 2
     - runs at a time
   * - ``SWEEP_LIMIT``
     - 3600
     - wall-clock seconds after which a run is stopped, and fails
   * - ``SWEEP_NAME``
     - ``sweep``
     - folder of the logs and results, so that sweeps with different
       ``HARNESS_ARGS`` stay apart

The seeds are the outer loop, so a sweep that is stopped early has run every
test on its first seeds. Each run writes its log to
``build/verif/<SWEEP_NAME>/<test>-<seed>.log`` and its result to
``build/results/<SWEEP_NAME>/<test>-<seed>``. The first line of the result
is ``pass`` or ``fail``. The second gives the test, the seed, the result,
the slots simulated, the wall-clock seconds and the first error. The slots
are half the cycles from the first reset, so they include the table clear,
the drain and the statistics reads. A run passes only when the testbench
exits with status 0 after its ``PASS`` line, and a failed run does not stop
the others. When every run has ended, the target writes ``summary.tsv`` in
the log folder, prints the failed runs and fails if there was one. At 64
ports the folders end in ``-64``.

Results of the sweep
^^^^^^^^^^^^^^^^^^^^

The table gives the sweep on the 16-port fabric with the default tests
and plusargs on seeds 101 to 130 (``make harness-sweep SEEDS="101 ...
130"``). It holds 229 of the 240 runs, because the tests after
``backpressure`` were not run on seeds 121 and 122, nor ``backpressure`` on
seed 121. The sweep used the RTL before the credits paced by the egress,
the source share and the rejoin lead, and has not been run on the present
RTL.

.. list-table:: ``make harness-sweep`` on the 16-port fabric, seeds 101 to 130
   :header-rows: 1

   * - Test
     - Runs
     - Passed
     - Slots per run
   * - ``random``
     - 30
     - 30
     - 4,355 to 4,531
   * - ``reset``
     - 30
     - 30
     - 4,076 to 4,081
   * - ``backpressure``
     - 29
     - 29
     - 5,327 to 5,343
   * - ``vomq-race``
     - 28
     - 28
     - 4,727 to 4,733
   * - ``resync-race``
     - 28
     - 28
     - 10,080 to 10,135
   * - ``slot-wrap``
     - 28
     - 28
     - 14,567
   * - ``egress-stall``
     - 28
     - 28
     - 7,888 to 8,014
   * - ``output-disable``
     - 28
     - 28
     - 5,320 to 5,527

All 229 runs passed, so none reported a scoreboard error, an RTL assertion,
a watchdog stop or a statistics mismatch.

Long runs
^^^^^^^^^

``make harness-long`` runs ``harness-random`` on seeds 11, 12 and 13, a
backpressure run of 12,000 slots, a random run of 20,000 slots at load 0.9
with egress ready 0.97 per cycle, and ``harness-reset``. It is part of
``make test``, and all six runs pass.

Other loads
^^^^^^^^^^^

Some of the tests were also run through ``make harness-sweep`` with
plusargs that CI does not use, given in ``HARNESS_ARGS``, on the same RTL as
the sweep above.

.. list-table:: Runs at other loads, 16-port fabric
   :header-rows: 1

   * - Test
     - ``HARNESS_ARGS``
     - Seeds
     - Result
   * - ``vomq-race``
     - ``+on=120 +off=80``, bursts twice as long at the same mean load
     - 101 to 104
     - all passed, no drops
   * - ``slot-wrap``
     - ``+load=0.8``
     - 101 to 103
     - all passed, no drops; up to 3,655 cells in the fabric across a wrap
       and a longest delay across it of 2,136 cycles (seed 101), against
       1,671 cells and 1,298 cycles at the default load
   * - ``random``
     - ``+load=0.95 +ready=1.0 +slots=5000``
     - 101 to 103
     - all passed, no drops
   * - ``resync-race``
     - ``+load=0.5 +ready=0.95``
     - 101, 102
     - both passed
   * - ``output-disable``
     - ``+slots=2000``
     - 101, 102
     - both passed
   * - ``backpressure``
     - ``+load=0.3 +ready=0.5 +gap=0.3``
     - 101, 102
     - both passed

Cover points
~~~~~~~~~~~~

The cover points are collected in the 16-port harness model, from
``dv/coverage/msf_cover_fabric.sv`` (bound into ``msf_fabric_cell``) and
``dv/coverage/msf_cover_credit.sv`` (bound into ``msf_isched_ctr``). They
are ``cover property`` statements and covergroups, so Verilator records them
in the coverage database, and ``make coverage`` reads them from there. A
covergroup row stands for all of its bins, for example the 256 (input,
output) pairs of the 16-port fabric. The planned test is the one whose
stimulus aims at the point, and the report names every run that hit it.

Every point must be hit, or listed with its reason in
``dv/coverage/missed.tsv``. The list of points is kept in
``dv/coverage/points.tsv``, and a point in the database that the list does
not name fails the target, as does a listed point that is not in the
database.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Name in the database
     - Planned test
     - Result (``make coverage``)
   * - every (input, output) pair carries a cell
     - ``cg_delivered.x_pair.*``
     - ``harness-all-pairs``
     - hit
   * - every class at every output
     - ``cg_delivered.x_out_cls.*``
     - ``harness-all-pairs``
     - hit
   * - every input, output and class carries a cell
     - ``cg_delivered.cp_{src,dst,cls}.*``
     - ``harness-all-pairs``
     - hit
   * - bad destination dropped at the receiver
     - ``cp_bad_dst``
     - ``harness-rx-errors``
     - hit
   * - bad class dropped at the receiver
     - ``cp_bad_cls``
     - ``harness-rx-errors``
     - hit
   * - malformed cell dropped at the receiver
     - ``cp_malformed``
     - ``harness-rx-errors``
     - hit
   * - good cell with reserved tuser bits set
     - ``cp_reserved_good``
     - ``harness-rx-errors``
     - hit
   * - malformed one-beat cell
     - ``cp_one_beat``
     - ``harness-rx-errors``
     - hit
   * - malformed three-beat cell
     - ``cp_three_beat``
     - ``harness-rx-errors``
     - hit
   * - receiver takes a good cell after a malformed one
     - ``cp_rx_resume``
     - ``harness-rx-errors``
     - hit
   * - egress tready low in the middle of a cell
     - ``cp_eg_ready_mid``
     - ``harness-backpressure``
     - hit
   * - ingress tvalid low between the two beats of a cell
     - ``cp_in_valid_gap``
     - ``harness-backpressure``
     - hit
   * - reset with cells in the VOQs, VOMQs and output buffers
     - ``cp_reset_loaded``
     - ``harness-reset``
     - hit
   * - APB access in the first cycle after reset
     - ``cp_reset_first_apb``
     - ``harness-reset``
     - hit
   * - ingress tvalid in the first cycle after reset
     - ``cp_reset_first_cell``
     - ``harness-reset``
     - hit
   * - credit cap at 1, 8, 32 and 128
     - ``cg_cap.cp_cap.*``
     - ``harness-cap-change``
     - hit
   * - credit cap changed with cells in the fabric
     - ``cp_cap_change``
     - ``harness-cap-change``
     - hit
   * - output at its credit cap with requests waiting
     - ``cp_cap_starved``
     - ``harness-credit-cap32``
     - hit
   * - idle credit used by every class
     - ``cg_idle_use.cp_cls.*``
     - ``harness-idle-class``
     - hit
   * - an output leaves the plan
     - ``cp_off_plan``
     - ``harness-egress-stall``
     - hit
   * - an output rejoins the plan
     - ``cp_rejoin_plan``
     - ``harness-egress-stall``
     - hit
   * - granted credits returned after CREDIT_HOLD_TIME
     - ``cp_hold_return``
     - ``harness-hold-return``
     - hit
   * - idle credit returned after IDLE_RET_TIME
     - ``cp_idle_return``
     - ``harness-starvation``
     - hit
   * - request absolute value right after an increment on its lane
     - ``cp_req_resync_race``
     - ``harness-random``
     - hit
   * - credit absolute value right after an increment on its lane
     - ``cp_crd_resync_race``
     - ``harness-random``
     - hit
   * - allocator grants of every class
     - ``cg_grant.cp_cls.*``
     - ``harness-random``
     - hit
   * - grant into a VOMQ that already holds cells
     - ``cp_queued_grant``
     - ``harness-random``
     - hit
   * - VOMQ at its limit
     - ``cp_vomq_full``
     - ``harness-vomq-full``
     - missed, listed
   * - slot counter wraps with cells in the VOMQs
     - ``cp_slot_wrap_loaded``
     - ``harness-random``
     - hit
   * - void launched for a grant without a launchable cell
     - ``cp_void_sent``
     - ``harness-random``
     - hit
   * - void discarded at the OM
     - ``cp_void_drop``
     - ``harness-random``
     - hit
   * - output disabled with cells queued for it
     - ``cp_out_disabled_loaded``
     - ``harness-output-disable``
     - hit
   * - threshold drop at an oversubscribed input
     - ``cp_thr_drop``
     - ``isolation``
     - hit
   * - buffer-full drop
     - ``cp_full_drop``
     - ``harness-full-drop``
     - hit
   * - APB error response
     - ``cp_pslverr``
     - ``harness-regs``
     - hit
   * - interrupt raised
     - ``cp_irq``
     - ``harness-rx-errors``
     - hit
   * - statistics counter read
     - ``cp_stat_read``
     - ``harness-regs``
     - hit
   * - single-bit error corrected
     - ``cp_ecc_corr``
     - none
     - missed, listed
   * - uncorrectable error detected
     - ``cp_ecc_uncorr``
     - none
     - missed, listed
   * - cell dropped for a header error
     - ``cp_hdr_drop``
     - none
     - missed, listed
   * - dequeued cell disagrees with its queue
     - ``cp_q_mismatch``
     - none
     - missed, listed
   * - plane message discarded
     - ``cp_plane_err``
     - none
     - missed, listed
   * - fatal error logged
     - ``cp_fatal``
     - none
     - missed, listed
   * - sequence gap at the egress
     - ``cp_seq_gap``
     - none
     - missed, listed
   * - repeated sequence number dropped at the egress
     - ``cp_seq_repeat``
     - none
     - missed, listed
   * - cell delivered with the error mark
     - ``cp_err_marked``
     - none
     - missed, listed

The RTL carries cover properties of its own, which the report counts as
points outside the plan and does not check. The calendar of the ingress
scheduler has two, ``c_ins_forward`` and ``c_ins_forward_shared`` at the
end of ``msf_isched_cal``. They mark a release read of the calendar row that
a new hold writes in the same cycle, alone and with an earlier hold in the
row, which only the 16-port build (k = 4) can reach. ``make
unit-ingress_sched16`` drives both
with a directed case and checks in every slot, against its own model,
whether the row was forwarded (Ingress scheduler, section Verification,
gives the case and its counts).

The same run takes every other case of the ingress scheduler unit test at
k = 4 too: random traffic across the slot-counter wrap, credit word faults
with refused grants and parks, the request lag bounds, reset under traffic,
idle credits and credit-hold returns. Its plane faults case must also see a
park refused in word 1 of a slot whose enqueue takes the idle credit, a
meeting that the run at k = 8 does not produce with seed 1.

Coverage
--------

``make coverage`` builds every unit testbench and the 16-port harness with
Verilator line, branch and user coverage (``--coverage-line
--coverage-user``), runs the unit tests and the harness tests of ``make
test`` on those builds, and reports from the merged database. ``make ci``
builds every testbench the same way and runs its tests on those builds, so
CI builds each testbench once with coverage. The mutants build their own
copies without coverage (see `CI run time`_). The coverage builds are kept apart from
the plain ones (``build/unit_<name>_cov`` and ``build/verif/obj16_cov``), and
every run writes its database to ``build/coverage/dat/<run>.dat``.

``dv/coverage/report.py`` merges the databases with ``verilator_coverage``
and reads the lcov files that it writes. A point is counted once per source
location, and it is hit when any instance of any parameterization hits it.
Lines are the source lines of the executed blocks, and branches are the two
arms of every ``if`` and conditional operator. The report,
``build/coverage/report.txt``, gives the line and branch figures of every
file under ``rtl/`` and their totals, the files that have no points, the
exclusions, and every cover point with its hits and the runs that hit it.

The target fails when the lines or the branches of ``rtl/`` are below 90%,
when a run left no database, or when a cover point is missed without being
listed in ``dv/coverage/missed.tsv``. It writes
``build/results/coverage/line``, ``branch`` and ``points``.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage/exclusions.tsv``, one line each with
the file, a pattern of the source lines and the reason. The coverage builds
turn coverage off on those lines through a Verilator configuration file made
from that list (``build/coverage/exclusions.vlt``), and the report repeats
every excluded line. No other source line is excluded.

.. list-table::
   :header-rows: 1

   * - Lines
     - Reason
   * - ``msf_secded_enc`` and ``msf_secded_dec``, the check-bit selection
       ``Pos[i] ? ... : 1'b0``
     - The selection is a constant per generated bit, so one arm of every
       instance is unreachable by construction. Its 560,000 points doubled
       the C++ of the 16-port model and more than tripled its verilation
       time.
   * - ``msf_clos_core``, the functions that build the schedule tables
     - They only set localparams, so they run at elaboration and never in
       simulation.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
     - Measured by
   * - lines of ``rtl/``
     - at least 90%
     - 97.7%
     - ``make coverage``
   * - branches of ``rtl/``
     - at least 90%
     - 96.5%
     - ``make coverage``
   * - cover points
     - every point hit or listed
     - 36 of 46 rows hit, 10 missed and listed
     - ``make coverage``

Line coverage counts the lines of a block once the block runs, so it is the
weaker of the two figures.

Measurements
------------

The measurement targets run outside ``make test``. Each prints a ``RESULT``
line with the fabric's figure, the reference model's figure on the same
traffic and the requirement's target, marked ``met`` or ``MISS``. A miss
fails the target.

.. list-table::
   :header-rows: 1

   * - Target
     - Method
     - Requirement
   * - ``make throughput``
     - every pattern at 0.98 on every port, once with classes 0 to 3 and
       once with every cell in class 0, a warm-up of 60,000 slots for
       bursts of 10 and 30 and 2,000 for the others, then 20,000 measured
       slots; delivered / offered counts the cells delivered and the cells
       offered in the measured window; drops are cells offered in the window
       and never delivered; voids from ``VOID_SENT``; the run fails unless
       the reference model's backlog meets the warm-up criterion below
     - within 1% of offered, no drops, in both class mixes
   * - ``make latency``
     - 64 single cells between random ports, 100 slots apart, first beat in
       to first beat out, after 300 slots with idle credits parked, and again
       after 1,200 quiet slots (longer than ``IDLE_RET_TIME``)
     - at most 80 cycles
   * - ``make isolation``
     - ports 0 and 1 of every IM (16 inputs in the 64-port fabric) at full
       rate to the last output, the other inputs at uniform 0.6 to every
       other output; the background alone and then with the hot inputs,
       1,000 warm-up and 8,000 measured slots each; mean delay of the
       background cells
     - background loses nothing, mean delay within 10%

Each pattern gives two runs. The run with classes 0 to 3 carries the
pattern's name (``hotspot``), and the run in one class adds ``_1class``
(``hotspot_1class``). Both use the same warm-up, and the reference model
sees the same cells as the fabric in both. A run writes its log to
``build/verif/throughput_<run>.log`` and its verdict to
``build/results/throughput/<run>``, with ``-64`` after the name at 64 ports.
The requirement's target holds for both runs of every pattern of the
requirements. You can run a subset with ``THROUGHPUT_RUNS``, for example
``make throughput THROUGHPUT_RUNS="hotspot_1class unbalanced_1class"``, or
one run with ``make throughput-hotspot_1class HARNESS_PORTS=16``.

You can shorten a throughput run with ``THROUGHPUT_SLOTS=n`` and set one
warm-up for every pattern with ``THROUGHPUT_WARM=n``, which adds ``_warmN``
to the log names. ``make throughput-long`` runs bursts of 10 for
``THROUGHPUT_LONG_SLOTS`` (200,000) measured slots after the warm-up and
prints the backlog of the fabric and of the reference model every 2,000
slots. The fabric's backlog counts cells accepted at its ports and not yet
delivered, so a dropped cell stays in it until the end of the run. Results
are kept in ``build/verif/throughput.txt`` (``throughput-64.txt`` at 64
ports).

Warm-up of the throughput runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every throughput run checks that its warm-up has ended, by the criterion
of the performance model chapter, section Warm-up of the throughput runs:
the reference model's total backlog must be stationary over the measured
window to 0.1% of the cells offered in it. The harness prints both half
means, the change and the verdict on a ``warm-up criterion`` line and at
the end of the ``RESULT`` line, and a run that does not meet the criterion
fails with ``warm-up criterion not met``. ``make perf-warmup`` runs the
harness traffic through the reference model alone and chose the warm-ups
of ``make throughput``, 60,000 slots for the bursts and 2,000 for the other
patterns (same chapter, section Choosing the warm-up).

The long runs show whether a port backlog stays bounded. ``make
throughput-long MEASURE_PORTS=16`` (bursts of 10, 60,000 warm-up slots,
200,000 measured slots) fails on its drops (:doc:`known_issues`). Over the
window the fabric held 7,441 to 9,873 cells in its ports (mean 8,536,
largest port 943) and the reference 4,768 to 7,477 (mean 5,969, largest
port 776). Both moved together with a steady gap of about 2,500 cells, so
the 16-port backlog is bounded. At 64 ports the longest run is the
80,000-slot window of a throughput run, in which the fabric's backlog rose
from 30,089 to 41,744 cells and the reference's from 20,008 to 26,583. The
gap still widened slowly, so boundedness at 64 ports is not shown.

Results
~~~~~~~

The figures of the table were measured on the present RTL, with the
held-back sources of the credit scheduler, on seed 1, with ``CTRL.ENABLE``
written 2,000 cycles after reset and taking effect when
``STATUS.INIT_DONE`` sets, and with ``CREDIT_SHARE`` at its reset value.
The 64-port figures come from the targets as written
(``MEASURE_PORTS=64``), with each throughput run started by its own target
(``make throughput-burst30 HARNESS_PORTS=64``), and the 16-port figures
from the same targets with ``MEASURE_PORTS=16``. The 16-port patterns are
scaled as described in Traffic patterns (hot spot to (src + 8) mod 16, permutation over 4 x 4
modules).
The model columns give the reference model on the same traffic. The
transpose and the permutation are not figures of the requirements. The
``RESULT`` line still compares them with 0.99 and no drops and marks them
"not a requirement figure".

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Fabric, 64 ports
     - Model, 64 ports
     - Fabric, 16 ports
     - Model, 16 ports
     - Measured by
   * - uniform, delivered / offered
     - 0.99, no drops
     - 1.0002, no drops (met)
     - 0.9998
     - 1.0001, no drops (met)
     - 1.0001
     - ``make throughput``
   * - ON-OFF burst 10
     - 0.99, no drops
     - 0.9986, no drops (met)
     - 0.9985
     - 1.0018, no drops (met)
     - 1.0014
     - ``make throughput``
   * - ON-OFF burst 30
     - 0.99, no drops
     - 0.9865, 17,421 drops (MISS)
     - 0.9929, 9,876 drops
     - 0.9825, 5,667 drops (MISS)
     - 0.9867, 4,086 drops
     - ``make throughput``
   * - unbalanced 0.6
     - 0.99, no drops
     - 1.0004, no drops (met)
     - 1.0000
     - 1.0002, no drops (met)
     - 1.0001
     - ``make throughput``
   * - hot spot
     - 0.99, no drops
     - 1.0005, no drops (met)
     - 1.0000
     - 0.9994, no drops (met)
     - 0.9997
     - ``make throughput``
   * - flows into one OM
     - 0.99, no drops
     - 1.0001, no drops (met)
     - 1.0000
     - 1.0000, no drops (met)
     - 0.9998
     - ``make throughput``
   * - permutation of finding D1
     - none, not a requirement figure
     - 0.9104, 97,427 drops
     - 1.0000
     - 1.0002, no drops
     - 1.0000
     - ``make throughput``
   * - transpose
     - none, not a requirement figure
     - 0.7712, 269,050 drops
     - 1.0000
     - 0.9479, 12,280 drops
     - 1.0000
     - ``make throughput``
   * - zero-load latency, idle credits
     - at most 80 cycles
     - 48 to 62, mean 55.0 (met)
     - 2
     - 47 to 54, mean 51.5 (met)
     - 2
     - ``make latency``
   * - zero-load latency after 1,200 quiet slots
     - at most 80 cycles
     - 48 to 62, mean 55.6 (met)
     - 2
     - 48 to 54, mean 51.1 (met)
     - 2
     - ``make latency``
   * - isolation, background mean delay
     - within 10%, no background loss
     - 66.27 to 66.38 cycles, ratio 1.002, no loss (met)
     - 2.82 to 2.82 cycles
     - 69.16 to 69.26 cycles, ratio 1.001, no loss (met)
     - 2.40 to 2.40 cycles
     - ``make isolation``

``make harness-all-pairs-64`` passes: two cells of each of
the 16,384 (source, output, class) flows of the 64-port fabric arrive in
order, exactly once, at their own ports (13,066 cycles in 54 s).

Every run reconciles every accepted cell with the drop counters, and the
voids sent equal the voids discarded. The delivered / offered figures count
deliveries and offers inside the same window, so a backlog that grows during
the window lowers them even for the reference model, as the bursty patterns
show.

ON-OFF bursts of 30 miss the target at both sizes, and the reference model
drops cells on them too. :doc:`known_issues` gives the reason.

On seeds 2 to 4 the 16-port bursts of 10 give 0.9993 with 11 drops
(MISS) against the model's 0.9985 without drops, 0.9977 with 42 drops
(MISS) against the model's 0.9978 with 1 drop, and 1.0030 without drops
(``make throughput-burst10 MEASURE_PORTS=16 HARNESS_SEED=N``). In one
class they give 0.9988 with 62 drops and 0.9971 with 182 drops (MISS),
against the model's 0.9985 without drops and 0.9978 with 109 drops, and
1.0027 without drops (``make throughput-burst10_1class MEASURE_PORTS=16
HARNESS_SEED=N``). The runs on seeds 3 and 4 also fail the warm-up
criterion, because the model's backlog changes by 0.0014 and 0.0022 of
the offered cells over the window (0.0012 and 0.0022 in one class). With windows of 16 slots for the take
reports instead of 8 (design review row H31), seed 2 gave 0.9993 without
drops in four classes, in a run outside make.

Patterns in one class
~~~~~~~~~~~~~~~~~~~~~

The runs with every cell in class 0 were measured on the present RTL, with
the held-back sources of the credit scheduler, on seed 1 with the reset
values, by the runs of ``make throughput`` (``make
throughput-burst30_1class HARNESS_PORTS=64``) and by ``make throughput
MEASURE_PORTS=16``.
Drops are cells offered in the window and never delivered.

.. list-table::
   :header-rows: 1

   * - Run
     - Target
     - Fabric, 64 ports
     - Model, 64 ports
     - Fabric, 16 ports
     - Model, 16 ports
   * - ``uniform_1class``
     - 0.99, no drops
     - 1.0002, no drops (met)
     - 0.9998
     - 1.0001, no drops (met)
     - 1.0001
   * - ``burst10_1class``
     - 0.99, no drops
     - 0.9991, no drops (met)
     - 0.9985
     - 1.0013, no drops (met)
     - 1.0014
   * - ``burst30_1class``
     - 0.99, no drops
     - 0.9892, 13,884 drops (MISS)
     - 0.9939, 8,281 drops
     - 0.9809, 5,867 drops (MISS)
     - 0.9850, 4,706 drops
   * - ``unbalanced_1class``
     - 0.99, no drops
     - 1.0003, no drops (met)
     - 1.0000
     - 1.0002, no drops (met)
     - 1.0001
   * - ``hotspot_1class``
     - 0.99, no drops
     - 1.0006, no drops (met)
     - 1.0000
     - 0.9992, no drops (met)
     - 0.9997
   * - ``om_flows_1class``
     - 0.99, no drops
     - 1.0000, no drops (met)
     - 1.0000
     - 1.0000, no drops (met)
     - 0.9998
   * - ``permutation_1class``
     - none, not a requirement figure
     - 0.8758, 145,190 drops
     - 1.0000
     - 0.8291, 51,503 drops
     - 1.0000
   * - ``transpose_1class``
     - none, not a requirement figure
     - 0.4704, 663,838 drops
     - 1.0000
     - 0.6009, 125,129 drops
     - 1.0000

Bursts of 10 in one class drop cells on seeds 2 and 3 at 16 ports (see
above). The hot spot in one class meets the target at
both sizes. Bursts of 30 in one class miss it at both sizes, as in four
classes, and the reference
model drops cells on them too. In one class each port of a permutation
has a single flow, and both permutations lose cells at both sizes
(:doc:`perf_model`, section "Permutations in one class").

Egress backpressure
-------------------

The egress backpressure runs check the figures of the Output module chapter,
section Throughput under egress backpressure. Every run drives uniform
Bernoulli traffic with destinations and classes drawn uniformly, with no
receiver errors, and keeps the scoreboard on, so every cell is checked for
order within its flow and for delivery exactly once, and the statistics are
reconciled at the end. ``tready`` of each egress port is drawn per cycle
from a generator of its own, seeded from the test seed, so the traffic does
not change with the ready fraction. The testbench counts the cycles in
which it drove ``tready`` high on each port. The egress rate of an output
over a window is that count divided by two, in cells per slot, because a
cell is two beats.

Offered cells are counted by the cycle of their first beat in and delivered
cells by the cycle of their first beat out, both in the measured window. A
congestion drop is a cell that was accepted and never delivered, which the
reconciliation matches with the ``THR_DROP`` and ``FULL_DROP`` counters of
its input. The reference model takes one cell per output for every two
``tready`` cycles of the port, and its figures are printed beside the
fabric's for comparison only.

.. list-table:: Egress backpressure runs
   :header-rows: 1

   * - Target
     - Stimulus
     - Pass criteria
   * - ``harness-egress-rRRR-lLLL``
     - every egress port ready on RRR/100 of cycles and uniform load
       LLL/100 on every input, for RRR in 090, 097, 099 and 100 and LLL in
       080, 090 and 095; 2,000 warm-up slots, then 20,000 measured slots
     - with L at most r - 0.02, no congestion drop in the whole run, and
       delivered within 1% of offered at every output and over all outputs.
       With L above r, every output delivers within 1% of its egress rate.
       Between the two (``harness-egress-r090-l090``) the specification gives
       no figure, and the run checks the scoreboard and the statistics only
   * - ``harness-egress-isolation``
     - uniform load 0.95, first with every port always ready, then with
       every fourth output (0, 4, 8 and so on) ready on 0.90 of cycles and
       the others always ready; the same traffic in both phases, 2,000
       warm-up and 20,000 measured slots each
     - first phase as ``harness-egress-r100-l095``. In the second, every
       always-ready output delivers within 1% of offered and within 1% of
       its own delivered count in the first phase, none of its cells is
       dropped, the same holds over all always-ready outputs together, and
       every slow output delivers within 1% of its egress rate
   * - ``harness-egress-hold``
     - output 5 offered 1.0 cells per slot, 1/P from every input, and every
       other output 0.9 (input load 0.906 at 16 ports and 0.902 at 64);
       2,000 slots, then egress 5 held not ready for 1,000 slots and
       released, 3,000 slots more, then the traffic stops and the run goes
       on until every cell for output 5 has left
     - no congestion drop, nothing lost or out of order. From 400 slots
       after the release on, every window of 200 slots (each start slot,
       while cells for output 5 wait in every slot of the window) delivers
       at least 99% of the egress rate of the window. The other outputs
       together deliver within 1% of offered in every window of 1,000
       slots from 1,000 slots before the hold to the end of the traffic,
       and each of them within 1% of the reference model's deliveries on
       the same arrivals from the start of the hold to the end of the
       traffic (4,000 slots). The model is the yardstick for a single
       output because its queue at load 0.9 moves by more than 1% of its
       cells over a few thousand slots
   * - ``harness-egress-hold-base``
     - the traffic of ``harness-egress-hold`` with egress 5 never held
       (``+hold=0``) and 4,000 slots after the warm-up, so that the windows
       from 1,400 slots on are those that the hold run checks from 400
       slots after its release
     - as ``harness-egress-hold``, except that the windows of output 5 are
       reported and not judged
   * - ``harness-egress-hold-base-l098``
     - as ``harness-egress-hold-base`` with output 5 offered 0.98 cells per
       slot (``+hot=0.98``)
     - as ``harness-egress-hold-base``
   * - ``harness-egress-hold-surge``
     - as ``harness-egress-hold``, but egress 5 stays ready and output 5 is
       offered 2.0 cells per slot over the 1,000 slots of the hold
       (``+stall=0 +surge=2.0``), which leaves about the backlog of the hold
       without a stall
     - as ``harness-egress-hold``

The hold run also reports the first slot after the release from which every
window of the held output meets the 99% bound. A window counts as one in
which cells wait when the testbench sees at least one accepted and
undelivered cell for the output at the start of every slot of the window.
Cells on their way through the fabric count, so an output that is not
backlogged also has cells waiting in nearly every slot. The windows are
therefore judged only when output 5 is offered 1.0 cells per slot and a
hold or a surge has left it a backlog. Otherwise its queue empties now and
then in the reference model too, and the windows are only reported.

Every run of the test also reports, for the windows that lie between the
settle slot and the end of the traffic, the cells per slot delivered,
offered and delivered by the model, the windows below 99% in the fabric, in
the model and in the fabric alone, and the fewest cells in a window. It
counts the slots without a delivery while cells wait in every block of 200
slots from the release, and ``+gaps=1`` lists each of them. ``+stall=N``
holds the port only in the last N slots of the hold, so that with
``+surge`` a short stall can follow the backlog.

You run the whole set with ``make harness-egress-sweep``, which starts
``EGRESS_JOBS`` runs at a time (2 unless set) and prints a table of the
``RESULT`` lines. Each run records ``harness/<name>`` in ``build/results``,
and ``harness/<name>-64`` at 64 ports, where you run the sweep with
``make harness-egress-sweep HARNESS_PORTS=64``. The sweep records
``harness/egress-sweep`` as well, which passes only when every run passes.
Its summary is kept in ``build/verif/egress-sweep.txt``
(``egress-sweep-64.txt`` at 64 ports). ``make test`` runs five of the runs
at 16 ports: ``harness-egress-r097-l090`` (a load at which outputs fall
behind without credit pacing), ``harness-egress-r097-l095`` (the highest
load that must run without a drop), ``harness-egress-r090-l095``
(overloaded outputs), ``harness-egress-isolation`` and
``harness-egress-hold``. Together they simulate 274,000 cycles.

Results
~~~~~~~

The figures come from ``make harness-egress-sweep`` on seed 1, at 16 ports
and at 64 ports (``HARNESS_PORTS=64``). Delivered / offered and delivered /
egress rate are over all outputs, with the worst single output in
parentheses where the run checks each output against that figure. Drops
are congestion drops over the whole run, and the model column gives the
reference model's delivered / offered on the same traffic. The figures
were measured on the present RTL. Every run of the sweep passes at 16
ports.

.. list-table:: Egress-rate runs, 16-port fabric (``make harness-egress-sweep``)
   :header-rows: 1

   * - Target
     - Delivered / offered
     - Delivered / egress rate
     - Drops
     - Model
     - Result
   * - ``harness-egress-r090-l080``
     - 0.9999 (0.9985)
     - 0.8895
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r097-l080``
     - 1.0000 (0.9985)
     - 0.8256
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r097-l090``
     - 0.9999 (0.9978)
     - 0.9269
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r097-l095``
     - 1.0000 (0.9968)
     - 0.9786
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r099-l080``
     - 1.0000 (0.9984)
     - 0.8089
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r099-l090``
     - 0.9999 (0.9984)
     - 0.9081
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r099-l095``
     - 1.0000 (0.9983)
     - 0.9588
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r100-l080``
     - 1.0000 (0.9985)
     - 0.8010
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r100-l090``
     - 0.9999 (0.9985)
     - 0.8993
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r100-l095``
     - 1.0000 (0.9984)
     - 0.9495
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r090-l095``
     - 0.9478
     - 0.9994 (0.9967)
     - 2,143
     - 0.9483
     - pass
   * - ``harness-egress-r090-l090``
     - 0.9965
     - 0.9953
     - 0
     - 0.9965
     - no figure; scoreboard and statistics pass

.. list-table:: Isolation and hold runs, 16-port fabric (``make harness-egress-sweep``)
   :header-rows: 1

   * - Target
     - Figure
     - Value
   * - ``harness-egress-isolation``
     - always-ready outputs, delivered / offered, cells lost
     - 0.9999, 0
   * -
     - always-ready outputs against the run with every port ready (worst
       output)
     - 0.9999 (0.9996)
   * -
     - slow outputs, delivered / egress rate, worst output
     - 0.9971
   * -
     - run with every port ready, delivered / offered, drops
     - 1.0000, 0
   * - ``harness-egress-hold``
     - cells for output 5 waiting at the release
     - 1,115
   * -
     - first slot after the release from which every window meets 99%
     - 78 (bound 400)
   * -
     - worst window from slot 400 on (3,540 windows)
     - 1.0000 (fewest 200 cells of 200 between slots 400 and 3,000)
   * -
     - other outputs, worst of 5 windows of 1,000 slots
     - 1.0030
   * -
     - other outputs against the model over 4,000 slots, worst output
     - 0.9980
   * -
     - cells lost or out of order, congestion drops
     - 0, 0

The 16-port hold run also passes on seeds 2 to 10 (``make
harness-egress-hold HARNESS_SEED=n``). The held output is back at its rate
from slot 75 to 87 after the release, and every window of 200 slots from
slot 400 on delivers 200 cells, as the model does.

At 64 ports two runs at load 0.95 miss the 1% bound at single outputs,
without drops (:doc:`known_issues`). In ``harness-egress-r097-l095-64``
three outputs lie outside it, because the window counts a backlog that
drains inside it, and in ``harness-egress-r099-l095-64`` it is output 19.
The 64-port hold run passes.

.. list-table:: Egress-rate runs, 64-port fabric (``make harness-egress-sweep HARNESS_PORTS=64``)
   :header-rows: 1

   * - Target
     - Delivered / offered
     - Delivered / egress rate
     - Drops
     - Model
     - Result
   * - ``harness-egress-r090-l080-64``
     - 1.0001 (1.0025)
     - 0.8892
     - 0
     - 1.0001
     - pass
   * - ``harness-egress-r097-l080-64``
     - 1.0000 (0.9987)
     - 0.8251
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r097-l090-64``
     - 1.0003 (1.0083)
     - 0.9279
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r097-l095-64``
     - 1.0006 (miss)
     - 0.9800
     - 0
     - 0.9996
     - fail, three outputs outside 1%, the first output 1 with 19,246 cells delivered against 19,048 offered
   * - ``harness-egress-r099-l080-64``
     - 1.0000 (0.9988)
     - 0.8084
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r099-l090-64``
     - 1.0000 (0.9986)
     - 0.9089
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r099-l095-64``
     - 0.9999 (miss)
     - 0.9595
     - 0
     - 0.9999
     - fail, output 19 delivers 19,278 cells against 19,080 offered
   * - ``harness-egress-r100-l080-64``
     - 1.0000 (0.9988)
     - 0.8004
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r100-l090-64``
     - 1.0000 (0.9987)
     - 0.8999
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r100-l095-64``
     - 1.0000 (1.0031)
     - 0.9502
     - 0
     - 1.0000
     - pass
   * - ``harness-egress-r090-l095-64``
     - 0.9472
     - 0.9997 (0.9961)
     - 13,761
     - 0.9474
     - pass
   * - ``harness-egress-r090-l090-64``
     - 0.9966
     - 0.9963
     - 0
     - 0.9959
     - no figure; scoreboard and statistics pass

.. list-table:: Isolation and hold runs, 64-port fabric (``make harness-egress-sweep HARNESS_PORTS=64``)
   :header-rows: 1

   * - Target
     - Figure
     - Value
   * - ``harness-egress-isolation-64``
     - always-ready outputs, delivered / offered, cells lost
     - 1.0001, 0
   * -
     - always-ready outputs against the run with every port ready (worst
       output)
     - 1.0000 (1.0003)
   * -
     - slow outputs, delivered / egress rate, worst output
     - 0.9970
   * -
     - run with every port ready, delivered / offered, drops
     - 1.0000, 0
   * - ``harness-egress-hold-64``
     - cells for output 5 waiting at the release
     - 1,069
   * -
     - first slot after the release from which every window meets 99%
     - 179 (bound 400)
   * -
     - worst window from slot 400 on (3,545 windows)
     - 1.0000 (fewest 200 cells of 200 between slots 400 and 3,000)
   * -
     - other outputs, worst of 5 windows of 1,000 slots
     - 0.9988
   * -
     - other outputs against the model over 4,000 slots, worst output
     - 1.0050
   * -
     - cells lost or out of order, congestion drops
     - 0, 0

Reference runs of the hold
^^^^^^^^^^^^^^^^^^^^^^^^^^

The reference runs separate the stall from the backlog that it leaves.
``harness-egress-hold-surge`` builds about the same backlog without a stall,
and ``harness-egress-hold-base`` and ``harness-egress-hold-base-l098`` run
the traffic without either, so that the held output's queue empties now and
then, in the reference model as well. With ``+stall=N`` the surge is
followed by a stall of N slots, and ``+gaps=1`` lists every slot without a
delivery while cells wait. Their figures are not given here, because they
were measured on the RTL before the source share and the rejoin lead.

Harness tests at 64 ports
-------------------------

``make test`` runs the directed harness tests on the 16-port fabric. You run
them on the 64-port fabric with ``make harness-64``, outside CI because of
their run time. It builds the 64-port model, runs the tests
``HARNESS_64_JOBS`` at a time (one by default), longest first, and prints a
summary. Each test also has a target of its own, ``make
harness-<name>-64``, which writes ``build/verif/<name>-64.log`` and the
result ``build/results/harness/<name>-64`` (pass, fail or known-fail). The
log ends with the elapsed time, the user and system CPU time and the peak
memory of the run from ``/usr/bin/time``. A test listed in
``HARNESS_64_KNOWN`` fails at 64 ports on a known issue. Its failure is
recorded as known-fail and does not fail ``make harness-64``. A model that
does not build, or a run that leaves no verdict, is recorded as fail.
``harness-model`` does not depend on the fabric, and ``make
harness-all-pairs-64`` (above) runs the all-pairs test.

Every test takes its ports, modules and VOQ count from the fabric it runs
on, and so does every bound computed from them, so most tests run unchanged.
The stimulus is scaled by one rule. A test that states the load offered to
an output, or relies on that load being admissible, offers each output the
same load at 64 ports, and a plusarg scales the per-input rate. The other
tests keep their per-input stimulus, so the OM they aim at is loaded harder
at 64 ports than at 16. The table gives what changes at 64 ports.

.. list-table:: Stimulus and bounds at 64 ports
   :header-rows: 1

   * - Target
     - Plusargs
     - At 64 ports
   * - ``harness-vomq-race-64``
     - ``+load=0.1``
     - Each output of OM 1 is offered 0.4 + 64 x 0.1 / 8 = 1.2 in a burst
       and 0.88 on average, as at 16 ports.
   * - ``harness-output-disable-64``
     - ``+extra=0.0125``
     - Output 9 is offered 0.6 + 64 x 0.0125 = 1.4, as at 16 ports.
   * - ``harness-resync-race-64``
     - ``+extra=0.025``
     - Each output of OM 3 is offered 0.75 + 64 x 0.025 / 8 = 0.95, as at
       16 ports (0.75 + 16 x 0.05 / 4).
   * - ``harness-return-wrap-64``
     - ``+other=0.006``
     - The flows run from inputs 8 to 11 to outputs 32, 34, 36 and 38. The
       60 other inputs offer 0.36 of class 1 to each of those outputs, as
       the 12 other inputs at 0.03 do at 16 ports. The counts below the
       12-bit wrap are unchanged.
   * - ``harness-vomq-full-64``
     - ``+cells=100``
     - Every input spreads 100 cells over its 32 flows to OM 1, which gives
       800 cells per output as at 16 ports. The 64 inputs offer OM 1 eight
       times its rate (four times at 16 ports).
   * - ``harness-slot-wrap-64``
     - none
     - Every input at 0.5 offers each output of OM 2 4.0 cells per slot (2.0
       at 16 ports), as described below.
   * - ``harness-lone-flow-64``
     - none
     - The 63 other ports at 0.5 offer OM 1 3.9 times its rate (1.9 at 16
       ports). The gap bounds are 870 cycles in class 0 and 902 in class 2,
       from 48 + k - 1 = 55 and 48 + 3 k - 1 = 71 decisions at k = 8.
   * - ``harness-hold-return-64``
     - none
     - Output 40 is held, the stream runs from input 8 to OM 0 and the probe
       from input 63. With NV = 256 the return period is 512 + 2 x 256 + 256
       + 64 = 1,344 slots and the probe bound 5,776 cycles. The plane loop
       of the RTL is at most 54 slots at k = 8 (revised plane chapter,
       section "Loop bound"), inside the 64 slots that the period allows.
   * - ``harness-hold-return-held-64``
     - none
     - The starved ports are inputs 8 to 11, output 40 is held and the
       probe comes from input 63. With NV = 256 the return period is 1,024
       + 2 x 256 + 256 + 64 = 1,856 slots and the probe bound 4,112 cycles.
       The streams last 4,000 slots, as at 16 ports.
   * - ``harness-hold-return-wrap-64``
     - none
     - The stream lasts 24,000 slots. The period is 1 + 512 + 64 = 577 slots
       and the probe bound 2,708 cycles, as described below.
   * - ``harness-starvation-64``
     - none
     - Inputs 9 to 21 (odd) offer output 40 0.84, as at 16 ports.
   * - ``harness-rx-errors-64``
     - none
     - The bad destinations are 64 to 255, and outputs 62 and 63 are
       disabled.
   * - ``harness-regs-64``
     - none
     - ``BUILD`` reads 0x00080808, and the port enables have 64 bits.
   * - ``harness-quiet-resume-64``
     - none
     - There are 64 flows, input s to output (5 s + 3) mod 64, so no two
       share an input or an output. The slot counter has 10 bits at both
       sizes, so the pauses of 600 and 900 slots stay in the range where a
       stale hold would alias.
   * - ``harness-starved-overload2-64``
     - none
     - The two overloaded inputs offer 0.6 each, as at 16 ports, and the 62
       others offer 0.9 / 62 = 0.0145 each, so d is offered 1.2 and then
       0.9 cells per slot, as at 16 ports.
   * - ``harness-starved-overload4-64``
     - none
     - The four overloaded inputs offer 0.3 each and the 60 others 0.015
       each, which gives d the loads of the 16-port test.

The other targets (``harness-enable-after-reset-64``,
``harness-backpressure-64``, ``harness-reset-64``,
``harness-credit-cap32-64``, ``harness-cap-change-64``,
``harness-idle-class-64``, ``harness-egress-stall-64``,
``harness-random-64`` and ``harness-full-drop-64``) offer uniform loads or
single flows that mean the same at both sizes. ``harness-full-drop-64``
stalls outputs 1, 34 and 61. The lone-cell limit of 80 cycles and the cap-1 gap of 24
cycles come from the zero-load latency target and from pipeline offsets that
do not depend on the port count, so they stay as they are.

At 64 ports every port of ``harness-slot-wrap-64`` has 32 flows for OM 2,
and the ports keep launching until holds of 1 + k q slots bring their total
rate down to the n = 8 cells per slot that the VOMQs of OM 2 serve. That is
64 x 32 / (1 + 8 q) = 8, or q near 32, the VOMQ depth, so at 64 ports the
test also runs the VOMQs of one OM up to their limit.

In ``harness-hold-return-wrap-64`` the sweep sees the class-3 VOQ every 256
slots, so with ``CREDIT_HOLD_TIME`` 1 it returns the credits at the second
visit after the first credit, about every 512 slots. The output, which has
only the probe flow besides, reaches its cap of 128 well inside that time,
so each return takes back about 128 credits, and the 24,000-slot stream
gives about 46 returns and some 5,900 returned credits of one (source,
output, class 3). This is an estimate from the sweep rule. The 64-port model
has no coverage build, so the returns are not counted.

In ``harness-vomq-full-64`` the credit caps of the eight outputs of OM 1
(1,024 cells) fill at most half of its 64 VOMQs of 32 places, so unlike at
16 ports the test cannot fill every VOMQ of the OM at once (slot allocator
specification, section "Wait bound").

Results at 64 ports
~~~~~~~~~~~~~~~~~~~

Each target below was run alone on seed 1. CPU is user plus system time,
and the elapsed time depends on the load of the machine. Every run but
``harness-regs-64`` ends with the statistics reconciliation, which reads
every counter over APB and takes 9,800 of its cycles.

.. list-table:: Directed harness tests at 64 ports, seed 1
   :header-rows: 1

   * - Target
     - Result
     - Cycles
     - Elapsed
     - CPU
     - Peak memory
   * - ``harness-hold-return-64``
     - pass
     - 35,426
     - 416 s
     - 385 s
     - 56 MB
   * - ``harness-hold-return-held-64``
     - pass
     - 30,900
     - 367 s
     - 366 s
     - 59 MB
   * - ``harness-hold-return-wrap-64``
     - pass
     - 71,430
     - 842 s
     - 742 s
     - 57 MB
   * - ``harness-quiet-resume-64``
     - pass
     - 23,979
     - 315 s
     - 275 s
     - 62 MB
   * - ``harness-vomq-full-64``
     - pass
     - 16,657
     - 193 s
     - 167 s
     - 56 MB
   * - ``harness-output-disable-64``
     - pass
     - 18,278
     - 215 s
     - 186 s
     - 62 MB
   * - ``harness-reset-64``
     - pass
     - 16,097
     - 167 s
     - 146 s
     - 57 MB
   * - ``harness-backpressure-64``
     - pass
     - 17,930
     - 191 s
     - 172 s
     - 59 MB
   * - ``harness-random-64``
     - pass
     - 16,446
     - 163 s
     - 155 s
     - 62 MB
   * - ``harness-regs-64``
     - pass
     - 2,338
     - 26 s
     - 23 s
     - 56 MB
   * - ``harness-enable-after-reset-64``
     - pass
     - 12,348
     - 118 s
     - 108 s
     - 56 MB
   * - ``harness-rx-errors-64``
     - pass
     - 12,112
     - 129 s
     - 117 s
     - 55 MB
   * - ``harness-credit-cap32-64``
     - pass
     - 15,274
     - 156 s
     - 147 s
     - 55 MB
   * - ``harness-idle-class-64``
     - pass
     - 18,898
     - 185 s
     - 177 s
     - 55 MB
   * - ``harness-cap-change-64``
     - pass
     - 16,754
     - 183 s
     - 181 s
     - 59 MB
   * - ``harness-egress-stall-64``
     - pass
     - 23,134
     - 254 s
     - 250 s
     - 84 MB
   * - ``harness-starvation-64``
     - pass
     - 19,504
     - 210 s
     - 208 s
     - 55 MB
   * - ``harness-vomq-race-64``
     - pass
     - 16,742
     - 174 s
     - 172 s
     - 57 MB
   * - ``harness-resync-race-64``
     - pass
     - 32,434
     - 341 s
     - 339 s
     - 83 MB
   * - ``harness-return-wrap-64``
     - pass
     - 28,260
     - 228 s
     - 226 s
     - 59 MB
   * - ``harness-slot-wrap-64``
     - pass
     - 36,606
     - 306 s
     - 303 s
     - 62 MB
   * - ``harness-lone-flow-64``
     - pass
     - 71,827
     - 1,195 s
     - 1,181 s
     - 120 MB
   * - ``harness-starved-overload2-64``
     - pass
     - 103,758
     - 990 s
     - 982 s
     - 67 MB
   * - ``harness-starved-overload4-64``
     - pass
     - 103,428
     - 999 s
     - 994 s
     - 74 MB
   * - ``harness-full-drop-64``
     - pass
     - 21,642
     - 206 s
     - 204 s
     - 56 MB

Every test of ``HARNESS_64_TESTS`` passed when last run, so
``HARNESS_64_KNOWN`` is empty. In every run the scoreboard found every accepted cell delivered
exactly once and in order or counted as a drop, and the reconciliation found
no plane error and as many voids discarded as sent. Only
``harness-lone-flow-64``, whose background offers OM 1 3.9 times its rate,
and ``harness-full-drop-64`` allow congestion drops. The first counts
393,104, against 392,440 in the reference model, and the second 72, as the
model does. Every other run counts none. The table below gives the figures
that the tests check beyond the scoreboard.

.. list-table:: Checked figures of the 64-port runs, seed 1
   :header-rows: 1

   * - Target
     - Figure
     - Measured
     - Bound
   * - ``harness-hold-return-64``
     - longest delay of the 62 probe cells
     - 1,500 cycles
     - at least 512, at most 5,776
   * - ``harness-hold-return-held-64``
     - first of the 37 probe cells, delivered after the class-3 cells were
       queued, and the longest probe delay
     - 2,654 and 2,374 cycles
     - at least 2,048, at most 4,112
   * - ``harness-hold-return-wrap-64``
     - longest delay of the 237 probe cells
     - 862 cycles
     - at most 2,708
   * - ``harness-hold-return-64``, ``harness-hold-return-wrap-64``,
       ``harness-resync-race-64``
     - slowest lone cell after the quiet period
     - 62 cycles in each
     - at most 80
   * - ``harness-hold-return-64``, ``harness-hold-return-wrap-64``,
       ``harness-resync-race-64``, ``harness-return-wrap-64``
     - shortest gap at one output in the cap-1 probe (768 cells)
     - 60 to 62 cycles
     - at least 24
   * - ``harness-quiet-resume-64``
     - slowest of the 128 resumed cells
     - 62 cycles (reference model 2)
     - at most 80
   * - ``harness-vomq-full-64``
     - time to deliver each round of 6,400 cells
     - 1,150 slots free, 1,270 slots with the stall
     - every cell delivered
   * - ``harness-output-disable-64``
     - cells of output 9 sent and delivered before, while and after it is
       disabled
     - 1,156 and 1,156, 1,119 and 0, 1,142 and 1,142
     - all, none, all
   * - ``harness-egress-stall-64``
     - output 10, delivered / offered after the stall
     - 1.0513
     - at least 0.99
   * - ``harness-starvation-64``
     - other inputs to output 40, delivered / offered
     - 1.0097
     - at least 0.99
   * - ``harness-idle-class-64``
     - class-0 stream, delivered / offered over the last third
     - 0.9995
     - at least 0.99
   * - ``harness-slot-wrap-64``
     - cells in the fabric across each wrap, and the longest delay of one
     - 1,437 to 7,922 cells, 2,000 to 3,054 cycles
     - at least one cell of 200 cycles or more
   * - ``harness-lone-flow-64``
     - longest gap of the lone flow in class 0 and class 2
     - 180 and 248 cycles (534 and 412 cells)
     - at most 870 and 902
   * - ``harness-lone-flow-64``
     - OM 1 cells per slot in the class-0 and class-2 windows
     - 7.950 and 7.978
     - at least 7.6 (0.95 of 8)
   * - ``harness-full-drop-64``
     - ``RX_CELL``, ``THR_DROP`` and ``FULL_DROP`` of input 5 with its
       buffer full
     - 1,024, 40 and 32
     - the reference model's 1,024, 40 and 32
   * - ``harness-starved-overload2-64``
     - the other inputs' cells served by d over the span and in the worst
       window, in the cases of inputs 22 and 53 to d 14, 5 and 8 to d 26,
       and 6 and 46 to d 13
     - 1.0000 and 1.0000 in each case, as in the reference model
     - at least 0.99 and 0.95
   * - ``harness-starved-overload4-64``
     - as above, in the cases of inputs 22, 51, 52 and 53 to d 14, 1, 5, 8
       and 38 to d 26, and 6, 17, 32 and 46 to d 13
     - 1.0000 and 1.0000 in each case, as in the reference model
     - at least 0.99 and 0.95

The hold returns are not counted at 64 ports, because that model has no
coverage build, so the 5,900 returned credits of
``harness-hold-return-wrap-64`` remain an estimate. ``harness-long`` and
other seeds have not been run at 64 ports. ``harness-lone-flow-64`` and the two overload tests were run on the
present RTL and pass with the figures above. The other targets were last
run on earlier RTL, and their figures other than those of
``harness-hold-return-held-64`` were measured before the Clos core looked
its selects up three cycles ahead. That change left the cells of three
16-port runs byte-identical at the ports (Clos core chapter, section
Verification). ``harness-hold-return-held-64`` took at most 62 cycles for
its lone cells, and its shortest cap-1 gap was 62 cycles.

``harness-starved-overload2-64`` and ``harness-starved-overload4-64`` ran
side by side rather than alone. Their overloaded inputs delivered 6 to 18 class-3 cells in the 8,500
slots from R, the other inputs' backlog at d stayed at 97 cells or fewer,
and no cell was dropped. The ``-share0`` forms have no 64-port target.

Lint and elaboration at 64 ports
--------------------------------

``make lint`` and ``make elab`` check the 16-port build in CI, and ``make
lint-64`` and ``make elab-64`` check the 64-port build on demand. Verilator
and Yosys both flatten a design they read whole, and the flat 64-port
design needs more than 14 GB in Verilator ``--lint-only``. The 64-port
checks therefore read each unit alone at ``CFG_64`` and then the top level
around the units. Builds gives their cost.

``make lint-64`` (``dv/lint/lint64.sh``) runs these steps. A Verilator step
fails on any warning, and the slang step on any error.

.. list-table:: Steps of ``make lint-64``
   :header-rows: 1

   * - Step
     - Design read
     - Checks
   * - Units
     - each unit in ``HARNESS_LIB_UNITS`` alone at ``CFG_64``
     - Verilator ``-Wall`` with ``dv/lint/waivers.vlt``
   * - Top level
     - ``msf_fabric_cell_64`` with every other module in full and the units
       replaced by their generated wrappers, which carry the exact port
       types of the unit at ``CFG_64``
     - Verilator ``-Wall`` with ``dv/lint/waivers.vlt``, except
       ``UNOPTFLAT``, because a wrapper ties every output to every input
   * - Whole design
     - ``msf_fabric_cell_64`` in one piece
     - slang

``make elab-64`` (``syn/elab.sh``) reads the design with the same
definitions and RAM macros as ``make elab`` and runs these steps.

.. list-table:: Steps of ``make elab-64``
   :header-rows: 1

   * - Step
     - Design read
     - Checks
   * - Units
     - each module that ``msf_fabric_cell`` instantiates with a parameter
       list (so a new unit is picked up), alone at ``CFG_64`` and flattened
     - no latch, ``check -assert`` (combinational loops, undriven and
       multiply driven nets), no net that slang tied to x
   * - Top level
     - ``msf_fabric_cell_64`` with a black-box stub of each unit's ports
     - no latch, no net that slang tied to x
   * - Loops across units
     - the top level flattened over the combinational skeleton of each unit,
       which is its logic from inputs and flop outputs to its outputs, with
       the flops removed and their outputs left free
     - ``check -assert`` (combinational loops through several units, and
       undriven and multiply driven nets at the unit ports)

The skeleton keeps the read ports of the RAM models with their address to
data path, so a loop through a RAM read is reported, never hidden. At
``CFG_64`` the unit step reads 12 units of up to 124,366 cells, and the
flattened skeleton has 249,502 cells.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` holds 30 one-line RTL faults, drawn
by ``dv/mutants/draw.py`` across the units, 15 in control logic and 15 in
data logic, each with the unit test that should catch it. ``make mutants``
applies each row to a copy of the tree, never to the product, and runs that
test once the unmutated unit test has passed. Rows M05, M07, M11, M17,
M23 and M29 left the table because their lines are gone, and M31 to M36
were drawn with ``draw.py --add``. A mutant is killed only when its test builds
and then fails, by a check, an assertion or the testbench's cycle watchdog.
A build error, a wall-clock time-out or a line that can no longer be found
fails the run. A survivor fails it too, unless ``dv/mutants/waivers.tsv``
lists it, either as equivalent, with the proofs that show it, or as waived,
with its reason. CI records a listed survivor as a known failure, and
``make mutants`` also fails if more than two are waived.

``make mutant-proofs`` runs outside CI. For every mutant listed as
equivalent, it applies the fault to a copy of ``rtl`` and runs each of its
proofs in ``dv/mutants/equiv`` under a 3 GB and 900 s cap, writing one
result file per proof in ``build/results/mutant-proof``. It fails if a
proof does not pass or an equivalent mutant has no proof. A proof is one of
three kinds.

* ``NAME.eqy``: eqy with its own partitioning, which runs out of memory or
  time above the proof size for these units.
* ``NAME.ys``: the Yosys equivalence passes (``equiv_make``,
  ``equiv_struct``, ``equiv_simple``, ``equiv_induct``) on the two
  flattened designs, with every net of the same name in both taken as a cut
  point. Only the cones that the fault touches then need a real proof, and
  ``equiv_status -assert`` must find every cut point proved.
* ``NAME.same``: both designs are elaborated alone and their netlists,
  with the folder name taken out of the source locations, must be
  identical. This fits a fault in a constant function, which elaboration
  evaluates.

Each kind of Yosys proof fails on a real fault in the same unit. An event
counted from the wrong field in ``msf_stats`` at ``CFG_16`` leaves 16 cut
points unproved, a wrong correction flag in ``msf_secded_dec`` leaves one,
and a shifted schedule table in ``msf_clos_core`` at ``CFG_64`` makes the
netlists differ.

.. list-table:: Surviving mutants
   :header-rows: 1

   * - Mutant
     - Kind
     - Reason and proofs
   * - M04 (``msf_clos_core``)
     - equivalent
     - The added loop pass writes a table index outside the declared
       table, which is discarded. The netlists are identical at
       ``CFG_16`` and ``CFG_64`` (``M04-cfg16``, ``M04-cfg64``).
   * - M13 (``msf_stats``)
     - equivalent
     - The added loop pass reads an OM event row that does not exist and
       writes increments for which no counter exists. Proved with the
       counter RAM cut out at ``CFG_PROOF`` (``M13``, eqy), ``CFG_16`` and
       ``CFG_64`` (``M13-cfg16``, ``M13-cfg64``).
   * - M15 (``msf_secded_dec``)
     - equivalent
     - The added generate pass assigns a syndrome bit outside the declared
       vector. Proved at a data width of 64 (``M15``, eqy) and for every
       width from 1 to 128 (``M15-widths``), which holds every decoder of
       the product (64 bits at most, by the width parameters of the
       modules that instantiate it).
   * - M21 (``msf_regs``)
     - waived
     - The added loop passes read bits outside a vector. A simulator reads
       them as zero or unknown and takes the else branch, so no test can
       kill the mutant. Synthesis treats the bits as undefined, and eqy
       proves 192 of 194 partitions but leaves ``err_new_ev_q`` and
       ``err_new_idx_q`` unknown.
   * - M33 (``msf_credit_build``)
     - equivalent
     - The class test of a credit field becomes "at most ``NUM_CLS``". For
       the park group, index ``NUM_CLS``, the grant branch then gives the
       park code of the other branch, and no group index lies above
       ``NUM_CLS``. Proved at ``CFG_16`` and ``CFG_64`` (``M33-cfg16``,
       ``M33-cfg64``).
   * - M34 (``msf_isched_cred``)
     - waived
     - The fault sets ``inc_q`` at the end of every phase-0 cycle, but
       ``inc_q`` is read only in phase 0, and the phase-1 branch writes its
       true value before the next phase 0. It can show only if the block's
       local phase copy (``msf_isched_phase``, checked by ``a_phase_copy``)
       fails to alternate, so no test can kill it. The Yosys equivalence
       passes take the phase as a free input and cannot prove it.
   * - M35 (``msf_om_rows``)
     - equivalent
     - The fault lowers the divisor of the bank-size bound that picks
       ``ROWS``. The configured ``om_bank_rows`` (64) is below both
       quotients either way, so ``ROWS`` keeps its value. The netlists are
       identical at ``CFG_16`` and ``CFG_64`` (``M35-cfg16``,
       ``M35-cfg64``).

.. list-table:: Proofs of ``make mutant-proofs``
   :header-rows: 1

   * - Proof
     - Size
     - Result
   * - ``M04-cfg16``
     - ``CFG_16``
     - identical netlists (2,706 cells), 4 s
   * - ``M04-cfg64``
     - ``CFG_64``
     - identical netlists (9,686 cells), 12 s
   * - ``M13``
     - ``CFG_PROOF``
     - 2,446 partitions proved, 579 s
   * - ``M13-cfg16``
     - ``CFG_16``
     - 5,629 cut points proved, 20 s
   * - ``M13-cfg64``
     - ``CFG_64``
     - 14,186 cut points proved, 75 s
   * - ``M15``
     - data width 64
     - 596 partitions proved, 82 s
   * - ``M15-widths``
     - data widths 1 to 128
     - 35,275 cut points proved, 146 s

eqy runs two jobs at a time, and the Yosys proofs run on one thread. The
proofs of M33 and M35 (``M33-cfg16``, ``M33-cfg64``, ``M35-cfg16`` and
``M35-cfg64``) are part of the target, and their results are not given in
this table. The M21 proof (``bash dv/mutants/equiv/run.sh M21``) is kept as
the record of its waiver and is not part of the target. It fails as the
waiver states.

Formal proofs
-------------

``make formal`` runs SymbiYosys on five wrappers in ``dv/formal`` at the
proof size (``CFG_PROOF``, n = k = m = 2). Each wrapper instantiates one
unit or a short chain of units through their ports, drives every input that
the environment owns from free inputs, and keeps a small reference model of
its own. The environment rules are built into the wrappers rather than
assumed, so any value of the free inputs is a legal stimulus and the proofs
need no ``assume``. The reset is held for the first three cycles.

Every property is written twice. The one-expression form (``a_*``, a
clocked ``assert property`` of a single expression) is what Yosys proves.
The concurrent form (``c_*``, with implication and ``$past``) is checked,
together with the one-expression form, when Verilator runs the same wrapper
from ``dv/formal/common/fv_sim.sv`` for 200,000 cycles with random free
inputs and a fixed seed. These simulation runs are part of ``make formal``.

.. list-table:: Proofs
   :header-rows: 1

   * - Task
     - Units
     - Properties
   * - ``clos_perm``
     - ``msf_clos_core``
     - The slot counter advances one slot every two cycles. A cell launched
       by port (i,s) in slot t reaches central point (im_to_cim(s,t),
       cim_to_out(i,t)) two cycles later, so the IM and CIM connections are
       those of the schedule, and together they are a permutation in every
       cycle. The COM delivers the bank output of central point (r,p) in
       service slot S to lane r of OM (p - S) mod k, as a permutation.
       Request and credit messages reach their OM and port two slots after
       they are sent, and both lanes are permutations. Every input meets
       every central point within every k m slots.
   * - ``vomq_bank``
     - one ``msf_vomq_bank``
     - Every cell written into a VOMQ leaves exactly once, in slot
       t + w + k q, where q is the occupancy after the service of slot t,
       with its routing fields intact. The bank's occupancy equals the
       reference count of every logical slot.
   * - ``vomq_cons``
     - ``msf_slot_alloc`` and four ``msf_vomq_bank``
     - Every cell written into a VOMQ leaves exactly once, in slot
       t + w(i,j) + k q computed from its grant, with its routing fields
       intact. Every bank's occupancy equals the allocator's for the same
       logical slot, ``ALLOC_AHEAD`` + ``VOMQ_IN_OFS`` slots later. No grant
       is given into a full VOMQ. Cells of one flow leave the central stage
       in launch order under the hold-down rule.
   * - ``om_full``
     - ``msf_om``, with the bank interface between its control and data
       blocks read by hierarchical reference
     - Every arrival is written exactly once into an empty row, and every
       bank read takes the oldest cell of its output, so every cell is read
       exactly once and in arrival order. Cells leave on ``eg_o`` in arrival
       order with their destination. No write finds no bank (``fatal`` stays
       low). Reads of one slot never share a bank, and a read bank takes no
       second write. A ready output with queued cells delivers one within 8
       slots. ``freed`` never returns more credits than are outstanding.
   * - ``grant_bound``
     - ``msf_slot_alloc``
     - A designated class-0 pair that is ready and has room in its VOMQ is
       granted. A designated pair of classes 1 to 3 that is ready and has
       room is granted unless the port is granted class 0. A ready pair
       waits at most 48 + k - 1 counted decisions in class 0 and
       48 + 3 k - 1 in classes 1 to 3, counted as the wait bound of the
       slot allocator specification counts them.

Order at the output follows from two of these proofs together. Cells of
one flow leave the central stage in launch order and in different slots,
so they reach their OM in that order, and ``om_full`` shows that an OM
delivers the cells of each output in arrival order. No single proof covers
the path from the ingress scheduler to ``eg_o``.

The wrappers model the units' neighbours as follows.

* ``clos_perm`` tags every cell and message with its source port and two
  free data bits, and launches cells, bank outputs and messages freely.
* ``vomq_bank`` sits at any COM input position, chosen freely at reset.
  A cell, a void or nothing arrives in every slot, into any VOMQ whose
  reference count after the slot's service is below the VOMQ depth, as the
  allocator grants them.
* ``vomq_cons`` gives the allocator free launchable counts and class
  weights. Every grant becomes a cell (freely a void or not) that reaches its
  bank in logical slot T + 1, as the ingress scheduler and the Clos core
  deliver it.
* In both VOMQ wrappers one cell at a time, chosen freely, is marked and
  followed. In ``vomq_cons`` one flow (source port, output, class), chosen
  freely at reset, may take any grant of its (OM, class) that
  ``fv_hold_admits`` in ``dv/formal/common/fv_hold_rule.svh`` allows. The
  function states the hold-down rule of the ingress scheduler. A flow whose
  last cell was granted with occupancy q is released more than k q slots
  after that grant, and a held flow may take a grant into a VOMQ of 1 to
  ``HOLD_DEPTH`` cells when its cell still leaves after the last one. A
  change of the ingress rule is made in that function. The ingress
  scheduler itself is not part of the proof.
* ``om_full`` gives each output at most one credit per slot and never more
  than ``cap`` outstanding, with ``cap`` = 4 (half of ``credit_cap_max``, a
  value that the ``CREDIT_CAP`` register allows). A credited cell or a void
  arrives on any lane in any slot, ``eg_rdy_i`` is free, and credits come
  back as ``freed`` reports them. Each cell carries a number per output in
  its sequence field, and a tag per bank row follows it at the interface
  between the two blocks.
* ``grant_bound`` gives the allocator free counts, class weights that are
  fixed from reset on, and a time base that starts at a free slot, so that
  the first decisions can fall anywhere between two age ticks. One (port,
  OM, class), chosen freely at reset, is watched. The wrapper rebuilds what
  the wait bound counts from the allocator's ports alone. A pair of the
  port is ready in decision T when the report of real slot T - 7 exceeds the
  port's grants of T - 1 and T - 2 (cells against all of them, flows
  against those with q above zero). q(j) of each VOMQ that the port meets
  is ``occ_o`` less the port's own grant of T. The ages and the designated
  pairs are a model of their own in the wrapper, written from the age
  override rules, and they give the decisions that are not counted. The
  wrapper also checks that ``occ_slot_o`` equals T in every slot, which
  fixes the alignment of reports, grants and occupancies.

.. list-table:: Results (``make formal``)
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Time
     - Result
   * - ``clos_perm``
     - smtbmc (yices), k-induction
     - unbounded (induction over 20 cycles)
     - 5 s
     - pass
   * - ``vomq_bank``
     - abc bmc3
     - 30 cycles
     - 48 s
     - pass
   * - ``vomq_cons``
     - abc bmc3
     - 44 cycles
     - 192 s
     - pass
   * - ``om_full``
     - abc bmc3
     - 24 cycles
     - 147 s
     - pass
   * - ``grant_bound``
     - abc bmc3
     - 76 cycles (task ``override``)
     - 259 s
     - pass
   * - ``om_bank``
     - abc bmc3
     - 20 and 26 cycles
     - 4 s and 32 s
     - both tasks as expected
   * - simulation of each wrapper
     - Verilator
     - 200,000 cycles
     - 2 s to 32 s to build
     - pass

``make -j2 formal JOBS=2`` takes about 7 minutes, and ``grant_bound`` is
its longest task.

The bounded depths count cycles from the first cycle of reset, and slot 0
begins in cycle 3. At 44 cycles ``vomq_cons`` reaches slot 20, while the
first grants are for logical slot 6, so the marked cell and the flow are
followed out of VOMQs that hold a few cells, and departures from a VOMQ
filled to its depth of 4 lie beyond the bound. At 24 cycles ``om_full``
sees the cells of the first few slots reach ``eg_o``, and the buffer never
fills. The simulation runs have no such bound and reach what random
stimulus reaches in 100,000 slots. In them each free input keeps its value
from the cycle before with odds 1 - 2^-h (h = 1 for ``om_cons_sim``, 3 for
``grant_bound_sim`` and 0 for the others), so that levels last long enough
to fill queues and starve pairs. Random reports do not starve a pair for
long, though. In ``grant_bound_sim`` the watched pair waits at most 7
counted decisions, and no pair is ever designated, so the simulation
checks the wrapper's readiness, alignment and counting but not the age
override. Runs with h = 6 and h = 10 reached 8 and 7 decisions.

Unbounded engines do not decide the VOMQ and OM wrappers. ``abc pdr`` was
undecided after 10 minutes on ``vomq_cons`` (task ``prove`` in
``vomq_cons.sby``), after 15 minutes on ``vomq_bank`` (task
``bank_prove``) and after 10 minutes on the OM wrapper without its data
path, and k-induction on ``vomq_bank`` was undecided after 5 minutes. These
tasks are not part of ``make formal``, so ``vomq_bank``, ``vomq_cons`` and
``om_full`` are bounded proofs only.

Every proof that passes was also run on copies of the RTL with one
deliberate fault each, and each of these runs failed.

.. list-table:: Faults caught
   :header-rows: 1

   * - Task
     - Fault in the copy
     - Failing assertion
   * - ``clos_perm``
     - CIM select taken from the table of the next slot
     - ``a_im_cim_route``
   * - ``clos_perm``
     - every COM input sent to the OM of input 0
     - ``a_com_route``
   * - ``clos_perm``
     - COM select taken for the current slot, not the service slot
     - ``a_com_route``
   * - ``clos_perm``
     - credit lane selected without the IM inverse
     - ``a_lane_route``
   * - ``clos_perm``
     - IM rotation (s + t) of the reference document, in the package and in
       the wrapper's own schedule
     - ``a_visit_all``
   * - ``vomq_bank``
     - service slot of a VOMQ computed one slot late
     - ``a_occ_ref``
   * - ``vomq_bank``
     - each dequeue reads the entry behind the head
     - ``a_mark_slot``, ``a_mark_fields``
   * - ``vomq_cons``
     - service slot of a VOMQ computed one slot late
     - ``a_occ_agree``
   * - ``vomq_cons``
     - bank count not decremented when one cell leaves a VOMQ of one cell
     - ``a_occ_agree``
   * - ``vomq_cons``
     - allocator slice never serves a VOMQ of one cell
     - ``a_occ_agree``
   * - ``vomq_cons``
     - bank head pointer never advances
     - ``a_flow_order``
   * - ``vomq_cons``
     - grant occupancy reported one too high
     - ``a_grant_room``
   * - ``vomq_cons``
     - class cleared in the departing header
     - ``a_mark_fields``
   * - ``vomq_cons``
     - hold of k q slots instead of 1 + k q in the wrapper's hold rule, run
       on its earlier form without held-flow grants
     - ``a_flow_order``
   * - ``om_full``
     - spare reads of two outputs not arbitrated
     - ``a_read_clash``
   * - ``om_full``
     - lane rank among the writes of one output reversed
     - ``a_read_once``
   * - ``om_full``
     - bank rule asks for four more free rows than needed
     - ``a_write_once``
   * - ``om_full``
     - every output's read data taken from bank 0
     - ``a_order_once``
   * - ``om_full``
     - ``freed`` one too high
     - ``a_credit_return``
   * - ``grant_bound``
     - neither designated pair replaces the pairs of its group
     - ``a_strict_designated`` (task ``override``), ``a_grant_bound`` (task
       ``bound``)
   * - ``grant_bound``
     - the designated weighted pair never replaces the pairs of its group
     - ``a_weighted_designated``

The ``om_full`` faults were run on a wrapper that instantiated
``msf_om_ctrl`` and ``msf_om_data`` with a copy of the wiring of
``msf_om``, and two of them also on the present wrapper around ``msf_om``.
With every output's read data taken from bank 0 it fails
``a_order_once`` in step 18, and with ``freed`` one too high it fails
``a_credit_return`` in step 6. abc bmc3 finds both failures, but
SymbiYosys stops with an internal error while it writes the trace of this
wrapper, so ``om_full`` records them as failures without naming the
assertion. smtbmc (yices) writes the trace and names them. The other three
faults have not been run on the present wrapper.

One fault was not caught within the depth: when a planned read does not
pop its address queue, the output stops for good, which ``a_read_bound``
would see only after about 30 cycles. The simulation run catches it at
once through the RTL's own assertion ``a_plan_not_missed``.

The wait bound of the slot allocator is 49 counted decisions in class 0
and 53 in classes 1 to 3 at k = 2. A decision takes two cycles, and the
wrapper counts its first decision about eight cycles after reset begins,
so a count past the bound can show at the earliest in step 108 (class 0)
or 116 (classes 1 to 3). A pair is designated only after three age ticks
of ``AGE_TICK`` = 16 slots, so a designated pair can first be checked in
step 75. ``make formal`` runs task ``override`` of ``grant_bound.sby`` to a
depth of 76 cycles. That depth reaches the first designation when the
first decision is for a logical slot T with T mod 16 = 0, so
``a_strict_designated`` and ``a_weighted_designated`` are checked on it,
but it cannot reach the wait bound itself, and ``a_grant_bound`` holds
there trivially.

Task ``bound`` runs the same wrapper to 118 cycles, which reaches both
bounds. It is not part of ``make formal``. On the allocator as built, abc
bmc3 does not decide step 108 within 13 minutes, and ``abc pdr`` on task
``override`` as an unbounded proof is undecided after 5 minutes. The wait
bound is therefore proved only as far as its first step, the grant of a
designated pair. Beyond that it rests on the argument of the slot allocator
specification and on the wait-count assertions that the allocator unit
test runs.

Both checks fail when the age override is taken out. On a copy of
``msf_alloc_port`` in which neither designated pair replaces the pairs of
its group, task ``override`` fails ``a_strict_designated`` in step 75, and
task ``bound`` (at a depth of 116) fails ``a_grant_bound`` in step 108,
with (OM 1, class 0) of port 1 waiting 50 counted decisions.

``dv/formal/om_bank`` holds the proof of the OM bank allocator alone (see
the OM unit specification), which ``make formal`` runs as ``om_bank``.

Every task writes ``pass``, ``fail`` or ``known-fail`` to
``build/results/formal/<task>``. A task that errors out or ends without a
verdict is a failure, and so is a counterexample that abc finds but that
SymbiYosys cannot turn into a trace.

CI run time
-----------

``.ci/run`` takes its parallelism from the machine (``make -k -j$(nproc)
ci``). Every Verilator model is verilated in the slot of its target and
compiled on the free slots of the same job server, so the ``-j`` value
bounds every compiler process. The 16-port harness model is built first.
Its generated files are compiled one by one (``--output-groups 0``) rather
than in ``HARNESS_JOBS`` large groups, so that its compile can take every
free slot. Elaboration, the six runs of ``harness-long`` and the harness
tests of ``HARNESS_FIRST`` start once it is done, longest first.
Elaboration waits for the harness build, because Yosys on the 16-port
fabric needs about 5 GB and the harness verilation about 4 GB.

The credit scheduler test runs as seventeen parts side by side
(:doc:`units/credit_sched`). A mutant builds its test without coverage,
because only its verdict is read, and runs every part of it. Under ``make
ci`` the unmutated credit scheduler is also built without coverage once
(``mutant-base-credit_sched``), ahead of its mutants, so that their builds
take the unchanged objects from the compiler cache. The credit scheduler and
output module testbenches are verilated with ``--unroll-count 1``, which
cuts the credit scheduler model from 171 MB of C++ to 53 MB.

``make mutant-M33`` built its model in 49 s on one core with the unmutated
objects in the cache, and then ran the parts one after another in 734 s,
with the survivor's verdict, when the test had eleven parts. The four
parts added since run about 960 s more on one core.

On a fresh clone with an empty ``HOME``, the last CI run on eight cores
passed 114 checks with 9 listed known failures (``harness/hold-return``,
``harness/hold-return-held`` and the seven mutant survivors), and its make
step took 1,944 s while three 64-port throughput runs shared the machine.
The 16-port harness build took 1,092 s of it, and the two starved-flow
parts of the credit scheduler 425 s and 440 s. CI has also passed on two
cores (``taskset -c 0,1``) on an earlier RTL.

The top level also carries ``a_time_base_leaves``, which compares every
leaf of the time base tree with the Clos core's counter in every cycle. It
checks the wiring and the reset value of every level of the tree. On a
patched copy of the 16-port RTL whose VOMQ bank 1 leaf leaves reset a cycle
late it fires in the first cycle after reset (design review row T2).

Planned tests for later builds
------------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - jumbo interleave (packet build)
     - sixteen sources each send one 9,216-byte packet to one output and
       class; every packet is reassembled without the reassembly memory
       overflowing and without a timeout (review case R2)
   * - per-port reset under traffic
     - an ingress port is reset while the OMs run; no output issues beyond
       its cap, no credit is lost for good, no cell of a flow overtakes an
       older one, and no good cell is dropped as old at the egress (review
       case R3)
   * - idle-credited cell with a header error
     - the credit of a dropped cell that rode an idle credit returns to its
       output, and no plane error is counted when its returned change
       reaches the OM before its idle used change (protocol models
       chapter, section Findings)

Open questions on the specification
-----------------------------------

* When a cell has both a bad destination and a bad class, which counter
  counts it? The model counts it as a bad destination, and the tests do not
  send such cells.
* Does ``Q_MISMATCH`` count a cell that is also counted in ``HDR_DROP``? Both
  must stay zero in release 1, so the reconciliation does not depend on it.

