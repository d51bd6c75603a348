Formal proofs
=============

Each proof job is a SymbiYosys file in ``dv/formal``, and the wrapper and
property modules that it reads sit beside it. ``make formal`` runs every job
in its own folder under ``build/formal`` and passes a job only when SymbiYosys
ends with ``DONE (PASS, rc=0)``. An error, a time-out, a failed base case or an
induction that does not close is a failure. Yosys reads the RTL with
``read_slang``, and its proofs take immediate assertions only, so every
property proved here is also written as a concurrent assertion in the bound
checkers and runs in simulation in ``make test``.

A wrapper drives every input of the unit freely and asserts reset in the first
cycle. Where the unit relies on a neighbour, the wrapper assumes only what the
interface specification or the architecture document requires of that
neighbour, and a comment beside each assumption names the rule. Parts of a
unit that a property does not depend on may be left free (their outputs take
any value in every cycle), which only adds behaviour.

All thirteen jobs passed on the release 1.3 RTL in one run of the CI targets.
The run times in the tables are older. They are wall-clock seconds per job as
``make -j2 formal`` reported them, two jobs at a time on a shared machine, in
a run of the twelve jobs of release 1.2 that took 297 seconds. In that run ``walk_ad`` failed on the fault described under Hardware
A/D update, and its time is from the later run of every job inside the full CI
targets, where all twelve passed. The ``miss_detach`` time is from its first
run, alone.

The three jobs that read the per-core merge or the L1 return path
(``gcr_arb``, ``gcr_ctpace`` and ``l1ret``) were run again on the RTL of
commit 3712736, one at a time, and their times in the tables are from that
run. All three pass.

With the Yosys of this release, a job whose ``abc pdr`` engine finds a
counterexample ends with ``DONE (FAIL, rc=2)`` and writes its trace to
``engine_0/trace.vcd`` in the job's folder.

Arbitration, partitioning, pacing and the AXI master
----------------------------------------------------

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Size
     - Proof
     - Time (s)
     - Result
   * - Per bank, a domain with a request waiting sees at most ``NDOMAINS - 1`` grants to other domains before its own, and an MSHR at most ``4 * NCORES - 1`` grants to other MSHRs of its domain
     - ``gcr_arb``
     - ``NCORES`` 1 (4 MSHRs), ``NDOMAINS`` 4, four banks
     - induction (abc pdr)
     - 22
     - pass
   * - A granted request reaches its bank's input register whole in the next cycle, access fields included
     - ``gcr_arb``
     - as above
     - induction (abc pdr)
     - (same job)
     - pass
   * - The merge offers at most one L1 response of a core at the core port, only a valid one, and shows that one there; an L1 response is taken exactly when it is offered and the core takes it; a response that the core refused is offered again in the next cycle, and a blocked one is not offered
     - ``gcr_arb``
     - as above, an L1 response held only while offered and refused
     - induction (abc pdr)
     - (same job)
     - pass
   * - A constant-time release offered by an L1 and not blocked is offered at the core port as its response, and is taken when the core takes it
     - ``gcr_arb``
     - as above
     - induction (abc pdr)
     - (same job)
     - pass
   * - A fill's victim is a free or own way of the domain's mask, a free way first, and an empty mask gives no victim
     - ``gcr_repl``
     - ``L2_WAYS`` 8
     - complete (combinational, one step)
     - 29
     - pass
   * - A fill never writes over a valid entry of another domain, writes only a way of its domain's mask as sampled at the victim choice, and an empty mask writes neither the set array nor the superpage array
     - ``gcr_l2bank_fill``
     - ``NCORES`` 1, ``L2_ENTRIES`` 32, ``L2_WAYS`` 4 (two sets per bank), ``NDOMAINS`` 4; miss table, output queue and set RAM free
     - k-induction, depth 6 (smtbmc)
     - 11
     - pass
   * - The set array takes only 4 KiB and 64 KiB fills and the superpage array only 2 MiB and larger; a written set-array entry is marked NAPOT exactly when it is a 64 KiB translation, and the NAPOT flag is set only on valid entries
     - ``gcr_l2bank_fill``
     - as above
     - k-induction, depth 6 (smtbmc)
     - (same job)
     - pass
   * - The newest fill wins in the set array: a fill whose tag compare matched a way of its domain's mask writes over a matched way rather than a victim, and after the write no other matched way of that set is valid
     - ``gcr_l2bank_fill``
     - as above
     - k-induction, depth 6 (smtbmc)
     - (same job)
     - pass
   * - Lookup-starvation hold: once a lookup, or a walk result addressed to the bank and waiting at the fill arbiter whether granted or not, has waited 2S consecutive counted cycles (4 here), ``mop_starve`` is high in every cycle up to and including the one in which a lookup or fill enters S1, and it is high only after such a wait
     - ``gcr_l2bank_fill``
     - as above, with the fill arbiter's wait flag free and high whenever a fill is granted
     - k-induction, depth 6 (smtbmc)
     - (same job)
     - pass
   * - A paced response whose walk result is held before its release cycle is offered at the L1 port exactly in that cycle, with the release flag, unless the core refused the response that the core port offered in the cycle before; a response that the merge passed over does not delay it, and the release counts as late in that cycle only while the port holds the other L1's response; no paced response is offered before its release cycle
     - ``gcr_ctpace``
     - ``gcr_l1tlb`` with ``L1_ENTRIES`` 8 (CAM free), ``NDOMAINS`` 2, full 16-bit deadlines of 2 or more, the core port's offer free within the rules of the merge
     - k-induction, depth 8 (smtbmc), with helper invariants
     - 12
     - pass
   * - A held paced release is fetched again only before its release cycle, and the L1's fence hold is high exactly while a busy MSHR has discarded two responses and does not hold a result whose release cycle has come, whether or not the core takes the release
     - ``gcr_ctpace``
     - as above, every deadline
     - k-induction, depth 8 (smtbmc), with helper invariants
     - (same job)
     - pass
   * - At most one transaction, read or write, in flight per AXI ID, each issued for the walker of its ID with that walker's address and lock; every R and B beat reaches the walker of its ID in the next cycle with its data and response; no walker sees a response without a transaction of its own open, and no beat lands on a response the walker has not taken
     - ``gcr_axi``
     - ``NWALKERS`` 3, ID width 3
     - induction (abc pdr)
     - 200
     - pass
   * - An exclusive write goes out only to its ID's last exclusive read answered EXOKAY, with ``AWLOCK`` set, ``AWLEN`` 0 and cache ``0011``; each write has one W beat, with its walker's data, all strobes and ``WLAST``; AR, AW and W are held until taken, and ``RREADY`` and ``BREADY`` are always high
     - ``gcr_axi``
     - as above
     - induction (abc pdr)
     - (same job)
     - pass

