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
     - The coefficient set (28 time vectors, 72 frequency vectors) from a power
       delay profile, a Doppler frequency and an SNR, solved with
       ``scipy.linalg``, and its 976-word bank format.
   * - ``rx``
     - Floating-point receiver with the block's structure: detection by the
       delayed autocorrelation of the specification, fine timing, FFT with the
       back-off, preamble reference, phase tracking, time and frequency
       filtering with a coefficient set, MRC, max-log demapping, and both
       decoders.
   * - ``regs``
     - Register offsets, reset values, field encodings, the descriptor and
       completion words and ``tuser``, typed from the specification.

.. list-table:: Scripts
   :header-rows: 1

   * - Script
     - Use
   * - ``gen_burst.py``
     - Writes the vectors of one scenario into the current folder
       (``--scenario``, ``--seed``; ``--desc``, ``--guard``, ``--snr`` and
       ``--cfo`` for scenario ``list``).
   * - ``fer.py``
     - Frame error rate of ``decode_fixed`` against ``decode_float`` over AWGN
       with max-log LLRs, for the decoder's accuracy target.
   * - ``check_ldpc.py``, ``check_model.py``, ``check_scenarios.py``
     - Self-checks of the model, listed in ``dv/model/tests.txt``.

The floating-point receiver
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receiver follows the block so that its EVM is a fair reference. Detection
evaluates ``P(d)`` and ``R(d)`` with the ``DETECT`` settings, takes the largest
``|P|`` among the qualifying positions as the coarse peak and its angle as the
CFO. Fine timing correlates the derotated samples with the known preamble
within one cyclic prefix of the coarse peak and picks the earliest position
within 9 dB of the strongest, so that a weaker first path stays inside the
prefix. The burst counts as found only when that position lies in the window.

The preamble gives a reference on every grid point (a grid point on an odd bin
takes the mean of its even neighbours, or its one even neighbour next to DC).
For data symbol ``n`` the pilot products ``Y·X·conj(ref)`` are summed over the
antennas, and a common phase and a phase slope per bin are fitted to them by a
weighted least-squares fit across the band. The fitted rotation is removed from
that symbol's pilots and data, and each corrected pilot becomes its grid
point's next reference. The simpler estimate from neighbouring pilot products
is also available (``tracking="pairs"``). We keep the fit as the reference
because at 30 dB on two-path Rayleigh channels the neighbour estimate cost up
to 7 dB of EVM in our runs, mostly through its error at the band edges.

Time and frequency filtering follow the Coefficients section exactly, with
taps read back from the quantized words. MRC divides by ``sum |H|^2``, and
the max-log LLRs are weighted by ``sum |H|^2 / N`` with ``N`` the pilot
residual.

Coefficient sets
~~~~~~~~~~~~~~~~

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
saturated; the number of saturated taps is reported in ``summary.json``.

Test vectors
------------

``gen_burst.py`` writes these files. Sample index 0 is the first sample the
testbench drives. Lines are plain text, fields separated by one space.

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
       first). With ``check`` 0 the codeword is not expected to decode, and
       only the framing fields of ``tuser`` (seq, slot, cw, last_cw), ``tkeep``
       and ``tlast`` are compared.
   * - ``cpl.txt``
     - One line per descriptor: ``seq status flags crc_pass cw_done snr16
       snr_tol16 cfo cfo_tol``. ``snr16`` is the true SNR in 1/16 dB and
       ``cfo`` the true offset in 2^-24 cycles per sample. A tolerance of -1
       means that field is not checked.
   * - ``summary.json``
     - Settings (``slot_len``, ``first_slot``, ``detect``, ``backoff``,
       coefficient banks), and per burst the window, the preamble start, the
       last sample, the true SNR and CFO, and what the model's own receiver
       found (timing, CFO, EVM, SNR, decoder iterations).

