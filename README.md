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
- Receive delays from an exact integer range recurrence (floor of the square
  root of the squared distance, by conditional subtraction), resynchronized
  at each line start from a shared pipelined square-root unit.
- Dynamic aperture from an F-number and a directivity limit, rectangular,
  Hann and Tukey windows, renormalization around dead and out-of-window
  elements.
- Four-tap fractional-delay interpolation, phase rotation, weighting and a
  cross-lane adder tree shared by up to four MLA beams.
- Post filter with decimation by 1, 2, 4 or 8 and output gain.
- Line packets with header and trailer, truncation and whole-line drop that
  are always reported.
- Focused, plane-wave and diverging-wave transmit with per-element delays at
  one-cycle resolution and three-level pulse patterns on 128 pulser pairs.
- APB4 registers with shadow scan registers, a shadowed 1,024-entry firing
  list that swaps at a frame boundary, sticky errors and an interrupt.

The specification is doc/interface.rst. The software header is
sw/jbf_regs.h.

## Running

The tests need Verilator, slang, Yosys and Python 3 with NumPy and SciPy.

```
make lint     # Verilator -Wall and slang on the full, two-lane and formal builds
make elab     # Yosys: no latch, combinational loop, undriven or multiply driven net
make test     # unit and top-level tests, closing with "N passed, N failed"
make synth    # ASAP7 synthesis of the full build with memory, area and timing reports
make formal   # SymbiYosys proofs of the sample path
make pnr      # ASAP7 layout of the two-lane build, unit by unit (outside CI)
```

CI runs `bash .ci/run`, which installs what it needs and calls
`make lint elab test`.

## Measured results

Every figure below names the make target that measured it. Timing figures
are after synthesis with ideal clocks at the slow corner (WC), before
placement; no layout has been run yet.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Total on-chip memory (RAM macros) | 1,114,112 bits in 136 fakeram7_256x32 | at most 1.1 Mbit (1,153,434 bits) | `make synth SYNTH_UNIT=jbf_<unit>`, summed over the units |
| Storage held in flops | 318,787 bits | reported, no limit | `make synth SYNTH_UNIT=jbf_<unit>`, summed |
| Cells and area, all units | 2,220,083 cells, 349,627 um^2 | reported | `make synth SYNTH_UNIT=jbf_<unit>`, summed |
| Worst setup slack at 600 MHz | +197 ps (jbf_tx) | no negative slack | `make synth SYNTH_UNIT=jbf_<unit>` |
| Worst delay error against exact geometry | 0.023 RF sample, from range zero, over sweeps of array, mode, angle to +-45 degrees and depth to 30 cm | 1/16 RF sample (0.0625) | `make test UNIT=delay` |
| Worst delay error at the top level | 0.016 RF sample (2 fine units) over every delay from 5 mm of the bmode runs (focused, linear, one and four beams) | 1/16 RF sample | `make test UNIT=tb` (geometry checker in the bmode tests) |
| Beamforming sum against its double-precision model | 75.2 dB on point targets, 72.9 dB on speckle | 70 dB | `make test UNIT=sum` |
| Use case 1, top level, against the double-precision model | 61.0 dB (point, one beam), 60.3 dB (point, four beams), 64.0 dB (speckle, four beams) | 70 dB | `make test UNIT=tb` (a known issue) |
| Use case 1, top level, against the bit-exact model | 0 of 25,600 samples differ (point, speckle, 64-line frame) | exact | `make test UNIT=tb` |
| Beam samples recomputed by the retire checker | every sample of every bmode run equal to the recomputed sum of what was consumed | exact | `make test UNIT=tb` (jbf_retire_checker) |
| 64-line frame of continuous input, TREADY 60% | 64 complete packets, no drop, no truncation | no sample dropped | `make test UNIT=tb` (bmode_frame64) |
| Sample path: FIFO (depth 4, both clock domains), frames through the receive front | proved, unbounded (abc pdr) | proof | `make formal` |
| Sample path: ring writes land once, in place, and held reads return them, no macro read and written at once | proved to 52 cycles (abc bmc3) | proof | `make formal` |
| Demodulator response, 1 to 10 MHz | passband within 0.0031 dB, rejection at least 73.6 dB | 0.05 dB, 70 dB | `make test UNIT=demod` (demod_response) |

Synthesis per unit, full build (8 lanes, 16 channels, 4 beams), from
`make synth SYNTH_UNIT=jbf_<unit>`:

| Unit | Cells | Area (um^2) | Flop bits | Macro bits | Worst setup slack (ps) |
| --- | --- | --- | --- | --- | --- |
| jbf_demod | 591,203 | 96,208 | 139,952 | 0 | 327 |
| jbf_sum | 487,243 | 53,883 | 17,761 | 0 | 562 |
| jbf_delay | 365,887 | 50,479 | 54,162 | 0 | 587 |
| jbf_apod | 275,567 | 34,018 | 26,868 | 0 | 591 |
| jbf_tx | 125,151 | 15,384 | 12,319 | 0 | 197 |
| jbf_regs | 95,112 | 16,260 | 18,996 | 65,536 | 392 |
| jbf_post | 89,327 | 12,679 | 15,088 | 0 | 599 |
| jbf_echo | 88,278 | 55,694 | 13,064 | 1,048,576 | 706 |
| jbf_afe | 86,720 | 12,780 | 17,693 | 0 | 874 |
| jbf_out | 11,747 | 1,766 | 2,461 | 0 | 867 |
| jbf_seq | 3,848 | 477 | 423 | 0 | 696 |

`make synth` of the whole top in one run did not finish within an hour in
Yosys, so the figures above come from one run per unit. jbf_post was
synthesized before its output gain was widened to 8.8.

## Known issues

Each line is one open item, with its reason. Failing tests listed here are
also in dv/known_failures.txt, so they run in CI without failing it.

1. Use case 1 misses 70 dB at the top level: 60.3 to 61.0 dB on point
   targets and 64.0 dB on speckle (bmode_point_1beam, bmode_point_4beam,
   bmode_speckle_4beam fail on this check). The bit-exact model reaches the
   same figures, so the specified arithmetic is short. The rotation uses 12
   bits of phase and the interpolator 8 bits of delay fraction, and on
   coherent targets their errors add across channels rather than average out.
2. bmode_frame64 runs a depth of 64 samples (5 mm) to fit the CI time, and its
   SNR of 44 dB on that weak line says little about accuracy.
3. The pair stream reaches the echo ring 36 cycles after the schedule, one
   more than the 35 cycles for which `run` stays low in the fastest
   re-acquisition. A re-acquisition in mid-line can misplace the last pair of
   the old cadence. No test re-acquires in mid-line yet.
4. The top-level tests cover focused firings on a linear array only. Use cases
   2 to 4 (phased array at +-45 degrees and 30 cm, plane and diverging
   firings, a swap in mid-scan) are tested at unit level but not yet through
   jbf_top.
5. The directed top-level tests for the second review's cases (read lag for
   steered lines from both array ends, a swap with the last line dropped,
   maximum front-end skew) are not written yet; the unit tests cover them.
6. Timing is after synthesis only. `make pnr` is set up but has not been run,
   and the gate-level test of the synthesized netlist has not been run.
7. `make synth` of the whole top did not finish in one run; per-unit runs
   stand in for it.
8. The mutation table is not drawn yet, and the coverage target is not set
   up. `make formal` (about 22 minutes) runs outside CI. The FIFO is proved at
   a depth of 4, not at the 8 and 16 frames of the builds (those did not
   converge), the ring proof is bounded at 52 cycles, so it reaches no index
   wrap, and the FIFO's overflow pulse can merge two overflows that arrive
   close together.
9. Flop storage is far above the plan's estimate (about 319 kbit against
   90 kbit), mostly the demodulator's filter state (140 kbit) and the pair
   state in jbf_delay (54 kbit).
10. The receive front has no timeout for lanes whose indices never agree
    during acquisition; only silent lanes are left out.
11. A lane that rejoins after a front-end reset typically raises two to four
    MISSING events first, because its first frame is ahead of the expected
    index.
12. The receive-front unit model was written by the designer of jbf_afe, so it
    is not an independent check.
13. The read-lag bound does not cover the extra transmit time of focused MLA
    beams beyond the focus with wide spacing; the specification tells you to
    add that margin to `READ_LAG`.
14. With the real demodulator delay, `tap_before_start` is never set in the
    full build, so that path is exercised only by a reduced unit build.
15. The testbench's own estimate of round 0 is one round early; the
    calibration shot corrects it, but the cause is not known.
16. rtl/jbf_tx_prep.sv has about 580 lines of logic in one module and is not
    split.
17. The post filter centres output m on input D m - 15 (D - 1), up to 105
    samples late at decimation 8, as the specification states.