The bank grant is checked over every bank at once. With two cores (eight
MSHRs) the same job did not finish within ten minutes, so it runs with one. MSHR requests are held with
their bank and domain fields until granted, as the valid/ready rule requires.
The fairness bound limits how long a domain waits, but its wait still depends
on how many other domains request the same bank, so grant latency is not
independent of other domains' traffic.

The starvation property counts a cycle as the interface specification does
(Latency and progress). A lookup or fill waits at the input, a probe or scan
read is offered or probes are still to be placed, and nothing enters S1. Any
other cycle ends the run, so a wait that the fill arbiter or a full output
queue holds up while no fence work is offered lifts the hold before the entry.
The wait flag is assumed high in every cycle in which the arbiter grants the
bank a fill, which is all that the bank relies on. With the bank counting the
granted fill in place of the wait flag, the induction step fails on the fill
property and the job ends undecided within 10 seconds. With these properties
the job took 11 seconds on the release 1.4 RTL, beside one simulation run.

The pacing proof runs on the whole L1 TLB because the release depends on the
MSHR states, the return path and the pacing counters together. An L2 response
is assumed only for an MSHR whose request was granted and not yet answered.
The core port's offer (``m_rsp_offered``) and the block (``m_rsp_blocked``)
are free, within three rules of the merge that ``gcr_arb`` proves: a response
is taken only when it is offered, a release in its own cycle is offered unless
the port is blocked, and nothing of the L1 is offered while the port is
blocked. Any other response can be passed over in any cycle. The helper
invariants tie the property's cycle count to the pacing counter, the return
path's hold flag to a response that the core port offered and the core
refused, and the L1's own states (a shown or missed release has a zero count,
a held MSHR is paced, and two open releases of one L1 never share a cycle).
Each is proved with the rest. At the core port the release then depends on
the per-core merge, which the last two properties of ``gcr_arb`` cover. The
two results are joined by argument, and no single proof covers both L1s of a
core with the merge.

The release property also covers two MSHRs of one L1 whose release cycles
follow each other. When the first is passed over because the port holds the
other L1's response, the second must still leave in its own cycle, because
a release shown and not taken counts as late in the order of the two.

