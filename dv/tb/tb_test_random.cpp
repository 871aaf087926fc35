// Random legal configurations against the bit-exact model

#include <algorithm>
#include <cmath>
#include <numeric>

#include "../../sw/jbf_regs.h"
#include "tb_budget.h"
#include "tb_program.h"
#include "tb_scan.h"
#include "tb_scenario.h"
#include "tb_tests.h"

namespace tb {

namespace {

constexpr double kFullScale = 8192.0;

class Draw {
 public:
  Draw(std::mt19937_64& rng, const Args& args) : rng_(rng), args_(args) {}
  long integer(long low, long high) { return low + long(rng_() % uint64_t(high - low + 1)); }
  double real(double low, double high) { return std::uniform_real_distribution<double>(low, high)(rng_); }
  // Draw unless a plusarg forces it
  long pick(const char* name, long low, long high) { return args_.number(name, integer(low, high)); }

 private:
  std::mt19937_64& rng_;
  const Args& args_;
};

jbf::Config random_config(Env& env, const Args& args) {
  Draw draw(env.rng, args);
  jbf::Config config;
  const char* type_names[] = {"linear", "curved", "phased"};

  // Lay out the probe
  config.array_type = unsigned(draw.pick("array", 0, 2));
  unsigned elements = unsigned(draw.pick("elements", 64, 128));
  config.element_last = elements - 1;
  double pitch_mm = config.array_type == jbf::kPhased ? draw.real(0.1, 0.2) : draw.real(0.2, 0.45);
  double radius_mm = draw.real(25.0, 60.0);
  double arc_step = pitch_mm / radius_mm;
  for (int e = 0; e < 128; e++) {
    double offset = e - (elements - 1) / 2.0;
    if (config.array_type == jbf::kCurved)
      jbf::place_element(config, e, radius_mm * std::sin(offset * arc_step) * kFinePerMm,
                         (radius_mm * std::cos(offset * arc_step) - radius_mm) * kFinePerMm);
    else
      jbf::place_element(config, e, offset * pitch_mm * kFinePerMm, 0.0);
  }
  if (config.array_type == jbf::kCurved) config.curve_radius = uint32_t(std::lround(radius_mm * kFinePerMm));

  // Draw the receive settings
  double centre_mhz = draw.real(2.5, 7.0);
  config.nco_step = uint16_t(std::lround(centre_mhz * 1e6 / jbf::kRfRate * 65536.0));
  config.dc_shift = draw.integer(0, 2) == 0 ? 0 : unsigned(draw.integer(1, 10));
  config.fnumber = unsigned(draw.pick("fnumber", 0x10, 0x40));
  config.window = unsigned(draw.pick("window", 0, 2));
  config.tukey_taper = unsigned(draw.integer(32, 224));
  double limit_degrees = draw.real(30.0, 80.0);
  long cos_limit = draw.integer(0, 1) ? std::lround(std::cos(limit_degrees * M_PI / 180.0) * 65536.0) : 0;
  config.cos_limit = uint16_t(args.number("cos", cos_limit));
  config.read_lag = unsigned(draw.integer(0, 3));
  config.sys_offset = uint32_t(draw.integer(0, 2000));
  config.decim_log2 = unsigned(draw.pick("decim", 0, 3));
  config.out_gain = uint16_t(args.number("gain", std::lround(std::exp2(draw.real(8.0, 14.0)))));
  config.tx_aperture = draw.integer(0, 1) ? 0 : uint32_t(draw.real(5.0, 20.0) * kFinePerMm);
  for (uint16_t& trim : config.gain_trim) trim = uint16_t(draw.integer(0x300, 0x500));

  // Mark dead elements, shuffle the map
  unsigned dead = unsigned(draw.pick("dead", 0, 6));
  for (unsigned k = 0; k < dead; k++) config.dead[draw.integer(0, elements - 1)] = true;
  if (draw.pick("map", 0, 1)) {
    std::vector<uint8_t> map(128);
    std::iota(map.begin(), map.end(), 0);
    std::shuffle(map.begin(), map.end(), env.rng);
    std::copy(map.begin(), map.end(), config.channel_map.begin());
  }
  for (int slot = 0; slot < 128; slot++) env.frontends.slot_element[slot] = config.channel_map[slot];

  // Draw the patterns
  unsigned half = unsigned(std::lround(600.0 / centre_mhz / 2.0));
  for (jbf::Pattern& pattern : config.pattern) {
    pattern.length = unsigned(draw.integer(1, 6));
    pattern.half_cycle = unsigned(draw.integer(half - half / 4, half + half / 4));
    for (unsigned h = 0; h < pattern.length; h++) pattern.level[h] = uint8_t(draw.integer(0, 5) == 0 ? 0 : 1 + (h & 1));
    pattern.level[draw.integer(0, pattern.length - 1)] = 1;
    pattern.centroid = pattern.length * pattern.half_cycle / 2;
  }

  // Draw scan entries and firings
  // The post filter delays output m by 15 (D - 1) input samples, so lines outlast it
  unsigned delay = 15u * ((1u << config.decim_log2) - 1u);
  unsigned depth_low = delay + 32;
  for (unsigned s = 0; s < 4; s++) {
    jbf::ScanEntry& scan = config.scan[s];
    scan.beams = unsigned(draw.pick("beams", 1, 4));
    scan.mla_spacing = unsigned(config.array_type == jbf::kLinear ? draw.integer(8, 40) : draw.integer(16, 96));
    scan.depth = unsigned(draw.pick("depth", depth_low, depth_low + 80));
    scan.pattern = s;
    int steer = int(args.number("steer", config.array_type == jbf::kPhased ? 180 : config.array_type == jbf::kCurved ? 20 : 60));
    scan.tx_angle = int(draw.integer(-steer, steer));
  }
  config.firing_count = unsigned(draw.pick("lines", 2, 4));
  double span_fine = (elements - 1) / 2.0 * pitch_mm * kFinePerMm * 0.7;
  for (unsigned f = 0; f < config.firing_count; f++) {
    jbf::FiringEntry entry;
    entry.mode = unsigned(draw.pick("mode", 0, 2));
    entry.scan_index = unsigned(draw.integer(0, 3));
    if (config.array_type == jbf::kLinear) entry.origin = int(draw.real(-span_fine, span_fine) / 256.0);
    if (config.array_type == jbf::kCurved) {
      double arc_degrees = (elements - 1) / 2.0 * arc_step * 180.0 / M_PI * 0.7;
      entry.origin = int(std::lround(draw.real(-arc_degrees, arc_degrees) * 8.0));
    }
    int steer = int(args.number("steer", config.array_type == jbf::kPhased ? 180 : config.array_type == jbf::kCurved ? 20 : 60));
    entry.angle = int(draw.integer(-steer, steer));
    entry.focus = unsigned(args.number("focus", draw.integer(entry.mode == jbf::kDiverging ? 2 : 4, 20)));
    config.firing.push_back(entry);
  }

  // Add read-lag margin, which the bound lacks for focused MLA beams
  bool wide = false;
  for (const jbf::FiringEntry& entry : config.firing)
    wide |= entry.mode == jbf::kFocused && config.scan[entry.scan_index].beams > 1;
  if (wide) config.read_lag += 8;
  set_pri(config, unsigned(draw.integer(2, 8)));

  std::printf("random: %s, %u elements, pitch %.3f mm%s, %.2f MHz, F %.2f, window %u, Tukey taper %u, cos limit "
              "0x%04X\n",
              type_names[config.array_type], elements, pitch_mm,
              config.array_type == jbf::kCurved ? (", radius " + std::to_string(radius_mm) + " mm").c_str() : "",
              centre_mhz, config.fnumber / 16.0, config.window, config.tukey_taper, config.cos_limit);
  std::printf("random: DC shift %u, read lag %u, decimation %u, gain 0x%04X, aperture %u, %u dead, map %s\n",
              config.dc_shift, config.read_lag, 1u << config.decim_log2, config.out_gain, config.tx_aperture, dead,
              config.channel_map[1] == 1 ? "identity" : "shuffled");
  for (unsigned f = 0; f < config.firing_count; f++) {
    const jbf::FiringEntry& entry = config.firing[f];
    const jbf::ScanEntry& scan = config.scan[entry.scan_index];
    std::printf("random: firing %u mode %u origin %d angle %d focus %u; %u beams, spacing %u, depth %u, PRI %u\n", f,
                entry.mode, entry.origin, entry.angle, entry.focus, scan.beams, scan.mla_spacing, scan.depth,
                scan.pri);
  }
  return config;
}

// Speckle over the region that the beams of the list cross, about 8 scatterers per square millimetre
std::vector<Scatterer> speckle_cloud(const jbf::Config& config, std::mt19937_64& rng, unsigned limit) {
  double left = 1e30, right = -1e30, near = 1e30, far = -1e30;
  for (unsigned f = 0; f < config.firing_count; f++) {
    jbf::Line line = make_line(config, 0, f);
    for (unsigned b = 0; b < line.scan.beams; b++) {
      jbf::BeamGeometry beam = jbf::beam_geometry(config, line, b);
      for (double sample : {0.0, double(line.scan.depth)}) {
        jbf::Point point = jbf::beam_point(beam, sample);
        left = std::min(left, point.x);
        right = std::max(right, point.x);
        near = std::min(near, point.z);
        far = std::max(far, point.z);
      }
    }
  }
  left -= 2.0 * kFinePerMm;
  right += 2.0 * kFinePerMm;
  near = std::max(near, 2.0 * kFinePerMm);
  far += 2.0 * kFinePerMm;
  double area = (right - left) * (far - near) / (kFinePerMm * kFinePerMm);
  unsigned count = unsigned(std::min(8.0 * std::max(area, 0.0), double(limit)));
  std::uniform_real_distribution<double> lateral(left, right);
  std::uniform_real_distribution<double> axial(near, far);
  std::normal_distribution<double> amplitude(0.0, 1.0);
  std::vector<Scatterer> cloud;
  for (unsigned k = 0; k < count; k++) cloud.push_back({lateral(rng), axial(rng), amplitude(rng)});
  return cloud;
}

}  // namespace

void test_random_config(Env& env, const Args& args) {
  jbf::Config config = random_config(env, args);
  Draw draw(env.rng, args);
  ScanCheck scan(env);
  scan.lists = {config};
  scan.verbose = args.number("verbose", 0) != 0;
  scan.align_round0 = false;
  double tone = double(draw.pick("tone", 0, 300));
  double noise = draw.real(1.0, 8.0);

  // Place a target at a random depth on one beam of each firing
  std::vector<Scatterer> points;
  double delay = 15.0 * ((1u << config.decim_log2) - 1u);
  std::vector<unsigned> drawn_beam;
  for (unsigned f = 0; f < config.firing_count; f++) {
    jbf::Line line = make_line(config, 0, f);
    drawn_beam.push_back(unsigned(draw.integer(0, line.scan.beams - 1)));
    jbf::BeamGeometry beam = jbf::beam_geometry(config, line, drawn_beam.back());
    double sample = delay + draw.real(0.1, 0.8) * (line.scan.depth - delay);
    if (args.number("focus", 0) > 0) sample = std::min(line.scan.depth - 8.0, 32.0 * line.firing.focus);
    jbf::Point point = jbf::beam_point(beam, sample);
    points.push_back({point.x, point.z, draw.real(0.5, 1.0)});
  }

  // Give every other beam its own target, at depths spread over the line past the post-filter delay. These
  // take nothing from the generator, so that a seed draws the same configuration, speckle and sink as before.
  if (args.number("beam_points", 1)) {
    for (unsigned f = 0; f < config.firing_count; f++) {
      jbf::Line line = make_line(config, 0, f);
      unsigned beams = std::min(line.scan.beams, 4u);
      for (unsigned b = 0; b < beams; b++) {
        if (b == drawn_beam[f]) continue;
        double fraction = 0.25 + 0.5 * (b + 0.5) / beams;
        double sample = delay + fraction * (line.scan.depth - delay);
        jbf::Point point = jbf::beam_point(jbf::beam_geometry(config, line, b), sample);
        points.push_back({point.x, point.z, 1.0});
      }
    }
  }
  unsigned count = unsigned(draw.pick("points", 0, 3));
  for (unsigned k = 0; k < count; k++)
    points.push_back({draw.real(-8.0, 8.0) * kFinePerMm, draw.real(6.0, 30.0) * kFinePerMm, draw.real(0.3, 1.0)});
  count = unsigned(points.size());
  scan.add_echoes(config, points, 1.0);

  // Take the gain trim of the probe's band where the accuracy is judged or budgeted, and the output format
  bool judged = args.number("snr_check", 1) != 0;
  bool by_rule = args.number("trim_rule", judged || args.number("budget", 0) != 0) != 0;
  if (by_rule) trim_by_band(config, env.frontends.scene, "random");
  config.out_wide = args.number("wide", 1) != 0;
  scan.lists = {config};
  std::printf("random: gain trim %s, output samples in the %s format\n", by_rule ? "of the rule" : "drawn per slot",
              config.out_wide ? "wide" : "16-bit");

  // Scale the points to peak at the use-case level, or to a forced peak, and add speckle below them
  EchoScene& scene = env.frontends.scene;
  FieldLevel point_level = field_level(config, scene, points);
  double point_peak = double(args.number("echo", 0));
  if (point_peak <= 0.0) point_peak = kFullScale * std::pow(10.0, kPointPeakDbfs / 20.0);
  for (Scatterer& point : points) point.amplitude *= point_peak / std::max(point_level.peak, 1e-9);
  std::vector<Scatterer> cloud;
  if (args.number("speckle", 1)) {
    cloud = speckle_cloud(config, env.rng, unsigned(args.number("speckle_limit", 2000)));

    // Probe the level on a share of the cloud; random amplitudes add as powers
    size_t probed = std::min<size_t>(cloud.size(), 250);
    std::vector<Scatterer> share(cloud.begin(), cloud.begin() + probed);
    FieldLevel cloud_level = field_level(config, scene, share);
    double rms = cloud_level.rms * std::sqrt(double(cloud.size()) / double(std::max<size_t>(probed, 1)));
    double scale = kFullScale * std::pow(10.0, kSpeckleRmsDbfs / 20.0) / std::max(rms, 1e-9);
    for (Scatterer& scatterer : cloud) scatterer.amplitude *= scale;
  }
  scene.scatterers = points;
  scene.scatterers.insert(scene.scatterers.end(), cloud.begin(), cloud.end());
  std::printf("random: points peak at %.0f LSB, %zu speckle scatterers at %.0f dBFS RMS, tone %.0f, noise %.1f LSB\n",
              point_peak, cloud.size(), kSpeckleRmsDbfs, tone, noise);

  // Set the output gain from the model's frame of the same scene, tone included
  if (args.number("gain", -1) < 0) {
    GainForecast gain = forecast_gain(config, scene, tone);
    config.out_gain = gain.gain;
    std::printf("random: model frame at unit gain peaks at %.0f (bit-exact), %.1f (double precision)\n",
                gain.exact_peak, gain.ideal_peak);
    env.expect(gain.not_finite == 0, "the double-precision model gave %zu samples that are not finite",
               gain.not_finite);
    env.expect(!gain.saturated, "the model frame saturates at unit gain");
    scan.lists = {config};
  }
  if (args.number("budget", 0)) print_scene_budget("random", config, scene, env.frontends.noise_seed, tone);
  std::printf("random: output gain 0x%04X\n", config.out_gain);
  std::fflush(stdout);
  scan.start(config, tone, noise);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);