The expected SNR is the mean of ``|H_a(k)|^2`` over the burst's pilots, taken
from the true channel at the middle of each symbol, divided by the noise per
unitary FFT bin. It is checked to ±1 dB from 0 to 30 dB, except with a faded
antenna, where the estimation error at the edges of the faded band enters the
pilot residual. The CFO is checked to ±0.005 subcarrier from 10 dB. ``noise``,
``iters_max``, ``t_done`` and ``sat_count`` depend on the block's scaling and
arithmetic and are not predicted.

Scenarios
~~~~~~~~~

The SNR is per used carrier and antenna, with unit mean channel power. The
ports run at an RMS level of 2048. The QPSK descriptor is the requirements'
example (``slot=1190 win=256 ant=0b11 nfft=1024 cp=1/8 nsym=6 qam=4 z=96
kb=10 ncw=1 e=9240 iters=10 coef=2``), and the coefficient sets have lookahead
0 (causal, four pilots).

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
     - Two paths (0 and 31 samples, second 3 dB down), Rayleigh, 50 Hz
       Doppler, 10 ppm sampling offset, 30 dB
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
   * - ``nonconv``
     - 256-QAM, Z=48, E=576, cap 16 that cannot converge, then at once the
       64-QAM descriptor at Z=384
     - AWGN, 10 dB then 30 dB
   * - ``list``
     - Descriptors from ``--desc``, ``--guard`` symbols apart, one coefficient
       set per FFT size and prefix
     - AWGN, 25 dB unless ``--snr``

Model self-checks
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``model_ldpc``
     - Encoder equal to py3gpp's on random information at every Z and ``kb``;
       every codeword passes our and py3gpp's parity checks; CRC check value;
       rate matching and recovery, including wraps, saturation and order;
       ``layers_run`` examples; ``decode_fixed`` equal to a literal scalar
       reading of the decoder rules; noiseless and noisy codewords decode; a
       random input and a wrong full-confidence parity bit never converge;
       batch equals single; the float decoder decodes.
   * - ``model_chain``
     - Sequences, carrier map, pilot counts and grid cover, preamble halves and
       power, QAM against py3gpp, interleaver, codeword placement, OFDM round
       trip, noise level, CFO, fading power, faded third, sampling offset,
       coefficient words, interpolation across DC and the band edges,
       detection at the window's last sample and one sample past it, CFO at
       ±0.45 subcarrier, detection at 0 dB, no detection on noise, noiseless
       decoding at both FFT sizes, register words, and the vector files.
   * - ``model_scenarios``
     - Every scenario is generated and the model's receiver recovers every
       decodable burst with its timing, its CFO and SNR within tolerance, and
       fails on the undecodable one.

Note that py3gpp derives the shift set from the information length and picks
set 7 at Z=48, so at that size the check drives py3gpp's encoder core with
set 1 directly.

Top-level tests
---------------

The top-level testbench is class-based: a descriptor sequence posts through
AXI4-Lite, sample drivers feed each antenna from ``ant<a>.hex`` at the true
575/30.72 cycle ratio with the slot marks, a payload monitor and a completion
monitor feed a scoreboard that reads ``payload.txt`` and ``cpl.txt``, and
bound monitors measure both latency figures on every burst. Each test below
runs in both simulators on fixed seeds.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``top_qpsk``
     - ``qpsk``, then ``qpsk_awgn`` and ``qpsk_rayleigh``
     - Payload bytes and ``tuser``, completion, LLR and completion latency
   * - ``top_b2b``
     - ``b2b`` and ``b2b_max``
     - No sample lost (``CNT_OVERRUN`` 0, no ``DROP``), both bursts exact,
       latency
   * - ``top_formats``
     - ``list`` with constrained-random descriptors over every QAM order, Z,
       ``kb``, FFT size, prefix and E, including wrapped streams
     - Payload and completions, cover points below
   * - ``top_missed``
     - ``missed``, then ``qpsk``
     - ``MISSED`` with flag, no packet, the next burst intact
   * - ``top_window_end``
     - ``window_end``
     - Burst found and decoded
   * - ``top_cfo``
     - ``cfo_pos`` and ``cfo_neg``
     - CFO within tolerance, payload exact
   * - ``top_fade``
     - ``fade``
     - Payload exact
   * - ``top_nonconv``
     - ``nonconv``
     - First packet framed with ``converged`` low, the first completion's
       ``iters_max`` equal to 16, the next burst exact
   * - ``top_coef``
     - ``qpsk`` with a load into the other bank during the burst, a commit in
       the cycle the window opens, a reload of the set in use, a set missing
     - Payload exact, ``COEF_BOUND`` and ``COEF_COMMIT`` refusals,
       ``COEF_MISSING``
   * - ``top_regs``
     - Register accesses, each malformed descriptor field, queue full, credit,
       pop of an empty queue
     - Reset values, ``SLVERR`` and error bits, counters, interrupts
   * - ``top_abort``
     - Aborts in the queue, in the chain, in the trailer's cycle, timeouts
     - Status, result codes, cut packets with ``aborted``, later bursts intact
   * - ``top_reset``
     - Reset in mid-traffic, then an access and a sample in the first cycle
       after it
     - No completion for dropped bursts, queues empty, a new burst exact
   * - ``top_evm``
     - ``qpsk_rayleigh`` at 30 dB over several seeds
     - Equalized symbols at the demapper input within 0.5 dB EVM of the
       model's receiver

