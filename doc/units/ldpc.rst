Decoder (ssn_ldpc)
==================

``ssn_ldpc`` is the layered offset min-sum decoder of the Decoder section of
the interface specification. It takes one codeword group at a time from the
column pool, loads it into the APP memory, runs layers 0 to ``Lr - 1`` one
circulant per cycle until every codeword of the group has converged or the
iteration cap is reached, and copies the information columns' hard decisions
into one of two output buffers. While that buffer drains to ``ssn_out`` the
next group loads and decodes. A group of ``LANES/Z`` codewords decodes side by
side, each in its own ``Z``-lane slice, so the cycle count of a group is that
of one codeword at every lifting size. For bursts with soft combining on, the
soft buffer beside the loader adds the LLRs kept from earlier transmissions
to each column on its way into the APP memory.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock, asynchronous active-low reset
   * - ``deint_ldpc_valid_i``, ``deint_ldpc_ready_o``, ``deint_ldpc_beat_i``
     - in, out, in
     - HDR, one DATA beat per codeword group, TRL (``ssn_group_t``)
   * - ``ldpc_deint_rd_valid_o``, ``ldpc_deint_rd_ready_i``,
       ``ldpc_deint_rd_col_o``
     - out, in, out
     - Pool read request, ``POOL_COL_W`` bits of column
   * - ``deint_ldpc_rd_data_i``
     - in
     - ``[LANES-1:0][LLR_W-1:0]``, all lanes of the column two cycles after the
       accepting cycle
   * - ``ldpc_deint_free_valid_o``, ``ldpc_deint_free_cols_o``
     - out
     - Frees ``COL_W``-bit count of columns at the pool's tail
   * - ``ldpc_out_valid_o``, ``ldpc_out_ready_i``, ``ldpc_out_beat_o``
     - out, in, out
     - HDR, one beat per information column of each codeword, TRL
       (``ssn_hard_t``)
   * - ``ldpc_out_bits_o``
     - out
     - ``[LANES-1:0]``, row ``r`` of the column in bit ``r``, zero above ``Z``
   * - ``ctl_kill_i``
     - in
     - Kill bit per sequence number
   * - ``ctl_drop_i``
     - in
     - Drop bit per sequence number, set from a history overrun until the
       burst's trailer arrives

Parameters are ``LANES`` (96, 192 or 384), ``LLR_W`` (5 to 7) and
``SOFT_ENTRIES`` (0 to 16, default 8). With ``SOFT_ENTRIES`` = 0 the soft
buffer, its RAM and the drop-bit register are not built, and ``ctl_drop_i``
is ignored.

Arithmetic
----------

The decoder works in units of its own LSB, and nothing is rounded inside it.
The decoder width ``D`` is ``LLR_W``, but at least 6. A channel LLR enters
multiplied by ``2^(D - LLR_W)``, so the decoder's LSB is 0.5 nat at
``LLR_W`` 5 and 6 and 0.25 nat at 7, and the min-sum offset of ``2^(D - 6)``
LSBs is 0.5 nat in every build. An offset of one LSB would follow the
demapper's step instead (1 nat at ``LLR_W = 5``, 0.25 nat at 7). With 5-bit
LLRs the bit-exact model then fails every frame of QPSK rate 1/5 at -2.8 dB
Es/N0, where floating-point offset min-sum fails one in 1,000. With the
offset at 0.5 nat it fails 12, 8 and 3 of 1,000 frames there at ``LLR_W`` 5,
6 and 7.

.. list-table::
   :header-rows: 1

   * - ``LLR_W``
     - ``D``
     - Channel LLR in the decoder
     - LSB
     - Offset
   * - 5
     - 6
     - ``2·L``, even values in ``±30``
     - 0.5 nat
     - 1
   * - 6
     - 6
     - ``L`` in ``±31``
     - 0.5 nat
     - 1
   * - 7
     - 7
     - ``L`` in ``±63``
     - 0.25 nat
     - 2

