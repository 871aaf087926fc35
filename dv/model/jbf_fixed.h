// Integer helpers shared by the model

#pragma once

#include <cmath>
#include <cstdint>

namespace jbf {

inline int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

// Round half up after a 22-bit shift
inline int64_t rnd22(int64_t p) { return floor_div(p + (int64_t{1} << 21), int64_t{1} << 22); }

inline int64_t isqrt64(uint64_t q) {
  uint64_t root = uint64_t(std::sqrt(double(q)));
  while (root * root > q) root--;
  while ((root + 1) * (root + 1) <= q) root++;
  return int64_t(root);
}

struct SinCos {
  int64_t sin;
  int64_t cos;
};

// Shared sine and cosine unit, angle in 1/128 degree, 25 fraction bits
SinCos sincos_unit(int angle);

// The same rounded to 22 fraction bits, for the read-lag bound and the transmit unit
SinCos sincos22(int angle);

}  // namespace jbf
