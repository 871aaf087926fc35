#!/usr/bin/env python3
"""Window, interpolation and rotation tables for jbf_apod and jbf_sum, and the
normalization table of the point-rounding correction in jbf_delay."""

import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent

# Window table
WINDOW_SEGMENT_W = 8
WINDOW_ONE = 1 << 15
WINDOW_SLOPE_W = 10

# Interpolation kernel
INTERP_BAND = 0.35
INTERP_POINT_W = 9
INTERP_FRACTION_W = 14
INTERP_COEF_W = 18
INTERP_COEF_FRAC_W = 16
INTERP_STEP_W = 9

# Rotation table and its first-order correction
PHASE_W = 16
SINCOS_PHASE_W = 12
SINCOS_W = 16
SINCOS_AMPLITUDE = (1 << (SINCOS_W - 1)) - 1
SINCOS_STEP_FRAC_W = 25
SINCOS_STEP_SHIFT = 17

# Reciprocal square root for the direction from the aperture centre
NUDGE_MANTISSA_W = 6
NUDGE_GAIN_W = 16
NUDGE_SPAN_W = 11
NUDGE_UNIT_W = 10
NUDGE_UNIT_LIMIT = 1029


def window_table():
    segments = 1 << WINDOW_SEGMENT_W
    u = np.arange(segments + 1) / segments
    value = np.round(WINDOW_ONE * 0.5 * (1.0 + np.cos(np.pi * u))).astype(int)
    slope = value[1:] - value[:-1]
    return value[:-1], slope


def window_eval(value, slope, u16):
    index = u16 >> 8
    fraction = u16 & 0xFF
    return value[index] + ((slope[index] * fraction) >> 8)


def check_window(value, slope):
    u16 = np.arange(1 << 16)
    exact = WINDOW_ONE * 0.5 * (1.0 + np.cos(np.pi * u16 / 65536.0))
    error = np.max(np.abs(window_eval(value, slope, u16) - exact)) / WINDOW_ONE
    print(f"window: worst error {error:.3e} of full scale")
    if error > 1e-4:
        sys.exit("window table error above 1e-4")
    if np.max(np.abs(slope)) >= 1 << (WINDOW_SLOPE_W - 1):
        sys.exit("window slope does not fit")


def interp_kernel(mu):
    taps = np.arange(4)
    width = 2.0 * INTERP_BAND
    gram = width * np.sinc(width * (taps[:, None] - taps[None, :]))
    target = width * np.sinc(width * (taps - 1 - mu))
    return np.linalg.solve(gram, target)


def interp_table():
    points = 1 << INTERP_POINT_W
    table = np.zeros((points + 1, 4), dtype=np.int64)
    for point in range(points + 1):
        kernel = interp_kernel(point / points)
        table[point] = np.round(kernel * (1 << INTERP_COEF_FRAC_W))
    step = table[1:] - table[:-1]
    return table[:-1], step


def interp_eval(table, step, fraction):
    low_w = INTERP_FRACTION_W - INTERP_POINT_W
    point = fraction >> low_w
    low = (fraction & ((1 << low_w) - 1))[:, None]
    return table[point] + ((step[point] * low + (1 << (low_w - 1))) >> low_w)