At ``LLR_W = 5`` the decoder is therefore the 6-bit decoder fed with doubled
LLRs. With ``T = 2^(D-1) - 1`` the channel LLRs lie in ``±T`` inside the
decoder. The widths are chosen so that one check message can outweigh any
single channel LLR. A parity column of degree one (columns 14 to 51) sees a
single check, so its decision can only be corrected when ``|R|`` exceeds
``T``.

.. list-table::
   :header-rows: 1

   * - Value
     - Width
     - Range
   * - APP ``A`` and ``Q``
     - ``D + 3``
     - ``±(2^(D+2) - 1)``, that is ``±(8T + 7)``
   * - Check magnitude ``min1``, ``min2``
     - ``D`` (unsigned)
     - 0 to ``2^D - 1``, that is ``2T + 1``
   * - Check message ``R``
     - sign and ``D`` bits
     - ``±(2^D - 1 - c)`` for the offset ``c``

For each edge of a layer:

#. ``Q = sat(A - R_old)``, saturated to the APP range.
#. The magnitude ``min(|Q|, 2^D - 1)`` enters the search for ``min1``,
   ``min2`` and the position of ``min1``. ``S`` is the product of the signs of
   ``Q``, with the sign of 0 taken as positive.
#. ``R_new = S·sign(Q)·max(m - c, 0)``, with ``m = min2`` on the edge of
   ``min1`` and ``min1`` on the others.
#. ``A = sat(Q + R_new)``, saturated to the APP range.

``R_old`` is zero in the first iteration. At ``LLR_W = 6`` a message reaches
62 against a channel LLR of at most 31, so a wrong bit at full confidence on a
degree-one column flips once the other edges of its check row reach 33. At
``LLR_W = 7`` a message reaches 125 against 63. The APP range is four times
the largest check magnitude, so the sum of a channel LLR and a few strong
messages fits before it saturates. Because ``|R_old|`` stays below the APP
limit, a saturated ``A`` never changes the sign of ``Q``. A filler column
starts at the largest APP value, so its ``Q`` and ``A`` stay above
``2^(D+2) - 2^(D+1)`` and its bit never flips. Started at its channel-LLR
value of 31 (``LLR_W = 6``), a filler bit would be overturned by a message
of 62.

Group flow
----------

Beats from the deinterleaver enter a two-entry register slice
(``ssn_skid``), so ``deint_ldpc_ready_o`` comes straight from a flop. A DATA
beat is taken from the slice only while the decoder is idle. The loader reads
the group's stored columns from the pool in ring order, at whatever rate the
pool grants, registers each column's data as it arrives and writes it into the
APP memory in the next cycle, sign extended and shifted up by ``D - LLR_W``
bits. Every pool column is freed (count 1) in the cycle its data arrives. The
read request, the frees and every other output of the unit come straight from
flops. Kill bits are registered on entry, and the group's own bit once more,
so the loader acts on a kill one cycle after the port shows it and the
decoder two cycles after.
In the cycles between arrivals the loader writes the constant columns the run
layers need, 0 to ``9 + Lr``: zero for columns 0 and 1 and for parity columns
that no stream bit reached, and the largest APP value ``+(2^(D+2) - 1)`` for
filler columns ``kb`` to 9. A load of a 42-layer group therefore takes about
55 cycles when the pool never stalls.

After the decode the information columns 0 to ``kb - 1`` are read once more and
their sign bits written to a hard-decision buffer (``kb`` cycles). The group
then becomes an output job. Header and trailer beats become jobs when they
arrive, so the job queue keeps them in order with the groups. The output side
sends each codeword of a job in index order, columns 0 to ``kb - 1``, moving
the codeword's slice down to lane 0. Back-pressure on ``ldpc_out`` only holds
the output side. With two hard-decision buffers, a second group can decode and
be copied while the first one waits. The job queue (four entries) and the output
queue (two entries) are ``ssn_fifo_ram`` queues. The two oldest jobs sit in
flops and the others in a two-port RAM. The output queue lives entirely in the
flops of its output stage, so the beat and bits on ``ldpc_out`` come straight
from registers. The trailer carries ``iters_max``, the
largest iteration count among the codewords sent for its burst, and the
burst's ``combined`` and ``soft_mismatch`` flags ORed into its flags. Every
other field of the header and trailer passes unchanged.

