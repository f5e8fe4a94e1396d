Status
======

Every unit is built at its final microarchitecture and passes its own tests in
both simulators. The top level connects all eleven units, and the requirements'
QPSK burst (Z=96, one codeword, nsym=6) goes from the sample ports to the
payload stream with the payload, CRC flags and completion fields that the
reference model expects. What is measured, and what is not done yet, is listed
below. Every figure names the make target that measured it.

Measured
--------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Measured by
   * - Sample port to FFT input
     - about 40 cycles
     - 26 to 27 cycles
     - ``make test`` (``ingress_2ant``)
   * - Preamble decision after its last sample
     - 4,000 cycles
     - 1,400 to 3,650 cycles
     - ``make test`` (``sync_*``)
   * - Symbol in the ring after its last windowed sample, N=1024, two antennas
     - 2·N + 100 from the port, about 2·N + 60 from the feeder
     - 2,085 cycles
     - ``make test`` (``fft``, seeds 2 and 5)
   * - Pilot estimates and phase terms after the symbol's last bin
     - 150 cycles
     - 128 cycles (93 at 512 points)
     - ``make test`` (``pilot_*``)
   * - Channel estimator pass, 840 carriers
     - 450 cycles
     - 445 cycles
     - ``make test`` (``chest_head``)
   * - Decoder iteration at 42 layers
     - under 400 cycles
     - 353 cycles
     - ``make test`` (``ldpc_*``)
   * - Equalizer EVM against floating point, 30 dB SNR, two-path Rayleigh
     - within 0.5 dB
     - within 0.01 dB (unit level)
     - ``make test`` (``eq_ant2``)
   * - Last sample to completion, QPSK, Z=96, one codeword
     - not bounded at this format
     - about 3,550 cycles
     - ``make test`` (``top_qpsk``)
   * - Last sample to completion, 256-QAM, Z=384, four codewords, cap 10
     - 12,000 cycles
     - 2,719 cycles (codewords converge after 2 iterations at 35 dB)
     - ``make test`` (``top_b2b_max``)
   * - LLRs of symbol n after the last sample of symbol n+3
     - 3,000 cycles
     - 2,712 cycles at 256-QAM, Z=384
     - ``make test`` (``top_b2b_max``)

Top-level tests
---------------

``top_qpsk`` (two seeds), ``top_qam64``, ``top_back_to_back``,
``top_b2b_max``, ``top_missed`` and ``top_reset`` pass in both simulators:
payload bytes, ``tuser``, sequence, status, flags, CRC and codeword counts
match the model exactly, and the worst LLR latency is 2,713 cycles against
3,000. ``top_b2b_max`` runs two bursts at the largest format one symbol apart
without a lost sample. ``top_rayleigh`` fails (below).

Known issues
------------

Each line is one open item and its reason.

* ``top_rayleigh`` fails in both simulators. On its two-path channel (paths
  at 0 and 31 samples) the first path is 7.3 dB weaker than the second at the
  fine-timing correlator, so timing locks on the second path, about 31 samples
  late. The SNR then reads 8 dB instead of 28 dB and symbol 0's LLRs leave
  3,292 cycles after symbol 3 ends. The payload still decodes. Fine timing
  takes the earliest path within 3 dB of the strongest, because the 64-sample
  sign reference has sidelobes only about 9 dB down. A longer reference would
  allow a wider margin. The test stays in the list as a known failure.

* The completion bound at the largest format is measured only with codewords
  that converge after two iterations. No top-level test yet forces all 10
  iterations at Z=384 and 256-QAM, which is the case the 12,000-cycle budget
  is sized for.
* The top-level latency check of 17 codewords at Z=48 on the 384-lane build,
  where the short group must go first, and of the smallest codewords at
  256-QAM with iteration cap 16, is not written yet. The group order is checked
  in the deinterleaver's own tests.
* The EVM target (within 0.5 dB of the floating-point model at 30 dB SNR on a
  two-path Rayleigh channel) is measured per unit only, not through the whole
  chain.
* The frame error rate comparison (2,000 frames per point at QPSK rate 1/5 and
  256-QAM rate 2/3) has not been run. The model's ``fer.py`` can run it.
* The four-antenna build, the 96- and 192-lane builds and LLR_W 5 and 7 are
  not run at the top level yet (only in the unit tests and in lint).
* ``make coverage`` does not exist yet, so line and branch coverage is not
  measured.
* ``make synth`` and ``make pnr`` do not exist yet. Per-unit synthesis
  estimates at the slow corner met 1,739 ps with 0 to 92 ps to spare, and the
  equalizer missed by up to 22 ps in some runs at default effort. Nothing has
  been placed and routed.
* Of the 30 mutants, 24 are killed by their tests, 2 are proved equivalent
  with eqy (13, 19) and 2 are waived with reasons (10, 12). The equivalence
  runs for 17 and 27 (loops that write past the end of an array) did not
  finish. These two are listed in ``dv/mutants/open.txt`` and do not fail
  ``make mutants``.
* The column pool ownership proof is not finished: its harness is in
  ``formal/deint_pool`` and it is not part of ``make formal``.
* A wrong channel LLR at full confidence on a degree-one parity column cannot
  be corrected, because check messages reach at most ``2^(LLR_W-1) - 2``. Such
  a codeword runs to its iteration cap with ``converged`` low, although its
  payload is usually right.
* At 0 dB on one antenna the preamble was reported missed for 1 of 40 sweep
  seeds in the sync unit's own sweep.
* A preamble that starts before the window but whose plateau reaches into it
  gives ``MISSED``, and a later preamble in the same window is not searched.
* The decoder keeps one APP memory, so loading the next group overlaps only the
  previous group's output, not its decode (about 78 cycles per group).
* Several units hold wide pipelines or buffers in flops above the team's
  1,000-bit guide (deint row buffers, ingress feeder FIFOs, decoder output
  queue), and the FFT and chest pipelines stall on one wide enable, which is a
  layout risk.
* A data stream that ends before a burst's last codeword without a kill sends
  an empty group (``group_cw = 0``) to the decoder, which is decoded as a
  group of no codewords. This path is not tested.
