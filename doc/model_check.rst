Model check of shootdown and walks
==================================

The race between fences and translations in flight is checked with two
Murphi models before gcr_sdn is written. ``dv/model/fence_msg.m`` models the
protocol as messages between the fence ports, gcr_sdn, the L1 MSHRs, one L2
bank, the walkers, the walk cache and memory. ``dv/model/bank_pipe.m`` models
the same agents one clock cycle at a time, with the bank pipeline and every
table that the pipeline reads in one stage and writes in a later one. Both are
checked with rumur. Its C output is compiled with ``cc -O2 -mcx16`` and run
with two threads, or with as many as ``MODEL_THREADS`` gives. A
counterexample run takes one thread, so that the search is breadth first and
stops at the shortest trace. ``make model`` runs ``dv/model/check.sh``, which
checks every configuration listed under Results, Hardware A/D update, Context
change at a fence and Split fences, outside CI. A third model,
``dv/model/ad_write.m``, checks the A/D writes of release 1.2 against fences
and against other masters (section Hardware A/D update). The message model
also carries the detach rule of release 1.3 in every run, and its context runs
change satp, vsatp or hgatp at a fence (section Context change at a fence).
The message model and the A/D write model also carry the INVAL and ORDER
operations of release 1.4 and two fence slots per core (section Split
fences).

Both models are written for the fence rule recommended below (rule B with the
request hold). Constants at the top of each file select the other rule and
remove single fixes, so that every counterexample in this document can be
replayed.

Method
------

The models carry no PTE values. The design branches on a PTE only to fault or
to choose the page size, and a faulting walk takes the same path as a filling
one, so a PTE write is represented by what it requires: every copy of a
matching PTE read before the next fence must be gone when that fence is done.
Each copy of PTE data carries a mark that is not part of the design. The mark
is set when a fence is accepted, on every copy that was read in or before the
acceptance cycle (cycle A) and that matches the fence. Copies are the walker's
registers, the walk-cache entry and a pending walk-cache insert, a fill in the
bank pipeline, set-array and superpage entries, bank output queue entries, the
response registers toward the L1s, L1 entries, and responses held in the hit
slot or return buffer.

When done is raised, every marked copy must be on a path that discards it:
inside a stale walker, or a response on its way to a stale MSHR that will not
keep it. Any other marked copy is an error, because it would be cached or
returned after done. This is stricter than comparing translations, since a
fence with no PTE write is checked in the same way.

The translation of a page uses two PTEs, the root PTE and a leaf. In the
cycle model software also turns the root PTE into a superpage leaf and back.
A fence with an address matches the leaf PTE of its page, and the root PTE
while it is a superpage leaf. Only a fence without an address matches a
non-leaf PTE, as in the privileged specification. Walkers and the walk cache
are still flushed by every fence of their context.

Message model
-------------

Each rule of ``fence_msg.m`` is one event: a message sent or taken, or one
atomic action of an agent. A message that its receiver does not expect in its
current state is an error.

.. list-table:: Contents of fence_msg.m
   :header-rows: 1

   * - Agent
     - Modeled as
   * - Core (two)
     - One MSHR, one response slot toward the core (hit slot and return
       buffer together), a fence port with two fence slots (section Split
       fences). The core takes its response at any time.
   * - gcr_sdn
     - Accepted fences wait for their broadcast, which takes one per step in
       acceptance order and does the work of cycles A and A+1 in one step.
       The fences of different cores run one at a time.
   * - L2 bank (one)
     - One entry per page, a miss table of two entries matched on page and
       context, lookups of the two MSHRs, one fence op. A request sent before
       the fence started may pass the fence op, a later one may not.
   * - Walkers (two)
     - Root read, leaf read, result, fill. A stale walker discards its read
       data or result and restarts, keeping its miss-table entry, which the
       fence detaches.
   * - Walk cache
     - One entry holding the root PTE, and one pending insert per walker.
   * - Memory
     - Two pages under one root PTE. A read returns in one event.
   * - Fences
     - Address of either page, without address, or of another context
       (matches no entry and no walker).

Messages and the states that expect them:

* lookup request: an MSHR that is busy and has no response or waiter bit
  elsewhere;
* L2 response: a busy MSHR of the same page with no response pending;
* read data: a walker waiting on that read level;
* fill: a miss-table entry that is walking with that walker;
* broadcast: a slot holding an accepted fence;
* done: a port whose FENCE or ORDER waits for it.

Cycle model
-----------

Each rule of ``bank_pipe.m`` is one clock cycle. The rule's parameters are the
inputs of that cycle: one new translate request, a new fence, which walker
reads return, and whether core 0 holds its response channel.

.. list-table:: Timing in bank_pipe.m
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - L1 lookup. A hit is registered in the response slot, a miss allocates
       the MSHR.
   * - 1
     - Request valid, grant into the bank input register (round robin).
   * - 2
     - S1: set read (RAM and valid flops), superpage compare.
   * - 3
     - S2: a 4 KiB fill drops itself if the set holds a valid entry.
   * - 4
     - S3: hit, or miss-table join or allocate, set-array fill write and
       miss-table free, probe clear. One output queue entry is written. A
       superpage fill is written in the next cycle.
   * - 5
     - Output queue head registered toward each waiting L1.
   * - 6
     - L1 takes the response: discard and send again if stale, else fill
       the L1 and the response slot.

A fence accepted in cycle A is registered and takes effect in A+1. In A+1 the
L1s invalidate matching entries and mark busy MSHRs stale, including one whose
response arrives in A+1. The superpage array clears matching entries valid at
the start of A+1, the walk cache is invalidated, walkers of the context are
marked stale and their pending inserts cancelled, and an insert granted in
A+1 is dropped. Probes (one for an address, a scan of both sets without one)
take S1 from A+1 ahead of fills and lookups. Fills are checked against the
fence from A+1 until the cycle after the last probe leaves S3. Done is raised
in that cycle, or later if a response that the fence marked is still held at a
core port, once the last of them has left it.

The only stalls and bypasses are those that the architecture (sections L2
banks and Shootdown) and the interface specification state, plus the fixes
found here:

* a fill occupies the bank from S1 to its write in S3, so no op enters S1
  while a fill is in S2 or S3;
* probes enter ahead of every request sent after A+1;
* a walker keeps its result, under its stale mark, until the fill enters S1;
* a fill that writes within a fence's check window is checked against its
  filter (decision 10);
