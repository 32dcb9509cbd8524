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
``col_now_i``       in     column command granted this cycle, on the PHY next
                           cycle
``col_issue_i``     in     column command on the PHY now (checks only)
``timing_i``        in     ``wl`` is used
``merge_data_i``    in     decoded old line of a merge or scrub read
``phy_wdata_o``     out    write data, check bits and beat-group parity
``merge_done_o``    out    the merged line of entry ``entry`` is in the buffer,
                           ``poison`` makes it a poison write, ``cancel``
                           retires the entry without a write
``dead_pin_i``      in     the dead-pin mark, for write parity
``wr_pick_hold_o``  out    the picker must not grant a write this cycle
=================== ====== ====================================================

The buffer is an ``ilo_ram_1r1w`` of 64 words of 512 data and 64 strobe bits,
one word per write queue entry. It has one write port, shared by fill and
merge write-back, and one read port, shared by drain and merge.

Drain
~~~~~

A write granted in cycle T is on the PHY in T+1 and its data must be on
``phy_wdata_o`` in T+1+WL. We read the buffer in cycle T+WL-2, encode the
line in the cycle the RAM data comes out, and add the poison pattern and the
beat-group parity in the next cycle, into the output register. For WL = 2 the
read address comes straight from ``col_now_i``. For a larger WL the entry
index, not the 576-bit word, waits in a delay line of 29 stages. A request
enters the line at the stage given by WL, so the line needs no output mux.

======= ===================================================================
Cycle   Write granted in T, with WL = 3 (test timing set)
======= ===================================================================
T       grant, ``col_now_i`` holds the write, index enters the delay line
T+1     write command on the PHY, buffer read
T+2     RAM data out, encoded into a register
T+3     poison XOR and parity into ``phy_wdata_o``
T+4     data on the PHY, WL = 3 cycles after the command
======= ===================================================================

Between writes the data, check and parity bits of ``phy_wdata_o`` are held
at zero.

Merge
~~~~~

A partial write and a scrub write-back first read the old line. Its decoded
data comes back on ``merge_data_i``. The merge then needs the buffer's read
port to fetch the new bytes and strobes, and that port is busy WL-2 cycles
after every write grant, which is not known when the old line arrives. So
the merge takes the same road as a write. The arriving line is parked in a
staging RAM (32 lines, in arrival order), and ``wr_pick_hold_o`` is raised
while a parked merge has not yet entered the delay line. In a cycle with the
hold up and no write in ``col_now_i``, the oldest parked merge enters the
delay line in the slot that a write would have used. WL-2 cycles later it
reads the buffer and the staging RAM together, and in the next cycle the
merged line is written back with every strobe set. ``fill_ready_o`` is low
in that one cycle, and ``merge_done_o`` follows one cycle later.

A write that arrives with the hold up (a replay, which does not go through
the picker) simply takes its slot, and the merge waits for the next cycle.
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

With one merge arriving every cycle, a merge stays parked for about WL
cycles, so the staging RAM holds up to WL lines. Its 32 lines cover WL = 31
with one line to spare for replayed writes that take a held slot. An
assertion fails on overflow.

Read data path
--------------

Ports
~~~~~

================== ====== ====================================================
Port               Dir    Meaning
================== ====== ====================================================
``col_issue_i``    in     reads on the PHY now, with their tags
``timing_i``       in     ``rl`` and ``phy_rd_delay`` are used
``phy_rdata_i``    in     read data, check bits and beat-group parity
``rob_wr_o``       out    decoded line of a ``DEST_AXI`` read
``merge_data_o``   out    decoded line of a ``DEST_MERGE`` or ``DEST_SCRUB``
                          read
``rd_done_o``      out    result of every read, for the scheduler
``err_event_o``    out    error log events, aligned with ``rd_done_o``
================== ====== ====================================================

Every output is combinational from the decoder's output register through a
few gates.

Tag line and capture
~~~~~~~~~~~~~~~~~~~~

