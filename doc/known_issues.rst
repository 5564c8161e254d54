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
   * - Throughput of the permutation IP(i,s) to OP((i - s) mod k, s)
     - 0.2391 of offered with 956,249 drops at 64 ports (``make
       throughput``) and 0.6917 with 93,823 drops at 16 ports (``make
       throughput MEASURE_PORTS=16``), against 0.99 with no drops.
       All inputs bound for one OM share one diagonal of central points in a
       frame, so each VOMQ takes up to k cells at once, and the hold of
       1 + k q slots then throttles every single flow. The rotations
       (s + t + f + i) and (s + t + (f xor i)) lift the permutation in the
       slot-level model to 0.91 and 0.88 at 64 ports but drop the transpose
       to 0.24 and 0.47, and the exact-departure rule loses elsewhere (see
       the performance model chapter), so the schedule is unchanged.
   * - Throughput of ON-OFF bursts of mean 10 and 30
     - At 64 ports 0.9819 without drops and 0.9280 with 54,330 drops
       (``make throughput``), against 0.9914 and 0.9789 in the reference
       model. At 16 ports 0.9844 without drops and 0.9529 with 5,779 drops
       (``make throughput MEASURE_PORTS=16``), against 0.9890 and 0.9827. Bursts of 30 also overflow the
       reference model's 1,024-cell buffer (review finding D9). The ports
       hold their backlog as credited cells at the ingress while a lone flow
       of a pair waits for a VOMQ of at most one cell.
   * - Throughput of many flows into one OM and of hot spot at 64 ports
     - Flows into one OM reach 0.7386 with 327,511 drops and hot spot 0.9894
       without drops (``make throughput``), against 1.0000 in the reference
       model. In the slot-level model with four classes, flows into one OM
       reach 0.47 and the one-class diagonal 0.93 (``make perf``). The plane
       carries one counter per message and meets each OM every k slots, which
       limits the credit rate per port and OM. The 16-port fabric meets the
       target on flows into one OM and on hot spot.
   * - OM bank rows at full size
     - 64 rows per bank cannot be shown sufficient at n = 8. The general
       bound needs 512 rows per bank. The bounded proof finds a failure with
       as many rows as credits and none with one row of headroom at the
       proof size (``dv/formal/om_bank``, depth 26 cycles). A write that
       finds no bank is counted as fatal and asserted.
   * - Leaf size of the OM bank allocator
     - 124,705 cells in ASAP7 (``make synth-block BLOCK=msf_om_alloc``)
       against a leaf budget of about 40,000 cells. The
       4,096-flop reservation bitmap must move to RAM per output.
   * - Timing of the OM bank allocator and the OM control block
     - ``msf_om_alloc`` synthesized alone misses 480 MHz by 100 ps on its
       input budget from ``free_i`` (``make synth-block BLOCK=msf_om_alloc``).
       Inside ``msf_om_ctrl`` that input leaves a flop and the block meets
       the clock, but by only 21 ps on an event-count path that gave 212,
       88 and 21 ps in three runs. The figures come from synthesis without
       wires, so layout will take margin away.