* the fixes listed under Counterexamples (response drain, set hit checked in
  S3, walk-cache miss in A+1, insert cancel, request hold).

The model has two cores with one L1 each, holding a 4 KiB entry per page and
one superpage entry. One bank has two sets of two ways, and page V0 indexes
set 0 and page V1 set 1. Both pages lie in one superpage. There is one
superpage entry, a miss-table entry per page, a two-entry output queue, two
walkers and one walk-cache entry. Software rewrites the root PTE between a
pointer to the leaf table and a superpage leaf, and issues a fence without
address in the same cycle. The fence port also issues address fences for V0
and V1. A walker read returns in any later cycle.

Properties
----------

.. list-table:: Properties
   :header-rows: 1

   * - Property
     - How it is checked
   * - No translation returned after done uses a matching PTE read before
       the fence
     - Mark check at done in both models (see Method)
   * - Nothing lost or duplicated
     - Invariant: a sent request is in exactly one place (input register,
       pipeline, miss-table waiter bit, output entry or response register).
       A second response for one MSHR, a response for an idle MSHR and a
       second waiter bit are errors. Every walking miss-table entry has its
       walker and every busy walker its entry
   * - No two entries matching one lookup
     - Invariant on each set and, once no fence is pending, across the set
       array and the superpage array and within each L1 (bank_pipe)
   * - No deadlock
     - Liveness: from every state, a state with no fence pending and every
       MSHR, response slot and walker idle is reachable. rumur also reports a
       state with no enabled rule
   * - Every walk finishes within its attempt bound
     - Error when a walk restarts past ``RESTART_LIMIT``
   * - Every request is answered within its discard bound
     - Error when a request is discarded past ``DISCARD_LIMIT``
   * - Fence latency
     - With ``LATENCY_CHECK``, done within ``LATENCY_LIMIT`` cycles of
       acceptance (bank_pipe), not counting cycles in which a matching
       response waits for its core

Each model also has cover properties (a restarted walk, a stale MSHR
receiving a fresh walk response, a fill checked against a running fence, a
matching fill written after the check window while a marked response is still
held, a fence waiting at its port, superpage and 4 KiB translations in the
L1s). rumur reports a cover that is never reached as an error, so a
configuration cannot pass with these scenarios out of reach.

Fence rules compared
--------------------

Two rules for fences against walks were checked.

Rule A (architecture, section Shootdown): fences start in acceptance order, and gcr_sdn starts no
new fence while a walk restarted by an earlier fence is unfinished. Every busy
MSHR is marked stale and discards its next response.

Rule B: accepted fences start at once. MSHRs are marked only by fences of
their context (kind, ASID, VMID, domain, as for walkers). A stale MSHR keeps a
response whose walk began after the latest matching fence. Fence-port ready
is withheld while a walk has restarted ``RESTART_HOLD`` (2) times, until that
walk's response is delivered.

A response's walk began after the latest matching fence when it carries a
fresh flag. The flag is set when a fill enters S1, travels with the fill, the
output queue entry and the response register, and is cleared in A+1 by a
fence of the same context. A hit response is never fresh. A stale MSHR keeps a
fresh response and discards any other.

Neither rule bounds the discards of one request. Under a stream of fences,
each fence can mark an MSHR again while its re-sent request is in flight, so
the request is never answered (counterexample C6). Both rules therefore get
the request hold: each MSHR counts the responses it discarded for its current
request, and fence-port ready is withheld while a count has reached
``DISCARD_HOLD`` (2), until that request is answered.

.. list-table:: Comparison of the rules, with the request hold
   :header-rows: 1

   * - Property
     - Rule A
     - Rule B
   * - Attempts of one walk
     - At most 2
     - At most RESTART_HOLD + NCORES + 1, which is 5 in the model and 19 at
       16 cores. Fences accepted before ready is withheld still run
   * - Discards of one request
     - At most DISCARD_HOLD + NCORES
     - At most DISCARD_HOLD + NCORES
   * - Done after acceptance
     - Within 7 cycles in the model
     - Within 7 cycles in the model
   * - Wait before a fence starts
     - A whole restarted walk whenever an earlier fence restarted one, and
       after 2 discards of one request
     - Only after 2 restarts of one walk or 2 discards of one request

The bounds of the table hold in every pass run of the message model. Those
of rule B are exact: with one less, the one-page run fails (cex_restart_bound,
cex_discard_bound). In the
model, acceptance to done is the probe count plus the pipeline plus two cycles
for a fill already past S1. Added to the architecture's estimate of 22 cycles for an
address fence at the default size, a fill in the way gives about 24 cycles.
Done also waits for matching responses held at a core port (decision 6),
which the latency count leaves out.

Only rule A keeps every walk within two attempts. It does so by holding the
next fence for as long as a restarted walk runs, which is up to 24 reads at
memory latency, several thousand cycles with the harness memory. With six
walks in flight, an address fence that follows another fence within one walk
time waits for the restarted walks and misses the 32-cycle target. Rule
B meets the latency target for every fence that is accepted, and holds a fence
at its port only under a fence stream that has already restarted one walk
twice. Rule B with the request hold is recommended, with the progress property
restated as the bounds of the table.

Results
-------

``make model`` runs every configuration below. A pass run must report no error
and reach every cover. A counterexample run must stop with the error given in
the Counterexamples section, which shows that the property it checks can fail.
Every run must finish within five minutes on one thread, except
fence_msg_both (section Split fences), which may take up to an hour on two.
A model that takes longer is run with smaller constants, and What the models
leave out states what the smaller run no longer checks.

.. list-table:: Runs
   :header-rows: 1

   * - Run
     - Model and change
     - States
     - Time (s)
     - Result
   * - fence_msg_b
     - fence_msg, rule B, one page
     - 559,893
     - 114
     - pass
   * - fence_msg_a
     - fence_msg, rule A, one page
     - 493,789
     - 96
     - pass
   * - fence_msg_b_pages
     - fence_msg, rule B, one walker
     - 2,826,860
     - 372
     - pass
   * - bank_pipe_b
     - bank_pipe, rule B
     - 545,438
     - 81
     - pass
   * - bank_pipe_a
     - bank_pipe, rule A
     - 345,690
     - 53
     - pass
   * - bank_pipe_latency
     - bank_pipe, rule B, latency count in place of liveness
     - 1,197,478
     - 100
     - pass
   * - bank_pipe_latency_a
     - bank_pipe, rule A, latency count in place of liveness
     - 934,013
     - 39
     - pass

