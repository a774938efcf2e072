<!-- ======================================================================== -->
<!-- README.md                                                                -->
<!-- Titicaca-OC operand collector and scalar issue stage                     -->
<!-- ======================================================================== -->

# Titicaca-OC

Version 1.2

Titicaca-OC is the operand collector and scalar issue stage of a 32-warp SIMT
compute unit. It buffers decoded instructions per warp, checks their hazards,
reads operands from a 256 KiB banked vector register file and dispatches them to
two SIMD pipelines, an SFU and a load-store unit. Instructions whose sources are
uniform run on two INT32/binary32 scalar pipelines of its own, and per-register
uniform tags let a uniform value be stored and read in one quad. It is written
in SystemVerilog for one 400 MHz clock on ASAP7.

The repository also holds companion blocks that are usable on their own, the
SIMT reconvergence unit (version 1.1), the coalescing load-store unit (version
1.2) and the any-hit shadow-ray traversal unit (see below). Version 1.2 added
the load-store unit. The traversal unit's RTL, datasheet and tests are in
place and run in CI, and its layout runs are clean, but its closure (proofs
and coverage in CI) is not complete, so it is not yet part of a release. The operand collector keeps its function. Its binary32 parts now take
their types from the binary32 package and width parameters, so that the
traversal unit builds its arithmetic on them.

## Block Diagram

```
 decode slots x2 ──► ttc_ibuf ──► ttc_warp_sched ──┬──► ttc_collect (8 vector, 4 scalar collectors)
 launch, barrier ──►   (2 per warp)   │  ▲          │        │  ▲             │            │
                                      ▼  │          │        ▼  │             ▼            ▼
                               ttc_scoreboard ◄─────┘   ttc_bank_arb ──► ttc_vrf     SIMD0/SIMD1/SFU/LSU
                               (pending, U bits)  ▲          ▲          (16 x 512 x 256)  dispatch ports
                                                  │          │               │
 writeback ports x3 ──────────────────────► ttc_wb ◄── ttc_spipe x2 ◄───────┘ (scalar operands)
                                        (uniform detect, expansion)
 APB4 ──► ttc_csr, ttc_counters ──► mode, errors, irq
```

## Features

- Two decode slots per cycle into a 2-entry buffer per warp, with credits and
  launch generations so that no slot waits for room and no stale slot runs.
- Greedy-then-oldest issue of one vector and one scalar instruction per cycle
  from two warps, with RAW, WAR and WAW checks and a same-warp bypass.
- Eight vector and four scalar operand collectors. Scalar sources read one
  active lane from whichever quad the arbiter finds free.
- 16 single-port subarrays of 512 x 256 bits in 4 banks of 4 quads, with lane
  write enables and per-subarray grants. Writes and expansion reads go first,
  and both reads and writes have stated grant bounds.
- Two 4-stage scalar pipelines for INT32 and binary32 (add, multiply, fused
  multiply-add, min/max, compare, conversions) in round to nearest even and
  round toward zero, with IEEE or flushed subnormals.
- Uniform tags: full-mask results with equal lanes are stored in quad 0 only.
  Partial-mask writes to a uniform register expand it first.
- Run-time modes: scalarization off, hint, or hint plus U tags. Overflow of
  scalar work to the SIMD pipelines allowed or forbidden. Compression on or off.
- APB4 registers, an error interrupt, and 64-bit activity counters.

The ports, registers and rules are specified in `doc/interface.rst`, the units
in `doc/architecture.rst`, and the review findings in `doc/design_review.rst`.
The C register header is `sw/ttc_regs.h`.

## SIMT Reconvergence Unit

The SIMT reconvergence unit is a companion block with its own top level
(`ttc_simt_top`), package, file lists, testbench, datasheet and register
header. It owns the control flow of every thread of a 32-warp compute unit
and schedules divergent threads independently. Each thread has its own PC,
so the threads of a warp can run different paths and wait for each other at
convergence barriers. For every control instruction of a warp, the unit
returns the next group of threads and its PC to the fetch side. It reuses the
operand collector's FIFO and reset synchronizer, and adds a one-read
one-write RAM wrapper that both blocks can use.

```
 launch ──┐
          ├──► ttc_simt_intake ──► ttc_simt_state ──► ttc_simt_update ──► ttc_simt_select ──► ttc_simt_resp ──► response
 event ───┘    (warp states,        (thread and        (event, barrier      (rotation,            (8 entries)
               credits)              barrier RAMs)       releases)           continuation,
                                         ▲                                   minimum-PC tree)
                                         └────────────── row write ◄──────────────┘
 APB4 ──► ttc_simt_csr ──► policy, fairness limit, counters, errors, irq
```

- One launch or event taken in every cycle while the response port is ready,
  and every response 6 cycles after its request. A stalled response port
  stops intake and never loses a response.
- Operations BRA, BRX with per-thread targets, BSSY, BSYNC, BREAK, WARPSYNC
  with per-thread sync masks, YIELD and EXIT, with per-thread predicates.
- 16 convergence barriers per warp, released when every member waits or has
  exited, and a strict sync barrier released thread by thread.
- Group selection by rotation, continuation, and the minimum-PC or
  round-robin policy. A thread that is ready or waits at a convergence
  barrier runs within N x L events of its warp (32 x L at full size, L the
  fairness limit).
- Requests that fail a check are taken, discarded, counted and flagged, and
  a deadlock gives a fault response.
- Thread and barrier rows in RAMs that map to the ASAP7 `fakeregfile_32x46`
  macros. APB4 registers, 17 counters, error status and an interrupt.

The ports, operations, rules and registers are specified in
`doc/simt_interface.rst` and the pipeline in `doc/simt_architecture.rst`. The
C register header is `sw/ttc_simt_regs.h`.

## Coalescing Load-Store Unit

The coalescing load-store unit is the third companion block, with its own top
level (`ttc_lsu_top`), package, file lists, testbench, datasheet and register
header. It executes the memory instructions of a 32-warp compute unit. It takes
one warp instruction per cycle, computes one address per lane, and serves it
from a 32 KiB shared memory of 32 banks or from global memory over an AXI4
master port. Shared accesses run as conflict-free passes over the banks, and
global accesses are coalesced into one request per 32-byte sector. It reuses
the FIFO, the reset synchronizer and the single-port RAM wrapper of the
operand collector, and the APB decode, counter bank and status registers that
the three blocks share.

```
                   ┌──► ttc_lsu_smem (pass queue, lane relations, pass loop, ──────────────┐
 request ──► ttc_lsu_intake   32 banks of fakeram7_256x32, crossbar)                      │
 (warp,      (adders, checks, │                                                           ▼
  32 lanes)   epoch counts,   ├──► ttc_lsu_coalesce ──► ttc_lsu_track ──► ttc_lsu_axi ──► AXI4 AR, AW, W
              fences)         │    (queue, sector loop,  (32 entries = IDs,  (AR, AW/W     AXI4 R, B
                              │     store merge)          hazard check)       queues)        │
                              │                                   ▲                          │
                              │                                   └── R, B ◄─────────────────┘
                              │                                        │
                              │                                        ▼
                              │                               ttc_lsu_gather (16 slots) ───┤
                              └──► fence completions ─────────────────────────────────────►├─► ttc_lsu_wb ──► writeback
 APB4 ──► ttc_lsu_csr ──► error status, interrupt, 22 counters
```

- One request taken per cycle. Loads and stores of 8, 16 and 32 bits with
  zero or sign extension, and fences.
- Shared memory: exactly as many passes as the conflict degree of an
  instruction, back to back, with broadcast reads and the highest lane winning
  per byte. Byte and halfword stores take a read-modify-write pass of two bank
  cycles.
- Global memory: one sector request per cycle, 32 outstanding requests whose
  entry numbers are the AXI IDs, a per-sector hazard check in acceptance order
  across all warps, store merging with byte strobes, and 16 gather slots for
  loads that complete in any order.
