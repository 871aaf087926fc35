// Echo ring unit test

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <algorithm>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_echo.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 2;
constexpr int kChannels = 16;
constexpr int kSmallChannels = 2;
constexpr int kNumLanes = 8;
constexpr int kRing = 256;
constexpr int kLatency = 5;
constexpr int kFracW = 14;
constexpr int kPairW = 97 + kFracW;
constexpr int kWindowW = 226 + kFracW;
constexpr int kWriteW = 53;
constexpr int kDemodLatency = 23;
// Pair stream latency of the full ring (Echo ring section) and of the small one
constexpr int kPairLatency = 36;
constexpr int kSmallPairLatency = 11;

std::string g_test = "random";
std::string g_name = "echo";
uint64_t g_seed = 1;

[[noreturn]] void fail(const std::string& reason) {
  std::printf("FAIL %s: %s\n", g_name.c_str(), reason.c_str());
  std::fflush(stdout);
  std::exit(1);
}

// Packed vector with field access, bit 0 first
struct Bits {
  std::vector<uint32_t> words;
  explicit Bits(int width = 0) : words(size_t((width + 31) / 32), 0) {}
  void set(int pos, int width, uint64_t value) {
    for (int b = 0; b < width; ++b) {
      uint32_t& word = words[size_t((pos + b) / 32)];
      uint32_t mask = 1u << ((pos + b) % 32);
      word = ((value >> b) & 1u) ? (word | mask) : (word & ~mask);
    }
  }
  uint64_t get(int pos, int width) const {
    uint64_t value = 0;
    for (int b = 0; b < width; ++b) {
      value |= uint64_t((words[size_t((pos + b) / 32)] >> ((pos + b) % 32)) & 1u) << b;
    }
    return value;
  }
  void put(const Bits& other, int pos, int width) {
    for (int b = 0; b < width; ++b) set(pos + b, 1, other.get(b, 1));
  }
  bool operator==(const Bits& other) const { return words == other.words; }
};

// Field positions of weighted_pair_t
enum : int {
  kWeight = 0,
  kDead = 16,
  kInAperture = 17,
  kRange = 18,
  kPhase = 39,
  kFraction = 55,
  kBeforeStart = kFraction + kFracW,
  kWindowIndex = kBeforeStart + 4,
  kSampleLast = kWindowIndex + 16,
  kSampleFirst = kSampleLast + 1,
  kSample = kSampleFirst + 1,
  kChannel = kSample + 12,
  kBeam = kChannel + 4,
  kKind = kBeam + 2
};

enum : int { kIdle = 0, kData = 1, kAbort = 2 };

struct Pair {
  Bits bits{kPairW};
  int kind() const { return int(bits.get(kKind, 2)); }
  int channel() const { return int(bits.get(kChannel, 4)); }
  int window() const { return int(bits.get(kWindowIndex, 16)); }
  bool before_start(int t) const { return bits.get(kBeforeStart + t, 1) != 0; }
  bool weighted() const {
    return bits.get(kInAperture, 1) && !bits.get(kDead, 1) && bits.get(kWeight, 16) != 0;
  }
};

struct WriteEvent {
  uint64_t time;
  int channel;
  int index;
  uint32_t word;
};

struct ChannelState {
  std::deque<WriteEvent> pending;
  int newest = 0;
  int count = 0;
  uint32_t ram[kRing] = {};
  int last_arrived = -1;
};

struct LaneModel {
  std::vector<ChannelState> channels;
  std::deque<std::pair<uint64_t, WriteEvent>> writes;  // by arrival time
  std::map<uint64_t, Bits> expected;
  std::map<uint64_t, bool> expected_oow;
};

struct Stats {
  uint64_t data = 0, idle = 0, abort = 0, oow = 0, oow_unweighted = 0, oldest = 0,
           overwritten = 0, unwritten = 0, straddle = 0, fresh = 0, checked = 0,
           margin_checked = 0;
};

Stats g_stats;

