Top-level test plan
===================

The top-level testbench drives ``ilo_hbmc`` from its ports only. Each PC gets
an AXI master, a scoreboard with its own reference model and one stack model
on its PHY port. One APB master reaches the registers, and a small responder
answers ``phy_init_start_o`` and ``phy_train_req_o`` five cycles after they
rise. Both builds are compiled from the same sources, and the build is
chosen by the top parameters (``-G``).

=========================== ======================================================
File                        Contents
=========================== ======================================================
``dv/tb/ilo_tb_top.sv``     the DUT, interfaces, stack models, port checks, watchdog
``dv/tb/ilo_axi_master.sv`` AXI master with random valid gaps and ready stalls
``dv/tb/ilo_apb_master.sv`` APB4 master
``dv/tb/ilo_ref_model.sv``  reference model of the AXI-visible memory
``dv/tb/ilo_scoreboard.sv`` per-port transaction checks against the model
``dv/tb/ilo_tests*.sv``     the test bodies by group, included into the top
``dv/tests.mk``             builds and the regression list
=========================== ======================================================

Reference model
---------------

The model is a single-step function over what software can see of a PC:
for every line its 64 bytes and a poisoned flag. Unwritten lines read as
zero. A full-line write sets the line and clears the poison. A partial write
merges its bytes into a clean line and leaves a poisoned line poisoned.

The specification leaves some orders free, so the model keeps the writes to
each line in W order (which is their enqueue order) and checks a read visit
against a window of them. The window's lower end is the last write whose B
came back before the read's AR handshake. Its upper end is the last write
whose final W beat came before the first R beat of the visit, because a write
visit can only be enqueued after its last beat and a read's data only leaves
after its enqueue. The read must return exactly the line after some prefix of
the writes inside that window, as one whole line. Writes that every open and
future read must see are folded into the line's base value.

A controller reset drops posted writes that have not reached the stack. After
a reset the model therefore allows every state of a line from the last one a
read has shown to be in the stack onwards, and narrows again as full-line
writes arrive.

Scoreboard checks
-----------------

Every check below runs in every test.

* Exactly one B per AW, in AW order across IDs, after the burst's last W beat, and BRESP OKAY.
* R beats of one ID in AR order, the right number of beats, RLAST on the last beat only, RRESP OKAY or SLVERR.
* Every beat of a read visit carries the same whole line, and that line is allowed by the reference model. SLVERR is accepted only where the model has the line poisoned.
* No W beat is accepted before its AW.
* While ``rst_ni`` is low, from its second clock edge on, every AXI ready, B and R valid, ``pready``, every PHY command slot and the write data valid are low. (A reset that is low when the random initial state is set makes no falling edge, so in simulation the flops take it at the first edge.) The stack models do not listen during a reset, because write data cut off by a controller reset is no stack rule violation.
* No AXI transfer is accepted before the initialization sequence has put its 17 mode-register writes on every PC.
* The stack models report no rule violation (timing, bank state, parity, slot class, write data, refresh debt above ``REF_POSTPONE + 1``).
* A watchdog fails the test when no B or R arrives for 20,000 cycles with work open, or at the cycle limit.
* ``ref_limit_kept`` (``ilo_refresh_check``, bound into each channel) counts every bank's refresh debt from the PHY slots as the stack does, with the refreshes of an alert's dropped cycles owed again, and fails when a bank owes more than ``REF_POSTPONE + 1``, the stack's own limit. It is the concurrent assertion of the ``refresh-debt`` proof (formal document, Refresh manager).

A test ends with one line, ``PASS <test> build=<build> seed=<seed>`` or
``FAIL ...``, and a failing test also ends with ``$fatal``.

Tests
-----

Every test runs on both builds with random valid gaps on AW, W and AR and
random stalls on B and R, unless the table says otherwise. Cover points are
counted by the scoreboard and checked with ``require``, so a test that did
not reach its case fails. Every entry of the Required cover column is also a
named cover point (section Cover points), which ``make coverage`` counts.

==================== ===================================================== =====================================
Test                 What it checks                                        Required cover
==================== ===================================================== =====================================
``bursts``           INCR, WRAP and FIXED at every size from 1 to 64       WRAP, FIXED and narrow bursts seen
                     bytes and lengths 1, 2, 4 and 16, written, read back,
                     then rewritten with partial strobes while read
``narrow_wrap``      64-bit WRAP of 16 beats from address 72 (visits line  ten revisiting bursts
                     1, line 0, line 1), read, written and both at once
``partial``          random strobes on 16 lines with reads in between      100 partial line visits
``hazard``           16 IDs on 8 lines, mixed sizes and strobes            reads racing a write, races resolved
                                                                           both ways
``refresh_pb``       2:1 traffic for eight refresh intervals with          enough REFPB, no REFAB, stack
                     ``REF_POSTPONE`` 2 in per-bank mode                   debt check
``refresh_ab``       as above in all-bank mode (set while quiesced)        enough REFAB, no REFPB
``timing_program``   a second timing set from the seed, every              every listed rule met at exactly its
                     spacing and latency slower and ``T_REFI``             programmed spacing, refreshes keep up,
                     shorter, written while quiesced and given to          eight idle reads within 12 + t_rcd + rl
                     the stack models; 2:1 traffic in per-bank, then       of the new set
                     all-bank mode, then idle reads
``drain_hiwater``    600 narrow partial writes from 4 IDs, no gaps         at least ``WR_HI_MARK`` writes
                                                                           queued at once, no hang
``drain_wait_read``  one queued write, a read of its line, 16 IDs          the read completes within 800 cycles
                     streaming reads, ``WR_AGE_LIMIT`` 1023                (below the age limit)
``drain_r1wr2``      R1, W, R2 to one line while full-line writes stream   all three within 3,000 cycles,
                     on 8 other IDs                                        R2 sees W
``reset_traffic``    the controller reset twice under traffic, the stack   the accesses presented in the first
                     running on, then an access in the first cycle after   cycle after reset complete
``first_access``     AXI requests and an APB read presented from the first completion, ID read
                     cycle after power-on reset
``reset_regs``       two resets under traffic with a dead-pin mark set by  every register of the header at its
                     software on a pin stuck on the link, the scrubber on, reset value from the first cycles
                     interrupts enabled and pending, and a locked write to after reset, ``irq_o`` low, the held
                     ``TIMING0`` held with ``pready`` low when the reset   write not performed (PSLVERR when
                     comes; the master drops the held access at the first  carried), accesses of the first
                     reset and keeps it on the bus across the second       cycle complete, both resets met the
                                                                           held write
``reg_lock``         reset values, PSLVERR on unmapped addresses, refused  every listed PSLVERR and value
                     RWL, ``CTRL.REF_MODE`` and ``CMD`` writes under
                     traffic, then drain, quiesce, write, resume
``disable_traffic``  ``CTRL.ENABLE`` cleared while bursts are in flight,   open bursts complete within 3,000
                     some with W beats still to come                       cycles, nothing new accepted,
                                                                           ``STATUS.QUIESCED`` sets
``poison``           lines made uncorrectable in the stack (galois         SLVERR on the read ahead of the
                     vectors), read full and narrow, a full write behind   write, the partial write keeps the
                     a poisoned read, a partial write, a full rewrite      poison, the full write clears it
``poison_log``       as ``poison``, then the error log of each PC          ``CNT_UNCORRECTABLE``,
                                                                           ``CNT_MERGE_UNCORRECTABLE`` and
                                                                           ``FIRST_UE_ADDR`` match
``link_retry``       reads of written lines with 1, 2 or 3 link errors     RD count and ``CNT_LINK_RETRY`` per
                     caught by parity (OKAY, right data), a fourth copy    failure, ``CNT_LINK_EXHAUSTED``,
                     with one symbol error per codeword (OKAY) and one     ``CNT_CORRECTED`` and
                     uncorrectable (SLVERR), two errors in a 4-line burst  ``CNT_UNCORRECTABLE`` exact,
                                                                           ``FIRST_CE_*``, ``FIRST_UE_ADDR``
``link_retry_order`` an older read of one ID fails the link once, four     the error hits the older read, at
                     younger reads of that ID on the same row are sent     least one younger RD before the
                     once it is on the PHY, three rounds                   retry, R in AR order
``merge_link_fail``  8-byte write to a good line whose merge read fails    one WR to the line, SLVERR on full
                     the link four times and decodes uncorrectable, then   and narrow reads, merge counters
                     reads, then a full-line write                         and ``FIRST_UE_ADDR``, OKAY after
                                                                           the full write
``random``           everything mixed, shapes drawn from the seed          traffic in both directions
``random_hash``      ``random`` with ``CTRL.BANK_HASH`` set while quiesced traffic in both directions
``addr_map``         lines written and read one at a time: walking ones    every line at its mapped bank, row
                     over every mapped line bit with ``BANK_HASH`` clear,  and column with the hash off and on
                     walking zeros with it set, consecutive and random
                     lines (random bits above ``ADDR_W`` on the small
                     build) and the front-end document's example
``burst256``         256-beat INCR bursts at every size up to 16 bytes,    every 256-beat burst complete with
                     full and partial strobes, aligned and unaligned       256 beats and OKAY, the short bursts
                     starts, on IDs 0, 1, 31, 33, 62 and 63 with short     beside them complete
                     bursts of the same IDs between them; every page read
                     whole, then long reads and writes of the same pages
                     at once
``sched_order``      eight rounds of a read that opens a bank, an older    hits in age order before the miss and
                     miss to another row and eight younger hits; then      two ACT per round; drains that start
                     three rounds of writes sent one at a time up to       at the high mark and end at the low
                     ``WR_HI_MARK`` under a full read queue, with both     mark, no write below it while reads
                     marks drawn from the seed, no valid gaps or stalls    wait, the rest once none wait
``flow_ar_stream``   single-line ARs on 64 IDs every cycle into an empty   one AR taken per cycle while the
                     read queue, then twice the read queue to one bank     queue has room, ARREADY low 8 cycles
                     with row misses and a write drain to that bank        or more once full, one answer each
``flow_fatal_split`` ``ALERT_FATAL`` 1, the alert raised while a 16-line   nothing taken after the alert + 4,
                     read is split, another AR waits, a 16-beat write is   one answer per burst, RESP as in the
                     in W and reads and writes are queued                  specification, ``STATUS.FATAL``
``flow_same_line``   64 write and read pairs on one line, in one cycle or  read data as the reference model,
                     1 to 2 cycles apart, full, partial and narrow, with   races and held W ports seen
                     the write queue filled and B/R stalls
``flow_queue_bound`` scrubs every 64 cycles, twice the write and read      ARREADY held first with depth - 1 to
                     queue depth plus one to one bank, then both queues    depth + 3 reads open, every request
                     at once                                               answered within a derived bound
``flow_reset_enq``   three resets while every port handshakes each cycle,  all complete with the reference
                     then a write, a read and a hot-line read from the     model's data
                     first cycle after reset
==================== ===================================================== =====================================

