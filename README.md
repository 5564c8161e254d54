# Miskolc-SF

Miskolc-SF is a 64-port load-balanced Clos cell switch fabric in
SystemVerilog. It has bufferless input, central-input and central-output
stages, virtual output-module queues (VOMQs) between the two central stages,
and buffered output modules. Flows keep their order without resequencing,
through the hold-down rule of *Split Buffering in Clos-Network Switches*
(section "In-Sequence Cell Forwarding Policy"). Four classes and end-to-end
credits protect the output buffers. The core targets 480 MHz on ASAP7 with a
two-cycle slot, and each port moves one 64-byte cell per slot.

The present build is the cell build. It does not yet have every unit
through `make pnr` or the 16-port fabric at 480 MHz, which release 1.0
needs, and the misses are marked under Measured results and listed in
doc/known_issues.rst.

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

The top is `msf_fabric_cell`, and `rtl/fabric_cell.f` lists its files.
Software sees the block through the APB4 registers of doc/interface.rst,
whose offsets and fields are in the C header `sw/msf_regs.h`. The user
guide starts at doc/index.rst.

## Build and test

```
make -j$(nproc) ci
```

runs lint, test, elab, mutants, coverage and formal. Each check writes
`build/results/GROUP/NAME`, whose first line is `pass`, `fail` or
`known-fail`, and a check that left no file counts as failed. `.ci/run`
installs the packages it needs, runs the same command with `-k` and ends
with the known failures and the summary `N passed, N failed`. Verilator
5.052, Yosys with `read_slang`, slang and SymbiYosys must be on `PATH`.

| Target | What it runs |
|---|---|
| `make lint`, `make elab` | Verilator `-Wall` and slang, and Yosys checks for latches, loops, undriven and multiply driven nets, on the 16-port build |
| `make test` | unit testbenches and the harness tests on the 16-port build |
| `make coverage`, `make formal` | line, branch and cover-point coverage, and the SymbiYosys proofs at the proof size |
| `make mutants`, `make mutant-proofs` | the 30 mutant rows, and equivalence proofs of the survivors (outside CI) |
| `make throughput`, `make latency`, `make isolation` | the requirement figures at 64 ports, or 16 with `MEASURE_PORTS=16` |
| `make harness-NAME`, `make harness-64` | one harness test, or the directed set at 64 ports |
| `make harness-egress-sweep`, `make harness-sweep` | the egress backpressure runs, and tests over a list of seeds |
| `make lint-64`, `make elab-64` | lint and elaboration of the 64-port build, unit by unit |
| `make model`, `make perf` | the Murphi models, and the slot-level performance model |
| `make synth`, `make synth-unit-NAME` | synthesis and timing on ASAP7 at the slow corner |
| `make pnr`, `make pnr-unit UNIT=NAME` | OpenROAD layout of each unit, checked at WC and BC |
| `make gate` | Icarus test of the synthesized 16-port netlist from X |

Everything outside CI is described in doc/verification.rst,
doc/timing.rst and doc/layout.rst.

## Features

- Cell build with 64 AXI4-Stream ingress and egress ports of 256 bits,
  destination and class in tuser, APB4 registers, statistics and an
  interrupt. The same RTL builds 16 ports (`CFG_16`) and the proof size
  (`CFG_PROOF`).
- Clos core with the IM rotation (s + t + (f xor i)), every stage a
  permutation in every slot, and select lookups that reload their count
  from the one slot counter in every cycle, so a lookup released late
  follows the schedule again within a few cycles.
- Slot allocator with exact VOMQ occupancy, class 0 strict and classes 1 to
  3 weighted, shortest VOMQ first and among equal ones the shortest wait
  to its service, and an age override that bounds the wait of a ready pair
  while its VOMQs are not full.
- Hold-down per flow at the ingress, refined so that a lone flow can follow
  into a short VOMQ, and at a port with cells for one OM alone a held flow
  can follow its grant in flight into a VOMQ as deep or deeper.
- End-to-end credits, at most 128 per output, with idle credits, on a
  request and credit plane of 96-bit SECDED words that carry 4-bit deltas
  for every output of an OM and resynchronize with absolute values.
