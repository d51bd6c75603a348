Goldcrest-TLB microarchitecture
===============================

Goldcrest-TLB is a translation subsystem for up to sixteen RV64 cores in which
every structure that one domain could use to observe another is keyed,
partitioned or paced per domain. Each core has an instruction TLB and a data
TLB. Their misses cross a core-side interconnect into a shared L2 TLB of four
banks, and L2 misses are handed to a pool of page-table walkers that read
memory over one AXI4 read master. A shootdown unit applies fences to every
TLB structure, and an APB register file holds the per-domain policy.

.. code-block:: text

    core ports (translate, fence)              entropy        APB
        |                                         |             |
    gcr_arb (steering) ------ gcr_idx lanes ---- gcr_idx      gcr_csr
        |
    gcr_l1tlb x 2 per core (CAM, MSHRs, return buffer)
        |   one L2 request per MSHR, responses with waiter vectors
    gcr_arb (per-bank grant, response return, per-core merge)
        |
    gcr_l2tlb: 4 x gcr_l2bank (set RAM, entry flops, miss table)
        |      gcr_l2sp (superpage array), gcr_repl, gcr_walloc
    gcr_walkers: NWALKERS x gcr_walk, gcr_pwc, gcr_axi
        |
    AXI4 read master
    gcr_sdn: two fence slots per core, broadcast, probes, scans, done tracking

The whole block runs on one 320 MHz clock with one synchronous reset. The
port-level behaviour is specified in the interface specification; this
document describes how it is built.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gcr_top``
     - parameters and their range checks, per-core port packing, instances and wiring
   * - ``gcr_arb``
     - steering by access type, per-bank grant over every MSHR, bank input registers, response return with waiter vectors, wake-up broadcast, per-core response merge
   * - ``gcr_l1tlb``
     - one L1 TLB: CAM, two MSHRs, return buffer, quota fill rule, checks, flushes
   * - ``gcr_ctpace``
     - constant-time release counters of one L1 and the port hold for releases of its core
   * - ``gcr_idx``
     - key table, entropy draw, key generations, one index lane per core and one for fences
   * - ``gcr_l2tlb``
     - four ``gcr_l2bank`` instances, the superpage array, the fill arbiter and the walker allocator
   * - ``gcr_l2bank``
     - one bank: op pipeline, set RAM behind ``gcr_ram``, entry flops, PLRU flops, output queue, miss table (``gcr_l2mt``)
   * - ``gcr_repl``
     - victim choice under a way mask and tree PLRU within a domain's ways
   * - ``gcr_l2sp``
     - superpage array with four compare ports and one checked write port
   * - ``gcr_walkers``
     - ``NWALKERS`` instances of ``gcr_walk``, the walk cache ``gcr_pwc`` and the read master ``gcr_axi``
   * - ``gcr_ram``
     - one-port RAM wrapper: flops up to 4,096 bits, ASAP7 SRAM macros above
   * - ``gcr_sdn``
     - fence ports, two slots per core and an ORDER flag, broadcast of FENCEs, INVALs and domain flushes, completion and ``done``; ``gcr_sdn_ops`` places probes, keeps the scan counts and the turn bit of each bank
   * - ``gcr_sdn_match``
     - the fence filter against one entry, used by the banks and the superpage array
   * - ``gcr_csr``
     - APB slave and register table, per-domain policy, domain-flush and rekey requests, the fault queue ``gcr_csr_fq`` and the event counters ``gcr_csr_cnt``

Shared widths, encodings and bus layouts are defined once in
``rtl/include/gcr_defs.vh``. Internal buses are packed vectors whose fields are
sliced with the range macros of that file.

Translation path
----------------

A request accepted in cycle 0 is looked up in the L1 CAM while the core's index
lane computes the L2 bank, set and key generation from the same request.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Unit
     - Work
   * - 0
     - L1, index lane
     - CAM compare, request decoding, canonical and permission checks, PA formation; a hit is registered in the hit slot, a miss allocates an MSHR that keeps the request and its index
   * - 1
     - arb
     - hit response at the core port; the MSHR's L2 request is valid and each bank grants one MSHR into its input register
   * - 2
     - bank S1
     - set RAM read of the whole set word, superpage compare port driven
   * - 3
     - bank S2
     - tag compare over all ways, superpage result
   * - 4
     - bank S3
     - hit, miss-table match or allocation, or retry; the output entry is written
   * - 5
     - arb
     - each L1 takes at most one response from the four bank output heads, registered
   * - 6
     - L1
     - response checks, MSHR freed (a new miss can allocate it in this cycle), CAM fill
   * - 7
     - core port
     - miss response valid

The hit latency is six cycles from the L1 miss, and the MSHR loop is six
cycles, which gives the L2 lookup rate its margin: with 32 MSHRs at the default
size and random bank choice, a loop of seven cycles or less is needed for 3.2
lookups per cycle.

Each bank takes at most one MSHR request per cycle into its input register,
when the register is empty or being taken. The grant goes round robin over the
domains that have a request for the bank, then round robin over the MSHRs of
the chosen domain, with one MSHR pointer per domain. A domain with a request
waiting for a bank therefore sees at most ``NDOMAINS - 1`` grants of that bank
to other domains before its own, and an MSHR at most ``4 * NCORES - 1`` grants
to other MSHRs of its domain, whatever the other domains send.

The response path never refuses. An L1 takes a miss only while it has fewer
than two misses outstanding and fewer than three misses and undelivered
responses together, so every L2 response has a place waiting for it. A bank
issues an op only when its output queue has room for that op's one entry, and
a fill's entry carries a waiter vector that the arb delivers one response per
L1 per cycle. A core that holds its response channel therefore stalls its own
L1s and nothing else.

L1 TLB
------

Each L1 entry holds the page number tag, the effective page size (4 KiB,
64 KiB, 2 MiB, 1 GiB or 512 GiB, coded in three bits in that order), the kind
(S, VS or G), ASID, VMID, the G bit, the domain, the PPN, the first-stage leaf
size and bits (R W X U G A D) and the G-stage leaf bits (R W X U A D). The
first-stage size lets an address fence remove every entry that was split from
one guest superpage. A lookup matches on the page number under the size mask,
kind, domain, VMID for V=1 kinds, and ASID unless G is set.

The permission check runs on hits and on every L2 response with the request
saved in the MSHR, so a walk shared between requests of different access
types, privileges or MXR settings gives each its own result. A G-stage failure
on a cached translation is re-sent as a forced walk, because the entry does
not keep the GPA that the fault must report. A forced walk never hits in the
L2 but may join a pending walk.

Fills obey the per-domain quota, and the replacement state consulted for a
domain changes only with that domain's own hits and fills. Replacement is
not-recently-used over the domain's own entries, and the entry that a domain
used last, by a hit or a fill, is never its next victim while it holds another
entry.

A fill is compared with the valid entries of its domain under the larger of
the two page sizes, with the kind, VMID and ASID rules of a lookup and the
G-stage MXR mark left out. The newest fill wins: it is written over an entry
that it overlaps and clears the others in the same cycle, so a 64 KiB
translation that arrives after a 4 KiB entry of its range serves all sixteen
pages at once, and a translation with D set replaces the one with D clear. No lookup therefore matches two
entries. A NAPOT first-stage leaf over a 4 KiB G-stage page arrives with
first-stage size 4 KiB and is stored that way, so an address fence removes it
for its own page only.