def check_interp(table, step):
    # The last step must end on the kernel at mu = 1, which is tap 2 alone
    if list(table[-1] + step[-1]) != [0, 0, 1 << INTERP_COEF_FRAC_W, 0]:
        sys.exit("last interpolation step does not end on mu = 1")
    if list(table[0]) != [0, 1 << INTERP_COEF_FRAC_W, 0, 0]:
        sys.exit("interpolation kernel does not pass tap 1 at mu = 0")

    # Sweep every fraction against the kernel, in value and over the band
    steps = 1 << INTERP_FRACTION_W
    fraction = np.arange(steps)
    coef = interp_eval(table, step, fraction)
    scale = float(1 << INTERP_COEF_FRAC_W)
    freq = np.linspace(-INTERP_BAND, INTERP_BAND, 141)
    phasor = np.exp(2j * np.pi * np.outer(freq, np.arange(4) - 1))
    worst_design = 0.0
    worst_quant = 0.0
    worst_coef = 0.0
    square_sum = 0.0
    for index in fraction:
        mu = index / steps
        exact = np.exp(2j * np.pi * freq * mu)
        design = interp_kernel(mu)
        error = coef[index] / scale - design
        worst_design = max(worst_design, np.max(np.abs(phasor @ design - exact)))
        worst_quant = max(worst_quant, np.max(np.abs(phasor @ error)))
        worst_coef = max(worst_coef, np.max(np.abs(error)))
        square_sum += float(np.sum(error**2))
    rms = math.sqrt(square_sum / (4 * steps))
    tap_power = 10 * math.log10(square_sum / steps)
    print(f"interp: band +-{INTERP_BAND}, kernel error {worst_design:.3e}, "
          f"coefficient error worst {worst_coef:.2e} rms {rms:.2e}, "
          f"summed over taps {tap_power:.1f} dB, in band {worst_quant:.3e}")
    print(f"interp: coefficients {coef.min()} to {coef.max()}, "
          f"largest sum of magnitudes {np.max(np.sum(np.abs(coef), axis=1))}")

    limit = 1 << (INTERP_COEF_W - 1)
    if max(np.max(np.abs(table)), np.max(np.abs(coef))) >= limit:
        sys.exit("interpolation coefficient does not fit")
    if np.max(step) >= 1 << (INTERP_STEP_W - 1) or np.min(step) < -(1 << (INTERP_STEP_W - 1)):
        sys.exit("interpolation step does not fit")
    if worst_coef > 2e-5:
        sys.exit("interpolated coefficient error above 2e-5")
    if worst_quant > 5e-5:
        sys.exit("coefficient error in band above 5e-5")


def sincos_table():
    entries = 1 << (SINCOS_PHASE_W - 3)
    angle = 2.0 * np.pi * (np.arange(entries) + 0.5) / (1 << SINCOS_PHASE_W)
    cosine = np.round(SINCOS_AMPLITUDE * np.cos(angle)).astype(int)
    sine = np.round(SINCOS_AMPLITUDE * np.sin(angle)).astype(int)
    return cosine, sine


def sincos_step_table():
    residual_w = PHASE_W - SINCOS_PHASE_W
    centre = 1 << (residual_w - 1)
    scale = (1 << SINCOS_STEP_FRAC_W) * 2.0 * np.pi / (1 << PHASE_W)
    step = [int(round(scale * (residual - centre))) for residual in range(1 << residual_w)]
    return step + [-value for value in step]


def sincos_eval(cosine, sine, step, phase):
    residual_w = PHASE_W - SINCOS_PHASE_W
    coarse = phase >> residual_w
    residual = phase & ((1 << residual_w) - 1)
    octant = coarse >> (SINCOS_PHASE_W - 3)
    index = coarse & ((1 << (SINCOS_PHASE_W - 3)) - 1)
    index = np.where(octant & 1, index ^ ((1 << (SINCOS_PHASE_W - 3)) - 1), index)
    swap = ((octant ^ (octant >> 1)) & 1) == 1
    near = np.where(swap, sine[index], cosine[index])
    far = np.where(swap, cosine[index], sine[index])
    factor = step[(((octant >> 1) & 1) << residual_w) + residual]
    near_fix = (256 * near - ((far * factor) >> SINCOS_STEP_SHIFT) + 128) >> 8
    far_fix = (256 * far + ((near * factor) >> SINCOS_STEP_SHIFT) + 128) >> 8
    cos_sign = np.where(((octant >> 2) ^ (octant >> 1)) & 1, -1, 1)
    sin_sign = np.where((octant >> 2) & 1, -1, 1)
    return near_fix, far_fix, cos_sign * near_fix, sin_sign * far_fix


def check_sincos(cosine, sine, step):
    phase = np.arange(1 << PHASE_W)
    near, far, cos_value, sin_value = sincos_eval(cosine, sine, np.array(step), phase)
    exact = SINCOS_AMPLITUDE * np.exp(2j * np.pi * phase / (1 << PHASE_W))
    error = np.abs(cos_value + 1j * sin_value - exact)
    rms = np.sqrt(np.mean(error**2)) / SINCOS_AMPLITUDE
    print(f"rotation: worst error {np.max(error):.2f} LSB, rms {20 * np.log10(rms):.1f} dB of full scale")
    if min(near.min(), far.min()) < 0 or max(near.max(), far.max()) > SINCOS_AMPLITUDE:
        sys.exit("corrected rotation leaves 0 to 32767")
    if np.max(np.abs(step)) >= 1 << (SINCOS_W - 1):
        sys.exit("rotation step does not fit")
    if np.max(error) > 2.0:
        sys.exit("rotation error above 2 LSB")


