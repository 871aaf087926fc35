// Sector, curved, plane-wave and diverging-wave scans and the ring limits

#include <algorithm>
#include <chrono>
#include <cmath>
#include <string>
#include <vector>

#include "../../sw/jbf_regs.h"
#include "../checkers/jbf_checker_model.h"
#include "../model/jbf_stages.h"
#include "tb_bench.h"
#include "tb_program.h"

namespace tb {

namespace {

constexpr double kFinePerMm = jbf::kFinePerMetre * 1e-3;
constexpr double kFocusStep = 64.0 * 128.0;  // fine units per focus step

int32_t fine(double mm) { return int32_t(std::lround(mm * kFinePerMm)); }
unsigned focus_units(double mm) { return unsigned(std::lround(mm * kFinePerMm / kFocusStep)); }
int quarter_degrees(double degrees) { return int(std::lround(degrees * 4.0)); }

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
  for (int e = 0; e < 128; e++) config.element_x[e] = int32_t(std::lround((e - 63.5) * pitch_fine));
  return config;
}

// Phased array of 64 elements at half a wavelength; the upper 64 slots carry the same elements again
jbf::Config phased_probe(double centre_mhz) {
  jbf::Config config = base_config(centre_mhz);
  config.array_type = jbf::kPhased;
  config.element_last = 63;
  double pitch = 0.5 * 128.0 * jbf::kRfRate / (centre_mhz * 1e6);
  for (int e = 0; e < 64; e++) config.element_x[e] = int32_t(std::lround((e - 31.5) * pitch));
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
    config.element_x[e] = int32_t(std::lround(radius * std::sin(arc)));
    config.element_z[e] = int32_t(std::lround(radius * std::cos(arc) - radius));
  }
  return config;
}

jbf::ScanEntry scan_entry(unsigned beams, unsigned spacing, unsigned depth, int tx_angle = 0) {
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

// What the model predicts for a line before it runs, from the Geometry, Apodization and Echo ring sections
struct LineForecast {
  uint64_t weighted = 0;
  uint64_t before_start = 0;     // weighted pairs with a tap before the firing's first sample
  uint64_t out_of_window = 0;    // weighted pairs with a tap the ring does not hold
  uint64_t disputed = 0;         // weighted pairs with a tap where the ring rule of the bench model differs
  uint64_t entered = 0;          // pairs whose element enters the aperture after sample 0
  unsigned first_out_of_window = UINT32_MAX;
  unsigned read_lag = 0;
  double worst_excess_rounds = -1e9;  // latest tap beyond the newest sample, rounds
  int edge_angle = 0;                 // outermost beam angle, 1/128 degree
};

// The newest index of a channel that a pair of slot s sees in its own round R, after the write
// timing of Demodulation and the C/2-cycle hold of Echo ring
int64_t newest_seen(int64_t round, unsigned slot, int channel) {
  int q = channel % 4;
  int arrival = 16 * int(slot) + channel + 36;
  int write = 16 * q + 4 * (channel / 4) + 26;
  return arrival - write >= 8 ? round : round - 1;
}

LineForecast forecast_line(const jbf::Config& config, const jbf::Line& line) {
  LineForecast forecast;
  jbf::TxPlan plan = jbf::transmit_plan(config, line);
  jbf::LineGeometry geometry(config, line, plan.t0, 0);
  jbf::ApodTerms terms = jbf::apod_terms(config);
  forecast.read_lag = geometry.read_lag();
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
        jbf::ApodResult apod = jbf::apodize(config, terms, element, n, pair.range, point.x, point.z, point.center_x,
                                            point.ideal_center_x);
        if (apod.in_aperture && !inside[b][slot] && n > 0) forecast.entered++;
        inside[b][slot] = apod.in_aperture;
        if (!apod.in_aperture || apod.dead || apod.weight == 0) continue;
        forecast.weighted++;
        int64_t newest = newest_seen(round, b, slot % 16);
        bool before = false, outside = false, disputed = false;
        for (int t = 0; t < 4; t++) {
          if ((pair.tap_before_start >> t) & 1) {
            before = true;
            continue;
          }
          int64_t index = pair.window_index + t;
          bool held = index <= newest && index >= newest - 255;
          outside |= !held;
          disputed |= held != (index >= round - 255 && index <= round - 2);
          forecast.worst_excess_rounds = std::max(forecast.worst_excess_rounds, double(index - newest));
        }
        forecast.before_start += before;
        forecast.disputed += disputed;
        if (outside) {
          forecast.out_of_window++;
          forecast.first_out_of_window = std::min(forecast.first_out_of_window, n);
        }
      }
    }
  }
  return forecast;
}

