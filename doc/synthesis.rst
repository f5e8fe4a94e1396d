Synthesis
=========

``make synth`` synthesizes the default build (two antennas, 384 lanes,
``LLR_W`` 6, ``DESC_DEPTH`` 16) at the ASAP7 slow corner against one 575 MHz
clock and prints a table of cells, area, flops, RAM macros and worst slack per
unit. The tools behind it and their versions are listed on the Tools page in
``tools/``.
Reports and the netlist are written to ``$(BUILD)/synth``. The target fails
when synthesis fails or when a report, or a unit's part of one, is missing. It
does not fail on negative slack: the table says which units miss.

Each unit is kept as a module with the ports of its text and built on its own,
as layout will take it unit by unit. RAM wrappers above 4,096 bits are mapped
to the platform's fakeram and fakeregfile macros, as described under RAM
macros below and in ``rtl/common/ssn_ram_1p.sv`` and
``rtl/common/ssn_ram_1r1w.sv``. Smaller arrays are flops.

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

RAM macros
----------

Above 4,096 bits each RAM wrapper tiles its array from the one macro shape
whose tiles cover the least area in the layout, counting for each macro its
LEF outline and the 2 um halo that layout keeps clear on every side
(``MACRO_PLACE_HALO`` in ``pnr/config.mk``). A tie goes to the shape that
wastes fewer bits, then to fewer macros. The halo is what makes a few large
macros win: a soft-buffer bank of the default build takes nine macros of
256 x 256 (29,502 um² with their halos, 25,137 um² without) instead of the
357 of 32 x 46 (54,698 um² with halos, 24,311 um² without) that the earlier
rule, the fewest macro bits, chose. The two-port wrapper leaves the 128 x 64
register file out of its shapes. All 210 of its pins sit on one short edge,
and with the channel estimator's memories on 72 of them the router left
5,460 spacing faults on metal 4 at those edges, and 6,219 and 4,342 with
halos of 4 and 8 um (``make pnr PNR_UNITS=ssn_chest`` on commit
``4bc9737``). Without it those memories keep the 32 x 46 register files of
the earlier rule, which route clean.

The table gives every memory above 4,096 bits at the default and the 96-lane
build. Words x bits is per instance, with the number of instances in front,
and the last but one column is the bits of one instance over the bits of its
macros. The last column is the shape and the macro count of the earlier rule.
The shapes and counts are read from the netlists of ``make synth`` (the
default build) and ``make gls`` (the 96-lane build) on commit ``4bc9737``,
and agree with those of ``make synth-units`` and of the synthesis for layout
in ``make pnr``. The channel estimator's rows and the totals are from the
same two targets on commit ``7759fa6``, which left out the 128 x 64 register
file. The earlier rule's column is worked out from that rule, and
its totals per unit match the macro counts of the earlier runs. The
controller, the equalizer and the demapper hold no array above 4,096 bits.