Most of a pass run of fence_msg goes to the liveness proof. The detach of
release 1.3 raised the full message model (two pages, two walkers) to
7,454,161 states and 1,344 seconds under rule B and 5,974,369 states and 689
seconds under rule A, on two threads at a load of about 30 on eight cores.
Its pass runs under rules A and B therefore have one page, and
fence_msg_b_pages keeps both pages with one walker.

The figures of this section and of the later ones are those of the release
1.4 run of ``make model``, on two threads at a load of 16 to 20 on eight
cores. The whole run took 50 minutes, of which about 17 went to compiling the
models. The four bank_pipe rows are from later runs, after the fill check was
made to end with the fence's probes (decision 10), on two threads at a load
of 5 to 9 on eight cores. The model reaches fewer states with the shorter
check. The same runs of the model before the change, made beside them,
reached the release 1.4 state counts again. The fence slots cost the release 1.3 runs of fence_msg processor
time per state, although they reach slightly fewer states. On one thread
fence_msg_b takes 58 seconds of processor time and fence_msg_b_pages 289,
against 50 and 179 seconds for the model before the slots.

Each counterexample run stops within about ten seconds, except four runs
whose counterexample is deep: cex_starve_a (545,231 states, 38 seconds),
cex_starve_b (2,065,143 states, 146 seconds), cex_discard_bound (435,808
states, 34 seconds) and the retry runs of ad_write (up to 759,368 states and
22 seconds). On two threads the search is not breadth first, and cex_starve_a
of the model before the slots had passed 33 million states after 28 minutes
without reaching its error, so check.sh runs every counterexample on one
thread.

What the models leave out
-------------------------

PTE writes appear only in the cycle model, as the rewrite of the root PTE. The
message model relies on the mark of the Method section alone.

The message model leaves out L1 entries (except in its context runs),
superpages, cycle timing (cycles A and A+1 are one step), several banks, scans
joined by later fences, retries and wake-ups of a full miss table, forced
walks other than the re-sends of detached MSHRs, two-stage walks, faults,
domain flushes, rekeying and constant-time pacing. The fences of different
cores run one at a time.

The pass runs of the message model use smaller constants to stay within five
minutes. fence_msg_b and fence_msg_a have one page. They leave out an
address fence of the other page, which marks the MSHRs and walkers of its
context but leaves the L2 entry, the responses and the leaf reads of the
first page alone, and two walks of different pages that share the root PTE in
the walk cache. fence_msg_b_pages checks both pages under rule B with one
walker. Two walks in flight at once are therefore checked for one page only
(a detached request and a new one), and two pages are not checked under rule A
in this model. bank_pipe_b and bank_pipe_a check both pages with two walkers
and address fences of either page under both rules, at cycle level, with one
MSHR per L1 and fences from one port. The counterexample runs cex_held,
cex_idle_insert, cex_starve_a and cex_starve_b keep two pages and two walkers.

The cycle model leaves out a second bank and the sharing of the superpage
array between banks, scans joined by later fences, fences from more than one
port, fences of another context, the second MSHR of an L1, reuse of an MSHR in
the cycle its response arrives, a return buffer deeper than one, a core 1 that
holds its response channel, round robin between walker results (walker 0 goes
first), retries and wake-ups, forced walks, two-stage walks, faults, domain
flushes, and the fence slots and operations of release 1.4. Its superpage array has one entry, so duplicate superpage writes from
two banks are out of reach. The latency count and the liveness check do not
run together, because the liveness proof is too slow with the count in the
state.

Decisions
---------

The architecture and the interface specification left these points open. The models fix them as
follows, and each belongs in the interface specification.

#. A PTE read whose data returns in cycle A counts as read before the fence.
   Every marking action happens in A+1 and applies to the state at the start
   of A+1.
#. MSHRs busy at the start of A+1 are marked, whether or not their request
   was granted. An MSHR allocated in A+1 is not marked, because its request
   is sent after A+1.
#. Probes take S1 from A+1 and have priority over fills and lookups. A request
   already in the bank input register waits behind them.
#. Done is raised in the cycle after the last probe leaves S3, and not before
   every matching response held at the core port has left it (decision 6).
#. A set-array hit is decided with the valid flops as they stand in S3, so a
   probe that clears an entry in S3 also stops a lookup that read the set in
   S1 of the same cycle.
#. A response held in the hit slot or return buffer in A+1 that matches the
   fence, including one registered by an L1 hit in A+1, must leave the core
   port before done. A core that holds its response channel therefore delays
   done.
#. Walk-cache lookups in A+1 are misses for a fence of their context. This
   covers a walker that restarts in A+1 and one allocated in A+1.
#. A fence cancels every pending walk-cache insert of its context, whether
   or not the walker that asked for it is still busy.
#. A stale walker restarts as a new walk: it reads the walk cache again, which
   holds no entry read before the fence.
#. The fill write check uses the filter of the running fence from A+1 until
   the cycle after its last probe leaves S3, which is when done is raised if
   no response that the fence marked is still held. A core that holds such a
   response delays done but does not extend the check, because every later
   fill comes from a walk that started in A+1 or later. A superpage fill that writes
   in A+1 is checked, because the flush of A+1 only clears entries valid at
   its start. The superpage array writes a
   fill in the cycle after its S3, so a fill that left S3 in cycle A is
   checked against the fence when it writes in A+1.
#. Under rule B, MSHR stale marks use the context filter of the walkers, and
   the fresh flag is carried as described above.
#. The request hold counts discards per MSHR for the current request and is
   cleared when that request is answered. ``DISCARD_HOLD`` and
   ``RESTART_HOLD`` are 2.

Counterexamples
---------------

Each counterexample was found with the fix removed and is replayed by the run
named in the last column.

