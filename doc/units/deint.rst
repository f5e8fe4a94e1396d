Deinterleaver (ssn_deint)
=========================

``ssn_deint`` undoes the row-column interleaver and the rate matching of each
codeword and writes the result into the column pool, from which ``ssn_ldpc``
loads codeword groups. It takes two QAM symbols per cycle from the demapper
and never holds the demapper back except while the pool is full and for a
short setup after each burst header.

Rows and chunks
---------------

Within a codeword, stream bit ``i·Ns + j`` (with ``Ns = E/Qm``) is bit ``i``
of QAM symbol ``j``, so bit ``i`` of consecutive symbols walks through the
circular buffer one position per symbol. We keep one pointer per interleaver
row as a (column, chunk, lane) triple, where a chunk is 48 lanes of a column
and lands in one slice bank of the pool. The pointer of row ``i`` starts at
``i·Ns mod Ncb``. The header setup computes ``Ns``, the stored columns and the
row step with a 15-cycle serial divider (about 54 cycles in all), and then
adds the step row by row, so no divider is used on the data path.

Each row assembles its current chunk in a 48-lane register. A chunk is
finished when the row reaches lane 47 or the codeword's last symbol, and then
moves to one of two pending registers of that row: one for the chunk that
starts a row in the middle of a chunk, one for every other chunk. The
positions of a row are contiguous, so a chunk carries one lane range
``lo`` to ``hi``.

In an unwrapped stream (``E <= Ncb``) a row boundary that falls inside a chunk
splits it. The part of row ``i+1`` arrives in the codeword's first symbols and
goes to the side store, a 16-entry RAM indexed by codeword parity and row. The
part of row ``i`` arrives in the codeword's last symbols and is merged with
the side entry on its way to the pool, so every chunk of an unwrapped stream
is written exactly once. The last row's final chunk is written with zeros
above its last lane.

Pool writes
-----------

The pool is a ring of 104 columns, each ``LANES/48`` single-port slice banks
of 48 x ``LLR_W`` bits. Stored column ``t`` of a group is pool column
``(first_col + t) mod 104``, and codeword ``k`` of the group uses lanes
``k·Z`` to ``(k+1)·Z - 1``. A flag per column and chunk records whether the
chunk has been written since its column was claimed. The oldest pending chunk
is picked in two levels. The sixteen pending registers form four groups of
four candidates, and each group registers its winner and the winner's rank.
In the next cycle the pick chooses among the four group winners and registers
the index, and a cycle later the chunk moves to the issue stage. Each level
compares every pair of its four candidates at once, and a candidate wins when
it goes before every other valid one, so a level is one compare deep and
gives its winner as a one-hot word. The rank holds age, symbol and end lane
only, because both levels keep the lower candidate on a tie. The picked chunk
is excluded by a one-hot copy of the index, which is the AND of the two
levels' one-hot winners. A picked chunk keeps its pending register until that
move, but takes no further part in the pick, so one chunk per cycle still
passes. With the engine free, a chunk reaches the issue register three cycles
after it arrives.

A group register holds the winner of the previous cycle, so three cases need
care:

* The group's winner is picked. The group then loads the best of its other
  candidates instead of the same chunk, so a group can supply chunks in
  consecutive cycles and no chunk is picked twice.
* A chunk becomes a candidate, because it arrives or because the side part
  of a merged chunk is stored. It reaches the second level one cycle later,
  like every other chunk. A newly arrived chunk is younger than every pending
  one, so the delay never lets it pass an older chunk.
* The chunks age. Every age steps together and all group registers load in
  the same cycle, so the registered ranks order the winners as the live ones
  would.

Each pick is therefore the one a single tree over all sixteen candidates
would make among the chunks that were candidates in both the current and
the previous cycle.

Each pending register keeps its chunk's pool column and slice bank beside it,
formed from the tag's ``first_col`` one cycle after the chunk arrives. A chunk
is selected in its third pending cycle at the earliest, and ``first_col``
holds still while any chunk of its group is pending, so the 16-way select
moves registers only and has no add behind it.

The issue stage is the issue register and a spare behind it. The picked chunk
leaves its pending register whenever the spare is empty. It goes straight to
the issue register if that is empty or the pool takes its chunk in the same
cycle, and to the spare otherwise. The spare goes first at the next move, so
the order holds. The pool's ready is known late in the cycle, after the flag
lookup, and this way it reaches only the issue register and the two valid
bits, never the pick. At one chunk per cycle the spare stays empty. When the
pool waits, the spare fills, and the pick then holds its chunk until the
spare is free again.

