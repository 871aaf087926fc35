// Exact geometry and aperture models for the geometry checker

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

#include "jbf_checker_model.h"

namespace jbf_checker {

namespace {

constexpr double kDemodDelayFine = 4480.0;
constexpr double kFinePerSample = 256.0;
constexpr double kCoordLimit = 1048576.0;
constexpr double kDistanceLimit = 2097152.0;
constexpr double kBranchBand = 4.0;
// Lateral position error of the block: centre rounded to 1/64 unit and the sine and cosine of the point, with margin
constexpr double kLateralFine = 0.25;
constexpr double kNuRelative = 1e-5;
constexpr double kNuAbsolute = 1.0 / 65536.0;
constexpr double kWeightBase = 3.0;

std::vector<Line>& lines() {
  static std::vector<Line> table;
  return table;
}

int wrap16(int64_t value) { return static_cast<int16_t>(static_cast<uint16_t>(value & 0xFFFF)); }

double radians(int angle) { return angle / 128.0 * M_PI / 180.0; }

double length(double x, double z) { return std::hypot(x, z); }

// Transmit time of P from the receive time zero, or both branches near the focal plane
void transmit_time(const Line& line, const Point& point, const Point& origin, double* first, double* second,
                   double* to_source_out = nullptr) {
  int central = line.array_type == kArrayCurved ? wrap16(16 * line.origin + 32 * line.angle) : wrap16(32 * line.angle);
  int beta = line.mode == kModeFocused ? central : wrap16(32 * line.tx_angle);
  double dir_x = std::sin(radians(beta));
  double dir_z = std::cos(radians(beta));
  double focal = 8192.0 * line.focus;
  double sigma = line.mode == kModeDiverging ? -1.0 : 1.0;
  double source_x = origin.x + sigma * focal * dir_x;
  double source_z = origin.z + sigma * focal * dir_z;
  double along = (point.x - origin.x) * dir_x + (point.z - origin.z) * dir_z;
  double to_source = length(point.x - source_x, point.z - source_z);
  if (to_source_out != nullptr) *to_source_out = line.mode == kModePlane ? 0.0 : to_source;
  switch (line.mode) {
    case kModePlane:
      *first = *second = along;
      break;
    case kModeDiverging:
      *first = *second = to_source - focal;
      break;
    default:
      *first = along < focal ? focal - to_source : focal + to_source;
      *second = *first;
      if (std::fabs(along - focal) < kBranchBand) *second = along < focal ? focal + to_source : focal - to_source;
      break;
  }
}

}  // namespace

int Line::beam_angle(int beam) const {
  int offset = 2 * beam - (beams - 1);
  switch (array_type) {
    case kArrayPhased:
      return wrap16(32 * angle + offset * spacing);
    case kArrayCurved:
      return wrap16(16 * origin + offset * spacing + 32 * angle);
    default:
      return wrap16(32 * angle);
  }
}

Point Line::beam_origin(int beam) const {
  int offset = beam < 0 ? 0 : 2 * beam - (beams - 1);
  Point point;
  switch (array_type) {
    case kArrayPhased:
      point.x = 256.0 * origin;
      point.z = 0.0;
      break;
    case kArrayCurved: {
      double arc = radians(wrap16(16 * origin + offset * spacing));
      point.x = curve_radius * std::sin(arc);
      point.z = curve_radius * std::cos(arc) - curve_radius;
      break;
    }
    default:
      point.x = 256.0 * origin + 8.0 * offset * spacing;
      point.z = 0.0;
      break;
  }
  return point;
}

Point Line::element(int index) const {
  Point position;
  position.x = element_x[index] + element_x_frac[index] / 64.0;
  position.z = element_z[index] + element_z_frac[index] / 64.0;
  return position;
}

Point Line::point(int beam, int sample) const {
  Point start = beam_origin(beam);
  double theta = radians(beam_angle(beam));
  Point point;
  point.x = start.x + kFinePerSample * sample * std::sin(theta);
  point.z = start.z + kFinePerSample * sample * std::cos(theta);
  return point;
}

int line_open(const Line& line) {
  lines().push_back(line);
  return static_cast<int>(lines().size() - 1);
}

Line* line_get(int handle) {
  if (handle < 0 || handle >= static_cast<int>(lines().size())) return nullptr;
  return &lines()[handle];
}

DelayResult check_delay(const Line& line, const PairInput& pair) {
  DelayResult result;
  int slot = 16 * pair.lane + pair.channel;
  int element = line.channel_map[slot & 127];
  Point programmed = line.element(element);
  Point point = line.point(pair.beam, pair.sample);
  Point origin = line.beam_origin(-1);

  // Leave out geometry past the stated limits
  double receive = length(point.x - programmed.x, point.z - programmed.z);
  double transmit_first = 0.0;
  double transmit_second = 0.0;
  double to_source = 0.0;
  transmit_time(line, point, origin, &transmit_first, &transmit_second, &to_source);
  result.in_limits = std::fabs(point.x) < kCoordLimit && std::fabs(point.z) < kCoordLimit &&
                     receive < kDistanceLimit && to_source < kDistanceLimit;

  // Recover the delay the pair carries
  int whole = wrap16(static_cast<int64_t>(pair.window_index) - line.fire_round + 1);
  double steps = std::ldexp(1.0, line.fraction_bits);
  double position = steps * whole + pair.fraction;
  double used = position * 512.0 / steps - kDemodDelayFine + 128.0 * (pair.channel % 4);

  // Compare it with the exact delay, taking the nearer branch at the focal plane
  double base = line.t0 + line.sys_offset + receive;
  double error_first = used - (base + transmit_first);
  double error_second = used - (base + transmit_second);
  bool second_better = std::fabs(error_second) < std::fabs(error_first);
  result.delay_exact = base + (second_better ? transmit_second : transmit_first);
  result.delay_used = used;
  result.delay_error = second_better ? error_second : error_first;

  // The range field is measured to the whole-unit element position
  result.range_exact = length(point.x - line.element_x[element], point.z - line.element_z[element]);

  // Compare the phase with the exact residual at the centre frequency
  double residual = result.delay_exact - 512.0 * pair.sample;
  double phase_exact = line.nco_phase + line.nco_step * residual / 128.0;
  double phase_error = std::fmod(pair.phase - phase_exact, 65536.0);
  if (phase_error >= 32768.0) phase_error -= 65536.0;
  if (phase_error < -32768.0) phase_error += 65536.0;
  result.phase_error = phase_error;
  result.phase_tolerance = line.nco_step * 8.0 / 128.0 + 2.0;
  return result;
}

WeightResult check_weight(const Line& line, const PairInput& pair, int in_aperture, int weight) {
  WeightResult result;
  int slot = 16 * pair.lane + pair.channel;
  int element = line.channel_map[slot & 127];
  double element_x = line.element_x[element];
  double element_z = line.element_z[element];
  Point point = line.point(pair.beam, pair.sample);
  result.dead_expected = line.dead[element];

  // Aperture centre on the array, whose ends carry their fractions
  double center_x = 0.0;
  if (line.array_type == kArrayCurved) {
    center_x = line.beam_origin(pair.beam).x;
  } else {
    double first = line.element(0).x;
    double last = line.element(line.element_last).x;
    center_x = std::clamp(point.x, std::min(first, last), std::max(first, last));
  }

  // Lateral F-number test on the element position with its fraction, with a band at the edge
  double fnumber = line.fnumber;
  double lateral_distance = std::fabs(line.element(element).x - center_x);
  double half_width = 2048.0 * pair.sample;
  double spread = lateral_distance * fnumber;
  bool lateral = line.fnumber == 0 || spread <= half_width;
  bool lateral_edge = line.fnumber != 0 && std::fabs(spread - half_width) <= fnumber * kLateralFine;

  // Directivity test against the element normal
  double normal_x = 0.0;
  double normal_z = 1.0;
  if (line.array_type == kArrayCurved) {
    double norm = length(element_x, element_z + line.curve_radius);
    if (norm > 0.0) {
      normal_x = element_x / norm;
      normal_z = (element_z + line.curve_radius) / norm;
    }
  }
  double receive = length(point.x - element_x, point.z - element_z);
  double margin = (point.x - element_x) * normal_x + (point.z - element_z) * normal_z -
                  line.cos_limit / 65536.0 * receive;
  bool directive = margin >= 0.0;
  bool directive_edge = std::fabs(margin) <= 160.0 + receive / 4096.0;

  result.aperture_expected = lateral && directive;
  result.edge = lateral_edge || directive_edge;

  // Window value at the exact normalized position
  double nu = 0.0;
  double nu_error = 0.0;
  if (line.fnumber != 0 && pair.sample > 0) {
    nu = spread / half_width;
    nu_error = kLateralFine * fnumber / half_width + kNuRelative * nu + kNuAbsolute;
  } else if (line.fnumber != 0) {
    nu_error = 1.0;
  }
  double expected = 32768.0;
  double slope = 0.0;
  if (line.window == kWindowHann) {
    expected = 16384.0 * (1.0 + std::cos(M_PI * std::min(nu, 1.0)));
    slope = M_PI / 2.0;
  } else if (line.window == kWindowTukey && line.tukey_taper != 0) {
    double taper = line.tukey_taper / 256.0;
    double start = 1.0 - taper;
    if (nu > start) {
      double u = std::min((nu - start) / taper, 1.0);
      expected = 16384.0 * (1.0 + std::cos(M_PI * u));
    }
    if (nu + nu_error > start) slope = M_PI / (2.0 * taper);
  }
  result.weight_expected = in_aperture ? expected : 0.0;
  result.weight_tolerance = in_aperture ? kWeightBase + 32768.0 * slope * nu_error : 0.0;
  result.weight_error = weight - result.weight_expected;
  return result;
}

DelaySummary& delay_summary() {
  static DelaySummary summary;
  return summary;
}

double exact_delay(const Line& line, int lane, int channel, int beam, int sample) {
  Point position = line.element(line.channel_map[(16 * lane + channel) & 127]);
  Point point = line.point(beam, sample);
  double first = 0.0;
  double second = 0.0;
  transmit_time(line, point, line.beam_origin(-1), &first, &second);
  return line.t0 + line.sys_offset + first + length(point.x - position.x, point.z - position.z);
}

}  // namespace jbf_checker

