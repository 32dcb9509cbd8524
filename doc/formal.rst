Formal checks
=============

``make formal`` proves, at small sizes, the properties of the channel that
simulation finds late: order and ownership in the FIFO, the round-robin
arbiter, the allocation-age matrix, the reorder buffer and the same-line
chains, replay of dropped commands in the retry engine, and the refresh
limit. Each block has a harness in ``dv/formal`` that instantiates it at its
smallest legal parameters, or close to them, and keeps a model or a small
tracker beside it. The harnesses bind to the ports of the block only, except
the FIFO harness, which also reads the FIFO's pointers and RAM, and the
refresh harness, which reads the manager's counts and timers, to strengthen
their induction.

Properties are written as clocked single-expression assertions, which is the
form that Yosys with slang reads, and every auxiliary state (models, counters,
chosen IDs or commands) is a register of the harness. Values that the solver
may choose once, such as the watched AXI ID or bank, are inputs that the
harness samples during reset. Formal runs start in reset and may reset again
at any cycle.

Every proof is one SymbiYosys task, named after its harness and property
group, and ``make -j`` runs them side by side. Proofs with the ``abc pdr``
engine are unbounded, and so is the k-induction of the refresh manager.
Where the engine does not converge in a few minutes we
run ``abc bmc3`` to a stated depth instead, and say below why that depth
covers the case. Any result other than PASS (a failure, a time-out after
10 minutes, a tool error) fails the target, except for the proofs listed in
``FORMAL_KNOWN`` of ``dv/formal/formal.mk``. These run with a 2-minute limit
and report ``KNOWN`` while they are not proved and ``FIXED`` once they pass,
and neither result fails the target. The three retry proofs start from one
netlist that the target reads and prepares once, because reading the retry
engine takes about a minute.

Results
-------

Wall times are from one ``make -j3 formal`` run on the shared 8-core
machine, so three proofs ran at a time.

==================== ========================= ======== ========= ========= ======
Proof                Properties                Engine   Depth     Result    Time
==================== ========================= ======== ========= ========= ======
``fifo``             count, ready, valid,      pdr      unbounded PASS      3 s
                     order, image
``age``              oldest, one, progress     pdr      unbounded PASS      2 s
``rr``               bound, one-hot, subset,   pdr      unbounded PASS      1 s
                     index
``rob-order``        ``rob_order``,            bmc3     12        PASS      8 s
                     ``rob_foreign``,
                     ``rob_slverr``
``rob-last``         ``rob_last``,             bmc3     12        PASS      7 s
                     ``rob_resp``
``rob-alloc``        ``rob_alloc_free``        bmc3     12        PASS      4 s
``rob-leak``         ``rob_no_leak``           bmc3     12        PASS      3 s
``rob-progress``     ``rob_progress``          bmc3     12        PASS      3 s
``hazard-hold``      ``haz_hold``              pdr      unbounded PASS      3 s
``hazard-release``   ``haz_release``           pdr      unbounded PASS      3 s
``hazard-waited``    ``haz_waited``            pdr      unbounded PASS      1 s
``hazard-line``      ``haz_rd_line``,          pdr      unbounded PASS      1 s
                     ``haz_wr_line``
``refresh-debt``     ``ref_debt`` and its      k-ind.   unbounded PASS      302 s
                     strengthening
``retry-once``       ``ret_once``              bmc3     18        PASS      63 s
``retry-order``      ``ret_order``             bmc3     18        PASS      68 s
``retry-replay``     ``ret_replay``            bmc3     18        PASS      39 s
==================== ========================= ======== ========= ========= ======

The ``refresh-debt`` time is from a run of that proof on its own (see
Refresh manager below). The whole-target time that follows is from the run
before it was proved, which took 2 minutes 19 seconds of wall time. The shared read of
the retry engine takes about 35 seconds before its three proofs start, and
each of them then spends about 35 seconds preparing its own netlist. The
simulation run passed its 20,000 cycles.

Harnesses
---------

FIFO, arbiter and age matrix
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fifo`` runs ``ilo_fifo`` at 4 x 4 bits against a shift-register model:
count, ready and valid match it and the head always equals the model's head,
so nothing is lost, duplicated or reordered. ``age`` runs ``ilo_sched_age``
with 4 entries and 2 pickers against an ordered list of live entries: every
winner is older than every other candidate of its pick, there is at most one
winner, and there is a winner whenever there is a candidate. The harness
allocates at most one free entry per cycle and offers only live entries as
candidates. ``rr`` runs ``ilo_rr_arb`` with 4 requesters: the grant is
one-hot among the requests, and a request that stays up is granted within
four accepted grants.

