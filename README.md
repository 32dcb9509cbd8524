# Iloilo-HBMC

Iloilo-HBMC is a channel controller for an HBM-class DRAM stack, written in
SystemVerilog. It drives two 32-bit pseudo-channels at 6.4 Gb/s per pin
through two 512-bit AXI4 ports, protects every 64-byte access with
RS(36,32), and recovers in line from command-parity, write-parity and
read-link errors. It runs on one 400 MHz clock and ends at a PHY interface
of four command slots per pseudo-channel and cycle.

```
             AXI4 port 0                       AXI4 port 1
                  |                                 |
   +--------------v--------------+   +--------------v--------------+
   | ilo_channel (PC 0)          |   | ilo_channel (PC 1)          |
   |  axi_wr  axi_rd + rob       |   |            ...              |
   |      \    /                 |   |                             |
   |      enq -> hazard chains   |   |                             |
   |      sched (read/write q,   |   |                             |
   |      FR-FCFS pickers)       |   |                             |
   |      bank_state  timing     |   |                             |
   |      refresh  retry window  |   |                             |
   |      cmd_issue -> 4 slots   |   |                             |
   |      wr_data (buffer, RS    |   |                             |
   |      encode, parity)        |   |                             |
   |      rd_return (tags,       |   |                             |
   |      parity, RS decode)     |   |                             |
   |      dead_pin               |   |                             |
   +------+--------------+-------+   +------+--------------+-------+
          | PHY cmd/data |                  | PHY cmd/data |
   +------+--------------+------------------+--------------+-------+
   | ilo_scrub, ilo_errlog (per PC)                                 |
   | ilo_regs (APB)      ilo_phy_seq (init, MRW, training, align)  |
   +----------------------------------------------------------------+
```

## Features

- Two pseudo-channels, each with its own AXI4 port (INCR, WRAP and FIXED
  bursts to 256 beats, narrow sizes, per-ID ordering, reorder buffer with
  R interleaving across IDs, SLVERR for poisoned lines).
- Same-line hazard chains over every read and write entry, posted writes
  with B in AW order, merge of partial lines through an internal read.
- Per pseudo-channel FR-FCFS scheduler with a two-stage pick, 64 bank state
  machines, every timing rule of the stack, read/write modes with
  watermarks, age limits and a bounded drain.
- Per-bank and all-bank refresh with postponement up to eight intervals.
- RS(36,32) over GF(2^8) on every access: one- and two-symbol correction,
  zero-syndrome fast path and pipelined correction path.
- In-line recovery: command-parity alerts (clearing write, precharge-all,
  back-to-back in-order replay of dropped commands from the command
  window), write-parity resends from the write buffer, link-parity read
  retry (three retries, then ECC decides), a missing read decided at its
  alert horizon for every legal latency set, and a fatal state after a
  programmed number of alerts.
- Dead-pin mark per pseudo-channel, set by software or by the hardware after
  a run of corrected reads on one pin: reads that only need that pin
  corrected are accepted without a link retry, and write parity leaves the
  pin out, so a dead pin costs one symbol per codeword and no bandwidth.
- Patrol scrubber per pseudo-channel (corrected lines written back, clean and
  uncorrectable lines not written) and an error log with separate read-path
  and retry-engine events, counters, first-error and first-alert capture and
  interrupts.
- APB4 register block with a C header (`include/ilo_hbmc_regs.h`), locked
  writes held until the channel is quiesced, and a PHY sequencer for
  start-up, mode-register writes, training with time-outs and read-data
  alignment.

Two builds come from one top, `ilo_hbmc`:

| build | PCs | banks per PC | read / write entries | AXI address |
|---|---|---|---|---|
| large (default parameters) | 2 | 64 | 96 / 48 | 31 bits |
| small | 1 | 16 | 32 / 16 | 29 bits |

## Using it

