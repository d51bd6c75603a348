Design review
=============

The microarchitecture was reviewed before design work by reviewers who had
no part in the plan and worked only from the requirements and the plan. Each
finding below came with a failing case and was fixed in the plan. A second
review of the plan added R14 to R19. Rows from R20 on are faults found in the
RTL after those reviews. The last column names the test or run
that covers each finding.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Two cores miss on one page in the same cycle with different access types. A walk that checked only the first requester's access gave the second a wrong fault or a wrong translation. Same with privilege, SUM, MXR, HLVX and a shared bus error.
     - high
     - The walk result does not depend on the requester. The walker faults only for causes common to every access, and each L1 checks its own request on every L2 response.
     - top-level test same_page_mixed
   * - R2
     - A walk result handed to a bank before a fence was written after the bank's probe had passed its set, and the superpage array served new lookups from an old entry. A translation from before the fence survived ``done``.
     - high
     - A walker keeps its result under its stale mark until the fill enters S1. The superpage array is cleared in A+1, and fills in flight are checked against the fence when they write.
     - ``make model`` runs bank_pipe and cex_r2_fill; top-level tests fence_r2_superpage_fill and fence_c4_valid_s3
   * - R3
     - A stale walker's walk-cache insert was granted after the invalidation, and the restarted walk used the old non-leaf PTE.
     - high
     - A stale mark cancels pending inserts, and an insert granted in the invalidation cycle is checked against the filter.
     - ``make model`` runs fence_msg and cex_r3_insert; walker unit testbench (insert granted in the fence cycle); top-level tests fence_r3_insert_a1, fence_c3_insert and fence_c5_walk_cache
   * - R4
     - An L2 response that reached an L1 in the invalidation cycle was filled after the compare, and its MSHR was marked only a cycle later.
     - high
     - A response arriving in the invalidation cycle counts as stale: it is discarded and the request re-sent.
     - ``make model`` runs cex_r4_response; L1 unit testbench (response one cycle before, in and after the flush); top-level tests fence_r4_response_a1 and fence_c2_hit_a1
   * - R5
     - A fill with many waiters needed output room for all of them and never issued, and one core holding its response channel stalled a bank for every domain.
     - high
     - One output entry per op with a waiter vector, delivered one response per L1 per cycle. Every L2 response has a reserved place in its L1.
     - top-level tests many_waiters and rsp_hold
   * - R6
     - Fences every 23 cycles marked every walk stale before its first read returned, so no walk ever finished.
     - high
     - Only walks whose context matches are marked, and a walk restarted too often holds the fence ports until it completes (see R19).
     - ``make model`` progress runs; top-level tests fence_r6_progress and fence_restart_bound
   * - R7
     - Constant-time responses released at the walker collided on the fill path and were delayed by other domains' scans and fills.
     - high
     - The release is anchored at the core port with the deadline counted from acceptance; the walker only issues the full read count.
     - top-level tests ct_traffic, ct_spread_single, ct_spread_two_stage and ct_release_collision; the L1 checker asserts the release cycle
   * - R8
     - The L2 fell to about 3.0 lookups per cycle because the MSHR loop took eight cycles.
     - high
     - Index computed in cycle 0, one L2 request per MSHR, MSHR reusable when its response arrives; a six-cycle loop.
     - top-level tests perf_l2_throughput and perf_l2_latency
   * - R9
     - A guest superpage mapped through 4 KiB G-stage pages left up to 512 entries in keyed-random sets, and an address fence probed only one of them.
     - high
     - Fractured, kind and domain flops per entry; HFENCE.VVMA by address clears fractured VS entries, HFENCE.GVMA by address clears kind VS. Entries keep the first-stage leaf size.
     - top-level test fence_r9_fractured
   * - R10
     - Fences from several cores ran one after another and missed their latency targets.
     - medium
     - Wide fences join a running scan, address probes go ahead of scan reads, and domain flushes take one cycle.
     - top-level tests fence_r10_all_cores (each fence's latency) and fence_latency
   * - R11
     - With the miss table full, one domain's retries starved another domain.
     - high
     - Refused domains are recorded, a freed entry is reserved for the next one in round-robin order, and only that domain is woken.
     - top-level test walker_saturation at the minimum, default and mixed points, with the cover points of a full miss table, a retry and a reservation hit at the default point (make coverage); L2 unit testbench (full table, retry, wake-up, pass-on)
   * - R12
     - Lowering an L1 quota freed nothing, so a domain that had filled an L1 kept another out of it.
     - medium
     - A quota write that lowers a domain's quota flushes that domain from every L1.
     - L1 unit testbench (domain flush and lowered quota); top-level test part_quota_flush
   * - R13
     - The searched arrays exceed 4,096 bits but cannot be macros, and the layout point at default sizes was several times the cell budget.
     - medium
     - Searched arrays stay in flops, ``SP_ENTRIES`` and ``PWC_ENTRIES`` are parameters, and the layout point uses minimum sizes.
     - ``make synth`` cell counts in the README
   * - R14
     - HFENCE.GVMA with an address and no VMID could not compute the set of a kind G entry, whose index includes the VMID, and a V=0 request indexed with whatever VMID hgatp held, so an SFENCE.VMA probe looked in another set.
     - high
     - V=0 requests and SFENCE.VMA probes index with VMID 0. HFENCE.GVMA with an address but no VMID clears kinds VS and G through their flops.
     - index unit testbench (VMID 0 for V=0 lanes); L2 unit testbench (one-cycle clears); top-level test fence_r9_fractured
   * - R15
     - A constant-time response waiting in the return buffer for its deadline had no MSHR left to mark stale, so a fence accepted meanwhile did not stop it.
     - high
     - A fence marks held responses whose release cycle has not come; they are re-sent with their original release cycle.
     - top-level test ct_fence; L1 unit testbench (fence re-send of a held response)
   * - R16
     - A final G-stage fault hid a first-stage permission fault, so guest user code could reach a device that the guest kernel had mapped supervisor-only.
     - high
     - When the final G-stage translation faults, the walk returns the first-stage leaf bits and the L1 checks them first.
     - L1 unit testbench (guest-page fault with first-stage bits); top-level test vs_faults
   * - R17
     - A miss-table wake-up could pass the retry response on its way to the L1, and the request then waited for a wake-up that had already gone.
     - high
     - An MSHR latches a wake-up for its bank and domain while its request is in flight and re-sends at once on the retry. A lapsed reservation counts as a new free.
     - L1 unit testbench (retry and wake-up in both orders); L2 unit testbench (pass-on of a reservation)
   * - R18
     - The walk caches had no per-domain partition, so one domain could evict another's entries and time its walks.
     - high
     - Each domain has a quota in each walk cache, and an insert replaces only the domain's own entries.
     - walker unit testbench with the walk-cache checker (quota, no foreign eviction)
   * - R19
     - Holding every fence behind restarted walks missed the fence latency targets and still allowed one core's fences to starve another core's walk.
     - high
     - Fences start at once; a marked request accepts a response from a walk that began after the latest matching fence; a walk restarted twice, or a request whose response was discarded twice, holds the fence ports until it is answered.
     - ``make model`` runs fence_msg_b (one page), fence_msg_b_pages (two pages, one walker), bank_pipe_b and the latency runs; top-level tests fence_c6_starve, fence_restart_bound and fence_latency
   * - R20
     - An L1 MSHR marked by a fence discarded every L2 response, including the fill of a walk that began after the fence, which R19 and the interface specification say it accepts. Nothing stale was returned, but such a request was always sent again and its progress rested on the discard hold.
     - low
     - Each bank stamps a fill with the count of fence broadcasts before its S1 cycle, modulo 64, and the stamp travels with the response. A marked MSHR keeps the count that follows its last mark and accepts a fill whose stamp is not behind it. Because a response takes at most 32 cycles from S1 to the L1, an MSHR whose mark is 32 broadcasts old accepts any fill.
     - L1 unit testbench (fills around one and two marks, unrelated fences over and past the count range, a paced request); L2 unit testbench (stamp of every fill, two waiters after 70 broadcasts); top-level test fence_fresh_fill at the minimum, default and mixed points
   * - R21
     - The L1 raised the walk-fault and overrun events a cycle after the response arrived or was first offered, and the register file registered them again, so the ``WFAULT`` and ``OVERRUN`` counters trailed the counter delay rule by a cycle, and the interface specification did not say which cycle was the event.
     - low
     - The specification names the event cycles (the cycle the L1 takes the faulting response, and the cycle the late response leaves the core port). The L1 raises the overrun in the cycle after a late release is taken, and the register file takes both L1 events without its input register.
     - register file unit testbench and counter checker (two-cycle path of the L1 events); L1 unit testbench and checker (overrun after the late response is taken); top-level test count_timing at the minimum, default and mixed points
   * - R22
     - A walk that a fence marked while its walk-cache lookup was pending waited for the lookup's answer before it began again, so it could begin in the third cycle after the fence's broadcast instead of the second, which the restart rule of the interface specification (Latency and progress) does not allow.
     - low
     - A marked walk no longer waits for its walk-cache answer before it begins again.
     - walk checker (restart timing with and without a read outstanding, walk hold after two restarts); top-level test fence_restart_bound at the minimum, default and mixed points
   * - R23
     - A freed miss-table entry was reserved for a domain, and any miss of that domain could take it, a new one included. With more MSHRs than miss entries, one MSHR could lose the entry to other MSHRs of its domain again and again, so a retried request had no response-time bound.
     - medium
     - The bank records the retried sources with their domains and reserves a freed entry for the next domain in round robin and, within it, for the next recorded source. Only that source takes the entry, and the reservation holds until its lookup returns, or passes on at once when that lookup hits or joins a walk. The interface specification (Latency and progress) gives the bound ``TR``.
     - miss-table checker (a reserved entry is taken only by its holder, at most one per source, turns of other domains and sources bounded for every recorded source); L2 unit testbench (order of service by domain and source, a new miss racing a reservation, a pass-on to the next source); L1 unit testbench (four retries in a row, each re-sent on its wake-up); top-level tests count_retry, walker_saturation, random_traffic and fence_random at the default and mixed points
   * - R24
     - Core 1 holds an L1 hit of domain 1 by keeping ``s_xlat_rsp_ready`` low, and core 0 sends a FENCE of domain 0 with ``domain_only`` set. Each L1 marked every response that it held at any broadcast and the shootdown unit waited for the OR of every L1's drain flag, so core 0 got no ``done`` until core 1 took its response. One core could hold the fences of every other core and domain without bound, and the wait was a channel from one domain into another's fence latency.
     - high
     - Each held response keeps the translation that it carries and is marked only for the slot of a broadcast that matches it, as an entry of that translation would match. The L1 sends one drain bit per slot, and each slot completes on its own column. The interface specification (Latency and progress) gives the matching rule.
     - top-level tests fence_drain_other, fence_drain_return, fence_drain_own, fence_drain_page, fence_drain_global, fence_drain_bare, fence_drain_inval, fence_drain_match, fence_drain_match_other and fence_drain_beside at the minimum, default and mixed points; L1 and shootdown checkers (drain bit per slot against the matching rule); L1 and shootdown unit testbenches
   * - R25
     - Domain 1 is paced with deadline 700. Core 1's load is walked and held for its release cycle, two matching FENCEs fetch it again, and its MSHR has discarded two responses, so the discard hold closes the fence ports. Core 1 then keeps ``s_xlat_rsp_ready`` low in the release cycle and after it. The MSHR held the release until the core took it and raised the hold all that time, so core 0's FENCE of domain 0 waited for core 1's channel without bound. A release kept off the port by an untaken response was also still fetched again by a matching fence, so whether a fence restarted a walk and closed the ports again depended on the channel as well. And while any core held a response that a running operation matched, every bank dropped the fills that the operation's filter matched, so other cores' refills of matching pages walked again for as long as that core held its channel.
     - high
     - A paced request is answered in its release cycle: its MSHR stops raising the discard hold there, taken or not, and from that cycle a matching fence counts the release in its slot's drain instead of fetching it again. A slot's fill check ends once its own probes, scan reads and settling cycles are done, whatever it still waits for. The interface specification (Fences, Latency and progress, Constant-time mode) states the three rules.
     - top-level tests discard_hold_rsp_held, discard_hold_port_busy, fence_drain_release_due, discard_hold_random and fill_beside_held_drain at the minimum and default points; L1 checker (hold and drain models against the release cycle); shootdown checker (fill check window)
   * - R26
     - Domain 1 is paced with deadline 1,000 and core 0 keeps ``s_xlat_rsp_ready`` high. In the cycle before a paced load's release cycle, a fetch that hit the L2 and a data L1 hit are both ready, and the core port offers the fetch, which the core takes. The data L1 took its hit, which the merge had passed over, as refused by the core and kept it on offer ahead of its due release, so the release left one cycle late and counted as an overrun. Separately, with two releases of one L1 in consecutive cycles and the port holding the other L1's refused response in the first, the first release, shown while the port was blocked, still went ahead of the second in the second cycle, so both left late.
     - high
     - The merge tells each L1 when the core port offers its response (``m_rsp_offered``), and an L1 keeps a response ahead of a due release only when the core port offered it and the core did not take it. A release shown and still not taken is past its cycle, so a release that falls due next goes ahead of it.
     - top-level tests ct_release_merge, ct_release_merge_held, ct_release_merge_fetch, ct_release_merge_random and ct_release_back_to_back at the minimum, default and mixed points; L1, return-path and arbiter checkers (hold only on an offer the core refused, release at the core port in its cycle, the merge's offer); L1 and arbiter unit testbenches; proofs gcr_ctpace, gcr_arb and l1ret

Svnapot
-------

The Svnapot change of release 1.1 was reviewed before its RTL was written by a
reviewer who had no part in the plan and read the requirements, the plan and
the release 1.0 interface and microarchitecture documents.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - 64 KiB translations were kept only in the superpage array. At the maximum size one domain's 16 MiB mapped with 64 KiB PTEs needs 256 superpage entries against 128, so half its L2 lookups walk, where the same memory mapped with 4 KiB PTEs hits in the 8,192-entry set array. At the layout point a domain with one way has four superpage entries.
     - medium
     - A 64 KiB translation is filled into the set array as the walked 4 KiB page, marked NAPOT in a flop of its own, and an L2 hit on it returns the 64 KiB size to the L1. The superpage array keeps 2 MiB and up. Every fence with an address also clears the marked entries of its kinds in one cycle, because a marked entry stands for its whole range.
     - top-level tests napot_l2_reach (footprint larger than the superpage array, L2 hit rate) and napot_fence_page (one page of a range fenced while other pages sit as marked entries in other sets, every fence type with and without domain-only)
   * - N2
     - A NAPOT first-stage leaf over 4 KiB G-stage pages: the L1 recorded a 64 KiB first-stage size and the set array 4 KiB, so after HFENCE.VVMA of page X the L1 lost page Y while the L2 kept it. A checker written from the interface specification flagged a fence violation that the privileged specification allows.
     - medium
     - An effective 4 KiB entry whose first-stage leaf is a NAPOT PTE stands for its own page and is recorded with a first-stage size of 4 KiB in the L1 and the L2 alike. The interface specification (Fences, Matching) states the rule and that removing more is allowed.
     - top-level test napot_n2 (HFENCE.VVMA of one page, then lookups of the other fifteen, checked against the reference model)

Hardware A/D update
-------------------

The Svadu change of release 1.2 was reviewed before its RTL was written by a
reviewer who had no part in the plan and read the requirements, the whole plan
and the release 1.1 interface specification.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Updates were retried without bound (a lost monitor back to the exclusive read, a changed PTE back to the root). A domain whose kernel keeps storing to six of its PTEs held all six walkers, so other domains' walks waited forever and their constant-time responses overran, and a fence of that context waited on a restarted walk that never ended, which hung every fence port.
     - high
     - A changed PTE is checked as the PTE of its level and the update goes on only if it is still a leaf that passes. A second change or lost monitor abandons the walk: nothing is filled, the walker and the miss-table entry are freed and the L1 re-sends the request as a forced walk. A walk is bounded by its reads plus two exclusive pairs per update, and no fence waits on an abandoned update.
     - top-level test svadu_retry (PTE written between every exclusive read and write of one domain's walks, monitors dropped, another domain's walk latency bounded, a fence of the first domain completing); walker unit testbench and walker checker (pairs per update, retry on the second change); formal job walk_ad; Murphi model ad_write (make model: at most two pairs per update, no fence or other domain's walk held by a retried update)
   * - A2
     - A fill was dropped only under a strictly larger entry and replaced one of equal size. A 64 KiB fill over a cached 4 KiB entry of another PTE (a remapped range, or a range whose sixteen PTEs differ) was written beside it, and a lookup of that page matched both CAM entries and returned the OR of two PPNs, with both enables zero.
     - high
     - Every structure keeps its overlap compare under the larger size and the newest fill wins: it clears every overlapping entry of its domain and writes itself, with the overlap vector as the clear vector in the same cycle.
     - top-level tests svadu_newest_fill (a D=0 entry in the L1, the set array and the superpage array replaced by the D=1 fill) and the release 1.1 mixed-range tests under the no-two-match assertions; formal job l1cam; L1 and L2 unit testbenches
   * - A3
     - In constant-time mode an ordinary walk followed by a forced walk issued the full read count twice. With a deadline sized for one walk plus the exclusive pairs, a page with A clear answered about 4,800 cycles after its release at 200-cycle memory, so the spread across A/D states was not zero.
     - high
     - The L2 miss of a constant-time domain's request with an enable set walks privately and updates in its first walk. The deadline budget is one full-count walk plus the mode's exclusive pairs (one single-stage, six or seven two-stage).
     - top-level test svadu_ct (spread across A/D states and walk-cache hit patterns for every translation mode with the enables set, deadline from the budget)
   * - A4
     - The exclusive monitor guards only the written PTE. After HFENCE.GVMA write-protects a guest page-table page, or after software unlinks and copies a page-table page behind SFENCE.VMA, an A/D write issued before the fence landed after ``done``.
     - high
     - A fence's ``done`` waits for every A/D write issued by a walker that it marks stale until its B response. The 32- and 80-cycle targets are measured with reading walks in flight as before, and a fence that meets a write in flight is measured and listed with its figure and this reason.
     - top-level test svadu_fence_write (HFENCE.GVMA and SFENCE.VMA accepted while an A/D write is outstanding, ``done`` after its B response, latency reported, fences placed around the write's AW handshake); fence_latency and svadu_perf; shootdown unit testbench; Murphi model ad_write (make model: no write of a marked walk lands after ``done``)

Sv57 and detached work
----------------------

The two faults below were found in release 1.2 while release 1.3 was being
planned, and release 1.3 fixes both.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A kind G store under Sv57x4 to GPA 0x0010_0000_0000_3000, whose G-stage leaf lacks W, takes a guest-page fault. The walk result kept a 38-bit GPA page, the response GPA port was 50 bits wide and the fault queue kept GPA bits 49:32, so the core and the queue both saw 0x3000. Release 1.2 already cut every VS-stage GPA at or above 2^50 in the same way.
     - high
     - The response GPA and the fault-queue GPA registers hold 64 bits, and the walk result carries a 47-bit GPA page. The out-of-range GPA of a kind G request is reported as the request carried it. The interface specification (Walk faults) gives the width of each reported GPA.
     - top-level test gpa_wide
   * - S2
     - VMID 5 runs Sv48x4 at root R1 with a kind G walk in flight and a second miss of the VMID queued in the miss table. Software switches hgatp to Sv57x4 at root R2, keeping VMID 5, and issues HFENCE.GVMA for VMID 5. The marked walker restarts from R1, the queued entry later walks R1, and the marked MSHR re-sends its old request. After ``done`` their fills land under VMID 5, and a request of the new context hits them or joins the old walk, so it is translated through R1. The same happens when satp or vsatp changes mode or root and keeps its ASID.
     - high
     - The miss table compares the whole context (kind, page, ASID, VMID, domain, gmxr, both modes and both root PPNs), so no request joins a walk of another context. In A+1 the fence detaches every walker that it marks, every queued or walking miss-table entry, every bank-pipeline lookup and every request waiting at a bank's input of a context that it matches, and every MSHR that it marks, whose request is detached from the mark cycle on even while it waits for its grant. Detached work answers its own waiters and fills nothing, a detached walk reads every level from its own root without the walk caches, and a re-send from a detached MSHR walks privately and never hits the L2. The interface specification (Fences, Latency and progress) gives the rule.
     - top-level tests detach_satp, detach_vsatp, detach_hgatp and detach_random; Murphi model fence_msg with a context change at the fence (``make model``)

Svinval
-------

The findings below were raised against the Svinval design of release 1.4
before its RTL was written, and each is answered in the interface
specification or the microarchitecture.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A batch of INVALs that matches walks in flight restarts them, and the second restart of a walk closes the fence ports until that walk hands its result over. The core's next INVAL and its ORDER wait behind that walk hold, so the batch took up to one walk longer than its figure, and the specification gave no bound for it.
     - medium
     - The interface specification (Fences, Latency and progress) bounds the stretch. Every walk hold caused by the walks in flight at the batch's first broadcast ends within ``2 * (N + 1) * Tr + Tf`` cycles of that broadcast, which is less than ``Tw(N) + Tf``. The batch figures are given with six walks in flight that the batch does not match.
     - top-level tests svinval_v1 (a batch of one ASID with matching walks in flight, the ORDER's ``done`` within the bound) and svinval_perf (the batch figures with six non-matching walks in flight)
   * - V2
     - The fill compare against the slot filters was moved one stage ahead of the write to shorten the path from the doubled filters. An INVAL broadcast between the compare and the write then missed the fill, and a set-array or superpage entry that the INVAL covers survived the ``done`` of its core's ORDER.
     - high
     - Fills are compared against the filters of every running slot in the stage in which they write: S3 for the set array, and S3 for the superpage array together with a check of the broadcast of the following cycle, in which the array writes.
     - top-level test svinval_fill_sweep (set-array and superpage fills in each stage of the bank pipeline when a covering INVAL is broadcast, swept cycle by cycle, no hit after the ORDER's ``done``); L2 unit testbench (the same sweep at the bank)
   * - V3
     - A slot waited only for the A/D writes of the walkers that its own operation had marked. A walker marked by one core's INVAL is not marked again by another core's matching FENCE, so its write, held by the slave, landed after the FENCE's ``done``.
     - high
     - Every FENCE and INVAL waits, from its broadcast, for the outstanding A/D writes of every walker that any operation has marked. No operation is complete in a cycle in which such a write is outstanding.
     - top-level test svinval_v3 (a marked walker's A/D write held by the slave while one core's INVAL and another core's matching FENCE run, the FENCE's ``done`` after the write's B response)
   * - V4
     - Address probes took S1 ahead of scan reads, as in release 1.3. A core that keeps both slots full of address INVALs keeps a probe queued almost every cycle, so another core's ASID-wide FENCE waited for its scan pass without bound.
     - high
     - While the scan of a bank has members, probes and scan reads take its S1 in turn whenever both are offered, through a turn bit per bank. A bank without scan members issues probes back to back, so an operation that only probes keeps the 32-cycle figure.
     - top-level test svinval_v4 (one core keeping both slots full of address INVALs while another core's ASID-wide FENCE is done within 144 cycles and an address FENCE within 64; the same with two cores sending address FENCEs back to back)
   * - V5
     - Two slots per core double the operations that can be accepted when a hold closes the fence ports, and the alternation lets a scan pass take twice the S1 cycles. The bounds that counted one fence per core (the wait of a lookup behind fence work, ``Tb`` and the response times built on it, the fence allowance of the constant-time budget) no longer held.
     - high
     - The interface specification (Latency and progress, Constant-time mode) restates the wait behind fence work as ``Tf = 4 * S + NCORES * (2 * NDOMAINS + 3) + 16`` (552 cycles at the default size, 344 before), ``Tb`` as ``(4 * NCORES + NWALKERS) * Tf`` (20,976 cycles, 13,072 before) and the fence allowance of the constant-time budget as ``2 * Tf`` (1,104 cycles, 688 before). A bank's lookup-starvation count counts a fill from the cycle its walker offers the result. It first counted only fills that the fill arbiter had granted, and the arbiter grants none to a bank whose S1 a maintenance op holds, so a fill behind a scan that wide INVALs from seven cores kept joining waited up to 16,250 cycles at the default size.
     - top-level tests svinval_v5 (every core keeping both slots full while lookups wait, each lookup in S1 within ``Tf`` of reaching its bank) and ct_spread_svinval (paced walks beside another domain's batches, with the deadline at the restated budget, spread 0 at the minimum, default and mixed sizes)
