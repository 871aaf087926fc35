// Error budgets of use case 1 and of the other scans, model only

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "../model/jbf_stages.h"
#include "tb_budget.h"

namespace tb {

namespace {

const BudgetRow kRows[] = {
    {"Demodulator arithmetic", jbf::kStageDemod},
    {"Ring sample rounding", jbf::kStageRingRound},
    {"Integer delay and phase geometry", jbf::kStageGeometry},
    {"  its delay error shared by the aperture", jbf::kStageSharedDelay},
    {"  its delay error per element", jbf::kStageElementDelay},
    {"Window fraction and 16-bit phase", jbf::kStageFraction},
    {"Geometry, fraction and phase together", jbf::kStageGeometry | jbf::kStageFraction},
    {"Interpolation coefficients", jbf::kStageKernel},
    {"Rotation angle and sine table", jbf::kStageRotation},
    {"Weights and renormalization gain", jbf::kStageWeight},
    {"Interpolated sample width", jbf::kStageSampleRound},
    {"Pair term and renormalization rounding", jbf::kStageAccumulate},
    {"Post filter rounding", jbf::kStagePost},
    {"Output gain rounding", jbf::kStageOutput},
    {"All but delay and rotation",
     jbf::kStageAll & ~(jbf::kStageGeometry | jbf::kStageFraction | jbf::kStageRotation)},
    {"All stages (bit-exact model)", jbf::kStageAll},
};

struct SceneCase {
  const char* name;
  unsigned beams;
  const char* kind;
};

}  // namespace

void test_bmode_budget(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 560));
  unsigned lines = unsigned(args.number("lines", 4));
  std::string only = args.text("scene", "");
  const SceneCase cases[] = {
      {"point, 1 beam", 1, "point"}, {"point, 4 beams", 4, "point"}, {"speckle, 4 beams", 4, "speckle"}};
  std::vector<unsigned> masks;
  for (const BudgetRow& row : kRows) masks.push_back(row.mask);
  std::vector<std::vector<double>> table(std::size(kRows));

  for (const SceneCase& scene_case : cases) {
    if (!only.empty() && std::string(scene_case.kind) != only) continue;
    UseCase use_case;
    use_case.beams = scene_case.beams;
    use_case.lines = lines;
    use_case.depth = depth;
    jbf::Config config = use_case_config(use_case);
    config.fnumber = unsigned(args.number("fnumber", 0x10));
    config.window = jbf::kHann;
    SceneSpec spec;
    spec.kind = scene_case.kind;
    spec.depth_mm = depth * 256.0 / (jbf::kFinePerMetre * 1e-3);
    spec.speckle_dbfs = double(args.number("speckle_dbfs", long(kSpeckleRmsDbfs)));
    std::printf("budget: %s, %u lines, depth %u (%.1f mm), F-number %.2f\n", scene_case.name, lines, depth,
                spec.depth_mm, config.fnumber / 16.0);
    EchoScene scene = env.frontends.scene;
    scene.element_x.assign(128, 0.0);
    scene.element_z.assign(128, 0.0);
    for (int e = 0; e < 128; e++) {
      jbf::Point position = jbf::element_position(config, e);
      scene.element_x[e] = position.x;
      scene.element_z[e] = position.z;
    }
    scene.cycles_per_fine = config.nco_step / 65536.0 / 128.0;
    scene.sigma_fine = 0.6 / scene.cycles_per_fine;
    config.out_wide = args.number("wide", 1) != 0;
    trim_by_band(config, scene, "budget");
    build_scene(scene, config, spec, env.rng);
    std::fflush(stdout);
    config.out_gain = output_gain_for(config, scene);
    std::printf("budget: output gain 0x%04X\n", config.out_gain);
    std::fflush(stdout);

    // Every stage on its own, then all of them against the bit-exact model
    ModelFrame frame(config, scene, env.rng());
    std::vector<jbf::LineResult> results = frame.run(masks);
    std::printf("budget: output peak %.0f LSB in the double-precision model\n", ideal_peak(results));
    std::fflush(stdout);
    for (size_t row = 0; row < std::size(kRows); row++) {
      double worst = 999.0;
      for (const jbf::LineResult& result : results)
        for (const LineSnr& beam : beam_line_snr(result, scene_case.beams, result.mixed_i[row], result.mixed_q[row]))
          worst = std::min(worst, beam.db());
      table[row].push_back(worst);
    }
    uint64_t differ = 0;
    size_t all = std::size(kRows) - 1;
    for (const jbf::LineResult& result : results)
      for (size_t k = 0; k < result.i.size(); k++)
        differ += result.mixed_i[all][k] != result.word_i(k) || result.mixed_q[all][k] != result.word_q(k);
    env.expect(differ == 0, "%llu samples of the all-stage budget path differ from the bit-exact model",
               static_cast<unsigned long long>(differ));
    double exact_worst = 999.0;
    for (const jbf::LineResult& result : results) {
      std::vector<double> i(result.i.size()), q(result.q.size());
      for (size_t k = 0; k < result.i.size(); k++) {
        i[k] = result.word_i(k);
        q[k] = result.word_q(k);
      }
      for (const LineSnr& beam : beam_line_snr(result, scene_case.beams, i, q)) exact_worst = std::min(exact_worst, beam.db());
    }
    std::printf("budget: bit-exact model, worst line %.1f dB\n", exact_worst);
    std::fflush(stdout);
  }

  // Table of the worst line per stage and scene
  std::printf("budget: worst line SNR in dB, one stage bit-exact, the rest in double precision\n");
  std::printf("budget: %-42s", "Stage");
  for (const SceneCase& scene_case : cases)
    if (only.empty() || std::string(scene_case.kind) == only) std::printf(" %18s", scene_case.name);
  std::printf("\n");
  for (size_t row = 0; row < std::size(kRows); row++) {
    std::printf("budget: %-42s", kRows[row].stage);
    for (double value : table[row]) {
      if (value > 200.0)
        std::printf(" %18s", "exact");
      else
        std::printf(" %18.1f", value);
    }
    std::printf("\n");
  }
}

