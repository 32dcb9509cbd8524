Bank state, timing, issue and refresh
=====================================

Every command of a pseudo-channel passes through one issue stage
(``ilo_cmd_issue``), which loads the four slot registers that drive
``phy_cmd_o``. The bank state (``ilo_bank_state``) and the channel timers
(``ilo_timing``) watch those slot registers and tell the scheduler, the
refresh manager (``ilo_refresh``) and the issue stage which commands are
legal. The command window in ``ilo_retry`` records every read, write,
refresh and mode-register write on the PHY and confirms writes once they are
past the error horizons. This document covers these five modules.

Timers
------

Every spacing rule is a down-counter. When a command is on the PHY in cycle
``C`` (it sits in the slot registers), each timer it starts is loaded at the
end of ``C`` with the programmed spacing ``P`` and then counts down to zero.
If another command started the same timer earlier, the larger of the two
values is kept. A timer value ``w`` in cycle ``T`` then means that a command
``k`` cycles ahead respects the rule against every command up to ``T - 1``
exactly when ``w <= k + 1``. The command in the slots now is covered by
checking whether its own spacing reaches ``k`` cycles ahead (``P > k``).
Nothing but a load, a decrement and compares with small constants is on any
timer path.

Take tRCD = 6 and an ACT on the PHY in cycle 100. The bank's column timer
holds 6 in cycle 101, 5 in 102 and 3 in 104. Stage one of the scheduler in
cycle 104 asks about a read on the PHY in 106, the count 3 passes the
``w <= 3`` test, and the read reaches the PHY exactly tRCD after the ACT.

Each rule is seen by three consumers:

========== ================= ==================================================
Check      Asked in cycle T  Legal for a command on the PHY in ...
========== ================= ==================================================
``ok``     stage one         T + 2, against every command up to T
``ok_now`` stage two         T + 1, against the commands in the slots in T
``legal``  issue stage       T + 1, against every command up to T
========== ================= ==================================================

``ok`` of cycle T - 1 and ``ok_now`` of cycle T together equal ``legal`` of
cycle T. Both modules assert this for every timer, so stage one and stage two
never disagree with the issue stage. The ``ok`` and ``legal`` checks leave
the modules as vectors of one bit per bank. ``ok_now`` leaves ``ilo_timing``
in its compact form, ``slot_hold`` (see Channel rules), because stage two
compares each entry's bank with the slots rather than select from a vector.

``ilo_timing`` folds the same-bank part into its ``ok`` vectors for the
scheduler, but not into its ``legal`` vectors. Those carry the channel rules
alone, and each consumer (``ilo_cmd_issue``, ``ilo_retry`` and
``ilo_refresh``) ANDs them with the ``legal`` vectors of ``ilo_bank_state``
before it selects a bank. Both depend on the slot registers, so this keeps
them side by side in the cycle instead of one behind the other.

Bank state
----------

``ilo_bank_state`` keeps, per bank, a two-state machine (closed, open) with
the open row, three timers and an idle count.

============ ========================================== ========================
Timer        Loaded by                                  Holds back
============ ========================================== ========================
activate     PRE or PREA (tRP), ACT (tRC), REFPB        ACT, REFPB, and every
             (tRFCpb)                                   bank for REFAB and MRW
column       ACT (tRCD)                                 RD, WR
precharge    ACT (tRAS), RD (tRTP), WR (tWR)            PRE, PREA
============ ========================================== ========================

The PREA of a cycle loads the activate timer of every bank, so a refresh
after a precharge-all always waits tRP, whichever banks were open. The idle
count is reloaded by every ACT, RD and WR, and ``idle_expired`` is set for an
open bank once the count reaches ``idle_close`` cycles.

``bank_open`` and ``bank_row`` show the commands up to the previous cycle.
The ``ok`` vectors make up for the cycle in between: a bank that is
precharged in the slots now is neither column- nor precharge-eligible, and a
bank activated now is not activate-eligible. The issue-stage check uses the
bank state after the slots now, so an ACT needs a closed bank and RD, WR and
PRE an open one. A PRE to a closed bank is legal at the stack, but the issue
stage does not send one from its own sources.