The data of a read on the PHY in cycle C arrives in cycle C + RL +
PHY_RD_DELAY (D below). The tag of the read enters a 39-stage delay line at
stage D at the end of C and moves one stage per cycle, so it reaches stage 0
in C+D+1, the cycle in which the data sits in the capture register. A read
tag is never matched by order. If the tag is at stage 0 and no data was
captured, the beat is missing.

==================== ======================================================
Cycle                Read on the PHY in C, D = RL + PHY_RD_DELAY
==================== ======================================================
C+D                  data on ``phy_rdata_i``
C+D+1                capture register, tag at stage 0, parity check and
                     syndromes
C+D+2                zero check, fast path select
C+D+3                ``rob_wr_o``, ``merge_data_o``, ``rd_done_o`` (clean
                     line), or C+D+7 through the correction pipeline
==================== ======================================================

So the read path adds three cycles to an idle read (capture, parity and
syndrome, fast path select), and a corrected line four more. Missing data is
zeroed at capture, so it reaches the decoder as a clean line.

Outcome
~~~~~~~

The parity check compares the four ``par`` bits with the parity of the
received beat groups. Every line goes through the decoder, including lines
with a link failure, so that ``rd_done_o`` carries at most one result per
cycle in order.

================================================= ================== ==========
Case                                              ``rd_done``        Data out
================================================= ================== ==========
parity mismatch or missing beat, not the last try ``RD_LINK_FAIL``   none
missing beat on the last try                      ``RD_POISON``      poison
either codeword uncorrectable                     ``RD_POISON``      poison
either codeword corrected                         ``RD_CORRECTED``   corrected
both codewords clean                              ``RD_CLEAN``       as read
================================================= ================== ==========

On the last try the parity is not checked, so a line with only a parity
error passes as ECC decides. Data out is ``rob_wr_o`` for ``DEST_AXI`` and
``merge_data_o`` otherwise, with ``scrub`` set for ``DEST_SCRUB`` and
``corrected`` set for a corrected line.

============================ ==============================================
``err_event_o`` field        Set for
============================ ==============================================
``corrected``                a corrected ``DEST_AXI`` or ``DEST_MERGE`` line
``scrub_corrected``          a corrected ``DEST_SCRUB`` line
``uncorrectable``            a poisoned ``DEST_AXI`` or ``DEST_SCRUB`` line
``merge_uncorrectable``      a poisoned ``DEST_MERGE`` line
``link_retry``               every ``RD_LINK_FAIL``
``link_exhausted``           a last try with a parity mismatch or a missing
                             beat
``symbols``                  the corrected symbols of a corrected line
``line``                     zero, see below
============================ ==============================================

The read tag carries no line address, so ``err_event_o.line`` is zero here.
The event is aligned with ``rd_done_o``, and the channel fills the line in
from the read entry that ``rd_done_o.entry`` names.

Conditions on the neighbours
----------------------------

- ``col_issue_i`` must carry only reads that have a queue entry. Alignment
  reads of the PHY sequencer must not appear on it, or their data would be
  reported as a read result.
- RL, PHY_RD_DELAY and WL may change only while no read or write is in
  flight, which the register lock guarantees.
- WL must be at least 2. With WL = 2 the buffer read address comes
  combinationally from ``col_now_i``, a long path from the picker. The test
  timing set uses WL = 3.

Verification
------------

``make -C dv/unit/ecc run-data`` runs ``ilo_datapath_tb``: both paths in a
loop through a small stack model with a reference copy of every line. Eight
concurrent workers issue full writes, partial writes, scrubs and reads on 12
lines, with cell errors (one or two symbols), link parity errors and missing
beats on reads, link retries up to the last try, and 10 % of writes ignoring
the hold as a replay would. It checks every status, data word, merge result,
poison flag and event bit, that every read result comes 3 or 7 cycles after
its data, and the write data on the PHY (timing, parity, and codeword
property with its own GF arithmetic), for the timing sets
(WL, RL, PHY_RD_DELAY) = (3, 8, 0), (2, 2, 0), (31, 31, 7), (20, 5, 3) and
(9, 14, 1), 296 operations each.
