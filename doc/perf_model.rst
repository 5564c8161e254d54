Slot-level performance model
============================

The performance model (``dv/perf/perf_model.cpp``) is a small C++ program
that runs the cell fabric slot by slot at n = k = m = 8. It is a design aid
for the schedule and the allocator ranking. It never supplies expected
values to an RTL test. You run it with ``make perf``, which builds it into
``build/perf`` and prints the results table. Every figure on this page comes
from ``make perf`` unless the text names ``make perf PERF_ARGS=--all``.

What the model contains
-----------------------

The model follows the pipeline offsets of ``msf_pkg``. Logical and real
slots are unbounded integers, so the model has no slot counter wrap.

* Ingress: a 1,024-cell buffer per port with VOQs per (output, class), and
  admission while the VOQ is shorter than the free buffer (``THRESH_SHIFT``
  of 0). Cells take an idle credit when their VOQ has no cell waiting for a
  credit, and are requested otherwise.
* Reports: every real slot Y each port reports, per (OM, class), its
  launchable cells and flows saturating at 3, for logical slot Y + 7, with
  the grants received up to Y - 1.
* Allocator: the exact occupancy of all 512 VOMQs, service before arrival,
  the in-flight subtraction of the last two decisions, the VOMQ limit of
  32, class 0 strict, and the ranking under test. The grant reaches the port
  in real slot T - 5.
* Port: the VOQ pick by round-robin among credited flows that are not held,
  the release slot T + 1 + k q, and a void when no flow qualifies.
* VOMQs and OM: every VOMQ is served in its scheduled slot. The model checks
  that every cell leaves exactly in T + w + k q, that the allocator's q
  equals the VOMQ length at entry, and that order holds per (source, output,
  class). Each output sends one cell per slot in arrival order.
* Credits: a cap of 128 per output, one credit per output per slot, idle
  credits one per source up to 64 per output, and increment messages on the
  request and credit plane, one per port per OM every k slots, each carrying
  one counter, with ``LANE_LAT`` of 2. Idle credits are not returned and
  credits are not reclaimed (``IDLE_RET_TIME`` and ``CREDIT_HOLD_TIME`` are
  left out).
* Reference: an ideal output-queued switch with unbounded queues sees the
  same arrivals and gives the "OQ delay" column.

Traffic runs in class 1. Every pattern offers 0.98 per port, except the
isolation case.

.. list-table:: Patterns
   :header-rows: 1

   * - Name
     - Traffic
   * - uniform
     - Bernoulli, destinations uniform over 64 outputs
   * - onoff10, onoff30
     - ON-OFF bursts with geometric lengths of mean 10 and 30 cells to one
       uniform destination per burst
   * - diagonal
     - input u sends 0.6 of its load to output u and 0.4 to output u + 1
   * - hotspot
     - half of the load of input u to output u, the rest uniform
   * - one_om
     - every port of IM i sends uniformly to the 8 outputs of OM i
   * - perm
     - IP(i,s) to OP((i - s) mod 8, s)
   * - transpose
     - IP(i,s) to OP(s, i), an admissible permutation added as a probe
   * - isolation
     - inputs 0 to 15 at full rate into output 0, the other 48 inputs at 0.6
       uniform over outputs 1 to 63, run with and without the hot inputs

Each run has 5,000 warm-up slots and measures 20,000 slots. "deliv/off" is
cells leaving the outputs over cells offered in the measured slots. "drops"
counts ingress drops in the measured slots. Delays are in slots from arrival
at the ingress to departure from the output, for cells that arrived after
the warm-up. "VOMQ" is the mean VOMQ occupancy over all 512 VOMQs and
"voids" is voids per grant.

Results
-------

The rows below use the ``im_to_cim`` of ``msf_pkg`` (IM rotation
(s + t + f)). "shortest" is the ranking of the architecture, and
"2nd-flow" is the ranking that the RTL implements: a pair whose VOMQ holds
cells (q of one or more) is feasible only while the port reports at least
two launchable flows for it after the grants in flight.

