// Self-checks of the model: bit-exact stages against their double-precision forms

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>

#include "jbf_fixed.h"
#include "jbf_geometry.h"
#include "jbf_stages.h"

namespace jbf {

namespace {

int failures = 0;

void expect(bool condition, const char* what, double value) {
  std::printf("  %-52s %12.6g  %s\n", what, value, condition ? "ok" : "FAILED");
  if (!condition) failures++;
}

double snr(double signal, double noise) { return noise > 0 ? 10.0 * std::log10(signal / noise) : 999.0; }

class ToneFrames : public FrameSource {
 public:
  double cycles_per_frame = 5.0 / 37.5;
  double amplitude = 6000.0;
  std::array<int16_t, 128> buffer{};
  const std::array<int16_t, 128>& frame(int64_t global) override {
    for (int slot = 0; slot < 128; slot++) {
      double phase = 2.0 * M_PI * (cycles_per_frame * double(global) + slot / 128.0);
      buffer[slot] = int16_t(std::lround(amplitude * std::cos(phase) + 100.0 * std::sin(0.01 * double(global))));
    }
    return buffer;
  }
};

void check_reciprocal() {
  double worst = 0.0;
  bool above = false;
  for (uint64_t x = 1; x < (1u << 16); x++) {
    Reciprocal r = reciprocal(x);
    double exact = std::ldexp(1.0, 15 + r.shift) / double(x);
    worst = std::max(worst, (exact - double(r.y)) / exact);
    if (double(r.y) > exact) above = true;
  }
  expect(worst < 9.2e-5, "reciprocal relative error (spec below 9.2e-5)", worst);
  expect(!above, "reciprocal never above the exact value", above);

  // Every mantissa of the 20-bit form
  worst = 0.0;
  above = false;
  for (uint64_t x = 1; x < (1u << 20); x++) {
    Reciprocal r = reciprocal(x, 20);
    double exact = std::ldexp(1.0, 19 + r.shift) / double(x);
    worst = std::max(worst, (exact - double(r.y)) / exact);
    if (double(r.y) > exact) above = true;
  }
  expect(worst < 5.8e-6, "20-bit reciprocal relative error (spec below 5.8e-6)", worst);
  expect(!above, "20-bit reciprocal never above the exact value", above);
}

void check_kernel() {
  const auto& table = interp_table();
  const int one = 1 << kKernelFractionBits;
  expect(table[0][0] == 0 && table[0][1] == one && table[0][2] == 0 && table[0][3] == 0,
         "kernel passes tap 1 at mu 0", table[0][1]);
  int asymmetry = 0;
  for (int f = 1; f < kKernelPoints; f++)
    for (int t = 0; t < 4; t++)
      asymmetry = std::max(asymmetry, std::abs(table[f][t] - table[kKernelPoints - f][3 - t]));
  expect(asymmetry <= 1, "kernel symmetry h_t(mu) = h_3-t(1-mu), LSB", asymmetry);

  // Entries and steps within their stated widths
  int widest_entry = 0;
  int widest_step = 0;
  for (int f = 0; f <= kKernelPoints; f++)
    for (int t = 0; t < 4; t++) {
      widest_entry = std::max(widest_entry, std::abs(table[f][t]));
      if (f < kKernelPoints) widest_step = std::max(widest_step, std::abs(table[f + 1][t] - table[f][t]));
    }
  bool steps_fit = true;
  for (int f = 0; f < kKernelPoints; f++)
    for (int t = 0; t < 4; t++) {
      int step = table[f + 1][t] - table[f][t];
      steps_fit = steps_fit && step >= -(1 << (kKernelStepBits - 1)) && step < (1 << (kKernelStepBits - 1));
    }
  expect(widest_entry < (1 << (kKernelEntryBits - 1)), "largest table entry within 18 bits", widest_entry);
  expect(steps_fit, "largest table step within 9 bits", widest_step);

  // Interpolated coefficients against the kernel at every fraction
  const auto& coefficients = interp_coefficients();
  double worst = 0.0;
  double power = 0.0;
  bool coefficients_fit = true;
  for (int fraction = 0; fraction < kFractionSteps; fraction++) {
    std::array<double, 4> h = interp_kernel(fraction / double(kFractionSteps));
    for (int t = 0; t < 4; t++) {
      double error = coefficients[fraction][t] / double(one) - h[t];
      worst = std::max(worst, std::fabs(error));
      power += error * error;
      coefficients_fit = coefficients_fit && std::abs(coefficients[fraction][t]) < (1 << (kKernelEntryBits - 1));
    }
  }
  double rms = std::sqrt(power / (4.0 * kFractionSteps));
  expect(worst <= 1.6e-5, "worst coefficient error at any fraction (spec 1.6e-5)", worst);
  expect(rms <= 5.7e-6 * 1.05, "rms coefficient error over every fraction (spec 5.7e-6)", rms);
  expect(coefficients_fit, "every coefficient within 18 bits", coefficients_fit);
  bool on_points = true;
  for (int f = 0; f < kKernelPoints; f++)
    for (int t = 0; t < 4; t++)
      on_points = on_points && coefficients[f << (kFractionBits - kKernelPointBits)][t] == table[f][t];
  expect(on_points, "coefficients equal the table at its points", on_points);

  double difference = 0.0;
  for (int k = 0; k <= 1000; k++) {
    std::array<double, 4> solved = interp_kernel(k / 1000.0);
    std::array<double, 4> fast = interp_kernel_fast(k / 1000.0);
    for (int t = 0; t < 4; t++) difference = std::max(difference, std::fabs(solved[t] - fast[t]));
  }
  expect(difference < 1e-12, "kernel from the inverse matches the solved kernel", difference);
}

void check_rotation() {
  double worst = 0.0;
  double power = 0.0;
  bool in_range = true;
  for (unsigned phase = 0; phase < 65536; phase++) {
    int c, s;
    rotation(phase, &c, &s);
    double angle = 2.0 * M_PI * phase / 65536.0;
    double error_c = c - 32767.0 * std::cos(angle);
    double error_s = s - 32767.0 * std::sin(angle);
    worst = std::max(worst, std::max(std::fabs(error_c), std::fabs(error_s)));
    power += error_c * error_c + error_s * error_s;
    in_range = in_range && std::abs(c) <= 32767 && std::abs(s) <= 32767;
  }
  double rms_db = 10.0 * std::log10(power / 2.0 / 65536.0 / (32767.0 * 32767.0));
  expect(worst <= 1.3, "rotation error against 32767 exp(j 2 pi phase / 65536), LSB", worst);
  expect(rms_db <= -95.0 + 0.5, "rotation rms error, dB of full scale (spec -95)", rms_db);
  expect(in_range, "rotation stays within 32767", in_range);
}

void check_nco() {
  double worst = 0.0;
  bool in_range = true;
  for (unsigned p = 0; p < 65536; p++) {
    int cosine = 0, negative_sine = 0;
    nco(p, 1, &cosine, &negative_sine);
    double angle = 2.0 * M_PI * p / 65536.0;
    worst = std::max({worst, std::fabs(cosine - 131071.0 * std::cos(angle)),
                      std::fabs(negative_sine + 131071.0 * std::sin(angle))});
    in_range = in_range && std::abs(cosine) <= 131071 && std::abs(negative_sine) <= 131071;
  }
  expect(worst <= 1.1, "NCO error against 131071 exp(-j phi), LSB", worst);
  expect(in_range, "NCO stays within 131071", in_range);
}

void check_demod() {
  Config config;
  config.nco_step = 8738;
  config.dc_shift = 8;
  ToneFrames frames;
  Demodulator demod;
  demod.reset(1000);
  demod.run_to_round(config, frames, 600);
  double signal = 0, noise = 0, unrounded_noise = 0;
  for (int slot = 0; slot < 128; slot += 5)
    for (int64_t round = 300; round <= 600; round++) {
      const Demodulator::Sample* sample = demod.sample(slot, round);
      std::complex<double> exact(sample->exact.real(), sample->exact.imag());
      signal += std::norm(sample->ideal);
      noise += std::norm(exact - sample->ideal);
      unrounded_noise += std::norm(sample->unrounded - sample->ideal);
    }
  expect(snr(signal, noise) > 70.0, "demodulator exact against double, dB", snr(signal, noise));
  expect(snr(signal, unrounded_noise) > 80.0, "demodulator before the ring rounding against double, dB",
         snr(signal, unrounded_noise));
  const Demodulator::Sample* sample = demod.sample(0, 600);
  double magnitude = std::abs(sample->ideal);
  expect(std::fabs(magnitude / (2.0 * frames.amplitude) - 1.0) < 0.01, "baseband amplitude is 2A at 5 MHz",
         magnitude / frames.amplitude);
}

void check_post() {
  std::mt19937_64 rng(7);
  std::normal_distribution<double> normal(0.0, 3000.0 * 65536.0);
  for (unsigned decim = 0; decim < 4; decim++) {
    std::vector<int64_t> x(512);
    std::vector<double> ideal(512);
    double state = 0;
    for (size_t n = 0; n < x.size(); n++) {
      state = 0.9 * state + 0.1 * normal(rng);
      x[n] = int64_t(std::llround(state));
      ideal[n] = double(x[n]) / 65536.0;
    }
    PostOutput out = post_component(x, ideal, decim, 0x0100, hb2_coefficients());
    double signal = 0, noise = 0;
    for (size_t m = 0; m < out.exact.size(); m++) {
      signal += out.ideal[m] * out.ideal[m];
      noise += (out.exact[m] - out.ideal[m]) * (out.exact[m] - out.ideal[m]);
    }
    // Output rounding alone gives 1/12 LSB squared
    char label[64];
    std::snprintf(label, sizeof(label), "post filter mean square error, D=%u, LSB^2", 1u << decim);
    expect(noise / out.exact.size() < 0.1, label, noise / out.exact.size());
  }
  bool saturated = false;
  PostOutput clip = post_component({int64_t(40000) * 65536}, {40000.0}, 0, 0x0100, hb2_coefficients());
  saturated = clip.saturated && clip.exact[0] == 32767;
  expect(saturated, "gain saturates and reports it", clip.exact[0]);
  expect(clip.wide_saturated && clip.wide[0] == 32767 * 65536, "wide gain saturates at 32767 LSB and reports it",
         clip.wide[0] / 65536.0);
  PostOutput low = post_component({int64_t(-40000) * 65536}, {-40000.0}, 0, 0x0100, hb2_coefficients());
  expect(low.wide_saturated && low.wide[0] == -32768 * 65536, "wide gain saturates at -32768 LSB",
         low.wide[0] / 65536.0);

  // Wide rounding half away from zero at 2^-16 LSB: products of 8, -8, 7 and -7 at gain 1
  PostOutput halves = post_component({16 * 8, -16 * 8, 16 * 7, -16 * 7}, {0.0, 0.0, 0.0, 0.0}, 0, 1,
                                     hb2_coefficients());
  expect(halves.wide == std::vector<int32_t>{1, -1, 0, 0} && !halves.wide_saturated, "wide rounding of half a unit",
         halves.wide[0]);

  // Wide samples lie within half a unit of the unrounded value, and a sample 16-bit rounding clips may pass wide
  std::mt19937_64 wide_rng(11);
  std::normal_distribution<double> wide_normal(0.0, 20000.0 * 65536.0);
  std::vector<int64_t> x(256);
  for (int64_t& value : x) value = int64_t(std::llround(wide_normal(wide_rng)));
  PostOutput out = post_component(x, std::vector<double>(x.size(), 0.0), 1, 0x01A0, hb2_coefficients());
  double worst = 0.0;
  for (size_t m = 0; m < out.wide.size(); m++) {
    double clamped = std::clamp(out.unrounded[m], -32768.0, 32767.0);
    worst = std::max(worst, std::fabs(out.wide[m] / 65536.0 - clamped));
  }
  expect(worst <= 0.5 / 65536.0 + 1e-12, "wide sample from the unrounded value, 2^-16 LSB", worst * 65536.0);
}

void check_pair() {
  std::mt19937_64 rng(3);
  std::uniform_int_distribution<int> tap(-20000, 20000);
  double signal = 0, noise = 0;
  for (int k = 0; k < 20000; k++) {
    std::array<std::complex<int>, 4> taps;
    for (auto& t : taps) t = {tap(rng), tap(rng)};
    unsigned fraction = unsigned(rng() % kFractionSteps);
    unsigned phase = unsigned(rng() % 65536);
    unsigned weight = unsigned(rng() % 32769);
    std::complex<int64_t> r = pair_term(taps, fraction, phase, weight);
    std::array<double, 4> h = interp_kernel(fraction / double(kFractionSteps));
    std::complex<double> v = 0;
    for (int t = 0; t < 4; t++) v += h[t] * std::complex<double>(taps[t].real(), taps[t].imag());
    double angle = 2.0 * M_PI * phase / 65536.0;
    std::complex<double> ideal = 256.0 * weight / 32768.0 * std::complex<double>(std::cos(angle), std::sin(angle)) * v;
    signal += std::norm(ideal);
    noise += std::norm(std::complex<double>(double(r.real()), double(r.imag())) - ideal);
  }
  expect(snr(signal, noise) > 60.0, "pair term exact against double, random taps, dB", snr(signal, noise));
}

void check_sincos() {
  // Compare every input with double precision, at full width and rounded to 22 bits
  double worst = 0.0;
  double worst22 = 0.0;
  int64_t largest = 0;
  for (int a = -32768; a < 32768; a++) {
    SinCos sc = sincos_unit(a);
    SinCos sc22 = sincos22(a);
    double angle = a / 128.0 * M_PI / 180.0;
    worst = std::max(worst, std::fabs(std::ldexp(double(sc.sin), -25) - std::sin(angle)));
    worst = std::max(worst, std::fabs(std::ldexp(double(sc.cos), -25) - std::cos(angle)));
    worst22 = std::max(worst22, std::fabs(std::ldexp(double(sc22.sin), -22) - std::sin(angle)));
    worst22 = std::max(worst22, std::fabs(std::ldexp(double(sc22.cos), -22) - std::cos(angle)));
    largest = std::max<int64_t>({largest, std::llabs(sc.sin), std::llabs(sc.cos)});
  }
  expect(worst <= std::ldexp(0.60, -25), "sine and cosine error, units of 2^-25 (spec 0.60)", std::ldexp(worst, 25));
  expect(worst22 <= std::ldexp(0.58, -22), "S22 and C22 error, units of 2^-22 (spec 0.58)", std::ldexp(worst22, 22));
  expect(largest <= (int64_t{1} << 25), "largest sine or cosine magnitude, units of 2^-25", double(largest));
}

void check_root_correction() {
  // Check every table entry against the exact rounding of 2^15 / sqrt((129 + 2j) / 128)
  const auto& table = kappa_table();
  int wrong = 0;
  for (int j = 0; j < kKappaTableSize; j++) {
    int64_t g = table[j];
    int64_t divisor = 129 + 2 * j;
    int64_t target = int64_t{1} << 39;
    if ((2 * g - 1) * (2 * g - 1) * divisor > target || (2 * g + 1) * (2 * g + 1) * divisor <= target) wrong++;
  }
  expect(wrong == 0, "kappa table entries off their formula", wrong);
  std::printf("  kappa table G[0] %lld, G[191] %lld\n", static_cast<long long>(table[0]),
              static_cast<long long>(table[kKappaTableSize - 1]));

  // Draw point and element roundings as the unit forms them, delta = e - 2^8 f with f signed
  std::mt19937_64 rng(11);
  std::uniform_int_distribution<int64_t> error(-8192, 8191);
  std::uniform_int_distribution<int64_t> fraction(-32, 31);
  std::uniform_int_distribution<int> width(0, 21);
  auto coordinate = [&]() {
    int bits = width(rng);
    int64_t value = bits == 0 ? 0 : int64_t((int64_t{1} << (bits - 1)) | (rng() & ((uint64_t{1} << (bits - 1)) - 1)));
    return (rng() & 1) ? -value : value;
  };
  auto delta = [&]() { return error(rng) - 256 * fraction(rng); };

  // Compare kappa with the exact projection on random directions of every length
  const int trials = 200000;
  double worst = 0.0;
  double sum = 0.0;
  int centred = 0;
  int64_t largest = 0;
  for (int t = 0; t < trials; t++) {
    int64_t dx = coordinate();
    int64_t dz = coordinate();
    int64_t ex = delta();
    int64_t ez = delta();
    if (t % 4 == 0) {
      ex = (rng() & 1) ? -16128 : 16383;
      ez = (rng() & 1) ? -16128 : 16383;
    }
    RootCorrection correction = root_correction(ex, ez, dx, dz, 0);
    largest = std::max<int64_t>(largest, std::llabs(correction.kappa));
    if (dx == 0 && dz == 0) {
      if (correction.kappa != 0 || correction.fraction != 0) worst = 1e9;
      centred++;
      continue;
    }
    double exact = (double(ex) * double(dx) + double(ez) * double(dz)) / 16384.0 / std::hypot(double(dx), double(dz));
    double difference = double(correction.kappa) / 256.0 - exact;
    worst = std::max(worst, std::fabs(difference));
    sum += difference;
  }
  std::printf("  kappa over %d random directions (%d on the element): worst %.4f, mean %+.5f fine units off the "
              "exact projection\n",
              trials, centred, worst, sum / double(trials - centred));
  expect(largest <= 364, "largest kappa, 1/256 fine unit (spec -364 to 364)", double(largest));
  expect(centred > 0 && worst < 1e9, "kappa and F are zero on the element", centred);

  // Range with kappa against the exact distance between the unrounded point and element, from 1 mm
  const double millimetre = kFinePerMetre * 1e-3;
  std::uniform_real_distribution<double> angle(-M_PI, M_PI);
  auto draw = [&](double shortest, int64_t* dx, int64_t* dz) {
    std::uniform_real_distribution<double> reach(std::log(shortest), std::log(double(1 << 21) - 2.0));
    double length = std::exp(reach(rng));
    double direction = angle(rng);
    *dx = std::llround(length * std::sin(direction));
    *dz = std::llround(length * std::cos(direction));
    return std::hypot(double(*dx), double(*dz)) >= shortest;
  };
  double worst_range = 0.0;
  double sum_range = 0.0;
  int over = 0;
  int drawn = 0;
  for (int t = 0; t < trials; t++) {
    int64_t dx, dz;
    if (!draw(millimetre, &dx, &dz)) continue;
    int64_t ex = delta();
    int64_t ez = delta();
    double rounded = std::hypot(double(dx), double(dz));
    double exact = std::hypot(double(dx) + ex / 16384.0, double(dz) + ez / 16384.0);
    double difference = rounded + root_correction(ex, ez, dx, dz, 0).kappa / 256.0 - exact;
    worst_range = std::max(worst_range, std::fabs(difference));
    sum_range += difference;
    if (std::fabs(difference) >= 0.015) over++;
    drawn++;
  }
  std::printf("  range with kappa from 1 mm over %d pairs: worst %.4f, mean %+.5f fine units\n", drawn, worst_range,
              sum_range / drawn);
  expect(drawn > 0 && over == 0, "range with kappa 0.015 fine unit or more off the exact distance", over);

  // Root fraction F against sqrt(Q) - R on every short vector from 30 fine units
  double worst_short = 0.0;
  int outside_short = 0;
  for (int64_t dx = -300; dx <= 300; dx++)
    for (int64_t dz = -300; dz <= 300; dz++) {
      int64_t q = dx * dx + dz * dz;
      if (q < 900) continue;
      int64_t root = isqrt64(uint64_t(q));
      RootCorrection correction = root_correction(0, 0, dx, dz, q - root * root);
      double difference = std::fabs(correction.fraction / 256.0 - (std::sqrt(double(q)) - double(root)));
      worst_short = std::max(worst_short, difference);
      if (difference > 0.021) outside_short++;
    }
  std::printf("  root fraction F on every vector of 30 to 300 fine units: worst %.4f fine units\n", worst_short);
  expect(outside_short == 0, "F off sqrt(Q) - R by more than 0.021, 30 to 300 fine units", outside_short);

  // Root fraction F against sqrt(Q) - R, from 30 and from 1,000 fine units
  for (double shortest : {30.0, 1000.0}) {
    double bound = shortest < 100.0 ? 0.021 : 0.009;
    double worst_fraction = 0.0;
    double sum_fraction = 0.0;
    int outside = 0;
    int count = 0;
    int64_t widest = 0;
    for (int t = 0; t < trials; t++) {
      int64_t dx, dz;
      if (!draw(shortest, &dx, &dz)) continue;
      int64_t q = dx * dx + dz * dz;
      int64_t root = isqrt64(uint64_t(q));
      int64_t remainder = q - root * root;
      RootCorrection correction = root_correction(0, 0, dx, dz, remainder);
      double difference = correction.fraction / 256.0 - (std::sqrt(double(q)) - double(root));
      worst_fraction = std::max(worst_fraction, std::fabs(difference));
      sum_fraction += difference;
      if (std::fabs(difference) > bound) outside++;
      widest = std::max<int64_t>(widest, remainder);
      count++;
    }
    char label[96];
    std::printf("  root fraction F from %.0f fine units over %d pairs: worst %.4f, mean %+.5f fine units\n", shortest,
                count, worst_fraction, sum_fraction / count);
    std::snprintf(label, sizeof(label), "F off sqrt(Q) - R by more than %.3f from %.0f fine units", bound, shortest);
    expect(count > 0 && outside == 0, label, outside);
    std::snprintf(label, sizeof(label), "mean of F - (sqrt(Q) - R) from %.0f, about -0.002", shortest);
    expect(std::fabs(sum_fraction / count + 0.002) < 0.001, label, sum_fraction / count);
  }
}

// Programmed positions to 1/64 fine unit, and the exact path on the probe's own positions
void check_element_positions() {
  std::mt19937_64 rng(13);
  std::uniform_real_distribution<double> coordinate(-1048000.0, 1048000.0);
  Config config;
  double worst = 0.0;
  int bad_fraction = 0;
  int not_rounded = 0;
  for (int t = 0; t < 100000; t++) {
    int e = t % 128;
    double x = t < 4 ? -0.0078125 * t : coordinate(rng);
    double z = coordinate(rng) / 64.0;
    place_element(config, e, x, z);
    Point programmed = programmed_position(config, e);
    worst = std::max({worst, std::fabs(programmed.x - x), std::fabs(programmed.z - z)});
    if (std::fabs(config.element_x[e] - x) > 0.5 + 1.0 / 128.0 || std::fabs(config.element_z[e] - z) > 0.5 + 1.0 / 128.0)
      not_rounded++;
    if (std::abs(config.element_x_frac[e] + 0.5) > 32 || std::abs(config.element_z_frac[e] + 0.5) > 32) bad_fraction++;
  }
  expect(worst <= 1.0 / 128.0 + 1e-9, "programmed element position off the probe, fine units", worst);
  expect(bad_fraction == 0, "element fractions outside -32 to 31", bad_fraction);
  expect(not_rounded == 0, "whole part of a position not its nearest whole unit", not_rounded);

  // Move one element of the probe by less than the register step and watch the exact delay follow it
  Config moved;
  for (int e = 0; e < 128; e++) place_element(moved, e, (e - 63.5) * 936.7, 0.0);
  Config still = moved;
  moved.probe_x[40] += 0.005;
  Line line;
  line.scan.beams = 1;
  line.scan.depth = 100;
  line.firing.focus = 4;
  LineGeometry a(moved, line, 0, 0), b(still, line, 0, 0);
  a.step(0);
  b.step(0);
  for (unsigned n = 1; n <= 80; n++) {
    a.step(n);
    b.step(n);
  }
  int others = 0;
  for (int slot = 0; slot < 128; slot++)
    if (slot != 40 && a.pair(0, slot).ideal_position != b.pair(0, slot).ideal_position) others++;
  double shift = (a.pair(0, 40).ideal_position - b.pair(0, 40).ideal_position) * 512.0;
  bool same_registers = a.pair(0, 40).fraction == b.pair(0, 40).fraction && a.pair(0, 40).phase == b.pair(0, 40).phase;
  expect(others == 0 && same_registers && std::fabs(shift) > 0.001 && std::fabs(shift) <= 0.005 + 1e-9,
         "exact delay follows the probe position, fine units", shift);
}

// Beam axes against the integer angles and origins of the Beam points table, left and right beams alike
void check_beam_geometry() {
  const char* names[] = {"linear", "curved", "phased"};
  for (unsigned type : {kLinear, kCurved, kPhased}) {
    Config config;
    config.array_type = type;
    config.curve_radius = 1000000;
    double worst_angle = 0.0, worst_origin = 0.0;
    unsigned negative = 0, positive = 0;
    for (unsigned beams = 1; beams <= 4; beams++)
      for (unsigned spacing : {0u, 8u, 16u, 96u, 255u})
        for (int origin : {-96, 0, 40})
          for (int angle : {-180, 0, 100}) {
            Line line;
            line.scan.beams = beams;
            line.scan.mla_spacing = spacing;
            line.firing.origin = origin;
            line.firing.angle = angle;
            for (unsigned b = 0; b < beams; b++) {
              int offset = 2 * int(b) - (int(beams) - 1);
              int step = offset * int(spacing);
              int theta = 32 * angle;
              double x = 256.0 * origin, z = 0.0;
              if (type == kLinear) x += 8.0 * step;
              if (type == kPhased) theta += step;
              if (type == kCurved) {
                int phi = 16 * origin + step;
                theta += phi;
                double arc = phi / 128.0 * M_PI / 180.0;
                x = config.curve_radius * std::sin(arc);
                z = config.curve_radius * (std::cos(arc) - 1.0);
              }
              double radians = theta / 128.0 * M_PI / 180.0;
              BeamGeometry beam = beam_geometry(config, line, b);
              double error = std::fabs(std::atan2(beam.direction.x, beam.direction.z) - radians) * 180.0 / M_PI;
              worst_angle = std::max(worst_angle, error);
              worst_origin = std::max(worst_origin, std::hypot(beam.origin.x - x, beam.origin.z - z));
              if (step < 0) negative++;
              if (step > 0) positive++;
            }
          }
    char label[96];
    std::snprintf(label, sizeof(label), "%s beam angle, %u left and %u right beams, degrees", names[type], negative,
                  positive);
    expect(negative > 0 && positive > 0 && worst_angle < 1e-9, label, worst_angle);
    std::snprintf(label, sizeof(label), "%s beam origin, fine units", names[type]);
    expect(worst_origin < 1e-6, label, worst_origin);
  }
}

// D_0 of random lines against (O_b - O) . d on the exact origins and firing direction
void check_transmit_projection() {
  const char* names[] = {"linear", "curved", "phased"};
  const double sine_error = std::ldexp(0.60, -25);
  const double step = std::ldexp(1.0, -17);
  std::mt19937_64 rng(17);
  for (unsigned type : {kLinear, kCurved, kPhased}) {
    int outside = 0, along_outside = 0, compared = 0, off_axis = 0;
    double worst = 0.0, sum = 0.0;
    for (int trial = 0; trial < 20000; trial++) {
      Config config;
      config.array_type = type;
      config.curve_radius = uint32_t(std::ldexp(1.0, 12 + int(rng() % 9)) * (1.0 + double(rng() % 4096) / 4096.0));
      config.curve_radius = std::min<uint32_t>(config.curve_radius, (1u << 20) - 1);
      Line line;
      line.scan.beams = 1 + unsigned(rng() % 4);
      line.scan.mla_spacing = unsigned(rng() % 256);
      line.scan.depth = 100;
      line.scan.tx_angle = int(rng() % 512) - 256;
      line.firing.mode = unsigned(rng() % 3);
      line.firing.origin = int(rng() % 1024) - 512;
      line.firing.angle = int(rng() % 512) - 256;
      line.firing.focus = unsigned(rng() % 128);
      LineGeometry geometry(config, line, 0, 0);

      // Exact firing direction and origin
      double beta = line.firing.mode == kFocused ? line.firing.angle / 4.0 : line.scan.tx_angle / 4.0;
      if (line.firing.mode == kFocused && type == kCurved) beta += line.firing.origin / 8.0;
      Point d{std::sin(degrees_to_radians(beta)), std::cos(degrees_to_radians(beta))};
      Point o = firing_origin(config, line.firing);

      for (unsigned b = 0; b < line.scan.beams; b++) {
        Point ob = beam_geometry(config, line, b).origin;
        double dx = ob.x - o.x, dz = ob.z - o.z;
        double exact = dx * d.x + dz * d.z;
        double model = double(geometry.transmit_projection(b)) * step;

        // Allow the floor to Q17, the sine and cosine error of d and, on the arc, of both origins
        double origin_error = type == kCurved ? 2.0 * (config.curve_radius * sine_error + step) : 0.0;
        double allowed = (std::fabs(dx) + std::fabs(dz)) * sine_error + origin_error * (std::fabs(d.x) + std::fabs(d.z));
        allowed = allowed * 1.0001 + 1e-9;
        double difference = model - exact;
        if (difference < -step - allowed || difference > allowed) outside++;
        double along = double(geometry.transmit_projection(b) >> 17);
        if (along <= exact - 1.0 - allowed || along > exact + allowed) along_outside++;
        worst = std::max(worst, std::fabs(difference));
        sum += difference;
        compared++;
        if (std::fabs(dx * d.z - dz * d.x) > 1.0) off_axis++;
      }
    }
    std::printf("  %s D_0 over %d beams (%d off the firing axis): worst %.5f, mean %+.6f fine units\n", names[type],
                compared, off_axis, worst, sum / double(compared));
    char label[96];
    std::snprintf(label, sizeof(label), "%s D_0 off (O_b - O) . d by more than its rounding", names[type]);
    expect(compared > 0 && outside == 0, label, outside);
    // Phased beams share the firing origin, so only the other arrays exercise the projection
    if (type != kPhased) {
      std::snprintf(label, sizeof(label), "%s beams off the firing axis", names[type]);
      expect(off_axis > compared / 2, label, off_axis);
    }
    std::snprintf(label, sizeof(label), "%s a_b not within one unit below (O_b - O) . d", names[type]);
    expect(along_outside == 0, label, along_outside);
  }
}

// Point reflector echoes placed at the exact geometric delay
class PointFrames : public FrameSource {
 public:
  Config config;
  Line line;
  int64_t frame0 = 0;
  double t0 = 0;
  Point target{0, 0};
  double amplitude = 7000;
  std::array<int16_t, 128> buffer{};
  std::mt19937_64 rng{5};