static Registration registration("bmode_budget", test_bmode_budget);

namespace {

constexpr double kFinePerMm = jbf::kFinePerMetre * 1e-3;

// Stages of the scan budgets, the bit-exact model last
const BudgetRow kScanRows[] = {
    {"Demodulator arithmetic", jbf::kStageDemod},
    {"Ring sample rounding", jbf::kStageRingRound},
    {"Window position", jbf::kStagePosition},
    {"Interpolation coefficients and width", jbf::kStageKernel | jbf::kStageSampleRound},
    {"Rotation phase", jbf::kStagePhase},
    {"Rotation table", jbf::kStageRotation},
    {"Weights and renormalization gain", jbf::kStageWeight},
    {"Pair term and renormalization rounding", jbf::kStageAccumulate},
    {"Post filter rounding", jbf::kStagePost},
    {"Output rounding", jbf::kStageOutput},
    {"  delay error shared by the aperture", jbf::kStageSharedDelay},
    {"  delay error per element", jbf::kStageElementDelay},
    {"All stages but the ring rounding", jbf::kStageAll & ~jbf::kStageRingRound},
    {"All stages but the output rounding", jbf::kStageAll & ~jbf::kStageOutput},
    {"All stages (bit-exact model)", jbf::kStageAll},
};

int32_t fine(double mm) { return int32_t(std::lround(mm * kFinePerMm)); }
unsigned focus_units(double mm) { return unsigned(std::lround(mm * kFinePerMm / 8192.0)); }
int quarter_degrees(double degrees) { return int(std::lround(degrees * 4.0)); }

// Probes and scans of the use-case tests, with the same settings
jbf::Config base_probe(double centre_mhz) {
  jbf::Config config;
  config.nco_step = uint16_t(std::lround(centre_mhz * 1e6 / jbf::kRfRate * 65536.0));
  config.fnumber = 0x20;
  config.window = jbf::kHann;
  jbf::Pattern& pattern = config.pattern[0];
  pattern.half_cycle = unsigned(std::lround(600.0 / centre_mhz / 2.0));
  pattern.length = 2;
  pattern.level[0] = 1;
  pattern.level[1] = 2;
  pattern.centroid = pattern.half_cycle;
  config.firing_count = 0;
  return config;
}

jbf::Config linear_probe(double pitch_fine, double centre_mhz) {
  jbf::Config config = base_probe(centre_mhz);
  config.array_type = jbf::kLinear;
  for (int e = 0; e < 128; e++) jbf::place_element(config, e, (e - 63.5) * pitch_fine, 0.0);
  return config;
}

jbf::Config phased_probe(double centre_mhz) {
  jbf::Config config = base_probe(centre_mhz);
  config.array_type = jbf::kPhased;
  config.element_last = 63;
  double pitch = 0.5 * 128.0 * jbf::kRfRate / (centre_mhz * 1e6);
  for (int e = 0; e < 64; e++) jbf::place_element(config, e, (e - 31.5) * pitch, 0.0);
  for (int slot = 0; slot < 128; slot++) config.channel_map[slot] = uint8_t(slot % 64);
  config.fnumber = 0x10;
  return config;
}

jbf::Config curved_probe(double radius_mm, double pitch_mm, double centre_mhz) {
  jbf::Config config = base_probe(centre_mhz);
  config.array_type = jbf::kCurved;
  config.curve_radius = uint32_t(fine(radius_mm));
  double radius = config.curve_radius;
  for (int e = 0; e < 128; e++) {
    double arc = (e - 63.5) * pitch_mm / radius_mm;
    jbf::place_element(config, e, radius * std::sin(arc), radius * std::cos(arc) - radius);
  }
  return config;
}

jbf::ScanEntry scan_entry(unsigned beams, unsigned spacing, unsigned depth, int tx_angle = 0) {
  jbf::ScanEntry scan;
  scan.beams = beams;
  scan.mla_spacing = spacing;
  scan.depth = depth;
  scan.tx_angle = tx_angle;
  return scan;
}

jbf::FiringEntry firing_entry(unsigned mode, unsigned scan_index, int origin, int angle, unsigned focus) {
  jbf::FiringEntry entry;
  entry.mode = mode;
  entry.scan_index = scan_index;
  entry.origin = origin;
  entry.angle = angle;
  entry.focus = focus;
  return entry;
}

void add_polar_points(std::vector<Scatterer>& scatterers, double origin_mm, const std::vector<double>& degrees,
                      const std::vector<double>& ranges_mm, unsigned depth) {
  double deepest = depth * 256.0 / kFinePerMm;
  for (double angle : degrees)
    for (double range : ranges_mm) {
      if (range > deepest - 2.0) continue;
      double radians = angle * M_PI / 180.0;
      scatterers.push_back(
          {(origin_mm + range * std::sin(radians)) * kFinePerMm, range * std::cos(radians) * kFinePerMm, 1.0});
    }
}

struct ScanScene {
  jbf::Config imaging;
  jbf::Config probe;
  std::vector<Scatterer> scatterers;
  double echo_scale = 1.0;
  double gain_peak = 8000.0;
  double tone = 0.0;
};

bool make_scan(const std::string& name, const Args& args, ScanScene* scan) {
  jbf::Config& config = scan->imaging;
  if (name == "sector") {
    unsigned depth = unsigned(args.number("depth", 400));
    scan->probe = phased_probe(2.5);
    config = scan->probe;
    config.scan[0] = scan_entry(4, 32, depth);
    for (double degrees : {-45.0, 0.0, 45.0})
      config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, quarter_degrees(degrees), focus_units(21.0)));
    add_polar_points(scan->scatterers, 0.0, {-45.0, 0.0, 45.0}, {12.0, 25.0, 60.0, 120.0, 200.0, 280.0}, depth);
  } else if (name == "curved") {
    unsigned depth = unsigned(args.number("depth", 300));
    scan->probe = curved_probe(60.0, 0.45, 3.5);
    config = scan->probe;
    config.cos_limit = 0x8000;
    config.tx_aperture = uint32_t(fine(10.0));
    config.scan[0] = scan_entry(4, 16, depth);
    for (int origin : {-96, 0, 96})
      config.firing.push_back(firing_entry(jbf::kFocused, 0, origin, 0, focus_units(25.0)));
    double radius_mm = config.curve_radius / kFinePerMm;
    for (double arc : {-12.0, 0.0, 12.0})
      for (double range : {10.0, 20.0, 28.0, 60.0}) {
        if (range > depth * 256.0 / kFinePerMm - 2.0) continue;
        double radians = arc * M_PI / 180.0;
        scan->scatterers.push_back({(radius_mm + range) * std::sin(radians) * kFinePerMm,
                                    ((radius_mm + range) * std::cos(radians) - radius_mm) * kFinePerMm, 1.0});
      }
  } else if (name == "plane") {
    unsigned depth = unsigned(args.number("depth", 128));
    unsigned angles = unsigned(args.number("angles", 6));
    scan->probe = linear_probe(0.3 * kFinePerMm, 5.0);
    config = scan->probe;
    for (unsigned f = 0; f < angles; f++) {
      double degrees = angles == 1 ? 0.0 : -15.0 + 30.0 * f / (angles - 1);
      config.scan[f] = scan_entry(4, 32, depth, quarter_degrees(degrees));
      config.firing.push_back(firing_entry(jbf::kPlane, f, 0, quarter_degrees(degrees), 0));
    }
    add_polar_points(scan->scatterers, 0.0, {-5.0, 0.0, 5.0}, {6.0, 8.0, 20.0, 40.0}, depth);
    scan->echo_scale = 8.0;
    scan->gain_peak = 16000.0;
  } else if (name == "diverging") {
    unsigned depth = unsigned(args.number("depth", 200));
    unsigned angles = unsigned(args.number("angles", 6));
    scan->probe = phased_probe(2.5);
    config = scan->probe;
    for (unsigned f = 0; f < angles; f++) {
      double degrees = angles == 1 ? 0.0 : -45.0 + 90.0 * f / (angles - 1);
      config.scan[f] = scan_entry(4, 64, depth, quarter_degrees(degrees));
      config.firing.push_back(firing_entry(jbf::kDiverging, f, 0, quarter_degrees(degrees), focus_units(10.0)));
    }
    add_polar_points(scan->scatterers, 0.0, {-30.0, 0.0, 30.0}, {13.0, 15.0, 40.0, 90.0}, depth);
    scan->echo_scale = 8.0;
    scan->gain_peak = 16000.0;
  } else if (name == "wide_mla") {
    unsigned depth = unsigned(args.number("depth", 1300));
    scan->probe = phased_probe(2.5);
    config = scan->probe;
    config.scan[0] = scan_entry(4, 255, depth);
    config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, 0, focus_units(100.0)));
    add_polar_points(scan->scatterers, 0.0, {-6.0, 0.0, 6.0, 24.0, 30.0, 36.0},
                     {15.0, 60.0, 95.0, 105.0, 140.0, 160.0, 250.0}, depth);
  } else if (name == "aperture_entry") {
    unsigned depth = unsigned(args.number("depth", 256));
    scan->probe = linear_probe(0.3 * kFinePerMm, 5.0);
    config = scan->probe;
    config.fnumber = 0x18;
    config.dead[66] = true;
    config.tx_aperture = uint32_t(fine(4.0));
    config.scan[0] = scan_entry(2, 64, depth);
    config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, 0, focus_units(12.0)));
    config.firing.push_back(firing_entry(jbf::kFocused, 0, 16, quarter_degrees(10.0), focus_units(12.0)));
    scan->tone = double(args.number("tone", 600));
    add_polar_points(scan->scatterers, 0.0, {0.0, 5.0}, {6.0, 12.0, 18.0}, depth);
  } else {
    return false;
  }
  config.firing_count = unsigned(config.firing.size());
  return true;
}

