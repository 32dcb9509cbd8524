Synthesis and timing of the large build
=======================================

The large build (the default parameters of ``ilo_hbmc``) is synthesized with
the stock OpenROAD flow for ASAP7 and timed before placement at the slow
corner. We do not place or route it here.

Its two channels have the same parameters, so the flow maps one channel and
uses its netlist for both. The rest of the top is mapped separately with the
channel as a blackbox, and the flow then joins the two netlists into one
database, which is what we time.

Running it
----------

``make synth`` runs these steps in ``build/synth`` (``SYNTH_DIR`` picks
another folder):

1. The channel. The flow's synthesis with ``syn/channel.mk`` maps
   ``ilo_channel`` alone with the parameters ``ILO_CHANNEL_PARAMS`` of
   ``syn/config.mk`` (passed as ``VERILOG_TOP_PARAMS``) and writes
   ``results/asap7/ilo_channel/base/1_2_yosys.v``.
2. The top. The flow's synthesis with ``syn/config.mk`` and
   ``FLOW_VARIANT=top`` maps ``ilo_hbmc`` with ``ilo_channel`` in
   ``SYNTH_BLACKBOXES``. Its netlist has two instances of a cell named
   ``ilo_channel``, which is the module name of the channel netlist, because
   a top module keeps its name in the flow.
3. The join. The flow's ``synth`` target with both netlists in
   ``SYNTH_NETLIST_FILES`` concatenates them into ``1_2_yosys.v`` of
   ``results/asap7/ilo_hbmc/base``, and its ``1_synth`` step links them and
   writes ``1_synth.odb``.
4. ``syn/sta.tcl`` in OpenROAD times that database with the WC liberty
   files and ``syn/constraint.sdc``.
5. ``syn/check_synth.py`` reads the reports and prints the figures.

The flow's own make rules decide what is stale, so a change in the RTL
reruns all three syntheses, and a second ``make synth`` with nothing changed
only times the database again.

``syn/canonicalize.tcl`` runs in the flow's read step of every synthesis
(``SYNTH_CANONICALIZE_TCL``). In the top it checks that both channel
instances carry exactly the values of ``ILO_CHANNEL_PARAMS`` and stops the
flow if they do not, so the one channel netlist cannot silently stand for a
channel with other parameters. It then removes the parameters from the
instances, because the Verilog reader of OpenSTA accepts none on an
instance. ``check_synth.py`` also fails if the joined netlist defines a
module twice (the flow would keep the first one silently).

The target fails when a report, a report section or a run-time line is
missing, when a report line cannot be parsed, when the timing checks find an
unclocked or unconstrained point, when the cell count of the database and
of the Yosys reports differ, or when a RAM below did not come out as macros
in both channels. It does not fail on negative slack, which is a figure to
report. The script prints whether the 2,500 ps target is met.

To run the flow on another tree, check it out and run ``make synth`` at its
top. It needs the flow at ``FLOW_HOME`` (``/opt/orfs/flow`` by default) and
takes well over an hour on the 8-core machine (see the results). It is run by
hand and not in CI.

Mapping settings
----------------

The flow reads the sources with the slang front end and flattens them
(``SYNTH_HIERARCHICAL=0``), except that ``canonicalize.tcl`` keeps every
unit as a module. A unit is an instance with at most three ``u_`` levels in
its path from the top of the build, for example
``g_pc[0].u_channel.u_sched.u_rdq``, and everything below a unit is
flattened into it. Cells then carry the path of their unit, which is what
the per-unit tables are built from. Optimization stops at unit boundaries,
as it would in a layout of this size.

``SYNTH_ARGS`` keeps ``-noabc``, which only changes the generic mapping
inside Yosys, and ``ABC_AREA=1`` picks the flow's ``abc_area.script`` for
the final mapping to cells. We chose them with the flow on ``ilo_axi_rd``
alone (39,735 cells, the unit with the reorder buffer), run by hand at
2,500 ps because a whole channel takes too long to compare settings on:

=============================== ========= ============ ==================
Settings                        CPU time  Worst slack  Reg to reg slack
=============================== ========= ============ ==================
flat, ``-noabc``, area script   144 s     +282.9 ps    +1,024.2 ps
flat, ``-noabc``, speed script  195 s     +282.2 ps    +716.0 ps
flat, abc in Yosys, area script 144 s     +252.9 ps    +625.3 ps
every module kept, area script  112 s     +268.3 ps    +491.2 ps
=============================== ========= ============ ==================

The area script was at least as good on every figure, and the speed script
took a third more CPU time. Keeping every module (the earlier setting) cost
about 500 ps of register-to-register slack on this unit, which is why only
units are kept now.
With every module kept and the speed script, a run of the whole top had
been stopped after 54 minutes in the mapping step.

Setup
-----

``ILO_RAM_MACRO`` is defined, so every ``ilo_ram_1r1w`` is built by
``ilo_ram_tiled`` from the platform's register-file macros, which have one
read port and one write port. ``ilo_ram_tiled.sv`` is added to the file
list for this flow only. The slang front end blackboxes every cell of
``ADDITIONAL_LIBS``, so the macros stay as instances. The GF(2^8) loops need
``--unroll-limit=1000000``. The platform's adder map is switched off.

=================== ======================= =================================
RAM                 size per PC             macros per PC
=================== ======================= =================================
write buffer        64 x 576                9 ``fakeregfile_64x64``
reorder buffer      128 x 512               8 ``fakeregfile_128x64``
merge staging RAM   32 x 512                12 ``fakeregfile_32x46``
=================== ======================= =================================

