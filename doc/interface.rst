Goldcrest-TLB interface specification
=====================================

Goldcrest-TLB translates RV64 virtual addresses for 2 to 16 cores. Each core
has a translate port and a fence port. Page-table reads leave through one AXI4
read master, policy is set through an APB4 slave, and keys for the L2 index
arrive on an entropy port. This document defines everything that is visible at
these ports. Unless stated otherwise, a value named here is exact and a test
may check it.

The block has one clock (``clk``) and one synchronous, active-high reset
(``rst``). There are no clock domain crossings.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Name
     - Default
     - Range
     - Meaning
   * - ``NCORES``
     - 8
     - 2 to 16
     - cores, each with a translate port and a fence port
   * - ``L1_ENTRIES``
     - 32
     - 8 to 64
     - entries of each L1 TLB (two per core)
   * - ``L2_ENTRIES``
     - 2048
     - 512 to 8192
     - 4 KiB entries of the shared L2 set array
   * - ``L2_WAYS``
     - 8
     - 4 to 16
     - L2 ways; sets per bank ``L2_ENTRIES / L2_WAYS / 4`` must be a power of two from 8 to 512
   * - ``NWALKERS``
     - 6
     - 2 to 8
     - page-table walkers, one AXI ID each
   * - ``NDOMAINS``
     - 16
     - 2 to 16
     - domains; a request tag at or above ``NDOMAINS`` is a request error
   * - ``SP_ENTRIES``
     - 128
     - 16 to 128
     - superpage array entries, a multiple of ``L2_WAYS``
   * - ``PWC_ENTRIES``
     - 64
     - 8 to 64
     - entries of each of the two walk caches

A value out of range stops elaboration.

Ports
-----

Per-core signals are packed into vectors: the field of core ``c`` with width
``W`` is at bits ``[c*W +: W]``.

Translate request
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width per core
     - Direction
     - Meaning
   * - ``s_xlat_valid``
     - 1
     - in
     - request valid
   * - ``s_xlat_ready``
     - 1
     - out
     - request accepted when valid and ready are both high
   * - ``s_xlat_tag``
     - 8
     - in
     - returned with the response; a tag must not be reused while outstanding
   * - ``s_xlat_va``
     - 64
     - in
     - virtual address (for V=1 with vsatp Bare, the guest physical address)
   * - ``s_xlat_access``
     - 2
     - in
     - 0 fetch, 1 load, 2 store, 3 load needing execute permission (HLVX)
   * - ``s_xlat_priv``
     - 2
     - in
     - 0 U, 1 S, 3 M (2 is reserved and is a request error); for V=1 the virtual privilege
   * - ``s_xlat_virt``
     - 1
     - in
     - virtualization mode V (two-stage translation)
   * - ``s_xlat_sum``
     - 1
     - in
     - SUM for the first stage (sstatus.SUM, or vsstatus.SUM when V=1)
   * - ``s_xlat_mxr``
     - 1
     - in
     - MXR for the first stage (for V=1, vsstatus.MXR or sstatus.MXR)
   * - ``s_xlat_gmxr``
     - 1
     - in
     - MXR for the G stage (sstatus.MXR of HS mode)
   * - ``s_xlat_asid``
     - 16
     - in
     - ASID of satp (V=0) or vsatp (V=1)
   * - ``s_xlat_vmid``
     - 14
     - in
     - VMID of hgatp; ignored when V=0
   * - ``s_xlat_domain``
     - 4
     - in
     - domain tag
   * - ``s_xlat_satp_mode``
     - 4
     - in
     - first-stage mode: satp.MODE (V=0) or vsatp.MODE (V=1); 0 Bare, 8 Sv39, 9 Sv48, 10 Sv57
   * - ``s_xlat_satp_ppn``
     - 44
     - in
     - first-stage root PPN (a guest physical page number when V=1)
   * - ``s_xlat_hgatp_mode``
     - 4
     - in
     - G-stage mode: 0 Bare, 8 Sv39x4, 9 Sv48x4, 10 Sv57x4; ignored when V=0
   * - ``s_xlat_hgatp_ppn``
     - 44
     - in
     - G-stage root PPN (the root table is 16 KiB and aligned to 16 KiB; bits 1:0 are ignored)
   * - ``s_xlat_adue``
     - 1
     - in
     - hardware A/D update at the first stage: menvcfg.ADUE (V=0) or henvcfg.ADUE (V=1)
   * - ``s_xlat_gadue``
     - 1
     - in
     - hardware A/D update at the G stage: menvcfg.ADUE; ignored when V=0

Translate response
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width per core
     - Direction
     - Meaning
   * - ``s_xlat_rsp_valid``
     - 1
     - out
     - response valid
   * - ``s_xlat_rsp_ready``
     - 1
     - in
     - response taken when valid and ready are both high
   * - ``s_xlat_rsp_tag``
     - 8
     - out
     - tag of the request
   * - ``s_xlat_rsp_pa``
     - 56
     - out
     - physical address; zero when ``fault`` is set
   * - ``s_xlat_rsp_fault``
     - 1
     - out
     - the request raises an exception
   * - ``s_xlat_rsp_cause``
     - 5
     - out
     - RISC-V exception code when ``fault`` is set (1, 5, 7, 12, 13, 15, 20, 21, 23), zero otherwise
   * - ``s_xlat_rsp_gpa``
     - 64
     - out
     - guest physical address of the access for a guest-page fault (causes 20, 21, 23), zero otherwise (see Walk faults)
   * - ``s_xlat_rsp_implicit``
     - 1
     - out
     - the guest-page fault happened on an implicit access to a first-stage PTE
   * - ``s_xlat_rsp_implicit_write``
     - 1
     - out
     - with ``implicit``: the implicit access was the write of a first-stage A/D update (the core writes htinst 0x3020 rather than 0x3000)

Fence
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width per core
     - Direction
     - Meaning
   * - ``s_fence_valid``, ``s_fence_ready``
     - 1, 1
     - in, out
     - fence request handshake; two slots per core (see Fences)
   * - ``s_fence_op``
     - 2
     - in
     - 0 FENCE, 1 INVAL, 2 ORDER (3 is reserved and acts as FENCE); an ORDER ignores the type, address and filters below
   * - ``s_fence_type``
     - 2
     - in
     - 0 SFENCE.VMA or SINVAL.VMA, 1 HFENCE.VVMA or HINVAL.VVMA, 2 HFENCE.GVMA or HINVAL.GVMA (3 is reserved and treated as 2)
   * - ``s_fence_addr``, ``s_fence_addr_valid``
     - 64, 1
     - in
     - virtual address (SFENCE.VMA, HFENCE.VVMA) or guest physical address (HFENCE.GVMA, unshifted); only bits 58:12 are used
   * - ``s_fence_asid``, ``s_fence_asid_valid``
     - 16, 1
     - in
     - ASID filter (ignored for HFENCE.GVMA)
   * - ``s_fence_vmid``, ``s_fence_vmid_valid``
     - 14, 1
     - in
     - VMID filter; HFENCE.VVMA always applies to the given VMID, whatever ``vmid_valid`` says
   * - ``s_fence_domain``
     - 4
     - in
     - issuing domain
   * - ``s_fence_domain_only``
     - 1
     - in
     - apply the fence to entries of the issuing domain only
   * - ``s_fence_done_valid``, ``s_fence_done_ready``
     - 1, 1
     - out, in
     - completion handshake of the core's FENCE or ORDER; an INVAL has none

AXI4 master
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - 1, 1
     - read address handshake
   * - ``m_axi_arid``
     - 3
     - walker index, below ``NWALKERS``
   * - ``m_axi_araddr``
     - 56
     - PTE address, 8-byte aligned
   * - ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - 8, 3, 2
     - always 0 (one beat), 3 (8 bytes), 1 (INCR)
   * - ``m_axi_arprot``, ``m_axi_arcache``
     - 3, 4
     - always 3'b001 (privileged, secure, data) and 4'b0011 (normal, non-cacheable, bufferable)
   * - ``m_axi_arlock``
     - 1
     - exclusive read, the first half of an A/D update
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - 1, 1
     - read data handshake; ``m_axi_rready`` is high whenever the block is out of reset
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - 3, 64, 2, 1
     - read data; ``rlast`` is ignored
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - 1, 1
     - write address handshake
   * - ``m_axi_awid``, ``m_axi_awaddr``
     - 3, 56
     - walker index, and the address of the PTE being updated
   * - ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - 8, 3, 2
     - always 0, 3, 1
   * - ``m_axi_awprot``, ``m_axi_awcache``, ``m_axi_awlock``
     - 3, 4, 1
     - always 3'b001, 4'b0011 and 1: every write is exclusive
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - 1, 1
     - write data handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - 64, 8, 1
     - the whole PTE, ``wstrb`` all ones, ``wlast`` always 1
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - 1, 1
     - write response handshake; ``m_axi_bready`` is high whenever the block is out of reset
   * - ``m_axi_bid``, ``m_axi_bresp``
     - 3, 2
     - write response

A read with ``RRESP`` OKAY (0) or EXOKAY (1) returns good data, and SLVERR (2)
or DECERR (3) is a bus error. For an exclusive read, OKAY means that the
address has no exclusive support. A write answered EXOKAY has been done.
OKAY to an exclusive write means that the monitor was lost and the memory was
not written. An exclusive write always goes to the address of the same ID's
last exclusive read that returned EXOKAY, with the same ``AxCACHE`` and
``AxPROT``.

Each walker has at most one transaction outstanding, read or write, so at
most ``NWALKERS`` are outstanding and the slave may answer them in any order
across IDs. The address and data of a write are offered together, and the
slave may take them in either order.

