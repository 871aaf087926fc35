// Use case 1 scenes and the model-only frame

#include "tb_budget.h"

#include <algorithm>
#include <cmath>

#include "../model/jbf_stages.h"
#include "../model/jbf_trim.h"

namespace tb {

namespace {

// Fine units per microsecond
constexpr double kFinePerMicrosecond = 128.0 * jbf::kRfRate * 1e-6;

// Echo level below the peak at the band's edges, dB
constexpr double kBandEdgeDb = 20.0;

// Spectrum magnitude of the scene's echo pulse at f MHz. The pulse is even, so its transform is real.
double pulse_spectrum(const EchoScene& scene, double mhz) {
  double reach = 4.0 * scene.sigma_fine;
  double omega = 2.0 * M_PI * scene.cycles_per_fine;
  double turn = 2.0 * M_PI * mhz / kFinePerMicrosecond;
  double sum = 0.0;
  int half = int(std::ceil(reach));
  for (int t = -half; t <= half; t++) {
    double pulse = std::exp(-double(t) * t / (2.0 * scene.sigma_fine * scene.sigma_fine)) * std::cos(omega * t);
    sum += pulse * std::cos(turn * t);
  }
  return std::fabs(sum);
}

// Frequency between a point inside the band and one outside where the spectrum crosses the edge level
double band_edge(const EchoScene& scene, double inside, double outside, double level) {
  for (int step = 0; step < 40; step++) {
    double middle = 0.5 * (inside + outside);
    if (pulse_spectrum(scene, middle) >= level)
      inside = middle;
    else
      outside = middle;
  }
  return 0.5 * (inside + outside);
}

}  // namespace

EchoBand echo_band(const EchoScene& scene) {
  EchoBand band;
  double centre = scene.cycles_per_fine * kFinePerMicrosecond;
  if (centre <= 0.0) return band;

  // Scan the spectrum for its peak
  const double step = 0.01;
  double top = 4.0 * centre;
  double peak_level = 0.0;
  std::vector<double> level;
  for (double f = 0.0; f <= top; f += step) {
    level.push_back(pulse_spectrum(scene, f));
    if (level.back() > peak_level) {
      peak_level = level.back();
      band.peak = f;
    }
  }

  // Walk out from the peak to the edges, then refine each by bisection
  double edge = peak_level * std::pow(10.0, -kBandEdgeDb / 20.0);
  size_t peak_index = size_t(std::lround(band.peak / step));
  size_t low = peak_index, high = peak_index;
  while (low > 0 && level[low - 1] >= edge) low--;
  while (high + 1 < level.size() && level[high + 1] >= edge) high++;
  band.low = low == 0 ? 0.0 : band_edge(scene, low * step, (low - 1) * step, edge);
  band.high = band_edge(scene, high * step, (high + 1) * step, edge);
  return band;
}

unsigned trim_by_band(jbf::Config& config, const EchoScene& scene, const std::string& name) {
  EchoBand band = echo_band(scene);
  double carrier = config.nco_step * jbf::kRfRate * 1e-6 / 65536.0;
  unsigned trim = jbf::gain_trim_for_band(band.low, band.high, carrier);
  config.gain_trim.fill(uint16_t(trim));
  std::printf("%s: echo band %.3f to %.3f MHz (peak %.3f MHz) at -%.0f dB, carrier %.4f MHz, band peak %.4f, gain "
              "trim %u (%.4f)\n",
              name.c_str(), band.low, band.high, band.peak, kBandEdgeDb, carrier,
              jbf::band_peak(band.low, band.high, carrier), trim, trim / 1024.0);
  std::fflush(stdout);
  return trim;
}

namespace {

constexpr double kFinePerMm = jbf::kFinePerMetre * 1e-3;
constexpr double kFullScale = 8192.0;

// First edge of every element and the first pulse sign of a line fired at a core cycle
void line_edges(const jbf::Config& config, const jbf::Line& line, int64_t fire_cycle, std::vector<int64_t>* edges,
                std::vector<int>* sign) {
  jbf::TxPlan plan = jbf::transmit_plan(config, line);
  const jbf::Pattern& pattern = config.pattern[line.scan.pattern];
  unsigned first_on = 0;
  while (first_on < pattern.length && (pattern.level[first_on] == 0 || pattern.level[first_on] == 3)) first_on++;
  int level = first_on < pattern.length ? pattern.level[first_on] : 1;
  edges->assign(128, -1);
  sign->assign(128, level == 2 ? -1 : 1);
  for (int e = 0; e < 128; e++)
    if (plan.delay[e] >= 0)
      (*edges)[e] = fire_cycle + plan.fire_to_edge + int64_t(first_on * pattern.half_cycle) + plan.delay[e];
}

jbf::Line line_of(const jbf::Config& config, unsigned firing) {
  jbf::Line line;
  line.firing_index = firing;
  line.firing = config.firing[firing];
  line.scan = config.scan[line.firing.scan_index];
  return line;
}

// Echo field of the central line for a set of scatterers, fired at cycle 0
struct Probe {
  double peak = 0.0;
  double rms = 0.0;
};

Probe probe_scene(const jbf::Config& config, const EchoScene& model, const std::vector<Scatterer>& scatterers,
                  double near_mm, double far_mm) {
  EchoScene scene;
  scene.element_x = model.element_x;
  scene.element_z = model.element_z;
  scene.cycles_per_fine = model.cycles_per_fine;
  scene.sigma_fine = model.sigma_fine;
  scene.amplitude_scale = 1.0;
  scene.scatterers = scatterers;
  std::vector<int64_t> edges;
  std::vector<int> sign;
  line_edges(config, line_of(config, config.firing_count / 2), 0, &edges, &sign);
  scene.add_firing(edges, sign, edge_centroid(config.pattern[config.scan[0].pattern]));
  int64_t first = int64_t(2.0 * near_mm * kFinePerMm / 128.0);
  int64_t last = int64_t(2.0 * far_mm * kFinePerMm / 128.0);
  Probe probe;
  double sum = 0.0;
  for (int64_t frame = first; frame <= last; frame++)
    for (int e = 0; e < 128; e++) {
      double value = scene.value(frame, e);
      probe.peak = std::max(probe.peak, std::fabs(value));
      sum += value * value;
    }
  probe.rms = std::sqrt(sum / double(128 * (last - first + 1)));
  return probe;
}

}  // namespace

jbf::BeamGeometry beam_axis(const jbf::Config& config, const jbf::Line& line, unsigned beam) {
  int offset = 2 * int(beam) - (int(line.scan.beams) - 1);
  double spacing = double(offset) * double(line.scan.mla_spacing);
  double steer = line.firing.angle / 4.0;
  jbf::BeamGeometry geometry{};
  double theta = steer;
  if (config.array_type == jbf::kLinear) {
    geometry.origin = {line.firing.origin * 256.0 + spacing * 8.0, 0.0};
  } else if (config.array_type == jbf::kPhased) {
    geometry.origin = {line.firing.origin * 256.0, 0.0};
    theta += spacing / 128.0;
  } else {
    double phi = (line.firing.origin / 8.0 + spacing / 128.0) * M_PI / 180.0;
    double radius = config.curve_radius;
    geometry.origin = {radius * std::sin(phi), radius * std::cos(phi) - radius};
    theta += phi * 180.0 / M_PI;
  }
  double radians = theta * M_PI / 180.0;
  geometry.direction = {std::sin(radians), std::cos(radians)};
  return geometry;
}

void build_scene(EchoScene& scene, const jbf::Config& config, const SceneSpec& spec, std::mt19937_64& rng) {
  scene.scatterers.clear();
  double unit = scene.amplitude_scale;
  bool points = spec.kind.find("point") != std::string::npos;
  bool speckle = spec.kind.find("speckle") != std::string::npos;

  // Place point targets on the axis of every line, down to the deepest sample
  if (points) {
    const double depths[] = {8.0, 16.0, 24.0, 32.0, 40.0, 44.0};
    std::vector<Scatterer> targets;
    for (unsigned f = 0; f < config.firing_count; f++)
      for (size_t k = 0; k < std::size(depths); k++) {
        double depth = depths[k] + 0.9 * double(f % 4);
        if (depth < spec.depth_mm - 1.0) targets.push_back({256.0 * config.firing[f].origin, depth * kFinePerMm, 1.0});
      }
    Probe probe = probe_scene(config, scene, targets, 2.0, spec.depth_mm + 4.0);
    double amplitude = kFullScale * std::pow(10.0, spec.point_dbfs / 20.0) / std::max(probe.peak, 1e-9) / unit;
    for (Scatterer& target : targets) target.amplitude = amplitude;
    scene.scatterers.insert(scene.scatterers.end(), targets.begin(), targets.end());
    std::printf("scene: %zu point targets, peak %.0f LSB at the front end (%.1f dBFS)\n", targets.size(),
                probe.peak * amplitude * unit, spec.point_dbfs);
  }

  // Fill the region under every line with speckle, about 8 scatterers per square millimetre
  if (speckle) {
    int lowest = INT32_MAX;
    int highest = INT32_MIN;
    for (unsigned f = 0; f < config.firing_count; f++) {
      lowest = std::min(lowest, config.firing[f].origin);
      highest = std::max(highest, config.firing[f].origin);
    }
    double left = lowest * 256.0 / kFinePerMm - 3.0;
    double right = highest * 256.0 / kFinePerMm + 3.0;
    double near = 3.0;
    double far = spec.depth_mm + 2.0;
    unsigned count = unsigned(8.0 * (right - left) * (far - near));
    std::uniform_real_distribution<double> lateral(left, right);
    std::uniform_real_distribution<double> axial(near, far);
    std::normal_distribution<double> amplitude(0.0, 1.0);
    std::vector<Scatterer> cloud;
    for (unsigned k = 0; k < count; k++)
      cloud.push_back({lateral(rng) * kFinePerMm, axial(rng) * kFinePerMm, amplitude(rng)});
    Probe probe = probe_scene(config, scene, cloud, 5.0, spec.depth_mm);
    double scale = kFullScale * std::pow(10.0, spec.speckle_dbfs / 20.0) / std::max(probe.rms, 1e-9) / unit;
    for (Scatterer& scatterer : cloud) scatterer.amplitude *= scale;
    scene.scatterers.insert(scene.scatterers.end(), cloud.begin(), cloud.end());
    std::printf("scene: %u speckle scatterers over %.1f to %.1f mm, RMS %.0f LSB at the front end (%.1f dBFS)\n",
                count, left, right, probe.rms * scale * unit, spec.speckle_dbfs);
  }
}

void build_beam_scene(EchoScene& scene, const jbf::Config& config, const std::string& kind, std::mt19937_64& rng) {
  scene.scatterers.clear();
  double unit = scene.amplitude_scale;

  // Place six point targets on the beams of every line from 5 mm down, taking the beams in turn, so that
  // every beam has targets and no two lines put theirs at one depth
  double left = 1e30, right = -1e30, bottom = -1e30;
  std::vector<Scatterer> targets;
  double nearest = 5.0 * kFinePerMm / 256.0;
  for (unsigned f = 0; f < config.firing_count; f++) {
    jbf::Line line = line_of(config, f);
    unsigned beams = std::min(line.scan.beams, 4u);
    double span = std::max(double(line.scan.depth) - 4.0 - nearest, 1.0);
    for (unsigned k = 0; k < 6; k++) {
      jbf::BeamGeometry beam = beam_axis(config, line, k % beams);
      double sample = nearest + span * (double(k) + 0.5 + 0.4 * double(f % 5) / 5.0 - 0.2) / 6.0;
      jbf::Point point = jbf::beam_point(beam, sample);
      targets.push_back({point.x, point.z, 1.0});
    }
    for (unsigned b = 0; b < beams; b++) {
      jbf::BeamGeometry beam = beam_axis(config, line, b);
      jbf::Point deepest = jbf::beam_point(beam, line.scan.depth);
      left = std::min({left, beam.origin.x, deepest.x});
      right = std::max({right, beam.origin.x, deepest.x});
      bottom = std::max({bottom, beam.origin.z, deepest.z});
    }
  }
  double deepest_mm = bottom / kFinePerMm;
  if (kind.find("point") != std::string::npos) {
    Probe probe = probe_scene(config, scene, targets, 2.0, deepest_mm + 4.0);
    double amplitude = kFullScale * std::pow(10.0, kPointPeakDbfs / 20.0) / std::max(probe.peak, 1e-9) / unit;
    for (Scatterer& target : targets) target.amplitude = amplitude;
    scene.scatterers.insert(scene.scatterers.end(), targets.begin(), targets.end());
    std::printf("scene: %zu point targets on every beam, peak %.0f LSB at the front end (%.1f dBFS)\n",
                targets.size(), probe.peak * amplitude * unit, kPointPeakDbfs);
  }

  // Fill a band of 3 mm either side of every beam with speckle at 8 scatterers per square millimetre. The
  // draw stops at 8,000, which thins long bands evenly because the candidates come in random order.
  if (kind.find("speckle") != std::string::npos) {
    std::vector<jbf::BeamGeometry> axes;
    std::vector<double> lengths;
    for (unsigned f = 0; f < config.firing_count; f++) {
      jbf::Line line = line_of(config, f);
      for (unsigned b = 0; b < std::min(line.scan.beams, 4u); b++) {
        axes.push_back(beam_axis(config, line, b));
        lengths.push_back(256.0 * line.scan.depth);
      }
    }
    auto near_a_beam = [&](double x, double z) {
      for (size_t k = 0; k < axes.size(); k++) {
        double dx = x - axes[k].origin.x, dz = z - axes[k].origin.z;
        double along = std::clamp(dx * axes[k].direction.x + dz * axes[k].direction.z, 0.0, lengths[k]);
        if (std::hypot(dx - along * axes[k].direction.x, dz - along * axes[k].direction.z) < 3.0 * kFinePerMm)
          return true;
      }
      return false;
    };
    double x0 = left / kFinePerMm - 3.0, x1 = right / kFinePerMm + 3.0;
    double z0 = 3.0, z1 = deepest_mm + 2.0;
    std::uniform_real_distribution<double> lateral(x0, x1);
    std::uniform_real_distribution<double> axial(z0, z1);
    std::normal_distribution<double> amplitude(0.0, 1.0);
    unsigned candidates = unsigned(8.0 * (x1 - x0) * (z1 - z0));
    std::vector<Scatterer> cloud;
    for (unsigned k = 0; k < candidates && cloud.size() < 8000; k++) {
      double x = lateral(rng) * kFinePerMm, z = axial(rng) * kFinePerMm;
      double weight = amplitude(rng);
      if (near_a_beam(x, z)) cloud.push_back({x, z, weight});
    }
    unsigned count = unsigned(cloud.size());
    Probe probe = probe_scene(config, scene, cloud, 5.0, deepest_mm);
    double scale = kFullScale * std::pow(10.0, kSpeckleRmsDbfs / 20.0) / std::max(probe.rms, 1e-9) / unit;
    for (Scatterer& scatterer : cloud) scatterer.amplitude *= scale;
    scene.scatterers.insert(scene.scatterers.end(), cloud.begin(), cloud.end());
    std::printf("scene: %u speckle scatterers over %.1f to %.1f mm and %.1f to %.1f mm, RMS %.0f LSB at the front "
                "end (%.1f dBFS)\n",
                count, x0, x1, z0, z1, probe.rms * scale * unit, kSpeckleRmsDbfs);
  }
}

ModelFrame::ModelFrame(const jbf::Config& config, const EchoScene& scene, uint64_t noise_seed, double tone,
                       int64_t fire_delay)
    : config_(config) {
  config_.sys_offset = 0;

  // Copy the scene without the echoes it already holds
  EchoScene& own = frontends_.scene;
  own.element_x = scene.element_x;
  own.element_z = scene.element_z;
  own.scatterers = scene.scatterers;
  own.cycles_per_fine = scene.cycles_per_fine;
  own.sigma_fine = scene.sigma_fine;
  own.amplitude_scale = scene.amplitude_scale;
  frontends_.noise_seed = noise_seed;
  frontends_.tone_amplitude = tone;
  frontends_.tone_cycles_per_frame = config.nco_step / 65536.0;

  // Give each slot the echo of its mapped element, as the front ends of the bench do
  for (int slot = 0; slot < 128; slot++) frontends_.slot_element[slot] = config.channel_map[slot] & 127;

  // Fire the lines back to back and place their echoes
  unsigned pri = longest_line(config_) + 2;
  unsigned first_beam = 0;
  for (unsigned f = 0; f < config_.firing_count; f++) {
    jbf::Line line = line_of(config_, f);
    line.first_beam = first_beam;
    first_beam += line.scan.beams;
    int64_t round = 8 + int64_t(f) * pri;
    std::vector<int64_t> edges;
    std::vector<int> sign;
    line_edges(config_, line, 64 * round + fire_delay, &edges, &sign);
    frontends_.scene.add_firing(edges, sign, edge_centroid(config_.pattern[line.scan.pattern]));
    lines.push_back(line);
    frame0_.push_back(4 * round);
  }
}

std::vector<jbf::LineResult> ModelFrame::run(const std::vector<unsigned>& masks, uint32_t sys_offset) {
  config_.sys_offset = sys_offset;
  FrameAdapter frames(frontends_);
  jbf::ReceiveModel model(frames);
  model.acquired(0);
  model.budget_masks = masks;
  std::vector<jbf::LineResult> results;
  for (size_t k = 0; k < lines.size(); k++) results.push_back(model.line(config_, lines[k], frame0_[k]));
  return results;
}

double ideal_peak(const std::vector<jbf::LineResult>& results) {
  double peak = 0.0;
  for (const jbf::LineResult& result : results)
    for (size_t k = 0; k < result.ideal_i.size(); k++)
      peak = std::max(peak, std::hypot(result.ideal_i[k], result.ideal_q[k]));
  return peak;
}

uint16_t output_gain_for(const jbf::Config& config, const EchoScene& scene) {
  jbf::Config unit = config;
  unit.out_gain = 0x0100;
  ModelFrame frame(unit, scene, 1);
  double peak = ideal_peak(frame.run({}));
  long gain = std::lround(256.0 * kOutputPeak * 32768.0 / std::max(peak, 1e-9));
  return uint16_t(std::clamp(gain, 1L, 0xFFFFL));
}

double LineSnr::db() const { return noise > 0.0 ? 10.0 * std::log10(signal / noise) : 999.0; }

std::vector<LineSnr> beam_line_snr(const jbf::LineResult& result, unsigned beams, const std::vector<double>& i,
                                   const std::vector<double>& q) {
  std::vector<LineSnr> out(beams);
  for (size_t k = 0; k < result.ideal_i.size() && k < i.size(); k++) {
    LineSnr& beam = out[k % beams];
    double error_i = i[k] - result.ideal_i[k];
    double error_q = q[k] - result.ideal_q[k];
    beam.signal += result.ideal_i[k] * result.ideal_i[k] + result.ideal_q[k] * result.ideal_q[k];
    beam.noise += error_i * error_i + error_q * error_q;
  }
  return out;
}

BudgetResult measure_budget(const jbf::Config& config, const EchoScene& scene, const std::vector<BudgetRow>& rows,
                            uint64_t noise_seed, double tone) {
  std::vector<unsigned> masks;
  for (const BudgetRow& row : rows) masks.push_back(row.mask);
  ModelFrame frame(config, scene, noise_seed, tone);
  std::vector<jbf::LineResult> results = frame.run(masks);
  BudgetResult out;
  out.worst.assign(rows.size(), 999.0);
  out.frame.assign(rows.size(), 999.0);

  // Worst line and beam of each row, and the whole frame
  std::vector<std::vector<double>> per_line(rows.size());
  std::vector<std::string> names;
  for (size_t row = 0; row < rows.size(); row++) {
    LineSnr whole;
    for (size_t k = 0; k < results.size(); k++) {
      std::vector<LineSnr> beams =
          beam_line_snr(results[k], frame.lines[k].scan.beams, results[k].mixed_i[row], results[k].mixed_q[row]);
      for (size_t b = 0; b < beams.size(); b++) {
        out.worst[row] = std::min(out.worst[row], beams[b].db());
        whole.signal += beams[b].signal;
        whole.noise += beams[b].noise;
        per_line[row].push_back(beams[b].db());
        if (row == 0) names.push_back("line " + std::to_string(k) + " beam " + std::to_string(b));
      }
    }
    out.frame[row] = whole.db();
  }

  // Every row on the line and beam that the bit-exact arithmetic before the output word leaves worst
  size_t judged = rows.size() - 1;
  for (size_t row = 0; row < rows.size(); row++)
    if (rows[row].mask == (jbf::kStageAll & ~jbf::kStageOutput)) judged = row;
  if (!per_line[judged].empty()) {
    size_t worst = size_t(std::min_element(per_line[judged].begin(), per_line[judged].end()) - per_line[judged].begin());
    out.line_where = names[worst];
    for (size_t row = 0; row < rows.size(); row++) out.at_line.push_back(per_line[row][worst]);
  }

  // The bit-exact model, and the last row against it where that row holds every stage
  LineSnr total;
  for (size_t k = 0; k < results.size(); k++) {
    const jbf::LineResult& result = results[k];
    out.saturated |= result.saturated_in(result.wide);
    out.out_of_window |= result.lost_pairs > 0;
    std::vector<double> i(result.i.size()), q(result.q.size());
    for (size_t n = 0; n < result.i.size(); n++) {
      i[n] = result.word_i(n);
      q[n] = result.word_q(n);
      out.exact_peak = std::max(out.exact_peak, std::hypot(i[n], q[n]));
      out.ideal_peak = std::max(out.ideal_peak, std::hypot(result.ideal_i[n], result.ideal_q[n]));
    }
    std::vector<LineSnr> beams = beam_line_snr(result, frame.lines[k].scan.beams, i, q);
    for (size_t b = 0; b < beams.size(); b++) {
      total.signal += beams[b].signal;
      total.noise += beams[b].noise;
      if (beams[b].db() < out.exact_worst) {
        out.exact_worst = beams[b].db();
        out.exact_where = "line " + std::to_string(k) + " beam " + std::to_string(b);
      }
    }
    if (rows.back().mask != jbf::kStageAll) continue;
    for (size_t n = 0; n < result.i.size(); n++)
      out.differ += result.mixed_i.back()[n] != i[n] || result.mixed_q.back()[n] != q[n];
  }
  out.exact_frame = total.db();
  return out;
}

}  // namespace tb
