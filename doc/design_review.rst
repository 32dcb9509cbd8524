Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the plan added six
more cases. Every case is listed here with its severity, what was changed
and the test or run that covers it. A test named here is in the regression
of ``make test`` (top-level tests, or a unit run where the entry says so).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Narrow partial writes fill the write queue to the high watermark. In
       write mode only writes issue, each waits for its merge read, so the
       queue never drains and every ID hangs.
     - high, deadlock
     - Merge reads issue in write mode as part of the drain, and write mode
       ends when no write and no merge read is eligible.
     - ``drain_hiwater``
   * - 2
     - One write is queued below the low watermark and a read of its line
       waits on it. The drain opened for the read ends at once and streaming
       reads keep the write from issuing.
     - high, starvation
     - A drain opened for a waiting read or an aged write holds until that
       write has issued.
     - ``drain_wait_read``
   * - 3
     - Stage one is a cycle stale, so a fifth activate inside tFAW, an
       activate inside tRRD_S or an activate inside tRREFD of a refresh can
       issue.
     - high, timing violation
     - Stage two corrects for the commands of the cycle before (the
       ``*_ok_now`` vectors of ``ilo_timing``).
     - stack model rule checks in every top-level test, with
       ``perf_mixed`` and ``random``
   * - 4
     - An aged precharge and a column command, an activate and a refresh, or
       an urgent-refresh precharge and a column command meet on one bank in
       one cycle.
     - high, illegal command
     - At most one command per bank per cycle, enforced in the issue stage,
       and claims one cycle ahead for aged precharges and urgent refreshes.
     - stack model rule checks, ``refresh_pb``, ``random``
   * - 5
     - A 64-bit master reads 16 beats WRAP from address 72. One slot per
       line leaves line 1's slot blocking the ID while beat 7 needs line 0.
     - high, hang or wrong data
     - A new line visit starts whenever a beat's line differs from the
       previous beat's.
     - ``narrow_wrap``, front-end unit test
   * - 6
     - Alerts on the clearing write, or window entries ageing out during a
       long recovery, lose dropped commands.
     - high, lost transactions
     - Every alert marks its command and all after it owed, and owed
       entries never age out.
     - message and cycle models (``make model``); issue-stage unit runs
       ``alert_clear``, ``alert_replay``, ``alert_edge`` and ``recover``;
       ``alert_recovery``, ``alert_replayed``, ``alert_clear_parity`` and
       ``alert_clear_ref``
   * - 7
     - A reset between an alert and its clearing write leaves the stack in
       its error state, with an unknown refresh debt.
     - high, controller and stack out of step
     - After reset the sequencer sends the clearing write first and a
       refresh catch-up of the postponement limit plus one.
     - ``alert_reset`` (reset between an alert and its clearing write),
       ``fatal`` (reset after a fatal stop), ``reset_traffic``,
       ``first_access``, register unit test (start-up sequence)
   * - 8
     - A mode-register write or retraining that changes read latency while
       reads are in flight puts one read's data on another's tag.
     - high, silent bad data
     - Timing, latency and mode registers are writable only while the
       controller is quiesced.
     - ``reg_lock``, ``lock_wait``, register unit test; a retraining waits
       for every read in flight (``train_align``, ``train_traffic``,
       sequencer unit test)
   * - 9
     - The latency count of 9 needed an impossible RAM timing and ignored
       the precharge of a bank left open.
     - medium, budget
     - Honest count of 10 cycles and an idle-close timer.
     - ``perf_latency``
   * - 10
     - A refresh dropped by an alert keeps its bank busy on the
       controller's timers, pushing the first replay past 64 cycles.
     - high, target
     - Refresh timers of dropped refreshes are cancelled at the alert.
     - issue-stage unit run ``alert_ref``; ``alert_ref_writes``;
       ``alert_refresh`` and the other alert tests that measure the first
       replay require it within 64 cycles (26 to 27 cycles in the runs of
       ``alert_read``, ``alert_write``, ``alert_refresh``, ``alert_window``
       and ``alert_recovery`` on both builds with seeds 1 and 2, and of
       ``random_recovery`` with seeds 1 to 3, in ``make test``). The case
       where the stack refreshes the bank of the oldest owed read is
       reached by ``alert_refresh_owed`` on the large build, with a refresh
       that goes out during a recovery (first replay at most 53 cycles after
       the next alert), and by the issue-stage unit run ``alert_refresh``
       (43 cycles). On the small build the test drops
       the read to that bank in 8 of 16 rounds, but the retry engine opens
       the bank two cycles after the first replayed activate, ahead of the
       refresh, so the case is not reached there and the run is a listed
       known failure. In all-bank mode ``alert_refab`` fails a REFAB in four
       rounds and requires it sent again within half an interval, with every
       first replay within 64 cycles.
   * - 11
     - With only the reserved read entries for merge reads, sub-line writes
       run at a few percent of line rate.
     - medium, throughput
     - Merge reads take any free read entry.
     - ``partial``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A partial write whose merge read fails the link four times and is
       then uncorrectable is cancelled, but the stack still holds the old
       good line, so a later read returns stale data with OKAY.
     - high, silent bad data
     - The write is not cancelled. It writes a poison word that always
       decodes as uncorrectable, with normal confirmation.
     - ``merge_link_fail``
   * - 2
     - During recovery an urgent refresh can reach a bank that the stack
       still has open, because the dropped precharge was counted.
     - high, illegal command
     - No refresh issues from an alert until t_rp after the recovery
       precharge-all.
     - message and cycle models (``REFRESH_HOLD_FIX``), issue-stage unit
       run ``alert_ref``; ``alert_ref_before_clear`` and
       ``alert_ref_open_bank``, which fail on any refresh before the
       recovery's PREA and ``t_rp`` after it
   * - 3
     - R1, W and R2 to one line with a stream of other writes: the drain
       held for W never ends because W waits for R1.
     - high, starvation
     - A write opens or holds a drain only once its chain predecessor has
       retired, and a drain ends after a programmed limit while a read
       waits.
     - ``drain_r1wr2``
   * - 4
     - Read latency registers written while the controller is disabled but
       reads are still in flight.
     - high, silent bad data
     - Writes are accepted only while quiesced, which needs no read or
       write in flight and an empty command window.
     - ``reg_lock``, register unit test
   * - 5
     - Syndromes 1, 1, 1, 0 pass the listed decoder checks as a single error.
     - high, silent bad data
     - The one-error case also requires S0 S3 = S1 S2, and the two-error
       case a locator of degree exactly two.
     - ECC unit test, directed vectors. There is no top-level test, because
       the ports reach that syndrome only through a stored error pattern
       solved for it, and no such pattern is among the galois vectors the
       top-level tests use.
   * - 6
     - A dead pin fails beat parity on almost every access, so every read
       takes three link retries and every write three parity replays.
     - medium, throughput
     - Dead-pin mark: reads corrected on the marked pin alone are accepted
       without a link retry, and write parity leaves the pin out.
     - ``dead_pin_mixed``, ``dead_pin_cells``, ``dead_pin_sw``,
       ``dead_pin_nomark``, ``dead_pin_stream``, datapath unit test

