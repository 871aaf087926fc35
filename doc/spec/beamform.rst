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

Each lane (``jbf_sum_lane``) registers the pair, carries its slot fields and
weights, and accumulates the slot sum. Its arithmetic sits in the submodules
below, each with registered outputs, so that each can be laid out on its own.
The output register is given in cycles after the pair was on
``echo_sum_pair_q``.

.. list-table::
   :header-rows: 1

   * - Submodule
     - Per lane
     - Output register
     - Contents
   * - ``jbf_sum_coef``
     - 1
     - 3
     - Table point and step of each tap, interpolated coefficients ``c_t``
   * - ``jbf_sum_interp``
     - 2, for I and Q, same parameters
     - 6
     - Taps times coefficients, their sum, the rounded and clamped ``v``
   * - ``jbf_sum_rotate``
     - 1
     - 6
     - Rotation table, residual correction, weighted rotation ``c`` and ``s``
   * - ``jbf_sum_term``
     - 1
     - 10
     - Rotated sample ``y`` and the pair term ``r``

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
   * - Window position ``fraction``, unsigned
     - 14
     - 14
     - baseband sample
   * - Table entry ``H``
     - 18
     - 16
     -
   * - Table step ``D``
     - 9
     - 16
     -
   * - Interpolation coefficient ``c``
     - 18
     - 16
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
  ``mu = fraction / 16384`` after tap 1. The kernel is the 4-tap least-squares
  fit to an ideal fractional delay over the band of plus and minus 0.35 of the
  baseband rate. For each ``mu``, ``h(mu)`` solves ``G h = g`` with
  ``G[t][k] = 0.7 sinc(0.7 (t - k))``, ``g[t] = 0.7 sinc(0.7 (t - 1 - mu))`` and
  ``sinc(x) = sin(pi x) / (pi x)``. The kernel passes tap 1 unchanged at
  ``mu`` = 0 and is symmetric, ``h_t(mu) = h_(3-t)(1 - mu)``. Taps 0 and 3 lie
  in -0.136 to 0 and taps 1 and 2 in 0 to 1. Its worst error against an ideal
  delay inside the band is 0.19, at the band edge and ``mu`` = 0.5.

  The coefficients are interpolated linearly between 512 table points. The
  tables ``InterpTap0`` to ``InterpTap3`` in ``rtl/jbf_interp_pkg.sv`` hold
  ``H[f][t] = round(2^16 h_t(f / 512))`` for ``f`` = 0 to 511, and
  ``InterpStep0`` to ``InterpStep3`` hold the step ``D[f][t] = H[f + 1][t] -
  H[f][t]``. The step of the last point ends on the kernel at ``mu`` = 1,
  ``H[512][t] = 2^16 h_t(1)``, which is 2^16 for tap 2 and 0 for the others.
  With ``f = floor(fraction / 32)`` and ``l = fraction mod 32``, and for I and
  Q separately::

    c_t = H[f][t] + floor((D[f][t] * l + 16) / 32)
    v   = clamp(floor((sum over t of c_t * x_t + 2) / 4), -2^29, 2^29 - 1)

  The products and their sum are exact, and ``v`` is rounded half up to 14
  fraction bits. At ``fraction`` = 0 the coefficients are 0, 2^16, 0 and 0,
  so ``v`` is tap 1 exactly. Every ``c_t`` is within 1.6e-5 of
  ``h_t(mu)``, with an rms error of 5.7e-6. The clamp is reached only by
  taps of alternating sign near full scale.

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

The unit test measures the beamformed IQ against a double-precision model of
the same algorithm, which uses the unquantized delay, phase, weight, kernel
and ``all / live``. The echoes come from a 128-element linear array of 0.3 mm
pitch at 5 MHz, with a Gaussian pulse and four beams 1,000 fine units apart.
The delay and phase of the pairs are rounded to nearest. Each scene runs with
three dead elements in the aperture, so that every sample is renormalized, and
with every element live.

.. list-table::
   :header-rows: 1

   * - Input
     - Samples
     - SNR, three dead elements
     - SNR, all live
   * - Six point targets
     - 1,600
     - 81.7 dB
     - 90.8 dB
   * - Speckle, 6,000 random scatterers
     - 1,600
     - 81.8 dB
     - 90.6 dB

