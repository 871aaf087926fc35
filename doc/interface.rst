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
The formal build, with two lanes of two channels and two beams, serves the
proofs of the receive front and the echo ring. No line may be fired in it,
because its round of 8 cycles is shorter than the delay unit and ``jbf_post``
need. A line fired there writes its header and never ends.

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

Inside ``jbf_top`` the active configuration (``cfg_t``) from ``jbf_regs`` is
not routed whole. Each unit receives its own view (``seq_cfg_t``, ``tx_cfg_t``,
``afe_cfg_t``, ``demod_cfg_t``, ``delay_cfg_t``, ``apod_cfg_t``, ``post_cfg_t``
and ``out_cfg_t``), a packed struct of the ``cfg_t`` fields that unit reads,
under the same field names.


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

The frame clocks are frequency-locked to ``clk``/C (``clk``/16, or ``clk``/2
in the formal build) with unknown and unequal phase. Every reset is asserted
asynchronously and released synchronously in its own domain, two clock edges
after the pin rises. The only crossings are the eight front-end FIFOs, each
FIFO's reset handshake, and ``trig_in``.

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
  FIFO enters reset on a core clock edge and is held in reset until the
  front-end side confirms, so the FIFO never restarts with a pointer from
  before the reset. While it is down the lane is treated as lost: it
  contributes zero frames and raises its lost flag. It rejoins when its frames
  come back inside the index window (see Receive front). The core side of
  lane i's FIFO is the only part of the core domain that a front-end reset
  resets, and it does so on a core clock edge, never between two. Until its
  FIFO is down (from the second core clock edge after ``afe_rst_n[i]``
  falls, or the third where that synchronizer resolves late), lane i can also
  raise ``SLIP``, ``MISSING`` or ``OVERFLOW`` events that no frame caused,
  because the write side's pointer and refused-frame count clear at once.

FIFO reset handshake
  Each FIFO is reset as a whole whenever either of its domains is in reset.
  A core reset clears both sides at once. A front-end reset clears the write
  side at once and reaches the core side through a synchronizer on ``clk``.
  Each side clears its own pointer and its copy of the far pointer. The write
  side accepts no frame until the core side has left reset, and the core side
  reads nothing until the write side has left reset.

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
baseband sample n = r - L, where L is the line's read lag (see Geometry). A
line runs for N = ``depth`` + 15 (D - 1) samples per beam, with D the output
decimation, so that the post filter can centre its last output (see Geometry
and Post filter). The line ends after round L + N - 1.

The demodulator decimates each channel by four with a per-channel phase
stagger. Channel c completes one baseband sample per round, from the frame of
slot (c mod 4), and writes it into the echo ring between 26 and 86 cycles
after the round starts, so partly in the next round. Baseband sample k of a
line is the one completed in round k of that line. Its content is defined in
Demodulation.


Receive front
-------------

Each lane has an asynchronous FIFO of 8 frames (16 in a build with fewer than
16 channels, where the clock crossing takes a larger share of the slot). An
entry holds the 16 samples and the frame index. Once alignment is acquired,
the receive front releases one frame per lane in every slot, expecting index
k+1 after k, and presents channel c of that frame in cycle c of the slot.

Acquisition
  Acquisition starts when the core leaves reset, on the ``REACQUIRE``
  command, and when every enabled lane is lost at once. It takes the lanes
  enabled in ``LANE_EN`` at its start. The block waits until every enabled
  lane presents a frame. Meanwhile each lane keeps only its newest frame, so
  that old frames in a FIFO do not count toward the slack. A lane that
  presents nothing for 64 frame periods (1,024 core cycles) is left out,
  raises its ``LANE_SILENT`` flag and is treated as lost. Frames are then
  dropped until the heads of all remaining lanes carry the same index k. A
  lane whose index does not come to agree with the others within about five
  frame periods is also left out with its ``LANE_SILENT`` flag, provided at
  least half of the remaining lanes agree (see the search timeout below). A
  left-out lane is treated as lost and joins later by the rejoin rule below.
  The cadence starts with two frames of slack: the first release takes place
  two frame periods later and releases index k. Every acquisition increments
  ``ACQ_COUNT``, sets ``STATUS.ACQUIRED`` and raises the ``ACQUIRED`` sticky
  flag when it completes, with ``event.acquired`` (the first sample of round
  0). You are told of each one because the firing-to-sample latency can
  differ by one core cycle after a re-acquisition (see Limits).

