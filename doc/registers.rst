The register block is an APB4 slave with 32-bit data and a 12-bit byte
address. Registers are 32 bits wide at word-aligned offsets, and the two low
address bits are ignored. Nearly every access completes without wait states:
``pready`` is high in the access phase, and the read data and ``pslverr`` are
valid in that cycle. The one exception is a locked write while
``CTRL.ENABLE`` is clear, which may be held with ``pready`` low for a bounded
time (see Locked registers). The address is decoded and the read word is
taken in the setup phase, so a read returns the value the register held in
that cycle, and no path runs from ``paddr`` to the response. An access phase
with no setup phase before it (one that a master carries across a reset)
gets one cycle of ``pready`` low while the decode is taken. The reset passes a
two-stage synchronizer, so ``pready`` is low while ``rst_ni`` is low and in the
first two cycles after it rises, and no transfer is taken in reset. A setup
phase in the cycle in which ``rst_ni`` rises gets two wait states, one in the
first cycle after it gets one, and one in the second cycle completes normally.
``pprot`` is ignored.

A write honours ``pstrb``. Byte lanes whose strobe is low keep their value,
and in a W1C or W1S register they write zeros. Reserved bits read as zero and
ignore writes.

APB access
~~~~~~~~~~

======== =====================================================================
Access   Meaning
======== =====================================================================
RO       read-only
RW       read-write
RWL      read-write, locked (see Locked registers)
RWA      read-write with an action: a write starts an action, and a read
         shows the state the action works on, not the written value
W1C      read, write one to clear
W1S      read, write one to set; the hardware clears the bit when done
WC       read-only value that any write clears to zero, whatever the data
======== =====================================================================

An access is answered with ``pslverr`` high, and changes nothing, in these
cases:

- The address is not in the map (including per-PC blocks of PCs that the
  build does not have).
- A write to a register that has no writable field (access RO only).
- A locked write that is refused under the rules below.

A read never fails at a mapped address.

Locked registers
~~~~~~~~~~~~~~~~

Three kinds of write need the lock, and are called locked writes here:

- a write to an RWL register (``MRW_ARG``, ``TIMING0`` to ``TIMING5``,
  ``LATENCY``, ``PHY_RD_DELAY`` and ``MR_TABLE0`` to ``MR_TABLE3``),
- a write to ``CTRL`` that changes ``BANK_HASH`` or ``REF_MODE``,
- a write to ``CMD`` that sets a request bit.

The lock keeps read latency fixed while reads are in flight, because a read
latency that changes under a read would deliver its data on the wrong tag. A
locked write takes effect only while ``STATUS.QUIESCED`` is set.
``STATUS.QUIESCED`` is set when ``CTRL.ENABLE`` is clear, every PC reports
idle (no read or write in flight and its command window empty), no ``CMD``
request is pending and the sequencer is not running a command sequence.

Note that ``QUIESCED`` drops for a few cycles after every refresh even on an
idle channel, because a refresh stays in the command window until its alert
horizon has passed. So the block does not ask software to catch a quiesced
cycle. A locked write is handled by the first rule that applies:

#. ``CTRL.ENABLE`` is set: ``pslverr``, without wait states.
#. A ``CMD`` request is pending or ``STATUS.SEQ_BUSY`` is set (which includes
   initialization): ``pslverr``, without wait states.
#. ``STATUS.QUIESCED`` is set: the write is performed without wait states.
#. Otherwise the access is held with ``pready`` low. From its second access
   cycle on, the refresh managers issue no refresh that can wait. A refresh
   can wait when it is not urgent, or when its bank (in all-bank mode, the
   PC) owes no more than ``REF_POSTPONE`` refreshes and its next tick is at
   least ``NUM_BANKS / 4`` ticks of the per-bank rotation away (in all-bank
   mode, at least ``T_REFI / 4`` cycles). The write is performed, with ``pready`` high and
   ``pslverr`` low, in the first of access cycles 1 to 257 in which
   ``QUIESCED`` is set. Otherwise the 257th access cycle ends the access with
   ``pslverr`` and changes nothing.

With ``CTRL.ENABLE`` clear, no AXI transaction outstanding on any port
(every B and every last R beat received), no ``CMD`` request pending, the
sequencer idle and no error recovery under way, a locked write is refused
only behind a backlog of refreshes: some bank (in all-bank mode, the PC)
owes more than ``REF_POSTPONE`` refreshes at the first access cycle, or owes
``REF_POSTPONE`` with its next tick fewer than ``NUM_BANKS / 4`` ticks
away. Only something that held refreshes back leaves such a backlog (a
training request, a sequencer operation or an error recovery). Each of its
refreshes keeps ``QUIESCED`` clear for ``max(ALERT_LAT, WPE_LAT) + 2``
cycles, so where per-bank refreshes come closer together than that the
whole hold can pass. An idle channel pays the backlog within ``T_REFI``, so
software writes again after that. Writes are posted, so the write queues can still hold writes after
the last B, among them partial writes with their merge reads, and a locked
write waits for them too. Once ``QUIESCED`` has been seen set after
``CTRL.ENABLE`` was cleared, the wait is only what
the refreshes already in the command windows need to pass their horizon,
which is at most ``max(ALERT_LAT, WPE_LAT) + 4`` cycles of ``pready`` low
(10 with the test timing set). The worst case is a refresh granted in the
first access cycle, which is on the PHY one cycle later and leaves the
window ``max(ALERT_LAT, WPE_LAT) + 2`` cycles after that. Two things can
lengthen the wait: a refresh that cannot wait issued during the wait adds the same
amount again, and a scrub read that the channel took before ``CTRL.ENABLE``
was cleared must finish first. Without link or command errors a scrub
finishes in well under 256 cycles, even behind a per-bank refresh of its
bank.

