Synthesis
=========

``make synth`` synthesizes the default build (two antennas, 384 lanes,
``LLR_W`` 6, ``DESC_DEPTH`` 16) at the ASAP7 slow corner against one 575 MHz
clock and prints a table of cells, area, flops, RAM macros and worst slack per
unit. The tools behind it and their versions are listed in ``tools/README.rst``.
Reports and the netlist are written to ``$(BUILD)/synth``. The target fails
when synthesis fails or when a report, or a unit's part of one, is missing. It
does not fail on negative slack: the table says which units miss.

Each unit is kept as a module with the ports of its text and built on its own,
as layout will take it unit by unit. RAM wrappers above 4,096 bits are mapped
to the platform's fakeram and fakeregfile macros, as described in
``rtl/common/ssn_ram_1p.sv`` and ``rtl/common/ssn_ram_1r1w.sv``. Smaller
arrays are flops.

Constraints
-----------

The constraints are in ``syn/ssn_top.sdc``.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk_i``
     - 1,739 ps (575 MHz)
   * - Setup uncertainty
     - 50 ps, for clock skew and the wires that layout adds
   * - Hold uncertainty
     - 20 ps
   * - Input delay, every input but the clock
     - 522 ps maximum, 87 ps minimum (30% and 5% of the period)
   * - Output delay, every output
     - 522 ps maximum, 0 ps minimum
   * - Input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 2 fF

There is one timing exception. ``rst_ni`` is a false path, because before
placement the reset net reaches every register without a buffer tree. The
reset's recovery and removal checks must be timed again after clock tree
synthesis, in layout, without that line.

Results
-------

The figures below are from one run of ``make synth`` at its default settings
(medium effort, buffer trees built into the netlist) with ``SYNTH_THREADS=2``
on a loaded 8-core machine. It took 9 minutes 43 seconds and 1.7 GB. Slacks
are those of the synthesis estimate of the layout (wires by a rough
placement, buffered high-fanout nets, an estimated clock tree), not of a
routed design. The "inner" column is the worst path that starts and ends at
registers or macros inside the unit. The "ports" column is the worst path that
starts or ends at a port of the unit, timed against the share of the period
that synthesis gave that side of the port. The whole-design row times all
units together, including the paths between them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - Flops
     - RAM macros
     - Inner slack (ps)
     - Port slack (ps)
   * - ``ssn_ctl``
     - 28,231
     - 4,236
     - 7,398
     - 0
     - 9.3
     - 0.1
   * - ``ssn_ingress``
     - 18,328
     - 8,558
     - 5,561
     - 16
     - 2.9
     - -9.7
   * - ``ssn_sync``
     - 92,409
     - 19,629
     - 17,784
     - 16
     - 47.9
     - 6.6
   * - ``ssn_fft``
     - 79,023
     - 25,635
     - 19,270
     - 60
     - 24.1
     - 15.1
   * - ``ssn_pilot``
     - 50,459
     - 10,456
     - 10,179
     - 46
     - 21.4
     - 3.4
   * - ``ssn_chest``
     - 286,153
     - 55,551
     - 38,932
     - 192
     - 24.1
     - -8.9
   * - ``ssn_eq``
     - 76,364
     - 10,702
     - 12,986
     - 0
     - 10.1
     - -7.7
   * - ``ssn_demap``
     - 39,032
     - 5,141
     - 4,447
     - 0
     - 29.9
     - 64.4
   * - ``ssn_deint``
     - 77,746
     - 23,868
     - 14,742
     - 231
     - 11.2
     - -16.1
   * - ``ssn_ldpc``
     - 342,493
     - 110,703
     - 59,525
     - 670
     - 17.6
     - -17.4
   * - ``ssn_out``
     - 7,172
     - 1,773
     - 1,457
     - 9
     - 55.5
     - 25.9
   * - Whole design
     - 1,097,410
     - 276,251
     - 192,281
     -
     - -104
     -

