Beamforming
-----------

``jbf_sum`` turns the window pairs of one slot into one beamformed sample. Each
lane interpolates the four taps of a pair to the exact delay, rotates the
result by the pair's phase, multiplies it by the apodization weight and adds
it to the slot's lane sum. At the end of the slot the lane sums enter a
registered adder tree shared by the beams, and the tree output is
renormalized for the elements that were dead or out of window. One
``beam_sample_t`` per beam and round leaves on ``sum_post_sample_q``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``echo_sum_pair_q``
     - in
     - ``window_pair_t`` per lane
     - Weighted pairs with their four taps, channel order
   * - ``sum_post_sample_q``
     - out
     - ``beam_sample_t``
     - One sample per beam and round, ``BeamAbort`` tokens

The pair stream follows the rules of the Apodization section: all lanes in
step, and the ``PairData`` tokens of a slot on consecutive cycles for channels
0 to ``Channels`` - 1.

Number formats
~~~~~~~~~~~~~~

"Ring LSB" is one least significant bit of the 16-bit I or Q of the echo ring.
Values are two's complement unless marked unsigned.

.. list-table::
   :header-rows: 1

   * - Value
     - Bits
     - Fraction bits
     - Unit
   * - Taps ``x_t``, I and Q
     - 16
     - 0
     - ring LSB
   * - Interpolation coefficient ``H``
     - 16
     - 14
     -
   * - Interpolated sample ``v``
     - 30
     - 14
     - ring LSB
   * - Cosine and sine
     - 16
     - 15 (amplitude 32767)
     -
   * - Residual step ``E``
     - 16
     - 25
     - rad
   * - Weight ``w``, unsigned
     - 16
     - 15
     -
   * - Weighted rotation ``c``, ``s``
     - 16
     - 15
     -
   * - Pair term ``r``
     - 25
     - 8
     - ring LSB
   * - Beam sample I and Q
     - 32
     - 8
     - ring LSB

Pair term
~~~~~~~~~

A pair is live when it is ``PairData``, ``in_aperture`` is set, and neither
``dead`` nor ``out_of_window`` is set. Its weight is ``w`` = ``weight`` when it
is live and 0 otherwise.

Interpolation
  Tap ``t`` holds ring index ``window_index + t``. The interpolated point lies
  ``mu = fraction / 512`` after tap 1. The kernel is the 4-tap least-squares
  fit to an ideal fractional delay over the band of plus and minus 0.35 of the
  baseband rate. For each ``mu``, ``h(mu)`` solves ``G h = g`` with
  ``G[t][k] = 0.7 sinc(0.7 (t - k))``, ``g[t] = 0.7 sinc(0.7 (t - 1 - mu))`` and
  ``sinc(x) = sin(pi x) / (pi x)``. The kernel passes tap 1 unchanged at
  ``mu`` = 0 and is symmetric, ``h_t(mu) = h_(3-t)(1 - mu)``. Its worst error
  against an ideal delay inside the band is 0.19, at the band edge and
  ``mu`` = 0.5. The tables ``InterpTap0`` to ``InterpTap3`` in
  ``rtl/jbf_interp_pkg.sv`` hold ``H[f][t] = round(2^14 h_t(f / 512))`` for
  ``f`` = 0 to 511. The interpolated sample keeps every fraction bit of the
  products and is clamped to 30 bits, for I and Q separately::

    v = clamp(sum over t of H[fraction][t] * x_t, -2^29, 2^29 - 1)

  The clamp is reached only by taps of alternating sign near full scale.