To change timing, latency or mode-register values, software waits for
``STATUS.INIT_DONE``, clears ``CTRL.ENABLE``, waits until its own AXI
transactions have completed, writes the registers and sets ``CTRL.ENABLE``
again. The timing, latency and mode-register values used at initialization
are the reset values, because the sequencer is busy until it ends.

Register map
~~~~~~~~~~~~

The common registers are at the bottom of the map. Each PC has an error-log
block of 128 bytes at ``0x100 + 0x80 * PC``. The reset values are the test
timing set. Where the two builds differ both values are given.

========== ======================== ====== ================================
Offset     Name                     Access Reset (large / small)
========== ======================== ====== ================================
0x000      ``ID``                   RO     0x494C4F48
0x004      ``VERSION``              RO     0x00420100 / 0x00110100
0x008      ``CTRL``                 RW     0x00000883
0x00C      ``STATUS``               RO     see below
0x010      ``CMD``                  W1S    0x00000000
0x014      ``MRW_ARG``              RWL    0x00030000 / 0x00010000
0x018      ``INIT_SETTLE``          RW     0x00000100
0x020      ``TIMING0``              RWL    0x140E0606
0x024      ``TIMING1``              RWL    0x02010A02
0x028      ``TIMING2``              RWL    0x05080302
0x02C      ``TIMING3``              RWL    0x04400607
0x030      ``TIMING4``              RWL    0x0006008C
0x034      ``TIMING5``              RWL    0x00000618
0x038      ``LATENCY``              RWL    0x06060308
0x03C      ``PHY_RD_DELAY``         RWL    0x00000000
0x040      ``SCHED0``               RW     0x00201020 / 0x0020060C
0x044      ``SCHED1``               RW     0x02000100
0x048      ``SCHED2``               RW     0x00000100
0x050      ``MR_TABLE0``            RWL    0x00000000
0x054      ``MR_TABLE1``            RWL    0x00000000
0x058      ``MR_TABLE2``            RWL    0x00000000
0x05C      ``MR_TABLE3``            RWL    0x01000000
0x060      ``SCRUB_CTRL``           RW     0x00000000
0x064      ``SCRUB_RATE``           RW     0x00001000
0x070      ``INT_STATUS``           W1C    0x00000000
0x074      ``INT_ENABLE``           RW     0x00000000
0x100      ``PC0_*``                       error-log block of PC 0
0x180      ``PC1_*``                       error-log block of PC 1 (large)
========== ======================== ====== ================================

Every other address returns ``pslverr``.

Identification
~~~~~~~~~~~~~~

``ID`` (0x000) reads 0x494C4F48 (the ASCII characters ``ILOH``).

``VERSION`` (0x004):

====== ============ ====== ============= =================================
Bits   Field        Access Reset         Meaning
====== ============ ====== ============= =================================
7:0    ``MINOR``    RO     0             minor revision
15:8   ``MAJOR``    RO     1             major revision
19:16  ``NUM_PC``   RO     2 / 1         pseudo-channels in this build
23:20  ``NUM_SID``  RO     4 / 1         stack IDs per PC in this build
====== ============ ====== ============= =================================

Control and status
~~~~~~~~~~~~~~~~~~

``CTRL`` (0x008) holds the controls shared by every PC:

====== ================ ====== ===== =======================================
Bits   Field            Access Reset Meaning
====== ================ ====== ===== =======================================
0      ``ENABLE``       RW     1     accept AXI work; clear to quiesce
1      ``REF_ENABLE``   RW     1     issue refreshes
2      ``REF_MODE``     RW     0     0 per-bank refresh, 1 all-bank refresh
3      ``BANK_HASH``    RW     0     XOR bank and bank group with row bits
7:4    ``REF_POSTPONE`` RW     8     refreshes a bank may postpone (1 to 8)
11:8   ``ALERT_FATAL``  RW     8     consecutive alerts without a completed
                                     replay that make a PC fatal, 0 turns
                                     the limit off
====== ================ ====== ===== =======================================

A write that changes ``REF_MODE`` or ``BANK_HASH`` is a locked write,
because these fields change how lines map to banks and how refresh debt is
counted. When it is refused, the whole write is refused, so ``ENABLE`` does
not change either. A write that leaves them unchanged is never locked.
``REF_POSTPONE`` written as 0 is stored as 1, and above 8 as 8. A limit of 0
would leave no room for the phase between the per-bank rotation and the
stack's own count. Clearing
``ENABLE`` stops new AXI requests from being accepted. Requests already
accepted are completed. While ``REF_ENABLE`` is clear, no refresh is issued
or counted, and the stack's refresh rule is left to software.

``STATUS`` (0x00C) is read-only:

====== ===================== ====== =================================================
Bits   Field                 Access Meaning
====== ===================== ====== =================================================
0      ``INIT_DONE``         RO     initialization has finished; stays set until reset
1      ``QUIESCED``          RO     locked registers may be written (see above)
2      ``SEQ_BUSY``          RO     the sequencer owns the command bus of some PC
3      ``TRAIN_BUSY``        RO     a retraining is in progress
4      ``TRAIN_TIMEOUT``     RO     the last training request timed out
5      ``ALIGN_FAIL``        RO     the last read-data alignment failed
6      ``SEQ_TIMEOUT``       RO     the last sequencer operation was abandoned
9:8    ``FATAL``             RO     bit ``p``: PC ``p`` is in the fatal state
13:12  ``ERROR_UNHANDLED``   RO     bit ``p``: set, with ``FATAL``, by the alert that
                                    makes PC ``p`` fatal
17:16  ``IDLE``              RO     bit ``p``: PC ``p`` has no read or write in
                                    flight and an empty command window
====== ===================== ====== =================================================

Bits of PCs that the build does not have read as zero. An alert or
write-parity error when nothing was sent that it could blame is outside the
stack protocol and is forbidden input. Out of reset
``STATUS`` reads 0x00030004 on the large build once the channels report idle
(``SEQ_BUSY`` set, ``INIT_DONE`` clear).

