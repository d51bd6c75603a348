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
    gcr_sdn: fence queue, stale marks, scans and probes (not yet built)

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

The response path never refuses. An L1 takes a miss only while it has fewer
than two misses outstanding and fewer than three misses and undelivered
responses together, so every L2 response has a place waiting for it. A bank
issues an op only when its output queue has room for that op's one entry, and
a fill's entry carries a waiter vector that the arb delivers one response per
L1 per cycle. A core that holds its response channel therefore stalls its own
L1s and nothing else.

L1 TLB
------

Each L1 entry holds the page number tag, the effective page size, the kind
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
domain changes only with that domain's own hits and fills.

An L2 response of type retry (the bank's miss table was full) is re-sent when
the bank wakes that domain. A wake-up that arrives while the request is still
on its way is latched, so the retry is re-sent at once instead of waiting for
a wake-up that has already passed.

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
flag and domain of every entry are flops beside the RAM, so fences and domain
flushes clear entries in one cycle and never write the RAM. PLRU state is in
flops too. Only fills write the RAM.

Ops enter one in-order pipeline: maintenance, then fills, then lookups. A fill
reads its set in S1, drops itself in S2 if a matching entry exists and picks
its victim through ``gcr_repl``, and in S3 writes the whole set word, frees its
miss-table entry and puts one output entry with its waiter vector. Because the
RAM has one port and is written in S3, a fill keeps the bank to itself from S1
to its write. A lookup issued behind it reads the written set and sees either
the new entry or, before the write, the still-pending miss.

The miss table has eight entries per bank. An entry holds the walk context,
the key generation, its state (queued or walking) and a waiter vector with a
bit per MSHR. Matching and allocation both happen in S3, in op order, so two
cores that miss on the same page in one cycle share one walk. A miss that
finds the table full gets a retry response and its domain is recorded. When an
entry frees, it is reserved for the next recorded domain in round-robin order
for 32 cycles and a wake-up naming the bank and domain is broadcast. A
reservation that lapses counts as a fresh free.

The superpage array holds 2 MiB, 1 GiB and 512 GiB effective pages in flops
with a compare port per bank. Its single write port compares the new entry
with every valid entry and drops a duplicate, so the array never holds two
entries that match one lookup. At most one fill enters S1 per cycle over the
four banks, so superpage writes never collide.

Replacement and partitioning
----------------------------

A fill's candidates are the ways in its domain's mask that are invalid or hold
the same domain. An invalid candidate is taken first, otherwise the tree PLRU
of the domain's own ways picks one. A domain with k ways in its mask keeps its
k-1 node bits in the PLRU bits of its own ways, so with disjoint masks no
domain's accesses change another's victim. The superpage array uses the same
mask over its ``L2_WAYS`` groups and a per-domain round-robin pointer.

Walkers
-------

A walker runs one walk at a time with at most one read outstanding. It faults
the whole walk only for causes that hold for every access (invalid or reserved
PTE, misaligned superpage, A=0, G-stage U=0, a G-stage fault on an implicit
PTE read, bus error), and otherwise returns both stages' leaf bits, the sizes
and the GPA, so the result does not depend on which waiter started the walk.
The walk cache holds non-leaf PTEs tagged with level, address prefix, kind,
ASID, VMID and domain, and a walk starts at the deepest level that hits. Each
domain has a quota in the walk cache, so one domain cannot evict another's
entries. ``gcr_axi`` issues the walkers' reads round robin with ARID equal to
the walker index and buffers read data per walker, so RREADY never waits.

RAMs
----

``gcr_ram`` is the only place where storage is inferred as RAM. Up to 4,096
bits it is built from flops. Larger arrays are tiled from the ASAP7 one-port
SRAM macros, which have no write mask; this is why a fill rewrites the whole
set word. Arrays that are searched in parallel (L1 CAMs, the superpage array,
walk caches, miss tables) are flops whatever their size.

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

Every counter event is registered on arrival. In the next cycle each event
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

The shootdown unit is not yet built. Its ordering rules were settled first in
two Murphi models, one of the messages between fence, walkers, banks and L1s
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
