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
`make elab`, `make formal`, `make test` and `make mutants`).

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys with slang: no latch, loop, undriven or multiply driven net |
| `make formal` | unbounded proofs of the FIFO, arbiter and age matrix (sby), and the same properties in simulation |
| `make test` | unit testbenches and the top-level regression, both builds |
| `make model` | the Murphi models of the recovery protocol (rumur, outside CI) |
| `make mutants` | each row of the mutant table `dv/mutants/mutants.tsv` against the unit test run that kills it, or its eqy proof (`doc/mutants.rst`) |
| `make synth` | synthesis of the large build in the ASAP7 flow and timing before placement (outside CI) |
| `make synth-unit` | synthesis and timing of one unit, for example `UNIT=ilo_channel UNIT_BUILD=small` (outside CI) |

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
| locked write held with the channel disabled, longest wait | 8 cycles | at most max(ALERT_LAT, WPE_LAT) + 4 = 10 | `lock_wait` |
| one- and two-symbol errors corrected | every vector of `dv/tests/cases/rs_vectors.txt` | all | ECC unit test |

The replay of a full window of column commands is reported by
`alert_window` (`replay_window` lines): 38 to 55 cycles for 6 to 8 commands
when their rows must be opened again, with outliers of 100 and 173 cycles
where a replay waits behind a refresh. The issue-stage unit test
(`make unit-issue`, run `replay_full`) replays 33 owed column commands in 121
cycles.

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by review or by a unit designer. The failing top-level runs
are listed in `TB_KNOWN_FAIL` of `dv/tests.mk`. They run in `make test` and
report `KNOWN` without failing it.

Failing tests:

- `errlog` and `alert_link_same_cycle` (both builds): `FIRST_ALERT` holds
  the open row of a failing RD or WR in `ROW` (for example 0xa0401c8c where
  0xa0400000 is expected), while the register description gives zero for a
  field the command does not carry. Slot, bank and column are right, and the
  counters and the other captures pass.
- `train_traffic` (both builds): after a retraining that moves the stack's
  PHY read delay from 0 to 3, and once a first round of traffic at the new
  delay has passed, reads of the next round of random traffic are never
  answered (three reads on the small build, the last beat of a wrapped read
  on the large build) until the testbench's watchdog ends the run, so
  design review finding 8 is not closed at the top level. `train_align`,
  `train_reset`, `train_timeout` and `train_refresh` pass.
- `scrub_dead_pin` and `reset_scrub` (both builds, and `small_x` seed 14):
  listed until their runs with the corrected tests (write data of the last
  preloaded line in the stack before it is sampled, corrections counted from
  the final reads on) are in on both builds.
- `alert_refresh_owed` (both builds): the case of design review finding 10
  where the stack really refreshes the bank of the oldest owed read at an
  alert is not reached. In every round the retry engine replayed the owed
  read before the refresh manager took its bank, so the stack hook never had
  a refresh to fail a command behind. Its alerts otherwise recover within
  26 cycles.
- Issue-stage unit run `alert_refresh` (`make unit-issue`, KNOWN): the same
  case of design review finding 10 is not reached in the unit either, so its
  alert-to-replay figure is not measured.

Targets and features:

- 400 MHz is not shown for the large build. `make synth` did not run to the
  end this time (the flow hung in its tool version query under load).
  `make synth-unit UNIT=ilo_channel UNIT_BUILD=small`, on the RTL before the
  refresh-grant and write-buffer changes, gave 142,821 cells and
  21,153 um2, a worst setup slack of -175.5 ps at 2,500 ps on 5 endpoints,
  all on paths from input ports to output ports, and +116.2 ps from
  register to register. The first full run (abc, an earlier RTL) gave
  982,022 cells, -787 ps and 1,829 failing endpoints through `ilo_timing`,
  the stage-two pick, the issue grant and the write-buffer read. The
  write-buffer read now starts from the registered column command (unit
  synthesis of `ilo_wr_data` alone: +1,049 ps on that path), and the refresh
  manager registers its grants. Stage-two blocks that take the picked bank
  off the grant path are written but not merged, because they have not
  passed the issue-stage and top-level tests.
- A pin stuck inside the stack, not on the link, is marked dead by the
  hardware from its corrected reads like a link pin. Write parity then leaves
  the pin out while the stack checks the full parity, so nearly every write
  takes three write-parity resends before it is confirmed (seen in
  `random_errors`, which passes because the data stays right). The mark
  assumes a pin stuck on the link in both directions.
- Initialization runs no training, so after reset `PHY_RD_DELAY` is 0 and a
  PHY with another read delay needs `CMD.RETRAIN` before traffic.
- The read path holds a late read's data in a RAM of 32 x 580 bits per
  pseudo-channel while ALERT_LAT is at least RL plus the PHY read delay, and
  the merge path parks decoded lines in a RAM of 32 x 512 bits. Neither is in
  the RAM table of the plan, and the hold RAM has not been through
  synthesis.
- Replays to closed banks run well under the column rate (33 owed column
  commands in 121 cycles in `make unit-issue`), because the retry engine's
  look-ahead opens one bank ahead only.
- Mutant row M26 (reset value of a hazard-unit flag) survives. It is
  believed equivalent but has no eqy proof, and both waivers are used (M08,
  M32), so `make mutants` fails on it and CI runs the mutant rows of every
  unit but the scheduler (`doc/mutants.rst`).
- Mutant row M17 (register unit) cannot run on the merged tree, because the
  register unit test fails there (initialization issues 30 commands, the
  test expects 27), so `make mutants` fails until that test is fixed.
- Coverage and layout targets (`make coverage`, `make pnr`) are not written
  yet. `make formal` proves three small blocks only (`doc/formal.rst`).
- The Murphi models run only at very small sizes (see the recovery model
  document) and were not rerun after the back-to-back replay change, which
  changes only pipeline timing. The enqueue same-cycle retire case has no
  directed test that forces that exact cycle (`hazard_retire_same_cycle`
  sweeps the write over 24 cycles around it).
- Several tests of the recovery, data-error and maintenance groups were
  written while their RTL was being built and ran first on the merged
  design. Their checks come from the specification and the models, but
  most have run on one seed only.