The first two are required as macros and checked. The merge RAM is listed as
it comes out.

Constraints
-----------

=============================== ============================================
Constraint                      Value
=============================== ============================================
clock ``clk_i``                 2,500 ps (400 MHz), ideal before placement
setup clock uncertainty         100 ps
input delay, max / min          1,000 ps (40 %) / 100 ps
output delay, max / min         1,000 ps (40 %) / -50 ps
input drive                     ``BUFx2_ASAP7_75t_R``
output load                     4 fF
``rst_ni``                      false path
=============================== ============================================

The setup uncertainty stands for what the ideal clock leaves out until the
tree is built. We budget about 30 ps of cycle-to-cycle jitter for a 400 MHz
PLL and about 70 ps of skew for a tree over about 100,000 flops and the RAM
macros. No tree has been built for this build, so the figure is an
allowance and not a measurement. A register-to-register path has 2,400 ps
for clock-to-output, logic and setup.

The input and output budgets leave 60 % of the cycle to the PHY and the AXI
fabric on the other side. ``rst_ni`` reaches only the reset synchronizer,
whose flops absorb its arrival, so no timing applies from the port. The
synchronized reset is a single unbuffered net to about 64,000 flops until
placement builds its tree, so ``sta.tcl`` turns recovery and removal checks
off. Before placement only data pins are timed.

There are no wire loads before placement. Delays come from cell pin loads
alone, and high-fanout nets are not yet buffered by the resizer, so a few
nets (the macro enables, for example) are slower than they will be after
repair. Hold is reported with an ideal clock and is not meaningful yet.

Reports
-------

The Yosys cell reports (``synth_stat.txt``) of the channel and of the top
are in ``build/synth/reports/asap7/ilo_channel/base`` and
``build/synth/reports/asap7/ilo_hbmc/top``. Our two files are in
``build/synth/reports/asap7/ilo_hbmc/base``:

================= ===========================================================
File              Contents
================= ===========================================================
``ilo_sta.txt``   summary (period, worst setup slack, TNS, failing endpoints,
                  worst hold slack), timing check problems, the 20 worst
                  paths, the 20 worst paths between registers and macros,
                  failing endpoints per unit, the worst path ending in each
                  unit, cells, flops and area per unit, and every macro
                  instance
``ilo_paths.txt`` full timing reports of both lists of 20 paths
================= ===========================================================

A unit is an instance path cut after its third ``u_`` level, for example
``g_pc[0].u_channel.u_sched.u_rdq``, and ``top`` is the glue of
``ilo_hbmc``. Cells of a unit include everything flattened into it, and
``io`` stands for the ports. The worst paths are the worst endpoints with
one path per pair of start and end registers, so the 32 bits of one
register or the tiles of one RAM appear once. Each path lists the units it
passes through.

The run times and peak memory come from the flow's own logs, and for the
timing step from ``/usr/bin/time`` in ``syn/synth.mk``.

Results of make synth
---------------------

The present RTL was synthesized by one ``make synth`` run from a clean
build folder, with small unit layouts and top-level test runs beside it.
Since the run before, the unit paths were cut for layout (Layout of the
small build, Results): the enqueue arbiter registers its payload, the AR
port has a holding register and the write line a skid entry, the issue
stage combines the bank state's and the channel rules' legality itself,
the refresh hold moved to the grant, and the retry engine takes its
activate legality and its grant through registers. The Before column gives
the run before, on the RTL with the refresh-wait change of the scheduler.

=========================== ========== =========== ==========
Step                        Run time   Peak memory Run time
                                                   before
=========================== ========== =========== ==========
channel read                0:57       0.61 GiB    0:20
channel synthesis           47:52      1.73 GiB    35:01
top read                    0:03       0.36 GiB    0:02
top synthesis               0:18       0.18 GiB    0:12
join (read and netlists)    0:01       0.03 GiB    0:00
netlist to database         0:43       2.64 GiB    0:35
timing (``sta.tcl``)        3:58       4.33 GiB    2:52
=========================== ========== =========== ==========

The run gives 1,052,204 cells and 144,193.8 um2 of cell and macro area,
with 519,946 cells and 71,290.2 um2 per channel by the Yosys report (before
1,035,940 cells, 511,814 per channel), and the same 90 macros. The read
queue has 160,354 cells and the write queue 69,333 (before 159,648 and
68,983). Most of the growth is in the write front end's skid entry (a
second line of data and strobes) and the retry engine's copies of its
status flops.

=============================== ========== ==========
Timing at the slow corner       This run   Before
=============================== ========== ==========
worst setup slack               +92.0 ps   +92.0 ps
TNS                             0.0 ps     0.0 ps
failing endpoints               0          0
worst register-to-register      +227.1 ps  +255.3 ps
worst hold slack (ideal clock)  +45.6 ps   +45.6 ps
=============================== ========== ==========

``make synth`` meets the 2,500 ps target before placement, with the 100 ps
setup uncertainty. The worst path is still ``apb_i`` to ``apb_o`` through
the register block (+92.0 ps). The worst register-to-register path now
starts at a timing register of ``u_regs`` and runs through ``u_timing``,
the read queue and the column pick of ``u_sched`` into the slot registers
of ``u_cmd_issue`` (56 levels, +227.1 ps). The sequencer's grant, the worst
path of the run before, no longer passes the retry engine's legality and
has +740.4 ps. The worst path ending in each unit with registers, channel 0
and the top:

=============================== ========= ====================================================
Unit                            Slack ps  Route
=============================== ========= ====================================================
``u_cmd_issue``                 +227.1    regs, timing, rdq, sched, issue
``u_dead_pin``                  +242.5    APB port, error log, registers, error log, dead pin
``u_refresh``                   +299.6    regs, timing, rdq, sched, issue, refresh
``u_sched.u_mode``              +486.3    regs, timing, rdq, sched, issue, sched, mode
``u_sched.u_wrq``               +533.9    regs, timing, rdq, sched, issue, sched, wrq
``u_sched.u_rdq``               +593.4    regs, timing, rdq, sched, issue, sched, rdq
``u_sched``                     +597.1    issue, sched, rdq, sched, rdq, sched
``u_wr_data``                   +709.1    dead pin, read return, write data
``u_retry.u_window``            +725.3    regs, retry, window
``u_phy_seq``                   +740.4    retry, window, retry, issue, sequencer
``u_retry``                     +779.5    retry, window, retry, search, retry
``u_rd_return``                 +942.2    within the unit
``u_axi_rd.u_rob``              +982.9    dead pin, read return, ROB
``u_axi_wr``                    +987.4    port, write front end
``u_bank_state``                +1,432.4  issue, bank state
``u_timing``                    +1,632.8  issue, timing
``u_enq``                       +1,693.1  ROB, enqueue
=============================== ========= ====================================================

The dead-pin detector's path is the DEAD_PIN write, which reaches the
detector's flops in its APB access phase (Registers, dead pin).

An earlier run
~~~~~~~~~~~~~~

The rest of this section gives an earlier ``make synth`` run on its own
RTL. The run before came after it and after these fixes: the retry window
takes no write as owed from the fatal alert's cycle, the refresh manager
holds refreshes for an idle read and for owed replays, the issue stage
keeps the sequencer out of alert recoveries, and the scheduler masks aged
precharges of a bank whose claimed activate is on the PHY. Since the whole
run before the earlier one (Replay and sequencer grants), the pick blocks of the issue stage were
registered, the refresh manager keeps a bank with a refresh on the PHY out
of its candidates (the bank state and issue document, Issue stage and
Refresh), and the retry engine looks up its banks through the slot
registers (the retry document, Alert recovery). Over the first two
changes the scheduler alone (``make synth-unit UNIT=ilo_sched
UNIT_BUILD=small`` with a 1,000 ps input budget) went from -803.5 ps to
-783.0 ps. Its worst path now starts at ``slots_i`` instead of ``block_i``,
and its worst path through ``block_i`` went to -497.2 ps.

The Before columns hold the figures that this section gave until now. They
come from the ``make synth`` run on the RTL before the replay and sequencer
grant changes, because only the worst paths of the run after those changes
were kept (Replay and sequencer grants).

The run was made on the 8-core machine with other work beside it (unit
layouts, a top-level regression and formal proofs), so its run times are
those of a loaded machine. By the flow's log, the channel synthesis had
50 minutes of CPU time and got 65 % of one core on average.

=========================== ========== =========== ========== ===========
Step                        Run time   Peak memory Run time   Peak memory
                                                   before     before
=========================== ========== =========== ========== ===========
channel read                0:32       0.61 GiB    0:27       0.61 GiB
channel synthesis           1:16:41    1.65 GiB    54:39      1.68 GiB
top read                    0:03       0.36 GiB    0:03       0.36 GiB
top synthesis               0:16       0.18 GiB    0:19       0.18 GiB
join (read and netlists)    0:01       0.03 GiB    0:01       0.03 GiB
netlist to database         0:33       2.56 GiB    0:48       2.58 GiB
timing (``sta.tcl``)        3:25       4.18 GiB    3:57       4.23 GiB
=========================== ========== =========== ========== ===========

The steps add up to 81:31, against about an hour before and 54 minutes
for the run after the grant changes. Nearly all of it is the mapping of the
channel, which took 22 minutes longer than before, and ABC had 84 % of its
CPU time. We cannot tell from these runs how much of the increase comes
from the RTL and how much from the load. Peak memory stayed within
0.05 GiB of the earlier run in every step.

``make synth`` gives 1,014,648 cells and 139,903.4 um2 of cell and macro
area by the Yosys reports, and 95,175 flops (1,025,689 cells,
141,448.4 um2 and 95,033 flops before). Each channel has 500,862 cells and
69,118.4 um2 by the Yosys report (506,391 cells and 69,892.2 um2 before),
and the top outside the channels has 12,924 cells (12,907 before). Both
channels come from one netlist, so the table gives channel 0. Areas in the
table are cell outlines in the database. The macros of each RAM count in
its wrapper.

