// Sector, curved, plane-wave and diverging-wave scans and the ring limits

#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_scenario.h"

namespace tb {

namespace {

// Use case 2: sector lines of a phased array, four MLA beams each
void test_sector(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 400));
  double focus_mm = double(args.number("focus_mm", 21));
  unsigned spacing = unsigned(args.number("spacing", 32));
  jbf::Config probe = phased_probe(2.5);
  Scenario scenario = scenario_on("sector", probe, args);
  jbf::Config& config = scenario.imaging;
  config.scan[0] = scan_entry(4, spacing, depth);
  for (double degrees : {-45.0, 0.0, 45.0})
    config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, quarter_degrees(degrees), focus_units(focus_mm)));
  config.firing_count = unsigned(config.firing.size());
  add_polar_points(scenario.scatterers, 0.0, {-45.0, 0.0, 45.0}, {12.0, 25.0, 60.0, 120.0, 200.0, 280.0}, depth);
  run_scenario(env, args, scenario);
}

// Focused B-mode on a curved array with a directivity limit
void test_curved(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 400));
  jbf::Config probe = curved_probe(60.0, 0.45, 3.5);
  Scenario scenario = scenario_on("curved", probe, args);
  jbf::Config& config = scenario.imaging;
  config.cos_limit = 0x8000;
  config.tx_aperture = uint32_t(fine(10.0));
  config.scan[0] = scan_entry(4, 16, depth);
  for (int origin : {-96, 0, 96}) config.firing.push_back(firing_entry(jbf::kFocused, 0, origin, 0, focus_units(25.0)));
  config.firing_count = unsigned(config.firing.size());

  // Reflectors along the three lines, below the arc
  double radius_mm = config.curve_radius / kFinePerMm;
  for (double arc : {-12.0, 0.0, 12.0})
    for (double range : {10.0, 20.0, 28.0, 60.0}) {
      if (range > depth * 256.0 / kFinePerMm - 2.0) continue;
      double radians = arc * M_PI / 180.0;
      double x = (radius_mm + range) * std::sin(radians);
      double z = (radius_mm + range) * std::cos(radians) - radius_mm;
      scenario.scatterers.push_back({x * kFinePerMm, z * kFinePerMm, 1.0});
    }
  run_scenario(env, args, scenario);
}

// Use case 3: one frame of plane waves at up to 16 angles on a linear array of 0.3 mm pitch
void test_plane(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 128));
  unsigned angles = unsigned(args.number("angles", 16));
  double centre_mhz = std::stod(args.text("centre_mhz", "5.0"));
  jbf::Config probe = linear_probe(0.3 * kFinePerMm, centre_mhz);
  Scenario scenario = scenario_on("plane", probe, args);
  jbf::Config& config = scenario.imaging;
  for (unsigned f = 0; f < angles; f++) {
    double degrees = angles == 1 ? 0.0 : -15.0 + 30.0 * f / (angles - 1);
    config.scan[f] = scan_entry(4, 32, depth, quarter_degrees(degrees));
    config.firing.push_back(firing_entry(jbf::kPlane, f, 0, quarter_degrees(degrees), 0));
  }
  config.firing_count = angles;
  add_polar_points(scenario.scatterers, 0.0, {-5.0, 0.0, 5.0}, {6.0, 8.0, 20.0, 40.0}, depth);
  add_beam_points(scenario.scatterers, config, 5.0);
  run_scenario(env, args, scenario);
}

// Use case 3: one frame of diverging waves at up to 16 angles on the phased array
void test_diverging(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 200));
  unsigned angles = unsigned(args.number("angles", 16));
  jbf::Config probe = phased_probe(2.5);
  Scenario scenario = scenario_on("diverging", probe, args);
  jbf::Config& config = scenario.imaging;
  for (unsigned f = 0; f < angles; f++) {
    double degrees = angles == 1 ? 0.0 : -45.0 + 90.0 * f / (angles - 1);
    config.scan[f] = scan_entry(4, 64, depth, quarter_degrees(degrees));
    config.firing.push_back(firing_entry(jbf::kDiverging, f, 0, quarter_degrees(degrees), focus_units(10.0)));
  }
  config.firing_count = angles;
  add_polar_points(scenario.scatterers, 0.0, {-30.0, 0.0, 30.0}, {13.0, 15.0, 40.0, 90.0}, depth);
  add_beam_points(scenario.scatterers, config, 5.0);
  run_scenario(env, args, scenario);
}