Soft buffer
-----------

``ssn_ldpc_soft`` holds ``SOFT_ENTRIES`` entries of 50 buffer columns, each
column ``LANES`` LLRs of ``LLR_W`` bits. Even buffer columns live in one
single-port bank and odd ones in another, each ``SOFT_ENTRIES·25`` words deep,
and column ``b`` of entry ``e`` is word ``25·e + b/2`` of its bank. Stored
column ``t`` of a group is buffer column ``t``, so the loader's pool reads
walk the entry in order. The records (valid, ``z``, ``kb``, codeword count
and ``H``, the columns held) are flops.

When a group of a store or combine burst is taken, its entry
``sbuf + ceil(cw_base/G)`` is registered, and in the next cycle the record is
compared with the group. A combine whose record is valid and equal in ``z``,
``kb`` and codeword count combines, and anything else is handled as a store.
Each pool read the loader issues in cycle ``t`` is followed by the read of
the same buffer column in ``t + 1``, skipped for a store and for columns at or
beyond ``H``, which then read as zero. The entry's data is registered in
``t + 2``, and in ``t + 3``, the loader's arrival stage, the soft buffer hands
back ``sat(entry + new)`` at ``LLR_W`` bits for a combine or the new LLRs for
a store, and the loader writes that value into the APP memory. The 7-bit
saturating add starts from two flops and adds no cycle, so the load takes as
long as without combining.

The same value goes into a three-word write-back queue. The write-back of
column ``i - 3`` is issued in the cycle that reads column ``i``, so the lag is
counted in columns read, not in cycles. Columns ``i`` and ``i - 3`` always lie
in different banks, so a read and a write never meet on one bank, even when
the pool port is busy or the column stream stops. An even lag would put them
on one bank whenever the reads run back to back, and a lag of one would need
the sum before it exists. After the group's last read the remaining three
write-backs drain one per cycle. With reads back to back the last one is
issued four cycles after the last pool read, which is the earliest cycle in
which the load can end, so the drain costs nothing. The decoder still takes
no beat until the soft buffer is idle, so no group reads an entry before the
one before it has written every column back.

The record is updated when the group's load ends. A store sets ``H = S``, a
combine sets ``H = max(H, S)``, and the record becomes valid with the group's
``z``, ``kb`` and codeword count. If the burst's kill bit was seen during the
load, the record is left not valid. A group whose load started while its
burst's drop bit was set reads and combines as usual but writes nothing back
and leaves the record as it was. The drop bit wins over a kill, because a
load that writes nothing cannot leave stale LLRs valid. A header of a store
burst clears the valid bits of ``sbuf`` to ``sbuf + ceil(ncw/G) - 1`` in the
cycle it is taken. Headers are taken only while the decoder is idle, so the
clear comes after every earlier load and before the burst's own.

Drop bits are registered on entry like the kill bits. The kill seen during a
load is the decoder's registered copy of the group's bit, two cycles after the
port, from the second cycle after the group is taken until its load ends. The ``combined`` and
``soft_mismatch`` flags of a combine burst are set when the record is compared
and cleared by the next header.

At 384 lanes, 6-bit LLRs and eight entries the banks hold 460,800 bits each.
The write-back queue and the entry register add 9,216 flops and the records
136.

Decoding pipeline
-----------------

