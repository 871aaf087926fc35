Post filter and gain
--------------------

``jbf_post`` takes the beamformed samples of every beam, decimates them to the
programmed output rate, applies the output gain and hands complex samples in
the line's format to ``jbf_out``. One datapath is shared by the four beams. Each beam has
its own filter state, which is cleared at the start of every line, so that a
line never depends on the line before it.

The decimation ``D`` is 2 to the power ``POST.decim_log2`` (1, 2, 4 or 8). It is
built from up to three half-band decimate-by-2 stages that use the HB2
coefficients of the demodulator (see Demodulation). ``POST.decim_log2``,
``POST.out_gain``, ``POST.WIDE`` and the depth and beam count of the line are
taken when the line is fired, so that each line is filtered and formatted with
its own settings. ``jbf_out`` takes ``POST.WIDE`` at the same fire event.

The unit is split into the submodules below for layout. Each submodule drives
its outputs from registers. The four beam instances are the same module with
the same parameters, and their beam number comes in on the ``beam_index``
port, so one layout serves all four.

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Contents
   * - ``jbf_post``
     - 1
     - Line queue, input decode and sample counts, job register, token pipe
   * - ``jbf_post_beam``
     - 4, one per beam
     - The three stage lines of one beam and its operand registers, which
       hold zero while another beam computes
   * - ``jbf_post_mac``
     - 1
     - Product count, coefficient select, merge of the beam operands,
       pre-add, multiply, accumulate and result register
   * - ``jbf_post_gain``
     - 1
     - Output gain, rounding and saturation

Number formats
~~~~~~~~~~~~~~

All values are two's complement unless marked unsigned. "LSB" means one least
significant bit of the 16-bit output.

.. list-table::
   :header-rows: 1

   * - Value
     - Bits
     - Fraction bits
     - Unit
   * - Input I and Q from the beamformer
     - 32
     - 16
     - output LSB
   * - Filter data (``u`` and ``v`` below)
     - 30
     - 12
     - output LSB
   * - HB2 coefficient ``h[k]``
     - 16
     - 15
     - 
   * - ``POST.out_gain``, unsigned
     - 16
     - 8
     - 
   * - Output I and Q, 16-bit format
     - 16
     - 0
     - output LSB
   * - Output I and Q, wide format
     - 32
     - 16
     - output LSB

Filter
~~~~~~

The samples of one beam in one line are numbered ``n`` = 0 to ``N_run`` - 1 in
the order they arrive, with ``n`` = 0 on the sample marked ``sample_first``.
Each input component ``x[n]`` is first rounded to the filter format::

  u0[n] = floor((x[n] + 2^3) / 2^4)

A half-band stage turns a sequence ``u`` into a sequence at half the rate,
with output ``i`` centred on input ``2i``::

  v[i] = floor((sum over k of h[k] * u[2i + 15 - k] + 2^14) / 2^15)

The sum runs over the ``N`` = 31 taps of HB2 (``k`` = 0 to 30) and rounds half
up. Samples before the start of the line are zero in every stage (``u[n]`` = 0
for ``n`` < 0), and ``v[i]`` is formed for ``i`` >= 0 only. I and Q are
filtered separately with the same coefficients.

The filter has no clamp. Its range is four times the input range, which covers
the product of the three stage gains (the sum of ``|h[k]|`` is 1.49 times
2^15, and 1.49 cubed is 3.33). The largest value that any input can produce is
1.63 times the input range, after three stages.

The stages form a cascade, ``u1`` = stage(``u0``), ``u2`` = stage(``u1``) and
``u3`` = stage(``u2``), and the filter output ``y`` is ``u`` with the index
``decim_log2``. With a decimation of 1 the filter is bypassed and ``y`` =
``u0``.

Output ``m`` is centred on input sample ``D * m``, so it belongs to the depth
of baseband sample ``D * m`` of the line. Because each stage looks 15 of its
input samples ahead, the last outputs need input samples beyond the
programmed ``depth``. A line therefore delivers ``N_run = depth + 15 (D - 1)``
samples per beam, which is 15, 45 and 105 samples more than ``depth`` at
decimation 2, 4 and 8, and ``N_run`` must not exceed 4,095. The first outputs
of a line contain the zeros before its first sample.

