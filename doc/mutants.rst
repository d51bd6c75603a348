Mutation testing
================

The unit testbenches are measured by the faults they catch. One-line faults
are planted in the RTL, one at a time, each in a copy of ``rtl/`` that is
built only for that run. They are deliberate test bugs and never part of the
product: no switch, define or parameter in the design selects them. Each fault
must be caught by the unit testbench of the module it changes.

The faults are kept in ``dv/mutants/mutants.tsv``, one row each, with the file,
the line, the old text, the new text and the test that must catch it. The table
is committed before any of its rows is run. A row leaves the table only if its
mutant does not build or its line is no longer in the RTL, and later draws only
add rows.

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads every file of ``rtl/gcr.f`` except the top level,
which is wiring only. A line is eligible when it holds logic: an assignment, a
condition, a loop bound, a case item or a term of a longer expression. Comments,
declarations without an assignment, port lists, instance connections without an
expression, ``begin``/``end`` lines and signals marked unused for lint are not
eligible. A line is datapath when the signal it drives carries an address, a
page-table entry or one of its fields, a tag, a key, an index, a permission or
fault result, a response field or a size. Every other line is control, and so
are all conditions, loop bounds and bare case labels. The rule works on the
driven signal's name (``DATA_WORDS`` in the script).

All eligible lines are shuffled once by ``shuf``, whose random bytes are an
AES-256-CTR stream keyed by the draw's seed, so that a draw can be repeated. The
lines are then taken in that order, 15 control lines and 15 datapath lines, and
a line is skipped when no operator applies to it or when its mutant fails to
elaborate in the linter. The operator for a line, and the place on the line, are
chosen by a random generator seeded with the draw's seed, the file and the line
number. The first draw used the seed ``goldcrest-1``.

A later draw may be restricted to groups of files (``--group``, the files of
one group separated by commas), each group getting an equal share of the rows.
Only the lines of those files are shuffled, and the rest of the procedure is
unchanged. The second draw covers the units added after the first, with the
seed ``goldcrest-2``: 12 rows, 6 control and 6 datapath, 4 from each group.

.. list-table:: Groups of the second draw
   :header-rows: 1

   * - Group
     - Files
   * - shootdown
     - ``gcr_sdn``, ``gcr_sdn_ops``, ``gcr_sdn_match``
   * - register file
     - ``gcr_csr``, ``gcr_csr_cnt``, ``gcr_csr_fq``, ``gcr_csr_evinc``,
       ``gcr_csr_popcount``
   * - L1 pacing and response
     - ``gcr_ctpace``, ``gcr_l1ret``, ``gcr_l1rsp``

The command was::

   python3 dv/mutants/draw.py --seed goldcrest-2 --count 12 --control 6 \
     --group gcr_sdn.v,gcr_sdn_ops.v,gcr_sdn_match.v \
     --group gcr_csr.v,gcr_csr_cnt.v,gcr_csr_fq.v,gcr_csr_evinc.v,gcr_csr_popcount.v \
     --group gcr_ctpace.v,gcr_l1ret.v,gcr_l1rsp.v

A draw with the seed ``goldcrest-4`` takes one row from each of four modules
that no earlier draw had reached, each module a group of its own: 4 rows, 2
control and 2 datapath (m44 to m47).

.. list-table:: Groups of the draw with the seed goldcrest-4
   :header-rows: 1

   * - Group
     - Files
   * - L2 request arbiter
     - ``gcr_arb``
   * - AXI read master
     - ``gcr_axi``
   * - replacement
     - ``gcr_repl``
   * - L2 output queue
     - ``gcr_l2oq``

The command was::

   python3 dv/mutants/draw.py --seed goldcrest-4 --count 4 --control 2 \
     --group gcr_arb.v --group gcr_axi.v --group gcr_repl.v --group gcr_l2oq.v

Release 1.1 changed the size encoding and added Svnapot. Its draw, with the
seed ``goldcrest-5``, takes only lines added or changed since the last commit
of release 1.0 (``--changed-since``, which keeps the lines that ``git diff``
shows as new on the current side): 10 rows, 5 control and 5 datapath (m48 to
m57). The size encoding removed the lines of m05 and m11, so those two rows
left the table. The command was::

   python3 dv/mutants/draw.py --seed goldcrest-5 --count 10 --control 5 \
     --changed-since 8824c98

The timing repair of the L1 CAM's replacement marks then removed the line of
m50, so m50 left the table, and a draw with the seed ``goldcrest-6``
restricted to the changed lines of ``gcr_l1cam`` added one control row in its
place, m58::

   python3 dv/mutants/draw.py --seed goldcrest-6 --count 1 --control 1 \
     --group gcr_l1cam.v --changed-since 8824c98

Release 1.2 adds hardware A/D update, and its changes removed the lines of four
rows, which left the table. A fifth row, drawn in release 1.2, did not build.

