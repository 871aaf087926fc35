// Sequencer controls through the top

#include <algorithm>
#include <functional>
#include <string>

#include "../../sw/jbf_regs.h"
#include "../model/jbf_stages.h"
#include "tb_program.h"
#include "tb_scan.h"
#include "tb_tests.h"

namespace tb {

namespace {

uint64_t pri_cycles(const jbf::Config& config) { return 64ull * config.scan[0].pri; }

void pulse_trigger(Env& env) {
  env.top->trig_in = 1;
  env.cycle(6);
  env.top->trig_in = 0;
  env.cycle(6);
}

// Wait for firing number count, from 0
void wait_firing(Env& env, size_t count, uint64_t limit, const char* what) {
  env.run_until([&] { return env.firings.size() > count; }, limit, what);
}

uint64_t fire_of(const ScanCheck& scan, const jbf::Config& config, unsigned frame, unsigned firing, size_t record) {
  return uint64_t(fire_cycle_of(config, make_line(config, frame, firing), scan.env.firings[record]));
}

// Count a line's rounds, read lag included
unsigned line_rounds(const jbf::Config& config, const jbf::Line& line) {
  jbf::TxPlan plan = jbf::transmit_plan(config, line);
  jbf::LineGeometry geometry(config, line, plan.t0, 0);
  return geometry.read_lag() + line.scan.depth;
}

// Fill the table past the list with words of its own, so that a partial copy shows
void fill_table(jbf::Config& config, uint32_t salt) {
  while (config.firing.size() < JBF_FIRING_ENTRIES) {
    uint32_t word = (uint32_t(config.firing.size()) * 0x9E3779B1u) ^ salt;
    jbf::FiringEntry entry;
    entry.mode = word & 3;
    entry.scan_index = (word >> 2) & 15;
    entry.origin = int((word >> 6) & 0x3FF) - 512;
    entry.angle = int((word >> 16) & 0x1FF) - 256;
    entry.focus = (word >> 25) & 0x7F;
    config.firing.push_back(entry);
  }
}

// Acquire and program one list, with a tone and noise on every channel
void start_scan(ScanCheck& scan, const jbf::Config& list) {
  scan.lists = {list};
  scan.start(list, 3000, 200);
}

uint32_t err_clear(Env& env) {
  uint32_t err = env.read(JBF_ERR);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  return err;
}

void finish(ScanCheck& scan) {
  scan.account(scan.env.read(JBF_DROP_COUNT));
  scan.check_sequence();
  scan.env.expect(scan.unmatched == 0, "%zu packets differ from the model", scan.unmatched);
  scan.env.expect(scan.samples_compared > 0, "no samples compared");
}

}  // namespace

void test_ctl_trigger(Env& env, const Args&) {
  jbf::Config list = control_list(4, 48, 0);
  ScanCheck scan(env);
  start_scan(scan, list);
  uint64_t pri = pri_cycles(list);

  // Run on the trigger with no edge
  std::printf("ctl_trigger: no trigger, no firing\n");
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK | JBF_CTRL_TRIG_EXT_MASK);
  env.cycle(3 * pri);
  env.expect(env.firings.empty(), "pulsers fired with no trigger");

  // Fire each line on a trigger edge
  auto triggered = [&](unsigned frame, unsigned firing) {
    size_t before = env.firings.size();
    uint64_t edge = env.cycle_count;
    pulse_trigger(env);
    wait_firing(env, before, 4000, "the triggered firing");
    uint64_t fire = fire_of(scan, list, frame, firing, before);
    env.expect(fire > edge && fire <= edge + 72, "line %u.%u fired %lld cycles after the trigger edge", frame, firing,
               static_cast<long long>(fire - edge));
    std::printf("ctl_trigger: line %u.%u fired %llu cycles after its trigger\n", frame, firing,
                static_cast<unsigned long long>(fire - edge));
    return fire;
  };
  uint64_t first_fire = triggered(0, 0);

  // Trigger early, during the line
  std::printf("ctl_trigger: early trigger\n");
  err_clear(env);
  env.cycle(640);
  pulse_trigger(env);
  env.cycle(8);
  env.expect((env.read(JBF_ERR) & JBF_ERR_TRIGGER_EARLY_MASK) != 0, "TRIGGER_EARLY not raised by an early edge");
  scan.wait_packets(1, 40000);
  env.cycle(3 * pri);
  env.expect(env.firings.size() == 1, "the early trigger fired a line (%zu firings)", env.firings.size());
  err_clear(env);

  // Fire the rest, RUN cleared before the last
  for (unsigned firing = 1; firing < 4; firing++) {
    if (firing == 3) env.write(JBF_CTRL, JBF_CTRL_TRIG_EXT_MASK);
    uint64_t fire = triggered(0, firing);
    env.expect((fire - first_fire) % 64 == 0, "line 0.%u fired off the round grid", firing);
    scan.wait_packets(firing + 1, 40000);
    env.cycle(200);
  }
  scan.wait_idle(40000);
  env.expect((scan.status() & JBF_STATUS_SCANNING_MASK) == 0, "still scanning after the frame with RUN clear");

  // Arm while idle
  std::printf("ctl_trigger: trigger while idle arms the next firing\n");
  pulse_trigger(env);
  env.cycle(2000);
  env.expect(env.firings.size() == 4, "the idle trigger fired a line");
  size_t before = env.firings.size();
  uint64_t single = env.cycle_count;
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  wait_firing(env, before, 64 * 40, "the armed firing");
  std::printf("ctl_trigger: armed line fired %llu cycles after CMD.SINGLE\n",
              static_cast<unsigned long long>(fire_of(scan, list, 1, 0, before) - single));

  // Hold the next line without an edge
  scan.wait_packets(5, 40000);
  env.cycle(3 * pri);
  env.expect(env.firings.size() == 5, "line 1.1 fired with no trigger after line 1.0");
  for (unsigned firing = 1; firing < 4; firing++) {
    triggered(1, firing);
    scan.wait_packets(5 + firing, 40000);
    env.cycle(200);
  }
  env.expect((env.read(JBF_ERR) & JBF_ERR_TRIGGER_EARLY_MASK) == 0, "TRIGGER_EARLY raised by edges after the lines");
  finish(scan);
  env.expect(scan.records.size() == 8, "%zu packets, expected 8", scan.records.size());
}

