// Imaging bench shared by the use-case and reset tests

#include "tb_bench.h"

#include <algorithm>
#include <cmath>

#include "../../sw/jbf_regs.h"
#include "tb_program.h"
#include "../model/jbf_stages.h"

namespace tb {

jbf::Config use_case_config(const UseCase& use_case) {
  jbf::Config config;
  double pitch = use_case.pitch_mm * 1e-3 * jbf::kFinePerMetre;
  for (int e = 0; e < 128; e++) {
    config.element_x[e] = int32_t(std::lround((e - 63.5) * pitch));
    config.element_z[e] = 0;
  }
  config.array_type = jbf::kLinear;
  config.element_last = 127;
  config.nco_step = uint16_t(std::lround(use_case.centre_mhz * 1e6 / jbf::kRfRate * 65536.0));
  config.fnumber = 0x20;
  config.window = jbf::kHann;
  config.decim_log2 = 0;
  config.out_gain = 0x0100;

  // Two half-cycles at the centre frequency, centroid in the middle
  jbf::Pattern& pattern = config.pattern[0];
  pattern.half_cycle = unsigned(std::lround(600.0 / use_case.centre_mhz / 2.0));
  pattern.length = 2;
  pattern.level[0] = 1;
  pattern.level[1] = 2;
  pattern.centroid = pattern.half_cycle;

  // Transmit aperture at F-number 2 around the focus
  double focus_fine = use_case.focus_mm * 1e-3 * jbf::kFinePerMetre;
  unsigned focus_units = unsigned(std::lround(focus_fine / (64.0 * 128.0)));
  config.tx_aperture = uint32_t(std::lround(focus_units * 64.0 * 128.0 / 4.0));

  jbf::ScanEntry& scan = config.scan[0];
  scan.beams = use_case.beams;
  scan.mla_spacing = 16;
  scan.depth = use_case.depth;
  scan.pattern = 0;
  scan.pri = use_case.pri ? use_case.pri : use_case.depth + 96;

  // Lines four origin units apart, centred on the array
  config.firing_count = use_case.lines;
  for (unsigned f = 0; f < use_case.lines; f++) {
    jbf::FiringEntry entry;
    entry.mode = jbf::kFocused;
    entry.scan_index = 0;
    entry.origin = 4 * (int(f) - int(use_case.lines / 2));
    entry.angle = 0;
    entry.focus = focus_units;
    config.firing.push_back(entry);
  }
  return config;
}

Bench::Bench(Env& env_in) : env(env_in), frames(env_in.frontends), model(frames) {
  env.pulse_quiet_close = 300;
  env.on_firing = [this](const Firing& firing) { on_firing(firing); };
  env.on_packet = [this](const jbf::Packet& packet) { on_packet(packet); };
}

void Bench::start(const jbf::Config& initial) {
  for (int lane = 0; lane < kLanes; lane++) env.frontends.lanes[lane].present = false;
  env.power_on_reset();
  acquire(4);
  apply(initial);
}

// Every lane starts on one global frame, so acquisition takes exactly that frame
void Bench::acquire(int64_t frames_ahead) {
  int64_t start = int64_t(env.now / kFrameTicks) + frames_ahead;

  // Move the start so that the acquired index has the requested residue
  if (acquire_residue >= 0) {
    int64_t latest = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      latest = std::max(latest, env.lane_phase(lane) + env.frontends.lanes[lane].lag * kFrameTicks);
    }
    int64_t ahead = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      int64_t first = env.lane_phase(lane) + env.frontends.lanes[lane].lag * kFrameTicks;
      ahead = std::max(ahead, (latest - first) / kFrameTicks);
    }
    while (((start + ahead) & 3) != acquire_residue) start++;
  }

  int64_t latest_arrival = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    LaneDrive& drive = env.frontends.lanes[lane];
    drive.present = true;
    drive.first_frame = start;
    latest_arrival = std::max(latest_arrival, env.lane_phase(lane) + (start + drive.lag) * kFrameTicks);
  }

  // Take k as the newest head when the last lane shows its first frame. A lane with less lag has
  // moved past frame start by then and keeps only its newest frame, so k can be start + 1.
  int64_t newest = start;
  for (int lane = 0; lane < kLanes; lane++) {
    int64_t first_arrival = env.lane_phase(lane) + (start + env.frontends.lanes[lane].lag) * kFrameTicks;
    newest = std::max(newest, start + (latest_arrival - first_arrival) / kFrameTicks);
  }
  acquired_frame = newest;
  frames.first_frame = start;
  model.acquired(acquired_frame - first_release_slot);
  uint32_t count = env.read(JBF_ACQ_COUNT);
  env.run_until([&] { return env.read(JBF_ACQ_COUNT) != count; }, 20000, "acquisition");
  wait_acquired(env, 2000);

  // Start round 0 a few cycles after the last lane's first frame has crossed its FIFO
  round0_cycle = latest_arrival / kCoreTicks + 4 + round0_correction;
  std::printf("bench: acquired on frame %lld\n", static_cast<long long>(acquired_frame));
}

