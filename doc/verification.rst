Verification
============

The block is checked against one transaction-level reference model, written in
Python with NumPy, SciPy and py3gpp from the interface specification alone. For
a seed and a scenario the model transmits bursts, passes them through a
channel, quantizes them to the 16-bit sample ports and writes the expected
payload packets and completion records next to the stimulus. A testbench drives
the files into the block and compares what comes out.

Some results are defined bit for bit by the specification, and the model
reproduces them exactly: the code, the CRC, rate matching and recovery, the
decoder's hard decisions and iteration counts for given channel LLRs, the
payload packing, ``tuser`` and every register encoding. The rest depends on the
receiver's own arithmetic (timing, CFO, channel estimates, LLRs), so there the
model gives a floating-point reference and the tolerances of the
specification. A burst at a comfortable SNR must come out with exactly the
transmitted payload.

Reference model
---------------

The model lives in ``dv/model``. Its package ``ssn_model`` has one module per
stage.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ldpc``
     - Base graph 2 with shift set 1 (taken from py3gpp's copy of TS 38.212
       Table 5.3.2-3), encoder, CRC-16-CCITT, rate matching, rate recovery,
       ``layers_run``, the bit-exact decoder ``decode_fixed`` and the
       floating-point layered min-sum ``decode_float`` with the same schedule
       and stopping rule. Both decoders take a batch of codewords.
   * - ``tx``
     - Preamble and pilot sequences, carrier map, Gray QAM, interleaver,
       codeword placement and padding, OFDM with cyclic prefix at both sizes,
       quantization to port words.
   * - ``channel``
     - Multipath Rayleigh fading (sum of sinusoids per path and antenna, Jakes
       spectrum), CFO, sampling-frequency offset by windowed-sinc
       interpolation, AWGN, and one antenna 30 dB down on a third of the band.
       Every draw comes from the channel's seed.
   * - ``wiener``
     - The coefficient set (28 time vectors, 72 frequency vectors) for a power
       delay profile, a Doppler frequency and an SNR, solved with
       ``scipy.linalg``, the flat profile of the delay window, and the set's
       976-word bank format.
   * - ``rx``
     - Floating-point receiver with the block's structure: detection by the
       delayed autocorrelation of the specification, fine timing by the
       specification's rule, FFT with the back-off, preamble reference, phase
       tracking, time and frequency filtering with a coefficient set, MRC,
       max-log demapping, and both decoders.
   * - ``regs``
     - Register offsets, reset values, field encodings, the descriptor and
       completion words and ``tuser``, typed from the specification.
   * - ``measure``
     - The DC average of the sample ports, the FFT's scale and the ranges
       of ``noise`` and ``sat_count`` that a completion must meet.
   * - ``soft``
     - The soft-buffer entries of the Soft combining section of the
       specification: codeword groups, stored columns, store, combine, the
       records and the ``combined`` and ``soft_mismatch`` flags of a burst.

.. list-table:: Scripts
   :header-rows: 1

   * - Script
     - Use
   * - ``dv/model/gen_burst.py``
     - Writes the vectors of one scenario into the current folder (options
       below).
   * - ``dv/top/dec/stimuli.py``
     - Named decoder-path stimuli for the top-level tests. It calls
       ``gen_burst.py`` with scenario ``list`` and stops unless the model's
       receiver finds every preamble at its true start, decodes every burst
       sent as a codeword and converges on none sent as random bits or in
       noise.
   * - ``dv/top/rand/gen_rand.py``
     - Constrained-random bursts on random channels in the same file formats,
       with aborts.
   * - ``dv/model/fer.py``, ``dv/fer/run_fer.py``
     - Frame error rate of the decoder (see `Decoder frame error rate`_).
   * - ``check_ldpc.py``, ``check_model.py``, ``check_scenarios.py``,
       ``check_snr_spread.py``
     - Self-checks of the model, listed in ``dv/model/tests.txt``.
   * - ``check_soft.py``
     - Self-check of the soft-buffer model (``ldpc_soft_model``, listed in
       ``dv/ldpc/tests.txt``).

The floating-point receiver
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receiver follows the block so that its EVM and SNR are fair references.
Detection evaluates ``P(d)`` and ``R(d)`` with the ``DETECT`` settings, takes
the largest ``|P|`` among the qualifying positions as the coarse peak and its
angle as the CFO. Fine timing uses the rule of the interface specification
(section Burst timing and detection) on a correlation of its own: the
derotated samples are correlated with the whole known preamble, not with the
five-level half reference, at every position within one cyclic prefix of the
coarse peak. The start is the earliest position within 13 dB of the strongest
that is not below its next later neighbour. The burst counts as found only
when that position lies in the window. The FFT window then starts ``BACKOFF``
(8) samples before the useful part.

The preamble gives a reference on every grid point (a grid point on an odd bin
takes the mean of its even neighbours, or its one even neighbour next to DC).
For data symbol ``n`` the pilot products ``Y·X·conj(ref)`` are summed over the
antennas, and a common phase and a phase slope per bin are fitted to them by a
weighted least-squares fit across the band. The fitted rotation is removed from
that symbol's pilots and data, and each corrected pilot becomes its grid
point's next reference. The simpler estimate from neighbouring pilot products
is also available (``tracking="pairs"``). We keep the fit as the reference
because on two-path Rayleigh channels the neighbour estimate loses EVM, mostly
through its error at the band edges.

Time and frequency filtering follow the Coefficients section exactly, with
taps read back from the quantized words. MRC divides by ``sum |H|^2``, and
the max-log LLRs are weighted by ``sum |H|^2 / N`` with ``N`` the mean power
of the preamble's empty odd bins beyond bin 3. The SNR is the pilots' mean
received power less ``N``, over ``N``, so the noise and SNR it reports are the
figures of the Measurements section of the specification in floating point.

Coefficient sets
~~~~~~~~~~~~~~~~

Firmware does not know the channel, only that fine timing puts the earliest
path at the timing point and that the prefix holds what comes later. The sets
of ``gen_burst.py`` are therefore computed for the delay window, a flat power
delay profile from 2 samples before the timing point to ``CP - BACKOFF``
samples after it, and not for the scenario's true paths. The scenario's
Doppler frequency and SNR are used. ``gen_rand.py`` instead takes the union of
the true paths of the bursts that share a set, their fastest Doppler and their
lowest SNR.

Time vector ``(d, v)`` is the MMSE interpolator of the channel at the target
symbol from pilots at offsets ``d, d-4, ...`` with correlation
``J0(2π·fD·Δ·Tsym)``. Frequency vector ``f`` is computed for a carrier that
uses it, from the true bins of its 12 grid points and of the carrier (so
vectors 39 to 71 see the missing DC bin), with the correlation
``sum_p P_p·exp(-j2π·Δbin·τ_p/N)``. The delays include the FFT back-off. The
noise on the time-filtered grid is the pilot noise times the mean power gain of
the steady-state time vectors. Every vector is scaled to unit gain on the
channel it estimates, because two cascaded MMSE filters would otherwise shrink
the estimate twice at low SNR. The taps are rounded to 14 fractional bits and
saturated, and the number of saturated taps is written to ``summary.json``.

Test vectors
------------

``gen_burst.py`` writes these files, and ``gen_rand.py`` writes them too, with
an empty ``evm.txt``. Sample index 0 is the first sample the testbench drives.
Lines are plain text, fields separated by one space.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``ant<a>.hex``
     - One port word per line for antenna ``a``, 8 hex digits, I in bits 15:0
       and Q in bits 31:16.
   * - ``marks.txt``
     - ``<sample index> <slot number>`` for every sample that carries the slot
       mark. The testbench writes ``SLOT_NEXT`` with the first slot number and
       ``SLOT_LEN`` with ``slot_len`` from the summary before the first mark.
   * - ``desc.hex``
     - ``DESC0 DESC1 DESC2 DESC3`` per descriptor, in post order.
   * - ``coef_<set>.hex``
     - The 976 bank words of coefficient set ``<set>``. The summary gives the
       bank to load and the lookahead to commit.
   * - ``payload.txt``
     - One line per beat: ``<seq> <cw> <check> <tuser> <tkeep> <tlast>
       <tdata>``, ``tuser`` as 10 and ``tdata`` as 32 hex digits (lane 15
       first). The check code is explained below.
   * - ``cpl.txt``
     - One line per descriptor: ``seq status flags crc_pass cw_done snr16
       snr_tol16 cfo cfo_tol noise_lo noise_hi sat_lo sat_hi``, ``snr16`` in
       1/16 dB and ``cfo`` in 2^-24 cycles per sample. A tolerance or range
       of -1 means that field is not checked.
       A ``crc_pass`` of -1 is counted from the packets with ``crc_ok`` set.
   * - ``evm.txt``
     - Per burst the model's EVM in 1/100 dB and the allowed difference (-1
       where it is not checked), then the sent data symbols in burst order,
       scaled by 2^20.
   * - ``iters.txt``
     - Per burst the expected ``iters_max``: the cap for a burst sent as
       random bits, 0 without a preamble or data, the model's count where
       ``gen_rand.py`` finds it stable (below), and -1 (not predicted)
       elsewhere.
   * - ``summary.json``
     - Settings (``slot_len``, ``first_slot``, ``detect``, ``backoff``,
       coefficient banks), and per burst the window, the preamble start, the
       last sample, the true SNR and CFO, and what the model's own receiver
       found (timing, CFO, EVM, SNR, decoder iterations and convergence).

.. list-table:: Check codes of ``payload.txt``
   :header-rows: 1

   * - Code
     - Compared
     - Used for
   * - 0
     - Framing only: ``seq``, ``slot``, ``cw``, ``last_cw``, ``aborted``,
       beat count, ``tkeep`` and ``tlast``
     - Bursts marked undecodable (``--undecodable``, scenario ``nonconv``)
       and the held burst of scenario ``drop``
   * - 1
     - Everything, data bytes included
     - Every other codeword
   * - 2
     - Everything but the ``converged`` bit
     - Codewords whose convergence changes when the model's LLRs are scaled
       by ±1.5 dB, because the block's LLRs differ from the model's by their
       rounding
   * - 3
     - Framing and every flag, not the data
     - Bursts sent as random bits (``--corrupt``), whose codewords must come
       out with ``converged`` and ``crc_ok`` low
   * - 4
     - Framing and ``converged``, not ``crc_ok`` or the data
     - Codewords of ``gen_rand.py`` that run to a cap of 1 to 3 without
       converging

The expected ``snr_db`` is the true SNR, checked to ±1 dB where the burst's
SNR lies between 0 and 30 dB and the leakage of the preamble's even bins into
its empty ones, which ``gen_burst.py`` measures on the noise-free waveform,
stays 12 dB below the noise. Beyond that leakage the floating-point
receiver's own figure on the same waveform is expected, to ±1 dB.
``model_snr_accuracy`` checks the floating-point figure against the true SNR
on every burst between 0 and 30 dB of the 23 scenarios that
``model_scenarios`` generates, and ``top_snr`` checks the block's
figure against it at 0, 10, 20 and 30 dB on AWGN and two kinds of two-path
Rayleigh channel.
The CFO is checked from 10 dB, to ±0.005 subcarrier plus the Doppler
frequency. ``gen_rand.py`` expects the true SNR and CFO and leaves a field
unchecked on a burst where the model's own receiver misses it (SNR by more
than 0.5 dB, CFO by more than half the tolerance). ``t_done`` is not
predicted by the model. The testbench compares it with its own count of
cycles (see `What is compared`_).

``noise`` and ``sat_count`` are predicted on the block's own FFT output.
``measure.py`` removes the DC average of the interface specification (section
Sample ports) from the port samples and takes the number of halving stages
``S`` from the scale rule of the Synchronization (ssn_sync) page (section
Measurements), because the interface specification does not give the FFT's
scaling. It then transforms the preamble and every data symbol at the model's
CFO, without normalization and divided by ``2^S``, and applies the formula of
the Measurements section to the empty bins. The noise on those bins changes
with the FFT window, so every burst start that the timing rule allows (two
samples either side of each path it may choose) is evaluated and the range
runs from the smallest to the largest result. Where ``R_max`` comes within
0.5 % of a step of the scale rule over the positions where ``|P|^2`` is within
10 % of its peak, both scales are evaluated and the range spans them.

The block's arithmetic ahead of the noise sum (derotator, FFT, output
rounding) is allowed 0.1 dB of the noise at 30 dB SNR, the smallest part of
the error budget that the specification gives for ``snr_db``, which names no
error in the noise sum. As a share of the mean bin power (2.33·10^-5) that
allowance grows above 30 dB, to about ±7 % of the noise at 35 dB. One more
unit covers the rounding of each term and of the quotient. For ``sat_count`` a
bin is certainly saturated when its magnitude exceeds √2 times full scale plus
six standard deviations of that share of its symbol's bin power, and possibly
saturated above full scale less the same margin. The range runs from the
certain count on the used carriers to the possible count on every bin.
``noise`` is left unchecked where an empty bin may saturate, and both fields
on a held burst, whose lost samples are unknown. A burst that never reaches
the FFT (``MISSED``, ``LATE``, ``COEF_MISSING`` or aborted in the queue) has
no pilots and must report 0 for both. ``top_sat_step`` drives the FFT into
saturation on purpose. Elsewhere the scale rule keeps the bins below full
scale, so most bursts expect a ``sat_count`` of 0.

Spread of the SNR report
~~~~~~~~~~~~~~~~~~~~~~~~

One burst says little about how far ``snr_db`` spreads, so two tests measure
the spread over many independent AWGN bursts of four data symbols. The error
of a burst is its report less the true SNR. Its sample standard deviation
``s`` over ``n`` bursts passes when it lies in the two-sided 99.9 %
chi-square range for the figure ``σ`` of the specification's table, widened
by the table's rounding:

.. math::

   (\sigma - 0.005)\sqrt{\frac{\chi^2_{0.0005}(n-1)}{n-1}} \le s \le
   (\sigma + 0.005)\sqrt{\frac{\chi^2_{0.9995}(n-1)}{n-1}}

For 0.44 dB this accepts 0.403 to 0.478 dB at 1,000 bursts and 0.336 to
0.552 dB at 100, so a spread about 9 % or 25 % away from the table fails. The
range assumes a normal error. On one antenna at 512 points the error has an
excess kurtosis of about 0.4, which widens the true range by about a tenth.

``model_snr_spread`` sends the bursts through the transmitter, the channel,
the port quantization and the floating-point receiver, detection included.
That detection misses 1 to 4 % of the 0 dB bursts: the coarse peak lands just
ahead of the plateau, and fine timing searches only one prefix either side of
it. Those bursts are measured at the true start and CFO. The test also
requires the table to agree with its formula within 0.005 dB, and holds the
number of bursts beyond ±1 dB to the 99.9 % binomial range of the share that
a normal error with the measured mean and spread predicts. That share is the
miss the specification lists, so it is reported and not held to the target.

``top_snr_spread`` and ``top_snr_spread_nant1`` send 100 bursts each through
the block. Every burst's ``snr_db`` must lie within 1 dB of the
floating-point receiver's figure on the same waveform, and at the end of the
run the testbench checks ``s`` against the range that ``gen_plan.py`` writes
into ``plan.txt``. The burst count is held down by the generator, which keeps
every burst's channel output over the whole stream, so its memory grows with
the square of the count (over 6 GB at 200 bursts).

These figures were measured at commit 5ca3390 on seed 1, in the simulator for
the top-level tests:

.. list-table::
   :header-rows: 1

   * - Test
     - Antennas, FFT size, SNR
     - Bursts
     - Table
     - ``s``
     - Accepted
     - Beyond 1 dB
   * - ``model_snr_spread``
     - 2, 1024, 0 dB
     - 1,000
     - 0.44 dB
     - 0.445 dB
     - 0.403 to 0.478 dB
     - 2.0 % (2.5 % predicted)
   * - ``model_snr_spread``
     - 1, 512, 0 dB
     - 1,000
     - 0.88 dB
     - 0.922 dB
     - 0.811 to 0.951 dB
     - 25.7 % (28.0 %)
   * - ``model_snr_spread``
     - 4, 1024, 0 dB
     - 500
     - 0.31 dB
     - 0.297 dB
     - 0.274 to 0.348 dB
     - 0 (0.1 %)
   * - ``model_snr_spread``
     - 1, 1024, 0 dB
     - 500
     - 0.62 dB
     - 0.652 dB
     - 0.552 to 0.691 dB
     - 11.0 % (12.5 %)
   * - ``model_snr_spread``
     - 2, 1024, 10 dB
     - 300
     - 0.19 dB
     - 0.190 dB
     - 0.160 to 0.222 dB
     - 0
   * - ``model_snr_spread``
     - 1, 512, 10 dB
     - 300
     - 0.37 dB
     - 0.401 dB
     - 0.317 to 0.426 dB
     - 1.0 % (1.3 %)
   * - ``top_snr_spread``
     - 2, 1024, 0 dB
     - 100
     - 0.44 dB
     - 0.464 dB
     - 0.336 to 0.552 dB
     - 5 %
   * - ``top_snr_spread_nant1``
     - 1, 512, 0 dB
     - 100
     - 0.88 dB
     - 0.826 dB
     - 0.676 to 1.097 dB
     - 24 %

On the two-antenna line the block's report differs from the floating-point
one by 0.05 dB RMS and at most 0.12 dB, and both put the same five bursts
beyond 1 dB. Verilator gives the same figures, in about 34 CPU minutes
against under 4 in the simulator. On one antenna at 512 points the measured spread runs a few
percent above the table in the model. Part of that is the formula itself, a
first-order approximation, and part is fine timing at 0 dB. The one-antenna
line passes since the fine timing's rule has its noise floor term. Without
it the block placed 8 of those bursts 12 to 58 samples early, which failed
their ``t_done`` and three ``noise`` checks.

Scenarios
~~~~~~~~~

