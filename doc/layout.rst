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

So the port budgets of a unit come from the whole small build, which
``syn/small.mk`` synthesizes and ``syn/pnr_budget.tcl`` times before
placement in OpenSTA. For every port of every unit it takes the worst path
of the whole build through the port and places the port's delay where that
path crosses it, with the path's slack split between the two units
(Budgets, below), the max delays at the slow corner and the min delays at
the fast corner, and writes them per port bit. With a guard band added,
these are committed as the unit's budget files.
``pnr.sdc`` sets the block budgets on every port first and then sources the
unit's committed budget files over them.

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
fits after wires and the clock tree. Because the two shares of a path
between units add up to no more than the cycle (Budgets), passing records of
both units show that the path meets setup and hold at 400 MHz in the block,
which is the question the block needs answered. They do not show that the
routes between units fit.

Budgets
-------

The budgets are a contract between a unit and its neighbours, and we commit
them in ``syn/budgets`` (``<unit>.WC.sdc`` with the max delays and
``<unit>.BC.sdc`` with the min delays). A unit is laid out against its
committed files, so its layout depends on its own RTL and budgets, and not
on the exact timing of every other unit. ``make pnr-budgets`` derives the
budgets of the present RTL into ``build/pnr/budgets``, moves each max
delay by 25 ps toward the tight side and rounds every delay outward to a
5 ps grid. The setup guard therefore lies between 25 and 29.9 ps, and the
hold budgets have only the grid.

A path from one unit into another has one slack, and the two units must
share it. If both ends are given the whole slack, as our first budgets
did, two passing records can together spend twice the slack. The script
therefore splits it when it derives the budgets, and a port's delay is the
time at which the path crosses it:

- At WC the slack goes to each side in proportion to its delay before
  placement. That is where the path would cross if every delay on it were
  stretched to fill the cycle, so a unit that a path only passes through
  (``ilo_enq`` on the merged line) keeps a share too, which half each
  would not give it. Each side gets at least 100 ps, or half the slack
  where that is less. The floor holds the 25 ps guard, which always comes
  out of a unit's own share, and the input or output buffer and the wire
  that the flow adds at the unit's edge. Without a floor ``ilo_refresh``
  would get 10.6 ps of the 517 ps on ``ref_gnt_i``, which arrives after
  1,844 ps and is registered 39 ps later. With a floor of only the guard
  (30 ps), ``ilo_dead_pin`` missed setup by 17.5 ps at WC after routing on
  ``cfg_i``, which comes at the end of the APB decode with 588 ps of slack
  and is registered 20 ps later in the unit.
- At BC each side gets half the hold slack, because hold is lost to clock
  skew at either end, not along the path.
- A unit that passes a path straight from an input to an output sits
  between two such shares, which meet at its own ports, so it would keep
  no margin of its own while the guard is taken at both of them. Such a
  port takes a further slice from the neighbour, a quarter of the slack
  up to 100 ps at WC and a third up to 30 ps at BC, and each end keeps its
  floor at WC after the slice. The script finds these ports from their
  cones in the whole build: an input whose combinational fanout ends
  outside the unit, or an output whose fanin starts outside it (2,842 port
  bits). Where both ends of a net pass the path on, the two slices cancel.
  Without a slice, the clock-tree step of ``ilo_enq``, which passes the
  merged line from ``wr_line_data_i`` to ``fill_data_o``, met 524 hold
  violations of up to 24 ps and stopped at the resizer's buffer limit
  (``RSZ-0060``).
- A port that faces only the block's own pins leaves the unit the whole
  slack, because the block's IO budgets do not move.

For example, ``bank_col_legal[4]`` runs from ``col_legal_o[4]`` of
``ilo_bank_state`` to ``bank_col_legal_i[4]`` of ``ilo_cmd_issue``, and
the path crosses it 1,145.4 ps after the clock by the split.
``make pnr-budgets`` writes -max 1,280 ps at the bank state's output and
1,175 ps at the issue stage's input (2,455 ps, both guards included) and
-min 0 ps and -5 ps.

The driver's output delay plus the receiver's input delay is then at least
the cycle less the setup uncertainty (2,400 ps) on every net between units,
and the guards only add to it. Their min delays add up to zero or less, so
neither end counts on hold margin that the other one spends. Sixty port
bits face glue cells between the units rather than another unit's port.
They are split like the others, but have no pair to check.

============ ============================ =====================================
Corner       Port                         Committed delay
============ ============================ =====================================
WC           input and output (``-max``)  derived + 25 ps, rounded up to 5 ps
BC           input and output (``-min``)  derived, rounded down to 5 ps
============ ============================ =====================================

