Synchronization (ssn_sync)
==========================

``ssn_sync`` turns each descriptor into a burst start for the feeders. It takes
the head descriptor from ``ssn_ctl``, waits for the first sample of the
descriptor's window, binds the coefficient set and then watches the live
samples from ``ssn_ingress``. A delayed autocorrelation at lag ``L = N/2``
finds the preamble's repeated halves, the angle of the correlation gives the
fractional CFO, and a cross-correlation with a five-level copy of one
preamble half places the start on the earliest path. The decision goes to the
feeders as one ``ssn_burst_t`` beat and to ``ssn_ctl`` as one schedule pulse.

::

   ingress_sync_* ─> sample buffer (per antenna, 2048 x 32) ─> shared complex multiplier
                          │                                        └─> running sums P, R, E per antenna
                          │                                                └─> detect: sum over mask, |P|^2 >= T*R^2, plateau run
                          └── fine timing: 96 lanes per antenna x N/2-sample five-level reference <─┘
   ctl_sync_* ─> control ─> bind pulse, schedule pulse ─> 2-entry register slice ─> sync_ingress_*
                        └─> vectoring CORDIC on P where E - 2|P| is smallest: CFO, |P|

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
   * - ``ingress_sync_valid_i``, ``ingress_sync_sample_i``, ``ingress_sync_time_i``
     - in
     - 1, ``ssn_iq_t[NANT]``, ``ssn_time_t``
     - Stamped sample sets, at least 18 cycles apart
   * - ``ctl_sync_valid_i``, ``ctl_sync_ready_o``, ``ctl_sync_burst_i``
     - in, out, in
     - 1, 1, ``ssn_burst_t``
     - Head descriptor; ``flags.aborted`` marks one aborted in the queue
   * - ``sync_ctl_bind_valid_o``, ``sync_ctl_bind_set_o``
     - out
     - 1, 4
     - Bind pulse two cycles after the window's first sample arrives
   * - ``ctl_sync_bind_ok_i``, ``ctl_sync_bind_bank_i``
     - in
     - 1, 1
     - Answer ``BIND_LAT`` (2) cycles after the pulse
   * - ``sync_ctl_sched_valid_o``, ``sync_ctl_sched_seq_o``, ``sync_ctl_sched_last_o``
     - out
     - 1, 8, 32
     - One pulse per burst, in order
   * - ``sync_ingress_valid_o``, ``sync_ingress_ready_i``, ``sync_ingress_burst_o``
     - out, in, out
     - 1, 1, ``ssn_burst_t``
     - Decisions to the feeders
   * - ``ctl_cfg_i``, ``ctl_kill_i``
     - in
     - ``ssn_cfg_t``, 256
     - ``DETECT``; kill bit per sequence number

Every input is registered on entry, and every output leaves from a flop, so
the unit's ports take none of the period of its neighbours. The samples and
time stamps are therefore seen one cycle after they arrive, and a kill bit
one cycle after it is set.

Descriptors
-----------

A descriptor is taken when the previous one has been decided and the output
slice has room. It is checked in the next cycle, from its register, against
the sample that arrived in the cycle of the take. Then:

* A descriptor with ``flags.aborted`` goes straight out with its flags, without
  binding.
* A descriptor whose window start has passed is LATE. The window start has
  passed when a sample of slot ``desc.slot`` or of a later slot has already
  arrived, the one arriving in the cycle of the take included. Slot numbers
  wrap at 16 bits, so "later" is taken modulo 2^16: slot ``a`` is at or after
  slot ``b`` when ``(a - b) mod 2^16 < 2^15``. A window can therefore be posted
  at most 32,768 slots ahead.
* Otherwise the descriptor waits. The window opens with the sample whose slot
  is ``desc.slot`` and whose position is 0. If a sample of that slot at another
  position, or of a later slot, arrives first (the slot numbering jumped), the
  burst is LATE as well.

