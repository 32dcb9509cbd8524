Formal checks
=============

``make formal`` proves, at small sizes, the properties of the channel that
simulation finds late: order and ownership in the FIFO, the round-robin
arbiter, the allocation-age matrix, the reorder buffer and the same-line
chains, replay of dropped commands in the retry engine, and the refresh
limit. Each block has a harness in ``dv/formal`` that instantiates it at its
smallest legal parameters, or close to them, and keeps a model or a small
tracker beside it. The harnesses bind to the ports of the block only, except
the FIFO, reorder buffer, retry engine and refresh manager harnesses, which
also read the state inside the block to strengthen their induction. A
harness may do that because it is verification code only, and every
invariant that it states over that state is proved, along with the
properties or, for the replay limit of the retry engine, by an earlier
proof of the same harness.

Properties are written as clocked single-expression assertions, which is the
form that Yosys with slang reads, and every auxiliary state (models, counters,
chosen IDs or commands) is a register of the harness. Values that the solver
may choose once, such as the watched AXI ID or bank, are inputs that the
harness samples during reset. Formal runs start in reset and may reset again
at any cycle.

Every proof is one SymbiYosys task, named after its harness and property
group, and ``make -j`` runs them side by side. Proofs with the ``abc pdr``
engine, and proofs by k-induction with ``smtbmc`` (``prove`` mode), are
unbounded. Where the engine does not converge in a few minutes we
run ``abc bmc3`` to a stated depth instead, and say below why that depth
covers the case. Any result other than PASS (a failure, a time-out after
20 minutes, a tool error) fails the target, except for the proofs listed in
``FORMAL_KNOWN`` of ``dv/formal/formal.mk``. These run with a 5-minute limit
and report ``KNOWN`` while they are not proved and ``FIXED`` once they pass,
and neither result fails the target. No proof is listed at present. The
four retry proofs start from one netlist that the target reads and prepares
once, because reading the retry engine takes about a minute.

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
``rob-order``        ``rob_order``,            smtbmc   unbounded PASS      14 s
                     ``rob_foreign``,
                     ``rob_slverr``
``rob-last``         ``rob_last``,             smtbmc   unbounded PASS      12 s
                     ``rob_resp``
``rob-alloc``        ``rob_alloc_free``        smtbmc   unbounded PASS      13 s
``rob-leak``         ``rob_no_leak``           smtbmc   unbounded PASS      11 s
``rob-progress``     ``rob_progress``          smtbmc   unbounded PASS      12 s
``hazard-hold``      ``haz_hold``              pdr      unbounded PASS      3 s
``hazard-release``   ``haz_release``           pdr      unbounded PASS      3 s
``hazard-waited``    ``haz_waited``            pdr      unbounded PASS      1 s
``hazard-line``      ``haz_rd_line``,          pdr      unbounded PASS      1 s
                     ``haz_wr_line``
``refresh-debt``     ``ref_debt`` and its      smtbmc   unbounded PASS      424 s
                     strengthening
``retry-once``       ``ret_once``              smtbmc   unbounded PASS      327 s
``retry-order``      ``ret_order``             smtbmc   unbounded PASS      414 s
``retry-rank``       ``ret_rank_slots``,       smtbmc   unbounded PASS      696 s
                     ``ret_rank_list``,
                     ``ret_rank_phase``
``retry-replay``     ``ret_replay``,           smtbmc   unbounded PASS      262 s
                     ``ret_rank_limit``
==================== ========================= ======== ========= ========= ======

The ``refresh-debt`` and retry times are from ``make`` runs of those five
status targets on the present harnesses and RTL, two proofs at a time, on
the shared machine while other jobs kept its load average at about 20 to 26.
The shared read of the retry engine takes about 75 seconds under that load
before its four proofs start. The simulation run passes its 20,000 cycles
(see Simulation).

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

``abc pdr`` reached no result within 10 minutes on these properties, and
the properties alone are not inductive, because the solver may start from a
slot chain or a beat in the R queue that no run can reach. So the harness also
states invariants over the state of ``ilo_rob``, and each proof runs by
k-induction at depth 4 (``smtbmc`` with yices) with its properties and all of
the invariants. Every proof is unbounded and takes about 15 seconds.

The invariants view the beats in flight as one list, oldest first: the R
queue from its head, then the beat in the RAM read stage. Each beat carries
the class of its visit in its data, just as it will at the R port.

