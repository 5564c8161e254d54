Known issues
============

This is the one list of what the cell build misses, lacks or has not shown.
A missed target gives its best figure and the make target that measured it.
A failing test stays in the suite and is listed here.

Targets missed
--------------

=============================  =============================================
Item                           Best figure and reason
=============================  =============================================
Throughput, bursts of 30       0.9865 with 17,421 drops at 64 ports and
                               0.9825 with 5,667 at 16, against the
                               reference model's 0.9929 with 9,876 and
                               0.9867 with 4,086, which drops too (D9). In
                               one class 0.9892 with 13,884 drops at 64
                               ports and 0.9809 with 5,867 at 16, reference
                               0.9939 with 8,281 and 0.9850 with 4,706
                               (``make throughput``). Credited cells wait in
                               holds before non-empty VOMQs
                               (:doc:`perf_model`).
Throughput, bursts of 10       At 16 ports the 20,000-slot window drops
                               cells on two of seeds 1 to 4: 0.9993 with 11
                               drops on seed 2, where the reference model
                               drops none, and 0.9977 with 42 on seed 3,
                               where it drops 1 (``make throughput-burst10
                               MEASURE_PORTS=16 HARNESS_SEED=N``). In one
                               class seed 2 drops 62 and seed 3 182,
                               reference 0 and 109. The drops on seed 2
                               come with the windows of 8 slots for take
                               reports, which hold back flowing sources
                               more often (design review row H35); with
                               windows of 16 slots that seed drops none,
                               but ports starved after an overload then
                               take most of a 64-port output's cap (row
                               H31), and a window sized to each source's
                               rate does not fit the leaf size (row H32).
                               Over 200,000 slots, on an earlier RTL, it
                               gave 0.9998 with 121 drops, reference
                               0.9998 with 48 (``make throughput-long
                               MEASURE_PORTS=16``), because the ingress
                               buffers fill on rare long backlogs in the
                               ideal switch too.
Egress runs at load 0.95       Single outputs at 1.0155 (r 0.97) and 1.0104
                               (r 0.99) at 64 ports, no drops (``make
                               harness-egress-sweep HARNESS_PORTS=64``).
16-port fabric timing          The time base tree meets 480 MHz, but the
                               fabric misses by 3.4 ps at one ``msf_voq_mgr``
                               endpoint, from ``ew_seq_q[0]`` to the
                               sequence store, through models of its leaves
                               (``make synth-unit-msf_fabric_cell_16``).
Layout                         Fourteen of the 31 units pass ``make
                               pnr-unit`` at WC and BC with the port budget
                               table, ``msf_alloc_port`` and
                               ``msf_credit_out`` among them
                               (:doc:`layout`). ``msf_om_alloc``
                               stopped at a 7 GB limit in detailed routing.
                               Of the rest, ``msf_voq_mgr`` missed setup by
                               171.4 ps after global routing and
                               ``msf_isched_ctr``, ``msf_alloc_occ`` and
                               ``msf_credit_lane`` ran out of memory in
                               detailed routing, all with the earlier
                               uniform budget, and the other twelve have no
                               layout with the budget table.
CI run time                    The make step of ``.ci/run`` took 1,944 s
                               on eight cores, with three other
                               simulations beside it, against about 30
                               minutes. The 16-port harness build takes
                               over half of it, and the margin is thin.
Untimed fabric paths           ``make pnr-budgets`` fails: of 11,016
                               connections of the 16-port fabric, the 3,867
                               straight between two units or to a fabric
                               port fit the period, and 7,149 pass through
                               logic or registers that no unit layout holds.
                               By module: ``msf_isched_elig`` with its
                               arbiters 2,912, the lane delays and crossbar
                               registers of ``msf_clos_core`` 1,328,
                               ``msf_credit_sched`` 928, the reset from
                               ``msf_rst_sync`` to the 534 unit instances
                               534, the ``msf_time_base`` leaves 512,
                               ``msf_ingress_sched`` 320, the event and
                               enable logic of ``msf_fabric_cell`` 272,
                               ``msf_stats`` 171, ``msf_om`` and
                               ``msf_om_data`` 144, ``msf_slot_alloc`` 28.
                               The unit layouts therefore do not cover the
                               16-port fabric.