At the slow corner a larger delay is tighter in both directions. An input
arrives later, and an output must be driven earlier, because its required
time is the period less the uncertainty and the output delay. At the fast
corner a smaller delay is tighter in both directions. An input arrives
earlier, and an output's min delay is the negative of the hold requirement
at the port, so a smaller one makes the unit hold the output longer. For
example, an input that the whole build gives 1,234.5 ps at WC and 12.3 ps
at BC is committed with 1,260 ps and 10 ps. Bits with no timed path stay
``ilo_untimed``, and the reduced scheduler keeps its budgets by port name.
Each file begins with a line that names ``syn/check_budgets.py`` and
``make pnr-budgets``.

The hold budgets first had the same 25 ps guard. A guard at both ends of a
path that only passes through a unit counts twice, and ``ilo_enq`` passes
the 512 bits of the merged line straight from ``wr_line_data_i`` to
``fill_data_o``. Its clock-tree step then met 555 hold violations of about
34 ps and stopped at the resizer's buffer limit (``RSZ-0060``) after 110
hold buffers. A setup guard costs logic depth, which the RTL can give back,
while a hold miss between units is mended with delay cells where the units
meet, so we keep the guard for setup only.

The setup guard is for the neighbours of a unit, whose timing moves with
their RTL. Ports wired straight to the block's own pins have no neighbour in
the block, and their budgets are the block's IO budgets of
``constraint.sdc``, so ``PNR_BLOCK_PORTS`` in ``syn/pnr.mk`` names them and
their max budgets are only rounded. Only the APB ports of ``ilo_regs`` are
named. The APB read path runs from ``apb_i`` to ``apb_o`` through the unit,
so the guard counted twice on it, and with 54 ps more than the block asks
the unit missed setup after routing by 5.0 ps at WC, and by 8.2 ps in a
second run with setup repair to a 20 ps margin. The same path has +92.0 ps
in ``make synth``. The block-facing ports of the other units keep the
guard, and every other unit laid out so far has passed with it.

``make pnr-budget-check`` (``syn/check_budgets.py check``) derives the
budgets of the present RTL again, without the guard, and compares every
port bit with the committed files. It fails, naming the unit, corner and
port bit, when:

- a timed bit is tighter now than its committed budget (at WC a later
  arrival or an earlier required time, at BC an earlier arrival or a longer
  hold requirement),
- a bit that the committed file declares untimed is timed now,
- a port bit is new or gone,
- a file is missing or holds a line it cannot parse,
- on a net between units (``build/pnr/budgets/nets.txt``) the driver's
  committed output ``-max`` plus the receiver's input ``-max`` is less
  than 2,400 ps, their ``-min`` add up to more than zero, either end has no
  line, or the output is untimed while the input is timed.

A bit that is untimed now but has a committed budget passes, because the
budget only asks more of the unit than the block needs, and so does a net
whose input is untimed. ``make pnr-budgets`` runs the net check on the files
it leaves and fails if a net breaks it. For every unit and
corner the check prints the least margin between the present and the
committed delays, and for the nets the least margin at each corner.
``make pnr`` runs the check before anything else, and ``make pnr-<unit>``
runs it for its own unit and its nets before the flow starts, so neither
lays out against a broken contract.

``make pnr-budgets`` writes new files only for the units whose check fails
or that have none, and every other unit keeps its files. Because a unit's
record hashes its committed budget files and not the derived ones (Running
it), an RTL change makes only the records of the changed units stale. A
neighbour is laid out again only when the change breaks its contract and its
budgets are written again. Writing only some units keeps every net within
the cycle, because a kept unit's committed delays are no tighter than its
derived ones, and the derived delays of the two ends of a net add up to at
least the cycle. ``PNR_BUDGETS_ALL=1`` writes the files of every unit, which
makes every record stale. In practice the split moves with any change on a
long path, and the refresh-wait change in the scheduler broke the contracts
of 14 of the 15 units (Results).

Flow settings
-------------

======================== =================================================
Setting                  Value
======================== =================================================
synthesis                as ``make synth``: slang front end, ``-noabc``,
                         ABC area script, unit flattened
RAMs                     ``ILO_RAM_MACRO``, so every ``ilo_ram_1r1w`` is
                         built from ``fakeregfile`` macros, placed by the
                         flow's macro placer