Each edge of the schedule (one circulant) goes through the read side and,
once its layer's minimum search is complete, through the write side. The cycle
an edge is issued is ``t``, and ``t_last`` is the issue cycle of its layer's
last edge. ``k`` is the edge's position in its layer.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - RD0
     - ``t``
     - Scoreboard check, APP read; on the layer's first edge the check word read
   * - RD1
     - ``t + 1``
     - APP data, rotation by shift bits 4 to 0
   * - RD2
     - ``t + 2``
     - Rotation by shift bits 8 to 5; old check message ``R_old`` from the
       check word (zero in the first iteration)
   * - RD3
     - ``t + 3``
     - ``Q = sat(A - R_old)``
   * - RD4
     - ``t + 4``
     - ``min(|Q|, 2^D - 1)`` into the running min1, min2, index and
       sign product; ``Q`` and ``A`` into the Q memory
   * - RD5
     - ``t_last + 5``
     - New check word written
   * - WR0
     - ``t_last + 4 + k``
     - Q memory read
   * - WR1
     - ``t_last + 5 + k``
     - ``A = sat(Q + R_new)``, or the old ``A`` in a frozen slice. The
       position ``k`` comes from a counter, not from the Q memory, and
       both sums are formed before the sign of ``Q`` picks one
   * - WR2, WR3
     - ``t_last + 6 + k``, ``+ 7``
     - Rotation back by ``Z - shift`` in two stages; parity and change folds
   * - WR4
     - ``t_last + 8 + k``
     - APP write, scoreboard bit cleared

The rotator is a logarithmic shifter in which every level turns each
``Z``-lane slice by a power of two modulo ``Z``. The source lane of every
level and lane is fixed at elaboration for each of the four lifting sizes, so
a level is a 4:1 select on ``z`` followed by a 2:1 select on the shift bit.
Rotations compose, so a rotation by ``s`` is the product of the levels of its
set bits. In check-row order lane ``i`` of a slice holds bit ``(i + V) mod Z``
of the column, as in the lifting of the specification.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organisation (``LANES`` = 384, ``LLR_W`` = 6)
     - Ports
   * - APP
     - 52 x 3,456 bits (9 bits a lane), one column per word
     - 1R1W
   * - Check
     - 42 layers, four banks of 96 lanes x 27 bits (min1, min2, position of
       min1, sign product, ten edge signs)
     - 1R1W each
   * - Q
     - 32 x 6,933 bits: ``Q`` and ``A`` of every lane and the edge's column,
       shift, position and flags
     - 1R1W
   * - Hard decisions
     - 32 x 384 bits, two buffers of 16 rows
     - 1R1W
   * - Soft buffer
     - Two banks of 200 x 2,304 bits (``SOFT_ENTRIES`` = 8), even and odd
       buffer columns
     - 1 port each

In general an APP word holds ``LANES·(D + 3)`` bits, a check bank word
``96·(2·D + 15)`` bits and a Q word ``2·LANES·(D + 3) + 21`` bits. At
384 lanes and ``LLR_W = 6`` the APP, check and Q memories hold 179,712,
435,456 and 221,856 bits. A 5-bit build has the memories of a 6-bit one.

The check word of a layer is read at its first edge and written five cycles
after its last. The write side takes ``min1``, ``min2``, the index and the
sign product from a register loaded at the last edge's RD4, and each edge's
own sign from its ``Q``.

Scheduling
----------

Layers run in order 0 to ``Lr - 1``. Inside a layer the column order is free,
and ``gen_ssn_ldpc_table.py`` chooses it offline: it simulates the issue rules
below cycle by cycle and searches column swaps (simulated annealing from a
greedy start, fixed seed) to minimise the 42-layer iteration, with a sample of
shorter codes breaking ties. The generated ``ssn_ldpc_table_pkg.sv`` holds the
197 edges in issue order with their columns, positions and shifts ``V mod Z``
for each lifting size.

Three rules hold an edge at RD0:

* Scoreboard. A column has a pending bit from its read until its write. A read
  of a pending column waits, so it issues at the earliest one cycle after the
  write, which is never in the cycle of the write.
* Write sides never overlap. A layer's last edge issues at the earliest
  ``d`` cycles after the previous layer's last edge, ``d`` being the previous
  layer's degree. This keeps one result register and a fixed eight-cycle
  distance from ``t_last`` to the first write.
* Iteration boundary. After the last layer of an iteration the hold is two
  cycles longer, so that the first write of the next iteration already sees
  the convergence decision of this one.

The rules do not depend on ``Z``, so the count is the same at every lifting
size. The table below gives the cycles between the ends of two iterations in
steady state, as printed by the generator and confirmed cycle for cycle by the
testbench.

