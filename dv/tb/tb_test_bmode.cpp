// Focused B-mode use case

#include <algorithm>
#include <cmath>

#include "../../sw/jbf_regs.h"
#include "tb_bench.h"
#include "tb_budget.h"
#include "tb_program.h"

namespace tb {

namespace {

constexpr double kFinePerMm = jbf::kFinePerMetre * 1e-3;

void add_points(EchoScene& scene) {
  const double points[][2] = {{0.0, 8.0}, {0.0, 12.0}, {-1.5, 14.0}, {1.5, 14.0}, {0.7, 18.0}, {-3.0, 10.0}};
  for (const auto& point : points) scene.scatterers.push_back({point[0] * kFinePerMm, point[1] * kFinePerMm, 1.0});
}

void add_speckle(EchoScene& scene, std::mt19937_64& rng, unsigned count, double sigma) {
  std::uniform_real_distribution<double> lateral(-7.0, 7.0);
  std::uniform_real_distribution<double> axial(4.0, 20.0);
  std::normal_distribution<double> amplitude(0.0, sigma);
  for (unsigned k = 0; k < count; k++)
    scene.scatterers.push_back({lateral(rng) * kFinePerMm, axial(rng) * kFinePerMm, amplitude(rng)});
}

}  // namespace

void setup_scene(Env& env, const jbf::Config& config, const std::string& kind, double speckle) {
  EchoScene& scene = env.frontends.scene;
  scene.element_x.assign(128, 0.0);
  scene.element_z.assign(128, 0.0);
  for (int e = 0; e < 128; e++) {
    jbf::Point position = jbf::element_position(config, e);
    scene.element_x[e] = position.x;
    scene.element_z[e] = position.z;
  }
  scene.cycles_per_fine = config.nco_step / 65536.0 / 128.0;
  scene.sigma_fine = 0.6 / scene.cycles_per_fine;
  scene.amplitude_scale = 6000;
  scene.scatterers.clear();
  if (kind.find("point") != std::string::npos) add_points(scene);
  if (kind.find("speckle") != std::string::npos) add_speckle(scene, env.rng, 600, speckle);
  if (kind.find("quiet") != std::string::npos) env.frontends.noise_lsb = 0.0;
  if (kind.find("tone") != std::string::npos) {
    env.frontends.tone_amplitude = 4000.0;
    env.frontends.tone_cycles_per_frame = config.nco_step / 65536.0;
  }
  std::printf("scene: %zu scatterers (%s)\n", scene.scatterers.size(), kind.c_str());
}

void test_calibrate(Env& env, const Args& args) {
  UseCase use_case;
  use_case.beams = 1;
  use_case.depth = unsigned(args.number("depth", 256));
  jbf::Config config = use_case_config(use_case);
  setup_scene(env, config, "point", 0.2);
  Bench bench(env);
  bench.first_release_slot = int(args.number("release_slot", 0));
  bench.release_slot_forced = args.number("release_slot", -1) >= 0;
  bench.start(config);
  uint32_t offset = bench.calibrate(config);
  env.expect(offset > 0 && offset < 4096, "calibrated SYS_OFFSET %u is implausible", offset);
}

void test_bmode(Env& env, const Args& args) {
  UseCase use_case;
  use_case.beams = unsigned(args.number("beams", 1));
  use_case.lines = unsigned(args.number("lines", 4));
  use_case.depth = unsigned(args.number("depth", 560));
  std::string scene = args.text("scene", "point");
  double ready = args.number("ready", 100) / 100.0;
  jbf::Config config = use_case_config(use_case);
  config.fnumber = unsigned(args.number("fnumber", 0x10));
  config.window = unsigned(args.number("window", jbf::kHann));
  env.frontends.only_slot = int(args.number("only_slot", -1));
  std::printf("bmode: %u lines of %u beams, depth %u, %s, TREADY %.0f%%\n", use_case.lines, use_case.beams,
              use_case.depth, scene.c_str(), ready * 100);

  // Scene at the levels of the accuracy figure, gain trim from the probe's band
  setup_scene(env, config, scene, 0.0);
  config.out_wide = args.number("wide", 1) != 0;
  trim_by_band(config, env.frontends.scene, "bmode");
  std::printf("bmode: output samples in the %s format\n", config.out_wide ? "wide" : "16-bit");
  SceneSpec spec;
  spec.kind = scene;
  spec.depth_mm = use_case.depth * 256.0 / kFinePerMm;
  spec.speckle_dbfs = double(args.number("speckle_dbfs", long(kSpeckleRmsDbfs)));
  build_scene(env.frontends.scene, config, spec, env.rng);
  std::fflush(stdout);

  Bench bench(env);
  bench.first_release_slot = int(args.number("release_slot", 0));
  bench.release_slot_forced = args.number("release_slot", -1) >= 0;
  bench.dump_mismatches = args.number("dump", 0) != 0;
  bench.verbose = args.number("verbose", 1) != 0;
  bool compare = args.number("compare", 1) != 0;
  bool snr_check = args.number("snr_check", 1) != 0;
  bench.acquire_residue = int(args.number("residue", -1));
  bench.start(config);
  config.sys_offset = bench.calibrate(config);

  // Output gain that puts the frame's strongest echo at -1 dBFS in the double-precision model
  config.out_gain = compare ? output_gain_for(config, env.frontends.scene) : uint16_t(0x0100);
  std::printf("bmode: output gain 0x%04X\n", config.out_gain);
  std::fflush(stdout);
  config.scan[0].pri = longest_line(config) + 2;
  std::printf("bmode: PRI %u rounds\n", config.scan[0].pri);
  std::fflush(stdout);
  bench.apply(config);
  bench.check_samples = compare;

  // One frame of continuous input with the sink's backpressure
  env.ready_probability = ready;
  env.ready_burst_low = ready < 1.0 ? 8 : 0;
  uint64_t budget = uint64_t(use_case.lines) * (config.scan[0].pri + 64) * 64 + 200000;
  size_t first_report = bench.reports.size();
  bench.run_single_frame(budget);
  env.ready_probability = 1.0;
  env.cycle(200);

  // Nothing dropped, nothing truncated, every sample present
  size_t first = env.parser.packets.size() - use_case.lines;
  for (size_t k = first; k < env.parser.packets.size(); k++) {
    const jbf::Packet& packet = env.parser.packets[k];
    env.expect(!packet.trailer.truncated && packet.header.dropped == 0, "packet %zu truncated or after a drop", k);
    size_t expected = size_t(jbf::samples_per_beam(config, bench.lines[k])) * use_case.beams;
    env.expect(packet.i.size() == expected && packet.q.size() == expected, "packet %zu has %zu samples, expected %zu",
               k, packet.i.size(), expected);
  }
  env.expect(env.read(JBF_DROP_COUNT) == 0, "DROP_COUNT not zero");
  env.expect(env.read(JBF_TRUNC_COUNT) == 0, "TRUNC_COUNT not zero");
  uint32_t err = env.read(JBF_ERR);
  env.expect((err & ~(JBF_ERR_ACQUIRED_MASK)) == 0, "ERR 0x%03X after a clean frame", err);
  if (!compare) return;
  env.expect(bench.samples_compared > 0, "no samples compared");
  std::printf("bmode: %llu samples compared, %llu bit-exact mismatches, peak %.0f\n",
              static_cast<unsigned long long>(bench.samples_compared),
              static_cast<unsigned long long>(bench.exact_mismatches), bench.peak_magnitude);
  env.expect(bench.exact_mismatches == 0, "%llu samples differ from the bit-exact model",
             static_cast<unsigned long long>(bench.exact_mismatches));

  // Whole output and every line and beam against the double-precision model
  SceneJudge judge("bmode");
  for (size_t k = first_report; k < bench.reports.size(); k++)
    judge.add("line " + std::to_string(bench.lines[bench.reports[k].packet].firing_index), bench.reports[k].beams);
  std::printf("bmode: %.1f dB over the frame against the unquantized integer delays, for information\n",
              bench.snr_db());
  judge.judge(env, snr_check);
  if (bench.acquire_residue >= 0) {
    env.expect((bench.acquired_frame & 3) == bench.acquire_residue, "acquired at residue %lld, asked for %d",
               static_cast<long long>(bench.acquired_frame & 3), bench.acquire_residue);
  }
}

}  // namespace tb