EchoScene probe_scene(const jbf::Config& probe) {
  EchoScene scene;
  scene.element_x.assign(128, 0.0);
  scene.element_z.assign(128, 0.0);
  for (int e = 0; e < 128; e++) {
    jbf::Point position = jbf::element_position(probe, e);
    scene.element_x[e] = position.x;
    scene.element_z[e] = position.z;
  }
  scene.cycles_per_fine = probe.nco_step / 65536.0 / 128.0;
  scene.sigma_fine = 0.6 / scene.cycles_per_fine;
  scene.amplitude_scale = 6000;
  return scene;
}

// Output gain as the use-case tests set it, from the peak of the calibration shot at unit gain
uint16_t calibrated_gain(const ScanScene& scan, uint64_t seed) {
  jbf::Config shot = scan.probe;
  shot.read_lag = 0;
  shot.tx_aperture = 0;
  shot.dead.fill(false);
  shot.fnumber = 0x20;
  shot.window = jbf::kHann;
  shot.cos_limit = 0;
  shot.scan = {};
  shot.scan[0] = scan_entry(1, 0, 256);
  shot.firing.assign(1, firing_entry(jbf::kFocused, 0, 0, 0, focus_units(15.0)));
  shot.firing_count = 1;
  shot.out_gain = 0x0100;
  EchoScene scene = probe_scene(shot);
  trim_by_band(shot, scene, "budget: calibration shot");
  scene.scatterers = {{0.0, shot.firing[0].focus * 8192.0, 1.0}};
  ModelFrame frame(shot, scene, seed);
  double peak = 0.0;
  for (const jbf::LineResult& result : frame.run({}))
    for (size_t k = 0; k < result.i.size(); k++) peak = std::max(peak, std::hypot(double(result.i[k]), double(result.q[k])));
  return uint16_t(std::clamp(std::lround(256.0 * scan.gain_peak / std::max(1.0, peak)), 1L, 0xFFFFL));
}