Every unit meets the clock on its own paths between registers, but the whole
design misses it by 104 ps. Timed together, the units get wires across the
whole die. The latest path of the whole design is the equalizer's phase
rotation (``u_eq/g_lane[1].u_lane.sin_mag_s1`` to ``rot_qs_s2``), which has
over 10 ps to spare in the unit's own estimate and so loses more than 110 ps
in the whole. Synthesis names only
that one path of the whole-design timing, so the families behind it are read
from the units' own estimates. Those with the least slack between registers
are the ingress derotator's CORDIC steps (``u_rotate.g_iter[2].step_q`` to
``g_iter[3].step_q``, 2.9 ps), the controller's completion counters
(``u_burst.done_seq_q`` to ``u_regs.counter_q``, 9.3 ps), the equalizer's
reciprocal denominator (``h_ii_s4`` to ``den_s5``, 10.1 ps), the
deinterleaver's chunk pick (``u_rows.main_op_q`` to ``picked_q``, 11.2 ps), the
decoder's read row into the check-node lanes (``u_q_ram.read_row_q`` to
``u_cnu.wr2_app_o``, 17.6 ps), the pilot unit's vectoring CORDIC (``u_phase.g_angle[2].u_angle.y_q[10]`` to
``y_q[11]``, 21.4 ps) and
the chest's tap window in front of the frequency products (``token_q`` to
``fpart_s8``, 24.1 ps).

Note that layout goes unit by unit, so a unit's own estimate is the closer
model of what layout will see, and the whole-die wires of the whole-design
row are pessimistic for it. The requirement is set on the whole-design
figure, so the miss stays listed on the Status page.

Synthesis builds the buffer trees of high-fanout nets into the netlist
instead of leaving them to layout, so the whole design is timed with the same
repair that each unit was built with. Layout still removes and rebuilds them
at placement. The settings that were tried, and why this one was kept, are
described with the tools.

What synthesis changed
----------------------