Tests failing or not run
------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Lint and elaboration at 64 ports
     - ``make lint-64`` ran out of a 14.5 GB address-space limit after
       267 s, with the unit indexes as inputs, and has not completed. Before
       it stopped it reported one warning (a hidden loop variable in
       ``msf_om_ctrl``), which was fixed; the block alone then lints clean at
       ``CFG_64``. ``make elab-64`` was stopped after ten minutes at about
       9 GB before the indexes became inputs and has not been run since.
   * - 64-port top-level set
     - ``make harness-all-pairs-64`` and the three measurement targets were
       run on the 64-port model of the RTL before the last timing changes
       (verilation 18 minutes at 13.4 GB, compilation 10 minutes on six
       cores, about 90 cycles per second). On the final RTL the model
       generates 1.8 GB of C++, 0.84 GB of it for the ingress scheduler, and
       its compile had finished 13 of about 1,450 files after 15 minutes on
       five cores, so it was stopped. The final RTL has therefore not run at
       64 ports; its timing changes were checked at unit level and left
       every 16-port figure unchanged. The rest of the CI set has not been
       run at 64 ports.
   * - CI time
     - ``.ci/run`` passed in 1,553 s on a fresh clone with an empty HOME,
       held to two cores, against its ten-minute aim. The 16-port harness
       build takes 1,035 s of it (verilation 301 s and about 160 MB of
       generated C++), and the unit builds 48 to 436 s each
       (``unit-credit_sched`` the longest), with every mutant rebuilding its
       unit test through the compiler cache. Shortening it needs smaller
       generated code from the large unrolled blocks.
   * - ``harness-return-wrap``
     - Fails on seeds 1 and 2 with ``OM_PLANE_ERR`` of OM 3 at 3 against 0.
       After 4,010 class-3 cells from input 7 to output 14, the held credits
       are returned past the wrap of the 12-bit plane counters, and the OM
       discards the return against the wrapped bound (the plane model's
       ``plane_bound_wrap``). Every cell is still delivered, and the cap-1
       probe that follows finds no credit lost for good, because later
       absolute messages repair it.
   * - Mutants M04, M13, M15 and M21
     - Survive their unit tests and are waived in ``dv/mutants/waivers.tsv``.
       M15 is proved equivalent by eqy at a data width of 64 and M13 at the
       proof size (``make mutant-proofs``, outside CI); the other sizes rest
       on argument. M04's proof runs out of its 4 GB cap at ``CFG_64``, so
       it rests on argument. M21 adds reads outside a vector: a simulator
       reads them as zero or unknown and takes the else branch, so no test
       can kill it, but eqy treats them as free values and shows the
       synthesized mutant different.

Not built
---------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Packet build (screening, segmenting with a release timeout,
       reassembly, multicast with 1,024 groups)
     - Later release. Whole-packet credits are needed first (review case R2).
   * - Port health: per-port disable with drain and flush, stall watchdogs,
       per-port reset under traffic
     - Later release. Per-port reset needs the drain and counter handshake
       of review case R3. Until then ``rst_ni`` is the only reset.
   * - Error injection into memory arrays at the top level
     - Later release. Unit testbenches inject errors through the RAM
       models instead, so the dropped idle-credited cell of the plane model
       is covered by ``make unit-ingress_sched`` (idle drop) and
       ``make unit-credit_sched`` (idle return), not at the top.
   * - ``make coverage`` and ``make formal``
     - Not built. The OM bank proof runs alone
       (``dv/formal/om_bank/run.sh``).
   * - ``make synth`` and ``make pnr`` of the whole design
     - Not run. Blocks are synthesized and timed one at a time
       (``make synth-block``, doc/timing.rst), without wires or layout.

Protocol counterexamples
------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - A reset of one port's counters breaks the plane
     - ``make model`` (counterexample 2). Per-port reset is not built, and it
       needs the handshake of review case R3.
   * - A return sent before the idle use it rests on is discarded
     - ``make model`` (``plane_return_race``). A cell takes an idle credit and
       is flushed, and the port sends the returned change before the idle
       used change. The OM sees no room for the return, discards it and
       counts a plane error, and the next absolute value repairs it. The fix
       is to send a pending idle used ahead of any returned counter of the
       same output.
   * - The return bound wraps after 4,096 cells of one source and output
     - ``make model`` (``plane_bound_wrap``). The bound is a sum of cumulative
       12-bit counters, so a legitimate return can be discarded after a wrap
       and the credit of a flushed cell then leaks for good. The directed
       test is ``harness-return-wrap``, which fails and is listed in
       ``HARNESS_KNOWN``.

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Starvation by the second-flow rule
     - A lone flow whose VOMQs other ports keep deeper than one cell, or a
       port with fewer than three launchable flows, may wait without bound,
       because the allocator has no age override.
   * - Fixed fallback limits in the allocator
     - The lone-flow fallback limits (a VOMQ of at most one cell, three
       flows at the port) are constants chosen from the performance model,
       not registers.
   * - Credit budget per (class, source) in the credit scheduler
     - A budget holds 15 credits. A heavy flow mixed with many light flows
       from one source can wait for its top-up. No test covers it.
   * - Credit scheduler tables without SECDED
     - The copies of the ports' counters are repaired by absolute messages,
       but the allowance and last-sent values are not.
   * - Return bound of the credit scheduler
     - The OM accepts a returned change up to grants less returns plus the
       open idle uses of the source, an upper bound. A faulty port can
       over-report returns by up to that count, and the output could then
       issue credits beyond its cap.
   * - Correction counts at the VOQ manager
     - Corrections of several words in one cycle are queued in a counter
       that saturates at 15, so a burst of corrections can be undercounted.