  // Draw the sink pattern, with one long stall on some seeds
  env.ready_probability = draw.pick("ready", 55, 100) / 100.0;
  env.ready_burst_low = unsigned(draw.pick("burst", 0, 24));
  uint64_t stall = uint64_t(args.number("stall", 0));
  uint64_t frame_cycles = 0;
  for (unsigned f = 0; f < config.firing_count; f++) frame_cycles += 64ull * make_line(config, 0, f).scan.pri;
  uint64_t stall_start = stall ? uint64_t(draw.real(0.1, 0.6) * double(frame_cycles)) : 0;
  std::printf("random: %u points, TREADY %.0f%% with bursts up to %u, %s\n", count, env.ready_probability * 100,
              env.ready_burst_low,
              stall ? ("a stall of " + std::to_string(stall) + " cycles " + std::to_string(stall_start) +
                       " cycles into the first frame").c_str()
                    : "no stall");

  unsigned frames = unsigned(args.number("frames", 2));
  double ready = env.ready_probability;
  for (unsigned frame = 0; frame < frames; frame++) {
    size_t target = env.parser.packets.size() + config.firing_count;
    env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
    uint64_t frame_start = env.cycle_count;
    env.run_until(
        [&] {
          uint64_t since = env.cycle_count - frame_start;
          if (frame == 0 && stall) env.ready_probability = since >= stall_start && since < stall_start + stall ? 0.0 : ready;
          return env.parser.packets.size() >= target ||
                 (env.parser.packets.size() + env.read(JBF_DROP_COUNT) >= target && !env.parser.in_packet());
        },
        1500000, "the frame");
    env.ready_probability = ready;
    scan.wait_idle(200000);
    scan.settle();
  }
  env.ready_probability = 1.0;
  uint32_t drop_count = env.read(JBF_DROP_COUNT);
  scan.account(drop_count);
  scan.check_sequence();

