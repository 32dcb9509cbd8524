Mutants
=======

We check the unit tests by planting one-line faults in the RTL and making
sure the test of the unit catches each one. These are deliberate test bugs.
They live only in ``dv/mutants/mutants.tsv`` and are applied to a copy of the
tree, never to the product RTL and never through a switch in it.

The table
---------

``dv/mutants/mutants.tsv`` holds 30 rows, 15 in control logic and 15 in data
logic. Each row gives the file, the line number at the draw, the old text,
the new text, the unit test that must catch it and an optional waiver.

============ ==============================================================
Column       Meaning
============ ==============================================================
``id``       row name (``M01`` and so on), never reused
``class``    ``control`` or ``data``
``operator`` the fault operator that made the new text
``file``     RTL file
``line``     line number when the row was drawn
``test``     unit whose test must fail (table below)
``old``      the line as drawn
``new``      the line with the fault
``waiver``   empty, or the reason why a survivor is accepted
============ ==============================================================

The table is committed before it is run. A row leaves it only if its mutant
does not build or its old text is no longer in the file, and it is then kept
as a ``# left`` line at the end so that it is never drawn again. Later draws
only add rows. At most two survivors may be waived, and each waiver gives its
reason.

Drawing
-------

``dv/mutants/draw.py`` lists the drawable lines of every unit. It skips
``rtl/pkg``, ``rtl/prim``, generated tables, comments, declarations, port and
parameter connections, loop headers, assertion macros, reset conditions and
the reset values of datapath registers (these are don't-care, so a fault
there is equivalent). Each line is called control when it is a condition, or
when the signal it assigns names state, a handshake, a grant, a counter or a
timer, or when its value is a decision (``&&``, ``||``, a comparison). Every
other line is data. Everything in ``ilo_timing``, ``ilo_bank_state``,
``ilo_refresh`` and ``ilo_phy_seq`` counts as control.

Each class is shuffled by ``shuf`` with a fixed random source made from the
seed, so the draw is repeatable, and the first 15 lines of each class that
take a fault are kept. The fault of a line is the first operator, in an order
shuffled from the same seed, that changes it. The operators are:

====================== ==================================================
Operator               Fault
====================== ==================================================
``invert_condition``   ``if (c)`` becomes ``if (!(c))``
``swap_and_or``        first ``&&`` becomes ``||``, or the reverse
``drop_term``          first ``&& x`` or ``|| x`` is removed
``constant``           ``1'b1`` and ``1'b0``, or ``'1`` and ``'0``, swapped
``off_by_one_compare`` ``<`` and ``<=``, or ``>`` and ``>=``, swapped
``off_by_one_count``   ``+ 1`` or ``- 1`` becomes 2, or a compared constant
                       grows by one
``swap_compare``       ``==`` and ``!=`` swapped
``stuck_next``         a register or next-state value keeps its old value
``swap_bitwise``       binary ``^`` or ``&`` becomes ``|``, ``|`` becomes ``&``
``swap_plus_minus``    binary ``+`` and ``-`` swapped, widths left alone
====================== ==================================================

``draw.py`` with no argument fills the table up to 15 rows per class,
skipping lines already in it or left. ``draw.py --drop M07 "does not build"``
takes a row out, and ``draw.py --list`` prints the drawable lines.

Running
-------

``make mutants`` runs ``dv/mutants/run.py``, three mutants at a time
(``MUTANTS_JOBS``). The runner first runs every unit test on a clean copy. A
unit whose clean test fails has its mutants reported as not run, and they
count as failures. The runner takes one snapshot of ``rtl/``, ``dv/`` and the
``Makefile`` when it starts, so the clean and mutant runs see the same
sources. For each row it copies the snapshot into ``build/mutants/<id>/tree``,
finds the old text nearest the recorded line, replaces it, checks that
exactly that line changed, builds the unit and runs its test. The log of
each run stays in ``build/mutants/<id>/log``.

============== =====================================================
Unit           Test
============== =====================================================
``fe``         ``make -C dv/unit/fe test``
``sched``      ``make -C dv/unit/sched test``
``issue``      ``make -C dv/unit/issue test``
``ecc``        ``make -C dv/unit/ecc run``
``regs``       ``make -C dv/unit/regs test``
``top``        ``make tb-test`` (only for ``rtl/top``)
============== =====================================================

A failing test is a kill, whether it failed a check, an assertion, a
``$fatal`` or the testbench watchdog. A build error is no kill and the row
reads ``not built``. A wall-clock time-out (three times the clean run plus
two minutes) is no kill either and reads ``survived (time-out)``. The run
ends with ``mutants: N killed, N survived, N not built, N not run`` and ``N
passed, N failed``, where passed counts kills and failed counts unwaived
survivors and mutants that could not run. ``make mutants`` fails when that count is not
zero.

A survivor gets a new test in its unit, or an equivalence proof with eqy, or
one of the two waivers.

First run
---------

The whole table was run once with ``python3 dv/mutants/run.py -j 3``. Of the
22 rows whose unit test passed on the unchanged tree, 16 were killed and 6
survived. The 8 rows of the issue-stage unit were not run, because that unit
test was failing on the tree of that moment (it passes now), so they still
need their first run.

========= ================================== ======================================
Row       Change                             Status
========= ================================== ======================================
M17       reset value of the interrupt       survived; the register unit test now
          register set to 1                  checks ``irq_o`` low in reset and in
                                             the first cycle after, not yet re-run
M28       SLVERR beats carry all-ones data   survived; the specification now says
                                             SLVERR beats carry zero data and the
                                             front-end unit test checks it, not yet
                                             re-run
M07, M23  reset values of queue state        survived; read only together with a
          registers                          valid bit that is low after reset, so
                                             probably equivalent, no eqy proof yet
M26, M18  reset values of a hazard flag and  as above
          of the open burst payload
========= ================================== ======================================

``make mutants`` is therefore not in CI yet. It joins once every row has run
and the survivors are killed, proved equivalent or waived.
