Status
======

Every unit is built at its final microarchitecture and passes its own tests in
both simulators. The top level connects all eleven units, and bursts at every
format go from the sample ports to the payload stream with the payload, CRC
flags and completion fields that the reference model expects. What is
measured, and what is not done yet, is listed below. Every figure in the table
names the make target that measured it. A few figures in the known issues come
from runs by hand and name no target.

Measured
--------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Measured by
   * - LLRs of data symbol n leave the demapper after the last sample of data
       symbol n+3 of the same burst
     - within 3,000 cycles (specification)
     - 2,751 cycles at most on two antennas at every format, 2,876 on four
       antennas, 1,642 on one, in the simulator on commit ``15d8679``, and
       1,397 at most in the four top-level runs that CI gives Verilator.
       2,737 on the 96-lane build with the smallest codewords in every
       symbol and with nine groups completed in one symbol, and on the
       192-lane build with the smallest codewords, in both simulators on
       commit ``1201f42``, and the same on trees with that RTL in
       ``build_lanes192_five_groups``, ``build_lanes96_tail`` and
       ``build_lanes96_head``
     - ``make test`` (every top-level test; ``top_nant4``, ``top_nant1``),
       ``build_lanes96_small``, ``build_lanes96_nine_groups`` and
       ``build_lanes192_small`` in the long tier
   * - Last sample to completion, 256-QAM, Z=384, four 18,432-bit codewords,
       every one of 10 iterations run
     - 12,000 cycles (specification)
     - 6,435 cycles on commit ``15d8679`` (seed 1 in the simulator, as CI
       runs it; 6,368 on commit ``7dfc09c``, before the deinterleaver's
       output queue and issue stage)
     - ``make test`` (``dec_worst_z384``)
   * - Last sample to completion, 256-QAM, Z=384, four 18-layer codewords
       (E=8,080) in the last four data symbols with a lookahead of 3, every
       one of 10 iterations run
     - 12,000 cycles (specification)
     - 11,537 cycles in the simulator on commit ``15d8679``, 11,541 in
       Verilator on commit ``1201f42``
     - ``make test`` (``dec_worst_cpl_lookahead3``)
   * - Both latency figures with soft combining on every group: a store of
       each block, then a combine of it, at Z=384 (the bursts of the two rows
       above, the second on a 16-entry build because it has 16 codewords),
       and on the 96-, 192- and 384-lane builds with grouped codewords
     - 3,000 and 12,000 cycles (specification)
     - Completion 6,357 cycles for the store and 6,355 for the combine of the
       18,432-bit codewords, 11,568 and 11,538 for the 18-layer codewords.
       LLRs at most 2,740 cycles at Z=384 and 2,773 on the lane builds, on
       commit ``a5e9501`` in the simulator
     - ``make test`` (``dec_worst_z384_soft``,
       ``dec_worst_cpl_lookahead3_soft``, ``build_lanes96_soft``,
       ``build_lanes192_soft``, ``build_lanes384_soft``)
   * - Decoder pace with every iteration run, the smallest codewords in every
       symbol
     - at least the groups per symbol time that the symbols deliver
     - 3.71 times as many at 96 lanes, 7.50 at 192, 4.20 with nine groups in
       one symbol, on commit ``1201f42``. 16.55 at 384 lanes with three
       groups in one symbol, on commit ``15d8679``
     - ``build_lanes96_small``, ``build_lanes192_small``,
       ``build_lanes96_nine_groups`` in the long tier (``+pace``), and
       ``make test`` (``dec_three_groups``)
   * - Last sample to completion, 17 codewords at Z=48, E=2,400, every
       iteration run
     - 12,000 cycles (budget, the specification's figure at Z=384)
     - 6,304 cycles on commit ``15d8679``
     - ``make test`` (``dec_worst_z48``)
   * - Post-equalization EVM against the floating-point receiver, 30 dB, two-path
       Rayleigh
     - within 0.5 dB (specification)
     - 0.10 dB at QPSK (-28.38 against -28.48 dB), 0.08 dB at 256-QAM rate 2/3
       (-28.21 against -28.29 dB), on commit ``15d8679``
     - ``make test`` (``top_evm``, ``top_qam256_rayleigh``)
   * - Decoder frame error rate against floating-point layered offset min-sum
       at FER 1e-2, 2,000 frames per point, Z=96, ``kb`` = 10
     - within 0.2 dB (specification)
     - QPSK rate 1/5 at -3.01 dB floating point: 0.19 dB at ``LLR_W`` 5
       (-2.82 dB), 0.10 dB at 6 (-2.91 dB), 0.05 dB at 7 (-2.95 dB). 256-QAM
       rate 2/3 at 19.37 dB: 0.07 dB at 5 (19.44 dB), 0.04 dB at 6
       (19.41 dB), -0.01 dB at 7 (19.35 dB). The figures are the bit-exact
       model's on every frame, and the RTL gave the model's decisions,
       iteration counts and flags on the first 200 frames of every point, on
       commit ``1201f42``, the current RTL
     - ``make fer``
   * - Decoder frame error rate with two transmissions of each frame, each
       with its own noise, stored then combined in the soft buffer, against
       floating-point layered offset min-sum on the sum of both
       transmissions' LLRs, at FER 1e-2, 2,000 frames per point, Z=96,
       ``kb`` = 10
     - within 0.2 dB (specification)
     - Missed at ``LLR_W`` 5 on QPSK. QPSK rate 1/5 at -6.03 dB floating
       point: 0.34 dB at ``LLR_W`` 5 (-5.69 dB, missed), 0.16 dB at 6
       (-5.87 dB), 0.05 dB at 7 (-5.98 dB). 256-QAM rate 2/3 at 16.81 dB:
       0.08 dB at 5, 0.04 dB at 6, 0.01 dB at 7. The gain over one
       transmission is 2.87 to 3.02 dB at QPSK and 2.53 to 2.56 dB at
       256-QAM. The RTL stored and combined in its own soft buffer and gave
       the model's decisions, iteration counts and flags on all 19,200
       combined decodes it ran (the first 200 frames of every point), on
       commit ``84da0f9``
     - ``make fer``
   * - Decoder iteration at 42 layers
     - under 400 cycles (budget)
     - 353 cycles at ``LLR_W`` 5, 6 and 7, on commit ``15d8679``
     - ``make test`` (``ldpc_*``)
   * - Preamble decision after its last sample
     - 4,000 cycles (budget)
     - up to 3,316 cycles (one antenna), 3,457 (two), 3,370 (four), on
       commit ``15d8679``
     - ``make test`` (``sync_*``)
   * - Sample port to FFT input
     - about 40 cycles (budget)
     - 27 to 28 cycles on commit ``15d8679``
     - ``make test`` (``ingress_2ant``)
   * - Symbol in the ring after its last windowed sample, N=1024, two antennas
     - 2·N + 100 (budget)
     - 2,085 cycles on commit ``15d8679``
     - ``make test`` (``fft``)
   * - Pilot estimates and phase terms after the symbol's last bin
     - 150 cycles (budget)
     - 144 cycles on commit ``15d8679``
     - ``make test`` (``pilot_*``)
   * - Channel estimator pass, 840 carriers
     - 450 cycles (budget)
     - 449 cycles on commit ``15d8679``
     - ``make test`` (``chest_head``)
   * - ``snr_db`` against the true SNR at 0, 10, 20 and 30 dB on AWGN,
       two-path Rayleigh at 50 Hz and two-path Rayleigh at 100 Hz, twelve
       four-symbol bursts on two antennas
     - within ±1 dB (specification)
     - -0.67 to +0.38 dB, within 0.05 dB of the floating-point receiver, on
       commit ``15d8679``
     - ``make test`` (``top_snr``)
   * - Floating-point SNR report against the true SNR over the 23 model
       scenarios
     - within ±1 dB (specification)
     - missed in one: 22 within 0.83 dB, ``doppler_sfo`` (300 Hz, 40 ppm,
       25 dB) 1.41 dB low, on commit ``15d8679``
     - ``make test`` (``model_snr_accuracy``)
   * - Back-to-back bursts one symbol apart at 256-QAM, Z=384
     - no sample dropped (specification)
     - no overrun, both bursts exact, on commit ``15d8679``
     - ``make test`` (``top_b2b_max``)
   * - Line and branch coverage of every unit
     - 90 %
     - lines 96.1 % (``ssn_demap``) to 100 %, branches 90.8 % (``ssn_chest``)
       to 100 %, whole RTL 98.4 % and 97.4 %, from 95 Verilator runs, unit
       and top level, the decoder's rotator included. ``rtl/top`` has no
       statement or branch. Every one of the 66 cover points of the test plan
       hit in 118 top-level runs, 12 of them soft combining.
     - ``make coverage`` after ``make test`` in the ``.ci/run`` on commit
       ``e59f481``
   * - Gate-level run: the 96-lane build's netlist from unknown state, one
       QPSK burst
     - payload and completion as the model, every control output known
       after reset
     - passed on the final tree, commit ``7759fa6``: 898,176 cells and 384
       RAM macros, 1,320 checks, payload and completion record exact,
       ``noise`` and ``sat_count`` in the model's ranges, no assertion fired
       (882,598 cells on release 1.0's RTL, commit ``b469a23``)
     - ``make gls``
   * - Worst slack at the ASAP7 slow corner, 575 MHz, default build
     - 0 ps or more (specification)
     - -128 ps for the whole design at medium effort on the final tree,
       commit ``7759fa6`` (missed). On release 1.0's RTL, commit
       ``b469a23``, -136 ps at medium effort and -192 ps at high effort. The
       best figure of any run is -100 ps, at high effort on commit
       ``1201f42``. Alone on the final tree, every unit's own estimate meets
       the clock between registers (0.6 ps to 68.1 ps) but that of
       ``ssn_eq``, which misses by 1.0 ps, and the timing of the whole unit
       misses in ``ssn_chest`` (-36 ps) and ``ssn_eq`` (-88 ps)
     - ``make synth``, ``make synth SYNTH_EFFORT=high``,
       ``make synth-units``
   * - Layout of every unit at the 96-lane build: setup and hold slack at
       WC and at BC, router DRC, unrouted nets, routed netlist equal to the
       RTL
     - 0 ps or more at each of the four, none, none, proved (specification)
     - met by all eleven units in one run on commit ``761368f``, whose RTL
       is that of release 1.1. Setup slack at WC 110.7 ps (``ssn_fft``) to
       396.2 ps, at BC 426.3 ps (``ssn_ctl``) or more, hold at BC 0.3 ps
       (``ssn_fft``) to 11.6 ps, at WC 10.3 ps (``ssn_fft``) or more, every
       proof complete (per unit in the README and on the Synthesis page)
     - ``make pnr``
   * - Whole ``.ci/run`` on a clean clone with an empty ``HOME``, 8 cores,
       coverage on
     - half an hour (specification's aim)
     - 19.0 minutes on commit ``c5b97f5`` on an idle machine: lint 1.5,
       elaboration 0.1, ``make test`` 13.8 with 331 runs passed and the 2
       listed failures (92.8 CPU minutes), coverage 0.1, the proofs (19
       tasks) and the mutants beside the tests, the mutants last. 22.1
       minutes on commit ``e59f481``, 35.5 minutes on commit ``816e7bc``
       beside a whole long-tier pass. 21.7
       minutes on commit ``aa1f2cc``, and 23.6 minutes on release 1.0's
       commit ``0662502`` with ``make regress`` beside it
     - ``.ci/run``

The synthesis table per unit, the constraints and the paths that synthesis
forced to change are on the Synthesis page.

Long runs on the release's RTL
------------------------------

The runs below are outside CI. The release's RTL is that of commit
``b469a23``. A run on an earlier commit is named where the RTL it depends on
has not changed since: commit ``30f3116`` differs from it only in the control
unit's sample stamp, and commit ``1201f42`` has the RTL of ``30f3116``.

.. list-table::
   :header-rows: 1

   * - Run
     - Commit
     - Result
   * - ``make synth``
     - ``b469a23``
     - -136 ps for the whole design (known issues), the table on the
       Synthesis page, 6.9 minutes. -177 ps on ``30f3116``
   * - ``make synth SYNTH_EFFORT=high``
     - ``b469a23``
     - -192 ps for the whole design, 9.5 minutes. -100 ps on ``30f3116``
       and ``1201f42``, the best figure
   * - ``make synth-units``
     - ``1201f42``
     - every unit's own estimate met, the whole unit missed in ``ssn_chest``
       and ``ssn_eq`` (Synthesis page). ``ssn_ctl`` alone on ``b469a23``:
       every estimate met, 3.9 ps between registers
   * - ``make pnr PNR_JOBS=3 PNR_CORES=2``, all eleven units
     - ``30f3116``
     - every unit passed all five criteria, 78 minutes
   * - ``make pnr PNR_UNITS=ssn_ctl PNR_CORES=2``
     - ``b469a23``
     - passed, setup slack 136.4 ps at WC, hold 12.7 ps at BC
   * - ``make gls``
     - ``b469a23``
     - passed, 882,598 cells, 1,320 checks, every control output known
       from reset on, 30 minutes beside other runs
   * - ``make fer``
     - ``30f3116`` (the decoder is unchanged since)
     - passed at ``LLR_W`` 5, 6 and 7 with the same crossings as before, the
       RTL equal to the model on all 7,800 frames, 22 minutes
   * - ``make regress``
     - ``b469a23``
     - 70 of 72 runs passed (36 seeds in each simulator), the two failures
       seed 603 of ``rand_long_llr5`` in both (known issues), 76 minutes
       beside a CI run
   * - ``.ci/run`` on a clean clone with an empty ``HOME``
     - ``15d8679``
     - failed in ``make coverage``, after ``make test`` had passed (the
       figures of the Measured table), because the listed ``eq_ant2``
       failure stopped at its first error in Verilator and kept no
       coverage. Its test line now lets it run to its end
   * - ``.ci/run`` on a clean clone with an empty ``HOME``
     - ``0662502``
     - passed in 23.6 minutes with ``make regress`` beside it: 264 runs and
       the 8 listed failures, coverage, 17 proof tasks, 28 mutants killed or
       proved equivalent and 2 waived
   * - Long-tier lines added for the release: ``build_lanes96_tail``,
       ``build_lanes96_head``, ``build_lanes192_five_groups``,
       ``dec_three_groups_verilator``, ``top_dc_residual_cfo_verilator`` and
       ``top_dc_residual_cfo_neg_verilator``, ``top_snr_spread``, and the
       22 ``build_*`` lines of the non-converging switch, the mid-traffic
       resets and the in-flight coefficient load on the other builds
     - branch trees with the RTL of ``1201f42``
     - each passed in both simulators, except ``top_snr_spread_nant1``
       (simulator only, listed failure). These trees had neither the
       control unit's sample stamp nor the tightened reset, AXI4-Lite and
       ``t_done`` checks of the testbench
   * - ``top_corners``, ``top_cfo_*``, ``top_dc_offset*`` in both tiers,
       after the CFO was taken out of the preamble leakage measure
     - a tree with the RTL of ``1201f42``
     - 24 runs passed, both simulators

The long tier as a whole (``python3 dv/run.py --tier long``) did not run on
release 1.0's RTL. It ran in full on that of release 1.1 (below).

Runs with soft combining
------------------------

These runs are on the tree with soft combining, the exact noise quotient,
the fine timing's noise floor and the package's port lag, outside CI. The
RTL of release 1.1 is that of commit ``7759fa6``, and commit ``4bc9737``
differs from it only in the channel estimator's register file shape.

.. list-table::
   :header-rows: 1

   * - Run
     - Commit
     - Result
   * - ``make synth``
     - ``7759fa6``
     - missed by 128 ps at medium effort, on the input unit's feeder
       rotator, 1,178,676 cells and 698 RAM macros, 8 min beside other jobs
       (116 ps on ``4bc9737``)
   * - ``make synth-units``, as ``synth-alone-<unit>`` runs
     - ``4bc9737`` (six units whose RTL is the final one), ``7759fa6`` (the
       other five)
     - every unit's own estimate met between registers but that of
       ``ssn_eq`` (-1.0 ps), ``ssn_ldpc`` by 4.7 ps with 398,568 cells and
       396 macros (Synthesis page)
   * - ``make pnr PNR_JOBS=4 PNR_CORES=2`` of every unit at 96 lanes
     - ``761368f`` (the RTL of release 1.1)
     - every unit routed with no DRC, no negative setup or hold slack at WC
       or at BC, and proved equal to its RTL, in 12 minutes
   * - ``make gls``
     - ``7759fa6``
     - passed, 898,176 cells, 1,320 checks, 34 min
   * - ``make fer``
     - ``84da0f9`` (since then the decoder changed only in a proof
       parameter and its RAM tiling)
     - failed, as listed: with two transmissions combined the 5-bit build
       misses by 0.14 dB at QPSK rate 1/5, every other gap within 0.2 dB,
       the RTL equal to the model on all 27,000 decodes it ran, 34 minutes
   * - ``make formal``
     - ``430d57c``
     - 19 of 19 tasks passed, the soft buffer's ordering proof complete in
       3 minutes 21 seconds
   * - ``nice -n 5 python3 dv/run.py --tier long --save-durations -j 6``
     - ``b724570`` (the RTL of release 1.1)
     - 427 of the tier's 430 runs passed in 112 minutes (511 CPU minutes)
       beside other jobs on the machine. The three failures are the listed
       ones (seed 603 of ``rand_long_llr5`` in both simulators, seed 1202 of
       ``rand_long_soft_lanes96`` in the simulator). The 11 long-tier lines
       added after this commit (Verilator runs of new soft and decoder
       tests) passed in a pass of their own on commit ``0439594`` (5.5 minutes,
       34 CPU minutes)
   * - ``nice -n 19 python3 dv/run.py --tier long --save-durations -j 3``,
       stopped after 166 minutes
     - ``635bf5a`` (the RTL of ``cb00afe``)
     - 282 of the tier's 430 runs finished and passed, the first seed of
       every long-tier test among them in each of its simulators
   * - ``python3 scripts/mutants.py run --only 12 38 39``
     - ``416c196``
     - mutants 12, 38 and 39 proved equivalent (from reset, 38 under the
       decoder's kill input rule)
   * - ``make synth-units``, its ``synth-alone-ssn_ldpc`` and
       ``synth-alone-ssn_sync`` parts
     - ``cb00afe``
     - every estimate met: ``ssn_ldpc`` 410,962 cells, 1,384 macros, 8.8 ps
       between registers and 212.0 ps at its ports, ``ssn_sync`` 98,511
       cells, 15.2 ps and 410.1 ps
   * - ``python3 dv/run.py --tier all --save-durations -j 7``, stopped after
       38 minutes
     - ``c3a5440`` (the RTL of this tree)
     - 93 of its 733 runs, the longest first, had finished: every
       ``rand_long_*`` line on every build in both simulators (the runs of
       ``make regress``, with ``rand_long_soft`` and, in the simulator,
       ``rand_long_soft_lanes96``), ``top_snr_spread`` and
       ``top_snr_spread_nant1`` in the simulator, ``build_lanes96_tail``
       (26,061 cycles to completion, as before), ``build_lanes96_nine_groups``
       and four ``build_*_ctl_reset`` and ``rand_kill_ant4`` runs. All passed
       but the three listed failures (seed 603 of ``rand_long_llr5`` in both
       simulators and seed 1202 of ``rand_long_soft_lanes96``). The pass was
       stopped to free the machine, so ``dv/durations.txt`` was not written
   * - ``.ci/run`` on a clean clone with an empty ``HOME``
     - ``c5b97f5``
     - passed in 19.0 minutes on an idle machine with the same results as
       below, the killed bursts' ``cw_done`` and ``crc_pass`` now checked
       against whole packets only
   * - ``.ci/run`` on a clean clone with an empty ``HOME``
     - ``e59f481``
     - passed in 22.1 minutes on an idle machine: lint and elaboration of all
       11 builds, 331 runs and the 2 listed failures of ``make test``,
       coverage 98.4 % of lines and 97.4 % of branches with all 66 bins hit,
       19 proof tasks, and of the 32 mutants 31 killed or proved equivalent
       and 1 waived. The build folder held 463 MB at the end, after the
       640 MB compiler cache was removed
   * - ``.ci/run`` on a clean clone with an empty ``HOME``
     - ``816e7bc``
     - passed in 35.5 minutes beside the long tier's whole pass (load
       average up to 68 on 8 cores), with the same results as above
   * - ``.ci/run`` on a clean clone with an empty ``HOME``
     - ``aa1f2cc``, release 1.1
     - passed in 21.7 minutes on an idle machine: lint and elaboration of all
       11 builds, 316 runs and the 2 listed failures of ``make test``,
       coverage 98.4 % of lines and 97.4 % of branches with all 66 bins hit,
       19 proof tasks, and of the 32 mutants 31 killed or proved equivalent
       and 1 waived
   * - ``.ci/run`` on a clean clone with an empty ``HOME``
     - ``4b9fc1b``
     - passed in 15.2 minutes on an idle machine: lint of all 11 builds,
       elaboration, 301 runs and the 2 listed failures of ``make test``
       (72.2 CPU minutes), coverage 98.4 % of lines and 97.4 % of branches
       with every one of the 66 test-plan bins hit (12 of them soft
       combining), 17 proof tasks, and of the 32 mutants 29 killed or proved
       equivalent, 2 waived and mutant 38 listed open

Known issues
------------

Each line is one open item and its reason. Tests that fail today are listed in
``dv/known_failures.txt`` with the same reasons and do not fail ``make test``.

* The default build misses 575 MHz in synthesis of the whole design. On the
  final tree with soft combining it misses by 128 ps at medium effort, on
  the input unit's feeder rotator (``make synth``, commit ``7759fa6``). On
  the release 1.0 RTL it missed by 136 ps at medium effort (``make synth``,
  commit ``b469a23``), on the equalizer's squares of the received values,
  and by 192 ps at high effort (``make synth SYNTH_EFFORT=high``), on the pilot
  unit's turn product. The best figure of any run is -100 ps, at high effort
  on commit ``1201f42``, whose RTL differs only in the control unit's sample
  stamp. The latest path moves between products from run to run, and every
  product of two variable operands goes through the two-stage ``ssn_mul``.
  The timing of the whole repeats every path with the whole die's wires and
  less repair, and synthesis builds each unit to just meet its own estimate,
  so a path with a few ps to spare in its unit misses there. Two attempts
  were made with the shared multiplier on commit ``2a3066d``, at the default
  settings and with a tenth of the period kept for the die's wires, and both
  missed by 167 ps. The miss stays listed after these attempts (Synthesis
  page). Slacks are the synthesis estimate, not routed timing, and every
  unit meets the clock in its layout (``make pnr``).
* When four data symbols are released together, the decoder is still busy
  as the later symbols arrive: at the end of a burst with a lookahead of 3
  and at the start of a burst with a lookahead of 0. The deinterleaver then
  holds the demapper for free pool columns, for up to 33 groups at 96 lanes,
  and the completion comes late. At 96 lanes with the smallest codewords as
  random bits filling the last four symbols at a lookahead of 3 (33 groups
  after the last sample), the last sample to the completion takes 26,061
  cycles, and filling the first four at a lookahead of 0 (32 groups) takes
  8,150 cycles. Every bounded symbol still meets the LLR bound (2,737 cycles
  at most), payload and completion are exact, and the decoder keeps its
  pace (``build_lanes96_tail``, ``build_lanes96_head`` in the long tier,
  both simulators). The specification states its 12,000 cycles at Z=384,
  which the 96-lane build does not take, so those tests report the time
  without a bound. At Z=384 the worst case measured is 11,537 cycles
  (``dec_worst_cpl_lookahead3``).
* The pool's 104 columns hold every group in flight while the decoder keeps
  pace, 100 at most (``deint_pool_budget``). If the first group of a symbol
  had to wait for a decode, 150 would be needed at 96 lanes, and the
  demapper then waits for free columns. That happens only in the
  four-symbol releases of the item above.
* Synthesized alone by the same script (``make synth-units``, every unit on
  the RTL of release 1.1), every unit's own estimate meets the clock between
  its registers, by 0.6 ps (``ssn_deint``, its symbol walk) to 68.1 ps
  (``ssn_out``), except that of ``ssn_eq``, which misses by 1.0 ps from one
  denominator stage of a lane into the next. It met it by 16.3 ps before
  the exact noise quotient was added. The timing of the whole unit misses in
  two of them: ``ssn_chest`` by 36 ps and ``ssn_eq`` by 88 ps, each on the
  first stage of an ``ssn_mul``. Every unit meets the clock in its layout.
  We aim for about 100 ps between registers as our own margin, beyond the
  requirement of 0 ps. No unit reaches it, because at medium effort
  synthesis spends the spare time of every path on area.
* The equivalence check after layout lets each constant x of the RTL take any
  value in the netlist, because every unit's RTL holds at least one.
* The noise report is taken on the preamble's empty odd bins, which also
  receive the leakage of its even bins. At 300 Hz Doppler with 40 ppm
  sampling offset that leakage stands about 30 dB below the signal, so
  ``snr_db`` reads 1.4 dB below the true SNR at 25 dB (``doppler_sfo``) and
  about 3 dB below it at 30 dB. ``model_snr_accuracy`` fails on that one of
  its 23 scenarios. No fix was found within a preamble measurement.
* ``snr_db`` is a per-burst estimate whose standard deviation at 0 dB is
  0.44 dB on two antennas at 1024 points with four symbols and 0.88 dB on one
  antenna at 512 points (Measurements section of the interface
  specification), so 2 % to 25 % of such bursts read more than 1 dB off.
  ``model_snr_spread`` measured 0.445 and 0.922 dB over 1,000 bursts each,
  with 2.0 % and 25.7 % of them beyond 1 dB, and ``top_snr_spread`` 0.464 dB
  with 5 of 100 beyond 1 dB in the block (two antennas, 1024 points). From
  10 dB up at 1024 points the formula puts 99 % of bursts within ±1 dB. At
  10 dB the model found none of 300 beyond 1 dB on two antennas at 1024
  points and 1 % on one antenna at 512 points.
* ``noise`` keeps its unit of 256 squared FFT output units and saturates at
  65535, which the FFT's scaling rule allows only below about 4.4 dB SNR
  (computed, not measured). ``snr_db`` does not use it.
* A burst killed after its preamble and before its first data symbol has no
  pilot terms and reports 0 for ``noise`` and ``snr_db`` by the
  specification's rule, but no test kills a burst in that gap. The tests
  check the rule on bursts killed before their preamble.
* At 10 dB on a two-path Rayleigh burst of the SNR scenario the CFO misses
  the specification's ±0.005 subcarrier bound in the floating-point receiver
  (-179 against a tolerance of 110, in 2^-24 cycles per sample) and in the
  block (-186). ``model_snr_scenario`` fails for it, and the top-level test
  leaves the CFO of a burst unchecked where the floating-point receiver
  misses the bound.
* Fine timing takes an earliest path only when it lies within 13 dB of the
  strongest and no more than about 40 samples ahead of it, and at low SNR
  only when it stands 12 dB above the correlation's noise floor. With the
  13 dB rule alone, the block placed 8 of the 100 bursts of
  ``top_snr_spread_nant1`` (one antenna, 512 points, 0 dB) 12 to 58 samples
  early, one of them beyond the prefix less ``BACKOFF`` (56 samples), so its
  FFT windows reached into the previous symbol. The floor term was added for
  that, and the line now passes. At 0 dB on one antenna at 1024 points the
  rule with the floor still places about 1 % of bursts tens of samples early
  (3 of 300 in the measurement below, 1 of 60 in the fine-timing study).
  The fine timing needs 96 correlator lanes per antenna, so
  ``ssn_sync`` grew from about 49,000 to 83,000 cells at two antennas when it
  was added (commit ``4a0bee9``). On commit ``99a248d`` it has 99,056 cells in
  the whole design and 98,230 alone. The floor adds one 18 x 12 ``ssn_mul``
  and about 150 flops. Synthesized alone with it, the unit has 98,511 cells
  and meets the clock by 15.2 ps between registers and 410.1 ps at its ports
  (``make synth-units``, its ``synth-alone-ssn_sync`` part, on commit
  ``cb00afe``). It has not been laid out since.
* ``python3 dv/sync/fine_payload.py --floor 0 --sweep`` measures what the
  early starts cost. It sends 300 bursts per format at 0 dB with QPSK
  codewords of rate 1/5 (Z = 48, kb = 10, E = 2,400, one codeword at 512
  points and two at 1024) and decodes each in the model's fixed-point
  receiver at the rule's start and at the true one. Without the floor, 26 of
  the 300 one-antenna bursts at 512 points were placed 4 to 55 samples early
  and lost no more codewords than at the true start (2 and 2). At 1024
  points 3 bursts were placed 97 and 98 samples early, and two of them lost
  both codewords, which decode at the true start. Decoded at fixed early
  starts, the 512-point bursts lose 6 to 19 codewords of 300 from 8 to 52
  samples early, 115 at 56 and 299 from 60 on. On two antennas no burst was
  placed early. With the floor (``python3 dv/sync/fine_payload.py``) no
  512-point burst is placed more than 2 samples early, and the three early
  1024-point bursts (13, 47 and 91 samples) keep their codewords. The
  script prints these figures again on every run.
* In the block, the 100 bursts of scenario ``rate5_512`` of ``gen_burst.py``
  (the same stream as ``top_snr_spread_nant1`` with the rate 1/5 codeword,
  seed 1, ``NANT`` = 1, one simulator run each) were placed 11 to 55 samples
  early in 7 bursts by the 13 dB rule alone, exactly as
  ``python3 dv/sync/fine_payload.py --floor 0 --stream FOLDER`` predicts from
  the generated stream, and all 7 decoded. With the floor none was placed
  early. The block failed 9 codewords without the floor and 10 with it, the
  tenth in burst 58, which had decoded 27 samples early and fails at the true
  start in the model as well. All but one of them (burst 29) are among the
  14 that the model's receiver fails at the true start. The scenario is not a
  test line, because about 10 % of its codewords fail at 0 dB at any timing.
* With the floor, ``top_snr_spread_nant1`` passed in both simulators (spread
  0.826 dB, 24 of 100 bursts beyond 1 dB), and so did the ``sync_*`` unit
  tests in both simulators and ``top_rayleigh*``, ``top_corners*``,
  ``top_window_end*`` and the ``model_*`` checks in the simulator, the latter
  with the two listed failures. These ran on the RTL of commit ``d917084``
  with the release's ``ssn_pkg``, because the descriptor field ``soft``
  added since is a keyword that neither simulator accepts.
* At 0 dB a start a few samples early decodes better than the true one. In
  the sweep above, 30 codewords of 300 were lost at the true start at 512
  points and 88 of 600 at 1024 points, against 6 and 9 at 8 samples early. This points at the
  channel estimator's coefficient sets, whose delay window starts 2 samples
  before the path at ``BACKOFF`` 8, rather than at the timing. It has not
  been looked into further.
* The deinterleaver's assembly and pending-chunk arrays (2,304 flops each),
  its output queue (3,135 flops at 96 lanes, 1,047 at 384) and the decoder's
  two-entry output queue (1,368) stay in flops, for the reasons on the
  Synthesis page. The FFT's margins are now on arithmetic paths, 16.4 ps
  between registers when the unit is synthesized alone and 0.1 ps in the
  whole-design run (commit ``99a248d``). The routed unit meets the clock by
  126.6 ps (``make pnr``).
* The 5-bit build misses the frame error rate target with two transmissions
  combined at QPSK rate 1/5, by 0.34 dB against 0.2 dB (-5.69 against
  -6.03 dB, ``make fer`` on commit ``84da0f9``). Every other width and code
  meets it. The architecture's remedy for a combined gap, entries of
  ``LLR_W`` + 1 bits, was tried in the model as the second attempt and
  changes nothing here: at -5.9, -5.8 and -5.7 dB no sum of two 5-bit LLRs
  leaves the 5-bit range, and the decoder fed the unsaturated sums makes
  exactly the same frame errors (163, 59 and 21 of 2,000, ``python3
  dv/model/fer.py --transmissions 2 --llr-w 5 --unsaturated``). The loss
  comes from rounding each transmission to the 1-nat step of the 5-bit rule
  before the add, so the wider entries were not built. Closing the gap needs
  a finer step for the channel LLRs of a soft burst, which the 6-bit build
  has (0.16 dB). The miss stays listed after these two attempts.
* The 5-bit decoder build meets the frame error rate target at QPSK rate 1/5
  by 0.01 dB (0.19 dB against 0.2 dB). That margin is below the statistical
  spread of a crossing interpolated from 38 and 17 frame errors, which is
  roughly 0.03 dB from the Poisson spread of the counts. Its loss against the
  6-bit build comes from the channel LLR step of 1 nat, because the decoder's
  arithmetic is the same at both widths.
* ``make fer`` runs the RTL on 200 of the 2,000 frames of each point (7,800
  frames over the three widths) and takes the frame error rates from the
  bit-exact model. On commit ``30f3116``, whose decoder is the release's,
  the RTL matched the model on every one of those frames (``make fer``,
  320 s of simulation beside other runs).
* On a 64-QAM burst at 30 dB (``top_qam64``, seed 1) a codeword whose hard
  decisions and CRC are right can run to its iteration cap with ``converged``
  low when its LLRs are strongly saturated. The model's decoder does the same
  within 1.5 dB of LLR scale, so the testbench leaves that bit unchecked where
  the model's answer depends on the scale. For the same reason, a codeword
  that runs to an iteration cap of 1 to 3 is checked for framing and
  ``converged`` but not for its data or ``crc_ok``.
* The proof of ``ssn_mul`` is bounded: 6 cycles at 6 x 6 signed and 7 x 5
  signed by unsigned. Its induction fails at any depth, because a run of
  stalls leaves the first stage's value unconstrained, and wider widths did
  not finish (8 x 8 at depth 4 after two minutes). Every instance in every
  simulation is checked by ``ssn_mul_chk`` instead.
* The column pool ownership proof is bounded at 16 cycles. Its k-induction did
  not finish, and the proof leaves out the rows' column arithmetic, which
  only the unit tests check.
* Rows 38 and 39 of the mutant table are the soft buffer's share, and both
  are proved equivalent from reset (Equivalent mutants page in
  ``formal/mutants``). Mutant 39 (the reset value of ``write_back_q``) is
  proved by an eqy job. Mutant 38 stops a kill seen during a load from being
  remembered, which no legal stimulus tells apart, because the decoder's kill
  bit for the group stays set from the kill until the burst's trailer. It is
  proved by a SymbiYosys miter of the two soft buffers, unbounded by
  k-induction, under that input rule as an assumption, and
  ``ssn_ldpc_chk`` asserts the same rule on the decoder's kill bits in every
  decoder and top-level run. Mutant 12 (the reset value of ``hdr_wait_q``),
  waived before, is now proved from reset by eqy in the same way, so mutant
  10 is the only waiver. Rows 12, 38 and 39 were run by ``python3
  scripts/mutants.py run --only 12 38 39`` on commit ``416c196``, and the
  whole table by ``make mutants`` in the ``.ci/run`` on commit ``e59f481``:
  of its 32 rows 31 are killed or proved equivalent and 1 is waived.
* Mutant 17's line moved when the rows changed, and the runner applies it to
  the nearest copy of its text, which its equivalence proof still covers. The
  proofs of mutants 27 (an extra loop pass that writes past the end of a
  12-tap array) and 32 (an extra pass of the demapper's component loop) take
  ``ssn_mul`` as a black box, so its operands and products meet at its pins
  on both sides, and the proof of 27 also leaves out the frequency filter
  behind the mutated array, being the same source on both sides. Rows 31 to
  37 were drawn as earlier rows left the table. Rows 4, 21, 22, 24, 29 and 31
  left it when their lines were rewritten or removed, and 34 left at once,
  because slang refuses its out-of-range generate loop.
* Seed 603 of ``rand_long_llr5`` fails in both simulators (``make
  regress``): the first burst's second codeword (256-QAM, Z=96, 29 dB)
  converges in 2 iterations in the block and in 3 in the model's decoder,
  which decodes the floating-point receiver's LLRs and gave the same count at
  1.5 dB smaller and larger LLRs, so the testbench expected it exactly. Data
  and CRC are exact. The model's count cannot follow the block's LLRs
  exactly, and the test is listed as a known failure.
* A preamble that starts before the window but whose plateau reaches into it
  opens the window's detection run and is rejected as ``MISSED``, so a later
  preamble in the same window is not searched for.
* The RAM wrappers pick each memory's macro shape by its footprint in the
  layout, halo included (Synthesis, section RAM macros). Each soft-buffer
  bank is nine macros of 256 x 256 at the default build and nine of 256 x 64
  at 96 lanes, and the whole default build takes 698 macros instead of
  1,954. The two-port wrapper leaves out the 128 x 64 register file, because
  the channel estimator did not route with it in two attempts. The register
  files of 32 x 46 that the estimator keeps have all their pins on one edge
  too, but route, as in every layout of that unit so far.
* The decoder's testbench kills soft bursts from three cycles before a
  group's load ends to four cycles after it, sees in which cycle the kill and
  the load's end reach the soft buffer, and checks the next burst against the
  one outcome the specification gives for that timing. The kill's path from
  the control unit's port to the soft buffer (two registers) is not timed
  there, because the specification gives no cycle for it at the port.
  ``soft_kill_in_load`` places its kill well inside a load at the top level.
* The soft buffer's ordering proof (``soft_order``, abc pdr) is complete,
  but at 96 lanes, two entries of six columns and bursts of fewer than 16
  codewords. The decoder and loader around the soft buffer are replaced by
  their rules, and the LLR values are not checked. It took 3 minutes 21
  seconds in ``make formal`` on commit ``430d57c``. The product's 50 columns
  and up to 16 entries are checked only by ``ssn_ldpc_soft_chk`` in
  simulation.
* ``soft_overrun`` runs on a 96-lane build with 16 entries, which is not a
  shipped build, because the same hold did not overrun the history on the
  shipped 96-lane build or at 384 lanes. Its held combine sends random bits
  from group 5 on, whose loads the testbench checks to start under the drop
  bit. The third transmission at 12 dB decodes from the stored entries, and
  the generator checks that all 22 codewords of groups 5 to 15 would fail if
  those groups were written back.
* At the top level the soft-combining tests also cover stores that complete
  ``LATE``, ``COEF_MISSING`` or aborted in the queue (each clears its
  range), combines without data (they touch no entry), stores ended by
  ``TIMEOUT`` before and after their load, random soft bursts ended by
  ``TIMEOUT`` (``rand_soft_timeout``, with timeouts of 5,000 to 8,000 cycles
  so that the model can place them after the loads), and a store and combine
  on the 5-bit and 7-bit builds (in Verilator in the long tier).
  ``soft_saturation`` (CI, both simulators, and on the 96-lane and 5-bit
  builds) combines so that every sum saturates and then so that sums cancel,
  and checks payload and ``iters_max``. On a copy of the RTL that wraps its
  sums (a deliberate test bug) it failed on every build. A negative limit of
  -2^(``LLR_W``-1) in place of -(2^(``LLR_W``-1)-1) would not fail it, but
  fails the decoder's soft tests (``ldpc_soft_l96``, ``ldpc_soft_l384``,
  ``ldpc_soft_llr5``), which compare every LLR that the soft buffer hands to
  the decoder or writes back, and every entry record, with the model's (5,000
  to 10,700 saturated sums of each sign per run).
* Further top-level soft tests cover a store whose range partly overlaps an
  earlier one (``soft_overlap``), groups of one combine matched and
  mismatched by codeword count and by Z (``soft_group_fields``), bursts with
  soft off between a store and its combine (``soft_plain_between``),
  combines that complete ``MISSED`` or ``COEF_MISSING``
  (``soft_nodata_combine_missed``), and posts at and one past the last entry
  at every lifting size on five builds with ``BUILD`` read after every reset
  (``soft_limits``). Whether the loads of a held burst that began before its
  overrun write back is not checked, because the model accepts either.
  ``soft_off_kill_in_load`` (CI, both simulators) aborts a burst with soft off
  that names a stored block's entries while its group 1 loads, and the
  combine after it reports ``combined`` alone and decodes every codeword from
  the entries as the store left them.
* ``soft_kill_in_load`` kills a store and a combine while group 1 loads into
  the soft buffer, in both simulators in CI. The kill reaches the soft buffer
  five cycles into a 45-cycle load, and the testbench fails the run if it
  lands anywhere else. The other top-level kill tests place the kill where a
  group has clearly loaded or clearly not started.
* The decoder keeps one APP memory, so loading the next group overlaps only the
  previous group's output, not its decode. Each group then adds about 78 cycles
  of load, copy and drain, which the measured latencies include.
* The simulator's logs of the decoder still carry warnings that a ``unique
  case`` on a lift size matched no item, all from time zero, before the
  testbench's first reset reaches the flops. Every lift-size select is reset,
  so none is unknown afterwards, and the runner fails a run with such a
  violation after reset (Verification, section Top-level tests). The other
  units' testbenches print no reset mark, so there the runner finds such a
  violation in Verilator only, which stops at it.