void test_ctl_pri_stretch(Env& env, const Args&) {
  jbf::Config list = control_list(4, 48, 0);
  for (jbf::ScanEntry& entry : list.scan) entry.pri = 1;
  ScanCheck scan(env);
  start_scan(scan, list);
  err_clear(env);

  // Poll and clear PRI_STRETCH through one frame
  std::printf("ctl_pri_stretch: PRI of one round, one frame\n");
  std::vector<uint64_t> raised;
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  uint64_t start = env.cycle_count;
  while (env.parser.packets.size() < 4 && env.cycle_count - start < 200000) {
    env.cycle(24);
    if (env.read(JBF_ERR) & JBF_ERR_PRI_STRETCH_MASK) {
      raised.push_back(env.cycle_count);
      env.write(JBF_ERR, JBF_ERR_PRI_STRETCH_MASK);
    }
  }
  finish(scan);
  env.expect(scan.records.size() == 4, "%zu packets, expected 4", scan.records.size());
  if (scan.records.size() != 4) return;

  // Count raises per line
  for (size_t f = 0; f < 4; f++) {
    int64_t from = f == 0 ? int64_t(start) : scan.records[f - 1].fire_cycle;
    int64_t to = scan.records[f].fire_cycle;
    size_t count = 0;
    for (uint64_t cycle : raised) count += int64_t(cycle) > from && int64_t(cycle) <= to + 30;
    env.expect(count == (f == 0 ? 0u : 1u), "PRI_STRETCH raised %zu times before line 0.%zu", count, f);
    if (f == 0) continue;

    // Check the stretched fire time
    const PacketRecord& previous = scan.records[f - 1];
    int64_t rounds = (to - previous.fire_cycle) / 64;
    unsigned expected = previous.read_lag + make_line(list, 0, unsigned(f - 1)).scan.depth;
    std::printf("ctl_pri_stretch: line 0.%zu fired %lld rounds after the previous, its read lag plus depth is %u\n",
                f, static_cast<long long>(rounds), expected);
    env.expect((to - previous.fire_cycle) % 64 == 0 && rounds == int64_t(expected),
               "line 0.%zu fired %lld cycles after line 0.%zu, expected %u rounds", f,
               static_cast<long long>(to - previous.fire_cycle), f - 1, expected);
  }
}

void test_ctl_freeze(Env& env, const Args&) {
  jbf::Config list = control_list(6, 48, 1);
  ScanCheck scan(env);
  start_scan(scan, list);
  uint64_t pri = pri_cycles(list);

  // Freeze while line 0.1 receives
  std::printf("ctl_freeze: freeze during line 0.1\n");
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  wait_firing(env, 1, 40000, "line 0.1");
  env.cycle(64 * 8);
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK | JBF_CTRL_FREEZE_MASK);
  env.expect((scan.status() & JBF_STATUS_FROZEN_MASK) == 0, "FROZEN set with a line in flight");
  env.run_until([&] { return (scan.status() & JBF_STATUS_FROZEN_MASK) != 0; }, 40000, "STATUS.FROZEN");
  env.cycle(3 * pri);
  uint32_t status = scan.status();
  env.expect((status & (JBF_STATUS_FROZEN_MASK | JBF_STATUS_SCANNING_MASK)) ==
                 (JBF_STATUS_FROZEN_MASK | JBF_STATUS_SCANNING_MASK),
             "STATUS 0x%08X while frozen", status);
  env.expect(env.firings.size() == 2, "%zu firings while frozen after two", env.firings.size());

  // Resume with the held firing
  uint64_t resume = env.cycle_count;
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  wait_firing(env, 2, 4000, "the firing after the freeze");
  uint64_t fire = fire_of(scan, list, 0, 2, 2);
  env.expect(fire > resume && fire <= resume + 72, "line 0.2 fired %lld cycles after FREEZE was cleared",
             static_cast<long long>(fire - resume));
  env.write(JBF_CTRL, 0);
  scan.wait_idle(400000);

  // Freeze before a single frame
  std::printf("ctl_freeze: freeze before the frame's first firing\n");
  env.write(JBF_CTRL, JBF_CTRL_FREEZE_MASK);
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  env.cycle(3 * pri);
  status = scan.status();
  env.expect(env.firings.size() == 6, "%zu firings with FREEZE set before the frame", env.firings.size());
  env.expect((status & JBF_STATUS_FROZEN_MASK) != 0, "FROZEN clear before the frame, STATUS 0x%08X", status);
  resume = env.cycle_count;
  env.write(JBF_CTRL, 0);
  wait_firing(env, 6, 4000, "line 1.0");
  fire = fire_of(scan, list, 1, 0, 6);
  env.expect(fire > resume && fire <= resume + 72, "line 1.0 fired %lld cycles after FREEZE was cleared",
             static_cast<long long>(fire - resume));
  scan.wait_packets(12, 400000);
  finish(scan);
  env.expect(scan.records.size() == 12, "%zu packets, expected 12", scan.records.size());
}

void test_ctl_single_run(Env& env, const Args&) {
  jbf::Config list = control_list(3, 48, 0);
  ScanCheck scan(env);
  start_scan(scan, list);
  uint64_t pri = pri_cycles(list);

  // Scan one frame on CMD.SINGLE
  std::printf("ctl_single_run: CMD.SINGLE\n");
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  scan.wait_packets(3, 200000);
  scan.wait_idle(40000);
  env.cycle(2 * pri);
  env.expect(env.firings.size() == 3, "%zu firings after one single frame of 3", env.firings.size());
  uint32_t status = scan.status();
  env.expect((status & JBF_STATUS_SCANNING_MASK) == 0, "SCANNING set after the single frame");
  uint32_t position = env.read(JBF_POSITION);
  env.expect(JBF_FIELD_GET(JBF_POSITION_FRAME, position) == 0 && JBF_FIELD_GET(JBF_POSITION_FIRING, position) == 2,
             "POSITION 0x%08X after line 0.2", position);

  // Run until RUN falls in frame 2
  std::printf("ctl_single_run: RUN, cleared during frame 2\n");
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  wait_firing(env, 7, 400000, "line 2.1");
  env.write(JBF_CTRL, 0);
  env.expect((scan.status() & JBF_STATUS_SCANNING_MASK) != 0, "SCANNING fell before the frame boundary");
  scan.wait_packets(9, 400000);
  scan.wait_idle(40000);
  env.cycle(2 * pri);
  env.expect(env.firings.size() == 9, "%zu firings, expected the scan to stop after frame 2", env.firings.size());
  position = env.read(JBF_POSITION);
  env.expect(JBF_FIELD_GET(JBF_POSITION_FRAME, position) == 2 && JBF_FIELD_GET(JBF_POSITION_FIRING, position) == 2,
             "POSITION 0x%08X after line 2.2", position);
  finish(scan);
  env.expect(scan.records.size() == 9, "%zu packets, expected 9", scan.records.size());

  // Check the PRI between lines
  for (size_t k = 1; k < scan.records.size(); k++) {
    if (k == 3) continue;
    int64_t gap = scan.records[k].fire_cycle - scan.records[k - 1].fire_cycle;
    env.expect(gap == int64_t(pri), "line %u.%u fired %lld cycles after the previous, PRI is %llu",
               scan.records[k].frame, scan.records[k].firing, static_cast<long long>(gap),
               static_cast<unsigned long long>(pri));
  }
}

