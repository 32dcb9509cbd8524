AXI front end
=============

The front end turns the AXI4 bursts of one port into 64-byte line requests
and hands them to the scheduler through a single enqueue port, one request
per cycle. On the way back it holds read lines in a reorder buffer until
their AXI ID may send them, and it answers writes with B as soon as their
data sits in the write buffer. There is one front end per pseudo-channel.

================ ===========================================================
Module           Job
================ ===========================================================
``ilo_axi_wr``   AW, W and B. Walks each burst beat by beat, merges the
                 beats of a line visit into one write line, queues B in AW
                 order.
``ilo_axi_rd``   AR and R. The AR register splits each burst into line
                 visits and sends one read line per visit.
``ilo_rob``      Reorder buffer inside ``ilo_axi_rd`` with the slot free
                 list, slot state, line RAM, per-ID chains and the R channel.
``ilo_enq``      Arbiter of scrub, read and write lines into the enqueue
                 port, with the write buffer fill.
``ilo_addr_map`` Line address to stack ID, bank group, bank, row and column.
================ ===========================================================

Line visits
-----------

The bus is 512 bits wide, so a full-size beat is exactly one line. A burst
is cut into line visits, and a new visit starts whenever a beat's line
differs from the line of the previous beat of the same burst. Every visit
becomes one line request. A full-size INCR burst of four beats is four
visits. A narrow INCR burst makes one visit per line it touches. A FIXED
burst is always one visit.

A narrow WRAP burst can come back to the line it started in, and it then
gets a second visit. For example a 64-bit master that reads 16 beats WRAP
from address 72 (a 128-byte window) makes three visits: line 1 with beats
0 to 6, line 0 with beats 7 to 14 and line 1 again with beat 15. A visit per
line instead would block the ID, because line 1's slot could not finish
before beat 15 while beat 7 needs line 0's slot behind it.

Write path
----------

An accepted AW is described once (ID, address, length, size, type and, for
WRAP, the window mask) and goes into a four-entry queue. When the current
burst is empty or takes its last beat, the next descriptor is loaded from
the queue, or straight from the AW port when the queue is empty. W is
accepted only for a loaded burst, so the first beat of a burst is taken at
the earliest in the cycle after its AW handshake. The beat counter, not
WLAST, ends the burst, and an assertion checks that the two agree.

The address of the next beat is computed as AXI defines it, and the visit
ends on the last beat or when the beat reaches the end of its line (for
INCR, and for WRAP when the window spans more than one line). Only the
carry out of the 6-bit line offset is needed for that, so WREADY does not
wait for an address adder.