======================= =====================================================
Invariant               Statement
======================= =====================================================
``rob_inv_ids``         slots, tails and beats in flight hold IDs 0 and 1
                        only, a beat in flight is OKAY or SLVERR, an SLVERR
                        beat carries zeros, and an OKAY beat carries a class
                        of the watched ID exactly when it has that ID
``rob_inv_free``        the free list, read from its head, holds every free
                        slot once, and busy slots plus free entries make
                        ``ROB_SLOTS``
``rob_inv_chain``       a waiting slot's predecessor is another busy slot of
                        its ID and of no later class, every ID with a busy
                        slot has a valid tail and exactly one head, and the
                        tail is the youngest slot of its ID (no slot waits
                        for it, every other busy slot has one successor)
``rob_inv_candidates``  the registered round-robin candidates are those of
                        the present slot state and mask, the R queue and RAM
                        read stage hold at most three beats, and the queue
                        pointers agree with its count
``rob_inv_slots``       a slot is open in the harness exactly when it is
                        busy without its line, a busy slot's class names the
                        watched ID exactly when the slot has that ID, and a
                        filled slot that is not poisoned holds its class in
                        the RAM
``rob_inv_order``       beats in flight of the watched ID are in class order
                        and of no later class than a busy slot of the ID,
                        and each class appears only where the tracking
                        state allows it (no older visit once the tracked one
                        sends, only younger ones once it is done)
``rob_inv_tracked``     while the tracked visit is open, its beats in flight
                        and in its slot add up to the beats the harness still
                        expects, its slot's RLAST flag and line state match
                        the harness, and only its final beat carries RLAST
``rob_inv_beats``       the harness count of owed beats is the beats of the
                        busy slots plus those in flight
``rob_inv_wait``        the cycles counted for ``rob_progress`` plus the
                        cycles that can still pass before the next tracked
                        beat leaves stay within the limit
======================= =====================================================

A fatal error that ends the tracking makes the harness class new visits of
the watched ID as older again, so the order invariants hold only while the
tracking is open or no fatal error has come. For ``rob_inv_wait``, a tracked
beat in the R queue leaves after the beats ahead of it, one in the RAM read
stage may also lose a cycle to an empty queue, and one still in its slot may
lose a cycle to the RAM read stage and one to every slot that the round robin
ranks ahead of it. A free slot counts as ranked ahead, because a new visit of
the other ID may take it. The limit of ``rob_progress`` is not tight, and the
proof also passes with it cut to 5 cycles.