utilization              40 % (20 % for ``ilo_enq``, whose 1,321 port
                         bits need a longer edge than its cells give,
                         30 % for ``ilo_regs``, see Results, and 15 % for
                         ``ilo_wr_data``, see below)
macro halo               2 um (8 um for ``ilo_wr_data``)
pin spacing              one track
clock pin                ``clk_i`` alone in the middle of the left edge,
                         no other pin within 1 um (``syn/pnr_pins.tcl``)
corners                  WC and BC, both timed after routing
timing repair            every violating endpoint (``TNS_END_PERCENT`` 100)
hold repair margin       20 ps for ``ilo_cmd_issue`` and ``ilo_rd_return``
                         (``PNR_HOLD_`` in ``syn/pnr.mk``), 0 for the
                         others
======================== =================================================

The issue stage met hold after its clock tree and then missed it by 3.3 ps
at BC after routing, on a slot output (``slots_o[28]``, with the hold
budgets that still had a guard), because the extracted routes were faster
than the estimate. It now repairs hold to a 20 ps margin. The read return
path did the same on the present budgets, missing hold by 3.0 ps at BC on
``merge_data_o[521]`` from a flop of its decoder, with +4.0 ps setup at WC,
so it repairs to the same margin. The write data path missed hold by
1.5 ps at BC on the present budgets, with +32.7 ps setup at WC, but with
the same margin its clock tree step stopped at the resizer's buffer limit
(``RSZ-0060``), so it keeps no margin.

The write data path holds 21 macros (9 ``fakeregfile_64x64`` of the write
buffer and 12 ``fakeregfile_32x46`` of the merge RAM) and only 2,234 um2 of
standard cells. With 2 um halos the macro placer packed the macros 4 um
apart, and at 40 % utilization the clock-tree step found no legal site for
its buffers in those channels (``DPL-0036``). With 8 um halos at 25 % the
macro placer found no placement at all (``MPL-0040``), because the macros
with their halos took 84 % of the core. At 15 % they take about half of it,
and the channels between macros are about 16 um wide (``make pnr-ilo_wr_data``, after the clock tree).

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

``make pnr-<unit>`` lays out one unit from nothing, times it and ends by
writing the unit's result record, ``syn/pnr_records/<unit>.txt``, which is
committed with the layout figures. ``syn/pnr_record.py`` writes it from
``check_pnr.py``'s row and faults, and heads it with a line that names the
generator. The record also holds a SHA-256 hash over everything the run
read: the RTL and include files that slang resolves for the unit with its
parameters (``--depfile-trim``), the unit's parameters, utilization and
macro halo, ``pnr_config.mk``, ``pnr.sdc``, ``pnr_pins.tcl``,
``pnr_sta.tcl`` and the unit's two committed budget files in
``syn/budgets``. The hash is taken when the
run starts and again at the end, and a run whose inputs changed in between
writes a failing record. A flow step that stops writes a failing record
too, with its exit status.

``make pnr`` first makes the whole small build and checks the budgets, then
lays out, largest first, every unit whose record is missing, failing or
stale (its hash differs from the present inputs), and finally checks every
record against the present inputs. A failing budget check, or a missing,
stale or failing record, fails ``make pnr``, and a stale record is never
counted as a pass.

``make pnr-grt-<unit>`` times a unit that has reached global routing, with
parasitics estimated from the routing guides, and reports without checking
or writing a record. ``PNR_CORES`` sets the threads of each flow run, and
``PNR_RESUME=1`` lets a unit's run continue from the flow steps that an
earlier run with the same inputs finished. The work folder is
``build/pnr`` (``PNR_DIR``), with the whole small build in ``build/small``
(``SMALL_DIR``) and the derived budget files in ``build/pnr/budgets``. The
target is run by hand and not in CI.

Results
-------

The results are the committed records in ``syn/pnr_records``. Each was
written by ``make pnr-<unit>`` against the committed budgets of the present
RTL (Budgets), from one worktree on the 8-core machine with 24 GB. The
refresh-wait change in the scheduler broke the contract of every unit but
``ilo_scrub``, so every other unit's budgets were written again and every
record but that of ``ilo_scrub`` was made again, except that the retry
engine has none. The scheduler, the read return path and the write data
path ran with eight flow threads and no other layout beside them (test
builds ran beside each of them). The other units ran with two to four
threads, up to four at a time, beside ``make synth``, ``make
netlist-check`` and test builds.

Slack is in ps. The flop-to-flop columns give the worst flop-to-flop slack
at the slow corner before placement and after routing, and the loss is that
of the 50 worst flop-to-flop endpoints before placement, read again on the
same endpoints after routing (median and worst). Instances include the fill
and tap cells.