.. list-table:: Counterexamples
   :header-rows: 1

   * - ID
     - Failing case
     - Fix
     - Run
   * - C1
     - A walk response sits in core 1's response slot while core 1 holds its
       response channel. A fence for that page is accepted, probes, and
       raises done. Core 1 then takes a translation read before the fence
     - Decision 6
     - cex_held
   * - C2
     - Core 0 looks up a page in A+1 and hits the entry that A+1 invalidates.
       The hit is registered after the A+1 marks, core 0 holds its response
       channel, and done passes before the response leaves
     - Decision 6 (hits in A+1 included)
     - cex_hit_a1
   * - C3
     - A walker reads the root PTE, finishes its walk while its walk-cache
       insert still waits for the port, and goes idle. A fence without
       address cancels inserts of busy walkers only, so the insert lands
       after the invalidation and serves later walks
     - Decision 8
     - cex_idle_insert
   * - C4
     - A fill writes page V0 in cycle A. The probe for V0 is in S1 in A+1 and
       clears the entry in S3 in A+3. Core 1 misses on V0 in A+1, so its
       MSHR is not stale, and its lookup enters S1 in A+3 with the old valid
       flop. It hits in A+5 and returns the old translation after done
     - Decision 5
     - cex_valid_s3
   * - C5
     - A walker's root PTE is written into the walk cache in cycle A. The
       walker is marked in A+1, its leaf read returns in A+1, and it restarts
       in A+1 from the walk-cache entry that is only cleared at the end of
       A+1. The restarted walk is not stale and holds the old root PTE at
       done
     - Decision 7
     - cex_walk_cache_a1
   * - C6
     - Fences follow each other, each marking an MSHR while its re-sent
       request is in the bank. The request is discarded again and again and
       never answered, under rule A and rule B alike
     - Request hold
     - cex_starve_a, cex_starve_b
   * - R2
     - A superpage fill enters S1 in A-1 and writes in A+1, after the flush
       of A+1 has cleared the entries valid at its start
     - Fill write check (architecture)
     - cex_r2_fill
   * - SP
     - A superpage fill leaves S3 in cycle A, before the fence runs, and the
       array writes it in A+1 after the flush of A+1
     - The array checks its write against the fence of A+1 (architecture)
     - cex_sp_write
   * - R3
     - The root PTE returns in cycle A and its insert is granted in A+1
     - Insert in A+1 dropped (architecture)
     - cex_r3_insert
   * - R4
     - A superpage response reaches core 1 in A+1 and is filled into its L1
       after the invalidation of A+1
     - Response in A+1 is stale (architecture)
     - cex_r4_response

Two further runs show that the progress bounds are exact rather than loose:
``cex_restart_bound`` and ``cex_discard_bound`` lower ``RESTART_LIMIT`` and
``DISCARD_LIMIT`` by one and fail. ``cex_latency`` lowers the latency limit to
6 cycles and fails on a fence without address that waits for a fill already
past S1.

Directed tests
--------------

Each counterexample becomes a top-level test. Cycle A is the cycle in which
the fence is accepted at its port.

#. C1. Core 1 misses on page P and its walk completes. Core 1 keeps its
   response channel not ready. Core 0 issues SFENCE.VMA for P. Core 1 stays
   not ready for 200 cycles, then takes the response. Expected: done is not
   raised before core 1 has taken the response, and a translation of P after
   done walks the new table.
#. C2. Core 1 holds P in its L1. Core 0 issues SFENCE.VMA for P. Core 1
   requests P in each cycle from A-1 to A+2 (one run per cycle) and keeps its
   response channel not ready for 200 cycles. Expected: done waits for the
   response of every request made up to A+1, and no translation of P taken
   after done comes from the old entry.
#. C3. Six walkers receive root PTEs in the same cycle so that inserts queue
   for the walk-cache port, and one of them ends its walk with its insert
   still pending (a superpage leaf at the next level). Software replaces the
   root's level-1 table and issues SFENCE.VMA without address in that window.
   Expected: after done every walk reads the new level-1 table, seen in the
   PTE read addresses on AXI.
#. C4. Page P is filled in the L2 in cycle A. An address fence for P is
   accepted in A. Another core misses on P with its request accepted in each
   cycle from A to A+4 (one run per cycle). Expected: no response after done
   carries the old translation, and the miss that reaches S1 in the probe's
   S3 cycle walks.
#. C5. A walk's last PTE read returns in each cycle from A-1 to A+2 of a
   SFENCE.VMA without address that replaces the root table, and another walk
   is allocated in A+1. Expected: both walks read the new root PTE from
   memory, and their translations use the new table.
#. C6. Core 0 loops on loads to a page resident in the L2 with its L1 quota
   at zero. Cores 1 to 7 issue SFENCE.VMA without filters back to back.
   Expected: every core 0 request is answered after at most
   DISCARD_HOLD + NCORES discards, fence ready drops while a request has two
   discards, and a progress assertion bounds core 0's latency.
#. Rule B bound. One walk with 40 to 200 cycle memory latency while all cores
   issue fences of its context back to back. Expected: ready drops after the
   second restart, and the walk completes within RESTART_HOLD + NCORES + 1
   attempts.
#. R2. A superpage fill enters S1 in each cycle from A-3 to A+1 of an address
   fence inside the superpage. Expected: the superpage is not cached after
   done.
#. R3. The root PTE of a walk returns in A and its walk-cache insert is
   granted in A+1 of SFENCE.VMA without address. Expected: the walk cache
   holds no entry of the old root after done.
#. R4. An L2 response reaches the L1 in each cycle from A-2 to A+3 of an
   address fence for its page. Expected: the response reaching the L1 in A+1
   is discarded and re-sent, and the L1 holds no old entry after done.
#. Latency. Address fence and SFENCE.VMA without address at the default size
   with a fill in S2 of every bank in A+1 and six walks in flight. Expected:
   done within 32 and 80 cycles of acceptance.

Hardware A/D update
-------------------

``dv/model/ad_write.m`` checks the A/D writes of private walks against fences
and against another master that writes the same PTE. Each rule is one event,
as in the message model. The walk is cut down to what the update needs: one
PTE read stands for the reads of the walk, and one leaf is updated.

.. list-table:: Contents of ad_write.m
   :header-rows: 1

   * - Agent
     - Modeled as
   * - Cores (two)
     - One request each, in domains 0 and 1, always needing an update. Core
       0's request looks up the L2 first (a constant-time domain with an
       enable set): a hit is answered, or discarded and sent again when a
       fence of its context has marked the MSHR; a miss walks privately.
       Core 1 always misses. A retry response is re-sent as a forced walk.
   * - Walkers (two, or one)
     - Given out by round robin over the two domains. PTE read, exclusive
       read, write request (``m_aw_valid`` up), write taken, B. At most one
       transaction outstanding.
   * - Memory
     - One PTE per domain and one exclusive monitor per walker. A taken write
       lands in a step of its own, before its B: it is applied when the
       monitor holds (``EXOKAY``), not applied otherwise (``OKAY``), or
       refused (``SLVERR``). An exclusive read may also fault.
   * - Other master
     - Writes the PTE of domain 0 any number of times while a walk of that
       domain is busy, which clears the monitor. Writing the same value stands
       for a lost monitor. A value either still passes the checks of its
       level or does not.
   * - Fence port (one)
     - One fence at a time, of the context of domain 0 or domain 1. Accepting
       it marks the walkers and the MSHRs in lookup of that domain; done is a
       later step. The walk hold and the discard hold close the port. The
       split-fence run has two ports (section Split fences).