Sequencer commands
~~~~~~~~~~~~~~~~~~

``CMD`` (0x010) starts a sequencer operation:

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
0      ``MRW``      W1S    0     write ``MRW_ARG.DATA`` to mode register
                                 ``MRW_ARG.ADDR`` on the PCs in ``MRW_ARG.PC_MASK``
1      ``RETRAIN``  W1S    0     run the training handshake
====== ============ ====== ===== ==============================================

A request bit reads 1 from the write until the sequencer has finished the
operation. Writing 1 to either bit is a locked write, and a pending request
keeps ``QUIESCED`` clear and refuses the next one, so only one request can
be started at a time. If one write sets both bits, the
mode-register write runs first and the retraining second. Writing 0 has no
effect.

``MRW_ARG`` (0x014):

====== ============= ====== ========== ======================================
Bits   Field         Access Reset      Meaning
====== ============= ====== ========== ======================================
3:0    ``ADDR``      RWL    0          mode register number
15:8   ``DATA``      RWL    0          mode register value
17:16  ``PC_MASK``   RWL    all PCs    bit ``p``: write on PC ``p``
====== ============= ====== ========== ======================================

With no PC in ``PC_MASK`` the operation sends nothing and ends with
``MRW_DONE``. A single mode-register write does not change ``MR_TABLE``. A
reset returns ``MR_TABLE`` to its reset values, which initialization then
writes. When a
mode register changes the device read or write latency, software changes
``LATENCY`` to match before setting ``CTRL.ENABLE``.

``INIT_SETTLE`` (0x018):

====== ============ ====== ===== ===========================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ===========================================
15:0   ``CYCLES``   RW     256   wait after PHY initialization, in cycles
====== ============ ====== ===== ===========================================

The value is taken when the settle wait starts. Because a reset also resets
this register, initialization after reset normally uses the reset value,
which covers ``t_rfc_ab`` and ``t_rc`` of the test timing set. A write that
lands before ``phy_init_done_i`` is seen does shorten or lengthen the wait.

Timing and latency
~~~~~~~~~~~~~~~~~~

Every field is in controller cycles. Each one is a field of ``timing_cfg_t``
of the same name, and its meaning is given with the stack rules.

========== ====== ================ ===== =====
Register   Bits   Field            Reset Width
========== ====== ================ ===== =====
TIMING0    7:0    ``T_RCD``        6     8
TIMING0    15:8   ``T_RP``         6     8
TIMING0    23:16  ``T_RAS``        14    8
TIMING0    31:24  ``T_RC``         20    8
TIMING1    7:0    ``T_RTP``        2     8
TIMING1    15:8   ``T_WR``         10    8
TIMING1    23:16  ``T_CCD_S``      1     8
TIMING1    31:24  ``T_CCD_L``      2     8
TIMING2    7:0    ``T_RRD_S``      2     8
TIMING2    15:8   ``T_RRD_L``      3     8
TIMING2    23:16  ``T_FAW``        8     8
TIMING2    31:24  ``T_WTR_S``      5     8
TIMING3    7:0    ``T_WTR_L``      7     8
TIMING3    15:8   ``T_RTW``        6     8
TIMING3    23:16  ``T_RFC_PB``     64    8
TIMING3    31:24  ``T_RREFD``      4     8
TIMING4    9:0    ``T_RFC_AB``     140   10
TIMING4    23:16  ``T_MRD``        6     8
TIMING5    15:0   ``T_REFI``       1560  16
LATENCY    4:0    ``RL``           8     5
LATENCY    12:8   ``WL``           3     5
LATENCY    20:16  ``ALERT_LAT``    6     5
LATENCY    28:24  ``WPE_LAT``      6     5
========== ====== ================ ===== =====

All of these registers are RWL. A new value applies to spacings that start
after the write, and a spacing already running keeps the value it started
with. The hardware does not check the values. ``RL`` and ``WL`` must be 2 to
31, and every spacing at least 1, in any combination (``T_RAS`` below
``T_RCD``, for example).

``T_REFI`` has a floor below which refresh cannot keep up, and smaller values
are forbidden. In per-bank mode a bank comes due every ``T_REFI >>
log2(banks)`` cycles, and the rotation takes the 16 banks of one stack ID in a
row, whose REFPBs must be ``T_RREFD`` apart. The controller also requests at
most one refresh every three cycles. That interval must therefore be longer
than both ``T_RREFD`` and 3, so with the test timing set ``T_REFI`` is at
least 80 on the small build (16 banks) and 320 on the large build (64 banks).
In all-bank mode a REFAB holds the PC for ``T_RFC_AB``, so ``T_REFI`` must be
longer than ``T_RFC_AB``, at least 141 with the test timing set.

``PHY_RD_DELAY`` (0x03C):

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
2:0    ``DELAY``    RWL    0     extra read delay of the PHY, added to ``RL``
====== ============ ====== ===== ==============================================

Read-data alignment writes the measured delay here at the end of
initialization and of a retraining. Software may also write it while
quiesced.

Scheduler
~~~~~~~~~

These registers may be written at any time and take effect in the next
cycle.

========== ====== ==================== ================ =====================================
Register   Bits   Field                Reset            Meaning
========== ====== ==================== ================ =====================================
SCHED0     6:0    ``WR_HI_MARK``       32 / 12          queued writes that start a write drain
SCHED0     14:8   ``WR_LO_MARK``       16 / 6           queued writes that end it
SCHED0     23:16  ``IDLE_CLOSE``       32               cycles without a column command
                                                        before an idle bank is precharged
SCHED1     9:0    ``RD_AGE_LIMIT``     256              cycles after which a waiting read
                                                        may precharge a bank with hits