// Delay error shared by the aperture, and what the rounding of point and element leaves of it
struct SharedDelay {
  double total = 0.0;      // mean square, fine units squared
  double rounding = 0.0;   // rounding of point and element left after kappa, aperture mean
  double unrounded = 0.0;  // the same without kappa
  double per_pair = 0.0;   // rounding left after kappa, every weighted pair
  double mean = 0.0;
  uint64_t samples = 0;
  uint64_t pairs = 0;
};

SharedDelay shared_delay(const jbf::Config& config) {
  SharedDelay out;
  jbf::ApodTerms terms = jbf::apod_terms(config);
  for (unsigned f = 0; f < config.firing_count; f++) {
    jbf::Line line;
    line.firing = config.firing[f];
    line.scan = config.scan[line.firing.scan_index];
    jbf::TxPlan plan = jbf::transmit_plan(config, line);
    jbf::LineGeometry geometry(config, line, plan.t0, 0);
    unsigned beams = std::min(line.scan.beams, 4u);
    size_t samples = jbf::run_length(line.scan.depth, config.decim_log2);
    for (unsigned n = 0; n < samples; n++) {
      geometry.step(n);
      for (unsigned b = 0; b < beams; b++) {
        const jbf::BeamPoint& point = geometry.beam(b);
        double px = double(point.x) + double(point.error_x) / 16384.0;
        double pz = double(point.z) + double(point.error_z) / 16384.0;
        double sum = 0.0, error = 0.0, left = 0.0, plain = 0.0;
        for (int slot = 0; slot < 128; slot++) {
          const jbf::PairGeometry& pair = geometry.pair(b, slot);
          int element = config.channel_map[slot] & 127;
          jbf::ApodResult apod = jbf::apodize(config, terms, element, n, pair.range, point.x, point.z,
                                              point.center_x64, point.ideal_center_x);
          if (!apod.in_aperture || apod.dead || apod.ideal_weight <= 0.0) continue;

          // Range from the rounded point to the whole-unit element against the programmed geometry
          jbf::Point programmed = jbf::programmed_position(config, element);
          double rounded = std::hypot(double(point.x - config.element_x[element]),
                                      double(point.z - config.element_z[element]));
          double exact = std::hypot(px - programmed.x, pz - programmed.z);
          double residual = rounded + double(pair.kappa) / 256.0 - exact;
          sum += apod.ideal_weight;
          error += apod.ideal_weight * 512.0 * (pair.reference_position - pair.ideal_position);
          left += apod.ideal_weight * residual;
          plain += apod.ideal_weight * (rounded - exact);
          out.per_pair += residual * residual;
          out.pairs++;
        }
        if (sum <= 0.0) continue;
        error /= sum;
        left /= sum;
        plain /= sum;
        out.total += error * error;
        out.mean += error;
        out.rounding += left * left;
        out.unrounded += plain * plain;
        out.samples++;
      }
    }
  }
  if (out.samples) {
    out.total /= double(out.samples);
    out.mean /= double(out.samples);
    out.rounding /= double(out.samples);
    out.unrounded /= double(out.samples);
  }
  if (out.pairs) out.per_pair /= double(out.pairs);
  return out;
}

}  // namespace

