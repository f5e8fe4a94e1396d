FFT (ssn_fft)
=============

``ssn_fft`` turns the feeder's time samples into frequency bins. It has one
radix-2^2 single-path delay-feedback (SDF) pipeline per antenna pair, so
``P = (NANT + 1) / 2`` pipelines. Pipeline ``p`` serves antennas ``2p`` and
``2p+1``, which the feeder interleaves sample by sample, even antenna first.
Every bin of a data symbol is written at its natural place in a four-slot
ring per antenna, where the equalizer reads it. Once a symbol is in the ring,
its pilot bins are read back in carrier order and sent to ``ssn_pilot``,
followed by a SYM beat. The preamble goes the same way, through a borrowed
ring slot, and only its even bins are sent.

Pipeline
--------

A pipeline is a chain of ten radix-2 decimation-in-frequency butterflies.
Butterfly ``s`` has a feedback delay of ``D = 512 >> s`` samples per antenna,
doubled when two antennas share the pipeline. During the first half of every
block of ``2D`` samples it stores its input and sends on the differences that
it stored during the previous block; during the second half it sends the sum
and stores the difference. Ahead of every odd butterfly a register applies the
trivial ``-j`` rotation to the last quarter of each block of the pair, and
after butterflies 1, 3, 5 and 7 a five-stage complex multiplier applies the
twiddle factor ``W^(n3·(k1 + 2·k2))`` of the pair. At 512 points the first
butterfly is bypassed and the second one runs without rotation, which makes
the rest of the chain a 512-point transform with its own twiddles.
The outputs leave in bit-reversed order, interleaved by antenna.

The twiddle multiplier looks the factor up in a quarter-wave table in its
first stage and applies the quadrant in the second. Stages 3 and 4 are four
``ssn_mul`` multipliers, one per real product, with the twiddle as the narrow
operand and the data as the split one. The last stage forms
``(re·wr - im·wi + 2^15) >> 16`` and ``(re·wi + im·wr + 2^15) >> 16``
straight from the product registers, so the result is rounded to nearest
with ties toward plus infinity.

Delays of 16 samples per antenna and more (butterflies 0 to 5) are held in
two single-port RAMs that take turns: the bank is address bit 1, the butterfly
reads two samples ahead, so a read and a write never meet in one bank. The
shorter delays are rings of flops, addressed like the RAMs, with one word
written per sample.

.. list-table:: Delay memories per pipeline
   :header-rows: 1

   * - Butterfly
     - Words (two antennas)
     - Word width
     - Storage
   * - 0
     - 1024
     - 34
     - 2 x ``ssn_ram_1p`` 512 x 34
   * - 1
     - 512
     - 36
     - 2 x ``ssn_ram_1p`` 256 x 36
   * - 2
     - 256
     - 40
     - 2 x ``ssn_ram_1p`` 128 x 40
   * - 3
     - 128
     - 42
     - 2 x ``ssn_ram_1p`` 64 x 42
   * - 4
     - 64
     - 44
     - 2 x ``ssn_ram_1p`` 32 x 44
   * - 5
     - 32
     - 46
     - 2 x ``ssn_ram_1p`` 16 x 46
   * - 6 to 9
     - 16, 8, 4, 2
     - 48 to 54
     - flops, 1,484 bits in all

Flow control
------------

The chain never stalls. Every sample carries a tag (``fft_tag_t``) with a valid
bit and a first bit, set on the first sample of a frame. A sample enters the
chain when a windowed sample is taken from the feeder or when a zero is
inserted to flush or pad a frame. Gaps in the input travel down the chain as
samples with the valid bit clear. Each unit moves on its own input valid. A
butterfly writes its delay line, captures its RAM read data and advances its
position counter only then, and the first bit loads the counter with the
position that the frame's first sample has at that unit. The rotations, the
twiddle multipliers and the output stages are plain pipelines with no enable,
and the tags travel in registers beside the data.

We use tags rather than one enable for the whole chain, because such an
enable is decided late in the cycle from the feeder's head and would reach
every register of the chain, about 5,500 pins. Every enable now comes
straight from a tag register. The largest one is the input valid of
butterfly 5, which reaches 60 register bits (its RAM read data, bank select
and counter). A flop ring writes one word per sample, so each word has an
enable of its own.