The invariants read these registers of ``ilo_rob``: ``busy_q``,
``filled_q``, ``poison_q``, ``wait_q``, ``last_q``, ``id_q``, ``beats_q``,
``prev_q``, ``tail_q``, ``tail_valid_q``, the free list (``free_q``,
``free_head_q``, ``free_tail_q``, ``free_count_q``), the round-robin state
(``mask_q``, ``plain_hot_q``, ``plain_any_q``, ``masked_hot_q``,
``masked_any_q``), the read stage (``ram_pending_q``, ``beat_id_q``,
``beat_poison_q``, ``beat_last_q``), the RAM (``u_ram.mem_q``,
``u_ram.rd_data_q``) and the R queue (``u_r_queue.mem_q``, ``rd_ptr_q``,
``wr_ptr_q``, ``count_q``). A change of those names or of the pipeline
depth (three queue entries) needs the harness changed with it. The
simulation run checks the invariants too.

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
  closed). The harness models no tRFCpb or tRFCab, so a refresh that the
  manager requests again is granted again.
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
- ``hold`` is free, because it stops only non-urgent requests. ``ref_hold``
  (a locked write's hold) is high only in cycles in which no urgent refresh
  could wait for it, so the proof covers the hold of non-urgent refreshes
  and not the waiting of urgent ones.

The last point is a real gap. While a locked write waits, an urgent bank
whose next tick is at least a quarter rotation away keeps its refresh back,
and when the hold drops every such bank is urgent at once. Each then has at
least a quarter of tREFI left, which the arbiter needs to serve up to all
of them, and that is far beyond the depth of the induction. The top-level
check of the limit (below) covers that case in ``lock_wait``, ``reg_lock``
and the refresh tests of the locked-write hold.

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
``ref_request``    a refresh request of the watched bank always has a refresh
                   owed in the manager's count
``ref_repeat``     no refresh of the watched bank (or REFAB) is requested in
                   the three cycles after its grant
================== ===========================================================

The last two are what the manager needs in order to be right on its own.
A refresh granted in cycle g is on the PHY in g+1 and paid in the owed count
from g+2, while the candidate registers take the count of the cycle before.
The grant masks only the candidates registered in g+1, so before the
manager held a bank with a refresh on the PHY out of its candidates, a bank
that owed one refresh could be requested again in g+3 with nothing left to
pay (here from the free ``refpb_legal`` of the environment). In the channel
the bank state keeps ``refpb_legal`` and ``bank_ready`` low in g+1, and the
issue stage would refuse the repeat by its tRFCpb check. The environment
used to stand in for that check by refusing any grant of the watched bank's
refresh in the three cycles after the last one. It no longer does, and on
the manager as it was ``formal-sim`` fails ``ref_request``.

The tRFCpb and tRFCab spacing of the manager's own requests is asserted in
``ilo_refresh`` itself (``ref_refpb_spacing``, ``ref_refab_spacing``). The
proof reads the design without its assertion macros, and the harness sets
every spacing to zero, so those two check nothing here or in
``formal-sim``. The issue-stage unit tests and the top-level tests run them
with real timing.

With these, ``ref_debt`` follows in one step from ``ref_count`` and
``ref_lead``. ``ref_episode`` bounds the urgent path, so k-induction needs
about the length of that path for it. ``refresh-debt`` proves every
assertion of the harness together by k-induction with ``smtbmc bitwuzla``
at depth 34. The base case (a bounded check from reset to the same depth)
and the induction step run side by side. On the shared machine, with other
jobs running, the proof took 209 and 302 seconds of wall time in two runs
of its ``make formal`` rule on its own, and the induction step about 150
seconds of each. With ``ref_repeat`` added and the tRFCpb rule taken out of
the environment, one run of the same rule on a more heavily loaded machine
took 316 seconds (the induction step 313 and the base case 271, side by
side). It is unbounded and no longer in ``FORMAL_KNOWN``. With the locked-write
assumption above, one run of the same rule passed in 1,184 seconds on a
machine with a load average of about 30, close to the rule's 1,200-second
limit, and on the present RTL one run passed in 424 seconds with a load
average of about 20.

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
its smallest legal value. The harness has a picker, which sends precharges,
activates and column commands to two banks and two rows while the engine is
not busy and not requesting, a bank state built from the slot registers, and
a stack. The stack drops a command that the solver fails and every later
command, later slots of the same cycle too, until a clearing write that does
not fail, and raises the alert with the failing slot one cycle later. The
engine's requests are granted whenever the bank state allows them, because
it goes first at the issue stage. Like the issue stage, the harness checks a
grant against the bank state after the commands now in the slot registers,
and it gives the engine the same view as its activate and column legality.
The bank state that the engine reads does not have those commands yet, as in
the channel. A replayed column command carries no row, so like the issue
stage the harness grants it when its bank is open, and the engine compares
the row itself. The solver marks two column commands of the picker, the
first older than the second, through the reorder-slot field of their tags,
which every replay keeps.

=============== ==============================================================
Property        Statement
=============== ==============================================================
``ret_once``    the stack runs each marked command at most once, so a command
                that ran is never replayed and a replay never runs twice
``ret_order``   the younger marked command never runs while the older one is
                owed (dropped and not yet run)
``ret_replay``  the older marked command, while owed, runs by the replay
                limit after the last failure (see Replay limit below)
=============== ==============================================================

Every spacing is set to one cycle and the alert and write-parity latencies
to one cycle, so that a whole recovery is short. ``wl`` is 2, its least
legal value, so a write's horizon in the window is one cycle longer than a
read's. Write parity, refreshes and the fatal limit are off.

``ret_once`` and ``ret_order`` are proved unbounded, by k-induction at depth
3 with ``smtbmc`` and bitwuzla. ``abc pdr`` reached no result on
``ret_order`` within 10 minutes, and yices did not finish the induction step
within 8 minutes, while bitwuzla took about 6 minutes for each proof with
three proofs running at once on the RTL before the engine's fix (see
Results for the present times). The harness states these invariants
over the state of ``ilo_retry`` and proves them with ``ret_once`` and again
with ``ret_order``, and the two proofs of the replay limit assume them. They
name the two marked commands as followed commands, and the
harness keeps, for each of them, the cycles since it was last on the PHY.

