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

@RESULTS@