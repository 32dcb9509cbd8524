Iloilo-HBMC interface specification
===================================

Iloilo-HBMC is a one-channel controller for an HBM-class DRAM stack. Each
pseudo-channel (PC) has its own AXI4 port, request queues, scheduler, retry
engine, ECC and data buffers, and AXI port ``p`` reaches PC ``p`` only. One
APB register block and one PHY sequencer serve both PCs. Everything runs on
one clock.

This document is what the ports and registers show. A testbench written from
it, the stack rules and the test timing set below should agree with the RTL
cycle for cycle where a cycle is given, and on the outcome where only an
outcome is given.

Builds
------

Both builds come from the one top ``ilo_hbmc``. Its parameters default to the
large build.

============== =========== ============ =======================================
Parameter      Large       Small        Meaning
============== =========== ============ =======================================
``NUM_PC``     2           1            pseudo-channels and AXI ports
``NUM_SID``    4           1            stack IDs, 16 banks each
``RD_ENTRIES`` 96          32           AXI read entries per PC
``WR_ENTRIES`` 48          16           AXI write entries per PC
``ROB_SLOTS``  128         32           reorder-buffer slots per PC
``ADDR_W``     31          29           AXI address bits used (2 GiB, 512 MiB)
============== =========== ============ =======================================

Each PC also has three reserved read entries and one reserved write entry,
which AXI traffic cannot take (merge reads, scrub and replay use them). The
write buffer has 64 entries in both builds.

Ports
-----

Every AXI and PHY port is an array with one element per PC. Payloads are the
packed structs of ``ilo_pkg``.

======================= ===== ================ ===================================
Port                    Dir   Type             Purpose
======================= ===== ================ ===================================
``clk_i``               in    logic            the one clock (400 MHz)
``rst_ni``              in    logic            asynchronous reset, active low
``axi_aw_*``            --    ``axi_ax_t``     AXI4 write address
``axi_w_*``             --    ``axi_w_t``      AXI4 write data, 512 bits
``axi_b_*``             --    ``axi_b_t``      AXI4 write response
``axi_ar_*``            --    ``axi_ax_t``     AXI4 read address
``axi_r_*``             --    ``axi_r_t``      AXI4 read data, 512 bits
``apb_i``, ``apb_o``    --    ``apb_req_t``    APB4 registers, 12-bit address
``phy_cmd_o``           out   slots            four ``phy_cmd_t`` slots per PC
``phy_wdata_o``         out   ``phy_data_t``   write data, check bits, parity
``phy_rdata_i``         in    ``phy_data_t``   read data, check bits, parity
``phy_alert_i``         in    ``phy_alert_t``  command-parity alert with slot
``phy_wpe_i``           in    logic            write-parity error
``phy_init_start_o``    out   logic            PHY initialization request
``phy_init_done_i``     in    logic            PHY initialization complete
``phy_train_req_o``     out   logic            training request
``phy_train_ack_i``     in    logic            training acknowledge
``irq_o``               out   logic            OR of enabled interrupt status bits
======================= ===== ================ ===================================

The APB port answers every access in its first access cycle, except a
locked register write while ``CTRL.ENABLE`` is clear, which may be held
with ``pready`` low for at most 256 cycles (Registers, Locked registers).
``irq_o`` is a registered level. The patrol scrubbers and error logs have
no ports of their own. They are seen through the PHY commands they cause
and through the registers.

AXI4 ports
~~~~~~~~~~

The AXI ports follow AMBA AXI4 with 512-bit data and 6-bit IDs. Bursts of
type INCR, WRAP and FIXED up to 256 beats and every size up to 64 bytes are
accepted. An exclusive access is performed as a normal access and answered
OKAY, which tells the master that exclusive access is not supported.
Address bits at and above ``ADDR_W`` are ignored, so the small build aliases
its 512 MiB four times in the 31-bit port. CACHE, PROT and QOS are ignored.