// One imaging frame through the top with every check of the bench
struct Scenario {
  std::string name;
  jbf::Config imaging;
  jbf::Config calibration;
  std::vector<Scatterer> scatterers;
  bool keep_sys_offset_zero = false;  // program SYS_OFFSET 0 after calibrating
  double tone = 0.0;                  // continuous wave into every channel after calibration
  bool expect_out_of_window = false;
  bool snr_check = true;
  uint64_t min_before_start = 0;
  uint64_t min_entered = 0;
  double gain_peak = 8000.0;
  double echo_scale = 1.0;  // echo level relative to the focused calibration scene
};

struct Outcome {
  std::vector<LineForecast> forecasts;
  uint32_t oow_count = 0;
  bool any_trailer_oow = false;
};

Outcome run_scenario(Env& env, const Args& args, Scenario& scenario) {
  auto wall_start = std::chrono::steady_clock::now();
  Outcome outcome;
  jbf::Config& config = scenario.imaging;
  std::printf("%s: %u firings, array type %u, NCO step %u\n", scenario.name.c_str(), config.firing_count,
              config.array_type, config.nco_step);

  // Calibrate on the calibration probe, then image with each slot carrying its mapped element
  setup_scene(env, scenario.calibration, "none", 0.0);
  for (int slot = 0; slot < 128; slot++)
    env.frontends.slot_element[slot] = scenario.calibration.channel_map[slot] & 127;
  Bench bench(env);
  bench.dump_mismatches = args.number("dump", 0) != 0;
  bench.start(scenario.calibration);
  uint32_t offset = bench.calibrate(scenario.calibration);
  setup_scene(env, config, "none", 0.0);
  env.frontends.scene.scatterers = scenario.scatterers;
  env.frontends.scene.amplitude_scale *= scenario.echo_scale;
  for (int slot = 0; slot < 128; slot++) env.frontends.slot_element[slot] = config.channel_map[slot] & 127;
  std::printf("%s: %zu point reflectors\n", scenario.name.c_str(), scenario.scatterers.size());
  config.sys_offset = scenario.keep_sys_offset_zero ? 0 : offset;
  double gain = 256.0 * scenario.gain_peak / std::max(1.0, bench.calibration_peak);
  config.out_gain = uint16_t(std::clamp(std::lround(gain), 1L, 0xFFFFL));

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
  env.write(JBF_ERR, 0x3FF);
  env.frontends.tone_amplitude = scenario.tone;
  env.frontends.tone_cycles_per_frame = config.nco_step / 65536.0;

  // The first firing waits a whole PRI from the calibration shot
  uint64_t budget = 200000 + uint64_t(pri + 8) * 64;
  for (unsigned f = 0; f < config.firing_count; f++) budget += uint64_t(config.scan[config.firing[f].scan_index].pri + 8) * 64;
  env.watchdog_cycles = std::max<uint64_t>(env.watchdog_cycles, env.cycle_count + budget + 100000);
  size_t first_packet = env.parser.packets.size();
  bench.run_single_frame(budget);
  env.cycle(200);

  // Packets: one per firing, nothing dropped or truncated
  env.expect(env.parser.packets.size() - first_packet == config.firing_count, "%zu packets for %u firings",
             env.parser.packets.size() - first_packet, config.firing_count);
  for (size_t k = first_packet; k < env.parser.packets.size(); k++) {
    const jbf::Packet& packet = env.parser.packets[k];
    env.expect(!packet.trailer.truncated && packet.header.dropped == 0, "packet %zu truncated or after a drop", k);
    outcome.any_trailer_oow |= packet.trailer.out_of_window;
  }
  outcome.oow_count = env.read(JBF_OOW_COUNT);
  uint32_t err = env.read(JBF_ERR);
  env.expect(env.read(JBF_DROP_COUNT) == 0, "DROP_COUNT not zero");
  env.expect(env.read(JBF_TRUNC_COUNT) == 0, "TRUNC_COUNT not zero");
  uint32_t allowed = scenario.expect_out_of_window ? JBF_ERR_OUT_OF_WINDOW_MASK : 0u;
  env.expect((err & ~allowed) == 0, "ERR 0x%03X after the frame", err);

  // Out-of-window events against the forecast
  std::printf("%s: OOW_COUNT %u, forecast %llu weighted pairs out of window\n", scenario.name.c_str(),
              outcome.oow_count, static_cast<unsigned long long>(predicted_oow));
  env.expect(disputed == 0, "%llu weighted pairs read a tap that the bench model classifies differently from Echo ring",
             static_cast<unsigned long long>(disputed));
  if (scenario.expect_out_of_window) {
    env.expect(predicted_oow > 0, "the geometry was meant to leave the ring, but the model forecasts no loss");
    env.expect(outcome.oow_count > 0, "OOW_COUNT is zero");
    env.expect(outcome.oow_count == predicted_oow, "OOW_COUNT %u, forecast %llu pairs", outcome.oow_count,
               static_cast<unsigned long long>(predicted_oow));
    env.expect((err & JBF_ERR_OUT_OF_WINDOW_MASK) != 0, "ERR.OUT_OF_WINDOW not raised");
    env.expect(outcome.any_trailer_oow, "no trailer marked out of window");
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
  double snr = bench.snr_db();
  std::printf("%s: %llu samples compared, %llu bit-exact mismatches, peak %.0f\n", scenario.name.c_str(),
              static_cast<unsigned long long>(bench.samples_compared),
              static_cast<unsigned long long>(bench.exact_mismatches), bench.peak_magnitude);
  std::printf("%s: SNR %.1f dB against the double-precision model, %.1f dB against exact geometry\n",
              scenario.name.c_str(), snr, bench.exact_geometry_snr_db());
  env.expect(bench.exact_mismatches == 0, "%llu samples differ from the bit-exact model",
             static_cast<unsigned long long>(bench.exact_mismatches));
  if (scenario.snr_check) env.expect(snr >= 70.0, "SNR %.1f dB below 70 dB", snr);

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
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
  std::printf("%s: %.1f s of wall-clock time, %llu cycles\n", scenario.name.c_str(), seconds,
              static_cast<unsigned long long>(env.cycle_count));
  return outcome;
}

// Use case 2: sector lines of a phased array, four MLA beams each
void test_sector(Env& env, const Args& args) {
  Scenario scenario;
  scenario.name = "sector";
  unsigned depth = unsigned(args.number("depth", 400));
  double focus_mm = double(args.number("focus_mm", 21));
  unsigned spacing = unsigned(args.number("spacing", 32));
  jbf::Config probe = phased_probe(2.5);
  scenario.calibration = calibration_for(probe, 15.0);
  jbf::Config& config = scenario.imaging;
  config = probe;
  config.scan[0] = scan_entry(4, spacing, depth);
  for (double degrees : {-45.0, 0.0, 45.0})
    config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, quarter_degrees(degrees), focus_units(focus_mm)));
  config.firing_count = unsigned(config.firing.size());
  add_polar_points(scenario.scatterers, 0.0, {-45.0, 0.0, 45.0}, {12.0, 25.0, 60.0, 120.0, 200.0, 280.0}, depth);
  scenario.snr_check = args.number("snr_check", 1) != 0;
  run_scenario(env, args, scenario);
}