Each changed property fails on a copy of the RTL with the old hold rule
(``out_hold_reg <= m_rsp_valid & ~m_rsp_ready``), which keeps a response that
the merge passed over. The ``l1ret`` job fails in its induction step on the
hold helper, and a bounded run of its properties to depth 12 without that
helper fails at step 3, where a passed-over release that is no longer due
stays on offer. The old rule fails ``gcr_ctpace`` at step 4 on the hold helper, and a bounded run to depth 20
without the helper fails at step 5 on the release property, because a hit
passed over in the cycle before the release cycle is kept and the release is
not offered in its cycle. With the old hold rule mended but a shown release
not counted as late in the order of the two (the RTL of commit 82d5f43),
``gcr_ctpace`` fails at step 6 on the case of consecutive release cycles
above. A copy of the merge that offers the fetch L1's side whether or
not it has a response fails ``gcr_arb`` at step 2.

The AXI master proof assumes that a walker has at most one transaction open,
read or write, from its request handshake until it takes the response, and
writes only to the address of its last exclusive read answered EXOKAY
(architecture document, Walkers). The slave answers only transactions it has
accepted, answers a write only once its address and its data are both taken,
takes W beats in the order of the AW handshakes, and is reset with the block.

Shootdown, miss coalescing and the return paths
-----------------------------------------------

