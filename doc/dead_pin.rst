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
``mark_event_o`` out    logic                one cycle, the hardware set the
                                             mark
================ ====== ==================== ==================================

In ``ilo_channel`` the mark is ``dead_pin_o`` of the channel and goes to
``ilo_wr_data`` and ``ilo_rd_return``. The configuration comes in on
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
#. ``cfg_i.set`` with a pin of 36 or more, or ``cfg_i.clear``, clears the
   mark and the run. While the mark is clear its pin and level are zero.
#. While the mark is set or ``cfg_i.threshold`` is 0, the run is held at
   zero.
#. A pin read extends or starts the run. If the new length reaches
   ``threshold``, the mark is set to that pin and level instead,
   ``mark_event_o`` is raised in the next cycle and the run is cleared.
#. A ``single_pin`` observation without ``level_valid`` clears the run.

The run length is 8 bits wide like the threshold, and it never passes the
threshold, so it cannot wrap. Everything is registered, so ``dead_pin_o``
and ``mark_event_o`` change in the cycle after the observation or pulse.

The write path registers a one-hot copy of the marked pin once more before
its parity stage, to keep the fan-out to 576 data and check bits off the
parity path. So a new mark is used for write data on the PHY from the
second cycle after ``dead_pin_o`` changes, and from the third cycle after
the observation or register pulse that made it.

Write parity with a marked pin
------------------------------

In beat group ``g`` the marked pin carries four bits, and four bits of one
level XOR to zero. So the parity the stack computes on what it receives is
the parity of the other 35 pins, whatever the level, and ``ilo_wr_data``
sends exactly that. It masks the four bits of the marked pin out of each
beat group before the parity tree. The level is not used by the write path.
It is kept for software, which learns from it how the pin failed, and for the
read path.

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
pulses and thresholds, including threshold 0 and 1, pins of 36 and more, and
a run that completes in the cycle of a register write. Write parity with a
marked pin is checked on the write data path against a parity computed in
the testbench from the pin and beat view of the word with the pin forced to
its level.
