Design
======

The block is a chain of eleven units on one clock. Samples enter
``ssn_ingress``, which removes DC, stamps them and keeps the last 2048 of each
antenna in a history RAM. ``ssn_sync`` watches the live samples inside each
descriptor's window and tells the ingress feeders where the preamble starts and
what the CFO is. The feeders read the burst back from the history, derotate it
and stream it into the FFT pipelines of ``ssn_fft``, which write each symbol's
bins into a four-slot ring per antenna and pass pilot and preamble bins to
``ssn_pilot``. ``ssn_chest`` filters the pilots in time and frequency, and
``ssn_eq`` reads the ring in step with it, combines the antennas and hands
equalized symbols to ``ssn_demap``. ``ssn_deint`` undoes the interleaver and the
rate matching into the column pool, ``ssn_ldpc`` decodes codeword groups from the
pool, and ``ssn_out`` packs and checks the payload and hands each burst's
trailer to ``ssn_ctl``, which writes the completion record. When firmware asks
for soft combining, the decoder adds the LLRs that its soft buffer kept from
earlier transmissions of the same codewords before it decodes.

::

   s_axis_ant ─> ingress ──samples──> sync
                  │  history  <─start─┘
                  v feeders
                 fft ──bins──> pilot ──> chest
                  │ ring                  │ H
                  └────────────────────> eq ──> demap ──> deint ──> ldpc ──> out ──> m_axis
   s_axil ─> ctl ── descriptors ─> sync                      pool            │
              ^──────────────────── trailers ─────────────────────────────────┘

Every burst travels the chain as a header beat, its data and a trailer beat,
all carrying the burst context ``ssn_burst_t``. The header carries the
descriptor, the sequence number and what sync found. The trailer carries the
same context with the results gathered on the way. A burst that completes
without data (missed, late, coefficients missing, aborted in the queue) still
passes every unit as a header and a trailer, so completions leave in order
without a reorder buffer.

Links between units
-------------------

Every link is a valid/ready stream with a packed-struct beat from ``ssn_pkg``,
named ``<source>_<destination>_<meaning>`` at the top level. A beat moves in a
cycle in which both valid and ready are high. A source never drops valid
before the beat moves and never changes the beat while valid is high.