// Focused B-mode on a curved array with a directivity limit
void test_curved(Env& env, const Args& args) {
  Scenario scenario;
  scenario.name = "curved";
  unsigned depth = unsigned(args.number("depth", 400));
  jbf::Config probe = curved_probe(60.0, 0.45, 3.5);
  scenario.calibration = calibration_for(probe, 15.0);
  jbf::Config& config = scenario.imaging;
  config = probe;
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
  scenario.snr_check = args.number("snr_check", 1) != 0;
  run_scenario(env, args, scenario);
}

// Use case 3: one frame of plane waves at up to 16 angles on a linear array
void test_plane(Env& env, const Args& args) {
  Scenario scenario;
  scenario.name = "plane";
  unsigned depth = unsigned(args.number("depth", 128));
  unsigned angles = unsigned(args.number("angles", 16));
  jbf::Config probe = linear_probe(0.3 * kFinePerMm, 5.0);
  scenario.calibration = calibration_for(probe, 15.0);
  jbf::Config& config = scenario.imaging;
  config = probe;
  for (unsigned f = 0; f < angles; f++) {
    double degrees = angles == 1 ? 0.0 : -15.0 + 30.0 * f / (angles - 1);
    config.scan[f] = scan_entry(4, 32, depth, quarter_degrees(degrees));
    config.firing.push_back(firing_entry(jbf::kPlane, f, 0, quarter_degrees(degrees), 0));
  }
  config.firing_count = angles;
  add_polar_points(scenario.scatterers, 0.0, {-5.0, 0.0, 5.0}, {6.0, 8.0, 20.0, 40.0}, depth);
  scenario.snr_check = args.number("snr_check", 1) != 0;
  scenario.echo_scale = 8.0;
  scenario.gain_peak = 2 * 8000.0;
  run_scenario(env, args, scenario);
}

