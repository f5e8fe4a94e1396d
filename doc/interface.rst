Interface specification
=======================

Susono-OFDM receives scheduled OFDM uplink bursts on ``NANT`` antenna ports, all
in one clock domain (``clk_i``), and delivers each burst's decoded payload on a
128-bit AXI4-Stream. Firmware posts a descriptor for every burst before it
arrives and reads one completion record per descriptor afterwards, both over
AXI4-Lite. This page defines everything that can be seen at the ports: the
signals, the registers, the descriptor and completion formats, the air
interface that the block expects, and the outcome wherever two requests meet on
one resource. The reference model and the top-level tests are written from this
page alone.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Legal values
     - Default
     - Meaning
   * - ``NANT``
     - 1, 2, 4
     - 2
     - Antenna ports
   * - ``LLR_W``
     - 5, 6, 7
     - 6
     - Channel LLR width into the decoder, in bits
   * - ``LANES``
     - 96, 192, 384
     - 384
     - Decoder lanes. The largest lifting size that the build accepts.
   * - ``DESC_DEPTH``
     - 4 to 32
     - 16
     - Descriptor queue entries. The completion queue has the same depth.
   * - ``SOFT_ENTRIES``
     - 0 to 16
     - 8
     - Soft-buffer entries for combining retransmissions, one codeword group
       each (see `Soft combining`_). 0 builds no soft buffer.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - The only clock. The reference flow targets 575 MHz (timing results on
       the Status page).
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset, released synchronously to ``clk_i``
   * - ``s_axis_ant_tvalid_i``
     - in
     - ``NANT``
     - Sample valid, one bit per antenna
   * - ``s_axis_ant_tready_o``
     - out
     - ``NANT``
     - High in every cycle outside reset
   * - ``s_axis_ant_tdata_i``
     - in
     - ``NANT`` x 32
     - Sample: bits 15:0 in-phase, bits 31:16 quadrature, two's complement
   * - ``s_axis_ant_tuser_i``
     - in
     - ``NANT`` x 1
     - Slot mark: high on the first sample of a slot
   * - ``s_axil_awvalid_i``, ``s_axil_awready_o``
     - in, out
     - 1, 1
     - AXI4-Lite write address handshake
   * - ``s_axil_awaddr_i``
     - in
     - 13
     - Write byte address
   * - ``s_axil_awprot_i``
     - in
     - 3
     - Ignored
   * - ``s_axil_wvalid_i``, ``s_axil_wready_o``
     - in, out
     - 1, 1
     - Write data handshake
   * - ``s_axil_wdata_i``, ``s_axil_wstrb_i``
     - in
     - 32, 4
     - Write data and byte strobes
   * - ``s_axil_bvalid_o``, ``s_axil_bready_i``
     - out, in
     - 1, 1
     - Write response handshake
   * - ``s_axil_bresp_o``
     - out
     - 2
     - ``OKAY`` (0) or ``SLVERR`` (2)
   * - ``s_axil_arvalid_i``, ``s_axil_arready_o``
     - in, out
     - 1, 1
     - Read address handshake
   * - ``s_axil_araddr_i``
     - in
     - 13
     - Read byte address
   * - ``s_axil_arprot_i``
     - in
     - 3
     - Ignored
   * - ``s_axil_rvalid_o``, ``s_axil_rready_i``
     - out, in
     - 1, 1
     - Read data handshake
   * - ``s_axil_rdata_o``, ``s_axil_rresp_o``
     - out
     - 32, 2
     - Read data and response
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1, 1
     - Payload handshake. Back-pressure is honoured at every beat.
   * - ``m_axis_tdata_o``
     - out
     - 128
     - Payload bytes, byte lane ``j`` in bits ``8j+7:8j``
   * - ``m_axis_tkeep_o``
     - out
     - 16
     - All ones except on the last beat of a packet
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of a codeword's packet
   * - ``m_axis_tuser_o``
     - out
     - 40
     - Packet status, constant over a packet but for ``aborted`` (see
       `Payload stream`_)
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

All outputs come from flops, except ``s_axis_ant_tready_o``, which follows
``rst_ni`` so that a sample offered in the first cycle after reset is taken.
No other input reaches an output through logic only.

Sample ports
------------

The digital front end delivers one sample per antenna every 1/30.72 us, as a
beat with ``tvalid`` high for one cycle. The ports cannot be back-pressured and
``tready`` is high in every cycle outside reset. All ``NANT`` ports are
expected to carry a beat in the same cycle. A cycle in which some but not all
ports carry a beat is a skew event: it is counted in ``CNT_SKEW``, sets
``ERROR.SKEW`` and ``IRQ_STATUS.INPUT``, and the missing samples are taken as
zero. The sample set still counts as one sample.

Every sample set advances the sample count (``SAMPLE_COUNT``, 32 bits,
wrapping) and the position in the slot. A slot mark (``tuser`` high on any port
that carries a beat) starts a slot: the sample in slot becomes 0 and the slot
number becomes the value firmware wrote to ``SLOT_NEXT`` since the previous
mark, or the previous slot number plus one when nothing was written. When
``SLOT_LEN`` samples pass without a mark, the block starts the next slot itself
and reports a missing mark (``CNT_SLOT``, ``ERROR.SLOT``, ``IRQ_STATUS.INPUT``).
That slot takes the previous slot number plus one, and a value written to
``SLOT_NEXT`` is kept for the next mark.
A later mark that arrives before ``SLOT_LEN`` samples is reported the same way
and is obeyed. A skew event shows in ``ERROR.SKEW``, ``IRQ_STATUS.INPUT`` and
``CNT_SKEW``, and a slot-mark fault in ``ERROR.SLOT``, ``IRQ_STATUS.INPUT``
and ``CNT_SLOT``, from the fourth cycle after the port cycle of the set, and
so does ``irq_o`` when ``INPUT`` is enabled.

After reset the first set is sample 0 of slot 0 unless it carries a mark, and
the reset value of ``SLOT_NEXT`` counts as written, so a first mark with
nothing written starts slot 0. The first mark after reset only aligns the
slots and is never reported, even when it comes before ``SLOT_LEN`` samples.
Missing marks are reported before the first mark too. No test runs long
enough for ``SAMPLE_COUNT`` to wrap.

Each antenna's DC offset is removed by a first-order average,
``dc <- dc + (x - dc) / 4096`` per sample, starting from zero at reset.

Descriptors
-----------

Firmware writes the four staging registers ``DESC0`` to ``DESC3`` and then
writes any value to ``DESC_POST``. The post is answered ``OKAY`` when the
descriptor is queued and ``SLVERR`` when it is refused. The decision is made in
the third cycle after the post is accepted and the response follows in the
next cycle. An accepted descriptor takes the next 8-bit sequence number (0
after reset, wrapping), which is readable in ``QUEUE.LAST_SEQ``. The staging
registers keep their contents after a post and read back only the bits of the
fields below.