The properties are checked as follows.

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - No A/D write of a marked walk lands after done (A4)
     - Each attempt carries whether a fence that marked it has raised done.
       Error when such an attempt's write is applied in memory
   * - At most two exclusive pairs per update (A1)
     - Error when an update issues a third exclusive read
   * - No fence waits on a retry
     - Error when a request that holds the fence port closed, while a fence
       waits there, issues a third exclusive pair
   * - Another domain's walk is not starved
     - Error when two walks of the other domain begin while a walk waits for
       a walker
   * - Restarts and discards stay within their bounds
     - As in the message model
   * - No deadlock
     - A liveness property, as in the message model. rumur's stuck-state
       check sees only states in which no walk of domain 0 is busy, because
       the other master can always write during one

Cover properties make sure that a fence waits for a write in flight, that
fences mark walks with their exclusive read outstanding and with their write
request up, that a changed PTE is accepted, that an update takes a second
pair and is retried, and that each hold is in effect during an update.

The request of domain 0 is not bounded: while the other master keeps
changing its PTE it is retried again and again, as a store-conditional loop
would be. The liveness property holds only because the other master may stop.
The bounds above are the ones that hold whatever the other master does.

The model leaves out the walk's levels, two-stage walks and the order of the
updates of one walk, more than one update per walk, the walk cache, fills and
responses in flight to the L1 (a marked walk always restarts, so a walk
response is always fresh), the L2 lookup of core 1, fences from a second port,
domain flushes, NAPOT ranges, counters and constant-time pacing. Two walkers
of one domain never meet on one PTE, because each domain has one request. A
run with core 1's lookup in the model took about 250 seconds and 9 million
states, too close to the five-minute limit.

Decisions
~~~~~~~~~

#. A write is outstanding for the fence wait from the cycle in which its
   walker raises ``m_aw_valid``, not from the handshake. A walker that is
   marked with ``m_aw_valid`` up cannot know whether ``gcr_axi`` has already
   presented the address on AW, so it keeps the request up; the write is
   taken, lands and is awaited. Withdrawing the request at the mark is equally
   safe in the model (run ad_write_withdraw), but only if ``gcr_axi``
   registers every write before AW. The walker interface should define
   ``m_fence_wait`` from ``m_aw_valid``.
#. A marked walker that gets its exclusive read data discards it and restarts,
   even on ``EXOKAY``. The monitor that the read set is left to the next
   exclusive read of the same ID.
#. A marked walker restarts on any B response, ``OKAY`` and ``SLVERR``
   included, so a lost monitor or an error of an abandoned attempt is neither
   retried nor reported.
#. A changed PTE is counted at the exclusive read and a lost monitor at the
   B response, separately. One of each is allowed, so an update has at most
   two exclusive pairs. The bound is exact (run cex_ad_pair_bound).
#. A retry ends both holds of its request: the walk hold goes with the
   miss-table entry, and the L1 clears the request's discard count when it
   takes the retry response. The re-sent forced walk starts both counts from
   zero. Counting the retry as a restart or as a discard, or only keeping the
   discard count, keeps the fence port closed for as long as the other master
   keeps writing. The interface specification's discard hold, which lasts
   until the request is answered, should say that a retry response ends it.
#. The fence wait covers every marked walker, whichever fence marked it.

Counterexamples
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ID
     - Failing case
     - Rule removed
     - Run
   * - A4a
     - A walker of domain 1 has its A/D write taken. A fence of domain 1 is
       accepted and marks it, done is raised at once, and the write lands
       after done
     - Done waits for writes in flight
     - cex_ad_fence_wait
   * - A4b
     - A fence is accepted while a walker's exclusive read is outstanding and
       is done before the data returns. The marked walker goes on, issues the
       write, and it lands after done
     - A marked walker issues no new exclusive write
     - cex_ad_stale_issue
   * - A4c
     - A walker raises its write request. A fence marks it before the
       request is taken (in the cycle it is raised, or while AW is not
       ready) and is done because no write is taken yet. The write is taken
       afterwards and lands after done
     - Wait from ``m_aw_valid`` (decision 1)
     - cex_ad_aw_valid
   * - A1a
     - The other master writes the PTE with its own value between each
       exclusive read and write, so every write gets ``OKAY``. The update
       goes back to the exclusive read a third time and never ends
     - Retry on the second change or lost monitor
     - cex_ad_unbounded
   * - A1b
     - Two fences restart a walk of domain 0 and close the fence port. A
       third fence waits. The update is retried, and because the retry counts
       as a restart the re-sent walk keeps the port closed through further
       exclusive pairs
     - A retry is not a restart
     - cex_ad_retry_restart
   * - A1c
     - Two fences each make core 0 discard an L2 hit response, which closes
       the port. The request misses, walks privately and is retried, and the
       discard count is kept, so the port stays closed through the re-sent
       walk's pairs
     - A retry clears the discard count (decision 5)
     - cex_ad_retry_keep
   * - A1d
     - As A1c, with each retry counted as a further discard
     - A retry is not a discard
     - cex_ad_retry_discard
   * - A1e
     - With one walker, a retried walk of domain 0 is begun again in its
       walker without going back to the queue, while a walk of domain 1
       waits for that walker
     - A retried request is re-sent and queued behind other domains
     - cex_ad_retry_ahead

Directed tests
~~~~~~~~~~~~~~

The top-level test svadu_fence_write covers A4a to A4c. A private walk of
core 0 (a store to a page with D clear) updates its leaf; the harness slave
records the cycle in which each write is applied, holds B for 50 cycles and,
in a second run, holds ``m_axi_awready`` low for 20 cycles.

#. A4a. SFENCE.VMA of core 0's context from core 1, accepted in each cycle
   from the AW handshake to the B beat (one run per cycle), and the same for
   HFENCE.GVMA with a two-stage walk. Expected: ``done`` after the B beat and
   the applied write before ``done``.
