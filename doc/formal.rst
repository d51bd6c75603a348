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
any value in every cycle), which only adds behaviour. Run times are wall-clock
seconds per job as ``make formal`` reported them, one job at a time on a shared
machine.

Note that a job whose ``abc pdr`` engine finds a counterexample ends in an
error without a trace with the Yosys of this project, because the witness
conversion fails. The trace of such a job is taken by running it again with
``mode bmc`` and the ``smtbmc`` engine.

Arbitration, partitioning, pacing and the read master
-----------------------------------------------------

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
     - 32
     - pass
   * - A constant-time release offered by an L1 and not blocked is the response at the core port, and is taken when the core takes it
     - ``gcr_arb``
     - as above
     - induction (abc pdr)
     - (same job)
     - pass
   * - A fill's victim is a free or own way of the domain's mask, a free way first, and an empty mask gives no victim
     - ``gcr_repl``
     - ``L2_WAYS`` 4, 8 and 16
     - complete (combinational, one step)
     - 33
     - pass
   * - A fill never writes over a valid entry of another domain, writes only a way of its domain's mask as sampled at the victim choice, and an empty mask writes neither the set array nor the superpage array
     - ``gcr_l2bank_fill``
     - ``NCORES`` 1, ``L2_ENTRIES`` 32, ``L2_WAYS`` 4 (two sets per bank), ``NDOMAINS`` 4; miss table, output queue and set RAM free
     - k-induction, depth 6 (smtbmc)
     - 9
     - pass
   * - A paced response whose walk result is held before its release cycle is offered at the L1 port exactly in that cycle, with the release flag, unless the core left the previous offer standing; no paced response is offered before its release cycle
     - ``gcr_ctpace``
     - ``gcr_l1tlb`` with ``L1_ENTRIES`` 8 (CAM free), ``NDOMAINS`` 2, full 16-bit deadlines of 2 or more
     - k-induction, depth 8 (smtbmc), with helper invariants
     - 29
     - pass
   * - At most one read in flight per AXI ID, each issued for the walker of its ID with that walker's address; every R beat reaches the walker of its ID in the next cycle with its data and error; no walker sees data without a read of its own open
     - ``gcr_axi``
     - ``NWALKERS`` 3, ID width 3
     - induction (abc pdr)
     - 7
     - pass

The bank grant is checked over every bank at once. With two cores (eight
MSHRs) the same job did not finish within ten minutes, so it runs with one. MSHR requests are held with
their bank and domain fields until granted, as the valid/ready rule requires.
The fairness bound limits how long a domain waits, but its wait still depends
on how many other domains request the same bank, so grant latency is not
independent of other domains' traffic.

The pacing proof runs on the whole L1 TLB because the release depends on the
MSHR states, the return path and the pacing counters together. An L2 response
is assumed only for an MSHR whose request was granted and not yet answered.
The helper invariants tie the property's cycle count to the pacing counter,
the return path's hold flag to the core handshake, and the L1's own states
(a shown or missed release has a zero count, a held MSHR is paced, and two
open releases of one L1 never share a cycle). Each is proved with the rest.
At the core port the release then depends on the per-core merge, which is the
second property of ``gcr_arb``. The two results are joined by argument, and no
single proof covers both L1s of a core with the merge.

The read master proof assumes that a walker has at most one read open, from
its address handshake until it takes the data (architecture document, Walkers),
and that the slave answers only reads it has accepted and is reset with the
block.
