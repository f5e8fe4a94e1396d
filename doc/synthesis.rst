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

The figures below are from ``make synth`` at its default, medium effort.
Slacks are those of the synthesis estimate of the layout (wires by a rough
placement, buffered high-fanout nets, an estimated clock tree), not of a
routed design. The "inner" column is the worst path that starts and ends at
registers or macros inside the unit. The rows of ``ssn_pilot`` and
``ssn_chest`` and the whole-design row are from a later run than the others,
after the fixes of these two units below, on a design whose other units had
grown in the meantime. The "ports" column is the worst path
that starts or ends at a port of the unit, timed against the share of the
period that synthesis gave that side of the port. The whole-design row times
all units together, including the paths between them.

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
     - 28,084
     - 4,204
     - 7,290
     - 0
     - 21.5
     - -10.5
   * - ``ssn_ingress``
     - 15,657
     - 8,062
     - 4,453
     - 16
     - 3.4
     - -16.8
   * - ``ssn_sync``
     - 49,169
     - 12,843
     - 8,457
     - 16
     - 38.6
     - -14.5
   * - ``ssn_fft``
     - 80,131
     - 25,375
     - 17,616
     - 60
     - 38.1
     - -0.5
   * - ``ssn_pilot``
     - 48,519
     - 10,084
     - 9,265
     - 46
     - 23.9
     - 2.4
   * - ``ssn_chest``
     - 277,397
     - 54,396
     - 37,491
     - 192
     - 7.3
     - -10.4
   * - ``ssn_eq``
     - 74,248
     - 10,451
     - 12,520
     - 0
     - -3.6
     - -5.9
   * - ``ssn_demap``
     - 39,019
     - 5,160
     - 4,447
     - 0
     - 24.7
     - 73.9
   * - ``ssn_deint``
     - 77,270
     - 23,930
     - 14,737
     - 231
     - -4.5
     - -15.0
   * - ``ssn_ldpc``
     - 306,012
     - 100,284
     - 53,796
     - 344
     - 58.2
     - -42.4
   * - ``ssn_out``
     - 7,240
     - 1,780
     - 1,457
     - 9
     - 10.6
     - 22.8
   * - Whole design
     - 1,072,680
     - 272,167
     - 182,184
     -
     - -121
     -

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

The run in the table above still misses the clock by these paths. They are
open, and none of them is covered by an exception.

.. list-table::
   :header-rows: 1

   * - Unit
     - Path
     - Slack
     - Note
   * - ``ssn_deint``
     - ``u_rows.issue_op_q`` through the pool's ``op_ready`` to
       ``u_rows.main_valid_q``
     - -4.5 ps
     - The pool's column sum, flag lookup and bank hazard decide in the same
       cycle whether the issue register may load again.
   * - ``ssn_eq``
     - ``mrc_qq_s4`` to ``num_i_s5``, the four-operand sum of stage 5
     - -3.6 ps
     - Second attempt on the ``conj(H)·Y`` path, so it is left as it is.
   * - ``ssn_deint``
     - ``u_rows.main_age_q`` to ``u_rows.issue_op_q``, the 16-way pick
     - -3.3 ps
     - Second attempt on the pick, so it is left as it is.
   * - Whole design
     - ``u_pilot/u_derotate.angle_q[1]`` to ``y_q[2]``, two rotating CORDIC
       iterations
     - -121 ps
     - Found only when all units are timed together. The pilot unit's own
       estimate meets the clock with 23.9 ps to spare. One iteration per
       stage would add 8 cycles ahead of the phase terms and take the unit's
       SYM beat to about 152 cycles, over its budget of 150.

Every negative slack in the port column is a path that leaves or enters a unit
through a register and a wire, timed against the share of the period that
synthesis gave the unit on that side. The whole-design row times these paths
in full. The worst of them, in ``ssn_ldpc``, runs 7 cells from
``u_out.u_out.read_ptr_q`` to ``ldpc_out_beat_o[248]`` (-42.4 ps).

At medium effort, synthesis builds adders as small as the clock seems to
allow, which is why several of these paths end in ripple-carry chains. We
synthesized ``ssn_chest`` alone at high effort as a check, and it still missed
by 101 ps (against 185 ps at medium effort, with ``ssn_chest_ant`` kept as a
module in both runs), so effort alone does not close the chest.

Storage and the stall enable
----------------------------

The team's guide keeps storage above 1,000 bits out of flops. The largest
such arrays in the table's run are listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Array
     - Flops
     - Assessment
   * - ``ssn_deint``
     - ``u_rows.asm_q``, the chunk each row assembles
     - 2,304
     - Written one lane per row and symbol, all rows in one cycle, so it is
       not RAM storage.
   * - ``ssn_deint``
     - ``u_rows.main_data_q`` and ``start_data_q``, pending chunks
     - 2,304 each
     - Up to eight rows write in one cycle and the pick reads any of them, so
       they do not fit a one-read, one-write RAM.
   * - ``ssn_ingress``
     - ``g_feeder[0].u_feeder.u_fifo.mem_q``, the feeder FIFO
     - 1,760
     - Plain storage, but under 4,096 bits ``ssn_ram_1r1w`` is built from
       flops too, so moving it behind the wrapper changes no netlist.
   * - ``ssn_ldpc``
     - ``u_out.u_out.mem_q`` and ``u_out.u_jobs.mem_q``, the output queue
       and its job queue
     - 1,368 each
     - Same size limit as the feeder FIFO.

The FFT pipeline's enable (``adv`` in ``ssn_fft_pipe``) reaches 5,547 register
data pins, traced before mapping. We synthesized ``ssn_fft`` alone with the
enable's buffer tree built in synthesis. ``adv`` is ready at 435 ps, and the
worst path through it meets the clock with 61 ps to spare, by ideal clocks and
wires estimated from fan-out. That is about the 3% by which layouts differ
from the estimate, so the enable stays a risk for layout. The channel
estimator's enable (``en`` in ``ssn_chest``) comes straight from the output
slice's ``spare_valid_q`` and meets the clock with 810 ps to spare through its
tree. Tracing found 2,371 data pins behind it, which is a lower bound, as the
trace does not follow every register's hold path. Neither enable was changed,
because the failing paths above are not all fixed.
