Pilot estimator (ssn_pilot)
===========================

``ssn_pilot`` turns the FFT's preamble and pilot bins into corrected pilot
estimates on the channel grid and measures, once per data symbol, the common
phase error (cpe) and the sampling-offset phase slope. The grid has one point
every third carrier (grid point ``g`` is carrier ``3g``). Its output feeds
``ssn_chest``, which assumes that all pilots it receives share one phase
reference.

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
   * - ``fft_pilot_valid_i``, ``fft_pilot_ready_o``, ``fft_pilot_beat_i``
     - in, out, in
     - Bins from the FFT (``ssn_bin_t``)
   * - ``pilot_chest_valid_o``, ``pilot_chest_ready_i``, ``pilot_chest_beat_o``
     - out, in, out
     - Estimates of every antenna per grid point and phase terms to the chest
       (``ssn_pilot_t``)
   * - ``ctl_kill_i``
     - in
     - Kill bit per sequence number (``SEQ_N`` bits)

The only parameter is ``NANT``. Bins of one antenna must arrive in ascending
carrier order within a symbol. Antennas may be interleaved in any way.

Preamble reference
------------------

The preamble occupies the even bins with values ``±1±j``, so the least-squares
estimate of an even bin is ``LS = Y·conj(X)/2``. A grid point on an even bin
takes that value. A grid point on an odd bin takes the mean of the even bins on
either side, except the grid point on bin +1, which takes bin +2 alone because
bin 0 carries nothing. The result ``P(g)`` is written for every active antenna
into the reference RAM (one ``ssn_ram_1p`` of 280 words per antenna) as the
pair ``{P(g), S(g)}`` with ``S(g) = P(g)``.

Phase terms
-----------

Each data symbol ``n`` has pilots on the grid points ``g`` with
``g mod 4 = n mod 4`` (70 per antenna at 1024 points). For each of them we
form, on arrival:

#. ``LS = Y·p`` with the BPSK pilot ``p``.
#. The reference ``R = (P + S)/2``.
#. ``z = LS·conj(R)``, derotated by the previous symbol's slope ``s'``:
   ``z' = z·exp(-j·s'·bin)``.
#. Three sums over all pilots and active antennas: ``L`` over the bins below
   DC, ``U`` over the bins above DC, and the first moment ``M = Σ z'·bin``.

After the symbol's last pilot the unit computes, with the angles in turns:

* ``step = angle(U·conj(L)) / (Nu/2)``, the slope left over after the
  derotation, from the angle between the two half bands, whose centres lie
  ``Nu/2`` bins apart.
* ``slope = s' + round(step/2)``. Only half of the step is taken, because the
  half-band estimate is scaled by how the channel weights the two halves, a
  factor that can come close to two on a frequency-selective channel.
* ``cpe = angle(L + U - j·2π·d·M)`` with ``d = slope - s'``, so that the cpe
  belongs to the slope actually applied.

The corrected estimates are ``c = LS·exp(-j·2π·(cpe·2^-16 + slope·2^-22·bin))``
(cpe in 2^-16 turns, slope in 2^-22 turns per bin, both signed 16 bits). They
leave one grid point per cycle, upwards, with the estimates of every active
antenna side by side in ``iq[ant]`` (zero for the other antennas), followed by
a SYM beat carrying cpe and slope. Each antenna has its own correcting CORDIC.
As a grid point leaves, the running reference of every active antenna is
updated, ``S = (S + c)/2``, while ``P`` is kept.

Why the reference is shared
---------------------------

A carrier has a pilot only every fourth symbol, so a reference built only from
each carrier's previous pilot splits the grid into four chains, each tied to
its own noisy pilots. Their phases then wander apart, and the frequency filter
combines grid points with unrelated phases. Here the phase terms of every
symbol are measured against ``R``, which always holds half of the preamble
reference. A phase error ``w`` in one symbol moves ``S`` of that chain by
``w/2``, and the next measurement on that chain sees only half of ``S``, so
each chain's offset decays by a factor of 3/4 per update instead of
accumulating. The running half keeps ``R`` close to the current channel when
the channel changes during the burst.

The drift test (``pilot_drift``) runs 14 symbols on two antennas at -6 dB per
antenna with Doppler. It checks that the phase of ``Σ c·conj(H)`` per symbol
(``H`` the true channel) stays within 0.8 rad, and varies by less than 1 rad
over any four consecutive symbols. It also checks the same quantity against the
NumPy model within 0.1 rad. Over twelve seeds the model gives a mean square
band-edge error of 0.03 to 0.21 rad², where the previous-pilot rule gives 1.9 to
4.7 rad².

Fixed point
-----------