.. list-table::
   :header-rows: 1

   * - Unit
     - Memory
     - Build
     - Words x bits
     - Shape
     - Macros
     - Bits used / macro bits
     - Earlier rule
   * - ``ssn_ingress``
     - ``g_hist[a].u_ram``, sample history per antenna
     - both
     - 2 x (2,048 x 32)
     - ``fakeram7_2048x39``
     - 2 x 1 = 2
     - 65,536 / 79,872
     - ``fakeram7_256x32``, 16
   * - ``ssn_sync``
     - ``u_acorr.g_buf[a].u_ram``, sample buffer per antenna
     - both
     - 2 x (2,048 x 32)
     - ``fakeram7_2048x39``
     - 2 x 1 = 2
     - 65,536 / 79,872
     - ``fakeram7_256x32``, 16
   * - ``ssn_fft``
     - ``u_bf.g_ram`` banks of stage 0
     - both
     - 2 x (512 x 34)
     - ``fakeram7_256x34``
     - 2 x 2 = 4
     - 17,408 / 17,408
     - the same
   * - ``ssn_fft``
     - ``u_bf.g_ram`` banks of stage 1
     - both
     - 2 x (256 x 36)
     - ``fakeram_256x64``
     - 2 x 1 = 2
     - 9,216 / 16,384
     - ``fakeram_64x20``, 16
   * - ``ssn_fft``
     - ``u_bf.g_ram`` banks of stage 2
     - both
     - 2 x (128 x 40)
     - ``fakeram7_128x64``
     - 2 x 1 = 2
     - 5,120 / 8,192
     - ``fakeram_64x20``, 8
   * - ``ssn_fft``
     - ``u_ring.g_ant[a].g_slot[s].g_bank[b].u_ram``, output ring
     - both
     - 16 x (420 x 32)
     - ``fakeram7_256x32``
     - 16 x 2 = 32
     - 13,440 / 16,384
     - the same
   * - ``ssn_pilot``
     - ``g_ant[a].u_reference``, reference per antenna
     - both
     - 2 x (280 x 64)
     - ``fakeram7_128x64``
     - 2 x 3 = 6
     - 17,920 / 24,576
     - ``fakeram_64x22``, 30
   * - ``ssn_pilot``
     - ``g_buffer[a].u_buffer``, pilot buffer per antenna
     - both
     - 2 x (70 x 96)
     - ``fakeram7_128x64``
     - 2 x 2 = 4
     - 6,720 / 16,384
     - ``fakeram7_64x25``, 16
   * - ``ssn_chest``
     - ``g_ant[a].u_ant.g_slot[s].u_hist``, pilot history
     - both
     - 8 x (280 x 32)
     - ``fakeregfile_32x46``
     - 8 x 9 = 72
     - 8,960 / 13,248
     - the same
   * - ``ssn_chest``
     - ``u_coef.g_copy[c].g_freq[i].u_freq``, frequency filter taps
     - both
     - 24 x (144 x 32)
     - ``fakeregfile_32x46``
     - 24 x 5 = 120
     - 4,608 / 7,360
     - the same
   * - ``ssn_deint``
     - ``u_pool.g_bank[b].u_ram``, pool banks
     - default
     - 8 x (104 x 288)
     - ``fakeram7_128x64``
     - 8 x 5 = 40
     - 29,952 / 40,960
     - ``fakeram7_64x21``, 224
   * - ``ssn_deint``
     -
     - 96 lanes
     - 2 x (104 x 288)
     - ``fakeram7_128x64``
     - 2 x 5 = 10
     - 29,952 / 40,960
     - ``fakeram7_64x21``, 56
   * - ``ssn_deint``
     - ``u_pool.u_side``, side entries
     - both
     - 16 x 288
     - ``fakeregfile_32x46``
     - 7
     - 4,608 / 10,304
     - the same
   * - ``ssn_ldpc``
     - ``g_soft.u_soft.g_bank[b].u_ram``, soft buffer banks
     - default
     - 2 x (200 x 2,304)
     - ``fakeram7_256x256``
     - 2 x 9 = 18
     - 460,800 / 589,824
     - ``fakeram_32x46``, 714
   * - ``ssn_ldpc``
     -
     - 96 lanes
     - 2 x (200 x 576)
     - ``fakeram_256x64``
     - 2 x 9 = 18
     - 115,200 / 147,456
     - ``fakeram_32x46``, 182
   * - ``ssn_ldpc``
     - ``u_app_ram``, posterior LLRs
     - default
     - 52 x 3,456
     - ``fakeregfile_64x64``
     - 54
     - 179,712 / 221,184
     - the same
   * - ``ssn_ldpc``
     -
     - 96 lanes
     - 52 x 864
     - ``fakeregfile_64x64``
     - 14
     - 44,928 / 57,344
     - ``fakeregfile_32x46``, 38
   * - ``ssn_ldpc``
     - ``u_core.g_check_bank[b].u_check_ram``, check messages
     - default
     - 4 x (42 x 2,592)
     - ``fakeregfile_64x64``
     - 4 x 41 = 164
     - 108,864 / 167,936
     - ``fakeregfile_32x46``, 456
   * - ``ssn_ldpc``
     -
     - 96 lanes
     - 1 x (42 x 2,592)
     - ``fakeregfile_64x64``
     - 41
     - 108,864 / 167,936
     - ``fakeregfile_32x46``, 114
   * - ``ssn_ldpc``
     - ``u_core.u_q_ram``, message queue
     - default
     - 32 x 6,933
     - ``fakeregfile_32x46``
     - 151
     - 221,856 / 222,272
     - the same
   * - ``ssn_ldpc``
     -
     - 96 lanes
     - 32 x 1,749
     - ``fakeregfile_32x46``
     - 39
     - 55,968 / 57,408
     - the same
   * - ``ssn_ldpc``
     - ``u_out.u_hd_ram``, hard decisions
     - default
     - 32 x 384
     - ``fakeregfile_32x46``
     - 9
     - 12,288 / 13,248
     - the same
   * - ``ssn_ldpc``
     -
     - 96 lanes
     - 32 x 96
     - flops (3,072 bits)
     - 0
     -
     - the same
   * - ``ssn_out``
     - ``u_buffer``, output buffer
     - both
     - 20 x 384
     - ``fakeregfile_32x46``
     - 9
     - 7,680 / 13,248
     - the same

In all, the default build takes 698 macros instead of 1,954, of which the
decoder 396 instead of 1,384, and the 96-lane build 384 instead of 775, of
which the decoder 112 instead of 373.

Results
-------

The latest run of ``make synth`` at its default settings (medium effort,
buffer trees built into the netlist) with ``SYNTH_THREADS=2`` was on commit
``7759fa6``, the final tree with soft combining and the RAM shapes picked by
footprint, beside layout runs and simulations. The whole design missed the
clock by 128 ps, on the input unit's feeder rotator
(``u_ingress/g_feeder[0].u_feeder.u_rotate.g_iter[16].step_q`` to
``prod_y_q``, an angle step into the y product), and the module estimates of
``ssn_ingress`` (-25.0 ps, the same path), ``ssn_deint`` (-6.1 ps),
``ssn_chest`` (-3.4 ps) and ``ssn_out`` (-1.0 ps) missed between registers.
The run on commit ``4bc9737``, whose RTL differs only in the channel
estimator's register file shape, missed by 116 ps on the same path. Alone,
every unit meets its own estimate between registers (``make synth-units``,
below). The columns are those of the table after it, which is explained
there.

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
     - 29,775
     - 4,486
     - 7,846
     - 0
     - 16.9
     - 0.7
   * - ``ssn_ingress``
     - 18,651
     - 9,829
     - 5,777
     - 2
     - -25.0
     - -29.8
   * - ``ssn_sync``
     - 100,760
     - 22,025
     - 19,355
     - 2
     - 4.9
     - 4.1
   * - ``ssn_fft``
     - 82,474
     - 26,652
     - 19,023
     - 40
     - 6.0
     - 8.9
   * - ``ssn_pilot``
     - 50,794
     - 11,221
     - 10,739
     - 10
     - 19.3
     - -3.7
   * - ``ssn_chest``
     - 276,303
     - 55,154
     - 41,205
     - 192
     - -3.4
     - -5.5
   * - ``ssn_eq``
     - 83,891
     - 12,275
     - 16,774
     - 0
     - 32.7
     - 5.7
   * - ``ssn_demap``
     - 43,818
     - 6,076
     - 7,265
     - 0
     - 9.6
     - 10.0
   * - ``ssn_deint``
     - 76,373
     - 25,005
     - 15,516
     - 47
     - -6.1
     - -14.5
   * - ``ssn_ldpc``
     - 404,006
     - 167,986
     - 72,884
     - 396
     - 18.7
     - -15.5
   * - ``ssn_out``
     - 11,831
     - 2,568
     - 3,151
     - 9
     - -1.0
     - -6.9
   * - whole design
     - 1,178,676
     - 343,277
     - 219,535
     - 698
     - -128
     -

