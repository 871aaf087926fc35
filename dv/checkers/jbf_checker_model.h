// Reference models behind the bound checkers

#pragma once

#include <cstdint>

namespace jbf_checker {

// Beamforming
int interp_coef(int fraction, int tap);
void rotation(int phase, int* cosine, int* sine);
void recip(uint32_t operand, int64_t* y, int* shift);
void pair_term(int fraction, int phase, int weight, const int tap_i[4], const int tap_q[4], int64_t* r_i,
               int64_t* r_q);
int64_t renormalize(int64_t sum, uint32_t all, uint32_t live);

// Geometry
constexpr int kFirstCheckedSample = 61;  // 5 mm
enum { kArrayLinear = 0, kArrayCurved = 1, kArrayPhased = 2 };
enum { kModeFocused = 0, kModePlane = 1, kModeDiverging = 2 };
enum { kWindowRect = 0, kWindowHann = 1, kWindowTukey = 2 };

struct Point {
  double x = 0.0;
  double z = 0.0;
};

// One fired line with the configuration it was fired under
struct Line {
  int array_type = 0;
  int curve_radius = 0;
  int sys_offset = 0;
  int element_last = 127;
  int mode = 0;
  int origin = 0;
  int angle = 0;
  int focus = 0;
  int tx_angle = 0;
  int beams = 1;
  int spacing = 0;
  int depth = 0;
  int fire_round = 0;
  int t0 = 0;
  int nco_step = 0;
  int nco_phase = 0;
  int fnumber = 0;
  int window = 0;
  int tukey_taper = 0;
  int cos_limit = 0;
  int fraction_bits = 8;
  int channel_map[128] = {};
  int element_x[128] = {};  // whole fine units
  int element_z[128] = {};
  int element_x_frac[128] = {};  // 1/64 fine unit, signed
  int element_z_frac[128] = {};
  bool dead[128] = {};

  int beam_angle(int beam) const;
  // Programmed element position with its fraction, for the receive focusing
  Point element(int index) const;
  Point beam_origin(int beam) const;
  Point point(int beam, int sample) const;
};

struct PairInput {
  int lane;
  int channel;
  int beam;
  int sample;
  int window_index;
  int fraction;
  int phase;
};

struct DelayResult {
  bool in_limits = true;
  double delay_exact = 0.0;
  double delay_used = 0.0;
  double delay_error = 0.0;
  double range_exact = 0.0;
  double phase_error = 0.0;
  double phase_tolerance = 0.0;
};

struct WeightResult {
  bool aperture_expected = false;
  bool dead_expected = false;
  bool edge = false;
  double weight_expected = 0.0;
  double weight_tolerance = 0.0;
  double weight_error = 0.0;
};

int line_open(const Line& line);
Line* line_get(int handle);
DelayResult check_delay(const Line& line, const PairInput& pair);
WeightResult check_weight(const Line& line, const PairInput& pair, int in_aperture, int weight);
double exact_delay(const Line& line, int lane, int channel, int beam, int sample);

// Delay totals since the last clear, for the tests that read them
struct DelaySummary {
  uint64_t checked = 0;
  uint64_t near = 0;
  uint64_t outside = 0;
  double worst = 0.0;
  double worst_near = 0.0;
  int worst_beam = 0;
  int worst_sample = 0;
  int worst_slot = 0;
};
DelaySummary& delay_summary();

}  // namespace jbf_checker