A burst is cut into line visits. A 64-byte line is one full beat, so a
full-size INCR burst is one visit per beat. A new visit starts whenever a
beat's line differs from the line of the previous beat of the same burst,
so a narrow burst reads or writes a line once per visit, and a narrow WRAP
burst that comes back to its first line makes a second visit. For example a
64-bit master that reads 16 beats WRAP from address 72 makes three visits:
line 1 (beats 0 to 6), line 0 (beats 7 to 14) and line 1 again (beat 15).

Writes are posted. W is accepted only after its AW. The beats of one visit
are merged by strobe into one write, later beats winning. Strobe bits outside
a narrow beat's own byte lanes are ignored. B is returned when
every line of the burst is in the write buffer, in AW order across all IDs.
BRESP is OKAY except after a fatal error (Error recovery).

Every beat of a read visit carries the whole 64-byte line, so the bytes of a
narrow beat sit on their own address lanes as AXI requires. R beats of one ID
come in AR order. Beats of different IDs may interleave. RRESP is SLVERR for
every beat of a visit whose line was uncorrectable or poisoned, and OKAY
otherwise. An SLVERR beat carries all-zero data. After a fatal error (see Error recovery) every outstanding read is
answered with SLVERR.

While the controller is in reset, and until initialization has finished and
``CTRL.ENABLE`` is set, AWREADY, WREADY and ARREADY are low. A request held on
the port in the first cycle after reset waits and is then performed normally.

Address map
~~~~~~~~~~~

The line address is the AXI address shifted right by six. Its fields, from
the least significant bit up, are:

========== ============= ===========================================
Field      Bits (large)  Note
========== ============= ===========================================
bank group 1:0           consecutive lines rotate over bank groups
column     5:2           64-byte column in a 1 KB row
bank       7:6
stack ID   9:8           absent in the small build
row        24:10         22:8 in the small build, 15 bits
========== ============= ===========================================

With ``CTRL.BANK_HASH`` set, the bank field is XORed with row bits 1:0 and
the bank group with row bits 3:2. The stack ID is never hashed.

PHY command interface
~~~~~~~~~~~~~~~~~~~~~

Each PC has four command slots per cycle. Each command class has one slot,
and the stack executes the slots of one cycle in slot order.

==== ================================== =========================
Slot Commands                           Fields used
==== ================================== =========================
0    ``CMD_PRE``, ``CMD_PREA``          bank (PRE)
1    ``CMD_ACT``                        bank, row
2    ``CMD_RD``, ``CMD_WR``             bank, column
3    ``CMD_REFPB``, ``CMD_REFAB``,      bank (REFPB), ``mr_addr``
     ``CMD_MRW``                        and ``mr_data`` (MRW)
==== ================================== =========================

Fields that a command does not use are zero. ``par`` is the even parity of
every field except ``valid`` and ``par`` (``ilo_pkg::cmd_parity``). A slot
with ``valid`` low is no command. All timing parameters below are minimum
spacings between the cycles in which two commands are on the PHY, in
controller cycles.

Data layout
~~~~~~~~~~~

A PHY data word is 16 beats of 36 pins and holds two RS(36,32) codewords.
Byte ``b`` of a line (AXI byte lane ``b``) is data symbol ``b mod 32`` of
codeword ``b div 32``. In ``phy_data_t`` the line sits in ``data`` with byte
``b`` at bits ``8b+7:8b``, and check symbol ``j`` of codeword ``c`` sits in
``check`` at bits ``8(4c+j)+7:8(4c+j)``. On the pins, pin ``p`` below 32
carries bits 0 to 7 of data symbol ``p`` of codeword ``c`` on beats ``8c`` to
``8c+7``, and pin ``32+j`` carries check symbol ``j`` the same way. A dead pin
therefore costs one symbol in each codeword.

Beat group ``g`` is beats ``4g`` to ``4g+3``. It holds symbol bits
``4(g mod 2)`` to ``4(g mod 2)+3`` of all 36 symbols of codeword ``g div 2``,
and ``par[g]`` is the even parity of those 144 bits. The controller sends
parity with write data and checks it on read data.