The requirement is 70 dB. With every element live, the quantized delay of the
pair costs little. When the reference uses the quantized delay, phase and
weight, the figures are 91.1 dB (point targets) and 90.9 dB (speckle), which
is the error of the arithmetic above. With dead elements, the renormalization
gain ``g`` limits both scenes to about 81.7 dB, because its error is the same
for every sample with the same ``all`` and ``live``. The figures are measured
by ``make test UNIT=sum``.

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
aperture decisions. The SNR is the power of the model's output over the power
of the difference between the block's output and the model's. It is summed
over one line and beam for the figure of that line and beam, and over every
line and beam of a test for its whole output. The requirement is 70 dB, and
the scene tests apply it as stated under Test scenes.

The echoes come from a 128-element linear array of 0.3 mm pitch at 5 MHz, with
the transmit focus at 15.8 mm, a receive F-number of 1.0 with a Hann window and
a depth of 560 samples (46 mm), so that the receive aperture opens over the
whole array. Point targets lie on the axis of every line at 8 to 44 mm and
peak at -6 dBFS at the front end. Speckle has about 8 scatterers per square
millimetre at -20 dBFS RMS. ``POST.out_gain`` is set so that the strongest
output of the frame in the model reaches -1 dBFS, so that the rounding of the
16-bit output is not what is measured.

The table gives the worst line with one stage in its bit-exact arithmetic and
every other stage in double precision (``bmode_budget``, measured by ``make
test UNIT=tb``, at the gain trim of the rule and in the wide format). Independent terms add as noise powers. The two indented
rows split the error of the integer geometry into its weight-averaged mean
over the aperture of each beam sample and the rest. "Geometry, fraction and
phase together" takes both delay stages bit-exact at once, and "All but delay
and rotation" takes every stage bit-exact except the geometry, the fraction
and phase and the rotation. Exact means an SNR above 200 dB.

.. list-table::
   :header-rows: 1

   * - Stage
     - Points, 1 beam
     - Points, 4 beams
     - Speckle, 4 beams
   * - Demodulator arithmetic
     - 100.4 dB
     - 99.9 dB
     - 100.2 dB
   * - Ring sample rounding
     - 87.0 dB
     - 85.8 dB
     - 87.9 dB
   * - Integer delay and phase geometry
     - 95.5 dB
     - 93.1 dB
     - 92.7 dB
   * -   Its delay error shared by the aperture
     - 95.7 dB
     - 93.1 dB
     - 93.0 dB
   * -   Its delay error per element
     - 110.7 dB
     - 108.9 dB
     - 103.9 dB
   * - Window fraction and 16-bit phase
     - 103.5 dB
     - 102.5 dB
     - 98.3 dB
   * - Geometry, fraction and phase together
     - 95.1 dB
     - 92.7 dB
     - 91.8 dB
   * - Interpolation coefficients
     - 109.9 dB
     - 108.4 dB
     - 105.9 dB
   * - Rotation angle and sine table
     - 90.6 dB
     - 90.1 dB
     - 90.2 dB
   * - Weights and renormalization gain
     - 98.2 dB
     - 98.0 dB
     - 96.9 dB
   * - Interpolated sample width
     - 170.3 dB
     - 168.7 dB
     - 171.5 dB
   * - Pair term and renormalization rounding
     - 107.1 dB
     - 105.4 dB
     - 101.7 dB
   * - Post filter rounding
     - 124.8 dB
     - 123.5 dB
     - 126.0 dB
   * - Output gain rounding
     - 174.8 dB
     - 173.8 dB
     - 179.0 dB
   * - All but delay and rotation
     - 86.3 dB
     - 85.4 dB
     - 87.1 dB
   * - All stages (bit-exact model)
     - 84.7 dB
     - 83.7 dB
     - 84.3 dB

The largest term is the ring sample rounding, set by the 16-bit ring word
at the trim of the rule. The wide output word costs nothing measurable, and
the 16-bit word, which the packets can still carry, costs what the table of
the scene tests below shows. Every stage of the design's own arithmetic
costs 90 dB or more, and the integer geometry, shared or per element, stays
above 92 dB.

Through ``jbf_top`` the block matches the bit-exact model sample for sample.
The scene tests of use case 1 measure the following (``make test
UNIT=tb``, wide format, trim 1,645), and each passes. The 16-bit figures come
from the bit-exact model of the same frame and are not judged.

