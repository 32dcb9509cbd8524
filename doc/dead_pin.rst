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
``obs_i``        in     ``pin_obs_t``        one observation per completed
                                             read try, from ``ilo_rd_return``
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

``ilo_rd_return`` raises ``obs_i.valid`` once for every read try that
completes its read and in which ECC saw an error, that is with the
``rd_done`` of a corrected or poisoned result (never with ``RD_LINK_FAIL``,
never for a clean line). The other fields are:

================= ============================================================
Field             Meaning
================= ============================================================
``single_pin``    at least one symbol was corrected, and every corrected
                  symbol of both codewords has the index ``pin``
``pin``           that symbol index (0 to 35), zero when ``single_pin`` is low
``level_valid``   ``single_pin``, and the 16 bits received on ``pin`` (symbol
                  ``pin`` of both codewords as they came off the PHY) are all
                  equal
``level``         that bit value
================= ============================================================

A clean line raises no observation, so it neither extends nor ends a run. An
uncorrectable line, a missing beat on the last try and a multi-pin correction
arrive with ``single_pin`` low and end the run.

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
#. An observation with ``single_pin`` and ``level_valid`` extends the run if
   its pin and level match the run's and the run is not empty, and otherwise
   starts a run of one on its own pin and level. If the new length reaches
   ``threshold``, the mark is set to that pin and level instead,
   ``mark_event_o`` is raised in the next cycle and the run is cleared.
#. Any other observation clears the run.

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
below 36, that the run never passes the threshold and that the outputs are
never unknown after reset.

Verification
------------

The datapath unit testbench (``make unit-ecc``) drives ``ilo_dead_pin``
against its own model of the run rules with random observations, register
pulses and thresholds, including threshold 0 and 1, pins of 36 and more, and
a run that completes in the cycle of a register write. Write parity with a
marked pin is checked on the write data path against a parity computed in
the testbench from the pin and beat view of the word with the pin forced to
its level.
