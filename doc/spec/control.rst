Scan control
------------

A scan walks the active firing list. A frame is one pass over entries 0 to
``FIRING_COUNT`` - 1. Setting ``CTRL.RUN`` scans frames continuously until it
is cleared, at which point the scan stops at the next frame boundary.
``CMD.SINGLE`` scans one frame. The frame index counts frames since the core
reset and appears in every header.

Firing
  A line is fired at the first round boundary at which all of the following
  hold: the previous line has issued its last round, its PRI has elapsed since
  the previous fire (or, with ``CTRL.TRIG_EXT``, a rising edge of ``trig_in``
  has arrived since the previous line was done), the transmit delays of this
  line are ready, alignment is acquired, and the scan is not frozen. A line
  whose PRI elapses before the previous line is done waits and raises
  ``ERR.PRI_STRETCH``. A trigger edge that arrives before the previous line is
  done is ignored and raises ``ERR.TRIGGER_EARLY``. A trigger edge with no
  line in flight arms the next firing, even while the scan is idle. The PRI is
  that of the line being fired, with a minimum of one round.
  ``ERR.PRI_STRETCH`` is raised at most once per line.

  The decision is taken in the cycle in which ``afe_all_sched_q.cycle`` is
  0, and ``seq_all_fire_q`` is high in the next cycle, in which
  ``afe_all_sched_q.cycle`` is 1. The line's ``fire_round`` is the value of
  ``afe_all_sched_q.round`` in both cycles.

Line in flight
  A line is in flight from its fire until ``delay_seq_line_done_q``, which
  the delay unit raises on the round boundary after the line's last round.
  The next line can fire on that same boundary. ``seq_afe_idle_q`` is low
  while a line is in flight. It goes low in the cycle in which
  ``seq_all_fire_q`` is high. It goes high again in the cycle after
  ``delay_seq_line_done_q`` is high, unless the next line fires on that
  boundary, or in the cycle in which ``seq_all_abort_q`` is high.

Prefetch
  While line f receives, entry f+1 is read and its transmit delays are
  computed. Entry 0 of the next frame is prefetched in the same way, unless a
  swap is pending.

Frame boundary and swap
  ``CMD.SWAP`` sets ``STATUS.SWAP_PENDING``. The swap takes place at the next
  frame boundary, which is reached when the frame's last line has been fired
  and ``jbf_out`` has consumed that line's end or abort marker, whether it
  wrote a trailer or dropped the line. At that point the shadow scan
  registers and scan table are copied to the active ones, the firing-table
  banks are exchanged, and any prefetched entry and its transmit delays are
  discarded. Entry 0 is then fetched from the new active bank and its delays
  are computed before the frame's first firing. No firing takes place between
  the frame boundary and the completion of that fetch. After the exchange the
  hardware copies the new active bank into the new shadow bank (1,024 words,
  ``STATUS.COPY_BUSY``), so that the shadow again reads as the active list.
  Two swap requests in one frame make one swap. A request written in the
  cycle in which a swap is applied stays pending for the next frame. The
  frame that a swap opens belongs to the list it swapped in, so a request made
  before that frame's first firing (during its fetch or its copy-back) waits
  for the end of that frame. Only an abort, an invalid entry that stops the
  scan, or a scan that goes idle before the first firing ends the frame
  earlier. Until the first firing of a frame that no swap opened (while the
  scan is frozen or waits for its PRI or trigger), the scan rests at the
  frame boundary, so a swap requested then is applied before that firing and
  the frame runs on the new list.