Nothing downstream can refuse a bin, so there is no back-pressure inside the
chain. The chain writes only the ring slot that the frame took before its
first sample entered, and a pipeline's ring writes always win. The frame's
events (pilot bins and SYM) are queued by the read-back, which starts after
the last bin and waits for room in the event queue on its own. The next frame
starts only after that SYM event is queued, so the chain is empty whenever a
frame starts and the read-back never runs beside it.

Frames, flush and cyclic prefix
-------------------------------

Each feed beat carries its index ``idx`` within the symbol, prefix included.
The FFT window of a burst is ``idx`` from ``CP - b`` to ``CP - b + N - 1``
with ``b = min(BACKOFF, CP)``. ``BACKOFF`` is taken from ``ctl_cfg_i`` when
the burst's header is accepted and holds for the whole burst. Samples outside
the window are dropped before the chain.

A symbol's first windowed sample starts a frame. Its first bit restarts every
position counter of the chain, so a frame never depends on the timing of the
previous one. The frame needs the previous frame's SYM event to be queued and,
for a data symbol, its ring slot to be free. Until then the feeder is held.
After the frame's last sample, exactly ``(N - 1)·L`` zeros are inserted at one
per cycle, ``L`` being the number of antennas in the pipeline. They push the
frame's last bin out of the delay lines, and the 36 registers of the chain
(35 at 512 points) then drain by themselves, so the last bin is also the last
sample in the chain. For example, a two-antenna frame at 1024 points puts
2,048 samples and 2,046 zeros into the chain. The next symbol's prefix
meanwhile waits in the feeder.

Word widths and fixed-point error
---------------------------------

The datapath grows by one bit per butterfly and by one guard bit at the first
twiddle multiply, where a rotation can lift a component by up to sqrt(2). The
input is 16 bits, butterfly ``s`` delivers ``17 + s`` bits for ``s`` up to 1
and ``18 + s`` bits after that, so the last butterfly delivers 27 bits. With
these widths no schedule can overflow inside the chain; only the output is
saturated.

.. list-table:: Formats
   :header-rows: 1

   * - Quantity
     - Format
   * - Input sample
     - 16-bit signed I and Q
   * - Twiddle factor
     - 18-bit signed, 16 fractional bits (``TW_W``, ``TW_FRAC``); the table
       holds the first quarter wave, 256 entries of ``cos`` and ``sin``
       rounded to nearest
   * - Butterfly output
     - ``17 + s`` bits (``s <= 1``), ``18 + s`` bits (``s >= 2``)
   * - Bin
     - 16-bit signed I and Q, saturated

Block scaling follows ``burst.scale``: bit ``s`` halves the output of the
``s``-th butterfly in use (at 512 points the first butterfly in use is the
second one of the chain), as ``floor((v + 1) / 2)``. The schedule is the same
for every antenna and symbol of a burst. A bin whose I or Q component had to
be saturated counts once in the burst's ``sat_count``, which saturates at
65535. Only used carriers of the preamble and the data symbols are counted.

The preamble leaves its odd bins empty, so their power is the noise that the
equalizer reports (Measurements section of the interface specification). Each
pipeline squares every saturated output on an odd used bin of the preamble of
its active antennas, ``(I^2 + Q^2 + 128) >> 8`` in 24 bits, and sums the terms
in a 34-bit register that the header clears. The squares take two
``ssn_mul`` stages, which move only while an empty bin is in them, and their
rounded sum is registered apart from the accumulator, so the last term is in
four cycles after its bin, long before the trailer. The sum
cannot overflow, since four antennas give at most 1,664 terms below 2^23.
Bins -3, -1, 1 and 3 are left out. DC removal sits ahead of the derotator, so
a DC residual turns into a tone at ``-cfo``, which at a CFO of 0.45 subcarrier
puts a third of its power into bin -1.

The error against an exact transform scaled by ``2^-S`` (``S`` set bits) comes
from three sources. A halving errs by 0 or +1/2 LSB per component. A twiddle
product is rounded to the nearest LSB. A stored twiddle errs by at most
``sqrt(2)·2^-17`` in magnitude. An error made after radix stage ``j`` of an
``m``-stage transform reaches each bin through ``G = 2^(m-j-1)`` samples and
is halved by each of the ``a`` scaled stages after ``j``. The testbench allows,
per component,

.. math::

   \mathrm{tol} = \left\lceil B + 6\sigma + T + 1 \right\rceil, \quad
   B = \sum_{\mathrm{scaled}\ j} \frac{G\sqrt{2}}{4 \cdot 2^{a}}, \quad
   \sigma^2 = \sum_{\mathrm{scaled}\ j} \frac{G}{16 \cdot 4^{a}}
            + \sum_{\mathrm{twiddle}\ j} \frac{G}{12 \cdot 4^{a}}, \quad
   T = n_{tw} \sqrt{2}\, 2^{-17} \max |X|