In the cycle after the window's first sample is registered,
``sync_ctl_bind_valid_o`` pulses with ``desc.coef``. ``ssn_ctl`` answers from
a register ``BIND_LAT`` cycles later (``ssn_pkg``), and the answer is
registered here before it is used, so the decision is taken three cycles
after the pulse. Without a bank the burst is COEF_MISSING. With one,
``bound`` and ``bank`` are set and the search begins.

A burst whose kill bit is set while it waits or is searched goes out at once
with no start, and the feeders send its HDR and TRL.

Every burst leaves with one schedule pulse. For a burst with data,
``sync_ctl_sched_last_o`` is the count of its last sample,
``start + (nsym+1)·(N+CP) - 1``. For a burst without data it is the count of
the newest sample at the decision.

Autocorrelation
---------------

Each antenna's samples go into a 2048 x 32 single-port buffer at the low bits
of their count. For every sample set ``k`` the buffer gives ``r(k-L)`` and
``r(k-2L)``, and one complex multiplier (four 16 x 16 multipliers) forms four
products per antenna in turn:

.. list-table::
   :header-rows: 1

   * - Product
     - Sum
   * - ``r(k-L)·conj(r(k))``
     - added to ``P``
   * - ``|r(k)|^2`` and ``|r(k-L)|^2``
     - the first to ``E`` and ``R``, the second taken from ``R``
   * - ``r(k-2L)·conj(r(k-L))``
     - taken from ``P``
   * - ``|r(k-2L)|^2``
     - taken from ``E``

``P(d)`` and ``R(d)`` are those of the interface specification for
``d = k - N + 1``, and ``E(d)`` is the energy of all ``N`` samples from ``d``.
The sums restart at the window's first sample ``w0``, and a term is added or
taken away only when its samples are not older than ``w0``, so the sums are
exact and never drift. Four antennas take 16 multiplier cycles, which fits
the 18 cycles between sample sets. The products of one set still drain
while the next set is read, so each product carries its own gates. The
antenna pick and the operand order of each product are registered in an
operand stage in front of the multipliers.

Every product of two variable operands in the unit goes through ``ssn_mul``,
which takes two cycles, and every sum behind one starts from its output
flop. The combine stage therefore forms both the sum and the difference of
the second pair of products and picks one after the adders. A sum set leaves
the autocorrelation seven cycles after its last product is issued:

.. list-table:: Autocorrelation stages
   :header-rows: 1

   * - Stage
     - Contents
   * - Operand
     - Antenna pick and operand order of the four products
   * - Multiply (two cycles)
     - Four 16 x 16 products
   * - Combine
     - Real and imaginary part or the two powers
   * - Increment
     - Gated, signed increments of ``P``, ``R`` and ``E``
   * - Accumulate
     - Running sums per antenna
   * - Snapshot
     - Sums of the sample set, one cycle after its last increment

.. list-table:: Widths
   :header-rows: 1

   * - Name
     - Bits
     - Reason
   * - ``PROD_W``
     - 33
     - Real or imaginary part of a product of two 16-bit samples, at most 2^31 in magnitude
   * - ``SUM_W``
     - 45
     - ``PROD_W`` plus 10 bits for ``N`` = 1024 terms (``E``) plus 2 bits for four antennas
   * - ``NORM_W``
     - 18
     - Normalized operands of the metric multipliers

Detection
---------

For every candidate ``d`` from ``w0`` on, the sums of the burst's antennas are
added and shifted right by a common amount that brings ``R`` below 2^17. The
candidate qualifies when ``|P'|^2 >= THRESHOLD·floor(R'^2 / 2^16)`` and
``R >= MIN_POWER·2^16``, which is ``|P|^2 >= T·R^2`` without a divider.

