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
``cfg_i``        in     ``dead_pin_cfg_t``   ``set`` and ``clear`` are one-cycle
                                             pulses from a ``DEAD_PIN`` write,
                                             ``pin``, ``level`` and
                                             ``threshold`` the register fields
``obs_i``        in     ``pin_obs_t``        one observation per read result
                                             with data, from ``ilo_rd_return``
``dead_pin_o``   out    ``dead_pin_t``       the mark, from a register
``mark_next_o``  out    ``dead_pin_t``       the value ``dead_pin_o`` takes in
                                             the next cycle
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
decides:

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
registers and change in the cycle after the observation or pulse.

The observation of a read result comes one cycle after the result, so with
``dead_pin_o`` the read that follows the completing one back to back would
still be judged without the mark. The data paths therefore take
``mark_next_o``, which is ``dead_pin_o`` one cycle early. The read path uses
it in the cycle of the observation, which is the cycle after the completing
result, as the interface specification requires. The path from the
observation register through the run compare joins the read path's
acceptance term, which is a few gates before the result leaves, and the
write path registers it at once.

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
value the model's mark takes next. Write parity with a marked pin is checked
on the write data path against a parity computed in the testbench from the
pin and beat view of the word, with the pin forced to its level or kept as
driven by the testbench's own copy of the parity choice, whose stack raises
write-parity errors for a pin stuck on the link or inside the stack (data
path document, Verification).

The top-level runs of the dead-pin tests were not repeated after these
changes, because the scoreboard's detector counts only decoded tries while
the specification counts every try whose data arrived. With the scoreboard
changed as the specification reads (in a scratch copy), ``dead_pin_stream``
small seed 1 passes and ``random_errors_link`` small seed 4 was off by one
read, the read right after the completing one, which ``mark_next_o`` now
covers.
