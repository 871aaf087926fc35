# Juterbog-BF

Juterbog-BF is a 128-channel digital ultrasound transmit and receive
beamformer for the imaging ASIC of a handheld probe. It takes eight 16-channel
front ends of 14-bit samples at 37.5 MS/s, demodulates every channel to
complex baseband at 9.375 MS/s, keeps 256 baseband samples of every channel in
an echo ring of single-port RAM macros, and forms up to four receive beams per
firing with delays and apodization weights recomputed for every output sample.
The beamformed lines leave as packets on a 64-bit AXI4-Stream. The block is
written in SystemVerilog, tested with a C++ Verilator testbench and taken to
ASAP7 by the OpenROAD flow, with the core clock at 600 MHz.

```
            8 x frame clock                           core clock, 600 MHz
 front end ---------> jbf_afe ---> jbf_demod ---> jbf_echo ---------------+
 (x8, 16 ch)         8 async FIFOs  DC, gain,      16 macros per lane     |
                     alignment      NCO, 2 x HB    window read per cycle  |
                                                       ^                  v
                   jbf_seq ---> jbf_delay ---> jbf_apod                jbf_sum ---> jbf_post ---> jbf_out ---> AXI4-Stream
 APB4 ---> jbf_regs   |          R recurrence   F-number, window        interpolate  decimate     line packets
                      |          sqrt unit      renormalization         rotate, sum  gain         FIFO, truncation
                      +-------> jbf_tx ---> 128 pulser pairs
```

## Features

- Eight receive lanes of sixteen time-multiplexed channels on one fixed
  schedule with no stalls: a 16-cycle slot per frame, a 64-cycle round per
  output sample of every beam.
- Per-lane asynchronous FIFOs with a two-way reset handshake, alignment by
  frame index, slip, missing and lost-lane handling, channel map and
  dead-element mask.
- Demodulation with DC removal, gain trim, NCO mixing and two SciPy-designed
  half-band decimators.
- Echo ring of 256 complex samples per channel in 128 single-port 256x32
  macros, interleaved by sample so that a four-sample window is read every
  cycle while a write lands every fourth cycle.
- Receive delays from an exact integer range recurrence (the square root of
  the squared distance by conditional subtraction, with three more root bits
  from the remainder), resynchronized at each line start from a shared
  pipelined square-root unit, and unbiased window positions in 1/512 of a
  baseband sample.
- Dynamic aperture from an F-number and a directivity limit, rectangular,
  Hann and Tukey windows, renormalization around dead and out-of-window
  elements.
- Four-tap fractional-delay interpolation at 1/512 of a sample, phase
  rotation on all 16 phase bits, weighting and a cross-lane adder tree shared
  by up to four MLA beams.
- Post filter with decimation by 1, 2, 4 or 8, each output centred on its own
  baseband sample, and output gain.
- Line packets with header and trailer, truncation and whole-line drop that
  are always reported.
- Focused, plane-wave and diverging-wave transmit with per-element delays at
  one-cycle resolution and three-level pulse patterns on 128 pulser pairs.
- APB4 registers with shadow scan registers, a shadowed 1,024-entry firing
  list that swaps at a frame boundary, sticky errors and an interrupt.

The specification is doc/interface.rst, the test plan doc/test_plan.rst and
the design review table doc/design_review.rst. The software header is
sw/jbf_regs.h.

## Running

The tests need Verilator, slang, Yosys, SymbiYosys and Python 3 with NumPy
and SciPy.

```
make lint       # Verilator -Wall and slang on the full, two-lane and formal builds
make elab       # Yosys: no latch, combinational loop, undriven or multiply driven net
make test       # unit and top-level tests, closing with "N passed, N failed"
make coverage   # the same tests with coverage builds, against 90% of lines, branches and cover points
make mutants    # the 30 deliberate test bugs of dv/mutants/table.rst against their tests
make formal-ci  # the proofs that fit CI, and the simulation of every property
make formal     # every proof of the sample path, about 45 minutes
make test-long  # long top-level runs outside CI (dv/tb/long*.txt)
make synth      # ASAP7 synthesis of the full build, unit netlists stitched and timed whole
make pnr        # ASAP7 layout of the two-lane build, unit by unit
```