The SNR is per used carrier and antenna, with unit mean channel power. The
ports run at an RMS level of 2048. The QPSK descriptor is the requirements'
example (``slot=1190 win=256 ant=0b11 nfft=1024 cp=1/8 nsym=6 qam=4 z=96
kb=10 ncw=1 e=9240 iters=10 coef=2``), and the coefficient sets have lookahead
0 (causal, four pilots) unless ``--lookahead`` says otherwise. "Two paths" are Rayleigh paths 0 and 31 samples
apart, the second 3 dB down unless stated, with 50 Hz Doppler and 10 ppm
sampling offset, at 30 dB.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Bursts
     - Channel
   * - ``qpsk``
     - QPSK descriptor, preamble at a random offset in the window
     - AWGN, 20 dB
   * - ``qpsk_awgn``
     - QPSK descriptor, ``DETECT.THRESHOLD`` = 0x2000
     - AWGN, 1 dB
   * - ``qpsk_rayleigh``
     - QPSK descriptor
     - Two paths, powers drawn from the profile
   * - ``rayleigh_weak_first``, ``rayleigh_weak_second``
     - QPSK descriptor
     - Two paths, first or second path 10 dB down over the burst
   * - ``evm``
     - QPSK descriptor, EVM compared
     - Two paths
   * - ``qam256_rayleigh``
     - 256-QAM rate 2/3 (Z=384, 4 symbols, 4 codewords, E=5,760), EVM
       compared
     - Two paths
   * - ``doppler_sfo``
     - QPSK descriptor
     - Two paths, 300 Hz Doppler, 40 ppm sampling offset, 25 dB
   * - ``b2b``
     - QPSK descriptor twice, one symbol apart, ``slot_len`` one symbol
     - AWGN, 20 dB
   * - ``b2b_max``
     - 256-QAM, Z=384, 14 symbols, 4 codewords of 18,432 bits, twice, one
       symbol apart
     - AWGN, 35 dB
   * - ``qam64``
     - The requirements' 64-QAM descriptor
     - AWGN, 30 dB
   * - ``n512``
     - 16-QAM, 512 points, prefix 1/8, 4 symbols, 2 codewords
     - AWGN, 20 dB
   * - ``formats``
     - The ``n512`` burst with prefix 1/4, then the QPSK descriptor with
       prefix 1/16, one coefficient set each
     - AWGN, 20 dB
   * - ``cp``
     - The QPSK descriptor with prefix 1/4, then with prefix 1/16
     - AWGN, 20 dB
   * - ``snr``
     - Twelve QPSK bursts of four symbols (Z=48, E=6,000), ``DETECT.THRESHOLD``
       = 0x2000
     - AWGN, two paths, and two paths at 100 Hz, each at 0, 10, 20 and
       30 dB
   * - ``snr_spread``
     - ``--bursts`` QPSK bursts of four symbols (Z=48, E=6,000), 100 by
       default, ``DETECT.THRESHOLD`` = 0x2000
     - AWGN, 0 dB
   * - ``snr_spread_512``
     - The same at 512 points (Z=48, ``kb`` = 6, E=3,080), for one antenna
     - AWGN, 0 dB
   * - ``missed``
     - QPSK descriptor, no burst
     - AWGN
   * - ``window_end``
     - QPSK descriptor, preamble on the window's last sample
     - AWGN, 20 dB
   * - ``cfo_pos``, ``cfo_neg``
     - QPSK descriptor
     - AWGN, 20 dB, CFO of +0.45 and -0.45 subcarrier
   * - ``fade``
     - QPSK descriptor
     - AWGN, 20 dB, antenna 1 30 dB down on the middle third of the carriers
   * - ``corners``
     - ``window_end``, ``cfo_pos``, ``cfo_neg``, ``fade`` and ``doppler_sfo``
       one slot after another
     - As in each scenario
   * - ``nonconv``
     - 256-QAM, Z=48, E=576, cap 16, undecodable, then at once the 64-QAM
       descriptor at Z=384
     - AWGN, 10 dB then 30 dB
   * - ``late``
     - Three 512-point QPSK bursts (Z=96, prefix 1/16, 4 symbols). The second
       descriptor is posted once its window has opened, half-way to its
       preamble, and its burst is on the air.
     - AWGN, 20 dB
   * - ``drop``
     - A 4-codeword QPSK burst, 192 codewords of 256-QAM at Z=48 over 24
       symbols whose payload is held, and a QPSK burst, 512 points, three
       symbols apart
     - AWGN, 30 dB
   * - ``list``
     - Descriptors from ``--desc``, ``--guard`` symbols apart, one coefficient
       set per FFT size and prefix
     - AWGN, 25 dB unless ``--snr``

A late burst expects ``LATE`` with the late flag, no packet, ``crc_pass``,
``cw_done``, ``iters_max`` and ``snr_db`` 0 (the block sees no pilot), and
its CFO is not checked. ``summary.json`` gives the sample after which the
testbench posts it, and ``plan.txt`` a ``late`` line. The held burst of
``drop`` expects ``DROP`` with the drop flag, every packet checked for
framing only (check code 0), ``cw_done`` equal to ``ncw``, ``crc_pass``
counted from the packets with ``crc_ok``, no ``snr_db`` and the CFO of its
preamble, which is measured before the hold. ``plan.txt`` marks it with a
``hold`` line. Neither burst has an ``evm.txt`` entry.

.. list-table:: Options of ``gen_burst.py``
   :header-rows: 1

   * - Option
     - Effect
   * - ``--scenario``, ``--seed``
     - Scenario above and its seed
   * - ``--desc``, ``--guard``, ``--slot-len``
     - Descriptors in firmware notation, symbols between bursts and slot
       length, for scenario ``list``
   * - ``--snr``, ``--cfo``
     - SNR in dB and CFO in subcarriers of every burst
   * - ``--burst-snr SEQ:DB``
     - SNR of one burst
   * - ``--corrupt SEQ``
     - Random bits at full power in place of every codeword of a burst. Sync,
       pilots and the noise estimate see an ordinary burst, but no codeword
       converges, so the decoder runs to its cap. Check code 3, and
       ``iters.txt`` expects the cap.
   * - ``--step SEQ:DB``
     - One burst raised by ``DB`` from data symbol 2 on. The FFT's scale
       follows the preamble, so a large step saturates the last symbols. The
       step waits for symbol 2 because the preamble search runs up to
       ``N + CP`` positions past the plateau and would follow a stronger
       correlation in symbol 1. ``snr_db`` is not checked on that burst.
   * - ``--undecodable SEQ``
     - Framing only for a burst's packets (check code 0), for example at low
       SNR, with ``crc_pass`` expected 0
   * - ``--nant``
     - Antenna ports of the build (1, 2 or 4). A descriptor with the default
       mask takes all of them. The model's receiver uses the antennas of the
       burst's mask.
   * - ``--llr-w``
     - LLR width of the build, for the model's receiver
   * - ``--rms``
     - Complex RMS of the port samples, 2048 by default
   * - ``--doppler``
     - Doppler frequency in Hz of every burst, used by its channel and its
       coefficient set
   * - ``--lookahead``
     - Lookahead L of the coefficient sets in order of first use, for
       example ``2,1``. The last value serves the sets after it. 0 by
       default.
   * - ``--backoff``
     - ``BACKOFF`` register value. The sets are computed for the back-off the
       block uses, which is at most the prefix length.
   * - ``--detect``
     - ``DETECT`` register value in place of the scenario's
   * - ``--expect-missed SEQ``
     - A burst sent below the ``DETECT`` limits. The model's detector must
       miss it, and the block must complete it ``MISSED`` with no packet.
       ``plan.txt`` gives it no timing, because the block never sees it.
   * - ``--bursts``
     - Bursts of scenarios ``snr_spread`` and ``snr_spread_512``
   * - ``--dc``
     - A constant offset of this magnitude in LSB on every port from the first
       sample, at another phase on each antenna. The first mark moves back by
       16,384 samples, four time constants of the block's DC average, and the
       model's receiver sees the stream without the offset.
   * - ``--dc-residual``
     - A DC offset on every port that drifts so that the block's DC average
       trails it by a constant residual this many dB below the signal RMS,
       at another phase on each antenna (``top_dc_residual_cfo``)
   * - ``--lanes``, ``--soft-entries``
     - Decoder lanes and soft-buffer entries of the build, which set the
       codeword groups and the entries the model keeps
   * - ``--absent SEQ``
     - A burst that is posted but never sent, so that it completes
       ``MISSED``
   * - ``--abort SEQ:SYMBOL``
     - The testbench aborts a burst in the chain inside one of its data
       symbols
   * - ``--abort-load SEQ:GROUP``
     - The testbench aborts a burst while that group loads into the soft
       buffer (see `Top-level tests`_)
   * - ``--hold SEQ``
     - The testbench holds a burst's payload from its first beat to its last
       sample, which overruns the history (``DROP``)
   * - ``--drop-from SEQ:GROUP``
     - The held burst's groups from ``GROUP`` on carry random bits and must
       load under its drop bit (see `Top-level tests`_)
   * - ``--reset SEQ``
     - The testbench resets the block inside a data symbol of this burst
   * - ``--alone-fails SEQ``
     - A retransmission whose own LLRs must fail to decode every codeword,
       over the LLR spread, or the generator stops
   * - ``--out``
     - Folder of the vector files, the current one by default
   * - ``--no-check``
     - Skips the floating-point receiver

Model self-checks
~~~~~~~~~~~~~~~~~

These run in CI, as scripts (``sims=python``).

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``model_ldpc``
     - Encoder equal to py3gpp's on random information at every Z and ``kb``;
       every codeword passes our and py3gpp's parity checks; CRC check value;
       rate matching and recovery, including wraps, saturation and order;
       ``layers_run`` examples; ``decode_fixed`` equal to a literal scalar
       reading of the decoder rules; noiseless and noisy codewords decode at
       ``LLR_W`` 5, 6 and 7; random input never converges; batch equals
       single; a wrong full-confidence bit on parity columns 14, 47 and 51 is
       corrected by both decoders; the float decoder decodes.
   * - ``model_chain``
     - Sequences, carrier map, pilot counts and grid cover, preamble halves and
       power, QAM against py3gpp, interleaver, codeword placement, OFDM round
       trip, noise level, CFO, fading power, faded third, sampling offset,
       coefficient words and the delay window, interpolation across DC and the
       band edges, detection at the window's last sample and one sample past
       it, CFO at ±0.45 subcarrier, fine timing on two paths 31 samples apart
       with the first 2 to 16 dB weaker, detection at 0 dB, no detection on
       noise, noiseless decoding at both FFT sizes, register words, and the
       vector files.
   * - ``model_scenarios``
     - Every scenario but ``snr`` and ``list`` (23 in all) is generated on
       seeds 1 and 2. The model's receiver
       finds every burst at a start the timing rule allows, gets the CFO
       within tolerance, decodes every decodable burst and fails on the
       undecodable one.
   * - ``model_snr_accuracy``
     - The model's SNR report within 1 dB of the true SNR on every burst
       between 0 and 30 dB of the same 23 scenarios, on seed 1. The ``snr``
       scenario is not among them. This fails today on ``doppler_sfo`` (see
       `Known failures`_).
   * - ``model_snr_scenario``
     - The checks of ``model_scenarios`` on the ``snr`` scenario alone. This
       fails today on the CFO of its 10 dB two-path burst (see `Known
       failures`_).
   * - ``model_snr_spread``
     - The standard deviation of the floating-point ``snr_db`` over
       independent AWGN bursts against the specification's table, and the
       share of bursts beyond 1 dB against the one the spread predicts (see
       `Spread of the SNR report`_)

Note that py3gpp derives the shift set from the information length and picks
set 7 at Z=48, so at that size the check drives py3gpp's encoder core with
set 1 directly.

Top-level testbench
-------------------

The testbench ``tb_top`` in ``dv/top`` drives ``ssn_top`` from the model's
files, in the default build or with the parameters a test sets. A test runs
its generator in its run folder and then ``dv/top/gen_plan.py``, which copies
the settings and the per-burst timing of ``summary.json`` into ``plan.txt``, a
plain-text file that the simulator reads with ``$sscanf``. Everything is
written as plain classes in ``ssn_top_tb_pkg``, connected by queues and direct
calls.

.. list-table::
   :header-rows: 1

   * - Class or module
     - Job
   * - ``top_plan``
     - Reads ``plan.txt``, ``desc.hex``, ``coef_<set>.hex``, ``ant<a>.hex``,
       ``marks.txt``, ``payload.txt``, ``cpl.txt`` and ``iters.txt`` into
       expected bursts, with the aborts and ``TIMEOUT`` values that
       ``gen_rand.py`` adds to ``plan.txt`` and the late posts and held
       payloads of ``gen_burst.py``
   * - ``top_desc``
     - A descriptor, with constraints for every legal range of the
       specification, its register words and its firmware notation
   * - ``desc_sequence``
     - The descriptors in post order: the model's, then constrained-random
       ones in windows without a preamble, one-field mutations that must be
       refused, and legal descriptors with Z above ``LANES``
   * - ``axil_driver``
     - AXI4-Lite manager with random valid and ready delays. Address and data
       of a write start in either order or together. Every response code is
       checked.
   * - ``sample_driver``
     - One per antenna. A fractional accumulator (3,072 per cycle, wrapping at
       57,500) gives one sample set every 18 or 19 cycles, exactly 575/30.72
       on average. Slot marks sit at the model's positions. After the file
       ends the ports carry zeros.
   * - ``payload_monitor``
     - Drives ``m_axis_tready`` (70 % high by default, with a random stall of
       20 to 400 cycles about once in 1,000 cycles, the hold of a burst
       ended by ``TIMEOUT``, and the hold of a burst from its first beat to
       its last sample), collects packets and checks ``tkeep``,
       ``tlast`` and a constant ``tuser`` within a packet, except
       ``aborted`` on the last beat of a cut packet
   * - ``status_monitor``
     - Waits for ``irq_o`` (with only ``IRQ_ENABLE.CPL`` set) or 4,000 cycles,
       clears ``IRQ_STATUS.CPL``, then reads and pops records until
       ``CPL0.VALID`` is 0
   * - ``top_scoreboard``
     - Compares packets and completion records in order
   * - ``top_coverage``
     - Covergroup and hit table over QAM order, ``kb``, lifting size, prefix,
       FFT size, channel, status, stream wrap, abort and antenna count
   * - ``pace_monitor``
     - With ``+pace``, measures the decoder's pace from the packets (see
       `Decoder pace`_)
   * - ``top_env``
     - Reset, first access, configuration, coefficient loads, posts, aborts,
       the reset in mid-burst, the watchdog and the verdict
   * - ``ssn_top_tb_lat``
     - Bound into ``ssn_top``. Measures both latency figures on every burst.
   * - ``ssn_top_tb_evm``
     - Bound into ``ssn_top`` at the equalizer output. Compares the equalized
       data carriers of each burst with the sent symbols of ``evm.txt``.
   * - ``ssn_top_tb_chk``
     - Bound into ``ssn_top``. Concurrent assertions on every handshake at the
       pins.
   * - ``ssn_top_tb_take``
     - Bound into ``ssn_ldpc``. Records every group the decoder takes at its
       input port (``deint_ldpc_valid_i``, ``deint_ldpc_ready_o``, the
       beat's sequence number and ``cw_base``) and the cycles in which each
       burst's ``ctl_kill_i`` and ``ctl_drop_i`` bits rise.
   * - ``ssn_top_tb_load``
     - Bound into ``ssn_ldpc_soft``. Gives each taken group its load window
       from the soft buffer's ports: ``start_i`` with the group's
       ``cw_base_i`` opens it, ``done_i`` closes it, and it notes the first
       cycle of ``kill_i`` inside it and whether the burst's drop bit was set
       at ``start_i``. ``+load_trace`` prints every load.

A test starts with reset low for 10 cycles. In the first cycle after reset
the testbench presents a read of ``ID`` and a write of ``SLOT_NEXT`` together.
It then checks ``BUILD`` against the build's parameters, writes ``SLOT_LEN``,
``DETECT``, ``BACKOFF``, ``TIMEOUT`` and ``IRQ_ENABLE``, loads every
coefficient set into the bank the summary names, commits it with its
lookahead, checks ``COEF_STATUS`` and posts the descriptors, at most
``DESC_DEPTH`` before the samples start and the rest as completions free
their entries. A late descriptor and those after it wait for the samples,
the late one until its sample from ``summary.json`` has been driven. Sample 0
of the files is driven only after the first posts, so a window never opens
before its coefficients are valid.

What is compared
~~~~~~~~~~~~~~~~

Packets are compared beat by beat with ``payload.txt`` in order, as the check
code of each line says: the number of beats, ``tkeep``, ``tlast``, ``tuser``
and the bytes of every lane that ``tkeep`` marks. ``aborted`` is always
compared. After a reset the sequence numbers restart, so the testbench keeps
the block's number for every post and puts it into the expected ``tuser``. A
packet cut by an abort in the chain must carry the expected framing with
``aborted`` set, end with ``tlast`` and match the expected bytes up to its
last beat. The packets that an abort left unsent are skipped.

Completion records are compared with ``cpl.txt`` in post order.

.. list-table::
   :header-rows: 1

   * - Field
     - Rule
   * - ``valid``, ``seq``, ``status``, ``flags``, ``slot``, ``crc_pass``,
       ``cw_done``
     - Exact. After an abort in the chain or a ``TIMEOUT`` kill,
       ``cw_done`` must equal the packets seen whole and ``crc_pass`` those of
       them with ``crc_ok``. ``snr_db`` and ``cfo`` are not checked after a ``TIMEOUT`` kill.
   * - ``snr_db``, ``cfo``
     - Within the tolerance of ``cpl.txt``, unless it is -1
   * - ``noise``, ``sat_count``
     - Within the ranges of ``cpl.txt``, unless they are -1. After an abort
       in the chain or a ``TIMEOUT`` kill ``noise`` is not checked and
       ``sat_count`` may lie anywhere from 0 to the upper bound.
   * - ``iters_max``
     - Equal to ``iters.txt`` where it gives a value, otherwise 1 to the
       descriptor's cap for a burst with data and 0 without. At most the cap
       for a burst ended by ``TIMEOUT``.
   * - ``t_done``
     - Within 38 cycles (two samples) of the cycles from the last sample to
       the record's write, as the bound monitor measures them at the ports.
       For a burst killed before its last sample, 0 or at most the cycles
       since the abort (killed before its preamble decision, it has no data),
       and above the register value for a burst ended by ``TIMEOUT``. For a
       late burst, at most the cycles from its post to the record's read.
   * - Packets of the burst
     - All received before its record is read

Posts are answered ``OKAY`` and ``QUEUE.LAST_SEQ`` must show the new number. At
the end of a test ``CNT_OVERRUN`` is 0 (at least 1 after a held burst),
``CNT_COMPLETED`` equals the records read since the last reset, ``QUEUE`` shows
nothing queued, outstanding or waiting, ``CPL0.VALID`` is 0, ``ERROR`` bits 0
to 7 are clear, every burst not dropped by a reset has completed, and the EVM
monitor has compared every burst that ``evm.txt`` asks for. ``ERROR.SLOT`` is
not checked, because in many scenarios the first mark comes more than
``SLOT_LEN`` samples after the first set (sample 200 at a slot length of 128),
so a missing mark is reported before it. ``top_ctl_regs`` checks the slot
faults where they are known exactly. In a test without a reset ``CNT_LATE`` and
``CNT_DROP`` must equal the expected ``LATE`` and ``DROP`` records, and
``IRQ_STATUS.DROP`` must be set exactly when there was one.

The EVM monitor counts the equalized carriers of every burst and checks their
number and symbol order. Where ``evm.txt`` gives an allowed difference, the
block's EVM over the burst must lie within it of the floating-point
receiver's. Only the ``evm`` and ``qam256_rayleigh`` scenarios set one
(0.5 dB). The random tests write an empty ``evm.txt``, so they compare no EVM.

Latency
~~~~~~~

``ssn_top_tb_lat`` counts the cycles in which port 0 carries a beat. The
drivers present every sample set on all ports at once, in reset too, so that
count is the sample index of the model's files. From the preamble start ``P``
of the summary and the symbol length ``L`` (``nfft`` plus prefix), the last
sample of data symbol ``m`` is ``P + (m + 2)·L - 1``.

* LLR latency: on the ``demap_deint`` beat with ``last`` set for data symbol
  ``n`` (``n + 3 < nsym``), the cycles since the last sample of symbol
  ``n + 3``. Bound 3,000 on every burst but a held one, whose LLRs back up
  behind its payload. A burst that completes OK must have a figure for each
  of its ``nsym - 3`` symbols.
* Completion latency: on the burst's trailer at ``out_ctl_valid``, the cycles
  since its last sample. Bound 12,000 where the target applies (Z = 384,
  256-QAM, cap 10), and with ``+bound_every_burst`` on every burst with a cap
  of 10 or less. Other bursts are measured and reported.
* Record write: ``irq_o`` rises in the cycle after a record is written,
  because the completion monitor enables only ``IRQ_STATUS.CPL`` and clears
  it before every drain. The rising edge is credited to the newest trailer.
  A burst whose record was written while ``irq_o`` was already high is
  compared with its trailer cycle instead, which is the cycle of the write.

``t_done`` starts at the block's own estimate of the burst's last sample, so
it carries the block's timing error. We accept two samples (38 cycles) of it.
A larger gap points to a fine-timing error or to ``t_done`` counting from the
wrong cycle. Each burst's worst LLR latency and its trailer latency are
printed when its completion is checked, and the worst figures of the test at
its end. ``+llr_trace`` prints the LLR latency of every symbol.

Decoder pace
~~~~~~~~~~~~

With ``+pace`` the testbench checks that the decoder keeps up with a stream
of symbols, using only the ports. A group of codewords counts as decoded at
the accepted ``tlast`` of its last codeword's packet (``cw`` in ``tuser``,
with the short group first as the interface specification gives). The symbol
time is the symbol length in samples at 575/30.72 cycles per sample, 21,562.5
cycles for 1,152 samples.