def nudge_table():
    first = 1 << NUDGE_MANTISSA_W
    gain = []
    for index in range(3 * first):
        value = (1 << 15) / math.sqrt((first + index + 0.5) / first)
        # Round half away from zero; every entry is positive
        gain.append(int(math.floor(value + 0.5)))
    return gain


def nudge_unit(gain, a_x, a_z):
    square = a_x * a_x + a_z * a_z
    k = np.zeros_like(square)
    for bit in range(1, 12):
        k = np.where(square >= (1 << (2 * bit)), bit, k)
    mantissa = np.where(k <= 3, square << np.maximum(6 - 2 * k, 0), square >> np.maximum(2 * k - 6, 0))
    g = np.array(gain)[mantissa - (1 << NUDGE_MANTISSA_W)]
    u_x = (a_x * g + (1 << (k + 4))) >> (k + 5)
    u_z = (a_z * g + (1 << (k + 4))) >> (k + 5)
    return mantissa, u_x, u_z


def check_nudge(gain):
    if max(gain) >= 1 << (NUDGE_GAIN_W - 1):
        sys.exit("nudge gain does not fit")
    # Sweep every scaled direction, one row of a_x at a time
    side = 1 << NUDGE_SPAN_W
    a_z = np.arange(-side, side, dtype=np.int64)
    worst_unit = 0
    worst_length = 0.0
    for row in range(-side, side):
        a_x = np.full_like(a_z, row)
        keep = (a_x != 0) | (a_z != 0)
        mantissa, u_x, u_z = nudge_unit(gain, a_x[keep], a_z[keep])
        if mantissa.min() < 64 or mantissa.max() > 255:
            sys.exit("nudge mantissa leaves 64 to 255")
        worst_unit = max(worst_unit, int(np.max(np.abs(u_x))), int(np.max(np.abs(u_z))))
        length = np.hypot(u_x, u_z) / (1 << NUDGE_UNIT_W)
        worst_length = max(worst_length, float(np.max(np.abs(length - 1.0))))
    print(f"nudge: largest unit component {worst_unit}, worst length error {worst_length:.2e}")
    if worst_unit > NUDGE_UNIT_LIMIT:
        sys.exit(f"nudge unit component above {NUDGE_UNIT_LIMIT}")


def hex_field(value, width):
    return f"{width}'h{value & ((1 << width) - 1):0{(width + 3) // 4}x}"


def emit_array(lines, name, entry_w, values, width):
    lines.append(f"  localparam logic [{entry_w}-1:0] {name}[{len(values)}] = '{{")
    for index, value in enumerate(values):
        comma = "," if index + 1 < len(values) else ""
        lines.append(f"      {hex_field(int(value), width)}{comma}")
    lines.append("  };")


def write_window_pkg(value, slope):
    lines = [
        "// Juterbog-BF apodization window table",
        "// Generated by scripts/gen_tables.py. Do not edit.",
        "",
        "package jbf_window_pkg;",
        "",
        f"  localparam int unsigned WindowSegmentW = {WINDOW_SEGMENT_W};",
        "  localparam int unsigned WindowValueW = 16;",
        f"  localparam int unsigned WindowSlopeW = {WINDOW_SLOPE_W};",
        "",
        "  // Taper 0.5 (1 + cos(pi u)) at the segment starts",
    ]
    emit_array(lines, "WindowValue", "WindowValueW", value, 16)
    lines += ["", "  // Step to the next segment start"]
    emit_array(lines, "WindowSlope", "WindowSlopeW", slope, WINDOW_SLOPE_W)
    lines += ["", "endpackage", ""]
    (ROOT / "rtl" / "jbf_window_pkg.sv").write_text("\n".join(lines))