The outputs ``prea_legal`` (every open bank past its precharge timer) and
``settled`` (every bank closed and past its activate timer) feed the
all-bank checks.

Channel rules
-------------

``ilo_timing`` holds the rules between banks and expands them into
per-bank vectors.

=============== ============================ ==============================
Timer           Loaded by                    Holds back
=============== ============================ ==============================
``ccd_s``       RD or WR                     RD, WR anywhere
``ccd_l``       RD or WR, per bank group     RD, WR in that bank group
``wtr_s``       WR                           RD anywhere
``wtr_l``       WR, per bank group           RD in that bank group
``rtw``         RD                           WR anywhere
``rrd_s``       ACT, per stack ID            ACT in that stack ID
``rrd_l``       ACT, per bank group          ACT in that bank group
``rrefd_ref``   REFPB, per stack ID          ACT and REFPB in that stack ID
``rrefd_act``   ACT, per stack ID            REFPB in that stack ID
``rfc_ab``      REFAB                        everything but the clearing write
``mrd``         MRW                          everything
=============== ============================ ==============================

A bank group here is a stack ID and bank group pair, as in the stack rules.
The tRREFD timers cover the same bank too, which costs nothing because the
same-bank spacings are longer.

The four-activate window keeps, per stack ID, the counts of the last four
activates, newest first. A new ACT shifts in a count of tFAW. A fifth ACT
may go once the count of the oldest of the last four allows it. With an ACT
in the slots now, that oldest one is the third entry of the history, not the
fourth, and this is also what ``ok_now`` checks. It is the case of design
review finding 3.

The issue-stage outputs are the per-bank ``act_legal``, ``rd_legal``,
``wr_legal`` and ``refpb_legal``, ``quiet_legal`` (tRFCab and tMRD, which are
all that a PRE, PREA, REFAB or MRW needs from this module) and
``clear_legal`` for the clearing write, which waits only for tMRD. The
consumers combine them with the bank state as follows:

============ ===================================================
Command      Legal next cycle when
============ ===================================================
ACT          ``bank_act_legal`` and ``act_legal`` of its bank
RD, WR       ``bank_col_legal`` and ``rd_legal`` or ``wr_legal``
PRE          ``bank_pre_legal`` of its bank and ``quiet_legal``
REFPB        ``bank_act_legal`` and ``refpb_legal`` of its bank
PREA         ``bank_prea_legal`` and ``quiet_legal``
REFAB, MRW   ``bank_settled`` and ``quiet_legal``
clearing MRW ``clear_legal``
============ ===================================================

Requiring tRP before an MRW is stricter than the stack rules.

Every rule behind ``ok_now`` has the scope of the whole channel, or of the
bank group, stack ID or bank of one slot's command. ``slot_hold`` therefore
carries one flag per rule and scope, and the scheduler compares each entry's
bank with the bank fields of the slots. A flag set means that no command of
its kind may reach the PHY next cycle within its scope:

================= ================================ ============================
Flag              Set by the slots now             Scope
================= ================================ ============================
``rd_all``        RD or WR within tCCD_S, WR       channel, reads
                  within tWTR_S, tRFCab, tMRD
``wr_all``        RD or WR within tCCD_S, RD       channel, writes
                  within tRTW, tRFCab, tMRD
``act_all``       tRFCab, tMRD                     channel, activates
``pre_all``       tRFCab, tMRD                     channel, precharges
``rd_group``      RD or WR within tCCD_L, WR       bank group of the column
                  within tWTR_L                    slot, reads
``wr_group``      RD or WR within tCCD_L           bank group of the column
                                                   slot, writes
``act_group``     ACT within tRRD_L                bank group of the ACT slot
``act_sid``       ACT within tRRD_S, or an ACT     stack ID of the ACT slot
                  that makes four in the tFAW
                  window
``ref_sid``       REFPB within tRREFD              stack ID of the REFPB slot,
                                                   activates
``pre_col_bank``  RD within tRTP, WR within tWR    bank of the column slot,
                                                   precharges
================= ================================ ============================