APB4, entropy and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - 12
     - byte address; registers are 32-bit and word aligned
   * - ``s_apb_pwdata``, ``s_apb_pstrb``, ``s_apb_pprot``
     - 32, 4, 3
     - write data; strobes other than 4'b1111 on a write return PSLVERR; ``pprot`` is ignored
   * - ``s_apb_pready``, ``s_apb_prdata``, ``s_apb_pslverr``
     - 1, 32, 1
     - response
   * - ``s_entropy_valid``, ``s_entropy_ready``, ``s_entropy_data``
     - 1, 1, 64
     - key material from the TRNG
   * - ``irq``
     - 1
     - fault queue not empty and interrupt enabled (level)

Handshakes and reset
--------------------

Every channel uses the usual valid/ready rule: a transfer happens in a cycle
where both are high, a source holds valid and its payload stable until the
transfer, and valid never depends on ready. ``s_xlat_ready`` may depend on
``s_xlat_access`` of the same core, because fetches and other accesses go to
different L1 TLBs, but it never depends on ``s_xlat_valid``.

While ``rst`` is high every ready and valid output of the block is low
(``s_apb_pready`` included), and no transfer is accepted. Reset clears every
L1 and L2 entry, MSHR, miss table, walker, walk cache, fence slot and key. The
contents of the L2 set RAM are not reset, so the first cycle after reset must
work from arbitrary RAM contents. Outstanding AXI reads and writes are abandoned,
so the AXI slave must be reset together with the block.

Translate responses return out of order and are matched by tag. Each accepted
request gets exactly one response. A core may hold ``s_xlat_rsp_ready`` low for
any time, and this stalls only its own L1 TLBs.

Translation
-----------

Request decoding
~~~~~~~~~~~~~~~~

The effective translation of a request is chosen as follows.

.. list-table::
   :header-rows: 1

   * - Condition
     - Kind
     - Result
   * - ``priv`` = M (whatever V)
     - none
     - PA = VA[55:0], no lookup, no checks
   * - V=0 and satp mode Bare
     - none
     - PA = VA[55:0], no lookup
   * - V=0, satp mode Sv39, Sv48 or Sv57
     - S
     - single-stage translation
   * - V=1, vsatp Bare, hgatp Bare
     - none
     - PA = VA[55:0], no lookup
   * - V=1, vsatp Sv39, Sv48 or Sv57, hgatp any
     - VS
     - two-stage translation (G stage Bare passes the GPA through)
   * - V=1, vsatp Bare, hgatp Sv39x4, Sv48x4 or Sv57x4
     - G
     - G-stage translation of the GPA in ``s_xlat_va``

The following are request errors, answered with an access fault (cause 1, 5 or
7 by access type) without any lookup: a domain tag at or above ``NDOMAINS``
(in every privilege mode, M included), the reserved privilege encoding 2, and
a mode encoding other than 0, 8, 9 or 10 in a stage that the request uses.
A request error takes precedence over the canonical and GPA range checks.
The first-stage and G-stage modes combine freely, and a request whose modes
are both from release 1.2 gets exactly the translation, fault and timing of
release 1.2.

Before any lookup, a VA of kind S or VS must be canonical, or the request gets
a page fault. The GPA of a kind G request must fit the G-stage mode, or the
request gets a guest-page fault with ``gpa`` equal to the request's whole
64-bit address and ``implicit`` clear.

.. list-table::
   :header-rows: 1

   * - First-stage mode
     - Canonical VA
     - G-stage mode
     - GPA range
   * - Sv39
     - bits 63:39 equal bit 38
     - Sv39x4
     - 41 bits, bits 63:41 zero
   * - Sv48
     - bits 63:48 equal bit 47
     - Sv48x4
     - 50 bits, bits 63:50 zero
   * - Sv57
     - bits 63:57 equal bit 56
     - Sv57x4
     - 59 bits, bits 63:59 zero

Causes
~~~~~~

.. list-table::
   :header-rows: 1

   * - Fault class
     - Fetch
     - Load or HLVX
     - Store
   * - access fault (request error, bus error during the walk)
     - 1
     - 5
     - 7
   * - page fault (first stage, or non-canonical VA)
     - 12
     - 13
     - 15
   * - guest-page fault (G stage)
     - 20
     - 21
     - 23

Walk faults
~~~~~~~~~~~

A walk follows the RISC-V privileged specification for Sv39, Sv48, Sv57,
Sv39x4, Sv48x4 and Sv57x4, with hardware A/D update only where the request
enables it (see Hardware A/D update). The whole translation faults, whatever the
access, when the walk meets any of these: a PTE with V=0 or with W=1 and R=0;
nonzero bits 60:54; nonzero PBMT (bits 62:61); a reserved use of N (bit 63,
see Svnapot below); a non-leaf PTE with A, D or U set; a leaf at level 0 that is not
found (a non-leaf at level 0); a misaligned superpage; a leaf with A=0 whose
stage does not update it; a G-stage leaf with U=0; a G-stage leaf that denies the implicit read of a
first-stage PTE (R=0, unless X=1 and ``gmxr``); a G-stage input (the address
of a first-stage PTE, or the final GPA) outside the range of the G-stage mode,
which faults without a G-stage read; and a bus error on any read.
A fault in the first stage is a page fault. A fault in the G stage is a
guest-page fault; its GPA is the guest physical address being translated (the
final GPA of the access, or the address of the first-stage PTE for an implicit
access, which also sets ``implicit``). A bus error is an access fault.

The GPA of a guest-page fault is reported whole on ``s_xlat_rsp_gpa`` and in
the fault queue. The address of a first-stage PTE or the GPA of a first-stage
leaf has up to 56 bits, a GPA translated under Sv57x4 up to 59 bits, and the
out-of-range GPA of a kind G request is reported as the request carried it,
with all 64 bits. Release 1.2 reported only bits 49:0 of a first-stage GPA at
or above 2^50. This is corrected in release 1.3 for every mode.

When the final G-stage translation faults, the first-stage leaf has already
been read. The block then checks the first-stage permissions and D bit of the
request first, and reports a page fault if they fail. Only if they pass is the
guest-page fault (or access fault, for a bus error) reported.

Sv57 and Sv57x4
~~~~~~~~~~~~~~~

Sv57 and Sv57x4 walk five levels, 4 down to 0. The PTE format is that of Sv39
and Sv48, and ``ppn[4]`` of a PTE (bits 53:46) is 8 bits wide. The Sv57x4
root table is 16 KiB and aligned to 16 KiB, like the other G-stage roots, and
is indexed by GPA bits 58:48. A leaf at level 4 maps 256 TiB and is
misaligned unless its PPN bits 35:0 are zero. NAPOT leaves stay at level 0.

A two-stage walk reads at most 35 PTEs (five first-stage PTEs, each behind a
five-level G-stage walk, and the five G-stage PTEs of the final GPA), and a
single-stage or kind G walk at most five. The read counts of every mode pair
are given under Constant-time mode.

Svnapot
~~~~~~~

The block implements Svnapot with 64 KiB pages at the first stage (kinds S and
VS) and at the G stage, including the G-stage translation of the addresses of
VS-stage PTEs. A leaf with N=1 is a 64 KiB NAPOT page only at level 0 and only
when its ``ppn[3:0]`` is 1000. The leaf page number then takes bits 3:0 from
the page being translated (VA bits 15:12 at the first stage, GPA bits 15:12 at
the G stage). Every other use of N=1 is reserved and faults as any reserved
encoding does:

.. list-table::
   :header-rows: 1

   * - PTE
     - First stage
     - G stage
   * - leaf with N=1 at level 1 or above
     - page fault
     - guest-page fault
   * - leaf with N=1 at level 0 and ``ppn[3:0]`` other than 1000
     - page fault
     - guest-page fault
   * - non-leaf PTE with N=1
     - page fault
     - guest-page fault

A G-stage fault met while translating the address of a VS-stage PTE sets
``implicit``, as for any other G-stage fault on an implicit read. A NAPOT leaf
sits at level 0, so it changes no read count, in constant-time mode included.

The effective page sizes are 4 KiB, 64 KiB, 2 MiB, 1 GiB, 512 GiB and 256
TiB, in that order, and a two-stage translation takes the smaller of its two
leaf sizes.
A NAPOT first-stage leaf over a 4 KiB G-stage page therefore gives a 4 KiB
translation, and such a translation stands for its own page only (see
Matching).

Software must write the sixteen PTEs of a NAPOT range alike. Where they
differ, a translation of a page p may come from p's own PTE or, as the
Svnapot chapter of the privileged specification allows, from the PTE of any
other page of p's 64 KiB range that is a valid NAPOT leaf reached through the
same tables, with that PTE's ``ppn[3:0]`` replaced by p's. No L1 TLB and no
superpage array ever holds two entries that match one lookup. When a lookup
hits both the L2 set array and the superpage array, the superpage array's
entry is used.

Hardware A/D update
~~~~~~~~~~~~~~~~~~~

The block implements Svadu at the first stage (kinds S and VS) and at the G
stage. Each request carries two enables: ``adue`` for the first stage
(menvcfg.ADUE when V=0, henvcfg.ADUE when V=1) and ``gadue`` for the G stage
(menvcfg.ADUE). A request whose enables are both zero gets exactly the
translation or fault of release 1.1, and the block writes nothing for it.

A stage needs an update when its leaf passes every check of that stage for
the access but has A=0, or the access writes and the leaf has D=0. The checks
are those of Permission checks for the request's own access, and for the
implicit accesses of a two-stage walk:

.. list-table::
   :header-rows: 1

   * - Leaf
     - Access checked
     - Bits set
   * - G-stage leaf of a VS-stage PTE address (implicit read)
     - U, and R (or X with ``gmxr``)
     - A
   * - G-stage leaf of the page that holds the VS-stage leaf, before that leaf is written (implicit write)
     - U and W
     - A and D
   * - first-stage leaf (S or VS)
     - the request's access, ``priv``, ``sum``, ``mxr``
     - A, and D for a store
   * - G-stage leaf of the final GPA, or the leaf of a kind-G translation
     - the request's access as a U-mode access, ``gmxr``
     - A, and D for a store

Updates are made in the order of the translation algorithm: the G-stage leaf
of each VS-stage PTE address before that PTE is read, then the G-stage leaf
of the VS leaf's page, then the VS leaf, then the G-stage leaf of the final
GPA. A stage whose enable is zero is never written. When it needs an update,
the request faults as in release 1.1 (page fault, or guest-page fault with
the GPA at the G stage). For the implicit write, a G-stage leaf that denies
W, or that has D=0 while ``gadue`` is zero, gives a guest-page fault whose GPA
is the address of the VS-stage leaf, with ``s_xlat_rsp_implicit`` and
``s_xlat_rsp_implicit_write`` set. D at the first stage is set for a store
that passes the first stage even when the G stage then faults.

A translation that needs no update is served as before, from the L1, the L2
or a shared walk. A translation that needs one is walked by a private walk,
which serves only its own request and shares no walk with another request.
Outside constant-time mode this costs a second walk: the first walk, which
may be shared, finds the clear bit and the request is then walked again
privately, mostly through the walk caches. A request of a constant-time
domain with an enable set walks privately at its first L2 miss, so it needs
one walk (see Constant-time mode).

A private walk updates a PTE by an exclusive pair on the AXI master:

1. An exclusive read of the PTE. ``EXOKAY`` with the value that the walk had
   read goes on to step 2. ``EXOKAY`` with another value is checked as the
   PTE of that level. If it is a leaf that passes the same checks, it becomes
   the value that the walk has read, and the walk goes on to step 2 with it,
   even if its bits are already set. Its PPN and bits then form the
   translation.
   Otherwise the update is abandoned and retried (below). ``OKAY`` means that
   the memory has no exclusive support at that address. It gives an access
   fault, as does ``SLVERR`` or ``DECERR``, and nothing is written.
2. An exclusive write of that value with A set, and D set where the table
   above says so. ``EXOKAY`` completes the update. ``OKAY`` (the monitor was
   lost) returns to step 1 once. ``SLVERR`` or ``DECERR`` gives an access
   fault.

A second changed value, or a second lost monitor, in one update abandons the
walk: nothing is cached and the request is walked privately again from the
root, behind the walks of other domains. So no walk takes more than its
reads plus two exclusive pairs for each update, and a PTE that another
master keeps writing holds no walker for long. The response of a request
leaves the block only after the ``EXOKAY`` of its last write, so the update
is visible in memory before the access that needed it. An access fault from
an update is reported with the cause of the request's access type.

The number of AXI writes depends on the A/D state of the tables and on other
requests: a request whose bits another walk set before its private walk read
the PTE writes nothing, and two requests may both write a PTE with the same value.

Only the walked PTE of a NAPOT range is written. The 64 KiB translation then
serves all sixteen pages with that PTE's bits, so software reads the A and D
of a range as the OR of its sixteen PTEs, as the Svnapot chapter of the
privileged specification allows.

A translation with A=0 at a stage is never cached. Every TLB structure keeps
the newest translation of a page: a fill replaces every entry of its domain
that overlaps it, compared under the larger of the two page sizes, so a
translation with D set replaces the cached one with D clear and a later store
hits.

Permission checks
~~~~~~~~~~~~~~~~~

Permissions are checked for every request against the leaf bits, whether the
translation came from an L1 hit, an L2 hit or a walk, and a shared walk never
changes another request's result. The first stage uses ``priv``, ``sum`` and
``mxr``:

* a fetch needs X, and in S mode the page must not have U set;
* a load needs R, or X when ``mxr`` is set; HLVX needs X;
* a store needs W, and D set (a store to a page with D=0 gets a page fault
  unless ``adue`` lets the block set D);
* in U mode the page must have U set; in S mode a U page is allowed for loads
  and stores only when ``sum`` is set.

The G stage treats every access as a U-mode access: a fetch needs X, a load
needs R or X with ``gmxr``, HLVX needs X, and a store needs W and D. A clear A, or D on a store, is set
instead of faulting where the stage's enable allows it.
A first-stage failure is a page fault with ``gpa`` zero. A G-stage failure is
a guest-page fault with the GPA of the access.

Physical address
~~~~~~~~~~~~~~~~

For a page of size 4 KiB, 64 KiB, 2 MiB, 1 GiB, 512 GiB or 256 TiB, PA is the
leaf PPN with the low 0, 4, 9, 18, 27 or 36 bits replaced by the VA's (or
GPA's) page number bits, and the 12-bit offset appended. The effective page
size of a two-stage translation is the smaller of the two leaf sizes. PA is
56 bits.

Timing
------

Cycle 0 is the cycle in which a request is accepted.

.. list-table::
   :header-rows: 1

   * - Case
     - First cycle the response can be valid
   * - L1 hit, Bare, M mode, request error, canonical or range fault
     - 1
   * - L2 hit (set array or superpage array)
     - 7, that is six cycles after the L1 miss in cycle 1
   * - walk
     - after the walk's reads, plus about 8 cycles

These figures hold when the core's response channel is ready and nothing else
competes for the same L1 response path. Back-to-back L1 hits are accepted one
per cycle. An L1 TLB has two misses outstanding and holds at most three misses
and undelivered miss responses together, so a third miss to the same L1 waits
at the port. With every core interleaving fetch and data requests to random
pages that are resident in the L2 and no walks pending, the L2 sustains at
least 3.2 lookups per cycle at the default size.

Keyed index
-----------

The L2 set array is indexed by a keyed function of the page number and the
VMID, with one 192-bit key per domain. The function is exact, so a testbench
can compute which bank and set a page uses.

Inputs are the page number ``vpn = addr[58:12]`` (47 bits, the GPA for kind G
and the VA otherwise, for every mode), the VMID used for indexing
``vmid_idx`` (the request's VMID when V=1, and 0 when V=0 or for an SFENCE.VMA
probe) and the domain's key ``{P, W1, W0}``, three 64-bit words where ``W0``,
``W1`` and ``P`` are the first, second and third entropy words drawn for the
domain.