void test_ctl_abort(Env& env, const Args&) {
  jbf::Config list = control_list(4, 48, 0);
  ScanCheck scan(env);
  start_scan(scan, list);
  uint64_t pri = pri_cycles(list);
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);

  // Abort while line 0.1 plays its pattern
  std::printf("ctl_abort: abort in mid-line, pulses playing\n");
  wait_firing(env, 1, 40000, "line 0.1");
  env.cycle(330);
  env.expect(env.pulses_active(), "no pulse playing at the abort point");
  scan.abort();
  env.cycle(2);
  env.expect(!env.pulses_active(), "pulsers active in the third cycle after the abort write");

  // Abort around the fire of entry 1
  unsigned frame = 1;
  size_t fired = 2;
  for (int offset = -2; offset <= 2; offset++) {
    wait_firing(env, fired, 40000, "entry 0 after an abort");
    uint64_t fire0 = fire_of(scan, list, frame, 0, fired);
    uint64_t target = fire0 + pri + uint64_t(int64_t(offset));
    env.run_until([&] { return env.cycle_count + 2 >= target; }, pri + 100, "the abort point");
    scan.abort();
    env.expect(env.cycle_count == target, "abort completed at %llu, aimed at %llu",
               static_cast<unsigned long long>(env.cycle_count), static_cast<unsigned long long>(target));
    std::printf("ctl_abort: abort %+d cycles from the fire of line %u.1\n", offset, frame);
    env.cycle(200);
    fired = env.firings.size();
    frame++;
  }

  // Abort around the end of entry 0, then halfway
  const int offsets[] = {-1, 0, 1, 50};
  for (int k = 0; k < 4; k++) {
    int offset = offsets[k];
    wait_firing(env, fired, 40000, "entry 0 after an abort");
    uint64_t fire0 = fire_of(scan, list, frame, 0, fired);
    jbf::Line line = make_line(list, frame, 0);
    uint64_t last = fire0 + 64 * line_rounds(list, line) - 1;
    if (k == 3) last -= 64 * (line.scan.depth / 2);
    uint64_t target = last + uint64_t(int64_t(offset));
    env.run_until([&] { return env.cycle_count + 2 >= target; }, pri + 100, "the abort point");
    scan.abort();
    if (k == 3)
      std::printf("ctl_abort: abort halfway through the samples of line %u.0\n", frame);
    else
      std::printf("ctl_abort: abort %+d cycles from the last cycle of line %u.0\n", offset, frame);
    env.cycle(200);
    fired = env.firings.size();
    frame++;
  }

  // Scan on to a full frame, then stop
  wait_firing(env, fired, 40000, "entry 0 after the last abort");
  env.write(JBF_CTRL, 0);
  scan.wait_idle(400000);
  finish(scan);
  size_t aborted = 0;
  for (const PacketRecord& record : scan.records) aborted += record.aborted;
  std::printf("ctl_abort: %zu packets, %zu aborted, %zu aborted lines without pulses\n", scan.records.size(),
              aborted, scan.aborted_unfired);
  env.expect(!scan.records.empty() && scan.records.back().firing == 3 && !scan.records.back().aborted,
             "the scan did not finish a whole frame after the aborts");
}

// Sweep aborts over the end of line 0, one per frame
void test_ctl_abort_sweep(Env& env, const Args& args) {
  int from = int(args.number("from", -68));
  int to = int(args.number("to", -60));
  jbf::Config list = control_list(2, 48, 0);
  ScanCheck scan(env);
  start_scan(scan, list);
  uint64_t pri = pri_cycles(list);
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  size_t fired = 0;
  unsigned frame = 0;
  for (int offset = from; offset <= to; offset++) {
    wait_firing(env, fired, 40000, "entry 0");
    uint64_t fire0 = fire_of(scan, list, frame, 0, fired);
    uint64_t last = fire0 + 64 * line_rounds(list, make_line(list, frame, 0)) - 1;
    env.run_until([&] { return env.cycle_count + 2 >= last + offset; }, pri + 100, "the abort point");
    std::printf("ctl_abort_sweep: line %u.0 fired in cycle %llu, read lag plus depth %u rounds; abort write completes "
                "%+d cycles from its last cycle\n",
                frame, static_cast<unsigned long long>(fire0), line_rounds(list, make_line(list, frame, 0)), offset);
    scan.abort();
    env.cycle(200);
    fired = env.firings.size();
    frame++;
  }
  wait_firing(env, fired, 40000, "entry 0 after the last abort");
  env.write(JBF_CTRL, 0);
  scan.wait_idle(400000);
  finish(scan);
}

