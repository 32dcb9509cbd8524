Scheduler
=========

Each pseudo-channel has one scheduler (``ilo_sched``). It holds every line
request from enqueue to retirement in a read queue and a write queue built
from flops, keeps accesses to one line in order, and picks one column
command, one activate and one precharge per cycle for the issue stage. The
pick is first-ready, first-come first-served (FR-FCFS): a row hit goes ahead
of an older miss, and among equals the oldest entry wins. Writes are
collected and drained in batches so that the bus turns around rarely.

========================= ===================================================
Module                    Job
========================= ===================================================
``ilo_sched``             Enqueue, allocation and occupancy, per-bank terms
                          shared by both queues, final choice between the
                          queues, idle-close precharges.
``ilo_hazard``            Same-line chains: line compare at enqueue,
                          predecessor links, release at retirement.
``ilo_sched_rdq``         Read queue entries, their stage-one eligibility and
                          the three read pickers.
``ilo_sched_wrq``         Write queue entries, the same for writes.
``ilo_sched_age``         Age matrix of one queue and its oldest-first
                          pickers.
``ilo_sched_bank_decode`` One-hot bank of an entry.
``ilo_sched_mode``        Read mode and write mode.
========================= ===================================================

Queues
------

The read queue has ``RD_ENTRIES + 3`` entries and the write queue
``WR_ENTRIES + 1``. Write entry ``n`` owns write buffer entry ``n``, which is
why ``wr_free_entry`` tells the front end where to put the data of the next
write. An entry holds its decoded bank, row and column, its state, and what
the column pick needs.

============== ================================================================
Field          Meaning
============== ================================================================
state          pending or issued, and for a write also merging
addr           bank, row and column of the line
dest           read only: ``DEST_AXI``, ``DEST_MERGE`` or ``DEST_SCRUB``
rob            read only: reorder slot of an AXI read
wr_entry       read only: the write entry a merge read belongs to
tries          read only: column commands sent so far, minus one
poison         write only: send a poison word (from ``merge_done``)
open, hit      the entry's bank is open, and open on its row
wait_count     cycles left until the entry has aged
============== ================================================================

``ilo_hazard`` keeps the line address, the predecessor link, a blocked bit
and a tail bit of every entry.

Enqueue
-------

The front end names the kind of each request on ``enq_grant``
(``enq_grant_t``), with one bit each for an AXI read, a write and a scrub,
and a ``partial`` bit set with the write bit when not all 64 strobes are
set. A request is taken when its grant bit and the ready of its kind are
high. The readies and ``wr_free_entry`` are registers computed from the
occupancy after the current cycle, so they never depend on the grant.

A request is taken in two steps. In the cycle of the grant only the grant
bits are used. They update the occupancy counts, the readies and
``wr_free_entry``, and the kind goes into a one-entry stage together with
the write entry that the front end filled. In the next cycle the payload
(``enq_i``) arrives from the register of the enqueue arbiter and the
request leaves the stage: it takes its read entry, its line is compared for
the same-line chain and its bank is checked for a row hit, all as described
below. The arbiter and the address map take most of the cycle of the grant,
so the payload is registered there, and the scheduler meets it at the start
of a cycle.

The counts include the staged request, so the readies lose no queue entry,
and ``rd_pending``, ``wr_pending`` and ``idle`` cover the stage. A write takes
its write entry at the grant, because the front end fills that write buffer
entry in the same cycle, and the free-entry search skips the entry held in
the stage until it is valid in the write queue. A read entry is chosen when
the request leaves the stage. For example, an AXI read granted in cycle T is
counted in ``rd_pending`` from T + 1, is allocated and linked in T + 1, and
stage one sees it from T + 2. The stage adds that one cycle to every
request.

============ =========================================================== ========================
Kind         Takes                                                       Ready while
============ =========================================================== ========================
AXI read     one read entry                                              reads < ``RD_ENTRIES``
full write   one write entry                                             writes < ``WR_ENTRIES``
                                                                         and reads < read queue