==================== ========================================================
Invariant            Statement
==================== ========================================================
``ret_inv_engine``   the engine has no fatal state and no write-parity work
                     (both are off here), its recovery state is idle, clear,
                     precharge-all or replay, and the PHY slots hold only
                     column commands and clearing writes
``ret_inv_stack``    the stack drops commands only while an alert is on its
                     way or the window drops them too, an alert is on its way
                     only while the stack drops, the window drops only in the
                     clear and precharge-all states and only while the stack
                     does, the slots are empty in the clear state, and the
                     clearing write is on the PHY in the precharge-all state
``ret_inv_window``   the valid rows fill the ring from the head (head, tail
                     and count agree), every part and owed mark sits in a
                     valid row, column parts hold reads or writes to banks 0
                     and 1, and there are no maintenance parts (the clearing
                     write, the only maintenance command here, takes no row)
``ret_inv_rows``     each followed command has at most one row, the older
                     command's row is nearer the head, and a command on the
                     PHY for the first time has no row yet
``ret_inv_owed``     the window owes a followed command only while the stack
                     does, and while the stack owes it, its row is owed, its
                     replay is on the PHY, or an alert on its way covers it.
                     An alert on its way covers it only if the stack dropped
                     it. It runs at most once and is never owed after it ran.
                     Its row is live (not yet past the horizon) for three
                     cycles after it was on the PHY, four for a write, and
                     the age of a live row is exactly that time
``ret_inv_pick``     the current replay pick is an owed column row, the
                     oldest owed row whenever the engine is idle or
                     replaying, and a replay on the PHY comes from a valid row
                     that is no longer owed and carries that row's tag
==================== ========================================================

An alert on its way covers a command when it is in the stack's alert
register and the command was on the PHY in the failing cycle at or after the
failing slot, or when it is in the engine's alert register and the command
was on the PHY in the failing cycle or the next one. This is the age test of
the window with the latencies of the harness, so the marks of an alert fall
only on commands that the stack dropped.

The invariants read these registers of ``ilo_retry``: ``state_q``,
``alert_q``, ``fatal_q``, ``wpe_q``, ``mark_pending_q``, the current pick
(``cur_valid_q``, ``cur_col_q``, ``cur_ptr_q``) and the replay on the PHY
(``rep_col_q``, ``rep_mnt_q``, ``rep_ptr_q``). Of ``u_window`` they read
``row_valid_q``, ``col_valid_q``, ``mnt_valid_q``, ``mnt_owed_q``,
``rows_q``, ``head_q``, ``tail_q``, ``count_q``, ``now_q`` and
``dropping_q``, and the window's own views ``col_owed`` and ``col_old``, and
the state encodings are those of ``rty_state_e``. The window restamps a
replayed row and clears its owed mark in the cycle after the replay, and
reads the row through a bypass until then, so the invariants use those views
and take the age of the row on the PHY as zero, as the window does. A change
of those names, of the encodings or of the pick pipeline needs the harness
changed with it. On the harness before its grant check followed the issue
stage, with the age test of the window changed to leave a failing column
slot unmarked, ``ret_inv_owed`` fails at step 8 of the base case and the
18-cycle run of ``ret_order`` fails at step 11.

Replay limit
^^^^^^^^^^^^

The limit of ``ret_replay`` comes from the replay rule of the interface
specification (section Error recovery, Alert recovery) with the timing of
the harness. Take the last failure in cycle F. The alert is on the pins in
F + 1, the clearing write is on the PHY in F + 4 (three cycles after the
alert, as the retry engine document gives in its section Tests) and the
precharge-all in F + 5, one tMRD later. Then the owed column commands go out
oldest first, with one request of the engine per cycle at the issue stage,
and each precharge, activate and column command in its first legal cycle.
Each owed command costs:

=============================================== ======= ====================
Owed command                                    Cycles  Commands
=============================================== ======= ====================
its row opened by an older owed command         1       column
its bank closed, first owed command to it       2       activate, column
its bank left on another row by an older one    3       precharge, activate,
                                                        column
=============================================== ======= ====================