================== ========= ======== ======== ======= ======= ======== ======== ====== ===== === ======
Unit               Instances Setup WC Setup BC Hold WC Hold BC F-to-F   F-to-F   Loss   Loss  DRC Result
                                                               before   after    median worst
================== ========= ======== ======== ======= ======= ======== ======== ====== ===== === ======
``ilo_sched``      80,401    -444.5   -95.7    +32.9   -2.6    +1,424.7 +904.0   387.0  542.2 0   fail
``ilo_rd_return``  96,062    +7.6     +71.1    +25.9   +8.9    +965.7   +848.6   -288.9 298.5 0   pass
``ilo_axi_rd``     51,342    -74.3    -13.9    +45.6   +15.7   +1,342.9 +722.3   340.4  451.7 0   fail
``ilo_wr_data``    139,398   +32.7    +116.6   +17.5   -1.5    +1,314.0 +1,142.4 -376.1 171.6 0   fail
``ilo_bank_state`` 27,957    -24.1    +98.0    +50.2   +20.9   +1,765.0 +1,706.3 49.7   66.9  0   fail
``ilo_axi_wr``     24,189    -42.9    -2.1     +83.2   +17.2   +1,702.8 +1,068.5 349.1  518.7 0   fail
``ilo_regs``       18,766    +5.9     +84.0    +35.0   +15.7   +1,627.3 +1,360.8 251.7  266.5 0   pass
``ilo_cmd_issue``  9,831     -49.0    +7.3     +16.4   +16.3   +1,679.3 +1,502.1 119.4  192.8 0   fail
``ilo_timing``     9,747     -93.7    -46.9    +32.1   +0.2    +1,832.5 +1,756.3 60.2   70.6  0   fail
``ilo_refresh``    7,060     -7.0     +37.2    +18.6   +3.5    +1,674.3 +1,532.3 118.1  173.4 0   fail
``ilo_phy_seq``    4,090     +25.3    +109.8   +34.7   +12.9   +1,851.6 +1,737.0 93.1   157.9 0   pass
``ilo_scrub``      2,007     +13.8    +106.9   +56.6   +12.1   +1,742.7 +1,669.5 62.2   132.7 0   pass
``ilo_enq``        1,758     +6.7     +82.0    +12.6   +6.1    +2,122.6 +2,083.9 38.7   38.7  0   pass
``ilo_dead_pin``   889       -11.9    +89.4    +44.9   +23.9   +1,806.0 +1,712.3 40.2   93.7  0   fail
================== ========= ======== ======== ======= ======= ======== ======== ====== ===== === ======

Every net of the units with a current record is routed and the router left
no DRC violation. The units marked pass meet setup and hold at both corners,
so their share of every block path fits after routing and the clock tree.
``make pnr`` does not pass. The units that fail miss setup at WC but for the
write data path, most of them on a path that runs from one of their inputs
straight to one of their outputs, between two other units:

- ``ilo_sched`` by 444.5 ps on ``enq_i`` to a read-queue entry flop, and
  by 95.7 ps setup and 2.6 ps hold at BC. The reduced scheduler's budgets
  go by port name, the tightest bit of each port in the full scheduler, and
  the latest ``enq_i`` bit arrives late in the cycle, which leaves no time
  for the bits that go on into the queues.
- ``ilo_timing`` by 93.7 ps on ``bank_act_legal_i`` to ``act_legal_o``,
  the per-bank legality from the bank state through the timing unit to the
  issue stage, and by 46.9 ps at BC. Its budgets leave almost nothing for
  the buffers and gates of the pass-through.
- ``ilo_axi_rd`` by 74.3 ps on ``fatal_i`` to ``rd_line_valid_o``, and by
  13.9 ps at BC.
- ``ilo_cmd_issue`` by 49.0 ps on ``col_pick_i`` to ``col_now_o``.
- ``ilo_axi_wr`` by 42.9 ps on ``fatal_i`` to ``wr_line_valid_o``, and by
  2.1 ps at BC, the twin of the AXI read path's miss.
- ``ilo_bank_state`` by 24.1 ps on the flop of ``bank_open_o`` to its port,
  whose receivers pass the path on, so its share is the 100 ps floor.
- ``ilo_dead_pin`` by 11.9 ps on ``obs_i`` to ``mark_next_o``.
- ``ilo_refresh`` by 7.0 ps on ``hold_i`` to ``ref_pre_valid_o``, whose
  budgets leave 75 ps for the input buffer, one gate and the output buffer.
  A second run at 30 % utilization missed by 10.8 ps, so the record is that
  of the first run at 40 %.
