Retry engine
============

The retry engine (``ilo_retry``) sits beside the issue stage of each
pseudo-channel. It keeps the command window, confirms writes, and recovers
from command-parity alerts, write-parity errors and reads whose data the stack
never sent. It drives the command bus through the retry source of the issue
stage, which has the highest priority, so a recovery needs no help from the
scheduler beyond holding its pickers. The rules it follows are those of the
interface specification (section Error recovery) and of the recovery model
document (section Decisions).

The engine is split into four modules and a package:

======================== ==================================================
Module                   Contents
======================== ==================================================
``ilo_retry``            recovery sequence, the two replay picks, the bank
                         look-ahead, the request to the issue stage and
                         the fatal state
``ilo_retry_window``     window rows with their stamps and owed marks,
                         retirement, write confirmation, dropped refreshes
                         and the dropped-read query
``ilo_retry_events``     slot history and the ``cmd_event_o`` registers
``ilo_retry_search``     first owed row from the head, used four times
``ilo_retry_pkg``        the row type and the command tests
======================== ==================================================

Command window
--------------

The window holds one row for every cycle with a command in slot 2 or slot 3,
except the clearing write. A row has two parts, the column part and the
maintenance part, and each part has its own stamp (a 6-bit cycle count),
owed mark and a flag that is set once the part is past its horizon. The
horizon is ``max(alert_lat, wpe_lat) + 2`` cycles, and for a write
``max(alert_lat, wpe_lat, wl) + 2``. The column part also keeps the open row
of its bank, taken from the bank state when the command went out, and the
whole column tag. Rows retire in order once both parts are past their
horizon and neither is owed, and a retiring write is confirmed in the next
cycle.

A write's confirmation frees its buffer entry, and the write data path reads
the entry ``wl - 2`` cycles after every send of the write (first send,
resend or replay). The write horizon keeps the confirmation at least five
cycles after that read, so a newer write cannot refill the entry first. For
example, with ``wl`` 21 and both error latencies at 4, a write sent in
cycle 100 has its data read in cycle 119 and is confirmed no earlier than
cycle 124. With the error horizon alone it would have been confirmed in
cycle 107.

Clearing writes take no row because nothing is ever owed for them. The
stack's error state ends with the clearing write, and an alert on it marks
the later rows by their age, as for any other command.

A part keeps only the command fields that its slot uses (command, bank,
column and parity for slot 2, command, bank, mode register and parity for
slot 3). The issue stage sends every other field as zero, so the command
rebuilt for a replay or a returned refresh is the one that was on the PHY.
The window asserts this for every command that enters it.

The past-horizon flag keeps the stamps honest. The horizon is at most 33
cycles, and the flag is set one cycle after a part reaches it, so the age of
a live part never passes 34 and 6 bits are enough. A row can wait behind an
owed row for much longer than 64 cycles, and without the flag its age would
wrap and a later alert could mark a command that the stack executed long ago.

A replayed command does not take a new row. It updates the stamp and owed
mark of its own row in the cycle after its grant, when it is on the PHY, so
the owed entries stay in their original order across any number of restarts
(design review finding 6). In that cycle the row still holds its marks from
before the grant, so the window reads it through a bypass as not owed, not
past the horizon and of age zero, which is exactly what an update at the
grant would have left. The grant itself reaches only a few flops of the
engine, the registered replay flags (``rep_col_q``, ``rep_mnt_q``,
``rep_ptr_q``), the state and ``took_second_q``, and not the owed marks and
stamps of all 48 rows.

``win_room`` tells the other sources to stop sending column and maintenance
commands once 36 of the 48 rows are in use, which covers the longest
horizon at one command per cycle. The flag is registered, so a grant in
flight can still take a row after it falls. The engine's own commands need
no room, because replays keep their rows and the clearing write, the
precharges and the activates take none.

Alert recovery
--------------