.. list-table:: ``make perf``, IM rotation (s + t + f)
   :header-rows: 1

   * - Pattern
     - Ranking
     - deliv/off
     - drops
     - mean delay
     - max delay
     - OQ delay
     - VOMQ
     - voids
   * - uniform
     - 2nd-flow
     - 1.0002
     - 0
     - 65.5
     - 592
     - 23.9
     - 0.814
     - 0.0002
   * - onoff10
     - 2nd-flow
     - 0.9876
     - 0
     - 464.9
     - 5,623
     - 289.7
     - 0.748
     - 0.0002
   * - onoff30
     - 2nd-flow
     - 0.9642
     - 23,381
     - 865.7
     - 8,480
     - 519.7
     - 0.694
     - 0.0002
   * - diagonal
     - 2nd-flow
     - 0.9264
     - 92,174
     - 185.5
     - 2,635
     - 12.1
     - 0.905
     - 0.0000
   * - hotspot
     - 2nd-flow
     - 1.0000
     - 0
     - 74.4
     - 1,298
     - 18.9
     - 0.844
     - 0.0001
   * - one_om
     - 2nd-flow
     - 0.9546
     - 27,520
     - 670.9
     - 1,806
     - 22.2
     - 0.935
     - 0.0000
   * - perm
     - 2nd-flow
     - 0.2392
     - 954,210
     - 1,715.0
     - 4,107
     - 1.0
     - 0.179
     - 0.0000
   * - transpose
     - 2nd-flow
     - 0.8934
     - 133,682
     - 92.7
     - 3,710
     - 1.0
     - 0.538
     - 0.0000
   * - uniform
     - shortest
     - 1.0009
     - 0
     - 66.7
     - 613
     - 23.9
     - 1.248
     - 0.0004
   * - onoff10
     - shortest
     - 0.9901
     - 0
     - 433.3
     - 5,654
     - 289.7
     - 1.170
     - 0.0005
   * - onoff30
     - shortest
     - 0.9700
     - 16,580
     - 840.9
     - 8,763
     - 519.7
     - 1.160
     - 0.0006
   * - diagonal
     - shortest
     - 0.8798
     - 142,352
     - 595.7
     - 2,941
     - 12.1
     - 0.905
     - 0.0026
   * - hotspot
     - shortest
     - 0.5586
     - 550,342
     - 912.0
     - 10,073
     - 18.9
     - 4.552
     - 0.0018
   * - one_om
     - shortest
     - 0.9546
     - 27,520
     - 670.9
     - 1,806
     - 22.2
     - 0.935
     - 0.0000
   * - perm
     - shortest
     - 0.2410
     - 951,989
     - 2,176.6
     - 2,324
     - 1.0
     - 0.234
     - 0.0000
   * - transpose
     - shortest
     - 0.5648
     - 545,792
     - 795.4
     - 4,070
     - 1.0
     - 0.448
     - 0.0000

.. list-table:: ``make perf``, isolation (background mean delay in slots)
   :header-rows: 1

   * - IM rotation
     - Ranking
     - With hot inputs
     - Without
     - Change
     - Background drops
   * - (s + t + f)
     - 2nd-flow
     - 17.47
     - 17.43
     - +0.2 %
     - 0
   * - (s + t + f)
     - shortest
     - 20.06
     - 19.51
     - +2.9 %
     - 0
   * - (s + t + f + i)
     - 2nd-flow
     - 17.47
     - 17.43
     - +0.2 %
     - 0