"Within" means that the spacing is more than one cycle. The same-bank rules
of an ACT, PRE or REFPB in the slots have no flag, because the scheduler
keeps every bank in those slots, and every bank under a PREA, REFAB or MRW,
out of stage two anyway. ``ilo_timing`` asserts that the flags, decoded for
each bank, equal ``ok_now`` on every bank that the slots leave free.

Issue stage
-----------

Each cycle the issue stage takes up to nine requests, in this order:

#. the retry engine
#. an urgent refresh precharge and an urgent refresh
#. the PHY sequencer
#. the column, activate and precharge picks of the scheduler
#. a non-urgent refresh precharge and a non-urgent refresh

A request is granted when its slot is still free and it clashes with nothing
granted before it in the same cycle. Every source but the scheduler must also
be legal next cycle by the issue-stage check. Scheduler picks are legal by
construction, because stage one and stage two have already applied ``ok`` and
``ok_now``. Grants go back to every source in the same cycle, and the granted
commands are in the slot registers in the next cycle.

Picks are granted as they come, without a clash check. Instead the issue
stage tells stage two what the sources ahead of the pickers may take
(``block``), and stage two clears the picker's output for a blocked kind or
leaves out the entries of a blocked stack ID. That keeps the picked bank and
row, which come out of the widest multiplexer of the channel, off the path of
the grants. The blocks are made from the requests alone, granted or not, and
registered, so the blocks of cycle T come from the requests of cycle T - 1:

=================================== ===========================================
Request in cycle T - 1              Blocks in cycle T (fields of ``block``)
=================================== ===========================================
retry engine, any command           every pick (``col``, ``act``, ``pre``)
PHY sequencer, any command          every pick
urgent PREA or REFAB                every pick
urgent PRE                          precharge picks
urgent REFPB                        activates in its stack ID (``act_sid``)
=================================== ===========================================

Column picks are also blocked while the command window has no room
(``win_room``), which the retry engine registers from the row count of the
next cycle. Every field of ``block`` therefore comes straight from a register
or through one gate.

Because the pickers only see the requests of the cycle before, a request is
granted only in a cycle whose blocks cover it:

=================================== ===========================================
Request in cycle T                  Granted in cycle T only if
=================================== ===========================================
retry engine or PHY sequencer       any retry, sequencer or urgent all-bank
                                    request was made in T - 1
urgent PREA or REFAB                the same
urgent PRE                          an urgent precharge was requested in T - 1
                                    and ``ref_claim`` held its bank in T - 1
urgent REFPB                        ``ref_claim`` held its bank in T - 1, and
                                    its stack ID is in ``act_sid``
=================================== ===========================================

The banks need no block of their own. Stage one in cycle T - 1 dropped every
candidate of a bank in ``ref_claim`` (scheduler document, Stage one), so no
pick of cycle T targets such a bank. A new request therefore waits one cycle
before it can be granted, and a block outlives its request by one cycle. For
example, the clearing write and the precharge-all of a recovery each start
one cycle later than they would with blocks from the requests of the same
cycle, and the first pick after a write-parity resend comes one cycle later.

The stack ID block of urgent REFPB requests is kept as long as urgent REFPB
requests follow each other, and every stack ID requested in that time is
added. The refresh manager may alternate between two urgent banks in
different stack IDs, and without that each request would find only the
other's stack ID blocked and never be granted. The block also keeps a steady
stream of activates from restarting tRREFD every cycle, so that the refresh
cannot wait forever. We found that case with the unit testbench on the small
build.

Blocking on a request that is not yet legal costs a pick now and then, but
only while recovery, a write-parity resend, the sequencer or an urgent
refresh is active. The retry engine and the sequencer block every pick,
because what their next command is depends on bank state late in the cycle.
Assertions check that every pick keeps out of the blocks and the claimed
banks, that every granted source ahead of the pickers was covered, and that
no granted pick clashes with a granted request ahead of it. Non-urgent
refresh requests come after the picks and are still checked against them.

The three picks never clash with each other. Stage one offers a bank to one
picker at a time: activates go to closed banks, precharges to open banks
without a hit, and column commands to hits. While ``issue_hold`` is high
nothing is granted, picks included.

Two commands clash when they:

- want the same slot,
- target the same bank,
- include an all-bank command (PREA, REFAB or MRW), which always goes alone,
- or are an ACT and a REFPB in one stack ID (tRREFD).

Unused fields are set to zero and the parity bit is recomputed for every
granted command, whatever the source sent. ``col_issue`` carries the tag of
a granted column pick or retry column command aligned with the slot
registers. A column command of the sequencer has no tag, so the data paths
ignore it.

Column and maintenance commands are granted only while the command window
has room (``win_room``), because each of them needs a row there.

The sequencer is kept out of alert recovery. A sequencer command granted in
the cycle of an alert is dropped at the slot register, like a refresh, and
the sequencer sees no grant. From the next cycle until the retry engine is
idle again (``recovery_busy_i``, the engine's ``busy_o``) its request is
ignored. Without
that a sequencer command could go out between the alert and the recovery's
precharge-all. The sequencer, for its part, redoes the steps whose commands
the stack may have dropped (see the PHY sequencer document). On a fatal PC the
engine never becomes idle, so a sequencer command waits for its grant
time-out there.

Refresh
-------

In per-bank mode a tick every ``t_refi >> log2(NUM_BANKS)`` cycles adds one
owed refresh to the next bank in rotation. That is 24 cycles on the large
build with the test timing set, so each bank is due every 1,536 cycles, a
little more often than tREFI. In all-bank mode a tick every ``t_refi`` adds
one to a single count for the channel. Every REFPB in the slot registers pays
one refresh of its bank, and every REFAB one of every bank and one of the
channel count, whoever sent it. Counting starts when the sequencer reports
the PC's own initialization done (``pc_refresh_on``, wired to the
manager's ``init_done``), because the catch-up of ``REF_POSTPONE + 1``
all-bank refreshes covers whatever the stack owed before and the
initialization's mode-register writes need every bank idle. Each PC has its
own level, so a PC whose initialization is stuck does not keep the other
from refreshing. The level may rise in any cycle. The interval timer and the
rotation both start at zero, so bank 0 is ticked in the first cycle.

================ =============================================================
Count of a bank  Effect
================ =============================================================
0                nothing
1 or more        ``ref_block``: no new ACT to the bank. A REFPB is requested
                 once the bank is closed and legal. A bank that nothing is
                 waiting for (``bank_pending`` low) is precharged early.
``REF_POSTPONE`` urgent: ``ref_claim`` makes the scheduler drop the bank,
                 and the manager requests the PRE and the REFPB itself at
                 urgent priority
================ =============================================================

With ``REF_POSTPONE`` at 0 every due refresh is urgent. All-bank mode works
the same way with the channel count, with a PREA instead of the PRE and a
REFAB instead of the REFPB.

Non-urgent refreshes wait (``hold``) while any of these holds:

- the sequencer runs a command sequence other than a training handshake
  (``seq_ref_hold``),
- the retry engine owes commands (``ref_wait`` of ``ilo_retry``), from the
  registered alert or write-parity error until the last owed command is
  replayed or resent, and never in the fatal state,
- an idle read is on its way, from its AR handshake until the first RD is on
  the PHY. A read is idle here when the front ends and the scheduler hold no
  other read or write at its handshake and neither the sequencer nor the
  retry engine is busy.

Urgent refreshes never wait, so the limit holds whatever the hold does.

The manager uses ``hold`` for its candidates, but its request valids do not
depend on it. The issue stage applies the hold instead (``ref_wait_i``), to
the two non-urgent requests at the end of the grant order, so the late AR
handshake term meets only those two grants and never the grants of the
sources ahead of them.

The Retry engine document (Alert recovery) explains the retry case.

The read case is what the idle-latency figure needs. The handshake cycle
itself counts, because a refresh granted in that cycle is on the PHY before
the read reaches the scheduler, so it is the one combinational term of the
hold (``ar_valid_i`` through the front end's ``ar_ready_o``). While the read
is on its way ``ilo_channel`` also masks ``ref_block`` to the scheduler, so
the read may open a bank that owes a non-urgent refresh, and that refresh
follows once the bank closes again. The hold ends as soon as the sequencer
or the retry engine becomes busy, because the read is then no longer idle.
Otherwise a read accepted while the sequencer waits for a training request
would keep non-urgent refreshes back, and the request, which waits for no
refresh to be owed, could not rise.

Take the test timing set and a read to a bank whose REFPB is requested in
the cycle of the AR handshake. Without the hold the REFPB is on the PHY in
the next cycle, and the read waits ``t_rfc_pb`` for it (88 cycles to the
first R beat against 26). With the hold the read opens the bank, and once
nothing waits for the bank the manager precharges it and sends the REFPB.

While a locked register write waits for the channel to drain (``ref_hold``
from the register block), every refresh that can wait is held. That is
every non-urgent refresh, and also an urgent one whose bank owes no more
than ``REF_POSTPONE`` and whose next tick is at least ``NUM_BANKS / 4``
ticks away (in all-bank mode, the interval timer at ``t_refi / 4`` or
more). Such a bank loses its ``ref_claim`` while held. A bank at the limit
must be refreshed before its next tick, because the stack's own count of the
bank may already be one ahead. The quarter rotation is the time left to
precharge and refresh it once the hold lets it go. Take the large build with
``t_refi`` 960, a tick every 15 cycles and ``REF_POSTPONE`` 1. Every bank is
urgent from its tick on, but its next tick is 960 cycles away, so the hold
keeps it back for up to 720 cycles and the command window can drain. Without
that the refreshes would enter the window every 15 cycles, each stays
``max(ALERT_LAT, WPE_LAT) + 2`` cycles, and the window would never be empty.
``ilo_channel`` gives the scheduler no ``ref_block`` in the hold either.
Otherwise a read to a bank that owes a refresh could neither activate nor
see its refresh, and the channel would never drain.

The candidates are registered, arbitrated round robin, and the request
leaves a second register, one for slot 0 and one for slot 3. Neither
register shows a granted command yet, so the grant is registered and masks
the request and the arbiter input of its kind in the next cycle. Two cycles
pass before the next request of that kind. A bank whose refresh or
precharge is in the slot registers is also left out of that cycle's
candidates, because the owed count pays the refresh only at the end of the
cycle. Otherwise a bank that owed one refresh could be requested again three
cycles after its grant. The grant is not used to clear
the registers in its own cycle, because it arrives late. The issue stage checks
every request again when it arrives. ``ref_enable`` low stops the ticks and
every request. ``hold`` stops non-urgent candidates and requests, and
``ref_hold`` the held requests described above, both already registered
ones included. ``recovery_block`` stops every request (no
refresh may issue from an alert until tRP after the recovery precharge-all).
``recovery_block`` rises in the cycle after the alert. In the alert cycle
itself the issue stage drops a granted refresh or refresh precharge at the
slot register and does not return its grant, so the request stays.
``owed_back`` returns a refresh that the stack dropped, which then counts as
owed again. ``ref_owed`` tells the sequencer that some refresh is owed.

Command window
--------------

``ilo_retry`` keeps the command window and runs alert recovery, write-parity
resends and the fatal state. It has its own unit document (Retry engine).
The issue stage gives its commands the highest priority, and ``ref_cancel``
and ``refab_cancel`` clear the refresh timers of dropped refreshes in
``ilo_bank_state`` and ``ilo_timing`` (design review finding 10).

Connections
-----------

============================= ==================== =============================
Signal                        From                 To
============================= ==================== =============================
``slots``                     ``ilo_cmd_issue``    every module here, scheduler,
                                                   ``phy_cmd_o``
``col_issue``                 ``ilo_cmd_issue``    data paths, command window
``bank_*_ok``                 ``ilo_bank_state``   ``ilo_timing`` (same-bank
                                                   part)
``bank_*_legal``,             ``ilo_bank_state``   ``ilo_cmd_issue``,
``bank_settled``                                   ``ilo_refresh``,
                                                   ``ilo_retry``
``bank_open``                 ``ilo_bank_state``   scheduler, ``ilo_retry``
``*_ok``, ``slot_hold``       ``ilo_timing``       scheduler
``*_legal``                   ``ilo_timing``       ``ilo_cmd_issue``,
                                                   ``ilo_refresh``,
                                                   ``ilo_retry``
``ref_block``, ``ref_claim``  ``ilo_refresh``      scheduler, ``ilo_cmd_issue``
                                                   (``ref_claim``)
``win_room``                  ``ilo_retry``        ``ilo_cmd_issue``
``block``                     ``ilo_cmd_issue``    scheduler (stage two)
``busy``                      ``ilo_retry``        ``hold`` of the pickers
``ref_wait``                  ``ilo_retry``        ``hold`` of ``ilo_refresh``
                                                   and ``ref_wait_i`` of
                                                   ``ilo_cmd_issue``
============================= ==================== =============================

Assertions
----------

The modules assert, on the slot registers: the slot class of every command,
its parity, a stack ID inside the build, no two commands that clash in one
cycle, and that every command was legal by the issue-stage check when it was
granted. ``ilo_bank_state`` asserts the bank state rules (ACT to a closed
bank, RD and WR to an open one, REFPB, REFAB and non-clearing MRW to closed
banks) and that every same-bank timer had run out. ``ilo_timing`` asserts the
same for the channel rules. Both assert the equality of the three checks
described under Timers. ``ilo_refresh`` asserts that no count passes
``REF_POSTPONE + 1``, that every refresh request has a refresh owed, that its
REFPB and REFAB requests keep ``t_rfc_pb`` and ``t_rfc_ab`` after its own
grants, that it precharges a bank again only after an activate, that
nothing but an urgent request that cannot wait leaves it during ``ref_hold``,
and that nothing but an urgent request is granted during ``hold``, which
``ilo_cmd_issue`` asserts as well. ``ilo_channel`` asserts that no non-urgent refresh is granted
while an idle read is on its way. ``ilo_retry`` asserts that a confirmation
is never early and never follows an unhandled error.

Unit testbench
--------------

``dv/unit/issue`` connects the five modules as the channel does and drives
them with a small scheduler model, which follows the two-stage convention
(stage one registers eligibility from its own view of the bank state and the
``ok`` vectors, stage two picks at random among the eligible banks masked by
``ok_now``, which the model decodes from ``slot_hold`` and the same-bank
part of ``ilo_bank_state``), with random read and write phases. A sequencer
model runs the init sequence. ``issue_rule_checker`` keeps its own record of every command
by cycle and checks each slot against every stack rule, the refresh debt of
every bank as the stack counts it, slot classes and parity. The testbench
also checks that every write is confirmed exactly once, in order, after both
horizons, and never after an unhandled error, that ``idle_expired`` follows
the idle-close rule, that an urgent refresh ends within the spacings that can
hold it, and that the refresh manager's own count stays within
``REF_POSTPONE``.

A second issue stage in the same testbench takes random requests from every
source, with random legality, window room, refresh claims, alerts and
recoveries, and a model of the grant rules of this document, registered
blocks included, predicts every grant and every slot, parity included. Its
random picks, like the picks of the scheduler model, keep out of the blocks,
out of the banks claimed in the cycle before and out of each other's banks.

============ ====================================================================
Test         Stimulus
============ ====================================================================
``random``   per-bank refresh, test timing set, random traffic
``allbank``  all-bank refresh
``timing``   short random spacings (most of 0 to 16 cycles), latencies and tREFI
``hot``      no precharge from the pickers, so most refreshes are urgent
``reset``    controller reset in mid-traffic, the checker keeps its record
``alert``    alerts and write-parity errors, see the Retry engine document
============ ====================================================================

``make -C dv/unit/issue test`` builds both builds and runs every run of
both this table and the recovery runs of the Retry engine document.

Known limits
------------

- With ``REF_POSTPONE`` at 0 in per-bank mode the stack's limit can be
  passed by one refresh. The rotation's phase against the stack's count uses
  the whole interval of slack that the stack allows, so nothing is left for
  the time an urgent refresh takes, nor for the first round after a reset.
  The unit testbench found it on the small build. All-bank mode and every
  other limit pass. The register block therefore stores a 0 as 1.
- The MRW check waits for tRP and tRFCpb on every bank, which the stack does
  not require.