// Abort a single frame's only line one cycle after its first pulser edge, before its first slot is summed,
// then scan the next frame whole
void test_ctl_abort_first_slot(Env& env, const Args&) {
  jbf::Config list = control_list(1, 60, 0);
  list.scan[0].beams = 3;
  set_pri(list, 6);
  ScanCheck scan(env);
  scan.align_round0 = false;
  start_scan(scan, list);
  jbf::Line line = make_line(list, 0, 0);
  env.expect(line.firing.mode == jbf::kFocused && line.scan.beams == 3 && line.scan.depth == 60,
             "entry 0 is mode %u with %u beams to depth %u", line.firing.mode, line.scan.beams, line.scan.depth);

  // Time the first edge from the fire
  const jbf::Pattern& pattern = list.pattern[line.scan.pattern];
  jbf::TxPlan plan = jbf::transmit_plan(list, line);
  int64_t earliest = INT64_MAX;
  for (int e = 0; e < kElements; e++)
    if (plan.delay[e] >= 0) earliest = std::min(earliest, plan.delay[e]);
  unsigned first_on = 0;
  while (first_on < pattern.length && (pattern.level[first_on] == 0 || pattern.level[first_on] == 3)) first_on++;
  int64_t half = pattern.half_cycle ? pattern.half_cycle : 1024;
  int64_t fire_to_edge = plan.fire_to_edge + earliest + int64_t(first_on) * half;

  // Complete CMD.SINGLE in cycle 40 of a round. The frame starts the preparation of entry 0, which takes
  // about 375 cycles on an idle unit, so the line fires at the seventh round boundary with half a round of
  // margin on either side.
  env.run_until([&] { return env.afe_model.sched().run && env.afe_model.sched().cycle == 38; }, 200,
                "cycle 38 of a round");
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  int written = env.afe_model.sched().cycle;
  uint64_t fire = env.cycle_count + uint64_t(7 * afe::kRoundCycles + 1 - written);
  uint64_t edge = fire + uint64_t(fire_to_edge);
  std::printf("ctl_abort_first_slot: line 0.0 due to fire in cycle %llu, first pulser edge in cycle %llu\n",
              static_cast<unsigned long long>(fire), static_cast<unsigned long long>(edge));

  // Set the abort up so that it completes one cycle after the first edge
  env.cycle(edge - 1 - env.cycle_count);
  env.expect(env.firings.empty(), "pulsers fired before cycle %llu", static_cast<unsigned long long>(edge));
  scan.abort();
  env.cycle(2);
  env.expect(!env.pulses_active(), "pulsers active in the third cycle after the abort write");
  uint64_t seen = env.firings.empty() ? 0 : env.firings[0].first_edge_cycle;
  std::printf("ctl_abort_first_slot: first pulser edge in cycle %llu, abort completed in cycle %llu\n",
              static_cast<unsigned long long>(seen), static_cast<unsigned long long>(scan.abort_cycles.back()));
  env.expect(!env.firings.empty() && seen == edge, "aim missed: first pulser edge in cycle %llu, expected in %llu",
             static_cast<unsigned long long>(seen), static_cast<unsigned long long>(edge));
  env.expect(!env.firings.empty() && scan.abort_cycles.back() == seen + 1,
             "aim missed: abort completed in cycle %llu, not one cycle after the first pulser edge",
             static_cast<unsigned long long>(scan.abort_cycles.back()));
  scan.wait_packets(1, 40000);
  scan.wait_idle(40000);

  // Scan the next frame whole
  std::printf("ctl_abort_first_slot: CMD.SINGLE for line 1.0\n");
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  scan.wait_packets(2, 200000);
  finish(scan);
  env.expect(env.firings.size() == 2 && env.parser.packets.size() == 2 && scan.records.size() == 2,
             "%zu firings, %zu packets, %zu judged; expected two of each", env.firings.size(),
             env.parser.packets.size(), scan.records.size());
  if (env.parser.packets.size() != 2 || scan.records.size() != 2) return;

  // Expect a header and an aborted trailer, with no sample
  const jbf::Packet& aborted = env.parser.packets[0];
  const jbf::PacketTrailer& trailer = aborted.trailer;
  bool unfit = jbf::LineGeometry(list, line, plan.t0, 0).unfit();
  std::printf("ctl_abort_first_slot: packet 0 line %u.%u, %zu samples, trailer 0x%016llX\n",
              aborted.header.frame_index, aborted.header.firing_index, aborted.i.size(),
              static_cast<unsigned long long>(jbf::encode_trailer(trailer)));
  env.expect(aborted.header.frame_index == 0 && aborted.header.firing_index == 0 && aborted.header.dropped == 0,
             "packet 0 header is line %u.%u after %u drops", aborted.header.frame_index,
             aborted.header.firing_index, aborted.header.dropped);
  env.expect(aborted.i.empty() && trailer.sample_count == 0, "aborted packet carries %zu samples, trailer count %u",
             aborted.i.size(), trailer.sample_count);
  env.expect(trailer.aborted && !trailer.truncated, "packet 0 trailer aborted %d, truncated %d", trailer.aborted,
             trailer.truncated);
  env.expect(!trailer.out_of_window && !trailer.saturated && !trailer.lane_event && !trailer.acquired,
             "packet 0 trailer out of window %d, saturated %d, lane event %d, acquired %d", trailer.out_of_window,
             trailer.saturated, trailer.lane_event, trailer.acquired);
  env.expect(trailer.lag_range == unfit, "packet 0 lag-range flag %d, model %d", trailer.lag_range, unfit);
  env.expect(trailer.wide == list.out_wide && aborted.header.wide == list.out_wide && trailer.frame_index == 0 &&
                 trailer.firing_index == 0,
             "packet 0 wide %d in the header and %d in the trailer, trailer line %u.%u", aborted.header.wide,
             trailer.wide, trailer.frame_index, trailer.firing_index);
  env.expect(scan.records[0].firing_record == 0, "the aborted packet does not own the first firing");

  // Expect line 1.0 whole and equal to the model
  const PacketRecord& whole = scan.records[1];
  env.expect(whole.frame == 1 && whole.firing == 0 && whole.list == 0 && !whole.aborted && !whole.truncated,
             "packet 1 is line %u.%u, list %d, aborted %d, truncated %d", whole.frame, whole.firing, whole.list,
             whole.aborted, whole.truncated);
  env.expect(whole.samples == whole.expected_samples && scan.samples_compared == whole.expected_samples,
             "packet 1 sent %zu of %zu samples, %llu compared with the model", whole.samples,
             whole.expected_samples, static_cast<unsigned long long>(scan.samples_compared));
}

namespace {

// Waits of a single frame before its first firing
enum AbortWait { kWaitFetch, kWaitCopy, kWaitPri, kWaitTrigger, kWaitFreeze, kWaitIdle, kWaitCount };
const char* const kWaitNames[kWaitCount] = {"fetch", "copy", "pri", "trigger", "freeze", "idle"};
const char* const kWaitText[kWaitCount] = {"the preparation of entry 0", "the copy-back after a swap", "the PRI",
                                           "a trigger edge", "FREEZE to clear", ""};

// Rounds added to the longest line in the PRI case, so that the first firing waits several rounds
constexpr unsigned kLongPriMargin = 64;

// Pulser, stream and STATUS activity seen in a window
struct Activity {
  uint64_t pulse_cycles = 0;
  uint64_t first_pulse = 0;
  uint64_t valid_cycles = 0;
  uint64_t first_valid = 0;
  unsigned reads = 0;
  unsigned scanning_reads = 0;
  uint64_t first_scanning = 0;
  unsigned frozen_reads = 0;
};

// Restore the per-cycle hook however the window ends
struct CycleHook {
  Env& env;
  std::function<void()> previous;
  CycleHook(Env& env_in, const std::function<void()>& extra) : env(env_in), previous(env_in.on_cycle) {
    env.on_cycle = [this, extra] {
      if (previous) previous();
      extra();
    };
  }
  ~CycleHook() { env.on_cycle = previous; }
};

// Run length cycles from now, with every pulser and TVALID cycle counted and STATUS read every round.
// STATUS is read from the 16th cycle on, and reads taken during a copy-back are not judged for SCANNING.
Activity watch_window(Env& env, uint64_t length, uint64_t release_at, const std::function<void()>& release) {
  Activity seen;
  uint64_t from = env.cycle_count;
  CycleHook hook(env, [&] {
    bool pulse = false;
    for (int word = 0; word < 4; word++) pulse = pulse || env.top->tx_pulse_p[word] || env.top->tx_pulse_n[word];
    if (pulse && seen.pulse_cycles++ == 0) seen.first_pulse = env.cycle_count;
    if (env.top->axis_tvalid && seen.valid_cycles++ == 0) seen.first_valid = env.cycle_count;
  });
  env.cycle(16);
  bool released = !release;
  while (env.cycle_count < from + length) {
    if (!released && env.cycle_count >= from + release_at) {
      release();
      released = true;
    }
    uint32_t status = env.read(JBF_STATUS);
    seen.reads++;
    bool busy = (status & JBF_STATUS_COPY_BUSY_MASK) != 0;
    if (!busy && (status & JBF_STATUS_SCANNING_MASK) && seen.scanning_reads++ == 0)
      seen.first_scanning = env.cycle_count;
    if (status & JBF_STATUS_FROZEN_MASK) seen.frozen_reads++;
    env.cycle(62);
  }
  return seen;
}

}  // namespace