Take a write W on the PHY in cycle 100 with bad parity, with the test timing
set. The stack drops W and everything after it and raises the alert in cycle
106. The engine registers it, so in cycle 107 it marks every part whose
stamp is at least 100 owed (in cycle 100 only slot 2 and later), holds the
pickers and blocks the refresh manager. Commands that reach the PHY while the
stack is still dropping are marked owed as they enter.

============= =============================================================
State         What the engine does
============= =============================================================
``CLEAR``     requests the clearing write (legal after tMRD only)
``PREA``      waits until every dropped refresh is back with the refresh
              manager, then requests a precharge-all (legal once every open
              bank is past tRAS, tRTP and tWR, and tMRD)
``REPLAY``    replays the owed parts oldest first, then returns to ``IDLE``
``IDLE``      normal issue, resends of writes that failed write parity
``HALT``      after a fatal error, waits one refresh tick and goes to
              ``CLEAR``
============= =============================================================

An alert in any state sends the engine back to ``CLEAR``. The two oldest
owed parts are found by priority encoders that start at the head, and are
registered with their commands and rows before the engine acts on them. For
a column part the engine looks at the bank state: with the right row open it
sends the column command with its original tag, with another row open it
sends a precharge, and with the bank closed an activate. For a mode-register
write it sends a precharge-all first if any bank is open. Activates and
precharges of the engine are not window entries. Dropped activates and
precharges are never replayed, since the precharge-all and the bank-state
lookup rebuild whatever the replay needs.

The bank state comes from registers of the bank-state unit but reaches the
engine through a 64-way select, and the request goes on into the grant logic
of the issue stage. So the engine builds its request twice, once as if the
current row were open and once as if it were not, and the row compare only
picks one of the two at the end. The engine also keeps its own copy of the
open banks, registered from ``bank_open_i`` and the slot registers, so the
open test starts at its own flops and not across the unit boundary. An
assertion holds the copy equal to ``bank_open_i`` in every cycle.

Those registers take a command one cycle after it is on the PHY. The engine
therefore applies the precharge-all, precharge and activate in the slot
registers to every bank it looks up (the current pick, the look-ahead and
the far look-ahead). Without that it asked again for the precharge or
activate it had just been granted, and the issue stage refused the request,
so with tRP or tRCD of one cycle every replayed activate and column command
came a cycle late. The index of the looked-up bank is compared with the
slots beside the 64-way select, and only one AND-OR gate is added after the
row compare. The look-ahead needs no open test of its own. The
registered activate legality already holds a bank that was open, or opened
in the slots, in the cycle before as not legal, and no look-ahead is asked
for while an activate is in the slots.

Replays go back to back. When the current part is granted, the second pick
takes its place in the next cycle, so the next replay is requested in the
very next cycle. The second encoder searches the owed vector with the
current part masked out, which needs only registered inputs. Both search
results are registered with their commands and rows (``first_q`` and
``second_q``), and the grant is registered alone (``took_second_q``) and
picks one of the two after the flops. The grant arrives late in the cycle
from the issue stage, so it meets no logic of its own before the flops.
In the cycle of a write-parity error and in the cycle after it the engine
requests nothing, because the newly owed write may be older than the
registered pick.

While the current column part waits for tRCD after the activate of its
bank, the engine opens the bank of the second part if that bank is closed
and differs from the current one, so the activate overlaps the wait.

The channel's column legality arrives too late in the cycle to go into the
request, so the engine finds the wait itself. It keeps the last four
activates on the PHY with the tRCD count that the bank state keeps for
their banks, and while the count of the current part's bank is above two,
its column command cannot be legal in this cycle and the engine asks for
the look-ahead activate instead. A look-ahead therefore never holds back a
column command that could go, which an assertion checks against the
channel's column legality. The other column spacings (tCCD, the read-write
turnarounds) are not tracked, so no look-ahead is sent while the current
part waits for one of those.

