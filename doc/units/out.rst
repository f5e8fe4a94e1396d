Output (ssn_out)
================

``ssn_out`` turns the decoder's hard decisions into one AXI4-Stream packet per
codeword and hands each burst's trailer to ``ssn_ctl``. The CRC flag is on
every beat of a packet, so a whole codeword is buffered and checked before its
first beat leaves.

Buffering and CRC
-----------------

A codeword of ``K = kb·Z`` bits arrives as ``kb`` columns of ``Z`` bits. The
columns are gathered into 384-bit words (8, 4, 2 or 1 columns for ``Z`` = 48,
96, 192 or 384), which hold exactly three 128-bit beats. A word's first column
clears the rest of the word, so the codeword's last word is zero padded. Each
finished word is written into one of two codeword slots of a 20 x 384-bit RAM
and at the same time enters the CRC stage, which takes 128 bits per cycle.
Because the CRC is linear, the share of the 128 data bits is formed in one
cycle and combined with the share of the register in the next, which keeps
the wide XOR tree out of the feedback path.
The input waits while the CRC stage still holds the previous word, so at
``Z = 384`` it takes one column every three cycles, the same rate at which the
packet leaves. Beats from the decoder enter a two-entry register slice
(``ssn_skid``) first, so ``ldpc_out_ready_o`` comes straight from a flop and
does not depend on the beat, and the column decode starts from registers.
Kill bits are registered on entry, so the unit acts on a kill one cycle after
the port shows it.

The CRC register starts at 0xFFFF and runs over all ``K`` bits and the zero
padding. The CRC field is the remainder of the payload, so the register ends
at zero exactly when the CRC matches, and trailing zeros keep a zero register
at zero and a non-zero one non-zero. ``crc_ok`` is therefore the test of the
final register for zero.

Sending
-------

Slots are filled and sent in turn, so one codeword is sent while the next one
fills. A slot is sent once its CRC is known. Each 384-bit word is read once and
held on the RAM output for its three beats, and the next word is read while
the third beat is loaded, so a packet leaves at one beat per cycle whenever
``m_axis_tready_i`` is high. Byte ``m`` of the payload holds ``c(8m)`` in its
most significant bit and goes to byte lane ``m mod 16`` of beat ``m div 16``.
Every output is a flop.

.. list-table:: Packet of one codeword
   :header-rows: 1

   * - Item
     - Value
   * - Beats
     - ``ceil((K - 16)/128)``
   * - ``tkeep`` on the last beat
     - Lanes ``0`` to ``((K - 16)/8 - 1) mod 16``, all 16 when that is 0
   * - ``tuser``
     - ``seq``, ``slot`` and ``cw`` of the codeword, ``last_cw`` and
       ``converged`` from the decoder, ``crc_ok``, ``aborted``

Trailer
-------

The trailer from the decoder is accepted once no codeword of the burst is
buffered and the last beat has left, and one cycle later
``out_ctl_valid_o`` is high for one cycle. The trailer carries the incoming
context with three fields replaced.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``iters_max``
     - Largest ``iters`` over the burst's codewords, 0 without data
   * - ``cw_done``
     - Packets delivered complete (not cut by a kill)
   * - ``crc_pass``
     - Packets delivered complete with ``crc_ok`` set

Kill
----

A packet in progress when the burst's kill bit is set ends at the next beat
loaded into the output register, which has ``tlast`` and ``aborted`` set and
keeps its payload. A beat already on the port stays as it is. Buffered
codewords of the burst are dropped without a packet, a column beat of a killed
burst is taken and dropped, and a partly gathered codeword frees its slot.
The trailer still goes to ``ssn_ctl``.

Verification
------------

The testbench (``dv/out``) plays the decoder with random gaps and holds
``m_axis_tready_i`` low at random. ``out_model.py`` builds codewords with NumPy,
with a correct CRC on about 70 % of them and one flipped bit on the rest, and
gives the expected bytes, ``tkeep``, ``tuser`` and trailer of every packet.
Every beat is compared, and ``ssn_out_chk`` checks the AXI4-Stream rules,
``tkeep``, the abort cut and that the trailer follows the last beat.

.. list-table::
   :header-rows: 1

   * - Scenario
     - Test and seeds
     - Content
   * - packets
     - ``out_l384`` 1, 4 and ``out_l96`` 1
     - Every lifting size, a burst without data, ``tready`` high 70 % (40 %
       at 96 lanes) of the cycles
   * - kill
     - ``out_l384`` 2, 5 and ``out_l96`` 2
     - Kill in the middle of a packet (cut, dropped packets, trailer), and a
       kill right after a burst's first column
   * - rate
     - ``out_l384`` 3, 6
     - ``tready`` always high: no idle cycle inside a packet
