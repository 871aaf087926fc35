# Juterbog-BF 1.0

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

## Release 1.0

Version 1.0 is the first release of the block, and the `ID` register reads
0x4A424610 (block "JBF", version 1.0). It contains the RTL of every unit
(rtl/, listed in rtl/jbf.f), the C++ Verilator testbench with its
transaction-level model, unit benches, proofs and deliberate test bugs
(dv/), the specification (doc/interface.rst and doc/spec/), the test plan and
design review table (doc/), the register header sw/jbf_regs.h, and the
synthesis and layout set-up for the OpenROAD flow (syn/). Every feature of
the requirements is built. The table gives each acceptance figure of the
requirements beside the figure measured on this release and the make target
that measured it. Three scenes miss the 70 dB figure, two by the rounding of
the 16-bit ring sample and one random configuration by the rounding of its
weights, and three of the seven units that are laid out by their submodules
(jbf_tx, jbf_delay and jbf_regs) have not been laid out on the present flow,
so `make pnr` has not passed. The Known issues list states these with the
rest of what is open.

| Acceptance figure | Measured on 1.0 | Measured by |
| --- | --- | --- |
| Use case 1: beamformed IQ equals the double-precision model at 70 dB SNR or better on point targets and speckle | 83.4 to 85.5 dB on the worst line and beam of the four B-mode scenes, every sample bit-exact against the bit-exact model | `make test UNIT=tb TEST='bmode_*'` |
| Use case 1: no sample dropped over a 64-line frame of continuous input | 64 complete packets at TREADY 60%, 143,360 samples bit-exact, 84.5 dB on the worst line | `make test-long UNIT=tb TEST=bmode_frame64` |
| Use case 2: every delay within 1/16 RF sample (8 fine units) of the exact geometry from 5 mm, to +-45 degrees and 30 cm | worst 0.053 fine units (0.0004 RF sample) in the 30 cm sector scans through jbf_top, 0.0008 RF sample in the unit sweeps | `make test UNIT=tb TEST=mla_sector_30cm`, `make test-long UNIT=tb TEST='usecase_sector_30cm'`, `make test UNIT=delay` |
| Use case 3: plane and diverging waves at up to 16 angles meet the same bounds | worst delay 0.041 fine units; 70 dB met on every line but one of the 16-angle plane frame (68.4 dB, Known issues 1) | `make test-long UNIT=tb TEST='usecase_*_16'`, `TEST='usecase_*_deep'` |
| Use case 3: a firing-list swap issued mid-scan takes effect at the next frame, never within one | every swap at the next frame, at a random point, on the last line, during the copy-back and twice in one frame | `make test UNIT=tb TEST='stream_swap*'` |
| Use case 4: on-chip memory at most 1.1 Mbit, reported with per-unit cell area | 1,114,112 bits in 136 macros, per-unit cells and area in Synthesis | `make synth` |
| Scenes judged at 70 dB beyond the use cases | every one passes but `lag_wide_mla` (69.6 dB on one outer beam, Known issues 1) and the long run `random_long_17` (47.9 dB on its worst line and beam, Known issues 20) | `make test UNIT=tb`, `make test-long UNIT=tb` |
| Coverage: 90% of lines and branches, and every cover point of the test plan | 98.7% of lines, 98.2% of branches, 61 of 61 cover points | `make coverage` |
| Mutants: 30 one-line faults, each caught or proved equivalent, at most two waived | 35 caught, M23 proved equivalent by eqy, none waived (36 in the table) | `make mutants` |
| Proofs of the sample path, each property also run in simulation | all 19 proofs and the 10 simulations of their properties pass | `make formal-ci` |
| Lint and elaboration clean on every build | clean, every waiver with its reason | `make lint`, `make elab` |
| Full design synthesized and timed, no negative slack | +200.7 ps setup at 600 MHz and +1,051.8 ps recovery (WC), +20.9 ps hold and +55.6 ps removal (BC), with the core reset tree at a stated budget; no failing endpoint | `make synth` |
| Layout: every net routed, no router violation, no negative slack at WC and BC | met by jbf_seq, jbf_out, jbf_afe, the jbf_echo lane, and jbf_post (+45.4 ps setup, +8.7 ps hold), jbf_apod (+47.9 and +19.2 ps), jbf_sum (+37.1 and +31.4 ps) and jbf_demod (+1.4 and +19.6 ps) with their submodules as macros; jbf_tx, jbf_delay and jbf_regs not laid out on this flow and `make pnr` not run to the end (Known issues 8) | `make pnr-unit` |
| Synthesized netlist passes one top-level test and leaves reset with every control output known from X in Icarus | not met for the whole design (Known issues 7); four unit netlists of the two-lane build equal their RTL from unknown flops | `make gate` |
| CI within half an hour | 34 minutes on two cores; 18 minutes on eight on an earlier version with 10 fewer tests | `.ci/run` |

## Features

- Eight receive lanes of sixteen time-multiplexed channels on one fixed
  schedule with no stalls: a 16-cycle slot per frame, a 64-cycle round per
  output sample of every beam.
- Per-lane asynchronous FIFOs with a two-way reset handshake and a count of
  every refused frame, alignment by frame index, slip, missing and lost-lane
  handling, a lost lane that rejoins only after a run of in-sequence frames
  and marks no line while it is down, channel map and dead-element mask.
- Demodulation with DC removal, gain trim, an 18-bit NCO, mixing and two
  SciPy-designed half-band decimators, carried three bits below the ring's
  resolution until the last half-band rounds to 16 bits. A rule sets the gain
  trim from the probe's band so that a full-scale echo peaks about 1 dB below
  the top of the ring, and every clamp of the demodulator raises a sticky
  flag and marks the open lines.
- Echo ring of 256 complex samples per channel in 128 single-port 256x32
  macros, interleaved by sample so that a four-sample window is read every
  cycle while a write lands every fourth cycle.
- Receive delays from an exact integer range recurrence (the square root of
  the squared distance by conditional subtraction), resynchronized at each
  line start from a shared pipelined square-root unit, with a per-pair
  correction for the rounding of the point and of the element position
  (programmed to 1/64 fine unit), a root fraction in 1/256 fine unit, window
  positions in 1/16,384 of a baseband sample, and beam points carried with 17
  fraction bits from a 25-bit sine and cosine.
- A read lag per line from upper and lower bounds on the delay excess of
  every pair that can carry weight (each beam's last sample under the
  directivity limit, the elements the F-number admits by then, array ends,
  MLA beams, transmit reach), with a sticky error, the interrupt and a trailer flag for
  a line whose spread does not fit the ring or whose lag passes 4,095 rounds.
- Dynamic aperture from an F-number and a directivity limit, rectangular,
  Hann and Tukey windows placed from the element and aperture-centre
  positions to 1/64 fine unit, renormalization around dead and out-of-window
  elements.
- Four-tap fractional-delay interpolation with coefficients interpolated
  between 512 table points at 1/16,384 of a sample, phase
  rotation on all 16 phase bits, weighting and a cross-lane adder tree shared
  by up to four MLA beams.
- Post filter with decimation by 1, 2, 4 or 8, each output centred on its own
  baseband sample, and output gain.
- Two output sample formats, chosen per line at its fire: 16+16 bits, two
  samples per beat, or the wide format of one complex sample per beat with 16
  fraction bits below the 16-bit LSB, at the same gain and saturation.
- Line packets with header and trailer, a 64-beat output FIFO, truncation and
  whole-line drop that are always reported, and out-of-window flags on the
  line whose pairs missed.
- Focused, plane-wave and diverging-wave transmit with per-element delays at
  one-cycle resolution and three-level pulse patterns on 128 pulser pairs.
- APB4 registers with shadow scan registers, a shadowed 1,024-entry firing
  list that swaps at a frame boundary with a copy-back of at most 264
  cycles, sticky errors and an interrupt.

The specification is doc/interface.rst, the test plan doc/test_plan.rst and
the design review table doc/design_review.rst. The software header is
sw/jbf_regs.h.

## Running

The tests need Verilator, slang, Yosys, SymbiYosys, eqy and Python 3 with
NumPy and SciPy. ccache is used when it is installed.