.. list-table::
   :header-rows: 1

   * - Layers
     - Edges
     - Cycles per iteration
     - Stall cycles
   * - 4
     - 36
     - 68
     - 32
   * - 10
     - 67
     - 136
     - 69
   * - 20
     - 113
     - 236
     - 123
   * - 30
     - 150
     - 295
     - 145
   * - 35
     - 170
     - 322
     - 152
   * - 40
     - 189
     - 346
     - 157
   * - 42
     - 197
     - 353
     - 156

The budget is under 400 cycles at 42 layers, which the schedule meets with 3.7
stall cycles per layer (the natural column order needs 399). The largest
stream that does not wrap runs 42 layers at every lifting size (``kb`` = 6,
``E`` = ``Ncb``, and ``kb`` = 8, ``E`` = 48·Z), so it also takes 353 cycles
per iteration. Most stalls come from the scoreboard on columns 0 and 1, which
almost every parity layer shares with its neighbours. A group adds about 55
load cycles, ten copy cycles and the 13-cycle pipeline drain to its iterations.

Timing
------

Every stage of the table above holds one operation: the rotator's two halves,
the subtraction, the magnitude and minimum search, and the addition with its
saturation each have their own register. Synthesized alone at the slow
corner (``make synth-units``, 384 lanes, ``LLR_W = 6``, commit
``1201f42``), the unit has 356,622 cells, 63,112 of them flops, and its own
estimate meets the 1,739 ps period by 4.5 ps between registers. In the
whole-design run of ``make synth`` on the same commit its estimate meets it
by 4.1 ps, and on the release's RTL (commit ``b469a23``, the same decoder)
it misses by 4.4 ps, on the rotator's lift-size select (Synthesis, section
Results). The 96-lane build of ``make pnr`` is routed with 383.2 ps of setup
slack at the slow corner. The 5-bit and 7-bit builds have not been
synthesized on the release's RTL.

With the soft buffer (eight entries) and the RAM shapes picked by their
footprint in the layout (commit ``4bc9737``), the unit synthesized alone by
the same script with ``SYNTH_THREADS=2`` has 398,568 cells and 396 RAM
macros, 18 of them the soft buffer's (each bank is nine 256 x 256 macros).
Its estimate meets the period by 4.7 ps between registers and by 380.0 ps at
its ports (``make synth-units``). Synthesized alone on commit ``9cd9438``,
the soft buffer's estimate met it by 134 ps between registers, and its
saturating add with the output select takes about 590 ps of the loader's
arrival stage. The 96-lane layout with the soft buffer's 18 macros of
256 x 64 is routed with 396.2 ps of setup slack at the slow corner and
7.8 ps of hold slack at the fast one, and proved equal to the RTL (``make
pnr`` on commit ``4bc9737``).

Convergence
-----------

Write stage WR2 sees every written edge's new and old hard decision in
check-row order. The row parity of the layer is folded lane by lane over its
edges. A lane whose decision changed, or, at the layer's last edge, a lane
with odd parity, marks its 48-lane chunk, and the chunks fold into slices of
``Z`` lanes. At the last edge of an iteration each slice that is not yet frozen
either converges (no mark during the iteration) or, at the cap, stops with
``converged`` low. Its count is the iteration number and it is frozen. A
frozen slice writes back the ``A`` it read, which keeps its hard decisions
exactly as they were at convergence, also for edges of the next iteration
that were issued before the decision. Slices past the group's last codeword
are frozen from the start. Issue stops when every slice is frozen, after the
last layer of iteration ``iters``, or on a kill, and the group ends when the
pipeline has drained.

Empty groups
------------

The deinterleaver closes a burst's open groups with ``group_cw = 0`` when
the burst is killed or when its trailer arrives before the last codeword is
complete. The descriptor checks already refuse a burst whose symbols cannot
hold ``ncw`` codewords, so an early trailer without a kill means that the
stream was cut short upstream. We treat an empty group exactly like a killed
one, whether or not the kill bit is set. It is not loaded or decoded, its
``stored_cols`` are freed with one pulse in the cycle the DATA beat is
taken, and it makes no output job, so no payload packet is sent for it.
Codewords of earlier groups of the burst are sent as usual. The trailer
follows them in order, and its ``iters_max`` covers only the codewords that
were sent (0 when there were none). The payload of such a burst therefore
holds fewer than ``ncw`` packets, and the last one sent does not have
``last_cw`` set.