1. ``x = {3'b0, vmid_idx[13:0], vpn[46:0]}`` (64 bits), so ``x[0]`` is
   ``vpn[0]`` (address bit 12) and ``x[60:47]`` is the VMID.
2. For round ``r`` = 0 then 1:

   a. ``x = x ^ Wr``.
   b. Each nibble ``x[4i+3:4i]`` is replaced by ``S[nibble]`` with
      S = C, 5, 6, B, 9, 0, A, D, 3, E, F, 8, 4, 7, 1, 2 (S[0] = C).
   c. Six butterfly stages ``g`` = 0 to 5 run in that order. Stage ``g``
      pairs bit ``j`` with bit ``j + 2^g`` for every ``j`` whose bit ``g`` is
      clear; these 32 pairs are numbered ``p`` = 0 to 31 in increasing ``j``.
      Pair ``p`` swaps its two bits when key bit
      ``P[(11*(6*r + g) + p) mod 64]`` is 1.

3. Fold: ``f[i]`` is the XOR of every ``x[j]`` with ``j mod 11 == i``, for
   ``i`` = 0 to 10.
4. Bank is ``f[1:0]``; set is ``f[2 +: SET_W]`` with
   ``SET_W = log2(L2_ENTRIES / L2_WAYS / 4)``.

The ASID is not an index input, so that a global page is cached once and an
address fence for all ASIDs probes one set. The ASID is part of the tag.

The state packing changed in release 1.3, so every page has a different bank
and set from release 1.2 under the same key. A test computes them from the
function above and keeps no set numbers of an earlier release.

After reset every key is invalid. The block draws three entropy words per
domain, domain 0 first, and a domain's key becomes valid when its third word
is taken. ``s_entropy_ready`` is high while any key is still to be drawn. A
domain without a valid key translates normally, but it never hits in the L2
and nothing is filled into the L2 for it. L1 TLBs cache it as usual.

Each domain has a two-bit key generation, incremented when a new key is
switched in by a rekey. A translation that was looked up with an older
generation is delivered but is not filled into the L2.

Domains and partitioning
------------------------

Every L1 and L2 entry, walk-cache entry and miss is tagged with its domain.
A lookup only matches entries of its own domain.

L1 quota
  Each domain has a quota of entries in every L1 TLB (reset value
  ``L1_ENTRIES``). A fill by domain d takes a free entry while d holds fewer
  entries than its quota, otherwise it replaces one of d's own entries, and if
  d has none it is not cached. Replacement state for d changes only with d's
  own accesses. A quota of zero means the domain never fills, even while it
  still holds entries. Writing a lower quota flushes that domain's entries
  from every L1 TLB in one cycle. A quota bounds a domain's entries but
  reserves none. Under the reset quotas one domain can hold every entry of
  an L1 TLB, and another domain that holds none there is then not cached in
  it. Quotas that add up to at most ``L1_ENTRIES`` give every domain its own
  share.
L2 way mask
  Each domain has a way mask of ``L2_WAYS`` bits (reset value all ones). A fill
  may use a way in its domain's mask that is invalid or holds an entry of the
  same domain, preferring invalid ways. With no such way the fill is dropped
  and counted. The superpage array is split into ``L2_WAYS`` groups of
  ``SP_ENTRIES / L2_WAYS`` entries under the same mask. Writing a way mask
  flushes that domain from the L2. Replacement uses a tree PLRU over the
  domain's own ways whose state is kept in bits of those ways, so domains with
  disjoint masks never change each other's victims. Domains with overlapping
  masks share that state.
Walk caches
  Each domain may hold at most ``max(1, PWC_ENTRIES / NDOMAINS)`` entries in
  each walk cache (rounded down). An insert takes a free entry within that
  quota, otherwise replaces one of the domain's own entries, otherwise is
  dropped.

No fill of any structure ever evicts another domain's entry.

Fences
------

A core sends fence operations on its fence port, and ``s_fence_op`` selects
the operation.

.. list-table::
   :header-rows: 1

   * - Code
     - Operation
     - Instructions
     - Takes a slot
     - ``done``
   * - 0
     - FENCE
     - SFENCE.VMA, HFENCE.VVMA, HFENCE.GVMA
     - yes
     - once the FENCE and every operation that its core sent before it are complete
   * - 1
     - INVAL
     - SINVAL.VMA, HINVAL.VVMA, HINVAL.GVMA
     - yes
     - none; the slot is freed when the INVAL is complete
   * - 2
     - ORDER
     - SFENCE.INVAL.IR
     - no
     - once every INVAL that its core sent before it is complete
   * - 3
     - reserved, acts as FENCE
     - 
     - yes
     - as FENCE

A FENCE is the fence of release 1.3, with the same semantics, timing and
targets. An INVAL carries the type, address and filters of a FENCE and removes
exactly what a FENCE of that type and filters removes, but its core does not
wait for it. An ORDER ignores the type, address and filters. SFENCE.W.INVAL
does not reach the block, because the core orders its own stores before the
INVALs that it sends. In this document an operation is a FENCE or an INVAL.
The tables under Matching name the FENCE instructions, and an INVAL of the
same type is applied in the same way.

Acceptance
~~~~~~~~~~

Each core has two fence slots. A FENCE or an INVAL takes a free slot when it
is accepted. ``s_fence_ready`` of a core is high while all of the following
hold:

* the core has a free slot;
* no FENCE or ORDER of the core is outstanding;
* no progress hold is in effect (see Latency and progress);
* no operation or domain flush accepted in an earlier cycle still waits for
  its broadcast.

Ready does not depend on the operation offered, so an ORDER, which takes no
slot, is also accepted only while a slot is free. A FENCE or an ORDER is
outstanding from its acceptance until its ``done`` is taken, so the core's
next operation can be accepted in the cycle after that. ``done`` stays valid
until it is taken. An INVAL frees its slot when it is complete, and a FENCE
when its ``done`` is taken. A core therefore has at most two INVALs in flight
and at most one FENCE or ORDER waiting for ``done``. Type 3 is treated as
HFENCE.GVMA (or HINVAL.GVMA), the GVMA types ignore the ASID filter and the
SFENCE.VMA and SINVAL.VMA types ignore the VMID filter.

Order and broadcast
~~~~~~~~~~~~~~~~~~~

Operations from all cores are applied in the order in which they are
accepted, cores in increasing index order within one cycle. Each operation is
broadcast once to every TLB structure, one operation per cycle, in the order
of application. The first operation accepted in cycle A is broadcast in cycle
A+1 and the k-th operation accepted in A in cycle A+k. An ORDER is never
broadcast. The rules under Latency and progress are written for an operation
broadcast in A+1. An operation broadcast later obeys them with the cycle before
its broadcast in place of A, which can only widen what it removes.

Everything that a FENCE does in A+1 and after it, an INVAL does in the same way
in its own slot. An operation's completion does not wait for the slots of
other cores, except for the A/D write wait under Latency and progress, and the
``done`` of a FENCE or ORDER waits only for the earlier operations of its own
core.

Completion and done
~~~~~~~~~~~~~~~~~~~

An operation is complete when the completion rule under Latency and progress
holds for it: its probes or its scan pass are finished, the fills that entered
the bank pipelines before it have been checked against it, no L1 holds a
matching response undelivered, and no walker that any operation has marked
has an A/D write outstanding.

The ``done`` of a FENCE is raised in the cycle in which the FENCE and every
operation that its core sent before it are complete, or at the latest in the
cycle after. A FENCE without an earlier operation of its core in flight raises
``done`` in the cycle in which it is complete, as in release 1.3. The
``done`` of an ORDER accepted in cycle A is raised no earlier than A+1 and no
later than the later of A+2 and the cycle after the last INVAL that its core
sent before it is complete.

When the ``done`` of a FENCE or ORDER is raised, the following holds for the
FENCE itself and for every INVAL that its core sent before it. For such an
operation accepted in cycle A, every translation that a core receives after
the ``done`` reflects the page tables as they were in cycle A or later: no
translation returned after the ``done`` uses a PTE matching the operation that
was read before the operation was accepted. Nor is anything filled into an
L1, the set array, the superpage array or a walk cache after the ``done`` that
was walked for a request whose context the operation matches (see Latency and
progress) and that was accepted in an earlier cycle than the operation. Between the acceptance of an INVAL and that
``done``, a translation of a page that the INVAL removes may be the old or the
new one. For a FENCE with no INVAL before it this is the guarantee of release
1.3.

Matching
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Fence
     - Entries it removes
   * - SFENCE.VMA
     - kind S; with an address, entries whose page covers it; with an ASID, entries of that ASID that are not global
   * - HFENCE.VVMA
     - kind VS of the given VMID; with an address, entries whose first-stage leaf page covers it; with an ASID, entries of that ASID that are not global; without an ASID, global entries too
   * - HFENCE.GVMA
     - kinds VS and G, of the given VMID when ``vmid_valid``; with an address, kind G entries whose page covers the GPA and every VS entry of the VMID filter

An entry covers an address under its effective page size, so an address
fence of any of the sixteen pages of a 64 KiB entry removes it. Under
HFENCE.VVMA a VS entry covers the address under its first-stage leaf size,
except that an entry of effective size 4 KiB whose first-stage leaf was a
NAPOT PTE covers its own 4 KiB page only. That is enough because every page
of a NAPOT range has a PTE of its own, which software fences when it changes
it.

With ``domain_only`` set, only entries of the issuing domain are removed. An
operation whose ``s_fence_domain`` is at or above ``NDOMAINS`` is accepted and
completes like any other, but with ``domain_only`` set it removes nothing, and
it adds to no ``FENCE`` counter.
Entries may be removed beyond these rules (walk caches, and VS entries under
HFENCE.GVMA with an address), never fewer.

An L2 miss joins a pending walk only when its whole context equals the
walk's: kind, page, ASID, VMID, domain, ``gmxr``, both modes and both root
PPNs. A request therefore never joins a walk of another context, even one of
the same ASID and VMID that was started before satp, vsatp or hgatp was
changed. Access type, privilege, SUM, MXR and the A/D enables are not
compared, because each waiter checks its own request against the result.

The L2 set array applies an operation as follows.

.. list-table::
   :header-rows: 1

   * - Fence
     - Set array action
   * - SFENCE.VMA with address
     - probe the indexed set (VMID 0) in every keyed domain, or in the issuing domain only
   * - SFENCE.VMA with ASID only
     - scan every set
   * - SFENCE.VMA without filters
     - clear kind S in one cycle
   * - HFENCE.VVMA with address
     - probe as above with the fence's VMID, and clear fractured VS entries in one cycle
   * - HFENCE.VVMA with ASID only, or VMID only
     - scan
   * - HFENCE.GVMA with address and VMID
     - clear kind VS in one cycle, probe kind G at the GPA with that VMID
   * - HFENCE.GVMA with address, no VMID
     - clear kinds VS and G in one cycle, because the set of a kind G entry depends on its VMID
   * - HFENCE.GVMA with VMID only
     - scan
   * - HFENCE.GVMA without filters
     - clear kinds VS and G in one cycle

A 64 KiB translation is kept in the set array as the one 4 KiB page that was
walked, at that page's set, and marked NAPOT. A lookup of that page that hits
it returns the whole 64 KiB page. Because a marked entry stands for sixteen
pages whose sets differ, every operation with an address also clears, in its
broadcast cycle, every marked entry of the kind that it probes or clears: kind
S for SFENCE.VMA, kind VS for HFENCE.VVMA and kind G for HFENCE.GVMA, of the
issuing domain only when ``domain_only`` is set, whatever their ASID and VMID.
This removes more than the matching rules require and adds no cycle to the
operation. Translations of 2 MiB and larger are kept in the superpage array,
never in the set array. A fill that is checked against an operation's filter
is checked under its own effective size, 64 KiB included.

An address operation probes one set in each domain whose key is valid when its
probes are placed, or in the issuing domain only. A domain without a valid key
holds no L2 entry. Probes are placed at one domain per cycle, and the address
operations of one or several cores place theirs one operation after another in
broadcast order. A scan reads one set per cycle in every bank. An operation
that needs a scan joins it in its broadcast cycle and is finished when every
bank has read each of its sets once after that, so the operations of one or
several cores share one pass. One-cycle clears act in the broadcast cycle. The
superpage array removes the entries that the operation matches in the
broadcast cycle, whatever its type.

Domain flushes (a way-mask write, a lowered quota, a rekey) are broadcast in
the same order as operations, never in the same cycle as one. Each removes
every entry of its domains from the L1s, the L2 set array, the superpage array
and the walk caches in its broadcast cycle and marks no walk stale. A rekey
switches to the new key in the cycle of its flush.

Latency and progress
~~~~~~~~~~~~~~~~~~~~

Accepted operations start at once, and walks in flight are not waited for. A
walk whose context (kind, ASID, VMID, domain) matches an operation restarts
detached, and nothing it read before the operation is filled or returned. The
figures below are for the default size with six walks in flight, of contexts
that the INVALs of a batch do not match. Each is measured by ``make test`` in
the test named.

.. list-table::
   :header-rows: 1

   * - Case
     - Figure
     - Test
   * - a FENCE alone, with an address
     - ``done`` within 32 cycles of acceptance
     - fence_latency
   * - a FENCE alone, ASID- or VMID-wide
     - ``done`` within 80 cycles of acceptance
     - fence_latency
   * - eight address INVALs of one core, each sent as soon as the port takes it, then an ORDER
     - the ORDER's ``done`` within 8 x 16 + 16 = 144 cycles of the first INVAL's acceptance
     - svinval_perf
   * - eight ASID-wide INVALs of one core, then an ORDER
     - the ORDER's ``done`` within 4 x 80 = 320 cycles of the first INVAL's acceptance, because two INVALs share each scan pass
     - svinval_perf
   * - an ORDER with no INVAL in flight
     - ``done`` within 2 cycles of acceptance
     - svinval_perf
   * - one core keeping both slots full of address INVALs while another core sends an address FENCE
     - the FENCE's ``done`` within 32 + 2 x 16 = 64 cycles of its acceptance
     - svinval_v4
   * - one core keeping both slots full of address INVALs while another core sends an ASID-wide FENCE
     - the FENCE's ``done`` within 2 x 64 + 16 = 144 cycles of its acceptance
     - svinval_v4

Walks that an operation matches, and A/D writes in flight, add the time given
below.

For an operation accepted in cycle A, the following hold. They were settled by
the model checks described in the model-checking document.

* A PTE read whose data returns in cycle A or earlier counts as read before
  the operation. Every stale mark acts in cycle A+1 on the state at the start
  of that cycle.
* MSHRs busy at the start of A+1 whose context matches are marked stale. An
  MSHR allocated in A+1 is not marked. A marked MSHR discards a response that
  came from an L2 hit or from a walk that began before the operation, and
  accepts a response from a fill that entered the bank pipeline after A+1. A
  fill enters the bank pipeline in the cycle in which its walk result is taken
  into S1 of its bank, so a fill taken in A+1 or earlier is discarded and one
  taken in A+2 or later is accepted. A walk that the operation marks cannot
  hand its result to a bank after A+1, so a fill taken after A+1 comes from a
  walk that began, or restarted, after the operation. Every waiter of one
  fill is judged alike, each against the marks of its own MSHR, and an MSHR
  marked again by a later operation takes the A+1 of that operation. An
  accepted response answers the request. A discarded response is re-sent,
  which is a further L2 lookup of the request (counted by ``LOOKUP``), and it
  counts towards the discard hold below.
* In A+1 the operation also detaches the work that it finds in flight for a
  context that it matches (kind, ASID, VMID and domain, as for walks),
  whatever the address. Detached are every walker that the operation marks,
  every queued miss-table entry of that context, every lookup of that context
  inside a bank pipeline, and every MSHR that the operation marks. Detached
  work answers its own waiters with a correct translation of the context that
  each request carried, under the accept and discard rules above. It fills
  nothing (no L1, set array, superpage array or walk cache), joins no pending
  walk, and no lookup joins it. A detached walk uses no walk-cache entry and
  reads every level from its own root, so it reads only the tables of its own
  context. A lookup that was detached in the bank pipeline and misses takes a
  detached miss-table entry of its own. A re-send from a detached MSHR is
  detached too: it never hits the L2, walks privately as a forced walk, and
  its response is never filled. An MSHR stays detached until its request has
  been answered.
* A response held in an L1 (hit slot or return buffer) that matches the
  operation leaves the core port before the operation is complete, including
  a hit taken in A+1. A core that holds its response channel therefore delays
  the completion, and with it every ``done`` that waits for the operation. A
  held response matches an operation when an L1 entry of its translation
  would, by kind, ASID (a global translation matches no ASID filter), VMID and
  domain, and by the operation's address against the translation's page at
  its size. A fault matches as a non-global 4 KiB page of its request's kind,
  context and address, and a response without a page-table translation (Bare,
  M mode, a request error) matches none. A response is marked for an
  operation in A+1 (a hit loaded or a return-buffer push in A+1 included, and
  a constant-time release from its release cycle on, whether or not it has
  been offered), and an operation waits only for the responses marked for it.
* Walk-cache lookups in A+1 miss, and the operation cancels the pending
  walk-cache inserts of every matching walker, busy or idle. A restarted walk
  looks up the walk cache again as a new walk.
* From A+1, lookups in every bank wait until every probe of the operation is
  placed, and probes and scan reads take S1 ahead of fills and lookups. While
  the scan of a bank has members, probes and scan reads take that bank's S1
  in turn whenever both are offered. Otherwise probes go first, so an
  operation that probes alone is not slowed. A set hit is checked against the
  entry valid flops as they stand in S3. Every fill that writes the set array
  or the superpage array between A+1 and the end of the operation's check
  window is checked against the filter of every operation in that window and
  is not written if one matches. Its response is delivered. The check window
  ends in the cycle after the first cycle from A+3 on in which the first two
  conditions of completion below hold, so held responses and A/D writes that
  the operation still waits for keep no fill out of the L2.
* The operation is complete in the cycle after the first cycle from A+3 on in
  which all of the following hold: its last probe or scan read is in S3, where
  it clears, or has passed it; every fill that entered S1 up to A+1 has been
  checked against the operation, which is so from A+3 (the superpage array
  writes a fill one cycle after that check); in that cycle or an earlier one
  from A+3 on, no L1 held a matching response undelivered (the responses
  above); and in that cycle no walker that any operation has marked has an A/D
  write outstanding. An operation that only clears is therefore complete in
  A+4, and a FENCE that only clears raises ``done`` in A+4.
* A marked walk issues no further exclusive read or write. An A/D write that
  it issued before the mark is not abandoned: no operation is complete while
  that write waits for its B response, whichever operation marked the walk
  and whenever, and the walk restarts after the response. The wait covers
  every marked walker, not only those that the operation marked itself,
  because an operation that finds a walker already marked by another
  operation does not mark it again. The exclusive monitor guards only the PTE
  being written, so without this wait a write could land after the ``done``
  of a FENCE or ORDER whose operations had removed the mapping of that
  page-table page (HFENCE.GVMA write-protecting a guest page-table page, or a
  page-table page unlinked and copied behind SFENCE.VMA). An operation that
  meets a write in flight therefore completes up to one write latency of the
  slave later, and the figures hold for operations that meet only reading
  walks. An update that is abandoned and retried is neither a restart nor a
  discard, so no operation waits on it.

A walk is in flight from the cycle after a walker takes it up to the cycle
before the one in which it hands its result to the L2. An operation broadcast
in cycle B restarts a walk that is in flight in B and whose context matches,
unless an earlier restart of that walk is still pending. The restart counts in
B, whether or not the walk has read memory since it last began. It is pending
until the walk begins again, which is in B+2, or, when the walk has a PTE read
outstanding in B, in the second cycle after the data beat of that read. A read
is outstanding in B when the first cycle in which ``m_axi_arvalid`` is high
for it is B+1 or earlier and its data beat comes in B or later. From B+1 until
it begins again the walk issues no read and no walk-cache lookup, and an
operation broadcast in that time adds no restart. Restarts are counted per
walk from the cycle a walker takes it.

Three holds bound the work lost to a stream of operations. While any of them
is in effect, ``s_fence_ready`` is low for every core, whatever the operation
offered.

* Walk hold. When the second restart of a walk counts in cycle B, the fence
  ports are closed from B+1 up to and including the cycle in which that walk
  hands its result to the L2. The handoff comes at least three cycles after
  the data beat of the walk's last PTE read, and before any response that the
  walk serves is valid at a core port.
* Discard hold. The fence ports are closed while any MSHR has discarded two
  responses for its current request, until that request has been answered or
  a private walk of it has abandoned its A/D update. A paced request is
  answered in its release cycle even if its core does not take the response
  then or the port is not free for it, and in the cycle after its walk
  result reaches the L1 if that is later. The abandoned walk hands
  a result to the L2 like any other walk, which also ends its walk hold, so
  another master that keeps writing a PTE cannot keep the fence ports closed.
* Lookup-starvation hold. A bank counts the consecutive cycles in which a
  lookup or fill waits at its input while a probe or scan read is offered to
  its S1 or probes of an operation are still to be placed. A fill waits from
  the cycle in which its walker offers the walk result, whether or not the
  L2 has taken it yet. Every other cycle, including the one in which the
  lookup or fill enters S1, clears the count.
  With ``S = L2_ENTRIES / (4 * L2_WAYS)`` sets per bank and W the first
  counted cycle, the fence ports are closed from W+2S up to and including the
  cycle in which the lookup or fill enters S1.

No operation is accepted while a hold is in effect, and an acceptance still
waits until every earlier one has been broadcast, so at most ``NCORES``
operations are broadcast after the last cycle before a hold closes the ports.
An ORDER is not broadcast and restarts and discards nothing. A walk therefore
still takes at most ``NCORES + 3`` attempts, and a request has at most
``NCORES + 2`` responses discarded between two abandoned updates, as in
release 1.3. The operations already accepted when a hold closes the ports are
more than in release 1.3: up to ``2 * NCORES``, two for each core. The bounds
below that count this work (``Tf`` and the terms built on it) are restated for
two slots per core.

The ports show the cycles in which a walker takes a walk and hands its result
over only within bounds. For one walk, with no other walk in flight and no
other hold in effect, the walk hold is therefore checked at the ports as
follows.

* The ports do not close before the cycle after the later of two operations
  of the walk's context that are broadcast at least two cycles apart and after
  the request was accepted.
* Counting restarts by the rule above only for operations broadcast from the
  first cycle in which ``m_axi_arvalid`` is high for the walk's first read,
  the ports are closed no later than the cycle after the second restart so
  counted.
* Once closed, the ports stay closed at least through the third cycle after
  the data beat of the walk's last read, and are open again by the first
  cycle in which the response of the request is valid at its core port.

A batch of INVALs that matches walks in flight restarts them, and a walk's
second restart closes the fence ports until that walk hands its result over,
which also keeps the core's next INVAL and its ORDER out. Each walk in flight
at the first broadcast of the batch is restarted by the first INVAL that
matches it and begins again within ``Tr`` cycles (terms below). It can be
restarted a second time only during the attempt that follows, of ``N``
reads, and its walk hold then ends after at most one outstanding read,
one more attempt and the wait of its result at its bank. Every walk hold
caused by these walks therefore ends within ``2 * (N + 1) * Tr + Tf`` cycles
of the batch's first broadcast, with ``N`` the largest read count of the
matched walks' modes, and the ``done`` of the batch's ORDER or FENCE comes at
most that many cycles later than it would without those walks. This is less
than ``Tw(N) + Tf``, one walk with every restart it can take and the wait of
its result. The bound holds
while no other core sends operations and no request of a context that the
batch matches is accepted during the batch. With other cores' operations the
result's wait at its bank is bounded by ``Tb`` instead of ``Tf``, and a walk
started for a request accepted during the batch can add a walk hold of its
own. The bound is checked by ``make test`` in svinval_v1.

A lookup waits at a bank from cycle 1 of its request at the earliest, and the
bank only waits for probes and scan reads of operations that have been
broadcast and are not yet complete. The lookup-starvation hold can therefore
close the fence ports in cycle X only while a translate request accepted
before X-2S is unanswered, and only if in each cycle from X-2S to X-1 some
operation that probes or scans the set array (see the set-array table) has
been broadcast and is not yet complete.

The response time of a request is bounded by ``T``, or by ``TR`` when the miss
table answers its L2 requests with a retry. Both are built from the symbols
and terms below, and the rule that bounds a retry follows them. The counts 8
and 32 are the miss entries of a bank and of the four banks.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Meaning
   * - ``Lmem``
     - longest time from a read address handshake to its data beat
   * - ``Lar``
     - longest time a valid read address waits for ``m_axi_arready`` (0 when it is always high)
   * - ``N``
     - PTE reads of one attempt in the request's modes: 3, 4 or 5 for one stage, 15 to 35 for two stages, as for constant-time walks
   * - ``Nmax``
     - largest ``N`` over the modes of every request in flight
   * - ``S``
     - sets per bank, ``L2_ENTRIES / (4 * L2_WAYS)``

.. list-table::
   :header-rows: 1

   * - Term
     - Bound
     - Covers
   * - ``Tr``
     - ``Lmem + NWALKERS * (Lar + 3) + 12``
     - one PTE read, with the read-address and walk-cache turns of the other walkers and the walker's own steps
   * - ``Tw(N)``
     - ``(NCORES + 3) * N * Tr``
     - one walk with every restart it can take
   * - ``Tf``
     - ``4 * S + NCORES * (2 * NDOMAINS + 3) + 16``
     - one lookup or fill at a bank input behind fence work: 2S counted cycles until the lookup-starvation hold closes the ports, then the probes of the up to ``2 * NCORES`` operations accepted by then (``2 * NCORES * (NDOMAINS + 1)`` cycles of placement), up to ``NCORES`` broadcasts after the last open cycle, and a scan pass whose reads alternate with probes (2S)
   * - ``Tb``
     - ``(4 * NCORES + NWALKERS) * Tf``
     - one lookup or fill at a bank input, behind every lookup and fill ahead of it, each of which can wait ``Tf``
   * - ``Tq``
     - ``ceil(32 * NDOMAINS / NWALKERS) * (Tw(Nmax) + Tb + 4)``
     - waiting for a walker, because walkers are given out by round robin over domains, then banks, then miss entries, so at most ``32 * NDOMAINS - 1`` walks start ahead of a queued one
   * - ``T``
     - ``(NCORES + 3) * (2 * Tb + Tq + Tw(N) + 24)``
     - up to ``NCORES + 3`` L2 requests, one for the first miss and one after each discarded response, each with its lookup, walker wait, walk, fill and response
   * - ``Tres``
     - ``Tb + 40``
     - from the cycle an entry is reserved for an MSHR to that MSHR's lookup reaching the bank again, with the wake-up, a retry response still on its way, the wait at the bank input and the bank pipeline
   * - ``Te``
     - ``2 * Tb + Tq + Tw(Nmax) + 52``
     - while an MSHR is recorded at a bank, the longest time until each of the bank's 8 miss entries frees or passes its reservation on, with the holder's return, the walker wait, the walk and the fill
   * - ``Tm``
     - ``ceil(4 * NCORES * NDOMAINS / 8) * Te + Tres``
     - from a retry to the retried MSHR taking its reserved entry, because its domain's turn comes at least once in every ``NDOMAINS`` reservations and the MSHR's own turn within ``4 * NCORES`` turns of its domain
   * - ``TR``
     - ``(NCORES + 3) * (2 * Tb + Tq + Tw(N) + Tm + 24)``
     - ``T`` with each L2 request also waiting ``Tm`` after a retry

In release 1.3, with one fence per core, the wait behind fence work was
``3 * S + NCORES * (NDOMAINS + 1) + 16``, and ``Tb`` was ``(4 * NCORES +
NWALKERS)`` times that. Two slots per core double the operations that can be
accepted when the ports close, and the alternation of probes and scan reads
lets a scan pass take up to 2S cycles of S1 while probes are placed. At the
default size (``NCORES`` 8, ``NDOMAINS`` 16, ``NWALKERS`` 6, ``L2_ENTRIES``
2048, ``L2_WAYS`` 8, so S = 64), ``Tf`` grows from 344 to 552 cycles and
``Tb`` from 13,072 to 20,976 cycles. ``Tq``, ``T``, ``Tres``, ``Te``, ``Tm``
and ``TR`` keep their form and take the new ``Tb``.

A lookup that is taken into a bank's input register enters S1 within ``Tf``
cycles, unless a fill enters that bank's S1 first, whatever the operations
that every core keeps in its slots. This is 552 cycles at the default size,
and ``make test`` checks it in svinval_v5 with every core keeping both slots
full.

A lookup that finds its bank's miss table full is answered with a retry, and
its MSHR is recorded at that bank. Whenever an entry of the bank frees while
MSHRs are recorded, the entry is reserved for one of them in that cycle or the
next, chosen by round robin over the domains that have recorded MSHRs and then
by round robin over the recorded MSHRs of that domain in the order of their
source numbers, and the bank wakes that domain. Every other domain is
therefore given at most one reservation between two turns of a domain,
whatever its number of MSHRs. Only the MSHR that an entry is reserved for can
take it, and a new miss never does. A new miss takes a free entry only while
no MSHR is recorded. The reservation holds until that MSHR's lookup reaches
the bank again. If the lookup then hits, or joins a pending walk of the same
page, the reservation passes on as if the entry had freed.

Under any stream of operations, a request whose core takes each response in
the cycle it is offered is answered within ``TR`` cycles of its acceptance, and
within ``T`` when the miss table never answers its L2 requests with a retry.
A retry cannot happen while ``4 * NCORES`` (the MSHRs of every L1) is at most
8. Only the MSHRs that hold requests of the same domain can take turns ahead
of a retried MSHR within its domain, so ``4 * NCORES`` in ``Tm`` may be
replaced by their number. A paced request of a constant-time domain is
answered in its release cycle when its walk finishes in time, and by
``TR + 1`` otherwise.

A detached request takes no more L2 requests, walks or reads than these
terms count: each of its re-sends is one of the ``NCORES + 3`` L2 requests of
``T``, and its private walk is one walk of ``N`` reads.

With an enable set, a request can take two walks for its A/D updates (an
ordinary walk and then a private one) and each update up to two exclusive
pairs. Its bound is then ``2 * TR`` with ``N`` in ``Tr`` and ``Tw(N)`` (and
``Nmax`` in ``Tq`` and ``Te``) raised by four for each update of its mode
(one single-stage, six to eight two-stage, see Constant-time mode), and
``Lmem`` covering write responses as well as reads. The longest attempt is
then an Sv57 walk over Sv57x4 with eight updates, 35 reads and 16 exclusive
pairs, which is ``N`` = 67. This holds as long as no
other master writes the request's PTEs. A request whose PTE another master
changes between each exclusive read and write is walked again after every
abandoned update and has no bound, but it holds no walker while it waits, so
the bounds of other requests (with ``Nmax`` counting the exclusive pairs of the
updates in flight) and of operations still hold.

Reset abandons every operation and ORDER in flight. INVALs in flight are
dropped with their slots, and no ``done`` is raised for a FENCE or ORDER
outstanding when ``rst`` is asserted. An operation or ORDER presented in the
first cycle after reset is accepted in that cycle. Reset clears every valid
flop and key, so an operation then has nothing to probe and is complete in
A+4 unless it needs a scan (a FENCE raises ``done`` in A+4), and an ORDER
raises ``done`` within two cycles, because no INVAL is in flight.

Constant-time mode
------------------

A domain in constant-time mode has a deadline ``D`` in cycles. A request of
that domain whose translation came from a walk (its own or a shared one) gets
its response at the core port exactly ``D`` cycles after acceptance, whatever
the walk-cache contents, provided the walk finished in time. Cycle ``D`` is
the request's release cycle, counted as in the Timing section, and the
response is valid on the core port in that cycle. This holds for faults from
a walk as well as for translations. L1 hits, L2 hits and the responses that
need no lookup are not paced. Enable and deadline are taken from ``CT_CTRL``
of the request's domain when the request is accepted, so a later write
changes only later requests.

A walk of a constant-time domain issues the full number of reads for its
modes, re-reading PTEs that hit in the walk cache and padding a walk that
ends early with reads of its last PTE address. ``D`` must cover that many
reads at the worst memory latency, plus queueing for the walker and the
bank.

.. list-table:: Full read count
   :header-rows: 1

   * - First stage
     - Single stage, or G stage Bare
     - Sv39x4
     - Sv48x4
     - Sv57x4
   * - Bare (kind G)
     - 
     - 3
     - 4
     - 5
   * - Sv39
     - 3
     - 15
     - 19
     - 23
   * - Sv48
     - 4
     - 19
     - 24
     - 29
   * - Sv57
     - 5
     - 23
     - 29
     - 35

A request of a constant-time domain with ``adue`` or ``gadue`` set walks
privately at its L2 miss and makes its A/D updates in that one walk. Its
exclusive pairs come on top of the full read count, and ``D`` must also
cover the most that the mode can need: one pair for a single-stage walk, and
for a two-stage walk one pair for the G-stage leaf of each VS-stage table page
and of the VS leaf's page (A), one for that page's D, one for the VS leaf and
one for the final G-stage leaf. That is six pairs for a three-level, seven
for a four-level and eight for a five-level VS stage, whatever the G-stage
mode. A kind G walk needs one pair. With a worst read and write latency ``L``,
queueing ``Q`` and ``n`` reads and ``p`` pairs for the mode, a deadline of at
least ``(n + 2p) L + Q`` gives a response time that varies by zero cycles
across A/D states as across walk-cache hit patterns. A pair repeated because
another master wrote the PTE can overrun, and is counted.

``Q`` covers the wait for a walker and the waits of the request's lookup and
of its fill at their bank. Fence work enters the budget at the bank: while
operations of other domains that probe or scan the set array run, the lookup
and the fill can each wait up to ``Tf`` at the bank's input (see Latency and
progress), so ``Q`` then includes a fence allowance of ``2 * Tf``. The
allowance assumes that no other lookup or fill is ahead of them at the bank.
Each one ahead adds its own wait, up to ``Tb`` in all. With one fence per
core, as in release 1.3, the allowance was ``2 * (3 * S + NCORES * (NDOMAINS
+ 1) + 16)``, 688 cycles at the default size. With two slots per core it is
``2 * (4 * S + NCORES * (2 * NDOMAINS + 3) + 16)``, 1,104 cycles at the
default size. An operation of another domain that matches the request's
context restarts its walk, and the response then overruns.