partial      one write entry and a merge read                            as a full write
write
scrub        one write entry and a merge read (``DEST_SCRUB``)           writes < write queue and
                                                                         reads < read queue
============ =========================================================== ========================

So AXI reads leave the last three read entries free and AXI writes the last
write entry. A merge read takes any free read entry, the reserved ones
included. Its write entry starts in the merging state and becomes pending
when ``merge_done`` for it arrives, with the poison bit from ``merge_done``.
The merge read never passes through the enqueue port.

In the cycle it leaves the stage, a new entry learns whether its bank is open
on its row from ``bank_open`` and ``bank_row``, corrected by the PRE, PREA and
ACT in the slot registers. After
that every entry follows its own bank by comparing its bank and row with the
precharge and activate slots each cycle, so stage one needs no per-entry
row multiplexer. Because the correction is idempotent it works whether
``bank_open`` already shows the current slots or not.

Same-line chains
----------------

When a request leaves the stage its line is compared in parallel with every
valid entry that has its tail bit set. Only the youngest entry of a line carries the tail bit, so
at most one entry matches. The new entry records it as its predecessor and
stays blocked until the predecessor retires, and the match loses its tail
bit. Retirement is broadcast: every blocked entry whose link names the
retiring entry is released in that cycle.

For example, take R1 (AXI read), W (partial write) and R2 (AXI read) to one
line, enqueued in that order. R1 is the tail and unblocked. W links to R1,
and its merge read M links to R1 too, because M takes W's place in the chain.
R2 links to W, not to M, since M never becomes a tail. M issues once R1 has
retired, ``merge_done`` turns W into a full write, W retires on
``wr_confirm``, and only then is R2 released. R1 and R2 may come from
different AXI IDs.

If the predecessor retires in the cycle the new entry leaves the stage, the
new entry starts unblocked. An AXI read that links to a write also marks that write as waited
on, which raises its drain priority.

=================== ============================== ===========================
Completion          Input                          Effect
=================== ============================== ===========================
read retires        ``rd_done`` CLEAN, CORRECTED   entry freed, successor
                    or POISON                      released
read link failure   ``rd_done`` LINK_FAIL          entry pending again,
                                                   ``tries`` + 1
merge done          ``merge_done``                 write pending, poison set
merge cancelled     ``merge_done`` with ``cancel`` entry freed, successor
                                                   released, no write issued
write retires       ``wr_confirm``                 entry freed, successor
                                                   released
=================== ============================== ===========================

The fourth column command of a read carries ``last_try``, and a link failure
is never expected after it. A merge read retires and is freed like any read.

A cancelled merge is a scrub whose read came back clean or uncorrectable, so
there is nothing to write back. Its write entry retires in the cycle of the
``merge_done`` just as a confirmed write does: it frees its write buffer
entry, releases the next entry of its line and leaves the write count of the
watermarks. A cancel and the confirmation of another entry can arrive in one
cycle, so ``ilo_hazard`` has a second write retirement port, and the
free-entry search and the occupancy count take both.

Picking
-------

Picking takes two register stages, as the issue stage expects. Stage one
registers, per entry, whether it could take a column command, an activate or
a precharge. Stage two masks those bits and runs the three oldest-first
pickers. The picks go out combinationally to ``ilo_cmd_issue``, and the
grants come back in the same cycle. Only a column grant changes an entry (it
becomes issued). Activates and precharges are followed through the slot
registers like any other command.

An entry is ready when it is valid, pending and not blocked. Stage one then
sets:

=========== =====================================================================
Kind        Condition in stage one (cycle T)
=========== =====================================================================
column      ready, bank open on its row, class of the current mode, ``rd_ok`` or
            ``wr_ok``, bank not claimed
activate    ready, bank closed, ``act_ok``, no ``ref_block``, bank not claimed
            (an aged entry may activate a bank claimed by an aged miss)
precharge   ready, bank open on another row, ``pre_ok``, and either no pending
            hit of the current mode's class and no claim, or the entry aged and
            its bank claimed
=========== =====================================================================

A bank in ``ref_claim`` drops all its candidates. The class of the current
mode is AXI reads in read mode, and writes and merge reads in write mode.