.. list-table::
   :header-rows: 1

   * - Link
     - Signals
     - Beats
   * - ingress to sync
     - ``ingress_sync_valid``, ``ingress_sync_sample[NANT]``,
       ``ingress_sync_time``
     - One sample set per port sample, DC removed, no ready
   * - ctl to sync
     - ``ctl_sync_valid/ready``, ``ctl_sync_burst``
     - Head descriptor with its sequence number. ``flags.aborted`` marks a
       descriptor aborted in the queue.
   * - sync and ctl, binding
     - ``sync_ctl_bind_valid``, ``sync_ctl_bind_set``, ``ctl_sync_bind_ok``,
       ``ctl_sync_bind_bank``
     - Pulse in the cycle the window opens. The controller registers the
       request and answers from a register ``BIND_LAT`` (2) cycles later, and
       the answer already counts the binding.
   * - sync to ctl, schedule
     - ``sync_ctl_sched_valid``, ``sync_ctl_sched_seq``, ``sync_ctl_sched_last``
     - One pulse per burst, in order, with the sample count of its last sample,
       or the current count for a burst without data
   * - sync to ingress
     - ``sync_ingress_valid/ready``, ``sync_ingress_burst``
     - One beat per burst with start, CFO, scale, power and noise filled in
   * - ingress to fft
     - ``ingress_fft_valid/ready[P]``, ``ingress_fft_beat[P]``
     - Per FFT pipeline ``p`` (antennas ``2p`` and ``2p+1``): HDR, then for the
       preamble and each data symbol every sample index from 0 to
       ``N + CP - 1``, the even antenna's sample before the odd one's when both
       are in the mask, then TRL. The feeder sets ``flags.drop`` in the TRL on
       a history overrun.
   * - fft to pilot
     - ``fft_pilot_valid/ready``, ``fft_pilot_beat``
     - HDR; preamble bins on even used bins of every active antenna, then a SYM
       beat with ``pre`` set; for each data symbol its pilot bins of every
       active antenna, then a SYM beat once the symbol is in the ring; TRL
   * - eq reads the ring
     - ``eq_fft_ring_rd_en``, ``eq_fft_ring_rd_slot``, ``eq_fft_ring_rd_pair``,
       ``fft_eq_ring_rd_data[NANT][2]``
     - Carriers ``2·pair`` and ``2·pair+1`` of every antenna, two cycles after
       the request, never stalled. Data symbol ``n`` lives in slot ``n mod 4``.
   * - eq frees a slot
     - ``eq_fft_ring_free_valid``, ``eq_fft_ring_free_slot``
     - Pulse after the last read of a symbol. The FFT writes a slot only while
       it is free.
   * - pilot to chest
     - ``pilot_chest_valid/ready``, ``pilot_chest_beat``
     - HDR; per data symbol one beat per pilot grid point with the corrected
       estimates of every antenna, then a SYM beat with CPE and slope; TRL
   * - chest to eq
     - ``chest_eq_valid/ready``, ``chest_eq_beat``, ``chest_eq_h[NANT][2]``
     - HDR; per data symbol in order ``Nu/2`` beats for pairs 0 up, ``last`` on
       the final pair; TRL
   * - chest to ctl
     - ``chest_ctl_release_valid``, ``chest_ctl_release_bank``
     - Pulse when the trailer of a burst with ``bound`` set leaves the chest
   * - ctl to chest
     - ``ctl_chest_coef_we``, ``ctl_chest_coef_bank``, ``ctl_chest_coef_addr``,
       ``ctl_chest_coef_data``
     - Accepted coefficient window writes
   * - ctl to chest, lookahead
     - ``ctl_chest_lookahead[2]``
     - Lookahead L of each bank, from its last commit
   * - eq to demap
     - ``eq_demap_valid/ready``, ``eq_demap_beat``
     - HDR; data carriers in carrier order, one or two per beat from lane 0,
       ``last`` on a symbol's final beat; TRL with noise and SNR
   * - demap to deint
     - ``demap_deint_valid/ready``, ``demap_deint_beat``,
       ``demap_deint_llr[2][8]``
     - As eq to demap, with ``LLR_W``-bit LLRs per QAM symbol and bit, zero above
       Qm
   * - deint to ldpc
     - ``deint_ldpc_valid/ready``, ``deint_ldpc_beat``
     - HDR; one DATA beat per codeword group once its columns are final; TRL
   * - ldpc reads the pool
     - ``ldpc_deint_rd_valid/ready``, ``ldpc_deint_rd_col``,
       ``deint_ldpc_rd_data[LANES]``
     - All lanes of one pool column, two cycles after the accepting cycle.
       Chunks that the stream never wrote read as zero.
   * - ldpc frees the pool
     - ``ldpc_deint_free_valid``, ``ldpc_deint_free_cols``
     - Frees that many columns at the pool's tail, in ring order
   * - ldpc to out
     - ``ldpc_out_valid/ready``, ``ldpc_out_beat``, ``ldpc_out_bits[LANES]``
     - HDR; per codeword in order its columns 0 to ``kb-1``, Z hard decisions in
       bits ``Z-1:0``; TRL
   * - out to ctl
     - ``out_ctl_valid``, ``out_ctl_burst``
     - Trailer with every unit's results, no ready (the credit rule keeps room)
   * - ctl to every unit
     - ``ctl_kill[256]``, ``ctl_cfg``
     - Kill bit per sequence number, settings from the registers
   * - ctl to ldpc
     - ``ctl_drop[256]``
     - Drop bit per sequence number, from a history overrun until the trailer

A group's pool layout is fixed. Stored column ``t`` of a group (``t`` from 0 to
``stored_cols - 1``) sits at pool column ``(first_col + t) mod 104``. It holds
codeword column ``t + 2`` for ``t < kb - 2`` and ``t + 12 - kb`` above. Codeword
``i`` of the group occupies lanes ``i·Z`` to ``(i+1)·Z - 1``, and lane ``r`` of
that slice is bit ``col·Z + r`` of the codeword.

Kill and ownership
------------------

``ssn_ctl`` sets the kill bit of a sequence number that is in the chain when
firmware aborts it or its timeout expires, and clears it when that trailer
arrives. A unit that holds data of a killed burst drops it and forwards the
header and trailer as usual. A unit that owns a ring slot or pool columns of a
killed burst frees them in the normal order, so every slot and column has
exactly one owner at every moment.

Timing structure
----------------

At the slow corner, stages that held a product together with an operand
select, a rounding add or a sum made the whole design miss the 1.739 ns
period by 92 to 145 ps in synthesis (Design review, row R42), so no stage
holds both now. Every product of two variable operands therefore goes
through one shared multiplier, ``ssn_mul`` in ``rtl/common``. Its first stage
holds the partial products of A with the upper and lower parts of B, its second
their sum, and the product leaves from a flop two enabled cycles after its
operands. No unit writes ``*`` except by a constant. A sum behind a product that
has three or more operands, or is 24 bits or wider, starts from flops, so the
operand selects, roundings and sums around a product each take a stage of their
own. The whole design still misses the period in synthesis, by 172 ps
(Synthesis, section Results).

Every stream between units passes a register slice (``ssn_skid``) or a register
on entry, and every unit output comes from a flop, so no path crosses from one
unit into the next. The sample ports' ready, ``s_axis_ant_tready_o``, is an
exception. It is ``rst_ni`` itself and leaves the block.