SCHED1     25:16  ``WR_AGE_LIMIT``     512              cycles after which a waiting write
                                                        forces a drain
SCHED2     9:0    ``DRAIN_LIMIT``      256              longest write drain in cycles,
                                                        counted from its first write or
                                                        merge-read command
========== ====== ==================== ================ =====================================

A drain that reaches ``DRAIN_LIMIT`` while an AXI read is ready gives reads
a turn of the same length, counted from the turn's first read, and an aged
write forces the next drain when that turn ends. An aged request claims its
bank only while its own class holds the drain or read turn. A drain or read
turn that has issued nothing after
``max(t_rtw, t_wtr_l) + WL + t_wr + t_rc + t_rcd + 8`` cycles (at most
1,023) with the other side waiting ends as if it had used its length. Cycles
of an all-bank refresh do not count, nor do cycles in which every ready
request of the drain or turn waits for a refresh of its bank (the bank is
closed and owes or is taking a per-bank refresh, or a refresh has claimed
it). In those the other side may use the bus until one of the requests can
go, and an aged request keeps its claim meanwhile. A drain that stops with no
write ready keeps its count until an AXI read issues. A ``DRAIN_LIMIT`` of 0
turns these limits off. An ``IDLE_CLOSE`` of 0 closes an idle bank as soon
as the rules allow, and an age limit of 0 ages a request at once.

Mode-register table
~~~~~~~~~~~~~~~~~~~

``MR_TABLE0`` to ``MR_TABLE3`` (0x050 to 0x05C, RWL) hold the 16 mode-register
values that the sequencer writes at initialization. Mode register ``n`` is
byte ``n mod 4`` (bits ``8(n mod 4)+7:8(n mod 4)``) of ``MR_TABLE(n div 4)``.
Every entry resets to 0x00 except mode register 15, which resets to
``MR_CLEAR_DATA`` (0x01). Mode register 15 is the error-clearing register, so
writing 0x01 there at the end of initialization is one more clearing write and
harmless.

Patrol scrubber
~~~~~~~~~~~~~~~

Each PC has its own patrol scrubber. It reads every line of the PC in turn,
so that a cell error is corrected before a second error joins it in the same
codeword. The walk starts at line 0 after reset and goes up one line address
at a time (the line address is the AXI address shifted right by six) to the
last line of the PC, 2^25 - 1 in the large build and 2^23 - 1 in the small
one, and then starts again at 0. Because the bank group sits in the lowest
line bits, consecutive scrubs rotate over the bank groups. ``BANK_HASH``
changes which bank a line lands in, not the walk.

``SCRUB_CTRL`` (0x060):

====== ============ ====== ===== =============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== =============================================
0      ``ENABLE``   RW     0     patrol scrubbing on every PC
====== ============ ====== ===== =============================================

``SCRUB_RATE`` (0x064):

====== ============ ====== ====== ============================================
Bits   Field        Access Reset  Meaning
====== ============ ====== ====== ============================================
23:0   ``INTERVAL`` RW     4096   cycles between two scrub requests of one PC
====== ============ ====== ====== ============================================

A scrubber runs while ``SCRUB_CTRL.ENABLE``, ``CTRL.ENABLE`` and
``STATUS.INIT_DONE`` are set and its PC is not fatal. It starts running in the
cycle after the write that sets ``ENABLE``. Its first request comes
``INTERVAL`` cycles after it starts running, and every later one
``INTERVAL`` cycles after the channel took the one before. An ``INTERVAL``
below 16 counts as 16, so that scrubs never take more than one cycle in 16
of the enqueue port. A new ``INTERVAL`` applies at once to the request being
timed. When the scrubber stops, its timer is cleared and its position kept,
so it resumes with the next line. A request that is already raised when it
stops is still taken by the channel. With the reset value a request comes
every 4096 cycles, so at 400 MHz the large build covers its 2^25 lines once
every 344 s.

The channel takes a scrub request ahead of any waiting AXI line, and the
request needs one read entry and one write entry. AXI reads can never take
the last three read entries and AXI writes the last write entry, so AXI
traffic can only delay a scrub until an entry of its own kind retires, never
block it. On an idle channel the requests are therefore taken exactly
``INTERVAL`` cycles apart, and each shows on the PHY as one read of the line.

The walk order is the order of the requests, which ``SCRUB_POS`` shows. Once
taken, a scrub read is scheduled like any other read, so the reads of
different lines may reach the PHY in another order. For example, with an
``INTERVAL`` of 16 and a per-bank refresh of bank 0 on the PHY just before
line 0 is taken, the read of line 0 waits ``t_rfc_pb`` (64 cycles) while
the reads of lines 1 and 2, in other bank groups, go ahead.

The scrub read is checked like any read (link parity, up to three link
retries, then ECC) and then decides the write:

============== ============================== ================================
Line read      Write to the stack             Logged
============== ============================== ================================
clean          none                           nothing
corrected      the corrected line, encoded    ``CNT_SCRUB_CORRECTED``,
               afresh, as one full-line WR    ``FIRST_CE_*``, interrupt
                                              ``SCRUB_CORRECTED``
uncorrectable  none, the line keeps what the  ``CNT_UNCORRECTABLE``,
               stack holds                    ``FIRST_UE_*``, interrupt
                                              ``UNCORRECTABLE``
============== ============================== ================================

Link retries and a fourth link failure of a scrub read are counted in
``CNT_LINK_RETRY`` and ``CNT_LINK_EXHAUSTED`` like those of any read. A
scrub never changes what an AXI read returns. It takes its place in the
line's order at the enqueue port like a full-line write of the line's own
contents: its read sees every write enqueued before it, and a write
enqueued after it is performed after the scrub's write-back, so a scrub
never overwrites newer data. For example, with a write W1 to line L
enqueued before the scrub S of L and a write W2 after it, the stack ends
with W2's line, and S writes back W1's line only if it had to correct it.
A line that stays uncorrectable keeps answering AXI reads with SLVERR until
a full-line write.

