Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. Each row below is a fault
they showed with a concrete case, the change made, and the test or run that
covers it. A second set of cases, found later by reading the plan against the
requirements, is in the second table. The third table holds faults that
tests, proofs and error budgets showed after the units were built. The fourth
holds the review of the change that added the wide output format and the gain
trim rule, which was reviewed the same way before its design work. The fifth
holds the faults found by reading the RTL and checkers of the units that the
wide format changed, and the sixth those found in the release RTL, its
synthesis run and its test runner. Where part of a case is still open, the row names its
item under Known issues in README.md. Long runs are named as such, and every
one of them passes on this RTL but ``usecase_plane_16`` and
``random_long_17``.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A focused firing at 40 mm with a 20 mm transmit aperture fires the
       edge element first, so receive delays were 30 RF samples short (81 for a
       plane wave at 10 degrees); the pulse centroid also differs per pattern
     - serious
     - ``jbf_tx`` reports the normalization shift plus the pattern centroid
       with each firing and ``jbf_delay`` adds it
     - ``unit/tx`` tx_linear, tx_curved, tx_phased (t0 per mode, two patterns, asymmetric apertures); ``unit/delay`` sweeps add t0 in all three modes; ``tb`` usecase_sector, usecase_curved, usecase_plane, usecase_diverging (every pulser pin against the transmit model, every delay from 5 mm within 1/16 RF sample)
   * - 2
     - A swap prepared the next frame's first firing from the old list
     - serious
     - As row 7
     - ``unit/seq`` seq_swap, seq_swap_seed2 (requests at random phases and twice in a frame, each frame checked against one list); ``tb`` second_frame, stream_swap, ctl_abort_swap
   * - 3
     - Acquisition at an index of 3 modulo 4 offset every channel's baseband
       samples by 1 to 3 RF samples, differently after each acquisition
     - serious
     - The decimation phase is keyed to the round counter and firings start on
       round boundaries
     - ``tb`` acquire_residue_0 to acquire_residue_3 (acquisition at each index residue, output bit-exact and every delay within bound); ``unit/demod`` demod_restart
   * - 4
     - Rotation by the stagger-adjusted delay put channels with c mod 4 = 3
       144 degrees off at 5 MHz
     - serious
     - Each pair carries the window position and, separately, the geometric
       residual for rotation; the NCO phase of frame 0 is captured per firing
     - ``unit/sum`` sum_point_snr; ``tb`` bmode_point_1beam and bmode_point_4beam are bit-exact against the model; ``tb`` repeat_firing, repeat_firing_odd and repeat_firing_5mhz (one entry fired repeatedly in a frame, with equal and opposite NCO phases and at 5 MHz, every output equal apart from the header's indices and bit-exact)
   * - 5
     - A frame edge near a ``clk`` edge resolves one cycle differently after a
       re-acquisition, moving every receive time by 1.67 ns
     - serious
     - No fix inside the block. ``SYS_OFFSET`` is calibrated by software and
       every acquisition raises a flag and increments ``ACQ_COUNT``
     - ``unit/afe`` afe_reacquire_1, afe_reacquire_2; ``tb`` regs_access (REACQUIRE raises the flag), fault_reacquire, fault_reacquire_command, and calibrate (the ``SYS_OFFSET`` procedure of the specification, checked against the value the receive-front timing predicts)
   * - 6
     - A core reset alone left the FIFO write pointers running, so stale frames
       were replayed
     - serious
     - Each FIFO resets as a whole through a two-way handshake
     - ``tb`` reset_core, reset_lane, reset_lane_0, reset_lane_7 (mid-traffic, access in the first cycle after each reset, lane events and data against the model); ``unit/afe`` afe_core_reset_1/2, afe_fe_reset_1/2, afe_first_frame_1/2; ``formal`` FIFO proof
   * - 7
     - Entry 0 of list A was prefetched before a swap to list B and fired with
       B's receive settings; the copy-back collided with sequencer reads
     - serious
     - While a swap is pending entry 0 is not prefetched; the swap happens at
       the frame boundary and entry 0 is then fetched from the new bank;
       sequencer reads have priority over the copy
     - ``unit/seq`` seq_swap, seq_swap_seed2 (requests at random phases and twice in a frame, each frame checked against one list); ``tb`` stream_swap (swaps at a random point, in the last line, with the last line dropped and during the copy-back, TREADY at 70%), ctl_table_access
   * - 8
     - Abort closed the packet before the pipeline drained, leaving orphan
       beats; post filter state leaked between lines; stale square-root
       results reached the next firing
     - serious
     - In-band line markers and an abort marker, post state cleared at line
       start, a generation bit on square-root requests
     - ``unit/delay`` delay_abort, ``unit/sum`` sum_abort, ``unit/post`` post_abort and post_leakage, ``unit/out`` out_abort, ``unit/seq`` seq_abort, ``unit/tx`` tx_abort, ``unit/sqrt`` sqrt_generation; ``tb`` ctl_abort, ctl_abort_sweep (aborts across a firing's rounds, each packet and the next line against the model), ctl_abort_swap
   * - 9
     - Zero-weight pairs raised out-of-window flags at shallow depth, marking
       every line
     - serious
     - Only weighted pairs count, and such a pair leaves the live sum
     - ``unit/echo`` echo_random, echo_directed (weighted and unweighted pairs past the ring); ``tb`` corner_past_ring (out-of-window count, line marking and live sum against the model), corner_before_start
   * - 10
     - A restarted front end 83 frames ahead caused endless fill and drop; an
       index behind never rejoined; a silent lane stalled acquisition
     - serious
     - The index is a common timestamp, slip and missing decisions are bounded
       by the FIFO depth, a lane outside the window is lost and rejoins with
       no line in flight, acquisition has a timeout
     - ``unit/afe`` afe_slip_1, _2, afe_window_1, _2, afe_lost_1, _2, afe_silent_1, afe_silent_reset_1; ``tb`` reset_lane, fault_slip_late, fault_slip_early, fault_missing_1, fault_missing_3, fault_lost, fault_overflow, fault_disagree_ahead, fault_disagree_behind
   * - 11
     - Counting flops, on-chip memory exceeds 1.1 Mbit
     - serious
     - Memory is counted as RAM macro capacity; ``make synth`` reports macro
       bits against the limit beside all flop-held storage
     - ``make synth`` of the whole design: 1,114,112 macro bits against
       1,153,434, flop bits per unit beside it. The 391,427 flop bits are
       known issue 9 (flop storage above the plan's estimate)
   * - 12
     - One read lag per scan let plane waves at +-45 degrees spread past the
       ring; a 98 mm aperture exceeds it within one sample
     - serious
     - The read lag is set per firing; the ring's 41 mm limit on in-aperture
       spread is specified
     - ``unit/delay`` delay_full_depth (phased at +-45 degrees to 30 cm in all three modes) and delay_linear (steered lines from random origins); ``tb`` usecase_plane, usecase_diverging, corner_past_ring (a geometry past the limit raises the flag)
   * - 13
     - The two-lane layout at about 100,000 cells needs about 30 GB to route
     - serious
     - ``make pnr`` runs the two-lane build unit by unit
     - ``make pnr-unit`` has routed ``jbf_seq``, ``jbf_out``, ``jbf_afe``,
       the ``jbf_echo`` lane, and ``jbf_post``, ``jbf_demod``, ``jbf_apod``
       and ``jbf_sum`` with their submodules as macros, with at most
       11.0 GB at the peak of detailed routing (README.md, Layout and gate
       level). ``jbf_tx``, ``jbf_delay`` and ``jbf_regs`` have not been laid
       out on this flow: known issue 8
   * - 14
     - A predicted delay step with bounded correction rang or lost lock near
       the surface
     - serious
     - R is updated each round to the exact floor of the square root by
       conditional-subtract stages over the geometric bound
     - ``unit/delay`` delay_range_zero, delay_phased, delay_full_depth (every pair against the exact root and the exact geometry); ``tb`` usecase_sector and mla_sector_30cm (lines at 0 and +-45 degrees to 30 cm), every delay checked from 5 mm; usecase_sector_30cm (long run)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - With a swap pending, the frame's last line is dropped whole for lack of
       output room, so no trailer is ever written and the swap waits forever
     - serious
     - The swap waits for ``jbf_out`` to consume the last line's end or abort
       marker, whether it wrote a trailer or dropped the line
     - ``unit/seq`` seq_swap_drop (the frame's last line held at the output for 3,000 cycles, then the swap); ``tb`` stream_swap (the last line dropped whole with the swap pending)
   * - 16
     - A swap requested after entry 0 was prefetched (freeze, load, swap,
       unfreeze) fires the old entry 0 in the new frame
     - serious
     - Every swap discards the prefetched entry and its transmit delays and
       fetches entry 0 from the new bank before any firing
     - ``unit/seq`` seq_swap_freeze (freeze, swap and unfreeze with entry 0 prefetched)
   * - 17
     - One read lag per scan cannot serve lines steered to +45 degrees from
       both ends of a 40 mm array at 300 mm
     - serious
     - The receive part of the read lag is computed per firing from its
       origin, angle and the array ends; the programmed lag is a margin
     - ``unit/delay`` delay_full_depth (phased at +-45 degrees to 30 cm in all three modes), delay_linear (steered lines from random origins) and delay_lag_range (lines from both ends of a linear array steered 45 degrees across it and away from it); ``tb`` lag_linear_ends (40 mm array, lines from both ends steered to +45 degrees with a 300 mm focus, to 33 mm, no weighted pair lost and 70 dB on every line and beam); lag_linear_ends_30cm (long run to 30 cm)
   * - 18
     - Plane and diverging firings at -10 and +10 degrees have only one angle,
       so transmit and receive steering cannot differ
     - serious
     - The scan entry carries the transmit angle for plane and diverging
       firings; the firing's angle steers the receive beams
     - ``unit/tx`` tx_linear, tx_curved, tx_phased and ``unit/delay`` sweeps (plane and diverging firings use the scan entry's transmit angle, receive beams the firing's angle); ``tb`` usecase_plane, usecase_diverging
   * - 19
     - Four-frame FIFOs overflow within the permitted two frames of skew once
       slack, clock phase and pointer synchronization are counted
     - serious
     - Eight-frame FIFOs
     - ``unit/afe`` afe_skew_max_high_1, afe_skew_max_low_1, afe_skew_reacquire_1/2 (two frames of skew each way over clock phases, no frame refused); ``tb`` fault_skew_low_late_1 to fault_skew_low_late_3 and fault_skew_high_late_1 to fault_skew_high_late_3 (both directions, three clock phases each); eight more as long runs
   * - 20
     - Rounding the delay to 1/64 baseband sample costs about 4 dB against the
       70 dB requirement at 20 mm and F/2
     - serious
     - Fourteen fraction bits (1/32 fine unit) reach the interpolator, whose
       coefficients are interpolated between 512 table points, the phase is
       rounded without bias from a 1/256 fine-unit delay, the rotation uses
       all 16 phase bits, and the double-precision model keeps every delay
       unrounded
     - ``unit/sum`` sum_point_snr (81.7 dB), sum_speckle_snr (81.8 dB), sum_sweep (every fraction); ``tb`` bmode_point_1beam (84.3 dB), bmode_point_4beam (83.4 dB), bmode_speckle_4beam (83.8 dB) on the worst line and beam with the wide word, bmode_budget (the error budget stage by stage)

Findings in verification
------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - The read lag took the whole array's extent from the line's origin, so
       a line from the end of a 40 mm array steered to +45 degrees, and the
       off-centre lines of a curved array, read near elements more than 255
       rounds late and lost weighted pairs
     - serious
     - ``jbf_delay_bound`` bounds the delay excess of every pair that can
       carry weight from above and below at line start. The upper bound sets
       the lag, and a line whose spread does not fit the ring raises
       ``ERR.LAG_RANGE``, the interrupt and the trailer's lag-range flag
     - ``unit/lag`` (10,000 random legal lines against the exact geometry, worst margin +64.0 fine units above and +64.1 below); ``unit/delay`` delay_lag_boundary, delay_lag_range; ``tb`` usecase_curved and lag_linear_ends (no weighted pair lost), lag_range_report, corner_past_ring. lag_wide_mla is listed as known issue 1 (16-bit ring rounding below 70 dB on two scenes)
   * - 22
     - A line fired right behind another inherited the out-of-window flag of
       the earlier line's last pairs
     - moderate
     - An out-of-window event marks the line whose pair missed
     - ``unit/out``; ``tb`` random_window_tukey, lag_range_report (only the unfit line carries the flags)
   * - 23
     - Two refused frames close together merged into one overflow pulse
     - moderate
     - The FIFO passes a Gray count of refused frames to the core side, which
       pulses once for each
     - ``unit/afe`` afe_overflow_burst_1, _2; ``tb`` receive_overflow (refusals on consecutive frames); ``formal`` fifo overflow8 and overflow16 (proved while the core clock is at least as fast as the frame clock, known issue 10, limits of the ring and FIFO proofs)
   * - 24
     - A lost lane stuck on one frame index rejoined for one slot every 256
       frames and injected stale data
     - serious
     - A lost lane rejoins only after three releases in sequence, with the
       fourth frame delivered
     - ``unit/afe`` afe_stuck_1, _2; ``unit/afe_narrow`` afe_narrow_stuck_1; ``tb`` receive_stuck (12 index wraps, never rejoined), receive_recover
   * - 25
     - The firing-table copy-back had no specified length, and register reads
       during it were unspecified
     - minor
     - The copy-back takes 258 cycles plus one per sequencer read, at most
       264, and every access during it is specified
     - ``unit/regs`` regs_copyback, regs_copyback_2; ``tb`` stream_copyback, stream_swap_twice, stream_swap_twice_gap
   * - 26
     - The calibration's parabola through three samples stopped about 100
       fine units short at 2.5 MHz and decimation 1 (574 against a predicted
       656)
     - moderate
     - The echo position is the power centroid of 13 samples, with a stated
       tolerance of 51.2 fine units
     - ``tb`` calibrate, calibrate_linear_* and calibrate_phased_* (0, +-20 and +-45 degrees), calibrate_model_phased
   * - 27
     - On steered beams the point-rounding correction, projected on the beam
       direction, left a delay error shared by the aperture of 0.124 to 0.141
       fine unit rms on the sector and diverging scans
     - serious
     - nu projects the rounding error on the direction from the aperture
       centre to the point, through a table of reciprocal roots; the shared
       error of every scan is now 0.032 to 0.041 fine unit rms
     - Replaced by the per-pair correction of row 39, which covers the
       point's rounding as well. ``unit/delay`` (every pair bit-exact with the correction); ``tb`` model_selftest (the range with the correction within 0.015 fine unit of the exact distance from 1 mm); mutant M32; budget_* (long runs)
   * - 28
     - Plane firings on a curved array took D_0 from the rounded origins, so
       each beam's transmit time carried a constant error of up to 0.88 fine
       unit (random_seed_1 at 41.4 dB)
     - serious
     - D_0 is formed from the exact origins, the rounded part plus the
       product of the origin rounding errors
     - ``unit/delay`` (curved sweeps bit-exact); ``tb`` model_selftest (D_0 against the exact projection over 150,000 beams), random_seed_1, random_seed_3, random_truncate_2; mutant M35
   * - 29
     - A read lag clipped at 4,095 rounds by a large ``SYS_OFFSET`` lost 113
       weighted pairs with no lag-range report
     - serious
     - A line whose lag exceeds 4,095 before the clip fails the fit test and
       is reported like any other line that does not fit
     - ``unit/delay`` delay_lag_clip; ``unit/lag`` lag_sweep_limit; ``tb`` ring_newest_taps; mutant M33
   * - 30
     - A lost lane stuck on one index marked lines with its overflows at
       each index wrap, against the Rejoin text
     - minor
     - The receive front passes a marking pulse per lane; an overflow marks
       the line only while its lane is up, and still sets
       ``LANE_ERR.OVERFLOW``, ``ERR.LANE`` and the interrupt
     - ``unit/afe`` afe_stuck_1, afe_stuck_2; ``unit/out`` out_flags; ``tb`` receive_lost_stuck; mutant M34
   * - 31
     - Every unit took the whole configuration bus (about 9,500 bits) as
       ports, so jbf_seq, jbf_out and jbf_afe needed dies sized for 9,900 to
       10,120 pins and could not be laid out
     - moderate
     - Each unit takes a view of the fields it reads, sliced in jbf_top by
       one package function per unit (jbf_seq has 1,440 pins in the layout
       build)
     - ``make pnr-unit`` routed ``jbf_seq`` with 1,440 pins, ``jbf_out`` with
       360 and ``jbf_afe`` with 1,631, each with no router violation and
       positive slack at both corners (README.md, Layout and gate level); the
       unit and top-level tests of CI
   * - 32
     - In the search-timeout scenario a lane whose head the search held (at
       T, or more than 8 frames ahead of it) refused a frame during the
       acquisition on some seeds, on the lane that disagreed and on two-lane
       seeds also on the lane that agreed. The specification said that no
       frame is refused and did not say what such a refusal raises
     - minor
     - The specification allows a refusal during an acquisition and treats it
       like any other: ``event.overflow``, ``LANE_ERR.OVERFLOW``,
       ``ERR.LANE`` and the interrupt, and no line marked while ``lane_up``
       is low. Design and model already behaved so
     - ``unit/afe`` afe_search_timeout_5, _11, _15, _17 and _26; ``unit/afe_narrow`` afe_narrow_search_timeout_12, _13, _16, _20 to _23 and _27 (each overflow pulse against the model's refused frames, none marked)
   * - 33
     - The rejoin run of a lost lane was checked only against the unit model
       and had no concurrent assertion
     - minor
     - ``jbf_afe_checker`` counts the run again from the FIFO head at each
       release and asserts that a lost lane comes up only at a release with
       the expected head, ``seq_afe_idle_q`` high and three in-sequence
       releases before it
     - every ``unit/afe``, ``unit/afe_narrow`` and top-level test; a copy of the RTL with the run test removed from the rejoin condition fails afe_lost_1 and _2, afe_fe_reset_1 and _2 and afe_stuck_1 and _2 on the assertion
   * - 34
     - The latency of a swap requested while the scan is idle was given as
       "at once", and four cycles were seen
     - minor
     - The specification numbers the cycles from the write's completion: the
       swap is applied in cycle 3, a read set up in cycle 4 shows
       ``SWAP_PENDING`` low and ``COPY_BUSY`` high, and the copy-back ends
       after cycle 261
     - ``tb`` stream_swap_idle
   * - 35
     - No out-of-window event reached the younger of two open lines in the
       ``jbf_out`` bench, so a fault that never marked the younger line
       passed every ``unit/out`` test
     - minor
     - The bench fires lines up to 1,500 cycles before the previous one
       closes and places single events where two lines are open. The design
       follows the specification
     - ``unit/out`` out_oow_split_1, out_oow_split_2 (a copy of ``jbf_out`` that never marks the younger line fails both)
   * - 36
     - The read-lag bound reported 4,069 of 10,000 random legal lines, 1,072
       of them losing no pair. It ran steered beams to the last sample
       although the directivity limit ends them earlier, took the whole array
       although the F-number admits fewer elements, counted the arc depth in
       a curved array's lower bound and bounded diverging waves like plane
       waves
     - moderate
     - ``jbf_delay_bound`` ends each beam at its last sample under the
       directivity limit, counts the elements admitted by that sample, takes
       the arc's nearest point along the beam, bounds a diverging wave with a
       second square-root pass and takes the smaller of two transmit bounds
     - ``unit/lag`` (2,760 of 10,000 lines reported, 219 of the 7,459 lines that lose no pair, margins +64.0 and +64.1 fine units); ``unit/delay`` (the read lag and report of every line against the bench's model); ``tb`` lag_linear_ends, lag_range_report, ring_newest_taps, mla_sector_30cm, usecase_sector, usecase_curved, usecase_plane, usecase_diverging. The 2.9% of lines still reported misses the aim of under 2%, known issue 6 (read-lag bound reports lines that lose no pair)
   * - 37
     - Use case 2 with four MLA beams at the sector's line pitch had no test
       to 30 cm, and the spacing and focus that fit the ring were not stated
     - moderate
     - The limit is stated in Geometry, Accuracy and limits. Four beams at
       spacing 45 with an 80 mm focus fit at 0 and 45 degrees to 30 cm, and
       lag_wide_mla_deep checks the report of a line past the limit
     - ``tb`` mla_sector_30cm (no line reported, no pair lost, every sample bit-exact); lag_wide_mla_deep and usecase_sector_30cm (long runs). The limit at spacing 255 is known issue 5 (ring limits four MLA beams at 30 cm)
   * - 38
     - The demodulator rounded the trimmed sample, the mixer output and the
       first half-band output each to the ring's resolution, which cost 67.8
       dB on the plane-wave point scene and 64.5 dB on the wide MLA scene
     - serious
     - The trim keeps 4 fraction bits, the NCO is 18 bits with a 2,048-entry
       table, the mixer and half-band samples are 20 bits with 3 fraction
       bits below the ring's LSB, and only the last half-band rounds to 16
       bits. The ring stays at twice the input amplitude per image, because
       both images of a low-carrier echo can pass the filters
     - ``unit/demod`` (bit-exact against its model); ``tb`` usecase_plane (a plane-wave point scene, 70 dB on every line and beam with the demodulator in the path), bmode_budget (demodulator 99.0 to 99.7 dB); budget_plane and budget_wide_mla (long runs, 91.2 dB or better). The wide MLA scene, lag_wide_mla, still misses 70 dB on one beam through the ring rounding, known issue 1 (16-bit ring rounding below 70 dB on two scenes)
   * - 39
     - Element positions in whole fine units, a correction of the point's
       rounding shared by the beam and a root to 1/8 fine unit left every
       pair a static delay error of 0.04 to 0.29 fine unit rms, which held the
       per-element delay of the plane-wave scan at 66.7 dB
     - serious
     - Element positions carry a signed fraction in 1/64 fine unit, every
       lane projects the rounding of the point and of its element on the
       direction from the element (kappa), the root gets a fraction in 1/256
       fine unit from the remainder, and the phase is formed from a 1/256 fine
       unit delay including the transmit time. The per-element delay of every
       scan is now 91.6 dB or better, the shared delay 76.0 dB or better
     - ``unit/delay`` (bit-exact, worst delay 0.0008 RF sample); ``tb`` model_selftest (kappa and the root fraction against their stated bounds), usecase_plane and usecase_sector (70 dB on every line and beam); budget_* (long runs)
   * - 40
     - A swap requested during the copy-back of a swap applied at a running
       frame boundary, before that frame's first firing, was applied as soon
       as the copy-back ended, so the swapped-in list never fired a line
     - moderate
     - The frame that a swap opens runs its own list, and a request made
       before its first firing waits for its end (Scan control, Frame
       boundary and swap)
     - ``tb`` stream_format_copyback; ``unit/seq`` seq_swap, seq_swap_seed2

Review of the output word and ring scale
----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 41
     - At a trim of 2 and 5 MHz a full-scale single image reaches 32,764 in
       the ring, the half-band overshoot on an envelope step takes it to about
       35,500 and a front-end offset with the DC removal off adds about 420,
       while only the output gain's saturation was flagged
     - serious
     - The trim rule aims about 1 dB below the ring's top, bounded by the
       step response of both images. Every demodulator clamp raises
       ``ERR.CLIPPED`` and marks the open lines
     - ``unit/demod`` demod_clip_trim, demod_clip_hb1, demod_clip_ring,
       demod_clip_rule; ``unit/regs`` regs_clipped; ``tb`` headroom_above,
       headroom_below, headroom_crossed, headroom_offset_300, _1500 and
       _2500, stream_clipped
   * - 42
     - A threshold keyed to the carrier clips a 1 MHz component of a 3.5 MHz
       probe by 4 dB at a trim of 2, because its image at -4.5 MHz passes, and
       a Gaussian echo centred on the carrier cannot show the wrong threshold
     - serious
     - The rule takes the largest response over the probe's band, so the
       band's lowest frequency sets it
     - ``tb`` headroom_above and headroom_below (f_lo + fc at 6.1 and
       4.5 MHz, each at its own trim), headroom_crossed (the lower band's
       tone clamps at the higher band's trim); model_selftest
   * - 43
     - A two-step rule keeps a plane-wave scene on a 3.5 MHz probe near 68.5
       dB
     - serious
     - The trim is continuous in the band and capped at 2
     - ``tb`` usecase_plane_3m5
   * - 44
     - With four beams at decimation 1, 31 wide sample entries cover 0.83 us
       against 1.65 us in the 16-bit format, so a 1 us TREADY stall truncates
       only in the wide format
     - serious
     - The output FIFO holds 64 beats, and its coverage is stated per format
       (Output stream)
     - ``tb`` stream_format_backpressure (four beams at decimation 1, TREADY
       low from before a fire for just under the FIFO's cover in each format
       gives a complete packet, just over it a marked truncation),
       stream_bmode_wide_8; bmode_frame64 (long run, wide format); ``unit/out`` out_fifo_points
   * - 45
     - An abort with a pending format change applies it while samples of the
       aborted line are still in ``jbf_sum``, ``jbf_post`` and a half-filled
       beat, which are then packed in the new format under a header that
       names the old one
     - serious
     - ``jbf_post`` and ``jbf_out`` latch the format with each line at its
       fire event, and the header and trailer report it.
       ``jbf_out_checker`` asserts that every sample token carries its line's
       format
     - ``tb`` stream_format_swap, ctl_abort_format; ``unit/out``
       out_format_mixed_1 and out_format_mixed_2; ``unit/post`` post_format_*

Review of the changed units
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 46
     - After a swap applied while the scan was idle, one write of ``CMD``
       with SINGLE and SWAP held the new swap, ran the single frame on the
       older list and left ``SWAP_PENDING`` set for it, because only a fire
       or an abort ended the frame that the first swap opened
     - moderate
     - ``jbf_seq`` also ends that frame when the scan is idle (no frame
       wanted and no copy-back) or an invalid entry stops it (Scan control,
       Frame boundary and swap)
     - ``tb`` swap_idle_single (fails on the RTL before the fix),
       swap_idle_run, swap_fresh_hold; ``unit/seq`` seq_swap_idle_single,
       seq_swap_idle_run, seq_swap_invalid (all three fail on the RTL before
       the fix)
   * - 47
     - Assertions of ``jbf_seq_checker``, ``jbf_post_checker``,
       ``jbf_demod_checker`` and ``jbf_out_checker`` restated the logic they
       checked, so a wrong design could pass them, and none covered the swap
       hold or the outstanding-line count
     - moderate
     - Each checker forms its expectation from its own ports and the
       specification's figures (see the test plan, Bound checkers)
     - ``unit/seq``, ``unit/post``, ``unit/demod``, ``unit/out`` and ``tb``
       in every test; each new assertion fired on a one-line fault in a copy
       of the RTL when it was written
   * - 48
     - The gain stage flops of ``jbf_post_gain`` loaded on every cycle, three
       slot registers of ``jbf_seq`` had no reset, and the ports of
       ``jbf_post_gain`` and the HB2 clamp flag of the demodulator lane did
       not name their source, destination and stage
     - minor
     - The gain stages load with their own token, the slot registers reset,
       and the ports are named by source, destination and stage
     - ``unit/post``, ``unit/seq``, ``unit/demod``; ``tb`` stream_format_*,
       bmode_*
   * - 49
     - The mixer clamp of ``jbf_demod_mix`` could never act: the rounded
       product of a trimmed sample and the cosine stays within 524,284,
       inside the half-band range
     - minor
     - The clamp is removed, the Demodulation specification states the
       bound, and ``a_mix_range`` of ``jbf_demod_checker`` asserts it
     - ``unit/demod`` demod_random (reaches 524,284), demod_clip_trim

Review of the release
---------------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 50
     - A front-end reset reset the core side of its FIFO asynchronously. With
       ``afe_rst_n[i]`` falling 150 ps before the core edge that ends a
       release decision, the FIFO's pointers, its copy of the write pointer
       and ``fifo_up`` changed inside the setup window of lane flops that are
       not in reset, so the lane could go lost with no ``LOST`` event, or
       deliver a frame mixed from two entries
     - serious
     - The front-end reset is stretched by a reset synchronizer on ``clk`` and
       enters the core side through a two-flop synchronizer, so the core side
       is reset at the second core edge after the fall, for a pulse of any
       width. The write side still clears at once
     - The FIFO proofs of ``make formal-ci``, the gate-level bench of the
       receive front's netlist, the Front-end reset paragraph of the interface
       specification for the lane events of the one-cycle window that no
       two-state run can show; ``unit/afe`` afe_fe_reset_midcycle_*
       (failed on the earlier FIFO), afe_fe_reset_short_*, afe_fe_reset_*;
       ``tb`` reset_lane*
   * - 51
     - A line aborted one cycle after its first pulser edge, before its first
       summed slot since reset, stopped about half of the runs from random
       power-up states on the live-weight assertion of ``jbf_sum_checker``,
       which judged the unset weight sums of the abort token
     - moderate
     - The property judges slot totals only. No other bound checker judges a
       payload that the design leaves unset on abort or idle tokens
     - ``tb`` ctl_abort_first_slot_1 to _6 (three of six failed before)
   * - 52
     - ``make synth`` turned recovery and removal off whenever no parasitics
       were read, so the release of the core reset to the reset pins of
       every unit was timed by no run
     - moderate
     - Both checks are on in every run. Before placement a reset net of more
       than 64 pins is taken as a buffered tree of 500 ps at most and 83 ps
       at least, with a 60 ps transition
     - ``make synth``: +1,077.5 ps recovery on the core reset tree, +55.6 ps
       worst removal, no failing endpoint
   * - 53
     - A listed known failure counted as expected whenever its log ended in a
       count of failed checks, so ``lag_wide_mla`` with samples that differ
       from the bit-exact model beside its SNR miss passed CI
     - moderate
     - Each listing names the tag of the check it fails, and the runner fails
       a listed test on any other failed check
     - ``make test`` (``tb`` lag_wide_mla reports KNOWN on its ``snr-beam``
       check); shown once on a copy with one model sample perturbed, which
       the runner reported as FAIL
   * - 54
     - With ``RUN`` clear, a ``CMD.ABORT`` that completed after
       ``CMD.SINGLE`` and before the frame's first firing left the single
       request set, so entry 0 fired about 440 cycles later and the whole
       frame ran with normal packets
     - moderate
     - The abort clears the request in ``jbf_seq``, and a ``SINGLE`` in the
       same write still starts a frame. ``jbf_seq_checker`` asserts that a
       frame starts only with ``RUN`` set or a single frame wanted
     - ``tb`` ctl_abort_single_1 to _9 (_1 to _7 failed before);
       ``unit/seq`` seq_abort_single and seq_abort_single_seed2 (both failed
       before); mutant M36; the gate-level bench of the sequencer's netlist
   * - 55
     - With one line open, ``jbf_out`` gave every out-of-window event to
       that line, even in its first 512 cycles. The events of a decimated
       line's tail rounds, read after its trailer, set bit 19 in the
       trailer of the line fired at the next round boundary
     - moderate
     - With one line open, an event that arrives less than 512 cycles after
       its fire marks no line, and ``jbf_out_checker`` requires the same
     - ``tb`` lag_tail_after_close (failed before), lag_tail_abort;
       ``unit/out`` out_oow_recent (failed before), out_oow_boundary
       (events on the cycles where the rule changes); mutants M37 to M39. The
       gate-level bench of the ``jbf_out`` netlist now drives line events
       and checks trailer bits 18, 19 and 21
