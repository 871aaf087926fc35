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
a write and a read often meet in one residue bank but never in one macro. A
bound assertion checks this for every macro in every cycle.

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
one. It therefore restarts at the first write after a reset and after every
re-acquisition, when the round counter starts again from zero.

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

A core reset clears every count, drops any held write and forgets the learned
position of the pair stream. Tokens presented during reset are discarded, and
``echo_sum_pair_q`` carries all-zero idle tokens until the first token presented
after reset comes out, 5 cycles later.

Timing of writes
~~~~~~~~~~~~~~~~

A pair arriving in cycle t sees a write of its channel that arrived in cycle
w when t - w >= C/2. This follows from the hold, whatever the latency of the
pair stream. A write that arrives before the ring has locked to the pair stream
(see below) is stored at once and is seen by any later pair. With the demodulator
timing and the read lag of Geometry, a line only reads samples that were
written many rounds earlier, so this boundary matters only for geometry past
the limits of the ring.

Requirements on the streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ring learns the position of the read stream from the first ``PairData``
token after reset that arrives while ``afe_all_sched_q.run`` is high, and then
predicts it from ``afe_all_sched_q.cycle``. A token that arrives while the
schedule is stopped is not used, because the cycle count reads zero then. A
``PairData`` token that arrives before the ring has locked while the schedule
is stopped does not read the macros. It leaves with zero taps and no
out-of-window flag, because a write is released at once before the lock and
could meet its read. Such a token can only belong to a line whose cadence was
lost, which is aborted. You
must therefore keep these rules, which an assertion checks:

* The pair stream must be in channel order 0 to C - 1 in every slot, one
  token per cycle, at a fixed latency from ``afe_all_sched_q``. Channel c of a
  slot must arrive the same number of cycles after schedule cycle c in every
  slot, including after a re-acquisition.
* The pairs of a cadence must have left the stream before the schedule starts
  again. At a re-acquisition ``run`` stays low for at least 2C + 3 cycles
  (the fastest wait, search and match, then two frame periods to the first
  release), so the pair stream latency must not exceed 2C + 3 cycles (35 in
  the full build).
* At most one write of a channel group may arrive in any C consecutive cycles.
  The demodulator writes one sample every four cycles in the order 0, 4, 8, 12,
  1, 5 and so on, which meets this.

Limits
~~~~~~

The ring holds 256 baseband samples per channel, 27.3 µs at 9.375 MS/s or
about 41 mm of path. In the full build, for a pair generated in round R (by
``afe_all_sched_q.round``) and a pair stream latency below 50 cycles, every
channel has stored index R - 2 and has not yet stored index R + 1. A window is
therefore held in full whenever

  R - 255 <= ``window_index`` and ``window_index`` + 3 <= R - 2

which allows 251 window positions. The pipeline margin of the ring is thus 5
samples, and the spread of the in-aperture delays within one output sample of
one beam must stay within 250 baseband samples. Beyond that, a weighted pair
reads an overwritten or unwritten sample and is flagged.