The decoder's frame error rate is compared offline with ``fer.py`` on 2,000
frames per point at QPSK rate 1/5 (Z=96, ``kb``=10, E=4,800) and 256-QAM rate
2/3 (Z=384, ``kb``=10, E=5,760). ``decode_fixed`` is the block's decoder by
definition, so the decoder's own testbench checks the RTL against it bit for
bit, and ``fer.py`` measures the gap to ``decode_float`` at 1e-2.

Cover points
------------

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Tests
   * - Format
     - QAM order 4, 16, 64, 256, crossed with FFT size 512 and 1024
     - ``top_formats``, ``top_qpsk``, ``top_b2b``
   * - Lifting size
     - Z 48, 96, 192, 384 crossed with ``kb`` 6, 8, 9, 10; stream short of
       Ncb, equal, wrapped once, wrapped more than once
     - ``top_formats``, ``top_nonconv``
   * - Cyclic prefix
     - 1/16, 1/8, 1/4 crossed with FFT size
     - ``top_formats``
   * - Channel
     - AWGN, two-path Rayleigh, CFO beyond ±0.4 subcarrier, sampling offset,
       faded antenna, no burst
     - ``top_qpsk``, ``top_cfo``, ``top_fade``, ``top_missed``
   * - Preamble position
     - First sample, last sample and inside the window
     - ``top_qpsk``, ``top_window_end``
   * - Outcome
     - Every status code, converged and not, CRC pass and fail
     - ``top_missed``, ``top_coef``, ``top_abort``, ``top_nonconv``

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1

   * - Corner case
     - Test
   * - A preamble at the last sample of its window
     - ``top_window_end`` (scenario ``window_end``); the model also checks
       that one sample later is missed
   * - CFO at plus or minus 0.45 subcarrier
     - ``top_cfo`` (scenarios ``cfo_pos`` and ``cfo_neg``)
   * - One antenna 30 dB down on a third of the carriers
     - ``top_fade`` (scenario ``fade``)
   * - A codeword that never converges, followed at once by a burst at another
       lifting size
     - ``top_nonconv`` (scenario ``nonconv``); ``model_ldpc`` holds a
       codeword that cannot converge for the decoder's own testbench
   * - A coefficient load posted while a burst is in flight
     - ``top_coef``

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
  about 5 dB per carrier. The 0 dB detection of the specification needs a
  lower threshold, and the low-SNR scenario uses T = 0.125.
* The firmware notation ``qam=4`` is the constellation order (QPSK), and
  ``time=causal4`` is lookahead 0 with four pilots.
* The specification lets one coefficient set serve both FFT sizes. The
  optimal taps differ, because delays in samples are a different number of
  bins at each size, so scenario ``list`` gives each FFT size and prefix its
  own set.

A full-confidence wrong channel LLR on a parity column of degree one
(columns 14 to 51) is never corrected. Check messages reach at most
2^(``LLR_W``-1) - 2, so the parity check stays odd and the codeword never
converges, although its payload is usually right.