```
make lint       # Verilator -Wall and slang on the full, two-lane and formal builds
make check-names  # every test that the review table, test plan, README and known failures name exists
make elab       # Yosys: no latch, combinational loop, undriven or multiply driven net
make test       # unit and top-level tests, closing with "N passed, N failed"
make coverage   # make test COVERAGE=1, then the coverage against 90% of lines, branches and cover points
make mutants    # the 36 deliberate test bugs of dv/mutants/table.rst against their tests
make formal-ci  # every proof of the sample path, and the simulation of every property
make formal     # the same set as formal-ci
make test-long  # long top-level runs outside CI (dv/tb/long*.txt)
make synth      # ASAP7 synthesis of the full build, unit netlists stitched and timed whole
make pnr        # ASAP7 layout of the two-lane build: every submodule, then every unit (PNR_UNITS=seq for one)
make pnr-unit   # one unit (PNR_UNIT=apod) after its PNR_MACROS_* submodules, or one submodule
make gate       # unit netlists against their RTL in Icarus, from unknown flops
```

`JOBS=N` sets the cores of test, coverage and mutants, which otherwise use
every core the process may run on. The test command is `make test`. CI runs
`bash .ci/run`, which installs what it needs, starts `make formal-ci` in the
background and runs `make lint`, `make check-names`, `make elab`, `make mutants`,
`make test COVERAGE=1` (the whole suite in coverage builds, with the same
checks and known failures) and `make coverage-report`.

## Measured results