=============================  =============================================

Not built
---------

=============================  =============================================
Item                           Reason
=============================  =============================================
Port health                    Release 2: disable, drain, flush, watchdogs,
                               error logs, per-port and per-output reset.
                               Specified in :doc:`units/port_health` and
                               checked only by ``make model``. ``rst_ni`` is
                               the only reset, and every port sends ``RUN``.
Cancelled requests             The ``CAN`` groups, the pending-count checks
                               and the re-request of an excess grant of the
                               revised plane chapter are not in the RTL. The
                               present checks would wrap after 2,048 cancels
                               (model run ``plane_pending_wrap``).
Check-code handling            Release 2: fatal-error flush, SECDED on plane
                               counters, injection at the top. A port keeps
                               scheduling after a fatal state error, the nine
                               error-event cover points are missed and listed
                               in ``dv/coverage/missed.tsv``, and the OM's
                               free-row and double-bit queue paths are not
                               injected.
Packet build                   Release 3. Whole-packet credits come first
                               (review case R2).
Corrected request words        ``plane_corr_o`` is unconnected, because the
                               statistics block has no event for it.
Tests of review rows P2 to P8  Rows P2, P3, P5, P7 and P8 need per-port reset
                               or lane faults forced at the top. The tests of
                               rows F1 to F6 and of the model findings wait
                               for the release 2 RTL (:doc:`units/port_health`).
=============================  =============================================

Tests failing, weak or not run
------------------------------

=============================  =============================================
Item                           Reason
=============================  =============================================
Credit pacing unit check       ``make unit-credit_sched`` passes it by 8 cells
                               on its seed and failed it on four of six others.
Measured results               ``make throughput-long``, and the shift,
                               lone-flow and egress on-off figures of this
                               list were measured on earlier RTL and have
                               not been run again. Every other figure of the README
                               and of :doc:`verification` was measured on
                               the present RTL, but for the register of
                               the clamped cap in ``msf_credit_sched``,
                               which a write of ``CREDIT_CAP`` reaches one
                               cycle later. A 3,000-slot run of bursts of
                               10 and ``harness-cap-change`` give output
                               identical line for line with and without
                               that register.
Hold-return tests              ``harness-hold-return`` and
                               ``harness-hold-return-held`` fail. Their
                               checks that a probe cell waited for a return
                               need starved ports to hold their output's
                               whole cap, which the held-back
                               sources now prevent. ``harness-hold-return-wrap``
                               and the hold case of ``make
                               unit-ingress_sched`` still fire returns.
Held sources before the fix    The unit case of the starved port was not run
                               on the RTL before the held-back sources.
Harness tests at 64 ports      Seed 1 only, outside CI.
Coverage at 64 ports           The unit libraries carry no coverage, and the
                               flat model does not build in time.
``make lint-64`` top level     Without ``UNOPTFLAT``, because unit wrappers tie
                               every output to every input.
Hold return tests              Returns past the wrap are estimated. Two tests
                               meant to return credits fire no return.
Lone flow without override     ``make unit-slot_alloc`` fails without it, but
                               ``harness-lone-flow`` is not shown to.
Allocator wait bound proof     Proved only to the designated grant. The task
                               of the whole bound was undecided
                               (:doc:`verification`, section Formal proofs).
Bounded VOMQ and OM proofs     Bounded only (:doc:`verification`, section
                               Formal proofs), because the unbounded engines
                               were undecided.
Hold rule in the proofs        Modelled in the wrapper, because
                               ``msf_isched_elig`` needs k of 4 or more. The
                               held-flow steps are zero there, and the key
                               test is not model-checked at k = 2.
``om_full`` traces             SymbiYosys stops writing the abc trace. smtbmc
                               names the assertion.
