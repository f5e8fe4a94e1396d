Equalizer (ssn_eq)
==================

The equalizer turns the FFT bins of each data symbol into equalized QAM
symbols with a channel-state weight, two carriers per cycle. It runs in step
with the channel estimator: every beat that ``ssn_chest`` sends for carrier
pair ``p`` of data symbol ``n`` starts a read of the same pair from ring slot
``n mod 4``, and two cycles later the bins of every antenna meet the estimates
of that beat. Each of the two carriers then goes through its own lane
pipeline, which removes the phase terms, combines the antennas by
maximum-ratio combining and divides by the combined channel power. Pilots are
not passed on. Their power feeds the burst's noise and SNR report, which
the trailer carries to the completion record.

The pipeline never stalls, because the ring port cannot wait. Beats from the
chest first enter a two-entry register slice (``ssn_skid``), so the chest sees
a ready that comes straight from a flop. A beat is taken from the slice only
while the skid buffer at the end of the pipeline has room for it and for
everything already in flight, so back-pressure from the demapper reaches the
chest stream and never the ring reads.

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
   * - ``chest_eq_valid_i``, ``chest_eq_ready_o``
     - in, out
     - 1, 1
     - Chest stream handshake
   * - ``chest_eq_beat_i``
     - in
     - ``ssn_chest_t``
     - HDR, one DATA beat per carrier pair with ``cpe`` and ``slope``, TRL
       with the preamble noise sum ``burst.pre_noise``
   * - ``chest_eq_h_i``
     - in
     - ``ssn_iq_t [NANT][2]``
     - Estimates of carriers ``2·pair`` and ``2·pair+1`` per antenna
   * - ``eq_fft_ring_rd_en_o``, ``eq_fft_ring_rd_slot_o``, ``eq_fft_ring_rd_pair_o``
     - out
     - 1, 2, 9
     - Ring read request, registered beside stage 1
   * - ``fft_eq_ring_rd_data_i``
     - in
     - ``ssn_iq_t [NANT][2]``
     - Bins of the pair, exactly two cycles after the request
   * - ``eq_fft_ring_free_valid_o``, ``eq_fft_ring_free_slot_o``
     - out
     - 1, 2
     - Slot release, one pulse per data symbol
   * - ``eq_demap_valid_o``, ``eq_demap_ready_i``, ``eq_demap_beat_o``
     - out, in, out
     - 1, 1, ``ssn_eqout_t``
     - Equalized stream, from a register slice
   * - ``ctl_kill_i``
     - in
     - ``SEQ_N``
     - Kill bit per sequence number

The parameter ``NANT`` (1, 2 or 4) sets the number of antennas. Antennas
outside the burst's mask are ignored, whatever the ring and the chest deliver
for them.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - Accept the chest beat. Pilot flags of both carriers from a
       carrier-mod-12 counter, bin of the even carrier.
   * - 1
     - Ring read request. Estimates registered.
   * - 2, 3
     - ``slope·bin`` in a two-stage multiplier
   * - 3
     - Bins arrive from the ring and enter the lanes. After the last pair of a
       symbol the slot is freed (output one cycle later).
   * - 4
     - Phase of both carriers and the table index, which reaches the lanes
       one cycle behind the bins
   * - 4 to 18
     - Lane pipelines (below), statistics tapped at stage 9
   * - 18
     - Data carriers packed from lane 0, killed data dropped, entry written
       to the skid buffer

Every product of two signals goes through ``ssn_mul``, which forms the
partial products on the upper and lower halves of one operand in its first
stage and adds them in its second, so each product takes two stages. A sum
behind a product starts from the multiplier's output flop.

A lane runs two paths side by side. The channel power needs no phase, so
``|H|²`` and the bin power ``|Y|²`` are formed from the masked inputs of stage
1 in stages 2 and 3, summed per antenna in stage 4 and over the antennas in
stages 5 and 6. Stage 7 counts the leading zeros of the channel power and
normalizes it in one step, and stages 8 to 12 form the reciprocal. Meanwhile
stage 2 looks up ``exp(-jθ)`` with the quadrant's signs applied, stages 3 and
4 multiply, stage 5 rounds the rotated bins, stages 6 and 7 form
``conj(H)·Yr``, stage 8 sums it per antenna, stages 9 and 10 over the
antennas and stage 11 normalizes it by the channel power's shift. The
numerator waits in stage 12 for the reciprocal, stages 13 and 14 multiply the
two, and stage 15 rounds and saturates.