Every figure names the make target that measured it. Top-level figures come
from `make test UNIT=tb` (CI runs) or `make test-long UNIT=tb` (long runs).
SNR is the power of the double-precision model's output over the power of the
difference. The scene tests run in the wide output format, with every
channel's gain trim set from the probe's band by the rule of
doc/spec/demod.rst. A scene test gives the SNR over its whole output (every
line and beam summed) and on its worst line and beam, both with the wide
output word, and passes when both reach 70 dB and every sample equals the
bit-exact model. Beside them it reports the 16-bit format's figures from the
bit-exact model of the same frame, which are not judged: the whole output, and
the worst line and beam before the 16-bit word and with it. The echo levels
and output gains of the test scenes are those of doc/spec/beamform.rst, Test
scenes. The CI figures below are from `make test UNIT=tb` on the 1.0 RTL,
and every long run (`make test-long UNIT=tb`, 53 runs in dv/tb/long*.txt) was
run again on it (9 minutes 28 s on five cores). All pass but `usecase_plane_16`
and `random_long_17` (Known issues 1 and 20), which fail on their listed SNR
checks alone. The figures of the 64-line frame, the 30 cm sector and the
16-angle plane frame were compared with the table and are unchanged. The
other long-run rows were not compared again.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Use case 1, top level, against the double-precision model, wide format (whole output / worst line and beam; 16-bit format beside: whole / worst line before the word / with it) | 85.0 / 84.3 dB (points, one beam; 16-bit 78.5 / 84.3 / 77.8), 84.7 / 83.4 dB (points, four beams; 78.4 / 83.4 / 76.5), 84.4 / 83.8 dB (speckle, four beams; 80.6 / 83.8 / 80.2), 86.1 / 85.5 dB (short frame, TREADY 60%; 79.2 / 85.5 / 78.0), gain trim 1,645 (5 MHz probe) | 70 dB | `make test UNIT=tb TEST='bmode_*'` |
| Use case 1, top level, against the bit-exact model | every sample equal, and every beam sample equal to the retire checker's recomputed sum of what was consumed | exact | `make test UNIT=tb` |
| Use case 1, 64-line frame of continuous input at 46 mm, TREADY 60%, wide format | 64 complete packets, no drop or truncation, 143,360 samples bit-exact; SNR 85.2 dB over the whole output and 84.5 dB on the worst line with the wide word (16-bit format: 79.5 dB, 84.5 dB before the word, 78.5 dB with it) (22 minutes) | no sample dropped; 70 dB | `make test-long UNIT=tb TEST=bmode_frame64`; eight lines in CI: `make test UNIT=tb TEST=stream_bmode_wide_8` |
| Use case 2, phased array to +-45 degrees, four MLA beams (depth 400) | worst delay 0.037 fine units (0.0003 RF sample), every sample bit-exact; SNR 83.6 dB over the whole output and 82.7 dB on the worst line with the wide word (16-bit format: 69.9 dB, 82.7 dB before the word and 68.4 dB with it), gain trim 908 (2.5 MHz probe) | 1/16 RF sample (8 fine units); 70 dB | `make test UNIT=tb TEST=usecase_sector` |
| Use case 2 to 30 cm, four MLA beams at spacing 45 (the line pitch of a 128-line 90-degree sector), 80 mm focus, lines at 0 and +-45 degrees | no line reported, no pair lost, worst delay 0.053 fine units (0.0004 RF sample), every sample bit-exact; SNR 80.2 dB over the whole output and 76.9 dB on the worst line with the wide word (16-bit format: 67.2 dB, 76.9 dB before the word and 64.1 dB with it) | no pair lost; 1/16 RF sample; 70 dB | `make test UNIT=tb TEST=mla_sector_30cm` |
| Use case 2, three lines at 0 and +-45 degrees to 30 cm (depth 3,653) with four beams at spacing 45 and an 80 mm focus | no line reported, OOW_COUNT 0, worst delay 0.053 fine units, every sample bit-exact; SNR 79.4 dB over the whole output and 75.5 dB on the worst line with the wide word (16-bit format: 66.2 dB, 75.5 dB before the word, 62.2 dB with it) | 1/16 RF sample; 70 dB | `make test-long UNIT=tb TEST=usecase_sector_30cm` |
| Use case 3, plane and diverging waves | worst delay 0.036 fine units (plane) and 0.035 (diverging); every pulser pin matches the transmit model; SNR over the whole output and on the worst line with the wide word 78.8 / 70.6 dB (plane, 5 MHz, trim 1,645), 79.6 / 75.2 dB (plane, 3.5 MHz probe, trim 1,307) and 78.9 / 76.2 dB (diverging, 2.5 MHz, trim 908); 16-bit format 74.9 / 70.6 / 67.2, 76.7 / 75.2 / 72.2 and 75.6 / 76.2 / 73.3 dB (whole / worst line before the word / with it) | 1/16 RF sample; 70 dB | `make test UNIT=tb TEST='usecase_plane*'`, `usecase_diverging` |
| Use case 3, 16 angles per frame | every sample bit-exact, worst delay 0.036 fine units (plane) and 0.035 (diverging); SNR over the whole output and on the worst line with the wide word 77.3 / 68.4 dB (plane, missed, see Known issues) and 76.2 / 72.4 dB (diverging); 16-bit format 75.0 / 68.4 / 65.9 and 74.2 / 72.4 / 70.5 dB (whole / worst line before the word / with it) | 1/16 RF sample; 70 dB | `make test-long UNIT=tb TEST='usecase_*_16'` |
| Use case 3 and a linear array to 30 cm, deep lines | SNR over the whole output and on the worst line with the wide word 78.8 / 77.1 dB (plane, 16 angles, depth 1,000), 75.7 / 73.0 dB (diverging, 16 angles, depth 1,000) and 78.6 / 77.9 dB (linear array ends, depth 3,653); 16-bit format 68.3 / 77.1 / 65.8, 67.6 / 73.0 / 64.6 and 62.2 / 77.9 / 61.4 dB; every sample bit-exact | 70 dB | `make test-long UNIT=tb TEST='usecase_*_deep'`, `lag_linear_ends_30cm` |
| Use case 3, firing-list swap in mid-scan | every swap takes effect at the next frame, never within one (random point, last line, last line dropped, during the copy-back, two requests in one frame); a request made before the first firing of a swapped-in frame waits for that frame's end | next frame | `make test UNIT=tb TEST='stream_swap*'`, `stream_format_copyback` |
| Swap requested while the scan is idle | applied in the third cycle after the write completes, reads set up from the fourth show the swap done, copy-back ends after cycle 261, as specified; after an idle swap, SINGLE and SWAP in one write (or SWAP then RUN) apply the swap with the same timing and the frame runs on the new list, and a swap requested during the idle swap's copy-back waits for the end of the frame that swap opened | doc/spec/control.rst, Swap while idle | `make test UNIT=tb TEST=stream_swap_idle`, `TEST='swap_*'` |
| Firing-table copy-back | 258 to 259 cycles over 26 copy-backs through jbf_top, every register read during it as specified | at most 264 cycles | `make test UNIT=tb TEST=stream_copyback`, `make test UNIT=regs` |
| Read lag against the weighted aperture, 10,000 random legal lines, and 2,500 lines near the lag limit | the bound is at least every weighted pair's delay excess, worst margin +64.0 fine units above the largest and +64.1 below the smallest; 2,760 of the 10,000 lines reported as not fitting, 2,541 of which lose pairs; 219 of the 7,459 lines that lose no pair are still reported (2.9%); all 1,174 lines whose lag is clipped at 4,095 reported | no weighted pair lost unreported; aim under 2% of the lines that lose no pair | `make test UNIT=lag` |
| Read lag through jbf_top | no weighted pair lost on usecase_curved, lag_linear_ends, lag_wide_mla and mla_sector_30cm; ring_newest_taps (lag 4,113 before the clip) is reported, and its 113 lost pairs all lie on the reported line; lag_wide_mla_deep (spacing 255, 150 mm focus, past the ring limit that the specification states) reports its 30 degree line with ERR.LAG_RANGE, the interrupt and the trailer flag, and its 1,428 lost pairs all lie on that line | no pair lost unreported | `make test UNIT=tb TEST='lag_*'`, `usecase_curved`, `mla_sector_30cm`, `ring_newest_taps`; `make test-long UNIT=tb TEST=lag_wide_mla_deep` |
| System offset calibration at 0, +-20 and +-45 degrees, linear and phased | calibrated minus predicted -11 to +38 fine units through jbf_top, -8 to +37 in the model alone | 51.2 fine units | `make test UNIT=tb TEST='calibrate*'` |
| Worst delay error against exact geometry, unit sweeps | 0.0008 RF sample from range zero and from 5 mm, over linear, curved and phased arrays, all three modes, +-45 degrees, 30 cm and 4,095-sample lines | 1/16 RF sample | `make test UNIT=delay` |
| Error budgets of the scans, point and speckle scenes, stage by stage | every scan reaches 70 dB on its worst line in the bit-exact model: sector 85.2 / 84.9 dB, curved 80.0 / 81.8, plane 75.7 / 77.2, diverging 79.7 / 75.4, wide MLA 70.9 / 78.8, aperture entry 80.5 / 80.1 (points / speckle) | 70 dB | `make test-long UNIT=tb TEST='budget_*'` |
| Beamforming sum against its double-precision model | 81.7 dB on point targets, 81.8 dB on speckle (90.8 and 90.6 dB with every element live) | 70 dB | `make test UNIT=sum` |
| Demodulator response, 1 to 10 MHz | passband within 0.0028 dB, rejection at least 73.9 dB | 0.05 dB, 70 dB | `make test UNIT=demod` (demod_response) |
| Post filter centring at the top level | a reflector at baseband sample 192 peaks at output 191.997, 95.999, 47.999 and 23.999 at decimation 1, 2, 4 and 8, packets bit-exact | r / D | `make test UNIT=tb TEST=post_centre` |
| Output formats through jbf_top | every packet parsed by its own header and equal to the bit-exact model in its own format, with format changes requested before a fire, during a line, in its last samples, before an abort, twice in one frame and during a copy-back (38 packets, 20 16-bit and 18 wide), and with aborts at five points of a line with a change pending; with TREADY low from before a fire, complete 320-sample packets below each format's coverage and a marked truncated packet of 124 samples (16-bit) or 62 samples (wide) above it; samples clamped at exactly -32,768 and 32,767 LSB in both formats | no packet packed in one format and labelled with the other; coverage as doc/interface.rst states | `make test UNIT=tb TEST='stream_format_*'`, `ctl_abort_format`; `make test UNIT=out` (out_fifo_points), `make test UNIT=post` (post_clamp_limits) |
| Gain trim from the probe's band, and the demodulator clamps | full-scale tones that start abruptly at the band's lowest frequency, with f_lo + fc at 6.1 and 4.5 MHz, at the rule's trims of 1,563 and 1,092: ERR.CLIPPED clear and no Clipped flag, as the model predicts (largest ring values 25,146 and 28,305, reported); the lower band's tone at the higher band's trim clamps the ring word (40,515 before the clamp), sets ERR.CLIPPED and the interrupt and marks the open line; a front-end offset of 300, 1,500 or 2,500 LSB with the DC removal off on a tone up to full scale: no clamp, largest 32,532; in double precision, abrupt full-scale tones over four bands peak 1.01 to 1.44 dB below the top of the ring at the rule's trim | about 1 dB below the top; no overload silent | `make test UNIT=tb TEST='headroom_*'`, `model_selftest`; `make test UNIT=demod` (demod_clip_*) |
| Output stream under backpressure | every fired line is a complete packet, a marked truncated packet or a counted drop | no line lost silently | `make test UNIT=tb TEST=stream_backpressure` |
| Receive faults through jbf_top | 9 refused frames give 9 overflow pulses, 3 of them on consecutive frames; a lane stuck on one index for 12 index wraps never rejoins; a lost lane stuck for 10 wraps refuses 63 frames, sets LANE_ERR.OVERFLOW, ERR.LANE and the interrupt, and marks none of its 6 lines; a recovering lane rejoins at the model's release, checked by the rejoin assertion as well | every refused frame counted, no line marked by a down lane | `make test UNIT=tb TEST='receive_*'` |
| Frames refused during acquisition | every refusal gives its own overflow pulse and flags, and marks no line (5 seeds of the full build, 8 of the two-lane build) | doc/interface.rst, acquisition | `make test UNIT=afe`, `make test UNIT=afe_narrow` |
| Repeated firings | the same entry fired repeatedly gives equal output apart from the header's indices | identical | `make test UNIT=tb TEST='repeat_firing*'` |
| Coverage of the RTL over the whole suite | 98.7% of lines, 98.2% of branches, 61 of 61 cover points (checker modules not counted, no exclusions) | 90% | `make coverage` |
| Mutants (deliberate test bugs) | 35 caught by their unit tests, M23 proved equivalent by eqy, none waived; M05, M27 and M31 left the table because their lines are gone | every one caught, at most two waived | `make mutants` |
| Sample path: FIFO, both clock domains, any resets | proved unbounded (k-induction) at depths 4, 8 and 16 for any phase of the two clocks with the frame clock no faster than the core clock, and for resets of any width at any time: every accepted frame is read once and in order, a front-end reset puts the core side in reset at its second core clock edge and no frame is accepted before then; every refused frame pulses once, proved at depths 8 and 16 | proof | `make formal-ci` |
| Sample path: frames through the receive front | four unbounded proofs (abc pdr): schedule, frames, index and overflow | proof | `make formal-ci` |
| Sample path: ring writes land once, in place, and reads return them; a tap is held exactly when it must be, and an unheld tap reads zero and is flagged; no macro read and written at once | proved unbounded (k-induction, smtbmc with boolector) on the full 256-sample ring with a 16-bit index at pair latencies 9 and 36, with two bits each of I and Q, and on an 8-sample ring at 3, 9 and 36 as a quick check; covers reach a held read across the ring's end and flagged reads before the write and after an overwrite, and on the 8-sample ring an unheld read of an index lapped by 8 later writes and a held read of an index that replaced a held one (step 104, `ring lap_cover`); demodulator write timing proved unbounded | proof | `make formal-ci` |
| CI run on eight cores | passed in 18 minutes (1,083 s) on a clean clone of an earlier version of the 1.0 RTL and tests with an empty HOME, alone on the machine; not run again on this version, which adds 25 tests | half an hour | `env -i PATH="$PATH" HOME=$(mktemp -d) bash .ci/run` |
| CI run on two cores | passed in 37 minutes (2,244 s) on a clean clone of the 1.0 RTL and tests with an empty HOME, on cores 0 and 1 with the rest of the machine idle; an earlier run on another machine of two cores took 59 minutes (3,547 s); 381 tests pass and the 1 listed failure fails on its listed check, 35 mutants caught and one proved equivalent, all 19 proofs and 10 simulations of `make formal-ci` pass, coverage as above | within 120 minutes, aim 75 | `env -i PATH="$PATH" HOME=$(mktemp -d) taskset -c 0,1 bash .ci/run` |