// One echo instance with its schedule, streams and reference ring
struct Bench {
  int lanes;
  int channels;
  int latency;
  bool run = false;
  int cycle = 0;
  int round = 0;
  int beams = 4;
  int line_start = 0;
  std::vector<LaneModel> lane;
  std::map<uint64_t, std::pair<int, int>> pair_slots;  // arrival -> channel (-1 idle), round
  std::vector<uint8_t> run_log;                         // run as driven in each cycle
  bool ran(uint64_t time, uint64_t back) const {
    return time >= back && time - back < run_log.size() && run_log[size_t(time - back)] != 0;
  }
  Bench(int lanes_, int channels_, int latency_)
      : lanes(lanes_), channels(channels_), latency(latency_), lane(size_t(lanes_)) {
    for (auto& model : lane) model.channels.resize(size_t(channels));
  }
  int retime(int slot) const { return channels == 2 ? 2 + slot : 3 - slot; }
};

class Harness {
 public:
  Harness()
      : rng_(g_seed),
        dut_(new Vtb_echo),
        full_(kLanes, kChannels, kPairLatency),
        small_(1, kSmallChannels, kSmallPairLatency) {}

  std::mt19937_64 rng_;
  std::unique_ptr<Vtb_echo> dut_;
  Bench full_;
  Bench small_;
  uint64_t now_ = 0;
  int category_weight_ = 1;
  int abort_rate_ = 50;

  uint64_t rand(uint64_t n) { return rng_() % n; }

  // Visible state of a channel for a pair arriving now. A write is held for
  // half a slot, unless no cadence is in the pair stream when it arrives.
  void settle(Bench& bench, ChannelState& state) {
    while (!state.pending.empty()) {
      const WriteEvent& w = state.pending.front();
      bool stopped = !bench.ran(w.time, uint64_t(bench.latency));
      bool visible = stopped ? w.time < now_ : w.time + uint64_t(bench.channels / 2) <= now_;
      if (!visible) break;
      if (state.count != 0 && w.index == ((state.newest + 1) & 0xffff)) {
        state.count = std::min(state.count + 1, kRing);
      } else {
        state.count = 1;
      }
      state.newest = w.index;
      state.ram[w.index % kRing] = w.word;
      state.pending.pop_front();
    }
  }

  // Pick a window that exercises the ring edges
  void choose_window(Bench& bench, ChannelState& state, Pair& pair) {
    int newest = state.newest;
    int held = state.count;
    int window = 0;
    int line_start = (newest - 400) & 0xffff;
    int pick = int(rand(category_weight_ == 0 ? 10 : 20));
    if (held == 0) pick = 0;
    if (pick < 4) {
      window = int((newest - 300 + int(rand(306))) & 0xffff);
    } else if (pick < 10) {
      window = (newest - 3 - int(rand(uint64_t(std::max(1, held - 3))))) & 0xffff;
    } else if (pick < 12) {
      window = (newest - (held - 1)) & 0xffff;
      ++g_stats.oldest;
    } else if (pick < 14) {
      window = (newest - kRing - int(rand(3))) & 0xffff;
      ++g_stats.overwritten;
    } else if (pick < 16) {
      window = (newest - 2 + int(rand(2))) & 0xffff;
      ++g_stats.unwritten;
    } else if (pick < 18) {
      window = (state.last_arrived - int(rand(4))) & 0xffff;
      ++g_stats.fresh;
    } else {
      line_start = (newest - 3 - int(rand(200))) & 0xffff;
      window = (line_start - 1 - int(rand(3))) & 0xffff;
      ++g_stats.straddle;
    }
    pair.bits.set(kWindowIndex, 16, uint64_t(window));
    for (int t = 0; t < 4; ++t) {
      int distance = int(((window + t) - line_start) & 0xffff);
      pair.bits.set(kBeforeStart + t, 1, distance >= 0x8000 ? 1 : 0);
    }
    (void)bench;
  }

  Pair make_pair(Bench& bench, LaneModel& model, int channel, int round) {
    Pair pair;
    for (int w = 0; w < int(pair.bits.words.size()); ++w) pair.bits.words[size_t(w)] = uint32_t(rng_());
    pair.bits.set(kPairW, 32 * int(pair.bits.words.size()) - kPairW, 0);
    if (channel < 0) {
      bool abort = rand(uint64_t(abort_rate_)) == 0;
      pair.bits.set(kKind, 2, abort ? kAbort : kIdle);
      abort ? ++g_stats.abort : ++g_stats.idle;
      return pair;
    }
    pair.bits.set(kKind, 2, kData);
    pair.bits.set(kChannel, 4, uint64_t(channel));
    pair.bits.set(kInAperture, 1, rand(5) != 0);
    pair.bits.set(kDead, 1, rand(10) == 0);
    if (rand(8) == 0) pair.bits.set(kWeight, 16, 0);
    ChannelState& state = model.channels[size_t(channel)];
    settle(bench, state);
    if (bench.channels == kChannels && state.count >= 8 && round >= 8) {
      int lag = (round - state.newest) & 0xffff;
      if (lag > 2) fail("newest stored index " + std::to_string(state.newest) + " for pair round " + std::to_string(round) + " channel " + std::to_string(channel) + " lanes " + std::to_string(bench.channels));
      ++g_stats.margin_checked;
    }
    choose_window(bench, state, pair);
    ++g_stats.data;
    return pair;
  }