The first qualifying candidate not later than ``w0 + win - 1 + CP`` opens a run
(a preamble that starts at the window's last sample has its plateau there). In
the run ``|P|^2`` is followed with the shift frozen one step above the one of
the first candidate. The run keeps the peak of ``|P|^2`` and ends 32
candidates after ``|P|^2`` was last at or above 3/4 of the peak, or ``N + CP``
candidates after it opened. Past the plateau end ``|P|`` falls by ``1/L`` of
its peak per sample and crosses 0.87 of the peak about ``L/8`` samples later,
so the coarse useful start ``c0`` is that last candidate minus ``L/8``. If no
candidate qualifies up to ``w0 + win - 1 + CP`` the burst is MISSED.

The run also keeps ``P``, ``E`` and the largest per-antenna ``R`` at the
candidate where ``E^2 - 4|P|^2`` is smallest, which is where ``E - 2|P|``, the
energy by which the two halves differ, is smallest. On one path that is
anywhere on the plateau. On two paths the stretch where both halves are
periodic on every path is only the prefix minus the path delay long, and the
``|P|^2`` peak often lies a few samples beside it, where ``E - 2|P|`` takes
in the other path's symbol edge. At 20 dB a 1 % drop of ``|P|`` already
triples the noise estimate, so we do not take the sums at the ``|P|^2`` peak.

A candidate's verdict is taken ``NANT + 10`` cycles after its sums arrive,
well inside the 18 cycles between candidates, so the frozen shift of a run
that opens is in place for the next candidate:

.. list-table:: Detection stages
   :header-rows: 1

   * - Stage
     - Contents
   * - Pick (one cycle per antenna)
     - One antenna's sums, registered
   * - Combine
     - Sums over the mask and the largest ``R``
   * - Shift
     - Normalization shift from the top bit of ``R``
   * - Normalize
     - Six operands shifted and saturated to 18 bits
   * - Copy
     - Second copy of the operands, so that no flop drives both sides of a square
   * - Square (two cycles)
     - Six 18 x 18 squares
   * - Metric
     - ``|P'|^2``, ``floor(R'^2 / 2^16)``, the tracking ``|P|^2`` and ``E^2``
   * - Threshold (two cycles)
     - ``THRESHOLD·floor(R'^2 / 2^16)``, with the other terms waiting
   * - Verdict
     - Run tracking and the kept sums

Fine timing
-----------

On a multipath channel every path gives its own correlation peak, and the
strongest one is often a later path. A window placed on a later path takes
the start of the earlier paths' next symbol into the FFT, so we place the
start on the earliest path and let the FFT's ``BACKOFF`` move the window into
the prefix. The rule, the reference and the error bound are those of the
interface specification, section Burst timing and detection. The earliest
candidate whose metric is within 13 dB of the largest, 12 dB above the
metric's noise floor and not below its later neighbour wins. The largest is
exempt from the floor, so a burst always gets a start.

The reference is one preamble half (``N/2`` samples) built from the
preamble's spectrum with a Hamming weight and rounded to -2 to 2 per
component. ``rtl/sync/gen_pre_table.py`` writes it for both sizes into
``rtl/sync/ssn_sync_pre_table_pkg.sv``, 6 bits per entry. The whole preamble
symbol is periodic with period ``N/2``, so one full half sees the preamble's
cyclic correlation: the band-limited peak, whose first neighbours are 5 dB
down and whose other sidelobes the weighting keeps at 25 dB (``N`` = 512) and
25.7 dB (``N`` = 1024) below it. A reference shorter than the half would
see random partial sums instead, with sidelobes only about 9 dB down for 64
samples of signs.

Every candidate is measured on the same ``N/2`` samples, from ``c1 + N/2``
with ``c1`` the first candidate, so one stream of samples serves all lanes.
Lane ``i`` correlates them with the reference rotated by ``i``, which it takes
from a 96-stage shift register of reference entries. The register is loaded
whole at the start from a constant pattern for each size, and then takes one
new table entry per sample. Each antenna has
its own 96 lanes, and the buffers of all antennas are read at the same
address in the same cycle. A lane adds
two level-times-sample terms per sample, where a level of 2 is a shift, so it
only selects and adds. The samples are scaled by the strongest antenna's
``R`` to a complex RMS of about 16 and saturated to 7 bits, which keeps the
lanes at 18 bits.

.. list-table:: Fine timing widths
   :header-rows: 1

   * - Name
     - Bits
     - Reason
   * - ``FINE_SAMPLE_W``
     - 7
     - Scaled sample, saturated at about four times the RMS
   * - ``FINE_ACC_W``
     - 18
     - ``N/2`` = 512 terms of at most ``2·2·63``
   * - ``FINE_SQ_IN_W``
     - 16
     - Lane value less its two lowest bits, into a 16 x 16 square
   * - ``FINE_METRIC_W``
     - 35
     - Sum of ``re^2 + im^2`` over four antennas

A strong plateau (``|P|^2 >= R^2/2`` at its peak, an SNR above about 4 dB)
gets the 96 candidates ``c0 - 64`` to ``c0 + 31``. The coarse start
follows the end of the strongest path's plateau, and the data after the
preamble moves that end by several samples. In our study ``c0`` fell 12
samples before to 21 after the strongest path, and a strong path 31 samples
after a weak first one put it up to 49 samples after the first path. The
range therefore reaches further back than forward, and it must hold the
strongest path as well: with the strongest path outside, its sidelobes are
measured against a smaller largest metric and can win. A weak plateau, whose
end moves by tens of samples either way, gets ``c0 - 48`` to ``c0 + 47``. A
second block of candidates for the weak plateau would cost another 720
cycles at ``N`` = 1024, which the 0 dB bursts cannot afford.

After the ``N/2`` samples the lanes shift out towards the last lane, one
candidate per cycle from the latest to the earliest. Each antenna squares its
last lane, and the squares of the antennas in the burst's mask are added.
Ranked in that order, a new largest metric is always the new first path, so
one pass finds the winner and no metric is kept.

The floor comes from the plateau's noise ``E - 2|P|``, which the unit also
reports as ``sync_noise``. We form it while the lanes still accumulate: the
CORDIC's magnitude of the kept ``P`` starts at the same time as the fine
timing, and the subtraction, shift and saturation follow in six steps, long before the
``N/2`` reads are done. The noise is shifted right by ``log2 N`` and by twice
the sample shift, which gives the noise of one scaled sample summed over the
antennas, and saturated to 18 bits (``FINE_FLOOR_W``). One ``ssn_mul`` takes
it times the reference's energy, ``sum |q|^2`` (807 at ``N`` = 512 and 1,788
at 1024, summed from the table at elaboration). The product is the noise in
``|lane|^2``, 16 times the floor of the metric, whose lanes lose two bits
before the square, so it is compared with the metric as it stands. The
compare is registered beside the metric one stage ahead of the ranking. The squares take two cycles,
and a candidate is ranked seven cycles after it leaves its lane. The search
takes ``N/2`` buffer reads, which wait while the autocorrelation owns the
buffer (3 of every 18 or 19 cycles), and 96 cycles of ranking. That is about
720 cycles at ``N`` = 1024 and 410 at 512. The burst start is the winning
useful start minus ``CP``, and a start outside the window makes the burst
MISSED.