## Synthesis

`make synth` synthesizes each unit of the full build (8 lanes, 16 channels, 4
beams) to its own netlist, a few at a time, stitches the netlists under
jbf_top, and times the whole netlist in OpenSTA with the one SDC, setup and
recovery at the slow corner (WC) and hold and removal at the fast corner (BC),
with ideal clocks before placement. The SDC drops only the paths from each
reset into the other clock domain, at the asynchronous reset pins of each
front-end FIFO's write-side reset synchronizer and of its core side's
stretcher of the front-end reset, and every other path from either reset is
timed. The reset nets are not buffered before placement, so `syn/sta.tcl`
takes every net that drives more than 64 asynchronous reset or set pins as a
buffered tree: its driver switches at most 500 ps and at least 83 ps after its
input (the SDC's input delays of `rst_n`, which every layout takes for its
reset port), with a 60 ps transition at every pin. In the full netlist that
is the core reset from the synchronizer in jbf_top to its 38,807 pins, and
every other reset net is timed with the load it drives.

Every figure below comes from one run of `make synth SYNTH_JOBS=3` on the
1.0 RTL. It took 26 minutes (1,582 s) on eight cores, with the layout of
jbf_out and test builds beside it, and peaked at 14.4 GB.

| Figure | Result | Target |
| --- | --- | --- |
| On-chip memory (RAM macros) | 1,114,112 bits in 136 fakeram7_256x32 | at most 1.1 Mbit (1,153,434 bits) |
| Storage held in flops | 391,427 bits, no latches | reported |
| Cells and area | 3,078,550 cells, 453,660 um^2 | reported |
| Worst setup, clk at 600 MHz (WC) | +200.7 ps, from the half-band step control of jbf_demod into the multiply-accumulate of a half-band line; +825.8 ps on the front-end FIFOs' core side | no negative slack |
| Worst recovery, clk (WC) | +1,077.5 ps, the core reset tree at its budget | no negative slack |
| Worst setup and recovery, frame clocks at 37.5 MHz (WC) | +1,051.8 ps, the core reset into each front-end FIFO's write-side reset synchronizer, bounded to one core period | no negative slack |
| Worst hold (BC) | +20.9 ps on clk, echo read address to the macro; +30.8 ps on each frame clock | no negative slack |
| Worst removal (BC) | +63.4 ps on clk, inside each front-end FIFO's core side; +55.6 ps on each frame clock, inside its write side | no negative slack |
| Failing endpoints | none, setup, hold, recovery or removal | none |

| Unit | Cells | Area (um^2) | Flop bits | Macro bits |
| --- | --- | --- | --- | --- |
| jbf_demod | 716,704 | 117,706 | 177,299 | 0 |
| jbf_delay | 728,362 | 90,833 | 74,498 | 0 |
| jbf_sum | 706,016 | 77,677 | 20,386 | 0 |
| jbf_echo | 88,367 | 55,776 | 13,273 | 1,048,576 |
| jbf_apod | 321,794 | 39,030 | 29,112 | 0 |
| jbf_tx | 170,140 | 20,032 | 12,709 | 0 |
| jbf_regs | 121,715 | 19,591 | 22,074 | 65,536 |
| jbf_post | 114,398 | 16,151 | 19,158 | 0 |
| jbf_afe | 84,738 | 13,025 | 17,829 | 0 |
| jbf_out | 22,263 | 3,349 | 4,661 | 0 |
| jbf_seq | 4,044 | 488 | 424 | 0 |
| top level | 9 | 2 | 4 | 0 |

## Layout and gate level

`make pnr` lays out the two-lane build block by block with the stock flow,
one config.mk and one SDC: the shared units whole and the per-lane units as
one-lane slices. Each unit takes only the configuration fields it reads, and
each die is sized for the larger of its cells (40% utilization) and its pins.
jbf_seq, jbf_out, jbf_afe and the jbf_echo lane are laid out whole. The other
seven units are past 40,000 cells and are laid out unit by unit: each of
their submodules on its own, then the unit with its submodules placed as
macros and its own logic as standard cells. `syn/pnr_report.py` reads every
block's reports, with the rows of its submodules below it, and fails on a
missing report, a negative setup or hold slack, a router violation or an
unrouted net, so `make pnr` fails whenever a layout misses. Assembling the
top level from the unit abstracts is not set up.

`PNR_MACROS_<unit>` in the Makefile lists the submodules that a unit places
as macros, by module name without the jbf_ prefix (for example
`PNR_MACROS_apod := apod_lane recip`). Where the module between is only glue,
a unit names its grandchildren, and the glue is laid out with the unit:
jbf_tx places jbf_sincos, jbf_tx_order, jbf_tx_mul and the four
jbf_tx_pulse_group, and jbf_delay places jbf_sincos and the delay submodules
with the logic of jbf_delay_setup, jbf_delay_bound and jbf_delay_lane in its
own cells. `make pnr` first lays out every submodule, `PNR_JOBS` at a time
(two by default, each on `PNR_CORES` cores, also two), and then every unit.
A unit whose submodule failed is not started and is reported missing, and a
submodule that failed is not tried again in the same run.
`make pnr-unit PNR_UNIT=apod` lays out one unit after its submodules, and
`make pnr-macro PNR_UNIT=post_beam` one submodule with its abstract.

A submodule is routed on M2 to M6 only, so that M7 stays free above it. The
flow's generate_abstract then writes its LEF, which obstructs M1 to M6 and
brings its power grid out as M6 pins, and a Liberty model for each corner,
WC for setup and BC for hold. A submodule takes the parameters of its
instances in the two-lane build, which `syn/pnr_params.py` reads from the
elaborated design, and one whose instances differ between units is laid out
per unit (apod.recip and sum.recip). It is laid out once however many
instances it has, and reused while the RTL, config.mk, the SDC, the sizing
script, its parameters, the flow version, the core count and its routing
layers are unchanged.

The unit is synthesized with its submodules as black boxes, sized for its own
cells at 40% plus its macros with their halos, or for its pins, placed with
the stock macro placer, and laid out and timed at both corners against the
submodules' models. Its macros keep 5 um halos, so that every strip of rows
left between two of them is wide enough for an M6 stripe of each net. Its power grid (`syn/pdn_block.tcl`) is the platform's
block grid with M7 stripes over the whole core. They reach the M6 pins of
every submodule and join the pieces of the M5 and M6 grid that the macros cut
apart. The RAM macros of jbf_regs connect on M4 and M5 as on the platform
grid. `syn/pdn_check.tcl` stops the flow after detailed placement if any
shape of VDD or VSS is unconnected, and not earlier, because the macro placer
leaves the standard cells at the centres of their clusters, off the rails.
After clock tree synthesis `syn/cts_block.tcl` repairs timing as the flow
does, but with up to 60% of the instances as new buffers instead of 20%, and
lets detailed placement move them up to 100 um. At that point the clock
reaches the registers of a unit spread around its macros up to 355 ps after
the clock port at BC on the placement estimate (jbf_post), so every register
fed from an input port needs about that much hold delay (Known issues 12), and jbf_post, for example, has only about 2,500
cells of its own. The repair of a unit keeps 20 ps of setup slack
(`SETUP_SLACK_MARGIN`), because hold buffers on an input that also feeds a
long path left jbf_demod 0.7 ps short after routing without it.

The submodules of the large units were drawn so that no module's own logic
is above about 30,000 cells in the full build (`make synth-unit`): the post
filter as four beam lines, a multiply-accumulate and the gain; the scan
registers as one module per table (four position tables of 64 elements); the
demodulator lane along its filter chain; the beamforming lane as coefficient,
interpolation, rotation and term modules; the read-lag bound as four beam
slots and a multiplier feed; and the pulse engines in four groups of 32
channels.

Four blocks are laid out whole.

