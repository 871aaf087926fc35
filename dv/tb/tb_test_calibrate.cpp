// SYS_OFFSET calibration on steered lines

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_budget.h"

namespace tb {

namespace {

constexpr double kFinePerMm = jbf::kFinePerMetre * 1e-3;

// The linear probe of use case 1 at 5 MHz, or a 64-element phased array at 2.5 MHz with each element on two slots
jbf::Config calibration_probe(const std::string& array) {
  UseCase use_case;
  use_case.beams = 1;
  use_case.lines = 1;
  use_case.depth = 256;
  use_case.centre_mhz = array == "phased" ? 2.5 : 5.0;
  jbf::Config config = use_case_config(use_case);
  config.tx_aperture = 0;
  if (array == "phased") {
    config.array_type = jbf::kPhased;
    config.element_last = 63;
    double pitch = 0.5 * 128.0 * jbf::kRfRate / (use_case.centre_mhz * 1e6);
    for (int e = 0; e < 128; e++) jbf::place_element(config, e, e < 64 ? (e - 31.5) * pitch : 0.0, 0.0);
    for (int slot = 0; slot < 128; slot++) config.channel_map[slot] = uint8_t(slot % 64);
  }
  return config;
}

// Shot of the procedure: one beam at the angle, focus about 15.8 mm, reflector at the focus
jbf::Config calibration_shot(const jbf::Config& probe, int quarter_degrees, unsigned focus) {
  jbf::Config shot = probe;
  shot.firing.assign(1, jbf::FiringEntry{});
  shot.firing[0].mode = jbf::kFocused;
  shot.firing[0].angle = quarter_degrees;
  shot.firing[0].focus = focus;
  shot.firing_count = 1;
  shot.scan[0].beams = 1;
  shot.scan[0].depth = 256;
  shot.scan[0].pri = longest_line(shot) + 2;
  return shot;
}

Scatterer focus_reflector(const jbf::Config& shot) {
  double range = shot.firing[0].focus * 64.0 * 128.0;
  double radians = shot.firing[0].angle / 4.0 * M_PI / 180.0;
  return {range * std::sin(radians), range * std::cos(radians), 1.0};
}

// Peak of a magnitude sequence, refined by a parabola through its neighbours
double parabola_peak(const std::vector<double>& magnitude) {
  size_t best = 0;
  for (size_t k = 0; k < magnitude.size(); k++)
    if (magnitude[k] > magnitude[best]) best = k;
  if (best == 0 || best + 1 >= magnitude.size()) return double(best);
  double left = magnitude[best - 1], centre = magnitude[best], right = magnitude[best + 1];
  return best + 0.5 * (left - right) / (left - 2 * centre + right);
}

// Power centroid of the 13 samples around the largest, as the bench's calibration takes it
double power_centroid(const std::vector<double>& magnitude) {
  size_t best = 0;
  for (size_t k = 0; k < magnitude.size(); k++)
    if (magnitude[k] > magnitude[best]) best = k;
  double sum = 0.0, moment = 0.0;
  for (size_t k = best >= 6 ? best - 6 : 0; k <= best + 6 && k < magnitude.size(); k++) {
    sum += magnitude[k] * magnitude[k];
    moment += double(k) * magnitude[k] * magnitude[k];
  }
  return sum > 0.0 ? moment / sum : double(best);
}

// Peak of the bit-exact and double-precision outputs of a one-beam line
struct ShotPeak {
  double exact = 0.0;
  double ideal = 0.0;
  double centroid = 0.0;
  double magnitude = 0.0;
};

ShotPeak shot_peak(const jbf::LineResult& result) {
  std::vector<double> ideal, exact;
  ShotPeak peak;
  for (size_t k = 0; k < result.ideal_i.size(); k++) {
    ideal.push_back(std::hypot(result.ideal_i[k], result.ideal_q[k]));
    exact.push_back(std::hypot(double(result.i[k]), double(result.q[k])));
    peak.magnitude = std::max(peak.magnitude, exact.back());
  }
  peak.exact = parabola_peak(exact);
  peak.ideal = parabola_peak(ideal);
  peak.centroid = power_centroid(exact);
  return peak;
}

EchoScene shot_scene(const jbf::Config& shot) {
  EchoScene scene;
  scene.element_x.assign(128, 0.0);
  scene.element_z.assign(128, 0.0);
  for (int e = 0; e < 128; e++) {
    jbf::Point position = jbf::element_position(shot, e);
    scene.element_x[e] = position.x;
    scene.element_z[e] = position.z;
  }
  scene.cycles_per_fine = shot.nco_step / 65536.0 / 128.0;
  scene.sigma_fine = 0.6 / scene.cycles_per_fine;
  scene.amplitude_scale = 6000;
  scene.scatterers = {focus_reflector(shot)};
  return scene;
}

}  // namespace

// The procedure through the model alone, with the line fired a known time after its round starts. The
// power centroid is checked, and the parabola of the specification's step 2 is reported beside it.
void test_calibrate_model(Env& env, const Args& args) {
  std::string array = args.text("array", "linear");
  int64_t delay = args.number("delay_cycles", 82);
  jbf::Config probe = calibration_probe(array);
  for (int degrees : {-45, -20, 0, 20, 45}) {
    jbf::Config shot = calibration_shot(probe, 4 * degrees, unsigned(args.number("focus", 6)));
    double truth = shot.firing[0].focus * 64.0 * 128.0 / 256.0;
    EchoScene scene = shot_scene(shot);
    ModelFrame frame(shot, scene, env.rng(), 0.0, delay);

    // Follow the steps of the System offset section with each estimator
    double calibrated[2] = {0.0, 0.0};
    for (int estimator = 0; estimator < 2; estimator++) {
      double offset = 0.0;
      for (int pass = 0; pass < 3; pass++) {
        uint32_t programmed = uint32_t(std::max(0L, std::lround(offset)));
        ShotPeak peak = shot_peak(frame.run({}, programmed).front());
        double found = estimator == 0 ? peak.centroid : peak.exact;
        calibrated[estimator] = programmed;
        std::printf("calibrate_model: %s, %+d degrees, %s, pass %d, SYS_OFFSET %u, peak %+.4f samples from the "
                    "reflector\n",
                    array.c_str(), degrees, estimator == 0 ? "power centroid" : "parabola", pass, programmed,
                    found - truth);
        if (pass > 0 && std::fabs(found - truth) < 0.1) break;
        offset = programmed + 512.0 * (found - truth);
      }
    }
    ShotPeak at_truth = shot_peak(frame.run({}, uint32_t(8 * delay)).front());
    std::printf("calibrate_model: %s, %+d degrees, true %lld, calibrated %.0f (power centroid), %.0f (parabola); "
                "at the true offset the power centroid lies %+.4f samples from the reflector, the parabola peak %+.4f\n",
                array.c_str(), degrees, static_cast<long long>(8 * delay), calibrated[0], calibrated[1],
                at_truth.centroid - truth, at_truth.exact - truth);
    env.expect(std::fabs(calibrated[0] - 8.0 * delay) <= 51.2, "%s, %+d degrees: calibrated %.0f, true %lld",
               array.c_str(), degrees, calibrated[0], static_cast<long long>(8 * delay));
  }
}

// The procedure through the top on one steered line, against the receive-front timing
void test_calibrate_steered(Env& env, const Args& args) {
  std::string array = args.text("array", "linear");
  int degrees = int(args.number("angle", 0));
  jbf::Config probe = calibration_probe(array);
  jbf::Config shot = calibration_shot(probe, 4 * degrees, unsigned(args.number("focus", 6)));
  double truth = shot.firing[0].focus * 64.0 * 128.0 / 256.0;
  std::printf("calibrate: %s array, line at %+d degrees, reflector at sample %.3f\n", array.c_str(), degrees, truth);

  setup_scene(env, shot, "none", 0.0);
  env.frontends.scene.scatterers = {focus_reflector(shot)};
  for (int slot = 0; slot < 128; slot++) env.frontends.slot_element[slot] = shot.channel_map[slot] & 127;
  Bench bench(env);
  bench.start(shot);

  // Follow the steps of the System offset section, every shot checked against the bit-exact model
  double offset = 0.0;
  double peak = 0.0;
  for (int pass = 0; pass < 3; pass++) {
    shot.sys_offset = uint32_t(std::max(0L, std::lround(offset)));
    shot.scan[0].pri = longest_line(shot) + 2;
    bench.apply(shot);
    bench.run_single_frame(600000);
    const jbf::Packet& packet = env.parser.packets.back();
    std::vector<double> magnitude;
    for (size_t k = 0; k < packet.i.size(); k++)
      magnitude.push_back(std::hypot(packet.i[k] / packet.units(), packet.q[k] / packet.units()));
    peak = power_centroid(magnitude);
    std::printf("calibrate: pass %d, SYS_OFFSET %u, peak %+.4f samples from the reflector\n", pass, shot.sys_offset,
                peak - truth);
    if (pass > 0 && std::fabs(peak - truth) < 0.1) break;
    offset = shot.sys_offset + 512.0 * (peak - truth);
  }
  uint32_t calibrated = shot.sys_offset;
  env.expect(std::fabs(peak - truth) < 0.1, "peak %+.4f samples from the reflector after the procedure", peak - truth);

  // SYS_OFFSET = 8 (f - s0), from the fire cycle and the sampling of frame 0 in the front-end model
  double predicted = 8.0 * double(bench.round0_cycle + bench.fire_offset -
                                  16 * (bench.acquired_frame - bench.first_release_slot));
  std::printf("calibrate: %s, %+d degrees, calibrated %u, predicted from the receive-front timing %.0f, "
              "difference %+.0f fine units\n",
              array.c_str(), degrees, calibrated, predicted, calibrated - predicted);

  // The same shot at the predicted offset, for comparison with the model alone at its true offset
  shot.sys_offset = uint32_t(std::max(0.0, predicted));
  shot.scan[0].pri = longest_line(shot) + 2;
  bench.apply(shot);
  bench.run_single_frame(600000);
  const jbf::Packet& packet = env.parser.packets.back();
  std::vector<double> magnitude;
  for (size_t k = 0; k < packet.i.size(); k++)
      magnitude.push_back(std::hypot(packet.i[k] / packet.units(), packet.q[k] / packet.units()));
  std::printf("calibrate: at the predicted SYS_OFFSET %u the power centroid lies %+.4f samples from the reflector, "
              "the parabola peak %+.4f\n",
              shot.sys_offset, power_centroid(magnitude) - truth, parabola_peak(magnitude) - truth);

  env.expect(bench.samples_compared > 0, "no samples compared with the model");
  env.expect(bench.exact_mismatches == 0, "%llu samples differ from the bit-exact model",
             static_cast<unsigned long long>(bench.exact_mismatches));
  env.expect(std::fabs(calibrated - predicted) <= 51.2,
             "calibrated SYS_OFFSET %u differs from the predicted %.0f by more than 0.1 output sample", calibrated,
             predicted);
}

static Registration model_registration("calibrate_model", test_calibrate_model);
static Registration steered_registration("calibrate_steered", test_calibrate_steered);

}  // namespace tb