The figures below are from one run of ``make synth`` at its default settings
(medium effort, buffer trees built into the netlist) with ``SYNTH_THREADS=3``,
on commit ``b469a23``, the release's RTL, before soft combining. The same
run on commit ``30f3116``, which differs only in the control unit's sample
stamp, gave -177 ps for the whole design, as on commit ``1201f42``. Slacks
are those of the synthesis estimate of the layout (wires by a rough
placement, buffered high-fanout nets, an estimated clock tree), not of a
routed design.
The "inner" column is the worst path that starts and ends at registers or
macros inside the unit. The "ports" column is the worst path that starts or
ends at a port of the unit, timed against the share of the period that
synthesis gave that side of the port. The whole-design row times all units
together, including the paths between them.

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
     - 28,487
     - 4,261
     - 7,411
     - 0
     - 24.9
     - 1.4
   * - ``ssn_ingress``
     - 18,769
     - 8,636
     - 5,743
     - 16
     - 0.3
     - -9.7
   * - ``ssn_sync``
     - 99,157
     - 20,659
     - 19,153
     - 16
     - 44.1
     - 4.7
   * - ``ssn_fft``
     - 81,971
     - 25,835
     - 18,973
     - 60
     - 3.6
     - 8.8
   * - ``ssn_pilot``
     - 51,419
     - 10,680
     - 10,705
     - 46
     - 12.2
     - -0.6
   * - ``ssn_chest``
     - 278,513
     - 55,322
     - 41,157
     - 192
     - 20.9
     - -5.2
   * - ``ssn_eq``
     - 80,088
     - 11,804
     - 16,140
     - 0
     - -1.5
     - 5.9
   * - ``ssn_demap``
     - 43,463
     - 6,028
     - 7,175
     - 0
     - 0.8
     - 12.6
   * - ``ssn_deint``
     - 79,103
     - 24,162
     - 15,476
     - 231
     - 1.7
     - -13.2
   * - ``ssn_ldpc``
     - 357,334
     - 112,514
     - 63,112
     - 670
     - -4.4
     - -15.5
   * - ``ssn_out``
     - 11,745
     - 2,554
     - 3,127
     - 9
     - 24.1
     - -10.1
   * - Whole design
     - 1,130,049
     - 282,455
     - 208,172
     -
     - -136
     -