The legality of the look-ahead activate is the one of the cycle before,
the bank state's and the channel timers' parts ANDed and registered in the
engine, which also keeps the channel timers off the
request path to the issue stage. An activate that has just become legal
therefore goes one cycle later than it could. The registered legality does
not yet know the activate now on the PHY, so the engine asks for no
look-ahead activate in that cycle, and the issue stage checks every request
of the engine again before it grants it. For example, with ``tRRD_S`` of
two cycles, a look-ahead activate on the PHY in cycle 51 allows the next
activate on the PHY in cycle 53. The engine sees that legality in cycle 53
instead of 52, so the next look-ahead activate is on the PHY in cycle 54.

When the second part's bank needs nothing, or its activate is not legal
yet, the engine can open a bank further ahead during a replay. A small
pipeline walks the owed column parts past the second pick, one per cycle.
The first stage finds the oldest owed part from the head that is not the
current or second pick, not already in the pipeline and not yet looked at
in this recovery. The second stage drops the part if any older owed column
part uses the same bank, so the look-ahead never opens a bank that an older
owed command needs. The third stage holds the part until the engine has a
waiting cycle and the activate is legal, or drops it once its bank is open
or it is no longer owed. Each stage takes registered inputs only, and the
grant does not reach them. After its activate is granted, the third stage
drops the part in the next cycle, when the activate is on the PHY. The
pipeline is emptied on an alert, on a write-parity mark and outside
``REPLAY``, and the look-at marks are cleared outside ``REPLAY``.

Dropped refreshes leave the window one per cycle. Each goes back to the
refresh manager on ``owed_back`` with its timer cleared in the same cycle
(``ref_cancel`` for a per-bank refresh, ``refab_cancel`` for an all-bank
refresh), so a refresh that the stack never ran cannot hold the recovery
back (design review finding 10). ``recovery_block`` is high from the cycle
after the alert is on ``phy_alert_i`` until the precharge-all is granted, and
the refresh manager holds back its registered requests while it is high. A
refresh granted in the alert cycle itself would reach the PHY after the
alert, so the issue stage drops it at the slot register (``alert_i`` of
``ilo_cmd_issue``) and the refresh stays requested. The pin reaches only that
last gate, not the refresh requests, the pick blocks or the picks. A refresh
after the precharge-all waits tRP like any other command.

Non-urgent refreshes wait while anything is owed (``ref_wait_o``), from the
registered alert or write-parity error until the last owed command is
replayed or resent, and not in the fatal state. Right after the
precharge-all every bank is closed, and without the hold the refresh
manager would refresh a bank that owes a refresh even when an owed command
needs it, so the first replay and every one behind it would wait
``t_rfc_pb``. Urgent refreshes do not wait, so the refresh limit holds. The
flag is an OR of engine registers and adds nothing to the request path.

Write parity
------------

A write-parity error in cycle A blames the write whose stamp is
``A - wpe_lat``. If the row has been resent fewer than three times, its
column part is marked owed and the engine resends it from the buffer at top
priority, behind a precharge and an activate where needed, while the pickers
go on. The fourth failure is not resent: the write is confirmed as stored
and ``cmd_event.wpe_exhausted`` is raised. Every resend raises
``cmd_event.wpe_replay``. Both carry the line of the write, which the engine
looks up in the hazard table of the scheduler by write entry. The resend
count is kept per row and is separate from the link-retry count of the
scheduler.

Alerts before initialization
----------------------------

An alert can arrive just after a reset, for a command that the stack failed
before it. ``alert_enable_i`` comes from the sequencer and is set once the
initialization clearing write of the pseudo-channel is on the PHY. Until
then ``phy_alert_i`` is not registered, so the alert starts no recovery, is
not counted toward ``CTRL.ALERT_FATAL``, raises no ``cmd_event_o`` and
reads no slot history. The error log sees only ``cmd_event_o``, so it
counts nothing either. The clearing write of the initialization ends the
stack's error state that the alert stood for. Besides the sequencer, which
checks its alignment read against the alert, only the issue stage looks at
the pins directly, and there the alert only holds back a refresh grant of
that cycle, while the refresh manager does not yet run.

Events
------

