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

Shootdown, miss coalescing and the return paths
-----------------------------------------------

Reset is asserted in the first cycle and may be asserted again in any later
cycle. Inputs are free except where a comment in the property module names
the rule of a neighbour that limits them. A property module is bound into the
unit and reads some of its registers, so that helper invariants can close the
induction. The helpers are asserted and proved with the rest. Times are
wall-clock seconds of one ``make formal`` run (90 seconds for these five jobs)
on a machine shared with other work. A
job with the ``smtbmc`` engine runs its base case and its induction step as
two processes.

.. list-table::
   :header-rows: 1

   * - Property
     - Job
     - Size
     - Proof
     - Time (s)
     - Result
   * - No fence port is ready and no ``done`` is valid while reset is asserted; a port is never ready while its core has a fence outstanding, so each ``done`` answers the one fence accepted before it; ``done`` is raised only for an outstanding fence and stays until taken; no port is ready while a progress hold is raised
     - ``sdn``
     - ``NCORES`` 2, ``NDOMAINS`` 2, 4 sets per bank; every input free
     - k-induction, depth 2 (smtbmc)
     - 2
     - pass
   * - ``done`` follows acceptance within ``2 * NCORES * NDOMAINS + sets per bank + 8`` cycles (20 here) while every bank takes each op when offered and no L1 holds a response
     - ``sdn_bound``
     - as ``sdn``; address, ASID and VMID held at zero
     - bounded, depth 28 (abc bmc3)
     - 6
     - pass
   * - A miss joins, allocates or is retried, exactly one of them; no two live miss entries of a bank hold one walk (page, kind, ASID, VMID, domain, G-stage MXR); a walking entry has exactly one walk (the request presented by the allocator or one walker) and a queued or free entry none
     - ``miss``
     - banks 0 and 1 of ``gcr_l2mt`` with traffic, banks 2 and 3 empty, ``gcr_walloc`` with ``NWALKERS`` 2; ``NCORES`` 2 (8 sources), ``NDOMAINS`` 2
     - k-induction, depth 2 (smtbmc)
     - 55
     - pass
   * - Every waiting source is in exactly one live entry, the one whose walk it missed on, and the fill that frees that entry answers it; no source is answered that was not waiting
     - ``miss``
     - as above
     - (same job)
     - (same job)
     - pass
   * - The output queue gives every entry to the arb in push order, with its own response and only the waiters not yet answered, and pops it when the last waiter is answered
     - ``l2oq``
     - ``NCORES`` 2 (8 waiters), depth 4
     - k-induction, depth 2 (smtbmc)
     - 20
     - pass
   * - The L1 return path offers a due release first (one on time ahead of a late one), then the return buffer in push order, then the hit slot; an offer not taken stays with its word; each response leaves its source exactly once, when taken
     - ``l1ret``
     - the unit as built (two MSHRs, three places)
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
covered. Contexts vary in two page bits, one ASID bit and one domain bit, the
other context bits being zero.

The completion bound is a bounded proof. Depth 28 covers every fence accepted
in the first six cycles after reset, with both cores fencing and every type
and lane result, but not a fence that meets state built up over a longer run.
An induction with ``abc pdr`` did not close within ten minutes, and the bounded
check slows sharply past depth 30. The same job with the bound lowered to 8
cycles fails at depth 11, so the assertion is reached. The fill path
and the return path can hold a bank's ops and the drain, so the bound holds
only under the conditions stated, and the concurrent form in the shootdown
checker applies it only to fences during which no op waited at a bank and no
L1 held a response.