=================================== ======= ====== ========= ============
Unit (under ``g_pc[0].u_channel``)  Cells   Flops  Area um2  Cells before
=================================== ======= ====== ========= ============
``u_sched.u_rdq``                   151,240 10,791 18,324.5  155,864
``u_sched.u_wrq``                   65,656  3,333  7,674.5   68,481
``u_bank_state``                    43,016  3,072  4,913.7   43,117
``u_axi_rd.u_rob``                  42,278  6,741  8,024.2   42,278
``u_sched.u_hazard``                41,824  5,229  5,469.9   41,909
``u_retry.u_window``                31,086  5,211  4,272.1   31,129
``u_retry``                         26,753  258    2,500.4   26,330
``u_rd_return.u_dec``               24,664  5,330  4,424.4   24,664
``u_timing``                        11,173  650    1,283.8   11,007
``u_rd_return``                     10,468  1,717  1,384.6   10,468
``u_wr_data``                       7,829   1,368  1,164.5   7,560
``u_axi_wr``                        7,166   1,261  1,007.1   7,166
``u_refresh``                       6,524   564    751.7     6,172
``u_wr_data.u_enc``                 6,488   0      978.5     6,359
``u_sched``                         6,081   246    615.8     6,041
``u_cmd_issue``                     5,580   274    615.5     4,806
``u_refresh`` arbiters (2)          4,070   128    408.0     4,070
pickers of ``u_sched`` (6)          3,506   0      336.0     3,506
``u_retry`` searches and events     1,623   101    475.2     1,623
other units                         3,798   453    474.5     3,802
RAM wrappers with macros            39      34     4,660.6   39
=================================== ======= ====== ========= ============

The issue stage, whose pick blocks are now registered, grew by 774 cells
and 70 flops. The refresh manager grew by 352 cells and the retry engine
by 423. The read and write queues came out 4,624 and 2,825 cells smaller.

The top outside the channels holds ``u_regs`` (3,120 cells, 498 flops),
its two error logs (3,185 and 3,259 cells, 426 flops each), ``u_phy_seq``
(1,963 cells, 149 flops) and the two scrubbers (707 and 681 cells, 76 flops
each).

Every RAM came out as macros, 90 in all. Per channel these are 9
``fakeregfile_64x64`` for the write buffer, 8 ``fakeregfile_128x64`` for
the reorder buffer, and ``fakeregfile_32x46`` tiles for the merge staging
RAM (12), the read hold buffer (13) and the retry history (3).

The After grants column is the run in Replay and sequencer grants.

=============================== ========== ============ ==========
Timing at the slow corner       This run   After grants Before
=============================== ========== ============ ==========
worst setup slack               +92.0 ps   +92.0 ps     +92.0 ps
TNS                             0.0 ps     0.0 ps       0.0 ps
failing endpoints               0          0            0
worst register-to-register      +283.7 ps  +271.0 ps    +129.7 ps
worst hold slack (ideal clock)  +45.6 ps   not recorded +45.6 ps
=============================== ========== ============ ==========

``make synth`` still meets the 2,500 ps target before placement, with the
100 ps setup uncertainty. The worst path is again ``apb_i`` to ``apb_o``
through the register block (9 levels, +92.0 ps against its 500 ps between
the two IO budgets).

The worst register-to-register slack went from +271.0 ps to +283.7 ps, but
that path moved from the sequencer grant to the look-ahead of the retry
engine, and the worst path ending in ``u_retry`` got worse, from +330.6 ps
to +283.7 ps. It starts at the slot registers of ``u_cmd_issue`` and runs
through ``u_bank_state``, ``u_timing``, the replay request of ``u_retry``
and the grant of ``u_cmd_issue`` into ``chk_valid_q`` of the look-ahead
(55 levels). Its first gate is an inverter on the slot register's output
that drives 29 loads and takes 166 ps, one of the nets that the resizer
has not buffered yet. We have not split the loss between the RTL changes
(the bank lookup through the slot registers among them) and the spread of
the flattened mapping from one run to the next.

Worst path ending in each unit of channel 0 that has registers, and the
units it passes (``make synth``):

=============================== ========= ========= ==================================================
Unit                            Slack ps  Before ps Route
=============================== ========= ========= ==================================================
``u_retry``                     +283.7    +392.3    issue, bank state, timing, retry, issue, retry
``u_cmd_issue``                 +333.1    +303.9    issue, sched, rdq, sched, issue
``u_refresh``                   +404.3    +335.6    issue, sched, rdq, sched, issue, refresh
``u_sched.u_wrq``               +512.8    +593.5    issue, sched, rdq, sched, issue, sched, wrq
``u_sched``                     +600.6    +609.8    issue, sched, rdq, sched, issue, sched
``u_sched.u_rdq``               +610.5    +642.8    issue, sched, rdq, sched, issue, sched, rdq
``u_wr_data``                   +681.1    +658.7    dead pin, read return, write data
``u_retry.u_window``            +810.9    +129.7    regs, retry, window
``u_rd_return``                 +941.1    +941.1    within the unit
``u_axi_wr.u_aw_queue``         +963.8    +963.8    port, write front end
``u_axi_wr``                    +999.6    +999.6    port, write front end
``u_axi_rd.u_rob``              +1,004.4  +1,004.5  dead pin, read return, ROB
``u_sched.u_hazard``            +1,023.0  +990.6    dead pin, read return, sched, hazard
``u_axi_rd``                    +1,049.2  +1,049.2  port, read front end
``u_rd_return.u_dec``           +1,081.3  +1,081.3  read return, decoder
``u_retry.u_events``            +1,155.9  +1,254.2  window, events
``u_bank_state``                +1,478.9  +1,503.3  issue, bank state
``u_sched.u_mode``              +1,510.8  +1,546.5  wrq, mode
``u_timing``                    +1,711.2  +1,686.2  issue, timing
``u_dead_pin``                  +1,782.7  +1,782.7  within the unit
``u_enq``                       +1,943.9  +1,943.9  ROB, read front end, enqueue
=============================== ========= ========= ==================================================