``addr_map`` takes the place of every line from the address map of the
interface specification, which the testbench implements on its own
(``spec_map``), and compares it with the WR and RD that the stack model
executed for the line (bank group, bank, stack ID, the row the stack has
open and the column). It also reads the stored line through the stack's
backdoor at that place. The map implementation is checked first against the
worked example of the front-end document on the large build. Walking ones
and walking zeros keep the two phases on different lines, because a line
written under one setting sits elsewhere under the other. On the small build
the row is line bits 22:8, the 15 bits below ``ADDR_W``, and line bit 23 is
AXI address bit 29, which is ignored.

AXI4 allows 256 beats only for INCR bursts and a burst must not cross a 4 KB
boundary, so ``burst256`` uses sizes of 16 bytes and less. A 16-byte burst of
256 beats is a whole 4 KB page, or 64 line visits of four beats each. WRAP
and FIXED bursts stop at 16 beats and are left to ``bursts``.

``sched_order`` sees two rules of the scheduler document at the PHY through
the stack model's command log. The first is FR-FCFS: a row hit goes ahead of
an older miss, a bank is precharged for a miss only when no hit to it is
pending (until ``RD_AGE_LIMIT``), and among equals the oldest entry wins. In
each round read X opens bank B on row R, then an older miss M to another row
of B and eight hits H1 to H8 on R follow without gaps. The stack must execute
the RD of X, H1 to H8 in that order, and then M's RD, with one ACT of R and
one of M's row. tRAS alone would allow M's precharge after the fourth hit. A
round in which B is refreshed, or a PREA or REFAB comes, is not counted, and
at most two of the eight may be lost that way.

The second rule is the write drain. With an AXI read ready and no urgent
write, write mode starts when the write count reaches ``WR_HI_MARK`` and ends
when it is down to ``WR_LO_MARK``. The count follows the grants late, so a
drain may go up to four writes below the low mark. The test draws the marks
from the seed, sets ``WR_AGE_LIMIT`` to 1,023 so that no write becomes
urgent, and keeps the read queue full with reads of one stack ID, which issue
at about half the column rate. Reads and writes use different halves of the
port, so no read waits on a write. The writes of a round are sent one at a
time, each 12 cycles after the previous one's last W beat. The first WR of
the round must come after the last of them (a write is enqueued only after
its last W beat), the drain must take ``WR_HI_MARK - WR_LO_MARK`` to four more
writes, no WR may follow for 360 cycles while reads are served, and once the
reads stop the writes left must drain.

``timing_program`` is the only test that moves the DRAM timing parameters
away from the test timing set in both the controller and the stack models,
so it is what shows that the scheduler takes every spacing from the
registers. Each spacing is drawn above its test value and ``T_REFI`` below,
so a register the controller ignored would break a stack rule or the
refresh limit. The stack also counts command pairs that meet a rule at
exactly its spacing (``tight_count``), and the test requires such a pair for
tRCD, tRP, tCCD_S, tCCD_L, tRRD_S, tFAW, tRTW and tWTR_S, so those rules were
reached at the new values and not at larger ones.

``reset_regs`` checks what a reset does to the register side. Before each
reset the test leaves state in every kind of register: software marks a pin
that the stack model sticks on the link (so that write parity stays good), the
scrubber runs at its shortest interval, every interrupt is enabled and
``irq_o`` is high. It then clears ``CTRL.ENABLE`` with traffic still in the
queues and drives a locked write to ``TIMING0`` by hand, and the reset comes
after 2 to 24 cycles of ``pready`` low. In the first round the APB master
drops the access at the reset, as a master in the same reset would. In the
second it keeps the access phase on the bus, so the register block sees an
access phase with no setup phase after the reset. ``CTRL`` resets with
``ENABLE`` set, so PSLVERR is the only answer that leaves the write
unperformed, and the test requires it. The pin is released at the reset, and
the reads of the header table start in the first cycle after it, as in
``reg_header`` after power-on.

A refresh sits in the command window for a few cycles, and ``STATUS.QUIESCED``
is clear while it does. The tests therefore retry a locked-register write that
is refused after ``QUIESCED`` was read as set, after a random pause of up to 23
cycles, and print a ``NOTE`` line for every retry. Twenty refusals in a row
fail the test.

Read-link errors
----------------

The link tests inject through the stack model. A link error that parity
catches hits the next RD on the PHY, so every test keeps a single read (or
one burst) in flight while its errors are pending, and it logs the RD and WR
commands of slot 2 to count them per line. RD and WR carry no row, so the
lines of one test that share a bank use distinct columns. The first three
failures of a read use random symbol errors. On the fourth copy the
correctable error is one symbol per codeword at known positions, and the
uncorrectable one is a received word from the galois vectors (three or four
symbol errors, reported uncorrectable) whose beat-group parity, computed from
the data layout of the interface specification, is not zero. The decoder
sees only the syndrome, so that word stays uncorrectable on top of any stored
line.

The reference model has no transient errors, so a test marks a line
poisoned in the model just before a read that must answer SLVERR. After the
uncorrectable read in ``link_retry`` a full-line write clears it again. In
``merge_link_fail`` the mark goes in before the partial write, so that the
old data with OKAY, or the merged data with OKAY, fails the check.
``CNT_UNCORRECTABLE`` may or may not count the merge read itself, and the
test accepts both.

Recovery
--------

The recovery tests fail commands and write data in the stack model and
check what the controller does about it at the PHY and on AXI. The stack
model keeps the list of reads, writes and mode-register writes it dropped and
a record per alert (stack model document, section Owed commands), so the
tests can tell a replay from a new command and measure the time from the
alert to the first replayed read or write. Every recovery test checks, on
top of the scoreboard:

* nothing owed is left once the stack is out of its error state, and owed
  reads and writes were executed again oldest first,
* no REFPB or REFAB reaches the PHY after an alert before the recovery's PREA
  and ``t_rp`` after it (a refresh in the cycle right after the alert is
  only printed as a ``NOTE``, except in ``alert_ref_before_clear`` and
  ``alert_ref_open_bank``, which test that rule),
* ``CNT_ALERT`` equals the alerts the stack raised,
* the lines the traffic used read back as the reference model allows.

Directed faults hit the next matching command outside the error state, so a
test arms a fault and waits for the stack's record of it. Traffic runs on
every PC, and the faults go to one PC at a time.

============================ ========================================================== ===================================
Test                         Stimulus                                                   Required
============================ ========================================================== ===================================
``alert_read``,              six alerts per PC on a RD, a WR or a REFPB under random    the alert names the command, reads
``alert_write``,             traffic                                                    or writes dropped in at least one
``alert_refresh``                                                                       round
``alert_window``             a RD fails in a stream of reads at full column rate        at least ``alert_lat`` column
                                                                                        commands dropped and replayed
``alert_clear_parity``       a RD or WR fails, then the clearing write                  the second alert names the MRW
``alert_clear_ref``          a REFPB fails, then the clearing write                     as above
``alert_replayed``           a RD or WR fails, then its first replay                    the second alert names a RD or WR
``alert_recovery``           a RD or WR fails, then the clearing write, the PREA, the   five alerts per round, nothing owed
                             replay's ACT and the replayed command in turn              is lost
``alert_edge``               a REFPB fails in slot 3 beside a RD or WR that the stack   that command runs exactly once
                             executed in slot 2 of the same cycle
``alert_reset``              reset between an alert and its clearing write              clearing write first after reset,
                                                                                        nothing dropped, ``REF_POSTPONE +
                                                                                        1`` REFAB, 17 MRW
``fatal``                    ``ALERT_FATAL`` 3: a RD fails, then two clearing writes,   SLVERR for outstanding reads, no
                             with 24 reads outstanding; later a reset with the stack    new AR or AW taken, MRW and REFPB
                             in its error state                                         go on, ``STATUS.FATAL``,
                                                                                        ``CNT_FATAL``, ``PC_INT_STATUS``,
                                                                                        the other PC keeps working, the
                                                                                        reset sequence as above
``wpe_resend``               full-line writes that fail write parity 1, 1, 2 and 3      one WR more per failure,
                             times                                                      ``CNT_WPE_REPLAY``, clean reads
``wpe_exhaust``              writes that fail 4, 4 and 3 times                          four WR at most, the line read back
                                                                                        corrected, ``CNT_CORRECTED`` and
                                                                                        ``FIRST_CE_*``, no
                                                                                        ``CNT_LINK_EXHAUSTED``
``alert_ref_writes``         writes to bank B keep coming while B refreshes; another    writes to B queued at the alert,
                             command fails during the refresh, or B's REFPB fails       every write read back
``alert_ref_before_clear``   ``REF_POSTPONE`` 1, an urgent REFPB fails                  the refresh issues again within one
                                                                                        interval
``alert_ref_open_bank``      ``REF_POSTPONE`` 1, a RD to the bank whose refresh falls   B's REFPB issued during a recovery
                             due next fails, swept over 12 offsets
``hazard_retire_same_cycle`` R1, W and R2 to one line with W swept over 24 cycles       all three complete, R2 sees W
                             after R1's RD
``alert_lat_long``           ``ALERT_LAT`` 12 (above ``RL``, set while quiesced): a RD  only the lost read counts in
                             fails, a RD is lost on the link, then both in one round    ``CNT_LINK_RETRY``, the dropped read
                                                                                        runs once more, the lost one twice
``alert_link_same_cycle``    a link error on the first RD of a 9-line burst and a       ``CNT_LINK_RETRY`` and ``CNT_ALERT``
                             command-parity fault on the RD 1 to 8 later                1 each, ``FIRST_ALERT``
``alert_refresh_owed``       ``REF_POSTPONE`` 1, 16 rounds: RD to other banks, the      the stack refreshed the bank of an
                             first of them failing, then a RD to bank B, with B's       owed read and the hook fired in at
                             refresh due 2 cycles before to 28 cycles after the         least one round, the replay after
                             failing RD (four RD in other stack IDs on the large        that alert is the read to B behind
                             build, one RD in the next bank group with both rows        its refresh, within 64 cycles, every
                             opened beforehand on the small build); the stack hook      read OKAY
                             fails the next command while a REFPB runs on the bank of
                             the oldest owed read; no valid gaps or stalls
``alert_wpe_replay``         ``WL`` 2 and ``WPE_LAT`` 3 to ``t_rcd + 2`` (set while     in every round a RD of R on the PHY
                             quiesced), one round each: a WR of W fails command parity, two or more cycles after W's error
                             a RD of R in another bank group follows it within the      comes after W's resend, and in at
                             alert latency, and W's replayed WR fails write parity      least one round R's RD was legal
                                                                                        in that cycle
``alert_rd_late``            ``RL`` 31 and ``PHY_RD_DELAY`` 7 with ``ALERT_LAT`` 1, 4,  in at least one round a dropped RD
                             8, 12 and 16 (set while quiesced), four rounds each: eight executed again before its data
                             RD to four bank groups in three IDs with two WR among      slot, every line read once, no
                             them, and the first to fourth RD of the round fails        ``CNT_LINK_RETRY`` or
                                                                                        ``CNT_LINK_EXHAUSTED``, every read
                                                                                        OKAY, ``rd_dropped_after_replay``
``alert_refab``              all-bank refresh and ``REF_POSTPONE`` 1 (set while         a dropped REFAB for each failing
                             quiesced): four rounds of a failing REFAB, RD and WR, then REFAB and the next REFAB within half
                             command-parity faults at 0.15 % per command and            an interval of its alert, nothing
                             write-parity faults at 1 % per write for 8,000 cycles      owed at the end, first replay within
                                                                                        64 cycles of every alert