The marked command is due in F + 5 plus the cost of every owed command up
to and including it, and ``ret_replay`` fails in the cycle after that. The
cycles are counted from the failure even when the marked command was
dropped one or two cycles after it. For
example, with a read of bank 1, a read of bank 0 and then the marked write
to bank 1 on another row owed, the write is due 5 + 2 + 2 + 3 = 12 cycles
after the last failure. A failed clearing write or replay is a new last
failure, and the count starts again with the owed set it leaves.

The harness takes the owed set from the stack, not from the engine. It keeps
the bank, the row and the owed state of the last four column commands of
the picker, by sequence number, which every replay keeps in its tag. One
failure drops at most the three picks that reach the PHY before the engine
holds the picker, and the picker stays held until nothing is owed, so the
owed commands are among the last three picks (``ret_rank_list`` below proves
it) and four picks hold every one of them. Nothing runs while the stack is
in its error state, so the owed set is final when the good clearing write
reaches it, and the limit is taken then.

On the engine before its fix, ``retry-replay`` (then ``abc bmc3`` to depth
30) failed at step 11. An activate of bank 0 fails command parity in cycle
2, and the marked read of bank 0 in cycle 3 and a second read of bank 0 in
cycle 4 are dropped behind it. The clearing write is on the PHY in cycle 6
and the precharge-all in cycle 7, as the rule says. The marked read is due
in cycle 9, behind an activate in cycle 8, but the engine sent the activate
in cycle 9 and the read in cycle 11. It built its requests from the bank
state registers, which did not yet hold the precharge-all or its own
precharges and activates, so it asked for the read in cycle 7 and for its
activate again in cycle 9, and the issue stage refused both. It lost a cycle
after the precharge-all and after each of its precharges and activates
whenever tRP or tRCD is one cycle, which the timing registers allow. With two
cycles or more the lost cycle hid behind the timer, as in the test timing
set.

The engine now applies the precharge-all, precharge and activate in the slot
registers (``slots_i``, the commands now on the PHY) to every bank that it
looks up, and takes the row of an activate on the PHY into its row compare
(``cur_hit``). In the case above the activate is on the PHY in cycle
8 and the read in cycle 9. The same harness on the RTL before the fix still
fails ``ret_replay`` at step 11 with ``abc bmc3`` (a run outside ``make
formal``, on a copy of the old ``ilo_retry`` outside the repository, 35
seconds), so the proof below does not pass by a weaker environment.

``ret_replay`` is proved unbounded, by k-induction at depth 3 with
``smtbmc`` and bitwuzla, in two proofs. The property alone is not inductive,
so the harness states four more invariants. They follow every owed command
of the list, not only the marked ones, and count the phase of a recovery by
the cycles W since the last failure (``fail_wait_q``). Two registers of the
harness serve them: a failure since reset, and the window row to which each
pick of the list was written when it was first on the PHY.

``retry-rank`` proves ``ret_rank_slots``, ``ret_rank_list`` and
``ret_rank_phase`` and assumes the invariants of ``ret_once`` and
``ret_order`` (``ret_inv_*``). ``retry-replay`` proves ``ret_replay`` and
``ret_rank_limit`` and assumes all of those. Every assumed invariant is
proved by another proof of the same harness and environment (``retry-once``
proves ``ret_inv_*``, ``retry-rank`` the three rank invariants), and none of
those assumes anything from the proofs that use it. An assumption that holds
in every reachable state removes no run, so the split proves what one proof
of all the assertions would, but the three proofs count only together, and
``make formal`` passes only if each of them passes.

The assumptions of ``retry-replay`` keep the recovery runs. With the base of
the limit cut from 5 to 4 cycles on a copy of the harness, a bounded run of
its task to depth 12 with the same assumptions fails ``ret_replay`` at step
9 (88 seconds, outside ``make formal``). An activate of bank 0 fails in
cycle 2, the marked write to bank 0 is dropped in cycle 4, the clearing
write is on the PHY in cycle 6 and the precharge-all in cycle 7, the
activate in cycle 8 and the write in cycle 9, one cycle past the cut limit
and in time for the real one.

==================== ========================================================
Invariant            Statement
==================== ========================================================
``ret_rank_slots``   at most one command is on the PHY in a cycle, each in
                     its slot, precharges, activates and column commands go
                     to bank 0 or 1, and activates carry a one-bit row. The
                     engine's current pick and its look-ahead registers hold
                     banks 0 and 1 and one-bit rows while they are valid. A
                     picker column command on the PHY carries the latest
                     sequence number and comes only while the engine is idle
