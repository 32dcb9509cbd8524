Stack model
===========

``ilo_stack_model`` stands in for one pseudo-channel of the DRAM stack on the
PHY port of the testbench. It executes the commands it receives, stores the
lines written to it, returns read data at the programmed latency, and checks
every command against the stack rules and the error semantics of the
interface specification (sections Stack rules and Errors at the stack). It
also injects the link and array faults that the retry engine and the ECC have
to survive. It has no reset, because the stack is not reset with the
controller. It powers up at time zero with every bank closed, no error state
and an empty array.

The state and the rules live in the class ``ilo_stack`` of
``ilo_stack_pkg`` (``dv/tb/ilo_stack_pkg.sv``), and the module
(``dv/tb/ilo_stack_model.sv``) wraps one object of it and offers the hooks
below. Verilator compiles class methods out of line, and this keeps the build
small and fast. The package must be compiled before the module.

================= ===== ================= ========================================
Port              Dir   Type              Meaning
================= ===== ================= ========================================
``clk_i``         in    logic             controller clock
``cmd_i``         in    phy_cmd_slots_t   the four command slots of the PC
``wdata_i``       in    phy_data_t        write data, check bits and parity
``rdata_o``       out   phy_data_t        read data, check bits and parity
``alert_o``       out   phy_alert_t       command-parity alert with the slot
``wpe_o``         out   logic             write-parity error
================= ===== ================= ========================================

Parameters are ``NUM_SID`` (4 in the large build, 1 in the small one) and
``PC``, which only labels the messages and seeds the generator.

Timing
------

The model samples its inputs at each rising clock edge and counts cycles from
zero. The command in the slots before edge ``n`` is on the PHY in cycle ``n``
(``now()`` returns ``n`` between the edges). Outputs change right after an
edge, like flops. So a read on the PHY in cycle ``C`` has ``rdata_o.valid``
high during cycle ``C + rl + delay`` only, write data is taken in cycle
``C + wl``, an alert is high in cycle ``T + alert_lat`` and a write-parity
error in cycle ``C + wpe_lat``. Outside those cycles ``rdata_o`` is all zero.

The latencies and timing parameters come from ``set_timing`` and start as the
test timing set. The PHY read delay is set on its own with
``set_phy_rd_delay`` (0 to 7). The ``phy_rd_delay`` field of the timing
structure is ignored, because it is the controller's setting and not the
stack's.

What it checks
--------------

Every violation prints one line with ``$error`` that gives the cycle, the PC,
the rule, the bank and both commands with their cycles, for example::

  [stack PC0] cycle 9880: tRRD_L violated on bank 1 (sid 0 bg 0 ba 1): ACT bank 0 @9878 -> ACT bank 1 @9880, gap 2 < 3

It is counted per rule. Verilator stops at the first ``$error`` unless the run
is given ``+verilator+error+limit+N``. A test should also check
``violation_count()`` at its end.

====================== ============================================================
Rule                   Raised when
====================== ============================================================
``tRCD`` to ``tMRD``   a timing parameter of the stack rules is not met, between
                       the two commands named in the message (``tRFCpb``,
                       ``tRREFD``, ``tRFCab`` and ``tMRD`` are spelled so)
``ACT_OPEN``           ACT to an open bank
``RD_CLOSED``          RD to a closed bank
``WR_CLOSED``          WR to a closed bank
``REFPB_OPEN``         REFPB to an open bank
``REFAB_OPEN``         REFAB while a bank is open
``MRW_OPEN``           MRW other than the clearing write while a bank is open
``BANK_TWICE``         a second command to one bank in one cycle
``SLOT``               a command outside its slot
``CODE``               an unknown command code
``FIELDS``             a field the command does not use is not zero
``BANK_RANGE``         a stack ID at or above ``NUM_SID``
``CMD_PARITY``         the controller sent a command with bad parity
``WDATA_MISSING``      no write data ``wl`` cycles after a WR, unless a
                       controller reset came in between (Controller reset)
``WDATA_UNEXPECTED``   write data with no WR ``wl`` cycles before
``WDATA_PARITY``       the controller sent write data with bad beat-group parity
                       (parity taken with a pin that is or was stuck held at its
                       level is accepted, because a controller with a dead-pin
                       mark sends that)