Measurements
------------

.. list-table::
   :header-rows: 1

   * - Field
     - Rule
   * - ``cfo``
     - ``-angle(P)·2/N`` in 2^-24 cycles per sample, with the angle in 2^-24
       turns from an 18-stage vectoring CORDIC on the kept ``P``, rounded and
       saturated to 16 bits
   * - ``power``
     - ``R_max / L / 4096``, saturated: the mean ``|r|^2`` over the preamble's
       second half of the strongest active antenna, in units of 4096
   * - ``sync_noise``
     - ``(E - 2|P|) / (2L) / 256``, saturated and not below 0: the noise
       power per sample summed over the active antennas, in units of 256. The
       two halves differ only by noise once the CFO rotation is taken out, and
       ``E - 2|P|`` is the energy of that difference.
   * - ``scale``
     - The lowest ``S`` bits set, with ``S`` the smallest value from 0 to
       ``log2 N`` for which ``R_max <= 840·2^(15+2S)``

The scale rule comes from the FFT output level. A data symbol with mean sample
power ``p`` gives bins of mean power ``p·N^2/Nu`` without scaling, and ``S``
halving stages divide that by ``4^S``. A bin RMS of 8192, 12 dB below full
scale, leaves room for the peaks of the QAM constellation and of the channel.
The condition ``p·N^2/Nu <= 2^26·4^S`` with ``p = R_max/L`` becomes
``R_max <= 840·2^(15+2S)`` for both sizes. For example, samples of RMS 2000 at
``N`` = 1024 give ``R_max`` = 2.05·10^9, so ``S`` = 4 and ``scale`` = 0x00F.