The beats of one visit are merged into an accumulator by strobe, later
beats winning, and their strobes are ORed. Strobes outside the byte lanes
of the beat (from the beat's address and size) are ignored, as AXI says
they carry no data. The beat that closes a visit loads the merged line into
the output register, which is the write line request (``wr_line_*``).
Behind it sits a skid entry. A closing beat goes into the output register
when that register is empty or being emptied in the same cycle, and into
the skid entry otherwise, and the skid entry moves up when the output
register empties. W takes a closing beat only while the skid entry is
empty, so WREADY depends on registers alone and never on
``wr_line_ready``. Full-size beats give one line request per cycle and
consecutive bursts follow each other without a gap. When the enqueue
arbiter holds a line back, W takes its next closing beat one cycle after
that line leaves.

B is pushed into a 16-entry queue when the last line of a burst is taken by
the enqueue arbiter. BRESP is OKAY, also for an exclusive access, except
after a fatal error (see Fatal errors). AW is held back while 16 bursts are
open (accepted and not yet answered), so the B queue never overflows.

Read path
---------

The AR register is also the splitter. An accepted AR is stored as its
remaining part: ID, current line, offset in the line (aligned to the beat
size), size, beats left and the WRAP window. The read line request
(``rd_line_*``) is driven from this register, so the first line leaves in
the cycle after the AR handshake. Each time a request is taken, the register
steps to the next visit. The beats of a visit are the beats left in the line
(``(63 - offset) >> size`` plus one) or the beats left in the burst,
whichever is smaller. FIXED bursts and WRAP bursts whose window lies in one
line are a single visit.

An AR that finds the splitter free, or freed by a last visit leaving in the
same cycle, goes straight into it. Otherwise it waits in a one-entry holding
register and moves into the splitter when the last visit ahead of it
leaves. ARREADY is high while the holding register is empty and
``accept_i`` is high, so it depends on registers only and never on
``rd_line_ready``. Single-visit bursts still run at one per cycle, and an
idle AR still gives its first line request in the cycle after the
handshake.

Every visit takes a reorder slot from a free list (``ROB_SLOTS`` entries,
one pop and one push per cycle). The slot number goes to the scheduler with
the request and comes back with the line on ``rob_wr``. The slot keeps the
AXI ID, the beats still to send, whether the visit ends the burst and the
poison flag in flops, and the line itself in an ``ilo_ram_1r1w`` of
``ROB_SLOTS`` x 512 bits. A request is offered only while a slot is free.

Order per ID is kept by a chain. Each ID has a tail register holding its
youngest slot. A new slot records that tail as its predecessor and waits
until the predecessor has sent its last beat. When a slot finishes, a
parallel compare over the slots releases its successor in the same cycle,
so one ID streaming full-size reads loses no cycle between visits.

A slot may send when it holds its line and no longer waits. Each ID has at
most one such slot. Among them one beat per cycle is picked round robin over
the slot index, so a ready slot waits for at most one beat of every other
slot, and beats of different IDs interleave beat by beat. Note that this is
round robin over slots rather than over IDs. An ID whose next slot has a
higher index than the one just served can send twice before another ID
sends once, but no ID is starved. Each beat of a visit carries the
whole line, RLAST is set on the last beat of the visit that ends the burst,
and RRESP is SLVERR on every beat of a poisoned slot (its data is then
zero). The slot returns to the free list when its last beat is read from
the RAM.

A flat pick over 128 slots followed by the slot update does not fit in a
cycle at 400 MHz, so we build the same round robin from registered parts.
The slots are cut into groups of 16 (8 in the small build). Every cycle,
each group picks from the slot state of the next cycle two candidates, its
lowest ready slot and its lowest ready slot above the last winner, and
registers them. The grant then only has to choose a group: the lowest group
with a candidate above the last winner, or else the lowest group with any
candidate. That is exactly the slot the flat round robin would have picked,
and an assertion checks every cycle that the candidates are what a flat
pick over the present state would give. Because the candidates are
picked from the next state, a line returned in cycle C can still be granted
in C+1 and a successor released by a final beat can be granted in the cycle
after it. The line valid of ``rob_wr`` comes late from the decoder, so each
group makes its picks both with and without the returning line and the
valid only selects one of them.

The RAM has a registered read, so a beat picked in cycle T enters the R
output queue at the end of T+1. The output queue has three entries and a
beat is picked only while the queue and the RAM stage hold fewer than three
beats. That keeps one beat per cycle without a path from RREADY into the
picker.

Idle read latency
-----------------

================================= ===================================
Register                          Cycles
================================= ===================================
AR register, request to enqueue   1 (AR handshake in T, enqueue in T+1)
reorder RAM write                 1 (``rob_wr`` valid in C)
reorder RAM read                  1
R output queue                    1 (RVALID in C+3)
================================= ===================================

The front end therefore adds one cycle before the scheduler and three after
the read data path. The unit test measures both figures.

Enqueue arbiter
---------------

The winner goes to the scheduler as a grant (``enq_grant_t``, with the
bits ``rd``, ``wr``, ``scrub`` and ``partial``, the last for a write
without all 64 strobes) in the cycle it wins, and its payload
(``enq_req_t``) follows from a register of ``ilo_enq`` in the next cycle.
The register is loaded every cycle, so the scheduler's payload input sees
flops only. Apart from that register, ``ilo_enq`` is combinational. A
source competes only when the scheduler can
take its kind (``enq_rd_ready``, ``enq_wr_ready``, ``enq_scrub_ready``) and,
for a write, when the write buffer can take the data (``fill_ready``). A
competing scrub request always wins. Otherwise reads and writes take turns
when both compete, and a single competitor goes at once. A write is written
into the buffer entry ``wr_free_entry`` through the fill port in the cycle
it is enqueued. ``full`` is set when all 64 strobes of a write are set.
The line of the winner is decoded by ``ilo_addr_map`` on the way.

``fill_ready`` and the three scheduler readies must not depend on
``fill_valid`` or ``enq_grant``, because the arbiter uses them to decide.

Address map
-----------

From the least significant line-address bit up the fields are bank group
(2 bits), column (4), bank (2), stack ID (2 in the large build, none in the
small one) and row (15). With bank hashing on, the bank is XORed with row
bits 1:0 and the bank group with row bits 3:2. Line-address bits above the
mapped capacity are dropped, so the small build aliases. Both write and read
paths cut the AXI address at ``ADDR_W`` before it leaves them.

For example, with hashing off in the large build, AXI address 0x0001_2345
is line 0x48d, which is bank group 1, column 3, bank 2, stack ID 0 and
row 1. With hashing on, the same line goes to bank 3 and bank group 1.

Fatal errors
------------

``fatal_i`` is the retry engine's fatal state, which holds until reset.
From its first cycle the front end enqueues nothing more from AXI, but it
still answers every AW and AR that it had accepted, each exactly once.
``accept_i`` is low at the same time, so no new AW or AR is taken.

On the read side every slot still waiting for its line is marked filled and
poisoned, so it sends SLVERR beats, and ``rob_wr`` is ignored. Visits of an
AR already in the splitter or the holding register still take slots, which
are answered the same way in per-ID order, but are not offered to the
scheduler.

On the write side WREADY stays open for every burst that was accepted. The
output register no longer makes a request and is emptied every cycle, with
the skid entry moving up behind it, so W flows at one beat per cycle from
the second cycle of the fatal error. In the first cycle a closing beat may
wait for the skid entry. A burst whose last
line was taken by the enqueue arbiter before the fatal error keeps its OKAY
B, and that includes a B already waiting in the B queue. Every other burst
gets one B with SLVERR once its last beat is taken, in AW order behind the
B already queued. For example, with a burst of 16 full-size beats of which
13 were taken when the PC turned fatal, the first lines may or may not have
been written, the last three beats are taken and dropped, and the B is
SLVERR.

A line request that is waiting when ``fatal_i`` rises is withdrawn in that
cycle (``rd_line_valid_o`` and ``wr_line_valid_o`` are gated with
``fatal_i``). This is the one exception to the hold rule of the line
requests, and the assertions of both sides allow it.

Parameters
----------

============= ======= ===================================================
Parameter     Default Meaning
============= ======= ===================================================
``ADDR_W``    31      AXI address bits used (29 in the small build)
``ROB_SLOTS`` 128     reorder slots (32 in the small build)
``AW_DEPTH``  4       AW descriptor queue of ``ilo_axi_wr``
``B_DEPTH``   16      B queue, also the limit of open write bursts
``NUM_SID``   4       stack IDs, for ``ilo_enq`` and ``ilo_addr_map``
============= ======= ===================================================

Ports
-----

Besides the AXI channels (``axi_ax_t``, ``axi_w_t``, ``axi_b_t``,
``axi_r_t``) the modules have these ports.

=================== ====== ====================================================
Port                Module Meaning
=================== ====== ====================================================
``accept_i``        wr, rd low keeps AWREADY and ARREADY low
``fatal_i``         wr, rd the PC is fatal: nothing more is enqueued, open
                           reads get SLVERR, open writes take their W and get
                           SLVERR unless enqueued in full
``fatal_i``         enq    the same, for the line request assertions only
``idle_o``          wr, rd no burst open (wr), no burst or slot in use (rd)
``wr_line_*``       wr     write line request (valid, ready, addr, data, strb)
``rd_line_*``       rd     read line request (valid, ready, addr, rob)
``rob_wr_i``        rd     line data for a slot from the read data path
``scrub_*``         enq    scrub request (valid, ready, line)
``enq_*``           enq    enqueue grant and payload, and the three readies of
                           the scheduler
``wr_free_entry_i`` enq    write entry that the next write enqueue takes
``fill_*``          enq    write buffer fill (valid, ready, entry, data, strb)
``bank_hash_i``     enq    bank XOR hashing (``sched_cfg_t.bank_hash``)
=================== ====== ====================================================

The ``wr_line_*`` and ``rd_line_*`` ports of ``ilo_enq`` are the same
signals seen from the other side.

Assertions
----------

Every handshake carries ``ILO_ASSERT_HANDSHAKE`` (AW, W, B, AR, R and the
scrub port). The two line requests carry the same hold and stability check
with the fatal withdrawal allowed, and no line request is valid while
``fatal_i`` is high. The front end also checks the master's side of
AXI (size at most 64 bytes, no reserved burst type, legal WRAP length and
alignment, WLAST on the counted last beat). The reorder buffer checks that a
slot is never allocated twice, that data only arrives for an open slot that
has none yet, that no beat comes from a free or waiting slot, that busy and
free slots add up to ``ROB_SLOTS``, that every chain link points to an open
slot of the same ID, that each ID has at most one slot able to send, and
that the registered candidates of every group are the picks of a flat round
robin over the present slot state. The
write side checks that the open-burst count matches the bursts it holds and
that a visit never spans two lines or ends inside one. The AR holding
register is full only behind a busy splitter, and the skid entry only behind
a full output register. The arbiter checks
the priority and the turn taking.

Implementation cost
-------------------

The figures come from unit synthesis of the large build at 2,500 ps, slow
corner, before placement. Each line is ``make synth-unit UNIT=<unit>
UNIT_BUILD=large UNIT_G=``, which gives both units their default parameters
(the large build, 128 reorder slots and 99 + 49 hazard entries). The unit run
puts the 40 % input and output budgets on the unit's own ports, so the
register-to-register slack is the figure that carries over into the block.
Area is the sum of the cell areas in square micrometres.

============== =========================== ====== ===== ===== ========== ==========
Unit           RTL                         Cells  Flops Area  Reg to reg Worst
                                                              slack (ps) slack (ps)
============== =========================== ====== ===== ===== ========== ==========
``ilo_axi_rd`` flat beat grant             34,225 6,516 5,062 -232.7     -232.7
``ilo_axi_rd`` grouped beat grant          35,059 6,788 5,316 +1,069.1   +74.9
``ilo_hazard`` every register reset        37,236 5,229 5,095 +1,738.3   -1.8
``ilo_hazard`` lines and links not reset   36,584 5,229 4,990 +1,769.9   +0.8
============== =========================== ====== ===== ===== ========== ==========

With the flat grant the pick over 128 slots took about 1.6 ns and a chain of
17 buffers then drove the granted slot to the slot state, which failed on 875
endpoints. The grouped grant costs 272 flops (two candidates and two valid
bits per group) and the second set of picks for the late line valid. Its
worst register path runs from the R output queue count through ``issue``
and its fan-out to the slot state, and the worst path of the unit is
``fatal_i`` to ``rd_line_valid_o``, port to port, where ``fatal_i`` is a
register in the block. ``ilo_axi_wr`` now has the same gate on
``wr_line_valid_o``, and it has not been synthesized again with it. The idle read latency and the order of the beats are
unchanged (``perf_latency`` median 24 and worst 26 cycles, ``perf_stream``
100.0 %, both in ``make test``).

The hazard chains are mostly storage and compare that every rule needs. To
see where the cells go we mapped copies with one part removed at a time with
plain Yosys ``synth`` and generic gates (no make target runs this), against
37,271 generic cells for the whole unit. The line compare at enqueue is
about 12,600 cells (the copy compared one bit), the release of blocked
entries with the link registers about 11,600 (the copy never released), the
two line lookups for the error log about 6,200, and the line, tail and
blocked registers most of the rest. The release compares every link with
the three retirement ports, but a successor pointer would need two per
entry, because a partial write and its merge read both follow the same
predecessor, so we kept it. The lookups feed the error log through ports
of the unit, and the stored line serves them and the compare. The only cut we made is that the lines and links lost their
reset, which saves 652 cells and 2 % of the area.

Unit test
---------

``dv/unit/fe`` drives ``ilo_axi_wr``, ``ilo_axi_rd`` and ``ilo_enq``
together. The testbench computes beat addresses and byte lanes from the AXI
rules itself, merges the expected write lines, and plays the scheduler with
random readies and a read data path that returns each line a random 2 to 12
cycles after its enqueue, in any order, with content derived from the line
address (some lines poisoned). It checks every write line (address, strobes,
data under the strobes, ``full``), the fill entry, every read visit, the
address map (its own decoding), B order and that B comes only after the
last line of its burst, and for R the per-ID order, data, RLAST and RRESP.
It also checks that W never passes its AW, that no slot is handed out again
before its line came back, that scrub always wins, and that R beats of
different IDs did interleave.

The directed parts are the WRAP revisit above, every burst type full and
narrow (including a 256-beat FIXED read), one line per cycle for full-size
writes and reads and one R beat per cycle, the idle latency figures above,
one ID reading at every spacing (so that a slot is allocated in the cycle
its predecessor finishes), R held off until the reorder buffer is full, a
fatal error with reads and writes outstanding, and a reset under traffic
followed by traffic. In the fatal part W is offered in 30 % of cycles and
the enqueue port is ready in half of them, and the error comes 60 to 120
cycles after the writes start. The testbench then checks that nothing more
is enqueued, that every beat of every accepted burst is taken, and that
each accepted burst gets one B, OKAY exactly when all of its lines were
enqueued before the error. A random part runs 300 bursts each way of every type and size on
four IDs with random valid gaps, backpressure and scrub requests.

.. code-block:: sh

   make -C dv/unit/fe             # large and small parameters
   make -C dv/unit/fe small SEED=7

The run prints ``PASS`` or ``FAIL``. Lint is ``verilator --lint-only -Wall``
and ``slang`` on every module with the large and small parameters.