``REF_LATE``           a bank owes more than the postponement limit plus one
``RDATA_COLLISION``    two reads return in one cycle (a delay changed in flight)
``CONFIG``             a setting the model cannot honour
====================== ============================================================

The slots of a cycle run in slot order, so a command is checked against the
earlier slots of its own cycle at a spacing of zero. Note that a PRE to a
closed bank does nothing and does not restart ``t_rp``, and that PREA only
closes the open banks. RD and WR address the row that their bank has open.
The model checks exactly the listed rules. For example a REFAB while a
per-bank refresh is still running is not flagged.

Refresh. The count starts at the first REFPB or REFAB the model sees. From
then on every bank owes one refresh per ``t_refi``. REFPB pays one for its
bank and REFAB one for every bank. A refresh that would leave a bank more than
``set_postpone`` refreshes ahead earns nothing. At each interval boundary a
bank that owes more than the limit plus one raises ``REF_LATE``.
``ref_worst_lag()`` returns the largest debt seen, so a controller that
refreshes on time shows at most 1. A run that never refreshes starts no count,
so a test that needs refresh should also check ``cmd_count(CMD_REFPB)`` or
``ref_accounting()``.

Alerts. A command whose parity is bad when it arrives is not executed. It and
every later command, later slots of its cycle included, are dropped until the
clearing write (MRW of ``MR_CLEAR_DATA`` to ``MR_CLEAR_ADDR`` with good
parity), which runs in any bank state. ``alert_o`` carries the slot of the
first bad command. No second alert is raised in the error state. Dropped
commands are neither executed nor checked against the timing and bank rules,
but their parity as sent, slot, code and fields are still checked. A dropped
read returns nothing and a dropped write stores nothing, but the controller
must still send its data.

Controller reset
----------------

The stack is not reset with the controller, but a controller in reset
cannot send the data of a WR that it issued before the reset. The model is
told of a reset through ``set_listen``, because the testbench turns
listening off in the cycle in which ``rst_ni`` falls and back on when it
rises. Every WR whose data was still due when listening went off is cut.
Its missing data is not a violation, and write data in its data cycle is
``WDATA_UNEXPECTED``, because the controller has lost the WR. Write data
due while the model is not listening is not checked at all.

A cut WR that the stack executed leaves its line undefined, since the stack
wrote whatever was on the pins. The model keeps the line's previous
contents, which is one value such a write may leave, and counts the write in
``writes_cut()``. A read of that line after the reset therefore returns one
of the values that the reference model allows for a line whose posted writes
a reset may have lost. For example, with ``wl`` 3, a WR executed in cycle
100 and ``rst_ni`` falling in cycle 102, the line keeps what it held before
cycle 100 and no violation is raised. A cut WR that the stack dropped stores
nothing anyway, and ``forget_owed`` clears it from the owed list.

Storage
-------

Lines are stored sparsely, keyed by bank, row and column, exactly as received
(data and check bits). An unwritten line reads as the all-zero codeword. Read
data carries the beat-group parity of what the stack sends, computed with the
layout of the interface specification. Write data is checked against its
parity when it arrives. On a mismatch it is stored as received and ``wpe_o``
is raised.

Fault injection
---------------

A directed fault hits the first matching command at or after cycle ``at``
(-1 means the next one). Random faults use a xorshift generator of the model,
seeded from ``+STACK_SEED=n``, else ``+SEED=n``, else 1, mixed with ``PC``,
or from ``set_seed``. A rate is a probability per command or transfer.

======================================================== ================================================
Hook                                                     Effect
======================================================== ================================================
``cmd_parity_error(slot, cmd, at)``                      flip the received parity of the next command
                                                         in ``slot`` of kind ``cmd`` (-1: any)
``cmd_parity_error_nth(slot, cmd, skip, bank, at)``      same, outside the error state only, for the
                                                         command after ``skip`` matching ones, and
                                                         only to ``bank`` unless it is -1
``clear_write_error(at)``                                the next clearing write, in any state
``replay_error(skip, at)``                               the next command that resends a dropped read,
                                                         write or mode-register write
``beside_column_error(cmd, at)``                         the next slot-3 command in a cycle whose
                                                         slot-2 command the stack executed
