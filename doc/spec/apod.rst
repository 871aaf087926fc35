Apodization
-----------

``jbf_apod`` sits in the pair stream between ``jbf_delay`` and ``jbf_echo``.
For every channel-beam pair it decides whether the element lies in the receive
aperture of the beam, looks up the window weight at the element's position in
that aperture, and marks pairs whose element is dead. The pair itself passes
through unchanged. The weights are unsigned 1.15 numbers (``0x8000`` is 1.0).

Every lane handles one pair per cycle at a fixed latency of 15 cycles: a token
on ``delay_apod_pair_q[l]`` in cycle ``t`` leaves on ``apod_echo_pair_q[l]`` in
cycle ``t`` + 15. ``PairIdle`` and ``PairAbort`` tokens pass in order with the
data. On these tokens ``in_aperture``, ``dead`` and ``weight`` are zero. On a
``PairIdle`` token the other pair fields are undefined.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``regs_apod_cfg_q``
     - in
     - ``apod_cfg_t``
     - Fields of the active configuration that the unit reads
   * - ``delay_apod_pair_q``
     - in
     - ``pair_t`` per lane
     - Pairs, one per cycle per lane, channel order
   * - ``delay_apod_beam_q``
     - in
     - ``beam_geom_t``
     - Point and aperture centre of one beam, one round ahead
   * - ``apod_echo_pair_q``
     - out
     - ``weighted_pair_t`` per lane
     - Pairs with ``in_aperture``, ``dead`` and ``weight``

Stream rules
~~~~~~~~~~~~

All lanes carry the same kind, beam, channel and sample in the same cycle. In
each slot the ``PairData`` tokens of one beam arrive on consecutive cycles for
channels 0 to ``Channels`` - 1. A slot starts with the channel 0 token, and all
pairs of a slot share one output sample ``n`` (``pair.sample``).

The geometry of beam ``b`` for a slot arrives on ``delay_apod_beam_q`` with
``valid`` set and ``beam`` = ``b``. It is applied to the next slot of beam ``b``
whose channel 0 token arrives ``2 Channels`` or more cycles after it (32 in the
full build). A round is ``4 Channels`` cycles, so the geometry must arrive
between half a round and one round before the channel 0 token of its slot
(32 to 64 cycles in the full build), once for every slot. Geometry that
arrived before a ``PairAbort`` token and was not yet applied is discarded.
``center_z`` is not used. The aperture centre is ``C_x`` = 64 ``center_x`` +
``center_x_frac`` in 1/64 fine unit (see Geometry, Line events).

Element data is refreshed from the configuration continuously, one lane-channel
slot per cycle, so a change of ``element_x``, ``element_x_frac``,
``element_z``, ``channel_map``, ``dead_mask``, ``array_type``,
``curve_radius``, ``cos_limit``, ``fnumber``, ``window`` or ``tukey_taper`` is
in effect 140 cycles later. The configuration
must not change during a line and in the 140 cycles before its first pair.

Element terms
~~~~~~~~~~~~~

The element of lane ``l``, channel ``c`` is ``e`` = ``channel_map[16 l + c]``.
Its whole-unit position is ``x_e`` = ``element_x[e]`` and ``z_e`` =
``element_z[e]`` (signed, fine units), and the pair is dead when
``dead_mask[e]`` is set. The lateral position in 1/64 fine unit is::

  X_e = 64 x_e + element_x_frac[e]

with the fraction signed (-32 to 31). The lateral test and the window use
``X_e``. The directivity test works on half-sample coordinates and keeps the
whole-unit position, and ``element_z_frac`` is not used.

The directivity test uses an element normal ``(n_x, n_z)`` and a radius ``rho``
scaled to 15 bits. ``floor`` rounds towards minus infinity and ``sat(v)``
clamps ``v`` to -32767 .. 32767.

.. list-table::
   :header-rows: 1

   * - Array type
     - ``k``
     - ``rho``
     - ``n_x``
     - ``n_z``
   * - Linear, phased (and the reserved code 3)
     - 0
     - 16384
     - 0
     - 16384
   * - Curved
     - ``max(0, B - 15)``
     - ``floor(R_c / 2^k)``
     - ``sat(floor(x_e / 2^k))``
     - ``sat(floor((z_e + R_c) / 2^k))``

``R_c`` is ``curve_radius`` and ``B`` its bit length (0 for a radius of 0). For
an element on the arc, ``(n_x, n_z) / rho`` is the unit normal
``(e - C) / R_c`` with ``C = (0, -R_c)``. The cosine limit is scaled once::

  kappa = floor(cos_limit * rho / 2^16)

Aperture test
~~~~~~~~~~~~~

For a ``PairData`` token with sample ``n`` and range ``R`` (``pair.range``), let
``P`` = (``point_x``, ``point_z``) and ``C_x`` be the geometry applied to the
slot, and ``F`` = ``fnumber`` (unsigned 4.4). Then::

  L   = |X_e - C_x|
  A   = L * F
  d_x = floor((P_x - x_e) / 64)
  d_z = floor((P_z - z_e) / 64)
  lateral     = A <= 2^17 n
  directive   = d_x n_x + d_z n_z >= kappa * floor(R / 64)
  in_aperture = lateral and directive

