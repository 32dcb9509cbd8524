Synthesis and timing of the large build
=======================================

The large build (the default parameters of ``ilo_hbmc``) is synthesized with
the stock OpenROAD flow for ASAP7 and timed before placement at the slow
corner. We do not place or route it. The small build goes through layout in
``make pnr`` and is described with that flow.

Running it
----------

``make synth`` runs three steps in ``build/synth``:

1. The flow's synthesis step (``make -f $FLOW_HOME/Makefile synth`` with
   ``syn/config.mk``), which reads ``rtl/ilo_hbmc.f`` through the slang
   front end, keeps the module hierarchy, maps to the RVT cells of the WC
   corner and writes ``1_synth.odb``.
2. ``syn/sta.tcl`` in OpenROAD, which times that netlist with the WC
   liberty files and ``syn/constraint.sdc``.
3. ``syn/check_synth.py``, which reads the reports and prints the figures.

The target fails when a report, a report section or a run-time line is
missing, when a report line cannot be parsed, when the timing checks find an
unclocked or unconstrained point, when the cell count of the netlist and of
the Yosys report differ, or when a RAM below did not come out as macros. It
does not fail on negative slack, which is a figure to report. The script
prints whether the 2,500 ps target is met.

Synthesis takes well over an hour (see the results), so ``make synth`` is
run by hand and not in CI. Keep other large jobs off the machine while it
runs. ``SYNTH_ARGS=`` on the command line drops the ``-noabc`` default, and
``SYNTH_DIR`` picks another work folder.

Unit runs
---------

A whole run is too slow to iterate on paths, so ``make synth-unit`` maps one
unit alone (``UNIT``, default ``ilo_channel``, and ``UNIT_BUILD``, ``small``
or ``large``). ``syn/unit_synth.tcl`` reads the sources with slang, keeps
the RAMs as macros, runs Yosys ``synth`` and maps to the RVT cells of the
slow corner with ``dfflibmap`` and ``abc -D 2500``. ``syn/unit_sta.tcl``
times the netlist with OpenSTA under the block's clock and IO budgets,
except that the timing and scheduler configuration inputs arrive 50 ps after
the edge, because they come straight from registers of the register block.
It writes ``summary.txt``, ``reg2reg.txt`` and ``worst.txt`` to
``build/synth_unit/<unit>.<build>``. The unit run flattens the unit, so its
figures are somewhat better than those of the hierarchical flow.

Setup
-----

``ILO_RAM_MACRO`` is defined, so every ``ilo_ram_1r1w`` is built by
``ilo_ram_tiled`` from the platform's register-file macros, which have one
read port and one write port. ``ilo_ram_tiled.sv`` is added to the file
list for this flow only. The slang front end blackboxes every cell of
``ADDITIONAL_LIBS``, so the macros stay as instances. The GF(2^8) loops need
``--unroll-limit=1000000``. The platform's adder map is switched off.

``SYNTH_HIERARCHICAL`` is set with a minimum keep size of zero, so every
module instance is kept and mapped on its own. Cells keep the path of the
instance they were mapped in, which is what the per-unit tables below are
built from. It costs the optimization across module boundaries, which a
layout of this size would lose too.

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
input delay, max / min          1,000 ps (40 %) / 100 ps
output delay, max / min         1,000 ps (40 %) / -50 ps
input drive                     ``BUFx2_ASAP7_75t_R``
output load                     4 fF
``rst_ni``                      false path
=============================== ============================================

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

``build/synth/reports/asap7/ilo_hbmc/base`` holds the flow's
``synth_stat.txt`` and two files of ours:

================= ===========================================================
File              Contents
================= ===========================================================
``ilo_sta.txt``   summary (period, worst setup slack, TNS, failing endpoints,
                  worst hold slack), timing check problems, the 20 worst
                  paths, failing endpoints per unit, cells, flops and area
                  per unit, and every macro instance
``ilo_paths.txt`` full timing reports of the 20 worst paths
================= ===========================================================

A unit is an instance path cut after its third ``u_`` level, for example
``g_pc[0].u_channel.u_sched.u_rdq``. Cells of a unit include its own
submodules, and ``top`` is the glue of ``ilo_hbmc``. The worst paths are
the worst endpoints with one path per pair of start and end registers, so
the 32 bits of one register or the tiles of one RAM appear once. Each path
lists the units it passes through.

The run times and peak memory come from the flow's own logs.

Results
-------

The whole large build has not been synthesized to the end on the present
RTL. ``make synth`` now calls the flow with ``KLAYOUT_CMD`` empty, because
synthesis and timing never run KLayout and the flow's ``klayout -v`` query
at every make level had hung on the loaded machine. With that the run got
through the canonical read (under two minutes) and the coarse synthesis,
and it peaked at 3.3 GB. It was stopped after 54 minutes in the mapping
step, which maps every kept module instance of both channels on its own and
had spent about 15 minutes on the first of the two hazard-chain instances
alone. On a machine shared with other jobs the whole run does not fit in a
working session, so the figures below come from unit runs.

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
flattening would give. Only a run of the whole channel can confirm it.
