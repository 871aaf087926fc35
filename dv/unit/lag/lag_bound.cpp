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
int64_t rnd(int64_t q17) { return (q17 + (1 << 16)) >> 17; }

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
  unsigned mode = line.firing.mode;

  // Beam origins in Q17
  auto origin = [&](int64_t m, int64_t* x, int64_t* z) {
    if (curved) {
      jbf::SinCos arc = jbf::sincos_unit(int(wrap16(16 * o + m * sp)));
      *x = (rc * arc.sin) >> 8;
      *z = ((rc * arc.cos) >> 8) - rc * 131072;
    } else {
      *x = (256 * o + (phased ? 0 : 8 * m * sp)) * 131072;
      *z = 0;
    }
  };
  int64_t qx, qz;
  origin(0, &qx, &qz);
  int64_t ox = rnd(qx), oz = rnd(qz);
  int64_t beta = mode == jbf::kFocused ? wrap16(curved ? 16 * o + 32 * line.firing.angle : 32 * line.firing.angle)
                                       : wrap16(32 * line.scan.tx_angle);
  jbf::SinCos d = jbf::sincos_unit(int(beta));
  int64_t F = 8192 * int64_t(line.firing.focus);

  // Line quantities
  int64_t last = config.element_last & 127;
  int64_t x0 = config.element_x[0], z0 = config.element_z[0];
  int64_t x1 = config.element_x[last], z1 = config.element_z[last];
  int64_t x_lo = std::min(x0, x1), x_hi = std::max(x0, x1);
  int64_t z_hi = std::max<int64_t>({z0, z1, 0});
  int64_t fn = config.fnumber;
  int64_t gamma = std::max<int64_t>((int64_t(config.cos_limit) >> 2) - 16, 0);
  int64_t fi = fn > 0 ? ((int64_t{1} << 20) + fn - 1) / fn : 0;
  int64_t N = int64_t(jbf::run_length(line.scan.depth, config.decim_log2));

  int64_t M = 0;
  int64_t M_a = 0;
  int64_t X = 0;
  int64_t X2 = 0;
  bool any_x = false;
  int64_t upper = INT64_MIN;
  int64_t lower = INT64_MAX;
  for (int64_t b = 0; b < beams; b++) {
    int64_t m = 2 * b - (beams - 1);
    int64_t qbx, qbz;
    origin(m, &qbx, &qbz);
    int64_t ox_b = rnd(qbx), oz_b = rnd(qbz);
    int64_t dx = ox_b - ox;
    int64_t dz = oz_b - oz;
    M = std::max(M, norm_bound(dx, dz));
    int64_t theta = curved ? wrap16(16 * o + m * sp + 32 * line.firing.angle)
                           : wrap16(32 * line.firing.angle + (phased ? m * sp : 0));
    jbf::SinCos t = jbf::sincos22(int(theta));
    jbf::SinCos td = jbf::sincos22(int(wrap16(theta - beta)));
    int64_t S_b = t.sin, C_b = t.cos, SD_b = td.sin, CD_b = td.cos;

    // Last sample
    int64_t n_b = N - 1;
    if (!curved) {
      int64_t d_b = S_b >= 0 ? x_hi - ox_b : ox_b - x_lo;
      int64_t l_b = (d_b * std::abs(S_b)) >> 22;
      int64_t k_b = (256 * gamma - C_b) >> 8;
      int64_t q_b = ((gamma * (l_b + 1) + 168 * 16384) >> 8) + 1;
      if (k_b > 0) n_b = q_b < 0 ? 0 : std::min(N - 1, q_b / k_b);
    }
    int64_t s_b = 256 * n_b;

    // Admitted elements
    int64_t lo_b = x_lo, hi_b = x_hi;
    if (fn > 0) {
      int64_t r_b = ((n_b * fi) >> 9) + 3;
      int64_t c_lo = ox_b, c_hi = ox_b;
      if (!curved) {
        int64_t p_b = ox_b + ((s_b * S_b) >> 22);
        c_lo = std::clamp(std::min(ox_b, p_b) - 2, x_lo, x_hi);
        c_hi = std::clamp(std::max(ox_b, p_b) + 2, x_lo, x_hi);
      }
      lo_b = std::max(x_lo, c_lo - r_b);
      hi_b = std::min(x_hi, c_hi + r_b);
    }

    // Per-beam quantities
    int64_t rho_b = curved ? ox_b : std::clamp(ox_b, x_lo, x_hi);
    int64_t w_b = std::abs(ox_b - rho_b);
    int64_t zeta_b = std::max({std::abs(oz_b - z0), std::abs(oz_b - z1), std::abs(oz_b)});
    int64_t g_out = jbf::isqrt64(uint64_t((fn * fn << 16) + (int64_t{1} << 22) + ((fn * std::abs(S_b) + 3) >> 2))) +
                    1 - 256 * fn;
    int64_t u_b = (fn * std::abs(S_b)) >> 7;
    int64_t g_in = std::max<int64_t>(
        0, jbf::isqrt64(uint64_t((fn * fn << 16) + (int64_t{1} << 22) - ((u_b * u_b) >> 14))) + 1 - 256 * fn);
    int64_t h_max = INT64_MIN;
    for (int64_t eta : {rho_b - lo_b, rho_b - hi_b}) {
      int64_t g = eta * S_b >= 0 ? g_out : g_in;
      h_max = std::max(h_max, (g * std::abs(eta) + 2047) >> 11);
    }

    // Transmit geometry: a_b from D_0 = (2^17 A + E) >> 25 on the origins' rounding errors E
    int64_t ex = (qbx - 131072 * ox_b) - (qx - 131072 * ox);
    int64_t ez = (qbz - 131072 * oz_b) - (qz - 131072 * oz);
    __int128 scaled = __int128(131072) * (dx * d.sin + dz * d.cos) + __int128(ex) * d.sin + __int128(ez) * d.cos;
    int64_t a_b = int64_t(scaled >> 25) >> 17;
    int64_t c_b = std::abs((dx * d.cos - dz * d.sin) >> 25);
    int64_t g_b = std::max<int64_t>(F - a_b, 0);
    int64_t y_b = s_b * CD_b;
    int64_t m_b = mode == jbf::kFocused ? std::min(g_b, s_b) : s_b;
    int64_t v_b = m_b * std::abs(SD_b);
    int64_t lambda_b = (v_b >> 22) + (v_b >> 28);

    // Reach past the focal plane, by the last sample (X) and in the transmit setup (X')
    M_a = std::max(M_a, norm_bound(std::abs(a_b) + 1, c_b + 3));
    if (mode == jbf::kFocused && g_b <= s_b) {
      int64_t X_b = a_b + c_b + lambda_b;
      X = any_x ? std::max(X, X_b) : X_b;
      any_x = true;
    }
    if (mode == jbf::kFocused) {
      int64_t v2 = g_b * std::abs(SD_b);
      int64_t X2_b = a_b + c_b + (v2 >> 22) + (v2 >> 28);
      X2 = b == 0 ? X2_b : std::max(X2, X2_b);
    }

    // Receive bounds
    int64_t R_plus = w_b + zeta_b + h_max + kMargin;
    int64_t R_minus;
    if (!curved) {
      R_minus = std::min(((ox_b - lo_b) * S_b) >> 22, ((ox_b - hi_b) * S_b) >> 22) + std::min<int64_t>(0, oz_b - z_hi) -
                kMargin;
    } else {
      int64_t E0 = ((ox_b - x0) * S_b + (oz_b - z0) * C_b) >> 22;
      int64_t E1 = ((ox_b - x1) * S_b + (oz_b - z1) * C_b) >> 22;
      int64_t K_b = ((ox_b * S_b + (oz_b + rc) * C_b) >> 22) - rc;
      int64_t f0 = x0 * C_b - (z0 + rc) * S_b;
      int64_t f1 = x1 * C_b - (z1 + rc) * S_b;
      bool opposite = (f0 < 0 && f1 > 0) || (f0 > 0 && f1 < 0);
      R_minus = (opposite || f0 == 0 || f1 == 0) ? K_b - kMargin : std::min(E0, E1) - kMargin;
    }

    // Transmit bound from below
    int64_t loss_b = ((int64_t{1} << 22) * s_b - y_b) >> 22;
    int64_t T_minus;
    if (mode == jbf::kPlane) {
      T_minus = a_b - loss_b - 1;
    } else if (mode == jbf::kFocused) {
      T_minus = a_b - loss_b - c_b - lambda_b - 2;
    } else {
      int64_t alpha = a_b + F + (y_b >> 22);
      int64_t alpha2 = std::max<int64_t>({alpha, -3 - alpha, 0});
      int64_t gamma = std::max<int64_t>((v_b >> 22) - c_b - 3, 0);
      int64_t Q_b = std::min((alpha2 * alpha2 + gamma * gamma) >> 10, (int64_t{1} << 34) - 1);
      T_minus = 32 * jbf::isqrt64(uint64_t(Q_b)) - F - s_b - 2;
    }
    upper = std::max(upper, R_plus);
    lower = std::min(lower, R_minus + T_minus);
  }

  int64_t T_plus = std::min(std::max(M, X2), std::max(M_a, X));
  out.largest = upper + T_plus;
  out.smallest = lower;
  int64_t offset = t0 + int64_t(config.sys_offset);
  int64_t lag = int64_t(config.read_lag) + ((offset + out.largest + kDemodDelayFine + 511) >> 9) + 4;
  out.read_lag = unsigned(std::clamp<int64_t>(lag, 16, 4095));
  out.fits = lag <= 4095 && int64_t(out.read_lag) - ((offset + out.smallest + kDemodDelayFine - 384) >> 9) <= 254;
  return out;
}

}  // namespace lag