The first full runs missed the clock on these paths of the units we own. Each
was fixed by pipelining or by restructuring the logic, and the unit's own
tests pass in both simulators after the change.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Slack before
     - Fix
   * - ``ssn_eq``
     - ``h_s3`` to ``mrc_ii_s4``, the 16 x 17 products of ``conj(H)·Y``
     - -104 ps (whole design)
     - Stage 4 keeps two partial products per term, on the upper 9 and lower 8
       bits of ``Yr``. Stage 5 adds the halves into its sums. Latency is
       unchanged.
   * - ``ssn_deint``
     - ``u_pool.s3_merge_q`` to the slice banks' data pins
     - -13.8 ps
     - The merged word is registered in a fourth stage before the write. The
       read-modify-write hazard check and the decoder's read grant also wait
       for the fourth stage.
   * - ``ssn_deint``
     - ``u_rows.stamp_q`` to ``u_rows.issue_op_q``, the age compare and the
       16-way pick
     - -10.5 ps
     - Each pending chunk counts its own age in a register, so the pick starts
       from flops instead of a subtraction.
   * - ``ssn_deint``
     - ``ldpc_deint_free_valid_i`` to ``free_q``, through the decoder
     - -6.2 ps (at the unit's port)
     - Freed columns are registered on entry and counted one cycle later.
   * - ``ssn_chest``
     - ``window_q`` to ``fprod_s8``, the 18 x 16 products of the frequency
       filter
     - -100 ps (whole design, after the fixes above)
     - Each product takes two stages, partial products on the upper and lower
       byte of the tap and then their sum. The pipeline grows from 13 to 14
       stages, and an 840-carrier pass from 445 to 446 cycles.
   * - ``ssn_chest``
     - ``g_ant[0].u_ant.tprod_s3`` to ``tre_s4``, the time filter's 33-bit
       difference of products
     - -29.5 ps
     - The two-operand sums of both filters are carry-select adders
       (``ssn_chest_add``), after the frequency filter's difference of
       products had shown the same ripple-carry chain (-26.0 ps). No register
       or stage is added. The unit's worst path between registers is now the
       tap window's select in front of the frequency products (``token_q[7]``
       to ``fpart_s8``), 7.3 ps. Synthesized alone, the chest misses by 6.9 ps
       on that path.
   * - ``ssn_pilot``
     - ``u_phase.g_angle[0].u_angle.y_q[5]`` to ``x_q[6]``, two vectoring
       CORDIC iterations
     - -145 ps (whole design)
     - The vectoring CORDICs take one iteration per stage, because each
       direction is the sign of the previous sum. This adds 1,454 flops, and
       the phase terms take 16 cycles more, so the unit's SYM beat leaves 144
       cycles after the FFT's (budget 150).
   * - ``ssn_pilot``
     - ``u_derotate.angle_q[1]`` to ``y_q[2]``, two rotating CORDIC
       iterations per stage
     - -102 ps (whole design)
     - The residual angle runs one stage ahead of ``x`` and ``y``, so every
       stage takes its two directions from flops. Still two iterations per
       stage, and the SYM beat still leaves 144 cycles after the FFT's.
   * - ``ssn_eq``
     - ``mrc_qq_s4`` to ``num_i_s5``, the four-operand sum of stage 5
     - -3.6 ps
     - Stage 5 sums the upper and lower partial products apart, stage 6 joins
       them, and the antenna sums move to stages 7 and 8. The lane keeps its
       15 stages.
   * - ``ssn_eq``
     - ``sin_mag_s1`` to ``rot_is_s2``, the phase rotation's products
     - -90 ps (whole design)
     - Each antenna takes its own copy of the phasor magnitudes (zero when
       masked), which cuts the shared fan-out of the multipliers (60 flops).
   * - ``ssn_ctl``
     - ``u_track.walk_seq_q`` to ``walk_deadline_q``
     - -0.3 ps
     - The walker registers the stamp it reads and, separately, the cycle
       count less the timeout, so the read and the add fall in different
       cycles. The kill timing is unchanged.
   * - ``ssn_deint``
     - ``u_rows.start_age_q`` to ``u_rows.issue_op_q``, the 16-way pick
     - -2.8 ps
     - The pick's result is registered as an index, and the chunk moves to
       the issue register one cycle later. A picked chunk keeps its slot
       until then but is no longer a candidate. The order and the rate of one
       chunk per cycle are unchanged.
   * - ``ssn_fft``
     - ``adv``, the pipeline-wide enable, to 5,547 register data pins
     - 61 ps to spare, too little for layout
     - Every sample carries a valid tag, and each butterfly, rotation and
       multiplier moves on its own input valid. The largest enable left
       reaches 60 flop bits. Synthesized alone, ``ssn_fft`` went from -56.7
       ps to +1.7 ps.
   * - ``ssn_sync``
     - ``u_acorr.step_q`` to ``u_acorr.mul2_q``, the operand pick in front of
       the autocorrelation's 16 x 16 products
     - -99 ps (whole design)
     - An operand stage registers the antenna pick and the operand order of
       the four products, so the multipliers start from flops. The products
       of a sample set drain one cycle later, well inside the 18 cycles
       between sets.
   * - ``ssn_sync``
     - ``bind_valid_q`` to ``sync_ctl_bind_valid_o``, answered by the
       controller's bank match in the same cycle
     - -19.6 ps (at the unit's port)
     - The controller registers the request, matches it in the next cycle
       and answers from a register, ``BIND_LAT`` (2) cycles after the
       request. Sync registers the answer and decides three cycles after its
       pulse.
   * - ``ssn_ingress``
     - ``sync_time_q`` to ``ingress_sync_time_o``, into sync's window and
       slot compares
     - -16.0 ps (at the unit's port)
     - Sync registers its samples, time stamps, settings and kill bits on
       entry, checks a taken descriptor one cycle later from its register
       and sends its decisions through a register slice.
   * - ``ssn_ctl``
     - ``u_regs.slot_len_q`` and ``slot_next_q`` to ``ctl_cfg_o``, into the
       ingress slot logic, and ``detect_q`` into sync's threshold product
     - -12.1 ps (at the unit's port)
     - Ingress, sync and the FFT register the settings they use on entry.
       Ingress also registers the kill bits and passes sync's decisions
       through a register slice, and a TRL beat carries its own drop mark.
   * - ``ssn_fft``
     - ``u_merge.u_out.main_q`` to ``fft_pilot_beat_o``, into the pilot
       unit's preamble arithmetic
     - -0.6 ps (at the unit's port)
     - The pilot unit takes its bins through a register slice and registers
       the kill bits. Its SYM beat leaves 145 cycles after the FFT's (budget
       150).
   * - ``ssn_fft``
     - ``u_cmul.a2_im_q`` to ``u_cmul.ir_hi_q``, the twiddle products
     - -125 ps (whole design, after the fixes above)
     - The twiddle is split into high and low halves as well as the data, so
       each product is at most 13 x 10 bits, and a stage joins the halves.
       The multiplier takes six stages instead of five, which adds four
       cycles to each pipeline.
   * - ``ssn_ingress``
     - ``dc_im_q`` to ``dc_im_q``, the DC estimate's three-operand update
     - 1.5 ps
     - The update takes two cycles, the step and then the sum. Sample sets
       are at least 18 cycles apart, so the removed offset is unchanged.
   * - ``ssn_ctl``
     - ``u_regs.backoff_q`` to ``ctl_cfg_o`` into the FFT, and
       ``ctl_time_q`` to ``ingress_ctl_time_o`` into the controller's
       timeout compare
     - -1.7 ps and -10.4 ps (at the units' ports)
     - The FFT registers the backoff on entry, and the controller registers
       the ingress time stamp and event pulses on entry. Timeouts and
       counters follow one cycle later.
   * - ``ssn_sync``
     - ``u_fine.s2_q_q`` to ``u_fine.lane_im_q``, the sample's fan-out to the
       96 fine-timing lanes and their three-operand accumulation
     - 20.4 ps
     - Each lane sums its two terms into a register, and the accumulators
       add that in the next cycle. Fine timing ends one cycle later.
   * - ``ssn_sync``
     - ``window_start_q`` to ``in_window_q``, the 32-bit window check of the
       decision
     - 19.2 ps
     - The offset from the window start is registered in the first result
       step and compared in the second. The decision leaves at the same
       step as before.

Every negative slack in the port column is a path that leaves or enters a unit
through a register and a wire, timed against the share of the period that
synthesis gave the unit on that side. The whole-design row times these paths
in full.

At medium effort, synthesis builds adders as small as the clock seems to
allow, which is why several of these paths end in ripple-carry chains. We
synthesized ``ssn_chest`` alone at high effort as a check, and it still missed
by 101 ps (against 185 ps at medium effort, with ``ssn_chest_ant`` kept as a
module in both runs), so effort alone does not close the chest.

Storage
-------

The team's guide keeps storage above 1,000 bits out of flops. The feeder FIFO
and the decoder's job queue are held in ``ssn_fifo_ram``, a FIFO on a
``ssn_ram_1r1w`` with an output stage of two flops, so they go to macros
wherever the wrapper maps them. The arrays that stay in flops are these.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array
     - Flops
     - Reason
   * - ``ssn_deint``
     - ``u_rows.asm_q``, the chunk each row assembles
     - 2,304
     - Written one lane per row and symbol, all rows in one cycle, which
       would need a write mask that the wrappers do not have.
   * - ``ssn_deint``
     - ``u_rows.main_data_q`` and ``start_data_q``, pending chunks
     - 2,304 each
     - On a codeword's last symbol up to 16 chunks are written in one cycle.
       A bank per row would take two writes at a codeword boundary and hold
       only 576 bits, which the wrapper builds from flops anyway.
   * - ``ssn_ldpc``
     - ``u_out.u_out``, the output queue
     - 1,368
     - Two entries, which are exactly the FIFO's output stage, so nothing is
       left for a RAM.

The channel estimator's enable (``en`` in ``ssn_chest``) comes straight from
the output slice's ``spare_valid_q`` and meets the clock with 810 ps to spare
through its tree, by an earlier run. It was left as it is.