| Block | Stage reached | Worst setup (WC) | Worst hold (BC) | Area, utilization | Router violations | Wall time |
| --- | --- | --- | --- | --- | --- | --- |
| jbf_seq, 1,440 pins | finished | +497.2 ps | +36.6 ps | 620 um^2, 31% | 0, no unrouted net | 8 minutes, 1.8 GB peak |
| jbf_out, 360 pins | finished | +442.7 ps | +37.2 ps | 3,524 um^2, 42% | 0, no unrouted net | 57 minutes, 5.4 GB peak |
| jbf_afe, 1,631 pins | finished | +297.2 ps | +17.4 ps | 3,480 um^2, 41% | 0, no unrouted net | 36 minutes, 5.6 GB peak |
| jbf_echo, one lane, 437 pins (second attempt) | finished | +337.9 ps | +12.4 ps | 7,428 um^2, 42% | 0, no unrouted net | 1 h 43 min, 4.6 GB peak |

Four units are laid out with their submodules placed as macros. A unit's
row is its own layout, timed against its submodules' models, and the rows of
its submodules follow it.

| Unit or submodule | Stage reached | Worst setup (WC) | Worst hold (BC) | Area, utilization | Router violations | Wall time, memory |
| --- | --- | --- | --- | --- | --- | --- |
| jbf_post, 314 pins, 6 macros, 2 um macro halo | finished | +45.4 ps | +8.7 ps | 42,216 um^2, 62% | 0, no unrouted net | 1 h 5 min, 6.4 GB peak |
| jbf_post_beam (four in jbf_post), 261 pins | finished | +389.1 ps | +38.7 ps | 3,343 um^2, 42% | 0, no unrouted net | 63 minutes, 4.8 GB peak |
| jbf_post_mac, 549 pins | finished | +430.4 ps | +30.8 ps | 1,625 um^2, 41% | 0, no unrouted net | 21 minutes, 2.9 GB peak |
| jbf_post_gain, 157 pins | finished | +175.5 ps | +36.0 ps | 1,382 um^2, 41% | 0, no unrouted net | 22 minutes, 2.6 GB peak |
| jbf_demod, 1,672 pins, 9 macros (fifth attempt) | finished | +1.4 ps | +19.6 ps | 40,658 um^2, 67% | 0, no unrouted net | 1 h 17 min, 6.8 GB peak |
| jbf_demod_trim, 237 pins | finished | +445.9 ps | +24.0 ps | 745 um^2, 42% | 0, no unrouted net | 17 minutes, 1.8 GB peak |
| jbf_demod_mix, 58 pins | finished | +275.1 ps | +50.3 ps | 491 um^2, 41% | 0, no unrouted net | 8 minutes, 1.6 GB peak |
| jbf_demod_hb1, 50 pins | finished | +620.8 ps | +26.6 ps | 1,650 um^2, 42% | 0, no unrouted net | 24 minutes, 2.4 GB peak |
| jbf_demod_hb2_line, 95 pins | finished | +506.7 ps | +24.7 ps | 4,029 um^2, 42% | 0, no unrouted net | 1 h 2 min, 5.0 GB peak |
| jbf_demod_hb2_mac, 116 pins | finished | +166.5 ps | +49.5 ps | 1,002 um^2, 41% | 0, no unrouted net | 17 minutes, 2.1 GB peak |
| jbf_apod, one lane, 7,528 pins, 2 macros | finished | +47.9 ps | +19.2 ps | 18,849 um^2, 34% | 0, no unrouted net | 2 h 39 min, 11.0 GB peak |
| jbf_apod_lane, 660 pins | finished | +309.2 ps | +35.5 ps | 4,642 um^2, 42% | 0, no unrouted net | 1 h 17 min, 6.7 GB peak |
| jbf_recip (apod.recip), 42 pins | finished | +358.6 ps | +46.0 ps | 1,598 um^2, 40% | 0, no unrouted net | 23 minutes, 2.9 GB peak |
| jbf_sum, one lane, 312 pins, 6 macros | finished | +37.1 ps | +31.4 ps | 30,291 um^2, 57% | 0, no unrouted net | 1 h 22 min, 9.1 GB peak |
| jbf_sum_coef, 89 pins | finished | +185.0 ps | +37.3 ps | 697 um^2, 41% | 0, no unrouted net | 33 minutes, 3.1 GB peak |
| jbf_sum_interp, 172 pins | finished | +202.8 ps | +48.2 ps | 1,873 um^2, 41% | 0, no unrouted net | 27 minutes, 3.3 GB peak |
| jbf_sum_rotate, 70 pins | finished | +139.2 ps | +44.2 ps | 1,343 um^2, 41% | 0, no unrouted net | 26 minutes, 2.7 GB peak |
| jbf_sum_term, 161 pins | finished | +114.9 ps | +42.3 ps | 2,954 um^2, 41% | 0, no unrouted net | 45 minutes, 4.7 GB peak |
| jbf_recip (sum.recip), 241 pins | finished | +533.2 ps | +39.1 ps | 1,656 um^2, 41% | 0, no unrouted net | 30 minutes, 2.9 GB peak |

jbf_tx, jbf_delay and jbf_regs have not been laid out on this flow (Known
issues 8). Of their submodules, three of jbf_regs were laid out on it,
routed on M2 to M6. The others come from the earlier flow, which routed a
submodule on M2 to M7, so their abstracts cannot be placed in their units as
they are. jbf_sincos serves both jbf_tx and jbf_delay with the same
parameters, so it is laid out once.

| Unit: submodule | Flow | Worst setup (WC) | Worst hold (BC) | Area, utilization | Router violations | Wall time, memory |
| --- | --- | --- | --- | --- | --- | --- |
| jbf_regs: jbf_regs_setting, 670 pins | this flow | +122.9 ps | +39.2 ps | 923 um^2, 46% | 0, no unrouted net | 23 minutes, 2.4 GB peak |
| jbf_regs: jbf_regs_table, 1,130 pins | this flow | +61.0 ps | +40.5 ps | 1,350 um^2, 45% | 0, no unrouted net | 29 minutes, 2.6 GB peak |
| jbf_regs: jbf_regs_channel, 1,131 pins | this flow | +84.6 ps | +30.0 ps | 1,738 um^2, 46% | 0, no unrouted net | 42 minutes, 3.2 GB peak |
| jbf_regs: jbf_regs_position, 1,835 pins (second attempt) | earlier flow | +26.2 ps | +36.1 ps | 2,951 um^2, 45% | 0, no unrouted net | 1 h 14 min, 4.7 GB peak |
| jbf_regs: jbf_regs_gain, 1,643 pins | earlier flow | +21.9 ps | +35.4 ps | 2,624 um^2, 45% | 0, no unrouted net | 51 minutes, 4.4 GB peak |
| jbf_tx: jbf_tx_pulse_group (four), 692 pins | earlier flow | +451.7 ps | +32.4 ps | 1,755 um^2, 44% | 0, no unrouted net | 60 minutes, 3.3 GB peak |
| jbf_tx: jbf_tx_order, 2,385 pins | earlier flow | +321.1 ps | +36.4 ps | 3,111 um^2, 41% | 0, no unrouted net | 1 h 57 min, 4.6 GB peak |
| jbf_tx: jbf_tx_mul, 105 pins | earlier flow | +248.8 ps | +30.3 ps | 1,024 um^2, 41% | 0, no unrouted net | 35 minutes, 2.3 GB peak |
| jbf_tx and jbf_delay: jbf_sincos, 74 pins (second attempt) | earlier flow | +151.8 ps | +39.3 ps | 4,599 um^2, 41% | 0, no unrouted net | 1 h 12 min, 6.8 GB peak |
| jbf_delay: jbf_delay_load, 8,273 pins, 265 um pin-bound die (second attempt) | earlier flow | +155.9 ps | +31.7 ps | 2,853 um^2, 4% | 0, no unrouted net | 2 h 58 min, 11.1 GB peak |
| jbf_delay: jbf_delay_beam, 2,062 pins | earlier flow | +191.3 ps | +33.5 ps | 5,419 um^2, 46% | 0, no unrouted net | 1 h 56 min, 7.7 GB peak |
| jbf_delay: jbf_delay_share, 740 pins | earlier flow | +338.7 ps | +12.2 ps | 3,847 um^2, 42% | 0, no unrouted net | 56 minutes, 5.6 GB peak |
| jbf_delay: jbf_delay_nudge, 108 pins | earlier flow | +304.9 ps | +40.9 ps | 1,657 um^2, 40% | 0, no unrouted net | 26 minutes, 3.0 GB peak |
| jbf_delay: jbf_delay_bound_slot (four), 993 pins | earlier flow | +382.5 ps | +39.7 ps | 2,858 um^2, 43% | 0, no unrouted net | 59 minutes, 4.7 GB peak |
| jbf_delay: jbf_delay_bound_feed, 1,950 pins | earlier flow | +238.4 ps | +42.1 ps | 1,704 um^2, 44% | 0, no unrouted net | 41 minutes, 4.3 GB peak |