// Abort a CMD.SINGLE frame in one of its waits before the first firing. The frame ends with no line fired,
// nothing is sent, and the next frame takes the index the aborted one would have had. With +same=1 the abort
// is written together with SINGLE, which aborts and then scans exactly one frame. +case names the wait and
// +swap the order of SWAP and SINGLE in the copy-back case; the seed picks what they leave open.
void test_ctl_abort_single(Env& env, const Args& args) {
  bool same = args.number("same", 0) != 0;
  std::string name = args.text("case", "");
  int wait = name.empty() ? int(env.rng() % kWaitIdle) : -1;
  for (int k = 0; k < kWaitCount; k++)
    if (name == kWaitNames[k]) wait = k;
  if (wait < 0 || (wait == kWaitIdle && !same)) {
    env.expect(false, "case '%s' is none of fetch, copy, pri, trigger, freeze, or idle with +same=1", name.c_str());
    return;
  }
  if (wait == kWaitIdle)
    std::printf("ctl_abort_single: SINGLE|ABORT with the scan idle\n");
  else
    std::printf("ctl_abort_single: %s while the frame waits for %s\n", same ? "SINGLE|ABORT" : "ABORT",
                kWaitText[wait]);

  // Three focused lines of two and one beams; a long PRI in the PRI case
  jbf::Config list = control_list(3, 48, 0);
  if (wait == kWaitPri) set_pri(list, kLongPriMargin);
  jbf::Config swapped = list;
  for (unsigned f = 0; f < swapped.firing_count; f++) swapped.firing[f].angle += 6;
  ScanCheck scan(env);
  scan.lists = {list};
  scan.allowed = {1u, 1u};
  if (wait == kWaitCopy) {
    scan.lists.push_back(swapped);
    scan.allowed[1] = 2u;
  }
  scan.start(list, 3000, 200);
  uint64_t pri = pri_cycles(list);
  for (unsigned f = 0; f < list.firing_count; f++)
    env.expect(list.firing[f].mode == jbf::kFocused, "entry %u is mode %u, not focused", f, list.firing[f].mode);

  // Scan frame 0 whole
  std::printf("ctl_abort_single: frame 0 on CMD.SINGLE, PRI %llu cycles\n", static_cast<unsigned long long>(pri));
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  scan.wait_packets(3, 400000);
  env.run_until([&] { return (scan.status() & JBF_STATUS_SCANNING_MASK) == 0; }, 40000, "the end of frame 0");
  env.expect(env.firings.size() == 3 && env.parser.packets.size() == 3,
             "frame 0 fired %zu lines and sent %zu packets, expected 3 of each", env.firings.size(),
             env.parser.packets.size());
  if (env.firings.size() != 3 || env.parser.packets.size() != 3) return;
  for (unsigned k = 0; k < 3; k++) {
    const jbf::PacketHeader& header = env.parser.packets[k].header;
    env.expect(header.frame_index == 0 && header.firing_index == k, "packet %u of frame 0 is line %u.%u", k,
               header.frame_index, header.firing_index);
  }

  // The frame index counts frames since the core reset, so the frame after frame 0 is frame 1
  const unsigned next_frame = 1;
  uint64_t last_fire = fire_of(scan, list, 0, 2, 2);

  // Set the wait up
  if (wait != kWaitPri) scan.wait_idle(40000);
  if (wait == kWaitFetch) {
    // Swap the same list in, so that no entry 0 is prefetched and the frame starts with its fetch
    swap_now(env);
  }
  if (wait == kWaitCopy) scan.load_shadow(swapped);
  if (wait == kWaitTrigger) env.write(JBF_CTRL, JBF_CTRL_TRIG_EXT_MASK);
  if (wait == kWaitFreeze) env.write(JBF_CTRL, JBF_CTRL_FREEZE_MASK);
  size_t fired = env.firings.size();
  size_t packets = env.parser.packets.size();
  uint64_t beats = env.parser.beats;

  // Start the frame
  if (wait == kWaitCopy) {
    std::string order = args.text("swap", "");
    bool together = order.empty() ? (env.rng() & 1) != 0 : order == "together";
    if (!together) env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
    env.write(JBF_CMD, JBF_CMD_SINGLE_MASK | (together ? JBF_CMD_SWAP_MASK : 0u));
    std::printf("ctl_abort_single: CMD.SWAP %s CMD.SINGLE, list B in the shadow\n",
                together ? "in the same write as" : "just before");
  } else if (wait != kWaitIdle) {
    env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  }
  uint64_t single = env.cycle_count;

  // Aim the abort, in the cycle in which its write completes
  uint64_t target = single + 2;
  bool premise = true;
  switch (wait) {
    case kWaitFetch: {
      // The preparation takes about 450 cycles, so 250 cycles stay well inside it
      uint64_t offset = 2 + env.rng() % 249;
      target = single + offset;
      premise = offset >= 64;
      break;
    }
    case kWaitCopy:
      env.run_until([&] { return (scan.status() & JBF_STATUS_COPY_BUSY_MASK) != 0; }, 400, "COPY_BUSY");
      target = env.cycle_count + 4 + env.rng() % 150;
      break;
    case kWaitPri: {
      uint64_t earliest = single + 1000;
      uint64_t latest = last_fire + pri - 300;
      env.expect(latest > earliest,
                 "no room to abort in the PRI wait: CMD.SINGLE %llu cycles after the last fire, PRI %llu cycles",
                 static_cast<unsigned long long>(single - last_fire), static_cast<unsigned long long>(pri));
      target = earliest + (latest > earliest ? env.rng() % (latest - earliest) : 0);
      std::printf("ctl_abort_single: line 0.2 fired in cycle %llu, so line 1.0 may fire from cycle %llu\n",
                  static_cast<unsigned long long>(last_fire), static_cast<unsigned long long>(last_fire + pri));
      break;
    }
    case kWaitTrigger:
    case kWaitFreeze:
      target = single + 700 + env.rng() % 1300;
      break;
    default:
      premise = false;
      break;
  }

  // Check the frame is still waiting just before the abort
  if (premise) {
    env.cycle(target - 4 - env.cycle_count);
    uint32_t status = scan.status();
    env.expect((status & JBF_STATUS_SCANNING_MASK) != 0, "SCANNING clear before the abort, STATUS 0x%08X", status);
    if (wait == kWaitCopy)
      env.expect((status & JBF_STATUS_COPY_BUSY_MASK) != 0, "COPY_BUSY clear before the abort, STATUS 0x%08X",
                 status);
    if (wait == kWaitFreeze)
      env.expect((status & JBF_STATUS_FROZEN_MASK) != 0, "FROZEN clear before the abort, STATUS 0x%08X", status);
  } else {
    env.cycle(target - 2 - env.cycle_count);
  }
  env.expect(env.firings.size() == fired && !env.pulses_active() && env.parser.beats == beats,
             "the frame fired or sent before the abort: %zu firings, %llu beats",
             env.firings.size() - fired, static_cast<unsigned long long>(env.parser.beats - beats));

  // Abort
  if (same) {
    env.write(JBF_CMD, JBF_CMD_SINGLE_MASK | JBF_CMD_ABORT_MASK);
    scan.abort_cycles.push_back(env.cycle_count);
  } else {
    scan.abort();
  }
  env.expect(env.cycle_count == target, "abort completed in cycle %llu, aimed at %llu",
             static_cast<unsigned long long>(env.cycle_count), static_cast<unsigned long long>(target));
  uint64_t aborted = env.cycle_count;
  if (wait != kWaitIdle)
    std::printf("ctl_abort_single: %s completed %llu cycles after CMD.SINGLE\n", same ? "SINGLE|ABORT" : "ABORT",
                static_cast<unsigned long long>(aborted - single));

  if (!same) {
    // Watch longer than the PRI and the old refetch, releasing a freeze or giving an edge a third of the way in
    uint64_t window = std::max<uint64_t>(4000, pri + 2000);
    std::function<void()> release;
    if (wait == kWaitTrigger)
      release = [&] {
        std::printf("ctl_abort_single: trigger edge after the abort\n");
        pulse_trigger(env);
      };
    if (wait == kWaitFreeze)
      release = [&] {
        std::printf("ctl_abort_single: FREEZE cleared after the abort\n");
        env.write(JBF_CTRL, 0);
      };
    Activity seen = watch_window(env, window, window / 3, release);
    std::printf("ctl_abort_single: %llu cycles watched after the abort, %u STATUS reads\n",
                static_cast<unsigned long long>(env.cycle_count - aborted), seen.reads);
    env.expect(seen.pulse_cycles == 0, "pulser outputs high in %llu cycles after the abort, first %llu cycles after it",
               static_cast<unsigned long long>(seen.pulse_cycles),
               static_cast<unsigned long long>(seen.first_pulse - aborted));
    env.expect(env.firings.size() == fired, "%zu lines fired after the abort of a frame that had fired none",
               env.firings.size() - fired);
    env.expect(seen.valid_cycles == 0 && env.parser.beats == beats && env.parser.packets.size() == packets,
               "the stream sent %llu beats and %zu packets after the abort, TVALID first high %llu cycles after it",
               static_cast<unsigned long long>(env.parser.beats - beats), env.parser.packets.size() - packets,
               static_cast<unsigned long long>(seen.valid_cycles ? seen.first_valid - aborted : 0));
    env.expect(seen.scanning_reads == 0, "SCANNING read 1 in %u of %u reads after the abort, first %llu cycles after it",
               seen.scanning_reads, seen.reads, static_cast<unsigned long long>(seen.first_scanning - aborted));
    env.expect(seen.frozen_reads == 0, "FROZEN read 1 in %u of %u reads after the abort", seen.frozen_reads,
               seen.reads);
    uint32_t status = scan.status();
    env.expect((status & (JBF_STATUS_SCANNING_MASK | JBF_STATUS_COPY_BUSY_MASK)) == 0,
               "STATUS 0x%08X at the end of the window after the abort", status);

    // Scan the next frame
    env.write(JBF_CTRL, 0);
    scan.wait_idle(400000);
    std::printf("ctl_abort_single: CMD.SINGLE for frame %u\n", next_frame);
    fired = env.firings.size();
    packets = env.parser.packets.size();
    env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  } else {
    // Expect the SINGLE of the same write to start a frame
    env.cycle(30);
    uint32_t status = scan.status();
    env.expect((status & JBF_STATUS_SCANNING_MASK) != 0, "SCANNING clear 32 cycles after SINGLE|ABORT, STATUS 0x%08X",
               status);
    if (wait == kWaitTrigger || wait == kWaitFreeze) {
      env.cycle(1000);
      std::printf("ctl_abort_single: CTRL cleared to let the frame fire\n");
      env.write(JBF_CTRL, 0);
    }
  }

  // Expect exactly one whole frame with the index the aborted frame would have had
  scan.wait_packets(packets + 3, 400000);
  env.run_until([&] { return (scan.status() & JBF_STATUS_SCANNING_MASK) == 0; }, 40000, "SCANNING to clear");
  env.cycle(pri + 2000);
  env.expect(env.firings.size() == fired + 3 && env.parser.packets.size() == packets + 3,
             "%zu lines fired and %zu packets sent after the last CMD.SINGLE, expected one frame of 3",
             env.firings.size() - fired, env.parser.packets.size() - packets);
  for (size_t k = packets; k < env.parser.packets.size(); k++) {
    const jbf::Packet& packet = env.parser.packets[k];
    env.expect(packet.header.frame_index == next_frame && packet.header.firing_index == k - packets,
               "packet %zu is line %u.%u, expected %u.%zu, since the aborted frame fired no line", k,
               packet.header.frame_index, packet.header.firing_index, next_frame, k - packets);
    env.expect(!packet.trailer.aborted && !packet.trailer.truncated, "packet %zu trailer aborted %d, truncated %d", k,
               packet.trailer.aborted, packet.trailer.truncated);
  }
  uint32_t status = scan.status();
  env.expect((status & JBF_STATUS_SCANNING_MASK) == 0, "SCANNING set after the frame, STATUS 0x%08X", status);
  finish(scan);
  env.expect(scan.records.size() == 6 && env.firings.size() == 6, "%zu packets and %zu firings in all, expected 6",
             scan.records.size(), env.firings.size());
  std::printf("ctl_abort_single: frame %u ran whole after the abort\n", next_frame);
}

