Formal proofs
=============

SymbiYosys proves the handoffs that simulation reaches least often: the
ordering of the control unit's queues, the coefficient bank binding, the kill
handshake, the FFT ring slots, the deinterleaver's column pool and the
decoder's soft buffer. Each proof
lives in its own folder under ``formal/`` with a harness that instantiates
the unit or the submodule holding the state, a ``.sby`` script and a README
with the property table. ``make formal`` runs every task in ``FORMAL_TASKS``
and fails unless each one ends PASS within ``FORMAL_TIMEOUT`` seconds of wall
time (1,200 by default, because the depth-20 check of the queues took over
five minutes on a loaded machine, and the soft buffer's proof, about four
minutes of CPU time alone, ran past 900 s of wall time beside the tests).
``.ci/run`` runs the proofs at a higher priority than the tests for the same
reason. Yosys reads the RTL through
``read_slang``, so the RTL and checker files are read as they are.

A harness keeps its own reference of the state under proof, written from the
specification (counters, shadow queues, owner per slot, runs of columns), and
asserts that the design's outputs agree with it in every cycle. The
environment is stated as assumptions on the unit's inputs. Every property
also exists as concurrent SVA in the unit's bound checker so that the
simulators run it. The assertions that the checkers lacked are in
``ssn_ctl_queues_sva``, ``ssn_ctl_coef_sva``, ``ssn_ctl_kill_sva`` and
``ssn_fft_ring_sva``, bound beside the units' checkers, and in
``ssn_deint_chk`` and ``ssn_ldpc_soft_chk`` for the column pool and the soft
buffer. Where a proof cuts out a part of the
unit and assumes its rule instead, the checker asserts that rule. Each task
has cover points that show the interesting cases are reached within its depth,
so that a pass cannot come from assumptions that exclude everything.

``make formal`` runs 19 tasks: a check and a cover task for each of the
queues, the bank binding, the kill handshake, the ring slots, the column pool
and the soft buffer, four sizes and a cover task for the RAM FIFO, and the
multiplier's two widths. All 19 passed in one ``make formal`` run of 6 minutes
19 seconds wall clock and 5 minutes 35 seconds of CPU time, on the RTL and
proofs of commit ``430d57c``, on a machine shared with other jobs (load
average 26 to 29 on 8 cores). The soft buffer's ``prove`` task took 3 minutes
21 seconds of it.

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
     - ``ssn_deint``, rows and divider cut
     - 96 lanes, 104 columns
     - 16 cycles
     - PASS, bounded
   * - Soft buffer ordering
     - ``ssn_ldpc_soft``, data path removed
     - 96 lanes, 2 entries, 6 columns
     - unbounded
     - PASS, complete
   * - Product two enabled edges on
     - ``ssn_mul``
     - 6 x 6 signed, 7 x 5 signed by unsigned
     - 6 cycles
     - PASS, bounded

The multiplier's proof has no cover task. Its one check applies from the
second enabled edge of any trace, and planted faults made both of its tasks
fail (see the README of the multiplier proof).

Handoffs
--------

The table lists the queues and buffers that pass from one owner to another in
the block, and which of them a proof covers. The others are checked only by
their checker assertions in simulation.