``cmd_event_o`` carries every event three cycles after its return on the
pins. An alert event names the slot of the alert and the address of the
command that was in that slot ``alert_lat`` cycles before. The engine keeps
the addresses of all four slots of the last 32 cycles in a small history
RAM for this, because activates and precharges are not window entries. A
write-parity event carries the line of the write, looked up by write entry
one cycle after the error is registered.

Missing read data
-----------------

The read data path asks the engine about every read whose beat did not come
(``owed_query``, the read entry), one cycle before the read's decision point
``max(rl + phy_rd_delay + 1, alert_lat + 2)`` cycles after the read. By then
the alert that could cover the read has been registered. If a row holds that
read and its column part is owed, or is being marked owed in this cycle, the
registered answer (``owed_hit``) is high in the decision cycle and the read
data path drops the tag without a result, because the engine will replay the
read. If the engine has already replayed the read, the read data path knows
it by itself, because it saw the same read entry issued again while the old
tag was still in its tag line. Otherwise the missing beat is a link failure.
A read is never both.

This holds after a fatal error too. Nothing is replayed then, but the owed
marks of reads stay for 63 cycles from the fatal alert, longer than any
decision point (at most 39 cycles after the read), so a read that the
stack dropped still leaves no result instead of counting as a link failure.
Reads that reach the PHY while the stack is still dropping, in the few
cycles before the pickers stop, are marked the same way. The marks are
cleared together when the 63 cycles are over.

Fatal state
-----------

Alerts are counted from the first one until the engine has been back in
``IDLE`` for one horizon. The alert that brings the count to
``CTRL.ALERT_FATAL`` (0 turns the limit off) makes the channel fatal. The
engine then drops every owed write and mode-register write, and every owed
read once its decision point has passed (see Missing read data). From the
cycle of that alert no write is confirmed, so every write entry is
abandoned, also one whose row retires in that cycle. The engine goes through
``CLEAR`` and ``PREA`` to ``HALT``. It
repeats the clearing write once per refresh tick (``t_refi >> log2`` of the
bank count) and returns dropped refreshes as before, so the refresh manager
keeps the stack refreshed. The channel closes its AXI ports,
``ilo_axi_rd`` answers every outstanding read with SLVERR, and
``status.fatal`` and ``err_event.fatal`` are set. Only a reset ends this.

Ports
-----