The core port is arranged so that a release always finds it free:

* the request channel of the core is not ready in the cycle before a
  pending release of either of its L1 TLBs, so no hit response takes the
  port in the release cycle;
* a request of a constant-time domain whose release would fall in the same
  cycle as a pending release of the same core waits at the port (ready is
  low) until its release falls in a free cycle;
* a release goes out ahead of every other response of its core, unless the
  core did not take the response offered in the cycle before.

A core has at most four pending releases, so the first two rules hold a
request back for at most eight cycles.

A response whose walk result reaches the L1 in or after its release cycle is
offered in the next cycle, ahead of other responses, and counts as an
overrun of its domain. A release that cannot be offered in its cycle because
the core has not taken a response offered earlier also counts as an overrun.
With ``D`` of 0 or 1 every paced response is an overrun.

A paced request keeps its place among the three misses and undelivered
responses of its L1 until its response has been taken, so while one waits
for its release the L1 has at most one further miss outstanding. An
operation (FENCE or INVAL) whose context (kind, ASID, VMID, domain, as for
requests in flight) matches a response held for a release cycle still to
come marks it stale: the request is re-sent with its original release cycle,
and that discard counts towards the discard hold of the Latency and progress
section. From its release cycle on, a release is not marked stale, whether
or not it has been offered. It belongs to the held responses that leave the
core port before the operation is complete.