.. list-table::
   :header-rows: 1

   * - Handoff
     - Unit
     - From, to
     - Proof
   * - Descriptor queue
     - ``ssn_ctl``
     - register file, sync
     - queues, bounded
   * - Completion queue
     - ``ssn_ctl``
     - chain trailer, register file
     - queues, bounded
   * - Kill bits
     - ``ssn_ctl``
     - abort or timeout, every unit of the chain
     - kill handshake, bounded
   * - Coefficient banks
     - ``ssn_ctl`` and ``ssn_chest``
     - loader, bursts that bind the bank
     - bank binding, complete. The estimator's reads of the bound bank are
       not proved.
   * - Sample history
     - ``ssn_ingress``
     - sample port, FFT feeder
     - none
   * - Symbol ring slots
     - ``ssn_fft``
     - FFT pipeline, merge, equalizer
     - ring slots, bounded
   * - Pilot history slots
     - ``ssn_chest``
     - pilot stream, time filter
     - none
   * - Context and result queues, skid buffer
     - ``ssn_eq``
     - chest stream, demapper
     - none
   * - Context queue
     - ``ssn_demap``
     - equalizer, deinterleaver
     - none
   * - Column pool
     - ``ssn_deint``
     - deinterleaver, decoder
     - column pool, bounded
   * - Group beat queue
     - ``ssn_deint``
     - deinterleaver, decoder
     - column pool (DATA beats leave in claim order)
   * - Job queue and output queue
     - ``ssn_ldpc``
     - decoder core, payload packing
     - RAM FIFO, complete at depths 2, 3, 5 and 6. Both queues are
       ``ssn_fifo_ram``. The output queue's depth of 2 is among these, the
       job queue's depth of 4 is not.
   * - Soft-buffer entries
     - ``ssn_ldpc``
     - loads of a store, loads of the combines after it
     - soft buffer ordering, complete at 2 entries of 6 columns
   * - Hard-decision buffers
     - ``ssn_ldpc``
     - decoder core, payload packing
     - none
   * - Feeder FIFO
     - ``ssn_ingress``
     - sample history, FFT pipeline
     - RAM FIFO (``ssn_fifo_ram``), complete at depths 2, 3, 5 and 6, not at
       the feeder's depth of 32
   * - Codeword slots
     - ``ssn_out``
     - decoder output, AXI4-Stream port
     - none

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

Column pool. The reference keeps the ring as three runs from the tail: the
decoder's columns, the closed columns whose DATA beat is queued, and the open
groups up to the head. A claim takes only free columns at the head, a chunk is
written only into a column of an open group, the oldest open group closes when
its DATA beat is queued, and the decoder receives the oldest closed group
whole, exactly once. The runs never overlap, so every column has at most one
owner. Within 16 cycles the cover task reaches a first claim in cycle 9, a
handover of a live and of a killed group, a write, a free of every decoder
column and a second claim that wraps the ring by cycle 15. A k-induction with
lemmas on the unit's pointers and queues is in the same folder, but its
induction step did not finish, so it is not part of ``make formal``.

Soft buffer. No bank sees a read and a write in one cycle, no entry column is
read while an earlier group still owes its write-back, every write-back goes
to a column that a group read and owes, and a group starts only when nothing
is owed. A record turns valid only in the cycle after the load of a group
that writes back into its entry, a store group finds its own entry and the
rest of its burst's range not valid, and a group that starts with its drop
bit set writes neither bank and changes no record. The proof is complete
(``abc pdr``), and its cover task reaches a combine that reads an entry an
earlier group wrote back by cycle 12.

What they leave out
-------------------

* The bounded proofs say nothing past their depth. Sequence numbers do not
  wrap within 20 cycles, the ring proof does not hold all four slots at
  once, and the column pool proof does not reach a third group.
* The queue proof cuts the static descriptor check to a free verdict, and it
  narrows the payload to a three-bit tag. Register timing is modelled as one
  post at a time with pops at least two cycles apart, and sync never takes in
  two cycles running. Without the last rule ``ssn_ctl_queue`` shows a one-cycle
  gap in ``ctl_sync_valid_o`` while a descriptor is queued (see the README of
  the queue proof). The block cannot reach it, because sync drops its ready
  after a take.
* The ring proof cuts the butterflies and the output stage. Bins may leave at
  any time inside their frame, and the frame and pilot counts are free.
* The column pool proof cuts the rows, the serial divider, the row setup
  counter and the pool's read-modify-write lookup. The rows are replaced by
  their rule (a chunk only for an open group, inside its stored columns, while
  the rows count as busy for it), which ``a_op_owned`` checks in simulation.
  The divisions may end in any cycle with any result, so every stored column
  count from 0 to 63 is covered, but a fault in the rows' column arithmetic
  is found only by the unit tests.
* The soft buffer proof is of two entries of six columns at 96 lanes, with
  bursts of fewer than 16 codewords. The entry and column counts only widen
  the addresses and counters, and the product's 50 columns and up to 16
  entries are checked by ``ssn_ldpc_soft_chk`` in every decoder and
  top-level run with the soft buffer. The decoder and loader around it are
  replaced by their rules, and the proof does not check the LLR values or
  the saturating sum.
* Progress holds only within the unit, given an environment that cooperates.
  Progress of the chain as a whole is measured by the top-level tests.
* Reset is applied only in the first cycle.
