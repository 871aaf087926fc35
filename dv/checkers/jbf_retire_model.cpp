// Beamform recomputation for the retire checker

#include <cmath>
#include <cstdint>

#include "jbf_checker_model.h"

namespace jbf_checker {

namespace {

constexpr int kFractionBits = 14;
constexpr int kFractionSteps = 1 << kFractionBits;
constexpr int kPoints = 512;
constexpr int kPointShift = 5;  // fraction bits between table points

struct Tables {
  int entry[kPoints + 1][4];
  int step[kPoints][4];
  int cosine[512];
  int sine[512];
  int64_t residual[16];
  Tables();
};

double sinc(double x) {
  if (x == 0.0) return 1.0;
  return std::sin(M_PI * x) / (M_PI * x);
}

// Solve a 4x4 system by Gaussian elimination with partial pivoting
void solve4(double matrix[4][4], double rhs[4], double out[4]) {
  for (int col = 0; col < 4; col++) {
    int pivot = col;
    for (int row = col + 1; row < 4; row++) {
      if (std::fabs(matrix[row][col]) > std::fabs(matrix[pivot][col])) pivot = row;
    }
    for (int k = 0; k < 4; k++) std::swap(matrix[col][k], matrix[pivot][k]);
    std::swap(rhs[col], rhs[pivot]);
    for (int row = col + 1; row < 4; row++) {
      double factor = matrix[row][col] / matrix[col][col];
      for (int k = col; k < 4; k++) matrix[row][k] -= factor * matrix[col][k];
      rhs[row] -= factor * rhs[col];
    }
  }
  for (int row = 3; row >= 0; row--) {
    double sum = rhs[row];
    for (int k = row + 1; k < 4; k++) sum -= matrix[row][k] * out[k];
    out[row] = sum / matrix[row][row];
  }
}

Tables::Tables() {
  // Build the least-squares kernel at the table points from its definition, in 16 fraction bits
  for (int f = 0; f < kPoints; f++) {
    double mu = f / double(kPoints);
    double gram[4][4];
    double target[4];
    double taps[4];
    for (int t = 0; t < 4; t++) {
      for (int k = 0; k < 4; k++) gram[t][k] = 0.7 * sinc(0.7 * (t - k));
      target[t] = 0.7 * sinc(0.7 * (t - 1 - mu));
    }
    solve4(gram, target, taps);
    for (int t = 0; t < 4; t++) entry[f][t] = static_cast<int>(std::lround(65536.0 * taps[t]));
  }

  // End on the kernel at mu = 1, then take the steps between points
  for (int t = 0; t < 4; t++) entry[kPoints][t] = t == 2 ? 65536 : 0;
  for (int f = 0; f < kPoints; f++)
    for (int t = 0; t < 4; t++) step[f][t] = entry[f + 1][t] - entry[f][t];

  // Build the first octant of the rotation table
  for (int j = 0; j < 512; j++) {
    double angle = 2.0 * M_PI * (j + 0.5) / 4096.0;
    cosine[j] = static_cast<int>(std::lround(32767.0 * std::cos(angle)));
    sine[j] = static_cast<int>(std::lround(32767.0 * std::sin(angle)));
  }

  // Build the residual steps of the low phase bits
  for (int e = 0; e < 16; e++) residual[e] = std::llround(33554432.0 * 2.0 * M_PI * (e - 8) / 65536.0);
}

const Tables& tables() {
  static const Tables instance;
  return instance;
}

int64_t floor_shift(int64_t value, int shift) { return value >> shift; }

int64_t clamp(int64_t value, int64_t low, int64_t high) { return value < low ? low : value > high ? high : value; }

int bit_length(uint64_t value) {
  int length = 0;
  while (value) {
    length++;
    value >>= 1;
  }
  return length;
}

}  // namespace

int interp_coef(int fraction, int tap) {
  const Tables& table = tables();
  int f = (fraction & (kFractionSteps - 1)) >> kPointShift;
  int64_t low = fraction & ((1 << kPointShift) - 1);
  int64_t step = table.step[f][tap & 3];
  return static_cast<int>(table.entry[f][tap & 3] + floor_shift(step * low + 16, kPointShift));
}

void rotation(int phase, int* cosine, int* sine) {
  const Tables& table = tables();
  int p = (phase & 0xFFFF) >> 4;
  int residual_index = phase & 15;
  int octant = p >> 9;
  int index = p & 511;
  int j = (octant & 1) ? 511 - index : index;
  int k = table.cosine[j];
  int s = table.sine[j];
  static const int kSwap[8] = {0, 1, 1, 0, 0, 1, 1, 0};
  static const int kCosSign[8] = {1, 1, -1, -1, -1, -1, 1, 1};
  static const int kSinSign[8] = {1, 1, 1, 1, -1, -1, -1, -1};
  static const int kStepSign[8] = {1, 1, -1, -1, 1, 1, -1, -1};
  int64_t a = kSwap[octant] ? s : k;
  int64_t b = kSwap[octant] ? k : s;
  int64_t e = kStepSign[octant] * table.residual[residual_index];

  // Correct the table angle by the residual, to first order
  int64_t a_corrected = floor_shift(256 * a - floor_shift(b * e, 17) + 128, 8);
  int64_t b_corrected = floor_shift(256 * b + floor_shift(a * e, 17) + 128, 8);
  *cosine = static_cast<int>(kCosSign[octant] * a_corrected);
  *sine = static_cast<int>(kSinSign[octant] * b_corrected);
}

void recip(uint32_t operand, int64_t* y, int* shift) {
  uint64_t x = operand == 0 ? 1 : operand;
  int s = bit_length(x) - 1;
  int64_t m = s >= 15 ? static_cast<int64_t>(x >> (s - 15)) : static_cast<int64_t>(x << (15 - s));
  int64_t i = (m >> 11) - 16;
  int64_t divisor = 33 + 2 * i;
  int64_t value = ((int64_t{1} << 21) + divisor) / (2 * divisor);
  for (int step = 0; step < 2; step++) {
    int64_t error = floor_shift((int64_t{1} << 31) - 1 - m * value, 15);
    value = floor_shift(value * error, 15);
  }
  *y = value;
  *shift = s;
}

void pair_term(int fraction, int phase, int weight, const int tap_i[4], const int tap_q[4], int64_t* r_i,
               int64_t* r_q) {
  // Interpolate I and Q
  int64_t acc_i = 0;
  int64_t acc_q = 0;
  for (int t = 0; t < 4; t++) {
    acc_i += int64_t{interp_coef(fraction, t)} * tap_i[t];
    acc_q += int64_t{interp_coef(fraction, t)} * tap_q[t];
  }
  int64_t v_i = clamp(floor_shift(acc_i + 2, 2), -(int64_t{1} << 29), (int64_t{1} << 29) - 1);
  int64_t v_q = clamp(floor_shift(acc_q + 2, 2), -(int64_t{1} << 29), (int64_t{1} << 29) - 1);

  // Fold the weight into the rotation
  int cosine = 0;
  int sine = 0;
  rotation(phase, &cosine, &sine);
  int64_t c = floor_shift(int64_t{weight} * cosine + 16384, 15);
  int64_t s = floor_shift(int64_t{weight} * sine + 16384, 15);

  // Rotate and round to 8 fraction bits
  int64_t y_i = v_i * c - v_q * s;
  int64_t y_q = v_i * s + v_q * c;
  *r_i = floor_shift(y_i + (int64_t{1} << 20), 21);
  *r_q = floor_shift(y_q + (int64_t{1} << 20), 21);
}

int64_t renormalize(int64_t sum, uint32_t all, uint32_t live) {
  if (live == 0) return 0;
  if (all == live) return sum;
  int64_t y = 0;
  int shift_live = 0;
  recip(live, &y, &shift_live);
  int shift_all = bit_length(all) - 1;
  int64_t a =
      shift_all >= 15 ? static_cast<int64_t>(all >> (shift_all - 15)) : static_cast<int64_t>(all) << (15 - shift_all);
  int64_t g = floor_shift(a * y, 15);
  int e = shift_all - shift_live;
  if (e > 22) e = 22;
  int64_t product = sum * g;
  int64_t scaled = e >= 15 ? product * (int64_t{1} << (e - 15)) : floor_shift(product, 15 - e);
  return clamp(scaled, -(int64_t{1} << 31), (int64_t{1} << 31) - 1);
}

}  // namespace jbf_checker

// DPI entry points
extern "C" {

int jbf_checker_interp_coef(int fraction, int tap) { return jbf_checker::interp_coef(fraction, tap); }

void jbf_retire_pair_term(int fraction, int phase, int weight, int tap_i0, int tap_i1, int tap_i2, int tap_i3,
                          int tap_q0, int tap_q1, int tap_q2, int tap_q3, long long* r_i, long long* r_q) {
  const int tap_i[4] = {tap_i0, tap_i1, tap_i2, tap_i3};
  const int tap_q[4] = {tap_q0, tap_q1, tap_q2, tap_q3};
  int64_t out_i = 0;
  int64_t out_q = 0;
  jbf_checker::pair_term(fraction, phase, weight, tap_i, tap_q, &out_i, &out_q);
  *r_i = out_i;
  *r_q = out_q;
}

long long jbf_retire_renormalize(long long sum, int all, int live) {
  return jbf_checker::renormalize(sum, static_cast<uint32_t>(all), static_cast<uint32_t>(live));
}
}
