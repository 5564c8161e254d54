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
   * - Throughput of many flows into one OM and of hot spot at 64 ports
     - Flows into one OM reach 0.7386 with 327,511 drops and hot spot 0.9894
       without drops (``make throughput``, on the RTL before the eligibility
       tables, the output module leaves and the age override), against
       1.0000 in the reference model. The plane carries one counter per
       message and meets each OM every k slots, which limits the credit rate
       per port and OM. The vector words of the revised plane chapter give
       0.9998 in the slot-level model (``make perf PERF_ARGS="--classes=4
       --rank=fallback --no-isolation --plane=vector"``) but are not built.
       The 16-port fabric meets the target on both patterns.
   * - Throughput of ON-OFF bursts of mean 10 and 30
     - At 64 ports 0.9819 without drops and 0.9280 with 54,330 drops (``make
       throughput``, same RTL as above), against 0.9914 and 0.9789 in the
       reference model. At 16 ports 0.9837 without drops and 0.9529 with
       5,764 drops (``make throughput MEASURE_PORTS=16``, with the age
       override and before the eligibility tables and the output module
       leaves), against 0.9890 and 0.9827. Bursts of 30 also overflow the
       reference model's 1,024-cell buffer (review finding D9). With every
       change of the revised plane chapter the slot-level model gives 0.9862
       and 0.9187 with 87,920 drops at 64 ports, so the loss of bursts of 30
       is not the buffer alone (review row P11).
   * - Throughput of diagonal traffic in the slot-level model
     - The harness's unbalanced pattern meets the target at 64 ports
       (1.0002, ``make throughput``), but the slot-level model's diagonal
       pattern with four classes gives 0.9484 with drops as built and 0.9758
       with 23,844 drops with the revision (``make perf``). The two patterns
       are not the same traffic, and the difference is not explained.
   * - Throughput of the permutation IP(i,s) to OP((i - s) mod k, s) and of
       the transpose IP(i,s) to OP(s,i)
     - Not figures of the requirements. The permutation runs at 0.2391 with
       956,249 drops at 64 ports (``make throughput``) and 0.6917 at 16
       ports. Every rotation of the form (s + t + f + g(i)) gives one of the
       two a single diagonal of central points for a whole frame. The
       rotation (s + t + (f xor i)) of the revised plane chapter has the best
       worst case in the model (permutation 0.8495, transpose 0.5055) and is
       not built.
   * - ``make synth`` timing of ``msf_voq_mgr`` and ``msf_credit_lane``
     - ``msf_voq_mgr`` misses 480 MHz by 320 ps from ``tb_i`` to
       ``corr_cnt_q`` through 32 cells, with its RAMs built from macros
       (``make synth``). ``msf_credit_lane`` missed by 614 ps from
       ``om_idx_i`` to ``rr_ptr_q`` in ``make synth`` on the RTL before its
       lane-boundary registers, and meets by 39 ps after them in ``make
       synth-block BLOCK=msf_credit_lane``, which uses the same SDC.
       ``make synth`` has not been rerun on it.
   * - Leaf budget of ``msf_stats`` and ``msf_clos_xbar``
     - 99,706 and 54,006 cells (``make synth``) against about 40,000, so
       neither can be laid out alone.
   * - Margin of the OM allocation chain
     - ``msf_om_alloc`` meets 480 MHz by 119 ps register to register, four
       lane picks in series (``make synth-block BLOCK=msf_om_alloc``).
       Earlier runs of the same path gave 16 to 76 ps, and the figures come
       from synthesis without wires.
   * - CI time
     - ``.ci/run`` builds every unit test and the 16-port harness with
       coverage, runs the mutants, the proofs and the coverage report. It took
       1,512 s on a fresh clone with an empty HOME on an eight-core machine
       (``make -k -j4 JOBS=2``), and its time on a two-core machine has not
       been measured against the half-hour aim. Coverage adds about
       47 percent CPU to the harness build and about 1.8 times to its run
       time. ``make formal`` alone took 6 minutes 52 seconds to 9 minutes
       19 seconds on a loaded host (``make -j2 formal JOBS=2``).

Not built
---------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Revised request and credit plane, refined hold-down and IM rotation
       (s + t + (f xor i))
     - Specified in the revised plane chapter, checked in the slot-level
       model and, for the plane words and the restart handshake, in the plane
       Murphi model. The RTL still sends one counter per message, holds a
       flow until T + 1 + k q, and uses (s + t + f). The vector words need
       more credited-count updates per cycle in the eligibility block and a
       new organization of the OM's counter store (review row P9), and the
       refined hold needs the depth-step report in the eligibility block and
       the allocator.
   * - Packet build (screening, segmenting with a release timeout,
       reassembly, multicast with 1,024 groups)
     - Later release. Whole-packet credits are needed first (review case R2).
   * - Port health: per-port disable with drain and flush, stall watchdogs,
       per-port reset under traffic
     - Later release. The restart handshake is specified for the revised
       plane and the model finds two faults in it (below). Until then
       ``rst_ni`` is the only reset.
   * - Error injection into memory arrays at the top level
     - Later release. Unit testbenches inject errors through the RAM
       models instead, so the dropped idle-credited cell of the plane model
       is covered by ``make unit-ingress_sched`` (idle drop) and
       ``make unit-credit_sched`` (idle return), not at the top. The nine
       error-event cover points are missed for this reason.
   * - Layout of every unit and of the 16-port fabric
     - ``make pnr-unit UNIT=msf_isched_launch`` passes. The run of
       ``msf_credit_out`` was killed for lack of memory in detailed routing,
       and no other unit has been laid out. The 16-port fabric is too large
       for a flat layout on this machine.
   * - ``make synth`` of nine units and the 16-port fabric
     - ``msf_clos_core``, ``msf_slot_alloc``, ``msf_ingress_sched``,
       ``msf_om``, ``msf_credit_sched``, ``msf_isched_elig``, ``msf_om_ctrl``,
       ``msf_om_data``, ``msf_om_alloc`` and the fabric did not finish in the
       time available. The last four have block figures from ``make
       synth-block`` (doc/timing.rst).
   * - ``make gate``
     - Not run, because the 16-port netlist did not finish. Its testbench
       (``dv/gate/tb_gate.sv``) held ``rst_ni`` low from time zero, so with
       random initial state the assertion ``a_idle_zero`` of
       ``msf_isched_req`` fired at the first edge in a run on the RTL. It now
       drops the reset before the first edge, and that version has not been
       run.

Tests failing or not run
------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - 64-port top-level set, lint and elaboration
     - The RTL of this release has not run at 64 ports. ``make
       harness-all-pairs-64`` and the measurement targets last ran on the RTL
       before the eligibility tables, the output module leaves, the age
       override and the plane counterexample fixes. With the eligibility
       state in tables, ``msf_ingress_sched`` verilated alone at ``CFG_64``
       generates 12.3 MB of C++ (16.8 MB before) and ``msf_isched_req``
       (6.6 MB) is now its largest part, but the 64-port model has not been
       built. ``make lint-64`` and ``make elab-64`` have not completed.
   * - No credit-hold return at the top level
     - On the RTL with the age override no hold return fires in
       ``harness-starvation`` or ``harness-return-wrap`` (cover point
       ``cp_hold_return`` missed in ``make coverage``). Both tests pass, but
       neither now exercises the return of held credits, nor a return past
       the counter wrap. The likely cause, not checked, is that the override
       grants the class-3 flow in the slots that class 0 leaves. The hold
       cases of ``make unit-ingress_sched`` and the bound wrap case of
       ``make unit-credit_sched`` still cover the two rules at unit level.
   * - ``harness-lone-flow`` does not show a hang without the age override
     - The test passes, but its background cannot hold every VOMQ of OM 1 at
       two cells or more, because each output issues one credit per slot.
       The lone flow is mostly granted from empty VOMQs (mean gap 24 to 32
       cycles), so the scenario of the slot allocator chapter (section "Wait
       bound") is not reached at the top. Its gap bound (614 and 630 cycles
       at 16 ports) includes the VOMQ and OM waits of the next cell, so it
       allows override grants about four times slower than the specified
       bound. The unit test ``make unit-slot_alloc`` does fail without the
       override.
   * - Allocator wait bound not proved
     - ``make formal`` runs ``grant_bound`` task ``override`` to 76 cycles,
       which checks that a designated pair with room is granted but cannot
       reach the wait bound (a count past it first shows at step 108 in
       class 0 and 116 in classes 1 to 3, because ``AGE_TICK`` is 16 slots).
       Task ``bound`` (118 cycles) is outside ``make formal``. abc bmc3 had
       not decided step 108 after 13 minutes and abc pdr was stopped
       undecided after 5 minutes. With the override removed, ``bound``
       fails at step 108. ``grant_bound_sim`` never reaches a designation,
       so it checks readiness, counting and alignment only.
   * - Depth of the VOMQ and OM proofs
     - ``vomq_bank``, ``vomq_cons`` and ``om_full`` are bounded at 30, 44 and
       24 cycles (``make formal``). abc pdr and k-induction did not finish in
       5 to 15 minutes, so departures from a full VOMQ and a full OM buffer
       are covered by the simulation runs only. A planned read that does not
       pop its address queue shows only beyond 24 cycles, and the OM
       simulation run catches it through ``a_plan_not_missed``. Order at the
       output follows from ``vomq_cons`` and ``om_full`` together, with the
       hold rule modelled in the wrapper (``fv_hold_rule.svh``), not taken
       from ``msf_isched_elig``.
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
     - ``cp_hold_return``, ``cp_full_drop`` and the nine error-event points
       are listed in ``dv/coverage/missed.tsv``, because no test in ``make
       test`` reaches them or no error is injected at the top level.
   * - Hold states set directly by a pick
     - The pick-only hold states that a pick sets when k q is 1 or 2 occur
       only at k = 2. ``CFG_PROOF`` is not simulated, so
       ``make unit-ingress_sched`` reaches those states only through
       calendar releases.
   * - Mutants M04, M13, M15 and M21
     - Survive their unit tests and are waived in ``dv/mutants/waivers.tsv``.
       M15 is proved equivalent by eqy at a data width of 64 and M13 at the
       proof size (``make mutant-proofs``, outside CI); the other sizes rest
       on argument. M04's proof runs out of its 4 GB cap at ``CFG_64``, so
       it rests on argument. M21 adds reads outside a vector: a simulator
       reads them as zero or unknown and takes the else branch, so no test
       can kill it, but eqy treats them as free values and shows the
       synthesized mutant different.
   * - Synthesis of the whole slot allocator
     - ``make synth-block BLOCK=msf_slot_alloc`` was killed for lack of
       memory after the age override. The occupancy loop across slices has
       not been timed again. The slice and port figures were measured.
   * - Directed tests of the revision review
     - Rows P1 to P4, P6 and P8 to P10 of the design review name tests that
       are planned and not written, and the idle-use-first order of the port
       has only its assertion (``a_iuse_first`` in ``msf_isched_req``).

Protocol counterexamples
------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - A port restart never completes
     - ``make model`` (``plane_port_reset``). The ``CLEAR`` word carries the
       toggled epoch, and the OM discards a word of another epoch while the
       restart is open, so it never clears or answers ``CLEARED``. Taking a
       ``CLEAR`` word of the other epoch at an OM in ``STOPPED`` passes in
       the model (``plane_restart``).
   * - A credit word lost just before a port restart leaks a credit
     - ``make model`` (``plane_restart_loss``). A park or grant lost before
       ``STOPPED`` is repaired only by an absolute value that arrives after
       the port returned its credits or after the toggle, and the OM clears
       its counters with the credit still outstanding. A lost absolute
       returned word during the rotation wait leaks the same way (by
       reasoning, its run did not finish in five minutes). Freeing at
       ``CLEAR`` what the OM issued that neither came back nor arrived passes
       in the model with one cell only (``plane_restart_reclaim``).
   * - A lane stuck at zero reads as idle
     - By reasoning. The all-zero word is a valid codeword and is taken as
       idle, so a dead or reset port's lane counts no plane error and an OM
       waiting for its ``STOP`` or ``CLEAR`` waits silently (review row P8).
   * - The refined hold is not model-checked
     - ``make model`` (``pipeline_order``) checks the release slot
       T + 1 + k q as built, not the ``HOLD_DEPTH`` refinement.

The former counterexamples ``plane_return_race`` and ``plane_bound_wrap``
are gone: the port sends a pending idle use first, and the OM bounds a
return by the output's outstanding count (``make unit-credit_sched``, cases
return race and bound wrap).

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Return bound of the credit scheduler
     - The OM accepts a returned change up to the output's outstanding
       count. A faulty port can therefore return credits held by other
       sources and push the output past its cap (review row P5), until the
       OM status names the source of a freed cell.
   * - Plane receivers discard corrected messages
     - A message with a single-bit error is discarded, not corrected, so a
       lane bit stuck at one value blocks every absolute message that needs
       it, and a change lost before the fault is never repaired (review row
       P7).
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
       flows at the port) and the age tick of 16 decisions are constants
       chosen from the performance model, not registers.
   * - Credit budget per (class, source) in the credit scheduler
     - A budget holds 15 credits. A heavy flow mixed with many light flows
       from one source can wait for its top-up. No test covers it.
   * - Plane tables without SECDED
     - The counter tables of the credit scheduler and of ``msf_isched_ctr``
       and ``msf_isched_req`` (``msf_isched_table``) have no SECDED. The
       far-end copies are repaired by absolute messages, but the allowances
       and last-sent values are not.
   * - Fatal state errors in the ingress scheduler
     - An uncorrectable error in the credit tables or the release calendar
       of ``msf_isched_elig`` is counted as ``FATAL``, but the port keeps
       admitting and scheduling cells on the data as read, because the flush
       that takes a port out of service is not built.
   * - Ingress events merged by OR
     - The ingress merges the events of its receiver, VOQ manager and
       scheduler by OR, and the scheduler reports its code errors once per
       cycle, so two events of one kind in one cycle count once.
   * - Correction counts at the VOQ manager
     - Corrections of several words in one cycle are queued in a counter
       that saturates at 15, so a burst of corrections can be undercounted.
   * - OM buffer rows
     - Each bank holds 113 rows (1,808 for 1,024 credited cells), the least
       for which the counting argument of the OM unit chapter shows every
       write finds a bank, about 77 percent more cell memory than 64 rows.
       ``msf_pkg`` still gives ``om_bank_rows`` as 64, and ``msf_om`` uses
       the larger of that field and the bound.
   * - OM reservation window in flops
     - ``msf_om_resv`` keeps 2,368 flops, because eight lookups and up to
       sixteen bit sets per slot at unrelated plans fit no RAM wrapper.
   * - RAM macro models
     - The macro simulation models assume that read data holds through
       writes and idle cycles; a real SRAM without an output latch would
       need a hold register in the wrappers. The platform's fake macros are
       characterized at the typical corner only, so their timing is the same
       at WC and BC. ``msf_om_data`` keeps a 3 x 2,572-bit delay line as an
       unpacked array, which the flow's memory-size check may refuse.
