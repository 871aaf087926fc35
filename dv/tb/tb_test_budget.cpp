// Use case 1 error budget, model only

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "tb_budget.h"

namespace tb {

namespace {

struct BudgetRow {
  const char* stage;
  unsigned mask;
};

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
    scene.element_x.assign(config.element_x.begin(), config.element_x.end());
    scene.element_z.assign(config.element_z.begin(), config.element_z.end());
    scene.cycles_per_fine = config.nco_step / 65536.0 / 128.0;
    scene.sigma_fine = 0.6 / scene.cycles_per_fine;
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
        differ += result.mixed_i[all][k] != result.i[k] || result.mixed_q[all][k] != result.q[k];
    env.expect(differ == 0, "%llu samples of the all-stage budget path differ from the bit-exact model",
               static_cast<unsigned long long>(differ));
    double exact_worst = 999.0;
    for (const jbf::LineResult& result : results) {
      std::vector<double> i(result.i.begin(), result.i.end());
      std::vector<double> q(result.q.begin(), result.q.end());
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

}  // namespace tb
