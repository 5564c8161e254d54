Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
worked concrete cases through it: operations meeting on the same state, full
queues, errors and resets in mid-operation, and the budgets. A second
reading of the plan added cases R1 to R5. Rows B1 to B5 come from the
review of the credit pacing by the egress, before its RTL changed, and
rows S1 to S12 from the review of the source share of the credit
schedulers, before its RTL was written. Rows F1 to F6 come from the review
of the release 2 plan, before its specification, rows T1 to T6 from the
review of the time base revision, and rows A1 to A4 from the review of the
allocator's ranking among VOMQs of equal occupancy, before its RTL changed.
Row A5 gives the in-flight follow at ports with one OM, and rows A6 to A9
come from the review of that rule before it was taken into the design.
Row H1 records a fault of the credit scheduler seen at the ports of the
16-port fabric and the rule that mends it, and rows H2 to H4 come from the
review of that rule before its RTL was built. Row H5 records the same
fault with several starved ports. Rows H6 to H21 come from three reviews
of its mend, a bound on what stale sources hold together, before its RTL
was taken into the design, and row H22 from its unit test. Row H23
records the same fault with starved ports that still launch now and then,
and rows H24 to H29 come from a review of its mend before it was taken
into the design. Each row gives the failing case, its
severity, the fix now in the design or the reason for none, and the test or
run that covers it. A covering entry marked *planned* names a test that
is written down in the test plan but not yet run, and the known-issues list
carries it.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - With the IM rotation (s + t) the central points split into k diagonal
       groups, and the permutation IP(i,s) to OP((i - s) mod 8, s) runs at
       one eighth of line rate.
     - critical
     - IM rotation (s + t + f) with the frame number f, so every input
       visits every central point. This is not enough: in a frame all inputs
       bound for one OM share one diagonal of central points, a VOMQ takes
       up to k cells in one frame, and the hold of 1 + k q slots then
       throttles each single flow. The rotation (s + t + f + i) lifts this
       permutation to 0.91 but drops the transpose IP(i,s) to OP(s,i) to
       0.24, and every rotation of that family has such a permutation. The
       miss is listed.
     - ``make perf`` (permutation 0.24 of offered, still open);
       ``make throughput`` (permutation 0.69 at 16 ports, still open); the visit assertion in
       ``msf_clos_core`` and ``make unit-clos_core``
   * - D2
     - Letting a cell enter a fuller VOMQ whenever its departure still
       follows its predecessor's ratchets VOMQ depth and throughput falls to
       about 0.71 of offered at uniform 0.98.
     - critical
     - Reference hold-down per flow at the port, release slot t + 1 + k q
       from the exact q of the grant; the allocator takes the shortest VOMQ
       within the chosen class. A pair with one launchable flow enters only
       an empty VOMQ, or one of at most one cell when the port has three
       launchable flows and no pair passes the first rule.
     - ``make perf``; ``make throughput``; ``make unit-slot_alloc``;
       ``make unit-ingress_sched`` (hold check); harness order check
   * - D3
     - The allocator's count arrives a few slots after a grant, so a pair
       with two cells could be granted three times, and a flushed or
       header-error cell left a phantom in the allocator's VOMQ count.
     - critical
     - Grants in flight are subtracted. A grant with no launchable cell
       launches a void that keeps its VOMQ entry and is discarded at the
       OM.
     - ``make unit-voq_mgr`` (header error between enqueue and dequeue);
       ``make unit-ingress_sched`` (bad status between count and grant);
       ``msf_occ_check`` assertion in every top-level run
   * - D4
     - An idle credit used by a class-1 cell was also requested, so the
       output granted a second credit with nothing behind it, and the
       output's credits were stranded.
     - critical
     - Cells sent on idle credits are not requested. The use travels in the
       idle-used counter per (source, output), which is resynchronized.
     - ``harness-idle-class``; outstanding-credit assertion in
       ``msf_credit_sched``
   * - D5
     - A double-bit header error left a cell's output unknown, a lost
       returned message or a port reset leaked credits, and an output could
       hang.
     - critical
     - Routing fields stored twice under separate SECDED, so a dropped cell
       always returns its credit. Every cumulative counter is covered by the
       absolute-value resync.
     - ``make unit-common`` (header copy fallback); ``make model`` (plane
       model with message loss); ``make unit-credit_sched`` (lost messages
       repaired). Injection at the top level is *planned*.
   * - D6
     - One flipped bit in the ingress link memory redirected a VOQ's list
       into another VOQ: a wrong-port delivery, a repeated cell and two cells
       lost.
     - critical
     - SECDED on every pointer and state memory. Every dequeue checks
       destination and class against its queue. The egress drops repeated
       or old sequence numbers.
     - ``make unit-voq_mgr`` (mismatch and state-memory injection);
       ``make unit-om``; ``make unit-egress`` (repeat and old numbers).
       Injection at the top level is *planned*.
   * - D7
     - An output whose egress stalled for a few slots left the plan and
       never came back under load, running at about 57 percent.
     - major
     - While off the plan the output's credit scheduler issues no credits
       until its queue empties, then the output plans again.
     - ``make unit-om`` (stall and release under load);
       ``harness-egress-stall``
   * - D8
     - With the cap at 32, idle credits parked at 32 sources that never used
       them stopped a 33rd source's flow; lowering the cap did the same.
     - major
     - Idle credits at most half the cap. A port returns an idle credit
       unused for a programmable time while its output is starved.
     - ``make unit-credit_sched`` (cap 32); ``harness-credit-cap32``;
       ``harness-cap-change``
   * - D9
     - ON-OFF bursts of mean 30 at 0.98 load need more than the 1,024-cell
       ingress buffer even in an ideal output-queued switch.
     - critical, conflict in the requirements
     - None within the required figures. The harness reports the fabric and
       the reference model side by side, and a miss is listed.
     - ``make throughput`` (bursts of 30, both figures)
   * - D10
     - Full-size units far exceed what the flow routes in an hour.
     - major
     - Leaf modules under about 40,000 cells: the allocator in k slices, the
       VOMQ bank per central point, the OM in a bank-side and a control
       block.
     - ``make synth-block`` per block (doc/timing.rst: the allocator slice
       is about 30,000 cells, the OM bank allocator 125,000, over the
       budget and listed); ``make synth`` and ``make pnr`` are *planned*
   * - D11
     - Eight sequential emptiest-bank picks take about 10 ns against a
       4.16 ns slot.
     - major
     - Banks ranked from the previous slot's counts, then a find-first chain.
     - ``make unit-om``; ``make synth-block BLOCK=msf_om_ctrl`` meets
       480 MHz by 21 ps with the allocator inside, and the allocator alone
       misses by 100 ps on its input budget (listed).
   * - D12
     - One VOQ state table would need an enqueue, a launch, a credit update
       and a request update every slot, four read-modify-writes against two.
     - major
     - Per-field 1R1W tables, each with at most two read-modify-writes per
       slot.
     - ``make unit-voq_mgr`` and ``make unit-ingress_sched`` (all four on one
       VOQ in one slot)
   * - D13
     - A cell reaching VOMQ(r,p,j) in its own service slot would count the
       departing cell and overstate q by one.
     - minor
     - Within a slot the VOMQ is served before the arrival is counted.
     - ``make unit-slot_alloc``; ``make model`` (pipeline model)

