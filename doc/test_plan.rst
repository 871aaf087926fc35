Test plan
=========

Juterbog-BF is verified against one transaction-level reference model in C++
(``dv/model``), written from the specification in ``doc/interface.rst``. The
model has a double-precision mode, which uses the exact geometry, weights and
kernels with no rounding, and a bit-exact mode, which follows every width and
rounding of the specification. Every top-level test compares each packet with
the bit-exact model sample for sample, in the packet's own format. The scene
tests run in the wide format and also compare each packet with the
double-precision model. Each requires 70 dB over its whole output and on every
line and beam with its output word, and reports the figures of the 16-bit
format beside, from the bit-exact model (Beamforming, Test scenes). Every
scene sets its gain trim from its probe's band (Demodulation, Scaling and
headroom) and requires that no demodulator stage clamps.

Two checkers are bound into every top-level build. ``jbf_retire_checker``
recomputes each beam sample from the echo samples, delays and weights that
``jbf_sum`` actually consumed. ``jbf_geometry_checker`` compares every delay,
phase and weight used with a stateless model of the geometry and fails on the
first delay more than 1/16 RF sample from the exact one, from 5 mm on. The
front-end, pulser and application-processor models in ``dv/tb`` drive the
ports, check every pulser pin against the transmit model and account for
every fired line on the stream.

Running the tests
-----------------

``make test`` builds each test directory once and runs its tests on fixed
seeds, with assertions on and X values randomized. ``make test UNIT=tb`` runs
the top level only, and ``TEST=glob`` picks tests by name. Runs too long for
CI are listed in ``long*.txt`` files and run by ``make test-long``. A test that
is expected to fail is listed, with its reason, in ``dv/known_failures.txt``.
It still runs, and it is reported as ``KNOWN``.

``make coverage`` runs the suite again with line, branch and cover-point
coverage and sums it over all runs. The target is 90% of the RTL's lines and
branches and of the cover points below. Checker modules are not counted.

Features and their tests
------------------------