``owed_refresh_error(at)``                               the next command, outside the error state,
                                                         while a REFPB that the stack executed in an
                                                         earlier cycle still runs on the bank of the
                                                         oldest owed read or write
``set_cmd_parity_rate(rate)``                            same, at random, never in the error state
``write_parity_error(group, symbol, bit_index, at)``     flip bit ``bit_index`` (0 to 3) of ``symbol``
                                                         in beat group ``group`` of the next write's
                                                         data (-1: random)
``set_write_parity_rate(rate)``                          same, at random, per write
``link_error(symbols, codeword, caught, at)``            corrupt ``symbols`` random symbols of the next
                                                         read in ``codeword`` (-1: both) on the way
``link_error_mask(data, check, caught, at)``             XOR the next read with these masks
``read_loss(at)``                                        the next read returns nothing
``set_link_error_rate(rate, symbols, codeword, caught)`` random link errors per read
``set_read_loss_rate(rate)``                             random lost reads
``stuck_pin(pin, value, from, on_link)``                 pin 0 to 35 stuck at ``value`` on every beat of
                                                         every transfer from cycle ``from``
``release_pin(pin)``                                     undo it
``set_stuck_pin_rate(rate, on_link)``                    stick one random pin at a random transfer
``cell_error(addr, codeword, symbol, flip)``             XOR a stored symbol now
``cell_error_next_read(symbols, codeword, at)``          flip random stored symbols of the line of the
                                                         next read, before it is read
``set_cell_error_rate(rate, symbols, codeword)``         same, at random, per read
``clear_faults()``                                       drop pending faults, rates and stuck pins
======================================================== ================================================

With ``caught`` set, a link error keeps the parity of the data as sent, and
the random form makes sure at least one beat group disagrees. With it clear,
the parity matches the corrupted data and only the ECC can see the error. A
stuck pin with ``on_link`` clear is dead inside the stack. Writes store the
stuck value after the parity check and reads send it with matching parity, so
the ECC sees at most one bad symbol per codeword. With ``on_link`` set the pin
is dead on the wires, so the receiver compares against the sender's parity and
a write or read that changes an odd number of bits in a beat group shows a
parity error. Cell errors stay in the array until the line is rewritten.
Random command parity errors spare the error state, because a bad clearing
write would raise no alert and recovery would never start.

Owed commands
-------------

The model keeps its own list of what the controller owes it. Every read,
write and mode-register write that it drops (the failing command or one
dropped in the error state) joins the list, keyed by command, bank, row and
column, or by mode register. The row of a dropped RD or WR is the row of the
last ACT the model received for that bank, executed or not, because that is
the row the controller meant. A resend that is dropped again is the same
entry. The list is kept in command-window order. A dropped command joins at
the end, except a write-parity resend (a WR to a line whose last write took a
write-parity error and has not yet been stored cleanly or given up after its
fourth error), which takes the place of that write's first WR. For example,
when WR A takes a write-parity error, WR B fails command parity and A's
resend is dropped behind it, A is still owed ahead of B. When the model later executes a command that matches an entry, the
entry leaves the list and counts as a replay. A replayed RD or WR that is not
the oldest owed RD or WR is counted in ``replay_order_errors()`` and printed,
because the interface specification requires replay in the original order.
Dropped refreshes are counted per bank and made good by any later REFPB of
that bank (or REFAB), which is all the refresh manager promises.

Each alert adds a ``recovery_t`` record with the failing command as it was
sent, its slot, its cycle and the alert cycle. The record takes the cycle of the first replay
of any kind after it, the first and last replayed RD or WR, and whether the
bank of that first RD or WR was under a per-bank refresh at some point after
the alert (``refresh_wait``), which is the case of the interface that no
controller can make faster. A maintenance command that fails in a cycle whose
column command the model executed records that column command
(``beside_valid``, ``beside_kind`` and ``beside``), so a test can check that it
was not replayed. Replays are charged to the latest record only, so a
recovery that an alert restarts keeps no replay time of its own.

For example, the alert-to-first-replay time of the last recovery is::

  ilo_stack_pkg::recovery_t rec = u_stack0.recovery(u_stack0.recovery_count() - 1);
  int latency = int'(rec.first_column - rec.alert_cycle);

