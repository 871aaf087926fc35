// Read-lag sweep against exact geometry

#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <limits>
#include <memory>
#include <random>
#include <string>

#include "../../model/jbf_stages.h"
#include "lag_bound.h"

namespace {

using jbf::Config;
using jbf::Line;

constexpr double kFinePerMm = jbf::kFinePerMetre * 1e-3;
constexpr int kDemodDelayFine = 4480;
constexpr int kMaxDepth = 3653;

// The bound is taken on origins and points rounded to whole fine units, so an exact excess may
// pass it by the rounding of one distance. The read lag rounds up to whole rounds on top of it.
constexpr double kRoundingTolerance = 1.5;

struct Vector {
  double x;
  double z;
};

double radians(double angle_128ths) { return angle_128ths / 128.0 * M_PI / 180.0; }
Vector direction(double angle_128ths) { return {std::sin(radians(angle_128ths)), std::cos(radians(angle_128ths))}; }
double length(Vector v) { return std::sqrt(v.x * v.x + v.z * v.z); }

// Excess of every pair that can carry weight, from the exact geometry
struct Truth {
  double largest = -std::numeric_limits<double>::infinity();
  double smallest = std::numeric_limits<double>::infinity();
  uint64_t weighted = 0;
  uint64_t late = 0;   // pairs with a tap past the newest index the ring holds
  uint64_t early = 0;  // pairs with a tap older than the oldest index the ring holds
  double late_rounds = -1e9;   // latest tap beyond the newest held index
  double early_rounds = -1e9;  // earliest tap before the oldest held index
};

// Exact line geometry of Geometry, Beam points and Transmit time, in doubles
struct ExactLine {
  unsigned beams = 1;
  Vector origin{};
  Vector source{};
  Vector firing{};
  double focus = 0.0;
  unsigned mode = jbf::kFocused;
  Vector beam_origin[4]{};
  Vector beam_step[4]{};

  ExactLine(const Config& config, const Line& line) {
    beams = std::min(line.scan.beams, 4u);
    int o = line.firing.origin;
    int a = line.firing.angle;
    int sp = int(line.scan.mla_spacing);
    double rc = config.curve_radius;
    mode = line.firing.mode;
    for (unsigned b = 0; b < beams; b++) {
      int m = 2 * int(b) - (int(beams) - 1);
      double theta = 32.0 * a;
      if (config.array_type == jbf::kPhased) theta += m * sp;
      if (config.array_type == jbf::kCurved) theta += 16.0 * o + m * sp;
      if (config.array_type == jbf::kCurved) {
        Vector arc = direction(16.0 * o + m * sp);
        beam_origin[b] = {rc * arc.x, rc * arc.z - rc};
      } else if (config.array_type == jbf::kPhased) {
        beam_origin[b] = {256.0 * o, 0.0};
      } else {
        beam_origin[b] = {256.0 * o + 8.0 * m * sp, 0.0};
      }
      Vector d = direction(theta);
      beam_step[b] = {256.0 * d.x, 256.0 * d.z};
    }
    if (config.array_type == jbf::kCurved) {
      Vector arc = direction(16.0 * o);
      origin = {rc * arc.x, rc * arc.z - rc};
    } else {
      origin = {256.0 * o, 0.0};
    }
    double beta = 32.0 * line.scan.tx_angle;
    if (mode == jbf::kFocused) beta = config.array_type == jbf::kCurved ? 16.0 * o + 32.0 * a : 32.0 * a;
    firing = direction(beta);
    focus = 8192.0 * line.firing.focus;
    double sigma = mode == jbf::kDiverging ? -1.0 : 1.0;
    source = {origin.x + sigma * focus * firing.x, origin.z + sigma * focus * firing.z};
  }

