// Read-lag report, the newest ring indices and the tails of lines past the ring

#include <algorithm>
#include <cstdio>
#include <utility>

#include "tb_scan.h"
#include "tb_scenario.h"

namespace tb {

namespace {

constexpr int kDemodDelayFine = 4480;
constexpr unsigned kLagLimit = 4095;

bool flag(const std::vector<bool>& flags, size_t index) { return index < flags.size() && flags[index]; }

jbf::Line line_of(const jbf::Config& config, unsigned firing) {
  jbf::Line line;
  line.firing = config.firing[firing];
  line.scan = config.scan[line.firing.scan_index];
  return line;
}

// A line from the end of a 38 mm linear array steered across it at F-number 0 does not fit the
// ring and loses pairs. Lines at the centre before and after it fit, so the report and the
// out-of-window flag must mark that line alone.
void test_lag_range(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 256));
  jbf::Config probe = linear_probe(38.0 / 128.0 * kFinePerMm, 5.0);
  Scenario scenario = scenario_on("lag_range", probe, args);
  jbf::Config& config = scenario.imaging;
  config.fnumber = 0;
  config.window = jbf::kRect;
  config.tx_aperture = uint32_t(fine(6.0));
  config.scan[0] = scan_entry(1, 0, depth);
  int end = int(std::lround(-fine(19.0) / 256.0));
  config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, 0, focus_units(30.0)));
  config.firing.push_back(firing_entry(jbf::kFocused, 0, end, quarter_degrees(45.0), focus_units(30.0)));
  config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, 0, focus_units(30.0)));
  config.firing_count = 3;
  for (unsigned f = 0; f < 3; f++) {
    jbf::TxPlan plan = jbf::transmit_plan(config, line_of(config, f));
    jbf::LineGeometry geometry(config, line_of(config, f), plan.t0, 0);
    std::printf("lag_range: line %u: excess bounds %lld to %lld fine units without SYS_OFFSET, read lag %u, %s\n", f,
                static_cast<long long>(geometry.excess_lower()), static_cast<long long>(geometry.excess_upper()),
                geometry.read_lag(), geometry.unfit() ? "does not fit the ring" : "fits the ring");
    env.expect(geometry.unfit() == (f == 1), "line %u: the model's lag-range report is %d", f, geometry.unfit());
  }
  scenario.expect_lag_range = true;
  scenario.ring_edge_taps = true;
  scenario.tone = 300.0;
  scenario.snr_check = false;
  add_polar_points(scenario.scatterers, 0.0, {0.0}, {10.0, 20.0}, depth);

  // Enable the interrupt of the report alone, once the block runs
  scenario.adjust = [&](jbf::Config&) { env.write(JBF_IRQ_EN, kErrLagRange); };
  auto finish = [&](const Outcome& outcome) {
    std::printf("lag_range: ERR 0x%03X, irq %d, trailer lag-range flags %d %d %d, out-of-window flags %d %d %d\n",
                outcome.err, env.top->irq, flag(outcome.trailer_lag_range, 0), flag(outcome.trailer_lag_range, 1),
                flag(outcome.trailer_lag_range, 2), flag(outcome.trailer_oow, 0), flag(outcome.trailer_oow, 1),
                flag(outcome.trailer_oow, 2));
    env.expect((outcome.err & kErrLagRange) != 0, "ERR.LAG_RANGE not raised");
    env.expect(outcome.trailer_lag_range.size() == 3, "%zu packets", outcome.trailer_lag_range.size());
    env.expect(!flag(outcome.trailer_lag_range, 0) && flag(outcome.trailer_lag_range, 1) &&
                   !flag(outcome.trailer_lag_range, 2),
               "only the middle line must carry the lag-range flag");
    env.expect(!flag(outcome.trailer_oow, 0) && flag(outcome.trailer_oow, 1) && !flag(outcome.trailer_oow, 2),
               "only the middle line must carry the out-of-window flag");
    env.expect(env.top->irq, "irq low with ERR.LAG_RANGE set and enabled");

    // Clear the flag, then the interrupt falls
    env.write(JBF_ERR, kErrLagRange);
    env.cycle(4);
    env.expect((env.read(JBF_ERR) & kErrLagRange) == 0, "ERR.LAG_RANGE still set after a write of one");
    env.expect(!env.top->irq, "irq high after ERR.LAG_RANGE was cleared");
  };
  run_scenario(env, args, scenario, finish);
}

