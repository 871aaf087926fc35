// Transmit delays, aperture and receive time zero

#include <algorithm>
#include <cmath>

#include "jbf_fixed.h"
#include "jbf_model.h"

namespace jbf {

namespace {

int64_t clamp21(int64_t value) { return std::clamp<int64_t>(value, -(int64_t{1} << 21), int64_t{1} << 21); }

}  // namespace

TxPlan transmit_plan(const Config& config, const Line& line) {
  TxPlan plan;
  plan.delay.fill(-1);
  plan.fire_to_edge = 3;

  // Direction and arc angles in 1/128 degree; a focused firing on a curved array points along its central beam
  int direction_angle = 32 * (line.firing.mode == kFocused ? line.firing.angle : line.scan.tx_angle);
  if (line.firing.mode == kFocused && config.array_type == kCurved)
    direction_angle = int(int16_t(uint16_t((16 * line.firing.origin + direction_angle) & 0xFFFF)));
  SinCos direction = sincos22(direction_angle);
  int64_t origin_x = 256 * int64_t(line.firing.origin);
  int64_t origin_z = 0;
  if (config.array_type == kCurved) {
    SinCos arc = sincos22(16 * line.firing.origin);
    int64_t radius = config.curve_radius;
    origin_x = rnd22(radius * arc.sin);
    origin_z = rnd22(radius * arc.cos) - radius;
  }

  // Virtual source
  int64_t focus = 8192 * int64_t(line.firing.focus);
  int64_t source_x = origin_x;
  int64_t source_z = origin_z;
  if (line.firing.mode == kFocused) {
    source_x = origin_x + rnd22(focus * direction.sin);
    source_z = origin_z + rnd22(focus * direction.cos);
  } else if (line.firing.mode == kDiverging) {
    source_x = origin_x - rnd22(focus * direction.sin);
    source_z = origin_z - rnd22(focus * direction.cos);
  }

  const Pattern& pattern = config.pattern[line.scan.pattern];
  unsigned length = std::min(pattern.length, 32u);
  int64_t cx = clamp21(origin_x - source_x);
  int64_t cz = clamp21(origin_z - source_z);
  int64_t origin_value = 0;
  if (line.firing.mode == kFocused) origin_value = -isqrt64(uint64_t(cx * cx + cz * cz));
  if (line.firing.mode == kDiverging) origin_value = isqrt64(uint64_t(cx * cx + cz * cz));

  // Aperture and per-element values
  std::array<int64_t, 128> value{};
  std::array<bool, 128> fires{};
  int64_t smallest = INT64_MAX;
  for (int e = 0; e < 128; e++) {
    int64_t ax = clamp21(int64_t(config.element_x[e]) - origin_x);
    int64_t az = clamp21(int64_t(config.element_z[e]) - origin_z);
    int64_t vx = clamp21(int64_t(config.element_x[e]) - source_x);
    int64_t vz = clamp21(int64_t(config.element_z[e]) - source_z);
    bool inside = config.tx_aperture == 0 ||
                  ax * ax + az * az <= int64_t(config.tx_aperture) * int64_t(config.tx_aperture);
    fires[e] = e <= int(config.element_last) && !config.dead[e] && inside && length > 0;
    if (line.firing.mode == kFocused)
      value[e] = -isqrt64(uint64_t(vx * vx + vz * vz));
    else if (line.firing.mode == kPlane)
      value[e] = rnd22(ax * direction.sin) + rnd22(az * direction.cos);
    else
      value[e] = isqrt64(uint64_t(vx * vx + vz * vz));
    if (fires[e]) smallest = std::min(smallest, value[e]);
  }
  if (smallest == INT64_MAX) smallest = origin_value;

  for (int e = 0; e < 128; e++)
    if (fires[e]) plan.delay[e] = std::min<int64_t>(65535, floor_div(value[e] - smallest + 4, 8));
  plan.t0 = std::clamp<int64_t>(24 + (origin_value - smallest) + 8 * int64_t(pattern.centroid), 0,
                                (int64_t{1} << 24) - 1);
  return plan;
}

}  // namespace jbf