The whole design misses the clock by 136 ps, on the equalizer's squares of
the received values (``u_eq/g_lane[1].u_lane.g_front[0].u_y_ii.p_q`` to
``y2_s4``, from a register inside one ``ssn_mul`` into the sum behind it). In
the same run the module estimates of ``ssn_eq`` (-1.5 ps) and ``ssn_ldpc``
(-4.4 ps, the rotator's lift-size select into its output) miss between
registers. Both units' own estimates met when synthesized alone
(``make synth-units``, below). On commit ``30f3116`` the whole design missed by
177 ps, on the first stage of the equalizer's product of the numerator with
the reciprocal, so the latest path moves between the equalizer's products
from run to run. The whole-design timing repeats every path with the wires
of the whole die and less repair, and every unit was built to just meet its
own estimate, so a path that a unit meets by a few ps can miss by over
100 ps there.

Two runs of ``make synth`` on commit ``2a3066d``, the tree before the pilot
unit's bin fix, were the attempts at the clock with the shared multiplier.
At the default settings the whole design missed by 167 ps on the same
product. With a tenth
of the period kept in each unit for the wires across the die (a
``SYNTH_FIGURES`` setting described on the Tools page) it also missed by
167 ps, on the same product in the other lane, for 730 um² more. Before it
the whole design missed by 92 to 145 ps over the runs of the unit boundary
work (-117 ps in the last one), so the new structure has not closed the
clock by this figure, and the miss stays listed on the Status page.

At high effort (``make synth SYNTH_EFFORT=high``, ``SYNTH_THREADS=3``)
synthesis builds each unit at both of its top efforts and keeps the better
one by its own rating. On commit ``1201f42`` it missed by 100 ps, on the
pilot unit's turn product (``u_pilot/out_pilot_q`` to ``u_out_turn``), the
best figure of any run so far, with 25,701 fewer cells than the medium run.
On the release's RTL it missed by 192 ps, on the same product, and the
module estimates of ``ssn_pilot`` (-5.4 ps) and ``ssn_chest`` (-7.1 ps)
missed between registers. Wall times were taken on a machine that ran other
jobs beside them.

.. list-table::
   :header-rows: 1

   * - ``make synth``
     - Commit
     - Cells
     - Area (um²)
     - Whole design (ps)
     - Latest path of the whole design
     - Wall time
   * - medium effort (default)
     - ``b469a23``
     - 1,130,049
     - 282,455
     - -136
     - equalizer, squares of the received values
     - 6.9 min
   * - high effort
     - ``b469a23``
     - 1,105,106
     - 280,921
     - -192
     - pilot unit, turn product
     - 9.5 min
   * - medium effort (default)
     - ``30f3116``, ``1201f42``
     - 1,131,502
     - 282,559
     - -177
     - equalizer, numerator into its product with the reciprocal
     - 1.9 min (``1201f42``)
   * - high effort
     - ``30f3116``, ``1201f42``
     - 1,105,801
     - 281,051
     - -100
     - pilot unit, turn product
     - 7.6 min (``1201f42``)
   * - medium effort (default)
     - ``4bc9737``
     - 1,179,402
     - 347,209
     - -116
     - input unit, feeder rotator's angle step into its y product
     - 8.6 min

No run meets the clock, so the whole-design miss stays listed on the
Status page, with -136 ps on the release's RTL, -116 ps on commit
``4bc9737`` and -100 ps as the best figure of any run.

``make synth-units`` synthesizes each unit alone by the same script, as its
own top with its ports timed against the constraints of the whole block. The
rows of ``ssn_ingress``, ``ssn_sync``, ``ssn_fft``, ``ssn_pilot``,
``ssn_deint`` and ``ssn_ldpc``, whose RAM mapping changed with the shape rule
(RAM macros, above), are from ``make synth-alone-<unit>`` with
``SYNTH_THREADS=2``, one unit after another, on commit ``4bc9737``, whose RTL
of those units is that of the final tree. The rows of ``ssn_chest``,
``ssn_ctl``, ``ssn_eq``, ``ssn_demap`` and ``ssn_out`` are from the final tree,
commit ``7759fa6``: ``make synth-alone-ssn_chest`` and one run of ``make
synth-units SYNTH_UNITS="ssn_ctl ssn_eq ssn_demap ssn_out"`` with
``SYNTH_UNIT_JOBS=2`` and ``SYNTH_THREADS=2``. So every unit of the final
tree has a row. The inner and
port columns are the unit's own estimate as above, and the last column is the
timing of the whole unit, with its wires and repair taken as in the
whole-design row.

.. list-table::
   :header-rows: 1

   * - Unit alone
     - Cells
     - Area (um²)
     - Flops
     - RAM macros
     - Inner slack (ps)
     - Port slack (ps)
     - Whole unit (ps)
   * - ``ssn_ctl``
     - 30,086
     - 4,497
     - 7,846
     - 0
     - 2.5
     - 12.4
     - 2
   * - ``ssn_ingress``
     - 18,423
     - 9,800
     - 5,761
     - 2
     - 31.8
     - 189.6
     - 32
   * - ``ssn_sync``
     - 98,474
     - 21,944
     - 19,355
     - 2
     - 64.5
     - 455.9
     - 64
   * - ``ssn_fft``
     - 82,077
     - 26,622
     - 19,023
     - 40
     - 6.0
     - 269.3
     - 6
   * - ``ssn_pilot``
     - 52,841
     - 11,509
     - 10,737
     - 10
     - 17.9
     - 489.4
     - 18
   * - ``ssn_chest``
     - 276,592
     - 55,337
     - 42,105
     - 192
     - 15.3
     - 662.2
     - -36
   * - ``ssn_eq``
     - 82,475
     - 12,139
     - 16,786
     - 0
     - -1.0
     - 523.9
     - -88
   * - ``ssn_demap``
     - 41,534
     - 5,759
     - 7,091
     - 0
     - 7.9
     - 774.9
     - 8
   * - ``ssn_deint``
     - 75,884
     - 24,941
     - 15,516
     - 47
     - 0.6
     - 740.2
     - 1
   * - ``ssn_ldpc``
     - 398,568
     - 167,567
     - 72,884
     - 396
     - 4.7
     - 380.0
     - 5
   * - ``ssn_out``
     - 11,761
     - 2,566
     - 3,151
     - 9
     - 68.1
     - 509.4
     - 68

On commit ``4bc9737`` the decoder alone took 398,568 cells and 396 macros
(1,384 with the earlier rule) and met its own estimate by 4.7 ps between
registers, on the rotator's position into a check node's write
(``u_core.wr1_pos_q`` to ``u_core.g_lane[296].u_cnu.wr2_app_o``). The wall
times of the seven runs were 3.4 min (``ssn_ldpc``), 2.4 min (``ssn_chest``),
1.8 min (``ssn_pilot``), 1.1 min (``ssn_sync``, ``ssn_deint``), 0.7 min
(``ssn_fft``) and 0.3 min (``ssn_ingress``), beside the layout runs below and
other jobs on the machine.

The deinterleaver's own estimate has 0.6 ps on commit ``4bc9737`` (0.8 ps
on ``1201f42``), on its symbol walk (``j_q`` into the rows' positions
``u_rows.pos_q``, on ``1201f42`` into the group context ``ctx_q``), not on
the chunk pick. A timing of the pick by hand on the netlist of ``1201f42``
(not a make target) gave 266.6 ps or more into the pick's registers and
322.6 ps or more from the issue stage into the rows' registers.

Every unit but ``ssn_eq`` meets the clock by its own estimate. The
equalizer's misses by 1.0 ps between registers on the final tree, from one
denominator stage of a lane into the next (``den_s4`` to ``den_s5``), where
it met it by 16.3 ps on commit ``1201f42`` before the exact noise quotient
was added. The timing of the whole unit
misses in ``ssn_chest`` (-36 ps on the final tree, -73 ps on commit ``4bc9737``, a pilot register
``pilot_s2`` into the first stage of a time filter product; -101 ps on
``1201f42``, into a frequency filter product) and ``ssn_eq`` (-88 ps on the
final tree, -85 ps on ``1201f42``, the numerator into the first stage of its
product with the reciprocal). We
tried the equalizer with the two operands of that product swapped, so that
the reciprocal is split instead of the numerator. Alone it then missed by 72 ps and its own estimate
by 10.7 ps, so the swap was not kept.