.. list-table::
   :header-rows: 1

   * - Test
     - Whole output, wide
     - Worst line and beam, wide
     - Whole output, 16-bit
     - Worst line and beam, 16-bit
   * - ``bmode_point_1beam``
     - 85.0 dB
     - 84.3 dB
     - 78.5 dB
     - 77.8 dB
   * - ``bmode_point_4beam``
     - 84.7 dB
     - 83.4 dB
     - 78.4 dB
     - 76.5 dB
   * - ``bmode_speckle_4beam``
     - 84.4 dB
     - 83.8 dB
     - 80.6 dB
     - 80.2 dB
   * - ``bmode_frame_short`` (TREADY at 60%)
     - 86.1 dB
     - 85.5 dB
     - 79.2 dB
     - 78.0 dB
   * - ``bmode_frame64`` (64 lines, long run)
     - 85.2 dB
     - 84.5 dB
     - 79.5 dB
     - 78.5 dB


Accuracy of the other scans
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The same budget is measured for the scans of the use-case tests, through the
model alone. Each scan uses the probe, firings, MLA spacing and depth of its
test (``usecase_sector``, ``usecase_curved``, ``usecase_plane``,
``usecase_diverging``, ``lag_wide_mla`` and ``aperture_entry``). Two scenes
follow the levels of use case 1. In the point scene six targets per line lie
on the beams in turn from 5 mm to the deepest sample, so that every beam has
its own targets, and peak at -6 dBFS at the front end. In the speckle scene
scatterers fill a band of 3 mm either side of every beam at -20 dBFS RMS,
with 8 per square millimetre and at most 8,000 in all. The output gain puts
the strongest output of the frame at -1 dBFS, except where it reaches its
largest value (``0xFFFF``, the shallow plane-wave frame). The third column
repeats the test's own scene, with its reflectors, echo level, tone and the
output gain it derives from the calibration shot, and gives the SNR over the
whole frame as the test does.

Two rows differ from the table of use case 1. "Window position" takes the
window index and ``fraction`` exactly as the Geometry section forms them and
keeps the phase exact, and "Rotation phase" does the reverse. The two
indented rows split the error of the integer geometry into its
weight-averaged mean over the aperture of each beam sample, which is common
to the channels and does not average out, and the rest. Each figure is the
worst line and beam, in dB, with one stage in its bit-exact arithmetic and
every other stage in double precision. The two rows "All stages but ..."
reverse this and keep one stage in double precision. A run takes 15 s to 3 minutes on an
idle machine and up to 15 minutes on a loaded one, so the budgets are long
runs (``make test-long UNIT=tb TEST='budget_*'``, which measured every figure
below, at the gain trim of the rule and with the wide output word). Each
fails while its point or speckle scene is below 70 dB, and all six pass.

Every stage of the design's own arithmetic costs 84.9 dB or more on every
scan. The lowest rows are the aperture-entry weights (84.9 to 87.2 dB, held
by the 16-bit renormalization gain), the rotation phase of the plane and
curved scans (85.1 and 86.5 dB) and the 16-bit rotation table (87.3 dB or
more). The rounding of the ring samples to 16 bits is the largest term of
every scan, and the wide output word costs 150 dB or more. The error of the integer geometry per element lies between
91.3 and 114.1 dB, and its shared part between 87.1 and 95.1 dB.

Phased sector, use case 2 (``budget_sector``):

.. list-table::
   :header-rows: 1

   * - Stage
     - Points
     - Speckle
     - Test scene, frame
   * - Demodulator arithmetic
     - 99.4 dB
     - 98.7 dB
     - 98.7 dB
   * - Ring sample rounding
     - 87.6 dB
     - 88.6 dB
     - 85.8 dB
   * - Window position
     - 95.5 dB
     - 93.9 dB
     - 95.7 dB
   * - Interpolation coefficients and width
     - 107.4 dB
     - 106.1 dB
     - 108.7 dB
   * - Rotation phase
     - 98.5 dB
     - 96.3 dB
     - 100.6 dB
   * - Rotation table
     - 90.2 dB
     - 90.4 dB
     - 90.5 dB
   * - Weights and renormalization gain
     - 100.9 dB
     - 97.6 dB
     - 101.2 dB
   * - Pair term and renormalization rounding
     - 106.7 dB
     - 104.5 dB
     - 110.1 dB
   * - Post filter rounding
     - 125.0 dB
     - 128.2 dB
     - 124.0 dB
   * - Output rounding
     - 171.6 dB
     - 177.6 dB
     - 164.2 dB
   * -   Delay error shared by the aperture
     - 94.2 dB
     - 93.6 dB
     - 95.1 dB
   * -   Delay error per element
     - 112.3 dB
     - 105.6 dB
     - 114.1 dB
   * - All stages but the ring rounding
     - 88.4 dB
     - 87.5 dB
     - 90.3 dB
   * - All stages but the output rounding
     - 85.2 dB
     - 84.9 dB
     - 84.5 dB
   * - All stages (bit-exact model)
     - 85.2 dB
     - 84.9 dB
     - 84.5 dB