// SYS_OFFSET so large that the read lag clips at 4095 rounds, and the delays reach past it by two
// rounds, so that weighted taps land on the newest indices of the read round and the one after.
// A clipped lag does not fit the ring, so the line must carry the lag-range report.
void test_newest(Env& env, const Args& args) {
  unsigned depth = unsigned(args.number("depth", 64));
  jbf::Config probe = linear_probe(0.3 * kFinePerMm, 5.0);
  Scenario scenario = scenario_on("newest", probe, args);
  jbf::Config& config = scenario.imaging;
  config.fnumber = 0x20;
  config.window = jbf::kHann;
  config.tx_aperture = uint32_t(fine(4.0));
  config.scan[0] = scan_entry(2, 64, depth);
  config.firing.push_back(firing_entry(jbf::kFocused, 0, 0, 0, focus_units(15.0)));
  config.firing_count = 1;
  scenario.tone = 300.0;
  scenario.snr_check = false;
  scenario.expect_out_of_window = true;
  scenario.expect_lag_range = true;
  scenario.ring_edge_taps = true;

  // Step SYS_OFFSET until a held tap sits on its own round and another on the round after
  scenario.adjust = [&](jbf::Config& list) {
    jbf::Line line = line_of(list, 0);
    int64_t t0 = jbf::transmit_plan(list, line).t0;
    int64_t start = int64_t(kLagLimit - 12) * 512 - t0 - kDemodDelayFine;
    for (int64_t offset = start; offset < start + 16 * 512; offset += 32) {
      list.sys_offset = uint32_t(offset);
      LineForecast forecast = forecast_line(list, line);
      if (forecast.read_lag != kLagLimit || forecast.on_round == 0 || forecast.past_round == 0) continue;
      std::printf("newest: SYS_OFFSET %lld, read lag %u, %llu weighted pairs, %llu with a held tap on their own "
                  "round, %llu with a tap on the round after\n",
                  static_cast<long long>(offset), forecast.read_lag, static_cast<unsigned long long>(forecast.weighted),
                  static_cast<unsigned long long>(forecast.on_round),
                  static_cast<unsigned long long>(forecast.past_round));
      return;
    }
    env.expect(false, "no SYS_OFFSET puts a weighted tap on the newest index");
  };
  // Take the lag before the clip from the model's upper bound, apart from the line's own report
  auto finish = [&](const Outcome& outcome) {
    jbf::Line line = line_of(config, 0);
    jbf::LineGeometry geometry(config, line, jbf::transmit_plan(config, line).t0, 0);
    int64_t unclipped = int64_t(config.read_lag) + ((geometry.excess_upper() + kDemodDelayFine + 511) >> 9) + 4;
    bool clipped = unclipped > int64_t(kLagLimit);
    std::printf("newest: lag %lld before the clip, ERR 0x%03X, trailer lag-range flag %d, out-of-window flag %d, "
                "OOW_COUNT %u\n",
                static_cast<long long>(unclipped), outcome.err, flag(outcome.trailer_lag_range, 0),
                flag(outcome.trailer_oow, 0), outcome.oow_count);
    env.expect(clipped, "the lag before the clip is %lld, not past %u", static_cast<long long>(unclipped), kLagLimit);
    env.expect(flag(outcome.trailer_lag_range, 0) == clipped, "trailer lag-range flag %d on a line whose lag is %s",
               flag(outcome.trailer_lag_range, 0), clipped ? "clipped" : "not clipped");
    env.expect((outcome.err & kErrLagRange) != 0, "ERR.LAG_RANGE not raised for a clipped lag");
    env.expect(outcome.oow_count > 0, "no pair lost past the clipped lag");
  };
  Outcome outcome = run_scenario(env, args, scenario, finish);
  env.expect(!outcome.forecasts.empty() && outcome.forecasts[0].on_round > 0,
             "no weighted tap on the newest index in the frame that ran");
}

