Channel estimator (ssn_chest)
=============================

``ssn_chest`` is the two-dimensional Wiener filter. It keeps the last four
corrected pilots of every grid point and antenna, and for each data symbol runs
one pass: a time filter over those pilots on each grid point, then a 12-tap
frequency filter over the time-filtered grid, two carriers per cycle for every
antenna. The filter equations and the coefficient map are those of the
Coefficients section of the interface specification.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - Clock, asynchronous active-low reset
   * - ``pilot_chest_valid_i``, ``pilot_chest_ready_o``, ``pilot_chest_beat_i``
     - in, out, in
     - Corrected pilots of every antenna per grid point, and phase terms
       (``ssn_pilot_t``)
   * - ``chest_eq_valid_o``, ``chest_eq_ready_i``, ``chest_eq_beat_o``
     - out, in, out
     - One beat per carrier pair (``ssn_chest_t``)
   * - ``chest_eq_h_o[NANT][2]``
     - out
     - Estimates of carriers ``2·pair`` and ``2·pair+1``, zero outside the mask
   * - ``chest_ctl_release_valid_o``, ``chest_ctl_release_bank_o``
     - out
     - Pulse in the cycle after a bound burst's TRL has left
   * - ``ctl_chest_coef_we_i``, ``ctl_chest_coef_bank_i``,
       ``ctl_chest_coef_addr_i``, ``ctl_chest_coef_data_i``
     - in
     - Coefficient window writes
   * - ``ctl_chest_lookahead_i[BANKS]``
     - in
     - Lookahead L of each bank's committed set, 2 bits per bank
   * - ``ctl_kill_i``
     - in
     - Kill bit per sequence number

Storage
-------

.. list-table::
   :header-rows: 1

   * - Memory
     - Organisation
   * - Pilot history
     - Per antenna four ``ssn_ram_1r1w`` of 280 x 32 bits, one per slot. The
       pilot of symbol ``m`` goes to slot ``(m div 4) mod 4`` at its grid point,
       so one read returns all four pilots of a grid point. A pilot beat
       writes every antenna at once.
   * - Time taps
     - Four ``ssn_ram_1r1w`` of 64 x 32 bits, one per tap, bank in the top
       address bit
   * - Frequency taps
     - Two copies of twelve ``ssn_ram_1r1w`` of 144 x 32 bits, one per tap,
       bank ``b`` at offset ``72·b``. Each copy serves one carrier of the pair.

A word of the coefficient window goes to exactly one RAM (two for frequency
taps, one per copy), so the word-wide control writes need no write mask.
Reads go only to the bank that the burst has bound, and control refuses writes
to a bound bank, so a read and a write never meet on one address. The checker
asserts both.

A valid bit per chain and slot (16 flops) is cleared by each header and set by
each SYM beat. The count ``v`` of a chain is the number of its valid slots,
which never depends on RAM contents from an earlier burst.

The pass
--------

The pass for data symbol ``n`` starts once the SYM beat of symbol
``u(n) = min(nsym-1, max(n+L, 3))`` has arrived. After the last symbol's SYM
beat, the remaining passes follow back to back. Once the burst is killed or
its trailer has arrived, no further pilots will come, and the pass for ``n``
starts as soon as the SYM beat of ``n`` itself is in (see below). At its start the pass works out,
for each of the four chains, the newest pilot symbol ``m0 <= u(n)``, the count
``v`` and the time vector ``t = 4·(d+3) + v - 1`` with ``d = m0 - n``.

One issue stage then drives a single pipeline of 16 stages. In each cycle it
issues at most one grid point to the time filter and at most one carrier pair
to the frequency filter:

* The time filter reads the four history slots and the four taps of the grid
  point's chain, multiplies, adds and rounds, and shifts the result into a
  13-entry window per antenna.