Dead pin. A pin stuck at 0 or 1 on the link fails beat-group parity on about
15 transfers in 16. Each PC therefore holds one dead-pin mark, a pin number
(0 to 35) and its stuck level, which software reads and writes in
``DEAD_PIN`` of the PC's error-log block and which the hardware can set by
itself. While the mark is set, two things change:

- Every write data word (AXI writes, merge and scrub write-backs, poison
  writes and write-parity resends alike) carries in ``par[g]`` the parity of
  beat group ``g`` as the stack receives it, with the four bits of the marked
  pin in that group replaced by the stuck level. ``data`` and ``check`` are
  unchanged, because ECC covers the pin. Four bits of one level have even
  parity, so ``par[g]`` is in fact the parity of the 140 bits of the other 35
  pins, whatever the level. For example with pin 3 marked, ``par[0]`` leaves
  out bits 3:0 of byte 3.
- A read whose parity fails but whose only corrections are on the marked pin
  completes without a link retry, as a corrected read (see Error recovery,
  Read link, for the exact rule).

Without a mark, write parity covers the data as sent and every parity
failure is retried.

A pin stuck inside the stack, behind its receivers, is marked like a link pin,
because its reads are corrected on that pin (with good parity). The stack then
checks write parity on the value driven on the pin, so each PC keeps a parity
choice for the marked pin: left out as above, or kept in like any other pin.
The choice is "left out" whenever the mark changes. A write data word is odd
when the four bits of the marked pin have odd parity in at least one beat
group, which is exactly when the two choices give different ``par``. A
``phy_wpe_i`` switches the choice if the word on ``phy_wdata_o``
``WPE_LAT - WL`` cycles earlier was odd and was sent under the current choice
and the current mark. The new choice applies to write data on the PHY from
the second cycle after ``phy_wpe_i``. For example, with a pin stuck inside the
stack and marked, the first odd write fails and is resent, and every later
write carries the pin's parity and passes. With a pin stuck on the link the
choice stays "left out", and a write-parity error on another pin that switches
it costs one more resend, after which the next odd write switches it back.
With ``WPE_LAT`` at most ``WL`` the choice never switches.

The hardware marks a pin after a run of reads corrected on that pin alone.
Every read try whose data arrived counts, including tries that fail link
parity and are read again, and AXI, merge and scrub reads alike. A try is
one of three kinds:

============ ======================================= ========================
Kind         Decoder result of the try               Effect on the run
============ ======================================= ========================
pin read     at least one symbol corrected, every    adds one if ``p`` and
             corrected symbol is symbol ``p`` of     the level match the run,
             its codeword, and the 16 bits that pin  otherwise starts a new
             ``p`` carried (symbol ``p`` of both     run of one on ``p`` and
             codewords as received) are all 0 or     that level
             all 1, which gives the level
mixed pin    corrections on one pin only, but its    ends the run (length 0)
             16 received bits are not all equal
other        nothing corrected, corrections on two   none
             or more pins, or an uncorrectable
             codeword
============ ======================================= ========================

Clean tries cannot end a run because a stuck pin shows no error wherever the
stored bits already equal its level (a stuck-at-0 pin reading a zero line,
for instance). Corrections on two or more pins and uncorrectable lines leave
it alone too, so a new cell error beside a dead pin does not hold the mark
back. When the run reaches ``DEAD_PIN.THRESHOLD`` pin reads, the mark is set
to that pin and level, ``PC_INT_STATUS.DEAD_PIN`` is set and the run goes
back to zero. For example, with the reset threshold of 8 and no mark, pin 17
stuck at 1 and random data, two AXI reads that each take four tries mark pin
17 at level 1. While a mark is set, or while ``THRESHOLD`` is 0, no run is
counted, so the hardware never replaces a mark.

Software reads, sets and clears the mark through ``DEAD_PIN`` (see the
register description, Error log, Dead pin). The register and the detector
meet in these rules:

- A write sets or clears the mark only when the mark it writes differs from
  the current one, and then restarts the run from zero. A write that gives
  the mark its current value (a write of ``THRESHOLD`` alone, say) leaves
  the run as it is. A mark set by software raises no interrupt.
