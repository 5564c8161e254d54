Slot-level performance model
============================

The performance model (``dv/perf/perf_model.cpp``) is a small C++ program
that runs the cell fabric slot by slot at n = k = m = 8, or at 4 with
``--ports=16``. It is a design aid for the schedule and the allocator
ranking. It never supplies expected values to an RTL test. You run it with
``make perf``, which builds it into ``build/perf`` and prints the results
table. Every figure on this page names the ``PERF_ARGS`` it was run with.

.. list-table:: Model options (``make perf PERF_ARGS="..."``)
   :header-rows: 1

   * - Option
     - Effect
   * - ``--ports=16``, ``--ports=64``
     - fabric size, 64 by default
   * - ``--harness``
     - the patterns of the Verilator harness, in all four classes, or in
       one class when ``--classes=1`` follows
   * - ``--classes=4``
     - every cell, or every burst, in a random class instead of class 1
   * - ``--rank=NAME``, ``--sched=NAME``
     - run one allocator ranking and IM rotation only, named as in the
       result table
   * - ``--pattern=NAME,...``, ``--no-isolation``
     - run the listed patterns only (``isolation`` runs as its pair), or
       leave out the isolation pair
   * - ``--diag``
     - add a line per run that splits the port-slots by outcome
   * - ``--fallback-q=N``, ``--fallback-flows=N``, ``--fallback-single``
     - bounds of the fallback ranking: the deepest VOMQ a lone flow may
       enter (1), the reported flows a port needs (3), and a fallback only
       for a pair with one launchable cell
   * - ``--all``
     - every ranking with the rotations (s + t + f) and (s + t + f + i)
   * - ``--plane=vector``
     - the vector plane of the microarchitecture (two words per meeting,
       two group fields per word, deltas up to 15), instead of one counter
       per message (``--plane=counter``, the default)
   * - ``--resync=N``
     - with the vector plane, word 1 of every N-th meeting is absolute and
       carries no increment (8, the reset value of ``RESYNC_INTERVAL``)
   * - ``--hold-depth=N``
     - the refined hold with a depth bound of N (0 to 4, 0 by default for
       the reference hold alone)
   * - ``--depth-rank``
     - offer held flows at their depth steps as ordinary feasible pairs;
       without it they are offered only to a port-slot that would go
       without a grant
   * - ``--attribute``
     - run the reference model on the same arrivals and print the
       attribution table (section "Burst loss attribution")
   * - ``--idle-limit=N``
     - idle credits parked per output at most (64, the model's default,
       always capped at half the credit cap)
   * - ``--request-window=N``
     - a port keeps at most N cells credited or requested and requests
       the rest oldest first, two a slot at most (no limit by default)
   * - ``--source-share=N``, ``--share-soft``, ``--share-output``
     - the source share of the credit schedulers (section "Source share")
   * - ``--share-class``, ``--share-strict0``
     - the class policy of the share: within each class only, or class 0
       strict with the share across the weighted classes (section "Source
       share"); without either the share applies across all classes
   * - ``--share-owed=N``, ``--share-fair=N``
     - with ``--share-strict0``, the bound on the grants a weighted class
       may be owed against its turn, and every N-th grant of a class taken
       past the share (section "Source share")
   * - ``--share-stale``, ``--share-class-ptr``, ``--share-lag=N``
     - under flags a slot old, one source pointer per class with
       ``--share-strict0``, and a count that ends N slots after the
       departure (section "Share in the RTL against the model")
   * - ``--wait-tie``
     - among VOMQs of equal occupancy, the one with the shortest VOMQ wait
       wins, as the RTL ranks, in place of a round-robin pointer
   * - ``--lone-first``, ``--cells-rank``
     - ranking candidates: pairs without a second released flow first, or
       pairs with more reported cells first, ahead of the occupancy
   * - ``--follow``, ``--lone-q=N``
     - candidates: the flow of a pair's latest grant in flight, at q of 1 or
       more, may enter a VOMQ as deep or deeper up to the hold depth bound,
       and a lone released flow may enter a VOMQ of up to N cells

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
* Allocator: the exact occupancy of all k m k VOMQs, service before
  arrival, the in-flight subtraction of the last two decisions, the VOMQ
  limit of 32, class 0 strict, classes 1 to 3 in turn (weights of 1), and
  the ranking under test. The grant reaches the port in real slot T - 5.
* Port: the VOQ pick by round-robin among credited flows that are not held,
  the release slot T + 1 + k q, and a void when no flow qualifies.
* VOMQs and OM: every VOMQ is served in its scheduled slot. The model checks
  that every cell leaves exactly in T + w + k q, that the allocator's q
  equals the VOMQ length at entry, and that order holds per (source, output,
  class). Each output sends one cell per slot in arrival order.
* Credits: a cap of 128 per output, one credit per output per slot (class 0
  first, then classes 1 to 3 in turn), idle credits one per source up to 64
  per output, and increment messages on the request and credit plane with
  ``LANE_LAT`` of 2. With ``--plane=counter`` each meeting of a port and an
  OM carries one counter. With ``--plane=vector`` it carries four fields
  (three when word 1 is absolute), each with one group of n counters and
  deltas up to 15, picked as the microarchitecture's pick order says:
  idle used first, then requested classes round-robin at the port, and
  granted classes and parked round-robin at the OM. Idle credits are not
  returned and credits are not reclaimed (``IDLE_RET_TIME`` and
  ``CREDIT_HOLD_TIME`` are left out), so the model has no returned or
  idle-returned traffic.
* Plane lag: "req lag" is the time from a request to the slot in which
  the OM applies it, and "crd lag" from a credit issued to the slot in
  which the port applies it, as mean and maximum over the measured slots.
* Refined hold (``--hold-depth``): each VOQ keeps the key T + k q of its last
  cell. A held flow may be granted into a VOMQ of q' cells, 1 <= q' <= N,
  when T' + k q' is above its key. The report adds, per (OM, class), the
  held flows per depth step and their credited cells, and the port's pick
  applies the same rule with the granted q. The model fails the run if a
  cell leaves before its predecessor.
* Reference: an ideal output-queued switch with unbounded queues sees the
  same arrivals and gives the "OQ delay" column. It has no ingress buffer,
  credits or drops, so it gives no throughput figure. With
  ``--attribute`` the harness's reference model (``dv/model``), with the
  same 1,024-cell buffer, credit cap and drop rules, also sees the same
  arrivals, and its delivered over offered and drops are printed beside
  the fabric's.

Traffic runs in class 1 unless ``--classes=4``, or ``--harness`` without a
later ``--classes=1``, is given.
Every pattern offers 0.98 per port, except the isolation case, which runs
at 64 ports only.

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
   * - burst10, burst30 (``--harness``)
     - as onoff10 and onoff30, with a random class per burst
   * - unbalanced (``--harness``)
     - 0.6 of the load of input u to output u, the rest uniform
   * - hotspot_far (``--harness``)
     - half of the load of input u to output (u + N / 2) mod N, the rest
       uniform (the harness's hotspot)
   * - om_flows (``--harness``)
     - every port of IM i uniformly to the outputs of OM (i + 3) mod k
   * - permutation, transpose (``--harness``)
     - as perm and transpose

Each run has 5,000 warm-up slots and measures 20,000 slots. "deliv/off" is
cells leaving the outputs over cells offered in the measured slots. "drops"
counts ingress drops in the measured slots. Delays are in slots from arrival
at the ingress to departure from the output, for cells that arrived after
the warm-up. "VOMQ" is the mean VOMQ occupancy over all 512 VOMQs and
"voids" is voids per grant. On bursts 5,000 slots do not bring the queues
to their steady state (section "Warm-up of the throughput runs"), so the
model's burst figures understate every configuration, and they are meant to
be compared with each other and with the reference model on the same
arrivals, not with the target.

With ``--diag`` each run adds a line that splits the measured port-slots.
"grant" is the share with a grant, "q>0" the share granted into a non-empty
VOMQ. A port-slot without a grant is counted as "empty" (no cell at the
ingress), "no credit" (cells, none credited), "held" (credited cells, none
launchable), "in flight" (launchable cells, all taken by the two grants in
flight), "2nd-flow rule" (a launchable lone flow kept out of a non-empty
VOMQ) or "VOMQ full". "fallback" is the share of port-slots granted through
the fallback rule below. The backlog and credited cells are per port, the
outstanding credits per output, all as means over the slots.

In one class, ``--diag`` also follows the heavy flow of every port (the hot
output, the diagonal output or the permutation's destination) and splits
the port-slots in which that flow holds a credited cell by the first reason
that holds: its pair was granted, its pair was feasible but another pair
won, the age override took the slot, the second-flow rule kept the released
flow out of a VOMQ that holds cells, the hold kept the flow out of the VOMQ
it met, or the grants in flight and the report left no cell or flow. For
the two permutations it adds the share of port-slots whose cell could
leave, from an empty VOMQ, in a service slot that no other port's visit of
that VOMQ reaches under the IM rotation.

Plane, hold and IM rotation
---------------------------

Three parts of the design were chosen with the model: the vector plane,
the refined hold with a depth bound of 2, and the IM rotation
(s + t + (f xor i)) mod m. Each has an option of its own, so every column
below can be run again. The microarchitecture specifies all three.

Every run in this section uses ``--classes=4 --rank=fallback
--no-isolation`` at 64 ports, with the further ``PERF_ARGS`` of the table.

.. list-table:: Before and after, 64 ports, four classes, delivered over offered (drops)
   :header-rows: 1

   * - Pattern
     - before (no further options)
     - ``--plane=vector``
     - and ``--hold-depth=2 --depth-rank``
     - after: and ``--sched=(s+t+(f^i))``
   * - uniform
     - 1.0000 (0)
     - 1.0001 (0)
     - 1.0000 (0)
     - 1.0000 (0)
   * - onoff10
     - 0.9779 (0)
     - 0.9792 (0)
     - 0.9853 (0)
     - 0.9862 (0)
   * - onoff30
     - 0.9091 (99,967)
     - 0.9089 (100,553)
     - 0.9188 (87,378)
     - 0.9187 (87,920)
   * - diagonal
     - 0.9484 (47,713)
     - 0.9674 (37,074)
     - 0.9778 (24,873)
     - 0.9758 (23,844)
   * - hotspot
     - 0.9999 (0)
     - 1.0001 (0)
     - 1.0001 (0)
     - 1.0001 (0)
   * - one_om
     - 0.4586 (678,954)
     - 0.9998 (0)
     - 0.9998 (0)
     - 0.9998 (0)
   * - perm
     - 0.2391 (956,272)
     - 0.2391 (956,691)
     - 0.4019 (749,956)
     - 0.8495 (177,196)
   * - transpose
     - 0.8933 (134,424)
     - 0.8934 (134,536)
     - 0.9025 (113,812)
     - 0.5055 (619,503)

.. list-table:: Plane lag in slots, mean / maximum over the measured cells
   :header-rows: 1

   * - Pattern
     - before, req lag
     - before, crd lag
     - after, req lag
     - after, crd lag
   * - uniform
     - 32.3 / 226
     - 19.5 / 204
     - 6.6 / 18
     - 6.4 / 17
   * - diagonal
     - 32.6 / 81
     - 35.3 / 73
     - 6.9 / 18
     - 6.0 / 17
   * - hotspot
     - 26.4 / 138
     - 21.4 / 145
     - 6.9 / 18
     - 5.9 / 17
   * - one_om
     - 118.6 / 282
     - 134.8 / 257
     - 7.4 / 18
     - 6.3 / 17

The lags of the other patterns are below 8 / 18 after the change. The
largest lag seen, 18 slots, is two meetings and ``LANE_LAT``, inside the
bound of 27 and 19 slots that the microarchitecture derives.

With ``resync_interval`` of 0 or 1, word 1 of every meeting is absolute, and
the plane chapter bounds the lags at 35 slots for requests and 27 for
credits. The table below is the "after" configuration with ``--resync=1``
added (``make perf PERF_ARGS="--classes=4 --rank=fallback --no-isolation
--plane=vector --hold-depth=2 --depth-rank '--sched=(s+t+(f^i))'
--resync=1"``).

.. list-table:: Absolute word in every meeting (``--resync=1``), 64 ports, four classes
   :header-rows: 1

   * - Pattern
     - delivered over offered (drops)
     - req lag, mean / maximum
     - crd lag, mean / maximum
   * - uniform
     - 1.0000 (0)
     - 7.1 / 34
     - 6.5 / 25
   * - onoff10
     - 0.9858 (0)
     - 6.5 / 26
     - 5.6 / 25
   * - onoff30
     - 0.9199 (86,113)
     - 6.5 / 18
     - 5.6 / 18
   * - diagonal
     - 0.9803 (18,418)
     - 10.4 / 26
     - 9.4 / 25
   * - hotspot
     - 1.0001 (0)
     - 10.3 / 34
     - 7.8 / 25
   * - one_om
     - 0.9998 (0)
     - 12.7 / 34
     - 10.4 / 25
   * - perm
     - 0.8493 (180,031)
     - 10.3 / 26
     - 9.3 / 25
   * - transpose
     - 0.5050 (619,112)
     - 9.3 / 18
     - 8.4 / 17

The largest lags, 34 and 25 slots, stay inside the bounds of 35 and 27
slots. Delivered over offered stays within 0.005 of the "after" column of
the first table on every pattern. The lags and the loop are longer than
with the default interval of 8, but the 128-credit cap still covers them.

The vector plane alone lifts flows into one OM from 0.46 to 1.00 and
diagonal from 0.95 to 0.97. With one counter per meeting the 32 requested
counters of a port toward one OM each moved once in 256 slots, and the
outputs waited for requests and ports for credits, as the lags above show.

The isolation case with all three changes (``--classes=4 --rank=fallback
--plane=vector --hold-depth=2 --depth-rank --sched=(s+t+(f^i))``, isolation
included) gives a background mean delay of 15.98 slots with the hot inputs
and 15.92 without (+0.4 %), with no background drop.

Bursts of 30 still drop, and review finding D9 shows that a 1,024-cell
ingress buffer drops cells on this pattern even in an ideal switch. Bursts
of 10 and diagonal also miss, and the permutations stay far below the
target. The section "Burst loss attribution" below finds where the loss of
bursts lies.

Refined hold
~~~~~~~~~~~~

.. list-table:: Refined hold variants, vector plane, (s + t + f), delivered over offered
   :header-rows: 1

   * - Variant (``PERF_ARGS`` besides those above)
     - onoff10
     - onoff30
     - diagonal
     - hotspot
     - perm
     - transpose
   * - none (``--plane=vector``)
     - 0.9792
     - 0.9089
     - 0.9674
     - 1.0001
     - 0.2391
     - 0.8934
   * - held flows, bound 1, fill only (``--hold-depth=1``)
     - 0.9849
     - 0.9215
     - 0.9767
     - 1.0001
     - 0.3450
     - 0.8873
   * - held flows, bound 2, fill only (``--hold-depth=2``)
     - 0.9853
     - 0.9219
     - 0.9784
     - 1.0001
     - 0.3923
     - 0.8873
   * - held flows, bound 1 (``--hold-depth=1 --depth-rank``)
     - 0.9857
     - 0.9237
     - 0.9758
     - 1.0001
     - 0.3435
     - 0.9025
   * - held flows, bound 2 (``--hold-depth=2 --depth-rank``), chosen
     - 0.9853
     - 0.9188
     - 0.9778
     - 1.0001
     - 0.4019
     - 0.9025

A bound of 2 is never more than 0.005 below a bound of 1 and lifts the
permutation from 0.34 to 0.40, so the bound is 2. Deeper bounds for held
flows are the candidates ``--hold-depth=3`` and ``--hold-depth=4`` of the
section "Candidate changes".

IM rotation
~~~~~~~~~~~

.. list-table:: IM rotation, vector plane and refined hold (``--hold-depth=2 --depth-rank --sched=NAME``), delivered over offered
   :header-rows: 1

   * - Pattern
     - (s + t)
     - (s + t + f)
     - (s + t + f + i)
     - (s + t + (f xor i))
   * - uniform
     -
     - 1.0000
     - 1.0000
     - 1.0000
   * - onoff10
     -
     - 0.9853
     - 0.9853
     - 0.9862
   * - onoff30
     -
     - 0.9188
     - 0.9188
     - 0.9187
   * - diagonal
     -
     - 0.9778
     - 0.9924
     - 0.9758
   * - hotspot
     -
     - 1.0001
     - 1.0001
     - 1.0001
   * - one_om
     -
     - 0.9998
     - 0.9998
     - 0.9998
   * - perm
     - 0.1276
     - 0.4019
     - 0.5595
     - 0.8495
   * - transpose
     - 1.0000
     - 0.9025
     - 0.3859
     - 0.5055
   * - worst case
     - 0.1276
     - 0.4019
     - 0.3859
     - 0.5055

The (s + t) column was run for the two permutations only (``--pattern=``).
The rotation (s + t + (f xor i)) has the best worst case, 0.51 on the
transpose against 0.40 on the permutation for (s + t + f), and stays within
0.002 of (s + t + f) on every pattern of the reference document. It is
therefore the chosen rotation. Within a frame the ports that share a
diagonal of central points change with the frame, so neither permutation
keeps one diagonal for a whole k m period. It keeps the property of finding
D1: for a fixed i the map f to f xor i is a bijection, so every input still
visits every central point once per k m slots. No rotation tried reaches
the target on both permutations, and the miss stays listed.

Burst loss attribution
----------------------

With ``--attribute`` the model takes two counts over the measured window.
The first is every output-slot in which an output sends no cell while
cells for it wait in the fabric (at an ingress port, in launch or in a
VOMQ). The second is every port-slot in which a port holds a credited cell
and launches nothing. Each slot is counted once under the first reason that
holds, in the order of the tables below, and once more under every reason
that holds. The state is the one at the output's slot y. A flow counts as
held when its release slot is after y + 6, the logical slot of the
allocator decision taken in the same real slot, and the reasons of a pair
come from that decision. The run also steps the harness's reference model
on the same arrivals and prints its figures beside the fabric's. The model
fails the run when an idle output with waiting cells has none of the
reasons, or when an output's credits do not add up to its outstanding
count.

.. list-table:: Reasons for an idle output with waiting cells, in the order applied
   :header-rows: 1

   * - Reason
     - Holds when
   * - 1 no credit free under the cap
     - the output has all 128 credits out and a cell for it has none
   * - 2 credited cells held down
     - a credited cell for the output belongs to a held flow
   * - 3 credited cells not granted
     - a credited cell for the output belongs to a released flow
   * - 4 cells in VOMQs or launch
     - a granted cell for the output has not yet left its VOMQ
   * - 5 uncredited cells, cap free
     - a cell waits for a request or a credit on the plane
   * - 6 egress
     - not modelled, because every output sends one cell per slot while
       its queue holds one

Under reason 3 the slot takes the reason of the port whose decision came
nearest to a grant, in this order: the pair (OM, class) was granted, it
lost to a pair of its own class by the VOMQ ranking, it lost to another
class by the class policy, it was kept out by the lone-flow rule, its VOMQ
was at the limit, its reported cells were taken by the grants in flight,
or the port's report did not yet show it. A port-slot with a credited cell
and no launch is counted, in this order, as every credited flow held, cells
not yet reported, cells taken by the grants in flight, lone flow kept out
of a VOMQ that holds cells, VOMQ at the limit, or a grant that became a
void at the pick.

Bursts at 64 ports
~~~~~~~~~~~~~~~~~~

The first three columns of the table were produced by ``make perf
PERF_ARGS="--classes=4 --rank=fallback --plane=vector --hold-depth=2
--depth-rank '--sched=(s+t+(f^i))' --pattern=uniform,burst10,burst30
--attribute"``, the configuration of the RTL. The last two add the source
share of the section "Source share" (``--source-share=8 --share-soft
--share-output`` and ``--pattern=burst10,burst30``). Uniform traffic is
given for comparison: at 0.98 load an output idles in 2% of its slots even
when nothing is lost, and a cell is then usually on its way to it. Shares
are of all output-slots or of all port-slots.

.. list-table:: 64 ports, four classes, attribution
   :header-rows: 1

   * - Figure
     - uniform
     - burst10
     - burst30
     - burst10, share
     - burst30, share
   * - delivered over offered (drops)
     - 1.0000 (0)
     - 0.9862 (0)
     - 0.9187 (87,920)
     - 0.9929 (0)
     - 0.9804 (1,830)
   * - reference model on the same traffic
     - 1.0000 (0)
     - 0.9937 (0)
     - 0.9834 (980)
     - 0.9937 (0)
     - 0.9834 (980)
   * - output-slots idle with cells waiting
     - 0.0201
     - 0.0338
     - 0.1000
     - 0.0273
     - 0.0395
   * - 1 no credit free under the cap
     - 0.0000
     - 0.0268
     - 0.0977
     - 0.0131
     - 0.0348
   * - 2 credited cells held down
     - 0.0015
     - 0.0048
     - 0.0010
     - 0.0101
     - 0.0029
   * - 3 credited cells not granted
     - 0.0185
     - 0.0022
     - 0.0011
     - 0.0040
     - 0.0017
   * - 3, pair granted in the decision
     - 0.0125
     - 0.0011
     - 0.0004
     - 0.0019
     - 0.0006
   * - 3, lost by the VOMQ ranking
     - 0.0013
     - 0.0004
     - 0.0002
     - 0.0006
     - 0.0002
   * - 3, lost by the class policy
     - 0.0033
     - 0.0006
     - 0.0004
     - 0.0012
     - 0.0006
   * - 3, lone flow kept out
     - 0.0014
     - 0.0001
     - 0.0002
     - 0.0003
     - 0.0004
   * - 3, VOMQ limit, grants in flight or not reported
     - 0.0001
     - 0.0000
     - 0.0000
     - 0.0000
     - 0.0000
   * - 4 cells in VOMQs or launch
     - 0.0000
     - 0.0000
     - 0.0001
     - 0.0000
     - 0.0001
   * - 5 uncredited cells, cap free
     - 0.0000
     - 0.0000
     - 0.0000
     - 0.0000
     - 0.0000
   * - reasons 1 to 5 present
     - 0 / 0.0015 / 0.0200 / 0.0201 / 0.0180
     - 0.0268 / 0.0279 / 0.0337 / 0.0337 / 0.0059
     - 0.0977 / 0.0825 / 0.0990 / 0.0997 / 0.0011
     - 0.0131 / 0.0216 / 0.0272 / 0.0272 / 0.0122
     - 0.0348 / 0.0329 / 0.0389 / 0.0392 / 0.0022
   * - under reason 1, credits as idle credits / on the plane / held flows / released flows / VOMQs
     -
     - 21.1 / 3.6 / 17.1 / 75.8 / 10.4
     - 7.7 / 3.3 / 30.4 / 77.7 / 8.9
     - 42.3 / 3.4 / 15.9 / 55.8 / 10.6
     - 26.9 / 3.2 / 24.3 / 64.2 / 9.4
   * - under reason 1, ports holding the output's credited cells
     -
     - 10.1
     - 6.4
     - 8.9
     - 6.7
   * - port-slots with a credited cell and no launch
     - 0.0196
     - 0.0330
     - 0.0953
     - 0.0263
     - 0.0384
   * - every credited flow held
     - 0.0000
     - 0.0039
     - 0.0188
     - 0.0021
     - 0.0034
   * - not yet reported, or taken by grants in flight
     - 0.0016
     - 0.0019
     - 0.0073
     - 0.0015
     - 0.0021
   * - lone flow kept out, VOMQ not empty
     - 0.0180
     - 0.0271
     - 0.0691
     - 0.0225
     - 0.0327
   * - VOMQ limit, or void at the pick
     - 0.0000
     - 0.0001
     - 0.0001
     - 0.0002
     - 0.0001
   * - credited flows per port with a credited cell
     - 7.2
     - 11.9
     - 8.0
     - 11.7
     - 10.4

The reference model moves a cell to its output as soon as the output
grants it a credit, so its outputs never idle while cells wait in the
switch. From the two ratios, the fabric's outputs idle in 0.0074 (bursts of
10) and 0.063 (bursts of 30) more of their slots than the reference
model's, and almost every idle slot of the fabric has cells waiting for its
output. The reasons show that the loss lies in the credit loop and the
ports rather than in the allocator or the VOMQs:

* In 79% and 98% of those slots all 128 credits of the output are out, and
  about 76 to 78 of them sit at the ports as credited cells of released
  flows, 17 to 30 as credited cells of held flows, about 10 in VOMQs and
  the rest as idle credits or on the plane.
* Those credited cells are held by only 6 to 10 ports. The credit
  scheduler serves the sources with requests round-robin, one credit per
  slot, and a source with a burst keeps requesting, so whole bursts become
  credited in one flow each.
* A port launches at most one cell per slot, and a flow that enters a VOMQ
  which holds cells is held for its departure. The lone-flow rule and the
  holds leave the ports without a launch in 0.033 and 0.095 of their slots
  although they hold credited cells (0.027 and 0.069 from the lone-flow
  rule alone). The ports then fall behind the offered 0.98, and with bursts
  of 30 their buffers overflow.
* The allocator is seldom the first reason (reason 3 in 0.002 and 0.001 of
  output-slots), the VOMQ limit is never reached, and requests or credits
  on the plane are never the first reason.

With the source share the ports hold credited cells of more flows (10.4
against 8.0 with bursts of 30), the port-slots without a launch fall to
0.026 and 0.038, and the outputs at the cap with cells waiting fall to
0.013 and 0.035 of their slots.

The permutation and the transpose lose the same way with one source per
output. In the run of the first row of the candidate table below, reason 1
holds in 0.16 and 0.50 of their output-slots, with 73 to 80 of the credits
in held flows at that one port, which is the known cost of the hold-down
for a lone flow.

Probed RTL at 16 ports
~~~~~~~~~~~~~~~~~~~~~~

``make perf-rtl PERF_RTL_PATTERNS="burst10 burst30"`` builds the 16-port
harness with the probes of ``dv/perf/probe`` bound in and runs the
throughput test. The probes copy the credited and released VOQs from the
hold states of every ingress scheduler, the decision of every allocator
port, and the outstanding count and request budgets of every credit
scheduler, and count the cells per output that enter the ingress buffer,
launch, reach the OM and leave the egress. ``dv/perf/probe_summary.py``
then counts the same reasons over the measured window. The probes cannot
tell credited from uncredited cells at an ingress port, so in the RTL
reason 1 holds when the output is at the cap with cells for it at an
ingress port, and reason 5 when such cells wait and the output is below
the cap. A reason 6 counts cells that have reached the OM but not left the
egress.

.. list-table:: 16 ports, four classes, attribution in the RTL and the model
   :header-rows: 1

   * - Figure
     - RTL, burst10
     - RTL, burst30
     - model, burst10
     - model, burst30
   * - delivered over offered (drops)
     - 0.9846 (0)
     - 0.9573 (4,491)
     - 0.9852 (0)
     - 0.9295 (16,166)
   * - reference model on the same traffic
     - 0.9890 (0)
     - 0.9827 (31)
     - 0.9931 (0)
     - 0.9823 (1,089)
   * - output-slots idle with cells waiting
     - 0.0340
     - 0.0617
     - 0.0346
     - 0.0891
   * - 1 no credit free under the cap
     - 0.0026
     - 0.0187
     - 0.0115
     - 0.0744
   * - 2 credited cells held down
     - 0.0180
     - 0.0237
     - 0.0120
     - 0.0055
   * - 3 credited cells not granted
     - 0.0133
     - 0.0193
     - 0.0110
     - 0.0092
   * - 3, pair granted in the decision
     - 0.0084
     - 0.0116
     - 0.0062
     - 0.0041
   * - 3, lost by the VOMQ ranking
     - 0.0020
     - 0.0028
     - 0.0015
     - 0.0014
   * - 3, lost by the class policy
     - 0.0025
     - 0.0043
     - 0.0028
     - 0.0031
   * - 3, lone flow kept out
     - 0.0003
     - 0.0006
     - 0.0004
     - 0.0006
   * - 3, VOMQ limit, grants in flight or not reported
     - 0.0000
     - 0.0000
     - 0.0000
     - 0.0000
   * - 4 cells in VOMQs or launch
     - 0.0000
     - 0.0000
     - 0.0001
     - 0.0000
   * - 5 cells at the ingress, cap free
     - 0.0000
     - 0.0000
     - 0.0000
     - 0.0000
   * - 6 cells in the OM buffer or egress
     - 0.0000
     - 0.0000
     -
     -
   * - reasons 1 to 4 present
     - 0.0026 / 0.0198 / 0.0339 / 0.0337
     - 0.0187 / 0.0339 / 0.0611 / 0.0610
     - 0.0115 / 0.0199 / 0.0344 / 0.0343
     - 0.0744 / 0.0449 / 0.0887 / 0.0881
   * - port-slots with a credited cell and no launch
     - 0.0322
     - 0.0587
     - 0.0332
     - 0.0802
   * - every credited flow held
     - 0.0015
     - 0.0031
     - 0.0047
     - 0.0141
   * - not yet reported, or taken by grants in flight
     - 0.0063
     - 0.0142
     - 0.0031
     - 0.0106
   * - lone flow kept out, VOMQ not empty
     - 0.0242
     - 0.0412
     - 0.0251
     - 0.0553
   * - VOMQ limit, or void at the pick
     - 0.0003
     - 0.0002
     - 0.0003
     - 0.0002

The RTL columns come from ``make perf-rtl PERF_RTL_PATTERNS="burst10
burst30"`` on seed 1, whose delivered ratios equal those of ``make
throughput MEASURE_PORTS=16``, so the probes do not disturb the fabric. The
reference model there is the harness's on the harness's traffic. The model
columns come from ``make perf PERF_ARGS="--ports=16 --classes=4
--rank=fallback --plane=vector --hold-depth=2 --depth-rank
'--sched=(s+t+(f^i))' --pattern=burst10,burst30 --attribute"``. Every idle
output-slot with cells waiting fell under one of the reasons in the RTL as
well.

The RTL and the model agree at the ports. The lone-flow rule is the main
reason why a port with credited cells launches nothing, in 0.024 and 0.041
of the port-slots in the RTL against 0.025 and 0.055 in the model. At the
outputs the RTL reaches the cap less often than the model (0.003 and 0.019
of output-slots against 0.012 and 0.074) and shows held flows in their
place, and it loses less on bursts of 30. The RTL returns credits that a
port holds too long and idle credits that it does not use, and budgets the
requests it sees per source, and the model does none of these. That may
explain the difference, but it was not measured. In the RTL nearly every
idle output also has cells in its OM buffer or egress FIFO that are not yet
due to leave (0.0337 of 0.0340 and 0.0611 of 0.0617 of output-slots), the
delay of the planned reads.

Candidate changes
~~~~~~~~~~~~~~~~~

Every row below is ``make perf PERF_ARGS="--classes=4 --rank=fallback
--plane=vector --hold-depth=2 --depth-rank '--sched=(s+t+(f^i))'
--pattern=uniform,burst10,burst30,unbalanced,hotspot_far,om_flows,permutation,transpose
--attribute"`` with the further options of its first column, at 64 ports
with four classes. Unbalanced is the harness's diagonal of 0.6, and
hotspot_far its hot spot. The last row is the reference model on the same
traffic.

.. list-table:: Candidates at 64 ports, four classes, delivered over offered (drops)
   :header-rows: 1

   * - Candidate (further ``PERF_ARGS``)
     - uniform
     - burst10
     - burst30
     - unbalanced
     - hotspot_far
     - om_flows
     - permutation
     - transpose
   * - none (the RTL configuration)
     - 1.0000 (0)
     - 0.9862 (0)
     - 0.9187 (87,920)
     - 1.0000 (0)
     - 1.0000 (0)
     - 0.9998 (0)
     - 0.8495 (177,196)
     - 0.5055 (619,503)
   * - hold depth bound 3 (``--hold-depth=3``)
     - 1.0001 (0)
     - 0.9845 (0)
     - 0.9126 (98,572)
     - 1.0001 (0)
     - 1.0000 (0)
     - 0.9998 (0)
     - 0.8495 (177,196)
     - 0.4691 (661,529)
   * - hold depth bound 4 (``--hold-depth=4``)
     - 1.0001 (0)
     - 0.9832 (0)
     - 0.9042 (112,481)
     - 1.0000 (0)
     - 0.9999 (0)
     - 0.9998 (0)
     - 0.8495 (177,196)
     - 0.4559 (678,949)
   * - allocator ranking without the fallback (``--rank=2nd-flow`` in place of ``--rank=fallback``)
     - 1.0000 (0)
     - 0.9726 (185)
     - 0.9113 (94,539)
     - 1.0000 (0)
     - 0.9699 (1,989)
     - 0.9998 (0)
     - 0.8752 (147,606)
     - 0.4700 (664,581)
   * - allocator ranking by the shortest VOMQ alone (``--rank=shortest`` in place of ``--rank=fallback``)
     - 1.0002 (0)
     - 0.9804 (0)
     - 0.8881 (139,061)
     - 0.4249 (721,717)
     - 0.5212 (600,758)
     - 0.9998 (0)
     - 0.6295 (466,545)
     - 0.3885 (766,686)
   * - fallback into VOMQs of two cells (``--fallback-q=2``)
     - 1.0000 (0)
     - 0.9856 (0)
     - 0.9195 (87,973)
     - 1.0000 (0)
     - 0.9999 (0)
     - 0.9998 (0)
     - 0.8495 (177,196)
     - 0.5191 (601,140)
   * - fallback with one reported flow (``--fallback-flows=1``)
     - 1.0000 (0)
     - 0.9862 (0)
     - 0.9167 (95,392)
     - 1.0000 (0)
     - 1.0000 (0)
     - 0.9998 (0)
     - 0.6772 (397,409)
     - 0.4297 (713,598)
   * - no idle credits (``--idle-limit=0``)
     - 0.9999 (0)
     - 0.9853 (0)
     - 0.9216 (79,293)
     - 0.9999 (0)
     - 0.9998 (0)
     - 0.9998 (0)
     - 0.8714 (149,285)
     - 0.5032 (621,609)
   * - 16 idle credits per output (``--idle-limit=16``)
     - 0.9999 (0)
     - 0.9853 (0)
     - 0.9186 (83,962)
     - 0.9999 (0)
     - 0.9997 (0)
     - 0.9998 (0)
     - 0.8651 (157,131)
     - 0.5091 (614,448)
   * - request window of 32 cells (``--request-window=32``)
     - 1.0000 (0)
     - 0.7718 (286,129)
     - 0.6446 (445,657)
     - 1.0001 (0)
     - 1.0000 (0)
     - 0.9731 (0)
     - 0.8844 (138,047)
     - 0.6631 (422,632)
   * - request window of 64 cells (``--request-window=64``)
     - 1.0000 (0)
     - 0.8841 (127,912)
     - 0.7377 (328,696)
     - 1.0001 (0)
     - 1.0000 (0)
     - 0.9998 (0)
     - 0.9288 (75,225)
     - 0.6875 (391,542)
   * - hard source share of 8 (``--source-share=8``)
     - 1.0000 (0)
     - 0.9925 (0)
     - 0.9789 (3,777)
     - 0.6823 (398,535)
     - 0.7911 (262,010)
     - 0.9998 (0)
     - 0.3412 (826,613)
     - 0.3082 (867,864)
   * - soft source share of 4 (``--source-share=4 --share-soft``)
     - 1.0000 (0)
     - 0.9930 (0)
     - 0.9804 (1,851)
     - 1.0000 (0)
     - 0.9999 (0)
     - 0.9998 (0)
     - 0.8495 (177,196)
     - 0.5055 (619,503)
   * - soft source share of 8 (``--source-share=8 --share-soft``)
     - 1.0000 (0)
     - 0.9928 (0)
     - 0.9799 (2,630)
     - 1.0000 (0)
     - 1.0000 (0)
     - 0.9998 (0)
     - 0.8495 (177,196)
     - 0.5055 (619,503)
   * - soft share of 4, counted to departure (``--source-share=4 --share-soft --share-output``)
     - 1.0000 (0)
     - 0.9928 (0)
     - 0.9794 (2,862)
     - 1.0000 (0)
     - 0.9999 (0)
     - 0.9998 (0)
     - 0.8495 (177,196)
     - 0.5055 (619,503)
   * - soft share of 8, counted to departure (best) (``--source-share=8 --share-soft --share-output``)
     - 1.0000 (0)
     - 0.9929 (0)
     - 0.9804 (1,830)
     - 1.0001 (0)
     - 1.0000 (0)
     - 0.9998 (0)
     - 0.8495 (177,196)
     - 0.5055 (619,503)
   * - soft share of 8 within each class (``--source-share=8 --share-soft --share-output --share-class``)
     - 1.0000 (0)
     - 0.9925 (0)
     - 0.9630 (26,855)
     - 1.0000 (0)
     - 0.9999 (0)
     - 0.9998 (0)
     - 0.8495 (177,196)
     - 0.5055 (619,503)
   * - class 0 strict, soft share of 8 across the weighted classes (``--source-share=8 --share-soft --share-output --share-strict0``)
     - 1.0000 (0)
     - 0.9926 (0)
     - 0.9714 (15,958)
     - 1.0001 (0)
     - 1.0000 (0)
     - 0.9998 (0)
     - 0.8495 (177,196)
     - 0.5055 (619,503)
   * - as above with the class and source bounds, built (and ``--share-owed=8 --share-fair=8``)
     - 1.0000 (0)
     - 0.9923 (0)
     - 0.9647 (24,484)
     - 1.0000 (0)
     - 0.9999 (0)
     - 0.9998 (0)
     - 0.8495 (177,196)
     - 0.5055 (619,503)
   * - reference model
     - 1.0000 (0)
     - 0.9937 (0)
     - 0.9834 (980)
     - 1.0000 (0)
     - 0.9998 (0)
     - 0.9998 (0)
     - 1.0000 (0)
     - 1.0000 (0)

A deeper hold bound lets held flows follow into deeper VOMQs, which
lengthens the holds of every other flow, and bursts and the transpose lose.
The other rankings lose too. Without the fallback, lone flows wait for
empty VOMQs, and by the shortest VOMQ alone they enter busy VOMQs and are
held, which costs unbalanced traffic and the hot spot half of their
throughput. The attribution shows why no ranking can gain much here, since
the allocator is the first reason in at most 0.002 of output-slots.
Loosening the fallback does not help bursts, because a port that the
lone-flow rule stops usually reports fewer than three launchable flows, so
the fallback does not apply. Even a fallback depth of 32
(``--fallback-q=32`` with ``--pattern=burst10,burst30``) moves bursts by
less than 0.001, and a fallback for one reported flow costs the
permutation 0.17. Parking fewer idle credits moves bursts of 30 by at most
0.003. A request window per port keeps the credited cells at the ports
few, but then each port holds credited cells of fewer flows (3.1 against
8.0 with bursts of 30 and a window of 64), and the lone-flow rule stops it
in 0.153 of its slots against 0.069, so bursts lose.

The source share attacks the concentration that the attribution shows. An
output issues its credit for the slot to a source with a pending request
whose share count is below the share, and only when none has one to the
other sources. A hard share (no second pass) caps every flow at the share
and breaks the patterns with one heavy flow per output. The soft share
leaves them unchanged and brings bursts of 10 within 0.001 of the reference
model and bursts of 30 within 0.003, with 1,830 drops against 980. Counting
a credit until its cell leaves the output (``--share-output``) works as
well as counting it until the cell reaches the OM, and is simpler to build,
because each output sends at most one cell per slot and the OM already
reports its departures to the credit scheduler (``freed``), which then
needs only the source of the cell as well. A share that applies within
each class only (``--share-class``), so that class 0 from a source at its
share still goes ahead of every weighted class, gives back 0.017 of the
gain on bursts of 30.

Source share
~~~~~~~~~~~~

The best candidate is the soft source share of 8 counted until departure
(``--source-share=8 --share-soft --share-output``), applied across all
classes. The requirements ask for one strict class and three weighted
ones, so the credit schedulers are built with a policy that keeps both
(``--share-strict0 --share-owed=8 --share-fair=8``). Class 0 goes first,
its sources under the share ahead of those over it. Among the weighted
classes, a class whose candidate is under the share goes ahead of one
whose candidate is over it, but only until the class that the turn would
pick is owed 8 grants, and the turn itself follows that class. Every
eighth grant of a class takes its source round-robin from a pointer of its
own, whatever the counts. The Credit scheduler chapter, section Issuing
credits, gives the rules as built. The table repeats the bursts on three
seeds (``--seed=N`` added to ``PERF_ARGS``, with
``--pattern=burst10,burst30``).

.. list-table:: Bursts at 64 ports on seeds 1, 2 and 3, delivered over offered (drops)
   :header-rows: 1

   * - Policy (further ``PERF_ARGS``)
     - burst10
     - burst30
   * - no share (the RTL configuration before the share)
     - 0.9862, 0.9841, 0.9869 (no drops)
     - 0.9187, 0.9198, 0.9187 (87,920, 84,977, 84,586)
   * - share across all classes (``--source-share=8 --share-soft --share-output``)
     - 0.9929, 0.9914, 0.9921 (no drops)
     - 0.9804, 0.9808, 0.9799 (1,830, 1,648, 1,412)
   * - share within each class (and ``--share-class``)
     - 0.9925, 0.9909, 0.9916 (no drops)
     - 0.9630, 0.9624, 0.9600 (26,855, 25,231, 27,800)
   * - class 0 strict, share across the weighted classes (and ``--share-strict0``)
     - 0.9926, 0.9911, 0.9920 (no drops)
     - 0.9714, 0.9714, 0.9685 (15,958, 13,553, 16,339)
   * - as above with the class bound (and ``--share-owed=8``)
     - 0.9925, 0.9910, 0.9919 (no drops)
     - 0.9633, 0.9624, 0.9615 (26,213, 24,685, 25,823)
   * - as above with the source bound, built (and ``--share-fair=8``)
     - 0.9923, 0.9909, 0.9919 (no drops)
     - 0.9647, 0.9625, 0.9613 (24,484, 24,478, 25,607)
   * - reference model
     - 0.9937, 0.9925, 0.9933 (no drops)
     - 0.9834, 0.9841, 0.9824 (980, 1,357, 1,870)

Every share meets the throughput target on bursts of 10 on every seed, the
built policy by 0.0009 or more, and comes within 0.002 of the reference
model there. On bursts of 30 none reaches 0.99, and the reference model
drops cells too (review finding D9). The share across all classes comes
within 0.004 of the reference model, but a class-0 burst from a source at
its share then waits behind weighted sources, and a weighted class fed by
few sources loses its weight (below). Keeping class 0 strict gives back
about half of what the share across all classes gains over the share
within each class, and the class bound gives back the rest. The built
policy loses 0.018 to 0.023 against the reference model on bursts of 30,
with 24,478 to 25,607 drops, against 84,586 to 87,920 without the share.
The other patterns of the candidate table do not change with any of the
policies.

The pattern ``classpair`` (``--pattern=classpair``) offers output 9 full
load in class 1 from port 3 alone and full load in class 2 spread over
the 40 ports from 16 on, with weights of 1. Without the share each class
gets 0.5000 of the cells delivered to the output. With the share across all
classes, or with class 0 strict and no class bound, class 1 gets 0.2588,
because port 3 is over the share most of the time and class 2 always has a
source under it. With the class bound, and in the built policy, class 1
gets 0.5000 again.

The attribution with the share across all classes is in the last two
columns of the table in "Bursts at 64 ports". At 16 ports (``--ports=16``
added to the commands above) the built policy gives 0.9921 on bursts of 10
and 0.9694 with 3,380 drops on bursts of 30, the share across all classes
0.9926 and 0.9760 with 1,695 drops, against 0.9852 and 0.9295 with 16,166
drops without the share and 0.9931 and 0.9823 with 1,089 drops in the
reference model. The isolation pair (``--pattern=isolation``) gives a
background mean delay of 15.98 slots with the hot inputs and 15.92
without, with no background drop, with and without the share and with
every policy tried.

The figures of the RTL on the harness's traffic are given in the
verification chapter, at the warm-up of the section "Warm-up of the
throughput runs".

The share changes only which source an output credits, never the hold
rule, the allocator or a departure slot, so the order of every flow is kept
by the port's check against the granted q exactly as before. The model
counts a credit from its issue to the departure of its cell and clears no
count, while the RTL also takes off credits returned over the plane and
clears the counts of an output that has had nothing outstanding for four
slots. The model makes no returns, and its counts are exact, so neither
rule would change its figures. The model's class policy has weights of 1
and one source pointer per output for all classes, with a pointer per
class only for the picks past the share.

Share in the RTL against the model
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

On bursts of 10 at 16 ports the share lifted the RTL from 0.9846 to 0.9869
on seed 1 and the model from 0.9852 to 0.9921. The gap is mostly in the
traffic and in the fabric before the share, not in the share. The harness
draws other arrivals than the model, and its reference model delivers
0.9890 on seed 1 against 0.9931 on the model's arrivals. Measured from each
one's own reference, the RTL lost 0.0044 without the share and the model
0.0079, so the RTL had less to gain, and with the share the RTL loses
0.0021 to 0.0033 on three seeds against 0.0003 to 0.0014 in the model.

The RTL columns come from ``make perf-rtl PERF_RTL_PATTERNS=burst10`` with
``HARNESS_SEED`` of 1, 2 and 3. ``dv/perf/probe/msf_share_probe.sv`` copies
the share counts, under flags, tokens and grants of every output into the
summary. The model columns come from ``make perf PERF_ARGS="--ports=16
--classes=4 --rank=fallback --plane=vector --hold-depth=2 --depth-rank
'--sched=(s+t+(f^i))' --pattern=burst10 --attribute --source-share=8
--share-soft --share-output --share-strict0 --share-owed=8
--share-fair=8 --seed=N"``. The counts of both sides are sampled once per
output-slot, and "sources with a count" includes idle credits.

.. list-table:: Bursts of 10 at 16 ports with the share, seeds 1 / 2 / 3
   :header-rows: 1

   * - Figure
     - RTL
     - model
   * - delivered over offered
     - 0.9869 / 0.9894 / 0.9905
     - 0.9921 / 0.9908 / 0.9899
   * - reference model on the same traffic
     - 0.9890 / 0.9927 / 0.9928
     - 0.9931 / 0.9922 / 0.9902
   * - output-slots idle with cells waiting
     - 0.0318 / 0.0305 / 0.0282
     - 0.0277 / 0.0289 / 0.0300
   * - 1 no credit free under the cap
     - 0.0008 / 0.0011 / 0.0013
     - 0.0013 / 0.0020 / 0.0012
   * - 2 credited cells held down
     - 0.0189 / 0.0187 / 0.0162
     - 0.0145 / 0.0150 / 0.0166
   * - 3 credited cells not granted
     - 0.0120 / 0.0106 / 0.0107
     - 0.0117 / 0.0118 / 0.0122
   * - ports holding credited cells, under reason 1
     - 7.2 / 7.7 / 7.5
     - 7.8 / 7.1 / 8.1
   * - sources with a count
     - 13.4 / 13.5 / 13.5
     - 12.8 / 12.5 / 12.7
   * - largest count
     - 25.6 / 24.5 / 25.1
     - 23.2 / 23.6 / 22.5
   * - at the cap, sources with 8 or more counted
     - 5.4 / 5.6 / 5.6
     - 6.9 / 7.1 / 6.6
   * - outstanding credits
     - 104.0 / 102.8 / 106.0
     - 94.1 / 94.4 / 90.2
   * - output-slots with a request, none issued at the cap
     - 0.0027 / 0.0036 / 0.0039
     - 0.0013 / 0.0020 / 0.0012
   * - grants to a source over the share
     - 0.458 / 0.449 / 0.445
     - 0.397 / 0.420 / 0.400
   * - grants past the share by the source bound
     - 0.080 / 0.079 / 0.079
     - 0.075 / 0.076 / 0.074
   * - grants past the share by the class bound
     - 0.082 / 0.071 / 0.084
     - 0.070 / 0.062 / 0.063
   * - port-slots with a credited cell and no launch
     - 0.0303 / 0.0288 / 0.0266
     - 0.0267 / 0.0273 / 0.0290

The share as built spreads the credits as the model's share does. An
output's counts sit at about 13 sources with either, and an output seldom
waits at the cap while cells for it wait (reason 1 in 0.0008 to 0.0013 of
output-slots in the RTL, 0.0012 to 0.0020 in the model). No pacing token
was missing in any output-slot with a request. In 0.032 to 0.034 of the
grants the source was under the share by its flag and at or over it by its
count, because the flags are a slot old.

Without the share the model lost most at the cap (reason 1 in 0.0115 of
output-slots on seed 1, where the share brings it to 0.0013), while the
RTL reached the cap with cells waiting in 0.0026 of its output-slots
(section "Probed RTL at 16 ports"). The RTL therefore had little of that
loss for the share to remove. Its remaining loss, with or without the
share, is in credited cells held down at the ports (reason 2, 0.018 to
0.019 on seed 1 against 0.012 to 0.015 in the model), which the share does
not change.

The differences of the build (``--share-stale``, ``--share-class-ptr`` and
``--share-lag=N`` added to the ``PERF_ARGS`` above, each alone and all
together) move bursts of 10 in the model by at most 0.0002 on seeds 1 to 3.
The returns and the clear of the RTL do not occur in the model, so they
cannot be run there. The RTL's share already brings reason 1 to the model's
level. What the RTL still loses against the model lies in held credited
cells, and no change for it has been found. The 64-port RTL has not been
run with the probes.

One class
---------

The patterns of *Split Buffering in Clos-Network Switches* have no classes.
With every cell in one class, each input's heavy flow is the only flow of
its (OM, class) pair, so the second-flow rule keeps it to empty VOMQs, and
the fallback seldom applies because the port reports few flows. Every run
in this section uses ``--harness --classes=1 --rank=fallback --plane=vector
--hold-depth=2 --depth-rank '--sched=(s+t+(f^i))' --source-share=8
--share-soft --share-output --share-strict0 --share-owed=8 --share-fair=8
--age-override=16 --diag``, with ``--ports=16`` at 16 ports and the further
``PERF_ARGS`` of its column. The age override is included because the RTL
has it.

.. list-table:: One class, delivered over offered (drops)
   :header-rows: 1

   * - Pattern
     - 16 ports, ties round-robin
     - 16 ports, ``--wait-tie``
     - 64 ports, ties round-robin
     - 64 ports, ``--wait-tie``
   * - uniform
     - 0.9996 (0)
     - 0.9996 (0)
     - 1.0002 (0)
     - 1.0002 (0)
   * - burst10
     - 0.9889 (0)
     - 0.9901 (0)
     - 0.9922 (0)
     - 0.9926 (0)
   * - burst30
     - 0.9792 (1,297)
     - 0.9810 (958)
     - 0.9801 (2,992)
     - 0.9806 (2,478)
   * - unbalanced
     - 0.9995 (0)
     - 0.9995 (0)
     - 0.9999 (0)
     - 0.9998 (0)
   * - hotspot_far
     - 0.7931 (64,874)
     - 1.0002 (0)
     - 0.6715 (411,984)
     - 1.0002 (0)
   * - om_flows
     - 0.9999 (0)
     - 0.9999 (0)
     - 1.0001 (0)
     - 1.0001 (0)
   * - permutation
     - 0.8264 (54,424)
     - 0.8264 (54,424)
     - 0.8753 (150,578)
     - 0.8753 (150,578)
   * - transpose
     - 0.6059 (123,563)
     - 0.6059 (123,563)
     - 0.4704 (664,209)
     - 0.4704 (664,209)

The heavy-flow line of ``--diag`` attributes the hot spot's loss. With ties
taken round-robin the hot pair is granted in 0.41 of the port-slots at 16
ports and 0.23 at 64, while its offered load (the hot half and the uniform
cells to the same OM) is 0.61 and 0.55 cells per slot.

.. list-table:: hotspot_far in one class, the heavy flow's port-slots by first reason
   :header-rows: 1

   * - Reason
     - 16 ports, round-robin
     - 16 ports, ``--wait-tie``
     - 64 ports, round-robin
     - 64 ports, ``--wait-tie``
   * - pair granted
     - 0.4137
     - 0.6128
     - 0.2297
     - 0.5508
   * - pair lost to another pair
     - 0.1649
     - 0.0936
     - 0.0864
     - 0.1328
   * - age override
     - 0.0000
     - 0.0019
     - 0.0000
     - 0.0122
   * - second-flow rule
     - 0.1712
     - 0.2205
     - 0.0641
     - 0.2346
   * - held
     - 0.1961
     - 0.0132
     - 0.5140
     - 0.0270
   * - grants in flight or not reported
     - 0.0541
     - 0.0263
     - 0.1058
     - 0.0159
   * - VOMQ full
     - 0.0000
     - 0.0000
     - 0.0000
     - 0.0000

Each input u of an IM sends its hot half to an output of OM i + k / 2, so
its IM reaches every VOMQ of that OM with a wait w of k / 2, halfway
between two services. The IMs with waits from k down to k / 2 + 1 reach the
VOMQ earlier in the same k slots. With ties taken round-robin their ports,
whose pairs toward the hot OM hold several flows, entered the VOMQ just
served as readily as any other, and the hot flow then met a VOMQ with a
cell. When the fallback let it in at q of 1, it was held for k slots and met
shallower VOMQs in most of them, which is the large held share. The hot
spot of ``make perf`` without ``--harness`` (``hotspot``, half of input
u's load to output u) sends to OM i, whose VOMQs its IM reaches with the
wait k, first after each service, and it delivers 1.0000 to 1.0002 at
both sizes with either ranking (``--classes=1 --pattern=hotspot`` without
``--harness``). The VOMQ depth and the age override play no part, and deeper holds
(``--hold-depth=4``) move the 16-port figure by less than 0.001. Ranking
equal occupancies by the wait leaves the VOMQ just served to the IMs that
reach it later, which lifts the hot spot to 1.0002 at both sizes and
changes no other pattern by more than 0.002.

.. list-table:: Four classes with ``--wait-tie``, delivered over offered (drops)
   :header-rows: 1

   * - Pattern
     - 16 ports, round-robin
     - 16 ports, ``--wait-tie``
     - 64 ports, ``--wait-tie``
   * - uniform
     - 0.9996 (0)
     - 0.9996 (0)
     - 1.0000 (0)
   * - burst10
     - 0.9922 (0)
     - 0.9923 (0)
     - 0.9923 (0)
   * - burst30
     - 0.9695 (3,381)
     - 0.9694 (3,289)
     - 0.9651 (23,044)
   * - unbalanced
     - 1.0001 (0)
     - 1.0001 (0)
     - 1.0000 (0)
   * - hotspot_far
     - 0.9996 (0)
     - 0.9996 (0)
     - 0.9999 (0)
   * - om_flows
     - 1.0000 (0)
     - 1.0000 (0)
     - 0.9998 (0)
   * - permutation
     - 0.9997 (0)
     - 0.9997 (0)
     - 0.8505 (176,027)
   * - transpose
     - 0.8734 (36,659)
     - 0.8734 (36,659)
     - 0.5049 (620,548)

These runs use the ``PERF_ARGS`` above without ``--classes=1``. At 64 ports
the ranking with round-robin ties is the "built" row of the candidate table
above, run without ``--age-override=16``, and the wait moves no pattern by
more than 0.001 against it. The isolation pair (``--wait-tie`` without
``--pattern``, isolation included) gives a background mean delay of 15.88
slots with the hot inputs and 15.83 without (+0.3 %), with no background
drop.

The wait gains less where the heaviest lone flow of an OM sits at the IM
that reaches its VOMQs last before each service. In the probe
``wskew_rev`` (``--pattern=wskew_rev``), port (i,s) sends to OP(j,s) in
proportion to k + 1 - w(i,j), so every port has k lone flows and every
output is offered 0.98. The model's own diagonal (``--pattern=diagonal``,
0.6 to output u and 0.4 to u + 1) in one class misses as well, with its
loss in the grants in flight and the credits rather than in the ranking.
Neither is a pattern of the requirements. The runs use the ``PERF_ARGS``
above without ``--harness --diag``.

.. list-table:: Probes in one class, delivered over offered (drops)
   :header-rows: 1

   * - Pattern
     - 16 ports, round-robin
     - 16 ports, ``--wait-tie``
     - 64 ports, round-robin
     - 64 ports, ``--wait-tie``
   * - wskew_rev
     - 0.8494 (47,217)
     - 0.9963 (0)
     - 0.9020 (111,696)
     - 0.9288 (69,611)
   * - diagonal
     - 0.8968 (32,319)
     - 0.9250 (23,482)
     - 0.9289 (89,119)
     - 0.9526 (59,307)

The present RTL, with the ranking by the wait and the in-flight follow at
ports with one OM, was measured with ``make throughput`` at 64 ports and
``make throughput MEASURE_PORTS=16`` on seed 1, whose runs with the suffix
``_1class`` put every cell in class 0. The harness's hot spot is the
model's hotspot_far, and the reference model is the ideal output-queued
switch of the verification chapter on the same cells. The runs in four
classes are given in that chapter.

.. list-table:: RTL in one class, delivered over offered (drops)
   :header-rows: 1

   * - Run
     - RTL, 64 ports
     - reference model, 64 ports
     - RTL, 16 ports
     - reference model, 16 ports
   * - ``hotspot_1class``
     - 1.0005 (0)
     - 1.0000 (0)
     - 0.9995 (0)
     - 0.9997 (0)
   * - ``uniform_1class``
     - 1.0002 (0)
     - 0.9998 (0)
     - 1.0001 (0)
     - 1.0001 (0)
   * - ``unbalanced_1class``
     - 1.0003 (0)
     - 1.0000 (0)
     - 1.0002 (0)
     - 1.0001 (0)
   * - ``om_flows_1class``
     - 1.0001 (0)
     - 1.0000 (0)
     - 1.0000 (0)
     - 0.9998 (0)
   * - ``burst10_1class``
     - 0.9990 (0)
     - 0.9985 (0)
     - 1.0018 (0)
     - 1.0014 (0)
   * - ``burst30_1class``
     - 0.9893 (13,495)
     - 0.9939 (8,281)
     - 0.9817 (5,665)
     - 0.9850 (4,706)
   * - ``permutation_1class``
     - 0.8758 (145,190)
     - 1.0000 (0)
     - 0.8291 (51,503)
     - 1.0000 (0)
   * - ``transpose_1class``
     - 0.4704 (663,838)
     - 1.0000 (0)
     - 0.6009 (125,129)
     - 1.0000 (0)

The hot spot in one class delivers its load at both sizes, as the model
with the wait does. The permutation and the transpose in one class lie
within 0.006 of the model's figures with ``--wait-tie`` above (0.8753 and
0.4704 at 64 ports, 0.8264 and 0.6059 at 16), at the rotation bound of the
next section. In four classes at 64 ports the transpose gives
0.7644 with 278,856 drops, near the model's 0.7691 with
``--follow-one-om``, but the permutation gives 0.9198 with 86,335 drops
against the model's 0.9891. Its fabric backlog still grows by about five
cells per slot at the end of the window, and the gap is not explained.

Permutations in one class
~~~~~~~~~~~~~~~~~~~~~~~~~

In one class each port of a permutation has one flow, so it has one pair
and the ranking has no choice to make, so both rankings give the same
figures. The heavy flow is granted in 0.8098 of the port-slots of the
permutation and 0.5938 of the transpose at 16 ports, and in 0.8577 and
0.4609 at 64 ports. The second-flow rule keeps it out of a VOMQ that holds
a cell in nearly all the rest. The IM rotation decides which VOMQ of its OM a port meets in each
slot, and a VOMQ serves one cell in every k slots, so two ports of the same
OM that meet one VOMQ within the same k slots, from an empty VOMQ, want
the same service slot. Counted over 64 k k slots, the port-slots whose
cell would have its service slot to itself are 0.8132 of the permutation
and 0.5938 of the transpose at 16 ports, and 0.8597 and 0.4609 at 64 ports
(the last ``--diag`` line). The lone flows are granted in that share of
port-slots, within 0.003, so the allocator leaves almost nothing unused
that an empty VOMQ could give them. A lone flow can pass the bound only by
entering VOMQs that hold cells, and each such entry holds it for k slots
in which it meets mostly shallower VOMQs.

The second attempt therefore let the lone flow in, with three variants.
``--fallback-flows=1`` lets a port's single flow into a VOMQ of one cell.
``--follow`` lets the flow of a pair's latest grant in flight, at q of 1 or
2, enter a VOMQ at that q or deeper up to the hold depth bound without
waiting for the report to show its hold, which its key allows. The port
still checks the key at the pick. ``--follow-max=1`` limits that to VOMQs
of one cell, ``--follow-fill`` uses it only for a port-slot that would
otherwise go without a grant, and ``--follow-one-om`` only at a port whose
report shows cells or ``step_cells`` for exactly one OM, as at every port
of a permutation. The model follows the flow of the grant in flight, where
the RTL counts the cells of the pair (design review row A6). Every row adds ``--wait-tie`` to the
``PERF_ARGS`` above, and the four-class columns leave out ``--classes=1``.

.. list-table:: Second attempt, delivered over offered
   :header-rows: 1

   * - Further ``PERF_ARGS``
     - hotspot_far, one class
     - unbalanced, one class
     - permutation, one class
     - transpose, one class
     - permutation, four classes
     - transpose, four classes
   * - none, 16 ports
     - 1.0002
     - 0.9995
     - 0.8264
     - 0.6059
     - 0.9997
     - 0.8734
   * - ``--fallback-flows=1``, 16 ports
     - 1.0141
     - 1.0151
     - 0.5051
     - 0.5103
     - 0.9995
     - 0.8908
   * - ``--follow``, 16 ports
     - 1.0000
     - 0.9995
     - 0.8264
     - 0.6059
     - 1.0000
     - 0.9474
   * - ``--follow --fallback-flows=1``, 16 ports
     - 0.7640
     - 0.7231
     - 0.5345
     - 0.4784
     - 1.0000
     - 0.9513
   * - none, 64 ports
     - 1.0002
     - 0.9998
     - 0.8753
     - 0.4704
     - 0.8505
     - 0.5049
   * - ``--follow``, 64 ports
     - 0.6955
     - 1.0000
     -
     -
     - 0.9891
     - 0.7691
   * - ``--follow-max=1``, 64 ports
     - 0.7327
     -
     -
     -
     - 0.9891
     - 0.6489
   * - ``--follow-fill``, 64 ports
     - 0.6862
     -
     -
     -
     - 0.8893
     - 0.7229
   * - ``--follow-one-om``, 16 ports
     - 1.0001
     - 0.9996
     - 0.8264
     - 0.6059
     - 1.0000
     - 0.9474
   * - ``--follow-one-om``, 64 ports
     - 1.0011
     - 0.9999
     - 0.8753
     - 0.4704
     - 0.9891
     - 0.7691

Figures above 1 are runs whose backlog from the warm-up drains in the
window, with drops in the warm-up. A single flow in a VOMQ of one cell
costs both permutations in one class. The follow lifts the permutations in
four classes, where each port has a flow per class toward its output, but
it keeps the hot flow of the one-class hot spot at 64 ports riding VOMQs
that hold cells, and the held share of its port-slots rises from 0.03 to
0.61 with ``--follow``. The other patterns of those 64-port rows were not
run after that loss.

The hot spot's ports have cells for every OM, so ``--follow-one-om`` keeps
the gain of the follow on the permutations in four classes and leaves the
hot spot alone. In one class it changes nothing, because a port's single
flow is never granted into a VOMQ that holds cells, so it never has a hold
to follow. Its other patterns at 64 ports, four classes and then one
class: uniform 1.0000 and 1.0002, burst10 0.9924 and 0.9926, burst30
0.9651 and 0.9805, unbalanced 1.0001 and 0.9999, hotspot_far 0.9999 (four
classes), om_flows 0.9998 and 1.0001, all within 0.0002 of the rows with
``--wait-tie`` alone, and the isolation pair gives 15.89 and 15.84 slots
(+0.3 %) with no background drop. At 16 ports no other pattern moves by more
than 0.0008. The RTL has this variant, as the microarchitecture states it. In four classes each port has up to four flows to its output, one per
class and each in a pair of its own, so the fallback can hold one flow while
the others use the slots, and the permutation reaches 0.9997 at 16 ports.
Lifting the one-class permutations needs an IM rotation under which the
ports of one OM meet different VOMQs within every k slots, and the rotation
is part of the schedule, not of the allocator.

Allocator ranking
-----------------

Three allocator rankings are compared. All use the ``im_to_cim`` of
``msf_pkg`` (IM rotation (s + t + f)) unless a row names another.

* "shortest" is the ranking of the architecture: the shortest feasible
  VOMQ in the chosen class.
* "2nd-flow" adds the second-flow rule: a pair whose VOMQ holds cells is
  feasible only while the port reports at least two launchable flows for it
  after the grants in flight.
* "fallback" is the ranking of the RTL (``LONE_Q_MAX`` of 1 and
  ``FALLBACK_FLOWS`` of 3 in ``msf_alloc_port``). When no pair passes the
  second-flow rule, a lone flow may enter a VOMQ that holds at most one
  cell, provided the port reports at least three launchable flows in all.

Every ranking here breaks ties of occupancy round-robin. The RTL breaks
them by the VOMQ wait, which ``--wait-tie`` adds (section "One class").

The second-flow rule alone leaves ports without a grant while they hold
credited, launchable cells. The harness draws every cell or burst in one
of four classes, so the hot output of a port is fed by four flows in four
(OM, class) pairs, each usually the only flow of its pair. Such a flow may
enter only an empty VOMQ, and at 0.98 load the VOMQs of an OM are busy most
of the time.

Fallback rule
~~~~~~~~~~~~~

The fallback uses those idle slots. It is limited to VOMQs of one cell, so a
lone flow is held for 1 + k slots at most, and to ports that report at least
three flows, so that other flows can fill the held slots. The table gives
the bounds that were run, each with ``--rank=fallback`` (and ``--harness``
for hotspot_far).


.. list-table:: Fallback bounds, delivered over offered (drops)
   :header-rows: 1

   * - Bounds (``PERF_ARGS``)
     - hotspot_far, 16 ports
     - hotspot_far, 64 ports
     - diagonal, 64 ports, one class
   * - ``--fallback-q=32 --fallback-flows=0``
     - 0.9925 (0)
     - 0.5408 (575,963)
     - 0.8798 (142,352)
   * - ``--fallback-q=2 --fallback-flows=0``
     - 0.9978 (0)
     - 0.9754 (601)
     - 0.8840 (135,902)
   * - ``--fallback-q=1 --fallback-flows=0``
     - 0.9988 (0)
     - 0.9902 (0)
     - 0.8903 (124,855)
   * - ``--fallback-q=1 --fallback-flows=4``
     - 0.9922 (0)
     - 0.9920 (0)
     - 0.9264 (92,174)
   * - ``--fallback-q=32 --fallback-flows=0 --fallback-single``
     - 0.9603 (3,713)
     - 0.9764 (373)
     - 0.9213 (92,658)
   * - ``--fallback-q=1 --fallback-flows=3`` (RTL)
     - 0.9976 (0)
     - 0.9911 (0)
     - 0.9264 (92,174)

Without a depth bound lone flows ratchet into deep VOMQs at 64 ports. With
the depth bound alone, diagonal loses because its ports have only two
flows. A bound of four flows gives up some of the 16-port gain.

.. list-table:: 64 ports, harness patterns (``PERF_ARGS="--harness --rank=NAME --no-isolation"``), delivered over offered (drops)
   :header-rows: 1

   * - Pattern
     - fallback
     - 2nd-flow
   * - uniform
     - 1.0000 (0)
     - 1.0000 (0)
   * - burst10
     - 0.9779 (0)
     - 0.9606 (10,425)
   * - burst30
     - 0.9091 (99,967)
     - 0.8918 (125,055)
   * - unbalanced
     - 0.9999 (0)
     - 0.9999 (0)
   * - hotspot_far
     - 0.9911 (0)
     - 0.9711 (2,237)
   * - om_flows
     - 0.4699 (664,929)
     - 0.4699 (664,929)
   * - permutation
     - 0.2391 (956,272)
     - 0.2389 (954,580)

.. list-table:: 64 ports, one class, ``make perf``, delivered over offered (drops)
   :header-rows: 1

   * - Pattern
     - fallback
     - 2nd-flow
     - shortest
   * - uniform
     - 1.0002 (0)
     - 1.0002 (0)
     - 1.0009 (0)
   * - onoff10
     - 0.9905 (0)
     - 0.9876 (0)
     - 0.9901 (0)
   * - onoff30
     - 0.9703 (14,854)
     - 0.9642 (23,381)
     - 0.9700 (16,580)
   * - diagonal
     - 0.9264 (92,174)
     - 0.9264 (92,174)
     - 0.8798 (142,352)
   * - hotspot
     - 1.0001 (0)
     - 1.0000 (0)
     - 0.5586 (550,342)
   * - one_om
     - 0.9546 (27,520)
     - 0.9546 (27,520)
     - 0.9546 (27,520)
   * - perm
     - 0.2392 (954,210)
     - 0.2392 (954,210)
     - 0.2410 (951,989)
   * - transpose
     - 0.8934 (133,682)
     - 0.8934 (133,682)
     - 0.5648 (545,792)

The fallback is never below the 2nd-flow ranking by more than 0.0001 in
these runs. At 64 ports it misses burst10 with four classes (0.9779 without
drops), the bursts of 30, diagonal, one_om and om_flows, the permutation
and the transpose.

.. list-table:: ``make perf``, isolation (background mean delay in slots)
   :header-rows: 1

   * - IM rotation
     - Ranking
     - With hot inputs
     - Without
     - Change
     - Background drops
   * - (s + t + f)
     - fallback
     - 17.88
     - 17.82
     - +0.3 %
     - 0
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

Age override
~~~~~~~~~~~~

The age override of the allocator (slot allocator chapter, "Age override")
runs in the model only with ``--age-override=TICK``, in a function of its
own. Ages step every TICK decisions and a pair is aged after three steps, so
a TICK of 16 matches the RTL. ``--waits`` keeps the same wait counts without
the override. Either option adds a line per run with the override grants in
the measured slots and the longest wait of a ready pair, counted as in the
wait bound, for class 0 and for classes 1 to 3. ``--seed=N`` sets the
traffic seed, 1 by default.

The rows below come from ``make perf PERF_ARGS="--classes=4 --rank=fallback
--waits"`` and ``make perf PERF_ARGS="--classes=4 --rank=fallback
--age-override=16"``, at 64 ports with four classes.

.. list-table:: 64 ports, four classes, fallback ranking, delivered over offered (drops) and longest wait in decisions (class 0 / classes 1 to 3)
   :header-rows: 1

   * - Pattern
     - Without override
     - Longest wait
     - With override
     - Longest wait
     - Override grants
   * - uniform
     - 1.0000 (0)
     - 124 / 187
     - 1.0000 (0)
     - 49 / 44
     - 27,719
   * - onoff10
     - 0.9779 (0)
     - 551 / 977
     - 0.9788 (0)
     - 49 / 50
     - 64,519
   * - onoff30
     - 0.9091 (99,967)
     - 252 / 788
     - 0.9097 (99,811)
     - 48 / 49
     - 34,062
   * - diagonal
     - 0.9484 (47,713)
     - 24 / 40
     - 0.9457 (48,650)
     - 25 / 38
     - 125
   * - hotspot
     - 0.9999 (0)
     - 331 / 439
     - 1.0000 (0)
     - 49 / 49
     - 91,376
   * - one_om
     - 0.4586 (678,954)
     - 0 / 2
     - 0.4586 (678,954)
     - 0 / 2
     - 1
   * - perm
     - 0.2391 (956,272)
     - 7 / 21,316
     - 0.2391 (956,334)
     - 7 / 2
     - 0
   * - transpose
     - 0.8933 (134,424)
     - 7 / 20,899
     - 0.8933 (134,424)
     - 7 / 2
     - 0

The isolation pair gives 17.88 and 17.82 slots (+0.3 %) with and without
the override, and no background drops. Every longest wait with the override
stays within the bound of 55 and 71 decisions. Without it the ready pairs of
uniform, burst and hot-spot traffic already wait several hundred decisions.
On perm and transpose a weighted pair of some port waits through the whole
measured window without the override, kept out by the second-flow rule. With
the override such pairs are granted in the warm-up, no override grant falls in
the measured window, and the throughput does not change.

The override changes the order of grants, so a run diverges from the run
without it after the first override grant, also in the warm-up. The table
repeats the runs with ``--seed=2`` and ``--seed=3`` added to ``PERF_ARGS``
(with ``--no-isolation``).

.. list-table:: Delivered over offered without and with the override, seeds 1, 2 and 3
   :header-rows: 1

   * - Pattern
     - Seed 1
     - Seed 2
     - Seed 3
   * - uniform
     - 1.0000, 1.0000
     - 1.0000, 1.0000
     - 1.0000, 1.0000
   * - onoff10
     - 0.9779, 0.9788
     - 0.9790, 0.9805
     - 0.9801, 0.9806
   * - onoff30
     - 0.9091, 0.9097
     - 0.9061, 0.9086
     - 0.9086, 0.9093
   * - diagonal
     - 0.9484, 0.9457
     - 0.9498, 0.9501
     - 0.9480, 0.9479
   * - hotspot
     - 0.9999, 1.0000
     - 0.9997, 0.9997
     - 1.0000, 1.0001
   * - one_om
     - 0.4586, 0.4586
     - 0.4599, 0.4599
     - 0.4569, 0.4569

Bursts gain 0.0005 to 0.0025 with the override on every seed, and uniform,
hot spot and flows into one OM do not change. Diagonal loses 0.0027 on seed
1 and moves by 0.0003 or less on seeds 2 and 3, against a spread of 0.0018
between seeds without the override. Diagonal sees only 98 to 125 override
grants in 1.28 million port-slots, so its change on seed 1 comes from the
divergence of the run rather than from the slots the override takes. The
longest waits with the override are at most 51 decisions on every seed.

The hostile case ``starve`` (``--pattern=starve``) sends a lone class-0 flow
at half rate from port 0 to output k, and every other port at full load to
three outputs of OM 1 in class 0, so that the VOMQs of OM 1 seldom empty.
``make perf PERF_ARGS="--classes=4 --rank=fallback --pattern=starve
--waits"`` gives a longest class-0 wait of 151 decisions without the override,
and the same run with ``--age-override=16`` gives 48, with 348 override
grants. Delivered over offered is 0.1273 and 0.1276, because OM 1 is
oversubscribed about eight times. The credit loop and the plane keep the
VOMQs of OM 1 shallow in the model (0.20 cells on average over all 512
VOMQs, so at most 1.6 over the 64 VOMQs of OM 1), and the fabric does not reach the unbounded wait that the hostile phase of
the allocator unit test drives with reports alone.

Warm-up of the throughput runs
------------------------------

At 0.98 load the queues of an output-queued switch fill slowly on bursty
traffic, so a throughput window that starts too early sees a backlog that
is still growing, and delivered over offered understates every switch, the
reference model included. Every throughput run of the harness therefore
checks its own warm-up against the reference model, which sees the same
arrivals as the fabric.

The criterion is this. The measured window is split into two halves, and the
reference model's total backlog (the cells in its ingress buffers and
output queues) is sampled at the end of every slot. The warm-up has ended
when the mean backlog of the second half differs from that of the first half
by at most 0.1% of the cells offered in the whole window. A backlog that
grows steadily by d cells over the window moves the two means d / 2 apart
and lowers delivered over offered by d / offered, so a window that meets the
criterion carries at most 0.2% of such bias, a fifth of the throughput
target's 1%. The constant is ``kBacklogTolerance`` in
``dv/model/msf_backlog.h``.

The throughput test prints the fabric's and the model's backlog every 2,000
slots (``+every=N``), and at the end both half means of the model, their
change as a fraction of the offered cells and the verdict, on a log line
that begins with ``warm-up criterion`` and at the end of the ``RESULT``
line. A run whose window does not meet the criterion fails with the error
``warm-up criterion not met``, whatever its throughput.

Choosing the warm-up
~~~~~~~~~~~~~~~~~~~~

``make perf-warmup`` runs the harness's traffic generator and reference
model alone, slot by slot, without the RTL, and prints for each pattern and
warm-up the model's delivered over offered, its backlog in both halves of
the window and the verdict (``WARMUP`` lines). With ``--trace=N`` and
``--length=N`` it also prints the backlog of every N slots over a long run
(``TRACE`` lines). Its options go in ``WARMUP_ARGS``, and ``WARMUP_SEEDS``
lists the seeds. On seed 1 with 60,000 warm-up slots its figures for
bursts of 10 at 16 ports equal those of the harness's reference model
(1.0014, with the same half means within 0.1 cells). With 2,000 warm-up
slots it gives 0.9887 where the harness's reference gives 0.9890, a
difference that has not been looked into.

The table gives the reference model over 16 seeds (``make perf-warmup
WARMUP_SEEDS="$(seq 1 16)" WARMUP_ARGS="--ports=N
--warm=2000,5000,20000,40000,60000,80000,120000"``): the mean of its
delivered over offered and the number of windows that meet the criterion.

.. list-table:: Reference model, window of 20,000 slots, 16 seeds
   :header-rows: 1

   * - Warm-up slots
     - bursts of 10, 16 ports
     - bursts of 30, 16 ports
     - bursts of 10, 64 ports
     - bursts of 30, 64 ports
   * - 2,000
     - 0.9907, 0 of 16
     - 0.9786, 0 of 16
     - 0.9900, 0 of 16
     - 0.9775, 0 of 16
   * - 5,000
     - 0.9932, 1 of 16
     - 0.9824, 0 of 16
     - 0.9926, 0 of 16
     - 0.9823, 0 of 16
   * - 20,000
     - 0.9970, 7 of 16
     - 0.9894, 2 of 16
     - 0.9965, 5 of 16
     - 0.9887, 3 of 16
   * - 40,000
     - 0.9981, 7 of 16
     - 0.9910, 5 of 16
     - 0.9983, 11 of 16
     - 0.9892, 13 of 16
   * - 60,000
     - 0.9993, 7 of 16
     - 0.9892, 9 of 16
     - 0.9995, 15 of 16
     - 0.9893, 10 of 16
   * - 80,000
     - 0.9993, 7 of 16
     - 0.9915, 5 of 16
     - 0.9987, 11 of 16
     - 0.9896, 12 of 16
   * - 120,000
     - 0.9989, 6 of 16
     - 0.9911, 5 of 16
     - 0.9993, 12 of 16
     - 0.9878, 13 of 16

Uniform, unbalanced, hot spot and flows into one OM meet the criterion on
all 16 seeds from 2,000 warm-up slots at both sizes, with the model at
0.9998 to 1.0001, and the two permutations leave the model no backlog at
all. ``make throughput`` therefore warms the bursts for 60,000 slots and
every other pattern for 2,000. ``THROUGHPUT_WARM=N`` sets one warm-up for
every pattern instead and adds ``_warmN`` to the log and summary names. On
seed 1, the seed of the measured figures, the bursts meet the criterion
with 60,000 warm-up slots at both sizes (changes of -0.00009 and -0.00033
of offered at 16 ports, +0.00024 and +0.00027 at 64 ports).

The burst figures after 60,000 slots are close to steady state but not
exactly there. Averaged over the 16 seeds, the model's backlog on bursts
of 10 at 64 ports is 25,800 cells at 55,000 slots, 28,200 at 95,000 and
29,500 at 175,000, a drift that costs delivered over offered about 0.1%
at 60,000 slots. At 16 ports it levels off at about 6,500 cells from 75,000
slots. The backlog of a burst pattern at 0.98 load also wanders on a time
scale of tens of thousands of slots, longer than half a window, so even
well after the warm-up a window at 16 ports meets the criterion only about
every second time, and the model's own delivered over offered spreads over
0.999 +- 0.002 from window to window. A run on another seed can therefore
fail the criterion at 60,000 slots, and its figure is then not a
steady-state figure. A longer window would narrow the spread, but the
requirements fix it at 20,000 slots.

Over 1,000,000 slots on seed 1 (``make perf-warmup WARMUP_ARGS="--ports=N
--pattern=burst10 --warm=60000 --length=1000000 --trace=50000"``) the
model's backlog on bursts of 10 stays bounded. At 16 ports its mean over
each 50,000 slots after the first lies between 5,350 and 8,880 cells, with
a peak of 10,083 against the 16,384 cells of the ingress buffers, and the
model drops 473 cells in 9 of the 20 intervals, at most 97 in one. At 64
ports the means lie between 25,080 and 29,990 cells, with a peak of 32,278
against 65,536, and the model drops nothing.

Known gaps of the model
-----------------------

The model runs one class unless ``--harness`` or ``--classes=4`` is given.
Its credit schedulers then take class 0 first and classes 1 to 3 in turn,
without weights or per-source budgets. It returns no idle credits, reclaims
no credits, sends no absolute plane messages and models no errors. It is
pessimistic on bursts of 30 at 16 ports against the RTL, and the cause of
that gap has not been looked for. It keeps its own
slot numbers unbounded. With ``--plane=vector`` the returned and
idle-returned groups are never pending, because the model makes no returns,
so the lags it measures include no competition from them, and an absolute
word only takes its field away. The refined hold, the vector plane and the
rotation (s + t + (f xor i)) are built in the RTL as well (revised plane
chapter), and so is the source share with the bounds of
``--share-owed=8 --share-fair=8``. The attribution
takes the state of one slot, so it names what holds an output back in that
slot, not the earlier decision that left it without a cell. The RTL matches
its allocator only in the rules listed above, and the pipeline of the ports
is taken from the offsets, not from the RTL.
