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
| doc/microarchitecture.rst | units, slot schedule, pipeline offsets, plane protocol |
| doc/plane_revision.rst | the next revision of the plane, hold-down and IM rotation, specified and modelled, not yet built |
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
| `make lint-64`, `make elab-64` | the same checks on the 64-port build, outside CI; neither has completed (doc/known_issues.rst) |
| `make test` | unit testbenches and the top-level set on the 16-port build |
| `make elab` | Yosys elaboration of the 16-port build; fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | the mutant rows of units whose own tests pass (`make mutant-M07` runs one) |
| `make coverage` | line, branch and user coverage of the unit and 16-port harness tests; at least 90% of the lines and branches of `rtl/`, and every cover point hit or listed (doc/verification.rst) |
| `make formal` | SymbiYosys proofs at the proof size and a Verilator run of each proof wrapper (doc/verification.rst) |
| `make ci-checks` | the checks that CI expects to find in `build/results` |
| `make mutant-proofs` | eqy proofs of the waived mutants (outside CI) |
| `make harness-all-pairs-64` | every (source, output, class) flow of the 64-port fabric, in order and exactly once (outside CI) |
| `make latency`, `make isolation`, `make throughput` | the requirement figures, at 64 ports unless `MEASURE_PORTS=16` |
| `make model` | the Murphi models of the plane and of the allocator pipeline (outside CI) |
| `make perf`, `make perf-rtl` | the slot-level performance model, and the probed 16-port RTL (outside CI) |
| `make synth-block BLOCK=name` | synthesis and timing of one block on ASAP7 (outside CI, doc/timing.rst) |
| `make synth` | every distinct unit at `CFG_64` and the 16-port fabric, synthesized and timed at the slow corner with the layout SDC (outside CI, doc/timing.rst) |
| `make pnr`, `make pnr-unit UNIT=name` | OpenROAD flow on ASAP7 for each unit under the 40,000-cell leaf budget, checked at WC and BC (outside CI, doc/layout.rst) |
| `make gate`, `make ram-map` | Icarus gate-level test of the 16-port netlist from X, and a check of the RAM wrappers built from the ASAP7 fake macros |

Unit, harness and mutant builds share compiled objects through ccache
when it is installed, in `build/ccache`.

## Features

- Cell build with 64 AXI4-Stream ingress and egress ports of 256 bits,
  APB4 registers, interrupt and statistics counters (`CFG_64`), and the same
  RTL at 16 ports (`CFG_16`) and at the proof size (`CFG_PROOF`).
- Slot schedule of the Clos core from the functions in `msf_pkg`, with every
  stage a permutation in every slot (asserted and proved at the proof size).
- Slot allocator with exact VOMQ occupancy, in-flight subtraction, class 0
  strict and weighted classes 1 to 3, shortest VOMQ with round-robin ties,
  and an age override that grants every ready pair within a stated bound.
- Hold-down per flow at the ingress, with the per-VOQ credited counts in
  SECDED tables and long holds in a release calendar.
- End-to-end credits with a cap of up to 128 per output, idle credits,
  increment and absolute plane messages, credit-hold and idle returns, and
  return bounds that survive the counter wrap.
- Shared OM buffer in single-port banks of 113 rows, in which every write
  finds a bank by construction, with planned departures, a write-bank
  allocator and the off-plan stop of the credit scheduler.
- SECDED on every cell memory, header routing fields stored twice,
  sequence check per (source, class) at the egress.

## Measured results

The 16-port figures below were measured on this release's RTL (commit
384cd44; later commits change only testbenches and the macro models used in
synthesis) with seed 1, 20,000 slots
after warm-up at 0.98 load for throughput, each beside the reference
model's figure on the same traffic. The 64-port figures were measured on the
RTL before the eligibility tables, the output module leaves, the age
override and the plane fixes; this release has not run at 64 ports
(doc/known_issues.rst). The 64-port figures come from the default
`MEASURE_PORTS=64`, the 16-port ones from `MEASURE_PORTS=16`.

| Figure | Target | 64 ports, earlier RTL | 16 ports, this release | Measured by |
|---|---|---|---|---|
| zero-load latency, idle credits in place | at most 80 cycles | 48 to 62 cycles | 47 to 54 cycles | `make latency` |
| zero-load latency after a quiet period | at most 80 cycles | 48 to 62 cycles | 48 to 54 cycles | `make latency` |
| isolation, background mean delay | within 10% | ratio 1.002, no loss | 72.13 to 72.35 cycles, ratio 1.003, no loss | `make isolation` |
| throughput, uniform 0.98 | within 1%, no drops | 0.9999, no drops | 1.0001, no drops | `make throughput` |
| throughput, diagonal 0.6 | within 1%, no drops | 1.0002, no drops | 1.0002, no drops | `make throughput` |
| throughput, hot spot | within 1%, no drops | 0.9894, no drops (miss; model 1.0000) | 0.9967, no drops (model 0.9997) | `make throughput` |
| throughput, flows into one OM | within 1%, no drops | 0.7386, 327,511 drops (miss; model 1.0000) | 0.9999, no drops (model 0.9998) | `make throughput` |
| throughput, ON-OFF bursts of 10 | within 1%, no drops | 0.9819, no drops (miss; model 0.9914) | 0.9840, no drops (miss; model 0.9890) | `make throughput` |
| throughput, ON-OFF bursts of 30 | within 1%, no drops | 0.9280, 54,330 drops (miss; model 0.9789, 829 drops) | 0.9536, 5,627 drops (miss; model 0.9827, 31 drops) | `make throughput` |
| throughput, permutation of review finding D1 (not a requirement figure) | reported | 0.2391, 956,249 drops (model 1.0000) | 0.6916, 93,852 drops (model 1.0000) | `make throughput` |

The transpose IP(i,s) to OP(s,i) is not yet a harness pattern. The
slot-level model (`make perf`, doc/perf_model.rst) gives every pattern with
and without the revision of doc/plane_revision.rst, which lifts flows into
one OM to 0.9998 at 64 ports in the model.

Blocks are synthesized and timed one at a time on ASAP7 (`make
synth-block`), and every block of the table in doc/timing.rst meets 480 MHz
at the slow corner without wires, each leaf of the ingress scheduler, the
allocator and the output module under the 40,000-cell budget. `make synth`
measured 18 of the 27 distinct units with the layout SDC: `msf_voq_mgr`
misses by 320 ps with its RAMs built from macros, and `msf_stats` and
`msf_clos_xbar` are over the leaf budget. Layout runs unit by unit at
`CFG_64` from one config (syn/pnr/config.mk) and one SDC
(syn/constraints.sdc); the 16-port fabric is too large for a flat layout on
this machine. `msf_isched_launch` passes `make pnr-unit` with every net
routed, no router violation, and positive setup and hold slack at WC and
BC; no other unit has been laid out (doc/layout.rst).

`make formal` proves at the proof size that every stage and plane lane is a
permutation in every slot (unbounded), and, bounded, that cells are
conserved through the VOMQs and the OM buffer in their computed slots, in
flow order, and that a designated pair of the age override is granted.
`make coverage` measured 98.9% of the lines and 96.8% of the branches of
`rtl/` on the RTL before the last merges (doc/verification.rst).

## Status

This release is the cell build. The next revision of the request and
credit plane, the refined hold-down and the IM rotation
(s + t + (f xor i)) are specified and modelled (doc/plane_revision.rst) but
not built. See doc/known_issues.rst for everything that is not built or not
passing.