Registers
---------

All registers are 32 bits wide and word aligned. The C header ``gcr_regs.h``
in the software directory gives every offset and field under the names used
here.

Access
~~~~~~

The register file decodes an access in its setup phase and answers in the
access phase with ``s_apb_pready`` high, so a transfer takes two cycles and
has no wait state. Read data is the register's value in the setup cycle, and
a write takes effect at the end of the access phase. An access phase that was
not preceded by a setup phase outside reset (``s_apb_psel`` first seen with
``s_apb_penable`` already high) gets one wait state. ``s_apb_pready`` is low
while ``rst`` is high. ``s_apb_pprot`` is ignored, and so is ``s_apb_pstrb``
on a read.

The following accesses return PSLVERR and change nothing:

* an access to an unmapped or unaligned address;
* a write to a read-only register;
* an access to a per-domain register or counter of a domain at or above
  ``NDOMAINS``, and a ``REKEY`` write naming such a domain;
* a write whose strobes are not 4'b1111.

A read of a write-only register returns zero without PSLVERR. Read data is
zero whenever PSLVERR is set. Bits not listed in the table are ignored on a
write and read as zero.

Map
~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x47435442
     - identification
   * - 0x004
     - ``PARAM0``
     - RO
     - build
     - [4:0] ``NCORES``, [12:8] ``NDOMAINS``, [19:16] ``NWALKERS``, [30:24] ``L1_ENTRIES``
   * - 0x008
     - ``PARAM1``
     - RO
     - build
     - [13:0] ``L2_ENTRIES``, [20:16] ``L2_WAYS``
   * - 0x00C
     - ``PARAM2``
     - RO
     - build
     - [7:0] ``SP_ENTRIES``, [22:16] ``PWC_ENTRIES``
   * - 0x010
     - ``IRQ_EN``
     - RW
     - 0
     - [0] ``FQ``: fault queue interrupt enable
   * - 0x014
     - ``FQ_STATUS``
     - RO
     - 0
     - [4:0] ``COUNT``: records in the queue (0 to 16), [31:16] ``OVERFLOW``: records dropped (saturating)
   * - 0x018
     - ``FQ_POP``
     - WO
     - 
     - [0] ``POP``: writing 1 removes the head record
   * - 0x01C
     - ``FQ_INFO``
     - RO
     - 0
     - head record: [3:0] ``CORE``, [7:4] ``DOMAIN``, [12:8] ``CAUSE``, [13] ``IMPLICIT``
   * - 0x020, 0x024
     - ``FQ_VA_LO``, ``FQ_VA_HI``
     - RO
     - 0
     - head record VA, bits 31:0 and 63:32
   * - 0x028, 0x02C
     - ``FQ_GPA_LO``, ``FQ_GPA_HI``
     - RO
     - 0
     - head record GPA, bits 31:0 and 63:32
   * - 0x030
     - ``VERSION``
     - RO
     - 0x00000104
     - [7:0] ``MINOR``, [15:8] ``MAJOR``: release 1.4
   * - 0x034
     - ``FEATURES``
     - RO
     - 0x0000000F
     - [0] ``SVNAPOT``: Svnapot built, [1] ``SVADU``: hardware A/D update built, [2] ``SV57``: Sv57 and Sv57x4 built, [3] ``SVINVAL``: Svinval built
   * - 0x040
     - ``KEY_STATUS``
     - RO
     - 0
     - [15:0] ``VALID``: key valid per domain, [31:16] ``PENDING``: rekey pending per domain
   * - 0x044
     - ``REKEY``
     - WO
     - 
     - [3:0] ``DOMAIN``: domain to rekey
   * - 0x100 + 16d
     - ``WAY_MASK[d]``
     - RW
     - all ones
     - [``L2_WAYS``-1:0] ``WAYS``: L2 ways the domain may fill
   * - 0x104 + 16d
     - ``L1_QUOTA[d]``
     - RW
     - ``L1_ENTRIES``
     - [6:0] ``QUOTA``: entries per L1 TLB; a value above ``L1_ENTRIES`` acts as ``L1_ENTRIES``
   * - 0x108 + 16d
     - ``CT_CTRL[d]``
     - RW
     - 0
     - [0] ``ENABLE``: constant-time mode, [31:16] ``DEADLINE``: deadline in cycles
   * - 0x400 + 64d + 4k
     - ``COUNT[d][k]``
     - RO
     - 0
     - event counter ``k`` (0 to 10) of domain ``d``, 32 bits, wrapping

