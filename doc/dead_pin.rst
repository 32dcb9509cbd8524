Dead-pin mark
=============

A pin that is stuck on the link costs one symbol per codeword, which the
RS(36,32) code corrects, but it also fails beat-group parity on almost every
transfer. Without help, every read would take three link retries before ECC
decides, and every write three write-parity resends before it counts as
stored. Each pseudo-channel therefore keeps one dead-pin mark in
``ilo_dead_pin``. The write path sends parity as the stack will receive it
with that pin at its stuck level, and the read path accepts a parity failure
without a retry when ECC has corrected nothing but the marked pin. The rules
seen at the ports and registers are in the interface specification (Data
layout). This document covers the unit.

Ports
-----

================ ====== ==================== ==================================
Port             Dir    Type                 Meaning
================ ====== ==================== ==================================
``cfg_i``        in     ``dead_pin_cfg_t``   ``set`` and ``clear`` are high in
                                             the access phase of a
                                             ``DEAD_PIN`` write that changes
                                             the mark, with the written
                                             ``pin`` and ``level``.
                                             ``threshold`` is the register
                                             field
``obs_i``        in     ``pin_obs_t``        one observation per read result
                                             with data, from ``ilo_rd_return``
``dead_pin_o``   out    ``dead_pin_t``       the mark, from a register
``mark_next_o``  out    ``dead_pin_t``       the value ``dead_pin_o`` takes in
                                             the next cycle, leaving out a
                                             register write
``mark_event_o`` out    logic                one cycle, the hardware set the
                                             mark
================ ====== ==================== ==================================

In ``ilo_channel`` the mark is ``dead_pin_o`` of the channel, for the
registers. ``ilo_wr_data`` and ``ilo_rd_return`` take ``mark_next_o``. The configuration comes in on
``dead_pin_cfg_i`` and the event leaves on ``dead_pin_mark_o``, both for the
error log and the register block.

Observations
------------

``ilo_rd_return`` raises ``obs_i.valid`` with every read result whose data
arrived, link failures included (the interface specification, Channel
events). ``single_pin`` says that the read was corrected and every corrected
symbol of both codewords is symbol ``pin``. ``level_valid`` says that the 16
bits received on that pin were all equal, and ``level`` gives the value. So
an observation is one of three kinds for us:

=============================== =============================================
Observation                     Effect
=============================== =============================================
``single_pin``, ``level_valid`` pin read: extends the run on the same pin and
                                level, otherwise starts a run of one
``single_pin`` alone            ends the run
neither                         none (clean, several pins, uncorrectable)
=============================== =============================================

Operation
---------

The unit holds the mark (valid, pin, level) and the run (length, pin,
level), all reset to zero. In each cycle the first of these that applies
decides, so a register write wins over a run that completes in its cycle
and no event is raised for that run:

#. ``cfg_i.set`` with ``cfg_i.pin`` below 36 sets the mark to
   ``cfg_i.pin`` and ``cfg_i.level`` and clears the run.
#. ``cfg_i.clear`` clears the mark and the run. While the mark is clear
   its pin and level are zero. The register refuses a set with a pin of 36
   or more, and should one arrive anyway it is taken as a clear.
#. While the mark is set or ``cfg_i.threshold`` is 0, the run is held at
   zero.
#. A pin read extends or starts the run. If the new length reaches
   ``threshold``, the mark is set to that pin and level instead,
   ``mark_event_o`` is raised in the next cycle and the run is cleared.
#. A ``single_pin`` observation without ``level_valid`` clears the run.

The run length is 8 bits wide like the threshold, and it never passes the
threshold, so it cannot wrap. ``dead_pin_o`` and ``mark_event_o`` come from
registers and change in the cycle after the observation or write.

The error log drives ``set`` and ``clear`` straight from the APB access
phase, not from a register, because the specification lets a write decide
against a run that completes in the same cycle. It raises them only for a
write whose mark differs from ``dead_pin_o`` (a pin of 36 or more counting
as no mark). A write of ``THRESHOLD`` alone, or any write that gives the
mark its present value, therefore neither restarts the run nor touches the
parity choice of the write path. For example, with ``THRESHOLD`` 20 and a
run of 8 on pin 4, a write of 8 to ``THRESHOLD`` with only byte 3 strobed
keeps the run, and the next pin read on pin 4 marks it. ``threshold`` is
registered, so it applies from the cycle after the access phase.