#. A4b. The fence accepted in each cycle from the exclusive read's AR
   handshake to its data beat. Expected: no AW from the marked attempt, and
   the walk reads from the root again.
#. A4c. The fence accepted in the cycle the walker raises its write request
   and in the cycle before and after, with ``m_axi_awready`` low. Expected:
   the write is issued and ``done`` waits for its B, or no write is issued.

The top-level test svadu_retry covers A1a to A1e. The harness writes domain
0's leaf between the exclusive read and write of each update, or answers the
write with ``OKAY``, as many times as the walk issues pairs.

#. A1a. Changed value once then ``OKAY`` once, twice changed, twice ``OKAY``,
   and a change to a value that fails the checks. Expected: at most two
   exclusive pairs per update on AXI, a retry response after the second
   event, and the request re-sent as a forced walk.
#. A1b. Two fences of domain 0's context restart the walk, a third waits at
   its port, and the update is then retried. Expected: the fence port opens
   at the retry, the waiting fence is accepted and done while the request
   keeps retrying.
#. A1c and A1d. A constant-time request of domain 0 with an enable set has
   two L2 hit responses discarded by fences of its context, then misses and
   is retried under the harness writes. Expected: the fence port opens when
   the retry response reaches the L1.
#. A1e. Domain 0's PTE written forever, with walks of domain 0 holding every
   walker, and a walk of domain 1. Expected: domain 1's walk takes the first
   walker that a retry of domain 0 frees after it was queued, and its
   response time stays within the bound of Latency and progress.

Runs
~~~~

.. list-table:: Runs of ad_write.m (two threads)
   :header-rows: 1

   * - Run
     - Change
     - States
     - Time (s)
     - Result
   * - ad_write
     - two walkers, write request waited for from its valid
     - 1,893,756
     - 87
     - pass
   * - ad_write_one
     - one walker
     - 52,848
     - 1
     - pass
   * - ad_write_withdraw
     - a marked walker withdraws its write request
     - 1,845,396
     - 75
     - pass

The retry counterexamples (cex_ad_retry_restart, cex_ad_retry_keep,
cex_ad_retry_discard) stop within 22 seconds, and every other counterexample
run of ad_write within two seconds. ``cex_ad_pair_bound`` lowers the pair limit to one and fails, so the
bound of two pairs is exact.

Context change at a fence
-------------------------

Release 1.3 detaches the work in flight of a context that a fence matches, so
that nothing walked before the fence is cached after ``done``. The reason is
a change of satp, vsatp or hgatp that keeps its ASID or VMID. A walk of the
old root then carries the same tags as the new context, and without the
detach its fill would serve the new context after ``done``. The message model
carries the detach in every run, because it is part of the design. With
``CTX_SWITCH`` set it also changes the context once.

.. list-table:: Additions to fence_msg.m
   :header-rows: 1

   * - Agent
     - Modeled as
   * - Contexts
     - An old and a new context with the same ASID and VMID and different
       roots. Every request carries the current context. One step switches
       to the new context and requests a fence without address on the same
       port, so no request of the old context is accepted from the fence's
       cycle on.
   * - Miss table
     - One entry per MSHR, matched on page and whole context, never when
       detached. A lookup of a detached MSHR skips the hit and the join and
       takes an entry of its own.
   * - Walkers and walk cache
     - A walker records the context of the root PTE that it uses, whether
       read from memory or taken from the walk cache, and its result is a
       translation of that context. The walk-cache entry and a pending insert
       record their context.
   * - L1 (context runs only)
     - One entry per core, filled from a kept response that is not detached
       and hit by a later request of the core to that page.

When a fence starts, every busy MSHR and every miss entry of a context that it
matches is marked as work of a request accepted before the fence. The mark
records whether that fence has raised ``done``. The fence detaches every
marked MSHR, every queued entry of a matching context and the entry of every
walker that it marks, which is how the design applies the rule in A+1.

.. list-table:: Properties of the context runs
   :header-rows: 1

   * - Property
     - Check
   * - Nothing filled after done was walked for a request accepted before the
       fence
     - Error when a set-array or L1 fill comes from work marked by a fence
       that is done
   * - After done, only the new context's translations
     - Error when a request of the new context keeps an old-context
       translation (an L2 response or an L1 hit) after the switch fence is
       done, when an old-context walk fills the set array, the L1 or the walk
       cache after that, and when an old-context entry is left at that done
   * - Detached work answers with its own context
     - Error when a detached MSHR keeps a translation of another context
   * - Detach is consistent
     - Invariants: every waiter of a detached entry is a marked or detached
       MSHR, and no two entries that a lookup can join hold one page and one
       context

The earlier properties are checked as before. Covers make sure that a
context switch is done while old-context work is in flight, that a detached
walk of the old context runs after ``done`` and answers its waiter, that a
request of the new context waits beside an old-context walk of its page, and
that a new-context request hits an L1 entry after ``done``.

The context runs use one page and one walker. With two walkers the search
had passed two million states after four minutes with its queue still
growing, and it was stopped. One walker still gives a
walk in flight and a queued miss at once, and the two MSHRs give a marked
MSHR beside a new request. The runs leave out two pages, a second walker,
address fences of the switch, and a switch of one context while another
context of the same ASID or VMID is still in use on another core.

Decisions
~~~~~~~~~

#. A fence marks and detaches from the state at the start of A+1, as it marks
   MSHRs and walkers. A request accepted in cycle A gets an MSHR in A+1 that
   the fence does not mark, so the rule covers requests accepted before
   cycle A. The model accepts no request of the old context once the fence
   is requested, as software does when it fences after the satp write.
#. A detached walk neither looks up nor fills the walk caches. It starts at
   its own root on every attempt, so it reads only its own context's tables.
   The walk-cache tag has no root, so a walk-cache entry that a new-context
   walk inserted after the fence would otherwise serve it (counterexample
   X5).
#. A detached MSHR stays detached until its request is answered. Every
   re-send is detached, and the walk of each is private.
#. A kept detached response answers its request and fills nothing. The accept
   and discard rule of marked MSHRs is unchanged.