Model checking
--------------

The Murphi models of the recovery protocol found five cases on the plan as
first written. Each is fixed in the specification (Error recovery) and has a
test.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Fix
     - Covered by
   * - An urgent refresh issued between the alert and the clearing write is
       dropped silently and counted done.
     - No refresh until the recovery precharge-all has issued.
     - issue-stage unit run ``alert_ref``, ``alert_ref_before_clear``
   * - An urgent refresh reaches a bank the stack still has open.
     - As above, and the refresh then waits t_rp.
     - issue-stage unit run ``alert_ref``, ``alert_ref_open_bank``
   * - A cancelled merge write leaves stale data readable with OKAY.
     - Poison write instead of cancel.
     - ``merge_link_fail``
   * - A clearing write with bad parity is lost without an alert.
     - The stack alerts on a bad clearing write in its error state.
     - stack model self-test, issue-stage unit run ``alert_clear``,
       ``alert_clear_parity`` and ``alert_clear_ref``
   * - An entry retiring in the cycle a request to its line is compared
       leaves a dangling link and a deadlock.
     - The link is cleared when its target retires in the compare cycle.
     - scheduler unit test, ``hazard`` and ``hazard_retire_same_cycle``,
       which sweeps the write over the cycles around the retirement because
       the compare cycle cannot be forced from the ports