// Tail of a decimated line that does not fit the ring: four beams from the end of a 38 mm linear array,
// steered across it at F-number 0, lose weighted pairs up to their last round. With POST decimation 8 the line
// runs 105 rounds past its depth, and its last output leaves before its last five rounds are read.
constexpr unsigned kTailDecimation = 3;
constexpr int64_t kPairToRing = 41;  // cycles from a pair's schedule cycle to its event on the ring output
constexpr int64_t kFireMargin = 8;   // cycles after a fire before an OOW_COUNT rise is taken as later

jbf::Config tail_config() {
  jbf::Config config = linear_probe(38.0 / 128.0 * kFinePerMm, 5.0);
  config.fnumber = 0;
  config.window = jbf::kRect;
  config.tx_aperture = uint32_t(fine(6.0));
  config.decim_log2 = kTailDecimation;
  config.sys_offset = 320;
  config.out_wide = true;
  config.scan[0] = scan_entry(4, 64, 65);
  config.scan[1] = scan_entry(1, 0, 11);
  config.scan[2] = scan_entry(1, 0, 40);
  return config;
}

jbf::FiringEntry tail_entry() {
  int end = int(std::lround(-fine(19.0) / 256.0));
  return firing_entry(jbf::kFocused, 0, end, quarter_degrees(45.0), focus_units(30.0));
}

// OOW_COUNT read after read, with the cycle of each setup phase
class CountLog {
 public:
  explicit CountLog(Env& env) : env_(env) {}
  void poll() {
    uint64_t setup = env_.cycle_count;
    reads_.emplace_back(setup, env_.read(JBF_OOW_COUNT));
  }
  // Poll until count packets have arrived, then 400 cycles more
  void wait_packets(size_t count, uint64_t limit, const char* what) {
    uint64_t start = env_.cycle_count;
    while (env_.parser.packets.size() < count) {
      if (env_.cycle_count - start > limit) throw WatchdogExpired(std::string("timed out waiting for ") + what);
      poll();
    }
    uint64_t after = env_.cycle_count;
    while (env_.cycle_count < after + 400) poll();
  }
  // Rise from the first read set up at or after from to the last one set up before to
  uint32_t rise(int64_t from, int64_t to) const {
    const std::pair<uint64_t, uint32_t>* first = nullptr;
    const std::pair<uint64_t, uint32_t>* last = nullptr;
    for (const auto& read : reads_) {
      if (int64_t(read.first) >= from && !first) first = &read;
      if (int64_t(read.first) < to) last = &read;
    }
    return first && last && last->first > first->first ? last->second - first->second : 0;
  }
  // Setup cycle of the last read that differs from the one before it, -1 if none
  int64_t last_change() const {
    for (size_t k = reads_.size(); k-- > 1;)
      if (reads_[k].second != reads_[k - 1].second) return int64_t(reads_[k].first);
    return -1;
  }

 private:
  Env& env_;
  std::vector<std::pair<uint64_t, uint32_t>> reads_;
};

void print_forecast(const char* name, const char* label, const LineForecast& forecast) {
  std::printf("%s: %s: read lag %u, %s, %llu weighted pairs, %llu out of window (first at sample %d), %llu where "
              "the bench model's ring rule differs\n",
              name, label, forecast.read_lag, forecast.unfit ? "does not fit the ring" : "fits the ring",
              static_cast<unsigned long long>(forecast.weighted),
              static_cast<unsigned long long>(forecast.out_of_window),
              forecast.first_out_of_window == UINT32_MAX ? -1 : int(forecast.first_out_of_window),
              static_cast<unsigned long long>(forecast.disputed));
}

