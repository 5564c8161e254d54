Known issues
============

Every item below is a feature not yet built, a target missed, a test that
fails or a weakness found by reasoning, with its reason. Failing tests stay
in the suite and are listed here.

Targets missed
--------------

.. list-table::
   :header-rows: 1

   * - Item
     - Figure and reason
   * - Throughput of ON-OFF bursts of mean 10 and 30
     - With the source share of the credit schedulers, at 64 ports bursts of
       10 give 0.9878 without drops and bursts of 30 give 0.9491 with 27,867
       drops (``make throughput``), against 0.9914 and 0.9789 with 829 drops
       in the reference model. At 16 ports they give 0.9869 without drops
       and 0.9687 with 1,297 drops (``make throughput MEASURE_PORTS=16``),
       against 0.9890 and 0.9827 with 31 drops. Without the share (the same
       RTL with ``CREDIT_SHARE`` at 0) the figures were 0.9858 and 0.9378
       with 42,719 drops at 64 ports and 0.9846 and 0.9573 with 4,491 drops
       at 16 ports. The slot-level model's attribution (performance model
       chapter, section Burst loss attribution) puts the loss in the credit
       loop, with an output's 128 credits at 6 to 10 ports whose lone-flow
       stalls and holds leave slots unused. With the share as built the
       model gives 0.9909 to 0.9923 without drops and 0.9613 to 0.9647 with
       24,478 to 25,607 drops at 64 ports on seeds 1 to 3, so bursts of 10
       meet the target there. The harness's bursts are other traffic than
       the model's (its reference model gives 0.9890 at 16 ports on seed 1,
       the model's reference 0.9931), and against its own reference the RTL
       with the share loses 0.0021 to 0.0033 at 16 ports on seeds 1 to 3
       (``make perf-rtl PERF_RTL_PATTERNS=burst10``), the model 0.0003 to
       0.0014. The share spreads the credits in the RTL as in the model.
       The rest of the RTL's loss is credited cells held down at their
       ports, 0.018 to 0.019 of output-slots against 0.012 to 0.015 in the
       model, and no change for it has been found (performance model
       chapter, section Share in the RTL against the model). The
       share across all classes would come within 0.004 of the reference
       model on bursts of 30, but it breaks the strict class 0 and the class
       weights (review rows S2 and S3). Bursts of 30 also overflow the
       reference model's 1,024-cell buffer (review finding D9).
   * - Throughput of the permutation IP(i,s) to OP((i - s) mod k, s) and of
       the transpose IP(i,s) to OP(s,i)
     - Not figures of the requirements. At 64 ports the permutation runs at
       0.8579 with 158,554 drops and the transpose at 0.4980 with 620,118
       drops (``make throughput`` on the present RTL and on that of commit
       c2ae608), against 1.0000 in the reference model. At 16 ports the permutation gives 0.9993 without
       drops and the transpose 0.8880 with 27,159 drops. Every rotation of
       the form (s + t + f + g(i)) gives one of the two a single diagonal
       of central points for a whole frame, and the rotation (s + t + (f
       xor i)) has the best worst case in the slot-level model (permutation
       0.8495, transpose 0.5055).
   * - Throughput of diagonal traffic in the slot-level model
     - The harness's unbalanced pattern meets the target at 16 ports
       (1.0002, ``make throughput MEASURE_PORTS=16``), but the slot-level
       model's diagonal pattern with four classes gives 0.9758 with 23,844
       drops with the revision (``make perf``). The two patterns are not the
       same traffic, and the difference is not explained.
   * - Timing of the 16-port fabric, and tie fanout in the Clos core
     - The 16-port fabric, timed whole through models of its leaves on
       commit 0b32714 (``make synth-unit-msf_fabric_cell_16``, and ``make
       sta-hier DESIGN=msf_fabric_cell_16``), has 3,782,699 cells and misses
       480 MHz by 8,867.2 ps. Its 279 failing endpoints in the own level of
       ``msf_fabric_cell`` all start at the time base: the Clos core drives
       each bit of ``tb_o`` from one flop to 58 loads, unbuffered before
       placement. ``msf_voq_mgr`` misses by 3.4 ps at one endpoint inside
       the fabric (43.9 ps alone at ``CFG_64``). Each constant net of the
       core is driven by one tie cell (one ``TIELO`` to 320 pins, one
       ``TIEHI`` to 2,856 pins in ``msf_clos_lane_dly``), which the layout
       flow must repair, and the core has not been laid out.
   * - Margin of the port scheduler
     - ``msf_ingress_sched`` meets 480 MHz by 3.8 ps as a whole (``make
       synth-unit-msf_ingress_sched``, commit 0b32714), an input to
       register path, and its blocks by 36.8 ps or more. The figures come
       from synthesis without wires, so the unit needs margin from layout
       that it does not have yet. The layout flow synthesizes flat, so the
       ``msf_isched_phase`` copies may be merged there, which was not
       checked.
   * - Margin of the OM
     - ``msf_om`` meets 480 MHz by 32.4 ps (``make synth-unit-msf_om``,
       commit 0b32714). The four lane picks of ``msf_om_alloc`` have
       168.7 ps alone and 106.8 ps inside ``msf_om`` through models (commit
       2f87bd8). The figures come from synthesis without wires.
   * - Timing through leaf models can be optimistic
     - A model is built without the loads of its parent on its outputs. On
       ``msf_om`` the models gave 106.8 ps against 1.2 ps flat (``make
       sta-hier DESIGN=msf_om``, commit 2f87bd8), because an output of
       ``msf_om_ctrl`` arrives at 609.6 ps in its model and 777.6 ps flat.
       The figures of ``msf_clos_core`` and of the 16-port fabric come from
       models only.
   * - Synthesis of an unchanged unit varies between runs
     - ``msf_isched_ctr`` mapped to 8,851 and 8,951 cells in two runs of
       the 16-port fabric, and the own level of ``msf_ingress_sched`` to
       78.2 and 143.2 ps of negative slack. The cause was not investigated.
   * - Request-to-credit loop
     - The port takes its request snapshot two slots before a meeting, so
       the loop of the revised plane chapter is 49 slots at k = 8. The
       credit scheduler tops up a budget at the port's next snapshot rather
       than when the request is applied, which adds up to 5 slots, so the RTL
       loop is at most 54 slots. The performance model still uses a
       one-slot snapshot lead, so its "req lag" column is one slot short.
   * - CI time
     - ``.ci/run`` builds every unit test and the 16-port harness with
       coverage, runs the mutants, the proofs and the coverage report. It
       passed on a fresh clone with an empty HOME (commit 0b32714,
       eight-core machine, ``make -k -j4 JOBS=2``) in 1,648 s for the make
       step, with other jobs on the machine, so it misses the ten-minute
       aim. The time on a two-core machine has not been measured
       against the half-hour aim. Coverage adds about 47 percent CPU to the
       harness build and about 1.8 times to its run time.