void test_scan_budget(Env& env, const Args& args) {
  std::string name = args.text("scan", "sector");
  ScanScene scan;
  env.expect(make_scan(name, args, &scan), "unknown scan %s", name.c_str());
  if (env.failures) return;
  std::vector<BudgetRow> rows(std::begin(kScanRows), std::end(kScanRows));
  const char* columns[] = {"point", "speckle", "test"};

  // Shared delay error over every beam sample, against the rounding of point and element alone
  SharedDelay shared = shared_delay(scan.imaging);
  std::printf("budget: %s, delay error shared by the aperture over %llu beam samples: mean %+.3f, rms %.3f fine "
              "units; rounding of point and element left by kappa %.4f rms (%.3f rms without kappa), %.4f rms "
              "per pair over %llu pairs\n",
              name.c_str(), static_cast<unsigned long long>(shared.samples), shared.mean, std::sqrt(shared.total),
              std::sqrt(shared.rounding), std::sqrt(shared.unrounded), std::sqrt(shared.per_pair),
              static_cast<unsigned long long>(shared.pairs));
  std::fflush(stdout);
  env.expect(args.number("shared_only", 0) == 0, "shared delay only: the 70 dB figure is not checked");
  if (args.number("shared_only", 0) != 0) return;
  std::vector<BudgetResult> results;

  std::string only = args.text("scene", "");
  for (const char* column : columns) {
    if (!only.empty() && only != column) continue;
    jbf::Config config = scan.imaging;
    EchoScene scene = probe_scene(config);
    config.out_wide = args.number("wide", 1) != 0;
    trim_by_band(config, scene, "budget: " + name);
    double tone = 0.0;
    std::string kind = column;
    if (kind == "test") {
      // The use-case test's own reflectors, echo level, tone and output gain
      scene.scatterers = scan.scatterers;
      scene.amplitude_scale *= scan.echo_scale;
      config.out_gain = calibrated_gain(scan, env.rng());
      tone = scan.tone;
    } else {
      // Echoes at the levels of the accuracy figure, strongest output at -1 dBFS
      build_beam_scene(scene, config, kind, env.rng);
      config.out_gain = output_gain_for(config, scene);
    }
    std::printf("budget: %s, %s scene, %u firings, array type %u, output gain 0x%04X, tone %.0f LSB\n", name.c_str(),
                column, config.firing_count, config.array_type, config.out_gain, tone);
    std::fflush(stdout);
    results.push_back(measure_budget(config, scene, rows, env.rng(), tone));
    const BudgetResult& result = results.back();
    std::printf("budget: %s, %s scene, bit-exact model %.1f dB on the worst line (%s), %.1f dB over the frame, "
                "output peak %.0f (double precision %.0f)%s%s\n",
                name.c_str(), column, result.exact_worst, result.exact_where.c_str(), result.exact_frame,
                result.exact_peak, result.ideal_peak, result.saturated ? ", saturated" : "",
                result.out_of_window ? ", weighted pairs out of window" : "");
    std::fflush(stdout);
    env.expect(result.differ == 0, "%s scene: %llu samples of the all-stage budget path differ from the bit-exact model",
               column, static_cast<unsigned long long>(result.differ));
  }

  // Worst line of the point and speckle scenes, whole frame of the test's own scene
  std::printf("budget: %s, SNR in dB, one stage bit-exact, the rest in double precision\n", name.c_str());
  std::printf("budget: %-42s %12s %12s %12s\n", "Stage", "points", "speckle", "test frame");
  for (size_t row = 0; row < rows.size(); row++) {
    std::printf("budget: %-42s", rows[row].stage);
    for (size_t column = 0; column < results.size(); column++) {
      double value = column < 2 ? results[column].worst[row] : results[column].frame[row];
      if (value > 200.0)
        std::printf(" %12s", "exact");
      else
        std::printf(" %12.1f", value);
    }
    std::printf("\n");
  }
  // A run of one scene is a diagnostic and checks no figure
  env.expect(only.empty(), "scene %s alone: the 70 dB figure is not checked", only.c_str());
  if (!only.empty()) return;
  for (size_t column = 0; column < 2; column++)
    env.expect(results[column].exact_worst >= 70.0, "%s, %s scene: bit-exact model %.1f dB on %s, below 70 dB",
               name.c_str(), columns[column], results[column].exact_worst, results[column].exact_where.c_str());
}

static Registration scan_registration("scan_budget", test_scan_budget);

}  // namespace tb