The ring sample rounding is the largest term.

Plane waves on the linear array, use case 3 (``budget_plane``):

.. list-table::
   :header-rows: 1

   * - Stage
     - Points
     - Speckle
     - Test scene, frame
   * - Demodulator arithmetic
     - 93.1 dB
     - 95.7 dB
     - 97.7 dB
   * - Ring sample rounding
     - 77.5 dB
     - 79.2 dB
     - 81.9 dB
   * - Window position
     - 91.5 dB
     - 90.5 dB
     - 95.5 dB
   * - Interpolation coefficients and width
     - 96.1 dB
     - 94.7 dB
     - 99.7 dB
   * - Rotation phase
     - 88.0 dB
     - 85.1 dB
     - 90.5 dB
   * - Rotation table
     - 88.6 dB
     - 87.3 dB
     - 89.5 dB
   * - Weights and renormalization gain
     - 91.5 dB
     - 89.1 dB
     - 96.2 dB
   * - Pair term and renormalization rounding
     - 92.1 dB
     - 89.3 dB
     - 96.5 dB
   * - Post filter rounding
     - 106.3 dB
     - 107.9 dB
     - 110.9 dB
   * - Output rounding
     - 175.5 dB
     - 176.7 dB
     - 159.2 dB
   * -   Delay error shared by the aperture
     - 90.3 dB
     - 90.1 dB
     - 93.6 dB
   * -   Delay error per element
     - 94.5 dB
     - 91.3 dB
     - 97.5 dB
   * - All stages but the ring rounding
     - 82.4 dB
     - 80.2 dB
     - 85.2 dB
   * - All stages but the output rounding
     - 75.7 dB
     - 77.2 dB
     - 80.5 dB
   * - All stages (bit-exact model)
     - 75.7 dB
     - 77.2 dB
     - 80.5 dB

The ring sample rounding is the largest term, because the shallow echoes lie
far below the front end's full scale.

Diverging waves on the phased array, use case 3 (``budget_diverging``):

.. list-table::
   :header-rows: 1

   * - Stage
     - Points
     - Speckle
     - Test scene, frame
   * - Demodulator arithmetic
     - 93.9 dB
     - 89.4 dB
     - 95.8 dB
   * - Ring sample rounding
     - 80.5 dB
     - 76.2 dB
     - 81.0 dB
   * - Window position
     - 93.4 dB
     - 90.5 dB
     - 92.7 dB
   * - Interpolation coefficients and width
     - 100.7 dB
     - 95.8 dB
     - 98.8 dB
   * - Rotation phase
     - 92.9 dB
     - 89.2 dB
     - 91.9 dB
   * - Rotation table
     - 89.7 dB
     - 88.1 dB
     - 89.6 dB
   * - Weights and renormalization gain
     - 95.1 dB
     - 91.4 dB
     - 94.6 dB
   * - Pair term and renormalization rounding
     - 97.0 dB
     - 92.2 dB
     - 95.2 dB
   * - Post filter rounding
     - 117.3 dB
     - 111.6 dB
     - 117.2 dB
   * - Output rounding
     - 176.4 dB
     - 176.6 dB
     - 163.3 dB
   * -   Delay error shared by the aperture
     - 93.4 dB
     - 91.8 dB
     - 95.3 dB
   * -   Delay error per element
     - 98.6 dB
     - 93.4 dB
     - 96.2 dB
   * - All stages but the ring rounding
     - 86.0 dB
     - 82.0 dB
     - 84.6 dB
   * - All stages but the output rounding
     - 79.7 dB
     - 75.4 dB
     - 79.5 dB
   * - All stages (bit-exact model)
     - 79.7 dB
     - 75.4 dB
     - 79.5 dB

The ring sample rounding is the largest term.

Four MLA beams at the widest spacing, focus at 100 mm, depth 1,300
(``budget_wide_mla``):