Steady state
  One frame per lane is released every 16 core cycles. For each lane, with d
  the index at its FIFO head minus the expected index, modulo 256 and read as
  a signed number, the release is decided as follows.

  .. list-table::
     :header-rows: 1
     :widths: 30 35 35

     * - Head
       - Lane delivers
       - Event
     * - d = 0
       - the head frame
       - none
     * - d from -8 to -1 (behind)
       - a zero frame, the head is dropped
       - ``SLIP``
     * - d from 1 to 8 (ahead), or FIFO empty
       - a zero frame, the head is kept
       - ``MISSING``
     * - any other d, or FIFO in reset
       - zero frames from now on
       - ``LOST``

  Between releases, a frame that reaches the head of an up lane's FIFO with
  d from -8 to -1 is dropped at once, one frame per core cycle. The next
  release then raises ``SLIP`` instead of ``MISSING`` or no event, whatever
  it delivers, unless the lane is lost. In a normal stream the frame behind a
  dropped one matches, so a slipped lane usually delivers the right frame. A
  lane that is lost at a release also drops its head if the head is outside
  the window.

  A lost lane delivers zero frames and raises no ``SLIP``, ``MISSING`` or
  ``LOST`` event. Between releases it drops every head that is behind the
  expected index or more than 8 ahead of it, and keeps a head from d = 0 to
  8. A head that is ahead waits until the expected index reaches it, so a
  lane rejoins without ``MISSING`` events even though its first frames after
  a front-end reset are ahead of the cadence by the slack. A lane whose front
  end is in reset is lost at the first release decided once its FIFO is down.