.. list-table:: Descriptor fields
   :header-rows: 1

   * - Field
     - Register bits
     - Encoding and legal range
   * - ``slot``
     - ``DESC0[15:0]``
     - Slot whose first sample opens the detection window
   * - ``win``
     - ``DESC0[31:16]``
     - Window length in samples, 1 to 65535
   * - ``nsym``
     - ``DESC1[7:0]``
     - Data symbols after the preamble, 4 to 255
   * - ``ant``
     - ``DESC1[11:8]``
     - Antenna mask, nonzero, only antennas that the build has
   * - ``nfft``
     - ``DESC1[12]``
     - 0 = 512 points, 1 = 1024 points
   * - ``cp``
     - ``DESC1[14:13]``
     - 0 = 1/16, 1 = 1/8, 2 = 1/4 of ``nfft``; 3 is refused
   * - ``qam``
     - ``DESC1[17:16]``
     - 0 = QPSK, 1 = 16-QAM, 2 = 64-QAM, 3 = 256-QAM (Qm = 2, 4, 6, 8)
   * - ``z``
     - ``DESC1[19:18]``
     - 0 = 48, 1 = 96, 2 = 192, 3 = 384; at most ``LANES``
   * - ``kb``
     - ``DESC1[23:20]``
     - 6, 8, 9 or 10 information columns
   * - ``coef``
     - ``DESC1[27:24]``
     - Coefficient set, 0 to 15
   * - ``e``
     - ``DESC2[14:0]``
     - Transmitted bits per codeword, (``kb`` + 2)·Z to 18,432, a multiple of Qm
   * - ``iters``
     - ``DESC2[20:16]``
     - Iteration cap, 1 to 16
   * - ``ncw``
     - ``DESC3[11:0]``
     - Codewords in the burst, at least 1, with ``ncw``·``e``/Qm at most ``nsym``
       times the data carriers per symbol (770 at 1024 points, 385 at 512)
   * - ``soft``
     - ``DESC3[13:12]``
     - 0 = off, 1 = store, 2 = combine; 3 is refused, and so is 1 or 2 on a
       build without a soft buffer
   * - ``sbuf``
     - ``DESC3[19:16]``
     - First soft-buffer entry of the burst, with ``sbuf`` + g at most
       ``SOFT_ENTRIES`` when ``soft`` is 1 or 2 (g is the burst's number of
       codeword groups, see `Soft combining`_); ignored when ``soft`` is 0

Bits not listed are ignored. A post is refused, with ``SLVERR`` and without a
sequence number or a completion, when any field is outside its range
(``ERROR.FIELD``), when the descriptor queue holds ``DESC_DEPTH`` entries
(``ERROR.FULL``), or when the credit rule below would be broken
(``ERROR.CREDIT``). Every refused post counts once in ``CNT_REFUSED`` and
sets every error bit that applies. A full queue always breaks the credit rule
too, so ``ERROR.FULL`` never comes alone. The counts that decide a post are
those before any take, trailer or pop in the cycle of the decision.

The credit rule keeps the completion queue from ever overflowing. A descriptor
is outstanding from its acceptance until its completion is popped. A post is
accepted only while fewer than ``DESC_DEPTH`` descriptors are outstanding.

Descriptors leave the queue in order. The block takes the head descriptor when
the previous burst's preamble decision is made, so a descriptor posted ahead of
time waits in the queue for its window.

Because the block takes the head as soon as sync is free, and a taken
descriptor stays outstanding until its record is popped, at most
``DESC_DEPTH`` - 1 descriptors wait in the queue while the credit rule holds.
A post that finds ``DESC_DEPTH`` outstanding is therefore refused with
``ERROR.CREDIT`` alone, and ``ERROR.FULL`` is not set through the ports. The
controller keeps the check so that its queue can never be overrun, and its
own testbench reaches it.

Burst timing and detection
--------------------------

The window of a descriptor is the ``win`` samples that start with the first
sample of slot ``slot``. When the block takes a descriptor whose window start
has already passed, the burst completes with status ``LATE`` without looking
at any sample. The window start has passed when a sample of its slot or of a
later slot has arrived. Slot numbers wrap at 16 bits: slot ``a`` counts as at
or after slot ``b`` when ``(a - b) mod 65536 < 32768``, so a window can be
posted at most 32,768 slots ahead. A burst is also ``LATE`` when the slot
numbering jumps past its slot while it waits. No test posts a window near that
limit (the farthest is about 2,000 slots ahead) or lets the numbering jump past
a waiting window. Otherwise the window opens in the fifth cycle after the port
cycle of its first sample, and the block binds the coefficient set (see
`Coefficients`_), then searches for a preamble whose first sample (the first
sample of its cyclic prefix) lies inside the window. A preamble whose first
sample is the window's last sample is found.
When none is found the burst completes with status ``MISSED``.

Detection uses the delayed autocorrelation of the preamble's two identical
halves, summed over the burst's antennas,

.. math::

   P(d) = \sum_a \sum_{m=0}^{N/2-1} r_a(d+m)\, r_a^*(d+m+N/2), \qquad
   R(d) = \sum_a \sum_{m=0}^{N/2-1} |r_a(d+m+N/2)|^2

where ``d`` is the candidate position of the preamble's useful part. A position
qualifies when ``|P(d)|^2 >= T·R(d)^2`` with ``T = DETECT.THRESHOLD / 65536``
and ``R(d) >= DETECT.MIN_POWER · 65536`` (``r`` in sample units). The
fractional CFO comes from the angle of ``P`` at the plateau and is estimated
within half a subcarrier spacing. The CFO does not change ``|P|``, so a
burst with CFO up to ±0.45 subcarrier is detected like one without. On the
plateau ``|P|/R`` tends to ``ρ/(1 + ρ)``, with ``ρ`` the SNR of the samples,
which for white noise lies 0.86 dB below the SNR per used carrier. The
squared ratio reaches the reset threshold at about 5 dB per antenna, and
``THRESHOLD`` 0x3000 at about 0 dB. Both figures are computed from that
limit, not measured.

The first qualifying position opens a run, which follows the largest
``|P(d)|^2`` and ends 32 positions after ``|P(d)|^2`` was last at or above 3/4
of that largest value, or ``N + CP`` positions after it opened. With ``d_e``
the last position at or above 3/4, the coarse useful start is
``c0 = d_e - N/16``. The plateau is strong when ``|P|^2 >= R^2/2`` at the
largest ``|P|^2`` of the run.

Fine timing correlates the received preamble with a reference of one
preamble half, ``N/2`` samples with five levels per component. The reference
is built from the preamble's spectrum with a Hamming weight across the band,
which keeps the correlation's sidelobes low next to its peak:

.. math::

   g(n) = \sum_b w(b)\, X_b\, e^{j 2\pi b n / N}, \qquad
   w(b) = 0.54 + 0.46 \cos\frac{\pi b}{N_u/2 + 2}, \qquad n = 0 \ldots N/2-1

   q(n) = Q(\mathrm{Re}\, g(n)) + j\, Q(\mathrm{Im}\, g(n)), \qquad
   Q(v) = \mathrm{clip}(\mathrm{round}(v / 0.7\sigma), -2, 2)

where ``b`` runs over the preamble's even bins, ``X_b`` is the bin's value
(see `Air interface`_), ``Nu`` is 840 or 420 and ``σ^2`` is the mean of
``|g(n)|^2 / 2`` over the half. The candidates are 96 useful starts,
``c0 - 64`` to ``c0 + 31`` when the plateau is strong and ``c0 - 48`` to
``c0 + 47`` otherwise. With ``c1`` the first candidate, every
candidate is measured on the same samples, the ``N/2`` from ``w = c1 + N/2``:

.. math::

   M(c) = \sum_a \Big| \sum_{m=0}^{N/2-1} r_a(w+m)\, q^*\big((w + m - c) \,\mathrm{mod}\, N/2\big) \Big|^2

