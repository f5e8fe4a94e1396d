Ingress (ssn_ingress)
=====================

``ssn_ingress`` takes the antenna sample ports, removes each antenna's DC
offset, stamps every sample set with its sample count and slot position, sends
the stamped set to ``ssn_sync`` and writes it into a 2048-sample history RAM
per antenna. One feeder per FFT pipeline replays each burst from the history,
derotated by the burst's CFO, into its FFT pipeline. The ports are never
stalled. The history is the only place in the chain where a sample can be lost.

::

   s_axis_ant ─> port flops ─> DC removal ─> stamp ──> ingress_sync_*
                                                 └──> history RAM (per antenna, 2048 x 32)
                                                            │ reads in write-free cycles
   sync_ingress_burst ─> feeder p ─> token ─> CORDIC rotator ─> credit FIFO ─> ingress_fft_*[p]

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
   * - ``s_axis_ant_tvalid_i``, ``s_axis_ant_tready_o``
     - in, out
     - ``NANT``, ``NANT``
     - Sample beats; ``tready`` follows ``rst_ni``
   * - ``s_axis_ant_tdata_i``, ``s_axis_ant_tuser_i``
     - in
     - ``NANT`` x 32, ``NANT``
     - I in bits 15:0, Q in 31:16; slot mark
   * - ``ingress_sync_valid_o``, ``ingress_sync_sample_o``, ``ingress_sync_time_o``
     - out
     - 1, ``ssn_iq_t[NANT]``, ``ssn_time_t``
     - One pulse per sample set, DC removed and stamped
   * - ``ingress_ctl_time_o``
     - out
     - ``ssn_time_t``
     - Slot and sample of the newest set, sets received in ``count``
   * - ``ingress_ctl_sample_o``, ``ingress_ctl_overrun_o``, ``ingress_ctl_skew_o``, ``ingress_ctl_slot_fault_o``
     - out
     - 1 each
     - Event pulses for the counters and ``ERROR``
   * - ``ingress_ctl_overrun_seq_o``
     - out
     - ``SEQ_W``
     - Sequence number of the burst that overran, valid with ``ingress_ctl_overrun_o``
   * - ``sync_ingress_valid_i``, ``sync_ingress_ready_o``, ``sync_ingress_burst_i``
     - in, out, in
     - 1, 1, ``ssn_burst_t``
     - One beat per burst, taken by all feeders at once
   * - ``ingress_fft_valid_o``, ``ingress_fft_ready_i``, ``ingress_fft_beat_o``
     - out, in, out
     - ``P``, ``P``, ``ssn_feed_t[P]``
     - Feeder streams, ``P = (NANT+1)/2``
   * - ``ctl_cfg_i``, ``ctl_kill_i``
     - in
     - ``ssn_cfg_t``, 256
     - ``SLOT_LEN``, ``SLOT_NEXT``; kill bit per sequence number

The settings and the kill bits are registered on entry, so a ``SLOT_NEXT``
write and a kill take effect one cycle after they reach the ports. A decision
from sync passes a two-entry register slice (``ssn_pipe``) before the feeders
take it, which adds one cycle. The drop mark of a TRL beat is computed when
the feeder issues it and travels with the beat, so every output of the unit
leaves from a flop. ``ingress_ctl_time_o`` is loaded beside the stamp, one
cycle ahead of ``ingress_sync_time_o``, because the controller registers it
on entry. The lag from a set's port cycle to the controller's count,
``PORT_CTL_LAG`` (3), is defined once in ``ssn_pkg``, and the view passes
``PORT_CTL_LAG`` - 2 registers behind the port flops, so ``t_done`` and the
timeouts still count from the cycle in which the sample is accepted on the
ports.

Sample path
-----------

A sample set moves through three registers before it is written: the port
flops, the DC stage and the output stage that drives ``ingress_sync_*`` and
the RAM write in the same cycle. ``s_axis_ant_tready_o`` is ``rst_ni`` itself,
so that a sample presented in the first cycle after reset is taken. This is the
only output that does not come from a flop.

A cycle in which some but not all ports carry a beat is a skew event. The
missing samples enter as zero (also into the DC average) and the set counts as
one sample. ``ingress_ctl_skew_o`` pulses with the set's output.

DC removal keeps the average in 12 fractional bits per antenna and component,
``acc <- acc + x - floor(acc / 4096)``, which is ``dc <- dc + (x - dc)/4096``
with ``dc = acc / 4096``. The output is ``x`` minus ``dc`` rounded to the
nearest integer (halves up), saturated to 16 bits. Each set uses the average
before its own update. The rounded offset is registered in the cycle after
each update, which relies on sample sets being at least two cycles apart (the
port rate gives 18 or 19).

Time stamps
-----------

The stamp is ``ssn_time_t``: ``count`` is the sample count (0 for the first
set after reset, wrapping at 32 bits), ``slot`` and ``sample`` the slot number
and the position in the slot. The slot rules of the interface specification
are completed as follows.

* The first set after reset is sample 0 of slot 0 unless it carries a mark.
* A mark takes the number written to ``SLOT_NEXT`` since the last mark, or
  the previous number plus one. After reset the reset value 0 counts as
  written, so the first mark starts slot 0.
* ``ctl_cfg_i.slot_next_write`` is a one-cycle pulse per register write, with
  the value on ``ctl_cfg_i.slot_next``.
* The first mark after reset only aligns the slots and is never reported.
  Later marks that arrive before ``SLOT_LEN`` samples are reported and obeyed.
* When ``SLOT_LEN`` samples pass without a mark the next set starts a slot and
  is reported, also before the first mark. That slot takes the previous number
  plus one, and a number written to ``SLOT_NEXT`` waits for the next mark. With
  ``SLOT_LEN`` at 128, 1000 written to ``SLOT_NEXT`` and the first mark on
  sample 200, sample 128 starts slot 1 and sample 200 starts slot 1000.