def write_interp_pkg(table, interp_step, cosine, sine, step):
    half = len(cosine) // 2
    lines = [
        "// Juterbog-BF interpolation and rotation tables",
        "// Generated by scripts/gen_tables.py. Do not edit.",
        "",
        "package jbf_interp_pkg;",
        "",
        f"  localparam int unsigned InterpPointW = {INTERP_POINT_W};",
        f"  localparam int unsigned InterpFractionW = {INTERP_FRACTION_W};",
        f"  localparam int unsigned InterpCoefW = {INTERP_COEF_W};",
        f"  localparam int unsigned InterpCoefFracW = {INTERP_COEF_FRAC_W};",
        f"  localparam int unsigned InterpStepW = {INTERP_STEP_W};",
        f"  localparam int unsigned SinCosPhaseW = {SINCOS_PHASE_W};",
        "  localparam int unsigned SinCosIndexW = SinCosPhaseW - 3;",
        f"  localparam int unsigned SinCosW = {SINCOS_W};",
        f"  localparam int unsigned SinCosResidualW = {PHASE_W - SINCOS_PHASE_W};",
        f"  localparam int unsigned SinCosStepShift = {SINCOS_STEP_SHIFT};",
        "",
    ]
    # Every table stays at or below 16,384 bits, the largest ROM the
    # synthesis flow maps to logic.
    for tap in range(4):
        lines.append(f"  // Least-squares kernel for +-{INTERP_BAND} of the sample rate, tap {tap}")
        emit_array(lines, f"InterpTap{tap}", "InterpCoefW", table[:, tap], INTERP_COEF_W)
        lines.append("")
        lines.append(f"  // Step to the next point of tap {tap}, the last one ending at mu = 1")
        emit_array(lines, f"InterpStep{tap}", "InterpStepW", interp_step[:, tap], INTERP_STEP_W)
        lines.append("")
    for name, values in (("Cos", cosine), ("Sin", sine)):
        for part, label in ((0, "lower"), (1, "upper")):
            lines.append(f"  // {name}ine over the {label} half of the first octant, half-step angles")
            emit_array(lines, f"{name}Table{part}", "SinCosW",
                       values[part * half:(part + 1) * half], SINCOS_W)
            lines.append("")
    lines.append(f"  // Residual angle times 2^{SINCOS_STEP_FRAC_W} rad, then the same negated")
    emit_array(lines, "SinCosStep", "SinCosW", step, SINCOS_W)
    lines += ["", "endpackage", ""]
    (ROOT / "rtl" / "jbf_interp_pkg.sv").write_text("\n".join(lines))


def write_nudge_pkg(gain):
    lines = [
        "// Juterbog-BF point-rounding normalization table",
        "// Generated by scripts/gen_tables.py. Do not edit.",
        "",
        "package jbf_nudge_pkg;",
        "",
        f"  localparam int unsigned NudgeMantissaW = {NUDGE_MANTISSA_W};",
        f"  localparam int unsigned NudgeGainW = {NUDGE_GAIN_W};",
        f"  localparam int unsigned NudgeSpanW = {NUDGE_SPAN_W};",
        f"  localparam int unsigned NudgeUnitW = {NUDGE_UNIT_W};",
        f"  localparam int unsigned NudgeUnitLimit = {NUDGE_UNIT_LIMIT};",
        "",
        "  // 2^15 / sqrt(m / 64) at the middle of each step m = 64 to 255",
    ]
    emit_array(lines, "NudgeGain", "NudgeGainW", gain, NUDGE_GAIN_W)
    lines += ["", "endpackage", ""]
    (ROOT / "rtl" / "jbf_nudge_pkg.sv").write_text("\n".join(lines))


def main():
    print("gen_tables: window")
    value, slope = window_table()
    check_window(value, slope)
    write_window_pkg(value, slope)

    print("gen_tables: interpolation kernel")
    table, interp_step = interp_table()
    check_interp(table, interp_step)

    print("gen_tables: rotation")
    cosine, sine = sincos_table()
    step = sincos_step_table()
    check_sincos(cosine, sine, step)
    write_interp_pkg(table, interp_step, cosine, sine, step)

    print("gen_tables: nudge normalization")
    gain = nudge_table()
    check_nudge(gain)
    write_nudge_pkg(gain)
    print("gen_tables: wrote rtl/jbf_window_pkg.sv, rtl/jbf_interp_pkg.sv and rtl/jbf_nudge_pkg.sv")


if __name__ == "__main__":
    main()