.. list-table:: Lane stages
   :header-rows: 1

   * - Stage
     - Channel power
     - Bins
   * - 1
     - Masked estimates
     - Masked bins
   * - 2, 3
     - ``|H|²`` and ``|Y|²`` products
     - Phasor (2), rotation products (3, 4)
   * - 4
     - Powers per antenna
     -
   * - 5
     - Antenna pairs
     - ``Yr`` rounded
   * - 6
     - Sums over the antennas, bin power to the statistics
     - ``conj(H)·Yr`` products (6, 7)
   * - 7
     - Leading zeros, mantissa, ``csi``
     -
   * - 8 to 12
     - Reciprocal
     - Numerator per antenna (8), pairs (9), sum (10), normalized (11),
       waiting (12)
   * - 13 to 15
     -
     - Numerator times reciprocal (13, 14), rounded and saturated (15)

The skid buffer is a 32-entry ``ssn_ram_1r1w`` with a four-entry prefetch
queue in flops. The chest is ready while fewer than 32 beats have been taken
and not yet read out of the skid buffer, and while fewer than two header or
trailer beats are on their way to the output. Burst contexts do not travel
down the pipeline. A small queue holds the context of each header and trailer,
data beats take the context of the last header to leave, and a second queue
holds the trailer results until the trailer leaves. From the chest to the
demapper a beat takes 23 cycles when nothing waits, one of them in the input
slice.

Arithmetic
----------

Phase. With ``cpe`` in 2^-16 turns and ``slope`` in 2^-22 turns per bin, the
phase of carrier ``k`` in 2^-22 turns is ``cpe·64 + slope·bin(k)`` modulo 2^22.
Adding 2^10 and keeping the top 11 bits gives the index of a 513-entry
quarter-wave cosine table (Q1.15, generated by ``rtl/eq/gen_eq_tables.py``).
Each bin ``Y_a`` is multiplied by ``cos θ - j sin θ`` and rounded to an integer
``Yr_a`` of 17 bits. The table holds 15-bit magnitudes, and the quadrant's
signs are applied before the multipliers, which see 16-bit signed values.

Combining. Over the active antennas

.. math::

   N = \sum_a \mathrm{conj}(H_a)\, Yr_a, \qquad D = \sum_a |H_a|^2, \qquad x = N / D

with ``N`` in 36 bits and ``D`` in 34 bits, all exact. ``D`` is shifted left by
its leading-zero count ``L`` so that its top bit is set, and ``N`` by the same
amount. The top 16 bits of the shifted ``D`` are the mantissa ``m`` (read as
``m/2^15`` in [1, 2)). Its top seven bits below the leading one address a
128-entry seed table with ``r0 ≈ 1/m`` in Q0.10. One Newton step,
``r1 = r0·(2 - m·r0)``, brings the error below 2^-15, and ``r1`` is kept as
Q0.16, truncated and held below 1. The shifted numerator is cut to
``q = floor(N·2^L / 2^19)``, 19 bits saturated, which is ``x·m`` with 14
fraction bits (``|x·m|`` beyond 16 means ``|x|`` beyond the output range). Then
``x = round(q·r1 / 2^18)``, saturated to 16 bits.

.. list-table:: Formats
   :header-rows: 1

   * - Value
     - Format
   * - ``Y``, ``H`` (inputs)
     - 16-bit two's complement I and Q, FFT output units
   * - ``cos θ``, ``sin θ``
     - Q1.15, 2048 steps per turn
   * - ``Yr``
     - 17-bit integer
   * - ``N``, ``D``
     - 36-bit signed, 34-bit unsigned
   * - ``r1``
     - Q0.16, 16 bits
   * - ``x`` (output)
     - Q3.12 in ``ssn_iq_t``, saturated to ±32767
   * - ``csi`` (output)
     - Exponent in bits 15:12, mantissa in bits 11:0