Not built
---------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Port restart
     - Per-port reset is not built, so ``rst_ni`` is the only reset. The
       plane words carry ``epoch`` and ``state`` for the restart handshake
       of the revised plane chapter. Every port sends ``RUN`` and epoch 0,
       and the credit scheduler discards and counts every word with epoch 1,
       including the ``CLEAR`` word, applies ``STOP`` and ``CLEAR`` like
       ``RUN`` and always answers ``RUN`` with epoch 0. The handshake is
       checked in the plane Murphi model only (``make model``), and the
       directed restart tests of review rows P2 and P3 are not written. The
       chapter's step 3 does not yet say that a grant or park reaching a
       draining port during the rotation wait is returned at once, which the
       model does.
   * - Packet build (screening, segmenting with a release timeout,
       reassembly, multicast with 1,024 groups)
     - Later release. Whole-packet credits are needed first (review case R2).
   * - Port health: per-port disable with drain and flush, stall watchdogs
     - Later release.
   * - Error injection into memory arrays at the top level
     - Later release. Unit testbenches inject errors through the RAM
       models instead, so the dropped idle-credited cell of the plane model
       is covered by ``make unit-ingress_sched`` (idle drop) and
       ``make unit-credit_sched`` (idle return), not at the top. The nine
       error-event cover points are missed for this reason. The free-row
       RAM of the OM and double-bit errors in its address queues are not
       injected even in ``make unit-om``, because the testbench cannot tell
       which rows will be popped again or where a corrupted entry points, so
       their correction count and ``fatal`` paths are not exercised. No test
       reaches the OM's ``q_mismatch`` drop, because errors reach the banks
       only with cells whose routing copies agree.
   * - Layout of every unit and of the 16-port fabric
     - With the present constraints and the per-pin RAM write launch,
       ``msf_isched_table``, ``msf_om_rows``, ``msf_voq_table``,
       ``msf_isched_launch``, ``msf_alloc_port``, ``msf_egress``,
       ``msf_ingress_rx``, ``msf_clos_xbar_slice`` and ``msf_credit_out``
       pass ``make pnr-unit`` (``msf_credit_out`` routed alone from its
       global-route database, layout chapter, on its RTL before the local
       phase copy of commit c6a5e29, which adds one flop). ``msf_credit_lane`` (setup
       219.4 ps, hold 20.0 ps after global routing), ``msf_alloc_occ``
       (146.1 ps, 20.1 ps) and ``msf_vomq_bank`` (179.8 ps, 20.2 ps) need
       more memory in detailed routing than layout is given on the build
       machine. ``msf_voq_mgr`` misses setup by 236.7 ps after global
       routing, from the head pointer read through the head table's check
       decoder and write forwarding to the cell RAM and link table read
       addresses. ``msf_isched_ctr`` misses setup by 141.3 ps at its
       snapshot outputs, the row RAM read through logic to the port.
       ``msf_isched_meter``, ``msf_isched_req``, ``msf_om_aq``,
       ``msf_credit_build``, ``msf_om_alloc``, ``msf_om_ctrl``,
       ``msf_regs``, ``msf_stats_acc`` and ``msf_isched_credit_rx`` have
       not been laid out with these constraints. These figures predate the
       rising-edge write data of commit 0b32714 in ``msf_voq_mgr``,
       ``msf_isched_req``, ``msf_isched_credit_rx``, the port scheduler's
       tables and ``msf_stats``. The 16-port fabric is too large for a flat
       layout on this machine and is covered unit by unit.
   * - Memory of detailed routing
     - The flow's detailed router needs about 1.2 GB plus 0.25 MB per net,
       so a unit of more than about 27,000 nets can only be routed alone
       within the 10 GB that layout is given (``msf_credit_out`` peaked at
       8.8 GB), and ``msf_credit_lane`` (38,897 nets) not at all.
   * - Outputs of laid-out units that do not leave a flop
     - ``make pnr-outputs`` lists the outputs of the units of
       ``PNR_UNITS`` that come through logic. ``crd_o`` and ``fold_vld_o``
       of ``msf_credit_lane``, ``ret_vld_o`` of ``msf_isched_launch`` and
       ``snap_om_o`` of ``msf_isched_req``, ``visit_o``, ``clr_o``,
       ``block_o`` and ``rd_voq_o`` of ``msf_isched_ctr`` and
       ``open_clr_o`` of ``msf_isched_credit_rx`` now leave flops without
       changing any cycle at the ports. The others remain, among them the grant
       outputs of ``msf_credit_out``, the snapshot and row outputs of
       ``msf_credit_lane`` and ``msf_isched_ctr``, the read data of the
       table wrappers and several read and write controls of
       ``msf_om_ctrl``, because registering one moves a hand-over between
       units by a cycle. The snapshot outputs of ``msf_isched_ctr`` miss
       setup in layout for this reason.
   * - Falling-edge write flops of the RAM wrappers
     - The RAM wrappers launch each group of write pins from the edge that
       its instance picks (layout chapter, RAM macros). The falling-edge
       flops carry no reset and take the idle write enable at the first
       falling edge while the fabric is still in reset.
   * - Gate-level test on the PDK models
     - ``make gate`` passes on a netlist of the final RTL, commit 0b32714
       (3,899,255 cells): every control output known from the first cycle
       after reset, all 128 cells delivered correctly, 0 errors. Icarus runs it on primitives
       built from the Liberty functions, which are checked against the PDK
       models cell by cell and on six units, because the full fabric on the
       PDK models needs more memory than the machine has. The compile needs
       8.0 GB, so the run needs an otherwise quiet machine.
   * - Corrected plane words in the statistics
     - The credit scheduler reports corrected request words on
       ``plane_corr_o``, which is left unconnected at the fabric top because
       the statistics block has no event for it. At the port, a corrected
       credit word and a state-table correction in the same cycle count once
       on ``ecc_corr``.

