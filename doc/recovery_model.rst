Recovery protocol models
========================

The alert recovery of a pseudo-channel is checked with two Murphi models.
The message model (``model/recovery_msg.m``) treats the controller and the
stack as two processes that exchange commands and returns, and checks the
ordering and replay rules. The cycle model (``model/recovery_pipe.m``) runs
the retry pipeline clock by clock, with the window ages, the read tag line,
the enqueue hazard register, the bank timers, and the replay picks and bank
look-ahead of the retry engine as built. Both are explicit-state models for
rumur and are run by ``make model``, outside CI.

Both models keep data abstract. Every write carries a version number, the
stack stores a word per line (version, poison flag, and a damaged flag for
data stored with a write-parity error), and a read is checked against the
version of the last write enqueued to its line before it. In the message
model ECC is a choice, so a damaged word or a word read with bad link parity
is either corrected or reported uncorrectable. In the cycle model ECC always
corrects, because an uncorrectable result only turns a read into poison,
which every check accepts, and it changes no timing. A poison word always
decodes as uncorrectable. Miscorrection of three or more symbol errors is a
limit of the code and is not modelled.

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
fault, further faults on it cost nothing from the budget, which is how a
merge read runs out of link retries. A status the controller does not
expect is an explicit ``error`` in the model, for example a second alert
while the stack is dropping commands, or a status that confirms a command the
stack never executed.

The retry engine walks through ``M_CLEAR`` (clearing write), ``M_PREA``
(precharge-all) and ``M_REPLAY`` (owed entries oldest first, each behind an
activate when its bank is closed), then back to normal issue. The pickers are
frozen outside normal issue. An alert in any of these steps sends the engine
back to ``M_CLEAR``.

The consecutive-alert limit is a register. With two faults a run has at most
two alerts, and the two limits of interest behave alike until the second
consecutive alert, so the model chooses the limit there. With 2 the channel
goes fatal, with 3 the recovery restarts.

Cycle model
-----------

One rule firing is one clock cycle. In each cycle the model takes the returns
due (alert, write-parity error, read beat and the matching tag from the tag
line), puts at most one command on the PHY, and updates the window and
queues. The stack executes a command in the cycle in which it is granted,
because the slot register of the issue stage only delays every command
alike. An AXI request and a refresh tick are rules of their own between two
cycles, with at most one request per cycle. The request is compared with the
queues at the clock edge and becomes pending one cycle later. The window
keeps each read, write and refresh with its age in cycles (the stamp), and
the alert marks every entry whose age is at most the alert latency. Bank
timers are conservative and count dropped commands too.

The issue stage gives the slot to the retry engine first, then to refresh,
then to the scheduler. While the engine requests anything, even a command
that is not legal yet, the pickers are held and only refresh can go. Nothing
is granted in the cycle in which the alert is taken, and refresh is also held
in the cycle before it, as ``recovery_block`` does from the pin.

The retry engine is modelled as built (retry engine document, Alert
recovery):

- The current pick is registered. It is the oldest owed column command of the
  window at the previous clock edge or, when a replay was granted at that
  edge, the second pick, which is the oldest owed command other than the
  current one. A replay can therefore follow the previous one in the next
  cycle.
- The engine sees the bank state one cycle later than the issue stage does,
  because the bank state machines update from the commands on the PHY, while
  the legality of a grant already counts the command granted in the cycle
  before. The engine may therefore ask for an activate or a column command
  that the issue stage refuses, and it then waits with the pickers held.
- While the current column command waits for its timing in an open bank, the
  engine opens the bank of the second pick if that bank is closed, differs
  from the current one and its activate is legal. This is armed only after a
  cycle without a grant in which the current pick was still the oldest owed
  command.
- Failing that, and only in ``REPLAY``, the engine opens the bank held by the
  three-stage look-ahead. Stage one takes the oldest owed column command that
  is not the current or second pick, not in a later stage and not yet looked
  at in this recovery. Stage two drops it if an older owed column command
  uses the same bank. Stage three holds it until the engine waits and the
  activate is legal, or drops it once its bank is open or it is no longer
  owed. Each stage reads the state at the clock edge. The pipeline is emptied
  on an alert, on a write-parity mark, in the cycle after one and outside
  ``REPLAY``, and the looked-at marks are cleared outside ``REPLAY``.
- A write-parity error marks its write owed again. The engine resends it at
  top priority in normal issue, behind an activate where needed, and requests
  nothing in the cycle after the mark.

Sizes
-----

================================ ================== ==================
Figure                           message model      cycle model
================================ ================== ==================
banks, lines (one row per bank)  2, 2               2, 3
read, write entries              2, 1               2, 1
reads, writes per run            2, 1               2, 1
commands in flight, window       3, 3               window 4
link retries, write resends      1, 1               1, 1
consecutive-alert limit          2 or 3             2 or 3
refresh postponement limit       2                  2
refresh intervals per run        1 (bank 0)         1 (bank 0)
faults per run                   2                  2
RL, alert and wpe latency        ordered only       2, 3, 2 cycles
window horizon                   status returned    3 cycles
t_rcd (also t_ras), t_rp         none               3, 1 cycles
================================ ================== ==================

