Mutants
=======

We check the unit tests by planting one-line faults in the RTL and making
sure that a test of the unit catches each one. These are deliberate test
bugs. They live only in ``dv/mutants/mutants.tsv`` and are applied to a copy
of the tree, never to the product RTL and never through a switch in it.

The table
---------

``dv/mutants/mutants.tsv`` holds 30 rows, 15 in control logic and 15 in data
logic. Each row gives the file, the line number at the draw, the old text,
the new text, the unit whose test must catch it, the run of that test that
does, and an optional waiver.

============ ==============================================================
Column       Meaning
============ ==============================================================
``id``       row name (``M01`` and so on), never reused
``class``    ``control`` or ``data``
``operator`` the fault operator that made the new text
``file``     RTL file
``line``     line number when the row was drawn
``test``     unit whose test must fail (table below)
``run``      the run that kills the row (a build and its plusargs), or
             ``eqy`` for a row proved equivalent
``old``      the line as drawn
``new``      the line with the fault
``waiver``   empty, or the reason why a survivor is accepted
============ ==============================================================

The table is committed before its rows are run. A row leaves it only if its
mutant does not build or its old text is no longer in the file, and it is
then kept as a ``# left`` line at the end with the reason, so that it is
never drawn again. Later draws only add rows. At most two survivors may be
waived, and each waiver gives its reason.

The ``run`` column is filled from a run of every test of the unit
(``make mutants-all``), which writes in the quickest run that failed. A row
is located by its old text, which must occur exactly once in its file, so
the line number is only a record of the draw.

Drawing
-------

``dv/mutants/draw.py`` lists the drawable lines of every unit. It skips
``rtl/pkg``, ``rtl/prim``, generated tables, comments, declarations, port and
parameter connections, loop headers, assertion macros, reset conditions, the
reset values of datapath registers (these are don't-care, so a fault there is
equivalent) and any line whose text occurs more than once in its file. Each
line is called control when it is a condition, or when the signal it assigns
names state, a handshake, a grant, a counter or a timer, or when its value is
a decision (``&&``, ``||``, a comparison). Every other line is data.
Everything in ``ilo_timing``, ``ilo_bank_state``, ``ilo_refresh`` and
``ilo_phy_seq`` counts as control.

Each class is shuffled by ``shuf`` with a fixed random source made from the
seed, so the draw is repeatable, and the first lines of each class that take
a fault are kept until the class has 15 rows. The fault of a line is the
first operator, in an order shuffled from the same seed, that changes it. The
operators are:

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
skipping lines already in it or left. ``draw.py --drop M07 "reason"`` takes a
row out, and ``draw.py --list`` prints the drawable lines.

Each RTL folder belongs to one unit testbench:

============================== ========== ======================================
RTL                            Unit       Test
============================== ========== ======================================
``rtl/fe``                     ``fe``     ``make -C dv/unit/fe test``
``rtl/sched`` queues, hazard   ``sched``  ``make -C dv/unit/sched test``
other ``rtl/sched``,           ``issue``  ``make -C dv/unit/issue test``
``rtl/retry``
``rtl/ecc``, ``rtl/data``      ``ecc``    ``make -C dv/unit/ecc run``
``rtl/regs``, ``rtl/errlog``,  ``regs``   ``make -C dv/unit/regs test``
``rtl/scrub``
``rtl/seq``                    ``seq``    ``make -C dv/unit/seq test``
============================== ========== ======================================

No row of the table is in ``rtl/seq`` or ``rtl/top`` yet.

Running
-------

``make mutants`` runs ``dv/mutants/run.py`` over the rows of the units in
``MUTANTS_UNITS``, ``MUTANTS_JOBS`` rows at a time. The runner takes one
snapshot of ``rtl/``, ``dv/`` and the ``Makefile`` when it starts, so the
clean and mutant runs see the same sources. It first finds the old text of
every row, then builds the unchanged tree and runs every run that a row
names. For each row it copies the snapshot into ``build/mutants/<id>/tree``,
replaces the one line, checks that exactly that line changed, builds only the
unit configuration that the row's run needs and runs it. The unit builds are
compiled at ``-O0``, because a row runs one short test and gcc's optimization
costs more than it saves. The log of each row stays in
``build/mutants/<id>/log``.

