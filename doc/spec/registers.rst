Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. Byte strobes
are honoured on registers, including W1C and W1P bits, which act only where
their byte is strobed. A read returns the state in the setup cycle of the
transfer. A sticky flag that is raised in the cycle of its clearing write
stays set. Counters are 32 bits and saturate at 0xFFFFFFFF. Any write to a
counter clears it, whatever the strobes, and an event in the cycle of the
clearing write is counted after the clear. Reserved bits read as zero and
ignore writes. An access to an address not listed below completes with
``apb_pslverr`` high and has no effect, and a read of it returns zero.
APB transfers complete in one wait-free access phase, except firing-table
reads, which take one wait state. A firing-table read or full-strobe write
also waits in the cycle in which a swap is applied and until the copy-back
after it ends (see Scan control, Copy-back). ``sw/jbf_regs.h`` gives every
address and field below for software.

Access types: RW read-write, RO read-only (a write completes without an error
and has no effect, except that it clears a counter), WO write-only (reads
return zero), W1C write one to clear, W1P write one to pulse (reads return
zero).

Control and status
~~~~~~~~~~~~~~~~~~

These registers act directly and are not shadowed.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 10 54

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4A424610
     - [3:0] ``MINOR``: 0. [7:4] ``MAJOR``: 1. [31:8] ``BLOCK``: 0x4A4246
       (ASCII "JBF"). This release is version 1.0
   * - 0x0004
     - ``CTRL``
     - RW
     - 0
     - [0] ``RUN``: scan continuously while set. [1] ``FREEZE``: stop at the
       next firing boundary and resume from there when cleared. [2]
       ``TRIG_EXT``: fire on ``trig_in`` instead of the PRI timer
   * - 0x0008
     - ``CMD``
     - W1P
     - 0
     - [0] ``SINGLE``: scan one frame. [1] ``ABORT``. [2] ``SWAP``: request a
       swap at the next frame boundary. [3] ``REACQUIRE``
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - [0] ``ACQUIRED``: the round schedule runs. [1] ``SCANNING``: a line
       is in flight, or the scan has a frame to run (``RUN`` is set, a
       ``SINGLE`` frame has not ended, or a frame is part way through) and
       has not stopped on an invalid entry. [2]
       ``FROZEN``: ``FREEZE`` is set, the scan is active and no line is in
       flight. [3]
       ``SWAP_PENDING``. [4] ``COPY_BUSY``. [15:8] ``LANE_UP``: lane
       delivering aligned frames
   * - 0x0010
     - ``ERR``
     - W1C
     - 0
     - Sticky flags: [0] ``ACQUIRED``, [1] ``SILENT``, [2]
       ``OUT_OF_WINDOW``, [3] ``TRUNCATED``, [4] ``DROPPED``, [5]
       ``PRI_STRETCH``, [6] ``TRIGGER_EARLY``, [7] ``CONFIG_INVALID``, [8]
       ``SATURATED``, [9] ``LANE``: set by every event that sets a
       ``LANE_ERR`` bit (it is its own sticky bit), [10] ``LAG_RANGE``: a
       line does not fit the echo ring (see Geometry, Read lag and line
       timing), [11] ``CLIPPED``: a stage of the demodulator clamped a value
       (see Demodulation, Clamps)
   * - 0x0014
     - ``IRQ_EN``
     - RW
     - 0
     - [11:0] interrupt enable per ``ERR`` bit
   * - 0x0018
     - ``LANE_ERR``
     - W1C
     - 0
     - Sticky per lane: [7:0] ``SLIP``, [15:8] ``MISSING``, [23:16]
       ``LOST``, [31:24] ``OVERFLOW``
   * - 0x001C
     - ``LANE_SILENT``
     - W1C
     - 0
     - [7:0] lane left out at acquisition
   * - 0x0020
     - ``LANE_EN``
     - RW
     - 0xFF
     - [7:0] lane enable; a change takes effect at the next acquisition
   * - 0x0024
     - ``POSITION``
     - RO
     - 0
     - [15:0] frame index, [25:16] firing index of the last fired line
   * - 0x0028
     - ``OOW_COUNT``
     - RO
     - 0
     - Out-of-window events, saturating; any write clears it
   * - 0x002C
     - ``DROP_COUNT``
     - RO
     - 0
     - Lines dropped whole, saturating; any write clears it
   * - 0x0030
     - ``TRUNC_COUNT``
     - RO
     - 0
     - Lines truncated, saturating; any write clears it
   * - 0x0034
     - ``ACQ_COUNT``
     - RO
     - 0
     - Acquisitions, saturating; any write clears it

