# Goldcrest-TLB

Goldcrest-TLB is an address translation subsystem for RV64 cores in which every
structure that one domain could probe is keyed, partitioned or paced per domain.
Each core has an L1 instruction TLB and an L1 data TLB. Their misses go to a
shared four-bank L2 TLB with keyed set indexing and per-domain way masks, and
L2 misses go to a pool of page-table walkers with walk caches that read memory,
and set A and D bits in it, over one AXI4 master. The RTL is Verilog-2005 with bound SystemVerilog
checkers.

This is release 1.4, which adds the Svinval split fences to release 1.3 (the
five-level modes Sv57 and Sv57x4), release 1.2 (hardware A/D update, Svadu),
release 1.1 (Svnapot, 64 KiB pages) and release 1.0. The `VERSION` register
(offset 0x030) reads 0x00000104, the `FEATURES` register (offset 0x034) has bit 0
set for Svnapot, bit 1 for Svadu, bit 2 for Sv57 and Sv57x4 and bit 3 for
Svinval, and `sw/gcr_regs.h` gives both values.
Every feature of the specification is built. The figures that miss a target and the weaknesses that
remain are listed in `dv/known_issues.txt`. None of them is a known data
corruption or hang.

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
 gcr_walkers: walkers (with their A/D update steps), S/VS and G walk caches, gcr_axi
   |
 AXI4 master (reads, and exclusive pairs for A/D updates)
