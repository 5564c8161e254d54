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
     - 0.45 of offered with drops at 16 ports (``make throughput
       MEASURE_PORTS=16``), 0.24 in the slot-level model at 64 ports
       (``make perf``), against 0.99 with no drops. All inputs bound for one
       OM share one diagonal of central points in a frame, so each VOMQ takes
       up to k cells at once, and the hold of 1 + k q slots then throttles
       every single flow. The rotation (s + t + f + i) and the
       exact-departure rule were tried in the model and lose elsewhere (see
       the performance model chapter).
   * - Throughput of ON-OFF bursts of mean 10 and 30, hot spot and diagonal
     - At 16 ports 0.974, 0.934 and 0.957 of offered for bursts of 10, bursts
       of 30 and hot spot (``make throughput MEASURE_PORTS=16``); at 64 ports
       in the model 0.988, 0.964 and 0.926 for bursts of 10, bursts of 30 and
       diagonal (``make perf``). Bursts of 30 also overflow the reference
       model's 1,024-cell buffer (review finding D9).
   * - Hot spot at 16 ports
     - 0.957 of offered against 0.9996 in the reference model. The outputs
       sit at their credit cap only 3 to 5 percent of the time, so the cap is
       not the limit. The cause in the allocator and hold-down path is not
       found yet.
   * - Throughput of many flows into one OM at 64 ports
     - 0.955 in the model (``make perf``). The plane carries one counter per
       message and meets each OM every k slots, which limits the credit rate
       per port and OM. The 16-port fabric meets the target.
   * - OM bank rows at full size
     - 64 rows per bank cannot be shown sufficient at n = 8. The general
       bound needs 512 rows per bank. The bounded proof finds a failure with
       as many rows as credits and none with one row of headroom at the
       proof size (``dv/formal/om_bank``, depth 26 cycles). A write that
       finds no bank is counted as fatal and asserted.
   * - Leaf size of the OM bank allocator
     - About 171,000 gates in a generic Yosys synthesis at n = 8, against
       about 40,000 per leaf. The reservation bitmap in flops must move to
       RAM per output.

Tests failing or not run
------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Top-level harness, lint and elaboration at 64 ports
     - ``make lint-64`` and ``make elab-64`` were stopped after ten minutes
       at about 9 GB each without finishing. Verilation of the 64-port
       harness ran out of memory (signal 9 at about
       11 GB), because every unit instance has its own index parameter and
       Verilator elaborates 64 distinct copies. The harness runs the 16-port
       build in ``make test``. Passing the index as a constant input instead
       would let the copies share one model.
   * - CI time
     - ``.ci/run`` takes well over its ten-minute aim. The 16-port harness
       build takes about 8 minutes, the OM unit test about 7, and each of
       the 30 mutants rebuilds its unit test.
   * - Mutants M04 and M15
     - Waived as equivalent (``dv/mutants/waivers.tsv``). Each adds a loop
       pass that writes an index outside its declared range, which the
       language discards. The argument was not run through eqy.
   * - Random initial state on seed 2
     - RAM address assertions fire in the first clock of reset
       (``harness-rx-errors HARNESS_SEED=2``).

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
       models instead.
   * - ``make coverage`` and ``make formal``
     - Added once the 64-port fabric runs at the top level. The OM bank
       proof runs alone (``dv/formal/om_bank/run.sh``).
   * - ``make synth`` and ``make pnr`` with ASAP7 macros
     - Not run. No timing or area figure is claimed, so the 480 MHz target
       is unchecked for every unit.

Protocol counterexamples
------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - A dropped cell that rode an idle credit leaks that credit
     - ``make model`` (counterexample 1). The port returns the credit through
       the returned counter of its class, but the OM accepts returns only up
       to granted less returned, so the output's outstanding count stays one
       too high for good. In the cell build this needs a header error or a
       queue mismatch on an idle-credited cell. The fix is a return path for
       idle-credited cells, tested by a directed case of one idle-credited
       cell with a header error.
   * - A reset of one port's counters breaks the plane
     - ``make model`` (counterexample 2). Per-port reset is not built, and it
       needs the handshake of review case R3.

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Starvation by the second-flow rule
     - A lone flow whose VOMQs other ports keep non-empty may wait without
       bound, because the allocator has no age override.
   * - Credit budget per (class, source) in the credit scheduler
     - A budget holds 15 credits. A heavy flow mixed with many light flows
       from one source can wait for its top-up. No test covers it.
   * - Credit scheduler tables without SECDED
     - The copies of the ports' counters are repaired by absolute messages,
       but the allowance and last-sent values are not.
   * - Credit-hold and idle-return accuracy
     - The ingress sweep visits each VOQ once every 256 slots, so credits
       can return up to 256 slots before ``CREDIT_HOLD_TIME``.
   * - Event counts lost in the ingress OR
     - The top ORs the receiver's, VOQ manager's and scheduler's events, so
       two corrections in one cycle count once.
