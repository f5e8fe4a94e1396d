Formal proofs
=============

SymbiYosys proves the handoffs that simulation reaches least often: the
ordering of the control unit's queues, the coefficient bank binding, the kill
handshake, the FFT ring slots and the deinterleaver's column pool. Each proof
lives in its own folder under ``formal/`` with a harness that instantiates
the unit or the submodule holding the state, a ``.sby`` script and a README
with the property table. ``make formal`` runs every finished task and fails
unless each one ends PASS. The column pool proof is not finished and is not in
the target (see below). Yosys reads the RTL through ``read_slang``, so the RTL and
checker files are read as they are.

A harness keeps its own reference of the state under proof, written from the
specification (counters, shadow queues, owner per slot or column), and
asserts that the design's outputs agree with it in every cycle. The
environment is stated as assumptions on the unit's inputs. Every property
also exists as concurrent SVA in the unit's bound checker so that the
simulators run it. The assertions that the checkers lacked are in
``ssn_ctl_queues_sva``, ``ssn_ctl_coef_sva``, ``ssn_ctl_kill_sva`` and
``ssn_fft_ring_sva``, bound beside the units' checkers. Each task has cover points that show the interesting cases are
reached within its depth, so that a pass cannot come from assumptions that
exclude everything.

Results
-------

.. list-table::
   :header-rows: 1

   * - Proof
     - Design under proof
     - Size
     - Depth
     - Result
   * - Descriptor and completion queues
     - ``ssn_ctl_burst``
     - ``DESC_DEPTH`` = 4
     - 20 cycles
     - PASS, bounded
   * - Coefficient bank binding
     - ``ssn_ctl_coef``
     - 2 banks, up to 4 holders
     - unbounded
     - PASS, complete
   * - Kill handshake
     - ``ssn_ctl_burst`` and ``ssn_ctl_track``
     - ``DESC_DEPTH`` = 4
     - 20 cycles
     - PASS, bounded
   * - Ring slot ownership
     - ``ssn_fft_pipe``, butterflies cut
     - one pipeline, 4 slots
     - 16 cycles
     - PASS, bounded
   * - FIFO on a two-port RAM
     - ``ssn_fifo_ram``
     - ``DEPTH`` = 2, 3, 5 and 6
     - unbounded
     - PASS, complete
   * - Column pool ownership
     - ``ssn_deint``
     - 96 lanes, 104 columns
     - 24 cycles
     - not finished, not in ``make formal``

What each proof shows
---------------------

Queues. Descriptors leave in post order with consecutive sequence numbers and
are offered from the cycle after acceptance. The abort mark leaves with its
descriptor, the abort result matches the counters, a trailer in the same cycle
wins, and every trailer gives exactly one record, which is popped in order.
Outstanding descriptors never exceed ``DESC_DEPTH``, so a trailer always finds
room in the completion queue. The check runs 20 cycles. The cover task
reaches a full queue, a credit refusal and the fifth post by cycle 21.

Coefficient banks. The bank status equals a reference of valid bit, set,
lookahead and holder count in every cycle. As a result a bound bank is never
written or committed, a window write in the cycle that binds its bank is
refused and changes nothing, a commit in the cycle of a window opening is
seen by the binding, and the bound bit clears when the last holder releases.
This proof is complete (``abc pdr``).

Kill handshake. A kill bit is set only for a sequence number in the chain, it
stays set until that trailer arrives, and it is clear in the next cycle. An
abort in the trailer's cycle reports done and sets nothing. Timeouts are kept
short so that they fire within the depth.

Ring slots. A pipeline takes a slot only while it is free, writes bins and
reads pilots back only while it holds it, and its busy bits equal the owner
model, so every slot is free again after its free or release.

RAM FIFO. Every entry leaves exactly once, unchanged and in order, and the
count, valid and ready match those of ``ssn_fifo`` in every cycle. The RAM is
never written when full, never read when empty, and never has both ports on
one word.

What they leave out
-------------------

* The bounded proofs say nothing past their depth. Sequence numbers do not
  wrap within 20 cycles, and the ring proof does not hold all four slots at
  once.
* The queue proof cuts the static descriptor check to a free verdict, and it
  narrows the payload to a three-bit tag. Register timing is modelled as one
  post at a time with pops at least two cycles apart, and sync never takes in
  two cycles running. Without the last rule ``ssn_ctl_queue`` shows a one-cycle
  gap in ``ctl_sync_valid_o`` while a descriptor is queued (see the README of
  the queue proof). The block cannot reach it, because sync drops its ready
  after a take.
* The ring proof cuts the butterflies and the output stage. Bins may leave at
  any time inside their frame, and the frame and pilot counts are free.
* The column pool proof is not done. Its first claim is about 50 cycles deep
  behind the header's serial divisions, so the bounded run is vacuous and its
  cover task fails. Cutting the divider and the row assembly is the next step.
* Progress holds only within the unit, given an environment that cooperates.
  Progress of the chain as a whole is measured by the top-level tests.
* Reset is applied only in the first cycle.