// Use case 3: one frame of diverging waves at up to 16 angles on the phased array
void test_diverging(Env& env, const Args& args) {
  Scenario scenario;
  scenario.name = "diverging";
  unsigned depth = unsigned(args.number("depth", 200));
  unsigned angles = unsigned(args.number("angles", 16));
  jbf::Config probe = phased_probe(2.5);
  scenario.calibration = calibration_for(probe, 15.0);
  jbf::Config& config = scenario.imaging;
  config = probe;
  for (unsigned f = 0; f < angles; f++) {
    double degrees = angles == 1 ? 0.0 : -45.0 + 90.0 * f / (angles - 1);
    config.scan[f] = scan_entry(4, 64, depth, quarter_degrees(degrees));
    config.firing.push_back(firing_entry(jbf::kDiverging, f, 0, quarter_degrees(degrees), focus_units(10.0)));
  }
  config.firing_count = angles;
  add_polar_points(scenario.scatterers, 0.0, {-30.0, 0.0, 30.0}, {13.0, 15.0, 40.0, 90.0}, depth);
  scenario.snr_check = args.number("snr_check", 1) != 0;
  scenario.echo_scale = 8.0;
  scenario.gain_peak = 2 * 8000.0;
  run_scenario(env, args, scenario);
}

// Four beams of a phased array at the widest MLA spacing with a deep focus, with no read-lag margin
void test_wide_mla(Env& env, const Args& args) {
  Scenario scenario;
  scenario.name = "wide_mla";
  unsigned depth = unsigned(args.number("depth", 1300));
  double focus_mm = double(args.number("focus_mm", 100));
  unsigned lines = unsigned(args.number("lines", 1));
  jbf::Config probe = phased_probe(2.5);
  scenario.calibration = calibration_for(probe, 15.0);
  jbf::Config& config = scenario.imaging;
  config = probe;
  config.scan[0] = scan_entry(4, 255, depth);
  config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, 0, focus_units(focus_mm)));
  if (lines > 1) config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, quarter_degrees(30.0), focus_units(focus_mm)));
  config.firing_count = unsigned(config.firing.size());
  config.read_lag = unsigned(args.number("read_lag", 0));
  add_polar_points(scenario.scatterers, 0.0, {-6.0, 0.0, 6.0, 24.0, 30.0, 36.0}, {15.0, 60.0, 95.0, 105.0, 140.0,
                   160.0, 250.0}, depth);
  scenario.snr_check = args.number("snr_check", 1) != 0;
  run_scenario(env, args, scenario);
}