Kill and reset
--------------

A group whose burst is killed when its DATA beat arrives is not loaded. Its
columns become the decoder's when the beat is taken and are freed with one
pulse in the next cycle, and no beat is taken in that cycle. A kill during a
decode stops issue and the group is dropped after the drain, with no output
job. On the output side a killed burst's codewords are dropped at the next
beat, so at most the three beats already in the output queue follow the kill.
Header and trailer are always sent. Reset returns every control flop to idle,
and ``deint_ldpc_ready_o`` rises in the second cycle after reset. No memory
content is relied on afterwards: the first iteration ignores the check memory,
and every other memory is written before it is read.

The lift sizes that select the rotator levels, the lane freeze, the
convergence slices and the output slice count as control state and reset to
``Z`` = 48, so no unique case of the decoder sees an unknown size after reset.
The output stage keeps a reset copy of its beat's lift size beside the data
register, which has no reset.

Verification
------------

``dv/ldpc`` holds the testbench ``tb_ldpc``, which plays the deinterleaver
(HDR, groups, TRL, the pool read port with random ready and the two-cycle data
latency, free tracking) and the output unit (random back-pressure).
``gen_ldpc.py`` draws codewords with the reference model (encode, BPSK noise,
quantization to ``LLR_W``, rate recovery), writes the pool contents and the
model's hard decisions, iteration counts and convergence flags. Lanes of a
group past its last codeword carry random values. Every output beat is
compared in full. The testbench also checks the issue cycle of every iteration
end against the generator's schedule model and fails an iteration of 400
cycles or more at 42 layers.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Content
   * - ``ldpc_l96``
     - ``LANES`` = 96
     - Every layer count 4 to 42 at Z = 96 (including a stream ending at
       ``Ncb`` and wrapped streams), a codeword that never converges (16
       iterations) followed at once by bursts at Z = 48 (groups of two),
       codewords with one wrong degree-one parity bit at full confidence,
       streams that end early (one or two empty groups after zero or one
       group with codewords), kill before the groups, during a decode and
       during the output, reset in mid-decode followed by a header in the
       first cycle after it
   * - ``ldpc_l384``
     - ``LANES`` = 384
     - The same at Z = 96 in groups of one to four codewords, partial first
       groups, Z = 48 in groups of up to eight, Z = 192 and Z = 384, and two
       timed bursts (below)
   * - ``ldpc_llr5``, ``ldpc_llr7``
     - ``LANES`` = 96
     - The ``ldpc_l96`` content with 5-bit and 7-bit LLRs, the noisy ones
       scaled by 1/2 and 2 as the demapper's step
   * - ``ldpc_filler``, ``ldpc_filler_llr5``
     - ``LANES`` = 96, ``LLR_W`` = 6 and 5
     - The layer sweep of ``ldpc_l96``, then random codewords at ``kb`` 6, 8
       and 9 (Z = 96 and 48) that the generator keeps only where the model
       sends a check message larger than the filler's channel-LLR level
       against a filler bit
   * - ``ldpc_soft_l96``, ``ldpc_soft_l384``, ``ldpc_soft_llr5``
     - ``LANES`` = 96 and 384, ``LLR_W`` = 6, and 96 lanes at ``LLR_W`` = 5,
       8 soft-buffer entries
     - Stores and combines (below)
   * - ``ldpc_soft0``
     - ``LANES`` = 96, no soft buffer
     - The ``ldpc_l96`` content, whose bursts name entries with soft off
   * - ``ldpc_soft_model``
     - none
     - The entry model against hand-worked LLRs and a scalar reading of the
       rules, and two noisy transmissions that each fail and decode combined
   * - ``ldpc_table``
     - none
     - Reruns the schedule search, compares it with the committed table and
       fails a 42-layer iteration of 400 cycles or more
   * - ``ldpc_rotate_l96``, ``ldpc_rotate_l384``
     - the rotator alone, ``LANES`` = 96 and 384
     - Every shift of every lifting size that fits the lanes, in order, then
       3,000 beats of random sizes and shifts (0, 1, Z - 1 and the powers of
       two drawn often), random data and random gaps, every lane compared
       with a rotation of each Z-lane slice