CI runs `bash .ci/run`, which installs what it needs and calls
`make lint elab formal-ci mutants coverage test`. The test command is
`make test`.

## Measured results

Every figure names the make target that measured it. Top-level figures come
from `make test UNIT=tb` (CI runs) or `make test-long UNIT=tb` (long runs), and
SNR is the power of the double-precision model's output over the power of the
difference, over a whole line and beam, for the worst line of the test. The
echo levels are those of doc/spec/beamform.rst, Accuracy.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Use case 1, top level, against the double-precision model (worst line) | 73.6 dB (points, one beam), 71.5 dB (points, four beams), 70.7 dB (speckle, four beams), 71.5 dB (TREADY 60%) | 70 dB | `make test UNIT=tb TEST='bmode_*'` |
| Use case 1, top level, against the bit-exact model | every sample equal, and every beam sample equal to the retire checker's recomputed sum of what was consumed | exact | `make test UNIT=tb` |
| Use case 1, 64-line frame of continuous input at 46 mm, TREADY 60% | 64 complete packets, no drop or truncation, 143,360 samples bit-exact; SNR 69.7 dB on the worst line (25 minutes) | no sample dropped; 70 dB | `make test-long UNIT=tb TEST=bmode_frame64` |
| Use case 2, phased array to +-45 degrees, four MLA beams | worst delay 1.23 fine units (0.0096 RF sample) over 5.5 million delays to 30 cm, every sample bit-exact; SNR 67.9 dB (depth 400), 69.4 dB (30 cm, before the demodulator was widened) | 1/16 RF sample (8 fine units); 70 dB | `make test UNIT=tb TEST=usecase_sector`, `make test-long UNIT=tb TEST=usecase_sector_30cm` |
| Use case 3, plane and diverging waves | worst delay 1.30 fine units; every pulser pin matches the transmit model; SNR 61.6 dB (plane), 63.4 dB (diverging) | 1/16 RF sample; 70 dB | `make test UNIT=tb TEST=usecase_plane`, `usecase_diverging` |
| Use case 3, firing-list swap in mid-scan | every swap takes effect at the next frame, never within one (random point, last line, last line dropped, during the copy-back) | next frame | `make test UNIT=tb TEST=stream_swap` |
| Worst delay error against exact geometry, unit sweeps | 0.018 RF sample from range zero, 0.016 from 5 mm, over linear, curved and phased arrays, all three modes, +-45 degrees and 30 cm | 1/16 RF sample | `make test UNIT=delay` |
| Beamforming sum against its double-precision model | 80.3 dB on point targets, 78.9 dB on speckle (84.5 and 81.6 dB with every element live) | 70 dB | `make test UNIT=sum` |
| Demodulator response, 1 to 10 MHz | passband within 0.0030 dB, rejection at least 74.0 dB | 0.05 dB, 70 dB | `make test UNIT=demod` (demod_response) |
| Post filter centring at the top level | a reflector at baseband sample 192 peaks at output 192.03, 96.01, 48.00 and 24.00 at decimation 1, 2, 4 and 8, packets bit-exact | r / D | `make test UNIT=tb TEST=post_centre` |
| Output stream under backpressure | every fired line is a complete packet, a marked truncated packet or a counted drop | no line lost silently | `make test UNIT=tb TEST=stream_backpressure` |
| Coverage of the RTL over the whole suite | 98.4% of lines, 97.8% of branches, 46 of 46 cover points (checker modules not counted, no exclusions) | 90% | `make coverage` |
| Mutants (deliberate test bugs) | 28 caught by their unit tests, M23 proved equivalent by eqy, M17 waived (known issue 22) | every one caught, at most two waived | `make mutants` |
| Sample path: FIFO (depth 4, both clock domains) | proved, unbounded (abc pdr) | proof | `make formal-ci` |
| Sample path: frames through the receive front | proved, unbounded (abc pdr, 22 minutes) | proof | `make formal` |
| Sample path: ring writes land once, in place, and reads return them, no macro read and written at once | proved to 52 cycles (abc bmc3) at pair latencies 3 (in CI) and 9 | proof | `make formal-ci`, `make formal` |
| CI run | passed in 37 minutes on 8 cores with an empty HOME: lint and elaboration 2 minutes, the CI proofs and the mutants 19, coverage 11, tests 6; 223 tests pass and 8 listed failures fail as expected | half an hour | `bash .ci/run` |

