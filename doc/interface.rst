Juterbog-BF interface specification
===================================

Juterbog-BF is a 128-channel receive and transmit beamformer. Eight front
ends each deliver sixteen 14-bit channels per frame on their own frame clock.
The block demodulates every channel to complex baseband, decimates it by
four, keeps the last 256 baseband samples of every channel in an echo ring,
and forms up to four receive beams per firing by dynamic focusing and
apodization. The beamformed lines leave on a 64-bit AXI4-Stream. An APB4
slave holds the configuration, the scan and firing tables, and the error
flags. The transmit beamformer drives 128 pulser control pairs.

This document specifies everything that is visible at the ports and in the
registers. You can build a reference model and a testbench from it. Numbers
that a model needs are given once, in the section that owns them.

.. contents::
   :local:
   :depth: 1


Ports
-----

Every port of ``jbf_top`` is listed below. ``L`` is the lane count (8 in the
full build, 2 in the layout build) and ``C`` the channel count per lane (16).

.. list-table::
   :header-rows: 1
   :widths: 24 8 16 14 38

   * - Port
     - Dir
     - Width
     - Clock
     - Meaning
   * - ``clk``
     - in
     - 1
     - core
     - Core clock, 600 MHz
   * - ``rst_n``
     - in
     - 1
     - async
     - Core reset, active low
   * - ``afe_frame_clk``
     - in
     - L
     - own
     - Frame clock of each front end, 37.5 MHz
   * - ``afe_rst_n``
     - in
     - L
     - async
     - Reset of each front end's domain, active low
   * - ``afe_frame_valid``
     - in
     - L
     - frame
     - A frame is present on this edge
   * - ``afe_frame_data``
     - in
     - L x C x 14
     - frame
     - Sixteen signed two's-complement samples; ``[lane][channel]``
   * - ``afe_frame_index``
     - in
     - L x 8
     - frame
     - Frame index, a timestamp common to all front ends, modulo 256
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - core
     - APB4 control
   * - ``apb_paddr``
     - in
     - 16
     - core
     - Byte address; bits 1:0 are ignored
   * - ``apb_pwdata``, ``apb_pstrb``, ``apb_pprot``
     - in
     - 32, 4, 3
     - core
     - APB4 write data and strobes; ``apb_pprot`` is ignored
   * - ``apb_prdata``, ``apb_pready``, ``apb_pslverr``
     - out
     - 32, 1, 1
     - core
     - APB4 response
   * - ``axis_tdata``
     - out
     - 64
     - core
     - Line packet beats
   * - ``axis_tvalid``, ``axis_tlast``
     - out
     - 1 each
     - core
     - AXI4-Stream; ``axis_tlast`` marks the trailer
   * - ``axis_tuser``
     - out
     - 2
     - core
     - Beat kind: 00 sample, 01 header, 10 trailer
   * - ``axis_tready``
     - in
     - 1
     - core
     - Backpressure from the application processor
   * - ``tx_pulse_p``, ``tx_pulse_n``
     - out
     - 128 each
     - core
     - Pulser control pair of each element, indexed by element
   * - ``trig_in``
     - in
     - 1
     - async
     - External firing trigger, rising edge, synchronized inside
   * - ``irq``
     - out
     - 1
     - core
     - Level interrupt: any sticky error flag whose enable bit is set

Each front end presents a frame on every rising edge of its frame clock with
``afe_frame_valid`` high. The frame index increments by one per frame and
wraps at 256. All front ends sample at the same instant for the same index,
so the index names an instant common to the whole array. The front ends may be
skewed by up to two frames relative to each other on arrival.


Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Contents
   * - core
     - ``clk``, 600 MHz
     - ``rst_n``
     - everything except the write side of each front-end FIFO
   * - front end i
     - ``afe_frame_clk[i]``, 37.5 MHz
     - ``afe_rst_n[i]``
     - write side of lane i's FIFO

