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
| doc/units/ | one chapter per unit |
| doc/design_review.rst | review findings with their fixes and covering tests |
| doc/verification.rst | test plan and results |
| doc/known_issues.rst | what is missing or failing, with reasons |

## Build and test

The test command is

```
make -j4 JOBS=2 ci
```

which runs `make lint`, `make test`, `make elab` and `make mutants`.
`.ci/run` installs the packages it needs and then runs the same command.
On two cores it passes in about 26 minutes, over its ten-minute aim
(doc/known_issues.rst).
Verilator 5.052, Yosys with `read_slang`, and slang must be on `PATH`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 16-port build |
| `make lint-64`, `make elab-64` | the same checks on the 64-port build, outside CI; neither has completed on this machine (see doc/known_issues.rst) |
| `make test` | unit testbenches and the short top-level set on the 16-port build |
| `make elab` | Yosys elaboration of the 16-port build; fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | the mutant rows of units whose own tests pass (`make mutant-M07` runs one) |
| `make mutant-proofs` | eqy proofs of the waived mutants (outside CI) |
| `make harness-all-pairs-64` | every (source, output, class) flow of the 64-port fabric, in order and exactly once (outside CI) |
| `make latency`, `make isolation`, `make throughput` | the requirement figures, at 64 ports unless `MEASURE_PORTS=16` |
| `make model` | the two Murphi protocol models (outside CI) |
| `make perf`, `make perf-rtl` | the slot-level performance model, and the probed 16-port RTL (outside CI) |
| `make synth-block BLOCK=name` | synthesis and timing of one block on ASAP7 (outside CI, doc/timing.rst) |

Unit, harness and mutant builds share compiled objects through ccache
when it is installed, in `build/ccache`.

## Features

- Cell build with 64 AXI4-Stream ingress and egress ports of 256 bits,
  APB4 registers, interrupt and statistics counters (`CFG_64`), and the same
  RTL at 16 ports (`CFG_16`) and at the proof size (`CFG_PROOF`).
- Slot schedule of the Clos core from the functions in `msf_pkg`, with every
  stage a permutation in every slot (asserted).
- Slot allocator with exact VOMQ occupancy, in-flight subtraction, class 0
  strict and weighted classes 1 to 3, shortest VOMQ with round-robin ties,
  and the hold-down per flow at the ingress.
- End-to-end credits with a cap of up to 128 per output, idle credits,
  increment and absolute plane messages, credit-hold and idle returns.
- Shared OM buffer in single-port banks with planned departures and a
  write-bank allocator, with the off-plan stop of the credit scheduler.
- SECDED on every cell memory, header routing fields stored twice,
  sequence check per (source, class) at the egress.

## Measured results

Top-level figures are measured on the 64-port fabric and on the 16-port
build, seed 1, with 20,000 slots after warm-up at 0.98 load for throughput,
each beside the reference model's figure on the same traffic. The 16-port
figures are from the final RTL; the 64-port figures were taken before the
last timing changes, which left every 16-port figure unchanged
(doc/verification.rst). The 64-port
figures come from the default `MEASURE_PORTS=64`; add `THROUGHPUT_JOBS=7`
to run the patterns side by side.

| Figure | Target | 64 ports | 16 ports | Measured by |
|---|---|---|---|---|
| zero-load latency, idle credits in place | at most 80 cycles | 48 to 62 cycles | 47 to 54 cycles | `make latency` |
| zero-load latency after a quiet period | at most 80 cycles | 48 to 62 cycles | 48 to 54 cycles | `make latency` |
| isolation, background mean delay | within 10% | 75.34 to 75.48 cycles, ratio 1.002, no loss | 70.85 to 71.07 cycles, ratio 1.003, no loss | `make isolation` |
| throughput, uniform 0.98 | within 1%, no drops | 0.9999, no drops | 1.0000, no drops | `make throughput` |
| throughput, diagonal 0.6 | within 1%, no drops | 1.0002, no drops | 1.0001, no drops | `make throughput` |
| throughput, hot spot | within 1%, no drops | 0.9894, no drops (miss; model 1.0000) | 0.9971, no drops (model 0.9997) | `make throughput` |
| throughput, flows into one OM | within 1%, no drops | 0.7386, 327,511 drops (miss; model 1.0000) | 1.0000, no drops | `make throughput` |
| throughput, ON-OFF bursts of 10 | within 1%, no drops | 0.9819, no drops (miss; model 0.9914) | 0.9844, no drops (miss; model 0.9890) | `make throughput` |
| throughput, ON-OFF bursts of 30 | within 1%, no drops | 0.9280, 54,330 drops (miss; model 0.9789, 829 drops) | 0.9529, 5,779 drops (miss; model 0.9827, 31 drops) | `make throughput` |
| throughput, permutation of review finding D1 | within 1%, no drops | 0.2391, 956,249 drops (miss; model 1.0000) | 0.6917, 93,823 drops (miss; model 1.0000) | `make throughput` |

`make harness-all-pairs-64` sends two cells of every (source, output, class)
flow of the 64-port fabric, 16,384 flows, and passes: every cell arrives in
order, exactly once, at its own port. That model took about 18 minutes and
13.4 GB to verilate and ran at about 90 cycles per second, so the CI set runs
on the 16-port build. The 64-port model of the final RTL generates 1.8 GB of
C++ and did not compile in the time available (doc/known_issues.rst).

The slot-level model (`make perf`) gives the same patterns in
doc/perf_model.rst. Blocks are synthesized and timed one at a time on ASAP7
(`make synth-block`, doc/timing.rst): every block timed meets 480 MHz at the
slow corner except the OM bank allocator on its own input budget, without
wires or layout. Full synthesis and layout have not been run.

## Status

See doc/known_issues.rst for everything that is not built or not passing.