``B`` bounds the bias of the halvings, ``sigma`` is the spread of the random
part and ``T`` the twiddle table's share for the largest bin ``X``. With every
stage scaled at 1024 points this gives 9 LSB. A schedule that scales only late
stages gives more, because the early errors are then amplified. For example,
0x02F (stages 0 to 3 and 5) gives 68 LSB.

Ring
----

Each antenna has four slots, and data symbol ``n`` lives in slot ``n mod 4``.
A slot is split into an even and an odd bank by carrier index (used carrier
``k`` at bank ``k[0]``, address ``k >> 1``, carrier numbering as in the
interface specification), and every slot and bank is its own ``ssn_ram_1p`` of
420 x 32 bits. Only used carriers are stored.

The read port returns carriers ``2·pair`` and ``2·pair + 1`` of every antenna
exactly two cycles after ``eq_fft_ring_rd_en_i``, and is never stalled.

A slot changes hands three times. Each pipeline keeps its own view of the four
slots:

#. Free after reset. A pipeline takes the slot when a data symbol's first
   windowed sample enters, and holds the feeder while the slot it needs is
   taken.
#. The SYM beat of the symbol hands the slot to the equalizer. It is sent once
   every active antenna's bins of that symbol have been written and its pilot
   bins read back.
#. ``eq_fft_ring_free_valid_i`` returns the slot. A free pulse only returns
   slots that the equalizer holds, because a pipeline without antennas in the
   equalizer's burst may already fill the same slot for the next burst.

The preamble is never handed to the equalizer. It borrows slot 3 in the same
way, from its first windowed sample until its SYM beat, only to put its bins
in carrier order, and returns the slot itself. Data symbol 3 of the burst waits
for it, which costs nothing because the preamble is long done by then. A
pipeline's write wins over its own read-back, which wins over the equalizer's
read. The two never meet on a RAM of an antenna that the equalizer uses,
because they work on different slots.

Pilot stream
------------

The stream to ``ssn_pilot`` carries, per burst:

#. HDR, as received.
#. The preamble bins on even bins (every used carrier whose bin is even) of
   every active antenna, then a SYM beat with ``pre`` set.
#. For each data symbol ``n``, the bins of its pilot carriers
   (``k mod 12 = 3·(n mod 4)``) of every active antenna, then a SYM beat with
   ``sym = n``.
#. TRL, with ``sat_count`` increased by the burst's saturated outputs,
   ``pre_noise`` set to the sum of the pipelines' preamble noise sums and the
   flags of all pipelines' trailers combined.

Because the pipeline delivers its bins in bit-reversed order, the pilot bins
are read back from the ring after the frame: one antenna in ascending carrier
order, then the other, one bin per cycle. With four antennas the two
pipelines' bins are merged in turns, so antennas interleave, but the bins of
each antenna stay in ascending carrier order. A burst without data passes as
HDR and TRL. Back-pressure on the stream holds the read-back once the
pipeline's eight-entry event queue is nearly full. A read is issued only while
two entries are free, because its bin is queued in the next cycle without a
further check, possibly behind the bin of the read before.

Kill
----

The kill bits are registered on entry to the unit, one cycle behind the port.
While ``ctl_kill_i[seq]`` is set for the current burst, the pipelines drop
the remaining samples. A frame that is already open is padded with zeros at
full rate, so that it completes and its slot can be returned. Bins and SYM
events of the killed burst are dropped at the merge, and the slot of every
dropped data SYM goes straight back to its pipeline. The slot borrowed by the
preamble comes back as usual, and slots that the equalizer already holds are
freed by it. The trailer is forwarded.

Reset
-----

``rst_ni`` empties every queue and returns all four slots of every pipeline to
free. The delay lines and the ring are not cleared, and nothing depends on
their contents, because a frame restarts the chain and every bin is written
before its SYM beat. ``ingress_fft_ready_o`` is low in reset and in the first
cycle after it.

Latency budget
--------------

From the last windowed sample at the FFT input to the last bin in the ring,
a symbol takes ``(N - 1)·L`` cycles of flush and 39 more, which the feed
register, the 36 registers of the chain and the two output stages take. The
twiddle multipliers take five of these each. The testbench measures 2,085
cycles at 1024 points with two antennas, from the cycle in which the last
windowed feed beat is accepted to the last ring write. With 40 cycles assumed from the port to the FFT input
this is within the 2·N + 100 = 2,148 cycles that the architecture allows. The
figure holds while the slot is free when the symbol starts.

