Layout of the small build
=========================

The small build (one pseudo-channel, 16 banks, 32 read and 16 write
entries) is taken through the stock OpenROAD flow for ASAP7 at 400 MHz by
``make pnr``. The flow's synthesis maps it to 220,952 cells, which is well
past what the flow can place and route on our 24 GB machine in one piece,
so we lay it out unit by unit. Each unit is synthesized alone by the flow
from the same RTL, with the parameters it has in the small build, and goes
from floorplan to the final report with routing and extraction. Everything
comes from one configuration (``syn/pnr_config.mk``) and one SDC
(``syn/pnr.sdc``).

Units
-----

A unit is one of the modules that ``ilo_channel`` and ``ilo_hbmc``
instantiate, with everything below it. The cell counts below are those of
the whole small build, mapped by ``syn/small.mk`` with every unit kept as a
module. Two units are past 40,000 cells. The scheduler is laid out at
reduced sizes, with 16 read and 8 write entries instead of 32 and 16,
because its queues grow with the entry count and the reduced scheduler
still holds every path kind of the full one (stage-two pick, age matrices,
hazard chains). The retry engine is laid out whole, because its command
window has a fixed depth of 48 rows that the longest alert horizon needs
(``WIN_DEPTH`` has no smaller legal value).

=================== ========= ============================================
Unit                Cells     Laid out with
=================== ========= ============================================
``ilo_sched``       62,289    ``NUM_SID=1``, 16 read and 8 write entries
``ilo_retry``       54,267    ``NUM_SID=1``, full size
``ilo_rd_return``   35,189    full size (RS decoder 24,663 cells)
``ilo_axi_rd``      17,058    ``ADDR_W=29``, 32 reorder slots
``ilo_wr_data``     14,276    full size (RS encoder 6,609 cells)
``ilo_bank_state``  10,450    ``NUM_SID=1``
``ilo_axi_wr``      9,008     ``ADDR_W=29``
``ilo_regs``        6,289     one pseudo-channel, with its error log
``ilo_timing``      3,448     ``NUM_SID=1``
``ilo_cmd_issue``   3,205     ``NUM_SID=1``
``ilo_refresh``     2,451     ``NUM_SID=1``
``ilo_phy_seq``     1,261     one pseudo-channel
``ilo_enq``         786       ``NUM_SID=1``
``ilo_scrub``       669       ``ADDR_W=29``
``ilo_dead_pin``    256       full size
=================== ========= ============================================

The glue of ``ilo_channel`` and ``ilo_hbmc`` outside these units (44 and 4
cells) and the reset synchronizer (6 cells) are not laid out on their own.
Paths that cross units are timed only in pieces, one per unit, against the
port budgets below, so the layout says nothing directly about the wires
between units.

Constraints
-----------

The clock, the setup uncertainty and the block's IO budgets are those of
``make synth`` (the synthesis document, Constraints). A unit's ports mostly
face other units, though, and a 40 % budget at both ends of a path that
crosses a unit leaves it 500 ps, while in the block the same path has the
rest of a cycle. With the block budgets on all their ports, the two units we
tried first failed on such paths: ``ilo_dead_pin`` by 49.0 ps before
placement on a 15-level path from ``obs_i`` to ``mark_next_o``, and
``ilo_retry`` by 202 ps at its floorplan on ``rty_cmd_o``.

So ``make pnr`` first synthesizes the whole small build with
``syn/small.mk`` and times it before placement with ``syn/pnr_budget.tcl``
in OpenSTA. For every port of every unit it takes the arrival time at the
port (inputs) or the time by which the port must be driven (outputs) from
the paths of the whole build, the max delays at the slow corner and the min
delays at the fast corner, and writes them per port bit as that unit's
budget files. ``pnr.sdc`` sets the block budgets
on every port first and then sources the unit's budget files over them.
A port bit that no timed path of the whole build passes is tied off or
drives nothing there (a bank bit that one stack ID never uses, for
example), so paths through it exist only in the unit alone, and the budget
file declares them false paths. With the block budgets on such bits,
``ilo_cmd_issue`` failed by 80.2 ps after routing on a path from
``ref_cmd_i[41]``, which is constant in the small build. The unit ports that are ports of the block get the block budgets
plus the delay of the glue in front of them, because that is what the whole
build's timing gives them. The reduced scheduler has other port widths, and
the fields of a packed port sit at other bits, so its budgets go by port
name, each the tightest over the bits of that port in the full scheduler.
With budgets by bit, bits that had moved kept the block budgets, and a path
from ``block_i`` to ``col_pick_o`` was 376.7 ps short before placement.

