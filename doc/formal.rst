Formal checks
=============

``make formal`` proves three small blocks whose faults simulation finds
late: the flop FIFO (``ilo_fifo``), the round-robin arbiter (``ilo_rr_arb``)
and the allocation-age matrix of the scheduler queues (``ilo_sched_age``).
Each has a harness in ``dv/formal`` that instantiates the block at a small
size, keeps an independent model beside it and states the properties as
clocked single-expression assertions, which is the form that Yosys with
slang reads. SymbiYosys runs each proof with the ``abc pdr`` engine, so the
proofs are unbounded, not bounded to a depth. Any result other than PASS fails
the target.

============ ============== ==========================================================
Harness      Size           Properties
============ ============== ==========================================================
``fifo``     4 x 4 bits     count, ready and valid match a shift-register model, and
                            the head always equals the model's head, so nothing is
                            lost, duplicated or reordered
``age``      4 entries,     every winner is older than every other candidate of its
             2 pickers      pick, at most one winner, a winner whenever there is a
                            candidate; the model is an ordered list of live entries
``rr``       4 requesters   one-hot grant among requests, and a request that stays up
                            is granted within four accepted grants
============ ============== ==========================================================

The harnesses assume what the blocks' users guarantee: the age matrix
allocates at most one free entry per cycle and offers only live entries as
candidates. Formal runs start in reset and may reset again at any cycle.

The same harnesses also run in Verilator (``formal-sim``), driven by a random
stimulus of 20,000 cycles with resets in mid-run, so every property is also
checked as a concurrent assertion in simulation.

What is not proved: the queues, hazard chains, reorder buffer and retry
engine at the channel level. Their ordering and loss rules are checked by the
scoreboard of the top-level tests and, for the recovery protocol, by the
Murphi models (recovery model document).
