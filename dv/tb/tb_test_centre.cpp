// Post filter centring at every output rate

#include <cmath>

#include "tb_bench.h"

namespace tb {

namespace {

// Peak of a one-beam packet, refined by a parabola through its neighbours
double peak_index(const jbf::Packet& packet) {
  size_t best = 0;
  std::vector<double> magnitude(packet.i.size());
  for (size_t k = 0; k < packet.i.size(); k++) {
    magnitude[k] = std::hypot(packet.i[k] / packet.units(), packet.q[k] / packet.units());
    if (magnitude[k] > magnitude[best]) best = k;
  }
  if (best == 0 || best + 1 >= magnitude.size()) return double(best);
  double left = magnitude[best - 1];
  double centre = magnitude[best];
  double right = magnitude[best + 1];
  return best + 0.5 * (left - right) / (left - 2 * centre + right);
}

}  // namespace

// A lone reflector on the axis of one line: after the SYS_OFFSET calibration
// at full rate, output m of a line at decimation D is centred on baseband
// sample D m, so the echo's peak must land on output r / D.
void test_post_centre(Env& env, const Args& args) {
  UseCase use_case;
  use_case.beams = 1;
  use_case.depth = unsigned(args.number("depth", 384));
  jbf::Config config = use_case_config(use_case);
  setup_scene(env, config, "point", 0.2);

  Bench bench(env);
  bench.start(config);
  config.sys_offset = bench.calibrate(config);

  // Same one-beam line as the calibration shot, reflector at its focus
  config.firing_count = 1;
  config.firing.assign(1, config.firing[config.firing.size() / 2]);
  config.firing[0].origin = 0;
  config.scan[config.firing[0].scan_index].beams = 1;
  double reflector = config.firing[0].focus * 64.0 * 128.0;
  double truth = reflector / 256.0;
  env.frontends.scene.scatterers = {{0.0, reflector, 1.0}};
  config.scan[config.firing[0].scan_index].pri = longest_line(config) + 2;

  for (unsigned decim_log2 = 0; decim_log2 < 4; decim_log2++) {
    unsigned rate = 1u << decim_log2;
    config.decim_log2 = decim_log2;
    config.scan[config.firing[0].scan_index].pri = longest_line(config) + 2;
    std::printf("post_centre: decimation %u, reflector at baseband sample %.3f\n", rate, truth);
    bench.apply(config);
    bench.run_single_frame(600000);
    const jbf::Packet& packet = env.parser.packets.back();
    env.expect(packet.header.samples_per_beam == use_case.depth >> decim_log2,
               "decimation %u: %u samples per beam, expected %u", rate, packet.header.samples_per_beam,
               use_case.depth >> decim_log2);
    double peak = peak_index(packet);
    double expected = truth / rate;
    std::printf("post_centre: decimation %u, peak at output %.3f, expected %.3f\n", rate, peak, expected);
    env.expect(std::fabs(peak - expected) < 0.25, "decimation %u: peak at output %.3f, expected %.3f", rate,
               peak, expected);
  }
  env.expect(bench.samples_compared > 0, "no samples compared with the model");
  env.expect(bench.exact_mismatches == 0, "%llu samples differ from the bit-exact model",
             static_cast<unsigned long long>(bench.exact_mismatches));
}

static Registration registration("post_centre", test_post_centre);

}  // namespace tb