- Fences by epoch: a fence waits only for the earlier accesses of its warp.
- Complete gather slots offered to the writeback port in round-robin order,
  so every load and fence is written back within a stated bound of cycles
  that depends on the memory's and the port's waits (datasheet Section 9.1).
- One writeback port shared in round-robin order by shared loads, global loads
  and fence completions. Latencies in an otherwise idle unit: 7 cycles for a
  one-pass shared load, 5 to the first AR or AW, 4 from a load's last R beat
  to its writeback.
- Every error is counted and flagged with its warp and none holds a port.
  APB4 registers, an interrupt and 22 counters of 64 bits.

The ports, operations, ordering rules, latencies, errors and registers are
specified in `doc/lsu_interface.rst`, the pipeline in
`doc/lsu_architecture.rst`, and the protocol models of the global ordering
and fence rules in `protocol/README.rst`. The C register header is
`sw/ttc_lsu_regs.h`.

## Shadow-Ray Traversal Unit

The shadow-ray traversal unit is the fourth companion block, with its own top
level (`ttc_rt_top`), package, file lists, testbench, datasheet and register
header. It answers any-hit queries of ray segments against a 4-wide BVH of
triangles in memory, which it reads over an AXI4 read master, and stops each
ray at its first hit. Up to 32 rays are in flight, one per slot, and the slot
is the AXI ID of the ray's fetches. It reuses the reset synchronizer, the RAM
wrappers, the shared register parts and the operand collector's binary32
multiplier, alignment, leading-zero anticipation and rounding parts.

```
 ray ──► ttc_rt_intake ──► ttc_rt_setup ──► root fetch ──┐
 (origin, (checks, slots,  (reciprocals,                  ▼
  dir, t)  ray data RAMs)   axes, shear)      ttc_rt_fetch (AR queue, R intake, ──► AXI4 AR
                                              beat counts, marks, drops)      ◄── AXI4 R
                                                │ node beats        │ leaf beats
                                                ▼                   ▼
                                           ttc_rt_box          ttc_rt_tri (watertight,
                                           (slab test)          one beat per cycle)
                                                │                   │
                                                ▼                   ▼
                                      ttc_rt_trav (round-robin steps, stacks, checks) ──► next fetch
                                                │
                                                ▼
 response ◄─────────────────────────── ttc_rt_resp (queue, slot release)
 APB4 ──► ttc_rt_csr ──► error status, step limit, interrupt, 18 counters
```

- One ray taken every 3 cycles while a slot is free, with the checks of
  invalid rays, empty intervals and root references at the take.
- Box and triangle tests in an extended binary32 format with a 12-bit
  exponent, so that nothing overflows or underflows for finite inputs. Every
  operation is an exact sequence stated in the datasheet. The box test is
  conservative for every finite input and the triangle test is watertight.
- Box pipeline of one box per cycle (11 cycles) and triangle pipeline of one
  R beat per cycle (27 cycles), with the first beat's results kept per slot,
  so the R channel is never held.
- Depth-first traversal in child order with a 16-record stack per ray (top
  record in flops, the rest in a single-port RAM), reference checks, a step
  limit, and an error order decided by the order of the burst.
- Responses in completion order with the tag, one per ray, and a slot freed
  only when its response is taken and no beat of it is left.
- Every error is counted and flagged with its tag and none holds a port.
  APB4 registers, an interrupt and 18 counters of 64 bits.

The ports, memory format, arithmetic, traversal rules, latencies, errors and
registers are specified in `doc/rt_interface.rst` and the pipeline in
`doc/rt_architecture.rst`. The C register header is `sw/ttc_rt_regs.h`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `ttc_full.f` and `ttc_small.f` file lists, `ttc_simt_full.f`, `ttc_simt_small.f` and `ttc_simt_proof.f` for the SIMT unit, `ttc_lsu_full.f`, `ttc_lsu_small.f` and `ttc_lsu_proof.f` for the load-store unit, `ttc_rt_full.f`, `ttc_rt_small.f` and `ttc_rt_proof.f` for the traversal unit, and `ttc_fp_ext.f` for the binary32 and extended-format parts |
| `dv/` | Unit, top-level and gate-level testbenches, reference models, traces, coverage, mutants, the SIMT unit's testbench, model and program executor in `dv/simt/`, the load-store unit's testbench and model in `dv/lsu/`, and the traversal unit's testbench in `dv/rt/`, its model, BVH builder and case generator in `dv/rt/model/` and its arithmetic testbenches and exact model in `dv/rt/arith/`. The traversal cases are in `dv/tests/cases/rt/` |
| `formal/` | SymbiYosys proofs at the small configuration |
| `protocol/` | Murphi models of the load-store unit's global ordering and fence rules |
| `syn/` | Timing constraints, layout settings and the arbiter and register file layout harness |
| `doc/` | Specification, architecture, design review, verification plan |
| `sw/` | C register header |
| `tools/` | Commands of the team's simulator, synthesis, layout and equivalence tools (see `tools/README.rst`) |

## Building and Testing

CI runs `.ci/run`, which calls the test command:

```
make ci
```

`make ci` runs `make lint` (Verilator `-Wall` and slang, every configuration
of the four blocks), `make test` (unit and top-level tests of the four
blocks, which also print the measured targets), `make elab` (structural check
of the four designs for latches, loops, undriven and multiply driven nets),
the mutants of every unit, `make coverage` (line, branch and functional
coverage in Verilator of the operand collector, the SIMT unit and the
load-store unit, see `doc/verification.rst`) and `make formal` (every proof
of those three blocks that closes). Their proofs' checkers are also bound
into every top-level test as concurrent assertions. The traversal unit's
coverage (`make coverage-rt`) and proofs run outside CI until its closure is
complete (known issues). On a machine with eight cores and little other
load, `.ci/run` on a clean clone with an empty HOME took 24.3 minutes before
the traversal unit was added, of which the proofs took about 9. With the
traversal unit it last took 12.8 minutes with no other load.

The release checks run outside CI: `make synth` and `make synth-simt` (full
size), `make pnr` and `make pnr-simt` (the layout runs of `syn/README.rst`,
then their report), `make equiv` and `make equiv-simt` (every routed netlist
against its RTL), `make gate-sim`, `make gate-reset` and `make gate-simt` (the
full-size synthesized netlists in simulation) and `make gate-routed` and
`make gate-simt-routed` (the routed small top levels in simulation). The
SIMT unit's planted path faults (`make test-simt-path-faults`) and its
efficiency table (`make test-simt-efficiency`) also run outside CI. For the
load-store unit these are `make synth-lsu` and `make synth-lsu-small`,
`make pnr-lsu`, `make equiv-lsu`, `make gate-lsu` and `make gate-lsu-routed`,
the planted faults of its proofs (`make formal-lsu-faults`), the failing
induction attempt of its completion bound (`make formal-lsu-progress-prove`)
and its protocol models (`make model` and
`make model-faults`). For the traversal unit these are `make synth-rt` and
`make synth-rt-small`, `make pnr-rt`, `make equiv-rt`, `make gate-rt` and
`make gate-rt-routed`, the whole-sweep reciprocal test
(`make test-rt-arith-rcp-sweep`), the coverage runs `make coverage-rt` and
`make coverage-rt-full`, and the proofs `make formal-rt-prove`,
`make formal-rt-bmc`, `make formal-rt-cover` and `make formal-rt-faults`. The commands of the team's own tools are kept in
`tools/` (see `tools/README.rst`).

## Measured Results

### Operand Collector