.. list-table::
   :header-rows: 1

   * - Stage
     - Points
     - Speckle
     - Test scene, frame
   * - Demodulator arithmetic
     - 87.9 dB
     - 91.1 dB
     - 89.5 dB
   * - Ring sample rounding
     - 70.9 dB
     - 80.1 dB
     - 72.8 dB
   * - Window position
     - 91.9 dB
     - 92.5 dB
     - 93.0 dB
   * - Interpolation coefficients and width
     - 101.0 dB
     - 100.6 dB
     - 101.3 dB
   * - Rotation phase
     - 92.0 dB
     - 91.3 dB
     - 93.3 dB
   * - Rotation table
     - 90.2 dB
     - 89.8 dB
     - 90.1 dB
   * - Weights and renormalization gain
     - 99.0 dB
     - 97.7 dB
     - 99.0 dB
   * - Pair term and renormalization rounding
     - 100.4 dB
     - 98.9 dB
     - 100.0 dB
   * - Post filter rounding
     - 113.2 dB
     - 122.5 dB
     - 115.5 dB
   * - Output rounding
     - 155.6 dB
     - 170.8 dB
     - 155.7 dB
   * -   Delay error shared by the aperture
     - 91.4 dB
     - 92.5 dB
     - 93.2 dB
   * -   Delay error per element
     - 99.3 dB
     - 97.0 dB
     - 97.7 dB
   * - All stages but the ring rounding
     - 83.9 dB
     - 84.5 dB
     - 84.6 dB
   * - All stages but the output rounding
     - 70.9 dB
     - 78.8 dB
     - 72.5 dB
   * - All stages (bit-exact model)
     - 70.9 dB
     - 78.8 dB
     - 72.5 dB

The ring sample rounding of the weak outer beams is the largest term.

Elements entering a Hann aperture at F/1.5 with a dead element, two beams
(``budget_aperture_entry``, the test scene with its 600 LSB tone):

.. list-table::
   :header-rows: 1

   * - Stage
     - Points
     - Speckle
     - Test scene, frame
   * - Demodulator arithmetic
     - 100.3 dB
     - 100.7 dB
     - 98.6 dB
   * - Ring sample rounding
     - 87.3 dB
     - 89.8 dB
     - 85.7 dB
   * - Window position
     - 97.6 dB
     - 96.6 dB
     - 98.9 dB
   * - Interpolation coefficients and width
     - 107.5 dB
     - 106.6 dB
     - 107.1 dB
   * - Rotation phase
     - 94.5 dB
     - 93.9 dB
     - 97.0 dB
   * - Rotation table
     - 90.2 dB
     - 90.4 dB
     - 90.4 dB
   * - Weights and renormalization gain
     - 87.2 dB
     - 84.9 dB
     - 85.0 dB
   * - Pair term and renormalization rounding
     - 105.5 dB
     - 102.0 dB
     - 102.9 dB
   * - Post filter rounding
     - 120.8 dB
     - 123.1 dB
     - 118.9 dB
   * - Output rounding
     - 175.9 dB
     - 178.0 dB
     - 161.0 dB
   * -   Delay error shared by the aperture
     - 93.1 dB
     - 92.9 dB
     - 95.0 dB
   * -   Delay error per element
     - 113.5 dB
     - 107.4 dB
     - 109.2 dB
   * - All stages but the ring rounding
     - 81.2 dB
     - 80.4 dB
     - 80.7 dB
   * - All stages but the output rounding
     - 80.5 dB
     - 80.1 dB
     - 79.2 dB
   * - All stages (bit-exact model)
     - 80.5 dB
     - 80.1 dB
     - 79.2 dB

The ring sample rounding is the largest term, and the 16-bit renormalization
gain sets the weights row.

Curved array at 60 mm radius (``budget_curved``):

.. list-table::
   :header-rows: 1

   * - Stage
     - Points
     - Speckle
     - Test scene, frame
   * - Demodulator arithmetic
     - 96.2 dB
     - 98.6 dB
     - 92.0 dB
   * - Ring sample rounding
     - 80.6 dB
     - 84.7 dB
     - 75.0 dB
   * - Window position
     - 97.4 dB
     - 98.0 dB
     - 100.0 dB
   * - Interpolation coefficients and width
     - 105.6 dB
     - 103.2 dB
     - 107.5 dB
   * - Rotation phase
     - 87.3 dB
     - 86.5 dB
     - 91.3 dB
   * - Rotation table
     - 89.7 dB
     - 90.1 dB
     - 90.5 dB
   * - Weights and renormalization gain
     - 97.2 dB
     - 95.8 dB
     - 100.0 dB
   * - Pair term and renormalization rounding
     - 100.0 dB
     - 99.2 dB
     - 103.5 dB
   * - Post filter rounding
     - 111.4 dB
     - 115.2 dB
     - 105.8 dB
   * - Output rounding
     - 170.8 dB
     - 177.4 dB
     - 153.6 dB
   * -   Delay error shared by the aperture
     - 88.5 dB
     - 87.1 dB
     - 91.5 dB
   * -   Delay error per element
     - 103.2 dB
     - 99.8 dB
     - 108.3 dB
   * - All stages but the ring rounding
     - 84.9 dB
     - 84.3 dB
     - 86.4 dB
   * - All stages but the output rounding
     - 80.0 dB
     - 81.8 dB
     - 74.8 dB
   * - All stages (bit-exact model)
     - 80.0 dB
     - 81.8 dB
     - 74.8 dB