Top-level testbench
-------------------

The testbench ``tb_top`` in ``dv/top`` drives the default build of
``ssn_top`` from the model's files. A test runs ``gen_burst.py`` in its run
folder and then ``dv/top/gen_plan.py``, which copies the settings and the
per-burst timing of ``summary.json`` into ``plan.txt``, a plain-text file
that the simulator reads with ``$sscanf``. Everything is written as plain
classes in ``ssn_top_tb_pkg``, connected by queues and direct calls.

.. list-table::
   :header-rows: 1

   * - Class or module
     - Job
   * - ``top_plan``
     - Reads ``plan.txt``, ``desc.hex``, ``coef_<set>.hex``, ``ant<a>.hex``,
       ``marks.txt``, ``payload.txt`` and ``cpl.txt`` into expected bursts
   * - ``top_desc``
     - A descriptor, with constraints for every legal range of the
       specification, its register words and its firmware notation
   * - ``desc_sequence``
     - The descriptors in post order: the model's, then constrained-random
       ones in windows without a preamble, and one-field mutations that must
       be refused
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
       20 to 400 cycles about once in 1,000 cycles), collects packets and
       checks ``tkeep``, ``tlast`` and a constant ``tuser`` within a packet
   * - ``status_monitor``
     - Waits for ``irq_o`` (with only ``IRQ_ENABLE.CPL`` set) or 4,000 cycles,
       clears ``IRQ_STATUS.CPL``, then reads and pops records until
       ``CPL0.VALID`` is 0
   * - ``top_scoreboard``
     - Compares packets and completion records in order
   * - ``top_coverage``
     - Covergroup over QAM order, ``kb``, lifting size, prefix, FFT size,
       channel and status, with crosses of format, lifting size and prefix
   * - ``top_env``
     - Reset, first access, configuration, coefficient loads, posts, the
       reset in mid-burst, the watchdog and the verdict
   * - ``ssn_top_tb_lat``
     - Bound into ``ssn_top``. Measures both latency figures on every burst.
   * - ``ssn_top_tb_chk``
     - Bound into ``ssn_top``. Concurrent assertions on every handshake at the
       pins.

A test starts with reset low for 10 cycles. In the first cycle after reset
the testbench presents a read of ``ID`` and a write of ``SLOT_NEXT`` together.
It then writes ``SLOT_LEN``, ``DETECT``, ``BACKOFF``, ``TIMEOUT`` and
``IRQ_ENABLE``, loads every coefficient set into the bank the summary names,
commits it with its lookahead, checks ``COEF_STATUS`` and posts the
descriptors. Sample 0 of the files is driven only after all of this, so a
window never opens before its coefficients are valid.

What is compared
~~~~~~~~~~~~~~~~

Packets are compared beat by beat with ``payload.txt`` in order: the number of
beats, ``tkeep``, ``tlast``, ``tuser`` and the bytes of every lane that
``tkeep`` marks. With ``check`` 0 only the framing fields of ``tuser`` are
compared, and ``aborted`` must be low. After a reset the sequence numbers
restart, so the testbench keeps the block's number for every post and puts it
into the expected ``tuser``.

Completion records are compared with ``cpl.txt`` in post order.

.. list-table::
   :header-rows: 1

   * - Field
     - Rule
   * - ``valid``, ``seq``, ``status``, ``flags``, ``slot``, ``crc_pass``,
       ``cw_done``
     - Exact
   * - ``snr_db``, ``cfo``
     - Within the tolerance of ``cpl.txt``, unless it is -1
   * - ``iters_max``
     - 1 to the descriptor's cap for a burst with data, 0 without
   * - ``t_done``
     - Within 38 cycles (two samples) of the cycles from the last sample to
       the record's write, as the bound monitor measures them at the ports
   * - Packets of the burst
     - All received before its record is read

