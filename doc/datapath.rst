Data paths
==========

Each pseudo-channel has a write data path (``ilo_wr_data``) and a read data
path (``ilo_rd_return``). The write path holds the write buffer, merges
partial lines with the old line read from the stack, and puts encoded write
data on the PHY exactly WL cycles after each write command. The read path
matches read data to its command by time, checks the link parity, decodes
the line and hands the result to the reorder buffer, the merge path, the
scheduler and the error log. The codes and the decoder are described in the
ECC document.

Write data path
---------------

Ports
~~~~~

=================== ====== ====================================================
Port                Dir    Meaning
=================== ====== ====================================================
``fill_*``          in/out write port of the buffer for the enqueue,
                           ``fill_ready_o`` from a register
``col_issue_i``     in     column command on the PHY now, from the slot
                           register of the issue stage
``timing_i``        in     ``wl`` is used
``merge_data_i``    in     decoded old line of a merge or scrub read
``dead_pin_i``      in     the next value of the dead-pin mark, for write
                           parity
``phy_wpe_i``       in     write-parity error of the PHY, for the parity
                           choice of the marked pin
``phy_wdata_o``     out    write data, check bits and beat-group parity
``merge_done_o``    out    the merged line of entry ``entry`` is in the buffer,
                           ``poison`` makes it a poison write, ``cancel``
                           retires the entry without a write
``wr_pick_hold_o``  out    the picker must not grant a write this cycle, a few
                           gates after registers
=================== ====== ====================================================

The buffer is an ``ilo_ram_1r1w`` of 64 words of 512 data and 64 strobe bits,
one word per write queue entry. It has one write port, shared by fill and
merge write-back, and one read port, shared by drain and merge.

Drain
~~~~~

A write on the PHY in cycle T (``col_issue_i``) must have its data on
``phy_wdata_o`` in T+WL. We read the buffer in cycle T+WL-2, and in the
cycle the RAM data comes out we encode the line, add the poison pattern and
compute the beat-group parity, all into the output register. For WL = 2 the
read address comes from ``col_issue_i`` itself. For a larger WL the entry
index, not the 576-bit word, waits in a delay line of 29 stages. A request
enters the line at the stage given by WL, so the line needs no output mux.

The drain starts from ``col_issue_i`` rather than from the grant of the issue
stage one cycle earlier. The grant is the end of the scheduler's longest
path (stage-two pick and slot grant), and reading the buffer in the same
cycle would add the RAM address setup to it. The price is that encoder and
parity now share one cycle, which the first synthesis of the unit shows has
room to spare.

======= ===================================================================
Cycle   Write on the PHY in T, with WL = 3 (test timing set)
======= ===================================================================
T-1     grant in the issue stage
T       write command on the PHY and in ``col_issue_i``, index enters the
        delay line
T+1     buffer read
T+2     RAM data out, encoded, poison XOR and parity into ``phy_wdata_o``
T+3     data on the PHY, WL = 3 cycles after the command
======= ===================================================================

While a dead pin is marked, the parity leaves out the four bits that the pin
carries in each beat group, or keeps them once write-parity errors have shown
that the stack checks the pin as driven (see the interface specification,
Data layout, and the dead-pin document). The mark is registered once more as
a one-hot pin mask, so a new mark applies from the second cycle after
``dead_pin_i`` changes.

Between writes the data, check and parity bits of ``phy_wdata_o`` are held
at zero.

Merge
~~~~~

A partial write and a scrub write-back first read the old line. Its decoded
data comes back on ``merge_data_i``. The merge then needs the buffer's read
port to fetch the new bytes and strobes, and that port is busy WL-2 cycles
after every write command, which is not known when the old line arrives. So
the merge takes the same road as a write. The arriving line is parked in a
staging RAM (32 lines, in arrival order), and ``wr_pick_hold_o`` is raised
while a parked merge has not yet entered the delay line. In the cycle after
the hold was up, ``col_issue_i`` carries no picked write, and if it carries
no replayed write either the oldest parked merge enters the delay line in
the slot that a write would have used. The hold drops in that same cycle
when it was the last parked merge, so each merge costs one write slot. A
replayed write in that cycle keeps its slot and the merge waits for the next
one. WL-2 cycles later the merge reads the buffer and the staging RAM
together, and in the next cycle the merged line is written back with every
strobe set. ``fill_ready_o`` is low in that one cycle, and ``merge_done_o``
follows one cycle later.