Swap while idle
  The scan is idle when no frame is in progress (``RUN`` is clear and no
  ``SINGLE`` frame runs), every fired line has left ``jbf_out`` and no
  copy-back runs. An idle scan rests at a frame boundary, so a swap requested
  then is applied after a fixed delay. Number the cycles from the completion of the
  ``CMD.SWAP`` write, so that cycle 1 is the cycle after the one in which
  ``apb_psel``, ``apb_penable`` and ``apb_pready`` are high. The swap is
  applied in cycle 3 (the command register, the pending flag and the
  sequencer each take one cycle). The new active copy drives the datapath
  from cycle 4, and the copy-back runs from cycle 4 to cycle 261 (258 cycles,
  because the idle sequencer reads nothing). An APB read returns the state of
  the cycle of its setup phase, so the first read that shows the swap done is
  one whose setup phase is in cycle 4. A swap written in the same ``CMD`` write
  as ``SINGLE``, or just before ``RUN`` is set, is applied with the same
  timing, and the frame that follows runs on the new list.

  .. list-table::
     :header-rows: 1
     :widths: 22 18 18 42

     * - Setup phase of the read
       - ``SWAP_PENDING``
       - ``COPY_BUSY``
       - Firing-table read
     * - cycle 1 to 2
       - 1
       - 0
       - completes after its one wait state
     * - cycle 3
       - 1
       - 0
       - waits until ``COPY_BUSY`` has fallen
     * - cycle 4 to 261
       - 0
       - 1
       - waits until ``COPY_BUSY`` has fallen
     * - cycle 262 on
       - 0
       - 0
       - completes after its one wait state

  Because the active scan registers and tables have no read path, the
  active copy is seen at the ports through these flags and through the
  next firing, which uses the new list.

Copy-back
  The copy-back reads the four macros of the active bank at one address per
  cycle and writes them to the shadow bank two cycles later, so it moves the
  1,024 words in 256 steps. ``STATUS.COPY_BUSY`` is high from the cycle after
  the swap is applied for exactly 258 + S cycles, where S is the number of
  cycles in which the sequencer reads the firing table while the copy-back
  still has steps to read. The sequencer's reads take precedence and stall
  the copy-back by one cycle each. The sequencer reads one entry after the
  swap and one after every firing, and firings are at least one round
  (64 cycles) apart, so S is at most 6 and the copy-back ends within
  264 cycles of the swap. An abort during the copy-back can add one read,
  and one cycle, for the entry it makes the sequencer fetch again. No swap is
  applied while ``COPY_BUSY`` is high. A swap requested during the copy-back
  is applied at the first frame boundary after it ends, even with the scan
  idle.

  During the copy-back every register except the firing table is read and
  written as at any other time, with no wait state. The shadow scan
  registers and the scan table read back what software last wrote,
  ``STATUS.COPY_BUSY`` reads as 1 and ``STATUS.SWAP_PENDING`` as 0 unless
  ``CMD.SWAP`` was written again. A read or a full-strobe write of the
  firing-table window waits with ``apb_pready`` low until ``COPY_BUSY`` has
  fallen, and is then carried out on the new shadow bank. A read returns the
  entry of the newly active list, and a write lands after the copy-back, so
  it is never overwritten by it. A write with partial strobes does not wait
  and completes with ``apb_pslverr``, as at any other time.

Freeze
  ``CTRL.FREEZE`` stops the scan before the next firing. Clearing it resumes
  with that firing.

Abort
  ``CMD.ABORT`` takes effect at once. Every pulser output is low from the
  third cycle after the write completes (the command register, the sequencer
  and the pulser output registers each take one). The line in flight is
  closed by an abort marker, square-root results in flight are discarded, and
  the frame ends: a pending swap is applied, and the scan continues (if
  ``RUN`` is set) from entry 0 of the next frame. The frame index advances
  only if the aborted frame had already fired a line, so that no index is
  skipped. A frame that has not fired yet ends in the same way, so with
  ``RUN`` clear an abort between ``CMD.SINGLE`` and the first firing stops
  the scan with no line fired. A ``SINGLE`` in the same ``CMD`` write as ``ABORT`` is a new
  request, and one frame is scanned after the abort. A loss of the round
  schedule during a line (a re-acquisition) is handled exactly like
  ``CMD.ABORT``.

Configuration check
  Each firing entry is checked when it is fetched, together with the scan
  entry it selects. Mode 3, a depth of 0, or a selected pattern of length 0 is
  invalid, and so is a ``FIRING_COUNT`` of 0 or above 1,024 at a frame start.
  A depth is also invalid when it exceeds 4,095 - 15 (D - 1), where D is the
  output decimation in ``POST``. The line runs 15 (D - 1) samples past its
  depth to flush the post filter, and the total must fit the 12-bit sample
  count, so the deepest valid line is 4,095, 4,080, 4,050 or 3,990 samples at
  a decimation of 1, 2, 4 or 8.
  The invalid line is not fired, the scan stops and ``ERR.CONFIG_INVALID`` is
  raised. The frame index advances as for an abort. The scan restarts on
  ``CMD.SINGLE``, a rising edge of ``CTRL.RUN``, or an applied swap.