A channel power of zero gives ``x = 0`` and ``csi = 0``.

Channel-state weight. ``csi`` is ``D`` as a small floating-point number in
units of 256 FFT output units squared, truncated:

.. math::

   e = \max(0,\ 14 - L), \qquad
   \mathrm{mant} = \lfloor D / 2^{e+8} \rfloor, \qquad
   \mathrm{csi} = e·2^{12} + \mathrm{mant}

so the weight is ``mant·2^e`` in the unit of the noise report below, and the
demapper needs only their ratio. For example ``D = 2^23 + 2^21`` has
``L = 10``, so ``e = 4``, ``mant = 2560`` and ``csi = 0x4A00``.

Output stream
-------------

Data carriers leave in carrier order with their symbol number. A pair without
a pilot gives one beat with two carriers, a pair with a pilot one beat with the
other carrier in lane 0 and lane 1 zero (a pair never holds two pilots). The
beat of the symbol's last pair has ``last`` set. Header and trailer pass with
their context unchanged, except that the trailer gets ``noise`` and
``snr_db``. Data beats carry the context of their burst's header.

Noise and SNR
-------------

The report follows the Measurements section of the interface specification.
The noise comes from the preamble's empty odd bins beyond bin 3, which the FFT
squares and sums into the trailer's ``pre_noise`` (``Q``, 34 bits in units of
256 FFT output units squared). The equalizer adds the signal side. For each
pilot carrier and active antenna the lane squares the components of the
unrotated 16-bit ring bin in stages 2 and 3, each square in its own
multiplier. The rotation leaves the magnitude alone, so nothing is lost by
squaring before it. Over the burst two sums are kept: the pilot power
``P`` (56 bits) and the number of terms ``T`` (17 bits). Any header or trailer
clears them.

At the trailer the number of preamble terms is ``C = A·(Nu/2 - 4)`` (416 or
206 per active antenna), taken from the trailer's descriptor. Then

.. math::

   \mathrm{noise} = \min\left(65535,\ \mathrm{round}\left(\frac{Q}{C}\right)\right), \qquad
   L = 10\log_{10}\frac{P\,C}{256\,Q\,T}

so one unit of ``noise`` is 256 FFT output units squared, a noise of 16 LSB
rms per carrier and antenna reading as 1, with halves rounded up. ``L`` is the
pilot power over the noise. Each of the four values is normalized by its
leading-zero count, and ``log2`` is the bit position plus a 128-entry table of
``log2(1 + f)`` in 10 fraction bits. The sum of the logarithms times
``160·log10(2) = 49321/1024`` is rounded to 1/16 dB.

The division by ``C`` starts as a multiplication of the top 16 bits of ``Q``
by the reciprocal of ``C`` from the same seed table and Newton step as the
combiner's. Both are truncated, so the product lies up to 7.5e-5 below
``Q/C`` and never above it. Its integer part ``q`` can therefore fall up to
five units short near 65535 (four at the counts that the antenna masks
give), so a correction step follows. The remainder ``r = Q - q·C`` comes
from one more product. It stays below ``6·C``, so only its low 15 bits are
formed. ``q`` then goes up by one for every odd multiple ``C``, ``3C``, ...
``11C`` that ``2r`` reaches, which gives ``round(Q/C)`` with halves up, and
the sum saturates at 65535, as does an estimate beyond 16 bits. For example
``Q = 13,390,589`` on one antenna at 512 points (``C = 206``,
``Q/C = 65002.86``) gives ``q = 65000`` and ``r = 589``. ``2r = 1178``
reaches ``C``, ``3C`` and ``5C`` but not ``7C = 1442``, so the report is
65003. ``eq_quotient`` holds a bit-exact model of this arithmetic to
``round(Q/C)`` for every ``C`` up to 2047, at the rounding boundaries near
65535, at random quotients and at random sums up to 2^34, and checks the
reciprocal's bound over every mantissa.

