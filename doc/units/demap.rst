Demapper (ssn_demap)
====================

The demapper turns each equalized symbol into one max-log LLR per coded bit,
two QAM symbols per cycle. Square Gray QAM separates into two Gray PAM
dimensions, so every bit depends on one dimension of ``x`` only. For a
dimension in constellation units, the nearest level with the bit at 0 and the
nearest with the bit at 1 are constant on every unit interval, because all
decision boundaries of that search sit at whole numbers. The demapper finds
the interval, reads both levels from a generated table and forms the
difference of squared distances in one multiplication, then scales it by the
carrier's channel-state weight and the burst's noise.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset
   * - ``eq_demap_valid_i``, ``eq_demap_ready_o``, ``eq_demap_beat_i``
     - in, out, in
     - 1, 1, ``ssn_eqout_t``
     - Equalized stream (see the equalizer notes for ``x`` and ``csi``)
   * - ``demap_deint_valid_o``, ``demap_deint_ready_i``, ``demap_deint_beat_o``
     - out, in, out
     - 1, 1, ``ssn_llr_t``
     - LLR stream, from a register slice
   * - ``demap_deint_llr_o``
     - out
     - ``[2][8]`` x ``LLR_W``
     - LLR of lane ``q``, bit ``i`` of the QAM symbol
   * - ``ctl_kill_i``
     - in
     - ``SEQ_N``
     - Kill bit per sequence number

The parameter ``LLR_W`` (5, 6 or 7) sets the LLR width.

LLR scaling rule
----------------

Bit ``i`` of a QAM symbol is bit ``b(i)`` of TS 38.211 section 5.1, so even
bits belong to the in-phase dimension and odd bits to the quadrature one. Let
``A`` be the section's normalization (``A² = 1/2, 1/10, 1/42, 1/170`` for
``Qm = 2, 4, 6, 8``) and let the points ``s`` of the constellation be written
in units of ``A``, with odd integer coordinates. For one QAM symbol with
equalizer output ``x`` (integer I and Q in Q3.12) and channel-state weight
``csi`` (exponent ``e``, mantissa ``m``), the LLR is

.. math::

   x' = \left\lfloor \frac{x·C + 2^{11}}{2^{12}} \right\rfloor 2^{-12}
   \quad\text{per dimension}, \qquad C = 5793,\ 12953,\ 26545,\ 53405

.. math::

   d_b = \min_{s:\ b(i) = b} |x' - s|^2, \qquad
   \lambda_i = \mathrm{sat}\left( \left\lfloor 2^{LLR\_W-5}\,
   \frac{m·2^e}{\max(n, 1)}\, A^2\, (d_1 - d_0) + \tfrac{1}{2} \right\rfloor \right)

where ``C/2^12`` is ``1/A`` and ``n`` is the noise per antenna and bin,
derived from the header as

.. math::

   n = \frac{\max(\mathrm{sync\_noise}, 1)·N}{4^S·A_{act}}