Counterexamples
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ID
     - Failing case
     - Rule removed
     - Run
   * - X1
     - Core 1 misses on P in the old context and its entry is queued. The
       context switches, and core 0's request of the new context joins the
       old entry before the fence. The fence detaches both, the walk reads
       the old root, and core 0 keeps an old-context translation
     - Whole-context match
     - cex_ctx_join
   * - X2
     - A walk of the old context is in flight when the fence starts. It
       restarts from the old root after ``done`` and inserts the old root's
       pointer into the walk cache, where new-context walks would use it
     - Detach of a marked walker
     - cex_ctx_walker
   * - X3
     - A miss of the old context is queued when the fence starts. It gets a
       walker after ``done`` and fills the walk cache from the old root
     - Detach of a queued entry
     - cex_ctx_queued
   * - X4
     - The old-context request of a marked MSHR reaches the bank after the
       fence op. It takes an ordinary entry, walks the old root after
       ``done`` and fills the walk cache
     - Detach of a marked MSHR and its re-sends
     - cex_ctx_mshr
   * - X5
     - A marked MSHR of the old context re-sends after ``done``. A
       new-context walk of the same page inserts its root pointer into the
       walk cache, and the detached walk of the re-send starts from that
       entry, so the old request is answered from the new tables
     - A detached walk skips the walk caches (decision 2)
     - cex_ctx_pwc
   * - X6
     - Without a context switch, a walker marked by a fence restarts and
       fills the set array after ``done`` for its request accepted before
       the fence
     - Detach of a marked walker
     - cex_early_fill

X1 to X4 are the failing case of design-review row S2 (satp, vsatp and
hgatp alike, which the model does not tell apart). X5 was found by this model.

Directed tests
~~~~~~~~~~~~~~

The top-level tests detach_satp, detach_vsatp and detach_hgatp run X1 to X4
for a change of satp (kind S), vsatp (kind VS) and hgatp (kinds VS and G).
Each takes five switches to a new root in turn, among them one to a wider
mode, one to a narrower mode and one in the same mode, and three of the five
have Sv57 or Sv57x4 on at least one side. detach_vsatp and detach_hgatp also
vary the mode of the other stage, and detach_hgatp alternates kind G with
two-stage walks. The fence (SFENCE.VMA, HFENCE.VVMA with the VMID, or
HFENCE.GVMA, with and without the ASID or VMID filter and ``domain_only``) is
swept over the cycles of the old-context walks and over the cycles after a
leaf's data beat. A test fails unless some fence met a walk of the old context
in flight, a queued miss of it, and a marked MSHR that re-sent its lookup.
Expected: every request accepted before the fence is answered with the
translation of the context it carried, and after ``done`` every request is
translated through the new tables. The old tables are overwritten once the
fence is done, and the old, new and overwritten leaves each give another PA,
and another fault for some access. detach_random repeats this under random
traffic with Sv39, Sv48 and Sv57 spaces of one ASID.

