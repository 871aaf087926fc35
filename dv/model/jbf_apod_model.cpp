// Apodization

#include <algorithm>
#include <cmath>

#include "jbf_fixed.h"
#include "jbf_stages.h"

namespace jbf {

Reciprocal reciprocal(uint64_t x, int mantissa_bits) {
  if (x == 0) x = 1;
  int p = mantissa_bits - 1;
  Reciprocal out;
  out.shift = 63 - __builtin_clzll(x);
  int64_t m = int64_t((x << p) >> out.shift);
  int64_t i = (m >> (p - 4)) - 16;
  int64_t divisor = 33 + 2 * i;
  int64_t y = ((int64_t{1} << (p + 6)) + divisor) / (2 * divisor);
  for (int step = 0; step < 2; step++) {
    int64_t e = floor_div((int64_t{1} << (2 * p + 1)) - 1 - m * y, int64_t{1} << p);
    y = floor_div(y * e, int64_t{1} << p);
  }
  out.y = y;
  return out;
}

namespace {

int64_t saturate15(int64_t v) { return std::clamp<int64_t>(v, -32767, 32767); }

int window_table(int i) { return int(std::floor(32768.0 * 0.5 * (1.0 + std::cos(M_PI * i / 256.0)) + 0.5)); }

// Taper at u in 1/2^18, table interpolation rounded to nearest
int64_t taper_exact(int64_t u) {
  static int table[257];
  static bool ready = false;
  if (!ready) {
    for (int i = 0; i <= 256; i++) table[i] = window_table(i);
    ready = true;
  }
  int64_t high = u >> 10;
  int64_t low = u & 1023;
  return table[high] + floor_div(int64_t(table[high + 1] - table[high]) * low + 512, 1024);
}

}  // namespace

ApodTerms apod_terms(const Config& config) {
  ApodTerms terms;
  int64_t radius = config.curve_radius;
  if (config.array_type == kCurved) {
    int bits = radius == 0 ? 0 : 64 - __builtin_clzll(uint64_t(radius));
    terms.shift = std::max(0, bits - 15);
    terms.rho = floor_div(radius, int64_t{1} << terms.shift);
  } else {
    terms.shift = 0;
    terms.rho = 16384;
  }
  terms.kappa = floor_div(int64_t(config.cos_limit) * terms.rho, 1 << 16);
  return terms;
}

ApodResult apodize(const Config& config, const ApodTerms& terms, int element, unsigned n, int64_t range,
                   int64_t point_x, int64_t point_z, int64_t center_x64, double ideal_center_x) {
  ApodResult out;
  int64_t x_e = config.element_x[element];
  int64_t z_e = config.element_z[element];
  int64_t lateral_x = 64 * x_e + config.element_x_frac[element];
  out.dead = config.dead[element];

  // Element normal
  int64_t normal_x = 0;
  int64_t normal_z = 16384;
  if (config.array_type == kCurved) {
    normal_x = saturate15(floor_div(x_e, int64_t{1} << terms.shift));
    normal_z = saturate15(floor_div(z_e + int64_t(config.curve_radius), int64_t{1} << terms.shift));
  }

  // Aperture test, lateral distance in 1/64 fine unit
  int64_t fnumber = config.fnumber;
  int64_t a = std::llabs(lateral_x - center_x64) * fnumber;
  int64_t dx = floor_div(point_x - x_e, 64);
  int64_t dz = floor_div(point_z - z_e, 64);
  bool lateral = a <= (int64_t{1} << 17) * int64_t(n);
  bool directive = dx * normal_x + dz * normal_z >= terms.kappa * floor_div(range, 64);
  out.in_aperture = lateral && directive;
  if (!out.in_aperture) return out;

  // Normalized position, 18 fraction bits
  constexpr int64_t kOne = int64_t{1} << 18;
  Reciprocal rn = reciprocal(n, 20);
  int64_t a_scaled = (a >> rn.shift) & (kOne - 1);
  int64_t nu = std::min(floor_div(a_scaled * rn.y, kOne), kOne - 1);
  int64_t theta = kOne - 1024 * int64_t(config.tukey_taper);
  int64_t delta = nu - theta;
  Reciprocal rt = reciprocal(config.tukey_taper, 20);
  int64_t tau = std::min(floor_div((delta & (kOne - 1)) * rt.y, int64_t{1} << (11 + rt.shift)), kOne - 1);

  bool flat = true;
  int64_t u = 0;
  if (config.window == kHann) {
    flat = false;
    u = nu;
  } else if (config.window == kTukey) {
    flat = delta <= 0;
    u = tau;
  }
  out.weight = flat ? 0x8000 : uint16_t(taper_exact(u));

  // Same decision in double precision with the exact window
  auto exact_window = [&](double position) {
    double alpha = config.tukey_taper / 256.0;
    if (config.window == kHann) return 0.5 * (1.0 + std::cos(M_PI * std::min(position, 1.0)));
    if (config.window != kTukey || position <= 1.0 - alpha || alpha <= 0.0) return 1.0;
    return 0.5 * (1.0 + std::cos(M_PI * std::min((position - 1.0 + alpha) / alpha, 1.0)));
  };
  double ideal_nu = n == 0 ? 0.0 : std::fabs(element_position(config, element).x - ideal_center_x) * 2.0 * (fnumber / 16.0) / (256.0 * n);
  double reference_nu = n == 0 ? 0.0 : double(a) / (131072.0 * n);
  out.ideal_weight = exact_window(ideal_nu);
  out.reference_weight = exact_window(reference_nu);
  return out;
}

}  // namespace jbf