// Four beams of a phased array at the widest MLA spacing with a deep focus, with no read-lag margin.
// With +expect_report=1 the focus of the line at 30 degrees lies past the limit that Geometry, Accuracy
// and limits gives for the ring at this spacing, so that line must carry the lag-range report and its
// losses, while the line at 0 degrees still fits.
void test_wide_mla(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 1300));
  double focus_mm = double(args.number("focus_mm", 100));
  unsigned lines = unsigned(args.number("lines", 1));
  bool expect_report = args.number("expect_report", 0) != 0;
  jbf::Config probe = phased_probe(2.5);
  Scenario scenario = scenario_on("wide_mla", probe, args);
  jbf::Config& config = scenario.imaging;
  config.scan[0] = scan_entry(4, 255, depth);
  config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, 0, focus_units(focus_mm)));
  if (lines > 1) config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, quarter_degrees(30.0), focus_units(focus_mm)));
  config.firing_count = unsigned(config.firing.size());
  config.read_lag = unsigned(args.number("read_lag", 0));
  add_polar_points(scenario.scatterers, 0.0, {-6.0, 0.0, 6.0, 24.0, 30.0, 36.0}, {15.0, 60.0, 95.0, 105.0, 140.0,
                   160.0, 250.0}, depth);
  add_beam_points(scenario.scatterers, config, 5.0);
  if (!expect_report) {
    run_scenario(env, args, scenario);
    return;
  }

  // The reported lines lose pairs, so the frame is judged on the report and not on its SNR
  scenario.expect_lag_range = true;
  scenario.ring_edge_taps = true;
  scenario.snr_check = false;
  scenario.adjust = [&](jbf::Config&) { env.write(JBF_IRQ_EN, kErrLagRange); };
  auto finish = [&](const Outcome& outcome) {
    std::printf("wide_mla: ERR 0x%03X, irq %d, OOW_COUNT %u\n", outcome.err, env.top->irq, outcome.oow_count);
    env.expect((outcome.err & kErrLagRange) != 0, "ERR.LAG_RANGE not raised");
    env.expect(env.top->irq, "irq low with ERR.LAG_RANGE set and enabled");
    env.expect(outcome.trailer_lag_range.size() == config.firing_count, "%zu packets",
               outcome.trailer_lag_range.size());
    uint64_t lost = 0;
    for (size_t k = 0; k < outcome.forecasts.size(); k++) {
      const LineForecast& forecast = outcome.forecasts[k];
      bool flagged = k < outcome.trailer_lag_range.size() && outcome.trailer_lag_range[k];
      std::printf("wide_mla: line %zu: read lag %u, model %s, trailer lag-range flag %d, %llu weighted pairs lost\n", k,
                  forecast.read_lag, forecast.unfit ? "reports it" : "fits it", flagged,
                  static_cast<unsigned long long>(forecast.out_of_window));
      env.expect(flagged == forecast.unfit, "line %zu: trailer lag-range flag %d, model %d", k, flagged,
                 forecast.unfit);
      env.expect(forecast.out_of_window == 0 || flagged, "line %zu loses %llu pairs without the report", k,
                 static_cast<unsigned long long>(forecast.out_of_window));
      lost += forecast.out_of_window;
    }
    env.expect(outcome.forecasts.size() > 1 && outcome.forecasts[1].unfit,
               "the line at 30 degrees is not reported, although its focus lies past the ring limit");
    env.expect(outcome.oow_count == lost, "OOW_COUNT %u, %llu pairs lost on the reported lines", outcome.oow_count,
               static_cast<unsigned long long>(lost));

    // Clear the flag, then the interrupt falls
    env.write(JBF_ERR, kErrLagRange);
    env.cycle(4);
    env.expect((env.read(JBF_ERR) & kErrLagRange) == 0, "ERR.LAG_RANGE still set after a write of one");
    env.expect(!env.top->irq, "irq high after ERR.LAG_RANGE was cleared");
  };
  run_scenario(env, args, scenario, finish);
}

// Lines steered to +45 degrees from both ends of a 40 mm linear array at F/2
void test_linear_ends(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 600));
  double focus_mm = double(args.number("focus_mm", 300));
  jbf::Config probe = linear_probe(40.0 / 128.0 * kFinePerMm, 5.0);
  Scenario scenario = scenario_on("linear_ends", probe, args);
  jbf::Config& config = scenario.imaging;
  config.fnumber = 0x20;
  config.tx_aperture = uint32_t(std::lround(focus_units(focus_mm) * kFocusStep / 4.0));
  config.scan[0] = scan_entry(4, 32, depth);
  int end = int(std::lround(fine(20.0) / 256.0));
  for (int origin : {-end, end})
    config.firing.push_back(firing_entry(jbf::kFocused, 0, origin, quarter_degrees(45.0), focus_units(focus_mm)));
  config.firing_count = 2;
  add_polar_points(scenario.scatterers, -20.0, {45.0}, {30.0, 100.0, 250.0}, depth);
  add_polar_points(scenario.scatterers, 20.0, {45.0}, {30.0, 100.0, 250.0}, depth);
  run_scenario(env, args, scenario);
}