Scan registers
~~~~~~~~~~~~~~

The scan registers, the scan table and the firing table each have an active
and a shadow copy. Software writes and reads the shadow copy. Nothing in the
datapath reads a shadow copy. A swap copies every shadow scan register and the
scan table into the active copy at once and exchanges the firing-table banks
(see Control). All scan registers reset to zero except where a reset value is
given.

Distances are in fine units of 1/128 of the one-way travel time of one RF
sample (about 0.32 um at 1540 m/s), as signed two's complement unless said
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 62

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x0100
     - ``FIRING_COUNT``
     - 1
     - [10:0] entries in the firing list, 1 to 1,024
   * - 0x0104
     - ``ARRAY``
     - 0x7F00
     - [1:0] type: 0 linear, 1 curved, 2 phased (3 is reserved). [14:8]
       index of the last element
   * - 0x0108
     - ``CURVE_RADIUS``
     - 0
     - [23:0] radius of a curved array, unsigned fine units
   * - 0x010C
     - ``NCO_STEP``
     - 0
     - [15:0] centre frequency as phase advance per RF sample, in units of
       2 pi / 65,536 (f0 / 37.5 MHz x 65,536)
   * - 0x0110
     - ``DEMOD``
     - 0
     - [3:0] DC-removal shift (see Demodulation)
   * - 0x0114
     - ``APOD``
     - 0x20
     - [7:0] receive F-number, unsigned, 4 fraction bits. [9:8] window: 0
       rectangular, 1 Hann, 2 Tukey (3 is reserved). [23:16] Tukey taper,
       fraction of the aperture tapered, 8 fraction bits
   * - 0x0118
     - ``APOD_COS``
     - 0
     - [15:0] cosine of the directivity limit, 16 fraction bits; 0 admits
       every element in front of the array
   * - 0x011C
     - ``READ_LAG``
     - 0
     - [11:0] programmed read-lag margin, rounds
   * - 0x0120
     - ``SYS_OFFSET``
     - 0
     - [23:0] system offset added to every receive delay, unsigned fine
       units
   * - 0x0124
     - ``POST``
     - 0x01000000
     - [1:0] ``decim_log2``: output decimation, log2 (1, 2, 4 or 8). [8]
       ``WIDE``: output samples in the wide format (see Output stream).
       [31:16] ``out_gain``: output gain, unsigned, 8 fraction bits (1/256
       to 255.996)
   * - 0x0128
     - ``TX_APERTURE``
     - 0
     - [20:0] transmit aperture radius around the firing origin, unsigned
       fine units; 0 fires every live element
   * - 0x0140 + 16p
     - ``PATTERN_LO[p]``
     - 0
     - Pattern p (0 to 3), levels of half-cycles 0 to 15, two bits each
       (bits 2h+1:2h for half-cycle h): 0 off, 1 positive, 2 negative, 3 off
   * - 0x0144 + 16p
     - ``PATTERN_HI[p]``
     - 0
     - Levels of half-cycles 16 to 31
   * - 0x0148 + 16p
     - ``PATTERN_TIME[p]``
     - 0
     - [5:0] number of half-cycles, 1 to 32 (0 makes the pattern invalid,
       and a larger value plays 32). [25:16] half-cycle length in core
       cycles, 1 to 1,023, or 0 for 1,024
   * - 0x014C + 16p
     - ``PATTERN_CENTROID[p]``
     - 0
     - [15:0] acoustic centroid of the pattern after its start, core cycles,
       computed by software
   * - 0x0200 + 4w
     - ``CHAN_MAP[w]``
     - identity
     - 32 words. Byte j of word w ([8j+6:8j]) is the element carried by
       lane-channel slot 4w + j
   * - 0x0280 + 4w
     - ``DEAD_MASK[w]``
     - 0
     - 4 words. Bit j of word w marks element 32w + j dead
   * - 0x0300 + 4w
     - ``GAIN_TRIM[w]``
     - 0x04000400
     - 64 words. [11:0] gain of slot 2w, [27:16] gain of slot 2w + 1,
       unsigned, 10 fraction bits
   * - 0x0400 + 4e
     - ``ELEMENT_X[e]``
     - 0
     - [20:0] lateral position of element e, fine units. [29:24] fraction
       of the position in 1/64 fine unit, signed, added to [20:0]
   * - 0x0600 + 4e
     - ``ELEMENT_Z[e]``
     - 0
     - [20:0] axial position of element e, fine units. [29:24] fraction of
       the position in 1/64 fine unit, signed, added to [20:0]