The pilot power holds the noise as well, so one more stage takes it off:
``snr_db = L - D[L]`` for ``0 < L < 344``, where ``D`` is a generated table
of ``-round(160·log10(1 - 10^(-L/160)))`` (``ONE_TABLE``, 9 bits, padded with
zeros to 512 entries), and ``snr_db = L`` from 344 (21.5 dB) on, where the
correction rounds to zero. For example ``L = 48`` (3 dB, pilot power twice
the noise) gives ``D = 48`` and 0 dB. The trailer arithmetic takes 17
pipeline stages: five in the reciprocal, two in its product with the noise
sum, and the correction's estimate, product, remainder, comparisons and
sum in one, two, one, one and one.

A burst without pilot terms reports 0 for both. Otherwise ``Q`` of zero
reports noise 0 and SNR 32767, and ``L <= 0``, a pilot power not above the
noise (``P = 0`` among them), reports the computed noise and SNR -32768.

Slots, kill and reset
---------------------

Every data symbol that the chest stream carries is read pair by pair from its
slot and frees it once, in the cycle after the bins of its last pair arrive.
This holds for killed bursts too. The equalizer frees only what the chest
stream shows it. A slot that the FFT has handed over with its SYM beat is
therefore freed only if the chest sends that symbol's pairs, so the chest must
finish the pass of every symbol whose SYM beat it has taken, killed or not.

A DATA beat whose burst has its kill bit set when the beat reaches stage 17 is
dropped at stage 18. Beats already in the skid buffer still leave, so a killed burst
delivers a prefix of its carriers, then its trailer. The trailer is always
forwarded, its noise and SNR taken over the pilots read so far.

Reset empties the pipeline and the queues and drops the bursts in flight. The
chest ready is low during reset and in the first cycle after it.

Fixed-point budget
------------------

The requirement is a post-equalization EVM within 0.5 dB of the floating-point
model at 30 dB SNR on a two-path Rayleigh channel. An EVM 0.5 dB above a
-30 dB floor allows the fixed-point error an added power of 12% of the channel
noise, about -39 dB. The contributions below are relative to a unit-power QAM
symbol, at a mean channel magnitude of 2000 LSB per antenna (the FFT aims at
8192, where the rounding terms are 12 dB smaller).

.. list-table::
   :header-rows: 1

   * - Source
     - Size
     - Error power
   * - Phase index, 2048 steps per turn
     - ±π/2048 rad
     - -61 dB
   * - Phasor table, Q1.15
     - 2^-15
     - below -90 dB
   * - ``Yr`` rounded to an integer
     - 1/12 LSB² per component
     - -77 dB, 47 dB below the channel noise on every carrier
   * - ``q`` truncated to 14 fraction bits
     - 2^-14
     - -85 dB
   * - Reciprocal after one Newton step
     - 2^-15 relative
     - -90 dB
   * - Output rounding, Q3.12
     - 2^-13
     - -80 dB

The sum, about -61 dB, raises a -30 dB EVM by less than 0.01 dB. The output
range of ±8 covers the largest 256-QAM point (1.15) with room for noise. It is
exceeded only on carriers in a fade deep enough that noise dominates.

The unit test measures the EVM of two bursts at 30 dB SNR with 256-QAM and mean
channel magnitudes from 1500 to 7500 LSB, against the floating-point combiner
on the same 16-bit inputs. A combiner on the
unquantized channel and bins gives the same float EVM within 0.01 dB.

.. list-table:: Measured EVM at 30 dB SNR
   :header-rows: 1

   * - Antennas, seed
     - Fixed point
     - Floating point
   * - 2, seed 1
     - -32.58 dB
     - -32.58 dB
   * - 2, seed 2
     - -31.31 dB
     - -31.32 dB
   * - 2, seed 3
     - -30.83 dB
     - -30.84 dB
   * - 1, seed 1
     - -25.81 dB
     - -25.82 dB
   * - 4, seed 1
     - -36.08 dB
     - -36.09 dB

Verification
------------