Other hooks
-----------

==================================== ==============================================
Hook                                 Use
==================================== ==============================================
``set_timing``, ``get_timing``       timing parameters and latencies
``test_timing()``                    the test timing set
``set_postpone(limit)``              refresh postponement limit (default 8)
``set_phy_rd_delay(delay)``          PHY read delay, 0 to 7
``set_listen(on)``                   ignore the inputs while off, for example
                                     while the controller is in reset or leaves
                                     an unknown state, and cut the writes whose
                                     data is due (Controller reset)
``set_seed(seed)``                   restart the fault generator
``map_line(line, hash)``             line address to bank, row and column
``peek(addr, data, check)``          stored line, returns 1 if it was written
``poke(addr, data, check)``          store a line
``forget(addr)``                     unwrite a line
``mode_register(addr)``              last value written by MRW
``now()``                            cycle number
``violation_count()``                all violations
``violations_of(rule)``              violations of one rule
``tight_count(rule)``                command pairs exactly at the spacing of a
                                     timing rule
``cmd_count(kind)``                  executed commands of a kind
``dropped_count(kind)``              commands of a kind dropped by the error state
``alert_count()``, ``wpe_raised()``  alerts and write-parity errors raised
``writes_cut()``                     executed WRs whose data a controller
                                     reset cut off
``injected(kind)``                   faults applied (``cmd_parity``,
                                     ``write_parity``, ``link``, ``read_loss``,
                                     ``stuck_pin``, ``cell``)
``in_error_state()``                 the stack drops commands
``owed_left()``                      dropped reads, writes and MRWs not yet executed
``forget_owed()``                    clear the owed list after a controller reset
``replay_count()``                   executions of owed commands
``replay_order_errors()``            owed reads and writes executed ahead of an
                                     older owed one
``owed_refresh_count()``             REFPB executed on a bank that an owed read
                                     or write still needs
``recovery_count()``,                alerts raised and what followed each one
``recovery(i)``
``refresh_owed(bank)``               dropped REFPB of a bank (-1: REFAB) not yet
                                     made good
``line_reads(addr)``,                executed RD and WR, and dropped RD and WR,
``line_writes(addr)``,               of one line
``line_drops(addr)``
``set_cmd_log(on)``,                 every executed command and every write-parity
``next_cmd_record(record)``          error (kind ``CMD_NOP``, with the cycle of its
                                     WR) from now on, oldest first
``probe_read(bank, row)``,           whether a RD to ``bank`` on ``row`` would have
``read_was_legal(cycle)``            met every rule in a cycle, recorded each cycle
                                     until ``probe_read(-1, row)``
``ref_debt(bank)``                   refreshes a bank owes now
``ref_worst_lag()``                  largest debt seen
``report()``                         summary lines
==================================== ==============================================

A test uses it like this::

  u_stack0.set_timing(timing);
  u_stack0.set_postpone(8);
  // Next read: one bad symbol per codeword, caught by parity
  u_stack0.link_error(1, -1, 1'b1);
  ...
  if (u_stack0.violation_count() != 0) $fatal(1, "stack rule violated");

Self-test
---------

``make -C dv/unit/stack`` builds the testbench ``dv/unit/stack/ilo_stack_tb.sv``
into ``build/unit/stack`` and runs it (``BUILD`` and ``SEED`` can be given).
It drives one large and one small instance directly. It runs legal traffic at
the minimum spacings of the test timing set and expects no violation. Then
for each timing rule it plays one sequence at the minimum gap (no violation)
and one cycle closer (exactly one violation of that rule and nothing else),
and it breaks each state, slot, field, parity and write-data rule once. It
also covers the alert sequence, the counted, clearing-write and replay
faults with the owed list and the recovery record, the write and read round
trip with ``wl``, ``rl`` and a PHY read delay, a WR cut by a reset, the command log and the read
probe, the backdoor and the address map, every directed
fault and every random rate on a fixed seed, and the refresh count with its
credit limit. Expected data and parity come from an independent pin and beat
view of the data word in the testbench. The expected violations are printed
too, so the run raises Verilator's error limit. It ends with the line
``ilo_stack_tb: N passed, N failed`` and fails on any wrong count. Building
takes about a minute and the run well under a second.