`make test` is the test command (CI runs `.ci/run`, which runs `make lint`,
`make elab`, `make formal`, `make test`, `make test-ram-macro`, `make coverage`
and `make mutants`).

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys with slang: no latch, loop, undriven or multiply driven net |
| `make formal` | proofs (sby) of the FIFO, arbiter, age matrix, reorder buffer, same-line chains, refresh manager and retry engine at small sizes, and the same properties in simulation (`doc/formal.rst`) |
| `make test-ram-macro` | top-level runs on both builds with every RAM built from the register-file macro models, as in synthesis |
| `make test` | unit testbenches and the top-level regression, both builds |
| `make coverage` | line, branch and cover-point coverage of the RTL from the runs of `make test` and the register, sequencer, ECC and issue unit tests, at least 90 % each and every cover point hit (`doc/coverage.rst`) |
| `make model` | the Murphi models of the recovery protocol (rumur, outside CI) |
| `make mutants` | each row of the mutant table `dv/mutants/mutants.tsv` against the unit test run that kills it, or its eqy proof (`doc/mutants.rst`) |
| `make synth` | synthesis of the large build in the ASAP7 flow and timing before placement (outside CI) |
| `make synth-unit` | synthesis and timing of one unit, for example `UNIT=ilo_channel UNIT_BUILD=small` (outside CI) |
| `make pnr` | layout of the small build in the ASAP7 flow, unit by unit, against the committed port budgets in `syn/budgets`. It first checks those budgets against the present RTL, then lays out every unit whose record (`syn/pnr_records`, with a hash over its inputs) is missing, failing or stale, and passes only when every record is current and passing. `make pnr-<unit>` lays out one unit (outside CI, `doc/layout.rst`) |
| `make pnr-budgets`, `make pnr-budget-check` | port budgets of every unit from the timing of the whole small build, with a 25 ps setup guard, written to `syn/budgets` for the units whose contract is broken; the check fails on any port bit tighter now than its committed budget (outside CI) |
| `make netlist-check` | the synthesized small build under the top-level testbench, and its reset from unknown state in Icarus (outside CI, the synthesis document, Netlist checks) |

On the 8-core machine `.ci/run` on a clean clone with an empty `HOME`
passed on the present RTL in 56 minutes, with four unit layouts running
beside it (31.5 minutes alone on the RTL before): the test builds with
coverage counters, the 442 top-level runs (431 pass, 11 known), lint, elab,
formal (17 proofs pass, none known), the coverage unit builds and
`make test-ram-macro` in one parallel make run, then 12.3 minutes of
`make mutants` (28 killed or proved equivalent, 2 waived). The longest
proof, `refresh-debt`, took 386 s.

The specification is `doc/interface.rst`. Unit documents sit beside it.

## Measured results

Figures from `make test` on the large build with the test timing set
(`doc/interface.rst`, Stack rules), refresh on, the PHY read delay at zero.

| figure | measured | target | test |
|---|---|---|---|
| streaming reads across bank groups, data-bus utilization | 99.8 % | at least 90 % | `perf_stream` |
| streaming reads with a marked dead pin, data-bus utilization | 99.8 % | at least 90 % | `dead_pin_stream` (large) |
| 2:1 random 64-byte reads and writes, data-bus utilization, worse PC | 89.8 % | at least 70 % | `perf_mixed` |
| idle read latency, median of 8 reads on banks without a refresh | 25 cycles | at most 12 + t_rcd + rl = 26 | `perf_latency` |
| idle read latency, worst of 8 reads on banks without a refresh | 25 cycles | at most 26 | `perf_latency` |
| idle read that met a per-bank refresh of its bank (1 of 17 reads, reported only) | 77 cycles, 20 after the refresh ended | none | `perf_latency` |
| corrected read, extra latency over a clean read of another column of its row, worst of 8 pairs that met no maintenance | 4 cycles | at most 6 | `ecc_latency` |
| alert to first replayed command (both builds) | 26 to 27 cycles | at most 64 | `alert_read`, `alert_write`, `alert_refresh`, `alert_window`, `alert_recovery` (seeds 1 and 2), `random_recovery` (seeds 1 to 3) |
| replayed commands with every spacing at one cycle, each in the first cycle the replay rule allows (interface specification, Alert recovery) | all, 0 off their cycle (large and small, seeds 1 and 2) | all | `alert_replay_tight` |
| alert to first replayed command, the oldest owed read's bank refreshing (refresh sent during the recovery before), worst of seeds 1 and 2 | 53 cycles | at most 64 | `alert_refresh_owed` (large) |
| locked write held with the channel disabled, longest wait with no refresh issued during it | 6 cycles (8 with one) | at most max(ALERT_LAT, WPE_LAT) + 4 = 10, and as much again per refresh issued during the wait | `lock_wait` |
| one- and two-symbol errors corrected | every vector of `dv/tests/cases/rs_vectors.txt` | all | ECC unit test |