``ilo_sched`` folds the per-bank terms before the entries see them. A miss
needs an activate when its bank is closed and a precharge when it is open,
so one miss term per bank (and one for aged entries) carries whichever
applies, and an entry selects three terms of its bank (column, miss, aged
miss) instead of five. Each entry decodes its bank to one-hot once, and the
selects and the per-bank summaries (pending hit, aged miss, pending entry)
all use that decode.

Stage two in cycle T + 1 keeps a candidate that is still pending when
nothing in the slot registers, and nothing that the issue stage takes ahead
of the pickers, holds its bank back. It covers the commands picked in cycle
T, which stage one could not see, and the commands of other sources. Every
field it needs is a register (the slots, and the registered blocks of the
issue stage), so each entry compares its own bank with them instead of
selecting a per-bank vector, and the path from the slots to the age matrix
is a few gates deep. Urgent refreshes and their precharges need no bank
compare here. The issue stage grants them only to banks that were in
``ref_claim`` in cycle T, and stage one dropped those banks' candidates:

================= =============================================================
Candidate         Dropped when
================= =============================================================
any kind          the slots hold a PRE, ACT or REFPB to the entry's bank, or a
                  PREA, REFAB or MRW
column            ``rd_group`` (reads) or ``wr_group`` (writes) of
                  ``slot_hold`` is set and the bank is in the bank group of the
                  column slot
activate          ``act_group`` and the bank group of the ACT slot,
                  ``act_sid`` and the stack ID of the ACT slot, ``ref_sid`` and
                  the stack ID of the REFPB slot, or ``act_sid`` of ``block``
                  for its stack ID
precharge         ``pre_col_bank`` and the bank of the column slot
================= =============================================================

The rules of the whole channel (``rd_all``, ``wr_all``, ``act_all`` and
``pre_all`` of ``slot_hold``), the kind blocks of the issue stage and
``hold`` do not enter the entries. They clear the picker's output, so
that a signal shared by every entry meets the pick only in its last gates.
``ilo_timing`` computes ``slot_hold`` (issue document, Channel rules), and
together with the busy banks it is exactly the per-bank check ``ok_now`` of
every bank. The blocks keep the picks clear of
requests that the issue stage takes ahead of them in the same cycle, so that
every pick is granted as it comes (issue document, Issue stage). The oldest
candidate of each kind wins, by an age matrix per queue that is written at
allocation. Between the queues:

- Column: in write mode a write goes before a merge read unless the merge
  read has aged. In read mode only AXI reads are candidates. A write is not
  picked while ``wr_pick_hold`` is high.
- Activate and precharge: the current mode's queue first. Entries of the
  other class are picked only in cycles whose stage one found no candidate
  of the current class, so they use idle slots to open rows ahead.
- Precharge: a bank with ``idle_expired`` and no queued entry is precharged
  when no entry wants a precharge. Stage one chooses that bank, starting
  after the bank served last, so idle banks take turns.

``hold`` clears all three picks. ``bank_pending`` (registered) tells the
bank state and the refresh manager which banks have queued entries.

Row hits and age
~~~~~~~~~~~~~~~~

A miss may not precharge a bank while a ready hit of the current mode's class
is queued for it, so hits are served first. An entry ages ``rd_age_limit``
(reads) or ``wr_age_limit`` (writes) cycles after allocation. An aged entry
of the class that holds the drain or read turn (AXI reads in read mode, writes
and merge reads in write mode) that is not a row hit claims its bank. The claim is registered, so it holds
from the cycle after, and it drops every other candidate of the bank in stage
one. The aged miss may precharge only while the claim holds. That is what
keeps a precharge from meeting a column command to the same bank in one
cycle, because the column command would have to come from an eligibility
registered before the claim. The claim stays until the aged entry is a hit,
and while it holds only aged entries may activate the bank.

A row opened under a claim holds further claims off until the first column
command to that bank. Without that, two aged entries to different rows of one
bank close each other's row forever: the older one is activated, the younger
one claims and precharges before the older one's column command, and the
older one is activated again. The unit test ``aged_pair`` shows the loop when
the hold-off is removed.