// Lines steered to +45 degrees from both ends of a 40 mm linear array at F/2
void test_linear_ends(Env& env, const Args& args) {
  Scenario scenario;
  scenario.name = "linear_ends";
  unsigned depth = unsigned(args.number("depth", 600));
  double focus_mm = double(args.number("focus_mm", 300));
  jbf::Config probe = linear_probe(40.0 / 128.0 * kFinePerMm, 5.0);
  scenario.calibration = calibration_for(probe, 15.0);
  jbf::Config& config = scenario.imaging;
  config = probe;
  config.fnumber = 0x20;
  config.tx_aperture = uint32_t(std::lround(focus_units(focus_mm) * kFocusStep / 4.0));
  config.scan[0] = scan_entry(4, 32, depth);
  int end = int(std::lround(fine(20.0) / 256.0));
  for (int origin : {-end, end})
    config.firing.push_back(firing_entry(jbf::kFocused, 0, origin, quarter_degrees(45.0), focus_units(focus_mm)));
  config.firing_count = 2;
  add_polar_points(scenario.scatterers, -20.0, {45.0}, {30.0, 100.0, 250.0}, depth);
  add_polar_points(scenario.scatterers, 20.0, {45.0}, {30.0, 100.0, 250.0}, depth);
  scenario.snr_check = args.number("snr_check", 1) != 0;
  run_scenario(env, args, scenario);
}

// MLA beams that start before the firing's own time zero: a single element fires at the origin with a
// focus 2.6 mm away at 60 degrees, and the beams on the far side see delays before the fire
void test_before_start(Env& env, const Args& args) {
  Scenario scenario;
  scenario.name = "before_start";
  unsigned depth = unsigned(args.number("depth", 128));
  jbf::Config probe = linear_probe(256.0, 5.0);
  for (int e = 0; e < 128; e++) probe.element_x[e] = (e - 64) * 256;
  scenario.calibration = calibration_for(probe, 15.0);
  jbf::Config& config = scenario.imaging;
  config = probe;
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
  scenario.gain_peak = 3000.0;
  scenario.snr_check = false;
  scenario.min_before_start = 1;
  add_polar_points(scenario.scatterers, 0.0, {0.0}, {6.0}, depth);
  run_scenario(env, args, scenario);
}

// Elements spread over 83 mm, more than the ring holds: the near elements' samples are overwritten
// before the far elements' arrive, so those pairs are lost and flagged
void test_past_ring(Env& env, const Args& args) {
  Scenario scenario;
  scenario.name = "past_ring";
  unsigned depth = unsigned(args.number("depth", 128));
  jbf::Config probe = linear_probe(2048.0, 5.0);
  scenario.calibration = calibration_for(linear_probe(0.3 * kFinePerMm, 5.0), 15.0);
  jbf::Config& config = scenario.imaging;
  config = probe;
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
  scenario.gain_peak = 3000.0;
  scenario.snr_check = false;
  scenario.expect_out_of_window = true;
  add_polar_points(scenario.scatterers, origin * 256.0 / kFinePerMm, {0.0}, {6.0, 8.0}, depth);
  run_scenario(env, args, scenario);
}

// Elements enter a Hann aperture at F/1.5 sample by sample, with a dead element inside it
void test_aperture_entry(Env& env, const Args& args) {
  Scenario scenario;
  scenario.name = "aperture_entry";
  unsigned depth = unsigned(args.number("depth", 256));
  jbf::Config probe = linear_probe(0.3 * kFinePerMm, 5.0);
  scenario.calibration = calibration_for(probe, 15.0);
  jbf::Config& config = scenario.imaging;
  config = probe;
  config.fnumber = 0x18;
  config.dead[66] = true;
  config.tx_aperture = uint32_t(fine(4.0));
  config.scan[0] = scan_entry(2, 64, depth);
  config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, 0, focus_units(12.0)));
  config.firing.push_back(firing_entry(jbf::kFocused, 0, 16, quarter_degrees(10.0), focus_units(12.0)));
  config.firing_count = 2;
  scenario.tone = 600.0;
  scenario.snr_check = args.number("snr_check", 1) != 0;
  scenario.min_entered = 100;
  add_polar_points(scenario.scatterers, 0.0, {0.0, 5.0}, {6.0, 12.0, 18.0}, depth);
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