The frame clocks are frequency-locked to ``clk``/16 with unknown and unequal
phase. Every reset is asserted asynchronously and released synchronously in
its own domain, two clock edges after the pin rises. The only crossings are
the eight front-end FIFOs, each FIFO's reset handshake, and ``trig_in``.

Core reset
  Every unit returns to idle and every pipeline is cleared. ``tx_pulse_p``
  and ``tx_pulse_n`` are low from the assertion of ``rst_n`` onwards.
  ``axis_tvalid`` is low and ``apb_pready`` is low while the core is in reset.
  All registers, including the shadow registers and sticky flags, return to
  their reset values. The firing table contents are undefined after a core
  reset and must be written again. Every front-end FIFO is reset as a whole,
  and frames are discarded until the core is out of reset and alignment has
  been acquired again. A line in flight is lost without a packet.

Front-end reset
  A reset of front end i alone empties lane i's FIFO. The core side of that
  FIFO is held in reset until the front-end side confirms, so the FIFO never
  restarts with a pointer from before the reset. While it is down the lane is
  treated as lost: it contributes zero frames and raises its lost flag. It
  rejoins when its frames come back inside the index window (see Receive
  front). A front-end reset never resets anything in the core domain.

FIFO reset handshake
  Each FIFO is reset as a whole whenever either of its domains is in reset.
  The reset of each side is synchronized into the other side, which clears its
  own pointer and its copy of the far pointer. The write side accepts no frame
  until the core side has left reset, and the core side reads nothing until
  the write side has left reset.

No port accepts a transfer while the logic behind it is in reset. A frame
presented while lane i's FIFO is in reset is discarded. An APB transfer during
core reset is not completed (``apb_pready`` stays low). The first APB access
after the core reset ends completes normally.


Round schedule
--------------

The receive path runs a fixed schedule with no stalls. A slot is 16 core
cycles and carries one aligned frame. In cycle c of a slot every lane
processes channel c. A round is four slots, 64 cycles, and produces one output
sample for every beam. Slot s of a round belongs to beam s. With fewer than
four beams per firing the remaining slots are idle.

A free-running round counter starts at zero when alignment is acquired and
restarts at every acquisition. Firings start on round boundaries. The round in
which a line is fired is round 0 of that line. In round r the line delivers
output sample n = r - L, where L is the line's read lag (see Geometry). The
line ends after round L + depth - 1.

The demodulator decimates each channel by four with a per-channel phase
stagger. Channel c completes one baseband sample per round, from the frame of
slot (c mod 4), and writes it into the echo ring between 26 and 86 cycles
after the round starts, so partly in the next round. Baseband sample k of a
line is the one completed in round k of that line. Its content is defined in
Demodulation.


Receive front
-------------

Each lane has a FIFO of 8 frames. An entry holds the 16 samples and the frame
index.

Acquisition
  Acquisition starts when the core leaves reset, on the ``REACQUIRE``
  command, and when every enabled lane is lost at once. The block waits until
  every enabled lane presents a frame. A lane that presents nothing for 64
  frame periods (1,024 core cycles) is left out, raises its ``LANE_SILENT``
  flag and is treated as lost. Frames are then dropped until the heads of all
  remaining lanes carry the same index k, and the cadence starts with two
  frames of slack: the first release takes place two frame periods later and
  releases index k. Every acquisition increments ``ACQ_COUNT``, sets
  ``STATUS.ACQUIRED`` and raises the ``ACQUIRED`` sticky flag, because the
  firing-to-sample latency can differ by one core cycle after a
  re-acquisition (see Limits).