  // Reference output for a pair arriving now
  void predict(Bench& bench, LaneModel& model, const Pair& pair) {
    Bits out(kWindowW);
    out.put(pair.bits, 129, kPairW);
    bool oow = false;
    if (pair.kind() == kData) {
      ChannelState& state = model.channels[size_t(pair.channel())];
      settle(bench, state);
      for (int t = 0; t < 4; ++t) {
        int index = (pair.window() + t) & 0xffff;
        bool held = state.count > 0 && ((state.newest - index) & 0xffff) < state.count;
        if (held && !pair.before_start(t)) out.set(32 * t, 32, state.ram[index % kRing]);
        if (!held && !pair.before_start(t) && pair.weighted()) oow = true;
        if (!held && !pair.before_start(t) && !pair.weighted()) ++g_stats.oow_unweighted;
      }
    }
    out.set(128, 1, oow);
    if (oow) ++g_stats.oow;
    model.expected[now_ + kLatency] = out;
    model.expected_oow[now_ + kLatency] = oow;
  }

  // Schedule the writes and pair slots of the current schedule position
  void schedule(Bench& bench) {
    if (!bench.run) return;
    int slot = bench.cycle / bench.channels;
    int channel = bench.cycle % bench.channels;
    if (slot == (channel & 3)) {
      for (int l = 0; l < bench.lanes; ++l) {
        WriteEvent w{now_ + kDemodLatency + uint64_t(bench.retime(slot)), channel, bench.round,
                     uint32_t(rng_())};
        bench.lane[size_t(l)].writes.push_back({w.time, w});
      }
    }
    if (bench.cycle == 0 && rand(4) == 0) bench.beams = 1 + int(rand(4));
    bench.pair_slots[now_ + uint64_t(bench.latency)] = {slot < bench.beams ? channel : -1, bench.round};
  }

  static void advance(Bench& bench) {
    if (!bench.run) return;
    if (++bench.cycle == 4 * bench.channels) {
      bench.cycle = 0;
      bench.round = (bench.round + 1) & 0xffff;
    }
  }

  bool in_reset_ = false;

  // Drive one bench's write and pair for this cycle
  void drive(Bench& bench, Bits& write_bits, Bits& pair_bits) {
    if (in_reset_) {
      for (auto& model : bench.lane) {
        model.expected[now_ + 1] = Bits(kWindowW);
        model.expected_oow[now_ + 1] = false;
      }
      return;
    }
    auto slot_it = bench.pair_slots.find(now_);
    int channel = -1;
    int round = 0;
    if (slot_it != bench.pair_slots.end()) {
      channel = slot_it->second.first;
      round = slot_it->second.second;
      bench.pair_slots.erase(slot_it);
    }
    for (int l = 0; l < bench.lanes; ++l) {
      LaneModel& model = bench.lane[size_t(l)];
      Bits write(kWriteW);
      if (!model.writes.empty() && model.writes.front().first == now_) {
        WriteEvent w = model.writes.front().second;
        model.writes.pop_front();
        if (!model.writes.empty() && model.writes.front().first == now_) fail("two writes");
        write.set(0, 16, w.word & 0xffff);
        write.set(16, 16, w.word >> 16);
        write.set(32, 16, uint64_t(w.index));
        write.set(48, 4, uint64_t(w.channel));
        write.set(52, 1, 1);
        ChannelState& state = model.channels[size_t(w.channel)];
        state.pending.push_back(w);
        state.last_arrived = w.index;
      } else {
        for (int w = 0; w < 4; ++w) write.set(w * 13, 13, rng_() & 0x1fff);
        write.set(52, 1, 0);
      }
      write_bits.put(write, l * kWriteW, kWriteW);
      Pair pair = make_pair(bench, model, channel, round);
      predict(bench, model, pair);
      pair_bits.put(pair.bits, l * kPairW, kPairW);
    }
  }