Element e lies at ``ELEMENT_X[e]`` [20:0] + [29:24] / 64 fine units, and
likewise in z. The fraction runs from -32 to 31, so [20:0] holds the position
rounded to whole fine units, as it did before the fraction was added. The
receive focusing reads both fractions (see Geometry, Rounding correction), and
the apodization reads the fraction of ``ELEMENT_X`` for its lateral distance
and window (see Apodization, Element terms). The transmit delays, the
directivity test and the read-lag bound use the whole units in [20:0], and
software that leaves [29:24] at zero gets whole-unit positions everywhere.

Scan table
~~~~~~~~~~

Sixteen entries of two words at 0x0800 + 8s (word 0) and 0x0804 + 8s (word
1). They are scan registers (shadowed).

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 1:0
     - Beam count less one (1 to 4 beams)
   * - 0
     - 9:2
     - MLA spacing, unsigned: linear arrays, lateral, 16 fine units (1/8 RF
       sample) per step; curved and phased arrays, angular, 1/64 degree per
       step
   * - 0
     - 21:10
     - Depth: output samples per beam before decimation, 1 to 4,095, less
       at an output decimation above 1 (see Configuration check)
   * - 0
     - 23:22
     - Pulse pattern select
   * - 1
     - 15:0
     - Pulse repetition interval, rounds (64 core cycles)
   * - 1
     - 24:16
     - Transmit angle for plane and diverging firings, signed, 1/4 degree

Firing table
~~~~~~~~~~~~

1,024 entries of one word at 0x1000 + 4f. Writes must set all four strobes;
a partial-strobe write completes with ``apb_pslverr`` and has no effect.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 1:0
     - Transmit mode: 0 focused, 1 plane, 2 diverging (3 is invalid)
   * - 5:2
     - Scan-table index
   * - 15:6
     - Origin, signed: linear and phased arrays, lateral position in units of
       2 RF samples (256 fine units); curved arrays, angle on the arc in
       units of 1/8 degree
   * - 24:16
     - Receive angle, signed, 1/4 degree; for focused firings also the
       transmit angle
   * - 31:25
     - Focus, unsigned: focused firings, focal range from the origin;
       diverging firings, distance of the virtual source behind the origin;
       units of 64 RF samples

Structure
~~~~~~~~~

``jbf_regs`` decodes the APB transfers and holds the control and status
registers. The firing table sits in ``jbf_regs_fire``, and the scan registers
in ``jbf_regs_scan``, which only joins the submodules below. Each submodule
holds the shadow and active copies of its tables, their write decode and their
read select. A read word passes from the shadow flops to ``apb_prdata`` with no
register in between. A write merges its byte strobes with that word inside the
submodule, so the write path stays within it. Every active copy is driven
straight from flops.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Contents
   * - ``jbf_regs_setting``
     - 1
     - Scalar scan registers and pulse patterns
   * - ``jbf_regs_table``
     - 1
     - Scan table
   * - ``jbf_regs_channel``
     - 1
     - Channel map and dead mask
   * - ``jbf_regs_gain``
     - 1
     - Gain trim
   * - ``jbf_regs_position``
     - 4
     - ``ELEMENT_X`` or ``ELEMENT_Z`` of elements 0 to 63 or 64 to 127, all
       four with the same parameters
