Mutation testing
================

The unit testbenches are measured by the faults they catch. Thirty one-line
faults are planted in the RTL, one at a time, each in a copy of ``rtl/`` that is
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
eligible. Every eligible line is classed as control (conditions, case labels,
and the logic of valid, ready, state, enable, pointer, count and arbitration
signals) or as datapath (everything else).

All eligible lines are shuffled once by ``shuf``, whose random bytes are an
AES-256-CTR stream keyed by the draw's seed, so that a draw can be repeated. The
lines are then taken in that order, 15 control lines and 15 datapath lines, and
a line is skipped when no operator applies to it or when its mutant fails to
elaborate in the linter. The operator for a line, and the place on the line, are
chosen by a random generator seeded with the draw's seed, the file and the line
number. The first draw used the seed ``goldcrest-1``.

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
       with its operator.
   * - ``stick_reset``
     - The constant that a register is loaded with (its reset value) is
       inverted.
   * - ``swap_operands``
     - The two results of a ``?:`` are exchanged, or the operands of ``-``,
       a shift or a comparison.
   * - ``hold_state``
     - A next-state value is replaced by the current state of the same
       register.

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
   * - ``gcr_l1tlb``, ``gcr_l1cam``, ``gcr_l1perm``
     - ``dv/unit/l1tlb``
   * - ``gcr_arb``, ``gcr_rr``
     - ``dv/unit/arb``
   * - ``gcr_idx``, ``gcr_idx_fn``
     - ``dv/unit/idx``
   * - ``gcr_l2tlb``, ``gcr_l2bank``, ``gcr_l2mt``, ``gcr_l2oq``, ``gcr_walloc``
     - ``dv/unit/l2tlb``
   * - ``gcr_repl``
     - ``dv/unit/repl``
   * - ``gcr_l2sp``
     - ``dv/unit/l2sp``
   * - ``gcr_ram``, ``gcr_ram_macro``
     - ``dv/unit/ram``
   * - ``gcr_walkers``, ``gcr_walk``, ``gcr_walk_rr``, ``gcr_walk_fctx``,
       ``gcr_pwc``, ``gcr_axi``
     - ``dv/unit/walk``

A mutant is killed when a run fails: a check of the testbench, a bound
assertion or the testbench's cycle watchdog. The simulator stops a mutant's run
at its first error. A run that does not build kills nothing, and neither does a
run stopped by the wall-clock limit (four times the unchanged run, at least five
minutes) or by the 64 MiB log limit. The copy binds a small probe module into the
testbench top that prints one line at time zero, so that a build failure is told
apart from a failed run.

A mutant that survives gets a new test, or is shown to be equivalent to the
design with eqy or mcy. At most two survivors may be waived, each with its
reason in the table's ``waiver`` column. ``make mutants`` fails when a row
survives without a waiver, times out, does not build or no longer finds its
line.

Results
-------