OM bank proofs                 Three tasks undecided in 15 to 30 minutes, and
                               the read-slot clash is reached only by force.
Cover point ``cp_vomq_full``   Missed in ``make coverage`` and listed in
                               ``dv/coverage/missed.tsv``, because no harness
                               test fills a VOMQ. ``make unit-slot_alloc64``
                               drives VOMQs to their limit.
Equivalent mutants             M04, M13, M15, M33 and M35 survive, proved
                               equivalent by ``make mutant-proofs``.
Mutants M21 and M34            Waived, because no test can kill them
                               (:doc:`verification`).
Plane ends at small k          The credit scheduler runs at k = 4 only in the
                               harness, and at k = 2 only its lane stores.
=============================  =============================================

Weaknesses
----------

=============================  =============================================
Item                           Reason
=============================  =============================================
Sink stalled mid-cell          In the release 2 rules, a sink that holds
                               ``m_axis_tready`` low between the beats of a
                               cell keeps its output from being disabled,
                               because the offered beat may not be withdrawn.
Silent OM at a restart         A restart needs every lane of its port, so an
                               OM that stays silent holds it until ``rst_ni``.
Release 2 model cuts           Each release 2 model run checks one feature,
                               and six of the runs leave out a flush or an
                               idle credit to stay within five minutes.
Rejoin only with empty queue   With every egress port ready 100 slots on and
                               100 off at its own phase and uniform load 0.6
                               on every input, the outputs run at 0.55 to 0.75
                               of their egress rate at 16 ports, in harness
                               runs that no make target repeats.
Rejoin lead                    Adds up to 4k slots after a stall, can be lost,
                               and has no design review row.
Return bound                   A faulty port can return other sources' credits
                               (review row P5).
Share counts                   A cell lost after the OM leaves its source's
                               count high. No run uses a share of 1.
Held sources                   Starved ports hold about half an output's
                               cap together, plus ``CREDIT_CAP`` / 32 + 1
                               each beyond it and an idle credit each, so
                               at 64 ports about 20 or more starved inputs
                               at one output would leave the others fewer
                               credits than 0.9 cells per slot need, which
                               no test runs. At 64 ports, 8 or more
                               sources that flowed slowly into one output
                               and stop gradually held most of its cap in
                               a rough model (design review row H34). The
                               64-port probe with eight overloaded inputs
                               (:doc:`verification`) did not show it, and
                               no test drives that case. A source whose
                               takes come more than 8 to 16 slots apart
                               loses its take allowance in the gaps and
                               can be held back then, keeping its credits
                               and getting one per take (rows H32 and
                               H35). A flowing source with a count lost
                               after the OM read is held back beside
                               starved ports and can fall to the trickle
                               (row H25, 0.55 to 0.95 of its offer in a
                               rough model), and the refill remembers one
                               take only (row H26). The epoch, the windows
                               and the quiet time do not scale with
                               ``CREDIT_CAP``. No test reaches the count
                               clamp of 255 of row S6 any more.
Slot counter                   Every lookup and the time base tree reload
                               from the one slot counter of the Clos core,
                               so an upset in it moves the whole fabric's
                               time base until the next fabric reset.
Credit delays                  A credit change can wait for every VOQ of its
                               port before it reaches the pick, a field
                               carries only part of a large count, the
                               budget top-up lengthens the loop, and at k of
                               4 an allowance can be a snapshot old
                               (:doc:`plane_revision`).
Allocator wait bounds          Full VOMQs lie outside them, the per-flow
                               bound is argued only, and ``HOLD_DEPTH``, the
                               lone-flow limits and the age tick are fixed.
Follow in a pair of two flows  At a port with cells for one OM, the
                               in-flight follow counts the cells of the
                               pair, so in a pair of two or more flows it
                               can take a slot for a flow whose key does
                               not yet admit it, and the port launches a
                               void where the fallback would have sent a
                               cell (design review row A6). Shown by
                               reasoning only; no test or model run shows
                               it.