with ``N`` the FFT size, ``S`` the number of halvings (bits set in the
header's ``scale``) and ``A_act`` the number of antennas in the burst's mask.
``sync_noise`` is the time-domain noise per sample summed over the antennas,
in units of 256, and a bin of an ``N``-point transform after ``S`` halvings
holds ``N/4^S`` times the noise of one sample. ``sat`` limits to
±(2^(LLR_W-1) - 1). ``λ`` is positive for a 0 bit. Bits ``i >= Qm``
and lane 1 of a one-carrier beat are 0, and so are all LLRs of a carrier with
``csi = 0``.

Both ``m·2^e`` and ``n`` are then in units of 256 FFT output units squared, so
their ratio is the carrier's SNR after combining and ``A²(d_1 - d_0)·m·2^e/n`` is
the max-log LLR in nats. One LLR step is therefore ``2^(5-LLR_W)`` nats (1,
1/2 and 1/4 nat at 5, 6 and 7 bits), and every width saturates near 15.5
nats. The noise enters from the header's ``sync_noise`` because the demapper needs it
before the first data beat, and the equalizer's own estimate arrives only
with the trailer. The rule assumes bins that are the plain DFT of the
samples that sync measured, divided by ``2^S``.

The hardware stays within one step of the rule. Its only departures are the
12-bit mantissa of the carrier weight (within 2^-11 of exact) and the
reciprocal of ``n`` (within about 2^-15).

Implementation
--------------

With ``r = floor(x')`` clamped to [-M, M-1] (``M = 2^(Qm/2)``), the table gives
for each bit ``δ = (s_0 - s_1)/2`` and ``σ = (s_0 + s_1)/2`` of the nearest
levels ``s_0`` and ``s_1``, so that ``d_1 - d_0 = 4δ(x' - σ)``. For example, a
16-QAM dimension at ``x' = 2.3`` lies in interval 2. Its sign bit has
``s_0 = 3`` and ``s_1 = -1``, so ``δ = 2``, ``σ = 1`` and
``d_1 - d_0 = 10.4``. Its magnitude bit has ``s_0 = 1`` and ``s_1 = 3``, so
``δ = -1``, ``σ = 2`` and ``d_1 - d_0 = -1.2``. The table (128 entries of
four (δ, σ) pairs) and the reciprocal seed come from
``rtl/demap/gen_demap_tables.py``.

Per burst, the header starts ``ssn_demap_scale``, which normalizes
``sync_noise`` by its leading zeros, takes a seed and one Newton step for its
reciprocal and multiplies by ``A²·A_act`` to give ``K·A²/n`` as a 16-bit
mantissa and a power of two. The factor ``N/4^S`` is a power of two and goes
into the exponent. Its products take two cycles each, and the whole
sequence takes ten cycles. The demapper takes no beat for eleven cycles after
a header while it runs.

Every product of two variable operands goes through ``ssn_mul``, which takes
two cycles: the first holds partial products of one operand with the upper and
lower halves of the other, the second their sum. A sum behind a wide product
(the rounding of ``x·C``, ``x'·w - σ·w·2^12`` and the saturation compares)
takes the product straight from the multiplier's output register.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Partial products of ``x·C`` per dimension and of the weight ``m·scale``
       per carrier, from the input slice and the burst's ``1/A`` and scale
   * - 2
     - ``x·C`` and ``m·scale``
   * - 3
     - ``x'`` rounded to 12 fraction bits, its interval and table terms,
       weight normalized to 12 bits
   * - 4
     - Partial products of ``x'·w`` per dimension and ``σ·w`` per bit, final
       shift
   * - 5
     - ``x'·w`` and ``σ·w``
   * - 6
     - ``x'·w - σ·w·2^12`` per bit
   * - 7
     - Partial products of the product with ``δ``
   * - 8
     - Times ``δ``, final shift decoded into its saturation limits
   * - 9
     - Shift, round to nearest and saturate, zero above ``Qm``

For a right shift by ``s``, the rounded LLR saturates high when
``p >= L`` and low when ``p < -L``, with ``L = (2·LLR_MAX + 1)·2^(s-1)``.
Otherwise its bits are those of ``p >>> s`` plus bit ``s-1`` of ``p``. Stage 9
therefore compares ``p`` with both limits and adds the rounding bit to a
slice of ``p``, rather than rounding the whole product before the shift. For
example, at ``LLR_W = 6`` and ``s = 4`` the limit is ``L = 63·8 = 504``.
``p = 503`` (31.4 steps) rounds to 31 in range, while ``p = 504``
(31.5 steps) would round to 32 and saturates.

Every stage holds while the output slice is full. The slice's ready comes from
a flop, so the hold reaches the stages without a long path. Header and trailer
contexts wait in a two-entry queue while their beats pass the stages, and data
beats take the context of their header.

Kill and reset
--------------

Beats from the equalizer enter a two-entry register slice (``ssn_skid``), so
``eq_demap_ready_o`` comes straight from a flop and the input decode starts
from registers. The slice adds one cycle. A DATA beat of a burst whose kill
bit is set when the beat is taken from the slice is accepted and dropped. The header and trailer pass unchanged. Reset empties the
stages and the queue and drops the bursts in flight. The input ready is low
during reset and in the first cycle after it.

Verification
------------

``dv/demap/gen_demap.py`` writes bursts of every order, each with a noise
drawn log-uniformly from 1 to 65535 (and one with 0), a random FFT size,
number of halvings (0 to 6) and antenna mask, and random carriers:
most near a constellation point, the rest uniform over the whole output range
or at its corners, with random weights (5% zero). The expected LLRs come from
the rule above with the minimum taken over all ``2^Qm`` points of the
constellation, which the generator builds from the nested form of TS 38.211
section 5.1 and checks against the section's explicit formulas. The testbench
requires every LLR within one step and every bit above ``Qm`` at zero, and
checks the context of headers and trailers, the beat counts, a burst without
data, a killed burst and a reset in the middle of a burst, under random back-pressure. It runs at
``LLR_W`` 5, 6 and 7 (``demap_llr5``, ``demap_llr6``, ``demap_llr7``). About
a third of the values checked are saturated, and fewer than one in 1,500
differs from the rule by a step.

The bound checker ``ssn_demap_chk`` asserts the handshakes, the beat order, the
LLR range, zero above ``Qm`` and in unused lanes, room in the context queue,
and that the burst scale is ready before the hold ends.