``alert_replay_tight``       every spacing 1 and ``ALERT_LAT`` 8 to 16 from the seed    every replayed PREA, PRE, ACT, RD
                             (set while quiesced), eight rounds per PC: two columns of  and WR in the cycle that the replay
                             one row and one of another row in bank A, one access to    rule gives, owed commands of all
                             bank B and up to three more, reads and writes in an order  three kinds (row hit, bank closed,
                             from the seed, the first RD or WR of the batch fails       bank open on another row)
``alert_clear_chain``        ``ALERT_FATAL`` 0 (set while quiesced): a RD fails among   every clearing write within 256
                             16 reads and four writes, then the next 50 to 64 clearing  cycles of its alert, the one after
                             writes from the seed, then nothing fails                   the last failure gets through,
                                                                                        every transaction OKAY,
                                                                                        ``CNT_ALERT`` one per alert, no PC
                                                                                        fatal
``random_recovery``          random traffic with command-parity faults at 0.15 % per    both kinds injected,
                             command and write-parity faults at 1 % per write for       ``CNT_WPE_REPLAY``, no PC fatal
                             15,000 cycles
``recovery_full``            ``random_recovery``'s faults for 12,000 cycles with the    AXI held back for a quarter of the
                             AXI queues kept full (64 bursts queued, 128 open per       window, first replay within 64
                             direction, no valid gaps or stalls), the scrubber at an    cycles of every alert, nothing
                             interval of 64 and a cell error on a line ahead of it      owed, ``CNT_WPE_REPLAY``, at least
                                                                                        half the idle scrub rate, the line
                                                                                        written back corrected, no PC fatal
``random_link``              ``random_recovery``'s faults for 10,000 cycles, caught     ``CNT_LINK_RETRY`` and
                             link errors at 3 % per read, and every 300 to 700 cycles   ``CNT_LINK_EXHAUSTED`` equal to the
                             a caught link error on the next RD with a command-parity   retried and exhausted copies and
                             fault on one of the next three column commands             together to the link errors
                                                                                        injected, ``CNT_CORRECTED``,
                                                                                        nothing uncorrectable,
                                                                                        ``CNT_WPE_REPLAY`` and
                                                                                        ``CNT_WPE_EXHAUSTED``, an alert
                                                                                        within 32 cycles of a link error,
                                                                                        no PC fatal
============================ ========================================================== ===================================

Three tests are the counterexamples of the recovery models (recovery model
document, section Counterexamples): ``alert_ref_before_clear``,
``alert_ref_open_bank`` and ``hazard_retire_same_cycle``. ``alert_wpe_replay``
is the open case of the cycle model in the retry engine (same document). The models'
``alert_clear_parity`` case is ``alert_clear_parity`` together with
``alert_clear_ref``, and ``merge_link_fail`` is the read-link test of that
name. ``alert_wpe_replay`` reads the order from the stack model's command log
and the cycles in which R's RD met every stack rule (stack model document,
Other hooks). The retry engine takes a write-parity error in the cycle after
it is on ``phy_wpe_i``, so a RD on the PHY in the cycle after the error was
granted before the write was owed again and may go first. The test turns off
the valid gaps of the AXI master, pushes R's AR 0 to 15 cycles after W's AW
(two passes at most) until the alert drops both, and keeps that delay for the
next round. The stack raises no write-parity error before the
data has come, so ``WPE_LAT`` starts above ``WL``.
name. The cycle at which a write is compared at enqueue cannot be seen at the
ports, so ``hazard_retire_same_cycle`` sweeps the write over every cycle
around the retirement of the read instead of forcing that exact cycle.

``alert_rd_late`` reaches a read that an alert drops and the recovery
replays while the dropped copy is still in the read path. With ``RL`` 31 and
``PHY_RD_DELAY`` 7 the data slot of a read is 38 cycles after its RD, and
with a short ``ALERT_LAT`` the replay comes well before that. The dropped
copy must then have no effect: it takes none of the replay's data, it is no
link failure and it is not replayed twice. A monitor of the test keeps every
RD on the PHY with the row of its bank's last ACT, and the stack model's
command log gives the RDs that the stack executed. A RD that the stack did
not execute in its own cycle was dropped. It counts as reached when the stack
executed a RD to the same bank, row and column after it and before its data
slot. The test prints each such replay with the cycles left to the data slot,
and fails when no round reaches the case. With ``ALERT_LAT`` 16 a replay comes at
most one cycle before the data slot of its dropped read, so the sweep ends at
the edge of the case.

``alert_clear_chain`` runs a long chain of restarts. With
``CTRL.ALERT_FATAL`` at 0 the limit is off, so no number of failing clearing
writes may make the PC fatal, and the recovery must complete with the first
clearing write that gets through. The test follows the chain at the PHY.
After every alert it expects the next clearing write, and after every failing
one its alert. The specification bounds the first replay at 64 cycles after
an alert with the test timing set, and the clearing write goes ahead of that
replay, so we allow four times that (256 cycles) per restart. When a clearing
write is missing for longer, the test ends at once with a FAIL that gives the
alert, the cycle by which the write was due and the cycle of the check. A
hang therefore ends the run within a few thousand cycles, long before the
stall watchdog. ``+CHAIN_FAILS=<n>`` replaces the number of failures drawn
from the seed.

On the design as it stands the chain stops once the failing clearing writes
and the owed reads and writes together reach 48, which matches the rows of
the command window (retry engine document, Known limits). In ``make tb-run TB_B=small
TB_T=alert_clear_chain TB_S=1`` the seed draws 57 failures and seven commands
are owed. Alert 42, on the 41st failing clearing write, is on the PHY at
cycle 2227, and no clearing write has followed by cycle 2484. The PC is not
fatal and the reads stay open. With ``+CHAIN_FAILS=40`` the same run passes.
With eight commands owed (small build seed 2, large build seed 1) 39
failures pass and 40 hang. All four runs are listed in ``TB_KNOWN_FAIL``,
and the test has no named cover point while it only fails.

The time from the alert on ``phy_alert_i`` to the first replayed read or
write on the PHY is printed as ``PERF alert_replay`` (and
``alert_replay_stream``, ``alert_replay_restart``, ``alert_replay_long``,
``alert_replay_random`` from the tests of those shapes) with the target of 64
cycles, the worst recovery of the test per PC. Every test that prints it
fails when that recovery misses the target. ``alert_lat_long`` runs with
``ALERT_LAT`` 12, outside the test timing set for which the specification
gives the bound, so it prints ``alert_replay_long`` without a target. The
interface specification holds the same bound when the stack is refreshing
the bank of the oldest owed command. ``alert_ref_open_bank`` looks for that
case and prints it as ``PERF alert_replay_refresh``, checked against the
same target, when it finds it, or a ``NOTE`` when no replay of its 12
attempts waited behind a refresh.

A refresh can also start during a recovery. With ``REF_POSTPONE`` 1 a
per-bank refresh is urgent from its rotation tick, and the refresh manager
does not yield to recovery. ``alert_refresh_owed`` places bank B's tick
between a read to B and the recovery's precharge-all, behind four older owed
reads on other banks. The retry engine opens their banks first, so B's REFPB
can go out before the read to B is replayed. With one owed read ahead, the
engine opened B two cycles after the first replay's activate, ahead of the
refresh, in every round. A failing read to B itself cannot reach the case at
all, because the activate of the first replay goes ahead of the refresh.

The test takes B's tick from the REFPBs it has seen, one per bank every
``(t_refi >> log2(banks)) * banks`` cycles (1,536 on the large build, 1,552
on the small one). Once that refresh runs under the oldest owed read, the
stack hook ``owed_refresh_error`` (stack model document, Fault injection)
fails the next command, so the next recovery starts with B busy for up to
``t_rfc_pb``. That refresh was on the PHY before the failing command, so the
bound of 64 cycles holds for it. The stack's ``owed_refresh_count`` and the
record of the second alert show that a round reached the case, and the test
fails when none does. It prints the worst of those recoveries as ``PERF
alert_replay_owed_refresh`` and the worst of all its recoveries as ``PERF
alert_replay_refresh_owed``. Its seed changes only the rows and columns of
the reads, because their timing follows the refresh rotation. On the small
build it opens the rows of B and of the read ahead before the round, so the
read to B is a row hit and is dropped with the failing read. The engine then
opens B two cycles after the first replayed activate, ahead of B's refresh,
so the test fails there and is a listed known failure. For each round that
drops the read to B without a refresh under it, the test prints the
commands the stack executed from the alert to B's REFPB.

``alert_refab`` is the all-bank counterpart of ``alert_refresh``. With the
test timing set a REFAB comes ``t_rp`` plus two cycles after the last
precharge and nothing follows it within ``ALERT_LAT``, so only a failing
REFAB itself is dropped. The dropped refresh is owed again, and with the
channel count at one the refresh manager blocks activates and sends it once
the recovery's PREA has closed every bank (17 cycles after the alert in the
runs so far). A forgotten one would only come with the next tick, so the
test requires the next REFAB within half an interval of the alert. Four
forgotten ones would also pass the stack's limit of ``REF_POSTPONE + 1``.
The test requires the 64-cycle bound of the first replay for every
recovery, because in all-bank mode no refresh that the stack executed can
hold the bank of an owed command.

``alert_replay_tight`` is the counterexample of the replay proof (formal
document, Retry engine, Replay limit), in which the engine lost a cycle after
the precharge-all and after each of its own precharges and activates when
tRP or tRCD was one cycle. The test programs every spacing to one cycle,
gives the same set to the stack models and then drops a small batch of reads
and writes with one alert per round. A monitor of the test keeps every
command on the PHY. The failing command and everything up to the clearing
write were dropped, so the reads and writes among them are the owed column
commands, in window order, each with the row of the last ACT sent to its
bank. From the clearing write on, the test rebuilds the replay from the
rule. The PREA comes first, and then for each owed command a PRE when its
bank is open on another row, an ACT when the bank is closed, and the column
command. Every one of them is expected in the first cycle after the command
before it in which it meets every stack rule, against what the stack
executed before the failure, the clearing write, the replay so far and any
refresh that the refresh manager sent in between. So the PREA is expected
one ``t_mrd`` after the clearing write, and with every spacing at one cycle
each replayed command one cycle after the one before. The delay from the
alert to the clearing write is not given by the specification, and the test
takes the clearing write where it sees it.

The test fails on any command whose cycle differs, and prints the command,
its expected cycle and the cycle seen. It also fails on any other command
before the last replay except a refresh or its precharge, on an owed command
that is never replayed, and when its count of dropped reads and writes
differs from the stack's. For example, with ``ALERT_LAT`` 15 a read of bank
8, a read of bank 10 on row R1, a write of bank 10 on row R2 and a write of
bank 10 on R1 are owed. After the clearing write in cycle C the test expects
the PREA in C + 1, ACT and RD of bank 8 in C + 2 and C + 3, ACT and RD of
bank 10 in C + 4 and C + 5, then PRE, ACT and WR in C + 6 to C + 8 and again
in C + 9 to C + 11. The batch puts two columns of one row and a column of
another row in one bank, so that all three kinds come up, and the test
requires each of them on each PC over its eight rounds. It
prints the time from the alert to the first replayed read or write as
``PERF alert_replay_tight`` without a target, because the 64-cycle bound is
given for the test timing set.