Iteration caps of 1 and 2 are among the bursts. The 192-lane build is not in
the list. It passed the same testbench once when the unit was written.

The timed bursts of ``ldpc_l384`` hold four codewords of 18,432 bits at
Z = 384 with random LLRs and an iteration cap of 10, so every iteration runs,
once with ``kb`` = 10 (40 layers) and once with ``kb`` = 8 (42 layers). They
start when the decoder is empty, and the pool and the output never stall.
The testbench prints the cycles from the first pool column of the first group
arriving to the burst's last hard decision leaving the decoder, and the
decode cycles of each group. The figures below are the simulator's in the
``make test`` of a ``.ci/run`` on commit ``48b71ef``, whose decoder is the
release's.

.. list-table::
   :header-rows: 1

   * - Burst
     - Decode of one group
     - First column in to last decision out
   * - ``kb`` = 10, 40 layers
     - 3,466
     - 14,132
   * - ``kb`` = 8, 42 layers
     - 3,537
     - 14,582

The cycles per iteration at 42 layers are 353 at ``LLR_W`` = 5, 6 and 7, as
measured by ``ldpc_llr5``, ``ldpc_l96`` and ``ldpc_llr7``.

With ``--soft`` the generator keeps the entries with the soft-buffer model
(``dv/model/ssn_model/soft.py``) and writes each group's own LLRs into the
pool, and the expected hard decisions, iteration counts and trailer flags
come from the decoder input that the model combines. Each sequence runs in
burst order:

* a combine into an entry never stored, then a combine of the same codeword
  into what that wrote
* a store and three combines at Z = 96 and ``kb`` = 10, with fewer columns
  than held, a wrapped stream and a count in between
* at Z = 48 and ``kb`` = 9, a short store into entries that held a wrapped
  record of another block, then a longer combine that must read the old
  columns as 0
* store and two combines back to back on one entry with the ports at full
  rate and one iteration, at ``kb`` = 6 with E = 8·Z, then with 11 and 13
  columns
* two bursts with soft off between a store and its combine, naming the
  entry, the second with its drop bit set
* three-group bursts: a combine killed after its first load, a store killed
  there (its header clears the other two entries), and a combine killed
  while its second load waits on the pool port, each followed by a combine
* a store whose header comes while the burst before it still loads the
  first entry of its range, killed before its own loads
* combines into records that differ from the group in ``kb`` alone, in Z
  alone and in the codeword count alone, then a combine into what the last
  one stored
* a drop bit set after the first load of a combine, then a combine that
  shows the entry unchanged
* a drop bit set after the first load and a kill while the second load
  waits on the pool port, then a combine that shows the entry unchanged
* reset with valid entries, then two combines
* a store without data (header and trailer only) over valid entries, then a
  combine that finds them not valid, and a combine without data that
  changes nothing
* eight kills from three cycles before a load's end to four cycles after
  it, on combines and stores in turn, each followed by a combine that shows
  the entry and a store that settles it
* 30 random transmissions of a few blocks over overlapping entry ranges, at
  every lifting size the build has, with random column counts, wrapped
  streams, caps, random LLRs, full-rate ports and the events above
* a store of three groups killed while its second load waits, then combines
  of a three-group block whose second entry holds another block, killed
  before that group's load and while it waits, and a combine that finds
  that entry not valid