// DPI entry points
extern "C" {

int jbf_geometry_line_open(int array_type, int curve_radius, int sys_offset, int element_last, int mode, int origin,
                           int angle, int focus, int tx_angle, int beams, int spacing, int depth, int fire_round,
                           int t0) {
  jbf_checker::Line line;
  line.array_type = array_type;
  line.curve_radius = curve_radius;
  line.sys_offset = sys_offset;
  line.element_last = element_last;
  line.mode = mode;
  line.origin = origin;
  line.angle = angle;
  line.focus = focus;
  line.tx_angle = tx_angle;
  line.beams = beams;
  line.spacing = spacing;
  line.depth = depth;
  line.fire_round = fire_round;
  line.t0 = t0;
  return jbf_checker::line_open(line);
}

void jbf_geometry_line_element(int handle, int index, int element, int x, int z, int dead) {
  jbf_checker::Line* line = jbf_checker::line_get(handle);
  if (line == nullptr || index < 0 || index >= 128) return;
  line->channel_map[index] = element & 127;
  line->element_x[index] = x;
  line->element_z[index] = z;
  line->dead[index] = dead != 0;
}

void jbf_geometry_line_element_fraction(int handle, int index, int x_frac, int z_frac) {
  jbf_checker::Line* line = jbf_checker::line_get(handle);
  if (line == nullptr || index < 0 || index >= 128) return;
  line->element_x_frac[index] = ((x_frac & 63) ^ 32) - 32;
  line->element_z_frac[index] = ((z_frac & 63) ^ 32) - 32;
}

void jbf_geometry_line_apod(int handle, int fnumber, int window, int tukey_taper, int cos_limit) {
  jbf_checker::Line* line = jbf_checker::line_get(handle);
  if (line == nullptr) return;
  line->fnumber = fnumber;
  line->window = window;
  line->tukey_taper = tukey_taper;
  line->cos_limit = cos_limit;
}

void jbf_geometry_line_fraction(int handle, int fraction_bits) {
  jbf_checker::Line* line = jbf_checker::line_get(handle);
  if (line == nullptr) return;
  line->fraction_bits = fraction_bits;
}

void jbf_geometry_line_phase(int handle, int nco_step, int nco_phase) {
  jbf_checker::Line* line = jbf_checker::line_get(handle);
  if (line == nullptr) return;
  line->nco_step = nco_step;
  line->nco_phase = nco_phase;
}

int jbf_geometry_check_delay(int handle, int lane, int channel, int beam, int sample, int window_index, int fraction,
                             int phase, int range, double* delay_exact, double* delay_error, double* phase_error,
                             double* phase_tolerance, double* range_error) {
  const jbf_checker::Line* line = jbf_checker::line_get(handle);
  if (line == nullptr) return 0;
  jbf_checker::PairInput pair{lane, channel, beam, sample, window_index, fraction, phase};
  jbf_checker::DelayResult result = jbf_checker::check_delay(*line, pair);
  *delay_exact = result.delay_exact;
  *delay_error = result.delay_error;
  *phase_error = result.phase_error;
  *phase_tolerance = result.phase_tolerance;
  *range_error = range - result.range_exact;

  // Keep the totals that the tests print
  jbf_checker::DelaySummary& summary = jbf_checker::delay_summary();
  double error = std::fabs(result.delay_error);
  if (!result.in_limits) {
    summary.outside++;
  } else if (sample < jbf_checker::kFirstCheckedSample) {
    summary.near++;
    summary.worst_near = std::max(summary.worst_near, error);
  } else {
    summary.checked++;
    if (error > summary.worst) {
      summary.worst = error;
      summary.worst_beam = beam;
      summary.worst_sample = sample;
      summary.worst_slot = 16 * lane + channel;
    }
  }
  return result.in_limits ? 1 : 0;
}

int jbf_geometry_check_weight(int handle, int lane, int channel, int beam, int sample, int in_aperture, int weight, int* aperture_expected, int* dead_expected, double* weight_expected,
                              double* weight_tolerance) {
  const jbf_checker::Line* line = jbf_checker::line_get(handle);
  if (line == nullptr) return 0;
  jbf_checker::PairInput pair{lane, channel, beam, sample, 0, 0, 0};
  jbf_checker::WeightResult result = jbf_checker::check_weight(*line, pair, in_aperture, weight);
  *aperture_expected = result.aperture_expected ? 1 : 0;
  *dead_expected = result.dead_expected ? 1 : 0;
  *weight_expected = result.weight_expected;
  *weight_tolerance = result.weight_tolerance;
  return result.edge ? 2 : 1;
}

double jbf_geometry_exact_delay(int handle, int lane, int channel, int beam, int sample) {
  const jbf_checker::Line* line = jbf_checker::line_get(handle);
  if (line == nullptr) return 0.0;
  return jbf_checker::exact_delay(*line, lane, channel, beam, sample);
}
}
