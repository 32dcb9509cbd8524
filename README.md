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
`make elab`, `make formal`, `make test`, `make coverage` and `make mutants`).

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys with slang: no latch, loop, undriven or multiply driven net |
| `make formal` | proofs (sby) of the FIFO, arbiter, age matrix, reorder buffer, same-line chains, refresh manager and retry engine at small sizes, and the same properties in simulation (`doc/formal.rst`) |
| `make test` | unit testbenches and the top-level regression, both builds |
| `make coverage` | line, branch and cover-point coverage of the RTL from the runs of `make test` and the register and sequencer unit tests, at least 90 % each and every cover point hit (`doc/coverage.rst`) |
| `make model` | the Murphi models of the recovery protocol (rumur, outside CI) |
| `make mutants` | each row of the mutant table `dv/mutants/mutants.tsv` against the unit test run that kills it, or its eqy proof (`doc/mutants.rst`) |
| `make synth` | synthesis of the large build in the ASAP7 flow and timing before placement (outside CI) |
| `make synth-unit` | synthesis and timing of one unit, for example `UNIT=ilo_channel UNIT_BUILD=small` (outside CI) |

On the 8-core machine `.ci/run` on a clean clone with an empty `HOME` took
15.8 minutes: about 8 for the tests, lint, elab and formal run together and
7.7 for `make mutants`. That was before the test builds carried the coverage
counters, before `make coverage` joined the run and before the top-level
regression grew to three seeds per build for the random tests and two for the
directed recovery tests.

The specification is `doc/interface.rst`. Unit documents sit beside it.

## Measured results

Figures from `make test` on the large build with the test timing set
(`doc/interface.rst`, Stack rules), refresh on, the PHY read delay at zero.

| figure | measured | target | test |
|---|---|---|---|
| streaming reads across bank groups, data-bus utilization | 100.0 % | at least 90 % | `perf_stream` |
| streaming reads with a marked dead pin, data-bus utilization | 99.8 % | at least 90 % | `dead_pin_stream` (large) |
| 2:1 random 64-byte reads and writes, data-bus utilization | 89.2 % | at least 70 % | `perf_mixed` |
| idle read latency, median of 8 reads on banks without a refresh | 24 cycles | at most 12 + t_rcd + rl = 26 | `perf_latency` |
| idle read latency, worst of 8 reads on banks without a refresh | 26 cycles | at most 26 | `perf_latency` |
| idle read that met a per-bank refresh of its bank (1 of 17 reads, reported only) | 76 cycles, 20 after the refresh ended | none | `perf_latency` |
| corrected read, extra latency (median of 8) | 4 cycles | at most 6 | `ecc_latency` |
| alert to first replayed command | 21 to 32 cycles | at most 64 | `alert_read`, `alert_write`, `alert_refresh`, `alert_window`, `alert_recovery`, `random_recovery` |
| alert to first replayed command, the oldest owed read's bank refreshing (refresh sent during the recovery before) | 33 to 55 cycles | at most 64 | `alert_refresh_owed` (large) |
| locked write held with the channel disabled, longest wait | 8 cycles | at most max(ALERT_LAT, WPE_LAT) + 4 = 10 | `lock_wait` |
| one- and two-symbol errors corrected | every vector of `dv/tests/cases/rs_vectors.txt` | all | ECC unit test |

The replay of a full window of column commands is reported by
`alert_window` (`replay_window` lines): 31 to 38 cycles for 7 or 8 commands
when their rows must be opened again (large build, seed 1). Before the
deeper bank look-ahead of the retry engine the same run gave 38 to 55
cycles, with outliers of 100 and 173 cycles where a replay waited behind a
refresh. The issue-stage unit test (`make unit-issue`, run `replay_full`)
replays 33 owed column commands in 62 cycles, and its run `alert_refresh`
measures 45 cycles from the alert to the first replay when the stack is
refreshing the bank of the oldest owed command (refresh 25 cycles before
the alert, target 64).

Coverage of the shipped RTL from `make coverage` (every run of `make test`
on both builds plus the register, sequencer, ECC and issue unit tests, merged
with `verilator_coverage`; counting rules in `doc/coverage.rst`):