- ``THRESHOLD`` applies from the first pin read after the write's access
  phase. A run that is already as long as a lowered threshold marks its pin
  on its next pin read.
- If a run completes in the access phase of a write that sets or clears the
  mark, the write decides and no interrupt is raised.

A mark set by the hardware applies to read results from the cycle after the
read result that completed the run, and to write data on the PHY from the
third cycle after it. A written mark applies to read results from the
cycle after the write's access phase and to write data on the PHY from the
third cycle after it. A read result judged in that access phase may also be
judged with the mark of a run that completes in the same cycle. Writes and
reads in flight across any change of the
mark may see either the old or the new mark, so a test allows one
write-parity resend or one link retry for each of them.

Reed-Solomon code
~~~~~~~~~~~~~~~~~

The code is RS(36,32) over GF(2^8) with primitive polynomial
x^8 + x^4 + x^3 + x^2 + 1 (0x11D) and alpha = 2, shortened from the
length-255 code, systematic, with generator roots alpha^0 to alpha^3.
Codeword symbol ``i`` (data symbols 0 to 31, then check symbols 0 to 3) is
the coefficient of x^(35-i). The syndromes are S_j = r(alpha^j) for j = 0 to
3. This is galois's ``ReedSolomon(255, 251, c=0)`` shortened to (36, 32).

Every one- and two-symbol error per codeword is corrected. A pattern of three
or more symbol errors is reported uncorrectable unless it lies within
distance two of another codeword, in which case it is miscorrected. That is a
limit of the code, not of the decoder. A poisoned line is written as its
encoded data with the four check symbols of each codeword XORed with a fixed
pattern whose syndrome has no error pattern of weight two or less, so it
always reads back uncorrectable (SLVERR) until it is rewritten in full.

PHY data timing
~~~~~~~~~~~~~~~

Write data, check bits and parity are on ``phy_wdata_o`` (``valid`` high for
one cycle) exactly ``WL`` cycles after the write command is on the PHY. Read
data for a read on the PHY in cycle ``C`` is expected on ``phy_rdata_i`` in
cycle ``C + RL + PHY_RD_DELAY`` with ``valid`` high for that one cycle.
``WL`` may be 2 to 31, ``RL`` 2 to 31, ``ALERT_LAT`` 1 to 31 and
``PHY_RD_DELAY`` 0 to 7, in any combination.

A read whose data does not come in its cycle is missing. Only the alert can
tell whether the stack dropped it, so the controller decides at the read's
decision point, cycle ``C + P`` with

  ``P = max(RL + PHY_RD_DELAY + 1, ALERT_LAT + 2)``.

A missing read that the stack dropped (it failed command parity itself, or
reached the stack while the stack was in its error state) is replayed by the
alert recovery with its link retry count unchanged, and its first copy has
no other effect. A missing read that the stack executed is a link failure
(see Error recovery, Read link).

Read results leave the read data path in issue order, so every read waits
for its decision point, whether its data came or not. A read result is
therefore ``E = P - (RL + PHY_RD_DELAY + 1)`` cycles later than the read
path latency given in the data path document. ``E`` is zero whenever
``ALERT_LAT`` is at most ``RL + PHY_RD_DELAY - 1``, as in the test timing set
(``RL`` 8, ``ALERT_LAT`` 6). With ``RL`` 2, ``PHY_RD_DELAY`` 0 and
``ALERT_LAT`` 20, for example, ``P`` is 22, ``E`` is 19, and an idle read
takes 19 cycles longer.

An idle read takes at most 12 cycles plus ``t_rcd`` plus ``RL`` (plus ``E``
where it is not zero) from its AR handshake to its first R beat, with
``PHY_RD_DELAY`` 0, a closed bank and no other request in the PC. To an open
row it takes at most 12 cycles plus ``RL`` (plus ``E``). The figure holds for reads whose bank has no
refresh under way at the AR handshake. A read whose bank has a per-bank or
all-bank refresh under way at its AR handshake waits for that refresh
first, which no controller can shorten, so such a read is not an idle read
in this sense. A refresh that has not started by the AR handshake of an
idle read does not delay it. From the handshake until the read's RD is on
the PHY, the controller starts no refresh that its bank may still
postpone, and the read may open a bank whose refresh is due. The figure
assumes that no bank of the read's stack ID owes ``REF_POSTPONE``
refreshes at the handshake, because such a refresh is never held.

