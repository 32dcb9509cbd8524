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
takes about 72 minutes on the 8-core machine (see the results). It is run by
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

These figures are from ``make synth`` on the present RTL. The timing step
stopped on a script error in the first run and was repeated alone on the
same database with the present ``syn/sta.tcl`` (the flow's ``run`` target
and ``check_synth.py``, exactly the last two commands of ``make synth``).
``check_synth.py`` passed.

=========================== ========== ===========
Step                        Run time   Peak memory
=========================== ========== ===========
channel read                0:51       0.53 GiB
channel synthesis           61:09      1.80 GiB
top read                    0:04       0.27 GiB
top synthesis               0:22       0.18 GiB
join (read and netlists)    0:01       0.03 GiB
netlist to database         1:26       2.93 GiB
timing (``sta.tcl``)        6:16       5.05 GiB
=========================== ========== ===========

The whole target takes about 72 minutes on the 8-core machine shared with
other builds, and the channel synthesis alone ran at about two thirds of
one core. The mapping of ``u_sched.u_rdq`` is the longest part of it.

The build has 1,188,040 cells and 158,133.5 um2 of cell and macro area by
the Yosys reports. Each channel has 587,634 cells and 78,244.2 um2, and the
top outside the
channels has 12,772 cells. Both channels come from one netlist, so their
units are identical and the table gives channel 0. Its areas are cell
outlines in the database, which add up to 0.8 % more than the Yosys
figures. The macros of the reorder buffer count in ``u_axi_rd.u_rob``.

=================================== ======= ====== =========
Unit (under ``g_pc[0].u_channel``)  Cells   Flops  Area um2
=================================== ======= ====== =========
``u_sched.u_rdq``                   196,641 10,791 22,772.3
``u_sched.u_wrq``                   86,452  3,333  9,707.5
``u_retry``                         80,210  8,093  9,606.3
``u_bank_state``                    42,967  3,072  4,892.9
``u_sched.u_hazard``                42,398  5,229  5,565.8
``u_axi_rd.u_rob``                  40,782  6,469  7,849.4
``u_rd_return.u_dec``               24,958  5,330  4,452.2
``u_timing``                        11,537  650    1,306.5
``u_rd_return``                     10,477  1,717  1,411.3
``u_wr_data``                       7,659   1,368  1,149.5
``u_axi_wr``                        7,166   1,261  1,007.1
``u_sched``                         6,844   246    695.4
``u_wr_data.u_enc``                 6,507   0      981.1
``u_refresh``                       6,325   564    743.3
``u_cmd_issue``                     5,293   204    559.3
``u_refresh.u_pre_arb``             2,035   64     204.0
``u_refresh.u_ref_arb``             2,035   64     204.0
``u_axi_wr.u_aw_queue``             1,137   251    174.6
pickers of ``u_sched`` (6)          3,506   0      336.0
other units                         2,661   202    299.9
RAM wrappers with macros            44      37     4,967.1
=================================== ======= ====== =========

The top outside the channels holds ``u_regs`` (3,049 cells, 462 flops),
its two error logs (3,182 and 3,188 cells, 426 flops each), ``u_phy_seq``
(1,940 cells, 149 flops) and the two scrubbers (694 and 710 cells, 76
flops each). The build has 99,507 flops.

Every RAM came out as macros, 90 in all. Per channel these are 9
``fakeregfile_64x64`` for the write buffer, 8 ``fakeregfile_128x64`` for
the reorder buffer, and ``fakeregfile_32x46`` tiles for the merge staging
RAM (12), the read hold buffer (13) and the retry history (3).

=============================== ==============
Timing at the slow corner       Value
=============================== ==============
worst setup slack               -850.3 ps
TNS                             -294,885.8 ps
failing endpoints               652
worst register-to-register      -154.2 ps
worst hold slack (ideal clock)  +45.6 ps
=============================== ==============