The results below were measured on this repository with the make target named
in each row. Targets (a) to (c) are the requirements' figures. Slacks are in
picoseconds at the ASAP7 WC (slow) and BC (fast) corners, with a 2,500 ps
clock.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| (a) Subarray activations per instruction, hint plus U with compression against scalarization off, five kernels together | 34.3% fewer (9.80 to 6.45) | at least 25% fewer | `make test-top-kernels` |
| (a) per kernel: vector add, reduction, histogram, prefix scan, transpose | 27.8%, 32.4%, 20.4%, 50.4%, 33.3% fewer | at least 25% fewer | `make test-top-kernels` |
| (b) IPC, hint plus U with compression and overflow forbidden, against scalarization off, five kernels together | 5.6% higher | no more than 5% lower | `make test-top-kernels` |
| (b) per kernel | -2.7%, +2.5%, +2.1%, +13.8%, +7.8% | no more than 5% lower | `make test-top-kernels` |
| (c) Scalar pipelines against softfloatpy, 100,000 operand sets per subnormal mode | 100,000 of 100,000 in IEEE and in flush mode | bit for bit | `make test-spipe` |
| Peak issue rate, stream of the interface specification (Section 11) with sources in registers 1 to 4 and destinations in registers 8 to 31, 1,024-cycle window | 1,024 of 1,024 cycles with a vector and a scalar issue | one of each in every cycle | `make test-top-peak-rate` |
| Scalar slot, scalar part of that stream (sources in registers 1 to 4, destinations in registers 8 to 31) in every warp, overflow forbidden and allowed | 1,024 of 1,024 cycles in each mode | one in every cycle | `make test-top-scalar-rate` |
| Line coverage of the RTL, full-size unit tests and small-size top-level tests | 100.0% (1,535 of 1,535) | at least 90% | `make coverage` |
| Branch coverage, same runs | 99.3% (577 of 581) | at least 90% | `make coverage` |
| Functional cover points | 383 of 407 bins at the small size. The full-size corner-case run hit 439 of 469, and 465 of 469 with the small-size run, before the instruction buffer's credit mend, and was not run again | unreached bins listed with reasons | `make coverage`, `make coverage-top-full` |
| Bank arbiter, small configuration | single grant, read bound 48 and write bound 44, proved by induction | proved | `make formal-arb` |
| Grant contract of the arbiter, small configuration | proved by induction | proved | `make formal-grant` |
| No RAW, WAR or WAW violation, small configuration | proved by induction | proved | `make formal-hazard` |
| Every issued instruction dispatched exactly once, small configuration | proved by induction | proved | `make formal-dispatch` |
| Dispatch within a bound, dispatch ports ready, small configuration | 414 cycles from issue (72 for vector work), proved by induction | proved | `make formal-dispatch` |
| Scalar credit returned by the writeback unit, small configuration | by the 90th cycle without one, proved by induction and reached by a cover | proved | `make formal-credit` |
| A set U bit gives one value in every lane, stored and capture forms, small configuration | proved by induction | proved | `make formal-uniform` |
| All proofs side by side | every proof passes in 15.1 min (with other jobs at a load average near 15) | | `make -j3 formal SBY="sby -j 2"` |
| Mutants | 30 rows, 29 killed by their unit test, 1 proved equivalent | every mutant killed or proved | `make mutants-ci UNITS="frontend collect arb spipe wb"` |
| Synthesis, full size, ASAP7 RVT slow corner | 495,385 cells (256 macros), met with 16 ps by the layout estimate | 400 MHz | `make synth` |
| Layout, 11 unit runs and the small whole block, WC and BC | every net routed, 0 router DRC violations, every port with a minimum and a maximum delay, no negative setup or hold slack in any run. Recovery and removal on the reset input of every unit run met, the worst removal +18.6 (warp scheduler, WC) | routed, no DRC violation, no negative slack | `make pnr-NAME` for each run, then `make pnr-report` with the 12 runs in `PNR_RUNS` |
| Layout of the scalar pipeline, full width | setup +260.4 (WC) and +1052.6 (BC), hold +11.9 and +11.8, 9,440 cells placed, 1,142 um2 | no negative slack | `make pnr-spipe` |
| Layout of the bank arbiter, full size | setup +70.4 and +713.3, hold +33.3 and +6.6, 58,183 cells placed (12,829 of them hold buffers), 5,592 um2. The worst setup path runs from `rreq_valid_i` to `act_o` | no negative slack | `make pnr-arb` |
| Layout of the arbiter and register file with 16 fakeram7_256x32 macros, small size | setup +82.2 and +711.1, hold +39.4 and +25.3, 43,477 cells placed, 9,258 um2 | no negative slack | `make pnr-arb_vrf` |
| Layout of the small whole block with 16 macros | setup +237.5 and +766.2, hold +41.5 and +12.6, 143,990 cells placed (29,279 of them hold buffers), 23,179 um2. The worst setup path is the APB read path from `paddr_i` to `prdata_o`, which carries 7 hold buffers. The worst path between registers has +270.0 | no negative slack | `make pnr-top_small` |
| Layout of the registers, full size | setup +857.0 and +1135.3, hold +31.1 and +7.5 | no negative slack | `make pnr-csr` |
| Layout of the other units (instruction buffer, warp scheduler, scoreboard, collectors, writeback, counters, reset synchronizer) | worst setup +55.4 (warp scheduler, WC, from an input to an output), worst hold +4.4 (writeback, BC). The collectors have 104,822 cells placed, 40,535 of them hold buffers (3,388 of their 11,177 um2), at 78% utilization of their fixed die. The instruction buffer has 57,562, 24,748 of them hold buffers (1,920 of its 6,414 um2), at 81% | no negative slack | `make pnr-ibuf`, `pnr-warp_sched`, `pnr-scoreboard`, `pnr-collect`, `pnr-wb`, `pnr-counters`, `pnr-rst_sync` |
| Equivalence of every routed netlist against its RTL, 12 layout runs | 12 of 12 proved (replace mode, registers free) on the current RTL and constraints, with every layout run made again | every routed netlist proved | `make equiv-run-NAME` for each run |
| Equivalence of netlists synthesized here, 11 units at full size with the macros and the small configuration whole | 12 of 12 proved. The instruction buffer and the small configuration were proved again on the current RTL and constraints. The ten other units hold no module that changed since their proof and were not run again | proved | `make equiv-synth`, `make equiv-full-ibuf`, `make equiv-small-top` |
| Planted fault in a copy of the routed scalar pipeline | found, the check fails (not equivalent) | found | `make equiv-fault` |
| Gate-level random test, full-size synthesized netlist, seed 1 | pass, 7,334 cycles and 3,808 instructions as in RTL | pass | `make gate-sim` |
| Reset from unknown values, full-size synthesized netlist | every control output known after reset (1,426 checks) | every control output known | `make gate-reset` |
| Gate-level random and reset tests, routed small top level | pass, 4,818 cycles as in RTL, 1,426 reset checks known | pass | `make gate-routed` |

The kernel figures come from the counters read over APB at the end of each
trace run. IPC is instructions over the cycles of the whole run, including the
same reset and register setup in every mode. All runs use seed 1. The runs of
each unit and their sizes are listed in `syn/README.rst`.

The binary32 parts of the scalar pipelines were changed after these figures
were first measured. The following were measured again after that change:
targets (a) to (c), the peak issue rate and scalar slot tests, the scalar
pipeline case of `make equiv-synth`, the planted fault, the scalar
pipeline's six mutants, and the operand collector's runs and report of
`make coverage`. The kernel and rate figures did not change. The proofs read
a model of the scalar pipeline with free results in its place, so they were
not run again, and neither was the full-size corner-case coverage run.

Full-size synthesis, every layout run of the operand collector with its routed
equivalence, the instruction buffer and small configuration cases of
`make equiv-synth` and the gate-level runs were measured again on the current
RTL and constraints. The other ten cases of `make equiv-synth` hold no changed
module and were not run again. After the instruction buffer's credit mend the
unit and top-level tests, the frontend unit's eight mutants (all killed),
`make coverage` and every proof of the operand collector (each alone, so the
side-by-side time above is older) were run again and pass.