A decoder that is waiting for data only shows how fast the data came, so we
measure it while it has a backlog. The groups of a burst's last symbol cannot
be decoded before its last sample and then reach the decoder at the
demapper's rate, far faster than a group decodes. From the first group that
completes after the burst's last sample to the burst's last group, the
decoder's rate is

.. math::

   R_{dec} = \frac{(n - 1)\, T_{sym}}{t_n - t_1}

groups per symbol time, with ``n`` the groups in that span and ``t`` their
completion cycles. The burst's symbols deliver ``R_in = groups / nsym``
groups per symbol time, and the check is ``R_dec >= R_in`` on every burst
that completes OK. This is the right rule because a decoder that is slower
than the symbols while it has work falls further behind with every symbol,
and no buffer in front of it can bound the latency of a long stream, while a
faster one drains its backlog between symbols. The measure includes the
stalls of ``m_axis_tready``, and the span can be short by at most one such
stall when the first group's packet waited for it. A burst with fewer than
two groups after its last sample fails, because its rate cannot be measured.
Each burst prints one line:

.. code-block:: text

   pace: burst 0 delivered   8.00 groups/symbol, decoded  30.75 groups/symbol ( 61.51 codewords/symbol), 7 groups in 4908 cycles, symbol 21562.5 cycles

``build_lanes96_small``, ``build_lanes192_small`` and
``build_lanes96_nine_groups`` run with ``+pace``. In their long-tier runs
(``python3 dv/run.py --tier long``) on commit ``1201f42``, whose decoder
and deinterleaver are the release's, the decoder finishes a group of the smallest codewords with
every iteration run in about 700 cycles at both widths. That is 29.7 to 31.4
groups per symbol time at 96 lanes (59 to 62 codewords) and 30.0 to 32.1 at
192 lanes (120 codewords at Z=48), against 8 and 4 groups delivered, so the
decoder keeps pace with a margin of 3.7 and 7.5. In
``build_lanes96_nine_groups`` it decodes 30.0 groups per symbol time against
7.15 delivered (4.2).

``build_lanes192_five_groups`` and ``dec_three_groups`` send the burst of
``build_lanes96_nine_groups`` to the 192-lane and the default build, where its
data symbol 23 ends five and three groups, the most a symbol can complete at
those widths. The decoder keeps the same rate there, 30.0 to 30.1 groups per
symbol time against 3.59 and 1.81 delivered (8.4 and 16.5). Every LLR latency
is 2,736 or 2,737 cycles, as at 96 lanes, and the trailer follows the last
sample by 5,967 to 5,971 cycles at 192 lanes and 4,564 to 4,566 at 384, in
both simulators on commit ``de46890`` (the RTL of ``1201f42``).

Assertions
~~~~~~~~~~

Valid is held until ready, with a stable payload, on AW, W, AR, B, R and
``m_axis``. The address and data of a write are taken in the same cycle.
Responses are ``OKAY`` or ``SLVERR``. ``tkeep`` is all ones before ``tlast``.
While ``rst_ni`` is low no ready is high and ``m_axis_tvalid_o``,
``s_axil_bvalid_o``, ``s_axil_rvalid_o`` and ``irq_o`` are low.
``s_axis_ant_tready_o`` is high at every edge outside reset, the first one
after reset ends included, and at that edge every other output still holds its
reset value. An AXI4-Lite ready is high for one cycle at a time, and only
after the slave saw a request with no transfer of its kind open in the cycle
before. Such a request always raises it. Read data and write responses come
one cycle after acceptance, the response to a post four cycles after.

Reset ends at a clock edge, and every AXI4-Lite ready comes from a flop, so a
request presented in the first cycle after reset is accepted at the second
clock edge, as any request is. The testbench checks exactly that for its
first read and write after every reset.

Reset in mid-burst
~~~~~~~~~~~~~~~~~~

With ``+reset_burst=<n>`` the testbench resets the block inside a random data
symbol (from 1 to ``nsym - 2``) of burst ``n``, for 3 to 30 cycles, while the
samples keep flowing. The completion monitor is held off and no AXI4-Lite
transfer is open at that moment. Bursts in the chain are dropped without a
record. After the first access the testbench writes ``SLOT_NEXT`` with the
number of the next mark, checks that the queues are empty and
``CNT_COMPLETED`` is 0, configures the block again, reloads the coefficients,
and posts the descriptors after burst ``n``, which must then complete exactly.

The block has one clock domain and one reset, so ``top_reset`` and the four
resets of ``top_ctl_reset`` are the resets in mid-traffic that the
requirements ask for. Both present a read and a write in the first cycle
after reset ends. ``top_ctl_reset`` also releases reset in a cycle that
carries a sample set, which must be counted in ``SAMPLE_COUNT``, and with
``m_axis_tready`` high.