Reorder buffer
~~~~~~~~~~~~~~

``rob`` runs ``ilo_rob`` with ``ROB_SLOTS`` at 2. The solver picks one
visit of a watched AXI ID when it is allocated. Every slot's line data holds
its visit's class against that tracked visit (older or younger visit of the
watched ID, the tracked visit itself, or another ID), so each R beat shows
which visit it came from. The harness also keeps the open slots (allocated,
line not yet written) and the beats still owed over all IDs.

==================== =======================================================
Property             Statement
==================== =======================================================
``rob_order``        only older visits of its ID send while the tracked visit
                     waits, only the tracked visit sends while it sends, and
                     only younger ones send after it, so no beat is lost,
                     repeated or reordered
``rob_foreign``      no beat of another ID carries a line of the watched ID
``rob_slverr``       an SLVERR beat carries zero data
``rob_last``         RLAST is set on the tracked visit's last beat exactly when it
                     ends its burst, and on no other of its beats
``rob_resp``         the tracked visit sends OKAY, and only after its line came
``rob_alloc_free``   a slot is handed out only when it is not waiting for a line
``rob_no_leak``      once every beat has been sent, a slot is free again
``rob_progress``     between two beats of the tracked visit at most
                     ``ROB_SLOTS + 5`` cycles with RREADY high pass (three beats
                     in the R queue, one beat of every other slot, the RAM and
                     queue stages)
==================== =======================================================

The environment offers a visit only while a slot is free, writes a line only
to an open slot, and keeps ``fatal_i`` high once raised (while it is high,
``rob_wr`` may name any slot and must be ignored). We reduce the IDs to two
(0 and 1), because the per-ID logic is the same for every ID and two IDs
already give interleaving. The tracked visit's line is not poisoned, because
a poisoned line carries no data and so no class; other visits may be
poisoned. A fatal error that poisons the tracked visit before its line came
ends the tracking. Note that an SLVERR beat of the watched ID is therefore
not checked for order.

``abc pdr`` reached no result within 5 minutes on the order and RLAST
properties alone, nor within 10 minutes on all of them together, so the
proofs are bounded at 12 cycles from reset. One more cycle takes about two
more minutes for the order property. That depth holds the
allocation of both slots, their lines, the first beats, and the reuse of a
slot after its last beat (allocation in cycle 1, line in 2, earliest beat in
5, a new visit in the freed slot by 7 and its beat by 11).

Same-line chains
~~~~~~~~~~~~~~~~

``hazard`` runs ``ilo_hazard`` with two read and two write entries. The model
follows the chain rules of the scheduler document: an enqueued entry links to
the valid tail entry of its line unless that entry retires in the same cycle,
a merge read takes the link of its write and never becomes a tail, and a
retirement releases every entry linked to it.

==================== ========================================================
Property             Statement
==================== ========================================================
``haz_hold``         an entry whose predecessor is still valid is blocked,
                     so a younger access never becomes eligible ahead of an
                     older one of its line
``haz_release``      an entry whose predecessor has retired, or that had
                     none, is not blocked, so every chain empties as its
                     entries retire
``haz_waited``       a write is marked waited on exactly when an AXI read
                     has linked to it
``haz_rd_line``,     the line lookups return the line of the entry
``haz_wr_line``
==================== ========================================================

The two properties of blocking together give at most one tail per line,
because a second tail would release its successor at the wrong retirement.
The environment enqueues an AXI read, a write, or a write with its merge
read, into free entries only, and retires only valid entries that are
released, a write not before its merge read. Lines are reduced to one bit
(lines 0 and 1). The unit only stores lines and compares them for equality,
so two lines cover every pattern of matches. The proofs are unbounded.

Refresh manager
~~~~~~~~~~~~~~~

``refresh`` runs ``ilo_refresh`` with ``NUM_SID`` at 1 (16 banks). During
reset the solver picks the refresh mode, ``REF_POSTPONE`` (1 to 8, as the
register block stores it), one watched bank and the phase of the stack's
count. The harness counts the refresh debt of the watched bank the way the
stack model does: one refresh owed every tREFI from the stack's own phase,
one paid by every REFPB of that bank and every REFAB on the slots, credit for
refreshes pulled in only down to ``-REF_POSTPONE``, and one owed again for
every refresh that the retry engine hands back. ``ref_debt`` states that the
debt never exceeds ``REF_POSTPONE + 1`` (the stack's limit, see the interface
specification, Stack rules).