``SCRUB_POS`` in the error-log block of each PC shows the last line whose
request the channel took:

====== ============ ====== ===== =============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== =============================================
24:0   ``LINE``     RO     0     line address of the last scrub request taken
31     ``VALID``    RO     0     a scrub request has been taken since reset
====== ============ ====== ===== =============================================

For example, after reset with ``INTERVAL`` of 100 on an idle channel and the
write that sets ``SCRUB_CTRL.ENABLE`` in cycle 0, the scrubber runs from
cycle 1 and the requests for lines 0 and 1 are taken in cycles 101 and 201.
``SCRUB_POS`` reads 0x80000000 from cycle 102 and 0x80000001 from cycle 202,
and the PHY shows one read of each line.

Interrupts
~~~~~~~~~~

``irq_o`` is a level, high while any status bit is set whose enable bit is
also set. It is registered, so it follows the status one cycle later. Every
status bit is set by its event and stays set until software writes 1 to it.
If an event comes in the cycle of the clearing write, the bit stays set.

``INT_STATUS`` (0x070):

====== ================== ====== =================================================
Bits   Field              Access Meaning
====== ================== ====== =================================================
0      ``INIT_DONE``      W1C    initialization has finished
1      ``MRW_DONE``       W1C    a ``CMD.MRW`` request has finished
2      ``TRAIN_DONE``     W1C    a ``CMD.RETRAIN`` request has finished
3      ``TRAIN_TIMEOUT``  W1C    a training request timed out
4      ``ALIGN_FAIL``     W1C    a read-data alignment failed
5      ``SEQ_TIMEOUT``    W1C    a sequencer command was not granted in time
17:16  ``PC``             RO     bit ``p``: ``PC_INT_STATUS`` of PC ``p`` has a set
                                 bit whose enable is set
====== ================== ====== =================================================

``INT_ENABLE`` (0x074) has an enable bit for each of bits 5:0 of
``INT_STATUS``, resetting to 0. The ``PC`` bits are enabled through
``PC_INT_ENABLE`` alone.

Error log
~~~~~~~~~

Each PC has its own error log, in a block at ``0x100 + 0x80 * PC`` (0x100
for PC 0, 0x180 for PC 1). Offsets below are within the block, and every
other offset of the block answers ``pslverr``. The log takes events from
three sources of its PC: the read data path (one decoded read per cycle at
most), the retry engine and the dead-pin detector. Events of one cycle from
different sources are all logged.

======= ============================ ====== =========== ================================
Offset  Name                         Access Reset       Meaning
======= ============================ ====== =========== ================================
0x00    ``CNT_CORRECTED``            WC     0           AXI or merge reads corrected
0x04    ``CNT_UNCORRECTABLE``        WC     0           AXI or scrub reads uncorrectable
0x08    ``CNT_LINK_RETRY``           WC     0           reads retried after a link
                                                        parity failure
0x0C    ``CNT_WPE_REPLAY``           WC     0           writes resent after a
                                                        write-parity error
0x10    ``CNT_ALERT``                WC     0           command-parity alerts
0x14    ``CNT_LINK_EXHAUSTED``       WC     0           reads that failed link parity
                                                        four times and went to ECC
0x18    ``CNT_SCRUB_CORRECTED``      WC     0           scrub reads written back
                                                        corrected
0x1C    ``CNT_MERGE_UNCORRECTABLE``  WC     0           merge reads that were
                                                        uncorrectable
0x20    ``CNT_FATAL``                WC     0           fatal events
0x24    ``SCRUB_POS``                RO     0           last line taken by the scrubber
0x28    ``CNT_WPE_EXHAUSTED``        WC     0           writes whose third resend
                                                        failed write parity again
0x30    ``FIRST_CE_ADDR``            WC     0           first corrected line
0x34    ``FIRST_CE_SYM0``            RO     0           its symbols, codeword 0 data
0x38    ``FIRST_CE_SYM1``            RO     0           its symbols, codeword 1 data
0x3C    ``FIRST_CE_SYMC``            RO     0           its symbols, check symbols
0x40    ``FIRST_UE_ADDR``            WC     0           first uncorrectable line
0x44    ``FIRST_UE_SYM0``            RO     0           as above for the uncorrectable
0x48    ``FIRST_UE_SYM1``            RO     0           line
0x4C    ``FIRST_UE_SYMC``            RO     0
0x50    ``PC_INT_STATUS``            W1C    0           error interrupt status
0x54    ``PC_INT_ENABLE``            RW     0           error interrupt enables
0x58    ``DEAD_PIN``                 RWA    0x08000000  dead-pin mark and threshold
0x5C    ``FIRST_ALERT``              WC     0           command of the first alert
======= ============================ ====== =========== ================================

Counters
^^^^^^^^

Each counter is 16 bits wide in bits 15:0 and counts one per cycle with its
event. It stops at 0xFFFF and never wraps. Any write clears it, whatever the
data and strobes. A write in the same cycle as an event leaves the counter
at 1. The events are these:

- A read that decodes corrected counts in ``CNT_SCRUB_CORRECTED`` if it is a
  scrub read and in ``CNT_CORRECTED`` otherwise.
- A read that decodes uncorrectable counts in ``CNT_MERGE_UNCORRECTABLE`` if
  it is the merge read of a partial write and in ``CNT_UNCORRECTABLE``
  otherwise (AXI and scrub reads).
- Each link-parity failure that sends a read back for another try counts in
  ``CNT_LINK_RETRY``. The fourth failure, whose data goes to ECC, counts in
  ``CNT_LINK_EXHAUSTED`` and not in ``CNT_LINK_RETRY``. A fourth try with
  missing data returns SLVERR and counts in ``CNT_LINK_EXHAUSTED`` and as
  uncorrectable (``CNT_UNCORRECTABLE``, or ``CNT_MERGE_UNCORRECTABLE`` for a
  merge read).
