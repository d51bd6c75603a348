# Goldcrest-TLB

Goldcrest-TLB is an address translation subsystem for RV64 cores in which every
structure that one domain could probe is keyed, partitioned or paced per domain.
Each core has an L1 instruction TLB and an L1 data TLB. Their misses go to a
shared four-bank L2 TLB with keyed set indexing and per-domain way masks, and
L2 misses go to a pool of page-table walkers with walk caches that read memory
over one AXI4 read master. The RTL is Verilog-2005 with bound SystemVerilog
checkers.

This is release 1.0. The `VERSION` register (offset 0x030) reads 0x00000100, and
`sw/gcr_regs.h` gives the same value as `GCR_VERSION_VALUE`. Every feature of the
specification is built. The figures that miss a target and the weaknesses that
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
  L1 miss, miss coalescing, a superpage array, and retry with a reservation for one
  retried MSHR, chosen by domain and then by MSHR, when a bank's miss table is full.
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
check, the mutation run, the tests, the coverage gate and the proofs in one
`make -k` call, so that they share the cores. The test command is `make test`.
The last run of `bash .ci/run` took 1,866 s on this 8-core machine, which other
jobs shared, as measured by `.ci/run`: 297 tests passed and 1 known, 10 proofs
passed, 43 mutation results passed, and the coverage gate passed.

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
| `make gate` | the layout point's synthesized netlist with the ASAP7 cell models: the top-level test `gate_smoke` (an APB access, a two-stage walk, an L2 hit and a fence) and a run from unknown state through reset that must leave every control output known; `make pnr` runs it last (outside CI) |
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
| L2 hit latency after the L1 miss, default size | 6 cycles | 6 cycles | `make test` (top/default/perf_l2_latency) |
| L2 lookups per cycle, eight cores, random L2-resident pages | at least 3.2 | 3.412 (default) | `make test` (top/default/perf_l2_throughput) |
| Address fence, acceptance to done, default size, six walks in flight | at most 32 cycles | 22 cycles | `make test` (top/default/fence_latency) |
| ASID- or VMID-wide fence, acceptance to done, default size, six walks in flight | at most 80 cycles | 68 cycles | `make test` (top/default/fence_latency) |
| Address and wide fences with all eight cores fencing in one cycle, default size | at most 32 and 80 cycles | up to 74 and 96 cycles (missed, listed in `dv/known_issues.txt`) | `make test` (top/default/fence_r10_all_cores) |
| Constant-time response time spread over walk-cache hit patterns, Sv39, Sv48, Sv39x4, Sv48x4 | 0 cycles | 0 cycles at min, default and mixed | `make test` (top/*/ct_spread_single, ct_spread_two_stage) |
| Line and branch coverage of `rtl/`, top-level tests at the default point and the RAM unit testbench | 90% lines, 90% branches | 92.7% lines (510 of 550), 97.7% branches (586 of 600), no exclusions | `make coverage` |
| Test-plan cover points hit | every one | 98 of 98 | `make coverage` |
| Proofs (SymbiYosys): `sdn` fence ports and done order (k-induction), `sdn_bound` fence done within its bound (bounded, depth 28), `miss` one walk per page and context and every waiter answered once, `l2oq` and `l1ret` nothing lost, doubled or reordered, `gcr_arb` bank grant within NDOMAINS-1 grants to other domains, `gcr_repl` and `gcr_l2bank_fill` no fill over another domain and none with an empty mask, `gcr_ctpace` paced response offered in its release cycle, `gcr_axi` one read per ID and every beat to its walker | every job passes | 10 of 10 pass (sizes, depths and run times in `doc/formal.rst`) | `make formal` |
| Mutants (deliberate test bugs, `doc/mutants.rst`) | every row killed or proved equivalent, at most two waived | 42 rows: 39 killed by their tests, m03 and m27 proved equivalent, m41 waived | `make mutants` |
| Gate-level checks of the layout point's netlist: `gate_smoke`, and control outputs known after reset from unknown state | pass | both pass | `make gate` (run by `make pnr`) |
| Cells at the default size | none | 1,156,475 cells, 179,015 registers | `make synth` |
| Worst slack at the default size, 320 MHz | 0 ps | +78 ps before buffering (index lane into an L1 MSHR; the reset input, -80 ps, is left to the reset tree), +22 ps by the layout estimate | `make timing` |
| Cells at the layout point | 40,000 for a whole-block layout | 184,711 cells (laid out unit by unit) | `make synth` |
| Worst slack at the layout point | 0 ps | +116 ps before buffering (index lane into an L1 MSHR), +32 ps by the layout estimate | `make timing` |
| Layout of every unit of the layout point, 320 MHz, WC and BC corners | setup and hold slack of at least 0 ps, no router DRC violation, every net routed, each routed netlist proved equal to its RTL | every unit meets: setup at least +324.2 ps, hold at least +15.5 ps, no DRC violation, every net routed, 10 of 10 netlists proved | `make pnr` |
| Chains of port paths from a register in one unit of the layout point to a register in another, WC | at most the period (3,125 ps), no wire or clock skew between units counted | every chain fits, the longest 2,227.3 ps (a bank's fill ready through the L2's fill arbiter into a bank) | `make pnr` |
| Index lane slack from the core port, 8 cores (default size) | 0 ps | +78 ps before buffering (moves by up to 220 ps between builds, listed in `dv/known_issues.txt`) | `make timing` (path lane) |
| Index lane slack from the core port, 16 cores (default size otherwise) | 0 ps | +82 ps before buffering (moves by up to 220 ps between builds, listed in `dv/known_issues.txt`), the whole design meets by 1 ps by the layout estimate | `make timing TIMING_POINTS=cores16` (path lane) |
| Index lanes alone, 8 and 16 cores | 0 ps | +365 ps and +381 ps before buffering, +419 ps and +396 ps by the layout estimate | `make timing-lane` |
| Period for which the lanes alone are built for speed, 8 and 16 cores | at most 3,125 ps | 1,340 ps and 1,375 ps | `make timing-lane` |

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

| Unit | Default size | Layout point | Worst path at the default size (start to end, depth) |
|---|---|---|---|
| reset input | -80 | +548 | `rst` to `g_l1.u_l1tlb.hold_reg`, 39 |
| `gcr_top` (output ports) | +756 | +1,061 | `s_xlat_domain` to `s_xlat_ready`, 17 |
| `gcr_idx` | +1,522 | +1,849 | `s_entropy_valid` to `u_idx.key_reg`, 9 |
| `gcr_arb` | +450 | +1,197 | `g_l1.u_l1tlb.mshr_domain_reg` to `u_arb.g_grant.mshr_last_reg`, 37 |
| `gcr_l1tlb` | +78 | +116 | `s_xlat_domain` to `g_l1.u_l1tlb.mshr_bank_reg`, 31 |
| `gcr_l2tlb` (fill arbiter, superpage write register) | +1,198 | +1,228 | `u_sdn.bc_domains_reg` to `u_l2tlb.sp_wr_kind_reg`, 22 |
| `gcr_l2bank` | +314 | +621 | `u_l2tlb.u_walloc.pick_domain_reg` to `u_l2tlb.g_bank.u_bank.u_mt.state_reg`, 33 |
| `gcr_l2sp` | +547 | +1,197 | `u_l2tlb.sp_wr_domain_reg` to `u_l2tlb.u_sp.entry_reg`, 29 |
| `gcr_walloc` | +471 | +992 | `u_l2tlb.u_walloc.pick_domain_reg` to `u_l2tlb.u_walloc.entry_mask_reg`, 28 |
| `gcr_walkers` | none | none | no end point of its own |
| `gcr_walk` | +1,106 | +1,066 | `u_walkers.u_axi.rbuf_data_reg` to `u_walkers.g_walker.u_walk.rd_addr_reg`, 22 |
| `gcr_pwc` | +543 | +1,478 | `u_walkers.g_walker.u_walk.stale_reg` to `u_walkers.u_spwc.ins_ptr_reg`, 26 |
| `gcr_axi` | +1,555 | +1,776 | `u_walkers.g_walker.u_walk.state_reg` to `u_walkers.u_axi.u_ar_rr.above_reg`, 15 |
| `gcr_sdn` | +676 | +897 | `u_idx.key_valid_reg` to `u_sdn.u_ops.stage_set_reg`, 31 |
| `gcr_csr` | +1,382 | +1,429 | `s_apb_paddr` to `u_csr.rdata_reg`, 15 |
| `gcr_ctpace` | +421 | +728 | `s_xlat_satp_mode` to `g_l1.u_l1tlb.u_pace.remain_reg`, 28 |

The table is from one `make timing` run of the released RTL. Every unit meets
320 MHz before buffering at both points. The reset input misses by 80 ps at the
default size, which is left to the reset tree that layout builds. The layout
estimate meets the clock with 22 ps to spare at the default size and 32 ps at the
layout point.

The index lane runs from the core request fields through the key table choice, the
two keyed rounds and the fold into the bank, set and key generation registers of the
L1 MSHRs, and it is the tightest unit path at both points (+78 ps and +116 ps). Its
domain decode is kept as a net for each group of 16 key bits, but in the whole
design the synthesis tool still builds the decode in levels, and the lane's slack
has moved by up to 220 ps between builds with its RTL unchanged: it missed by 51 ps
at the layout point and by 138 ps at sixteen cores in two earlier builds
(`dv/known_issues.txt`). Built alone, the lanes meet 320 MHz before buffering by
365 ps at eight cores and 381 ps at sixteen, and with the period left free the
synthesis tool builds them for 1,340 ps and 1,375 ps (`make timing-lane`). At
sixteen cores (`make timing TIMING_POINTS=cores16`) the lane meets the clock by
82 ps and the bank by 220 ps, the tightest unit path is the arbiter's return register
into the L1 CAM's referenced bits (+12 ps), and the reset input misses by 136 ps.

The superpage array's fill is registered in `gcr_l2tlb` and written a cycle after the
bank's S3, so its worst path starts at that register; before, a path from a bank's
S3 context through the fill checks and the write's compare into an entry missed by
84 ps. The miss table's two round robins for a reservation (over domains, and over
the recorded sources of each domain) run side by side, and the domain's grant picks
the source; run in series they missed by 137 ps at the default size.

The walker allocator picks a domain a cycle ahead of its bank and entry,
so that no path runs from one bank's miss table through the allocator into another's,
and a walk starts one cycle later than it did. No layout of the default size was run.

### Layout by unit

The layout point (2 cores, a 512-entry L2, every other parameter at its minimum) is
184,711 cells as one block, far above the 40,000 of a whole-block layout, so it is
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

Each unit below was laid out by `make pnr`. Cells are the standard cells after layout
(tap cells and the buffers of the flow included, fill cells not), area is that of
the standard cells and macros in um2, slack is in ps, and routed nets count the nets
of two or more pins that have wires.

| Unit | Copies | Cells | Macros | Area | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Routed nets | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `idx` | 1 | 7,689 | 0 | 895.1 | +324.2 | +35.8 | +1,127.5 | +35.1 | 0 | 7,512 of 7,512 | proved |
| `arb` | 1 | 17,521 | 0 | 1,807.7 | +712.0 | +15.5 | +1,314.6 | +25.6 | 0 | 18,467 of 18,467 | proved |
| `sdn` | 1 | 3,207 | 0 | 378.0 | +1,514.5 | +17.4 | +1,707.4 | +30.1 | 0 | 3,161 of 3,161 | proved |
| `l1tlb` | 4 | 14,844 | 0 | 1,837.0 | +1,094.3 | +30.9 | +1,499.2 | +27.7 | 0 | 14,684 of 14,684 | proved |
| `l2tlb` (own logic) | 1 | 3,837 | 0 | 276.9 | +1,368.1 | +41.4 | +1,627.6 | +31.5 | 0 | 3,049 of 3,049 | proved |
| `l2bank` | 4 | 25,154 | 12 | 3,699.8 | +1,228.8 | +47.7 | +1,565.2 | +34.2 | 0 | 24,556 of 24,556 | proved |
| `l2sp` | 1 | 26,287 | 0 | 3,192.1 | +1,085.9 | +43.8 | +1,504.7 | +36.0 | 0 | 25,703 of 25,703 | proved |
| `walloc` | 1 | 20,434 | 0 | 1,638.3 | +575.3 | +74.4 | +1,244.3 | +35.1 | 0 | 22,908 of 22,908 | proved |
| `walkers` | 1 | 19,596 | 0 | 2,585.4 | +1,578.5 | +39.4 | +1,722.9 | +33.7 | 0 | 19,092 of 19,092 | proved |
| `csr` | 1 | 17,289 | 0 | 2,202.0 | +1,782.9 | +33.7 | +1,828.6 | +30.9 | 0 | 17,231 of 17,231 | proved |

The worst port path times of each unit at the slow corner, in ps, from the same run
(the input time runs from the input port to the capturing register and includes its
setup time, the output time from the clock to the output port):

| Unit | Input to register | Register to output | Input to output |
|---|---|---|---|
| `idx` | 720.2 | 1,744.7 | 1,550.8 |
| `arb` | 1,662.6 | 1,111.9 | 1,163.0 |
| `sdn` | 764.8 | 756.4 | 360.5 |
| `l1tlb` | 1,333.1 | 1,069.1 | 780.7 |
| `l2tlb` (own logic) | 448.6 | 558.3 | 506.9 |
| `l2bank` | 1,113.2 | 1,149.3 | 646.2 |
| `l2sp` | 1,341.3 | 1,064.2 | 789.1 |
| `walloc` | 1,287.0 | 1,619.9 | 1,299.7 |
| `walkers` | 915.9 | 685.0 | 296.5 |
| `csr` | 672.9 | 414.9 | 92.1 |

Every chain between units fits the 3,125 ps period. The report found chains into
7,736 unit inputs, and the longest takes 2,227.3 ps, which leaves 897.7 ps for the
wires and the clock skew between the units that it does not count. The table gives the
longest chain from a register of each unit, with its port path times in ps.

| From (register to output) | Through (input to output) | To (input to register) | Chain |
|---|---|---|---|
| `l2bank` `fill_ready` 738.2 | `l2tlb` to `fill_entry` 479.6 | `l2bank` `fill_entry` 1,009.5 | 2,227.3 |
| `l1tlb` `m_rsp_release` 798.7 | `arb` to `s_l1rsp_ready` 514.0 | `l1tlb` `m_rsp_ready` 784.2 | 2,096.9 |
| `sdn` `mop_valid` 459.2 | `l2bank` to `fill_ready` 126.3, `l2tlb` to `fill_entry` 479.0 | `l2bank` `fill_entry` 1,009.5 | 2,074.0 |
| `walkers` `m_wres_valid` 539.2 | `l2tlb` to `fill_entry` 366.7 | `l2bank` `fill_entry` 1,009.5 | 1,915.4 |
| `walloc` `grant_entry` 1,619.9 | none | `l2bank` `walk_grant_entry` 146.5 | 1,766.4 |
| `idx` `fence_set` 1,744.7 | none | `sdn` `lane_set` 13.8 | 1,758.5 |
| `arb` `m_bank_req` 285.2 | `l2bank` to `sp_cmp_vmid` 94.8 | `l2sp` `cmp_vmid` 1,292.4 | 1,672.4 |
| `l2tlb` `fill_entry` 510.3 | none | `l2bank` `fill_entry` 1,009.5 | 1,519.8 |
| `csr` `quota` 294.3 | none | `l1tlb` `quota` 1,029.2 | 1,323.5 |
| `l2sp` `wr_full` 1,034.6 | `l2tlb` to `stat_drop_domain` 201.9 | `csr` `stat_drop_domain` 31.3 | 1,267.8 |

The granted entry of the walker allocator is the latest output of any unit, but it
drives only the walk grant inputs of the banks, which reach a register in 146.5 ps.
The allocator has no net to the arbiter. Each L2 bank holds its 32 x 508-bit set
array in twelve 32 x 46 macros, 741.7 um2 of the bank's 3,699.8 um2.

No path fails at either corner within a unit. The smallest setup slack is that of the
index unit at the slow corner (+324.2 ps) and the smallest hold slack that of the
arbiter at the slow corner (+15.5 ps). The equivalence checker proved every routed
netlist in mode replace with registers free (not paired one to one), the RTL's unknown
values not taken as don't-cares, and the L2's banks, superpage array and walker
allocator compared at their pins. `make pnr` then runs `make gate` on the whole layout
point's synthesized netlist, and both of its checks passed. With 3 units at once on 1
core each, `make pnr` took 25 minutes on this 8-core machine, which other jobs shared.
The bank was laid out again (`make pnr-l2bank`, then the report) after the last change
to the miss table, and its rows and chains are from that run. `make gate` ran on the
netlist of that RTL.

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