Against the targets (no drops and delivered within 1 % of offered at 0.98,
background delay within 10 %), the shipped configuration meets uniform,
hotspot and isolation. It misses onoff10 (0.9876 with no drop, so the
backlog still grows over the window), onoff30 (drops, which the ideal
output-queued switch with the same buffer and cap also has by the design
review's estimate), diagonal (0.9264), one_om (0.9546) and the permutation
(0.2392). These misses are known issues.

Why the patterns miss
---------------------

The permutation fails as the concern stated before the model was run. With
the rotation (s + t + f), the ports bound for one OM satisfy i - s = const,
so during a frame they all meet central points on one diagonal r - p. A VOMQ
can then take up to 8 cells in a frame and needs 64 slots to drain, and the
hold of 1 + k q slots stops each single flow.

Diagonal and hotspot load a single flow per input with 0.4 to 0.6 of line
rate. Under the hold-down rule such a flow runs only while it finds its VOMQ
empty, because one cell entering a VOMQ with q = 1 stops the flow for 9
slots. The "2nd-flow" rule keeps a lone flow out of non-empty VOMQs, which
lifts hotspot from 0.5586 to 1.0000 and diagonal from 0.8798 to 0.9264.

one_om does not change with the ranking or the IM rotation. Each port sends
to the 8 outputs of one OM, and it meets that OM on the plane once every k
slots with one counter per message, so each of its 8 request counters moves
once every 64 slots, and the credits come back the same way. Credited
cells, not the allocator, limit this pattern.

Alternatives tried
------------------

The first four rows below come from ``make perf``. The first-fit and
exact-departure rows come from the same model with all rankings enabled,
which ``make perf PERF_ARGS=--all`` selects. They were taken from a run of
an earlier build of the model whose other rows match ``make perf`` exactly,
and have not yet been repeated with the command as shipped.

.. list-table:: Alternatives, delivered over offered
   :header-rows: 1

   * - Alternative
     - uniform
     - diagonal
     - hotspot
     - one_om
     - perm
     - transpose
   * - (s + t + f), shortest (architecture)
     - 1.0009
     - 0.8798
     - 0.5586
     - 0.9546
     - 0.2410
     - 0.5648
   * - (s + t + f), 2nd-flow (RTL)
     - 1.0002
     - 0.9264
     - 1.0000
     - 0.9546
     - 0.2392
     - 0.8934
   * - (s + t + f + i), shortest
     - 1.0009
     - 0.8581
     - 0.5541
     - 0.9546
     - 0.5714
     - 0.2410
   * - (s + t + f + i), 2nd-flow
     - 1.0002
     - 0.9504
     - 1.0000
     - 0.9546
     - 0.9063
     - 0.2392
   * - (s + t + f), first fit without the shortest rule
     - 0.6411
     - 0.7315
     - 0.5227
     - 0.9546
     - 0.2410
     - 0.5648
   * - (s + t + f), exact departure instead of the hold
     - 0.5057
     - 0.0913
     - 0.5178
     - 0.9492
     - 0.5547
     - 0.5714

The IM rotation (s + t + f + i) mod m keeps every stage a permutation and
still takes each input through every central point once per k m slots. It
lifts the permutation from 0.2392 to 0.9063 and diagonal to 0.9504, but the
ports that share a diagonal during a frame are then those with equal s, so
the transpose IP(i,s) to OP(s, i) falls to 0.2392. Every rotation of this
family has such a bad admissible permutation, because within a frame the
feeders of a central point always form one of k fixed lines of inputs.

The exact-departure rule let a flow launch whenever its cell would leave
after its predecessor, with the allocator picking the flow itself (an
upper bound for any port-side version). It ratchets the departure slots and
the VOMQ depth (mean 14 cells at uniform load), as the design review found
for the per-(port, OM) draft rule. First fit shows that the shortest-VOMQ
preference carries uniform and bursty traffic.

Known gaps of the model
-----------------------

The model runs one class. It returns no idle credits, reclaims no credits,
sends no absolute plane messages and models no errors. It keeps its own
slot numbers unbounded. The RTL matches its allocator only in the rules
listed above, and the pipeline of the ports is taken from the offsets, not
from the RTL.
