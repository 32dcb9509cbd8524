PHY sequencer
=============

``ilo_phy_seq`` is one block for the whole controller. It has a global state
machine for the operation in hand and, for each PC, a step register that
names the next command it wants on that PC. A step's command is offered to
the PC's issue stage (``seq_valid``, ``seq_cmd``) and held until it is granted.
The PCs step independently, and the global state moves on when every PC has
reached ``STEP_DONE``. What the sequencer does at the ports and registers is
specified in the register map, section PHY sequencer. This document explains
how.

Operations
----------

=================== ======================================================
Global state        What happens
=================== ======================================================
``SEQ_RESET``       one cycle after reset
``SEQ_PHY_INIT``    ``phy_init_start_o`` high until ``phy_init_done_i``
``SEQ_SETTLE``      count down ``INIT_SETTLE``
``SEQ_INIT``        steps: clearing write, PREA, REFAB catch-up, MR table,
                    then the alignment steps ACT, RD, wait for data, PREA
``SEQ_READY``       idle, takes ``CMD.MRW`` first, then ``CMD.RETRAIN``
``SEQ_MRW``         steps: PREA, MRW on the PCs of the mask
``SEQ_TRAIN_CLOSE`` steps: PREA on every PC
``SEQ_TRAIN_WAIT``  wait for acknowledge low, no refresh owed, no read due
``SEQ_TRAIN_HOLD``  issue stages held, conditions checked again
``SEQ_TRAIN_REQ``   ``phy_train_req_o`` high, budget counting
``SEQ_ALIGN``       steps: ACT, RD, wait for data, PREA (``STEP_CLOSE``)
``SEQ_HALT``        initialization abandoned, stays until reset
=================== ======================================================

``busy_o`` is high in every state but ``SEQ_READY``. It goes to each channel
as ``seq_busy``, which stops the schedulers' picks, so AXI requests queue up
while the sequencer works.

Holds
-----

The sequencer drives three holds into each channel:

============== ================================= ==================================
Signal         High in                           Effect in the channel
============== ================================= ==================================
``seq_busy``   every state but ``SEQ_READY``     scheduler picks stop
``ref_hold``   busy, except the three training   non-urgent refresh requests stop
               handshake states
``issue_hold`` ``SEQ_TRAIN_HOLD`` and            the issue stage grants nothing,
               ``SEQ_TRAIN_REQ``                 from any source
============== ================================= ==================================

Refresh is let through while we wait for the request, because the request
may only rise with no refresh owed. In per-bank mode a bank falls due every
24 cycles (large build, test timing set), so the refresh manager keeps paying
and ``ref_owed`` is low most of the time. Everywhere else in an operation the
non-urgent refreshes wait, so that they do not cut into an MRW or close the
alignment bank. Urgent refreshes are never held by the sequencer except by
``issue_hold``.

``issue_hold`` rises one cycle before ``phy_train_req_o``, in
``SEQ_TRAIN_HOLD``. A command granted in the cycle before is then on the PHY
while the request is still low, and from the rise on nothing can be granted.
The hold drops with the request, so the first command after the request is on
the PHY two cycles after the request was last high. The hold also stops the
retry engine. That is safe because nothing is issued, so nothing can raise a
new alert, and a recovery that was running simply resumes after the
handshake.

Per-PC levels
-------------

Two levels per PC tell the channel how far that PC's initialization has come.
Both are registers, low from reset, and stay high until the next reset.

====================== ===================================== ==================================
Output                 Set in                                Used by
====================== ===================================== ==================================
``pc_cleared_o[p]``    the cycle PC ``p``'s initialization   ``ilo_retry`` (``alert_enable``),
                       clearing write is on the PHY          which takes alerts only while set
``pc_refresh_on_o[p]`` the cycle the PREA that ends PC       ``ilo_refresh``, which counts owed
                       ``p``'s initialization is on the PHY  refreshes from here
====================== ===================================== ==================================

An alert that a reset cut off and that arrives before the clearing write is
therefore ignored, and the clearing write covers it. The refresh manager of
a PC starts as soon as that PC has caught up, whatever the other PC or the
mode-register table does. For example, if PC0 is stuck in its mode-register
table (every MRW fails and its retry engine turns fatal), PC1 is refreshed
normally while the sequencer waits and after the initialization is abandoned.
A PC that never finished its catch-up is never refreshed until reset.
``init_done_o`` still waits for every PC and still opens the AXI ports.