The harness keeps the open state of every bank from the slots, and a
recovery: an alert blocks the manager (``recovery_block``) until the retry
engine's precharge-all, and a replay follows. The environment is as follows.

- Every grant is for a valid request that is legal on the harness's bank
  state (PRE to an open bank, REFPB to a closed bank, REFAB with every bank
  closed), and no refresh of the watched bank follows another within three
  cycles (tRFCpb).
- ``pre_legal`` is high only for open banks, ``bank_ready``, ``refpb_legal``
  and ``refab_legal`` only for closed ones.
- Outside a recovery and a replay, a bank that is claimed (``ref_claim``)
  is legal for its precharge or refresh from the second cycle in its state,
  and an urgent legal request waits at most one cycle for its grant.
  Non-urgent requests may wait forever, and a granted non-urgent request
  masks the next cycle's urgent one as it does in the channel.
- Activates go to closed banks, never in a recovery block and never beside
  a granted command of the same bank. Outside a replay they go only to
  banks whose ``ref_block`` was low two cycles earlier, as stage one of the
  scheduler sees it. Activates of a replay ignore ``ref_block``.
- A recovery block lasts at most 2 cycles, alerts come at least 64 cycles
  after the end of the last block, and a replay lasts at most 3 cycles.
- The retry engine hands back, during a block, only refreshes that were on
  the PHY in the 2 cycles before it.

tREFI is scaled to 1024 cycles, so a bank is ticked every 64 cycles in
per-bank mode, and the durations above are scaled down much further than
that. ``ilo_refresh`` has no timer but its tick, so, apart from its own two
pipeline stages, what it does between two ticks of a bank depends on the
order of the events and not on their length. The scaling keeps every order that the channel can produce in one
tick spacing: a bank turns urgent, an alert blocks its request, the replay
opens it again after the precharge-all, the urgent precharge and refresh go
out, a second alert hands that refresh back, and a second urgent precharge
and refresh follow, all before the bank's next tick. The urgent path also
stays shorter than the tick spacing, so at most one bank is urgent at a
time, as in the channel (with the test timing set, ticks 97 cycles apart and
an urgent precharge and refresh in about 30).

Because ``ref_debt`` is not inductive on its own, the harness also asserts
facts about the manager's internal state: its owed counts, interval timer,
rotation and request registers. Like the FIFO harness, it reads them by
hierarchical name.

================== ===========================================================
Assertion          Statement
================== ===========================================================
``ref_recovery``   a replay starts as its block ends, and neither outlasts
                   its bound
``ref_startup``    before ``init_done`` nothing is owed, counted or requested
``ref_timer``      the interval timer stays within the tick spacing of the mode
``ref_lead``       the stack's ticks lead the manager's ticks of the watched
                   bank by at most one, and only until the manager's tick
``ref_count``      the debt is at most the manager's count plus that lead, the
                   manager's count plus the refreshes that may still come back
                   is at most ``REF_POSTPONE``, and no other bank's count is
                   above it
``ref_episode``    a bank stays at its limit (for the watched bank, counting
                   the refreshes that may still come back) at most 32 cycles
                   past its tick until the watched bank's first refresh, and
                   at most 31 cycles past that refresh
``ref_stage``      a bank that the scheduler last saw without ``ref_block``
                   owes no more than a tick and hand-backs since then add
``ref_request``    a refresh request of the watched bank, once its last
                   refresh has settled, still has a refresh owed
================== ===========================================================

With these, ``ref_debt`` follows in one step from ``ref_count`` and
``ref_lead``. ``ref_episode`` bounds the urgent path, so k-induction needs
about the length of that path for it. ``refresh-debt`` proves every
assertion of the harness together by k-induction with ``smtbmc bitwuzla``
at depth 34. The base case (a bounded check from reset to the same depth)
and the induction step run side by side. On the shared machine, with other
jobs running, the proof took 209 and 302 seconds of wall time in two runs
of its ``make formal`` rule on its own, and the induction step about 150
seconds of each. It is unbounded and no longer in ``FORMAL_KNOWN``.

The proof took three attempts, and the first two gave no result:

================================================ ===========================
Attempt                                          Result
================================================ ===========================
``abc pdr``, tREFI 256, a first form of the      no result, frame 25 after
assertions, one bound in ``ref_episode``         8 minutes
k-induction (``smtbmc yices``), tREFI 1024,      depth 43 after 6 minutes,
``ref_episode`` as one bound of 63 cycles        each step slower
k-induction (``smtbmc bitwuzla``), tREFI 1024,   PASS at depth 34, 302 s
``ref_episode`` split at the first refresh
================================================ ===========================

Every induction failure on the way was read from its trace. One of them led
to longer bounds for the urgent path, and the two that led to ``ref_stage``
started from states that cannot be reached: a bank that had
long been urgent, but whose ``ref_block`` the scheduler's two-cycle-old view
still showed low. An earlier version of the environment forced legality from
the bank state of the previous cycle. That made the grant of an urgent
precharge contradict the assumptions, so the proof passed without covering
the urgent path. ``formal-sim`` caught the contradiction as a failing
assumption, and the ``cover`` task of ``ilo_refresh_fv.sby`` (not part of
``make formal``) now reaches a replay activate to the claimed watched bank,
a hand-back while the bank is over the limit and a second refresh in one
episode (26 seconds, at depths 4 to 11).

The top-level testbench checks the same limit on every bank of every
pseudo-channel of both builds, as a concurrent assertion
(``ref_limit_kept`` of ``dv/tb/ilo_refresh_check.sv``, bound into
``ilo_channel``). It counts from the PHY command slots the way the stack
model does, from the first refresh after ``init_done`` with refresh on. A
command-parity alert names the failing cycle ``alert_lat`` cycles back, so
the refreshes on the PHY from that cycle on, and until the next clearing
write, are owed again. The count starts over after a reset of the channel
and whenever ``REF_ENABLE``, ``REF_MODE``, ``REF_POSTPONE`` or ``t_refi``
change, so across a reset it is weaker than the stack model's own check.

Retry engine
~~~~~~~~~~~~

``retry`` runs ``ilo_retry`` with ``NUM_SID`` at 1 and ``WIN_DEPTH`` at 48,
its smallest legal value. The harness has a picker, which sends
precharges, activates and column commands to two banks and two rows while
the engine is not busy and not requesting, a bank state built from the slot
registers, and a stack. The stack drops a command that the solver fails and
every later command, later slots of the same cycle too, until a clearing
write that does not fail, and raises the alert with the failing slot one
cycle later. The engine's requests are granted whenever the bank state allows
them, because it goes first at the issue stage. The solver marks two column
commands of the picker, the first older than the second, through the
reorder-slot field of their tags, which every replay keeps.

=============== ==============================================================
Property        Statement
=============== ==============================================================
``ret_once``    the stack runs each marked command at most once, so a command
                that ran is never replayed and a replay never runs twice
``ret_order``   the younger marked command never runs while the older one is
                owed (dropped and not yet run)
``ret_replay``  an owed command runs within 12 cycles of the last failure
=============== ==============================================================

Every spacing is set to one cycle and the alert and write-parity latencies
to one cycle, so that a whole recovery is short. The 12 cycles of
``ret_replay`` are the 3 cycles from the alert to the clearing write on the
PHY that the retry engine document gives, the precharge-all, an activate and
the column command, and four cycles for the engine's registers. Write parity,
refreshes and the fatal limit are off.

The proofs are bounded at 18 cycles (``abc pdr`` was not tried on a window
of 48 rows). The first column command can reach the
PHY in cycle 3 at the earliest (an activate first), its alert comes in cycle
4, and ``ret_replay`` can fail from cycle 16 on, so 18 cycles hold one
failure of the first command and its whole recovery, with two cycles to spare
for a failure of the recovery's own commands. With the limit of ``ret_replay`` cut to 4 cycles
the proof fails within this depth, which shows that owed commands are
reached. Longer chains of restarts and replays of many owed commands are
beyond that depth and are left to the unit tests of the issue stage.

Simulation
----------

The same harnesses run in Verilator (``formal-sim``) for 20,000 cycles with
random stimulus inside the environment of each proof and resets in mid-run,
so every property and every assumption is also checked as a concurrent
assertion in simulation. The reorder buffer there runs visits of up to four
beats and a rare fatal error, the retry engine a command failure about every
60 cycles.

What is not proved
------------------

The scheduler queues and pickers, the issue stage, the data paths and the
channel as a whole are not proved. The retry engine is proved only for
command-parity alerts, only within 18 cycles of reset and with timing taken
as met. Their ordering and loss rules are checked by the scoreboard of the
top-level tests and, for the recovery protocol, by the Murphi models
(recovery model document).