// Longest line of the list in rounds, read lag included, so that the PRI never stretches
unsigned longest_line(const jbf::Config& config) {
  unsigned longest = 0;
  for (unsigned f = 0; f < config.firing_count && f < config.firing.size(); f++) {
    jbf::Line line;
    line.firing = config.firing[f];
    line.scan = config.scan[line.firing.scan_index];
    jbf::TxPlan plan = jbf::transmit_plan(config, line);
    jbf::LineGeometry geometry(config, line, plan.t0, 0);
    longest = std::max(longest, geometry.read_lag() + line.scan.depth);
  }
  return longest;
}

void Bench::apply(const jbf::Config& next) {
  program_config(env, next);
  swap_now(env);
  config = next;
  config.firing.resize(next.firing_count);
}

void Bench::expect_frame(unsigned firing_count) {
  unsigned first_beam = 0;
  for (unsigned f = 0; f < firing_count; f++) {
    jbf::Line line;
    line.frame_index = frame_counter;
    line.firing_index = f;
    line.first_beam = first_beam;
    line.firing = config.firing[f];
    line.scan = config.scan[line.firing.scan_index];
    first_beam += line.scan.beams;
    lines.push_back(line);
  }
  frame_counter++;
}

void Bench::run_single_frame(uint64_t limit) {
  size_t target = lines.size();
  expect_frame(config.firing_count);
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  target = lines.size();
  env.run_until([&] { return env.parser.packets.size() >= target; }, limit, "the frame's packets");
}

void Bench::drain(uint64_t limit) {
  env.run_until([&] { return env.parser.packets.size() >= lines.size(); }, limit, "outstanding packets");
}

double Bench::snr_db() const {
  if (noise_power <= 0.0) return 999.0;
  return 10.0 * std::log10(signal_power / noise_power);
}

double Bench::exact_geometry_snr_db() const {
  if (exact_geometry_noise <= 0.0) return 999.0;
  return 10.0 * std::log10(signal_power / exact_geometry_noise);
}

int64_t Bench::frame0_for(const Firing& firing, const jbf::Line& line) {
  jbf::TxPlan plan = jbf::transmit_plan(config, line);
  const jbf::Pattern& pattern = config.pattern[line.scan.pattern];
  unsigned first_on = 0;
  while (first_on < pattern.length && (pattern.level[first_on] == 0 || pattern.level[first_on] == 3)) first_on++;
  int64_t fire_cycle = int64_t(firing.first_edge_cycle) - int64_t(first_on * pattern.half_cycle) - plan.fire_to_edge;
  double rounds = double(fire_cycle - round0_cycle) / 64.0;
  int64_t round = std::llround(rounds);
  if (verbose)
    std::printf("bench: line %u.%u fired at cycle %lld, round %lld (residual %.1f cycles)\n", line.frame_index,
                line.firing_index, static_cast<long long>(fire_cycle), static_cast<long long>(round),
                (rounds - round) * 64.0);
  return acquired_frame - first_release_slot + 4 * round;
}