Every other offset is unmapped, including 0x10C + 16d, 0x200 to 0x3FC, and
counters ``k`` = 11 to 15. The per-domain and counter blocks exist for
``d`` below ``NDOMAINS``; ``KEY_STATUS`` bits of higher domains read as zero.

``FEATURES`` has one bit for each optional extension, which reads as one when
the extension is built. Bits are assigned in the order in which extensions
were added, starting with Svnapot in bit 0, and unassigned bits read as zero.
Software can test these bits rather than compare ``VERSION``.

Policy
~~~~~~

The way mask, quota and constant-time fields drive the L1 TLBs and the L2 from
the cycle after the write, so later fills use the new values. Two writes
request a domain flush, which removes every entry of the domain from every
L1 TLB, the L2 set array, the superpage array and both walk caches:

* every write of ``WAY_MASK[d]``, whatever the value;
* a write of ``L1_QUOTA[d]`` whose effective quota (the value, or
  ``L1_ENTRIES`` if that is smaller) is below the effective quota it replaces.

A requested flush is presented to the shootdown unit in the cycle after the
write and is applied in a later cycle, never together with the broadcast
of an operation. While one flush waits to be taken, new requests are collected
into the next one, except that a request for a domain that the waiting flush
already covers adds nothing. APB never waits for a flush.