Steady state
  One frame per lane is released every 16 core cycles. Each release expects
  index k+1 after k. For each lane, with d the index at its FIFO head minus
  the expected index, modulo 256 and read as a signed number:

  * d = 0: the frame is released.
  * -8 <= d < 0 (slip, behind): the head frames are dropped until the head
    matches or the FIFO is empty. The lane delivers the matching frame if
    one is found, else a zero frame. ``LANE_ERR.SLIP`` is raised.
  * 0 < d <= 8, or the FIFO is empty (missing): the lane delivers a zero
    frame and keeps its head. ``LANE_ERR.MISSING`` is raised.
  * Otherwise the lane is lost. It delivers zero frames, raises
    ``LANE_ERR.LOST`` and drops frames whose index is outside the window.
    When its head comes back inside -8 <= d <= 8 while no line is in flight,
    the lane rejoins at the next release.

  A frame that arrives while the FIFO is full is discarded and raises
  ``LANE_ERR.OVERFLOW``. Every lane event also marks the line in flight (the
  trailer's lane-event flag). A lane that is not enabled in ``LANE_EN``
  delivers zero frames and raises nothing.

Channel map and dead elements
  Data is never permuted. The channel map gives, for each lane-channel slot
  (lane x 16 + channel), the array element it carries. The dead-element
  mask is indexed by element. A dead element's samples are replaced by zero
  before demodulation, its apodization weight is treated as dead (see
  Apodization), and it never fires.


.. include:: spec/demod.rst

.. include:: spec/echo.rst

.. include:: spec/geometry.rst

.. include:: spec/apod.rst

.. include:: spec/beamform.rst

.. include:: spec/post.rst


Output stream
-------------

Each fired line produces exactly one packet on the AXI4-Stream, or, if its
header finds no room, is counted as dropped. A packet is a header beat, the
sample beats and a trailer beat. ``axis_tuser`` is 01 on the header, 10 on the
trailer and 00 on sample beats. ``axis_tlast`` is high on the trailer only.

Header beat:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - Frame index (counts frames since the core reset, wraps)
   * - 25:16
     - Firing index within the frame
   * - 37:26
     - First beam: the frame-wide line number of beam 0 (sum of the beam
       counts of the frame's earlier firings)
   * - 40:38
     - Beam count, 1 to 4
   * - 52:41
     - Samples per beam, ``depth >> decim_log2``
   * - 60:53
     - Lines dropped whole since the previous header, saturating at 255
   * - 63:61
     - Zero

Sample beats carry the complex output samples in beam-interleaved order:
sample 0 of beams 0 to B-1, then sample 1, and so on. Each beat holds two
samples, the earlier one in bits 31:0. A sample is I in bits 15:0 and Q in bits
31:16 of its half, both signed. If the number of samples is odd the last beat's
upper half is zero.

Trailer beat:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - Complex samples sent in this packet
   * - 16
     - Truncated: samples were dropped for lack of room
   * - 17
     - Aborted: the line was closed by an abort
   * - 18
     - Lane event: a slip, missing frame, lost lane or FIFO overflow occurred
       while the line was open
   * - 19
     - Out of window: a weighted pair read an overwritten or unwritten
       sample
   * - 20
     - Saturated: the output gain saturated a sample
   * - 21
     - Acquired: alignment was acquired while the line was open
   * - 31:22
     - Zero
   * - 47:32
     - Frame index
   * - 57:48
     - Firing index
   * - 63:58
     - Zero

A line is open at ``jbf_out`` from its fire event until its end or abort
marker has been processed. Flags raised while a line is open belong to that
line. Two lines can be open at once, because a line can be fired while the
previous one drains. A lane, out-of-window or acquisition event then marks
both, while a saturation marks only the line of its sample. A line with no
output samples (``depth >> decim_log2`` = 0) closes right after its header, so
its packet is a header and a trailer with a count of 0. An abort marker that
arrives with no line fired is ignored.

The output FIFO holds 32 beats and always keeps one entry free for the
trailer of the open packet. A header waits for two free entries until the
line's first sample or marker arrives. If two entries are still not free at
that point, the line is dropped whole, ``DROP_COUNT`` increments, the
``DROPPED`` sticky flag is raised, and the next header reports the count. A
sample beat is tested when it is complete and is written only if two entries
are free. Otherwise both of its samples and the rest of the line's samples are
dropped, the trailer reports the truncation and the
number of samples actually sent, ``TRUNC_COUNT`` increments once per line and
the ``TRUNCATED`` sticky flag is raised. Line start and line end travel
in-band with the samples, so a packet closes only when its own last sample or
its abort marker arrives. If a line is aborted before its first sample, its
packet is a header and an aborted trailer with no samples.

``axis_tvalid`` never falls before a transfer, and ``axis_tdata``,
``axis_tuser`` and ``axis_tlast`` are stable while ``axis_tvalid`` is high and
``axis_tready`` is low.


.. include:: spec/transmit.rst

.. include:: spec/control.rst

.. include:: spec/registers.rst


Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
     - Record
   * - FIFO overflow, missing frame, slip
     - zero frame for that lane this slot, realign
     - ``LANE_ERR`` bit, ``ERR.LANE``, line marked
   * - Lane lost, or silent at acquisition
     - zero frames until it rejoins
     - ``LANE_ERR.LOST`` or ``LANE_SILENT``, ``ERR.LANE`` or ``ERR.SILENT``,
       line marked
   * - Acquisition
     - cadence restarts, a line in flight is aborted
     - ``ERR.ACQUIRED``, ``ACQ_COUNT``, trailer flag
   * - Window sample of a weighted pair overwritten or not yet written
     - tap reads zero, the pair leaves the live weight sum
     - ``OOW_COUNT``, ``ERR.OUT_OF_WINDOW``, line marked
   * - Output FIFO full
     - rest of the line dropped, trailer sent
     - trailer flag, ``TRUNC_COUNT``, ``ERR.TRUNCATED``
   * - No room for a header
     - line dropped whole
     - ``DROP_COUNT``, next header, ``ERR.DROPPED``
   * - PRI shorter than the line, or trigger before the line is done
     - firing waits
     - ``ERR.PRI_STRETCH`` or ``ERR.TRIGGER_EARLY``
   * - Abort
     - line closed, list restarts at entry 0 of the next frame
     - trailer flag
   * - Unmapped APB address, partial-strobe table write
     - no effect
     - ``apb_pslverr``
   * - Invalid configuration at frame start
     - frame not started, scan stops
     - ``ERR.CONFIG_INVALID``
   * - Output gain saturation
     - sample clipped
     - ``ERR.SATURATED``, trailer flag

Sticky flags are write-one-to-clear. ``irq`` is high while any flag in ``ERR``
is set whose bit in ``IRQ_EN`` is set.


Shared resources
----------------

Several requests can meet on one resource. Their outcome is fixed as follows.

Firing-table macros
  The sequencer's reads have priority over the copy-back after a swap. An APB
  access to the firing table waits (``apb_pready`` low) while the copy-back
  runs. Otherwise an APB access and the sequencer use different banks and
  never meet.

Echo macros
  A baseband write and a window read always meet in the same residue bank but
  never in the same macro, by the schedule. No arbitration exists or is
  needed.

Square-root unit
  Per-round beam requests have priority over line-start loads, which have
  priority over transmit requests. A result whose generation differs from the
  current one (an abort happened since the request) is discarded.

Swap against abort
  An abort ends the frame. A pending swap is applied at that frame boundary,
  after the abort marker has been consumed by ``jbf_out``.

Two swap requests in one frame
  They make one swap.


Limits
------

.. list-table::
   :header-rows: 1

   * - Limit
     - Value
   * - Spread of in-aperture delays within one output sample of one beam
     - 250 baseband samples, about 41 mm of path (251 window positions, see
       Echo ring)
   * - Front-end skew on arrival
     - 2 frames
   * - Frame-index window for slip and missing decisions
     - +-8 frames (the FIFO depth)
   * - Minimum read lag
     - given in Geometry
   * - Firing-to-sample latency after a re-acquisition
     - known to one core cycle; recalibrate ``SYS_OFFSET`` after every
       acquisition
   * - Lines per frame
     - 1,024 firings
   * - Depth
     - 4,095 baseband samples (30 cm needs 3,653)