void Bench::on_firing(const Firing& firing) {
  if (ignore_firings) return;
  size_t index = firings_seen++;
  if (index >= lines.size() && continuous) expect_frame(config.firing_count);
  if (index >= lines.size()) {
    env.expect(false, "pulsers fired with no line expected");
    return;
  }
  const jbf::Line& line = lines[index];
  const jbf::Pattern& pattern = config.pattern[line.scan.pattern];
  jbf::TxPlan plan = jbf::transmit_plan(config, line);

  // Each element's first edge and pattern against the transmit model
  int64_t earliest = INT64_MAX;
  for (int e = 0; e < kElements; e++)
    if (firing.edge_cycle[e] >= 0) earliest = std::min(earliest, firing.edge_cycle[e]);
  unsigned edge_errors = 0;
  for (int e = 0; e < kElements; e++) {
    bool fired = firing.edge_cycle[e] >= 0;
    bool planned = plan.delay[e] >= 0;
    if (fired != planned) {
      if (edge_errors++ < 4) env.expect(false, "element %d fired %d, planned %d", e, fired, planned);
      continue;
    }
    if (!fired) continue;
    int64_t delay = firing.edge_cycle[e] - earliest;
    if (delay != plan.delay[e] && edge_errors++ < 4)
      env.expect(false, "element %d first edge %lld cycles after the earliest, expected %lld", e,
                 static_cast<long long>(delay), static_cast<long long>(plan.delay[e]));

    // Replay the pattern from its start
    std::vector<PulseEvent> expected;
    unsigned first_on = 0;
    while (first_on < pattern.length && (pattern.level[first_on] == 0 || pattern.level[first_on] == 3)) first_on++;
    int64_t start = firing.edge_cycle[e] - int64_t(first_on * pattern.half_cycle);
    int level = 0;
    for (unsigned h = 0; h <= pattern.length; h++) {
      int next = h < pattern.length ? (pattern.level[h] == 3 ? 0 : pattern.level[h]) : 0;
      if (next != level) expected.push_back({uint64_t(start + int64_t(h * pattern.half_cycle)), next});
      level = next;
    }
    const std::vector<PulseEvent>& seen = firing.events[e];
    bool same = seen.size() == expected.size();
    for (size_t k = 0; same && k < seen.size(); k++)
      same = seen[k].cycle == expected[k].cycle && seen[k].level == expected[k].level;
    if (!same && edge_errors++ < 4) {
      std::string seen_text, expected_text;
      for (const PulseEvent& event : seen)
        seen_text += " " + std::to_string(int64_t(event.cycle) - start) + ":" + std::to_string(event.level);
      for (const PulseEvent& event : expected)
        expected_text += " " + std::to_string(int64_t(event.cycle) - start) + ":" + std::to_string(event.level);
      env.expect(false, "element %d pattern (cycle:level from its start)%s, programmed%s", e, seen_text.c_str(),
                 expected_text.c_str());
    }
  }

  // Echoes of this firing into the front ends
  int64_t frame0 = frame0_for(firing, line);
  line_frame0.push_back(frame0);
  std::vector<int> sign(kElements, pattern.level[0] == 2 ? -1 : 1);
  for (unsigned h = 0; h < pattern.length; h++)
    if (pattern.level[h] == 1 || pattern.level[h] == 2) {
      std::fill(sign.begin(), sign.end(), pattern.level[h] == 2 ? -1 : 1);
      break;
    }
  int64_t first = env.frontends.scene.add_firing(firing.edge_cycle, sign, pattern.centroid);
  env.expect(first > env.frontends.presented_max, "echo reaches frame %lld, already presented up to %lld",
             static_cast<long long>(first), static_cast<long long>(env.frontends.presented_max));
}

