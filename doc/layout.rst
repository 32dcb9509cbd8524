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
hold repair margin       20 ps for ``ilo_cmd_issue`` and ``ilo_rd_return``,
                         8 ps for ``ilo_wr_data`` (``PNR_HOLD_`` in
                         ``syn/pnr.mk``), 0 for the others
======================== =================================================

The issue stage met hold after its clock tree and then missed it by 3.3 ps
at BC after routing, on a slot output (``slots_o[28]``, with the hold
budgets that still had a guard), because the extracted routes were faster
than the estimate. It now repairs hold to a 20 ps margin. The read return
path did the same on the budgets of an earlier RTL, missing hold by 3.0 ps at BC on
``merge_data_o[521]`` from a flop of its decoder, with +4.0 ps setup at WC,
so it repairs to the same margin. The write data path missed hold by
1.5 ps at BC on the budgets of the RTL before, with +32.7 ps setup at WC, but with
the same margin its clock tree step stopped at the resizer's buffer limit
(``RSZ-0060``). With a margin of 8 ps it passed on those budgets (+10.3 ps
hold at BC, +32.6 ps setup at WC), so it repairs to 8 ps.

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

The results are the committed records in ``syn/pnr_records``, each written
by ``make pnr-<unit>`` from one worktree on the 8-core machine with 24 GB.
The RTL change that cut the unit paths (below) moved the budgets of every
unit, so every unit's budgets were written again (``PNR_BUDGETS_ALL=1``)
and every record went stale. The units marked pass or fail in the Record
column were laid out again on the present budgets, with one or two flow
threads each, up to five at a time, beside ``make synth``, ``.ci/run`` and
test builds. The units marked stale or missing were not laid out on the
present RTL and budgets, for lack of time, and their rows are from their
last runs on the RTL and budgets before. ``make pnr`` does not pass.

Slack is in ps. The flop-to-flop columns give the worst flop-to-flop slack
at the slow corner before placement and after routing, and the loss is that
of the 50 worst flop-to-flop endpoints before placement, read again on the
same endpoints after routing (median and worst). Instances include the fill
and tap cells.

================== ========= ======== ======== ======= ======= ======== ======== ====== ===== === =======
Unit               Instances Setup WC Setup BC Hold WC Hold BC F-to-F   F-to-F   Loss   Loss  DRC Record
                                                               before   after    median worst
================== ========= ======== ======== ======= ======= ======== ======== ====== ===== === =======
``ilo_sched``      80,401    -444.5   -95.7    +32.9   -2.6    +1,424.7 +904.0   387.0  542.2 0   stale
``ilo_retry``      none                                                                            missing
``ilo_rd_return``  96,062    +7.6     +71.1    +25.9   +8.9    +965.7   +848.6   -288.9 298.5 0   stale
``ilo_axi_rd``     51,342    -74.3    -13.9    +45.6   +15.7   +1,342.9 +722.3   340.4  451.7 0   stale
``ilo_bank_state`` 27,718    +9.1     +97.7    +54.4   +22.0   +1,765.0 +1,705.8 46.8   71.5  0   pass
``ilo_wr_data``    140,159   +32.6    +116.6   +30.0   +10.3   +1,314.0 +1,140.1 -372.4 194.9 0   stale
``ilo_axi_wr``     33,338    +31.7    +134.1   +81.6   +18.4   +1,622.0 +1,087.8 258.0  413.8 0   pass
``ilo_timing``     9,404     -33.0    +48.8    +27.6   +14.4   +1,818.6 +1,721.3 68.7   106.1 0   fail
``ilo_regs``       18,778    +5.0     +84.2    +35.1   +14.2   +1,627.3 +1,374.4 249.4  262.9 0   pass
``ilo_refresh``    6,949     +14.0    +58.6    +19.6   +2.4    +1,684.7 +1,536.2 117.5  158.3 0   pass
``ilo_cmd_issue``  9,937     -47.4    +2.4     +26.3   +11.1   +1,679.3 +1,503.2 128.3  182.1 0   fail
``ilo_phy_seq``    4,125     +18.4    +108.0   +33.7   +13.4   +1,851.6 +1,736.9 95.2   153.9 0   pass
``ilo_scrub``      1,987     +15.4    +107.5   +45.2   +22.5   +1,742.7 +1,663.9 67.8   130.7 0   pass
``ilo_dead_pin``   793       +8.1     +83.5    +44.2   +25.5   +1,892.7 +1,738.2 124.3  173.7 0   pass
``ilo_enq``        2,355     +96.4    +194.6   +12.6   +6.0    +2,037.0 +1,917.7 96.3   152.6 0   pass
================== ========= ======== ======== ======= ======= ======== ======== ====== ===== === =======