### SIMT Reconvergence Unit

The results below were measured on this repository with the make target named
in each row. Slacks are in picoseconds at the ASAP7 WC and BC corners, with a
2,500 ps clock. All simulation runs use seed 1.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Throughput and latency, stream of one request per cycle, response port always ready | 2,236 consecutive cycles with a take, 2,279 of 2,279 responses exactly 6 cycles after their request | one per cycle for at least 1,000 cycles, latency 6 | `make test-simt-stream` |
| Directed and random top-level tests against the reference model, full and small size | 22 of 22 pass (11 tests at full size, 10 at the small size, and the random test with the macro models) | pass | `make test-simt` |
| Program tests with path checks, both policies, full and small size | 72 of 72 runs pass | pass | `make test-simt-programs` |
| Planted path faults, programs run without the model | 7 faults, each caught, and each of the 11 check forms fails on at least one | each form fails on at least one fault | `make test-simt-path-faults` |
| Mutants of the SIMT unit | 30 rows, 29 killed by their test, 1 proved equivalent | every mutant killed or proved | `make mutants-ci UNITS="simt_intake simt_state simt_update simt_select simt_csr"` |
| Line coverage of the SIMT unit's RTL, its tests at full and small size and with the macros | 99.8% (566 of 567) | at least 90% | `make coverage` |
| Branch coverage, same runs | 99.4% (170 of 171) | at least 90% | `make coverage` |
| Functional cover points | 111 of 123 bins, the other 12 unreachable (`doc/verification.rst`, Section 10) | unreached bins listed with reasons | `make coverage` |
| Every accepted request gets one response in order, a discarded one none, proof configuration | proved by k-induction (depth 2) | proved | `make formal-simt-order` |
| Group, barrier release, forward progress (N x L passes) and fault rules, and agreement of every response and written row with a reference pass, proof configuration | proved by k-induction (depth 7). Covers reach a WARPSYNC release, a divergence, a convergence release, an early release by rotation, a full queue and a fault within 26 steps | proved | `make formal-simt-threads` |
| Planted faults of the SIMT proofs | 16 of 16 caught | every fault caught | `make formal-simt-faults` |
| Synthesis, full size, ASAP7 RVT slow corner | 62,722 cells (60 fakeregfile_32x46 macros), 14,230 um2, met with 34 ps by the layout estimate. Before repair the worst path (group select, stage 4) has +76.8 ps | 400 MHz, no path missing 2,500 ps before repair | `make synth-simt` |
| Layout of the small whole unit with 7 macros | setup +524.6 (WC) and +923.3 (BC), hold +35.5 and +10.3, 18,585 cells placed, 3,138 um2. The worst setup path is the APB read path from `paddr_i` to `prdata_o`, which carries 5 hold buffers. The worst path between registers has +894.3 | routed, no DRC violation, no negative slack | `make pnr-simt_small` |
| Layout of the event update, full size | setup +1217.5 and +1494.1, hold +13.2 and +12.8, 53,117 cells placed (23,026 of them hold buffers), 5,634 um2 | no negative slack | `make pnr-simt_update` |
| Layout of the minimum-PC tree, full size | setup +511.3 and +1191.1, hold +55.4 and +16.0, 7,494 cells placed, 791 um2 | no negative slack | `make pnr-simt_min_tree` |
| Layout of group select, full size | setup +439.3 and +1115.6, hold +16.8 and +6.5, 61,065 cells placed (23,426 of them hold buffers), 6,608 um2 | no negative slack | `make pnr-simt_select` |
| Layout of the intake, registers and response queue, full size | worst setup +700.7 (registers, WC), worst hold +10.2 (response queue, BC). The intake, at 30% utilization on a 45.1 by 45.1 um die, has setup +847.3 and +1103.3, hold +16.8 and +13.1, 12,693 cells placed (6,194 of them hold buffers) | no negative slack | `make pnr-simt_intake`, `pnr-simt_csr`, `pnr-simt_resp` |
| Every SIMT layout run | every net routed, 0 router DRC violations, every port with a minimum and a maximum delay | | `make pnr-simt` |
| Equivalence of the 7 routed netlists and the full-size synthesized netlist against the RTL | 8 of 8 proved on the current RTL and constraints, with every layout run made again | every netlist proved | `make equiv-simt` |
| Gate-level random test, full-size synthesized netlist | pass, 24,212 cycles and 14,091 responses as in RTL | pass | `make gate-simt` |
| Reset from unknown values, full-size synthesized netlist | every control output known after reset (836 checks) | every control output known | `make gate-simt` |
| Gate-level random test, routed small unit | pass, 18,062 cycles as in RTL | pass | `make gate-simt-routed` |

The SIMD efficiency is the number of active threads summed over the group
responses, divided by the number of group responses, from the unit's own
counters over every warp that runs the program. The figures of `make
test-simt-efficiency` are listed in the following table. Spin-lock programs
count spinning threads as active.

| Program | Policy | Limit | Groups | Active threads | SIMD efficiency | Rotations | Early releases |
|---|---|---|---|---|---|---|---|
| nested_if | minimum PC | 255 | 84 | 1,151 | 13.70 | 0 | 0 |
| nested_if | round robin | 255 | 84 | 1,151 | 13.70 | 0 | 0 |
| loop_break | minimum PC | 255 | 320 | 3,587 | 11.21 | 0 | 0 |
| loop_break | round robin | 255 | 344 | 3,587 | 10.43 | 0 | 0 |
| exit_region | minimum PC | 255 | 44 | 689 | 15.66 | 0 | 0 |
| exit_region | round robin | 255 | 44 | 689 | 15.66 | 0 | 0 |
| spin_lock | minimum PC | 4 | 8,944 | 179,072 | 20.02 | 2,232 | 124 |
| spin_lock | round robin | 4 | 512 | 4,480 | 8.75 | 124 | 124 |
| warpsync_reduce | minimum PC | 255 | 68 | 1,536 | 22.59 | 0 | 0 |
| warpsync_reduce | round robin | 255 | 68 | 1,536 | 22.59 | 0 | 0 |
| warpsync_disjoint | minimum PC | 255 | 40 | 416 | 10.40 | 0 | 0 |
| warpsync_disjoint | round robin | 255 | 40 | 416 | 10.40 | 0 | 0 |
| brx_call | minimum PC | 255 | 104 | 1,200 | 11.54 | 0 | 0 |
| brx_call | round robin | 255 | 102 | 1,200 | 11.76 | 0 | 0 |
| diverge32 | minimum PC | 255 | 888 | 2,880 | 3.24 | 0 | 0 |
| diverge32 | round robin | 255 | 1,235 | 2,880 | 2.33 | 4 | 4 |
| yield_loop | minimum PC | 255 | 86 | 1,620 | 18.84 | 32 | 2 |
| yield_loop | round robin | 255 | 92 | 1,620 | 17.61 | 32 | 8 |
| misnested | minimum PC | 255 | 20 | 512 | 25.60 | 0 | 0 |
| misnested | round robin | 255 | 20 | 512 | 25.60 | 0 | 0 |

### Coalescing Load-Store Unit

