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
     - 2,713 to 2,730 cycles on two antennas at every format, 2,869 on four
       antennas, 1,635 on one
     - ``make test`` (every top-level test; ``top_nant4``, ``top_nant1``)
   * - Last sample to completion, 256-QAM, Z=384, four 18,432-bit codewords,
       every one of 10 iterations run
     - 12,000 cycles
     - 6,320 to 6,352 cycles
     - ``make test`` (``dec_worst_z384``, seeds 2 and 3 in the long tier)
   * - Last sample to completion, 17 codewords at Z=48, E=2,400, every
       iteration run
     - 12,000 cycles
     - 6,278 to 6,533 cycles
     - ``make test`` (``dec_worst_z48``)
   * - Post-equalization EVM against the floating-point receiver, 30 dB, two-path
       Rayleigh
     - within 0.5 dB
     - 0.10 dB at QPSK (-28.38 against -28.48 dB), 0.08 dB at 256-QAM rate 2/3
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
     - -99 ps for the whole design (every unit meets the clock alone)
     - ``make synth``

The synthesis table per unit, the constraints and the paths that synthesis
forced to change are on the Synthesis page.

Known issues
------------

Each line is one open item and its reason. Tests that fail today are listed in
``dv/known_failures.txt`` with the same reasons and do not fail ``make test``.

* The default build misses 575 MHz in synthesis by 99 ps for the whole design,
  although every unit meets the clock on its own paths. Timed together, the
  units get longer wires and less repair, and each of the last three rounds of
  path fixes only moved the latest path to another unit at about the same
  figure (pilot CORDIC, equalizer rotation, equalizer reciprocal, now the sync
  unit's autocorrelation product). The miss stays listed with its best figure,
  -93 ps before the SNR correction and -99 ps on the design as it stands.
  Slacks are the synthesis estimate, not routed timing.
* ``make pnr`` does not exist yet, so nothing has been placed and routed and no
  routed netlist has been proved equal to the RTL.
* The pilot-residual SNR now divides by each symbol's noise gain, which
  removed the bias of 1 to 9 dB above the true SNR. The residual still holds
  the channel estimator's own error, which the correction enlarges, so the
  report reads 1.0 to 7.2 dB below the true SNR where that error is not small
  against the noise (two-path Rayleigh at 30 dB, prefix 1/4 at 20 dB, 300 Hz
  Doppler with causal sets at 25 dB). ``model_snr_accuracy`` fails on the same 7
  of its 23 scenarios (``late`` and ``drop`` joined and pass), against 17 of
  21 before the correction.
* Line and branch coverage (``make coverage``) is measured on the unit
  testbenches alone, because an instrumented top-level model takes more than
  three times as long to build. The whole RTL is at 92.9 % of lines and 97.2 %
  of branches, but ``ssn_ingress`` (75.0 % of lines), ``ssn_sync`` (80.5 %) and
  ``ssn_out`` (88.1 %) are below 90 %, partly because elaboration-time
  functions count as lines that never run, and ``rtl/top`` is not measured.
  Every cover bin of the test plan is now reached by a CI test: the last five
  (three antennas of four, Z=192 with ``kb`` 6, Z=48 with ``kb`` 9, ``LATE``
  and ``DROP``) by ``top_nant4_ant3``, ``dec_lift_cross``, ``top_late`` and
  ``top_drop``, as their hit lines show in both simulators. No full ``make
  test`` and ``make coverage`` pass has been run since they were added.
* Fine timing takes an earliest path only when it lies within 13 dB of the
  strongest and no more than about 40 samples ahead of it. At 0 dB on one
  antenna 3 of 120 bursts in the fine-timing study were placed 19 to 98
  samples early. The new fine timing needs 96 correlator lanes per antenna, so
  ``ssn_sync`` grew from about 49,000 to 83,000 cells at two antennas.
* The deinterleaver's assembly and pending-chunk arrays (2,304 flops each) and
  the decoder's two-entry output queue (1,368) stay in flops, for the reasons
  on the Synthesis page. The FFT's margins are now on arithmetic paths, +1.7 ps
  on a twiddle multiply when the unit is synthesized alone, which is thin for
  layout.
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
  the model's answer depends on the scale. For the same reason, codewords under
  an iteration cap of 1 to 3 are checked for framing and ``converged`` only
  where the model's count depends on the scale.
* The column pool ownership proof is bounded at 16 cycles. Its k-induction did
  not finish, and the proof leaves out the rows' column arithmetic, which
  only the unit tests check.
* Of the 30 mutants, 27 are killed or proved equivalent and 2 are waived with
  reasons. Mutant 27 (an extra loop pass that writes past the end of a 12-tap
  array) stays open, because no equivalence run on ``ssn_chest_ant`` has
  finished. Mutants 4 and 22 left the table when their lines were rewritten,
  and 31 and 32 were drawn in their place.
* The long random seeds (``make regress``) ran in full in the simulator only:
  35 of 36 passed, and the one failure was a testbench rule on bursts aborted
  before their preamble decision, since corrected and passing. The Verilator
  half (``python3 dv/run.py --tier long --filter '^rand_long_' --sim
  verilator``) has run 16 of its 36 seeds, and all 16 passed: every seed of
  ``rand_long_default``, ``rand_long_ant1``, ``rand_long_ant4`` and
  ``rand_long_lanes96``. The ``lanes192``, ``llr5``, ``llr7``, ``depth4`` and
  ``depth32`` lines have not run in Verilator, because their builds did not
  fit in the time on a loaded machine.
* Eight top-level tests that need a Verilator build of their own or a long
  Verilator run (``top_nant1``, ``top_nant4``, ``build_lanes96_llr5``,
  ``top_corners``, three ``top_ctl_`` tests and ``rand_late_window``) run in
  the simulator only in CI and in Verilator in the long tier, as does
  ``top_nant4_ant3``. All nine passed once in Verilator with their
  ``_verilator`` lines (``python3 dv/run.py --tier long``).
* A preamble that starts before the window but whose plateau reaches into it
  gives ``MISSED``, and a later preamble in the same window is not searched.
* The decoder keeps one APP memory, so loading the next group overlaps only the
  previous group's output, not its decode (about 78 cycles per group).
* ``.ci/run`` took 40 minutes on an 8-core machine, with only one
  equivalence job beside it in its first minutes, over the half-hour aim: lint 1.1, elaboration 0.1, ``make test``
  34.3 (198 CPU-minutes, 111 of them in Verilator builds), coverage 0.1 and
  the mutants 4.4, with the proofs beside the tests. The tail of that
  ``make test`` was one compiler job of the 384-lane decoder's coverage
  build, which now builds without coverage. The run after that change has
  not been timed.