void Bench::on_packet(const jbf::Packet& packet) {
  size_t index = packets_checked++;
  if (index >= lines.size()) {
    env.expect(false, "packet with no line expected");
    return;
  }
  const jbf::Line& line = lines[index];
  const jbf::PacketHeader& header = packet.header;
  unsigned samples = jbf::samples_per_beam(config, line);
  env.expect(header.frame_index == (line.frame_index & 0xFFFF), "packet %zu frame index %u, expected %u", index,
             header.frame_index, line.frame_index);
  env.expect(header.firing_index == line.firing_index, "packet %zu firing index %u, expected %u", index,
             header.firing_index, line.firing_index);
  env.expect(header.first_beam == line.first_beam, "packet %zu first beam %u, expected %u", index, header.first_beam,
             line.first_beam);
  env.expect(header.beam_count == line.scan.beams, "packet %zu beam count %u, expected %u", index,
             header.beam_count, line.scan.beams);
  env.expect(header.samples_per_beam == samples, "packet %zu samples per beam %u, expected %u", index,
             header.samples_per_beam, samples);
  env.expect(header.dropped == 0, "packet %zu reports %u lines dropped", index, header.dropped);
  const jbf::PacketTrailer& trailer = packet.trailer;
  int handling = policy_for(index);
  if (handling == kFramingOnly) return;
  bool lane_event_expected = handling == kLaneEvent;
  env.expect(!trailer.truncated && !trailer.aborted && trailer.lane_event == lane_event_expected && !trailer.acquired,
             "packet %zu trailer flags T%d A%d L%d Q%d", index, trailer.truncated, trailer.aborted,
             trailer.lane_event, trailer.acquired);
  if (!check_samples || handling != kCheckAll || index >= line_frame0.size()) return;

  // Samples against the model
  jbf::LineResult result = model.line(config, line, line_frame0[index]);
  if (result.uncertain) {
    uncertain_lines++;
    std::printf("  packet %zu: a weighted tap falls where the ring timing is unspecified\n", index);
  }
  env.expect(trailer.out_of_window == result.out_of_window, "packet %zu out-of-window flag %d, model %d", index,
             trailer.out_of_window, result.out_of_window);
  env.expect(trailer.saturated == result.saturated, "packet %zu saturated flag %d, model %d", index,
             trailer.saturated, result.saturated);
  size_t count = std::min(packet.i.size(), result.i.size());
  env.expect(packet.i.size() == result.i.size(), "packet %zu has %zu samples, model %zu", index, packet.i.size(),
             result.i.size());
  LineReport report{unsigned(index), 0, 0.0, 0.0};
  for (size_t k = 0; k < count; k++) {
    if (std::abs(packet.i[k] - result.i[k]) > tolerance_lsb || std::abs(packet.q[k] - result.q[k]) > tolerance_lsb) {
      if (report.mismatches < 3)
        std::printf("  packet %zu sample %zu (beam %zu, n %zu): I %d Q %d, model I %d Q %d\n", index, k,
                    k % line.scan.beams, k / line.scan.beams, packet.i[k], packet.q[k], result.i[k], result.q[k]);
      report.mismatches++;
    }
    double error_i = packet.i[k] - result.reference_i[k];
    double error_q = packet.q[k] - result.reference_q[k];
    report.signal += result.reference_i[k] * result.reference_i[k] + result.reference_q[k] * result.reference_q[k];
    report.noise += error_i * error_i + error_q * error_q;
    error_i = packet.i[k] - result.ideal_i[k];
    error_q = packet.q[k] - result.ideal_q[k];
    exact_geometry_noise += error_i * error_i + error_q * error_q;
    error_i = result.i[k] - result.reference_i[k];
    error_q = result.q[k] - result.reference_q[k];
    model_noise += error_i * error_i + error_q * error_q;
    peak_magnitude = std::max(peak_magnitude, std::hypot(double(packet.i[k]), double(packet.q[k])));
  }
  if (report.mismatches && dump_mismatches) {
    FILE* dump = std::fopen(("packet" + std::to_string(index) + ".txt").c_str(), "w");
    for (size_t k = 0; k < count; k++)
      std::fprintf(dump, "%zu %d %d %d %d %.2f %.2f\n", k, packet.i[k], packet.q[k], result.i[k], result.q[k],
                   result.reference_i[k], result.reference_q[k]);
    std::fclose(dump);
  }
  exact_mismatches += report.mismatches;
  samples_compared += count;
  signal_power += report.signal;
  noise_power += report.noise;
  reports.push_back(report);
  double line_snr = report.noise > 0 ? 10.0 * std::log10(report.signal / report.noise) : 999.0;
  if (verbose)
    std::printf("bench: packet %zu line %u.%u, %zu samples, %llu bit-exact mismatches, SNR %.1f dB\n", index,
                line.frame_index, line.firing_index, count, static_cast<unsigned long long>(report.mismatches),
                line_snr);
}

// A core reset loses the line in flight and restarts the frame count
void Bench::forget_in_flight() {
  size_t kept = env.parser.packets.size();
  lines.resize(std::min(lines.size(), kept));
  line_frame0.resize(std::min(line_frame0.size(), kept));
  firings_seen = std::min(firings_seen, kept);
  packets_checked = kept;
  frame_counter = 0;
}

