Recovery protocol models
========================

The alert recovery of a pseudo-channel is checked with two Murphi models
before the retry engine is written. The message model
(``model/recovery_msg.m``) treats the controller and the stack as two
processes that exchange commands and returns, and checks the ordering and
replay rules. The cycle model (``model/recovery_pipe.m``) runs the retry
pipeline clock by clock, with the window ages, the read tag line, the enqueue
hazard register and the bank timers, and checks what the pipeline does to
those rules. Both are explicit-state models for rumur and are run by
``make model``, outside CI.

Both models keep data abstract. Every write carries a version number, the
stack stores a word per line (version, poison flag, and a damaged flag for
data stored with a write-parity error), and a read is checked against the
version of the last write enqueued to its line before it. ECC is a choice:
a damaged word or a word read with bad link parity is either corrected or
reported uncorrectable. A poison word always decodes as uncorrectable.
Miscorrection of three or more symbol errors is a limit of the code and is
not modelled.

Message model
-------------

The controller holds the read and write entries with their chain links, the
commands in flight, the owed list and its own view of the banks. The stack
executes commands in issue order, drops the failing command and everything
after it until a good clearing write, checks the bank-state rules, and
returns one status per command in order (an alert or nothing) plus a data
beat for each read. A write-parity error travels with the write's status.
Alerts, link faults (bad parity or a missing beat) and write-parity errors
are injected on any command. Once an entry has had a link or write-parity
fault, further faults on it cost nothing from the budget, which is how the
four link failures of a merge read are reached. A status the controller does
not expect is an explicit ``error`` in the model, for example a second alert
while the stack is dropping commands, or a status that confirms a command the
stack never executed.

The retry engine walks through ``M_CLEAR`` (clearing write), ``M_PREA``
(precharge-all) and ``M_REPLAY`` (owed entries oldest first, each behind an
activate when its bank is closed), then back to normal issue. The pickers are
frozen outside normal issue. An alert in any of these steps sends the engine
back to ``M_CLEAR``. The consecutive-alert limit is a register, so the model
starts once with limit 2 and once with limit 3.

Cycle model
-----------

One rule firing is one clock cycle. In each cycle the model takes the returns
due (alert, write-parity error, read beat and the matching tag from the tag
line), puts one command on the PHY, updates the window and queues, and
accepts at most one request. The retry engine has the issue slot first, then
refresh, then the scheduler. The scheduler may pick any legal command for an
eligible entry. The window keeps each read, write and refresh with its age in
cycles (the stamp), and the alert marks every entry whose age is at most the
alert latency. Enqueue takes two cycles: the first allocates the entry and
compares the line with the queues as they stood at the clock edge, the second
makes the entry pending. Bank timers are conservative and count dropped
commands too.

Sizes
-----

================================ ================== ==================
Figure                           message model      cycle model
================================ ================== ==================
banks, lines (one row per bank)  2, 2               2, 2
read, write entries              2, 1               1, 1
reads, writes per run            2, 1               2, 1
commands in flight, window       3, 3               window 4
link retries, write resends      3, 3               3, 3
consecutive-alert limit          2 and 3            2
refresh postponement limit       2                  2
refresh intervals per run        1 (bank 0)         2 (bank 0)
faults per run                   2                  2
RL, alert and wpe latency        ordered only       2, 2, 2 cycles
window horizon                   status returned    3 cycles
t_rcd (also t_ras), t_rp, t_refi none               3, 1, 8 cycles
================================ ================== ==================

A finished run (queues empty, nothing in flight, budgets spent or the channel
fatal) starts over from reset, so the checker reports a state as a deadlock
only when the channel is stuck.

Properties
----------

=========================================== ==================================
Property                                    Checked as
=========================================== ==================================
every accepted read gets exactly one        R channel in enqueue order, count
response                                    check at every idle state and at
                                            the end of a run
nothing lost                                a write or refresh that leaves the
                                            window as done must have been
                                            executed by the stack
nothing duplicated                          a command marked owed must not have
                                            been executed