```
## Features

- Per-core translate port with tags and out-of-order responses, fence port, AXI4
  master (one ID per walker, reads and exclusive read-write pairs), APB4 slave and
  64-bit entropy input.
- Fully associative L1 TLBs with a one-cycle hit, two misses outstanding, per-domain
  quotas and permission checks on every response.
- Shared L2 of four banks with an in-order pipeline, an L2 hit six cycles after the
  L1 miss, miss coalescing, a superpage array, and retry with a reservation for one
  retried MSHR, chosen by domain and then by MSHR, when a bank's miss table is full.
- Keyed set index (one 192-bit key per domain, drawn from the entropy port and
  never readable), per-domain way masks and tree PLRU kept inside each domain's
  own ways.
- Walkers for Sv39, Sv48 and Sv57, and for Sv39x4, Sv48x4, Sv57x4 and two-stage
  walks in every combination of the two stages (up to 35 PTE reads), with per-domain
  quotas in the walk caches. Pages of 4 KiB to 256 TiB at each stage, and a guest-page
  fault reports its whole GPA on the 64-bit response GPA and in the fault queue.
- Svnapot 64 KiB pages at the first stage and the G stage, with every reserved use
  of the N bit faulting. A 64 KiB page takes one L1 entry for all sixteen pages
  and is kept in the L2 set array as its walked page, marked so that an L2 hit
  returns the whole 64 KiB page and every address fence of its kind removes it.
- Hardware A/D update (Svadu) at the first stage and the G stage, enabled per
  request (`s_xlat_adue`, `s_xlat_gadue`). A translation that needs an update is
  walked privately for its one request, which updates each leaf in the order of the
  translation algorithm with an exclusive read and write, checks a PTE that another
  master changed in between, and answers only after the write is done. A walk is
  bounded by its reads and two exclusive pairs per update, the newest fill of a page
  replaces the cached one in every TLB structure, a fence waits for the A/D writes of
  the walks that it restarts, and the constant-time deadline covers the exclusive
  pairs, so the response time does not depend on the A/D state.

- Shootdown of SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA across every L1, the L2
  banks, the superpage array, the walk caches and the walkers: address probes
  at the keyed set, shared scans for ASID- and VMID-wide fences, one-cycle
  clears, stale marks on walks in flight, and progress holds. A miss joins a walk
  only of its whole context (modes and roots included), and work that a fence finds
  in flight for a context that it matches (walks, queued misses, lookups on their way
  to a bank and MSHRs) is detached: it answers its own requests and fills nothing, so
  no translation walked for an old satp, vsatp or hgatp is cached after the fence.
  A fence waits only for the responses held in an L1 that it matches, and no hold
  of the fence ports follows a core's response channel, so a core that holds its
  response channel closes no fence port and delays no other core's unrelated fence.
- Svinval: the fence port takes an operation beside the fence type, so that a core
  can send SINVAL.VMA, HINVAL.VVMA and HINVAL.GVMA without waiting and then one
  SFENCE.INVAL.IR, whose done comes once its invalidations are complete. Each core
  has two fence slots, the invalidations of one core run side by side and share
  scan passes, and while a scan runs, probes and scan reads take the bank in turn
  so that a stream of address invalidations cannot hold a wide one back.
- Constant-time mode per domain: walks issue the full read count for their mode
  and the response leaves the core port exactly at acceptance plus the domain's
  deadline, with overruns counted.
- APB register file with the per-domain way masks, L1 quotas, constant-time
  controls, rekey command, a 16-record walk-fault queue with an interrupt, and
  eleven per-domain counters. The C header `sw/gcr_regs.h` gives its offsets and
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
check, the mutation run, the tests, the coverage gate and the proofs in one
`make -k` call, so that they share the cores. The test command is `make test`.
For release 1.3, `bash .ci/run` was run with an empty HOME on a fresh clone of
the last commit that changes a test, the RTL, a checker or the Makefile (later commits
change documents and the known-issues text only), on this 8-core machine, and passed
in 2,817 s: lint and the structural check at every point, 430 tests passed and 1
known (`fence_r10_all_cores` at the default point), 13 of 13 proofs, 81 mutant
results and the coverage gate. The 430 are the model self-test, 20 unit testbench
runs, the Spike cross-check (Sv57 included), and 124 top-level tests at each of the
minimum, default and mixed points and 37 at the maximum point.
For the final release 1.4 RTL, `bash .ci/run` was run the same way on a fresh clone
of commit 581b2f7 on this 8-core machine and passed in 2,302 s: lint and the
structural check at every point, 614 tests passed and 2 known (`fence_r10_all_cores`
and `fence_all_cores_worst` at the default point), 16 of 16 proofs, 124 mutant
results and the coverage gate. The 614 and 2 are the model self-test, 20 unit
testbench runs, the Spike cross-check, and 176 top-level tests at each of the minimum,
default and mixed points and 66 at the maximum point. Later commits change documents
and the known-issues text only. The figures of the results table that name `make test` are those of its runs, seed 1, unless a row says
otherwise.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the RTL, alone and with the checkers, at the minimum, default, maximum and mixed build points |
| `make test` | reference-model self-test, every unit testbench in the simulator on two seeds, the top-level C++ harness with assertions on, and the Spike cross-check; ends with `N passed, N failed` |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points, from the top-level runs of `make test` at the default point and the RAM unit testbench built in Verilator; fails below 90% lines or branches, on a cover point never hit, and on missing or unreadable data |
| `make formal` | every SymbiYosys proof job of `dv/formal` (see `doc/formal.rst`); a job passes only when the proof ends in a pass, and an undecided or failed proof fails |
| `make mutants` | each row of `dv/mutants/mutants.tsv` on a copy of the RTL against its unit testbench (see `doc/mutants.rst`); ends with `N passed, N failed` |
| `make elab` | structural lint of the synthesis tool at the default point: no latch, loop, undriven or multiply driven net; a module of `rtl/gcr.f` that is not yet instantiated is checked on its own |
| `make synth` | synthesis on ASAP7 at 320 MHz, at the default size and at the layout point |
| `make pnr` | place and route of every unit of the layout point with the stock OpenROAD flow scripts, the equivalence proof of each routed netlist, and the sign-off report (outside CI) |
| `make pnr-UNIT` | the same for one unit |
| `make timing` | worst slack of each unit and of the index lane after synthesis, at the default size and at the layout point |
| `make timing-lane` | the index lanes alone at 8 and 16 cores, at 320 MHz and built for speed |
| `make gate` | the layout point's synthesized netlist with the ASAP7 cell models: the top-level test `gate_smoke` (an APB access, a two-stage walk, an L2 hit and a fence) and a run from unknown state through reset that must hold every valid and ready output low in reset and leave every control output known, after a lint of its testbench against the netlist that fails on a port left unconnected or at another width; `make pnr` runs it last (outside CI) |
| `make model` | Murphi models of the fence and walk race and of A/D writes against fences and other masters (needs the `rumur` package) |
| `make spike` | single-stage Sv39, Sv48 and Sv57 cross-check of the reference model on Spike, NAPOT pages and hardware A/D update included, and a program that remaps pages with SFENCE.W.INVAL, SINVAL.VMA and SFENCE.INVAL.IR under Spike's Svinval |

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
many parts of one model at once. Line and branch coverage and the cover points
are collected at the default point only, so `make -k test coverage` builds and
runs each test once. Toggle coverage is not collected, because its build is too
large. Exclusions are listed in `dv/coverage_exclusions.txt`, one line each with
its reason, and the cover points are listed in the test plan of the
microarchitecture document.

The commands of the simulator, synthesis tool, router and equivalence checker,
and their versions, are in [tools/README.rst](tools/README.rst). Spike has no
Debian package, so the cross-check uses the PyPI package `spike` 0.0.5.dev20,
which ships Spike's simulator binary; it needs Python 3.11.

Known issues are listed in `dv/known_issues.txt`, one line each, and `make test`
and `make mutants` report those tests as known rather than failed.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L2 hit latency after the L1 miss, default size | 6 cycles | 6 cycles, NAPOT pages included, with the A/D enables set in the mix, and with Sv57 walks in the mix | `make test` (top/default/perf_l2_latency, napot_perf, svadu_perf, sv57_perf) |
| L2 lookups per cycle, eight cores, random L2-resident pages | at least 3.2 | 3.397, 3.442 with NAPOT pages in the mix, 3.421 with the A/D enables set in the mix, 3.426 with Sv57 walks in the mix | `make test` (top/default/perf_l2_throughput, napot_perf, svadu_perf, sv57_perf) |
| Address fence, acceptance to done, default size, six walks in flight | at most 32 cycles | 22 cycles, also with NAPOT pages cached, with the A/D enables set and with Sv57 walks in the mix | `make test` (top/default/fence_latency, napot_perf, svadu_perf, svadu_fence_write, sv57_perf) |
| ASID- or VMID-wide fence, acceptance to done, default size, six walks in flight | at most 80 cycles | 68 cycles, also with NAPOT pages cached and with Sv57 walks in the mix, 69 cycles with the A/D enables set in the mix (svadu_perf) and 68 with an A/D write placed on the bus (svadu_fence_write) | `make test` (top/default/fence_latency, napot_perf, svadu_perf, svadu_fence_write, sv57_perf) |
| Fence that meets an A/D write on the bus, default size (design review A4) | none: done waits for the write's B response, so the 32- and 80-cycle targets apply to fences that meet reading walks only | 503 cycles with B held up to 500 cycles after acceptance, done always after B (listed in `dv/known_issues.txt`) | `make test` (top/default/svadu_fence_write) |
| FENCE that only clears, of one domain, while another core holds an unrelated response (design review R24) | `done` in A+4, the specification's rule | A+4 at the minimum and default points; a held response that the operation matches delays `done` to 2 cycles after the core takes it | `make test` (top/*/fence_drain_other, fence_drain_match_other) |
| Unrelated FENCE while a core holds a paced release whose request was discarded twice (design review R25) | accepted when offered from the release cycle on, `done` in A+4 | accepted in the release cycle with the port busy or free, and when offered 5 cycles after it while the core held its channel 600 cycles, `done` in A+4, at the minimum and default points | `make test` (top/*/discard_hold_rsp_held, discard_hold_port_busy) |
| L2 refill by another core while an operation waits for a held response that it matches (design review R25) | an L2 hit, 7 cycles after acceptance | 7 cycles with one walk of the page, for FENCEs with no filter, an ASID filter and an address, and for an INVAL, on 4 KiB and 2 MiB pages, at the minimum, default and mixed points | `make test` (top/*/fill_beside_held_drain) |
| Paced response beside a response of the same core that the port took in the cycle before its release, core always ready (design review R26) | exactly D cycles after acceptance, no overrun | on time in 50 of 50 swept cases around a passed-over data L1 hit, 56 of 56 around passed-over responses of the return buffer, 54 of 54 with the release in the instruction L1, and 200 of 200 at random; with the core ready at random, every late release follows a response refused in the cycle before and is counted; of two releases of one L1 in consecutive cycles behind a response refused in the cycle before the first, the second leaves in its own cycle and the first in the cycle after it, with one overrun (24 of 24 cases as the specification gives); at the minimum, default and mixed points | `make test` (top/*/ct_release_merge, ct_release_merge_held, ct_release_merge_fetch, ct_release_merge_random, ct_release_back_to_back) |
| Address and wide fences with all eight cores fencing in one cycle, default size, every key drawn | at most 32 and 80 cycles | 134 cycles for the last of eight address fences, with or without six walks in flight, and up to 125 and 104 cycles with address and ASID-wide fences mixed beside six walks in flight (16 and 76 with `domain_only` set); missed, listed in `dv/known_issues.txt`. The mixes drawn by fence_r10_all_cores give up to 72 and 94 | `make test` (top/default/fence_all_cores_worst, seed 1, and seed 2 with `HARNESS_ARGS=+seed=2`; fence_r10_all_cores) |
| Split fences, default size, six walks in flight that the invalidations do not match: eight address INVALs of one core then an ORDER, and eight ASID-wide INVALs then an ORDER, from the first INVAL's acceptance to the ORDER's done | at most 144 and 320 cycles | 135 and 273 cycles | `make test` (top/default/svinval_perf) |
| ORDER with no invalidation in flight, acceptance to done, every size | at most 2 cycles | 1 cycle | `make test` (top/*/svinval_perf) |
| FENCE alone beside the INVAL batches' tests, address and ASID-wide, default size | at most 32 and 80 cycles | 24 and 67 cycles | `make test` (top/default/svinval_perf) |
| Address and ASID-wide FENCE of one core while another core keeps both slots full of address INVALs, default size (design review V4) | at most 64 and 144 cycles | 52 and 102 cycles; an ASID-wide FENCE beside two cores sending address FENCEs back to back 98 cycles | `make test` (top/default/svinval_v4) |
| Batch of address INVALs that restarts walks of its own ASID (40-cycle memory), then an ORDER, default size (design review V1) | the specification's bound, 1,256 cycles | 287 cycles | `make test` (top/default/svinval_v1) |
| FENCE of another core that meets an A/D write held 150 cycles after a matching INVAL (design review V3) | done after the write's B response | done 3 cycles after B on every round, at min, default and mixed | `make test` (top/*/svinval_v3) |
| Wait of a lookup at a bank while every core keeps both slots full of address INVALs, default size (design review V5) | within the restated bounds, 559 cycles alone and 20,983 with every core looking up | 388 and 5,969 cycles | `make test` (top/default/svinval_v5) |
| Constant-time response time spread beside another domain's batches of INVALs and ORDERs, deadline from the restated budget (design review V5) | 0 cycles | 0 cycles at min, default, mixed and max (max with the wide kinds alone), and beside back-to-back wide FENCEs and batches of wide INVALs and code 3 operations (Sv39, Sv48, Sv57, Sv39x4) | `make test` (top/*/ct_spread_svinval, ct_spread_fence_stream, ct_spread_wide_inval) |
| Wait of a walk result and of a lookup at its bank while every other core keeps wide scans running, from the last data beat to the response (design review V5) | `Tf` + 8 and `Tf` + 7 (560 and 559 cycles at the default size) | 200 and 199 cycles at the default size, 393 and 391 of 1,096 and 1,095 at max | `make test` (top/*/fill_wait_scans, fill_wait_fences, lookup_wait_scans) |
| Constant-time response time spread over walk-cache hit patterns, Sv39, Sv48, Sv39x4, Sv48x4, NAPOT leaves at each stage | 0 cycles | 0 cycles at min, default and mixed | `make test` (top/*/ct_spread_single, ct_spread_two_stage, ct_spread_napot) |
| Constant-time response time spread over A/D states and walk-cache hit patterns with the enables set, every translation mode, deadline from the specification's budget (design review A3) | 0 cycles | 0 cycles at min, default and mixed | `make test` (top/*/svadu_ct) |
| Constant-time response time spread of the twelve modes and mode pairs (Sv39, Sv48, Sv57, Sv39x4, Sv48x4, Sv57x4 and the nine two-stage pairs), with and without the A/D enables, deadline from the specification's budget | 0 cycles | 0 cycles at min, default and mixed (194 paced walks at the default point) | `make test` (top/*/ct_spread_modes) |
| L2 hit rate after warm-up of a 64 KiB-page footprint twice the superpage array, default size (design review N1) | none | 1.000 (768 of 768 lookups over 256 ranges), the same as an equal footprint of 4 KiB pages | `make test` (top/default/napot_l2_reach) |
| Line and branch coverage of `rtl/`, top-level tests at the default point and the RAM unit testbench | 90% lines, 90% branches | 94.2% lines (655 of 695), 97.7% branches (694 of 710), over 177 runs, no exclusions, in the fresh-clone run of 581b2f7 | `make coverage` |
| Test-plan cover points hit | every one | 226 of 226 in the fresh-clone run of 581b2f7 (the fence operations, both slots busy, a slot done beside another slot's held response (`fence_drain_beside`), an ORDER and a FENCE waiting on an INVAL, the alternation taken, an inherited A/D write wait, the end of a paced request's discard hold with its release unshown and offered, and a release in its cycle after the merge passed over a hit or a return-buffer response of its L1 among them), including a walk of each of the fifteen modes and mode pairs, a level-4 leaf at each stage (`c_leaf_256t_g_table` reached by `sv57_g_tables`), each detach source and `c_fence_write_issue` (`svadu_fence_issue`) | `make coverage` |
| Proofs (SymbiYosys): `sdn` fence ports with two slots per core, done order of FENCE, INVAL and ORDER, each FENCE and INVAL broadcast once in acceptance order and a slot freed per complete INVAL (k-induction), `sdn_bound` FENCE done within its bound (bounded, depth 27), `sdn_batch` an ORDER behind two INVALs done within its bound (bounded, depth 30), `miss` one walk per page and context and every waiter answered once, `l2oq` and `l1ret` nothing lost, doubled or reordered, `gcr_arb` bank grant within NDOMAINS-1 grants to other domains, `gcr_repl` and `gcr_l2bank_fill` no fill over another domain and none with an empty mask (with the NAPOT flag rules), `gcr_ctpace` paced response offered in its release cycle, `gcr_axi` one read per ID and every beat to its walker, one transaction per ID with writes only to the address of that ID's last exclusive read and no B stall, `l1cam` no two L1 entries match one lookup under the newest-fill rule, 64 KiB pages included, `walk_ad` no exclusive access after a walk's stale mark, one transaction at a time, writes of the value read with only A and D added and at most two exclusive pairs per update | every job passes | 16 of 16 pass in the fresh-clone run of 581b2f7, `sdn_deadline` and `sdn_deadline_batch` (the FENCE and batch bounds by induction at two cores) and `miss_detach` (a detached miss-table entry neither joins nor is joined, bounded at depth 12) included (sizes, depths and run times in `doc/formal.rst`) | `make formal` |
| Mutants (deliberate test bugs, `doc/mutants.rst`) | every row killed or proved equivalent, at most two waived | 123 rows (124 results with the check of the waiver count), 44 of them new in release 1.4 and drawn from its changed lines or written by hand for the done order, the alternation, the A/D write wait, the bank's starvation count, the per-slot drain, the release-cycle refetch and hold, the fill check window, the core port's offer to each L1 and the order of a shown release: 118 killed by their tests, m03, m27, m103 and m113 proved equivalent, and m41 waived, in the fresh-clone run of 581b2f7 | `make mutants` |
| Gate-level checks of the layout point's netlist: `gate_smoke`, and control outputs known after reset from unknown state | pass | both pass on the netlist of the final release 1.4 RTL (commit 581b2f7), the reset check with every port of the top connected, every valid and ready output in its control vector and every ready output in its accepting vector | `make gate` (run by `make pnr`) |
| Cells at the default size | none | 1,399,329 cells, 208,626 registers | `make timing` |
| Worst slack at the default size, 320 MHz | 0 ps | +156 ps before buffering (L1 TLB; the reset input, -160 ps, is left to the reset tree and listed in `dv/known_issues.txt`), +4 ps by the layout estimate | `make timing` |
| Cells at the layout point | 40,000 for a whole-block layout | 234,215 cells (laid out unit by unit) | `make timing` |
| Worst slack at the layout point | 0 ps | +439 ps before buffering (walker; reset input +376 ps), +3 ps by the layout estimate | `make timing` |
| Layout of every unit of the layout point, 320 MHz, WC and BC corners | setup and hold slack of at least 0 ps, no router DRC violation, every net routed, each routed netlist proved equal to its RTL | every unit meets, setup at least +324.9 ps, hold at least +11.5 ps, no DRC violation, every net routed, 10 of 10 netlists proved | `make pnr-UNIT` for every unit, then the report over all ten |
| Chains of port paths from a register in one unit of the layout point to a register in another, WC | at most the period (3,125 ps), no wire or clock skew between units counted | every chain fits, the longest 2,402.4 ps | `make pnr-UNIT` for every unit, then the report over all ten |
| Index lane slack from the core port, 8 cores (default size) | 0 ps | +219 ps before buffering (moved by up to 220 ps between builds, listed in `dv/known_issues.txt`) | `make timing` (path lane) |
| Index lane slack from the core port, 16 cores (default size otherwise) | 0 ps | +264 ps before buffering; every unit meets, the tightest the L1 TLB (+187 ps), and the whole design meets by 1 ps by the layout estimate | `make timing TIMING_POINTS=cores16` (path lane) |
| Index lanes alone, 8 and 16 cores | 0 ps | +537 ps and +472 ps before buffering, +423 ps and +519 ps by the layout estimate | `make timing-lane` |
| Period for which the lanes alone are built for speed, 8 and 16 cores | at most 3,125 ps | 1,380 ps and 1,433 ps (release 1.2: 1,414 ps and 1,413 ps) | `make timing-lane` |

The throughput and latency figures come from the top-level harness
(`make test`, logs in `build/test/top/`), and the coverage figures from the same
runs merged by `make coverage` (report in `build/test/coverage.txt`). Synthesis
slack before buffering rests on an ideal clock and on wires estimated from fan-out
alone, with nets of high fan-out left unbuffered. The synthesis tool's estimate of the layout adds the clock tree,
port buffers and the buffering of those nets, but it reports only the worst paths,
so per-path figures are given before buffering. At 3.125 ns the synthesis tool gives
slack away for area, so a slack near zero does not mean a path is near its limit.

### Timing by unit

`make timing` synthesizes the default size and the layout point and lists the worst
setup slack of each unit before buffering. A path counts for the unit of its end
point (the deepest of the listed modules on the register's instance path). Paths from
the reset input are listed apart, because the reset net is left unbuffered until
layout builds its tree; they are held out of the unit figures by a false path that
applies to the report alone. Slack is in ps, depth counts the cells on the path.

| Unit | Default size | Layout point | Sixteen cores | Worst path at the default size (start to end, depth) |
|---|---|---|---|---|
| reset input | -160 | +376 | -322 | `rst` to `g_l1.u_l1tlb.mshr_sent_detach_reg`, 43 |
| `gcr_top` (output ports) | +741 | +1,018 | +790 | `u_sdn.u_ops.new_filter_reg` to `s_xlat_ready`, 25 |
| `gcr_idx` | +1,777 | +1,864 | +1,870 | `s_entropy_valid` to `u_idx.key_reg`, 9 |
| `gcr_arb` | +315 | +1,251 | +221 | `g_l1.u_l1tlb.mshr_domain_reg` to `u_arb.g_grant.bank_req_reg`, 43 |
| `gcr_l1tlb` | +156 | +492 | +187 | `u_arb.g_return.mshr_reg` to `g_l1.u_l1tlb.u_cam.referenced_reg`, 43 |
| `gcr_l2tlb` (fill arbiter, superpage write register) | +1,320 | +1,489 | +1,092 | `u_sdn.filter_reg` to `u_l2tlb.sp_wr_entry_reg`, 24 |
| `gcr_l2bank` | +455 | +610 | +330 | `u_l2tlb.g_bank.u_bank.s2_valid_reg` to a macro address of `u_l2tlb.g_bank.u_bank.u_ram`, 26 |
| `gcr_l2sp` | +479 | +1,031 | +602 | `u_l2tlb.sp_wr_domain_reg` to `u_l2tlb.u_sp.entry_reg`, 26 |
| `gcr_walloc` | +500 | +877 | +986 | `u_l2tlb.u_walloc.pick_domain_reg` to `u_l2tlb.u_walloc.entry_mask_reg`, 26 |
| `gcr_walkers` | none | none | none | no end point of its own |
| `gcr_walk` | +437 | +439 | +434 | `u_walkers.g_walker.u_walk.resume_reg` to `u_walkers.g_walker.u_walk.u_pos.rd_addr_reg`, 23 |
| `gcr_pwc` | +407 | +1,553 | +191 | `u_walkers.g_walker.u_walk.stale_reg` to `u_walkers.u_spwc.ins_ptr_reg`, 25 |
| `gcr_axi` | +1,223 | +1,319 | +1,190 | `u_walkers.g_walker.u_walk.stale_reg` to `u_walkers.u_axi.u_aw_rr.above_reg`, 16 |
| `gcr_sdn` | +732 | +1,019 | +419 | `u_idx.key_valid_reg` to `u_sdn.u_ops.stage_bank_reg`, 35 |
| `gcr_csr` | +1,076 | +1,474 | +844 | `s_apb_paddr` to `u_csr.rdata_reg`, 21 |
| `gcr_ctpace` | +391 | +564 | +437 | `s_xlat_satp_mode` to `g_l1.u_l1tlb.u_pace.remain_reg`, 30 |
| index lane | +219 | +518 | +264 | `s_xlat_domain` to `g_l1.u_l1tlb.mshr_set_reg`, 38 |

The table is from one `make timing TIMING_POINTS="default layout cores16"` run of the
final release 1.4 RTL, that of commit 581b2f7 (later commits change no file under
`rtl/`). Every unit meets 320 MHz before buffering at all three points. The reset
input misses by 160 ps at the default size and 322 ps at sixteen cores (release 1.3:
67 ps and 176 ps), which is left to the reset tree that layout builds and listed in
`dv/known_issues.txt`. The layout estimate meets the clock with 4 ps to spare at the
default size, 3 ps at the layout point and 1 ps at sixteen cores (release 1.3: 12 ps,
17 ps and 13 ps). At the default size its latest path runs from the virtual address
of a core request into the context register of an L1's hit slot, at the layout point
from the reset input into the sent-detach register of an L1 MSHR, and at sixteen
cores from the reset input into a bank request register of the arbiter. The default
size is 1,399,329 cells with 208,626 registers (release 1.3: 1,342,594 and 199,309),
because the fence filters, the banks' scan membership and the done tracking are kept
for two slots per core, and every response held in an L1 keeps the translation that
it carries and one mark per fence slot.

Each L1 TLB entry keeps the compare mask of its size, worked out when it is filled, so
the lookup does not decode the size. Several unit figures are smaller than in release
1.3, which `dv/known_issues.txt` lists with their reasons: at the default size the
walker allocator (+500 ps, was +710 ps), the output ports (+741 ps, was +908 ps), the
register file (+1,076 ps, was +1,230 ps), the L2's own logic (+1,320 ps, was
+1,446 ps), the arbiter (+315 ps, was +406 ps) and the index lane (+219 ps, was
+269 ps), at the layout point the AXI master (+1,319 ps, was +1,721 ps) and the pacing
unit (+564 ps, was +667 ps), and at sixteen cores the register file (+844 ps, was
+1,046 ps), the walk cache (+191 ps, was +373 ps), the pacing unit (+437 ps, was
+522 ps), the arbiter (+221 ps, was +296 ps), the L2's own logic (+1,092 ps, was
+1,159 ps), the shootdown unit (+419 ps, was +470 ps) and the superpage array and the
L1 TLB by less. The shootdown unit, the L1 TLB and its return path, the arbiter, the
bank, the L2's own logic, the register file (one constant bit) and the walker have new
RTL, so most of the other paths moved because synthesis built the whole design
differently around them. The L1 TLB's worst path runs at the default size and at
sixteen cores from the arbiter's return register into the CAM's replacement marks. The
synthesis tool trades slack for area once a path meets, so these figures are not the
limits of the paths.

The index lane runs from the core request fields through the key table choice, the
two keyed rounds and the fold into the bank, set and key generation registers of the
L1 MSHRs. In the first release 1.1 build it missed by 93 ps at the default size,
because synthesis had joined the kept per-group domain decodes into one net that
drove the whole key. Every key group, and the second round's permute key, now has a
domain decode of its own that synthesis keeps apart, and the lane meets by 219 ps,
518 ps and 264 ps in the final release 1.4 run (release 1.3: 269 ps, 473 ps and
248 ps). Its slack has moved by up to 220 ps between builds with its RTL unchanged
(`dv/known_issues.txt`). Built alone on the release 1.3 RTL, whose lane takes the
47-bit page number into the same 64-bit state, the lanes meet 320 MHz before
buffering by 537 ps at eight cores and 472 ps at sixteen, and with the period left
free the synthesis tool builds them for 1,380 ps and 1,433 ps (`make timing-lane`,
release 1.1: 1,414 ps and 1,413 ps).

The L1 CAM's fill into the replacement marks was the tightest L1 path in release 1.0
(+12 ps at sixteen cores), and the fill rule for overlapping page sizes took it to
-44 ps. The CAM now picks free and victim entries by a log-depth search for the
lowest set bit and computes the marks for each placement case apart, so that the
duplicate compare and the quota count only choose among the cases at the end.

The superpage array's fill is registered in `gcr_l2tlb` and written a cycle after the
bank's S3, so its worst path starts at that register; before, a path from a bank's
S3 context through the fill checks and the write's compare into an entry missed by
84 ps. The miss table's two round robins for a reservation (over domains, and over
the recorded sources of each domain) run side by side, and the domain's grant picks
the source; run in series they missed by 137 ps at the default size. Each domain
encodes its own granted source, so the grant over domains selects a source number,
and a domain's last source is written from its own encoder.

The walker takes each PTE from the read buffer or, once an A/D update has landed, from
its leaf register. The choice is a flag registered beside the walker's state, so the
walker's worst path at all three points starts at that flag and runs through the PTE
checks into the read address register of `gcr_walk_pos`. Decoded from the state, the
choice put the state decode and its load of every PTE bit at the head of that path,
which missed by 7.5 ps at the default size.

The walker allocator picks a domain a cycle ahead of its bank and entry,
so that no path runs from one bank's miss table through the allocator into another's,
and a walk starts one cycle later than it did. No layout of the default size was run.

### Layout by unit

The layout point (2 cores, a 512-entry L2, every other parameter at its minimum) is
234,215 cells as one block in release 1.4 (release 1.3: 220,799), far above the 40,000 of a whole-block layout, so it is
laid out unit by unit from `syn/config.mk` and `syn/constraints/gcr_top.sdc`.
`make pnr` synthesizes every unit alone with the parameters that its parent gives it
at that point, lays it out with the stock flow at the slow (WC) and fast (BC) corners,
and proves the routed netlist equal to the unit's RTL with the equivalence checker.
It then runs `syn/pnr_report.py`, which reads the flow's reports, the proof
results and the synthesized netlists of the top and the L2, prints the tables below
and fails on a missing report or section, a figure that does not parse, a negative
slack, a router DRC violation, an unrouted net, a result other than a proof or a
chain between units that takes longer than the period. `PNR_JOBS` units (3) run at once, each on
`PNR_UNIT_CORES` cores (1), and `make pnr-UNIT` runs one unit. The target runs
outside CI.

The units hold every module with logic of its own. The four L1 TLBs differ only in
their core and TLB numbers and the four L2 banks not at all, so one of each is laid
out. `gcr_l2tlb` is laid out as its own logic (the fill arbiter, the superpage write
merge and the drop events) with its banks, superpage array and walker allocator as
black boxes. `syn/boxes.py` turns the box pins that meet the unit's own nets into
ports for the layout, and puts the boxes back into the routed netlist for the proof,
which compares them at their pins. `gcr_top` holds wiring alone. With every child a
black box it synthesizes to no cell of its own, which `make pnr` checks. The
arbiter, the walker allocator and the L2's own logic have more ports than the edge of
a die at 40% utilization holds, so they are laid out at 10%, 4% and 1%.

Every port of every unit has a minimum and a maximum delay, written once in the
constraint file as shares of the period. Inputs arrive at most 20% (625 ps) and at
least 2% (62.5 ps) after the edge, and outputs are due 20% before the next edge and
must hold for 2% after it. These delays are the budget between units, and no layout
times a path from one unit into another. Each side of a crossing may use up to 80% of
the period, so the budgets alone do not bound a path that crosses two units to one
period. The layout's sign-off hook (`syn/signoff.tcl`) therefore writes the setup
slack of every port path at the slow corner: the worst path from each input to a
register, from a register to each output, and from each input to each output that it
reaches. The report turns each slack into the time that the path uses and joins the
times along the nets of the top and of the L2, as their synthesized netlists with
the children as black boxes connect them. The L2's own logic is a unit there like any
other, with input-to-output paths of its own. For every chain from a register in one
unit, through the input-to-output paths of any number of units, to a register in
another, the report adds up the times, and it fails when a chain takes longer than the
period. It prints the longest chain into each unit input and the longest from a
register of each unit. No wire between the units and no clock skew between them is
counted. Hold needs no such sum, because every output holds for 2% of the period after
the edge, which is as early as any input is taken to arrive, so the minimum delays
compose along a chain. The figures of how the cell count of the point splits over the
units are in the architecture document, section "Size at the layout point".

Each unit below was laid out by `make pnr` or `make pnr-UNIT`. Cells are the standard
cells after layout (tap cells and the buffers of the flow included, fill cells not),
area is that of the standard cells and macros in um2, slack is in ps, and routed nets
count the nets of two or more pins that have wires.

| Unit | Copies | Cells | Macros | Area | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Routed nets | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `idx` | 1 | 8,381 | 0 | 943.1 | +324.9 | +36.6 | +1,124.9 | +35.8 | 0 | 8,214 of 8,214 | proved |
| `arb` | 1 | 19,344 | 0 | 2,006.9 | +729.8 | +37.2 | +1,327.9 | +30.1 | 0 | 20,482 of 20,482 | proved |
| `sdn` | 1 | 4,956 | 0 | 591.2 | +1,494.3 | +11.5 | +1,698.8 | +28.4 | 0 | 4,885 of 4,885 | proved |
| `l1tlb` | 4 | 19,225 | 0 | 2,375.4 | +930.9 | +29.2 | +1,418.7 | +30.5 | 0 | 19,000 of 19,000 | proved |
| `l2tlb` (own logic) | 1 | 3,946 | 0 | 281.8 | +1,429.2 | +27.5 | +1,654.5 | +31.4 | 0 | 3,168 of 3,168 | proved |
| `l2bank` | 4 | 31,596 | 12 | 4,428.7 | +1,156.8 | +34.1 | +1,527.7 | +32.7 | 0 | 31,158 of 31,158 | proved |
| `l2sp` | 1 | 28,938 | 0 | 3,515.6 | +904.6 | +44.0 | +1,410.8 | +34.8 | 0 | 28,358 of 28,358 | proved |
| `walloc` | 1 | 16,511 | 0 | 1,372.8 | +987.7 | +58.6 | +1,444.2 | +34.9 | 0 | 20,305 of 20,305 | proved |
| `walkers` | 1 | 26,476 | 0 | 3,432.1 | +1,305.3 | +30.4 | +1,602.7 | +26.0 | 0 | 25,867 of 25,867 | proved |
| `csr` | 1 | 19,585 | 0 | 2,534.3 | +1,709.7 | +37.0 | +1,811.5 | +33.2 | 0 | 19,556 of 19,556 | proved |

The worst port path times of each unit at the slow corner, in ps, from the same run
(the input time runs from the input port to the capturing register and includes its
setup time, the output time from the clock to the output port):

| Unit | Input to register | Register to output | Input to output |
|---|---|---|---|
| `idx` | 620.1 | 1,878.4 | 1,550.1 |
| `arb` | 1,637.0 | 1,122.8 | 1,145.2 |
| `sdn` | 848.1 | 817.7 | 380.7 |
| `l1tlb` | 1,383.2 | 1,249.2 | 944.1 |
| `l2tlb` (own logic) | 551.0 | 548.0 | 445.8 |
| `l2bank` | 1,174.4 | 1,328.0 | 718.2 |
| `l2sp` | 1,398.8 | 1,180.7 | 970.4 |
| `walloc` | 927.8 | 1,351.1 | 887.3 |
| `walkers` | 1,049.6 | 909.2 | 569.7 |
| `csr` | 761.4 | 434.0 | 130.1 |

Every chain between units fits the 3,125 ps period. The report found chains into
9,319 unit inputs, and the longest takes 2,402.4 ps, which leaves 722.6 ps for the
wires and the clock skew between the units that it does not count. The table gives the
longest chain from a register of each unit, with its port path times in ps.

| From (register to output) | Through (input to output) | To (input to register) | Chain |
|---|---|---|---|
| `l2bank` `fill_ready` 730.3 | `l2tlb` to `fill_valid` 440.4, `l2bank` to `s_req_ready` 149.9, `arb` to `s_l2req_ready` 787.5 | `l1tlb` `m_l2req_ready` 294.3 | 2,402.4 |
| `sdn` `mop_valid` 487.7 | `l2bank` to `fill_ready` 177.0, `l2tlb` to `fill_valid` 440.4, `l2bank` to `s_req_ready` 149.9, `arb` to `s_l2req_ready` 787.5 | `l1tlb` `m_l2req_ready` 294.3 | 2,336.8 |
| `walkers` `m_wres_valid` 556.1 | `l2tlb` to `fill_valid` 334.1, `l2bank` to `s_req_ready` 149.9, `arb` to `s_l2req_ready` 787.5 | `l1tlb` `m_l2req_ready` 294.3 | 2,121.9 |
| `l1tlb` `m_rsp_release` 912.6 | `arb` to `s_l1rsp_ready` 382.9 | `l1tlb` `m_rsp_ready` 795.7 | 2,091.2 |
| `idx` `lane_bank` 1,878.4 | none | `l1tlb` `s_req_bank` 39.4 | 1,917.8 |
| `walloc` `m_walk_req` 1,348.1 | none | `walkers` `s_walk_req` 504.6 | 1,852.7 |
| `l2tlb` `fill_valid` 458.5 | `l2bank` to `s_req_ready` 149.9, `arb` to `s_l2req_ready` 787.5 | `l1tlb` `m_l2req_ready` 294.3 | 1,690.2 |
| `arb` `m_bank_req` 291.4 | `l2bank` to `sp_cmp_vmid` 90.3 | `l2sp` `cmp_vmid` 1,298.8 | 1,680.5 |
| `l2sp` `wr_full` 1,131.7 | `l2tlb` to `stat_drop_domain` 203.1 | `csr` `stat_drop_domain` 33.8 | 1,368.6 |
| `csr` `ct_deadline` 328.5 | none | `l1tlb` `ct_deadline` 945.2 | 1,273.7 |

Each L2 bank holds its 32 x 552-bit set array (four ways of 138 bits) in twelve
32 x 46 macros with no bit unused, as the 508-bit word of release 1.2 did.

No path fails at either corner within a unit. The smallest setup slack is that of the
index unit at the slow corner (+324.9 ps) and the smallest hold slack that of the
shootdown unit at the slow corner (+11.5 ps). The equivalence checker proved every
routed netlist in mode replace with registers free (not paired one to one), the RTL's
unknown values not taken as don't-cares, and the L2's banks, superpage array and
walker allocator compared at their pins. The walkers were laid out with
`make pnr-UNIT` on the final release 1.4 RTL (commit 581b2f7), and the L1 TLB on
commit 3712736, whose RTL differs from it only in the walker. The other eight units and the
top were laid out on commit 82d5f43, whose RTL differs from it only in the L1 TLB and
the walker, and the report was then written over all ten. `make gate` was run on the
layout point's netlist of commit 581b2f7, and both of its checks passed. The walker
allocator's 6,549 pins do not fit the edge of its die with a pin on every second
track, so its pins are placed on every track (`syn/config.mk`). No script or patch of
an engineering change or a metal fix belongs to this layout. The shootdown unit grew
from 3,405 to 4,956 cells with the second fence slot of each core, the L1 TLB from
16,469 to 19,225 with the translation and slot marks of its held responses, the bank
from 30,079 to 31,596, the arbiter from 19,048 to 19,344 and the walkers from 26,216
to 26,476. Several slacks are smaller and several port path times and chains longer
than in release 1.3, which `dv/known_issues.txt` lists.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `gcr.f` and `gcr_sim.f` file lists, `include/gcr_defs.vh`, simulation models of the RAM macros in `macros/` |
| `dv/checkers/` | bound SystemVerilog checkers, listed in `dv/checkers.f`, and the test plan's cover points, listed in `dv/covers.f` |
| `dv/unit/` | unit testbenches |
| `dv/tb/`, `dv/refmodel/` | top-level C++ harness and the transaction-level reference model |
| `dv/spike/` | Spike cross-check |
| `dv/model/` | Murphi models |
| `dv/formal/` | SymbiYosys proof jobs and their property modules |
| `dv/gate/` | testbench of the run from unknown state on the synthesized netlist |
| `dv/mutants/` | mutation table and scripts (deliberate test bugs) |
| `doc/` | interface specification, microarchitecture with the test plan, design review, model checking, formal proofs, mutation table |
| `syn/` | constraints, layout configuration, the layout hooks and the sign-off report script |
| `tools/` | commands of the team's tools |