Every port delay counts from the clock at one of the unit's own flops
(``-reference_pin``), not from the clock edge at ``clk_i``. In the block a
unit's neighbours sit on the same clock tree, so a port that the whole build
gives 100 ps after the edge arrives 100 ps after the clock reaches the flops
on either side. Counted from the edge, every input looks early by the
insertion delay of the tree. In the first run of ``ilo_rd_return``, with
the delays counted from the edge, the hold repair after the tree met 2,811
endpoints short by up to 267 ps, most of them at the write data of the
hold RAM's macros, and gave up after 7,510 buffers (``RSZ-0060``). Before
the tree is built the clock is ideal, and the reference adds nothing.

``rst_ni`` of a unit comes straight from the flop of the top's reset
synchronizer. It gets a max input delay of 250 ps and is timed for recovery
and removal to every flop, after the flow has buffered it. Before placement
it is left out, as in ``make synth``, because it is still one unbuffered
net.

A unit therefore passes its layout when its share of every block path still
fits after wires and the clock tree, which is the question the block needs
answered. It does not show that the routes between units fit.

Flow settings
-------------

======================== =================================================
Setting                  Value
======================== =================================================
synthesis                as ``make synth``: slang front end, ``-noabc``,
                         ABC area script, unit flattened
RAMs                     ``ILO_RAM_MACRO``, so every ``ilo_ram_1r1w`` is
                         built from ``fakeregfile`` macros, placed by the
                         flow's macro placer with a 2 um halo
utilization              40 % (20 % for ``ilo_enq``, whose 1,321 port
                         bits need a longer edge than its cells give, and
                         25 % for ``ilo_wr_data``, whose 21 macros left
                         no legal site for clock buffers at 40 %)
pin spacing              one track
clock pin                ``clk_i`` alone in the middle of the left edge,
                         no other pin within 1 um (``syn/pnr_pins.tcl``)
corners                  WC and BC, both timed after routing
timing repair            every violating endpoint (``TNS_END_PERCENT`` 100)
======================== =================================================

The clock pin is placed before the others because the router widens the
clock net at its pin. With ``clk_i`` between two data pins one track apart,
the first two runs of ``ilo_timing`` ended with the same two metal-spacing
violations on M5, one against each neighbour. With the pin on its own, the
third run routed clean.

Checks
------

After the flow, ``syn/pnr_sta.tcl`` times each unit twice with both
corners: the synthesized netlist with an ideal clock and no wires, and the
final database with its extracted parasitics and propagated clock. It
writes the worst setup slack, TNS and worst hold slack per corner, the worst
flop-to-flop slack and the result of ``check_setup`` (unconstrained
endpoints, loops, generated clocks). It also measures the wire loss on the
same paths: the 50 worst flop-to-flop endpoints before placement are
written out, and their slack is read again after routing.

``syn/check_pnr.py`` reads those files and the router's DRC report of every
unit and fails on a missing file, a line it cannot parse, a missing corner,
an unrouted net, a router DRC violation, a ``check_setup`` finding, or
negative setup or hold slack at either corner.

Running it
----------

``make pnr`` runs every unit in turn, largest first, and then the check.
``make pnr-<unit>`` runs one unit, and ``make -j`` runs several side by
side. ``make pnr-grt-<unit>`` times a unit that has reached global routing,
with parasitics estimated from the routing guides, and reports without
checking. ``PNR_CORES`` sets the threads of each flow run. The work folder is
``build/pnr`` (``PNR_DIR``), with the whole small build in ``build/small``
(``SMALL_DIR``) and the budget files in ``build/pnr/budgets``. The target is
run by hand and not in CI.

Results
-------

The units were run one at a time with ``make pnr-<unit>``, up to five side
by side with two to six threads each, on the shared 8-core machine with
24 GB. ``make pnr`` as a whole has not been run, so it has not passed.

Seven units finished and pass every check of ``check_pnr.py``. Slack is in
ps, the flop-to-flop columns give the worst flop-to-flop slack at the slow
corner before placement and after routing, and the loss is that of the 50
worst flop-to-flop endpoints before placement, read again on the same
endpoints after routing (median and worst). Instances include the fill
and tap cells.

================= ========= ======== ======== ======= ======= ======== ======== ====== ====== ===
Unit              Instances Setup WC Setup BC Hold WC Hold BC F-to-F   F-to-F   Loss   Loss   DRC
                                                              before   after    median worst
================= ========= ======== ======== ======= ======= ======== ======== ====== ====== ===
``ilo_dead_pin``  803       +516.9   +818.2   +59.0   +48.0   +1,804.8 +1,770.4 31.0   52.7   0
``ilo_enq``       1,790     +300.7   +354.2   +27.6   +21.0   +2,122.6 +2,103.7 18.9   18.9   0
``ilo_scrub``     1,950     +801.7   +932.9   +85.0   +38.4   +1,742.7 +1,668.3 72.8   132.9  0
``ilo_phy_seq``   3,785     +275.3   +427.9   +74.5   +24.7   +1,858.3 +1,699.0 89.2   165.9  0
``ilo_refresh``   6,018     +344.9   +442.6   +64.7   +9.4    +1,655.5 +1,476.2 146.0  222.4  0
``ilo_cmd_issue`` 9,212     +90.3    +279.1   +76.4   +8.9    none     none     none   none   0
``ilo_regs``      18,067    +14.0    +214.0   +55.5   +13.8   +1,743.9 +1,448.4 214.5  274.4  0
================= ========= ======== ======== ======= ======= ======== ======== ====== ====== ===

