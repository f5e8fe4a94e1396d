Status
======

Every unit is built at its final microarchitecture and passes its own tests in
both simulators. The top level connects all eleven units, and bursts at every
format go from the sample ports to the payload stream with the payload, CRC
flags and completion fields that the reference model expects. What is
measured, and what is not done yet, is listed below. Every figure names the
make target that measured it.

Measured
--------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Measured by
   * - LLRs of symbol n after the last sample of symbol n+3
     - 3,000 cycles
     - 2,713 to 2,730 cycles on two antennas at every format, 2,852 on four
       antennas, 1,618 on one
     - ``make test`` (every top-level test; ``top_nant4``, ``top_nant1``)
   * - Last sample to completion, 256-QAM, Z=384, four 18,432-bit codewords,
       every one of 10 iterations run
     - 12,000 cycles
     - 6,320 to 6,347 cycles
     - ``make test`` (``dec_worst_z384``, seeds 2 and 3 in the long tier)
   * - Last sample to completion, 17 codewords at Z=48, E=2,400, every
       iteration run
     - 12,000 cycles
     - 6,278 to 6,533 cycles
     - ``make test`` (``dec_worst_z48``)
   * - Post-equalization EVM against the floating-point receiver, 30 dB, two-path
       Rayleigh
     - within 0.5 dB
     - 0.11 dB at QPSK (-28.31 against -28.42 dB), 0.08 dB at 256-QAM rate 2/3
     - ``make test`` (``top_evm``, ``top_qam256_rayleigh``)
   * - Decoder frame error rate against floating-point layered offset min-sum
       at FER 1e-2, 2,000 frames per point
     - within 0.2 dB
     - 0.10 dB at QPSK rate 1/5 (-2.91 against -3.01 dB), 0.04 dB at 256-QAM rate
       2/3 (19.41 against 19.37 dB), both on Z=96, ``kb``=10, ``LLR_W`` 6
     - ``make fer``
   * - Decoder iteration at 42 layers
     - under 400 cycles
     - 353 cycles at ``LLR_W`` 5, 6 and 7
     - ``make test`` (``ldpc_*``)
   * - Preamble decision after its last sample
     - 4,000 cycles
     - up to 3,459 cycles (one antenna), 3,443 (two), 3,364 (four)
     - ``make test`` (``sync_*``)
   * - Sample port to FFT input
     - about 40 cycles
     - 26 to 27 cycles
     - ``make test`` (``ingress_2ant``)
   * - Symbol in the ring after its last windowed sample, N=1024, two antennas
     - 2·N + 100
     - 2,085 cycles
     - ``make test`` (``fft``)
   * - Pilot estimates and phase terms after the symbol's last bin
     - 150 cycles
     - 144 cycles
     - ``make test`` (``pilot_*``)
   * - Channel estimator pass, 840 carriers
     - 450 cycles
     - 446 cycles
     - ``make test`` (``chest_head``)
   * - Back-to-back bursts one symbol apart at 256-QAM, Z=384
     - no sample dropped
     - no overrun, both bursts exact
     - ``make test`` (``top_b2b_max``)
   * - Worst slack at the ASAP7 slow corner, 575 MHz, default build
     - 0 ps or more
     - -115 ps (pilot unit, rotating CORDIC)
     - ``make synth``

The synthesis table per unit, the constraints and the paths that synthesis
forced to change are on the Synthesis page.

Known issues
------------

Each line is one open item and its reason. Tests that fail today are listed in
``dv/known_failures.txt`` with the same reasons and do not fail ``make test``.