same-line order                             two active entries of one line are
                                            never both free of a chain link
read data                                   a read returns the version of the
                                            last write before it, or poison
write data                                  at confirmation the stack holds
                                            the entry's word
bank state after recovery                   with nothing in flight and the
                                            stack out of its error state, the
                                            controller's open banks equal the
                                            stack's
refresh                                     stack refresh debt never above the
                                            limit (message model, exact
                                            accounting) or limit plus one
                                            (cycle model, as in the stack
                                            model)
stack rules                                 no ACT to an open bank, no RD, WR
                                            to a closed bank, no REFPB to an
                                            open bank
no deadlock                                 rumur's deadlock check
=========================================== ==================================

Liveness was tried first as a rumur ``liveness`` property (all queues drain
from every state). Its proof pass takes far longer than the search itself at
these sizes, so it was dropped. Every source of repetition in the models is
bounded (faults, refresh intervals, requests and retry counts), and an urgent
refresh stops activates to its bank, so every run either finishes or stops
in a state that the deadlock check reports.

Results
-------

Both models were last run with rumur 2025.02.02 (Debian package ``rumur``)
after the back-to-back replay and the deeper bank look-ahead were added to
the retry engine. The verifiers were built by ``make model`` (``--threads
2``, C compiled with ``-O2 -mcx16``). The models themselves are unchanged
since their first run and give the same state counts:

=============== ============ ============ ============= ==========
Model           States       Rules fired  CPU time      Wall time
=============== ============ ============ ============= ==========
recovery_msg    6,750,674    23,792,765   392 s         843 s
recovery_pipe   651,621      2,038,116    341 s         959 s
=============== ============ ============ ============= ==========

Both report no error. The machine was shared with other builds, so the wall
times are more than twice the CPU times, and ``make model`` itself stopped
``recovery_msg`` at its 300 s time-out after 3.2 million states. The figures
above are from the same verifiers run to the end without the time-out. On
an unloaded machine the earlier run took 192 s and 157 s.

The cycle model replays one owed entry at a time behind its own activate.
It does not model the back-to-back replay, the activate for the second owed
command or the deeper look-ahead of the retry engine (retry engine
document, Alert recovery). These change only which bank is opened in which
cycle. The issue-stage unit testbench checks them against the stack rules
and the replay order.

Decisions
---------

The plan leaves these points open. The models use the rules below, and the
specification takes them over.

1. The failing command and every command issued after it up to and
   including the cycle in which the alert arrives are marked owed. In the
   window this is every entry whose age is at most ``alert_lat``.
2. Clearing writes, precharge-alls and activates are not window entries. An
   alert on one of them still marks every later entry owed and restarts the
   recovery.
3. A replayed read or write keeps its place in the window, so the owed
   entries stay in their original issue order across any number of restarts.
4. A refresh dropped by an alert leaves the window at the alert. Its bank's
   postponement count goes back up by one and its refresh timer is cleared.
5. No refresh and no refresh precharge issues from the alert until the
   precharge-all has issued, and the refresh then waits ``t_rp`` like any
   other command to the bank. Urgent refresh keeps its priority over the
   scheduler during the replay.
6. When a merge read ends uncorrectable, the write is not cancelled. It
   writes the poison word and goes through confirmation and write-parity
   resends like any other write.
7. The stack raises an alert for a clearing write with bad parity even in
   its error state, and stays in the error state. Without this the
   controller cannot know that its clearing write was lost.
8. A read whose beat came back (good or bad parity) leaves the window at
   once, because an executed command cannot be covered by a later alert. A
   read with no beat holds its tag until its window entry reaches the
   horizon. If an alert marked it owed by then, it is replayed and its link
   retry count is unchanged. Otherwise the missing beat counts as a link
   failure, and a missing beat on the fourth attempt returns SLVERR.
9. A read stays in the window until its tag has come back or its alert
   horizon has passed, whichever is later. With the test timing set
   (``rl`` 8, ``alert_lat`` 6) the tag decides.