Correlations are shifted into 20 bits by ``2·msb(peak) - 15``, where ``peak``
is the largest preamble estimate component of the burst. The three sums are
normalised before the vectoring CORDICs (16 iterations, angles in 2^-20
turns). The vectoring CORDICs take one iteration per stage, because each
iteration's direction is the sign of the previous iteration's sum, and two of
them in one cycle missed the clock in synthesis. The rotating CORDICs take two
iterations per stage, because their directions come from the angle alone.
Their angle runs one stage ahead of ``x`` and ``y``, and each stage takes its
two directions from flops. With the directions worked out from the angle in
the same cycle as the sums, the derotation missed the clock by 102 ps when the
whole design was timed together, although the unit alone met it. The latency
is the same either way. The rotation that corrects the estimates works with
two guard bits, so its error stays below one LSB.

Timing
------

After the FFT's SYM beat the unit waits until the arrival pipeline is empty
(at most 16 cycles after the last pilot), computes the phase terms in
``ssn_pilot_phase`` (about 44 cycles, two vectoring CORDICs of 17 stages in
series), fills the 13-stage output pipeline and sends one grid point per
cycle. The number of output beats is the number of pilots per antenna (70 at
1024 points, 35 at 512), whatever the number of antennas. With the SYM beat
right behind the last pilot, the unit's SYM beat leaves 144 cycles after the
FFT's at 1024 points, against a budget of 150. Bins from the FFT pass a
two-entry register slice (``ssn_pipe``) on entry, which accounts for one of
these cycles, so the preamble and pilot arithmetic starts from flops. The kill
bits are registered on entry as well. The estimator holds the slice from a
data SYM beat until the unit's own SYM beat has been taken, and
``fft_pilot_ready_o`` falls once the slice is full.

Every product of two variables goes through the shared two-stage multiplier
``ssn_mul``, and each sum behind one starts from its output flops. The
arrival pipeline has these stages before the derotating CORDIC:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - ``LS = Y·p``, grid point and bin of the carrier, reference RAM read
   * - 2
     - Reference word of the pilot's antenna, ``R = (P + S)/2``
   * - 3
     - Pilot buffer write, ``LS`` and ``R`` into the four correlation
       multipliers
   * - 4, 5
     - Correlation products, with the turn ``s'·bin`` from a multiplier
       started in stage 1 riding alongside as an angle
   * - 6
     - ``z = LS·conj(R)``, shifted and saturated into 20 bits

Two rearrangements keep the multipliers' second stage off the latency of the
phase terms and of the output. The first moment is multiplied by the
constant ``2π·2^-22`` while the vectoring CORDICs run, so once the slope step
is known only the product by the step is left, and the corrected sum is
formed two cycles after the step. In the output, the turn ``slope·bin`` of each grid
point is started one grid point ahead of its buffer read. Its multiplier runs
freely while the phase terms are worked out, which puts the first grid
point's turn in place, and moves with the output pipeline after that.

The antennas share a beat because the phase terms need every pilot of the
symbol before the first estimate can be corrected, so the output cannot
overlap the arrival. With one antenna per beat each extra antenna would add 70
cycles, about 200 in all at two antennas.

Burst handling
--------------

HDR and TRL beats pass through. A header clears the slope and the sums. When
the burst's kill bit is set, the unit accepts and drops its bins. Every data
SYM beat is still forwarded, because it hands a ring slot to the equalizer and
the chest must run one pass for it. Such a SYM beat leaves, without estimates
and with meaningless phase terms, once the pilots already in the arrival
pipeline have drained. A symbol whose SYM beat arrived before the kill is
finished as usual.

Verification
------------

``tb_pilot`` drives bins from ``gen_pilot.py``, whose model
``pilot_model.py`` implements the rule above in floating point. The testbench
checks every estimate, cpe and slope against the model, the cpe and slope
against the phase that was applied (high SNR), the chain phase errors, a reset
in the middle of a symbol's output followed by the same burst again, the beat
order, and a SYM beat for every symbol of a killed burst. On every symbol it
checks the SYM latency against 150 cycles, counted from the FFT's SYM beat and
less the cycles in which the output was held by back-pressure. The checker
``ssn_pilot_chk`` asserts at every trailer that as many SYM beats left as data
SYM beats came in. Model and design round differently and the running
reference carries those differences forward, so the tolerances on cpe and
slope grow by a few codes per symbol. The slope tolerance against the applied
phase includes the lag of the half-step loop, which is up to about twice the
slope change per symbol.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``pilot_clean``, ``pilot_clean_bp``
     - Three bursts at 30 dB (1024 points on two antennas, a kill after
       symbol 2, 512 points on one antenna), reset after symbol 3 and a replay
   * - ``pilot_kill``
     - A kill half way through the pilots of symbol 4 of 8, then a burst on
       one antenna, random back-pressure
   * - ``pilot_drift``
     - 14 symbols at -6 dB per antenna with Doppler, checked as described
       in the section on the shared reference
   * - ``pilot_slope``
     - A steep sampling-offset ramp (0.8 to 1 mrad per bin and symbol) at
       40 dB on two antennas, 14 symbols at 1024 points and 12 at 512, with
       random back-pressure. The slope ends near 8000 codes. Cpe must match
       the model within 6 codes plus 1 per symbol and the slope within 2
       codes, so a carrier given the wrong bin fails the estimate and phase
       checks
