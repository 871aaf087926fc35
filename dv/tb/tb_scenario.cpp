// Imaging scenarios of the use-case and read-lag tests

#include "tb_scenario.h"

#include <algorithm>
#include <chrono>
#include <cmath>
#include <string>
#include <vector>

#include "../../sw/jbf_regs.h"
#include "../checkers/jbf_checker_model.h"
#include "tb_budget.h"
#include "tb_program.h"
#include "tb_scan.h"

namespace tb {

// Probe-independent settings: two half-cycles at the centre frequency
jbf::Config base_config(double centre_mhz) {
  jbf::Config config;
  config.nco_step = uint16_t(std::lround(centre_mhz * 1e6 / jbf::kRfRate * 65536.0));
  config.fnumber = 0x20;
  config.window = jbf::kHann;
  config.decim_log2 = 0;
  config.out_gain = 0x0100;
  jbf::Pattern& pattern = config.pattern[0];
  pattern.half_cycle = unsigned(std::lround(600.0 / centre_mhz / 2.0));
  pattern.length = 2;
  pattern.level[0] = 1;
  pattern.level[1] = 2;
  pattern.centroid = pattern.half_cycle;
  config.firing_count = 0;
  return config;
}

// Linear array of 128 elements
jbf::Config linear_probe(double pitch_fine, double centre_mhz) {
  jbf::Config config = base_config(centre_mhz);
  config.array_type = jbf::kLinear;
  config.element_last = 127;
  for (int e = 0; e < 128; e++) jbf::place_element(config, e, (e - 63.5) * pitch_fine, 0.0);
  return config;
}

// Phased array of 64 elements at half a wavelength; the upper 64 slots carry the same elements again
jbf::Config phased_probe(double centre_mhz) {
  jbf::Config config = base_config(centre_mhz);
  config.array_type = jbf::kPhased;
  config.element_last = 63;
  double pitch = 0.5 * 128.0 * jbf::kRfRate / (centre_mhz * 1e6);
  for (int e = 0; e < 64; e++) jbf::place_element(config, e, (e - 31.5) * pitch, 0.0);
  for (int slot = 0; slot < 128; slot++) config.channel_map[slot] = uint8_t(slot % 64);
  config.fnumber = 0x10;
  return config;
}

// Curved array of 128 elements on an arc around (0, -R)
jbf::Config curved_probe(double radius_mm, double pitch_mm, double centre_mhz) {
  jbf::Config config = base_config(centre_mhz);
  config.array_type = jbf::kCurved;
  config.element_last = 127;
  config.curve_radius = uint32_t(fine(radius_mm));
  double radius = config.curve_radius;
  for (int e = 0; e < 128; e++) {
    double arc = (e - 63.5) * pitch_mm / radius_mm;
    jbf::place_element(config, e, radius * std::sin(arc), radius * std::cos(arc) - radius);
  }
  return config;
}

jbf::ScanEntry scan_entry(unsigned beams, unsigned spacing, unsigned depth, int tx_angle) {
  jbf::ScanEntry scan;
  scan.beams = beams;
  scan.mla_spacing = spacing;
  scan.depth = depth;
  scan.pattern = 0;
  scan.pri = 0;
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

// Focused shot along z on the same probe, for SYS_OFFSET and frame alignment
jbf::Config calibration_for(const jbf::Config& probe, double focus_mm) {
  jbf::Config config = probe;
  config.read_lag = 0;
  config.tx_aperture = 0;
  config.dead.fill(false);
  config.fnumber = 0x20;
  config.window = jbf::kHann;
  config.cos_limit = 0;
  config.scan = {};
  config.scan[0] = scan_entry(1, 0, 256);
  config.firing.assign(1, firing_entry(jbf::kFocused, 0, 0, 0, focus_units(focus_mm)));
  config.firing_count = 1;
  return config;
}

void add_polar_points(std::vector<Scatterer>& scatterers, double origin_mm, const std::vector<double>& degrees,
                      const std::vector<double>& ranges_mm, unsigned depth) {
  double deepest = depth * 256.0 / kFinePerMm;
  for (double angle : degrees)
    for (double range : ranges_mm) {
      if (range > deepest - 2.0) continue;
      double radians = angle * M_PI / 180.0;
      scatterers.push_back({(origin_mm + range * std::sin(radians)) * kFinePerMm, range * std::cos(radians) * kFinePerMm,
                            1.0});
    }
}

// Spread two reflectors per beam evenly from first_mm to 2 mm short of the line's end, beam b of n taking
// the positions b and n + b, so that the beams of a line echo at different depths
void add_beam_points(std::vector<Scatterer>& scatterers, const jbf::Config& config, double first_mm) {
  for (unsigned f = 0; f < config.firing_count; f++) {
    jbf::Line line = make_line(config, 0, f);
    unsigned beams = std::min(line.scan.beams, 4u);
    double first = first_mm * kFinePerMm;
    double last = line.scan.depth * 256.0 - 2.0 * kFinePerMm;
    if (beams == 0 || last <= first) continue;
    for (unsigned b = 0; b < beams; b++) {
      jbf::BeamGeometry beam = jbf::beam_geometry(config, line, b);
      for (unsigned position : {b, beams + b}) {
        double range = first + (last - first) * (position + 0.5) / (2.0 * beams);
        jbf::Point point = jbf::beam_point(beam, range / 256.0);
        scatterers.push_back({point.x, point.z, 1.0});
      }
    }
  }
}

namespace {

constexpr uint32_t kErrAll = JBF_ERR_ALL_MASK | kErrLagRange;

// The newest index of a channel that a pair of slot s sees in its own round R, after the write
// timing of Demodulation and the C/2-cycle hold of Echo ring
int64_t newest_seen(int64_t round, unsigned slot, int channel) {
  int q = channel % 4;
  int arrival = 16 * int(slot) + channel + 36;
  int write = 16 * q + 4 * (channel / 4) + 26;
  return arrival - write >= 8 ? round : round - 1;
}

}  // namespace

LineForecast forecast_line(const jbf::Config& config, const jbf::Line& line) {
  LineForecast forecast;
  jbf::TxPlan plan = jbf::transmit_plan(config, line);
  jbf::LineGeometry geometry(config, line, plan.t0, 0);
  jbf::ApodTerms terms = jbf::apod_terms(config);
  forecast.read_lag = geometry.read_lag();
  forecast.unfit = geometry.unfit();
  unsigned beams = std::min(line.scan.beams, 4u);
  std::vector<std::vector<bool>> inside(beams, std::vector<bool>(128, false));
  for (unsigned b = 0; b < beams; b++) {
    int offset = 2 * int(b) - (int(beams) - 1);
    int angle = 32 * line.firing.angle;
    if (config.array_type != jbf::kLinear) angle += offset * int(line.scan.mla_spacing);
    if (config.array_type == jbf::kCurved) angle += 16 * line.firing.origin;
    angle = int(int16_t(uint16_t(angle & 0xFFFF)));
    if (std::abs(angle) > std::abs(forecast.edge_angle)) forecast.edge_angle = angle;
  }

  size_t samples = jbf::run_length(line.scan.depth, config.decim_log2);
  for (unsigned n = 0; n < samples; n++) {
    geometry.step(n);
    int64_t round = int64_t(geometry.read_lag()) + n;
    for (unsigned b = 0; b < beams; b++) {
      const jbf::BeamPoint& point = geometry.beam(b);
      for (int slot = 0; slot < 128; slot++) {
        const jbf::PairGeometry& pair = geometry.pair(b, slot);
        int element = config.channel_map[slot] & 127;
        jbf::ApodResult apod = jbf::apodize(config, terms, element, n, pair.range, point.x, point.z, point.center_x64,
                                            point.ideal_center_x);
        if (apod.in_aperture && !inside[b][slot] && n > 0) forecast.entered++;
        inside[b][slot] = apod.in_aperture;
        if (!apod.in_aperture || apod.dead || apod.weight == 0) continue;
        forecast.weighted++;
        int64_t newest = newest_seen(round, b, slot % 16);
        bool before = false, outside = false, disputed = false, on_round = false, past_round = false;
        for (int t = 0; t < 4; t++) {
          if ((pair.tap_before_start >> t) & 1) {
            before = true;
            continue;
          }
          int64_t index = pair.window_index + t;
          bool held = index <= newest && index >= newest - 255;
          outside |= !held;
          if (held && index == round) on_round = true;
          if (index == round + 1) past_round = true;
          disputed |= held != (index >= round - 255 && index <= round - 2);
          forecast.worst_excess_rounds = std::max(forecast.worst_excess_rounds, double(index - newest));
        }
        forecast.before_start += before;
        forecast.disputed += disputed;
        forecast.on_round += on_round;
        forecast.past_round += past_round;
        if (outside) {
          forecast.out_of_window++;
          forecast.first_out_of_window = std::min(forecast.first_out_of_window, n);
          forecast.lost_cycles.push_back(64 * round + 16 * int64_t(b) + slot % 16);
        }
      }
    }
  }
  return forecast;
}

FieldLevel field_level(const jbf::Config& config, const EchoScene& model, const std::vector<Scatterer>& scatterers) {
  FieldLevel level;
  double sum = 0.0;
  size_t count = 0;

  // Take the elements that a slot carries
  std::vector<bool> carried(kElements, false);
  for (int slot = 0; slot < kElements; slot++) {
    int element = config.channel_map[slot] & 127;
    carried[element] = element <= int(config.element_last);
  }
  for (unsigned f = 0; f < config.firing_count; f++) {
    EchoScene scene;
    scene.element_x = model.element_x;
    scene.element_z = model.element_z;
    scene.cycles_per_fine = model.cycles_per_fine;
    scene.sigma_fine = model.sigma_fine;
    scene.amplitude_scale = 1.0;
    scene.scatterers = scatterers;
    jbf::Line line = make_line(config, 0, f);
    jbf::TxPlan plan = jbf::transmit_plan(config, line);
    std::vector<int64_t> edges(kElements, -1);
    for (int e = 0; e < kElements; e++)
      if (plan.delay[e] >= 0) edges[e] = plan.delay[e];
    std::vector<int> sign(kElements, 1);
    int64_t first = scene.add_firing(edges, sign, 0.0);
    if (first == INT64_MAX) continue;
    int64_t last = first + 4 * int64_t(longest_line(config)) + 64;
    for (int64_t frame = first; frame <= last; frame++)
      for (int e = 0; e < kElements; e++) {
        if (!carried[e]) continue;
        double value = scene.value(frame, e);
        level.peak = std::max(level.peak, std::fabs(value));
        sum += value * value;
        count++;
      }
  }
  level.rms = count ? std::sqrt(sum / double(count)) : 0.0;
  return level;
}

GainForecast forecast_gain(const jbf::Config& config, const EchoScene& scene, double tone) {
  jbf::Config unit = config;
  unit.out_gain = 0x0100;
  ModelFrame frame(unit, scene, 1, tone);
  GainForecast forecast;
  for (const jbf::LineResult& result : frame.run({})) {
    forecast.saturated |= result.saturated;
    for (size_t k = 0; k < result.i.size(); k++) {
      double ideal = std::hypot(result.ideal_i[k], result.ideal_q[k]);
      forecast.not_finite += !std::isfinite(ideal);
      if (std::isfinite(ideal)) forecast.ideal_peak = std::max(forecast.ideal_peak, ideal);
      forecast.exact_peak = std::max(forecast.exact_peak, std::hypot(double(result.i[k]), double(result.q[k])));
    }
  }
  long gain = std::lround(256.0 * kGainTarget / std::max(forecast.exact_peak, 1.0));
  forecast.gain = uint16_t(std::clamp(gain, 1L, 0xFFFFL));
  return forecast;
}

std::vector<BudgetRow> scene_budget_rows() {
  return {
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
}

std::vector<unsigned> LineBudget::masks() const {
  std::vector<unsigned> out;
  for (const BudgetRow& row : rows_) out.push_back(row.mask);
  return out;
}

void LineBudget::add(const std::string& where, const jbf::LineResult& result, unsigned beams, size_t count) {
  if (result.mixed_i.size() != rows_.size()) return;
  std::vector<Entry> line(beams);
  for (size_t row = 0; row < rows_.size(); row++) {
    size_t kept = std::min(count, result.mixed_i[row].size());
    std::vector<double> i(result.mixed_i[row].begin(), result.mixed_i[row].begin() + kept);
    std::vector<double> q(result.mixed_q[row].begin(), result.mixed_q[row].begin() + kept);
    std::vector<LineSnr> snr = beam_line_snr(result, beams, i, q);
    for (unsigned b = 0; b < beams; b++) line[b].db.push_back(snr[b].signal > 0.0 ? snr[b].db() : 999.0);
  }
  for (unsigned b = 0; b < beams; b++) {
    line[b].where = where + " beam " + std::to_string(b);
    entries_.push_back(line[b]);
  }
}

void LineBudget::print(const std::string& name) const {
  if (entries_.empty()) return;
  size_t judged = rows_.size() - 2;
  const Entry* worst = &entries_.front();
  for (const Entry& entry : entries_)
    if (entry.db[judged] < worst->db[judged]) worst = &entry;
  std::printf("%s: stage budget of the judged lines, from the frames the block received, on %s\n", name.c_str(),
              worst->where.c_str());
  for (size_t row = 0; row < rows_.size(); row++)
    std::printf("%s: %-42s %12.1f\n", name.c_str(), rows_[row].stage, std::min(worst->db[row], 999.0));
  std::fflush(stdout);
}

void print_scene_budget(const std::string& name, const jbf::Config& config, const EchoScene& scene, uint64_t noise_seed,
                        double tone) {
  std::vector<BudgetRow> list = scene_budget_rows();
  BudgetResult result = measure_budget(config, scene, list, noise_seed, tone);
  std::printf("%s: stage budget of the test frame in the model, bit-exact %.1f dB on the worst line (%s), %.1f dB "
              "over the frame, output peak %.0f (double precision %.0f)%s%s\n",
              name.c_str(), result.exact_worst, result.exact_where.c_str(), result.exact_frame, result.exact_peak,
              result.ideal_peak, result.saturated ? ", saturated" : "",
              result.out_of_window ? ", weighted pairs out of window" : "");
  std::printf("%s: %-42s %12s %12s %16s\n", name.c_str(), "Stage", "worst line", "frame", result.line_where.c_str());
  for (size_t row = 0; row < list.size(); row++)
    std::printf("%s: %-42s %12.1f %12.1f %16.1f\n", name.c_str(), list[row].stage, std::min(result.worst[row], 999.0),
                std::min(result.frame[row], 999.0), row < result.at_line.size() ? std::min(result.at_line[row], 999.0) : 0.0);
  std::fflush(stdout);
}

Outcome run_scenario(Env& env, const Args& args, Scenario& scenario, const ScenarioFinish& finish) {
  auto wall_start = std::chrono::steady_clock::now();
  Outcome outcome;
  jbf::Config& config = scenario.imaging;
  std::printf("%s: %u firings, array type %u, NCO step %u\n", scenario.name.c_str(), config.firing_count,
              config.array_type, config.nco_step);

  // Calibrate on the calibration probe, then image with each slot carrying its mapped element, both with the
  // gain trim of the probe's band and in the same output format
  scenario.calibration.out_wide = config.out_wide;
  setup_scene(env, scenario.calibration, "none", 0.0);
  trim_by_band(scenario.calibration, env.frontends.scene, scenario.name + " calibration");
  for (int slot = 0; slot < 128; slot++)
    env.frontends.slot_element[slot] = scenario.calibration.channel_map[slot] & 127;
  Bench bench(env);
  bench.dump_mismatches = args.number("dump", 0) != 0;
  bench.start(scenario.calibration);
  uint32_t offset = bench.calibrate(scenario.calibration);
  setup_scene(env, config, "none", 0.0);
  trim_by_band(config, env.frontends.scene, scenario.name);
  for (int slot = 0; slot < 128; slot++) env.frontends.slot_element[slot] = config.channel_map[slot] & 127;
  std::printf("%s: output samples in the %s format\n", scenario.name.c_str(), config.out_wide ? "wide" : "16-bit");

  // Scale the reflectors so that the strongest echo of the frame peaks at the front end at the level of the
  // accuracy figure
  EchoScene& scene = env.frontends.scene;
  scene.scatterers = scenario.scatterers;
  if (!scene.scatterers.empty()) {
    FieldLevel level = field_level(config, scene, scenario.scatterers);
    double echo_peak = 8192.0 * std::pow(10.0, kPointPeakDbfs / 20.0);
    double echo_scale = echo_peak / std::max(level.peak * scene.amplitude_scale, 1e-9);
    for (Scatterer& scatterer : scene.scatterers) scatterer.amplitude *= echo_scale;
    std::printf("%s: %zu point reflectors, strongest echo %.0f LSB at the front end, scaled by %.3f to %.0f LSB\n",
                scenario.name.c_str(), scene.scatterers.size(), level.peak * scene.amplitude_scale, echo_scale,
                echo_peak);
    env.expect(level.peak > 0.0, "the reflectors give no echo");
  } else {
    std::printf("%s: no point reflectors\n", scenario.name.c_str());
  }
  config.sys_offset = scenario.keep_sys_offset_zero ? 0 : offset;

  // Set the output gain from the model's frame of the same scene
  GainForecast gain = forecast_gain(config, scene, scenario.tone);
  config.out_gain = gain.gain;
  std::printf("%s: model frame at unit gain peaks at %.0f (bit-exact), %.1f (double precision), output gain 0x%04X "
              "for %.0f LSB\n",
              scenario.name.c_str(), gain.exact_peak, gain.ideal_peak, config.out_gain, kGainTarget);
  env.expect(!gain.saturated, "the model frame saturates at unit gain");
  env.expect(gain.not_finite == 0, "the double-precision model gave %zu samples that are not finite", gain.not_finite);
  if (args.number("budget", 0)) print_scene_budget(scenario.name, config, scene, env.frontends.noise_seed, scenario.tone);
  if (scenario.adjust) scenario.adjust(config);

  // One PRI for every entry, longer than any line, so that no firing waits
  unsigned pri = longest_line(config) + 2;
  for (unsigned f = 0; f < config.firing_count; f++) config.scan[config.firing[f].scan_index].pri = pri;
  std::printf("%s: SYS_OFFSET %u, output gain 0x%04X, read-lag margin %u rounds\n", scenario.name.c_str(),
              config.sys_offset, config.out_gain, config.read_lag);

  // Forecast of every line from the model alone
  uint64_t before_start = 0, entered = 0, predicted_oow = 0, disputed = 0;
  for (unsigned f = 0; f < config.firing_count; f++) {
    jbf::Line line;
    line.firing = config.firing[f];
    line.scan = config.scan[line.firing.scan_index];
    LineForecast forecast = forecast_line(config, line);
    std::printf("%s: line %u: mode %u origin %d angle %d tx angle %d focus %u, read lag %u, outer beam %.3f deg, "
                "%llu weighted pairs, %llu before the start, %llu out of window (first at sample %d), %llu where "
                "the bench model's ring rule differs, %llu aperture entries, latest tap %+.0f rounds from the newest sample\n",
                scenario.name.c_str(), f, line.firing.mode, line.firing.origin, line.firing.angle, line.scan.tx_angle,
                line.firing.focus, forecast.read_lag, forecast.edge_angle / 128.0,
                static_cast<unsigned long long>(forecast.weighted),
                static_cast<unsigned long long>(forecast.before_start),
                static_cast<unsigned long long>(forecast.out_of_window),
                forecast.first_out_of_window == UINT32_MAX ? -1 : int(forecast.first_out_of_window),
                static_cast<unsigned long long>(forecast.disputed), static_cast<unsigned long long>(forecast.entered),
                forecast.worst_excess_rounds);
    if (forecast.unfit || forecast.on_round || forecast.past_round)
      std::printf("%s: line %u: lag range %s, %llu weighted pairs with a held tap on their own round, %llu with a tap "
                  "on the round after\n",
                  scenario.name.c_str(), f, forecast.unfit ? "reported" : "fits",
                  static_cast<unsigned long long>(forecast.on_round),
                  static_cast<unsigned long long>(forecast.past_round));
    before_start += forecast.before_start;
    entered += forecast.entered;
    predicted_oow += forecast.out_of_window;
    disputed += forecast.disputed;
    outcome.forecasts.push_back(forecast);
  }

  // The frame, from clean counters
  jbf_checker::delay_summary() = jbf_checker::DelaySummary{};
  bench.apply(config);
  env.write(JBF_OOW_COUNT, 0);
  env.write(JBF_ERR, kErrAll);
  env.frontends.tone_amplitude = scenario.tone;
  env.frontends.tone_cycles_per_frame = config.nco_step / 65536.0;

  // The first firing waits a whole PRI from the calibration shot
  uint64_t budget = 200000 + uint64_t(pri + 8) * 64;
  for (unsigned f = 0; f < config.firing_count; f++) budget += uint64_t(config.scan[config.firing[f].scan_index].pri + 8) * 64;
  env.watchdog_cycles = std::max<uint64_t>(env.watchdog_cycles, env.cycle_count + budget + 100000);
  size_t first_packet = env.parser.packets.size();
  size_t first_report = bench.reports.size();
  bench.run_single_frame(budget);
  env.cycle(200);

  // Packets: one per firing, nothing dropped, truncated or clamped, each in the programmed format
  env.expect(env.parser.packets.size() - first_packet == config.firing_count, "%zu packets for %u firings",
             env.parser.packets.size() - first_packet, config.firing_count);
  size_t clipped = 0;
  for (size_t k = first_packet; k < env.parser.packets.size(); k++) {
    const jbf::Packet& packet = env.parser.packets[k];
    env.expect(!packet.trailer.truncated && packet.header.dropped == 0, "packet %zu truncated or after a drop", k);
    env.expect(packet.wide() == config.out_wide, "packet %zu in the %s format, POST.WIDE %d", k,
               packet.wide() ? "wide" : "16-bit", config.out_wide);
    clipped += packet.trailer.clipped;
    outcome.any_trailer_oow |= packet.trailer.out_of_window;
    outcome.trailer_oow.push_back(packet.trailer.out_of_window);
    outcome.trailer_lag_range.push_back(packet.trailer.lag_range);
  }
  outcome.oow_count = env.read(JBF_OOW_COUNT);
  uint32_t err = env.read(JBF_ERR);
  outcome.err = err;
  std::printf("%s: %zu packets marked clipped, ERR.CLIPPED %d, %llu values clamped in the model's demodulator\n",
              scenario.name.c_str(), clipped, bool(err & kErrClipped),
              static_cast<unsigned long long>(bench.model.demod_clamps()));
  env.expect(clipped == 0 && bench.model.demod_clamps() == 0, "%zu packets marked clipped, %llu values clamped in the "
             "model at the gain trim of the rule", clipped, static_cast<unsigned long long>(bench.model.demod_clamps()));
  env.expect(env.read(JBF_DROP_COUNT) == 0, "DROP_COUNT not zero");
  env.expect(env.read(JBF_TRUNC_COUNT) == 0, "TRUNC_COUNT not zero");
  uint32_t allowed = scenario.expect_out_of_window ? JBF_ERR_OUT_OF_WINDOW_MASK : 0u;
  if (scenario.expect_lag_range) allowed = JBF_ERR_OUT_OF_WINDOW_MASK | kErrLagRange;
  env.expect((err & ~allowed) == 0, "ERR 0x%03X after the frame", err);

  // Lag-range reports against the model, line by line
  bool any_unfit = false;
  for (const LineForecast& forecast : outcome.forecasts) any_unfit |= forecast.unfit;
  env.expect(any_unfit == scenario.expect_lag_range, "the model reports %s line whose spread does not fit the ring",
             any_unfit ? "a" : "no");
  env.expect(bool(err & kErrLagRange) == any_unfit, "ERR.LAG_RANGE %d, model %d", bool(err & kErrLagRange), any_unfit);
  for (size_t k = 0; k < outcome.trailer_lag_range.size() && k < outcome.forecasts.size(); k++)
    env.expect(outcome.trailer_lag_range[k] == outcome.forecasts[k].unfit, "packet %zu lag-range flag %d, model %d",
               k, bool(outcome.trailer_lag_range[k]), bool(outcome.forecasts[k].unfit));

  // Every pair the model loses, and every line the design marks out of window, is on a reported line
  for (size_t k = 0; k < outcome.forecasts.size(); k++) {
    const LineForecast& forecast = outcome.forecasts[k];
    bool reported = k < outcome.trailer_lag_range.size() && outcome.trailer_lag_range[k];
    if (forecast.out_of_window > 0) {
      env.expect(forecast.unfit, "line %zu loses %llu weighted pairs, but the model says it fits the ring", k,
                 static_cast<unsigned long long>(forecast.out_of_window));
      env.expect(reported, "line %zu loses %llu weighted pairs, but its trailer has no lag-range flag", k,
                 static_cast<unsigned long long>(forecast.out_of_window));
    }
    bool marked = k < outcome.trailer_oow.size() && outcome.trailer_oow[k];
    env.expect(!marked || reported, "packet %zu is marked out of window without a lag-range flag", k);
  }

  // Out-of-window events against the forecast
  std::printf("%s: OOW_COUNT %u, forecast %llu weighted pairs out of window\n", scenario.name.c_str(),
              outcome.oow_count, static_cast<unsigned long long>(predicted_oow));
  if (scenario.ring_edge_taps)
    std::printf("%s: %llu weighted pairs read a tap past the held range that Echo ring, Limits guarantees\n",
                scenario.name.c_str(), static_cast<unsigned long long>(disputed));
  else
    env.expect(disputed == 0, "%llu weighted pairs read a tap that the bench model classifies differently from Echo ring",
               static_cast<unsigned long long>(disputed));
  if (scenario.expect_out_of_window) {
    env.expect(predicted_oow > 0, "the geometry was meant to leave the ring, but the model forecasts no loss");
    env.expect(outcome.oow_count > 0, "OOW_COUNT is zero");
    env.expect(outcome.oow_count == predicted_oow, "OOW_COUNT %u, forecast %llu pairs", outcome.oow_count,
               static_cast<unsigned long long>(predicted_oow));
    env.expect((err & JBF_ERR_OUT_OF_WINDOW_MASK) != 0, "ERR.OUT_OF_WINDOW not raised");
    env.expect(outcome.any_trailer_oow, "no trailer marked out of window");
  } else if (scenario.expect_lag_range) {
    env.expect(outcome.oow_count == predicted_oow, "OOW_COUNT %u, forecast %llu pairs", outcome.oow_count,
               static_cast<unsigned long long>(predicted_oow));
    env.expect(bool(err & JBF_ERR_OUT_OF_WINDOW_MASK) == (predicted_oow > 0), "ERR.OUT_OF_WINDOW %d, forecast %llu pairs",
               bool(err & JBF_ERR_OUT_OF_WINDOW_MASK), static_cast<unsigned long long>(predicted_oow));
  } else {
    env.expect(predicted_oow == 0, "the model forecasts %llu weighted pairs out of window for a legal geometry",
               static_cast<unsigned long long>(predicted_oow));
    env.expect(outcome.oow_count == 0, "OOW_COUNT %u for a legal geometry", outcome.oow_count);
    env.expect(!outcome.any_trailer_oow, "a trailer is marked out of window");
  }
  env.expect(before_start >= scenario.min_before_start, "%llu weighted pairs before the start, wanted at least %llu",
             static_cast<unsigned long long>(before_start),
             static_cast<unsigned long long>(scenario.min_before_start));
  env.expect(entered >= scenario.min_entered, "%llu aperture entries, wanted at least %llu",
             static_cast<unsigned long long>(entered), static_cast<unsigned long long>(scenario.min_entered));

  // Samples against the bit-exact and double-precision models
  env.expect(bench.samples_compared > 0, "no samples compared");
  std::printf("%s: %llu samples compared, %llu bit-exact mismatches, peak %.0f\n", scenario.name.c_str(),
              static_cast<unsigned long long>(bench.samples_compared),
              static_cast<unsigned long long>(bench.exact_mismatches), bench.peak_magnitude);
  env.expect(bench.exact_mismatches == 0, "%llu samples differ from the bit-exact model",
             static_cast<unsigned long long>(bench.exact_mismatches));

  // Judge the whole output and every line and beam against the double-precision model with exact geometry
  SceneJudge judge(scenario.name);
  for (size_t k = first_report; k < bench.reports.size(); k++)
    judge.add("line " + std::to_string(bench.lines[bench.reports[k].packet].firing_index), bench.reports[k].beams);
  std::printf("%s: over the frame %.1f dB against the unquantized delays of the Geometry section\n",
              scenario.name.c_str(), bench.snr_db());
  judge.judge(env, scenario.snr_check);

  // Delays used against the exact geometry, from the bound checker
  const jbf_checker::DelaySummary& delays = jbf_checker::delay_summary();
  std::printf("%s: %llu delays checked from 5 mm, worst error %.3f fine units (%.4f RF sample) at beam %d sample %d "
              "slot %d; %llu nearer, worst %.3f; %llu outside the limits\n",
              scenario.name.c_str(), static_cast<unsigned long long>(delays.checked), delays.worst,
              delays.worst / 128.0, delays.worst_beam, delays.worst_sample, delays.worst_slot,
              static_cast<unsigned long long>(delays.near), delays.worst_near,
              static_cast<unsigned long long>(delays.outside));
  env.expect(delays.checked > 0, "no delay checked from 5 mm");
  env.expect(delays.worst <= 8.0, "worst delay error %.3f fine units above 1/16 RF sample", delays.worst);
  env.expect(delays.outside == 0, "%llu pairs outside the limits of the Geometry section",
             static_cast<unsigned long long>(delays.outside));
  if (finish) finish(outcome);
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
  std::printf("%s: %.1f s of wall-clock time, %llu cycles\n", scenario.name.c_str(), seconds,
              static_cast<unsigned long long>(env.cycle_count));
  return outcome;
}

Scenario scenario_on(const char* name, const jbf::Config& probe, const Args& args) {
  Scenario scenario;
  scenario.name = name;
  scenario.calibration = calibration_for(probe, 15.0);
  scenario.imaging = probe;
  scenario.imaging.out_wide = args.number("wide", 1) != 0;
  scenario.snr_check = args.number("snr_check", 1) != 0;
  return scenario;
}

}  // namespace tb