The observation of a read result comes one cycle after the result, so with
``dead_pin_o`` the read that follows the completing one back to back would
still be judged without the mark. The data paths therefore take
``mark_next_o``, which is ``dead_pin_o`` one cycle early for a hardware
mark. It leaves out a register write, whose ``set`` and ``clear`` come from
the APB port late in the cycle and would otherwise run on into the read
path's acceptance term, the worst path of ``ilo_rd_return``. The data paths
see a written mark from the cycle after the access phase, as the registers
do. The price is one case: a run that completes in the cycle of a write
that sets or clears the mark gives its pin to ``mark_next_o`` for that
cycle, although the write decides the mark. A read result judged in that
cycle can then be accepted on the run's pin, and write data on the PHY two
cycles later can leave that pin out of parity. The data are right either
way, because the decoder corrected the pin. The read path uses
it in the cycle of the observation, which is the cycle after the completing
result, as the interface specification requires. The path from the
observation register through the run compare joins the read path's
acceptance term, which is a few gates before the result leaves, and the
write path registers it at once. To keep that path short, whether a grown
run or a new run of one would reach ``threshold`` is worked out from the
registered run alone, so the observation meets only the compare of its pin
and level with the run's and the final select.

The write path registers a one-hot copy of the marked pin before its parity
stage, to keep the fan-out to 576 data and check bits off the parity path.
So a new mark is used for write data on the PHY from the second cycle after
``mark_next_o`` changes, which is the third cycle after the completing read
result.

Write parity with a marked pin
------------------------------

In beat group ``g`` the marked pin carries four bits, and four bits of one
level XOR to zero. So the parity the stack computes on what it receives is
the parity of the other 35 pins, whatever the level, and ``ilo_wr_data``
sends exactly that. It masks the four bits of the marked pin out of each
beat group before the parity tree. The level is not used by the write path.
It is kept for software, which learns from it how the pin failed, and for the
read path.

A pin can also be stuck inside the stack, behind its receivers. Reads then
carry good parity (the stack computes it on what it sends) and are corrected
on that pin, so the detector marks the pin like a link pin. But the stack
checks write parity on the bits we drive, and parity without the pin fails
whenever the pin's four bits in a beat group have odd parity, which is 15
words in 16. Without help every such write would take three resends.

So ``ilo_wr_data`` keeps a parity choice for the marked pin, ``left out`` or
``kept in``, which starts as ``left out`` whenever the mark changes. For each
word on the PHY it records, in a 32-entry shift register, whether the marked
pin had odd parity in some beat group (``odd``, the only case where the two
choices differ), the choice used and a generation bit that flips with every
mark change. When ``phy_wpe_i`` comes, the word sent ``WPE_LAT - WL`` cycles
earlier is looked up. If it was odd, and was sent under the current choice
and mark, the choice switches. Its failure says that the stack saw the pin
the other way. A write-parity error on another pin can switch the choice the
wrong way, and the next odd word then fails and switches it back, so a
wrong switch costs one more resend. The choice is used for write data on the
PHY from the second cycle after the error.

============================ ===============================================
Pin                          What happens after the mark
============================ ===============================================
stuck on the link            ``left out`` matches the stack, no error
stuck inside the stack       the first odd write fails and switches to
                             ``kept in``, later writes match
another pin's parity error   may switch the choice, the next odd write
on an odd word               switches it back
============================ ===============================================

The choice is not visible in a register. ``ilo_wr_data`` asserts that it is
``kept in`` only while a mark is set.

Assertions
----------

``ilo_dead_pin`` asserts that ``set`` and ``clear`` never come together,
that a cycle with either raises no event, that ``mark_next_o`` is the next
mark in every cycle without a write,
that an observation's pin is below 36 when ``single_pin`` is set, that
``level_valid`` implies ``single_pin``, that a valid mark always names a pin
below 36, that a run grows only while below the threshold and that the
outputs are never unknown after reset.

Verification
------------

The datapath unit testbench (``make unit-ecc``) drives ``ilo_dead_pin``
against its own model of the run rules with random observations, register
pulses and thresholds, including threshold 0 and 1, thresholds written
without a pulse, pins of 36 and more, and a run that completes in the cycle
of a register write. It also checks ``mark_next_o`` in every cycle against the
value the model's mark takes next, or in a cycle with a pulse the value that
the run rules alone give. Write parity with a marked pin is checked
on the write data path against a parity computed in the testbench from the
pin and beat view of the word, with the pin forced to its level or kept as
driven by the testbench's own copy of the parity choice, whose stack raises
write-parity errors for a pin stuck on the link or inside the stack (data
path document, Verification).

At the top level (small build) ``dead_pin_mixed``, ``dead_pin_cells``,
``dead_pin_sw`` and ``dead_pin_nomark`` pass. ``dead_pin_stream`` seed 1 and
``random_errors_link`` seed 4 still fail, because the scoreboard's detector
counts only the tries that went to the decoder, while the interface
specification counts every try whose data arrived. With the scoreboard's
detector changed as the specification reads, both pass, and the error-log
counters of ``random_errors_link`` (147 link retries, 9 exhausted, 1,338
corrected) equal the model's. Before ``mark_next_o`` they differed by the
one read that came right after the completing one.
