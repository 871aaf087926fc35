// Echoes added element by element against the whole firing

#include <algorithm>
#include <cmath>

#include "tb_bench.h"
#include "tb_scenario.h"

namespace tb {

namespace {

struct Shot {
  const char* name;
  jbf::Config config;
  jbf::FiringEntry entry;
};

// Build the frames of one firing as the front ends present them, with the pulsers firing in real time
void check_shot(Env& env, const Shot& shot, int64_t lead_frames) {
  jbf::Line line;
  line.firing = shot.entry;
  line.scan = shot.config.scan[shot.entry.scan_index];
  jbf::TxPlan plan = jbf::transmit_plan(shot.config, line);
  double centroid = edge_centroid(shot.config.pattern[line.scan.pattern]);

  // Place reflectors from 3 to 40 mm on five angles
  std::vector<Scatterer> scatterers;
  for (double degrees : {-45.0, -20.0, 0.0, 20.0, 45.0})
    for (double range : {3.0, 5.0, 8.0, 15.0, 40.0}) {
      double radians = degrees * M_PI / 180.0;
      scatterers.push_back({range * std::sin(radians) * kFinePerMm, range * std::cos(radians) * kFinePerMm, 1.0});
    }

  // Fire at cycle 160, every element at its planned delay
  const int64_t fire = 160;
  std::vector<int64_t> edges(kElements, -1);
  std::vector<int> sign(kElements, 1);
  int fired = 0;
  int64_t last_edge = 0;
  for (int e = 0; e < kElements; e++) {
    if (plan.delay[e] < 0) continue;
    edges[e] = fire + plan.delay[e];
    sign[e] = e % 3 == 0 ? -1 : 1;
    last_edge = std::max(last_edge, edges[e]);
    fired++;
  }

  // Take the whole firing at once as the reference
  FrontEnds whole;
  whole.noise_lsb = 0.0;
  whole.scene.element_x.assign(kElements, 0.0);
  whole.scene.element_z.assign(kElements, 0.0);
  for (int e = 0; e < kElements; e++) {
    whole.scene.element_x[e] = shot.config.element_x[e];
    whole.scene.element_z[e] = shot.config.element_z[e];
  }
  whole.scene.cycles_per_fine = shot.config.nco_step / 65536.0 / 128.0;
  whole.scene.sigma_fine = 0.6 / whole.scene.cycles_per_fine;
  whole.scene.amplitude_scale = 4000.0;
  whole.scene.scatterers = scatterers;
  FrontEnds parts = whole;
  whole.scene.add_firing(edges, sign, centroid);

  // Present frame g at cycle 16 g, or lead_frames ahead of it, while the elements fire
  int64_t last_frame = (fire + 2 * 40 * int64_t(kFinePerMm) / 8) / 16 + 200;
  parts.open_echoes(fired, centroid);
  int64_t presented = -1;
  for (int64_t cycle = 0; cycle <= 16 * last_frame; cycle++) {
    for (int e = 0; e < kElements; e++)
      if (edges[e] == cycle) parts.scene.element_fired(e, cycle, sign[e]);
    if (cycle == last_edge + 300) {
      EchoTiming timing = parts.close_echoes();
      std::printf("echo_parts: %s, %d elements over %lld cycles, echoes added in %d parts, first at frame %lld, "
                  "%.2f LSB lost\n",
                  shot.name, fired, static_cast<long long>(last_edge - fire), timing.parts,
                  static_cast<long long>(timing.first_frame), timing.lost_peak);
      if (lead_frames == 0) {
        env.expect(!timing.late, "%s: an echo reached frame %lld, built up to %lld", shot.name,
                   static_cast<long long>(timing.first_frame), static_cast<long long>(timing.presented));
        env.expect(timing.first_frame * 16 < last_edge, "%s: no echo arrives before the last element fires",
                   shot.name);
        env.expect(timing.parts > 1, "%s: the echoes were added in one part", shot.name);
      } else {
        env.expect(timing.late && timing.lost_peak > 100.0,
                   "%s: frames built %lld frames ahead, but no echo is reported lost", shot.name,
                   static_cast<long long>(lead_frames));
      }
    }
    if (cycle % 16 == 0) {
      int64_t frame = std::min(cycle / 16 + lead_frames, last_frame);
      while (presented < frame) parts.frame(++presented);
    }
  }
  if (lead_frames) return;

  // Every built frame against the whole firing
  unsigned differ = 0, larger = 0;
  double peak = 0.0;
  for (int64_t frame = 0; frame <= last_frame; frame++) {
    const std::array<int16_t, 128>& built = parts.frame(frame);
    for (int e = 0; e < kElements; e++) {
      int16_t expected = whole.quantize(whole.scene.value(frame, e), frame, e);
      peak = std::max(peak, std::fabs(double(expected)));
      differ += built[e] != expected;
      larger += std::abs(built[e] - expected) > 1;
    }
  }
  std::printf("echo_parts: %s, peak %.0f LSB, %u samples differ from the whole firing, %u by more than 1 LSB\n",
              shot.name, peak, differ, larger);
  env.expect(peak > 100.0, "%s: the echoes are too weak to compare (%.0f LSB)", shot.name, peak);
  env.expect(larger == 0, "%s: %u samples differ from the whole firing by more than 1 LSB", shot.name, larger);
  env.expect(differ <= 16, "%s: %u samples differ from the whole firing", shot.name, differ);
}

void test_echo_parts(Env& env, const Args&) {
  std::vector<Shot> shots;
  jbf::Config phased = phased_probe(2.5);
  phased.scan[0] = scan_entry(4, 64, 200, quarter_degrees(45.0));
  shots.push_back({"diverging wave at 45 degrees", phased,
                   firing_entry(jbf::kDiverging, 0, 0, quarter_degrees(45.0), focus_units(10.0))});
  jbf::Config linear = linear_probe(0.3 * kFinePerMm, 5.0);
  linear.scan[0] = scan_entry(4, 32, 128, quarter_degrees(-15.0));
  shots.push_back({"plane wave at -15 degrees", linear, firing_entry(jbf::kPlane, 0, 0, quarter_degrees(-15.0), 0)});
  for (const Shot& shot : shots) check_shot(env, shot, 0);

  // Frames built far ahead must leave the echoes late
  check_shot(env, shots[0], 400);
}

Registration echo_parts_registration("echo_parts", test_echo_parts);

}  // namespace

}  // namespace tb