These earlier or stopped attempts are kept for the record.

| Block | Stage reached | Worst setup (WC) | Worst hold (BC) | Area, utilization | Router violations | Wall time |
| --- | --- | --- | --- | --- | --- | --- |
| jbf_echo, one lane, 427 pins, before the wider window pairs | finished | +603.5 ps | +14.0 ps | 7,438 um^2, 42% | 0, no unrouted net | 58 minutes |
| jbf_echo, one lane, 437 pins, platform grid (first attempt) | fourth detailed routing pass (65 violations), stopped | | | 6,979 um^2 of cells | 106 after the third pass | 17 minutes to global route, 88 minutes of detailed routing |
| jbf_apod_lane, 660 pins, platform grid (first attempt) | detailed routing, stopped during pin access | | | 35,785 cells | | |
| jbf_apod, parent with both macros (17,016 cells, 7,528 pins) | power grid check failed on a trial with early abstracts | | | | | |
| jbf_post, 314 pins, 5 um macro halo (third attempt) | second detailed routing pass at 50% (396 violations, 4.7 GB), stopped to keep four layouts within the machine's memory | | | | | |
| jbf_post, 314 pins (first attempt on this flow) | clock tree synthesis: the flow's timing repair stopped at its limit of 1,318 buffers (20% of the instances) with hold at -80.0 ps | | | | | |
| jbf_demod, 1,672 pins (first attempt on this flow) | power grid: a strip of rows 1.1 um high between two macros 5.1 um apart could not be reached (PDN-0179) | | | | | |
| jbf_demod, 1,672 pins, 9 macros (second attempt, without the setup margin and with the flow's reach for the new buffers) | finished | -0.7 ps, one endpoint: an input that carries hold buffers for its other loads, into the NCO phase | +19.6 ps | 40,656 um^2, 67% | 0, no unrouted net | 1 h 22 min, 6.9 GB peak |
| jbf_demod, 1,672 pins, 20 ps setup margin (third and fourth attempts) | detailed routing, stopped twice to keep three layouts within the machine's memory: at 40% of the first pass (454 violations, 4.6 GB), and as the first pass began | | | | | |
| jbf_apod, 7,528 pins (first attempt on this flow) | clock tree synthesis: detailed placement found no site for 163 of 7,492 hold buffers | | | | | |
| jbf_demod with only jbf_demod_mix (two instances) as macros (trial) | power grid checked at the floorplan, where it failed on the standard cells that the macro placer leaves off the rails; checked again after detailed placement, where every shape was connected, and stopped there | | | | | |
| jbf_sincos, 74 pins (first attempt) | first detailed routing pass at 50% (825 violations, 4.8 GB), stopped to keep three layouts under 18 GB | | | | | 46 minutes |
| jbf_post, 280 pins, whole | global route (99,711 instances); detailed routing killed for memory at 22.3 GB, 20% into the first pass, on the second attempt | +194.4 ps after global route | | 15,233 um^2, 38% | | 2 h 54 min to the kill |
| jbf_sum, one lane, whole | global route on an earlier configuration; detailed routing stopped at 50% of the first pass (17.9 GB) | +120.9 ps after global route | +36.3 ps | 10,868 um^2, 41% | | |
| jbf_demod, one lane, whole | global placement on the previous RTL, stopped for memory | +194.7 ps, ideal clocks | +30.8 ps | 12,470 um^2, 40% | | |
| jbf_regs, whole | stopped in synthesis on an earlier run | | | | | |
| jbf_out, 360 pins, RTL before an out-of-window event in a lone line's first 512 cycles marked no line | finished | +386.6 ps | +37.3 ps | 3,475 um^2, 42% | 0, no unrouted net | 1 h 34 min, 5.3 GB peak |
| jbf_seq, 1,440 pins, RTL before an abort ended a single frame that had not fired | finished | +411.5 ps | +37.9 ps | 623 um^2, 31% | 0, no unrouted net | 14 minutes, 1.8 GB peak |
| jbf_afe, 1,631 pins, RTL before the front-end reset entered the core side on a clock edge, platform grid | finished | +379.0 ps | +18.3 ps | 3,474 um^2, 41% | 0, no unrouted net | 111 minutes |
| jbf_seq, 1,440 pins, RTL before the wide output format, platform grid | finished | +518.6 ps | +37.2 ps | 656 um^2, 33% | 0, no unrouted net | 31 minutes |
| jbf_out, 317 pins, RTL before the wide output format, platform grid | finished | +453.2 ps | +34.3 ps | 1,856 um^2, 42% | 0, no unrouted net | 108 minutes |
| jbf_demod_mix, 59 pins, RTL with the mixer clamp | finished | +281.2 ps | +44.4 ps | 500 um^2, 41% | 0, no unrouted net | 8 minutes, 1.6 GB peak |
| jbf_post_gain, 157 pins, RTL without the gain stage enables | finished | +174.9 ps | +30.6 ps | 1,281 um^2, 41% | 0, no unrouted net | 19 minutes, 2.6 GB peak |
| jbf_delay_load, 8,273 pins, 265 um pin-bound die (first attempt) | second detailed routing pass at 90% (568 violations), stopped | | | 1,756 um^2 of cells, 2.5% | 568 | 2 h 57 min, 10.8 GB |
| jbf_regs_position, 1,835 pins (first attempt) | second detailed routing pass at 30% (2,873 violations, 4.5 GB), stopped to keep the layouts under 18 GB | | | | 2,873 | 47 minutes |

The rows of the four units, their submodules and the three jbf_regs
submodules of this flow come from `make pnr-unit PNR_UNIT=<unit>
PNR_CORES=2` (post, demod, apod and sum) and `make pnr-macro
PNR_UNIT=<submodule> PNR_CORES=2` (regs_setting, regs_table and
regs_channel) on the 1.0 RTL, three to five layouts at a time on eight
cores, read by `python3 syn/pnr_report.py`. The memory is the peak of
detailed routing, and the wall time of a unit is its own, without its
submodules. The submodules were laid out before the lines of config.mk that
apply only to units with macros took their present form (the power grid
check after detailed placement, the timing repair after clock tree
synthesis, its setup margin and the 5 um halo), lines that a submodule does
not read. jbf_post was laid out with the 2 um macro halo that whole blocks
keep, the flow's reach for the new buffers and no setup margin, jbf_apod
without the setup margin, and jbf_sum with it in the repair after global
routing but not in the one after clock tree synthesis. jbf_demod's row, its
fifth attempt, was laid out on the present config.mk. The attempt of
jbf_post on it was stopped for memory (see the earlier attempts).

The jbf_afe, jbf_seq and jbf_out rows were laid out from the 1.0 RTL with
`make pnr-unit PNR_UNIT=afe PNR_CORES=3`, `make pnr-unit PNR_UNIT=seq
PNR_CORES=2` and `make pnr-unit PNR_UNIT=out PNR_CORES=2`, each side by side
with a `make synth`, the jbf_echo lane with `make pnr-unit PNR_UNIT=echo
PNR_CORES=2` on RTL whose jbf_echo is that of 1.0, and the rows of the
earlier flow from earlier versions whose RTL of those modules and power grid
script are the same as 1.0's, whose SDC differs only in the front-end
reset's false path, which names cells that only jbf_afe has, and whose
config.mk differs in the name of the file list and in the lines for
submodules and units with macros, which did not exist. The jbf_regs_position
row comes from `make pnr-unit PNR_UNIT=regs_position`. The second attempt at
jbf_delay_load ran detailed routing again, to the end, from the global route
of its first attempt, and its wall time adds the first attempt's steps up to
global route to its own (1 h 11 min of detailed routing). A submodule's own
row times it against the shared SDC's input and output delays (Known
issues). The earlier attempts come from `make pnr-unit` on the block (for
example `PNR_UNIT=post PNR_CORES=3` on the RTL before the split) or from
`make pnr-macro` on the submodule, and the figures of each unfinished one
are the flow's own reports at the stage it reached.