| figure | measured | target |
|---|---|---|
| lines (Verilator line points) | 98.5 % (516 of 524) | at least 90 % |
| branches (Verilator branch points) | 98.4 % (688 of 699) | at least 90 % |
| cover points (`ILO_COVER` and the test plan's `cov_` points) | 91 of 92, `rd_dropped_after_replay` never hit | all |

Excluded from the figures (`dv/coverage/exclusions.txt`): ten arms, in
`ilo_axi_rd`, `ilo_axi_wr`, `ilo_rob` and `ilo_cmd_issue`, whose only statement
is a `return` inside a function, because Verilator 5.052 places their
counter after the return and never counts them. `cov_alert_refresh_owed` is
reported as known, because only the known failure `alert_refresh_owed`
reaches it.

Unit synthesis of the large build at 2,500 ps, slow corner, each line from
`make synth-unit UNIT=<unit> UNIT_BUILD=large`, with `UNIT_G=` for the
units that take no `NUM_SID` (figures for every unit and
the whole-build attempt are in `doc/synthesis.rst`):

| unit | cells | worst slack | register to register | worst path |
|---|---|---|---|---|
| `ilo_sched` (with the hazard chains) | 207,085 | -886.3 ps | +1,047.2 ps | `slots_i` to `col_pick_o` (ports) |
| `ilo_axi_rd` (with the ROB) | 35,059 | +74.9 ps | +1,069.1 ps | `fatal_i` to `rd_line_valid_o` (ports) |
| `ilo_retry` | 62,741 | -328.5 ps | +798.1 ps | `bank_row_i` to `rty_cmd_o` (ports) |
| `ilo_hazard` | 36,584 | +0.8 ps | +1,769.9 ps | `rd_lookup_i` to the line (ports) |
| `ilo_rd_return` | 29,782 | -53.6 ps | +917.9 ps | `dead_pin_i` to `rd_done_o` (ports) |
| `ilo_bank_state` | 26,606 | -225.1 ps | +1,730.0 ps | `slots_i` to `settled_o` (ports) |
| `ilo_wr_data` | 12,001 | +280.9 ps | +1,357.9 ps | `col_issue_i` to the pick hold |
| `ilo_timing` | 6,327 | -12.6 ps | +1,842.6 ps | `slots_i` to `wr_ok_o` (ports) |
| `ilo_refresh` | 5,880 | +266.4 ps | +799.5 ps | `init_done_i` to `ref_block_o` |
| `ilo_cmd_issue` | 2,981 | -383.6 ps | no such path | `rty_cmd_i` to `ref_gnt_o` (ports) |

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by review or by a unit designer. The failing top-level runs
are listed in `TB_KNOWN_FAIL` of `dv/tests.mk`. They run in `make test` and
report `KNOWN` without failing it.

Failing tests:

- `alert_refresh_owed` (small build, seeds 1 and 2): the case of design
  review finding 10, where the stack refreshes the bank of the oldest owed
  read when its replay is due, is not reached on the small build, so its
  figure comes from the large build only. In all 16 rounds the RD to the
  bank about to refresh was not on the PHY before the alert, because the
  five activates share one stack ID and wait for `t_rrd` and `t_faw`, so
  that read was never dropped. Fewer reads ahead were not tried. In the one
  stack ID the urgent REFPB also waits `t_rrefd` after every activate of the
  replay, and the retry engine opens the bank of a later owed read as soon
  as its activate is legal, so we expect the engine to open that bank ahead
  of the refresh there.

- `refresh-debt` of `make formal` (the refresh debt of one bank against the
  stack's limit, `doc/formal.rst`) is undecided. `abc pdr` reaches no
  result within 10 minutes, nor with the limit and watched bank fixed or
  with tREFI scaled down further. It is listed in `FORMAL_KNOWN` of
  `dv/formal/formal.mk`, runs with a 2-minute limit and reports `KNOWN`
  without failing `make formal`. It passes the simulation run of the same
  harness.

Targets and features:

- The coverage figures above come from runs without `alert_rd_late`, and
  in them `make coverage` fails on one cover point, `rd_dropped_after_replay`
  of `ilo_rd_return` (a read dropped by an alert whose replay is issued while
  the dropped read's tag is still in the return pipeline, so the tag is
  marked superseded). `alert_rd_late` drives the latency set that reaches it
  (`RL` 31, `PHY_RD_DELAY` 7, `ALERT_LAT` 1 to 16) and passes on the small
  build, where the point counts 99 and 98 on seeds 1 and 2. Its large-build
  runs and a full `make coverage` have not been run with it yet.

- 400 MHz is not shown for the large build. `make synth` now gets past the
  flow's KLayout version query, but the whole run does not finish in a
  working session on a shared machine: it was stopped after 54 minutes in
  the mapping step (peak 3.3 GB), so there is no whole-build cell count or
  slack for the present RTL. The first whole run (abc, an earlier RTL) gave
  982,022 cells and -787 ps.
- The logic of the large build is still far too big. The scheduler's unit
  run went from 247,279 to 207,085 cells when the per-entry bank selects and
  compares gave way to one bank decode per entry and stage-two compares
  (Scheduler document, Implementation cost). The age matrices, the pick
  multiplexers and the per-bank summaries over every entry were not reworked.
- The stage-two pick path of the large build is not shown with the margin
  aimed for (500 ps before placement). Stage two now compares each entry's
  bank with the slot registers instead of selecting the `ok_now` vectors of
  `ilo_timing`, so the path runs from the slot registers through the
  compares, the age matrix, the pick multiplexer and the issue stage. Its
  pieces add up to about 2,130 ps (Scheduler document, Implementation cost),
  with no wires counted. No large channel run was finished on this RTL. In
  `make synth-unit UNIT=ilo_channel UNIT_BUILD=small` the paths into the slot
  registers have at least +787 ps and the worst register path +481.0 ps.
- Unit runs of `ilo_sched`, `ilo_cmd_issue`, `ilo_retry`, `ilo_bank_state`, `ilo_regs`,
  `ilo_rd_return` and `ilo_timing` fail only on paths from an
  input port to an output port under the 40 % budgets on both sides. In the
  block these ports are registers of the neighbouring unit, but only a whole
  run shows that.
- A pin stuck inside the stack is marked like a link pin. Write parity then
  keeps a per-PC choice for the marked pin (left out or kept in), switched
  by a write-parity error on a word whose two choices differ, so such a pin
  costs a few resends once (5 writes per PC in `dead_pin_inside`) rather
  than one per write. A wrong switch after an unrelated write-parity error
  costs one more resend, and that mix is not tested at the top level.
- The read path's next-mark logic of the dead pin and the parity-choice
  history of the write path have not been through synthesis.
- The read path holds a late read's data in a RAM of 32 x 580 bits per
  pseudo-channel while ALERT_LAT is at least RL plus the PHY read delay, and
  the merge path parks decoded lines in a RAM of 32 x 512 bits. Neither is in
  the RAM table of the plan, and the hold RAM has not been through
  synthesis.
- Replays to closed banks run at about half the column rate (33 owed column
  commands in 62 cycles in `make unit-issue`), because the retry engine has
  one request per cycle at the issue stage, so each activate takes a cycle
  from the column commands.
- The reorder buffer and retry engine proofs of `make formal` are bounded
  (12 and 18 cycles from reset), because `abc pdr` does not converge on
  them. The retry engine is proved with every spacing at one cycle, for
  command-parity alerts only. The refresh proof runs per-bank mode only,
  with tREFI and the bounds of its environment scaled down
  (`doc/formal.rst`).
- The layout target (`make pnr`) is not written yet.
- The Murphi models run only at very small sizes, cut so that `make model`
  finishes within its five-minute limit per model (recovery model document,
  what the cuts leave out). The cycle model has one row per bank, so it never
  takes the precharge before a replay, and no software mode-register writes.
  The enqueue same-cycle retire case has no directed test that forces that
  exact cycle (`hazard_retire_same_cycle` sweeps the write over 24 cycles
  around it).
- The directed tests of the data-error and maintenance groups run on one
  seed each. The random tests run on three seeds per build and the directed
  recovery tests on two.
