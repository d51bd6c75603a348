# Goldcrest-TLB

Goldcrest-TLB is an address translation subsystem for RV64 cores in which every
structure that one domain could probe is keyed, partitioned or paced per domain.
Each core has an L1 instruction TLB and an L1 data TLB. Their misses go to a
shared four-bank L2 TLB with keyed set indexing and per-domain way masks, and
L2 misses go to a pool of page-table walkers with walk caches that read memory
over one AXI4 read master. The RTL is Verilog-2005 with bound SystemVerilog
checkers.

```
 core ports (translate, fence)            entropy      APB
   |            |                            |           |
 gcr_arb steering ----- index lanes ----- gcr_idx ---- gcr_csr (policy, fault queue,
   |            |                            |           |      counters, irq)
 gcr_l1tlb x 2 per core, gcr_ctpace     gcr_sdn (fence slots, probes, scans,
   |  one L2 request per MSHR             |     broadcast to every TLB structure)
 gcr_arb: per-bank grant (round robin over domains), response return
   |
 gcr_l2tlb: 4 banks (set RAM, entry flops, miss table), superpage array,
   |        gcr_repl (way masks, per-domain tree PLRU), walker allocator
 gcr_walkers: walkers, S/VS and G walk caches, gcr_axi
   |
 AXI4 read master
```
## Features

- Per-core translate port with tags and out-of-order responses, fence port, AXI4
  read master (one ID per walker), APB4 slave and 64-bit entropy input.
- Fully associative L1 TLBs with a one-cycle hit, two misses outstanding, per-domain
  quotas and permission checks on every response.
- Shared L2 of four banks with an in-order pipeline, an L2 hit six cycles after the
  L1 miss, miss coalescing, a superpage array, and retry with per-domain
  reservation when a bank's miss table is full.
- Keyed set index (one 192-bit key per domain, drawn from the entropy port and
  never readable), per-domain way masks and tree PLRU kept inside each domain's
  own ways.
- Walkers for Sv39 and Sv48, and for Sv39x4, Sv48x4 and two-stage walks, with
  per-domain quotas in the walk caches.

- Shootdown of SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA across every L1, the L2
  banks, the superpage array, the walk caches and the walkers: address probes
  at the keyed set, shared scans for ASID- and VMID-wide fences, one-cycle
  clears, stale marks on walks in flight, and progress holds.
- Constant-time mode per domain: walks issue the full read count for their mode
  and the response leaves the core port exactly at acceptance plus the domain's
  deadline, with overruns counted.
- APB register file with the per-domain way masks, L1 quotas, constant-time
  controls, rekey command, a 16-record walk-fault queue with an interrupt, and
  nine per-domain counters. The C header `sw/gcr_regs.h` gives its offsets and
  fields to software, and the testbench builds against it.

| Parameter | Default | Range |
|---|---|---|
| NCORES | 8 | 2 to 16 |
| L1_ENTRIES | 32 | 8 to 64 |
| L2_ENTRIES | 2048 | 512 to 8192 |
| L2_WAYS | 8 | 4 to 16 |
| NWALKERS | 6 | 2 to 8 |
| NDOMAINS | 16 | 2 to 16 |
| SP_ENTRIES | 128 | 16 to 128 |
| PWC_ENTRIES | 64 | 8 to 64 |

## Building and testing

`bash .ci/run` installs what the build needs and runs lint, the structural
check, the mutation run and the tests in one `make -k` call, so that they share
the cores. The test command is `make test`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the RTL, alone and with the checkers, at the minimum, default, maximum and mixed build points |
| `make test` | reference-model self-test, every unit testbench in the simulator on two seeds, the top-level C++ harness with assertions on, and the Spike cross-check; ends with `N passed, N failed` |
| `make mutants` | each row of `dv/mutants/mutants.tsv` on a copy of the RTL against its unit testbench (see `doc/mutants.rst`); ends with `N passed, N failed` |
| `make elab` | structural lint of the synthesis tool at the default point: no latch, loop, undriven or multiply driven net |
| `make synth` | synthesis on ASAP7 at 320 MHz, at the default size and at the layout point |
| `make pnr` | place and route of the layout point with the stock OpenROAD flow scripts |
| `make model` | Murphi models of the fence and walk race (needs the `rumur` package) |
| `make spike` | single-stage Sv39 and Sv48 cross-check of the reference model on Spike |