The pool engine takes one chunk per cycle from the issue register through
four stages (address and flag, read data and side part registered, merge and
add, write):

* If the flag is clear, the chunk is written in the fourth stage, with zeros
  in the lanes outside its range. The bank is busy for that cycle only.
* If the flag is set, the old chunk is read in the first stage, and the new
  lanes are added with saturation to ``±(2^(LLR_W-1) - 1)`` in the third and
  written in the fourth. A read-modify-write waits while an earlier chunk for
  the same bank is still in the second, third or fourth stage, so it always
  reads the latest value.

The merged word is registered before the write because synthesis found the
add and the fan-out to every bank's data pins too slow for one cycle.

The second case only occurs in a wrapped stream. Because saturating addition
is not associative, the engine takes pending chunks oldest first. The order
within one cycle is the first symbol of the beat before the second, then the
chunk that ends at the higher lane, then the lower row. This applies every
contribution to a buffer position in arrival order, which is the rule that
the specification below states.

A chunk that waits in the issue register still reads its old chunk and side
part in every cycle, and reads them again in the cycle it is taken, so
neither read enable depends on the ready. A bank write or a decoder read
takes the bank ahead of such a read. The flag lookup is an OR over the
decoded column and bank. Written as a chain of overriding assignments, the
same lookup was built by synthesis as a priority chain through every flag
(208 at 96 lanes), which put the ready far past the clock.

The decoder's read port shares the banks. When ``ldpc_deint_rd_valid_i`` is
seen, the engine stops taking chunks in the next cycle, and reads are granted
(``ldpc_deint_rd_ready_o`` high) once the engine's second to fourth stages
are empty, one column per cycle for as long as the decoder keeps asking. The
ready is a flop, set one cycle ahead from the request and from what will be
in those stages. Read data appears two cycles after the accepting cycle, with
chunks whose flag is clear read as zero. The flags of a read column are looked
up one cycle after the request, beside the bank read, which is safe because
the decoder owns that column and nothing changes its flags.

Storage in flops
----------------

The rows keep three arrays of 2,304 bits each at ``LLR_W`` 6 in flops, not
behind the RAM wrappers: the chunk each row assembles, and its two pending
registers. None of them fits a one-read, one-write RAM:

* The assembly registers are written one lane per row and symbol, eight rows
  at once, and a finished chunk is read as a whole. A RAM of lane words would
  need sixteen write ports, and a RAM of chunk words would need a write mask,
  which the wrappers do not have.
* On the last symbol of a codeword every row finishes its chunk, so up to
  eight pending registers (sixteen with row-start chunks) are written in one
  cycle, while the pick reads any one of them. A single RAM takes one write
  per cycle.
* One bank per row, holding that row's two pending chunks, would need two
  writes in one cycle when one symbol of a beat finishes a row-start chunk
  and the other finishes an ordinary chunk of the same row, as happens at a
  codeword boundary. Avoiding this would hold the demapper for a cycle. Each
  bank would also hold only 576 bits, far below the 4,096 bits from which the
  wrappers use macros, so it would be built from flops anyway, and its read
  register would add 288 flops per row in place of the issue register and
  its spare.

The output queue (see below) is in flops too. Its ring behind the head
register holds at most eight beats, 2,776 bits at 96 lanes, below the 4,096
bits from which the wrappers use macros, and a RAM's read register would put
a cycle between a pop and the next beat at the head.

Groups and ownership
--------------------

With ``G = LANES/Z`` and ``ncw = q·G + r``, the first group holds ``r``
codewords when ``r > 0`` and every other group ``G``. A group claims its
stored columns at the ring head when its first symbol arrives, which clears
their written flags. When fewer columns are free, the demapper is held until
``ssn_ldpc`` frees enough. Freed columns are registered on entry and counted
one cycle later. Up to two groups can be open, one receiving symbols and one
finishing its writes. The DATA beat of a group is pushed into the output
queue once its last symbol has arrived and none of its chunks is pending.
The group's columns stay ours while the beat waits in the queue, and they
belong to ``ssn_ldpc`` from the cycle it takes the beat until it frees them
at the ring tail. The loader of ``ssn_ldpc`` frees each column as soon as it
has read it, so a group in decode holds no pool columns.

Output queue
~~~~~~~~~~~~

Every HDR, DATA and TRL beat leaves through ``ssn_queue``, a queue in flops
whose ready, valid and beat all come from flops. A beat pushed into an empty
queue is visible in the next cycle, beats leave in push order, and the queue
takes nothing in reset or in the first cycle after it. Its depth is
``SYMBOL_GROUPS``, the most groups one data symbol can complete:

``SYMBOL_GROUPS = 1 + ceil((770·8 - 8·48) / (8·LANES))``

Every codeword has at least ``(kb + 2)·Z >= 8·Z`` bits, so every group but
the burst's first holds at least ``8·LANES`` bits. A symbol carries at most
770 x 8 bits, and in the burst's first symbol the first group can be a
single codeword of ``8·Z`` bits. A symbol that starts elsewhere completes at
most ``ceil(6,160 / (8·LANES))`` groups, which is never more than the formula
gives. Over every legal format the most groups a symbol completes are 9, 5
and 3 at 96, 192 and 384 lanes, exactly the depth.

.. list-table:: Output queue per build (347-bit beats)
   :header-rows: 1

   * - ``LANES``
     - ``SYMBOL_GROUPS`` (queue depth)
     - Flops
   * - 96
     - 9
     - 3,135
   * - 192
     - 5
     - 1,744
   * - 384
     - 3
     - 1,047

Because the queue holds all the groups of a symbol, a symbol's last groups
never wait for a decode as long as the pool has columns. With the decoder
taking no beat at all, the unit finishes and queues ``SYMBOL_GROUPS`` beats,
then takes every symbol of the two groups that follow and keeps them open,
and holds the demapper at the first symbol of the group after those,
provided the pool has the columns. Note that the burst's HDR beat also takes a queue entry
until the decoder takes it. At 96 lanes the queue replaces a two-entry slice,
with which only seven groups fitted between the deinterleaver and the
decoder, so a symbol of the smallest codewords waited for whole decodes and
data symbol 0 missed the specification's LLR latency.

Pool size
~~~~~~~~~

``dv/deint/pool_budget.py`` checks the depth and the 104 columns over every
legal format (every ``Z`` up to ``LANES``, QAM order, ``kb``, and ``E`` from
``(kb + 2)·Z`` to 18,432 in steps of ``Qm``, wrapped streams storing
``40 + kb`` columns). A data symbol's LLRs leave the demapper in about 385
cycles, while a symbol lasts over 20,000 cycles at 30.72 Msps, so a decoder
that keeps pace is idle when a symbol's first group completes. It takes that
group at once and has read its columns before the symbol completes another
whole group, because a whole group is at least 39 cycles longer than the
load of its stored columns. The columns in flight at the symbol's last claim
are then those of the other groups the symbol touches.

.. list-table:: Pool columns in flight, worst format
   :header-rows: 1

   * - ``LANES``
     - Data symbol 0
     - Any symbol
     - Any symbol, first group not yet loaded
     - Every place held by the smallest groups
   * - 96
     - 86
     - 100
     - 150
     - 112
   * - 192
     - 52
     - 66
     - 100
     - 80
   * - 384
     - 50
     - 50
     - 100
     - 64

The first two columns are what the pool must hold and fit in 104 at every
build. The worst case at 96 lanes is ``Z`` = 96, ``kb`` = 10, 256-QAM with
``E`` = 6,152 (50 stored columns, three groups touched by one symbol). The
third column counts the first group as well, as if the decoder were still
busy with an earlier symbol when the symbol starts. The last column fills
every place between the open groups and the decoder's load (two open groups,
the queue, the decoder's two-entry input slice and the group it loads) with
8-column groups, which needs the decoder to fall more than a symbol behind.
In both of these cases the demapper waits for the decoder, which is then the
limit.

.. list-table:: DATA beat fields
   :header-rows: 1

   * - Field
     - Value
   * - ``first_col``
     - Pool column of stored column 0
   * - ``stored_cols``
     - ``ceil(E/Z)``, or ``40 + kb`` when ``E > Ncb``
   * - ``group_cw``
     - Codewords in the group, 0 for a group closed by a kill
   * - ``cw_base``
     - Index of the group's first codeword in the burst
   * - ``wrapped``
     - ``E > Ncb``
   * - ``layers``
     - ``min(42, max(4, stored_cols - kb + 2))``
   * - ``last_group``
     - The burst's last group

Rules the specification leaves open
-----------------------------------

These rules are part of the unit's behaviour and the testbench checks them.

* Repeated buffer positions combine in arrival order: by QAM symbol index
  within the codeword, then by bit index within the symbol. Each copy after
  the first is added to the running value with saturation.
* Symbols after the burst's last codeword are dropped. A beat with zero
  symbols, or of a kind other than HDR, DATA and TRL, is dropped.
* One cycle after the burst's kill bit is seen, the unit drops every pending chunk and
  every later symbol, sends each open group's DATA beat with ``group_cw = 0``
  (the decoder frees its ``stored_cols`` without decoding; the last one has
  ``last_group`` set), claims no further group and forwards the trailer.
  A trailer that arrives before the burst's last codeword is complete is
  treated the same way.
