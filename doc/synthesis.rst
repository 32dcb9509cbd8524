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

============== ==============================================================
File           Contents
============== ==============================================================
``ilo_sta.txt`` summary (period, worst setup slack, TNS, failing endpoints,
               worst hold slack), timing check problems, the 20 worst paths,
               failing endpoints per unit, cells, flops and area per unit,
               and every macro instance
``ilo_paths.txt`` full timing reports of the 20 worst paths
============== ==============================================================

A unit is an instance path cut after its third ``u_`` level, for example
``g_pc[0].u_channel.u_sched.u_rdq``. Cells of a unit include its own
submodules, and ``top`` is the glue of ``ilo_hbmc``. The worst paths are
the worst endpoints with one path per pair of start and end registers, so
the 32 bits of one register or the tiles of one RAM appear once. Each path
lists the units it passes through.

The run times and peak memory come from the flow's own logs.

Results
-------

No run of ``make synth`` on the present RTL has finished yet. The README
gives the figures of the first run, which used abc and an earlier RTL.