void test_ctl_abort_swap(Env& env, const Args&) {
  jbf::Config list_a = control_list(4, 48, 0);
  jbf::Config list_b = control_list(3, 40, 1);
  list_b.scan[0].beams = 3;
  set_pri(list_b, 6);
  fill_table(list_a, 0x5A5A0000u);
  fill_table(list_b, 0x00A5A5A5u);
  ScanCheck scan(env);
  scan.lists = {list_a, list_b};
  scan.start(list_a, 3000, 200);
  scan.allowed = {1};
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);

  // Abort with a swap pending
  std::printf("ctl_abort_swap: abort with a swap pending\n");
  wait_firing(env, 1, 40000, "line 0.1");
  scan.load_shadow(list_b);
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  env.expect((scan.status() & JBF_STATUS_SWAP_PENDING_MASK) != 0, "SWAP_PENDING clear on the read behind CMD.SWAP");
  size_t fired = env.firings.size();
  scan.abort();
  for (unsigned frame = 1; frame < 8; frame++) scan.allowed.push_back(frame < 2 ? 2 : 3);
  wait_firing(env, fired, 40000, "the first line after the abort");
  env.run_until([&] { return (scan.status() & JBF_STATUS_COPY_BUSY_MASK) == 0; }, 20000, "the copy-back");

  // Abort while the copy-back after the next swap runs
  std::printf("ctl_abort_swap: abort during the copy-back\n");
  scan.load_shadow(list_a);
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  env.run_until([&] { return (scan.status() & JBF_STATUS_COPY_BUSY_MASK) != 0; }, 400000, "COPY_BUSY");
  uint64_t busy = env.cycle_count;
  scan.abort();
  env.run_until([&] { return (scan.status() & JBF_STATUS_COPY_BUSY_MASK) == 0; }, 40000, "the copy-back");
  std::printf("ctl_abort_swap: copy-back ended %llu cycles after it was seen busy\n",
              static_cast<unsigned long long>(env.cycle_count - busy));

  // Read the shadow back
  env.expect(JBF_FIELD_GET(JBF_FIRING_COUNT, env.read(JBF_FIRING_COUNT)) == list_a.firing_count,
             "FIRING_COUNT after the copy-back");
  unsigned differ = 0;
  for (unsigned f = 0; f < JBF_FIRING_ENTRIES; f++) {
    uint32_t word = env.read(JBF_FIRING(f));
    if (word != firing_word(list_a.firing[f]) && differ++ < 4)
      env.expect(false, "shadow firing %u reads 0x%08X after the copy-back, active 0x%08X", f, word,
                 firing_word(list_a.firing[f]));
  }
  std::printf("ctl_abort_swap: %u of %u shadow entries differ from the active list after the copy-back\n", differ,
              JBF_FIRING_ENTRIES);
  env.expect(differ == 0, "%u shadow entries differ from the active list", differ);
  for (unsigned s = 0; s < 2; s++)
    env.expect(env.read(JBF_SCAN_WORD0(s)) == scan_word0(list_a.scan[s]), "shadow scan word 0 of entry %u", s);

  // Expect list A after the swap
  unsigned frame_b = 0;
  for (const jbf::Packet& packet : env.parser.packets) frame_b = std::max(frame_b, packet.header.frame_index);
  std::printf("ctl_abort_swap: list B through frame %u at the copy-back abort\n", frame_b);
  scan.allowed.resize(frame_b + 1);
  for (unsigned frame = frame_b + 1; frame < frame_b + 8; frame++) scan.allowed.push_back(1);
  size_t packets = env.parser.packets.size();
  scan.wait_packets(packets + 5, 400000);
  env.write(JBF_CTRL, 0);
  scan.wait_idle(400000);
  finish(scan);
}