A merge keeps the new bytes where the strobes are set and takes the old
bytes elsewhere. A scrub merge takes the whole old line. If the old line of
a partial write was uncorrectable, the merged line is written back all the
same and ``merge_done_o.poison`` is set. The scheduler then issues the write
as a poison write, and the check symbols of both codewords are sent XORed
with the poison pattern, so the line stays uncorrectable until a full-line
write.

A scrub only needs a write when its read was corrected. When the read was
clean or uncorrectable, ``merge_done_o`` comes with ``cancel`` set and
``poison`` clear at the usual time, the buffer is not written, and the
scheduler retires the write entry without a write command. An uncorrectable
line is left as the stack holds it, so it keeps reading back poisoned. A
partial-write merge is never cancelled.

With one merge arriving every cycle, a merge stays parked for WL cycles from
its arrival to its read, so the staging RAM holds up to WL lines. Its 32
lines cover WL = 31 with one line to spare for a replayed write that takes a
held slot. An assertion fails on overflow.

Read data path
--------------

Ports
~~~~~

=================== ====== ====================================================
Port                Dir    Meaning
=================== ====== ====================================================
``col_issue_i``     in     reads on the PHY now, with their tags
``timing_i``        in     ``rl``, ``phy_rd_delay`` and ``alert_lat`` are used
``phy_rdata_i``     in     read data, check bits and beat-group parity
``dead_pin_i``      in     next value of the dead-pin mark of the PC
``owed_query_o``,   out,   was this missing read dropped by the stack, asked one
``owed_hit_i``      in     cycle before its decision, answered registered
``rob_wr_o``        out    decoded line of a ``DEST_AXI`` read
``merge_data_o``    out    decoded line of a ``DEST_MERGE`` or ``DEST_SCRUB``
                           read
``rd_done_o``       out    result of every read, for the scheduler
``rd_done_line_i``  in     line of the read in ``rd_done_o``, from the scheduler
``rd_event_o``      out    error log events, one cycle after ``rd_done_o``
``pin_obs_o``       out    what the read showed of a dead pin, one cycle after
                           ``rd_done_o``
=================== ====== ====================================================

``rob_wr_o``, ``merge_data_o`` and ``rd_done_o`` are combinational from the
decoder's output register through a few gates. ``rd_event_o`` and
``pin_obs_o`` are registered.

Tag line and capture
~~~~~~~~~~~~~~~~~~~~

The data of a read on the PHY in cycle C arrives in cycle C + D, with D = RL
+ PHY_RD_DELAY. Whether a missing beat was dropped by the stack is known only
once the read's alert could have arrived and been registered, so each read
is decided at C + P, with P = max(D + 1, ALERT_LAT + 2). The tag of the read
enters a 39-stage delay line at stage P - 1 at the end of C and moves one
stage per cycle, so it reaches stage 0 in C + P. A read tag is never matched
by order.

When P is D + 1 (ALERT_LAT at most D - 1, as in the test timing set), the
data is captured in a register and meets its tag in C + D + 1. Otherwise the
data must wait H = P - D - 1 cycles more. Every arriving word (zero when no
beat came) is then written into a hold RAM of 32 words of 580 bits, one
address per cycle, and read back H cycles later, and the RAM's read register
takes the place of the capture register. A 32-bit flop vector keeps the
valid bit of each address, so nothing depends on RAM contents after reset.

======================== ===================================================
Cycle                    Read on the PHY in C
======================== ===================================================
C + D                    data on ``phy_rdata_i``, written to the hold RAM
                         when H > 0
C + P - 1                tag at stage 1, ``owed_query_o`` asks the retry
                         engine
C + P                    data and tag meet: parity check, syndromes,
                         dropped-read decision