Tests failing or not run
------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Pacing check of the credit scheduler unit test is marginal
     - In ``make unit-credit_sched`` output 2, with its egress ready on 90
       percent of cycles, drained 2,627 cells against the 2,619 that the
       check requires. On six other random streams, with the share off, it
       drained 2,580 to 2,690 and fell below the bound on four, so the check
       passes on the test's fixed seed and depends on it.
   * - Outputs at the edge of 1% at 64 ports and load 0.95
     - Two runs of ``make harness-egress-sweep HARNESS_PORTS=64`` fail by
       single outputs, with no drop. In ``harness-egress-r097-l095-64``
       five outputs lie outside 1% of their offered cells, the worst at
       1.0148, because the measured window counts a backlog that drains
       inside it, and the whole fabric delivers 1.0004. In
       ``harness-egress-r099-l095-64`` output 26 delivers 19,115 cells
       against 19,313 offered, 0.9897, and the fabric 0.9998. The second
       run passed before the rejoin lead, with a worst output of 0.9909, so
       the lead likely costs an output that stalls often a few slots at
       98% utilization. This was not analysed further.
   * - Directed harness tests at 64 ports run outside CI, on one seed
     - Every directed harness test passes at 64 ports on seed 1 on the RTL
       of commit c2ae608 (``make harness-<name>-64``, the 22 targets of
       ``make harness-64``, 95 minutes in all on a loaded machine). On the
       present RTL all of them except ``harness-lone-flow-64`` were run
       again and pass, and ``harness-lone-flow-64`` was not run for lack of
       time. CI runs these tests at 16 ports only. ``harness-long`` and
       other seeds have not been run at 64 ports.
   * - No coverage build at 64 ports
     - With ``COVERAGE=1`` the 64-port build uses the flat model, because
       the unit libraries carry no coverage, and the flat model does not
       build in reasonable time.
   * - Unit wrappers settled by iteration at 64 ports
     - A ``--lib-create`` wrapper ties every output to every input, so
       Verilator reports circular logic (``UNOPTFLAT``) through ``deq_i`` of
       ``msf_voq_mgr`` and ``eg_rdy_i`` of ``msf_om`` and settles it by
       iteration. The top-level step of ``make lint-64`` therefore runs
       without that warning, and ``make elab-64`` judges loops across units
       instead. It finds none.
   * - Credits returned past the counter wrap known only by estimate
     - The ports show no count of returned credits. More than 5,000
       returned credits of one (source, output, class 3) in
       ``harness-hold-return-wrap`` is an estimate from the sweep rule and
       126 counted returns. At cap 128 the test cannot show at the ports
       that the class-3 cells were credited, and relies on
       ``harness-hold-return`` for that.
   * - ``harness-starvation`` and ``harness-return-wrap`` fire no hold return
     - On the RTL with the age override no hold return fires in them. The
       likely cause, not checked, is that the override grants the class-3
       flow in the slots that class 0 leaves. ``harness-hold-return`` and
       ``harness-hold-return-wrap`` now return held credits at the top
       (11 and 126 returns on the 16-port coverage build, cover point
       ``cp_hold_return``).
   * - ``harness-lone-flow`` does not show a hang without the age override
     - The test passes, but no background at the ports can be shown to keep
       every VOMQ of OM 1 at two cells or more. The outputs of an OM credit
       at most n cells per slot, which is the VOMQs' service rate, and the
       background ports obey the same second-flow rule and holds as the lone
       port, which pull the VOMQs toward one cell or none. Full-rate
       backgrounds in classes 1 and 3, class 1 alone, and classes 1 to 3 left
       the class-0 lone flow's mean gap at 23.5 to 36.4 cycles, with 6 to 23
       percent of gaps long enough for an override grant (seed 1, 16 ports).
       Its gap bound (614 and 630 cycles) includes the next cell's VOMQ and
       OM waits. ``make unit-slot_alloc`` fails without the override.
   * - Allocator wait bound not proved
     - ``make formal`` runs ``grant_bound`` task ``override`` to 76 cycles,
       which checks that a designated pair with room is granted but cannot
       reach the wait bound (a count past it first shows at step 108 in
       class 0 and 116 in classes 1 to 3, because ``AGE_TICK`` is 16 slots).
       Task ``bound`` (118 cycles) is outside ``make formal``. abc bmc3 had
       not decided step 108 after 13 minutes and abc pdr was stopped
       undecided after 5 minutes. With the override removed, ``bound``
       fails at step 108. ``grant_bound_sim`` never reaches a designation,
       so it checks readiness, counting and alignment only. The step fields
       of the count report are zero in ``fv_grant_bound`` and
       ``fv_vomq_cons``, so the proofs do not cover the held-flow rule of
       the allocator.
   * - Depth of the VOMQ and OM proofs
     - ``vomq_bank``, ``vomq_cons`` and ``om_full`` are bounded at 30, 44 and
       24 cycles (``make formal``). abc pdr and k-induction did not finish in
       5 to 15 minutes, so departures from a full VOMQ and a full OM buffer
       are covered by the simulation runs only. A planned read that does not
       pop its address queue shows only beyond 24 cycles, and the OM
       simulation run catches it through ``a_plan_not_missed``. Order at the
       output follows from ``vomq_cons`` and ``om_full`` together, with the
       refined hold rule modelled in the wrapper (``fv_hold_admits`` in
       ``fv_hold_rule.svh``), not taken from ``msf_isched_elig``. The
       deliberate fault of the test plan was run on the former
       ``fv_hold_slots`` and has not been run on ``fv_hold_admits``.
   * - ``om_full`` counterexamples have no trace
     - With the bank interface of ``msf_om`` read by hierarchical reference,
       SymbiYosys stops with an internal error while it writes the abc bmc3
       trace. A failure is still recorded as ``fail``, and rerunning the
       task with smtbmc (yices) names the assertion.
   * - OM bank proofs undecided
     - In ``dv/formal/om_bank``, ``tight`` (2 rows, failure expected) found
       nothing within 24 cycles in 30 minutes and ``headroom_prove`` was
       undecided after 15 minutes. Both run by hand, outside ``make formal``.
   * - OM read-slot clash reached only by force
     - A write whose only usable banks are reserved for its planned slot
       takes one, and its output leaves the plan. No unforced run reached
       it (the hostile phase of ``make unit-om``). The forced clash phase
       exercises it, and ``clash_cover`` in ``dv/formal/om_bank`` was
       undecided after 20 minutes.
   * - Cover points missed
     - ``cp_vomq_full`` and the nine error-event points are listed in
       ``dv/coverage/missed.tsv``, because no test in ``make test`` reaches
       them or no error is injected at the top level. ``cp_full_drop`` is hit
       by ``harness-full-drop`` (32 hits in ``make coverage`` of
       ``.ci/run`` on commit 3f51264).
       ``cp_vomq_full`` (a VOMQ at its limit of 32) was hit by ``harness-
       random`` before the refined hold and the vector plane. Its directed
       test ``harness-vomq-full`` loads all 256 flows of one OM at 16 ports
       and stalls its outputs, and reaches a depth of 16. Holds of 1 + k q
       slots keep the mean VOMQ depth of a fully loaded OM below about 16
       (Verification, section Full VOMQs), which bounds the mean and does
       not prove that 32 cannot be reached. ``make unit-slot_alloc64``
       drives VOMQs to 32 and checks that no grant goes into a full one.
   * - ``msf_isched_elig`` needs k of 4 or more
     - The hold steps assume at most one step between the report and pick
       views, so ``CFG_PROOF`` (k = 2) cannot build the eligibility block,
       and the hold states are simulated at ``CFG_16`` and ``CFG_64`` only.
   * - The key test of the refined hold is not model-checked
     - At k = 2 the test T' + k q > L decides only from a VOMQ depth of 4,
       and that search (``pipeline_key_test``) did not end in ten minutes.
       ``pipeline_order`` of ``make model`` checks the rest of the refined
       hold with the xor rotation, and ``pipeline_hold_empty`` fails as
       expected when held flows are admitted at q' = 0.
   * - Mutants M04, M13, M15, M33 and M35 survive and are proved equivalent
     - CI records them as known failures. ``make mutant-proofs`` (outside CI)
       proves them equivalent at ``CFG_16`` and ``CFG_64``, and M15 at every
       data width from 1 to 128 (``dv/mutants/waivers.tsv``).
   * - Mutants M21 and M34 are waived
     - M21's added loop passes read outside a vector. A simulator takes the
       else branch, so no test can kill it, and eqy leaves
       ``err_new_ev_q`` and ``err_new_idx_q`` unproved. M34 sets a flag in
       the one phase in which nothing reads it, so it shows only if the slot
       phase stops alternating, and the equivalence passes cannot show that
       without a constraint on the phase input.
   * - Plane ends at small k
     - The ingress scheduler unit test runs every case at ``CFG_64`` and at
       ``CFG_16`` (k = 4, ``make unit-ingress_sched16``). The credit
       scheduler unit test runs at ``CFG_64``, and its lane stores also at
       k = 2 and 4 (``tb_lane_store_case`` of ``make unit-credit_sched``).
       Every other case of the credit scheduler at k = 4 runs only through
       the 16-port harness. The port's values last sent at k = 2 and the
       credit scheduler's hazards at k = 2 outside the lane stores rest on
       argument.
   * - Credit apply at k = 2
     - At k = 2 the credit scheduler applies both fields of a request word
       in one cycle, because the port's row is read again two slots after
       its word arrives. That build is neither timed at 480 MHz nor run by
       any test.
   * - Directed tests of the revision review
     - Rows P2, P3 (per-port reset), P5 (fault injection into a port's
       returned counter), P7 (a lane bit forced at the top) and P8 (a lane
       stuck at zero at the top) name tests that are planned and not
       written. The unit tests of both plane ends inject single-bit,
       double-bit and all-zero words.

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Return to the plan only with an empty queue
     - An output that leaves its plan issues no credits until its OM queue
       is empty, so every stall longer than its egress queue covers (about
       20 slots) costs it about one credit loop of output beyond the stall
       (review row B3). The egress-paced credits keep ports whose ready is
       drawn at random in every cycle on their plan, but a port whose ready
       comes in long on and off periods, such as 100 slots each, runs at
       about 0.6 of its egress rate in a model of one output, and no
       harness run measures it. The architecture asks for a return before
       the queue is empty. It is not built, because the late cells would
       have to be planned again into free read slots, which the reservation
       window and the bank rule do not provide.
   * - Return bound of the credit scheduler
     - The OM status does not name the source of a freed cell, so ``RET``
       and ``IRET`` are bounded by the output's outstanding count, not by
       the open count O(s,d) of the revised plane chapter. A faulty port can
       return credits that other sources hold and push the output past its
       cap (review row P5), and the lanes of one cycle are checked
       separately.
   * - Rejoin lead not taken or lost
     - An output takes the rejoin lead only when it returns to its plan
       after a stall of 8 slots since its previous return, and with no cell
       arriving in the slot of the return. A return after a clash, or a lead
       lost because a cell credited before the stall arrives first and new
       credits follow more than 4k slots later, leaves the output without
       standing cells, and it can lose single slots again after a long stall
       as before the lead. This comes from reasoning and was not run.
   * - Rejoin lead without a review row
     - The rejoin lead of the OM changes when an output plans its first
       cell after a return to the plan. Its argument is in the OM unit
       chapter, and it is checked by ``make unit-om``, the ``om_cons``
       proof wrapper with its wait bound widened by 4k slots, and the
       harness runs, but it has no row of its own in the design review
       table, and it was not attacked with concrete cases before it was
       built.
   * - Delay after a stall
     - The first cells after a return with the rejoin lead wait up to 4k
       slots longer (64 cycles at 64 ports), so a cell reaching an output
       that has just returned from a stall can exceed the 80-cycle
       zero-load latency. The latency figures are measured without a stall.
   * - Share counts after lost cells
     - A cell dropped in the OM, failing the egress header check or lost at
       an egress reset leaves its source's share count too high. The counts
       of an output clear only after it has had nothing outstanding for
       four slots, which under load or with parked idle credits may not
       happen. The source is then served on every eighth grant of its class
       only, within 8 P grants (``make unit-credit_sched``, leaked-count
       case, at most 159 grants apart against the bound of 512). Counting
       at the OM read would need the source stored with every OM row. Port
       restart, which would clear a source's counts, is not built.
   * - Share of 1 and share under egress backpressure at 64 ports
     - The throughput patterns, the latency, the isolation and
       ``harness-egress-hold`` ran at 64 ports with the share of 8 after
       reset (review rows S1 and S8). No harness run uses a share of 1.
   * - Stale allowance at k of 4 and below
     - In ``CFG_16`` the allowance read for a ``REQ`` check can be one
       snapshot old, which loosens the check of an absolute requested value,
       and a budget top-up can miss the latest request word, which delays a
       credit.
   * - Metered credits at the port
     - Granted credits reach the eligibility block through a meter that
       hands over one VOQ's whole count per slot, because the block takes one
       credit add per slot. When every VOQ of the port has a change pending,
       a credit can wait up to NV + 2 = 258 slots, beyond the loop bound of
       the revised plane chapter. No test reaches that case.
   * - Allocator wait bound behind full VOMQs
     - The age override never lifts the VOMQ limit, so decisions in which a
       port's designated pair meets a full VOMQ fall outside the bound. At
       64 ports the credit cap prevents 35 consecutive full meetings unless
       voids fill the difference. At 16 ports all 16 VOMQs of an OM can be
       full, and the wait then depends on the credit schedulers.
   * - Flow-level wait bound argued only
     - The per-flow bound (464 and 592 decisions at 64 ports) follows by
       argument from the port's round-robin pick. No test checks it.
   * - Fixed allocator constants
     - The lone-flow fallback limits (a VOMQ of at most one cell, three
       flows at the port), ``HOLD_DEPTH`` of 2 and the age tick of 16
       decisions are constants chosen from the performance model, not
       registers.
   * - Credit budget per (class, source) in the credit scheduler
     - A budget holds 15 credits. A heavy flow mixed with many light flows
       from one source can wait for its top-up. No test covers it.
   * - Plane tables without SECDED
     - The counter stores of the credit scheduler and of the port's plane
       blocks (copies, values last sent and metered counts) have no SECDED.
       The far-end copies are repaired by absolute words, but the allowances
       and values last sent are not.
   * - Fatal state errors in the ingress scheduler
     - An uncorrectable error in the credit tables or the release calendar
       of ``msf_isched_elig`` is counted as ``FATAL``, but the port keeps
       admitting and scheduling cells on the data as read, because the flush
       that takes a port out of service is not built.
   * - Ingress events merged by OR
     - The ingress merges the events of its receiver, VOQ manager and
       scheduler by OR, and the scheduler reports its code errors once per
       cycle, so two events of one kind in one cycle count once.
   * - Idle-use order asserted against itself
     - ``a_iuse_before_ret`` of ``msf_isched_req`` checks the picker's
       priority against the signal that the picker uses, so it can only catch
       a fault in the priority itself. ``make unit-ingress_sched`` checks the
       order independently in every meeting.
   * - Correction counts at the VOQ manager
     - Corrections of several words in one cycle are queued in a counter
       that saturates at 15, so a burst of corrections can be undercounted.
   * - Phase copies after a per-port reset
     - ``msf_voq_mgr`` keeps its own copy of the slot phase from reset
       (assertion ``a_phase_copy``). A per-port reset must release it in
       phase 0 or resynchronize it.
   * - OM buffer rows
     - Each bank holds 113 rows (1,808 for 1,024 credited cells), the least
       for which the counting argument of the OM unit chapter shows every
       write finds a bank, about 77 percent more cell memory than 64 rows.
       ``msf_pkg`` still gives ``om_bank_rows`` as 64, and ``msf_om`` uses
       the larger of that field and the bound.
   * - OM reservation window in flops
     - ``msf_om_resv`` keeps 2,880 flops at ``CFG_64`` (a window of 128 +
       2 m + 4 + 4k slots, with the rejoin lead), because eight lookups and up to
       sixteen bit sets per slot at unrelated plans fit no RAM wrapper.
   * - RAM macro models
     - The macro simulation models assume that read data holds through
       writes and idle cycles; a real SRAM without an output latch would
       need a hold register in the wrappers. The platform's fake macros are
       characterized at the typical corner only, so their timing is the same
       at WC and BC. ``msf_om_data`` keeps a 3 x 2,572-bit delay line as an
       unpacked array, which the flow's memory-size check may refuse.
   * - Kept hierarchy in synthesis
     - ``make synth`` keeps the hierarchy at unit boundaries, so constants
       are not propagated into a leaf, and a leaf whose parameters differ
       is synthesized once per variant. The ``ram_macro`` summary lines
       count a RAM once per distinct module, not per instance.
   * - Size of the Clos core
     - Each crossbar and crossbar slice registers its own select, which
       added 57,030 cells and 4,570 flops to ``msf_clos_core`` (1,548,536
       cells, ``make synth-unit-msf_clos_core``, mapping step), and
       synthesis builds eight distinct modules of each slice width because
       their select reset values differ. The 96-bit lane slice grew by
       1,125 cells, and the cause has not been analysed.