  // Transmit time from the receive time zero, fine units
  double transmit(Vector p) const {
    if (mode == jbf::kPlane) return (p.x - origin.x) * firing.x + (p.z - origin.z) * firing.z;
    double to_source = length({p.x - source.x, p.z - source.z});
    if (mode == jbf::kDiverging) return to_source - focus;
    double along = (p.x - origin.x) * firing.x + (p.z - origin.z) * firing.z;
    return along < focus ? focus - to_source : focus + to_source;
  }
};

// Walk every output sample, beam and slot of a line. A pair can carry weight when its element
// passes the F-number and directivity tests of Apodization, taken exactly and widened so that no
// pair the integer tests admit is missed. The integer directivity test of a linear or phased array
// admits a pair only if P_z - z_e >= gamma (R - 64) on the rounded point and the floor root, so the
// exact point and range get 2 units more on R and 2 below. On a curved array the normals are
// rounded as well, and every pair the F-number admits counts.
Truth exact_truth(const Config& config, const Line& line, int64_t t0, unsigned read_lag) {
  Truth truth;
  ExactLine exact(config, line);
  unsigned samples = unsigned(jbf::run_length(line.scan.depth, config.decim_log2));
  double low = std::min(config.element_x[0], config.element_x[config.element_last & 127]);
  double high = std::max(config.element_x[0], config.element_x[config.element_last & 127]);
  bool curved = config.array_type == jbf::kCurved;
  double fnumber = config.fnumber;
  double directivity = double(config.cos_limit >> 2) / 16384.0;
  double offset = double(t0) + double(config.sys_offset) + kDemodDelayFine;

  // Element positions, once per line
  Vector element[128];
  for (int e = 0; e < 128; e++) element[e] = {double(config.element_x[e]), double(config.element_z[e])};

  for (unsigned n = 0; n < samples; n++) {
    double s = 256.0 * n;
    int64_t newest = int64_t(read_lag) + n - 2;
    int64_t oldest = int64_t(read_lag) + n - 255;
    for (unsigned b = 0; b < exact.beams; b++) {
      Vector p{exact.beam_origin[b].x + n * exact.beam_step[b].x, exact.beam_origin[b].z + n * exact.beam_step[b].z};
      double transmit = exact.transmit(p) - s;
      double centre = config.array_type == jbf::kCurved ? exact.beam_origin[b].x : std::clamp(p.x, low, high);
      for (int slot = 0; slot < 128; slot++) {
        int e = config.channel_map[slot] & 127;
        Vector d{p.x - element[e].x, p.z - element[e].z};
        double range = std::sqrt(d.x * d.x + d.z * d.z);
        if (std::fabs(element[e].x - centre) * fnumber > 2048.0 * n + 2.0 * fnumber) continue;
        if (!curved && d.z < directivity * (range - 66.0) - 2.0) continue;
        double excess = transmit + range - s;
        truth.weighted++;
        truth.largest = std::max(truth.largest, excess);
        truth.smallest = std::min(truth.smallest, excess);

        // Taps of the pair against the indices the ring holds in its read round
        double position = (offset + s + s + excess - 128.0 * (slot % 4)) / 512.0;
        int64_t first = int64_t(std::floor(position)) - 1;
        int64_t last = first + 3;
        if (last < 0) continue;
        double beyond = double(last - newest);
        double before = first < 0 ? -1e9 : double(oldest - first);
        truth.late_rounds = std::max(truth.late_rounds, beyond);
        truth.early_rounds = std::max(truth.early_rounds, before);
        if (beyond > 0) truth.late++;
        if (before > 0) truth.early++;
      }
    }
  }
  return truth;
}

// Random legal lines of one array family
class LineMaker {
 public:
  LineMaker(uint64_t seed, int family) : rng_(seed), family_(family) {}

  void make(Config& config, Line& line) {
    config = Config();
    int type = family_ >= 0 ? family_ : int(rng_() % 3);
    config.array_type = unsigned(type);
    unsigned count = 2 + unsigned(rng_() % 127);
    if (rng_() % 4 == 0) count = 128;
    config.element_last = count - 1;
    for (int slot = 0; slot < 128; slot++) config.channel_map[slot] = uint8_t(slot % count);

    // Element positions on a line or an arc, centred on x = 0
    if (type == jbf::kCurved) {
      double radius_mm = uniform(20.0, 80.0);
      double pitch_mm = uniform(0.15, 0.6);
      double span = (count - 1) * pitch_mm / radius_mm;
      if (span > 2.1) pitch_mm *= 2.1 / span;
      config.curve_radius = uint32_t(std::lround(radius_mm * kFinePerMm));
      double radius = config.curve_radius;
      for (unsigned e = 0; e < count; e++) {
        double arc = (e - (count - 1) / 2.0) * pitch_mm / radius_mm;
        config.element_x[e] = int32_t(std::lround(radius * std::sin(arc)));
        config.element_z[e] = int32_t(std::lround(radius * std::cos(arc) - radius));
      }
    } else {
      double pitch_mm = type == jbf::kPhased ? uniform(0.077, 0.77) : uniform(0.1, 0.6);
      for (unsigned e = 0; e < count; e++)
        config.element_x[e] = int32_t(std::lround((e - (count - 1) / 2.0) * pitch_mm * kFinePerMm));
    }

    // Receive settings over their whole ranges
    config.fnumber = unsigned(rng_() % 256);
    if (rng_() % 8 == 0) config.fnumber = 0;
    config.cos_limit = uint16_t(rng_() % 65536);
    if (rng_() % 4 == 0) config.cos_limit = 0;
    config.window = unsigned(rng_() % 3);
    config.decim_log2 = unsigned(rng_() % 4);
    config.sys_offset = uint32_t(rng_() % 2048);
    config.read_lag = 0;

    // Line: origin anywhere on the array, the ends included, steering to +-45 degrees
    line = Line();
    line.firing.mode = unsigned(rng_() % 3);
    int pick = int(rng_() % 8);
    if (type == jbf::kCurved) {
      double first = std::atan2(double(config.element_x[0]), double(config.element_z[0]) + config.curve_radius);
      int end = int(std::floor(std::fabs(first) * 180.0 / M_PI * 8.0));
      line.firing.origin = pick == 0 ? -end : pick == 1 ? end : int(uniform(-end, end));
    } else {
      int end = int(std::floor(std::fabs(double(config.element_x[0])) / 256.0));
      line.firing.origin = pick == 0 ? -end : pick == 1 ? end : int(uniform(-end, end));
      if (type == jbf::kPhased && pick >= 4) line.firing.origin = 0;
    }
    line.firing.angle = int(uniform(-180.0, 180.0));
    if (rng_() % 8 == 0) line.firing.angle = rng_() % 2 ? 180 : -180;
    line.firing.focus = unsigned(rng_() % 128);
    if (line.firing.mode == jbf::kFocused && line.firing.focus == 0) line.firing.focus = 1;
    line.scan.beams = 1 + unsigned(rng_() % 4);
    line.scan.mla_spacing = unsigned(rng_() % 256);
    if (rng_() % 4 == 0) line.scan.mla_spacing = 255;
    line.scan.tx_angle = int(uniform(-180.0, 180.0));
    unsigned depth = 1 + unsigned(rng_() % kMaxDepth);
    if (rng_() % 4 == 0) depth = kMaxDepth;
    line.scan.depth = depth;
  }