Plus arguments
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Argument
     - Effect
   * - ``+data=<dir>``
     - Folder of the vector files and ``plan.txt``, the run folder by
       default
   * - ``+case=<name>``
     - A control case in place of the usual sequence (see `Control cases`_)
   * - ``+reset_burst=<n>``
     - Reset in mid-burst, above
   * - ``+random_missed=<k>``
     - ``k`` random legal descriptors after the model's, at slots
       ``first_slot + 1``, ``+ 3`` and so on, window at most 400 samples.
       Expected ``MISSED``, or ``COEF_MISSING`` when the set is not loaded.
   * - ``+random_refused=<k>``
     - ``k`` posts with one field out of range before the real ones: each is
       answered ``SLVERR`` and sets ``ERROR.FIELD``, ``LAST_SEQ`` does not
       move and ``CNT_REFUSED`` counts them
   * - ``+refused_z=<k>``
     - ``k`` posts, legal but for a Z above the build's ``LANES``, refused in
       the same way
   * - ``+refused_soft=<k>``
     - ``k`` posts, legal but for their soft fields, refused in the same
       way: every second one with ``soft`` = 3, the others with an ``sbuf``
       whose range runs past ``SOFT_ENTRIES``
   * - ``+bound_every_burst``
     - Completion bound on every burst with a cap of 10 or less
   * - ``+pace``
     - Decoder pace check (see `Decoder pace`_)
   * - ``+llr_trace``
     - LLR latency of every symbol in the log
   * - ``+load_trace``
     - Every soft group's load window in the log (see `Top-level
       testbench`_)
   * - ``+slot_len=<s>``
     - ``SLOT_LEN`` other than the summary's
   * - ``+timeout=<c>``
     - ``TIMEOUT`` register (0 by default)
   * - ``+ready_percent=<p>``
     - Share of cycles with ``m_axis_tready`` high
   * - ``+watchdog=<c>``
     - Cycle limit. By default 19 cycles for every sample of the files and
       4,000 more, plus 300,000 and 20,000 per ``+random_missed``
       descriptor.

Control cases
~~~~~~~~~~~~~

The control, error and reset cases run in ``tb_top`` too, so they share its
Verilator model. With ``+case=<name>`` the testbench starts the control
environment of ``dv/top/ctl`` in place of the usual one, and ``<name>`` selects
a directed sequence, listed with the tests below. That environment reuses
these classes and reads two event probes, which are bound in every run:
``ssn_top_ctl_probe`` at the pins and the demapper output, and
``ssn_top_ctl_chain`` inside ``ssn_ctl`` (window openings and the bank bound,
bank releases, takes, kills, trailers, overrun pulses, skew events and the last
sample that sync schedules for each burst). Its sample driver puts random data
on the ports between samples. Every case ends by checking ``CNT_COMPLETED``,
``QUEUE``, ``CPL0``, ``ERROR`` and ``CNT_OVERRUN``, and that a pop of the empty
queue is refused with ``ERROR.POP_EMPTY``.

Requests that meet
~~~~~~~~~~~~~~~~~~

The Interface specification (section Requests that meet) gives the outcome
wherever two requests meet on one resource in the same cycle.
``top_ctl_races`` creates these meetings through the pins. The probes only
time a request and confirm that it met the other one, and a meeting that does
not happen fails the test. The outcome is read back over AXI4-Lite and from
the records and packets.

Most requests are aimed from a latency that the case measures on an earlier
event of the same kind in the same run. The payload of every burst is held
with ``m_axis_tready`` low until its first beat is offered, and then released
with ``tready`` high, so its record follows the first beat by a fixed number
of cycles and a write can be placed on the record's cycle. Note that the
controller registers bind requests and bank releases, so a write meets a
window opening or a release when it is accepted in the cycle after the
request. A kill bit rises in the cycle after its abort or timeout, and a post
is decided in the third cycle after it is accepted.

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Top-level test and how the cycle is reached
   * - Post decision and the block taking the head descriptor
     - ``top_ctl_races``. Six late descriptors wait behind one whose window
       lies far ahead, and its abort frees sync, which then takes them one
       after another. A first round gives the take cycles, and in a second
       round a post is decided in the cycle of a take.
   * - Post decision and a completion written
     - ``top_ctl_races``, a post decided in the cycle of the record of burst 5
   * - Post with ``DESC_DEPTH`` outstanding
     - ``top_ctl_full``, ``top_ctl_full4``, ``top_ctl_credit4`` and
       ``top_ctl_credit32``. This is a state rather than two requests.
   * - Completion written and completion popped
     - ``top_ctl_races``: a pop of the empty queue in the cycle of the record
       of burst 1, and a pop of the record of burst 2 in the cycle of the
       record of burst 3
   * - Read and write on AXI4-Lite
     - ``top_ctl_regs``, a read and a write of ``BACKOFF`` accepted in one
       cycle
   * - Abort and the completion of that burst
     - ``top_ctl_races``, an abort in the cycle of the record of burst 2
   * - Abort of a queued descriptor and the block taking it
     - ``top_ctl_races``. The abort of a descriptor in sync frees sync, and
       the next head is aborted in the cycle in which it is taken.
   * - Commit and a window opening
     - ``top_ctl_coef_timeout`` accepts the commit in the cycle of the bind
       request, ``top_ctl_races`` in the cycle after it (burst 2). In both
       the window binds the bank just committed.
   * - Window write and a window opening that binds that bank
     - ``top_ctl_races``, burst 1
   * - Window write or commit into a bank and the release of that bank's
       last binding
     - ``top_ctl_races``, a commit at the release by bursts 1, 3, 5 and 7
       and a window write at the release by bursts 2, 4 and 6. The release
       follows a sample set by a fixed number of cycles, counted from the
       last sample that sync schedules, which burst 0 gives.
   * - Timeout and the completion of that burst
     - ``top_ctl_races``, burst 7, with ``TIMEOUT`` written so that it would
       fire in the cycle of the record
   * - Abort and timeout of one burst
     - ``top_ctl_races``. Burst 8 is held past the end of burst 9, then
       ``TIMEOUT`` times out burst 8, and burst 9 times out two cycles later,
       in the cycle of its abort.
   * - Start of a burst's ``t_done`` count and its completion
     - ``top_ctl_races``. Burst 13 is aborted in a data symbol, and its
       record waits behind the held packet of burst 12. The packet is
       released so that the record is written in the cycle in which
       ``t_done`` starts, which burst 0 and the pair of bursts 10 and 11
       locate from the last sample that sync schedules.
   * - Window opening and the release of the same bank
     - Not created at the top level
   * - Write of 1 to an ``IRQ_STATUS`` or ``ERROR`` bit and an event that
       sets it
     - ``top_ctl_races``: ``IRQ_STATUS.CPL`` with the record of burst 4,
       ``ERROR.SKEW`` and ``IRQ_STATUS.INPUT`` with skew events
   * - Counter at 0xFFFFFFFF and its event
     - Not reachable at the top level. The control unit's ``ctl_saturate``
       preloads every counter by a force (below).

The counters and wrapping fields are covered as follows.

.. list-table::
   :header-rows: 1

   * - Counter or field
     - Width
     - Top-level test
   * - ``CNT_REFUSED`` to ``CNT_COMPLETED``
     - 32 bits, saturating
     - None reaches saturation. The fastest event, a refused post, takes at
       least 6 cycles, so 2^32 of them take about 2.6·10^10 cycles. The tests
       check the exact counts at small values, and ``ctl_saturate`` covers
       the top of the range (below).
   * - Sequence number (``QUEUE.LAST_SEQ``, ``CPL0.seq``)
     - 8 bits, wrapping
     - ``top_ctl_races``, 259 accepted posts. ``LAST_SEQ`` after every post
       and the ``seq`` of every record are checked through 255 and on to 2.
   * - Slot number (``TIME[31:16]``)
     - 16 bits, wrapping
     - ``top_ctl_races``: a mark with ``SLOT_NEXT`` 0xFFFE, the block's own
       slots 0xFFFF and 0 after it, then a mark with 0xFFFF and slot 0 after
       it
   * - ``SAMPLE_COUNT``
     - 32 bits, wrapping
     - Not reachable (2^32 sample sets take about 8·10^10 cycles)

Saturation is checked in the control unit's testbench instead, by
``ctl_saturate`` (``tb_ctl_default`` with ``+saturate``, in both simulators).
For each of the eleven counters it resets the unit, forces the counters'
storage in the register block (``counter_q`` in ``ssn_ctl_regs``) for one
cycle with that counter at 0xFFFFFFFD and the others at their values, and
releases it, so the counter's own logic goes on from there. It then raises the
counter's event four times through the unit's ports and after each one reads
all eleven counters over AXI4-Lite. The counter must read 0xFFFFFFFE and then
0xFFFFFFFF three times, so the last two events meet it at 0xFFFFFFFF. The other
counters must keep their values, except that ``CNT_COMPLETED`` counts each
completion. The whole array is forced because a part of a variable cannot be
forced.

.. list-table::
   :header-rows: 1

   * - Counter
     - Event raised by the testbench
   * - ``CNT_REFUSED``
     - Post of a descriptor with ``nsym`` 3
   * - ``CNT_MISSED``, ``CNT_LATE``, ``CNT_COEF_MISSING``, ``CNT_DROP``
     - Completion whose trailer carries that flag alone
   * - ``CNT_ABORTED``
     - Completion of a burst aborted in the chain
   * - ``CNT_TIMEOUT``
     - Completion of a burst timed out with ``TIMEOUT`` at 20
   * - ``CNT_COMPLETED``
     - Completion with no flag (status ``OK``)
   * - ``CNT_OVERRUN``, ``CNT_SKEW``, ``CNT_SLOT``
     - One-cycle pulse on the overrun, skew or slot-fault input

Top-level tests
---------------

``python3 dv/run.py`` runs every test of tier ``ci`` (the default) in the
simulators that its ``sims`` field names, the simulator, Verilator or both.
``python3 dv/run.py --tier long`` runs the long tier alone, where the
``_verilator`` lines run in Verilator only, and ``make regress`` runs its
``rand_long_`` lines.
``--tier all`` runs both tiers. A test passes when every check and assertion
holds and every expected packet and record has arrived.

The top-level and decoder testbenches print ``FIRST RESET RELEASED`` when
their first reset ends. A run of theirs fails when either simulator reports a
unique or priority violation after that line, and such a failure is never
taken for a known one. Violations at time zero, before any flop has seen its
reset, are let through. A run of these testbenches without the line is
checked over its whole log and fails.

End to end, default build unless stated (``dv/top/tests.txt``,
``dv/top/front/tests.txt``):

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the common ones
   * - ``top_qpsk``
     - ``qpsk``, seeds 1 and 2
     - Payload, completion, both latency figures
   * - ``top_back_to_back``
     - ``b2b``
     - No sample lost, both bursts exact
   * - ``top_b2b_max``
     - ``b2b_max``
     - Both bursts exact, completion bound 12,000
   * - ``top_qam64``
     - ``qam64``
     - Payload and completion
   * - ``top_rayleigh``, ``top_rayleigh_weak_first``,
       ``top_rayleigh_weak_second``
     - ``qpsk_rayleigh``, ``rayleigh_weak_first``, ``rayleigh_weak_second``
     - Payload exact, SNR and CFO within tolerance
   * - ``top_evm``
     - ``evm``
     - EVM within 0.5 dB of the floating-point receiver
   * - ``top_qam256_rayleigh``
     - ``qam256_rayleigh``
     - Every codeword exact, EVM within 0.5 dB
   * - ``top_corners``
     - ``corners``
     - All five bursts found and exact, CFO within tolerance
   * - ``top_corners_nant4``
     - ``corners`` on build ``NANT`` = 4, antenna 1 faded
     - As ``top_corners``
   * - ``top_window_end_nant1``, ``top_cfo_pos_nant1``,
       ``top_cfo_neg_nant1``
     - ``window_end``, ``cfo_pos`` and ``cfo_neg`` on build ``NANT`` = 1,
       because the faded burst of ``corners`` needs a second antenna
     - The burst found and exact, CFO within tolerance
   * - ``top_formats``
     - ``formats``
     - Both bursts exact with a coefficient set each
   * - ``top_snr``
     - ``snr``
     - Every ``snr_db`` within 1 dB of the true SNR at 0 to 30 dB on three
       channels
   * - ``top_snr_spread``, ``top_snr_spread_nant1`` (long)
     - ``snr_spread`` with 100 bursts, and ``snr_spread_512`` with 100 bursts
       on build ``NANT`` = 1
     - Every ``snr_db`` within 1 dB of the floating-point receiver, and the
       standard deviation against the true SNR within the range for the
       table's figure (see `Spread of the SNR report`_)
   * - ``top_nant1``, ``top_nant4``
     - ``qpsk`` with ``--nant 1`` and ``--nant 4``, builds ``NANT`` = 1 and 4
     - Payload and completion on every antenna count
   * - ``top_nant4_ant3``
     - ``list`` on build ``NANT`` = 4: a 512-point QPSK burst on antennas 0, 1
       and 3, then a 16-QAM burst on antennas 1 to 3
     - Payload and completion with three antennas of four
   * - ``top_missed``
     - ``missed``, ``+random_missed=3 +random_refused=4 +slot_len=2000``
     - ``MISSED`` or ``COEF_MISSING`` with flag and no packet, refused posts
   * - ``top_reset``
     - ``b2b``, ``+reset_burst=0``
     - No record for the dropped burst, queues empty, the next burst exact
   * - ``top_late``
     - ``late``
     - ``LATE`` record, no packet of the late burst although its preamble
       lies ahead in its window, the bursts around it exact, ``CNT_LATE``
   * - ``top_drop``
     - ``drop``
     - ``DROP`` record with every packet of the held burst, ``CNT_OVERRUN``
       at least 1, ``CNT_DROP`` and ``IRQ_STATUS.DROP``, the bursts around it
       exact
   * - ``top_dc_offset``
     - ``qpsk`` with ``--dc 1280 --cfo 0.3``
     - Payload, SNR and CFO. On the same waveform with the offset left in,
       the model's CFO estimate is about 0.08 subcarrier off, 16 times the
       tolerance.
   * - ``top_dc_offset_nant1``, ``top_dc_offset_nant4``
     - The same on builds ``NANT`` = 1 and 4, another phase of the offset
       on every port
     - Payload, SNR and CFO
   * - ``top_dc_residual_cfo``, ``top_dc_residual_cfo_neg``
     - ``qpsk`` at 30 dB with ``--dc-residual 31``, at a CFO of +0.45
       subcarrier (seed 1) and -0.45 subcarrier (seed 2). The offset starts
       31 dB below the signal RMS and rises by 1/4096 of that every sample,
       so the DC average, which starts from zero at reset, trails it by a
       constant residual through the whole burst.
     - Payload, CFO and ``snr_db`` within 1 dB of the true SNR. The generator
       computes the residual with the specification's average and stops
       unless it lies within 1 dB of 31 dB below the signal at the preamble
       and at every data symbol. The derotator turns the residual into a tone
       at ``-cfo``, which reads the SNR 0.17 dB low through the noise bins
       and would read it 2.2 dB low with bins -3, -1, 1 and 3 kept in the
       sum. Both run in the simulator in CI and in Verilator in the long tier
       (``_verilator`` lines).
   * - ``top_level_low``, ``top_level_high``
     - ``qpsk`` at RMS 100 and 8000, where the FFT scales no stage and six
       stages
     - Payload, SNR and CFO
   * - ``top_sat_step``
     - ``list`` at RMS 500: a 512-point burst of random bits (``--corrupt``)
       with a 20 dB step from data symbol 2 (``--step``), then an ordinary
       burst
     - ``sat_count`` of the first burst equal to the 1,680 used bins of its
       last two symbols on both antennas, the second burst exact
   * - ``top_level_low_nant1``, ``top_level_high_nant1``,
       ``top_level_low_nant4``, ``top_level_high_nant4``
     - The same on builds ``NANT`` = 1 and 4
     - Payload, SNR and CFO
   * - ``top_lookahead3``
     - ``evm`` with a set of lookahead 3 at 300 Hz Doppler
     - EVM within 0.5 dB. Reading the same set causally costs about 1.4 dB
       in the model, so the check tells the two apart. The last three symbols
       take the extrapolation vectors.
   * - ``top_lookahead3_nant1``, ``top_lookahead3_nant4``
     - The same on builds ``NANT`` = 1 and 4
     - EVM within 0.5 dB of the model's on the same antennas
   * - ``top_b2b_max_lookahead3``
     - ``b2b_max`` with a set of lookahead 3
     - Both bursts exact, both latency figures, no sample lost. Every LLR
       latency runs from the last sample of the symbol whose pilots the
       estimate waits for.
   * - ``top_lookahead_banks``
     - ``formats`` with lookahead 2 in bank 0 and 1 in bank 1
     - Both bursts exact, ``COEF_STATUS`` with each lookahead
   * - ``top_detect``
     - ``list`` at RMS 1000 with ``DETECT`` at ``THRESHOLD`` 0xE000 and
       ``MIN_POWER`` 11,000: a 1024-point burst at 25 dB, one at 6 dB and a
       512-point burst at 25 dB
     - The first burst exact, the other two ``MISSED``. In the model the
       6 dB burst peaks at a metric of 0.60, below the threshold of 0.875 but
       above the reset value, and the 512-point burst at ``R/65536`` = 8,200,
       below the power limit.
   * - ``top_detect_nant1``, ``top_detect_nant4``
     - The same on builds ``NANT`` = 1 and 4 with ``MIN_POWER`` 5,500 and
       22,000, because the power sums over the antennas
     - As ``top_detect``. At 11,000 four antennas find the 512-point burst
       in the model.
   * - ``top_backoff``
     - ``formats`` with ``BACKOFF`` 100, inside the 128-sample prefix of the
       512-point burst and above the 64-sample prefix of the 1024-point one
     - Both bursts exact. In the model either burst fails to decode with the
       back-off 8 or, for the second, with 100 not limited to the prefix.

In ``top_missed`` the block's own slot timer starts slots every 2,000 samples
after the single mark, so the random windows lie in noise at 2,200, 6,200
and 10,200 samples.

Decoder path (``dv/top/dec/tests.txt``), default build, every test with
``+bound_every_burst``. Bursts sent as random bits (``--corrupt``) never
converge: their packets are checked for framing and flags, not data, and their
``iters_max`` must equal the cap.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``dec_groups``
     - 19 codewords at Z=48 (``kb`` 6), 22 at Z=96 (``kb`` 8) and 5 at Z=192
       (``kb`` 9), each with a short first group and the smallest E, then a
       wrapped 18,432-bit stream at Z=96
   * - ``dec_worst_z384``
     - Four 18,432-bit codewords at Z=384, 256-QAM, cap 10, random bits
   * - ``dec_worst_z48``
     - 17 codewords at Z=48 (groups of 1, 8 and 8), then 96 of the smallest
       codewords (Z=48, ``kb`` 6, E=384), every symbol full, both as random
       bits at cap 10
   * - ``dec_worst_cpl_lookahead3``
     - ``worst_cpl_lookahead3``: 16 codewords at Z=384 (``kb`` 6, E=8,080,
       18 layers) in 21 symbols as random bits with a lookahead 3 set, so
       the four that end in the last four symbols decode after the last
       sample, the most decode work there of any 256-QAM burst
   * - ``dec_three_groups``
     - ``three_groups``: the burst of ``nine_groups`` with ``+pace`` and
       ``+llr_trace``, whose data symbol 23 ends three groups of eight
       codewords, the most at 384 lanes. A burst at Z=384 (``kb`` 6,
       E=3,072) has no short group to shift its group ends and first ends
       three groups in data symbol 191.
   * - ``dec_nonconv_switch``
     - A Z=384 codeword as random bits at cap 16, at once 11 codewords at
       Z=48, then a Z=96 burst as random bits at cap 16, at once Z=192, no
       guard symbols
   * - ``dec_lift_cross``
     - 3 codewords at Z=192 (``kb`` 6, 256-QAM, E=1,536), then 9 at Z=48
       (``kb`` 9, 64-QAM, E=528), the two pairs no other decoder stimulus
       sends

Soft combining (``dv/top/soft/tests.txt``), in the simulator.
``soft_one_combine``, ``soft_killed_store``, ``soft_kill_in_load``,
``soft_reset_refused``, ``soft_late_store``, ``soft_timeout_store``,
``soft_saturation`` and ``soft_off_kill_in_load`` run in Verilator in CI too, the other default-build lines in the long tier (with
``_verilator`` added to their names). A test
names the first transmission of a block ``soft=store`` and each retransmission
``soft=combine`` on the same ``sbuf``, and ``gen_burst.py`` sends the
retransmission with the same information bits. The generator keeps the
build's entries in sequence order with the soft-buffer model of
``ssn_model/soft.py`` (store headers clear their range, missed and late
stores included, a record matches on valid, ``z``, ``kb`` and count,
a kill keeps the groups loaded before it and leaves the entry of a load it
cuts not valid, a drop bit keeps a group from writing back, reset clears
every valid bit). From the entries it predicts the
``combined`` and ``soft_mismatch`` flags and decodes each codeword from the
combined LLRs of the model's receiver. The block's LLRs are not bit-exact with
the model's, so every transmission is combined again with its LLRs 1.5 dB
smaller and larger, and after an overrun with and without the write-back of
the held burst's groups that may have loaded before its drop bit. A
codeword's data is checked where every one of these decodes converges on the
sent bits (check code 1), and its ``crc_ok`` and
``converged`` are checked low where none converges and none has the right
information bits (code 3). The flags must come out the same in every run, or
the generator stops. A combine marked ``--alone-fails`` must also fail on
every codeword from its own LLRs, so its payload is right only when the
entries hold the stored LLRs in the right slices.

After a history overrun, the groups of the held burst that loaded before it
write back, and those whose loads start under the burst's drop bit must not.
With ``--drop-from SEQ:GROUP`` the held burst sends random bits from that
group on, in place of the LLRs that lost samples would give, so the model
knows what a wrong write-back would leave in the entries. The generator keeps
a further copy of the entries per LLR scale in which those groups are written
back, and it stops unless every codeword of a later combine that reads those
entries decodes from the right entries and fails from the spoiled ones. The
testbench checks that each of those groups starts its load (``start_i`` of the
soft buffer) at least three cycles after its burst's ``ctl_drop_i`` bit rose
at the decoder's port, and prints the take, load start and drop bit of every
group of the held burst. In ``soft_overrun`` the drop bit rises between the
loads of groups 4 and 5, about 300 cycles after the one and 500 before the
other, so the test names group 5.

A kill inside a load is asked for with ``--abort-load SEQ:GROUP``. The model
loads the groups before it in full, leaves the cut group's entry not valid,
and takes the flags both with and without the cut group's record compare,
which must agree. A burst with soft off runs the same loads, which
pass its LLRs through, and the generator stops unless every entry and record
is unchanged and neither soft flag is set. The testbench times the abort from the group's load. It
holds the AXI4-Lite port from the take of the group before and offers the
write of ``ABORT`` with no valid delay at the edge after the soft buffer's
``start_i`` of the group, so the kill reaches ``kill_i`` of the soft buffer a
fixed five cycles into a load of 45 cycles in both simulators. It prints the
cycles of the take, the write, the kill bit at the decoder's port, the load
and the kill seen in it, and fails unless ``kill_i`` first rises after
``start_i`` and no later than ``done_i`` of that group. The load monitors are
described in `Top-level testbench`_.

Bursts without data and bursts ended by ``TIMEOUT`` are asked for with further
generator options. ``--late SEQ`` posts the burst once its window has opened,
``--coef-missing SEQ`` gives it a coefficient set number that is never loaded,
and ``--abort-queue SEQ`` has the testbench abort it right after its post. Each
of these bursts is on the air, and the block must complete it ``LATE``,
``COEF_MISSING`` or ``ABORTED`` without reading its samples. The model clears
the range of such a store at its header and leaves the entries alone for such a
combine. ``--timeout SEQ:CYCLES[:GROUPS]`` ends a burst by ``TIMEOUT`` with its
payload held, as the random bursts are (see `Top-level testbench`_). The model
loads the first ``GROUPS`` groups of a soft burst, all by default, and the
testbench checks that each of them finishes its load before the burst's kill
bit rises at the decoder's port and that no other group starts one before it.
The generator records the queue aborts and timeouts in ``summary.json``, and
``gen_plan.py`` writes their plan lines.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``soft_one_combine``
     - A 16-QAM codeword at Z=96 and rate 5/6 at 9 dB: the store fails its
       CRC (code 3), the combine alone would fail and decodes combined
   * - ``soft_groups``, ``soft_groups_lanes96``
     - Codewords at Z=48 and Z=96 with a partial first group, stored at 25 dB
       and combined at 15 dB at 256-QAM and a shorter E, on the default and
       the 96-lane build
   * - ``soft_same_entries``
     - Four bursts back to back on entries 0 and 1: store and combine of
       twelve of the shortest groups' codewords (Z=48, ``kb`` 6, E=8·Z),
       then of another block with nine stored columns (E=392 and 390)
   * - ``soft_kb9``
     - ``kb`` 9 at Z=48 (combine shorter than the store) and Z=192 (combine
       longer, entry columns beyond ``H`` read as 0)
   * - ``soft_missed_store``, ``soft_killed_store``
     - Block W stored on entries 0 and 1, a store of block X on the same
       entries that is missed, or aborted in its last data symbol after its
       first group was loaded, then the combine of X: ``soft_mismatch``
       alone, or with ``combined`` from the first group
   * - ``soft_kill_in_load``
     - Blocks A and B of 12 codewords at Z=96 in three groups, stored and
       combined at 64-QAM, E=3,840 (40 stored columns) and 22 dB. The store
       of A and a combine of B are aborted while group 1 loads, and each is
       followed by a combine of its block at 16-QAM, E=1,152 and 9 dB that
       fails alone. Both combines report ``combined`` and ``soft_mismatch``,
       group 0 decodes, group 1 fails its CRC (code 3), and group 2 fails
       after the killed store and decodes after the killed combine.
   * - ``soft_off_kill_in_load``
     - Block A of ``soft_kill_in_load`` stored in entries 0 to 2, a burst
       with soft off in A's format naming ``sbuf`` 0 that is aborted while
       group 1 loads (``ABORTED``, flags 0x08), then the combine of A at
       16-QAM, E=1,152 and 9 dB that fails alone: ``combined`` without
       ``soft_mismatch``, and all twelve codewords decode
   * - ``soft_overrun``
     - 32 codewords in 16 groups on a build with 96 lanes and 16 entries,
       stored at 30 dB, a combine whose payload is held until its last
       sample (``DROP``) and that sends random bits from group 5 on, then a
       combine at 12 dB that decodes only from the stored entries and that
       would fail on every codeword of groups 5 to 15 had the held burst
       written them back
   * - ``soft_reset_refused``
     - Six posts refused for their soft fields (``+refused_soft``), a reset
       inside a combine with the AXI4-Lite access in the first cycle after
       it, a combine after the reset and a combine with another ``kb``, both
       ``soft_mismatch``
   * - ``soft_late_store``
     - Block W stored on entries 0 and 1, a store of block X on the same
       entries posted after its window opened (``LATE``), then the combine of
       X at 20 dB: ``soft_mismatch``, decoded as a store
   * - ``soft_coef_missing_store``
     - As ``soft_late_store``, with the store of X naming a coefficient set
       that was never loaded (``COEF_MISSING``)
   * - ``soft_queue_aborted_store``
     - As ``soft_late_store``, with the store of X aborted in the queue
       behind W (``ABORT_RESULT`` 1)
   * - ``soft_nodata_combine``
     - The burst of ``soft_one_combine`` stored, a combine of it aborted in
       the queue and one posted late, then a combine that fails alone and
       must report ``combined`` and decode from the untouched entry
   * - ``soft_timeout_store``
     - Block W stored in entry 0 (four codewords at Z=96, 16-QAM, E=2,400,
       20 dB), a store of block X ended by ``TIMEOUT`` 6000 after its group
       has loaded, then a combine of X at E=1,152 and 9 dB that fails alone:
       ``combined``, decoded from the stored X
   * - ``soft_timeout_store_early``
     - As ``soft_timeout_store`` with ``TIMEOUT`` 2, whose kill comes before
       the store of X is taken for its load, and the combine at 20 dB:
       ``soft_mismatch``, decoded as a store
   * - ``soft_one_combine_llr7``, ``soft_one_combine_llr5``
     - ``soft_one_combine`` on the 7-bit and the 5-bit LLR build. In the
       model 259 and 930 of the combine's 1,152 sums saturate.
   * - ``soft_saturation``, ``soft_saturation_lanes96``,
       ``soft_saturation_llr5``
     - QPSK at 30 dB stored, combined with the same bits so that every sum
       saturates (2,400 per codeword), then combined with every fourth QAM
       symbol's bits complemented (``--invert``), where the sums cancel to
       about 0. The last combine fails alone. Payload, flags and ``iters_max``
       (``--exact-iters``) are checked, and the generator stops unless a
       wrapping add would change a checked payload, converged bit or
       ``iters_max`` of both combines at every LLR scale (``--wrap-differs``)
   * - ``soft_overlap``
     - Block A stored in entries 0 and 1 (four codewords each), block B stored
       in entries 1 and 2 (two, then four), then the combines of A and B,
       which fail alone. A finds two codewords in entry 1 (``soft_mismatch``)
       and holds four there as a store, so B combines in entry 2 only
   * - ``soft_group_fields``
     - Groups of one combine matched and mismatched by codeword count (11
       codewords at Z=48 stored, a combine of the last ten of them,
       ``--carry``) and by Z (two codewords at Z=96 combined at Z=192), then
       a combine that reads what the mismatched group stored
   * - ``soft_plain_between``
     - A store in entries 6 and 7 (``sbuf`` + groups = ``SOFT_ENTRIES``), then
       bursts with soft off naming the same entries, naming ``sbuf`` 15 with
       two groups, and one aborted after its loads, then a combine that fails
       alone and must find both entries as the store left them
   * - ``soft_nodata_combine_missed``
     - The burst of ``soft_one_combine`` stored, a combine of it that is
       ``MISSED`` and one that is ``COEF_MISSING``, then a combine that fails
       alone and must report ``combined``
   * - ``soft_limits`` (default, ``_soft16``, ``_soft0``, ``_lanes96``,
       ``_lanes192``)
     - Its own testbench (``tb_soft_limits``): posts whose soft fields reach
       exactly the last entry and one past it at every lifting size, from
       ``sbuf`` 0, the middle entry and the last, with the reserved mode and
       with soft off and ``sbuf`` 15. Each must be accepted or refused as
       ``regs.py`` predicts, and ``BUILD`` is read after every reset
   * - ``rand_soft_timeout``
     - ``rand_soft`` with ``--timeouts 0.5 --soft-timeouts``, which lets
       ``TIMEOUT`` end soft bursts too, drawn from 5,000 to 8,000 cycles so
       that every group has loaded. On seed 35 three combines of a block in
       two groups, on seed 40 the store of a block whose combines complete.

The latency worst cases run combined as well: ``dec_worst_z384_soft`` and
``dec_worst_cpl_lookahead3_soft`` store the burst of ``dec_worst_z384`` or
``dec_worst_cpl_lookahead3`` and then combine it on every group, both as
random bits and held to both bounds (the second on the 16-entry build,
because it has sixteen groups). ``build_lanes96_soft``,
``build_lanes192_soft`` and ``build_lanes384_soft`` hold combined bursts of up
to eight groups over six to eight symbols to the LLR bound on each lane
count, ``build_soft0`` posts soft bursts that must be refused on a build
without entries, and ``build_soft16`` uses entries 12 to 15. ``rand_soft``
and, in the long tier, ``rand_long_soft`` and ``rand_long_soft_lanes96``
draw retransmission sequences among the random bursts (``--retx``): a store
and one to three combines of one block at new QAM orders, E, symbol counts,
formats and channels, whose payloads, flags and iteration counts come from
the same entries. ``dec_worst_z384_soft``, ``build_lanes384_soft`` and
``rand_soft`` run on the default build in the simulator alone and have no
Verilator line in either tier, and the lines of the other builds run in the
simulator alone too. Every line but the long ones runs in CI. Before
``soft_kill_in_load`` was added they took about 15 CPU minutes in all (10.8
in the simulator, 3.1 in Verilator and 1.0 in the generators, the Verilator
build shared with the other default-build tests), and every CI line passed
in both of its simulators on the RTL of commit ``de2f088``, and so did
``rand_long_soft`` on its four seeds and
``rand_long_soft_lanes96`` on seed 1201. Seed 1202 of that line is a known
issue (an iteration count one above the model's on a store, which the block
gives with soft off as well). On commit ``73e5463`` ``soft_kill_in_load``
passed in both simulators (63 CPU seconds in the simulator, 140 in Verilator
and 4 in its generator) and ``soft_overrun`` as it stands now passed in the
simulator (30 seconds, 13 in its generator). On commit ``b8efcb5`` the
lines from ``soft_late_store`` to ``rand_soft_timeout`` in the table above
passed in each of their simulators. The ten runs in the simulator took 4.4 CPU
minutes (22 to 37 seconds each), the two in Verilator 122 seconds without the
build that they share with the other default-build lines, and the generators
0.4 minutes.

Both tests were also run on copies of the tree with a deliberate test bug,
a bound testbench module that forces one input of the soft buffer low, and
neither copy was committed. With ``drop_i`` forced low, so that the held
burst's groups write back, ``soft_overrun`` failed with 67 errors: 20 of the
22 codewords of groups 5 to 15 in the last combine came out with ``crc_ok``
and ``converged`` low and wrong data (codewords 28 and 29 still decoded,
because the block's LLRs for lost samples are not the model's random bits),
and ``crc_pass`` read 12 against 32. With ``kill_i`` forced low
``soft_kill_in_load`` failed on its landing check, which reads the same
input, and on codewords 4 to 7 of both retransmissions, and the second retransmission reported flags 0x40
against 0xc0.
``soft_late_store``, ``soft_coef_missing_store`` and
``soft_queue_aborted_store`` were run in the simulator on a further copy, whose
bound module forces ``hdr_valid_i`` of the soft buffer low, so that no header
clears its range. Each failed with 47 errors: the combine of X found the
entries of W, reported ``combined`` (flags 0x40 against 0x80) and decoded none
of its five codewords (``crc_pass`` 0 against 5).

The saturation tests were run on a copy of the RTL whose combine wraps its
sums instead of saturating them (a deliberate test bug, not committed).
``soft_saturation`` failed in both simulators and ``soft_saturation_lanes96``
and ``soft_saturation_llr5`` in the simulator, each first on the payload of
the first combine's codeword 0. A negative limit of -2^(``LLR_W``-1) in place
of -(2^(``LLR_W``-1)-1) would not fail them, because the model decodes both
combines the same way with it. The decoder's own soft tests catch that fault
value by value (Decoder, section Verification).
``soft_off_kill_in_load`` was run in the simulator on a copy of the RTL whose
soft buffer takes the loads of a burst with soft off as those of a store (a
deliberate test bug, not committed), and failed on the payload of the last
combine's first codeword.

Decoder builds (``dv/top/builds/tests.txt``), with bursts at formats each
build accepts and, for the lane builds, three posts with Z above ``LANES``
(``+refused_z=3``) that must be refused:

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Stimulus
   * - ``build_lanes96_llr5``
     - ``LANES`` = 96, ``LLR_W`` = 5
     - ``lanes96``: 64-QAM at Z=96 over two codewords, 5 codewords at Z=48,
       5 at Z=96 as random bits
   * - ``build_lanes96``, ``build_lanes192``, ``build_lanes192_llr7``
     - 96 or 192 lanes, ``LLR_W`` 6 or 7
     - ``lanes96`` or ``lanes192`` (Z=192 wrapped, Z=96, Z=48, Z=192 as random
       bits)
   * - ``build_lanes96_small``, ``build_lanes192_small``
     - ``LANES`` = 96 or 192
     - ``small_full``: the smallest 256-QAM codewords in all six symbols
       as random bits, 96 at Z=48 (E=384), 48 at Z=96 (E=768) and 95 at
       Z=48, whose odd count puts a one-codeword group first (symbol 0
       still ends eight groups at 96 lanes)
   * - ``build_lanes96_nine_groups``
     - ``LANES`` = 96
     - ``nine_groups``: 385 of the smallest codewords at Z=48 in 27 symbols
       as random bits with a lookahead 3 set and ``+pace``, so that data
       symbol 23 ends nine groups, the most at 96 lanes, and leaves the
       estimator after the last sample
   * - ``build_lanes96_tail``, ``build_lanes96_head``
     - ``LANES`` = 96
     - ``tail_release``: 385 of the smallest codewords (Z=48, ``kb`` 6,
       E=384, 256-QAM) fill 24 symbols as random bits with a lookahead 3 set,
       so that 33 groups end in the last four symbols and are decoded after
       the last sample. ``head_release``: 128 of them fill 8 symbols with a
       lookahead 0 set, so that 32 groups leave the estimator with symbol 3,
       more than the decoder finishes in a symbol time. Both run with
       ``+pace`` and ``+llr_trace``. The completion time is printed but not
       bounded, because the specification gives its bound at Z=384 only.
   * - ``build_lanes192_five_groups``
     - ``LANES`` = 192
     - ``five_groups``: the burst of ``nine_groups``, whose data symbol 23
       ends five groups of four codewords, the most at 192 lanes. At Z=192
       (E=1,536) the first symbol with five ends would be data symbol 95.
   * - ``build_llr5``, ``build_llr7``
     - ``LLR_W`` = 5 or 7
     - ``llr5`` or ``llr7``, each with an 18,432-bit codeword at Z=384 and
       one burst as random bits (in ``llr7`` that same codeword)
   * - ``build_llr5_orders``, ``build_llr7_orders``
     - ``LLR_W`` = 5 or 7
     - ``list`` at 30 dB: one 512-point burst at Z=96 of each QAM order,
       data checked
   * - ``build_lanes192_refused``
     - ``LANES`` = 192
     - ``qpsk`` and three posts at Z=384 (``+refused_z=3``)

Both four-symbol release tests pass in both simulators at commit
``b87eebc`` (seed 1). In ``build_lanes96_tail`` the trailer reaches the
controller 26,061 cycles after the last sample (``t_done`` 26,076), 2.2 times
the 12,000 cycles the specification gives at Z=384 and close to the 25,000
we estimated from the scheduling table. The decoder finishes a group in about
718 cycles there (30.0 groups per symbol time over 32 groups). Every one of
the 21 bounded symbols has an LLR latency of 2,736 or 2,737 cycles, symbol 20
included, so the release holds back no symbol that the bound covers. In
``build_lanes96_head`` the trailer follows the last sample by 8,150 cycles in
the simulator and 8,156 in Verilator, whose ``m_axis_tready`` pattern
differs, and symbol 0 has the worst LLR latency (2,737 cycles). The LLRs of
symbols 1 to 4 leave before the last sample of symbol ``n + 3``, which the
monitor prints as -1, so their margin beyond that is not measured.

Control cases (``dv/top/ctl/tests.txt``) run ``tb_top`` with ``+case=`` on
512-point QPSK bursts at Z=96, prefix 1/16.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``top_ctl_abort``
     - Aborts of a queued copy, of burst 0 in its preamble search, of burst 1
       in data symbol 1, of burst 2 after its last LLRs, of burst 3 inside its
       first packet, of burst 4 after its record is written, and of an unknown
       number. A late descriptor and one with a set never loaded.
     - ``ABORT_RESULT`` 1, 2, 3 and 0, ``ABORTED`` records and cut packets,
       ``LATE``, ``COEF_MISSING``, counters, no ``DROP``, ``TIMEOUT`` or
       ``MISSED`` interrupt. The queued copy and burst 0 have no pilot terms
       and must report ``noise``, ``snr_db`` and ``sat_count`` 0. The case
       fails if the abort of burst 0 is answered after its preamble's last
       sample has reached the ports.
   * - ``top_ctl_abort_head``
     - Abort of the next descriptor while it is offered to sync
     - Result 1, ``ABORTED`` record with ``noise``, ``snr_db`` and
       ``sat_count`` 0, the later burst intact
   * - ``top_ctl_coef_timeout``
     - While burst 0 holds bank 0: a window write and a commit into that
       bank, then a negated copy of its set committed into bank 1. The set
       reloaded into bank 0 once it is free. Another set loaded into bank 1
       while burst 1 is in flight and committed in the cycle the window of
       burst 2 opens. A timeout under a held payload, and a timeout followed
       by an abort.
     - Bursts 0 and 1 exact on the banks they hold, ``SLVERR`` with
       ``ERROR.COEF_BOUND`` and ``ERROR.COEF_COMMIT``, ``COEF_STATUS`` after
       each step, burst 2 binds bank 1, ``TIMEOUT`` and ``ABORTED`` with the
       timeout flag, interrupt, counters
   * - ``top_ctl_timeout_decode``
     - Three timeouts (1,500, 2,000 and 2,500 cycles) that land in
       deinterleaving and decoding, with the payload held until each kill
     - ``TIMEOUT`` records as predicted from the register value,
       ``t_done`` above it, ``CNT_TIMEOUT``
   * - ``top_ctl_credit4``, ``top_ctl_credit32``
     - Builds with ``DESC_DEPTH`` 4 and 32. Queue filled with late fillers
       to the depth, posts past it, records left unpopped, pops between posts
     - Refusals with ``ERROR.CREDIT`` alone, outstanding count, ``irq_o``
       under every mask, ``CNT_LATE`` and ``CNT_REFUSED``
   * - ``top_ctl_full``, ``top_ctl_full4``
     - ``DESC_DEPTH`` 16 and 4. Burst 0 is taken and waits for its window
       while late fillers queue behind it up to ``DESC_DEPTH`` outstanding.
       Burst 0 is aborted and its record popped, one more filler is posted,
       and the next post is refused.
     - ``DESC_DEPTH`` - 1 queued whenever ``DESC_DEPTH`` are outstanding,
       refusals with ``ERROR.CREDIT`` alone (the Interface specification,
       section Descriptors), the abort result, every record once and in
       order, ``irq_o`` under the ``ERROR`` mask, ``CNT_LATE``,
       ``CNT_ABORTED`` and ``CNT_REFUSED``.
   * - ``top_ctl_drop``
     - Long random stalls of ``m_axis_tready`` (10 % high) over a 4-codeword
       burst, then ready held low over a 192-codeword burst until it ends
     - The first burst exact, ``DROP`` for the second, its counts against the
       packets seen, ``CNT_OVERRUN`` against the overrun pulses, the third
       burst exact
   * - ``top_ctl_reset``
     - Resets in a preamble search, in a data symbol, in decoding and inside
       a packet, each with a different AXI4-Lite transfer open, released in a
       cycle that carries a sample
     - Register reset values, ``SAMPLE_COUNT`` against the samples seen since
       release, the burst after each reset exact
   * - ``top_ctl_regs``
     - Writes with partial strobes, to read-only registers and outside the
       map, reads outside the map and of write-only registers, all ones into
       registers with fields, and a read and a write of ``BACKOFF`` in one
       cycle. Two bursts 12 symbols apart, and in the gap a missing mark
       with ``SLOT_NEXT`` written before it, an extra mark 50 samples into a
       slot, a sample set without a beat on the last port, and a window
       without a preamble. Seeds 1 and 2.
     - ``SLVERR``, ``ERROR.ACCESS`` and ``IRQ_STATUS.ERROR``, which a write
       of 0 leaves and a write of 1 clears, the register unchanged, field
       masks, the read before the write. ``CNT_SLOT``, ``ERROR.SLOT``,
       ``IRQ_STATUS.INPUT`` and ``TIME`` after each mark, the slot of the
       missing mark with the previous number plus one and ``SLOT_NEXT`` on
       the mark after it. ``CNT_SKEW``, ``ERROR.SKEW``, ``SAMPLE_COUNT``
       counting the set once, ``irq_o`` under the ``INPUT`` mask,
       ``CNT_MISSED`` and ``IRQ_STATUS.MISSED``. Both bursts exact.
   * - ``top_ctl_races``
     - 14 bursts three symbols apart, each payload held until it is released
       for a chosen cycle. Writes in the cycle of a record, window and commit
       writes against bind requests and bank releases, clears against skew
       events, a timeout and an abort of one burst in one cycle, a record in
       the cycle in which its ``t_done`` starts, aborts and a post against
       takes, then late descriptors up to sequence number 2 after 255 and
       marks with ``SLOT_NEXT`` 0xFFFE and 0xFFFF (see `Requests that
       meet`_).
     - The outcome of every meeting as the specification gives it, each
       meeting confirmed by the probes, every record and packet in order,
       ``CNT_LATE``, ``CNT_TIMEOUT``, ``CNT_ABORTED`` and ``CNT_SKEW``,
       ``LAST_SEQ`` and the record's ``seq`` across the wrap, ``TIME`` across
       slot 0xFFFF
   * - ``top_ctl_regs_nant1``, ``top_ctl_regs_nant4``
     - The same case on builds ``NANT`` = 1 and 4, seed 1. On four antennas
       port 3 misses the beat. One port has no skew to show, so that part
       and the ``INPUT`` interrupt pin are left out.
     - As ``top_ctl_regs``

Random (``dv/top/rand/tests.txt``): one line per shipped build (default,
``LANES`` 96 and 192, ``NANT`` 1 and 4, ``LLR_W`` 5 and 7, ``DESC_DEPTH`` 4 and
32), but none for ``SOFT_ENTRIES`` 0 and 16. ``gen_rand.py`` draws two formats
of FFT size and prefix, and for each burst a legal descriptor (every QAM order,
Z up to ``LANES``, every ``kb``, E short of, equal to or wrapping the buffer,
cap 1 to 16, random antenna mask), a channel (AWGN, two-path Rayleigh with the
second path inside the prefix, CFO up to ±0.45 subcarrier, or a sampling offset
of at most one sample over the burst), an SNR from a floor per QAM order up to
30 dB, and aborts in the queue or in the chain. ``--caps`` narrows the range of
caps, and ``--timeouts`` picks a share of the bursts without an abort to be
ended by ``TIMEOUT`` (below).

The model's receiver must find every burst at its start. Under a cap of 4 or
more it must decode every codeword two iterations inside the cap. Under a cap
of 1 to 3 each codeword must either converge with the right data or run to the
cap, and do the same, in the same number of iterations, when its LLRs are
decoded 1.5 dB smaller and larger. The model needed two iterations on every
codeword we drew at a cap of 1, even at 40 dB, so those run to the cap. A codeword that runs to the cap is
checked for framing and ``converged`` (check code 4), and the record's
``crc_pass`` must equal the packets with ``crc_ok``. Wherever every codeword's
count is stable in this way, at any cap, ``iters.txt`` expects the largest
count exactly, and elsewhere the testbench checks 1 to the cap. A burst that
fails these rules is drawn again 4 dB higher, and the generator fails after
four tries.

A burst picked for ``TIMEOUT`` gets a register value of 2 to 3,000 cycles and
as many data symbols as its codewords need, so that its last codeword reaches
into its last symbol. A burst whose codewords fill less than three symbols
cannot meet that with the minimum of four, so it is left as it was. The testbench holds ``m_axis_tready`` low from that
burst's last sample, once every packet of the bursts before it has arrived.
The last codeword's packet cannot leave before the last sample, so the record
cannot be written while the hold lasts. The testbench then waits until
``CNT_COMPLETED`` shows every earlier burst complete, so that the held burst
is the oldest in the chain, writes ``TIMEOUT``, and keeps the hold until the
deadline has passed by the slack below. It then writes ``TIMEOUT`` back to 0,
long before the next burst's last sample, and releases the payload. The
specification makes the outcome exact: the record has status ``TIMEOUT``
and flags ``timeout`` alone, and ``t_done`` is above the register value.

.. list-table:: Slack of the timeout hold
   :header-rows: 1

   * - Term
     - Cycles
     - Reason
   * - Start of ``t_done``
     - 1,216 after the port cycle of the last sample
     - 64 samples, for fine timing on a later path of a Rayleigh channel
   * - Kill reaching the payload
     - 500
     - The packet under way is cut at its next beat after the release

Which packets of the held burst leave is not fixed, so ``cw_done`` and
``crc_pass`` are compared with the packets seen, as after an abort in the
chain. ``iters_max`` must not exceed
the cap, and ``snr_db`` and ``cfo`` are not checked. The LLR latency bound
still applies to that burst. At the end
``CNT_TIMEOUT`` must equal the bursts ended this way, and
``IRQ_STATUS.TIMEOUT`` must be set exactly when there was one.

The symbol limit of a line (``--max-sym``) bounds the symbols that a burst's
codewords fill. ``nsym`` is that count, or 4 if larger, plus 0 to 2 symbols
of random bits.

.. list-table::
   :header-rows: 1

   * - Lines
     - Bursts
     - Runs
   * - ``rand_<build>``
     - One seed each, 2 bursts, codewords in at most 6 symbols, a quarter
       aborted
     - CI in the simulator. ``rand_default`` runs in Verilator in the long
       tier (``rand_default_verilator``).
   * - ``rand_short_caps``
     - Seed 21, 3 bursts, codewords in at most 6 symbols, caps 1 to 3, a
       quarter aborted
     - CI, both simulators
   * - ``rand_timeout``
     - Seed 7, 3 bursts, codewords in at most 6 symbols, the second ended
       by ``TIMEOUT`` 1,465
     - CI in the simulator, and in Verilator in the long tier
       (``rand_timeout_verilator``)
   * - ``rand_late_window``
     - Seed 6, 2 bursts, codewords in at most 6 symbols, no aborts. The second
       preamble starts 104 samples before its window's end, and the first
       mark comes 200 samples in, after a slot started for a missing mark.
     - CI in the simulator, and in Verilator in the long tier
       (``rand_late_window_verilator``)
   * - ``rand_long_<build>``
     - Four seeds each, 8 bursts (7 at ``DESC_DEPTH`` 4), codewords in at
       most 16 symbols, 15 % aborted, and 15 % of the others picked for
       ``TIMEOUT``
     - Long tier in both simulators, ``make regress``
   * - ``rand_depth4_queue_abort``, ``rand_depth32_queue_abort``
     - Seed 12 on builds ``DESC_DEPTH`` 4 and 32, 2 bursts, codewords in at
       most 6 symbols. The second burst is aborted while it waits in the
       queue behind the first, which the chain has taken, so the result is 1.
       The other lines of these builds abort only first bursts in the queue,
       and the chain has taken those already (result 2).
     - Long tier in both simulators
   * - ``rand_kill_ant4``
     - The second of the 8 bursts that seed 501 draws on the four-antenna
       build, alone (``--keep 1``), 15 % aborted, no ``TIMEOUT``
     - Long tier in both simulators
   * - ``rand_soft``
     - Seed 35, 1 burst and one retransmission sequence (``--retx 1``),
       codewords in at most 6 symbols, a quarter of the other bursts aborted
     - CI in the simulator
   * - ``rand_long_soft``, ``rand_long_soft_lanes96``
     - Seeds 1101 to 1104 on the default build and 1201 and 1202 on 96
       lanes, 4 bursts and two retransmission sequences, codewords in at most
       16 symbols, 15 % of the other bursts aborted, and on the default build
       15 % of those left picked for ``TIMEOUT``
     - Long tier, ``make regress``, the default build in both simulators and
       96 lanes in the simulator

Tiers and simulators of the other tests:

.. list-table::
   :header-rows: 1

   * - Tier
     - Tests
   * - CI, as scripts
     - ``model_ldpc``, ``model_chain``, ``model_scenarios``,
       ``model_snr_accuracy``, ``model_snr_scenario``, ``model_snr_spread``,
       ``ldpc_table``, ``ldpc_soft_model``, ``deint_pool_budget``,
       ``eq_quotient`` and ``regs_header``
   * - CI, both simulators
     - ``top_drop``, ``rand_short_caps``, ``top_ctl_abort``,
       ``top_ctl_full``, and the soft-combining tests named above
   * - CI, simulator only
     - ``top_ctl_credit4``, ``top_ctl_credit32``, ``fer_smoke``,
       ``fer_soft_smoke`` and the non-default ``rand_`` lines, because each needs a Verilator build of
       its own. ``top_nant1``, ``top_nant4``, ``top_nant4_ant3``,
       ``build_lanes96_llr5``, ``top_corners``, ``top_ctl_coef_timeout``,
       ``top_ctl_timeout_decode``, ``top_ctl_drop``, ``top_ctl_full4``,
       ``rand_late_window``, ``top_dc_offset``, ``top_level_low``,
       ``top_level_high``, ``top_sat_step``, ``top_lookahead3``,
       ``top_lookahead_banks``, ``top_backoff``, ``top_detect``,
       ``top_ctl_regs``, ``top_ctl_races``, ``build_lanes192_refused``,
       ``build_llr5_orders``, ``build_llr7_orders``, ``top_dc_offset_nant1``,
       ``top_dc_offset_nant4``, ``top_ctl_regs_nant1``,
       ``top_ctl_regs_nant4``, ``dec_worst_cpl_lookahead3``,
       ``top_dc_residual_cfo`` and ``top_dc_residual_cfo_neg`` run in the
       simulator in CI and in Verilator in
       the long tier (the same lines with ``_verilator`` added to their
       names), to keep CI within half an hour. ``top_qpsk``,
       ``top_back_to_back``, ``top_b2b_max``, ``top_qam64``, the three
       ``top_rayleigh`` tests, ``top_evm``, ``top_qam256_rayleigh``,
       ``top_formats``, ``top_snr``, ``top_missed``, ``top_reset``,
       ``top_late``, ``dec_groups``, ``dec_lift_cross``, ``dec_worst_z384``,
       ``dec_worst_z48``, ``dec_nonconv_switch``, ``rand_default``,
       ``rand_timeout``, ``top_ctl_abort_head`` and ``top_ctl_reset`` go the
       same way, because their Verilator runs add no coverage (see
       `Verilator runs in CI`_). ``dec_three_groups`` runs in the simulator
       alone as well, to keep CI short (about 100 CPU seconds with its
       generator, 120 in Verilator). ``ldpc_soft_l384`` and
       ``ldpc_soft_llr5`` run in the simulator alone like ``ldpc_l384`` and
       ``ldpc_llr5``, and ``ldpc_soft0`` too, because its build without soft
       buffer would need a Verilator build of its own.
   * - Long, both simulators
     - Each corner case alone (``top_window_end``, ``top_cfo_pos``,
       ``top_cfo_neg``, ``top_fade``, ``top_doppler_sfo``), ``top_n512``,
       ``top_cp``, ``top_nant4_qam64``, ``top_b2b_max_lookahead3``, more
       seeds (``top_rayleigh_long``,
       ``top_evm_long``, ``top_qam256_rayleigh_long``, ``top_corners_long``,
       ``top_formats_long``, ``top_nant1_long``, ``top_late_long``,
       ``top_drop_long``), the decoder's
       ``dec_groups_long``, ``dec_group_z48``, ``dec_group_z96``,
       ``dec_group_z192``, ``dec_worst_z384_long``, ``dec_worst_z48_long``,
       ``dec_worst_small_cap16`` (the smallest codewords at cap 16),
       ``dec_nonconv_switch_long`` and ``dec_nonconv_lowsnr`` (a rate-5/6 Z=384
       burst in noise at 10 dB, framing only, then at once Z=96 at 30 dB), the
       builds ``build_lanes96``, ``build_lanes192``, ``build_lanes192_llr7``,
       ``build_lanes96_small``, ``build_lanes192_small`` (the smallest
       codewords in every symbol), ``build_lanes96_nine_groups``,
       ``build_lanes192_five_groups``, ``build_lanes96_tail``,
       ``build_lanes96_head``, ``build_llr5`` and ``build_llr7``, the
       ``top_ctl_*_long`` lines on
       seeds 2 to 5 (1 to 5 for credit), ``rand_long_*``,
       ``rand_kill_ant4``, ``rand_depth4_queue_abort``,
       ``rand_depth32_queue_abort``, and on builds
       ``NANT`` = 1 and 4 ``top_window_end_nant1``, ``top_cfo_pos_nant1``,
       ``top_cfo_neg_nant1``, ``top_corners_nant4``, ``top_lookahead3_nant*``,
       ``top_level_low_nant*``, ``top_level_high_nant*`` and
       ``top_detect_nant*``, the lines of the builds' own features
       (``build_*_nonconv_switch``, ``build_*_reset``,
       ``build_*_ctl_reset``, ``build_ant*_coef_in_flight``), and the SNR
       spread lines ``top_snr_spread`` and ``top_snr_spread_nant1``

Features by build
~~~~~~~~~~~~~~~~~

The tables below name, for every feature of the requirements, the top-level
tests that run it on each shipped build whose parameters change the hardware
behind it. ``NANT`` changes everything up to the equalizer and the antenna
control, ``LLR_W`` the demapper, deinterleaver and decoder, ``LANES`` the
deinterleaver buffers, the decoder and its codeword groups, and
``DESC_DEPTH`` the queues and credits. A feature that no parameter changes
runs on the default build only. Every test drives ``m_axis_tready`` with random
stalls and checks ``BUILD``, so payload backpressure and the build register run
on every build. Every test also starts with a reset and a read and a write in
the first cycle after it. The resets in mid-traffic (``top_reset``,
``top_ctl_reset``) run on every shipped build.

Tests of the long tier are marked (long). The Status page says which of them
have run on the release's RTL. ``build_lanes96_llr5`` runs on a build with 96
lanes and 5-bit LLRs together, which is not shipped, and is named in both
columns. A random line is named for what its seeds draw. ``gen_rand.py``
fixes each burst's format, order, Z, E, channel kind, abort and timeout from
the seed alone, and draws only the channel again, 4 dB higher, for a burst
that the model cannot decode. A burst aborted in the queue is not counted.

.. list-table:: Front end and control on the antenna builds
   :header-rows: 1

   * - Feature
     - Default
     - ``NANT`` = 1
     - ``NANT`` = 4
   * - DC removal
     - ``top_dc_offset``
     - ``top_dc_offset_nant1``
     - ``top_dc_offset_nant4``
   * - Derotation of a CFO of 0.3 subcarrier and more
     - ``top_dc_offset``, ``top_corners``
     - ``top_dc_offset_nant1``, ``rand_long_ant1`` (long)
     - ``top_dc_offset_nant4``, ``rand_ant4``
   * - CFO of plus and minus 0.45 subcarrier
     - ``top_corners``
     - ``top_cfo_pos_nant1``, ``top_cfo_neg_nant1`` (long)
     - ``top_corners_nant4`` (long)
   * - ``TIME`` and ``SAMPLE_COUNT``
     - ``top_ctl_regs``, ``top_ctl_reset``
     - ``top_ctl_regs_nant1``
     - ``top_ctl_regs_nant4``
   * - Missing and early slot marks, ``SLOT_NEXT``
     - ``top_ctl_regs``, ``rand_late_window``
     - ``top_ctl_regs_nant1``
     - ``top_ctl_regs_nant4``
   * - Antenna skew
     - ``top_ctl_regs``
     - None possible with one port
     - ``top_ctl_regs_nant4``
   * - Registers, access faults and field masks
     - ``top_ctl_regs``
     - ``top_ctl_regs_nant1``
     - ``top_ctl_regs_nant4``
   * - Window without a preamble, ``MISSED``
     - ``top_missed``, ``top_ctl_regs``
     - ``top_ctl_regs_nant1``
     - ``top_ctl_regs_nant4``
   * - Limits of ``DETECT`` other than the reset value
     - ``top_detect``
     - ``top_detect_nant1`` (long)
     - ``top_detect_nant4`` (long)
   * - Preamble at the last sample of its window
     - ``top_corners``
     - ``top_window_end_nant1`` (long)
     - ``top_corners_nant4`` (long)
   * - Fine timing on two paths
     - ``top_rayleigh``, ``top_rayleigh_weak_first``
     - ``top_lookahead3_nant1`` (long), ``rand_long_ant1`` (long)
     - ``top_lookahead3_nant4`` (long), ``rand_long_ant4`` (long)
   * - FFT of 512 and 1024 points
     - ``top_formats``
     - ``top_nant1`` (1024), ``top_ctl_regs_nant1`` (512),
       ``rand_long_ant1`` (both, long)
     - ``top_nant4`` (1024), ``top_nant4_ant3`` (512)
   * - Prefixes 1/4, 1/8 and 1/16
     - ``top_formats``, ``top_qpsk``
     - ``top_nant1`` (1/8), ``top_ctl_regs_nant1`` (1/16),
       ``rand_long_ant1`` (all three, long)
     - ``rand_ant4`` (1/4), ``top_nant4`` (1/8), ``top_nant4_ant3`` (1/16)
   * - Block scaling at port levels of RMS 100 and 8000
     - ``top_level_low``, ``top_level_high``
     - ``top_level_low_nant1``, ``top_level_high_nant1`` (long)
     - ``top_level_low_nant4``, ``top_level_high_nant4`` (long)
   * - Pilot estimates, common phase and slope under Doppler and sampling
       offset
     - ``top_corners``, ``top_evm``
     - ``rand_ant1``, ``rand_long_ant1`` (long)
     - ``top_corners_nant4`` (long), ``rand_long_ant4`` (long)
   * - Time filter with lookahead, extrapolation vectors
     - ``top_lookahead3``, ``top_lookahead_banks``
     - ``top_lookahead3_nant1`` (long)
     - ``top_lookahead3_nant4`` (long)
   * - Both coefficient banks in one run
     - ``top_formats``, ``top_lookahead_banks``
     - ``rand_long_ant1`` (long)
     - ``rand_long_ant4`` (long)
   * - MRC over the descriptor's antennas
     - ``top_rayleigh_weak_first``, ``top_rayleigh_weak_second``
     - ``top_nant1`` (one antenna)
     - ``top_nant4``, ``top_nant4_ant3`` (three of four)
   * - One antenna 30 dB down on a third of the carriers
     - ``top_corners``
     - None possible with one port
     - ``top_corners_nant4`` (long)
   * - Noise and SNR report
     - ``top_snr``
     - ``top_nant1``
     - ``top_nant4``
   * - Every QAM order at the equalizer
     - ``top_qpsk``, ``top_formats``, ``top_qam64``, ``top_b2b_max``
     - ``rand_ant1`` (QPSK, 256), ``rand_long_ant1`` (all, long)
     - ``top_nant4_ant3`` (QPSK, 16), ``rand_long_ant4`` (all, long)
   * - A coefficient load while a burst is in flight
     - ``top_ctl_coef_timeout``
     - ``build_ant1_coef_in_flight`` (long)
     - ``build_ant4_coef_in_flight`` (long)
   * - Reset in mid-traffic
     - ``top_reset``, ``top_ctl_reset``
     - ``build_ant1_reset``, ``build_ant1_ctl_reset`` (long)
     - ``build_ant4_reset``, ``build_ant4_ctl_reset`` (long)

.. list-table:: Demapper to decoder on the LLR and lane builds
   :header-rows: 1

   * - Feature
     - Default
     - ``LLR_W`` = 5
     - ``LLR_W`` = 7
     - ``LANES`` = 96
     - ``LANES`` = 192
   * - Demapper at every QAM order
     - ``top_qpsk``, ``top_formats``, ``top_qam64``, ``top_b2b_max``
     - ``build_llr5_orders``
     - ``build_llr7_orders``
     - Not concerned
     - Not concerned
   * - LLR saturation
     - ``top_qam64`` (30 dB), ``top_b2b_max`` (35 dB)
     - ``build_llr5_orders`` (30 dB)
     - ``build_llr7_orders`` (30 dB)
     - Not concerned
     - Not concerned
   * - Deinterleaver at every QAM order
     - ``top_qpsk``, ``top_formats``, ``top_qam64``, ``top_b2b_max``
     - ``build_llr5_orders``
     - ``build_llr7_orders``
     - ``build_lanes96_llr5`` (16, 64, 256), ``rand_lanes96`` (QPSK, 16),
       ``build_lanes96`` (16, 64, 256, long)
     - ``build_lanes192_refused`` (QPSK), ``rand_lanes192`` (256),
       ``build_lanes192`` (16, 64, long)
   * - Punctured columns, filler (``kb`` below 10) and repetition (E above
       the buffer)
     - ``dec_groups``
     - ``build_llr5_orders`` (repetition), ``build_lanes96_llr5``,
       ``build_llr5`` (long)
     - ``rand_llr7`` (filler), ``build_llr7_orders`` (repetition),
       ``rand_long_llr7`` (long)
     - ``build_lanes96_llr5``, ``rand_lanes96``
     - ``rand_lanes192`` (filler), ``build_lanes192_refused``
       (repetition), ``build_lanes192`` (long)
   * - Z = 48, 96, 192 and 384
     - ``dec_groups``, ``dec_worst_z384``
     - ``build_llr5_orders`` (96), ``rand_llr5`` (384),
       ``build_lanes96_llr5`` (48, 96), ``rand_long_llr5`` (all, long)
     - ``rand_llr7`` (48, 96), ``rand_long_llr7`` (all, long)
     - ``rand_lanes96`` (48, 96), ``build_lanes96_llr5`` (48, 96, larger
       refused), ``build_lanes96`` (larger refused, long)
     - ``rand_lanes192`` (96), ``build_lanes192_refused`` (96, 384 refused),
       ``build_lanes192`` (48, 96, 192, long)
   * - Several codewords in one group
     - ``dec_groups``, ``dec_worst_z48``
     - ``build_llr5_orders`` (2 at Z=96), ``build_lanes96_llr5``
     - ``rand_llr7`` (3 at Z=48)
     - ``rand_lanes96`` (2 at Z=48), ``build_lanes96_llr5`` (5 at Z=48)
     - ``rand_lanes192`` (2 at Z=96), ``build_lanes192`` (long)
   * - Early termination
     - ``top_qpsk`` and every decoded burst
     - ``build_llr5_orders``
     - ``build_llr7_orders``
     - ``build_lanes96_llr5``
     - ``build_lanes192_refused``
   * - Iteration cap reached
     - ``dec_nonconv_switch``, ``dec_worst_z384``
     - ``build_lanes96_llr5``, ``build_llr5`` (long)
     - ``rand_llr7`` (cap 1), ``build_llr7`` (long)
     - ``build_lanes96_llr5``, ``build_lanes96`` (long)
     - ``build_lanes192`` (long)
   * - CRC failure flagged
     - ``dec_nonconv_switch``
     - Not concerned
     - Not concerned
     - ``build_lanes96_llr5``, ``build_lanes96`` (long)
     - ``build_lanes192`` (long)
   * - A codeword that never converges, then at once another lifting size
     - ``dec_nonconv_switch``
     - ``build_llr5_nonconv_switch`` (384 then 48, 96 then 192, long)
     - ``build_llr7_nonconv_switch`` (384 then 48, 96 then 192, long)
     - ``build_lanes96_nonconv_switch`` (96 then 48, 48 then 96, long),
       ``build_lanes96_small`` (one symbol apart, long)
     - ``build_lanes192_nonconv_switch`` (192 then 96, 48 then 192, long),
       ``build_lanes192_small`` (one symbol apart, long)
   * - Reset in mid-traffic
     - ``top_reset``, ``top_ctl_reset``
     - ``build_llr5_reset``, ``build_llr5_ctl_reset`` (long)
     - ``build_llr7_reset``, ``build_llr7_ctl_reset`` (long)
     - ``build_lanes96_reset``, ``build_lanes96_ctl_reset`` (long)
     - ``build_lanes192_reset``, ``build_lanes192_ctl_reset`` (long)

.. list-table:: Queues on the depth builds
   :header-rows: 1

   * - Feature
     - Default
     - ``DESC_DEPTH`` = 4
     - ``DESC_DEPTH`` = 32
   * - Descriptor and completion queues at their depth, refusal for credit
     - ``top_ctl_full``
     - ``top_ctl_full4``, ``top_ctl_credit4``
     - ``top_ctl_credit32``
   * - Abort of a queued descriptor
     - ``top_ctl_abort``
     - ``rand_depth4_queue_abort`` (long)
     - ``rand_depth32_queue_abort`` (long)
   * - Abort in the chain
     - ``top_ctl_abort``, ``top_ctl_abort_head``
     - ``top_ctl_full4``, ``rand_long_depth4`` (long)
     - ``rand_long_depth32`` (long)
   * - ``TIMEOUT``
     - ``top_ctl_timeout_decode``, ``rand_timeout``
     - ``rand_long_depth4`` (long)
     - ``rand_long_depth32`` (long)
   * - ``irq_o`` under ``IRQ_ENABLE``
     - ``top_ctl_regs``, ``top_ctl_full``
     - ``top_ctl_credit4``
     - ``top_ctl_credit32``
   * - Reset in mid-traffic
     - ``top_reset``, ``top_ctl_reset``
     - ``build_depth4_reset``, ``build_depth4_ctl_reset`` (long)
     - ``build_depth32_reset``, ``build_depth32_ctl_reset`` (long)

Soft combining changes with ``SOFT_ENTRIES``, ``LANES`` (the groups an entry
holds) and ``LLR_W`` (the width of the entries and of the saturating add).
No top-level test combines on a build with 5- or 7-bit LLRs. The decoder's
``ldpc_soft_llr5`` combines at ``LLR_W`` = 5, and no test of the RTL
combines at ``LLR_W`` = 7.

.. list-table:: Soft combining on the lane, LLR and entry builds
   :header-rows: 1

   * - Build
     - Top-level tests
   * - Default (384 lanes, 8 entries)
     - The ``soft_`` tests but ``soft_groups_lanes96`` and ``soft_overrun``,
       ``build_lanes384_soft``, ``dec_worst_z384_soft``, ``rand_soft``,
       ``rand_long_soft`` (long)
   * - ``LANES`` = 96
     - ``soft_groups_lanes96``, ``build_lanes96_soft``,
       ``rand_long_soft_lanes96`` (long). ``soft_overrun`` runs on 96 lanes
       with 16 entries, which is not a shipped build.
   * - ``LANES`` = 192
     - ``build_lanes192_soft``
   * - ``LLR_W`` = 5 or 7
     - None
   * - ``SOFT_ENTRIES`` = 0
     - ``build_soft0`` (soft posts refused)
   * - ``SOFT_ENTRIES`` = 16
     - ``build_soft16`` (entries 12 to 15), ``dec_worst_cpl_lookahead3_soft``

Shared multiplier
-----------------

Every product of two variable operands in the design goes through ``ssn_mul``,
so it has a testbench of its own and a checker on every instance.
``tb_mul`` (``dv/common``, test ``mul``, seeds 1 and 2) runs twelve instances
in both simulators: 16x16 signed, 18x16 signed by unsigned, 8x8 unsigned,
17x9 unsigned by signed, 25x18 signed, three with the split of B moved
(13x13 at 5 bits, 10x7 at 1 bit, 9x12 at 11 bits), and 6x5 in all four
signedness pairings, each of those checked over all 2,048 operand pairs. The
others run every pair of corner values (both extremes, zero, one, minus one)
and 4,000 random pairs. Random phases of stalls hold ``en_i`` low with junk on
the operands, and the output is compared in every cycle with the plain product
of the operands of two enabled edges before.

``ssn_mul_chk`` is bound to every ``ssn_mul`` in every simulation of the
block. It forms the plain product of each enabled edge's operands, carries it
through two registers and asserts ``product_match`` against ``p_o`` once two
enabled edges have passed. A product whose operands were unknown is not
compared, because free-running instances see unknown operands before their
unit leaves reset. SymbiYosys checks the same property to a depth of 6
cycles at two small widths (``formal/mul``, see the Formal proofs page).

Decoder frame error rate
------------------------

The accuracy target of the interface specification (section Frame error rate)
is measured by ``make fer``, outside CI, at ``LLR_W`` 5, 6 and 7.
``dv/fer/run_fer.py`` generates 2,000 frames per SNR point for each of the two
codes with ``dv/model/fer.py``. The channel of a point does not depend on the
LLR width, so every width decodes the same frames. The floating-point layered
offset min-sum (offset 0.5 nat) decodes them once on exact max-log LLRs, and
the bit-exact model decodes every frame at each width on the demapper's
fixed-point LLRs. The model's frame errors give each width's FER.

The decoder RTL (``tb_fer``, 96 lanes, one Verilator build per width) decodes
the first 200 frames of every point at every width, a tenth of the sweep, and
its decisions, iteration counts and convergence flags must equal the model's
on every one of them. The RTL is the slow part, about 0.2 s of CPU per QPSK
frame in Verilator against about 0.02 s for the model's decode, so running it
on every frame would make the sweep about four times as long.
``--rtl-frames`` sets the share, up to every frame.

The run interpolates each decoder's SNR at FER 1e-2 and fails when a width's
gap exceeds 0.2 dB, when a point does not bracket 1e-2, or when the RTL
differs from the model on any frame it decoded. Plain min-sum is added with
``--minsum``. ``fer_smoke`` runs six frames of the QPSK code at -3.0 dB
through the same testbench in CI and compares them with the bit-exact model.

``make fer`` runs this sweep and the one of combined decoding below in one
pool of ``FER_JOBS`` processes (3 by default). ``FER_SWEEP=single`` or
``FER_SWEEP=combined`` runs one of them alone. A combined run alone takes
one transmission's crossings for its gains from the points that an earlier
run left in the build folder, when they are there.

Combined decoding
~~~~~~~~~~~~~~~~~

The same target is measured with soft combining (interface specification,
section Soft combining). Every frame is sent twice, at the same code and SNR,
with noise of its own, and the points draw their frames from seeds other than
those of one transmission. Each transmission's LLRs are quantized by the
demapper's rule at ``LLR_W`` and rate recovered as above. The model then
passes them through the soft buffer of ``ssn_model/soft.py`` in bursts of
eight frames, one codeword group per entry at Z=96 and 96 lanes. The first
transmission is stored in entries 0 to 7, and the second is combined with
them, which gives the decoder input ``sat(e + x)``. The run checks that input
against the sum of both transmissions saturated to the ``LLR_W`` range, and
checks that every combine burst combined. The bit-exact decoder decodes the
combined input. The reference is the same floating-point offset min-sum on
the sum of both transmissions' exact max-log LLRs.

The points lie about 3 dB below those of one transmission and were chosen
with a pilot run of 200 to 400 frames. The gap is taken as before, and the
gain of a width is its crossing with one transmission less its crossing with
two, both from the bit-exact model.

The RTL decodes the first 200 frames of every point at every width through
its own soft buffer. ``tb_fer`` sends them as bursts of eight codewords, a
store burst (``soft`` = 1, ``sbuf`` = 0) with the first transmission's LLRs
and then a combine burst of the same codewords with the second one's, so the
RTL adds the stored LLRs itself. The decisions, iteration counts and
convergence flags of both decodes of every frame must equal the model's, and
so must the ``combined`` and ``soft_mismatch`` flags of every trailer (1 and 0
after a combine, 0 and 0 after a store). ``fer_soft_smoke`` runs ten QPSK
frames at -6.0 dB through the same path in CI, in the simulator.

On commit ``84da0f9`` ``make fer`` ran both sweeps in 34 minutes with three
processes on a loaded machine. The RTL decoded 27,000 codewords, every one
equal to the model's, and every trailer's flags matched. One transmission
gave the crossings on the Status page again. With two transmissions (2,000
frames per point, 200 of them in the RTL, SNR per transmission):

.. list-table:: FER 1e-2 crossings with two transmissions
   :header-rows: 1

   * - Code
     - ``LLR_W``
     - Decoder
     - Floating point
     - Gap
     - One transmission
     - Gain
   * - QPSK rate 1/5
     - 5
     - -5.69 dB
     - -6.03 dB
     - 0.34 dB
     - -2.82 dB
     - 2.87 dB
   * - QPSK rate 1/5
     - 6
     - -5.87 dB
     - -6.03 dB
     - 0.16 dB
     - -2.91 dB
     - 2.96 dB
   * - QPSK rate 1/5
     - 7
     - -5.98 dB
     - -6.03 dB
     - 0.05 dB
     - -2.95 dB
     - 3.02 dB
   * - 256-QAM rate 2/3
     - 5
     - 16.89 dB
     - 16.81 dB
     - 0.08 dB
     - 19.44 dB
     - 2.54 dB
   * - 256-QAM rate 2/3
     - 6
     - 16.85 dB
     - 16.81 dB
     - 0.04 dB
     - 19.41 dB
     - 2.56 dB
   * - 256-QAM rate 2/3
     - 7
     - 16.82 dB
     - 16.81 dB
     - 0.01 dB
     - 19.35 dB
     - 2.53 dB

The 5-bit build misses the 0.2 dB limit at QPSK rate 1/5 by 0.14 dB, so
``make fer`` fails. Its crossing lies between 21 and 8 frame errors in 2,000,
and the floating-point one between 43 and 14, so the miss is far outside the
spread of the counts. The points of the combined sweep took 69 minutes summed
over the processes, 20 of them in the RTL.

The loss lies in the channel LLRs and not in the soft buffer or the decoder.
We ran ``dv/model/fer.py --transmissions 2 --llr-w 5 --unsaturated --variant
9,6,1,1 --float-quantized 0.5`` at -5.9, -5.8 and -5.7 dB (commit
``c7c26a4``). No sum of the two transmissions' 5-bit LLRs lies beyond the
5-bit range there, so the saturating add changes nothing, and about a fifth
of the sums are 0. The decoder fed with the plain sums one bit wider, and
floating-point offset min-sum on the same sums, made exactly the model's
frame errors (163, 59 and 21). Each transmission is rounded to the 1-nat
step of the 5-bit rule before the add, so the sum carries two rounding
errors where one transmission at the same total SNR carries one. The decoder's
arithmetic is the same at 5 and 6 bits, so the 6-bit row shows what the
5-bit build would reach with the 6-bit rule's LLRs in its entries.

Gate-level run
--------------

``make gls`` runs outside CI. It synthesizes the 96-lane build (``LANES`` 96,
other parameters at their defaults) for simulation, at low effort because only
its function matters here, and runs ``tb_top`` on the netlist with the ASAP7
platform's cell models, timing checks off, and our own models of the RAM
macros. The stimulus is the ``qpsk`` scenario on seed 1, one burst at Z=96.
The netlist starts from X, and the reset is asserted 0.1 ns into the run.

A netlist keeps only the ports of ``ssn_top``, so ``dv/top/gls/tb_top_gls.f``
binds the pin checks alone (``ssn_top_tb_pin_bind.sv``, which takes the antenna
count from a port width). ``make gls`` defines ``SSN_NETLIST`` on the
simulator's command line, so that ``tb_top`` instantiates the block without
parameters. The scoreboard compares payload
and completion records as in every top-level test. The latency and EVM
monitors look inside the block and are not bound, so neither figure is
checked at gate level, and neither are the load monitors. ``a_control_known`` and the other X checks of
``ssn_top_tb_chk`` assert from the first edge after reset that every ready and
valid, ``irq_o`` and the AXI4-Lite responses are known, and they run in the
RTL tests too.

The scoreboard leaves the latency monitor's checks out when ``SSN_NETLIST``
is defined and says so in its report, because a netlist has no internal
monitors.

``make gls`` passed on commit ``b469a23``, the release's RTL, in 30
minutes. The netlist (low effort, 882,598 cells) completed the burst with
its payload and completion record equal to the model's, ``noise`` and
``sat_count`` in the model's ranges, 1,320 checks passed, every
control output was known from reset on, and no assertion fired.

Known failures
--------------

Each line of ``dv/known_failures.txt`` is a pattern on a run's name
(simulator, test and seed, as in ``sim:top_qpsk:1``) or on a coverage figure
or cover bin (see `Coverage`_), with its reason on the comment line above. A
run's line also gives the signature of its failure: ``require=`` expressions
that must all match its log and ``forbid=`` expressions that must not. A
listed run still runs in every pass, and a failure that shows its signature
does not fail CI or ``make regress``. Any other failure of a listed run, a
crash or a new error among them, fails as usual. Today four tests are
listed, and no coverage figure or bin:

.. list-table::
   :header-rows: 1

   * - Run
     - Tier
     - Reason
   * - ``model_snr_accuracy``
     - CI
     - The floating-point report reads 1.4 dB below the true SNR at 300 Hz
       Doppler with 40 ppm sampling offset (``doppler_sfo``).
   * - ``model_snr_scenario``
     - CI
     - The floating-point CFO misses its bound on one 10 dB two-path burst.
   * - ``rand_long_llr5``, seed 603, both simulators
     - long
     - One codeword converges in 2 iterations in the block and in 3 in the
       model's decoder, which gets the floating-point receiver's LLRs, so the
       expected ``iters_max`` is off by one. Data and CRC are exact.
   * - ``rand_long_soft_lanes96``, seed 1202, simulator
     - long
     - A store converges in 3 iterations in the block and in 2 in the
       model's decoder, the same gap as seed 603 of ``rand_long_llr5``. The
       block gives 3 on the same samples with soft combining off. Data, CRC
       and flags are exact.

Faults planted by hand
----------------------

A few checks guard against a fault that no mutant plants. To see that they
can fail, we put the fault into a copy of the design in a build folder and
run the tests on the copy with its own ``dv/run.py``, which takes the copy's
folder as its root. These are deliberate test bugs, and the product's RTL
never carries them.

.. list-table::
   :header-rows: 1

   * - Fault in the copy
     - Runs
     - Result
   * - ``T`` held in 16 bits (``acc_cnt_q`` in ``ssn_eq_stats``), so it
       wraps at 65,536
     - ``eq_nsym255`` in both simulators, the other ``eq_`` tests in the
       simulator
     - ``eq_nsym255`` fails in both. Its 255-symbol burst reports
       ``snr_db`` 657 against 482.8 ± 2.5 from the model and against 485.1
       from the channel, because ``T`` wraps from 71,400 to 5,864 and the
       report reads 10.9 dB high. Its ``noise`` still passes. The other
       ``eq_`` tests pass, since none of their bursts goes above 1,120 terms.
   * - Bins -3, -1, 1 and 3 kept in the noise sum and its count
       (``NOISE_DC_BINS`` set to 0)
     - ``fft``, ``top_corners``, ``top_dc_offset``, ``top_dc_residual_cfo``
       and ``top_dc_residual_cfo_neg``, in the simulator
     - ``fft`` fails on seeds 3, 4 and 6 with ``pre_noise`` outside the
       model's range (seed 3: 887,997,157 against 866,385,184 to
       868,623,092) and passes on seeds 1 and 2. ``top_corners`` and
       ``top_dc_offset`` pass with the same ``snr_db`` as on the design and
       ``noise`` within 2 units of it. ``top_dc_residual_cfo`` reports
       ``snr_db`` 447 (27.9 dB) against 480 ± 16 and ``noise`` 128 against 79
       to 86, and ``top_dc_residual_cfo_neg`` 444 against 480 ± 16 and 135
       against 81 to 88, so both fail. The design passes them with 477 and
       476, ``noise`` 83 and 84.

Coverage
--------

``make test`` builds the Verilator model of every unit testbench, and the
top-level model of the default build, with line and branch coverage, and keeps
one ``coverage.dat`` per run. Every Verilator run of a top-level test on the
default parameters counts, the directed, random and control tests alike. In
the CI tier only ``top_drop``, ``rand_short_caps``, ``top_ctl_abort``,
``top_ctl_full``, ``soft_one_combine``, ``soft_killed_store``,
``soft_kill_in_load`` and ``soft_reset_refused`` run there, and the rest run
in the simulator alone (see `Verilator runs in CI`_). Top-level models of
other parameter sets (a ``params=`` field in ``tests.txt``) are built without
coverage to save their build time, and so is ``ldpc_l384`` (``coverage=0``).
The points sit on the RTL only, because ``dv/coverage.vlt`` turns them off in
the testbenches, the bound checkers and the macro models.

Two decoder modules are built once per lane, and their points dominate an
instrumented model. The check node unit (``ssn_ldpc_cnu``) held 37,632 of the
54,005 points of the top-level model at 384 lanes, so ``dv/coverage_top.vlt``
turns it off in the top-level builds only. The decoder's unit builds at 96
lanes measure it. The rotator (``ssn_ldpc_rotate``) generates its case
statement once per lane and level. With its points the 96-lane decoder build
took 19 CPU minutes against 2 without, so the top-level builds
(``dv/coverage_top.vlt``) and the decoder's unit builds
(``dv/ldpc/coverage_ldpc.vlt``, named in their ``vlt=`` field) turn it off.
Its own testbench ``tb_ldpc_rotate`` builds it alone with coverage and
measures its lines. Only the 384-lane build reaches Z = 192 and Z = 384,
and it alone counts
every line and branch of the rotator that the 96-lane build counts, so CI
measures the rotator with ``ldpc_rotate_l384`` (9 of 9 lines and 8 of 8
branches).

``make coverage`` then reads ``results.json`` of that pass and fails when the
pass did not finish, ran only part of the suite, was built without coverage,
or has an instrumented Verilator run without its data. It merges the points of
every run with a script of ours, which drops the instance path and the
parameter set from each point, so a line counts as covered when any instance
in any build executed it. ``verilator_coverage --report summary`` gives the
figures per unit (the folders under ``rtl/``) and for the whole RTL. A
branch is one arm of an ``if`` or ``case``, and a line is a statement block.
``rtl/top`` holds only the unit instances and continuous assignments, which
carry no line or branch point. Such a unit passes when its files hold no
procedural block and an instrumented top-level run exists, and any other unit
without points fails.

To see the figures of a few tests, run them with ``dv/run.py --filter REGEX
--coverage --build DIR`` and then ``scripts/coverage.py --partial --build
DIR``. Every unit that those tests leave out reads below target, an
exclusion that matches nothing is not reported, and the cover points are
given only when a top-level test ran. For example, the
rotator's figures come from
``python3 dv/run.py --filter '^ldpc_rotate_' --coverage -j 2 --build build/rotate``
followed by ``python3 scripts/coverage.py --partial --build build/rotate``.
``--files`` adds the figures of each named file, and ``--changed COMMIT`` those
of the points in these files whose statements include a line that ``git
blame`` gives to that commit, with every such point that no run hit. A point
stands for a block or a branch arm, so a changed statement inside an older
block is counted through that block. That is how we measure a change before
the whole suite runs. For example, the soft-combining change of the control
unit (commit ``3fa47b0``) was measured with::

    python3 dv/run.py --tier all --sim verilator --coverage -j 2 --build build/cov \
      --filter '^(ctl_default|ctl_lanes96_depth4|ctl_depth32_verilator|ctl_soft0_verilator|ctl_saturate|soft_.*)$'
    python3 scripts/coverage.py --partial --build build/cov --changed 3fa47b0 \
      --files rtl/ctl/ssn_ctl.sv rtl/ctl/ssn_ctl_burst.sv rtl/ctl/ssn_ctl_check.sv \
      rtl/ctl/ssn_ctl_pkg.sv rtl/ctl/ssn_ctl_regs.sv rtl/ctl/ssn_ctl_track.sv

Points that no simulation can count go into ``dv/coverage_exclusions.txt``,
one line each with the file, a scope and the reason. A scope is
``function:NAME`` (every line of a function) or ``match:REGEX`` (every line
whose text matches). An exclusion that matches no point fails the target, so
stale lines do not pile up. Only points that no simulation can count are excluded:

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - The shape functions of both RAM wrappers, ``fill_pattern`` of the fine
       timing, ``source_lane`` and ``lift_of`` of the decoder's rotator
     - Constant functions, evaluated only at elaboration, where Verilator
       counts nothing
   * - Case arms that end in ``return``: the CORDIC angle tables of the
       ingress derotator and of the sync unit's vectoring, ``term`` of the
       fine timing, ``third_of`` of the output unit, and the control unit's
       register access decode and E-multiple check
     - Verilator never counts such an arm. In a small model a function with
       three of them ran 20 times and every arm read 0, while the same case
       with assignments counted 5, 5 and 10. The function's own line is
       counted.

The target is 90 % of lines and of branches, for the whole RTL and for every
unit. A figure below it fails ``make coverage`` unless ``dv/known_failures.txt``
lists it (as ``coverage:UNIT:line`` or ``coverage:UNIT:branch``, ``all`` for
the whole RTL) with the figure and its reason. To see the uncovered lines,
``verilator_coverage --annotate DIR build/test/coverage/all.dat`` writes the
sources with a count on every line.

The soft buffer (``ssn_ldpc_soft``) is measured by ``ldpc_soft_l96``, the
soft line of the decoder that CI runs in Verilator. On commit ``84e7fcd``
its two seeds reached 23 of 24 lines (95.8 %) and 59 of 60 branches
(98.3 %) of the file, and the same on commit ``ad36966`` before the
killed-burst sequence was added. The line and the branch they miss are
the saturating arms of the buffer's add. They end in ``return``, which
Verilator never counts (see the exclusions above), while its count of the
add's in-range arm lies 529,000 below that of the function's first line.
They are not excluded, because the file meets the target with them. The
generator stops unless the model's combined sums saturate in both
directions, so the stimulus reaches them. The file's figures come from the
merged data of a partial pass:

.. code-block:: text

   python3 dv/run.py --filter '^ldpc_soft_l96$' --sim verilator --coverage -j 2 --build build/soft
   python3 scripts/coverage.py --partial --build build/soft
   (head -1 build/soft/coverage/ldpc.dat; grep -a ssn_ldpc_soft.sv build/soft/coverage/ldpc.dat) > soft.dat
   verilator_coverage --report summary soft.dat

The Status page gives the figures of the last ``make coverage`` in a whole
``.ci/run``, with the commit it ran on.

Verilator runs in CI
~~~~~~~~~~~~~~~~~~~~

Most Verilator runs of the CI tier hit no line or branch that the other CI
runs miss. Such a test runs in the simulator alone in CI (``sims=sim``), and a
copy of its line named ``<test>_verilator`` runs it in Verilator in the long
tier. We picked them from one whole ``make test`` with coverage on commit
``6fd6781``. The deinterleaver and the decoder have changed since. That
pass ran the 101 tests of the CI tier of its day, and none of the CI tests
added since took part in the choice. The 21 top-level tests among them
that predate soft combining (``top_dc_offset`` and its ``_nant1`` and
``_nant4`` lines, ``top_dc_residual_cfo`` and ``top_dc_residual_cfo_neg``,
``top_level_low``, ``top_level_high``, ``top_sat_step``,
``top_lookahead3``, ``top_lookahead_banks``, ``top_backoff``,
``top_detect``, ``top_ctl_regs`` and its ``_nant1`` and ``_nant4`` lines,
``top_ctl_races``, ``dec_worst_cpl_lookahead3``, ``dec_three_groups``,
``build_lanes192_refused``, ``build_llr5_orders`` and
``build_llr7_orders``) run in the simulator alone in CI, and
``deint_pool_budget``, ``eq_quotient`` and ``model_snr_spread`` are
scripts. ``ctl_saturate`` runs in both simulators, because its Verilator run
takes under a second on the model that ``ctl_default`` builds, and so does
``eq_nsym255``. Of the soft-combining tests, ``ldpc_soft_l96`` and the
``soft_`` tests named under `Top-level tests`_ as running in Verilator in CI
run in both simulators, ``ldpc_soft_model`` is a script, and the rest run in
the simulator alone.
Each covered run's points were read as ``make coverage`` reads them, and tests
were moved one at a time, the one that saves the most CPU first, as long as
the Verilator runs left in CI still reach every point that the whole set
reaches and hit every point that it hits. A test saves its Verilator runs,
and its build too when no CI test is left on that build. Two rules held throughout. Every unit
testbench (file list) keeps at least one run in Verilator in CI, and so does
every test that ``make mutants`` runs. The frame error rate testbench is the
exception, because ``fer_smoke`` ran in the simulator alone before the choice,
and ``fer_soft_smoke`` joined it there.
``ldpc_l384`` is built without coverage, so its Verilator half adds only a
second simulator and moved as well.

.. list-table::
   :header-rows: 1

   * - Moved to the long tier in Verilator
     - Runs
     - Builds
     - CPU minutes saved
   * - 23 top-level tests of the default build (listed under `Top-level
       tests`_)
     - 24
     - none, ``tb_top`` stays
     - 35.8
   * - ``ldpc_llr5``, ``ldpc_filler_llr5``, ``ldpc_llr7``,
       ``ldpc_rotate_l96``, ``ldpc_l384``
     - 6
     - 4
     - 21.7
   * - ``ctl_depth32``, ``demap_llr5``, ``demap_llr7``, ``ingress_4ant``,
       ``out_l96``, ``sync_4ant``, ``sync_mp_1ant``, ``sync_mp_2ant``,
       ``sync_mp_4ant``
     - 17
     - 6
     - 3.9
   * - Total
     - 47 of 128
     - 10 of 34
     - 61.4 of the pass's 203

The CPU times are those of that pass, which ran on a busy machine. Builds
share a compiler cache, so part of a moved build's time (the runtime library,
compiled once per set of options) falls on another build instead. Seven more
unit tests add no coverage either (``chest_abort``, ``chest_head``,
``chest_kill``, ``ldpc_filler``, ``pilot_clean_bp``, ``pilot_drift`` and
``pilot_slope``), but each would save under 2 CPU seconds, so they stay in
both simulators.

We checked the result on the same pass with the functions of ``make
coverage``. The 81 Verilator runs left in CI give the figures of all 128 for
every unit and for the whole RTL, 98.7 % of lines (980 of 993) and 97.4 % of
branches (1,948 of 2,000), and the 52 top-level runs left in both simulators
hit every bin of every cover point, as the 76 did. At the top level the
Verilator runs of ``top_drop``, ``rand_short_caps``, ``top_ctl_abort`` and
``top_ctl_full`` stay, and no cheaper set of up to five top-level tests hits
the points that the unit runs left in CI miss.

The choice holds for the RTL and seeds it was made on. After a change to the
RTL a point can be hit only by a moved test, and the CI figures then read
lower than the design's. The choice should then be made again from a pass
that runs the ``_verilator`` lines with coverage as well.

Cover points
~~~~~~~~~~~~

``top_coverage`` samples every completed burst of a ``tb_top`` test, the
control cases included, where a burst counts at the status its case expected.
It prints the hits per bin at the end of the test, with
the bins of format, lifting size, prefix and channel also counted from its own
table because Verilator reports ``get_coverage()`` as 0. ``make coverage``
adds up the hit lines of every top-level run in both simulators, on every
parameter set, and fails on a run that printed none or on a line it cannot
read. Every bin of the table below must be hit, and a missed bin fails the
target unless ``dv/known_failures.txt`` lists it as ``coverage:bin:NAME``.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Tests
   * - Format
     - QAM order 4, 16, 64, 256, crossed with FFT size 512 and 1024
     - 1024 points: ``top_qpsk``, ``dec_groups``, ``top_qam64``,
       ``top_b2b_max``. 512 points: ``top_late`` (QPSK), ``top_formats``
       (16-QAM), ``top_drop`` (256-QAM), ``build_llr5_orders`` and
       ``build_llr7_orders`` (64-QAM)
   * - Lifting size
     - Z 48, 96, 192, 384 crossed with ``kb`` 6, 8, 9, 10
     - ``dec_groups``, ``dec_nonconv_switch``, ``dec_lift_cross`` (Z=192
       with ``kb`` 6, Z=48 with ``kb`` 9), ``dec_worst_cpl_lookahead3``
       (Z=384 with ``kb`` 6), and the random tests the rest
   * - Stream
     - E short of the buffer, equal, wrapped once, wrapped more than once
     - ``dec_groups`` (wrapped), the random tests
   * - Cyclic prefix
     - 1/16, 1/8, 1/4 crossed with FFT size
     - ``top_formats`` (512 points at 1/4, 1024 at 1/16), ``top_late`` (512
       at 1/16), ``top_qpsk`` (1024 at 1/8) and the random tests, and in the
       long tier ``top_cp`` and ``top_n512``
   * - Channel
     - AWGN, two-path Rayleigh, CFO, faded antenna, no burst, sampling offset
     - ``top_qpsk``, ``top_rayleigh``, ``top_corners``, ``top_missed``. The
       sampling-offset bin is hit only by the random tests, because the
       scenarios label a channel with Doppler and sampling offset Rayleigh.
   * - Status
     - ``OK``, ``MISSED``, ``LATE``, ``COEF_MISSING``, ``ABORTED``,
       ``TIMEOUT``, ``DROP``
     - ``top_missed``, ``top_late`` (``LATE``), ``top_drop`` (``DROP``), the
       random tests
   * - Abort
     - None, in the queue, in the chain
     - The random tests
   * - Soft combining
     - Store and combine crossed with Z, ``combined``, ``soft_mismatch``, a
       soft burst killed in the chain, a soft burst with a drop
     - The ``soft_`` tests, ``build_lanes96_soft`` and ``rand_soft``. Z=384
       with a combine comes from ``rand_soft`` and the long tier.
   * - Antennas
     - 1 to 4 in the burst's mask
     - 1 to 4: ``top_nant1``, ``top_qpsk``, ``top_nant4_ant3``,
       ``top_nant4``

Continuous integration
----------------------

``.ci/run`` installs what the checks need and runs ``make lint``, ``make
elab``, ``make test``, ``make coverage``, ``make formal`` and ``make mutants``
with ``JOBS`` at its default, the machine's cores. The proofs run on one
core each, so they start in the background beside lint, elaboration and the
tests. Every step prints its wall time, and ``make test`` also prints the CPU
minutes of its builds, generators and runs per simulator.

The two tiers hold the tests below, as ``python3 dv/run.py --list --tier ci``
and ``--tier long`` list them on this tree. A test runs once per seed in
each simulator it names, and a script test once per seed.

.. list-table::
   :header-rows: 1

   * - Tier
     - Tests
     - In both simulators
     - Simulator alone
     - Verilator alone
     - Scripts
     - Runs
   * - CI
     - 174
     - 46
     - 117
     - 0
     - 11
     - 226 in the simulator, 95 in Verilator, 12 of scripts, 333 in all
   * - Long
     - 177
     - 92
     - 1
     - 84 (the ``_verilator`` lines)
     - 0
     - 174 in the simulator, 267 in Verilator, 441 in all

The aim is half an hour on an idle 8-core machine. These points keep it
there:

* Lint and elaboration run every shipped build as a job of its own.
* ``dv/run.py`` puts every Verilator build, vector generator and run in one
  task graph and starts the longest first, as ``dv/durations.txt`` gives
  their CPU time from the latest pass that ran them. A run with no measured
  time starts ahead of the measured ones, and ``--save-durations`` writes
  each time as its task finishes, so a pass stopped part way keeps them. A Verilator build takes two slots
  and serves every test with the same top, file list, options and
  parameters. A generator runs once per test and seed, and both simulators
  read copies of its files.
* Tests choose their case with plus arguments, never with defines, so that
  tests of one parameter set share a model. The control cases run in
  ``tb_top`` with ``+case=``, and CI builds one top-level model in Verilator.
  A top-level parameter set that only one CI test would use runs in the
  simulator alone in CI and in Verilator in the long tier.
* A test whose Verilator runs add no line or branch point runs in the
  simulator alone in CI and in Verilator in the long tier (see `Verilator
  runs in CI`_).
* Every Verilator build compiles through ccache, with the cache in
  ``$(BUILD)/ccache``, shared by ``make test``, ``make mutants`` and the
  other targets. Each model compiles the same runtime library, about 30 CPU
  seconds with coverage and most of a small unit build, so it is compiled
  once per set of compiler options. Without ccache on the path the builds
  compile everything, as before.
* Verilator compiles every generated file as an object of its own, so a
  build spreads over its four compiler jobs, and the models' fast code is
  compiled at ``-O1``. With the files joined into four large units, as
  Verilator does by default for ``-j 4``, one of them holds the top-level
  build long after the other jobs end.
* ``make mutants`` runs the mutants with an equivalence proof (eqy, or
  SymbiYosys for a proof under input rules) first, then the longest. Within a mutant the shortest runs go first and the first
  failure stops the rest, because it already kills the mutant. In
  ``.ci/run`` the mutants start beside the tests at a lower priority and use
  the cores that the tests leave idle.

``python3 dv/run.py --estimate -j 8`` prints the wall time of the CI tier on
8 idle cores from ``dv/durations.txt``. ``--save-durations`` merges each
task's CPU time into that file as the task ends, so a stopped pass keeps its
times, and ``--unmeasured`` runs only the tasks of a selection that have no
time yet, with the builds and generators they need. A run without a measured
time counts as a measured seed of the same test in the same simulator, or else
as a tenth of its test's time limit. The committed file holds the CPU times of
the full ``.ci/run`` pass on commit ``6fd6781``, of a long-tier pass stopped
after 282 of its 430 runs (Status page), and of the 137 CI tasks that neither
pass ran. Those ran with ``python3 dv/run.py --unmeasured --coverage
--save-durations -j 2`` in a fresh build folder on commit ``2c8cb51``, in 57
CPU minutes. A Verilator pass of the unit tests (``--sim verilator
--coverage --save-durations -j 2``, fresh build folder, commit ``aef86ee``)
then measured again the unit models' builds and runs, whose times dated from
before their ``-O1`` compile. Every task of the CI tier then had a measured time,
and the estimate was 19.5 minutes (153 CPU minutes), against 54.0 minutes
(429 CPU minutes) before, when most of those tasks counted at a tenth of
their time limit. The 28 tasks of the soft tests added since were timed the same way
(``--unmeasured --coverage --save-durations -j 8``), and the estimate on
this tree is 20.4 minutes (160 CPU minutes). The times are CPU seconds, so the load of other
jobs adds little to them. Both passes ran at a load average of 8 to 24 on the
8 cores, and of the 101 tasks they measured again only three builds came out
slower (``eq_ant2``, ``eq_ant4`` and ``ctl_default``, by 8 to 18 CPU seconds).
A build's time also depends on whether an earlier build has already compiled
the shared runtime into the cache.

A passed task keeps only what is read after it ends. A Verilator model loses
its objects once it is linked, which take 170 to 210 MB for most unit models
and 400 MB for the top level (mostly the precompiled header), and the model
itself goes, with a generator's vectors, once every run that used it has
passed. A passed run keeps its log and its coverage data, a killed or
equivalent mutant its logs and its copy of the tree, and a passed proof its
``logfile.txt`` and status. A failed task and a listed known failure keep
everything, and ``KEEP=1`` (``--keep-all`` of ``dv/run.py`` and
``scripts/mutants.py``) keeps everything of every task. ``.ci/run`` prints
the free space of the build folder's file system at its start. At its end it
removes the compiler cache (about 0.5 GB, mostly the models' precompiled
headers) unless ``KEEP=1``, and prints the size of the build folder. Measured
in pieces on commits ``2c8cb51`` and ``aef86ee`` and added up for a whole CI
pass, the models took 3.3 GB, the vectors and their copies in the run folders
0.5 GB and each mutant up to 0.2 GB before (a whole clean clone held 7.4 GB
after its run). The whole ``.ci/run`` on commit ``816e7bc`` left 463 MB in
the build folder, after removing a 640 MB compiler cache.

One whole ``.ci/run`` on a clean clone with an empty ``HOME``, on commit
``7dfc09c`` and an 8-core machine, gave the times below. A Verilator
regression ran beside it at the lowest priority for its first 11 minutes, and
nothing else. ``make test`` ran with coverage on the unit testbenches and the
top-level testbench of the default build.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall (minutes)
     - Note
   * - ``make lint``
     - 3.0
     - nine builds in parallel, beside the proofs and the start of the
       mutants
   * - ``make elab``
     - 0.2
     -
   * - ``make test``
     - 22.9
     - 137 CPU minutes: 91 in the simulator, 31 in Verilator builds, 5 in
       Verilator runs, 10 in generators and model tests. 252 runs, the two
       listed failures among them
   * - ``make coverage``
     - 0.2
     - 81 Verilator runs, 64 top-level runs for the cover points
   * - ``make formal``
     - beside the tests
     - every task passed before the tests ended
   * - ``make mutants``
     - beside the tests
     - ended 1.6 minutes after coverage
   * - Whole run
     - 27.8
     - within the half-hour aim

The CI run of commit ``30f3116`` passed on a clean clone in 785 s (13.1
minutes) of wall time on the CI machine. In the run above the simulator took
two thirds of ``make test``'s CPU time, so the next tests added to CI will
need the long tier or cheaper simulator runs to keep the margin.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1

   * - Corner case
     - Tests
   * - A preamble at the last sample of its window
     - ``top_corners`` (CI), ``top_window_end`` (long), and on one and four
       antennas ``top_window_end_nant1`` and ``top_corners_nant4`` (long).
       ``model_chain`` also checks that one sample later is missed.
   * - CFO at plus or minus 0.45 subcarrier
     - ``top_corners`` (CI), ``top_cfo_pos`` and ``top_cfo_neg`` (long),
       ``top_cfo_pos_nant1``, ``top_cfo_neg_nant1`` and ``top_corners_nant4``
       (long)
   * - One antenna 30 dB down on a third of the carriers
     - ``top_corners`` (CI), ``top_fade`` (long), ``top_corners_nant4``
       (long)
   * - A codeword that never converges, followed at once by a burst at another
       lifting size
     - ``dec_nonconv_switch`` (CI, Z=384 then Z=48, and Z=96 then Z=192),
       ``dec_nonconv_switch_long`` and ``dec_nonconv_lowsnr`` (long) on the
       default build. The same switches on 5- and 7-bit LLRs
       (``build_llr5_nonconv_switch``, ``build_llr7_nonconv_switch``), Z=96
       then Z=48 and back on 96 lanes (``build_lanes96_nonconv_switch``), and
       Z=192 then Z=96 and Z=48 then Z=192 on 192 lanes
       (``build_lanes192_nonconv_switch``), all long
   * - A coefficient load posted while a burst is in flight
     - ``top_ctl_coef_timeout`` (CI) and ``top_ctl_coef_timeout_long`` (long)
       on the default build, ``build_ant1_coef_in_flight`` and
       ``build_ant4_coef_in_flight`` (long) on one and four antennas
   * - Each reset alone, in mid-traffic, and an access in the first cycle
       after it ends
     - Every test for the reset that starts it, on every build.
       ``top_reset`` and ``top_ctl_reset`` (CI) and ``top_ctl_reset_long``
       (long) in mid-traffic on the default build, and the same resets
       (``build_*_reset`` and ``build_*_ctl_reset``, long) on every other
       shipped build

Decisions in the model
----------------------

The model decides these points, which the specification leaves open:

* Repeated buffer positions are added with saturation one at a time in
  increasing stream index. ``rate_recover`` also accepts another order (for
  example the demapper's arrival order, QAM symbol first), because the result
  differs when signs are mixed and an intermediate sum saturates.
* Iterations are counted from 1, so a codeword that converges in its second
  iteration reports 2.
* A burst is found only when the fine-timing position lies in the window. The
  autocorrelation plateau starts one prefix length before the useful part, so
  a preamble just past the window still qualifies at coarse detection.
* With ``DETECT`` at its reset value (T = 0.5) the metric at the plateau needs
  about 5 dB per carrier (Interface specification, section Burst timing and
  detection). The 0 dB detection of the specification needs a lower
  threshold, and the low-SNR scenario uses T = 0.125.
* The firmware notation ``qam=4`` is the constellation order (QPSK), and
  ``time=causal4`` is lookahead 0 with four pilots.
* The specification lets one coefficient set serve both FFT sizes. The
  optimal taps differ, because delays in samples are a different number of
  bins at each size, so scenario ``list`` gives each FFT size and prefix its
  own set.

A full-confidence wrong channel LLR on a parity column of degree one
(columns 14 to 51) can be overruled. That column sees a single check, whose
message reaches ``2T`` against a channel LLR of at most ``T``, so the wrong
decision flips once the other edges of its check row are strong enough (see
the LDPC decoder's section Arithmetic). ``model_ldpc`` checks this for both
decoders at ``LLR_W`` 5, 6 and 7, and the decoder's own testbench sends such
codewords to the RTL.