The whole preamble symbol, prefix included, is periodic with period ``N/2``,
and those samples lie inside it for every candidate, so ``M`` is the cyclic
correlation of the reference with the preamble. Beyond one sample from its
peak it stays 25.0 dB (``N`` = 512) and 25.7 dB (``N`` = 1024) below the
peak, as computed from the reference without noise and not measured by a
test. Noise adds a floor to ``M``. With ``E(d)`` the energy of the ``N``
samples from ``d``, summed over the burst's antennas, and ``d_n`` the
position of the run where ``E(d) - 2|P(d)|`` is smallest, the floor is

.. math::

   F = \frac{E(d_n) - 2|P(d_n)|}{N} \sum_{n=0}^{N/2-1} |q(n)|^2

The chosen candidate is the earliest ``c`` with ``20·M(c) >= max M``
(13 dB), ``M(c) >= 16·F`` (12 dB above the floor) unless ``M(c) = max M``,
and ``M(c) >= M(c+1)``, where ``M`` after the last candidate counts
as 0. The floor term matters only at low SNR. At 0 dB, ``16·F`` lies about
9.5 dB below the peak at ``N`` = 512 and 12.5 dB below it at 1024, for any
number of antennas. On one antenna at 512 the 13 dB rule alone lets one of the
96 noise values through in several percent of such bursts. With 3 dB left
for noise, the floor admits an earliest path 10 dB below the strongest from
about 4 dB SNR at ``N`` = 512 and from 1 dB at 1024 (computed from the
reference). The burst start is
the chosen candidate minus ``CP``, the first sample
of the preamble's prefix on the earliest path. A start outside the window
gives ``MISSED``.