Rejoin
  A lost lane rejoins only after a run of frames in sequence, so that a lane
  whose index is stuck, or that sends garbage indices, never delivers a frame.
  The lane counts a run of releases. A release counts toward the run when the
  lane's head has d = 0 at it, and that head is then dropped without being
  delivered. The run restarts at zero at a release at which the head has any
  other d or the FIFO is empty, whenever the lane drops a head between
  releases, whenever its FIFO is in reset, and when the lane becomes lost.
  The lane rejoins at a release at which its head has d = 0, the run already
  counts 3 releases and ``seq_afe_idle_q`` was high in the previous cycle (no
  line in flight). It delivers that head with no event, so the frames k,
  k + 1, k + 2 are dropped and frame k + 3 is the first one delivered, in
  four consecutive slots. While a line is in flight the run stops at 3 and
  the lane goes on dropping each in-sequence head until the first release
  with ``seq_afe_idle_q`` high.

  Until it rejoins, the lane's bit in ``STATUS.LANE_UP`` is low, its samples
  are zero with ``sample.zeroed`` high, and it raises no ``SLIP``,
  ``MISSING`` or ``LOST`` event and marks no line. Frames that its FIFO
  refuses are still counted in ``LANE_ERR.OVERFLOW``. ``LANE_ERR.LOST`` was
  set once, at the release that lost the lane, and stays set until software
  clears it. ``lane_up`` rises with the first sample of the slot that
  delivers the rejoining frame.

  A frame that arrives while the FIFO is full is discarded and raises
  ``LANE_ERR.OVERFLOW`` on every enabled lane, up or not, also during an
  acquisition (see the acquisition steps below). Once the cadence runs, with
  two frames of skew between front ends plus any phase difference of less
  than a frame, no frame is refused.

  Every ``SLIP``, ``MISSING`` and ``LOST`` event marks the line in flight
  (the trailer's lane-event flag), and so does an overflow of a lane that is
  up. An overflow of a lane that is not up marks no line, because such a lane
  delivers only zero frames and its state already shows in
  ``STATUS.LANE_UP``. For example, a lost lane whose index is stuck keeps
  heads from d = 0 to 8 until its FIFO is full and then refuses a frame at
  each index wrap. Each refused frame raises ``LANE_ERR.OVERFLOW``,
  ``ERR.LANE`` and the interrupt, but no trailer carries the lane-event flag
  for it. ``event.mark`` below gives the exact rule.

  A lane that is not enabled in ``LANE_EN`` delivers zero frames, drops every
  frame it receives and raises nothing. If no enabled lane is up after a release, a
  new acquisition starts.

Channel map and dead elements
  Data is never permuted. The channel map gives, for each lane-channel slot
  (lane x 16 + channel), the array element it carries. The dead-element mask
  is indexed by element. A dead element's samples are replaced by zero before
  demodulation, its apodization weight is treated as dead (see Apodization),
  and it never fires. The map and mask are read on every sample, so a change
  takes effect within three core cycles. They change only at a frame
  boundary, when a swap is applied.

Outputs of the receive front
  Every output is registered. In cycle c of each slot, lane l's sample is
  channel c of the frame released for that slot, and ``afe_all_sched_q`` is
  aligned with it.

  .. list-table::
     :header-rows: 1
     :widths: 30 70

     * - Field
       - Value
     * - ``sched.run``
       - High from the first sample of the first slot of an acquisition
         until the next acquisition starts or the core is reset
     * - ``sched.cycle``
       - Slot x 16 + c, from 0 to 63, and zero while ``run`` is low
     * - ``sched.round``
       - Round number, 16 bits, from zero at each acquisition, wrapping, and
         zero while ``run`` is low
     * - ``sample.valid``
       - Equal to ``sched.run``
     * - ``sample.channel``
       - c while valid, else zero
     * - ``sample.zeroed``
       - High while valid if the lane delivered a zero frame for the slot, or
         if the element ``channel_map[l x 16 + c]`` is dead
     * - ``sample.sample``
       - The 14-bit sample, or zero if ``zeroed`` is high or ``valid`` is
         low
     * - ``event.slip``, ``.missing``, ``.lost``
       - One-cycle pulse with the first sample (c = 0) of the slot that the
         release decided
     * - ``event.acquired``
       - One-cycle pulse with the first sample of round 0
     * - ``event.silent``
       - One-cycle pulse when a lane is left out
     * - ``event.overflow``
       - One-cycle pulse for each refused frame (see also Front-end reset)
     * - ``event.mark``
       - One-cycle pulse for the lane with each of its ``slip``, ``missing``
         and ``lost`` pulses, and with its ``overflow`` pulse if its
         ``lane_up`` bit was high in the previous cycle. This is the lane
         event that marks the line in flight
     * - ``lane_up``
       - Lane delivering aligned frames. It changes with the first sample of
         the slot whose release changed it

Timing of the receive front
  The following numbers let you reproduce every output cycle by cycle. Cycle
  n is the core clock period that starts at core clock edge n, and an input
  "in cycle n" is the value sampled at edge n+1. C is the slot length (16, or
  2 in the formal build). The core reset counts as high from the cycle in
  which it is released, two core clock edges after ``rst_n`` rises.

  .. list-table::
     :header-rows: 1
     :widths: 55 45

     * - Step
       - Timing
     * - FIFO write side leaves reset
       - at the second frame clock edge after ``afe_rst_n[i]`` and the core
         reset are both high
     * - FIFO core side leaves reset
       - at the second core clock edge after the core reset is high or the
         fourth after ``afe_rst_n[i]`` is high, whichever is later
     * - Write side accepts frames
       - from the third frame clock edge after both sides have left reset
     * - Core side reports the FIFO up
       - from the second core clock edge after the write side has left reset
     * - Core reset asserted
       - both sides cleared at once, FIFO down
     * - ``afe_rst_n[i]`` asserted
       - write side cleared at once. The core side keeps its state until the
         second core clock edge after ``afe_rst_n[i]`` falls, and is cleared,
         with the FIFO down, from that edge. A pulse of any width is taken
     * - Frame written on a frame clock edge
       - at the head of the FIFO from the second core clock edge after it
     * - Write side's view of the read position
       - as it was 2 frame clock edges earlier. The FIFO looks full when as
         many frames as it holds are outstanding by that view
     * - Refused frame to ``event.overflow``
       - in the cycle that starts at the sixth core clock edge after the
         frame clock edge, or in the cycle after the lane's previous
         ``event.overflow`` pulse if that is later. The refused frames cross
         to the core side as a count, so every refused frame gives its own
         pulse, even when several arrive within a few core cycles
     * - First acquisition after the core reset
       - starts in cycle 0, the first cycle after the reset is released. The
         wait begins in cycle 1
     * - ``REACQUIRE`` in cycle n, the cycle after the ``CMD`` write
         completes
       - every lane is down from cycle n+1, so a release decided in cycle n+1
         delivers zero frames and raises no event, while a slot already
         being presented keeps its frame. During a wait or search, cycle n+1
         applies none of the acquisition rules: no lane drops a frame, T does
         not move, no match is taken, no lane is left out and no
         ``event.silent`` follows, even if it is a timeout cycle. The wait
         begins in cycle n+2, with ``LANE_EN`` as in cycle n+1, ``lane_up``
         falls in cycle n+4 and ``run`` in cycle n+5
     * - Timeout
       - in the 64C-th cycle of the wait and search, counted from the first
         wait cycle of the acquisition, and again every 64C cycles until the
         match. The count does not restart when a search returns to the
         wait. ``event.silent`` follows three cycles later
     * - Search timeout
       - in the (4C + 16)-th cycle of the search, counted from the first
         search cycle, and again every 4C + 16 cycles until the match.
         ``event.silent`` follows three cycles later
     * - Release decision for slot s
       - cycle D. The first decision is 2C cycles after the match cycle
     * - Samples of the slot
       - channel c in cycle D+3+c, events and ``lane_up`` in cycle D+3. At
         an acquisition ``lane_up`` rises with the first sample of round 0
     * - Channel map, dead mask
       - sampled at edges D+2+c and D+3+c
     * - All lanes lost at decision D
       - the lanes go on dropping frames as lost lanes in cycle D+1, the wait
         begins in cycle D+2 and ``run`` falls in cycle D+5

  The acquisition proceeds in steps, one rule per core cycle.

  #. Wait. A lane drops its head in every cycle in which it holds more than
     one frame. It has presented once it has held a frame during this
     acquisition, and a FIFO going into reset clears this. The wait ends, and
     the search begins in the next cycle, when every lane still taking part
     has presented and has held at most one frame in some cycle of the wait.
  #. Search. A target index T is kept. In every cycle of the acquisition,
     the wait included, each lane registers its head index, as the head
     stands before that cycle's drop, and whether the head is ahead of T by 1
     to 8 frames (any head counts while T is not set) or equal to it. In a
     cycle in which T did not change in the previous cycle, T takes the
     registered head of the first lane that is ahead, counting upwards from
     lane F and wrapping. F is zero at the start of every acquisition. A
     lane drops its head in every cycle in which the head is behind T. The
     comparisons are of the 8-bit difference read as a signed number. A head
     more than 8 frames ahead of T neither moves T nor is dropped.
  #. Match. The match cycle is a search cycle in which T is set, T did not
     change in the previous cycle, and every lane's registered head equals T.
     The expected index becomes T.
  #. Timeout. A lane that has not presented by a timeout cycle is left out.
     It no longer holds the wait, so the wait can end in the timeout cycle
     itself. If no lane has presented, a new acquisition starts at once, and
     in that cycle no lane taking part drops a frame, while lost and disabled
     lanes drop as before. Otherwise the wait or search rules apply in the
     timeout cycle as in any other cycle.
  #. Search timeout. In a search timeout cycle that is not a match cycle, if
     at least one lane's registered head equals T and these lanes are at
     least half of the lanes still taking part, every other lane is left out.
     Otherwise F advances by one, wrapping at the lane count, in case T came
     from the lane with the wrong index. In both cases T is cleared and the
     acquisition returns to the wait in the next cycle, and every lane still
     taking part must again get down to one frame, so that the cadence does
     not start from the old frames that the lanes held at T. In the search
     timeout cycle itself the search rules still apply to the drops (a head
     behind T is dropped), but T does not move, and a match in that cycle
     takes precedence over the timeout. The time of 4C + 16 cycles covers
     two frames of skew between front ends with margin.
  #. Left-out lanes. Up to and including the match cycle, a lane that has
     been left out drops its head in every cycle, so its FIFO keeps no frame
     for longer than a cycle. From the next cycle it follows the rules of a
     lost lane and keeps a head from d = 0 to 8.

  A FIFO can refuse a frame during an acquisition. A lane that holds its head
  at T, or more than 8 frames ahead of it, keeps every frame it receives
  during a search of up to 4C + 16 cycles. The drops that follow in the next
  wait, or when the lane is left out, reach the write side only two frame
  clock edges later (see the timing table), so the next frame can find the
  FIFO full. Such a frame is refused like any other. It gives its own
  ``event.overflow`` pulse and sets ``LANE_ERR.OVERFLOW`` for the lane and
  ``ERR.LANE``, and it raises ``irq`` if the ``LANE`` bit of ``IRQ_EN`` is
  set. Whether it marks a line follows the ``event.mark`` rule, which needs
  the lane's ``lane_up`` bit high in the cycle before the pulse. Every
  ``lane_up`` bit is low during an acquisition until the first sample of round
  0 (from cycle n+4 after a ``REACQUIRE`` in cycle n), so an overflow pulse
  from cycle n+5 up to and including that sample marks no line. A refusal
  neither leaves a lane out nor loses it.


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
   * - 61
     - Wide: the packet's samples are in the wide format
   * - 63:62
     - Zero

Sample beats carry the complex output samples in beam-interleaved order:
sample 0 of beams 0 to B-1, then sample 1, and so on. The line's sample format
is ``POST.WIDE`` as it was when the line was fired (see Post filter and gain,
Output gain), and the header and trailer both report it.

.. list-table::
   :header-rows: 1

   * - Format
     - Samples per beat
     - Layout of a beat
   * - 16-bit (``WIDE`` = 0)
     - 2
     - The earlier sample in bits 31:0, the later in bits 63:32. A sample is I
       in bits 15:0 and Q in bits 31:16 of its half, both signed. If the
       number of samples is odd the last beat's upper half is zero.
   * - Wide (``WIDE`` = 1)
     - 1
     - I in bits 31:0 and Q in bits 63:32, both signed, in units of 2^-16
       of the 16-bit format's LSB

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
     - Lane event: a slip, missing frame, lost lane or FIFO overflow of a
       lane that was up occurred while the line was open (see Receive front,
       Rejoin)
   * - 19
     - Out of window: a weighted pair read an overwritten or unwritten
       sample
   * - 20
     - Saturated: the output gain saturated a sample
   * - 21
     - Acquired: alignment was acquired while the line was open
   * - 22
     - Lag range: the line does not fit the echo ring (see Geometry, Read
       lag and line timing)
   * - 23
     - Clipped: a stage of the demodulator clamped a value while the line was
       open (see Demodulation, Clamps)
   * - 24
     - Wide: the packet's samples are in the wide format
   * - 31:25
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
previous one drains. A lane, acquisition or clamp event then marks both, and a
saturation marks only the line of its sample. An out-of-window event marks
only the line whose pair missed. While two lines are open it marks the older
one if the younger was fired less than 512 cycles before, and the younger one
otherwise, because the previous line's last pairs reach the ring within two
rounds of the next fire and a line's first pairs no earlier than 15 rounds
after its own fire. With one line open, an event that arrives less than 512
cycles after that line's fire comes from a line that has ended, so it marks no
line (``OOW_COUNT`` still counts it). A lag-range report of the line-start
setup marks the line that was fired last. A line with no
output samples (``depth >> decim_log2`` = 0) closes right after its header, so
its packet is a header and a trailer with a count of 0. An abort marker that
arrives with no line fired is ignored.

The output FIFO holds 64 beats and always keeps one entry free for the
trailer of the open packet. A header waits for two free entries until the
line's first sample or marker arrives. If two entries are still not free at
that point, the line is dropped whole, ``DROP_COUNT`` increments, the
``DROPPED`` sticky flag is raised, and the next header reports the count. A
sample beat is tested when it is complete and is written only if two entries
are free. Otherwise the samples of that beat (two in the 16-bit format, one
in the wide format) and the rest of the line's samples are dropped, the trailer reports the truncation and the
number of samples actually sent, ``TRUNC_COUNT`` increments once per line and
the ``TRUNCATED`` sticky flag is raised. Line start and line end travel
in-band with the samples, so a packet closes only when its own last sample or
its abort marker arrives. If a line is aborted before its first sample, its
packet is a header and an aborted trailer with no samples.

With ``axis_tready`` held low, an open packet whose header is already queued
can queue 62 sample beats before the first one is refused: 124 samples in the
16-bit format and 62 in the wide format. At four beams and decimation 1 one
sample arrives every 16 cycles, so a stall of up to about 1,980 cycles
(3.3 us) in the 16-bit format and 990 cycles (1.65 us) in the wide format
truncates nothing when the FIFO was empty at the fire.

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
     - line in flight closed and frame ended, the scan goes on (if ``RUN``
       is set) from entry 0 of the next frame
     - trailer flag of the line in flight, if there is one
   * - Unmapped APB address, partial-strobe firing-table write
     - no effect
     - ``apb_pslverr``
   * - Invalid configuration at frame start
     - frame not started, scan stops
     - ``ERR.CONFIG_INVALID``
   * - Output gain saturation
     - sample clipped
     - ``ERR.SATURATED``, trailer flag
   * - Demodulator clamp (gain trim, half-band or ring word)
     - value clamped
     - ``ERR.CLIPPED``, trailer flag of every open line
   * - Delay spread of a line past the echo ring
     - line runs, pairs outside the ring flagged
     - ``ERR.LAG_RANGE``, trailer flag

Sticky flags are write-one-to-clear. ``irq`` is a flop. It is high in a
cycle if and only if, in the cycle before, a flag in ``ERR`` was set whose bit
in ``IRQ_EN`` was set.


Shared resources
----------------

Several requests can meet on one resource. Their outcome is fixed as follows.

Firing-table macros
  The sequencer's reads have priority over the copy-back after a swap. An APB
  read or full-strobe write of the firing table waits (``apb_pready`` low)
  in the cycle in which a swap is applied and while the copy-back runs.
  Otherwise an APB access and the sequencer use different banks and never
  meet.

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
  after ``jbf_out`` has consumed the abort marker of the line in flight, if
  there was one.

Two swap requests in one frame
  They make one swap.


System offset
-------------

The receive delays count from the fire, and baseband sample k of a line
stands for RF frame 4k + (c mod 4) counted from the frame released in slot 0
of the fire round (see Demodulation). The block cannot know how long before
the fire the front ends sampled that frame, because the time includes the
front ends' own latency from sampling to the frame edge. ``SYS_OFFSET`` adds
it to every delay::

  SYS_OFFSET = 8 (f - s0) fine units

where f is the core cycle in which the line is fired and s0 the core cycle in
which the front ends sampled RF frame 0 of the line. The value holds while
alignment holds. An acquisition can move it by one core cycle (8 fine units),
because the frame clocks' phase against ``clk`` is resolved anew, so you must
calibrate after every acquisition (sticky flag ``ACQUIRED`` in ``ERR``):

1. Set ``SYS_OFFSET`` to 0 and ``POST`` to decimation 1, and fire one line
   with one beam at a point reflector of known range, r output samples along
   the beam.
2. Find the output sample p of the echo, as the power centroid of the 13
   output samples centred on the largest magnitude.
3. Set ``SYS_OFFSET`` to 512 (p - r), because one output sample is 512 fine
   units of round-trip delay.
4. Fire the same line again. The peak then lies within 0.1 output sample of
   r. Repeat step 3 once if it does not.

With a lone point reflector on the line, the calibrated value lies within 0.1
output sample (51.2 fine units) of 8 (f - s0). A parabola through the peak and its two neighbours is not enough
at decimation 1. The magnitude of a 2.5 MHz echo ripples by about 30% at half
the output rate, so the parabola follows an offset error with a gain well
below one and one correction stops about 100 fine units short.

The top-level tests ``tb/calibrate`` and ``tb/calibrate_linear_*`` and
``tb/calibrate_phased_*`` (0, +-20 and +-45 degrees) run this procedure, and
the testbench checks the result against the value that the receive-front
timing predicts.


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
     - 4,095 baseband samples at decimation 1 (30 cm needs 3,653), and
       4,095 - 15 (D - 1) at decimation D