Output gain
~~~~~~~~~~~

Each component of ``y[m]`` is multiplied by the gain ``g`` (``POST.out_gain``),
rounded half away from zero and saturated. The 16-bit format rounds to the
output LSB::

  p = y[m] * g
  r = sign(p) * floor((|p| + 2^19) / 2^20)
  out = clamp(r, -32768, 32767)

The wide format keeps 16 fraction bits below the output LSB and saturates at
the same two values, -32,768 and 32,767 output LSB::

  r_wide = sign(p) * floor((|p| + 2^3) / 2^4)
  out_wide = clamp(r_wide, -32768 * 2^16, 32767 * 2^16)

The product ``p`` is exact, with 20 fraction bits, so the result depends only on
the rounding and the clamp. Both formats use the same gain, so software can
change the format without changing the gain. A sample is saturated when the
clamp of its own format changes it.

.. list-table::
   :header-rows: 1

   * - ``POST.out_gain``
     - Gain
   * - 0x0001
     - 1/256, the smallest
   * - 0x0100
     - 1.0, the reset value
   * - 0xFFFF
     - 255.996, the largest

At a gain of 1.0, one output LSB is 256 ring LSB (see Beamforming). Echoes
well below full scale use only a small part of the 16-bit output at this gain,
and the output rounding then limits their accuracy. You should raise the gain
until the strongest echo of interest comes close to full scale. Note that a
gain of 0 gives zero output.

``post_all_saturated_q`` is high with an output sample whose I or Q was
clamped in the line's format. ``post_out_sample_q.wide`` carries the line's
format with every token, and ``.i`` and ``.q`` hold the 16-bit value
sign-extended in the 16-bit format. It raises ``ERR.SATURATED`` and the trailer flag of the line.

Accuracy
~~~~~~~~

The filter keeps 12 fraction bits of the output LSB, so its own rounding is
far below the rounding of the output to 16 bits. The unit test
(``dv/unit/post``, ``post_accuracy_d0`` to ``d3``) filters band-limited noise
at an output level of about 3,000 LSB rms and unity gain, and compares the
output with the same cascade in double precision. It measures 80.2 to 80.8 dB
at every decimation, which is the error of the output rounding alone (0.29 LSB
rms). At a lower output level the SNR falls by the same number of decibels.

Output samples
~~~~~~~~~~~~~~

A line has ``M`` = ``depth >> decim_log2`` output samples per beam, ``m`` = 0 to
``M`` - 1. Output ``m`` of every beam is sent when input ``D * m + P`` of that
beam arrives, with ``P`` given below. Stage 1 runs on odd inputs, stage 2 on
the input after the stage 1 result it needs, and stage 3 on the next input
that no other stage uses. Outputs of a round leave in beam order, so
the output stream is interleaved by sample in the same way as the line packet.
``sample_first`` marks ``m`` = 0 and ``sample_last`` marks ``m`` = ``M`` - 1 of
each beam. Input samples after the last kept output are used by no output.

.. list-table::
   :header-rows: 1

   * - ``decim_log2``
     - Stage computed at input ``n``
     - Output sent at input ``n``
   * - 0
     - none
     - every ``n`` (``P`` = 0)
   * - 1
     - 1 when ``n`` is odd
     - ``n`` odd and ``n`` >= 15 (``P`` = 15)
   * - 2
     - 1 when ``n`` is odd, 2 when ``n`` mod 4 = 2
     - ``n`` mod 4 = 2 and ``n`` >= 46 (``P`` = 46)
   * - 3
     - 1 when ``n`` is odd, 2 when ``n`` mod 4 = 2, 3 when ``n`` mod 8 = 4
     - ``n`` mod 8 = 4 and ``n`` >= 108 (``P`` = 108)

Each input token computes at most one stage, so every token fits in the 16
cycles that the shared datapath has for it. The stage outputs ``v[i]`` are the
same as those of the formulas above. The schedule only decides when they are
computed.