Synthesis of the full build (8 lanes, 16 channels, 4 beams) by `make synth`:
each unit is synthesized to its own netlist, three at a time, the netlists
are stitched under jbf_top, and OpenSTA times the whole netlist with the one
SDC, setup at the slow corner (WC) and hold at the fast corner (BC), with
ideal clocks before placement. The run took 49 minutes on a loaded 8-core
machine. The figures below are from the RTL before the demodulator's extra
fraction bit (known issue 12) and the last receive-front fixes.

| Figure | Result | Target |
| --- | --- | --- |
| On-chip memory (RAM macros) | 1,114,112 bits in 136 fakeram7_256x32 | at most 1.1 Mbit (1,153,434 bits) |
| Storage held in flops | 319,018 bits, no latches | reported |
| Cells and area | 2,313,464 cells, 358,391 um^2 | reported |
| Worst setup, clk at 600 MHz (WC) | +225.8 ps, from `apb_paddr` to the shadow pattern registers in jbf_regs | no negative slack |
| Worst setup, frame clocks at 37.5 MHz (WC) | +1,414 ps, the reset crossing inside each front-end FIFO | no negative slack |
| Worst hold (BC) | +20.9 ps, echo read address to the macro | no negative slack |
| Failing endpoints | none, setup or hold | none |

| Unit | Cells | Area (um^2) | Flop bits | Macro bits |
| --- | --- | --- | --- | --- |
| jbf_demod | 516,360 | 86,609 | 134,822 | 0 |
| jbf_sum | 532,021 | 59,971 | 19,607 | 0 |
| jbf_echo | 88,258 | 55,717 | 13,073 | 1,048,576 |
| jbf_delay | 419,298 | 54,492 | 53,613 | 0 |
| jbf_apod | 281,961 | 34,566 | 27,174 | 0 |
| jbf_tx | 168,937 | 19,794 | 12,452 | 0 |
| jbf_regs | 95,231 | 16,023 | 18,996 | 65,536 |
| jbf_post | 111,329 | 15,752 | 18,690 | 0 |
| jbf_afe | 84,451 | 13,228 | 17,703 | 0 |
| jbf_out | 11,747 | 1,766 | 2,461 | 0 |
| jbf_seq | 3,862 | 471 | 423 | 0 |

## Known issues

Each line is one open item, with its reason. Failing tests listed here are
also in dv/known_failures.txt, so they run in CI without failing it.

1. `tb/usecase_sector` reaches 67.9 dB against the double-precision model,
   below 70 dB, and its steered calibration line gives a `SYS_OFFSET` of 574
   against the 656 that the receive-front timing predicts. Every delay is
   within bound and every sample bit-exact. The cause is not found yet.
2. Plane and diverging firings reach 61.6 and 63.4 dB (`tb/usecase_plane`,
   `tb/usecase_diverging`; 62.1 and 63.7 dB over 16 angles in the long runs),
   below 70 dB. The error budget was measured for use case 1 only.
3. `tb/lag_wide_mla` (58.5 dB) and `tb/aperture_entry` (63.5 dB) are below
   70 dB with every sample bit-exact and no pair lost. Not analysed yet.