``ilo_timing`` was also routed and meets timing (setup +48.5 ps at WC,
hold +46.9 ps at BC, loss 65.5 and 80.5 ps), but the router left two
``Metal Spacing`` violations, so it fails the check.

Every net of these units is routed and the router left no DRC violation.
The first five ran before untimed port bits became false paths, with the
block budgets on those bits, which is the stricter constraint.
The worst setup path of ``ilo_regs`` runs from ``apb_i`` to ``apb_o``
through the register block (+14.0 ps), the APB port path that is also the
worst path of ``make synth``. ``ilo_cmd_issue`` has no path from one of its
flops to another (its slot
registers feed only its ports), so it has no wire-loss figure. Its worst
setup path runs from ``rty_cmd_i`` to ``rty_gnt_o`` (+90.3 ps). Its four
unconstrained endpoints are ``block_o`` bits of bank groups that the
small build's one stack ID does not load, which the check allows because
the budgets name them.

The other units did not finish. The retry engine, the scheduler, the read
return path, the AXI read path and the bank state machines reached global
routing, and their detailed routing was stopped, either by the
out-of-memory killer (``ilo_rd_return`` at 10.5 GB) or by hand to keep
memory for the other runs, after 20 to 45 minutes in its first
iteration. ``make pnr-grt-<unit>`` times such a unit after global routing,
with parasitics estimated from the routing guides. That is not a pass, but
it gives the wire loss on the same endpoints.

================== ========= ======== ======== ======= ======= ======== ======== ====== ======
Unit               Instances Setup WC Setup BC Hold WC Hold BC F-to-F   F-to-F   Loss   Loss
                                                               before   after    median worst
================== ========= ======== ======== ======= ======= ======== ======== ====== ======
``ilo_retry``      55,865    -39.3    +266.2   +69.4   +12.6   +1,177.5 +166.8   875.3  1,020.0
``ilo_sched``      31,862    -10.3    +563.9   +65.1   +34.5   +1,490.7 +875.6   374.2  622.7
``ilo_rd_return``  37,545    +587.5   +679.9   +45.6   +13.9   +965.7   +731.8   -278.1 392.0
``ilo_axi_rd``     20,906    +506.8   +747.8   +60.3   +21.2   +1,342.9 +677.4   424.2  762.6
``ilo_bank_state`` 12,520    +90.0    +369.7   +87.9   +44.6   +1,765.0 +1,671.3 81.4   106.0
``ilo_refresh``    2,738     +335.6   +436.3   +67.5   +13.7   +1,655.5 +1,429.6 184.0  269.0
================== ========= ======== ======== ======= ======= ======== ======== ====== ======

``ilo_refresh`` is in both tables to show how the estimate after global
routing compares with the extracted result: it overstates the loss by 38
to 47 ps there. The two negative setup figures are paths to the units'
output ports (``rty_cmd_o`` of the retry engine, TNS -593.5 ps, and a
column pick of the scheduler), whose repair the flow leaves to the
detailed-routing steps that did not run. A negative loss means that the
flow's repair made those endpoints faster than they were before placement.

``ilo_wr_data`` failed its clock-tree step at 40 % utilization (``DPL-0036``,
no legal site for the clock buffers between its 21 macros), and a second
run at 25 % was stopped in placement for memory. ``ilo_axi_wr`` was not
run.

Wire loss
---------

The large build is not placed, so we take the loss that layout costs a path
from the units of the small build. The figures above are for each unit's own
worst flop-to-flop paths, which are not the cross-unit paths that limit the
large build. For the path kinds that do (the retry engine's replay request
and look-ahead, the scheduler's stage two and the issue stage), the retry
engine lost a median of 875 ps and the scheduler 374 ps after global
routing, against 19 to 215 ps in the units that were routed. The
issue stage has no flop-to-flop path of its own to measure.

We have not found out why the two large units lose so much more. At the
flop that the port delays count from, the clock arrives after 334 ps in the
retry engine and 217 ps in the scheduler, against 29 ps in
``ilo_dead_pin``, so skew between launching and capturing flops over such
deep trees is one candidate, and the long broadcast nets of the 48-row
window and of the entry arrays are another. Neither was measured. Either way, the worst flop-to-flop paths of the large
build before placement (+271.0 ps on the sequencer grant, +307.1 ps on the
stage-two pick and +330.6 ps into the retry engine's look-ahead, from
``make synth``) are below both losses, so the large build cannot be shown to
keep 400 MHz after layout.