- ``ilo_wr_data`` meets setup (+32.7 ps at WC) but misses hold by 1.5 ps at
  BC. A second run with hold repair to a 20 ps margin stopped in its clock
  tree step at the resizer's buffer limit (Flow settings), so the record is
  that of the first run.
- ``ilo_retry`` was not laid out on the present budgets, for lack of
  time, so it has no record. Its last run had the machine to itself and eight threads and
  had -217.6 ps worst setup slack at WC after global routing. Its router
  still had 10,124 violations halfway through its second iteration, at a
  peak of 16.8 GB after 25 minutes, when it was stopped.

The read return path passes with hold repair to a 20 ps margin (+7.6 ps
setup at WC, +8.9 ps hold at BC), 35 minutes alone with eight threads.
The register block missed setup by 2.4 ps at 40 % utilization, on the
flop of ``sched_cfg_o`` to its port under an output budget that was the
same as in its passing record before. At 30 % it passes (+5.9 ps).

Against the budgets of the RTL before the refresh-wait change, the same
units gave ``ilo_sched`` -464.4 ps, ``ilo_timing`` -101.0 ps, ``ilo_axi_rd``
-79.8 ps, ``ilo_cmd_issue`` -53.6 ps, ``ilo_axi_wr`` -43.6 ps,
``ilo_dead_pin`` -22.5 ps and ``ilo_bank_state`` -4.6 ps, while
``ilo_wr_data`` (+31.8 ps) and ``ilo_refresh`` (+7.3 ps) passed. So those
two changed sides with their budgets and with the placement that followed.

The pass-through paths cross several units in one cycle. The path through
the bank state and timing unit, for example, starts at the slot registers
of the issue stage and runs through ``ilo_bank_state``, ``ilo_timing``,
``ilo_retry`` and ``ilo_cmd_issue`` into ``ilo_phy_seq``. A unit gets a
slice for a pass-through port only where the neighbour on that side does
not pass the path on itself, so on such a chain the units in the middle
keep only their part in proportion to their delay. A split that gives every
unit on a path a fixed part needs the route of each port's path, which the
budget script does not trace. The contract was tried in three steps
(Budgets). With a floor of only the guard, ``ilo_dead_pin`` missed setup by
17.5 ps and ``ilo_enq`` stopped at the resizer's buffer limit. With the
100 ps floor and a slice for ``ilo_enq`` alone, ``ilo_axi_wr`` missed by
107.8 ps. With a slice also for two ports of ``ilo_axi_wr``, ``ilo_scrub``
missed by 13.9 ps and ``ilo_timing`` by 100.8 ps. The records above have
the slice for every pass-through port, found from the cones.

Because the budgets come from a proportional split of the whole small
build's paths, an RTL change in one unit moves the budgets of every unit on
a path through it. The refresh-wait change in the scheduler broke the
committed contract of 14 of the 15 units by 0.1 ps (``ilo_dead_pin`` at
BC) to 281.6 ps (``ilo_regs`` at WC), although none of those units but
the scheduler changed, so all their records went stale.

Earlier runs on older RTL, beside other work, were stopped by the
out-of-memory killer or by hand in detailed routing (the retry engine's
twice at 13.4 GB and once at 60 % of its second iteration, the read return
path's at 10.5 GB and after 88 minutes). None of those had the machine to
itself.

Wire loss
---------

The large build is not placed, so we take the loss that layout costs a path
from the units of the small build. The figures above are for each unit's own
worst flop-to-flop paths, which are not the cross-unit paths that limit the
large build. On the present RTL the units lose a median of 41 to 396 ps on
those endpoints between placement and routing (``ilo_enq`` and
``ilo_axi_wr``), the scheduler 309 ps, and the write data path's got
faster (Results). Earlier runs on older
RTL gave a median loss of 770 ps for the retry engine after global
routing.

We have not found out why the large units lose so much more. In an earlier
run of these units, the clock reached the flop that the port delays count
from after 334 ps in the retry engine and 217 ps in the scheduler, against
29 ps in ``ilo_dead_pin``, so skew between launching and capturing flops
over such deep trees is one candidate, and the long broadcast nets of the
48-row window and of the entry arrays are another. Neither was measured.
Either way, the worst register-to-register path of the large build before
placement (+255.3 ps on the sequencer grant, from ``make synth``) is below
these losses, so the large build cannot be shown to keep 400 MHz after
layout.