The ring sample rounding is the largest term.

Shared delay error
~~~~~~~~~~~~~~~~~~

The delay error that is common to the channels of a beam does not average
over the aperture. ``budget_*`` prints its mean and rms over every beam
sample, taken as the weight-averaged difference between the unquantized delay
of the Geometry section and the exact delay. It also prints the part of the
range error that comes from rounding the point and the element to whole fine
units, weight-averaged over the aperture in the same way, once with the
correction kappa and once without it, and the rms of that part per pair
before averaging. The figures below are measured by ``make test-long UNIT=tb
TEST='budget_*'``.

.. list-table::
   :header-rows: 1

   * - Scan
     - Shared delay error, mean
     - Shared delay error, rms
     - Rounding left by kappa, rms
     - Rounding without kappa, rms
     - Rounding left by kappa per pair, rms
   * - Sector (phased, +-45 degrees)
     - +0.001
     - 0.009
     - 0.0004
     - 0.289
     - 0.0012
   * - Diverging (phased, +-45 degrees)
     - 0.000
     - 0.010
     - 0.0004
     - 0.283
     - 0.0012
   * - Plane (linear, +-15 degrees)
     - 0.000
     - 0.012
     - 0.0006
     - 0.288
     - 0.0012
   * - Curved
     - -0.002
     - 0.011
     - 0.0006
     - 0.369
     - 0.0013
   * - Wide MLA
     - -0.001
     - 0.009
     - 0.0002
     - 0.287
     - 0.0012
   * - Aperture entry
     - 0.000
     - 0.010
     - 0.0004
     - 0.202
     - 0.0012

All figures are in fine units. A shared error of delta fine units costs
-20 log10(2 pi f0 delta / (128 x 37.5 MHz)), so 70 dB needs about 0.05 fine
unit rms at 5 MHz and 0.1 at 2.5 MHz, far inside the 1/16 RF sample of the
delay requirement. Because kappa is formed per pair, it removes the rounding
of both the point and the element from every channel, and less than 0.001
fine unit rms of it remains in the shared error. The shared error of 0.009 to
0.012 fine unit rms therefore comes from the other terms listed under
Accuracy and limits in the Geometry section, and every scan stays below the
0.05 fine unit that 70 dB needs at 5 MHz.

Test scenes
~~~~~~~~~~~

The scene tests through ``jbf_top`` (``usecase_*``, ``lag_*``, ``corner_*``,
``aperture_entry``, ``ring_newest_taps`` and ``random_*``) set the echo level
and the output gain as you would for a scene that you can model:

* The point reflectors are scaled so that the strongest echo of the frame
  peaks at -6 dBFS at the front end, the level of the point targets of use
  case 1. Each firing of the list is fired alone for this, over the elements
  that the channel map carries. The random-configuration tests add speckle at
  -20 dBFS RMS.
* ``POST.out_gain`` comes from the bit-exact model of the same frame
  (configuration, channel map, reflectors and tone) run at an ``out_gain`` of
  1.0 (``0x0100``). With p the largest output magnitude of that frame in LSB,
  ``out_gain`` is round(256 x 16,384 / p), limited to 1 to ``0xFFFF``, so
  that the strongest output lands at half of full scale.
* Every channel's ``GAIN_TRIM`` is set by the rule of Demodulation, Scaling
  and headroom from the probe's band alone. The band is where the spectrum of
  the scene's echo pulse is within 20 dB of its peak, 0.431 to 1.569 times
  the carrier for the Gaussian pulse below.
* ``POST.WIDE`` is set, so the packets carry the wide format.

The 6 dB above the strongest output cover what the model frame does not
hold, such as the front-end noise, the phase of a tone and the echoes of an
earlier frame, so that no output saturates unless a test asks for it
(``random_gain_saturation``). No demodulator stage may clamp in a scene test,
and no packet may carry the Clipped flag.