Decision time
-------------

The run ends about ``L/8 + 32`` samples after the end of the strongest path's
preamble, so a strong second path 31 samples late adds about 580 cycles.
Fine timing then takes about 720 cycles at ``N`` = 1024 and 410 at 512, and
the results seven more. The table gives the longest time from the
preamble's last sample to the decision in the unit tests, against 4,000
cycles.

.. list-table::
   :header-rows: 1

   * - Build
     - One-path streams (0 dB bursts the longest)
     - Two-path streams
   * - One antenna
     - 3,186 (seeds 1, 2), 3,384 (seeds 3 to 12)
     - 3,316 (seeds 1, 2), 3,459 (seeds 3 to 6)
   * - Two antennas
     - 2,933 (seeds 1 to 3)
     - 3,457 (seeds 1, 2), 3,424 (seeds 3 to 6)
   * - Four antennas
     - 3,033 (seeds 1, 2), 3,045 (seeds 3 to 8)
     - 3,370 (seeds 1, 2)

The seeds beyond the listed tests were run once in one simulator, before the
inputs were registered and the lane terms and window check were staged, which
add two or three cycles, and before the multipliers took two cycles, which
added 3 to 11 cycles in the listed tests.

Synthesized alone at the slow ASAP7 corner (``make synth-units``, RVT cells,
buffers as RAM macros, two antennas, RTL of commit ``99a248d``), the unit has
98,230 cells, 20,612 um^2 and 19,153 flops. The largest part is the fine
timing's 192 lanes (96 per antenna, two 18-bit sums each, about 6,900
flops). The synthesis estimate leaves 70 ps of the
1,739 ps period on the worst path between registers and 400 ps on the paths
from the ports. The worst paths are the first stage of ``ssn_mul`` on the
detection's 18 x 18 squares and on the autocorrelation's 16 x 16 products,
each a partial product of one operand with half of the other, and the 33-bit
sums behind the products.

Limits
------

* On the plateau ``|P|/R`` tends to ``s/(1+s)`` at SNR ``s``, so the default
  threshold (``T`` = 0.5) detects from about 3.8 dB. Detection at 0 dB needs
  ``DETECT.THRESHOLD`` at or below 0x3000.
* The CFO estimate uses the two halves of the preamble, with a standard
  deviation of about ``sqrt((1/s + 1/(2s^2)) / (π^2·L·A))`` subcarriers for
  ``A`` antennas. At
  ``N`` = 512, one antenna and 10 dB that is 0.006 subcarrier, above the
  0.005 of the interface specification. The tests allow 0.005 or four
  standard deviations, whichever is larger.
* At 0 dB on one antenna the falling edge moves by tens of samples, and the
  largest of the metric's noise values stands only about 17 dB below the peak
  at ``N`` = 512, 4 dB beyond the 13 dB rule. The floor term keeps those
  values out. In the study 1 of 120 such bursts was placed 48 samples early
  (``N`` = 1024, prefix 1/4), against 3 of 120 placed 19 to 98 samples early
  by the 13 dB rule alone.
