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
   +------+--------------+-------+   +------+--------------+-------+
          | PHY cmd/data |                  | PHY cmd/data |
   +------+--------------+------------------+--------------+-------+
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
  in-order replay of dropped commands from the command window), write-parity
  resends from the write buffer, link-parity read retry (three retries, then
  ECC decides), and a fatal state after a programmed number of alerts.
- APB4 register block with a C header (`include/ilo_hbmc_regs.h`) and a
  PHY sequencer for start-up.

Two builds come from one top, `ilo_hbmc`:

| build | PCs | banks per PC | read / write entries | AXI address |
|---|---|---|---|---|
| large (default parameters) | 2 | 64 | 96 / 48 | 31 bits |
| small | 1 | 16 | 32 / 16 | 29 bits |

## Using it

`make test` is the test command (CI runs `.ci/run`, which runs `make lint`,
`make elab` and `make test`).

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys with slang: no latch, loop, undriven or multiply driven net |
| `make test` | unit testbenches and the top-level regression, both builds |
| `make model` | the Murphi models of the recovery protocol (rumur, outside CI) |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv` against the unit tests (outside CI for now) |
| `make synth` | synthesis of the large build in the ASAP7 flow and timing before placement (outside CI) |

The specification is `doc/interface.rst`. Unit documents sit beside it.

## Measured results

Figures from `make test` on the large build with the test timing set
(`doc/interface.rst`, Stack rules), refresh on, the PHY read delay at zero.

| figure | measured | target | test |
|---|---|---|---|
| streaming reads across bank groups, data-bus utilization | 100.0 % | at least 90 % | `perf_stream` |
| 2:1 random 64-byte reads and writes, data-bus utilization | 89.2 % | at least 70 % | `perf_mixed` |
| idle read latency, median of 8 reads | 24 cycles | at most 12 + t_rcd + rl = 26 | `perf_latency` |
| idle read latency, worst of 8 reads | 76 cycles | at most 26 | `perf_latency` (miss, see below) |
| one- and two-symbol errors corrected | every vector of `dv/tests/cases/rs_vectors.txt` | all | ECC unit test |

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by review or by a unit designer.

- The worst of the eight idle reads of `perf_latency` takes 76 cycles on one
  pseudo-channel against a target of 26. Its bank had started a per-bank
  refresh nine cycles earlier, so the read waits out t_rfc_pb (64 cycles).
  The median read (24 cycles) meets the target.
- The patrol scrubber is not built. The scrub enqueue port, the scrub merge
  path and the scrub registers exist, but nothing raises a scrub request.
  A clean scrub read is written back unchanged instead of cancelled.
- PHY training and read-data alignment run in the sequencer but are not yet
  exercised at the top level. Alignment reads carry no read tag, and neither
  refresh nor the issue stage is held while training is requested.
- The sequencer has no time-out on a command that is never granted.
- No top-level test injects command-parity alerts, write-parity errors,
  stuck pins or cell errors yet. Recovery is tested in the issue-stage unit
  testbench, whose checker acts as the stack. The requirement corner cases
  "an alert during a refresh with same-bank writes queued" and "a dead pin
  plus a new cell error during a scrub write-back" have no top-level test.
- A dead pin fails beat-group parity on most accesses, so reads take three
  link retries and writes three parity resends before ECC or confirmation
  takes over (second design review, case 6). Not mitigated.
- The retry engine decides that a read's data was dropped by asking its
  window when the data is missed, which needs rl plus the PHY read delay to
  be at least alert_lat (true for the test timing set). Replays leave a
  one-cycle gap after each command, and a write-parity resend that runs out
  shares the exhausted-retry counter with reads.
- `STATUS.QUIESCED` drops for a few cycles after every refresh, because
  refreshes sit in the command window. Software that writes locked
  registers must retry on PSLVERR.
- The merge path parks decoded lines in a second RAM of 32 x 512 bits per
  pseudo-channel, which the RAM table of the plan does not list.
- 400 MHz is not met yet. The flow of `make synth`, run with abc
  (`SYNTH_ARGS=` instead of the `-noabc` default) on the RTL as it stood
  before the retry engine's recovery and the last scheduler changes, gave
  982,022 cells and 134,234 um2 for the large build, including per
  pseudo-channel 9 fakeregfile_64x64 (write buffer), 8 fakeregfile_128x64
  (reorder buffer) and 12 fakeregfile_32x46 (merge staging RAM), in 1 h 39
  min with 3.3 GB. Its timing before placement at the slow corner gave a
  worst setup slack of -787 ps against 2,500 ps, 1,829 failing endpoints
  and a worst hold slack of +46 ps. The worst paths run from the timing
  registers and slot registers through `ilo_timing`, the stage-two pick of
  `ilo_sched` and the grant of `ilo_cmd_issue` into the write-buffer read
  of `ilo_wr_data` (started from the same-cycle grant so that WL 2 works)
  and into the registered refresh candidates of `ilo_refresh`. `make synth`
  itself has not been run to the end on the final RTL.
- `make mutants` is outside CI. Its first run killed 16 of the 22 rows it
  could run, six survived (see `doc/mutants.rst`), and the eight rows of the
  issue-stage unit have not run yet.
- Coverage, formal and layout targets (`make coverage`, `make formal`,
  `make pnr`) are not written yet.
- The Murphi models run only at very small sizes (see the recovery model
  document), and the enqueue same-cycle retire case they found has no
  directed test that forces that exact cycle.