Against the Before column, the paths ending in ``u_retry.u_events``
(98.3 ps), ``u_sched.u_wrq`` (80.7 ps), ``u_sched.u_mode`` (35.7 ps),
``u_sched.u_rdq`` (32.3 ps), ``u_bank_state`` (24.4 ps), ``u_sched``
(9.2 ps) and ``u_axi_rd.u_rob`` (0.1 ps) got worse, besides ``u_retry``.
Each of them keeps more than 500 ps. The path into ``u_retry.u_window`` now
starts at the timing registers of ``u_regs``, because the replay grant no
longer reaches the owed marks (Replay and sequencer grants).

In the top, the worst path ends in ``u_phy_seq`` (+353.3 ps). It starts at
the slot registers of a channel's ``u_cmd_issue`` and runs through
``u_bank_state``, ``u_timing``, ``u_retry`` and ``u_cmd_issue`` into the
sequencer grant. The paths into ``u_regs`` (+691.8 ps) and its error logs
(+538.6 ps) start at ``apb_i``.

Before placement the delays have no wires, so the layout flow will take
some of this margin away. The thinnest paths are the replay request and
grant into the look-ahead of the retry engine and the APB port path.

First run
~~~~~~~~~

The first run of this flow, on the RTL before the last scheduler, issue
stage and register changes, gave 1,188,040 cells and a worst setup slack of
-850.3 ps on 652 endpoints. Every failing path of the channels was the
stage-two pick. The worst started at ``phy_alert_i``, which gated the
refresh requests, the pick blocks and through them the picks, and the same
route from ``u_retry.cur_valid_q`` failed by 154.2 ps. The APB read failed
by 539.1 ps from ``paddr`` through the read multiplexer of the error logs.
Three RTL changes closed them. Stage two compares each entry's bank with the
slot registers and clears the picker output for whole-kind blocks, so the
retry and sequencer requests no longer enter the age matrix. A refresh
granted in the cycle of an alert is dropped at the slot register instead of
the alert gating the refresh requests. The register block takes the
address decode and the read word in the APB setup phase.

Unit runs
---------

A whole run is too slow to iterate on paths, so ``make synth-unit`` maps one
unit alone (``UNIT``, default ``ilo_channel``, and ``UNIT_BUILD``, ``small``
or ``large``). ``syn/unit_synth.tcl`` reads the sources with slang, keeps
the RAMs as macros, runs Yosys ``synth`` and maps to the RVT cells of the
slow corner with ``dfflibmap`` and ``abc -D 2500``. ``syn/unit_sta.tcl``
times the netlist with OpenSTA under the block's clock, setup uncertainty
and IO budgets, except that the timing and scheduler configuration inputs
arrive 50 ps after the edge, because they come straight from registers of
the register block. It writes ``summary.txt``, ``reg2reg.txt`` and
``worst.txt`` to ``build/synth_unit/<unit>.<build>``. The unit run flattens
the unit, and its mapping script is not the flow's, so its figures differ
from those of ``make synth``.

The table below comes from unit runs made before the setup uncertainty was
added, so every slack in it is 100 ps better than a unit run gives now.
Each line is ``make synth-unit UNIT=<unit> UNIT_BUILD=large`` (with
``UNIT_G=`` for units that take no ``NUM_SID``, whose defaults are the
large build). A unit is flattened and timed alone, with the 40 % input and
output budgets on its own ports. Most failing endpoints of the unit runs
are therefore paths from an input port to an output port, which have 500
ps left. In the block these ports are registers or short logic of the
neighbouring unit, so the register-to-register column is the figure that
carries over.

======================= ======= ====== ========== ========== ===============================
Unit                    Cells   Flops  Worst      Reg to reg Worst path
                                       slack (ps) slack (ps)
======================= ======= ====== ========== ========== ===============================
``ilo_sched`` (hazards) 247,279 19,612 -990.1     +1,125.8   ``slots_i`` to ``col_pick_o``
``ilo_axi_rd`` (ROB)    35,059  6,788  +74.9      +1,069.1   ``fatal_i`` to ``rd_line_valid_o``
``ilo_axi_wr``          7,725   1,621  +406.6     +1,423.4   ``accept_i`` to ``aw_ready_o``
``ilo_enq``             150     1      +168.8     +2,073.9   ``enq_rd_ready_i`` to ``enq_o``
``ilo_hazard``          36,584  5,229  +0.8       +1,769.9   ``rd_lookup_i`` to line out
``ilo_bank_state``      26,606  3,072  -225.1     +1,730.0   ``slots_i`` to ``settled_o``
``ilo_timing``          6,327   650    -12.6      +1,842.6   ``slots_i`` to ``wr_ok_o``
``ilo_cmd_issue``       2,981   101    -383.6     none       ``rty_cmd_i`` to ``ref_gnt_o``
``ilo_refresh``         5,880   692    +266.4     +799.5     ``init_done_i`` to ``ref_block_o``
``ilo_retry``           62,741  7,978  -328.5     +798.1     ``bank_row_i`` to ``rty_cmd_o``
``ilo_rd_return``       29,782  6,599  -53.6      +917.9     ``dead_pin_i`` to ``rd_done_o``
``ilo_wr_data``         12,001  1,217  +280.9     +1,357.9   ``col_issue_i`` to pick hold
``ilo_regs`` (2 logs)   6,722   1,314  -322.2     +1,602.6   ``apb_i`` to ``apb_o``
``ilo_errlog``          2,169   426    +85.5      +1,916.7   register read mux
``ilo_phy_seq``         1,425   149    +65.0      +1,778.3   ``mr_table_i`` to ``seq_cmd_o``
``ilo_scrub``           429     76     +675.1     +1,540.0   ``interval_i`` to the run flag
``ilo_dead_pin``        151     24     +901.5     +1,820.3   ``obs_i`` to the event register
======================= ======= ====== ========== ========== ===============================