.. list-table:: Rows removed in release 1.2 (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - File
     - Reason
   * - m23
     - ``gcr_l2bank``
     - Line gone. A fill now takes the way chosen for the newest fill,
       ``s2_fill_way``, instead of a choice between the victim and the hit way.
   * - m47
     - ``gcr_axi``
     - Line gone. The read master's grant line now gives its widths by local
       parameters, so its old text is no longer found.
   * - m52
     - ``gcr_l1cam``
     - Line gone. The term that kept a fill out while an entry covered it was
       removed when the newest fill began to clear every overlapping entry.
   * - m54
     - ``gcr_walk``
     - Line gone. The pointer check moved to ``gcr_walk_pte``.
   * - m70
     - ``gcr_walk``
     - Does not build. At two domains the walker's domain tag is one bit wide,
       and the faulted part-select runs below bit zero. The draw's linter
       check elaborates the default parameters only, where the tag is wider.

Each removed row has one replacement of its own class, drawn alone from the
lines of its own file that changed since the last commit of release 1.1, each
with a seed of its own: m59 for m23, m60 for m47, m61 for m52, m62 for m54 and
m79 for m70. A first draw with the seed ``goldcrest-7`` over the four files at
once, one group each, ended without rows, because every changed line of
``gcr_l1cam`` that takes a fault is control and the control rows ran out before
them. The commands were::

   python3 dv/mutants/draw.py --seed goldcrest-7 --count 1 --control 1 \
     --group gcr_l2bank.v --changed-since 171f6fd
   python3 dv/mutants/draw.py --seed goldcrest-8 --count 1 --control 0 \
     --group gcr_axi.v --changed-since 171f6fd
   python3 dv/mutants/draw.py --seed goldcrest-9 --count 1 --control 1 \
     --group gcr_l1cam.v --changed-since 171f6fd
   python3 dv/mutants/draw.py --seed goldcrest-10 --count 1 --control 0 \
     --group gcr_walk.v --changed-since 171f6fd
   python3 dv/mutants/draw.py --seed goldcrest-13 --count 1 --control 0 \
     --group gcr_walk.v --changed-since 171f6fd

The draw of release 1.2, with the seed ``goldcrest-11``, takes 10 rows, 5
control and 5 datapath, from the lines added or changed since the last commit
of release 1.1 (m63 to m72). It reached the walker, the L1 response unit, the
AXI master and the shootdown unit, but no line of the L2, of the register file
or of ``gcr_walk_ad``, which makes the exclusive pairs of an update. A draw with
the seed ``goldcrest-12`` therefore takes two rows from each of those three
groups, 3 control and 3 datapath (m73 to m78). Of the changed lines of
``gcr_csr`` only the feature word takes a fault, the others being instance
connections, so its group also holds ``gcr_csr_cnt``, which counts the A/D
writes and update retries. Draws with the seed ``goldcrest-11`` that gave each
unit a group of its own ended without rows: the changed lines of ``gcr_sdn``
are two, both control, and the control rows ran out before them. The commands
were::

   python3 dv/mutants/draw.py --seed goldcrest-11 --count 10 --control 5 \
     --changed-since 171f6fd
   python3 dv/mutants/draw.py --seed goldcrest-12 --count 6 --control 3 \
     --group gcr_walk_ad.v \
     --group gcr_l2bank.v,gcr_l2mt.v,gcr_l2sp.v \
     --group gcr_csr.v,gcr_csr_cnt.v --changed-since 171f6fd

.. list-table:: Groups of the draw with the seed goldcrest-12
   :header-rows: 1

   * - Group
     - Files
   * - A/D update
     - ``gcr_walk_ad``
   * - L2
     - ``gcr_l2bank``, ``gcr_l2mt``, ``gcr_l2sp``
   * - register file
     - ``gcr_csr``, ``gcr_csr_cnt``

Release 1.3 adds Sv57 and Sv57x4 and the detach rule, and moves the walker's
address arithmetic into ``gcr_walk_addr`` and the walk position into
``gcr_walk_pos``. The lines of four walker rows moved unchanged into those units,
so those rows now name the unit that holds the line (m02, m13 and m62 in
``gcr_walk_pos``, m57 in ``gcr_walk_addr``); the fault of each row is the same.
The lines of eight datapath rows of ``gcr_walk`` changed with the new widths or
went with the split, and those rows left the table:

.. list-table:: Rows removed in release 1.3 (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Old text
     - Why the line is gone
   * - m06
     - ``s1_level_next  = m_slook_level - 2'd1;``
     - the level is three bits wide and set in ``gcr_walk_pos``
   * - m14
     - ``s1_gmxr_next   = m_slook_gmxr;``
     - set in ``gcr_walk_pos`` from a position step
   * - m18
     - ``res_s1perm_next   = {`GCR_S1PERM_W{1'b0}};``
     - the result is assembled in ``gcr_walk_pos`` as one word
   * - m29
     - ``g_level_next = g_top;``
     - the top level comes from ``gcr_walk_addr``
   * - m51
     - ``res_size_next = s1_leaf_size;``
     - the result is assembled in ``gcr_walk_pos`` as one word
   * - m53
     - ``wire [`GCR_LEVEL_W-1:0] g_top = gwide_reg ? 2'd3 : 2'd2;``
     - the top level of three G-stage widths is decoded in ``gcr_walk_addr``
   * - m71
     - ``.s_addr      (gwrite_reg ? gleaf_addr_reg : rd_addr_reg),``
     - the addresses come from ``gcr_walk_pos``
   * - m79
     - ``res_gpage_next    = gpa_reg[49:12];``
     - the GPA page is 47 bits (GPA bits 58:12); the row was waived in release 1.2

The draw of release 1.3, with the seed ``goldcrest-14``, takes 10 rows, 5
control and 5 datapath, from the lines added or changed since the last commit
of release 1.2 (m80 to m89). It reached the walker and its new units, the walk
caches and the L1, and m83 falls on the detach rule of the walker. The eight
removed rows are replaced by a draw with the seed ``goldcrest-15`` from the
walker's three files as one group, 8 datapath rows like the rows they replace
(m90 to m97). The commands were::

   python3 dv/mutants/draw.py --seed goldcrest-14 --count 10 --control 5 \
     --changed-since 3ba3950
   python3 dv/mutants/draw.py --seed goldcrest-15 --count 8 --control 0 \
     --group gcr_walk.v,gcr_walk_pos.v,gcr_walk_addr.v

The script numbered the first draw's rows from m79, the number of the removed
row, and they were renumbered from m80 so that no number names two faults.

Release 1.4 adds Svinval, which gives the shootdown unit two fence slots per
core and the banks a filter for each slot. Its draw, with the seed
``goldcrest-16``, takes the lines added or changed since 709b4d2, the last
commit before the release 1.4 RTL. The probe generator of ``gcr_sdn_ops`` was
being retimed when the draw was made, so its lines were left out with
``--skip``, which removes a range of a file's lines before the shuffle. At the
commit of the draw (0178297) those were lines 80 to 266, from the generator's
registers to the lane's staging register, and lines 410 to 413, the slot work
and the lookup hold built from the generator's state.

Outside the generator the release widens slot vectors and adds slot state, and
almost all of it is control. Only two changed datapath lines take a fault: the
slot decode of a probe queue entry, and the reset of the scan pointer, whose
text is m41's and so is not drawn again. The draw therefore takes 10 rows, 9
control and 1 datapath (m98 to m107), instead of the even split of the earlier
releases. It reached the slot states, the done and acceptance rules, the search
for the oldest queued slot, the probe queues and the slot decode of the L2
banks. The command was::

   python3 dv/mutants/draw.py --seed goldcrest-16 --count 10 --control 9 \
     --changed-since 709b4d2 --skip gcr_sdn_ops.v:80-266 \
     --skip gcr_sdn_ops.v:410-413

Five rows were then written by hand, with the next free numbers, for three
rules of release 1.4 that no drawn row targets: the done order, the turns of
probes and scan reads, and the A/D write wait. Each uses the operator that
describes it, or ``by_hand`` where none does.

.. list-table:: Rows written by hand for release 1.4 (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Rule
     - Fault
   * - m108
     - done order
     - A FENCE in a core's first slot shows done without waiting for the
       invalidation in its second slot.
   * - m109
     - done order
     - An ORDER shows done once the core's first slot is free, whatever its
       second slot holds.
   * - m110
     - alternation
     - The turn bit of each bank is never flipped, so probes always go ahead
       of scan reads, as in release 1.3.
   * - m111
     - alternation
     - The turn bit is ignored in the op choice, so scan reads always go
       ahead of probes.
   * - m112
     - A/D write wait
     - An invalidation's slot completes without waiting for
       ``walk_write_wait``, which only a FENCE's slot still waits for.

The release 1.4 probe generator replaced the line of m35, which started the
generator's next load only while it was idle, so m35 left the table. Its
replacement, m113, is a control row drawn alone from the changed lines of
``gcr_sdn_ops`` with the seed ``goldcrest-17``, the retimed generator again
left out (lines 84 to 261 and 405 to 408 after the retiming)::

   python3 dv/mutants/draw.py --seed goldcrest-17 --count 1 --control 1 \
     --group gcr_sdn_ops.v --changed-since 709b4d2 \
     --skip gcr_sdn_ops.v:84-261 --skip gcr_sdn_ops.v:405-408

The bank's lookup-starvation count was later changed to count a walk result
that waits at the fill arbiter, granted or not, in place of the granted fill.
The change adds a wait flag per bank to ``gcr_l2tlb`` and changes the count
condition of ``gcr_l2bank``. Its draw, with the seed ``goldcrest-18``, takes
the lines of those two files added or changed since 59af942, the commit before
the change. Four of them take a fault, all control: the count condition, and
the clear, loop and term of the flag (m114 to m117). The flag's connection to
each bank takes none. The command was::

   python3 dv/mutants/draw.py --seed goldcrest-18 --count 4 --control 4 \
     --group gcr_l2bank.v,gcr_l2tlb.v --changed-since 59af942

No drawn row puts back the fault that the change removed, or leaves one walker
out of the flag, so two rows were written by hand for them.

.. list-table:: Rows written by hand for the starvation count (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Operator
     - Fault
   * - m118
     - ``by_hand``
     - The bank counts the fill that the arbiter grants in place of the
       waiting one, as before the change, so a fill kept out by ops is never
       counted.
   * - m119
     - ``off_by_one``
     - The flag's loop starts at walker 1, so a result of walker 0 is never
       counted.

The fence drain was later made per slot. Each held L1 response keeps its
translation and is marked for a broadcast's slot only when the broadcast matches
it (``gcr_l1ret`` and ``gcr_l1tlb``, with a first-stage size output of
``gcr_l1cam``), and the shootdown unit names the slot of each broadcast
(``flush_slot``) and completes every slot on its own drain column
(``gcr_sdn``). For timing, the miss table encodes each domain's granted source
beside its round robin (``gcr_l2mt``), which changes no behaviour. Its draw,
with the seed ``goldcrest-19``, takes the lines added or changed since
3600c26, the commit before the change, in three groups of two rows each: the
L1 files, ``gcr_sdn`` and ``gcr_l2mt``. Every changed line of ``gcr_l2mt``
that takes a fault is control, and ``gcr_sdn`` has one datapath line that
takes a fault. Draws of six rows with 3 and with 4 control rows ended without
rows, because both L1 rows were drawn from control lines and the control rows
ran out before the group of ``gcr_l2mt`` was full. The draw therefore takes 6
rows, 5 control and 1 datapath (m120 to m125). The command was::

   python3 dv/mutants/draw.py --seed goldcrest-19 --count 6 --control 5 \
     --group gcr_l1ret.v,gcr_l1tlb.v,gcr_l1cam.v --group gcr_sdn.v \
     --group gcr_l2mt.v --changed-since 3600c26

No drawn row takes the match out of an L1 mark or gives a slot another slot's
drain, so two rows were written by hand for them.

.. list-table:: Rows written by hand for the fence drain per slot (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Rule
     - Fault
   * - m126
     - mark on a match
     - Every held L1 response is marked for the broadcast's slot whatever
       the match, as before the change.
   * - m127
     - drain per slot
     - Each slot completes on the drain column of its core's other slot.

A paced request was later answered from its release cycle. A held paced
release that a broadcast matches is fetched again only before that cycle, its
discard hold ends there, and from then on it drains like any other held
response, taken or not (``gcr_l1tlb`` and ``gcr_l1ret``). The shootdown unit
then ended a slot's fill check once the slot's own work is done, so that a
slot that still waits for held responses or A/D writes keeps no other core's
fills out of the L2 (``gcr_sdn``). The draw of these changes, with the seed
``goldcrest-20``, takes the lines added or changed since d162637, the commit
before them, in two groups of two rows each: the L1 files and ``gcr_sdn``.
Every changed line that takes a fault is control, so all four rows are
control (m128 to m131). The command was::

   python3 dv/mutants/draw.py --seed goldcrest-20 --count 4 --control 4 \
     --group gcr_l1tlb.v,gcr_l1ret.v --group gcr_sdn.v --changed-since d162637

The draw reached the release drain (m128), the end of the discard hold
(m129), the fill check window (m130) and the slot's done mark behind it
(m131), but not the refetch condition. m129 also ends the hold in every other
state once the request's count is at most one, which every count reaches
within its deadline, so it can be caught without the release cycle being
checked. Two rows were therefore written by hand.

.. list-table:: Rows written by hand for the release cycle (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Operator
     - Fault
   * - m132
     - ``by_hand``
     - A held release is fetched again until it is offered, as before the
       change, so a release that is due but held off the port is fetched
       again instead of drained.
   * - m133
     - ``drop_term``
     - The discard hold of a held release runs on past its release cycle, as
       before the change.

The merge then began to tell each L1 whether it offers that L1's response at
the core port (``s_l1rsp_offered`` of ``gcr_arb``). An L1 response now stays
ahead of a due release only when the core port offered it and the core refused
it (``gcr_l1ret``), and a release that was shown and not taken goes behind one
that falls due next, even when the merge passed it over (``release_past`` of
``gcr_l1tlb``). The draw of these changes, with the seed ``goldcrest-21``,
takes the lines added or changed since fe995ea, the commit before them, in two
groups of two rows each: the L1 files and ``gcr_arb``. Four changed lines take
a fault, all control: the two offer flags, the hold and ``release_past`` (m134
to m137). The new ports, the declaration and the instance connections take
none. The command was::

   python3 dv/mutants/draw.py --seed goldcrest-21 --count 4 --control 4 \
     --group gcr_l1tlb.v,gcr_l1ret.v --group gcr_arb.v --changed-since fe995ea

The draw reached every changed line that takes a fault, but none of its faults
puts back the behaviour that the change removed. m137 drops the core's ready
from the hold instead of the offer, m134 joins the terms of ``release_past``
by AND instead of leaving out the shown release, and neither offer flag lost
the merge's side. Four rows were therefore written by hand.

.. list-table:: Rows written by hand for the offer at the core port (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Operator
     - Fault
   * - m138
     - ``drop_term``
     - The hold leaves out the offer, as before the change, so a response that
       the merge passed over stays ahead of a release due in the next cycle.
   * - m139
     - ``drop_term``
     - The fetch L1's offer flag leaves out the merge's side, so it is raised
       whenever that L1 has a response, also while the merge offers the data
       L1's.
   * - m140
     - ``drop_term``
     - The data L1's offer flag leaves out the merge's side, as for m139.
   * - m141
     - ``drop_term``
     - ``release_past`` leaves out the shown release, as before the change, so
       a release that was shown and not taken, and has missed no release cycle,
       stays ahead of one that falls due next.

.. list-table:: Operators
   :header-rows: 1

   * - Operator
     - Change
   * - ``invert_condition``
     - An ``if`` condition is negated, a ``!`` is removed, or the select of a
       ``?:`` is negated.
   * - ``swap_and_or``
     - One ``&&`` becomes ``||``, or one binary ``&`` becomes ``|``, and the
       reverse.
   * - ``swap_eq_ne``
     - One ``==`` becomes ``!=``, and the reverse.
   * - ``off_by_one``
     - A constant is changed by one, or a bound ``<`` becomes ``<=`` (``>``
       becomes ``>=``), and the reverse.
   * - ``drop_term``
     - One operand of ``&&``, ``||``, ``&``, ``|``, ``^`` or ``+`` is removed
       with its operator. A line that holds only one term of a longer
       expression may become empty.
   * - ``stick_reset``
     - The constant that a register is loaded with (its reset value) is
       inverted.
   * - ``swap_operands``
     - The two results of a ``?:`` are exchanged, or the operands of ``-``,
       a shift or a comparison.
   * - ``hold_state``
     - A next-state value is replaced by the current state of the same
       register.
   * - ``by_hand``
     - A fault written for one rule that no operator above gives, used only
       in rows written by hand.

Running the mutants
-------------------

``make mutants`` calls ``dv/mutants/run.py``. It first runs each unit testbench
on an unchanged copy of the RTL with the seeds of the unit tests. A unit whose
testbench fails there is skipped, and its rows are reported as not run. For
every other row, ``rtl/`` and ``dv/`` are copied into ``build/mutants/run/``,
the row's old line is replaced by its new text, and the unit testbench of the
copy is run on each seed in turn until one fails.

.. list-table:: Units and their testbenches
   :header-rows: 1

   * - Modules
     - Testbench
   * - ``gcr_l1tlb``, ``gcr_l1cam``, ``gcr_l1perm``, ``gcr_ctpace``,
       ``gcr_l1ret``, ``gcr_l1rsp``
     - ``dv/unit/l1tlb``
   * - ``gcr_arb``, ``gcr_rr``
     - ``dv/unit/arb``
   * - ``gcr_idx``, ``gcr_idx_fn``
     - ``dv/unit/idx``
   * - ``gcr_l2tlb``, ``gcr_l2bank``, ``gcr_l2mt``, ``gcr_l2oq``, ``gcr_walloc``,
       ``gcr_sdn_match``
     - ``dv/unit/l2tlb``
   * - ``gcr_repl``
     - ``dv/unit/repl``
   * - ``gcr_l2sp``
     - ``dv/unit/l2sp``
   * - ``gcr_ram``, ``gcr_ram_macro``
     - ``dv/unit/ram``
   * - ``gcr_walkers``, ``gcr_walk``, ``gcr_walk_ad``, ``gcr_walk_pte``,
       ``gcr_walk_rr``, ``gcr_walk_fctx``, ``gcr_pwc``, ``gcr_axi``
     - ``dv/unit/walk``
   * - ``gcr_sdn``, ``gcr_sdn_ops``
     - ``dv/unit/sdn``
   * - ``gcr_csr``, ``gcr_csr_cnt``, ``gcr_csr_fq``, ``gcr_csr_evinc``,
       ``gcr_csr_popcount``
     - ``dv/unit/csr``

``gcr_sdn_match`` is instantiated only by the L2 banks and the superpage
array, so its faults are run against the L2 testbench.

The shootdown testbench drives ``gcr_sdn`` with stub banks, a stub index lane
of its own placement function and a stub walker whose A/D write wait is raised
by a marked broadcast or left over from an earlier one. It checks the unit
against a model of the fence rules of the interface specification, with two
slots per core: fence-port ready (a free slot, no FENCE or ORDER of the core
waiting for done, no progress hold and nothing older waiting, whatever the
operation offered), one broadcast per FENCE or INVAL in acceptance order with
its filter normalized by type, domain flushes and rekey switches in the same
order and never with a fence, the probe of every keyed domain (or the issuing
domain only) at the lane's bank and set, probes placed in broadcast order, one
scan read of every set in every bank for each joined slot, probes and scan
reads taken in turn while a scan has reads left, lookups held in the broadcast
cycle of a probe, the running filters offered to the fill checks, the
completion of each slot in exactly the cycle the specification gives, and the
done of a FENCE or ORDER once the earlier invalidations of its core are
complete. It runs two parameter sets with random mixes of the operation codes
and a reset in the middle of traffic, the latency figures at the default size,
and a cycle watchdog.

A mutant is killed when a run fails: a check of the testbench, a bound
assertion or the testbench's cycle watchdog. The simulator stops a mutant's run
at its first error (``SIM_MUTANT_RUN`` in the tools make include), so that a
flood of errors is not taken for a time-out. A run that does not build kills nothing, and neither does a
run stopped by the wall-clock limit (four times the unchanged run, at least five
minutes) or by the 64 MiB log limit. The copy binds a small probe module into the
testbench top that prints one line at time zero, so that a build failure is told
apart from a failed run.

A mutant that survives gets a new test, or is shown to be equivalent to the
design by a stored proof job of ``dv/mutants/prove.py``. Its row then states the
proof in the ``waiver`` column, beginning with ``proved equivalent by the proof
job`` and the job's name. ``make mutants`` runs that job again beside the
simulations, and the row passes only when the job proves it, so a proof that
fails, ends undecided or cannot run fails the row. At most two other survivors
may be waived, each with its reason in that column. ``make mutants`` fails when a row survives
without either, times out, does not build or no longer finds its line, and when
more than two rows are waived.

``make mutants`` writes one result line a row, in the form of the test results
(``mutants/m01 pass`` for a killed, proved or waived row), and one line for the
waiver count. A row listed in the known-issues file is reported as known, as in
``make test``, so a survivor that waits for its test does not fail CI while it is
listed. CI runs ``make mutants`` beside the tests. The seeds are those of the unit
tests (``MUTANT_SEEDS``), and ``MUTANT_JOBS`` runs that many mutants at once.

``dv/mutants/prove.py`` tries to prove a row equivalent. It builds a miter of the
module and its mutated copy with shared inputs, holds reset in the first cycle,
and asks SymbiYosys to prove that every output matches in every later cycle, at
parameters small enough for the solver. Outputs of registers that are not reset
are compared only where a mask given on the command line says they are
meaningful, and an assumption can restrict the inputs to what the surrounding
design drives. The module and its mutated copy are both written to the build
folder, and either copy can bring internal state out as an extra port (a
probe). A probe may also reach the registers of a submodule instance
(``--sub-probe``), for which the submodule is copied and renamed with each copy
of the module. Probes are compared like the outputs, under their own masks, and
invariants on them are asserted too, which is what lets a k-induction close.
The result is proved, failed, or undecided when its time limit ends the run or
the induction does not close. The proofs that the table cites are stored in
the script by name, and ``make mutant-proofs`` runs every one of them and fails
unless each is proved.

Results
-------

The first draw (seed ``goldcrest-1``) was run with the unit seeds 1 and 2,
four mutants at a time, and took about four minutes on a shared machine. Every
unit testbench passed on the unchanged copy. Of the 30 mutants, 24 were killed,
all by their first seed. No line of ``gcr_arb``, ``gcr_rr`` or ``gcr_repl`` was
drawn, so the arbiter and replacement testbenches are not yet measured.

The L2 testbench then gained the way-mask write phase, and ``make mutants`` in
CI, two at a time, killed 25 of the 30, m20 among them. The table below gives
that run by unit. m03 and m27 are waived, and m14, m19 and m25 are listed as
known issues until the walker testbench catches them.

.. list-table:: Mutants of the first draw by unit (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Not killed
   * - ``l1tlb``
     - 6
     - 6
     - none
   * - ``idx``
     - 2
     - 2
     - none
   * - ``l2tlb``
     - 9
     - 8
     - m03
   * - ``l2sp``
     - 2
     - 1
     - m27
   * - ``ram``
     - 1
     - 1
     - none
   * - ``walk``
     - 10
     - 7
     - m14, m19, m25

.. list-table:: Mutants that the first run did not kill (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Fault
     - Finding
     - Disposition
   * - m03
     - ``gcr_l2mt`` resets the reservation ages to all ones. The miss table
       no longer has ages, and the row now resets the reservation holders to
       all ones.
     - Argued equivalent. An age is read only while its entry is reserved,
       and every reservation loads it with zero, so its reset value is never
       observed. The miter proof of ``prove.py`` at ``NCORES`` 2 and
       ``NDOMAINS`` 2 was undecided after 300 s of ``abc pdr``. The same
       argument holds for the holders, which every reservation loads.
     - Proved equivalent by the proof job ``m03-l2mt`` (see below).
   * - m14
     - ``gcr_walk`` keeps the old MXR mark on a first-stage walk-cache hit.
     - A real fault. Walk-cache entries inserted below the hit lose the mark,
       and a later walk without MXR can reuse them and miss a guest-page fault.
     - Needs a directed walk test.
   * - m19
     - ``gcr_pwc`` stores every inserted VMID as all ones.
     - A real fault. VS and G entries never hit, and a guest whose VMID is all
       ones can reuse the entries of other guests.
     - Needs a walk test with repeated guest walks and a VMID of all ones.
   * - m20
     - ``gcr_l2bank`` swaps the masks of the PLRU touch.
     - A real fault in the cycle after a way-mask write. A hit is then touched
       under the old mask and changes PLRU bits that may belong to another
       domain.
     - Killed by the L2 testbench, whose last phase lets one domain's hit
       reach the write stage in the cycle that its way mask shrinks away from
       another domain's ways, and compares that domain's victims with those of
       a set without the hit.
   * - m25
     - ``gcr_pwc`` runs the victim encoder one step past the last entry.
     - Equivalent by eqy at ``PWC_ENTRIES`` 8, 16 and 64, and not at 12. The
       extra step reads an undefined bit and masks it with the entry count,
       whose low bits are zero only for a power of two.
     - Needs a walk test at a ``PWC_ENTRIES`` that is not a power of two.
   * - m27
     - ``gcr_l2sp`` sets the flush bits of tags at or above ``NDOMAINS``.
     - Argued equivalent. Writes are accepted only for domains below
       ``NDOMAINS``, so no valid entry carries such a tag. The miter proof at
       ``SP_ENTRIES`` 16, ``L2_WAYS`` 4 and ``NDOMAINS`` 2, with writes assumed
       below ``NDOMAINS``, was undecided after 400 s of ``abc pdr``.
     - Proved equivalent by the proof job ``m27-l2sp-4`` (see below).

The second draw (seed ``goldcrest-2``) was run with the unit seeds 1 and 2 and
the stop at the first error, in two parts on a shared machine: the register
file and L1 rows first, then the shootdown rows once the shootdown testbench
had passed on the unchanged copy. Eleven of the 12 mutants were killed, all by
their first seed. m41 survived.

.. list-table:: Mutants of the second draw by unit (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Not killed
   * - ``l1tlb``
     - 4
     - 4
     - none
   * - ``csr``
     - 4
     - 4
     - none
   * - ``sdn``
     - 4
     - 3
     - m41

No line of ``gcr_sdn``, ``gcr_sdn_match``, ``gcr_csr_fq``, ``gcr_csr_evinc`` or
``gcr_csr_popcount`` was drawn.

.. list-table:: Mutant of the second draw that was not killed (deliberate test bug, never part of the product)
   :header-rows: 1

   * - Row
     - Fault
     - Finding
     - Disposition
   * - m41
     - ``gcr_sdn_ops`` resets the scan pointer of every bank to the last set.
     - Not equivalent at the module's ports, and not visible in the fence
       rules. A scan still reads every set of every bank once for each joined
       fence and finishes in the same cycle, and only the order of its reads
       changes, which the specification leaves open. The miter proof of
       ``prove.py`` at ``NCORES`` 2, ``NDOMAINS`` 2 and ``SET_W`` 2, with the
       op set compared only while an op is valid, failed, because the first
       scan read goes to another set.
     - Waived, with that reason in the table. A bank takes no lookup or fill
       while it has scan reads to issue, because probes and scan reads take
       S1 ahead of fills and lookups (interface specification, Latency and
       progress). A lookup that enters S1 after the broadcast therefore finds
       every set of its bank already scanned in either order, and every fill
       in that window is checked against the fence's filter. The waiver became free when m27 was
       proved equivalent.

The full ``make mutants`` run after the second draw found the line of m21 gone,
because the L1 now frees an MSHR on the push of its return path, so m21 left the
table. A draw with the seed ``goldcrest-3`` restricted to ``gcr_l1tlb`` added
one control row in its place, m43. That run killed every other row of both
draws except m41, with m03 and m27 waived. m43, run alone afterwards, survived
the L1 testbench on both seeds.

.. list-table:: Replacement row (deliberate test bug, never part of the product)
   :header-rows: 1

   * - Row
     - Fault
     - Finding
     - Disposition
   * - m43
     - ``gcr_l1tlb`` counts an MSHR whose constant-time release has already
       been offered as still open for the pacing unit.
     - Observable at the ports of ``gcr_l1tlb``. The architecture document
       defines ``ct_pending`` as a paced request whose response has not been
       offered, and the mutant keeps it raised while an offered release waits
       for the core. Within a core it changes nothing, because such an MSHR
       has a release count of zero and the pacing unit blocks requests only
       for nonzero counts.
     - Killed by the L1 testbench, which now checks ``ct_pending`` and
       ``ct_remain`` of both MSHRs in every cycle against its model of the
       paced, busy and not yet offered releases. Seed 1 kills it.

The full ``make mutants`` run after that change, two mutants at a time, killed
39 of the 42 rows, each on its first seed. m03 and m27 are waived, m41 survived,
and every row found its line.

The equivalence of m41 above the shootdown unit was worked out as follows.
While a bank has scan reads to issue it takes no lookup or fill into S1, and a
fill already in flight writes before the first scan read, so no read of the
scan meets other traffic in that bank. Every set is read once for each joined
fence in the same cycles whatever the start, and each read clears the entries
that match the filters running at that time, so the set array, the ``done``
cycles and the holds are the same after the scan. The argument has not been
checked by a tool. A proof would take ``gcr_sdn_ops`` with the four banks,
which is far beyond the miter of ``prove.py``. m41 therefore stays listed as a
known issue. It cannot take a waiver while m03 and m27 hold the two allowed,
and neither of those was proved in their place: ``prove.py`` on m27 at
``SP_ENTRIES`` 4, ``L2_WAYS`` 2 and ``NDOMAINS`` 2, with the compare payloads
masked by their hits, was undecided at its limit of 1,200 s of ``abc pdr`` on a
loaded machine.

Writing the shootdown testbench found two departures of ``gcr_sdn_ops`` from
the fence rules, and the RTL was changed to follow them. The probe generator
took the pending address fence of the lowest core, not the oldest, so the
probes of several cores were not placed in broadcast order. A fence whose
domains held no key waited behind the probes of other fences, so it was done
later than A+4. Pending fences are now taken by age, and a fence with nothing
to probe leaves the generator at once.

The rows of release 1.1 were run on their unit testbenches with the seeds 1
and 2. m44 to m49 and m51 to m58 were killed, each by its first failing seed.
m50 (the L1's not-recently-used round when a 64 KiB fill replaces smaller
entries) first survived the L1 testbench, which then gained a case in which
the 64 KiB entry, used last, must not be the next victim while the domain's
other entries are all marked. That case kills m50 on seed 1. The retiming of
the CAM's fill path removed m50's line afterwards, and m58 took its place.

The rows of release 1.2 were written to the table before any of them was run.
The full ``make mutants`` run, two mutants at a time with the unit seeds 1 and
2, ran 70 rows. Every unit testbench passed on the unchanged copy, and every
row found its line. 62 rows were killed, each by seed 1, m27 was proved again
and m41 stays waived. Every row of the earlier releases kept its result except
m03, whose proof job failed (see below). m70 did not build and left the table,
and its replacement m79, run alone afterwards, survived. m60, m65, m66 and m74
survived as well. The walker's A/D set bits for a G-stage leaf, and its
checker, changed while that run was under way, so every walker row was run
again on the changed design, m79 among them, with the same results.

The walk testbench then gained a case of private walks through ``gcr_walkers``
and ``gcr_axi`` with AWREADY and WREADY stalled apart (checking the address and
data of every write, that each valid holds until its handshake, one AW and one W
transfer per write and the fixed fields), and directed update cases in which the
G-stage leaf of a VS leaf's page loses U or W before the exclusive read. The
superpage testbench gained a comparison of ``wr_full`` with its model on every
cycle. Run alone with ``run.py`` and the seeds 1 and 2, m60, m65, m66 and m74
were then killed, each on seed 1. m79 takes the second waiver, for the reason in
the table below.

.. list-table:: Rows of release 1.2 by unit (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Not killed
   * - ``walk``
     - 12
     - 8
     - m60, m65, m66, m79
   * - ``l1tlb``
     - 2
     - 2
     - none
   * - ``l2tlb``
     - 2
     - 2
     - none
   * - ``l2sp``
     - 1
     - 0
     - m74
   * - ``sdn``
     - 1
     - 1
     - none
   * - ``csr``
     - 2
     - 2
     - none

The old text of m51 now also stands on a release 1.2 line of ``gcr_walk``, the
one that ends a two-stage walk at a VS leaf with A clear. The run applies a row
to the occurrence nearest its recorded line, which is now the new one, and
that fault was killed.

.. list-table:: Rows of release 1.2 that were not killed (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Fault
     - Finding
     - Disposition
   * - m60
     - ``gcr_axi`` starts the merge of the granted write data from all ones,
       so every A/D write puts all ones on the W channel.
     - A real fault. The random walk cases run ``gcr_walkers`` with
       ``gcr_axi`` on ordinary walks only, which never write, and the update
       case drives one ``gcr_walk`` without the AXI master, so no walk test
       reaches the write channels.
     - Killed by the walk testbench's case of private walks through
       ``gcr_walkers`` and ``gcr_axi``, which checks the address and data of
       every write.
   * - m65
     - ``gcr_axi`` keeps AWVALID only while AWREADY is high.
     - A real fault. A stalled write address is withdrawn before its
       handshake, and one already taken is offered again while W waits. Not
       reached for the reason given for m60.
     - Killed by the same case, in which AWREADY and WREADY are stalled apart
       and each valid must hold until its handshake.
   * - m66
     - ``gcr_walk_pte`` accepts a changed G-stage leaf of a VS PTE's page at
       the exclusive read when it grants U or W, instead of both.
     - A real fault. A leaf that lost U or W in the race gets D set, and the
       VS leaf is then written through a page that does not allow it. The
       random changes of the update case never cleared just one of the two
       on such a leaf.
     - Killed by directed update cases: a store with both enables set, a VS
       leaf with D clear and a G-stage leaf of its page with D clear, changed
       before the exclusive read to clear only U, then only W. The walk must
       end with an update retry and issue no write.
   * - m74
     - ``gcr_l2sp`` raises ``wr_full`` only for a write that a flush or fence
       kills.
     - A real fault. The L2 counts a domain's superpage drops from
       ``wr_full``. The superpage testbench models a drop for want of room
       but does not compare ``wr_full``.
     - Killed by the superpage testbench's comparison of ``wr_full`` with its
       model on every cycle: set exactly when a write is dropped for want of a
       free or own entry, and never for a flushed or fenced one.
   * - m79
     - ``gcr_walk`` reads one bit more of the GPA for the page of an
       implicit-write guest-page fault.
     - Equivalent. ``res_gpage_next`` is 38 bits wide, so the assignment
       drops the extra top bit, which lies outside ``gpa_reg``, and stores
       ``gpa_reg[49:12]`` as before. A Yosys equivalence check of the
       flattened walker at its default parameters (``equiv_make``,
       ``equiv_simple`` and ``equiv_induct``, with the registers of both
       copies matched by name) proved all 3,950 compare points.
     - Waived, the second of the two waivers. A stored proof job of
       ``prove.py`` would need masks and invariants for each of the walker's
       registers without reset, because its miter starts the two copies apart.

The rows of release 1.3 are m80 to m97. In the run of the CI targets of
release 1.3 from a fresh clone, every row of the table was killed, proved or waived except m85 and the six register-file rows
(m33, m34, m39, m40, m73 and m78). The register-file rows did not run, because
the register-file testbench failed on the unchanged copy, whose read model
still expected release 1.2 in ``VERSION``. m85 leaves the top bit of the
G-stage root PPN out of the root PTE address, and no G-stage root of the walker
testbench had that bit set. The walker testbench now places the second
guest's G-stage tables at the top of the physical space, so that every bit of
the root PPN reaches a PTE address. After these two testbench changes, m85 and
the six register-file rows were run on their own and killed. In the last run of
the CI targets of release 1.3, from a fresh clone, every row was killed but m03
and m27, proved equivalent, and m41, waived, so one waiver is in use.

.. list-table:: Rows of release 1.3 by unit (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Not killed
   * - ``walk``
     - 16
     - 16
     - none (m85 after the testbench change)
   * - ``l1tlb``
     - 2
     - 2
     - none

The rows of release 1.4 (m98 to m112) were committed before any of them was
run, and were then run alone with ``run.py`` and the unit seeds 1 and 2, once
before and once after the retiming of the probe generator, with the same
results. Every row found its line. Fourteen were killed, each on seed 1, and
m103 survived both seeds and was then proved equivalent.

The whole table was then run once by ``make mutants``, one mutant at a time,
on the retimed RTL. Every unit testbench passed on the unchanged copy. Of its
95 rows, 90 were killed, each on seed 1, m03, m27 and m103 were proved again,
m41 stayed waived, and m35 no longer found its line. m113, drawn in m35's
place, survived the shootdown testbench on both seeds, and was proved
equivalent by its own job. The table then held 95 rows: 90 killed, four proved
equivalent (m03, m27, m103 and m113) and one waived (m41), so one of the two
waivers is in use.

.. list-table:: Rows of release 1.4 (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Fault
     - Caught by
   * - m98
     - ``gcr_sdn_ops`` starts the sum of queued work from all ones, so every
       slot looks busy and none completes.
     - The testbench's done check: a FENCE alone is not done in its cycle.
   * - m99
     - Each probe queue's tail resets to its last entry.
     - The testbench's check that a bank op is needed by its slot.
   * - m100
     - A slot is loaded in every cycle in which it is not allocated, and
       keeps its state when it is.
     - The testbench's check that every running slot is active.
   * - m101
     - A done is taken whether or not the core is ready for it.
     - The testbench's done check.
   * - m102
     - Every core resets with an ORDER waiting.
     - The testbench's done check in the first cycles after reset.
   * - m103
     - The search for the oldest queued slot skips slot 0.
     - Not caught, because no slot of core 0 is ever queued. Proved
       equivalent by the proof job ``m103-sdn``.
   * - m104
     - The L2 bank's compare of a probe or scan read leaves out slot 0.
     - The L2 testbench's event model: a probed entry still hits.
   * - m105
     - The lowest core among those taking a request is never chosen, so a
       new slot stays queued and an empty filter is broadcast in its place.
     - The testbench's check of the broadcast filter.
   * - m106
     - A core reads the first slot of the next core in place of its own
       second slot when it checks for a free slot.
     - The checker's ready rule.
   * - m107
     - A probe queue entry names every slot but its own.
     - The testbench's check that a bank op's slots run a probe or scan.
   * - m108
     - Written by hand, see above.
     - The testbench's done check, with an invalidation in the second slot.
   * - m109
     - Written by hand, see above.
     - The testbench's done check of an ORDER.
   * - m110
     - Written by hand, see above.
     - The testbench's check that a bank takes no two probes in a row while
       its scan has reads left.
   * - m111
     - Written by hand, see above.
     - The checker's rule that a bank does not take one kind of op three
       times while probes and a scan wait.
   * - m112
     - Written by hand, see above.
     - The testbench's completion model: the slot frees while it should
       still run.
   * - m113
     - A bank's probe wait resets to one.
     - Not caught, because no probe is queued in the cycle after reset, the
       only cycle that sees the reset value. Proved equivalent by the proof
       job ``m113-sdn-ops``.

The rows of the starvation count (m114 to m119) were committed before any of
them was run, and were then run alone with ``run.py`` and the unit seeds 1 and
2. The L2 testbench passed on the unchanged copy, and all six rows were
killed, each on seed 1, by the testbench's model of the lookup-starvation
hold. The model applies the rule of the interface specification (Latency and
progress) to the bank's ports and is checked in every cycle of the run. A
directed phase keeps an unbroken stream of scan reads at one bank while the
result of each walker in turn, then a lookup, waits behind it. The phase
moves the random stimulus of the phases after it, so every row of the L2
testbench was then run again on the same seeds. Of its 20 rows, 19 were
killed, each on seed 1, and m03 was proved again. The rows of the other units
were not run again, because their testbenches did not change. The table now
holds 101 rows: 96 killed, four proved equivalent (m03, m27, m103 and m113)
and one waived (m41), so one of the two waivers is in use.

.. list-table:: Rows of the starvation count (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Fault
     - Caught by
   * - m114
     - The count leaves out offered ops and counts only while lookups are
       held for probes.
     - The hold model: the hold does not rise behind the op stream.
   * - m115
     - The wait flag is set for every bank in every cycle.
     - The hold model: the hold rises 2S cycles after the op stream starts,
       before the walk result waits.
   * - m116
     - The flag's loop compares the wrong way round and never runs, so no
       walk result is counted.
     - The hold model: the hold does not rise behind the op stream.
   * - m117
     - The flag's terms are joined by AND, so it is never set.
     - The hold model: the hold does not rise behind the op stream.
   * - m118
     - Written by hand, see above.
     - The hold model: the hold does not rise behind the op stream.
   * - m119
     - Written by hand, see above.
     - The hold model, on the result of walker 0.

The rows of the fence drain per slot (m120 to m127) were committed before any
of them was run, and were then run alone with ``run.py`` and the unit seeds 1
and 2. The L1, shootdown and L2 testbenches passed on the unchanged copy, and
all eight rows were killed, each on seed 1, so the two rows of the miss table's
encoder needed no proof. The other 101 rows were then run again on the same
seeds, two mutants at a time and in parts by unit, because the RTL of the L1,
the shootdown unit and the miss table had changed, and so had the L1, shootdown
and walker checks. Every unit testbench passed on the unchanged copy, and every
row found its line. Of those rows, 96 were killed, each on seed 1, m03, m27,
m103 and m113 were proved again, and m41 stayed waived. The table now holds 109
rows: 104 killed, four proved equivalent (m03, m27, m103 and m113) and one
waived (m41), so one of the two waivers is in use.

.. list-table:: Rows of the fence drain per slot (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Fault
     - Caught by
   * - m120
     - The L1's drain flags reset to all ones.
     - The return-path checker: a drain is raised for a slot that marked no
       held response.
   * - m121
     - A response pushed into the return buffer is held as one without a
       page-table translation, so no broadcast matches it.
     - The testbench's drain check: the drain of a matching slot stays low.
   * - m122
     - Every slot's drain column reads as raised.
     - The testbench's done check: a FENCE is not done in its cycle.
   * - m123
     - The terms that select the granted domain's source number are joined
       by AND, so every reservation names source 0.
     - The miss-table checker: a reservation for a source that is not
       recorded in that domain.
   * - m124
     - A slot's drain is read inverted.
     - The testbench's done check: a FENCE is not done in its cycle.
   * - m125
     - Each domain's encoder joins its terms by AND, so the granted source
       of every domain encodes as 0.
     - The miss-table checker, as for m123.
   * - m126
     - Written by hand, see above.
     - The testbench's drain check: a drain is raised for a response that
       the broadcast does not match.
   * - m127
     - Written by hand, see above.
     - The testbench's check that every running slot is active: the slot
       frees while its own drain column is raised.

The rows of the release cycle and the fill check window (m128 to m133) were
committed before any of them was run. They were then run alone, with the
simulator command and the unit seeds of ``make mutants``, the four L1 rows
first and the two shootdown rows once the shootdown testbench and its checker
followed the fill check window::

   python3 dv/mutants/run.py --ids m128,m129,m132,m133 --seeds '1 2' --jobs 2 \
     --sim '<the simulator command of make mutants>'
   python3 dv/mutants/run.py --ids m130,m131 --seeds '1 2' --jobs 2 \
     --sim '<the simulator command of make mutants>'

The L1 and shootdown testbenches passed on the unchanged copy, and all six
rows were killed, each on seed 1. The change of the shootdown checks touched
neither the L1 testbench nor its checkers, so the L1 rows were not run again.
m129 and m133 fail in the same cycle on the hold, so m129 is caught by the
part that keeps the hold through the release cycle, not only by the holds it
ends early. The full mutant run has not yet been done with these rows, and the
other rows of the L1 and shootdown units have not been run again on the
changed RTL and checks, so the results of the other rows above are still those
of the last full run.

.. list-table:: Rows of the release cycle and the fill check window (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Fault
     - Caught by
   * - m128
     - A due release stays marked for a broadcast's slot after the core has
       taken it.
     - The testbench's drain check: the drain stays raised after the core
       has taken a marked release.
   * - m129
     - The discard hold ends in every state but HOLD once the request's
       count is at most one, and no longer ends in HOLD.
     - The testbench's hold model: the hold is still raised after the
       release cycle.
   * - m130
     - A slot that does not run offers its filter to the fill checks, save
       in the cycle after a checked slot stops.
     - The checker's model of the fill check window: an idle slot is
       active in the first cycles after reset.
   * - m131
     - A slot is never marked checked, so its fill check runs until it is
       complete, as before the change.
     - The testbench's check of the fill check window: a slot is still
       active in the cycle after its probes, scan reads and settling are
       done.
   * - m132
     - Written by hand, see above.
     - The checker's refetch rule: a release is fetched again after its
       release cycle.
   * - m133
     - Written by hand, see above.
     - The testbench's hold model, as for m129.

The rows of the offer at the core port (m134 to m141) were committed before
any of them was run. They were then run alone, with the simulator command and
the unit seeds of ``make mutants``::

   python3 dv/mutants/run.py --ids m134,m135,m136,m137,m138,m139,m140,m141 \
     --seeds '1 2' --jobs 2 --sim '<the simulator command of make mutants>'

The L1 and arbiter testbenches passed on the unchanged copy. Seven rows were
killed, each on seed 1, and m141 survived both seeds. In the L1 testbench's
model of the merge, a release is shown and not taken without having missed a
release cycle only when the other L1 holds the port in its release cycle or
the core refuses it, and no run held the port in the release cycle of a
release that another followed one cycle later. The testbench then gained a case in which two paced releases of
one L1 fall due in consecutive cycles, the first in MSHR 0. With the port held
by the other L1 in the first release cycle and free in the next, the second
release must be offered in its own cycle, because the interface specification
(Constant-time mode) lets a release wait only behind a response that the core
did not take in the cycle before. With the first release refused by the core
instead, that release must stay ahead and the second is late. Both variants
also check the latency of each release and the overrun count. The case runs
after the random traffic, so the stimulus of the cases before it is unchanged.
It kills m141 on seed 1, and the L1 testbench passes on both seeds.

The RTL of ``gcr_l1tlb``, ``gcr_l1ret`` and ``gcr_arb`` changed, so every row
of the L1 and arbiter units, 31 in all, was then run again in the same way on
the changed L1 testbench. Both testbenches passed on the unchanged copy, and
every row found its line. The lines of 15 of the earlier rows have moved since
they were drawn, by 1 to 19 lines (m04, m09, m30, m32, m43, m44, m84, m87,
m120, m121, m126, m128, m129, m132 and m133). The old text of each stands once
in its file, except that of m09, whose nearest occurrence is one line below
the recorded line, where the line stood before the change. All 31 rows were
killed, each on seed 1.

.. list-table:: Rows of the L1 and arbiter units after the offer at the core port (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Survived
     - Proved equivalent
     - Line gone
   * - ``l1tlb``
     - 26
     - 26
     - 0
     - 0
     - 0
   * - ``arb``
     - 5
     - 5
     - 0
     - 0
     - 0

The table now holds 123 rows. In the full mutant run of the fresh-clone CI
run of commit 581b2f7, 118 rows are killed, four are proved equivalent (m03,
m27, m103 and m113) and one is waived (m41).

.. list-table:: Rows of the offer at the core port (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Fault
     - Caught by
   * - m134
     - A release counts as past only when it was both shown and missed.
     - The testbench's check of the release flag, in the constant-time case:
       the flag is raised for a response that is not a release on time.
   * - m135
     - The fetch L1's offer flag is taken from the data L1's valid.
     - The arbiter testbench's check of the offer flags: the fetch L1's flag
       is low while the merge offers its response.
   * - m136
     - The data L1's offer flag is raised in every cycle after reset.
     - The arbiter testbench's check of the offer flags: the data L1's flag
       is raised while the merge does not offer its response.
   * - m137
     - A response offered at the core port stays on offer after the core
       takes it.
     - The testbench's check of the response valid: a response is offered
       with nothing left to answer.
   * - m138
     - Written by hand, see above.
     - The testbench's case of a release after a passed-over response: the
       release is not offered in its release cycle behind a hit that the merge
       passed over.
   * - m139
     - Written by hand, see above.
     - The arbiter testbench's check of the offer flags: the fetch L1's flag
       is raised while the merge offers the data L1's response.
   * - m140
     - Written by hand, see above.
     - The arbiter testbench's check of the offer flags, as for m139, on the
       data L1's flag.
   * - m141
     - Written by hand, see above.
     - The testbench's case of a release due behind one shown and not taken:
       the second release is not offered in its release cycle.

Equivalence proofs
------------------

m27 and m03 were later proved equivalent by k-induction with ``smtbmc yices``
at depth 3, and m103 and m113 at depth 4, each over a miter of the module and its
mutated copy at a small size. Both copies bring their state out through
probes, and the induction closes on the invariants below. ``make
mutant-proofs`` runs every job, and ``make mutants`` runs them again for their
rows.

.. list-table:: Equivalence proofs (deliberate test bugs, never part of the product)
   :header-rows: 1

   * - Row
     - Job
     - Parameters
     - Invariants
     - Run time
   * - m27
     - ``m27-l2sp-4``
     - ``SP_ENTRIES`` 4, ``L2_WAYS`` 4, ``NDOMAINS`` 3
     - Valid bits and round-robin pointers are equal, and so are the
       contents of every valid entry. No valid entry has a domain tag at or
       above ``NDOMAINS`` or a size below 2 MiB, and no two valid entries
       match one key. Writes are assumed to carry a size of 2 MiB to 512 GiB.
     - 90 s
   * - m03
     - ``m03-l2mt``
     - ``NCORES`` 2, ``NDOMAINS`` 2, ``SET_W`` 2
     - Every reset register is equal, and the holder of every reserved entry
       is equal.
     - 291 s
   * - m103
     - ``m103-sdn``
     - ``NCORES`` 2, ``NDOMAINS`` 2, ``SET_W`` 2
     - Every register of ``gcr_sdn`` and ``gcr_sdn_ops`` is equal where it is
       used (a filter while its slot is busy, the generator's slot, domains
       and lane fields while it is active, an order or probe queue entry while
       it is queued). Every slot that the ops unit holds work for runs. A slot
       waits for the generator exactly while it is the newest slot or queued
       once in the order queue, each probe queue holds exactly the entries
       from its head to its count, and no slot of core 0 is queued.
     - 125 s
   * - m113
     - ``m113-sdn-ops``
     - ``NCORES`` 2, ``NDOMAINS`` 2, ``SET_W`` 2
     - Every register of ``gcr_sdn_ops`` is equal where it is used, as for
       m103, and a bank's probe wait is equal while its probe queue holds an
       entry. Each probe queue holds exactly the entries from its head to its
       count.
     - 68 s

Release 1.1 widened the size code to three bits, so the free write port of the
m27 miter could write a 4 KiB, 64 KiB or unused size code that no bank sends.
The job then ended undecided, and a base case run to depth 4 found the
compared entries of the two copies apart after a write of the unused code 6.
The cause was not traced further. The job now
assumes, as the architecture document states, that the superpage array is
written only with 2 MiB and larger pages, and it carries the matching
invariant on the stored sizes.

The run times are wall-clock times of single runs on a shared machine. The
superpage array keeps only the domain tag bits that ``NDOMAINS`` needs, so at
two domains its flush bits all belong to domains and the m27 line changes
nothing. The m27 job therefore runs at three domains, whose two-bit tags leave
one flush bit beyond the domains. It was proved at two domains (168 s) before
the tags were narrowed, and the faulted copy below was run then. The
m27 job at ``SP_ENTRIES`` 8, with two entries in each way group, was
undecided after its 600 s limit, so the proof covers only the size in the
table. Outputs of registers that are not reset are
compared only where they are meaningful: the superpage result where its hit
bit is set, and the miss-table contexts, key generations and sets of queued
and walking entries. The m27 proof assumes nothing about the write's domain,
because the superpage array drops a write whose domain is at or above
``NDOMAINS`` itself. The request-decoding rule of the interface specification,
which answers such a request without any lookup, is therefore not needed.
No-overlap of valid entries is what the write's duplicate check keeps, and
without it the induction failed on a lookup that matched two entries and read
the contents of an invalid entry, which the two copies need not share.

Each job was also run on a copy whose table row was changed to an observable
fault. With ``flush_domain_valid`` dropped from the flush bits of
``gcr_l2sp``, the m27 job failed in its base case at step 1 on ``wr_full``.
With every reservation of ``gcr_l2mt`` loading an age of 30 instead of zero,
the m03 job at its own depth was undecided, because its induction step failed
and no reservation can be made in three cycles, and so it failed. Run to depth
14, it failed in its base case at step 10 on the age of a newly reserved
entry, a cycle before that entry lapses early. Since the miss table keeps
holders instead of ages, the job compares holders. With every reservation
loading a holder of all ones instead of the chosen source, the job at its own
depth was undecided in the same way (base case passed, induction failed on
the holder and the reserved-entry compare), and so it failed. A run to depth
12 was stopped before it ended, so no base-case failure was seen for the
holder fault.

Release 1.2 gave the miss table the access fields of each entry's request, an
output of registers that are not reset. The m03 job compared them everywhere,
so it failed in its base case at step 1 on ``entry_pacc``, whatever the row.
The job now compares them only for queued and walking entries, as it does the
contexts, and proved m03 again in 136 s. ``make mutant-proofs`` proved both
jobs after that change.

The m103 job brings the registers of ``gcr_sdn_ops`` out through probes of
that instance. Outputs of registers that are not reset are compared only where
they are used: the broadcast filter and domains with their valid bits, the set
and slots of a bank op while it is offered, a slot's filter while it runs, and
the lane fields while the generator is active, which is whenever it can issue a
probe. The lane fields must be compared there because the miter gives both
copies one answer from the index lane. The job was written before the probe
generator was retimed, and gained the newest slot's filter register with the
retiming. With the search of the queued slots starting at slot 3 instead,
which skips the first slot of core 1, the job failed in its base case at step 3
on the slot states, the scan counts, the broadcast filter and the bank ops,
because that slot is queued when cores 0 and 1 are taken in one cycle.

The m113 job compares the ops unit alone, whose slot filters are inputs shared
by both copies, so it needs none of the slot invariants of m103. Run on a copy
whose row instead keeps a bank's probe wait up after the bank takes the probe,
the job at its own depth was undecided, because its induction step failed and
no probe can be queued and taken within four cycles of reset. Run to depth 10,
it failed in its base case at step 6 on the probe wait of bank 1.
