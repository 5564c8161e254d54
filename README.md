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
Verilator 5.052, Yosys with `read_slang`, and slang must be on `PATH`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 16-port build |
| `make lint-64`, `make elab-64` | the same checks on the 64-port build, outside CI; neither has completed on this machine (see doc/known_issues.rst) |
| `make test` | unit testbenches and the short top-level set |
| `make elab` | Yosys elaboration of the 16-port build; fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | the mutant rows of units whose own tests pass |
| `make model` | the two Murphi protocol models (outside CI) |
| `make perf` | the slot-level performance model (outside CI) |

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

All top-level figures are from the 16-port build, seed 1, 20,000 slots after
warm-up at 0.98 load for throughput. The 64-port harness does
not fit this machine's memory (see doc/known_issues.rst).

| Figure | Target | Result | Measured by |
|---|---|---|---|
| zero-load latency, idle credits in place | at most 80 cycles | 47 to 54 cycles | `make latency MEASURE_PORTS=16` |
| zero-load latency after a quiet period | at most 80 cycles | 48 to 54 cycles | `make latency MEASURE_PORTS=16` |
| isolation, background mean delay | within 10% | 70.70 to 70.89 cycles, ratio 1.003, no loss | `make isolation MEASURE_PORTS=16` |
| throughput, uniform 0.98 | within 1%, no drops | 1.0001, no drops | `make throughput MEASURE_PORTS=16` |
| throughput, diagonal 0.6 | within 1%, no drops | 1.0002, no drops | `make throughput MEASURE_PORTS=16` |
| throughput, flows into one OM | within 1%, no drops | 1.0000, no drops | `make throughput MEASURE_PORTS=16` |
| throughput, ON-OFF bursts of 10 | within 1%, no drops | 0.9745, no drops (miss; reference model 0.9890) | `make throughput MEASURE_PORTS=16` |
| throughput, ON-OFF bursts of 30 | within 1%, no drops | 0.9338, 12,098 drops (miss; reference model 0.9827, 31 drops) | `make throughput MEASURE_PORTS=16` |
| throughput, hot spot | within 1%, no drops | 0.9569, 3,482 drops (miss; reference model 0.9997) | `make throughput MEASURE_PORTS=16` |
| throughput, permutation of review finding D1 | within 1%, no drops | 0.4463, 173,714 drops (miss; reference model 1.0000) | `make throughput MEASURE_PORTS=16` |

The slot-level model (`make perf`) gives the 64-port figures of the same
patterns in doc/perf_model.rst. Synthesis and layout have not been run, so
no clock or area figure is claimed.

## Status

See doc/known_issues.rst for everything that is not built or not passing.
