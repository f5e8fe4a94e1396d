Control unit
============

``ssn_ctl`` is where firmware meets the chain. It owns the AXI4-Lite
registers, the descriptor and completion queues, the coefficient bank state,
the per-burst timing that gives ``t_done`` and the timeouts, and the kill and
drop bits.
Everything it does is specified in the interface specification (sections
Descriptors, Completions, AXI4-Lite, Register map, Aborts and timeouts,
Coefficients, Soft combining, Reset and Requests that meet). This note
explains how the RTL
does it.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``ssn_ctl_axil``
     - AXI4-Lite handshakes. Readies and responses come from flops. A request
       is seen in one cycle and accepted in the next, and the register side
       gets a one-cycle pulse with the captured address and data.
   * - ``ssn_ctl_regs``
     - Address decode, settings, staging registers, sticky errors, interrupt
       status, the eleven counters and the read mux. It hands posts, pops,
       aborts and coefficient accesses to the modules below.
   * - ``ssn_ctl_check``
     - Static descriptor checks and the soft-buffer range, three register
       stages.
   * - ``ssn_ctl_burst``
     - Sequence counters, both queues, abort marks, completion records.
   * - ``ssn_ctl_queue``
     - First-word-fall-through queue on ``ssn_ram_1r1w`` with a two-entry
       output buffer in flops. It is used three times.
   * - ``ssn_ctl_track``
     - Schedule queue, last-sample stamps, timeout walker, kill and drop
       bits.
   * - ``ssn_ctl_coef``
     - Valid bit, set, lookahead and holder count of each bank.

Queues and credit
-----------------

Four 8-bit counters carry the whole queue state: the next sequence number to
post, the head of the descriptor queue, the next trailer expected and the head
of the completion queue. Queued, in-chain, waiting and outstanding counts are
differences of these, so they can never disagree with each other. A post is
checked in three stages. The product ``ncw``·E takes the first two in
``ssn_mul``, while ``nsym``·ndata and its product with Qm are formed beside
it. The verdict in the third cycle after acceptance compares the queue and
outstanding counts with ``DESC_DEPTH``. A descriptor stays
outstanding until firmware pops its completion, so the completion queue can
never overflow and ``out_ctl`` needs no ready.

The soft-buffer fields are checked beside the others. ``soft`` = 3 is refused
at once, and so is ``soft`` = 1 or 2 when ``SOFT_ENTRIES`` is 0. The range
rule ``sbuf`` + ceil(``ncw``/G) <= ``SOFT_ENTRIES`` is checked in its
equivalent form ``ncw`` <= (``SOFT_ENTRIES`` - ``sbuf``)·G, because G =
``LANES``/Z is a power of two and the right-hand side is then a shift of a
5-bit difference. The first stage registers that difference (its sign shows
an ``sbuf`` past the last entry) and the shift amount, the second compares,
and the verdict takes the result in the third stage with the other checks.
For example, at 384 lanes and Z = 48 (G = 8) with ``SOFT_ENTRIES`` = 8,
``sbuf`` = 4 takes up to 32 codewords and 33 are refused. The package names
the descriptor field ``soft_mode`` because ``soft`` is a reserved word.

The queues keep their two oldest entries in flops. This lets the head change
in the cycle after a pop and a record written into an empty queue be readable
in the next cycle. The rest sit in the RAM and are read ahead. At
``DESC_DEPTH`` = 32 the completion queue (155 bits wide) maps onto four
``fakeregfile_32x46`` macros.

Abort marks of queued descriptors are a bit vector indexed by position behind
the head, shifted on each take. An abort in the cycle of the take is ORed into
the outgoing ``flags.aborted``, which is the one field of ``ctl_sync_burst``
that may change while it is offered.

Coefficient banks
-----------------

Each bank has a holder count instead of a single bound bit, because a burst
can bind a bank while an earlier one still holds it. A commit is applied
before the binding decision of its cycle, and the binding decision comes before
the window write's check. This gives the outcomes of the specification's table
without any extra state. A release is counted after both, so a write or commit
in the cycle of the last release still sees the bank bound.

Sync's bind request and the estimator's release are registered on entry, so
"its cycle" above is the cycle after they arrive at the ports. The answer
(``ctl_sync_bind_ok_o``, ``ctl_sync_bind_bank_o``) is registered as well and
pulses ``BIND_LAT`` (2) cycles after the request. A refused request gives no
pulse, and sync reads the answer at that fixed distance.

Timing, timeouts, kill and drop
-------------------------------