  const std::array<int16_t, 128>& frame(int64_t global) override {
    double time = double(global - frame0) * 128.0;
    double cycles = config.nco_step / 65536.0 / 128.0;
    double sigma = 0.6 / cycles;
    double arrival_tx = t0 + config.sys_offset + transmit_time(config, line, target);
    std::uniform_real_distribution<double> noise(-0.5, 0.5);
    for (int slot = 0; slot < 128; slot++) {
      int element = config.channel_map[slot];
      double arrival = arrival_tx + distance(target, element_position(config, element));
      double dt = time - arrival;
      double value = amplitude * std::exp(-dt * dt / (2 * sigma * sigma)) * std::cos(2 * M_PI * cycles * dt);
      buffer[slot] = int16_t(std::lround(value + 3.0 * noise(rng)));
    }
    return buffer;
  }
};

void check_line() {
  PointFrames frames;
  Config& config = frames.config;
  double pitch = 0.3e-3 * kFinePerMetre;
  for (int e = 0; e < 128; e++) place_element(config, e, (e - 63.5) * pitch, 0.0);
  config.nco_step = 8738;
  config.window = kHann;
  config.fnumber = 0x10;
  config.sys_offset = 300;
  config.dead[70] = true;
  config.pattern[0].length = 2;
  config.pattern[0].half_cycle = 60;
  config.pattern[0].level[0] = 1;
  config.pattern[0].level[1] = 2;
  config.pattern[0].centroid = 60;
  Line& line = frames.line;
  line.scan.beams = 4;
  line.scan.mla_spacing = 16;
  line.scan.depth = 200;
  line.firing.focus = 5;
  line.firing.origin = 3;
  frames.target = {3 * 256.0 + 100.0, 12e-3 * kFinePerMetre};
  int64_t acquired = 5000;
  frames.frame0 = acquired + 4 * 300;
  frames.t0 = double(transmit_plan(config, line).t0);

  for (unsigned decim = 0; decim < 2; decim++) {
    config.decim_log2 = decim;
    config.out_gain = 0x0FFF;
    ReceiveModel model(frames);
    model.acquired(acquired);
    LineResult result = model.line(config, line, frames.frame0);
    double signal = 0, noise = 0, exact_noise = 0, peak = 0;
    for (size_t k = 0; k < result.i.size(); k++) {
      double ei = result.i[k] - result.reference_i[k];
      double eq = result.q[k] - result.reference_q[k];
      signal += result.reference_i[k] * result.reference_i[k] + result.reference_q[k] * result.reference_q[k];
      noise += ei * ei + eq * eq;
      ei = result.i[k] - result.ideal_i[k];
      eq = result.q[k] - result.ideal_q[k];
      exact_noise += ei * ei + eq * eq;
      peak = std::max(peak, std::hypot(double(result.i[k]), double(result.q[k])));
    }
    char label[80];
    // The fixed-point chain of the specification lands in the mid 60s here, so this only guards the model
    std::snprintf(label, sizeof(label), "line bit-exact against double, point, D=%u, dB", 1u << decim);
    expect(snr(signal, noise) > 60.0, label, snr(signal, noise));
    // A guard against gross faults only; the 70 dB figure is measured through the top
    std::snprintf(label, sizeof(label), "line bit-exact against exact geometry, D=%u, dB", 1u << decim);
    expect(snr(signal, exact_noise) > 40.0, label, snr(signal, exact_noise));
    std::snprintf(label, sizeof(label), "line peak magnitude, read lag %u", result.read_lag);
    expect(peak > 10000 && !result.saturated && result.lost_pairs == 0, label, peak);
  }
}

}  // namespace

int model_selftest() {
  failures = 0;
  check_reciprocal();
  check_kernel();
  check_rotation();
  check_nco();
  check_demod();
  check_post();
  check_pair();
  check_sincos();
  check_root_correction();
  check_element_positions();
  check_beam_geometry();
  check_transmit_projection();
  check_line();
  return failures;
}

}  // namespace jbf