Second reading of the plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A port starved by strict priority collects credits for a class-3 VOQ
       that it never launches, and after about 2,048 slots holds the whole
       cap of an output that 15 other inputs are waiting for.
     - major
     - A port returns the granted credits of a VOQ whose credited head has
       not launched for ``CREDIT_HOLD_TIME`` slots and requests them again,
       so the output serves the other sources meanwhile.
     - ``harness-hold-return``, ``harness-hold-return-wrap``,
       ``harness-hold-return-held``, ``harness-starvation``; ``make
       unit-ingress_sched`` (hold case)
   * - R2
     - Cell-by-cell credits interleave jumbo packets of 144 cells, so the
       packet build would need a reassembly memory far beyond the cap.
     - major, packet build
     - Not built in the cell build. The packet build must request and grant
       whole packets per (output, class) and size reassembly for the open
       packets that allows.
     - test plan of the packet build
   * - R3
     - A per-port reset restarts the port's cumulative counters while the
       OMs keep theirs, so an absolute message reads as a huge return, and
       new cells can overtake old ones held in VOMQs.
     - major, per-port reset
     - Receivers clamp every change to what the sender could have done, so
       no output issues beyond its cap. Per-port reset is not built; it
       needs a drain and counter handshake at both ends before traffic
       restarts.
     - ``make model`` (port reset in the plane model); per-port reset test
       is *planned*
   * - R4
     - Counting cells rather than flows lets the allocator grant a held
       flow again in the slots before the hold reaches the report, so bursts
       make voids that deepen the VOMQs.
     - major
     - Ports report launchable flows as well as cells, and the allocator
       subtracts its grants with q of one or more from the flows.
     - ``make unit-slot_alloc`` (held flow in flight); void counts in
       ``make throughput``
   * - R5
     - An idle credit returned on a timeout is never parked again, or a
       flushed cell's returned credit parks a second one, and later lone
       cells miss the latency target.
     - major
     - A separate idle-returned counter per (source, output) in the resync
       set. An idle credit is returned only while its output reports itself
       starved, so a quiet fabric keeps its idle credits.
     - ``make latency`` (after a quiet period longer than
       ``IDLE_RET_TIME``)

Revised plane, hold-down and schedule
-------------------------------------