Alerts during an operation
--------------------------

The issue stage grants the sequencer nothing from an alert on a PC to the end
of that PC's recovery (see the issue stage document). Commands of ours that
the stack dropped before the alert arrived are lost, though, and the recovery
closes every bank and its replays may open some again. So an alert on a PC
whose step is one of the following sends it to ``STEP_REDO``, a PREA, and
then back to the step in ``resume_q``:

=========================== ============================================
Step at the alert           Resumes at
=========================== ============================================
``STEP_REFAB``              ``STEP_REFAB``, with the whole catch-up again
``STEP_MR_TABLE``           the same mode register
``STEP_MR_SINGLE``          ``STEP_MR_SINGLE``
``STEP_ACT``, ``STEP_RD``,  ``STEP_ACT``
``STEP_REOPEN``
=========================== ============================================

An alert on a PC from ``SEQ_TRAIN_CLOSE`` up to the cycle of the
acknowledge is kept in ``reclose_q``, and the alignment of that PC then
starts in ``STEP_REDO`` as well, so that its ACT finds bank 0 closed. The
closing PREA of the training may have been dropped, and a recovery that the
request held replays during the alignment.

Mode-register writes and reads that the stack dropped are in the command
window and the retry engine replays them, so the table continues at its
current index and a read on the PHY is not sent again. The alignment RD
therefore never goes to a bank that the recovery closed. In the other steps
nothing needs redoing, because the recovery sends its own clearing write
and precharge-all. An alert during the alignment itself also marks the
result bad (``align_bad_q``).

For example, say a REFPB fails command parity while the training request
waits, the PHY acknowledges at once and the alert arrives when the step has
just been set to ``STEP_ACT``. The ACT is not granted in the alert cycle, so
the PC goes to ``STEP_REDO``. Its PREA waits until the retry engine is idle,
after the recovery's clearing write and precharge-all, and the ACT and RD
follow. The alignment is reported as failed (``STATUS.ALIGN_FAIL``).

Reads in flight
---------------

The PHY may change its read delay during training. A read in flight then
returns its data in a cycle where the read data path expects another read's
tag. To avoid this we count, per PC, ``RL + PHY_RD_DELAY + 1`` cycles from
every RD seen on ``phy_cmd_i``, whatever its source, and the request rises
only when every count is zero and no RD is on the PHY. A retraining normally
starts quiesced, so the counts are already zero. They matter for reads that a
recovery replays while the sequencer closes the banks.

Training budget
---------------

For ``REF_POSTPONE`` of 2 or more the request is held for at most
``REF_POSTPONE - 1`` intervals of ``T_REFI``. For ``REF_POSTPONE`` of 1 it is
held for ``T_REFI / 2`` cycles (rounded down), and a value of 0 counts as 1.
Two counters do this without a multiply: ``refi_q`` counts one interval (the
first one loaded with the half interval when the postponement is 1) and
``intervals_q`` the intervals left.

The stack counts its own intervals on its own phase, and at the rise a bank
may already owe it one refresh, because our rotation has not yet reached the
bank since the stack's last boundary. A request of ``n`` intervals plus the
cycles around it (the hold cycle, the refresh pipeline after the fall and the
catch-up of every bank) can take in ``n + 1`` of the stack's boundaries, so a
bank owes at most ``n + 2``. For ``REF_POSTPONE - 1`` intervals that is
``REF_POSTPONE + 1``, which the stack allows. A whole interval for a
postponement of 1 would allow 3 where the stack allows 2, which is why that
case gets half an interval. It then takes in one boundary at most as long as
the catch-up after the fall takes less than half an interval (about 130
cycles for 64 banks, against 780 with the test timing set).

The wait for the rise has its own limit of 16,384 cycles (``rise_wait_q``),
so an acknowledge that never drops ends the retraining with a time-out.

Alignment
---------