* The default build misses 575 MHz in synthesis by 115 ps. The worst path
  is in the pilot unit's rotating CORDIC (two iterations per stage), and the
  equalizer's four-operand sum (-3.6 ps), the deinterleaver's pick path
  (-2.8 ps) and the controller's timeout deadline (-0.3 ps) fail inside their
  units. Two rounds of path fixes (five paths in the equalizer, the
  estimator and the deinterleaver, then the pilot's vectoring CORDIC and the
  estimator's adders) did not close it, so the miss stays listed with its best
  figure. Slacks are the
  synthesis estimate, not routed timing.
* ``make pnr`` and ``make coverage`` do not exist yet, so nothing has been
  placed and routed, no routed netlist has been proved equal to the RTL, and
  line and branch coverage is not measured. The covergroups are sampled and
  each top-level run prints its hits, but hits are not merged across runs and
  a missed bin fails nothing.
* The SNR report divides the pilot residual by its noise gain, which removes
  the bias above the true SNR that the plain residual shows with delay-window
  sets (up to 3 dB on the model's scenarios, about 9 dB at 512 points with
  prefix 1/4). The residual still holds the channel estimator's own
  error, so the report reads 1.0 to 7.2 dB below the true SNR where that error
  is not small against the noise (two-path Rayleigh at 30 dB, prefix 1/4 at
  20 dB, 300 Hz Doppler with causal sets at 25 dB), and
  ``model_snr_accuracy`` fails on 7 of its 21 scenarios.
* Fine timing takes an earliest path only when it lies within 13 dB of the
  strongest and no more than about 40 samples ahead of it. At 0 dB on one
  antenna 3 of 120 bursts in the fine-timing study were placed 19 to 98
  samples early. The new fine timing needs 96 correlator lanes per antenna, so
  ``ssn_sync`` grew from about 49,000 to 83,000 cells at two antennas.
* Storage above the team's 1,000-bit flop guide is still in flops: the
  deinterleaver's row buffers (2,304 flops each, up to eight rows written in
  one cycle), the ingress feeder FIFO (1,760) and the decoder's output and job
  queues (1,368 each). The FFT's pipeline-wide stall enable reaches about
  5,500 register pins and meets the clock by 61 ps in synthesis, which is thin
  for layout.
* The 5-bit decoder build is the weakest: in the bit-exact model at QPSK rate
  1/5 it fails 1.2 % of frames at -2.8 dB where floating-point offset min-sum
  fails 0.1 %. The frame error rate run covers only the default ``LLR_W`` of 6.
* Filler columns are loaded at ``+(2^(LLR_W-1)-1)``, below the largest check
  message, so in principle a check message can overrule a known filler bit.
  No test shows it.
* On a 64-QAM burst at 30 dB (``top_qam64``, seed 1) a codeword whose hard
  decisions and CRC are right can run to its iteration cap with ``converged``
  low when its LLRs are strongly saturated. The model's decoder does the same
  within 1.5 dB of LLR scale, so the testbench leaves that bit unchecked where
  the model's answer depends on the scale.
* The column pool ownership proof is not finished: its harness is in
  ``formal/deint_pool`` and it is not part of ``make formal``.
* Of the 30 mutants, 24 are killed, 2 are proved equivalent with eqy and 2 are
  waived with reasons. The equivalence runs for 17 and 27 (loops that write
  past the end of an array) did not finish, and they stay open.
* The random regression's long seeds (``make regress``, 36 runs in both
  simulators) have not been run in full. The first seed of every build and all
  four seeds of the four-antenna and ``DESC_DEPTH`` 32 builds pass in the
  simulator. Iteration caps 1 to 3 are not drawn, and ``ERROR.FULL`` is never
  reached at the top level because the first descriptor is taken at once.
* Eight top-level tests that need a Verilator build of their own or a long
  Verilator run (``top_nant1``, ``top_nant4``, ``build_lanes96_llr5``,
  ``top_corners``, three ``top_ctl_`` tests and ``rand_late_window``) run in
  the simulator only in CI and in Verilator in the long tier.
* The top-level testbench does not predict the record of a burst ended by the
  TIMEOUT register from the register value, so the timeout tests check the
  records against the specification's rules in the control testbench's own
  scoreboard.
* A preamble that starts before the window but whose plateau reaches into it
  gives ``MISSED``, and a later preamble in the same window is not searched.
* The decoder keeps one APP memory, so loading the next group overlaps only the
  previous group's output, not its decode (about 78 cycles per group).
* ``.ci/run`` was not timed as a whole on an idle machine. Its parts, timed
  while other jobs shared the machine, took 28.6 minutes for ``make test``
  (before the eight Verilator runs above moved to the long tier, which saves
  about 47 of its 171 CPU-minutes), 11 for lint and elaboration, 4 for the
  proofs and 15 (47 CPU-minutes) for the mutants, so it may run past the half-hour aim.