Stack rules
-----------

These are the rules the stack model checks on every command. "Same bank
group" means same stack ID and same bank group.

============= ======================================================================= ==========
Parameter     Rule                                                                    Test value
============= ======================================================================= ==========
``t_rcd``     ACT to RD or WR, same bank                                              6
``t_rp``      PRE or PREA to ACT, REFPB or REFAB of a closed bank                     6
``t_ras``     ACT to PRE, same bank                                                   14
``t_rc``      ACT to ACT, same bank                                                   20
``t_rtp``     RD to PRE, same bank                                                    2
``t_wr``      WR to PRE, same bank                                                    10
``t_ccd_s``   column to column, other bank group                                      1
``t_ccd_l``   column to column, same bank group                                       2
``t_rrd_s``   ACT to ACT, same stack ID, other bank group                             2
``t_rrd_l``   ACT to ACT, same bank group                                             3
``t_faw``     at most four ACT to one stack ID in any t_faw window                    8
``t_wtr_s``   WR to RD, other bank group                                              5
``t_wtr_l``   WR to RD, same bank group                                               7
``t_rtw``     RD to WR, any bank                                                      6
``t_rfc_pb``  REFPB to ACT or REFPB, same bank                                        64
``t_rfc_ab``  REFAB to any command but the clearing write                             140
``t_rrefd``   REFPB to ACT or REFPB and ACT to REFPB, other bank of the same stack ID 4
``t_mrd``     MRW to any command                                                      6
``t_refi``    refresh interval of every bank                                          1560
``rl``        read latency                                                            8
``wl``        write latency                                                           3
``alert_lat`` failing command to alert                                                6
``wpe_lat``   write command to write-parity error                                     6
============= ======================================================================= ==========

``t_ras``, ``t_rtp`` and ``t_wr`` bind a PREA for every bank it closes.

The test values are the test timing set, which is also the reset value of the
registers. It is realistic for an HBM-class stack at a 400 MHz controller
clock.

Bank state rules:

- ACT only to a closed bank. RD and WR only to an open bank.
- PRE to a closed bank is allowed and does nothing. PREA closes every open
  bank and leaves a bank under per-bank refresh alone.
- REFPB only to a closed bank. REFAB only when every bank is closed.
- MRW only when every bank is closed, except the clearing write.
- At most one command per bank per cycle.

Refresh. Every bank owes one refresh per ``t_refi``, counted from the first
refresh command the stack sees. REFPB pays the bank's debt by one and REFAB
pays every bank's. A refresh of a bank that owes none pays nothing ahead.
A bank may postpone up to ``CTRL.REF_POSTPONE`` refreshes
(at most 8). The stack model allows one more interval for the phase
difference between its count and the controller's, so a bank that owes more
than ``REF_POSTPONE + 1`` is a violation. The controller may hold back a
refresh that its bank may still postpone (the bank owes fewer than
``REF_POSTPONE``) while an idle read is on its way, from its AR handshake
until its RD is on the PHY, and from an alert or a write-parity error
until every owed command has been replayed or resent. A refresh is never
held once its bank owes ``REF_POSTPONE``, except by a held locked write
while its next tick is far enough away (Registers, Locked registers), so
no bank owes more than ``REF_POSTPONE + 1``.

Errors at the stack
~~~~~~~~~~~~~~~~~~~

Command parity. A command with bad parity is not executed. The stack drops
it and every later command (later slots of the same cycle too) until it
receives the clearing write, an MRW of ``MR_CLEAR_DATA`` (0x01) to
``MR_CLEAR_ADDR`` (15) with good parity, which it executes in any bank
state. It raises ``phy_alert_i`` with the failing slot for one cycle,
``alert_lat`` cycles after the failing command. While in this error state the
stack looks only for the clearing write. A clearing write with bad parity is
dropped too and raises a new alert, so recovery can restart from it. No other
command raises an alert in the error state. A dropped read returns no data
and a dropped write stores nothing. ``t_mrd`` applies after the clearing
write like after any MRW.

