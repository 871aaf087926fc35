// Testbench taps on nets inside the top

#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace tb {

struct TapLog {
  const uint64_t* cycle = nullptr;  // the testbench's core cycle count
  std::array<std::vector<int64_t>, 8> overflow;  // cycles of each lane's overflow pulses
  std::vector<int64_t> copy_rise;                // first cycle of each copy-back
  std::vector<int64_t> copy_fall;                // first cycle after it
};

TapLog& tap_log();

}  // namespace tb
