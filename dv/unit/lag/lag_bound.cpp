// Read-lag bound as Geometry states it

#include "lag_bound.h"

#include <algorithm>
#include <climits>
#include <cstdlib>

#include "../../model/jbf_fixed.h"
#include "../../model/jbf_stages.h"

namespace lag {

namespace {

constexpr int64_t kDemodDelayFine = 4480;
constexpr int64_t kMargin = 64;

int64_t wrap16(int64_t angle) { return int64_t(int16_t(uint16_t(angle & 0xFFFF))); }
int64_t rnd(int64_t q14) { return (q14 + (1 << 13)) >> 14; }

int64_t norm_bound(int64_t dx, int64_t dz) {
  int64_t a = std::abs(dx);
  int64_t b = std::abs(dz);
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

  // Beam origins in Q14
  auto origin = [&](int64_t m, int64_t* x, int64_t* z) {
    if (curved) {
      jbf::SinCos arc = jbf::sincos_unit(int(wrap16(16 * o + m * sp)));
      *x = (rc * arc.sin) >> 8;
      *z = ((rc * arc.cos) >> 8) - rc * 16384;
    } else {
      *x = (256 * o + (phased ? 0 : 8 * m * sp)) * 16384;
      *z = 0;
    }
  };
  int64_t qx, qz;
  origin(0, &qx, &qz);
  int64_t ox = rnd(qx), oz = rnd(qz);
  int64_t beta = line.firing.mode == jbf::kFocused ? wrap16(curved ? 16 * o + 32 * line.firing.angle : 32 * line.firing.angle)
                                                   : wrap16(32 * line.scan.tx_angle);
  jbf::SinCos d = jbf::sincos_unit(int(beta));
  int64_t focus = 8192 * int64_t(line.firing.focus);

  // Array ends and the F-number ratio terms
  int64_t last = config.element_last & 127;
  int64_t x0 = config.element_x[0], z0 = config.element_z[0];
  int64_t x1 = config.element_x[last], z1 = config.element_z[last];
  int64_t x_lo = std::min(x0, x1), x_hi = std::max(x0, x1);
  int64_t z_hi = std::max<int64_t>({z0, z1, 0});
  int64_t fn = config.fnumber;
  int64_t s_max = 256 * (int64_t(jbf::run_length(line.scan.depth, config.decim_log2)) - 1);
  bool focused = line.firing.mode == jbf::kFocused;

  int64_t spread = 0;
  int64_t reach = 0;
  int64_t upper = INT64_MIN;
  int64_t lower = INT64_MAX;
  for (int64_t b = 0; b < beams; b++) {
    int64_t m = 2 * b - (beams - 1);
    int64_t qbx, qbz;
    origin(m, &qbx, &qbz);
    int64_t bx = rnd(qbx), bz = rnd(qbz);
    int64_t dx = bx - ox;
    int64_t dz = bz - oz;
    spread = std::max(spread, norm_bound(dx, dz));
    int64_t theta = curved ? wrap16(16 * o + m * sp + 32 * line.firing.angle)
                           : wrap16(32 * line.firing.angle + (phased ? m * sp : 0));
    jbf::SinCos beam = jbf::sincos_unit(int(theta));
    jbf::SinCos relative = jbf::sincos_unit(int(wrap16(theta - beta)));

    // Transmit terms, with a_b from D_0 = (2^14 A + E) >> 22 on the origins' rounding errors E
    int64_t ex = (qbx - 16384 * bx) - (qx - 16384 * ox);
    int64_t ez = (qbz - 16384 * bz) - (qz - 16384 * oz);
    int64_t along = ((16384 * (dx * d.sin + dz * d.cos) + ex * d.sin + ez * d.cos) >> 22) >> 14;
    int64_t across = std::abs((dx * d.cos - dz * d.sin) >> 22);
    int64_t gap = std::max<int64_t>(focus - along, 0);
    int64_t side = gap * std::abs(relative.sin);
    int64_t reach_b = along + across + (side >> 22) + (side >> 28);
    if (focused) reach = b == 0 ? reach_b : std::max(reach, reach_b);
    int64_t k = (int64_t{1} << 22) - relative.cos + (focused ? std::abs(relative.sin) : 0);
    int64_t transmit_low = along - ((s_max * k) >> 22) - 1 - (focused ? across : 0);

    // Receive terms
    int64_t rho = curved ? bx : std::clamp(bx, x_lo, x_hi);
    int64_t w = std::abs(bx - rho);
    int64_t zeta = std::max({std::abs(bz - z0), std::abs(bz - z1), std::abs(bz)});
    int64_t sine = std::abs(beam.sin);
    int64_t g_out = jbf::isqrt64(uint64_t((fn * fn << 16) + (int64_t{1} << 22) + ((fn * sine + 3) >> 2))) + 1 - 256 * fn;
    int64_t u = (fn * sine) >> 7;
    int64_t g_in = std::max<int64_t>(
        0, jbf::isqrt64(uint64_t((fn * fn << 16) + (int64_t{1} << 22) - ((u * u) >> 14))) + 1 - 256 * fn);
    int64_t h = 0;
    int64_t across_low = INT64_MAX;
    for (int64_t x_end : {x0, x1}) {
      int64_t eta = rho - x_end;
      int64_t g = eta * beam.sin >= 0 ? g_out : g_in;
      h = std::max(h, (g * std::abs(eta) + 2047) >> 11);
      across_low = std::min(across_low, ((bx - x_end) * beam.sin) >> 22);
    }
    int64_t receive_high = w + zeta + h + kMargin;
    int64_t receive_low = across_low + std::min<int64_t>(0, bz - z_hi) - kMargin;
    upper = std::max(upper, receive_high);
    lower = std::min(lower, receive_low + transmit_low);
  }

  out.largest = upper + std::max(spread, reach);
  out.smallest = lower;
  int64_t offset = t0 + int64_t(config.sys_offset);
  int64_t lag = int64_t(config.read_lag) + ((offset + out.largest + kDemodDelayFine + 511) >> 9) + 4;
  out.read_lag = unsigned(std::clamp<int64_t>(lag, 16, 4095));
  out.fits = lag <= 4095 && int64_t(out.read_lag) - ((offset + out.smallest + kDemodDelayFine - 384) >> 9) <= 254;
  return out;
}

}  // namespace lag