The results below were measured on this repository with the make target named
in each row. Slacks are in picoseconds at the ASAP7 WC and BC corners, with a
2,500 ps clock. All simulation runs use seed 1 unless a row names others.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Shared path rate, 1,000-cycle windows, port always ready | 1,000 loads taken and 1,000 written back, 1,000 word stores, 500 byte stores | one pass per cycle for loads and word stores, one per two cycles for sub-word stores | `make test-lsu-stream` |
| Global path rate, fully coalesced word accesses, memory answering in 24 cycles and always ready | 1,000 AR, 1,000 AW and 1,000 W per 1,000 cycles | one AR or AW per cycle | `make test-lsu-stream` |
| Latencies in an otherwise idle unit | one-pass shared load 7 (6 + D for D passes), first AR or AW 5, last R beat to writeback 4, fence with nothing incomplete 3 | at most 8, at most 6, at most 4 | `make test-lsu-latency` |
| Directed and random top-level tests against the reference model, with the proofs' checkers and the completion-bound checker bound | 43 of 43 pass (19 at full size, 18 at the small size, random on seeds 1 to 3 at each size) | pass | `make test-lsu` |
| Gather slot fairness, memory answering in 10 cycles, writeback port ready one cycle in 30 | every load written back within the global-load bound (slowest 148 cycles against 5,191 at full size and 1,807 at the small size), 173 and 60 slots passed over twice by lower slots | every load within the bound | `make test-lsu-slot-fairness`, `make test-lsu-small-slot-fairness` |
| The fairness test against a copy with the lowest-first gather offer, a deliberate test bug | fails at both sizes (one load starves in the first phase and two in the second) | fails | `make test-lsu-slot-fairness-fault` |
| Unit tests of the shared memory and the registers | 6 of 6 pass | pass | `make test-lsu-units` |
| Shared passes per instruction | conflict-free 1.00, broadcast 1.00, stride of 2 words 2.00, stride of a row 32.00, random 2.80 | | `make test-lsu-efficiency` |
| Sectors per global load | coalesced 1, 2 and 4 for 8, 16 and 32 bits, strided 32, scattered about 14.3 | | `make test-lsu-efficiency` |
| Stall cycles | full table 180 (strided) and 80 (scattered), no free slot 68 (coalesced bytes), hazard 1,897 (one-sector ping-pong) | | `make test-lsu-efficiency` |
| Protocol models of the global ordering and fence rules | no error found. Message model 5,774,348 states in 132 s, pipeline model 10,777,596 states in 96 s, 4 min 8 s in all | each within 5 minutes, no error | `make model` |
| Planted faults of the protocol models | 9 of 9 give a counterexample (a read past an outstanding write, a store counted down on its last-issued sector's B, the check and the allocation in different stages, a fence that counts later requests, and five more) | every fault gives a counterexample | `make model-faults` |
| Mutants of the load-store unit | 30 rows, 30 killed by the top-level mutant test | every mutant killed or proved | `make mutants-ci UNITS="lsu_intake lsu_smem lsu_coalesce lsu_track lsu_axi lsu_gather lsu_wb lsu_csr"` |
| Line coverage of the unit's RTL, small-size tests | 98.4% (864 of 878) | at least 90% | `make coverage-lsu` |
| Branch coverage, same runs | 93.2% (234 of 251) | at least 90% | `make coverage-lsu` |
| Functional cover points | 95 of 95 bins | unreached bins listed with reasons | `make coverage-lsu` |
| One writeback per load and fence, none for a store, no ID reused while outstanding, every response frees its own entry, proof configuration | proved by k-induction (depth 3), covers reach a conflict replay, a hazard stall, a full table, a fence completion and an error response | proved | `make formal-lsu-order` |
| No read past an outstanding write to its sector, no write past any access to it, a fence only after its warp's earlier accesses | proved by k-induction (depth 3) in 508 s of processor time (known issues) | proved | `make formal-lsu-hazard` |
| One access per bank per cycle, and exactly max(1, conflict degree) passes | proved by k-induction (depth 3) | proved | `make formal-lsu-smem` |
| Completion bound of loads and fences (datasheet Section 9.1) and the round-robin turns it rests on, proof configuration with response wait 3, AXI ready wait 1 and writeback wait 1 | bounded at depth 12, because the induction step fails after a second attempt (known issues). Covers reach a fence completion, a conflict replay, a hazard stall, an error response and a full table by step 10 | proved | `make formal-lsu-progress` |
| Planted faults of the proofs | 25 of 25 caught | every fault caught | `make formal-lsu-faults` |
| Synthesis, full size, ASAP7 RVT slow corner | 305,871 cells (32 fakeram7_256x32 macros), 54,511 um2, met with 7 ps by the layout estimate (known issues). Before repair every path meets, the worst (intake stage into the coalescer's instruction queue) with 58.9 ps, the worst into the gather slots with 225.3 ps and into the AXI queues with 305.3 ps | 400 MHz, no path missing 2,500 ps before repair | `make synth-lsu` |
| Layout of the shared memory with its 32 bank macros, full size | setup +634.6 (WC) and +1008.2 (BC), hold +27.6 and +11.8, 171,504 cells placed, 31,226 um2 | no negative slack | `make pnr-lsu_smem` |
| Layout of the coalescer, full size | setup +450.9 and +1035.0, hold +12.1 and +9.8, 91,954 cells placed | no negative slack | `make pnr-lsu_coalesce` |
| Layout of the gather slots, full size | setup +710.1 and +1212.8, hold +3.7 and +13.1, 92,634 cells placed | no negative slack | `make pnr-lsu_gather` |
| Layout of the whole block at the small size with its 8 bank macros | setup +313.9 (WC) and +805.8 (BC), hold +39.3 and +9.0, 69,037 cells placed, 11,970 um2 on a 180 by 180 um die. The worst setup path is the APB read path from `paddr_i` to `prdata_o`, which carries 8 hold buffers. The worst path between registers has +477.3 | routed, no DRC violation, no negative slack | `make pnr-lsu_small` |
| Layout of the intake, outstanding table, AXI master, writeback and registers, full size, and of the small shared memory with 8 macros | worst setup +57.9 (intake, WC), worst hold +3.7 (gather slots, WC) over all LSU runs | no negative slack | `make pnr-lsu` |
| Every LSU layout run, 10 runs | every net routed, 0 router DRC violations, every port with a minimum and a maximum delay | | `make pnr-lsu` |
| Equivalence of the 10 routed netlists against the RTL | 10 of 10 proved on the current RTL and constraints, with every layout run made again | every netlist proved | `make equiv-lsu` |
| Gate-level random test, small synthesized netlist | pass, 29,956 cycles and 1,979 writebacks | pass | `make gate-lsu` |
| Reset from unknown values, small synthesized netlist | every control output known after reset (1,456 checks) | every control output known | `make gate-lsu` |
| Gate-level random and reset tests, routed small block | pass, 29,956 cycles and 1,979 writebacks as in RTL, 1,456 reset checks | pass | `make gate-lsu-routed` |

### Shadow-Ray Traversal Unit

The results below were measured on this repository with the make target named
in each row. All simulation runs use seed 1 unless a row names others.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Top-level tests against the reference model's expected responses and counters, with random memory latency, interleaving, AR and response backpressure | 61 of 61 pass (every model case at both sizes, errors with beats of unknown IDs, RR-01 and RR-03 cases, a hit in the middle of the longest leaf, reset under traffic, a request in the first cycle after reset, every slot full with the response port stalled, refused APB accesses at both sizes and with the macro models, random on seeds 1 to 3 at both sizes, a random start state) | pass | `make test-rt` |
| R channel use, memory answering 64 cycles after AR and always ready, backlog of rays, 12,000 triangles | beats in 10,000 of 10,000 cycles (100%) | at least 90% | `make test-rt-stream` |
| Rays taken while a slot is free | one every 3 cycles at most, at both sizes | one every 4 cycles | `make test-rt-setup-rate` |
| Latencies in an otherwise idle unit | first AR 13 cycles after the take, response 16 cycles after the last beat of a node that ends the ray and 30 cycles after the beat that completes a hitting triangle, at both sizes | at most 16, 20 and 32 | `make test-rt-latency-ar`, `make test-rt-latency-node`, `make test-rt-latency-tri` |
| Reciprocal against exact rationals, random and special values | 100,000 of 100,000 bit for bit | bit for bit | `make test-rt-arith-rcp` |
| Reciprocal of every significand of [1, 2) | 8,388,608 of 8,388,608 bit for bit | bit for bit | `make test-rt-arith-rcp-sweep` |
| Box test against the datasheet's sequence on exact rationals, random and special values | 100,000 of 100,000 outcomes, 39,211 touched boxes, none rejected | bit for bit | `make test-rt-arith-box` |
| Box test on rays that touch a face, an edge or a corner, with subnormal, tiny and largest-finite values | 100,000 of 100,000 outcomes, 94,981 touched boxes, none rejected, every one of 14 kind counters non-zero | no touched box rejected | `make test-rt-arith-box-touch` |
| Triangle test against the datasheet's sequence, random and special values, interleaved slots | 100,000 of 100,000 outcomes at each size | bit for bit | `make test-rt-arith-tri`, `make test-rt-arith-tri-small` |
| Watertightness on 6 closed meshes, rays from inside through vertices, along edges and at random | 5,997 of 5,997 rays occluded | every ray occluded | `make test-rt-arith-tri-watertight` |
| Pipeline rates and latencies | a beat every cycle, 20,000 of 20,000 results at 11 cycles (box) and at 27 cycles (triangle, both sizes) | one beat per cycle, fixed latency | `make test-rt-arith-box-rate`, `make test-rt-arith-tri-rate`, `make test-rt-arith-tri-rate-small` |
| Mutants of the traversal unit | 30 rows: 28 killed, M108 and M112 waived (known issues) | every mutant killed or proved | `make mutants-ci UNITS="rt_intake rt_fetch rt_trav rt_resp rt_csr rt_box rt_tri rt_fp rt_rcp"` |
| Synthesis, full size, ASAP7 RVT slow corner | 213,347 cells with 29 macros, met with 15 ps by the layout estimate, so the whole block is laid out at the small size (rt_small) and unit by unit at full size | 400 MHz | `make synth-rt` |
| Layout of the whole block at the small size with its macros | 193,031 cells placed (7,478 of them hold buffers), setup +223.9 (WC) and +763.1 (BC), hold +41.5 and +9.1 | routed, no DRC violation, no negative slack | `make pnr-rt_small` |
| Layout of the box pipeline, full size | 41,420 cells placed, setup +205.8 and +1032.3, hold +33.8 and +12.2 | no negative slack | `make pnr-rt_box` |
| Layout of the triangle pipeline, full size | 112,004 cells placed, setup +250.1 and +1010.2, hold +33.7 and +10.4 | no negative slack | `make pnr-rt_tri` |
| Layout of traversal with its stack RAM macros, full size | 42,789 cells placed, setup +634.2 and +976.6, hold +28.2 and +7.9. The worst setup path runs from `tri_result_i` to `event_tri_hit_o` through 5 hold buffers | no negative slack | `make pnr-rt_trav` |
| Layout of the intake, fetch, response and register units, full size | worst setup +404.3 (intake, WC), worst hold +8.5 (response, BC). The fetch unit has 12,890 cells placed, 2,495 of them hold buffers (19%, about 190 of its 1,603 um2) | no negative slack | `make pnr-rt` |
| Every traversal layout run, 8 runs | every net routed, 0 router DRC violations, every port with a minimum and a maximum delay. Recovery and removal on the reset input of every unit run met, the worst removal +36.2 (rt_trav, BC) | | `make pnr-rt` |
| Equivalence of the 8 routed netlists against the RTL | 8 of 8 proved on the current RTL and constraints, with every layout run made again | every netlist proved | `make equiv-rt` |
| Gate-level test of the small synthesized netlist, closed mesh case | pass, 160 rays in 15,109 cycles | pass | `make gate-rt` |
| Reset from unknown values, small synthesized and routed netlists | every control output known after reset (1,858 checks) | every control output known | `make gate-rt`, `make gate-rt-routed` |
| One response per taken ray and none after its end, one burst per slot with its slot as ID and no reuse before the slot is quiet, every beat used once and in order with unknown IDs changing nothing, depth-first fetch order with records popped last in first out and the stack error, proof configuration with free test outcomes | proved by k-induction (depth 4) in 143 to 317 s, and bounded from reset at depth 20 | proved | `make formal-rt-prove`, `make formal-rt-bmc` |
| Covers of the traversal proofs | an unknown-ID beat, every slot busy, an error beat, a push and a step-limit end reached within 36 steps. A hit in mid-leaf, a pop and a stack error not reached (known issues) | each case reached | `make formal-rt-cover` |
| Planted faults of the traversal proofs | 12 of 12 caught | every fault caught | `make formal-rt-faults` |
| Line coverage of the unit's RTL, small-size tests | 98.7% (1,617 of 1,638) | at least 90% | `make coverage-rt` |
| Branch coverage, same runs | 98.7% (811 of 822) | at least 90% | `make coverage-rt` |
| Functional cover points, same runs | 149 of 172 bins, 22 listed unreachable, one reachable bin not hit (known issues) | every bin hit or unreachable | `make coverage-rt` |

## Known Issues

### Operand Collector

- Target (a) is met over the five kernels together, but the 256-bin histogram
  alone reaches 20.4%, because few of its instructions have uniform sources.
  The kernels are written as a compiler would emit them, and the target was
  not changed.
- The full design is never laid out whole. Paths between units at full size
  are timed only by the synthesis estimate, which meets the clock by 16 ps.
  Before repair, its report shows -495.4 ps from the arbiter to a macro enable
  pin, -393.6 ps from stage 3 of a scalar pipeline's binary32 unit to its
  result register, -303.9 ps from the scoreboard to the collectors, -83.5 ps
  in the scoreboard and -61.0 ps from the arbiter to the counters.
- The layout of the scalar pipeline meets the clock with 260.4 ps at WC,
  against 314.4 ps before the binary32 parts were changed. Its worst path
  runs from stage 2 to stage 3 of the binary32 unit.
- The scoreboard, collectors, writeback and register file crossbar are laid
  out at the small size only, so the full-size scoreboard is never placed.
- Unit layout runs time their ports against fixed budgets (500 ps maximum,
  50 ps minimum at the inputs and -30 ps at the outputs, so that every output
  holds until 50 ps after the edge) on a virtual clock that follows the clock
  tree. Hold between units at full size is checked only against these
  budgets, each unit against its own side, never by one run across the
  boundary. The port clock takes its early latency from the fast corner and
  its late latency from the slow corner, so every port hold check carries the
  difference of the tree's delay between the corners, and the hold repair
  pads most port bits of the wide units with buffers that the same corner on
  both sides would not need. The hold uncertainty is 20 ps, against 100 ps for
  setup, because the hold repair ran out of buffers at 100 ps.
- The dies of the pin-bound layout runs are sized by their pin count, so the
  arbiter's placement is sparse (29% use). The hold buffers of the port paths
  fill other dies. The collectors' fixed die is at 78% use, and the
  instruction buffer's die, which the flow sizes for 50% use by the
  synthesized cells, is at 81%. Both are routed without a DRC violation but
  leave little room for more buffers.
- The DRC count is the router's own. No sign-off DRC or LVS was run on the
  layouts.
- The two top-level netlists (the small configuration and the routed small top
  level) are proved equivalent with the checker's control rule off, because
  with it on the checker gives no answer on the reset synchronizer's last
  flop. Glitches on clocks and clears are not checked there. Every unit proof
  keeps the rule. At full size the design is proved unit by unit, and the
  flat netlist is not proved whole.
- The reference writer reports unknown values in both top-level references
  (an index and a constant in `ttc_top`), and the checker leaves them free.
  The reference of the small configuration on the RTL before the binary32
  change reported the same two. The references of the routed collectors,
  warp scheduler and writeback runs hold an unknown constant and that of the
  counters an unknown index, which the checker leaves free in the same way.
  They were not traced to a source line.
- The routed equivalence proofs need stage hints from a repeat of each run's
  synthesis. Without them the routed scalar pipeline gave no answer within
  900 s.
- Gate-level runs have zero delay, typical-corner cell models and no SDF, and
  run one test with one seed. The reset check drives unknown inputs only in
  the first four reset cycles and checks control outputs only.
- All proofs run at the small configuration (2 warps, 8 registers, 8 lanes in
  4 quads, 2 banks), as the requirements state. The dispatch bound assumes
  every dispatch port always ready and has no simulation twin. One planted
  fault of the credit proof (a late take) is caught by a harness invariant,
  not by the delay property, which would need a bounded run of about 100
  steps.
- The planted faults of the uniform proof and the release faults of the
  dispatch proof fail only the induction step, from an arbitrary state, and
  not a run from reset.
- The U proof covers the U tag and quad 0. The values that an expansion
  merges into quads 1 to 3 are checked in simulation only.
- Some invariants of the ordering proof hold inside the collectors and the
  writeback queues and lanes, but are stated in its links module
  (`formal/common/ttc_hazard_links.sv`), which reaches their internal signal
  names. At the full size, simulation checks the ordering invariants of 32
  registers per cycle in turn, so each register is checked every 64 cycles.
- Only one solver closes the induction steps of the ordering and U proofs in
  the stated time, and both proofs take 10 to 14 minutes on a loaded machine.
- Each corner case of the requirements has its own top-level test
  (`make test-top-expand-reader`, `test-top-scalar-busy`,
  `test-top-barrier-scalar`, `test-top-lane-write`, `test-top-reset-traffic`),
  but some case counters stand in for events that the ports do not show. The
  one-lane read test counts reads made while a write to the same subarray
  waited at the head of a full writeback queue. The reset test shows every
  vector collector in use at the reset, but not the scalar collectors, and its
  cover point shows no reset within three cycles of an expansion's quad-0
  read. The expansion test counts readers and expanding writers held apart by
  the hazard rules.
- The corner-case and peak-rate tests run at the full configuration only.
- The peak issue rate is measured on a stream whose vector instructions leave
  quad 0 idle. With full-mask vector instructions quad 0 would need four
  accesses in every cycle, and the same stream issues on both slots in 654 of
  1,024 cycles (`make test-top-peak-rate` with `+full_vector`, outside CI).
- Mutant M08 (a scoreboard lookup compare) is killed by its unit test but by
  no top-level test that was run against it.
- The top-level error test puts the error event one cycle after the
  ERR_STATUS clear. The same-cycle clear race is checked by `test-csr` only.
- Line coverage counts procedural code only, because Verilator places no line
  point on continuous assignments or package functions. The coverage figure
  comes from the full-size unit tests and the small-size top-level tests. The
  kernel traces are not run in Verilator.
- Two of the four missed branches are the arms of `ttc_fp_lza` that its
  `Complemented` parameter selects. The operand collector never sets it, so
  these arms cannot be reached there.
- The mutant table was committed a few minutes after its first run, not before
  it. Its rows were not changed after the run.
- `ttc_age_matrix` (warp launch order) and `ttc_collect_age` (collector
  allocation order) are two age matrices with different interfaces, and
  `ttc_vcu` and `ttc_scu` repeat their read-request logic.
- The instruction buffer's assertions on returned credits (`a_credit_after_pop`,
  `a_owed_bound`) run in simulation only. The proofs' fetch side pays for every
  slot and presents slots of the previous program, so they reach the owed
  credits, but no proof states a property of them.
- At the ports a credit carries no identity, so the top-level test checks the
  cycle of every credit pulse after a stale slot but cannot tell the issue's
  credit from an owed one. The frontend unit test checks their order.
- The latencies of the interface specification, Section 11, are stated as
  exact in an otherwise idle block, but no test checks every row as an exact
  figure.

### Shared Register Parts

- The register blocks of the three units share the APB decode, the counter
  bank and the error status, interrupt and counter control registers
  (`ttc_csr_status`). Each new register block was proved equal to its
  previous version by eqy in a build folder, and that proof is not part of
  the repository's targets. The RAM wrapper with its width parameter was
  proved equal to the previous one in this way only for the load-store bank
  at the proof size. The synthesis, layout, equivalence and gate-level
  figures above were measured again on the current RTL for every run whose
  netlist holds a changed module. Runs that hold none were not run again.
- The two mutants proved equivalent (M19 and M36) were first proved with
  eqy's SAT strategy, which on this machine passes a flop with an inverted
  input. They are now proved with its SBY strategy, which fails on that
  planted example.

### SIMT Reconvergence Unit

- The full unit (62,722 cells) is past the 40,000 cells of one layout run, so
  it is laid out whole at the small size and unit by unit at full size. The
  full-size state RAMs (60 `fakeregfile_32x46` macros) are never placed. A run
  of them failed twice, once on routing congestion at 40% use and once with
  750 router DRC violations on a 220 by 220 um die, and was taken out of the
  layout runs. Paths between units at full size are timed only by the
  synthesis estimate.
- The small whole unit and the full-size synthesized netlist are proved
  equivalent with the checker's control rule off, for the same reason as the
  operand collector's top level.
- Hold at BC in the layout of group select is only +6.5 ps, at an output.
- The port clock's latency is taken from the fast corner for the early edge
  and the slow corner for the late one, so the port hold checks are
  pessimistic by about the tree's spread between corners. The repair pads
  for it with 23,026 hold buffers in the event update and 23,426 in group
  select, close to 40% of their placed cells and about 1,800 and 1,900 um2,
  and the intake is laid out at 30% utilization to fit its 6,194.
- The layout report's check that every port has a minimum and a maximum delay
  was added with the SIMT runs. Of the operand collector's runs, only
  `rst_sync`, `arb_vrf`, `top_small` and `csr` were run again under it.
- The carry into a counter's high half is reached by no test, because it
  needs 2^32 events, so it is the one line and branch that coverage misses.
  High halves are read in the tests only while they are zero.
- A BREAK that removes the last missing member of a barrier is reached only in
  the random tests (three times), not by a program.
- The program tests launch full masks only. Partial launch masks run in the
  random tests.
- `exit_region` and `misnested` run at limit 255 only, because at limit 1 every
  pass rotates and releases the BSYNC early, so neither the EXIT release nor
  the deadlock can happen. `spin_lock` does not run at limit 255, where it
  needs up to N x N x L events.
- The path checks cannot tell an early release from a faulty release while a
  rotation is due in every pass (limit 1, or after YIELD). The end form is
  caught only by one fault, as a run that never ends, and the exclusion form
  only by one fault. The path faults run on seed 1 only.
- Every simulation test runs on seed 1. Counters are compared with the model
  while the unit is idle, `irq_o` is not checked in the two cycles after a
  write of IRQ_ENABLE or ERR_STATUS, and the CTRL limit bits above the limit
  width are not simulated, because only the proof configuration has them.
- Gate-level runs have zero delay, typical-corner cell models and no SDF, and
  run one test with one seed. The reset check drives unknown inputs only in
  the first four reset cycles and checks control outputs only.
- The SIMD efficiency of `spin_lock` counts spinning threads as active.
- The mis-nested program ends in a fault only at limits where a rotation is
  not due in every pass. At limit 1 every pass rotates and releases its
  barriers early, as the datasheet states, so it runs past them instead.
- The proofs run at the proof configuration only (2 warps, 4 threads, 2
  barriers, a 2-bit limit). With 4 threads the minimum-PC tournament has one
  group, so its second level is checked in full-size simulation only. The
  register block and the macro body of the RAM wrapper are not proved, and the
  proofs reset only at the start.
- The progress bound is proved for a constant limit. A limit change starts the
  warp's counts again. The bound itself never failed on a planted fault,
  because the reference agreement fails first, and three of the planted faults
  fail only the induction step, not a run from reset.
- The proofs' checkers compare a warp's state RAM rows with their reference
  one warp per cycle in turn in simulation. The properties themselves are
  checked at every pass.
- The register test's check that a counter's high half is latched on reads
  sets that half through the RTL hierarchy, so it cannot run on a netlist.
  The gate-level runs use the random test, which does not reach it.

### Coalescing Load-Store Unit

- The completion bound of datasheet Section 9.1 is derived by reasoning and
  is not proved. Its proof fails the induction step after a second attempt,
  because nothing ties a fence's age to the accesses it waits for and ages are
  not capped by the work ahead of them. It runs bounded at depth 12, within
  which no age can reach the bound (85, 253 and 281 cycles at the proof
  configuration), so the bounded run checks only the round-robin turns and the
  short steps that the bound rests on. The proof configuration has 2 warps
  and 2 gather slots, so a round robin that starves only with three or more
  competitors cannot be shown there. The lowest-first gather offer passes the
  bounded run and is caught in simulation.
- In simulation the bound checker uses the largest waits seen at the ports so
  far, not waits stated by each test, so a long wait late in a test also
  raises the bound of loads taken earlier. Only the fairness test checks
  the global-load bound against waits that it states. The bound is loose
  (5,191 cycles against a slowest load of 148 in that test), so it catches
  starvation but not moderate unfairness, and the fence bound is checked by
  the checker only.
- In the last CI run, on the RTL before the coalescer's count events were
  registered, the formal-lsu-hazard proof took 5.1 minutes, over the 5
  minutes aimed at for each proof, and the bounded run of formal-lsu-progress
  3.8 minutes.
- `make synth-lsu` meets the clock before repair, but its layout estimate
  meets it by 7 ps only, on the path from stage M of the coalescer through
  the hazard check and the allocation into a gather slot's read count, which
  meets before repair and loses its margin to the fan-out of the allocation.
  Paths between units at full size are timed only by this estimate, which
  moves with the rest of the netlist (12 ps and 8.3 ps on earlier RTL).
- On the current RTL `make formal-lsu-hazard` took 508 s of processor time
  (25 minutes of wall time at a load average near 20), against 353 s of wall
  time before the count events were registered, so it is likely to stay over
  the 5 minutes. Its CI time on the current RTL was not measured.
- The small whole block (52,396 cells) is past the 40,000 cells of one layout
  run and is laid out at that reduced size (lsu_small), as the rule allows.
  Its routed netlist is proved with the checker's control rule off, as
  top_small is, because with the rule on the checker gives no answer on the
  reset synchronizer, so glitches on its clock and clears are not checked.
  Its worst setup path at WC (+313.9 ps) is the APB read path, whose hold
  buffers take about 290 ps of it, and its worst path between registers has
  +477.3 ps.
- The smallest layout margins of the load-store unit are +57.9 ps of setup in
  lsu_intake, on an output path through 4 hold buffers, and +3.7 ps of hold
  in lsu_gather, both at WC.
- The RTL of every global-path unit was started after both protocol models had
  run but before the pipeline model had been cut down to finish within five
  minutes.
- Coverage runs at the small size only. The full-size coverage run (`make
  coverage-lsu-full`) takes over 4 minutes and adds nothing, so it is outside
  CI. Lines of `case` items that hold only a `return` are never counted by
  Verilator and stay among the misses, as does the carry into a counter's
  high half.
- The shared-memory and register unit testbenches were written by the
  engineers who designed those units, from the rules, not from their RTL.
  The top-level tests and their model were written from the datasheet only.
- The testbench cannot see at the ports when a shared store's pass is
  performed, when a gather slot is freed, or the epoch counts. The fairness
  test infers which load holds which gather slot from the datasheet's rules,
  and its count of slots passed over comes from the cover module inside the
  unit. In the other tests it accepts for ERR_STATUS.WARP the warp of any
  error since the last clear. Stray R and B
  responses are sent only while no global request is in the unit, as the
  datasheet allows. Rows 21 to 23 of the datasheet's table of requests that
  meet (an error or a clear in the same cycle) are not tested.
- The round-robin order of the fence completions is not tested, and protocol
  model case 6's bank-entry cycle and case 8's request-ready cycle are not
  checked cycle by cycle, because the ports do not show them.
- The port figure of the gather slots (at most NumSlots + 1 other global loads
  written back between a load's last R beat and its own writeback, datasheet
  Section 6.4) is derived from the RTL and the datasheet's rules. No test or
  proof measures it at the port. The progress proof checks the internal
  figure of NumSlots - 1 other offers.

### Shadow-Ray Traversal Unit

- The block is not released. The response bound (every ray responds within
  a stated number of cycles when memory and the response port answer within
  stated waits) is neither stated in the datasheet nor proved, and "at least
  one response per ray" rests on it. The proofs and the coverage of the block
  do not run in CI. The proofs' covers do not reach a hit in mid-leaf, a pop
  or a stack error within 36 steps, and a deeper cover run was stopped at
  step 42. The proofs fix the step limit for a run, reset only at the start,
  and rule out an R beat in the cycle of its own AR handshake. Two of the 12
  planted faults fail only an invariant in the induction step.
- The equivalence references of rt_trav, rt_intake and rt_small hold
  unknown values, which the checker treats as any value. Most are selects in
  front of registers that hold in that cycle. One is the setup's read of the
  direction at axis code 3, which the axis choice never gives. rt_small and
  rt_intake hold the reciprocal's 7,424-bit constant table, so the flow's
  memory limit is raised to 8,192 bits for those two runs only.
- The small whole block is 169,603 cells in `make synth-rt-small`, because
  the box and triangle pipelines keep their full arithmetic at every size.
- `make coverage-rt` stops at its run of test-rt-resp-backpressure-errors,
  whose arguments the coverage runs do not give, so the run looks for a case
  folder that does not exist. The coverage figures above were measured
  before that test and test-rt-apb-refused were added. When it last reached
  its report, it failed on one reachable bin: no test sends a beat of an
  unknown ID with an error response. No test makes an accepted write of
  CNT_CTRL, so the counter enable and clear are neither checked nor covered
  by the traversal tests.
- Refused APB accesses are tested only while the unit is idle
  (test-rt-apb-refused). Only the refused STEP_LIMIT write is also made
  while rays are in flight. test-rt-macros-apb-refused runs
  without the proofs' checkers, because one of their invariants reads the
  stack RAM's array by a name that the macro build does not have.
- Mutant M108 (the AR queue's pointer step keeps a sum equal to the depth)
  is equivalent at every size, because the depth is the number of slots, a
  power of two. Its equivalence check found no answer within 15 minutes at
  the full size, so it is waived with that reason. Mutant M112 changes the
  check of reference bits above the address width, which only the proof
  configuration has, so no simulation test can reach it, and it is waived.
- The hit response has 2 cycles of margin against its limit of 32, and the
  triangle pipeline's worst path before repair arrives at 2,499.8 ps in its
  own synthesis, with the clock met after repair by 43 ps. These unit
  syntheses of the box and triangle pipelines and of the reciprocal were run
  by hand at full size, not by a make target. In a hand synthesis of the
  intake alone, the first stages of the reciprocal and of the multiplier
  behind the setup's registers miss the clock by up to 54 ps before repair,
  and the clock is met after repair with 17 ps to spare.
- The rounding mode type is declared in both the operand collector's package
  and the binary32 package, and the scalar pipeline converts between them,
  because several file lists of the operand collector read its package
  without the binary32 package.
- The top-level tests' expected values come from a model and a BVH builder
  written from the datasheet by an engineer who read no RTL body, and the
  arithmetic unit tests from an exact model written the same way. Both read
  the same contract as the designers, so a misreading shared by all of them
  would not show. The latency targets are measured over a random scene and
  the stack limit and error cases rather than over cases built for them, and
  the stream's memory is ideal.
- The counter of cycles with no free slot is checked only as at most the
  testbench's own count of stalled cycles. If a protocol error and a ray's
  error fall within 4 cycles of each other, the testbench accepts either tag
  in ERR_STATUS.
