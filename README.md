# Miskolc-SF

Miskolc-SF is a 64-port load-balanced Clos cell switch fabric in
SystemVerilog. It has bufferless input, central-input and central-output
stages, virtual output-module queues (VOMQs) between the two central stages,
and buffered output modules. Flows keep their order without resequencing,
through the hold-down rule of *Split Buffering in Clos-Network Switches*
(section "In-Sequence Cell Forwarding Policy"). Four classes and end-to-end
credits protect the output buffers. The core targets 480 MHz on ASAP7 with a
two-cycle slot, so each port moves one 64-byte cell per slot.

```
            IM (k)        CIM (m)     VOMQ bank (m x k)     COM (m)       OM (k)
 64 x AXIS  +------+     +------+     +--------------+     +------+     +--------+  64 x AXIS
 ---------->| 8x8  |---->| 8x8  |---->| 8 VOMQs x 32 |---->| 8x8  |---->| shared |---------->
  ingress   +------+     +------+     +--------------+     +------+     | buffer |  egress
  rx, VOQ      ^            ^                                  |        +--------+
  manager,     |  schedule  |     slot allocator (k slices)    |             |
  scheduler    +------------+---- grants, exact occupancy -----+     credit scheduler
       ^                                                                     |
       +----------------- request and credit plane (same permutations) ------+
```

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | ports, cell and tuser formats, reset, registers, statistics |
| doc/microarchitecture.rst | units, slot schedule, pipeline offsets, plane overview |
| doc/plane_revision.rst | the vector request and credit plane, the refined hold-down and the IM rotation, as built |
| doc/timing.rst, doc/layout.rst | synthesis, timing and layout on ASAP7 |
| doc/units/ | one chapter per unit |
| doc/design_review.rst | review findings with their fixes and covering tests |
| doc/verification.rst | test plan and results |
| doc/known_issues.rst | what is missing or failing, with reasons |

## Build and test

The test command is

```
make -j4 JOBS=2 ci
```