====================== ===== =================================================
Port                   Dir   Purpose
====================== ===== =================================================
``alert_fatal_i``      in    consecutive-alert limit (``CTRL.ALERT_FATAL``)
``bank_open_i``,       in    bank state, to rebuild rows for replays (the open
                             banks through the engine's own copy)
``bank_row_i``
``phy_alert_i``,       in    returns of the stack, registered here
``phy_wpe_i``
``alert_enable_i``     in    alerts are taken only while it is high (the
                             initialization clearing write is out)
``busy_o``             out   holds the pickers during a recovery
``ref_wait_o``         out   holds non-urgent refreshes while anything is owed
``fatal_o``            out   the channel is fatal until reset
``cmd_event_o``        out   alert, wpe_replay, wpe_exhausted and fatal events
``wpe_entry_o``,       out,  write entry of a write-parity event and its line
``wpe_line_i``         in    from the hazard table
``bank_act_legal_i``,  in    same-bank and channel legality, ANDed here, to
``bank_col_legal_i``,        overlap activates with a waiting replay
                             (activate legality registered)
``act_legal_i``,
``rd_legal_i``,
``wr_legal_i``
``owed_query_i``,      in,   dropped-read query of the read data path
``owed_hit_o``         out
``rty_*``              both  one command per cycle to the issue stage
``recovery_block_o``   out   no refresh until the precharge-all
``owed_back_o``        out   a dropped refresh, owed again
``ref_cancel_o``,      out   timers of dropped refreshes cleared
``refab_cancel_o``
====================== ===== =================================================

``busy_o``, ``fatal_o`` and ``win_empty_o`` come straight from flops of
their own, and ``ref_wait_o`` comes from one gate after such flops
(``busy_q``, ``live_q``). The state registers behind them (``alert_q``,
``fatal_q`` and the window count) drive every window row, and their buffer
trees would otherwise sit on the way to the port. Each copy is registered
from the next value of its state, so the ports keep their cycle.
``fatal_out_q`` takes its input from ``fatal_q`` and not from itself,
because synthesis merges two flops with the same input.

Assertions
----------

``ilo_retry`` asserts that an owed part never retires, that owed marks and
parts live only in valid rows, that the replayed row is the first owed one
from the head, that a replayed command reaches the slots with the command
and tag of its row, that no refresh follows a cycle with ``recovery_block``
high, that neither look-ahead opens the bank of the current pick nor holds
back a legal column command, that the port copies of the busy and fatal
state match that state, and that nothing is confirmed or replayed after a
fatal error. The issue stage keeps
its checks of slot classes, parity and legality for every source.

Tests
-----

The unit testbench of the issue stage (``dv/unit/issue``) models the stack
side and carries the read data path as well. It fails commands on request or
at random, drops everything after a fault until a good clearing write, raises
alerts and write-parity errors at their latencies, returns read data for
every executed read at ``rl`` plus the PHY read delay, loses some of it on
the link, and checks every executed command against the stack rules. It
counts the executions of every read and write by tag, and checks that every
read ran exactly once plus once per lost copy, that every write ran once
plus once per write-parity failure (at most four times) before its
confirmation, and that confirmations come in issue order. Every executed
read must get exactly one result from the read data path, in order, at its
decision point plus two cycles, a link failure exactly when its data was
lost (the testbench then reads it again) and a clean result otherwise, and a
dropped read none. The testbench also checks the replay order: every read
and write is keyed by the cycle its picker sent it, a replay or resend keeps
that key, and an owed command that the stack executes must have the
smallest key of all owed ones. That is window order, which differs from the
order in which the stack dropped the commands when a write-parity resend is
dropped behind younger commands. Every ``cmd_event_o`` flag is checked against the
stack's own record of the alert (slot and address of the failing command)
or the write-parity error (the write's line), three cycles after the return.

================== ==========================================================
Test               Stimulus
================== ==========================================================
``alert``          a write with bad parity in mid-traffic, twice
``alert_clear``    the clearing write of the recovery fails too
``alert_replay``   the first replayed column command fails
``alert_edge``     ``alert_lat`` 31 (horizon 33), the failing command is a
                   refresh in slot 3 beside an executed column command
``alert_ref``      in write mode, either a refresh fails or the column
                   command right after an executed refresh fails
``alert_late``     ``alert_lat`` 20 against ``rl`` 3 and a PHY read delay of
                   2: a read loses its data on the link, the next read fails
                   command parity, twice
``wpe``            six writes that fail write parity 1, 3 or 4 times
``fatal``          a fault and two failing clearing writes with a limit of 3
``recover``        random command faults (0.2 %), write-parity failures
                   (2 %) and lost read data (1 %) for most of the run
``recover_late``   ``recover`` with the timing of ``alert_late``
``replay_full``    ``alert_lat`` 31 and busy banks, so that about 32 column
                   commands are owed at once
``alert_refresh``  design review finding 10: the recovery restarts while the
                   stack runs a per-bank refresh of the bank of the oldest
                   owed command, and the first replay must still come within
                   64 cycles. The refresh goes to the bank of the youngest
                   owed command from the refresh port as the replay
                   starts, and once that command is the oldest owed one a
                   precharge of another open bank, also from the refresh
                   port, fails command parity.
``alert_wpe``      a write fails write parity and a column command between
                   it and its resend fails command parity, so the resend is
                   dropped behind younger owed commands and must replay
                   first (window order)
================== ==========================================================

The directed alert tests require the first replayed read or write within 64
cycles of the alert, and every alert test prints the worst time and the
longest replay burst as ``PERF`` lines. With the test timing set the first
replay comes 27 cycles after the alert (``make unit-issue``, ``alert``): the
clearing write is on the PHY 3 cycles after the alert, the precharge-all
waits for tRAS of the last activate before the freeze, and the first replay
then needs tRP and tRCD. In ``replay_full`` 33 owed column commands replay in
67 cycles. Nearly every owed command there needs its own activate after
the precharge-all, and the engine sends one command per cycle, so two
cycles per command is the bound. The look-ahead with the channel's own
column and activate legality of the same cycle took 61 cycles, and the
look-ahead as it is now costs those 6 cycles in exchange for a request
path without the channel timers (see Port timing below). Earlier figures
were 121 cycles before the deeper look-ahead, 62 before the pick blocks of
the issue stage were registered, where we have not found which cycles the
registered blocks cost, and 69 before the bank lookup through the slot
registers, where we have not traced which cycles that change saved. In
``alert_refresh`` the first replay comes 41 cycles after the alert, whose
recovery restarted 29 cycles after the stack began refreshing the bank of
the oldest owed command. That is tRFCpb plus tRCD from the refresh.

In the top-level runs the first replay comes 26 to 27 cycles after the
alert (``alert_read``, ``alert_write``, ``alert_refresh``, ``alert_window``
and ``alert_recovery`` with seeds 1 and 2, ``random_recovery`` with seeds 1
to 3, both builds), 22 to 32 cycles over every alert of ``make test``, and
at most 53 cycles after it in ``alert_refresh_owed`` on the large build.
With the look-ahead on the activate legality of the same cycle the listed
runs took 22 to 29 cycles, and 57 in ``alert_refresh_owed``.

Implementation cost
-------------------

Each figure comes from ``make synth-unit UNIT=<module> UNIT_BUILD=large``
(with ``UNIT_G=`` for the modules that take no ``NUM_SID``), at 2,500 ps and
the slow corner. A unit run flattens its unit, so the window and the events
were also run alone, and what is left of ``ilo_retry`` is the difference.
The old engine was one module.

===================== ========= ======= ========= ======= ==================
Module                Cells     Flops   Cells     Flops   Worst slack, after
                      before    before  after     after
===================== ========= ======= ========= ======= ==================
``ilo_retry`` (whole) 62,741    7,978   50,844    5,561   -290.6 ps
``ilo_retry_window``  (in one)          26,917    5,206   -775.0 ps (alone)
``ilo_retry_events``  (in one)          463       98      +1,182.1 ps
rest of ``ilo_retry`` (in one)          about     about
                                        23,500    260
===================== ========= ======= ========= ======= ==================

Most of the saving is in the window rows, which went from 149 to 97 bits.
The stamps shrank from 8 to 6 bits, and the commands lost the fields that
their slot never uses, which also narrows every read of a row (the two
replay picks, the look-ahead scan and the returned refresh). The events
slot history in the events module is 3 register-file macros, as it was
before the split.

The worst paths of the engine run from the bank state (``bank_row_i``,
``bank_open_i``) to ``rty_cmd_o`` under the 40 % budgets on both ports. The
64-way select and the row compare take about 500 ps of the 790 ps on that
path. The narrower rows brought it from -328.5 ps to -296.4 ps, and
building the request for both outcomes of the compare to -290.6 ps.
Register-to-register slack is +775.2 ps (+798.1 ps before). The window alone fails only
between its own ports, which are internal wires of the engine.

The bank lookup through the slot registers kept that path in the large
build and added one gate to it in the small build. Both runs below are
``make synth-unit UNIT=ilo_retry`` with the 40 % budgets, on the RTL just
before and just after the change. Those budgets are pessimistic for this
path, because ``bank_row_i``, ``bank_open_i`` and ``slots_i`` all leave
flops early in the cycle in the block.

=========== ====================== ====================== ===================
Build       Worst slack before     Worst slack after      Flop to flop, after
=========== ====================== ====================== ===================
large       -334.3 ps              -322.3 ps              +677.2 ps
small       -262.4 ps              -327.5 ps              +649.8 ps
=========== ====================== ====================== ===================

A first version that decoded the slots into a vector per bank and selected
from it lost 270 ps in the large build (-604.4 ps, from ``slots_i`` to
``rty_col_o``), so the looked-up bank is compared with the slots instead.

The split, the narrower rows and the new request logic keep the ports of
``ilo_retry`` cycle for cycle. We checked that by building the issue-stage
testbench with the old single-module engine beside the new one, both on the
same inputs, and comparing every output in every cycle over all 48 runs of
``make unit-issue``. That side-by-side build is not kept in the repository.
A Yosys equivalence check (``equiv_make``, ``equiv_struct``,
``equiv_simple``, ``equiv_induct``) of the split alone against the old
engine at the small build's parameters did not finish. It was stopped after
20 minutes in ``equiv_simple`` with 158 of 11,488 points proven, because the
row payload has no reset and the simple step cannot match it.
The narrower rows rely on the unused command fields being zero, which the
window asserts.

Port timing
-----------

The engine is laid out whole in the small build, against port budgets
taken from the timing of the whole block. Three of its ports used to sit on
long chains through other units. The legality inputs went through the
look-ahead choice into ``rty_cmd_o`` and on through the issue stage into
the PHY sequencer, ``rty_gnt_i`` came back from the issue stage into the
pick registers, and ``fatal_o`` left a flop with a fanout over the whole
window. Now the activate legality ends at a flop of the engine, the column
legality is only checked by an assertion, the grant reaches only a few
flops, and every status output leaves a flop of its own.

The table gives the setup slack of the engine alone before placement (the
synthesis of the layout flow and ``syn/pnr_sta.tcl``, slow corner), first
against the committed budgets and then against the budgets that ``make
pnr-budgets`` derives from the new RTL. The last column is the slack of the
worst whole-block path through the port (OpenSTA on the small netlist of
``make pnr-budget-check``).

============================= =========== =========== =========== ==========
Figure                        Before      After, old  After, new  Whole
                                          budgets     budgets     block,
                                                                  before /
                                                                  after
============================= =========== =========== =========== ==========
worst setup slack             -296.2 ps   +62.9 ps    +46.9 ps
failing endpoints             24          0           0
``fatal_o``                   -296.2 ps   +146.9 ps   +96.9 ps    781 / 836
``rty_cmd_o``                 -148.4 ps   +348.9 ps   +123.9 ps   351 / 724
legality inputs               -148.4 ps   +1,390 ps   +59.8 ps    290 / 1,533
``rty_gnt_i``                 +87.9 ps    +259.2 ps   +64.2 ps    344 / 942
============================= =========== =========== =========== ==========

After the change only ``act_legal_i`` is timed of the legality inputs, and
its figure on the old budgets is worked out from the path of the run on the
new ones (55 ps from the port to the setup of ``act_legal_q``). The hold
slack before placement is -34.7 ps on the old budgets and -4.7 ps on the new
ones, from ``act_legal_i`` straight into ``act_legal_q``. That is left to
the hold repair of the layout, which was not run for this change. The worst
port paths left are flops straight to ports (``win_empty_o``, ``busy_o``,
``win_room_o``) and ``wpe_line_i``, which meets one gate before its flop.

Known limits
------------

- The window retires one row per cycle, so a backlog built up behind an owed
  row drains only as fast as new rows come in. Confirmations are then later
  than the horizon, by up to the 36 usable rows.
- The other sources get 36 rows, and at most one or two more fill while
  the room flag catches up, so the window has about ten rows that are never
  used. They are kept because the layouts and synthesis figures are of the
  48-row window.
- A long write latency keeps writes longer in the window. With ``wl`` 31 a
  write holds its row and its buffer entry for 33 cycles.
- The engine has one request per cycle at the issue stage, so a replay that
  needs an activate costs two cycles of the retry source. A window of owed
  commands to closed banks therefore replays at about half the column rate.
- The look-ahead skips an owed command whose bank an older owed command
  also uses, even with the same row, and the far look-ahead opens banks
  only during ``REPLAY``, not for write-parity resends in normal issue.
- A look-ahead activate is sent only while the current column command
  waits for tRCD, and it goes a cycle after its first legal cycle when its
  legality has just changed.
