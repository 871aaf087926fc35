// Receive delays and beam geometry

#include <algorithm>
#include <climits>
#include <cmath>
#include <stdexcept>

#include "jbf_fixed.h"
#include "jbf_stages.h"

namespace jbf {

namespace {

const int64_t kCordicAngle[30] = {3019898880, 1782750407, 941956354, 478151753, 240003737, 120118868,
                                  60074091,   30038879,   15019668,  7509863,   3754935,   1877468,
                                  938734,     469367,     234684,    117342,    58671,     29335,
                                  14668,      7334,       3667,      1833,      917,       458,
                                  229,        115,        57,        29,        14,        7};
const int64_t kCordicStart = 2608131496;
const int64_t kDemodDelayFine = 4480;
const int64_t kReceiveMargin = 64;  // rounding of the receive bounds, fine units

int16_t wrap16(int64_t angle) { return int16_t(uint16_t(angle & 0xFFFF)); }

int64_t bound(int64_t dx, int64_t dz) {
  int64_t a = std::llabs(dx);
  int64_t b = std::llabs(dz);
  return std::max(a, b) + (std::min(a, b) >> 1);
}

int64_t wrap_signed(int64_t value, int bits) {
  int64_t v = value & ((int64_t{1} << bits) - 1);
  return v >= (int64_t{1} << (bits - 1)) ? v - (int64_t{1} << bits) : v;
}

int64_t wrap32(int64_t value) { return wrap_signed(value, 32); }

int64_t round_q17(int64_t value) { return (value + (1 << 16)) >> 17; }

double ideal_sin(int angle) { return std::sin(double(wrap16(angle)) / 128.0 * M_PI / 180.0); }
double ideal_cos(int angle) { return std::cos(double(wrap16(angle)) / 128.0 * M_PI / 180.0); }

}  // namespace

// 30-step CORDIC of the shared sine and cosine unit
SinCos sincos_unit(int angle_in) {
  int64_t a = wrap16(angle_in);
  int q = -3;
  for (int t = 0; t < 6; t++)
    if (a >= (2 * t - 5) * 5760) q++;
  int64_t z = (a - 11520 * q) * (int64_t{1} << 19);
  int64_t x = kCordicStart;
  int64_t y = 0;
  for (int i = 0; i < 30; i++) {
    int64_t nx, ny;
    if (z >= 0) {
      nx = x - (y >> i);
      ny = y + (x >> i);
      z -= kCordicAngle[i];
    } else {
      nx = x + (y >> i);
      ny = y - (x >> i);
      z += kCordicAngle[i];
    }
    x = nx;
    y = ny;
  }
  int64_t s = (y + 64) >> 7;
  int64_t c = (x + 64) >> 7;
  switch (((q % 4) + 4) % 4) {
    case 0:
      return {s, c};
    case 1:
      return {c, -s};
    case 2:
      return {-s, -c};
    default:
      return {-c, s};
  }
}

SinCos sincos22(int angle) {
  SinCos wide = sincos_unit(angle);
  return {(wide.sin + 4) >> 3, (wide.cos + 4) >> 3};
}

const std::array<int64_t, kKappaTableSize>& kappa_table() {
  static const std::array<int64_t, kKappaTableSize> table = [] {
    std::array<int64_t, kKappaTableSize> g{};
    for (int j = 0; j < kKappaTableSize; j++) g[j] = std::llround(32768.0 / std::sqrt((64.0 + j + 0.5) / 64.0));
    return g;
  }();
  return table;
}

RootCorrection root_correction(int64_t delta_x, int64_t delta_z, int64_t dx, int64_t dz, int64_t remainder) {
  if (dx == 0 && dz == 0) return {0, 0};

  // Keep the top 11 bits of the direction
  uint64_t magnitude = uint64_t(std::llabs(dx)) | uint64_t(std::llabs(dz));
  int width = 0;
  while (magnitude >> width) width++;
  int shift = std::max(width - 11, 0);
  int64_t ax = dx >> shift;
  int64_t az = dz >> shift;

  // Normalize the squared length to 64 .. 255
  int64_t s = ax * ax + az * az;
  int k = 0;
  while (s >= (int64_t{1} << (2 * k + 2))) k++;
  int64_t m = k <= 3 ? s << (6 - 2 * k) : s >> (2 * k - 6);
  if (m < 64 || m > 255) throw std::logic_error("kappa table index out of range");
  int64_t g = kappa_table()[m - 64];

  // Unit vector in Q10, then the projection
  int64_t ux = (ax * g + (int64_t{1} << (k + 4))) >> (k + 5);
  int64_t uz = (az * g + (int64_t{1} << (k + 4))) >> (k + 5);
  if (std::llabs(ux) > 1029 || std::llabs(uz) > 1029) throw std::logic_error("kappa unit vector beyond 1029");
  RootCorrection out;
  out.kappa = (delta_x * ux + delta_z * uz + (int64_t{1} << 15)) >> 16;

  // Root fraction from the remainder and the reciprocal length
  int64_t product = remainder * (g / 32);
  if (product < 0 || product >= (int64_t{1} << 32)) throw std::logic_error("root fraction product beyond 32 bits");
  out.fraction = std::min<int64_t>(product >> (3 + k + shift), 255);
  return out;
}

struct BeamExcess {
  int64_t high;   // receive term from above
  int64_t low;    // receive and transmit terms from below
  bool reaches;         // the beam can pass the focal plane by its last sample
  int64_t reach;        // its reach past the focal plane, X_b
  int64_t setup_reach;  // the same without the last sample, X'_b
};

// Bounds of R - s and T - s over every pair of one beam that the F-number and directivity tests can admit
BeamExcess beam_excess(const Config& config, const Line& line, int64_t origin_x, int64_t origin_z, SinCos beam,
                       SinCos relative, int64_t along, int64_t across, int64_t focus) {
  int64_t last = config.element_last & 127;
  int64_t end_x[2] = {config.element_x[0], config.element_x[last]};
  int64_t end_z[2] = {config.element_z[0], config.element_z[last]};
  int64_t x_low = std::min(end_x[0], end_x[1]);
  int64_t x_high = std::max(end_x[0], end_x[1]);
  int64_t z_high = std::max<int64_t>({end_z[0], end_z[1], 0});
  int64_t fn = config.fnumber;
  int64_t sine = std::abs(beam.sin);
  bool curved = config.array_type == kCurved;
  bool focused = line.firing.mode == kFocused;

  // Last sample the directivity limit leaves on a linear or phased array
  int64_t directivity = std::max<int64_t>((int64_t(config.cos_limit) >> 2) - 16, 0);
  int64_t last_sample = int64_t(run_length(line.scan.depth, config.decim_log2)) - 1;
  if (!curved) {
    int64_t lean_x = beam.sin >= 0 ? x_high - origin_x : origin_x - x_low;
    int64_t lean = (lean_x * sine) >> 22;
    int64_t slope = (256 * directivity - beam.cos) >> 8;
    int64_t height = ((directivity * (lean + 1) + 168 * 16384) >> 8) + 1;
    if (slope > 0) last_sample = height < 0 ? 0 : std::min(last_sample, height / slope);
  }
  int64_t last_distance = 256 * last_sample;

  // Elements the F-number admits up to the last sample
  int64_t low_x = x_low;
  int64_t high_x = x_high;
  if (fn > 0) {
    int64_t inverse = ((int64_t{1} << 20) + fn - 1) / fn;
    int64_t radius = ((last_sample * inverse) >> 9) + 3;
    int64_t centre_low = origin_x;
    int64_t centre_high = origin_x;
    if (!curved) {
      int64_t moved = origin_x + ((last_distance * beam.sin) >> 22);
      centre_low = std::clamp(std::min(origin_x, moved) - 2, x_low, x_high);
      centre_high = std::clamp(std::max(origin_x, moved) + 2, x_low, x_high);
    }
    low_x = std::max(x_low, centre_low - radius);
    high_x = std::min(x_high, centre_high + radius);
  }

  // Largest receive excess at the outermost admitted elements
  int64_t centre = curved ? origin_x : std::clamp(origin_x, x_low, x_high);
  int64_t outside = std::abs(origin_x - centre);
  int64_t height = std::max({std::abs(origin_z - end_z[0]), std::abs(origin_z - end_z[1]), std::abs(origin_z)});
  int64_t base = fn * fn * 65536 + (int64_t{1} << 22);
  int64_t ratio_out = isqrt64(uint64_t(base + ((fn * sine + 3) >> 2))) + 1 - 256 * fn;
  int64_t tilt = (fn * sine) >> 7;
  int64_t ratio_in = std::max<int64_t>(isqrt64(uint64_t(base - ((tilt * tilt) >> 14))) + 1 - 256 * fn, 0);
  int64_t end_term = 0;
  for (int64_t admitted : {low_x, high_x}) {
    int64_t eta = centre - admitted;
    int64_t ratio = eta * beam.sin >= 0 ? ratio_out : ratio_in;
    end_term = std::max(end_term, (ratio * std::abs(eta) + 2047) >> 11);
  }

  // Smallest receive excess, on the arc's nearest point for a curved array
  int64_t receive_low;
  if (!curved) {
    receive_low = std::min(((origin_x - low_x) * beam.sin) >> 22, ((origin_x - high_x) * beam.sin) >> 22) +
                  std::min<int64_t>(0, origin_z - z_high) - kReceiveMargin;
  } else {
    int64_t rc = config.curve_radius;
    int64_t end_low[2], facing[2];
    for (int j = 0; j < 2; j++) {
      end_low[j] = ((origin_x - end_x[j]) * beam.sin + (origin_z - end_z[j]) * beam.cos) >> 22;
      facing[j] = end_x[j] * beam.cos - (end_z[j] + rc) * beam.sin;
    }
    bool faces = facing[0] == 0 || facing[1] == 0 || (facing[0] < 0) != (facing[1] < 0);
    int64_t nearest = ((origin_x * beam.sin + (origin_z + rc) * beam.cos) >> 22) - rc;
    receive_low = (faces ? nearest : std::min(end_low[0], end_low[1])) - kReceiveMargin;
  }

  // Smallest transmit excess, at the last sample
  int64_t gap = std::max<int64_t>(focus - along, 0);
  int64_t travel = focused ? std::min(gap, last_distance) : last_distance;
  int64_t side = travel * std::abs(relative.sin);
  int64_t lateral = (side >> 22) + (side >> 28);
  int64_t axial = last_distance * relative.cos;
  int64_t loss = ((last_distance << 22) - axial) >> 22;
  int64_t transmit_low;
  if (line.firing.mode == kPlane) {
    transmit_low = along - loss - 1;
  } else if (focused) {
    transmit_low = along - loss - across - lateral - 2;
  } else {
    int64_t forward = along + focus + (axial >> 22);
    int64_t forward_low = std::max<int64_t>({forward, -3 - forward, 0});
    int64_t cross_low = std::max<int64_t>((side >> 22) - across - 3, 0);
    int64_t q = std::min((forward_low * forward_low + cross_low * cross_low) >> 10, (int64_t{1} << 34) - 1);
    transmit_low = 32 * isqrt64(uint64_t(q)) - focus - last_distance - 2;
  }

  BeamExcess out;
  out.high = outside + height + end_term + kReceiveMargin;
  out.low = receive_low + transmit_low;

  // Reach past the focal plane, with and without the last sample
  out.reaches = focused && gap <= last_distance;
  out.reach = along + across + lateral;
  int64_t slant = gap * std::abs(relative.sin);
  out.setup_reach = along + across + (slant >> 22) + (slant >> 28);
  return out;
}

struct LineGeometry::State {
  unsigned beams = 1;
  int64_t cb_base = 0;  // 32 (t0 + sys_offset)
  int64_t cp_base = 0;  // 256 (t0 + sys_offset)
  int64_t focus = 0;    // F, fine units
  int64_t origin_ix = 0, origin_iz = 0;
  int64_t nco_phase = 0;
  std::array<int64_t, 4> origin_x{}, origin_z{};  // Q17
  std::array<int64_t, 4> step_x{}, step_z{};      // Q17
  std::array<int64_t, 4> source_x{}, source_z{};  // Q17
  std::array<int64_t, 4> projection0{}, projection_step{};
  std::array<int64_t, 4> last_px{}, last_pz{};
  std::array<std::array<int64_t, 128>, 4> range{}, remainder{};
  int64_t center_low = 0, center_high = 0;
  int64_t center64_low = 0, center64_high = 0;  // array ends with their fractions, 1/64 fine unit
  // Exact geometry, on the element positions of the probe
  std::array<BeamGeometry, 4> ideal_beam{};
  double ideal_center_low = 0.0, ideal_center_high = 0.0;
};

LineGeometry::LineGeometry(const Config& config, const Line& line, int64_t t0, int64_t fire_round)
    : config_(config), line_(line), t0_(t0), fire_round_(fire_round), state_(std::make_shared<State>()) {
  State& st = *state_;
  st.beams = std::min(line.scan.beams, 4u);
  int o = line.firing.origin;
  int a = line.firing.angle;
  int sp = int(line.scan.mla_spacing);
  int64_t rc = config.curve_radius;
  bool curved = config.array_type == kCurved;
  bool phased = config.array_type == kPhased;

  // Beam origins and steps
  auto origin_of = [&](int m, int64_t* ox, int64_t* oz) {
    if (curved) {
      SinCos arc = sincos_unit(wrap16(16 * o + m * sp));
      *ox = (rc * arc.sin) >> 8;
      *oz = ((rc * arc.cos) >> 8) - (rc << 17);
    } else if (phased) {
      *ox = (256 * int64_t(o)) << 17;
      *oz = 0;
    } else {
      *ox = (256 * int64_t(o) + 8 * int64_t(m) * sp) * (int64_t{1} << 17);
      *oz = 0;
    }
  };
  auto theta_of = [&](int m) {
    if (curved) return int(wrap16(16 * o + m * sp + 32 * a));
    if (phased) return int(wrap16(32 * a + m * sp));
    return int(wrap16(32 * a));
  };
  int64_t ox, oz;
  origin_of(0, &ox, &oz);
  st.origin_ix = round_q17(ox);
  st.origin_iz = round_q17(oz);

  int beta = line.firing.mode == kFocused ? (curved ? int(wrap16(16 * o + 32 * a)) : int(wrap16(32 * a)))
                                          : int(wrap16(32 * line.scan.tx_angle));
  SinCos direction = sincos_unit(beta);
  int64_t sigma = line.firing.mode == kDiverging ? -1 : 1;
  st.focus = 8192 * int64_t(line.firing.focus);
  int64_t vx = ox + sigma * 32 * int64_t(line.firing.focus) * direction.sin;
  int64_t vz = oz + sigma * 32 * int64_t(line.firing.focus) * direction.cos;

  int64_t spread = 0;
  int64_t reach_past_focus = 0;
  bool any_reach = false;
  int64_t setup_reach = 0;
  int64_t spread_along = 0;
  bool focused = line.firing.mode == kFocused;
  int64_t excess_high = INT64_MIN;
  int64_t excess_low = INT64_MAX;
  for (unsigned b = 0; b < st.beams; b++) {
    int m = 2 * int(b) - (int(st.beams) - 1);
    origin_of(m, &st.origin_x[b], &st.origin_z[b]);
    int theta = theta_of(m);
    SinCos step = sincos_unit(theta);
    st.step_x[b] = step.sin;
    st.step_z[b] = step.cos;
    st.source_x[b] = vx;
    st.source_z[b] = vz;
    int64_t obx = round_q17(st.origin_x[b]);
    int64_t obz = round_q17(st.origin_z[b]);
    __int128 projection = __int128(st.origin_x[b] - ox) * direction.sin + __int128(st.origin_z[b] - oz) * direction.cos;
    st.projection0[b] = int64_t(projection >> 25);
    SinCos relative = sincos_unit(wrap16(theta - beta));
    st.projection_step[b] = relative.cos;
    spread = std::max(spread, bound(obx - st.origin_ix, obz - st.origin_iz));

    // Excess bounds of the beam's weighted pairs, and its reach past the focal plane, on 22-bit sines
    int64_t along = st.projection0[b] >> 17;
    int64_t across = std::llabs(((obx - st.origin_ix) * direction.cos - (obz - st.origin_iz) * direction.sin) >> 25);
    BeamExcess excess = beam_excess(config, line, obx, obz, sincos22(theta), sincos22(wrap16(theta - beta)), along,
                                    across, st.focus);
    excess_high = std::max(excess_high, excess.high);
    excess_low = std::min(excess_low, excess.low);
    if (excess.reaches) reach_past_focus = any_reach ? std::max(reach_past_focus, excess.reach) : excess.reach;
    any_reach = any_reach || excess.reaches;
    if (focused) setup_reach = b == 0 ? excess.setup_reach : std::max(setup_reach, excess.setup_reach);
    spread_along = std::max(spread_along, bound(std::llabs(along) + 1, across + 3));

    // Exact beam for the double-precision path
    double phi = curved ? double(wrap16(16 * o + m * sp)) : 0.0;
    double theta_exact = double(theta) / 128.0 * M_PI / 180.0;
    if (curved)
      st.ideal_beam[b].origin = {rc * ideal_sin(int(phi)), rc * ideal_cos(int(phi)) - rc};
    else
      st.ideal_beam[b].origin = {std::ldexp(double(st.origin_x[b]), -17), 0.0};
    st.ideal_beam[b].direction = {std::sin(theta_exact), std::cos(theta_exact)};
  }

  // Read lag from the upper bound, and the ring test from the lower one
  int64_t e0x = config.element_x[0], e0z = config.element_z[0];
  int64_t elx = config.element_x[config.element_last & 127], elz = config.element_z[config.element_last & 127];
  int64_t line_offset = t0 + int64_t(config.sys_offset);
  int64_t transmit_high = std::min(std::max(spread, setup_reach), std::max(spread_along, reach_past_focus));
  int64_t upper = line_offset + excess_high + transmit_high;
  int64_t lower = line_offset + excess_low;
  int64_t lag = int64_t(config.read_lag) + ((upper + kDemodDelayFine + 511) >> 9) + 4;
  read_lag_ = unsigned(std::clamp<int64_t>(lag, 16, 4095));
  unfit_ = lag > 4095 || int64_t(read_lag_) - ((lower + kDemodDelayFine - 384) >> 9) > 254;
  excess_upper_ = upper;
  excess_lower_ = lower;

  st.cb_base = 32 * (t0 + int64_t(config.sys_offset));
  st.cp_base = 256 * (t0 + int64_t(config.sys_offset));
  st.nco_phase = int64_t((uint64_t(config.nco_step) * uint64_t(4 * fire_round)) & 0xFFFF);
  st.center_low = std::min(e0x, elx);
  st.center_high = std::max(e0x, elx);
  int64_t first64 = 64 * e0x + config.element_x_frac[0];
  int64_t last64 = 64 * elx + config.element_x_frac[config.element_last & 127];
  st.center64_low = std::min(first64, last64);
  st.center64_high = std::max(first64, last64);
  double first_x = element_position(config, 0).x;
  double last_x = element_position(config, int(config.element_last & 127)).x;
  st.ideal_center_low = std::min(first_x, last_x);
  st.ideal_center_high = std::max(first_x, last_x);
}

int64_t LineGeometry::transmit_projection(unsigned b) const { return state_->projection0[b]; }

void LineGeometry::step(unsigned n) {
  State& st = *state_;
  const Config& config = config_;
  bool curved = config.array_type == kCurved;

  for (unsigned b = 0; b < st.beams; b++) {
    // Point on the beam, exact in Q17
    int64_t px = st.origin_x[b] + int64_t(n) * st.step_x[b];
    int64_t pz = st.origin_z[b] + int64_t(n) * st.step_z[b];
    int64_t pix = round_q17(px);
    int64_t piz = round_q17(pz);

    // Transmit time in 1/32 fine unit, and in 1/256 for the phase
    int64_t t32 = 0;
    int64_t t256 = 0;
    int64_t projection = st.projection0[b] + int64_t(n) * st.projection_step[b];
    if (line_.firing.mode == kPlane) {
      t32 = (projection + (1 << 11)) >> 12;
      t256 = (projection + (1 << 8)) >> 9;
    } else {
      int64_t w256x = (px - st.source_x[b] + (1 << 8)) >> 9;
      int64_t w256z = (pz - st.source_z[b] + (1 << 8)) >> 9;
      int64_t q = std::min(w256x * w256x + w256z * w256z, (int64_t{1} << 58) - 1);
      int64_t rr0 = isqrt64(uint64_t(q));
      int64_t rr = (q - rr0 * rr0 > rr0) ? rr0 + 1 : rr0;

      // Round the floor root for T32, because rounding rr again would bias it upwards
      int64_t r = (rr0 + 4) >> 3;
      bool before = (projection >> 17) < st.focus;
      if (line_.firing.mode == kFocused) {
        t32 = before ? 32 * st.focus - r : 32 * st.focus + r;
        t256 = before ? 256 * st.focus - rr : 256 * st.focus + rr;
      } else {
        t32 = r - 32 * st.focus;
        t256 = rr - 256 * st.focus;
      }
    }

    // Aperture centre reported to the apodization
    BeamPoint& point = beams_[b];
    point.x = pix;
    point.z = piz;
    if (curved) {
      point.center_x = round_q17(st.origin_x[b]);
      point.center_z = round_q17(st.origin_z[b]);
      point.center_x64 = (st.origin_x[b] + (1 << 10)) >> 11;
    } else {
      point.center_x = std::clamp(pix, st.center_low, st.center_high);
      point.center_z = 0;
      point.center_x64 = std::clamp((px + (1 << 10)) >> 11, st.center64_low, st.center64_high);
    }

    point.error_x = (px - (pix << 17)) >> 3;
    point.error_z = (pz - (piz << 17)) >> 3;
    int64_t cb = wrap32(st.cb_base + t32);
    int64_t cp = wrap_signed(st.cp_base + t256, 31);

    // Exact point and transmit time
    Point exact = beam_point(st.ideal_beam[b], double(n));
    point.ideal_x = exact.x;
    point.ideal_z = exact.z;
    point.ideal_center_x = curved ? st.ideal_beam[b].origin.x
                                  : std::clamp(exact.x, st.ideal_center_low, st.ideal_center_high);
    double ideal_tx = transmit_time(config, line_, exact);

    for (int slot = 0; slot < 128; slot++) {
      int element = config.channel_map[slot] & 127;
      int64_t ex = config.element_x[element];
      int64_t ez = config.element_z[element];
      int64_t dx = pix - ex;
      int64_t dz = piz - ez;
      int64_t q = dx * dx + dz * dz;

      // Range by the line-start load, then the bounded recurrence
      int64_t& range = st.range[b][slot];
      int64_t& remainder = st.remainder[b][slot];
      if (n == 0) {
        range = isqrt64(uint64_t(q));
        remainder = q - range * range;
      } else {
        int64_t delta_x = pix - st.last_px[b];
        int64_t delta_z = piz - st.last_pz[b];
        int64_t sum_x = pix + st.last_px[b];
        int64_t sum_z = piz + st.last_pz[b];
        int64_t dq = delta_x * (sum_x - 2 * ex) + delta_z * (sum_z - 2 * ez);
        int64_t g = range >= 258 ? range - 258 : 0;
        int64_t h = range >= 258 ? remainder + dq + (516 * range - 66564) : remainder + dq + range * range;
        for (int j = 9; j >= 0; j--) {
          int64_t u = (g << (j + 1)) + (int64_t{1} << (2 * j));
          if (h >= u) {
            h -= u;
            g += int64_t{1} << j;
          }
        }
        range = g;
        remainder = h;
        if (range != isqrt64(uint64_t(q))) throw std::runtime_error("range recurrence left the exact root");
      }

      int c = slot % 16;

      // Rounding of point and element projected on the pair's own direction
      int64_t delta_x = point.error_x - 256 * int64_t(config.element_x_frac[element]);
      int64_t delta_z = point.error_z - 256 * int64_t(config.element_z_frac[element]);
      RootCorrection correction = root_correction(delta_x, delta_z, dx, dz, remainder);
      int64_t kappa = correction.kappa;
      int64_t tau256 = wrap_signed(cp + 256 * range + correction.fraction + kappa, 31);
      int64_t tau_window = cb + 32 * range + ((correction.fraction + kappa + 4) >> 3);

      int64_t z = wrap32(tau_window + 32 * kDemodDelayFine - 4096 * (c % 4));
      int64_t kf = z >> kFractionBits;
      PairGeometry& pair = pairs_[b][slot];
      pair.window_index = fire_round_ + kf - 1;
      pair.fraction = unsigned(z & (kFractionSteps - 1));
      pair.tap_before_start = 0;
      for (int t = 0; t < 4; t++)
        if (kf - 1 + t < 0) pair.tap_before_start |= 1u << t;
      int64_t residual = tau256 - 131072 * int64_t(n);
      pair.phase =
          unsigned(((st.nco_phase * 32768 + int64_t(config.nco_step) * residual + 16384) >> 15) & 0xFFFF);
      pair.range = range;
      pair.kappa = kappa;
      pair.root_fraction = correction.fraction;

      // Exact delay, window position and phase
      Point probe = element_position(config, element);
      double tau = double(t0_) + double(config.sys_offset) + ideal_tx + std::hypot(exact.x - probe.x, exact.z - probe.z);
      double position = (tau - 128.0 * (c % 4) + kDemodDelayFine) / 512.0;
      pair.ideal_position = double(fire_round_) + position;
      pair.ideal_phase = double(st.nco_phase) / 65536.0 +
                         double(config.nco_step) * (tau - 512.0 * n) / 128.0 / 65536.0;
      pair.reference_position = double(fire_round_) + double(z) / double(kFractionSteps);
      pair.reference_phase =
          double(st.nco_phase) / 65536.0 + double(config.nco_step) * double(residual) / 32768.0 / 65536.0;
    }
    st.last_px[b] = pix;
    st.last_pz[b] = piz;
  }
}

}  // namespace jbf
