// Scan scoreboard for control, stream and random tests

#include "tb_scan.h"

#include <algorithm>
#include <cmath>

#include "../../sw/jbf_regs.h"
#include "tb_program.h"

namespace tb {

jbf::Line make_line(const jbf::Config& config, unsigned frame, unsigned firing) {
  jbf::Line line;
  line.frame_index = frame;
  line.firing_index = firing;
  unsigned first_beam = 0;
  for (unsigned f = 0; f < firing && f < config.firing.size(); f++)
    first_beam += config.scan[config.firing[f].scan_index].beams;
  line.first_beam = first_beam;
  line.firing = config.firing[firing];
  line.scan = config.scan[line.firing.scan_index];
  return line;
}

jbf::Config control_list(unsigned lines, unsigned depth, int variant) {
  UseCase use_case;
  use_case.beams = 2;
  use_case.lines = lines;
  use_case.depth = depth;
  jbf::Config config = use_case_config(use_case);
  config.sys_offset = 320;
  config.out_gain = 0x0200;

  // Add a long pattern for aborts during the pulses
  jbf::Pattern& pattern = config.pattern[1];
  pattern.length = 32;
  pattern.half_cycle = 40;
  for (unsigned h = 0; h < 32; h++) pattern.level[h] = h == 0 ? 0 : (h % 5 == 3 ? 3 : 1 + (h & 1));
  pattern.centroid = 16 * 40;
  config.scan[1] = config.scan[0];
  config.scan[1].beams = 1 + unsigned(variant & 1) * 2;
  config.scan[1].mla_spacing = 24;
  config.scan[1].depth = depth + 16;
  config.scan[1].pattern = 1;

  // Vary angles and origins
  for (unsigned f = 0; f < lines; f++) {
    jbf::FiringEntry& entry = config.firing[f];
    entry.scan_index = (f + unsigned(variant)) % 2;
    entry.origin = int(6 * f) - int(3 * lines) + 2 * variant;
    entry.angle = (variant % 3 - 1) * 20 + int(f % 3) * 4;
  }
  set_pri(config, 6);
  return config;
}

// Set every PRI just above the longest line
void set_pri(jbf::Config& config, unsigned margin) {
  unsigned pri = longest_line(config) + margin;
  for (jbf::ScanEntry& scan : config.scan) scan.pri = pri;
}

namespace {

unsigned half_cycle_of(const jbf::Pattern& pattern) { return pattern.half_cycle ? pattern.half_cycle : 1024; }

unsigned first_on_of(const jbf::Pattern& pattern) {
  unsigned length = std::min(pattern.length, 32u);
  unsigned first_on = 0;
  while (first_on < length && (pattern.level[first_on] == 0 || pattern.level[first_on] == 3)) first_on++;
  return first_on;
}

}  // namespace

int64_t fire_cycle_of(const jbf::Config& config, const jbf::Line& line, const Firing& firing) {
  const jbf::Pattern& pattern = config.pattern[line.scan.pattern];
  jbf::TxPlan plan = jbf::transmit_plan(config, line);
  return int64_t(firing.first_edge_cycle) - int64_t(first_on_of(pattern) * half_cycle_of(pattern)) -
         plan.fire_to_edge;
}

// Compare every element's levels with the transmit model, all low from cycle cut
void check_firing(Env& env, const jbf::Config& config, const jbf::Line& line, const Firing& firing, int64_t cut) {
  const jbf::Pattern& pattern = config.pattern[line.scan.pattern];
  jbf::TxPlan plan = jbf::transmit_plan(config, line);
  int64_t fire = fire_cycle_of(config, line, firing);
  int64_t half = half_cycle_of(pattern);
  unsigned length = std::min(pattern.length, 32u);
  unsigned errors = 0;
  int model_first = -1, pins_first = -1;
  for (int e = 0; e < kElements; e++) {
    if (plan.delay[e] == 0 && model_first < 0) model_first = e;
    if (firing.edge_cycle[e] == int64_t(firing.first_edge_cycle) && pins_first < 0) pins_first = e;
  }
  for (int e = 0; e < kElements; e++) {
    std::vector<PulseEvent> expected;
    int level = 0;
    if (plan.delay[e] >= 0) {
      int64_t start = fire + plan.fire_to_edge + plan.delay[e];
      for (unsigned h = 0; h <= length; h++) {
        int64_t cycle = start + int64_t(h) * half;
        if (cycle >= cut) break;
        int next = h < length ? (pattern.level[h] == 3 ? 0 : pattern.level[h]) : 0;
        if (next != level) expected.push_back({uint64_t(cycle), next});
        level = next;
      }
    }
    if (level != 0 && cut != INT64_MAX) expected.push_back({uint64_t(cut), 0});
    const std::vector<PulseEvent>& seen = firing.events[e];
    bool same = seen.size() == expected.size();
    for (size_t k = 0; same && k < seen.size(); k++)
      same = seen[k].cycle == expected[k].cycle && seen[k].level == expected[k].level;
    if (!same && errors++ < 3) {
      std::string seen_text, expected_text;
      for (const PulseEvent& event : seen)
        seen_text += " " + std::to_string(int64_t(event.cycle) - fire) + ":" + std::to_string(event.level);
      for (const PulseEvent& event : expected)
        expected_text += " " + std::to_string(int64_t(event.cycle) - fire) + ":" + std::to_string(event.level);
      env.expect(false, "line %u.%u element %d pulses (cycle:level from the fire)%s, model%s", line.frame_index,
                 line.firing_index, e, seen_text.c_str(), expected_text.c_str());
    }
  }
  if (errors)
    std::printf("  line %u.%u: %u elements differ; earliest element %d on the pins, %d in the model\n",
                line.frame_index, line.firing_index, errors, pins_first, model_first);
}

ScanCheck::ScanCheck(Env& env_in) : env(env_in), bench(env_in) {
  env.on_packet = nullptr;
  env.on_firing_open = nullptr;
  env.on_firing = nullptr;
  env.pulse_quiet_close = 300;
  bench.verbose = false;
}

void ScanCheck::start(const jbf::Config& first, double tone, double noise) {
  for (int lane = 0; lane < kLanes; lane++) env.frontends.lanes[lane].present = false;
  env.frontends.tone_amplitude = tone;
  env.frontends.tone_cycles_per_frame = first.nco_step / 65536.0 + 0.003;
  env.frontends.noise_lsb = noise;
  env.power_on_reset();

  // Configure while idle, then acquire
  program_config(env, first);
  swap_now(env);
  bench.config = first;
  bench.config.firing.resize(first.firing_count);
  bench.acquire(4);
}

void ScanCheck::add_echoes(const jbf::Config& config, const std::vector<Scatterer>& points, double scale) {
  EchoScene& scene = env.frontends.scene;
  scene.element_x.assign(kElements, 0.0);
  scene.element_z.assign(kElements, 0.0);
  for (int e = 0; e < kElements; e++) {
    jbf::Point position = jbf::element_position(config, e);
    scene.element_x[e] = position.x;
    scene.element_z[e] = position.z;
  }
  scene.cycles_per_fine = config.nco_step / 65536.0 / 128.0;
  scene.sigma_fine = 0.6 / scene.cycles_per_fine;
  scene.amplitude_scale = scale;
  scene.scatterers = points;

  // Take each firing as the next entry of the list; a frame already built keeps its samples, so a late echo
  // only weakens the scene
  env.on_firing_open = [this, config](const Firing&) {
    unsigned index = unsigned((env.firings.size() - 1) % std::max(config.firing_count, 1u));
    open_line_echoes(env, config, make_line(config, 0, index));
  };
  env.on_firing = [this](const Firing& firing) {
    if (!firing.echo.late) return;
    late_echoes++;
    late_peak = std::max(late_peak, firing.echo.lost_peak);
  };
}

void ScanCheck::load_shadow(const jbf::Config& config) { program_config(env, config); }

void ScanCheck::abort() {
  env.write(JBF_CMD, JBF_CMD_ABORT_MASK);
  abort_cycles.push_back(env.cycle_count);
  if (verbose) std::printf("scan: abort completed at cycle %llu\n", static_cast<unsigned long long>(env.cycle_count));
}

void ScanCheck::run_cycles(uint64_t count) { env.cycle(count); }

void ScanCheck::wait_packets(size_t count, uint64_t limit) {
  env.run_until([&] { return env.parser.packets.size() >= count; }, limit, "packets");
}

// Wait for a quiet stream, quiet pulsers and a stopped scan
void ScanCheck::wait_idle(uint64_t limit) {
  uint64_t quiet = 0;
  env.run_until(
      [&] {
        bool busy = env.parser.in_packet() || env.top->axis_tvalid || env.pulses_active();
        quiet = busy ? 0 : quiet + 1;
        if (quiet > 400 && (env.read(JBF_STATUS) & JBF_STATUS_SCANNING_MASK)) quiet = 0;
        return quiet > 400;
      },
      limit, "an idle stream");
}

bool ScanCheck::align(const jbf::Config& config, const jbf::Line& line, const jbf::Packet& packet,
                      int64_t fire_cycle) {
  int64_t base = bench.acquired_frame;
  int64_t round = std::llround(double(fire_cycle - bench.round0_cycle) / 64.0);
  size_t fewest = SIZE_MAX;
  int64_t best_shift = 0;
  int64_t best_rounds = 0;
  unsigned exact = 0;
  for (int64_t shift = -1; shift <= 1; shift++) {
    for (int64_t rounds = -1; rounds <= 1; rounds++) {
      if (round + rounds < 0) continue;
      jbf::ReceiveModel trial(bench.frames);
      trial.acquired(base + shift);
      jbf::LineResult result = trial.line(config, line, base + shift + 4 * (round + rounds));
      size_t differ = 0;
      size_t count = std::min(result.i.size(), packet.i.size());
      for (size_t k = 0; k < count; k++)
        differ += result.sample_i(k, packet.wide()) != packet.i[k] || result.sample_q(k, packet.wide()) != packet.q[k];
      exact += differ == 0;
      if (differ < fewest) {
        fewest = differ;
        best_shift = shift;
        best_rounds = rounds;
      }
    }
  }
  bench.acquired_frame += best_shift;
  bench.model.acquired(bench.acquired_frame);
  bench.round0_cycle -= 64 * best_rounds;
  std::printf("scan: round 0 aligned on line %u.%u: frame k %+lld, round %+lld, %zu samples differ%s\n",
              line.frame_index, line.firing_index, static_cast<long long>(best_shift),
              static_cast<long long>(best_rounds), fewest, exact > 1 ? ", ambiguous" : "");

  // A line that several alignments reproduce does not settle it, so the next line is tried again
  aligned_ = exact == 1;
  return fewest == 0;
}

void ScanCheck::settle() {
  while (judged_ < env.parser.packets.size()) {
    const jbf::Packet& packet = env.parser.packets[judged_];
    size_t next = firings_used + packet.header.dropped;
    if (next < env.firings.size() && !env.firings[next].closed) break;
    judge(judged_++);
  }
}

void ScanCheck::judge(size_t index) {
  const jbf::Packet& packet = env.parser.packets[index];
  const jbf::PacketHeader& header = packet.header;
  const jbf::PacketTrailer& trailer = packet.trailer;
  PacketRecord record;
  record.packet = index;
  record.frame = header.frame_index;
  record.firing = header.firing_index;
  record.dropped_before = header.dropped;
  record.aborted = trailer.aborted;
  record.truncated = trailer.truncated;
  record.samples = trailer.sample_count;

  // Skip the firings of dropped lines
  firings_used = std::min(env.firings.size(), firings_used + header.dropped);
  dropped_seen += header.dropped;

  // Give an aborted line the next firing only if its pulses began before the abort
  const Firing* firing = nullptr;
  if (firings_used < env.firings.size()) {
    const Firing& candidate = env.firings[firings_used];
    bool owns = candidate.first_edge_cycle < packet.last_cycle;
    if (trailer.aborted) {
      uint64_t closing = 0;
      for (uint64_t cycle : abort_cycles)
        if (cycle < packet.last_cycle) closing = std::max(closing, cycle);
      owns = owns && candidate.first_edge_cycle <= closing + 2;
    }
    if (owns) {
      firing = &candidate;
      record.firing_record = int64_t(firings_used);
      firings_used++;
    }
  }
  if (!firing) {
    if (trailer.aborted)
      aborted_unfired++;
    else
      env.expect(false, "packet %zu (line %u.%u) has no firing on the pulsers", index, header.frame_index,
                 header.firing_index);
  }
  int64_t cut = INT64_MAX;
  if (trailer.aborted) {
    for (uint64_t cycle : abort_cycles)
      if (cycle < packet.last_cycle && firing && cycle + 2 >= firing->first_edge_cycle) cut = std::min<int64_t>(cut, cycle + 2);
  }

  // Match header and samples per list
  unsigned mask = header.frame_index < allowed.size() ? allowed[header.frame_index] : ~0u;
  jbf::LineResult chosen_result;
  bool have_result = false;
  std::string why;
  for (size_t l = 0; l < lists.size(); l++) {
    if (!((mask >> l) & 1)) continue;
    const jbf::Config& config = lists[l];
    if (header.firing_index >= config.firing_count) continue;
    jbf::Line line = make_line(config, header.frame_index, header.firing_index);
    unsigned per_beam = jbf::samples_per_beam(config, line);
    if (header.first_beam != line.first_beam || header.beam_count != line.scan.beams ||
        header.samples_per_beam != per_beam || header.wide != config.out_wide) {
      why += " list " + std::to_string(l) + " header";
      continue;
    }
    size_t full = size_t(per_beam) * line.scan.beams;
    if (!firing || packet.i.empty()) {
      if (packet.i.empty()) record.matches |= 1u << l;
      record.expected_samples = full;
      continue;
    }
    int64_t fire = fire_cycle_of(config, line, *firing);
    if (!aligned_ && align_round0) align(config, line, packet, fire);
    int64_t round = std::llround(double(fire - bench.round0_cycle) / 64.0);
    jbf::LineResult result = bench.model.line(config, line, bench.acquired_frame + 4 * round);
    size_t sent = std::min<size_t>(trailer.sample_count, packet.i.size());
    size_t differ = 0;
    if (sent > result.i.size()) differ = sent;
    bool wide = packet.wide();
    for (size_t k = 0; k < sent && k < result.i.size(); k++) {
      if (packet.i[k] == result.sample_i(k, wide) && packet.q[k] == result.sample_q(k, wide)) continue;
      if (differ < 3 && verbose)
        std::printf("  packet %zu list %zu sample %zu (beam %zu, n %zu): I %d Q %d, model I %d Q %d%s\n", index, l,
                    k, k % line.scan.beams, k / line.scan.beams, packet.i[k], packet.q[k], result.sample_i(k, wide),
                    result.sample_q(k, wide), wide ? " (wide)" : "");
      differ++;
    }
    if (differ > 0 && result.uncertain) {
      std::printf("  packet %zu list %zu: %zu samples differ where the ring timing is unspecified\n", index, l, differ);
      uncertain++;
      differ = 0;
    }
    if (differ == 0) {
      samples_compared += sent;
      record.matches |= 1u << l;
      if (!have_result) {
        chosen_result = result;
        have_result = true;
        record.fire_cycle = fire;
        record.fire_round = round;
        record.read_lag = result.read_lag;
        record.expected_samples = full;
      }
    } else {
      why += " list " + std::to_string(l) + " " + std::to_string(differ) + " samples";
    }
  }
  for (size_t l = 0; l < lists.size(); l++)
    if ((record.matches >> l) & 1) {
      record.list = int(l);
      break;
    }
  if (record.list < 0) unmatched++;
  env.expect(record.list >= 0, "packet %zu (line %u.%u) matches no list:%s", index, header.frame_index,
             header.firing_index, why.c_str());

  // Check the trailer
  bool cut_short = trailer.aborted || trailer.truncated;
  env.expect(!trailer.lane_event && !trailer.acquired, "packet %zu trailer lane event %d, acquired %d", index,
             trailer.lane_event, trailer.acquired);
  if (record.list >= 0) {
    if (!cut_short)
      env.expect(trailer.sample_count == record.expected_samples, "packet %zu sent %u of %zu samples unmarked", index,
                 trailer.sample_count, record.expected_samples);
    if (trailer.truncated && !trailer.aborted)
      env.expect(trailer.sample_count < record.expected_samples && (packet.wide() || trailer.sample_count % 2 == 0),
                 "packet %zu truncated after %u of %zu samples", index, trailer.sample_count, record.expected_samples);
    if (trailer.aborted) env.expect(trailer.sample_count <= record.expected_samples, "packet %zu too long", index);
    if (have_result && !cut_short) {
      env.expect(trailer.saturated == chosen_result.saturated_in(packet.wide()), "packet %zu saturated flag %d, model %d",
                 index, trailer.saturated, chosen_result.saturated_in(packet.wide()));
      if (chosen_result.out_of_window_unsettled)
        std::printf("  packet %zu: the first out-of-window event meets the closing token, flag %d not judged\n",
                    index, trailer.out_of_window);
      else
        env.expect(trailer.out_of_window == chosen_result.out_of_window, "packet %zu out-of-window flag %d, model %d",
                   index, trailer.out_of_window, chosen_result.out_of_window);
      env.expect(trailer.lag_range == chosen_result.lag_range, "packet %zu lag-range flag %d, model %d", index,
                 trailer.lag_range, chosen_result.lag_range);
    }
    if (firing && check_pulses)
      check_firing(env, lists[record.list], make_line(lists[record.list], header.frame_index, header.firing_index),
                   *firing, cut);
  }
  if (verbose)
    std::printf("scan: packet %zu line %u.%u list %d, %u samples%s%s%s, fire round %lld\n", index, header.frame_index,
                header.firing_index, record.list, trailer.sample_count, trailer.truncated ? " truncated" : "",
                trailer.aborted ? " aborted" : "", header.dropped ? " after drops" : "",
                static_cast<long long>(record.fire_round));
  records.push_back(record);
}

int64_t ScanCheck::line_end_cycle(const PacketRecord& record) const {
  if (record.fire_cycle < 0 || record.list < 0) return -1;
  const jbf::Config& config = lists[record.list];
  jbf::Line line = make_line(config, record.frame, record.firing);
  return record.fire_cycle + 64 * int64_t(record.read_lag + line.scan.depth) - 1;
}

void ScanCheck::check_sequence() {
  for (size_t k = 0; k < records.size(); k++) {
    const PacketRecord& record = records[k];
    if (k == 0) {
      env.expect(record.frame == 0 && record.firing == 0, "first packet is line %u.%u", record.frame, record.firing);
      continue;
    }
    const PacketRecord& previous = records[k - 1];
    unsigned count = previous.list >= 0 ? lists[previous.list].firing_count : 0;
    unsigned frame = previous.frame;
    unsigned firing = previous.firing + 1 + record.dropped_before;
    while (count && firing >= count) {
      firing -= count;
      frame++;
    }

    // End the frame on an abort after the previous fire
    bool ended = previous.aborted;
    std::vector<uint64_t> ends = abort_cycles;
    ends.insert(ends.end(), frame_ends.begin(), frame_ends.end());
    if (!record.aborted || record.fire_cycle >= 0)
      for (uint64_t cycle : ends)
        if (int64_t(cycle) + 2 >= previous.fire_cycle &&
            (record.fire_cycle < 0 || int64_t(cycle) + 1 < record.fire_cycle))
          ended = true;
    if (ended && record.dropped_before == 0) {
      frame = previous.frame + 1;
      firing = 0;
    }
    env.expect((record.frame & 0xFFFF) == (frame & 0xFFFF) && record.firing == firing,
               "packet %zu is line %u.%u, expected %u.%u", record.packet, record.frame, record.firing, frame, firing);
  }
}

void ScanCheck::account(uint32_t drop_count) {
  wait_idle(200000);
  settle();
  env.expect(judged_ == env.parser.packets.size(), "%zu packets not judged", env.parser.packets.size() - judged_);
  size_t fired = env.firings.size() + aborted_unfired;
  size_t trailing = drop_count >= dropped_seen ? drop_count - dropped_seen : 0;
  env.expect(drop_count >= dropped_seen, "DROP_COUNT %u below the %zu drops reported in headers", drop_count,
             dropped_seen);
  env.expect(fired == records.size() + drop_count,
             "%zu lines fired (%zu with pulses), but %zu packets and %u drops account for them", fired,
             env.firings.size(), records.size(), drop_count);
  env.expect(firings_used + trailing == env.firings.size(), "%zu firings matched, %zu trailing drops, %zu seen",
             firings_used, trailing, env.firings.size());
  std::printf("scan: %zu lines fired, %zu packets (%zu aborted without pulses), %u dropped, %llu samples compared\n",
              fired, records.size(), aborted_unfired, drop_count, static_cast<unsigned long long>(samples_compared));
}

}  // namespace tb