- Each write-parity error that makes the retry engine resend a write counts
  in ``CNT_WPE_REPLAY``. A write-parity error on the third resend, after
  which the write is confirmed as stored, counts in ``CNT_WPE_EXHAUSTED``
  only. It is never counted in ``CNT_LINK_EXHAUSTED``.
- Each alert counts in ``CNT_ALERT``, and the PC becoming fatal in
  ``CNT_FATAL``.

First-error capture
^^^^^^^^^^^^^^^^^^^

``FIRST_CE_ADDR`` captures the first read that decodes corrected (an AXI,
merge or scrub read) after reset or after it was last cleared, and
``FIRST_UE_ADDR`` the first read that decodes uncorrectable (an AXI, merge or
scrub read). A try that fails link parity and is read again is not captured.

====== ============ ====== ===== ==============================================
Bits   Field        Access Reset Meaning
====== ============ ====== ===== ==============================================
24:0   ``LINE``     WC     0     line address (AXI address shifted right by 6)
31     ``VALID``    WC     0     a line has been captured
====== ============ ====== ===== ==============================================

A write to the address register clears it and its three symbol registers and
arms the capture again. An event in the cycle of that write is captured. The
symbol registers show the symbols that the decoder corrected in the captured
line, and read as zero for an uncorrectable line, whose error positions are
unknown. Bit ``i`` of ``SYM0`` is data symbol ``i`` of codeword 0 (line byte
``i``), bit ``i`` of ``SYM1`` is data symbol ``i`` of codeword 1 (line byte
``32+i``), and in ``SYMC`` bits 3:0 are check symbols 0 to 3 of codeword 0
and bits 11:8 check symbols 0 to 3 of codeword 1. Because symbol ``i`` of a
codeword is pin ``i``, a dead pin shows as the same bit in ``SYM0`` and
``SYM1``.

``FIRST_ALERT`` captures the failing command of the first alert in the same
way (armed by reset and by any write to it, an alert in the cycle of the
write captured):

====== ============== ====== ===== ==========================================
Bits   Field          Access Reset Meaning
====== ============== ====== ===== ==========================================
14:0   ``ROW``        WC     0     row of the failing command
19:16  ``COLUMN``     WC     0     column of the failing command
21:20  ``BANK``       WC     0     bank within the bank group
23:22  ``BANK_GROUP`` WC     0     bank group
25:24  ``SID``        WC     0     stack ID
29:28  ``SLOT``       WC     0     slot named by the alert
31     ``VALID``      WC     0     an alert has been captured
====== ============== ====== ===== ==========================================

The address fields are those of the command that the retry engine finds in
the named slot and cycle. Fields that the command does not carry, such as
the row of a read or every field of a precharge-all, read as zero.

Interrupts of a PC
^^^^^^^^^^^^^^^^^^

``PC_INT_STATUS`` has one bit per counted event, in counter order, and three
more:

====== ========================= ====== ======================================
Bits   Field                     Access Set when
====== ========================= ====== ======================================
0      ``CORRECTED``             W1C    ``CNT_CORRECTED`` counts
1      ``UNCORRECTABLE``         W1C    ``CNT_UNCORRECTABLE`` counts
2      ``LINK_RETRY``            W1C    ``CNT_LINK_RETRY`` counts
3      ``WPE_REPLAY``            W1C    ``CNT_WPE_REPLAY`` counts
4      ``ALERT``                 W1C    ``CNT_ALERT`` counts
5      ``LINK_EXHAUSTED``        W1C    ``CNT_LINK_EXHAUSTED`` counts
6      ``SCRUB_CORRECTED``       W1C    ``CNT_SCRUB_CORRECTED`` counts
7      ``MERGE_UNCORRECTABLE``   W1C    ``CNT_MERGE_UNCORRECTABLE`` counts
8      ``FATAL``                 W1C    ``CNT_FATAL`` counts
9      ``ERROR_UNHANDLED``       W1C    the alert that makes the PC fatal,
                                        with ``FATAL``
10     ``WPE_EXHAUSTED``         W1C    ``CNT_WPE_EXHAUSTED`` counts
11     ``DEAD_PIN``              W1C    the hardware marks a pin dead
====== ========================= ====== ======================================

A bit is set by its event even while its counter is saturated. A software
write to ``DEAD_PIN`` does not set bit 11. ``PC_INT_ENABLE`` has the same
layout, every bit RW and reset to 0. Bits 31:12 of both read as zero.
``INT_STATUS.PC`` bit ``p`` is high while ``PC_INT_STATUS`` and
``PC_INT_ENABLE`` of PC ``p`` have a set bit in common, and it drives
``irq_o`` like the other status bits.

Dead pin
^^^^^^^^

``DEAD_PIN`` (0x58) shows and sets the pin that the PC treats as dead. The
hardware marks a pin by itself, and software may set or clear the mark. What
a mark does, how the detector uses ``THRESHOLD`` and how a write acts on the
mark are specified with the data layout (interface specification, Data
layout, dead pin).

====== ============== ====== ===== =============================================
Bits   Field          Access Reset Meaning
====== ============== ====== ===== =============================================
5:0    ``PIN``        RWA    0     pin of the mark, 0 to 35
8      ``LEVEL``      RWA    0     level the pin is stuck at
16     ``VALID``      RWA    0     a pin is marked
31:24  ``THRESHOLD``  RW     8     pin reads in a row that mark a pin
====== ============== ====== ===== =============================================