Detailed routing keeps a copy of every shape near each worker of a batch
until the whole batch is written back, so its memory follows the die area and
the density of fixed shapes rather than the cell count or the thread count
(one thread instead of two saved under 4%, and the allocator settings
nothing). On the jbf_echo lane 881,437 of its 910,440 V1 shapes were the cuts
between the M1 and M2 rails of the platform grid. `syn/pdn.tcl` is the
platform grid with those cuts at the row pitch (0.54 um, 59,014 cuts on the
lane), and on the same global route detailed routing then held 2.7 GB at 20%
of its first pass and 3.9 GB at 90%, against 4.7 GB at 20% and 6.1 GB at 80%
on the platform grid (`make pnr-unit PNR_UNIT=echo`). The flow has no IR-drop
check, so the effect of the sparser cuts on the rails is not measured. The
first block laid out to the end on it, jbf_tx_pulse_group, held 3.3 GB at the
peak of detailed routing for 16,828 instances, where the platform grid had
taken 7.5 GB for the 16,768 instances of the jbf_echo lane.

`make gate` synthesizes jbf_regs, jbf_seq, jbf_out and jbf_afe of the
two-lane build and simulates each netlist beside its RTL in Icarus, with the
ASAP7 cell models and every flop starting unknown, comparing every output
that the RTL drives to a known value.

| Bench | Cycles compared | Differences from the RTL | Unknown outputs after reset |
| --- | --- | --- | --- |
| jbf_seq netlist | 5,764, 12 fires, 3 aborts | 0 | none |
| jbf_regs and jbf_seq netlists together | 5,764, 12 fires, 3 aborts | 0 | none |
| jbf_out netlist, both output formats, line events | 19,040, 31 packets (15 of 16 bits, 16 wide), 513 beats (187 and 326) | 0 | none |
| jbf_afe netlist, two lanes | 12,040, 11,848 samples | 0 | none |

The jbf_afe row comes from the jbf_afe bench alone on the 1.0 RTL
(`python3 dv/gate/run.py --bench afe` on the netlist of `make pnr-unit
PNR_UNIT=afe`, 31 s). The two rows with jbf_seq come from the seq and
regs_seq benches alone on the 1.0 RTL (`python3 dv/gate/run.py --bench seq`
and `--bench regs_seq`, 23 s and 19 minutes in Icarus), on the netlist of
`make pnr-unit PNR_UNIT=seq` and a jbf_regs netlist synthesized as `make gate`
does. After two frames under `RUN` they abort a `CMD.SINGLE` frame a few
cycles after its start and another one that waits on `FREEZE`, then write
`SINGLE` and `ABORT` together and one more `SINGLE`, and fail unless the
aborted frames fire nothing, the other two fire one line each and the frame
index in `POSITION` is unchanged by the aborts. The jbf_out row comes from
the out bench alone on the 1.0 RTL (`python3 dv/gate/run.py --bench out`, 58
s) on the netlist of `make pnr-unit PNR_UNIT=out`. The bench fires 34 lines,
18 of them wide and 24 in another format than the line before, with the
format toggled while lines are open, aborts and empty lines in each format,
and a stall that truncates a line of each format. It also checks the RTL's
header bit 61, trailer bit 24 and beat count of each packet against the
format the line was fired with, and fails if either format sends no sample
beat. It drives out-of-window, lane and acquisition events and checks
trailer bits 18, 19 and 21 against the lines they belong to. Of the
out-of-window events, 132 arrive with one line open in its first 512 cycles,
60 with one line past them, 15 with two lines and the younger in its first
512 cycles and 8 with two lines and the younger past them, and the bench
fails if any of these four is never reached. These benches compare each netlist with its own RTL. The top-level test of the synthesized whole design has not been run.

## Known issues

Each line is one open item, with its reason. Failing tests listed here are
also in dv/known_failures.txt with the tag of the check they fail, so they run
in CI without failing it, and a listed test still fails when any other check
fails or when it crashes, times out or never starts.