Every net of the units laid out again is routed and the router left no
DRC violation.

Most misses of the runs before were on paths that ran straight through a
unit between two other units, or that crossed several units in one cycle,
where each unit keeps only a thin share of the path's slack. The RTL now
cuts those paths:

- The enqueue arbiter sends the scheduler the grant by kind in the cycle
  it decides, and the payload from a register in the next cycle
  (``enq_grant_i``, ``enq_i``). The reduced scheduler's budgets go by port
  name, and before, the tightest ``enq_i`` bit left it nothing for the bits
  that went on into the queues (-444.5 ps). Now ``enq_i`` arrives from
  flops and its budget leaves the scheduler nearly the whole cycle.
- The AR port has a one-AR holding register and the write line a skid
  entry, so ARREADY and WREADY come from registers and no path runs from
  ``fatal_i`` or the line handshake through ``ilo_enq`` back to an AXI
  ready port (``ilo_axi_rd`` -74.3 ps and ``ilo_axi_wr`` -42.9 ps before).
- The timing unit no longer passes the bank state's legality through. The
  issue stage, the retry engine and the refresh manager AND the bank
  state's vectors with the channel rules themselves (``ilo_timing``
  -93.7 ps before). The refresh hold is applied at the grant in the issue
  stage (``ilo_refresh`` -7.0 ps before), and the dead-pin detector works
  out from its registered run whether an observation completes it
  (``ilo_dead_pin`` -11.9 ps before). ``col_now_o``, which had no load, is
  gone from the issue stage.
- The retry engine takes its activate legality and its grant through
  registers and drives ``fatal_o``, ``busy_o`` and ``win_empty_o`` from
  flops of their own. Before placement it went from 24 failing endpoints
  (-296.2 ps) to none (+46.9 ps) on its present budgets.

On the present budgets the enqueue arbiter, the write front end, the
register block, the refresh manager, the sequencer, the scrubber and the
dead-pin detector pass. Two units still miss setup at WC, both on a path
that passes straight through them:

- ``ilo_cmd_issue`` by 47.4 ps on ``win_room_i`` to ``block_o[6]``: the
  room of the retry window passes through the issue stage's pick blocks
  to the scheduler's pickers.
- ``ilo_timing`` by 33.0 ps on ``timing_i[120]`` to ``hold_o[2]``: a
  spacing compare on a timing register, ANDed with the slot commands, goes
  on to the scheduler's stage-two holds. Registering the compare would hold
  a command a cycle late after a timing write, so it was left.

The bank state passes too (+9.1 ps, -24.1 ps before). The layouts of
the scheduler and the AXI read front end were started on the present
budgets but stopped before they finished, for lack of time: the
scheduler in detailed routing, with no violation left after its second
iteration, and the AXI read front end in its second routing iteration.
Their rows are from the runs before.

The read return path and the write data path were not laid out on the
present budgets (their rows are on the budgets before, where both passed).
The retry engine has no record. Its layout needs the machine alone for
over an hour, which this change left no room for.

Earlier runs on older RTL, beside other work, were stopped by the
out-of-memory killer or by hand in detailed routing (the retry engine's
twice at 13.4 GB, once at 60 % of its second iteration and once at
16.8 GB, the read return path's at 10.5 GB and after 88 minutes). None of
those had the machine to itself.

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