After the acknowledge each PC activates bank 0 row 0, reads column 0 and
counts cycles in ``wait_q`` from the cycle the RD is on the PHY. The first
``rd_data_valid`` on that PC gives the count, and the delay is the count
minus ``RL``. The window closes at ``RL + 15``. The alignment read is sent
without a queue tag, so ``ilo_rd_return`` finds no tag for its data and
neither decodes nor reports it (see the data path document). Because no other
read is in flight, the data cannot land on another read's tag either.

Two things can disturb a PC's alignment:

- A precharge of bank 0 (a PRE to bank 0 or a PREA) seen on ``phy_cmd_i``
  while the RD waits. An urgent refresh or a recovery can close the bank, and
  the RD would never become legal. We withdraw the RD for one cycle
  (``STEP_REOPEN``) and activate again.
- An alert on the PC between the end of the handshake and the end of the
  measurement. The read may have been dropped or replayed, so the PC's result
  is marked bad (``align_bad_q``) and the alignment fails.

The delay is written only if every PC has a good result and all agree.

Initialization runs the same steps after the mode-register table, so the
delay that the PHY has after its own start-up (0 to 7) is in ``PHY_RD_DELAY``
before the AXI ports open. There is no handshake at that point, no read is in
flight and refreshes are held, so nothing else can close bank 0 except an
urgent refresh, which the re-activation covers. The end of initialization
writes the delay (``rd_delay_valid_o``) or raises ``align_fail_o``, in the
cycle ``init_done_o`` rises and without ``train_done_o``. A failed alignment
does not stop initialization. ``STATUS.ALIGN_FAIL`` tells software to retrain.
The closing PREA of an alignment has its own step (``STEP_CLOSE``), because
``STEP_PREA`` in ``SEQ_INIT`` leads to the refresh catch-up.

Grant time-out
--------------

Each PC counts the cycles its current command has waited for a grant in
``grant_wait_q`` (14 bits). A command is offered for 16,383 cycles. In the
cycle after that (the counter at all ones) it is withdrawn instead of
offered, every step is set to ``STEP_DONE`` in the next cycle,
``seq_timeout_o`` pulses, and the operation ends as described in the register
map. We withdraw in that cycle rather than offer the command once more, so
that the time-out and the status outputs never wait for the grant, which
arrives late in the cycle from the issue stages. Apart from this, a command
is withdrawn without a grant only by ``STEP_REOPEN`` and by an alert, and the
handshake assertions allow exactly these cases.

Checks
------

The module carries assertions for the command handshake, that nothing is on
any PHY slot while the request is high and in the cycle after, that the
request rises only after two cycles of acknowledge low and with no read due,
that it falls in the cycle after an acknowledge, and that the issue stage
grants nothing under ``issue_hold``. ``ilo_cmd_issue`` asserts that its slot
registers are empty in the cycle after ``issue_hold``.

The unit testbench (``dv/unit/seq``, ``make unit-seq``) drives the sequencer
with an issue-stage model that grants at random and with a stack model that
returns read data ``RL`` plus a programmed delay after each RD. It checks,
on both builds:

- the initialization command sequence, the settle wait and the edge on which
  ``phy_init_start_o`` rises,
- alignment at initialization for every delay from 0 to 7 in random order,
  with a reset before each, and its failure for missing data, a delay of 9
  and an alert while the read waits, each still ending initialization,
  followed by a retraining that finds the delay,
- alignment for every delay from 0 to 7, and failure for a delay of 9, for
  missing data, for PCs that disagree and for an alert in the measurement,
- the re-activation after a precharge of bank 0 between ACT and RD,
- the rise after a replayed read's data and only with no refresh owed,
- the request length on a time-out for three budgets, and the time-out with
  the acknowledge stuck high,
- the grant time-out in a mode-register write, in alignment and in
  initialization,
- reset with the request high, then initialization with the acknowledge
  still high and a retraining after it,
- the request length on a time-out for every ``REF_POSTPONE`` from 0 to 8,
- the two per-PC levels against the clearing write and the closing PREA
  of the initialization on the PHY, with each PC in turn held in its
  clearing write,
- the redo after an alert in the catch-up, between the alignment ACT and RD,
  before a mode-register write, and in the training wait and the training
  request (only on the PC of the alert), and a recovery of 2,000 cycles that
  ends without a time-out.

The top-level tests of retraining (every delay found under traffic, reset in
mid-training and the training time-out) belong to the maintenance group of
the top-level testbench.