1. The 16-bit ring sample rounds weak echoes below 70 dB on two scenes in the
   wide format, with every sample bit-exact: `lag_wide_mla` (line 0 beam 0 at
   69.6 dB, 646 LSB RMS, an outer beam of four at spacing 255 on a 2.5 MHz
   probe at the rule's trim of 908) and the long run `usecase_plane_16`
   (line 15 beam 3 and line 0 beam 0 at 68.4 dB, 1,217 and 1,224 LSB RMS,
   trim 1,645). In the model's stage budgets of the same frames
   (`make test-long UNIT=tb TEST='scene_budget_lag_wide_mla'` and
   `TEST='scene_budget_plane_16'`) the ring rounding alone costs 70.0 and
   68.8 dB on the worst line, and every other stage together 83.7 and
   77.9 dB, so the ring rounding carries 0.96 and 0.89 of the error power.
   The front-end noise already decorrelates the rounding errors of the
   channels, so they average over the aperture, and a dither or error
   feedback at the ring write would not help. A 16-bit code per component
   with one exponent bit and a 14-bit mantissa, which stores values below
   8,192 LSB at half an LSB, would replace the linear 16+16-bit ring sample
   of the requirements. It has not been built or measured in this
   repository. The trim is fixed by the rule and the echo levels by the test
   scenes. `usecase_plane` passes with 0.6 dB to spare.
2. The gain trim rule bounds a full-scale tone whose envelope steps once,
   with both images, 1 dB below the top of the ring. It does not bound every
   envelope or an echo outside the band, and the 1 dB leaves room for a
   front-end offset of about 2,500 LSB on a tone that, with the offset,
   reaches full scale (`headroom_offset_2500`, largest ring value 32,532).
   Such an overload is flagged, not prevented.
3. A demodulator clamp marks the lines that are open when its event reaches
   jbf_out. A line fired later that reads the clamped samples from the ring
   carries no Clipped flag. `ERR.CLIPPED` records every clamp.
4. The sine and cosine of jbf_sincos take five double CORDIC steps to keep 29
   cycles of latency, the apodization lanes an 18 x 20 multiply per stage, and
   the sum lanes 16 x 18 multiplies in jbf_sum_interp, jbf_sum_rotate and
   jbf_sum_term. These submodules are routed and timed alone with +151.8
   (earlier flow), +309.2, +202.8, +139.2 and +114.9 ps of setup slack at WC
   against the shared SDC's input and output delays. jbf_apod and jbf_sum time
   the last four with their neighbours, with +47.9 and +37.1 ps of setup slack
   over the whole unit, and jbf_sincos is not yet timed in jbf_tx or jbf_delay
   (item 8).
5. The 256-sample ring limits four MLA beams at 30 cm. Lines at 0 and +-45
   degrees fit every focus at spacing up to 102, but at spacing 255 only a
   focus up to 42 (110 mm). `lag_wide_mla_deep` (spacing 255, 150 mm focus)
   is reported as specified.
6. The read-lag bound still reports 219 of the 7,459 random lines that lose no
   pair (2.9%, aim under 2%), 4.6% on curved arrays and 46% of the lines near
   the lag limit (`make test UNIT=lag`).
7. `make synth` times the netlist before placement with ideal clocks only,
   and the core reset tree at the budget given under Synthesis, which no
   layout of the whole design has confirmed.
   No top-level test has been run on a synthesized netlist, and no netlist
   of the whole design has been started from unknown flops in Icarus, which
   a release asks for: the whole netlist has about three million cells.
   `make gate` compares the jbf_regs, jbf_seq, jbf_out and jbf_afe netlists
   of the two-lane build with their RTL only.
8. `make pnr` has not been run to the end on the flow described under Layout
   and gate level. jbf_post, jbf_demod, jbf_apod and jbf_sum are laid out with
   their submodules as macros; every one meets every figure. jbf_tx, jbf_delay
   and jbf_regs have not been laid out on it, so their own logic (the transmit
   preparation and pulse glue, the line control of jbf_delay with its setup,
   bound and lane glue, the APB decode and firing table of jbf_regs) has no
   layout, and of their submodules only jbf_regs_setting, jbf_regs_table and
   jbf_regs_channel have been laid out on M2 to M6. The rows of the others
   come from the earlier flow, which routed them up to M7, and on their wall
   times the submodules of these three units take about 15 hours of two-core
   layout (jbf_delay_load alone 3 hours), so a plain `make pnr` at its two
   jobs needs most of a day. The smallest setup slacks of the earlier flow are
   those of the scan register tables (+21.9 ps for jbf_regs_gain and +26.2 ps
   for jbf_regs_position), on the read mux from the word select input to the
   read-word output, which has no flop in the table and is timed against the
   shared SDC's input and output delays (item 13). On M2 to M6 jbf_regs_table
   went from +71.0 to +61.0 ps and jbf_regs_setting from +131.9 to +122.9 ps,
   while jbf_regs_channel went from +54.4 to +84.6 ps.
9. Storage held in flops (391,427 bits, see Synthesis) is far above the
   plan's estimate of about 90 kbit, mostly the demodulator's filter
   histories and the pair state of jbf_delay.
10. The ring proofs carry two bits each of I and Q, follow one tracked sample
    where the requirements name two, and use the product's 16-bit index. A
    formal cover reaches a read of a lapped index only on the 8-sample ring
    (`ring lap_cover`, searched at step 104 alone); at 256 samples it would
    take about 2,100 steps, and `path_ring_wrap` reaches it in simulation.
    The FIFO proofs assume that the frame clock is never faster than the core
    clock, the specification's clock relation, and do not hold without it.
11. The receive front's marking pulse is checked cycle by cycle in the afe
    unit benches and through jbf_top, and the jbf_afe gate bench compares it
    on every cycle, but no proof covers it and the gate bench forces no mark.
12. The SDC gives every input a minimum delay of 5% of the period (83 ps)
    against an ideal clock, while in a unit laid out with its submodules the
    clock reaches the registers late: up to 355 ps after the clock port at BC
    on jbf_post's estimate at clock tree synthesis, where hold is repaired,
    and 190 to 240 ps after routing on the four units. Every register fed from
    an input port therefore takes a chain of hold buffers: 1,714 in jbf_post,
    4,765 in jbf_demod, 8,627 in jbf_apod and 4,092 in jbf_sum. In the
    assembled chip those inputs come from flops of the neighbouring units,
    whose clock arrives as late, so most of these buffers would not be needed,
    but no budget from the top level is set up (item 13).
13. A submodule's own row times it against the shared SDC's input and output
    delays, not budgets from its unit. jbf_post, jbf_demod, jbf_apod and
    jbf_sum time their submodules in place on the submodules' models. Some
    paths of jbf_regs and jbf_delay cross submodule boundaries without a flop
    on one side and have not been timed in place: the read words of the scan
    register tables run into the APB read-data flop of jbf_regs, the table
    selects, address and data come from the APB decode, and the phase, take
    and quotient inputs of the read-lag bound slots come through logic in
    jbf_delay.
14. Synthesis maps each kept submodule on its own, which costs area against
    the same RTL flattened: the beamforming lane grows from 66,669 to 84,225
    cells (7,513 to 9,224 um^2, and 68,195 cells when the split RTL is
    flattened), the demodulator from 645,310 to 717,638 cells (110,434 to
    117,648 um^2) and jbf_regs from 110,183 to 121,680 cells, with the same
    flop bits (`make synth-unit` on an RTL before the demodulator clamp
    flags). In the full build the eight beamforming lane glues (about 2,900
    cells each) fall under the flow's keep size and are flattened into
    jbf_sum, whose own logic is then 50,143 cells; the one-lane slice has
    21,359.
15. The transmit unit bench cannot see a sine or cosine error of 2^-25 (it
    passed with the CORDIC cut to 29 steps) nor a wrong square root (its
    stand-in and its model share one root function). `sincos_exhaustive`,
    the sqrt bench and `delay_linear` catch both (`make test UNIT=sqrt`,
    `UNIT=delay`).
16. The layout scripts have rough edges. A submodule's abstract is keyed by
    the whole of config.mk, so a change to the lines that only units with
    macros read lays out every submodule again. `syn/pnr_params.py` accepts
    only numeric parameters. `make -n` on the pnr targets passes -n to their
    recursive makes, so it lays out nothing, but for a child whose key no
    longer matches it deletes the child's key and abstract and then stops with
    an error. Where the flow is not a git checkout, a child's key takes the
    flow version from OpenROAD's and Yosys's version strings, which miss an
    edit of the flow scripts.
17. `jbf_out_checker` checks trailer flags 18 to 23 from its own record of
    the event inputs of jbf_out, but it takes those inputs as the events. It
    cannot see whether a lane was up, a pair really missed, a line really
    does not fit the ring or a sample was really clamped, which the other
    checkers and the benches judge. It lets a line take an event or not
    between its closing token and its end. At the top level no out-of-window
    event falls on the older of two open lines, so that half of the
    512-cycle rule is exercised only in `make test UNIT=out`. No test drops 255 lines
    in a row, so the drop count's cap was seen only on a scratch profile
    outside the repository.
18. The outstanding-line counter of jbf_seq is 3 bits wide, one more than
    its bound of two lines needs (asserted in jbf_seq_checker), so one flop
    is spare.
19. The C++ model saturates the mixer output to 20 bits and counts it as a
    clamp, where the RTL has no mixer clamp. The clamp can never act (the
    product is bounded at +-524,284, asserted by `a_mix_range`), so the model
    stays bit-exact.
20. The long run `random_long_17` (`make test-long UNIT=tb
    TEST=random_long_17`, a curved array with 95 elements, five dead, seed
    2017) is bit-exact against the bit-exact model with every delay within
    0.04 fine units, but reaches only 59.1 dB against the double-precision
    model over the whole output and 47.9 dB on its worst line and beam. The
    other nine long random runs pass. The model's stage budget of the frame
    puts the loss in the pair term: the weight is folded into the rotation
    with a fixed step of 2^-15 (doc/spec/beamform.rst, Weighting), and where
    dead elements leave a beam sample to one or two live edge pairs of a
    small shallow aperture (weights of 1 to 57 LSB), renormalization scales
    that pair's rounding up to the size of the sample. The pair-term row
    costs 47.3 dB on line 2.2 beam 1 and every other stage 84.1 dB or more.
    Both models follow the specification, so the specified arithmetic cannot
    reach 70 dB there. A fix would carry the folded weight with more bits
    relative to the weight, in jbf_sum and the bit-exact model, and has not
    been made.
21. A `CMD.SINGLE` or a rising edge of `CTRL.RUN` that reaches jbf_seq in
    the cycle in which it finds an entry invalid and stops the scan is lost,
    so the scan stays stopped until the next one. Scan control does not say
    which of the two wins, and no test writes a command in that cycle.
22. `python3 scripts/mutants.py draw` numbers a new row from the count of
    rows, so after rows have left the table (M05, M27 and M31) it would give
    a new row the id of an existing one. M36 to M39 were numbered by hand.
23. The model's `LineResult.uncertain` flag, meant for a weighted tap where
    the ring timing is not specified, is never set, so the top-level benches'
    allowance for such lines never applies and every line is judged exactly.
    The field and its two checks in dv/tb are dead code.
24. The testbench's `longest_line` takes a line's rounds as its read lag plus
    its depth, where a decimated line reads depth + 15 (D - 1) inputs
    (doc/spec/post.rst). The tests that set a PRI from it with
    decimation above 1 are not misled: post_centre fires one line per frame,
    and lag_tail_after_close and lag_tail_abort expect `ERR.PRI_STRETCH`.