which runs `make lint`, `make test`, `make elab`, `make mutants`,
`make coverage` and `make formal`. The `ci` and `coverage` goals build every
model with Verilator coverage and run the tests and mutants on those builds,
so each model is built once. `.ci/run` installs the packages it needs and
runs the same command with `-k`, so that every check reports. Each check
writes `build/results/GROUP/NAME`, whose first line is `pass`, `fail` or
`known-fail`. A check listed by `make ci-checks` that left no file counts as
failed. `.ci/run` ends with a line naming the known failures and then the
summary `N passed, N failed`. Verilator 5.052, Yosys with `read_slang`,
slang and SymbiYosys must be on `PATH`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 16-port build |
| `make lint-64`, `make elab-64` | the same checks on the 64-port build, outside CI, unit by unit and then the top level (doc/verification.rst, section "Lint and elaboration at 64 ports") |
| `make test` | unit testbenches and the top-level set on the 16-port build, with `harness-long` and five egress backpressure runs |
| `make elab` | Yosys elaboration of the 16-port build; fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | the mutant rows of units whose own tests pass (`make mutant-M01` runs one) |
| `make coverage` | line, branch and user coverage of the unit and 16-port harness tests; at least 90% of the lines and branches of `rtl/`, and every cover point hit or listed (doc/verification.rst) |
| `make formal` | SymbiYosys proofs at the proof size and a Verilator run of each proof wrapper (doc/verification.rst) |
| `make ci-checks` | the checks that CI expects to find in `build/results` |
| `make mutant-proofs` | equivalence proofs of the surviving mutants at the proof size, `CFG_16` and `CFG_64`, a result file each (outside CI) |
| `make harness-all-pairs-64` | every (source, output, class) flow of the 64-port fabric, in order and exactly once (outside CI) |
| `make harness-64`, `make harness-NAME-64` | the directed harness tests on the 64-port fabric (outside CI, doc/verification.rst) |
| `make harness-sweep SWEEP_TESTS=... SEEDS=...` | harness tests over a list of seeds, one result per test and seed (outside CI) |
| `make harness-egress-sweep`, `make harness-egress-NAME` | the egress backpressure runs (ready fraction and load, isolation, a held port, and the held port's reference runs `harness-egress-hold-base`, `-base-l098` and `-surge`) with a summary table, at 64 ports with `HARNESS_PORTS=64` (outside CI, doc/verification.rst) |
| `make latency`, `make isolation`, `make throughput` | the requirement figures, at 64 ports unless `MEASURE_PORTS=16` |
| `make model` | the Murphi models of the plane and of the allocator pipeline (outside CI) |
| `make perf`, `make perf-rtl` | the slot-level performance model, and the probed 16-port RTL (outside CI) |
| `make synth-block BLOCK=name` | synthesis and timing of one block on ASAP7 (outside CI, doc/timing.rst) |
| `make synth` | every distinct unit at `CFG_64` and the 16-port fabric, synthesized and timed at the slow corner with the layout SDC (outside CI, doc/timing.rst) |
| `make sta-hier DESIGN=name`, `make sta-flat DESIGN=name` | timing of a design synthesized by `make synth-unit-NAME` again, through extracted models of its leaves or flat (outside CI, doc/timing.rst) |
| `make pnr`, `make pnr-unit UNIT=name` | OpenROAD flow on ASAP7 for each unit under the 40,000-cell leaf budget, checked at WC and BC (outside CI, doc/layout.rst) |
| `make gate`, `make gate-rtl`, `make ram-map` | Icarus gate-level test of the hierarchical 16-port netlist from X on cell primitives built from the Liberty functions and checked against the PDK models (about 8 GB and 40 minutes, doc/layout.rst), the same testbench on the RTL, and a check of the RAM wrappers built from the ASAP7 fake macros |

Unit, harness and mutant builds share compiled objects through ccache
when it is installed, in `build/ccache`.

## Features

- Cell build with 64 AXI4-Stream ingress and egress ports of 256 bits,
  APB4 registers, interrupt and statistics counters (`CFG_64`), and the same
  RTL at 16 ports (`CFG_16`) and at the proof size (`CFG_PROOF`).
- Slot schedule of the Clos core from the functions in `msf_pkg`, with the
  IM rotation (s + t + (f xor i)) and every stage a permutation in every
  slot (asserted and proved at the proof size).
- Slot allocator with exact VOMQ occupancy, in-flight subtraction, class 0
  strict and weighted classes 1 to 3, shortest VOMQ with round-robin ties,
  held flows admitted into VOMQs of one or two cells when their last cell
  leaves ahead, and an age override that grants every ready pair within a
  stated bound.
- Hold-down per flow at the ingress, refined so that a lone flow can follow
  into a short VOMQ, with the per-VOQ credited counts in SECDED tables and
  long holds in a release calendar.
- End-to-end credits with a cap of up to 128 per output, idle credits,
  credit-hold and idle returns, on a request and credit plane of 96-bit
  words that carry vectors of 4-bit deltas for all outputs of an OM, two
  words per meeting, absolute resynchronization in a fixed rotation, and
  SECDED with inverted check bits that corrects single-bit errors.
- Shared OM buffer in single-port banks of 113 rows, in which every write
  finds a bank by construction, with planned departures, a write-bank
  allocator and the off-plan stop of the credit scheduler.
- Credits paced by each output's egress port, which reports its fill level
  and every cell it sends, so an output runs at the rate its port takes and
  the cells a slow port cannot take wait at their ingress ports, with
  egress queues of 24 cells.
- SECDED on every cell memory, header routing fields stored twice,
  sequence check per (source, class) at the egress.
- A soft credit share per source at every output (`CREDIT_SHARE`, 8 after
  reset): a source that holds the share of an output's credits is served
  after the sources below it, with class 0 still strict and bounds that
  keep the class weights and serve every source.
- A rejoin lead in the OM: an output that returns to its plan after an
  egress stall plans its next cell 4k slots later, so that cells stand in
  its queue and the restarted credit loop loses no slot.
- A 64-port simulation model built from shared unit libraries, in 912 CPU
  seconds with a peak of 1.33 GB (doc/verification.rst, section Builds).

## Measured results

The figures below were measured with seed 1, over 20,000 slots after
warm-up at 0.98 load for throughput, each beside the reference model's
figure on the same traffic, at 64 ports with the default
`MEASURE_PORTS=64` and at 16 ports with `MEASURE_PORTS=16`, with
`CREDIT_SHARE` at its reset value of 8. The 64-port latency, isolation and
egress figures and the 64-port bursts were measured on commit 3fd2f80, and
the other 64-port throughput figures on commit 81e8661, which gave the same
burst figures. The 16-port throughput figures come from the RTL before the
rejoin lead (commit 1e96725), which acts only after an egress stall. Later
commits change the write launch of RAM wrappers, which only synthesis and
layout use, tests, scripts and documents.

| Figure | Target | 64 ports | 16 ports | Measured by |
|---|---|---|---|---|
| zero-load latency, idle credits in place | at most 80 cycles | 48 to 62 cycles | 47 to 54 cycles | `make latency` |
| zero-load latency after a quiet period | at most 80 cycles | 48 to 62 cycles | 48 to 54 cycles | `make latency` |
| isolation, background mean delay | within 10% | 66.34 to 66.44 cycles, ratio 1.001, no loss | 69.20 to 69.30 cycles, ratio 1.001, no loss | `make isolation` |
| throughput, uniform 0.98 | within 1%, no drops | 1.0002, no drops (model 0.9998) | 1.0001, no drops (model 1.0001) | `make throughput` |
| throughput, diagonal 0.6 | within 1%, no drops | 1.0005, no drops (model 1.0000) | 1.0003, no drops (model 1.0001) | `make throughput` |
| throughput, hot spot | within 1%, no drops | 1.0006, no drops (model 1.0000) | 0.9992, no drops (model 0.9997) | `make throughput` |
| throughput, flows into one OM | within 1%, no drops | 1.0002, no drops (model 1.0000) | 0.9999, no drops (model 0.9998) | `make throughput` |
| throughput, ON-OFF bursts of 10 | within 1%, no drops | 0.9878, no drops (miss; model 0.9914) | 0.9869, no drops (miss; model 0.9890) | `make throughput` |
| throughput, ON-OFF bursts of 30 | within 1%, no drops | 0.9491, 27,867 drops (miss; model 0.9789, 829 drops) | 0.9687, 1,297 drops (miss; model 0.9827, 31 drops) | `make throughput` |
| throughput, permutation of review finding D1 (not a requirement figure) | reported | 0.8579, 158,554 drops (model 1.0000) | 0.9993, no drops (model 1.0000) | `make throughput` |
| throughput, transpose (not a requirement figure) | reported | 0.4980, 620,118 drops (model 1.0000) | 0.8880, 27,159 drops (model 1.0000) | `make throughput` |

The 16-port latency and isolation figures were measured on the RTL before
the share and gave the same figures with it. Without the share (the same
RTL with `CREDIT_SHARE` at 0) bursts of 10 and 30 gave 0.9858 and 0.9378
with 42,719 drops at 64 ports.

Under egress backpressure each port's `tready` is drawn at random in every
cycle, on a fraction r of cycles, with uniform load L on every input, over
20,000 slots after warm-up (`make harness-egress-sweep`, with
`HARNESS_PORTS=64` at 64 ports, on commit 3fd2f80; doc/units/om.rst gives
the design and doc/verification.rst the runs). The 16-port runs other than
the held port come from the RTL before the rejoin lead.

| Figure | Target | 64 ports | 16 ports | Measured by |
|---|---|---|---|---|
| r in {0.90, 0.97, 0.99, 1.0}, L in {0.8, 0.9, 0.95}, L at most r - 0.02 (10 runs) | no drops, every output within 1% of offered | no drops in any run, every output within 1% in 8 runs; at r 0.97 and L 0.95 five outputs lie outside 1%, the worst at 1.0148, and at r 0.99 and L 0.95 one output delivers 0.9897, the fabric 1.0004 and 0.9998 (miss) | no drops, every output within 1% in all 10 runs | `make harness-egress-sweep` |
| r 0.90, L 0.95 | every output within 1% of its egress rate | 0.9992 of the egress rate, worst output 0.9955 | 0.9996, worst output 0.9972 | `make harness-egress-r090-l095` |
| every fourth port at r 0.90, the others always ready, L 0.95 | always-ready outputs as in the run without slow ports | 1.0001 of that run, worst output 0.9996, no drop; slow outputs at 0.9945 of their egress rate or better | 1.0000, worst output 0.9998, no drop; slow outputs 1.0000 | `make harness-egress-isolation` |
| one port held not ready for 1,000 slots, its output offered 1.0 | no loss, other outputs keep their rate, back at the egress rate from 400 slots after the release | no loss, other outputs within 1%, back at the egress rate from slot 163 after the release | no loss, back at the egress rate from slot 74 to 103 after the release on seeds 1 to 10 | `make harness-egress-hold` |

`make harness-all-pairs-64` delivered both cells of every one of the 16,384
(source, output, class) flows of the 64-port fabric in order and exactly
once with the share (commit 1e96725). The slot-level model (`make perf`,
doc/perf_model.rst) gives every pattern with the same plane, hold-down and
rotation, and attributes the burst loss.

Every unit is synthesized and timed on ASAP7 at `CFG_64` with the layout
SDC, with its hierarchy kept (`make synth`, `make synth-unit-NAME`,
doc/timing.rst), and every leaf is under the 40,000-cell budget. Every
unit of `make synth` meets 480 MHz at the slow corner in synthesis without
wires, `msf_ingress_sched` by 3.8 ps, `msf_om` by 32.4 ps,
`msf_credit_sched` by 107.7 ps and `msf_clos_core` by 1,179.8 ps through
models of its leaves. The units changed by the final commits were
synthesized on them (commit 0b32714), the others on earlier commits with
the same logic, whose RAM write enables have since moved to the rising
edge, which only lengthens their setup window. The 16-port fabric, timed whole through models of its
leaves on commit 0b32714, misses by 8,867.2 ps on its time base, which the
Clos core drives unbuffered to 58 loads (doc/known_issues.rst).

Layout runs unit by unit at `CFG_64` from one config (syn/pnr/config.mk)
and one SDC (syn/constraints.sdc), which counts every port delay from a
register clock pin of the unit, so that a neighbour is modelled as a block
clocked through a tree like its own. The 16-port fabric is covered unit by
unit from the same config and SDC, because a flat layout of it does not fit
the build machine. Nine units pass `make pnr-unit` with these constraints:
`msf_isched_table`, `msf_om_rows`, `msf_voq_table`, `msf_isched_launch`,
`msf_alloc_port`, `msf_egress`, `msf_ingress_rx`, `msf_clos_xbar_slice`
and `msf_credit_out`. `msf_credit_lane`, `msf_alloc_occ` and
`msf_vomq_bank` meet setup and hold after global routing but need more
memory in detailed routing than the machine gives, `msf_voq_mgr` and
`msf_isched_ctr` miss setup, and nine units have not been laid out with
these constraints (doc/layout.rst, doc/known_issues.rst). `make gate`
passes on a netlist of the final RTL (commit 0b32714, 3,899,255 cells):
every control output is known from the first cycle after reset, and all
128 cells of its test arrive correctly.

`make formal` proves at the proof size that every stage and plane lane is a
permutation in every slot (unbounded), and, bounded, that cells are
conserved through the VOMQs and the OM buffer in their computed slots, in
flow order under the refined hold rule, and that a designated pair of the
age override is granted. `make model` checks the plane words, the restart
handshake and the refined hold in Murphi. `make coverage` measured 98.2% of
the lines and 96.8% of the branches of `rtl/` (`.ci/run` on commit
0b32714), and every cover point is hit or listed with its reason in
dv/coverage/missed.tsv.

## Status

This is the cell build with the vector plane, the refined hold-down, the
IM rotation, credits paced by the egress ports, the soft source share and
the rejoin lead, with every leaf under the 40,000-cell budget and every
unit meeting 480 MHz in synthesis without wires. It is not release 1.0:
the throughput target is missed on ON-OFF bursts of 10 and 30, two egress
backpressure runs miss at 64 ports by outputs at the edge of 1%, the
16-port fabric misses 480 MHz on its unbuffered time base, and nine of the
units laid out pass `make pnr`. `.ci/run`
passes on commit 0b32714 on a fresh clone with an empty HOME (82 checks
passed, the 7 known mutant survivors listed), and later commits change
only documents.
See doc/known_issues.rst for everything that is not built or not passing.