 private:
  double uniform(double low, double high) { return std::uniform_real_distribution<double>(low, high)(rng_); }
  std::mt19937_64 rng_;
  int family_;
};

struct Tally {
  uint64_t lines = 0;
  uint64_t unfit = 0;
  uint64_t unfit_losing = 0;  // reported lines whose exact delays do leave the ring
  uint64_t keeping = 0;       // lines that lose no weighted pair at their own read lag
  uint64_t unfit_keeping = 0; // of those, lines still reported
  uint64_t clipped = 0;       // lines whose lag before the clip is past 4,095
  uint64_t clipped_losing = 0;
  uint64_t at_limit_fitting = 0;  // fitting lines whose lag before the clip is exactly 4,095
  uint64_t failures = 0;
  uint64_t pairs = 0;
  double worst_high = std::numeric_limits<double>::infinity();  // bound less the largest excess
  double worst_low = std::numeric_limits<double>::infinity();   // smallest excess less its bound
  double tightest_late = -1e9;                                    // latest tap past the newest, fitting lines
};

void fail(Tally& tally, const char* what, unsigned index, const Config& config, const Line& line) {
  tally.failures++;
  if (tally.failures > 10) return;
  std::printf("  line %u: %s (array %u, elements %u, origin %d, angle %d, mode %u, focus %u, beams %u, spacing %u, "
              "tx angle %d, depth %u, F 0x%02X, cos 0x%04X)\n",
              index, what, config.array_type, config.element_last + 1, line.firing.origin, line.firing.angle,
              line.firing.mode, line.firing.focus, line.scan.beams, line.scan.mla_spacing, line.scan.tx_angle,
              line.scan.depth, config.fnumber, config.cos_limit);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::string test = "lag_sweep";
  const char* arg = context->commandArgsPlusMatch("test=");
  if (arg && *arg) test = std::string(arg).substr(6);
  auto number = [&](const char* name, long fallback) {
    std::string key = std::string(name) + "=";
    const char* match = context->commandArgsPlusMatch(key.c_str());
    return match && *match ? std::strtol(match + key.size() + 1, nullptr, 0) : fallback;
  };
  uint64_t seed = uint64_t(number("seed", 1));
  unsigned lines = unsigned(number("lines", 2500));
  int family = int(number("array", -1));
  bool near_limit = number("near_limit", 0) != 0;
  std::mt19937_64 offset_rng(seed ^ 0x5EED);
  std::printf("%s: seed %llu, %u lines, array family %d\n", test.c_str(), static_cast<unsigned long long>(seed),
              lines, family);

  LineMaker maker(seed, family);
  Tally tally;
  Config config;
  Line line;
  for (unsigned index = 0; index < lines; index++) {
    maker.make(config, line);
    int64_t t0 = jbf::transmit_plan(config, line).t0;

    // Move SYS_OFFSET so that the lag before the clip lands within six rounds of 4,095
    int64_t unclipped = -1;
    if (near_limit) {
      config.sys_offset = 0;
      lag::SpecBound probe = lag::spec_bound(config, line, t0);
      int64_t rounds = 4091 - 6 + int64_t(offset_rng() % 13);
      int64_t offset = rounds * 512 - (t0 + probe.largest + kDemodDelayFine + 511) + int64_t(offset_rng() % 512);
      if (offset < 0 || offset >= (int64_t{1} << 24)) {
        fail(tally, "no SYS_OFFSET puts the lag near its limit", index, config, line);
        continue;
      }
      config.sys_offset = uint32_t(offset);
      unclipped = rounds + 4;
    }
    lag::SpecBound bound = lag::spec_bound(config, line, t0);
    jbf::LineGeometry geometry(config, line, t0, 0);
    Truth truth = exact_truth(config, line, t0, bound.read_lag);
    tally.lines++;
    tally.pairs += truth.weighted;

    // Model against the text
    if (geometry.read_lag() != bound.read_lag) fail(tally, "the model's read lag differs from the text's", index, config, line);
    if (geometry.unfit() == bound.fits) fail(tally, "the model's lag-range report differs from the text's", index, config, line);
    if (!bound.fits) tally.unfit++;
    bool losing = truth.late || truth.early;
    if (!losing) tally.keeping++;
    if (!losing && !bound.fits) tally.unfit_keeping++;
    if (unclipped > 4095) {
      tally.clipped++;
      tally.clipped_losing += truth.late || truth.early;
      if (bound.fits) fail(tally, "a line whose lag was clipped counts as fitting", index, config, line);
    }
    if (unclipped == 4095 && bound.fits) tally.at_limit_fitting++;
    if (truth.weighted == 0) continue;

    // Bound against the truth
    double high = double(bound.largest) - truth.largest;
    double low = truth.smallest - double(bound.smallest);
    tally.worst_high = std::min(tally.worst_high, high);
    tally.worst_low = std::min(tally.worst_low, low);
    if (high < -kRoundingTolerance) fail(tally, "a weighted pair's excess is above the largest-excess bound", index, config, line);
    if (low < -kRoundingTolerance) fail(tally, "a weighted pair's excess is below the smallest-excess bound", index, config, line);
    if (!bound.fits && (truth.late || truth.early)) tally.unfit_losing++;
    if (bound.fits) {
      tally.tightest_late = std::max(tally.tightest_late, truth.late_rounds);
      if (truth.late) fail(tally, "a line that fits has weighted taps past the newest index", index, config, line);
      if (truth.early) fail(tally, "a line that fits has weighted taps older than the ring holds", index, config, line);
    }
    if ((index + 1) % 500 == 0)
      std::printf("%s: %u lines, %llu unfit, %llu failures, worst margin %.1f above and %.1f below, fine units\n",
                  test.c_str(), index + 1, static_cast<unsigned long long>(tally.unfit),
                  static_cast<unsigned long long>(tally.failures), tally.worst_high, tally.worst_low);
  }

  std::printf("%s: %llu lines, %llu weighted pairs, %llu lines reported unfit, %llu of them losing pairs\n",
              test.c_str(), static_cast<unsigned long long>(tally.lines), static_cast<unsigned long long>(tally.pairs),
              static_cast<unsigned long long>(tally.unfit), static_cast<unsigned long long>(tally.unfit_losing));
  std::printf("%s: worst margin of the largest-excess bound %.2f fine units, of the smallest-excess bound %.2f fine "
              "units; latest tap of a fitting line %+.0f rounds from the newest held index\n",
              test.c_str(), tally.worst_high, tally.worst_low, tally.tightest_late);
  double keeping_share = tally.keeping ? 100.0 * double(tally.unfit_keeping) / double(tally.keeping) : 0.0;
  std::printf("%s: %llu lines lose no pair, %llu of them still reported (%.2f%%)\n", test.c_str(),
              static_cast<unsigned long long>(tally.keeping), static_cast<unsigned long long>(tally.unfit_keeping),
              keeping_share);
  if (near_limit) {
    std::printf("%s: %llu lines with the lag clipped at 4,095, %llu of them losing pairs; %llu fitting lines with a "
                "lag of exactly 4,095\n",
                test.c_str(), static_cast<unsigned long long>(tally.clipped),
                static_cast<unsigned long long>(tally.clipped_losing),
                static_cast<unsigned long long>(tally.at_limit_fitting));
    if (tally.clipped_losing == 0) fail(tally, "no clipped line loses pairs", lines, config, line);
    if (tally.at_limit_fitting == 0) fail(tally, "no fitting line at a lag of 4,095", lines, config, line);
  }
  bool ok = tally.failures == 0 && tally.lines == lines && tally.pairs > 0;
  if (!ok) {
    std::printf("FAIL %s: %llu checks failed\n", test.c_str(), static_cast<unsigned long long>(tally.failures));
    return 1;
  }
  std::printf("PASS %s\n", test.c_str());
  return 0;
}