A read returns the current mark and the stored ``THRESHOLD``. Byte lanes
whose strobe is low take their value from that read value, so a write of
``THRESHOLD`` alone rewrites the current mark unchanged. A write sets or
clears the mark only when the mark it writes differs from the current one.
The written mark is no mark when ``VALID`` is 0 or ``PIN`` is 36 or more,
and otherwise ``PIN`` at ``LEVEL``. A write acts in its access phase, and a
read shows the written mark from the cycle after it.

PHY sequencer
~~~~~~~~~~~~~

The sequencer drives the PHY control ports and runs four operations:
initialization after reset, a software mode-register write, and a retraining,
which is the training handshake followed by read-data alignment. Its commands
go through the issue stage of each PC and are granted like any other command,
once every stack rule allows them, so refreshes and recovery commands may come
between them. While an operation runs, ``STATUS.SEQ_BUSY`` is set and the
schedulers of both PCs pick nothing. AXI requests accepted in that time wait in
their queues.

Initialization. For ``REF_POSTPONE`` of 8 the sequence after reset is:

#. ``phy_init_start_o`` rises on the third rising edge of ``clk_i`` after
   ``rst_ni`` rises and stays high up to and including the first cycle in which
   ``phy_init_done_i`` is high. It is shared by both PCs.
#. The sequencer waits ``INIT_SETTLE`` cycles. The clearing write of the next
   step is on the PHY no earlier than ``INIT_SETTLE + 3`` cycles after that
   first cycle of ``phy_init_done_i``.
#. On every PC, MRW of 0x01 to mode register 15 (the clearing write).
#. PREA.
#. Nine REFAB (``REF_POSTPONE + 1``, the value of ``CTRL`` when the settle
   wait ends).
#. MRW of mode registers 0 to 15 in order, from ``MR_TABLE``.
#. Read-data alignment as in a retraining (see Retraining, Alignment): ACT of
   row 0 of bank 0, RD of column 0, the measurement, PREA.
#. ``STATUS.INIT_DONE`` and ``INT_STATUS.INIT_DONE`` are set once every PC has
   finished, and the AXI ports open if ``CTRL.ENABLE`` is set. In the same
   cycle the measured delay is written to ``PHY_RD_DELAY`` if every PC
   succeeded and all agree. Otherwise ``PHY_RD_DELAY`` stays 0 and
   ``STATUS.ALIGN_FAIL`` and ``INT_STATUS.ALIGN_FAIL`` are set, and software
   can retrain.

The PCs run these steps independently, and the sequencer waits for the slowest.
Initialization has no training handshake. It assumes that the PHY trained
itself before ``phy_init_done_i`` and measures the read delay that the PHY
then has, 0 to 7, so traffic can start at once with any such delay. The
alignment fails for the same reasons as in a retraining (a delay outside 0 to
7, no data by ``K = RL + 15``, an alert on the PC while the read waits).

Mode-register write. ``CMD.MRW`` sends a PREA and then the MRW on each PC in
``MRW_ARG.PC_MASK``, because an MRW needs every bank closed. A PREA with no
open bank does nothing.

Retraining
^^^^^^^^^^

A retraining (``CMD.RETRAIN``) runs on every PC at once. It has three phases:
quiesce, handshake and alignment.

Quiesce. A new PHY read delay would move the data of a read in flight onto the
tag of another read, which would then return the wrong line as good data. So
no read may be in flight from the training request on. ``CMD.RETRAIN`` is
accepted only while ``STATUS.QUIESCED`` is set, which needs ``CTRL.ENABLE``
clear and no read or write in flight, so a retraining starts with none
outstanding. Software may set ``CTRL.ENABLE`` again as soon as the write to
``CMD`` has completed. New AXI requests are then accepted and queued, but none
of their commands reaches the PHY before the retraining ends. The sequencer
sends a PREA on every PC and then waits until no read is due, that is until
``RL + PHY_RD_DELAY + 2`` cycles have passed since the last RD on the PHY of
any PC, so a read replayed by a recovery is waited for as well.

Handshake. The sequencer then waits for a cycle in which ``phy_train_ack_i``
is low, no PC owes a refresh and no read is due. Refresh runs normally during
this wait, so a refresh that falls due is paid. In that cycle the sequencer
stops the issue stage of every PC, checks the same conditions once more one
cycle later (and goes back to waiting if one fails), and raises
``phy_train_req_o`` in the cycle after that check. A testbench can check the
following:

- ``phy_train_req_o`` rises only after two cycles in which
  ``phy_train_ack_i`` was low.
- No slot of ``phy_cmd_o`` of any PC is valid from the cycle in which
  ``phy_train_req_o`` rises up to and including the first cycle after it
  falls. This holds for every source: refresh, urgent refresh, the clearing
  write and replays of a recovery, and the sequencer itself.
- If ``phy_train_ack_i`` is high in cycle ``A`` while the request is high, the
  request is low from cycle ``A + 1``, and alignment follows.
- Otherwise the request stays high for exactly ``B * T_REFI`` cycles, with
  ``B = REF_POSTPONE - 1``, when ``REF_POSTPONE`` is 2 or more, and for
  ``T_REFI / 2`` cycles (rounded down) when it is 1 or 0, and then falls. ``REF_POSTPONE`` and
  ``T_REFI`` are the values at the rise. An acknowledge in the last of those
  cycles still counts. On a time-out ``STATUS.TRAIN_TIMEOUT`` and
  ``INT_STATUS.TRAIN_TIMEOUT`` are set, no alignment is run, and
  ``PHY_RD_DELAY`` keeps its value.
- If the request cannot be raised within 16,384 cycles of the start of the
  wait (the acknowledge stays high, for example), the retraining ends the same
  way, with ``STATUS.TRAIN_TIMEOUT`` set and no request.
- No bank ever owes more refreshes than the stack rules allow
  (``REF_POSTPONE + 1``), whenever the acknowledge comes. No refresh was owed
  to the controller at the rise, but a bank may already owe the stack one, and
  the stack counts its intervals on its own phase. A request of ``B * T_REFI``
  with the cycles around it takes in at most ``B + 1`` of the stack's interval
  boundaries, and the half-interval request at most one, and the remaining
  interval is enough to pay them after the fall.