// MLA beams that start before the firing's own time zero: a single element fires at the origin with a
// focus 2.6 mm away at 60 degrees, and the beams on the far side see delays before the fire
void test_before_start(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 128));
  jbf::Config probe = linear_probe(256.0, 5.0);
  for (int e = 0; e < 128; e++) jbf::place_element(probe, e, (e - 64) * 256.0, 0.0);
  Scenario scenario = scenario_on("before_start", probe, args);
  jbf::Config& config = scenario.imaging;
  config.fnumber = 0;
  config.window = jbf::kRect;
  config.tx_aperture = 1;
  config.pattern[0].centroid = 0;
  config.scan[0] = scan_entry(4, 255, depth);
  config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, quarter_degrees(60.0), 1));
  config.firing_count = 1;
  config.read_lag = 2;
  scenario.keep_sys_offset_zero = true;
  scenario.tone = 300.0;
  scenario.snr_check = false;
  scenario.min_before_start = 1;
  add_polar_points(scenario.scatterers, 0.0, {0.0}, {6.0}, depth);
  run_scenario(env, args, scenario);
}

// Elements spread over 83 mm, more than the ring holds: the near elements' samples are overwritten
// before the far elements' arrive, so those pairs are lost and flagged, and the line is reported
void test_past_ring(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 128));
  jbf::Config probe = linear_probe(2048.0, 5.0);
  Scenario scenario = scenario_on("past_ring", probe, args);
  scenario.calibration = calibration_for(linear_probe(0.3 * kFinePerMm, 5.0), 15.0);
  jbf::Config& config = scenario.imaging;
  config.fnumber = 0;
  config.window = jbf::kRect;
  config.scan[0] = scan_entry(1, 0, depth);
  int origin = int(std::lround(config.element_x[8] / 256.0));
  config.firing.push_back(firing_entry(jbf::kFocused, 0, origin, 0, focus_units(8.0)));
  config.firing_count = 1;
  config.tx_aperture = uint32_t(fine(4.0));

  // Keep weights on channels 0, 4, 8 and 12 only, where the newest sample a pair sees is its own round
  for (int e = 0; e < 128; e++) config.dead[e] = e % 4 != 0;
  scenario.tone = 300.0;
  scenario.snr_check = false;
  scenario.expect_out_of_window = true;
  scenario.expect_lag_range = true;
  add_polar_points(scenario.scatterers, origin * 256.0 / kFinePerMm, {0.0}, {6.0, 8.0}, depth);
  run_scenario(env, args, scenario);
}

// Elements enter a Hann aperture at F/1.5 sample by sample, with a dead element inside it
void test_aperture_entry(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 256));
  jbf::Config probe = linear_probe(0.3 * kFinePerMm, 5.0);
  Scenario scenario = scenario_on("aperture_entry", probe, args);
  jbf::Config& config = scenario.imaging;
  config.fnumber = 0x18;
  config.dead[66] = true;
  config.tx_aperture = uint32_t(fine(4.0));
  config.scan[0] = scan_entry(2, 64, depth);
  config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, 0, focus_units(12.0)));
  config.firing.push_back(firing_entry(jbf::kFocused, 0, 16, quarter_degrees(10.0), focus_units(12.0)));
  config.firing_count = 2;
  scenario.tone = 600.0;
  scenario.min_entered = 100;
  add_polar_points(scenario.scatterers, 0.0, {0.0, 5.0}, {6.0, 12.0, 18.0}, depth);
  add_beam_points(scenario.scatterers, config, 5.0);
  run_scenario(env, args, scenario);
}

Registration sector_registration("usecase_sector", test_sector);
Registration curved_registration("usecase_curved", test_curved);
Registration plane_registration("usecase_plane", test_plane);
Registration diverging_registration("usecase_diverging", test_diverging);
Registration wide_mla_registration("lag_wide_mla", test_wide_mla);
Registration linear_ends_registration("lag_linear_ends", test_linear_ends);
Registration before_start_registration("corner_before_start", test_before_start);
Registration past_ring_registration("corner_past_ring", test_past_ring);
Registration aperture_entry_registration("aperture_entry", test_aperture_entry);

}  // namespace

}  // namespace tb
