// Four-beam MLA on the phased sector at full depth

#include <cmath>
#include <cstdio>

#include "tb_scenario.h"

namespace tb {

namespace {

jbf::Line line_of(const jbf::Config& config, unsigned firing) {
  jbf::Line line;
  line.firing = config.firing[firing];
  line.scan = config.scan[line.firing.scan_index];
  return line;
}

// Use case 2 with four beams per firing at the line pitch of a 90-degree sector. Adjacent beams of a
// firing lie two spacing steps (1/128 degree each) apart, so 128 lines give a spacing of 45.
void test_mla_sector(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 3653));
  double focus_mm = double(args.number("focus_mm", 80));
  unsigned sector_lines = unsigned(args.number("sector_lines", 128));
  unsigned spacing = unsigned(std::lround(90.0 * 128.0 / sector_lines / 2.0));
  jbf::Config probe = phased_probe(2.5);
  Scenario scenario = scenario_on("mla_sector", probe, args);
  jbf::Config& config = scenario.imaging;
  config.scan[0] = scan_entry(4, spacing, depth);
  for (double degrees : {-45.0, 0.0, 45.0})
    config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, quarter_degrees(degrees), focus_units(focus_mm)));
  config.firing_count = unsigned(config.firing.size());
  std::printf("mla_sector: %u sector lines, MLA spacing %u, focus %u steps (%.1f mm), %u samples\n", sector_lines,
              spacing, focus_units(focus_mm), focus_units(focus_mm) * kFocusStep / kFinePerMm, depth);

  // Print each line's bounds as the model forms them; none may be reported
  for (unsigned f = 0; f < config.firing_count; f++) {
    jbf::Line line = line_of(config, f);
    jbf::TxPlan plan = jbf::transmit_plan(config, line);
    jbf::LineGeometry geometry(config, line, plan.t0, 0);
    std::printf("mla_sector: line %u: excess bounds %lld to %lld fine units without SYS_OFFSET, read lag %u, %s\n", f,
                static_cast<long long>(geometry.excess_lower()), static_cast<long long>(geometry.excess_upper()),
                geometry.read_lag(), geometry.unfit() ? "does not fit the ring" : "fits the ring");
    env.expect(!geometry.unfit(), "line %u: the model reports a line of the sector", f);
  }
  add_polar_points(scenario.scatterers, 0.0, {-45.0, 0.0, 45.0}, {12.0, 25.0, 60.0, 80.0, 120.0, 200.0, 280.0}, depth);

  // Check the report and the losses line by line, on top of the scene's own checks
  auto finish = [&](const Outcome& outcome) {
    std::printf("mla_sector: ERR 0x%03X, OOW_COUNT %u\n", outcome.err, outcome.oow_count);
    env.expect((outcome.err & kErrLagRange) == 0, "ERR.LAG_RANGE raised");
    env.expect(outcome.oow_count == 0, "OOW_COUNT %u", outcome.oow_count);
    env.expect(outcome.trailer_lag_range.size() == config.firing_count, "%zu packets",
               outcome.trailer_lag_range.size());
    for (size_t k = 0; k < outcome.trailer_lag_range.size(); k++) {
      env.expect(!outcome.trailer_lag_range[k], "packet %zu carries the lag-range flag", k);
      env.expect(!outcome.trailer_oow[k], "packet %zu is marked out of window", k);
    }
    for (size_t k = 0; k < outcome.forecasts.size(); k++)
      env.expect(outcome.forecasts[k].out_of_window == 0, "line %zu loses %llu weighted pairs", k,
                 static_cast<unsigned long long>(outcome.forecasts[k].out_of_window));
  };
  run_scenario(env, args, scenario, finish);
}

Registration mla_sector_registration("mla_sector", test_mla_sector);

}  // namespace

}  // namespace tb