Posts are answered ``OKAY`` and ``QUEUE.LAST_SEQ`` must show the new number.
At the end of a test ``CNT_OVERRUN`` is 0, ``CNT_COMPLETED`` equals the
records read since the last reset, ``QUEUE`` shows nothing queued,
outstanding or waiting, ``CPL0.VALID`` is 0, and ``ERROR`` bits 0 to 7 are
clear. ``ERROR.SLOT`` is not checked, because the first mark after reset
comes before ``SLOT_LEN`` samples in every scenario.

Latency
~~~~~~~

``ssn_top_tb_lat`` counts the cycles in which port 0 carries a beat. The
drivers present every sample set on all ports at once, in reset too, so that
count is the sample index of the model's files. From the preamble start ``P``
of the summary and the symbol length ``L`` (``nfft`` plus prefix), the last
sample of data symbol ``m`` is ``P + (m + 2)·L - 1``.

* LLR latency: on the ``demap_deint`` beat with ``last`` set for data symbol
  ``n`` (``n + 3 < nsym``), the cycles since the last sample of symbol
  ``n + 3``. Bound 3,000 on every burst. A burst that completes OK must have
  a figure for each of its ``nsym - 3`` symbols.
* Completion latency: on the burst's trailer at ``out_ctl_valid``, the cycles
  since its last sample. Bound 12,000 where the target applies (Z = 384,
  256-QAM, 10 iterations). Other bursts are measured and reported.

* Record write: ``irq_o`` rises in the cycle after a record is written,
  because the completion monitor enables only ``IRQ_STATUS.CPL`` and clears
  it before every drain. The rising edge is credited to the newest trailer.
  A burst whose record was written while ``irq_o`` was already high is
  compared with its trailer cycle instead, with 32 more cycles of slack.

``t_done`` starts at the block's own estimate of the burst's last sample, so
it carries the block's timing error. We accept two samples (38 cycles) of it.
A larger gap points to a fine-timing error or to ``t_done`` counting from the
wrong cycle.

The worst figures of each test are printed at its end.

Assertions
~~~~~~~~~~

Valid is held until ready, with a stable payload, on AW, W, AR, B, R and
``m_axis``. The address and data of a write are taken in the same cycle.
Responses are ``OKAY`` or ``SLVERR``. ``tkeep`` is all ones before ``tlast``.
While ``rst_ni`` is low no ready is high and ``m_axis_tvalid_o``,
``s_axil_bvalid_o``, ``s_axil_rvalid_o`` and ``irq_o`` are low.
``s_axis_ant_tready_o`` is high from the second clock edge after reset ends.

Reset ends at a clock edge, and every output comes from a flop, so a ready
that is low in reset can rise only at the next edge. We therefore read "the
first cycle after reset" as follows: a request presented in that cycle must be
accepted at the first or second clock edge after reset ends, and the
testbench checks exactly that for its first read and write.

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

Plus arguments
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Argument
     - Effect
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
   * - ``+slot_len=<s>``
     - ``SLOT_LEN`` other than the summary's
   * - ``+timeout=<c>``
     - ``TIMEOUT`` register (0 by default)
   * - ``+ready_percent=<p>``
     - Share of cycles with ``m_axis_tready`` high
   * - ``+watchdog=<c>``
     - Cycle limit. By default 19 cycles per sample of the files plus
       300,000.

Tests
~~~~~

Each test runs in both simulators.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario and arguments
     - Seeds
   * - ``top_qpsk``
     - ``qpsk``
     - 1, 2
   * - ``top_back_to_back``
     - ``b2b``
     - 1
   * - ``top_rayleigh``
     - ``qpsk_rayleigh``
     - 1
   * - ``top_missed``
     - ``missed``, ``+random_missed=3 +random_refused=4 +slot_len=2000``
     - 1
   * - ``top_reset``
     - ``b2b``, ``+reset_burst=0``
     - 1

In ``top_missed`` the block's own slot timer starts slots every 2,000 samples
after the single mark, so the random windows lie in noise at 2,200, 6,200
and 10,200 samples. The remaining tests of the plan above (``top_formats``,
``b2b_max``, ``top_window_end``, ``top_cfo``, ``top_fade``, ``top_nonconv``,
``top_coef``, ``top_regs``, ``top_abort``, ``top_evm``) are not written yet.