C + P + 1                zero check, fast path select
C + P + 2                ``rob_wr_o``, ``merge_data_o``, ``rd_done_o`` (clean
                         line), or C + P + 6 through the correction pipeline
C + P + 3                ``rd_event_o``, ``pin_obs_o`` (clean line)
======================== ===================================================

So the read path adds three cycles to an idle read (capture, parity and
syndrome, fast path select) plus H, and a corrected line four more.

A missing beat is a dropped read when the registered answer of the retry
engine (``owed_hit_i``) is high, or when the same read entry was issued
again while the old tag was still in the line. The engine only reissues
reads that the stack dropped, and a link retry is only issued after the
result of the earlier try, so the second case is a replay that came before
the decision (possible when P is large). A dropped read leaves no result.
Any other missing beat is a link failure. Missing data is zeroed at capture,
so it reaches the decoder as a clean line.

Outcome
~~~~~~~

The parity check compares the four ``par`` bits with the parity of the
received beat groups. Every line goes through the decoder, including lines
with a link failure, so that ``rd_done_o`` carries at most one result per
cycle in order.

================================================== ================== ==========
Case                                               ``rd_done``        Data out
================================================== ================== ==========
missing beat, not the last try                     ``RD_LINK_FAIL``   none
parity mismatch, not the last try, not accepted    ``RD_LINK_FAIL``   none
missing beat on the last try                       ``RD_POISON``      poison
either codeword uncorrectable                      ``RD_POISON``      poison
either codeword corrected                          ``RD_CORRECTED``   corrected
both codewords clean                               ``RD_CLEAN``       as read
================================================== ================== ==========

A parity mismatch is accepted, and the line is handled as ECC decides, when
``dead_pin_i.valid`` is set, neither codeword is uncorrectable, at least one
symbol was corrected and every corrected symbol is symbol ``dead_pin_i.pin``
of its codeword. ``dead_pin_i`` is the detector's next mark and comes late
in the cycle, so we compare its pin number with the one corrected pin rather
than decode it into a pin mask. A Yosys ``sat`` miter of the two forms over
every mask, status and mark found no difference (run by hand, no make target
runs it). On the last try parity is not checked at all. Data out is
``rob_wr_o`` for ``DEST_AXI`` and ``merge_data_o`` otherwise, with ``scrub``
set for ``DEST_SCRUB`` and ``corrected`` set for a corrected line.

============================ ==============================================
``rd_event_o`` field         Set for
============================ ==============================================
``corrected``                a corrected ``DEST_AXI`` or ``DEST_MERGE`` line
``scrub_corrected``          a corrected ``DEST_SCRUB`` line
``uncorrectable``            a poisoned ``DEST_AXI`` or ``DEST_SCRUB`` line
``merge_uncorrectable``      a poisoned ``DEST_MERGE`` line
``link_retry``               every ``RD_LINK_FAIL``
``link_exhausted``           a last try with a parity mismatch or a missing
                             beat
``symbols``                  the corrected symbols of a corrected line
``line``                     ``rd_done_line_i`` of the result, when any flag
                             is set
============================ ==============================================

``pin_obs_o`` is valid for every result whose data came. ``single_pin`` is
set when the line was corrected, nothing is uncorrectable and the corrected
symbols of both codewords all have one index, which is ``pin``. For the pin
levels, the received symbols of every pin are compared with 0x00 and 0xFF in
both codewords in the capture cycle, and the 72 flags travel with the line
through the decoder. ``level_valid`` and ``level`` are then those flags of
``pin``.

Conditions on the neighbours
----------------------------

- ``col_issue_i`` must carry only reads that have a queue entry. Alignment
  reads of the PHY sequencer must not appear on it, or their data would be
  reported as a read result.
- A read entry may be issued again only as the replay of a read that the
  stack dropped, or after the result of its previous try.
- RL, PHY_RD_DELAY, ALERT_LAT and WL may change only while no read or write
  is in flight, which the register lock guarantees.
- WL must be at least 2. The test timing set uses WL = 3.

Verification
------------

