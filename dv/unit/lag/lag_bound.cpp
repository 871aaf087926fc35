// Read-lag bound as Geometry states it

#include "lag_bound.h"

#include <algorithm>
#include <cstdlib>

#include "../../model/jbf_fixed.h"

namespace lag {

namespace {

constexpr int64_t kDemodDelayFine = 4480;

int64_t wrap16(int64_t angle) { return int64_t(int16_t(uint16_t(angle & 0xFFFF))); }
int64_t rnd(int64_t q14) { return (q14 + (1 << 13)) >> 14; }

int64_t norm_bound(int64_t dx, int64_t dz) {
  int64_t a = std::llabs(dx);
  int64_t b = std::llabs(dz);
  return std::max(a, b) + (std::min(a, b) >> 1);
}

}  // namespace

SpecBound spec_bound(const jbf::Config& config, const jbf::Line& line, int64_t t0) {
  SpecBound out;
  bool curved = config.array_type == jbf::kCurved;
  bool phased = config.array_type == jbf::kPhased;
  int64_t beams = std::min(line.scan.beams, 4u);
  int64_t o = line.firing.origin;
  int64_t sp = line.scan.mla_spacing;
  int64_t rc = config.curve_radius;

  // Beam origins in Q14, rounded to whole units
  auto origin = [&](int64_t m, int64_t* x, int64_t* z) {
    if (curved) {
      jbf::SinCos arc = jbf::sincos_unit(int(wrap16(16 * o + m * sp)));
      *x = rnd((rc * arc.sin) >> 8);
      *z = rnd(((rc * arc.cos) >> 8) - rc * 16384);
    } else {
      *x = rnd((256 * o + (phased ? 0 : 8 * m * sp)) * 16384);
      *z = 0;
    }
  };
  int64_t ox, oz;
  origin(0, &ox, &oz);
  int64_t beta = line.firing.mode == jbf::kFocused ? wrap16(curved ? 16 * o + 32 * line.firing.angle : 32 * line.firing.angle)
                                                   : wrap16(32 * line.scan.tx_angle);
  jbf::SinCos d = jbf::sincos_unit(int(beta));
  int64_t focus = 8192 * int64_t(line.firing.focus);

  // Array ends, beam spread and reach past the focal plane
  int64_t last = config.element_last & 127;
  int64_t ends = std::max(norm_bound(ox - config.element_x[0], oz - config.element_z[0]),
                          norm_bound(ox - config.element_x[last], oz - config.element_z[last]));
  int64_t spread = 0;
  int64_t reach = 0;
  for (int64_t b = 0; b < beams; b++) {
    int64_t m = 2 * b - (beams - 1);
    int64_t bx, bz;
    origin(m, &bx, &bz);
    int64_t dx = bx - ox;
    int64_t dz = bz - oz;
    spread = std::max(spread, norm_bound(dx, dz));
    int64_t theta = curved ? wrap16(16 * o + m * sp + 32 * line.firing.angle)
                           : wrap16(32 * line.firing.angle + (phased ? m * sp : 0));
    jbf::SinCos relative = jbf::sincos_unit(int(wrap16(theta - beta)));
    int64_t along = ((dx * d.sin + dz * d.cos) >> 8) >> 14;
    int64_t across = std::llabs((dx * d.cos - dz * d.sin) >> 22);
    int64_t gap = std::max<int64_t>(focus - along, 0);
    int64_t side = gap * std::llabs(relative.sin);
    int64_t reach_b = along + across + (side >> 22) + (side >> 28);
    if (line.firing.mode == jbf::kFocused) reach = b == 0 ? reach_b : std::max(reach, reach_b);
  }

  out.largest = ends + spread + std::max(spread, reach);
  out.smallest = -(ends + spread);
  int64_t lag = int64_t(config.read_lag) +
                ((t0 + int64_t(config.sys_offset) + out.largest + kDemodDelayFine + 511) >> 9) + 4;
  out.read_lag = unsigned(std::clamp<int64_t>(lag, 16, 4095));
  out.fits = true;
  return out;
}

}  // namespace lag