The replay of a full window of column commands is reported by
`alert_window` (`replay_window` lines): 33 to 48 cycles for 6 to 8 commands
when their rows must be opened again (large build). The retry engine now
opens the bank of a later replay only while the current column command
waits for tRCD, with the activate legality of the cycle before
(`doc/retry.rst`), which cost some of the overlap. Before the
deeper bank look-ahead of the retry engine the same run gave 38 to 55
cycles, with outliers of 100 and 173 cycles where a replay waited behind a
refresh. The issue-stage unit test (`make unit-issue`, run `replay_full`)
replays 33 owed column commands in 67 cycles (61 before the look-ahead was
limited to the tRCD wait, 69 before the retry engine
looked up banks through the slot registers, 62 before the pick blocks of
the issue stage were registered), and its run `alert_refresh` measures 43
cycles from the alert to the first replay when the stack is
refreshing the bank of the oldest owed command (refresh 25 cycles before
the alert, target 64).

Coverage of the shipped RTL from `make coverage` (every run of `make test`
on both builds plus the register, sequencer, ECC and issue unit tests, merged
with `verilator_coverage`; counting rules in `doc/coverage.rst`):

| figure | measured | target |
|---|---|---|
| lines (Verilator line points) | 99.2 % (591 of 596) | at least 90 % |
| branches (Verilator branch points) | 98.8 % (839 of 849) | at least 90 % |
| cover points (`ILO_COVER` and the test plan's `cov_` points) | 146 of 146 hit | all |

Excluded from the figures (`dv/coverage/exclusions.txt`): ten arms, in
`ilo_axi_rd`, `ilo_axi_wr`, `ilo_rob` and `ilo_cmd_issue`, whose only statement
is a `return` inside a function, because Verilator 5.052 places their
counter after the return and never counts them.

Synthesis of the large build (`make synth`: the ASAP7 flow maps one
channel and joins it twice to the top; slow corner, 2,500 ps with 100 ps of
setup uncertainty, before placement; `doc/synthesis.rst`), on the present RTL:

| figure | measured | target |
|---|---|---|
| cells, area | 1,052,204 cells, 144,193.8 um2 (519,946 cells per channel) | none |
| RAM macros | 90: per channel 9 `fakeregfile_64x64` (write buffer), 8 `fakeregfile_128x64` (reorder buffer), 28 `fakeregfile_32x46` (merge, read hold, retry history) | write and reorder buffers as macros |
| worst setup slack, failing endpoints | +92.0 ps (`apb_i` to `apb_o`), 0 | no failing endpoint |
| worst hold slack | +45.6 ps | positive |
| worst register-to-register slack | +227.1 ps (register block, timing unit, read queue, scheduler, into the issue stage's slot registers) | positive |
| largest units per channel | read queue 160,354 cells, write queue 69,333, bank state 42,367, hazard chains 41,955, reorder buffer 41,337 | none |
| run time | 48 min for the channel's mapping, with unit layouts and test runs beside it | none |

Layout of the small build (`make pnr`: the ASAP7 flow unit by unit at
400 MHz, corners WC and BC, against the committed port budgets of
`syn/budgets`; the scheduler at 16 read and 8 write entries, every other
unit at full size; `doc/layout.rst`). The build has over 200,000 cells, too many
for one layout on this machine. `make pnr-budgets` splits each path's slack
between units between its two ends, in proportion to the delay on each
side with at least 100 ps each at WC and half each at BC, and a port that
passes a path straight through its unit takes a further slice from the
neighbour. `make pnr-budget-check` fails when a port bit is tighter than
its committed budget, or when a driver's output budget plus its receiver's
input budget is below 2,400 ps, or their hold budgets add up to more than
zero, on any net between units. The committed budgets are those of the
present RTL and pass the check on all 4,644 nets (least margin 50 ps at
WC). The records (`make pnr-<unit>`), where pass and fail are runs on the
present RTL and budgets, and stale and missing units were not laid out on
them:

| unit (`make pnr-<unit>`) | instances | setup WC / BC (ps) | hold WC / BC (ps) | DRC | record |
|---|---|---|---|---|---|
| `ilo_sched` | 80,401 | -444.5 / -95.7 | +32.9 / -2.6 | 0 | stale |
| `ilo_retry` | none | | | | missing |
| `ilo_rd_return` | 96,062 | +7.6 / +71.1 | +25.9 / +8.9 | 0 | stale |
| `ilo_axi_rd` | 51,342 | -74.3 / -13.9 | +45.6 / +15.7 | 0 | stale |
| `ilo_bank_state` | 27,718 | +9.1 / +97.7 | +54.4 / +22.0 | 0 | pass |
| `ilo_wr_data` | 140,159 | +32.6 / +116.6 | +30.0 / +10.3 | 0 | stale |
| `ilo_axi_wr` | 33,338 | +31.7 / +134.1 | +81.6 / +18.4 | 0 | pass |
| `ilo_timing` | 9,404 | -33.0 / +48.8 | +27.6 / +14.4 | 0 | fail |
| `ilo_regs` | 18,778 | +5.0 / +84.2 | +35.1 / +14.2 | 0 | pass |
| `ilo_refresh` | 6,949 | +14.0 / +58.6 | +19.6 / +2.4 | 0 | pass |
| `ilo_cmd_issue` | 9,937 | -47.4 / +2.4 | +26.3 / +11.1 | 0 | fail |
| `ilo_phy_seq` | 4,125 | +18.4 / +108.0 | +33.7 / +13.4 | 0 | pass |
| `ilo_scrub` | 1,987 | +15.4 / +107.5 | +45.2 / +22.5 | 0 | pass |
| `ilo_dead_pin` | 793 | +8.1 / +83.5 | +44.2 / +25.5 | 0 | pass |
| `ilo_enq` | 2,355 | +96.4 / +194.6 | +12.6 / +6.0 | 0 | pass |

`make pnr` does not pass. A passing record shows that the unit's share of
every block path fits after routing and the clock tree at both corners.
The RTL now cuts the paths that passed straight through units or crossed
several of them in one cycle (`doc/layout.rst`, Results): the enqueue
payload is registered in `ilo_enq`, the AR port has a holding register and
the write line a skid entry, the issue stage, retry engine and refresh
manager AND the bank state's legality with the channel rules themselves,
the refresh hold is applied at the grant, and the retry engine takes its
activate legality and grant through registers. On the budgets that
followed, `ilo_axi_wr` (-42.9 ps before), `ilo_refresh` (-7.0 ps) and
`ilo_dead_pin` (-11.9 ps) pass, and `ilo_timing` improves from -93.7 to
-33.0 ps. `ilo_bank_state` passes (+9.1 ps, -24.1 ps before). The layouts of `ilo_sched` and `ilo_axi_rd` on the present budgets were stopped in detailed routing for lack of time, so their records are stale. The change moved the budgets of every unit, so
`ilo_rd_return` and `ilo_wr_data`, which passed on the budgets before, are
stale, and `ilo_retry` still has no record. They were not laid out again
for lack of time. Known issues below give the remaining misses.

Netlist checks of the small build (`make netlist-check`, the synthesis
document, Netlist checks) were not run on the present RTL. On the RTL
before the cut of the unit paths: `random_recovery` seed 1 with
link errors added runs on the synthesized netlist under the top-level
testbench in Verilator and passes with the same 17,388 cycles and 15 alerts
as the RTL (15 replays and 32 link retries). Started from unknown values in
Icarus, the netlist leaves reset with every checked control output known
for 2,000 cycles (pass). Verilator runs the flops of the netlist from our
nonblocking models (`syn/models/asap7_dff.v`), because with the PDK's UDP
tables it let a value pass two flops in one edge, which made an earlier
netlist run hang.

## Release

No release is made. On the present RTL every top-level run passes except
the eleven runs of `TB_KNOWN_FAIL` (two of `alert_refresh_owed` and nine of
the bus tests, Known issues) and `make synth` meets 400 MHz before
placement, but the netlist checks were not run on it and `make pnr` does
not pass (Known issues), and release 1.0 needs every unit laid out clean
against the committed budgets. `make model` was last run on the RTL before
the present fixes (`recovery_msg` 1,701,627 states in 41 s,
`recovery_pipe` 578,971 states in 23 s). The version register and the
header already read 1.0 (`ILO_VERSION`), which is the version the first
release will carry.

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by review or by a unit designer. The failing top-level runs
are listed in `TB_KNOWN_FAIL` of `dv/tests.mk`. They run in `make test` and
report `KNOWN` without failing it.

Failing tests:

- `bus_hit_stream` (both builds, seeds 1 and 2): reads of one row of one
  bank keep it open on row hits, so its per-bank refreshes are postponed up
  to `REF_POSTPONE`. Once the urgent one closes the bank, the refresh
  manager keeps the activate blocked until the whole debt is paid, and the
  refreshes follow back to back while the reads wait: 545 cycles without a
  column command on the small build, seed 1 (REFPB to bank 1 about every 66
  cycles), 566 on the large build, against a bound of one refresh's wait
  (113). Only the urgent refresh needs the bank.
- `bus_lone_write` (both builds, seeds 1 and 2): the same refresh backlog in
  its scrub phase, where the read stream alone keeps its bank open (119 to
  201 cycles against 113). Its lone writes and scrub reads are served within
  their bounds.
- `bus_merge` (large build, seed 2): before a refresh the write row and the
  read row are each opened and closed without a column command (RD at 1699,
  ACT at 1707 and 1727, PRE at 1721 and 1741, REFPB at 1749), so the bus
  waits 120 cycles against a bound of 113 for one row change.

- `alert_refresh_owed` (small build, seeds 1 and 2): the case of design
  review finding 10, where the stack refreshes the bank of the oldest owed
  read when its replay is due, is not reached on the small build, so its
  figure comes from the large build only. The test opens the rows of bank B
  and of one read ahead in the next bank group beforehand, so the read to B
  is dropped in 8 of 16 rounds. In every one of them the stack log shows the
  same order (`make tb-run TB_B=small TB_T=alert_refresh_owed TB_S=1`,
  round 0, alert at cycle 2624): the MRW at 2627, the PREA at 2633, the ACT
  of the failing read's bank 0 at 2639, the ACT of B (bank 4) at 2641 and
  the two replayed RDs at 2645 and 2647. The PRE of B follows at 2657 and
  B's REFPB only at 2665. After the PREA the activate timer allows an ACT
  and a REFPB to B in the same cycle (2639). The retry engine ranks ahead of
  an urgent refresh and takes that cycle with the first replayed ACT, tRREFD
  then holds any REFPB in the one stack ID until 2643, and the engine opens B
  at 2641. With ALERT_LAT 6 at most seven column commands are dropped, and
  they replay within about 22 cycles of the PREA, which is too early for a
  refresh precharge of B plus tRP. Two, three and six reads ahead, reads in
  B's own bank group and a read to B ahead of it gave the same order. A
  longer ALERT_LAT was not tried, because the 64-cycle target is defined for
  the test timing set.
  The cycles above were traced before the retry engine took its activate
  legality through a register; the run still fails, and was not traced
  again.

Targets and features:

- `make pnr` does not pass (`doc/layout.rst`, Results). On the present RTL
  and budgets `ilo_cmd_issue` misses setup at WC by 47.4 ps (`win_room_i`
  to `block_o`, the retry window's room through the pick blocks to the
  scheduler) and `ilo_timing` by 33.0 ps (`timing_i` to `hold_o`, a
  spacing compare ANDed with the slot commands on to the scheduler's
  stage-two holds; registering the compare would hold a command a cycle
  late after a timing write). `ilo_sched` and `ilo_axi_rd` were not laid out to the end on the present budgets (stopped in detailed routing for lack of time), so their records are stale. `ilo_rd_return` and
  `ilo_wr_data` have stale records (they passed on the budgets before) and
  `ilo_retry` has none; they were not laid out on the present budgets for
  lack of time (the retry engine needs the machine alone for over an
  hour). Because the budgets come from a proportional split over the whole
  small build, any RTL change on a long path moves the budgets of every
  unit on it, so most records go stale with it.
- The retry engine opens the bank of a later replay only while the current
  column command waits for tRCD, with the activate legality of the cycle
  before, so that neither the channel's legality nor the grant sits on its
  request path. A full window now replays in 67 cycles in the issue-stage
  unit test (`replay_full`, 61 before), and `alert_window` gives 33 to 48
  cycles for 6 to 8 commands (31 to 38 before).
- With the skid entry of the write line, a closing W beat can wait one
  cycle in the first cycle of a fatal error while the skid entry drains
  (`wr_w_open_when_fatal` holds from the second fatal cycle). The
  specification does not time WREADY there.
- The `dead_pin_cfg` set and clear come from the APB access phase without
  a register, from `ilo_errlog` in the register block to the flops of
  `ilo_dead_pin`, so that a written mark decides a run that completes in
  the same cycle. That path has +247.9 ps in `make synth`, and it is not
  the worst path of either unit's layout record.
- The APB ports of `ilo_regs` have no setup guard in their committed
  budgets, because they face the block's own pins and the APB read path
  runs through the unit from `apb_i` to `apb_o`. With the guard the unit
  missed setup after routing by 5.0 ps, and by 8.2 ps with setup repair to a
  20 ps margin (`doc/layout.rst`, Budgets).
- The large build's margin before placement does not cover the wire loss.
  Its worst register-to-register slack is +255.3 ps, on the sequencer's
  grant path from the issue stage's slot registers through the bank state,
  the timing unit, the retry engine and the issue stage into the
  sequencer (`make synth`), while the units laid out in the small build
  lose a median of 29 to 366 ps on their 50 worst flop-to-flop endpoints
  between placement and routing (`doc/layout.rst`, Results). The grant
  path had +353.3 ps before the issue stage held the sequencer during a
  recovery. Why the large units lose so much was not found.
- The logic of the large build is still large: 511,814 cells per channel
  (`make synth`). The scheduler's unit run went from 247,279 to 207,085
  cells when the per-entry bank selects and compares gave way to one bank
  decode per entry and stage-two compares (Scheduler document,
  Implementation cost). The age matrices, the pick multiplexers and the
  per-bank summaries over every entry were not reworked, and the hazard
  table, bank state and reorder buffer keep about 42,000 cells each.
- A pin stuck inside the stack is marked like a link pin. Write parity then
  keeps a per-PC choice for the marked pin (left out or kept in), switched by
  a write-parity error on a word whose two choices differ, so such a pin
  costs a few resends once (5 writes per PC in `dead_pin_inside`) rather than
  one per write. A write-parity error on another pin that hits such a word
  switches the choice the wrong way. For a single write that costs one more
  resend, as the specification says. Under back-to-back writes every such
  word on the PHY until the switch back applies fails too, which the
  specification's timing rule bounds at `WPE_LAT - WL + 2` (5) per wrong
  switch. `dead_pin_inside_wpe` measures 1 and 5 on both builds, seeds 1
  and 2 (`make test`).
- In `dead_pin_inside_wpe` the phase with random write data follows right
  after the phase with even words only, and in one run (large, seed 1, PC 0)
  two of its four write-parity faults landed on even words still queued from
  the phase before. The test needs at least one fault on an odd word under
  traffic, which held in every run, but with little margin.
- The read path holds a late read's data in a RAM of 32 x 580 bits per
  pseudo-channel while ALERT_LAT is at least RL plus the PHY read delay, and
  the merge path parks decoded lines in a RAM of 32 x 512 bits. Neither is in
  the RAM table of the plan. Both come out as `fakeregfile_32x46` tiles in
  `make synth`.
- Replays to closed banks run at about half the column rate (33 owed column
  commands in 61 cycles in `make unit-issue`), because the retry engine has
  one request per cycle at the issue stage, so each activate takes a cycle
  from the column commands.
- The retry proofs run with every spacing at one cycle, for command-parity
  alerts only, and the refresh proof with tREFI scaled to 1,024 cycles and
  its environment's bounds scaled with it (`doc/formal.rst`). The replay
  limit is proved in two proofs (`retry-rank`, `retry-replay`) that assume
  invariants proved by the other retry proofs, so they count only together.
- The refresh proof's environment assumes that a locked write holds
  refreshes only while no urgent refresh could wait (`ref_env_lock`), and
  the stimulus of `formal-sim` keeps that assumption. Urgent refreshes held
  for a locked write are checked only by the testbench's refresh limit.
- The Murphi models run only at very small sizes, cut so that `make model`
  finishes within its five-minute limit per model (recovery model document,
  what the cuts leave out). The cycle model has one row per bank, so it never
  takes the precharge before a replay, and no software mode-register writes.
  The enqueue same-cycle retire case has no directed test that forces that
  exact cycle (`hazard_retire_same_cycle` sweeps the write over 24 cycles
  around it).
- Weaknesses found by reading the RTL, not seen in a failing run:
  after an aged claim's activate the row-hit rule still applies, so if the
  mode turns during the `t_rcd` wait, a miss of the other class can close
  the row before its entry's column command (seen once in the scheduler
  unit test, both entries served). Write-parity resends while the retry
  engine is idle are not recoveries, so they can come between sequencer
  steps, and a resend that opens bank 0 on another row would hold the
  alignment activate until its grant time-out. A software mode-register
  write that is dropped after its grant is replayed after `mrw_done` has
  already pulsed. A refresh catch-up repeated after an alert, with the
  dropped REFAB also handed back by the retry engine, can leave the refresh
  manager owing one refresh more than the stack, which costs one extra
  refresh. The idle-read refresh hold ends at the first RD on the PHY, so
  a later read to an open row can end it before the idle read's RD.
- The refresh hold for an idle read starts in the AR handshake cycle, so
  `ar_valid` reaches the hold through the front end's `ar_ready`
  combinationally. It was not timed on its own.
- `retry-rank` is the closest of the proofs to the 1,200 s limit of
  `make formal`: 248 s in the CI run above, and 696 s once with more work
  on the machine.
- `turn_first_cmd` bounds a run without a column command by
  `max(t_rtw, t_wtr_l) + t_rc + t_rcd + t_rfc_pb` (97 cycles). The bus
  tests derive the worst legal run more closely, with the close of the last
  row and a row opened just before a refresh falls due (113 cycles), so a
  legal run of `turn_first_cmd` could fail its bound. Its five runs give 21
  to 59 cycles.
- Only aged entries keep their bank while their drain or read turn has lent
  the bus during a refresh (Scheduler document, Waits of a first command).
  The writes of a watermark drain, none of them aged, can find their bank
  opened by the reads at the end of its refresh and then need a row change.
  The lend also turns the bus each time the waiting state of the drain's or
  turn's entries changes, one turnaround each time. Both follow from the
  design, and no test measures them.
- A drain or read turn that cannot issue its first command ends at the
  start limit (Scheduler document, Read and write modes), but a read turn
  blocked by a pending REFAB still has to wait for that refresh. In
  `bus_refab` the longest gaps are 171 to 187 cycles against a bound of
  189, and a read waited up to 833 cycles (bound 1,718).
- `timing_program` requires a command pair at exactly its programmed
  spacing for eight timing rules only (test plan, `timing_program`). For
  the others the stack model catches a spacing shorter than programmed, but
  a controller that kept a wider spacing than programmed would pass, which
  costs bandwidth and not data.