``make -C dv/unit/ecc run-data`` runs ``ilo_datapath_tb``: both paths in a
loop through a small stack model with a reference copy of every line. Eight
concurrent workers issue full writes, partial writes, scrubs and reads on 12
lines, with cell errors (one or two symbols), link parity errors, missing
beats and a stuck pin (alone or with a cell error) on reads, link retries up
to the last try, and 10 % of writes ignoring the hold as a replay would. It
checks every status, data word, merge result, poison flag, read event with
its line and pin observation, that every read result comes 3 or 7 cycles
after its data plus the hold for the alert horizon, and the write data on
the PHY (timing, parity, and codeword property with its own GF arithmetic),
for the timing sets (WL, RL, PHY_RD_DELAY, ALERT_LAT) = (3, 8, 0, 6),
(2, 2, 0, 0), (31, 31, 7, 31), (20, 5, 3, 2), (9, 14, 1, 1), (3, 2, 0, 20)
and (4, 3, 1, 31), 296 operations each, with the read side's dead-pin mark
set in four of them. The expected statuses come from the testbench's own
comparison of what was sent with the stored codeword, not from the decoder.

The dead-pin mark of the write path changes at random times, also under
writes in flight, and the expected parity is computed from the pin and beat
view of the word with the marked pin forced to its level, using the mark
driven two cycles before the data. Each timing set also picks a write-side
stuck pin (none, on the link or inside the stack). The testbench's stack
checks every word as it would receive it, raises ``phy_wpe_i`` ``WPE_LAT -
WL`` cycles after the data on a mismatch, and keeps its own copy of the
parity choice of the marked pin. The run fails if the choice never switched
both ways, if no word was sent with the pin kept in, or if more than one
word in eight with the stuck pin marked failed write parity (inside the
stack the measured rate is 5 of 198 words, on the link 0 of 195). Every scrub result is checked for
``cancel`` against the read's expected status (cancelled unless corrected),
only corrected scrubs are written back, and a partial-write merge must never
be cancelled. The run fails if no write parity was changed by a mark, or if
no scrub was cancelled or written back. Then ``ilo_dead_pin`` runs alone for
200,000 cycles against the testbench's own statement of the run rules, with
random observations, register pulses (pins of 36 and more, thresholds 0,
1, 2 to 12 and 255), thresholds written alone and a favourite pin that
changes now and then. Its outputs are compared in every cycle, and the run
fails unless every rule (hardware mark, software set, out-of-range set,
threshold alone, run restarted on another pin, run ended by a mixed pin,
register write against a completing run) was hit.

The issue-stage testbench (``dv/unit/issue``) also carries the read data
path, behind a stack that returns data for every executed read and loses
some on the link. It checks that every executed read gets one result at its
decision point plus two, a link failure exactly when its data was lost, and
no result for a dropped read, including with ``alert_lat`` 20 against
``rl`` 3.

Implementation cost
-------------------

Figures from ``make synth-unit UNIT=<module> UNIT_BUILD=large UNIT_G=`` at
2,500 ps and the slow corner. The decoder was run alone with the 97 side
bits that the read path gives it (``UNIT_G="-GSIDE_W=97"``).

===================== ======= ======= ======= ======= =========== ===========
Module                Cells   Flops   Cells   Flops   Worst slack Worst slack
                      before  before  after   after   before      after
===================== ======= ======= ======= ======= =========== ===========
``ilo_rd_return``     29,782  6,599   29,763  6,599   -53.6 ps    +131.8 ps
``ilo_rs_dec`` inside                 22,783  5,330               +859.0 ps
===================== ======= ======= ======= ======= =========== ===========

About three quarters of the read path is the decoder, which carries the
line through its correction pipeline. The rest is mostly the 39-stage tag
line (25 bits a stage) and the capture register. We found nothing there to
cut without narrowing a port or the decoder. The old worst path ran from
``dead_pin_i`` through a pin-mask decode to ``rd_done_o``. With the pin
number compared instead, every path of the unit meets 2,500 ps, and the
register-to-register slack is +995.9 ps (+917.9 ps before).