A scene test passes when its whole output, with the powers of every line and
beam of the test summed, reaches 70 dB, and when every line and beam reaches
70 dB with its output word, in the wide format, against the double-precision
model. The block must also match the bit-exact model sample for sample. Each
test prints its whole-output SNR and its worst line and beam, and beside them
the figures of the 16-bit format from the bit-exact model of the same frame:
the whole output, and the worst line and beam before the 16-bit word and with
it. The 16-bit figures are reported and not judged, because at the output
gain above a weak line loses several dB to that rounding alone (at 1,000 LSB
RMS it allows 67.8 dB). The tests of use case 1 (``bmode_*``) apply the same
rule at their own output gain (Accuracy of use case 1). The corner tests,
``ring_newest_taps`` and ``lag_range_report`` place taps where the ring loses
them, and they print the figures without judging them, as does any test run
with ``+snr_check=0``.

The front-end model adds the echo of every firing element from that
element's own first edge on the pulser pins. The echo that an element
receives from a reflector is the sum, over the firing elements, of a
Gaussian pulse of 0.6 carrier periods RMS delayed by the path from the
firing element to the reflector and back to the receiving element, shared
over the firing elements. Each pulse is centred on the pattern's
``PATTERN_CENTROID``, counted from the start of the pattern as in the
Transmit section, so the echoes and the receive time zero t0 refer to the
same instant. The front ends build each frame as they present it, and the
echoes of the elements that have fired are added before the first frame
that they can reach is built. A steered line that is still firing when its
first echoes return therefore keeps them (``echo_parts`` checks the frames
built this way against the same firing added at once).

The Gaussian starts 2.4 carrier periods before its centre, which is about two
periods before the element fires for a pattern of two half-cycles. A
reflector within about half a millimetre of the array can therefore send the
leading tail of its echo before its element has fired, and that tail is
lost. The random-configuration tests, whose short lines can place targets
that close, print how many firings lost such a tail and its largest sample
(``random_map_dead`` loses it on four firings, 1.1 LSB at most). The other
scene tests require that no echo is lost.

Every receive beam of the scene tests carries reflectors of its own, so that
each line and beam is judged on its own echo:

* ``usecase_plane``, ``usecase_diverging``, ``aperture_entry`` and
  ``lag_wide_mla`` keep their reflectors at fixed angles and add two on every
  beam of every firing. The 2n reflectors of a line of n beams are spread
  evenly in range along the beams, from 5 mm to 2 mm short of the line's
  end, and beam b takes positions b and n + b, so that the beams of a line
  echo at different depths.
* In ``usecase_sector``, ``usecase_curved`` and ``lag_linear_ends`` the MLA
  beams lie within a degree of their line, or within 0.25 mm of it on the
  linear array, so the reflectors on the line serve every beam.
* The random-configuration tests keep their target at a random depth on one
  beam of each firing and place one more on every other beam b of n, at
  0.25 + 0.5 (b + 0.5) / n of the line past the delay of the post filter,
  at the largest amplitude that a drawn target can take. These targets take
  nothing from the random generator, so a seed draws the same
  configuration, speckle and sink as without them (``+beam_points=0``). The
  speckle at -20 dBFS RMS fills the region that the beams cross.

Dominant terms
~~~~~~~~~~~~~~

Every stage of the design's own arithmetic cost 80.2 dB or more on the worst
line of every scene budget at unity trim and in the 16-bit format (``make
test-long UNIT=tb TEST='scene_budget_*'``), and it costs 84.9 dB or more on
every scan budget at the rule's trim. Of the scene budgets, those of
``lag_wide_mla`` and of the 16-angle plane-wave frame
(``scene_budget_plane_16``) were run again at the rule's trim, in the wide
format and with the test's own front-end noise. There every such stage costs
82.3 dB or more alone, and all of them together 83.7 dB and 77.9 dB. What is
left is the ring's rounding of weak echoes to 16 bits, which is the largest
term of every scene budget: 68.8 dB on the worst line of the 16-angle
plane-wave frame at a trim of 1,645, and 70.0 dB on the weakest outer beam of
``lag_wide_mla`` at a trim of 908. The wide output word costs 150 dB or
more. In the 16-bit format the output word of weak lines costs more than the
ring: at the output gain of the test scenes a line at 1,000 LSB RMS allows
67.8 dB.

The scene tests are measured through ``jbf_top`` by ``make test UNIT=tb
TEST=<test>`` in the wide format, at the gain trim that the rule gives for the
probe's band. The 16-bit figures come from the bit-exact model of the same
frame and are not judged.

