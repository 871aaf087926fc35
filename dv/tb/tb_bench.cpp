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
  for (int e = 0; e < 128; e++) jbf::place_element(config, e, (e - 63.5) * pitch, 0.0);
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

const std::array<int16_t, 128>& FrameAdapter::frame(int64_t global) {
  const std::array<int16_t, 128>& own = presented(global);
  if (!substitutions) return own;
  auto found = substitutions->find(global);
  if (found == substitutions->end()) return own;

  // Build the frame lane by lane as it was released
  mixed_ = own;
  for (int lane = 0; lane < kLanes; lane++) {
    int64_t source = found->second[lane];
    if (source == global) continue;
    for (int channel = 0; channel < kChannels; channel++)
      mixed_[lane * kChannels + channel] = source < 0 ? 0 : presented(source)[lane * kChannels + channel];
  }
  return mixed_;
}

Bench::Bench(Env& env_in) : env(env_in), frames(env_in.frontends), model(frames) {
  frames.substitutions = &env.afe_substitutions;
  env.on_cycle = [this] {
    if (!drive_idle) return;
    int64_t now = int64_t(env.cycle_count);
    bool idle = true;
    for (const Flight& flight : flights) idle = idle && !(now > flight.fire_cycle && now < flight.end_cycle);
    env.afe_inputs.idle = idle;
  };
  env.pulse_quiet_close = 300;
  env.on_firing_open = [this](const Firing& firing) { on_firing_open(firing); };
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

  // Keep every lane's first frame clear of a timeout of the wait, which would leave lanes out
  int step = acquire_residue >= 0 ? 4 : 1;
  for (int attempt = 0; attempt < 64 && env.afe_model.phase() == afe::Phase::Wait; attempt++) {
    int64_t first = INT64_MAX, last = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      int64_t arrival = (env.lane_phase(lane) + (start + env.frontends.lanes[lane].lag) * kFrameTicks) / kCoreTicks;
      first = std::min(first, arrival);
      last = std::max(last, arrival);
    }
    int64_t since = first - 16 - env.afe_model.wait_first();
    int64_t next_timeout = env.afe_model.wait_first() + (since / afe::kTimeoutCycles + 1) * afe::kTimeoutCycles - 1;
    if (since >= 0 && last + 16 < next_timeout) break;
    start += step;
  }

  int64_t latest_arrival = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    LaneDrive& drive = env.frontends.lanes[lane];
    drive.present = true;
    drive.first_frame = start;
    latest_arrival = std::max(latest_arrival, env.lane_phase(lane) + (start + drive.lag) * kFrameTicks);
  }

  // Estimate k from the arrivals alone, printed next to the model's frame for comparison
  int64_t newest = start;
  for (int lane = 0; lane < kLanes; lane++) {
    int64_t first_arrival = env.lane_phase(lane) + (start + env.frontends.lanes[lane].lag) * kFrameTicks;
    newest = std::max(newest, start + (latest_arrival - first_arrival) / kFrameTicks);
  }
  frames.first_frame = start;
  uint64_t acquisitions = env.afe_acquisitions;
  uint32_t count = env.read(JBF_ACQ_COUNT);
  env.run_until([&] { return env.read(JBF_ACQ_COUNT) != count; }, 20000, "acquisition");
  wait_acquired(env, 2000);
  env.run_until([&] { return env.afe_acquisitions != acquisitions; }, 2000, "the receive-front model to acquire");

  follow_acquisition();
  int64_t arrival_cycle = latest_arrival / kCoreTicks;
  std::printf("bench: acquired on frame %lld, round 0 from cycle %lld, %lld cycles after the last lane's first "
              "frame (frame %lld) arrived\n",
              static_cast<long long>(acquired_frame), static_cast<long long>(round0_cycle),
              static_cast<long long>(round0_cycle - arrival_cycle), static_cast<long long>(newest));
}