``dv/eq/gen_eq.py`` draws each burst's channel as two paths per antenna (the
second delayed by 1 to 23 samples, complex Gaussian gains), QAM symbols mapped
as in TS 38.211 section 5.1, pilots from the pilot sequence, random phase
terms and complex Gaussian noise, and rounds bins and estimates to 16 bits.
Antennas outside the mask get random values. The expected ``x`` is the
floating-point combiner on those integers, with the exact phase, clipped to
the output range. The testbench checks every carrier against it within

.. math::

   |x - x_{float}| \le 4·2^{-12} + 2·10^{-3}|x_{float}| + 1.5\sqrt{A/D}

with ``A`` active antennas, the last term being one LSB of rotation rounding
carried through the combiner. It checks ``csi`` exactly, the packing, the
symbol numbers and ``last``. It checks the noise exactly, against
``round(Q/C)`` with halves up in integer arithmetic on the trailer's
``pre_noise``, and the SNR against the floating-point formula on the same
pilot bins and ``pre_noise``, within 1.5 units of ``L`` carried through the
noise correction plus one. Where the report is neither saturated nor
degenerate it checks both against the noise variance and the mean pilot
channel power that the generator used, within four standard deviations of the
estimate. The generator draws each trailer's ``pre_noise`` from the empty
preamble bins of every active antenna, with the burst's noise, rounded and
summed as the FFT does.

The testbench emulates the ring as the FFT fills it: a symbol is written into
its slot only while the slot is free, at random delays, and the chest sends a
symbol only once it is in the ring. Ring reads answer two cycles later. Reads
of an empty slot, reads out of pair order and frees before the last read fail
the test. Each run starts with fourteen bursts: two at 30 dB with 256-QAM for
the EVM, one with the second antenna 30 dB down on the middle third of the
carriers, one on a single antenna of the mask at 512 points, two without data
back to back (as a missed burst passes the chain, reporting noise and SNR 0),
one killed at its second symbol, one cut by a reset at its third symbol, one
at 10 dB with six carriers in fades deep enough to saturate ``x`` (checked
exactly), one whose noise saturates the report, and two without any channel,
one with noise in the bins (SNR -32768) and one silent (noise 0, SNR 32767),
one with pilot bins near full scale in both lanes, and one whose preamble is
silent (noise 0, SNR 32767). The burst whose noise saturates the report and
the one with noise in the bins have a preamble noise a quarter and twice that
of the data, so that their level is far from 0 dB. Every burst has at least
four symbols, so pilots of every phase are seen.

Ten more bursts follow, with four QPSK symbols each and ``pre_noise`` set
directly. They cover the largest sum (2^34 - 1, far beyond saturation),
``Q/C`` of exactly 65535, just below and at 65535.5 and just below 65536, just
below and at 65534.5 (the last boundary before saturation), and just below, at
and just above ``k + 1/2`` for a random ``k`` from 30,000 to 65,533. They take
turns over both FFT sizes and the antenna masks, so every count that the
build's masks give is seen, and a channel level that would leave the SNR
undecided is drawn again 6 dB weaker. The demapper side stalls at random,
sometimes for over 100 cycles. The test runs at one, two and four antennas
(``eq_ant1``, ``eq_ant2``, ``eq_ant4``).

``eq_nsym255`` takes the four-antenna run and puts one more burst of 255
symbols ahead of the ten noise bursts, the largest ``nsym``, at 1024 points
with 64-QAM at 30 dB on every antenna. With 70 pilots per symbol on four
antennas its term count ``T`` reaches 71,400, the largest any burst can give,
and its carriers and trailer are checked like those of the other bursts. The
burst cannot be made cheaper by sending fewer carriers, because the equalizer
reads every pair of a symbol from its slot and the pilots are spread over the
whole band. At 1024 points each symbol is 420 pairs, and with the ten noise
bursts the run takes about 241,000 cycles, about 3 CPU seconds in the
simulator and 5 to 7 in Verilator.

The bound checker ``ssn_eq_chk`` asserts the handshakes, the beat order on the
output, that no internal queue overflows, that ring reads go pair by pair, and
that each slot is freed exactly once, four cycles after the chest beat that
ends its symbol leaves the input slice, and that no trailer leaves the slice
within 9 cycles of the one before. The common checker covers the slice.