Rekey
~~~~~

A write of ``REKEY`` sets the domain's ``PENDING`` bit. Pending rekeys are
started one at a time, the lowest-numbered pending domain first, once every
initial key has been drawn. A rekey draws three entropy words into a shadow
key, then switches the shadow key in together with a flush of the domain,
and the domain's ``PENDING`` bit clears in the cycle of that switch. The
domain of a rekey is the lowest-numbered one whose ``PENDING`` bit is set two
cycles before ``s_entropy_ready`` rises for the first word of its draw, so a
``REKEY`` write that completes in either of the last two cycles before that
waits for the next rekey, whatever its domain. A
``REKEY`` write for a domain whose rekey is already pending is accepted and
has no further effect: the key switched in is drawn after the first write,
and it also serves the later one. Keys are never readable.

Fault queue
~~~~~~~~~~~

The fault queue holds up to 16 walk-fault records, oldest first. A record is
made when an L2 response that came from a walk (not a retry, and not
discarded as stale) gives an L1 TLB's request a fault; a walk shared by
several L1 TLBs makes one record for each. The record carries the core, the
domain, the cause, ``implicit``, the request's VA and the GPA as the core port
reports them for that request. ``FQ_INFO``, ``FQ_VA_*`` and ``FQ_GPA_*`` read
the head record, and read zero when the queue is empty.

Records are collected as follows.

* Each L1 TLB (index 2*core + tlb, tlb 0 for fetches) has one holding
  register. A record is dropped if it arrives while its holding register is
  occupied and is not being moved out in the same cycle.
* Each cycle the occupied holding register that comes first in round-robin
  order over the L1 TLBs, starting after the one moved last (at L1 TLB 0
  after reset), is moved into the queue. Its record is dropped if the queue
  holds 16 records at the start of the cycle and no ``FQ_POP`` write
  completes in that cycle.
* A record moved in cycle ``t`` is counted in ``COUNT`` and seen at the head
  from cycle ``t+1``.

Every dropped record adds one to ``OVERFLOW``, which stops at 0xFFFF, from
the second cycle after the drop. The records of one L1 TLB enter the queue in
the order of its faults. With at most one walk fault in any ``2*NCORES``
consecutive cycles and fewer than 16 records queued, nothing is dropped. Which record is dropped in a burst, and
the order of records from different L1 TLBs, depend on cycle timing inside
the block and are free. Once no walk fault has occurred for four cycles,
and as long as ``OVERFLOW`` has not saturated, the records popped, queued and
dropped add up to the sum of the ``WFAULT`` counters.

A write of 1 to ``FQ_POP`` removes the head record; it has no effect on an
empty queue. ``irq`` is high in every cycle in which ``IRQ_EN.FQ`` is set and
the queue is not empty.

Counters
~~~~~~~~

Each domain has eleven counters. They count events of that domain, several in
one cycle where the table says so, and wrap at 2^32. Reset clears them and
nothing else does.

.. list-table::
   :header-rows: 1

   * - k
     - Name
     - Counts
     - Events per cycle
   * - 0
     - ``LOOKUP``
     - L2 lookups that reached the end of a bank pipeline (a lookup retried later counts again)
     - 4
   * - 1
     - ``HIT``
     - of those, hits in the set array or the superpage array
     - 4
   * - 2
     - ``WALK``
     - walks started by a walker (restarts after an operation do not count)
     - ``NWALKERS``
   * - 3
     - ``PTE``
     - page-table reads issued on the AXI read master
     - 1
   * - 4
     - ``RETRY``
     - L2 lookups answered with a retry because the bank's miss table was full
     - 4
   * - 5
     - ``DROP``
     - L2 fills dropped because the domain had no usable way
     - 4
   * - 6
     - ``WFAULT``
     - walk-fault records made for the fault queue, dropped ones included
     - ``2*NCORES``
   * - 7
     - ``OVERRUN``
     - constant-time responses first offered at the core port after their release cycle
     - ``2*NCORES``
   * - 8
     - ``FENCE``
     - FENCE and INVAL operations accepted on the fence ports, by ``s_fence_domain`` (an ORDER is not counted)
     - ``NCORES``
   * - 9
     - ``ADWRITE``
     - A/D writes answered EXOKAY, by the domain of the request
     - ``NWALKERS``
   * - 10
     - ``ADRETRY``
     - lost monitors and changed PTEs met by A/D updates
     - ``NWALKERS``

An event in cycle ``t`` is included in every read whose setup phase is in
cycle ``t+3`` or later, and in no earlier read. This holds for all eleven
counters, with the following event cycles for the two that are raised by the
L1 TLBs. A ``WFAULT`` event is in the cycle in which the L1 TLB takes the
faulting L2 response and makes its record. For a request that is not paced,
that is the cycle before the response is first valid on the core port when
the core's response channel is ready and no other response of the core is
waiting, and the same holds for a paced response whose walk result reaches
the L1 in or after its release cycle. An ``OVERRUN`` event is in the cycle in
which the late response leaves the core port (``s_xlat_rsp_valid`` and
``s_xlat_rsp_ready`` both high). A release offered in its release cycle is not
late, however long the core then takes to accept it.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two cores miss on one page in the same cycle (any mix of access types, privileges, SUM, MXR)
     - One walk serves both. Each core's result is checked against its own request, so each gets the fault or translation it would get alone. A bus error gives each an access fault with its own cause.
   * - Fetch and load of one core to one page in one cycle
     - Impossible: one request per core per cycle.
   * - Many cores and both L1s of a core waiting on one walk
     - Every waiter gets one response; delivery order across waiters is free.
   * - A lookup in the same cycles as the fill of the same page
     - The lookup hits the new entry or joins the pending walk of its context; it never starts a second walk for a page whose walk is filling, unless that walk is detached or of another context. Which of the two happens is free.
   * - Misses of one page and one ASID or VMID under different modes or root PPNs
     - Each context is walked on its own; no miss joins a walk of another context.
   * - A lookup and a fill of another page in the same set
     - Free order; the lookup's result is unaffected.
   * - Two fills of one page
     - The second replaces the first; no structure holds two matching entries.
   * - Several cores load and store one page with A or D clear, with the enables set
     - Each request gets the translation or fault that it would get alone, with A (and D for a store) set in memory before its response. The number of writes is free, from one to one for each request.
   * - An A/D update and a write of the same PTE by another master
     - The update goes on with the new value if it still passes, otherwise the request is walked again. The block never writes over another master's change.
   * - An operation and an A/D write in flight
     - The operation is complete, and a ``done`` that waits for it is raised, only after the write's B response, whichever operation marked the walker.
   * - Walks of two pages of one NAPOT range, in any order or at once
     - Each page is walked and filled into the L2 on its own. No L1 ever holds two entries that match one lookup; where a fill overlaps an entry of the L1, which of the two the L1 keeps is free.
   * - A NAPOT range whose sixteen PTEs differ
     - Each translation is one that the Svnapot rules allow for some PTE of the range (see Svnapot); which one is free.
   * - The L2 miss table of a bank is full
     - The miss is retried inside the block and is never lost. A domain waits at most ``NDOMAINS - 1`` entry frees of that bank before it gets an entry.
   * - A core holds its response channel
     - Only that core's L1 TLBs stall; other cores' latency and throughput are unaffected. Only an operation that matches a response the core holds waits for the channel (see Fences).
   * - Translation racing a fence
     - A translation returned before ``done`` may use the old or the new page tables. After ``done``, only the new.
   * - Translation racing an INVAL
     - Until the ``done`` of the next FENCE or ORDER of the INVAL's core, a translation of a page that the INVAL removes may be the old or the new one. After that ``done``, only the new.
   * - An operation accepted between a walk's last PTE read and its fill
     - The walk restarts; its old result is neither filled nor returned.
   * - satp, vsatp or hgatp changed in mode or root PPN with the same ASID or VMID, then a fence that matches it, with walks, queued misses and MSHRs of the old context in flight, and no request of the old context accepted from the fence's cycle on
     - Every request of the old context accepted before the fence gets a translation of that context, or its fault, and nothing walked for it is filled. A request of the new context accepted before the ``done`` may get a translation of either context. After ``done`` every request gets the new context's translation only: it hits no entry of the old context and joins no walk of it.
   * - Operations from several cores in one cycle
     - Applied in core index order; wide operations may share one scan. Each FENCE gets its own ``done``.
   * - INVALs of several cores in flight, and a FENCE or ORDER of one of them
     - Each operation completes in its own slot. The ``done`` of a FENCE or ORDER waits for the earlier operations of its own core only, and for the A/D writes of every marked walker.
   * - An ORDER offered while both slots of its core are full
     - Ready is low until one of the core's INVALs is complete. The ORDER is then accepted and takes no slot.
   * - A rekey with the domain's own lookups in flight
     - Lookups indexed with the old key complete with a correct translation, which is not filled into the L2.
   * - A way mask written during traffic (zero included)
     - Fills after the write use the new mask; the domain is flushed from the L2. A zero mask means the domain's translations are never cached in the L2.
   * - A quota written during traffic
     - Fills after the write use the new quota; a lowered quota flushes the domain from every L1.
   * - A domain used before its key is drawn
     - Correct translations, never cached in the L2.
   * - A request in the first cycle after reset
     - Accepted as any other when ready is high.