  // Judge every packet against the double-precision model, per line and beam
  size_t saturated = 0, truncated = 0, clipped = 0;
  SceneJudge judge("random");
  jbf::ReceiveModel model(scan.bench.frames);
  model.acquired(env.afe_acquired_frame);
  LineBudget line_budget;
  bool budget = args.number("budget", 0) != 0;
  if (budget) model.budget_masks = line_budget.masks();
  for (const PacketRecord& record : scan.records) {
    const jbf::Packet& packet = env.parser.packets[record.packet];
    truncated += record.truncated;
    saturated += packet.trailer.saturated;
    clipped += packet.trailer.clipped;
    env.expect(packet.i.size() == packet.trailer.sample_count, "packet %zu carries %zu samples, trailer says %u",
               record.packet, packet.i.size(), packet.trailer.sample_count);
    if (record.list < 0 || record.fire_round < 0 || packet.i.empty()) continue;
    jbf::Line line = make_line(config, record.frame, record.firing);
    jbf::LineResult result = model.line(config, line, scan.bench.acquired_frame + 4 * record.fire_round);
    std::string where = "line " + std::to_string(record.frame) + "." + std::to_string(record.firing);
    judge.add(where, beam_errors(result, line.scan.beams, packet, packet.i.size()));
    if (budget) line_budget.add(where, result, line.scan.beams, packet.i.size());
  }
  if (budget) line_budget.print("random");
  double peak = 0;
  size_t zero = 0, total = 0;
  for (const jbf::Packet& packet : env.parser.packets) {
    for (size_t k = 0; k < packet.i.size(); k++) {
      peak = std::max({peak, std::fabs(packet.i[k] / packet.units()), std::fabs(packet.q[k] / packet.units())});
      zero += packet.i[k] == 0 && packet.q[k] == 0;
      total++;
    }
  }
  std::printf("random: peak sample %.1f, %zu of %zu samples zero, %zu firings with late echoes (largest lost echo "
              "sample %.2f LSB)\n",
              peak, zero, total, scan.late_echoes, scan.late_peak);
  uint32_t err = env.read(JBF_ERR);
  uint32_t trunc_count = env.read(JBF_TRUNC_COUNT);
  std::printf("random: %zu packets, %zu truncated (TRUNC_COUNT %u), %u dropped, %zu saturated, %llu samples "
              "bit-exact, %zu lines where the ring timing is unspecified, ERR 0x%03X\n",
              scan.records.size(), truncated, trunc_count, drop_count, saturated,
              static_cast<unsigned long long>(scan.samples_compared), scan.uncertain, err);
  env.expect(scan.unmatched == 0, "%zu packets differ from the model", scan.unmatched);
  env.expect(scan.samples_compared > 0, "no samples compared");