Reset is asserted in the first cycle and may be asserted again in any later
cycle. Inputs are free except where a comment in the property module names
the rule of a neighbour that limits them. A property module is bound into the
unit and reads some of its registers, so that helper invariants can close the
induction. The helpers are asserted and proved with the rest. A job with the
``smtbmc`` engine runs its base case and its induction step as two processes.

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Size
     - Proof
     - Time (s)
     - Result
   * - A fence port is ready exactly while its core has a free slot, no FENCE or ORDER of the core waits for ``done``, no progress hold is raised and no operation or domain flush accepted in an earlier cycle waits for its broadcast, whatever operation is offered; so a core holds at most two operations in slots and one FENCE or ORDER waiting, nothing is taken under a hold, and a complete INVAL frees its slot
     - ``sdn``
     - ``NCORES`` 4, ``NDOMAINS`` 2, 4 sets per bank; every input free
     - k-induction, depth 2 (smtbmc)
     - 23
     - pass
   * - ``done`` is raised only for a FENCE or ORDER waiting for it, never for an INVAL, and only once every INVAL that its core sent before it and the FENCE itself are complete; it is raised in the cycle in which that holds and stays until taken; nothing is ready or done while reset is asserted
     - ``sdn``
     - as above
     - k-induction, depth 2 (smtbmc)
     - (same job)
     - pass
   * - Every accepted FENCE and INVAL is broadcast exactly once, one a cycle, in acceptance order with cores in increasing index order within a cycle, with the filter it was accepted with and its slot on ``flush_slot``; an ORDER is never broadcast and is not counted as a fence event
     - ``sdn``
     - as above
     - k-induction, depth 2 (smtbmc)
     - (same job)
     - pass
   * - An operation is complete only two or more cycles after its broadcast, with its own drain column (bit ``l * SLOTS + s`` of ``fence_drain`` for every L1 ``l``) seen low from then on, no marked A/D write outstanding and none of its probes or scan reads left
     - ``sdn``
     - as above
     - k-induction, depth 2 (smtbmc)
     - (same job)
     - pass
   * - A slot's ``fence_active`` is high from its broadcast cycle until the cycle after the first cycle, two or more after the broadcast, in which none of its probes or scan reads is left, and low otherwise, whatever held responses or A/D writes the slot still waits for
     - ``sdn``
     - as above
     - k-induction, depth 2 (smtbmc)
     - (same job)
     - pass
   * - A FENCE's ``done`` follows its acceptance within ``2 * NCORES * NDOMAINS + sets per bank + 8`` cycles (20 here) while every bank takes each op when offered and no L1 holds a response
     - ``sdn_bound``
     - ``NCORES`` 2, ``NDOMAINS`` 2, 4 sets per bank; address, ASID and VMID tied to zero, no A/D write out, no progress hold, one core (chosen freely) sending only batches of two INVALs and an ORDER, the other inputs free
     - bounded, depth 27 (abc bmc3)
     - 175
     - pass
   * - A core that sends INVAL, INVAL and ORDER, each as soon as the port takes it, sees the ORDER's ``done`` within the FENCE bound plus ``NCORES + 3`` cycles of the first INVAL's acceptance (25 here), under the same conditions and with the other core free
     - ``sdn_batch``
     - as ``sdn_bound``
     - bounded, depth 30 (abc bmc3)
     - 146
     - pass
   * - A FENCE's ``done`` follows its acceptance within ``4 * NCORES * NDOMAINS + NCORES + 2`` cycles (20 here) in every reachable state, while every bank takes each op when offered and no L1 holds a response
     - ``sdn_deadline``
     - as ``sdn_bound``, with both cores free
     - k-induction, depth 2 (smtbmc), with helper invariants
     - 49
     - pass
   * - The batch of ``sdn_batch`` sees the ORDER's ``done`` within ``4 * NCORES * NDOMAINS + 2 * NCORES + 3`` cycles of the first INVAL's acceptance (23 here) in every reachable state, under the same conditions
     - ``sdn_deadline_batch``
     - as ``sdn_batch``
     - k-induction, depth 2 (smtbmc), with helper invariants
     - 47
     - pass
   * - A miss joins, allocates or is retried, exactly one of them; no two live miss entries of a bank hold one walk (page and whole context: kind, ASID, VMID, domain, G-stage MXR, both modes and both root PPNs) unless one of them is private; a walking entry has exactly one walk (the request presented by the allocator or one walker) and a queued or free entry none
     - ``miss``
     - banks 0 and 1 of ``gcr_l2mt`` with traffic, banks 2 and 3 empty, ``gcr_walloc`` with ``NWALKERS`` 2; ``NCORES`` 2 (8 sources), ``NDOMAINS`` 2
     - k-induction, depth 2 (smtbmc)
     - 112
     - pass
   * - A private miss joins no walk, and a live private entry has exactly one waiter; a walk request carries the access fields of the miss that allocated its entry
     - ``miss``
     - as above, misses private or not, with any access type
     - k-induction, depth 2 (smtbmc)
     - (same job)
     - pass
   * - Every waiting source is in exactly one live entry, the one whose walk it missed on, and the fill that frees that entry answers it; no source is answered that was not waiting
     - ``miss``
     - as above
     - (same job)
     - (same job)
     - pass
   * - A detached miss-table entry joins nothing and is joined by nothing: a miss that is detached (by its request's detach flag or by a matching fence in its cycle) never joins, no miss joins an entry already detached, a fence detaches every queued or walking entry whose context it matches and the mark stays until the entry is freed, and a detached queued entry's walk request carries the detach flag
     - ``miss_detach``
     - ``gcr_l2mt`` of one bank with ``NCORES`` 1 (4 sources), ``NDOMAINS`` 2; misses, fills and fence broadcasts free
     - bounded, depth 12 (smtbmc)
     - 260
     - pass
   * - The output queue gives every entry to the arb in push order, with its own response and only the waiters not yet answered, and pops it when the last waiter is answered
     - ``l2oq``
     - ``NCORES`` 2 (8 waiters), depth 4
     - k-induction, depth 2 (smtbmc)
     - 28
     - pass
   * - No two valid entries of an L1 CAM match one lookup, whatever the lookups, fills of every page size (64 KiB included), fences and domain flushes
     - ``l1cam``
     - ``gcr_l1cam`` with ``L1_ENTRIES`` 4, ``NDOMAINS`` 2; every input free, fill sizes limited to the six codes of the size encoding
     - k-induction, depth 5 (smtbmc)
     - 8
     - pass
   * - The newest fill wins: a fill that overlaps a valid entry of its domain is never dropped, is written over one of the overlapped entries, and in the next cycle no other valid entry of its domain overlaps it
     - ``l1cam``
     - as above
     - k-induction, depth 5 (smtbmc)
     - (same job)
     - pass
   * - The L1 return path offers a due release first (one on time ahead of a late one), then the return buffer in push order, then the hit slot; a response that the core port offered and the core refused stays with its word, and one that the merge passed over is chosen again by the same order; each response leaves its source exactly once, when taken
     - ``l1ret``
     - the unit as built (two MSHRs, three places), the core port's offer free except that a response is taken only when offered
     - k-induction, depth 2 (smtbmc)
     - 6
     - pass

Order and loss are proved by following one push, chosen freely by the solver,
through the queue. Because the chosen push can be any push, its arrival at the
head after exactly the entries pushed before it, with its own response and
waiters, shows that nothing is lost, doubled or overtaken.

The miss proof models the walkers and the fill path from their descriptions
in the architecture document. A walker takes a request only while idle, a
finished walk waits for its fill, and at most one fill enters the banks in a
cycle. An MSHR has one miss outstanding, a miss and a fill never meet in S3 of
one bank, and the bank of a miss is a function of its context under one key,
so a rekey, whose old and new index may place one page in two banks, is not
covered. Contexts vary in two page bits, one ASID bit, one domain bit and one
root bit, the other context bits being zero. A miss may be private, and its access type
stands for the other access fields, which the entry keeps and the walk request
carries.

The detach check is bounded at depth 12, enough for a miss to allocate, be
detached by a fence while queued or walking and meet later misses of its own
context. Its contexts vary in two page bits, the kind (S or VS), one ASID bit,
one domain bit and one root bit, and the VMID is zero in every context and
fence. A copy of the miss table whose match lets a miss join a detached entry
fails the job at step 4, on the check that no miss joins an entry detached
before it.

The shootdown proof keeps a model of the slots in the property module. An
accepted FENCE or INVAL takes the lower free slot of its core in the model, an
INVAL leaves it when the unit's completion signal for that slot is raised, and
a FENCE when its ``done`` is taken. A FENCE or ORDER is recorded as the core's
waiting operation together with the INVALs of the core still in flight at its
acceptance. Accepted operations enter a queue in core order and leave it at
the broadcast, whose filter is compared with the one taken at acceptance. The
helpers tie the slot states, the ORDER flags, the settling ages, the drain
flags and the fill check flags to the model and the queued slots to the queue. Four cores are used so
that several operations of one cycle wait behind the one being broadcast.

Copies of the unit with one rule broken each fail the job: a FENCE that shows
``done`` while the other slot of its core still holds an INVAL, an ORDER that
waits only for one free slot, a port that ignores the waiting FENCE or ORDER
or the progress holds, a slot that completes before the settling age, without
its drain or during an A/D write, a slot that reads another slot's drain column
in place of its own, an INVAL that is held for a ``done``, an ORDER that is broadcast,
a broadcast that is repeated or names the wrong slot on ``flush_slot``,
operations of one cycle broadcast in the wrong order, and a slot whose fill
check lasts until completion, ends before the settling age or opens again
after it has ended. A bounded run of the job at depth 12 finds each of the
last three at step 6, 4 and 6.

The shootdown times are from runs on the release 1.4 RTL with a drain column per slot,
at most two jobs at a time. The fill check window was added to ``sdn`` later,
and the job with it took 21 seconds.
The completion bounds of ``sdn_bound`` and ``sdn_batch`` are bounded proofs on
a wrapper that ties the address, ASID, VMID, holds, drain and A/D write wait to
constants and answers every bank op at once. Depth 27 covers every FENCE
accepted in the first five cycles after reset, and depth 30 every batch whose
first INVAL is accepted in the first three, with one core sending batches and
the other operations of every type and code, every key set and lane result and
domain flushes, but not an operation that meets state built up over a longer
run. A batch needs its own job, because the solver slows sharply a few steps
past either bound. One more step of either job took more than ten minutes, and
an induction of the FENCE bound with ``abc pdr`` did not close within fifteen
minutes. The FENCE bound is the one of release 1.3, which counts one fence per
core, and it still holds in that window, in which every core can fill both of
its slots. The same jobs with either bound lowered to 8 cycles fail at step 11,
so the assertions are reached. The fill path and the return path can hold a
bank's ops and the drain, so the bounds hold only under the conditions stated,
and the concurrent form in the shootdown checker bounds the completion of every
slot, by ``2 * SLOTS * NDOMAINS + 2 * sets per bank + 8`` cycles from
acceptance, only while no op waited at a bank, its drain column stayed low and no
marked walk had a write out.

The ``sdn_deadline`` job removes the window of the FENCE bound and counts both
slots of every core. It runs on the same wrapper and sizes, with both cores
free. Each slot counts the cycles since its broadcast, and each piece of its
remaining work carries a deadline that falls by at least one every cycle: its
place in the probe generation order behind the last probe of the busiest bank,
a staged probe, a place in a bank's probe queue, its scan reads left and its op
in S2. A bank takes probes and scan reads in turn, so a queued probe is charged
two cycles for each probe ahead of it. A probe that the generator issues before
any new scan can read a bank is charged one cycle instead, where a new scan
needs a slot to free, take an operation and start its pass. Two cycles for
every probe of every slot and one to complete give a slot 17 cycles from its
broadcast, the saving on the early probes paying for staging and popping the
last one, and a scan pass needs 9. The FENCE adds one cycle behind the other
core's operation of its cycle, the cycle of its broadcast and one to show
``done``, which gives the 20 cycles of ``sdn_bound``. Helper invariants tie the
generator's order queue, pending slots and domain counts, the bank queues and
the scan counts to the slot states, and limit the probes of a slot to the
domains that its filter allows. Each is proved with the rest.

The ``sdn_deadline_batch`` job proves the batch on the same deadlines, with
the batch traffic of ``sdn_batch``. The second INVAL waits at most
``NCORES + 1`` cycles for the port, because the other core's operation of the
first INVAL's cycle and a domain flush go out first, and is then bound like a
FENCE.
The ORDER is taken at most two cycles after a slot of its core frees, and its
``done`` follows when both INVALs are complete. This gives 23 cycles, two fewer
than the bound of ``sdn_batch``. Either job fails with its bound lowered by one
cycle, and both bounds hold only under the conditions stated above.

The completion bounds hold only while no A/D write is out, because an
operation's completion also waits for the B response of every write that a
marked walk has on the bus, and that wait depends on the memory.

Hardware A/D update
-------------------

The ``walk_ad`` job proves the update sequencer ``gcr_walk_ad`` inside the
walker that drives it, so its start, stale mark and PTE checks come from
``gcr_walk`` itself and are not assumed. Every input of the walker is free:
requests, fences, walk-cache answers, read data and response codes. The only
assumption is that memory answers only a read or write it has accepted and is
reset with the walker (AXI4, interface specification). One property module is
bound into the sequencer and follows one update from its start; a second one is
bound into the walker and states the same rules at the walker's ports, in the
form the walker checker uses.

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Size
     - Proof
     - Time (s)
     - Result
   * - No exclusive read or write is offered in or after the cycle in which the walk is stale, until the next update starts
     - ``walk_ad``
     - ``gcr_walk`` with ``gcr_walk_ad``, ``NDOMAINS`` 2, full address and PTE widths
     - induction (abc pdr)
     - 574
     - pass
   * - At most one transaction out, read or write: a read or a write is offered only with nothing out, and memory is never offered both
     - ``walk_ad``
     - as above
     - induction (abc pdr)
     - (same job)
     - pass
   * - An exclusive read goes to the PTE address of its update; a write goes only to the address of the last exclusive read answered EXOKAY, once per such read, with the value read, A set and nothing but A and D added
     - ``walk_ad``
     - as above
     - induction (abc pdr)
     - (same job)
     - pass
   * - At most two exclusive pairs per update, the second read only after a lost monitor; a second change, a second lost monitor or a changed PTE that fails its checks ends the update with the retry outcome, and the walk with an OK result flagged ``XRES_URETRY``; the abort outcome comes only to a stale walk
     - ``walk_ad``
     - as above
     - induction (abc pdr)
     - (same job)
     - pass
   * - An issued write is always followed by waiting for its B: ``m_b_ready`` stays high, and the update does not end, the walk neither restarts nor answers nor takes a new request while the write is out; the fence wait is high exactly while a write is out (its AW cycle included) and the walk is stale or being marked
     - ``walk_ad``
     - as above
     - induction (abc pdr)
     - (same job)
     - pass
   * - Any RRESP other than EXOKAY to an exclusive read, and BRESP SLVERR or DECERR, end the update with a fault and the walk with an access fault; BRESP OKAY is a lost monitor, which repeats the read once and ends the update with the retry outcome the second time; only BRESP EXOKAY ends an update well, with the value written
     - ``walk_ad``
     - as above
     - induction (abc pdr)
     - (same job)
     - pass

The first run of the job failed with a counterexample of 17 cycles. The D
update of the G-stage leaf of a VS PTE's page set only D. When the exclusive
read of that leaf returned a changed value with A clear that still granted U
and W, the recheck passed and the leaf was written with D set and A clear,
where the update rule requires A set. The walker now sets A with D for that
update, and the job passes. Its time is that of the last full run, on a shared
machine.

Each property was also shown to fail on a mutated copy of the RTL, nine
mutants in all, each with that correction: an AW offered while stale, an AW
offered with a read out, the old value written after a change, a repeat read
after every lost monitor, a second change accepted, a stale walk leaving
without its B response, a fence wait without the AW cycle, RRESP OKAY taken as
a good exclusive read, and DECERR taken as EXOKAY on B. Every mutant made the
job fail within 100 seconds.