The claim register is one cycle late at the activate. In the cycle the
claimed ``ACT`` is on the PHY, stage one still sees the claim, so aged
precharges ignore the claim of a bank that is opening in that cycle. Without
that, the other aged entry registers a precharge of the new row, and with
``t_ras`` below ``t_rcd`` (for example 2 and 9) stage two may grant it before
the activating entry's column command is legal, and the pair loops as above.
From the next cycle the hold-off and the row-hit rule apply as usual. Only
aged precharges are masked, and only for that one cycle, so a row whose
entry cannot issue can still be closed by the other entries of its bank.
The unit test ``aged_pair_tras`` covers this case, and the assertion
``sched_claimed_act_no_pre`` checks that no precharge of the bank is picked
in the cycle after such an activate.

Entries of the other class neither claim nor use a claim, because they
could not take their column command before the mode changes. An aged write
in a read turn, for example, would otherwise open its row, the turn's read
would close it again, and the claim would reopen it, so the turn could not
issue its first read until that read aged too. The write's age still makes
it urgent, and it claims its bank once the drain begins. The top-level test
``turn_first_cmd`` has the case with ``DRAIN_LIMIT`` 31 and 63. A drain or
turn that has lent the bus to the other class (see below) keeps its claims,
so the other class cannot open a bank that a refresh is about to hand back
to the aged entry.

An activate and a precharge never target one bank in one cycle, because one
needs the bank closed and the other open in the same stage-one view, and an
idle-close precharge needs a bank with no queued entry.

Read and write modes
--------------------

``ilo_sched_mode`` holds the mode. The write count it uses is the number of
write entries not yet issued, merging ones included.

=================== ===========================================================
Condition           Effect
=================== ===========================================================
enter write mode    some write or merge read is ready, and the write count has
                    reached ``wr_hi_mark``, or no AXI read is ready, or an
                    urgent write is queued
urgent write        queued, unblocked, and aged or waited on by an AXI read
stay in write mode  while some write or merge read is ready, and until the
                    count is down to ``wr_lo_mark``, an AXI read is ready and
                    no urgent write is queued
drain limit         after ``drain_limit`` cycles in write mode with an AXI read
                    ready, counted from the drain's first write or merge read,
                    read mode returns for a turn
read turn           lasts until no AXI read is ready or ``drain_limit`` cycles
                    have passed with a write waiting, counted from the turn's
                    first read
lend                while every ready entry of the drain or turn waits for a
                    refresh and a ready entry of the other class does not, the
                    other class has the bus, and the drain or turn keeps its
                    state and takes the bus back as soon as one of its entries
                    no longer waits
start limit         a drain or read turn that has issued no command of its
                    class ends once the other class has waited the start
                    limit, a drain with a read turn
paused drain        a drain that stops with no write ready keeps its count
                    while AXI reads wait and none has issued, and the next
                    drain goes on from it
=================== ===========================================================

The watermarks have hysteresis: the count must reach ``wr_hi_mark`` to start
a watermark drain and fall to ``wr_lo_mark`` to end it. A drain opened by an
urgent write holds until no urgent write is left, that is until it has
issued. A write whose own predecessor has not retired is not ready and not
urgent, so it cannot open or hold a drain. A ``drain_limit`` of zero turns
off both the drain limit and the start limit.

The drain limit is what breaks the R1, W, R2 case with a stream of writes to
other lines. The writes keep the count above ``wr_hi_mark``, so without the
limit write mode never ends and R1, and with it W and R2, wait forever. With
the limit R1 gets a read turn after ``drain_limit`` cycles. Then W is urgent
because R2 waits on it, and it issues in the next drain.

Both counts start at the first column command of their own class, because a
bus turnaround can be longer than the limit. With ``drain_limit`` of 1 and
``t_rtw`` of 6, a drain that counted from its start would end before its
first write could issue, the read turn would take the bus again, and the
write and every read waiting on it would never be served. The same holds for
a read turn against ``t_wtr``. The scheduler hands the mode unit the column
grants of each class (``wr_issued_i`` and ``rd_issued_i``, merge reads with
the writes), and a register notes that the drain or turn has started.