Lone flows held back           A flow whose OM other inputs load is held
                               below its offer and dropped at its VOQ
                               threshold, with neither its input nor its
                               output congested: 0.85 to 0.90 of an offer
                               of 0.7 at 16 ports (:doc:`interface`, section
                               Cells). No make target runs the case.
Events that count once         Same-cycle ingress events merge, and the VOQ
                               manager's correction count saturates at 15.
``a_iuse_before_ret``          Checks the picker against its own signal.
OM memory                      Banks of 113 rows, 77% more than the 64 of
                               ``om_bank_rows``, and 2,880 flops of
                               reservation window.
RAM macros                     Models hold read data, as the wrappers need
                               (:doc:`units/common`, section Memories), fake
                               macros have one corner, falling-edge write
                               flops no reset, and the flow may refuse
                               ``msf_om_data``'s delay line.
Time base upsets               An upset in a tree register misroutes the
                               cells of one cycle, and no injection into a
                               leaf is written (review row T3).
Time base inside units         One leaf drives a unit's whole ``tb_i`` net,
                               for example the eight allocator slices
                               (review row T5).
Unit outputs through logic     Some leave no flop (``make pnr-outputs``),
                               among them ``rx_req_o``, ``rx_req_inc_o`` and
                               ``inc_o`` of ``msf_isched_ctr``,
                               because a flop would move a hand-over. Each
                               has a split share in ``syn/budgets.tsv``,
                               taken from its structure, not from a timing
                               run. The registered-output share of 0.15
                               left ``msf_isched_launch`` 42.9 ps.
Synthesis margins              Several designs meet the clock by a few tens
                               of picoseconds or less (:doc:`timing`), taken
                               without wires. Leaf models can be
                               optimistic, and mapping varies between runs.
Clos core ties                 One tie cell drives 2,856 pins, which layout
                               must repair.
64-port burst backlog          Over 80,000 slots of bursts of 10 its gap to
                               the reference backlog still widens
                               (:doc:`verification`), so boundedness is not
                               shown.
Warm-up on other seeds         After 60,000 slots about half the 16-port
                               burst windows still fail the warm-up check
                               (``make perf-warmup``), because the backlog
                               wanders on a longer time scale.
Permutations                   The transpose loses cells at both sizes,
                               0.7712 with 269,050 drops at 64 ports and
                               0.9479 with 12,280 at 16, and the permutation
                               of finding D1 at 64 ports, 0.9104 with 97,427
                               (``make throughput``, :doc:`verification`).
                               The 64-port permutation stays below the
                               slot-level model with the follow, 0.9891,
                               which is not explained (:doc:`perf_model`,
                               section "One class"). At 16 ports the
                               transpose loses cells at load 0.90 too, with
                               0.9889 of offered and 510 drops (``make
                               throughput-transpose
                               HARNESS_ARGS=+load=0.90``). Of the shifts
                               from input p to output p + s, which no make
                               target runs, s = 14 delivers 0.98 of offered
                               at 0.98 with drops, and every other s is
                               within 0.1% without drops. In one class the permutation
                               gives 0.8758 with 145,190 drops at 64 ports
                               and 0.8291 with 51,503 at 16, and the
                               transpose 0.4704 with 663,838 and 0.6009 with
                               125,129 (``make throughput``), because each
                               port has one lone flow and the IM rotation
                               gives it its own service slot in only 0.86
                               and 0.46 of its slots at 64 ports and 0.81
                               and 0.59 at 16 (:doc:`perf_model`, section
                               "Permutations in one class"). They are not
                               requirement figures. The skewed probe
                               ``wskew_rev`` and the model's diagonal also
                               lose cells in one class in the model.
Diagonal in the model          Drops in the slot-level model (``make perf``,
                               :doc:`perf_model`), not explained.
Gate-level cell models         ``make gate`` uses primitives from the Liberty
                               functions, not the PDK models.
=============================  =============================================