4. The read lag takes the whole array's extent from the line's origin, so
   off-centre lines at shallow depth read near elements more than 255 rounds
   late and lose weighted pairs (`tb/usecase_curved`, `tb/lag_linear_ends`,
   and the long runs `lag_linear_ends_30cm` and `lag_wide_mla_deep`). The
   specification's limits rule these scans out, although the requirements
   call for curved arrays and steering to +-45 degrees. An aperture-aware
   bound is needed.
5. `tb/random_window_tukey` fails in the testbench: it expects a trailer's
   out-of-window flag from the line's own pairs only, while the specification
   also marks a line fired right behind a line whose last pairs were out of
   window. The samples are bit-exact.
6. The short use-case-1 tests pass with little margin (70.7 dB on speckle). The largest
   remaining terms are the delay and phase geometry and the 16-bit output
   rounding, and the demodulator term falls with the echo level.
7. The 64-line frame of use case 1 (`bmode_frame64`, a long run of 25
   minutes) reaches 69.7 dB on its worst line, 0.3 dB short of 70 dB, with
   every sample bit-exact. Its shorter CI version, `bmode_frame_short`,
   passes at 71.5 dB.
8. The synthesis figures above come from the RTL before the demodulator's
   extra fraction bit and the last receive-front fixes. `make synth` takes
   about 50 minutes and was not run again.
9. `make pnr` has not completed a unit. jbf_seq of the two-lane build
   finished global placement in 55 minutes and was stopped. The small units
   of the two-lane build are bound by their pins, and only seq and out have a
   die sized for them.
10. The gate-level test of the synthesized netlist in Icarus has not been run.
11. Storage held in flops is far above the plan's estimate of about 90 kbit,
    mostly the demodulator's filter histories (about 143 kbit, 89% of which
    the specified filters need) and the pair state of jbf_delay (about
    56 kbit).
12. After the demodulator was widened by one fraction bit, its filter
    multipliers are 17 x 15 bits (one operand past the 16 x 16 rule). Their
    timing at 600 MHz has not been measured.
13. The FIFO is proved at a depth of 4 only (8 and 16 did not converge), the
    ring proof is bounded at 52 cycles and reaches no index wrap, and the
    unbounded front proof (22 minutes) and the late ring runs are in
    `make formal` only, not in CI. The FIFO's overflow pulse can merge two
    overflows that arrive close together.
14. No top-level test places a weighted tap on the newest ring indices (R
    and R + 1 of the read round); only the unit echo tests reach them.
15. The receive-front text leaves some points open: whether the acquisition
    timeout count restarts when the search returns to the wait, whether the
    search rules apply in the timeout cycle, what a left-out lane keeps in its
    FIFO before the match, what REACQUIRE does in the cycle after it during a
    wait or search, and the write count of a channel whose last index before
    a re-acquisition was 65,535. The model's choices agree with the design
    in every test run.
16. The unit receive-front bench has no scenario with disagreeing frame
    indices, so the search timeout is tested at the top level only, and the
    two-channel unit runs (dv/unit/afe/run.sh) are not in CI.
17. A lane stuck on one frame index rejoins for one slot every 256 frames and
    then raises LOST again, as the specification states.
18. The random-configuration tests use weak echoes (peaks of 100 to 2,600),
    no seed truncates a packet, and their scoreboard finds round 0 by trying
    nine alignments on the first line.
19. Two identical firings giving identical output, and two swap requests in
    one frame, are tested at unit level only.
20. The duration of the firing-table copy-back is not specified (about 260
    cycles are observed).
21. rtl/jbf_tx_prep.sv (685 lines without comments and blank lines),
    jbf_delay.sv (643), jbf_delay_setup.sv (618) and jbf_delay_beam.sv (607)
    are at or past the guide of about 600 lines and are not split.
22. Mutant M17 survives and is waived (dv/mutants/waivers.txt): it moves the
    read-lag bound by one fine unit, which the unit sweeps do not expose.
23. CI takes about 37 minutes on 8 cores, past the aim of half an hour,
    mostly the mutants (each rebuilds its unit) and the coverage builds. On
    a 2-core machine it would take far longer.