The 13 dB rule finds an earliest path down to 10 dB below the strongest
(powers summed over the burst's antennas), with 3 dB left for noise and for
the other paths' sidelobes. The chosen candidate is then within ±2 samples of
that path's useful start. The bound does not hold for every burst at 0 dB on
one antenna, where fine timing now and then places a burst tens of samples
early (see the Status page). Because ``c0`` follows the end
of the strongest path's plateau, the candidates reach an earliest path that
leads the strongest by up to about 40 samples. That reach comes from a
floating-point study of the coarse start and is not measured by a test, whose
paths lie at most 31 samples apart.

Detection assumes no interference that repeats every ``N/2`` samples, such as
a carrier on any bin or a DC step, beyond a DC residual 31 dB below the burst,
which the tests apply. A burst with stronger interference of that kind may be
placed late or missed.

A path at delay ``D`` after the earliest one appears in the FFT window at a
delay of ``BACKOFF + D - e``, with ``e`` the timing error (positive when
late). The recommended ``BACKOFF`` is the reset value 8, which covers the
error and keeps paths up to 6 samples ahead of the chosen one, weaker than
the 13 dB limit, out of the previous symbol. Firmware computes the Wiener
sets for the delay window from ``BACKOFF - 2`` to ``BACKOFF + D_max + 2``
samples, where ``D_max`` is the largest path delay it expects.

The burst's last sample is the last sample of its last data symbol. The
completion's ``t_done`` field counts the cycles from the cycle in which that
sample is accepted on the ports to the cycle in which the completion record is
written. The block knows that sample from its own timing estimate, so
``t_done`` can differ from the true figure by the timing error, within two
samples (38 cycles) wherever the ±2-sample bound above holds. For a burst
that completes without data (``LATE``, ``MISSED``, ``COEF_MISSING``,
``ABORTED`` in the queue, or killed before its preamble decision) it counts
from sync's report of the burst, as `Completions`_ gives exactly.

Three targets apply, and their measured figures are on the Status page. At Z = 384, 256-QAM and 10 iterations the completion record must be
written within 12,000 cycles of the cycle in which the burst's last sample is
accepted on the ports. The LLRs of data symbol ``n`` must leave the demapper,
inside the block, within 3,000 cycles of the port cycle of the last sample of
data symbol ``n+3`` of the same burst. Back-to-back bursts with a one-symbol
guard at the largest format must lose no sample.

Completions
-----------

Every accepted descriptor yields exactly one completion record, in post order.
The record is written in the cycle in which the burst's trailer reaches the
controller. The head record is read from ``CPL0`` to ``CPL5``. Writing any
value to ``CPL_POP`` removes it. A pop of an empty queue is answered ``SLVERR``
and sets ``ERROR.POP_EMPTY``. ``CPL0.VALID`` is 0 while the queue is empty, and
the other fields then read 0.

``flags`` holds the flags that the trailer brings from the chain, plus
``aborted`` or ``timeout`` when the controller killed the burst in the chain
for that reason. Units pass a killed burst's trailer with its flags unchanged,
except that the decoder adds ``combined`` and ``soft_mismatch`` for the groups
whose loads began before the kill, the group whose load the kill cut short
included (see `Soft combining`_).

``t_done`` starts at the port cycle of the sample set whose index sync
reported as the burst's last sample, while the burst is the oldest one waiting
for it. The controller sees that set three cycles later. For a burst without
data sync reports the index of the newest set it has seen, which has already
arrived, so the count starts in the cycle after that report, or in the cycle
after the previous burst's start is seen if that is later. A record written
before its start is seen (a burst with data killed before its last sample)
has ``t_done`` 0.

.. list-table:: Completion record
   :header-rows: 1

   * - Field
     - Register bits
     - Meaning
   * - ``seq``
     - ``CPL0[7:0]``
     - Sequence number of the descriptor
   * - ``status``
     - ``CPL0[11:8]``
     - Status code, below
   * - ``flags``
     - ``CPL0[19:12]``
     - Every condition that occurred: bit 0 missed, 1 late, 2 coefficients
       missing, 3 aborted, 4 timeout, 5 drop, 6 combined, 7 soft mismatch
       (see `Soft combining`_)
   * - ``valid``
     - ``CPL0[31]``
     - A record is present
   * - ``slot``
     - ``CPL1[15:0]``
     - The descriptor's slot
   * - ``iters_max``
     - ``CPL1[20:16]``
     - Largest iteration count of the burst's codewords, 0 without data
   * - ``crc_pass``
     - ``CPL2[11:0]``
     - Codewords delivered whole whose CRC matched
   * - ``cw_done``
     - ``CPL2[23:12]``
     - Codewords delivered whole on the payload stream. A packet cut by a
       kill counts in neither field.
   * - ``snr_db``
     - ``CPL3[15:0]``
     - Signed, in 1/16 dB (see `Measurements`_)
   * - ``cfo``
     - ``CPL3[31:16]``
     - Signed, in 2^-24 cycles per sample
   * - ``t_done``
     - ``CPL4[31:0]``
     - Cycles from the burst's last sample to this record
   * - ``noise``
     - ``CPL5[15:0]``
     - Noise power per antenna and carrier, in units of 256 squared FFT output
       LSBs, saturating at 65535
   * - ``sat_count``
     - ``CPL5[31:16]``
     - FFT outputs saturated in this burst, saturating at 65535

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - Every codeword was decoded and delivered. CRC results are in ``crc_pass``.
   * - 1
     - ``MISSED``
     - No preamble started inside the window
   * - 2
     - ``LATE``
     - The window had started when the descriptor was taken
   * - 3
     - ``COEF_MISSING``
     - The coefficient set was not valid in either bank when the window opened
   * - 4
     - ``ABORTED``
     - Firmware aborted the burst
   * - 5
     - ``TIMEOUT``
     - The burst had not completed ``TIMEOUT`` cycles after its last sample
   * - 6
     - ``DROP``
     - Samples of the burst were lost in the history buffer. The payload is
       delivered but may be wrong.

When several conditions occur the code is the first of ``MISSED``, ``LATE``,
``COEF_MISSING``, ``ABORTED``, ``TIMEOUT``, ``DROP``, ``OK``.

Payload stream
--------------

Each codeword of a burst becomes one packet, in codeword order, and bursts
follow in completion order. A burst's packets all leave before its completion
record is written. Bursts without data send no packet.

A codeword carries ``K = kb·Z`` information bits ``c_0 ... c_{K-1}``. The first
``K - 16`` are the payload and the last 16 are its CRC. The payload is sent as
``(K - 16)/8`` bytes: byte ``m`` holds ``c_{8m}`` in its most significant bit
down to ``c_{8m+7}`` in its least significant bit, and goes to byte lane
``m mod 16`` of beat ``m div 16``. On the last beat ``tkeep`` marks the lanes in
use from lane 0 up. The packet is sent whether or not its CRC matches.

.. list-table:: ``m_axis_tuser_o``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``seq``
     - Burst sequence number
   * - 23:8
     - ``slot``
     - The descriptor's slot
   * - 35:24
     - ``cw``
     - Codeword index in the burst, from 0
   * - 36
     - ``last_cw``
     - The burst's last codeword
   * - 37
     - ``crc_ok``
     - The CRC matched (valid on every beat, computed before the first beat)
   * - 38
     - ``converged``
     - The decoder's syndrome check passed
   * - 39
     - ``aborted``
     - The packet was cut short by an abort or a timeout

When a burst is aborted or times out while one of its packets is being sent,
the first beat presented from the third cycle after the abort is accepted or
the timeout fires ends the packet with ``tlast`` and ``aborted`` high. A beat
already presented is sent unchanged. No later packet of the burst is sent.

AXI4-Lite
---------

Every ready comes from a flop. In the cycle after the slave sees both
``awvalid`` and ``wvalid`` high with no write outstanding, it raises
``awready`` and ``wready`` together for one cycle and accepts the write. In the
cycle after it sees ``arvalid`` high with no read data waiting, it raises
``arready`` for one cycle and accepts the read. A request is therefore
accepted in its second cycle at the earliest. The slave takes one write and
one read at a time. A write is outstanding, and read data is waiting, up to
and including the cycle in which the response is taken. A write and a read
offered in the same cycle are accepted in the same cycle, and the read returns
the state before the write. Read data and every write response except a
post's are returned in the cycle after acceptance and held until taken. A write
takes effect in its accepting cycle.

A write whose ``wstrb`` is not ``4'b1111``, a write to a read-only register, and
a read or write of an address that is not in the map, are answered ``SLVERR``,
change nothing else, and set ``ERROR.ACCESS``. A write to ``DESC_POST`` whose
``wstrb`` is not ``4'b1111`` is not a post and is answered in the cycle after
acceptance. An address that is not a multiple of 4 is not in the map. Reads of
write-only registers, the window included, return 0 with ``OKAY``. Bits outside
the listed fields of a register read as 0 and ignore writes.

Register map
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x53534E01
     - Block identifier and version
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - ``[2:0]`` NANT, ``[7:4]`` LLR_W, ``[15:8]`` LANES/48, ``[23:16]`` DESC_DEPTH,
       ``[28:24]`` SOFT_ENTRIES
   * - 0x008
     - ``SLOT_NEXT``
     - RW
     - 0
     - ``[15:0]`` number that the next slot mark takes
   * - 0x00C
     - ``SLOT_LEN``
     - RW
     - 15360
     - ``[15:0]`` samples per slot, for missing-mark detection
   * - 0x010
     - ``TIME``
     - RO
     - 0
     - ``[15:0]`` sample in slot, ``[31:16]`` slot number
   * - 0x014
     - ``SAMPLE_COUNT``
     - RO
     - 0
     - Sample sets received since reset, wrapping
   * - 0x018
     - ``TIMEOUT``
     - RW
     - 0
     - Cycles from a burst's last sample to its timeout; 0 turns timeouts off
   * - 0x01C
     - ``BACKOFF``
     - RW
     - 8
     - ``[10:0]`` samples by which the FFT window starts early, inside the
       cyclic prefix; values above the prefix length act as the prefix length
   * - 0x020
     - ``DETECT``
     - RW
     - 0x0010_8000
     - ``[15:0]`` THRESHOLD, ``[31:16]`` MIN_POWER
   * - 0x030 to 0x03C
     - ``DESC0`` to ``DESC3``
     - RW
     - 0
     - Descriptor staging
   * - 0x040
     - ``DESC_POST``
     - WO
     -
     - Posts the staged descriptor
   * - 0x044
     - ``QUEUE``
     - RO
     - 0
     - ``[5:0]`` descriptors queued, ``[13:8]`` outstanding, ``[21:16]``
       completions waiting, ``[31:24]`` LAST_SEQ (sequence of the last accepted
       post)
   * - 0x050 to 0x064
     - ``CPL0`` to ``CPL5``
     - RO
     - 0
     - Head completion record
   * - 0x068
     - ``CPL_POP``
     - WO
     -
     - Pops the head completion
   * - 0x070
     - ``ABORT``
     - WO
     -
     - ``[7:0]`` sequence number to abort
   * - 0x074
     - ``ABORT_RESULT``
     - RO
     - 0
     - ``[1:0]`` result of the last abort (0 unknown, 1 queued, 2 in the chain,
       3 already completed), ``[15:8]`` its sequence number
   * - 0x080
     - ``COEF_BANK``
     - RW
     - 0
     - ``[0]`` bank that the coefficient window and ``COEF_COMMIT`` address
   * - 0x084
     - ``COEF_COMMIT``
     - WO
     -
     - ``[3:0]`` set number, ``[9:8]`` lookahead L
   * - 0x088
     - ``COEF_STATUS``
     - RO
     - 0
     - Per bank ``b`` at bit ``8b``: ``[0]`` valid, ``[1]`` bound, ``[5:2]`` set,
       ``[7:6]`` lookahead
   * - 0x090
     - ``IRQ_STATUS``
     - W1C
     - 0
     - ``[0]`` CPL, ``[1]`` ERROR, ``[2]`` DROP, ``[3]`` TIMEOUT, ``[4]`` MISSED,
       ``[5]`` INPUT
   * - 0x094
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x098
     - ``ERROR``
     - W1C
     - 0
     - Sticky: ``[0]`` FIELD, ``[1]`` FULL, ``[2]`` CREDIT, ``[3]`` COEF_BOUND,
       ``[4]`` COEF_COMMIT, ``[5]`` POP_EMPTY, ``[6]`` ACCESS, ``[7]`` SKEW,
       ``[8]`` SLOT
   * - 0x0A0 to 0x0C8
     - counters
     - RO
     - 0
     - 32-bit, saturating: ``CNT_REFUSED``, ``CNT_MISSED``, ``CNT_LATE``,
       ``CNT_DROP``, ``CNT_TIMEOUT``, ``CNT_ABORTED``, ``CNT_OVERRUN``,
       ``CNT_SKEW``, ``CNT_SLOT``, ``CNT_COEF_MISSING``, ``CNT_COMPLETED``
       at consecutive words
   * - 0x1000 to 0x1F3C
     - coefficient window
     - WO
     -
     - 976 words of the bank named by ``COEF_BANK``

``IRQ_STATUS.CPL`` is set when a completion record is written,
``IRQ_STATUS.ERROR`` by every event that sets an ``ERROR`` bit (also one that
is already set), ``DROP``, ``TIMEOUT`` and ``MISSED`` when a completion with
that flag is written, and ``INPUT`` on a skew event or a slot-mark fault. A
write of 1 to a bit of ``IRQ_STATUS`` or ``ERROR`` clears it unless an event
sets it in the same cycle. ``irq_o`` equals ``|(IRQ_STATUS & IRQ_ENABLE)`` in
every cycle. ``CNT_OVERRUN`` counts history overruns,
``CNT_DROP`` completions with the drop flag. The other counters count
completions with that status code, and ``CNT_COMPLETED`` counts every
completion.

Aborts and timeouts
-------------------

Writing a sequence number to ``ABORT`` aborts that burst. If it is still in the
descriptor queue it is marked there and later completes with ``ABORTED``
without touching the coefficients or the samples (result 1). If it is in the
chain, its work is dropped wherever it is and it completes with ``ABORTED``
(result 2). If its completion was already written, or the number is not
outstanding, nothing happens (result 3 or 0). When the abort meets the cycle in
which the burst's completion is written, the completion wins and the result is
3.

While a burst is in the chain the controller holds its kill bit
(``ctl_kill[seq]``) set from the cycle after the abort or timeout until its
trailer arrives. No kill bit is set for a sequence number that is not in the
chain.

With ``TIMEOUT`` nonzero, a burst whose completion is not written within
``TIMEOUT`` cycles after its last sample is dropped in the same way and
completes with ``TIMEOUT``. With ``S`` the cycle in which ``t_done`` starts
counting, the timeout fires in the first cycle ``t`` with ``t >= S + TIMEOUT``
and ``t >= S + 2`` (``S + 5`` for a burst with data) in which the burst is the oldest in the chain that is not
yet killed and has been so for at least one cycle. A burst becomes the oldest
in the cycle after the one before it completes or times out, and two cycles
after it is aborted. ``TIMEOUT`` applies as it stands in the cycle before, so
a new value also moves the deadline of a burst already waiting. A timeout is
not reported for a burst that firmware has already aborted. An abort of a burst
that has timed out is result 2 and adds ``aborted`` to its flags. Packets cut
by either are described in `Payload stream`_.

Coefficients
------------

The channel estimator uses Wiener coefficient sets that firmware computes.
There are two banks. Each holds one set, identified by a set number, a valid
bit and the set's lookahead L (0 to 3).

A load writes the 976 words of the window while ``COEF_BANK`` names the target
bank. Every accepted window write clears that bank's valid bit and nothing
else, so ``COEF_STATUS`` keeps the set and lookahead of the bank's last commit
(0 after reset). The write reaches the estimator one cycle later. A window
write to a bank that a burst has bound is refused with ``SLVERR`` and
``ERROR.COEF_BOUND``, and changes neither the bank nor its valid bit. Writing
``COEF_COMMIT`` marks the named bank valid with the given set number and
lookahead, and clears the valid bit of the other bank if it holds the same set
number. Bursts that have bound the other bank keep using it. A commit into a
bound bank is refused with ``SLVERR`` and ``ERROR.COEF_COMMIT``. A bank is
bound while at least one burst holds it. Each window opening that binds it adds
one holder and each release by the estimator removes one.

When a burst's window opens it binds the valid bank that holds its set. It
keeps that bank until its channel estimation is finished, so a load posted
during a burst never changes that burst's coefficients. When neither bank holds
the set as valid, the burst completes with ``COEF_MISSING`` and reads no
sample. Reset clears both valid bits. The outcome when two of these meet in one
cycle is given in `Requests that meet`_.

Each word is one complex tap, real part in bits 15:0 and imaginary part in bits
31:16, signed with 14 fractional bits.

.. list-table:: Coefficient bank map
   :header-rows: 1

   * - Words
     - Contents
   * - 0 to 111
     - 28 time vectors of 4 taps: vector ``t = 4·(d+3) + (v-1)``, tap ``j`` at
       word ``4t + j``
   * - 112 to 975
     - 72 frequency vectors of 12 taps: vector ``f``, tap ``i`` at word
       ``112 + 12f + i``

Time filter. Grid point ``g`` (carrier ``3g``) has a pilot in the data symbols
``m`` with ``m mod 4 = g mod 4``. For data symbol ``n`` the filter uses the
pilots of symbols ``m <= u(n)`` with ``u(n) = min(nsym-1, max(n+L, 3))``, so
symbols 0 to 2 always look ahead to symbol 3. Of these it takes the ``v``
newest (``v`` at most 4), newest first, as ``p_0 ... p_{v-1}``, and ``d`` is
the newest one's symbol minus ``n`` (-3 to 3). The time estimate is
``H_t(g, n) = sum_j w[t][j]·p_j`` over ``j < v``. Only pilots of the same
burst count, so ``v`` is below 4 near the start of a burst, and taps ``j >= v``
of vector ``t`` are never used. ``L`` is the lookahead committed with the set.

Frequency filter. With ``G`` grid points (280 or 140) and ``Nu`` used carriers
(840 or 420), carrier ``k`` uses the 12 grid points from
``s(k) = min(max(k div 3 - 5, 0), G - 12)`` and
``H(k, n) = sum_i w[f(k)][i]·H_t(s(k)+i, n)``. The vector ``f(k)`` is chosen
as follows.

.. list-table::
   :header-rows: 1

   * - Carriers
     - Vector ``f(k)``
   * - ``k < 18``
     - ``3 + k`` (low band edge)
   * - ``k >= Nu - 18``
     - ``21 + k - (Nu - 18)`` (high band edge)
   * - ``Nu/2 - 18 <= k <= Nu/2 + 14``
     - ``39 + k - (Nu/2 - 18)`` (windows that span DC)
   * - every other carrier
     - ``k mod 3`` (interior, one per phase)

Carriers are not evenly spaced across DC, because DC carries nothing, so the 33
carriers whose window spans DC have their own vectors. The rows of the table
do not overlap at either FFT size. The same set serves both
FFT sizes, because the band edges and DC sit at the same places relative to the
grid.

Measurements
------------

``cfo`` is the estimated carrier frequency offset: the received signal is
``exp(+j·2π·cfo·2^-24·t)`` times the transmitted one, with ``t`` in samples.
The target is ±0.005 subcarrier of the true offset at 10 dB SNR or more at
1024 points, and it is not met on every burst. At 10 dB with white noise the
estimate's standard deviation is about 0.0036 subcarrier on two antennas and
0.0051 on one, computed from the half-preamble estimator and not measured.
On the 10 dB two-path Rayleigh burst of the SNR scenario the error is about
0.011 subcarrier, in the block as in the floating-point receiver
(``make test``, ``top_snr`` and the known failure ``model_snr_scenario``). At 512 points the
half-preamble is half as long, and on one antenna at 10 dB the standard
deviation is about 0.007 subcarrier, so an error beyond ±0.025 subcarrier is
rare. These 512-point figures are computed, not measured.

Every symbol of a burst goes through the FFT with one block scaling. A bin is
the unnormalized DFT of the symbol's ``N`` samples, after DC removal and
derotation by ``cfo``, divided by ``2^S`` in ``S`` halvings that each round,
with I and Q saturated to 16 bits. ``S`` is the smallest value from 0 to
``log2 N`` for which ``R_max <= 840·2^(15+2S)``, where ``R_max`` is the largest
per-antenna term of ``R(d)`` (see `Burst timing and detection`_) at the
position where the run's ``|P(d)|^2`` was largest. This keeps the mean bin power
of a data symbol at or below ``2^26``, a bin RMS of 8192, which is 12 dB below
full scale. These levels are computed from the rule, not measured.
``sat_count`` counts the used carriers of the preamble and the data symbols,
once per antenna and symbol, whose I or Q had to be saturated.
For a burst killed in the chain by an abort or a timeout, ``noise`` and
``sat_count`` hold what was measured before the kill, and nothing more is
defined for them, except that a killed burst without pilot terms follows the
rule for such bursts below.

``noise`` is the channel noise ``N`` per carrier and antenna, and ``snr_db``
is ``10·log10(S/N)`` with ``S`` the mean of ``|H_a(k)|^2`` over the burst's
pilots on its active antennas. The noise is measured on the preamble, whose
odd used bins carry nothing (see `Air interface`_) once the preamble is
derotated by the burst's ``cfo``, as every symbol is. Bins -3, -1, 1 and 3 are
left out, because a DC residual ahead of the derotator moves to the
frequency ``-cfo`` and lands there. With ``Q`` the sum over the other odd bins of every
active antenna of ``round(|Y_a(k)|^2 / 256)``, taken on the 16-bit FFT output,
and ``C = A·(Nu/2 - 4)`` their number (``A`` active antennas),

.. math::

   N = \frac{256\,Q}{C}, \qquad
   \mathrm{noise} = \min\left(65535,\ \mathrm{round}\left(\frac{Q}{C}\right)\right)

The signal is the pilots' received power less that noise. With ``P`` the sum
of ``|Y_a(k)|^2`` over the pilots ``k`` of every data symbol and active antenna,
and ``T`` the number of its terms,

.. math::

   L = 10\log_{10}\frac{P\,C}{256\,Q\,T}, \qquad
   \mathrm{snr\_db} = 10\log_{10}\left(10^{L/10} - 1\right)

in 1/16 dB. ``L`` is formed from base-2 logarithms of a 128-entry table and
rounded to 1/16 dB, and the one is taken off by a table indexed by ``L``, so
``snr_db`` is exactly ``L + round(160·log10(1 - 10^(-L/160)))`` in those
units for ``L > 0``. The correction rounds to zero from ``L`` = 344 (21.5 dB)
on. Both figures are independent of the coefficient sets. ``T`` is at most
280 terms per symbol for at most 255 symbols, which its 17 bits hold.

A burst without pilot terms (``T`` = 0, also one killed after its preamble
and before its first data symbol) reports 0 for both. Otherwise ``Q`` of zero reports
``noise`` 0 and ``snr_db`` 32767, and ``L <= 0`` (no pilot power above the
noise) reports ``snr_db`` -32768 with the computed ``noise``. ``noise``
saturates whenever ``Q/C`` exceeds 65535. The FFT's block scaling keeps the
mean power of the used bins at or below 2^26 squared LSBs, so with white noise
this can happen only below about 4.4 dB SNR, and at lower input levels only
further down. That figure is computed from the scaling rule, not measured.
``snr_db`` does not depend on ``noise``.

The target for ``snr_db`` is ±1 dB of the true SNR from 0 to 30 dB. The error
of the report has three parts:

* A bias from the logarithm tables, within ±0.1 dB in ``L`` as computed
  from the tables. The noise correction multiplies errors in ``L`` by
  ``(1 + ρ)/ρ`` (``ρ`` the linear SNR), so this is ±0.2 dB at 0 dB. The
  equalizer's unit tests (``eq_ant1``, ``eq_ant2``, ``eq_ant4``) hold the
  report to this bias, plus its rounding, against the exact formula.
* Leakage. Doppler, a sampling-frequency offset and a residual CFO leak the
  preamble's even bins into its odd ones, and the leakage ``I`` counts as
  noise, so the report reads ``10·log10(1 + I/N)`` low. On the two-path
  Rayleigh channel at 300 Hz Doppler with 40 ppm sampling offset and 25 dB
  SNR the floating-point report reads 1.41 dB low (``make test``, the known
  failure ``model_snr_accuracy``).
* The spread of a per-burst estimate, with a standard deviation of about
  the following, which the table evaluates. The table is computed from the
  formula. ``model_snr_spread`` measures the floating-point report against
  it at 0 dB on every row and at 10 dB on two, and ``top_snr_spread``
  measures the block's report over 100 bursts at 0 dB on two antennas at
  1024 points (Verification, section Spread of the SNR report).

.. math::

   \sigma \approx \frac{10}{\ln 10}\sqrt{\frac{1 + 2\rho}{\rho^2\,T} + \frac{(1 + 1/\rho)^2}{C}}

.. list-table:: Standard deviation of ``snr_db`` from the formula, four data symbols
   :header-rows: 1

   * - Antennas, FFT size
     - 0 dB
     - 10 dB
     - 20 dB
     - 30 dB
   * - 4, 1024
     - 0.31 dB
     - 0.13 dB
     - 0.11 dB
     - 0.11 dB
   * - 2, 1024
     - 0.44 dB
     - 0.19 dB
     - 0.15 dB
     - 0.15 dB
   * - 1, 1024
     - 0.62 dB
     - 0.26 dB
     - 0.22 dB
     - 0.21 dB
   * - 1, 512
     - 0.88 dB
     - 0.37 dB
     - 0.31 dB
     - 0.30 dB

By these computed figures the target would be met in at least 99 % of
bursts from 10 dB up at 1024 points, as long as the leakage stays at least
12 dB below the noise (a bias of at most 0.27 dB). At 0 dB, on one antenna at
512 points and beyond that leakage it is not met for every burst. The
99 % figure is computed. ``model_snr_spread`` counts the share beyond ±1 dB
at 0 and 10 dB, and the measured figures are on the Status page.

Reset
-----

``rst_ni`` resets the whole block, which has one clock domain. While it is low
no port accepts a transfer: ``s_axis_ant_tready_o``, ``s_axil_awready_o``,
``s_axil_wready_o`` and ``s_axil_arready_o`` are low, and ``m_axis_tvalid_o``,
``s_axil_bvalid_o``, ``s_axil_rvalid_o`` and ``irq_o`` are low. Reset empties
both queues, drops every burst in the chain without a completion, clears both
coefficient banks' valid bits, restarts the sequence numbers, the sample count
and the slot number at 0, and sets every register to its reset value. RAM
contents are not cleared, and nothing depends on them afterwards. Reset also
marks every soft-buffer entry not valid, and the entries' LLRs are not
cleared. The block
takes samples in the first cycle after reset ends. An AXI4-Lite request
offered in that cycle is accepted in the next one, as any request is.

Air interface
-------------

Frame. A burst is a preamble symbol followed by ``nsym`` data symbols, at 30.72
Msps, every symbol being ``N`` useful samples (``N`` = ``nfft``) preceded by its
cyclic prefix, a copy of its last ``N/4``, ``N/8`` or ``N/16`` samples.

Carriers. ``N = 1024`` uses the 840 bins -420 to -1 and 1 to 420, ``N = 512``
the 420 bins -210 to -1 and 1 to 210. Bin 0 (DC) carries nothing. Used
carriers are numbered ``k = 0 ... Nu-1`` from the lowest bin up, so
``bin(k) = k - Nu/2`` for ``k < Nu/2`` and ``k - Nu/2 + 1`` above.

Sequences. ``c(n)`` is the binary sequence ``c(n+9) = c(n+4) xor c(n)``. The
preamble sequence starts with ``c(0..8)`` all ones. The pilot sequence starts
with ``c(0..8) = 1, 0, 1, 0, 0, 1, 0, 1, 0``.

Preamble. Only even bins carry the preamble, so its useful part consists of two
identical halves. The ``m``-th even used bin, counted from the lowest, carries
``(1 - 2c(2m)) + j(1 - 2c(2m+1))`` from the preamble sequence, which gives
the preamble the same mean power as a data symbol.

Pilots. Data symbol ``n`` (from 0) carries a pilot on carrier ``k`` when
``k mod 12 = 3·(n mod 4)``, with value ``1 - 2c(k)`` from the pilot sequence.
That gives 70 pilots and 770 data carriers per symbol at 1024 points, 35 and
385 at 512.

Data. Data carriers are filled in carrier order, symbol by symbol. Codeword
``c`` takes QAM symbols ``c·E/Qm`` to ``(c+1)·E/Qm - 1`` of the burst. Carriers
after the last codeword carry QAM symbols of random bits. QPSK, 16-QAM,
64-QAM and 256-QAM use the Gray mapping and normalization of the 3GPP physical
channels and modulation specification (TS 38.211, section 5.1), with bit
``b(i)`` of that section being bit ``i`` of the QAM symbol.

Interleaver. Within a codeword, stream bit ``i·(E/Qm) + j`` is bit ``i`` of QAM
symbol ``j`` (TS 38.212, section 5.4.2.2).

Code. NR base graph 2 with shift set ``i_LS = 1`` (TS 38.212, section 5.3.2,
Table 5.3.2-3), lifting size Z from the descriptor, shift ``V mod Z``. Columns 0
to 9 are systematic, columns 10 to 51 parity, and row ``l`` of the base graph
is layer ``l``. Columns 0 to ``kb-1`` carry the information bits ``c`` in
order, column by column, and columns ``kb`` to 9 are filler bits of value 0.
The CRC is CRC-16-CCITT (polynomial 0x1021, initial value 0xFFFF, no
reflection, no final inversion) over ``c_0 ... c_{K-17}`` processed from
``c_0``, and ``c_{K-16} ... c_{K-1}`` are the CRC from its most significant bit
down.

Rate matching. The circular buffer is the codeword without columns 0 and 1
and without the filler columns, in column order, ``Ncb = (40 + kb)·Z`` bits.
Stream bit ``e`` (``0 <= e < E``) is buffer bit ``e mod Ncb``, so a stream
longer than ``Ncb`` wraps and repeats.

Decoder
-------

The decoder's result is defined bit for bit, so that the reference model can
predict every hard decision and iteration count.

Channel LLRs are ``LLR_W``-bit signed values, positive for a 0 bit, saturated to
``±(2^(LLR_W-1) - 1)``. Repeated buffer positions are combined by saturating
addition in that range, one copy at a time in the order the bits arrive: QAM
symbol by QAM symbol, and within a QAM symbol by increasing bit index. The order
matters because saturating addition is not associative once a position has
three or more copies. The decoder's input for each codeword column is the
combined LLR of its buffer position, 0 for columns 0 and 1, ``+(2^(LLR_W-1) -
1)`` for filler columns, and 0 for positions that no stream bit reached.

The decoder runs the layers 0 to ``Lr - 1`` with
``Lr = min(42, max(4, ceil(p/Z)))`` and ``p = min(E, Ncb) - (kb - 2)·Z`` (all 42
when the stream wraps). One iteration processes these layers in increasing
order. Layered offset min-sum is used with the decoder width
``D = max(LLR_W, 6)`` and the offset ``c = 2^(D-6)``, which is 0.5 nat in every
build. The APP value ``A`` of a column has ``D + 3`` bits and starts at its
input LLR times ``2^(D - LLR_W)``, except on the filler columns ``kb`` to 9,
where it starts at the largest APP value ``+(2^(D+2) - 1)``. Check messages
``R`` start at 0. For each edge of layer ``l``, in the order of an iteration:

#. ``Q = sat(A - R_old)``, with ``sat`` to ``±(2^(D+2) - 1)``.
#. Over the layer's edges of one check row, ``min1`` and ``min2`` are the
   smallest and second-smallest of ``min(|Q|, 2^D - 1)``, and ``S`` is the
   product of the signs of ``Q`` (the sign of 0 is +).
#. ``R_new = S·sign(Q)·max(m - c, 0)``, where ``m`` is ``min2`` on the edge that
   gave ``min1`` and ``min1`` on the others.
#. ``A = sat(Q + R_new)``.

All edges of a layer read ``A`` before any edge of that layer writes it. The
hard decision of a column is 1 when its ``A`` is negative. A codeword has
converged after iteration ``i`` when, during iteration ``i``, no write changed
any hard decision and every check row of every run layer had even parity over
the hard decisions written by that layer. Decoding of that codeword then stops
and its iteration count is ``i``. A codeword that has not converged after
``iters`` iterations stops with count ``iters`` and ``converged`` low.

Codewords with Z below ``LANES`` are decoded side by side in groups of up to
``G = LANES/Z``. With ``ncw = q·G + r``, the first group holds the first ``r``
codewords when ``r > 0``, and every other group holds ``G``. Grouping changes no
result.

Frame error rate
~~~~~~~~~~~~~~~~

The decoder must reach a frame error rate (FER) of 1e-2 within 0.2 dB of
floating-point layered min-sum, on 2,000 frames per SNR point, with these two
codes:

.. list-table::
   :header-rows: 1

   * - Modulation
     - Rate
     - Z
     - ``kb``
     - E
     - Layers run
   * - QPSK
     - 1/5
     - 96
     - 10
     - 4,800
     - 42
   * - 256-QAM
     - 2/3
     - 96
     - 10
     - 1,440
     - 7

Every frame carries random information bits and their CRC, and is encoded,
rate matched, interleaved and mapped as above. It then passes a complex AWGN
channel, whose SNR is Es/N0 per QAM symbol. Each SNR point draws its frames
from a fixed seed. The decoder (96 lanes) is measured at every ``LLR_W`` (5, 6
and 7) on the same frames, and each build must meet the target. It takes the
LLRs of the demapper's scaling rule for a flat channel of unit gain, with the
noise given to it in the header's ``sync_noise``. The reference decodes the same frames
from the exact max-log LLRs in nats with floating-point layered offset
min-sum. It uses the same layers, schedule, stopping rule and iteration cap
(10), and an offset of 0.5 nat, which is the decoder's offset. A frame
is in error when any of its information bits is wrong. For each decoder the
SNR at FER 1e-2 is interpolated linearly in log FER between the two points that
bracket it, and the gap is the decoder's SNR minus the reference's. ``make
fer`` runs the sweep outside CI with the bit-exact model and compares the
decoder's decisions with the model's on part of the frames.

Plain min-sum without an offset can be decoded too, for information only. It
is far weaker than offset min-sum at rate 1/5, so measuring the gap against
it would hide the cost of the fixed-point arithmetic.

Soft combining
--------------

A transport block whose CRC failed can be sent again, and the block can add
the LLRs of each new transmission to those it kept from the earlier ones
(Chase combining, with the rate matching of `Air interface`_, which starts
every transmission at buffer bit 0). A retransmission carries the same
codewords, so it has the same ``z``, ``kb`` and ``ncw``. Its ``qam``, ``e``,
``nsym``, ``coef`` and channel may differ. Firmware sends the first
transmission with ``soft`` = 1 (store) and each retransmission with ``soft``
= 2 (combine), both naming the same ``sbuf``. For example:

.. code-block:: text

   desc.post slot=1184 ... qam=64 z=384 kb=10 ncw=4 e=16170 ... soft=store sbuf=0
   desc.post slot=1232 ... qam=16 z=384 kb=10 ncw=4 e=10780 ... soft=combine sbuf=0

Entries. The soft buffer has ``SOFT_ENTRIES`` entries, and each holds one
codeword group as the decoder forms it (see `Decoder`_): for every codeword
of the group the LLRs of its circular buffer columns, ``LLR_W`` bits each,
and a record with a valid bit, the group's ``z``, ``kb`` and codeword count,
and ``H``, the number of buffer columns the entry holds. Buffer column ``b``
is buffer bits ``b·Z`` to ``b·Z + Z - 1`` of the rate-matching buffer (0 to
39 + ``kb``). A burst with ``soft`` on and ``g`` groups, with
``g = ceil(ncw/G)`` and ``G = LANES/Z``, uses the entries ``sbuf`` to
``sbuf + g - 1``. Its group ``j`` (0 for the group of its first codeword)
uses entry ``sbuf + j``, and its codeword ``c`` of that group uses the
group's slice in codeword order. Firmware allocates the entries, and the
group count depends on the build's ``LANES``.

A transmission stores ``S = ceil(min(E, Ncb)/Z)`` buffer columns. Its own
LLRs ``x(p)`` are those of `Decoder`_ for buffer position ``p``, repetitions
already combined, and 0 at positions of those columns that no stream bit
reached.

Store. The burst's header clears the valid bit of every entry ``sbuf`` to
``sbuf + g - 1`` before any of its groups is loaded, whatever the burst's
outcome, so that a store that is missed, late, lacks its coefficients,
is aborted or loses groups to a kill leaves no entry of its range valid
with another block's LLRs. Each group that is loaded then writes
``x(p)`` into columns 0 to ``S - 1`` of its entry, and its record becomes
valid with the group's ``z``, ``kb``, codeword count and ``H = S``. The
group is decoded from ``x`` as without combining.

Combine. When a group of a combine burst is loaded, its entry matches if
the entry is valid and its record has the group's ``z``, ``kb`` and
codeword count. For a matching entry the decoder input at every position
``p`` of columns 0 to ``S - 1`` is

``y(p) = sat(e(p) + x(p))``

with ``sat`` to ``±(2^(LLR_W-1) - 1)`` and ``e(p)`` the entry's LLR, or 0
when ``p`` lies in a column ``b >= H``. ``y(p)`` replaces ``x(p)`` as the
decoder input (the input rules of `Decoder`_ apply to the other columns:
0 for columns 0 and 1, the filler value, 0 beyond column ``S - 1``), and is
written back into the entry. Columns ``S`` to ``H - 1`` keep their LLRs,
and ``H`` becomes ``max(H, S)``. The decode runs the layers ``Lr`` of this
transmission's own ``E``, so columns that an earlier, longer transmission
left in the entry are kept for later retransmissions but not used by this
decode, and a combined burst takes the decoder no longer than the same
burst without combining. A group whose entry does not match is decoded and
written as a store.

Completion flags. ``combined`` is set when at least one group of the burst
combined with a matching entry. ``soft_mismatch`` is set when at least one
loaded group of a combine burst found its entry not matching. A store burst
sets neither. A burst with ``soft`` off touches no entry and sets neither.

Kills, drops and bursts without data. A group that a kill or timeout drops
before its load starts touches its entry no further than the header did.
A group whose load is under way when the burst is killed leaves its entry
not valid, unless the load started while the burst's drop bit was set (see
below), in which case it changes nothing. Groups whose loads ended before the kill keep their new contents
and valid records, even when their decodes are cut. A combine burst that
completes without data (``MISSED``, ``LATE``, ``COEF_MISSING``, aborted in
the queue) touches no entry. When samples of a burst are lost in the history
(``DROP``), the controller holds a drop bit for that burst from the overrun
until its trailer arrives, like a kill bit. A group whose load starts while
its burst's drop bit is set is decoded as usual, from ``y`` when it
combines, but changes neither its entry's LLRs nor its record. LLRs that
depend on lost samples reach the decoder only after the overrun, so groups
loaded earlier are written back as usual.