No register-to-register path of these units fails. The last one to fail
was the beat grant of the read reorder buffer. Its round-robin arbiter over
128 slots first found the lowest request with ``x & (~x + 1)``, which the
unit flow maps to a ripple carry of about 30 gates (-1,217.3 ps on 2,712
endpoints). ``ilo_rr_arb`` then got an OR prefix of log2(N) levels (proved
equivalent to the old arbiter with Yosys ``equiv_induct`` for N of 5, 64 and
128), which brought the unit to -232.7 ps on 875 endpoints and the refresh
manager's worst register path from +328.8 ps to +799.5 ps. The reorder
buffer now registers a candidate per group of 16 slots and grants among the
groups, which gives +1,069.1 ps (the front-end document, Implementation
cost). The hazard chains' lines and links lost their reset, which saved
652 cells of 37,236.

The stage-two pick runs from the slot registers through ``ilo_timing``,
the queues of ``ilo_sched`` and ``ilo_cmd_issue`` back to the slot
registers, so no unit run contains it. Its pieces were timed by hand with
OpenSTA on the netlists of ``make synth-unit``, with every input at the
clock edge (no make target does this): from the slots to the
``*_ok_now`` outputs of ``ilo_timing`` takes 446.2 ps, from the issue
requests to the pick blocks 183.5 ps (retry engine and sequencer) to
334.6 ps (the bank of an urgent refresh), and from a pick to the slot
registers 659.4 ps including setup. In the ``ilo_sched`` netlist the
queues take 1,244.4 ps from ``rd_ok_now_i`` to ``col_pick_o``, 1,302.7 ps
from ``bank_block_i`` and 1,422.9 ps from ``col_block_i``. Added up with
about 85 ps from clock to flop output, the worst route (slots, ``ok_now``,
column pick, slot register) comes to about 2,390 ps, which is under 2,500 ps
by roughly 110 ps before wires and without the cross-unit optimization that
flattening would give. In ``make synth`` on the present RTL the stage-two
pick from the slot registers through the queues back to them has
+333.1 ps of slack. The worst register path also starts at the slot
registers but runs through the retry engine (see the results above).

Netlist checks
--------------

The small build (one pseudo-channel, ``NUM_SID=1``, 32 read and 16 write
entries, 32 reorder slots, ``ADDR_W=29``) is also checked as a gate netlist.
``make netlist-check`` maps it with the flow's synthesis and
``syn/small.mk`` (``FLOW_VARIANT=small``, in ``build/small``, which
``make pnr`` also uses for its port budgets) and then
runs two checks on ``results/asap7/ilo_hbmc/small/1_2_yosys.v``. Mapping
takes about 9 minutes, so ``NETLIST=<path>`` checks an existing netlist
instead and skips it. The cells are simulated with the ASAP7 models of the
flow (``*RVT*.v`` and ``empty.v`` in ``platforms/asap7/verilog/stdcell``),
except the flops under Verilator (below), and the register-file macros with
our models in ``syn/models``. Like
``make synth``, the target is run by hand and not in CI.

The first check is a top-level test on the netlist. ``ILO_NETLIST`` in
``ilo_tb_top.sv`` instantiates the netlist's ``ilo_hbmc`` without
parameters, and the rest of the testbench is unchanged. Verilator builds it
with ``--x-initial unique --x-assign unique`` and the run takes
``+verilator+rand+reset+2``, so every flop without a reset starts random.
The test is ``random_recovery`` on seed 1, whose random traffic carries
command-parity and write-parity errors. ``+LINK_RATE=0.01`` adds a caught
link error to one read copy in a hundred. With it the testbench reads
``CNT_ALERT`` and ``CNT_LINK_RETRY`` once the test body ends and prints them
on a ``LINK`` line. The plusarg is off in every run of ``make test``. The
check fails unless the log has the test's ``PASS`` line, at least one
``first replay after`` line of an alert, and a ``LINK`` line with both
counts above zero.

The second check starts the netlist from X in Icarus
(``dv/netlist/ilo_netlist_reset_tb.sv``). Every flop and RAM row starts
unknown. The inputs are held idle and known, and ``rst_ni`` is unknown for
two cycles, low for eight and then released. A small PHY model answers the
initialization and training requests, so the sequencer runs its whole
initialization within the checked window and the command slots carry
mode-register writes, refreshes, an activate and a read. For 2,000 cycles after the release, every cycle
at the falling clock edge, these outputs must be 0 or 1:

=================================== ===========================================
Output                              Checked
=================================== ===========================================
AXI ready and valid                 ``aw``, ``w``, ``ar`` ready, ``b`` and ``r`` valid
``phy_cmd_o``                       ``valid`` of each of the four slots, and
                                    ``cmd`` and ``par`` of a valid slot
``phy_wdata_o``                     ``valid``, and ``par`` while valid
APB                                 ``pready``
PHY control and interrupt           ``phy_init_start_o``, ``phy_train_req_o``,
                                    ``irq_o``
=================================== ===========================================