The vector plane, the refined hold and the rotation (s + t + (f xor i)) of
the revised plane chapter were reviewed before their RTL was built. The rows
name the test that covers each case. A test marked *planned* does not exist
yet, and the known-issues list carries it.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - The allocator text still read the central point as (s + T + f) mod m
       while the cell path uses (s + T + (f xor i)) mod m. For i other than 0
       the allocator then counts the wrong VOMQ, a flow is released on a key
       that is too early, and its next cell leaves seven slots before its
       predecessor.
     - critical
     - The allocator reads ``im_to_cim(i, s, T)``, so the row of each slice
       depends on its IM, in the RTL as in the text.
     - ``make model`` (``pipeline_order``, and ``pipeline_alloc_row``, which
       fails as expected with the allocator reading (s + T + f)); ``make
       unit-slot_alloc`` (rows per IM against the testbench's own rotation);
       ``make formal`` task ``vomq_cons`` (the allocator's q equals the
       bank's occupancy at k = 2); the 16-port harness set
   * - P2
     - A credit word lost just before a port restart leaves a credit that
       the port never returns, and the OM keeps it outstanding after
       ``CLEAR``, so every restart can take one credit from the cap.
     - critical
     - The OM keeps an open count per (source, output) and subtracts the
       restarting port's residue from the outstanding counts once the
       port's queued cells have left.
     - ``make model`` (``plane_restart_lossy``, ``plane_restart_residue``,
       and ``plane_restart_loss`` and ``plane_residue_leak``, which fail as
       expected with the fix switched off); per-port reset under traffic with
       the last credit word before ``STOP`` corrupted (*planned*, per-port
       reset is not built)
   * - P3
     - The epoch check discarded the ``CLEAR`` word itself, because it
       carries the new epoch, so the handshake could never finish.
     - critical
     - A good ``CLEAR`` word with the complement of the OM's epoch is
       accepted and its epoch adopted.
     - ``make model`` (``plane_restart``, and ``plane_port_reset``, which
       fails as expected with the fix switched off); per-port reset test
       (*planned*)
   * - P4
     - A credit-hold return that expires between a pick and its launch
       could return the picked cell's credit too, and the cell's departure
       then lowers the outstanding count a second time.
     - critical
     - The credited count falls at the pick, so a return takes only
       credited cells not yet picked, and a grant change that meets a return
       on one VOQ is added after it. The RTL already lowers the credited
       count at the pick.
     - ``make unit-ingress_sched`` (case hold pick: the hold expires 0 to 5
       slots after the pick, and the return carries only the cells not yet
       picked)
   * - P5
     - A faulty port could return credits held by other sources, bounded
       only by the output's outstanding count, and push the output past its
       cap, so that the OM buffer could overflow. The text claimed the cap
       still held.
     - major
     - ``RET`` and ``IRET`` changes of one word are bounded together by the
       source's own open count. The RTL bounds them by the outstanding
       count until the OM status names the source of a freed cell, and the
       known-issues list carries that.
     - ``make unit-credit_sched`` (a return one above the outstanding count
       is counted and discarded); fault injection into a port's returned
       counter with egress stalled (*planned*)
   * - P6
     - A key whose valid bit never clears aliases after 512 slots and holds
       a quiet flow for about 418 slots.
     - minor
     - A sweep clears the valid bit of every released key within 257 slots.
       The RTL keeps the steps left to release instead of a key, so a
       released flow stays released and nothing is compared after release.
     - ``make unit-ingress_sched`` (case hold quiet, 600 quiet slots);
       ``harness-quiet-resume``
   * - P7
     - With every code error discarded, a lane bit stuck at one value
       discards every absolute word that needs it, and a change lost before
       the fault is never repaired, so cells stay uncredited for good.
     - major
     - Single-bit errors are corrected, counted and applied at both ends.
     - ``make unit-credit_sched`` and ``make unit-ingress_sched`` (single-bit
       errors on every word of a phase, corrected and applied, and
       double-bit errors discarded); harness run with one lane bit forced
       (*planned*)
   * - P8
     - An all-zero idle word is a codeword, so a lane stuck at zero loses
       every change without a plane error.
     - minor
     - Check bits are sent inverted, every meeting carries two words, and a
       port sends an idle word while its tables clear.
     - ``make unit-credit_sched`` (an all-zero lane is counted as a code
       error); lane stuck-at-zero injection at the top (*planned*)
   * - P9
     - Banking the OM's counter tables by output gives each bank 16
       read-modify-writes per cycle, not one.
     - minor
     - The text now states the access rate (two per cycle per port lane and
       output) and leaves the store's organization open.
     - ``make synth-block`` of ``msf_credit_lane``, ``msf_credit_build`` and
       ``msf_credit_apply`` (timing chapter), and ``make
       synth-unit-msf_credit_sched`` for the whole credit scheduler, which
       meets 480 MHz
   * - P10
     - With ``resync_interval`` of 0 or 1 the loop bound is 64 slots, not 48.
     - minor
     - Both bounds are given.
     - ``make perf`` with ``--resync=1`` (largest lags 34 and 25 slots, inside
       the bounds of 35 and 27; performance model chapter)
   * - P11
     - The chosen design still misses the throughput target on bursts,
       diagonal and the permutations in its own model, and bursts of 30 lose
       far more than the reference model's 829 cells at 64 ports.
     - major
     - None in this revision. The misses are listed, and the text no longer
       puts the bursts of 30 loss down to the buffer alone.
     - ``make perf`` (performance model chapter); ``make throughput``
   * - B1
     - With tokens earned only while the egress holds at most 8 cells, a
       saturated output at ready 0.9 oscillates: pacing starts at 4 cells
       with a loop of rate-1 credits still in flight, the level passes 8,
       no token comes for a whole loop and the port then idles. A model of
       one output gave 0.67 to 0.78 of the egress rate, and at load 0.8 a
       growing backlog.
     - critical
     - A token for every drained cell at any level, so the cells between
       credit and egress stay constant while the port drains, and an egress
       queue of 24 cells with ``rdy`` falling at 20 to hold the overshoot of
       the first loop.
     - ``make unit-credit_sched`` (token count against a model every slot,
       credits follow egress rates of 30, 60 and 90 percent); the
       egress-rate runs of ``make harness-egress-sweep``
   * - B2
     - A pause of the port of 8 to 12 slots at full load pushed the level
       past the high mark and cost a whole loop of output each time.
     - major
     - Fixed with B1. The figures are stated for ready drawn at random in
       every cycle.
     - ``make harness-egress-sweep``
   * - B3
     - The output returns to the plan only with an empty queue, so a port
       whose ready comes in long on and off periods (100 slots each) runs at
       about 0.6 of its egress rate.
     - major
     - None. A return before the queue is empty would need the late cells
       planned again into free read slots, which the reservation window and
       bank rule do not provide. Listed as a known issue.
     - not covered; the sweep uses ready drawn per cycle
   * - B4
     - Several sentences of the specification claimed more than the rules
       give (cells held at the port after a stall, the level band, the
       overshoot budget against the ``rdy`` room).
     - minor
     - Corrected in the OM, egress and interface chapters.
     - none needed
   * - B5
     - The stall case did not say how the load to the held output is
       spread, and a 1% window on a randomly ready port fails by chance.
     - minor
     - The stall case spreads the load over all sources and is released to
       an always ready port, and each window is measured against its own
       ready cycles.
     - the egress hold case of ``make harness-egress-sweep``
   * - S1
     - Per-flow order with the share moving an output's credits between
       sources while a flow mixes an idle credit, held credited cells, a
       returned credit and an off-plan stop.
     - none, holds
     - None needed. The share only picks which (source, class) budget
       takes the slot's credit. Ports still launch each VOQ in order after
       the hold-down check, and the OM reads each output in arrival order.
     - the order and exactly-once checks of every harness test of ``make
       test`` at 16 ports with the default share of 8; the 64-port
       throughput and egress runs (*planned*); a run with a share of 1 is
       not planned
   * - S2
     - The expected figures came from a share that lets weighted requests
       under the share go ahead of class 0. No policy that keeps class 0
       strict had been run.
     - major
     - The policy as built, with the bounds of S3 and S4, is an option of
       the performance model and was run before the RTL. Bursts of 10 stay
       within 1% without drops on three seeds (0.9909 to 0.9923), and
       bursts of 30 fall to 0.9613 to 0.9647 (known issues).
     - ``make perf`` with ``--share-strict0 --share-owed=8
       --share-fair=8`` (performance model chapter, section "Source
       share")
   * - S3
     - At full load with weights of 1, class 1 from one source and class 2
       from 40 sources: the one source is over the share most of the time,
       so class 2 goes first whenever it is, and class 1 gets 0.26 of the
       weighted cells instead of 0.5, for as long as the load lasts.
     - critical
     - The turn picks a class with and without the share. The share pick
       goes first only while the plain pick's class is owed fewer than 8
       grants, and the turn follows the plain pick, so no weighted class
       falls more than 8 grants behind its turn.
     - ``make perf`` with ``--pattern=classpair`` (0.5000 for class 1);
       ``make unit-credit_sched`` (class pair at output 0 for 3,000 slots,
       class 1 within 25 grants of half, and a class-0 source over the
       share granted every cell)
   * - S4
     - A count left high by cells dropped in the OM, failing the egress
       header check or lost at an egress reset stays high for good: the
       clear at outstanding 0 never comes under load or with idle credits
       parked, and the source then gets no credit while any other source
       of its class group is under the share.
     - critical
     - Every eighth grant of a class takes its source from a second
       round-robin pointer over all requests, so a pending (source, class)
       is served within 8 P grants of its class. The count still falls at
       the egress take, not at the OM read, because the OM does not keep
       the source of a stored cell. The leak and a port restart, which is
       not built, are listed.
     - ``make unit-credit_sched`` (a count 20 high in class 2 and in class
       0 against 40 sources under the share, served within 512 grants of
       its class)
   * - S5
     - An output's count falls to 0 at the OM read, and the egress take of
       that cell comes about a slot later. A clear in between, then a
       credit to the same source, leaves its count one low. The sum of the
       counts is not bounded by the outstanding count.
     - major
     - The counts clear only after the outstanding count has been 0, with
       no take report, for four whole slots. The bound is the outstanding
       count plus 4, asserted while no cell is lost after the OM read.
     - ``make unit-credit_sched`` (counts against the testbench model every
       cycle, a clear with a grant in its cycle, a late take clamped at 0);
       ``a_share_bound`` in every error-free case
   * - S6
     - The order of the saturations, the clear and the three changes of a
       cycle was not given, and returns that the range check refuses or a
       take sampled once per slot would be lost or counted wrongly.
     - major
     - One sum of (clear ? 0 : count), the issue, the take and the
       accepted returns, clamped once to 0 and 255. The take is sampled in
       every cycle, and only returns that pass the range check reach the
       counts.
     - ``make unit-credit_sched`` (the model's sum every cycle, saturation
       at 255 from 300 dropped cells, a late take at 0); ``a_share_no_clamp``
       in every error-free case
   * - S7
     - Work conservation: one pending class-2 request from a source far
       over the share, and class 0 only from a source over it.
     - none, holds
     - None needed. An arbiter falls back to all requests, and class 0
       stays strict.
     - ``make unit-credit_sched`` (old cases with the share off give the
       grants they gave before; ``a_work_conserving`` and
       ``a_class0_strict``)
   * - S8
     - Egress backpressure at ready 0.9 and a port held not ready for
       1,000 slots.
     - none, holds
     - None needed. While the port is held nothing is read or taken, and
       the stop holds new credits.
     - the egress runs of ``make test`` at 16 ports, of which the held port
       misses its bound on seed 1 (back at rate 430 slots after the release,
       against 400), as it does on two of four seeds without the share
       (known issues); the 64-port egress runs (*planned*)
   * - S9
     - Returns subtracted in their own cycle, and the compare for the
       phase-0 pick, would put a 10-bit add and a compare behind the
       return path, the worst path of the scheduler.
     - minor
     - The returns and the take report are registered before the counts,
       the under flags are taken from the registered counts, and the class
       choice is registered in phase 0.
     - ``make synth-unit-msf_credit_out`` (+192.1 ps against +89.0 ps
       before) and ``make synth-unit-msf_credit_sched`` (+163.8 ps against
       +172.2 ps before), credit scheduler chapter, section Timing
   * - S10
     - With the share on after reset, every existing credit scheduler case
       would change its grant order.
     - minor
     - The existing cases run with the share off and keep their expected
       values. The new cases run with the share of 8, checked against a
       model of the share written from this chapter.
     - ``make unit-credit_sched``
   * - S11
     - A source whose count is legitimately high, with held credited cells
       of one flow and a second flow to the same output.
     - none, holds
     - The bound is stated: a pending (source, class) is served once its
       count falls below the share, or within 8 P grants of its class.
     - the S3 and S4 cases of ``make unit-credit_sched``
   * - S12
     - A share above the cap, and a change of the share under traffic,
       were not specified.
     - minor
     - Both are stated in the register table and the chapter.
     - ``make unit-credit_sched`` (share changed from 8 to 0, 1 and 8 under
       random traffic, every credit accounted for); ``make unit-regs``

Review of the release 2 plan
----------------------------

The release 2 plan (port health, per-port and per-output reset, cancelled
requests) was reviewed before its specification was written, for faults at
resets, mode changes and errors with traffic in flight. The plane and
output Murphi models then checked the fixes. No RTL exists, so every test
named here is *planned*.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - An output reset cleared the OM's plane counters for the output while
       the ports kept theirs, so the next absolute ``REQ`` made phantom
       requests, credits beyond the real cells were refused at the ports
       and stayed outstanding, and the output stopped issuing for good.
     - critical
     - Plane state per source is in the fabric domain and never cleared by
       an output reset. The reset is asserted only after the flush has
       brought the outstanding count to zero. A double-bit error in one
       source's plane state at an OM restarts that source port.
     - ``make model`` (``plane_output_reset``, and ``plane_output_clear``,
       which fails as expected with the plane state cleared); output reset
       under full load and a double-bit error in a credit scheduler row
       (*planned*)
   * - F2
     - Requests could not be withdrawn: ports that discarded uncredited
       cells for a disabled output left their requests, and on re-enable the
       output spent its cap on ports with nothing to send. A fatal port held
       disabled kept ``RUN`` and collected every OM's cap.
     - critical
     - Cancelled-request counter per (source, output, class) on the plane,
       pending = requested - cancelled - granted; a port that is not
       enabled or draining sends ``STOP``; a grant that finds no uncredited
       cell is returned at once and counted in requested again (model
       finding), and the range checks bound the pending count (model
       finding).
     - ``make model`` (``plane_bound_wrap``; ``plane_phantom``,
       ``plane_cancel_cross`` and ``plane_pending_wrap`` fail as expected
       with each rule off); disable, flush and re-enable of a loaded output
       with 16 sources, and a port held disabled (*planned*)
   * - F3
     - A port reset asserted with a grant in flight left no void, so the
       allocator counted one more than the VOMQ bank and another port's
       flow overtook its predecessor. A second restart hung because the
       epoch flop was reset with the port.
     - critical
     - Reset only after ``STOP``, 13 slots of no report and the last launch
       (after step 3). A fabric-domain launch guard turns a grant to a port
       in reset into a void. The epoch flop is outside the port reset. A
       port starts a new restart only after ``RUN`` from every OM (model
       finding).
     - ``make model`` (``plane_reset_order``, ``plane_reset_void``,
       ``plane_restart_twice``; ``plane_reset_grant_lost``,
       ``plane_epoch_reset`` and ``plane_restart_early`` fail as expected);
       per-port reset under full load and two restarts back to back
       (*planned*)
   * - F4
     - A flush after a fatal link error walked a damaged list: cells lost
       uncounted, counted twice, or a loop that never ended.
     - major
     - A fatal port's lists are never walked. It restarts at once, the
       reset rebuilds the free list, the stranded cells are counted once as
       the buffer size less a protected free count, and the OMs' open
       counts give its credits back at ``CLEAR``.
     - ``make model`` (``plane_fatal_restart``; ``plane_fatal_leak`` fails
       as expected without the open counts); double-bit errors in link,
       head, tail and length entries under traffic (*planned*)
   * - F5
     - An auto-flushed output off the plan with a full egress FIFO was never
       read again, so its flush and reset never ended, and the reset then
       cleared the FIFO's cells uncounted.
     - major
     - A flushing output's cells are read and discarded without
       ``eg_rdy_i``, in planned slots on the plan and in spare bank cycles
       off it. The flush ends when the queue is empty and outstanding is
       zero. FIFO cells are counted before the clear.
     - ``make model`` (``output_reset``; ``output_flush_stall`` and
       ``output_fifo_clear`` fail as expected); egress held not ready until
       the watchdog flushes (*planned*)
   * - F6
     - Dropping ``m_axis_tvalid`` between the beats of a cell at a disable
       or reset withdraws an offered beat.
     - major
     - ``tvalid`` and ``tready`` fall only after a started cell has
       finished; an output reset waits while a beat is on offer, so a sink
       that stalls in mid-cell holds its output disabled (model finding).
     - ``make model`` (``output_beat_cut`` fails as expected); disable and
       reset in the cycle after each first beat with AXI4-Stream protocol
       assertions (*planned*)

Time base per unit
------------------

The revision that gives every unit its own time base was reviewed before
its RTL changed. The plan under review kept one free-running counter beside
every unit, all released by the synchronized reset edge. Rows T1 to T3 led
to the registered tree that the microarchitecture chapter describes, and
row T2 also to the select lookups of the Clos core loading their counts
from the slot counter. The
review found no fault at the slot counter wrap, in a gate-level run from an
unknown state, or at a port or output reset of release 2.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Counters released by one reset edge move the fanout instead of
       removing it. The synchronized reset must meet recovery and removal
       in one cycle at 627 reset pins of the copies at 16 ports and 2,299
       at 64 ports, across the same span as the old slot counter net.
     - major
     - The counter is carried to the units through a registered tree of
       equal depth L, at most 8 loads per register (L = 2 at 16 ports and
       3 at 64 ports). Every hop is a one-cycle path between flops, and the
       root counter runs L cycles ahead.
     - ``make synth-unit-msf_fabric_cell_16`` and ``make sta-hier
       DESIGN=msf_fabric_cell_16`` time every hop. The reset of the whole
       fabric is not timed, because the fabric is not laid out whole.
   * - T2
     - A copy whose reset release misses recovery by a few picoseconds
       starts one cycle late and keeps the inverse phase for good. Its
       port or VOMQ bank then mixes the beats of two cells under one
       header and delivers them without an error mark.
     - critical
     - The tree, and select lookups without counters of their own. The
       slot counter of the Clos core is the only counter of the time base.
       The tree root and the count of every select lookup load it, or the
       count of the first lookup of their group, in every cycle, and every
       register below copies its parent. A register that leaves reset s
       cycles late holds its reset value for s more cycles, so every leaf
       is right from cycle s + L + 1 after reset and every crossbar select
       from cycle s + 5, long before ``STATUS.INIT_DONE``.
     - ``make unit-clos_core``: in each build the testbench releases one
       select lookup (one or two cycles) and the whole tree (one or two
       cycles) late, and checks from the bound on every select against
       its table, every cell and lane word against the schedule and every
       leaf against the counter. The copy assertion of ``msf_fabric_cell``
       runs in every top-level run. A gate-level run with delays is not
       run.
   * - T3
     - An upset in one copy lasts until the next fabric reset, because no
       port or output reset touches it. A copy beside a VOMQ bank that runs
       one slot ahead serves every cell to the neighbouring OM.
     - critical
     - The tree. An upset in the root or in a register below it lasts one
       cycle there, because every such register reloads from the slot
       counter or from its parent, and the leaves are right again L + 1
       cycles later. The unit can misroute the cells of those cycles, as
       with an upset in any of its own control flops. The same holds for
       the select lookups of the Clos core, whose crossbar selects are
       right again 5 cycles after an upset. The slot counter of the Clos
       core is a single point. No check in the product is added.
     - ``make unit-clos_core`` upsets the tree root and one lookup count in
       mid-run and checks every leaf and select from the bound on. An
       injection into one leaf in mid-traffic of the fabric is not
       written, and the known-issues list carries it.
   * - T4
     - A unit whose time base today lags the counter by a cycle would run
       one cycle early on a copy reset to zero, and an assertion of copy
       against counter could not see it.
     - major
     - None needed. Every unit took the counter of the Clos core directly,
       and every register of the tree resets to the value that its depth
       implies, so each leaf shows that counter exactly from the first
       cycle after reset.
     - The copy assertion in every top-level run; ``harness-random`` with
       ``+dump`` on three seeds gives the same cells in the same cycles as
       before the revision.
   * - T5
     - One copy per unit instance still feeds several layout blocks in a
       unit, for example the eight slices of the slot allocator at 64
       ports, inside its two-cycle loop.
     - major
     - None in this revision. A leaf can only drive the unit's ``tb_i``,
       because the unit ports stay as they are. The net inside a unit is
       timed with the unit, from a port with 30 percent of the period
       taken as input delay.
     - ``make synth-unit-msf_slot_alloc`` and the other unit rows of the
       timing chapter. The allocator is not laid out whole, and the
       known-issues list carries the open net.
   * - T6
     - The copy assertion cannot fail in any run the project has, since
       every copy is the same logic on one zero-delay reset.
     - minor
     - The assertion stays as a check of the wiring and of the reset value
       of every level. A late release and an upset are injected in the
       unit testbench of the Clos core, which instantiates the tree beside
       the core and compares every leaf with the counter.
     - ``make unit-clos_core`` (rows T2 and T3)
   * - A1
     - A hot spot with every cell in one class on the 16-port fabric at 0.98
       load: every input sends half its cells to output (u + 8) mod 16 and
       the rest uniformly. Each input's hot flow is the only flow of its
       (OM, class) pair, so the second-flow rule keeps it to empty VOMQs.
       Its IM reaches each VOMQ of the hot OM in the middle of the VOMQ's k
       slots, after the IMs with longer waits, whose ports entered the
       VOMQ just served because ties went round-robin. The RTL delivered
       0.803 to 0.805 of offered on five seeds with drops at the VOQ
       thresholds, and the model 0.793, where the ideal output-queued
       switch delivers 1.000. The model's attribution of the hot pair's
       port-slots: granted 0.41, kept out by the second-flow rule 0.17,
       held 0.20, lost to another pair 0.16, grants in flight 0.05, age
       override 0.
     - major
     - Among VOMQs of equal occupancy the one with the shortest wait w(i,j)
       wins, in place of the round-robin tie pointer. The feasibility
       rules, the holds and the age override stay as they are, so every
       departure still follows the port's check against the granted q.
       The model gives 1.0002 on this pattern at 16 and 64 ports.
     - ``make perf`` (section "One class" of the performance model chapter);
       ``make throughput MEASURE_PORTS=16`` with every cell in one class
       (run ``hotspot_1class``) and ``harness-hotspot-1class``; ``make
       unit-slot_alloc``, whose model ranks
       by the wait. At 64 ports ``make throughput`` (run
       ``hotspot_1class``).
   * - A2
     - The slot allocator chapter, from which the unit testbench's model is
       written, still gave the tie pointer: at 16 ports, port IP(1,s) with
       one cell for OM 1 and one for OM 2 in one class, both VOMQs empty,
       would be granted OM 1 (w = 4) by the chapter and OM 2 (w = 3) by
       the revised rule. The performance model chapter had no section for
       the runs of row A1.
     - major
     - The slot allocator chapter states the rule once and drops the tie
       pointer from the reset, the override and the phase-0 path. The
       performance model chapter gives the runs with their ``PERF_ARGS``.
     - ``make unit-slot_alloc`` and ``make unit-slot_alloc64`` (the model
       ranks by the wait).
   * - A3
     - Lone flows whose load is heaviest toward the OM their IM reaches
       last before each service (``wskew_rev``, port (i,s) to OP(j,s) in
       proportion to k + 1 - w(i,j), one class). The lighter IMs fill the
       VOMQ first, as with ties taken round-robin, so the wait gains less
       there. The model's own diagonal (0.6 to output u and 0.4 to u + 1)
       in one class also misses, with its loss in the grants in flight and
       the credits rather than in the ranking.
     - minor
     - None. Neither is a pattern of the requirements, and neither loses
       against the round-robin ties. The figures are in the performance
       model chapter, and the known-issues list carries both.
     - ``make perf PERF_ARGS="... --pattern=wskew_rev,diagonal"`` (section
       "One class").
   * - A4
     - The permutation and the transpose in one class, where every port has
       a single flow: the IM rotation lets two ports of one OM meet one
       VOMQ within its k slots, so a lone flow that only enters empty VOMQs
       launches in at most the share of port-slots that the rotation
       leaves it. Letting the flow follow its grants in flight into VOMQs
       of one or two cells lifts both permutations in four classes at 64
       ports, but drops the hot spot in one class at 64 ports to 0.69 to
       0.73.
     - major
     - None in the allocator for one class. The in-flight follow at every
       port was not built, because of its loss on the hot spot. Kept to
       ports with one OM (row A5) it loses nothing, but in one class it
       changes nothing either, because a port's single flow never enters a
       VOMQ that holds cells. A rotation under which the ports of one OM
       meet distinct VOMQs is outside the allocator. The misses are
       listed.
     - ``make perf`` with ``--diag`` (the rotation bound line) and
       ``--follow``, ``--follow-max=1``, ``--follow-fill``,
       ``--follow-one-om`` (section
       "Permutations in one class"); ``make throughput MEASURE_PORTS=16``
       (runs ``permutation_1class`` and ``transpose_1class``).
   * - A5
     - The permutation and the transpose in four classes: each port's flows
       to its one output are lone in their pairs. After a fallback grant at
       q of 1 the report cannot show the new hold for two decisions, so the
       grants in flight take the pair's flow count and the flow waits,
       although its key admits it at q of 1 or 2. The model gives 0.8505
       and 0.5049 at 64 ports and 0.9997 and 0.8734 at 16.
     - major
     - At a port whose report shows cells or ``step_cells`` for exactly one
       OM, the flow of a
       pair's latest grant in flight at q0 of 1 or 2 may enter a VOMQ of q0
       to 2 cells. The model gives 0.9891 and 0.7691 at 64 ports and 1.0000
       and 0.9474 at 16, and no other pattern moves by more than 0.0012.
     - ``make perf`` with ``--follow-one-om`` (section "Permutations in one
       class"); ``make unit-slot_alloc``, whose model has the rule;
       ``make throughput`` at 64 and 16 ports (runs ``permutation`` and
       ``transpose``, :doc:`verification`).
   * - A6
     - The follow counts the cells of the pair, not of the flow it follows.
       At 64 ports, port IP(0,0) has cells for OM 5 alone: pair (5,1)
       holds F1 with 3 cells and F2 with 1, and pair (5,2) the lone flow
       F3. At slot 98 (q(5) of 2) the second-flow rule grants (5,1) and F1
       takes it with key 114. At slot 99 (q of 1) the fallback grants (5,1)
       and F2 leaves with key 107. At slot 100 (q of 1) the follow admits
       (5,1) on F1's cells, which turns off the fallback that would have
       sent F3, and F1 fails its key, so the port launches a void. Slots
       101, 103, 104 and 106 go the same way, up to five voids in eight
       slots. Order is kept.
     - minor
     - None in the RTL. The follow could be kept to a pair that reports a
       single flow (``flows`` plus ``step_flows`` of ``HOLD_DEPTH`` of
       one), which is the case of the permutations. The model follows the
       flow of the grant and so does not show the case, and it counts
       0.0000 voids per slot on the permutations and at most 0.0003 on the
       other patterns. The known-issues list carries it.
     - Not covered by a test. ``make perf`` with ``--follow-one-om`` (void
       rate).
   * - A7
     - The condition of a port with one OM was written two ways, cells for
       one OM alone in this chapter, the microarchitecture chapter and the
       performance model chapter, and cells or ``step_cells`` for exactly
       one OM in the slot allocator chapter. A port with released cells for
       OM 2 and a held flow of OM 5 would follow under the one and not the
       other.
     - minor
     - Every chapter states cells or ``step_cells`` for exactly one OM,
       which is the rule of the RTL and of the model option.
     - ``make unit-slot_alloc`` (its model takes the same condition)
   * - A8
     - The rule was justified by k of at least 4. The order argument holds
       for every k, because T > T0 and q is at least q0, so the rule looked
       unsound in ``CFG_PROOF`` (k of 2), which has it as every
       configuration does. The key was also said to admit the flow only for
       k - 1 slots, where it admits it in every later slot.
     - minor
     - Both statements corrected in the microarchitecture and slot
       allocator chapters.
     - ``make unit-slot_alloc``; the key check at the pick is the same as
       for every held flow
   * - A9
     - The rule was kept to ports with one OM on the ground that no other
       pair could use the slots of a hold. In the permutation in four
       classes every class of the port's OM sees the same q, so a follow
       of one class takes the slot of another class's fallback (case of
       A6). The follow also raises the override grants of the model at 64
       ports from 56 to 1,649 on the permutation and from 29 to 4,075 on
       the transpose.
     - minor
     - The ground is removed. The rule is kept to ports with one OM because
       of the loss of the unrestricted follow on the hot spot in one class
       (row A4).
     - ``make perf`` with ``--follow-one-om``

Credits held by a starved source
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - On the 16-port fabric with reset values, input x sends 200 class-3
       cells to output d while d is not ready. From 500 slots later d is
       ready, x sends class 0 to another output in every slot, and each of
       the 15 other inputs offers a cell to d with probability 0.06 in a
       random class. The fix of R1 does not hold: x keeps requesting, is
       often the only candidate, and is offered to the arbiters whenever no
       source under the share has a request, and on every eighth grant of a
       class. It keeps most of d's credits until its credit-hold return
       after 4,096 slots. The worst window of 1,000 slots delivered 0.750
       to 0.964 of the others' offer on four seeds, and 0.361 to 0.400 with
       ``CREDIT_SHARE`` 0, and about 600 of their cells waited in VOQs.
     - major
     - A source whose share count is above a quarter of the cap is held
       back while no take report has named it for 64 to 128 slots, and
       while the output holds half the cap besides its idle credits and
       the count is above a quarter of the cap plus its recent takes. A
       held-back source is offered to no arbiter, the fair pick included,
       and gets no idle credit, whatever the share, so starved sources
       leave half the cap to the others (credit scheduler chapter, section
       Held sources). The bounds of S4, S7 and S11 now hold for sources
       that are not held back. The count of the saturation case of S6 no
       longer reaches 255, so only the clamp at 0 is covered. Three or more
       starved ports at one output can still take more than the others
       need.
     - ``make unit-credit_sched`` (starved source with sparse others, at
       share 8 and 0); ``harness-starved-port`` and
       ``harness-starved-port-share0``
   * - H2
     - A count left 33 or more high by cells dropped in the OM makes its
       source heavy, and quiet once it sends nothing. Held back, it gets
       no credit, launches nothing and stays quiet. The clear of the counts
       needs an output with nothing outstanding, which parked idle credits
       prevent, so the source would never be served again at that output.
     - critical
     - Every 8 epochs (512 slots) the output offers the held-back sources
       for one grant. A cell that reaches the egress on it ends the quiet
       flag. While the output holds half the cap besides idle credits, a
       source whose count is lost by more than a quarter of the cap plus
       its recent takes can stay at that rate. The repair, a count that
       falls at the OM read, needs the OM status to name the source of a
       freed cell and is not built.
     - ``make unit-credit_sched`` (count 40 high from OM drops, then 20
       more cells, all delivered against 15 loaded sources)
   * - H3
     - At 64 ports up to 63 idle credits stay parked at an output, so a
       reserve taken from the outstanding count is set by them alone, and
       a lone source at 0.98 would be held at 33 credits against a
       turnaround of about 36 to 48 slots.
     - major
     - The reserve leaves out the sources that hold an idle credit, and a
       source is held for the reserve only above a quarter of the cap plus
       its recent takes, which stay between 64 r and 128 r at rate r. A
       source whose cells flow is then held only if its turnaround exceeds
       64 + 32 / r slots.
     - ``make unit-credit_sched`` (the random and pacing cases against the
       model); ``harness-lone-flow`` at 16 ports. The 64-port lone flow is
       not run.
   * - H4
     - The chapter's assertions and the held rule disagreed (work
       conservation, class 0 strict), and a take in the cycle of an epoch
       change was not placed.
     - minor
     - Both assertions are stated among the sources not held back, and a
       take in the last cycle of an epoch counts in that epoch. The
       register table of the interface chapter does not yet say that the
       held rule stays on with ``CREDIT_SHARE`` 0 and follows
       ``CREDIT_CAP``.
     - ``a_work_conserving``, ``a_class0_strict`` and ``a_held_back`` in
       every run of ``make unit-credit_sched``
   * - H5
     - On the 16-port fabric with reset values, output d is not ready
       while four inputs send 200 class-3 cells each to it. From 500 slots
       later d is ready, the four inputs send class 0 to the other outputs
       in every slot, and each of the 12 other inputs offers a cell to d
       with probability 0.075 in a random class. Each starved input
       collects 33 credits before it is held back, four hold 132, and d
       issues nothing until their credit-hold returns about 4,100 slots
       later. The worst windows of 1,000 slots delivered 0.51 to 0.70 of
       the others' offer, and 0.86 to 0.95 with three starved inputs.
     - major
     - The rules of H1 bound each source. A third rule bounds the sources
       whose credits are not being used together: each has a stale count,
       and while the stale counts of an output add up to more than a
       quarter of the cap, every source with a stale count is held back
       (credit scheduler chapter, section Held sources). Rows H23 and H24
       give the rules as they stand.
     - ``harness-starved-ports4``, ``harness-starved-ports3`` and their
       ``-share0`` forms; the four- and three-port cases of ``make
       unit-credit_sched``
   * - H6
     - Revised rule as first drafted, with the share count as the base
       of the stale count. An idle credit adds 1 to its source's count,
       and a source that holds one unused is quiet within 128 slots. At 64
       ports with reset values up to 63 idle credits are parked at an
       output, so the stale total passed a quarter of the cap with no
       starved port, and the third rule was on almost all the time. At a
       cap of 32 or 8 the same happened at 16 ports.
     - critical
     - The stale count starts from the used count, the share count less
       the idle credit that the source holds for the output, as the
       reserve already leaves idle credits out.
     - the unit case at ``CFG_64`` with an idle credit parked at every
       source and no starved port, in ``make unit-credit_sched``
   * - H7
     - Same draft. A count left 1 to 4 high by lost cells made a source
       that offers 0.01 to 0.05 cells per slot stale whenever its last
       credits left the recent issues, so on a crowded output it fell to
       the trickle of one grant per 512 slots (0.18 to 0.46 of its offer
       in a rough slot-level model of one output, 0.99 without the rule).
     - critical
     - Only quiet, silent and fresh sources have a stale count, so a
       source whose cells reach the egress every few slots is never held
       by the third rule, whatever its count. A quiet source with a lost
       count is held on a crowded output until a trickle grant brings a
       take (H22).
     - the case of a count 40 high at a quiet source in ``make
       unit-credit_sched`` (passes); the cases of H22 fail
   * - H8
     - Same draft. A held source gets no issues, so its recent issues
       fall to 0 while its cells still flow. A flow of 0.18 cells per slot
       at a port that gives it 0.2 of its slots was held for 218 slots
       after an epoch boundary, its credited queue ran dry, and it
       delivered 0.922 of its offer with a worst window of 0.81 in the
       model.
     - major
     - A source that is neither quiet nor fresh has a stale count of 0,
       so a source whose cells flow is never held by the third rule. The
       recent issues of the draft are dropped.
     - ``make unit-credit_sched`` (random and pacing cases against the
       testbench model)
   * - H9
     - Same draft. Through H6 and H8, bursts of mean 30 from 15 sources
       at 64 ports lost 0.003 to 0.058 of their offer in the model against
       the draft without the third rule.
     - major
     - Fixes of H6 and H8.
     - ``make throughput`` at 64 and 16 ports, bursts of 10 and 30
   * - H10
     - Same draft. Starved ports that request before the others start
       are not stale for 64 to 128 slots and can take the whole cap in
       that time. In the model four such ports held 124 credits, and the
       others then got 0.05 to 0.14 of their offer until the credit-hold
       return.
     - critical
     - A source is fresh from the time its count is 0 until its next
       take report. Fresh sources have a total of their own, and while it
       is above half the cap no fresh source that holds a credit gets
       another, so fresh sources that do not flow stop at half the cap.
       The fresh sources whose cells flow hold about one turnaround of
       credits together, so a lone flow and the start of a burst stay
       below it.
     - the unit case of four starved ports with the others starting 400
       slots later, in ``make unit-credit_sched``
   * - H11
     - At a cap of 8 one starved port is stopped at 3 credits, and the
       trickle of one grant per 512 slots then raises it to the whole cap.
       At a cap of 32 two starved ports take more than the others need
       before they are quiet, with or without the third rule, because the
       epoch, the quiet time and the trickle do not scale with the cap.
     - major
     - The trickle is offered only while the stale total is at most half
       the cap. The fixed epoch is listed in the chapter's known limits
       and in the known-issues list.
     - none at a lowered cap; listed
   * - H12
     - Through H6, the rest of a burst from a source with an old unused
       idle credit would wait for the first cell's take report at 64
       ports. Shown by reasoning only.
     - minor
     - Fix of H6.
     - ``make latency`` and ``make throughput`` at 64 ports
   * - H13
     - Starved ports that start beside the others (1, 2, 4 and 8 at 16
       ports, share 8 and 0), ports starved but for one launch in 500
       slots, a lone flow at 0.97 at 16 and 64 ports, a hot spot of 16
       sources at 0.1, and the lag of the summed total.
     - none, holds
     - None needed. The lag adds at most one credit per slot of the
       pipeline.
     - the starved cases of ``make unit-credit_sched``;
       ``harness-lone-flow``
   * - H14
     - Second draft, with a floor of 2 on the stale count and fresh
       sources counted at half. N starved sources keep 3 N credits when
       quiet and 6 N to 7 N when fresh beyond the threshold, and the
       credit-hold return makes them fresh again. In a rough model of one
       output at 16 ports, 15 starved ports held 90 to 96 credits and a
       16th port at 0.98 got 0.89 to 0.91 in its first windows, and at 64
       ports 30 starved ports left a worst window of 0.811.
     - critical
     - Fresh sources are not in the stale total but in a fresh total of
       their own, bounded at half the cap. The stale count is the used
       count less an allowance of ``credit_cap`` / 32 (4 at reset), which
       H22 needs, so N starved sources keep at most 4 N credits beyond the
       threshold of the stale total.
     - the unit cases of many starved ports in ``make
       unit-credit_sched``
   * - H15
     - Idle credits are left out of the used counts, but up to 64 of them
       can sit at silent ports at 64 ports, and the trickle adds to the
       starved ports. With 8 starved ports and 41 idle credits the others
       (15 at 0.06) were left about 34 credits against a need of about 43
       in the model, 0.81 in the worst window.
     - major
     - Idle credits are parked only while the holders and the stale
       total together are below half the cap, and the trickle runs only
       while the stale total is at most half the cap.
     - the unit case at ``CFG_64`` with parked idle credits and starved
       ports in ``make unit-credit_sched``
   * - H16
     - A source with a count lost by 3 is held on a crowded output, and
       the trickle stops while the stale total is above half the cap, so
       it could wait for the starved ports' credit-hold return.
     - major
     - With H14 fixed the stale total stays near a quarter of the cap
       once starved sources are quiet, below the trickle's limit. The
       case is listed with H7.
     - listed
   * - H17
     - The rule assumed a turnaround of at most 64 slots, but on bursts
       of 10 at 0.98 load an output holds 90 to 106 credits, a turnaround
       of about 100 slots, so flowing sources could count as stale.
     - major
     - Sources whose cells flow are not in the stale total, and a fresh
       source counts as stale only once it is silent (H20). The burst
       figures are measured again on the final RTL.
     - ``make throughput`` at 64 and 16 ports
   * - H18
     - A starved source whose cells flowed just before it was starved is
       neither fresh nor quiet for 64 to 128 slots, so only the first two
       rules bound it. At 64 ports two
       ports that had sent 0.45 cells per slot to d stopped launching
       while no other source requested there, took 99 credits before they
       turned quiet, and sources starting then got 0.63 to 0.68 of their
       offer until the credit-hold return, in a rough model of one output.
       The rules before the mend give the same.
     - critical
     - None in this mend. Charging every credit not covered by takes
       against one total would also hold the start of every burst and
       every lone flow on a congested output, and a source with a lost
       count. The case, and a starved port that still launches a cell
       every few tens of slots and so is never quiet, are listed in the
       chapter's known limits and the known-issues list.
     - listed
   * - H19
     - A first set of fresh starved sources took about 70 credits and
       went quiet, leaving the fresh total, and a second set then took the
       rest of the cap within the fresh total.
     - critical
     - A fresh source stays in the fresh total until it is silent, no
       take and no zero count for 128 to 192 slots, and then counts in
       full in the stale total. Two sets of fresh starved sources can
       still hold half the cap each, which is listed.
     - listed; the unit case of starved ports requesting before the
       others
   * - H20
     - A fresh source on a congested output could turn quiet before its
       first take report, 65 slots after its count left 0, while a burst
       of 10 at 0.98 load has a turnaround of about 100 slots, so burst
       starts would count as stale.
     - major
     - A fresh source counts as stale only once it is silent, after two
       whole epochs.
     - ``make throughput`` at 64 and 16 ports, bursts of 10 and 30
   * - H21
     - While the stale total is at least half the cap no idle credit is
       parked and no trickle grant made, so a lone flow's first cell at
       that output waits for a request round trip.
     - minor
     - None. The stale total stays near a quarter of the cap once starved
       sources are held, except in the cases of H18 and H19.
     - listed
   * - H22
     - Found by ``make unit-credit_sched`` on the RTL of the mend. At an
       output at its cap shared by 40 sources, a source whose count was
       left 20 high by cells dropped in the OM is served only by the fair
       picks and goes 64 slots without a take, so it is quiet. Port 44,
       which never launches, also collects credits there. Together they
       made the output crowded, and the leaked source was held back and
       served by the trickle, up to 1,856 grants of its class apart
       against the bound of 512 of row S4. Flowing sources at that output
       also went quiet for a while with 3 or 4 credits and added to the
       stale total.
     - major
     - A silent source now needs three whole epochs without a take, and
       the stale count has an allowance of ``credit_cap`` / 32, which keeps
       the flowing sources out of the total. The leaked source still
       cannot be told from a starved one, which is listed. The two cases
       pass.
     - the ``leak`` and ``leak2`` parts of ``make unit-credit_sched``
   * - H23
     - Found by ``harness-starved-ports4`` on the RTL of the mend of H5.
       The four starved inputs still launch a class-3 cell now and then
       (65 of 800 in 8,000 slots), and each launch leaves the input not
       silent for 192 to 256 slots, in which only the rules of H1 bound
       it. The four inputs climbed back towards a quarter of the cap each,
       and the worst windows of 1,000 slots delivered 0.54 to 0.82 of the
       others' offer on three of six cases. The same inputs are neither
       fresh nor silent after their credit-hold returns.
     - critical
     - A source that is not fresh counts in the stale total whether or
       not it is silent. Its used count leaves out twice its recent takes,
       so a flow's own credits in flight never count, and a held-back
       source gets one credit for each take, so a flow held back keeps
       its rate and a starved port gets back only the credit it used.
     - ``harness-starved-ports4`` and ``-ports3`` and their ``-share0``
       forms; the ``starved-launch`` and ``starved-return`` parts of
       ``make unit-credit_sched``
   * - H24
     - Review of the fix of H23. The fresh total and the stale total
       were two pools with limits of their own, each source could reach
       ``credit_cap`` / 32 + 1 beyond both, a fresh source that turned
       stale opened the fresh pool again, and the rule of the reserve let
       a source collect up to a quarter of the cap while the stale total
       was low. In a rough model of one output at 16 ports, 8 starved
       ports held 92 to 113 of the 128 credits and 15 held 127 to 128,
       and the others' worst windows fell to 0.73 to 0.88.
     - critical
     - One used total over every source replaces the fresh total, and
       while it is above half the cap every source with a used count
       above ``credit_cap`` / 32 is held back. The rule of the reserve is
       removed, because the used total bounds the same sources. The take
       allowance is rounded down to a multiple of 8, because the unit
       case of 15 starved ports still climbed 2 to 4 credits with each
       pair of launches in one epoch, and the trickle waits while the
       output is full. In the unit test 8 starved ports hold 69 to 71
       credits and 15 hold 79 to 87, with the others' worst windows
       0.978 to 0.982.
     - the ``starved-many`` part of ``make unit-credit_sched``;
       ``harness-starved-ports8``, ``harness-starved-ports14`` and their
       ``-share0`` forms
   * - H25
     - Review of the fix of H23. A flowing source whose count was left 20
       high by cells dropped after the OM read is never fresh, so at an
       output crowded by four starved ports it counts as stale and is held
       back. In a rough model it delivered 0.55 to 0.95 of its offer.
     - major
     - None in this mend. The refill keeps the credits that such a source
       has in flight, but once it has none its next cell waits for the
       trickle. Counts lost after the OM read are listed with H7 and
       H22.
     - listed
   * - H26
     - Review of the fix of H23. The refill flag remembers one take, so a
       held-back source with two takes before its next grant gets one
       credit, and its count falls by one.
     - minor
     - None. The chapter states that one take not yet answered is
       remembered. A flowing source is held back only for the few slots
       in which its recent takes catch up with its count.
     - listed
   * - H27
     - Review of the fix of H23. A starved port that never launches
       stays fresh, and its credit-hold return ends its silence, so it
       left the stale total and could collect again in the fresh pool.
     - minor
     - The used total of H24 counts every source, fresh or not, so the
       return no longer opens a pool of its own.
     - the ``starved-return`` part of ``make unit-credit_sched``
   * - H28
     - Review of the fix of H23: four and three starved ports that
       launch about once in 500 slots, share 8 and 0.
     - none, holds
     - None. The ports turn stale at their first take, after which the
       stale limit of a quarter of the cap plus ``credit_cap`` / 32 each
       applies.
     - ``harness-starved-ports4`` and ``-ports3`` and their ``-share0``
       forms
   * - H29
     - Review of the fix of H23: the bounds and the lone flow. Twice the
       recent takes cover r T for T up to about 128 slots, and a lone
       flow at full rate is crowded on its own for about 20 slots after
       its first take at k = 8, in which its refills keep its count.
     - none, holds
     - None. Bursts of 10 and 30, the permutation at 64 ports and the
       hot spot were not worked through and are measured by ``make
       throughput``.
     - ``harness-lone-flow``, ``harness-lone-flow-64``, ``make
       throughput``
   * - H30
     - Found at the fabric's ports, the case of H18 at 16 ports. Two
       inputs offer class-3 cells to d at 0.6 cells per slot each for
       2,000 slots, then stream class 0 to the other outputs, and 400
       slots later the 14 other inputs offer d 0.9 cells per slot in
       all. d delivered 0.15 to 0.48 of their offer until the two
       inputs' credit-hold return, about 4,000 slots later. The used
       count left out twice the recent takes, which halve once per
       epoch, so the two sources held 124 of the 128 credits 173 slots
       after their cells stopped, before any rule held them back.
     - critical
     - The recent takes of a source are held at 0 while it is not
       active, that is, while it has had no take and a count above 0
       in the present window and the one before. A source whose cells
       stop then counts with all its credits in both totals soon after
       its last take, and the crowded and full rules hold it back.
     - ``harness-starved-overload2``, ``-overload4`` and their
       ``-share0`` forms; the ``starved-flow8`` and ``starved-flow0``
       parts of ``make unit-credit_sched``
   * - H31
     - Review of the fix of H30 with windows of 16 slots. The cells of
       a starved port do not stop at once, because its class-0 cells
       wait a request-to-credit loop for their first credits, and a
       take 20 to 60 slots after the stop keeps the source active with
       its old recent takes. In a rough model of one output at 16
       ports, two such takes let two ports hold 100 credits (the others'
       worst window 0.78 to 0.82) and three 114. The 64-port harness
       showed it: two overloaded inputs, the others starting 400 slots
       later, worst window 0.6169.
     - critical
     - Windows of 8 slots, so a source is not active after 8 to 16
       slots without a take, and a take after that counts 1, which
       earns no allowance until three more follow. The same 64-port
       case then delivered every window in full.
     - ``harness-starved-overload2-64`` and ``-overload4-64``; the
       late-take cases of the ``starved-flow8`` and ``starved-flow0``
       parts
   * - H32
     - Review of the fix of H30. A fixed window is the wrong mechanism:
       a flow at 0.5 cells per slot is stopped after about 8 slots
       without a take, a flow at 1/16 needs more than 16. A limit of
       256 / recent takes slots, clamped to 8 to 24, from a counter of
       slots since the last take, passed every case of the rough model.
     - major
     - Not taken. A counter per source with that limit synthesized to
       41,316 cells and a two-level form to 40,851, both above the
       40,000-cell leaf size. The window of 8 slots is no longer than
       the limit for fast sources and shorter for slow ones, which
       then lose their allowance in gaps of their takes (H35).
     - listed
   * - H33
     - Review of the fix of H30. The claims were checked at 16 ports
       only, and at 64 ports the margin is smaller: the turnaround is
       longer and the others need about 43 to 47 credits at 0.9 cells
       per slot.
     - major
     - The overload tests run at 64 ports as well, with 2 and 4
       overloaded inputs, and with 8 and other start times as probes.
     - ``harness-starved-overload2-64``, ``harness-starved-overload4-64``
   * - H34
     - Review of the fix of H30. At 64 ports, 8 sources that each
       flowed at 1/8 cell per slot into d and whose launches thin out
       over 50 to 100 slots held 93 to 107 credits in the rough model,
       under every rule tried, and the others' worst window fell to
       0.03 to 0.17. Takes alone cannot tell such a tail from flows
       that slow down.
     - major
     - None. It is listed with the limit of many starved ports. A
       bound on the total would need a review of its own.
     - listed
   * - H35
     - Review of the fix of H30. Flowing sources are held back more
       often: in the rough model of bursts of 30 at 64 ports the output
       was full in 8 % of slots rather than 1 %, with delivered rates
       within the model's noise. With 8-slot windows a source whose
       takes come more than 8 to 16 slots apart loses its allowance in
       the gaps.
     - minor
     - None. A held-back source keeps its credits and gets one for
       each take. The throughput figures are measured again by ``make
       throughput``.
     - ``make throughput``
   * - H36
     - Review of the fix of H30: a sharp stop of 2, 4, 8 or 14 ports at
       16 ports, the share at 0, a lone flow, flows that start from
       nothing, ports starved from the start and ports that launch one
       cell in 500 or 5,000 slots.
     - none, holds
     - None. Their recent takes were already near 0, or the sharp stop
       leaves the others over 40 credits.
     - the starved parts of ``make unit-credit_sched``