The next group is sent only after a kill or drop bit, so no group of the burst
starts its load before it. A kill between two groups comes 400 cycles after the
earlier group's columns are freed, which we take as long enough for that load
to end, so its entry must keep what it wrote. (Behind a full-rate store on the
same entry, one such load of the decoder ended 32 to 36 cycles after the free.)
Near a load's end the outcome turns on a single cycle, which no port shows. The
testbench therefore stops the pool read port for 64 cycles before the load's
last column, so that the load ends in a known cycle, and sends the kill from
three cycles before that end to four after it. It watches the soft buffer's
inputs (the load's start and end and the kill it sees) and takes, of the
model's two predictions, the one the specification gives for that timing. A
kill seen in the load's last cycle or earlier cuts the load short and leaves
the entry not valid, and a later one finds the load ended. The next burst on
that entry is checked against that prediction alone. The testbench prints each
choice and a count of both kinds, and fails a run whose kills at a load's end
all fall on one side. On copies of the RTL with a deliberate test bug (the
entry kept valid after a cut load, a kill in the load's last cycle ignored, a
kill after the end clearing the entry) ``ldpc_soft_l96`` failed on both of its
seeds. A drop bit comes two cycles after the free, and the load before it must
write back in full all the same. For a kill during a load the testbench stops
the pool read port for 24 cycles after the group's first column read and sets
the kill bit.

Every trailer must carry the model's ``combined`` and ``soft_mismatch``
ORed into the flags it came in with (a drop burst's trailer comes in with
``drop``), killed bursts included. For a killed burst the model counts the
groups whose loads began before the kill, and the group whose load the kill
meets is among them, because it has already found its entry matching or
not. A group sent after the kill counts for nothing. This is the rule of
the Interface specification (section Completions), which names the group
whose load the kill cut short among those that add their flags. The killed
bursts show every pair of flags, and the last sequence of the list tells a group dropped before its load, which must not raise
``soft_mismatch``, from one whose load the kill meets, which must.

Coverage cannot count the saturating arms of the soft buffer's add, so the
generator stops unless some combined sums exceed the largest LLR in each
direction. Seed 1 at 96 lanes has about 5,000 of each.

The testbench also checks the soft buffer value by value. For every soft
load the generator writes the model's decoder input per column (the
saturated sum of a combine, the new LLRs of a store), the positions whose sum
saturated and the record the load leaves. The testbench compares every LLR
that the soft buffer hands to the loader, on the lanes of the group's
codewords, and every bank write with its bank and address, counts the columns
read and written, and reads the record one cycle after the load ends. A load
under the drop bit must write nothing and leave its record, and a load cut by
a kill must leave its entry not valid, while its values are not compared,
because the specification leaves them free. On copies of the RTL with a
deliberate test bug (a negative limit of -2^(``LLR_W``-1), a wrapping add)
``ldpc_soft_l96`` and ``ldpc_soft_llr5`` failed at the first saturated sum.

``ssn_ldpc_chk`` checks the stream handshakes, the ports in reset, pool reads
in ring order within the group, one free per column read (or one free of the
whole group in the cycle after it is dropped), no free in the cycle a group is
taken and no group taken while columns are still held, and, with its own copy
of the pending set, that no decode read hits a column with a write in flight
and that the APP memory never sees a read and a write of one column in one
cycle. It also checks the two rules that the soft buffer's record of a kill
relies on: no group is taken while a load is under way, and a group's kill
bit, once set during its load, stays set until the load ends. The proof of
mutant 38 assumes the same two rules (Equivalent mutants, section Mutant 38,
under the decoder's kill rule).

``ssn_ldpc_soft_chk`` checks that no bank is asked for a read and a write in
one cycle, that a write-back is never due before its column's sum is queued,
and, with its own set of columns owed a write-back per bank word, that no
entry column is read while an earlier group still owes its write-back, that
every write-back was owed and that no group starts before the drain is done.
It also checks that a record turns valid only in the cycle after its group's
load ended, and that a store group finds its own entry and the rest of its
burst's range not valid. A group that starts with its drop bit set must write
neither bank and leave every record as it was until the next group starts,
except for the valid bits that a store header clears. Each of these
assertions was seen to fire on a copy of the RTL broken for it (an even or a
short lag, a drain after the load's end, a wrong write address, a record made
valid at the load's start, no header clear, the drop bit ignored). The bank,
order, record, store-range and drop assertions are also proved at a reduced
size (Formal proofs, section What each proof shows).