The read-back of the pilots then adds one cycle per pilot bin of every active
antenna before the SYM beat, while the pilot stream takes one beat per cycle:
140 cycles for a data symbol with two antennas (2,229 cycles from the last
windowed sample to the SYM beat) and 280 with four, where the two
pipelines share the stream. The preamble's 420 even bins per antenna take 840
and 1,680 cycles.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset
   * - ``ingress_fft_valid_i``, ``ingress_fft_ready_o``
     - in, out
     - ``P``, ``P``
     - Feed handshake per pipeline
   * - ``ingress_fft_beat_i``
     - in
     - ``ssn_feed_t [P]``
     - HDR, samples of the preamble and data symbols with ``idx``, TRL
   * - ``fft_pilot_valid_o``, ``fft_pilot_ready_i``
     - out, in
     - 1, 1
     - Pilot stream handshake
   * - ``fft_pilot_beat_o``
     - out
     - ``ssn_bin_t``
     - HDR, bins, SYM, TRL
   * - ``eq_fft_ring_rd_en_i``, ``eq_fft_ring_rd_slot_i``, ``eq_fft_ring_rd_pair_i``
     - in
     - 1, 2, 9
     - Ring read request
   * - ``fft_eq_ring_rd_data_o``
     - out
     - ``ssn_iq_t [NANT][2]``
     - Carriers ``2·pair`` and ``2·pair + 1``, two cycles after the request
   * - ``eq_fft_ring_free_valid_i``, ``eq_fft_ring_free_slot_i``
     - in
     - 1, 2
     - Slot release
   * - ``ctl_cfg_i``
     - in
     - ``ssn_cfg_t``
     - ``backoff`` is used
   * - ``ctl_kill_i``
     - in
     - ``SEQ_N``
     - Kill bit per sequence number

Verification
------------

The testbench ``tb_fft`` (and ``tb_fft_nant4``, ``tb_fft_nant1`` for the other
builds) runs in both simulators. ``gen_fft.py`` writes each burst's samples
and the expected bins, NumPy's FFT of each symbol's window scaled by the
schedule and clipped to 16 bits, with the tolerance above and the certain and
possible saturation counts. The testbench feeds both pipelines, consumes the
pilot stream with random back-pressure, reads every symbol from the ring as
the equalizer does, frees the slot after a random hold, and checks every bin
it sees. It changes ``BACKOFF`` at random once every pipeline has taken a
burst's header, which must not move that burst's window. On every trailer of a burst
that was not killed it checks ``pre_noise`` against the same sum over the
expected odd preamble bins, within the bin tolerance carried through the
squares and one unit of rounding per term.

.. list-table::
   :header-rows: 1

   * - Seed
     - Scenario
   * - 1, 4, 7
     - Random, tone and OFDM bursts at both sizes, random prefixes,
       back-off and antenna masks, random feed gaps, pilot back-pressure,
       slow slot release
   * - 2, 5
     - Feed at the port rate after a catch-up, latency of every symbol
       against 2·N + 60 cycles from the last windowed feed beat to the last
       ring write
   * - 3, 6
     - Saturating schedules with ``sat_count`` checked, kill in mid-burst
       with and without the feeder stopping, reset in mid-symbol followed by
       new bursts

The generator picks the scenario from the seed as in the table. ``fft`` runs
seeds 1, 2, 3, 4 and 6, ``fft_nant4`` seeds 1, 2 and 3, and ``fft_nant1``
seeds 1 and 3. Seeds 5 and 7 are in no test line.

The bound checker ``ssn_fft_chk`` checks the handshakes and payload
stability on both streams, the beat order on both, and the slot ownership
model: a slot is taken only when free, written only while being filled,
announced only after exactly ``L·Nu`` writes, and freed or read by the
equalizer only while it holds it. The testbench also checks that each
antenna's pilot bins arrive in ascending carrier order.

``ssn_fft_pipe_chk``, bound to every pipeline, counts the samples in the
chain. No sample leaves the chain that did not enter it, and at most 36 are in
it. A frame starts only in an empty chain. At a frame's last bin the chain is
empty, and exactly ``(2·N - 1)·L`` samples have entered and left it since the
frame's first sample. The chain never runs while the read-back is active, and
a read-back bin never meets a full event queue.