On the retry engine as it was before the lookup through the slot registers,
the test fails on its first round (small build, seed 1). The ACT of bank 8
after the PREA is expected in cycle 1887 and seen in 1888, and its RD is
expected in 1888 and seen in 1890, which is the lost cycle of the proof.

``random_link`` mixes the two kinds of recovery. A read that the stack
executed and sent with a caught link error is a link failure even when an
alert drops the commands after it, and a read that an alert dropped sent
nothing, so it keeps its try count. The stack model's copies of every
executed read therefore decide each count, with the rule of the read path:
a copy that fails parity is retried unless it is the fourth failure in a row
of its line, which goes to ECC. The test requires the stack's link errors to
equal the retried plus exhausted copies, and ``CNT_LINK_RETRY`` and
``CNT_LINK_EXHAUSTED`` to equal those two numbers. At the rates used, an
exhausted read is rare. ``CNT_ALERT`` must equal the alerts the stack raised,
as in every recovery test.

``recovery_full`` runs the faults of ``random_recovery`` with the AXI masters
far ahead of the controller, so the read and write queues stay full while
alerts, resends and scrubs go on. Scrubs and replays use entries that AXI
traffic cannot take, so the test holds them to the bounds they have on a
quiet channel: the first replay within 64 cycles of every alert and at least
half the idle scrub rate, as in ``scrub_traffic``. It counts the cycles in
which AR or AW waited for ready, and requires them for at least a quarter of
the window, so a run whose queues were not full fails.

``alert_window`` prints the time from the alert to the last replayed command
of a full window as ``PERF replay_window`` without a target, because the
requirements give none.

``FIRST_ALERT`` is checked against the command the stack failed, with the
fields that the command does not carry (the row of a RD or WR among them) at
zero, as the register description gives them.

Fatal state, training and reset
-------------------------------

These tests take a PC to the fatal state, or put an alert next to a
retraining or a reset. The fatal tests keep a list of the bursts they issue.
Once the fatal alert is on ``phy_alert_i`` (cycle A), every burst whose AW or
AR was taken must be answered within 2,000 cycles, and a burst still open then
ends the run at once with a FAIL line that gives its handshake cycle, the W
or R beats it got and A. A B sent in cycle A or earlier must be OKAY, and a B
sent after A + 4 must be SLVERR. The specification gives no cycle in which
the PC acts on the alert, so we leave those four cycles free. In these tests
the scoreboard takes a SLVERR B (``fatal_bresp``) and does not count that
write as performed, because it may or may not have reached the stack.
Bursts that were never taken are removed from the master, since a fatal PC
takes no new work. An AW, AR or W beat that is already on the port stays
valid to the end of the run, because AXI does not let a master withdraw it.
A run goes on past a failed assertion with exit status 0, since the error
limit is raised for the stack model's messages, so every top-level run also
fails when its log holds a failed assertion.

======================= ========================================================== ===================================
Test                    Stimulus                                                   Required
======================= ========================================================== ===================================
``fatal_writes``        ``ALERT_FATAL`` 1: twelve 16-beat full-line INCR writes,   every taken AW answered once in AW
                        W offered in 30 % of cycles, B always ready, and any       order with all its W beats taken, B
                        command failing 20 to 200 cycles in (from the seed)        OKAY up to A and SLVERR after A +
                                                                                   4, at least one burst open at A
``fatal_link_count``    ``ALERT_FATAL`` 1 (odd seeds) or 2 (even seeds): 40        every read answered once, SLVERR
                        single-line reads with no gaps, the first RD fails, then   after the fatal error,
                        every clearing write until the PC is fatal, no link error  ``CNT_LINK_RETRY`` and
                                                                                   ``CNT_LINK_EXHAUSTED`` 0,
                                                                                   ``PC_INT_STATUS.LINK_RETRY``
                                                                                   clear, ``CNT_ALERT`` equal to
                                                                                   ``ALERT_FATAL``
``fatal_assert_replay`` ``ALERT_FATAL`` 2: four-beat full-line writes over three   no design assertion fires, the WR
                        banks streaming with no gaps until A, the third to ninth   before the failing replay at its
                        WR fails, then the replay of the last owed write           alert horizon in cycle A or A + 1,
                                                                                   every write answered as in
                                                                                   ``fatal_writes``
``fatal_assert_enq``    ``ALERT_FATAL`` 1, scrubber at an interval of 16: 160      reads open at A, no design
                        bursts, every fourth an 8- to 16-line read and the rest    assertion fires, every taken burst
                        random with narrow partial writes, any command failing     answered
                        100 to 400 cycles in
``train_alert_seq``     ``CTRL.ENABLE`` clear, ``ALERT_FATAL`` 0, ``T_REFI`` of    a REFPB failing between the
                        24 cycles per bank, the PHY acknowledging in the cycle     ``CMD.RETRAIN`` write and the
                        after the request, up to 12 retrainings each written 0 to  request in at least one round,
                        23 cycles before a refresh falls due, and the next REFPB   only the clearing write and then
                        of one PC fails in each                                    the PREA after every alert, each
                                                                                   alone in its cycle, every
                                                                                   retraining ends with
                                                                                   ``TRAIN_DONE``, no time-out and
                                                                                   ``PHY_RD_DELAY`` kept, traffic
                                                                                   afterwards
``reset_alert_init``    a column command fails under random traffic, ``rst_ni``    the clearing write alone is the
                        falls 0 to 4 cycles later for 1 or 2 cycles, and           first command on every PC, no
                        ``ALERT_LAT`` (set while quiesced) puts the alert 3 to 8   earlier than ``INIT_SETTLE + 3``
                        cycles after ``rst_ni`` rises                              cycles after ``phy_init_done_i``,
                                                                                   the reset sequence of
                                                                                   ``alert_reset``, traffic afterwards
======================= ========================================================== ===================================

In ``train_alert_seq`` a monitor follows every alert at the PHY. From the
second cycle after it, the only commands allowed are the clearing write and
then the precharge-all, each alone in its cycle, because the stack executes
the slots of a cycle in order and would drop anything beside them. A command
in the cycle right after the alert was granted before the alert could be
seen, so it is printed as a ``NOTE``. The stack model checks the rest: a
dropped alignment ACT followed by the alignment RD is a RD to a closed bank.
An alert that comes from the fall of the request on may fail the alignment
(registers, Retraining), so ``ALIGN_FAIL`` is accepted only in those rounds.
``PHY_RD_DELAY`` stays 0 in every round, because the stack keeps its delay.

In ``fatal_assert_replay`` the alert horizon of a WR on the PHY in cycle
``C`` is ``C + max(ALERT_LAT, WPE_LAT) + 2``, and the replays before the
failing one go back to back, so the replayed WR just before it reaches its
horizon in the first or second cycle of the fatal alert. That is the
write that no confirmation may reach. The cycles come from the stack's
command log and its record of the fatal alert.

``reset_alert_init`` sets ``ALERT_LAT`` to the sum of the three draws plus
one, so that the alert comes the drawn number of cycles after ``rst_ni``
rises. A WR on the PHY shortly before ``rst_ni`` falls gets no data, and the
stack model takes it as cut by the reset (Stack model, Controller
reset). The reset puts ``LATENCY`` back to its reset value, so the stack
models take the test timing set again once the alert is out. The
specification does not say whether such an alert counts in ``CNT_ALERT``,
so the test clears the error log once initialization is done and checks only
the order of the commands.

Performance
-----------

The performance tests run with the test timing set, refresh on and scrubbing
off, ``perf_stream`` and ``perf_mixed`` on the large build and
``perf_latency`` on both builds. They drive without valid gaps or ready stalls,
because a stalled master would measure itself. Utilization is the number of
cycles with a RD or WR command in slot 2 over all cycles of the window, per
PC. Each figure is printed on one line as ``PERF`` with its target and OK or
MISS, and is checked with ``require``, so a missed target fails the test. A
run that fails this way is listed in ``TB_KNOWN_FAIL`` and in the known
issues of the README until the target is met. The utilization targets are
for the large build, because the small build is meant for parts that do not
need full rate. ``dead_pin_stream`` prints its utilization on the small build
without a target (66.2 % in the run ``small:dead_pin_stream:1`` of ``make
test``).

================ ======================================================== =================
Test             Traffic and window                                       Target
================ ======================================================== =================
``perf_stream``  64-beat INCR reads of consecutive lines, 16 IDs,         90 %
                 window of 4,000 cycles after 1,000 cycles of warm-up
``perf_mixed``   single-line reads and full-line writes, 2 to 1, random   70 %
                 lines of the whole port, 64 IDs, window of 6,000 cycles
``perf_latency`` one read at a time after 200 idle cycles, AR handshake   26 cycles
                 to first R beat, median and worst of 8, PHY read delay 0 (12 + t_rcd + rl)
================ ======================================================== =================

The eight reads of ``perf_latency`` are reads whose bank has no refresh
under way at the AR handshake, as the interface specification defines the
figure. The testbench knows this from the refreshes it has seen on the PHY
(``t_rfc_pb`` after a REFPB of the bank, ``t_rfc_ab`` after a REFAB). A read
that meets a refresh is left out of the figure and reported on a PERF line
of its own, with their count, their worst latency and the worst part of it
after the refresh ended. The test draws reads until it has eight without a
refresh (at most 24), and it fails if the worst of the eight misses the
target.

Refresh
-------

The refresh tests hold the controller to the refresh limit of the stack rules
in the cases where something else holds refresh back (a training request, a
PC whose initialization is stuck), and to the bounds that refresh itself must
not break: the idle read latency, the first replay after an alert and a
locked write with nothing outstanding. On top of the stack's own
``REF_LATE`` check, the tests that are about the limit sample the stack's
debt of every bank in every cycle and fail when one owes more than
``REF_POSTPONE + 1``.

===================== ========================================================== ===================================
Test                  Stimulus                                                   Required
===================== ========================================================== ===================================
``train_postpone1``   ``REF_POSTPONE`` 1 (odd seeds) or 2 (even seeds) and       time-outs and late acknowledges
                      ``CTRL.ENABLE`` clear: 16 retrainings whose acknowledge    both seen, no bank of either stack
                      comes in the last quarter of the request or never, up to   above ``REF_POSTPONE + 1``
                      one ``T_REFI`` apart
``idle_ar_refresh``   idle channel, no valid gaps or stalls, one read at a time  both banks and every offset on
                      to a closed bank, its AR 1 to 4 cycles before the next     every PC, every read within 26
                      REFPB of its stack ID to that refresh's bank, or 0 to 4    cycles (12 + ``t_rcd`` + ``RL``)
                      cycles before it to another bank of the stack ID
``alert_wpe_refresh`` large build, three rounds per PC: full-line writes         first replay within 64 cycles of
                      streaming over two pages of one bank group until both      every alert, every replayed column
                      banks are past their refresh slot, then a WR fails write   command to an open row in its first
                      parity, the next WR command parity and the first clearing  legal cycle, one of them right
                      write too                                                  after a replayed resend
