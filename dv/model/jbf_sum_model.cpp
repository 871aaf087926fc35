// Interpolation, rotation, weighting and renormalization

#include <algorithm>
#include <cmath>

#include "jbf_fixed.h"
#include "jbf_stages.h"

namespace jbf {

namespace {

long double sinc(long double x) {
  if (std::fabs(double(x)) < 1e-300) return 1.0L;
  long double px = M_PIl * x;
  return std::sin(px) / px;
}

}  // namespace

// Least-squares 4-tap fractional delay over +-0.35 of the baseband rate
std::array<double, 4> interp_kernel(double mu) {
  long double g[4][5];
  for (int t = 0; t < 4; t++) {
    for (int k = 0; k < 4; k++) g[t][k] = 0.7L * sinc(0.7L * (t - k));
    g[t][4] = 0.7L * sinc(0.7L * (t - 1 - (long double)mu));
  }
  for (int col = 0; col < 4; col++) {
    int pivot = col;
    for (int row = col + 1; row < 4; row++)
      if (std::fabs(double(g[row][col])) > std::fabs(double(g[pivot][col]))) pivot = row;
    for (int k = 0; k < 5; k++) std::swap(g[col][k], g[pivot][k]);
    for (int row = 0; row < 4; row++) {
      if (row == col) continue;
      long double factor = g[row][col] / g[col][col];
      for (int k = col; k < 5; k++) g[row][k] -= factor * g[col][k];
    }
  }
  std::array<double, 4> h;
  for (int t = 0; t < 4; t++) h[t] = double(g[t][4] / g[t][t]);
  return h;
}

// Same kernel from the inverse of G, computed once, for the double-precision paths
std::array<double, 4> interp_kernel_fast(double mu) {
  static long double inverse[4][4];
  static bool ready = false;
  if (!ready) {
    long double g[4][8];
    for (int t = 0; t < 4; t++)
      for (int k = 0; k < 4; k++) {
        g[t][k] = 0.7L * sinc(0.7L * (t - k));
        g[t][4 + k] = t == k ? 1.0L : 0.0L;
      }
    for (int col = 0; col < 4; col++) {
      int pivot = col;
      for (int row = col + 1; row < 4; row++)
        if (std::fabs(double(g[row][col])) > std::fabs(double(g[pivot][col]))) pivot = row;
      for (int k = 0; k < 8; k++) std::swap(g[col][k], g[pivot][k]);
      for (int row = 0; row < 4; row++) {
        if (row == col) continue;
        long double factor = g[row][col] / g[col][col];
        for (int k = col; k < 8; k++) g[row][k] -= factor * g[col][k];
      }
    }
    for (int t = 0; t < 4; t++)
      for (int k = 0; k < 4; k++) inverse[t][k] = g[t][4 + k] / g[t][t];
    ready = true;
  }
  double right[4];
  for (int k = 0; k < 4; k++) {
    double x = 0.7 * (k - 1 - mu);
    right[k] = std::fabs(x) < 1e-300 ? 0.7 : 0.7 * std::sin(M_PI * x) / (M_PI * x);
  }
  std::array<double, 4> h;
  for (int t = 0; t < 4; t++) {
    double sum = 0.0;
    for (int k = 0; k < 4; k++) sum += double(inverse[t][k]) * right[k];
    h[t] = sum;
  }
  return h;
}

const std::array<std::array<int, 4>, kKernelPoints + 1>& interp_table() {
  static const std::array<std::array<int, 4>, kKernelPoints + 1> table = [] {
    std::array<std::array<int, 4>, kKernelPoints + 1> h{};
    const double one = double(1 << kKernelFractionBits);
    for (int f = 0; f < kKernelPoints; f++) {
      std::array<double, 4> kernel = interp_kernel(f / double(kKernelPoints));
      for (int t = 0; t < 4; t++) h[f][t] = int(std::lround(one * kernel[t]));
    }

    // End the last step on the kernel at mu = 1, which is tap 2 alone
    h[kKernelPoints] = {0, 0, 1 << kKernelFractionBits, 0};
    return h;
  }();
  return table;
}

const std::array<std::array<int, 4>, kFractionSteps>& interp_coefficients() {
  static const std::array<std::array<int, 4>, kFractionSteps> table = [] {
    const auto& h = interp_table();
    const int low_bits = kFractionBits - kKernelPointBits;
    std::array<std::array<int, 4>, kFractionSteps> c{};
    for (int fraction = 0; fraction < kFractionSteps; fraction++) {
      int f = fraction >> low_bits;
      int64_t l = fraction & ((1 << low_bits) - 1);
      for (int t = 0; t < 4; t++) {
        int64_t step = h[f + 1][t] - h[f][t];
        c[fraction][t] = int(h[f][t] + floor_div(step * l + (1 << (low_bits - 1)), int64_t{1} << low_bits));
      }
    }
    return c;
  }();
  return table;
}

// Rotation from the first-octant table at the top 12 phase bits, corrected by the low 4 bits
void rotation(unsigned phase, int* cosine, int* sine) {
  static int k_table[512];
  static int s_table[512];
  static int64_t step[16];
  static bool ready = false;
  if (!ready) {
    for (int j = 0; j < 512; j++) {
      k_table[j] = int(std::lround(32767.0 * std::cos(2.0 * M_PI * (j + 0.5) / 4096.0)));
      s_table[j] = int(std::lround(32767.0 * std::sin(2.0 * M_PI * (j + 0.5) / 4096.0)));
    }
    for (int e = 0; e < 16; e++) step[e] = std::llround(33554432.0 * 2.0 * M_PI * (e - 8) / 65536.0);
    ready = true;
  }
  unsigned p = (phase & 0xFFFF) >> 4;
  unsigned e = phase & 15;
  unsigned octant = p / 512;
  unsigned i = p % 512;
  unsigned j = (octant & 1) ? 511 - i : i;

  // Table pair and signs by octant
  static const int a_uses_s[8] = {0, 1, 1, 0, 0, 1, 1, 0};
  static const int sign_c[8] = {1, 1, -1, -1, -1, -1, 1, 1};
  static const int sign_s[8] = {1, 1, 1, 1, -1, -1, -1, -1};
  static const int sign_e[8] = {1, 1, -1, -1, 1, 1, -1, -1};
  int64_t a = a_uses_s[octant] ? s_table[j] : k_table[j];
  int64_t b = a_uses_s[octant] ? k_table[j] : s_table[j];
  int64_t residual = sign_e[octant] * step[e];

  // First-order correction by the residual angle
  int64_t a_corrected = floor_div(256 * a - floor_div(b * residual, 1 << 17) + 128, 256);
  int64_t b_corrected = floor_div(256 * b + floor_div(a * residual, 1 << 17) + 128, 256);
  *cosine = int(sign_c[octant] * a_corrected);
  *sine = int(sign_s[octant] * b_corrected);
}

std::complex<int64_t> pair_term(const std::array<std::complex<int>, 4>& taps, unsigned fraction, unsigned phase,
                                unsigned weight) {
  // Interpolate, then round half up to 14 fraction bits
  const std::array<int, 4>& c_t = interp_coefficients()[fraction % kFractionSteps];
  int64_t sum_i = 0;
  int64_t sum_q = 0;
  for (int t = 0; t < 4; t++) {
    sum_i += int64_t(c_t[t]) * taps[t].real();
    sum_q += int64_t(c_t[t]) * taps[t].imag();
  }
  const int64_t limit = int64_t{1} << 29;
  int64_t v_i = std::clamp<int64_t>(floor_div(sum_i + 2, 4), -limit, limit - 1);
  int64_t v_q = std::clamp<int64_t>(floor_div(sum_q + 2, 4), -limit, limit - 1);

  // Rotate with the weight folded in, then round to 8 fraction bits
  int cosine = 0;
  int sine = 0;
  rotation(phase, &cosine, &sine);
  int64_t c = floor_div(int64_t(weight) * cosine + (1 << 14), 1 << 15);
  int64_t s = floor_div(int64_t(weight) * sine + (1 << 14), 1 << 15);
  int64_t y_i = v_i * c - v_q * s;
  int64_t y_q = v_i * s + v_q * c;
  return {floor_div(y_i + (1 << 20), 1 << 21), floor_div(y_q + (1 << 20), 1 << 21)};
}

RenormalizeGain renormalize_gain(int64_t all, int64_t live) {
  Reciprocal r = reciprocal(uint64_t(live));
  int shift_all = 63 - __builtin_clzll(uint64_t(all));
  int64_t a = int64_t((uint64_t(all) << 15) >> shift_all);
  return {floor_div(a * r.y, 1 << 15), std::min(shift_all - r.shift, 22)};
}

std::complex<int64_t> renormalize(std::complex<int64_t> sum, int64_t all, int64_t live) {
  if (live == 0) return {0, 0};
  if (all == live) return sum;
  RenormalizeGain gain = renormalize_gain(all, live);
  int64_t g = gain.g;
  int e = gain.e;
  auto scale = [&](int64_t s) {
    __int128 product = __int128(s) * g;
    __int128 value;
    if (e >= 15) {
      value = product << (e - 15);
    } else {
      __int128 divisor = __int128(1) << (15 - e);
      value = product / divisor;
      if ((product % divisor != 0) && (product < 0)) value -= 1;
    }
    const __int128 low = -(__int128(1) << 31);
    const __int128 high = (__int128(1) << 31) - 1;
    return int64_t(std::min(std::max(value, low), high));
  };
  return {scale(sum.real()), scale(sum.imag())};
}

}  // namespace jbf