Write parity. Write data with a beat-group parity error is stored as
received, and ``phy_wpe_i`` is raised for one cycle ``wpe_lat`` cycles after
the write command.

Read link. The read data carries the parity of what the stack sends. Errors
on the way (and dead pins) show up as parity mismatches or as symbol errors.

Ordering and outcomes
---------------------

The enqueue order of a PC is its ordering point. Read visits and write
visits of one port meet at one enqueue port, one line per cycle. A read
visit is enqueued after its AR has been accepted and split, a write visit
after its last W beat has arrived. Read visits of one port are enqueued in
AR order, a burst's in beat order. Where read and write visits are both
waiting, they take turns.

========================================= ======================================
Requests that meet                        Outcome
========================================= ======================================
two writes to one line                    performed in enqueue order; for one
                                          port that is W order
read and write to one line                the read returns the line after every
                                          write enqueued before it and none
                                          after it; a write whose B came before
                                          the AR handshake is always seen, a
                                          write whose AW handshake came after
                                          the read's last R beat is never seen,
                                          and in between the order is free
partial write and anything on its line    the merge read and the write keep the
                                          write's place in the line's order
write to a line with a poisoned read      the read returns SLVERR, the write is
outstanding                               performed after it and later reads
                                          see the new data
partial write to an uncorrectable line    the line stays poisoned, B is OKAY,
                                          later reads return SLVERR until a
                                          full-line write
scrub read of a line                      a corrected line is written back
                                          corrected; a clean or uncorrectable
                                          line gets no write command
reads of one ID                           R in AR order
reads of different IDs                    free, beats may interleave
writes of any IDs                         B in AW order
requests on the two ports                 independent, no order between PCs
two commands to one bank in one cycle     never issued
commands from several sources in one      retry engine first, then urgent
slot                                      refresh, then the sequencer, then the
                                          scheduler and non-urgent refresh
write buffer entry                        held from enqueue to confirmation
reorder slot                              held from enqueue of the visit to its
                                          last R beat
========================================= ======================================

Error recovery
--------------

Recovery is not visible on AXI apart from latency. A command-parity alert
makes the controller send the clearing write, a precharge-all, and then
replay every dropped read, write, refresh and mode-register write. A
write-parity error makes it resend that write from the buffer, up to three
times, after which the write counts as stored and is logged. A read that
fails link parity is read again up to three times, and the fourth copy goes
to ECC, which decides. A programmed number of consecutive alerts without a
completed replay (``CTRL.ALERT_FATAL``) is fatal. The PC then accepts no new
work, answers every outstanding read with SLVERR, keeps sending the clearing
write and refreshes, and stays so until reset. It still takes every W beat
of each write burst whose AW it had accepted and answers each such burst
with one B, in AW order after any B already due. BRESP is OKAY for a burst
whose every line was in the write buffer before the PC turned fatal and
SLVERR for every other one, and each line of an SLVERR burst may or may not
have been written. A fatal PC grants no
sequencer command, so a sequencer operation on it ends by
``SEQ_TIMEOUT``.

Alert recovery
~~~~~~~~~~~~~~

The retry engine follows these rules, which the Murphi models of the
recovery protocol check (recovery model document, section Decisions):

- The failing command and every command issued after it, up to the cycle in
  which the alert arrives, are owed. Clearing writes, precharge-alls and
  activates are not kept in the command window, but an alert on one of them
  still makes every later entry owed and restarts the recovery.
- Owed reads and writes keep their place in the window and are replayed
  oldest first, so their order survives any number of restarts. An owed
  entry never ages out. A write-parity resend is its write's own window
  entry and keeps that write's place.
- A dropped refresh leaves the window at the alert and goes back to the
  refresh manager, which owes it again with its timers cleared. No refresh
  and no refresh precharge issues from the alert until the precharge-all of
  the recovery has issued, and the refresh then waits ``t_rp`` like any
  other command to its bank.