In the cycle model lines 0 and 2 share bank 0, and line 2 is used only in a
run that has already used line 0, because the two lines are alike.

A finished run (queues empty, nothing in flight, budgets spent or the channel
fatal) starts over from reset, so the checker reports a state as a deadlock
only when the channel is stuck.

The models were cut down to finish within five minutes on a shared machine.
Run to the end with three link retries, three write resends and one start
state per alert limit, the message model took 392 s of CPU time for
6,750,674 states. A retry or resend count is only compared with its limit,
so a limit of 1 still reaches both outcomes (another try, or ECC deciding and
the write counted as stored), and what is lost is only the runs in which one
entry fails again and again. Choosing the alert limit at the second alert
loses nothing. The cycle model needed a third line, a second read entry and a
longer alert latency for the look-ahead, and to pay for them it has one
refresh interval per run, at any time instead of every eight cycles. A
refresh can still become urgent during a recovery or be dropped by an alert,
but the stack's refresh debt never reaches the postponement limit there, so
only the message model checks the limit.

These are the smallest sizes at which requests still collide. Two lines and a
write let a read and a write meet on one line and form a hazard chain, and a
second read lets the R channel order two results. Two faults let an alert
meet a recovery that is already under way (a restart, or a failing clearing
write), or meet a write-parity resend. In the cycle model an alert three
cycles after the failing command finds up to three column commands dropped
(nothing is sent in the cycle in which it is taken), which is the fewest that
gives the look-ahead pipeline a command past the current and second picks.
Three lines on two banks let two owed commands share a bank, so that stage
two has an older command to skip and the far activate can go to the other
bank. Every cover point below is hit in every run, which shows that each of
these meetings is reached.

Properties
----------

=========================================== ==================================
Property                                    Checked as
=========================================== ==================================
every accepted read gets exactly one        R channel in enqueue order
response                                    (message model), count check at
                                            every idle state and at the end of
                                            a run
nothing lost                                a write or refresh that leaves the
                                            window as done must have been
                                            executed by the stack
nothing duplicated                          a command marked owed by an alert
                                            must not have been executed
replay order                                message model: owed list in window
                                            order. Cycle model: a replay is
                                            owed and is the oldest owed
                                            command of the window, and no
                                            older write is marked owed again
                                            by write parity in the cycle of
                                            its grant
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
                                            accounting). The cycle model keeps
                                            the stack model's bound of limit
                                            plus one, which one interval per
                                            run cannot reach
stack rules                                 no ACT to an open bank, no RD, WR
                                            to a closed bank, no REFPB to an
                                            open bank
no deadlock                                 rumur's deadlock check
=========================================== ==================================

Each model also has cover points, and rumur reports one that is never hit as
an error, so ``make model`` fails if a change to a model makes one of these
cases unreachable.

============== ==============================================================
Model          Cover points
============== ==============================================================
recovery_msg   merge read ends uncorrectable, refresh dropped by an alert,
               replay with a younger command owed, recovery restarted,
               write-parity resends spent, fatal
recovery_pipe  three owed column commands, replays back to back, activate
               for the second pick, activate from the look-ahead pipeline,
               look-ahead skips a command behind an older one to its bank,
               write-parity resend in normal issue, recovery restarted in
               replay, urgent refresh during the replay, refresh dropped by
               an alert, fatal
============== ==============================================================

Liveness was tried first as a rumur ``liveness`` property (all queues drain
from every state). Its proof pass takes far longer than the search itself at
these sizes, so it was dropped. Every source of repetition in the models is
bounded (faults, refresh intervals, requests and retry counts), and an urgent
refresh stops activates to its bank, so every run either finishes or stops
in a state that the deadlock check reports.

Results
-------

Both models were last run by ``make model`` with rumur 2025.02.02 (Debian
package ``rumur``), on two threads each, with the C compiled with ``-O2
-mcx16`` and a limit of 300 s per model. The 8-core machine was shared with
other builds at a load average of about 15 to 20.

========================= ============================ ========= =========== =========
Model                     Result                       States    Rules fired Wall time
========================= ============================ ========= =========== =========
recovery_msg              no error, every cover hit    1,701,627 5,943,667   89 s
recovery_pipe             no error, every cover hit    578,971   1,238,256   54 s
========================= ============================ ========= =========== =========