* A first path more than 13 dB below the strongest is not taken, and at low
  SNR neither is one less than 12 dB above the metric's noise floor, so a
  first path 10 dB down clears the floor with 3 dB to spare only from about
  4 dB SNR at ``N`` = 512 and 1 dB at 1024 (computed). One that leads the
  strongest by more than about 40 samples can fall outside the candidates.
  On a weak plateau the candidates reach only 48 samples before ``c0``. The start is then placed on a later path, and every FFT
  window holds the lead minus ``BACKOFF`` samples of the first path's next
  symbol.
* A preamble that starts before the window but whose plateau reaches into it
  opens the run and is then rejected as MISSED. A later preamble in the same
  window is not searched for.

Verification
------------

``dv/sync`` builds preamble waveforms from the interface specification in
NumPy (both sizes, CFO, noise, two-path channels) with the expected start,
CFO, scale, power and noise, and drives them at 575/30.72 cycles per sample
while playing ``ssn_ctl`` and the feeders. The start expected on a two-path
channel is the first path's, taken from the generator. The unit tests run on
the builds with one, two and four antennas, in both simulators.

.. list-table::
   :header-rows: 1

   * - Stream
     - Bursts
   * - ``sync_1ant``, ``sync_2ant``, ``sync_4ant``
     - A preamble at the window's first sample (+0.45 subcarrier, all
       antennas) and at its last sample (-0.45 subcarrier, one antenna),
       MISSED with a preamble just after the window, COEF_MISSING, an aborted
       descriptor, LATE, two paths 5 samples apart on the odd antenna with
       prefix 1/4, two paths 15 samples apart with the later one 0.9 dB
       stronger, 0 dB per antenna with ``DETECT.THRESHOLD`` at 0x3000, a kill
       during a search, and a reset during a search followed by a descriptor
       and a sample in the first cycle after it
   * - ``sync_mp_1ant``, ``sync_mp_2ant``, ``sync_mp_4ant``
     - Paths at 0 and 31 samples at 20 dB, the first 10 dB weaker, the second
       10 dB weaker, and both equal, at ``N`` = 512 and 1024 and prefixes 1/16
       and 1/4 (12 bursts)

Every burst with a start checks the start within the bound of the interface
specification (±2 samples), CFO, scale, power, noise, the schedule's last
sample and the decision time of 4,000 cycles. The bound checker
``ssn_sync_chk`` asserts the handshakes, single bind and schedule pulses, one
schedule pulse per decision, that a burst without data carries no start
and that the noise floor reaches the fine timing within 64 cycles of its
start, long before the ranking.

``dv/sync/fine_payload.py`` decodes 0 dB bursts with a rate 1/5 QPSK codeword
in the model's fixed-point receiver at the start that the rule gives and at the
true start (see the Status page for its figures).

``dv/sync/fine_study.py`` is the floating-point study of the fine timing rule
(the reference's sidelobes, and the timing error on one- and two-path channels
with fractional delays, both sizes, prefixes 1/16 and 1/4, one to four
antennas, 0 to 20 dB, 30 bursts each). It is not part of the unit tests and
takes about five minutes. In its last run, with the floor term, every burst above 0 dB stayed
within 0 to +1 sample, and none of 60 bursts on the two-path Rayleigh
channel of 0 and -3 dB at 28 dB was placed on the second path. It also
reports a first path 10 dB weaker at 2 and 4 dB on one antenna, which the
bound does not cover. At 2 dB the start went to the second path in 3 of 30
bursts at ``N`` = 512 (1 without the floor term, ``--floor 0``) and in 2 of 30
at 1024 (2 without), at 4 dB in none at 512 and in 1 of 30 at 1024 (1
without). It exits non-zero when a sidelobe beyond one sample stands less than
24.9 dB below the peak or a timing error above 0 dB leaves ±2 samples.