An L2 response of type retry (the bank's miss table was full) is re-sent when
the bank wakes that domain. A wake-up that arrives while the request is still
on its way is latched, so the retry is re-sent at once instead of waiting for
a wake-up that has already passed. Every waiting MSHR of the woken domain
re-sends, and only the one that the entry is reserved for can take it, so the
others are answered with a retry again and stay recorded.

Constant-time mode
------------------

Each L1 has a ``gcr_ctpace`` that keeps, for each MSHR, whether its request
is paced and how many cycles remain to its release. The count is loaded with
``D - 1`` when the MSHR is allocated and counts down to zero, where it stops,
so zero marks the release cycle and every later one. Down-counters keep the
16-bit adder off the request port: the port compares the requesting domain's
deadline with the remaining counts, which is one 16-bit equality per pending
release.

The two L1s of a core exchange their pending releases (paced, busy and not
yet offered) and remaining counts. The port of either L1 is not ready when
any of the four has one cycle left, or when the request is of a paced domain
and its deadline equals a remaining count.

A paced request keeps its MSHR until its response has been taken. A walk
response for it is checked and written to the CAM as usual, and the response
word is kept in the MSHR, which moves to a hold state instead of pushing the
word into the return buffer. The MSHR thus still holds the request when a
fence reaches it before its release cycle, and re-sends it with its counter
running. Keeping the word with the MSHR also keeps the three-place limit of
the return path exact, because a held release occupies its MSHR and no place
in the return buffer.

The L1 output takes a due release first (one on time ahead of a late one),
then the return buffer, then the hit slot. A release offered on time raises
``m_rsp_release``, and the per-core merge in ``gcr_arb`` selects that L1
unless it is holding a response the core has not taken. The merge tells each
L1 in every cycle whether its response is the one on the core port
(``m_rsp_offered``), and the L1 keeps its choice for the next cycle only when
it was on the port and the core did not take it. A response that the merge
passed over for the other L1's is not held, so a release that falls due in
the next cycle goes ahead of it. The merge also tells each L1 when it is
holding the other L1's response (``m_rsp_blocked``).

.. list-table:: Signals between an L1, its neighbour and the merge
   :header-rows: 1

   * - Signal
     - Direction at the L1
     - Meaning
   * - ``ct_pending``, ``ct_remain``
     - out, to the other L1 of the core
     - per MSHR: a paced request whose response has not been offered, and the cycles to its release
   * - ``ct_peer_pending``, ``ct_peer_remain``
     - in
     - the same from the other L1
   * - ``m_rsp_release``
     - out, to the merge
     - the response offered is a release in its own cycle
   * - ``m_rsp_offered``
     - in, from the merge
     - the core port offers this L1's response in this cycle
   * - ``m_rsp_blocked``
     - in, from the merge
     - the core port holds the other L1's response, which was offered and not taken
   * - ``overrun_valid``, ``overrun_domain``
     - out, to the register file
     - a late release left the core port in the cycle before

An MSHR records that its release was missed when its count is zero and its
response is not being offered, which covers a walk result that arrives in or
after the release cycle and a release kept off the port by an untaken
response. A release that is first offered with its release missed, or while
the port is blocked, is late, and the overrun pulse is raised in the cycle
after a late release is taken.

A fence that matches the walk context of a held release before its release
cycle, the address left out, sends the MSHR back to the request state and
counts a discard for the discard hold. From its release cycle on, a held release
is never fetched again. A broadcast judges it like any other held response,
whether or not the core port has offered it yet, and a match keeps the
broadcast slot's drain bit high until the core takes it. The discard hold of
an MSHR with a held release ends in its release cycle, or in the cycle after a
late walk result reaches the L1, whether or not the core takes the release.
Both rules rest on the release count, which is known at acceptance, so
neither follows the core's response channel.

The fence drain is kept per slot. Each held response (the hit slot, each
place of the return buffer and each held release from its release cycle)
keeps, beside its word, the translation that it carries: kind, ASID, VMID,
domain, page number, size, first-stage size and global bit, with a flag that
is clear for Bare, M mode and request errors. The L1 registers the broadcast
filter and its one-hot slot (``flush_slot``) and judges them in the next cycle
against the responses still held, which are those held at the end of the
broadcast cycle. The compare is ``gcr_sdn_match``, the one used for entries,
with a fault taken as a non-global 4 KiB page. A match sets the broadcast
slot's mark on that response, and the mark is cleared when the core takes it.
The registered output ``fence_drain`` has one bit per slot, the OR of the
marks, so a slot's bit reflects its broadcast from the second cycle after it,
the first cycle in which the shootdown unit reads it.

Keyed index
-----------

``gcr_idx`` evaluates the index function of the interface specification in
one combinational stage for every core lane and for the fence lane. The key
table is written only from the entropy port and has no read path to any port.
The lane takes the VMID only for V=1 requests. V=0 requests and SFENCE.VMA
probes use VMID 0, because an SFENCE.VMA carries no VMID and would otherwise
probe a set that depends on whatever VMID the requester's hgatp held.

L2 banks
--------

Each bank keeps its set array in one logical RAM of ``sets per bank`` words,
a word holding every way of a set (127 bits an entry). Valid, kind, fractured
flag, NAPOT flag and domain of every entry are flops beside the RAM, so fences
and domain flushes clear entries in one cycle and never write the RAM. PLRU state is in
flops too. Only fills write the RAM.

Ops enter one in-order pipeline: maintenance, then fills, then lookups. A fill
reads its set in S1, in S2 takes the way of a matching entry of its domain (and
clears any other matching way) or picks its victim through ``gcr_repl``, and in
S3 writes the whole set word, frees its
miss-table entry and puts one output entry with its waiter vector. Because the
RAM has one port and is written in S3, a fill keeps the bank to itself from S1
to its write. A lookup issued behind it reads the written set and sees either
the new entry or, before the write, the still-pending miss.

The miss table has eight entries per bank. An entry holds the walk context,
the key generation, its state (queued or walking) and a waiter vector with a
bit per MSHR. Matching and allocation both happen in S3, in op order, so two
cores that miss on the same page in one cycle share one walk. A miss that
finds the table full gets a retry response, and its source (core, TLB and
MSHR) is recorded with its domain. When an entry frees while sources are
recorded, it is reserved for the next recorded domain in round-robin order
and, within that domain, for the next recorded source after the last one the
domain was given. The entry keeps that source as its holder, and a wake-up
naming the bank and domain is broadcast. Only a miss of the holder takes a
reserved entry, and a new miss takes a free entry only while no source is
recorded.

The reservation has no time limit, because the holder's MSHR keeps its bank
and re-sends once woken, so its lookup always comes back. A lookup of the
holder that hits or joins a walk answers it without the entry, and the bank
registers that answer and passes the reservation on in the next cycle, as a
free. A fill's free in the same cycle goes first and holds the pass back,
because one wake-up goes out per cycle. A source leaves the record when it is
given an entry or when any lookup of it is answered without a retry.

Each domain has a register with the last source it was given, so the
choice within a domain is a second round robin over a mask of the sources
above it. This second round robin runs for every domain at once, beside the
one over domains, whose grant then selects the result. Run one after the
other, the two choices missed the clock before buffering at the default
size. Both choices read only the registered record, which keeps the S3
match and retry out of the reservation path. A retry in the cycle of a free
is therefore recorded a cycle too late for that free, and the entry is left
free. An entry left free while sources are recorded is reserved in the next
cycle without a fill or pass-on of its own, as if it had just freed.

The retry bound in the interface specification rests on the two turns.
Between two turns of one domain every other domain is given at most one
entry, and within a domain a source waits for at most the other recorded
sources of that domain.

A 64 KiB translation is written to the set array as the 4 KiB page that was
walked, in that page's set, with its NAPOT flag set. The tag compare stays on
the whole page number, so a marked entry hits only lookups of its own page,
and the hit returns the 64 KiB size from the flag, which the L1 then holds as
one entry for the range. The word keeps its width because the flag is a flop:
the stored first-stage size is a two-bit code in which 0 means the entry's own
size (4 KiB, or 64 KiB when marked) and 1 to 3 mean 2 MiB to 512 GiB, which is
every value that a set-array entry can need. The RAM shapes of every build
point are therefore those of release 1.0. A marked entry stands for sixteen
pages whose sets differ, so an address fence cannot reach it by a probe; each
address fence clears the marked entries of its kind through the flops
instead (see Shootdown). Probes, scans and the fill check compare a marked
entry under 64 KiB.

The superpage array holds 2 MiB, 1 GiB and 512 GiB effective pages in flops
with a compare port per bank. Its single write port compares the new entry
with every valid entry and clears every entry of its own domain that overlaps
it under the larger of the two sizes in the cycle that it writes, so the array
never holds two entries that match one lookup and keeps the newest translation. At most one fill enters S1 per cycle over the
four banks, so superpage writes never collide.

The merged write is registered in ``gcr_l2tlb``, and the array writes a fill in
the cycle after its S3. This keeps the bank's fill checks off the path into the
entries. The bank checked the fill in S3 against the fences running then, so the
array drops the write when the fence broadcast or a domain flush of its own cycle
matches it. A lookup in S1 in the cycle of the write does not see the new entry
and goes to the miss table, as a lookup in S1 or S2 during the fill's S3 already
did. Write results go back to the bank that sent the write, and a write dropped
for want of room counts as a drop of its domain on that bank's counter lane, or
on the next bank's lane when the bank drops its own next fill in the same cycle.

Replacement and partitioning
----------------------------

A fill's candidates are the ways in its domain's mask that are invalid or hold
the same domain. An invalid candidate is taken first, otherwise the tree PLRU
of the domain's own ways picks one. A domain with k ways in its mask keeps its
k-1 node bits in the PLRU bits of its own ways, so with disjoint masks no
domain's accesses change another's victim. The superpage array uses the same
mask over its ``L2_WAYS`` groups and a per-domain round-robin pointer.

A stored domain tag is only as wide as ``NDOMAINS`` needs: one bit for two
domains, two bits for three or four, three bits for five to eight and four
bits above. This holds for the L1 entries and MSHRs, the domain flops beside
each bank's set array, the miss-table reservations, the walkers' contexts and
the walk caches (``GCR_DOMTAG_W`` in ``gcr_defs.vh``). Ports and internal buses
keep the 4-bit tag, and a stored tag is widened with zeros where it goes back
onto a bus. A request whose tag is at or above ``NDOMAINS`` gets an access
fault before any lookup, so the bits left out are zero in every tag that is
looked up, filled or flushed. A fence's domain is not checked at its port, so
a domain-only fence compares all four bits and removes nothing when its domain
does not fit in the stored ones.

Walkers
-------

A walker runs one walk at a time with at most one read outstanding. It faults
the whole walk only for causes that hold for every access (invalid or reserved
PTE, a pointer with A, D or U or at level 0, misaligned superpage, G-stage
U=0, a G-stage fault on an implicit PTE read, bus error), and otherwise returns both stages' leaf bits, the sizes
and the GPA, so the result does not depend on which waiter started the walk.
The walk cache holds non-leaf PTEs tagged with level, address prefix, kind,
ASID, VMID and domain, and a walk starts at the deepest level that hits. Each
domain has a quota in the walk cache, so one domain cannot evict another's
entries. ``gcr_axi`` issues the walkers' reads round robin with ARID equal to
the walker index and buffers read data per walker, so RREADY never waits.

With hgatp Bare, a VS walk reads each first-stage PTE at its guest physical
address and returns the leaf with every G-stage permission set. A guest-page
fault carries the low 12 bits of its GPA in the PPN field of the result. For
an implicit fault this is the offset of the PTE. For a final fault it is
zero, because a shared walk has no single access offset, and the L1 takes the
offset from its own request.

A walk-cache insert is checked against every entry (duplicate, quota and
victim) in the cycle after its grant and written in the cycle after that,
from a registered one-hot entry enable. The enable of every entry's tag flops
therefore comes straight from a flop, which keeps the high fan-out write off
the compare path. The check counts the entry that is still being written as
taken and compares the new insert with it as well. An insert in either cycle
is dropped by any fence and by a flush of its domain, and an entry whose
write meets such a flush is left invalid, whatever it held before.

A walker counts the fences that mark it during its current walk, and after
the second one it holds ``walk_hold`` high until its result is taken. A fence
that finds the walker already marked adds no restart. A marked walker drops a
walk-cache lookup it is waiting for and starts over two cycles after the fence,
or, with a read outstanding, in the cycle after that read's data reaches it,
so the restart timing seen at the ports depends only on the read channel. ``gcr_walkers`` pulses
``stat_walk`` for each walk a walker accepts and ``stat_pte`` for each read
address handshake, with the walk's domain, in the cycle of the event.

L2 set-array and superpage entries record the G-stage MXR bit of the walk
that filled them (always 0 for kind S). Such an entry hits only lookups with
gmxr set, while a fill still treats it as an entry of its own page and replaces it.

Hardware A/D update
-------------------

Release 1.2 sets A and D bits in hardware (Svadu) where a request's ``adue``
or ``gadue`` allows it. Only a private walk writes. A private walk serves one
request: its miss neither joins a pending walk nor is joined, so every update
and every fault that it meets belongs to that request. A forced walk is
private, and so is the L2 miss of a constant-time domain's request with an
enable set. Every other walk is ordinary. It never writes, and it no longer
faults the whole walk on A=0 at a final leaf: it stops there and returns the
leaf bits as read, and a result with A=0 at either stage is filled nowhere. An
ordinary walk that meets a G-stage leaf with A=0 on an implicit PTE read stops
with the guest-page fault and marks it as an A-bit fault.

The L1 applies its decision after the permission check of each stage in
order, on hits and on L2 responses alike:

.. list-table:: L1 decision
   :header-rows: 1

   * - L1 sees
     - Stage enable 0
     - Stage enable 1
   * - A=0, or a store with D=0, where the stage's check otherwise passes
     - page fault, or guest-page fault with the GPA
     - re-send as a forced walk
   * - guest-page fault marked as an implicit-read A bit
     - guest-page fault
     - re-send as a forced walk
   * - retry result of a private walk
     - re-send as a forced walk
     - re-send as a forced walk
   * - any other result of a private walk
     - final
     - final

``gcr_l1perm`` gives, beside the fault of each stage, whether that stage fails
only on A or on D. The MSHR records whether its request went out private, and
a walk result to a private request is final, so a request is walked privately
at most once for A and D (and again only after a retry result). Outside
constant-time mode the first access to a page with A clear therefore costs two
walks, the second mostly served by the walk caches.

L2 requests, miss-table entries and walk requests carry the request's access
type, privilege, SUM, MXR, both enables and the private flag, which the walker
needs to check the leaves of a private walk for that one request. A private
walk updates a leaf when it passes every check of its stage and A is clear,
or the access writes and D is clear. It reads the PTE again with an exclusive
read, checks a changed value as the PTE of its level, and writes the value with
A (and D) set with an exclusive write. One lost monitor repeats the pair. A
second change or lost monitor ends the walk with a retry result, which frees
the walker and the miss-table entry, fills nothing and answers the one waiter,
whose L1 re-sends the request as a forced walk. ``RRESP`` OKAY to an exclusive
read, and SLVERR or DECERR on either half, end the walk with an access fault.
The result leaves the walker only after the last write's EXOKAY.

A walker has at most one AXI transaction outstanding, read or write.
``gcr_axi`` issues AW and W for one walker at a time by round robin, with AWID
equal to the walker index, and routes B by BID into a buffer per walker, so
BREADY is never low out of reset. A marked walker issues no further exclusive
access and waits for the B response of a write already issued before it
restarts. While it waits it raises its fence wait, and ``gcr_sdn`` raises no
``done`` while any fence wait is high, so a write issued before a fence never
lands after that fence's ``done``.

A walk may now return a leaf with more bits set than a cached entry of the
same page, so every structure keeps the newest fill. The L1 and the superpage
array clear every entry of the fill's domain that overlaps it under the larger
of the two sizes, in the cycle that the fill writes. The set array's fill,
which reads its set, overwrites a matching way in place instead of dropping
itself.

In constant-time mode a private walk still issues the full read count of its
mode, and its exclusive pairs come on top. The deadline budget in the
interface specification counts them, so the spread across A/D states is zero
as it is across walk-cache hit patterns.

``gcr_csr`` counts, per domain, A/D writes answered EXOKAY and update retries
(lost monitors and changed PTEs). ``FEATURES`` has bit 1 set and ``VERSION``
reads release 1.2.

Sv57 and detached work
----------------------

Release 1.3 adds Sv57 and Sv57x4 at both stages, and a fence now detaches
the work in flight of the contexts that it matches, so that nothing walked
for an old context is cached after ``done``. A request in a mode of release
1.2 takes the same path and the same cycles as before, because only the
widths of the buses and tags grow.

Widths
~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Release 1.2
     - Release 1.3
     - Carried in
   * - page number (VA or GPA bits 58:12)
     - 38
     - 47
     - walk context, L1 and L2 tags, fence filter
   * - GPA inside the block
     - 50
     - 59
     - walkers, walk result (47-bit GPA page)
   * - GPA at the core port and in the fault queue
     - 50
     - 64
     - core response, fault record
   * - level
     - 2
     - 3
     - walkers, walk caches
   * - stored first-stage size code
     - 2
     - 3
     - set-array entry, walk result
   * - walk context
     - 171
     - 180
     - L2 request, miss-table entry, walk request
   * - set-array entry
     - 128
     - 138
     - set RAM word, per way
   * - private-walk flags
     - 9
     - 10 (detach flag added)
     - L2 request, miss-table entry, walk request
   * - L2 response and walk result
     - 116 and 113
     - 126 and 123 (detach flag added)
     - bank to L1, walker to bank

Structures
~~~~~~~~~~

The L1 CAM and the superpage array compare 47-bit page numbers under a size
mask of up to 36 bits, so a 256 TiB entry matches on page bits 46:36 only.
The stored first-stage size code has three bits, in which 0 is the entry's own
size and 1 to 4 are 2 MiB to 256 TiB. The set word grows by ten bits a way, and
``gcr_ram`` tiles the wider word by its usual rule. The walk caches hold
pointers at levels 1 to 4 and tag them with the level, the top level of the
mode that walked them and the address prefix above the level. The keyed index packs its state as ``{3'b0, VMID[13:0],
page[46:0]}``, and the S-boxes, butterfly stages, keys and fold are those of
release 1.0. The fault queue keeps 64-bit GPAs, and ``FQ_GPA_HI`` reads all
32 of its bits.

The miss-table match in S3 compares the whole walk context: kind, page, ASID,
VMID, domain, ``gmxr``, both modes and both root PPNs. Two misses that differ
only in their root or mode therefore walk apart, even under one ASID or VMID,
and no request is answered from the tables of another context. The modes,
root PPNs and ``gmxr`` add 97 bits to the compare of each entry.

Walker address unit
~~~~~~~~~~~~~~~~~~~

``gcr_walk_addr`` holds the mode-dependent part of a walk as one
combinational unit beside each walker. From the two modes it decodes the top
level of each stage (2, 3 or 4), and from the walk state it forms the
first-stage and G-stage PTE addresses, the range check of every G-stage
input, the leaf page number and size of each stage and the effective size of
the translation. The G-stage root index is 11 bits wide, taken from GPA bits
40:30, 49:39 or 58:48. A G-stage input wider than 41, 50 or 59 bits faults
before any G-stage read. The unit also gives the full read count of a
constant-time walk, from a table of the nine two-stage mode pairs (15 to 35)
and the top level plus one for a single stage. The count register is six bits
wide.

``gcr_walk_pos`` holds the position of a walk beside the state machine in
``gcr_walk``: the request's page, modes and roots, the level and base of each
stage, the GPA under G-stage translation, the read address and count, the
G-stage leaf of the current VS PTE page and the walk-cache insert fields. Each
cycle the state machine gives it one position step and one result step, and
it assembles the next walk result. It contains ``gcr_walk_addr``. The step
codes are declared in both modules and must be changed together.

A two-stage Sv57 walk over Sv57x4 reads up to 35 PTEs, and a private walk of
that mode makes up to eight A/D updates, one for the G-stage leaf of each of
the five VS table pages, the D bit of the VS leaf's page, the VS leaf and the
final G-stage leaf. Each update takes at most two exclusive pairs, as in
release 1.2.

Detach
~~~~~~

A fence detaches in A+1, from the same broadcast filter that marks walkers
and MSHRs, and compares contexts without the address:

.. list-table::
   :header-rows: 1

   * - Place
     - Detached in A+1
     - Effect
   * - walker
     - every walker that the fence marks, and a walker that takes a request of a matching context in A+1
     - the flag stays set through its restart, the walk makes no walk-cache lookup or insert, and its result carries ``GCR_WRES_DETACH``
   * - miss table
     - every queued or walking entry of a matching context, a walking entry whose walker has not yet taken its request included
     - the entry is matched by no lookup, its fill writes neither array, and its walk request carries ``GCR_PACC_DETACH``
   * - bank input
     - the request of a matching context that waits at the bank's input in A+1, held there by the fence's probes
     - it issues detached (a flag cleared at issue)
   * - bank pipeline
     - every lookup of a matching context in S1 (the lookup issuing in A+1) to S3
     - a miss allocates a detached entry of its own and joins nothing
   * - L1 MSHR
     - every MSHR that the fence marks
     - the flag stays set until the request is answered; a request waiting for its grant carries ``GCR_PACC_DETACH`` and the forced flag from the mark cycle on, a grant in A+1 included, and so does every re-send

A lookup with ``GCR_PACC_DETACH`` set skips the hit and the join in S3 and
allocates a detached entry, which is walked privately. A detached result
enters S1 like a fill, frees its entry in S3 and puts its output entry with
the waiter vector and ``GCR_L2RSP_DETACH``, but it writes neither the set
array nor the superpage array. The L1 answers its request from a detached
response under the usual stale-mark rules and does not write its CAM. A
detached walk neither looks up nor fills the walk caches, so it always starts
from its own root (see the model-checking document). The detach flag of an
MSHR's request, and the forced and private flags with it, are the only
fields of a request that may change while it waits for its grant, and they
only rise, so a request that the fence finds on its way to a bank is detached
wherever it waits.

Detach adds no cycle to a fence and no term to ``done``. A detached walk
still counts towards the walk hold, and a discarded response of a detached
MSHR towards the discard hold, exactly as before.

``FEATURES`` has bit 2 set for Sv57 and Sv57x4, and ``VERSION`` reads release
1.3.

RAMs
----

``gcr_ram`` is the only place where storage is inferred as RAM. Up to 4,096
bits it is built from flops. Larger arrays are tiled from the ASAP7 one-port
SRAM macros, which have no write mask; this is why a fill rewrites the whole
set word. Arrays that are searched in parallel (L1 CAMs, the superpage array,
walk caches, miss tables) are flops whatever their size.

The wrapper considers only macro shapes no deeper than the array's depth
rounded up to a power of two, or the shallowest shape (32 words) when the
array has fewer words than that. Among those it takes the fewest macros, then
the fewest macro bits, because every macro adds a halo and pin access. A set
array of 32 sets therefore uses 32 x 46 macros and leaves no word unused,
while one of 64 sets uses 64 x 256 macros.

Size at the layout point
------------------------

The layout point has two cores, a 512-entry L2 and every other parameter at
its minimum. Each unit is synthesized alone for ``make pnr`` with the
parameters that its parent gives it, and the table gives those figures before
layout, from the runs of the README's layout table (release 1.1). The sum is
205,015 cells (release 1.0: 197,609).
The cells of each unit after layout are in the README.

.. list-table::
   :header-rows: 1

   * - Unit
     - Copies
     - Cells each
     - Registers each
     - Share of the point
   * - ``gcr_l2bank``
     - 4
     - 18,579
     - 3,577
     - 36.2%
   * - ``gcr_l1tlb``
     - 4
     - 11,992
     - 2,452
     - 23.4%
   * - ``gcr_l2sp``
     - 1
     - 22,531
     - 2,696
     - 11.0%
   * - ``gcr_walkers``
     - 1
     - 16,178
     - 3,741
     - 7.9%
   * - ``gcr_csr``
     - 1
     - 13,560
     - 3,426
     - 6.6%
   * - ``gcr_walloc``
     - 1
     - 11,181
     - 85
     - 5.5%
   * - ``gcr_arb``
     - 1
     - 8,415
     - 1,290
     - 4.1%
   * - ``gcr_idx``
     - 1
     - 7,854
     - 594
     - 3.8%
   * - ``gcr_sdn``
     - 1
     - 2,207
     - 554
     - 1.1%
   * - ``gcr_l2tlb`` (own logic)
     - 1
     - 805
     - 154
     - 0.4%
   * - ``gcr_top`` (own logic)
     - 1
     - 0
     - 0
     - 0

The L2 banks and the L1 TLBs together make up 60% of the point. In a bank,
the set array itself is in twelve RAM macros, and the cells are the flops beside
it and the logic that reads them: the miss table (8 contexts of 171 bits,
1,368 flops), the valid, kind, fractured, NAPOT and domain flops of all 128 entries
(768 flops, with a 1-bit domain tag at two domains), the S2 and S3 copies of a
context and the output queue, and the compare and select of a 4-way, 508-bit
set word. An L1 TLB is a fully
associative CAM of flops with its MSHR and return buffers (the held and hit
responses alone are 483 flops). The superpage array is the largest single
unit although it holds only 16 entries, because each of its four compare ports
compares every entry and selects a 128-bit entry out of 16, and its write port
checks every entry again. The walker allocator has almost no registers, and its
cells are the read of one 171-bit walk context out of the 32 miss-table
entries of the four banks.

The set array of a bank is 32 sets of 508 bits (16,256 bits). It sits in
twelve 32 x 46 macros (61.8 um2 each, 742 um2 a bank), which leave no word
unused. The 64 x 256 macros that the wrapper took before need two a bank and
leave half their words unused (3,035 um2 a bank). Stored domain tags keep only
the bits that ``NDOMAINS`` needs, one bit at this point.

Shootdown
---------

``gcr_sdn`` holds two slots per core, ``2 * NCORES`` in all (``GCR_FENCE_SLOTS``
in ``gcr_defs.vh``). Slot ``s = core * 2 + k`` is slot ``k`` (0 or 1) of its
core. A slot keeps the normalized filter of one FENCE or INVAL (type, page
number, ASID, VMID, domain, domain-only flag) and a flag that tells the two
apart. An accepted operation takes the lower free slot of its core. Every
structure that release 1.3 kept per fence is kept per slot: the filters that
the banks and the superpage array check fills against, the scan membership
and scan counts of each bank, the probe order of the generator, the settling
age, the drain flag and the completion.

.. list-table:: Slot states
   :header-rows: 1

   * - State
     - Meaning
     - Next
   * - idle
     - free
     - queued or running when an operation is accepted
   * - queued
     - accepted, waiting for its broadcast
     - running when picked
   * - running
     - broadcast, work in progress
     - idle when an INVAL is complete, done when a FENCE is complete
   * - done
     - a complete FENCE
     - idle when its ``done`` is taken

Each core also has an ORDER flag, set when an ORDER is accepted and cleared
when its ``done`` is taken. An ORDER takes no slot and is never broadcast. A
port is ready only while its core has an idle slot, no slot holding a FENCE
(queued, running or done) and no ORDER flag, no progress hold is in effect and nothing accepted in an
earlier cycle waits, whatever the operation offered.

Because nothing is accepted behind a FENCE or an ORDER of the same core until
its ``done`` is taken, the other slot of the core can only hold an earlier
INVAL. The done order therefore needs no age bits. A complete FENCE shows
``done`` once the other slot of its core is idle, and the ORDER flag shows
``done`` once both slots of its core are idle. An ORDER that finds both slots
idle raises ``done`` within two cycles of its acceptance. An INVAL returns its
slot to idle in the cycle in which it is complete, and the port can take the
next operation in that cycle.

Operations and domain flushes leave through one broadcast register, so
``flush_fence_valid`` and ``flush_domain_valid`` are flops with a single
fan-out tree to every L1, the walkers, the walk caches, the banks and the
superpage array. The L1s, walkers, walk caches and miss tables see an INVAL
exactly as they see a FENCE and are unchanged from release 1.3. In cycle A the
lowest-index operation accepted in A, or the oldest one still waiting, is
chosen from the port inputs and registered for A+1. The ports take nothing new
while an operation or domain flush of an earlier cycle waits. The queued slots
then all come from one cycle and at most one per core, so the lowest slot
index is also the acceptance order and the picks stay one-hot.

.. list-table:: Set-array work of an operation
   :header-rows: 1

   * - Work
     - Where it is done
     - Time
   * - one-cycle clear by kind, fractured flag, NAPOT flag and domain
     - every bank, from the broadcast filter, on the entry flops
     - broadcast cycle
   * - superpage clear
     - ``gcr_l2sp``, a filter compare on every entry
     - broadcast cycle
   * - probe
     - the bank of the set, S1 to S3, every way against the slot's filter
     - one domain per cycle, then three cycles
   * - scan read
     - every bank, S1 to S3, every way against each joined slot's filter
     - one set per cycle and bank
   * - fill check
     - every bank in the stage in which the fill writes, the filled entry against every running slot
     - every fill while an operation runs

The one-cycle clear of every bank also takes the marked (64 KiB) entries of
the kind that an address operation probes or clears: kind S for SFENCE.VMA,
kind VS for HFENCE.VVMA, which already clears fractured VS entries the same
way, and kind G for HFENCE.GVMA. It honours the domain-only flag and ignores
ASID and VMID. This adds a term to the clear of each entry flop and no cycle,
so the address fence latency is unchanged (22 cycles at the default size in
release 1.3, ``make test``, top/default/fence_latency).

Probes are placed by one generator. It takes the running address operations
one after another in broadcast order, walks the keyed domains (or the issuing
domain) at one per cycle through the fence lane of ``gcr_idx``, registers the
lane's bank and set and pushes them into a four-entry probe queue of that
bank. The lane is driven from flops and its result is registered, so the
1.9 ns lane sits alone in its cycle. The generator stops while any queue
holds more than two probes, so the queues never overflow. While any probe is
still to be placed, every bank holds its lookups, because a lookup of a domain
not yet probed may be bound for the set of that probe. An operation takes one
cycle per keyed domain, and the next operation is loaded in the cycle of the
last probe of the one before, so the lane is not left idle between them. The
first operation after an idle lane takes one load cycle more, so
``NDOMAINS + 1`` cycles per operation, the placement term of the bounds in the
interface specification, is an upper bound.

Each bank has a scan pointer, and each slot a count per bank of the reads it
still needs, loaded with the sets per bank at the broadcast. A bank with a
nonzero count issues a scan read at its pointer for every slot whose count is
not zero and counts those slots down. Banks advance on their own, because a
fill in flight holds its bank for two cycles. A maintenance op carries its
slot vector (``2 * NCORES`` bits) through the bank pipeline. In S2 every way
is compared against the filters of those slots (``L2_WAYS`` times
``2 * NCORES`` compares of one ``gcr_sdn_match`` each), and in S3 the
matching ways' valid flops are cleared. Lookups resolve a set hit against the
valid flop of the hit way in S3, so a probe that clears in S3 also stops a
lookup that read the set one cycle behind it.

In release 1.3 a queued probe always went ahead of a scan read. A core that
keeps both slots full of address INVALs keeps a probe queued in some bank
almost every cycle, so that rule could hold a scan back without bound. Each
bank now has a turn bit. While a probe is queued and the bank's scan has
members, the two take S1 in turn: the turn passes to the scan when a probe
issues and back to the probes when a scan read issues. A bank whose scan has
no members issues its probes back to back, so an operation that only probes
is not slowed. A scan read that was offered and not taken still stays ahead of
a probe queued behind it, so an op never changes before the bank takes it.

A slot's work is finished when its probes are placed and have passed S2, its
scan counts are zero, two cycles have passed since its broadcast (so a fill that
entered S1 in the broadcast cycle has been checked, and has written unless it
is a superpage fill, which writes a cycle later and only if no operation
matches it), the slot's own drain column has been low in one of the cycles
since then, and in the cycle itself no marked walker raises its write wait.
The column is bit ``l * 2 * NCORES + s`` of ``fence_drain`` for every L1 ``l``, high
while that L1 holds an undelivered response marked for the slot, so a response
marked only for other slots does not hold it. The slot of each broadcast goes
out one-hot on ``flush_slot`` with ``flush_fence_valid``.
The slot moves on in the next cycle, in which the interface specification
calls the operation complete. The write wait is the OR over every
walker that any operation has marked and whose A/D write is outstanding, not
only those that the slot's own operation marked. A walker already marked by
one core's INVAL is not marked again by another core's matching FENCE, so a
wait narrowed to the slot's own marks would let the write land after that
FENCE's ``done``. Progress holds from the L1s and walkers clear every
fence-port ready, and so does a bank whose lookup or fill has waited behind
maintenance ops for two scan passes, which a stream of operations joining one
scan would otherwise cause. The fill arbiter in ``gcr_l2tlb`` grants no fill
to a bank whose S1 a maintenance op holds, so a fill is counted as waiting
from the arbiter's request, and each bank takes a flag that is set while any
walk result for it is offered, granted or not. A bank that counted only
granted fills never closed the ports for a fill behind a scan that wide
invalidations from several cores kept joining, and the fill then waited for
as long as they kept coming.

Fills are checked against the slot filters in the stage in which they write.
A set-array fill compares its entry with the filters of every running slot in
S3, where it writes the set word, and a slot runs from its broadcast cycle, so
the compare sees an operation broadcast in the write cycle itself. A
superpage fill is compared in S3 as well and written by ``gcr_l2sp`` a cycle
later, where the array drops the write if the broadcast of that cycle matches
it. A compare moved a stage earlier, to shorten the path from the filters,
would miss an INVAL broadcast between the compare and the write, and the fill
would then survive the ``done`` of the INVAL's ORDER. The fill check uses the
filters of every running slot, so a fill that overlaps several operations is
checked against each of them. A slot stops taking part in the check in the
cycle after its probes and scan reads are done and its settling cycles have
passed (``fence_active`` falls), even if it still waits for held responses or
an A/D write. Any later fill comes from a walk that began after the
broadcast, and keeping the check up while a core holds a matching response
made every other core's refills of matching pages walk again for as long as
that core held its channel.

In release 1.3, at the default size with every key drawn and six walks in
flight, the top-level fence smoke test measured an address fence done 22
cycles after acceptance and an ASID-wide fence 67 cycles after it. A fence
that only clears is done in 4 cycles. A fill in the way adds up to two cycles,
and a core that holds a matching response adds the time it holds it. The
targets hold for a fence that runs alone. Fences that run together share the
probe generator and the bank pipelines. With one fence from each of the eight
cores in one cycle (``make test``, top/default/fence_r10_all_cores, four
rounds of mixed types), the address fences were done 9 to 74 cycles after
acceptance and the ASID- and VMID-wide fences 68 to 96 cycles after it, so the
latest of each misses the targets of 32 and 80 cycles. The address fences of
one cycle place their probes one fence after another, one domain per cycle,
which adds about 17 cycles for each fence ahead (22, 39, 56 and 73 in one
round), and the scans then waited for those probes, because probes went ahead
of scan reads.

An L1 MSHR marked stale still accepts a fill that entered its bank after the
mark. Each bank stamps a fill with the count of fence broadcasts before its S1
cycle, modulo 64, and the stamp travels with the response through the output
queue and the return register. Each L1 counts broadcasts in the same way, and
a marked MSHR keeps the count that follows its last mark. A walk response whose
stamp is not behind that count is accepted, and every other response is
discarded. A response spends at most 32 cycles between S1 and the L1 (the
bank checker bounds its time in the output queue), so the comparison only
needs half of the count range, and an MSHR whose last mark is 32 broadcasts
old accepts every fill. The compare of each MSHR is done beside the selection
by MSHR index, so it adds no depth to the response path. INVALs are counted
like any other broadcast.

Synthesized alone at the default size on the slow corner in release 1.3,
``gcr_sdn`` (about 6,300 cells) and ``gcr_l2bank`` (about 54,000 cells with
the maintenance compares) met 320 MHz by the synthesis tool's layout estimate.
The latest path of the bank runs from the running fences' filters through the
fill check in S3 to the PLRU and valid flops. Two slots per core double the
filters on that path, and the fill check stays in S3 all the same (design
review document, finding V2).

``FEATURES`` has bit 3 set for Svinval, and ``VERSION`` reads release 1.4.
An INVAL adds to the ``FENCE`` counter of its issuing domain, and an ORDER to
none.

Register file
-------------

The APB slave decodes an access in its setup phase and registers the answer,
so read data and PSLVERR leave from flops and the address decode, including
the counter select of 144 words at the default size, has a whole cycle. The
policy registers drive the L1 TLBs and the L2 directly. Way-mask writes and
lowered quotas set bits of a pending vector for the shootdown unit. A stable
copy is presented as one request while later requests collect beside it, so
an APB write never waits for a flush. Rekey requests are kept per domain in
the same way and handed to ``gcr_idx`` one at a time.

Every counter event is registered on arrival, except the walk-fault and
overrun events, which leave a flop in each L1 TLB a cycle after the event and
go straight to the reduction. In the next cycle each event
class is reduced per domain to an increment by a domain compare and an adder
tree, and the increment is registered, so the 32-bit add of the third cycle
has a cycle of its own whatever the number of events. Each L1 TLB has a
holding register for its walk faults, because all of them can report a fault
in the same cycle, and one holding register a cycle moves into the 16-entry
queue in round-robin order. Dropped records are summed into a register and
then added to the saturating overflow count. Synthesized alone at the default
size, the register file has about 45,800 cells, 10,200 of them registers, and
940 ps of slack at 320 MHz before buffering.

Fence ordering
--------------

The ordering rules of the shootdown unit were settled first in two Murphi
models, one of the messages between fence, walkers, banks and L1s
and one of the bank pipeline cycle by cycle, described in the model-checking
document. Fences start when accepted, and a walk whose context matches is
restarted rather than waited for. Holding a new fence behind every restarted
walk would bound each walk to two attempts but misses the 32-cycle target by
thousands of cycles, so the fence ports are instead withheld only while a walk
has been restarted twice or a request has had two responses discarded. The
models also showed that responses held in an L1 must leave the core port before
``done``, that walk-cache lookups in the invalidation cycle must miss, and that
a set hit must be checked against the valid flops as they stand in S3. The
interface specification states these rules.

Test plan
---------

Every response of the top-level tests is checked against the reference model,
and the bound checkers carry the invariants as concurrent assertions. Coverage
tells how much of the design those tests reach. ``make coverage`` measures it
over the top-level tests of ``make test`` at the default point, together with
the RAM unit testbench built in Verilator, which reaches the flop build of
``gcr_ram`` that no array of the default size uses. Only the line and branch
points of ``rtl/`` count (the RAM macro models, checkers and testbenches do
not). A point is one place in the source, and it is hit when any instance
reaches it. The gate fails below 90% of the lines or of the branches, on an
exclusion that matches no point, on a cover point that no test hits, and on a
test that left no coverage data. Exclusions are kept in
``dv/coverage_exclusions.txt``, each with its reason. A branch that the design
can take is never excluded; it gets a test instead.

Held responses beside fences are tested by fence_drain_other,
fence_drain_return, fence_drain_own, fence_drain_page, fence_drain_global,
fence_drain_bare, fence_drain_inval, fence_drain_match,
fence_drain_match_other and fence_drain_beside. Each holds translate responses
in the L1s of one or more cores while operations of the same or other cores
run, and checks that an operation waits only for the held responses that it
matches. The A/D races at a level-0 leaf are tested by the
svadu_napot_race_s_* tests at the first stage and the svadu_napot_race_g_*
tests at the G stage, in which another master turns the leaf from or into a
NAPOT leaf, clears V or writes a reserved value before the exclusive read's
data beat, or the exclusive write loses its monitor twice.
fence_all_cores_worst measures the latency of FENCEs offered by every core in
one cycle, all by address and mixed with ASID-wide ones.

The cover points are ``cover property`` statements in the checkers
``dv/checkers/*_cov.sv``, which are bound like the assertion checkers but
built only into the coverage build. A point counts over all instances of its
checker. The walk fault causes are read off the last PTE that the walker read
before a faulting result, in this order: bus error, V clear or W without R,
reserved bits (60:54, PBMT, or N where Svnapot does not allow it), a pointer
with A, D or U, a pointer at level 0, a leaf with A clear, a G-stage leaf with
U clear, a G-stage leaf that denies an implicit read, and any other faulting
leaf (a misaligned superpage, or for the G stage also a GPA beyond the G-stage
mode). A leaf with A clear is a cause only of a guest-page fault on an
implicit access, because no walk faults on a clear A bit otherwise. The
exclusive read of an A/D update does not count as a PTE read, and an access
fault that ends an update is taken as a bus error. The stage is that of the
status (page fault for the first stage, guest-page fault for the G stage), and
a bus error is taken as first stage in a walk of kind S and as G stage in a
walk of kind G.

The table lists every cover point and the top-level tests at the default point
that hit it in the last ``make coverage`` run, which was of release 1.2. The
points added in release 1.3 (256 TiB pages and detach), and
``c_fence_write_issue``, which that run did not hit, name instead the tests
whose own coverage data at the default point hit them, in runs of single tests,
because no ``make coverage`` run of release 1.3 has finished. The points of
the translation modes, of level-4 leaves by stage and of walkers and MSHRs
detached by a fence were run only with sv57_single, sv57_two_stage, gpa_wide,
ct_spread_modes, vs_random_modes and the four detach tests, so other tests may
hit them as well. ``c_starve_fill_alone`` names ct_spread_svinval, whose own
coverage data at the default point hit it 16 times on seed 1.
``c_done_beside_other_drain`` names fence_drain_beside, the only one of the
fence_drain tests whose own coverage data at the default point hit it (twice
on seed 1). The points of the held-channel and
constant-time release tests (``c_hold_end_unshown``, ``c_hold_end_offered``,
``c_drain_due_unshown``, ``c_window_closed_on_drain``,
``c_fill_after_window``, ``c_release_after_pass`` and ``c_pass_from_held``)
name every test that hit them in the ``make coverage`` run of the fresh-clone
CI run of commit 581b2f7.

A walk counts towards a mode when it ends with a translation other than a
retry. The mode is read from the walk request: the satp mode for kind S, the
hgatp mode for kind G, and both for a two-stage walk. A VS walk over Bare
counts towards no mode. sv57_two_stage translates through a leaf at every level
of both stages in the nine pairs of Sv39, Sv48 and Sv57 over Sv39x4, Sv48x4 and
Sv57x4, and in Sv57 over Bare and kind G under Sv57x4, and checks every
response against the reference model. sv57_single does the same for Sv57
alone. ct_spread_modes walks the three single-stage modes, the nine pairs and
kind G under Sv57x4 in constant-time mode, and detach_hgatp walks kind G under
all three G-stage modes. vs_random_modes draws the pairs at random under random
traffic, and fails unless one of its address spaces uses Sv57, one uses
Sv57x4 and a request reaches a 256 TiB leaf.

A level-4 G-stage leaf inside a two-stage walk is counted apart from
``c_leaf_256t_g``, which counts walks of kind G only: once for the final GPA
and once for the page of a VS PTE. The table builder maps the VS table pages of
every guest with 4 KiB G-stage leaves, so only sv57_g_tables reaches the second
(``c_leaf_256t_g_table``), with guests whose table pages lie under 256 TiB and
512 GiB G-stage leaves.

.. list-table:: Cover points
   :header-rows: 1

   * - Case
     - Cover point (checker of)
     - Hit when
     - Tests that hit it
   * - fence between a walk's last PTE read and its fill
     - ``c_fill_at_fence_broadcast`` (gcr_l2bank)
     - a walk result is offered to a bank in the broadcast cycle of a fence
     - ``fence_c4_valid_s3`` ``fence_c6_starve`` ``fence_fresh_fill`` ``fence_handshake`` ``fence_last_read`` ``fence_r2_superpage_fill`` ``fence_random``
   * - fence between a walk's last PTE read and its fill
     - ``c_fence_before_fill`` (gcr_walk)
     - a fence of the walk's context is broadcast while the walk result waits for the bank
     - ``fence_c4_valid_s3`` ``fence_c6_starve`` ``fence_fresh_fill`` ``fence_handshake`` ``fence_last_read`` ``fence_r2_superpage_fill`` ``fence_random`` ``fence_random_guest``
   * - walk result starved at the fill arbiter
     - ``c_starve_fill_alone`` (gcr_l2bank)
     - the lookup-starvation hold is raised while a walk result for the bank waits at the fill arbiter and no lookup waits at the bank's input
     - ``ct_spread_svinval``
   * - rekey with the domain's own lookups in flight
     - ``c_rekey_lookup_in_flight`` (gcr_l2bank)
     - a lookup reaches a bank with a key generation that a rekey has replaced
     - ``part_rekey``
   * - global entries under a VMID-wide invalidation
     - ``c_global_under_vmid_fence`` (gcr_l2bank)
     - a VMID-wide HFENCE is broadcast after a global VS entry of that VMID was filled into the bank
     - ``fence_global`` ``fence_random_guest``
   * - way mask reprogrammed to zero during traffic
     - ``c_way_mask_zero_in_traffic`` (gcr_l2bank)
     - a domain's way mask becomes zero within 64 cycles of a lookup of that domain at the bank
     - ``count_timing`` ``count_timing_seven`` ``part_mask_zero``
   * - way mask reprogrammed to zero during traffic
     - ``c_fill_dropped_zero_mask`` (gcr_l2bank)
     - a fill is dropped while its domain's way mask is zero
     - ``count_kinds`` ``count_timing`` ``count_timing_seven`` ``part_mask_zero``
   * - 64 KiB pages in the set array
     - ``c_napot_fill`` (gcr_l2bank)
     - a 64 KiB translation is written to the set array as a marked entry
     - ``ct_spread_napot`` ``fence_last_read`` ``fence_r2_superpage_fill`` ``fence_random`` ``fence_random_guest`` ``malformed_ptes`` ``napot_fence_page`` ``napot_g_tables`` ``napot_l1_reach`` ``napot_l2_reach`` ``napot_mixed`` ``napot_perf`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``sv39_sizes`` ``sv48_sizes`` ``svadu_napot`` ``vs_random`` ``vs_sizes``
   * - 64 KiB pages in the set array
     - ``c_napot_hit`` (gcr_l2bank)
     - a lookup hits a marked set-array entry
     - ``ct_spread_napot`` ``fence_last_read`` ``fence_random`` ``fence_random_guest`` ``napot_fence_page`` ``napot_g_tables`` ``napot_l1_reach`` ``napot_l2_reach`` ``napot_mixed`` ``napot_perf`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``random_init`` ``random_traffic`` ``sv39_sizes`` ``sv48_sizes`` ``vs_random`` ``vs_sizes``
   * - 64 KiB pages in the set array
     - ``c_napot_cleared_sfence`` (gcr_l2bank)
     - an SFENCE.VMA with an address is broadcast while a marked kind S entry of its reach is valid
     - ``fence_last_read`` ``fence_r2_superpage_fill`` ``fence_random`` ``napot_fence_page`` ``napot_perf``
   * - 64 KiB pages in the set array
     - ``c_napot_cleared_hfence_vvma`` (gcr_l2bank)
     - an HFENCE.VVMA with an address is broadcast while a marked kind VS entry of its reach is valid
     - ``fence_random_guest`` ``napot_fence_page``
   * - 64 KiB pages in the set array
     - ``c_napot_cleared_hfence_gvma`` (gcr_l2bank)
     - an HFENCE.GVMA with an address is broadcast while a marked kind G entry of its reach is valid
     - ``fence_random_guest`` ``napot_fence_page``
   * - leaf with A clear
     - ``c_fill_a_clear`` (gcr_l2bank)
     - a walk result with a leaf with A clear at one of its stages reaches S3 of a bank and is answered without being cached
     - ``fence_random`` ``fence_random_guest`` ``fq_guest`` ``malformed_ptes`` ``napot_fence_page`` ``napot_g_tables`` ``napot_mixed`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``svadu_bus_errors`` ``svadu_coalesce`` ``svadu_fence_write`` ``svadu_modes`` ``svadu_napot`` ``svadu_retry`` ``svadu_zero`` ``vs_fault_causes`` ``vs_faults`` ``vs_random``
   * - A/D update retry
     - ``c_fill_update_retry`` (gcr_l2bank)
     - a retry result of a private walk reaches S3 of a bank and is answered without being cached
     - ``svadu_coalesce`` ``svadu_retry``
   * - newest fill
     - ``c_fill_in_place`` (gcr_l2bank)
     - a fill overwrites in place a set-array way that one of its lookups would hit
     - ``fence_random`` ``fence_random_guest`` ``napot_g_tables`` ``napot_mixed`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``random_init`` ``random_traffic`` ``svadu_coalesce`` ``svadu_modes`` ``svadu_napot`` ``svadu_newest_fill`` ``vs_faults`` ``vs_random``
   * - newest fill
     - ``c_fill_in_place_napot`` (gcr_l2bank)
     - a fill overwrites in place a marked set-array way that one of its lookups would hit
     - ``fence_random`` ``napot_g_tables`` ``napot_mixed`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``random_traffic`` ``svadu_napot`` ``vs_random``
   * - two cores missing on the same page in one cycle
     - ``c_same_page_same_cycle_miss`` (gcr_top)
     - two cores' requests for one page under one context are accepted in one cycle and both are answered 7 or more cycles later
     - ``bus_errors`` ``count_four_lookups`` ``fence_global`` ``fence_r10_all_cores`` ``fill_race`` ``fq_records`` ``malformed_ptes`` ``many_waiters`` ``napot_fence_page`` ``napot_g_tables`` ``napot_mixed`` ``napot_perf`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``perf_l2_throughput`` ``permissions`` ``same_page_mixed`` ``sv39_sizes`` ``sv48_sizes`` ``svadu_coalesce`` ``svadu_perf`` ``vs_fault_causes`` ``vs_faults`` ``vs_sizes``
   * - fence types with every filter
     - ``c_sfence_noaddr_noasid_novmid_all`` (gcr_top)
     - SFENCE.VMA accepted with no filters
     - ``count_fence`` ``dom_alias`` ``dom_fence`` ``fence_c3_insert`` ``fence_c5_walk_cache`` ``fence_c6_starve`` ``fence_fresh_fill`` ``fence_global`` ``fence_handshake`` ``fence_r3_insert_a1`` ``fence_r6_progress`` ``fence_random`` ``fence_reset`` ``fence_restart_bound`` ``fence_smoke``
   * - fence types with every filter
     - ``c_sfence_noaddr_noasid_novmid_own`` (gcr_top)
     - SFENCE.VMA accepted with no filters and ``domain_only``
     - ``count_timing`` ``count_timing_seven`` ``fence_handshake`` ``fence_r6_progress`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_sfence_noaddr_noasid_vmid_all`` (gcr_top)
     - SFENCE.VMA accepted with VMID filter
     - ``fence_random`` ``fence_random_guest`` ``fence_smoke``
   * - fence types with every filter
     - ``c_sfence_noaddr_noasid_vmid_own`` (gcr_top)
     - SFENCE.VMA accepted with VMID filter and ``domain_only``
     - ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_sfence_noaddr_asid_novmid_all`` (gcr_top)
     - SFENCE.VMA accepted with ASID filter
     - ``ct_fence`` ``dom_fence`` ``fence_c5_walk_cache`` ``fence_fresh_fill`` ``fence_global`` ``fence_handshake`` ``fence_latency`` ``fence_r10_all_cores`` ``fence_r3_insert_a1`` ``fence_r6_progress`` ``fence_random`` ``fence_random_guest`` ``fence_reset`` ``fence_restart_bound`` ``fence_smoke`` ``napot_perf`` ``svadu_fence_write`` ``svadu_perf`` ``svadu_retry``
   * - fence types with every filter
     - ``c_sfence_noaddr_asid_novmid_own`` (gcr_top)
     - SFENCE.VMA accepted with ASID filter and ``domain_only``
     - ``count_fence`` ``ct_fence`` ``dom_fence`` ``fence_handshake`` ``fence_r10_all_cores`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_sfence_noaddr_asid_vmid_all`` (gcr_top)
     - SFENCE.VMA accepted with ASID, VMID filters
     - ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_sfence_noaddr_asid_vmid_own`` (gcr_top)
     - SFENCE.VMA accepted with ASID, VMID filters and ``domain_only``
     - ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_sfence_addr_noasid_novmid_all`` (gcr_top)
     - SFENCE.VMA accepted with address filter
     - ``ct_fence`` ``fence_c1_held`` ``fence_c2_hit_a1`` ``fence_c4_valid_s3`` ``fence_handshake`` ``fence_last_read`` ``fence_latency`` ``fence_r10_all_cores`` ``fence_r2_superpage_fill`` ``fence_r4_response_a1`` ``fence_random`` ``fence_reset`` ``fence_restart_bound`` ``napot_fence_page`` ``napot_perf`` ``svadu_fence_write`` ``svadu_perf``
   * - fence types with every filter
     - ``c_sfence_addr_noasid_novmid_own`` (gcr_top)
     - SFENCE.VMA accepted with address filter and ``domain_only``
     - ``fence_c1_held`` ``fence_handshake`` ``fence_r10_all_cores`` ``fence_random``
   * - fence types with every filter
     - ``c_sfence_addr_noasid_vmid_all`` (gcr_top)
     - SFENCE.VMA accepted with address, VMID filters
     - ``count_fence`` ``fence_random`` ``fence_random_guest`` ``fence_smoke``
   * - fence types with every filter
     - ``c_sfence_addr_noasid_vmid_own`` (gcr_top)
     - SFENCE.VMA accepted with address, VMID filters and ``domain_only``
     - ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_sfence_addr_asid_novmid_all`` (gcr_top)
     - SFENCE.VMA accepted with address, ASID filters
     - ``ct_fence`` ``dom_fence`` ``fence_c1_held`` ``fence_c4_valid_s3`` ``fence_fresh_fill`` ``fence_handshake`` ``fence_last_read`` ``fence_latency`` ``fence_r2_superpage_fill`` ``fence_r4_response_a1`` ``fence_random`` ``fence_reset`` ``fence_restart_bound`` ``fence_smoke`` ``gate_smoke`` ``napot_perf`` ``svadu_fence_write`` ``svadu_perf``
   * - fence types with every filter
     - ``c_sfence_addr_asid_novmid_own`` (gcr_top)
     - SFENCE.VMA accepted with address, ASID filters and ``domain_only``
     - ``dom_fence`` ``fence_handshake`` ``fence_random`` ``napot_fence_page``
   * - fence types with every filter
     - ``c_sfence_addr_asid_vmid_all`` (gcr_top)
     - SFENCE.VMA accepted with address, ASID, VMID filters
     - ``count_fence`` ``fence_random`` ``fence_smoke``
   * - fence types with every filter
     - ``c_sfence_addr_asid_vmid_own`` (gcr_top)
     - SFENCE.VMA accepted with address, ASID, VMID filters and ``domain_only``
     - ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_vvma_noaddr_noasid_novmid_all`` (gcr_top)
     - HFENCE.VVMA accepted with no filters
     - ``fence_global`` ``fence_handshake`` ``fence_latency`` ``fence_r10_all_cores`` ``fence_random`` ``fence_random_guest`` ``napot_perf`` ``svadu_fence_write`` ``svadu_perf``
   * - fence types with every filter
     - ``c_hfence_vvma_noaddr_noasid_novmid_own`` (gcr_top)
     - HFENCE.VVMA accepted with no filters and ``domain_only``
     - ``count_timing`` ``count_timing_seven`` ``fence_handshake`` ``fence_r10_all_cores`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_vvma_noaddr_noasid_vmid_all`` (gcr_top)
     - HFENCE.VVMA accepted with VMID filter
     - ``count_fence`` ``fence_random`` ``fence_random_guest`` ``fence_smoke``
   * - fence types with every filter
     - ``c_hfence_vvma_noaddr_noasid_vmid_own`` (gcr_top)
     - HFENCE.VVMA accepted with VMID filter and ``domain_only``
     - ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_vvma_noaddr_asid_novmid_all`` (gcr_top)
     - HFENCE.VVMA accepted with ASID filter
     - ``fence_global`` ``fence_handshake`` ``fence_latency`` ``fence_r10_all_cores`` ``fence_random`` ``fence_random_guest`` ``napot_perf`` ``svadu_fence_write`` ``svadu_perf``
   * - fence types with every filter
     - ``c_hfence_vvma_noaddr_asid_novmid_own`` (gcr_top)
     - HFENCE.VVMA accepted with ASID filter and ``domain_only``
     - ``fence_handshake`` ``fence_r10_all_cores`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_vvma_noaddr_asid_vmid_all`` (gcr_top)
     - HFENCE.VVMA accepted with ASID, VMID filters
     - ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_vvma_noaddr_asid_vmid_own`` (gcr_top)
     - HFENCE.VVMA accepted with ASID, VMID filters and ``domain_only``
     - ``count_fence`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_vvma_addr_noasid_novmid_all`` (gcr_top)
     - HFENCE.VVMA accepted with address filter
     - ``fence_handshake`` ``fence_latency`` ``fence_r10_all_cores`` ``fence_r9_fractured`` ``fence_random`` ``fence_random_guest`` ``napot_fence_page`` ``napot_n2`` ``napot_perf`` ``svadu_fence_write`` ``svadu_perf``
   * - fence types with every filter
     - ``c_hfence_vvma_addr_noasid_novmid_own`` (gcr_top)
     - HFENCE.VVMA accepted with address filter and ``domain_only``
     - ``count_fence`` ``fence_handshake`` ``fence_r10_all_cores`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_vvma_addr_noasid_vmid_all`` (gcr_top)
     - HFENCE.VVMA accepted with address, VMID filters
     - ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_vvma_addr_noasid_vmid_own`` (gcr_top)
     - HFENCE.VVMA accepted with address, VMID filters and ``domain_only``
     - ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_vvma_addr_asid_novmid_all`` (gcr_top)
     - HFENCE.VVMA accepted with address, ASID filters
     - ``count_fence`` ``fence_handshake`` ``fence_latency`` ``fence_r9_fractured`` ``fence_random`` ``fence_random_guest`` ``napot_n2`` ``napot_perf`` ``svadu_fence_write`` ``svadu_perf``
   * - fence types with every filter
     - ``c_hfence_vvma_addr_asid_novmid_own`` (gcr_top)
     - HFENCE.VVMA accepted with address, ASID filters and ``domain_only``
     - ``fence_handshake`` ``fence_random`` ``fence_random_guest`` ``napot_fence_page``
   * - fence types with every filter
     - ``c_hfence_vvma_addr_asid_vmid_all`` (gcr_top)
     - HFENCE.VVMA accepted with address, ASID, VMID filters
     - ``fence_random`` ``fence_random_guest`` ``fence_smoke``
   * - fence types with every filter
     - ``c_hfence_vvma_addr_asid_vmid_own`` (gcr_top)
     - HFENCE.VVMA accepted with address, ASID, VMID filters and ``domain_only``
     - ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_gvma_noaddr_noasid_novmid_all`` (gcr_top)
     - HFENCE.GVMA accepted with no filters
     - ``count_fence`` ``dom_alias`` ``dom_fence`` ``fence_global`` ``fence_handshake`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_gvma_noaddr_noasid_novmid_own`` (gcr_top)
     - HFENCE.GVMA accepted with no filters and ``domain_only``
     - ``count_timing`` ``count_timing_seven`` ``fence_handshake`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_gvma_noaddr_noasid_vmid_all`` (gcr_top)
     - HFENCE.GVMA accepted with VMID filter
     - ``dom_fence`` ``fence_global`` ``fence_latency`` ``fence_r10_all_cores`` ``fence_random`` ``fence_random_guest`` ``fence_smoke`` ``napot_perf`` ``svadu_fence_write`` ``svadu_perf``
   * - fence types with every filter
     - ``c_hfence_gvma_noaddr_noasid_vmid_own`` (gcr_top)
     - HFENCE.GVMA accepted with VMID filter and ``domain_only``
     - ``dom_fence`` ``fence_r10_all_cores`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_gvma_noaddr_asid_novmid_all`` (gcr_top)
     - HFENCE.GVMA accepted with ASID filter
     - ``count_fence`` ``fence_handshake`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_gvma_noaddr_asid_novmid_own`` (gcr_top)
     - HFENCE.GVMA accepted with ASID filter and ``domain_only``
     - ``fence_handshake`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_gvma_noaddr_asid_vmid_all`` (gcr_top)
     - HFENCE.GVMA accepted with ASID, VMID filters
     - ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_gvma_noaddr_asid_vmid_own`` (gcr_top)
     - HFENCE.GVMA accepted with ASID, VMID filters and ``domain_only``
     - ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_gvma_addr_noasid_novmid_all`` (gcr_top)
     - HFENCE.GVMA accepted with address filter
     - ``fence_handshake`` ``fence_r9_fractured`` ``fence_random`` ``fence_random_guest`` ``napot_fence_page``
   * - fence types with every filter
     - ``c_hfence_gvma_addr_noasid_novmid_own`` (gcr_top)
     - HFENCE.GVMA accepted with address filter and ``domain_only``
     - ``fence_handshake`` ``fence_random`` ``fence_random_guest`` ``napot_fence_page``
   * - fence types with every filter
     - ``c_hfence_gvma_addr_noasid_vmid_all`` (gcr_top)
     - HFENCE.GVMA accepted with address, VMID filters
     - ``dom_fence`` ``fence_latency`` ``fence_r10_all_cores`` ``fence_r9_fractured`` ``fence_random`` ``fence_random_guest`` ``fence_smoke`` ``napot_fence_page`` ``napot_perf`` ``svadu_fence_write`` ``svadu_perf``
   * - fence types with every filter
     - ``c_hfence_gvma_addr_noasid_vmid_own`` (gcr_top)
     - HFENCE.GVMA accepted with address, VMID filters and ``domain_only``
     - ``count_fence`` ``dom_fence`` ``fence_r10_all_cores`` ``fence_random`` ``fence_random_guest`` ``napot_fence_page``
   * - fence types with every filter
     - ``c_hfence_gvma_addr_asid_novmid_all`` (gcr_top)
     - HFENCE.GVMA accepted with address, ASID filters
     - ``fence_handshake`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_gvma_addr_asid_novmid_own`` (gcr_top)
     - HFENCE.GVMA accepted with address, ASID filters and ``domain_only``
     - ``fence_handshake`` ``fence_random`` ``fence_random_guest``
   * - fence types with every filter
     - ``c_hfence_gvma_addr_asid_vmid_all`` (gcr_top)
     - HFENCE.GVMA accepted with address, ASID, VMID filters
     - ``count_fence`` ``fence_latency`` ``fence_random`` ``fence_random_guest`` ``svadu_fence_write`` ``svadu_perf``
   * - fence types with every filter
     - ``c_hfence_gvma_addr_asid_vmid_own`` (gcr_top)
     - HFENCE.GVMA accepted with address, ASID, VMID filters and ``domain_only``
     - ``fence_random`` ``fence_random_guest``
   * - fence types
     - ``c_fence_type_reserved`` (gcr_top)
     - a fence of type 3 is accepted
     - ``fence_handshake`` ``fence_random`` ``fence_random_guest``
   * - a fence joining a running scan
     - ``c_fence_joins_running_scan`` (gcr_sdn)
     - a bank's scan read serves a slot that the previous read served and a slot that it did not
     - ``count_timing`` ``count_timing_seven`` ``fence_handshake`` ``fence_r10_all_cores`` ``fence_random`` ``fence_random_guest`` ``fence_restart_bound`` ``fence_smoke``
   * - fences of several cores in one cycle
     - ``c_fences_same_cycle`` (gcr_sdn)
     - two or more fence ports accept in one cycle
     - ``count_timing`` ``count_timing_seven`` ``fence_c6_starve`` ``fence_handshake`` ``fence_r10_all_cores`` ``fence_random`` ``fence_random_guest`` ``fence_reset`` ``fence_restart_bound`` ``fence_smoke``
   * - fence and A/D write
     - ``c_done_held_by_write`` (gcr_sdn)
     - a fence has finished its ops and its settling cycles while a walker marked by a fence still has an A/D write outstanding, which holds back ``done``
     - ``fence_random`` ``fence_random_guest`` ``svadu_fence_write``
   * - held response beside a fence
     - ``c_done_beside_other_drain`` (gcr_sdn)
     - a slot completes while an L1 holds a response marked for another slot
     - ``fence_drain_beside``
   * - held response beside a fence
     - ``c_window_closed_on_drain`` (gcr_sdn)
     - a slot's fill check has ended while the slot still waits for a held response that it marked
     - ``fence_c1_held`` ``fence_c2_hit_a1`` ``fence_drain_match`` ``fence_drain_match_other`` ``fence_drain_beside`` ``fence_drain_release_due`` ``discard_hold_random`` ``fill_beside_held_drain``
   * - held response beside a fence
     - ``c_fill_after_window`` (gcr_top)
     - a bank writes a set-array fill or offers a superpage fill that a slot's filter matches, after the slot's fill check has ended and while the slot still waits for a held response that it marked
     - ``fill_beside_held_drain``
   * - miss table full
     - ``c_miss_table_full_retry`` (gcr_l2mt)
     - a miss finds the bank's miss table full and is answered with a retry
     - ``count_retry`` ``count_timing`` ``count_timing_seven`` ``fence_latency`` ``fence_r9_fractured`` ``fence_random`` ``fence_random_guest`` ``malformed_ptes`` ``napot_g_tables`` ``napot_mixed`` ``napot_perf`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``part_disjoint`` ``perf_l2_throughput`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``retry_lapse`` ``retry_race`` ``retry_storm`` ``rsp_hold`` ``sv39_sizes`` ``sv48_sizes`` ``svadu_fence_write`` ``svadu_perf`` ``vs_fault_causes`` ``vs_random`` ``vs_sizes`` ``walker_saturation``
   * - miss table full
     - ``c_reservation_wake`` (gcr_l2mt)
     - a freed entry is reserved and its domain woken
     - ``count_retry`` ``count_timing`` ``count_timing_seven`` ``fence_latency`` ``fence_r9_fractured`` ``fence_random`` ``fence_random_guest`` ``malformed_ptes`` ``napot_g_tables`` ``napot_mixed`` ``napot_perf`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``part_disjoint`` ``perf_l2_throughput`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``retry_lapse`` ``retry_race`` ``retry_storm`` ``rsp_hold`` ``sv39_sizes`` ``sv48_sizes`` ``svadu_fence_write`` ``svadu_perf`` ``vs_fault_causes`` ``vs_random`` ``vs_sizes`` ``walker_saturation``
   * - miss table full
     - ``c_reserved_entry_taken`` (gcr_l2mt)
     - the holder of a reserved entry takes it
     - ``count_retry`` ``count_timing`` ``count_timing_seven`` ``fence_latency`` ``fence_r9_fractured`` ``fence_random`` ``fence_random_guest`` ``malformed_ptes`` ``napot_g_tables`` ``napot_mixed`` ``napot_perf`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``part_disjoint`` ``perf_l2_throughput`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``retry_lapse`` ``retry_race`` ``retry_storm`` ``rsp_hold`` ``sv39_sizes`` ``sv48_sizes`` ``svadu_fence_write`` ``svadu_perf`` ``vs_fault_causes`` ``vs_random`` ``vs_sizes`` ``walker_saturation``
   * - miss table full
     - ``c_reservation_lapse`` (gcr_l2mt)
     - a reservation passes on because its holder was answered by a hit or a join
     - ``fence_random`` ``fence_random_guest`` ``malformed_ptes`` ``napot_g_tables`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``random_init`` ``vs_random`` ``vs_sizes``
   * - private walks
     - ``c_private_miss`` (gcr_l2mt)
     - a private request misses at a bank and reaches its miss table
     - ``fence_random`` ``fence_random_guest`` ``napot_mixed`` ``napot_random`` ``napot_sizes`` ``random_traffic`` ``svadu_bus_errors`` ``svadu_coalesce`` ``svadu_ct`` ``svadu_fence_write`` ``svadu_modes`` ``svadu_napot`` ``svadu_newest_fill`` ``svadu_retry`` ``vs_faults`` ``vs_random``
   * - private walks
     - ``c_private_miss_beside_walk`` (gcr_l2mt)
     - a private miss allocates a miss-table entry while an ordinary walk of its page and context is queued or walking
     - ``fence_random`` ``fence_random_guest`` ``napot_mixed`` ``napot_random`` ``napot_sizes``
   * - private walks
     - ``c_miss_beside_private_walk`` (gcr_l2mt)
     - an ordinary miss allocates a miss-table entry while a private walk of its page and context is queued or walking
     - ``fence_random`` ``fence_random_guest`` ``napot_mixed`` ``napot_sizes`` ``random_traffic`` ``vs_random``
   * - constant-time release collision
     - ``c_ct_release_collision`` (gcr_l1tlb)
     - a paced request waits at the port because a pending release of its core falls in its own release cycle
     - ``ct_release_collision``
   * - constant-time release collision
     - ``c_ct_hold_before_release`` (gcr_l1tlb)
     - a request waits at the port in the cycle before a pending release
     - ``ct_release_collision``
   * - constant-time overrun
     - ``c_ct_overrun`` (gcr_l1tlb)
     - an L1 raises an overrun
     - ``count_timing`` ``ct_overrun``
   * - constant-time release beside the merge
     - ``c_release_after_pass`` (gcr_l1tlb)
     - an L1 offers a release in its own cycle after the merge passed over the L1's response in the cycle before
     - ``ct_release_merge`` ``ct_release_back_to_back`` ``ct_release_merge_held`` ``ct_release_merge_fetch`` ``ct_release_merge_random``
   * - constant-time release beside the merge
     - ``c_pass_from_held`` (gcr_l1tlb)
     - as ``c_release_after_pass``, with the passed-over response from the return buffer
     - ``ct_release_merge_held`` ``ct_release_merge_fetch`` ``ct_release_merge_random``
   * - discard hold of a paced request
     - ``c_hold_end_unshown`` (gcr_l1tlb)
     - the discard hold of an MSHR ends in its release cycle while an earlier response that the core has not taken keeps the release off the port
     - ``discard_hold_port_busy`` ``fence_drain_release_due``
   * - discard hold of a paced request
     - ``c_hold_end_offered`` (gcr_l1tlb)
     - the discard hold of an MSHR ends in its release cycle while the release is offered and not taken
     - ``discard_hold_rsp_held`` ``discard_hold_port_busy`` ``fence_drain_release_due``
   * - drain of a held release
     - ``c_drain_due_unshown`` (gcr_l1tlb)
     - a fence marks a due release that had not been offered by the end of the broadcast cycle
     - ``fence_drain_release_due`` ``discard_hold_random``
   * - 64 KiB pages in the L1
     - ``c_l1_hit_64k`` (gcr_l1tlb)
     - a lookup hits a 64 KiB entry
     - ``ct_spread_napot`` ``fence_last_read`` ``fence_r2_superpage_fill`` ``napot_fence_page`` ``napot_l1_reach`` ``napot_mixed`` ``napot_perf`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``random_traffic`` ``sv39_sizes`` ``svadu_napot`` ``vs_random``
   * - 64 KiB pages in the L1
     - ``c_l1_64k_replaces_4k`` (gcr_l1tlb)
     - a 64 KiB fill replaces a 4 KiB entry of its range
     - ``napot_fence_page`` ``napot_mixed``
   * - 64 KiB pages in the L1
     - ``c_l1_fence_64k_other_page`` (gcr_l1tlb)
     - an address fence removes a 64 KiB entry by a page other than the walked one
     - ``fence_last_read`` ``fence_r2_superpage_fill`` ``napot_fence_page``
   * - L1 re-send for A/D
     - ``c_l1_hit_first_update`` (gcr_l1tlb)
     - a hit at an L1 fails the first stage only on A or D with ``adue`` set and is re-sent as a forced walk
     - ``random_traffic`` ``svadu_newest_fill``
   * - L1 re-send for A/D
     - ``c_l1_hit_gstage_update`` (gcr_l1tlb)
     - a hit at an L1 passes the first stage and fails the G stage only on A or D with ``gadue`` set, and is re-sent as a forced walk
     - ``svadu_newest_fill``
   * - L1 re-send for A/D
     - ``c_l1_hit_gstage_gpa`` (gcr_l1tlb)
     - a hit at an L1 passes the first stage and fails the G stage in a way that ``gadue`` does not let the block update, and is re-sent as a forced walk for its GPA
     - ``napot_mixed`` ``napot_random`` ``napot_sizes`` ``vs_faults`` ``vs_random``
   * - L1 re-send for A/D
     - ``c_l1_rsp_first_update`` (gcr_l1tlb)
     - an L2 response that is not the result of a private walk fails the first stage at an L1 only on A or D with ``adue`` set, also when the walk faulted after its first-stage leaf, and is re-sent as a forced walk
     - ``fence_random`` ``fence_random_guest`` ``random_traffic`` ``svadu_bus_errors`` ``svadu_coalesce`` ``svadu_fence_write`` ``svadu_modes`` ``svadu_napot`` ``svadu_newest_fill`` ``svadu_retry`` ``vs_random``
   * - L1 re-send for A/D
     - ``c_l1_rsp_gstage_update`` (gcr_l1tlb)
     - an L2 response that is not the result of a private walk passes the first stage at an L1 and fails the G stage only on A or D with ``gadue`` set, and is re-sent as a forced walk
     - ``fence_random_guest`` ``svadu_bus_errors`` ``svadu_modes`` ``svadu_napot`` ``vs_random``
   * - L1 re-send for A/D
     - ``c_l1_rsp_gstage_gpa`` (gcr_l1tlb)
     - an L2 hit response passes the first stage at an L1 and fails the G stage, and is re-sent as a forced walk for its GPA
     - ``fence_random_guest`` ``napot_mixed`` ``napot_random`` ``napot_sizes`` ``vs_faults`` ``vs_random``
   * - L1 re-send for A/D
     - ``c_l1_rsp_abit`` (gcr_l1tlb)
     - a guest-page fault marked as an implicit-read A bit, not the result of a private walk, reaches an L1 with ``gadue`` set and is re-sent as a forced walk
     - ``fence_random_guest`` ``svadu_bus_errors`` ``svadu_modes`` ``vs_random``
   * - L1 re-send for A/D
     - ``c_l1_rsp_final_fault`` (gcr_l1tlb)
     - the result of a private walk fails a stage at an L1 only on A or D and is answered as a fault
     - ``fence_random_guest`` ``napot_random`` ``napot_sizes`` ``svadu_modes`` ``vs_random``
   * - A/D update retry
     - ``c_l1_rsp_update_retry`` (gcr_l1tlb)
     - a retry result of a private walk reaches an L1 and is re-sent as a forced walk
     - ``svadu_coalesce`` ``svadu_retry``
   * - private walks
     - ``c_l1_private_on_miss`` (gcr_l1tlb)
     - an L1 sends a private L2 request that is not a forced walk (the miss of a constant-time domain with an enable set)
     - ``svadu_ct``
   * - newest fill
     - ``c_l1_fill_over_larger`` (gcr_l1tlb)
     - an L1 fill replaces an overlapping entry of its domain that has a larger page size
     - ``napot_mixed``
   * - walk fault causes
     - ``c_g_reserved`` (gcr_walk)
     - reserved bits, G stage
     - ``napot_mixed`` ``napot_reserved`` ``vs_fault_causes`` ``vs_faults``
   * - walk fault causes
     - ``c_g_nonleaf_adu`` (gcr_walk)
     - pointer with A, D or U, G stage
     - ``vs_fault_causes`` ``vs_faults``
   * - walk fault causes
     - ``c_g_no_leaf`` (gcr_walk)
     - pointer at level 0, G stage
     - ``vs_fault_causes``
   * - walk fault causes
     - ``c_g_a_clear`` (gcr_walk)
     - leaf with A clear, G stage, implicit access
     - ``fence_random_guest`` ``napot_g_tables`` ``svadu_bus_errors`` ``svadu_modes`` ``svadu_zero`` ``vs_faults`` ``vs_random``
   * - walk fault causes
     - ``c_g_user_clear`` (gcr_walk)
     - G-stage leaf with U clear, G stage
     - ``napot_g_tables`` ``napot_sizes`` ``vs_fault_causes`` ``vs_faults``
   * - walk fault causes
     - ``c_g_implicit_denied`` (gcr_walk)
     - G-stage leaf denying an implicit read, G stage
     - ``napot_g_tables`` ``vs_faults``
   * - walk fault causes
     - ``c_g_misaligned_or_range`` (gcr_walk)
     - misaligned superpage or GPA beyond the mode, G stage
     - ``vs_fault_causes`` ``vs_faults`` ``vs_random``
   * - walk fault causes
     - ``c_g_implicit_fault`` (gcr_walk)
     - guest-page fault on an implicit access
     - ``fence_random_guest`` ``fq_guest`` ``napot_g_tables`` ``napot_reserved`` ``svadu_bus_errors`` ``svadu_modes`` ``svadu_zero`` ``vs_faults`` ``vs_random``
   * - walk fault causes
     - ``c_g_final_fault`` (gcr_walk)
     - guest-page fault on the final translation
     - ``fq_guest`` ``napot_fence_page`` ``napot_mixed`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``vs_fault_causes`` ``vs_faults``
   * - walk fault causes
     - ``c_s_bus_error`` (gcr_walk)
     - bus error, first stage, kind S
     - ``bus_errors`` ``ct_fault`` ``fq_records`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``same_page_mixed`` ``svadu_bus_errors``
   * - walk fault causes
     - ``c_s_invalid`` (gcr_walk)
     - V clear or W without R, first stage, kind S
     - ``count_kinds`` ``count_timing`` ``ct_fault`` ``fq_overflow`` ``fq_records`` ``malformed_ptes`` ``napot_mixed`` ``napot_sizes`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``svadu_retry``
   * - walk fault causes
     - ``c_s_reserved`` (gcr_walk)
     - reserved bits, first stage, kind S
     - ``malformed_ptes`` ``napot_mixed`` ``napot_reserved`` ``random_init`` ``random_traffic`` ``reset_midtraffic``
   * - walk fault causes
     - ``c_s_nonleaf_adu`` (gcr_walk)
     - pointer with A, D or U, first stage, kind S
     - ``fq_records`` ``malformed_ptes``
   * - walk fault causes
     - ``c_s_no_leaf`` (gcr_walk)
     - pointer at level 0, first stage, kind S
     - ``malformed_ptes``
   * - walk fault causes
     - ``c_s_misaligned`` (gcr_walk)
     - misaligned superpage, first stage, kind S
     - ``fq_records`` ``malformed_ptes`` ``random_init`` ``random_traffic`` ``reset_midtraffic``
   * - walk fault causes
     - ``c_vs_invalid`` (gcr_walk)
     - V clear or W without R, first stage, kind VS
     - ``napot_fence_page`` ``napot_mixed`` ``napot_sizes`` ``vs_fault_causes``
   * - walk fault causes
     - ``c_vs_reserved`` (gcr_walk)
     - reserved bits, first stage, kind VS
     - ``napot_mixed`` ``napot_reserved`` ``vs_fault_causes`` ``vs_faults``
   * - walk fault causes
     - ``c_vs_nonleaf_adu`` (gcr_walk)
     - pointer with A, D or U, first stage, kind VS
     - ``vs_fault_causes``
   * - walk fault causes
     - ``c_vs_no_leaf`` (gcr_walk)
     - pointer at level 0, first stage, kind VS
     - ``vs_fault_causes``
   * - walk fault causes
     - ``c_vs_misaligned`` (gcr_walk)
     - misaligned superpage, first stage, kind VS
     - ``vs_fault_causes``
   * - walk fault causes
     - ``c_g_bus_error_kind_g`` (gcr_walk)
     - bus error, G stage (walk of kind G)
     - ``svadu_bus_errors`` ``vs_fault_causes``
   * - walk fault causes
     - ``c_bus_error_kind_vs`` (gcr_walk)
     - bus error in a walk of kind VS
     - ``svadu_bus_errors`` ``vs_faults``
   * - walk fault causes
     - ``c_g_invalid`` (gcr_walk)
     - V clear or W without R, G stage
     - ``fq_guest`` ``napot_fence_page`` ``napot_mixed`` ``napot_random`` ``napot_sizes`` ``napot_two_stage`` ``vs_fault_causes`` ``vs_faults``
   * - walk fault causes
     - ``c_s1_napot_above`` (gcr_walk)
     - N on a leaf above level 0, first stage
     - ``malformed_ptes`` ``napot_reserved`` ``random_init`` ``random_traffic`` ``vs_fault_causes``
   * - walk fault causes
     - ``c_s1_napot_ppn`` (gcr_walk)
     - N on a level-0 leaf with ppn[3:0] other than 1000, first stage
     - ``malformed_ptes`` ``napot_mixed`` ``napot_reserved`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``vs_fault_causes`` ``vs_faults``
   * - walk fault causes
     - ``c_s1_napot_pointer`` (gcr_walk)
     - N on a pointer, first stage
     - ``malformed_ptes`` ``napot_reserved`` ``vs_fault_causes``
   * - walk fault causes
     - ``c_g_napot_above`` (gcr_walk)
     - N on a leaf above level 0, G stage, final GPA
     - ``napot_reserved`` ``vs_fault_causes``
   * - walk fault causes
     - ``c_g_napot_ppn`` (gcr_walk)
     - N on a level-0 leaf with ppn[3:0] other than 1000, G stage, final GPA
     - ``napot_mixed`` ``napot_reserved`` ``vs_fault_causes`` ``vs_faults``
   * - walk fault causes
     - ``c_g_napot_pointer`` (gcr_walk)
     - N on a pointer, G stage, final GPA
     - ``napot_reserved`` ``vs_fault_causes``
   * - walk fault causes
     - ``c_g_napot_implicit`` (gcr_walk)
     - any reserved N, G stage, implicit access
     - ``napot_reserved`` ``vs_faults``
   * - Svnapot sizes
     - ``c_napot_s_64k`` (gcr_walk)
     - a walk of kind S returns 64 KiB
     - ``ct_spread_napot`` ``fence_last_read`` ``fence_r2_superpage_fill`` ``fence_random`` ``malformed_ptes`` ``napot_fence_page`` ``napot_l1_reach`` ``napot_l2_reach`` ``napot_mixed`` ``napot_perf`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``sv39_sizes`` ``sv48_sizes`` ``svadu_napot``
   * - Svnapot sizes
     - ``c_napot_vs_bare_64k`` (gcr_walk)
     - a walk of kind VS under a Bare G stage returns 64 KiB
     - ``napot_mixed`` ``napot_random`` ``napot_sizes``
   * - Svnapot sizes
     - ``c_napot_64k_2m`` (gcr_walk)
     - a NAPOT first-stage leaf over a 2 MiB G-stage leaf translates
     - ``napot_fence_page`` ``napot_g_tables`` ``napot_l1_reach`` ``napot_mixed`` ``napot_perf`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``vs_sizes``
   * - Svnapot sizes
     - ``c_napot_2m_64k`` (gcr_walk)
     - a 2 MiB first-stage leaf over a NAPOT G-stage leaf translates
     - ``napot_g_tables`` ``napot_random`` ``napot_two_stage`` ``vs_sizes``
   * - Svnapot sizes
     - ``c_napot_64k_64k`` (gcr_walk)
     - NAPOT leaves at both stages translate
     - ``ct_spread_napot`` ``fence_random_guest`` ``napot_fence_page`` ``napot_g_tables`` ``napot_l1_reach`` ``napot_mixed`` ``napot_perf`` ``napot_random`` ``napot_two_stage`` ``svadu_napot`` ``vs_random`` ``vs_sizes``
   * - Svnapot sizes
     - ``c_napot_64k_4k`` (gcr_walk)
     - a NAPOT first-stage leaf over a 4 KiB G-stage leaf translates
     - ``ct_spread_napot`` ``fence_random_guest`` ``napot_g_tables`` ``napot_mixed`` ``napot_n2`` ``napot_random`` ``napot_sizes`` ``napot_two_stage`` ``svadu_napot`` ``vs_random`` ``vs_sizes``
   * - Svnapot sizes
     - ``c_napot_4k_64k`` (gcr_walk)
     - a 4 KiB first-stage leaf over a NAPOT G-stage leaf translates
     - ``ct_spread_napot`` ``fence_random_guest`` ``napot_g_tables`` ``napot_random`` ``napot_two_stage`` ``vs_random`` ``vs_sizes``
   * - Svnapot sizes
     - ``c_napot_g_64k`` (gcr_walk)
     - a walk of kind G returns 64 KiB
     - ``ct_spread_napot`` ``fence_random_guest`` ``napot_fence_page`` ``napot_l1_reach`` ``napot_mixed`` ``napot_perf`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``svadu_napot`` ``vs_sizes``
   * - Svnapot sizes
     - ``c_napot_g_implicit`` (gcr_walk)
     - a walk of kind VS translates after reading a first-stage PTE through a NAPOT G-stage leaf
     - ``napot_g_tables``
   * - leaf with A clear
     - ``c_s_a_clear_stop`` (gcr_walk)
     - a walk of kind S ends without a fault at a leaf with A clear and returns its bits
     - ``fence_random`` ``malformed_ptes`` ``napot_random`` ``napot_sizes`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``svadu_bus_errors`` ``svadu_coalesce`` ``svadu_fence_write`` ``svadu_modes`` ``svadu_napot`` ``svadu_retry`` ``svadu_zero``
   * - leaf with A clear
     - ``c_vs_a_clear_stop`` (gcr_walk)
     - a walk of kind VS under a G stage other than Bare ends without a fault at a first-stage leaf with A clear and returns its bits
     - ``fence_random_guest`` ``napot_random`` ``napot_sizes`` ``svadu_bus_errors`` ``svadu_coalesce`` ``svadu_fence_write`` ``svadu_modes`` ``svadu_napot`` ``svadu_zero`` ``vs_fault_causes`` ``vs_random``
   * - leaf with A clear
     - ``c_g_a_clear_stop`` (gcr_walk)
     - a walk of kind G, or of kind VS past a first-stage leaf with A set, ends without a fault at a final G-stage leaf with A clear and returns its bits
     - ``fence_random_guest`` ``napot_sizes`` ``svadu_bus_errors`` ``svadu_modes`` ``svadu_napot`` ``svadu_zero`` ``vs_fault_causes`` ``vs_faults`` ``vs_random``
   * - leaf with A clear
     - ``c_implicit_a_bit`` (gcr_walk)
     - a walk ends with a guest-page fault marked as an implicit-read A bit
     - ``fence_random_guest`` ``napot_g_tables`` ``svadu_bus_errors`` ``svadu_modes`` ``svadu_zero`` ``vs_faults`` ``vs_random``
   * - hardware A/D update
     - ``c_update_s_leaf_a`` (gcr_walk)
     - a private walk of kind S starts an update of its leaf for an access other than a store (A)
     - ``fence_random`` ``random_traffic`` ``svadu_bus_errors`` ``svadu_coalesce`` ``svadu_ct`` ``svadu_fence_write`` ``svadu_modes`` ``svadu_napot`` ``svadu_retry``
   * - hardware A/D update
     - ``c_update_s_leaf_d`` (gcr_walk)
     - a private walk of kind S starts an update of its leaf for a store (A and D)
     - ``fence_random`` ``random_traffic`` ``svadu_bus_errors`` ``svadu_coalesce`` ``svadu_ct`` ``svadu_fence_write`` ``svadu_modes`` ``svadu_napot`` ``svadu_newest_fill`` ``svadu_retry``
   * - hardware A/D update
     - ``c_update_vs_leaf`` (gcr_walk)
     - a private walk of kind VS under a G stage other than Bare starts an update of its first-stage leaf
     - ``fence_random_guest`` ``svadu_bus_errors`` ``svadu_coalesce`` ``svadu_ct`` ``svadu_fence_write`` ``svadu_modes`` ``svadu_napot`` ``vs_random``
   * - hardware A/D update
     - ``c_update_vs_bare_leaf`` (gcr_walk)
     - a private walk of kind VS under a Bare G stage starts an update of its first-stage leaf
     - ``svadu_ct`` ``svadu_modes``
   * - hardware A/D update
     - ``c_update_vs_table_gleaf`` (gcr_walk)
     - a private walk starts an update of the G-stage leaf of a VS PTE address (A)
     - ``fence_random_guest`` ``svadu_bus_errors`` ``svadu_ct`` ``svadu_modes`` ``vs_random``
   * - hardware A/D update
     - ``c_update_vs_leaf_page_d`` (gcr_walk)
     - a private walk starts an update of the G-stage leaf of the page that holds its VS leaf, before that leaf is written (A and D)
     - ``fence_random_guest`` ``svadu_ct`` ``svadu_modes`` ``vs_random``
   * - hardware A/D update
     - ``c_update_final_gleaf_a`` (gcr_walk)
     - a private walk of kind VS starts an update of the G-stage leaf of its final GPA for an access other than a store (A)
     - ``fence_random_guest`` ``svadu_coalesce`` ``svadu_modes`` ``vs_random``
   * - hardware A/D update
     - ``c_update_final_gleaf_d`` (gcr_walk)
     - a private walk of kind VS starts an update of the G-stage leaf of its final GPA for a store (A and D)
     - ``fence_random_guest`` ``svadu_coalesce`` ``svadu_ct`` ``svadu_modes`` ``vs_random``
   * - hardware A/D update
     - ``c_update_kind_g_a`` (gcr_walk)
     - a private walk of kind G starts an update of its leaf for an access other than a store (A)
     - ``fence_random_guest`` ``svadu_bus_errors`` ``svadu_ct`` ``svadu_modes`` ``svadu_napot``
   * - hardware A/D update
     - ``c_update_kind_g_d`` (gcr_walk)
     - a private walk of kind G starts an update of its leaf for a store (A and D)
     - ``fence_random_guest`` ``svadu_bus_errors`` ``svadu_ct`` ``svadu_modes`` ``svadu_napot``
   * - A/D update access fault
     - ``c_xread_okay`` (gcr_walk)
     - the exclusive read of an A/D update is answered OKAY
     - ``svadu_bus_errors``
   * - A/D update access fault
     - ``c_xread_slverr`` (gcr_walk)
     - the exclusive read of an A/D update is answered SLVERR
     - ``svadu_bus_errors``
   * - A/D update access fault
     - ``c_xread_decerr`` (gcr_walk)
     - the exclusive read of an A/D update is answered DECERR
     - ``svadu_bus_errors``
   * - A/D update access fault
     - ``c_write_error`` (gcr_walk)
     - the exclusive write of an A/D update is answered SLVERR or DECERR
     - ``svadu_bus_errors``
   * - A/D update retry
     - ``c_xread_changed`` (gcr_walk)
     - the exclusive read of an A/D update returns EXOKAY with a PTE other than the one that the walk used
     - ``svadu_coalesce`` ``svadu_retry``
   * - A/D update retry
     - ``c_write_lost`` (gcr_walk)
     - the exclusive write of an A/D update is answered OKAY (monitor lost)
     - ``svadu_coalesce`` ``svadu_retry``
   * - A/D update retry
     - ``c_write_lost_then_done`` (gcr_walk)
     - the exclusive write of an A/D update is answered EXOKAY after the walk has lost the monitor once
     - ``svadu_coalesce`` ``svadu_retry``
   * - A/D update retry
     - ``c_retry_changed`` (gcr_walk)
     - a walk ends with a retry result after a changed PTE
     - ``svadu_retry``
   * - A/D update retry
     - ``c_retry_lost`` (gcr_walk)
     - a walk ends with a retry result after a lost monitor
     - ``svadu_coalesce`` ``svadu_retry``
   * - implicit write denied
     - ``c_implicit_write_no_w`` (gcr_walk)
     - a walk ends with a guest-page fault on the implicit write of its VS leaf because the G-stage leaf of that leaf's page denies W
     - ``svadu_modes``
   * - implicit write denied
     - ``c_implicit_write_no_d`` (gcr_walk)
     - a walk ends with a guest-page fault on the implicit write of its VS leaf because the G-stage leaf of that leaf's page has D clear while ``gadue`` is clear
     - ``fence_random_guest`` ``svadu_modes`` ``vs_random``
   * - fence and A/D write
     - ``c_fence_write_out`` (gcr_walk)
     - a walker that a fence marked in an earlier cycle has an A/D write outstanding and raises its fence wait
     - ``fence_random`` ``fence_random_guest`` ``svadu_fence_write`` ``svadu_retry``
   * - fence and A/D write
     - ``c_fence_write_issue`` (gcr_walk)
     - a fence marks a walker in the cycle that the address of its A/D write is taken
     - ``svadu_fence_issue``
   * - translation modes
     - ``c_mode_sv39`` (gcr_walk)
     - a walk of kind S under Sv39 ends with a translation
     - ``ct_spread_modes`` ``detach_random`` ``detach_satp``
   * - translation modes
     - ``c_mode_sv48`` (gcr_walk)
     - a walk of kind S under Sv48 ends with a translation
     - ``ct_spread_modes`` ``detach_random`` ``detach_satp``
   * - translation modes
     - ``c_mode_sv57`` (gcr_walk)
     - a walk of kind S under Sv57 ends with a translation
     - ``ct_spread_modes`` ``detach_random`` ``detach_satp`` ``sv57_single``
   * - translation modes
     - ``c_mode_sv39x4`` (gcr_walk)
     - a walk of kind G under Sv39x4 ends with a translation
     - ``detach_hgatp``
   * - translation modes
     - ``c_mode_sv48x4`` (gcr_walk)
     - a walk of kind G under Sv48x4 ends with a translation
     - ``detach_hgatp``
   * - translation modes
     - ``c_mode_sv57x4`` (gcr_walk)
     - a walk of kind G under Sv57x4 ends with a translation
     - ``ct_spread_modes`` ``detach_hgatp`` ``gpa_wide`` ``sv57_two_stage``
   * - translation modes
     - ``c_mode_sv39_sv39x4`` (gcr_walk)
     - a two-stage walk of Sv39 over Sv39x4 ends with a translation
     - ``ct_spread_modes`` ``detach_hgatp`` ``detach_vsatp`` ``sv57_two_stage``
   * - translation modes
     - ``c_mode_sv39_sv48x4`` (gcr_walk)
     - a two-stage walk of Sv39 over Sv48x4 ends with a translation
     - ``ct_spread_modes`` ``detach_hgatp`` ``detach_vsatp`` ``sv57_two_stage``
   * - translation modes
     - ``c_mode_sv39_sv57x4`` (gcr_walk)
     - a two-stage walk of Sv39 over Sv57x4 ends with a translation
     - ``ct_spread_modes`` ``detach_hgatp`` ``detach_vsatp`` ``gpa_wide`` ``sv57_two_stage`` ``vs_random_modes``
   * - translation modes
     - ``c_mode_sv48_sv39x4`` (gcr_walk)
     - a two-stage walk of Sv48 over Sv39x4 ends with a translation
     - ``ct_spread_modes`` ``detach_hgatp`` ``detach_vsatp`` ``sv57_two_stage`` ``vs_random_modes``
   * - translation modes
     - ``c_mode_sv48_sv48x4`` (gcr_walk)
     - a two-stage walk of Sv48 over Sv48x4 ends with a translation
     - ``ct_spread_modes`` ``detach_hgatp`` ``detach_vsatp`` ``sv57_two_stage`` ``vs_random_modes``
   * - translation modes
     - ``c_mode_sv48_sv57x4`` (gcr_walk)
     - a two-stage walk of Sv48 over Sv57x4 ends with a translation
     - ``ct_spread_modes`` ``detach_hgatp`` ``detach_vsatp`` ``sv57_two_stage``
   * - translation modes
     - ``c_mode_sv57_sv39x4`` (gcr_walk)
     - a two-stage walk of Sv57 over Sv39x4 ends with a translation
     - ``ct_spread_modes`` ``detach_hgatp`` ``detach_vsatp`` ``sv57_two_stage`` ``vs_random_modes``
   * - translation modes
     - ``c_mode_sv57_sv48x4`` (gcr_walk)
     - a two-stage walk of Sv57 over Sv48x4 ends with a translation
     - ``ct_spread_modes`` ``detach_hgatp`` ``detach_vsatp`` ``sv57_two_stage`` ``vs_random_modes``
   * - translation modes
     - ``c_mode_sv57_sv57x4`` (gcr_walk)
     - a two-stage walk of Sv57 over Sv57x4 ends with a translation
     - ``ct_spread_modes`` ``detach_hgatp`` ``detach_vsatp`` ``gpa_wide`` ``sv57_two_stage`` ``vs_random_modes``
   * - 256 TiB pages
     - ``c_leaf_256t_first`` (gcr_walk)
     - a walk ends with a first-stage leaf at level 4
     - ``sv57_single`` ``sv57_two_stage`` ``fence_random`` ``detach_random`` ``vs_random_modes``
   * - 256 TiB pages
     - ``c_leaf_256t_g`` (gcr_walk)
     - a walk of kind G ends with a leaf at level 4
     - ``sv57_two_stage``
   * - 256 TiB pages
     - ``c_leaf_256t_s`` (gcr_walk)
     - a walk of kind S ends with a translation through a leaf at level 4
     - ``detach_random`` ``sv57_single``
   * - 256 TiB pages
     - ``c_leaf_256t_vs`` (gcr_walk)
     - a two-stage walk ends with a translation through a VS leaf at level 4
     - ``sv57_two_stage`` ``vs_random_modes``
   * - 256 TiB pages
     - ``c_leaf_256t_g_final`` (gcr_walk)
     - a two-stage walk ends with a translation through a G-stage leaf at level 4 for its final GPA
     - ``sv57_two_stage`` ``vs_random_modes``
   * - 256 TiB pages
     - ``c_leaf_256t_g_table`` (gcr_walk)
     - a two-stage walk ends with a translation after reading a VS PTE through a G-stage leaf at level 4
     - ``sv57_g_tables``
   * - 256 TiB pages
     - ``c_l1_hit_256t`` (gcr_l1tlb)
     - an L1 lookup hits an entry of 256 TiB
     - ``sv57_single`` ``l1_refill`` ``l2_refill``
   * - detach
     - ``c_detach_answer`` (gcr_walk)
     - a detached walk hands its result to the L2
     - ``detach_satp`` ``detach_vsatp`` ``detach_hgatp`` ``detach_random`` ``fence_random`` ``fence_last_read_ad`` ``svadu_fence_issue`` ``sv57_perf``
   * - detach
     - ``c_detach_walker_mark`` (gcr_walk)
     - a fence marks a walker that is not yet detached
     - ``detach_satp`` ``detach_vsatp`` ``detach_hgatp`` ``detach_random``
   * - detach
     - ``c_detach_walker_take`` (gcr_walk)
     - a walker takes a request of the fence's context in the fence cycle
     - ``detach_satp`` ``detach_vsatp`` ``detach_hgatp`` ``detach_random``
   * - detach
     - ``c_detach_queued_entry`` (gcr_l2bank)
     - a fence detaches a queued miss-table entry
     - ``detach_satp`` ``detach_vsatp`` ``detach_hgatp`` ``detach_random`` ``fence_random`` ``sv57_perf``
   * - detach
     - ``c_detach_lookup_input`` (gcr_l2bank)
     - a lookup issues detached after a fence met it waiting at the bank's input
     - ``detach_satp`` ``fence_fresh_fill``
   * - detach
     - ``c_detach_lookup_s1`` (gcr_l2bank)
     - a lookup issuing in A+1 of a matching fence is detached
     - ``detach_satp`` ``detach_hgatp`` ``detach_random`` ``fence_random`` ``fence_fresh_fill``
   * - detach
     - ``c_detach_lookup_s2`` (gcr_l2bank)
     - a lookup in S2 at a matching fence is detached
     - ``detach_satp`` ``detach_vsatp`` ``detach_hgatp`` ``detach_random`` ``fence_random``
   * - detach
     - ``c_detach_lookup_s3`` (gcr_l2bank)
     - a lookup in S3 at a matching fence is detached
     - ``detach_satp`` ``detach_vsatp`` ``detach_hgatp`` ``detach_random`` ``fence_random``
   * - detach
     - ``c_detach_wres`` (gcr_l2bank)
     - a walk result marked detached reaches S3 with waiters
     - ``detach_satp`` ``detach_vsatp`` ``detach_hgatp`` ``detach_random`` ``fence_random`` ``svadu_fence_issue``
   * - detach
     - ``c_detach_resend`` (gcr_l2bank)
     - a detached re-send from an L1 is looked up
     - ``detach_satp`` ``detach_vsatp`` ``detach_hgatp`` ``detach_random`` ``fence_random`` ``sv57_perf``
   * - detach
     - ``c_detach_entry_fill`` (gcr_l2bank)
     - the fill of a detached entry writes no array
     - ``detach_satp`` ``detach_vsatp`` ``detach_hgatp`` ``fence_fresh_fill``
   * - detach
     - ``c_l1_detached_answer`` (gcr_l1tlb)
     - a detached MSHR answers its request without a fill
     - ``detach_satp`` ``detach_vsatp`` ``detach_hgatp`` ``detach_random`` ``fence_random``
   * - detach
     - ``c_l1_detached_response`` (gcr_l1tlb)
     - an L2 response marked detached is taken and not filled
     - ``detach_satp`` ``detach_vsatp`` ``detach_hgatp`` ``detach_random`` ``fence_random``
   * - detach
     - ``c_l1_detach_waiting`` (gcr_l1tlb)
     - a fence marks an MSHR whose request waits for its grant
     - ``detach_satp`` ``fence_fresh_fill``
   * - detach
     - ``c_l1_detach_grant_at_mark`` (gcr_l1tlb)
     - a request is granted in the cycle in which a fence marks its MSHR
     - ``detach_satp`` ``fence_fresh_fill``
   * - detach
     - ``c_l1_detach_sent`` (gcr_l1tlb)
     - a fence detaches an MSHR whose request has left for the L2
     - ``detach_satp`` ``detach_vsatp`` ``detach_hgatp`` ``detach_random``
   * - fault-queue overflow
     - ``c_fault_queue_full`` (gcr_csr_fq)
     - the fault queue holds 16 records
     - ``bus_errors`` ``count_kinds`` ``fence_random`` ``fence_random_guest`` ``fq_overflow`` ``malformed_ptes`` ``many_waiters`` ``napot_g_tables`` ``napot_mixed`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``permissions`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``same_page_mixed`` ``svadu_bus_errors`` ``svadu_modes`` ``svadu_zero`` ``vs_fault_causes`` ``vs_faults`` ``vs_random`` ``vs_sizes``
   * - fault-queue overflow
     - ``c_fault_queue_overflow`` (gcr_csr_fq)
     - OVERFLOW counts a dropped record
     - ``bus_errors`` ``count_kinds`` ``fence_random`` ``fence_random_guest`` ``fq_overflow`` ``malformed_ptes`` ``many_waiters`` ``napot_g_tables`` ``napot_mixed`` ``napot_random`` ``napot_reserved`` ``napot_sizes`` ``napot_two_stage`` ``permissions`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``same_page_mixed`` ``svadu_bus_errors`` ``svadu_modes`` ``svadu_zero`` ``vs_fault_causes`` ``vs_faults`` ``vs_random`` ``vs_sizes``
   * - reset in mid-traffic
     - ``c_reset_requests_in_flight`` (gcr_top)
     - reset rises with translate requests unanswered
     - ``reset_midtraffic``
   * - reset in mid-traffic
     - ``c_reset_fence_outstanding`` (gcr_top)
     - reset rises with a fence outstanding
     - ``fence_reset``
   * - reset in mid-traffic
     - ``c_reset_apb_access`` (gcr_top)
     - reset rises during an APB transfer
     - ``csr_first_cycle`` ``csr_reset_midaccess``
   * - first cycle after reset
     - ``c_first_cycle_fence`` (gcr_top)
     - a fence is accepted in the first cycle after reset
     - ``fence_reset`` ``fence_smoke``
   * - first cycle after reset
     - ``c_first_cycle_apb_setup`` (gcr_top)
     - an APB setup phase is in the first cycle after reset
     - ``csr_first_cycle`` ``csr_key_status`` ``csr_rw_reset``
   * - first cycle after reset
     - ``c_first_cycle_request`` (gcr_top)
     - a translate request is accepted in the first cycle after reset
     - ``key_late`` ``random_init`` ``random_traffic`` ``reset_midtraffic`` ``vs_random``
   * - hardware A/D update
     - ``c_ad_write_landed`` (gcr_top)
     - an A/D write is answered EXOKAY on the AXI master
     - ``fence_random`` ``fence_random_guest`` ``random_traffic`` ``svadu_coalesce`` ``svadu_ct`` ``svadu_fence_write`` ``svadu_modes`` ``svadu_napot`` ``svadu_newest_fill`` ``svadu_retry`` ``vs_random``
   * - A/D update retry
     - ``c_ad_write_monitor_lost`` (gcr_top)
     - an A/D write is answered OKAY on the AXI master (monitor lost)
     - ``svadu_coalesce`` ``svadu_retry``
   * - implicit write denied
     - ``c_implicit_write_fault`` (gcr_top)
     - a core port answers a guest-page fault with ``s_xlat_rsp_implicit_write`` set
     - ``fence_random_guest`` ``svadu_modes`` ``vs_random``
   * - fence and A/D write
     - ``c_fence_meets_ad_write`` (gcr_top)
     - a fence is accepted while an A/D write is outstanding on the AXI master
     - ``fence_random`` ``fence_random_guest`` ``svadu_fence_write`` ``svadu_retry``