// Round 0 and frame k come from the receive-front model, cycle by cycle from the specification
void Bench::follow_acquisition() {
  acquired_frame = env.afe_acquired_frame + first_release_slot;
  model.acquired(acquired_frame - first_release_slot);
  round0_cycle = env.afe_round0_cycle + round0_correction;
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

double edge_centroid(const jbf::Pattern& pattern) {
  unsigned length = std::min(pattern.length, 32u);
  unsigned first_on = 0;
  while (first_on < length && (pattern.level[first_on] == 0 || pattern.level[first_on] == 3)) first_on++;
  double half_cycle = pattern.half_cycle ? pattern.half_cycle : 1024;
  return double(pattern.centroid) - double(first_on) * half_cycle;
}

void open_line_echoes(Env& env, const jbf::Config& config, const jbf::Line& line) {
  jbf::TxPlan plan = jbf::transmit_plan(config, line);
  int fired = 0;
  for (int e = 0; e < kElements; e++) fired += plan.delay[e] >= 0;
  env.frontends.open_echoes(fired, edge_centroid(config.pattern[line.scan.pattern]));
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
  // The fire belongs to the round in progress in its cycle
  int64_t since = fire_cycle - round0_cycle;
  int64_t round = since >= 0 ? since / 64 : -((-since + 63) / 64);
  int64_t offset = since - 64 * round;
  if (fire_offset < 0) fire_offset = offset;
  env.expect(offset == fire_offset, "line %u.%u fired in cycle %lld of its round, earlier lines in cycle %lld",
             line.frame_index, line.firing_index, static_cast<long long>(offset), static_cast<long long>(fire_offset));
  if (verbose)
    std::printf("bench: line %u.%u fired at cycle %lld, round %lld, cycle %lld of the round\n", line.frame_index,
                line.firing_index, static_cast<long long>(fire_cycle), static_cast<long long>(round),
                static_cast<long long>(offset));
  return acquired_frame - first_release_slot + 4 * round;
}

// Echoes start with the firing's first edge, each element's from its own
void Bench::on_firing_open(const Firing&) {
  if (ignore_firings) return;
  size_t index = firings_seen;
  if (index >= lines.size() && continuous) expect_frame(config.firing_count);
  if (index >= lines.size()) return;
  open_line_echoes(env, config, lines[index]);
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
  int64_t fire_round = (frame0 - (acquired_frame - first_release_slot)) / 4;
  jbf::LineGeometry geometry(config, line, plan.t0, fire_round);
  int64_t fire_cycle = round0_cycle + 64 * fire_round + std::max<int64_t>(fire_offset, 0);
  flights.push_back({fire_cycle, round0_cycle + 64 * (fire_round + geometry.read_lag() + line.scan.depth)});
  env.expect(!firing.echo.late, "line %u.%u echo reaches frame %lld, already presented up to %lld (%.2f LSB lost)",
             line.frame_index, line.firing_index, static_cast<long long>(firing.echo.first_frame),
             static_cast<long long>(firing.echo.presented), firing.echo.lost_peak);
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
  bool lane_event_expected = handling == kLaneEvent || handling == kLaneEventChecked;
  bool lane_event_known = true;
  if (lane_events_from_model && index < flights.size()) {
    // Events near either end of the line may fall either side of its opening or closing at the output
    const Flight& flight = flights[index];
    lane_event_expected = false;
    for (int64_t cycle : env.afe_mark_cycles) {
      if (cycle > flight.fire_cycle + 64 && cycle < flight.end_cycle - 64) lane_event_expected = true;
      if ((cycle > flight.fire_cycle - 256 && cycle <= flight.fire_cycle + 64) ||
          (cycle >= flight.end_cycle - 64 && cycle < flight.end_cycle + 512))
        lane_event_known = false;
    }
    handling = kLaneEventChecked;
  }
  env.expect(!trailer.truncated && !trailer.aborted &&
                 (trailer.lane_event == lane_event_expected || (!lane_event_known && !lane_event_expected)) && !trailer.acquired,
             "packet %zu trailer flags T%d A%d L%d Q%d", index, trailer.truncated, trailer.aborted,
             trailer.lane_event, trailer.acquired);
  bool compare = handling == kCheckAll || handling == kLaneEventChecked;
  if (!check_samples || !compare || index >= line_frame0.size()) return;

  // Samples against the model
  jbf::LineResult result = model.line(config, line, line_frame0[index]);
  if (result.uncertain) {
    uncertain_lines++;
    std::printf("  packet %zu: a weighted tap falls where the ring timing is unspecified\n", index);
  }
  if (result.out_of_window_unsettled)
    std::printf("  packet %zu: the first out-of-window event meets the closing token, flag %d not judged\n", index,
                trailer.out_of_window);
  else
    env.expect(trailer.out_of_window == result.out_of_window, "packet %zu out-of-window flag %d, model %d", index,
               trailer.out_of_window, result.out_of_window);
  bool wide = packet.wide();
  double units = packet.units();
  env.expect(wide == config.out_wide, "packet %zu in the %s format, POST.WIDE %d", index, wide ? "wide" : "16-bit",
             config.out_wide);
  env.expect(trailer.saturated == result.saturated_in(wide), "packet %zu saturated flag %d, model %d", index,
             trailer.saturated, result.saturated_in(wide));
  env.expect(trailer.lag_range == result.lag_range, "packet %zu lag-range flag %d, model %d", index,
             trailer.lag_range, result.lag_range);
  size_t count = std::min(packet.i.size(), result.i.size());
  env.expect(packet.i.size() == result.i.size(), "packet %zu has %zu samples, model %zu", index, packet.i.size(),
             result.i.size());
  LineReport report{unsigned(index), 0, 0.0, 0.0, beam_errors(result, line.scan.beams, packet, count)};
  int64_t tolerance = int64_t(tolerance_lsb) * (wide ? int64_t(jbf::kWideUnits) : 1);
  for (size_t k = 0; k < count; k++) {
    int32_t model_i = result.sample_i(k, wide);
    int32_t model_q = result.sample_q(k, wide);
    if (std::llabs(int64_t(packet.i[k]) - model_i) > tolerance || std::llabs(int64_t(packet.q[k]) - model_q) > tolerance) {
      if (report.mismatches < 3)
        std::printf("  packet %zu sample %zu (beam %zu, n %zu): I %d Q %d, model I %d Q %d%s\n", index, k,
                    k % line.scan.beams, k / line.scan.beams, packet.i[k], packet.q[k], model_i, model_q,
                    wide ? " (wide)" : "");
      report.mismatches++;
    }
    double packet_i = packet.i[k] / units;
    double packet_q = packet.q[k] / units;
    double error_i = packet_i - result.reference_i[k];
    double error_q = packet_q - result.reference_q[k];
    report.signal += result.reference_i[k] * result.reference_i[k] + result.reference_q[k] * result.reference_q[k];
    report.noise += error_i * error_i + error_q * error_q;
    error_i = packet_i - result.ideal_i[k];
    error_q = packet_q - result.ideal_q[k];
    exact_geometry_noise += error_i * error_i + error_q * error_q;
    error_i = model_i / units - result.reference_i[k];
    error_q = model_q / units - result.reference_q[k];
    model_noise += error_i * error_i + error_q * error_q;
    peak_magnitude = std::max(peak_magnitude, std::hypot(packet_i, packet_q));
  }
  if (report.mismatches && dump_mismatches) {
    FILE* dump = std::fopen(("packet" + std::to_string(index) + ".txt").c_str(), "w");
    for (size_t k = 0; k < count; k++)
      std::fprintf(dump, "%zu %d %d %d %d %.2f %.2f\n", k, packet.i[k], packet.q[k], result.sample_i(k, wide),
                   result.sample_q(k, wide), result.reference_i[k], result.reference_q[k]);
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
  flights.resize(std::min(flights.size(), kept));
  for (Flight& flight : flights) flight.end_cycle = std::min(flight.end_cycle, int64_t(env.cycle_count));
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

  // Take the power centroid of the 13 samples around the largest. A parabola through the peak and its
  // neighbours follows a SYS_OFFSET error with a gain well below one on a 2.5 MHz phased array, so a
  // single correction stops about 100 fine units short there.
  auto peak_of = [&](const jbf::Packet& packet) {
    size_t best = 0;
    std::vector<double> power(packet.i.size());
    for (size_t k = 0; k < packet.i.size(); k++) {
      double value_i = packet.i[k] / packet.units();
      double value_q = packet.q[k] / packet.units();
      power[k] = value_i * value_i + value_q * value_q;
      if (power[k] > power[best]) best = k;
    }
    double sum = 0.0, moment = 0.0;
    for (size_t k = best >= 6 ? best - 6 : 0; k <= best + 6 && k < power.size(); k++) {
      sum += power[k];
      moment += double(k) * power[k];
    }
    return sum > 0.0 ? moment / sum : double(best);
  };

  double truth = reflector / 256.0;
  double offset = 0.0;
  for (int pass = 0; pass < 2; pass++) {
    shot.sys_offset = uint32_t(std::max(0L, std::lround(offset)));
    apply(shot);
    run_single_frame(400000);
    calibration_peak = 0.0;
    double peak = peak_of(env.parser.packets.back());
    const jbf::Packet& shot_packet = env.parser.packets.back();
    for (size_t k = 0; k < shot_packet.i.size(); k++)
      calibration_peak = std::max(calibration_peak, std::hypot(shot_packet.i[k] / shot_packet.units(),
                                                               shot_packet.q[k] / shot_packet.units()));
    std::printf("calibrate: pass %d, SYS_OFFSET %u, peak at sample %.3f, reflector at %.3f\n", pass,
                shot.sys_offset, peak, truth);
    if (pass == 0) offset = shot.sys_offset + 512.0 * (peak - truth);
    if (pass == 1)
      env.expect(std::fabs(peak - truth) < 0.1, "calibrated peak %.3f samples from the reflector", peak - truth);
  }

  // The shot must match the bit-exact model at the predicted frame k and round, with no correction
  const jbf::Packet& packet = env.parser.packets.back();
  const jbf::Line& line = lines.back();
  jbf::LineResult result = model.line(config, line, line_frame0.back());
  size_t differ = 0;
  for (size_t k = 0; k < std::min(result.i.size(), packet.i.size()); k++)
    differ += result.sample_i(k, packet.wide()) != packet.i[k] || result.sample_q(k, packet.wide()) != packet.q[k];
  std::printf("calibrate: predicted frame %lld and round 0 give %zu of %zu samples different\n",
              static_cast<long long>(acquired_frame), differ, result.i.size());
  env.expect(differ == 0 && packet.i.size() == result.i.size(),
             "calibration shot differs from the model in %zu samples at the predicted round", differ);

  env.frontends.scene.scatterers = saved;
  check_samples = saved_check;
  uint32_t value = uint32_t(std::max(0L, std::lround(offset)));
  std::printf("calibrate: SYS_OFFSET = %u fine units (%.2f core cycles)\n", value, value / 8.0);

  // The offset is the time from the sampling of RF frame 0 to the fire, which the specification's
  // receive-front timing and the front ends' own arrival times give without a shot. The shot
  // itself is good to 0.1 output sample (51.2 fine units).
  double predicted = 8.0 * double(round0_cycle + fire_offset - 16 * (acquired_frame - first_release_slot));
  std::printf("calibrate: predicted from the receive-front timing %.0f fine units, calibrated %u\n", predicted,
              value);
  env.expect(std::fabs(predicted - value) <= 51.2, "calibrated SYS_OFFSET %u differs from the predicted %.0f", value,
             predicted);
  return value;
}

}  // namespace tb
