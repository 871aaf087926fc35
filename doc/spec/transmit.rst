Transmit
--------

The transmit beamformer fires each line from the 128 pulser control pairs
``tx_pulse_p`` and ``tx_pulse_n``. While the previous line receives, it
computes one delay per element for the next firing entry, at a resolution of
one core cycle (1/16 RF sample, 8 fine units), and the receive time zero of
that firing. At the fire, every element in the transmit aperture plays the
selected pulse pattern after its own delay. You set the array geometry, the
transmit aperture and the four patterns in the scan registers, and the mode,
origin, angle and focus of each firing in its firing entry.

All quantities below are integers. Positions and distances are in fine units.
``rnd(p)`` is ``floor((p + 2^21) / 2^22)``, that is ``p / 2^22`` rounded half
up, and ``isqrt(q)`` is the exact floor square root.

Angles
~~~~~~

Each firing uses two angles, both in units of 1/128 degree:

* the direction angle, ``32 x angle`` of the firing entry for focused firings
  (``16 x origin + 32 x angle`` on curved arrays, so that the focus lies along
  the central receive beam, added in 16-bit two's complement) and ``32 x
  tx_angle`` of the scan entry for plane and diverging firings,
* the arc angle, ``16 x origin`` of the firing entry, used on curved arrays.

``S`` and ``C`` are the sine and cosine of the direction angle and ``Sa`` and
``Ca`` those of the arc angle. They are S22 and C22 of Geometry, the results
of the sine and cosine pipeline rounded to 22 fraction bits (signed).

Origin and virtual source
~~~~~~~~~~~~~~~~~~~~~~~~~

The firing origin ``O`` is ``(256 x origin, 0)`` on linear and phased arrays.
On curved arrays it lies on the arc of radius ``R`` (``CURVE_RADIUS``) around
``(0, -R)``:

* ``Ox = rnd(R x Sa)``
* ``Oz = rnd(R x Ca) - R``

With ``F = 8192 x focus`` (64 RF samples per focus step), the virtual source
``V`` of a focused firing is ``(Ox + rnd(F x S), Oz + rnd(F x C))``. A
diverging firing uses ``(Ox - rnd(F x S), Oz - rnd(F x C))``. Plane firings
have no virtual source.

Per-element values
~~~~~~~~~~~~~~~~~~

For element ``e`` at ``(xe, ze)`` (``ELEMENT_X`` and ``ELEMENT_Z`` bits 20:0,
signed 21 bits, without the fraction bits), the offsets are clamped to the
range -2^21 to 2^21 before they are used:

* ``ax = clamp(xe - Ox)``, ``az = clamp(ze - Oz)``
* ``vx = clamp(xe - Vx)``, ``vz = clamp(ze - Vz)``

Element ``e`` fires when all of the following hold:

* ``e <= element_last`` (``ARRAY``),
* the element is not marked in ``DEAD_MASK``,
* ``TX_APERTURE`` is 0, or ``ax^2 + az^2 <= TX_APERTURE^2``.

Each element gets a value ``w(e)``, and the firing origin gets ``wO``:

.. list-table::
   :header-rows: 1

   * - Mode
     - ``w(e)``
     - ``wO``
   * - Focused
     - ``-isqrt(vx^2 + vz^2)``
     - ``-isqrt(cx^2 + cz^2)``
   * - Plane
     - ``rnd(ax x S) + rnd(az x C)``
     - 0
   * - Diverging
     - ``isqrt(vx^2 + vz^2)``
     - ``isqrt(cx^2 + cz^2)``

Here ``cx = clamp(Ox - Vx)`` and ``cz = clamp(Oz - Vz)``. The square roots
come from the shared square-root unit. A focused element far from the focus
thus gets a small value and fires first, and a plane wave fires first at the
element with the smallest projection on the direction.

Delays and time zero
~~~~~~~~~~~~~~~~~~~~

Let ``m`` be the smallest ``w(e)`` over the elements that fire, or ``wO`` if
no element fires. The delay of a firing element, in core cycles, is

``d(e) = min(65535, floor((w(e) - m + 4) / 8))``

so the earliest element fires at 0 and the others are rounded to the nearest
cycle, halves up. The normalization shift is ``wO - m`` fine units. Written
with the definitions above it is ``max|V - a| - |V - O|`` for focused firings,
``-min (a - O).d`` for plane waves and ``|O - V| - min|a - V|`` for diverging
waves, with ``a`` running over the firing elements.

The receive time zero ``tx_delay_t0_q`` is the time from the fire (the cycle
in which ``seq_all_fire_q`` is high) to the instant at which the transmit
wavefront passes ``O``, in fine units:

``t0 = 24 + (wO - m) + 8 x centroid``

where 24 is the three-cycle latency from the fire to the first pulse edge
(below) and ``centroid`` is ``PATTERN_CENTROID`` of the selected pattern. You
compute the centroid for each pattern you program, so that ``t0`` refers to the
acoustic centre of the pulse rather than to its first edge.
``t0`` saturates to the range 0 to 2^24 - 1. It is valid from the cycle in
which ``tx_seq_ready_q`` rises and holds until the next preparation request
or abort.

Pulses
~~~~~~

Let ``H`` be the half-cycle length of the selected pattern in core cycles (a
value of 0 means 1,024) and ``L`` its number of half-cycles, limited to 32. If
the fire is in cycle ``f``, a firing element ``e`` plays half-cycle ``h``
(``h`` = 0 to ``L`` - 1) in the cycles from ``f + 3 + d(e) + h x H`` to
``f + 3 + d(e) + (h + 1) x H - 1``. In each of those cycles the pair shows the
level of that half-cycle:

.. list-table::
   :header-rows: 1

   * - Level
     - ``tx_pulse_p``
     - ``tx_pulse_n``
   * - 0 (off)
     - 0
     - 0
   * - 1 (positive)
     - 1
     - 0
   * - 2 (negative)
     - 0
     - 1
   * - 3 (off)
     - 0
     - 0

Outside those cycles, and for every element that does not fire, both outputs
are low. A pattern of length 0 drives no output at all (the sequencer never
fires it). Both outputs of a pair are never high together. The pattern, the
delays and the aperture are those of the firing entry prepared last, and the
pattern is read when the preparation is requested.

Every element has its own pulse engine. ``jbf_tx_pulse`` latches the pattern
at the fire and holds the engines in four instances of ``jbf_tx_pulse_group``
with the same parameters, each for 32 adjacent elements (elements 0 to 31 in
the first). Every pulser output is a flop of its group.

A fire in cycle ``f`` stops every engine. A pattern still playing from the
previous fire shows until cycle ``f + 1``, and the pair is low from cycle
``f + 2`` until its new half-cycles start.

Abort and reset
~~~~~~~~~~~~~~~

In the cycle after ``seq_all_abort_q``, and during and after a core reset,
every pulser output is low and every pulse engine is stopped. An abort also
discards the preparation in progress and drops ``tx_seq_ready_q``. A
square-root request not yet accepted is withdrawn, and the shared unit
discards the results still in flight. A new preparation request discards the
one in progress in the same way, except that a pending request is still
presented until it is accepted, and results already requested are received and
ignored.

Preparation
~~~~~~~~~~~

``seq_tx_prep_valid_q`` starts a preparation from ``seq_tx_prep_line_q`` and
the active configuration, and drops ``tx_seq_ready_q`` in the next cycle.
The elements are streamed through the geometry pipeline at up to one per
cycle, and for focused and diverging firings each element and the origin make
one square-root request (129 in all). Requests wait while
``delay_tx_sqrt_ready`` is low and are placed with the lowest priority on the
shared unit, so the preparation time depends on the receive load. It is about
450 cycles (seven rounds) on an idle unit. ``tx_seq_ready_q``
rises when every delay and ``t0`` are valid.
