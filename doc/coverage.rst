Coverage
========

We measure code coverage of the shipped RTL (the files of
``rtl/ilo_hbmc.f``) with Verilator's own counters, from the runs that
``make test`` already makes. Every top-level testbench build is compiled with
``--coverage-line --coverage-user``, and every run of ``TB_TESTS`` writes its
counts beside its log (``build/tb/run/<build>.<test>.<seed>.dat``). The
register, scrubber, sequencer, ECC and issue-stage unit testbenches are
built a second time with the same flags under ``build/coverage/unit`` and run
as their own make files run them. The front-end and scheduler unit
testbenches are not counted, because their builds take long and the
top-level runs reach the same units.

``make coverage`` then merges every data file with ``verilator_coverage
--write`` and hands the result to ``dv/coverage/cover.py``. The script keeps
the points of the shipped files and the cover points of the testbench, drops
the points of the exclusion list, writes the kept points to
``build/coverage/counted.dat`` and runs ``verilator_coverage --annotate`` on
it. The figures and a per-file table are printed and written with every
point not hit to ``build/coverage/report.txt``.

Running ``make test coverage`` (as CI does) runs each test once. ``make
coverage-report`` only merges the data that is already there.

What is counted
---------------

Verilator gives every point a type, and the figures are its own summary
(``verilator_coverage --report summary``) of the counted points.

================ ==================================================================
Figure           Points
================ ==================================================================
lines            every point of type ``line``: the body of each ``always``,
                 ``initial``, function and task, each ``case`` item (its
                 ``default`` included) and each arm of an ``if`` and
                 ``else if`` chain
branches         every point of type ``branch``: both arms of a plain ``if``
                 (the implied ``else`` included) and both arms of a ``?:``
cover points     every point of type ``user``: the ``ILO_COVER`` properties of
                 the RTL and the ``cov_`` statements of the testbench (test plan,
                 section Cover points)
================ ==================================================================

Verilator 5.052 decides the type of an arm, not us. It puts the arms of
chains and the ``case`` items among the line points, so every arm of every
decision is in one of the two figures, and none is in both.

A point is a place in the source: file, line, column, type and comment. The
counts of every instance, build and run are added, so a point is hit when any
instance hits it in any run. Code that only one build elaborates (a generate
branch on ``NUM_PC`` or ``NUM_SID``) must be hit by that build. Toggle,
expression and FSM coverage are not measured.

The target fails when lines or branches are below 90 %, when a cover point
has no count, when a run of the list left no data file (a failing run writes
none), or when a row of the exclusion list matches no point.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one row per excluded group: the kind,
a file glob, a pattern and the reason. The pattern is a regular expression
that must match the source line of the point, ``arm:<regex>`` for only the
taken arm of an ``if``, ``else if`` or ``case`` item on such a line, or
``cover:<name>`` for a cover point, so rows survive edits that move lines. Kind ``exclude`` drops the
point from the figures. Kind ``known`` reports a cover point that only a run
of ``TB_KNOWN_FAIL`` can reach as ``KNOWN`` (or ``FIXED`` once it has a
count) without failing the target. The README lists the rows and their
reasons.

Only ``--coverage-line`` and ``--coverage-user`` are on. Performance figures
are counted in cycles, so the counters do not change them. The counters make
the generated C++ of a top-level build larger and its compile longer, but they
save a second build and a second run of the whole regression.