  // Counters and sticky flags of the output stream
  env.expect(trunc_count == truncated, "TRUNC_COUNT %u, %zu packets marked truncated", trunc_count, truncated);
  env.expect(((err & JBF_ERR_TRUNCATED_MASK) != 0) == (truncated > 0), "ERR.TRUNCATED %d with %zu truncated",
             (err & JBF_ERR_TRUNCATED_MASK) != 0, truncated);
  env.expect(((err & JBF_ERR_DROPPED_MASK) != 0) == (drop_count > 0), "ERR.DROPPED %d with %u dropped",
             (err & JBF_ERR_DROPPED_MASK) != 0, drop_count);
  if (args.number("expect_truncation", 0)) env.expect(truncated > 0, "the stall truncated no packet");

  // A saturated sample that truncation dropped may raise the flag without a marked packet
  bool flag = (err & JBF_ERR_SATURATED_MASK) != 0;
  env.expect(flag == (saturated > 0) || (flag && truncated > 0), "ERR.SATURATED %d with %zu saturated packets", flag,
             saturated);
  if (args.number("expect_saturation", 0))
    env.expect(saturated > 0, "no packet saturated at this gain");
  else
    env.expect(saturated == 0 && !flag, "%zu packets saturated, ERR.SATURATED %d, at the gain of the model", saturated,
               flag);

  // Clamps of the demodulator, none at the trim of the rule
  std::printf("random: %zu packets marked clipped, ERR.CLIPPED %d, %llu values clamped in the model's demodulator\n",
              clipped, bool(err & kErrClipped), static_cast<unsigned long long>(model.demod_clamps()));
  if (by_rule)
    env.expect(clipped == 0 && !(err & kErrClipped) && model.demod_clamps() == 0,
               "%zu packets marked clipped, ERR.CLIPPED %d, %llu values clamped in the model, at the trim of the rule",
               clipped, bool(err & kErrClipped), static_cast<unsigned long long>(model.demod_clamps()));
  judge.judge(env, judged);
}

static Registration random_config_test("random_config", test_random_config);

}  // namespace tb