We studied why each unit comes out near zero. A wrapper holding ``ssn_mul``
at 16 x 16, 18 x 16, 18 x 18 and 16 x 17 between flops met the clock by 6 ps
at 575 MHz, but the same wrapper met an 850 ps period when synthesis was given
one. At medium effort synthesis spends every spare ps on area, so it builds
ripple-carry adders wherever the clock allows them, and the estimate of each
unit ends within a few tens of ps of zero whatever the RTL structure leaves.
A variant that also split A, so that the first stage held four partial
products of about 9 x 9 bits, reached about 770 ps in a speed build, but at
575 MHz it came out 10 ps worse, because the same area recovery applied. It
was not kept. The operand swap, the wrapper and the split of A were one-off
runs by hand with the synthesis script, not a make target. The wrapper and
the split are recorded in commit ``789daa2`` and the swap in ``d93a23e``.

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
row gives the pipelining or restructuring we made, and the unit's own tests
pass in both simulators after the change. Two port paths, of ``ssn_deint``
and ``ssn_ldpc``, are still not closed, as their rows say.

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
   * - ``ssn_chest``
     - ``u_out.main_q`` to ``chest_eq_h_o``, a register straight to the port
     - -14.2 ps (whole design, at the unit's port)
     - Synthesis splits each path between two units at the port. Every
       input of the chest, the equalizer, the demapper, the deinterleaver,
       the decoder and the output unit now goes into a two-entry register
       slice (``ssn_skid``) whose ready, valid and data are flops, or
       straight into a register, and every output of these units comes from
       a flop. Each slice adds one cycle. In the next whole-design run the
       chest's worst port path had 20.6 ps to spare.
   * - ``ssn_eq``
     - ``u_out.main_q`` to ``eq_demap_beat_o``
     - -5.8 ps (whole design, at the unit's port)
     - The demapper's input slice, as above. In the next whole-design run
       the equalizer's worst port path had 6.2 ps to spare.
   * - ``ssn_deint``
     - ``u_pool.rd_data_o`` to ``deint_ldpc_rd_data_o``
     - -13.8 ps (whole design, at the unit's port)
     - The decoder's loader registers the pool data on entry and writes the
       APP memory one cycle later. The read ready is a flop, set one cycle
       ahead, and the DATA beat leaves through a slice. Not closed: in the
       next whole-design run the same register still missed its share by
       13.7 ps, and the DATA valid, now also a flop, by 25.9 ps. Both go
       straight from a register to the port, and synthesis left them about
       120 ps.
   * - ``ssn_ldpc``
     - ``u_out.u_out.head_q`` to ``ldpc_out_beat_o``
     - -16.3 ps (whole design, at the unit's port)
     - The output unit's ready depended on the beat through its column
       decode and kill select, so one path ran from the decoder through
       ``ssn_out`` and back. The output unit's input slice cuts it. The
       decoder's read request, frees and output valid are flops now. Not
       closed: in the next whole-design run ``ldpc_out_valid_o`` missed by
       15.5 ps and the output unit's ready, a flop, by 8.8 ps, each straight
       from a register to the port.
   * - ``ssn_chest``
     - ``pilot_chest_beat_i`` to ``pilot_chest_ready_o``, a path through the
       unit
     - 57.8 ps (alone)
     - The chest's input slice. No path now runs from an input to an output
       of the six units.
   * - ``ssn_ldpc``
     - ``u_core.u_q_ram.g_macros.read_row_q`` to ``wr2_app_o`` of every
       lane, the Q memory's data through the APP update
     - 15.0 ps (whole design), 5.3 ps (alone)
     - The RAM wrappers built a row select even for a single row of macros,
       from a register that is never reset, so synthesis kept it. They take
       no select now. The edge position is counted at the write side instead
       of being read from the Q memory, whose output pin drove all 384
       lanes, and both offsets and both sums are formed before the sign of
       ``Q`` picks one. No stage is added. Alone the unit's worst path
       between registers is still this one, at 1.0 ps, and in the next
       whole-design run it was a job queue path at -6.2 ps.
   * - ``ssn_deint``
     - ``u_rows.picked_q`` to ``u_rows.picked_q``, the 16-way pick
     - 3.6 ps (whole design), 19.8 ps (alone)
     - The rank holds age, symbol and end lane only, because the tree keeps
       the lower candidate on a tie, and the picked chunk is excluded by a
       one-hot copy of the index instead of a compare. The order is
       unchanged. Alone the unit then met the clock with 38.4 ps to spare,
       and in the next whole-design run the pick had 20.2 ps.
   * - ``ssn_eq``
     - ``g_lane[1].u_lane.cos_mag_s1`` to ``rot_ic_s2``, the 16 x 15
       rotation products
     - 7.7 ps (whole design). Synthesized alone with the input slice, the
       unit missed by 53 ps on this path.
     - Each product is kept as two partial products, on the upper 8 and
       lower 7 bits of the magnitude. Stage 3 adds the four partial products
       of each sum in one tree, with each negation taken as a complement
       and its one added to the rounding constant. Latency is unchanged. In
       the next whole-design run the rotation had 9.0 ps to spare, and the
       unit's worst path was a residual square at 6.0 ps.
   * - ``ssn_eq``
     - ``ctl_kill_i`` to the skid buffer's write, through a 256-way select
     - 150 ps (alone)
     - The kill bit is looked up at stage 17 and registered. The decoder and
       the output unit register all kill bits on entry.

   * - every unit
     - Stages that held a product together with an operand select, a
       rounding add or a sum (Design review, row R42)
     - -92 to -145 ps (whole design, over the runs before)
     - Every product of two variable operands goes through ``ssn_mul``, two
       stages from flop to flop, and the sums behind the products start from
       its output flops. The per-unit rows below give each unit's own
       figures, synthesized alone by the same script before and after.
   * - ``ssn_eq``
     - ``u_recip.recip_o`` to ``px_i_s14``, the numerator times the
       reciprocal, and the rotation, ``conj(H)·Yr``, squares, Newton step and
       slope products
     - 11.0 ps (alone)
     - All on ``ssn_mul``, with the rotation's signs applied to the phasor
       before the product. The channel power is formed in lane stages 2 and
       3 beside the combining path and the reciprocal runs in stages 8 to
       12, so the lane keeps its 15 stages. Alone 16.3 ps after.
   * - ``ssn_fft``
     - ``u_cmul.a2_re_q`` to the twiddle's partial products
     - 4.7 ps (alone)
     - Four ``ssn_mul`` per twiddle multiplier in place of the hand split.
       The multiplier takes five stages instead of six, so each pipeline is
       four cycles shorter (2,085 cycles from a symbol's last windowed sample
       to its last ring write, against 2,089). Alone 16.4 ps after.
   * - ``ssn_chest``
     - ``window_q`` to the frequency filter's partial products
     - -160 ps (alone, earlier run)
     - 96 ``ssn_mul`` per antenna, each antenna with its own copy of the
       taps, carrier 2p loaded into its own window register in the shift
       stage, and the last level of the adder tree split in two. The
       pipeline grows from 14 to 16 stages and an 840-carrier pass from 446
       to 448 cycles as the unit counts it (449 as its testbench counts, see
       the channel estimator's page). Alone 15.9 ps after.
   * - ``ssn_sync``
     - ``peak_e_o`` to ``noise_sum_q`` and the autocorrelation, detection
       and fine-timing products
     - 49.9 ps (alone)
     - All products on ``ssn_mul``, the antenna pick registered ahead of the
       45-bit sums, and the noise difference split over two finish steps.
       Decisions leave 3 to 11 cycles later (up to 3,457 cycles after the
       preamble, budget 4,000). Alone 70.2 ps after.
   * - ``ssn_pilot``
     - The least-squares, turn, moment and fix products
     - 5.6 ps (alone)
     - All on ``ssn_mul``. The grid point and bin are worked out on entry,
       which takes a stage out of the arrival path, so the SYM beat leaves
       144 cycles after the FFT's, against 145. Alone 12.8 ps after.
   * - ``ssn_demap``
     - The symbol, weight, sigma and delta products
     - 17.1 ps (alone)
     - All on ``ssn_mul``, with the interval and table lookup moved a stage
       earlier and the LLR rounding taken on a slice of the product. The
       pipeline grows from 8 to 9 stages. Alone 11.8 ps after, on the first
       stage of ``x·1/A``.
   * - ``ssn_deint``
     - ``u_rows.main_age_q`` to ``picked_hot_q``, the 16-way pick
     - -5.2 ps (alone)
     - The pick runs in two levels, a registered winner per group of four
       and then the pick among the four winners, with the same order and one
       chunk per cycle. A chunk takes three cycles instead of two from its
       pending register to the issue register. Alone 4.3 ps after.
   * - ``ssn_deint``
     - ``u_rows.issue_col_q`` through the pool's written-flag lookup and
       ready to the enables of ``u_rows.issue_data_q``, the issue path
     - -421.4 ps (synthesis for layout at 96 lanes); 13.1 ps in the routed
       unit, -356 ps routed with a spill slice on the output
     - The flag lookup is an OR of decoded column and bank matches, where a
       chain of overriding assignments had been built as a priority chain
       through all 208 flags. Each pick level compares every pair of its
       four candidates at once and gives a one-hot winner. Every pending
       chunk keeps its pool column and bank in registers beside it, and a
       spare behind the issue register keeps the pool's ready away from the
       pick, with the same order and one chunk per cycle. Routed at 96 lanes
       with the output queue, 339.3 ps for the whole unit.
   * - ``ssn_ctl``
     - ``u_regs.desc_q`` to ``u_check.lhs_s1_q``, the descriptor's ncw·E
     - 23.9 ps (alone)
     - On ``ssn_mul``, with the check's verdict still three cycles after the
       post. Alone 38.4 ps after, on the timeout walker.
   * - ``ssn_ingress``
     - ``u_rotate.g_iter[11].step_q`` to ``g_iter[12].step_q``, the feeder
       rotator's angle sign into its own adder and the 42 x and y bits
     - 5.9 ps (alone)
     - The angle runs one stage ahead of x and y, and each x and y stage
       takes its direction from a register of its own. A sample reaches the
       FFT one cycle later (27 or 28 cycles, budget 40). Alone 12.9 ps
       after, on the gain multiply.

Every negative slack in the port column is a path that leaves or enters a unit
through a register and a wire, timed against the share of the period that
synthesis gave the unit on that side. The whole-design row times these paths
in full.

At medium effort, synthesis builds adders as small as the clock seems to
allow, which is why several of these paths end in ripple-carry chains. On
the tree of commit ``4d7a143``, before the chest's products moved to
``ssn_mul``, we synthesized ``ssn_chest`` alone at high effort as a check,
and it still missed by 101 ps (against 185 ps at medium effort, with
``ssn_chest_ant`` kept as a module in both runs). Effort alone did not close
the chest there. In the high-effort run of the whole design on commit
``1201f42`` the chest's own estimate missed by 7.2 ps.

Storage
-------

We keep large storage out of flops where the access pattern allows it. The
RAM wrappers map arrays above 4,096 bits to macros and build smaller ones
from flops. The feeder FIFO and the decoder's job queue are held in
``ssn_fifo_ram``, a FIFO on a ``ssn_ram_1r1w`` with an output stage of two
flops, so they go to macros wherever the wrapper maps them. Apart from the
two-entry register slices between units (the largest, at the output unit's
input, holds 1,436 bits), the arrays above 1,000 bits that stay in flops
outside the RAM wrappers are these.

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
   * - ``ssn_deint``
     - ``u_out.ring_q``, the output queue behind its head register
     - 2,776 at 96 lanes, 1,388 at 192
     - Eight and four beats of 347 bits, below the wrappers' macro size, and
       a RAM's read register would add a cycle between a pop and the next
       beat at the head.
   * - ``ssn_ldpc``
     - ``u_out.u_out``, the output queue
     - 1,368
     - Two entries, which are exactly the FIFO's output stage, so nothing is
       left for a RAM.

The channel estimator's enable (``en`` in ``ssn_chest``) comes straight from
the output slice's ``spare_valid_q`` and meets the clock with 810 ps to spare
through its tree, by an earlier run. It was left as it is.

Layout
------

``make pnr`` places and routes the design unit by unit, at the 96-lane build
(``LANES`` 96, ``NANT`` 2, ``LLR_W`` 6, ``DESC_DEPTH`` 16). The full 384-lane
size goes through ``make synth`` only. Each unit is synthesized on its own, with
the build parameters that ``ssn_top`` passes to it (``ssn_ctl`` takes all
four, ``ssn_deint`` and ``ssn_ldpc`` take ``LANES`` and ``LLR_W``, ``ssn_out``
takes ``LANES``, ``ssn_demap`` takes ``LLR_W`` and the other units take
``NANT``). The netlist then goes through the stock OpenROAD-flow-scripts flow
on the asap7 platform with the RAM macros placed, and the routed netlist is
proved equal to the unit's RTL. Every unit uses the same ``pnr/config.mk`` and
``pnr/ssn_unit.sdc``. ``PNR_JOBS`` units run side by side (one by default),
and ``PNR_UNITS`` picks a subset, for example ``make pnr PNR_UNITS="ssn_out ssn_demap"``. Each unit has
its own folder, ``$(BUILD)/pnr/<unit>``, with the synthesis, the flow's
results, logs and reports, and the equivalence run.

After the last unit, ``pnr/pnr_table.py`` reads the flow's reports and prints
one row per unit, followed by the failing paths of every unit that misses. A
unit whose report, or a line that it needs, is missing or does not parse gets
a report error in its row, and the target fails after the table. ``make pnr``
also fails when any unit misses one of these criteria:

.. list-table::
   :header-rows: 1

   * - Criterion
     - Read from
   * - Every net routed
     - Signal nets with two or more pins and no wire, counted on the final
       layout by ``pnr/signoff.tcl``
   * - No router DRC violation
     - The router's own count after its last iteration
   * - No negative setup slack at the slow corner (WC)
     - ``pnr/signoff.tcl``, on the extracted parasitics of the final layout
   * - No negative setup slack at the fast corner (BC)
     - The same
   * - No negative hold slack at the fast corner (BC)
     - The same
   * - No negative hold slack at the slow corner (WC)
     - The same
   * - Routed netlist equal to the RTL
     - The equivalence check, where only a completed proof counts

Settings
~~~~~~~~

The constraints keep the clock, the uncertainty and the port budgets of
``syn/ssn_top.sdc``: 1,739 ps, 50 ps of setup and 20 ps of hold uncertainty,
inputs at 522 ps maximum and 87 ps minimum, outputs at 522 ps maximum and
0 ps minimum, each port with its own minimum and maximum delay. At the unit
level every port counts as a chip port, so a path from an input straight to
an output has only 645 ps.

The reset is a false path until placement has buffered it, for the reason
given in the constraints. The hook ``pnr/reset_timing.tcl`` removes that
exception before clock tree synthesis, so from then on the reset's recovery and
removal checks are timed, repaired and reported like any other path. In
``ssn_out``, for example, the removal check at BC made the flow add hold
buffers to the reset tree.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Why
   * - ``CORNERS``
     - ``WC BC``
     - Setup and hold are judged at both the slow corner (0.63 V, 100 C) and
       the fast one (0.77 V, 25 C). The macros have one Liberty file, which
       both corners read.
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 45 %, 0.60
     - One floorplan rule for all units, with room for the repair and hold
       buffers. These were not tuned per unit.
   * - ``CORE_ASPECT_RATIO``
     - 1, 2 for ``ssn_ingress``
     - The input unit's sample history is one 2,048 x 39 macro per antenna,
       166.6 um tall, more than the side of the square core that the
       utilization gives the unit. Its core is twice as tall as it is wide
       (109 x 214 um).
   * - ``MACRO_PLACE_HALO``
     - 2 um
     - In place of the platform's 10 um. A 10 um ring around each of the
       dozens of macros in one unit would take a large share of its core. The
       RAM wrappers count this halo when they pick a macro shape (RAM macros,
       above).
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The fakeram and fakeregfile macros have no layout.

Synthesis for layout runs at the slow corner with the platform's regular
threshold cells, leaving out the cells that the platform bars, and places tie
cells and port buffers that the router can move. Registers keep the polarity
of their source, as the equivalence check compares by stored values.

Results
~~~~~~~

Every row is from one call of ``make pnr PNR_JOBS=4 PNR_CORES=2`` on commit
``761368f``, whose RTL is that of release 1.1, which took 12 min on an
8-core machine with nothing else running. ``ssn_ldpc`` was laid out with its
soft buffer: ``PNR_TAKES_ssn_ldpc`` passes only ``LANES`` and ``LLR_W``, so
``SOFT_ENTRIES`` is the decoder's default, 8, the same as ``ssn_top``'s.
Every unit met all seven criteria, and no unit has a failing path at any of
the four checks.

Cells are the standard cells of the final layout without fillers (tap and tie
cells included), and the area is that of these cells and the macros. Slacks
are in ps, from the extracted parasitics of the routed layout, rounded from
the sign-off report's two decimals. Layout time is the sum of the flow's
stage times on 2 cores, with four units side by side, and memory is the
largest of its stages. The equivalence column gives the wall time of the
proof.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um²)
     - Macros
     - Setup WNS at WC
     - Setup TNS at WC
     - Setup WNS at BC
     - Hold at BC
     - Hold at WC
     - DRC
     - Unrouted
     - Equal to RTL
     - Layout (min)
     - Memory (GB)
   * - ``ssn_out``
     - 15,927
     - 2,874
     - 9
     - 257.9
     - 0
     - 882.1
     - 10.7
     - 25.7
     - 0
     - 0
     - proved (25 s)
     - 0.5
     - 0.43
   * - ``ssn_demap``
     - 48,649
     - 6,272
     - 0
     - 170.1
     - 0
     - 870.1
     - 10.4
     - 37.3
     - 0
     - 0
     - proved (35 s)
     - 1.1
     - 0.77
   * - ``ssn_ingress``
     - 31,987
     - 10,711
     - 2
     - 154.2
     - 0
     - 432.5
     - 2.2
     - 33.3
     - 0
     - 0
     - proved (11 s)
     - 0.6
     - 0.58
   * - ``ssn_ctl``
     - 36,058
     - 4,962
     - 0
     - 163.2
     - 0
     - 426.3
     - 11.6
     - 47.8
     - 0
     - 0
     - proved (9 s)
     - 0.9
     - 0.65
   * - ``ssn_pilot``
     - 68,785
     - 12,749
     - 10
     - 141.1
     - 0
     - 876.5
     - 5.2
     - 37.8
     - 0
     - 0
     - proved (60 s)
     - 1.5
     - 1.04
   * - ``ssn_eq``
     - 96,139
     - 13,266
     - 0
     - 147.6
     - 0
     - 887.5
     - 5.3
     - 33.9
     - 0
     - 0
     - proved (51 s)
     - 1.8
     - 1.36
   * - ``ssn_fft``
     - 114,980
     - 29,507
     - 40
     - 110.7
     - 0
     - 710.2
     - 0.3
     - 10.3
     - 0
     - 0
     - proved (37 s)
     - 3.2
     - 1.68
   * - ``ssn_deint``
     - 89,814
     - 15,989
     - 17
     - 172.7
     - 0
     - 770.1
     - 11.3
     - 46.3
     - 0
     - 0
     - proved (40 s)
     - 2.2
     - 1.39
   * - ``ssn_sync``
     - 125,195
     - 23,798
     - 2
     - 157.2
     - 0
     - 728.8
     - 5.2
     - 36.0
     - 0
     - 0
     - proved (60 s)
     - 2.5
     - 1.74
   * - ``ssn_chest``
     - 337,984
     - 63,334
     - 192
     - 116.6
     - 0
     - 706.3
     - 11.5
     - 45.8
     - 0
     - 0
     - proved (193 s)
     - 7.9
     - 4.81
   * - ``ssn_ldpc``
     - 176,594
     - 50,323
     - 112
     - 396.2
     - 0
     - 825.6
     - 7.8
     - 31.5
     - 0
     - 0
     - proved (51 s)
     - 4.9
     - 2.85

The latest setup path of each unit at WC, from the sign-off path report of
the same run, is listed below for the margin it leaves. The FFT's output
slice is the thinnest of the routed units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Latest setup path at WC
     - Slack (ps)
   * - ``ssn_chest``
     - ``g_ant[0].u_ant.carrier0_q`` to the first stage of a frequency
       filter product, ``g_freq_mul[1].g_part[0].u_mul.lo_q``
     - 116.6
   * - ``ssn_fft``
     - ``fft_pilot_ready_i`` to ``u_merge.u_out.main_q``, the output slice
     - 110.7
   * - ``ssn_ctl``
     - ``out_ctl_valid_i`` to ``u_regs.counter_q``
     - 163.2
   * - ``ssn_pilot``
     - ``g_out[0].u_correct.x_q`` to ``g_out[0].gain_re_q``, the gain correction
     - 141.1
   * - ``ssn_ingress``
     - The feeder's rotation, ``step_q`` to ``prod_x_q``
     - 154.2
   * - ``ssn_eq``
     - ``g_lane[0].u_lane.g_front[0].u_y_ii.p_q`` to the squares' sum
       ``y2_s4``
     - 147.6
   * - ``ssn_sync``
     - ``sync_ingress_ready_i`` to ``u_out.main_q``, the output slice
     - 157.2
   * - ``ssn_deint``
     - ``ncw_q`` to ``u_in.main_q``, into the input slice
     - 172.7
   * - ``ssn_out``
     - ``crc_q`` to ``crc_q``, the CRC register
     - 257.9
   * - ``ssn_demap``
     - ``delta_s6`` to a partial product (``g_lane_p[0].g_dim[1].u_p.hi_q``)
     - 170.1
   * - ``ssn_ldpc``
     - ``u_core.edge_q[35]`` to ``u_core.edge_q[38]``
     - 396.2

Note that layout takes the 96-lane build unit by unit, each on a die of its
own, so these figures say nothing of the whole-design miss that synthesis
reports for the 384-lane build (see Results above).

The equivalence check lets registers be merged or recoded, and compares the
macros at their pins. In every unit the RTL holds at least one constant
x, and the check then lets each x of the RTL take any value in the netlist. As
a check of the check, on an earlier tree, a copy of the routed ``ssn_out`` netlist with one XOR
cell changed to XNOR was not proved (no answer within 300 s, with the CRC
registers named as differing), so it counts as a failure.

Gate-level run
--------------

``make gls`` synthesizes the 96-lane build at low effort and runs one QPSK
burst on the netlist from X (described on the Verification page).

.. list-table::
   :header-rows: 1

   * - Commit
     - Cells
     - RAM macros
     - Result
     - Wall time
   * - ``b469a23``, the release's RTL
     - 882,598
     -
     - passed, 1,320 checks, payload and completion exact
     - 30 min
   * - ``4bc9737``, soft combining and the RAM shapes by footprint
     - 900,028
     - 264
     - passed, 1,320 checks, payload and completion exact, every control
       output known from reset on
     - 65 min, beside the layout runs and other jobs
   * - ``7759fa6``, the final tree of release 1.1
     - 898,176
     - 384
     - passed, 1,320 checks, payload and completion exact, every control
       output known from reset on
     - 34 min, beside layout, CI and other runs