* Carrier ``k`` needs grid points ``s(k)`` to ``s(k)+11`` with
  ``s(k) = min(max(k div 3 - 5, 0), G - 12)``. For a pair the highest needed
  point rises by at most one per pair, so the issue stage first fills grid
  points 0 to 10 and then issues every pair together with the grid point it
  needs next. Carrier ``2p+1`` uses window entries 11 down to 0, and carrier
  ``2p`` starts one entry further back when its window starts one grid point
  lower.
* Both coefficient copies are read two stages before the multiply, at the
  vectors ``f(2p)`` and ``f(2p+1)``, so the pass never waits for coefficients.

Every product of a pilot or window value and a tap is formed by the common
multiplier ``ssn_mul`` in two stages, on the pipeline's enable, and both of
its operands come straight from flops. Each antenna registers its own copy of
the taps. Carrier ``2p+1`` multiplies the window registers themselves.
Carrier ``2p`` has a register of its own, which is loaded from the window's
next value in the same stage as the window shift and with the one-entry
offset already applied. This keeps the select out of the product's stage
without a stage of its own.

Every sum behind the products starts from flops. The two-operand sums of both
filters are written out as carry-select adders in ``ssn_chest_add``, in which
the low half and both versions of the high half are formed side by side and
the low half's carry picks one. Left to itself, synthesis built these sums of
33 to 37 bits as ripple-carry chains that missed the clock. Each level of the
frequency filter's tree holds one add per value. It adds its rounding constant
to the third of its three quad sums, so that the last two levels are plain
two-operand sums. The time filter adds its two pair sums and the rounding
constant in one stage. The registers are listed below by the stage of the token
that they go with (the issue is stage 0).

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
   * - 1
     - History and time tap read data
   * - 2
     - Pilots selected by the chain's base and count, time taps
   * - 3, 4
     - Time filter partial products, products
   * - 5, 6
     - Complex sum per tap, sum of tap pairs
   * - 7
     - Last sum with rounding, frequency tap read data
   * - 8
     - Window (saturated to 18 bits), carrier ``2p`` window, frequency taps
   * - 9, 10
     - Frequency filter partial products, products
   * - 11 to 13
     - Complex sum per tap, pairs, quads
   * - 14
     - Sum of the first two quads, third quad with rounding
   * - 15
     - Sum of both
   * - 16
     - Estimates after saturation to 16 bits

A pass takes 1 set-up cycle, 11 fill cycles and ``Nu/2`` pair cycles, plus the
16-stage latency once. At 840 carriers the last beat of a pass leaves 448
cycles after the SYM beat that started it, and the testbench, which counts
from the cycle in which it drives that beat, sees 449. The whole pipeline, RAM
read enables included, holds while ``ssn_pipe`` at the output is full, so
back-pressure from the equalizer loses nothing. Beats from the pilot unit
enter a two-entry register slice (``ssn_skid``) before the input decode, so
``pilot_chest_ready_o`` comes straight from a flop and no path runs from the
pilot beat to the ready. The slice adds one cycle.

Header, pass and trailer tokens share the pipeline, so the output order is
HDR, passes in symbol order, TRL. The cpe and slope of each symbol are kept in
an eight-entry table indexed by ``sym mod 8`` and put on every beat of that
symbol's pass.

History overwrite
-----------------

The pilots of symbol ``m`` overwrite those of ``m-16``. The pass for ``n``
reads pilots down to symbol ``u(n)-15``, so a pilot of symbol ``m`` is
accepted only after every pass with ``u(n) < m`` has read the history, that is
after ``m - L`` passes for ``m >= 4``. In normal operation the next symbol
arrives about 20,000 cycles after a pass ends and this never stalls. A SYM beat
for symbol ``m`` also waits until fewer than eight symbols are ahead of the
last pass sent. Neither wait applies once the burst is killed, because its
estimates are no longer used.

Bursts, kill and release
------------------------

A header is taken only when the previous burst's TRL has left. The lookahead of
the bound bank is latched with the header.

