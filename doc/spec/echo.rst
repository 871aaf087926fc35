Echo ring
---------

Each lane keeps the last 256 baseband samples of each of its channels in 16
single-port macros of 256 × 32 bits. A sample is stored as one word, I in bits
31:16 and Q in bits 15:0. Every cycle the ring reads one four-sample window for
the pair on ``apod_echo_pair_q``, and every fourth cycle it stores one sample
from ``demod_echo_write_q``. It needs no arbitration, because the schedule
keeps a write and a read out of the same macro.

Organization
~~~~~~~~~~~~

Sample x of channel c (x is the 16-bit ring index) is placed in residue bank
x mod 4. Each bank is split into four channel-group macros, and channel c
lives in group c[3:2] at address {c[1:0], x[7:2]}. A window of four
consecutive indices touches each bank exactly once, so a read uses the four
macros of one group. With fewer channels per lane the groups hold fewer
channels (group c with C = 2, at address x[7:2]), so the formal build has two
groups and eight macros per lane.

The write of channel c is held until the read stream is at channel
(c + C/2) mod C, half a slot away, where C is the channel count per lane. The
read then uses the group two away from the write (one away with C = 2), so
a write and a read often meet in one residue bank but never in one macro. While
no cadence is in the pair stream there is no read to avoid, and a write is
released in the cycle after it arrives. A bound assertion checks for every
macro in every cycle that it is not read and written at once.

Window read
~~~~~~~~~~~

For a ``PairData`` token the ring returns taps t = 0 to 3 from indices
``window_index`` + t, modulo 65,536. Each tap is classified against the
channel's write history as the macros hold it in that cycle:

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Tap
     - Value
     - Flag
   * - ``tap_before_start[t]`` set
     - zero
     - none, this is normal near the start of a line
   * - Held
     - stored sample
     - none
   * - Overwritten or not yet written
     - zero
     - ``out_of_window`` if the pair is weighted

A pair is weighted when ``in_aperture`` is set, ``dead`` is clear and
``weight`` is not zero. A tap is held when N - x, modulo 65,536, is less
than n, where N is the channel's newest stored index and n its count. The
count is zero after reset. Each stored write sets N to its index. The count
grows by one, up to 256, when the index is N + 1, and otherwise it restarts at
one. It therefore restarts at the first write after a reset and after a
re-acquisition, when the round counter starts again from zero, except when
the channel's last index before the re-acquisition was 65,535. The first
index after it, 0, is then N + 1, so the count goes on growing from its old
value and the samples stored before the re-acquisition stay held. They are
never read as echo, because a tap of a line fired in the new cadence reaches
an index before 0 only when its ``tap_before_start`` is set.

When a weighted pair has at least one tap that is neither held nor before the
start, ``out_of_window`` is set in its output and ``echo_all_oow_q`` pulses for
that lane in the same cycle. Pairs that are not weighted are never flagged,
even if they read zeros.

Output
~~~~~~

``echo_sum_pair_q`` (``window_pair_t``) carries every token exactly 5 cycles
after it arrives on ``apod_echo_pair_q``, with the ``weighted_pair_t``
unchanged, so idle and abort tokens keep their place in the stream. Tokens
other than ``PairData`` carry zero taps and no flag. Bits of
``echo_all_oow_q`` above the lane count are zero.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Latency from ``apod_echo_pair_q`` to ``echo_sum_pair_q``
     - 5 cycles
   * - Age of a write before a pair sees it
     - C/2 cycles (8 in the full build)

A core reset clears every count, drops any held write and clears the ring's
delayed copy of ``run``. Tokens presented during reset are discarded, and
``echo_sum_pair_q`` carries all-zero idle tokens until the first token presented
after reset comes out, 5 cycles later.

Position of the pair stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pair stream reaches the ring a fixed number of cycles P after the schedule
cycle that produced it, set by the pipelines of ``jbf_delay`` (21 cycles) and
``jbf_apod`` (15 cycles). P is the ``PairLatency`` parameter of ``jbf_echo``.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Pair stream latency P from ``afe_all_sched_q`` to ``apod_echo_pair_q``
     - 36 cycles

The ring delays ``afe_all_sched_q.run`` by P cycles and counts the channel of
the stream from the delayed rising edge, because the schedule cycle is zero
when ``run`` rises and steps by one while it stays high. Pairs of a cadence
that are still in flight when the schedule restarts are therefore placed by
their own cadence, however short the restart. You must keep these rules,
which an assertion checks:

* A ``PairData`` token for channel c must arrive exactly P cycles after a
  schedule cycle with ``run`` high and ``cycle`` mod C equal to c.
* At most one write of a channel group may arrive in any C consecutive cycles.
  The demodulator writes one sample every four cycles in the order 0, 4, 8, 12,
  1, 5 and so on, which meets this.

If the pipeline of ``jbf_delay`` or ``jbf_apod`` changes length, P must be
changed with it.

Timing of writes
~~~~~~~~~~~~~~~~

A write that arrives in cycle w is seen by a pair of its channel that arrives
in cycle t when

* t - w >= C/2, if ``run`` was high in cycle w - P, or
* t > w, if ``run`` was low in cycle w - P (no cadence in the pair stream).

With the demodulator timing and the read lag of Geometry, a line only reads
samples that were written many rounds earlier, so this boundary matters only
for geometry past the limits of the ring.

Limits
~~~~~~

The ring holds 256 baseband samples per channel, 27.3 µs at 9.375 MS/s or
about 41 mm of path. In the full build, for a pair generated in round R (by
``afe_all_sched_q.round``), every channel has stored index R - 2 and has not
yet stored index R + 1. A window is
therefore held in full whenever

  R - 255 <= ``window_index`` and ``window_index`` + 3 <= R - 2

which allows 251 window positions. The pipeline margin of the ring is thus 5
samples, and the spread of the in-aperture delays within one output sample of
one beam must stay within 250 baseband samples. Beyond that, a weighted pair
reads an overwritten or unwritten sample and is flagged.