The whole ``make model`` run passed in about 2.5 minutes, builds included.
Before the retry engine held its request in the cycle of a write-parity mark
(``WPE_HOLD_FIX`` false, the case below), the cycle model failed after
136,156 states in 10 s. The count at an error changes from run to run,
because it depends on the order in which the two threads search. With two
refresh intervals per run, as before the cut, the cycle model searched
1,491,318 states (3,647,421 rules fired) in 133 s, hit every cover point and
found no error. That size stays out of ``make model``, because an earlier
run of it took 178 s at a higher load. Before the cut the message model took
392 s of CPU time (6,750,674 states), and the cycle model without the replay
picks and look-ahead took 341 s (651,621 states).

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
so an urgent refresh never shares a cycle with a command of the engine. It has
one row per bank, so the engine never precharges a bank that is open on
another row, and no mode-register writes from software, so the engine never
replays one or sends the precharge-all in front of it. It has no partial
writes, no scheduler stage-one staleness, no alerts on activates and no
channel timers (tCCD, tRRD, tFAW, turnarounds), so an activate is legal
whenever its own bank allows it. The window retires any entry past its
horizon instead of only the head, which changes when a row is freed but not
which rows are owed. tRAS is folded into tRCD, and the PHY read delay is
zero.

Counterexamples and their tests
-------------------------------

Each case below was found by the checker on the plan as first written and
passes with the rule above. Each one is a directed top-level test. Setting
the named constant to ``false`` in the models as they are now reproduces
every case but ``alert_ref_open_bank`` (see the table after this one).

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
       refresh behind the PREA was counted done (in the cycle model, a
       replayed write was confirmed but never stored).
     - A second alert names the clearing write. Recovery restarts, every
       dropped command is executed exactly once, and the written line reads
       back.
   * - ``hazard_retire_same_cycle``, ``HAZARD_BYPASS`` (cycle model)
     - Read R1 of line L returns its data in the cycle in which a write W
       to L is compared at enqueue. W linked to R1's entry, which was freed.
       A read R2 of L then took that entry and linked to W, so W and R2
       waited on each other.
     - All three complete. R2 returns W's data.

The constants were last set to ``false`` one at a time on the present models.

================ ====================== ======================================= ========
Model            Constant               First error found                       States
================ ====================== ======================================= ========
recovery_msg     ``REFRESH_HOLD_FIX``   refresh counted done but never run      2,287
recovery_msg     ``POISON_WRITE_FIX``   read returned neither the last write    76,395
                                        nor poison
recovery_msg     ``CLEAR_WRITE_ALERTS`` refresh counted done but never run      3,824
recovery_pipe    ``REFRESH_HOLD_FIX``   none, the whole space is searched       603,471
recovery_pipe    ``HAZARD_BYPASS``      deadlock                                27,766
recovery_pipe    ``CLEAR_WRITE_ALERTS`` write confirmed but never stored        53,419
recovery_pipe    ``WPE_HOLD_FIX``       replay granted ahead of an older write  136,156
                                        owed again
================ ====================== ======================================= ========

The cycle model no longer reaches ``alert_ref_open_bank``. With an alert
latency of 3 the activate that was dropped last is past tRAS by the time the
clearing write has gone out, so the precharge-all leaves no gap for the
refresh. The message model still finds the same fault, and the top-level test
stays.

Write-parity mark during a replay
---------------------------------

The cycle model found one case in the retry engine after it gained the
back-to-back replay. The engine now holds its request in the cycle in which a
write-parity error is marked as well as in the cycle after it, and
``WPE_HOLD_FIX`` set to ``false`` gives back the engine as it was.

The trace is short. A write W fails command parity, and a read R to another
bank two cycles later is dropped with it. The recovery replays W first and
opens R's bank while W waits for its own. The replayed W fails write
parity. R's read becomes legal in exactly the cycle in which W's write-parity
error is marked, so R is granted then, because it was the oldest owed command
when the engine registered its pick. R reaches the PHY ahead of W's resend
although W is older in the window. That breaks the rule of the interface
specification (Error recovery, Alert recovery) that owed column commands are
on the PHY in window order. No data is wrong, because a chain link holds a
command until the one ahead of it on its line has completed, so W and R are
always on different lines. The assertion ``replay_oldest_first`` of ``ilo_retry`` does
not see the case, because it compares a grant with the owed marks of the same
cycle, which do not hold W yet, and the issue-stage testbench counts only
dropped commands as owed.

The top-level test for it, ``alert_wpe_replay``, sends a write W and a read
R to two lines in different bank groups, so that R's column command follows
W's within the alert latency, and fails W's column command on command
parity. It fails W's replay on write parity and repeats the run for every
``WPE_LAT`` from 3 to ``t_rcd + 2`` with ``WL`` at 2, so that in one of the
runs the error is marked in the cycle in which R's replay becomes legal. In
every run a replay of R that the engine granted after the mark must reach the
stack after W's resend. Before the engine held its request in the cycle of
the error, the test failed as the model did. With ``WPE_LAT`` 3 the earliest
legal cycle of R's RD on the PHY is two cycles after the write-parity error,
so the engine granted R in the cycle in which it marked W, and R reached the
PHY six cycles ahead of W's resend.