The chest issues exactly one pass for every data symbol whose SYM beat it has
taken, killed or not. The FFT hands a ring slot to the equalizer with each SYM
beat, and the equalizer frees the slot only after the last pair of that
symbol's pass, so a missing pass would strand the slot and stall the FFT at the
next burst that needs it. ``ssn_eq`` reads and frees the slots of a killed
burst as usual and drops only its output.

When the burst's kill bit is set, pilot beats are accepted without writing the
history, and every SYM beat still counts. Passes no longer wait for ``u(n)``.
Each symbol whose SYM beat has arrived gets its pass at once, with whatever
estimates the history holds, and SYM beats that arrive after the kill get
theirs as they come. A trailer that arrives before ``u(n)`` of some symbols
(for example because the FFT dropped the rest of a killed burst) is handled
the same way: the remaining passes of the symbols taken run back to back, and
the TRL follows them. A TRL leaving with ``burst.bound`` set pulses
``chest_ctl_release_valid_o`` with ``burst.bank`` one cycle later, also for
killed bursts.

Fixed point
-----------

Pilots and estimates are 16-bit I/Q, taps 16-bit with 14 fractional bits. The
time filter keeps full 32-bit products, adds four complex terms and rounds to
18 bits (half up, ``(x + 2^13) >> 14``) with saturation. The two extra bits
cover tap sums up to 4 on full-scale pilots. The frequency filter multiplies 18
by 16 bits, adds twelve complex terms in 39 bits, and rounds and saturates to
16 bits.

Each output component is therefore within ``0.5 + 0.5·Σ(|Re w_i| + |Im w_i|)``
LSB of the exact result of the filter equations on the same pilots and taps,
which is the tolerance that the testbench applies per carrier. That error is
far below the noise. ``dv/chest/evm_check.py`` equalizes QPSK on two antennas
over a two-path Rayleigh channel at 30 dB SNR with the rounded and the exact
estimator, using the same taps. At a channel level of 2000 (rms, in FFT output
units) the EVM differs by less than 0.01 dB, and at 128 by 0.06 dB. The 0.5 dB
budget is met with margin as long as the FFT output keeps the channel above
about 7 bits.

Verification
------------

``tb_chest`` drives pilots and coefficient loads from ``gen_chest.py``. The
generator computes Wiener sets with ``scipy.linalg`` (time vectors for every
``(d, v)`` from a Jakes correlation with a Doppler shift, the 72 frequency
vectors from the true bin positions for an exponential or two-path delay
profile) and the expected estimates from the filter equations in
``chest_model.py``. The cases are listed below.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``chest_main``
     - L = 3, 1024 points, a 14-symbol and a 6-symbol burst sharing one set,
       antenna 1 30 dB down on the lowest third of the carriers, random
       back-pressure
   * - ``chest_head``
     - L = 0, nsym = 4 at 512 and 1024 points (head and tail passes together),
       an unbound burst without data, a burst with one antenna outside the mask,
       no back-pressure, pass time at most 450 cycles
   * - ``chest_abort``
     - Kill at symbol 7 of a 14-symbol burst whose pilots and SYM beats all
       still arrive, reset in the middle of a pass and a replay after
       reloading both banks, two sets with L = 3 and 0
   * - ``chest_kill``
     - L = 3: a kill while the pilots of symbol 9 arrive, then the SYM beats
       of symbols 9 and 10 and the trailer; a trailer after 6 of 8 symbols
       without a kill; a kill during the pilots of symbol 0 with two SYM beats;
       a clean burst at L = 0 in between, random back-pressure

After a kill the testbench checks every pass for its symbol, pair order and
``last`` flag but not its estimates or phase terms, and a pass whose ``u(n)``
never arrived (tolerance -1 in ``exp.txt``) likewise. Every TRL must carry the
``pre_noise`` that the testbench put on the incoming trailer. At each trailer it
checks that the number of passes equals the number of SYM beats sent. The
checker ``ssn_chest_chk`` asserts the same count at every trailer and that no
pass ends before its own SYM beat was taken.