``ingress_ctl_slot_fault_o`` pulses with the output of the set that shows the
fault. ``ingress_ctl_time_o`` holds the slot and sample of the newest set and,
in ``count``, the number of sets received (the ``SAMPLE_COUNT`` register).
``ingress_ctl_sample_o`` pulses once per set.

History and feeders
-------------------

Each antenna has a single-port RAM of 2048 x 32 bits addressed by the low 11
bits of the count. Writes have priority, and a feeder reads in any other
cycle. Feeder ``p`` reads antennas ``2p`` and ``2p+1`` only, so feeders never
compete for a RAM.

A burst from ``ssn_sync`` is broadcast to every feeder. ``sync_ingress_ready_o``
is high when all feeders are idle, and an idle feeder is one whose previous
trailer has left. A feeder sends, for its pipeline:

#. HDR with the burst context.
#. For the preamble (``pre`` set, ``sym`` 0) and then each data symbol
   (``sym`` 0 to ``nsym``-1), every index from 0 to ``N+CP-1``, starting at
   sample count ``burst.start``. Within an index the even antenna comes before
   the odd one, and antennas outside ``desc.ant`` send nothing.
#. TRL with the burst context, with ``flags.drop`` set if the history
   overran during the burst.

A burst with ``flags.missed``, ``late``, ``coef_missing`` or ``aborted`` set,
or a feeder whose antennas are both outside the mask, sends HDR and TRL only.

A feeder keeps ``lead``, the number of samples written beyond its read
position, as a counter that moves by one step at most per cycle. It reads only
when ``lead > 0``, so it never reads a sample before it is written. While it is
behind real time it reads one sample per cycle (one beat per cycle), then it
follows the port rate. When ``lead`` exceeds 2048 the sample it needs has been
overwritten. The feeder reads it anyway and carries on, raises
``ingress_ctl_overrun_o`` once for that burst, with the burst's sequence
number on ``ingress_ctl_overrun_seq_o``, and sets ``flags.drop`` in the TRL.
Overruns are therefore counted once per FFT pipeline and burst. All feeders
replay the same burst, so the number is the same whichever feeder overran.

When ``ctl_kill_i[burst.seq]`` is set the feeder issues no more data and sends
the TRL. The trailer keeps its flags (``ssn_ctl`` knows why the burst was
killed).

Derotation
----------

Sample ``t`` of a burst (counted from ``burst.start``, cyclic prefixes
included) is multiplied by ``exp(-j·2π·cfo·2^-24·t)``. The phase is kept
exactly modulo one turn in a 24-bit accumulator that adds ``cfo`` once per
sample index. Each feeder has its own rotator:

.. list-table::
   :header-rows: 1

   * - Stage
     - Operation
     - Width
   * - 1
     - Quarter-turn pre-rotation to a residual of at most 1/8 turn
     - 21-bit x, y (16 + 2 growth + 3 guard), 24-bit angle
   * - 2
     - x and y wait one cycle while the angle takes its first step
     - 21 bits
   * - 3 to 19
     - 17 CORDIC iterations, one per cycle
     - 21 bits
   * - 20
     - Gain compensation, multiply by round(2^16/1.64676) = 39797
     - 38 bits
   * - 21
     - Round half up and shift out 19 bits
     - 20 bits
   * - 22
     - Saturate to 16 bits
     - 16 bits

The residual angle runs one stage ahead of x and y. Each angle stage also
registers its sign, and the x and y stage one cycle later takes its direction
from that register. This keeps the angle's sign bit off the 42 x and y adder
bits, where its fan-out had made the iteration the unit's slowest path.

The error against exact floating-point derotation of the same DC-removed
samples is at most 1 LSB in the unit tests.

A read is issued only when the output FIFO (32 entries) has room for it and
every token already in the rotator, so the rotator never stalls. HDR and TRL
travel through the rotator as tokens too, which keeps the order. The FIFO holds
the side fields and the sample (55 bits per entry), and the burst context comes
from the feeder's own register. It is an ``ssn_fifo_ram``: the two oldest
entries sit in flops that drive the output, and the other 30 in a 32-word
two-port RAM behind ``ssn_ram_1r1w``, which is built from flops at this size.

Latency
-------

When the feeder is up to date, a sample reaches the FFT input 27 or 28 cycles
after it was on the port (measured in the unit test): the sample path and the
write, the read decision and the RAM, 22 rotator stages and the FIFO. The
budget is 40.

Synthesized alone at the slow ASAP7 corner (``make synth-units``, default
build with two antennas, RTL of commit ``99a248d``), the unit has 18,551
cells, 5,727 of them flops, and the history RAMs are macros. Its own
estimate meets 1,739 ps by 12.9 ps between registers, on the gain multiply.
In the whole-design run of ``make synth`` the unit's estimate misses by
4.4 ps on the same multiply (Synthesis, section Results).

Verification
------------

``dv/ingress`` drives the ports at 575/30.72 cycles per sample (18 or 19) from
a NumPy model of DC removal, slot timing and derotation, plays ``ssn_sync``,
``ssn_ctl`` and the FFT pipelines, and checks every stamped set and every feeder
beat. The builds with two and four antennas run, each with skew events, early
and missing marks, two ``SLOT_NEXT`` writes (one with a missing mark before
the mark that takes it), a header-only burst, masks of one and of both
antennas, a kill, an FFT stall that overruns the history, and a reset
in mid-burst followed by a sample and a burst in the first cycle after it. The
bound checker ``ssn_ingress_chk`` asserts ``tready``, the stability of every
handshake, that no feeder reads ahead of the write count and that every
pipeline sends HDR, data and TRL in that order.
