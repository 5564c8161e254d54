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
make ci
```

which runs `make lint`, `make test`, `make elab` and `make mutants`.
`.ci/run` installs the packages it needs and then runs the same command.
Verilator 5.052, Yosys with `read_slang`, and slang must be on `PATH`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 64-port and 16-port builds |
| `make test` | unit testbenches and the short top-level set |
| `make elab` | Yosys elaboration; fails on latches, loops, undriven or multiply driven nets |
| `make mutants` | the mutant rows of units whose own tests pass |
| `make model` | the two Murphi protocol models (outside CI) |
| `make perf` | the slot-level performance model (outside CI) |

## Status

See doc/known_issues.rst for everything that is not built or not passing.