The cycle model, once it held the retry engine as built with its
back-to-back replay and bank look-ahead, found one case in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Fix
     - Covered by
   * - A replayed write fails write parity, and a younger owed read becomes
       legal in the cycle its error is marked. The read reaches the PHY
       ahead of the write's resend, out of window order.
     - The retry engine requests nothing in the cycle of a write-parity
       error as well as in the cycle after it.
     - cycle model (``WPE_HOLD_FIX``), ``alert_wpe_replay``

Findings on the RTL
-------------------

A read of the landed RTL and testbench found the faults below. Each was
changed in the RTL and has a test at the top level or, where stated, in a
unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 30 10 35 25

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A stuck pin fails beat-group parity on most reads and writes, so every
       access takes three retries or resends.
     - medium, throughput
     - Dead-pin mark per PC, set by software or by the hardware after a run
       of corrected reads on one pin.
     - as second review case 6
   * - A missing read is decided in the cycle its data is due, which is
       wrong when the alert comes later than the data.
     - high, lost or duplicated read
     - The read is decided at ``max(RL + PHY_RD_DELAY + 1, ALERT_LAT + 2)``
       cycles after its command, for every legal latency set.
     - issue-stage unit runs ``alert_late`` and ``recover_late``, datapath
       unit test, ``alert_lat_long``
   * - Locked-register writes while the channel is disabled fail at random
       because every refresh clears ``STATUS.QUIESCED`` for a few cycles.
     - medium, software
     - The write is held with ``pready`` low for at most
       ``max(ALERT_LAT, WPE_LAT) + 4`` cycles while non-urgent refreshes
       wait.
     - ``lock_wait`` (longest wait 8 cycles), register unit test
   * - The read path's and the retry engine's events are merged into one,
       labelled with an unrelated line, and an exhausted write-parity resend
       counts as an exhausted read.
     - medium, error log
     - Separate ``rd_event`` and ``cmd_event`` outputs, each with its own
       line or command address, counted together by ``ilo_errlog``, and a
       counter of its own for exhausted resends.
     - ``wpe_exhaust``, ``errlog``, ``alert_link_same_cycle``, register unit
       test
   * - Replays leave an idle cycle after every command.
     - medium, recovery time
     - Replays go back to back, with an activate one replay ahead.
     - ``alert_window`` (``replay_window`` figures), issue-stage unit run
       ``replay_full``
   * - An idle read that meets a per-bank refresh of its bank waits out
       ``t_rfc_pb`` and was counted against the idle-latency target.
     - low, measurement
     - The specification takes the idle-latency figure on reads whose bank
       has no refresh under way. Reads that meet one are reported apart.
     - ``perf_latency`` (worst 26 cycles on banks without a refresh, one
       read that met a refresh reported at 82, in the run
       ``large:perf_latency:1`` of ``make test``)
   * - The write-buffer read, the refresh candidates and the stage-two pick
       all hang off the same-cycle grant, so the large build misses
       400 MHz.
     - high, clock
     - Buffer read from the registered column command, registered refresh
       grants, stage-two blocks so picks leave the grant path, and a
       prefix-OR round-robin arbiter.
     - ``make synth`` of the whole large build, 0 failing endpoints
   * - A locked write held with refreshes stopped and the scheduler's
       refresh block on reads deadlock, so a retraining under traffic never
       finds the channel quiet.
     - high, hang
     - The scheduler takes no refresh block while a locked write holds
       refreshes. Urgent refreshes still claim their banks.
     - ``train_traffic``
   * - ``FIRST_ALERT`` holds the open row of a failing read or write.
     - low, error log
     - The row field is kept for an activate only.
     - ``errlog``, ``alert_link_same_cycle``
   * - A pin stuck inside the stack, once marked, makes nearly every write
       fail parity, because write parity leaves the pin out.
     - medium, throughput
     - A per-PC parity choice for the marked pin, switched by a write-parity
       error on a word whose two choices differ.
     - datapath unit test; top-level ``dead_pin_inside``
   * - The testbench compiled every test into one C++ function, so it built
       only without optimization and CI took about 22 minutes.
     - low, CI time
     - One initial block per test, compiled at -O1, and one parallel make
       run in CI.
     - ``.ci/run`` on a clean clone: 15.8 minutes with ``make mutants``
       (README)
   * - The whole large build misses 400 MHz: the alert pin gates the refresh
       requests, the pick blocks and through them the picks, the retry
       engine's request enters the age matrices, and the APB read decode
       runs from ``paddr`` to ``prdata`` (-850.3 ps on 652 endpoints).
     - high, clock
     - Stage two compares entry banks with the slot registers and clears
       picker outputs for whole-kind blocks, the issue stage drops a refresh
       of the alert cycle at the slot register, and the register block
       decodes the address in the APB setup phase.
     - ``make synth`` (+92.0 ps, 0 failing endpoints), ``alert_*`` and
       register tests, register unit test
   * - The replay grant reaches the window's owed marks and the sequencer
       grant its status outputs late in the cycle, so the large build has
       +129.7 ps before placement, and the small build's units lose a median
       of 354 to 770 ps on their worst flop-to-flop paths after global
       routing.
     - high, clock
     - The window updates a replayed row in the next cycle through a bypass,
       and the sequencer withdraws a command in the last cycle of its wait
       (+271.0 ps then, +283.7 ps on the present RTL). Not enough against
       the measured loss, which is listed as a known issue.
     - ``make synth``, ``make pnr-grt-ilo_retry``, ``make pnr-grt-ilo_sched``,
       retry proofs, recovery tests, ``make model``
   * - The synthesized small build stops taking W beats at about cycle 4,250
       of ``random_recovery`` while the RTL passes the same run.
     - high, hang
     - The netlist was right. Verilator simulated the PDK's UDP flop models
       with blocking updates, so a flop fed through an inverter from another
       flop (``merge_done_o.entry`` of ``ilo_wr_data``) moved a cycle early.
       Verilator now runs the flops from nonblocking models of our own.
     - ``make netlist-check`` (passes), ``make test-ram-macro``
   * - The refresh manager can repeat a per-bank refresh request for the
       bank it was just granted. The owed count pays a refresh only the
       cycle after it is on the PHY, so a bank that owed one refresh is a
       candidate again three cycles after its grant with nothing owed.
     - low, refresh
     - A bank whose refresh or precharge is in the slot registers sits out
       that cycle's candidates, and the manager asserts that every request is
       owed and keeps tRFCpb and tRFCab after its own grants.
     - ``refresh-debt`` proof, whose environment no longer refuses a repeated
       grant, with its assertion ``ref_repeat``; ``formal-sim``; the
       manager's assertions in every top-level run
   * - The pick blocks of the issue stage reach stage two late in the cycle,
       through the refresh request valid (gated by the retry engine's
       recovery block) and the retry request, and then run through the
       bank compares and the pick. After global routing the scheduler misses
       setup by 52.5 ps from ``block_i`` to ``col_pick_o``.
     - medium, clock
     - The blocks are registered from the requests of the cycle before, and
       a source is granted only while the blocks of its cycle cover its
       request. Urgent refreshes and their precharges are covered on their
       bank by the stage-one claim, so stage two loses its two request-bank
       compares. The window room is registered too.
     - issue-stage unit test (random grant model), scheduler unit test,
       top-level alert, refresh and performance tests, ``make synth``
   * - With tRP or tRCD of one cycle the retry engine sends each replayed
       activate and column command one cycle after its first legal cycle,
       because it reads the bank state of the slot registers, which lacks its
       own last command. An activate of bank 0 fails, and the watched read,
       due in cycle 9, is on the PHY in cycle 11.
     - low, recovery latency at one-cycle spacings only
     - The engine applies the precharge-all, precharge and activate in the
       slot registers to every bank it looks up, comparing the bank index
       with the slots beside the select of the bank state.
     - ``retry-replay`` proof, ``ret_replay`` in ``formal-sim``, top-level
       ``alert_replay_tight`` (every spacing at one cycle, each replayed
       command checked against its first legal cycle)
   * - With ``CTRL.ALERT_FATAL`` at 0, a read fails command parity and then
       every clearing write fails. Each clearing write takes a window row
       behind the owed rows, which cannot retire before their replay, so
       after about 41 failures the 48 rows are full, and the engine waits in
       ``CLEAR`` for a row that never frees. It sends no further clearing
       write, even once the link works again.
     - high, hang (only with the fatal limit at 0 or above 12)
     - Clearing writes take no window row, so a chain of any length leaves
       the window as it was and the engine sends a new clearing write after
       every alert.
     - top-level ``alert_clear_chain`` (both builds, seeds 1 and 2); the
       replay proof ``retry-replay`` with failures allowed in every cycle