Test names are the directory and the name in its list, for example
``tb/bmode_point_4beam``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature or requirement
     - Tests
   * - Use case 1: focused B-mode, four MLA beams, linear array, 70 dB
     - ``tb``: bmode_point_1beam, bmode_point_4beam, bmode_speckle_4beam,
       bmode_frame_short (TREADY at 60%); bmode_frame64 (64 lines in the wide
       format, long run);
       bmode_budget (error budget of the model, stage by stage)
   * - Echoes of the front-end model, each element's from its own first
       edge
     - ``tb``: echo_parts (a 45 degree diverging wave and a -15 degree plane
       wave, built frame by frame as the elements fire, against the whole
       firing added at once, and frames built ahead of the pulses, whose
       echoes must be reported lost)
   * - Use case 2: phased array to +-45 degrees and 30 cm, delay bound
     - ``tb``: usecase_sector; mla_sector_30cm (lines at 0 and +-45 degrees
       to 30 cm with a focus at 80 mm and four beams at spacing 45, the line
       pitch of a 128-line sector; no line reported, no pair lost, every
       sample bit-exact); usecase_sector_30cm (long run, four beams at
       spacing 45); ``unit/delay`` delay_phased, delay_full_depth,
       delay_sector_edge, delay_longest (4,095-sample lines at the deepest
       focus, with the error of the sine and cosine alone checked against
       its bound on every pair)
   * - Use case 3: plane and diverging waves, swap in mid-scan
     - ``tb``: usecase_plane, usecase_plane_3m5 (a 3.5 MHz probe),
       usecase_diverging, stream_swap, stream_swap_twice,
       stream_swap_twice_gap (two requests in one frame make one swap),
       stream_copyback (every register and table access during the copy-back,
       and its length against the specified bound), stream_swap_idle (a swap
       while idle, with ``STATUS`` and firing-table reads set up in the cycles
       before and at which the specification shows it, and at the end of its
       copy-back), ctl_abort_swap;
       usecase_plane_16, usecase_diverging_16, stream_swap_long (long runs);
       swap_idle_single and swap_idle_run (after a swap while idle, SINGLE and
       SWAP in one write, or SWAP and then RUN, take the new list with the idle
       timing), swap_fresh_hold (a swap requested during the copy-back of an
       idle swap waits for the end of the frame that swap opened);
       ``unit/seq`` seq_swap, seq_swap_freeze, seq_swap_drop,
       seq_swap_idle_single, seq_swap_idle_run, seq_swap_invalid (an invalid
       entry 0 ends the frame that a swap opened)
   * - Curved arrays
     - ``tb``: usecase_curved; ``unit/delay`` delay_curved; ``unit/tx``
       tx_curved, tx_curved_ties (focused firings steered past 45 degrees
       whose direction sine or cosine lies exactly half way between 22-bit
       steps)
   * - Read lag and ring limits
     - ``tb``: lag_wide_mla, lag_linear_ends, corner_before_start,
       corner_past_ring, aperture_entry, lag_range_report (a line that does
       not fit the ring raises the sticky bit, the interrupt and its own
       trailer's flags), ring_newest_taps (weighted taps on ring indices R
       and R + 1 of the read round, on a line whose lag is clipped at 4,095
       and which must carry the lag-range report; every pair the model loses
       must belong to a reported line), lag_tail_after_close (the tail
       rounds of a decimated line that does not fit the ring are read after
       its trailer, and their out-of-window events must not mark the line
       fired at the next round boundary), lag_tail_abort (the same for an
       aborted line, where the next line fires only after the aborted
       line's last event, so that this fault cannot show);
       lag_linear_ends_30cm and
       lag_wide_mla_deep (long runs; the second has spacing 255 and a focus at
       150 mm, past the ring limit of Geometry, Accuracy and limits for its
       line at 30 degrees, which must raise ``ERR.LAG_RANGE``, the interrupt
       and its trailer flag while the line at 0 degrees fits, and
       ``OOW_COUNT`` must equal the pairs the model loses on the reported
       line); ``unit/delay`` delay_mla_reach,
       delay_lag_boundary, delay_lag_range, delay_lag_clip (lags of 4,095,
       4,096 and 4,097 rounds before the clip, only the first fitting);
       ``unit/lag`` (10,000 random legal lines, the bound against the exact
       delay excess of every weighted pair, with the count of lines that lose
       no pair and are still reported, and lag_sweep_limit, 2,500 lines moved
       by ``SYS_OFFSET`` to within six rounds of the lag limit)
   * - System offset calibration
     - ``tb``: calibrate, calibrate_linear_* and calibrate_phased_* (0, +-20
       and +-45 degrees, against the value the receive-front timing
       predicts), calibrate_model_linear and calibrate_model_phased (the
       procedure on the model alone)
   * - Error budget of each scan, stage by stage
     - ``tb``: bmode_budget; budget_sector, budget_curved, budget_plane,
       budget_diverging, budget_wide_mla, budget_aperture_entry (long runs);
       scene_budget_* (the budget of each scene test's own frame, long runs)
   * - Receive front: acquisition, slip, missing, lost, overflow, skew
     - ``tb``: fault_slip_late, fault_slip_early, fault_missing_1,
       fault_missing_3, fault_lost, fault_overflow, fault_skew_*,
       fault_disagree_ahead, fault_disagree_behind, fault_reacquire,
       fault_reacquire_command, fault_disagree_first_ahead,
       fault_disagree_first_behind, acquire_residue_0 to acquire_residue_3,
       receive_overflow (refused frames on consecutive frame edges, each
       pulse against the model), receive_stuck (a lane stuck on one index
       never rejoins), receive_lost_stuck (a lost lane that then sends one
       index refuses a frame at each index wrap, which sets
       ``LANE_ERR.OVERFLOW``, ``ERR.LANE`` and the interrupt but marks no
       line, while the other lanes stay bit-exact), receive_recover (a
       recovered lane rejoins after the specified run);
       ``unit/afe`` (52 tests against a model of the receive front, overflow
       bursts, stuck lanes and disagreeing indices among them, with the
       ``event.mark`` pulse of every lane compared cycle by cycle; the
       search_timeout seeds 5, 11, 15, 17 and 26 refuse a frame during the
       acquisition, which must raise an overflow pulse and mark no line) and
       ``unit/afe_narrow`` (the same bench on two lanes of two channels, with
       search_timeout seeds 12, 13, 16, 20 to 23 and 27 refusing a frame
       during the acquisition). The rejoin run is also asserted in
       ``jbf_afe_checker`` in every test
   * - Resets of each domain alone, in mid-traffic, and an access in the first
       cycle after each
     - ``tb``: reset_core, reset_lane, reset_lane_0, reset_lane_7, regs_reset;
       ``unit/afe`` afe_core_reset_*, afe_fe_reset_*, afe_fe_reset_midcycle_*
       (a front-end reset between two core edges changes no core-domain state
       before the next one), afe_fe_reset_short_* (a front-end reset pulse
       that no core edge sees empties the lane's FIFO and loses the lane);
       ``unit/out``
       out_reset_mid_packet; ``unit/echo`` echo_reset; ``unit/demod``
       demod_reset
   * - Sequencer: trigger, PRI, freeze, single frame, run, abort, invalid
       configuration
     - ``tb``: ctl_trigger, ctl_pri_stretch, ctl_freeze, ctl_single_run,
       ctl_abort, ctl_abort_sweep, ctl_abort_first_slot_* (an abort that
       completes one cycle after the first pulser edge of a single frame's
       only line, from six random power-up states: the packet must be a
       header and an aborted trailer with no sample, and the next frame's
       line must equal the model), ctl_abort_single_* (an abort of a single
       frame with ``RUN`` clear before its first firing, in each wait: no
       pulse, no packet, ``SCANNING`` clear, and the next frame keeps the
       index; ``SINGLE`` and ``ABORT`` in one write scan one frame),
       ctl_invalid; ``unit/seq`` (seq_abort_single and its seed2 line abort
       in every wait, on a loss of the cadence and with ``SINGLE`` in the
       same cycle)
   * - Registers and tables, accesses that meet the sequencer or the copy-back
     - ``tb``: regs_access, regs_fields (a value of its own in every scan
       register and firing-table word, read back after all are written,
       counters that keep no write data and clear on a write of any strobes,
       byte strobes on ``ERR`` and ``LANE_ERR``, and ``LANE_EN`` taking effect
       at the next acquisition), ctl_table_access; ``unit/regs``
       (regs_copyback and regs_copyback_2 time the copy-back against its
       bound)
   * - Output formats: wide packing, a format change at every phase of a
       line, aborts and copy-backs, saturation, clamp marks
     - ``tb``: stream_format_swap, stream_format_copyback, ctl_abort_format
       (every packet parsed by its own header and compared in its own
       format), stream_format_backpressure (TREADY low just under and just
       over the coverage of each format), stream_format_saturation,
       stream_clipped (a tone at a trim past the rule's limit and at the
       rule's trim for its band, each in both formats: ``ERR.CLIPPED`` and
       the Clipped flags must follow the model's clamp count over the
       frame's own rounds, which must be nonzero at the first trim and zero
       at the rule's), stream_bmode_wide_8 (eight lines of use case 1, TREADY
       at 60%); ``unit/out`` out_wide_basic, out_wide_stall, out_fifo_points
       (the truncation point of each format), out_event_timing, out_clip_flags,
       out_format_mixed_1 and out_format_mixed_2; ``unit/post``
       post_clamp_limits (each format's limits and rounding ties),
       post_wide_*, post_format_*
   * - Gain trim from the probe's band and the demodulator clamps
     - ``tb``: headroom_above and headroom_below (full-scale tones at the
       band's lowest frequency, with f_lo + fc at 6.1 and 4.5 MHz, at the
       rule's trim: no clamp), headroom_crossed (the lower band's tone at the
       higher band's trim clamps the ring word: ``ERR.CLIPPED``, the interrupt
       and the Clipped flag of the open line, and no flag on lines fired after
       the clear), headroom_offset_300, _1500 and _2500 (a front-end offset
       with the DC removal off), usecase_plane_3m5 (a judged plane-wave scene
       on a 3.5 MHz probe), model_selftest (the rule against its stated
       figures and against abrupt full-scale tones in double precision);
       ``unit/demod`` demod_clip_trim, demod_clip_hb1, demod_clip_ring,
       demod_clip_rule; ``unit/regs`` regs_clipped, regs_wide
   * - Output stream: truncation, dropped lines, ready held low past the FIFO
     - ``tb``: stream_backpressure, stream_backpressure_long (long run);
       ``unit/out`` (out_flags also drives overflows of lanes that are down,
       which must mark no line; out_oow_split_1 and out_oow_split_2 give
       out-of-window events to both the older and the younger of two open
       lines, on either side of the 512-cycle split; out_oow_recent sends
       them to a line left open alone, which they must not mark in its
       first 512 cycles and must mark after them; out_oow_boundary places
       single events at ages 511 and 512 of a lone line and of the younger
       of two, in the cycle of a fire and the cycle before it, on the older
       line's close token and the two cycles after it, and after a reset)
   * - Random legal configurations, channel map and dead elements, windows,
       directivity, gain saturation
     - ``tb``: random_seed_1 to random_seed_4, random_map_dead,
       random_window_rect, random_window_hann, random_window_tukey,
       random_directivity, random_gain_saturation, random_truncate_1 and
       random_truncate_2 (a stall that truncates packets); random_long_*
       (long runs). Each runs point echoes at -6 dBFS and speckle at -20 dBFS
       RMS, with the output gain from the bit-exact model at half of full
       scale (Beamforming, Test scenes), checks its whole output and every
       line and beam before the output word against the double-precision
       model at 70 dB, and checks that no output saturates unless the test
       asks for it
   * - Two identical firings give identical output
     - ``tb``: repeat_firing, repeat_firing_odd (NCO phases half a turn
       apart), repeat_firing_5mhz (NCO phases that differ, bit-exact against
       the model only)
   * - Demodulator and its filters
     - ``unit/demod`` (bit-exact against an independent model, and the
       frequency response from 1 to 10 MHz)
   * - Echo ring: a write and a window read on one bank, the oldest and the
       first overwritten sample
     - ``unit/echo`` echo_directed, echo_directed_2, echo_random; the
       no-read-and-write assertion of ``jbf_echo_checker`` runs in every test;
       ``make formal-ci`` ring deep and deep_late (256 samples, unbounded by
       k-induction: a tap is held exactly when it must be, and a tap that is
       not held reads zero and is flagged), ring lap_cover (8 samples: an
       unheld read of a lapped index and a held read of an index that
       replaced a held one), path_ring_wrap
   * - Bound checkers of the sequencer, post filter, demodulator and output
       stream
     - Every test of ``unit/seq``, ``unit/post``, ``unit/demod``, ``unit/out``
       and ``tb`` runs them. Each checker forms its expectation from its own
       ports: ``jbf_seq_checker`` counts fires and closed lines (swap hold, a
       swap only with no line outstanding, at most two outstanding lines),
       ``jbf_post_checker`` predicts every output token 21 cycles after its
       input from its own queue of fired lines, ``jbf_demod_checker`` forms
       each saturating stage's value from the stage's inputs, and
       ``jbf_out_checker`` checks TLAST, the FIFO room rules and the header
       and trailer fields against its own record of fires and transfers. When
       the checkers were written, every new assertion was shown to fire on a
       one-line fault in a copy of the RTL. Those runs are not part of CI.
   * - Beamforming sum, interpolation and rotation
     - ``unit/sum`` (bit-exact, every phase and fraction in sum_sweep, SNR
       against double precision)
   * - Post filter centring and output gain
     - ``tb``: post_centre (a reflector's peak on output r / D at D = 1, 2, 4
       and 8, packets against the model); ``unit/post`` post_centre_*,
       post_accuracy_*, post_gain_*
   * - Sample path: every front-end sample enters the ring once and in order
     - ``make formal-ci`` (see ``dv/formal/README.rst``), with the ring proved
       unbounded at 256 samples and a 16-bit index (k-induction, smtbmc
       boolector) and at 8 samples as a quick check

Cover points
------------

``dv/checkers/jbf_plan_cover.sv`` holds the cover points of this plan. It is
bound into ``jbf_top`` and watches the nets between the units. Each point
names a situation that at least one top-level test must reach.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Points
   * - Firings
     - each transmit mode, each array type, one to four beams, each window,
       each decimation rate, a firing in triggered mode
   * - Sequencer and tables
     - abort, freeze, swap applied, an APB access during the copy-back, PRI
       stretch, early trigger, invalid configuration
   * - Receive front
     - acquisition, slip, missing frame, lost lane, overflow, silent lane, a
       front-end reset while the schedule runs
   * - Echo ring
     - a weighted tap before the firing's first sample, an out-of-window pair,
       a dead element inside the aperture
   * - Output and registers
     - saturation, truncation, a dropped line, TREADY low for longer than the
       output FIFO holds, PSLVERR, the interrupt
   * - Output formats
     - a wide line, a format change between consecutive lines, a truncation
       of a wide line, a saturation in the wide format, a demodulator clamp
       while a line is open