The build points are set in the `Makefile` (`VALUES_<point>`, in the order of
the parameter table). The mixed point uses values that are not powers of two
(3 cores, 12-entry L1s, a 1536-entry six-way L2, 3 walkers, 5 domains, 36
superpage entries and 12-entry walk caches). The top-level harness runs every
test of `HARNESS_TESTS` at the minimum, default and mixed points, and the
subset `MAX_TESTS` at the maximum point, whose model is the slowest to build
and run. A run can be shortened at one point with
`HARNESS_ARGS_<point>_<test>`, which only lowers a cycle or request count. The
harness is compiled with `-O1` for the evaluation code and `-O0` for the
one-time setup code, and `HARNESS_JOBS` (2 by default, 4 in CI) compiles that
many parts of one model at once. Line and branch coverage is collected at the
default point.

The commands of the simulator, synthesis tool, router and equivalence checker,
and their versions, are in [tools/README.rst](tools/README.rst). Spike has no
Debian package, so the cross-check uses the PyPI package `spike` 0.0.5.dev20,
which ships Spike's simulator binary; it needs Python 3.11.

Known issues are listed in `dv/known_issues.txt`, one line each, and `make test`
and `make mutants` report those tests as known rather than failed.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L2 hit latency after the L1 miss, default size | 6 cycles | 6 cycles | `make test` (top/default/perf_l2_latency) |
| L2 lookups per cycle, eight cores, random L2-resident pages | at least 3.2 | 3.448 (default) | `make test` (top/default/perf_l2_throughput) |
| Address fence, acceptance to done, default size, six walks in flight | at most 32 cycles | 22 cycles | `make test` (top/default/fence_latency) |
| ASID- or VMID-wide fence, acceptance to done, default size, six walks in flight | at most 80 cycles | 68 cycles | `make test` (top/default/fence_latency) |
| Constant-time response time spread over walk-cache hit patterns, Sv39, Sv48, Sv39x4, Sv48x4 | 0 cycles | 0 cycles at min, default and mixed | `make test` (top/*/ct_spread_single, ct_spread_two_stage) |
| Line and branch coverage of the top-level tests, default point | 90% (not yet gated) | 95.7% lines, 92.4% branches | `make test` (coverage summary, RTL and checkers together) |
| Cells at the default size | none | 828,284 cells, 155,589 registers | `make synth` |
| Worst slack at the default size, 320 MHz | 0 ps | -117 ps before buffering, +37 ps by the layout estimate | `make synth` |
| Cells at the layout point | 40,000 for a whole-block layout | 146,505 cells | `make synth` |
| Worst slack at the layout point | 0 ps | +302 ps before buffering, +21 ps by the layout estimate | `make synth` |

The throughput, latency and coverage figures come from the top-level harness
(`make test`, logs in `build/test/top/`). Synthesis slack rests on an ideal clock
and estimated wires. At the default size the worst path runs between the miss
tables of two L2 banks and misses by 117 ps before buffering, followed by the
index lane from the domain tag into the MSHR's set register (99 ps). The
synthesis tool's estimate of the layout meets the clock with 37 ps to spare.
The walk-cache insert, which used to be the worst path, now writes its entry
from a registered one-hot enable a cycle after its checks, and no path of the
walkers is within 150 ps of the clock before buffering. At the layout point
the worst path is the index lane from the domain tag into the MSHR's set
register.

The layout flow runs the layout point (2 cores, 512-entry L2, every other
parameter at its minimum) from `syn/config.mk` and `syn/constraints/gcr_top.sdc`.
That point is 146,505 cells, far above 40,000, so by the sign-off rules it must be
laid out unit by unit from the same configuration; that split is not yet built.
A whole-block layout of an earlier netlist of the same point did route (no router
DRC violation, setup and hold met at both corners), but it was not of the final
RTL, and the equivalence check and the gate-level test are not yet part of
`make pnr`.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `gcr.f` and `gcr_sim.f` file lists, `include/gcr_defs.vh`, simulation models of the RAM macros in `macros/` |
| `dv/checkers/` | bound SystemVerilog checkers, listed in `dv/checkers.f` |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/refmodel/` | top-level C++ harness and the transaction-level reference model |
| `dv/spike/` | Spike cross-check |
| `dv/model/` | Murphi models |
| `dv/mutants/` | mutation table and scripts (deliberate test bugs) |
| `doc/` | interface specification, architecture, design review, model checking |
| `syn/` | constraints and layout configuration |
| `tools/` | commands of the team's tools |
