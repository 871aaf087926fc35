// Block configuration as software programs it

#pragma once

#include <array>
#include <cmath>
#include <cstdint>
#include <vector>

namespace jbf {

enum ArrayType { kLinear = 0, kCurved = 1, kPhased = 2 };
enum TxMode { kFocused = 0, kPlane = 1, kDiverging = 2 };
enum Window { kRect = 0, kHann = 1, kTukey = 2 };

struct Pattern {
  std::array<uint8_t, 32> level{};  // 0 off, 1 positive, 2 negative, 3 off
  unsigned length = 0;              // half-cycles
  unsigned half_cycle = 0;          // core cycles
  unsigned centroid = 0;            // core cycles after the start
};

struct ScanEntry {
  unsigned beams = 1;
  unsigned mla_spacing = 0;
  unsigned depth = 0;
  unsigned pattern = 0;
  unsigned pri = 0;  // rounds
  int tx_angle = 0;  // 1/4 degree
};

struct FiringEntry {
  unsigned mode = kFocused;
  unsigned scan_index = 0;
  int origin = 0;      // 256 fine units (linear, phased) or 1/8 degree (curved)
  int angle = 0;       // 1/4 degree
  unsigned focus = 0;  // 64 RF samples
};

struct Config {
  unsigned firing_count = 1;
  unsigned array_type = kLinear;
  unsigned element_last = 127;
  uint32_t curve_radius = 0;
  uint16_t nco_step = 0;
  unsigned dc_shift = 0;
  unsigned fnumber = 0x20;  // 4.4
  unsigned window = kRect;
  unsigned tukey_taper = 0;
  uint16_t cos_limit = 0;
  unsigned read_lag = 0;
  uint32_t sys_offset = 0;
  unsigned decim_log2 = 0;
  uint16_t out_gain = 0x0100;  // 8.8
  bool out_wide = false;       // POST.WIDE
  uint32_t tx_aperture = 0;
  std::array<Pattern, 4> pattern{};
  std::array<uint8_t, 128> channel_map{};
  std::array<bool, 128> dead{};
  std::array<uint16_t, 128> gain_trim{};  // 2.10, by lane-channel slot
  std::array<int32_t, 128> element_x{};  // whole fine units, ELEMENT_X [20:0]
  std::array<int32_t, 128> element_z{};
  std::array<int8_t, 128> element_x_frac{};  // 1/64 fine unit, signed, ELEMENT_X [29:24]
  std::array<int8_t, 128> element_z_frac{};
  // Element positions of the probe itself in fine units, NaN where only the programmed one is known
  std::array<double, 128> probe_x{};
  std::array<double, 128> probe_z{};
  std::array<ScanEntry, 16> scan{};
  std::vector<FiringEntry> firing;

  Config() {
    for (int slot = 0; slot < 128; slot++) {
      channel_map[slot] = uint8_t(slot);
      gain_trim[slot] = 0x400;
    }
    probe_x.fill(std::nan(""));
    probe_z.fill(std::nan(""));
  }
};

// Fraction bits of ELEMENT_X and ELEMENT_Z below the fine unit
constexpr int kElementFractionBits = 6;

// Lay element e of the probe at (x, z) fine units and program the nearest position in 1/64 fine unit
void place_element(Config& config, int element, double x, double z);

// Physical constants used to lay out a probe in fine units
constexpr double kRfRate = 37.5e6;
constexpr double kSoundSpeed = 1540.0;
constexpr double kFinePerMetre = 128.0 * kRfRate / kSoundSpeed;

}  // namespace jbf
