Design review
=============

The plan was reviewed before any RTL was written by engineers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second review of the plan later added the cases
from R11 on, and faults that later top-level tests and synthesis showed in the
design itself are entered from R17 on. The redesign of the noise report
(R32) was reviewed in the same way, and its findings are R33 to R39. So was
the deinterleaver's output queue (R44), and its finding is R45. The plan for
soft combining of retransmissions was reviewed before its RTL, and its
findings are R46 to R48. A code review of the soft-combining RTL and its tests
found R49 to R52, and a later look at those tests against the specification
found R53 to R56. Each row
gives the failing case, its severity, what was changed, and the test or run
that covers it. A row that no test covers says so and gives the reason.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - The requirements' QPSK descriptor (Z=96, kb=10, E=9240, nsym=6) was
       refused, because E was capped at the code length after puncturing
       (4,800 bits).
     - high
     - Circular-buffer rate matching with k0 = 0 and filler skipped, E from
       (kb+2)·Z to 18,432 at every Z, repeated LLRs combined by saturating
       addition, all 42 layers when the stream wraps.
     - ``top_qpsk`` runs that exact descriptor end to end. ``deint_l96`` wraps a Z=48, E=18,432 stream several times.
   * - R2
     - At 64-QAM with E/Qm = 2,695 the interleaver rows start inside columns,
       so one part of a column arrives in the codeword's first symbol and the
       rest in its last. Whole-column writes into a one-port RAM without a
       write mask overwrote half of each column.
     - high
     - 48-lane slice banks, chunk assembly per row, a side store for chunks
       that a row boundary splits, read-modify-write only for wrapped streams.
     - ``deint_l384`` (64-QAM with E/Qm = 2,695 and 256-QAM with E/Qm = 720) and ``top_qam64`` (the 64-QAM descriptor end to end).
   * - R3
     - Small codewords (Z=48, kb=6, E=384, 256-QAM) give 16 codewords per
       symbol. Decoding one codeword at a time put the LLRs of a symbol about
       10,800 cycles behind symbol n+3, against 3,000.
     - high
     - Codewords with Z below LANES are decoded side by side in groups of
       LANES/Z with a segmented rotator, fed from a pool of 104 column words.
     - ``ldpc_l384`` decodes groups of up to four codewords at Z=96 and
       ``deint_l384`` forms them. On the default build ``dec_worst_z48``
       sends 96 of the smallest codewords (Z=48, ``kb`` 6, E=384, 256-QAM)
       as random bits, 16 in every one of its six symbols, so that every
       iteration runs, and holds every symbol to the LLR bound at cap 10.
       ``dec_worst_small_cap16`` (long tier) does the same at cap 16. On the
       96-lane build ``build_lanes96_small`` (long tier) fills every symbol
       with the smallest codewords at Z=48 and at Z=96, and
       ``build_lanes96_nine_groups`` (long tier) gives one data symbol nine
       completed groups (row R44). On the 192-lane build
       ``build_lanes192_small`` (long tier) runs the same bursts as the
       96-lane one.
   * - R4
     - A coefficient load met a window that bound the same bank part way
       through the load. A reload of a set in use left two valid banks with
       one set number. With no bank bound the target bank was ambiguous.
     - high
     - Firmware names the bank, the first write clears its valid bit, a load
       into a bound bank is refused, a commit invalidates the set in the other
       bank, and a commit meeting a window opening binds after the commit.
     - ``ctl_default`` (load during a burst, commit in the window's cycle, reload of the set in use) and the proof ``ctl_coef`` in ``make formal``.
   * - R5
     - A malformed descriptor was handled three ways: refused at post,
       completed by the controller out of order, or sent down the chain.
     - high
     - Every static check refuses at post with SLVERR. The descriptor takes no
       sequence number and yields no completion.
     - ``ctl_default`` and ``ctl_lanes96_depth4`` post every malformed field, including z=384 on the 96-lane build and nsym=3.
   * - R6
     - With nsym below 4 some grid points never get a pilot, and symbols 0 to
       3 of a burst used the previous burst's pilots for phase tracking and
       the time filter.
     - high
     - nsym from 4, pilot history cleared by each header, symbols 0 to 2 look
       ahead to symbol 3, the preamble is the phase reference.
     - ``chest_head`` (nsym=4, head and tail together), ``chest_main`` (bursts back to back), ``pilot_clean`` (preamble reference), and nsym=3 refused in ``ctl_default``.
   * - R7
     - A timeout or abort in the cycle the trailer reached the controller set a
       kill that no trailer would clear, killing a later burst with the same
       sequence number.
     - medium
     - A kill bit per sequence number, set only for a burst in the chain and
       cleared by its trailer. The trailer wins in its own cycle.
     - ``ctl_default`` (abort and timeout in the trailer's cycle, abort of a completed burst) and the bounded proof ``ctl_kill`` (20 cycles) in ``make formal``.
   * - R8
     - At four antennas one feeder fed two FFT pipelines, so the second pair
       waited 2,048 cycles and the LLR chain took about 3,870 cycles.
     - high
     - One feeder and CORDIC per FFT pipeline.
     - ``ingress_4ant`` and ``fft_nant4`` check one feeder and pipeline per antenna pair. ``top_nant4`` holds the four-antenna build to the LLR bound (figure on the Status page).
   * - R9
     - The decoder's worst case is 42 layers with 197 circulants, which at five
       stall cycles per layer takes 407 cycles per iteration.
     - medium
     - Budget at 42 layers, read-to-write pipeline of at most eight stages,
       layer and column order checked offline by a schedule count.
     - ``ldpc_l96`` and ``ldpc_l384`` check the cycles of every iteration (353 at 42 layers) against the generator's schedule.
   * - R10
     - The FFT figure was 2·N + 100 in one place and 2,100 in the budget.
     - low
     - 2,148 cycles carried through the budget.
     - ``fft`` and ``fft_nant4`` check 2·N + 100 on every symbol of their port-rate run (seed 2), and the top-level monitor measures the LLR latency on every burst.
   * - R11
     - Lanes of the column pool that a codeword never writes (the rest of a
       partly filled column, or a repetition target reached before its first
       copy) reached the decoder with an earlier codeword's LLRs.
     - high
     - A written flag per column and 48-lane chunk, cleared when a group claims
       the column. The first arrival writes, later ones add, and unwritten
       chunks read as zero.
     - ``deint_l96`` (the 16-QAM repetition example, partly filled columns, written flags).
   * - R12
     - Interior frequency vectors assumed evenly spaced grid points across DC,
       where the spacing is four bins, so about 33 carriers per symbol were
       filtered with taps one bin off.
     - high
     - 33 frequency vectors of their own for the carriers whose window spans DC.
     - ``chest_main`` and ``chest_head`` compare every carrier, including the 33 DC carriers, with Wiener sets computed from the true bin positions.
   * - R13
     - Head, steady and tail time vectors did not cover grid points with fewer
       than four pilots at the end of short bursts that share a set with long
       ones, so estimates were scaled down by up to a factor of four.
     - high
     - 28 time vectors selected by the newest pilot's offset (-3 to 3) and the
       number of valid pilots (1 to 4).
     - ``chest_main`` runs a 14-symbol and a 6-symbol burst with one shared set.
   * - R14
     - With 17 codewords at Z=48 on the 384-lane build, groups of 8, 8 and 1
       put three full decodes after the last sample, completing at about
       14,720 cycles against the budget of 12,000 (the specification's
       figure at Z=384).
     - high
     - The short group goes first (1, 8, 8).
     - ``deint_l384`` and ``deint_l96`` compare every group's codeword count
       in order with the model, which puts the short group first.
       ``dec_worst_z48`` sends the 17 codewords (``kb`` 10, E=2,400) as random
       bits, so that every iteration runs, and holds the burst to the
       12,000-cycle completion bound (figures on the Status page).
   * - R15
     - Measuring phase against the previous pilot on each carrier forms four
       independent chains at low SNR, which drift apart, so the frequency
       filter combines grid points with unrelated phases.
     - high
     - Both phase terms are measured against one reference shared by every
       grid point.
     - ``pilot_drift`` bounds the per-chain phase error at -6 dB per antenna over 14 symbols.
   * - R16
     - A first coefficient write in the cycle a window binds the same bank was
       accepted, so the burst ran with one word of another set.
     - high
     - The binding wins. The write is refused with SLVERR and changes neither
       the RAM nor the valid bit.
     - ``ctl_default`` (window write in the binding cycle) and the proof ``ctl_coef`` in ``make formal``.
   * - R17
     - On two paths 31 samples apart whose first path was more than 3 dB
       weaker, fine timing (64-sample sign reference, earliest path within
       3 dB) locked on the second path. The first path fell outside the
       estimator's delay span, the SNR read 8 dB instead of 28 dB and the
       LLRs of symbol 0 left 3,292 cycles after symbol 3. On one random
       burst at 256-QAM the payload was lost.
     - high
     - A five-level reference of one preamble half, correlated on 96
       candidates per antenna, takes the earliest path within 13 dB of the
       strongest (sidelobes 25 dB down). Wiener sets are computed for the
       delay window that the timing rule leaves.
     - ``sync_mp_1ant``, ``sync_mp_2ant``, ``sync_mp_4ant`` (first path 10 dB
       weaker, the reverse and equal, both sizes), ``top_rayleigh``,
       ``top_rayleigh_weak_first``, ``top_rayleigh_weak_second``, ``top_evm``.
   * - R18
     - A wrong channel LLR at full confidence on a degree-one parity column
       was never corrected, because check messages stopped at
       2^(LLR_W-1) - 2, below the channel LLR.
     - medium
     - Check magnitudes of LLR_W bits and APP values of LLR_W + 3 bits, so
       that a check message can overrule any single channel LLR.
     - ``ldpc_l96``, ``ldpc_l384``, ``ldpc_llr5``, ``ldpc_llr7`` (every
       codeword of one burst with a wrong degree-one parity bit) and
       ``model_ldpc``.
   * - R19
     - A data stream that ended before a burst's last codeword sent an empty
       group (no codewords) that the decoder ran and answered with data
       beats.
     - medium
     - The decoder frees an empty group's columns without decoding it and
       sends no packet; the trailer follows in order.
     - ``ldpc_l96`` and ``ldpc_l384`` (one or two empty groups after zero or
       one real group, Z=48 and Z=96).
   * - R20
     - A kill that landed while a group was still open in the deinterleaver
       made the decoder free that group's columns in the cycle its beat was
       taken, while the deinterleaver still owned them.
     - high
     - A dropped group is freed in the cycle after its beat, and no beat is
       taken in a cycle that frees columns.
     - ``ldpc_l96`` (the decoder's checker now fails on the old RTL),
       ``top_ctl_timeout_decode`` and ``rand_kill_ant4`` (long tier).
   * - R21
     - Synthesis of the default build at the slow corner missed 1,739 ps on
       the equalizer's MRC products (-104 ps), the estimator's frequency
       products (-100 ps) and three deinterleaver paths (-6 to -14 ps).
     - medium
     - Each MRC product is kept as two partial products, the frequency
       products take two stages (the pass grows from 445 to 446 cycles), and
       the deinterleaver registers its merged word, its chunk ages and the
       freed columns. The paths that still fail are listed on the Status page.
     - ``make synth`` and the unit tests of the three units (``eq_ant1``,
       ``eq_ant2``, ``eq_ant4``, ``chest_main``, ``chest_head``,
       ``chest_abort``, ``chest_kill``, ``deint_l96`` and ``deint_l384``).
   * - R22
     - When the first slot mark came later than ``SLOT_LEN`` samples, the slot
       that the block started for the missing mark took the ``SLOT_NEXT``
       number, so every later slot was numbered one too high and every
       window opened one slot early. A preamble in the last slot of its
       window then lay past the early window's end and was reported MISSED.
     - high
     - Only a slot mark takes ``SLOT_NEXT``. A slot started for a missing
       mark counts on from the previous one.
     - ``ingress_2ant`` (a write followed by a missing mark) and
       ``rand_late_window``.
   * - R23
     - With coefficient sets for the whole delay window, each pilot's own
       estimate held part of that pilot's noise, so the pilot residual read
       the noise low and ``snr_db`` 1 to 10 dB high (+4.5 dB at prefix 1/4,
       about +9 dB at 512 points). The gain varies with the symbol, from
       -19 dB at the fourth symbol to -3.5 dB at the fourteenth at prefix 1/4,
       so one firmware word per set could not correct it.
     - high
     - The estimator computes each symbol's noise gain from the taps it
       applies and sends the burst's sum on the trailer. The equalizer divides
       the residual sum by it in the log domain. The coefficient format is
       unchanged.
     - Superseded by R32, which removed the noise gain with the pilot
       residual. R32's tests cover the report that replaced it:
       ``model_snr_accuracy`` and ``top_snr``, and ``top_formats``, whose
       512-point burst at prefix 1/4 must report the true SNR within 1 dB.
   * - R24
     - Synthesis of the whole design missed 1,739 ps by 93 to 121 ps on the
       pilot's rotating CORDIC, the equalizer's phase rotation and sums and
       the controller's timeout walker, with units that met the clock alone.
       The FFT's pipeline-wide enable met it by 61 ps, too little for layout.
     - medium
     - The fixes listed on the Synthesis page: directions from the angle one
       stage ahead, split sums and per-antenna magnitude copies in the
       equalizer, a registered stamp in the walker, a registered pick index in
       the deinterleaver, and valid tags in place of the FFT's enable. The
       whole design still misses (Status page).
     - ``make synth``, the unit tests of the changed units (``pilot_*``,
       ``eq_*``, ``ctl_*``, ``deint_*`` and ``fft*``), ``top_b2b_max`` and
       every top-level test.
   * - R25
     - The Interface specification named ``ERROR.FULL`` as a refusal, but the
       block takes the head descriptor as soon as sync is free, so no port
       sequence fills the queue and the credit rule always refuses first.
     - low
     - The specification now says so. The controller keeps the check as a
       guard, and its own testbench reaches it with sync held.
     - ``top_ctl_full`` and ``top_ctl_full4`` (``DESC_DEPTH`` - 1 queued at
       ``DESC_DEPTH`` outstanding, refusals with ``ERROR.CREDIT`` alone),
       ``ctl_default``.
   * - R26
     - Timed alone, the port paths of the front units missed their share of
       the period (sync -19.6 ps, ingress -16.0 ps, ctl -12.1 ps, FFT -0.6
       ps). Each was a register driving its port through one inverter, left
       with about 125 ps because the receiving unit computed on its raw
       inputs: sync's window compares on the ingress time stamp, the ingress
       slot compare on ``SLOT_LEN``, the pilot unit's preamble arithmetic on
       the FFT's bins, and a bind answer that went from sync through the
       controller's bank match and back in one cycle. Layout takes each unit
       with the same port budget, so these would miss there too.
     - medium
     - Sync, ingress, the FFT, the pilot unit and the controller register
       every input from another unit on entry, through a register slice for
       a valid/ready stream, and drive their outputs from flops. The bind
       answer comes from a register ``BIND_LAT`` (2) cycles after the
       request. The Synthesis page lists each path.
     - ``make synth`` (port column of the table), the unit tests of the five
       units in both simulators (``sync_*``, ``ingress_*``, ``fft*``,
       ``pilot_*`` and ``ctl_*``), the proof ``ctl_coef``, and ``top_qpsk``,
       ``top_b2b_max``, ``top_nant4``, ``top_nant1`` and ``top_ctl_abort``.
   * - R27
     - On the one-antenna build, reads of per-antenna arrays in the
       autocorrelation, the detector and the pilot unit took a one-bit index
       into a one-entry array, which synthesis reports as a read that can
       pass the array's end.
     - low
     - Each pick compares the index with every antenna, so no read can leave
       its array, and the bound checkers assert that the index stays below
       ``NANT``.
     - ``make elab`` on the ``ant1`` build, ``sync_1ant``, ``sync_mp_1ant``
       and ``top_nant1``.
   * - R28
     - Timed as a whole, paths inside the front units lost about 100 ps
       against their units' own estimates: the sync autocorrelation's operand
       pick and product (-99 ps), then, once that was fixed, the FFT's
       twiddle products (-125 ps). At medium effort synthesis spends every
       spare picosecond of a unit on area, so its longest adders end as
       ripple chains with a few picoseconds to spare alone.
     - medium
     - An operand stage in the autocorrelation, twiddle products split on
       both halves with a sixth multiplier stage, a two-cycle DC update in
       ingress, registered lane terms in the fine timing and a split window
       check in sync (Synthesis page). The whole design still misses, on the
       equalizer's phase rotation in the last run (Status page).
     - ``make synth`` and the unit tests of the changed units in both
       simulators (``sync_*``, ``fft*`` and ``ingress_*``).
   * - R29
     - Synthesis of the whole design splits each path between two units at
       the port. Registers that drove the chest's, the equalizer's, the
       deinterleaver's and the decoder's outputs straight missed their share
       by 5.8 to 16.3 ps, because the receiving units' input logic was deep.
       The output unit's ready depended on its input beat, so one path ran
       from the decoder through ``ssn_out`` and back, and the chest's ready
       depended on the pilot beat in the same way.
     - medium
     - The chest, equalizer, demapper, deinterleaver, decoder and output unit
       take every stream through a register slice (``ssn_skid``) whose ready,
       valid and data are flops, register the decoder's pool data and their
       kill selects on entry, and drive every output from a flop. Each slice
       adds one cycle.
     - The unit tests of the six units in both simulators (``chest_*``,
       ``eq_*``, ``demap_*``, ``deint_*``, ``ldpc_*`` and ``out_*``),
       ``top_qpsk``,
       ``top_b2b_max``, ``dec_worst_z384``, ``dec_worst_z48`` and
       ``top_nant4`` (LLR and completion bounds), and ``make synth``.
   * - R30
     - The noise gain walk of the chest read its 12 frequency taps with a
       4-bit step, so ``make elab`` found a read that could pass the end of
       the array, which simulation gives as x and a netlist as any value.
     - low
     - The walk reads a 16-entry window whose upper four entries are zero,
       and the chest checker asserts that the step stays below 12 while the
       walk runs.
     - Superseded by R32 (``model_snr_accuracy``, ``top_snr``), which
       removed the noise gain walk together with its assertion. ``make
       elab``, ``chest_main``, ``chest_head``, ``chest_abort`` and
       ``chest_kill`` run on the chest without it.
   * - R31
     - The RAM wrappers built a row select from a register that is never
       reset even when the macros form a single row, and synthesis kept it,
       so the decoder's Q memory reached the APP update through a select
       with 384 loads.
     - low
     - A single row of macros drives the read data without a select.
     - ``ctl_ram_wrappers`` (both wrappers against an array model, at flop
       size, as one macro and tiled in width and depth), the unit tests of
       every unit with a macro RAM, and ``make synth``.
   * - R32
     - The pilot residual divided by its noise gain also held the channel
       estimator's own error, which the division enlarged, so ``snr_db`` read
       1.0 to 7.2 dB below the true SNR on two-path Rayleigh at 30 dB, at
       prefix 1/4 at 20 dB and at 300 Hz Doppler with causal sets at 25 dB
       (7 of 21 scenarios of ``model_snr_accuracy``). The MAC would hold such
       a link at QPSK.
     - high
     - The noise is measured on the preamble's empty odd bins in the FFT and
       the signal as the pilots' received power less that noise, neither
       depending on the coefficient sets. The chest's noise-gain path and the
       pilot residual are gone, and the coefficient format is unchanged.
     - ``model_snr_accuracy`` (22 of 23 scenarios, ``doppler_sfo`` in R33),
       ``top_snr`` (0 to 30 dB on AWGN, two-path Rayleigh and a 100 Hz
       channel against the true SNR), ``fft``, ``eq_ant1``, ``eq_ant2``,
       ``eq_ant4``, and the true SNR in every top-level burst from 0 to 30 dB
       within the leakage margin of R33.
   * - R33
     - Doppler and sampling-offset leakage into the empty bins counts as
       noise. At 300 Hz and 40 ppm it stands about 30 dB below the signal, so
       the report reads 1.4 dB low at 25 dB and about 3 dB low at 30 dB. A
       claim with a 7 dB margin let the leakage alone take 0.8 dB of the 1 dB.
     - high
     - The margin is 12 dB (at most 0.27 dB of bias) and the specification
       gives the leakage figures. Leaving out the outer half of the bins
       would cut the sampling-offset part by 6 dB but double the noise term
       of the spread, and 10 ppm already leaks only 45 dB below the signal,
       so it was not done. No fix was found for the Doppler part within a
       preamble measurement, and the miss is a known issue.
     - ``model_snr_accuracy`` fails on ``doppler_sfo`` (listed in the known
       failures). Top-level tests beyond the margin (the ``doppler_sfo``
       burst of ``top_corners``, and ``top_doppler_sfo`` in the long tier)
       compare with the floating-point receiver instead of the true SNR.
   * - R34
     - At 0 dB one burst's estimate spreads with a standard deviation of
       0.44 dB on two antennas at 1024 points with four symbols and 0.88 dB on
       one antenna at 512 points, so 2 % to 25 % of bursts fall outside
       ±1 dB. The quoted 10 dB figure was also wrong.
     - high
     - The specification gives the spread per format and SNR and states
       where the target is met (from 10 dB on every format at 1024 points).
       More noise terms at low SNR would need a second measurement, which
       was not added, and the miss is a known issue.
     - ``model_snr_spread`` (CI): 300 to 1,000 bursts per format in the
       model at 0 dB on every row of the table and at 10 dB on two, each
       spread held to the table within a 99.9 % chi-square range, and the
       share beyond ±1 dB held to what the spread predicts.
       ``top_snr_spread`` (long tier, both simulators): 100 bursts at 0 dB
       on two antennas at 1024 points through the block, each burst held to
       the floating-point report and the spread to the table. The miss
       itself is listed on the Status page.
   * - R35
     - ``noise`` in units of 256 saturates at 65535 below about 4.4 dB SNR at
       the FFT output level.
     - medium
     - None in the design. The unit and the saturation are part of the
       existing completion record, and ``snr_db`` does not use the field. The
       specification now says where it saturates, and the Status page lists
       it.
     - ``eq_ant2`` (a burst whose ``noise`` saturates, checked at exactly
       65535).
   * - R36
     - DC removal sits ahead of the derotator, so at a CFO of 0.45
       subcarrier a DC residual lands on the odd bins next to DC. A residual
       32 dB below the signal reads the SNR about 1.9 dB low at 30 dB (by the
       model, with every odd bin counted).
     - medium
     - Bins -3, -1, 1 and 3 are left out of the sum, which removes about 94 %
       of that leakage.
     - ``top_dc_residual_cfo`` and ``top_dc_residual_cfo_neg`` (CI in the
       simulator, long tier in Verilator): 30 dB, a CFO of +0.45 and -0.45
       subcarrier, and a DC offset that rises so that the specification's
       average lags it by a residual 31 dB below the signal over the whole
       burst. ``snr_db`` must read within 1 dB of the true SNR. On a copy of
       the design with those bins counted (a deliberate test bug), both
       fail, reading 2.1 and 2.3 dB low, and so does ``fft`` on three of its
       five seeds, while ``top_corners`` and ``top_dc_offset`` pass
       (Verification, section Faults planted by hand).
   * - R37
     - The design did not say where the preamble frame is derotated.
       Unrotated at a CFO of 0.45 subcarrier it would read -7 dB at 30 dB.
     - medium
     - None needed. The feeders derotate every sample from the burst start,
       the preamble included, with sync's estimate. The specification now
       names the unit.
     - ``top_corners`` (CFO of ±0.45 subcarrier and a preamble at the
       window's last sample, against the true SNR).
   * - R38
     - A burst killed before its preamble was transformed was said to report
       noise 0 and SNR 32767, against the rule that a burst without pilot
       terms reports 0 for both.
     - low
     - The text was wrong. Such a burst has no pilot terms and reports 0 for
       both.
     - ``eq_ant2`` (bursts without data report 0 and 0). At the top level
       ``top_ctl_abort`` (a burst aborted in its preamble search and one in
       the queue) and ``top_ctl_abort_head`` hold ``noise``, ``snr_db`` and
       ``sat_count`` of such bursts to 0.
   * - R39
     - ``T`` in 17 bits would wrap above 468 symbols.
     - low
     - None needed. ``nsym`` has 8 bits, so ``T`` is at most 71,400. The
       specification says so.
     - ``eq_nsym255`` (CI, both simulators): a four-antenna burst of 255
       symbols, so ``T`` reaches 71,400, with ``noise`` and ``snr_db``
       checked against the unit's model. On a copy of the design with ``T``
       in 16 bits (a deliberate test bug) it fails, reading the SNR 10.9 dB
       high, where every other equalizer test passes.
   * - R40
     - The loader started filler columns at the largest channel LLR
       (``+31`` at ``LLR_W`` 6), below the largest check message (62). A
       codeword whose other bits are confidently wrong drives a message of
       33 or more against a filler bit, flips that known zero, and its checks
       then pass the wrong sign on.
     - medium
     - Filler columns start at the largest APP value, which no check message
       can take below zero, in the loader and in the bit-exact model.
     - ``ldpc_filler`` and ``ldpc_filler_llr5``, whose codewords each carry a
       message above the old filler level against a filler bit. Run on a
       copy of the design with the previous loader, both fail (58 of about
       4,600 checks, every one a hard decision of a filler-test codeword).
   * - R41
     - A gate-level run of the 96-lane decoder from unknown state went
       unknown in its first decode. In the first iteration each lane loads
       the layer's old check word, which no write has set since reset, and
       takes the old message's magnitude as zero but its sign from that word.
       ``A + 0`` and ``A - 0`` are equal, so the silicon result does not depend
       on the word, but the gate model's adder returns an unknown Q. The
       unknown reached the convergence flags, then the engine's issue and
       done, the decoder's state and finally its input ready.
     - low
     - The old message's sign is cleared in the first iteration, as its
       magnitude already was. The convergence tracker's last-edge flags are
       also taken only with their valid, so they no longer copy the write
       side's unset register in the cycles after reset.
     - The decoder's unit testbench (``tb_ldpc_l96``, seed 1) on the
       synthesized 96-lane decoder with the cell models, started from
       unknown state, run by hand. Its data checks all pass, and no control
       register goes unknown. The testbench's schedule checks read internal
       signals that a netlist lacks, so that run is not scripted. The scripted
       run is ``make gls`` (outside CI), whose 96-lane netlist of the whole
       block went unknown in this way before the fix. It passed on the
       release's RTL, with every control output known from reset on (Status
       page). No scripted run covers the decoder's own testbench at gate
       level.
   * - R42
     - A stage that holds a whole product together with its operand select,
       a rounding add or a sum, at the full period. At the slow corner a
       16 x 16 product takes about 1.5 ns of the 1.739 ns period, so such a
       stage has no room for the wires of a full-size die. The whole design
       missed 575 MHz by 92 to 145 ps over a round of runs, and the latest
       path moved between products from run to run: the sync
       autocorrelation's operand pick, the FFT twiddle, the chest's tap window
       select in front of its frequency products, the demapper, and the
       equalizer's rotation and its numerator times the reciprocal. Each
       earlier fix had split one product by hand in its own way.
     - high
     - One two-stage multiplier, ``ssn_mul`` (partial products of A with the
       upper and lower parts of B, then their sum, output from a flop). Every
       product of two variable operands goes through it, no unit writes
       ``*`` except by a constant, and a sum behind a product that has three
       or more operands or is 24 bits or wider starts from flops. The
       deinterleaver's chunk pick is split in two levels (a registered
       winner per group of four, then the pick among the groups) with the
       same order and rate. The numbers computed are unchanged.
     - ``mul`` (both simulators), ``ssn_mul_chk`` on every instance in every
       simulation, ``formal/mul`` (bounded, in ``make formal``), every unit
       and top-level test unchanged, ``make synth`` and ``make synth-units``
       (figures on the Synthesis page).
   * - R43
     - The pilot unit numbered the carriers above DC from bin -1 instead of
       bin 1 (``diff + 1'sb1`` adds minus one), so every carrier above DC
       took a bin two below its own. The sampling-offset phase slope was then
       estimated and applied with the wrong bin on half of the band. The
       unit and top-level tests passed, because their tolerances took up the
       error, and it was found while the unit's products moved to
       ``ssn_mul``.
     - medium
     - The bin above DC is ``k - Nu/2 + 1``, as the air interface defines.
     - ``pilot_slope`` fails on the old bin in both simulators, on cpe,
       slope and the estimates on both sides of DC, and passes after the fix.
       ``pilot_clean``, ``pilot_clean_bp``, ``pilot_drift``, ``pilot_kill``
       and ``pilot_slope`` in both simulators and ``top_qpsk``, ``top_rayleigh``,
       ``top_evm``, ``top_snr``, ``top_qam256_rayleigh``, ``top_qam64`` and
       ``top_nant4`` in the simulator, run after the fix.
   * - R44
     - On the 96-lane build a 256-QAM data symbol of the smallest codewords
       (Z=48, ``kb`` 6, E=384, two codewords per group) completes up to nine
       groups, but only seven places stood between the deinterleaver and
       the decoder (two open groups, the two-entry output slice, the
       decoder's two-entry input slice and the group in decode). The last
       groups of a symbol then waited for whole decodes, and the LLRs of
       data symbol 0 left the demapper 3,160 to 3,826 cycles after the last
       sample of symbol 3, against 3,000. A two-entry spill slice met the
       bound, but the unit's layout then missed setup by 356 ps on the
       issue path behind the chunk pick, which had 13.1 ps in the release
       layout.
     - high
     - The deinterleaver's output is a queue in flops (``ssn_queue``) of
       ``SYMBOL_GROUPS`` beats, the most groups one data symbol can complete
       (9, 5 and 3 at 96, 192 and 384 lanes), besides the two open groups.
       The 104-column pool was checked against every legal format and
       holds the columns in flight. The issue path was rebuilt: the pool's
       written-flag lookup is an OR of decoded matches (it had been built
       as a priority chain through every flag), each pick level compares
       all pairs at once, every pending chunk keeps its pool column beside
       it, and a spare behind the issue register keeps the pool's ready
       away from the pick.
     - ``build_lanes96_small`` and ``build_lanes96_nine_groups`` (long tier,
       both simulators) with the LLR latency monitor and the decoder pace
       check (``+pace``), the held-decoder case of ``deint_l96`` (seed 11)
       and ``deint_l384`` (seed 6), ``deint_pool_budget``, the
       ``a_side_write_free`` and ``a_issue_place`` assertions, and the
       layout of ``ssn_deint`` (``make pnr``, Synthesis page). The most
       groups at the other widths are reached by ``build_lanes192_five_groups``
       (long tier, both simulators) and ``dec_three_groups`` (CI in the
       simulator, long tier in Verilator).
   * - R45
     - No test reached the worst cases of the two latency bounds. The bursts
       of ``build_lanes96_small`` complete at most eight groups in any data
       symbol, although nine are possible at 96 lanes (256-QAM, Z=48,
       ``kb`` 6, E=384, a group ending on carrier 0 or 1). The completion
       bound at Z=384 was tested with four 18,432-bit codewords, but with a
       lookahead of 3 symbols the last four data symbols are released
       together after the last sample, and four 18-layer codewords ending
       there leave more decoding after it (about 11,800 cycles estimated,
       against 12,000).
     - medium
     - Two tests from the specification's grouping and time-filter rules,
       whose generators assert that the burst has the case: nine completed
       groups in data symbol 23 (nsym 27, 385 codewords, lookahead 3), and
       the burst with the most decode work after its last sample at Z=384
       (``kb`` 6, E=8,080, nsym 21, lookahead 3). No RTL change.
     - ``build_lanes96_nine_groups`` (long tier, both simulators),
       ``dec_worst_cpl_lookahead3`` (CI in the simulator, long tier in
       Verilator).
   * - R46
     - With ``kb`` = 9 the loader's column stream has a gap at the filler
       column, so a write-back that lagged its read by three cycles wrote
       buffer column 5 into the one-port bank that was reading column 7 in
       that cycle. An odd column count also put the last write-backs of one
       group on the first reads of the next group on the same entry.
     - medium
     - The write-back lags the reads by three columns read, not cycles, so a
       write always falls in the other bank. The last write-backs drain
       before the decoder takes the next group, and the soft buffer's checker
       asserts in every run that no bank sees a read and a write in one cycle
       and that no column is read before the group before wrote it back.
     - ``ldpc_soft_l96`` (``kb`` 9, groups back to back on one entry with odd
       column counts, random pool stalls) in both simulators, ``soft_kb9``
       and ``soft_same_entries`` at the top level, and the checker's
       assertions in every decoder and top-level run.
   * - R47
     - A store of block X into entries 0 to 3 was missed, or killed after its
       first group, so entries 2 and 3 kept block W's LLRs as valid. The
       retransmission of X combined into W's LLRs with no flag and never
       decoded.
     - medium
     - A store burst clears the valid bits of its whole entry range when its
       header reaches the decoder, whatever its outcome. A combine into an
       entry that is not valid decodes as a store and sets
       ``soft_mismatch``.
     - ``soft_missed_store`` and ``soft_killed_store`` at the top level, and
       the store without data and the killed store of ``ldpc_soft_l96``.
   * - R48
     - A sample overrun during a combine burst wrote LLRs of overwritten
       samples into the entries that held the first transmission, so every
       codeword lost that energy.
     - low
     - A drop bit per sequence number, held by the controller from the
       overrun until the burst's trailer like a kill bit. A group whose load
       starts while its burst's drop bit is set is decoded but changes
       neither its entry nor its record.
     - ``soft_overrun`` at the top level (an overrun in a combine burst, then
       a retransmission that decodes from the first transmission's
       entries), the drop cases of ``ldpc_soft_l96`` and ``ctl_default``,
       and the drop bits in the kill proof (``formal/ctl_kill``).
   * - R49
     - ``soft_overrun`` decoded its third transmission whether or not the held
       combine wrote its groups back, because those groups carried the same
       block. A decoder that wrote overrun groups into the entries still
       passed, so the test could not fail for the fault that R48 names.
     - medium
     - The held combine sends random bits from group 5 on, whose loads the
       testbench checks to start under the drop bit. The third transmission
       runs at 12 dB, where the generator shows that all 22 codewords of
       groups 5 to 15 decode from the stored entries and fail with those
       groups written back, and it refuses any plan where the two outcomes
       agree. The soft buffer's checker asserts that a group whose load
       starts under the drop bit writes neither bank and changes no record
       until the next group starts (``drop_no_write``, ``drop_no_record``),
       and the soft buffer's ordering proof proves the same. No RTL change.
     - ``soft_overrun`` (CI, in the simulator). With the soft buffer's drop
       input forced low on a copy of the testbench (a deliberate test bug),
       20 of its 22 codewords failed. On a copy of the RTL that writes back
       whatever the drop bit (a deliberate test bug), ``drop_no_write``
       fired in ``soft_overrun`` about 86,000 cycles before its scoreboard
       found the payload wrong, in ``ldpc_soft_l96`` in both simulators, and
       the ``soft_order`` proof failed.
   * - R50
     - No top-level test killed a burst while one of its groups was loading
       into the soft buffer, so a cut load that left its entry valid was
       caught only by the decoder's own testbench.
     - medium
     - ``soft_kill_in_load`` aborts a store and a combine five cycles into
       group 1's 45-cycle load, timed from the load's start at the soft
       buffer's ports. Each retransmission must report ``soft_mismatch`` and
       decode the cut group as a store, the groups loaded before the kill
       combine, and the run fails if the kill lands outside that load. No
       RTL change.
     - ``soft_kill_in_load`` (CI, both simulators). With the soft buffer's
       kill input forced low on a copy of the testbench (a deliberate test
       bug), it failed its landing check and codewords 4 to 7 of both
       retransmissions.
   * - R51
     - The decoder's testbench accepted either value of ``combined`` and
       ``soft_mismatch`` on a killed soft burst's trailer, so a decoder that
       flagged a group dropped before its load, or lost the flag of a group
       loaded before the kill, would have passed.
     - low
     - The Interface specification states that the groups whose loads began
       before the kill add their flags, the cut one included. The generator
       takes each killed burst's flags from the soft-buffer model over those
       groups and the testbench checks them exactly. New killed combines
       tell a group dropped before its load from one whose load the kill
       cut short. No RTL change.
     - ``ldpc_soft_l96`` (both simulators), ``ldpc_soft_l384`` and
       ``ldpc_soft_llr5``.

   * - R52
     - The RAM wrappers chose the macro shape with the fewest bits, so each
       soft-buffer bank of the default build was tiled from 357 macros of
       32 x 46 (714 in the soft buffer, 1,384 in the decoder, 91 per bank at
       96 lanes). No floorplan takes hundreds of small macros for 0.9 Mbit,
       and each macro's halo made their footprint over twice their outline.
     - medium
     - Both wrappers pick the shape whose tiles, each with its LEF outline
       and the 2 um placement halo, take the least area, then the fewest
       wasted bits, then the fewest macros. Each soft bank is nine macros of
       256 x 256 at the default build and nine of 256 x 64 at 96 lanes, and
       the default build takes 698 macros instead of 1,954. The 128 x 64
       register file, with all its pins on one edge, left the channel
       estimator unroutable in three attempts, so the two-port wrapper
       leaves it out (Synthesis, section RAM macros).
     - ``make synth-units`` of every unit, ``make synth``, ``make pnr`` of
       every unit at 96 lanes (the seven whose mapping changed, the decoder
       with its soft buffer among them, and the control unit and the
       equalizer on the final tree), ``make gls``, and the RAM wrapper and
       unit tests in both simulators.
   * - R53
     - The decoder's testbench accepted either outcome for a kill within two
       cycles of a load's end, so a soft buffer that kept a cut load's entry
       valid, or cleared an ended one, passed there.
     - low
     - The testbench stops the pool port before the load's last column so
       that the load ends in a known cycle, kills from three cycles before
       that end to four after it, watches the soft buffer's inputs, and
       checks the next burst against the one outcome the specification gives
       for that timing. A run whose kills fall on one side only fails. No RTL
       change.
     - ``ldpc_soft_l96`` (both simulators). On copies of the RTL with a
       deliberate test bug (a cut load's entry kept valid, a kill in the
       load's last cycle ignored, a kill after the end clearing the entry)
       it failed on both seeds.
   * - R54
     - No top-level test told the combine's saturating add from a wrapping
       one, so a decoder whose sums wrapped could have passed every
       top-level test whose sums stay in range.
     - medium
     - ``soft_saturation`` stores and combines at 30 dB so that every sum
       saturates, then combines with a quarter of the symbols complemented.
       The generator shows that a wrapping add changes a checked payload or
       iteration count of both combines. A soft burst's ``iters_max`` can now
       be checked (``--exact-iters``), where the model gives the same count
       at every LLR scale. No RTL change.
     - ``soft_saturation`` (CI, both simulators) and its 96-lane and 5-bit
       lines. On a copy of the RTL that wraps its sums (a deliberate test
       bug) each failed on the first combine's payload. An asymmetric
       negative limit is not caught at the top level, and R56 catches it.
   * - R55
     - Several rules of the Interface specification's soft-combining section
       had no exact top-level test: a store that takes over part of an
       earlier store's range, a group mismatched by Z or by codeword count
       alone, bursts with soft off between a store and its combine, combines
       that complete ``MISSED`` or ``COEF_MISSING``, and posts exactly at and
       one past the last entry.
     - low
     - New top-level tests with model-predicted payload, flags and
       completions, and a testbench of posts at the entry limits on five
       builds. No RTL change, and none of them failed.
     - ``soft_overlap``, ``soft_group_fields``, ``soft_plain_between``,
       ``soft_nodata_combine_missed`` and the ``soft_limits`` lines (CI, in
       the simulator), their Verilator lines in the long tier.
   * - R56
     - The decoder's testbench checked the soft buffer only through hard
       decisions, iteration counts and flags, so wrong sums, write-backs or
       records that left every decode of a run unchanged would pass.
     - low
     - The generator writes the model's decoder input, saturated positions
       and entry record for every soft load. The testbench compares every
       LLR at the loader's input and as written (with bank and address), the
       column counts and the record after the load, and follows the drop,
       cut and load-end rules. No RTL change.
     - ``ldpc_soft_l96`` (both simulators), ``ldpc_soft_l384`` and
       ``ldpc_soft_llr5``. On copies of the RTL with a deliberate test bug (a
       negative limit of -2^(``LLR_W``-1), a wrapping add) each failed at
       burst 3, column 0, on every seed.