Order. Bursts are decoded in their sequence order and the groups of a burst
in codeword order, so two bursts in the chain that name the same entry use
it one after the other: each load reads the entry as every earlier load and
header left it, and each store header clears its range after every group
of the earlier bursts has been loaded. The completion record of a burst is
written after all of its groups have updated their entries.

Reset marks every entry not valid, and does not clear the LLRs.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - Post decision and the block taking the head descriptor
     - Both happen. The count seen by the post is the count before the take.
   * - Post decision and a completion written
     - Both happen. The post sees the counts before the completion.
   * - Post with ``DESC_DEPTH`` outstanding
     - Refused, ``ERROR.CREDIT`` (``ERROR.FULL`` is not reachable through the ports)
   * - Completion written and completion popped
     - Both happen. A pop of an empty queue is refused even if a record is
       written in that cycle.
   * - Read and write on AXI4-Lite
     - The read returns the state before the write
   * - Abort and the completion of that burst
     - The completion wins, result 3
   * - Abort of a queued descriptor and the block taking it
     - The descriptor leaves marked as aborted, result 1
   * - Commit and a window opening
     - The window binds after the commit
   * - Window write and a window opening that binds that bank
     - The binding wins. The write is refused with ``SLVERR`` and changes
       neither the bank nor its valid bit.
   * - Window write or commit into a bank and the release of that bank's last
       binding
     - The write or commit sees the bank still bound and is refused
   * - Timeout and the completion of that burst
     - The completion wins
   * - Abort and timeout of one burst
     - Both happen. The record has both flags and status ``ABORTED``.
   * - Start of a burst's ``t_done`` count and its completion
     - The completion wins, ``t_done`` is 0
   * - Window opening and the release of the same bank
     - Both are counted. The bank stays bound if another burst holds it.
   * - Write of 1 to an ``IRQ_STATUS`` or ``ERROR`` bit and an event that sets it
     - The bit stays set
   * - Counter at 0xFFFFFFFF and its event
     - The counter stays at 0xFFFFFFFF
   * - Two bursts in the chain naming one soft-buffer entry
     - They use it in sequence order. A combine reads what the earlier
       burst's load wrote, and a store header clears the entry after the
       earlier burst's loads.
   * - Kill of a burst and the load of one of its soft groups
     - A load under way at the kill leaves its entry not valid. A load
       that ended before it keeps its contents.
   * - History overrun of a burst and the loads of its soft groups
     - Loads that start after the drop bit is set write nothing back. Loads
       that started before write back.