- A missing read is decided at its decision point (PHY data timing). A read
  whose data came back is never replayed.
- Link retries and write-parity resends are counted separately per entry.
- The consecutive-alert count is cleared once normal issue has resumed and
  one alert horizon has passed without an alert.
- When a merge read ends uncorrectable the write is not cancelled. It writes
  the poison word and is confirmed like any other write.
- Clearing writes take no window row, so a chain of failing clearing
  writes of any length never stops the recovery. The engine sends a new
  clearing write after every alert and replays once one succeeds.
- On a fatal error the owed list is dropped, every outstanding read is
  answered with SLVERR and every write entry is abandoned. No write is
  confirmed from the cycle in which the alert that makes the PC fatal is on
  ``phy_alert_i``. A missing read that the stack dropped is still taken as
  dropped, so it is not a link failure and is not counted in
  ``CNT_LINK_RETRY``.
- No sequencer command is on the PHY of a PC from the cycle of an alert on
  it until its recovery has ended. A sequencer step whose commands the
  stack may have dropped is repeated after a precharge-all of its own.
  After an alert from the precharge-all that closes a retraining up to the
  training acknowledge, the alignment of that PC starts with a
  precharge-all.

Replays go back to back. The engine adds no cycle of its own between two
replayed commands. A replayed read or write whose row is open in the
controller's bank state is on the PHY in the first cycle after the previous
replayed column command that the stack rules allow. A replayed read or write
whose bank is closed, or open on another row, is preceded by a precharge of
that bank (when open) and an activate of its row, each in its first legal
cycle. The engine may send the activate for the next owed column command
while an older one still waits for its own timing, but never to a bank that
an older owed column command needs. Owed column commands are on the PHY in
window order.

With the test timing set the first replayed read or write is on the PHY at
most 64 cycles after the alert is on ``phy_alert_i``. This holds also when
the stack is running a per-bank refresh of the bank of the oldest owed
command, because that refresh was on the PHY before the failing command:
``t_rfc_pb`` (64) plus ``t_rcd`` (6) from the refresh is at most 63 cycles
after an alert that comes ``ALERT_LAT`` (6) cycles after a later command. In
all-bank refresh mode an all-bank refresh that the stack executed just
before the failing command holds every bank for ``t_rfc_ab`` (140), and the
first replay waits for it. No controller can shorten that wait. The
figure holds also with write-parity resends owed, because no refresh that
its bank may still postpone starts between the alert and the last replay.

Read link
~~~~~~~~~

A read whose data has a beat-group parity mismatch, or whose data is missing
and was not dropped, is a link failure on its first three tries and is read
again, keeping its reorder slot. On the fourth try parity is not checked and
the decoder decides. Missing data on the fourth try returns SLVERR.

One exception applies while a dead pin is marked on the PC (the dead-pin
mark, status ``dead_pin_o`` of the channel, ``valid`` set, pin ``p``). A
read with a parity mismatch is then accepted without a link retry when all
of the following hold in the cycle its result leaves the decoder:

- its data arrived,
- neither codeword is uncorrectable,
- at least one symbol was corrected, and
- every corrected symbol is symbol ``p`` of its codeword (one or both
  codewords).

An accepted read returns the corrected line as a corrected read. Every other
outcome (a clean decode with a parity mismatch, a correction anywhere else,
an uncorrectable codeword) is a link failure as above. Reads with good
parity are not affected by the mark.

Channel events
~~~~~~~~~~~~~~

Each PC reports its error events on two outputs, which the error log counts.
Both may carry an event in the same cycle, and each event carries its own
address. A flag is high for exactly one cycle per event.

``rd_event_o`` (``rd_event_t``) comes from the read data path, one cycle
after the result of the read that caused it, at most one read per cycle.
``line`` is that read's line address and ``symbols`` its corrected symbol
positions (bit ``36c + i`` for symbol ``i`` of codeword ``c``, zero unless
``corrected`` or ``scrub_corrected`` is set).

======================= ===================================================
Flag                    Set for
======================= ===================================================
``corrected``           a corrected AXI or merge read, including a read
                        accepted under the dead-pin rule