10. Link retries and write-parity resends are counted separately per entry.
11. The consecutive-alert count is cleared once the engine is back in normal
    issue and one alert horizon has passed with no alert.
12. The enqueue entry is allocated in the compare cycle, so a request in the
    next cycle compares against it. An entry that retires in the compare
    cycle clears the link being registered.
13. While a bank's refresh is urgent, the scheduler does not activate that
    bank.
14. On a fatal error the owed list is dropped, every outstanding read is
    answered with SLVERR and every write entry is abandoned.

Decision 7 is the stack rule of the interface specification (section
Errors at the stack).

What the models leave out
-------------------------

The message model has no time. It checks orderings, not timers, and takes
each read beat just before the status of its command, which only delays an
early retirement. It leaves out the four slots of a cycle, row misses and
the idle-close precharge, FR-FCFS priorities, several AXI IDs, scrubbing,
mode-register writes from software, all-bank refresh, the repeated clearing
writes and refreshes of the fatal state, alerts on activates, and reset.
Merge reads are issued by the write entry itself rather than through a free
read entry.

The cycle model puts one command per cycle on the PHY instead of four slots,
and has no partial writes, no scheduler stage-one staleness and no channel
timers (tCCD, tRRD, tFAW, turnarounds). With one entry of each kind the
youngest older entry of a line is always the only other one. tRAS is folded
into tRCD, and the PHY read delay is zero.

Counterexamples and their tests
-------------------------------

Each case below was found by the checker on the plan as first written,
reproduced by setting the named constant to ``false``, and passes with the
rule above. Each one is a directed top-level test.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test and constant
     - Stimulus
     - Expected outcome
   * - ``alert_ref_before_clear``, ``REFRESH_HOLD_FIX`` (message model)
     - Let bank B's refresh become urgent and give its REFPB bad parity.
       The refresh is owed again and still urgent, and as planned it issued
       before the clearing write. The stack dropped it, no alert came, and
       the window counted it done.
     - No REFPB between the alert and ``t_rp`` after the recovery PREA. The
       refresh of B issues after that, and the stack model's debt for B
       never exceeds ``REF_POSTPONE + 1``.
   * - ``alert_ref_open_bank``, ``REFRESH_HOLD_FIX`` (cycle model)
     - Open bank B with a read and let B's refresh become urgent. Give the
       read bad parity, so that the refresh's PRE to B and an ACT to another
       bank right behind it are dropped. The PREA waits out the ACT's tRAS,
       which the controller counted, and as planned the urgent REFPB to B
       issued in that gap, to a bank the stack still had open. With refresh held only
       until the clearing write, the message model finds the same with bad
       parity on the PRE itself.
     - No stack rule violation. B's REFPB follows the PREA by ``t_rp``, and
       the read retires with its data.
   * - ``merge_link_fail``, ``POISON_WRITE_FIX`` (message model)
     - Partial write W to line L (B is OKAY), then a read R of L. W's merge
       read fails link parity four times and ECC reports uncorrectable. As
       planned W was cancelled, the stack kept the old line and R returned
       it with OKAY.
     - W writes the poison word and is confirmed. R returns SLVERR, and
       reads of L return SLVERR until a full-line write.
   * - ``alert_clear_parity``, ``CLEAR_WRITE_ALERTS`` (both models)
     - Give a REFPB (or a WR) bad parity, then give the clearing write bad
       parity too. With the stack rule as written, no second alert came.
       The PREA and every later command were dropped silently, and the
       refresh behind the PREA was counted done.
     - A second alert names the clearing write. Recovery restarts, every
       dropped command is executed exactly once, and the written line reads
       back.
   * - ``hazard_retire_same_cycle``, ``HAZARD_BYPASS`` (cycle model)
     - Read R1 of line L returns its data in the cycle in which a write W
       to L is compared at enqueue. W linked to R1's entry, which was freed.
       A read R2 of L then took that entry and linked to W, so W and R2
       waited on each other.
     - All three complete. R2 returns W's data.