- Shared OM buffer in single-port banks of 113 rows, in which every write
  finds a bank by construction.
- Credits paced by each egress port, so an output runs at the rate its port
  takes, and a rejoin lead after an egress stall.
- A soft credit share per source at every output (`CREDIT_SHARE`), and
  held-back sources: a source that holds over a quarter of an output's cap
  gets no more of its credits while its cells stop reaching the egress,
  and sources that hold credits beyond what their cells' take reports
  account for get no more while those credits add up to over half the cap,
  or over a quarter of it for silent sources and sources whose counts do
  not return to zero. Take reports count only while they keep coming, so
  a source whose cells stop counts with all its credits within 16 slots
  of its last take. A held-back source still gets one credit per take.
- A time base carried from the slot counter of the Clos core to a register
  of every unit through a registered tree of at most eight loads per
  register, reset so that every leaf shows the core's count from the first
  cycle.
- SECDED on every cell memory, routing fields stored twice, and a sequence
  check per (source, class) at the egress.

## Measured results

Throughput is delivered over offered cells in 20,000 slots after warm-up at
0.98 load, on seed 1, with classes drawn from 0 to 3 per cell and again
with every cell in one class, as *Split Buffering in Clos-Network Switches*
runs its patterns. The bursts are warmed for 60,000 slots and the other
patterns for 2,000, and every run checks that the reference model's backlog
is stationary over its window. doc/verification.rst gives the method, the
reference model's figures beside the fabric's, and the patterns that are
not requirement figures. The figures of the table below were measured on
the present RTL, whose credit scheduler holds back sources that keep
credits they do not use and counts their take reports only while these
keep coming. Bursts of 10 on seeds 2 to 4 were run at 16 ports only. A
miss is marked, and doc/known_issues.rst lists it with its reason.

| Figure | Target | 64 ports | 16 ports | Measured by |
|---|---|---|---|---|
| zero-load latency | at most 80 cycles | 48 to 62 cycles | 47 to 54 cycles | `make latency` |
| zero-load latency after a quiet period | at most 80 cycles | 48 to 62 cycles | 48 to 54 cycles | `make latency` |
| isolation, background mean delay | within 10%, no loss | ratio 1.002, no loss | ratio 1.001, no loss | `make isolation` |
| uniform | within 1%, no drops | 1.0002, no drops | 1.0001, no drops | `make throughput` |
| diagonal 0.6 | within 1%, no drops | 1.0004, no drops | 1.0002, no drops | `make throughput` |
| hot spot | within 1%, no drops | 1.0005, no drops | 0.9994, no drops | `make throughput` |
| flows into one OM | within 1%, no drops | 1.0001, no drops | 1.0000, no drops | `make throughput` |
| ON-OFF bursts of 10 | within 1%, no drops | 0.9986, no drops | 1.0018, no drops on seed 1 | `make throughput` |
| ON-OFF bursts of 10, seeds 2 to 4 | within 1%, no drops | not run | 0.9993 with 11 drops on seed 2 (miss), 0.9977 with 42 drops on seed 3 (miss), 1.0030 without drops on seed 4, and on seeds 3 and 4 the runs fail the warm-up criterion | `make throughput-burst10 MEASURE_PORTS=16 HARNESS_SEED=N` |
| ON-OFF bursts of 30 | within 1%, no drops | 0.9865, 17,421 drops (miss) | 0.9825, 5,667 drops (miss) | `make throughput` |
| uniform, one class | within 1%, no drops | 1.0002, no drops | 1.0001, no drops | `make throughput` |
| diagonal 0.6, one class | within 1%, no drops | 1.0003, no drops | 1.0002, no drops | `make throughput` |
| hot spot, one class | within 1%, no drops | 1.0006, no drops | 0.9992, no drops | `make throughput` |
| flows into one OM, one class | within 1%, no drops | 1.0000, no drops | 1.0000, no drops | `make throughput` |
| ON-OFF bursts of 10, one class | within 1%, no drops | 0.9991, no drops | 1.0013, no drops on seed 1, 62 and 182 drops on seeds 2 and 3 (miss), none on seed 4 | `make throughput`, `make throughput-burst10_1class MEASURE_PORTS=16 HARNESS_SEED=N` |
| ON-OFF bursts of 30, one class | within 1%, no drops | 0.9892, 13,884 drops (miss) | 0.9809, 5,867 drops (miss) | `make throughput` |