  void check(Bench& bench, const Bits& window_bits, uint32_t oow_bits, const char* which) {
    for (int l = 0; l < bench.lanes; ++l) {
      LaneModel& model = bench.lane[size_t(l)];
      auto it = model.expected.find(now_);
      if (it == model.expected.end()) continue;
      Bits got(kWindowW);
      for (int b = 0; b < kWindowW; ++b) got.set(b, 1, window_bits.get(l * kWindowW + b, 1));
      if (!(got == it->second)) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "%s lane %d cycle %llu: kind %d channel %d window %d oow %d, expected oow %d",
                      which, l, (unsigned long long)now_, int(got.get(129 + kKind, 2)),
                      int(got.get(129 + kChannel, 4)), int(got.get(129 + kWindowIndex, 16)),
                      int(got.get(128, 1)), int(it->second.get(128, 1)));
        for (int t = 0; t < 4; ++t) {
          std::printf("  tap %d got %08llx want %08llx\n", t,
                      (unsigned long long)got.get(32 * t, 32),
                      (unsigned long long)it->second.get(32 * t, 32));
        }
        fail(text);
      }
      if (((oow_bits >> l) & 1u) != uint32_t(model.expected_oow[now_])) fail("oow pulse mismatch");
      model.expected.erase(it);
      model.expected_oow.erase(now_);
      ++g_stats.checked;
    }
    if ((oow_bits >> bench.lanes) != 0) fail("oow pulse on an absent lane");
  }

  void cycle() {
    full_.run_log.push_back(full_.run);
    small_.run_log.push_back(small_.run);
    schedule(full_);
    schedule(small_);
    Bits write_bits(kLanes * kWriteW), pair_bits(kLanes * kPairW);
    drive(full_, write_bits, pair_bits);
    for (size_t w = 0; w < write_bits.words.size(); ++w) dut_->write[w] = write_bits.words[w];
    for (size_t w = 0; w < pair_bits.words.size(); ++w) dut_->pair[w] = pair_bits.words[w];
    dut_->sched_run = full_.run;
    dut_->sched_cycle = full_.cycle;
    dut_->sched_round = full_.round;
    Bits small_write(kWriteW), small_pair(kPairW);
    drive(small_, small_write, small_pair);
    dut_->small_write = small_write.get(0, 53);
    for (size_t w = 0; w < small_pair.words.size(); ++w) dut_->small_pair[w] = small_pair.words[w];
    dut_->small_run = small_.run;
    dut_->small_cycle = small_.cycle;

    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    ++now_;
    if (now_ > 5000000) fail("cycle watchdog expired");
    if (dut_->bank_meet) ++bank_meets_;
    advance(full_);
    advance(small_);

    Bits window_bits(kLanes * kWindowW);
    for (size_t w = 0; w < window_bits.words.size(); ++w) window_bits.words[w] = dut_->window[w];
    check(full_, window_bits, dut_->oow, "full");
    Bits small_window(kWindowW);
    for (size_t w = 0; w < small_window.words.size(); ++w) small_window.words[w] = dut_->small_window[w];
    check(small_, small_window, dut_->small_oow, "small");
  }

  uint64_t bank_meets_ = 0;

  void reset() {
    dut_->rst_n = 0;
    for (int k = 0; k < 4; ++k) {
      dut_->clk = 0;
      dut_->eval();
      dut_->clk = 1;
      dut_->eval();
    }
    dut_->rst_n = 1;
  }

  // Core reset in mid-traffic, then a new cadence from the first cycle after it
  void reset_mid(int cycles) {
    std::printf("core reset at cycle %llu\n", (unsigned long long)now_);
    for (Bench* bench : {&full_, &small_}) {
      bench->run = false;
      bench->pair_slots.clear();
      // The reset also clears the ring's copy of the schedule
      std::fill(bench->run_log.begin(), bench->run_log.end(), 0);
      for (auto& model : bench->lane) {
        model.writes.clear();
        model.expected.clear();
        model.expected_oow.clear();
        for (auto& state : model.channels) {
          state.pending.clear();
          state.count = 0;
          state.newest = 0;
        }
        for (int k = 1; k <= cycles + kLatency; ++k) {
          model.expected[now_ + uint64_t(k)] = Bits(kWindowW);
          model.expected_oow[now_ + uint64_t(k)] = false;
        }
      }
    }
    in_reset_ = true;
    dut_->rst_n = 0;
    run_cycles(cycles);
    dut_->rst_n = 1;
    in_reset_ = false;
    start(full_, 0);
    start(small_, 0);
  }

  void start(Bench& bench, int round) {
    bench.run = true;
    bench.cycle = 0;
    bench.round = round;
  }

  void run_cycles(int count) {
    for (int k = 0; k < count; ++k) cycle();
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* arg;
  int gap = 40;
  if ((arg = Verilated::commandArgsPlusMatch("test=")) && *arg) g_test = std::string(arg + 6);
  if ((arg = Verilated::commandArgsPlusMatch("seed=")) && *arg) g_seed = std::stoull(arg + 6);
  if ((arg = Verilated::commandArgsPlusMatch("gap=")) && *arg) gap = std::stoi(arg + 5);
  g_name = "echo_" + g_test;
  if ((arg = Verilated::commandArgsPlusMatch("name=")) && *arg) g_name = std::string(arg + 6);
  std::printf("echo test %s seed %llu pair latency %d (small %d)\n", g_test.c_str(),
              (unsigned long long)g_seed, kPairLatency, kSmallPairLatency);
  Harness h;
  h.reset();
  int rounds_cycles = 64;
  if (g_test == "random") {
    h.category_weight_ = 0;
    h.start(h.full_, int(h.rng_() % 65536));
    h.start(h.small_, int(h.rng_() % 65536));
    h.run_cycles(700 * rounds_cycles);
  } else if (g_test == "directed") {
    h.category_weight_ = 2;
    h.start(h.full_, 65500);
    h.start(h.small_, 65500);
    h.run_cycles(700 * rounds_cycles);
  } else if (g_test == "reset") {
    h.category_weight_ = 1;
    h.start(h.full_, 300);
    h.start(h.small_, 300);
    h.run_cycles(300 * rounds_cycles + 37);
    h.reset_mid(8);
    h.run_cycles(400 * rounds_cycles);
  } else if (g_test == "restart") {
    h.category_weight_ = 1;
    h.start(h.full_, 100);
    h.start(h.small_, 100);
    h.run_cycles(400 * rounds_cycles + 21);
    // Restart three times, each with run low for the given number of cycles
    for (int restart = 0; restart < 3; ++restart) {
      std::printf("re-acquisition in mid-stream, run low for %d cycles\n", gap);
      h.full_.run = false;
      h.small_.run = false;
      h.run_cycles(gap);
      h.start(h.full_, 0);
      h.start(h.small_, 0);
      h.run_cycles(150 * rounds_cycles + 7 + 13 * restart);
    }
  } else {
    fail("unknown test " + g_test);
  }
  std::printf("checked %llu outputs: %llu data, %llu idle, %llu abort pairs\n",
              (unsigned long long)g_stats.checked, (unsigned long long)g_stats.data,
              (unsigned long long)g_stats.idle, (unsigned long long)g_stats.abort);
  std::printf("windows: %llu oldest held, %llu overwritten, %llu not yet written, %llu just "
              "arrived, %llu straddling line start\n",
              (unsigned long long)g_stats.oldest, (unsigned long long)g_stats.overwritten,
              (unsigned long long)g_stats.unwritten, (unsigned long long)g_stats.fresh,
              (unsigned long long)g_stats.straddle);
  std::printf("out of window: %llu weighted pairs flagged, %llu unweighted taps not flagged; "
              "%llu cycles with a write and a read in the same residue bank\n",
              (unsigned long long)g_stats.oow, (unsigned long long)g_stats.oow_unweighted,
              (unsigned long long)h.bank_meets_);
  if (g_stats.data < 10000) fail("too few data pairs");
  if (g_stats.margin_checked < 10000) fail("ring margin not checked");
  if (g_stats.oow == 0 || g_stats.oow_unweighted == 0) fail("out-of-window cases not reached");
  if (h.bank_meets_ == 0) fail("no write met a read in one bank");
  if (g_test != "random" && (g_stats.oldest == 0 || g_stats.overwritten == 0 ||
                             g_stats.unwritten == 0 || g_stats.straddle == 0)) {
    fail("directed windows not reached");
  }
  h.dut_->final();
  std::printf("PASS %s\n", g_name.c_str());
  return 0;
}