uint32_t Bench::calibrate(const jbf::Config& imaging) {
  // One firing at the centre with a lone reflector at the focus
  jbf::Config shot = imaging;
  shot.firing_count = 1;
  shot.firing.assign(1, imaging.firing[imaging.firing_count / 2]);
  shot.firing[0].origin = 0;
  shot.firing[0].scan_index = 15;
  shot.scan[15] = imaging.scan[imaging.firing[0].scan_index];
  shot.scan[15].beams = 1;
  shot.scan[15].depth = std::max(256u, shot.scan[15].depth);
  shot.decim_log2 = 0;
  shot.sys_offset = 0;
  shot.scan[15].pri = longest_line(shot) + 2;
  double reflector = shot.firing[0].focus * 64.0 * 128.0;
  std::vector<Scatterer> saved = env.frontends.scene.scatterers;
  env.frontends.scene.scatterers = {{0.0, reflector, 1.0}};
  bool saved_check = check_samples;
  check_samples = false;

  auto peak_of = [&](const jbf::Packet& packet) {
    size_t best = 0;
    std::vector<double> magnitude(packet.i.size());
    for (size_t k = 0; k < packet.i.size(); k++) {
      magnitude[k] = std::hypot(double(packet.i[k]), double(packet.q[k]));
      if (magnitude[k] > magnitude[best]) best = k;
    }
    if (best == 0 || best + 1 >= magnitude.size()) return double(best);
    double left = magnitude[best - 1], centre = magnitude[best], right = magnitude[best + 1];
    return best + 0.5 * (left - right) / (left - 2 * centre + right);
  };

  double truth = reflector / 256.0;
  double offset = 0.0;
  for (int pass = 0; pass < 2; pass++) {
    shot.sys_offset = uint32_t(std::max(0L, std::lround(offset)));
    apply(shot);
    run_single_frame(400000);
    calibration_peak = 0.0;
    double peak = peak_of(env.parser.packets.back());
    for (size_t k = 0; k < env.parser.packets.back().i.size(); k++)
      calibration_peak = std::max(calibration_peak, std::hypot(double(env.parser.packets.back().i[k]),
                                                               double(env.parser.packets.back().q[k])));
    std::printf("calibrate: pass %d, SYS_OFFSET %u, peak at sample %.3f, reflector at %.3f\n", pass,
                shot.sys_offset, peak, truth);
    if (pass == 0) offset = shot.sys_offset + 512.0 * (peak - truth);
    if (pass == 1)
      env.expect(std::fabs(peak - truth) < 0.1, "calibrated peak %.3f samples from the reflector", peak - truth);
  }

  // Check frame k and the round of the shot against the bit-exact model. Both are estimated from
  // the lane timing, and an error of a whole round still aligns the echoes but shifts the NCO phase.
  const jbf::Packet& packet = env.parser.packets.back();
  const jbf::Line& line = lines.back();
  int64_t round = (line_frame0.back() - (acquired_frame - first_release_slot)) / 4;
  size_t fewest = SIZE_MAX;
  int64_t best_shift = 0;
  int64_t best_rounds = 0;
  for (int64_t shift = -1; shift <= 1 && !release_slot_forced; shift++) {
    for (int64_t rounds = -1; rounds <= 1; rounds++) {
      int64_t base = acquired_frame + shift - first_release_slot;
      jbf::ReceiveModel trial(frames);
      trial.acquired(base);
      jbf::LineResult result = trial.line(config, line, base + 4 * (round + rounds));
      size_t differ = 0;
      for (size_t k = 0; k < std::min(result.i.size(), packet.i.size()); k++)
        differ += result.i[k] != packet.i[k] || result.q[k] != packet.q[k];
      std::printf("calibrate: frame k %+lld, round %+lld gives %zu of %zu samples different\n",
                  static_cast<long long>(shift), static_cast<long long>(rounds), differ, result.i.size());
      if (differ < fewest) {
        fewest = differ;
        best_shift = shift;
        best_rounds = rounds;
      }
    }
  }
  acquired_frame += best_shift;
  model.acquired(acquired_frame - first_release_slot);
  round0_correction -= 64 * best_rounds;
  round0_cycle -= 64 * best_rounds;
  std::printf("calibrate: frame %lld released in slot %d of round 0, round 0 estimate moved by %lld cycles\n",
              static_cast<long long>(acquired_frame), first_release_slot, static_cast<long long>(-64 * best_rounds));

  env.frontends.scene.scatterers = saved;
  check_samples = saved_check;
  uint32_t value = uint32_t(std::max(0L, std::lround(offset)));
  std::printf("calibrate: SYS_OFFSET = %u fine units (%.2f core cycles)\n", value, value / 8.0);
  return value;
}

}  // namespace tb