Every token that ``jbf_post`` sends is one of the following kinds
(``out_sample_t.kind``).

.. list-table::
   :header-rows: 1

   * - Kind
     - Sent
   * - ``OutSample``
     - For each kept output sample
   * - ``OutAbort``
     - For each ``BeamAbort`` token, in order after the samples before it
   * - ``OutEnd``
     - On the last input of the last beam of a line with ``M`` = 0, because
       such a line has no sample to carry its end
   * - ``OutIdle``
     - Otherwise

An abort ends the line at once. The filter state of the aborted line is never
used again, because the next line starts from cleared state. The latency from
``sum_post_sample_q`` to ``post_out_sample_q`` is fixed at 21 cycles for every
kind. A line is matched to its fire event in order, and at most two fired lines
can wait for their samples.

The unit needs at least 16 cycles between two input samples and one sample per
beam per round (64 cycles between two samples of the same beam), which is what
the beamformer delivers in the full and layout builds (see Ports for the
formal build). An abort token can follow a sample by a single cycle.
The output keeps the same spacing, and ``jbf_out`` queues two tokens so that
an abort right behind a sample is never lost.

Line packets
~~~~~~~~~~~~

``jbf_out`` builds the packets described in Output stream. The rules below fix
the points that decide which beats are written.

.. list-table::
   :header-rows: 1

   * - Event
     - Behaviour
   * - Line becomes the head
     - A fired line becomes the head when the packet before it has been closed.
       Its header is written in the first cycle in which two FIFO entries are
       free.
   * - No room for the header
     - The header waits. If the first token of the line (sample, end or abort
       marker) arrives while two entries are still not free, the line is
       dropped whole and its tokens are discarded until its end or abort
       marker.
   * - Sample beat
     - In the 16-bit format, written when the second sample of the beat
       arrives, or at the end or abort marker if one sample is waiting. In the
       wide format, written when its one sample arrives. The two-free-entries
       test is made at that moment. A failed test drops the samples of the
       beat and the rest of the line.
   * - End of line
     - The last sample of beam ``B`` - 1 (``sample_last``), an ``OutEnd`` or an
       ``OutAbort`` token closes the line. The trailer is written in the
       following cycle.
   * - Abort marker with no fired line
     - Ignored.

Samples sent counts the complex samples in the sample beats of the packet. In
the 16-bit format it is even unless the packet ends on a half-filled beat, and
in the wide format it equals the number of sample beats.

A lane event (``event.mark`` of the receive front), an acquisition event or a
demodulator clamp (``demod_out_clipped_q``) belongs to every line that is open
when it reaches ``jbf_out``, so two lines can carry the same event while one
drains and the next has been fired. An out-of-window event belongs to one line
only.
With two lines open it marks the older line if the younger one was fired less
than 512 cycles before it arrives, and the younger line otherwise. With one
line open, an event that arrives less than 512 cycles after its fire marks no
line. A lag-range report (``delay_out_lag_error_q``) marks the line fired last. An
event counts for a line if it arrives at ``jbf_out`` no earlier than the
cycle of the fire event and no later than the cycle in which the token that
closes the line arrives. A later event can still count when that token waits
behind another one in the token queue. A saturation
belongs to the line of the saturated sample.

.. list-table::
   :header-rows: 1

   * - Output
     - Pulsed once
   * - ``out_seq_line_done_q``
     - When the trailer is written, or when the end or abort marker of a
       dropped line is discarded
   * - ``out_regs_event_q.truncated``
     - When a line loses its first sample beat
   * - ``out_regs_event_q.dropped``
     - When a line is dropped whole
   * - ``out_regs_event_q.lag_range``
     - Two cycles after each cycle in which ``delay_out_lag_error_q`` is
       asserted

The output FIFO counts the AXI4-Stream output register as one of its 64
entries. A beat written in cycle ``t`` is presented on the stream no earlier
than cycle ``t + 2``. A core reset empties the FIFO, forgets every fired line
and clears the drop count, so that the first packet after the reset starts
with a header.