.. list-table::
   :header-rows: 1

   * - Test
     - Trim
     - Whole output
     - Worst line and beam
     - Whole output, 16-bit
     - Worst line and beam, 16-bit
     - Verdict
   * - ``usecase_sector``
     - 908
     - 83.6 dB
     - 82.7 dB
     - 69.9 dB
     - 68.4 dB
     - Passes
   * - ``usecase_curved``
     - 1,307
     - 80.4 dB
     - 79.0 dB
     - 71.7 dB
     - 70.6 dB
     - Passes
   * - ``usecase_plane``
     - 1,645
     - 78.8 dB
     - 70.6 dB
     - 74.9 dB
     - 67.2 dB
     - Passes
   * - ``usecase_plane_3m5``
     - 1,307
     - 79.6 dB
     - 75.2 dB
     - 76.7 dB
     - 72.2 dB
     - Passes
   * - ``usecase_diverging``
     - 908
     - 78.9 dB
     - 76.2 dB
     - 75.6 dB
     - 73.3 dB
     - Passes
   * - ``mla_sector_30cm``
     - 908
     - 80.2 dB
     - 76.9 dB
     - 67.2 dB
     - 64.1 dB
     - Passes
   * - ``lag_wide_mla``
     - 908
     - 72.6 dB
     - 69.6 dB
     - 66.3 dB
     - 63.1 dB
     - Fails on one line and beam
   * - ``lag_linear_ends``
     - 1,645
     - 79.7 dB
     - 78.8 dB
     - 68.2 dB
     - 64.9 dB
     - Passes
   * - ``aperture_entry``
     - 1,645
     - 80.2 dB
     - 79.7 dB
     - 74.7 dB
     - 73.0 dB
     - Passes
   * - ``random_seed_1``
     - 1,658
     - 79.8 dB
     - 76.4 dB
     - 77.8 dB
     - 74.6 dB
     - Passes
   * - ``random_seed_2``
     - 1,102
     - 81.8 dB
     - 80.4 dB
     - 79.4 dB
     - 76.8 dB
     - Passes
   * - ``random_seed_3``
     - 1,229
     - 83.1 dB
     - 78.9 dB
     - 76.7 dB
     - 71.1 dB
     - Passes
   * - ``random_seed_4``
     - 1,192
     - 87.8 dB
     - 82.1 dB
     - 80.7 dB
     - 70.8 dB
     - Passes
   * - ``random_map_dead``
     - 1,208
     - 77.0 dB
     - 73.5 dB
     - 75.7 dB
     - 70.8 dB
     - Passes
   * - ``random_window_rect``
     - 1,149
     - 79.7 dB
     - 77.4 dB
     - 76.8 dB
     - 73.4 dB
     - Passes
   * - ``random_window_hann``
     - 1,654
     - 79.2 dB
     - 78.3 dB
     - 76.2 dB
     - 70.2 dB
     - Passes
   * - ``random_window_tukey``
     - 1,661
     - 83.9 dB
     - 80.7 dB
     - 79.5 dB
     - 73.8 dB
     - Passes
   * - ``random_directivity``
     - 1,644
     - 82.5 dB
     - 82.0 dB
     - 77.9 dB
     - 77.5 dB
     - Passes
   * - ``random_truncate_1``
     - 1,652
     - 79.8 dB
     - 76.7 dB
     - 77.7 dB
     - 69.9 dB
     - Passes
   * - ``random_truncate_2``
     - 1,655
     - 79.7 dB
     - 72.2 dB
     - 73.7 dB
     - 62.5 dB
     - Passes

``random_truncate_1`` stalls the sink for 12,000 cycles, which truncates one
packet. The long runs of the same scenes are listed in the README with their
figures.

Aperture and window decisions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The double-precision model takes the aperture, directivity, dead-element and
out-of-window decisions from the integer geometry, exactly as ``jbf_apod``
and ``jbf_echo`` take them, and weights each admitted pair with the exact
window at the exact position. An element that enters the aperture therefore
adds no decision term to the budget, and with a Hann window its weight starts
from zero. Each of these decisions is defined as an exact comparison: the
lateral test ``A <= 2^17 n`` uses the element position and the centre
(``center_x`` with ``center_x_frac``) in 1/64 fine unit, and the directivity
test the rounded point ``Pi`` and the floor range ``R``, all integers that
the Geometry section defines exactly. The one decision the double-precision
model takes from its own geometry is the tap before the fire (a tap before
round ``fire_round`` reads zero), which it takes from the floor of the exact
window position. It can differ from ``tap_before_start`` only in the first
samples of a line and changes none of the figures above.