``ret_rank_list``    an owed list entry sits in the row taken for it, with
                     its bank, row and sequence number, and that row is owed,
                     on the PHY as a replay, or will be marked by an alert on
                     its way. Every such row is the row of an owed entry. The
                     owed entries are among the last three picks, every later
                     pick is owed too or is on the PHY for the first time,
                     and their rows are in the order of their picks. A live
                     row was on the PHY one to three cycles ago (four for a
                     write), or is now as a replay, and a column row holds a
                     one-bit row. The
                     first marked command, while owed, is its list entry.
                     Owed rows are among the last three picks by their
                     whole sequence number too. A picker column command on
                     the PHY has the bank and row of its list entry, and the
                     first marked command keeps its entry. While the engine
                     is idle with its alert register empty, at most one
                     entry is owed, and only at W = 0
``ret_rank_phase``   the stack's alert register is valid exactly at W = 0 and
                     the engine's at W = 1 and never later, the engine is in
                     its clear state at W = 2 and its precharge-all state at
                     W = 3, and replays at W = 4 with the precharge-all on
                     the PHY. From W = 4 on neither the stack nor the window
                     drops commands, and the engine replays while anything
                     is owed. From W = 3 on it has a current pick exactly when
                     a row is owed. The engine is idle only while nothing is
                     owed and no replay is on the PHY. Before the first
                     failure nothing is owed or on its way, and the engine
                     is idle
``ret_rank_limit``   while the first marked command is owed: until W = 3 the
                     limit is at least 5 plus the cost of the owed list from
                     closed banks, and from W = 4 on W plus the cost of the
                     owed commands up to the marked one, without the replay
                     on the PHY and from the bank state after the commands on
                     the PHY, is below the limit
==================== ========================================================

Beyond the registers named for ``ret_once`` and ``ret_order``, the rank
invariants read the engine's ``cur_cmd_q`` and ``cur_row_q`` and its
look-ahead registers (``next_valid_q``, ``next_bank_q``, ``next_row_q``, and
the same of ``chk`` and ``far``).

``ret_rank_limit`` is the ranking. At W = 4 the precharge-all has closed
every bank, so the cost is the one that the limit was taken from, and W plus
the cost is one below the limit. In each later cycle the engine asks for the
precharge, activate or column command of the oldest owed row, the harness
grants it, and the cost falls by one: a precharge turns 3 into 2, an
activate turns 2 into 1, and the column command takes its 1 off. The later
commands keep their cost, because it is counted from the bank state that the
earlier ones leave. Until W = 3 more commands may still be dropped, and the
limit is taken again with them, or commands may still run, which only lowers
the cost. A new failure starts the count again.

The stack may fail any command at any time, also while the window has no
room. The clearing write takes no window row, so a chain of failing
clearing writes of any length leaves the window as it found it, and the
engine sends the next clearing write three cycles after each alert.

The proof took these attempts. Each time is the wall time of one run beside
at most two others. The bounded runs are of the harness before the ranking
was added.

================================================ ===========================
Attempt                                          Result
================================================ ===========================
``abc bmc3`` to depth 30 (``make`` rule, while   step 20 passed after 244 s,
listed in ``FORMAL_KNOWN``)                      stopped at the 300 s limit;
                                                 steps 18 to 20 took 42, 54
                                                 and 88 s
``abc bmc3`` with glucose or CaDiCaL, after      step 20 after 259 and 251 s
``scorr`` and ``dc2``
``smtbmc yices``, bounded                        step 17 after 91 s, each
                                                 step about twice the last
``btor btormc``, bounded                         bound 15 after 2 minutes
``abc pdr`` on ``ret_replay`` alone              frame 8 after 8 minutes,
                                                 stopped
k-induction (``smtbmc bitwuzla``, depth 3),      PASS, 1040 s
list of eight picks
the same, with the invariants of ``ret_once``    PASS, 925 s
and ``ret_order`` assumed instead of proved
the same, list of four picks                     PASS, 547 s on its own,
                                                 424 s in ``make``
k-induction (``smtbmc yices``, depth 3), list    no result after 18 minutes,
of eight picks                                   stopped
one proof, without the window-room assumption    PASS, 1,137 s (``make``
(``make`` rule, 1,200 s limit)                   rule, load about 12)
the same, split into ``retry-rank`` and          PASS, 846 s and 155 s (load
``retry-replay`` as above                        about 12 to 16)
``retry-rank`` at depth 1                        no induction at all, fails
                                                 in about a minute