``init_stuck_pc``     large build: PC0's link fails every command from one MRW   the sequencer has ended, PC1's
                      of the mode-register table on (drawn from the seed),       debt within ``REF_POSTPONE + 1``
                      every clearing write included, with ``REF_POSTPONE`` 2     until 12 ``T_REFI`` after that
                      (odd seeds) or 8 (even seeds)
``lock_postpone1``    ``CTRL.ENABLE`` clear and ``REF_POSTPONE`` 1, a REFPB      no write refused
                      every 15 cycles with ``ALERT_LAT`` 25 (odd seeds) or every
                      24 cycles with ``ALERT_LAT`` 23 to 31 (even seeds, the
                      reset ``T_REFI`` on the large build), then eight writes
                      of ``TIMING0`` with its own value
===================== ========================================================== ===================================

``idle_ar_refresh`` needs the time of a refresh that has not happened yet.
It learns the per-bank rotation from the PHY, and takes a bank's next REFPB
to be its last one plus the spacing of its last two. A correct controller
may hold that REFPB back for the read, so the offset is taken from the
predicted cycle and not from the REFPB seen. The test aims the AR with the
lag from push to handshake of the read before, and draws again when the
handshake misses its cycle or the read's bank turns out to be refreshing.
Each read is measured like ``perf_latency``, from the AR handshake to the
first R beat. A REFPB due in the cycle of the handshake was granted before
the controller could see the AR, so it is under way at the handshake and
the read to its own bank is not an idle read. That bank is therefore aimed
at from 1 cycle before its refresh, and other banks from 0 cycles.

``alert_wpe_refresh`` keeps two pages of one bank group busy, so that both
banks stay open past their slot in the rotation and owe a refresh when the
faults are armed. Writes to one bank group are at least ``t_ccd_l`` apart,
so the write-parity error of the first WR comes before the alert of the
second. The replay check uses the PHY monitor of ``alert_replay_tight``. The
commands from the failing WR up to the first clearing write that got through
were dropped, and the reads and writes among them are the owed list in window
order. The resend of the write that failed write parity keeps that write's
place ahead of them, whether it was dropped or not yet sent when the alert
came. For each replayed column command whose row was open when the replay
before it went out, the expected cycle is the first one after that replay in
which it meets every stack rule against what the stack executed, refreshes
of the refresh manager included. The write that failed write parity is taken
from the stack's command log, so the pairs that follow its replayed resend
can be counted.

In ``init_stuck_pc`` nothing reaches PC0's stack after the failing MRW, so
that stack gets no refresh limit. The test polls ``STATUS`` every 64 cycles
until the sequencer has ended its wait (``SEQ_BUSY`` clear, or
``SEQ_TIMEOUT`` or ``INIT_DONE`` set) and then watches PC1 for 12 more
intervals. With ``REF_POSTPONE`` 2 an unrefreshed PC1 passes the limit while
the sequencer still waits, and with 8 only after it has given up.

``lock_postpone1`` follows the register description, Locked registers: with
``CTRL.ENABLE`` clear and nothing outstanding a locked write is never
refused, and urgent refreshes during the wait only lengthen it. Each write
reports its wait and the REFPB issued during it.

Data errors
-----------

These tests put errors into the stack model and check what comes out at AXI
and in the error log. Stored-symbol errors are XORed into the stack's array
through its backdoor (``cell_error``), so they stay until the line is
rewritten, and link errors and lost reads go through the directed link hooks.

The outcome of a pattern of three or more symbols is decided offline.
``dv/ecc/gen_cell_patterns.py`` draws error patterns on the all-zero codeword
with galois and writes ``dv/tests/cases/cell_patterns.txt``, one line per
test line with its error, the status of each codeword and, where galois
decodes the pattern to another codeword, that codeword (the delta). Because
the code is linear, a stored codeword ``c`` with the error ``e`` reads back as
``c`` XOR the decoding of ``e``. A test tells the model about a line before it
reads it: an uncorrectable line is marked poisoned, and a miscorrected one is
given its new contents (``alter_line``), so that the usual window check
applies.

The testbench also has its own decoder (``ilo_rs_ref`` in the reference model
file), written from the code's definition in the interface specification. It
searches every single position and every pair, so it is slow but simple. The
cell and random tests first run it over every line of
``dv/tests/cases/rs_vectors.txt`` and require it to agree with galois on
status, data, check symbols and corrected positions.

======================== ================================================ ========================================
Test                     Stimulus                                         Checked
======================== ================================================ ========================================
``cell_errors``          22 lines with one to four stored-symbol errors   OKAY with the written data where
                         in one or both codewords (data and check         corrected, the miscorrected data where
                         symbols), read alone, then twice at once on      galois says so, SLVERR where
                         random IDs, full and narrow; partial writes to   uncorrectable; ``CNT_CORRECTED``,
                         a corrected and an uncorrectable line            ``CNT_UNCORRECTABLE``, ``FIRST_CE_*``
                                                                          (address and symbol registers) and
                                                                          ``FIRST_UE_ADDR``; no link retry
``ecc_latency``          pairs of idle reads to two columns of one row,   every corrected read at most 6 cycles
                         a clean one, then one with one or two symbol     slower than the clean read of its
                         errors per codeword, until eight pairs meet no   pair, eight such pairs within 40,
                         maintenance (40 pairs at most)                   ``CNT_CORRECTED``; PERF worst pair