Rotation
  The rotation ``exp(+j theta)`` uses all 16 bits of the phase. The top 12
  bits, ``p = floor(phase / 16)``, select a table angle ``2 pi (p + 0.5) /
  4096``, and the low 4 bits, ``e = phase mod 16``, correct it to first order
  by the residual angle ``2 pi (e - 8) / 65536``. The first octant is
  tabulated at half-step angles, ``K[j] = round(32767 cos(2 pi (j + 0.5) /
  4096))`` and ``S[j] = round(32767 sin(2 pi (j + 0.5) / 4096))`` for ``j`` = 0
  to 511 (``CosTable0`` and ``SinTable0`` hold ``j`` below 256, ``CosTable1``
  and ``SinTable1`` the rest). With ``o = floor(p / 512)``, ``i = p mod 512``
  and ``j = 511 - i`` for odd ``o`` (``j = i`` otherwise), the table gives a
  pair ``A``, ``B`` and three signs:

  .. list-table::
     :header-rows: 1

     * - ``o``
       - 0
       - 1
       - 2
       - 3
       - 4
       - 5
       - 6
       - 7
     * - ``A``
       - ``K[j]``
       - ``S[j]``
       - ``S[j]``
       - ``K[j]``
       - ``K[j]``
       - ``S[j]``
       - ``S[j]``
       - ``K[j]``
     * - ``B``
       - ``S[j]``
       - ``K[j]``
       - ``K[j]``
       - ``S[j]``
       - ``S[j]``
       - ``K[j]``
       - ``K[j]``
       - ``S[j]``
     * - ``sigma_c``
       - +1
       - +1
       - -1
       - -1
       - -1
       - -1
       - +1
       - +1
     * - ``sigma_s``
       - +1
       - +1
       - +1
       - +1
       - -1
       - -1
       - -1
       - -1
     * - ``sigma_e``
       - +1
       - +1
       - -1
       - -1
       - +1
       - +1
       - -1
       - -1

  The residual step is ``E[e] = round(2^25 * 2 pi (e - 8) / 65536)`` (table
  ``SinCosStep``, entries 0 to 15, and the same values negated in entries 16
  to 31 for ``sigma_e`` = -1). With ``E' = sigma_e E[e]``::

    A'     = floor((256 A - floor(B E' / 2^17) + 128) / 256)
    B'     = floor((256 B + floor(A E' / 2^17) + 128) / 256)
    cosine = sigma_c A'
    sine   = sigma_s B'

  ``A'`` and ``B'`` stay within 0 to 32767 for every phase. The cosine and
  sine are within 1.3 LSB of ``32767 cos`` and ``32767 sin`` of ``2 pi phase /
  65536``, with an rms error of -95 dB of full scale.

Weighting
  The weight is folded into the rotation, and the rotated sample is rounded to
  8 fraction bits::

    c   = floor((w * cosine + 2^14) / 2^15)
    s   = floor((w * sine + 2^14) / 2^15)
    y_I = v_I c - v_Q s
    y_Q = v_I s + v_Q c
    r   = floor((y + 2^20) / 2^21)           for I and Q

  ``y`` is exact, with 29 fraction bits, and ``|r|`` stays below 2^24.

Slot sum
~~~~~~~~

A slot sum is formed for every slot whose channel 0 token arrived after the
last ``PairAbort``. Over the ``Lanes`` x ``Channels`` pairs of the slot::

  S_I, S_Q = sum of r_I, r_Q
  all      = sum of weight over PairData pairs with in_aperture set
  live     = sum of w

These sums are exact. ``all`` and ``live`` are below 2^23, and ``|S|`` stays
below 2^31 for any input.

Renormalization
~~~~~~~~~~~~~~~

The sample is scaled by ``all / live`` so that dead and out-of-window elements
do not lower the gain of the beam:

.. list-table::
   :header-rows: 1

   * - Case
     - I (and Q alike)
   * - ``live`` = 0
     - 0
   * - ``all`` = ``live``
     - ``S_I``, exactly
   * - otherwise
     - ``clamp(floor(S_I * g * 2^(e - 15)), -2^31, 2^31 - 1)``

In the last case, with ``recip`` as defined under Apodization (24-bit
operand)::

  (Y, s_l) = recip(live)
  s_a = floor(log2 all)
  a   = floor(all * 2^15 / 2^s_a)
  g   = floor(a * Y / 2^15)
  e   = min(s_a - s_l, 22)

``g * 2^(e - 15)`` is within 2e-4 of ``all / live``. The clamp is not reached,
because ``|I|`` cannot exceed about ``363 * all``.

Output
~~~~~~

The beam sample of a slot leaves on ``sum_post_sample_q`` with kind
``BeamData``, the slot's ``beam``, ``sample_first`` and ``sample_last``, and I
and Q as above. It appears 26 + ceil(log2(``Lanes``)) cycles after the pair of
channel ``Channels`` - 1 was on ``echo_sum_pair_q``, which is 29 cycles in the
full build. In other cycles the kind is ``BeamIdle``.

A ``PairAbort`` discards the slot in progress. It produces one ``BeamAbort``
token, with beam, flags, I and Q zero, at the same latency after the
``PairAbort``. Every sample whose slot was complete before the abort leaves
ahead of it.

The sample is ``256 (all / live) sum(w / 2^15 exp(j theta) v)`` in ring LSB.
With ``out_gain`` at 1.0 in ``jbf_post``, one output LSB is 256 ring LSB, so a
coherent echo at full scale on 128 elements at weight 1.0 gives half of the
output range.

Accuracy
~~~~~~~~