// Abort at each point of a line while a swap to the other output format is pending. The aborted
// packet keeps the format of its fire, and the next frame takes the new one.
void test_ctl_abort_format(Env& env, const Args&) {
  jbf::Config narrow = control_list(4, 48, 0);
  narrow.out_gain = 0x0300;
  jbf::Config wide = narrow;
  wide.out_wide = true;
  ScanCheck scan(env);
  scan.lists = {narrow, wide};
  scan.start(narrow, 3000, 200);
  env.ready_probability = 0.8;
  env.ready_burst_low = 8;
  auto position = [&] {
    uint32_t value = env.read(JBF_POSITION);
    return std::make_pair(unsigned(JBF_FIELD_GET(JBF_POSITION_FRAME, value)),
                          unsigned(JBF_FIELD_GET(JBF_POSITION_FIRING, value)));
  };
  auto swap_done = [&] {
    env.run_until(
        [&] { return (scan.status() & (JBF_STATUS_SWAP_PENDING_MASK | JBF_STATUS_COPY_BUSY_MASK)) == 0; }, 800000,
        "the swap");
  };
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  int active = 0;
  scan.allowed.assign(1, 1u);

  // Points from the fire: before the pulses, in the pulses, mid-line, the last samples, the end
  const char* names[] = {"before the pulses", "in the pulses", "mid-line", "in the last samples", "at the end"};
  for (int point = 0; point < 5; point++) {
    for (unsigned firing : {0u, 2u}) {
      // Fire a line, request the other format, then abort
      auto start = position();
      env.run_until(
          [&] {
            auto now = position();
            return now.second == firing && now != start;
          },
          800000, "the line to abort");
      uint64_t seen = env.cycle_count;
      auto fired = position();
      const jbf::Config& target = scan.lists[1 - active];
      env.write(JBF_POST, JBF_FIELD(JBF_POST_DECIM, target.decim_log2) |
                              JBF_FIELD(JBF_POST_WIDE, target.out_wide ? 1u : 0u) |
                              JBF_FIELD(JBF_POST_GAIN, target.out_gain));
      env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
      unsigned rounds = line_rounds(narrow, make_line(narrow, fired.first, firing));
      const int64_t offsets[] = {0, 3 * 64, 32 * int64_t(rounds), 64 * (int64_t(rounds) - 2), 64 * int64_t(rounds)};
      int64_t at = int64_t(seen) + offsets[point];
      if (at > int64_t(env.cycle_count)) env.cycle(uint64_t(at - int64_t(env.cycle_count)));
      auto aborted = position();
      scan.abort();
      std::printf("ctl_abort_format: abort %s of line %u.%u, %llu cycles after its fire was seen, %s pending\n",
                  names[point], fired.first, firing, static_cast<unsigned long long>(env.cycle_count - seen),
                  target.out_wide ? "wide" : "16-bit");
      env.expect(aborted.first == fired.first, "the abort fell in frame %u, the request in frame %u", aborted.first,
                 fired.first);

      // Frames up to the aborted one keep the format, every later one takes the new one
      scan.allowed.resize(fired.first + 1, 1u << active);
      active = 1 - active;
      for (unsigned frame = fired.first + 1; frame < fired.first + 40; frame++) scan.allowed.push_back(1u << active);
      swap_done();
    }
  }
  size_t packets = env.parser.packets.size();
  scan.wait_packets(packets + 3, 400000);
  env.write(JBF_CTRL, 0);
  scan.wait_idle(400000);
  finish(scan);

  // Aborted packets keep the format of their fire
  size_t aborted = 0, per_format[2] = {0, 0};
  for (const jbf::Packet& packet : env.parser.packets) {
    per_format[packet.header.wide]++;
    if (!packet.trailer.aborted) continue;
    aborted++;
    unsigned frame = packet.header.frame_index;
    unsigned mask = frame < scan.allowed.size() ? scan.allowed[frame] : 3u;
    env.expect(mask == (packet.header.wide ? 2u : 1u) && packet.trailer.wide == packet.header.wide,
               "aborted line %u.%u in the %s format, its frame allows lists 0x%X", frame, packet.header.firing_index,
               packet.header.wide ? "wide" : "16-bit", mask);
  }
  std::printf("ctl_abort_format: %zu aborted packets, %zu 16-bit and %zu wide packets\n", aborted, per_format[0],
              per_format[1]);
  env.expect(aborted >= 6, "only %zu aborted packets", aborted);
}