// Judge every packet and the frame order, then take the model's lines again from the frames the block received
std::vector<jbf::LineResult> finish_tail(Env& env, ScanCheck& scan, size_t packets) {
  scan.account(env.read(JBF_DROP_COUNT));
  scan.check_sequence();
  env.expect(scan.unmatched == 0, "%zu packets differ from the model", scan.unmatched);
  env.expect(scan.samples_compared > 0, "no samples compared");
  env.expect(scan.records.size() == packets, "%zu packets, expected %zu", scan.records.size(), packets);
  std::vector<jbf::LineResult> results;
  jbf::ReceiveModel model(scan.bench.frames);
  model.acquired(scan.bench.acquired_frame - scan.bench.first_release_slot);
  for (const PacketRecord& record : scan.records) {
    if (record.list < 0 || record.firing_record < 0) throw std::runtime_error("a packet has no fired line");
    const jbf::Config& list = scan.lists[record.list];
    jbf::Line line = make_line(list, record.frame, record.firing);
    int64_t fire = fire_cycle_of(list, line, env.firings[size_t(record.firing_record)]);
    int64_t round = std::llround(double(fire - scan.bench.round0_cycle) / 64.0);
    results.push_back(model.line(list, line, scan.bench.acquired_frame + 4 * round));
  }
  return results;
}