* The trailer leaves after the burst's last DATA beat and carries the
  context of the incoming trailer unchanged.

Verification
------------

The testbench (``dv/deint``) drives random LLR streams with one or two
symbols per beat and random gaps, plays the decoder (random acceptance,
reads of every stored column with random gaps, a hold, then the free), and
compares every lane of every column and every field of every beat with
``deint_model.py``. The model computes the pool contents with NumPy from the
interleaver and rate matching equations of the interface specification.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Test and seeds
     - Content
   * - formats
     - ``deint_l384`` 1, 3
     - 64-QAM with ``E/Qm = 2,695``, 256-QAM with ``E/Qm = 720`` and
       ``r = 1``, 16-QAM ``Z = 96``, ``E = 9,240`` in groups of four
   * - groups
     - ``deint_l384`` 2, 4 and ``deint_l96`` 3
     - Groups with ``r > 0``, smallest codewords
   * - wrap
     - ``deint_l96`` 1, 10
     - ``Z = 48``, ``E = 18,432`` at 256-QAM and QPSK (seven and more copies
       per position), and the 16-QAM repetition example
   * - orders
     - ``deint_l96`` 2, 7
     - Random formats over every QAM order, padding carriers
   * - full
     - ``deint_l96`` 4
     - Decoder holds each group 3,000 cycles, so the pool fills and the
       demapper is held back
   * - kill
     - ``deint_l96`` 5, 8
     - Kill in mid-burst, then a clean burst
   * - reset
     - ``deint_l96`` 6, 9
     - Reset in mid-burst, a burst without data, then a clean burst from
       column 0
   * - rowstart
     - ``deint_l384`` 5
     - Wrapped bursts whose interleaver rows start inside a chunk, at 64-QAM,
       QPSK and 256-QAM, the last one in two groups
   * - depth
     - ``deint_l96`` 11 and ``deint_l384`` 6
     - Group path depth, below

The generator picks the scenario from the seed and writes the testbench
settings (decoder hold, expected back-pressure or kill, and the group of the
depth case) beside the stimulus.
``deint_l384`` runs 384 lanes with 6-bit LLRs, ``deint_l96`` 96 lanes with
5-bit LLRs.

The depth case checks that the demapper is never held for a decode while
the pool has free columns. On the 96-lane build a 256-QAM symbol full of the
smallest codewords (Z=48, ``kb`` 6, E=384, two to a group) finishes up to
nine groups, so the output must queue

.. math::

   \mathit{SYMBOL\_GROUPS} = 1 + \left\lceil \frac{770 \cdot 8 - 8 \cdot 48}{8 \cdot LANES} \right\rceil

DATA beats (9 at 96 lanes, 5 at 192, 3 at 384) besides the two open groups.
The first burst has ``SYMBOL_GROUPS + 4`` groups of these codewords, and the
decoder takes its header but no DATA beat until the demapper has been held
for 500 cycles. The held beat must carry a symbol of group
``SYMBOL_GROUPS + 3`` (12 at 96 lanes, 6 at 384), the first that finds no
open group, so a hold in an earlier group means a shallower path and a hold
in a later one, or none, a deeper path. A DATA beat must be on offer at that
moment. Every group has 8 columns, so the groups up to the hold take at most
96 of the 104 columns and the pool is not what holds the demapper. A few
symbols of that group may be taken before the hold, because the ports cannot
tell an input register from a claim. The decoder then takes the queued beats
with the usual reads, hold and free, the beats must come out in order with
every field and lane as the model gives, and a second burst follows.
``+depth_group=<g>`` sets another group for a trial. With the output queue
the demapper is held 4 symbols into group 12 at 96 lanes and 2 symbols into
group 6 at 384, in both simulators.

In these tests the demapper was held for about 54 cycles after each header
(the setup) and, apart from that and the pool-full case, for under 40 cycles
in a whole run of several bursts.

``ssn_deint_chk`` checks the handshakes, that every finished beat is queued,
that the queue never holds more than ``SYMBOL_GROUPS`` beats and passes them
in push order, that a burst's groups leave in codeword order with the last
one just before the trailer, that no write goes to a column the
decoder owns, that frees and reads only touch decoder-owned columns in ring
order, that claims only take free columns, and the beat order. It also
compares every pick with a single-level reference pick over the candidates
of the current and the previous cycle, checks that no chunk is issued twice,
and checks the registered pool column and bank of every chunk that moves to
the issue stage against the sum of its tag's ``first_col`` and its column.