void test_ctl_invalid(Env& env, const Args&) {
  jbf::Config good = control_list(4, 48, 0);
  jbf::Config bad_mode = good;
  bad_mode.firing[2].mode = 3;
  ScanCheck scan(env);
  scan.lists = {bad_mode, good};
  scan.start(bad_mode, 3000, 200);
  uint64_t pri = pri_cycles(good);

  auto stopped = [&](const char* what, size_t firings) {
    env.run_until([&] { return env.firings.size() >= firings; }, 400000, "the valid lines");
    env.cycle(200);
    env.run_until([&] { return (scan.status() & JBF_STATUS_SCANNING_MASK) == 0; }, 400000, "the scan to stop");
    scan.frame_ends.push_back(env.cycle_count);
    env.cycle(2 * pri);
    uint32_t err = err_clear(env);
    env.expect((err & JBF_ERR_CONFIG_INVALID_MASK) != 0, "%s: CONFIG_INVALID not raised", what);
    env.expect(env.firings.size() == firings, "%s: %zu firings, expected %zu", what, env.firings.size(), firings);
    env.expect((scan.status() & JBF_STATUS_SCANNING_MASK) == 0, "%s: scanning again", what);
    std::printf("ctl_invalid: %s stopped the scan\n", what);
  };

  // Stop on mode 3, restart three ways
  err_clear(env);
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  stopped("mode 3 on RUN", 2);
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  stopped("mode 3 on CMD.SINGLE", 4);
  env.write(JBF_CTRL, 0);
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  stopped("mode 3 on a rising RUN", 6);

  // Swap in invalid lists while idle
  jbf::Config zero_depth = good;
  zero_depth.scan[0].depth = 0;
  jbf::Config empty_pattern = good;
  empty_pattern.pattern[0].length = 0;
  jbf::Config no_firings = good;
  no_firings.firing_count = 0;
  jbf::Config too_many = good;
  too_many.firing_count = 1025;
  struct Case {
    const char* name;
    jbf::Config* config;
  };
  Case cases[] = {{"depth 0", &zero_depth}, {"pattern of length 0", &empty_pattern},
                  {"FIRING_COUNT 0", &no_firings}, {"FIRING_COUNT 1025", &too_many}};
  for (const Case& item : cases) {
    program_config(env, *item.config);
    env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
    stopped(item.name, 6);
  }

  // Restart with a valid list
  program_config(env, good);
  scan.allowed = {1, 1, 1, 2, 2};
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  wait_firing(env, 6, 40000, "the first line of the valid list");
  env.write(JBF_CTRL, 0);
  scan.wait_packets(10, 400000);
  finish(scan);
  env.expect(scan.records.size() == 10, "%zu packets, expected 10", scan.records.size());
  if (scan.records.size() == 10)
    env.expect(scan.records[6].frame == 3 && scan.records[9].firing == 3,
               "valid list ran as frame %u, last firing %u; expected frame 3 after three frames that fired",
               scan.records[6].frame, scan.records[9].firing);
  // Expect no abort marker
  for (const PacketRecord& record : scan.records) env.expect(!record.aborted, "packet %zu aborted", record.packet);
}

void test_ctl_table_access(Env& env, const Args& args) {
  jbf::Config list = control_list(4, 48, 0);
  ScanCheck scan(env);
  start_scan(scan, list);

  // Access the shadow while scanning
  std::printf("ctl_table_access: shadow accesses while scanning\n");
  env.write(JBF_CTRL, JBF_CTRL_RUN_MASK);
  wait_firing(env, 0, 40000, "the first line");
  std::uniform_int_distribution<unsigned> gap(1, 700);
  for (unsigned k = 0; k < 24; k++) {
    env.cycle(gap(env.rng));
    unsigned f = k % list.firing_count;
    unsigned waits = 0;
    uint32_t word = env.read(JBF_FIRING(f), nullptr, &waits);
    env.expect(word == firing_word(list.firing[f]) && waits == 1, "firing %u read 0x%08X with %u waits", f, word,
               waits);
    env.write(JBF_FIRING(f), firing_word(list.firing[f]), 0xF, &waits);
    env.expect(waits == 0, "firing %u write took %u waits", f, waits);
  }

  // Access the tables during the copy-back
  std::printf("ctl_table_access: accesses during the copy-back in a running scan\n");
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  env.run_until([&] { return (scan.status() & JBF_STATUS_COPY_BUSY_MASK) != 0; }, 400000, "COPY_BUSY");
  uint64_t busy = env.cycle_count;
  unsigned waits = 0;
  bool slverr = false;
  uint32_t id = env.read(JBF_ID, &slverr, &waits);
  env.expect(id == JBF_ID_VALUE && waits == 0 && !slverr, "ID read during the copy-back: 0x%08X, %u waits", id, waits);
  uint32_t word = env.read(JBF_FIRING(1), nullptr, &waits);
  uint32_t status = scan.status();
  env.expect(word == firing_word(list.firing[1]), "firing 1 reads 0x%08X during the copy-back", word);
  env.expect(waits > 1 && (status & JBF_STATUS_COPY_BUSY_MASK) == 0,
             "firing read during the copy-back took %u waits, COPY_BUSY %u after it", waits,
             (status & JBF_STATUS_COPY_BUSY_MASK) != 0);
  std::printf("ctl_table_access: read waited %u cycles, %llu cycles after COPY_BUSY was seen\n", waits,
              static_cast<unsigned long long>(env.cycle_count - busy));
  env.write(JBF_CTRL, 0);
  scan.wait_idle(400000);

  // Access right behind idle swaps
  std::printf("ctl_table_access: accesses right behind an idle swap\n");
  auto swap_busy = [&] {
    env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
    env.run_until([&] { return (scan.status() & JBF_STATUS_COPY_BUSY_MASK) != 0; }, 200, "COPY_BUSY after an idle swap");
  };
  swap_busy();
  word = env.read(JBF_FIRING(2), nullptr, &waits);
  status = scan.status();
  env.expect(word == firing_word(list.firing[2]) && waits > 1 && (status & JBF_STATUS_COPY_BUSY_MASK) == 0,
             "read behind the swap: 0x%08X after %u waits, COPY_BUSY %u", word, waits,
             (status & JBF_STATUS_COPY_BUSY_MASK) != 0);
  uint32_t marker = 0x12345678u & ~JBF_FIRING_MODE_MASK;
  swap_busy();
  env.write(JBF_FIRING(700), marker, 0xF, &waits);
  env.expect(waits > 1, "write behind the swap took %u waits", waits);
  word = env.read(JBF_FIRING(700));
  env.expect(word == marker, "write behind the swap was lost: 0x%08X", word);
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);
  env.run_until([&] { return (scan.status() & JBF_STATUS_COPY_BUSY_MASK) == 0; }, 20000, "the copy-back");
  word = env.read(JBF_FIRING(700));
  env.expect(word == marker, "entry 700 reads 0x%08X after a swap back, written 0x%08X", word, marker);

  // Scan the list once more
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  scan.wait_packets(env.parser.packets.size() + 4, 400000);
  (void)args;
  finish(scan);
}

static Registration trigger("ctl_trigger", test_ctl_trigger);
static Registration pri_stretch("ctl_pri_stretch", test_ctl_pri_stretch);
static Registration freeze("ctl_freeze", test_ctl_freeze);
static Registration single_run("ctl_single_run", test_ctl_single_run);
static Registration abort_line("ctl_abort", test_ctl_abort);
static Registration abort_sweep("ctl_abort_sweep", test_ctl_abort_sweep);
static Registration abort_first_slot("ctl_abort_first_slot", test_ctl_abort_first_slot);
static Registration abort_single("ctl_abort_single", test_ctl_abort_single);
static Registration abort_swap("ctl_abort_swap", test_ctl_abort_swap);
static Registration abort_format("ctl_abort_format", test_ctl_abort_format);
static Registration invalid("ctl_invalid", test_ctl_invalid);
static Registration table_access("ctl_table_access", test_ctl_table_access);

}  // namespace tb
