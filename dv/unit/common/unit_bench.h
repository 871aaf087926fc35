// Unit testbench support

#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>

#include "verilated.h"

namespace unit_bench {

// Fields of a wide packed port, held as 32-bit words
inline void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int index = lsb + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      words[index / 32] |= mask;
    } else {
      words[index / 32] &= ~mask;
    }
  }
}

inline uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int index = lsb + bit;
    value |= static_cast<uint64_t>((words[index / 32] >> (index % 32)) & 1) << bit;
  }
  return value;
}

// Division by a power of two, rounded down
inline int64_t floor_shift(int64_t value, int shift) {
  return value >= 0 ? (value >> shift) : -((-value + (1ll << shift) - 1) >> shift);
}

// Reciprocal as jbf_recip forms it, a 16-bit mantissa and the position of the leading one
struct Recip {
  uint32_t mantissa;
  int shift;
};

inline Recip reference_recip(uint32_t value) {
  static const uint32_t kSeed[16] = {31775, 29959, 28340, 26887, 25575, 24385, 23302, 22310,
                                     21400, 20560, 19784, 19065, 18396, 17772, 17190, 16644};
  uint64_t x = value == 0 ? 1 : value;
  int lead = 63 - __builtin_clzll(x);
  uint64_t mant = ((x << 15) >> lead) & 0xFFFF;
  uint64_t y = kSeed[(mant >> 11) & 15];
  for (int step = 0; step < 2; step++) {
    uint64_t product = mant * y;
    uint64_t error = (((1ull << 31) - 1 - product) >> 15) & 0xFFFF;
    y = ((y * error) >> 15) & 0xFFFF;
  }
  return {static_cast<uint32_t>(y), lead};
}

// Text after +name= on the command line, or the fallback when it is absent or empty
inline std::string plusarg(VerilatedContext* context, const std::string& name,
                           const std::string& fallback) {
  std::string key = name + "=";
  const char* match = context->commandArgsPlusMatch(key.c_str());
  // The match starts with the plus sign
  if (match == nullptr || std::strlen(match) <= key.size() + 1) return fallback;
  return std::string(match + key.size() + 1);
}

inline int plusarg_int(VerilatedContext* context, const std::string& name, int fallback) {
  std::string text = plusarg(context, name, "");
  return text.empty() ? fallback : std::atoi(text.c_str());
}

// Test, seed and name of a run, from +test, +seed and +name
struct TestArgs {
  std::string test;
  uint64_t seed = 1;
  std::string name;
};

inline TestArgs read_test_args(VerilatedContext* context, const std::string& unit,
                               const std::string& default_test) {
  TestArgs args;
  args.test = plusarg(context, "test", default_test);
  args.seed = std::strtoull(plusarg(context, "seed", "1").c_str(), nullptr, 0);
  args.name = plusarg(context, "name", unit + "_" + args.test);
  return args;
}

// Read the run's plusargs, seed the generator from +seed and report the test
inline TestArgs start_test(VerilatedContext* context, const std::string& unit,
                           const std::string& default_test, std::mt19937& rng) {
  TestArgs args = read_test_args(context, unit, default_test);
  uint32_t seed = static_cast<uint32_t>(args.seed);
  rng.seed(seed);
  std::printf("test %s seed %u\n", args.name.c_str(), seed);
  return args;
}

}  // namespace unit_bench