``scrub_corrected``     a corrected scrub read
``uncorrectable``       an AXI or scrub read returned poisoned
``merge_uncorrectable`` a merge read returned poisoned
``link_retry``          a link failure that is read again
``link_exhausted``      a fourth try with a parity mismatch or missing data
======================= ===================================================

``cmd_event_o`` (``cmd_event_t``) comes from the retry engine, exactly three
cycles after the return on the pins that caused it.

================= =============== ==========================================
Flag              Caused by       Address fields
================= =============== ==========================================
``alert``         ``phy_alert_i`` ``alert_slot`` is the slot of the alert,
                                  ``alert_addr`` the bank, row and column of
                                  the command in that slot ``ALERT_LAT``
                                  cycles earlier (row of a column command:
                                  the row open in its bank, fields a command
                                  does not use are zero)
``fatal``         ``phy_alert_i`` set with the ``alert`` of the alert that
                                  made the PC fatal
``wpe_replay``    ``phy_wpe_i``   ``line`` is the line of the blamed write,
                                  which is resent
``wpe_exhausted`` ``phy_wpe_i``   ``line`` as above, the fourth failure of
                                  that write, which is not resent
================= =============== ==========================================

Fields of a flag that is low are zero.

For the dead-pin mark the read data path also reports ``pin_obs``
(``pin_obs_t``) one cycle after every read result whose data arrived,
including link failures, in the cycle of its ``rd_event_o``. ``single_pin`` is set when the read was corrected
and every corrected symbol of both codewords is on one pin, and ``pin`` is
then that pin. ``level_valid`` is set with ``single_pin`` when all 16 beats
of that pin were received with one bit value (symbol ``pin`` of both
codewords 0x00 or 0xFF before correction), and ``level`` is that value.

Reset
-----

``rst_ni`` resets the whole controller, both PCs, the registers and the
sequencer. A reset drops every transaction in flight and clears every queue,
buffer, counter and register. The stack is not reset. While ``rst_ni`` is low
and until initialization ends, no AXI port accepts a transfer. APB holds
``pready`` low in the first two cycles after ``rst_ni`` rises, behind the
reset synchronizer, and answers from the third (Registers). A write command
that is on ``phy_cmd_o`` fewer than ``WL`` cycles before ``rst_ni`` falls
gets no data on ``phy_wdata_o``. If the stack executed it, its line holds
undefined data until it is written again, like any other write that the
reset drops.

After reset the sequencer requests PHY initialization (``phy_init_start_o``)
and waits for ``phy_init_done_i``. It waits the programmed settle time, long
enough for any refresh or row cycle the stack may still be running. Then on
every PC it sends the clearing write, because the reset may have come between
an alert and its clearing write, a precharge-all, ``REF_POSTPONE + 1``
all-bank refreshes, because the stack's refresh debt is unknown, and the 16
mode-register writes of the mode-register table. ``STATUS.INIT_DONE`` is then
set and the AXI ports open.

Each PC takes alerts from the cycle in which its initialization clearing
write is on ``phy_cmd_o``. An alert that arrives earlier is cut by the reset
or comes from the PHY's own start. It starts no recovery, is not counted
toward ``CTRL.ALERT_FATAL`` or in any counter and sets no status, because
the clearing write ends whatever error state the stack reports. Each PC's
refresh manager starts counting in the cycle in which the precharge-all
that ends that PC's own initialization (after its alignment read) is on
``phy_cmd_o``, whatever the other PC does. Refresh starts no earlier
because with ``REF_POSTPONE`` at 1 the urgent per-bank refreshes would keep
the mode-register writes, which need every bank idle, from ever issuing.

Every register returns to its reset value. The error-log counters, first
captures and interrupt status are cleared, a dead-pin mark is dropped and
the patrol scrubbers start again at line 0 with their timers cleared. A
scrub in flight is dropped like any other transaction, so its line keeps
what the stack holds. An APB access whose access phase is cut by the reset
is not performed, even if it was a locked write held with ``pready`` low.

Registers
---------

.. include:: registers.rst