A failing run is a kill, whether it failed a check, an assertion, a
``$fatal`` or the testbench's cycle watchdog. A run passes only with exit
code zero, a ``PASS`` line and no ``%Error`` line. A build error is no kill
and the row reads ``not built``. A wall-clock time-out (three times the clean
run plus a minute) is no kill either and reads ``survived (time-out)``.

A waived row is not run by ``make mutants``, because no run is expected to
kill it. ``make mutants`` fails when any of these holds:

- the old text of a row is not found exactly once in its file,
- the unchanged tree does not build, or a run that a row names fails on it,
- a row that is not waived survives, or its eqy proof fails,
- more than two rows are waived.

It ends with ``mutants: N killed or proved equivalent, N survived, N
waived, N not built or not run, N failing`` and the list of failing rows.
``make mutants-all`` runs every row, waived ones too, against every run of
its unit, quickest first, and writes the first run that kills it into the
table.

Equivalence proofs
------------------

A row with ``eqy`` in its ``run`` column is checked by
``dv/mutants/prove.py`` (``make mutants-eqy`` runs them alone), which runs
eqy on the row's module with the unchanged file as gold and the mutated file
as gate. The proofs are of reset values of registers that are read only
together with a valid bit that is low in reset and in the first cycle after
it. eqy cuts the design at every net of the same name in gold and gate, so
the mutated register, the valid register that masks it and the nets between
them are taken out of the matching, and the whole module is proved as one
partition. eqy also cuts at every output port, so a valid register that
drives a port directly is read through a register in a small harness around
the module. Equal outputs one cycle late on every cycle mean equal outputs on
every cycle. Unknown initial state is left unknown in gold, so the proof
covers the design from reset on. The net that feeds the mutated register is
kept matched where it can be, because then the register's difference cannot
outlive the cycle after reset and a shallow induction (depth 3 with
``smtbmc``) closes.

``M26`` needs more than that. The hazard unit's ``wr_waited_q`` flags drive
its own port, and their only reader is the write queue, so the proof is of
the whole scheduler (``ilo_sched`` with one stack ID, which gives 16 banks,
and four read and four write queue entries). A flag set to one in reset
stays different from gold for as long as its write entry is free, so no
induction of fixed depth closes. We leave this proof in eqy's own
partitions, one per matched net bit, and take the flags, the write queue's
valid bits, their next state, the allocation decode and the nets between
them out of the matching. Of the 5,720 partitions, 5,688 close by induction.
The 32 that read the valid bits or the flags (the write queue's ``urgent``
and ``pending`` bits among them) go to ``abc pdr``, which finds the
invariant itself: gold and gate agree on the flag of every valid entry,
because the allocation that sets the valid bit clears the flag on both
sides. The proof took 7 minutes with four partitions at a time. With the
same set-up, eqy finds the control ``M15`` not equivalent in the four bits
of the hazard unit's read-line match, in 8 minutes with three at a time. The same scheduler proved as one partition
did not finish under ``abc pdr`` in 10 minutes, and with the valid bits'
next state left matched, ``pdr`` found a false counterexample in which an
entry became valid without an allocation.

The proofs run at a reduced size (four queue entries and two banks for the
queues, two-entry AW and B queues for the write channel, the scheduler
sizes above), because the
argument is the same for every entry. Each proof also names a control row,
a fault inside the same harness that the tests kill, and
``make mutants-eqy`` checks that eqy finds the control not equivalent with
the same set-up:

===== ============== ======= ============================================
Proof Module         Control Control fault
===== ============== ======= ============================================
M07   ilo_sched_rdq  M06     age matrix ignores older entries
M23   ilo_sched_wrq  M06     age matrix ignores older entries
M18   ilo_axi_wr     M30     outstanding write count stuck
M26   ilo_sched      M15     hazard read-line compare inverted
===== ============== ======= ============================================

Results
-------

Every row was run against every run of its unit, quickest first (what
``make mutants-all`` does), on the tree of this change. This replaces the
first run, which was made on an earlier tree and could not run the issue
unit. All unit tests passed on the unchanged tree (11 builds, 70 runs). Of the 30 rows, 24 were killed by the
unit tests as they stood and 6 survived. Of the survivors,
four were proved equivalent (``M26`` later than the others, see below) and
two are waived.

===== ======= ====================== ==============================================
Row   Unit    Result                 Run that kills it, or reason
===== ======= ====================== ==============================================
M01   issue   killed                 ``small hot`` seed 1, postpone 2
M02   fe      killed                 ``small`` seed 1
M03   fe      killed                 ``small`` seed 1
M04   issue   killed                 ``small hot`` seed 1, postpone 2
M05   issue   killed                 ``small hot`` seed 1, postpone 2
M06   sched   killed                 ``small frfcfs`` seed 1
M07   sched   equivalent (eqy)       reset value of the activate candidate bits,
                                     read only with the entry valid
M08   issue   survived, waived       see below
M09   sched   killed                 ``small scrub_cancel`` seed 1
M10   issue   killed                 ``small hot`` seed 1, postpone 2
M11   sched   left the table         line gone (below)
M12   issue   killed                 ``small recover_late`` seed 2, postpone 4
                                     (merged tree)
M13   ecc     killed                 ``data`` seed 1
M15   sched   killed                 ``small frfcfs`` seed 1
M16   issue   killed                 ``small hot`` seed 1, postpone 2
M17   regs    killed                 ``small`` (interrupt low in reset)
M18   fe      equivalent (eqy)       reset value of the open write burst, read only
                                     while the burst is valid
M20   sched   killed                 ``small scrub_cancel`` seed 1
M21   fe      killed                 ``small`` seed 1
M22   ecc     killed                 ``dec`` seed 1
M23   sched   equivalent (eqy)       reset value of the column candidate bits,
                                     read only with the entry valid
M24   issue   killed                 ``small hot`` seed 1, postpone 2
M25   fe      killed                 ``small`` seed 1
M26   sched   equivalent (eqy)       reset value of the write entries' waited
                                     flags, cleared with the entry's allocation
M27   ecc     killed                 ``dec`` seed 1
M28   fe      killed                 ``small`` seed 1 (SLVERR beats carry zero data)
M29   ecc     killed                 ``dec`` seed 1
M30   fe      killed                 ``small`` seed 1
M31   fe      killed                 ``small`` seed 1
M32   issue   survived, waived       see below
M33   issue   killed                 ``small alert_wpe`` seed 1, postpone 8
                                     (drawn after the merge, run alone)
===== ======= ====================== ==============================================

The two waivers are:

- ``M08`` sets the bank field of the refresh unit's all-bank precharge to
  all ones. The issue stage sets every unused field of a granted command to
  zero, whatever its source sent (Issue stage document), so the field never
  reaches the PHY. The fault shows only at the refresh unit's own port, so a
  proof would have to take in the refresh and issue units together. The new
  ``+FIELDS`` runs of the issue unit testbench check the rule on the PHY
  (every field a command does not use is zero, Interface, PHY command
  interface). They pass on the unchanged tree and, as expected, with this
  fault too.