``ecc_sweep``            every single symbol of both codewords and        OKAY with the written line on every
                         every pair of symbols of each codeword (two      read, ``CNT_CORRECTED`` equal to the
                         pairs per line, codeword 1's shuffled), a        reads of those lines, nothing
                         clean line after every two; read alone, in       uncorrectable, no link retry,
                         4-line bursts without gaps and on random IDs     ``FIRST_CE_*`` naming the injected
                                                                          symbols of the lines read alone
``link_errors``          uncaught flips of one and two symbols, galois    RD count per read, RRESP, and exact
                         patterns sent uncaught (uncorrectable and        ``CNT_LINK_RETRY``,
                         miscorrected), one and three lost reads, three   ``CNT_LINK_EXHAUSTED``,
                         caught failures and a caught fourth copy, lost   ``CNT_CORRECTED`` and
                         and caught copies mixed                          ``CNT_UNCORRECTABLE``
``poison_write_order``   a read of an uncorrectable line retried three    the read answers SLVERR, the WR follows
                         times on the link, a full or partial write to    all four RD, a read after B sees the
                         the line while it is outstanding, a read         new data (full) or SLVERR (partial)
                         racing the write and one after its B
``cell_retry_order``     an older read with a corrected stored error      R in AR order, younger RD issued before
                         and two link failures, six younger reads of      the older read's last copy
                         its ID on other columns
``dead_pin_stream``      a pin stuck on the link (random pin and level)   the hardware marks that pin and level,
                         under streaming reads of written random lines    ``PC_INT_STATUS.DEAD_PIN``; after the
                                                                          mark no link retry and utilization
                                                                          at least 90 % (large build)
``dead_pin_mixed``       the same under 2:1 random full-line traffic      the hardware mark; after it no link
                                                                          retry and no write-parity resend
``dead_pin_inside``      the same with the pin stuck inside the stack     the hardware mark and no link retry; up
                                                                          to the switch of the parity choice at
                                                                          most ``WPE_LAT - WL + 2`` writes fail,
                                                                          each resent once, their ``phy_wpe_i``
                                                                          within that many cycles; after it no
                                                                          stack parity error and no resend
``dead_pin_inside_wpe``  as ``dead_pin_inside`` up to the settled         the parity choice of every odd word on
                         choice, then write-parity errors on other pins   the PHY as the watch expects, every
                         (``write_parity_error`` of the stack model):     ``phy_wpe_i`` on an injected fault or a
                         two odd and two even single writes on a quiet    word sent with the pin left out;
                         channel, three errors under 1:1 traffic of       exactly one more resend per fault on
                         even words only and four under traffic of        an odd single write, 1 to
                         random words                                     ``WPE_LAT - WL + 2`` per fault on an
                                                                          odd word under traffic, none for an
                                                                          even word; ``CNT_WPE_REPLAY`` equal
                                                                          to the errors, none exhausted, no
                                                                          link retry; every line read back and
                                                                          held by the stack as last written
``dead_pin_cells``       a software mark, the pin error alone, with one   one RD where parity holds or only the
                         more cell error and with two more (a galois      pin was corrected, else three retries
                         uncorrectable pattern completed by the pin,      and ECC; OKAY, or SLVERR for the
                         pattern and pin drawn from the seed)             uncorrectable pattern; counters exact
``dead_pin_sw``          ``DEAD_PIN`` reset value, software set, a        one WR and one RD with the mark, four
                         threshold-only write with lane 2 low, clear;     of each without it; the mark kept by
                         a write and a read that break parity on the      the lane-2-low write; no interrupt
                         pin in each state
``dead_pin_nomark``      a pin stuck on the link under streaming reads    every read completes after three
                         with ``THRESHOLD`` 0                             retries, counters match the copies
``random_errors``        random traffic with caught and uncaught link     every scoreboard invariant, counters
                         errors, lost reads, cell errors and one pin      against the copies the stack sent
                         stuck inside the stack
``random_errors_link``   as above with the pin stuck on the link          as above
======================== ================================================ ========================================

``ecc_latency`` compares each corrected read with a clean read of another
column in the same bank and row. Each read comes after at least 200 idle
cycles, when ``IDLE_CLOSE`` has closed the bank, so both reads open the row
and differ only in the decoder path. A read is left out when a maintenance
command on the PHY could have held it between its AR handshake and its first
R beat: a REFPB of its own bank or a REFAB still running (``t_rfc_pb``,
``t_rfc_ab``), a REFPB of another bank of its stack ID within ``t_rrefd``, or
a MRW within ``t_mrd``. A pair counts only when neither read is left out, and
the test prints the pairs it left out with the command each met. Every pair
that counts must stay within 6 cycles, and the test fails unless eight pairs
count within 40.

``ecc_sweep`` holds the code's guarantee at the ports: every one- and
two-symbol error in a codeword is corrected. Its 702 patterns are the 72
single symbols and the 630 pairs of codeword 0, each beside a pair of
codeword 1 in shuffled order, so every pair of either codeword occurs once,
with random non-zero values from the seed. Before the reads the testbench
decoder must correct each pattern on the stored codeword. The bursts put
corrected and clean lines back to back through the decoder, so a clean line
overtaking a corrected one shows up as wrong data.

A lost read and a caught link error count alike. The first three failures of
a read are retried and the fourth failing copy goes to ECC, so a read with
one to three failures costs one more RD each and ``CNT_LINK_RETRY`` counts
every retry. A line with one codeword corrected and the other uncorrectable
answers SLVERR, and ``cell_errors`` accepts it in ``CNT_CORRECTED`` or not,
because the specification only defines the line's outcome.

With a pin stuck on the link the stack receives the stuck level, so a
write whose pin bits in a beat group have odd parity gets a write-parity
error unless the pin is marked, and a read of a line stored with other bits
on that pin fails parity. The dead-pin tests therefore write their lines
before the pin is stuck and choose the data on the pin, which fixes the
symbol error and whether parity breaks. The cases of the interface
specification (Data layout, Dead pin) where ``DEAD_PIN`` with ``VALID`` set
names a pin of 36 or more are not tested, because the interface
specification and the register description disagree on them.

``dead_pin_inside_wpe`` follows the parity choice for the marked pin (the
interface specification, Data layout, Dead pin) on the PHY of each PC. For
every write data word the watch computes the parity with the pin kept in and
left out. Where the two differ (an odd word) the parity sent tells which
choice was used, and it must be the watch's own choice, which starts as
"kept in" once the choice has settled. A ``phy_wpe_i`` blames the word
``WPE_LAT - WL`` cycles earlier and switches the watch's choice when that
word was odd and sent under it. The new choice is required from the second
cycle after ``phy_wpe_i``, and in the first cycle either is accepted. A
``phy_wpe_i`` on a word with the pin kept in is an injected fault, and every
word sent with the pin left out is one more error. The injected faults flip
one bit of another pin, and each is injected only once the one before has met
its write and its resends are over.

The specification gives the cost of a wrong switch as one more resend. That
holds for a single write, whose resend is the next odd word. Under traffic
every odd word on the PHY from the wrong switch until the switch back applies
fails too. The first of them switches the choice back, and the new choice
applies two cycles after its ``phy_wpe_i``, so at most ``WPE_LAT - WL + 2``
words (5 with the test timing set) fail per wrong switch. The test requires
exactly one for the odd single writes and one to five under traffic, and
prints the worst of each as a ``PERF`` line. The watch was run once broken on
the small build with seed 1, started from "left out", with the lag one cycle
longer and with the bound one lower, and each copy failed.

In the random runs the stack model logs every read it sends, with the line
that the controller last wrote to that address, and the testbench decodes
each copy with its own decoder. A copy that fails beat-group parity is
retried unless it is the fourth failure in a row of its line. The scoreboard
checks a read against the model as usual. Only where that check fails does it
look at the copies of the line sent between the AR handshake and the R beat:
SLVERR, or data other than the model's, is accepted when a decoded copy had
three or more symbols changed by the stack and the reference decoder gives
that outcome. Once a line has had such a copy, what the controller wrote back
from it (a poison word, or a merge of miscorrected data) is accepted by the
same rule for the rest of the test. ``CNT_LINK_RETRY`` and
``CNT_LINK_EXHAUSTED`` must equal the retried and exhausted copies,
``CNT_CORRECTED`` the corrected copies (AXI and merge reads), and
``CNT_UNCORRECTABLE`` plus ``CNT_MERGE_UNCORRECTABLE`` the uncorrectable
ones, with at least one count per SLVERR visit. The scoreboard also runs the
dead-pin detector of the interface specification over every copy that
arrived, retried copies included, so it knows when a parity failure is
accepted without a retry. A copy corrected on one pin is a pin read when the
pin's 16 bits came in at one level and ends the run otherwise. Clean, lost,
uncorrectable and multi-pin copies leave the run alone. In ``random_errors`` the pin is stuck
inside the stack, where reads are corrected on it without parity failures,
and in ``random_errors_link`` it is stuck on the link.

Scheduler limits and the dead-pin register
------------------------------------------

These tests take legal register values at the edge of their range and check
that nothing is lost, corrupted or starved. ``drain_limit_short`` runs on the
large build only, the others on both builds. Each runs on seeds 1 and 2, and
``turn_first_cmd``, ``drain_refresh_wait``, ``turn_refresh_wait`` and
``drain_start_refab`` on seed 3 of the large build as well.

======================== ================================================ ========================================
Test                     Stimulus                                         Checked
======================== ================================================ ========================================
``long_wl``              ``WL`` 20 to 31, ``ALERT_LAT`` and               every read allowed by the model, and the
                         ``WPE_LAT`` 1 to 6 from the seed, then ``WL``    stack holds the last write of each line
                         21, ``WPE_LAT`` 3, ``ALERT_LAT`` 4; each time    with its own check symbols
                         400 requests on 8 lines, 80 % full-line
                         writes, at most 24 outstanding
``tras_short``           ``t_rcd`` 8 to 16, ``t_ras`` 1 to 3 (9 and 2     every burst answered within 3,000 cycles
                         on seed 1), age limits 8 to 64, then 1,500       of its address handshake, all answered
                         full-line reads and writes on four rows of
                         three banks
``dead_pin_threshold``   ``THRESHOLD`` 20, a pin stuck on the link, two   no mark after the two reads; after the
                         reads of four tries, ``THRESHOLD`` 5 to 8        third the pin and level are marked and
                         written with ``pstrb`` 0x8, a third read         ``PC_INT_STATUS.DEAD_PIN`` is set
``dead_pin_write_race``  ``THRESHOLD`` 1, one read corrected on one pin   the written mark after every attempt,
                         with good parity; a software mark of another     ``PC_INT_STATUS.DEAD_PIN`` set only
                         pin written with its access phase swept from     when the write came after the cycle
                         four cycles before the run's cycle to three      of the run, one attempt in that cycle
                         after it
``drain_limit_short``    ``WR_AGE_LIMIT`` 32, ``DRAIN_LIMIT`` 0, 6, 1     the WR within 400 cycles of its AW and
                         and 2; 24 four-line reads kept outstanding on    the read within 500 of its AR, for
                         one page, a full-line write to a line of         every ``DRAIN_LIMIT``
                         another bank and a read of it 10 cycles later
``turn_first_cmd``       ``WR_HI_MARK`` 4, ``WR_LO_MARK`` 0; seed 1       no run of more than ``max(t_rtw,
                         ``DRAIN_LIMIT`` 31, age limits 256 and 512,      t_wtr_l) + t_rc + t_rcd + t_rfc_pb``
                         banks 0 and 33; seed 2 ``DRAIN_LIMIT`` 63,       (97) cycles without a RD or WR on PC0
                         ``RD_AGE_LIMIT`` 1023, banks 36 and 5; seed 3    while a read waits, and over 100 reads
                         drawn. For 3,000 cycles single-line writes       and 100 writes done
                         (half partial) to one row while fewer than 12
                         await B, single-line reads of another row of
                         the same banks while fewer than 6 are open
                         (bank numbers modulo the build's bank count)
``drain_refresh_wait``   PC1 of the large build (PC0 of the small),       with the write aged at B plus
                         per-bank refresh, seed 1 ``WR_AGE_LIMIT`` 65 and ``WR_AGE_LIMIT``, the first ACT of its
                         ``DRAIN_LIMIT`` 256 with the write to bank 14,   bank after a REFPB issued since then has
                         seed 2 182 and 1023 with bank 44, seed 3 four    ended opens row 27620, the WR follows
                         rounds with the bank, ``WR_AGE_LIMIT`` 20 to 200 within ``t_rcd + max(t_rtw, t_wtr_l) +
                         and ``DRAIN_LIMIT`` 256 or 1023 drawn. From      WL + 8`` and within ``t_rc + t_rp +
                         cycle 1990 single-line reads of random columns   t_rfc_pb + t_rcd + max(t_rtw, t_wtr_l) +
                         of row 27566 of the write's bank in each bank    WL + 16`` (122) of aging, over
                         group, half of them to the write's bank, 64      ``WR_AGE_LIMIT / 2`` reads before the
                         open; one full-line write to column 8 of row     WR, and seeds 1 and 2 meet the refresh
                         27620 just after the REFPB of the next bank in
                         the rotation
``drain_start_refab``    PC0, all-bank refresh, ``REF_POSTPONE`` 8.       no run of more than the start limit plus
                         Single-line reads of one row of three banks, 45  ``max(t_rtw, t_wtr_l) + WL + 16`` (80)
                         open, none to a line with a read open. Once no   cycles without a RD or WR on PC0 while a
                         REFAB has been on the PHY for ``t_refi`` + 8     read waits, the ``t_rfc_ab`` after a
                         cycles, full-line writes to another row of a     REFAB left out; no ACT and a RD every 16
                         closed fourth bank. Seed 1 banks 1, 6, 11 and    cycles on average while the REFAB is
                         12, six writes, ``WR_AGE_LIMIT`` 32,             owed; every WR after the REFAB, every
                         ``DRAIN_LIMIT`` 256; seed 2 banks 36, 5, 22 and  line read back; in some round a write
                         47, ten writes against ``WR_HI_MARK`` 8,         aged or at the high mark while owed and
                         ``DRAIN_LIMIT`` 96; two rounds whose reads stop  a run of half the start limit
                         2,000 cycles after the REFAB fell due. Seed 3
                         draws banks, rows, limits, the cause of the
                         drain and the length for three rounds
``turn_refresh_wait``    The same banks and rows with the classes         the first ACT of the read's bank after
                         swapped: full-line writes to row 27566, one read its last REFPB before the RD opens row
                         of column 8 of row 27620 of bank 14 (seed 1,     27620, the RD follows within ``t_rcd +
                         ``RD_AGE_LIMIT`` 16, ``DRAIN_LIMIT`` 256) or 44  max(t_rtw, t_wtr_l) + WL + 8`` and
                         (seed 2, 64 and 1023), seed 3 three rounds with  within ``max(DRAIN_LIMIT, RD_AGE_LIMIT)
                         ``RD_AGE_LIMIT`` 8 to 100 and ``DRAIN_LIMIT``    + max(t_rtw, t_wtr_l) + WL + t_wr + t_rc
                         128 to 1023 drawn; ``WR_LO_MARK`` 0 and          + t_rp + t_rfc_pb + t_rcd + 16`` of its
                         ``WR_AGE_LIMIT`` 1023, so the read gets a turn   AR, a WR at least every eight cycles on
                         at the drain limit                               average while it waits
======================== ================================================ ========================================

The stack model refuses a ``WPE_LAT`` at or below ``WL``, which the controller
allows. No write fails parity in ``long_wl``, so the stack is given
``WL + 1`` and never raises ``phy_wpe_i``.

``dead_pin_write_race`` first finds the cycle of the run. It repeats the
read with a ``DEAD_PIN`` read set up one cycle later each time, and the
first setup cycle whose read shows the hardware mark is one after the cycle
in which the run completed, because a read returns what the register held
in its setup cycle.

Data-bus use
------------

These tests look for ways the data bus can sit idle, or a request can wait
past its limits, under the scheduler's rules. Each runs on both builds and
seeds 1 and 2, on PC0. A monitor matches every RD and WR on the PHY to its
request and checks the longest run without a column command while a
request waits (a read from its AR handshake to its last R beat, a write
from its AW handshake to its WR). The gap bound is a turnaround,
``max(t_wr, t_rtp) + t_rp`` to close the last row, ``max(t_ras + t_rp,
t_rc) + t_rcd`` for a row opened just before a refresh falls due, and one
refresh (``t_rfc_pb``, or ``t_rfc_ab`` in all-bank mode), 113 or 189 cycles
with the test timing set. Answer bounds add the idle-read figure, rounds of
a drain and a read turn (each a gap and ``DRAIN_LIMIT``), the requests ahead
at ``t_ccd_l`` each, and ``WR_AGE_LIMIT`` for writes.

==================== ================================================ =======================================
Test                 Stimulus                                         Checked
==================== ================================================ =======================================
``bus_read_write``   reads of one row and writes of another row of    gap, read and write bounds, commands
                     the same two banks, ``WR_HI_MARK`` 4,             matched
                     ``WR_LO_MARK`` 0, ``DRAIN_LIMIT`` 47
``bus_aged_reads``   a long drain from a high mark while reads of     the same, and with the limit off a read
                     another row age, first with a drain limit, then   answered once the low mark is reached
                     with the limit off
``bus_drain_tiny``   ``DRAIN_LIMIT`` 1 and 2 against ``t_rtw`` 6        every drain issues, writes keep flowing
``bus_refab``        all-bank refresh, ``REF_POSTPONE`` 3, reads and     gap bound with ``t_rfc_ab``, answers
                     writes (some partial) on two banks, even seeds
                     with the reads on one bank
``bus_merge``        partial writes of one row and reads of another    gap and answer bounds
                     row of one bank
``bus_lone_write``   one write at a time against a read stream, then   writes within ``WR_AGE_LIMIT`` and the
                     the patrol scrubber against the same stream       bounds, scrub reads within their bound
``bus_hit_stream``   reads of one row of one bank only, for            gap bound: one refresh's wait, not the
                     ``REF_POSTPONE + 2`` refresh intervals             whole backlog
==================== ================================================ =======================================

``bus_lone_write`` and ``bus_hit_stream`` have no ``cov_`` point, because
every run of them is in ``TB_KNOWN_FAIL``.

Random initial state
--------------------

Every build is compiled with ``--x-initial unique``. The runs of the list
marked ``small_x`` use the small build with ``+verilator+rand+reset+2`` and
``+verilator+seed+<seed>``, so every register that the reset does not set
starts from a random value. ``random`` (on three seeds), ``first_access``
and ``reset_traffic`` run that way.

Running
-------

``make test`` builds what the list needs under ``build/tb`` and runs every
(build, test, seed) triple of ``TB_TESTS`` in ``dv/tests.mk``. Use ``-j4`` to
run them in parallel. The target fails on any FAIL, crash or missing PASS
line. A run listed in ``TB_KNOWN_FAIL`` (``build:test:seed``) is still run and
reports ``KNOWN`` while it fails, which does not fail the target. Once it
passes it reports ``FIXED`` and should be taken off that list. One run is
``make tb-run TB_B=small TB_T=hazard TB_S=7``, and ``+TIMEOUT=<cycles>``
changes the cycle limit.

The seed starts the test's own generator, the generators of both AXI masters
(valid gaps and ready stalls) and the fault generators of the stack models.
The random tests (``random``, ``random_hash``, ``random_recovery``,
``random_errors`` and ``random_errors_link``) run on three seeds per build,
except ``random_link``, which runs on seeds 1 and 2 on the large build and 1
to 3 on the small one.
Every directed recovery test also takes something from the seed, whether
background traffic, line addresses, waits between faults or the masters'
gaps, so none of them is independent of it, and each runs on seeds 1 and 2
on both builds. ``timing_program`` and ``ecc_sweep`` take their timing set
or error values from the seed and run on two seeds as well, and so do
``addr_map``, ``burst256``, ``sched_order``, ``reset_regs`` and
``recovery_full``, which take their lines, IDs, watermarks, pins or hold times
from it. Every directed test of the data-error and maintenance groups runs on
seeds 1 and 2 on both builds too. Most of them took lines, error symbols and
values, pins, traffic or waits from the seed already. Where a test had fixed
choices they are drawn from it within what the test checks:

===================== ==========================================================
Test                  Drawn from the seed
===================== ==========================================================
``scrub_walk``        the second and third interval (17 to 63 and 64 to 127
                      cycles), a pause of up to 400 cycles before each window,
                      the time before ``CTRL.ENABLE`` is cleared
``scrub_correct``     the five lines (kept in their order and at least three
                      lines apart) and the symbols of every cell error
``scrub_traffic``     the line ahead of the scrubber, its codeword, symbol and
                      error value
``errlog``            the symbol and value of the second corrected line
``train_timeout``     the PHY read delays of the timed-out and the following
                      retraining
``dead_pin_cells``    the weight-3 pattern and its data symbol for the pin, the
                      pin errors within their nibble-parity classes
``train_align``       the order of the delays (``shuffle``, which follows
                      ``+verilator+seed``)
``init_align``        the same
===================== ==========================================================

The other directed tests run on one seed.

Every check of ``addr_map``, ``burst256``, ``sched_order`` and
``random_link`` was also run once against a copy of the test with that
check's expected value broken (the map fields swapped or the hash left out,
255 beats, a line of the model altered, the miss expected before the hits,
each watermark bound moved past its limit, each counter expected one off),
on the small build with seed 1 and for a few of them on the large build. Each
copy failed, and the test as committed passes.

The main checks of ``reset_regs`` and ``recovery_full`` went through the same
run on the small build with seed 1: the held write expected performed, the
dead-pin mark expected kept, the carried access expected without PSLVERR, one
register expected off its reset value, and ``CNT_WPE_REPLAY``, the scrub rate
and the count of held requests each expected past what the run gives. Every
broken check failed, in both rounds where the test has two.

Every build carries Verilator's line and cover-point counters, and every run
leaves its counts beside its log, so ``make test coverage`` measures coverage
from the same runs (coverage document).

Not covered here
----------------

The tests above inject no error other than the uncorrectable lines of
``poison`` and the link errors of the three link tests. Alerts, write-parity
errors, stuck pins, cell errors and lost reads are injected by the recovery
and data-error groups below, and retraining and the scrubber are exercised by
the maintenance group. A single mode-register write (``CMD.MRW``) is
exercised once, by ``reg_header``. Every beat of a narrow read is compared over the
whole line, as the interface specification requires, not only over its own
lanes.

Maintenance
-----------

These tests cover the registers and their header, the locked writes, the
patrol scrubber, the error log with its interrupts and the PHY training. Each
runs on both builds.

The register check starts from the C header. ``dv/tb/ilo_regs_dump.c``
includes ``include/ilo_hbmc_regs.h`` and prints one line per register of the
build (offset, reset value, access type, writable bits, name). The make file
compiles it with ``cc`` and writes ``regs.txt`` beside each testbench build,
and every run gets its path as ``+REGS_FILE``. So a header that disagrees
with the RTL fails ``reg_header``, and so does a header that does not
compile.

The PHY responder of the testbench has a few controls for the training
tests. It can hold back its acknowledge (``train_delay``), never give it
(``train_ack_on``), keep it high (``train_ack_stuck``), and set a new PHY
read delay in both stack models at the acknowledge (``train_rd_delay``), as a
real PHY would after training. It counts commands on the PHY from the rise of
``phy_train_req_o`` up to and including the first cycle after its fall,
records the stack's largest refresh debt at each rise, and records how long
before the rise the last RD was on the PHY.

The register and sequencer requirements map to these tests:

=========================================== ==========================================
Requirement                                 Test
=========================================== ==========================================
reset value and access type of every        ``reg_header`` (RO, RW, RWL, WC, W1C, W1S,
register over APB                           RWA, unmapped words, byte strobes)
PHY read delays 0 to 7 found by alignment   ``train_align`` (every delay, random order)
PHY read delays 0 to 7 found at             ``init_align`` (every delay, random order)
initialization
reset in mid-training                       ``train_reset`` (request high, alignment)
interrupt set, mask and write-one-to-clear  ``errlog`` (every ``PC_INT_STATUS`` bit it
                                            raises, ``INT_STATUS.INIT_DONE``), training
                                            tests (``TRAIN_DONE``, ``TRAIN_TIMEOUT``,
                                            ``ALIGN_FAIL``), ``reg_header``
                                            (``MRW_DONE``)
every error-log counter and first capture   ``errlog`` (nine counters, ``FIRST_CE_*``,
                                            ``FIRST_UE_*``, ``FIRST_ALERT``),
                                            ``scrub_correct`` (``CNT_SCRUB_CORRECTED``)
=========================================== ==========================================

Counter saturation at 0xFFFF and an event in the cycle of a clearing write
are checked by the register unit test only, and ``SEQ_TIMEOUT`` by the
sequencer unit test only, because the top level cannot raise 65,535 events,
hit one exact cycle from APB or hold a command back for 16,384 cycles in a
run of reasonable length.

Scrub tests read the lines that the scrubber touches from the PHY. A monitor
keeps the row of every bank from its ACT and turns each RD and WR into a line
address with the address map of the interface specification. With no AXI
traffic, or with full-line writes only, every RD is a scrub read.

=================== ======================================================= =====================================
Test                What it checks                                          Required cover
=================== ======================================================= =====================================
``reg_header``      every register of the header table: reset value in the  every access type of the table
                    first cycles after reset, access type (RO writes
                    refused, RW and RWL bits as the header says, WC, W1C
                    and W1S behaviour), PSLVERR on every other word of the
                    map for reads and writes, byte strobes, the CTRL
                    clamps, RWL refused while enabled, a ``CMD.MRW`` seen
                    in both stack models
``lock_wait``       300 locked writes at random times with ``CTRL.ENABLE``  writes held with PREADY low
                    clear and no AXI transaction open, per-bank refresh,
                    no software retry: none refused, each performed, wait
                    at most ``(max(ALERT_LAT, WPE_LAT) + 4) * (1 + r)``
                    cycles with ``r`` refreshes issued during it; then 20
                    writes right after clearing ``CTRL.ENABLE`` with the
                    scrubber on, at most 256
``errlog``          every counter from its own event (cell errors, an       each status bit, masked and enabled
                    uncorrectable line, link errors, an exhausted read, a
                    write-parity error, an alert, an uncorrectable merge,
                    two alerts in a row to the fatal state), the first
                    capture and its symbol bits, re-arming, each status
                    bit masked, enabled and cleared against ``irq_o`` and
                    ``INT_STATUS.PC``, and the log cleared by reset
``scrub_walk``      scrub reads of consecutive lines from line 0, each      reads at each interval
                    once, at the smallest interval and two from the seed,
                    one per interval, the first
                    one interval after the start, ``SCRUB_POS`` (line and
                    valid bit), no write on clean lines, stop with
                    ``CTRL.ENABLE`` and resume with the next line
``scrub_correct``   one and two cell errors per codeword and a check        four write-backs
                    symbol error written back (store holds the good
                    codeword, one WR each), an uncorrectable line logged
                    and not written, the counters, first captures and
                    interrupts, later reads clean
``scrub_race``      full-line AXI writes aimed at the lines the scrubber    AXI data within 16 cycles of the
                    is about to take, every line with a cell error; every   scrub read of its line, write-backs
                    line reads back as its last AXI write
``scrub_traffic``   the scrubber keeps at least half its idle rate with     scrubs taken under traffic
                    the queues full of mixed traffic, and corrects a line
``scrub_dead_pin``  a pin dead on the link and marked by software, a cell   write-backs of the lines with both
                    error on every fourth line and another between its      faults
                    scrub read and write-back; every line is written back
                    corrected and reads back right
``reset_scrub``     a reset with the scrubber and traffic running, accesses accesses from the first cycle
                    from the first cycle after it, ``SCRUB_CTRL`` and
                    ``SCRUB_POS`` cleared, no scrub until enabled, the walk
                    from line 0 fixing every line
``train_align``     the stack's PHY read delays 0 to 7 in random order      one request per retraining
                    found by alignment and written to ``PHY_RD_DELAY``,
                    reads right and no link retry afterwards
``init_align``      the stack's PHY read delays 0 to 7 in random order,     ACT, RD, PREA after the last MRW on
                    each set before ``rst_ni`` rises, found by the          every PC, every delay, the failed
                    alignment at the end of initialization without          alignment
                    ``CMD.RETRAIN``: ``PHY_RD_DELAY`` set, ``ALIGN_FAIL``
                    and ``TRAIN_DONE`` clear, reads right and no link retry
                    afterwards. Then the alignment read is lost:
                    initialization ends with ``ALIGN_FAIL`` set and
                    ``PHY_RD_DELAY`` 0, and a retraining finds the delay
``train_traffic``   a retraining requested as soon as reads drain, traffic  four rounds
                    queued at once behind it: no RD due at the request, no
                    command during it, the new delay used, reads right
                    (design review finding 8)
``train_reset``     a reset while the request is high and one during the    accesses from the first cycle
                    alignment: the request falls with ``rst_ni``, accesses
                    from the first cycle after reset complete, a later
                    retraining works
``train_timeout``   no acknowledge: the request stays high for exactly      time-out and its clearing
                    ``max(REF_POSTPONE - 1, 1) * T_REFI`` cycles, the
                    time-out status, the delay kept, the next retraining
                    clears it; an acknowledge stuck high keeps the request
                    down and ends the retraining after 16,384 cycles
``train_refresh``   the acknowledge held for most of the refresh budget     four retrainings, both refresh modes
                    in both refresh modes: no refresh owed at the request
                    (stack debt at most 1) and no refresh late
=================== ======================================================= =====================================

The wrap of the scrub walk at the last line of a PC is not reached, because
even the small build has 2^23 lines. ``scrub_walk`` checks the walk over a
window at the start. The walk order is the order in which the channel takes
the requests, which ``SCRUB_POS`` shows. On the PHY a scrub read whose bank
is refreshing may come after the read of the next line (line 0 behind the
REFPB of its bank right after initialization, for example), so the test
checks the reads of a window as a set of consecutive lines.

Cover points
------------

Each entry of the Required and Required cover columns above is an immediate
``cover`` statement in the test, placed beside the ``require`` calls that
check the same case. It counts when the test gets there with the case met,
and ``make coverage`` fails when one of them has no count in any run (the
coverage document describes the target). Where an entry is a list of exact
values, the point counts when the test reaches the end of those checks with
no error.

================================ ============================ ==================================================
Cover point                      Test                         Counts when
================================ ============================ ==================================================
``cov_bursts_types``             ``bursts``                   WRAP, FIXED and narrow bursts were seen on the PC
``cov_narrow_wrap_revisits``     ``narrow_wrap``              at least ten bursts revisited their first line
``cov_partial_visits``           ``partial``                  at least 100 partial line visits
``cov_hazard_race``              ``hazard``                   a read was in flight with a write to its line
``cov_hazard_both_ways``         ``hazard``                   races resolved to the old and to the new line
``cov_refresh_pb``               ``refresh_pb``               enough REFPB for the intervals and no REFAB
``cov_refresh_ab``               ``refresh_ab``               enough REFAB for the intervals and no REFPB
``cov_timing_program``           ``timing_program``           eight idle reads within the target of the new set
``cov_drain_hiwater``            ``drain_hiwater``            ``WR_HI_MARK`` writes were queued at once
``cov_drain_wait_read``          ``drain_wait_read``          the waiting read completed within 800 cycles
``cov_drain_r1wr2``              ``drain_r1wr2``              R1, W and R2 completed
``cov_reset_first_access``       ``reset_traffic``            every access of the first cycle after reset completed
``cov_first_access``             ``first_access``             ID read right after reset, accesses done, MRW seen
``cov_reset_regs``               ``reset_regs``               both resets met the held write, no error
``cov_reg_lock``                 ``reg_lock``                 every listed PSLVERR and value, no error
``cov_disable_traffic``          ``disable_traffic``          bursts done, nothing taken, ``QUIESCED`` set
``cov_poison_ahead``             ``poison``                   SLVERR on the read ahead of the full write
``cov_poison_partial_keeps``     ``poison``                   SLVERR after a partial write
``cov_poison_full_clears``       ``poison``                   OKAY after a full-line write
``cov_poison_log``               ``poison_log``               both counters and ``FIRST_UE_ADDR`` matched
``cov_link_retry``               ``link_retry``               every RD count, counter and capture matched
``cov_link_retry_order``         ``link_retry_order``         younger RD before the retry, OKAY, R in AR order
``cov_merge_link_fail``          ``merge_link_fail``          every check of the merge, OKAY after the full write
``cov_random``                   ``random``                   reads and writes completed
``cov_random_hash``              ``random_hash``              reads and writes completed with the hash on
``cov_addr_map``                 ``addr_map``                 every line at its mapped place, hash off
``cov_addr_map_hash``            ``addr_map``                 every line at its mapped place, hash on
``cov_burst256``                 ``burst256``                 every 256-beat read and write complete
``cov_row_hit_first``            ``sched_order``              hits before the older miss in every counted round
``cov_drain_low_mark``           ``sched_order``              every drain between the marks, the rest drained
``cov_alert_read``               ``alert_read``               a RD alert dropped column commands, alerts named
``cov_alert_write``              ``alert_write``              the same for WR alerts
``cov_alert_refresh``            ``alert_refresh``            the same for REFPB alerts
``cov_alert_window``             ``alert_window``             a full window of column commands dropped
``cov_alert_clear_parity``       ``alert_clear_parity``       two alerts, the second naming the MRW
``cov_alert_clear_ref``          ``alert_clear_ref``          the same after a REFPB alert
``cov_alert_replayed``           ``alert_replayed``           two alerts, the second naming a RD or WR
``cov_alert_recovery``           ``alert_recovery``           five alerts in a round and nothing owed
``cov_alert_edge``               ``alert_edge``               every round failed a REFPB beside a column command
``cov_alert_reset``              ``alert_reset``              a reset between an alert and its clearing write
``cov_fatal``                    ``fatal``                    every check of the fatal state and the reset
``cov_wpe_resend``               ``wpe_resend``               ``CNT_WPE_REPLAY`` equal to the resends
``cov_wpe_exhaust``              ``wpe_exhaust``              an exhausted write and ``PC_INT_STATUS.WPE_EXHAUSTED``
``cov_alert_ref_writes``         ``alert_ref_writes``         writes to the refreshing bank queued at the alert
``cov_alert_ref_before_clear``   ``alert_ref_before_clear``   the dropped REFPB issued again
``cov_alert_ref_open_bank``      ``alert_ref_open_bank``      bank B's REFPB issued during a recovery
``cov_hazard_retire_same_cycle`` ``hazard_retire_same_cycle`` R1, W and R2 completed
``cov_alert_lat_long``           ``alert_lat_long``           the round with both faults ended OKAY, no error
``cov_alert_link_same_cycle``    ``alert_link_same_cycle``    one link retry and one alert counted, OKAY
``cov_alert_refresh_owed``       ``alert_refresh_owed``       an alert came while the bank of the oldest owed
                                                              read was refreshing
``cov_alert_rd_late``            ``alert_rd_late``            a dropped RD replayed before its data slot, no
                                                              error
``cov_alert_refab``              ``alert_refab``              every failing REFAB dropped and paid, reads or
                                                              writes dropped, no error
``cov_alert_replay_tight``       ``alert_replay_tight``       every round checked, no command off its cycle,
                                                              all three kinds of owed command
``cov_dead_pin_inside_wpe``      ``dead_pin_inside_wpe``      a wrong switch under traffic within the bound
``cov_random_recovery``          ``random_recovery``          both fault kinds injected and resends counted
``cov_recovery_full``            ``recovery_full``            both kinds injected, resends counted, scrub rate
                                                              kept
``cov_random_link``              ``random_link``              link errors counted exactly, an alert beside one
``cov_reg_header``               ``reg_header``               all seven access types checked, no error
``cov_lock_wait``                ``lock_wait``                at least ten writes held behind a refresh
``cov_errlog``                   ``errlog``                   every counter, capture and status bit, no error
``cov_scrub_walk``               ``scrub_walk``               one scrub read per interval, in line order
``cov_scrub_correct``            ``scrub_correct``            four write-backs
``cov_scrub_race``               ``scrub_race``               five races and 20 write-backs among AXI writes
``cov_scrub_traffic``            ``scrub_traffic``            half the idle scrub rate under traffic
``cov_scrub_dead_pin``           ``scrub_dead_pin``           scrub corrections and no uncorrectable line
``cov_reset_scrub``              ``reset_scrub``              every access of the first cycle after reset completed
``cov_train_align``              ``train_align``              one training request per retraining
``cov_init_align``               ``init_align``               every delay and the failed alignment, no error
``cov_train_traffic``            ``train_traffic``            four rounds, no error
``cov_train_reset``              ``train_reset``              every access of the first cycle after reset completed
``cov_train_timeout``            ``train_timeout``            the time-out and its clearing, no error
``cov_train_refresh``            ``train_refresh``            four retrainings in both refresh modes, no error
``cov_train_postpone1``          ``train_postpone1``          time-outs and late acknowledges both seen
``cov_idle_ar_refresh``          ``idle_ar_refresh``          AR 1 and 4 cycles before the refresh of its bank,
                                                              0 and 4 before that of another bank
``cov_alert_wpe_refresh``        ``alert_wpe_refresh``        a replay pair checked after a replayed resend
``cov_init_stuck_pc``            ``init_stuck_pc``            the sequencer ended with PC0's link failed
``cov_lock_postpone1``           ``lock_postpone1``           every locked write performed
``cov_long_wl``                  ``long_wl``                  both latency sets, no error
``cov_tras_short``               ``tras_short``               every burst within the bound, no error
``cov_dead_pin_threshold``       ``dead_pin_threshold``       the mark and its interrupt after the third read
``cov_dead_pin_write_race``      ``dead_pin_write_race``      one write in the cycle of the run, no error
``cov_drain_limit_short``        ``drain_limit_short``        every ``DRAIN_LIMIT`` within the bounds
``cov_turn_first_cmd``           ``turn_first_cmd``           no long run without a column command
``cov_drain_refresh_wait``       ``drain_refresh_wait``       an aged write met its bank's refresh, no error
``cov_turn_refresh_wait``        ``turn_refresh_wait``        a read met its bank's refresh, no error
``cov_drain_start_refab``        ``drain_start_refab``        a drain ended at the start limit behind an owed
                                                              REFAB, no error
``cov_bus_read_write``           ``bus_read_write``           every bound met
``cov_bus_aged_reads``           ``bus_aged_reads``           every bound met, with the limit on and off
``cov_bus_drain_tiny``           ``bus_drain_tiny``           every bound met at both limits
``cov_bus_refab``                ``bus_refab``                every bound met in all-bank mode
``cov_bus_merge``                ``bus_merge``                every bound met
================================ ============================ ==================================================

``cov_alert_refresh_owed`` is reached by the large-build runs of
``alert_refresh_owed``, which pass, and not by the small-build runs, which are
listed in ``TB_KNOWN_FAIL``. A point that only a known failure reaches would be
marked known in the exclusion list and reported without failing the target.
The ``ILO_COVER`` points of the RTL count the same way.