The widths above keep the arithmetic error well below the error of the
quantized delay (``fraction`` in 1/512 of a sample). The unit test measures
the beamformed IQ against a double-precision model of the same algorithm,
which uses the unquantized delay, phase, weight, kernel and ``all / live``.
The echoes come from a 128-element linear array of 0.3 mm pitch at 5 MHz,
with a Gaussian pulse and four beams 1,000 fine units apart. The delay and
phase of the pairs are rounded to nearest. Each scene runs with three dead
elements in the aperture, so that every sample is renormalized, and with
every element live.

.. list-table::
   :header-rows: 1

   * - Input
     - Samples
     - SNR, three dead elements
     - SNR, all live
   * - Six point targets
     - 1,600
     - 80.3 dB
     - 84.5 dB
   * - Speckle, 6,000 random scatterers
     - 1,600
     - 78.9 dB
     - 81.6 dB

The requirement is 70 dB. With every element live, most of the error comes
from the 1/512-sample delay of the pair. When the reference uses the quantized
delay, phase and weight, the figures rise to 90.8 dB (point targets) and
90.3 dB (speckle), which is the error of the arithmetic above. With dead
elements, the renormalization gain ``g`` limits both scenes to 81.7 dB,
because its error is the same for every sample with the same ``all`` and
``live``.

The unit test (``dv/unit/sum``) also checks every output bit-exactly against a
C++ model of this section, on random taps, weights, flags and phases, on
every phase and fraction in one sweep, on full-scale taps that saturate ``v``,
on slots with very small live weight, and with aborts at random points of a
slot.

Accuracy of use case 1
~~~~~~~~~~~~~~~~~~~~~~

The beamformed IQ is measured against a double-precision model of the whole
receive path. The model takes every delay and phase from the exact geometry,
every weight from the exact window at the exact aperture position, the
interpolation kernel at the exact fraction and the exact ``all / live`` ratio,
and rounds nothing. It sees the same RF samples as the block and makes the same
aperture decisions. The SNR of a line is the power of the model's output over
the power of the difference between the block's output and the model's,
summed over the whole line, for each beam. A test reports its worst line and
beam. The requirement is 70 dB.

The echoes come from a 128-element linear array of 0.3 mm pitch at 5 MHz, with
the transmit focus at 15.8 mm, a receive F-number of 1.0 with a Hann window and
a depth of 560 samples (46 mm), so that the receive aperture opens over the
whole array. Point targets lie on the axis of every line at 8 to 44 mm and
peak at -6 dBFS at the front end. Speckle has about 8 scatterers per square
millimetre at -20 dBFS RMS. ``POST.out_gain`` is set so that the strongest
output of the frame in the model reaches -1 dBFS, so that the rounding of the
16-bit output is not what is measured.

The table gives the worst line with one stage in its bit-exact arithmetic and
every other stage in double precision (``make test UNIT=tb
TEST=bmode_budget``). Independent terms add as noise powers.

.. list-table::
   :header-rows: 1

   * - Stage
     - Points, 1 beam
     - Points, 4 beams
     - Speckle, 4 beams
   * - Demodulator arithmetic
     - 77.6 dB
     - 77.0 dB
     - 78.9 dB
   * - Ring sample rounding
     - 82.9 dB
     - 80.7 dB
     - 83.9 dB
   * - Integer delay and phase
     - 84.0 dB
     - 80.6 dB
     - 79.0 dB
   * - Window fraction and 16-bit phase
     - 80.1 dB
     - 80.2 dB
     - 76.0 dB
   * - Interpolation coefficients
     - 101.5 dB
     - 101.5 dB
     - 96.9 dB
   * - Rotation
     - 90.4 dB
     - 90.3 dB
     - 90.3 dB
   * - Weights and renormalization gain
     - 89.0 dB
     - 88.6 dB
     - 88.2 dB
   * - Pair term and renormalization rounding
     - 106.9 dB
     - 106.1 dB
     - 101.7 dB
   * - Post filter rounding
     - 120.5 dB
     - 119.6 dB
     - 122.1 dB
   * - Output gain rounding
     - 78.8 dB
     - 77.4 dB
     - 82.8 dB
   * - All stages (bit-exact model)
     - 73.2 dB
     - 71.1 dB
     - 71.0 dB

Through ``jbf_top`` the block matches the bit-exact model sample for sample,
and the worst lines reach 73.6 dB (points, one beam, ``bmode_point_1beam``),
71.5 dB (points, four beams, ``bmode_point_4beam``), 70.7 dB (speckle, four
beams, ``bmode_speckle_4beam``) and 71.5 dB with TREADY at 60%
(``bmode_frame_short``), each measured by ``make test UNIT=tb``. The margin is
small. The largest remaining terms are the delay and phase geometry and the
rounding of the 16-bit output, and the demodulator term falls as the echo
level falls, so the figure holds for echoes at the levels above.