The 2,500 ps target is not met. Every failing endpoint is one of these:

=================================== ========= ========== =============
Endpoint unit (each channel)        Endpoints Worst (ps) TNS (ps)
=================================== ========= ========== =============
``u_cmd_issue``                     103       -850.3     -61,929.6
``u_sched.u_rdq``                   99        -399.3     -35,875.7
``u_sched.u_wrq``                   98        -443.0     -36,365.4
``u_sched``                         7         -499.0     -3,204.9
``u_refresh``                       2         -828.8     -1,563.1
ports (both channels and the top)   34        -539.1     -17,028.6
=================================== ========= ========== =============

All failing paths of the channels are the stage-two pick. The worst starts
at ``phy_alert_i`` (1,000 ps input budget), goes through the alert gating of
``u_retry`` and ``u_refresh`` into the pick blocks of ``u_cmd_issue``, then
through ``u_sched`` and the column pick of ``u_sched.u_rdq`` back to the
slot registers of ``u_cmd_issue`` (67 levels). The same route from a
register, the command window valid flag ``u_retry.cur_valid_q``, fails by
154.2 ps at the slot registers and by 132.6 ps and 38.3 ps at the refresh
grants of ``u_refresh``. These are the only failing register-to-register
paths. The failing port path is ``apb_i`` to ``apb_o`` through the read
mux of the error logs (27 levels, -539.1 ps against its 500 ps).

Worst path ending in each unit of channel 0 that has registers, and the
units it passes:

=============================== ========= ==================================================
Unit                            Slack ps  Route
=============================== ========= ==================================================
``u_cmd_issue``                 -850.3    port, retry, refresh, issue, sched, rdq, issue
``u_refresh``                   -828.8    port, retry, refresh, issue, sched, rdq, refresh
``u_sched``                     -499.0    port, retry, refresh, issue, sched, rdq, sched
``u_sched.u_wrq``               -443.0    port, retry, refresh, issue, sched, wrq
``u_sched.u_rdq``               -399.3    port, retry, refresh, issue, sched, wrq, rdq
``u_retry``                     +200.3    issue, bank state, timing, retry, issue, retry
``u_wr_data``                   +432.1    dead pin, read return, write data
``u_sched.u_hazard``            +733.3    dead pin, read return, sched, hazard
``u_axi_rd.u_rob``              +795.8    within the ROB
``u_rd_return.u_dec``           +835.0    read return, decoder
``u_wr_data.u_merge_ram``       +848.5    dead pin, read return, merge RAM enable
``u_rd_return``                 +950.8    within the unit
``u_axi_wr``                    +999.6    port, write front end
``u_axi_rd``                    +1,049.2  port, read front end
``u_wr_data.u_wbuf``            +1,340.1  retry, read front end, enqueue, write buffer enable
``u_refresh.u_pre_arb``         +1,397.9  refresh, arbiter
``u_sched.u_mode``              +1,526.2  wrq, mode
``u_bank_state``                +1,548.0  issue, bank state
``u_enq``                       +1,672.0  retry, read front end, enqueue
``u_dead_pin``                  +1,769.9  within the unit
``u_timing``                    +1,791.2  issue, timing
=============================== ========= ==================================================

In the top, the worst paths end in ``u_regs`` (+94.6 ps) and ``u_phy_seq``
(+136.7 ps). Both start at the slot registers of a channel's
``u_cmd_issue`` and run through ``u_bank_state``, ``u_timing``,
``u_retry`` and ``u_cmd_issue`` into the sequencer grant.

The ROB beat grant that failed in the unit run has +795.8 ps here, because
the flow's mapping and resizing do not build the long buffer chain of the
unit flow. Before placement the delays have no wires, so the layout flow
will take some of this margin away.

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
flattening would give. The run of the whole channel in ``make synth``
shows the route from the slot registers at +200.3 ps or better, but the
route that starts at the command window of ``u_retry`` fails (see the
results above).