The places where the old-context request of a marked MSHR can be in A+1
(waiting for its grant, granted in the mark cycle, in the bank input register
behind the fence's probes or scan, and in S1 to S3) each have a cover point
(Goldcrest-TLB microarchitecture, Test plan). No top-level test places X5.
The walker testbench checks that a detached walk, by its request or by a
fence, answers with the translation of its own context and inserts nothing
into the walk caches, and the walker checker asserts that no insert leaves a
detached walk. That a detached walk makes no walk-cache lookup is checked by
no assertion or test.

Runs
~~~~

.. list-table:: Context runs of fence_msg.m
   :header-rows: 1

   * - Run
     - Change
     - States
     - Time (s)
     - Result
   * - fence_msg_ctx
     - one page, one walker, context switch
     - 1,322,610
     - 116
     - pass

Each counterexample run stops with its error within ten seconds.

Split fences
------------

Release 1.4 splits a fence into invalidations that the core does not wait for
(INVAL) and an ordering operation that it does (ORDER), as the interface
specification describes under Fences. Each core has two fence slots. A FENCE
or INVAL takes a slot, and an ORDER takes none. Both the message model and
the A/D write model carry the three operations. With ``SVINVAL`` false and
``NSLOT`` at 1 they send FENCE only and check release 1.3 as before, and the
runs of the earlier sections are run that way.

.. list-table:: Additions to fence_msg.m
   :header-rows: 1

   * - Agent
     - Modeled as
   * - Fence port
     - A core presents a FENCE, an INVAL or an ORDER while it has a free slot
       and no FENCE or ORDER waiting for done. The port accepts it when the
       core has a free slot, no hold is in effect, and no operation accepted
       in an earlier cycle waits for its broadcast. Operations that wait for
       their broadcast together were accepted in one cycle, one per core.
   * - Fence slots (two per core)
     - A FENCE or INVAL holds its slot from acceptance. It is complete once
       its bank op is done and every held response that matched it at its
       broadcast has left the core port. An INVAL frees its slot then, and a
       FENCE keeps it until done.
   * - gcr_sdn
     - Broadcasts one waiting operation per step, doing the work of cycles A
       and A+1 of a release 1.3 fence for it in its own slot. An ORDER is not
       broadcast. The bank ops of the operations in flight take the fence
       lane in broadcast order, and a lookup passes only the bank ops of
       operations broadcast after its request was sent.
   * - Done
     - A FENCE is done once it and every other operation of its core are
       complete, and an ORDER once every INVAL of its core is. The port
       accepts nothing from that core in between, so the other operations are
       exactly the earlier ones.
   * - Marks
     - One mark per core. An operation marks the copies of matching PTEs and
       the work of requests of its context when it is accepted, which is the
       property as stated. The release 1.3 runs mark at the broadcast, which
       is stricter. At the done of a core's FENCE or ORDER every copy with
       that core's mark must be on a path that discards it, and the core's
       marks are then cleared. Work that the core marked counts as early work
       from that done on.

Note that an ORDER needs a free slot to be accepted, because ready does not
depend on the operation offered. A core therefore has two INVALs in flight,
or one INVAL beside a FENCE or an ORDER, but never two INVALs and an ORDER.

.. list-table:: Properties of the split-fence runs
   :header-rows: 1

   * - Property
     - Check
   * - No translation returned after the done of an ORDER or FENCE uses a
       matching PTE read before an earlier INVAL or FENCE of its core
     - Mark check at that done, with the marks of its core
   * - Nothing filled after that done was walked for a request accepted
       before such an operation
     - Error when a set-array or L1 fill comes from work that the core marked
       before the done
   * - At most ``NCORE`` operations wait for their broadcast
     - Invariant. Every operation broadcast after a hold closes the ports was
       waiting for its broadcast when the hold closed them, so the walk
       attempt bound (``NCORES + 3``) and the discard bound stand with two
       slots per core
   * - Walk attempts and discards
     - ``RESTART_LIMIT`` and ``DISCARD_LIMIT`` as in the release 1.3 runs

Covers make sure that two INVALs of one core are in flight at once, that an
ORDER waits for an INVAL of its core, that a FENCE runs beside an earlier
INVAL of its core, that an INVAL waits for a held response of another core,
that an operation waits for its broadcast under a hold, and that a walk of a
request accepted before a done operation still runs, detached.

.. list-table:: Additions to ad_write.m
   :header-rows: 1

   * - Agent
     - Modeled as
   * - Fence ports (two)
     - Two slots each. A port sends FENCE, INVAL and ORDER of the context of
       domain 0 or domain 1. Only the first port to send an INVAL or ORDER
       sends them, and the other sends FENCE. Acceptance is the broadcast.
       It marks the walkers of the domain that no earlier operation has
       marked. A walker whose restart is pending takes no second mark.
   * - Completion
     - An operation is complete once no walker that any operation has marked
       has a write outstanding. A FENCE or ORDER is done once every operation
       of its port is complete.
   * - Done seen
     - Each attempt records the ports whose operations matched it, whether
       they marked it or found it marked. The done of such a port counts for
       the A4 check of Hardware A/D update.

Decision 6 of Hardware A/D update carries over to the slots. The wait of an
operation covers every marked walker, whichever port or slot marked it. A
walker marked by one core's INVAL takes no mark from another core's FENCE
while its restart is pending, so a wait narrowed to the walkers that an
operation marked itself lets that FENCE be done before the write lands. This
is the failing case of design-review row V3.

Counterexamples
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ID
     - Failing case
     - Rule removed
     - Run
   * - F1
     - Core 1's walk reads the root PTE. Core 0 sends an INVAL without
       address, accepted while the walker holds that PTE. The walk reads the
       leaf and fills the L2, the
       INVAL is broadcast, and core 0 sends an ORDER. The ORDER is done before
       the INVAL's bank op, and the L2 entry built on the root PTE read before
       the INVAL survives the done
     - The done of a FENCE or ORDER waits for the earlier operations of its
       core
     - cex_order_early, cex_order_both
   * - F2
     - Core 1 presents a FENCE. Core 0 presents an INVAL and then a FENCE,
       and with acceptance per slot both are accepted before the first is
       broadcast. Three operations wait for their broadcast, and a hold that
       closes the ports now lets all three be broadcast after it
     - At most one operation of a core waits for its broadcast
     - cex_slot_accept
   * - V3
     - A walker of domain 1 has its write taken. Port 0's operation of domain
       1 marks it. Port 1's operation of domain 1 finds it marked and marks
       nothing, and with a wait per slot it is complete at once. Its done is
       raised and the write lands after it
     - The wait covers every marked walker
     - cex_ad_slot_wait

In the trace of cex_ad_slot_wait both operations are FENCEs, because that
trace is the shortest. An INVAL marks a walker in the same way.

Runs
~~~~

.. list-table:: Split-fence runs
   :header-rows: 1

   * - Run
     - Change
     - States
     - Time (s)
     - Result
   * - fence_msg_inval
     - two cores translate, one sends FENCE, INVAL and ORDER, two slots per
       core, one page, two walkers, no operation of another context
     - 1,416,961
     - 134
     - pass
   * - fence_msg_both
     - both cores send FENCE, INVAL and ORDER, two slots per core, one page,
       one walker, no operation of another context, no address operations
     - 6,363,137
     - 513
     - pass
   * - ad_write_slots
     - two ports with two slots each, one of which sends INVAL and ORDER, one
       walker
     - 1,654,716
     - 81
     - pass

Each counterexample run stops with its error within two seconds.

fence_msg_both checks the split fences with both cores sending. In it the
bound of at most ``NCORE`` operations waiting for their broadcast, the walk
attempt bound and the discard bound hold with two slots on every core and
both holds at 2. The run keeps every invariant, error check and cover and the
liveness property, and two changes keep its search within the hour:

* ``ADDR_FENCES`` is false, so every FENCE and INVAL is without address.
  With one page an operation with an address invalidates the same L1, L2 and
  walk-cache entries, marks and detaches the same MSHRs and walkers and
  drains the same held responses as one without address, and of the PTE
  copies it marks only those of the leaf. Every error that an address
  operation can raise is therefore raised on the same trace by the operation
  without address, so this changes the size of the search and not its
  result.
* The seen-state set is allocated at 512 MiB (``--set-capacity``), so that
  it is not grown during the search.

Run by ``dv/model/check.sh`` on two threads at a load of 5 to 20 on eight
cores, it took 513 seconds, 239 of them for the search and the rest for the
liveness proof. An earlier run of the same configuration took 680 seconds
and used at most 0.6 GB. With address operations the search had explored 16.3
million states after 20 minutes with 2.2 million more queued and 1.3 GB in
use, and it was stopped. Three other reductions were measured and not kept,
because each removed too little:

.. list-table:: Reductions measured for fence_msg_both
   :header-rows: 1

   * - Reduction
     - Effect
   * - ``RESTART_HOLD`` and ``DISCARD_HOLD`` at 1, which shortens the
       restart and discard counters by one value
     - Queue 9 % shorter after seven million states, with address operations
   * - The two slots of each core kept sorted. The slot scalarset only
       permutes the slots of every core together
     - Under 1 % fewer states seen after 450,000 states of a breadth-first
       search were expanded, about 30 % more time per state
   * - Exhaustive symmetry reduction in place of rumur's heuristic one
     - Under 1 % fewer states seen in the same search, about 60 % more time
       per state

rumur has no hash compaction, so every state is stored whole (40 bytes) and
no state is omitted. cex_order_both removes the earlier wait in the
configuration of fence_msg_both and stops with the trace of F1 after 36,873
states.

The split-fence runs still leave out some cases. With both cores sending,
there is one walker, so two walks of the page in flight beside the split
fences are checked with one core sending only (fence_msg_inval). No
split-fence run has a second page or operations of another context. In the
message model the operations of different cores run one at a time
(``SERIAL_CORES``), while those of one core overlap. ad_write_slots lets one
port send INVAL and ORDER and has one walker. The fill checks against the
filters of the slots, and the alternation of probes and scan reads, are not
modeled.