``L`` is the lateral distance in 1/64 fine unit (below 2^28), and ``A`` is
below 2^36. ``lateral`` is the F-number test ``|X_e - C_x| / 64 * 2F <= 2n``
RF samples, made exact by multiplication. ``directive`` is ``(P - e) . nrm >=
cos_limit / 2^16 * R`` evaluated on half-sample coordinates. A ``cos_limit`` of 0 admits every
element with ``P`` in front of it or on its plane. An ``fnumber`` of 0 admits
every element laterally and makes the window flat (``nu`` = 0 below).

At range zero (``n`` = 0) only elements at zero lateral distance from the
centre, or every element when ``fnumber`` is 0, pass the lateral test. Their
normalized position is 0 and their weight is 1.0.

Window
~~~~~~

The normalized position ``nu = |X_e - C_x| / 64 * 2F / (2n)`` is formed with
the 20-bit reciprocal of ``n`` (``recip20``, see Reciprocal below), computed
once per slot from the channel 0 token::

  (Y_n, s_n) = recip20(n)
  A'  = floor(A / 2^s_n) mod 2^18
  nu  = min(floor(A' * Y_n / 2^18), 2^18 - 1)

``nu`` is unsigned with 18 fraction bits. For pairs inside the aperture ``A``
is at most ``2^17 n``, so ``A'`` never wraps, and ``nu / 2^18`` lies less
than 1.6e-5 below ``A / (2^17 n)``, never above it. The Tukey window needs the
position inside the taper::

  theta      = 2^18 - 2^10 * tukey_taper
  delta      = nu - theta
  (Y_t, s_t) = recip20(tukey_taper)
  tau        = min(floor((delta mod 2^18) * Y_t / 2^(11 + s_t)), 2^18 - 1)

The window argument ``u`` and a flat flag are chosen by ``window``:

.. list-table::
   :header-rows: 1

   * - ``window``
     - ``u``
     - Flat when
   * - 0 rectangular, 3 reserved
     - (unused)
     - always
   * - 1 Hann
     - ``nu``
     - never
   * - 2 Tukey
     - ``tau``
     - ``delta <= 0``

The taper ``0.5 (1 + cos(pi u / 2^18))`` comes from a 256-segment table with
linear interpolation, rounded to nearest. With ``u_h = floor(u / 2^10)`` and
``u_l = u mod 2^10``::

  T[i] = floor(32768 * 0.5 * (1 + cos(pi i / 256)) + 0.5),   i = 0 .. 256
  w    = T[u_h] + floor(((T[u_h + 1] - T[u_h]) * u_l + 512) / 1024)

``rtl/jbf_window_pkg.sv`` holds ``T[i]`` and the step ``T[i+1] - T[i]`` for
``i`` = 0 to 255. The interpolated taper is within 3.4e-5 of full scale (1.1
LSB) of the exact cosine, and the rounding leaves it without bias. The output
fields are:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``in_aperture``
     - as above
   * - ``weight``
     - 0 outside the aperture, ``0x8000`` when flat, else ``w``
   * - ``dead``
     - ``dead_mask[e]``, also outside the aperture

A dead element keeps its weight. ``jbf_sum`` counts it in the aperture weight
sum but leaves it out of the beam and the live weight sum, which renormalizes
the beam around it.

Reciprocal
~~~~~~~~~~

``jbf_recip`` is a Newton-Raphson reciprocal with two steps from a 16-entry
seed. It accepts one operand per cycle and returns ``(Y, s)`` 7 cycles later,
together with a payload that travels with the operand. Its mantissa has ``M``
bits (parameter ``MantW``, ``p`` = ``M`` - 1 fraction bits). For an unsigned
operand ``x`` (``x`` = 0 is read as 1)::

  s  = floor(log2 x)
  m  = floor(x * 2^p / 2^s)                        2^p <= m < 2^(p+1)
  Y0 = floor(2^(p+5) / (33 + 2 i) + 0.5),   i = floor(m / 2^(p-4)) - 16
  for two steps:
    E = floor((2^(2p+1) - 1 - m * Y) / 2^p)
    Y = floor(Y * E / 2^p)

``Y`` is unsigned with ``p`` fraction bits and ``1 / x`` is about ``Y *
2^-(p + s)``. ``Y`` never exceeds ``2^(2p) / m``, and its relative error
against that value is below the bound in the table.

.. list-table::
   :header-rows: 1

   * - ``M``
     - Used for
     - Relative error below
   * - 16
     - Renormalization gain (see Beamforming)
     - 9.2e-5
   * - 20
     - Range and taper reciprocals of ``jbf_apod``
     - 5.8e-6

``recip20`` is the form with ``M`` = 20, and ``recip`` alone means ``M`` =
16.

Verification
~~~~~~~~~~~~

The unit test (``dv/unit/apod``) drives all eight lanes with random linear,
curved and phased geometries, element and centre fractions, F-numbers,
directivity limits, windows, channel maps and dead masks, and compares every
output field of every token with a C++ model of this section. It requires that elements enter the aperture in the
middle of a line, that a dead element lies inside the aperture, that every
window is used and the Hann and Tukey windows give weights between 0 and 1,
and that the directivity limit removes elements of a curved array. Aborts in
the middle of a slot are included. The edge runs place pairs on the lateral
threshold and one step of ``A`` past it, the wide runs use low F-numbers on
wide arrays, and every run checks the stated bounds of ``recip20`` and of
the interpolated taper on the C++ model over all of their operands.