Icarus cannot read ``ilo_pkg``, so the bench has the port widths of the
small build typed in. A width that disagrees with the netlist gives a port
warning, which fails the check, as does a run that never saw the
initialization request or a command.

Some checks of ``make test`` do not run on the netlist. The RTL assertions
and the line, branch and cover-point figures belong to the RTL and are not
in the netlist. The testbench reads nothing inside ``u_dut`` (its monitors
watch the ports and the stack models), so nothing had to be switched off
for ``ILO_NETLIST``. The simulations have zero delay and no SDF, so the
timing checks of the cell models are not run, and the netlist is the one
before placement, without the buffers and clock tree of a layout. Verilator
has two states, so unknown values are only checked in the Icarus run. Only
the one test and seed runs on the netlist.

The register-file macros (``fakeregfile_32x46``, ``fakeregfile_64x64`` and
``fakeregfile_128x64``) have one read and one write port, each with its own
clock and enable, and ``ilo_ram_tiled`` puts ``clk_i`` on both. The liberty
view times ``rdata_out`` from the rising edge of ``rclk``, so a read has one
cycle of latency like the behavioral ``ilo_ram_1r1w``. It gives no result
for a read of the row being written at the same edge, so our models return
X for it and print a warning. They keep ``rdata_out`` while ``ren_in`` is low,
as the behavioral RAM does. The platform's own model drives X there instead.
The small-build runs of ``make test-ram-macro`` also passed once with a copy
of the models that gives random data while ``ren_in`` is low, so no RAM user
was seen to depend on the hold.

``make test-ram-macro`` runs the RTL testbench with ``ILO_RAM_MACRO``, so
every RAM is built by ``ilo_ram_tiled`` from our models. It runs
``random_recovery`` (with ``+LINK_RATE=0.01``), ``random``,
``alert_write``, ``merge_link_fail``, ``link_retry`` and ``partial``, all on
seed 1 with ``+verilator+rand+reset+2``, on both builds. A run fails as in
``make test`` and also on the model's same-row warning. The builds are
separate from those of ``make test`` and without coverage.

Results of make netlist-check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The netlist checked here was mapped from the present RTL by the flow's
synthesis with ``syn/small.mk``, in the same run that gave the layout
budgets (``make pnr-budget-check``), and ``make netlist-check`` ran both
checks on it, which passed. The netlist has 10,501 flops with an
asynchronous reset (``DFFASRHQNx1``), 16,207 without one (``DFFHQx4``) and
49 register-file macros, against 10,468, 16,207 and 49 in the netlist
checked before. The 33 new flops are the scheduler's refresh-wait state.

================================== ========= =====================================================
Step                               Result    Figures
================================== ========= =====================================================
``make netlist-sim`` (Verilator)   pass      ``random_recovery`` seed 1, 17,388 cycles as on the
                                             RTL, 15 alerts, 15 replay lines, 32 link retries,
                                             16 s of simulation after a 12:50 build at 4.3 GiB
                                             peak, beside layout runs
``make netlist-reset`` (Icarus)    pass      2,000 cycles checked, 6 cycles of initialization
                                             request, 34 commands, 0 unknown outputs, 261 s with
                                             the build, beside layout runs
================================== ========= =====================================================

The testbench prints a replay line only for a recovery in which a dropped
read or write was executed again, so there can be fewer lines than alerts.

Verilator runs the two flop types from ``syn/models/asap7_dff.v``, not from
the PDK's UDP tables, and the Icarus check keeps the PDK models. Verilator
turns the UDP table into a blocking update at the clock edge and folds an
inverter or buffer on D into the upstream flop's state. A flop whose D is a
buffered copy of another flop can then take that flop's new value in the
same edge. With the PDK models the netlist run hung at about cycle 4,250:
``merge_done_o.entry`` of ``ilo_wr_data``, a flop fed through an inverter
from the QN of ``read_q.entry``, moved a cycle early, so the merge named the
wrong write entry, the partial write that waited for it was never issued,
and its B never came. We found it by swapping one unit at a time from the
netlist into the RTL testbench with tracers on every unit port. Fed the same
inputs, the ``ilo_wr_data`` netlist matched the RTL over the whole run in
Icarus with the PDK models and differed from cycle 1,778 in Verilator. The
synthesis itself was right. Our models update with nonblocking
assignments, with set winning over reset as in the PDK table. A netlist with
any other flop type has no model in the Verilator build, so it fails to
build rather than run on the PDK tables.

The Verilator build of ``make netlist-sim`` gives about 140 MB of C++ in
171 files for this netlist,
compiled one file at a time at ``-O0`` with two jobs. The first netlist
build, which still used the PDK's flop tables, gave about 800 MB.

The run that the first check uses also passes on the present RTL of the
small build, with the same figures as on the netlist
(``make tb-run TB_B=small TB_T=random_recovery TB_S=1
TB_ARGS="+LINK_RATE=0.01 +verilator+rand+reset+2"``):

==== ======== ============= ==================== ===============
Seed Cycles   ``CNT_ALERT`` ``CNT_LINK_RETRY``   Result
==== ======== ============= ==================== ===============
1    17,388   15            32                   pass
==== ======== ============= ==================== ===============

The run injected 32 link errors. Seeds 2 and 3, which passed on older
RTL, were not run again.

Replay and sequencer grants
---------------------------

After the run in the Before columns of Results of make synth, we took the
issue-stage grant out of two groups of registers that it reached last in
the cycle.