// The line after a decimated line that does not fit the ring fires on the round boundary after that line's last
// round. The pairs of that round still reach the ring after the fire, and the earlier line has closed by then.
// Those events count in OOW_COUNT but mark no line, so the next line's trailer must not carry the flag.
void test_tail_after_close(Env& env, const Args& args) {
  const char* name = "tail_after_close";
  jbf::Config config = tail_config();
  config.firing.push_back(tail_entry());
  config.firing.push_back(firing_entry(jbf::kFocused, 1, 0, 0, focus_units(30.0)));
  config.firing_count = 2;
  config.scan[0].pri = longest_line(config) + 2;
  config.scan[1].pri = 1;

  // Forecast both lines from the geometry alone
  jbf::Line first = make_line(config, 0, 0);
  jbf::Line second = make_line(config, 0, 1);
  LineForecast tail = forecast_line(config, first);
  LineForecast next = forecast_line(config, second);
  print_forecast(name, "line 0.0", tail);
  print_forecast(name, "line 0.1", next);
  unsigned tail_rounds = tail.read_lag + unsigned(jbf::run_length(first.scan.depth, config.decim_log2));
  int64_t last_round = 64 * int64_t(tail_rounds - 1);
  size_t last_round_lost = 0;
  for (int64_t cycle : tail.lost_cycles) last_round_lost += cycle >= last_round;
  std::printf("%s: line 0.0 runs %u rounds, %zu of its lost pairs in its last round\n", name, tail_rounds,
              last_round_lost);
  env.expect(tail.unfit && last_round_lost > 0, "line 0.0 must lose weighted pairs in its last round");
  env.expect(!next.unfit && next.weighted > 0 && next.out_of_window == 0 && next.disputed == 0,
             "every weighted pair of line 0.1 must lie in the ring");

  ScanCheck scan(env);
  scan.lists = {config};
  scan.align_round0 = false;
  scan.verbose = args.number("verbose", 1) != 0;
  scan.start(config, double(args.number("tone", 300)), 4.0);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  env.write(JBF_OOW_COUNT, 0);

  // Run the frame, reading OOW_COUNT throughout
  std::printf("%s: CMD.SINGLE at cycle %llu\n", name, static_cast<unsigned long long>(env.cycle_count));
  CountLog log(env);
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  log.wait_packets(2, 200000, "the frame's packets");
  uint32_t oow_count = env.read(JBF_OOW_COUNT);
  uint32_t err = env.read(JBF_ERR);
  std::vector<jbf::LineResult> results = finish_tail(env, scan, 2);
  if (results.size() != 2 || env.firings.size() != 2) return;

  // The second line fires on the boundary after the first line's last round (Scan control, Firing)
  const jbf::Packet& closed = env.parser.packets[0];
  const jbf::Packet& younger = env.parser.packets[1];
  int64_t fire_first = fire_cycle_of(config, first, env.firings[0]);
  int64_t fire_next = fire_cycle_of(config, second, env.firings[1]);
  int64_t round0 = fire_first - 1;
  std::printf("%s: line 0.0 fired at cycle %lld, line 0.1 %lld rounds later\n", name,
              static_cast<long long>(fire_first), static_cast<long long>((fire_next - fire_first) / 64));
  env.expect(fire_next - fire_first == 64 * int64_t(results[0].read_lag + jbf::run_length(first.scan.depth,
                                                                                             config.decim_log2)),
             "line 0.1 fired %lld cycles after line 0.0, whose read lag is %u rounds",
             static_cast<long long>(fire_next - fire_first), results[0].read_lag);
  env.expect(results[0].read_lag == tail.read_lag, "read lag %u in the model's line, %u in its forecast",
             results[0].read_lag, tail.read_lag);

  // Events of line 0.0 after its closing token and after the next fire, from the model's timing
  int64_t close = round0 + results[0].close_cycle;
  size_t after_close = 0, after_fire = 0;
  for (int64_t event : results[0].out_of_window_events) {
    after_close += round0 + event > close;
    after_fire += round0 + event >= fire_next + kFireMargin;
  }
  std::printf("%s: model: line 0.0 closes at cycle %lld, its trailer beat left at %llu; %zu of its %llu lost pairs "
              "reach jbf_out after that, %zu from %lld cycles after the next fire\n",
              name, static_cast<long long>(close), static_cast<unsigned long long>(closed.last_cycle), after_close,
              static_cast<unsigned long long>(results[0].lost_pairs), after_fire,
              static_cast<long long>(kFireMargin));
  env.expect(results[0].lost_pairs == tail.out_of_window, "the model's line loses %llu pairs, its forecast %llu",
             static_cast<unsigned long long>(results[0].lost_pairs),
             static_cast<unsigned long long>(tail.out_of_window));
  env.expect(after_close > 0 && after_fire > 0, "no event of line 0.0 after its close and the next fire");
  env.expect(int64_t(closed.last_cycle) + 2 >= close && int64_t(closed.last_cycle) <= close + 16,
             "trailer of line 0.0 left at cycle %llu, the model closes the line at %lld",
             static_cast<unsigned long long>(closed.last_cycle), static_cast<long long>(close));
  env.expect(int64_t(closed.last_cycle) < fire_next, "line 0.0 was still open at the next fire");

  // The same events seen at the registers
  uint32_t after_trailer = log.rise(int64_t(closed.last_cycle), fire_next);
  uint32_t after_next = log.rise(fire_next + kFireMargin, fire_next + 400);
  std::printf("%s: OOW_COUNT rose by %u from the trailer of line 0.0 to the next fire, and by %u from %lld cycles "
              "after the fire\n",
              name, after_trailer, after_next, static_cast<long long>(kFireMargin));
  env.expect(after_trailer > 0, "no out-of-window event after the trailer of line 0.0");
  env.expect(after_next > 0, "no out-of-window event after the fire of line 0.1");

  // Trailers against the model, line by line
  for (size_t k = 0; k < 2; k++) {
    const jbf::PacketTrailer& trailer = env.parser.packets[k].trailer;
    std::printf("%s: line 0.%zu: trailer out of window %d, lag range %d; model %d, %d, %llu lost pairs\n", name, k,
                trailer.out_of_window, trailer.lag_range, results[k].out_of_window, results[k].lag_range,
                static_cast<unsigned long long>(results[k].lost_pairs));
    env.expect(!trailer.aborted && !trailer.truncated, "line 0.%zu aborted %d, truncated %d", k, trailer.aborted,
               trailer.truncated);
    env.expect(!results[k].out_of_window_unsettled, "line 0.%zu: its first event meets its closing token", k);
  }
  env.expect(results[0].out_of_window && closed.trailer.out_of_window, "line 0.0 trailer out-of-window flag %d",
             closed.trailer.out_of_window);
  env.expect(closed.trailer.lag_range && !younger.trailer.lag_range, "lag-range flags %d %d",
             closed.trailer.lag_range, younger.trailer.lag_range);
  env.expect(results[1].lost_pairs == 0 && !results[1].out_of_window, "the model loses %llu pairs of line 0.1",
             static_cast<unsigned long long>(results[1].lost_pairs));
  env.expect(!younger.trailer.out_of_window, "line 0.1 trailer out-of-window flag set by events of line 0.0");

  // Counters and sticky flags
  uint64_t lost = results[0].lost_pairs + results[1].lost_pairs;
  uint32_t expected_err = JBF_ERR_OUT_OF_WINDOW_MASK | kErrLagRange | JBF_ERR_PRI_STRETCH_MASK;
  std::printf("%s: OOW_COUNT %u, model %llu lost pairs; ERR 0x%03X\n", name, oow_count,
              static_cast<unsigned long long>(lost), err);
  env.expect(oow_count == lost, "OOW_COUNT %u, the model loses %llu pairs", oow_count,
             static_cast<unsigned long long>(lost));
  env.expect(err == expected_err, "ERR 0x%03X, expected 0x%03X", err, expected_err);
}