The sequencer does not look at ``phy_train_ack_i`` outside a request. A PHY
that acknowledges late, after the time-out, must drop its acknowledge before
the next request can rise.

Alignment. After the acknowledge, on every PC, the sequencer activates row 0
of bank 0 (stack ID 0, bank group 0, bank 0), reads column 0 and counts the
cycles ``K`` from the cycle in which the RD is on ``phy_cmd_o`` to the cycle
in which ``valid`` of that PC's ``phy_rdata_i`` is high. The measured delay is
``K - RL``. It then sends a PREA on that PC. For example, with ``RL`` of 8 and
a PHY read delay of 3, the RD is on the PHY in cycle 100, the data comes in
cycle 111 and the delay is 3.

A PC fails its alignment if its delay is outside 0 to 7, if no data has come
by ``K = RL + 15``, or if ``phy_alert_i`` of that PC is high in any cycle
from the fall of the request to the end of its measurement. If a precharge closes
bank 0 between the ACT and the RD (an urgent refresh can do that), the
sequencer activates it again and the measurement is not affected. If every PC
succeeds and all measured the same delay, that delay is written to
``PHY_RD_DELAY``. Otherwise ``PHY_RD_DELAY`` keeps its value and
``STATUS.ALIGN_FAIL`` and ``INT_STATUS.ALIGN_FAIL`` are set.

The alignment read carries no read tag. Its data reaches no AXI port, merge or
scrub path, counter, error log or interrupt, and it is never taken as a link
failure of another read, because no other read is in flight at that time.

End of a retraining. In the same cycle ``CMD.RETRAIN`` and
``STATUS.TRAIN_BUSY`` clear, ``INT_STATUS.TRAIN_DONE`` is set and
``PHY_RD_DELAY``, ``STATUS.TRAIN_TIMEOUT`` and ``STATUS.ALIGN_FAIL`` show the
result. This happens whichever way the retraining ends. The two status bits
are cleared when the next retraining is requested. Queued AXI requests then
issue with the new delay.

Commands not granted
^^^^^^^^^^^^^^^^^^^^

Every sequencer command waits in its issue stage until it is granted. If a
command has been offered for 16,383 cycles without a grant, the sequencer
withdraws it in the next cycle and abandons the operation on every PC, so none of its later commands is sent,
and ``STATUS.SEQ_TIMEOUT`` and ``INT_STATUS.SEQ_TIMEOUT`` are set. The bound is
far above any wait that the timing registers can cause (an all-bank refresh is
at most 1,023 cycles), so a time-out means that an issue stage or the stack
interface is stuck.

An abandoned ``CMD.MRW`` or ``CMD.RETRAIN`` ends like a finished one: its
request bit clears and ``INT_STATUS.MRW_DONE`` or ``INT_STATUS.TRAIN_DONE`` is
set. ``PHY_RD_DELAY`` keeps its value, and an alignment that is abandoned also
sets ``STATUS.ALIGN_FAIL`` and ``INT_STATUS.ALIGN_FAIL``. An abandoned
initialization stops the sequencer. ``STATUS.INIT_DONE`` stays clear,
``STATUS.SEQ_BUSY`` stays set and the AXI ports stay closed until the next
reset. ``STATUS.SEQ_TIMEOUT`` is cleared when the next ``CMD`` request is
written.

Reset in mid-operation
^^^^^^^^^^^^^^^^^^^^^^

A reset abandons whatever the sequencer was doing. ``phy_train_req_o`` and
``phy_init_start_o`` fall in the cycle in which ``rst_ni`` falls, without
waiting for a clock edge, and stay low while ``rst_ni`` is low. A PHY whose
request falls before its acknowledge must abandon the training. After reset
the initialization above runs normally, whatever ``phy_train_ack_i`` does, and
a later retraining waits for the acknowledge to be low. ``PHY_RD_DELAY`` is 0
again until the alignment of initialization writes it. The refresh catch-up of initialization pays for the refreshes that the
stack missed during the cut-off training, so the stack rules hold across the
reset.

Status and interrupts
^^^^^^^^^^^^^^^^^^^^^

=============================== ===================================================
Bit                             Meaning for the sequencer
=============================== ===================================================
``STATUS.INIT_DONE``            initialization has finished, set until reset
``STATUS.SEQ_BUSY``             an operation runs or initialization is unfinished
``STATUS.TRAIN_BUSY``           a retraining runs, clear again when ``CMD.RETRAIN`` is
``STATUS.TRAIN_TIMEOUT``        the last retraining timed out in its handshake
``STATUS.ALIGN_FAIL``           the alignment of the last retraining, or of
                                initialization, failed or was abandoned
``STATUS.SEQ_TIMEOUT``          the last operation was abandoned, a command was
                                not granted
``INT_STATUS.INIT_DONE``        set when initialization finishes
``INT_STATUS.MRW_DONE``         set when a ``CMD.MRW`` ends, abandoned or not
``INT_STATUS.TRAIN_DONE``       set when a ``CMD.RETRAIN`` ends, whichever way
``INT_STATUS.TRAIN_TIMEOUT``    set with ``STATUS.TRAIN_TIMEOUT``
``INT_STATUS.ALIGN_FAIL``       set when an alignment fails, at the end of a
                                retraining or of initialization
``INT_STATUS.SEQ_TIMEOUT``      set with ``STATUS.SEQ_TIMEOUT``
=============================== ===================================================

``STATUS.SEQ_BUSY`` and ``STATUS.TRAIN_BUSY`` are set from the second cycle
after the ``CMD`` write, so software polls the ``CMD`` bit to see whether an
operation has ended.