Sync reports each burst's last sample index in order. The schedule queue holds
these, and its head is compared with the live sample count every cycle. The
ingress time stamp and event pulses are registered on entry, so the count
compared here, the ``TIME`` and ``SAMPLE_COUNT`` view and the input counters
are one cycle behind the ingress ports. The count holds the sets taken, so the
last sample has arrived when the count first exceeds its index (index 3015
arrives as the count goes to 3016). We then store the cycle number in a stamp
table indexed by the low bits of the sequence number. The count reaches us
``PORT_CTL_LAG`` (3) cycles after the sample's port cycle, so a burst that
waited at the head is stored that many cycles back, at the port cycle. The lag
is defined once, in ``ssn_pkg``, and the ingress builds its count path to us
from the same constant. A burst without data has
already arrived when it reaches the head and is stored with the current cycle. Outstanding bursts never share an index,
because there are at most ``DESC_DEPTH`` of them. ``t_done`` is the cycle
number minus the stamp of the burst at the head of the chain, read from flops
in the trailer's cycle.

Only the oldest burst in the chain that is not yet killed can time out
first, so one walker checks one burst at a time. Its stamp is registered, and
so is the cycle number less ``TIMEOUT``, so the compare is one subtraction and
the stamp's read and the subtraction of ``TIMEOUT`` sit in different cycles.
The price is that a kill lands at least two cycles after the stamp is taken
(``PORT_CTL_LAG`` + 2 after the port cycle of a waiting burst) and one cycle
after the walker reaches the burst. The specification states this exactly.

The 256 kill bits are flops. Abort and timeout set them only for sequence
numbers in the chain, and the trailer clears its bit. The trailer's clear is
written last, so it wins over a set in the same cycle. The reason bits for the
record live in the stamp table.

The 256 drop bits (``ctl_drop_o``) sit beside them and follow the same rules.
Ingress reports a history overrun with the sequence number of the burst it
was feeding (``ingress_ctl_overrun_seq_i``). We take that pulse straight from
the port, not from the entry register of the counters, so the bit is set in
the cycle after the overrun when the burst is in the chain, and an overrun of
a burst that has left the chain, or was never taken, is ignored. The burst's
trailer clears the bit and wins over an overrun of that burst in its cycle.
The decoder reads the bit when a soft group's load starts and writes nothing
back into the soft buffer while it is set. The completion's ``drop`` flag
still comes from the trailer, not from this bit.

RAM mapping
-----------

``ssn_ram_1p`` and ``ssn_ram_1r1w`` keep a flop array up to 4,096 bits. Above
that, a constant function picks the macro shape whose tiles take the least
area in the layout, each counted with its LEF outline and the placement halo
around it (then the fewest wasted bits, then the fewest macros), and a
generate tiles it in width and depth with a registered row select. The
two-port wrapper leaves out the 128 x 64 register file, whose pins sit on one
short edge, because the router could not reach them among the channel
estimator's 72 copies (Synthesis, section RAM macros). The models in ``rtl/common/macros`` are our own and
are for simulation only. Synthesis must take the macros as black boxes from
their LEF and Liberty views.

Verification
------------

``dv/ctl/tb_ssn_ctl.sv`` drives the unit through a class-based AXI4-Lite
manager and an emulation of sync (take, bind, schedule), chest (release) and
out (trailers). ``tb_ssn_ctl_pkg`` holds a cycle-level reference model written
from the specification. It steps on every clock edge with what the unit saw
there, checks every output (descriptor offered, bind answer, kill bits,
``irq_o``, coefficient port, settings), and predicts every read and every
response. Directed cases cover every register and refused access, each static
check alone (the smallest E at every ``kb`` and Z, z above ``LANES``, an
antenna the build lacks, ``nsym`` = 3), full queue and credit, each row of
the meeting table, aborts in every state, timeouts at and after the trailer's
cycle, and reset with an access in the first cycle after it. The soft
checks are run at every Z the build takes, each with ``sbuf`` + g exactly at
``SOFT_ENTRIES`` and one codeword past it, beside ``soft`` = 3 and a
4090-codeword burst. Further cases read back ``DESC3``, pass flags 6 and 7
from a trailer to ``CPL0``, and drive overruns of bursts in the chain,
queued, completed or unknown, one that meets its trailer, and a reset. Random
traffic follows, with a reset in the middle, and its overruns name recent or
random sequence numbers. Four builds run: the default (8 soft-buffer
entries), 96 lanes with 4 queue entries and 16 soft-buffer entries, 4
antennas at 192 lanes with 32 queue entries and 1 soft-buffer entry, and the
default without a soft buffer. ``ssn_ctl_chk`` checks the handshakes, the
queue counts and order, the credit rule, the descriptor stream, and the kill
and drop bits. In every top-level test ``ssn_top_chk``
asserts in every cycle that the count reaching the stamp table holds exactly
the sets taken on the ports up to ``PORT_CTL_LAG`` cycles before. The kill proof (``formal/ctl_kill``) covers the drop bits as
well. ``dv/ctl/tb_ssn_ram.sv`` runs both RAM
wrappers at flop and macro sizes against a plain array.

No test counts a counter up to 0xFFFFFFFF. ``ctl_saturate`` instead forces
each counter's storage to 0xFFFFFFFD for one cycle and then raises its event
four times through the unit's ports, so the counter reads 0xFFFFFFFE and then
stays at 0xFFFFFFFF (Verification, section Requests that meet).