Waits of a first command
~~~~~~~~~~~~~~~~~~~~~~~~

Because only the class that holds the drain or turn claims banks, its first
command normally waits only for the turnaround, a row change, an alert
recovery or a refresh of its bank. A refresh has a bound of its own, and it
is not counted against the start limit. An entry waits for a refresh when
the refresh manager has claimed its bank, or when its bank is closed and
either owes a per-bank refresh (``ref_block`` in per-bank mode, so its
``REFPB`` goes out as soon as the bank's timers allow) or took a ``REFPB``
and has not yet had ``act_ok`` back. The scheduler registers this per bank
(``ref_wait_q``), and each queue tells the mode unit whether some ready entry
of each class does not wait (``able``).

While every ready entry of the drain or turn waits for a refresh, its start
count stops. If a ready entry of the other class does not wait, the bus is
lent to that class. ``write_mode_o`` then names the other class while
``write_own_o`` stays with the drain or turn, so only the column picks and
the order of activates and precharges change hands. The drain or turn keeps its
timer, and its aged entries keep their claims. When the refresh manager
gives the bank back, the claim keeps the other class from opening it first,
and as soon as one entry of the drain or turn can go again the bus returns.
So a write that ages while its bank owes a refresh is written right after
that refresh, and reads use the bus in the meantime. For example, with the
test timing set and ``WR_AGE_LIMIT`` 65, an aged write to a bank that reads
keep open precharges the bank, the bank's postponed ``REFPB`` follows, reads
to the other banks run during ``t_rfc_pb``, and the write's ``ACT`` is the
first command to the bank after it (top-level test ``drain_refresh_wait``).
A drain that had issued nothing is not ended by the start limit then, and
neither is a read turn whose reads wait for the refresh of their bank.

An owed all-bank refresh is not a refresh wait in this sense. It waits for
every bank to close, and queued entries can keep a bank open, so a read turn
whose first read needs an activate behind a pending ``REFAB`` could wait as
long as the writes keep their rows. Such waits are what the start limit is
for. The top-level test ``drain_start_refab`` has the mirror case, a drain
whose first write needs an activate while reads keep three banks open.
Until its first command the timer counts against the start limit, with the
other class waiting, and the limit is ``max(t_rtw, t_wtr_l) + WL + t_wr +
t_rc + t_rcd + 8`` cycles (at most 1,023), that is a turnaround, the write
recovery, a whole row cycle and the pick pipeline. The unit registers it from
the timing registers, which only change while the channel is quiesced. The
count also stops in cycles after one in which no bank could take an activate
(an all-bank refresh under way), because then neither class could start. A
drain that reaches the start limit hands reads a turn as if it had used its
length, and a turn that reaches it ends.

A drain also stops whenever no write is ready, for example while every
queued write waits for the data of its merge read. Reads then have the bus,
but if they need a row change the writes are ready again before the first
read, and a new drain starts. Counting each such drain from zero would never
reach ``drain_limit``, so a drain that stops with an AXI read ready keeps its
count, and the count is cleared only by an AXI read on the PHY or when no
read is ready.

The count follows the grants one cycle late, and mode changes reach the
picks through stage one, so a drain overshoots the low mark by the writes
picked in the four cycles after the count reached it. In the unit test
``drain_mark`` a drain from 8 queued writes with a low mark of 3 ends at 0
when all of them are row hits.
Turnarounds are left to the ``ok`` vectors.

Ports
-----

Parameters are ``NUM_SID``, ``RD_ENTRIES`` and ``WR_ENTRIES``, with the large
build as default. ``NUM_BANKS`` is ``NUM_SID * 16``.

======================= ===== ====================== ==========================================
Port                    Dir   Type                   Meaning
======================= ===== ====================== ==========================================
``cfg_i``               in    ``sched_cfg_t``        watermarks, age and drain limits
``timing_i``            in    ``timing_cfg_t``       timings of the start limit
``hold_i``              in    logic                  no picks this cycle
``enq_grant_i``         in    ``enq_grant_t``        kind of the request taken this cycle
``enq_i``               in    ``enq_req_t``          kind, line, decoded address, rob, full
                                                     (the cycle after the grant)
``enq_*_ready_o``       out   logic                  per-kind readies (registered)
``wr_free_entry_o``     out   ``wr_tag_t``           write entry of the next write
``bank_open_i``         in    [NUM_BANKS]            bank state from ``ilo_bank_state``
``bank_row_i``          in    ``row_t`` [NUM_BANKS]  open rows
``idle_expired_i``      in    [NUM_BANKS]            idle-close candidates
``*_ok_i``              in    [NUM_BANKS]            stage-one legality (act, pre, rd, wr)
``slot_hold_i``         in    ``slot_hold_t``        stage-two holds of the slots, by scope
``ref_block_i``         in    [NUM_BANKS]            refresh due, no new activate
``ref_claim_i``         in    [NUM_BANKS]            refresh takes the bank, drop candidates
``bank_pending_o``      out   [NUM_BANKS]            some queued entry targets the bank
``block_i``             in    ``pick_block_t``       kinds and stack IDs left to the
                                                     sources ahead of the pickers
``col_pick_o``          out   ``col_pick_t``         column pick with its tag
``act_pick_o``          out   ``act_pick_t``         activate pick
``pre_pick_o``          out   ``pre_pick_t``         precharge pick
``*_gnt_i``             in    logic                  same-cycle grants
``slots_i``             in    ``phy_cmd_slots_t``    slot registers
``col_issue_i``         in    ``col_issue_t``        tag of the column command in the slots
``rd_done_i``           in    ``rd_done_t``          read result
``merge_done_i``        in    ``merge_done_t``       merged line is in the buffer
``wr_confirm_i``        in    ``wr_confirm_t``       write confirmed
``wr_pick_hold_i``      in    logic                  no write pick this cycle
``rd_done_line_o``      out   ``line_addr_t``        line of the read named in ``rd_done``
``rd_pending_o``        out   [8]                    valid read entries
``wr_pending_o``        out   [7]                    valid write entries
``idle_o``              out   logic                  no valid entry
======================= ===== ====================== ==========================================

Timing
------

No stage should hold more than about two adder depths at 400 MHz in ASAP7.
The hazard compare, the free-entry search and the occupancy counts end in
registers, and the enqueue only selects between two free-entry searches made
without it. Stage one is a slot compare, a per-bank OR over the entries for
the pending-hit term, a one-hot select of the per-bank terms and a few gates.
Stage two is a compare of the entry's bank with the slot banks,
the age-matrix pick (an AND-OR over the queue) and the one-hot select of the
winner's fields. Every wide OR is written as a reduction or a prefix so that
it maps to a tree. The age counters are 10-bit down-counters.

The path to watch at the top level runs from the slot registers through
the stage-two compares, the age matrix, the pick multiplexer and
``ilo_cmd_issue`` back to the slot registers and, through the column grant,
to the entry state.

Implementation cost
-------------------

Every figure below comes from ``make synth-unit`` with the parameters of
the large build: ASAP7 RVT cells of the slow corner, ``abc -D 2500``, the
unit flattened and timed alone with 40 % of the cycle on each side of its
ports. The submodules were run as their own units with ``UNIT_G`` set, and
``ilo_sched`` includes both queues, both age matrices, the hazard chains and
the shared terms. A flattened unit is optimized across its submodules, so
the parts do not add up to the whole.

Most of the logic of a queue went into per-entry bank look-ups. Each read
entry selected eight 64-bit vectors with its own 64-to-1 multiplexers, five
in stage one and three in stage two, and the per-bank summaries compared
every entry's bank with all 64 banks. Now an entry decodes its bank to
one-hot once, selects three stage-one terms with that decode, and the
summaries take their bank match from the same decode. Stage two compares
the entry's bank with six registered banks.

========================= ====================================== ========= ======== ========= ========
Unit                      ``make synth-unit`` arguments          Cells     Flops    Cells     Flops
                                                                 before    before   after     after
========================= ====================================== ========= ======== ========= ========
``ilo_sched`` (hazards)   ``UNIT=ilo_sched UNIT_BUILD=large``    247,279   19,612   207,085   19,612
``ilo_sched_rdq``         ``UNIT=ilo_sched_rdq UNIT_BUILD=large  171,513   10,791   141,352   10,791
                          UNIT_G="-GN=99 -GNUM_BANKS=64"``
``ilo_sched_wrq``         ``UNIT=ilo_sched_wrq UNIT_BUILD=large  66,603    3,333    44,782    3,333
                          UNIT_G="-GN=49 -GNUM_BANKS=64"``
``ilo_sched_age``, reads  ``UNIT=ilo_sched_age UNIT_BUILD=large  37,792    4,851    unchanged
                          UNIT_G="-GN=99 -GNUM_PICK=3"``
``ilo_sched_age``, writes ``UNIT=ilo_sched_age UNIT_BUILD=large  8,954     1,176    unchanged
                          UNIT_G="-GN=49 -GNUM_PICK=3"``
========================= ====================================== ========= ======== ========= ========

The queues include their own age matrices. The flops did not change, because
the decode and the stage-two compares are combinational. The ``ilo_sched``
figure before the change is the one recorded in the synthesis document. The
submodule figures before it were measured on the commit just before the
change.

In the ``ilo_sched`` unit the worst path runs from ``slots_i`` to
``col_pick_o``, both ports. It took 1,490 ps before the change (-990.1 ps
of slack under the 40 % budgets) and 1,386 ps after it (-886.3 ps), and the
worst register-to-register slack went from +1,125.8 ps to +1,047.2 ps.
Before the change the stage-two masks also came through ``ilo_timing``,
whose ``ok_now`` vectors took 446 ps from the slot registers, and that
piece is gone from the path. Of the 1,386 ps, about 300 ps is a chain of
buffers on the fan-out of the slot bank fields to every entry's compare,
which placement would rebuild as a tree, and about 930 ps is the age matrix
and the pick multiplexer.

The whole stage-two path is in one netlist only in a channel run.
``make synth-unit UNIT=ilo_channel UNIT_BUILD=small`` gives 157,555 cells
and a worst register-to-register slack of +481.0 ps, on a path from the
write data path's pick hold into the scheduler. The paths into the slot
registers, the end of the stage-two path, have at least +787 ps there. That
figure comes from OpenSTA run by hand on the netlist of that target
(``report_checks -to`` the D pins driven by the slot register inputs), not
from a make target. For the large build no channel run was finished on this
RTL. Adding the 1,386 ps above to about 85 ps from clock to flop output and
the 659.4 ps from a pick to the slot registers that the synthesis document
reports gives about 2,130 ps, or some 370 ps of slack before wires, which
is short of the 500 ps aimed for.

Assertions
----------

The modules assert one-hot picks that exist whenever a candidate does,
allocation of free entries only, chain links to a valid older entry of the
same line, that a granted column command finds its bank open on its row (by
the entry's own tracking and by ``bank_open`` and ``bank_row``), that
activates go to closed banks and precharges to open ones, that no two picks
of a cycle target one bank, occupancy counts against the valid bits and the
stage, grant bits that agree with the staged kind, a write entry that is
never handed out while it is staged, the read and write reservations, and
that every completion arrives for an entry in the matching state.

Unit testbench
--------------

``dv/unit/sched`` runs ``ilo_sched`` against a trivial issue stage that
grants picks (at random in the random test) and loads the slot registers, a
bank model driven by those slots, a same-bank timing model (tRCD, tRAS, tRP,
tRC, tRTP, tWR, tRFCpb) or random ``ok`` vectors, and data paths that answer
reads, merges and confirmations after fixed delays. The data path model cancels a
scrub's merge unless its read needed correction. The stage-two holds and
the blocks are drawn at random, and while the pickers are held the issue
stage model also puts a PREA, an ACT or a REFPB of its own into the slots.
The refresh tests hold ``ref_block`` of a bank high while it is open, and
once it is closed they claim it and have the issue stage model send its
REFPB.
The testbench decodes the holds, blocks and slots per bank as this document
states them, and checks every pick against the bank state, the ``ok`` and
decoded ``ok_now`` of the right cycles, refresh claims, ``hold`` and
``wr_pick_hold``. A transaction model checks that each column command is
for the oldest unretired request of its line, with the right tag,
``last_try`` and poison bit, that ``rd_done_line`` names the line of each
finished read, and checks the readies and counts every cycle. Every test
must finish all its traffic.

=================== ===============================================================
Test                Checks
=================== ===============================================================
``frfcfs``          two hits pass an older miss, and the precharge waits for them
``age_order``       column picks follow allocation age when entries are reused
``aged_miss``       a miss behind a steady stream of hits waits its age limit,
                    not much longer
``aged_pair``       two aged misses to different rows of one bank are both served
``aged_pair_tras``  with ``t_ras`` 2 below ``t_rcd`` 9, an aged read and an
                    aged write to different rows of one bank are both served, in
                    twelve rounds that move the write's age against the read's
``drain_mark``      write drains start at ``wr_hi_mark`` and end at ``wr_lo_mark``
``drain_wait``      a single write that a read waits on is drained at once
``merge_fill``      three queues' worth of partial writes with reads all finish
``merge_starve``    a merge read hit is not starved by write hits
``starve``          R1, W, R2 to one line with a write stream: R1 within the
                    drain limit
``aged_write``      a lone write waits for its age limit while reads stream
``aged_turn_read``  a read turn's first read needs a row change on a bank
                    whose aged writes wait on another row: the read within the
                    drain limit, a row change and six cycles, the first aged
                    write within a row change and six cycles after it
``aged_turn_drain`` the mirror case, aged reads on the bank of a drain's first
                    write: the write and then the first aged read each within
                    a row change and six cycles
``drain_ref_lend``  an aged write whose bank takes a per-bank refresh of 120
                    cycles (start limit 44) while reads to other banks are
                    ready: reads issue during the refresh, the write's row is
                    the first opened after it, within six cycles of its end,
                    the write follows within t_rcd and six cycles, and it comes
                    less than ``DRAIN_LIMIT`` after the write aged
``turn_ref_lend``   the mirror case, a read turn's aged read behind a refresh
                    of its bank while writes keep the count above the high
                    mark: writes issue during the refresh, the read's row and
                    the read follow with the same bounds, and the read comes
                    less than ``DRAIN_LIMIT`` after the turn could have started
``drain_ref_both``  an aged write and every ready read wait on refreshes for
                    longer than the start limit, and the reads' refreshes end
                    first: reads issue between the two ends, and the write
                    follows its own refresh with the bounds of
                    ``drain_ref_lend``
``scrub_cancel``    a clean scrub issues no write and the read and write behind
                    it on its line follow in order; then three write queues'
                    worth of scrubs all retire, a cancel meets a confirmation in
                    one cycle, and the write count ends at zero
``random``          mixed reads, writes, partial writes and scrubs on few lines,
                    link failures, poison, scrub cancels, hold, refresh claims,
                    grant refusals, idle-close precharges, reset in mid-traffic
=================== ===============================================================

``make -C dv/unit/sched test`` runs the directed tests and four random seeds
on the small build and nine runs on the large build. ``aged_turn_read`` and
``aged_turn_drain`` fail on the scheduler from before the aged claims were
limited to the class the bus serves (the read at cycle 489 against 106, the
write at 465 against 81). Each directed test was
also run against a copy of the RTL with its feature broken (the waited-on
mark, the drain limit, the age counters, the pending-hit rule, the age
matrix, the claim hold-off, the merge-read priority, the class order of
activates, the watermark, the chain release on a cancel, the write count on a
cancel), and each of those copies failed its test.

Open points
-----------

- ``rd_done`` is expected for merge and scrub reads as for AXI reads,
  including link failures.
- The testbench has no channel timing rules (tCCD, tFAW, turnarounds). Those
  come from ``ilo_timing`` and are checked at the top level.