Under egress backpressure each port's `tready` is drawn at random for each
cycle on a fraction r of cycles, with uniform load L on every input. The
figures were measured on the present RTL.

| Figure | Target | 64 ports | 16 ports | Measured by |
|---|---|---|---|---|
| r in {0.90, 0.97, 0.99, 1.0}, L in {0.8, 0.9, 0.95}, L at most r - 0.02 | no drops, every output within 1% | no drops, two runs miss at single outputs | met | `make harness-egress-sweep` |
| r 0.90, L 0.95 | every output within 1% of its egress rate | 0.9997, worst output 0.9961 | 0.9994, worst 0.9967 | `make harness-egress-r090-l095` |
| every fourth port at r 0.90, L 0.95 | other outputs as without slow ports | 1.0000 of the run without slow ports, worst output 1.0003 | 0.9999, worst 0.9996 | `make harness-egress-isolation` |
| one port held for 1,000 slots | no loss, back at its rate within 400 slots | no loss, back from slot 179 | no loss, back from slot 75 to 87 (seeds 1 to 10) | `make harness-egress-hold` |

Verification and implementation:

| Figure | Target | Result | Measured by |
|---|---|---|---|
| flows in order, exactly once | every (source, output, class) flow | 16,384 flows at 64 ports | `make harness-all-pairs-64` |
| line and branch coverage of `rtl/` | at least 90% | 97.7% and 96.5% | `make coverage` |
| cover points | hit or listed | 36 of 46 hit, 10 missed and listed | `make coverage` |
| mutants | every one killed, proved equivalent, or at most two waived | 23 killed, 5 equivalent, 2 waived | `make mutants`, `make mutant-proofs` |
| proofs at k = n = m = 2 | permutations, conservation, order | permutations unbounded, conservation and order bounded (doc/verification.rst) | `make formal` |
| CI | every check passes, about 30 minutes on 8 cores | 114 checks pass, 9 listed known failures, make step 1,944 s | `.ci/run` |
| leaf size | under 40,000 cells | every leaf, `msf_credit_out` 38,434 cells and every other leaf below 39,382 | `make synth-unit-NAME` |
| synthesis timing | 480 MHz at the slow corner | every unit met it (doc/timing.rst) | `make synth-unit-NAME` |
| 16-port fabric timing | 480 MHz at the slow corner | -3.4 ps at one `msf_voq_mgr` endpoint, miss | `make synth-unit-msf_fabric_cell_16` |
| layout | routed, no DRC, no negative slack at WC and BC | 14 of 31 units pass with the budget table, miss | `make pnr-unit UNIT=NAME` |
| port budgets of the 16-port fabric | every path between units timed within the period | 7,149 of 11,016 connections untimed, miss | `make pnr-budgets` |
| gate-level test from X | control outputs known after reset, cells correct | pass | `make gate` |

The gate-level test used the RTL before the time base tree and the
registered outputs of the VOQ manager and the counter store, and has not
been repeated on the present RTL. A few
unit rows of doc/timing.rst were synthesized with an earlier write launch
of their RAM wrappers, as that chapter says.

Layout runs unit by unit at `CFG_64` from one config (syn/pnr/config.mk),
one SDC (syn/constraints.sdc) and one table of port budgets
(syn/budgets.tsv), because a flat layout of the 16-port fabric does not fit
the build machine. The unit runs do not cover the 16-port fabric.
`make pnr-budgets` finds every connection straight between two units
within the period, but 7,149 of the 11,016 connections pass through logic
or registers that no unit holds, the reset from the synchronizer among
them, and no layout times them. Every unit in the results table of
doc/layout.rst was laid out with the budget table on the present RTL.