// A decimated line that does not fit the ring is aborted mid-line while some of its lost pairs are on their way
// to the ring, with a swap to a plane-wave line that fits pending. That line must fire within 512 cycles of the
// last of those events and carry no out-of-window flag.
void test_tail_abort(Env& env, const Args& args) {
  const char* name = "tail_abort";
  jbf::Config config = tail_config();
  config.firing.push_back(tail_entry());
  config.firing_count = 1;
  config.scan[0].pri = longest_line(config) + 2;
  config.scan[2].pri = 1;
  jbf::Config next = config;
  next.firing.assign(1, firing_entry(jbf::kPlane, 2, 0, 0, 0));
  jbf::Line line = make_line(config, 0, 0);
  jbf::Line plane = make_line(next, 1, 0);
  LineForecast tail = forecast_line(config, line);
  LineForecast fits = forecast_line(next, plane);
  print_forecast(name, "line 0.0", tail);
  print_forecast(name, "line 1.0", fits);
  env.expect(tail.unfit && tail.out_of_window > 0, "line 0.0 must lose weighted pairs");
  env.expect(!fits.unfit && fits.weighted > 0 && fits.out_of_window == 0 && fits.disputed == 0,
             "every weighted pair of line 1.0 must lie in the ring");

  // Cut the line after its latest lost pair with five free schedule cycles behind it, so that the cut is
  // the same for a cycle either way
  std::vector<int64_t> lost = tail.lost_cycles;
  std::sort(lost.begin(), lost.end());
  int64_t cut = -1;
  for (size_t k = 0; k + 1 < lost.size(); k++)
    if (lost[k + 1] - lost[k] > 5) cut = lost[k] + 3;
  size_t issued = size_t(std::lower_bound(lost.begin(), lost.end(), cut) - lost.begin());
  size_t in_flight = issued - size_t(std::lower_bound(lost.begin(), lost.end(), cut - kPairToRing) - lost.begin());
  std::printf("%s: abort %lld cycles into the fire round (sample %lld), after %zu lost pairs, %zu of them not yet "
              "at the ring\n",
              name, static_cast<long long>(cut), static_cast<long long>(cut / 64 - tail.read_lag), issued, in_flight);
  env.expect(cut > 0 && in_flight > 0, "no cut with lost pairs in flight");
  if (cut <= 0) return;

  ScanCheck scan(env);
  scan.lists = {config, next};
  scan.allowed = {1, 2};
  scan.align_round0 = false;
  scan.verbose = args.number("verbose", 1) != 0;
  scan.start(config, double(args.number("tone", 300)), 4.0);
  env.write(JBF_ERR, JBF_ERR_ALL_MASK);
  env.write(JBF_OOW_COUNT, 0);

  // Fire the line and load the plane wave behind it
  env.write(JBF_CMD, JBF_CMD_SINGLE_MASK);
  env.run_until([&] { return !env.firings.empty(); }, 40000, "line 0.0");
  int64_t fire_first = fire_cycle_of(config, line, env.firings[0]);
  scan.load_shadow(next);
  env.write(JBF_CMD, JBF_CMD_SWAP_MASK);

  // The sequencer takes the abort in the second cycle after the write completes (Scan control, Abort), which
  // is the cycle after the write returns
  CountLog log(env);
  int64_t target = fire_first - 1 + cut - 1;
  env.expect(int64_t(env.cycle_count) + 2 < target, "the list was loaded after the abort point");
  while (int64_t(env.cycle_count) + 4 < target) log.poll();
  env.run_until([&] { return int64_t(env.cycle_count) + 2 >= target; }, 64, "the abort point");
  env.write(JBF_CMD, JBF_CMD_ABORT_MASK | JBF_CMD_SINGLE_MASK);
  scan.abort_cycles.push_back(env.cycle_count);
  std::printf("%s: abort and single completed at cycle %llu, aimed at %lld\n", name,
              static_cast<unsigned long long>(env.cycle_count), static_cast<long long>(target));
  env.expect(int64_t(env.cycle_count) == target, "abort completed at %llu, aimed at %lld",
             static_cast<unsigned long long>(env.cycle_count), static_cast<long long>(target));
  log.wait_packets(2, 100000, "the line after the abort");
  uint32_t oow_count = env.read(JBF_OOW_COUNT);
  uint32_t err = env.read(JBF_ERR);
  std::vector<jbf::LineResult> results = finish_tail(env, scan, 2);
  if (results.size() != 2 || env.firings.size() != 2) return;

  // The plane wave fires within 512 cycles of the aborted line's last event, which comes before it
  int64_t fire_next = fire_cycle_of(next, plane, env.firings[1]);
  int64_t last_event = fire_first - 1 + lost[issued - 1] + kPairToRing;
  int64_t last_change = log.last_change();
  std::printf("%s: line 1.0 fired %lld cycles after the abort, %lld after the last event of line 0.0 (model), %lld "
              "after the last rise of OOW_COUNT\n",
              name, static_cast<long long>(fire_next - target), static_cast<long long>(fire_next - last_event),
              static_cast<long long>(fire_next - last_change));
  env.expect(fire_next > last_event && fire_next - last_event < 512,
             "line 1.0 fired %lld cycles after the last event of line 0.0, not within 512",
             static_cast<long long>(fire_next - last_event));
  env.expect(last_change > int64_t(target) && last_change < fire_next && fire_next - last_change < 512,
             "OOW_COUNT last rose at cycle %lld, the abort at %lld and the next fire at %lld",
             static_cast<long long>(last_change), static_cast<long long>(target), static_cast<long long>(fire_next));
  uint32_t behind = log.rise(int64_t(target), fire_next);
  std::printf("%s: OOW_COUNT rose by %u after the abort\n", name, behind);
  env.expect(behind > 0, "no out-of-window event after the abort");

  // Trailers: the aborted line is marked by its own pairs ahead of its abort marker, the plane wave by none
  const jbf::PacketTrailer& aborted = env.parser.packets[0].trailer;
  const jbf::PacketTrailer& fitted = env.parser.packets[1].trailer;
  std::printf("%s: line 0.0 trailer aborted %d, out of window %d, lag range %d; line 1.0 aborted %d, out of window "
              "%d, lag range %d, model %d with %llu lost pairs\n",
              name, aborted.aborted, aborted.out_of_window, aborted.lag_range, fitted.aborted, fitted.out_of_window,
              fitted.lag_range, results[1].out_of_window, static_cast<unsigned long long>(results[1].lost_pairs));
  env.expect(aborted.aborted && aborted.out_of_window, "line 0.0 trailer aborted %d, out-of-window flag %d",
             aborted.aborted, aborted.out_of_window);
  env.expect(!fitted.aborted && !fitted.truncated, "line 1.0 cut short");
  env.expect(results[1].lost_pairs == 0 && !results[1].out_of_window, "the model loses %llu pairs of line 1.0",
             static_cast<unsigned long long>(results[1].lost_pairs));
  env.expect(!fitted.out_of_window, "line 1.0 trailer out-of-window flag set by events of line 0.0");

  // Only the pairs issued before the abort reach the ring
  std::printf("%s: OOW_COUNT %u, %zu lost pairs issued before the abort; ERR 0x%03X\n", name, oow_count, issued, err);
  env.expect(oow_count == issued, "OOW_COUNT %u, %zu lost pairs before the abort", oow_count, issued);
  uint32_t required = JBF_ERR_OUT_OF_WINDOW_MASK | kErrLagRange;
  env.expect((err & required) == required && (err & ~(required | JBF_ERR_PRI_STRETCH_MASK)) == 0, "ERR 0x%03X", err);
}

Registration lag_range_registration("lag_range_report", test_lag_range);
Registration newest_registration("ring_newest_taps", test_newest);
Registration tail_after_close_registration("lag_tail_after_close", test_tail_after_close);
Registration tail_abort_registration("lag_tail_abort", test_tail_abort);

}  // namespace

}  // namespace tb