- The retry window updates the row of a replay in the cycle after the grant,
  from the registered replay flags of the engine, and reads that row through
  a bypass in that cycle (the retry document, Command window). The grant now
  ends at the pick registers and replay flags of ``u_retry`` (the route at
  +392.3 ps in that run) and no longer at the owed marks of
  ``u_retry.u_window`` (+129.7 ps).
- The sequencer withdraws a command in the last cycle of its 16,384-cycle
  grant wait instead of offering it, so the time-out and the status outputs
  to ``u_regs`` are made from registers alone. The grant now reaches only
  the step, index and wait registers of ``u_phy_seq``. A command that would
  have been granted in exactly that last cycle is now abandoned instead,
  and nothing else on the PHY moves.

``make synth-unit UNIT=ilo_channel UNIT_BUILD=small`` before and after:

=========================== ============ ============
Figure                      Before       After
=========================== ============ ============
worst setup slack           -391.7 ps    -300.5 ps
TNS                         -77,876.0 ps -4,891.5 ps
failing endpoints           329          81
worst register to register  +245.9 ps    +407.4 ps
=========================== ============ ============

The worst register path of both runs goes from ``u_dead_pin`` to the write
pick hold of ``u_sched``, which neither change touches. The flattened
mapping moves such paths by 150 ps or more from one run to the next (a
run with the same two changes and an equivalent issue stage gave
+605.6 ps), so these figures do not isolate the changes. The pieces below
were timed by hand with OpenSTA, on netlists of ``syn/unit_synth.tcl`` for
``ilo_retry`` (``-GNUM_SID=4``) and ``ilo_phy_seq`` (``-GNUM_PC=2``), with
every input at the clock edge. No make target does this. The status
outputs are ``mrw_done_o``, ``train_done_o``, ``seq_timeout_o`` and
``align_fail_o``.

================================================== ================= =========
Path (delay including setup)                       Before            After
================================================== ================= =========
``ilo_retry``, ``rty_gnt_i`` to any register       457.2 ps          377.0 ps
``ilo_phy_seq``, ``seq_gnt_i`` to any register     343.3 ps          249.5 ps
``ilo_phy_seq``, ``seq_gnt_i`` to status outputs   236.3 to 269.2 ps no path
================================================== ================= =========

We also tried granting the urgent refresh and the sequencer in the issue
stage for both outcomes of the retry request, with the retry grant picking
one at the end. Yosys ``equiv_induct`` proved it equivalent to the plain
order, but in the unit flow it gained 31 ps from ``rty_cmd_i`` to
``seq_gnt_o`` and lost 35 to 87 ps on other routes, among them the column
pick into the slot registers, so it was not kept.

``make synth`` on these changes took 54 minutes and still met 2,500 ps
before placement (worst setup slack +92.0 ps on the APB port path, no
failing endpoint). The worst register-to-register slack went from +129.7 ps
to +271.0 ps. The Present column is ``make synth`` on the present RTL
(Results of make synth), whose end register in ``u_retry`` is
``chk_valid_q``:

=============================== ========= ========= ========= ==========================
Worst path ending in            Before    After     Present   End register
=============================== ========= ========= ========= ==========================
``u_retry.u_window``            +129.7 ps +875.2 ps +810.9 ps ``count_q``, from ``u_regs``
``u_regs``                      +207.9 ps +691.8 ps +691.8 ps ``mr_table_o``, from APB
``u_phy_seq``                   +273.3 ps +271.0 ps +353.3 ps ``step_q``
``u_cmd_issue``                 +303.9 ps +307.1 ps +333.1 ps ``slots_q``
``u_refresh``                   +335.6 ps +338.8 ps +404.3 ps ``ref_gnt_q``
``u_retry``                     +392.3 ps +330.6 ps +283.7 ps ``chk_bank_q``
=============================== ========= ========= ========= ==========================

In the run after the grant changes the sequencer grant still reached
``step_q``, ``mr_index_q``, ``wait_q`` and ``refs_left_q`` late (from
+271.0 to +298.4 ps). In ``u_retry`` the grant ended worst at the
look-ahead registers (``chk_*_q``, ``far_valid_q`` and ``scanned_q``, from
+330.6 to +341.8 ps) through ``far_gnt``, and at the pick registers at
+431.6 ps.

In ``make synth`` on the present RTL the same four sequencer registers are
at +353.3 to +369.8 ps, so they now meet the +350 ps that we aim at before
placement. The retry engine got worse. Its look-ahead registers
(``chk_*_q``, ``far_*`` and ``scanned_q``) are at +283.7 to +310.8 ps and
its pick registers (``cur_*_q`` and ``next_valid_q``) from +387.2 ps, so
the look-ahead is now 66.3 ps short of +350 ps.

The layout of the small build (the layout document, Wire loss) has since
measured what wires and the clock tree take from such paths. After global
routing the retry engine's worst flop-to-flop endpoints lost a median of
769.7 ps and the scheduler's 354.2 ps (``make pnr-grt-ilo_retry`` and
``make pnr-grt-ilo_sched``), while the units that were routed lost
16.7 to 243.6 ps (``make pnr-<unit>``). In ``make synth`` on the present
RTL the worst register paths through the retry engine (from +283.7 to
+407.5 ps) and the stage-two pick through the scheduler (+333.1 ps) are
still below the median loss of the unit they pass, so the margin before
placement is not enough, and a second round of pipelining was not made.