- ``M32`` changes the no-hit default of the retry window's first-owed search
  (``first_from``) from zero to all ones. Every caller reads the pointer only
  while its vector has a bit set (``replay_any``, ``second_any``, ``scan_any``,
  ``ref_back``), and a request with valid low carries a zero command. An eqy
  proof of the whole retry engine was tried and stopped with an error in its
  first induction step, at 21 million variables (the shipped window depth,
  which the engine's own parameter check keeps from being cut down).

``M26`` sets the reset value of the hazard unit's per-entry
``wr_waited_q`` flags to one. The write queue reads a flag only for a queued
entry, and allocation clears it in the cycle the entry becomes valid, so no
test of the scheduler can see it. It is proved equivalent at the scheduler's
ports (Equivalence proofs above), and the scheduler rows are back in CI.

Three rows left the table and three rows (``M31``, ``M32`` and later
``M33``) were drawn in their place:

===== ============================== =============================================
Row   Line at the draw               Reason
===== ============================== =============================================
M14   ``ilo_regs.sv`` 276            line gone: the read-only flag of the
                                     per-channel scrub position went with that
                                     register when the error log moved into its
                                     own block, and the same text is left on
                                     three other lines
M19   ``ilo_sched.sv`` 558           line gone: the write queue count now also
                                     subtracts cancelled writes, so the drawn text
                                     is no longer in the file
M11   ``ilo_sched.sv`` 280           line gone: the stage-two write-column mask
                                     now also takes the free-bank and
                                     column-block terms
===== ============================== =============================================

Merged tree
-----------

After the branch took in the current main (new retry, write data path and
sequencer RTL, and new unit tests), ``make mutants`` was run on the rows of
the CI units. Every row's old text was found. Of its 20 rows, 17 were killed
or proved equivalent as before, and three did not pass:

===== ==========================================================================
Row   Result on the merged tree
===== ==========================================================================
M12   survived its recorded run (``small recover`` seed 1, postpone 4); the
      recovery changes of the merge no longer send a refresh back in that
      run. Run against every issue-unit run, it is killed by ``small
      recover_late`` seed 2, postpone 4, which is now its run in the table
M13   not run, because a clean run was wrongly reported failing (two parallel
      clean runs wrote one output file, fixed since). Run again alone, it is
      killed by its recorded run
M17   not run, because the register unit test fails on the merged tree
      (initialization now issues 30 commands and the test expects 27)
===== ==========================================================================

All 51 runs of the issue unit, the three ``+FIELDS`` runs among them, pass on
the merged tree.

Once the scheduler, retry, data path, scrubber and test branches were all
in, ``make mutants MUTANTS_JOBS=8`` ran every unit's rows on a clean clone:
27 rows killed or proved equivalent (``M26`` in 590 s, ``M18`` in 612 s),
none survived, two waived, and ``M11`` could not run because its text was
gone. The run took 830 s on the shared machine at a load of about 17. ``M11``
then left the table, ``M33`` was drawn by ``draw.py`` and committed, and
``python3 dv/mutants/run.py --all-runs --record M33`` killed it in 76 s.

Run time
--------

The unit builds dominate the time of ``make mutants``, one build of one
configuration per row at ``-O0``, plus one clean build per configuration
that a row's run needs. The runs themselves take seconds to a minute. These
wall-clock times were measured on the shared 8-core machine with two rows
at a time (``MUTANTS_JOBS=2``) and other jobs keeping the load between 12
and 22:

============================================ =========== ==================
Run                                          Wall clock  Builds and runs
============================================ =========== ==================
every row against every run of its unit      2974 s      11 clean builds,
(first run of this change)                               70 clean runs
``make mutants``, all units, before the      1316 s      8 clean builds,
merge (M08 and M18 not yet settled)                      28 rows
``make mutants MUTANTS_UNITS=fe,issue,``     919 s       5 clean builds,
``ecc,regs,seq``, merged tree                            20 rows
``make mutants MUTANTS_JOBS=8`` in           462 s       6 clean builds,
``.ci/run``, clean clone, integrated tree                28 rows
============================================ =========== ==================

In the third run the clean tree took 310 s and the rows took 1194 s of
single-job time in all, at most 175 s for one (the eqy proof of ``M18``).
CI runs ``MUTANTS_JOBS=$(nproc)``, and the eqy proofs take that many jobs
too. The last line is that run, on the machine with little else running.