``retry-rank`` at depth 2, adding invariants     a new induction failure
from its traces                                  every 1 to 3 minutes, nine
                                                 in all; with all of them no
                                                 result after 7 minutes,
                                                 stopped
``retry-rank`` at depth 3 with those invariants  PASS, 625 s (load about 15)
================================================ ===========================

So the proving of ``ret_once`` and ``ret_order`` is not what takes the
time. Without the window-room assumption the one proof passed only just
inside its limit, and on a machine with a load of about 30 it did not. Most
of its time goes into the rank invariants other than the ranking itself.
With them assumed, ``ret_replay`` and ``ret_rank_limit`` took 155 s on a
lightly loaded machine, which is why the proof is split there. At depth 2
the invariants of ``ret_once`` and ``ret_order`` are not inductive
(``ret_inv_rows`` fails), so those proofs stay at depth 3. Note that an
assertion here is checked on the values of the cycle before, so depth 1
assumes nothing and depth 2 is induction over one step.

Every induction failure on the way was read from its trace. Three started
from states that cannot be reached and needed an invariant: an owed pick
whose later picks had run, two commands on the PHY at once, and a valid row
stamped in the present cycle. One came from an invariant stated too
strongly: two failures one cycle apart leave both alert registers valid, so
the engine's alert is valid at W = 0 too. A check that a column command on
the PHY carries a valid tag was dropped, because it needs an invariant on
the tags of the rows and the ranking does not use it.

The one-step runs of ``retry-rank`` stopped at nine more induction
failures in turn, all from states that cannot be reached. Seven led to the
new parts of the rank invariants in the table above: a pick on the PHY
without the latest sequence number, two owed entries while the engine was
idle, a pick on the PHY whose list entry had another bank and row, an idle
engine with an owed row and a current pick whose row had more than one bit,
an owed row four picks older than its list entry, a look-ahead register
(``chk_*``, ``far_*``) pointing past the window, and one holding a row that
had retired while the engine was in its replay state before any failure.
The look-ahead invariant was first stated
as equality with the window row, which is too strong, because a row can be
replayed and retire while the look-ahead still holds it, so it now states
only that the bank and row are in range. The last two failures (a pick on
the PHY with the sequence number of an owed row, and a replay on the PHY
behind an older owed row while the stack is not in error) got invariants of
their own, and with them the one-step run had no result after 7 minutes.
They are not in the harness, because the proof at depth 3 does not need
them.

Simulation
----------

The same harnesses run in Verilator (``formal-sim``) for 20,000 cycles with
random stimulus inside the environment of each proof and resets in mid-run,
so every property and every assumption is also checked as a concurrent
assertion in simulation. The reorder buffer there runs visits of up to four
beats and a rare fatal error, the retry engine a command failure about every
60 cycles. There the older marked command also fails on its first time on
the PHY in half the cases, a clearing write fails now and then while it is
owed, and the retry harness alone is reset every 400 cycles or so, so that
``ret_replay`` checks 24 replays of the marked command with seed 1. Since
the engine's fix ``ret_replay`` passes there, as do the invariants of the
replay limit.

The refresh stimulus raises the locked-write hold (``ref_hold``) at random,
but only in cycles in which ``ref_env_lock`` allows it, that is while no
urgent refresh could wait for it. The stimulus reads the manager's urgent and
spare flags for that, which are registers and so settled when the inputs
change. Before it did, the hold also came while an urgent refresh could
wait, and ``ref_env_lock`` failed in 74 cycles with seed 1. Now the run
reports how many cycles the hold was high and in how many of them it kept a
non-urgent refresh back (1,160 and 17 with seed 1), and seeds 1 to 5 pass.

``FV_SIM_KNOWN`` of ``dv/formal/formal.mk`` lists assertions that fail on
the design as it stands, so that the run goes on past them and reports their
count. It is empty at present, and any failing assertion fails the target.

What is not proved
------------------

The scheduler queues and pickers, the issue stage, the data paths and the
channel as a whole are not proved. The retry engine is proved only for
command-parity alerts and with every spacing at one cycle. Their
ordering and loss rules are checked by the scoreboard of the top-level tests
and, for the recovery protocol, by the Murphi models (recovery model
document).
